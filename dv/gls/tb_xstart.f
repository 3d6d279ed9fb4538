-f dv/gls/tb_gates.f
dv/gls/stn_xstart_chk.sv
dv/gls/stn_xstart_bind.sv
