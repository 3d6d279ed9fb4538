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
