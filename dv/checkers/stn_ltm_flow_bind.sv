bind stn_ltm_top stn_ltm_flow_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH)
) u_flow_chk (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .ram_wr_req   (u_ring.u_store.ram_wr_req),
    .ram_rd_req   (u_ring.u_store.ram_rd_req),
    .rows_done    (u_ring.rows_done),
    .sched_start  (u_ring.sched_alloc),
    .plan_center  (u_ring.u_sched.plan_center),
    .plan_left    (u_ring.u_sched.plan_left),
    .src_valid    (u_ring.src_valid),
    .ring_ready   (u_ring.ring_ready),
    .src_eol      (u_ring.src_eol),
    .ring_valid   (u_ring.ring_valid),
    .ring_eol     (u_ring.ring_eol),
    .g1_rows_done (u_collapse0.g1_rows_done),
    .gp1_rows_done(u_collapse0.gp1_rows_done),
    .g1_rd_req    (u_collapse0.g1_rd_req),
    .g1_rd_row    (u_collapse0.g1_rd_row),
    .gp1_rd_req   (u_collapse0.gp1_rd_req),
    .gp1_rd_row   (u_collapse0.gp1_rd_row),
    .g1_release   (u_collapse0.g1_release)
);
