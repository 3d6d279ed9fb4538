bind stn_ring_store stn_dm_ring_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .ROWS            (ROWS),
    .HALF            (HALF),
    .PW              (PW),
    .WORD_BEATS      (WORD_BEATS),
    .EXT_ALLOC       (EXT_ALLOC)
) u_ring_chk (.*);
