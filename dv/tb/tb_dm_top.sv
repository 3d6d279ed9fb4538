module tb_dm_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
);

  localparam IN_W = 12 * PIXELS_PER_CLOCK;
  localparam OUT_W = 36 * PIXELS_PER_CLOCK;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_ERR_STATUS = 12'h038;
  localparam logic [11:0] REG_STATUS = 12'h03C;
  localparam logic [11:0] REG_FRAME_COUNT = 12'h040;
  localparam logic [11:0] REG_FRAME_STATUS = 12'h044;
  localparam logic [11:0] REG_STAT_GREEN_H = 12'h048;
  localparam logic [11:0] REG_STAT_GREEN_V = 12'h04C;
  localparam logic [11:0] REG_STAT_FLAGGED = 12'h050;
  localparam logic [31:0] ID_VALUE = 32'h534E_4401;
  localparam logic [31:0] ERR_BITS = 32'h0000_004F;
  localparam logic [31:0] FRAME_ERR_BITS = 32'h0000_000F;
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
  stn_dm_top u_dut (
`else
  stn_dm_top #(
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

  `define STN_TB_EXTRA_COMMANDS
  `include "stn_tb_common.svh"
  `undef STN_TB_EXTRA_COMMANDS
  `include "stn_tb_pace.svh"

  // NO MEMORY PORT
  task automatic inject_error(input string channel, input longint unsigned address, input int count,
                              input int line_number, input string line);
    fail($sformatf("stim.txt line %0d: the demosaic has no memory port to inject into: %s",
                   line_number, line));
  endtask

  function automatic string describe_state();
    return $sformatf("s_axis_tready %0b, m_axis_tvalid %0b, m_axis_tready %0b", s_axis_tready,
                     m_axis_tvalid, m_axis_tready);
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
      6: return REG_STAT_GREEN_H;
      7: return REG_STAT_GREEN_V;
      default: return REG_STAT_FLAGGED;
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
        if ((value & ~32'h7) != 0) problem = "STATUS bit outside [2:0] set";
      end
      REG_FRAME_COUNT: begin
        if (value < last_frame_count) problem = "FRAME_COUNT fell";
        last_frame_count = value;
      end
      REG_FRAME_STATUS: if ((value & ~FRAME_ERR_BITS) != 0) problem = "FRAME_STATUS bit outside [3:0] set";
      default: ;
    endcase
    if (problem != "")
      fail($sformatf("background read of %03h at edge %0d: %08h, %s", addr, cycle, value, problem));
  endfunction

  task automatic end_of_test();
    waiting = 1;
    while (!all_received()) @(negedge clk);
    wait_status_idle();
    waiting = 0;
    finish_test();
  endtask

  // ROW TIMES
  // Rising edge of the first and the last accepted beat of every row, one line per row, for the
  // line delay measurement. Frames are counted by tuser beats on each side.
  int row_fd;
  int in_frame = -1;
  int in_row = 0;
  int in_beats = 0;
  longint in_first = 0;
  int out_frame = -1;
  int out_row = 0;
  int out_beats = 0;
  longint out_first = 0;

  initial begin
    string folder;
    folder = ".";
    void'($value$plusargs("case_dir=%s", folder));
    row_fd = $fopen({folder, "/row_times.txt"}, "w");
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beats  = 0;
      out_beats = 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (s_axis_tuser) begin
          in_frame++;
          in_row   = 0;
          in_beats = 0;
        end
        if (in_beats == 0) in_first = cycle + 1;
        in_beats++;
        if (s_axis_tlast) begin
          $fdisplay(row_fd, "S %0d %0d %0d %0d", in_frame, in_row, in_first, cycle + 1);
          $fflush(row_fd);
          in_row++;
          in_beats = 0;
        end
      end

      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tuser) begin
          out_frame++;
          out_row   = 0;
          out_beats = 0;
        end
        if (out_beats == 0) out_first = cycle + 1;
        out_beats++;
        if (m_axis_tlast) begin
          $fdisplay(row_fd, "M %0d %0d %0d %0d", out_frame, out_row, out_first, cycle + 1);
          $fflush(row_fd);
          out_row++;
          out_beats = 0;
        end
      end
    end
  end

  // CYCLE LIMIT
  longint unsigned max_cycles = 0;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  always @(posedge clk) begin
    if (max_cycles != 0 && cycle == longint'(max_cycles) && !finished) begin
      fail($sformatf("cycle limit of %0d reached during %s, %0d beats received", max_cycles, activity,
                     received));
      finish_test();
    end
  end

endmodule
