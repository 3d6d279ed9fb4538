bind stn_dm_regs stn_dm_formal_regs_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_formal_chk (.*);

bind stn_credit_fifo stn_dm_formal_fifo_chk #(
    .DATA_W (DATA_W),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_formal_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_reserve(in_reserve),
    .in_credit (in_credit),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .level     (level),
    .free_count(free_count)
);

bind stn_ring stn_dm_formal_ring_chk #(
    .ROWS(ROWS),
    .HALF(HALF)
) u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ring_alloc   (ring_alloc),
    .ram_write    (u_store.ram_wr_req),
    .ram_read     (u_store.ram_rd_req),
    .row_complete (u_store.row_complete),
    .complete_slot(u_store.wr_slot_s1),
    .rows_alloc   (u_store.rows_alloc),
    .rows_done    (rows_done),
    .rows_released(u_store.rows_released),
    .sched_release(sched_release),
    .active       (u_sched.active),
    .stream_mask  (u_sched.stream_mask),
    .plan_mask    (u_sched.plan_mask),
    .plan_slot    (u_sched.plan_slot),
    .plan_below   (u_sched.plan_below)
);
