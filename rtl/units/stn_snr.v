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
    localparam TAP_PITCH = 2;  // same-color neighbours
    localparam CENTER_ROW = 2;
    localparam CENTER_COL = 4;

    // WIDTHS
    localparam RANGE_W = 12;
    localparam RANGE_TOP_SHIFT = 4;

    // STAGES (clocks after the input)
    localparam S_IN = 1;
    localparam S_SIGMA = S_IN + LUT_LAT;
    localparam S_RCP = S_SIGMA + RECIP_LAT;
    localparam S_COPY = S_RCP + 1;
    localparam S_RATIO = S_COPY + RATIO_LAT;
    localparam S_RANGE = S_RATIO + LUT_LAT;
    localparam S_WEIGHT = S_RANGE + 1;
    localparam S_SUM = S_WEIGHT + $clog2(TAPS);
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
    output wire [FILTERED_BEAT_W-1:0] snr_data;  // 12.4 pixels
    output wire [SIDE_W-1:0] snr_side;

    // VALID
    reg [SNR_LAT-1:0] valid_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {SNR_LAT{1'b0}};
        end else begin
            valid_q <= {valid_q[SNR_LAT-2:0], band_win_valid};
        end
    end

    assign snr_valid = valid_q[SNR_LAT-1];

    // SIDEBAND
    // The context bit of a beat is read from the sideband delay line itself, so
    // no second chain of the same bit is left for synthesis to join.
    reg [SIDE_W-1:0] side_q[S_IN:SNR_LAT];
    integer stage;

    always @(posedge clk) begin
        side_q[S_IN] <= band_win_side;
        for (stage = S_IN + 1; stage <= SNR_LAT; stage = stage + 1) begin
            side_q[stage] <= side_q[stage-1];
        end
    end

    assign snr_side = side_q[SNR_LAT];

    wire ctx_s8 = side_q[S_RATIO-1][SIDE_CTX];
    wire ctx_s10 = side_q[S_RANGE-1][SIDE_CTX];
    wire ctx_s23 = side_q[S_SHIFT-1][SIDE_CTX];

    // WINDOW
    reg [WIN_W-1:0] win_s1;

    always @(posedge clk) begin
        win_s1 <= band_win_data;
    end

    wire [WIN_W-1:0] win_s11;

    stn_snr_delay #(
        .WIDTH(WIN_W),
        .DEPTH(S_WEIGHT - S_IN - 1)
    ) u_win_delay (
        .clk     (clk),
        .data_in (win_s1),
        .data_out(win_s11)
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
        range_s9 <= ctx_s8 ? cfg_ctx1[CFG_RANGE_LSB+:RANGE_N*RANGE_WW] : cfg_ctx0[CFG_RANGE_LSB+:RANGE_N*RANGE_WW];
        range_last_s11 <= ctx_s10 ? cfg_ctx1[CFG_RANGE_LSB+(RANGE_N-1)*RANGE_WW+:RANGE_WW] :
            cfg_ctx0[CFG_RANGE_LSB+(RANGE_N-1)*RANGE_WW+:RANGE_WW];
        enable_s24 <= ctx_s23 ? cfg_ctx1[CFG_SPATIAL_EN] : cfg_ctx0[CFG_SPATIAL_EN];
    end

    // saturated range weight, 16 * RANGE[16]
    wire [RANGE_W-1:0] range_top_s11 = {range_last_s11, {RANGE_TOP_SHIFT{1'b0}}};

    // PIXEL LANES
    wire [FILTERED_BEAT_W-1:0] pixels_core;

    genvar px;
    genvar tap;

    generate
        for (px = 0; px < PPC; px = px + 1) begin : g_pixel
            localparam CENTER = CENTER_ROW * WIN_COLS + CENTER_COL + px;

            // SPATIAL_W, picked for each lane, so that no weight fans out to the
            // products of all the lanes. keep stops synthesis from joining the copies.
            (* keep *)
            reg [SPATIAL_N*SPATIAL_WW-1:0] spatial_s11;

            always @(posedge clk) begin
                spatial_s11 <= ctx_s10 ? cfg_ctx1[CFG_SPATIAL_LSB+:SPATIAL_N*SPATIAL_WW] :
                    cfg_ctx0[CFG_SPATIAL_LSB+:SPATIAL_N*SPATIAL_WW];
            end

            // tap k = 5a + b at window row a, column px + 2b
            wire [TAPS*PIX_W-1:0] taps_s1;
            wire [TAPS*PIX_W-1:0] taps_s11;

            for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
                localparam SPOT = (tap / TAP_SIDE) * WIN_COLS + px + TAP_PITCH * (tap % TAP_SIDE);

                assign taps_s1[tap*PIX_W+:PIX_W]  = win_s1[SPOT*PIX_W+:PIX_W];
                assign taps_s11[tap*PIX_W+:PIX_W] = win_s11[SPOT*PIX_W+:PIX_W];
            end

            // Each lane takes its own copy of its taps for the w * t products, so
            // that a window pixel does not drive the multipliers of two lanes.
            (* keep *)
            reg [TAPS*PIX_W-1:0] taps_s12;
            reg [PIX_W-1:0] center_s12;

            always @(posedge clk) begin
                taps_s12   <= taps_s11;
                center_s12 <= win_s11[CENTER*PIX_W+:PIX_W];
            end

            stn_snr_pixel u_lane (
                .clk          (clk),
                .noise_s1     (noise_s1),
                .center_s1    (win_s1[CENTER*PIX_W+:PIX_W]),
                .taps_s1      (taps_s1),
                .taps_s12     (taps_s12),
                .center_s12   (center_s12),
                .range_s9     (range_s9),
                .range_top_s11(range_top_s11),
                .spatial_s11  (spatial_s11),
                .enable_s24   (enable_s24),
                .pixel_s25    (pixels_core[px*FILTERED_W+:FILTERED_W])
            );
        end
    endgenerate

    // OUTPUT
    generate
        if (PAD > 0) begin : g_pad
            stn_snr_delay #(
                .WIDTH(FILTERED_BEAT_W),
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
