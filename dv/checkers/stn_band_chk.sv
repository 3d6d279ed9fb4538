// Invariants of stn_band: one access per row RAM and clock, credit bounds and complete rows only.
//
// bind stn_band stn_band_chk #(
//     .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
//     .MAX_WIDTH       (MAX_WIDTH),
//     .SEARCH_RANGE    (SEARCH_RANGE),
//     .ADDR_WIDTH      (ADDR_WIDTH)
// ) u_band_chk (
//     .*,
//     .ref_wr_valid(u_ref.wr_valid_s1),
//     .mc_state    (u_mc.state)
// );
module stn_band_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_flush,
    band_ready,
    band_fill_ready,
    band_win_valid,
    tnr_credit,
    cur_wr_req,
    cur_pair_req,
    cur_win_req,
    ref_wr_req,
    ref_pair_req,
    ref_mc_req,
    cur_rows_started,
    cur_rows_done,
    cur_cp_started,
    cur_released,
    cur_row_open,
    cur_row_slot,
    me_cp_done,
    ref_rows_started,
    ref_rows_done,
    ref_rp_started,
    ref_row_open,
    ref_row_slot,
    band_ref_released,
    me_rp_done,
    me_vec_rows,
    band_vec_done,
    mc_in_flight,
    fq_used,
    rd_fill_valid,
    ref_wr_valid,
    band_rp_valid,
    band_rp_eol,
    mc_state
);

    `include "stn_defs.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam MC_DEPTH = 8;
    localparam FQ_DEPTH = 4;

    input wire clk;
    input wire rst_n;
    input wire regs_flush;
    input wire band_ready;
    input wire band_fill_ready;
    input wire band_win_valid;
    input wire tnr_credit;
    input wire [CUR_ROWS-1:0] cur_wr_req;
    input wire [CUR_ROWS-1:0] cur_pair_req;
    input wire [CUR_ROWS-1:0] cur_win_req;
    input wire [REF_ROWS-1:0] ref_wr_req;
    input wire [REF_ROWS-1:0] ref_pair_req;
    input wire [REF_ROWS-1:0] ref_mc_req;
    input wire [CNT_W-1:0] cur_rows_started;
    input wire [CNT_W-1:0] cur_rows_done;
    input wire [CNT_W-1:0] cur_cp_started;
    input wire [CNT_W-1:0] cur_released;
    input wire cur_row_open;
    input wire [CUR_RW-1:0] cur_row_slot;
    input wire [CNT_W-1:0] me_cp_done;
    input wire [CNT_W-1:0] ref_rows_started;
    input wire [CNT_W-1:0] ref_rows_done;
    input wire [CNT_W-1:0] ref_rp_started;
    input wire ref_row_open;
    input wire [REF_RW-1:0] ref_row_slot;
    input wire [CNT_W-1:0] band_ref_released;
    input wire [CNT_W-1:0] me_rp_done;
    input wire [CNT_W-1:0] me_vec_rows;
    input wire [CNT_W-1:0] band_vec_done;
    input wire [3:0] mc_in_flight;
    input wire [2:0] fq_used;
    input wire rd_fill_valid;
    input wire ref_wr_valid;  // write stage of the reference ring
    input wire band_rp_valid;
    input wire band_rp_eol;
    input wire [1:0] mc_state;  // MC walker, 0 is idle

    wire [CNT_W-1:0] cur_held = cur_rows_started - cur_released;
    wire [CNT_W-1:0] cur_complete = cur_rows_done - cur_released;
    wire [CNT_W-1:0] cur_open = cur_rows_started - cur_rows_done;
    wire [CNT_W-1:0] cp_held = cur_cp_started - me_cp_done;
    wire [CNT_W-1:0] ref_held = ref_rows_started - band_ref_released;
    wire [CNT_W-1:0] ref_complete = ref_rows_done - band_ref_released;
    wire [CNT_W-1:0] rp_held = ref_rp_started - me_rp_done;
    wire [CNT_W-1:0] vec_unread = me_vec_rows - band_vec_done;

    // Pair rows sent since the last flush. A pair sent in the flush cycle was started
    // before it, so it is not counted.
    reg [CNT_W-1:0] rp_sent;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rp_sent <= {CNT_W{1'b0}};
        end else if (regs_flush) begin
            rp_sent <= {CNT_W{1'b0}};
        end else if (band_rp_valid && band_rp_eol) begin
            rp_sent <= rp_sent + 1'b1;
        end
    end

    wire [CNT_W-1:0] ref_open = ref_rows_started - ref_rows_done;
    wire [CNT_W-1:0] rp_unsent = ref_rp_started - rp_sent;

    // ONE ACCESS PER RAM AND CLOCK
    // A current ring slot k holds a complete row when its count lies in [released, done),
    // which for a ring of 16 rows and 8-bit counts is (k - released) mod 16 < done - released.
    genvar k;
    generate
        for (k = 0; k < CUR_ROWS; k = k + 1) begin : g_cur
            wire [CUR_RW-1:0] slot_age = k[CUR_RW-1:0] - cur_released[CUR_RW-1:0];
            wire              slot_complete = ({{(CNT_W - CUR_RW) {1'b0}}, slot_age} < cur_complete);

            a_cur_port :
            assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cur_wr_req[k], cur_pair_req[k], cur_win_req[k]}))
            else $error("current ring RAM %0d has more than one access in a clock", k);

            a_cur_win_complete :
            assert property (@(posedge clk) disable iff (!rst_n) cur_win_req[k] |-> slot_complete)
            else $error("window read of current slot %0d, which holds no complete row", k);

            a_cur_pair_complete :
            assert property (@(posedge clk) disable iff (!rst_n) cur_pair_req[k] |-> slot_complete)
            else $error("pair read of current slot %0d, which holds no complete row", k);
        end

        for (k = 0; k < REF_ROWS; k = k + 1) begin : g_ref
            a_ref_port :
            assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ref_wr_req[k], ref_pair_req[k], ref_mc_req[k]}))
            else $error("reference ring RAM %0d has more than one access in a clock", k);
        end
    endgenerate

    a_cur_win_open_row :
    assert property (@(posedge clk) disable iff (!rst_n) cur_row_open |-> !cur_win_req[cur_row_slot])
    else $error("window read of the current row being written");

    a_ref_mc_open_row :
    assert property (@(posedge clk) disable iff (!rst_n) ref_row_open |-> !ref_mc_req[ref_row_slot])
    else $error("MC read of the reference row being filled");

    a_ref_mc_one_row :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ref_mc_req))
    else $error("MC fetch read two reference rows in one clock");

    // CREDIT AND COUNTER BOUNDS
    a_cur_held :
    assert property (@(posedge clk) disable iff (!rst_n) cur_held <= CUR_ROWS)
    else $error("current ring holds %0d rows", cur_held);

    a_cur_order :
    assert property (@(posedge clk) disable iff (!rst_n) (cur_complete <= CUR_ROWS) && (cur_open <= 1))
    else $error("current rows released before completion or two rows open");

    a_cp_held :
    assert property (@(posedge clk) disable iff (!rst_n) cp_held <= CPROXY_ROWS)
    else $error("%0d current proxy rows started without credit", cp_held);

    a_ref_held :
    assert property (@(posedge clk) disable iff (!rst_n) (int'(ref_held) <= REF_ROWS) && (int'(ref_complete) <= REF_ROWS))
    else $error("reference ring holds %0d rows", ref_held);

    a_rp_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rp_held) <= RPROXY_ROWS)
    else $error("%0d reference proxy rows started without credit", rp_held);

    a_vec_done :
    assert property (@(posedge clk) disable iff (!rst_n) vec_unread <= 2)
    else $error("band_vec_done passed me_vec_rows (%0d)", vec_unread);

    a_mc_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) mc_in_flight <= MC_DEPTH)
    else $error("%0d MC blocks in flight", mc_in_flight);

    a_frame_queue :
    assert property (@(posedge clk) disable iff (!rst_n) fq_used <= FQ_DEPTH)
    else $error("frame queue overflow");

    a_flush_counts :
    assert property (@(posedge clk) disable iff (!rst_n) $past(regs_flush) |->
        (ref_rows_started == 0) && (ref_rp_started == 0) && (band_ref_released == 0))
    else $error("flush left reference counts behind");

    // FLUSH
    // The flush clears the counts of the reference side at once, so nothing that was
    // fetched or issued before it may still be on its way to one of them.
    a_flush_ring_empty :
    assert property (@(posedge clk) disable iff (!rst_n) regs_flush |->
        !rd_fill_valid && !ref_row_open && !ref_wr_valid && !band_rp_valid)
    else $error("flush with a reference entry in flight: fill %b, open row %b, write stage %b, pair stage %b",
                $sampled(rd_fill_valid), $sampled(ref_row_open), $sampled(ref_wr_valid), $sampled(band_rp_valid));

    // The MC walker clears its reference slot only while idle, and the window builder
    // releases reference rows until the last row of a frame has left.
    a_flush_band_idle :
    assert property (@(posedge clk) disable iff (!rst_n) regs_flush |->
        (mc_state == 2'd0) && (mc_in_flight == 4'd0) && (fq_used == 3'd0))
    else $error("flush while the band holds a frame: MC walker state %0d, %0d MC blocks, %0d frames queued",
                $sampled(mc_state), $sampled(mc_in_flight), $sampled(fq_used));

    // A count that a late event advanced after the flush runs ahead of the count it
    // follows, and the difference wraps.
    a_ref_rows_open :
    assert property (@(posedge clk) disable iff (!rst_n) ref_open <= 1)
    else $error("%0d reference rows open, or a row completed that was not started since the flush", $sampled(ref_open));

    a_ref_pairs_sent :
    assert property (@(posedge clk) disable iff (!rst_n) rp_unsent <= 1)
    else $error("reference pairs sent since the flush ran ahead of the pair rows started (%0d)", $sampled(rp_unsent));

    a_ref_release_order :
    assert property (@(posedge clk) disable iff (!rst_n) int'(ref_complete) <= REF_ROWS)
    else $error("band_ref_released passed the reference rows completed since the flush (%0d)", $sampled(ref_complete));

    // HANDSHAKES
    a_ready_in_row :
    assert property (@(posedge clk) disable iff (!rst_n) cur_row_open |-> band_ready)
    else $error("band_ready fell inside a row");

    a_fill_ready_in_row :
    assert property (@(posedge clk) disable iff (!rst_n) ref_row_open |-> band_fill_ready)
    else $error("band_fill_ready fell inside a reference row");

    a_win_credit :
    assert property (@(posedge clk) disable iff (!rst_n) band_win_valid |-> tnr_credit)
    else $error("window beat issued without tnr_credit");

    /* verilator lint_on SYNCASYNCNET */

endmodule
