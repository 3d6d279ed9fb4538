// Row flow invariants of the local tone mapper's raw ring and last collapse level.
module stn_ltm_flow_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    ram_wr_req,
    ram_rd_req,
    rows_done,
    sched_start,
    plan_center,
    plan_left,
    src_valid,
    ring_ready,
    src_eol,
    ring_valid,
    ring_eol,
    g1_rows_done,
    gp1_rows_done,
    g1_rd_req,
    g1_rd_row,
    gp1_rd_req,
    gp1_rd_row,
    g1_release
);

    `include "stn_ltm_defs.vh"

    localparam ROWS = LTM_RING_ROWS;
    localparam SLOTS = 3;
    localparam BEAT_CNT_W = 32;

    input wire clk;
    input wire rst_n;
    input wire [ROWS-1:0] ram_wr_req;
    input wire [ROWS-1:0] ram_rd_req;
    input wire [CNT_W-1:0] rows_done;
    input wire sched_start;
    input wire [CNT_W-1:0] plan_center;
    input wire [HEIGHT_W-1:0] plan_left;
    input wire src_valid;
    input wire ring_ready;
    input wire src_eol;
    input wire ring_valid;
    input wire ring_eol;
    input wire [CNT_W-1:0] g1_rows_done;
    input wire [CNT_W-1:0] gp1_rows_done;
    input wire [SLOTS-1:0] g1_rd_req;
    input wire [SLOTS*CNT_W-1:0] g1_rd_row;
    input wire [SLOTS-1:0] gp1_rd_req;
    input wire [SLOTS*CNT_W-1:0] gp1_rd_row;
    input wire [CNT_W-1:0] g1_release;

    // RING RAM PORTS
    genvar row;
    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_ram
            assert property (@(posedge clk) disable iff (!rst_n) !(ram_wr_req[row] && ram_rd_req[row]))
            else $error("ring row RAM %0d read and written in one clock", row);
        end
    endgenerate

    // OUTPUT ROW START
    // Center row c starts only when row c + min(D, rows left in the frame) is complete.
    wire [CNT_W-1:0] ahead = rows_done - plan_center;
    wire [HEIGHT_W-1:0] lead_rows = (plan_left < LTM_LEAD) ? plan_left : LTM_LEAD;

    assert property (@(posedge clk) disable iff (!rst_n) sched_start |-> ({{(HEIGHT_W - CNT_W) {1'b0}}, ahead} > lead_rows))
    else $error("ring row started before its lead row was written");

    // BEATS AND ROWS
    // Every output beat and row has its input beat and row.
    reg [BEAT_CNT_W-1:0] beats_in;
    reg [BEAT_CNT_W-1:0] beats_out;
    reg [BEAT_CNT_W-1:0] rows_in;
    reg [BEAT_CNT_W-1:0] rows_out;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beats_in  <= {BEAT_CNT_W{1'b0}};
            beats_out <= {BEAT_CNT_W{1'b0}};
            rows_in   <= {BEAT_CNT_W{1'b0}};
            rows_out  <= {BEAT_CNT_W{1'b0}};
        end else begin
            beats_in  <= beats_in + (src_valid && ring_ready);
            beats_out <= beats_out + ring_valid;
            rows_in   <= rows_in + (src_valid && ring_ready && src_eol);
            rows_out  <= rows_out + (ring_valid && ring_eol);
        end
    end

    assert property (@(posedge clk) disable iff (!rst_n) (beats_out <= beats_in) && (rows_out <= rows_in))
    else $error("ring output ran ahead of its input");

    // LEVEL 1 READS
    // Reads go only to complete rows, in slot order, and the release never moves back.
    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            wire [CNT_W-1:0] g1_left = g1_rows_done - g1_rd_row[slot*CNT_W+:CNT_W];
            wire [CNT_W-1:0] gp1_left = gp1_rows_done - gp1_rd_row[slot*CNT_W+:CNT_W];

            assert property (@(posedge clk) disable iff (!rst_n) g1_rd_req[slot] |-> !g1_left[CNT_W-1] && (g1_left != 0))
            else $error("G1 row read before it was complete");
            assert property (@(posedge clk) disable iff (!rst_n) gp1_rd_req[slot] |-> !gp1_left[CNT_W-1] && (gp1_left != 0))
            else $error("G'1 row read before it was complete");
        end
    endgenerate

    reg  [CNT_W-1:0] release_q;
    wire [CNT_W-1:0] release_step = g1_release - release_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            release_q <= {CNT_W{1'b0}};
        end else begin
            release_q <= g1_release;
        end
    end

    assert property (@(posedge clk) disable iff (!rst_n) !release_step[CNT_W-1])
    else $error("level 1 release moved back");

endmodule
