+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_rcp_rom.v
rtl/common/stn_recip.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ratio.v
rtl/units/stn_hdr_motion_box.v
rtl/units/stn_hdr_motion.v
rtl/units/stn_hdr_merge_lane.v
rtl/units/stn_hdr_merge.v
dv/checkers/stn_hdr_dsp_chk.sv
dv/unit/hdr_dsp/tb_hdr_dsp.sv
