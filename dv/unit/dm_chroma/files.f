+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_credit_fifo.v
rtl/common/stn_stream_out.v
rtl/common/stn_rcp_rom.v
rtl/common/stn_recip.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ratio.v
rtl/units/stn_snr_delay.v
rtl/units/stn_snr_tree.v
rtl/units/stn_dm_chroma_tap.v
rtl/units/stn_dm_chroma_norm.v
rtl/units/stn_dm_chroma_pixel.v
rtl/units/stn_dm_chroma.v
dv/checkers/stn_stream_out_chk.sv
dv/checkers/stn_credit_fifo_chk.sv
dv/checkers/stn_stream_out_bind.sv
dv/unit/dm_chroma/tb_dm_chroma.sv
