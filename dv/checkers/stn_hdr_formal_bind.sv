// The output FIFO is the only credit FIFO of the HDR merge.
bind stn_credit_fifo stn_hdr_formal_fifo_chk #(
    .DATA_W (DATA_W),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_formal_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_reserve(in_reserve),
    .in_credit (in_credit),
    .in_valid  (in_valid),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .level     (level),
    .free_count(free_count)
);

bind stn_hdr_pair stn_hdr_formal_pair_chk u_formal_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pair_window       (pair_window),
    .ctx_height        (ctx_height),
    .snap_take         (snap_take),
    .pair_grant        (pair_grant),
    .pair_grant_ctx    (pair_grant_ctx),
    .pair_expire       (pair_expire),
    .pair_waiting      (pair_waiting),
    .pair_ctx_open     (pair_ctx_open),
    .sof_req           ({ing_lg_sof_req, ing_hg_sof_req}),
    .sof_ack           ({regs_lg_sof_ack, regs_hg_sof_ack}),
    .sof_drop          ({regs_lg_sof_drop, regs_hg_sof_drop}),
    .sof_skip          ({regs_lg_sof_skip, regs_hg_sof_skip}),
    .sof_ctx           ({regs_lg_sof_ctx, regs_hg_sof_ctx}),
    .frame_end         ({regs_lg_frame_end, regs_hg_frame_end}),
    .ing_valid         ({ing_lg_valid, ing_hg_valid}),
    .ring_ready        ({ring_lg_ready, ring_hg_ready}),
    .ing_ctx           ({ing_lg_ctx, ing_hg_ctx}),
    .ing_eol           ({ing_lg_eol, ing_hg_eol}),
    .ing_eof           ({ing_lg_eof, ing_hg_eof}),
    .out_frame_done    (out_frame_done),
    .out_done_ctx      (out_done_ctx),
    .stream_silent     ({pair_lg_err[1], pair_hg_err[1]}),
    .pair_state        (pstate),
    .pair_members      (members_q),
    .pair_opening      (opening),
    .pair_missed       (pair_missed),
    .stream_owed       ({u_lg.owed, u_hg.owed}),
    .stream_silent_fire({u_lg.silent_fire, u_hg.silent_fire})
);

bind stn_hdr_ring stn_hdr_formal_ring_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH)
) u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_geometry(regs_geometry),
    .ing_valid    ({ing_lg_valid, ing_hg_valid}),
    .ring_ready   ({ring_lg_ready, ring_hg_ready}),
    .ing_ctx      ({ing_lg_ctx, ing_hg_ctx}),
    .ing_eol      ({ing_lg_eol, ing_hg_eol}),
    .rows_alloc   ({u_lg_store.rows_alloc, u_hg_store.rows_alloc}),
    .rows_done    ({lg_rows_done, hg_rows_done}),
    .rows_released({u_lg_store.rows_released, u_hg_store.rows_released}),
    .row_ctx      ({lg_row_ctx, hg_row_ctx}),
    .ram_write    ({u_lg_store.ram_wr_req, u_hg_store.ram_wr_req}),
    .ram_read     ({u_lg_store.ram_rd_req, u_hg_store.ram_rd_req}),
    .ring_alloc   (sched_alloc),
    .sched_release(sched_release),
    .active       (u_sched.active),
    .stream_mask  (u_sched.stream_mask),
    .plan_mask    (u_sched.plan_mask),
    .stream_ctx   (u_sched.stream_ctx)
);
