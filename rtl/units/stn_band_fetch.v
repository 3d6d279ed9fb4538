// Window fetch of the band: walks output rows entry by entry and reads the five tap rows.
module stn_band_fetch #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    fq_ctx,
    fq_base,
    fq_wr_ptr,
    cur_rows_done,
    cur_flags,
    cur_rdata,
    cur_win_req,
    cur_win_addr,
    win_valid,
    win_pop,
    win_rows,
    win_first,
    win_last,
    win_sof,
    win_frame_end,
    win_cur_release,
    win_ref_release,
    win_block_end,
    win_ctx,
    win_ref_present,
    win_flag,
    win_last_beat,
    win_last_group
);

    `include "stn_defs.vh"

    localparam FQ_DEPTH = 4;
    localparam FQ_PW = 2;
    localparam WIN_DEPTH = 4;  // fetched entries ahead of the window
    localparam LEVEL_W = 3;
    localparam ENTRY_SH = $clog2(ENTRY_PIX);
    localparam PPC_SH = $clog2(PPC);
    localparam GROUP_SH = 2;  // four-pixel groups
    localparam REM_W = ENTRY_SH - GROUP_SH;
    localparam CTRL_W = 13;
    localparam ROWS_W = WIN_ROWS * ENTRY_W;
    localparam WORD_W = 1 + CTRL_W + ROWS_W;

    localparam integer REF_KEEP_I = 2 * SEARCH_RANGE;
    localparam [2:0] REF_KEEP = REF_KEEP_I[2:0];  // rows above y still needed by MC

    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_SETUP = 2'd1;
    localparam [1:0] ST_RUN = 2'd2;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire [FQ_DEPTH-1:0] fq_ctx;
    input wire [FQ_DEPTH*CNT_W-1:0] fq_base;
    input wire [FQ_PW:0] fq_wr_ptr;
    input wire [CNT_W-1:0] cur_rows_done;
    input wire [CUR_ROWS-1:0] cur_flags;
    input wire [CUR_ROWS*ENTRY_W-1:0] cur_rdata;
    output wire [CUR_ROWS-1:0] cur_win_req;
    output wire [RING_AW-1:0] cur_win_addr;
    output wire win_valid;
    input wire win_pop;
    output wire [ROWS_W-1:0] win_rows;
    output wire win_first;
    output wire win_last;
    output wire win_sof;
    output wire win_frame_end;
    output wire win_cur_release;
    output wire win_ref_release;
    output wire win_block_end;
    output wire win_ctx;
    output wire win_ref_present;
    output wire win_flag;
    output wire [1:0] win_last_beat;
    output wire [1:0] win_last_group;

    // FRAME STATE
    reg  [         1:0] state;
    reg  [     FQ_PW:0] fq_ptr;
    reg                 frame_ctx;
    reg                 frame_ref;
    reg  [   CNT_W-1:0] frame_base;
    reg  [ WIDTH_W-1:0] frame_width;
    reg  [HEIGHT_W-1:0] frame_height;
    reg  [ RING_AW-1:0] last_entry;
    reg  [         1:0] last_beat;
    reg  [         1:0] last_group;

    // ROW STATE
    reg  [HEIGHT_W-1:0] rows_left;  // H-1-y
    reg  [         2:0] top_near;  // min(y, 7)
    reg  [         2:0] bottom_near;  // min(H-1-y, 7)
    reg  [         2:0] row_low;  // y mod 8
    reg  [  CUR_RW-1:0] row_slot;
    reg  [   CNT_W-1:0] rows_needed;  // ring count that makes the row startable
    reg  [ RING_AW-1:0] entry;

    wire [   FQ_PW-1:0] fq_index = fq_ptr[FQ_PW-1:0];
    wire                fq_has = (fq_ptr != fq_wr_ptr);
    wire                head_ctx = fq_ctx[fq_index];
    wire [   CFG_W-1:0] head_cfg = regs_cfg[head_ctx*CFG_W+:CFG_W];

    // Only the entry, beat and group fields of W-1 are used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ WIDTH_W-1:0] width_m1 = frame_width - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [HEIGHT_W-1:0] height_m1 = frame_height - 1'b1;

    // ISSUE
    wire [   CNT_W-1:0] rows_margin = cur_rows_done - rows_needed;
    wire                rows_ok = !rows_margin[CNT_W-1];
    wire [ LEVEL_W-1:0] fifo_level;
    reg                 valid_w1;
    wire [   LEVEL_W:0] ahead = {1'b0, fifo_level} + {{LEVEL_W{1'b0}}, valid_w1};
    wire                issue = (state == ST_RUN) && rows_ok && (ahead < WIN_DEPTH);
    wire                row_end = (entry == last_entry);
    wire                frame_end = row_end && (rows_left == {HEIGHT_W{1'b0}});

    // TAP ROWS
    // Row a of the window is y-4+2a, mirrored about the edge rows; a mirrored tap names a
    // row that another tap already names, so only distinct rows are requested.
    function [CUR_RW-1:0] tap_offset;
        input integer k;
        input [2:0] top;
        input [2:0] bottom;
        // The offset is taken modulo the ring size.
        /* verilator lint_off UNUSEDSIGNAL */
        integer offset;
        /* verilator lint_on UNUSEDSIGNAL */
        integer top_rows;
        integer bottom_rows;
        begin
            top_rows    = {29'd0, top};
            bottom_rows = {29'd0, bottom};
            if ((k < 0) && (top_rows < -k)) begin
                offset = -2 * top_rows - k;
            end else if ((k > 0) && (bottom_rows < k)) begin
                offset = 2 * bottom_rows - k;
            end else begin
                offset = k;
            end
            tap_offset = offset[CUR_RW-1:0];
        end
    endfunction

    wire [WIN_ROWS*CUR_RW-1:0] tap_slot;
    reg  [       CUR_ROWS-1:0] tap_req;

    genvar tap;
    generate
        for (tap = 0; tap < WIN_ROWS; tap = tap + 1) begin : g_tap
            assign tap_slot[tap*CUR_RW+:CUR_RW] = row_slot + tap_offset(2 * tap - 4, top_near, bottom_near);
        end
    endgenerate

    integer t;
    always @* begin
        tap_req = {CUR_ROWS{1'b0}};
        for (t = 0; t < WIN_ROWS; t = t + 1) begin
            tap_req[tap_slot[t*CUR_RW+:CUR_RW]] = 1'b1;
        end
    end

    assign cur_win_req  = issue ? tap_req : {CUR_ROWS{1'b0}};
    assign cur_win_addr = entry;

    // WALKER
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state        <= ST_IDLE;
            fq_ptr       <= {(FQ_PW + 1) {1'b0}};
            frame_ctx    <= 1'b0;
            frame_ref    <= 1'b0;
            frame_base   <= {CNT_W{1'b0}};
            frame_width  <= {WIDTH_W{1'b0}};
            frame_height <= {HEIGHT_W{1'b0}};
            last_entry   <= {RING_AW{1'b0}};
            last_beat    <= 2'd0;
            last_group   <= 2'd0;
            rows_left    <= {HEIGHT_W{1'b0}};
            top_near     <= 3'd0;
            bottom_near  <= 3'd0;
            row_low      <= 3'd0;
            row_slot     <= {CUR_RW{1'b0}};
            rows_needed  <= {CNT_W{1'b0}};
            entry        <= {RING_AW{1'b0}};
        end else begin
            case (state)
                ST_IDLE: begin
                    if (fq_has) begin
                        frame_ctx    <= head_ctx;
                        frame_ref    <= head_cfg[CFG_REF_PRESENT];
                        frame_base   <= fq_base[fq_index*CNT_W+:CNT_W];
                        frame_width  <= head_cfg[CFG_WIDTH_LSB+:WIDTH_W];
                        frame_height <= head_cfg[CFG_HEIGHT_LSB+:HEIGHT_W];
                        state        <= ST_SETUP;
                    end
                end
                ST_SETUP: begin
                    last_entry <= width_m1[ENTRY_SH+:RING_AW];
                    last_beat <= width_m1[PPC_SH+:2];
                    last_group <= {{(2 - REM_W) {1'b0}}, width_m1[GROUP_SH+:REM_W]};
                    rows_left <= height_m1;
                    top_near <= 3'd0;
                    bottom_near <= (height_m1 > 7) ? 3'd7 : height_m1[2:0];
                    row_low <= 3'd0;
                    row_slot <= frame_base[CUR_RW-1:0];
                    rows_needed <= frame_base + ((frame_height > LINE_DELAY) ? LINE_DELAY[CNT_W-1:0] :
                                                 frame_height[CNT_W-1:0]);
                    entry <= {RING_AW{1'b0}};
                    state <= ST_RUN;
                end
                ST_RUN: begin
                    if (issue) begin
                        if (!row_end) begin
                            entry <= entry + 1'b1;
                        end else if (frame_end) begin
                            fq_ptr <= fq_ptr + 1'b1;
                            state  <= ST_IDLE;
                        end else begin
                            entry       <= {RING_AW{1'b0}};
                            rows_left   <= rows_left - 1'b1;
                            top_near    <= (top_near == 3'd7) ? 3'd7 : top_near + 3'd1;
                            bottom_near <= (rows_left >= 8) ? 3'd7 : rows_left[2:0] - 3'd1;
                            row_low     <= row_low + 3'd1;
                            row_slot    <= row_slot + 1'b1;
                            if (rows_left >= LINE_DELAY) begin
                                rows_needed <= rows_needed + 1'b1;
                            end
                        end
                    end
                end
                default: state <= ST_IDLE;
            endcase
        end
    end

    // READ STAGE
    reg [WIN_ROWS*CUR_RW-1:0] tap_slot_w1;
    reg [CUR_RW-1:0] row_slot_w1;
    reg [2:0] top_near_w1;
    reg [2:0] bottom_near_w1;
    reg [CTRL_W-1:0] ctrl_w1;

    wire [CTRL_W-1:0] ctrl_w0 = {
        last_group,
        last_beat,
        frame_ref,
        frame_ctx,
        (row_low == 3'd7) || (rows_left == {HEIGHT_W{1'b0}}),
        frame_ref && (top_near >= REF_KEEP),
        top_near >= 3'd4,
        rows_left == {HEIGHT_W{1'b0}},
        top_near == 3'd0,
        row_end,
        entry == {RING_AW{1'b0}}
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_w1       <= 1'b0;
            tap_slot_w1    <= {(WIN_ROWS * CUR_RW) {1'b0}};
            row_slot_w1    <= {CUR_RW{1'b0}};
            top_near_w1    <= 3'd0;
            bottom_near_w1 <= 3'd0;
            ctrl_w1        <= {CTRL_W{1'b0}};
        end else begin
            valid_w1 <= issue;
            if (issue) begin
                tap_slot_w1    <= tap_slot;
                row_slot_w1    <= row_slot;
                top_near_w1    <= top_near;
                bottom_near_w1 <= bottom_near;
                ctrl_w1        <= ctrl_w0;
            end
        end
    end

    // Row flag of the output row: any input row y-4..y+4 of the frame is flagged.
    reg     flag_w1;
    integer o;
    integer flag_top;
    integer flag_bottom;

    always @* begin
        flag_w1     = 1'b0;
        flag_top    = {29'd0, top_near_w1};
        flag_bottom = {29'd0, bottom_near_w1};
        for (o = -4; o <= 4; o = o + 1) begin
            if ((o >= -flag_top) && (o <= flag_bottom)) begin
                flag_w1 = flag_w1 | cur_flags[row_slot_w1+o[CUR_RW-1:0]];
            end
        end
    end

    wire [ROWS_W-1:0] rows_w1;

    generate
        for (tap = 0; tap < WIN_ROWS; tap = tap + 1) begin : g_select
            assign rows_w1[tap*ENTRY_W+:ENTRY_W] = cur_rdata[tap_slot_w1[tap*CUR_RW+:CUR_RW]*ENTRY_W+:ENTRY_W];
        end
    endgenerate

    // ENTRY QUEUE
    wire [WORD_W-1:0] word_in = {flag_w1, ctrl_w1, rows_w1};
    wire [WORD_W-1:0] word_out;

    // The walker never has more than WIN_DEPTH entries in flight, so the queue is never full.
    /* verilator lint_off PINCONNECTEMPTY */
    stn_fifo #(
        .DATA_W (WORD_W),
        .DEPTH  (WIN_DEPTH),
        .LEVEL_W(LEVEL_W)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_w1),
        .in_ready (),
        .in_data  (word_in),
        .out_valid(win_valid),
        .out_ready(win_pop),
        .out_data (word_out),
        .level    (fifo_level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign win_rows        = word_out[0+:ROWS_W];
    assign win_first       = word_out[ROWS_W+0];
    assign win_last        = word_out[ROWS_W+1];
    assign win_sof         = word_out[ROWS_W+2];
    assign win_frame_end   = word_out[ROWS_W+3];
    assign win_cur_release = word_out[ROWS_W+4];
    assign win_ref_release = word_out[ROWS_W+5];
    assign win_block_end   = word_out[ROWS_W+6];
    assign win_ctx         = word_out[ROWS_W+7];
    assign win_ref_present = word_out[ROWS_W+8];
    assign win_last_beat   = word_out[ROWS_W+9+:2];
    assign win_last_group  = word_out[ROWS_W+11+:2];
    assign win_flag        = word_out[ROWS_W+CTRL_W];

endmodule
