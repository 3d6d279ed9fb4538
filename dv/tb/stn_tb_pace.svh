// PACED SINK
// S <period> [<offset>] takes effect at once, or offset clocks after the next beat is presented.
// While a period is set the sink takes one beat, then holds ready low for period - 1 clocks.
// Period 0 gives the sink back its random stalls. The sink draws ready from sink_stall_pct, so
// the pacing sets that to 0 or 100 at every falling edge, ahead of the edge that draws it.
int unsigned pace_period = 0;
int unsigned pace_wait = 0;
int unsigned pace_saved_pct = 0;

always @(negedge clk) begin
  if (pace_period > 0) begin
    if (pace_wait > 0) pace_wait--;
    else if (m_axis_tvalid && m_axis_tready) pace_wait = pace_period - 1;
    sink_stall_pct = pace_wait > 0 ? 100 : 0;
  end
end

task automatic set_pace(input int unsigned period);
  if (period > 0 && pace_period == 0) pace_saved_pct = sink_stall_pct;
  if (period == 0 && pace_period > 0) sink_stall_pct = pace_saved_pct;
  pace_period = period;
  pace_wait = 0;
  $display("[%0t] sink pacing %0d at edge %0d", $time, period, cycle);
endtask

// The driver counts a presentation just after a falling edge, so it is looked for a moment later
task automatic pace_after_present(input int unsigned period, input int offset, input int target);
  while (presented_count < target) begin
    @(negedge clk);
    #(SETTLE);
  end
  repeat (offset) @(negedge clk);
  set_pace(period);
endtask

// HELD-BEAT WRITES
// P <offset> <addr> <data>: a write that completes offset clocks after the next beat is
// presented, while that beat still waits at the port. A write that completes at or before the
// beat's acceptance is in the snapshot of a frame the beat starts, whatever the input buffer
// holds. The test fails when the beat was taken earlier.
int beats_taken = 0;
int held_beat = 0;  // number of the beat the pending write waits on, or 0
logic [11:0] held_addr;
logic [31:0] held_data;
int held_line;

always @(posedge clk) begin
  if (held_beat > 0 && rst_n && psel && penable && pready && pwrite && paddr == held_addr &&
      pwdata == held_data) begin
    if (beats_taken >= held_beat)
      fail($sformatf("stim.txt line %0d: beat %0d was taken before its held write completed at edge %0d",
                     held_line, held_beat, cycle + 1));
    else
      $display("[%0t] stim.txt line %0d: write of %03h done at edge %0d with beat %0d held", $time,
               held_line, held_addr, cycle + 1, held_beat);
    held_beat = 0;
  end
  if (rst_n && s_axis_tvalid && s_axis_tready) beats_taken++;
end

task automatic extra_command(input string command, input string line, input int line_number,
                             output bit known);
  int period;
  int offset;
  int target;
  longint unsigned address;
  logic [31:0] value;
  timed_t access;
  known = 1;
  case (command)
    "S": begin
      if (word_count(line) > 2 && $sscanf(line, "%s %d %d", command, period, offset) == 3) begin
        target = presented_count + 1;
        fork
          pace_after_present(period, offset, target);
        join_none
      end else if ($sscanf(line, "%s %d", command, period) == 2) begin
        set_pace(period);
      end else begin
        fail($sformatf("stim.txt line %0d: bad sink pacing %s", line_number, line));
      end
    end
    "P": begin
      if ($sscanf(line, "%s %d %h %h", command, offset, address, value) != 4 || offset < 2 ||
          held_beat > 0)
        fail($sformatf("stim.txt line %0d: bad held-beat write %s", line_number, line));
      access        = '0;
      access.kind   = EV_PRESENT;
      access.target = presented_count + 1;
      access.offset = offset;
      access.write  = 1'b1;
      access.addr   = address[11:0];
      access.data   = value;
      access.mask   = '1;
      access.line   = line_number;
      held_beat     = beats_taken + 1;
      held_addr     = address[11:0];
      held_data     = value;
      held_line     = line_number;
      arm_timed(access);
    end
    default: known = 0;
  endcase
endtask
