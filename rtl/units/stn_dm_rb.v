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
    localparam NEAR_W = PIX_W + 1;  // signed G - G

    // PAIRS OF SAME-COLOR NEIGHBOURS
    localparam PAIRS = 4;
    localparam PAIR_D1 = 0;  // (y-1, x-1) and (y+1, x+1)
    localparam PAIR_D2 = 1;  // (y-1, x+1) and (y+1, x-1)
    localparam PAIR_H = 2;  // (y, x-1) and (y, x+1)
    localparam PAIR_V = 3;  // (y-1, x) and (y+1, x)
    localparam [PAIR_W-1:0] PAIR_SPLIT = 4096;  // D8 disagreement that splits a pair, 512 DN

    // RAW RANGES OF THE LIMIT
    localparam RANGES = 3;
    localparam RANGE_D = 0;  // the four diagonals
    localparam RANGE_H = 1;
    localparam RANGE_V = 2;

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
    // read. The rounded green feeds the gradients, the pair choices and the output.
    reg  [ EXT_N*D8_W-1:0] diff_s4;
    wire [EXT_N*PIX_W-1:0] green_win;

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
            wire [DM_G8_W-1:0] green8_o = ext_s3[O*DM_INTERP_PW+DM_IG_LSB+:DM_G8_W];

            reg [RAW_DIFF_W-1:0] raw_d1_s4;
            reg [RAW_DIFF_W-1:0] raw_d2_s4;
            reg [LAP_W-1:0] lap_d1_s4;
            reg [LAP_W-1:0] lap_d2_s4;
            reg [PIX_W-1:0] green_s4;
            reg [DM_G8_W-1:0] green8_s4;
            reg chroma_s4;
            reg red_row_s4;

            always @(posedge clk) begin
                raw_d1_s4  <= {1'b0, raw_nw} - {1'b0, raw_se};
                raw_d2_s4  <= {1'b0, raw_ne} - {1'b0, raw_sw};
                lap_d1_s4  <= {1'b0, green_o, 1'b0} - {2'b00, green_nw} - {2'b00, green_se};
                lap_d2_s4  <= {1'b0, green_o, 1'b0} - {2'b00, green_ne} - {2'b00, green_sw};
                green_s4   <= green_o;
                green8_s4  <= green8_o;
                chroma_s4  <= chroma_s3;
                red_row_s4 <= red_row_s3;
            end

            // PAIR SUMS
            // A pair whose two D8 differ by more than PAIR_SPLIT straddles an edge
            // between strong colors. Its side nearer the center in G counts twice,
            // and the split is remembered for the limit.
            wire [ PAIRS*PIX_W-1:0] low_s4;
            wire [ PAIRS*PIX_W-1:0] high_s4;
            wire [PAIRS*PAIR_W-1:0] sum_s5;
            wire [       PAIRS-1:0] split_s5;

            genvar pr;
            for (pr = 0; pr < PAIRS; pr = pr + 1) begin : g_pair
                localparam A = pr == PAIR_D1 ? NW : pr == PAIR_D2 ? NE : pr == PAIR_H ? W : N;
                localparam B = pr == PAIR_D1 ? SE : pr == PAIR_D2 ? SW : pr == PAIR_H ? E : S;

                wire [ PIX_W-1:0] raw_a = ext_s3[A*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
                wire [ PIX_W-1:0] raw_b = ext_s3[B*DM_INTERP_PW+DM_RAW_LSB+:PIX_W];
                wire [ PIX_W-1:0] green_a = green_win[A*PIX_W+:PIX_W];
                wire [ PIX_W-1:0] green_b = green_win[B*PIX_W+:PIX_W];

                reg  [NEAR_W-1:0] near_a_s4;
                reg  [NEAR_W-1:0] near_b_s4;
                reg  [ PIX_W-1:0] low_pair_s4;
                reg  [ PIX_W-1:0] high_pair_s4;

                always @(posedge clk) begin
                    near_a_s4    <= {1'b0, green_a} - {1'b0, green_o};
                    near_b_s4    <= {1'b0, green_b} - {1'b0, green_o};
                    low_pair_s4  <= raw_a < raw_b ? raw_a : raw_b;
                    high_pair_s4 <= raw_a < raw_b ? raw_b : raw_a;
                end

                assign low_s4[pr*PIX_W+:PIX_W]  = low_pair_s4;
                assign high_s4[pr*PIX_W+:PIX_W] = high_pair_s4;

                wire [D8_W-1:0] diff_a = diff_s4[A*D8_W+:D8_W];
                wire [D8_W-1:0] diff_b = diff_s4[B*D8_W+:D8_W];
                wire [PAIR_W-1:0] apart_ab = {diff_a[D8_W-1], diff_a} - {diff_b[D8_W-1], diff_b};
                wire [PAIR_W-1:0] apart_ba = {diff_b[D8_W-1], diff_b} - {diff_a[D8_W-1], diff_a};
                wire split = (!apart_ab[PAIR_W-1] && apart_ab > PAIR_SPLIT) ||
                    (!apart_ba[PAIR_W-1] && apart_ba > PAIR_SPLIT);

                wire [NEAR_W-1:0] near_a_neg = -near_a_s4;
                wire [NEAR_W-1:0] near_b_neg = -near_b_s4;
                wire [NEAR_W-1:0] near_a_mag = near_a_s4[NEAR_W-1] ? near_a_neg : near_a_s4;
                wire [NEAR_W-1:0] near_b_mag = near_b_s4[NEAR_W-1] ? near_b_neg : near_b_s4;
                wire take_a = split && near_a_mag < near_b_mag;
                wire take_b = split && near_b_mag < near_a_mag;

                reg [PAIR_W-1:0] sum_pair_s5;
                reg split_pair_s5;

                always @(posedge clk) begin
                    sum_pair_s5   <= take_a ? {diff_a, 1'b0} : take_b ? {diff_b, 1'b0} :
                        {diff_a[D8_W-1], diff_a} + {diff_b[D8_W-1], diff_b};
                    split_pair_s5 <= split;
                end

                assign sum_s5[pr*PAIR_W+:PAIR_W] = sum_pair_s5;
                assign split_s5[pr] = split_pair_s5;
            end

            // RAW RANGES
            wire [PIX_W-1:0] low_d1 = low_s4[PAIR_D1*PIX_W+:PIX_W];
            wire [PIX_W-1:0] low_d2 = low_s4[PAIR_D2*PIX_W+:PIX_W];
            wire [PIX_W-1:0] high_d1 = high_s4[PAIR_D1*PIX_W+:PIX_W];
            wire [PIX_W-1:0] high_d2 = high_s4[PAIR_D2*PIX_W+:PIX_W];

            reg [RANGES*PIX_W-1:0] low_s5;
            reg [RANGES*PIX_W-1:0] high_s5;
            reg [DM_G8_W-1:0] green8_s5;

            always @(posedge clk) begin
                low_s5[RANGE_D*PIX_W+:PIX_W]  <= low_d1 < low_d2 ? low_d1 : low_d2;
                high_s5[RANGE_D*PIX_W+:PIX_W] <= high_d1 < high_d2 ? high_d2 : high_d1;
                low_s5[RANGE_H*PIX_W+:PIX_W]  <= low_s4[PAIR_H*PIX_W+:PIX_W];
                high_s5[RANGE_H*PIX_W+:PIX_W] <= high_s4[PAIR_H*PIX_W+:PIX_W];
                low_s5[RANGE_V*PIX_W+:PIX_W]  <= low_s4[PAIR_V*PIX_W+:PIX_W];
                high_s5[RANGE_V*PIX_W+:PIX_W] <= high_s4[PAIR_V*PIX_W+:PIX_W];
                green8_s5                     <= green8_s4;
            end

            // GRADIENTS
            wire [RAW_DIFF_W-1:0] raw_d1_neg = -raw_d1_s4;
            wire [RAW_DIFF_W-1:0] raw_d2_neg = -raw_d2_s4;
            wire [LAP_W-1:0] lap_d1_neg = -lap_d1_s4;
            wire [LAP_W-1:0] lap_d2_neg = -lap_d2_s4;
            wire [RAW_DIFF_W-1:0] raw_d1_mag = raw_d1_s4[RAW_DIFF_W-1] ? raw_d1_neg : raw_d1_s4;
            wire [RAW_DIFF_W-1:0] raw_d2_mag = raw_d2_s4[RAW_DIFF_W-1] ? raw_d2_neg : raw_d2_s4;
            wire [LAP_W-1:0] lap_d1_mag = lap_d1_s4[LAP_W-1] ? lap_d1_neg : lap_d1_s4;
            wire [LAP_W-1:0] lap_d2_mag = lap_d2_s4[LAP_W-1] ? lap_d2_neg : lap_d2_s4;
            wire [D8_W-1:0] diff_o = diff_s4[O*D8_W+:D8_W];

            reg [DM_GRAD_W-1:0] grad_d1_s5;
            reg [DM_GRAD_W-1:0] grad_d2_s5;
            reg [DM_DIFF_W-1:0] own_s5;
            reg [PIX_W-1:0] green_s5;
            reg chroma_s5;
            reg red_row_s5;
            reg [DM_GRAD_W-1:0] thr_s5;

            always @(posedge clk) begin
                grad_d1_s5 <= {1'b0, raw_d1_mag} + lap_d1_mag;
                grad_d2_s5 <= {1'b0, raw_d2_mag} + lap_d2_mag;
                own_s5     <= diff_o[D8_W-1:1] + {{(DM_DIFF_W - 1) {1'b0}}, diff_o[0]};
                green_s5   <= green_s4;
                chroma_s5  <= chroma_s4;
                red_row_s5 <= red_row_s4;
                thr_s5     <= thr_s4;
            end

            // DIRECTION AND MEANS
            wire [PAIR_W-1:0] sum_d1_s5 = sum_s5[PAIR_D1*PAIR_W+:PAIR_W];
            wire [PAIR_W-1:0] sum_d2_s5 = sum_s5[PAIR_D2*PAIR_W+:PAIR_W];
            /* verilator lint_off UNUSEDSIGNAL */
            wire [PAIR_W-1:0] sum_h_s5 = sum_s5[PAIR_H*PAIR_W+:PAIR_W];
            wire [PAIR_W-1:0] sum_v_s5 = sum_s5[PAIR_V*PAIR_W+:PAIR_W];
            /* verilator lint_on UNUSEDSIGNAL */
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
            reg [PAIRS-1:0] split_s6;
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
                split_s6   <= split_s5;
                own_s6     <= own_s5;
                green_s6   <= green_s5;
                chroma_s6  <= chroma_s5;
                red_row_s6 <= red_row_s5;
            end

            // LIMITS IN QUARTERS
            // (8 I + 1 - G8) >> 1 for the lowest and highest raw sample of a range. A
            // 16-bit difference holds every value, so the shift keeps bits 15..1.
            reg [RANGES*DM_DIFF_W-1:0] lower_s6;
            reg [RANGES*DM_DIFF_W-1:0] upper_s6;

            genvar rg;
            for (rg = 0; rg < RANGES; rg = rg + 1) begin : g_range
                wire [PIX_W-1:0] low = low_s5[rg*PIX_W+:PIX_W];
                wire [PIX_W-1:0] high = high_s5[rg*PIX_W+:PIX_W];
                /* verilator lint_off UNUSEDSIGNAL */
                wire [ D8_W-1:0] lower = {1'b0, low, 3'b001} - {1'b0, green8_s5};
                wire [ D8_W-1:0] upper = {1'b0, high, 3'b001} - {1'b0, green8_s5};
                /* verilator lint_on UNUSEDSIGNAL */

                always @(posedge clk) begin
                    lower_s6[rg*DM_DIFF_W+:DM_DIFF_W] <= lower[D8_W-1:1];
                    upper_s6[rg*DM_DIFF_W+:DM_DIFF_W] <= upper[D8_W-1:1];
                end
            end

            // SELECT AND LIMIT
            // At an R or B site the own difference comes from the site itself and
            // the other from the diagonals. At a G site the row neighbours give the
            // color of the row and the column neighbours the other. A difference
            // from a split pair is kept inside the range of its raw samples.
            wire split_d1 = split_s6[PAIR_D1];
            wire split_d2 = split_s6[PAIR_D2];
            wire [DM_DIFF_W-1:0] diagonal = pick_d1_s6 ? mean_d1_s6 : pick_d2_s6 ? mean_d2_s6 : mean_d_s6;
            wire split_diagonal = pick_d1_s6 ? split_d1 : pick_d2_s6 ? split_d2 : split_d1 | split_d2;
            wire [RANGES*DM_DIFF_W-1:0] value = {mean_v_s6, mean_h_s6, diagonal};
            wire [RANGES-1:0] split_range = {split_s6[PAIR_V], split_s6[PAIR_H], split_diagonal};
            wire [RANGES*DM_DIFF_W-1:0] limited;

            for (rg = 0; rg < RANGES; rg = rg + 1) begin : g_limit
                wire signed [DM_DIFF_W-1:0] candidate = value[rg*DM_DIFF_W+:DM_DIFF_W];
                wire signed [DM_DIFF_W-1:0] lower = lower_s6[rg*DM_DIFF_W+:DM_DIFF_W];
                wire signed [DM_DIFF_W-1:0] upper = upper_s6[rg*DM_DIFF_W+:DM_DIFF_W];
                wire below = split_range[rg] && candidate < lower;
                wire above = split_range[rg] && candidate > upper;

                assign limited[rg*DM_DIFF_W+:DM_DIFF_W] = below ? lower : above ? upper : candidate;
            end

            wire [DM_DIFF_W-1:0] across = limited[RANGE_D*DM_DIFF_W+:DM_DIFF_W];
            wire [DM_DIFF_W-1:0] along_row = limited[RANGE_H*DM_DIFF_W+:DM_DIFF_W];
            wire [DM_DIFF_W-1:0] along_column = limited[RANGE_V*DM_DIFF_W+:DM_DIFF_W];
            wire [DM_DIFF_W-1:0] red_diff = chroma_s6 ? (red_row_s6 ? own_s6 : across) :
                (red_row_s6 ? along_row : along_column);
            wire [DM_DIFF_W-1:0] blue_diff = chroma_s6 ? (red_row_s6 ? across : own_s6) :
                (red_row_s6 ? along_column : along_row);

            reg [DM_CHROMA_PW-1:0] pixel_s7;

            always @(posedge clk) begin
                pixel_s7 <= {blue_diff, red_diff, green_s6};
            end

            assign rb_data[px*DM_CHROMA_PW+:DM_CHROMA_PW] = pixel_s7;
        end
    endgenerate

endmodule
