module stn_dm_xstart_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tuser,
    input logic m_axis_tlast,
    input logic pready,
    input logic pslverr,
    input logic irq_frame_done,
    input logic irq_error
);

  localparam int COUNT = 8;
  localparam string NAMES[COUNT] = '{
      "s_axis_tready", "m_axis_tvalid", "m_axis_tuser", "m_axis_tlast", "pready", "pslverr",
      "irq_frame_done", "irq_error"};

  wire [COUNT-1:0] controls = {
      irq_error, irq_frame_done, pslverr, pready, m_axis_tlast, m_axis_tuser, m_axis_tvalid,
      s_axis_tready};

  // RESET WINDOW
  // Checking starts at the first rising edge after the first reset has been released and
  // goes on through later resets, since the block's outputs must be known in reset too.
  bit reset_seen = 0;
  bit released = 0;
  int unsigned checked = 0;
  int unsigned unknown = 0;
  int unsigned unknown_at_start = 0;
  time first_check = 0;

  initial begin
    #0;
    unknown_at_start = $countbits(controls, 1'bx, 1'bz);
    $display("X start: %0d of %0d control outputs unknown at time 0", unknown_at_start, COUNT);
  end

  always @(negedge rst_n) reset_seen = 1;
  always @(posedge rst_n) if (reset_seen) released = 1;

  // CHECK
  always @(posedge clk) begin
    if (released) begin
      if (checked == 0) first_check = $time;
      checked++;
    end
  end

  for (genvar i = 0; i < COUNT; i++) begin : g_known
    a_known : assert property (@(posedge clk) released |-> !$isunknown(controls[i]))
    else begin
      unknown++;
      $error("X start: %s is %b", NAMES[i], $sampled(controls[i]));
    end
  end

  final begin
    if (checked == 0) $error("X start: no cycle was checked");
    $display("X start: %0d cycles checked from %0t, %0d unknown samples", checked, first_check, unknown);
  end

endmodule
