// Invariants of the demosaic green and red-blue units: gapless rows in, fixed latency out.
module stn_dm_color_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter LATENCY          = 7
) (
    clk,
    rst_n,
    in_valid,
    in_ctx,
    in_sof,
    in_sol,
    in_eol,
    in_eof,
    in_flag,
    out_valid,
    out_ctx,
    out_sof,
    out_eol,
    out_eof,
    out_flag,
    stat_valid,
    stat_h,
    stat_v
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam SIDE_W = 5;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire in_ctx;
    input wire in_sof;
    input wire in_sol;
    input wire in_eol;
    input wire in_eof;
    input wire in_flag;
    input wire out_valid;
    input wire out_ctx;
    input wire out_sof;
    input wire out_eol;
    input wire out_eof;
    input wire out_flag;
    input wire stat_valid;
    input wire [PIXELS_PER_CLOCK-1:0] stat_h;
    input wire [PIXELS_PER_CLOCK-1:0] stat_v;

    // ROW TRACKING
    reg in_row;
    reg [7:0] since_reset;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_row      <= 1'b0;
            since_reset <= 8'd0;
        end else begin
            if (in_valid) in_row <= !in_eol;
            if (since_reset != 8'hFF) since_reset <= since_reset + 8'd1;
        end
    end

    wire settled = int'(since_reset) > LATENCY;  // $past reaches back past the reset
    wire [SIDE_W-1:0] in_side = {in_ctx, in_sof, in_eol, in_eof, in_flag};
    wire [SIDE_W-1:0] out_side = {out_ctx, out_sof, out_eol, out_eof, out_flag};

    // INPUT ROWS
    // The units build their windows from the neighbouring beats, so a row must
    // arrive with no gap and rows must not interleave.
    a_row_gapless :
    assert property (@(posedge clk) disable iff (!rst_n) in_row |-> in_valid)
    else $error("gap in the input row");

    a_row_start :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_sol == !in_row))
    else $error("beat with ring_sol %b while a row is %s", in_sol, in_row ? "open" : "closed");

    // LATENCY
    a_out_follows :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
    else $error("no output %0d clocks after the input beat", LATENCY);

    a_out_caused :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) out_valid |-> $past(in_valid, LATENCY))
    else $error("output beat with no input beat %0d clocks before", LATENCY);

    a_side_delay :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) out_valid |-> (out_side == $past(
        in_side, LATENCY
    )))
    else $error("framing {ctx sof eol eof flag} %b out, %b in", out_side, $past(in_side, LATENCY));

    a_framing_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> !(out_sof || out_eol || out_eof || out_flag))
    else $error("framing bits high without an output beat");

    // DECISIONS
    a_stat_valid :
    assert property (@(posedge clk) disable iff (!rst_n) stat_valid == out_valid)
    else $error("decision valid %b with output valid %b", stat_valid, out_valid);

    a_stat_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> ((stat_h & stat_v) == '0))
    else $error("pixel took both estimates: h %b v %b", stat_h, stat_v);

endmodule
