bind stn_dm_top stn_dm_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_top_chk (.*);

// PORT CHECKERS OF THE UNITS AND CELLS
bind stn_ring stn_dm_ring_port_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .ROWS            (ROWS),
    .HALF            (HALF),
    .EXT_ALLOC       (EXT_ALLOC)
) u_ring_port_chk (.*);

// Every RAM wrapper of a demosaic build sits in stn_dm_top, because its file list holds no
// other block.
bind stn_ram_sp stn_dm_ram_chk #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (.*);
