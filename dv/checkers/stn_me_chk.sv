// Invariants of stn_me: one access per RAM and clock, credit bounds and complete rows only.
//
// bind stn_me stn_me_chk #(
//     .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
//     .MAX_WIDTH       (MAX_WIDTH),
//     .SEARCH_RANGE    (SEARCH_RANGE),
//     .ADDR_WIDTH      (ADDR_WIDTH)
// ) u_me_chk (
//     .*,
//     .rp_build_valid(u_ref.me_valid_s1),
//     .me_rp_used    (u_ctrl.me_rp_used),
//     .me_state      (u_ctrl.me_state)
// );
module stn_me_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_flush,
    me_cpram_wr_req,
    me_cpram_rd_req,
    me_rpram_wr_req,
    me_rpram_rd_req,
    me_sadram_wr_req,
    me_sadram_rd_req,
    me_vecram_wr_req,
    me_vec_wpar,
    me_cp_rows,
    me_cp_done,
    me_srch_row,
    me_run,
    me_rp_rows,
    me_rp_done,
    me_rp_pos,
    me_rp_need,
    me_fr_ref_present,
    me_vec_claim,
    me_vec_rows,
    band_vec_done,
    me_sad_valid,
    me_poison,
    band_rp_valid,
    band_rp_eol,
    rp_build_valid,
    me_rp_used,
    me_state,
    me_pipe_busy
);

    `include "stn_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire regs_flush;
    input wire [CPROXY_ROWS-1:0] me_cpram_wr_req;
    input wire [CPROXY_ROWS-1:0] me_cpram_rd_req;
    input wire [RPROXY_ROWS-1:0] me_rpram_wr_req;
    input wire [RPROXY_ROWS-1:0] me_rpram_rd_req;
    input wire me_sadram_wr_req;
    input wire me_sadram_rd_req;
    input wire [1:0] me_vecram_wr_req;
    input wire me_vec_wpar;
    input wire [CNT_W-1:0] me_cp_rows;
    input wire [CNT_W-1:0] me_cp_done;
    input wire [CNT_W-1:0] me_srch_row;
    input wire me_run;
    input wire [CNT_W-1:0] me_rp_rows;
    input wire [CNT_W-1:0] me_rp_done;
    input wire [CNT_W-1:0] me_rp_pos;
    input wire [1:0] me_rp_need;
    input wire me_fr_ref_present;
    input wire [CNT_W-1:0] me_vec_claim;
    input wire [CNT_W-1:0] me_vec_rows;
    input wire [CNT_W-1:0] band_vec_done;
    input wire me_sad_valid;
    input wire me_poison;
    input wire band_rp_valid;
    input wire band_rp_eol;
    input wire rp_build_valid;  // write stage of the reference proxy builder
    input wire [CNT_W-1:0] me_rp_used;
    input wire [2:0] me_state;  // row sequencer, 0 is idle
    input wire me_pipe_busy;

    // Pair rows taken since the last flush. A pair taken in the flush cycle was sent
    // before it, so it is not counted.
    reg [CNT_W-1:0] rp_taken;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rp_taken <= {CNT_W{1'b0}};
        end else if (regs_flush) begin
            rp_taken <= {CNT_W{1'b0}};
        end else if (band_rp_valid && band_rp_eol) begin
            rp_taken <= rp_taken + 1'b1;
        end
    end

    wire [CNT_W-1:0] cp_held = me_cp_rows - me_cp_done;
    wire [CNT_W-1:0] cp_ahead = me_cp_rows - me_srch_row;
    wire [CNT_W-1:0] rp_held = me_rp_rows - me_rp_done;
    wire [CNT_W-1:0] rp_ahead = me_rp_rows - me_rp_pos;
    wire [CNT_W-1:0] vec_unread = me_vec_rows - band_vec_done;
    wire [CNT_W-1:0] vec_claimed = me_vec_claim - band_vec_done;
    wire [CNT_W-1:0] vec_open = me_vec_claim - me_vec_rows;
    wire [CNT_W-1:0] rp_unbuilt = rp_taken - me_rp_rows;
    wire [CNT_W-1:0] rp_unused = me_rp_rows - me_rp_used;

    // ONE ACCESS PER RAM AND CLOCK
    genvar s;
    generate
        for (s = 0; s < CPROXY_ROWS; s = s + 1) begin : g_cp
            a_cp_port :
            assert property (@(posedge clk) disable iff (!rst_n) !(me_cpram_wr_req[s] && me_cpram_rd_req[s]))
            else $error("current proxy RAM %0d written and read in one clock", s);
        end
        for (s = 0; s < RPROXY_ROWS; s = s + 1) begin : g_rp
            a_rp_port :
            assert property (@(posedge clk) disable iff (!rst_n) !(me_rpram_wr_req[s] && me_rpram_rd_req[s]))
            else $error("reference proxy RAM %0d written and read in one clock", s);
        end
        for (s = 0; s < 2; s = s + 1) begin : g_vec
            // The band may read only rows below me_vec_rows, and the row written is me_vec_rows.
            a_vec_port :
            assert property (@(posedge clk) disable iff (!rst_n)
                me_vecram_wr_req[s] |-> (vec_unread == 0) || ((vec_unread == 1) && (band_vec_done[0] != s)))
            else $error("vector buffer parity %0d written while the band may read it", s);
        end
    endgenerate

    a_sad_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(me_sadram_wr_req && me_sadram_rd_req))
    else $error("SAD RAM written and read in one clock");

    a_vec_parity :
    assert property (@(posedge clk) disable iff (!rst_n) |me_vecram_wr_req |-> (me_vec_wpar == me_vec_rows[0]))
    else $error("vector write to the wrong block-row parity");

    // CREDIT AND COUNTER BOUNDS
    a_cp_held :
    assert property (@(posedge clk) disable iff (!rst_n) cp_held <= CPROXY_ROWS)
    else $error("more current proxy rows held than the buffer has");

    a_rp_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rp_held) <= RPROXY_ROWS)
    else $error("more reference proxy rows held than the ring has");

    a_vec_claimed :
    assert property (@(posedge clk) disable iff (!rst_n) vec_claimed <= 2)
    else $error("more block rows claimed than the vector buffer holds (%0d)", vec_claimed);

    // A short last block row can be claimed while the row above it still drains.
    a_vec_open :
    assert property (@(posedge clk) disable iff (!rst_n) vec_open <= 2)
    else $error("more than two block rows of vectors in flight (%0d)", vec_open);

    a_vec_unread :
    assert property (@(posedge clk) disable iff (!rst_n) vec_unread <= 2)
    else $error("band finished a block row that was not written (%0d)", vec_unread);

    a_cp_done_step :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(me_cp_done) |-> (me_cp_done == $past(me_cp_done) + 1'b1))
    else $error("current rows released more than one at a time");

    a_rp_done_flush :
    assert property (@(posedge clk) disable iff (!rst_n) $past(regs_flush) |-> (me_rp_done == 0) && (me_rp_rows == 0))
    else $error("flush left reference proxy rows behind");

    // FLUSH
    // The flush clears the builder and the reference accounting of the sequencer, so
    // no pair may wait to be counted and no row search may be left to finish.
    a_flush_builder_empty :
    assert property (@(posedge clk) disable iff (!rst_n) regs_flush |-> !band_rp_valid && !rp_build_valid)
    else $error("flush with a reference pair in flight: pair input %b, builder write stage %b",
                $sampled(band_rp_valid), $sampled(rp_build_valid));

    a_flush_search_idle :
    assert property (@(posedge clk) disable iff (!rst_n) regs_flush |->
        (me_state == 3'd0) && !me_pipe_busy && (cp_ahead == 1))
    else $error("flush while the search is busy: sequencer state %0d, pipeline busy %b, %0d current proxy rows waiting",
                $sampled(me_state), $sampled(me_pipe_busy), CNT_W'($sampled(cp_ahead) - 1'b1));

    // A count that a late event advanced after the flush runs ahead of the count it
    // follows, and the difference wraps.
    a_rp_built :
    assert property (@(posedge clk) disable iff (!rst_n) rp_unbuilt <= 1)
    else $error("reference proxy rows built since the flush ran ahead of the pairs taken (%0d)", $sampled(rp_unbuilt));

    a_rp_used :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rp_unused) <= RPROXY_ROWS)
    else $error("reference proxy rows searched since the flush ran ahead of the rows built (%0d)", $sampled(rp_unused));

    // COMPLETE ROWS ONLY
    a_cp_complete :
    assert property (@(posedge clk) disable iff (!rst_n) |me_cpram_rd_req |-> me_run && (cp_ahead >= 1) && (cp_ahead <= CPROXY_ROWS))
    else $error("search read a current proxy row that is not complete or already released");

    a_rp_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        |me_rpram_rd_req |-> me_run && me_fr_ref_present && (rp_ahead > {{(CNT_W - 2) {1'b0}}, me_rp_need}) && (int'(rp_ahead) <= RPROXY_ROWS))
    else $error("search read a reference proxy row that is not complete");

    a_rp_no_ref :
    assert property (@(posedge clk) disable iff (!rst_n) me_run && !me_fr_ref_present |-> !(|me_rpram_rd_req))
    else $error("frame without a reference read the reference proxy");

    // STATISTICS
    a_stat_excl :
    assert property (@(posedge clk) disable iff (!rst_n) !(me_sad_valid && me_poison))
    else $error("a poisoned block row was counted");

endmodule
