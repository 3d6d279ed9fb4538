+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_hdr_top.sv
dv/checkers/stn_hdr_top_chk.sv
dv/checkers/stn_hdr_bind.sv
dv/checkers/stn_ingress_chk.sv
dv/checkers/stn_ingress_bind.sv
dv/checkers/stn_hdr_regs_chk.sv
dv/checkers/stn_hdr_regs_bind.sv
dv/checkers/stn_hdr_dsp_chk.sv
dv/checkers/stn_credit_fifo_chk.sv
dv/checkers/stn_dm_ram_chk.sv
dv/checkers/stn_hdr_ring_chk.sv
dv/checkers/stn_stream_out_chk.sv
dv/checkers/stn_hdr_ring_bind.sv
dv/checkers/stn_stream_out_bind.sv
dv/checkers/stn_hdr_formal_chk.sv
dv/checkers/stn_hdr_formal_bind.sv
