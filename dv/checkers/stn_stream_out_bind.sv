bind stn_stream_out stn_stream_out_chk #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH),
    .FLAGS (FLAGS)
) u_out_chk (.*);

bind stn_credit_fifo stn_credit_fifo_chk #(
    .DATA_W        (DATA_W),
    .DEPTH         (DEPTH),
    .MAX_ARRAY_BITS(MAX_ARRAY_BITS),
    .LEVEL_W       (LEVEL_W)
) u_fifo_chk (.*);
