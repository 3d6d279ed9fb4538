// PORT CHECKER
// A netlist has no parameters and no inner units, so only the port checker is bound, to the
// testbench, whose nets carry the block's port names. The frame-start request is inside the
// netlist, so the checker takes each snapshot at the edge after the start beat's acceptance.
bind tb_top stn_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .SEARCH_RANGE    (SEARCH_RANGE),
    .MAX_READS       (MAX_READS),
    .ADDR_WIDTH      (ADDR_WIDTH),
    .FRAME_REQUEST   (0)
) u_top_chk (
    .*,
    .frame_request(1'b0)
);
