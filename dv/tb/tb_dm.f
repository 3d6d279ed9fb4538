+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_dm_top.sv
dv/checkers/stn_dm_top_chk.sv
dv/checkers/stn_dm_out_chk.sv
dv/checkers/stn_dm_ring_chk.sv
dv/checkers/stn_dm_ram_chk.sv
dv/checkers/stn_dm_regs_chk.sv
dv/checkers/stn_dm_bind.sv
dv/checkers/stn_dm_regs_bind.sv
