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
    input logic                           irq_error
);

  `include "stn_ltm_consts.vh"

  // Assertions sample the reset synchronously through disable iff, which is intended.
  /* verilator lint_off SYNCASYNCNET */

  localparam int P = PIXELS_PER_CLOCK;

  typedef struct {
    int  row_beats;
    int  rows;
    bit  uncertain;  // the geometry changed in the snapshot window
  } frame_t;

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
  // The ingress is followed from the ports: which accepted beats open a frame, which frames are
  // dropped for their geometry, and the geometry of the snapshot. A beat takes the geometry of
  // the cycle it is first presented in, and a write that changes it in that cycle or the next
  // leaves the frame's shape open. Every legal input frame must then give one output frame of
  // exactly its programmed shape, in order.
  logic        on_bus;  // a beat has been presented and not yet taken
  logic [31:0] present_geometry;
  logic        present_uncertain;
  logic        window_open;  // the cycle after a presentation
  logic        pushed_at_present;  // the last frame opened in its presentation cycle
  logic        in_frame;
  logic        dropping;
  logic        discarding;
  int          in_rows;
  int          in_beats;
  int          in_row_beats;
  int          in_height;
  frame_t      expected[$];
  int          frames_taken;
  int          frames_dropped;
  int          frames_ended;  // input frames whose last row is in, or cut by a frame start
  int          frames_sent;

  logic        out_open;
  int          out_rows;
  int          out_col;
  int          out_row_beats;
  int          out_height;
  logic        out_uncertain;

  // head of the expected frames, kept in plain variables for the assertions
  logic        head_valid;
  int          head_row_beats;
  logic        head_uncertain;

  wire         presented_now = live && s_axis_tvalid && !on_bus;
  wire         changes_now = geometry_next != geometry;

  function automatic bit legal(logic [31:0] value);
    int width = int'(value[WIDTH_W-1:0]);
    int height = int'(value[16+:HEIGHT_W]);
    return width % 4 == 0 && width >= LTM_MIN_WIDTH && width <= MAX_WIDTH && height % 2 == 0 &&
        height >= LTM_MIN_HEIGHT && height <= MAX_HEIGHT;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic [31:0] frame_geometry;
    bit          frame_uncertain;
    bit          opens;
    bit          ended;
    int          rows;
    int          beats;
    int          row_beats;
    int          height;
    int          col;
    bit          uncertain;
    frame_t      frame;
    if (!rst_n || !live) begin
      on_bus            <= 1'b0;
      present_uncertain <= 1'b0;
      window_open       <= 1'b0;
      pushed_at_present <= 1'b0;
      in_frame          <= 1'b0;
      dropping          <= 1'b0;
      discarding        <= 1'b0;
      in_rows           <= 0;
      in_beats          <= 0;
      out_open          <= 1'b0;
      out_uncertain     <= 1'b0;
      expected.delete();
      head_valid        <= 1'b0;
      frames_ended      <= 0;
      frames_sent       <= 0;
      if (!rst_n) begin
        present_geometry <= '0;
        in_row_beats     <= 0;
        in_height        <= 0;
        out_rows         <= 0;
        out_col          <= 0;
        out_row_beats    <= 0;
        out_height       <= 0;
        head_row_beats   <= 0;
        head_uncertain   <= 1'b0;
      end
    end else begin
      // snapshot window
      on_bus <= s_axis_tvalid && !s_axis_tready;
      window_open <= presented_now;
      frame_geometry = presented_now ? geometry : present_geometry;
      frame_uncertain = presented_now ? changes_now : present_uncertain || (window_open && changes_now);
      if (presented_now) present_geometry <= geometry;
      present_uncertain <= frame_uncertain;
      if (pushed_at_present && window_open && changes_now && expected.size() > 0)
        expected[expected.size()-1].uncertain = 1'b1;
      pushed_at_present <= 1'b0;

      // input beat
      if (in_beat) begin
        opens = s_axis_tuser || (!in_frame && !dropping && !discarding);
        rows = in_rows;
        beats = in_beats;
        row_beats = in_row_beats;
        height = in_height;
        ended = 0;
        if (opens && s_axis_tuser && in_frame) frames_ended <= frames_ended + 1;
        if (opens) begin
          dropping   <= !legal(frame_geometry);
          discarding <= 1'b0;
          in_frame   <= legal(frame_geometry);
          rows = 0;
          beats = 0;
          if (legal(frame_geometry)) begin
            frame.row_beats = int'(frame_geometry[13:0]) / P;
            frame.rows = int'(frame_geometry[28:16]);
            frame.uncertain = frame_uncertain;
            expected.push_back(frame);
            pushed_at_present <= presented_now;
            frames_taken <= frames_taken + 1;
            row_beats = frame.row_beats;
            height = frame.rows;
          end else begin
            frames_dropped <= frames_dropped + 1;
          end
        end
        if (discarding && !opens) begin
          if (s_axis_tlast) discarding <= 1'b0;
        end else if ((in_frame && !opens) || (opens && legal(frame_geometry))) begin
          // a row ends at tlast or at W, and a row cut at W discards the rest up to tlast
          beats++;
          if (s_axis_tlast || beats == row_beats) begin
            if (!s_axis_tlast) discarding <= 1'b1;
            beats = 0;
            rows++;
            if (rows == height) ended = 1;
          end
        end
        if (ended) begin
          in_frame     <= 1'b0;
          frames_ended <= frames_ended + 1 + int'(opens && s_axis_tuser && in_frame);
        end
        in_rows      <= rows;
        in_beats     <= beats;
        in_row_beats <= row_beats;
        in_height    <= height;
      end

      // output beat
      if (out_beat) begin
        rows = out_rows;
        col = out_col;
        row_beats = out_row_beats;
        height = out_height;
        uncertain = out_uncertain;
        if ((!out_open || (out_uncertain && m_axis_tuser)) && expected.size() > 0) begin
          row_beats = expected[0].row_beats;
          height = expected[0].rows;
          uncertain = expected[0].uncertain;
          void'(expected.pop_front());
          rows = 0;
          col = 0;
        end
        col++;
        if (uncertain ? m_axis_tlast : col == row_beats) begin
          col = 0;
          rows++;
        end
        if (!uncertain && rows == height) frames_sent <= frames_sent + 1;
        out_open      <= uncertain || rows < height;
        out_rows      <= rows;
        out_col       <= col;
        out_row_beats <= row_beats;
        out_height    <= height;
        out_uncertain <= uncertain;
      end

      head_valid <= expected.size() > 0;
      if (expected.size() > 0) begin
        head_row_beats <= expected[0].row_beats;
        head_uncertain <= expected[0].uncertain;
      end
    end
  end

  initial begin
    frames_taken = 0;
    frames_dropped = 0;
  end

  wire out_starts = !out_open || (out_uncertain && m_axis_tuser);
  wire out_known = out_starts ? head_valid && !head_uncertain : !out_uncertain;
  wire [31:0] out_width_beats = out_starts ? head_row_beats : out_row_beats;
  wire [31:0] out_col_now = out_starts ? 0 : out_col;

  a_out_has_input : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_starts |-> head_valid)
  else $error("output frame without a legal input frame");

  // The last output row needs the last input row, or the padding of a frame cut by a start
  a_out_after_input : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_known && out_rows + 1 == out_height && out_col + 1 == out_row_beats && !out_starts
      |-> frames_sent < frames_ended)
  else $error("output frame %0d ends before its input frame (%0d input frames ended)", frames_sent,
              frames_ended);

  a_out_sof : assert property (@(posedge clk) disable iff (!live)
      out_beat && !out_uncertain |-> m_axis_tuser == !out_open)
  else $error("m_axis_tuser %b, expected %b (row %0d, beat %0d of the frame)", m_axis_tuser,
              !out_open, out_rows, out_col);

  a_out_eol : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_known |-> m_axis_tlast == (out_col_now + 1 == out_width_beats))
  else $error("m_axis_tlast %b at beat %0d of a row of %0d beats", m_axis_tlast, out_col_now,
              out_width_beats);

  // COVERS
  c_input_stalled : cover property (@(posedge clk) live && s_axis_tvalid && !s_axis_tready);
  c_output_stalled : cover property (@(posedge clk) live && m_axis_tvalid && !m_axis_tready);
  c_apb_error : cover property (@(posedge clk) apb_done && pslverr);
  c_apb_after_reset : cover property (@(posedge clk) live && !live_q && psel);
  c_irq_frame_done : cover property (@(posedge clk) live && irq_frame_done);
  c_irq_error : cover property (@(posedge clk) live && irq_error);
  c_source_in_reset : cover property (@(posedge clk) clocked && !live && s_axis_tvalid);
  c_frame_dropped : cover property (@(posedge clk) in_beat && dropping);
  c_line_discarded : cover property (@(posedge clk) in_beat && discarding && !s_axis_tuser);
  c_output_frame_done : cover property (@(posedge clk)
      out_beat && !out_uncertain && out_known && out_open && out_rows + 1 == out_height &&
      out_col + 1 == out_row_beats);
  c_frame_after_drop : cover property (@(posedge clk) in_beat && dropping && s_axis_tuser);

endmodule
