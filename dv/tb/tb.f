+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_top.sv
dv/tb/stn_axi_mem.sv
dv/tb/stn_vec_mon.sv
dv/checkers/stn_top_chk.sv
dv/checkers/stn_me_chk.sv
dv/checkers/stn_band_chk.sv
dv/checkers/stn_formal_chk.sv
dv/checkers/stn_bind.sv
dv/checkers/stn_ingress_chk.sv
dv/checkers/stn_ingress_bind.sv
