+define+STN_GATE_LEVEL
+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_dm_top.sv
dv/checkers/stn_in_frames_chk.sv
dv/checkers/stn_dm_top_chk.sv
dv/gls/stn_dm_gates_bind.sv
