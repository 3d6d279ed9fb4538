bind stn_dm_out stn_dm_out_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH)
) u_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ring_issue    (ring_issue),
    .out_credit    (out_credit),
    .chroma_valid  (chroma_valid),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast),
    .out_frame_done(out_frame_done),
    .out_row_flag  (out_row_flag)
);

bind stn_credit_fifo stn_credit_fifo_chk #(
    .DATA_W        (DATA_W),
    .DEPTH         (DEPTH),
    .MAX_ARRAY_BITS(MAX_ARRAY_BITS),
    .LEVEL_W       (LEVEL_W)
) u_fifo_chk (.*);
