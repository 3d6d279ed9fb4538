+define+STN_GATE_LEVEL
+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_top.sv
dv/tb/stn_axi_mem.sv
dv/checkers/stn_top_chk.sv
dv/gls/stn_gates_bind.sv
