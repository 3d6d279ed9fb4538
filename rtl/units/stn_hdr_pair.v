// Pairing of the HG and LG frames: opening, joining, expiry, late partners and the two frame contexts.
module stn_hdr_pair (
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
    localparam HG = 0;
    localparam LG = 1;

    // PAIR STATES
    localparam [1:0] P_IDLE = 2'd0;  // no pair waits
    localparam [1:0] P_CHECK = 2'd1;  // snapshot taken, legality known
    localparam [1:0] P_CTX = 2'd2;  // legal, waiting for the next context
    localparam [1:0] P_WINDOW = 2'd3;  // answered, waiting for the partner

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [PW_W-1:0] pair_window;
    input wire [NUM_CTX*HEIGHT_W-1:0] ctx_height;
    output wire snap_take;  // copy the shadowed registers at the end of this cycle
    input wire snap_config_err;
    input wire snap_ratio_err;
    output wire pair_grant;  // load context pair_grant_ctx from the snapshot
    output wire pair_grant_ctx;
    output wire [1:0] pair_expire;  // stream absent from a legal pair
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
    output wire [3:0] pair_hg_err;  // {RATIO_ERR, CONFIG_ERR, SILENT, PAIR_MISSED}
    output wire pair_hg_silent_ctx;
    output wire [3:0] pair_lg_err;
    output wire pair_lg_silent_ctx;

    // REQUESTS
    wire [1:0] req = {ing_lg_sof_req, ing_hg_sof_req};
    wire [1:0] ack = {regs_lg_sof_ack, regs_hg_sof_ack};
    wire [HEIGHT_W-1:0] rows_hg;
    wire [HEIGHT_W-1:0] rows_lg;

    reg [1:0] pstate;
    reg [1:0] decided_q;  // request classified, answer not yet given
    reg [1:0] members_q;
    reg drop_q;
    reg [1:0] reason_q;  // {ratio, geometry} of a dropped pair
    reg pair_ctx_q;
    reg [PW_W-1:0] count_q;  // window count n
    reg next_ctx_q;
    reg [NUM_CTX-1:0] ctx_open_q;
    reg newest_ctx_q;
    reg [1:0] absent_q;  // streams absent from the newest legal pair

    wire active = (pstate != P_IDLE);
    wire window_open = (pstate != P_WINDOW) || (count_q <= pair_window);
    wire [HEIGHT_W-1:0] newest_height = ctx_height[newest_ctx_q*HEIGHT_W+:HEIGHT_W];
    wire [HEIGHT_W-1:0] half_height = newest_height >> 1;
    wire [1:0] few_rows = {rows_hg < half_height, rows_lg < half_height};

    // CLASSIFICATION
    // The opener of a waiting pair is not eligible, so its next request is
    // decided in the first cycle after the wait ends.
    wire [1:0] eligible = req & ~decided_q & ~({2{active}} & members_q);
    wire [1:0] joining = eligible & {2{active && window_open}} & ~members_q;
    wire [1:0] late_skip = eligible & {2{!active}} & absent_q & few_rows;
    wire [1:0] opening = eligible & {2{!active}} & ~late_skip;

    // ANSWERS
    wire [1:0] members_all = members_q | joining;
    wire snap_legal = !snap_config_err && !snap_ratio_err;

    // The opening answer never waits for a padded frame. A stream that owes one
    // still has its previous frame open, which holds the other stream to at
    // most three rows of the newest pair, so its request is a late partner.
    wire drop_fire = (pstate == P_CHECK) && !snap_legal;
    wire grant_fire = (pstate == P_CTX) && !ctx_open_q[next_ctx_q];
    wire open_fire = drop_fire || grant_fire;
    wire window_join = (pstate == P_WINDOW) && (joining != 2'b00);
    wire expire_fire = (pstate == P_WINDOW) && (joining == 2'b00) && (count_q >= pair_window);

    wire [1:0] ans_set = ({2{open_fire}} & members_all) | ({2{pstate == P_WINDOW}} & joining) | late_skip;
    wire ans_drop = drop_fire || ((pstate == P_WINDOW) && drop_q);
    wire ans_ctx = grant_fire ? next_ctx_q : pair_ctx_q;
    wire [1:0] ans_reason = drop_fire ? {snap_ratio_err, snap_config_err} : reason_q;

    assign snap_take = (pstate == P_IDLE) && (opening != 2'b00);
    assign pair_grant = grant_fire;
    assign pair_grant_ctx = next_ctx_q;
    assign pair_expire = {2{expire_fire && !drop_q}} & ~members_q;

    // A stream absent from a dropped pair owes no frame but is still reported.
    wire [1:0] pair_missed = {2{expire_fire}} & ~members_q;
    assign pair_expire_ctx = pair_ctx_q;
    assign pair_waiting = active && (members_q != 2'b11);
    assign pair_ctx_open = ctx_open_q;

    // PAIR STATE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pstate     <= P_IDLE;
            decided_q  <= 2'b00;
            members_q  <= 2'b00;
            drop_q     <= 1'b0;
            reason_q   <= 2'b00;
            pair_ctx_q <= 1'b0;
            count_q    <= {PW_W{1'b0}};
        end else begin
            decided_q <= (decided_q | joining | late_skip | opening) & ~ack;

            case (pstate)
                P_IDLE: begin
                    if (opening != 2'b00) begin
                        pstate    <= P_CHECK;
                        members_q <= opening;
                    end
                end

                P_CHECK: begin
                    members_q <= members_all;
                    if (snap_legal) begin
                        pstate <= P_CTX;
                    end else begin
                        pstate   <= (members_all == 2'b11) ? P_IDLE : P_WINDOW;
                        drop_q   <= 1'b1;
                        reason_q <= {snap_ratio_err, snap_config_err};
                        count_q  <= {PW_W{1'b0}};
                    end
                end

                P_CTX: begin
                    members_q <= members_all;
                    if (grant_fire) begin
                        pstate     <= (members_all == 2'b11) ? P_IDLE : P_WINDOW;
                        drop_q     <= 1'b0;
                        pair_ctx_q <= next_ctx_q;
                        count_q    <= {PW_W{1'b0}};
                    end
                end

                default: begin
                    if (window_join || expire_fire) begin
                        pstate <= P_IDLE;
                    end
                    count_q <= count_q + 1'b1;
                end
            endcase
        end
    end

    // CONTEXTS AND THE NEWEST PAIR
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            next_ctx_q   <= 1'b0;
            ctx_open_q   <= {NUM_CTX{1'b0}};
            newest_ctx_q <= 1'b0;
            absent_q     <= 2'b00;
        end else begin
            if (grant_fire) begin
                next_ctx_q             <= !next_ctx_q;
                ctx_open_q[next_ctx_q] <= 1'b1;
                newest_ctx_q           <= next_ctx_q;
                absent_q               <= 2'b00;
            end else begin
                absent_q <= absent_q | pair_expire;
            end
            if (out_frame_done) begin
                ctx_open_q[out_done_ctx] <= 1'b0;
            end
        end
    end

    // STREAMS
    wire hg_held = ing_hg_valid && !ring_hg_ready;
    wire lg_held = ing_lg_valid && !ring_lg_ready;

    stn_hdr_pair_stream u_hg (
        .clk              (clk),
        .rst_n            (rst_n),
        .pair_window      (pair_window),
        .ans_set          (ans_set[HG]),
        .ans_drop         (ans_drop),
        .ans_skip         (late_skip[HG]),
        .ans_ctx          (ans_ctx),
        .ans_reason       (ans_reason),
        .expire           (pair_expire[HG]),
        .expire_ctx       (pair_ctx_q),
        .missed           (pair_missed[HG]),
        .newest_ctx       (newest_ctx_q),
        .rows_clear       (grant_fire),
        .regs_sof_ack     (regs_hg_sof_ack),
        .regs_sof_drop    (regs_hg_sof_drop),
        .regs_sof_skip    (regs_hg_sof_skip),
        .regs_sof_ctx     (regs_hg_sof_ctx),
        .regs_frame_end   (regs_hg_frame_end),
        .ing_cfg_err      (ing_hg_cfg_err),
        .ing_valid        (ing_hg_valid),
        .ring_ready       (ring_hg_ready),
        .ing_ctx          (ing_hg_ctx),
        .ing_eol          (ing_hg_eol),
        .ing_eof          (ing_hg_eof),
        .other_held       (lg_held),
        .stream_rows      (rows_hg),
        .stream_err       (pair_hg_err),
        .stream_silent_ctx(pair_hg_silent_ctx)
    );

    stn_hdr_pair_stream u_lg (
        .clk              (clk),
        .rst_n            (rst_n),
        .pair_window      (pair_window),
        .ans_set          (ans_set[LG]),
        .ans_drop         (ans_drop),
        .ans_skip         (late_skip[LG]),
        .ans_ctx          (ans_ctx),
        .ans_reason       (ans_reason),
        .expire           (pair_expire[LG]),
        .expire_ctx       (pair_ctx_q),
        .missed           (pair_missed[LG]),
        .newest_ctx       (newest_ctx_q),
        .rows_clear       (grant_fire),
        .regs_sof_ack     (regs_lg_sof_ack),
        .regs_sof_drop    (regs_lg_sof_drop),
        .regs_sof_skip    (regs_lg_sof_skip),
        .regs_sof_ctx     (regs_lg_sof_ctx),
        .regs_frame_end   (regs_lg_frame_end),
        .ing_cfg_err      (ing_lg_cfg_err),
        .ing_valid        (ing_lg_valid),
        .ring_ready       (ring_lg_ready),
        .ing_ctx          (ing_lg_ctx),
        .ing_eol          (ing_lg_eol),
        .ing_eof          (ing_lg_eof),
        .other_held       (hg_held),
        .stream_rows      (rows_lg),
        .stream_err       (pair_lg_err),
        .stream_silent_ctx(pair_lg_silent_ctx)
    );

endmodule
