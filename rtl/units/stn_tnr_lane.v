// Temporal blend of one pixel lane: noise sigma, motion index, alpha and the blend.
module stn_tnr_lane (
    clk,
    spatial_pix,
    ref_pix,
    noise_knots,
    motion_shift,
    motion_knots,
    alpha_zero,
    blend_pix,
    fallback
);

    `include "stn_consts.vh"

    // STAGES (cycles after the lane input)
    localparam SIGMA_AT = LUT_LAT;  // raw sigma out of the noise table
    localparam RECIP_AT = SIGMA_AT + 1;  // clamped sigma into the reciprocal
    localparam RATIO_AT = RECIP_AT + RECIP_LAT;
    localparam INDEX_AT = RATIO_AT + RATIO_LAT;  // ratio out, motion shift applied
    localparam ALPHA_AT = INDEX_AT + 1;  // motion index into the alpha table
    localparam BLEND_AT = ALPHA_AT + LUT_LAT;  // alpha out, product formed
    localparam LUT_IDX_W = 12;
    localparam ALPHA_W = MOTION_WW + 4;  // four fraction bits below the table's LSB
    localparam DIFF_W = PIX_W + 1;
    localparam PROD_W = DIFF_W + ALPHA_W + 1;
    localparam ROUND_HALF = 2048;
    localparam [PIX_W-1:0] SIGMA_FLOOR = SIGMA_MIN;

    // PORTS
    input wire clk;
    input wire [PIX_W-1:0] spatial_pix;
    input wire [PIX_W-1:0] ref_pix;
    input wire [NOISE_N*NOISE_WW-1:0] noise_knots;  // at the lane input
    input wire [SHIFT_W-1:0] motion_shift;  // at INDEX_AT
    input wire [MOTION_N*MOTION_WW-1:0] motion_knots;  // at ALPHA_AT
    input wire alpha_zero;  // at BLEND_AT
    output reg [PIX_W-1:0] blend_pix;  // two cycles after BLEND_AT
    output reg fallback;

    // OPERAND DELAY
    reg [PIX_W-1:0] spatial_d[1:BLEND_AT+1];
    reg [PIX_W-1:0] ref_d[1:BLEND_AT];
    reg [PIX_W-1:0] diff_d[1:RATIO_AT];
    integer stage;

    wire [PIX_W-1:0] abs_diff = (ref_pix > spatial_pix) ? ref_pix - spatial_pix : spatial_pix - ref_pix;

    always @(posedge clk) begin
        spatial_d[1] <= spatial_pix;
        ref_d[1]     <= ref_pix;
        diff_d[1]    <= abs_diff;
        for (stage = 2; stage <= BLEND_AT + 1; stage = stage + 1) begin
            spatial_d[stage] <= spatial_d[stage-1];
        end
        for (stage = 2; stage <= BLEND_AT; stage = stage + 1) begin
            ref_d[stage] <= ref_d[stage-1];
        end
        for (stage = 2; stage <= RATIO_AT; stage = stage + 1) begin
            diff_d[stage] <= diff_d[stage-1];
        end
    end

    // SIGMA
    wire [NOISE_WW-1:0] sigma_raw;
    reg  [NOISE_WW-1:0] sigma_q;

    stn_lut_interp #(
        .ENTRY_W    (NOISE_WW),
        .OUT_W      (NOISE_WW),
        .ROUND_SHIFT(8)
    ) u_sigma (
        .clk     (clk),
        .table_in(noise_knots),
        .index   (spatial_pix),
        .value   (sigma_raw)
    );

    always @(posedge clk) begin
        sigma_q <= (sigma_raw < SIGMA_FLOOR) ? SIGMA_FLOOR : sigma_raw;
    end

    // RATIO
    wire [RCP_OUT_W-1:0] sigma_rcp;
    wire [MSB_W-1:0] sigma_msb;
    wire [RATIO_W-1:0] ratio;

    stn_recip #(
        .IN_W(NOISE_WW)
    ) u_recip (
        .clk(clk),
        .x  (sigma_q),
        .rcp(sigma_rcp),
        .msb(sigma_msb)
    );

    stn_ratio u_ratio (
        .clk(clk),
        .d  (diff_d[RATIO_AT]),
        .rcp(sigma_rcp),
        .msb(sigma_msb),
        .v  (ratio)
    );

    // MOTION INDEX
    wire [RATIO_W-1:0] motion_index = ratio >> motion_shift;
    reg [LUT_IDX_W-1:0] index_q;
    reg fallback_a;  // at ALPHA_AT
    reg fallback_b;
    reg fallback_c;  // at BLEND_AT

    always @(posedge clk) begin
        index_q    <= motion_index[LUT_IDX_W-1:0];
        fallback_a <= (motion_index[RATIO_W-1:LUT_IDX_W] != {(RATIO_W - LUT_IDX_W) {1'b0}});
        fallback_b <= fallback_a;
        fallback_c <= fallback_b;
    end

    // ALPHA
    wire [ALPHA_W-1:0] alpha_raw;

    stn_lut_interp #(
        .ENTRY_W    (MOTION_WW),
        .OUT_W      (ALPHA_W),
        .ROUND_SHIFT(4)
    ) u_alpha (
        .clk     (clk),
        .table_in({{MOTION_WW{1'b0}}, motion_knots}),
        .index   (index_q),
        .value   (alpha_raw)
    );

    // BLEND
    wire [ALPHA_W-1:0] alpha = (alpha_zero || fallback_c) ? {ALPHA_W{1'b0}} : alpha_raw;
    wire signed [DIFF_W-1:0] step = $signed({1'b0, ref_d[BLEND_AT]}) - $signed({1'b0, spatial_d[BLEND_AT]});
    reg signed [PROD_W-1:0] product_q;
    reg fallback_d;

    always @(posedge clk) begin
        product_q  <= $signed({1'b0, alpha}) * step;
        fallback_d <= fallback_c && !alpha_zero;
    end

    // The result lies between the spatial and the reference pixel because
    // alpha is below 4096, so no clamp is needed and the upper bits are dropped.
    wire signed [PROD_W-1:0] rounded = (product_q + ROUND_HALF) >>> 12;
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [PROD_W-1:0] blended = $signed({{(PROD_W - PIX_W) {1'b0}}, spatial_d[BLEND_AT+1]}) + rounded;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        blend_pix <= blended[PIX_W-1:0];
        fallback  <= fallback_d;
    end

endmodule
