module stn_top_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32,
    parameter FRAME_REQUEST    = 1   // frame_request is bound to the ingress
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axis_tvalid,
    input logic                          s_axis_tready,
    input logic [12*PIXELS_PER_CLOCK-1:0] s_axis_tdata,
    input logic                          s_axis_tuser,
    input logic                          s_axis_tlast,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic [12*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
    input logic                          m_axis_tuser,
    input logic                          m_axis_tlast,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic [11:0]                   paddr,
    input logic [31:0]                   pwdata,
    input logic [3:0]                    pstrb,
    input logic [2:0]                    pprot,
    input logic [31:0]                   prdata,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          m_axi_arvalid,
    input logic                          m_axi_arready,
    input logic [ADDR_WIDTH-1:0]         m_axi_araddr,
    input logic [7:0]                    m_axi_arlen,
    input logic [2:0]                    m_axi_arsize,
    input logic [1:0]                    m_axi_arburst,
    input logic [3:0]                    m_axi_arcache,
    input logic [2:0]                    m_axi_arprot,
    input logic                          m_axi_rvalid,
    input logic                          m_axi_rready,
    input logic [127:0]                  m_axi_rdata,
    input logic [1:0]                    m_axi_rresp,
    input logic                          m_axi_rlast,
    input logic                          m_axi_awvalid,
    input logic                          m_axi_awready,
    input logic [ADDR_WIDTH-1:0]         m_axi_awaddr,
    input logic [7:0]                    m_axi_awlen,
    input logic [2:0]                    m_axi_awsize,
    input logic [1:0]                    m_axi_awburst,
    input logic [3:0]                    m_axi_awcache,
    input logic [2:0]                    m_axi_awprot,
    input logic                          m_axi_wvalid,
    input logic                          m_axi_wready,
    input logic [127:0]                  m_axi_wdata,
    input logic [15:0]                   m_axi_wstrb,
    input logic                          m_axi_wlast,
    input logic                          m_axi_bvalid,
    input logic                          m_axi_bready,
    input logic [1:0]                    m_axi_bresp,
    input logic                          irq_frame_done,
    input logic                          irq_error,
    input logic                          frame_request  // the ingress's frame-start request
);

  `include "stn_defs.vh"

  localparam longint unsigned PAGE = 4096;

  typedef struct {
    longint unsigned first;  // byte address
    longint unsigned last;
  } range_t;

  // RESET WINDOW
  // Copy of the block's synchronizer. While live is low the block is in reset.
  logic [1:0] sync;
  wire live = sync[1] && rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end

  // QUIET IN RESET
  // Flops reset from a synchronizer output that starts low see no falling edge at power-up
  // and clear only at the first clock edge, so the check starts after that edge.
  bit clocked = 0;
  always @(posedge clk) clocked <= 1'b1;

  a_quiet_in_reset : assert property (@(posedge clk)
      clocked && !live |-> !(s_axis_tready || pready || m_axis_tvalid || m_axi_arvalid || m_axi_rready ||
                  m_axi_awvalid || m_axi_wvalid || m_axi_bready || irq_frame_done || irq_error))
  else $error("in reset: s_axis_tready %b pready %b m_axis_tvalid %b arvalid %b rready %b awvalid %b wvalid %b bready %b irq %b%b",
              s_axis_tready, pready, m_axis_tvalid, m_axi_arvalid, m_axi_rready, m_axi_awvalid,
              m_axi_wvalid, m_axi_bready, irq_frame_done, irq_error);

  // FRAMING LOW WITHOUT VALID
  a_framing_low : assert property (@(posedge clk) clocked |->
      (m_axis_tvalid || !(m_axis_tuser || m_axis_tlast)) && (m_axi_wvalid || !m_axi_wlast))
  else $error("framing without valid: tvalid %b tuser %b tlast %b wvalid %b wlast %b",
              m_axis_tvalid, m_axis_tuser, m_axis_tlast, m_axi_wvalid, m_axi_wlast);

  // HANDSHAKE STABILITY
  a_ar_stable : assert property (@(posedge clk) disable iff (!live)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) &&
      $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst) &&
      $stable(m_axi_arcache) && $stable(m_axi_arprot))
  else $error("AR changed before arready");

  a_aw_stable : assert property (@(posedge clk) disable iff (!live)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
      $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst) &&
      $stable(m_axi_awcache) && $stable(m_axi_awprot))
  else $error("AW changed before awready");

  a_w_stable : assert property (@(posedge clk) disable iff (!live)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else $error("W changed before wready");

  a_r_stable : assert property (@(posedge clk) disable iff (!live)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(m_axi_rdata) &&
      $stable(m_axi_rresp) && $stable(m_axi_rlast))
  else $error("memory model changed R before rready");

  a_b_stable : assert property (@(posedge clk) disable iff (!live)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bresp))
  else $error("memory model changed B before bready");

  a_in_stable : assert property (@(posedge clk) disable iff (!live)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) &&
      $stable(s_axis_tuser) && $stable(s_axis_tlast))
  else $error("input stream changed before s_axis_tready");

  a_out_stable : assert property (@(posedge clk) disable iff (!live)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tuser) && $stable(m_axis_tlast))
  else $error("output stream changed before m_axis_tready");

  // BURST ATTRIBUTES
  a_ar_attr : assert property (@(posedge clk) disable iff (!live)
      m_axi_arvalid |-> m_axi_arlen < AXI_MAX_BEATS && m_axi_arsize == AXI_SIZE &&
      m_axi_arburst == AXI_BURST_INCR && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 &&
      m_axi_araddr[3:0] == 4'h0)
  else $error("AR attributes: len %0d size %0d burst %0d cache %0h prot %0d addr %h", m_axi_arlen,
              m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot, m_axi_araddr);

  a_aw_attr : assert property (@(posedge clk) disable iff (!live)
      m_axi_awvalid |-> m_axi_awlen < AXI_MAX_BEATS && m_axi_awsize == AXI_SIZE &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 &&
      m_axi_awaddr[3:0] == 4'h0)
  else $error("AW attributes: len %0d size %0d burst %0d cache %0h prot %0d addr %h", m_axi_awlen,
              m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot, m_axi_awaddr);

  a_ar_page : assert property (@(posedge clk) disable iff (!live)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:0]) + 32'(int'(m_axi_arlen)) * 16 + 16 <= 32'(PAGE))
  else $error("read burst at %h, %0d beats, crosses a 4 KB boundary", m_axi_araddr,
              m_axi_arlen + 1);

  a_aw_page : assert property (@(posedge clk) disable iff (!live)
      m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + 32'(int'(m_axi_awlen)) * 16 + 16 <= 32'(PAGE))
  else $error("write burst at %h, %0d beats, crosses a 4 KB boundary", m_axi_awaddr,
              m_axi_awlen + 1);

  a_wstrb : assert property (@(posedge clk) disable iff (!live)
      m_axi_wvalid |-> m_axi_wstrb == '1)
  else $error("write strobes %h are not all set", m_axi_wstrb);

  a_pready : assert property (@(posedge clk) disable iff (!live)
      psel && penable |-> pready)
  else $error("pready low in an APB access phase");

  // INTERRUPT ENABLES
  logic [1:0] irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_enable <= 2'b00;
    else if (psel && penable && pwrite && pready && paddr[11:2] == REG_IRQ_ENABLE[11:2] && pstrb[0])
      irq_enable <= pwdata[1:0];
  end

  a_irq_masked : assert property (@(posedge clk) disable iff (!live)
      !(irq_frame_done && !irq_enable[0]) && !(irq_error && !irq_enable[1]))
  else $error("interrupt %b%b raised with IRQ_ENABLE %b", irq_error, irq_frame_done, irq_enable);

  // TRANSACTION TRACKING
  // Updated once per edge from the sampled handshakes. Completions of the edge are retired
  // before new bursts are checked, because a burst that finishes at an edge no longer holds
  // its range for a transfer that starts at the same edge.
  range_t reads[$];
  range_t writes[$];
  int read_beats[$];  // beats still due per read burst
  int unsigned aw_lengths[$];  // beats of accepted AWs not yet matched with W data
  int unsigned w_lengths[$];  // beats of finished W bursts not yet matched with an AW
  int unsigned w_beats;  // beats of the W burst in progress
  int unsigned aw_count;
  int unsigned w_burst_count;
  bit reset_with_reads = 0;
  bit reset_with_writes = 0;

  function automatic range_t span(longint unsigned address, int unsigned length);
    range_t value;
    value.first = address;
    value.last  = address + 16 * (longint'(length) + 1) - 1;
    return value;
  endfunction

  function automatic bit overlaps(range_t a, range_t b);
    return a.first <= b.last && b.first <= a.last;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !live) begin
      if (!rst_n && reads.size() > 0) reset_with_reads = 1;
      if (!rst_n && writes.size() > 0) reset_with_writes = 1;
      reads.delete();
      writes.delete();
      read_beats.delete();
      aw_lengths.delete();
      w_lengths.delete();
      w_beats = 0;
      aw_count = 0;
      w_burst_count = 0;
    end else begin
      range_t burst;

      // RETIRE
      if (m_axi_rvalid && m_axi_rready) begin
        a_r_unexpected : assert (reads.size() > 0)
        else $error("read data with no read burst outstanding");
        if (reads.size() > 0) begin
          read_beats[0]--;
          a_rlast : assert (m_axi_rlast == (read_beats[0] == 0))
          else $error("memory model rlast %0d with %0d beats due", m_axi_rlast, read_beats[0]);
          if (read_beats[0] == 0) begin
            reads.delete(0);
            read_beats.delete(0);
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        a_b_unexpected : assert (writes.size() > 0)
        else $error("write response with no write burst outstanding");
        if (writes.size() > 0) writes.delete(0);
      end

      // READ AFTER WRITE AND WRITE AFTER READ
      if (m_axi_arvalid && m_axi_arready) begin
        burst = span(longint'(m_axi_araddr), int'(m_axi_arlen));
        foreach (writes[i]) begin
          a_read_after_write : assert (!overlaps(burst, writes[i]))
          else $error("read burst %h..%h overlaps write burst %h..%h that has no response yet",
                      burst.first, burst.last, writes[i].first, writes[i].last);
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst = span(longint'(m_axi_awaddr), int'(m_axi_awlen));
        foreach (reads[i]) begin
          a_write_after_read : assert (!overlaps(burst, reads[i]))
          else $error("write burst %h..%h overlaps read burst %h..%h still outstanding",
                      burst.first, burst.last, reads[i].first, reads[i].last);
        end
        if (m_axi_arvalid && m_axi_arready) begin
          a_same_edge : assert (!overlaps(burst, span(longint'(m_axi_araddr), int'(m_axi_arlen))))
          else $error("read and write bursts to overlapping ranges accepted together");
        end
      end

      // ISSUE
      if (m_axi_arvalid && m_axi_arready) begin
        reads.push_back(span(longint'(m_axi_araddr), int'(m_axi_arlen)));
        read_beats.push_back(int'(m_axi_arlen) + 1);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        writes.push_back(span(longint'(m_axi_awaddr), int'(m_axi_awlen)));
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
        aw_count++;
      end

      a_reads_outstanding : assert (reads.size() <= MAX_READS)
      else $error("%0d read bursts outstanding, MAX_READS is %0d", reads.size(), MAX_READS);
      a_writes_outstanding : assert (writes.size() <= WR_OUTSTANDING)
      else $error("%0d write bursts outstanding, at most %0d allowed", writes.size(),
                  WR_OUTSTANDING);

      // W BURSTS
      if (m_axi_wvalid && m_axi_wready) begin
        a_w_after_aw : assert (aw_count + (m_axi_awvalid && !m_axi_awready ? 1 : 0) > w_burst_count)
        else $error("W beat of burst %0d before its AW", w_burst_count);
        w_beats++;
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
          w_burst_count++;
        end else if (aw_lengths.size() > 0 && w_lengths.size() == 0) begin
          a_wlast_missing : assert (w_beats < aw_lengths[0])
          else $error("wlast missing on beat %0d of a %0d-beat burst", w_beats, aw_lengths[0]);
        end
      end
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        a_wlast : assert (aw_lengths[0] == w_lengths[0])
        else $error("wlast after %0d beats of a %0d-beat burst", w_lengths[0], aw_lengths[0]);
        aw_lengths.delete(0);
        w_lengths.delete(0);
      end
    end
  end

  // REGISTER SNAPSHOT
  // GEOMETRY as the block's snapshot sees it. A write lands at the edge that ends its access
  // phase, so at the end of a request's first cycle this holds every write that completed before
  // that cycle and none that completes in it (interface specification, Frames).
  logic [31:0] geometry;
  logic request_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry     <= '0;
      request_seen <= 1'b0;
    end else begin
      if (psel && penable && pwrite && pready && paddr[11:2] == REG_GEOMETRY[11:2]) begin
        for (int i = 0; i < 4; i++) if (pstrb[i]) geometry[8*i+:8] <= pwdata[8*i+:8];
      end
      request_seen <= frame_request;
    end
  end

  wire request_start = FRAME_REQUEST != 0 && frame_request && !request_seen;

  typedef struct packed {
    bit tuser;
    bit tlast;
  } beat_t;

  function automatic bit legal(int unsigned width, int unsigned height);
    return width >= MIN_WIDTH && width <= MAX_WIDTH && width % 4 == 0 && height >= MIN_HEIGHT &&
        height <= MAX_HEIGHT && height % 2 == 0;
  endfunction

  // OUTPUT FRAMING
  // The ingress is followed from the input beats. A beat starts a frame when it carries tuser, or
  // when no frame is open and no discard runs. Accepted beats wait in framing_beats until the
  // start beat at their front has a snapshot, which is GEOMETRY at the first cycle of the block's
  // next frame-start request. A frame with illegal geometry is dropped with its beats up to the
  // next tuser and queues nothing. Without the request (a netlist), a start beat takes GEOMETRY
  // at the edge after its acceptance, which is the snapshot when it enters an empty input buffer.
  beat_t framing_beats[$];  // accepted, not yet framed
  logic [31:0] framing_snapshots[$];
  bit framing_waits;  // a start beat at the front has no snapshot yet
  int unsigned frame_widths[$];
  int unsigned frame_heights[$];
  bit frame_open;  // input rows still due
  bit dropping;
  bit discarding;  // rest of a row cut at W, up to tlast or tuser
  int unsigned frame_row_beats;
  int unsigned frame_height;
  int unsigned frame_col;
  int unsigned frame_row;
  int unsigned out_pos;
  int unsigned out_row_beats;
  int unsigned out_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !live) begin
      framing_beats.delete();
      framing_snapshots.delete();
      framing_waits = 0;
      frame_widths.delete();
      frame_heights.delete();
      frame_open = 0;
      dropping = 0;
      discarding = 0;
      frame_row_beats = 0;
      frame_height = 0;
      frame_col = 0;
      frame_row = 0;
      out_pos = 0;
      out_row_beats = 0;
      out_total = 0;
    end else begin
      int unsigned width;
      int unsigned height;
      beat_t beat;
      logic [31:0] snapshot;

      // snapshots and accepted beats
      if (FRAME_REQUEST != 0 ? request_start : framing_waits) framing_snapshots.push_back(geometry);
      if (s_axis_tvalid && s_axis_tready) framing_beats.push_back({s_axis_tuser, s_axis_tlast});

      // input rows
      framing_waits = 0;
      while (framing_beats.size() > 0) begin
        beat = framing_beats[0];
        if (beat.tuser || !(frame_open || dropping || discarding)) begin
          if (framing_snapshots.size() == 0) begin
            framing_waits = 1;
            break;
          end
          snapshot = framing_snapshots.pop_front();
          width = int'(snapshot[13:0]);
          height = int'(snapshot[28:16]);
          frame_open = legal(width, height);
          dropping = !frame_open;
          discarding = 0;
          frame_row_beats = width / PPC;
          frame_height = height;
          frame_col = 0;
          frame_row = 0;
          if (frame_open) begin
            frame_widths.push_back(width);
            frame_heights.push_back(height);
          end
        end
        if (discarding) begin
          if (beat.tlast) discarding = 0;
        end else if (frame_open) begin
          frame_col++;
          if (beat.tlast || frame_col == frame_row_beats) begin
            discarding = !beat.tlast;
            frame_col = 0;
            frame_row++;
            if (frame_row == frame_height) frame_open = 0;
          end
        end
        void'(framing_beats.pop_front());
      end

      a_request_has_start : assert (framing_snapshots.size() == 0)
      else $error("frame-start request with no start beat accepted before it");
      framing_snapshots.delete();

      // output frames
      if (m_axis_tvalid && m_axis_tready) begin
        if (out_pos == 0) begin
          a_out_has_input : assert (frame_widths.size() > 0)
          else $error("output frame without a legal input frame");
          if (frame_widths.size() > 0) begin
            width  = frame_widths.pop_front();
            height = frame_heights.pop_front();
          end else begin
            // go on with the programmed geometry rather than fail every later beat
            width  = int'(geometry[13:0]);
            height = int'(geometry[28:16]);
          end
          out_row_beats = width / PPC;
          out_total = out_row_beats * height;
          a_out_sof : assert (m_axis_tuser)
          else $error("output frame of %0d x %0d starts without tuser", width, height);
        end else begin
          a_out_tuser : assert (!m_axis_tuser)
          else $error("tuser on beat %0d of an output frame of %0d beats", out_pos, out_total);
        end
        a_out_tlast : assert (out_row_beats == 0 ||
                              m_axis_tlast == (out_pos % out_row_beats == out_row_beats - 1))
        else $error("tlast %0d on beat %0d of an output frame with %0d beats per row",
                    m_axis_tlast, out_pos, out_row_beats);
        out_pos++;
        if (out_pos >= out_total) out_pos = 0;
      end
    end
  end

  // LINE DELAY
  // Output row r of a frame may be presented only once input row min(r + 9, H - 1) of the same
  // frame is in. Frames are paired by their order since reset, which holds only while every
  // input frame is legal and well formed, so the check stops at the first irregular frame
  // (missing or early tuser, a short or long row, a dropped frame) until the next reset. Input
  // beats wait for their frame's snapshot as in the output framing check.
  beat_t delay_beats[$];
  logic [31:0] delay_snapshots[$];
  bit delay_waits;
  int unsigned in_rows_done[int];  // complete input rows per legal frame since reset
  int unsigned in_heights[int];
  int unsigned in_row_beats[int];
  int in_frames;
  int unsigned in_beats;  // beats of the current input row
  bit in_frame;
  bit regular;
  int out_frame;
  int unsigned delay_pos;  // beat of the current output frame

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !live) begin
      delay_beats.delete();
      delay_snapshots.delete();
      delay_waits = 0;
      in_rows_done.delete();
      in_heights.delete();
      in_row_beats.delete();
      in_frames = 0;
      in_beats = 0;
      in_frame = 0;
      regular = 1;
      out_frame = -1;
      delay_pos = 0;
    end else begin
      int frame;
      int unsigned row;
      int unsigned needed;
      beat_t beat;
      logic [31:0] snapshot;

      // OUTPUT SIDE, against the input rows of earlier edges
      if (regular && m_axis_tvalid) begin
        frame = (delay_pos == 0) ? out_frame + 1 : out_frame;
        a_output_ahead : assert (in_heights.exists(frame))
        else $error("output frame %0d presented before its input frame started", frame);
        if (in_heights.exists(frame)) begin
          row = delay_pos / in_row_beats[frame];
          needed = (row + LINE_DELAY < in_heights[frame]) ? row + LINE_DELAY : in_heights[frame];
          if (delay_pos % in_row_beats[frame] == 0) begin
            a_line_delay : assert (in_rows_done[frame] >= needed)
            else $error("output row %0d of frame %0d presented with %0d input rows in, %0d needed",
                        row, frame, in_rows_done[frame], needed);
          end
          if (m_axis_tready) begin
            out_frame = frame;
            delay_pos++;
            if (delay_pos == in_row_beats[frame] * in_heights[frame]) delay_pos = 0;
          end
        end
      end

      // INPUT SIDE
      if (FRAME_REQUEST != 0 ? request_start : delay_waits) delay_snapshots.push_back(geometry);
      if (s_axis_tvalid && s_axis_tready) delay_beats.push_back({s_axis_tuser, s_axis_tlast});
      delay_waits = 0;
      while (regular && delay_beats.size() > 0) begin
        beat = delay_beats[0];
        if (!in_frame) begin
          if (!beat.tuser) begin
            regular = 0;
            break;
          end
          if (delay_snapshots.size() == 0) begin
            delay_waits = 1;
            break;
          end
          snapshot = delay_snapshots.pop_front();
          if (!legal(int'(snapshot[13:0]), int'(snapshot[28:16]))) begin
            regular = 0;
            break;
          end
          in_heights[in_frames]   = int'(snapshot[28:16]);
          in_row_beats[in_frames] = int'(snapshot[13:0]) / PPC;
          in_rows_done[in_frames] = 0;
          in_frames++;
          in_frame = 1;
          in_beats = 0;
        end else if (beat.tuser) begin
          regular = 0;
          break;
        end
        in_beats++;
        if (beat.tlast != (in_beats == in_row_beats[in_frames-1])) regular = 0;
        if (beat.tlast) begin
          in_beats = 0;
          in_rows_done[in_frames-1]++;
          if (in_rows_done[in_frames-1] == in_heights[in_frames-1]) in_frame = 0;
        end
        void'(delay_beats.pop_front());
      end
      if (!regular) delay_beats.delete();
      delay_snapshots.delete();
    end
  end

  // COVERAGE
  c_ar_full_burst : cover property (@(posedge clk) live && m_axi_arvalid && m_axi_arready &&
                                    m_axi_arlen == 8'd15);
  c_aw_page_end : cover property (@(posedge clk) live && m_axi_awvalid && m_axi_awready &&
      32'(m_axi_awaddr[11:0]) + 32'(int'(m_axi_awlen)) * 16 + 16 == 32'(PAGE));
  c_ar_page_end : cover property (@(posedge clk) live && m_axi_arvalid && m_axi_arready &&
      32'(m_axi_araddr[11:0]) + 32'(int'(m_axi_arlen)) * 16 + 16 == 32'(PAGE));
  c_ar_stalled : cover property (@(posedge clk) live && m_axi_arvalid && !m_axi_arready);
  c_aw_stalled : cover property (@(posedge clk) live && m_axi_awvalid && !m_axi_awready);
  c_w_stalled : cover property (@(posedge clk) live && m_axi_wvalid && !m_axi_wready);
  c_input_stalled : cover property (@(posedge clk) live && s_axis_tvalid && !s_axis_tready);
  c_output_stalled : cover property (@(posedge clk) live && m_axis_tvalid && !m_axis_tready);
  c_read_error : cover property (@(posedge clk) live && m_axi_rvalid && m_axi_rready &&
                                 m_axi_rresp != 2'b00);
  c_write_error : cover property (@(posedge clk) live && m_axi_bvalid && m_axi_bready &&
                                  m_axi_bresp != 2'b00);
  c_apb_error : cover property (@(posedge clk) live && psel && penable && pslverr);
  c_irq_frame_done : cover property (@(posedge clk) live && irq_frame_done);
  c_irq_error : cover property (@(posedge clk) live && irq_error);
  c_reset_reads : cover property (@(posedge clk) reset_with_reads);
  c_reset_writes : cover property (@(posedge clk) reset_with_writes);

  // Counting the peak in a register keeps the cover expression free of queue methods
  int unsigned read_peak;
  always @(posedge clk) read_peak <= (reads.size() > read_peak) ? reads.size() : read_peak;
  c_reads_at_limit : cover property (@(posedge clk) read_peak == MAX_READS);

endmodule

// Reconfiguration flush, seen from stn_top. Bound only where the units are RTL.
module stn_top_flush_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_flush,
    regs_frame_start,
    regs_frame_ctx,
    regs_spec_stop,
    rd_busy,
    rd_bad_req,
    rd_bad_buf,
    rd_bad_row,
    wr_bad_ack,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rlast,
    fetch_rows_started,
    ref_rows_started,
    ref_busy,
    regs_ctx_busy
);

  `include "stn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic regs_flush;
  input logic regs_frame_start;
  input logic regs_frame_ctx;
  input logic regs_spec_stop;
  input logic rd_busy;
  input logic rd_bad_req;
  input logic rd_bad_buf;
  input logic [HEIGHT_W-1:0] rd_bad_row;
  input logic wr_bad_ack;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic m_axi_rlast;
  input logic [CNT_W-1:0] fetch_rows_started;  // rows queried by stn_refrd
  input logic [CNT_W-1:0] ref_rows_started;  // rows started in the reference ring
  input logic ref_busy;
  input logic [NUM_CTX-1:0] regs_ctx_busy;

  // Read bursts between AR and their last beat
  int unsigned reads_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_open <= 0;
    else reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready) -
        int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
  end

  // First frame started since the last flush, and no row queried since it
  logic started;
  logic first_ctx;
  logic fresh;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= 1'b0;
      first_ctx <= 1'b0;
      fresh     <= 1'b0;
    end else if (regs_flush) begin
      started <= 1'b0;
      fresh   <= 1'b1;
    end else begin
      if (regs_frame_start && !started) begin
        started   <= 1'b1;
        first_ctx <= regs_frame_ctx;
      end
      if (rd_bad_req) fresh <= 1'b0;
    end
  end

  wire [CNT_W-1:0] fetch_ahead = fetch_rows_started - ref_rows_started;

  a_flush_reads_done : assert property (@(posedge clk) disable iff (!rst_n)
      regs_flush |-> !rd_busy && !m_axi_arvalid && reads_open == 0)
  else $error("flush with a reference read open: rd_busy %b, arvalid %b, %0d bursts outstanding",
              $sampled(rd_busy), $sampled(m_axi_arvalid), $sampled(reads_open));

  // The flush is decided a clock before regs_flush, after the stop has been high for a
  // clock. A job is captured two clocks after its frame start and takes the epoch of
  // that clock, so a frame started in the last three clocks would lose its job or keep
  // it past the flush.
  a_flush_after_stop : assert property (@(posedge clk) disable iff (!rst_n)
      regs_flush |-> regs_spec_stop && $past(regs_spec_stop) && $past(regs_spec_stop, 2) &&
      !regs_frame_start && !$past(regs_frame_start) && !$past(regs_frame_start, 2))
  else $error("flush without a settled regs_spec_stop or within three clocks of a frame start");

  // The flush drops the jobs of earlier frames, so the first row queried after it is
  // row 0 of the buffer of the first frame started after it.
  a_flush_no_stale_query : assert property (@(posedge clk) disable iff (!rst_n)
      rd_bad_req |-> started && (!fresh || (rd_bad_buf == first_ctx && rd_bad_row == 0)))
  else $error("reference row query after the flush: frame started %b, buffer %0d, row %0d",
              $sampled(started), $sampled(rd_bad_buf), $sampled(rd_bad_row));

  a_bad_ack_open : assert property (@(posedge clk) disable iff (!rst_n)
      wr_bad_ack |-> rd_bad_req)
  else $error("bad-row answer without an open query");

  // Rows queried and not yet started in the ring: one in its query, MAX_READS waiting
  // for data and one in the fill register once its last entry has left the queue.
  // A reconfiguring frame whose flush waits only for the last fetched entries to be
  // counted, the case that a flush on rd_busy alone gets wrong
  c_flush_held_by_ref : cover property (@(posedge clk) disable iff (!rst_n)
      regs_spec_stop && $past(regs_spec_stop) && regs_ctx_busy == '0 && !rd_busy && ref_busy);

  a_fetch_rows_ahead : assert property (@(posedge clk) disable iff (!rst_n)
      int'(fetch_ahead) <= MAX_READS + 1)
  else $error("the reference ring started a row that was not queried since the flush (%0d ahead)",
              $sampled(fetch_ahead));

endmodule
