bind stn_hdr_top stn_hdr_ring_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH)
) u_ring_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .regs_cfg        (regs_cfg),
    .hg_ram_wr_req   (u_ring.u_hg_store.ram_wr_req),
    .hg_ram_rd_req   (u_ring.u_hg_store.ram_rd_req),
    .lg_ram_wr_req   (u_ring.u_lg_store.ram_wr_req),
    .lg_ram_rd_req   (u_ring.u_lg_store.ram_rd_req),
    .hg_rows_alloc   (u_ring.u_hg_store.rows_alloc),
    .hg_rows_done    (u_ring.u_hg_store.rows_done),
    .hg_rows_released(u_ring.u_hg_store.rows_released),
    .lg_rows_alloc   (u_ring.u_lg_store.rows_alloc),
    .lg_rows_done    (u_ring.u_lg_store.rows_done),
    .lg_rows_released(u_ring.u_lg_store.rows_released),
    .hg_row_ctx      (u_ring.u_hg_store.row_ctx),
    .lg_row_ctx      (u_ring.u_lg_store.row_ctx),
    .hg_row_open     (u_ring.u_hg_store.wr_row_open),
    .lg_row_open     (u_ring.u_lg_store.wr_row_open),
    .ring_hg_ready   (ring_hg_ready),
    .ring_lg_ready   (ring_lg_ready),
    .ing_hg_valid    (ing_hg_valid),
    .ing_lg_valid    (ing_lg_valid),
    .out_credit      (out_credit),
    .ring_issue      (ring_issue),
    .ring_valid      (ring_valid),
    .ring_ctx        (ring_ctx),
    .ring_sof        (ring_sof),
    .ring_eol        (ring_eol),
    .ring_eof        (ring_eof),
    .ring_hg_flags   (ring_hg_flags),
    .ring_lg_flags   (ring_lg_flags),
    .merge_valid     (merge_valid),
    .merge_ctx       (merge_ctx),
    .merge_sof       (merge_sof),
    .merge_eol       (merge_eol),
    .merge_eof       (merge_eof)
);

bind stn_ram_sp stn_dm_ram_chk #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (.*);
