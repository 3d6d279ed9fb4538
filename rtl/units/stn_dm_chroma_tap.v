// One tap of the chroma filter: distance, ratio, range weight, weight and weighted differences.
module stn_dm_chroma_tap #(
    parameter CENTER = 0
) (
    clk,
    tap_cr_s4,
    tap_cb_s4,
    center_cr_s4,
    center_cb_s4,
    rcp_s6,
    msb_s6,
    range_s8,
    spatial_s9,
    tap_cr_s11,
    tap_cb_s11,
    weight_s11,
    cr_top_s12,
    cr_bottom_s12,
    cb_top_s12,
    cb_bottom_s12
);

    `include "stn_dm_consts.vh"

    // WIDTHS
    localparam RATIO_OUT_W = DM_CDIST_W + 11 - DM_CDIST_SHIFT;
    localparam INDEX_W = 12;
    localparam RANGE_W = 12;  // range weight WR, up to 16 * 255
    localparam RANGE_SHIFT = 4;
    localparam WEIGHT_W = DM_CSW_WW + RANGE_W;
    localparam WEIGHT_SPLIT = WEIGHT_W / 2;  // w * (C + 16384) as two 10 x 15 products
    localparam WEIGHT_TOP_W = WEIGHT_W - WEIGHT_SPLIT;
    localparam PIECE_TOP_W = WEIGHT_TOP_W + DM_DIFF_W;
    localparam PIECE_BOTTOM_W = WEIGHT_SPLIT + DM_DIFF_W;
    localparam ABS_W = DM_DIFF_W;  // |dCr| is at most 32760

    localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;

    // PORTS
    input wire clk;
    input wire [DM_DIFF_W-1:0] tap_cr_s4;
    input wire [DM_DIFF_W-1:0] tap_cb_s4;
    input wire [DM_DIFF_W-1:0] center_cr_s4;
    input wire [DM_DIFF_W-1:0] center_cb_s4;
    input wire [RCP_OUT_W-1:0] rcp_s6;
    input wire [MSB_W-1:0] msb_s6;
    input wire [DM_CRANGE_N*DM_CRANGE_WW-1:0] range_s8;
    input wire [DM_CSW_WW-1:0] spatial_s9;
    input wire [DM_DIFF_W-1:0] tap_cr_s11;
    input wire [DM_DIFF_W-1:0] tap_cb_s11;
    output reg [WEIGHT_W-1:0] weight_s11;
    output reg [PIECE_TOP_W-1:0] cr_top_s12;
    output reg [PIECE_BOTTOM_W-1:0] cr_bottom_s12;
    output reg [PIECE_TOP_W-1:0] cb_top_s12;
    output reg [PIECE_BOTTOM_W-1:0] cb_bottom_s12;

    // DISTANCE
    wire signed [DM_DIFF_W:0] diff_cr_s4 = $signed(
        {tap_cr_s4[DM_DIFF_W-1], tap_cr_s4}
    ) - $signed(
        {center_cr_s4[DM_DIFF_W-1], center_cr_s4}
    );
    wire signed [DM_DIFF_W:0] diff_cb_s4 = $signed(
        {tap_cb_s4[DM_DIFF_W-1], tap_cb_s4}
    ) - $signed(
        {center_cb_s4[DM_DIFF_W-1], center_cb_s4}
    );
    // Both values lie in -16380..16380, so the magnitude of their difference fits 15 bits.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DM_DIFF_W:0] abs_cr_s4 = diff_cr_s4[DM_DIFF_W] ? -diff_cr_s4 : diff_cr_s4;
    wire [DM_DIFF_W:0] abs_cb_s4 = diff_cb_s4[DM_DIFF_W] ? -diff_cb_s4 : diff_cb_s4;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ABS_W-1:0] abs_cr_s5;
    reg [ABS_W-1:0] abs_cb_s5;
    reg [DM_CDIST_W-1:0] dist_s6;

    always @(posedge clk) begin
        abs_cr_s5 <= abs_cr_s4[ABS_W-1:0];
        abs_cb_s5 <= abs_cb_s4[ABS_W-1:0];
        dist_s6   <= {1'b0, abs_cr_s5} + {1'b0, abs_cb_s5};
    end

    // RATIO
    wire [RATIO_OUT_W-1:0] ratio_s8;

    stn_ratio #(
        .DIFF_W   (DM_CDIST_W),
        .PRE_SHIFT(DM_CDIST_SHIFT),
        .RATIO_W  (RATIO_OUT_W)
    ) u_ratio (
        .clk(clk),
        .d  (dist_s6),
        .rcp(rcp_s6),
        .msb(msb_s6),
        .v  (ratio_s8)
    );

    // RANGE WEIGHT
    // Knot 16 is zero, and a ratio of 4096 or more gives no weight.
    wire [INDEX_W-1:0] index_s8 = ratio_s8[INDEX_W-1:0];
    wire far_s8 = |ratio_s8[RATIO_OUT_W-1:INDEX_W];
    wire [(DM_CRANGE_N+1)*DM_CRANGE_WW-1:0] knots_s8 = {{DM_CRANGE_WW{1'b0}}, range_s8};
    wire [RANGE_W-1:0] range_weight_s10;
    reg far_s9;

    stn_lut_interp #(
        .ENTRY_W    (DM_CRANGE_WW),
        .OUT_W      (RANGE_W),
        .ROUND_SHIFT(RANGE_SHIFT)
    ) u_range (
        .clk     (clk),
        .table_in(knots_s8),
        .index   (index_s8),
        .value   (range_weight_s10)
    );

    // WEIGHT
    // A far tap zeroes its own copy of the spatial weight a clock ahead, so the
    // weight product starts from registers with no select in front.
    reg [DM_CSW_WW-1:0] spatial_s10;

    always @(posedge clk) begin
        far_s9      <= far_s8;
        spatial_s10 <= far_s9 ? {DM_CSW_WW{1'b0}} : spatial_s9;
    end

    wire [WEIGHT_W-1:0] product_s10 = spatial_s10 * range_weight_s10;
    wire [WEIGHT_W-1:0] weight_s10;

    generate
        if (CENTER != 0) begin : g_center
            // The center weight is at least one, so the weight sum is never zero.
            wire none_s10 = (spatial_s10 == {DM_CSW_WW{1'b0}}) || (range_weight_s10 == {RANGE_W{1'b0}});

            assign weight_s10 = none_s10 ? WEIGHT_ONE : product_s10;
        end else begin : g_plain
            assign weight_s10 = product_s10;
        end
    endgenerate

    // WEIGHT COPIES
    // Each product reads its own registered copy of its half of the weight, and the
    // output copy feeds only the weight sum, so no weight bit drives more than one
    // product. keep stops synthesis from joining the copies.
    (* keep *)
    reg [WEIGHT_TOP_W-1:0] cr_weight_top_s11;
    (* keep *)
    reg [WEIGHT_SPLIT-1:0] cr_weight_bottom_s11;
    (* keep *)
    reg [WEIGHT_TOP_W-1:0] cb_weight_top_s11;
    (* keep *)
    reg [WEIGHT_SPLIT-1:0] cb_weight_bottom_s11;

    always @(posedge clk) begin
        weight_s11           <= weight_s10;
        cr_weight_top_s11    <= weight_s10[WEIGHT_W-1:WEIGHT_SPLIT];
        cr_weight_bottom_s11 <= weight_s10[WEIGHT_SPLIT-1:0];
        cb_weight_top_s11    <= weight_s10[WEIGHT_W-1:WEIGHT_SPLIT];
        cb_weight_bottom_s11 <= weight_s10[WEIGHT_SPLIT-1:0];
    end

    // WEIGHTED DIFFERENCES
    // The differences enter offset by 16384 (sign bit inverted), so every product and
    // sum is unsigned. The pixel takes 16384 * SW off the sums.
    wire [DM_DIFF_W-1:0] cr_offset_s11 = {~tap_cr_s11[DM_DIFF_W-1], tap_cr_s11[DM_DIFF_W-2:0]};
    wire [DM_DIFF_W-1:0] cb_offset_s11 = {~tap_cb_s11[DM_DIFF_W-1], tap_cb_s11[DM_DIFF_W-2:0]};

    always @(posedge clk) begin
        cr_top_s12    <= cr_weight_top_s11 * cr_offset_s11;
        cr_bottom_s12 <= cr_weight_bottom_s11 * cr_offset_s11;
        cb_top_s12    <= cb_weight_top_s11 * cb_offset_s11;
        cb_bottom_s12 <= cb_weight_bottom_s11 * cb_offset_s11;
    end

endmodule
