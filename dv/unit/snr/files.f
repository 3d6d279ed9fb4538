+incdir+rtl/include
rtl/common/stn_rcp_rom.v
rtl/common/stn_recip.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ratio.v
rtl/units/stn_snr_delay.v
rtl/units/stn_snr_tree.v
rtl/units/stn_snr_tap.v
rtl/units/stn_snr_norm.v
rtl/units/stn_snr_pixel.v
rtl/units/stn_snr.v
dv/unit/snr/tb_snr.sv
