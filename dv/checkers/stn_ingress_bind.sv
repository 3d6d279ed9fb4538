bind stn_ingress stn_ingress_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .PIXEL_W         (PIXEL_W)
) u_ingress_chk (
    .*,
    .idle_granted((fstate == F_IDLE) && frame_head && (req_state == R_GRANT) && !grant_drop_q)
);
