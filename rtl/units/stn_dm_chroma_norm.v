// Normalized color difference of the chroma filter: sum over weight sum, rounded and limited.
module stn_dm_chroma_norm #(
    parameter SUM_W    = 40,
    parameter WEIGHT_W = 25
) (
    clk,
    sum_s18,
    weight_s18,
    rcp_s19,
    msb_s19,
    chroma_s24
);

    `include "stn_dm_consts.vh"

    // WIDTHS
    localparam OFFSET_SHIFT = DM_DIFF_W - 1;  // the differences were summed offset by 16384
    localparam SIGNED_W = SUM_W + 1;
    localparam MAG_W = WEIGHT_W + OFFSET_SHIFT;  // |SR| <= 16380 * SW
    localparam SPLIT_W = RCP_OUT_W;
    localparam HIGH_W = MAG_W - SPLIT_W;
    localparam QUARTER_W = SPLIT_W / 2;  // |SR| in pieces of at most 9 bits
    localparam HI_EXTRA_W = HIGH_W - 2 * QUARTER_W;
    localparam LO_TOP_W = SPLIT_W - QUARTER_W;
    localparam CROSS_EXTRA_W = HI_EXTRA_W + RCP_OUT_W;
    localparam CROSS_HI_W = QUARTER_W + RCP_OUT_W;
    localparam CROSS_LO_W = LO_TOP_W + RCP_OUT_W;
    localparam CROSS_BOTTOM_W = QUARTER_W + RCP_OUT_W;
    localparam PART_HI_W = HIGH_W + RCP_OUT_W;
    localparam PART_LO_W = SPLIT_W + RCP_OUT_W;
    localparam NORM_SHIFT = 18;
    localparam LOW_KEEP_W = PART_LO_W - NORM_SHIFT;
    localparam FULL_W = MAG_W + RCP_OUT_W - NORM_SHIFT;
    localparam HALF_W = PIX_W + 1;  // quotient before the final halving
    localparam OUT_W = PIX_W + 1;  // signed difference in whole DN

    localparam [PIX_W-1:0] PIX_MAX = {PIX_W{1'b1}};

    // PORTS
    input wire clk;
    input wire [SUM_W-1:0] sum_s18;
    input wire [WEIGHT_W-1:0] weight_s18;
    input wire [RCP_OUT_W-1:0] rcp_s19;
    input wire [MSB_W-1:0] msb_s19;
    output reg [OUT_W-1:0] chroma_s24;

    // MAGNITUDE AND SIGN
    // SR = sum - 16384 * SW. Both orders are subtracted at once and the sign of the
    // first picks the magnitude.
    wire [SIGNED_W-1:0] offset_s18 = {{(SIGNED_W - MAG_W) {1'b0}}, weight_s18, {OFFSET_SHIFT{1'b0}}};
    wire [SIGNED_W-1:0] up_s18 = {1'b0, sum_s18} - offset_s18;
    wire [SIGNED_W-1:0] down_s18 = offset_s18 - {1'b0, sum_s18};
    wire negative_s18 = up_s18[SIGNED_W-1];
    // |SR| fits MAG_W bits because no difference exceeds 16384 in magnitude.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SIGNED_W-1:0] mag_wide_s18 = negative_s18 ? down_s18 : up_s18;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [MAG_W-1:0] mag_s19;
    reg negative_s19;

    always @(posedge clk) begin
        mag_s19      <= mag_wide_s18[MAG_W-1:0];
        negative_s19 <= negative_s18;
    end

    // PRODUCT WITH THE RECIPROCAL
    // |SR| * RCP from five pieces of |SR|, the two halves, then
    // (|SR| * RCP + 2^(e+18)) >> (e+19).
    wire [HI_EXTRA_W-1:0] hi_extra_s19 = mag_s19[MAG_W-1:SPLIT_W+2*QUARTER_W];
    wire [QUARTER_W-1:0] hi_top_s19 = mag_s19[SPLIT_W+QUARTER_W+:QUARTER_W];
    wire [QUARTER_W-1:0] hi_bottom_s19 = mag_s19[SPLIT_W+:QUARTER_W];
    wire [LO_TOP_W-1:0] lo_top_s19 = mag_s19[SPLIT_W-1:QUARTER_W];
    wire [QUARTER_W-1:0] lo_bottom_s19 = mag_s19[QUARTER_W-1:0];
    reg [CROSS_EXTRA_W-1:0] hi_extra_s20;
    reg [CROSS_HI_W-1:0] hi_top_s20;
    reg [CROSS_BOTTOM_W-1:0] hi_bottom_s20;
    reg [CROSS_LO_W-1:0] lo_top_s20;
    reg [CROSS_BOTTOM_W-1:0] lo_bottom_s20;
    reg [MSB_W-1:0] msb_s20;
    reg negative_s20;

    always @(posedge clk) begin
        hi_extra_s20  <= hi_extra_s19 * rcp_s19;
        hi_top_s20    <= hi_top_s19 * rcp_s19;
        hi_bottom_s20 <= hi_bottom_s19 * rcp_s19;
        lo_top_s20    <= lo_top_s19 * rcp_s19;
        lo_bottom_s20 <= lo_bottom_s19 * rcp_s19;
        msb_s20       <= msb_s19;
        negative_s20  <= negative_s19;
    end

    // Bits of the low half below 2^18 never reach the result.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [PART_LO_W-1:0] part_lo_s20 = {lo_top_s20, {QUARTER_W{1'b0}}} +
        {{(PART_LO_W - CROSS_BOTTOM_W) {1'b0}}, lo_bottom_s20};
    /* verilator lint_on UNUSEDSIGNAL */
    reg [PART_HI_W-1:0] part_hi_s21;
    reg [LOW_KEEP_W-1:0] part_lo_s21;
    reg [MSB_W-1:0] msb_s21;
    reg negative_s21;

    always @(posedge clk) begin
        part_hi_s21 <= {hi_extra_s20, {(2 * QUARTER_W) {1'b0}}} +
            {{(PART_HI_W - CROSS_HI_W - QUARTER_W) {1'b0}}, hi_top_s20, {QUARTER_W{1'b0}}} +
            {{(PART_HI_W - CROSS_BOTTOM_W) {1'b0}}, hi_bottom_s20};
        part_lo_s21 <= part_lo_s20[PART_LO_W-1:NORM_SHIFT];
        msb_s21 <= msb_s20;
        negative_s21 <= negative_s20;
    end

    // floor(|SR| * RCP / 2^18). The high half starts at 2^18, so it adds unshifted.
    reg [FULL_W-1:0] full_s22;
    reg [ MSB_W-1:0] msb_s22;
    reg              negative_s22;

    always @(posedge clk) begin
        full_s22 <= part_hi_s21 + {{(FULL_W - LOW_KEEP_W) {1'b0}}, part_lo_s21};
        msb_s22 <= msb_s21;
        negative_s22 <= negative_s21;
    end

    // ROUND, LIMIT AND SIGN
    wire [FULL_W-1:0] quot_s22 = full_s22 >> msb_s22;
    reg  [HALF_W-1:0] quot_s23;
    reg               over_s23;
    reg               negative_s23;

    always @(posedge clk) begin
        quot_s23     <= quot_s22[HALF_W-1:0];
        over_s23     <= |quot_s22[FULL_W-1:HALF_W];
        negative_s23 <= negative_s22;
    end

    wire [PIX_W-1:0] rounded_s23 = quot_s23[HALF_W-1:1] + {{(PIX_W - 1) {1'b0}}, quot_s23[0]};
    wire [PIX_W-1:0] limited_s23 = (over_s23 || (&quot_s23)) ? PIX_MAX : rounded_s23;
    wire [OUT_W-1:0] magnitude_s23 = {1'b0, limited_s23};

    always @(posedge clk) begin
        chroma_s24 <= negative_s23 ? -magnitude_s23 : magnitude_s23;
    end

endmodule
