// One output pixel of the merge: linearized HG and LG blended by the saturation and motion weights.
module stn_hdr_merge_lane #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    regs_cfg,
    hg_m1,
    lg_m1,
    wm_m1,
    ctx_m1,
    hg_flag_m1,
    lg_flag_m1,
    pixel_m9,
    low_wm_m9,
    sat_m9
);

    `include "stn_hdr_defs.vh"

    // WIDTHS
    localparam SHIFT = 8;  // table interpolation
    localparam RATIO_SPLIT = 11;  // g * R as g * R[20:11] and g * R[10:0]
    localparam LOW_W = PIX_W + RATIO_SPLIT;
    localparam HIGH_W = PIX_W + HDR_R_W - RATIO_SPLIT;
    localparam PROD_W = HDR_LR_PROD_W;
    localparam WPROD_W = 2 * HDR_WEIGHT_W;
    localparam BLEND_SPLIT = 10;  // w * (16h - l) as w * d[20:10] and w * d[9:0]
    localparam BLEND_LOW_W = BLEND_SPLIT + HDR_WEIGHT_W;
    localparam BLEND_HIGH_W = HDR_DIFF_W - BLEND_SPLIT + HDR_WEIGHT_W + 1;
    localparam SUM_W = HDR_BLEND_W + 1;
    localparam OUT_SHIFT = HDR_BLEND_FRAC;

    localparam [PROD_W-1:0] L_ROUND = 1 << (HDR_L_SHIFT - 1);
    localparam [WPROD_W-1:0] W_ROUND = 1 << (HDR_WEIGHT_FRAC - 1);
    localparam [SUM_W-1:0] OUT_ROUND = 1 << (OUT_SHIFT - 1);
    localparam [HDR_SAT_WW-1:0] KNOT_ZERO = {HDR_SAT_WW{1'b0}};
    localparam [HDR_OUT_PIX_W-1:0] OUT_MAX = {HDR_OUT_PIX_W{1'b1}};

    // PORTS
    input wire clk;
    input wire [2*HDR_CFG_W-1:0] regs_cfg;
    input wire [PIX_W-1:0] hg_m1;
    input wire [PIX_W-1:0] lg_m1;
    input wire [HDR_WEIGHT_W-1:0] wm_m1;
    input wire ctx_m1;
    input wire hg_flag_m1;
    input wire lg_flag_m1;
    output reg [HDR_OUT_PIX_W-1:0] pixel_m9;
    output wire low_wm_m9;
    output wire sat_m9;

    // CONTEXT FIELDS
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HDR_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:HDR_CFG_W];
    wire [HDR_CFG_W-1:0] cfg_ctx1 = regs_cfg[HDR_CFG_W+:HDR_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PIX_W-1:0] black_hg = ctx_m1 ? cfg_ctx1[HDR_CFG_BLACK_HG_LSB+:PIX_W] : cfg_ctx0[HDR_CFG_BLACK_HG_LSB+:PIX_W];
    wire [PIX_W-1:0] black_lg = ctx_m1 ? cfg_ctx1[HDR_CFG_BLACK_LG_LSB+:PIX_W] : cfg_ctx0[HDR_CFG_BLACK_LG_LSB+:PIX_W];
    wire [HDR_R_W-1:0] ratio = ctx_m1 ? cfg_ctx1[HDR_CFG_R_LSB+:HDR_R_W] : cfg_ctx0[HDR_CFG_R_LSB+:HDR_R_W];
    wire [HDR_MODE_W-1:0] mode = ctx_m1 ? cfg_ctx1[HDR_CFG_MODE_LSB+:HDR_MODE_W] : cfg_ctx0[HDR_CFG_MODE_LSB+:HDR_MODE_W];
    wire [HDR_SAT_N*HDR_SAT_WW-1:0] sat_table = ctx_m1 ? cfg_ctx1[HDR_CFG_SAT_LSB+:HDR_SAT_N*HDR_SAT_WW] :
        cfg_ctx0[HDR_CFG_SAT_LSB+:HDR_SAT_N*HDR_SAT_WW];

    // FLAGS, MODE AND WEIGHT DELAY
    reg [HDR_MODE_W-1:0] mode_q[2:5];
    reg [HDR_WEIGHT_W-1:0] wm_m2;
    reg [HDR_WEIGHT_W-1:0] wm_m3;
    reg [5:2] hg_flag_q;
    reg [5:2] lg_flag_q;
    reg [9:2] low_wm_q;
    reg [9:4] sat_q;
    integer stage;

    always @(posedge clk) begin
        mode_q[2] <= mode;
        for (stage = 3; stage <= 5; stage = stage + 1) begin
            mode_q[stage] <= mode_q[stage-1];
        end
        wm_m2 <= wm_m1;
        wm_m3 <= wm_m2;
        hg_flag_q <= {hg_flag_q[4:2], hg_flag_m1};
        lg_flag_q <= {lg_flag_q[4:2], lg_flag_m1};
        low_wm_q <= {low_wm_q[8:2], wm_m1 < HDR_WEIGHT_HALF};
    end

    assign low_wm_m9 = low_wm_q[9];
    assign sat_m9 = sat_q[9];

    // BLACK LEVEL
    reg [PIX_W-1:0] h_m2;
    reg [PIX_W-1:0] g_m2;

    always @(posedge clk) begin
        h_m2 <= (hg_m1 > black_hg) ? hg_m1 - black_hg : {PIX_W{1'b0}};
        g_m2 <= (lg_m1 > black_lg) ? lg_m1 - black_lg : {PIX_W{1'b0}};
    end

    // SATURATION WEIGHT
    wire [HDR_SAT_WW-1:0] ws_m3;

    stn_lut_interp #(
        .ENTRY_W    (HDR_SAT_WW),
        .OUT_W      (HDR_WEIGHT_W),
        .ROUND_SHIFT(SHIFT)
    ) u_sat (
        .clk     (clk),
        .table_in({KNOT_ZERO, sat_table}),
        .index   (hg_m1),
        .value   (ws_m3)
    );

    // GAIN PRODUCT AND WEIGHT PRODUCT
    // Each partial product reads its own registered half of R. The lanes hold
    // equal copies, so keep stops synthesis from joining them into one flop per
    // bit that drives the products of every lane.
    (* keep *)
    reg [RATIO_SPLIT-1:0] ratio_low_m2;
    (* keep *)
    reg [HDR_R_W-RATIO_SPLIT-1:0] ratio_high_m2;

    always @(posedge clk) begin
        ratio_low_m2  <= ratio[RATIO_SPLIT-1:0];
        ratio_high_m2 <= ratio[HDR_R_W-1:RATIO_SPLIT];
    end

    reg [LOW_W-1:0] low_m3;
    reg [HIGH_W-1:0] high_m3;
    reg [PIX_W-1:0] h_m3;
    reg [PIX_W-1:0] h_m4;
    reg [PIX_W-1:0] h_m5;
    reg [HDR_L_W-1:0] l_m4;
    reg [HDR_L_W-1:0] l_m5;
    reg [WPROD_W-1:0] wprod_m4;
    reg [HDR_WEIGHT_W-1:0] w0_m5;

    // l stays below 2^20 for every legal R.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [PROD_W-1:0] l_sum = {high_m3, {RATIO_SPLIT{1'b0}}} + {{(PROD_W - LOW_W) {1'b0}}, low_m3} + L_ROUND;
    wire [WPROD_W-1:0] w_sum = wprod_m4 + W_ROUND;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        low_m3 <= g_m2 * ratio_low_m2;
        high_m3 <= g_m2 * ratio_high_m2;
        h_m3 <= h_m2;
        l_m4 <= l_sum[HDR_L_SHIFT+:HDR_L_W];
        wprod_m4 <= ws_m3 * wm_m3;
        sat_q <= {sat_q[8:4], ws_m3 == {HDR_SAT_WW{1'b0}}};
        h_m4 <= h_m3;
        l_m5 <= l_m4;
        w0_m5 <= w_sum[HDR_WEIGHT_FRAC+:HDR_WEIGHT_W];
        h_m5 <= h_m4;
    end

    // FLAG RULE AND MODE
    // HG only and LG only are the blend at w = 1024 and w = 0.
    reg [HDR_WEIGHT_W-1:0] w_rule;

    always @(*) begin
        if (mode_q[5] == HDR_MODE_HG) begin
            w_rule = HDR_WEIGHT_ONE;
        end else if (mode_q[5] == HDR_MODE_LG) begin
            w_rule = {HDR_WEIGHT_W{1'b0}};
        end else if (lg_flag_q[5]) begin
            w_rule = HDR_WEIGHT_ONE;
        end else if (hg_flag_q[5]) begin
            w_rule = {HDR_WEIGHT_W{1'b0}};
        end else begin
            w_rule = w0_m5;
        end
    end

    // Each blend partial product reads its own copy of w, so a w bit drives one
    // product only. keep stops synthesis from joining the copies.
    (* keep *)
    reg [HDR_WEIGHT_W-1:0] w_low_m6;
    (* keep *)
    reg [HDR_WEIGHT_W-1:0] w_high_m6;
    reg signed [HDR_DIFF_W-1:0] diff_m6;
    reg [HDR_L_W-1:0] l_m6;
    wire [HDR_DIFF_W-1:0] h_scaled_m5 = {{(HDR_DIFF_W - PIX_W - HDR_L_FRAC) {1'b0}}, h_m5, {HDR_L_FRAC{1'b0}}};

    always @(posedge clk) begin
        w_low_m6 <= w_rule;
        w_high_m6 <= w_rule;
        diff_m6 <= $signed(h_scaled_m5 - {1'b0, l_m5});
        l_m6 <= l_m5;
    end

    // BLEND
    // The difference is split instead of w to keep both carry chains short. Its
    // low ten bits form an unsigned product and the rest a signed one.
    reg [BLEND_LOW_W-1:0] blend_low_m7;
    reg signed [BLEND_HIGH_W-1:0] blend_high_m7;
    reg [HDR_L_W-1:0] l_m7;
    reg signed [SUM_W-1:0] sum_m8;
    wire [BLEND_SPLIT-1:0] diff_low_m6 = diff_m6[BLEND_SPLIT-1:0];
    wire signed [HDR_DIFF_W-BLEND_SPLIT-1:0] diff_high_m6 = diff_m6[HDR_DIFF_W-1:BLEND_SPLIT];
    wire [SUM_W-1:0] blend_high_wide = {blend_high_m7, {BLEND_SPLIT{1'b0}}};
    wire [SUM_W-1:0] blend_low_wide = {{(SUM_W - BLEND_LOW_W) {1'b0}}, blend_low_m7};
    wire [SUM_W-1:0] l_scaled_m7 = {{(SUM_W - HDR_L_W - HDR_WEIGHT_FRAC) {1'b0}}, l_m7, {HDR_WEIGHT_FRAC{1'b0}}};

    always @(posedge clk) begin
        blend_low_m7 <= diff_low_m6 * w_low_m6;
        blend_high_m7 <= diff_high_m6 * $signed({1'b0, w_high_m6});
        l_m7 <= l_m6;
        sum_m8 <= blend_high_wide + blend_low_wide + l_scaled_m7 + OUT_ROUND;
    end

    // SHIFT AND CLAMP
    // The sum lies between 1024 l and 2^14 h, so neither limit is reached in
    // normal operation.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SUM_W-1:0] shifted_m8 = sum_m8 >>> OUT_SHIFT;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (sum_m8 < 0) begin
            pixel_m9 <= {HDR_OUT_PIX_W{1'b0}};
        end else if (|shifted_m8[SUM_W-1:HDR_OUT_PIX_W]) begin
            pixel_m9 <= OUT_MAX;
        end else begin
            pixel_m9 <= shifted_m8[HDR_OUT_PIX_W-1:0];
        end
    end

endmodule
