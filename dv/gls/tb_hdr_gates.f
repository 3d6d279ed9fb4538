+define+STN_GATE_LEVEL
+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_hdr_top.sv
dv/checkers/stn_hdr_top_chk.sv
dv/gls/stn_hdr_gates_bind.sv
