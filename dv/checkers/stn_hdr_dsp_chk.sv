// Invariants of the HDR motion and merge units: rows in order, bounded occupancy, clean framing.
module stn_hdr_dsp_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_INFLIGHT     = 22,  // beats between the input and the output
    parameter CHECK_HOLD       = 1
) (
    clk,
    rst_n,
    in_valid,
    in_sol,
    in_eol,
    out_valid,
    out_sof,
    out_eol,
    out_eof,
    out_wm,
    stat_valid,
    hold_valid,
    hold_eol,
    copy_first_valid,
    copy_first_eol,
    copy_last_valid,
    copy_last_eol
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam WEIGHT_W = 11;
    localparam [WEIGHT_W-1:0] WEIGHT_ONE = 11'd1024;
    localparam COUNT_W = 8;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire in_sol;
    input wire in_eol;
    input wire out_valid;
    input wire out_sof;
    input wire out_eol;
    input wire out_eof;
    input wire [PIXELS_PER_CLOCK*WEIGHT_W-1:0] out_wm;
    input wire stat_valid;
    input wire hold_valid;
    input wire hold_eol;
    input wire copy_first_valid;
    input wire copy_first_eol;
    input wire copy_last_valid;
    input wire copy_last_eol;

    // ROW AND OCCUPANCY TRACKING
    reg in_row;
    reg [COUNT_W-1:0] inflight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_row   <= 1'b0;
            inflight <= {COUNT_W{1'b0}};
        end else begin
            if (in_valid) in_row <= !in_eol;
            inflight <= inflight + COUNT_W'(in_valid) - COUNT_W'(out_valid);
        end
    end

    // INPUT ROWS
    // Rows may pause between beats but never interleave.
    a_row_start :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_sol == !in_row))
    else $error("beat with sol %b while a row is %s", in_sol, in_row ? "open" : "closed");

    // OCCUPANCY
    a_out_after_in :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (inflight != 0 || in_valid))
    else $error("output beat with no beat in flight");

    a_inflight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(inflight) <= MAX_INFLIGHT)
    else $error("%0d beats in flight", inflight);

    // OUTPUT FRAMING AND WEIGHTS
    a_framing_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> !(out_sof || out_eol || out_eof))
    else $error("framing without a valid beat");

    a_stat_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) stat_valid == out_valid)
    else $error("statistics valid %b with output valid %b", stat_valid, out_valid);

    genvar px;

    generate
        for (px = 0; px < PIXELS_PER_CLOCK; px = px + 1) begin : g_weight
            a_wm_range :
            assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_wm[px*WEIGHT_W+:WEIGHT_W] <= WEIGHT_ONE)
            else $error("wm of pixel %0d above one", px);

            if (px % 2 == 1) begin : g_quad
                a_wm_quad :
                assert property (@(posedge clk) disable iff (!rst_n)
                    out_valid |-> out_wm[px*WEIGHT_W+:WEIGHT_W] == out_wm[(px-1)*WEIGHT_W+:WEIGHT_W])
                else $error("pixels %0d and %0d of a quad differ in wm", px - 1, px);
            end
        end

        // HOLD SLOT COPIES
        if (CHECK_HOLD) begin : g_hold
            a_hold_copies :
            assert property (@(posedge clk) disable iff (!rst_n)
                {copy_first_valid, copy_first_eol} == {hold_valid, hold_eol} &&
                {copy_last_valid, copy_last_eol} == {hold_valid, hold_eol})
            else $error("a lane copy of the hold slot control differs");
        end
    endgenerate

endmodule

bind stn_hdr_motion stn_hdr_dsp_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_INFLIGHT    (HDR_MOTION_LAT + 1),
    .CHECK_HOLD      (1)
) u_dsp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (ring_valid),
    .in_sol          (ring_sol),
    .in_eol          (ring_eol),
    .out_valid       (motion_valid),
    .out_sof         (motion_sof),
    .out_eol         (motion_eol),
    .out_eof         (motion_eof),
    .out_wm          (motion_wm),
    .stat_valid      (motion_valid),
    .hold_valid      (u_box.hold_valid),
    .hold_eol        (u_box.hold_eol),
    .copy_first_valid(u_box.g_lane[0].hold_valid_copy),
    .copy_first_eol  (u_box.g_lane[0].hold_eol_copy),
    .copy_last_valid (u_box.g_lane[PIXELS_PER_CLOCK-1].hold_valid_copy),
    .copy_last_eol   (u_box.g_lane[PIXELS_PER_CLOCK-1].hold_eol_copy)
);

bind stn_hdr_merge stn_hdr_dsp_chk #(
    .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
    .MAX_INFLIGHT    (HDR_MERGE_LAT),
    .CHECK_HOLD      (0)
) u_dsp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (motion_valid),
    .in_sol          (1'b1),
    .in_eol          (1'b1),
    .out_valid       (merge_valid),
    .out_sof         (merge_sof),
    .out_eol         (merge_eol),
    .out_eof         (merge_eof),
    .out_wm          ({PIXELS_PER_CLOCK{11'd0}}),
    .stat_valid      (merge_stat_valid),
    .hold_valid      (1'b0),
    .hold_eol        (1'b0),
    .copy_first_valid(1'b0),
    .copy_first_eol  (1'b0),
    .copy_last_valid (1'b0),
    .copy_last_eol   (1'b0)
);
