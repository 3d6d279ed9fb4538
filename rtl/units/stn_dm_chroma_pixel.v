// One output pixel of the chroma filter: sigma, 25 taps, sums, normalization and the RGB result.
module stn_dm_chroma_pixel (
    clk,
    center_g_s0,
    noise_s0,
    center_chroma_s3,
    taps_s4,
    range_s7,
    spatial_s9,
    taps_s11,
    enable_s23,
    pixel_s25
);

    `include "stn_dm_consts.vh"

    // TAPS
    localparam TAP_SIDE = 5;
    localparam TAP_ROWS = DM_CTAPS / TAP_SIDE;
    localparam CENTER_TAP = DM_CTAPS / 2;
    localparam CHROMA_W = 2 * DM_DIFF_W;  // {Cb, Cr} of one tap

    // WIDTHS
    localparam RANGE_W = 12;
    localparam WEIGHT_W = DM_CSW_WW + RANGE_W;
    localparam WEIGHT_SPLIT = WEIGHT_W / 2;
    localparam PIECE_TOP_W = WEIGHT_W - WEIGHT_SPLIT + DM_DIFF_W;
    localparam PIECE_BOTTOM_W = WEIGHT_SPLIT + DM_DIFF_W;
    localparam TREE_LEVELS = $clog2(DM_CTAPS);
    localparam SUM_W = WEIGHT_W + TREE_LEVELS;
    localparam TOP_SUM_W = PIECE_TOP_W + TREE_LEVELS;
    localparam BOTTOM_SUM_W = PIECE_BOTTOM_W + TREE_LEVELS;
    localparam CHROMA_SUM_W = TOP_SUM_W + WEIGHT_SPLIT;
    localparam SIGMA_SHIFT = 8;
    localparam OUT_DIFF_W = PIX_W + 1;  // signed difference in whole DN
    localparam OUT_SUM_W = PIX_W + 2;  // G plus a signed difference
    localparam DIFF_FRACTION = 2;  // quarters of a DN

    localparam [PIX_W-1:0] SIGMA_FLOOR = SIGMA_MIN;
    localparam [PIX_W-1:0] PIX_MAX = {PIX_W{1'b1}};
    localparam [DM_DIFF_W:0] CHROMA_HALF = 1 << (DIFF_FRACTION - 1);

    // PORTS
    input wire clk;
    input wire [PIX_W-1:0] center_g_s0;
    input wire [DM_CNOISE_N*DM_CNOISE_WW-1:0] noise_s0;
    input wire [CHROMA_W-1:0] center_chroma_s3;
    input wire [DM_CTAPS*CHROMA_W-1:0] taps_s4;
    input wire [DM_CRANGE_N*DM_CRANGE_WW-1:0] range_s7;
    input wire [DM_CSW_N*DM_CSW_WW-1:0] spatial_s9;
    input wire [DM_CTAPS*CHROMA_W-1:0] taps_s11;
    input wire enable_s23;
    output reg [DM_RGB_W-1:0] pixel_s25;

    // NOISE SIGMA
    wire [PIX_W-1:0] sigma_s2;

    stn_lut_interp #(
        .ENTRY_W    (DM_CNOISE_WW),
        .OUT_W      (PIX_W),
        .ROUND_SHIFT(SIGMA_SHIFT)
    ) u_sigma (
        .clk     (clk),
        .table_in(noise_s0),
        .index   (center_g_s0),
        .value   (sigma_s2)
    );

    // clamped to 1.0 DN as it enters the reciprocal
    wire [PIX_W-1:0] sigma_clamped_s2 = (sigma_s2 < SIGMA_FLOOR) ? SIGMA_FLOOR : sigma_s2;
    wire [RCP_OUT_W-1:0] sigma_rcp_s5;
    wire [MSB_W-1:0] sigma_msb_s5;

    stn_recip #(
        .IN_W(PIX_W)
    ) u_sigma_recip (
        .clk(clk),
        .x  (sigma_clamped_s2),
        .rcp(sigma_rcp_s5),
        .msb(sigma_msb_s5)
    );

    // TAP ROWS
    // Each row of five taps reads its own registered copy of the center differences
    // and of the range table. keep stops synthesis from joining the copies.
    wire [TAP_ROWS*CHROMA_W-1:0] row_center_s4;
    wire [TAP_ROWS*DM_CRANGE_N*DM_CRANGE_WW-1:0] row_range_s8;

    genvar row;
    genvar tap;

    generate
        for (row = 0; row < TAP_ROWS; row = row + 1) begin : g_row
            (* keep *)
            reg [CHROMA_W-1:0] center_s4;
            (* keep *)
            reg [DM_CRANGE_N*DM_CRANGE_WW-1:0] range_s8;

            always @(posedge clk) begin
                center_s4 <= center_chroma_s3;
                range_s8  <= range_s7;
            end

            assign row_center_s4[row*CHROMA_W+:CHROMA_W] = center_s4;
            assign row_range_s8[row*DM_CRANGE_N*DM_CRANGE_WW+:DM_CRANGE_N*DM_CRANGE_WW] = range_s8;
        end
    endgenerate

    // TAPS
    wire [DM_CTAPS*WEIGHT_W-1:0] weights_s11;
    wire [DM_CTAPS*PIECE_TOP_W-1:0] cr_tops_s12;
    wire [DM_CTAPS*PIECE_BOTTOM_W-1:0] cr_bottoms_s12;
    wire [DM_CTAPS*PIECE_TOP_W-1:0] cb_tops_s12;
    wire [DM_CTAPS*PIECE_BOTTOM_W-1:0] cb_bottoms_s12;

    generate
        for (tap = 0; tap < DM_CTAPS; tap = tap + 1) begin : g_tap
            localparam TAP_ROW = tap / TAP_SIDE;
            localparam STEP_Y = (TAP_ROW > 2) ? TAP_ROW - 2 : 2 - TAP_ROW;
            localparam STEP_X = (tap % TAP_SIDE > 2) ? tap % TAP_SIDE - 2 : 2 - tap % TAP_SIDE;
            localparam NEAR = (STEP_Y < STEP_X) ? STEP_Y : STEP_X;
            localparam FAR = (STEP_Y < STEP_X) ? STEP_X : STEP_Y;
            localparam CLASS = FAR * (FAR + 1) / 2 + NEAR;

            // Each tap reads its own registered copy of the reciprocal and its msb, so
            // neither fans out to more than one product. keep stops synthesis from
            // joining the copies.
            (* keep *)
            reg [RCP_OUT_W-1:0] rcp_s6;
            (* keep *)
            reg [MSB_W-1:0] msb_s6;

            always @(posedge clk) begin
                rcp_s6 <= sigma_rcp_s5;
                msb_s6 <= sigma_msb_s5;
            end

            wire [CHROMA_W-1:0] tap_s4 = taps_s4[tap*CHROMA_W+:CHROMA_W];
            wire [CHROMA_W-1:0] tap_s11 = taps_s11[tap*CHROMA_W+:CHROMA_W];
            wire [CHROMA_W-1:0] center_s4 = row_center_s4[TAP_ROW*CHROMA_W+:CHROMA_W];

            stn_dm_chroma_tap #(
                .CENTER(tap == CENTER_TAP)
            ) u_tap (
                .clk          (clk),
                .tap_cr_s4    (tap_s4[0+:DM_DIFF_W]),
                .tap_cb_s4    (tap_s4[DM_DIFF_W+:DM_DIFF_W]),
                .center_cr_s4 (center_s4[0+:DM_DIFF_W]),
                .center_cb_s4 (center_s4[DM_DIFF_W+:DM_DIFF_W]),
                .rcp_s6       (rcp_s6),
                .msb_s6       (msb_s6),
                .range_s8     (row_range_s8[TAP_ROW*DM_CRANGE_N*DM_CRANGE_WW+:DM_CRANGE_N*DM_CRANGE_WW]),
                .spatial_s9   (spatial_s9[CLASS*DM_CSW_WW+:DM_CSW_WW]),
                .tap_cr_s11   (tap_s11[0+:DM_DIFF_W]),
                .tap_cb_s11   (tap_s11[DM_DIFF_W+:DM_DIFF_W]),
                .weight_s11   (weights_s11[tap*WEIGHT_W+:WEIGHT_W]),
                .cr_top_s12   (cr_tops_s12[tap*PIECE_TOP_W+:PIECE_TOP_W]),
                .cr_bottom_s12(cr_bottoms_s12[tap*PIECE_BOTTOM_W+:PIECE_BOTTOM_W]),
                .cb_top_s12   (cb_tops_s12[tap*PIECE_TOP_W+:PIECE_TOP_W]),
                .cb_bottom_s12(cb_bottoms_s12[tap*PIECE_BOTTOM_W+:PIECE_BOTTOM_W])
            );
        end
    endgenerate

    // SUMS
    wire [SUM_W-1:0] weight_sum_s16;
    wire [TOP_SUM_W-1:0] cr_top_sum_s17;
    wire [BOTTOM_SUM_W-1:0] cr_bottom_sum_s17;
    wire [TOP_SUM_W-1:0] cb_top_sum_s17;
    wire [BOTTOM_SUM_W-1:0] cb_bottom_sum_s17;

    stn_snr_tree #(
        .COUNT(DM_CTAPS),
        .IN_W (WEIGHT_W)
    ) u_weight_sum (
        .clk  (clk),
        .terms(weights_s11),
        .total(weight_sum_s16)
    );

    stn_snr_tree #(
        .COUNT(DM_CTAPS),
        .IN_W (PIECE_TOP_W)
    ) u_cr_top_sum (
        .clk  (clk),
        .terms(cr_tops_s12),
        .total(cr_top_sum_s17)
    );

    stn_snr_tree #(
        .COUNT(DM_CTAPS),
        .IN_W (PIECE_BOTTOM_W)
    ) u_cr_bottom_sum (
        .clk  (clk),
        .terms(cr_bottoms_s12),
        .total(cr_bottom_sum_s17)
    );

    stn_snr_tree #(
        .COUNT(DM_CTAPS),
        .IN_W (PIECE_TOP_W)
    ) u_cb_top_sum (
        .clk  (clk),
        .terms(cb_tops_s12),
        .total(cb_top_sum_s17)
    );

    stn_snr_tree #(
        .COUNT(DM_CTAPS),
        .IN_W (PIECE_BOTTOM_W)
    ) u_cb_bottom_sum (
        .clk  (clk),
        .terms(cb_bottoms_s12),
        .total(cb_bottom_sum_s17)
    );

    // offset sums of w * (C + 16384)
    reg [CHROMA_SUM_W-1:0] cr_sum_s18;
    reg [CHROMA_SUM_W-1:0] cb_sum_s18;

    always @(posedge clk) begin
        cr_sum_s18 <= {cr_top_sum_s17, {WEIGHT_SPLIT{1'b0}}} +
            {{(CHROMA_SUM_W - BOTTOM_SUM_W) {1'b0}}, cr_bottom_sum_s17};
        cb_sum_s18 <= {cb_top_sum_s17, {WEIGHT_SPLIT{1'b0}}} +
            {{(CHROMA_SUM_W - BOTTOM_SUM_W) {1'b0}}, cb_bottom_sum_s17};
    end

    // NORMALIZE
    wire [SUM_W-1:0] weight_sum_s18;
    wire [RCP_OUT_W-1:0] norm_rcp_s19;
    wire [MSB_W-1:0] norm_msb_s19;

    stn_snr_delay #(
        .WIDTH(SUM_W),
        .DEPTH(2)
    ) u_weight_sum_delay (
        .clk     (clk),
        .data_in (weight_sum_s16),
        .data_out(weight_sum_s18)
    );

    stn_recip #(
        .IN_W(SUM_W)
    ) u_norm_recip (
        .clk(clk),
        .x  (weight_sum_s16),
        .rcp(norm_rcp_s19),
        .msb(norm_msb_s19)
    );

    wire [OUT_DIFF_W-1:0] cr_filtered_s24;
    wire [OUT_DIFF_W-1:0] cb_filtered_s24;

    stn_dm_chroma_norm #(
        .SUM_W   (CHROMA_SUM_W),
        .WEIGHT_W(SUM_W)
    ) u_cr_norm (
        .clk       (clk),
        .sum_s18   (cr_sum_s18),
        .weight_s18(weight_sum_s18),
        .rcp_s19   (norm_rcp_s19),
        .msb_s19   (norm_msb_s19),
        .chroma_s24(cr_filtered_s24)
    );

    stn_dm_chroma_norm #(
        .SUM_W   (CHROMA_SUM_W),
        .WEIGHT_W(SUM_W)
    ) u_cb_norm (
        .clk       (clk),
        .sum_s18   (cb_sum_s18),
        .weight_s18(weight_sum_s18),
        .rcp_s19   (norm_rcp_s19),
        .msb_s19   (norm_msb_s19),
        .chroma_s24(cb_filtered_s24)
    );

    // OUTPUT
    wire [PIX_W-1:0] center_g_s24;
    wire [CHROMA_W-1:0] center_chroma_s23;
    reg enable_s24;

    stn_snr_delay #(
        .WIDTH(PIX_W),
        .DEPTH(24)
    ) u_center_g_delay (
        .clk     (clk),
        .data_in (center_g_s0),
        .data_out(center_g_s24)
    );

    stn_snr_delay #(
        .WIDTH(CHROMA_W),
        .DEPTH(12)
    ) u_center_chroma_delay (
        .clk     (clk),
        .data_in (taps_s11[CENTER_TAP*CHROMA_W+:CHROMA_W]),
        .data_out(center_chroma_s23)
    );

    // unfiltered differences rounded to whole DN
    wire [DM_DIFF_W-1:0] center_cr_s23 = center_chroma_s23[0+:DM_DIFF_W];
    wire [DM_DIFF_W-1:0] center_cb_s23 = center_chroma_s23[DM_DIFF_W+:DM_DIFF_W];
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DM_DIFF_W:0] cr_round_s23 = {center_cr_s23[DM_DIFF_W-1], center_cr_s23} + CHROMA_HALF;
    wire [DM_DIFF_W:0] cb_round_s23 = {center_cb_s23[DM_DIFF_W-1], center_cb_s23} + CHROMA_HALF;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [OUT_DIFF_W-1:0] cr_plain_s24;
    reg [OUT_DIFF_W-1:0] cb_plain_s24;

    always @(posedge clk) begin
        enable_s24   <= enable_s23;
        cr_plain_s24 <= cr_round_s23[DIFF_FRACTION+:OUT_DIFF_W];
        cb_plain_s24 <= cb_round_s23[DIFF_FRACTION+:OUT_DIFF_W];
    end

    wire [OUT_DIFF_W-1:0] cr_pick_s24 = enable_s24 ? cr_filtered_s24 : cr_plain_s24;
    wire [OUT_DIFF_W-1:0] cb_pick_s24 = enable_s24 ? cb_filtered_s24 : cb_plain_s24;
    wire [ OUT_SUM_W-1:0] red_s24 = {2'b00, center_g_s24} + {cr_pick_s24[OUT_DIFF_W-1], cr_pick_s24};
    wire [ OUT_SUM_W-1:0] blue_s24 = {2'b00, center_g_s24} + {cb_pick_s24[OUT_DIFF_W-1], cb_pick_s24};

    function automatic [PIX_W-1:0] clamp_pixel;
        input [OUT_SUM_W-1:0] value;
        begin
            if (value[OUT_SUM_W-1]) begin
                clamp_pixel = {PIX_W{1'b0}};
            end else if (value[OUT_SUM_W-2]) begin
                clamp_pixel = PIX_MAX;
            end else begin
                clamp_pixel = value[PIX_W-1:0];
            end
        end
    endfunction

    always @(posedge clk) begin
        pixel_s25 <= {clamp_pixel(blue_s24), center_g_s24, clamp_pixel(red_s24)};
    end

endmodule
