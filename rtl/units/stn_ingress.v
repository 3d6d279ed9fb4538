// Input framing: frame-start handshake and regeneration of exactly W x H pixels per frame.
module stn_ingress #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32,
    parameter PIXEL_W          = 12
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    regs_geometry,
    ing_sof_req,
    ing_sof_missing,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_skip,
    regs_sof_ctx,
    regs_frame_end,
    ing_valid,
    band_ready,
    ing_data,
    ing_ctx,
    ing_sof,
    ing_eol,
    ing_eof,
    ing_flag,
    ing_pad,
    ing_err,
    ing_err_ctx,
    ing_cfg_err,
    ing_in_frame
);

    `include "stn_defs.vh"

    localparam STREAM_W = PIXELS_PER_CLOCK * PIXEL_W;  // beat width, BEAT_W at 12-bit pixels
    localparam SKID_DEPTH = 16;
    localparam SKID_W = STREAM_W + 2;
    localparam LEVEL_W = $clog2(SKID_DEPTH + 1);
    localparam COL_W = GROUP_AW;
    localparam PPC_SHIFT = $clog2(PPC);

    // FRAME STATES
    localparam [2:0] F_IDLE = 3'd0;  // no open frame, the head beat starts the next one
    localparam [2:0] F_RUN = 3'd1;
    localparam [2:0] F_PAD = 3'd2;  // zero pixels to the end of a short row
    localparam [2:0] F_FILL = 3'd3;  // zero rows after an early start of frame
    localparam [2:0] F_DISCARD = 3'd4;  // long row, skip to tlast or tuser
    localparam [2:0] F_DROP = 3'd5;  // illegal frame, skip to tuser

    // REQUEST STATES
    localparam [1:0] R_NONE = 2'd0;
    localparam [1:0] R_REQ = 2'd1;
    localparam [1:0] R_GRANT = 2'd2;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire s_axis_tvalid;
    output wire s_axis_tready;
    input wire [STREAM_W-1:0] s_axis_tdata;
    input wire s_axis_tuser;
    input wire s_axis_tlast;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    output wire ing_sof_req;
    output reg ing_sof_missing;
    input wire regs_sof_ack;
    input wire regs_sof_drop;
    input wire regs_sof_skip;
    input wire regs_sof_ctx;
    input wire regs_frame_end;
    output reg ing_valid;
    input wire band_ready;
    output reg [STREAM_W-1:0] ing_data;
    output reg ing_ctx;
    output reg ing_sof;
    output reg ing_eol;
    output reg ing_eof;
    output reg ing_flag;
    output reg ing_pad;  // zeros put in by the ingress, always a row's last beats
    output reg [3:0] ing_err;
    output reg ing_err_ctx;
    output reg ing_cfg_err;
    output wire ing_in_frame;

    // SKID FIFO
    wire skid_in_ready;
    wire head_valid;
    wire head_pop;
    wire [SKID_W-1:0] head_word;
    wire [LEVEL_W-1:0] skid_level;

    assign s_axis_tready = rst_n && skid_in_ready;
    wire push = s_axis_tvalid && s_axis_tready;

    stn_fifo #(
        .DATA_W(SKID_W),
        .DEPTH (SKID_DEPTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (s_axis_tvalid && rst_n),
        .in_ready (skid_in_ready),
        .in_data  ({s_axis_tuser, s_axis_tlast, s_axis_tdata}),
        .out_valid(head_valid),
        .out_ready(head_pop),
        .out_data (head_word),
        .level    (skid_level)
    );

    wire head_tuser = head_word[STREAM_W+1];
    wire head_tlast = head_word[STREAM_W];
    wire [STREAM_W-1:0] head_data = head_word[STREAM_W-1:0];

    // INPUT-SIDE DISCARD
    // Pops every head beat up to the next tuser, apart from the frame state,
    // so that a frame ended or skipped by the pairing keeps tready high.
    reg in_discard_q;
    reg skip_beat_q;  // the skipped tuser beat is still ahead

    wire discard_end = in_discard_q && head_valid && head_tuser && !skip_beat_q;
    wire discard_pop = in_discard_q && head_valid && !discard_end;
    wire frame_head = head_valid && (!in_discard_q || discard_end);

    // FIFO CONTENT TRACKING
    reg [LEVEL_W-1:0] sof_count;  // tuser beats held in the FIFO
    reg [LEVEL_W-1:0] tlast_count;  // tlast beats held in the FIFO
    reg last_push_tlast;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sof_count       <= {LEVEL_W{1'b0}};
            tlast_count     <= {LEVEL_W{1'b0}};
            last_push_tlast <= 1'b0;
        end else begin
            sof_count <= sof_count + {{(LEVEL_W - 1) {1'b0}}, push && s_axis_tuser} -
                {{(LEVEL_W - 1) {1'b0}}, head_pop && head_tuser};
            tlast_count <= tlast_count + {{(LEVEL_W - 1) {1'b0}}, push && s_axis_tlast} -
                {{(LEVEL_W - 1) {1'b0}}, head_pop && head_tlast};
            if (push) begin
                last_push_tlast <= s_axis_tlast;
            end
        end
    end

    // FRAME STATE
    reg [2:0] fstate;
    reg [COL_W-1:0] col_q;
    reg [HEIGHT_W-1:0] row_q;
    reg [COL_W-1:0] last_col_q;
    reg [HEIGHT_W-1:0] last_row_q;
    reg frame_ctx_q;
    reg frame_open_q;
    reg row_flag_q;
    reg frame_flag_q;  // missing start of frame, every row flagged

    // GRANT STATE
    reg [1:0] req_state;
    reg grant_drop_q;
    reg grant_ctx_q;
    reg [COL_W-1:0] grant_last_col_q;
    reg [HEIGHT_W-1:0] grant_last_row_q;

    assign ing_sof_req = (req_state == R_REQ);

    // Geometry of the context named by the ack, loaded in the same edge as the ack.
    wire [WIDTH_W-1:0] ack_width = regs_geometry[regs_sof_ctx*GEOMETRY_W+:WIDTH_W];
    wire [HEIGHT_W-1:0] ack_height = regs_geometry[regs_sof_ctx*GEOMETRY_W+WIDTH_W+:HEIGHT_W];
    // Legal widths are multiples of four and at most MAX_WIDTH.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [WIDTH_W-1:0] ack_beats = ack_width >> PPC_SHIFT;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [COL_W-1:0] ack_last_col = ack_beats[COL_W-1:0] - 1'b1;
    wire [HEIGHT_W-1:0] ack_last_row = ack_height - 1'b1;

    // NEXT BEAT
    wire out_free = !ing_valid || band_ready;
    wire at_eol = (col_q == last_col_q);
    wire at_eof = at_eol && (row_q == last_row_q);

    reg pop_next;
    reg emit;
    reg [STREAM_W-1:0] emit_data;
    reg emit_sof;
    reg emit_eol;
    reg emit_eof;
    reg emit_flag;
    reg emit_pad;
    reg emit_ctx;
    reg [3:0] err_next;
    reg err_ctx_next;
    reg cfg_err_next;
    reg grant_take;
    reg [2:0] fstate_next;
    reg frame_start;
    reg fill_start;  // a frame end with no open frame pads a whole frame
    reg row_flag_set;
    reg advance;  // the emitted beat moves the position on
    reg fill_sof_q;

    always @(*) begin
        pop_next     = 1'b0;
        emit         = 1'b0;
        emit_data    = {STREAM_W{1'b0}};
        emit_sof     = 1'b0;
        emit_eol     = 1'b0;
        emit_eof     = 1'b0;
        emit_flag    = 1'b0;
        emit_pad     = 1'b0;
        emit_ctx     = frame_ctx_q;
        err_next     = 4'b0000;
        err_ctx_next = frame_ctx_q;
        cfg_err_next = 1'b0;
        grant_take   = 1'b0;
        fstate_next  = fstate;
        frame_start  = 1'b0;
        fill_start   = 1'b0;
        row_flag_set = 1'b0;
        advance      = 1'b0;

        case (fstate)
            F_IDLE: begin
                if (frame_head && (req_state == R_GRANT)) begin
                    if (grant_drop_q) begin
                        pop_next     = 1'b1;
                        grant_take   = 1'b1;
                        cfg_err_next = 1'b1;
                        fstate_next  = F_DROP;
                    end else begin
                        // The output is always free here, because an idle ingress holds at
                        // most a frame's last beat and the consumer takes every beat after a
                        // row's first. A beat without tuser starts a missing-SOF frame.
                        pop_next                  = 1'b1;
                        grant_take                = 1'b1;
                        frame_start               = 1'b1;
                        emit                      = 1'b1;
                        emit_data                 = head_data;
                        emit_sof                  = 1'b1;
                        emit_ctx                  = grant_ctx_q;
                        err_ctx_next              = grant_ctx_q;
                        err_next[ERR_MISSING_SOF] = !head_tuser;
                        if (head_tlast) begin
                            err_next[ERR_SHORT_LINE] = 1'b1;
                            row_flag_set = 1'b1;
                            fstate_next = F_PAD;
                        end else begin
                            fstate_next = F_RUN;
                        end
                    end
                end
            end

            F_RUN: begin
                if (frame_head && head_tuser) begin
                    err_next[ERR_EARLY_SOF] = 1'b1;
                    fstate_next = F_FILL;
                end else if (frame_head && out_free) begin
                    pop_next  = 1'b1;
                    emit      = 1'b1;
                    advance   = 1'b1;
                    emit_data = head_data;
                    emit_eol  = at_eol;
                    emit_eof  = at_eof;
                    if (head_tlast && !at_eol) begin
                        err_next[ERR_SHORT_LINE] = 1'b1;
                        row_flag_set = 1'b1;
                        fstate_next = F_PAD;
                    end else if (!head_tlast && at_eol) begin
                        err_next[ERR_LONG_LINE] = 1'b1;
                        emit_flag = 1'b1;
                        fstate_next = F_DISCARD;
                    end else if (at_eof) begin
                        fstate_next = F_IDLE;
                    end
                    if (at_eol) begin
                        emit_flag = emit_flag || row_flag_q || frame_flag_q;
                    end
                end
            end

            F_PAD, F_FILL: begin
                if (out_free) begin
                    emit      = 1'b1;
                    advance   = 1'b1;
                    emit_pad  = 1'b1;
                    emit_sof  = fill_sof_q;
                    emit_eol  = at_eol;
                    emit_eof  = at_eof;
                    emit_flag = at_eol;
                    if (at_eof) begin
                        fstate_next = F_IDLE;
                    end else if (at_eol && (fstate == F_PAD)) begin
                        fstate_next = F_RUN;
                    end
                end
            end

            F_DISCARD: begin
                if (frame_head && head_tuser) begin
                    if (frame_open_q) begin
                        err_next[ERR_EARLY_SOF] = 1'b1;
                        fstate_next = F_FILL;
                    end else begin
                        fstate_next = F_IDLE;
                    end
                end else if (frame_head) begin
                    pop_next = 1'b1;
                    if (head_tlast) begin
                        fstate_next = frame_open_q ? F_RUN : F_IDLE;
                    end
                end
            end

            default: begin
                if (frame_head && head_tuser) begin
                    fstate_next = F_IDLE;
                end else if (frame_head) begin
                    pop_next = 1'b1;
                end
            end
        endcase

        // PAIRING FRAME END
        // An open frame, or one granted in this cycle, is padded to its end
        // unless its last beat leaves now. Otherwise a whole frame is padded.
        if (regs_frame_end) begin
            if (frame_start || (frame_open_q && !(advance && at_eof))) begin
                fstate_next = F_FILL;
            end else if (!frame_open_q) begin
                fill_start  = 1'b1;
                fstate_next = F_FILL;
            end
        end
    end

    assign head_pop = pop_next || discard_pop;

    // POSITION
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fstate       <= F_IDLE;
            col_q        <= {COL_W{1'b0}};
            row_q        <= {HEIGHT_W{1'b0}};
            last_col_q   <= {COL_W{1'b0}};
            last_row_q   <= {HEIGHT_W{1'b0}};
            frame_ctx_q  <= 1'b0;
            frame_open_q <= 1'b0;
            row_flag_q   <= 1'b0;
            frame_flag_q <= 1'b0;
        end else begin
            fstate <= fstate_next;
            if (frame_start) begin
                col_q        <= {{(COL_W - 1) {1'b0}}, 1'b1};
                row_q        <= {HEIGHT_W{1'b0}};
                last_col_q   <= grant_last_col_q;
                last_row_q   <= grant_last_row_q;
                frame_ctx_q  <= grant_ctx_q;
                frame_open_q <= 1'b1;
                frame_flag_q <= !head_tuser;
                row_flag_q   <= row_flag_set;
            end else if (fill_start) begin
                col_q        <= {COL_W{1'b0}};
                row_q        <= {HEIGHT_W{1'b0}};
                last_col_q   <= ack_last_col;
                last_row_q   <= ack_last_row;
                frame_ctx_q  <= regs_sof_ctx;
                frame_open_q <= 1'b1;
                frame_flag_q <= 1'b0;
                row_flag_q   <= 1'b1;
            end else begin
                if (row_flag_set || (fstate_next == F_FILL)) begin
                    row_flag_q <= 1'b1;
                end
                if (advance) begin
                    if (at_eol) begin
                        col_q <= {COL_W{1'b0}};
                        row_q <= row_q + 1'b1;
                        if (fstate_next != F_FILL) begin
                            row_flag_q <= 1'b0;
                        end
                    end else begin
                        col_q <= col_q + 1'b1;
                    end
                    if (at_eof) begin
                        frame_open_q <= 1'b0;
                    end
                end
            end
        end
    end

    // FRAME-START REQUEST
    // A tuser beat is requested as it enters the FIFO when every beat ahead
    // of it is sure to be taken by the open frame or a discard, so that the
    // grant overlaps the tail of the previous frame. Otherwise the request
    // is made when the beat reaches the head. Reaching the end of the open
    // frame takes one tlast per remaining row (plus one for a discard), and
    // only a beat after that point could start a missing-SOF frame.
    wire [LEVEL_W-1:0] tlast_ahead = tlast_count -
        {{(LEVEL_W - 1) {1'b0}}, (skid_level != {LEVEL_W{1'b0}}) && last_push_tlast};
    wire [HEIGHT_W:0] tlast_early = {{(HEIGHT_W + 1 - LEVEL_W) {1'b0}}, tlast_ahead};
    wire [HEIGHT_W:0] rows_after = {1'b0, last_row_q - row_q};
    reg lookahead_safe;

    always @(*) begin
        case (fstate)
            F_RUN: lookahead_safe = (tlast_early <= rows_after);
            F_PAD: lookahead_safe = (tlast_early < rows_after);
            F_DISCARD:
            lookahead_safe = frame_open_q ? (tlast_early <= rows_after + 1'b1) :
                (tlast_early == {(HEIGHT_W + 1) {1'b0}});
            F_DROP: lookahead_safe = 1'b1;
            default: lookahead_safe = 1'b0;
        endcase
        if (skid_level == {LEVEL_W{1'b0}}) begin
            lookahead_safe = 1'b1;
        end
    end

    wire lookahead_trigger = push && s_axis_tuser && (sof_count == {LEVEL_W{1'b0}}) && lookahead_safe;
    wire head_trigger = frame_head && ((fstate == F_IDLE) || head_tuser);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            req_state        <= R_NONE;
            ing_sof_missing  <= 1'b0;
            grant_drop_q     <= 1'b0;
            grant_ctx_q      <= 1'b0;
            grant_last_col_q <= {COL_W{1'b0}};
            grant_last_row_q <= {HEIGHT_W{1'b0}};
        end else begin
            case (req_state)
                R_NONE: begin
                    if (head_trigger) begin
                        req_state       <= R_REQ;
                        ing_sof_missing <= !head_tuser;
                    end else if (lookahead_trigger) begin
                        req_state       <= R_REQ;
                        ing_sof_missing <= 1'b0;
                    end
                end

                R_REQ: begin
                    if (regs_sof_ack && regs_sof_skip) begin
                        req_state <= R_NONE;
                    end else if (regs_sof_ack) begin
                        req_state        <= R_GRANT;
                        grant_drop_q     <= regs_sof_drop;
                        grant_ctx_q      <= regs_sof_ctx;
                        grant_last_col_q <= ack_last_col;
                        grant_last_row_q <= ack_last_row;
                    end
                end

                default: begin
                    if (grant_take) begin
                        req_state <= R_NONE;
                    end
                end
            endcase
        end
    end

    // DISCARD CONTROL
    // A frame end with no open frame leaves a pending request alone, whose
    // answer then decides what happens to the beats.
    wire skip_take = (req_state == R_REQ) && regs_sof_ack && regs_sof_skip;
    wire req_pending = ((req_state == R_REQ) && !skip_take) ||
        ((req_state == R_GRANT) && !grant_take) || head_trigger || lookahead_trigger;
    wire end_discard = regs_frame_end && (frame_open_q || frame_start || !req_pending);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_discard_q <= 1'b0;
            skip_beat_q  <= 1'b0;
            fill_sof_q   <= 1'b0;
        end else begin
            if (skip_take || end_discard) begin
                in_discard_q <= 1'b1;
            end else if (discard_end) begin
                in_discard_q <= 1'b0;
            end
            if (skip_take) begin
                skip_beat_q <= !ing_sof_missing;
            end else if (discard_pop && head_tuser) begin
                skip_beat_q <= 1'b0;
            end
            if (fill_start) begin
                fill_sof_q <= 1'b1;
            end else if (emit && out_free) begin
                fill_sof_q <= 1'b0;
            end
        end
    end

    // OUTPUT REGISTER
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_valid   <= 1'b0;
            ing_ctx     <= 1'b0;
            ing_sof     <= 1'b0;
            ing_eol     <= 1'b0;
            ing_eof     <= 1'b0;
            ing_flag    <= 1'b0;
            ing_pad     <= 1'b0;
            ing_err     <= 4'b0000;
            ing_err_ctx <= 1'b0;
            ing_cfg_err <= 1'b0;
        end else begin
            if (out_free) begin
                ing_valid <= emit;
                ing_ctx   <= emit_ctx;
                ing_sof   <= emit_sof;
                ing_eol   <= emit_eol;
                ing_eof   <= emit_eof;
                ing_flag  <= emit_flag;
                ing_pad   <= emit_pad;
            end
            ing_err     <= err_next;
            ing_err_ctx <= err_ctx_next;
            ing_cfg_err <= cfg_err_next;
        end
    end

    always @(posedge clk) begin
        if (out_free) begin
            ing_data <= emit_data;
        end
    end

    assign ing_in_frame = frame_open_q || ing_valid || (req_state == R_REQ) ||
        ((req_state == R_GRANT) && !grant_drop_q);

endmodule
