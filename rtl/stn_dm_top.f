+incdir+rtl/include
rtl/common/stn_reset_sync.v
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
rtl/common/stn_rcp_rom.v
rtl/common/stn_recip.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ratio.v
rtl/common/stn_credit_fifo.v
rtl/common/stn_stream_out.v
rtl/common/stn_ring_store.v
rtl/common/stn_ring_sched.v
rtl/common/stn_ring.v
rtl/common/stn_apb.v
rtl/common/stn_regs_lut.v
rtl/units/stn_ingress.v
rtl/units/stn_snr_delay.v
rtl/units/stn_snr_tree.v
rtl/units/stn_dm_regs.v
rtl/units/stn_dm_stage_side.v
rtl/units/stn_dm_green.v
rtl/units/stn_dm_rb.v
rtl/units/stn_dm_chroma_tap.v
rtl/units/stn_dm_chroma_pixel.v
rtl/units/stn_dm_chroma_norm.v
rtl/units/stn_dm_chroma.v
rtl/stn_dm_top.v
