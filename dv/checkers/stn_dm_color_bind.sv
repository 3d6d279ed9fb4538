bind stn_dm_green stn_dm_color_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .LATENCY         (LATENCY)
) u_color_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (ring_valid),
    .in_ctx    (ring_ctx),
    .in_sof    (ring_sof),
    .in_sol    (ring_sol),
    .in_eol    (ring_eol),
    .in_eof    (ring_eof),
    .in_flag   (ring_flag),
    .out_valid (green_valid),
    .out_ctx   (green_ctx),
    .out_sof   (green_sof),
    .out_eol   (green_eol),
    .out_eof   (green_eof),
    .out_flag  (green_flag),
    .stat_valid(green_stat_valid),
    .stat_h    (green_stat_h),
    .stat_v    (green_stat_v)
);

bind stn_dm_rb stn_dm_color_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .LATENCY         (LATENCY)
) u_color_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (ring_valid),
    .in_ctx    (ring_ctx),
    .in_sof    (ring_sof),
    .in_sol    (ring_sol),
    .in_eol    (ring_eol),
    .in_eof    (ring_eof),
    .in_flag   (ring_flag),
    .out_valid (rb_valid),
    .out_ctx   (rb_ctx),
    .out_sof   (rb_sof),
    .out_eol   (rb_eol),
    .out_eof   (rb_eof),
    .out_flag  (rb_flag),
    .stat_valid(rb_valid),
    .stat_h    ({PIXELS_PER_CLOCK{1'b0}}),
    .stat_v    ({PIXELS_PER_CLOCK{1'b0}})
);
