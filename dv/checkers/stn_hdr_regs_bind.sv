bind stn_hdr_regs stn_hdr_regs_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT)
) u_regs_chk (
    .*,
    .pair_members    (u_pair.members_q),
    .pair_owes       ({u_pair.u_lg.owe_q, u_pair.u_hg.owe_q}),
    .pair_silent_fire({u_pair.u_lg.silent_fire, u_pair.u_hg.silent_fire})
);
