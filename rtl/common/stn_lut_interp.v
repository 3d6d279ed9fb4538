// Seventeen-knot lookup table with linear interpolation between knots.
module stn_lut_interp #(
    parameter ENTRY_W     = 12,
    parameter OUT_W       = 12,
    parameter ROUND_SHIFT = 8
) (
    input  wire                  clk,
    input  wire [17*ENTRY_W-1:0] table_in,
    input  wire [          11:0] index,
    output reg  [     OUT_W-1:0] value
);

    localparam FRAC_W = 8;
    localparam STEP_W = ENTRY_W + 1;  // signed knot difference
    localparam SUM_W = ENTRY_W + FRAC_W + 2;
    localparam [SUM_W-1:0] ROUND = {{(SUM_W - 1) {1'b0}}, 1'b1} << (ROUND_SHIFT - 1);

    // KNOT SELECT
    wire [           3:0] knot = index[11:8];
    wire [16*ENTRY_W-1:0] upper = table_in[17*ENTRY_W-1:ENTRY_W];  // knots 1 to 16
    wire [   ENTRY_W-1:0] base_lo = table_in[knot*ENTRY_W+:ENTRY_W];
    wire [   ENTRY_W-1:0] base_hi = upper[knot*ENTRY_W+:ENTRY_W];

    reg  [   ENTRY_W-1:0] base_s1;
    reg  [    STEP_W-1:0] step_s1;
    reg  [    FRAC_W-1:0] frac_s1;

    always @(posedge clk) begin
        base_s1 <= base_lo;
        step_s1 <= {1'b0, base_hi} - {1'b0, base_lo};
        frac_s1 <= index[FRAC_W-1:0];
    end

    // INTERPOLATE
    wire signed [SUM_W-1:0] scaled_base = $signed({2'b00, base_s1, {FRAC_W{1'b0}}});
    wire signed [SUM_W-1:0] slope = $signed(step_s1) * $signed({1'b0, frac_s1});
    wire        [SUM_W-1:0] sum = scaled_base + slope + ROUND;
    // Bits above OUT_W stay zero because the result lies between two knots.
    /* verilator lint_off UNUSEDSIGNAL */
    wire        [SUM_W-1:0] shifted = sum >> ROUND_SHIFT;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        value <= shifted[OUT_W-1:0];
    end

endmodule
