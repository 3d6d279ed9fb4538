-f dv/gls/tb_hdr_gates.f
dv/gls/stn_xstart_chk.sv
dv/gls/stn_hdr_xstart_bind.sv
