// Invariants of stn_hdr_regs: frame-start answers, pairing windows, frame ends, contexts and W1C status.
module stn_hdr_regs_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    clk,
    rst_n,
    psel,
    penable,
    pready,
    pslverr,
    regs_cfg,
    pair_window_q,
    ing_hg_sof_req,
    regs_hg_sof_ack,
    regs_hg_sof_drop,
    regs_hg_sof_skip,
    regs_hg_sof_ctx,
    regs_hg_frame_end,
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
    ing_lg_valid,
    ring_lg_ready,
    ing_lg_ctx,
    ing_lg_eol,
    ing_lg_eof,
    pair_grant,
    pair_grant_ctx,
    pair_waiting,
    pair_members,
    pair_owes,
    pair_expire,
    pair_silent_fire,
    snap_take,
    out_frame_done,
    out_done_ctx,
    irq_event,
    irq_clear,
    irq_status_q,
    err_event,
    err_clear,
    err_status_q,
    irq_frame_done,
    irq_error
);

    `include "stn_hdr_defs.vh"

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire psel;
    input wire penable;
    input wire pready;
    input wire pslverr;
    input wire [2*HDR_CFG_W-1:0] regs_cfg;
    input wire [HDR_PAIR_WINDOW_W-1:0] pair_window_q;
    input wire ing_hg_sof_req;
    input wire regs_hg_sof_ack;
    input wire regs_hg_sof_drop;
    input wire regs_hg_sof_skip;
    input wire regs_hg_sof_ctx;
    input wire regs_hg_frame_end;
    input wire ing_hg_valid;
    input wire ring_hg_ready;
    input wire ing_hg_ctx;
    input wire ing_hg_eol;
    input wire ing_hg_eof;
    input wire ing_lg_sof_req;
    input wire regs_lg_sof_ack;
    input wire regs_lg_sof_drop;
    input wire regs_lg_sof_skip;
    input wire regs_lg_sof_ctx;
    input wire regs_lg_frame_end;
    input wire ing_lg_valid;
    input wire ring_lg_ready;
    input wire ing_lg_ctx;
    input wire ing_lg_eol;
    input wire ing_lg_eof;
    input wire pair_grant;
    input wire pair_grant_ctx;
    input wire pair_waiting;
    input wire [1:0] pair_members;
    input wire [1:0] pair_owes;
    input wire [1:0] pair_expire;
    input wire [1:0] pair_silent_fire;
    input wire snap_take;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire [1:0] irq_event;
    input wire [1:0] irq_clear;
    input wire [1:0] irq_status_q;
    input wire [15:0] err_event;
    input wire [15:0] err_clear;
    input wire [15:0] err_status_q;
    input wire irq_frame_done;
    input wire irq_error;

    localparam PW_W = HDR_PAIR_WINDOW_W;
    localparam ANSWER_BOUND = 3;  // clocks from an unhindered request to its answer

    // STREAM VECTORS (bit 0 HG, bit 1 LG)
    wire [1:0] req = {ing_lg_sof_req, ing_hg_sof_req};
    wire [1:0] ack = {regs_lg_sof_ack, regs_hg_sof_ack};
    wire [1:0] drop = {regs_lg_sof_drop, regs_hg_sof_drop};
    wire [1:0] skip = {regs_lg_sof_skip, regs_hg_sof_skip};
    wire [1:0] ack_ctx = {regs_lg_sof_ctx, regs_hg_sof_ctx};
    wire [1:0] frame_end = {regs_lg_frame_end, regs_hg_frame_end};
    wire [1:0] beat = {ing_lg_valid && ring_lg_ready, ing_hg_valid && ring_hg_ready};
    wire [1:0] held = {ing_lg_valid && !ring_lg_ready, ing_hg_valid && !ring_hg_ready};
    wire [1:0] valid = {ing_lg_valid, ing_hg_valid};
    wire [1:0] beat_ctx = {ing_lg_ctx, ing_hg_ctx};
    wire [1:0] row_end = beat & {ing_lg_eol, ing_hg_eol};
    wire [1:0] frame_last = beat & {ing_lg_eof, ing_hg_eof};
    wire [1:0] grant_ack = ack & ~drop & ~skip;

    // CONTEXTS FROM THE GRANTS
    reg [1:0] ctx_open_q;
    reg next_q;
    reg newest_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx_open_q <= 2'b00;
            next_q     <= 1'b0;
            newest_q   <= 1'b0;
        end else begin
            if (pair_grant) begin
                ctx_open_q[pair_grant_ctx] <= 1'b1;
                next_q <= !pair_grant_ctx;
                newest_q <= pair_grant_ctx;
            end
            if (out_frame_done) begin
                ctx_open_q[out_done_ctx] <= 1'b0;
            end
        end
    end

    wire [HEIGHT_W-1:0] newest_height = regs_cfg[newest_q*HDR_CFG_W+HDR_CFG_HEIGHT_LSB+:HEIGHT_W];

    // PAIR WINDOW FROM THE ANSWERS
    // A pair answered for one stream waits for the other one until the
    // window count passes PAIR_WINDOW.
    reg window_q;
    reg window_member_q;
    reg [PW_W:0] count_q;
    wire window_end = window_q && (count_q >= {1'b0, pair_window_q});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            window_q        <= 1'b0;
            window_member_q <= 1'b0;
            count_q         <= {(PW_W + 1) {1'b0}};
        end else begin
            count_q <= count_q + 1'b1;
            if (window_q && ((ack & ~skip) != 2'b00) && !ack[window_member_q]) begin
                window_q <= 1'b0;
            end else if (window_end) begin
                window_q <= 1'b0;
            end else if (!window_q && ((ack & ~skip) == 2'b01 || (ack & ~skip) == 2'b10)) begin
                window_q        <= 1'b1;
                window_member_q <= ack[1];
                count_q         <= {(PW_W + 1) {1'b0}} + 1'b1;
            end
        end
    end

    // PER-STREAM TRACKING
    reg [1:0] in_window_q;  // the pending request was high inside a window or before it
    reg [1:0] open_q[0:1];  // open frames per stream
    reg [HEIGHT_W-1:0] rows_q[0:1];  // rows of the newest pair
    reg [HEIGHT_W-1:0] rows_at_req_q[0:1];  // the other stream's rows when the request rose
    reg [PW_W:0] silence_q[0:1];
    reg [3:0] wait_q[0:1];
    reg [1:0] req_q;

    integer s;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_window_q <= 2'b00;
            req_q       <= 2'b00;
            for (s = 0; s < 2; s = s + 1) begin
                open_q[s]        <= 2'd0;
                rows_q[s]        <= {HEIGHT_W{1'b0}};
                rows_at_req_q[s] <= {HEIGHT_W{1'b0}};
                silence_q[s]     <= {(PW_W + 1) {1'b0}};
                wait_q[s]        <= 4'd0;
            end
        end else begin
            req_q <= req;
            for (s = 0; s < 2; s = s + 1) begin
                if (ack[s]) begin
                    in_window_q[s] <= 1'b0;
                end else if (req[s] && (!window_q || (count_q <= {1'b0, pair_window_q}))) begin
                    in_window_q[s] <= 1'b1;
                end

                open_q[s] <= open_q[s] + (grant_ack[s] || (frame_end[s] && (open_q[s] == 2'd0))) - frame_last[s];

                if (pair_grant) begin
                    rows_q[s] <= {HEIGHT_W{1'b0}};
                end else if (row_end[s] && (beat_ctx[s] == newest_q)) begin
                    rows_q[s] <= rows_q[s] + 1'b1;
                end
                if (req[s] && !req_q[s]) begin
                    rows_at_req_q[s] <= rows_q[1-s];
                end

                if ((open_q[s] != 2'd0) && !valid[s] && held[1-s] && !frame_end[s]) begin
                    silence_q[s] <= silence_q[s] + 1'b1;
                end else begin
                    silence_q[s] <= {(PW_W + 1) {1'b0}};
                end

                if (!req[s] || ack[s] || (ctx_open_q == 2'b11) || (pair_owes != 2'b00) ||
                    pair_silent_fire[s] || (pair_waiting && pair_members[s])) begin
                    wait_q[s] <= 4'd0;
                end else if (wait_q[s] != 4'hF) begin
                    wait_q[s] <= wait_q[s] + 1'b1;
                end
            end
        end
    end

    // FRAME-START ANSWERS
    genvar g;
    generate
        for (g = 0; g < 2; g = g + 1) begin : g_stream
            a_ack_req :
            assert property (@(posedge clk) disable iff (!rst_n) ack[g] |-> req[g])
            else $error("stream %0d: answer without a request", g);

            a_ack_pulse :
            assert property (@(posedge clk) disable iff (!rst_n) ack[g] |=> !ack[g])
            else $error("stream %0d: answer longer than one cycle", g);

            a_skip_ack :
            assert property (@(posedge clk) disable iff (!rst_n) skip[g] |-> ack[g] && !drop[g])
            else $error("stream %0d: skip without an answer or with a drop", g);

            a_drop_ack :
            assert property (@(posedge clk) disable iff (!rst_n) drop[g] |-> ack[g])
            else $error("stream %0d: drop without an answer", g);

            a_answer_bound :
            assert property (@(posedge clk) disable iff (!rst_n) (wait_q[g] >= ANSWER_BOUND) |-> ack[g])
            else $error("stream %0d: request unanswered for %0d clocks with a context free", g, wait_q[g]);

            a_no_ack_owed_end :
            assert property (@(posedge clk) disable iff (!rst_n) ack[g] |-> !$past(pair_owes[g]) && !frame_end[g])
            else $error("stream %0d: answer while a frame end is owed", g);

            // PAIRING
            a_join_window :
            assert property (@(posedge clk) disable iff (!rst_n)
                window_q && (window_member_q != g) && ack[g] && !skip[g] |-> in_window_q[g])
            else $error("stream %0d: joined a pair after its window", g);

            a_late_skip :
            assert property (@(posedge clk) disable iff (!rst_n) skip[g] |-> (rows_at_req_q[g] < (newest_height >> 1)))
            else $error("stream %0d: late frame skipped after H/2 rows of the other stream", g);

            a_frame_end_no_open :
            assert property (@(posedge clk) disable iff (!rst_n) frame_end[g] && (open_q[g] == 2'd0) |-> $past(
                pair_owes[g] || pair_expire[g]
            ))
            else $error("stream %0d: whole frame padded that no absent pair owed", g);

            a_owed_end_no_open :
            assert property (@(posedge clk) disable iff (!rst_n) frame_end[g] && !$past(
                pair_silent_fire[g]
            ) |-> (open_q[g] == 2'd0))
            else $error("stream %0d: owed frame end while a frame of it was open", g);

            // The count of the previous clock is kept in a register of its own instead of
            // $past, which not every simulator takes on an element of an unpacked array.
            reg [PW_W:0] silence_past_q;

            always @(posedge clk) silence_past_q <= silence_q[g];

            a_silent_end :
            assert property (@(posedge clk) disable iff (!rst_n) frame_end[g] && (open_q[g] != 2'd0) |->
                (silence_past_q + 1'b1 >= {1'b0, pair_window_q}))
            else $error("stream %0d: open frame ended before PAIR_WINDOW silent clocks", g);

            a_row_after_grant :
            assert property (@(posedge clk) disable iff (!rst_n)
                beat[g] |-> (open_q[g] != 2'd0) && ctx_open_q[beat_ctx[g]])
            else $error("stream %0d: row written without a granted or padded frame", g);

            c_skip :
            cover property (@(posedge clk) disable iff (!rst_n) skip[g]);

            c_silent_end :
            cover property (@(posedge clk) disable iff (!rst_n) frame_end[g] && (open_q[g] != 2'd0));

            c_absent_pad :
            cover property (@(posedge clk) disable iff (!rst_n) frame_end[g] && (open_q[g] == 2'd0));

            c_join_at_window :
            cover property (@(posedge clk) disable iff (!rst_n)
                window_q && (window_member_q != g) && req[g] && (count_q == {1'b0, pair_window_q}));
        end
    endgenerate

    // The pair logic has no wait for a frame end owed by an opening stream.
    a_opener_owes_none :
    assert property (@(posedge clk) disable iff (!rst_n) snap_take |=> (pair_members & pair_owes) == 2'b00)
    else $error("a stream opened a pair while it owed a frame end");

    // CONTEXTS
    a_turn :
    assert property (@(posedge clk) disable iff (!rst_n) pair_grant |-> (pair_grant_ctx == next_q))
    else $error("pair took context %0d out of turn", pair_grant_ctx);

    a_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n) pair_grant |-> !ctx_open_q[pair_grant_ctx])
    else $error("pair took context %0d while it was open", pair_grant_ctx);

    a_close_open :
    assert property (@(posedge clk) disable iff (!rst_n) out_frame_done |-> ctx_open_q[out_done_ctx])
    else $error("context %0d closed while it was not open", out_done_ctx);

    a_grant_ctx :
    assert property (@(posedge clk) disable iff (!rst_n)
        (grant_ack != 2'b00) |-> ctx_open_q[grant_ack[0] ? regs_hg_sof_ctx : regs_lg_sof_ctx])
    else $error("frame granted a context that is not open");

    genvar c;
    generate
        for (c = 0; c < 2; c = c + 1) begin : g_ctx
            a_ctx_stable :
            assert property (@(posedge clk) disable iff (!rst_n) ctx_open_q[c] && $past(
                ctx_open_q[c]
            ) && $past(
                rst_n
            ) |-> $stable(
                regs_cfg[c*HDR_CFG_W+:HDR_CFG_W]
            ))
            else $error("context %0d changed while its pair was open", c);
        end
    endgenerate

    // W1C STATUS
    genvar b;
    generate
        for (b = 0; b < 2; b = b + 1) begin : g_irq
            a_irq_set_wins :
            assert property (@(posedge clk) disable iff (!rst_n) irq_event[b] |=> irq_status_q[b])
            else $error("IRQ_STATUS bit %0d lost a raise", b);

            a_irq_clear :
            assert property (@(posedge clk) disable iff (!rst_n) irq_clear[b] && !irq_event[b] |=> !irq_status_q[b])
            else $error("IRQ_STATUS bit %0d not cleared", b);

            c_irq_collision :
            cover property (@(posedge clk) disable iff (!rst_n) irq_clear[b] && irq_event[b]);
        end
        for (b = 0; b < 16; b = b + 1) begin : g_err
            a_err_set_wins :
            assert property (@(posedge clk) disable iff (!rst_n) err_event[b] |=> err_status_q[b])
            else $error("ERR_STATUS bit %0d lost a raise", b);

            a_err_clear :
            assert property (@(posedge clk) disable iff (!rst_n) err_clear[b] && !err_event[b] |=> !err_status_q[b])
            else $error("ERR_STATUS bit %0d not cleared", b);
        end
    endgenerate

    // Flops held in reset from time zero see no falling edge and clear only at the first clock
    // edge, so the check starts after that edge.
    bit clocked = 0;
    always @(posedge clk) clocked <= 1'b1;

    a_irq_masked_reset :
    assert property (@(posedge clk) clocked && !rst_n |-> !irq_frame_done && !irq_error)
    else $error("interrupt high in reset");

    a_pready_reset :
    assert property (@(posedge clk) pready == rst_n)
    else $error("pready differs from the synchronized reset");

    a_slverr_access :
    assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
    else $error("pslverr outside an access cycle");

    // COVERS
    c_both_open_together :
    cover property (@(posedge clk) disable iff (!rst_n) grant_ack == 2'b11);

    c_drop_partner :
    cover property (@(posedge clk) disable iff (!rst_n) window_q && (ack & drop & ~skip) != 2'b00 && !ack[window_member_q]);

    c_ctx_wait :
    cover property (@(posedge clk) disable iff (!rst_n) (ctx_open_q == 2'b11) && (req != 2'b00));

    c_read_at_close :
    cover property (@(posedge clk) disable iff (!rst_n) out_frame_done && psel && !penable);

    c_err_collision :
    cover property (@(posedge clk) disable iff (!rst_n) (err_clear & err_event) != 16'd0);

endmodule
