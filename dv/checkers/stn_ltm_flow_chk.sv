// Row flow invariants of the local tone mapper's raw ring and collapse levels.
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
    g1_release,
    coll_rows_fine,
    coll_rows_crs,
    coll_rows_gp,
    coll_out_release,
    coll_fine_rd_req,
    coll_fine_rd_row,
    coll_crs_rd_req,
    coll_crs_rd_row,
    coll_gp_rd_req,
    coll_gp_rd_row,
    coll_fine_release,
    coll_crs_release,
    coll_gp_release,
    coll_valid,
    coll_eol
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
    // collapse units, index 0 for level 1 and 1 for level 2
    input wire [2*CNT_W-1:0] coll_rows_fine;
    input wire [2*CNT_W-1:0] coll_rows_crs;
    input wire [2*CNT_W-1:0] coll_rows_gp;
    input wire [2*CNT_W-1:0] coll_out_release;
    input wire [2*SLOTS-1:0] coll_fine_rd_req;
    input wire [2*SLOTS*CNT_W-1:0] coll_fine_rd_row;
    input wire [2*SLOTS-1:0] coll_crs_rd_req;
    input wire [2*SLOTS*CNT_W-1:0] coll_crs_rd_row;
    input wire [2*SLOTS-1:0] coll_gp_rd_req;
    input wire [2*SLOTS*CNT_W-1:0] coll_gp_rd_row;
    input wire [2*CNT_W-1:0] coll_fine_release;
    input wire [2*CNT_W-1:0] coll_crs_release;
    input wire [2*CNT_W-1:0] coll_gp_release;
    input wire [1:0] coll_valid;
    input wire [1:0] coll_eol;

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

    // LEVEL 1 AND 2 COLLAPSE
    // Reads go only to complete rows that the unit has not released, the Gk rows are read in
    // count order, a G' row starts only with a free row in its store, and no release moves
    // back.
    genvar level;
    generate
        for (level = 0; level < 2; level = level + 1) begin : g_collapse
            localparam OUT_ROWS = (level == 0) ? LTM_GP1_ROWS : LTM_GP2_ROWS;

            wire [CNT_W-1:0] rows_fine = coll_rows_fine[level*CNT_W+:CNT_W];
            wire [CNT_W-1:0] rows_crs = coll_rows_crs[level*CNT_W+:CNT_W];
            wire [CNT_W-1:0] rows_gp = coll_rows_gp[level*CNT_W+:CNT_W];
            wire [CNT_W-1:0] out_release = coll_out_release[level*CNT_W+:CNT_W];
            wire [CNT_W-1:0] fine_release = coll_fine_release[level*CNT_W+:CNT_W];
            wire [CNT_W-1:0] crs_release = coll_crs_release[level*CNT_W+:CNT_W];
            wire [CNT_W-1:0] gp_release = coll_gp_release[level*CNT_W+:CNT_W];
            wire fine_req = coll_fine_rd_req[level*SLOTS];
            wire [CNT_W-1:0] fine_row = coll_fine_rd_row[level*SLOTS*CNT_W+:CNT_W];

            for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
                localparam INDEX = level * SLOTS + slot;

                wire [CNT_W-1:0] crs_row = coll_crs_rd_row[INDEX*CNT_W+:CNT_W];
                wire [CNT_W-1:0] gp_row = coll_gp_rd_row[INDEX*CNT_W+:CNT_W];
                wire [CNT_W-1:0] crs_left = rows_crs - crs_row;
                wire [CNT_W-1:0] gp_left = rows_gp - gp_row;
                wire [CNT_W-1:0] crs_kept = crs_row - crs_release;
                wire [CNT_W-1:0] gp_kept = gp_row - gp_release;

                assert property (@(posedge clk) disable iff (!rst_n) coll_crs_rd_req[INDEX] |->
                                 !crs_left[CNT_W-1] && (crs_left != 0) && !crs_kept[CNT_W-1])
                else $error("collapse-%0d read a coarse G row that was not complete or already released", level + 1);
                assert property (@(posedge clk) disable iff (!rst_n) coll_gp_rd_req[INDEX] |->
                                 !gp_left[CNT_W-1] && (gp_left != 0) && !gp_kept[CNT_W-1])
                else $error("collapse-%0d read a G' row that was not complete or already released", level + 1);
            end

            wire [CNT_W-1:0] fine_left = rows_fine - fine_row;
            wire [CNT_W-1:0] fine_kept = fine_row - fine_release;

            assert property (@(posedge clk) disable iff (!rst_n) fine_req |->
                             !fine_left[CNT_W-1] && (fine_left != 0) && !fine_kept[CNT_W-1])
            else $error("collapse-%0d read a G row that was not complete or already released", level + 1);

            // Gk rows in count order
            reg             fine_seen;
            reg [CNT_W-1:0] fine_last;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fine_seen <= 1'b0;
                    fine_last <= {CNT_W{1'b0}};
                end else if (fine_req) begin
                    fine_seen <= 1'b1;
                    fine_last <= fine_row;
                end
            end

            assert property (@(posedge clk) disable iff (!rst_n) fine_req && fine_seen && (fine_row != fine_last) |->
                             (fine_row == fine_last + 1'b1))
            else $error("collapse-%0d skipped or repeated a G row", level + 1);

            // G' store occupancy at each row's first sample
            reg             out_in_row;
            reg [CNT_W-1:0] out_rows;
            wire [CNT_W-1:0] out_held = out_rows - out_release;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    out_in_row <= 1'b0;
                    out_rows   <= {CNT_W{1'b0}};
                end else if (coll_valid[level]) begin
                    out_in_row <= !coll_eol[level];
                    if (!out_in_row) begin
                        out_rows <= out_rows + 1'b1;
                    end
                end
            end

            assert property (@(posedge clk) disable iff (!rst_n) coll_valid[level] && !out_in_row |->
                             (out_held < OUT_ROWS))
            else $error("collapse-%0d started a G' row with no free row in its store", level + 1);

            // Releases
            reg  [CNT_W-1:0] fine_release_q;
            reg  [CNT_W-1:0] crs_release_q;
            reg  [CNT_W-1:0] gp_release_q;
            wire [CNT_W-1:0] fine_step = fine_release - fine_release_q;
            wire [CNT_W-1:0] crs_step = crs_release - crs_release_q;
            wire [CNT_W-1:0] gp_step = gp_release - gp_release_q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fine_release_q <= {CNT_W{1'b0}};
                    crs_release_q  <= {CNT_W{1'b0}};
                    gp_release_q   <= {CNT_W{1'b0}};
                end else begin
                    fine_release_q <= fine_release;
                    crs_release_q  <= crs_release;
                    gp_release_q   <= gp_release;
                end
            end

            assert property (@(posedge clk) disable iff (!rst_n) !fine_step[CNT_W-1] && !crs_step[CNT_W-1] &&
                             ((level == 1) || !gp_step[CNT_W-1]))
            else $error("collapse-%0d release moved back", level + 1);
        end
    endgenerate

endmodule
