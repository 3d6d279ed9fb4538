// PORT CHECKER
// The netlist keeps its units as modules without parameters, so the unit checkers cannot be
// bound to them. Only the port checker is bound, to the testbench, whose nets carry the
// block's port names.
bind tb_dm_top stn_dm_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_top_chk (.*);
