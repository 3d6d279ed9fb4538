module tb_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
);

  localparam BEAT_W = 12 * PIXELS_PER_CLOCK;
  localparam logic [11:0] REG_STATUS = 12'h03C;
  localparam int SETTLE = 1;  // after the falling edge, before sampling the DUT

  typedef enum {
    EXP_BEAT,
    EXP_RESET,
    EXP_DRAIN
  } exp_kind_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [1:0] rst_sync;  // copy of the block's own reset synchronizer
  wire block_ready = rst_sync[1];

  always #5 clk = !clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_sync <= 2'b00;
    else rst_sync <= {rst_sync[0], 1'b1};
  end

  // DUT PORTS
  logic                  s_axis_tvalid;
  wire                   s_axis_tready;
  logic [BEAT_W-1:0]     s_axis_tdata;
  logic                  s_axis_tuser;
  logic                  s_axis_tlast;
  wire                   m_axis_tvalid;
  logic                  m_axis_tready;
  wire  [BEAT_W-1:0]     m_axis_tdata;
  wire                   m_axis_tuser;
  wire                   m_axis_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [11:0]           paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  wire  [31:0]           prdata;
  wire                   pready;
  wire                   pslverr;
  wire                   m_axi_arvalid;
  wire                   m_axi_arready;
  wire  [ADDR_WIDTH-1:0] m_axi_araddr;
  wire  [7:0]            m_axi_arlen;
  wire  [2:0]            m_axi_arsize;
  wire  [1:0]            m_axi_arburst;
  wire  [3:0]            m_axi_arcache;
  wire  [2:0]            m_axi_arprot;
  wire                   m_axi_rvalid;
  wire                   m_axi_rready;
  wire  [127:0]          m_axi_rdata;
  wire  [1:0]            m_axi_rresp;
  wire                   m_axi_rlast;
  wire                   m_axi_awvalid;
  wire                   m_axi_awready;
  wire  [ADDR_WIDTH-1:0] m_axi_awaddr;
  wire  [7:0]            m_axi_awlen;
  wire  [2:0]            m_axi_awsize;
  wire  [1:0]            m_axi_awburst;
  wire  [3:0]            m_axi_awcache;
  wire  [2:0]            m_axi_awprot;
  wire                   m_axi_wvalid;
  wire                   m_axi_wready;
  wire  [127:0]          m_axi_wdata;
  wire  [15:0]           m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_bvalid;
  wire                   m_axi_bready;
  wire  [1:0]            m_axi_bresp;
  wire                   irq_frame_done;
  wire                   irq_error;

  // A netlist has its build fixed and takes no parameters
`ifdef STN_GATE_LEVEL
  stn_top u_dut (
`else
  stn_top #(
      .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
      .MAX_WIDTH       (MAX_WIDTH),
      .MAX_HEIGHT      (MAX_HEIGHT),
      .SEARCH_RANGE    (SEARCH_RANGE),
      .MAX_READS       (MAX_READS),
      .ADDR_WIDTH      (ADDR_WIDTH)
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
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bresp   (m_axi_bresp),
      .irq_frame_done(irq_frame_done),
      .irq_error     (irq_error)
  );

  // MEMORY
  stn_axi_mem #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bresp  (m_axi_bresp)
  );

  // SETTINGS
  string case_dir = ".";
  int unsigned sink_stall_pct = 0;
  int unsigned src_seed = 1;
  int unsigned sink_seed = 3;
  int unsigned watchdog = 200000;
  int unsigned poll_gap = 16;

  // STATE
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

  logic [BEAT_W-1:0] exp_data[$];
  bit exp_user[$];
  bit exp_last[$];
  exp_kind_t exp_kind[$];
  int exp_next = 0;
  int drains_seen = 0;
  int drain_marks = 0;

  function automatic int unsigned sink_random();
    sink_rng ^= sink_rng << 13;
    sink_rng ^= sink_rng >> 17;
    sink_rng ^= sink_rng << 5;
    return sink_rng;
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
    logic [BEAT_W-1:0] data;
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
      end else if ($sscanf(line, "%h %d %d", data, user, last) == 3) begin
        exp_kind.push_back(EXP_BEAT);
        exp_data.push_back(data);
        exp_user.push_back(user[0]);
        exp_last.push_back(last[0]);
      end else begin
        fail($sformatf("bad line in expect.txt: %s", line));
      end
    end
    $fclose(fd);
  endfunction

  function automatic void skip_drain_marks();
    while (exp_next < exp_kind.size() && exp_kind[exp_next] == EXP_DRAIN) begin
      exp_next++;
      drains_seen++;
    end
  endfunction

  function automatic bit all_received();
    skip_drain_marks();
    for (int i = exp_next; i < exp_kind.size(); i++) if (exp_kind[i] == EXP_BEAT) return 0;
    return 1;
  endfunction

  // Beats not yet received when reset is applied are dropped up to the next reset mark
  function automatic void discard_to_reset_mark();
    while (exp_next < exp_kind.size() && exp_kind[exp_next] != EXP_RESET) begin
      if (exp_kind[exp_next] == EXP_DRAIN) drains_seen++;
      exp_next++;
    end
    if (exp_next < exp_kind.size()) exp_next++;
  endfunction

  // OUTPUT SINK AND SCOREBOARD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axis_tready <= 1'b0;
    else m_axis_tready <= (sink_random() % 100) >= sink_stall_pct;
  end

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      received++;
      $fdisplay(out_fd, "%0h %0d %0d", m_axis_tdata, m_axis_tuser, m_axis_tlast);
      skip_drain_marks();
      if (exp_next >= exp_kind.size() || exp_kind[exp_next] != EXP_BEAT) begin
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
    end
  end

  // THROUGHPUT AND WATCHDOG
  always @(posedge clk) begin
    if (block_ready && s_axis_tvalid && s_axis_tready) stream_started <= 1'b1;
    if (block_ready && stream_started && s_axis_tvalid && !s_axis_tready) ready_drop++;
    if ((s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready) || !waiting) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles == watchdog) begin
        fail($sformatf("watchdog: no stream progress for %0d cycles during %s, %0d beats received, memory holds %s",
                       watchdog, activity, received, u_mem.describe()));
        finish_test();
      end
    end
  end

  // APB MASTER
  // The driver changes its outputs with blocking assignments just after the falling edge and
  // samples the DUT a moment later. This keeps it free of races at the rising edge in both
  // simulators, which order resumed tasks and nonblocking updates differently.
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata);
    bit done;
    bit slverr;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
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
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic wait_status_idle();
    logic [31:0] status;
    forever begin
      apb_read(REG_STATUS, status);
      activity = $sformatf("%s, STATUS %08h", activity_step, status);
      if (status == 0) break;
      repeat (poll_gap) @(negedge clk);
    end
  endtask

  // STREAM SOURCE
  task automatic send_beat(input logic [BEAT_W-1:0] data, input bit user, input bit last,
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

  // The driver resumes in the first cycle after the block leaves reset
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    discard_to_reset_mark();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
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
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  task automatic end_of_test();
    int fd;
    waiting = 1;
    while (!all_received()) @(negedge clk);
    wait_status_idle();
    waiting = 0;
    fd = $fopen({case_dir, "/mem_expect.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      errors += u_mem.check_expected({case_dir, "/mem_expect.txt"});
    end else begin
      fail("mem_expect.txt is missing");
    end
    finish_test();
  endtask

  // DRIVER
  task automatic run_stimulus(string path);
    int fd;
    int line_number = 0;
    int drains_issued = 0;
    string line;
    string command;
    string channel;
    logic [BEAT_W-1:0] data;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] mask;
    logic [31:0] seen;
    longint unsigned address;
    int user;
    int last;
    int count;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_test();
    end
    while ($fgets(line, fd) > 0) begin
      line_number++;
      if ($sscanf(line, "%s", command) != 1) continue;
      activity_step = $sformatf("stim.txt line %0d (%s)", line_number, command);
      activity = activity_step;
      case (command)
        "B": begin
          void'($sscanf(line, "%s %h %d %d %d", command, data, user, last, count));
          waiting = 1;
          send_beat(data, user[0], last[0], count);
          waiting = 0;
        end
        "W": begin
          void'($sscanf(line, "%s %h %h", command, address, value));
          apb_write(address[11:0], value);
        end
        "R": begin
          void'($sscanf(line, "%s %h %h %h", command, address, expected, mask));
          apb_read(address[11:0], seen);
          if ((seen & mask) !== expected)
            fail($sformatf("stim.txt line %0d: register %03h read %08h, expected %08h under mask %08h",
                           line_number, address[11:0], seen, expected, mask));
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
          apply_reset(count);
        end
        "Q": begin
          void'($sscanf(line, "%s %s %h %d", command, channel, address, count));
          if (channel == "RD") u_mem.arm_read_error(address, count);
          else if (channel == "WR") u_mem.arm_write_error(address, count);
          else fail($sformatf("stim.txt line %0d: bad injection %s", line_number, line));
        end
        "E": begin
          $fclose(fd);
          end_of_test();
          return;
        end
        default: fail($sformatf("stim.txt line %0d: unknown command %s", line_number, line));
      endcase
    end
    $fclose(fd);
    fail("stim.txt ended without E");
    finish_test();
  endtask

  initial begin
    void'($value$plusargs("case_dir=%s", case_dir));
    void'($value$plusargs("sink_stall_pct=%d", sink_stall_pct));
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

endmodule
