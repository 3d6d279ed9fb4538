// Port invariants of each row RAM of the demosaic: one defined access per clock, in range.
//
// bind stn_ram_sp stn_dm_ram_chk #(
//     .DATA_W(DATA_W),
//     .DEPTH (DEPTH),
//     .ADDR_W(ADDR_W)
// ) u_ram_chk (.*);
module stn_dm_ram_chk #(
    parameter DATA_W = 192,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [DATA_W-1:0] wdata
);

  // The wrapper has no reset, so the checks start after the first clock edge, when the reset of
  // the driving flops has taken hold.
  bit clocked = 0;
  always @(posedge clk) clocked <= 1'b1;

  // A single port takes a read or a write in one clock. An enable or write enable that is not
  // a clean 0 or 1 means two drivers disagree, which is the symptom of two accesses at once.
  a_one_access : assert property (@(posedge clk) clocked |-> !$isunknown(en) &&
      (!en || !$isunknown(we)))
  else $error("row RAM enable %b, write enable %b", en, we);

  a_addr_range : assert property (@(posedge clk) clocked && en |-> !$isunknown(addr) &&
      32'(addr) < DEPTH)
  else $error("row RAM address %0d outside its %0d entries", addr, DEPTH);

  a_wdata_known : assert property (@(posedge clk) clocked && en && we |-> !$isunknown(wdata))
  else $error("row RAM written with unknown data");

  // COVERS
  c_write : cover property (@(posedge clk) clocked && en && we);
  c_read : cover property (@(posedge clk) clocked && en && !we);
  c_last_entry : cover property (@(posedge clk) clocked && en && 32'(addr) == DEPTH - 1);

endmodule
