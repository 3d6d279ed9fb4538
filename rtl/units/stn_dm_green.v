// Edge-directed green interpolation of the raw window, P pixels per beat.
module stn_dm_green #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ring_valid,
    ring_data,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_flag,
    ring_odd,
    green_valid,
    green_data,
    green_ctx,
    green_sof,
    green_eol,
    green_eof,
    green_flag,
    green_stat_valid,
    green_stat_ctx,
    green_stat_h,
    green_stat_v
);

    `include "stn_dm_defs.vh"

    // WINDOW
    localparam ROWS = 2 * DM_GREEN_HALF + 1;
    localparam ROW_W = DM_RAW_BEAT_W;
    localparam REACH = 2;  // columns either side of a pixel
    localparam EXT_COLS = DM_PPC + 2 * REACH;

    // WIDTHS
    localparam DIFF_W = PIX_W + 1;  // signed I(x-1) - I(x+1)
    localparam PAIR_W = PIX_W + 1;  // I(x-1) + I(x+1)
    localparam LAP_W = PIX_W + 2;  // signed second difference
    localparam EST_W = PIX_W + 4;  // signed, four times the estimate
    localparam SUM_W = EST_W + 1;  // signed, eight times the estimate
    localparam EIGHTHS = 3;

    localparam [DM_G8_W-1:0] G8_MAX = {{PIX_W{1'b1}}, {EIGHTHS{1'b0}}};

    // STAGES (clocks after ring_valid)
    localparam S_IN = 1;
    localparam S_CUR = S_IN + 1;  // the next beat of the row is in S_IN
    localparam S_WIN = S_CUR + 1;
    localparam S_LAP = S_WIN + 1;
    localparam S_GRAD = S_LAP + 1;
    localparam S_CMP = S_GRAD + 1;
    localparam S_OUT = S_CMP + 1;
    localparam LATENCY = S_OUT;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    input wire ring_valid;
    input wire [DM_GREEN_WIN_W-1:0] ring_data;
    input wire ring_ctx;
    input wire ring_sof;
    input wire ring_sol;
    input wire ring_eol;
    input wire ring_eof;
    input wire ring_flag;
    input wire ring_odd;
    output wire green_valid;
    output wire [DM_INTERP_BEAT_W-1:0] green_data;
    output wire green_ctx;
    output wire green_sof;
    output wire green_eol;
    output wire green_eof;
    output wire green_flag;
    output wire green_stat_valid;
    output wire green_stat_ctx;
    output wire [DM_PPC-1:0] green_stat_h;
    output wire [DM_PPC-1:0] green_stat_v;

    // FRAMING AND CONTEXT FIELDS
    wire sol_s2;
    wire eol_s2;
    wire odd_s2;
    wire [1:0] phase_s2;
    wire [DM_GRAD_W-1:0] thr_s4;

    stn_dm_stage_side #(
        .LATENCY(LATENCY)
    ) u_side (
        .clk      (clk),
        .rst_n    (rst_n),
        .regs_cfg (regs_cfg),
        .in_valid (ring_valid),
        .in_ctx   (ring_ctx),
        .in_sof   (ring_sof),
        .in_sol   (ring_sol),
        .in_eol   (ring_eol),
        .in_eof   (ring_eof),
        .in_flag  (ring_flag),
        .in_odd   (ring_odd),
        .sol_s2   (sol_s2),
        .eol_s2   (eol_s2),
        .odd_s2   (odd_s2),
        .phase_s2 (phase_s2),
        .thr_s4   (thr_s4),
        .out_valid(green_valid),
        .out_ctx  (green_ctx),
        .out_sof  (green_sof),
        .out_eol  (green_eol),
        .out_eof  (green_eof),
        .out_flag (green_flag)
    );

    assign green_stat_valid = green_valid;
    assign green_stat_ctx   = green_ctx;

    // BEAT REGISTERS
    reg [ROWS*ROW_W-1:0] data_s1;
    reg [ROWS*ROW_W-1:0] data_s2;
    reg [REACH*PIX_W-1:0] left_tail;  // last columns of the beat before data_s2

    wire [ROW_W-1:0] cur_center = data_s2[DM_GREEN_HALF*ROW_W+:ROW_W];
    wire [REACH*PIX_W-1:0] next_head = data_s1[DM_GREEN_HALF*ROW_W+:REACH*PIX_W];

    always @(posedge clk) begin
        data_s1   <= ring_data;
        data_s2   <= data_s1;
        left_tail <= cur_center[(DM_PPC-REACH)*PIX_W+:REACH*PIX_W];
    end

    // HORIZONTAL WINDOW
    // Columns -REACH..P+REACH-1 of the center row, relative to the beat. Past the
    // row ends the mirror mx() picks another column of the same span, which for
    // P = 2 lies in the neighbouring beat.
    wire [EXT_COLS*PIX_W-1:0] span = {next_head, cur_center, left_tail};
    wire [EXT_COLS*PIX_W-1:0] ext_row;

    genvar col;
    generate
        for (col = 0; col < EXT_COLS; col = col + 1) begin : g_ext
            localparam integer REL = col - REACH;
            localparam integer MIRROR = (REL < 0) ? -REL : 2 * (DM_PPC - 1) - REL;
            wire [PIX_W-1:0] plain = span[(REL+REACH)*PIX_W+:PIX_W];

            if (REL < 0) begin : g_left
                wire [PIX_W-1:0] mirrored = span[(MIRROR+REACH)*PIX_W+:PIX_W];
                assign ext_row[col*PIX_W+:PIX_W] = sol_s2 ? mirrored : plain;
            end else if (REL >= DM_PPC) begin : g_right
                wire [PIX_W-1:0] mirrored = span[(MIRROR+REACH)*PIX_W+:PIX_W];
                assign ext_row[col*PIX_W+:PIX_W] = eol_s2 ? mirrored : plain;
            end else begin : g_inner
                assign ext_row[col*PIX_W+:PIX_W] = plain;
            end
        end
    endgenerate

    reg [EXT_COLS*PIX_W-1:0] ext_s3;
    reg [ROW_W-1:0] above2_s3;
    reg [ROW_W-1:0] above1_s3;
    reg [ROW_W-1:0] below1_s3;
    reg [ROW_W-1:0] below2_s3;

    always @(posedge clk) begin
        ext_s3    <= ext_row;
        above2_s3 <= data_s2[(DM_GREEN_HALF-2)*ROW_W+:ROW_W];
        above1_s3 <= data_s2[(DM_GREEN_HALF-1)*ROW_W+:ROW_W];
        below1_s3 <= data_s2[(DM_GREEN_HALF+1)*ROW_W+:ROW_W];
        below2_s3 <= data_s2[(DM_GREEN_HALF+2)*ROW_W+:ROW_W];
    end

    // PIXELS
    genvar px;
    generate
        for (px = 0; px < DM_PPC; px = px + 1) begin : g_pixel
            localparam C = px + REACH;
            localparam [0:0] COL_ODD = (px % 2 == 1);

            // SITE COLOR
            // R or B where the row and column parities, each taken against the
            // phase, agree.
            reg chroma_s3;

            always @(posedge clk) begin
                chroma_s3 <= (odd_s2 ^ phase_s2[1]) == (COL_ODD ^ phase_s2[0]);
            end

            // SECOND DIFFERENCES AND NEIGHBOUR PAIRS
            wire [PIX_W-1:0] center = ext_s3[C*PIX_W+:PIX_W];
            wire [PIX_W-1:0] left1 = ext_s3[(C-1)*PIX_W+:PIX_W];
            wire [PIX_W-1:0] left2 = ext_s3[(C-2)*PIX_W+:PIX_W];
            wire [PIX_W-1:0] right1 = ext_s3[(C+1)*PIX_W+:PIX_W];
            wire [PIX_W-1:0] right2 = ext_s3[(C+2)*PIX_W+:PIX_W];
            wire [PIX_W-1:0] up1 = above1_s3[px*PIX_W+:PIX_W];
            wire [PIX_W-1:0] up2 = above2_s3[px*PIX_W+:PIX_W];
            wire [PIX_W-1:0] down1 = below1_s3[px*PIX_W+:PIX_W];
            wire [PIX_W-1:0] down2 = below2_s3[px*PIX_W+:PIX_W];

            reg [LAP_W-1:0] lap_h_s4;
            reg [LAP_W-1:0] lap_v_s4;
            reg [DIFF_W-1:0] diff_h_s4;
            reg [DIFF_W-1:0] diff_v_s4;
            reg [PAIR_W-1:0] pair_h_s4;
            reg [PAIR_W-1:0] pair_v_s4;
            reg [PIX_W-1:0] center_s4;
            reg chroma_s4;

            always @(posedge clk) begin
                lap_h_s4  <= {1'b0, center, 1'b0} - {2'b00, left2} - {2'b00, right2};
                lap_v_s4  <= {1'b0, center, 1'b0} - {2'b00, up2} - {2'b00, down2};
                diff_h_s4 <= {1'b0, left1} - {1'b0, right1};
                diff_v_s4 <= {1'b0, up1} - {1'b0, down1};
                pair_h_s4 <= {1'b0, left1} + {1'b0, right1};
                pair_v_s4 <= {1'b0, up1} + {1'b0, down1};
                center_s4 <= center;
                chroma_s4 <= chroma_s3;
            end

            // GRADIENTS AND ESTIMATES
            wire [DIFF_W-1:0] diff_h_neg = -diff_h_s4;
            wire [DIFF_W-1:0] diff_v_neg = -diff_v_s4;
            wire [LAP_W-1:0] lap_h_neg = -lap_h_s4;
            wire [LAP_W-1:0] lap_v_neg = -lap_v_s4;
            wire [DIFF_W-1:0] diff_h_mag = diff_h_s4[DIFF_W-1] ? diff_h_neg : diff_h_s4;
            wire [DIFF_W-1:0] diff_v_mag = diff_v_s4[DIFF_W-1] ? diff_v_neg : diff_v_s4;
            wire [LAP_W-1:0] lap_h_mag = lap_h_s4[LAP_W-1] ? lap_h_neg : lap_h_s4;
            wire [LAP_W-1:0] lap_v_mag = lap_v_s4[LAP_W-1] ? lap_v_neg : lap_v_s4;

            reg [DM_GRAD_W-1:0] grad_h_s5;
            reg [DM_GRAD_W-1:0] grad_v_s5;
            reg [EST_W-1:0] est_h_s5;
            reg [EST_W-1:0] est_v_s5;
            reg [PIX_W-1:0] center_s5;
            reg chroma_s5;
            reg [DM_GRAD_W-1:0] thr_s5;

            always @(posedge clk) begin
                grad_h_s5 <= {1'b0, diff_h_mag} + lap_h_mag;
                grad_v_s5 <= {1'b0, diff_v_mag} + lap_v_mag;
                est_h_s5  <= {2'b00, pair_h_s4, 1'b0} + {{(EST_W - LAP_W) {lap_h_s4[LAP_W-1]}}, lap_h_s4};
                est_v_s5  <= {2'b00, pair_v_s4, 1'b0} + {{(EST_W - LAP_W) {lap_v_s4[LAP_W-1]}}, lap_v_s4};
                center_s5 <= center_s4;
                chroma_s5 <= chroma_s4;
                thr_s5    <= thr_s4;
            end

            // DIRECTION
            wire [DM_GRAD_W:0] bar_h = {1'b0, grad_h_s5} + {1'b0, thr_s5};
            wire [DM_GRAD_W:0] bar_v = {1'b0, grad_v_s5} + {1'b0, thr_s5};

            reg pick_h_s6;
            reg pick_v_s6;
            reg [EST_W-1:0] est_h_s6;
            reg [EST_W-1:0] est_v_s6;
            reg [SUM_W-1:0] mean_s6;
            reg [PIX_W-1:0] center_s6;
            reg chroma_s6;

            always @(posedge clk) begin
                pick_h_s6 <= bar_h < {1'b0, grad_v_s5};
                pick_v_s6 <= bar_v < {1'b0, grad_h_s5};
                est_h_s6  <= est_h_s5;
                est_v_s6  <= est_v_s5;
                mean_s6   <= {est_h_s5[EST_W-1], est_h_s5} + {est_v_s5[EST_W-1], est_v_s5};
                center_s6 <= center_s5;
                chroma_s6 <= chroma_s5;
            end

            // SELECT AND CLAMP
            // Green stays in eighths of a DN. Eight times the largest pixel is the
            // ceiling, so rounding it later never passes the pixel range.
            wire [SUM_W-1:0] sum = pick_h_s6 ? {est_h_s6, 1'b0} : pick_v_s6 ? {est_v_s6, 1'b0} : mean_s6;
            wire [SUM_W-1:0] sum_max = {{(SUM_W - DM_G8_W) {1'b0}}, G8_MAX};
            wire over = $signed(sum) > $signed(sum_max);
            wire [DM_G8_W-1:0] clamped = sum[SUM_W-1] ? {DM_G8_W{1'b0}} : over ? G8_MAX : sum[DM_G8_W-1:0];
            wire [DM_G8_W-1:0] exact = {center_s6, {EIGHTHS{1'b0}}};

            reg [DM_INTERP_PW-1:0] pixel_s7;
            reg stat_h_s7;
            reg stat_v_s7;

            always @(posedge clk) begin
                pixel_s7  <= {chroma_s6 ? clamped : exact, center_s6};
                stat_h_s7 <= chroma_s6 & pick_h_s6;
                stat_v_s7 <= chroma_s6 & pick_v_s6;
            end

            assign green_data[px*DM_INTERP_PW+:DM_INTERP_PW] = pixel_s7;
            assign green_stat_h[px] = stat_h_s7;
            assign green_stat_v[px] = stat_v_s7;
        end
    endgenerate

endmodule
