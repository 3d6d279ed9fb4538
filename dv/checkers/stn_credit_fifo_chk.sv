// Invariants of stn_credit_fifo: bounds, credits and the accounting of its entries.
module stn_credit_fifo_chk #(
    parameter DATA_W         = 32,
    parameter DEPTH          = 16,
    parameter MAX_ARRAY_BITS = 4096,
    parameter LEVEL_W        = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_reserve,
    input logic               in_credit,
    input logic               in_valid,
    input logic               out_valid,
    input logic               out_ready,
    input logic [ DATA_W-1:0] out_data,
    input logic [LEVEL_W-1:0] level,
    input logic [LEVEL_W-1:0] free_count,
    input logic [  DEPTH-1:0] wr_sel,
    input logic [  DEPTH-1:0] rd_sel
);

  // Assertions sample the reset synchronously through disable iff, which is intended.
  /* verilator lint_off SYNCASYNCNET */

  localparam COUNT_W = LEVEL_W + 1;
  localparam SLICE_MAX = MAX_ARRAY_BITS / DEPTH;
  localparam SLICE_W = (SLICE_MAX < DATA_W) ? SLICE_MAX : DATA_W;

  wire pop = out_valid && out_ready;

  // RESERVED ENTRIES NOT YET WRITTEN
  logic [COUNT_W-1:0] reserved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reserved <= '0;
    else reserved <= reserved + COUNT_W'(in_reserve) - COUNT_W'(in_valid);
  end

  // STORAGE
  initial begin
    assert (SLICE_W * DEPTH <= MAX_ARRAY_BITS && SLICE_W >= 1)
    else $error("stn_credit_fifo: a slice of %0d x %0d bits exceeds %0d", SLICE_W, DEPTH, MAX_ARRAY_BITS);
  end

  a_pointers_one_hot : assert property (@(posedge clk) disable iff (!rst_n) $onehot(wr_sel) && $onehot(rd_sel))
  else $error("stn_credit_fifo: pointers %b %b not one-hot", wr_sel, rd_sel);

  // BOUNDS
  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> level != LEVEL_W'(DEPTH))
  else $error("stn_credit_fifo: write into a full FIFO");

  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("stn_credit_fifo: level %0d above the depth", level);

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != '0))
  else $error("stn_credit_fifo: out_valid %b at level %0d", out_valid, level);

  a_head_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("stn_credit_fifo: head changed before it was taken");

  // CREDITS
  a_reserve_with_credit : assert property (@(posedge clk) disable iff (!rst_n) in_reserve |-> in_credit)
  else $error("stn_credit_fifo: entry reserved without a credit");

  a_credit_has_entry : assert property (@(posedge clk) disable iff (!rst_n) in_credit |-> free_count != '0)
  else $error("stn_credit_fifo: credit with no free entry");

  a_write_reserved : assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> reserved != '0)
  else $error("stn_credit_fifo: write that was never reserved");

  a_accounting : assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(free_count) + COUNT_W'(level) + reserved == COUNT_W'(DEPTH))
  else $error("stn_credit_fifo: free %0d + filled %0d + reserved %0d is not the depth %0d", free_count, level,
              reserved, DEPTH);

  // COVERS
  c_full : cover property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(DEPTH));
  c_no_credit : cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);
  c_wrap : cover property (@(posedge clk) disable iff (!rst_n) pop && rd_sel[DEPTH-1]);
  c_write_and_pop : cover property (@(posedge clk) disable iff (!rst_n) in_valid && pop);
  c_credit_back : cover property (@(posedge clk) disable iff (!rst_n) !in_credit ##1 in_credit);

  /* verilator lint_on SYNCASYNCNET */

endmodule
