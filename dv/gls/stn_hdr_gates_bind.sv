// PORT CHECKER
// The netlist keeps its units as modules without parameters, so the unit checkers cannot be
// bound to them. Only the port checker is bound, to the testbench, which names the HG stream
// s_axis as the shared bench code does.
bind tb_hdr_top stn_hdr_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_top_chk (
    .s_hg_axis_tvalid(s_axis_tvalid),
    .s_hg_axis_tready(s_axis_tready),
    .s_hg_axis_tdata (s_axis_tdata),
    .s_hg_axis_tuser (s_axis_tuser),
    .s_hg_axis_tlast (s_axis_tlast),
    .*
);
