+incdir+rtl/include
rtl/common/stn_reset_sync.v
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
rtl/common/stn_ring_store.v
rtl/common/stn_ring_sched.v
rtl/common/stn_ring.v
rtl/common/stn_credit_fifo.v
rtl/common/stn_stream_out.v
rtl/common/stn_apb.v
rtl/common/stn_regs_lut.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ltm_log2_rom.v
rtl/common/stn_ltm_exp2_rom.v
rtl/units/stn_ingress.v
rtl/units/stn_ltm_regs_stats.v
rtl/units/stn_ltm_regs.v
rtl/units/stn_ltm_luma.v
rtl/units/stn_ltm_reduce.v
rtl/units/stn_ltm_store.v
rtl/units/stn_ltm_ring.v
rtl/units/stn_ltm_collapse.v
rtl/units/stn_ltm_collapse0.v
rtl/units/stn_ltm_gain.v
rtl/stn_ltm_top.v
