// Invariants of stn_dm_out: credits, issues, pushes and pops, and the order of its beats.
//
// bind stn_dm_out stn_dm_out_port_chk #(
//     .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
//     .MAX_WIDTH       (MAX_WIDTH)
// ) u_out_port_chk (.*);
module stn_dm_out_port_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ring_issue,
    input logic                           out_credit,
    input logic                           chroma_valid,
    input logic [36*PIXELS_PER_CLOCK-1:0] chroma_data,
    input logic                           chroma_sof,
    input logic                           chroma_eol,
    input logic                           chroma_eof,
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic [36*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
    input logic                           m_axis_tuser,
    input logic                           m_axis_tlast,
    input logic                           out_frame_done
);

  `include "stn_dm_defs.vh"

  // Assertions sample the reset synchronously through disable iff, which is intended.
  /* verilator lint_off SYNCASYNCNET */

  typedef struct {
    logic [36*PIXELS_PER_CLOCK-1:0] data;
    logic                           sof;
    logic                           eol;
    logic                           eof;
  } beat_t;

  // COUNTS
  // Issued beats hold an entry from the issue until they leave, pushed beats from the push.
  wire pop = m_axis_tvalid && m_axis_tready;
  int  reserved;  // issued and not yet popped
  int  stored;  // pushed and not yet popped
  int  in_flight;  // issued and not yet pushed
  int  frames_popped;  // beats with the frame's end popped
  int  frames_done;
  beat_t fifo[$];
  beat_t head;
  logic head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved      <= 0;
      stored        <= 0;
      in_flight     <= 0;
      frames_popped <= 0;
      frames_done   <= 0;
      head_valid    <= 1'b0;
      fifo.delete();
    end else begin
      beat_t beat;
      reserved <= reserved + int'(ring_issue) - int'(pop);
      stored <= stored + int'(chroma_valid) - int'(pop);
      in_flight <= in_flight + int'(ring_issue) - int'(chroma_valid);
      frames_done <= frames_done + int'(out_frame_done);
      if (pop && fifo.size() > 0) begin
        frames_popped <= frames_popped + int'(fifo[0].eof);
        void'(fifo.pop_front());
      end
      if (chroma_valid) begin
        beat.data = chroma_data;
        beat.sof  = chroma_sof;
        beat.eol  = chroma_eol;
        beat.eof  = chroma_eof;
        fifo.push_back(beat);
      end
      head_valid <= fifo.size() > 0;
      if (fifo.size() > 0) head <= fifo[0];
    end
  end

  // CREDITS
  a_issue_on_credit : assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> out_credit)
  else $error("chroma ring issued a beat without a credit");

  // The credit is registered and starts low out of reset, so it is checked from the second cycle
  logic settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  a_credit_level : assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> out_credit == (reserved < DM_OUT_DEPTH))
  else $error("out_credit %b with %0d of %0d entries reserved", out_credit, reserved, DM_OUT_DEPTH);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      reserved <= DM_OUT_DEPTH && stored <= DM_OUT_DEPTH)
  else $error("output FIFO over its depth: %0d reserved, %0d stored", reserved, stored);

  a_push_issued : assert property (@(posedge clk) disable iff (!rst_n)
      chroma_valid |-> in_flight > 0 || ring_issue)
  else $error("filtered beat pushed that was never issued");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> stored > 0)
  else $error("output valid with an empty FIFO");

  a_counts_sane : assert property (@(posedge clk) disable iff (!rst_n)
      stored >= 0 && in_flight >= 0 && reserved == stored + in_flight)
  else $error("output counts: %0d reserved, %0d stored, %0d in flight", reserved, stored, in_flight);

  // ORDER AND FRAMING
  a_fifo_order : assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_valid |-> m_axis_tdata == head.data && m_axis_tuser == head.sof &&
      m_axis_tlast == head.eol)
  else $error("output beat %h %b %b, expected %h %b %b from the filter", m_axis_tdata,
              m_axis_tuser, m_axis_tlast, head.data, head.sof, head.eol);

  a_frame_done : assert property (@(posedge clk) disable iff (!rst_n)
      frames_done <= frames_popped && frames_done + 1 >= frames_popped)
  else $error("%0d frames done for %0d frame ends sent", frames_done, frames_popped);

  // COVERS
  c_credit_exhausted : cover property (@(posedge clk) rst_n && !out_credit);
  c_fifo_full : cover property (@(posedge clk) rst_n && stored == DM_OUT_DEPTH);
  c_push_and_pop : cover property (@(posedge clk) rst_n && chroma_valid && pop);
  c_frame_done : cover property (@(posedge clk) rst_n && out_frame_done);

endmodule
