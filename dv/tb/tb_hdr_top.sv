module tb_hdr_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
);

  localparam IN_W = 12 * PIXELS_PER_CLOCK;
  localparam OUT_W = 16 * PIXELS_PER_CLOCK;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_ERR_STATUS = 12'h038;
  localparam logic [11:0] REG_STATUS = 12'h03C;
  localparam logic [11:0] REG_FRAME_COUNT = 12'h040;
  localparam logic [11:0] REG_FRAME_STATUS = 12'h044;
  localparam logic [11:0] REG_STAT_LOW_WM = 12'h048;
  localparam logic [11:0] REG_STAT_SAT = 12'h04C;
  localparam logic [11:0] REG_STAT_FLAGGED = 12'h050;
  localparam logic [31:0] ID_VALUE = 32'h534E_4801;
  localparam logic [31:0] ERR_BITS = 32'h0000_FFFF;
  localparam logic [31:0] FRAME_ERR_BITS = 32'h0000_3F3F;
  localparam logic [31:0] STATUS_BITS = 32'h0000_001F;
  localparam int SETTLE = 1;  // after the falling edge, before sampling the DUT
  localparam int PARTIES = 3;  // stim.txt and the two source scripts
  localparam int HG = 0;
  localparam int LG = 1;

  `include "stn_tb_clock.svh"

  // DUT PORTS
  // The shared bench code drives and follows the HG stream under the s_axis names, so timed
  // accesses on PRES and ACC count HG beats.
  logic              s_axis_tvalid;
  wire               s_axis_tready;
  logic [ IN_W-1:0]  s_axis_tdata;
  logic              s_axis_tuser;
  logic              s_axis_tlast;
  logic              s_lg_axis_tvalid;
  wire               s_lg_axis_tready;
  logic [ IN_W-1:0]  s_lg_axis_tdata;
  logic              s_lg_axis_tuser;
  logic              s_lg_axis_tlast;
  wire               m_axis_tvalid;
  logic              m_axis_tready;
  wire  [OUT_W-1:0]  m_axis_tdata;
  wire               m_axis_tuser;
  wire               m_axis_tlast;
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [     11:0]  paddr;
  logic [     31:0]  pwdata;
  logic [      3:0]  pstrb;
  logic [      2:0]  pprot;
  wire  [     31:0]  prdata;
  wire               pready;
  wire               pslverr;
  wire               irq_frame_done;
  wire               irq_error;

  // A netlist has its build fixed and takes no parameters
`ifdef STN_GATE_LEVEL
  stn_hdr_top u_dut (
`else
  stn_hdr_top #(
      .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
      .MAX_WIDTH       (MAX_WIDTH),
      .MAX_HEIGHT      (MAX_HEIGHT)
  ) u_dut (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .s_hg_axis_tvalid(s_axis_tvalid),
      .s_hg_axis_tready(s_axis_tready),
      .s_hg_axis_tdata (s_axis_tdata),
      .s_hg_axis_tuser (s_axis_tuser),
      .s_hg_axis_tlast (s_axis_tlast),
      .s_lg_axis_tvalid(s_lg_axis_tvalid),
      .s_lg_axis_tready(s_lg_axis_tready),
      .s_lg_axis_tdata (s_lg_axis_tdata),
      .s_lg_axis_tuser (s_lg_axis_tuser),
      .s_lg_axis_tlast (s_lg_axis_tlast),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq_frame_done  (irq_frame_done),
      .irq_error       (irq_error)
  );

  `define STN_TB_EXTRA_COMMANDS
  `define STN_TB_SLVERR_WORD
  `include "stn_tb_common.svh"
  `undef STN_TB_SLVERR_WORD
  `undef STN_TB_EXTRA_COMMANDS

  // SOURCE STATE
  string  source_step[2] = '{"start", "start"};
  bit     source_done[2] = '{0, 0};
  int     lg_ready_drop = 0;
  bit     lg_started = 0;
  int     stall_cycles[2] = '{0, 0};

  // NO MEMORY PORT
  task automatic inject_error(input string channel, input longint unsigned address, input int count,
                              input int line_number, input string line);
    fail($sformatf("stim.txt line %0d: the HDR block has no memory port to inject into: %s",
                   line_number, line));
  endtask

  function automatic string describe_state();
    return $sformatf("HG tvalid %0b tready %0b at %s, LG tvalid %0b tready %0b at %s, m_axis_tvalid %0b, m_axis_tready %0b",
                     s_axis_tvalid, s_axis_tready, source_step[HG], s_lg_axis_tvalid,
                     s_lg_axis_tready, source_step[LG], m_axis_tvalid, m_axis_tready);
  endfunction

  // BACKGROUND READS
  function automatic logic [11:0] background_address(int unsigned pick);
    case (pick % 9)
      0: return REG_ID;
      1: return REG_IRQ_STATUS;
      2: return REG_ERR_STATUS;
      3: return REG_STATUS;
      4: return REG_FRAME_COUNT;
      5: return REG_FRAME_STATUS;
      6: return REG_STAT_LOW_WM;
      7: return REG_STAT_SAT;
      default: return REG_STAT_FLAGGED;
    endcase
  endfunction

  function automatic void background_check(logic [11:0] addr, logic [31:0] value, bit slverr);
    string problem = "";
    if (slverr) problem = "pslverr";
    case (addr)
      REG_ID: if (value !== ID_VALUE) problem = "wrong ID";
      REG_IRQ_STATUS: begin
        if ((value & ~32'h3) != 0) problem = "IRQ_STATUS bit outside [1:0] set";
        if ((sticky_irq & ~value) != 0) problem = "IRQ_STATUS bit fell without a W1C write";
        sticky_irq |= value & 32'h3;
      end
      REG_ERR_STATUS: begin
        if ((value & ~ERR_BITS) != 0) problem = "ERR_STATUS bit outside the error bits set";
        if ((sticky_err & ~value) != 0) problem = "ERR_STATUS bit fell without a W1C write";
        sticky_err |= value & ERR_BITS;
      end
      REG_STATUS: begin
        if (value[1:0] == 2'd3) problem = "three open pairs";
        if ((value & ~STATUS_BITS) != 0) problem = "STATUS bit outside the status bits set";
      end
      REG_FRAME_COUNT: begin
        if (value < last_frame_count) problem = "FRAME_COUNT fell";
        last_frame_count = value;
      end
      REG_FRAME_STATUS: if ((value & ~FRAME_ERR_BITS) != 0) problem = "FRAME_STATUS bit outside the frame bits set";
      default: ;
    endcase
    if (problem != "")
      fail($sformatf("background read of %03h at edge %0d: %08h, %s", addr, cycle, value, problem));
  endfunction

  // PSLVERR OF REGISTER ACCESSES
  // W, R and T lines end with the pslverr the case expects, from the register map.
  function automatic bit blank_char(byte c);
    return c == " " || c == "\t" || c == "\n" || c == "\r";
  endfunction

  task automatic check_slverr(input string line, input int line_number, input logic [11:0] addr);
    string command;
    string event_name;
    string kind = "";
    int count;
    int offset;
    int words = 5;
    int stop = line.len() - 1;
    int first;
    string flag = "";
    string access_name = "read";
    bit expected;
    void'($sscanf(line, "%s", command));
    if (command == "T" && $sscanf(line, "%s %s %d %d %s", command, event_name, count, offset, kind) == 5)
      words = kind == "W" ? 8 : 9;
    else kind = command;
    if (kind == "W") access_name = "write";

    // last word of the line
    while (stop >= 0 && blank_char(line[stop])) stop--;
    first = stop;
    while (first > 0 && !blank_char(line[first-1])) first--;
    if (stop >= 0) flag = line.substr(first, stop);

    if (word_count(line) != words || (flag != "0" && flag != "1")) begin
      fail($sformatf("stim.txt line %0d: no pslverr expectation on this access", line_number));
    end else begin
      expected = flag == "1";
      if (last_slverr !== expected)
        fail($sformatf("stim.txt line %0d: %s of %03h answered pslverr %0b, expected %0b", line_number,
                       access_name, addr, last_slverr, expected));
    end
  endtask

  task automatic end_of_test();
    waiting = 1;
    while (!all_received()) @(negedge clk);
    wait_status_idle();
    waiting = 0;
    if (!source_done[HG] || !source_done[LG])
      fail($sformatf("end of stim.txt before the end of a source script (HG %0b, LG %0b)",
                     source_done[HG], source_done[LG]));
    finish_test();
  endtask

  // SYNC POINTS
  // A Z line holds each script until all three reach the same number. They leave together at
  // the falling edge after the last arrival, so both sources start a phase in the same cycle
  // and a reset that follows in stim.txt falls in the cycle their next beats are presented.
  int     sync_arrived[int];
  longint sync_release[int];

  task automatic sync_point(input int number);
    if (!sync_arrived.exists(number)) sync_arrived[number] = 0;
    sync_arrived[number]++;
    if (sync_arrived[number] == PARTIES) sync_release[number] = cycle + 1;
    while (!sync_release.exists(number) || cycle < sync_release[number]) @(negedge clk);
  endtask

  task automatic extra_command(input string command, input string line, input int line_number,
                               output bit known);
    int number;
    known = 1;
    case (command)
      "Z": begin
        void'($sscanf(line, "%s %d", command, number));
        activity = $sformatf("%s, waiting at sync point %0d", activity_step, number);
        sync_point(number);
      end
      default: known = 0;
    endcase
  endtask

  // SOURCES
  // hg_stim.txt and lg_stim.txt hold B, I, Z and E lines. The HG beats go out through the
  // shared driver, with its hold for accesses timed before a presentation.
  task automatic send_lg_beat(input logic [IN_W-1:0] data, input bit user, input bit last,
                              input int gap);
    bit accepted;
    s_lg_axis_tvalid = 1'b1;
    s_lg_axis_tdata  = data;
    s_lg_axis_tuser  = user;
    s_lg_axis_tlast  = last;
    do begin
      #(SETTLE);
      accepted = s_lg_axis_tready;
      @(negedge clk);
    end while (!accepted);
    s_lg_axis_tvalid = 1'b0;
    repeat (gap) @(negedge clk);
  endtask

  task automatic run_source(input int stream, input string path);
    int fd;
    int line_number = 0;
    string line;
    string command;
    string name = stream == HG ? "hg_stim.txt" : "lg_stim.txt";
    logic [IN_W-1:0] data;
    int user;
    int last;
    int count;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      source_done[stream] = 1;
      return;
    end
    while ($fgets(line, fd) > 0) begin
      line_number++;
      if ($sscanf(line, "%s", command) != 1) continue;
      source_step[stream] = $sformatf("%s line %0d (%s)", name, line_number, command);
      case (command)
        "B": begin
          if ($sscanf(line, "%s %h %d %d %d", command, data, user, last, count) != 5)
            fail($sformatf("%s line %0d: bad beat %s", name, line_number, line));
          if (stream == HG) begin
            present_timed();
            send_beat(data, user[0], last[0], count);
          end else begin
            send_lg_beat(data, user[0], last[0], count);
          end
        end
        "I": begin
          void'($sscanf(line, "%s %d", command, count));
          repeat (count) @(negedge clk);
        end
        "Z": begin
          void'($sscanf(line, "%s %d", command, count));
          sync_point(count);
        end
        "E": begin
          source_done[stream] = 1;
          $fclose(fd);
          return;
        end
        default: fail($sformatf("%s line %0d: unknown command %s", name, line_number, line));
      endcase
    end
    $fclose(fd);
    fail($sformatf("%s ended without E", name));
    source_done[stream] = 1;
  endtask

  initial begin
    s_lg_axis_tvalid = 1'b0;
    s_lg_axis_tdata  = '0;
    s_lg_axis_tuser  = 1'b0;
    s_lg_axis_tlast  = 1'b0;

    // the shared driver starts stim.txt after the same six falling edges
    repeat (6) @(negedge clk);
    fork
      run_source(HG, {case_dir, "/hg_stim.txt"});
      run_source(LG, {case_dir, "/lg_stim.txt"});
    join_none
  end

  // A source held longer than the watchdog is a hang, whatever the other ports do
  always @(posedge clk) begin
    if (block_ready && s_lg_axis_tvalid && s_lg_axis_tready) lg_started <= 1'b1;
    if (block_ready && lg_started && s_lg_axis_tvalid && !s_lg_axis_tready) lg_ready_drop++;
    stall_cycles[HG] <= s_axis_tvalid && !s_axis_tready ? stall_cycles[HG] + 1 : 0;
    stall_cycles[LG] <= s_lg_axis_tvalid && !s_lg_axis_tready ? stall_cycles[LG] + 1 : 0;
    for (int s = 0; s < 2; s++) begin
      if (stall_cycles[s] == watchdog && !finished) begin
        fail($sformatf("watchdog: the %s source held for %0d cycles, %0d beats received, %s",
                       s == HG ? "HG" : "LG", watchdog, received, describe_state()));
        finish_test();
      end
    end
  end

  // LG READY DROPS
  // The shared end of test writes the HG count to ready_drop.txt. The LG count is kept up to
  // date in its own file, because that end calls $finish before any code here can run.
  int lg_drop_written = -1;

  always @(negedge clk) begin
    int fd;
    if (lg_ready_drop != lg_drop_written) begin
      fd = $fopen({case_dir, "/ready_drop_lg.txt"}, "w");
      $fdisplay(fd, "%0d", lg_ready_drop);
      $fclose(fd);
      lg_drop_written = lg_ready_drop;
    end
  end

  // FIRST ACCESS AFTER RESET
  // The driver resumes in the first cycle after the block leaves reset, so an access placed
  // right after an X line has its setup phase in that cycle and must complete at the next edge.
  int unsigned live_edges = 0;  // rising edges since the block left reset
  int first_accesses = 0;

  always @(posedge clk) begin
    if (!block_ready) begin
      live_edges <= 0;
    end else begin
      live_edges <= live_edges + 1;
      if (live_edges == 1 && psel && penable) begin
        first_accesses++;
        if (!pready) fail($sformatf("APB access in the first cycle after reset waits at edge %0d", cycle + 1));
        else $display("[%0t] APB %s of %03h from the first cycle after reset done at edge %0d", $time,
                      pwrite ? "write" : "read", paddr, cycle + 1);
      end
    end
  end

  // ROW TIMES
  // Rising edge of the first and the last accepted beat of every row, one line per row, for the
  // line delay measurement: H and L for the inputs, M for the output. Frames are counted by
  // tuser beats on each stream.
  int     row_fd;
  int     row_frame[3] = '{-1, -1, -1};
  int     row_number[3] = '{0, 0, 0};
  int     row_beats[3] = '{0, 0, 0};
  longint row_first[3] = '{0, 0, 0};

  initial begin
    string folder;
    folder = ".";
    void'($value$plusargs("case_dir=%s", folder));
    row_fd = $fopen({folder, "/row_times.txt"}, "w");
  end

  function automatic void row_beat(int port, bit user, bit last);
    string label = port == 0 ? "H" : (port == 1 ? "L" : "M");
    if (user) begin
      row_frame[port]++;
      row_number[port] = 0;
      row_beats[port]  = 0;
    end
    if (row_beats[port] == 0) row_first[port] = cycle + 1;
    row_beats[port]++;
    if (last) begin
      $fdisplay(row_fd, "%s %0d %0d %0d %0d", label, row_frame[port], row_number[port],
                row_first[port], cycle + 1);
      $fflush(row_fd);
      row_number[port]++;
      row_beats[port] = 0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_beats = '{0, 0, 0};
    end else begin
      if (s_axis_tvalid && s_axis_tready) row_beat(0, s_axis_tuser, s_axis_tlast);
      if (s_lg_axis_tvalid && s_lg_axis_tready) row_beat(1, s_lg_axis_tuser, s_lg_axis_tlast);
      if (m_axis_tvalid && m_axis_tready) row_beat(2, m_axis_tuser, m_axis_tlast);
    end
  end

  // CYCLE LIMIT
  longint unsigned max_cycles = 0;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  always @(posedge clk) begin
    if (max_cycles != 0 && cycle == longint'(max_cycles) && !finished) begin
      fail($sformatf("cycle limit of %0d reached during %s, %0d beats received, %s", max_cycles,
                     activity, received, describe_state()));
      finish_test();
    end
  end

endmodule
