// Port invariants of stn_ring: allocation against free rows, occupancy, read latency, framing.
//
// bind stn_ring stn_dm_ring_port_chk #(
//     .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
//     .MAX_WIDTH       (MAX_WIDTH),
//     .ROWS            (ROWS),
//     .HALF            (HALF),
//     .EXT_ALLOC       (EXT_ALLOC)
// ) u_ring_port_chk (.*);
module stn_dm_ring_port_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter EXT_ALLOC        = 0
) (
    input logic clk,
    input logic rst_n,
    input logic src_valid,
    input logic ring_ready,
    input logic src_sof,
    input logic src_eol,
    input logic src_alloc,
    input logic ring_free,
    input logic dst_free,
    input logic ring_alloc,
    input logic dst_ready,
    input logic ring_issue,
    input logic ring_valid,
    input logic ring_ctx,
    input logic ring_sof,
    input logic ring_sol,
    input logic ring_eol,
    input logic ring_eof,
    input logic ring_flag,
    input logic ring_odd
);

  `include "stn_dm_defs.vh"

  // Assertions sample the reset synchronously through disable iff, which is intended.
  /* verilator lint_off SYNCASYNCNET */

  // OCCUPANCY
  // A row is open from its allocation until its last beat is written. Rows are released only
  // after they are complete, so ROWS open rows mean the ring is full.
  logic at_row_start;  // the next written beat is the first of its row
  int   open_rows;
  int   rows_started;  // consumer row reads started and not yet seen at the window
  logic [DM_RING_RD_LAT-1:0] issue_pipe;

  // src_valid and ring_ready are a valid/ready pair, and ring_ready is always high where the
  // producer allocates
  wire  write = src_valid && ring_ready;
  wire  row_opens = EXT_ALLOC != 0 ? src_alloc : write && at_row_start;
  wire  row_closes = write && src_eol;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_row_start <= 1'b1;
      open_rows    <= 0;
      rows_started <= 0;
      issue_pipe   <= '0;
    end else begin
      if (write) at_row_start <= src_eol;
      open_rows <= open_rows + int'(row_opens) - int'(row_closes);
      rows_started <= rows_started + int'(ring_alloc) - int'(ring_valid && ring_sol);
      issue_pipe <= {issue_pipe[DM_RING_RD_LAT-2:0], ring_issue};
    end
  end

  // RING OCCUPANCY
  // Rows held are rows allocated less rows released. Releases are followed from the window:
  // when the consumer's row r leaves, the frame's rows up to r - HALF are free, and at the end
  // of a frame all of its rows. The ring may release a row up to one row read earlier than the
  // window shows it, so one row of slack is allowed above ROWS.
  int allocated;
  int released;
  int frame_base;  // ring rows of the frames already released
  int window_row;  // consumer row within its frame

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated  <= 0;
      released   <= 0;
      frame_base <= 0;
      window_row <= 0;
    end else begin
      allocated <= allocated + int'(row_opens);
      if (ring_valid && ring_eol) begin
        if (ring_eof) begin
          frame_base <= frame_base + window_row + 1;
          released   <= frame_base + window_row + 1;
          window_row <= 0;
        end else begin
          if (window_row >= HALF) released <= frame_base + window_row - HALF + 1;
          window_row <= window_row + 1;
        end
      end
    end
  end

  wire [31:0] held = 32'(allocated - released);

  a_occupancy : assert property (@(posedge clk) disable iff (!rst_n)
      allocated >= released && allocated - released <= ROWS + 1)
  else $error("%0d rows held in a ring of %0d (%0d allocated, %0d released)", allocated - released,
              ROWS, allocated, released);

  a_open_rows : assert property (@(posedge clk) disable iff (!rst_n)
      open_rows >= 0 && open_rows <= ROWS)
  else $error("%0d rows open in a ring of %0d", open_rows, ROWS);

  a_write_allocated : assert property (@(posedge clk) disable iff (!rst_n)
      row_closes |-> open_rows > 0 || row_opens)
  else $error("row completed that was never allocated");

  generate
    if (EXT_ALLOC != 0) begin : g_external
      a_alloc_free : assert property (@(posedge clk) disable iff (!rst_n) src_alloc |-> ring_free)
      else $error("row allocated while the ring is full");

      a_full : assert property (@(posedge clk) disable iff (!rst_n) open_rows == ROWS |-> !ring_free)
      else $error("ring_free high with all %0d rows open", ROWS);

      a_ready_high : assert property (@(posedge clk) disable iff (!rst_n) ring_ready)
      else $error("ring_ready low on a ring its producer allocates");

      c_full : cover property (@(posedge clk) rst_n && !ring_free);
    end else begin : g_internal
      a_ready_row_start : assert property (@(posedge clk) disable iff (!rst_n)
          !at_row_start |-> ring_ready)
      else $error("ring_ready low inside a row");

      a_src_held : assert property (@(posedge clk) disable iff (!rst_n)
          src_valid && !ring_ready |=> src_valid)
      else $error("producer dropped a beat that the ring had not taken");

      a_full : assert property (@(posedge clk) disable iff (!rst_n)
          open_rows == ROWS && at_row_start |-> !ring_ready)
      else $error("ring_ready high with all %0d rows open", ROWS);

      c_held_off : cover property (@(posedge clk) rst_n && at_row_start && !ring_ready);
    end
  endgenerate

  // CONSUMER
  a_alloc_dst_free : assert property (@(posedge clk) disable iff (!rst_n) ring_alloc |-> dst_free)
  else $error("row read started while the next ring has no free row");

  a_issue_ready : assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> dst_ready)
  else $error("beat read while dst_ready is low");

  a_read_latency : assert property (@(posedge clk) disable iff (!rst_n)
      ring_valid == issue_pipe[DM_RING_RD_LAT-1])
  else $error("ring_valid %b, issued %0d clocks before %b", ring_valid, DM_RING_RD_LAT,
              issue_pipe[DM_RING_RD_LAT-1]);

  a_rows_started : assert property (@(posedge clk) disable iff (!rst_n)
      rows_started >= 0 && rows_started <= 1)
  else $error("%0d row reads started ahead of their first beat", rows_started);

  a_window_framing : assert property (@(posedge clk) disable iff (!rst_n)
      ring_valid |-> (!ring_sof || ring_sol) && (!ring_eof || ring_eol))
  else $error("frame start or end away from a row start or end: sof %b sol %b eol %b eof %b",
              ring_sof, ring_sol, ring_eol, ring_eof);

  a_framing_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      !ring_valid |-> !(ring_sof || ring_sol || ring_eol || ring_eof || ring_ctx || ring_flag || ring_odd))
  else $error("framing output high while ring_valid is low");

  // COVERS
  c_alloc_dst_free : cover property (@(posedge clk) disable iff (!rst_n) $past(!dst_free) && ring_alloc);
  c_issue_ready : cover property (@(posedge clk) disable iff (!rst_n)
      ring_issue ##1 !dst_ready ##1 ring_issue);
  c_issue_gap : cover property (@(posedge clk) disable iff (!rst_n) ring_issue ##1 !ring_issue ##1 ring_issue);
  c_rows_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
      ring_valid && ring_eol ##1 ring_valid && ring_sol);
  c_frames_adjacent : cover property (@(posedge clk) disable iff (!rst_n)
      ring_valid && ring_eof ##1 ring_valid && ring_sof);
  c_ring_full : cover property (@(posedge clk) rst_n && held == ROWS);
  c_frames_back_to_back : cover property (@(posedge clk)
      rst_n && ring_valid && ring_eof && allocated - released > HALF + 1);
  c_consumer_waits : cover property (@(posedge clk) rst_n && !dst_ready);
  c_frame_end : cover property (@(posedge clk) rst_n && ring_valid && ring_eof);

endmodule
