module tb_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
);

  localparam BEAT_W = 12 * PIXELS_PER_CLOCK;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_ERR_STATUS = 12'h038;
  localparam logic [11:0] REG_STATUS = 12'h03C;
  localparam logic [11:0] REG_FRAME_COUNT = 12'h040;
  localparam logic [11:0] REG_FRAME_STATUS = 12'h044;
  localparam logic [31:0] ID_VALUE = 32'h534E_5401;
  localparam int SETTLE = 1;  // after the falling edge, before sampling the DUT
  localparam IN_W = BEAT_W;
  localparam OUT_W = BEAT_W;

  `include "stn_tb_clock.svh"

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

  `define STN_TB_EXTRA_COMMANDS
  `include "stn_tb_common.svh"
  `undef STN_TB_EXTRA_COMMANDS

  // MEMORY ERRORS
  task automatic inject_error(input string channel, input longint unsigned address, input int count,
                              input int line_number, input string line);
    if (channel == "RD") u_mem.arm_read_error(address, count);
    else if (channel == "WR") u_mem.arm_write_error(address, count);
    else fail($sformatf("stim.txt line %0d: bad injection %s", line_number, line));
  endtask

  function automatic string describe_state();
    return $sformatf("memory holds %s", u_mem.describe());
  endfunction

  // BACKGROUND READS
  function automatic logic [11:0] background_address(int unsigned pick);
    case (pick % 11)
      0: return REG_ID;
      1: return REG_IRQ_STATUS;
      2: return REG_ERR_STATUS;
      3: return REG_STATUS;
      4: return REG_FRAME_COUNT;
      5: return REG_FRAME_STATUS;
      default: return 12'h048 + 12'(4 * (pick % 11 - 6));  // STAT_FALLBACK to STAT_SAD_MEAN
    endcase
  endfunction

  // Only what holds at any moment: the ID, no pslverr on a mapped register, bits that are never
  // set, at most two open frames, and status bits and the frame count that never fall until a
  // W1C write or a reset.
  function automatic void background_check(logic [11:0] addr, logic [31:0] value, bit slverr);
    string problem = "";
    if (slverr) problem = "pslverr";
    case (addr)
      REG_ID: if (value !== ID_VALUE) problem = "wrong ID";
      REG_IRQ_STATUS: begin
        if ((sticky_irq & ~value) != 0) problem = "IRQ_STATUS bit fell without a W1C write";
        sticky_irq |= value & 32'h3;
      end
      REG_ERR_STATUS: begin
        if (value[8]) problem = "ERR_STATUS.BLENDED set";
        if ((sticky_err & ~value) != 0) problem = "ERR_STATUS bit fell without a W1C write";
        sticky_err |= value & 32'h7F;
      end
      REG_STATUS: if (value[1:0] == 2'd3) problem = "three open frames";
      REG_FRAME_COUNT: begin
        if (value < last_frame_count) problem = "FRAME_COUNT fell";
        last_frame_count = value;
      end
      REG_FRAME_STATUS: if (value[6]) problem = "FRAME_STATUS.CONFIG_ERR set";
      default: ;
    endcase
    if (problem != "")
      fail($sformatf("background read of %03h at edge %0d: %08h, %s", addr, cycle, value, problem));
  endfunction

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

  // HELD START BEATS
  // A write timed on a beat's presentation that must complete while the block still holds the
  // beat at the port, or in the cycle of its acceptance. The beat's snapshot comes after its
  // acceptance, so the write is in it.
  int held_beat = 0;  // acceptance count of the beat, 0 for none
  logic [11:0] held_addr;
  logic [31:0] held_data;
  bit held_written = 0;
  int beats_in = 0;

  always @(posedge clk) begin
    if (held_beat > 0 && presented_count >= held_beat && psel && penable && pready && pwrite &&
        paddr == held_addr && pwdata == held_data)
      held_written = 1;
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      beats_in++;
      if (beats_in == held_beat) begin
        if (!held_written)
          fail($sformatf("input beat %0d accepted at edge %0d before its held write of %03h completed",
                         held_beat, cycle + 1, held_addr));
        held_beat = 0;
      end
    end
  end

  // P count offset addr data: write timed like T PRES, with the beat held until it completes
  // S percent run: sink stalls from here on, as the plusargs sink_stall_pct and sink_stall_run
  task automatic extra_command(input string command, input string line, input int line_number,
                               output bit known);
    timed_t access;
    longint unsigned address;
    logic [31:0] value;
    int count;
    int offset;
    known = 1;
    case (command)
      "P": begin
        if ($sscanf(line, "%s %d %d %h %h", command, count, offset, address, value) != 5 || offset < 2)
          fail($sformatf("stim.txt line %0d: bad held write %s", line_number, line));
        access        = '0;
        access.line   = line_number;
        access.mask   = '1;
        access.kind   = EV_PRESENT;
        access.offset = offset;
        access.addr   = address[11:0];
        access.data   = value;
        access.write  = 1;
        access.target = presented_count + count + 1;
        held_beat     = access.target;
        held_addr     = access.addr;
        held_data     = access.data;
        held_written  = 0;
        arm_timed(access);
      end
      "S": begin
        if ($sscanf(line, "%s %d %d", command, count, offset) != 3)
          fail($sformatf("stim.txt line %0d: bad sink setting %s", line_number, line));
        sink_stall_pct = count;
        sink_stall_run = offset;
      end
      default: known = 0;
    endcase
  endtask

endmodule
