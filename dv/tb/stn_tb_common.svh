// SETTINGS
string case_dir = ".";
int unsigned sink_stall_pct = 0;
int unsigned sink_stall_run = 1;
int unsigned sink_stall_left = 0;
int unsigned src_seed = 1;
int unsigned sink_seed = 3;
int unsigned watchdog = 200000;
int unsigned poll_gap = 16;

// STATE
string stim_lines[$];
bit beat_held = 0;  // the next B line's beat is already on the bus
bit held_accepted = 0;
int errors = 0;
int mismatches = 0;
int received = 0;
int ready_drop = 0;
bit stream_started = 0;
bit waiting = 0;
bit finished = 0;
string activity = "reset";  // driver step, for the watchdog report
string activity_step = "reset";
int unsigned idle_cycles = 0;
int unsigned sink_rng;
int out_fd;

logic [OUT_W-1:0] exp_data[$];
bit exp_user[$];
bit exp_last[$];
exp_kind_t exp_kind[$];
int exp_length[$];  // entries per alternative, on an EXP_ALT line
int exp_next = 0;
int drains_seen = 0;
int drain_marks = 0;

// alternative region of expect.txt being matched
int alt_base = -1;
int alt_length = 0;
int alt_offset = 0;
bit [1:0] alt_live = 2'b00;

// timed accesses
timed_t timed_queue[$];
int timed_pending = 0;
int presented_count = 0;
int accepted_count = 0;
int out_end_count = 0;
int irq_rise_count[2] = '{0, 0};
bit [1:0] irq_previous = 2'b00;

// frame ends planned for accesses timed before them
int early_out_end = 0;  // queued accesses timed on OEND with an offset below 2
bit sink_hold = 0;
longint sink_release = -1;  // rising edge at which the sink raises ready for the planned end
longint out_end_plan = -1;

// raise and clear in one cycle, per IRQ_STATUS bit
bit collide_watch[2] = '{0, 0};
bit collide_high_at_arm[2] = '{0, 0};
longint collide_raised[2] = '{-1, -1};
longint collide_write[2] = '{-1, -1};
int collide_hits[2] = '{0, 0};
int collide_points[2] = '{0, 0};

// APB bus and background reads
bit apb_busy = 0;
longint apb_done_edge = -1;  // completion edge of the last access
bit last_slverr = 0;
bit background_on = 0;
bit background_started = 0;
int unsigned background_low = 0;
int unsigned background_high = 0;
int unsigned background_rng = 1;
int background_reads = 0;
logic [31:0] sticky_irq = '0;
logic [31:0] sticky_err = '0;
logic [31:0] last_frame_count = '0;

function automatic int unsigned sink_random();
  sink_rng ^= sink_rng << 13;
  sink_rng ^= sink_rng >> 17;
  sink_rng ^= sink_rng << 5;
  return sink_rng;
endfunction

function automatic int word_count(string line);
  int count = 0;
  bit in_word = 0;
  for (int i = 0; i < line.len(); i++) begin
    bit blank = line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r";
    if (!blank && !in_word) count++;
    in_word = !blank;
  end
  return count;
endfunction

function automatic void fail(string message);
  errors++;
  $error("%s", message);
endfunction

// EXPECTED BEATS
function automatic void load_expected(string path);
  int fd;
  string line;
  string word;
  logic [OUT_W-1:0] data;
  int user;
  int last;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", word) != 1) continue;
    if (word == "X") begin
      exp_kind.push_back(EXP_RESET);
      exp_data.push_back('0);
      exp_user.push_back(0);
      exp_last.push_back(0);
    end else if (word == "D") begin
      exp_kind.push_back(EXP_DRAIN);
      drain_marks++;
      exp_data.push_back('0);
      exp_user.push_back(0);
      exp_last.push_back(0);
    end else if (word == "A") begin
      if ($sscanf(line, "%s %d", word, user) != 2 || user <= 0)
        fail($sformatf("bad line in expect.txt: %s", line));
      exp_kind.push_back(EXP_ALT);
      exp_length.push_back(user);
      exp_data.push_back('0);
      exp_user.push_back(0);
      exp_last.push_back(0);
    end else if ($sscanf(line, "%h %d %d", data, user, last) == 3) begin
      exp_kind.push_back(EXP_BEAT);
      exp_data.push_back(data);
      exp_user.push_back(user[0]);
      exp_last.push_back(last[0]);
    end else begin
      fail($sformatf("bad line in expect.txt: %s", line));
    end
    if (exp_length.size() < exp_kind.size()) exp_length.push_back(0);
  end
  $fclose(fd);
endfunction

// An alternative region holds two runs of equal shape, of which the output must follow one.
// Drain marks sit at the same places in both and count once.
function automatic void leave_alternatives();
  $display("[%0t] expect.txt lines %0d to %0d: output followed alternative %s", $time,
           alt_base, alt_base + 2 * alt_length - 1,
           alt_live == 2'b11 ? "0 and 1" : (alt_live[0] ? "0" : "1"));
  exp_next = alt_base + 2 * alt_length;
  alt_base = -1;
endfunction

function automatic void skip_drain_marks();
  while (1) begin
    if (alt_base >= 0) begin
      if (alt_offset >= alt_length) leave_alternatives();
      else if (exp_kind[alt_base+alt_offset] == EXP_DRAIN) begin
        alt_offset++;
        drains_seen++;
      end else return;
    end else if (exp_next < exp_kind.size() && exp_kind[exp_next] == EXP_DRAIN) begin
      exp_next++;
      drains_seen++;
    end else if (exp_next < exp_kind.size() && exp_kind[exp_next] == EXP_ALT) begin
      alt_base   = exp_next + 1;
      alt_length = exp_length[exp_next];
      alt_offset = 0;
      alt_live   = 2'b11;
    end else return;
  end
endfunction

function automatic bit all_received();
  skip_drain_marks();
  if (alt_base >= 0) return 0;
  for (int i = exp_next; i < exp_kind.size(); i++)
    if (exp_kind[i] == EXP_BEAT || exp_kind[i] == EXP_ALT) return 0;
  return 1;
endfunction

// The next expected beat opens a frame, or nothing more is expected
function automatic bit frame_ends_here();
  skip_drain_marks();
  if (alt_base >= 0) return exp_user[alt_base+alt_offset];
  if (exp_next >= exp_kind.size()) return 1;
  if (exp_kind[exp_next] == EXP_BEAT) return exp_user[exp_next];
  return 0;
endfunction

// Beats not yet received when reset is applied are dropped up to the next reset mark
function automatic void discard_to_reset_mark();
  if (alt_base >= 0) begin
    for (int i = alt_offset; i < alt_length; i++)
      if (exp_kind[alt_base+i] == EXP_DRAIN) drains_seen++;
    exp_next = alt_base + 2 * alt_length;
    alt_base = -1;
  end
  while (exp_next < exp_kind.size() && exp_kind[exp_next] != EXP_RESET) begin
    if (exp_kind[exp_next] == EXP_DRAIN) drains_seen++;
    if (exp_kind[exp_next] == EXP_ALT) begin
      for (int i = 0; i < exp_length[exp_next]; i++)
        if (exp_kind[exp_next+1+i] == EXP_DRAIN) drains_seen++;
      exp_next += 2 * exp_length[exp_next];
    end
    exp_next++;
  end
  if (exp_next < exp_kind.size()) exp_next++;
endfunction

// OUTPUT SINK AND SCOREBOARD
// A stall lasts one cycle, or up to sink_stall_run cycles when that is above one. A run of one
// draws no extra numbers, so the ready pattern of a seed does not change.
always @(posedge clk or negedge rst_n) begin
  bit ready;
  if (!rst_n) begin
    m_axis_tready <= 1'b0;
    sink_stall_left = 0;
  end else begin
    if (sink_stall_left > 0) begin
      sink_stall_left--;
      ready = 1'b0;
    end else begin
      ready = (sink_random() % 100) >= sink_stall_pct;
      if (!ready && sink_stall_run > 1) sink_stall_left = sink_random() % sink_stall_run;
    end
    if (sink_release >= 0 && cycle + 1 >= sink_release) ready = 1'b1;
    else if (sink_hold) ready = 1'b0;
    m_axis_tready <= ready;
  end
end

always @(posedge clk) begin
  if (rst_n && m_axis_tvalid && m_axis_tready) begin
    received++;
    $fdisplay(out_fd, "%0h %0d %0d", m_axis_tdata, m_axis_tuser, m_axis_tlast);
    skip_drain_marks();
    if (alt_base >= 0) begin
      match_alternatives();
    end else if (exp_next >= exp_kind.size() || exp_kind[exp_next] != EXP_BEAT) begin
      mismatches++;
      if (mismatches <= 10)
        fail($sformatf("output beat %0d not expected: %0h %0d %0d", received - 1, m_axis_tdata,
                       m_axis_tuser, m_axis_tlast));
    end else begin
      if (m_axis_tdata !== exp_data[exp_next] || m_axis_tuser !== exp_user[exp_next] ||
          m_axis_tlast !== exp_last[exp_next]) begin
        mismatches++;
        if (mismatches <= 10)
          fail($sformatf("output beat %0d (expect.txt line %0d): expected %0h %0d %0d, seen %0h %0d %0d",
                         received - 1, exp_next + 1, exp_data[exp_next], exp_user[exp_next],
                         exp_last[exp_next], m_axis_tdata, m_axis_tuser, m_axis_tlast));
      end
      exp_next++;
    end
    if (frame_ends_here()) begin
      out_end_count++;
      if (out_end_plan >= 0 && out_end_plan != cycle + 1)
        fail($sformatf("frame end %0d planned at edge %0d, accepted at edge %0d", out_end_count,
                       out_end_plan, cycle + 1));
      out_end_plan = -1;
      sink_release = -1;
      timed_event(EV_OUT_END, out_end_count, cycle + 1);
    end
  end
end

function automatic void match_alternatives();
  bit [1:0] match;
  for (int a = 0; a < 2; a++) begin
    int i = alt_base + a * alt_length + alt_offset;
    match[a] = m_axis_tdata === exp_data[i] && m_axis_tuser === exp_user[i] &&
               m_axis_tlast === exp_last[i];
  end
  if ((match & alt_live) == 0) begin
    mismatches++;
    if (mismatches <= 10)
      fail($sformatf("output beat %0d (expect.txt line %0d or %0d): expected %0h %0d %0d or %0h %0d %0d, seen %0h %0d %0d",
                     received - 1, alt_base + alt_offset + 1, alt_base + alt_length + alt_offset + 1,
                     exp_data[alt_base+alt_offset], exp_user[alt_base+alt_offset],
                     exp_last[alt_base+alt_offset], exp_data[alt_base+alt_length+alt_offset],
                     exp_user[alt_base+alt_length+alt_offset], exp_last[alt_base+alt_length+alt_offset],
                     m_axis_tdata, m_axis_tuser, m_axis_tlast));
  end else begin
    alt_live &= match;
  end
  alt_offset++;
endfunction

// THROUGHPUT AND WATCHDOG
always @(posedge clk) begin
  if (block_ready && s_axis_tvalid && s_axis_tready) stream_started <= 1'b1;
  if (block_ready && stream_started && s_axis_tvalid && !s_axis_tready) ready_drop++;
  if ((s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready) || !waiting) begin
    idle_cycles <= 0;
  end else begin
    idle_cycles <= idle_cycles + 1;
    if (idle_cycles == watchdog) begin
      fail($sformatf("watchdog: no stream progress for %0d cycles during %s, %0d beats received, %s",
                     watchdog, activity, received, describe_state()));
      finish_test();
    end
  end
end

// STREAM EVENTS
// A beat held through reset can be taken while the driver is still busy with the lines between
// the reset and its B line, so it is taken off the bus here.
always @(posedge clk) if (beat_held && rst_n && s_axis_tvalid && s_axis_tready) held_accepted <= 1'b1;
always @(negedge clk) if (beat_held && held_accepted) s_axis_tvalid = 1'b0;

always @(posedge clk) begin
  if (rst_n && s_axis_tvalid && s_axis_tready) begin
    accepted_count++;
    timed_event(EV_ACCEPT, accepted_count, cycle + 1);
  end
end

// The interrupt pins are sampled like the APB data, so a rise first seen here was raised at the
// edge that `cycle` names.
always @(negedge clk) begin
  bit [1:0] pins;
  #(SETTLE);
  pins = {irq_error, irq_frame_done};
  for (int b = 0; b < 2; b++) begin
    if (pins[b] && !irq_previous[b]) begin
      irq_rise_count[b]++;
      if (collide_watch[b] && collide_raised[b] < 0) collide_raised[b] = cycle;
      timed_event(b == 0 ? EV_IRQ_DONE : EV_IRQ_ERROR, irq_rise_count[b], cycle);
    end
  end
  irq_previous = pins;
end

// TIMED ACCESSES
function automatic int event_count(int kind);
  case (kind)
    EV_PRESENT:  return presented_count;
    EV_ACCEPT:   return accepted_count;
    EV_OUT_END:  return out_end_count;
    EV_IRQ_DONE: return irq_rise_count[0];
    default:     return irq_rise_count[1];
  endcase
endfunction

// Beats still expected up to the end of the current frame, or -1 inside alternatives
function automatic int beats_left_in_frame();
  int left = 0;
  skip_drain_marks();
  if (alt_base >= 0) return -1;
  for (int i = exp_next; i < exp_kind.size(); i++) begin
    if (exp_kind[i] == EXP_DRAIN) continue;
    if (exp_kind[i] != EXP_BEAT || (left > 0 && exp_user[i])) break;
    left++;
  end
  return left;
endfunction

// An access timed less than two clocks after a frame end has to start before it. The sink
// holds ready low from two beats before the frame's last beat, and once that beat is on the
// bus it picks the edge of its acceptance, so the frame end is known early enough to start
// the access.
always @(negedge clk) begin
  int left;
  int earliest;
  longint end_at;
  #(SETTLE);
  if (early_out_end == 0 || !rst_n) begin
    sink_hold = 0;
  end else if (sink_release < 0) begin
    earliest = 2;
    foreach (timed_queue[i])
      if (timed_queue[i].kind == EV_OUT_END && timed_queue[i].target == out_end_count + 1 &&
          timed_queue[i].offset < earliest)
        earliest = timed_queue[i].offset;
    left = earliest < 2 ? beats_left_in_frame() : -1;
    sink_hold = left >= 1 && left <= 2;
    if (left == 1 && m_axis_tvalid) begin
      end_at = cycle + 2;
      if (earliest < 0) end_at -= longint'(earliest);
      sink_release = end_at - 1;
      out_end_plan = end_at;
      foreach (timed_queue[i])
        if (timed_queue[i].kind == EV_OUT_END && timed_queue[i].target == out_end_count + 1 &&
            timed_queue[i].offset < 2)
          early_out_end--;
      timed_event(EV_OUT_END, out_end_count + 1, end_at);
    end
  end
end

task automatic arm_timed(timed_t access);
  timed_queue.push_back(access);
  timed_pending++;
  if (access.kind == EV_OUT_END && access.offset < 2) early_out_end++;
  if (access.write && access.addr[11:2] == REG_IRQ_STATUS[11:2]) begin
    for (int b = 0; b < 2; b++) begin
      if (access.data[b]) begin
        collide_watch[b]       = 1;
        collide_high_at_arm[b] = b == 0 ? irq_frame_done : irq_error;
        collide_raised[b]      = -1;
        collide_write[b]       = -1;
      end
    end
  end
  // A background read still on the bus would block the timed one
  while (apb_busy) @(negedge clk);
endtask

// Start every access waiting on this occurrence; `edge_at` is the rising edge of the event
task automatic timed_event(int kind, int occurrence, longint edge_at);
  for (int i = timed_queue.size() - 1; i >= 0; i--) begin
    if (timed_queue[i].kind == kind && timed_queue[i].target == occurrence) begin
      timed_t access = timed_queue[i];
      timed_queue.delete(i);
      fork
        timed_run(access, edge_at + longint'(access.offset) - 2);
      join_none
    end
  end
endtask

// The setup phase goes out after the falling edge named `start`, so the access completes at
// rising edge start + 2. The bus is checked SETTLE after that edge, because an access ending
// at rising edge `start` frees it at the same falling edge and the simulator may resume either
// task first.
task automatic timed_run(timed_t access, longint start);
  logic [31:0] seen;
  if (clk) @(negedge clk);
  while (cycle < start) @(negedge clk);
  #(SETTLE);
  if (cycle > start || apb_busy) begin
    fail($sformatf("stim.txt line %0d: timed access to %03h cannot complete at edge %0d (%s)",
                   access.line, access.addr, start + 2, apb_busy ? "bus busy" : "event seen too late"));
  end else begin
    apb_access(access.write, access.addr, access.data, seen);
`ifdef STN_TB_SLVERR_WORD
    check_slverr(stim_lines[access.line-1], access.line, access.addr);
`endif
    if (apb_done_edge != start + 2)
      fail($sformatf("stim.txt line %0d: timed access completed at edge %0d, planned %0d",
                     access.line, apb_done_edge, start + 2));
    $display("[%0t] stim.txt line %0d: timed %s of %03h completed at edge %0d", $time, access.line,
             access.write ? "write" : "read", access.addr, start + 2);
    if (access.write && access.addr[11:2] == REG_IRQ_STATUS[11:2])
      for (int b = 0; b < 2; b++) if (access.data[b]) collide_write[b] = start + 2;
    if (!access.write && (seen & access.mask) !== access.data)
      fail($sformatf("stim.txt line %0d: register %03h read %08h at edge %0d, expected %08h under mask %08h",
                     access.line, access.addr, seen, start + 2, access.data, access.mask));
  end
  timed_pending--;
endtask

// Outcome of a W1C write timed against the raising of its IRQ_STATUS bit. The bit is raised at
// the edge where its pin first rises, and it must end set when the write landed at or before
// that edge.
task automatic check_collision(int b, int line_number);
  logic [31:0] seen;
  bit expected;
  waiting = 1;
  while (timed_pending > 0) @(negedge clk);
  waiting = 0;
  apb_read(REG_IRQ_STATUS, seen);
  if (!collide_watch[b]) begin
    fail($sformatf("stim.txt line %0d: no timed write of IRQ_STATUS[%0d] to check", line_number, b));
  end else if (collide_high_at_arm[b]) begin
    fail($sformatf("stim.txt line %0d: IRQ_STATUS[%0d] pin already high when the write was armed",
                   line_number, b));
  end else if (collide_write[b] < 0) begin
    fail($sformatf("stim.txt line %0d: the timed write of IRQ_STATUS[%0d] never ran", line_number, b));
  end else if (collide_raised[b] < 0) begin
    fail($sformatf("stim.txt line %0d: IRQ_STATUS[%0d] never raised (W1C at edge %0d), ends %0d",
                   line_number, b, collide_write[b], seen[b]));
  end else begin
    expected = collide_write[b] <= collide_raised[b];
    collide_points[b]++;
    if (collide_write[b] == collide_raised[b]) collide_hits[b]++;
    $display("[%0t] IRQ_STATUS[%0d] raised at edge %0d, W1C landed at edge %0d (%0d), ends %0d",
             $time, b, collide_raised[b], collide_write[b], collide_write[b] - collide_raised[b], seen[b]);
    if (seen[b] !== expected)
      fail($sformatf("stim.txt line %0d: IRQ_STATUS[%0d] ends %0d, expected %0d for a W1C at edge %0d and a raise at edge %0d",
                     line_number, b, seen[b], expected, collide_write[b], collide_raised[b]));
  end
  collide_watch[b] = 0;
endtask

// BACKGROUND READS
function automatic int unsigned background_random();
  background_rng ^= background_rng << 13;
  background_rng ^= background_rng >> 17;
  background_rng ^= background_rng << 5;
  return background_rng;
endfunction

task automatic background_loop();
  logic [11:0] addr;
  logic [31:0] value;
  forever begin
    if (!background_on) begin
      @(negedge clk);
      continue;
    end
    repeat (background_low + background_random() % (background_high - background_low + 1))
      @(negedge clk);
    if (!background_on || !rst_n || !block_ready || apb_busy || timed_pending > 0) continue;
    addr = background_address(background_random());
    apb_read(addr, value);
    background_reads++;
    background_check(addr, value, last_slverr);
  end
endtask

// APB MASTER
always @(posedge clk) if (psel && penable && pready) apb_done_edge <= cycle + 1;

// The driver changes its outputs with blocking assignments just after the falling edge and
// samples the DUT a moment later. This keeps it free of races at the rising edge in both
// simulators, which order resumed tasks and nonblocking updates differently.
task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          output logic [31:0] rdata);
  apb_access_strobed(write, addr, data, 4'hF, rdata);
endtask

task automatic apb_access_strobed(input bit write, input logic [11:0] addr,
                                  input logic [31:0] data, input logic [3:0] strobe,
                                  output logic [31:0] rdata);
  logic [31:0] lanes;
  bit done;
  bit slverr;
  while (apb_busy) @(negedge clk);
  apb_busy = 1;
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = data;
  pstrb   = write ? strobe : 4'h0;
  @(negedge clk);
  penable = 1'b1;
  do begin
    #(SETTLE);
    done   = pready;
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
  end while (!done);
  if (slverr) $display("[%0t] APB %s %03h answered with pslverr", $time, write ? "write" : "read", addr);
  psel    = 1'b0;
  penable = 1'b0;
  pwrite  = 1'b0;
  last_slverr = slverr;
  apb_busy = 0;
  lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  if (write && addr[11:2] == REG_IRQ_STATUS[11:2]) sticky_irq &= ~(data & lanes);
  if (write && addr[11:2] == REG_ERR_STATUS[11:2]) sticky_err &= ~(data & lanes);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, unused);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
  apb_access(1'b0, addr, '0, data);
endtask

// Timed accesses go first, so a STATUS poll never holds the bus when one is due
task automatic wait_status_idle();
  logic [31:0] status;
  while (timed_pending > 0) @(negedge clk);
  forever begin
    apb_read(REG_STATUS, status);
    activity = $sformatf("%s, STATUS %08h", activity_step, status);
    if (status == 0) break;
    repeat (poll_gap) @(negedge clk);
  end
endtask

// STREAM SOURCE
task automatic send_beat(input logic [IN_W-1:0] data, input bit user, input bit last,
                         input int gap);
  bit accepted;
  s_axis_tvalid = 1'b1;
  s_axis_tdata  = data;
  s_axis_tuser  = user;
  s_axis_tlast  = last;
  do begin
    #(SETTLE);
    accepted = s_axis_tready;
    @(negedge clk);
  end while (!accepted);
  s_axis_tvalid = 1'b0;
  repeat (gap) @(negedge clk);
endtask

// A beat with accesses timed on its presentation is held back until the earliest of them can
// go out first, so any offset can be met. The beat is presented at edge `present_at`.
task automatic present_timed();
  int hold = 0;
  longint present_at;
  presented_count++;
  foreach (timed_queue[i])
    if (timed_queue[i].kind == EV_PRESENT && timed_queue[i].target == presented_count &&
        1 - timed_queue[i].offset > hold)
      hold = 1 - timed_queue[i].offset;
  present_at = cycle + 1 + longint'(hold);
  timed_event(EV_PRESENT, presented_count, present_at);
  repeat (hold) @(negedge clk);
endtask

// The driver resumes in the first cycle after the block leaves reset
task automatic apply_reset(input int cycles);
  while (apb_busy) @(negedge clk);
  rst_n = 1'b0;
  sticky_irq = '0;
  sticky_err = '0;
  last_frame_count = '0;
  discard_to_reset_mark();
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
endtask

// The source keeps going through the reset. The beat of the next B line is presented at the
// falling edge where rst_n falls and stays on the bus until the block accepts it after reset.
task automatic apply_reset_running(input int cycles, input int line_number);
  logic [IN_W-1:0] data;
  string command;
  int user;
  int last;
  int next = line_number;
  while (next < stim_lines.size() &&
         !($sscanf(stim_lines[next], "%s", command) == 1 && command == "B"))
    next++;
  if (next >= stim_lines.size()) begin
    fail($sformatf("stim.txt line %0d: reset with the source running, but no beat follows", line_number));
    apply_reset(cycles);
    return;
  end
  void'($sscanf(stim_lines[next], "%s %h %d %d", command, data, user, last));
  while (apb_busy) @(negedge clk);
  s_axis_tvalid = 1'b1;
  s_axis_tdata  = data;
  s_axis_tuser  = user[0];
  s_axis_tlast  = last[0];
  beat_held = 1;
  apply_reset(cycles);
endtask

// END OF TEST
task automatic finish_test();
  int fd;
  if (finished) return;
  finished = 1;
  fd = $fopen({case_dir, "/ready_drop.txt"}, "w");
  $fdisplay(fd, "%0d", ready_drop);
  $fclose(fd);
  $fclose(out_fd);
  $display("received %0d output beats, %0d mismatches, ready_drop %0d", received, mismatches,
           ready_drop);
  if (background_started) $display("%0d background register reads", background_reads);
  if (timed_queue.size() > 0) fail($sformatf("%0d timed accesses never started", timed_queue.size()));
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
endtask

// DRIVER
task automatic run_stimulus(string path);
  int fd;
  int line_number = 0;
  int drains_issued = 0;
  string line;
  string command;
  string channel;
  logic [IN_W-1:0] data;
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] mask;
  logic [31:0] seen;
  logic [3:0] strobe;
  longint unsigned address;
  int user;
  int last;
  int count;
  int offset;
  string event_name;
  string access_kind;
  timed_t access;
  bit known;

  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    finish_test();
  end
  while ($fgets(line, fd) > 0) stim_lines.push_back(line);
  $fclose(fd);
  while (line_number < stim_lines.size()) begin
    line = stim_lines[line_number];
    line_number++;
    if ($sscanf(line, "%s", command) != 1) continue;
    activity_step = $sformatf("stim.txt line %0d (%s)", line_number, command);
    activity = activity_step;
    case (command)
      "B": begin
        void'($sscanf(line, "%s %h %d %d %d", command, data, user, last, count));
        if (beat_held) begin
          presented_count++;
          timed_event(EV_PRESENT, presented_count, cycle + 1);
          beat_held = 0;
        end else begin
          present_timed();
        end
        waiting = 1;
        if (held_accepted) repeat (count) @(negedge clk);
        else send_beat(data, user[0], last[0], count);
        held_accepted = 0;
        waiting = 0;
      end
      "T": begin
        access = '0;
        access.line = line_number;
        access.mask = '1;
        // One of the simulators counts a conversion past the end of the line as a failure
        if ($sscanf(line, "%s %s %d %d %s", command, event_name, count, offset, access_kind) != 5 ||
            (access_kind == "W" && $sscanf(line, "%s %s %d %d %s %h %h", command, event_name, count,
                                           offset, access_kind, address, value) != 7) ||
            (access_kind == "R" && $sscanf(line, "%s %s %d %d %s %h %h %h", command, event_name, count,
                                           offset, access_kind, address, value, mask) != 8) ||
            (access_kind != "W" && access_kind != "R"))
          fail($sformatf("stim.txt line %0d: bad timed access %s", line_number, line));
        access.offset = offset;
        access.addr   = address[11:0];
        access.data   = value;
        access.write  = access_kind == "W";
        if (!access.write) access.mask = mask;
        case (event_name)
          "PRES": access.kind = EV_PRESENT;
          "ACC":  access.kind = EV_ACCEPT;
          "OEND": access.kind = EV_OUT_END;
          "IRQD": access.kind = EV_IRQ_DONE;
          "IRQE": access.kind = EV_IRQ_ERROR;
          default: fail($sformatf("stim.txt line %0d: unknown event %s", line_number, event_name));
        endcase
        access.target = event_count(access.kind) + count + 1;
        arm_timed(access);
      end
      "G": begin
        void'($sscanf(line, "%s %d %d %d", command, user, last, count));
        background_on = user > 0 && last >= user;
        if (background_on) begin
          background_low  = user;
          background_high = last;
          background_rng  = count * 32'h2545_F491 + 32'h7F4A_7C15;
          if (background_rng == 0) background_rng = 1;
          if (!background_started) begin
            background_started = 1;
            fork
              background_loop();
            join_none
          end
        end
      end
      "K": begin
        void'($sscanf(line, "%s %d", command, count));
        check_collision(count, line_number);
      end
      "H": begin
        void'($sscanf(line, "%s %d %d", command, user, count));
        $display("IRQ_STATUS[%0d]: %0d timed W1C writes checked, %0d in the raising cycle", user,
                 collide_points[user], collide_hits[user]);
        if (collide_hits[user] < count)
          fail($sformatf("stim.txt line %0d: %0d W1C writes of IRQ_STATUS[%0d] landed in the raising cycle, at least %0d needed",
                         line_number, collide_hits[user], user, count));
      end
      // An optional fourth word gives pstrb, all lanes without it
      "W": begin
        strobe = 4'hF;
        if (word_count(line) > 3) void'($sscanf(line, "%s %h %h %h", command, address, value, strobe));
        else void'($sscanf(line, "%s %h %h", command, address, value));
        apb_access_strobed(1'b1, address[11:0], value, strobe, seen);
`ifdef STN_TB_SLVERR_WORD
        check_slverr(line, line_number, address[11:0]);
`endif
      end
      "R": begin
        void'($sscanf(line, "%s %h %h %h", command, address, expected, mask));
        apb_read(address[11:0], seen);
        if ((seen & mask) !== expected)
          fail($sformatf("stim.txt line %0d: register %03h read %08h, expected %08h under mask %08h",
                         line_number, address[11:0], seen, expected, mask));
`ifdef STN_TB_SLVERR_WORD
        check_slverr(line, line_number, address[11:0]);
`endif
      end
      "I": begin
        void'($sscanf(line, "%s %d", command, count));
        repeat (count) @(negedge clk);
      end
      "D": begin
        drains_issued++;
        waiting = 1;
        if (drain_marks > 0) while (drains_seen < drains_issued && !all_received()) @(negedge clk);
        wait_status_idle();
        waiting = 0;
      end
      "X": begin
        void'($sscanf(line, "%s %d", command, count));
        if (word_count(line) > 2 && $sscanf(line, "%s %d %d", command, count, user) == 3 && user != 0)
          apply_reset_running(count, line_number);
        else
          apply_reset(count);
      end
      "Q": begin
        void'($sscanf(line, "%s %s %h %d", command, channel, address, count));
        inject_error(channel, address, count, line_number, line);
      end
      "E": begin
        end_of_test();
        return;
      end
      // commands of a bench that defines STN_TB_EXTRA_COMMANDS
      default: begin
        known = 0;
`ifdef STN_TB_EXTRA_COMMANDS
        extra_command(command, line, line_number, known);
`endif
        if (!known) fail($sformatf("stim.txt line %0d: unknown command %s", line_number, line));
      end
    endcase
  end
  fail("stim.txt ended without E");
  finish_test();
endtask

initial begin
  void'($value$plusargs("case_dir=%s", case_dir));
  void'($value$plusargs("sink_stall_pct=%d", sink_stall_pct));
  void'($value$plusargs("sink_stall_run=%d", sink_stall_run));
  void'($value$plusargs("src_seed=%d", src_seed));
  void'($value$plusargs("sink_seed=%d", sink_seed));
  void'($value$plusargs("watchdog=%d", watchdog));
  sink_rng = sink_seed * 32'h2545_F491 + 32'h7F4A_7C15;
  if (sink_rng == 0) sink_rng = 1;

  s_axis_tvalid = 1'b0;
  s_axis_tdata  = '0;
  s_axis_tuser  = 1'b0;
  s_axis_tlast  = 1'b0;
  psel          = 1'b0;
  penable       = 1'b0;
  pwrite        = 1'b0;
  paddr         = '0;
  pwdata        = '0;
  pstrb         = '0;
  pprot         = '0;

  // Reset with a real falling edge, so flops that start random are cleared before the first edge
  #1 rst_n = 1'b0;

  out_fd = $fopen({case_dir, "/out_beats.txt"}, "w");
  load_expected({case_dir, "/expect.txt"});

  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
  run_stimulus({case_dir, "/stim.txt"});
end

