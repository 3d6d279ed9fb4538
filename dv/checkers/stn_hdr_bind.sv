bind stn_hdr_top stn_hdr_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_top_chk (.*);

// UNIT CHECKERS
// The checkers of the units (output FIFO, row RAM accesses, ring occupancy per stream) are
// bound below, next to the unit they watch.
