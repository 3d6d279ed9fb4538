+incdir+rtl/include
+incdir+dv/unit
rtl/units/stn_dm_stage_side.v
rtl/units/stn_dm_green.v
rtl/units/stn_dm_rb.v
dv/checkers/stn_dm_color_chk.sv
dv/checkers/stn_dm_color_bind.sv
dv/unit/dm_color/tb_dm_color_stream.sv
dv/unit/dm_color/tb_dm_color.sv
