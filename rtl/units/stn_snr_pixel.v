// One output pixel lane of the spatial filter: sigma, 25 taps, the sums and the normalization.
module stn_snr_pixel (
    clk,
    noise_s1,
    center_s1,
    taps_s1,
    taps_s12,
    center_s12,
    range_s9,
    range_top_s11,
    spatial_s11,
    enable_s24,
    pixel_s25
);

    `include "stn_consts.vh"

    // WIDTHS
    localparam TAPS = SPATIAL_N;
    localparam RANGE_W = 12;
    localparam WEIGHT_W = SPATIAL_WW + RANGE_W;
    localparam WEIGHT_SPLIT = 10;
    localparam PIECE_TOP_W = WEIGHT_W - WEIGHT_SPLIT + PIX_W;
    localparam PIECE_BOTTOM_W = WEIGHT_SPLIT + PIX_W;
    localparam TREE_LEVELS = $clog2(TAPS);
    localparam SUM_W = WEIGHT_W + TREE_LEVELS;
    localparam TOP_SUM_W = PIECE_TOP_W + TREE_LEVELS;
    localparam BOTTOM_SUM_W = PIECE_BOTTOM_W + TREE_LEVELS;
    localparam SIGMA_SHIFT = 8;

    localparam [PIX_W-1:0] SIGMA_FLOOR = SIGMA_MIN;

    // PORTS
    input wire clk;
    input wire [NOISE_N*NOISE_WW-1:0] noise_s1;
    input wire [PIX_W-1:0] center_s1;
    input wire [TAPS*PIX_W-1:0] taps_s1;
    input wire [TAPS*PIX_W-1:0] taps_s12;
    input wire [PIX_W-1:0] center_s12;
    input wire [RANGE_N*RANGE_WW-1:0] range_s9;
    input wire [RANGE_W-1:0] range_top_s11;
    input wire [TAPS*SPATIAL_WW-1:0] spatial_s11;
    input wire enable_s24;
    output wire [FILTERED_W-1:0] pixel_s25;

    // NOISE SIGMA
    wire [PIX_W-1:0] sigma_s3;

    stn_lut_interp #(
        .ENTRY_W    (NOISE_WW),
        .OUT_W      (PIX_W),
        .ROUND_SHIFT(SIGMA_SHIFT)
    ) u_sigma (
        .clk     (clk),
        .table_in(noise_s1),
        .index   (center_s1),
        .value   (sigma_s3)
    );

    // clamped to 1.0 DN as it enters the reciprocal
    wire [PIX_W-1:0] sigma_clamped_s3 = (sigma_s3 < SIGMA_FLOOR) ? SIGMA_FLOOR : sigma_s3;
    wire [RCP_OUT_W-1:0] sigma_rcp_s6;
    wire [MSB_W-1:0] sigma_msb_s6;

    stn_recip #(
        .IN_W(PIX_W)
    ) u_sigma_recip (
        .clk(clk),
        .x  (sigma_clamped_s3),
        .rcp(sigma_rcp_s6),
        .msb(sigma_msb_s6)
    );

    // TAPS
    wire [TAPS*WEIGHT_W-1:0] weights_s12;
    wire [TAPS*PIECE_TOP_W-1:0] tops_s13;
    wire [TAPS*PIECE_BOTTOM_W-1:0] bottoms_s13;

    genvar tap;

    generate
        for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
            stn_snr_tap u_tap (
                .clk             (clk),
                .center_s1       (center_s1),
                .tap_s1          (taps_s1[tap*PIX_W+:PIX_W]),
                .tap_s12         (taps_s12[tap*PIX_W+:PIX_W]),
                .rcp_s6          (sigma_rcp_s6),
                .msb_s6          (sigma_msb_s6),
                .range_s9        (range_s9),
                .range_top_s11   (range_top_s11),
                .spatial_s11     (spatial_s11[tap*SPATIAL_WW+:SPATIAL_WW]),
                .weight_s12      (weights_s12[tap*WEIGHT_W+:WEIGHT_W]),
                .piece_top_s13   (tops_s13[tap*PIECE_TOP_W+:PIECE_TOP_W]),
                .piece_bottom_s13(bottoms_s13[tap*PIECE_BOTTOM_W+:PIECE_BOTTOM_W])
            );
        end
    endgenerate

    // SUMS
    // Each piece of w * t is summed over the taps by a tree of its own.
    wire [SUM_W-1:0] sum_s17;
    wire [TOP_SUM_W-1:0] sum_top_s18;
    wire [BOTTOM_SUM_W-1:0] sum_bottom_s18;

    stn_snr_tree #(
        .COUNT(TAPS),
        .IN_W (WEIGHT_W)
    ) u_sum (
        .clk  (clk),
        .terms(weights_s12),
        .total(sum_s17)
    );

    stn_snr_tree #(
        .COUNT(TAPS),
        .IN_W (PIECE_TOP_W)
    ) u_sum_top (
        .clk  (clk),
        .terms(tops_s13),
        .total(sum_top_s18)
    );

    stn_snr_tree #(
        .COUNT(TAPS),
        .IN_W (PIECE_BOTTOM_W)
    ) u_sum_bottom (
        .clk  (clk),
        .terms(bottoms_s13),
        .total(sum_bottom_s18)
    );

    // NORMALIZE
    stn_snr_norm u_norm (
        .clk           (clk),
        .sum_s17       (sum_s17),
        .sum_top_s18   (sum_top_s18),
        .sum_bottom_s18(sum_bottom_s18),
        .center_s12    (center_s12),
        .enable_s24    (enable_s24),
        .pixel_s25     (pixel_s25)
    );

endmodule
