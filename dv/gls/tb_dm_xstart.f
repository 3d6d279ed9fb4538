-f dv/gls/tb_dm_gates.f
dv/gls/stn_xstart_chk.sv
dv/gls/stn_dm_xstart_bind.sv
