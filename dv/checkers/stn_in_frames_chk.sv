// Input frames of a block followed from its ports, and the shape of the output frame each must give.
module stn_in_frames_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter BUFFER_BEATS     = 16,  // the ingress's input buffer
    parameter MIN_WIDTH        = 16,
    parameter MIN_HEIGHT       = 8,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        live,
    input  logic        in_beat,
    input  logic        in_user,
    input  logic        in_last,
    input  logic        out_beat,
    input  logic        out_user,
    input  logic        out_last,
    input  logic        ing_sof_req,
    input  logic [31:0] geometry,
    output logic        copy_now,
    output int          buffered_beats,
    output int          frames_ended,      // input frames whose last row is in, or cut by a frame start
    output int          frames_sent,
    output logic        walked_drop,       // covers of the last cycle's placed beats
    output logic        walked_discard,
    output logic        walked_drop_end,
    output logic        out_open,
    output int          out_rows,
    output int          out_col,
    output int          out_row_beats,
    output int          out_height
);

  localparam int P = PIXELS_PER_CLOCK;

  typedef struct {
    int row_beats;
    int rows;
  } frame_t;

  // The ingress is followed from the ports: which accepted beats open a frame, which frames are
  // dropped for their geometry, and where every row ends. Accepted beats wait in a copy of the
  // input buffer until the frame they belong to is known. A frame takes GEOMETRY as the block
  // snapshots it, which is the shadow register copy in the first cycle of the ingress's
  // frame-start request (ing_sof_req), so a write that completes before that cycle is in and a
  // later one is not. Every legal input frame must then give one output frame of exactly that
  // shape, and the queue of those shapes is walked by the output beats.
  typedef struct packed {
    bit user;
    bit last;
  } beat_t;

  logic        request_q;
  beat_t       buffered[$];  // accepted beats not yet placed in a frame
  logic [31:0] snapshots[$];  // copies taken for frame starts not yet placed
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
  int          snapshots_left;
  logic        head_valid;  // head of the expected frames
  int          head_row_beats;

  assign copy_now = ing_sof_req && !request_q;

  function automatic bit legal(logic [31:0] value);
    int width = int'(value[13:0]);
    int height = int'(value[28:16]);
    return width % 4 == 0 && width >= MIN_WIDTH && width <= MAX_WIDTH && height % 2 == 0 &&
        height >= MIN_HEIGHT && height <= MAX_HEIGHT;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic [31:0] frame_geometry;
    bit          opens;
    int          rows;
    int          beats;
    int          row_beats;
    int          height;
    int          col;
    bit          frame;
    bit          drop;
    bit          discard;
    int          taken;
    int          dropped;
    int          ended;
    beat_t       head;
    frame_t      entry;
    if (!rst_n || !live) begin
      request_q       <= 1'b0;
      in_frame        <= 1'b0;
      dropping        <= 1'b0;
      discarding      <= 1'b0;
      in_rows         <= 0;
      in_beats        <= 0;
      out_open        <= 1'b0;
      buffered.delete();
      snapshots.delete();
      expected.delete();
      snapshots_left  <= 0;
      buffered_beats  <= 0;
      walked_drop     <= 1'b0;
      walked_discard  <= 1'b0;
      walked_drop_end <= 1'b0;
      head_valid      <= 1'b0;
      frames_ended    <= 0;
      frames_sent     <= 0;
      if (!rst_n) begin
        in_row_beats   <= 0;
        in_height      <= 0;
        out_rows       <= 0;
        out_col        <= 0;
        out_row_beats  <= 0;
        out_height     <= 0;
        head_row_beats <= 0;
      end
    end else begin
      // snapshot and accepted beat
      request_q <= ing_sof_req;
      if (copy_now) snapshots.push_back(geometry);
      if (in_beat) buffered.push_back('{in_user, in_last});

      // Beats are placed in order, and a beat that opens a frame waits for its snapshot
      frame = in_frame;
      drop = dropping;
      discard = discarding;
      rows = in_rows;
      beats = in_beats;
      row_beats = in_row_beats;
      height = in_height;
      taken = frames_taken;
      dropped = frames_dropped;
      ended = frames_ended;
      walked_drop <= 1'b0;
      walked_discard <= 1'b0;
      walked_drop_end <= 1'b0;
      while (buffered.size() > 0) begin
        head = buffered[0];
        opens = head.user || (!frame && !drop && !discard);
        if (opens && snapshots.size() == 0) break;
        void'(buffered.pop_front());
        if (drop) walked_drop <= 1'b1;
        if (drop && head.user) walked_drop_end <= 1'b1;
        if (discard && !opens) walked_discard <= 1'b1;
        if (opens && head.user && frame) ended++;
        if (opens) begin
          frame_geometry = snapshots.pop_front();
          drop = !legal(frame_geometry);
          discard = 1'b0;
          frame = !drop;
          rows = 0;
          beats = 0;
          if (drop) begin
            dropped++;
          end else begin
            entry.row_beats = int'(frame_geometry[13:0]) / P;
            entry.rows = int'(frame_geometry[28:16]);
            expected.push_back(entry);
            taken++;
            row_beats = entry.row_beats;
            height = entry.rows;
          end
        end
        if (discard && !opens) begin
          if (head.last) discard = 1'b0;
        end else if (frame) begin
          // a row ends at tlast or at W, and a row cut at W discards the rest up to tlast
          beats++;
          if (head.last || beats == row_beats) begin
            if (!head.last) discard = 1'b1;
            beats = 0;
            rows++;
            if (rows == height) begin
              frame = 1'b0;
              ended++;
            end
          end
        end
      end
      in_frame       <= frame;
      dropping       <= drop;
      discarding     <= discard;
      in_rows        <= rows;
      in_beats       <= beats;
      in_row_beats   <= row_beats;
      in_height      <= height;
      frames_taken   <= taken;
      frames_dropped <= dropped;
      frames_ended   <= ended;
      buffered_beats <= buffered.size();
      snapshots_left <= snapshots.size();

      // output beat
      if (out_beat) begin
        rows = out_rows;
        col = out_col;
        row_beats = out_row_beats;
        height = out_height;
        if (!out_open && expected.size() > 0) begin
          row_beats = expected[0].row_beats;
          height = expected[0].rows;
          void'(expected.pop_front());
          rows = 0;
          col = 0;
        end
        col++;
        if (col == row_beats) begin
          col = 0;
          rows++;
        end
        if (rows == height) frames_sent <= frames_sent + 1;
        out_open      <= rows < height;
        out_rows      <= rows;
        out_col       <= col;
        out_row_beats <= row_beats;
        out_height    <= height;
      end

      head_valid <= expected.size() > 0;
      if (expected.size() > 0) head_row_beats <= expected[0].row_beats;
    end
  end

  // A snapshot the checker could not place, or a frame start the block never requested, puts
  // the two out of step, so both are caught here rather than as a wrong row length later
  a_snapshot_placed : assert property (@(posedge clk) disable iff (!live)
      copy_now |-> snapshots_left == 0)
  else $error("frame-start request with %0d earlier snapshots still unplaced", snapshots_left);

  a_start_requested : assert property (@(posedge clk) disable iff (!live)
      buffered_beats <= BUFFER_BEATS)
  else $error("%0d accepted beats wait behind a frame start that was never requested",
              buffered_beats);

  wire out_starts = !out_open;
  wire out_known = !out_starts || head_valid;
  wire [31:0] out_width_beats = out_starts ? head_row_beats : out_row_beats;
  wire [31:0] out_col_now = out_starts ? 0 : out_col;

  a_out_has_input : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_starts |-> head_valid)
  else $error("output frame without a legal input frame");

  a_out_sof : assert property (@(posedge clk) disable iff (!live)
      out_beat |-> out_user == !out_open)
  else $error("m_axis_tuser %b, expected %b (row %0d, beat %0d of the frame)", out_user,
              !out_open, out_rows, out_col);

  a_out_eol : assert property (@(posedge clk) disable iff (!live)
      out_beat && out_known |-> out_last == (out_col_now + 1 == out_width_beats))
  else $error("m_axis_tlast %b at beat %0d of a row of %0d beats", out_last, out_col_now,
              out_width_beats);

  initial begin
    frames_taken = 0;
    frames_dropped = 0;
  end

endmodule
