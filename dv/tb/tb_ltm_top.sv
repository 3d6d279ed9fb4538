module tb_ltm_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
);

  localparam IN_W = 16 * PIXELS_PER_CLOCK;
  localparam OUT_W = 12 * PIXELS_PER_CLOCK;
  // The common registers keep the addresses of stn_top, whose names the shared bench code uses
  `include "stn_ltm_consts.vh"

  localparam logic [31:0] ERR_BITS = 32'h0000_004F;
  localparam logic [31:0] FRAME_ERR_BITS = 32'(LTM_FST_MASK);
  localparam logic [31:0] STATUS_BITS = 32'h0000_0007;
  localparam int SETTLE = 1;  // after the falling edge, before sampling the DUT

  `include "stn_tb_clock.svh"

  // DUT PORTS
  logic              s_axis_tvalid;
  wire               s_axis_tready;
  logic [ IN_W-1:0]  s_axis_tdata;
  logic              s_axis_tuser;
  logic              s_axis_tlast;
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
  stn_ltm_top u_dut (
`else
  stn_ltm_top #(
      .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
      .MAX_WIDTH       (MAX_WIDTH),
      .MAX_HEIGHT      (MAX_HEIGHT)
  ) u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq_frame_done(irq_frame_done),
      .irq_error     (irq_error)
  );

  `define STN_TB_SLVERR_WORD
  `define STN_TB_EXTRA_COMMANDS
  `include "stn_tb_common.svh"
  `undef STN_TB_EXTRA_COMMANDS
  `undef STN_TB_SLVERR_WORD
  `include "stn_tb_pace.svh"

  // NO MEMORY PORT
  task automatic inject_error(input string channel, input longint unsigned address, input int count,
                              input int line_number, input string line);
    fail($sformatf("stim.txt line %0d: the tone mapper has no memory port to inject into: %s",
                   line_number, line));
  endtask

  function automatic string describe_state();
    return $sformatf("s_axis_tvalid %0b, s_axis_tready %0b, m_axis_tvalid %0b, m_axis_tready %0b",
                     s_axis_tvalid, s_axis_tready, m_axis_tvalid, m_axis_tready);
  endfunction

  // BACKGROUND READS
  function automatic logic [11:0] background_address(int unsigned pick);
    case (pick % 10)
      0: return REG_ID;
      1: return REG_IRQ_STATUS;
      2: return REG_ERR_STATUS;
      3: return REG_STATUS;
      4: return REG_FRAME_COUNT;
      5: return REG_FRAME_STATUS;
      6: return LTM_REG_STAT_LIMITED;
      7: return LTM_REG_STAT_CLAMPED;
      8: return LTM_REG_STAT_FLAGGED;
      default: return LTM_REG_HIST_BASE + 12'(4 * ((pick >> 8) % LTM_HIST_BINS));
    endcase
  endfunction

  // Only what holds at any moment: the ID, no pslverr on a mapped register, bits that are never
  // set, at most two open frames, and status bits and the frame count that never fall until a
  // W1C write or a reset.
  function automatic void background_check(logic [11:0] addr, logic [31:0] value, bit slverr);
    string problem = "";
    if (slverr) problem = "pslverr";
    case (addr)
      REG_ID: if (value !== LTM_ID_VALUE) problem = "wrong ID";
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
        if (value[1:0] == 2'd3) problem = "three open frames";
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
    finish_test();
  endtask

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
  // line delay and rate measurements. S is the input, M the output. Frames are counted by tuser
  // beats on each side.
  int     row_fd;
  int     row_frame[2] = '{-1, -1};
  int     row_number[2] = '{0, 0};
  int     row_beats[2] = '{0, 0};
  longint row_first[2] = '{0, 0};

  initial begin
    string folder;
    folder = ".";
    void'($value$plusargs("case_dir=%s", folder));
    row_fd = $fopen({folder, "/row_times.txt"}, "w");
  end

  function automatic void row_beat(int port, bit user, bit last);
    string label = port == 0 ? "S" : "M";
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
      row_beats = '{0, 0};
    end else begin
      if (s_axis_tvalid && s_axis_tready) row_beat(0, s_axis_tuser, s_axis_tlast);
      if (m_axis_tvalid && m_axis_tready) row_beat(1, m_axis_tuser, m_axis_tlast);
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
