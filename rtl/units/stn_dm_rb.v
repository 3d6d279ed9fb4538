// Red and blue color differences from the raw and green planes, P pixels per beat.
module stn_dm_rb #(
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
    rb_valid,
    rb_data,
    rb_ctx,
    rb_sof,
    rb_eol,
    rb_eof,
    rb_flag
);

    `include "stn_dm_defs.vh"

    // WINDOW
    localparam ROWS = 2 * DM_RB_HALF + 1;
    localparam ROW_W = DM_INTERP_BEAT_W;
    localparam REACH = 1;  // columns either side of a pixel
    localparam EXT_COLS = DM_PPC + 2 * REACH;
    localparam EXT_N = ROWS * EXT_COLS;
    localparam TOP = 0;
    localparam MID = 1;
    localparam BOT = 2;

    // WIDTHS
    localparam EIGHTHS = 3;
    localparam RAW_DIFF_W = PIX_W + 1;  // signed I - I
    localparam LAP_W = PIX_W + 2;  // signed 2 G - G - G
    localparam D8_W = DM_DIFF_W + 1;  // signed 8 I - G8
    localparam PAIR_W = D8_W + 1;  // signed sum of two differences
    localparam QUAD_W = PAIR_W + 1;  // signed sum of four

    // STAGES (clocks after ring_valid)
    localparam S_IN = 1;
    localparam S_CUR = S_IN + 1;  // the next beat of the row is in S_IN
    localparam S_WIN = S_CUR + 1;
    localparam S_DIFF = S_WIN + 1;
    localparam S_GRAD = S_DIFF + 1;
    localparam S_CMP = S_GRAD + 1;
    localparam S_OUT = S_CMP + 1;
    localparam LATENCY = S_OUT;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    input wire ring_valid;
    input wire [DM_RB_WIN_W-1:0] ring_data;
    input wire ring_ctx;
    input wire ring_sof;
    input wire ring_sol;
    input wire ring_eol;
    input wire ring_eof;
    input wire ring_flag;
    input wire ring_odd;
    output wire rb_valid;
    output wire [DM_CHROMA_BEAT_W-1:0] rb_data;
    output wire rb_ctx;
    output wire rb_sof;
    output wire rb_eol;
    output wire rb_eof;
    output wire rb_flag;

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
        .out_valid(rb_valid),
        .out_ctx  (rb_ctx),
        .out_sof  (rb_sof),
        .out_eol  (rb_eol),
        .out_eof  (rb_eof),
        .out_flag (rb_flag)
    );

    // BEAT REGISTERS
    reg [ROWS*ROW_W-1:0] data_s1;
    reg [ROWS*ROW_W-1:0] data_s2;
    reg [ROWS*DM_INTERP_PW-1:0] left_edge;  // last column of the beat before data_s2

    // HORIZONTAL WINDOW
    // Columns -1..P of every row, relative to the beat. Past the row ends the
    // mirror mx() picks column 1 or P-2 of the beat itself.
    wire [EXT_N*DM_INTERP_PW-1:0] ext_win;

    genvar row;
    genvar col;
    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            wire [ROW_W-1:0] cur = data_s2[row*ROW_W+:ROW_W];
            wire [DM_INTERP_PW-1:0] next_first = data_s1[row*ROW_W+:DM_INTERP_PW];
            wire [DM_INTERP_PW-1:0] left_mirror = cur[1*DM_INTERP_PW+:DM_INTERP_PW];
            wire [DM_INTERP_PW-1:0] right_mirror = cur[(DM_PPC-2)*DM_INTERP_PW+:DM_INTERP_PW];

            always @(posedge clk) begin
                left_edge[row*DM_INTERP_PW+:DM_INTERP_PW] <= cur[(DM_PPC-1)*DM_INTERP_PW+:DM_INTERP_PW];
            end

            assign ext_win[(row*EXT_COLS)*DM_INTERP_PW+:DM_INTERP_PW] =
                sol_s2 ? left_mirror : left_edge[row*DM_INTERP_PW+:DM_INTERP_PW];
            assign ext_win[(row*EXT_COLS+REACH)*DM_INTERP_PW+:ROW_W] = cur;
            assign ext_win[(row*EXT_COLS+EXT_COLS-1)*DM_INTERP_PW+:DM_INTERP_PW] = eol_s2 ? right_mirror : next_first;
        end
    endgenerate

    always @(posedge clk) begin
        data_s1 <= ring_data;
        data_s2 <= data_s1;
    end

    reg [EXT_N*DM_INTERP_PW-1:0] ext_s3;

    always @(posedge clk) begin
        ext_s3 <= ext_win;
    end

    // COLOR DIFFERENCES AND ROUNDED GREEN
    // D8 = 8 I - G8 at every window position. Only the R and B positions are
    // read. The rounded green feeds the diagonal gradients and the output.
    reg  [ EXT_N*D8_W-1:0] diff_s4;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [EXT_N*PIX_W-1:0] green_win;  // the middle row's outer columns go unread
    /* verilator lint_on UNUSEDSIGNAL */

    generate
        for (col = 0; col < EXT_N; col = col + 1) begin : g_diff
            wire [  PIX_W-1:0] raw = ext_s3[col*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
            wire [DM_G8_W-1:0] green8 = ext_s3[col*DM_INTERP_PW+DM_IG_LSB+:DM_G8_W];

            // G8 never exceeds 8 * 4095, so the rounding cannot carry out.
            assign green_win[col*PIX_W+:PIX_W] = green8[DM_G8_W-1:EIGHTHS] + {{(PIX_W - 1) {1'b0}}, green8[EIGHTHS-1]};

            always @(posedge clk) begin
                diff_s4[col*D8_W+:D8_W] <= {1'b0, raw, {EIGHTHS{1'b0}}} - {1'b0, green8};
            end
        end
    endgenerate

    // PIXELS
    genvar px;
    generate
        for (px = 0; px < DM_PPC; px = px + 1) begin : g_pixel
            localparam C = px + REACH;
            localparam [0:0] COL_ODD = (px % 2 == 1);
            localparam NW = TOP * EXT_COLS + C - 1;
            localparam NE = TOP * EXT_COLS + C + 1;
            localparam SW = BOT * EXT_COLS + C - 1;
            localparam SE = BOT * EXT_COLS + C + 1;
            localparam N = TOP * EXT_COLS + C;
            localparam S = BOT * EXT_COLS + C;
            localparam W = MID * EXT_COLS + C - 1;
            localparam E = MID * EXT_COLS + C + 1;
            localparam O = MID * EXT_COLS + C;

            // SITE COLOR
            // The pixel is R or B where the row and column parities, each taken
            // against the phase, agree. Red rows are those of the phase's R site.
            reg chroma_s3;
            reg red_row_s3;

            always @(posedge clk) begin
                chroma_s3  <= (odd_s2 ^ phase_s2[1]) == (COL_ODD ^ phase_s2[0]);
                red_row_s3 <= odd_s2 == phase_s2[1];
            end

            // DIAGONAL DIFFERENCES
            wire [PIX_W-1:0] raw_nw = ext_s3[NW*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
            wire [PIX_W-1:0] raw_ne = ext_s3[NE*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
            wire [PIX_W-1:0] raw_sw = ext_s3[SW*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
            wire [PIX_W-1:0] raw_se = ext_s3[SE*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
            wire [PIX_W-1:0] green_nw = green_win[NW*PIX_W+:PIX_W];
            wire [PIX_W-1:0] green_ne = green_win[NE*PIX_W+:PIX_W];
            wire [PIX_W-1:0] green_sw = green_win[SW*PIX_W+:PIX_W];
            wire [PIX_W-1:0] green_se = green_win[SE*PIX_W+:PIX_W];
            wire [PIX_W-1:0] green_o = green_win[O*PIX_W+:PIX_W];

            reg [RAW_DIFF_W-1:0] raw_d1_s4;
            reg [RAW_DIFF_W-1:0] raw_d2_s4;
            reg [LAP_W-1:0] lap_d1_s4;
            reg [LAP_W-1:0] lap_d2_s4;
            reg [PIX_W-1:0] green_s4;
            reg chroma_s4;
            reg red_row_s4;

            always @(posedge clk) begin
                raw_d1_s4  <= {1'b0, raw_nw} - {1'b0, raw_se};
                raw_d2_s4  <= {1'b0, raw_ne} - {1'b0, raw_sw};
                lap_d1_s4  <= {1'b0, green_o, 1'b0} - {2'b00, green_nw} - {2'b00, green_se};
                lap_d2_s4  <= {1'b0, green_o, 1'b0} - {2'b00, green_ne} - {2'b00, green_sw};
                green_s4   <= green_o;
                chroma_s4  <= chroma_s3;
                red_row_s4 <= red_row_s3;
            end

            // GRADIENTS AND SUMS
            wire [D8_W-1:0] diff_nw = diff_s4[NW*D8_W+:D8_W];
            wire [D8_W-1:0] diff_ne = diff_s4[NE*D8_W+:D8_W];
            wire [D8_W-1:0] diff_sw = diff_s4[SW*D8_W+:D8_W];
            wire [D8_W-1:0] diff_se = diff_s4[SE*D8_W+:D8_W];
            wire [D8_W-1:0] diff_n = diff_s4[N*D8_W+:D8_W];
            wire [D8_W-1:0] diff_s = diff_s4[S*D8_W+:D8_W];
            wire [D8_W-1:0] diff_w = diff_s4[W*D8_W+:D8_W];
            wire [D8_W-1:0] diff_e = diff_s4[E*D8_W+:D8_W];
            wire [D8_W-1:0] diff_o = diff_s4[O*D8_W+:D8_W];

            wire [RAW_DIFF_W-1:0] raw_d1_neg = -raw_d1_s4;
            wire [RAW_DIFF_W-1:0] raw_d2_neg = -raw_d2_s4;
            wire [LAP_W-1:0] lap_d1_neg = -lap_d1_s4;
            wire [LAP_W-1:0] lap_d2_neg = -lap_d2_s4;
            wire [RAW_DIFF_W-1:0] raw_d1_mag = raw_d1_s4[RAW_DIFF_W-1] ? raw_d1_neg : raw_d1_s4;
            wire [RAW_DIFF_W-1:0] raw_d2_mag = raw_d2_s4[RAW_DIFF_W-1] ? raw_d2_neg : raw_d2_s4;
            wire [LAP_W-1:0] lap_d1_mag = lap_d1_s4[LAP_W-1] ? lap_d1_neg : lap_d1_s4;
            wire [LAP_W-1:0] lap_d2_mag = lap_d2_s4[LAP_W-1] ? lap_d2_neg : lap_d2_s4;

            reg [DM_GRAD_W-1:0] grad_d1_s5;
            reg [DM_GRAD_W-1:0] grad_d2_s5;
            reg [PAIR_W-1:0] sum_d1_s5;
            reg [PAIR_W-1:0] sum_d2_s5;
            /* verilator lint_off UNUSEDSIGNAL */
            reg [PAIR_W-1:0] sum_h_s5;
            reg [PAIR_W-1:0] sum_v_s5;
            /* verilator lint_on UNUSEDSIGNAL */
            reg [DM_DIFF_W-1:0] own_s5;
            reg [PIX_W-1:0] green_s5;
            reg chroma_s5;
            reg red_row_s5;
            reg [DM_GRAD_W-1:0] thr_s5;

            always @(posedge clk) begin
                grad_d1_s5 <= {1'b0, raw_d1_mag} + lap_d1_mag;
                grad_d2_s5 <= {1'b0, raw_d2_mag} + lap_d2_mag;
                sum_d1_s5  <= {diff_nw[D8_W-1], diff_nw} + {diff_se[D8_W-1], diff_se};
                sum_d2_s5  <= {diff_ne[D8_W-1], diff_ne} + {diff_sw[D8_W-1], diff_sw};
                sum_h_s5   <= {diff_w[D8_W-1], diff_w} + {diff_e[D8_W-1], diff_e};
                sum_v_s5   <= {diff_n[D8_W-1], diff_n} + {diff_s[D8_W-1], diff_s};
                own_s5     <= diff_o[D8_W-1:1] + {{(DM_DIFF_W - 1) {1'b0}}, diff_o[0]};
                green_s5   <= green_s4;
                chroma_s5  <= chroma_s4;
                red_row_s5 <= red_row_s4;
                thr_s5     <= thr_s4;
            end

            // DIRECTION AND MEANS
            wire [DM_GRAD_W:0] bar_d1 = {1'b0, grad_d1_s5} + {1'b0, thr_s5};
            wire [DM_GRAD_W:0] bar_d2 = {1'b0, grad_d2_s5} + {1'b0, thr_s5};
            // Eighths to quarters of a DN: (s + 2) >> 2 is s >> 2 plus the last
            // dropped bit, and likewise (s + 4) >> 3 for the sum of four.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [QUAD_W-1:0] sum_d = {sum_d1_s5[PAIR_W-1], sum_d1_s5} + {sum_d2_s5[PAIR_W-1], sum_d2_s5};
            /* verilator lint_on UNUSEDSIGNAL */
            wire [DM_DIFF_W-1:0] half_d1 = sum_d1_s5[PAIR_W-1:2] + {{(DM_DIFF_W - 1) {1'b0}}, sum_d1_s5[1]};
            wire [DM_DIFF_W-1:0] half_d2 = sum_d2_s5[PAIR_W-1:2] + {{(DM_DIFF_W - 1) {1'b0}}, sum_d2_s5[1]};
            wire [DM_DIFF_W-1:0] half_h = sum_h_s5[PAIR_W-1:2] + {{(DM_DIFF_W - 1) {1'b0}}, sum_h_s5[1]};
            wire [DM_DIFF_W-1:0] half_v = sum_v_s5[PAIR_W-1:2] + {{(DM_DIFF_W - 1) {1'b0}}, sum_v_s5[1]};
            wire [DM_DIFF_W-1:0] quarter = sum_d[QUAD_W-1:3] + {{(DM_DIFF_W - 1) {1'b0}}, sum_d[2]};

            reg pick_d1_s6;
            reg pick_d2_s6;
            reg [DM_DIFF_W-1:0] mean_d1_s6;
            reg [DM_DIFF_W-1:0] mean_d2_s6;
            reg [DM_DIFF_W-1:0] mean_d_s6;
            reg [DM_DIFF_W-1:0] mean_h_s6;
            reg [DM_DIFF_W-1:0] mean_v_s6;
            reg [DM_DIFF_W-1:0] own_s6;
            reg [PIX_W-1:0] green_s6;
            reg chroma_s6;
            reg red_row_s6;

            always @(posedge clk) begin
                pick_d1_s6 <= bar_d1 < {1'b0, grad_d2_s5};
                pick_d2_s6 <= bar_d2 < {1'b0, grad_d1_s5};
                mean_d1_s6 <= half_d1;
                mean_d2_s6 <= half_d2;
                mean_d_s6  <= quarter;
                mean_h_s6  <= half_h;
                mean_v_s6  <= half_v;
                own_s6     <= own_s5;
                green_s6   <= green_s5;
                chroma_s6  <= chroma_s5;
                red_row_s6 <= red_row_s5;
            end

            // SELECT
            // At an R or B site the own difference comes from the site itself and
            // the other from the diagonals. At a G site the row neighbours give the
            // color of the row and the column neighbours the other.
            wire [DM_DIFF_W-1:0] diagonal = pick_d1_s6 ? mean_d1_s6 : pick_d2_s6 ? mean_d2_s6 : mean_d_s6;
            wire [DM_DIFF_W-1:0] red_diff = chroma_s6 ? (red_row_s6 ? own_s6 : diagonal) :
                (red_row_s6 ? mean_h_s6 : mean_v_s6);
            wire [DM_DIFF_W-1:0] blue_diff = chroma_s6 ? (red_row_s6 ? diagonal : own_s6) :
                (red_row_s6 ? mean_v_s6 : mean_h_s6);

            reg [DM_CHROMA_PW-1:0] pixel_s7;

            always @(posedge clk) begin
                pixel_s7 <= {blue_diff, red_diff, green_s6};
            end

            assign rb_data[px*DM_CHROMA_PW+:DM_CHROMA_PW] = pixel_s7;
        end
    endgenerate

endmodule
