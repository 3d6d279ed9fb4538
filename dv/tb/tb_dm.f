+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_dm_top.sv
dv/checkers/stn_in_frames_chk.sv
dv/checkers/stn_dm_top_chk.sv
dv/checkers/stn_dm_ring_port_chk.sv
dv/checkers/stn_dm_ram_chk.sv
dv/checkers/stn_dm_bind.sv
dv/checkers/stn_ingress_chk.sv
dv/checkers/stn_ingress_bind.sv
dv/checkers/stn_dm_regs_chk.sv
dv/checkers/stn_dm_regs_bind.sv
dv/checkers/stn_dm_ring_chk.sv
dv/checkers/stn_dm_ring_bind.sv
dv/checkers/stn_stream_out_chk.sv
dv/checkers/stn_credit_fifo_chk.sv
dv/checkers/stn_stream_out_bind.sv
dv/checkers/stn_dm_color_chk.sv
dv/checkers/stn_dm_color_bind.sv
dv/checkers/stn_dm_formal_chk.sv
dv/checkers/stn_dm_formal_bind.sv
