// PORT CHECKER
// The netlist keeps its units as modules without parameters, so the unit checkers cannot be
// bound to them. Only the port checker is bound, to the testbench, whose nets carry the
// block's port names. The frame-start request is taken from the kept ingress by its port.
bind tb_dm_top stn_dm_top_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_top_chk (
    .*,
    .ing_sof_req(u_dut.u_ingress.ing_sof_req)
);
