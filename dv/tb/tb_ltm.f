+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_ltm_top.sv
dv/checkers/stn_in_frames_chk.sv
dv/checkers/stn_ltm_top_chk.sv
dv/checkers/stn_ltm_bind.sv
dv/checkers/stn_ingress_chk.sv
dv/checkers/stn_ingress_bind.sv
dv/checkers/stn_ltm_flow_chk.sv
dv/checkers/stn_ltm_flow_bind.sv
dv/checkers/stn_ltm_pyramid_chk.sv
dv/checkers/stn_ltm_pyramid_bind.sv
dv/checkers/stn_ltm_cov_chk.sv
dv/checkers/stn_ltm_cov_bind.sv
