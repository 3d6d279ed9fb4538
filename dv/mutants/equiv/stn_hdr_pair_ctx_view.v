// stn_hdr_pair as its readers see it: the answer and expiry contexts only where they are read.
module stn_hdr_pair_ctx_view (
    clk,
    rst_n,
    pair_window,
    ctx_height,
    snap_take,
    snap_config_err,
    snap_ratio_err,
    pair_grant,
    pair_grant_ctx,
    pair_expire,
    pair_expire_ctx,
    pair_waiting,
    pair_ctx_open,
    ing_hg_sof_req,
    regs_hg_sof_ack,
    regs_hg_sof_drop,
    regs_hg_sof_skip,
    regs_hg_sof_ctx,
    regs_hg_frame_end,
    ing_hg_cfg_err,
    ing_hg_valid,
    ring_hg_ready,
    ing_hg_ctx,
    ing_hg_eol,
    ing_hg_eof,
    ing_lg_sof_req,
    regs_lg_sof_ack,
    regs_lg_sof_drop,
    regs_lg_sof_skip,
    regs_lg_sof_ctx,
    regs_lg_frame_end,
    ing_lg_cfg_err,
    ing_lg_valid,
    ring_lg_ready,
    ing_lg_ctx,
    ing_lg_eol,
    ing_lg_eof,
    out_frame_done,
    out_done_ctx,
    pair_hg_err,
    pair_hg_silent_ctx,
    pair_lg_err,
    pair_lg_silent_ctx
);

    `include "stn_hdr_consts.vh"

    localparam PW_W = HDR_PAIR_WINDOW_W;

    input wire clk;
    input wire rst_n;
    input wire [PW_W-1:0] pair_window;
    input wire [NUM_CTX*HEIGHT_W-1:0] ctx_height;
    output wire snap_take;
    input wire snap_config_err;
    input wire snap_ratio_err;
    output wire pair_grant;
    output wire pair_grant_ctx;
    output wire [1:0] pair_expire;
    output wire pair_expire_ctx;
    output wire pair_waiting;
    output wire [NUM_CTX-1:0] pair_ctx_open;
    input wire ing_hg_sof_req;
    output wire regs_hg_sof_ack;
    output wire regs_hg_sof_drop;
    output wire regs_hg_sof_skip;
    output wire regs_hg_sof_ctx;
    output wire regs_hg_frame_end;
    input wire ing_hg_cfg_err;
    input wire ing_hg_valid;
    input wire ring_hg_ready;
    input wire ing_hg_ctx;
    input wire ing_hg_eol;
    input wire ing_hg_eof;
    input wire ing_lg_sof_req;
    output wire regs_lg_sof_ack;
    output wire regs_lg_sof_drop;
    output wire regs_lg_sof_skip;
    output wire regs_lg_sof_ctx;
    output wire regs_lg_frame_end;
    input wire ing_lg_cfg_err;
    input wire ing_lg_valid;
    input wire ring_lg_ready;
    input wire ing_lg_ctx;
    input wire ing_lg_eol;
    input wire ing_lg_eof;
    input wire out_frame_done;
    input wire out_done_ctx;
    output wire [3:0] pair_hg_err;
    output wire pair_hg_silent_ctx;
    output wire [3:0] pair_lg_err;
    output wire pair_lg_silent_ctx;

    // UNIT
    wire unit_hg_sof_ctx;
    wire unit_lg_sof_ctx;
    wire unit_expire_ctx;

    stn_hdr_pair u_pair (
        .clk                (clk),
        .rst_n              (rst_n),
        .pair_window        (pair_window),
        .ctx_height         (ctx_height),
        .snap_take          (snap_take),
        .snap_config_err    (snap_config_err),
        .snap_ratio_err     (snap_ratio_err),
        .pair_grant         (pair_grant),
        .pair_grant_ctx     (pair_grant_ctx),
        .pair_expire        (pair_expire),
        .pair_expire_ctx    (unit_expire_ctx),
        .pair_waiting       (pair_waiting),
        .pair_ctx_open      (pair_ctx_open),
        .ing_hg_sof_req     (ing_hg_sof_req),
        .regs_hg_sof_ack    (regs_hg_sof_ack),
        .regs_hg_sof_drop   (regs_hg_sof_drop),
        .regs_hg_sof_skip   (regs_hg_sof_skip),
        .regs_hg_sof_ctx    (unit_hg_sof_ctx),
        .regs_hg_frame_end  (regs_hg_frame_end),
        .ing_hg_cfg_err     (ing_hg_cfg_err),
        .ing_hg_valid       (ing_hg_valid),
        .ring_hg_ready      (ring_hg_ready),
        .ing_hg_ctx         (ing_hg_ctx),
        .ing_hg_eol         (ing_hg_eol),
        .ing_hg_eof         (ing_hg_eof),
        .ing_lg_sof_req     (ing_lg_sof_req),
        .regs_lg_sof_ack    (regs_lg_sof_ack),
        .regs_lg_sof_drop   (regs_lg_sof_drop),
        .regs_lg_sof_skip   (regs_lg_sof_skip),
        .regs_lg_sof_ctx    (unit_lg_sof_ctx),
        .regs_lg_frame_end  (regs_lg_frame_end),
        .ing_lg_cfg_err     (ing_lg_cfg_err),
        .ing_lg_valid       (ing_lg_valid),
        .ring_lg_ready      (ring_lg_ready),
        .ing_lg_ctx         (ing_lg_ctx),
        .ing_lg_eol         (ing_lg_eol),
        .ing_lg_eof         (ing_lg_eof),
        .out_frame_done     (out_frame_done),
        .out_done_ctx       (out_done_ctx),
        .pair_hg_err        (pair_hg_err),
        .pair_hg_silent_ctx (pair_hg_silent_ctx),
        .pair_lg_err        (pair_lg_err),
        .pair_lg_silent_ctx (pair_lg_silent_ctx)
    );

    // READ CONTEXTS
    // A dropped or skipped frame never uses the context of its answer, so it is hidden there.
    assign regs_hg_sof_ctx = unit_hg_sof_ctx &&
        ((regs_hg_sof_ack && !regs_hg_sof_drop && !regs_hg_sof_skip) || regs_hg_frame_end);
    assign regs_lg_sof_ctx = unit_lg_sof_ctx &&
        ((regs_lg_sof_ack && !regs_lg_sof_drop && !regs_lg_sof_skip) || regs_lg_frame_end);
    assign pair_expire_ctx = unit_expire_ctx && (pair_expire != 2'b00);

endmodule
