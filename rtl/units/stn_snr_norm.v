// Normalization of one spatial filter lane, ST / SW in 12.4 truncated and clamped, with the bypass.
module stn_snr_norm (
    clk,
    sum_s17,
    sum_top_s18,
    sum_bottom_s18,
    center_s12,
    enable_s24,
    pixel_s25
);

    `include "stn_consts.vh"

    // WIDTHS
    localparam TREE_LEVELS = $clog2(SPATIAL_N);
    localparam WEIGHT_W = SPATIAL_WW + 12;
    localparam PRODUCT_W = WEIGHT_W + PIX_W;
    localparam WEIGHT_SPLIT = 10;
    localparam PIECE_TOP_W = WEIGHT_W - WEIGHT_SPLIT + PIX_W;
    localparam PIECE_BOTTOM_W = WEIGHT_SPLIT + PIX_W;
    localparam SUM_W = WEIGHT_W + TREE_LEVELS;
    localparam TOP_SUM_W = PIECE_TOP_W + TREE_LEVELS;
    localparam BOTTOM_SUM_W = PIECE_BOTTOM_W + TREE_LEVELS;
    localparam SUM_WT_W = PRODUCT_W + TREE_LEVELS;
    localparam SPLIT_W = RCP_OUT_W;
    localparam HIGH_W = SUM_WT_W - SPLIT_W;
    localparam PART_HI_W = HIGH_W + RCP_OUT_W;
    localparam PART_LO_W = SPLIT_W + RCP_OUT_W;
    localparam QUARTER_W = SPLIT_W / 2;  // ST in pieces of 1, 9, 9, 9 and 9 bits
    localparam HI_EXTRA_W = HIGH_W - 2 * QUARTER_W;
    localparam LO_TOP_W = SPLIT_W - QUARTER_W;
    localparam CROSS_EXTRA_W = HI_EXTRA_W + RCP_OUT_W;
    localparam CROSS_HI_W = QUARTER_W + RCP_OUT_W;
    localparam CROSS_LO_W = LO_TOP_W + RCP_OUT_W;
    localparam CROSS_BOTTOM_W = QUARTER_W + RCP_OUT_W;
    localparam NORM_SHIFT = 13;
    localparam QUOT_W = SUM_WT_W + RCP_OUT_W - NORM_SHIFT;

    localparam [FILTERED_W-1:0] FILTERED_MAX = {{PIX_W{1'b1}}, {FILTERED_FRAC{1'b0}}};

    // STAGES (clocks after the filter input)
    localparam S_SIGMA = 1 + LUT_LAT;
    localparam S_COPY = S_SIGMA + RECIP_LAT + 1;
    localparam S_RANGE = S_COPY + RATIO_LAT + LUT_LAT;
    localparam S_WEIGHT = S_RANGE + 1;
    localparam S_PIECE_SUM = S_WEIGHT + 1 + TREE_LEVELS;
    localparam S_SUM = S_WEIGHT + TREE_LEVELS;
    localparam S_SUM_WT = S_PIECE_SUM + 1;
    localparam S_NORM = S_SUM + RECIP_LAT;
    localparam S_CROSS = S_NORM + 1;
    localparam S_PARTIAL = S_CROSS + 1;
    localparam S_FULL = S_PARTIAL + 1;
    localparam S_SHIFT = S_FULL + 1;

    // PORTS
    input wire clk;
    input wire [SUM_W-1:0] sum_s17;  // SW
    input wire [TOP_SUM_W-1:0] sum_top_s18;
    input wire [BOTTOM_SUM_W-1:0] sum_bottom_s18;
    input wire [PIX_W-1:0] center_s12;
    input wire enable_s24;
    output reg [FILTERED_W-1:0] pixel_s25;  // 12.4

    // ST, THE SUM OF W * T
    reg [SUM_WT_W-1:0] sum_wt_s19;

    always @(posedge clk) begin
        sum_wt_s19 <= {sum_top_s18, {WEIGHT_SPLIT{1'b0}}} + {{(SUM_WT_W - BOTTOM_SUM_W) {1'b0}}, sum_bottom_s18};
    end

    // SW RECIPROCAL
    wire [RCP_OUT_W-1:0] norm_rcp_s20;
    wire [MSB_W-1:0] norm_msb_s20;
    wire [SUM_WT_W-1:0] sum_wt_s20;

    stn_recip #(
        .IN_W(SUM_W)
    ) u_norm_recip (
        .clk(clk),
        .x  (sum_s17),
        .rcp(norm_rcp_s20),
        .msb(norm_msb_s20)
    );

    stn_snr_delay #(
        .WIDTH(SUM_WT_W),
        .DEPTH(S_NORM - S_SUM_WT)
    ) u_sum_wt_delay (
        .clk     (clk),
        .data_in (sum_wt_s19),
        .data_out(sum_wt_s20)
    );

    // ST * RCP
    // Five pieces of ST times the whole reciprocal, then the two halves. The top
    // bit of ST is a piece of its own, so no piece has more than 9 bits.
    wire [HI_EXTRA_W-1:0] st_hi_extra_s20 = sum_wt_s20[SUM_WT_W-1:SPLIT_W+2*QUARTER_W];
    wire [QUARTER_W-1:0] st_hi_top_s20 = sum_wt_s20[SPLIT_W+QUARTER_W+:QUARTER_W];
    wire [QUARTER_W-1:0] st_hi_bottom_s20 = sum_wt_s20[SPLIT_W+:QUARTER_W];
    wire [LO_TOP_W-1:0] st_lo_top_s20 = sum_wt_s20[SPLIT_W-1:QUARTER_W];
    wire [QUARTER_W-1:0] st_lo_bottom_s20 = sum_wt_s20[QUARTER_W-1:0];
    reg [CROSS_EXTRA_W-1:0] hi_extra_s21;
    reg [CROSS_HI_W-1:0] hi_top_s21;
    reg [CROSS_BOTTOM_W-1:0] hi_bottom_s21;
    reg [CROSS_LO_W-1:0] lo_top_s21;
    reg [CROSS_BOTTOM_W-1:0] lo_bottom_s21;
    reg [MSB_W-1:0] msb_s21;

    always @(posedge clk) begin
        hi_extra_s21  <= st_hi_extra_s20 * norm_rcp_s20;
        hi_top_s21    <= st_hi_top_s20 * norm_rcp_s20;
        hi_bottom_s21 <= st_hi_bottom_s20 * norm_rcp_s20;
        lo_top_s21    <= st_lo_top_s20 * norm_rcp_s20;
        lo_bottom_s21 <= st_lo_bottom_s20 * norm_rcp_s20;
        msb_s21       <= norm_msb_s20;
    end

    reg [PART_HI_W-1:0] part_hi_s22;
    reg [PART_LO_W-1:0] part_lo_s22;
    reg [MSB_W-1:0] msb_s22;

    always @(posedge clk) begin
        part_hi_s22 <= {hi_extra_s21, {(2 * QUARTER_W) {1'b0}}} +
            {{(PART_HI_W - CROSS_HI_W - QUARTER_W) {1'b0}}, hi_top_s21, {QUARTER_W{1'b0}}} +
            {{(PART_HI_W - CROSS_BOTTOM_W) {1'b0}}, hi_bottom_s21};
        part_lo_s22 <= {lo_top_s21, {QUARTER_W{1'b0}}} + {{(PART_LO_W - CROSS_BOTTOM_W) {1'b0}}, lo_bottom_s21};
        msb_s22 <= msb_s21;
    end

    // TRUNCATED SHIFT
    // (ST * RCP) >> (e+13) = ((ST * RCP) >> 13) >> e, and the high half sits 18
    // bits up, so the low 13 bits of the low half are dropped before the add.
    reg [QUOT_W-1:0] full_s23;
    reg [ MSB_W-1:0] msb_s23;

    always @(posedge clk) begin
        full_s23 <= {part_hi_s22, {(SPLIT_W - NORM_SHIFT) {1'b0}}} +
            {{(QUOT_W - PART_LO_W) {1'b0}}, part_lo_s22 >> NORM_SHIFT};
        msb_s23 <= msb_s22;
    end

    wire [QUOT_W-1:0] quot_s23 = full_s23 >> msb_s23;
    reg [FILTERED_W-1:0] quot_s24;
    reg over_s24;

    always @(posedge clk) begin
        quot_s24 <= quot_s23[FILTERED_W-1:0];
        over_s24 <= |quot_s23[QUOT_W-1:FILTERED_W];
    end

    // OUTPUT SELECT
    wire zero_s17 = (sum_s17 == {SUM_W{1'b0}});
    wire zero_s24;
    wire [PIX_W-1:0] center_s24;

    stn_snr_delay #(
        .WIDTH(1),
        .DEPTH(S_SHIFT - S_SUM)
    ) u_zero_delay (
        .clk     (clk),
        .data_in (zero_s17),
        .data_out(zero_s24)
    );

    stn_snr_delay #(
        .WIDTH(PIX_W),
        .DEPTH(S_SHIFT - S_WEIGHT)
    ) u_center_delay (
        .clk     (clk),
        .data_in (center_s12),
        .data_out(center_s24)
    );

    always @(posedge clk) begin
        if (!enable_s24 || zero_s24) begin
            pixel_s25 <= {center_s24, {FILTERED_FRAC{1'b0}}};
        end else if (over_s24 || (quot_s24 > FILTERED_MAX)) begin
            pixel_s25 <= FILTERED_MAX;
        end else begin
            pixel_s25 <= quot_s24;
        end
    end

endmodule
