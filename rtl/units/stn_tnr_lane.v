// Temporal blend of one pixel lane: noise sigma, motion index, alpha and the blend in 1/32 DN.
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

    // WIDTHS
    localparam LUT_IDX_W = 16;  // motion index with four fraction bits
    localparam LUT_FRAC_W = 12;  // index fraction within a table segment
    localparam REF_SHIFT = FILTERED_FRAC + 1;  // distance in 1/32 DN
    localparam INDEX_PRE_SHIFT = 1;
    localparam INDEX_W = BLEND_DIFF_W + 11 - INDEX_PRE_SHIFT;
    localparam SCALE_BASE = 4;
    localparam ALPHA_FRAC = 12;
    localparam ALPHA_W = MOTION_WW + 4;  // four fraction bits below the table's LSB
    localparam CENTER_W = FILTERED_W + 1;  // Sc = 2S + 1
    localparam STEP_W = CENTER_W + 1;  // 32 ref - Sc, signed
    localparam PROD_W = STEP_W + ALPHA_W + 1;
    localparam BLEND_SHIFT = ALPHA_FRAC + FILTERED_FRAC + 1;
    localparam BASE_W = CENTER_W + ALPHA_FRAC;

    localparam [SIGMA16_W-1:0] SIGMA_FLOOR = SIGMA16_MIN;
    localparam [MSB_W-1:0] SCALE_OFFSET = SCALE_BASE;
    localparam [CENTER_W-1:0] ROUND_CENTER = 1 << (BLEND_SHIFT - 1 - ALPHA_FRAC);  // 2^16 over 4096

    // PORTS
    input wire clk;
    input wire [FILTERED_W-1:0] spatial_pix;  // 12.4
    input wire [PIX_W-1:0] ref_pix;
    input wire [NOISE_N*NOISE_WW-1:0] noise_knots;  // at the lane input
    input wire [SHIFT_W-1:0] motion_shift;  // at INDEX_AT
    input wire [MOTION_N*MOTION_WW-1:0] motion_knots;  // at ALPHA_AT
    input wire alpha_zero;  // at BLEND_AT
    output reg [PIX_W-1:0] blend_pix;  // two cycles after BLEND_AT
    output reg fallback;

    // DISTANCE IN 1/32 DN
    // 32 ref is even and Sc is odd, so the step is never zero.
    wire [CENTER_W-1:0] center = {spatial_pix, 1'b1};
    wire [CENTER_W-1:0] ref_scaled = {ref_pix, {REF_SHIFT{1'b0}}};
    wire [STEP_W-1:0] step_in = {1'b0, ref_scaled} - {1'b0, center};
    wire [BLEND_DIFF_W-1:0] fall_in = center - ref_scaled;
    wire [BLEND_DIFF_W-1:0] abs_diff = step_in[STEP_W-1] ? fall_in : step_in[BLEND_DIFF_W-1:0];

    // OPERAND DELAY
    reg [CENTER_W-1:0] center_d[1:BLEND_AT];
    reg [STEP_W-1:0] step_d[1:BLEND_AT];
    reg [BLEND_DIFF_W-1:0] diff_d[1:RATIO_AT];
    integer stage;

    always @(posedge clk) begin
        center_d[1] <= center;
        step_d[1]   <= step_in;
        diff_d[1]   <= abs_diff;
        for (stage = 2; stage <= BLEND_AT; stage = stage + 1) begin
            center_d[stage] <= center_d[stage-1];
            step_d[stage]   <= step_d[stage-1];
        end
        for (stage = 2; stage <= RATIO_AT; stage = stage + 1) begin
            diff_d[stage] <= diff_d[stage-1];
        end
    end

    // SIGMA IN 8.8
    wire [SIGMA16_W-1:0] sigma_raw;
    reg  [SIGMA16_W-1:0] sigma_q;

    stn_lut_interp #(
        .ENTRY_W    (NOISE_WW),
        .OUT_W      (SIGMA16_W),
        .ROUND_SHIFT(8),
        .INDEX_W    (FILTERED_W),
        .FRAC_W     (LUT_FRAC_W)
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
    // The ratio cell takes msb - 4 for an 8.8 sigma, whose msb is 8 to 15, and a
    // pre-shift of 1, so its shift is msb(sigma) and v keeps four fraction bits.
    wire [RCP_OUT_W-1:0] sigma_rcp;
    wire [MSB_W-1:0] sigma_msb;
    wire [MSB_W-1:0] ratio_msb = sigma_msb - SCALE_OFFSET;
    wire [INDEX_W-1:0] ratio;

    stn_recip #(
        .IN_W(SIGMA16_W)
    ) u_recip (
        .clk(clk),
        .x  (sigma_q),
        .rcp(sigma_rcp),
        .msb(sigma_msb)
    );

    stn_ratio #(
        .DIFF_W   (BLEND_DIFF_W),
        .PRE_SHIFT(INDEX_PRE_SHIFT)
    ) u_ratio (
        .clk(clk),
        .d  (diff_d[RATIO_AT]),
        .rcp(sigma_rcp),
        .msb(ratio_msb),
        .v  (ratio)
    );

    // MOTION INDEX
    wire [INDEX_W-1:0] motion_index = ratio >> motion_shift;
    reg [LUT_IDX_W-1:0] index_q;
    reg fallback_a;  // at ALPHA_AT
    reg fallback_b;
    reg fallback_c;  // at BLEND_AT

    always @(posedge clk) begin
        index_q    <= motion_index[LUT_IDX_W-1:0];
        fallback_a <= (motion_index[INDEX_W-1:LUT_IDX_W] != {(INDEX_W - LUT_IDX_W) {1'b0}});
        fallback_b <= fallback_a;
        fallback_c <= fallback_b;
    end

    // ALPHA
    wire [ALPHA_W-1:0] alpha_raw;

    stn_lut_interp #(
        .ENTRY_W    (MOTION_WW),
        .OUT_W      (ALPHA_W),
        .ROUND_SHIFT(8),
        .INDEX_W    (LUT_IDX_W),
        .FRAC_W     (LUT_FRAC_W)
    ) u_alpha (
        .clk     (clk),
        .table_in({{MOTION_WW{1'b0}}, motion_knots}),
        .index   (index_q),
        .value   (alpha_raw)
    );

    // BLEND
    // 4096 Sc + 2^16 is taken as (Sc + 16) << 12, so the last stage has one add.
    wire [ALPHA_W-1:0] alpha = (alpha_zero || fallback_c) ? {ALPHA_W{1'b0}} : alpha_raw;
    reg signed [PROD_W-1:0] product_q;
    reg [CENTER_W-1:0] base_q;
    reg fallback_d;

    always @(posedge clk) begin
        product_q  <= $signed({1'b0, alpha}) * $signed(step_d[BLEND_AT]);
        base_q     <= center_d[BLEND_AT] + ROUND_CENTER;
        fallback_d <= fallback_c && !alpha_zero;
    end

    // The result lies between the rounded filtered pixel and the reference
    // because alpha is below 4096, so no clamp is needed and the upper bits are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [PROD_W-1:0] blended = $signed({{(PROD_W - BASE_W) {1'b0}}, base_q, {ALPHA_FRAC{1'b0}}}) + product_q;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        blend_pix <= blended[BLEND_SHIFT+:PIX_W];
        fallback  <= fallback_d;
    end

endmodule
