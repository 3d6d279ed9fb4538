// Difference over sigma: the product with the reciprocal in two halves, then a rounded shift.
module stn_ratio #(
    parameter DIFF_W    = 12,
    parameter PRE_SHIFT = 0,  // d in units of 2^-PRE_SHIFT
    parameter RATIO_W   = DIFF_W + 11 - PRE_SHIFT
) (
    input  wire               clk,
    input  wire [ DIFF_W-1:0] d,
    input  wire [       17:0] rcp,
    input  wire [        4:0] msb,
    output reg  [RATIO_W-1:0] v
);

    localparam RCP_W = 18;
    localparam MSB_W = 5;
    localparam SPLIT = RCP_W / 2;  // d * r as d * r[17:9] and d * r[8:0]
    localparam HIGH_W = DIFF_W + RCP_W - SPLIT;
    localparam LOW_W = DIFF_W + SPLIT;
    localparam MSB_MIN = 4;  // sigma is at least 16
    localparam DROP = MSB_MIN + 2 + PRE_SHIFT;  // bits below the least rounding bit
    localparam KEEP_W = LOW_W - DROP;
    localparam SUM_W = HIGH_W + SPLIT - DROP;
    localparam SCALE_W = 3;  // msb - 4, 0 to 7
    localparam ROUND_W = 1 << SCALE_W;

    localparam [MSB_W-1:0] SCALE_BASE = MSB_MIN;
    localparam [ROUND_W-1:0] ROUND_ONE = 1;

    // HALF PRODUCTS
    // The low DROP bits of d * r[8:0] lie below the least rounding bit
    // 2^(msb+2+PRE_SHIFT), so they are dropped before the sum.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  LOW_W-1:0] low = d * rcp[SPLIT-1:0];
    wire [  MSB_W-1:0] scale = msb - SCALE_BASE;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [ HIGH_W-1:0] high_s1;
    reg  [ KEEP_W-1:0] low_s1;
    reg  [SCALE_W-1:0] scale_s1;
    reg  [ROUND_W-1:0] round_s1;

    always @(posedge clk) begin
        high_s1  <= d * rcp[RCP_W-1:SPLIT];
        low_s1   <= low[LOW_W-1:DROP];
        scale_s1 <= scale[SCALE_W-1:0];
        round_s1 <= ROUND_ONE << scale[SCALE_W-1:0];
    end

    // ROUND AND SHIFT
    // (d * r + 2^(msb+2+k)) >> (msb+3+k) = (floor(d * r / 2^(6+k)) + 2^s) >> (s+1),
    // s = msb - 4, k = PRE_SHIFT
    wire [SUM_W-1:0] sum = {high_s1, {(SPLIT - DROP) {1'b0}}} + {{(SUM_W - KEEP_W) {1'b0}}, low_s1} +
        {{(SUM_W - ROUND_W) {1'b0}}, round_s1};
    // The ratio is below 2^RATIO_W because msb is at least 4.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SUM_W-1:0] shifted = (sum >> 1) >> scale_s1;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        v <= shifted[RATIO_W-1:0];
    end

endmodule
