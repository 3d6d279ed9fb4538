// Same-color 5x5 bilateral filter, P output pixels per window beat.
module stn_snr #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    band_win_valid,
    band_win_data,
    band_win_side,
    snr_valid,
    snr_data,
    snr_side
);

    `include "stn_defs.vh"

    // TAPS
    localparam TAPS = SPATIAL_N;
    localparam TAP_SIDE = 5;
    localparam TAP_ROWS = TAPS / TAP_SIDE;
    localparam TAP_PITCH = 2;  // same-color neighbours
    localparam CENTER_ROW = 2;
    localparam CENTER_COL = 4;

    // WIDTHS
    localparam RATIO_INDEX_W = 12;
    localparam RANGE_W = 12;  // range weight WR, up to 16 * 255
    localparam WEIGHT_W = SPATIAL_WW + RANGE_W;
    localparam PRODUCT_W = WEIGHT_W + PIX_W;
    localparam WEIGHT_SPLIT = 10;  // w * t as two 10 x 12 products
    localparam WEIGHT_TOP_W = WEIGHT_W - WEIGHT_SPLIT;
    localparam PIECE_TOP_W = WEIGHT_TOP_W + PIX_W;
    localparam PIECE_BOTTOM_W = WEIGHT_SPLIT + PIX_W;
    localparam TREE_LEVELS = $clog2(TAPS);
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
    localparam NORM_SHIFT = 16;
    localparam QUOT_W = SUM_WT_W + RCP_OUT_W - NORM_SHIFT;
    localparam HALF_W = PIX_W + 1;  // quotient before the final halving
    localparam SIGMA_SHIFT = 8;
    localparam SIGMA_MSB_MIN = $clog2(SIGMA_MIN);  // msb(sigma) is 4 to 11
    localparam SCALE_W = $clog2(PIX_W - SIGMA_MSB_MIN);  // msb(sigma) - 4
    localparam ROUND_W = 1 << SCALE_W;
    localparam DR_SPLIT = RCP_OUT_W / 2;  // d * r as d * r[17:9] and d * r[8:0]
    localparam DR_HIGH_W = PIX_W + RCP_OUT_W - DR_SPLIT;
    localparam DR_LOW_W = PIX_W + DR_SPLIT;
    localparam DR_DROP = SIGMA_MSB_MIN + 2;  // bits below the least rounding bit
    localparam DR_KEEP_W = DR_LOW_W - DR_DROP;
    localparam DR_SUM_W = DR_HIGH_W + DR_SPLIT - DR_DROP;  // floor(d * r / 64) + 2^(msb - 4)
    localparam RANGE_SHIFT = 4;
    localparam RANGE_TOP_SHIFT = 4;

    localparam [PIX_W-1:0] SIGMA_FLOOR = SIGMA_MIN;
    localparam [MSB_W-1:0] SCALE_BASE = SIGMA_MSB_MIN[MSB_W-1:0];
    localparam [ROUND_W-1:0] ROUND_ONE = 1;
    localparam [PIX_W-1:0] PIX_MAX = {PIX_W{1'b1}};

    // STAGES (clocks after the input)
    localparam S_IN = 1;
    localparam S_DIST = S_IN + 1;
    localparam S_SIGMA = S_IN + LUT_LAT;
    localparam S_RCP = S_SIGMA + RECIP_LAT;  // clamped on the way in
    localparam S_COPY = S_RCP + 1;
    localparam S_HALVES = S_COPY + 1;
    localparam S_RATIO = S_HALVES + 1;
    localparam S_RANGE = S_RATIO + LUT_LAT;
    localparam S_WEIGHT = S_RANGE + 1;
    localparam S_PIECES = S_WEIGHT + 1;
    localparam S_PIECE_SUM = S_PIECES + TREE_LEVELS;
    localparam S_SUM = S_WEIGHT + TREE_LEVELS;
    localparam S_SUM_WT = S_PIECE_SUM + 1;
    localparam S_NORM = S_SUM + RECIP_LAT;
    localparam S_CROSS = S_NORM + 1;
    localparam S_PARTIAL = S_CROSS + 1;
    localparam S_FULL = S_PARTIAL + 1;
    localparam S_SHIFT = S_FULL + 1;
    localparam S_CORE = S_SHIFT + 1;
    localparam PAD = SNR_LAT - S_CORE;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire band_win_valid;
    input wire [WIN_W-1:0] band_win_data;
    input wire [SIDE_W-1:0] band_win_side;
    output wire snr_valid;
    output wire [BEAT_W-1:0] snr_data;
    output wire [SIDE_W-1:0] snr_side;

    // VALID AND SIDEBAND
    reg [SNR_LAT-1:0] valid_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {SNR_LAT{1'b0}};
        end else begin
            valid_q <= {valid_q[SNR_LAT-2:0], band_win_valid};
        end
    end

    assign snr_valid = valid_q[SNR_LAT-1];

    stn_snr_delay #(
        .WIDTH(SIDE_W),
        .DEPTH(SNR_LAT)
    ) u_side_delay (
        .clk     (clk),
        .data_in (band_win_side),
        .data_out(snr_side)
    );

    // INPUT REGISTER
    reg [WIN_W-1:0] win_s1;
    reg [S_SHIFT-1:S_IN] ctx_q;  // context bit of the beat at each stage

    always @(posedge clk) begin
        win_s1 <= band_win_data;
        ctx_q  <= {ctx_q[S_SHIFT-2:S_IN], band_win_side[SIDE_CTX]};
    end

    wire [WIN_W-1:0] win_s12;

    stn_snr_delay #(
        .WIDTH(WIN_W),
        .DEPTH(S_WEIGHT - S_IN)
    ) u_win_delay (
        .clk     (clk),
        .data_in (win_s1),
        .data_out(win_s12)
    );

    // CONTEXT FIELDS
    // A context is never reloaded while beats of its frame are in flight, so each
    // field is picked with the context bit of the beat one stage before its use.
    // The pick is registered to keep the select and its fan-out out of the
    // multiply stages. Geometry, addresses and the temporal fields are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:CFG_W];
    wire [CFG_W-1:0] cfg_ctx1 = regs_cfg[CFG_W+:CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */

    reg [NOISE_N*NOISE_WW-1:0] noise_s1;
    reg [RANGE_N*RANGE_WW-1:0] range_s9;
    reg [RANGE_WW-1:0] range_last_s11;
    reg enable_s24;

    always @(posedge clk) begin
        noise_s1 <= band_win_side[SIDE_CTX] ? cfg_ctx1[CFG_NOISE_LSB+:NOISE_N*NOISE_WW] :
            cfg_ctx0[CFG_NOISE_LSB+:NOISE_N*NOISE_WW];
        range_s9 <= ctx_q[S_RATIO-1] ? cfg_ctx1[CFG_RANGE_LSB+:RANGE_N*RANGE_WW] :
            cfg_ctx0[CFG_RANGE_LSB+:RANGE_N*RANGE_WW];
        range_last_s11 <= ctx_q[S_RANGE-1] ?
            cfg_ctx1[CFG_RANGE_LSB+(RANGE_N-1)*RANGE_WW+:RANGE_WW] :
            cfg_ctx0[CFG_RANGE_LSB+(RANGE_N-1)*RANGE_WW+:RANGE_WW];
        enable_s24 <= ctx_q[S_SHIFT-1] ? cfg_ctx1[CFG_SPATIAL_EN] : cfg_ctx0[CFG_SPATIAL_EN];
    end

    // saturated range weight, 16 * RANGE[16]
    wire [RANGE_W-1:0] range_top_s11 = {range_last_s11, {RANGE_TOP_SHIFT{1'b0}}};

    // PIXELS
    wire [ BEAT_W-1:0] pixels_core;

    genvar px;
    genvar row;
    genvar tap;

    generate
        for (px = 0; px < PPC; px = px + 1) begin : g_pixel
            localparam CENTER = CENTER_ROW * WIN_COLS + CENTER_COL + px;

            // NOISE SIGMA
            wire [PIX_W-1:0] center_s1 = win_s1[CENTER*PIX_W+:PIX_W];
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

            // The ratio shifts by msb + 3, with msb from 4 to 11, so only msb - 4
            // is kept.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [MSB_W-1:0] sigma_scale_s6 = sigma_msb_s6 - SCALE_BASE;
            /* verilator lint_on UNUSEDSIGNAL */

            // SCALE COPIES
            // Each row of five taps reads its own registered copy of the scale and
            // of the rounding bit 2^(msb-4), so neither fans out to all 25 taps.
            // keep stops synthesis from joining the copies.
            wire [TAP_ROWS*SCALE_W-1:0] row_scale_s8;
            wire [TAP_ROWS*ROUND_W-1:0] row_round_s8;

            for (row = 0; row < TAP_ROWS; row = row + 1) begin : g_row
                (* keep *)
                reg [SCALE_W-1:0] scale_s7;
                (* keep *)
                reg [SCALE_W-1:0] scale_s8;
                (* keep *)
                reg [ROUND_W-1:0] round_s8;

                always @(posedge clk) begin
                    scale_s7 <= sigma_scale_s6[SCALE_W-1:0];
                    scale_s8 <= scale_s7;
                    round_s8 <= ROUND_ONE << scale_s7;
                end

                assign row_scale_s8[row*SCALE_W+:SCALE_W] = scale_s8;
                assign row_round_s8[row*ROUND_W+:ROUND_W] = round_s8;
            end

            // SPATIAL_W, picked for each pixel, so that no weight fans out to the
            // products of all the pixels. keep stops synthesis from joining the copies.
            (* keep *)
            reg [SPATIAL_N*SPATIAL_WW-1:0] spatial_s11;

            always @(posedge clk) begin
                spatial_s11 <= ctx_q[S_RANGE-1] ? cfg_ctx1[CFG_SPATIAL_LSB+:SPATIAL_N*SPATIAL_WW] :
                    cfg_ctx0[CFG_SPATIAL_LSB+:SPATIAL_N*SPATIAL_WW];
            end

            // TAP WEIGHTS
            wire [TAPS*WEIGHT_W-1:0] weights_s12;
            wire [TAPS*PIECE_TOP_W-1:0] tops_s13;
            wire [TAPS*PIECE_BOTTOM_W-1:0] bottoms_s13;

            for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
                localparam SPOT = (tap / TAP_SIDE) * WIN_COLS + px + TAP_PITCH * (tap % TAP_SIDE);

                wire [PIX_W-1:0] tap_s1 = win_s1[SPOT*PIX_W+:PIX_W];
                wire [PIX_W-1:0] tap_s12 = win_s12[SPOT*PIX_W+:PIX_W];
                reg  [PIX_W-1:0] dist_s2;

                always @(posedge clk) begin
                    dist_s2 <= (tap_s1 > center_s1) ? tap_s1 - center_s1 : center_s1 - tap_s1;
                end

                wire [PIX_W-1:0] dist_s7;

                stn_snr_delay #(
                    .WIDTH(PIX_W),
                    .DEPTH(S_COPY - S_DIST)
                ) u_dist_delay (
                    .clk     (clk),
                    .data_in (dist_s2),
                    .data_out(dist_s7)
                );

                // RATIO
                // Each tap multiplies its own registered copy of the reciprocal, so
                // the reciprocal fans out to no more than one product. keep stops
                // synthesis from joining the copies.
                (* keep *)
                reg [RCP_OUT_W-1:0] rcp_s7;

                always @(posedge clk) begin
                    rcp_s7 <= sigma_rcp_s6;
                end

                // d * r as d * r[17:9] and d * r[8:0], two 12 x 9 products. The low
                // 6 bits of the second lie below the least rounding bit 2^(msb+2) and
                // below the first, so they are dropped:
                // floor(d * r / 64) = 8 * d * r[17:9] + floor(d * r[8:0] / 64).
                /* verilator lint_off UNUSEDSIGNAL */
                wire [ DR_LOW_W-1:0] dr_low_s7 = dist_s7 * rcp_s7[DR_SPLIT-1:0];
                /* verilator lint_on UNUSEDSIGNAL */
                reg  [DR_HIGH_W-1:0] dr_high_s8;
                reg  [DR_KEEP_W-1:0] dr_low_s8;

                always @(posedge clk) begin
                    dr_high_s8 <= dist_s7 * rcp_s7[RCP_OUT_W-1:DR_SPLIT];
                    dr_low_s8  <= dr_low_s7[DR_LOW_W-1:DR_DROP];
                end

                // (d * r + 2^(msb+2)) >> (msb+3) = (floor(d * r / 64) + 2^s) >> (s+1)
                // with s = msb - 4. The ratio is below 2^22, so the sum never wraps.
                wire [SCALE_W-1:0] scale_s8 = row_scale_s8[(tap/TAP_SIDE)*SCALE_W+:SCALE_W];
                wire [ROUND_W-1:0] round_s8 = row_round_s8[(tap/TAP_SIDE)*ROUND_W+:ROUND_W];
                wire [DR_SUM_W-1:0] dr_sum_s8 = {dr_high_s8, {(DR_SPLIT - DR_DROP) {1'b0}}} +
                    {{(DR_SUM_W - DR_KEEP_W) {1'b0}}, dr_low_s8} +
                    {{(DR_SUM_W - ROUND_W) {1'b0}}, round_s8};
                wire [DR_SUM_W-1:0] ratio_s8 = (dr_sum_s8 >> 1) >> scale_s8;
                reg [RATIO_INDEX_W-1:0] ratio_s9;
                reg saturated_s9;

                always @(posedge clk) begin
                    ratio_s9     <= ratio_s8[RATIO_INDEX_W-1:0];
                    saturated_s9 <= |ratio_s8[DR_SUM_W-1:RATIO_INDEX_W];
                end

                // range weight, held at its last knot from ratio 4096 on
                wire saturated_s11;
                wire [RANGE_W-1:0] range_weight_s11;

                stn_lut_interp #(
                    .ENTRY_W    (RANGE_WW),
                    .OUT_W      (RANGE_W),
                    .ROUND_SHIFT(RANGE_SHIFT)
                ) u_range (
                    .clk     (clk),
                    .table_in(range_s9),
                    .index   (ratio_s9),
                    .value   (range_weight_s11)
                );

                stn_snr_delay #(
                    .WIDTH(1),
                    .DEPTH(LUT_LAT)
                ) u_saturated_delay (
                    .clk     (clk),
                    .data_in (saturated_s9),
                    .data_out(saturated_s11)
                );

                wire [SPATIAL_WW-1:0] spatial_weight_s11 = spatial_s11[tap*SPATIAL_WW+:SPATIAL_WW];
                wire [RANGE_W-1:0] range_pick_s11 = saturated_s11 ? range_top_s11 : range_weight_s11;
                reg [WEIGHT_W-1:0] weight_s12;

                always @(posedge clk) begin
                    weight_s12 <= spatial_weight_s11 * range_pick_s11;
                end

                // w * t in two pieces, each summed over the taps by a tree of its own
                reg [PIECE_TOP_W-1:0] piece_top_s13;
                reg [PIECE_BOTTOM_W-1:0] piece_bottom_s13;

                always @(posedge clk) begin
                    piece_top_s13 <= weight_s12[WEIGHT_W-1:WEIGHT_SPLIT] * tap_s12;
                    piece_bottom_s13 <= weight_s12[WEIGHT_SPLIT-1:0] * tap_s12;
                end

                assign weights_s12[tap*WEIGHT_W+:WEIGHT_W] = weight_s12;
                assign tops_s13[tap*PIECE_TOP_W+:PIECE_TOP_W] = piece_top_s13;
                assign bottoms_s13[tap*PIECE_BOTTOM_W+:PIECE_BOTTOM_W] = piece_bottom_s13;
            end

            // SUMS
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

            // ST, the sum of w * t
            reg [SUM_WT_W-1:0] sum_wt_s19;

            always @(posedge clk) begin
                sum_wt_s19 <= {sum_top_s18, {WEIGHT_SPLIT{1'b0}}} +
                    {{(SUM_WT_W - BOTTOM_SUM_W) {1'b0}}, sum_bottom_s18};
            end

            // NORMALIZE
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

            // ST * RCP from five pieces of ST, the two halves, then
            // (ST * RCP + 2^(e+16)) >> (e+17). The top bit of ST is a piece of its
            // own, so no piece has more than 9 bits.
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
                hi_extra_s21 <= st_hi_extra_s20 * norm_rcp_s20;
                hi_top_s21 <= st_hi_top_s20 * norm_rcp_s20;
                hi_bottom_s21 <= st_hi_bottom_s20 * norm_rcp_s20;
                lo_top_s21 <= st_lo_top_s20 * norm_rcp_s20;
                lo_bottom_s21 <= st_lo_bottom_s20 * norm_rcp_s20;
                msb_s21 <= norm_msb_s20;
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

            reg [QUOT_W-1:0] full_s23;
            reg [ MSB_W-1:0] msb_s23;

            always @(posedge clk) begin
                full_s23 <= {part_hi_s22, {(SPLIT_W - NORM_SHIFT) {1'b0}}} +
                    {{(QUOT_W - PART_LO_W) {1'b0}}, part_lo_s22 >> NORM_SHIFT};
                msb_s23 <= msb_s22;
            end

            wire [QUOT_W-1:0] quot_s23 = full_s23 >> msb_s23;
            reg  [HALF_W-1:0] quot_s24;
            reg               over_s24;

            always @(posedge clk) begin
                quot_s24 <= quot_s23[HALF_W-1:0];
                over_s24 <= |quot_s23[QUOT_W-1:HALF_W];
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
                .data_in (win_s12[CENTER*PIX_W+:PIX_W]),
                .data_out(center_s24)
            );

            wire [PIX_W-1:0] mean_s24 = quot_s24[HALF_W-1:1] + {{(PIX_W - 1) {1'b0}}, quot_s24[0]};
            reg  [PIX_W-1:0] pixel_s25;

            always @(posedge clk) begin
                if (!enable_s24 || zero_s24) begin
                    pixel_s25 <= center_s24;
                end else if (over_s24 || (&quot_s24)) begin
                    pixel_s25 <= PIX_MAX;
                end else begin
                    pixel_s25 <= mean_s24;
                end
            end

            assign pixels_core[px*PIX_W+:PIX_W] = pixel_s25;
        end
    endgenerate

    // OUTPUT
    generate
        if (PAD > 0) begin : g_pad
            stn_snr_delay #(
                .WIDTH(BEAT_W),
                .DEPTH(PAD)
            ) u_pad_delay (
                .clk     (clk),
                .data_in (pixels_core),
                .data_out(snr_data)
            );
        end else begin : g_direct
            assign snr_data = pixels_core;
        end
    endgenerate

endmodule
