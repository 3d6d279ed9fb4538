// Lookup table of KNOTS knots with linear interpolation between knots.
module stn_lut_interp #(
    parameter ENTRY_W     = 12,
    parameter OUT_W       = 12,
    parameter ROUND_SHIFT = 8,
    parameter KNOTS       = 17,
    parameter INDEX_W     = 12,
    parameter FRAC_W      = 8,
    parameter SIGNED      = 0,   // knots and value in two's complement
    parameter EXTEND      = 0    // past the last knot, go on with the last segment's slope
) (
    input  wire                     clk,
    input  wire [KNOTS*ENTRY_W-1:0] table_in,
    input  wire [      INDEX_W-1:0] index,
    output reg  [        OUT_W-1:0] value
);

    localparam SEGMENTS = KNOTS - 1;
    localparam KNOT_W = INDEX_W - FRAC_W;  // knot field of the index
    localparam STEP_W = ENTRY_W + 1;  // signed knot difference
    localparam OFFSET_W = (EXTEND != 0) ? INDEX_W : FRAC_W;  // position within the segment
    localparam SUM_W = ENTRY_W + OFFSET_W + 2 + ((EXTEND != 0) ? 1 : 0);
    localparam [SUM_W-1:0] ROUND = {{(SUM_W - 1) {1'b0}}, 1'b1} << (ROUND_SHIFT - 1);

    // KNOT SELECT
    wire [  KNOT_W-1:0] knot_field = index[INDEX_W-1:FRAC_W];
    wire [  KNOT_W-1:0] knot;
    wire [OFFSET_W-1:0] offset;

    generate
        if (EXTEND != 0) begin : g_extend
            // The last segment's base is at index (KNOTS - 2) << FRAC_W, so the offset from
            // it grows past one segment.
            localparam LAST = SEGMENTS - 1;
            localparam BASE = LAST << FRAC_W;
            localparam [KNOT_W-1:0] LAST_KNOT = LAST[KNOT_W-1:0];
            localparam [INDEX_W-1:0] LAST_BASE = BASE[INDEX_W-1:0];

            wire beyond = (knot_field > LAST_KNOT);

            assign knot   = beyond ? LAST_KNOT : knot_field;
            assign offset = beyond ? index - LAST_BASE : {{(INDEX_W - FRAC_W) {1'b0}}, index[FRAC_W-1:0]};
        end else begin : g_plain
            assign knot   = knot_field;
            assign offset = index[FRAC_W-1:0];
        end
    endgenerate

    wire [SEGMENTS*ENTRY_W-1:0] upper = table_in[KNOTS*ENTRY_W-1:ENTRY_W];  // knots 1 to KNOTS - 1
    wire [         ENTRY_W-1:0] base_lo = table_in[knot*ENTRY_W+:ENTRY_W];
    wire [         ENTRY_W-1:0] base_hi = upper[knot*ENTRY_W+:ENTRY_W];
    wire                        sign_lo = (SIGNED != 0) && base_lo[ENTRY_W-1];
    wire                        sign_hi = (SIGNED != 0) && base_hi[ENTRY_W-1];

    reg  [         ENTRY_W-1:0] base_s1;
    reg  [          STEP_W-1:0] step_s1;
    reg  [        OFFSET_W-1:0] offset_s1;

    always @(posedge clk) begin
        base_s1   <= base_lo;
        step_s1   <= {sign_hi, base_hi} - {sign_lo, base_lo};
        offset_s1 <= offset;
    end

    // INTERPOLATE
    wire                    sign_s1 = (SIGNED != 0) && base_s1[ENTRY_W-1];
    wire signed [SUM_W-1:0] scaled_base = $signed({{(SUM_W - ENTRY_W - FRAC_W) {sign_s1}}, base_s1, {FRAC_W{1'b0}}});
    wire signed [SUM_W-1:0] slope = $signed(step_s1) * $signed({1'b0, offset_s1});
    wire        [SUM_W-1:0] sum = scaled_base + slope + ROUND;
    // Bits above OUT_W stay a copy of the sign, or zero, because the result lies between
    // two knots, or on the caller's range for an extended segment.
    /* verilator lint_off UNUSEDSIGNAL */
    wire        [SUM_W-1:0] shifted = sum >> ROUND_SHIFT;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        value <= shifted[OUT_W-1:0];
    end

endmodule
