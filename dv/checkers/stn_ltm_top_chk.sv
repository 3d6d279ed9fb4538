// Port invariants of stn_ltm_top: reset, handshakes, APB, interrupts and the shape of every output frame.
module stn_ltm_top_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_axis_tvalid,
    input logic                           s_axis_tready,
    input logic [16*PIXELS_PER_CLOCK-1:0] s_axis_tdata,
    input logic                           s_axis_tuser,
    input logic                           s_axis_tlast,
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic [12*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
    input logic                           m_axis_tuser,
    input logic                           m_axis_tlast,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic [                   11:0] paddr,
    input logic [                   31:0] pwdata,
    input logic [                    3:0] pstrb,
    input logic [                    2:0] pprot,
    input logic [                   31:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           irq_frame_done,
    input logic                           irq_error,
    input logic                           ing_sof_req
);

  `include "stn_ltm_consts.vh"

  // Assertions sample the reset synchronously through disable iff, which is intended.
  /* verilator lint_off SYNCASYNCNET */

  // RESET WINDOW
  // Copy of the block's synchronizer. While live is low the block is in reset.
  logic [1:0] sync;
  wire live = sync[1] && rst_n;
  logic live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= live;
  end

  // Flops reset from a synchronizer output that starts low see no falling edge at power-up and
  // clear only at the first clock edge, so the check starts after that edge.
  bit clocked = 0;
  always @(posedge clk) clocked <= 1'b1;

  wire in_beat = live && s_axis_tvalid && s_axis_tready;
  wire out_beat = live && m_axis_tvalid && m_axis_tready;
  wire apb_done = live && psel && penable && pready;
  wire apb_write = apb_done && pwrite;

  // QUIET IN RESET
  a_quiet_in_reset : assert property (@(posedge clk)
      clocked && !live |-> !(s_axis_tready || pready || m_axis_tvalid || irq_frame_done || irq_error))
  else $error("in reset: s_axis_tready %b pready %b m_axis_tvalid %b irq %b%b", s_axis_tready,
              pready, m_axis_tvalid, irq_frame_done, irq_error);

  a_pready_after_reset : assert property (@(posedge clk) live && !live_q |-> pready)
  else $error("pready low in the first cycle after reset");

  // FRAMING LOW WITHOUT VALID
  a_framing_low : assert property (@(posedge clk) clocked |->
      m_axis_tvalid || !(m_axis_tuser || m_axis_tlast))
  else $error("framing without valid: tvalid %b tuser %b tlast %b", m_axis_tvalid, m_axis_tuser,
              m_axis_tlast);

  // HANDSHAKE STABILITY
  a_in_stable : assert property (@(posedge clk) disable iff (!live)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) &&
      $stable(s_axis_tuser) && $stable(s_axis_tlast))
  else $error("input stream changed before s_axis_tready");

  a_out_stable : assert property (@(posedge clk) disable iff (!live)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tuser) && $stable(m_axis_tlast))
  else $error("output stream changed before m_axis_tready");

  a_out_known : assert property (@(posedge clk) disable iff (!live)
      !$isunknown({s_axis_tready, m_axis_tvalid}) &&
      (!m_axis_tvalid || !$isunknown({m_axis_tdata, m_axis_tuser, m_axis_tlast})))
  else $error("unknown value on the stream ports");

  // APB
  a_apb_setup : assert property (@(posedge clk) disable iff (!live)
      psel && !penable |=> psel && penable && $stable(paddr) && $stable(pwrite) &&
      $stable(pwdata) && $stable(pstrb))
  else $error("APB setup phase not followed by its access phase");

  a_apb_wait : assert property (@(posedge clk) disable iff (!live)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite) &&
      $stable(pwdata) && $stable(pstrb))
  else $error("APB access changed before pready");

  a_pready : assert property (@(posedge clk) disable iff (!live) psel && penable |-> pready)
  else $error("pready low in an APB access phase");

  a_apb_known : assert property (@(posedge clk) disable iff (!live)
      psel && penable |-> !$isunknown({pready, pslverr}) && (pwrite || !$isunknown(prdata)))
  else $error("unknown APB answer: pready %b pslverr %b prdata %h", pready, pslverr, prdata);

  // INTERRUPTS
  // A pin is its IRQ_STATUS bit under its enable. It rises only while enabled, and once high it
  // falls only at a W1C write of its bit, a write of IRQ_ENABLE or a reset.
  logic [1:0] irq_enable;
  wire [1:0] irq_pins = {irq_error, irq_frame_done};
  wire irq_status_write = apb_write && paddr[11:2] == LTM_REG_IRQ_STATUS[11:2] && pstrb[0];
  wire irq_enable_write = apb_write && paddr[11:2] == LTM_REG_IRQ_ENABLE[11:2] && pstrb[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_enable <= 2'b00;
    else if (irq_enable_write) irq_enable <= pwdata[1:0];
  end

  a_irq_masked : assert property (@(posedge clk) disable iff (!live)
      (irq_pins & ~irq_enable) == 2'b00)
  else $error("interrupt %b raised with IRQ_ENABLE %b", irq_pins, irq_enable);

  a_irq_done_held : assert property (@(posedge clk) disable iff (!live)
      irq_frame_done && !(irq_status_write && pwdata[0]) && !irq_enable_write |=> irq_frame_done)
  else $error("irq_frame_done fell without a W1C write or an IRQ_ENABLE write");

  a_irq_error_held : assert property (@(posedge clk) disable iff (!live)
      irq_error && !(irq_status_write && pwdata[1]) && !irq_enable_write |=> irq_error)
  else $error("irq_error fell without a W1C write or an IRQ_ENABLE write");

  a_irq_known : assert property (@(posedge clk) disable iff (!live) !$isunknown(irq_pins))
  else $error("unknown interrupt pin: %b", irq_pins);

  // GEOMETRY SHADOW
  logic [31:0] geometry;
  logic [31:0] geometry_next;

  always @* begin
    geometry_next = geometry;
    if (apb_write && paddr[11:2] == LTM_REG_GEOMETRY[11:2])
      for (int b = 0; b < 4; b++) if (pstrb[b]) geometry_next[8*b+:8] = pwdata[8*b+:8];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) geometry <= '0;
    else geometry <= geometry_next;
  end

  // INPUT AND OUTPUT FRAMES
  localparam int BUFFER_BEATS = 16;

  logic        copy_now;
  int          buffered_beats;
  int          frames_ended;
  int          frames_sent;
  logic        walked_drop;
  logic        walked_discard;
  logic        walked_drop_end;
  logic        out_open;
  int          out_rows;
  int          out_col;
  int          out_row_beats;
  int          out_height;

  stn_in_frames_chk #(
      .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
      .BUFFER_BEATS    (BUFFER_BEATS),
      .MIN_WIDTH       (LTM_MIN_WIDTH),
      .MIN_HEIGHT      (LTM_MIN_HEIGHT),
      .MAX_WIDTH       (MAX_WIDTH),
      .MAX_HEIGHT      (MAX_HEIGHT)
  ) u_in_frames_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .in_beat        (in_beat),
      .in_user        (s_axis_tuser),
      .in_last        (s_axis_tlast),
      .out_beat       (out_beat),
      .out_user       (m_axis_tuser),
      .out_last       (m_axis_tlast),
      .ing_sof_req    (ing_sof_req),
      .geometry       (geometry),
      .copy_now       (copy_now),
      .buffered_beats (buffered_beats),
      .frames_ended   (frames_ended),
      .frames_sent    (frames_sent),
      .walked_drop    (walked_drop),
      .walked_discard (walked_discard),
      .walked_drop_end(walked_drop_end),
      .out_open       (out_open),
      .out_rows       (out_rows),
      .out_col        (out_col),
      .out_row_beats  (out_row_beats),
      .out_height     (out_height)
  );

  // The tracker checks each output frame's shape (a_out_sof, a_out_eol, a_out_has_input) and
  // the frame-start requests (a_snapshot_placed, a_start_requested).

  // The last output row needs the last input row, or the padding of a frame cut by a start
  a_out_after_input : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_open && out_rows + 1 == out_height && out_col + 1 == out_row_beats
      |-> frames_sent < frames_ended)
  else $error("output frame %0d ends before its input frame (%0d input frames ended)", frames_sent,
              frames_ended);

  // COVERS
  c_input_stalled : cover property (@(posedge clk) live && s_axis_tvalid && !s_axis_tready);
  c_output_stalled : cover property (@(posedge clk) live && m_axis_tvalid && !m_axis_tready);
  c_apb_error : cover property (@(posedge clk) apb_done && pslverr);
  c_apb_after_reset : cover property (@(posedge clk) live && !live_q && psel);
  c_irq_frame_done : cover property (@(posedge clk) live && irq_frame_done);
  c_irq_error : cover property (@(posedge clk) live && irq_error);
  c_source_in_reset : cover property (@(posedge clk) clocked && !live && s_axis_tvalid);
  c_frame_dropped : cover property (@(posedge clk) live && walked_drop);
  c_line_discarded : cover property (@(posedge clk) live && walked_discard);
  c_output_frame_done : cover property (@(posedge clk)
      out_beat && out_open && out_rows + 1 == out_height && out_col + 1 == out_row_beats);
  c_frame_after_drop : cover property (@(posedge clk) live && walked_drop_end);
  c_beats_behind_start : cover property (@(posedge clk) live && copy_now && buffered_beats > 1);

endmodule
