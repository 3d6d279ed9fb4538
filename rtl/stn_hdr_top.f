+incdir+rtl/include
rtl/common/stn_reset_sync.v
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
rtl/common/stn_ring_store.v
rtl/common/stn_ring_sched.v
rtl/common/stn_credit_fifo.v
rtl/common/stn_stream_out.v
rtl/common/stn_rcp_rom.v
rtl/common/stn_recip.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ratio.v
rtl/common/stn_apb.v
rtl/common/stn_regs_lut.v
rtl/units/stn_ingress.v
rtl/units/stn_hdr_pair_stream.v
rtl/units/stn_hdr_pair.v
rtl/units/stn_hdr_regs.v
rtl/units/stn_hdr_ring.v
rtl/units/stn_hdr_motion_box.v
rtl/units/stn_hdr_motion.v
rtl/units/stn_hdr_merge_lane.v
rtl/units/stn_hdr_merge.v
rtl/stn_hdr_top.v
