// Port invariants of stn_hdr_top: reset, handshakes, APB, interrupts and the shape of every output frame.
module stn_hdr_top_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_hg_axis_tvalid,
    input logic                           s_hg_axis_tready,
    input logic [12*PIXELS_PER_CLOCK-1:0] s_hg_axis_tdata,
    input logic                           s_hg_axis_tuser,
    input logic                           s_hg_axis_tlast,
    input logic                           s_lg_axis_tvalid,
    input logic                           s_lg_axis_tready,
    input logic [12*PIXELS_PER_CLOCK-1:0] s_lg_axis_tdata,
    input logic                           s_lg_axis_tuser,
    input logic                           s_lg_axis_tlast,
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic [16*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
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

  `include "stn_hdr_consts.vh"

  // Assertions sample the reset synchronously through disable iff, which is intended.
  /* verilator lint_off SYNCASYNCNET */

  localparam int P = PIXELS_PER_CLOCK;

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

  wire hg_beat = live && s_hg_axis_tvalid && s_hg_axis_tready;
  wire lg_beat = live && s_lg_axis_tvalid && s_lg_axis_tready;
  wire out_beat = live && m_axis_tvalid && m_axis_tready;
  wire apb_done = live && psel && penable && pready;
  wire apb_write = apb_done && pwrite;

  // QUIET IN RESET
  a_quiet_in_reset : assert property (@(posedge clk)
      clocked && !live |-> !(s_hg_axis_tready || s_lg_axis_tready || pready || m_axis_tvalid ||
                             irq_frame_done || irq_error))
  else $error("in reset: tready HG %b LG %b, pready %b, m_axis_tvalid %b, irq %b%b",
              s_hg_axis_tready, s_lg_axis_tready, pready, m_axis_tvalid, irq_frame_done, irq_error);

  a_pready_after_reset : assert property (@(posedge clk) live && !live_q |-> pready)
  else $error("pready low in the first cycle after reset");

  // FRAMING LOW WITHOUT VALID
  a_framing_low : assert property (@(posedge clk) clocked |->
      m_axis_tvalid || !(m_axis_tuser || m_axis_tlast))
  else $error("framing without valid: tvalid %b tuser %b tlast %b", m_axis_tvalid, m_axis_tuser,
              m_axis_tlast);

  // HANDSHAKE STABILITY
  a_hg_stable : assert property (@(posedge clk) disable iff (!live)
      s_hg_axis_tvalid && !s_hg_axis_tready |=> s_hg_axis_tvalid && $stable(s_hg_axis_tdata) &&
      $stable(s_hg_axis_tuser) && $stable(s_hg_axis_tlast))
  else $error("HG stream changed before s_hg_axis_tready");

  a_lg_stable : assert property (@(posedge clk) disable iff (!live)
      s_lg_axis_tvalid && !s_lg_axis_tready |=> s_lg_axis_tvalid && $stable(s_lg_axis_tdata) &&
      $stable(s_lg_axis_tuser) && $stable(s_lg_axis_tlast))
  else $error("LG stream changed before s_lg_axis_tready");

  a_out_stable : assert property (@(posedge clk) disable iff (!live)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tuser) && $stable(m_axis_tlast))
  else $error("output stream changed before m_axis_tready");

  a_out_known : assert property (@(posedge clk) disable iff (!live)
      !$isunknown({s_hg_axis_tready, s_lg_axis_tready, m_axis_tvalid}) &&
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
  wire irq_status_write = apb_write && paddr[11:2] == HDR_REG_IRQ_STATUS[11:2] && pstrb[0];
  wire irq_enable_write = apb_write && paddr[11:2] == HDR_REG_IRQ_ENABLE[11:2] && pstrb[0];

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

  // GEOMETRY SHADOW
  logic [31:0] geometry;
  logic [31:0] geometry_next;

  always @* begin
    geometry_next = geometry;
    if (apb_write && paddr[11:2] == HDR_REG_GEOMETRY[11:2])
      for (int b = 0; b < 4; b++) if (pstrb[b]) geometry_next[8*b+:8] = pwdata[8*b+:8];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) geometry <= '0;
    else geometry <= geometry_next;
  end

  function automatic int geometry_width(logic [31:0] value);
    return int'(value[WIDTH_W-1:0]);
  endfunction

  function automatic int geometry_height(logic [31:0] value);
    return int'(value[16+:HEIGHT_W]);
  endfunction

  // OUTPUT FRAMES
  // The context of output frame k is copied when its pair opens, which is after output frame
  // k - 2 has closed, because at most two pairs are in flight. With no GEOMETRY write since
  // then its shape is the register's. Otherwise the row length is taken from the first tlast,
  // every row must match it, and the frame ends at the next tuser. Such a frame may have closed
  // earlier, so a write during it counts as a write after its close.
  int   frames_closed;        // output frames known to have closed
  int   geometry_written_at;  // frames that may have closed at the last GEOMETRY write
  logic out_open;
  logic out_known;
  int   out_rows;
  int   out_col;
  int   out_row_beats;
  int   out_height;

  wire out_starts = !out_open || (!out_known && m_axis_tuser);
  wire [31:0] closed_at_start = frames_closed + (out_open ? 1 : 0);
  wire start_known = geometry_written_at + 2 <= int'(closed_at_start);
  wire beat_known = out_starts ? start_known : out_known;
  wire [31:0] beat_row_beats = out_starts ? geometry_width(geometry) / P : out_row_beats;
  wire [31:0] beat_col = out_starts ? 0 : out_col;

  always @(posedge clk or negedge rst_n) begin
    int rows;
    int col;
    int row_beats;
    int height;
    int closed;
    bit known;
    if (!rst_n || !live) begin
      frames_closed       <= 0;
      geometry_written_at <= -2;
      out_open            <= 1'b0;
      out_known           <= 1'b0;
      out_rows            <= 0;
      out_col             <= 0;
      out_row_beats       <= 0;
      out_height          <= 0;
    end else begin
      closed = frames_closed;
      if (geometry_next != geometry) geometry_written_at <= closed + int'(out_open && !out_known);

      if (out_beat) begin
        rows = out_rows;
        col = out_col;
        row_beats = out_row_beats;
        height = out_height;
        known = out_known;
        if (out_starts) begin
          closed = int'(closed_at_start);
          known = start_known;
          rows = 0;
          col = 0;
          row_beats = known ? geometry_width(geometry) / P : 0;
          height = known ? geometry_height(geometry) : 0;
        end
        col++;
        if (known ? col == row_beats : m_axis_tlast) begin
          if (!known && row_beats == 0) row_beats = col;
          col = 0;
          rows++;
        end
        if (known && rows == height) begin
          closed++;
          out_open <= 1'b0;
        end else begin
          out_open <= 1'b1;
        end
        frames_closed <= closed;
        out_rows      <= rows;
        out_col       <= col;
        out_row_beats <= row_beats;
        out_height    <= height;
        out_known     <= known;
      end
    end
  end

  a_out_sof : assert property (@(posedge clk) disable iff (!live)
      out_beat && beat_known |-> m_axis_tuser == out_starts)
  else $error("m_axis_tuser %b, expected %b (row %0d, beat %0d of the frame)", m_axis_tuser,
              out_starts, out_rows, out_col);

  a_out_eol : assert property (@(posedge clk) disable iff (!live)
      out_beat && beat_known |-> m_axis_tlast == (beat_col + 1 == beat_row_beats))
  else $error("m_axis_tlast %b at beat %0d of a row of %0d beats", m_axis_tlast, beat_col,
              beat_row_beats);

  a_out_row_length : assert property (@(posedge clk) disable iff (!live)
      out_beat && !out_starts && !out_known && out_row_beats != 0 |->
      m_axis_tlast == (out_col + 1 == out_row_beats))
  else $error("output row of uncertain geometry: tlast %b at beat %0d, rows are %0d beats",
              m_axis_tlast, out_col, out_row_beats);

  // PAIRING AT THE PORTS
  // Every output frame belongs to a pair, and every pair opened on a frame start of one of the
  // streams. A start is a tuser beat, or a beat without tuser that may open a frame after
  // reset or after at least eight rows, which counts a missing start of frame wherever one
  // can be, so the bound never fails on a legal pairing.
  int   starts;               // possible frame starts of both streams
  int   frames_started;       // output frames started
  int   hg_rows;
  int   lg_rows;
  logic hg_row_end;
  logic lg_row_end;

  function automatic bit may_start(logic tuser, logic row_end, int rows);
    return tuser || (row_end && rows >= 8) || rows < 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int count;
    if (!rst_n || !live) begin
      starts         <= 0;
      frames_started <= 0;
      hg_rows        <= -1;
      lg_rows        <= -1;
      hg_row_end     <= 1'b1;
      lg_row_end     <= 1'b1;
    end else begin
      count = starts;
      if (hg_beat) begin
        if (may_start(s_hg_axis_tuser, hg_row_end, hg_rows)) begin
          count++;
          hg_rows <= int'(s_hg_axis_tlast);
        end else if (s_hg_axis_tlast) begin
          hg_rows <= hg_rows + 1;
        end
        hg_row_end <= s_hg_axis_tlast;
      end
      if (lg_beat) begin
        if (may_start(s_lg_axis_tuser, lg_row_end, lg_rows)) begin
          count++;
          lg_rows <= int'(s_lg_axis_tlast);
        end else if (s_lg_axis_tlast) begin
          lg_rows <= lg_rows + 1;
        end
        lg_row_end <= s_lg_axis_tlast;
      end
      starts <= count;
      if (out_beat && out_starts) frames_started <= frames_started + 1;
    end
  end

  a_out_has_input : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_starts |-> frames_started < starts)
  else $error("output frame %0d without a frame start on either input (%0d starts)",
              frames_started, starts);

  // COVERS
  c_hg_stalled : cover property (@(posedge clk) live && s_hg_axis_tvalid && !s_hg_axis_tready);
  c_lg_stalled : cover property (@(posedge clk) live && s_lg_axis_tvalid && !s_lg_axis_tready);
  c_output_stalled : cover property (@(posedge clk) live && m_axis_tvalid && !m_axis_tready);
  c_apb_error : cover property (@(posedge clk) apb_done && pslverr);
  c_apb_after_reset : cover property (@(posedge clk) live && !live_q && psel);
  c_irq_frame_done : cover property (@(posedge clk) live && irq_frame_done);
  c_irq_error : cover property (@(posedge clk) live && irq_error);
  c_sources_in_reset : cover property (@(posedge clk)
      clocked && !live && s_hg_axis_tvalid && s_lg_axis_tvalid);
  c_starts_together : cover property (@(posedge clk)
      hg_beat && lg_beat && s_hg_axis_tuser && s_lg_axis_tuser);
  c_output_frame_done : cover property (@(posedge clk)
      out_beat && out_known && out_rows + 1 == out_height && out_col + 1 == out_row_beats);

endmodule
