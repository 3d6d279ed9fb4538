+incdir+rtl/include
rtl/common/stn_reset_sync.v
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
rtl/common/stn_rcp_rom.v
rtl/common/stn_recip.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ratio.v
rtl/common/stn_apb.v
rtl/common/stn_regs_lut.v
rtl/units/stn_band.v
rtl/units/stn_band_cur.v
rtl/units/stn_band_fetch.v
rtl/units/stn_band_mc.v
rtl/units/stn_band_out.v
rtl/units/stn_band_ref.v
rtl/units/stn_band_rows.v
rtl/units/stn_ingress.v
rtl/units/stn_me.v
rtl/units/stn_me_ctrl.v
rtl/units/stn_me_decide.v
rtl/units/stn_me_proxy.v
rtl/units/stn_me_sad.v
rtl/units/stn_refrd.v
rtl/units/stn_refrd_ar.v
rtl/units/stn_refrd_unpack.v
rtl/units/stn_regs.v
rtl/units/stn_snr.v
rtl/units/stn_snr_delay.v
rtl/units/stn_snr_norm.v
rtl/units/stn_snr_pixel.v
rtl/units/stn_snr_tap.v
rtl/units/stn_snr_tree.v
rtl/units/stn_wr.v
rtl/units/stn_wr_badmap.v
rtl/units/stn_wr_pack.v
rtl/units/stn_tnr.v
rtl/units/stn_tnr_lane.v
rtl/stn_top.v
