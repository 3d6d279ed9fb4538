bind stn_dm_ring stn_dm_ring_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .ROWS            (ROWS),
    .HALF            (HALF),
    .PW              (PW),
    .EXT_ALLOC       (EXT_ALLOC)
) u_ring_chk (.*);
