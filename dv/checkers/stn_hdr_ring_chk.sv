// Invariants of the HDR rings: RAM ports, lockstep and occupancy per stream, credits and beats per pair.
module stn_hdr_ring_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    hg_ram_wr_req,
    hg_ram_rd_req,
    lg_ram_wr_req,
    lg_ram_rd_req,
    hg_rows_alloc,
    hg_rows_done,
    hg_rows_released,
    lg_rows_alloc,
    lg_rows_done,
    lg_rows_released,
    hg_row_ctx,
    lg_row_ctx,
    hg_row_open,
    lg_row_open,
    sched_sel,
    ring_hg_ready,
    ring_lg_ready,
    ing_hg_valid,
    ing_lg_valid,
    out_credit,
    ring_issue,
    ring_valid,
    ring_ctx,
    ring_sof,
    ring_eol,
    ring_eof,
    ring_hg_flags,
    ring_lg_flags,
    merge_valid,
    merge_ctx,
    merge_sof,
    merge_eol,
    merge_eof
);

    `include "stn_hdr_defs.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam ROWS = HDR_RING_ROWS;
    localparam [CNT_W-1:0] RING_ROWS = ROWS[CNT_W-1:0];

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*HDR_CFG_W-1:0] regs_cfg;
    input wire [ROWS-1:0] hg_ram_wr_req;
    input wire [ROWS-1:0] hg_ram_rd_req;
    input wire [ROWS-1:0] lg_ram_wr_req;
    input wire [ROWS-1:0] lg_ram_rd_req;
    input wire [CNT_W-1:0] hg_rows_alloc;
    input wire [CNT_W-1:0] hg_rows_done;
    input wire [CNT_W-1:0] hg_rows_released;
    input wire [CNT_W-1:0] lg_rows_alloc;
    input wire [CNT_W-1:0] lg_rows_done;
    input wire [CNT_W-1:0] lg_rows_released;
    input wire [ROWS-1:0] hg_row_ctx;
    input wire [ROWS-1:0] lg_row_ctx;
    input wire hg_row_open;
    input wire lg_row_open;
    input wire [HDR_WIN_ROWS*ROWS-1:0] sched_sel;  // one-hot ring row per window row
    input wire ring_hg_ready;
    input wire ring_lg_ready;
    input wire ing_hg_valid;
    input wire ing_lg_valid;
    input wire out_credit;
    input wire ring_issue;
    input wire ring_valid;
    input wire ring_ctx;
    input wire ring_sof;
    input wire ring_eol;
    input wire ring_eof;
    input wire [HDR_WIN_ROWS-1:0] ring_hg_flags;
    input wire [HDR_WIN_ROWS-1:0] ring_lg_flags;
    input wire merge_valid;
    input wire merge_ctx;
    input wire merge_sof;
    input wire merge_eol;
    input wire merge_eof;

    // GEOMETRY OF A CONTEXT
    function automatic int frame_width(input logic ctx);
        return int'(regs_cfg[int'(ctx)*HDR_CFG_W+HDR_CFG_WIDTH_LSB+:WIDTH_W]);
    endfunction

    function automatic int frame_height(input logic ctx);
        return int'(regs_cfg[int'(ctx)*HDR_CFG_W+HDR_CFG_HEIGHT_LSB+:HEIGHT_W]);
    endfunction

    // ROW COUNTS PER STREAM
    wire [CNT_W-1:0] hg_held = hg_rows_alloc - hg_rows_released;
    wire [CNT_W-1:0] lg_held = lg_rows_alloc - lg_rows_released;
    wire [CNT_W-1:0] hg_complete = hg_rows_done - hg_rows_released;
    wire [CNT_W-1:0] lg_complete = lg_rows_done - lg_rows_released;

    // Slot of the oldest row still held, followed from the released count. Both rings release
    // together (a_lockstep), so one slot serves both.
    logic [CNT_W-1:0] rel_slot_q;
    logic [CNT_W-1:0] released_q;
    wire  [CNT_W-1:0] released_step = hg_rows_released - released_q;
    wire  [CNT_W-1:0] rel_slot = CNT_W'((int'(rel_slot_q) + int'(released_step)) % ROWS);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rel_slot_q <= '0;
            released_q <= '0;
        end else begin
            rel_slot_q <= rel_slot;
            released_q <= hg_rows_released;
        end
    end

    // ROW RAMS
    wire [2*ROWS-1:0] ram_wr_req = {lg_ram_wr_req, hg_ram_wr_req};
    wire [2*ROWS-1:0] ram_rd_req = {lg_ram_rd_req, hg_ram_rd_req};
    wire [2*CNT_W-1:0] complete = {lg_complete, hg_complete};
    wire [2*CNT_W-1:0] held = {lg_held, hg_held};
    wire [1:0] row_open = {lg_row_open, hg_row_open};
    wire [1:0] ring_ready = {ring_lg_ready, ring_hg_ready};
    wire [1:0] ing_valid = {ing_lg_valid, ing_hg_valid};

    genvar stream;
    genvar k;
    generate
        for (stream = 0; stream < 2; stream = stream + 1) begin : g_stream
            localparam string NAME = (stream == 0) ? "HG" : "LG";

            wire [CNT_W-1:0] stream_complete = complete[stream*CNT_W+:CNT_W];
            wire [CNT_W-1:0] stream_held = held[stream*CNT_W+:CNT_W];

            for (k = 0; k < ROWS; k = k + 1) begin : g_slot
                wire [CNT_W-1:0] age = CNT_W'((k - int'(rel_slot) + ROWS) % ROWS);
                wire             slot_complete = (age < stream_complete);

                a_one_access :
                assert property (@(posedge clk) disable iff (!rst_n)
                    !(ram_wr_req[stream*ROWS+k] && ram_rd_req[stream*ROWS+k]))
                else $error("%s row RAM %0d written and read in one clock", NAME, k);

                a_read_complete :
                assert property (@(posedge clk) disable iff (!rst_n) ram_rd_req[stream*ROWS+k] |-> slot_complete)
                else $error("read of %s ring row %0d, which holds no complete row (age %0d, %0d complete)", NAME, k,
                            age, stream_complete);

                a_write_unread :
                assert property (@(posedge clk) disable iff (!rst_n) ram_wr_req[stream*ROWS+k] |-> !slot_complete)
                else $error("write into %s ring row %0d, which a window can still read", NAME, k);
            end

            // ring_ready is low only at a row's first beat, and only with every row held.
            a_ready_free :
            assert property (@(posedge clk) disable iff (!rst_n)
                !ring_ready[stream] |-> !row_open[stream] && stream_held == RING_ROWS)
            else $error("%s ring_ready low with %0d rows held, row open %b", NAME, stream_held, row_open[stream]);

            c_full :
            cover property (@(posedge clk) disable iff (!rst_n) stream_held == RING_ROWS);

            c_refused :
            cover property (@(posedge clk) disable iff (!rst_n) ing_valid[stream] && !ring_ready[stream]);
        end
    endgenerate

    // OCCUPANCY
    a_occupancy_hg :
    assert property (@(posedge clk) disable iff (!rst_n) (hg_held <= RING_ROWS) && (hg_complete <= hg_held))
    else $error("HG ring holds %0d rows (allocated - released), %0d complete", hg_held, hg_complete);

    a_occupancy_lg :
    assert property (@(posedge clk) disable iff (!rst_n) (lg_held <= RING_ROWS) && (lg_complete <= lg_held))
    else $error("LG ring holds %0d rows (allocated - released), %0d complete", lg_held, lg_complete);

    c_hg_full_lg_not :
    cover property (@(posedge clk) disable iff (!rst_n) hg_held == RING_ROWS && lg_held < RING_ROWS);

    c_lg_full_hg_not :
    cover property (@(posedge clk) disable iff (!rst_n) lg_held == RING_ROWS && hg_held < RING_ROWS);

    // LOCKSTEP
    // Row n of both streams sits in ring row n mod 10, both rings release together, and a ring
    // row complete in both holds rows of the same pair.
    wire [CNT_W-1:0] both_complete = (hg_complete < lg_complete) ? hg_complete : lg_complete;
    logic [ROWS-1:0] both_mask;

    always @* begin
        for (int s = 0; s < ROWS; s++) begin
            both_mask[s] = ((s - int'(rel_slot) + ROWS) % ROWS) < int'(both_complete);
        end
    end

    a_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
        hg_rows_released == lg_rows_released && ((hg_row_ctx ^ lg_row_ctx) & both_mask) == '0)
    else $error("rings out of step: released HG %0d LG %0d, contexts HG %b LG %b over rows %b", hg_rows_released,
                lg_rows_released, hg_row_ctx, lg_row_ctx, both_mask);

    // CONTEXT OF THE CENTER ROW
    // The schedule takes the context from the HG store alone, so the LG store's copy of the
    // center row is checked against it on every window beat. The select is registered at a
    // row's start and lags the first issue of the row, so the check waits for ring_valid.
    wire [ROWS-1:0] center_sel = sched_sel[HDR_HALF*ROWS+:ROWS];

    a_center_ctx :
    assert property (@(posedge clk) disable iff (!rst_n) ring_valid |-> ((hg_row_ctx ^ lg_row_ctx) & center_sel) == '0)
    else $error("center ring row %b has context HG %b LG %b", center_sel, hg_row_ctx & center_sel,
                lg_row_ctx & center_sel);

    a_center_one :
    assert property (@(posedge clk) disable iff (!rst_n) ring_valid |-> $onehot(center_sel))
    else $error("center ring row select %b is not one-hot", center_sel);

    // READ SCHEDULE
    a_issue_credit :
    assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> out_credit)
    else $error("beat issued without an output credit");

    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n) ring_valid == $past(ring_issue, HDR_RING_RD_LAT))
    else $error("ring_valid %b, %0d clocks after issue %b", ring_valid, HDR_RING_RD_LAT,
                $past(ring_issue, HDR_RING_RD_LAT));

    a_ring_flags_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !ring_valid |-> ring_hg_flags == '0 && ring_lg_flags == '0)
    else $error("window flags without a window beat");

    c_no_credit :
    cover property (@(posedge clk) disable iff (!rst_n) !out_credit && both_complete > CNT_W'(HDR_HALF));

    // ONE OUTPUT PER PIXEL PAIR
    // Every window beat and every merged beat of a pair is counted against the pair's
    // geometry, so each pair of input pixels gives exactly one output pixel.
    int ring_beats;
    int ring_rows;
    int merge_beats;
    int merge_rows;

    wire [31:0] ring_beats_now = ring_sof ? 1 : ring_beats + 1;
    wire [31:0] ring_rows_now = (ring_sof ? 0 : ring_rows) + int'(ring_eol);
    wire [31:0] merge_beats_now = merge_sof ? 1 : merge_beats + 1;
    wire [31:0] merge_rows_now = (merge_sof ? 0 : merge_rows) + int'(merge_eol);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ring_beats  <= 0;
            ring_rows   <= 0;
            merge_beats <= 0;
            merge_rows  <= 0;
        end else begin
            if (ring_valid) begin
                ring_beats <= ring_beats_now;
                ring_rows  <= ring_rows_now;
            end
            if (merge_valid) begin
                merge_beats <= merge_beats_now;
                merge_rows  <= merge_rows_now;
            end
        end
    end

    a_ring_frame :
    assert property (@(posedge clk) disable iff (!rst_n) ring_valid && ring_eof |->
        ring_eol && ring_rows_now == frame_height(ring_ctx) &&
        ring_beats_now == frame_height(ring_ctx) * (frame_width(ring_ctx) / PIXELS_PER_CLOCK))
    else $error("window pair of %0d beats in %0d rows, geometry %0d x %0d", ring_beats_now, ring_rows_now,
                frame_width(ring_ctx), frame_height(ring_ctx));

    a_merge_frame :
    assert property (@(posedge clk) disable iff (!rst_n) merge_valid && merge_eof |->
        merge_eol && merge_rows_now == frame_height(merge_ctx) &&
        merge_beats_now == frame_height(merge_ctx) * (frame_width(merge_ctx) / PIXELS_PER_CLOCK))
    else $error("merged pair of %0d beats in %0d rows, geometry %0d x %0d", merge_beats_now, merge_rows_now,
                frame_width(merge_ctx), frame_height(merge_ctx));

    /* verilator lint_on SYNCASYNCNET */

endmodule
