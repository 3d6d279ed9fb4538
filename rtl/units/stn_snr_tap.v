// One tap of a spatial filter lane, from the distance to the pieces of w * t.
module stn_snr_tap (
    clk,
    center_s1,
    tap_s1,
    tap_s12,
    rcp_s6,
    msb_s6,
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
    input wire [MSB_W-1:0] msb_s6;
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

    // SIGMA COPIES
    // Every tap registers its own copy of the reciprocal and its msb, so neither
    // drives more than one ratio cell. keep stops synthesis from joining the
    // copies of a lane where the taps are flattened.
    (* keep *)
    reg [RCP_OUT_W-1:0] rcp_s7;
    (* keep *)
    reg [MSB_W-1:0] msb_s7;

    always @(posedge clk) begin
        rcp_s7 <= rcp_s6;
        msb_s7 <= msb_s6;
    end

    // RATIO
    wire [RATIO_W-1:0] ratio_s9;

    stn_ratio u_ratio (
        .clk(clk),
        .d  (dist_s7),
        .rcp(rcp_s7),
        .msb(msb_s7),
        .v  (ratio_s9)
    );

    wire saturated_s9 = |ratio_s9[RATIO_W-1:RATIO_INDEX_W];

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
        .index   (ratio_s9[RATIO_INDEX_W-1:0]),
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
