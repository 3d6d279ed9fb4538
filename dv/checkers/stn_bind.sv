bind stn_top stn_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .SEARCH_RANGE    (SEARCH_RANGE),
    .MAX_READS       (MAX_READS),
    .ADDR_WIDTH      (ADDR_WIDTH)
) u_top_chk (
    .*,
    .frame_request(ing_sof_req)
);

bind stn_top stn_top_flush_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .SEARCH_RANGE    (SEARCH_RANGE),
    .MAX_READS       (MAX_READS),
    .ADDR_WIDTH      (ADDR_WIDTH)
) u_flush_chk (
    .*,
    .rst_n             (rst_sync_n),
    .fetch_rows_started(u_refrd.rows_started),
    .ref_rows_started  (u_band.ref_rows_started),
    .regs_ctx_busy     (u_regs.ctx_busy)
);

// VECTOR MONITOR
bind stn_me stn_vec_mon #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .SEARCH_RANGE    (SEARCH_RANGE),
    .ADDR_WIDTH      (ADDR_WIDTH)
) u_vec_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .band_vec_raddr(band_vec_raddr),
    .me_vec_rdata  (me_vec_rdata),
    .me_vec_rows   (me_vec_rows),
    .band_vec_done (band_vec_done)
);

// UNIT CHECKERS
bind stn_me stn_me_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .SEARCH_RANGE    (SEARCH_RANGE),
    .ADDR_WIDTH      (ADDR_WIDTH)
) u_me_chk (
    .*,
    .rp_build_valid(u_ref.me_valid_s1),
    .me_rp_used    (u_ctrl.me_rp_used),
    .me_state      (u_ctrl.me_state)
);

bind stn_band stn_band_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .SEARCH_RANGE    (SEARCH_RANGE),
    .ADDR_WIDTH      (ADDR_WIDTH)
) u_band_chk (
    .*,
    .ref_wr_valid(u_ref.wr_valid_s1),
    .mc_state    (u_mc.state)
);

// CONCURRENT FORMS OF THE FORMAL PROPERTIES
bind stn_fifo stn_formal_fifo_chk #(
    .DATA_W (DATA_W),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_formal_chk (.*);

bind stn_refrd_ar stn_formal_ar_chk #(
    .MAX_READS (MAX_READS),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_formal_chk (.*);

bind stn_wr stn_formal_wr_chk #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_formal_chk (.*);
