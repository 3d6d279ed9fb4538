bind tb_top stn_xstart_chk u_xstart_chk (.*);
