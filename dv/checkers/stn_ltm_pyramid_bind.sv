bind stn_ltm_top stn_ltm_pyramid_chk #(
    .LEVEL   (1),
    .ROWS    (LTM_G1_ROWS),
    .BUF_ROWS(LTM_RED_BUF_ROWS)
) u_g1_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .regs_cfg    (regs_cfg),
    .st_wr_valid (u_g1_store.st_wr_valid),
    .st_wr_ctx   (u_g1_store.st_wr_ctx),
    .st_wr_sof   (u_g1_store.st_wr_sof),
    .st_wr_eol   (u_g1_store.st_wr_eol),
    .st_full     (u_g1_store.st_full),
    .st_rows_done(u_g1_store.st_rows_done),
    .rows_alloc  (u_g1_store.rows_alloc),
    .rows_freed  (u_g1_store.rows_freed),
    .ram_wr_req  (u_g1_store.ram_wr_req),
    .ram_rd_req  (u_g1_store.ram_rd_req),
    .buf_wr_req  (u_reduce0.ram_wr_req),
    .buf_rd_req  (u_reduce0.ram_rd_req),
    .ring_free   (u_ring.ring_free)
);

bind stn_ltm_top stn_ltm_pyramid_chk #(
    .LEVEL   (2),
    .ROWS    (LTM_G2_ROWS),
    .BUF_ROWS(LTM_RED_BUF_ROWS)
) u_g2_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .regs_cfg    (regs_cfg),
    .st_wr_valid (u_g2_store.st_wr_valid),
    .st_wr_ctx   (u_g2_store.st_wr_ctx),
    .st_wr_sof   (u_g2_store.st_wr_sof),
    .st_wr_eol   (u_g2_store.st_wr_eol),
    .st_full     (u_g2_store.st_full),
    .st_rows_done(u_g2_store.st_rows_done),
    .rows_alloc  (u_g2_store.rows_alloc),
    .rows_freed  (u_g2_store.rows_freed),
    .ram_wr_req  (u_g2_store.ram_wr_req),
    .ram_rd_req  (u_g2_store.ram_rd_req),
    .buf_wr_req  (u_reduce1.ram_wr_req),
    .buf_rd_req  (u_reduce1.ram_rd_req),
    .ring_free   (u_ring.ring_free)
);

bind stn_ltm_top stn_ltm_pyramid_chk #(
    .LEVEL   (3),
    .ROWS    (LTM_G3_ROWS),
    .BUF_ROWS(LTM_RED_BUF_ROWS)
) u_g3_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .regs_cfg    (regs_cfg),
    .st_wr_valid (u_g3_store.st_wr_valid),
    .st_wr_ctx   (u_g3_store.st_wr_ctx),
    .st_wr_sof   (u_g3_store.st_wr_sof),
    .st_wr_eol   (u_g3_store.st_wr_eol),
    .st_full     (u_g3_store.st_full),
    .st_rows_done(u_g3_store.st_rows_done),
    .rows_alloc  (u_g3_store.rows_alloc),
    .rows_freed  (u_g3_store.rows_freed),
    .ram_wr_req  (u_g3_store.ram_wr_req),
    .ram_rd_req  (u_g3_store.ram_rd_req),
    .buf_wr_req  (u_reduce2.ram_wr_req),
    .buf_rd_req  (u_reduce2.ram_rd_req),
    .ring_free   (u_ring.ring_free)
);

bind stn_ltm_top stn_ltm_pyramid_chk #(
    .LEVEL   (2),
    .ROWS    (LTM_GP2_ROWS),
    .BUF_ROWS(1)
) u_gp2_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .regs_cfg    (regs_cfg),
    .st_wr_valid (u_gp2_store.st_wr_valid),
    .st_wr_ctx   (u_gp2_store.st_wr_ctx),
    .st_wr_sof   (u_gp2_store.st_wr_sof),
    .st_wr_eol   (u_gp2_store.st_wr_eol),
    .st_full     (u_gp2_store.st_full),
    .st_rows_done(u_gp2_store.st_rows_done),
    .rows_alloc  (u_gp2_store.rows_alloc),
    .rows_freed  (u_gp2_store.rows_freed),
    .ram_wr_req  (u_gp2_store.ram_wr_req),
    .ram_rd_req  (u_gp2_store.ram_rd_req),
    .buf_wr_req  (1'b0),
    .buf_rd_req  (1'b0),
    .ring_free   (u_ring.ring_free)
);

bind stn_ltm_top stn_ltm_pyramid_chk #(
    .LEVEL   (1),
    .ROWS    (LTM_GP1_ROWS),
    .BUF_ROWS(1)
) u_gp1_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .regs_cfg    (regs_cfg),
    .st_wr_valid (u_gp1_store.st_wr_valid),
    .st_wr_ctx   (u_gp1_store.st_wr_ctx),
    .st_wr_sof   (u_gp1_store.st_wr_sof),
    .st_wr_eol   (u_gp1_store.st_wr_eol),
    .st_full     (u_gp1_store.st_full),
    .st_rows_done(u_gp1_store.st_rows_done),
    .rows_alloc  (u_gp1_store.rows_alloc),
    .rows_freed  (u_gp1_store.rows_freed),
    .ram_wr_req  (u_gp1_store.ram_wr_req),
    .ram_rd_req  (u_gp1_store.ram_rd_req),
    .buf_wr_req  (1'b0),
    .buf_rd_req  (1'b0),
    .ring_free   (u_ring.ring_free)
);
