module stn_xstart_chk #(
    parameter int    COUNT = 8,
    parameter string NAMES = ""  // control names, bit 0 first, separated by spaces
) (
    input logic             clk,
    input logic             rst_n,
    input logic [COUNT-1:0] controls
);

  // Name of control i, for the messages
  function automatic string name_of(int index);
    int word = 0;
    int first = 0;
    for (int c = 0; c <= NAMES.len(); c++) begin
      if (c == NAMES.len() || NAMES[c] == " ") begin
        if (word == index) return NAMES.substr(first, c - 1);
        word++;
        first = c + 1;
      end
    end
    return $sformatf("control %0d", index);
  endfunction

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
  // Assertions sample the values settled before each rising edge, so the flops' own updates
  // at the edge do not race the check.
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
      $error("X start: %s is %b", name_of(i), $sampled(controls[i]));
    end
  end

  final begin
    if (checked == 0) $error("X start: no cycle was checked");
    $display("X start: %0d cycles checked from %0t, %0d unknown samples", checked, first_check, unknown);
  end

endmodule
