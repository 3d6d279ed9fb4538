// Frame-start answers, frame ends, open frames, rows and silence of one HDR input stream.
module stn_hdr_pair_stream (
    clk,
    rst_n,
    pair_window,
    ans_set,
    ans_drop,
    ans_skip,
    ans_ctx,
    ans_reason,
    expire,
    expire_ctx,
    missed,
    newest_ctx,
    rows_clear,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_skip,
    regs_sof_ctx,
    regs_frame_end,
    ing_cfg_err,
    ing_valid,
    ring_ready,
    ing_ctx,
    ing_eol,
    ing_eof,
    other_held,
    stream_rows,
    stream_err,
    stream_silent_ctx
);

    `include "stn_hdr_consts.vh"

    localparam PW_W = HDR_PAIR_WINDOW_W;
    localparam REASON_W = 2;  // {ratio, geometry}

    // STREAM EVENT BITS (stream_err)
    localparam EV_MISSED = 0;
    localparam EV_SILENT = 1;
    localparam EV_CONFIG = 2;
    localparam EV_RATIO = 3;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [PW_W-1:0] pair_window;
    input wire ans_set;  // answer the stream's request
    input wire ans_drop;
    input wire ans_skip;
    input wire ans_ctx;
    input wire [REASON_W-1:0] ans_reason;
    input wire expire;  // absent from a legal pair, owes a padded frame
    input wire expire_ctx;
    input wire missed;  // absent from a pair, a dropped one included
    input wire newest_ctx;
    input wire rows_clear;
    output reg regs_sof_ack;
    output reg regs_sof_drop;
    output reg regs_sof_skip;
    output reg regs_sof_ctx;
    output reg regs_frame_end;
    input wire ing_cfg_err;
    input wire ing_valid;
    input wire ring_ready;
    input wire ing_ctx;
    input wire ing_eol;
    input wire ing_eof;
    input wire other_held;  // the other stream holds a beat its ring refuses
    output reg [HEIGHT_W-1:0] stream_rows;  // rows written into the newest pair
    output wire [3:0] stream_err;
    output wire stream_silent_ctx;

    // ANSWER HOLD
    // An answer given while a padded frame is owed waits for the frame end.
    reg hold_q;
    reg hold_drop_q;
    reg hold_skip_q;
    reg hold_ctx_q;
    reg [REASON_W-1:0] hold_reason_q;

    wire pending = ans_set || hold_q;
    wire pend_drop = ans_set ? ans_drop : hold_drop_q;
    wire pend_skip = ans_set ? ans_skip : hold_skip_q;
    wire pend_ctx = ans_set ? ans_ctx : hold_ctx_q;
    wire [REASON_W-1:0] pend_reason = ans_set ? ans_reason : hold_reason_q;

    // OPEN FRAMES
    reg [1:0] open_count_q;
    reg open_first_ctx_q;  // frame the ingress works on
    reg open_second_ctx_q;
    wire eof_taken = ing_valid && ring_ready && ing_eof;
    wire [1:0] open_left = open_count_q - {1'b0, eof_taken};

    // SILENCE
    reg [PW_W-1:0] silence_q;
    wire silent_run = (open_count_q != 2'd0) && !ing_valid && other_held;
    wire [PW_W:0] silence_inc = {1'b0, silence_q} + 1'b1;
    wire silent_fire = silent_run && (silence_inc >= {1'b0, pair_window});

    // OWED FRAME END
    reg owe_q;
    reg owe_ctx_q;
    wire owed = expire || owe_q;
    wire owed_ctx = expire ? expire_ctx : owe_ctx_q;
    wire pad_fire = owed && (open_left == 2'd0) && !silent_fire;

    wire ack_fire = pending && !owed && !silent_fire;
    wire grant_take = ack_fire && !pend_drop && !pend_skip;
    wire open_push = grant_take || pad_fire;
    wire push_ctx = grant_take ? pend_ctx : owed_ctx;

    // ANSWERS AND FRAME ENDS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hold_q         <= 1'b0;
            hold_drop_q    <= 1'b0;
            hold_skip_q    <= 1'b0;
            hold_ctx_q     <= 1'b0;
            hold_reason_q  <= {REASON_W{1'b0}};
            regs_sof_ack   <= 1'b0;
            regs_sof_drop  <= 1'b0;
            regs_sof_skip  <= 1'b0;
            regs_sof_ctx   <= 1'b0;
            regs_frame_end <= 1'b0;
            owe_q          <= 1'b0;
            owe_ctx_q      <= 1'b0;
        end else begin
            if (ack_fire) begin
                hold_q <= 1'b0;
            end else if (ans_set) begin
                hold_q        <= 1'b1;
                hold_drop_q   <= ans_drop;
                hold_skip_q   <= ans_skip;
                hold_ctx_q    <= ans_ctx;
                hold_reason_q <= ans_reason;
            end

            regs_sof_ack   <= ack_fire;
            regs_sof_drop  <= ack_fire && pend_drop;
            regs_sof_skip  <= ack_fire && pend_skip;
            regs_frame_end <= pad_fire || silent_fire;
            if (ack_fire) begin
                regs_sof_ctx <= pend_ctx;
            end else if (pad_fire) begin
                regs_sof_ctx <= owed_ctx;
            end else if (silent_fire) begin
                regs_sof_ctx <= open_first_ctx_q;
            end

            owe_q <= owed && !pad_fire;
            if (expire) begin
                owe_ctx_q <= expire_ctx;
            end
        end
    end

    // OPEN FRAME QUEUE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            open_count_q      <= 2'd0;
            open_first_ctx_q  <= 1'b0;
            open_second_ctx_q <= 1'b0;
        end else begin
            open_count_q <= open_left + {1'b0, open_push};
            if (eof_taken) begin
                open_first_ctx_q <= open_second_ctx_q;
            end
            if (open_push) begin
                if (open_left == 2'd0) begin
                    open_first_ctx_q <= push_ctx;
                end else begin
                    open_second_ctx_q <= push_ctx;
                end
            end
        end
    end

    // SILENCE COUNT AND ROWS OF THE NEWEST PAIR
    reg [REASON_W-1:0] reason_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            silence_q   <= {PW_W{1'b0}};
            stream_rows <= {HEIGHT_W{1'b0}};
            reason_q    <= {REASON_W{1'b0}};
        end else begin
            if (silent_run && !silent_fire) begin
                silence_q <= silence_inc[PW_W-1:0];
            end else begin
                silence_q <= {PW_W{1'b0}};
            end

            if (rows_clear) begin
                stream_rows <= {HEIGHT_W{1'b0}};
            end else if (ing_valid && ring_ready && ing_eol && (ing_ctx == newest_ctx)) begin
                stream_rows <= stream_rows + 1'b1;
            end

            if (ack_fire && pend_drop) begin
                reason_q <= pend_reason;
            end
        end
    end

    // EVENTS
    assign stream_err[EV_MISSED] = missed || (ack_fire && pend_skip);
    assign stream_err[EV_SILENT] = silent_fire;
    assign stream_err[EV_CONFIG] = ing_cfg_err && reason_q[0];
    assign stream_err[EV_RATIO] = ing_cfg_err && reason_q[1];
    assign stream_silent_ctx = open_first_ctx_q;

endmodule
