bind tb_dm_top stn_dm_xstart_chk u_xstart_chk (.*);
