// One tap of a spatial filter lane, from the distance to the pieces of w * t.
module stn_snr_tap (
    clk,
    center_s1,
    tap_s1,
    tap_s12,
    rcp_s6,
    scale_s8,
    round_s8,
    range_s9,
    range_top_s11,
    spatial_s11,
    weight_s12,
    piece_top_s13,
    piece_bottom_s13
);

    `include "stn_consts.vh"

    // WIDTHS
    localparam RATIO_INDEX_W = 12;
    localparam RANGE_W = 12;  // range weight WR, up to 16 * 255
    localparam WEIGHT_W = SPATIAL_WW + RANGE_W;
    localparam WEIGHT_SPLIT = 10;  // w * t as two 10 x 12 products
    localparam WEIGHT_TOP_W = WEIGHT_W - WEIGHT_SPLIT;
    localparam PIECE_TOP_W = WEIGHT_TOP_W + PIX_W;
    localparam PIECE_BOTTOM_W = WEIGHT_SPLIT + PIX_W;
    localparam RANGE_SHIFT = 4;
    localparam SCALE_W = 3;  // msb(sigma) - 4
    localparam ROUND_W = 1 << SCALE_W;
    localparam DR_SPLIT = RCP_OUT_W / 2;  // d * r as d * r[17:9] and d * r[8:0]
    localparam DR_HIGH_W = PIX_W + RCP_OUT_W - DR_SPLIT;
    localparam DR_LOW_W = PIX_W + DR_SPLIT;
    localparam DR_DROP = 6;  // bits below the least rounding bit
    localparam DR_KEEP_W = DR_LOW_W - DR_DROP;
    localparam DR_SUM_W = DR_HIGH_W + DR_SPLIT - DR_DROP;  // floor(d * r / 64) + 2^(msb - 4)

    // STAGES (clocks after the filter input)
    localparam S_DIST = 2;
    localparam S_SIGMA = 1 + LUT_LAT;
    localparam S_RCP = S_SIGMA + RECIP_LAT;
    localparam S_COPY = S_RCP + 1;

    // PORTS
    input wire clk;
    input wire [PIX_W-1:0] center_s1;
    input wire [PIX_W-1:0] tap_s1;
    input wire [PIX_W-1:0] tap_s12;
    input wire [RCP_OUT_W-1:0] rcp_s6;
    input wire [SCALE_W-1:0] scale_s8;
    input wire [ROUND_W-1:0] round_s8;
    input wire [RANGE_N*RANGE_WW-1:0] range_s9;
    input wire [RANGE_W-1:0] range_top_s11;  // 16 * RANGE[16]
    input wire [SPATIAL_WW-1:0] spatial_s11;
    output reg [WEIGHT_W-1:0] weight_s12;
    output reg [PIECE_TOP_W-1:0] piece_top_s13;
    output reg [PIECE_BOTTOM_W-1:0] piece_bottom_s13;

    // DISTANCE
    reg [PIX_W-1:0] dist_s2;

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
    // Each tap multiplies its own registered copy of the reciprocal, so the
    // reciprocal fans out to no more than one product. keep stops synthesis from
    // joining the copies of a lane where the taps are flattened.
    (* keep *)
    reg [RCP_OUT_W-1:0] rcp_s7;

    always @(posedge clk) begin
        rcp_s7 <= rcp_s6;
    end

    // d * r as d * r[17:9] and d * r[8:0], two 12 x 9 products. The low 6 bits of
    // the second lie below the least rounding bit 2^(msb+2) and below the first,
    // so floor(d * r / 64) = 8 * d * r[17:9] + floor(d * r[8:0] / 64).
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ DR_LOW_W-1:0] dr_low_s7 = dist_s7 * rcp_s7[DR_SPLIT-1:0];
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [DR_HIGH_W-1:0] dr_high_s8;
    reg  [DR_KEEP_W-1:0] dr_low_s8;

    always @(posedge clk) begin
        dr_high_s8 <= dist_s7 * rcp_s7[RCP_OUT_W-1:DR_SPLIT];
        dr_low_s8  <= dr_low_s7[DR_LOW_W-1:DR_DROP];
    end

    // (d * r + 2^(msb+2)) >> (msb+3) = (floor(d * r / 64) + 2^s) >> (s+1) with
    // s = msb - 4. The ratio is below 2^22, so the sum never wraps.
    wire [DR_SUM_W-1:0] dr_sum_s8 = {dr_high_s8, {(DR_SPLIT - DR_DROP) {1'b0}}} +
        {{(DR_SUM_W - DR_KEEP_W) {1'b0}}, dr_low_s8} + {{(DR_SUM_W - ROUND_W) {1'b0}}, round_s8};
    wire [DR_SUM_W-1:0] ratio_s8 = (dr_sum_s8 >> 1) >> scale_s8;
    reg [RATIO_INDEX_W-1:0] ratio_s9;
    reg saturated_s9;

    always @(posedge clk) begin
        ratio_s9     <= ratio_s8[RATIO_INDEX_W-1:0];
        saturated_s9 <= |ratio_s8[DR_SUM_W-1:RATIO_INDEX_W];
    end

    // RANGE WEIGHT
    // The table is read at the low 12 bits of any ratio, and its value is
    // replaced by 16 * RANGE[16] from ratio 4096 on.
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

    // WEIGHT
    wire [RANGE_W-1:0] range_pick_s11 = saturated_s11 ? range_top_s11 : range_weight_s11;

    always @(posedge clk) begin
        weight_s12 <= spatial_s11 * range_pick_s11;
    end

    // W * T PIECES
    always @(posedge clk) begin
        piece_top_s13    <= weight_s12[WEIGHT_W-1:WEIGHT_SPLIT] * tap_s12;
        piece_bottom_s13 <= weight_s12[WEIGHT_SPLIT-1:0] * tap_s12;
    end

endmodule
