// Last collapse level of the local tone mapper: G'0 of the quads of each even ring row and the log gain g.
module stn_ltm_collapse0 #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ring_valid,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eof,
    ring_flag,
    ring_odd,
    coll_ready,
    g1_rows_done,
    gp1_rows_done,
    g1_rd_req,
    g1_rd_row,
    g1_rd_word,
    g1_rd_data,
    g1_release,
    gp1_rd_req,
    gp1_rd_row,
    gp1_rd_word,
    gp1_rd_data,
    gp1_release,
    luma_valid,
    luma_g0,
    luma_ctx,
    luma_sof,
    luma_eol,
    luma_eof,
    luma_pix,
    coll_valid,
    coll_g,
    coll_limited,
    coll_pix,
    coll_ctx,
    coll_sof,
    coll_eol,
    coll_eof,
    coll_flag,
    coll_odd
);

    `include "stn_ltm_defs.vh"

    localparam SLOTS = 3;
    localparam STAGES = LTM_COLLAPSE0_LAT;
    localparam G_BEAT_W = LTM_QPC * LTM_GAIN_W;
    localparam G1_AW = (LTM_G1_WORDS > 1) ? $clog2(LTM_G1_WORDS) : 1;
    localparam GP1_AW = (LTM_GP1_WORDS > 1) ? $clog2(LTM_GP1_WORDS) : 1;
    localparam G_LANE_W = $clog2(LTM_G_WORD_SAMPLES);
    localparam GP_LANE_W = $clog2(LTM_GP_WORD_SAMPLES);
    localparam COL_W = $clog2(LTM_G1_SAMPLES) + 1;
    localparam ROW_W = HEIGHT_W;
    localparam VG_W = LTM_G_W + 4;  // unsigned vertical sum, weight 8
    localparam SG_W = LTM_G_W + 7;  // unsigned 2-D sum, weight 64
    localparam VP_W = LTM_GP_W + 3;  // signed vertical sum
    localparam SP_W = LTM_EXP_SUM_W;  // signed 2-D sum
    localparam SUM_W = LTM_GP_W + 1;  // expand(G'1) + f
    localparam REMAP_W = LTM_DETAIL_WW + LTM_G_W + 3 - LTM_DETAIL_FRAC_W;  // F before the clamp, signed
    localparam [LTM_DETAIL_OUT_W-1:0] F_MAX = {LTM_DETAIL_OUT_W{1'b1}};
    localparam [LTM_G_W:0] EXP_ROUND_G = LTM_EXP_ROUND;
    localparam [SP_W-1:0] EXP_ROUND_P = LTM_EXP_ROUND;
    localparam [G_LANE_W-1:0] G_LANE_LAST = {G_LANE_W{1'b1}};
    localparam [GP_LANE_W-1:0] GP_LANE_LAST = LTM_GP_WORD_SAMPLES - 1;
    localparam signed [SUM_W-1:0] GP_MAX = (1 <<< (LTM_GP_W - 1)) - 1;
    localparam signed [SUM_W-1:0] GP_MIN = -(1 <<< (LTM_GP_W - 1));

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    input wire ring_valid;
    input wire ring_ctx;
    input wire ring_sof;
    input wire ring_sol;
    input wire ring_eof;
    input wire ring_flag;
    input wire ring_odd;
    output reg coll_ready;
    input wire [CNT_W-1:0] g1_rows_done;
    input wire [CNT_W-1:0] gp1_rows_done;
    output reg [SLOTS-1:0] g1_rd_req;
    output reg [SLOTS*CNT_W-1:0] g1_rd_row;
    output reg [G1_AW-1:0] g1_rd_word;
    input wire [SLOTS*RAM_WORD_W-1:0] g1_rd_data;
    output reg [CNT_W-1:0] g1_release;
    output reg [SLOTS-1:0] gp1_rd_req;
    output reg [SLOTS*CNT_W-1:0] gp1_rd_row;
    output reg [GP1_AW-1:0] gp1_rd_word;
    input wire [SLOTS*RAM_WORD_W-1:0] gp1_rd_data;
    output wire [CNT_W-1:0] gp1_release;
    input wire luma_valid;
    input wire [LTM_G0_BEAT_W-1:0] luma_g0;
    input wire luma_ctx;
    input wire luma_sof;
    input wire luma_eol;
    input wire luma_eof;
    input wire [LTM_IN_W-1:0] luma_pix;
    output wire coll_valid;
    output wire [G_BEAT_W-1:0] coll_g;
    output wire [LTM_QPC-1:0] coll_limited;
    output reg [LTM_IN_W-1:0] coll_pix;
    output wire coll_ctx;
    output wire coll_sof;
    output wire coll_eol;
    output wire coll_eof;
    output wire coll_flag;
    output wire coll_odd;

    // CONTEXT FIELDS
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LTM_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:LTM_CFG_W];
    wire [LTM_CFG_W-1:0] cfg_ctx1 = regs_cfg[LTM_CFG_W+:LTM_CFG_W];
    wire [WIDTH_W-1:0] ring_width = ring_ctx ? cfg_ctx1[LTM_CFG_WIDTH_LSB+:WIDTH_W] : cfg_ctx0[LTM_CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] ring_height = ring_ctx ? cfg_ctx1[LTM_CFG_HEIGHT_LSB+:HEIGHT_W] :
        cfg_ctx0[LTM_CFG_HEIGHT_LSB+:HEIGHT_W];
    /* verilator lint_on UNUSEDSIGNAL */

    // ROW PLAN
    // Quad row i = c / 2 of an even center row c reads G1 and G'1 rows a - 1, a and a + 1 with
    // a = i / 2, mirrored on n1 = ceil(H / 4) rows. A mirrored row is read once and selected
    // after the stores.
    reg [ROW_W-1:0] row_next;  // center row of the next sol in the frame
    reg [CNT_W-1:0] frame_base;  // store count of the frame's level 1 row 0
    reg [ROW_W-1:0] frame_n1;
    reg [COL_W-1:0] frame_m1;
    reg [ROW_W-1:0] frame_height;
    reg [CNT_W-1:0] need_count;  // store count that the next center row waits for
    reg need_none;

    wire [ROW_W-1:0] row_now = ring_sof ? {ROW_W{1'b0}} : row_next;
    wire [ROW_W-1:0] row_a = row_now >> 2;
    wire [ROW_W-1:0] n1_now = ring_sof ? (ring_height + {{(HEIGHT_W - 2) {1'b0}}, 2'd2}) >> 2 : frame_n1;
    wire [COL_W-1:0] m1_now = ring_sof ? ring_width[COL_W+1:2] : frame_m1;
    wire [CNT_W-1:0] base_now = frame_base;
    wire quad_odd = row_now[1];
    wire top_mirror = (row_a == {ROW_W{1'b0}});
    wire bottom_mirror = (row_a + 1'b1 >= n1_now);
    wire [CNT_W-1:0] row_a_count = base_now + row_a[CNT_W-1:0];

    // Readiness of the row after this one: odd rows need nothing, a frame's row 0 needs level
    // 1 rows 0 and 1 of its frame, and quad row i' needs rows up to min(a' + 1, n1 - 1).
    wire [ROW_W-1:0] height_now = ring_sof ? ring_height : frame_height;
    wire [ROW_W-1:0] next_row = row_now + 1'b1;
    wire next_frame = (next_row == height_now);
    wire [ROW_W-1:0] next_a = next_row >> 2;
    // Level 1 has at most 2^CNT_W rows in flight, so the count keeps the low bits only.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ROW_W-1:0] next_need = (next_a + 1'b1 >= n1_now) ? n1_now - 1'b1 : next_a + 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [CNT_W-1:0] base_next = base_now + frame_n1[CNT_W-1:0];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_next     <= {ROW_W{1'b0}};
            frame_base   <= {CNT_W{1'b0}};
            frame_n1     <= {ROW_W{1'b0}};
            frame_m1     <= {COL_W{1'b0}};
            frame_height <= {ROW_W{1'b0}};
            need_count   <= {{(CNT_W - 2) {1'b0}}, 2'd2};
            need_none    <= 1'b0;
            g1_release   <= {CNT_W{1'b0}};
        end else if (ring_valid && ring_sol) begin
            row_next     <= next_row;
            frame_n1     <= n1_now;
            frame_m1     <= m1_now;
            frame_height <= height_now;
            if (next_frame) begin
                need_count <= base_now + n1_now[CNT_W-1:0] + {{(CNT_W - 2) {1'b0}}, 2'd2};
                need_none  <= 1'b0;
            end else begin
                need_count <= base_now + next_need[CNT_W-1:0] + 1'b1;
                need_none  <= next_row[0];
            end
            if (!ring_odd && !top_mirror) begin
                g1_release <= row_a_count - 1'b1;
            end
        end else if (ring_valid && ring_eof) begin
            frame_base <= base_next;
            g1_release <= base_next;
        end
    end

    assign gp1_release = g1_release;

    // READINESS
    wire [CNT_W-1:0] g1_ahead = g1_rows_done - need_count;
    wire [CNT_W-1:0] gp1_ahead = gp1_rows_done - need_count;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            coll_ready <= 1'b0;
        end else begin
            coll_ready <= need_none || (!g1_ahead[CNT_W-1] && !gp1_ahead[CNT_W-1]);
        end
    end

    // COLUMN STEPS AND WORD READS
    // At P = 4 every beat moves the coarse column q, at P = 2 every second beat. A step at q
    // takes column q + 1 into the window, and the first step of a row takes columns 0 and 1.
    reg                  row_even;  // the streaming row is an even center row
    reg                  row_top_mirror;
    reg                  row_bottom_mirror;
    reg                  row_quad_odd;
    reg  [    COL_W-1:0] col_next;  // column q + 1 of the next step
    reg                  half_beat;
    reg  [ G_LANE_W-1:0] g_lane;
    reg  [GP_LANE_W-1:0] gp_lane;
    reg  [    G1_AW-1:0] g_word;
    reg  [   GP1_AW-1:0] gp_word;
    reg  [    SLOTS-1:0] row_slots;  // rows the even row reads

    wire                 step_first = ring_valid && ring_sol && !ring_odd;
    wire                 step_more = ring_valid && !ring_sol && row_even && !half_beat;
    wire                 col_edge = (col_next >= frame_m1);
    wire                 g_read = step_first || (step_more && !col_edge && (g_lane == {G_LANE_W{1'b0}}));
    wire                 gp_read = step_first || (step_more && !col_edge && (gp_lane == {GP_LANE_W{1'b0}}));
    wire [    SLOTS-1:0] slot_req = {!bottom_mirror, 1'b1, !top_mirror && (!quad_odd || bottom_mirror)};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_even          <= 1'b0;
            row_top_mirror    <= 1'b0;
            row_bottom_mirror <= 1'b0;
            row_quad_odd      <= 1'b0;
            col_next          <= {COL_W{1'b0}};
            half_beat         <= 1'b0;
            g_lane            <= {G_LANE_W{1'b0}};
            gp_lane           <= {GP_LANE_W{1'b0}};
            g_word            <= {G1_AW{1'b0}};
            gp_word           <= {GP1_AW{1'b0}};
            row_slots         <= {SLOTS{1'b0}};
            g1_rd_req         <= {SLOTS{1'b0}};
            gp1_rd_req        <= {SLOTS{1'b0}};
            g1_rd_row         <= {(SLOTS * CNT_W) {1'b0}};
            gp1_rd_row        <= {(SLOTS * CNT_W) {1'b0}};
            g1_rd_word        <= {G1_AW{1'b0}};
            gp1_rd_word       <= {GP1_AW{1'b0}};
        end else begin
            g1_rd_req   <= {SLOTS{g_read}} & (step_first ? slot_req : row_slots);
            gp1_rd_req  <= {SLOTS{gp_read}} & (step_first ? slot_req : row_slots);
            g1_rd_word  <= step_first ? {G1_AW{1'b0}} : g_word;
            gp1_rd_word <= step_first ? {GP1_AW{1'b0}} : gp_word;
            if (step_first) begin
                row_even          <= 1'b1;
                row_top_mirror    <= top_mirror;
                row_bottom_mirror <= bottom_mirror;
                row_quad_odd      <= quad_odd;
                row_slots         <= slot_req;
                col_next          <= {{(COL_W - 2) {1'b0}}, 2'd2};
                half_beat         <= (LTM_PPC == 2);
                g_lane            <= {{(G_LANE_W - 2) {1'b0}}, 2'd2};
                gp_lane           <= {{(GP_LANE_W - 2) {1'b0}}, 2'd2};
                g_word            <= {G1_AW{1'b0}};
                gp_word           <= {GP1_AW{1'b0}};
                g1_rd_row         <= {row_a_count + 1'b1, row_a_count, row_a_count - 1'b1};
                gp1_rd_row        <= {row_a_count + 1'b1, row_a_count, row_a_count - 1'b1};
            end else if (ring_valid && ring_sol) begin
                row_even <= 1'b0;
            end else if (ring_valid && row_even) begin
                half_beat <= (LTM_PPC == 2) && !half_beat;
                if (!half_beat) begin
                    col_next <= col_next + 1'b1;
                    g_lane   <= (g_lane == G_LANE_LAST) ? {G_LANE_W{1'b0}} : g_lane + 1'b1;
                    gp_lane  <= (gp_lane == GP_LANE_LAST) ? {GP_LANE_W{1'b0}} : gp_lane + 1'b1;
                    if (g_lane == G_LANE_LAST) begin
                        g_word <= g_word + 1'b1;
                    end
                    if (gp_lane == GP_LANE_LAST) begin
                        gp_word <= gp_word + 1'b1;
                    end
                end
            end
        end
    end

    // STEP PIPELINE TO THE STORE DATA
    // Requests leave a clock after the ring beat and data returns two clocks later.
    reg [3:1] step_q;
    reg [3:1] first_q;
    reg [3:1] edge_q;
    reg [3:1] g_read_q;
    reg [3:1] gp_read_q;
    reg [3:1] beat_odd_q;  // P = 2, the beat holds the odd quad of its column

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            step_q     <= 3'b000;
            first_q    <= 3'b000;
            edge_q     <= 3'b000;
            g_read_q   <= 3'b000;
            gp_read_q  <= 3'b000;
            beat_odd_q <= 3'b000;
        end else begin
            step_q     <= {step_q[2:1], step_first || step_more};
            first_q    <= {first_q[2:1], step_first};
            edge_q     <= {edge_q[2:1], step_more && col_edge};
            g_read_q   <= {g_read_q[2:1], g_read};
            gp_read_q  <= {gp_read_q[2:1], gp_read};
            beat_odd_q <= {beat_odd_q[2:1], ring_valid && row_even && !ring_sol && half_beat};
        end
    end

    // COLUMN WINDOWS
    // Each slot keeps the rest of its last word, shifted down a sample per step, and the
    // window of columns q - 1, q and q + 1.
    reg [LTM_G_W-1:0] g_win[0:SLOTS-1][0:2];
    reg [LTM_GP_W-1:0] gp_win[0:SLOTS-1][0:2];
    reg [RAM_WORD_W-1:0] g_held[0:SLOTS-1];
    reg [RAM_WORD_W-1:0] gp_held[0:SLOTS-1];

    integer slot;

    always @(posedge clk) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            if (step_q[3]) begin
                if (first_q[3]) begin
                    g_win[slot][0] <= g1_rd_data[slot*RAM_WORD_W+LTM_G_W+:LTM_G_W];
                    g_win[slot][1] <= g1_rd_data[slot*RAM_WORD_W+:LTM_G_W];
                    g_win[slot][2] <= g1_rd_data[slot*RAM_WORD_W+LTM_G_W+:LTM_G_W];
                    g_held[slot] <= g1_rd_data[slot*RAM_WORD_W+:RAM_WORD_W] >> (2 * LTM_G_W);
                    gp_win[slot][0] <= gp1_rd_data[slot*RAM_WORD_W+LTM_GP_W+:LTM_GP_W];
                    gp_win[slot][1] <= gp1_rd_data[slot*RAM_WORD_W+:LTM_GP_W];
                    gp_win[slot][2] <= gp1_rd_data[slot*RAM_WORD_W+LTM_GP_W+:LTM_GP_W];
                    gp_held[slot] <= gp1_rd_data[slot*RAM_WORD_W+:RAM_WORD_W] >> (2 * LTM_GP_W);
                end else begin
                    g_win[slot][0]  <= g_win[slot][1];
                    g_win[slot][1]  <= g_win[slot][2];
                    gp_win[slot][0] <= gp_win[slot][1];
                    gp_win[slot][1] <= gp_win[slot][2];
                    if (edge_q[3]) begin
                        g_win[slot][2]  <= g_win[slot][1];
                        gp_win[slot][2] <= gp_win[slot][1];
                    end else begin
                        if (g_read_q[3]) begin
                            g_win[slot][2] <= g1_rd_data[slot*RAM_WORD_W+:LTM_G_W];
                            g_held[slot]   <= g1_rd_data[slot*RAM_WORD_W+:RAM_WORD_W] >> LTM_G_W;
                        end else begin
                            g_win[slot][2] <= g_held[slot][LTM_G_W-1:0];
                            g_held[slot]   <= g_held[slot] >> LTM_G_W;
                        end
                        if (gp_read_q[3]) begin
                            gp_win[slot][2] <= gp1_rd_data[slot*RAM_WORD_W+:LTM_GP_W];
                            gp_held[slot]   <= gp1_rd_data[slot*RAM_WORD_W+:RAM_WORD_W] >> LTM_GP_W;
                        end else begin
                            gp_win[slot][2] <= gp_held[slot][LTM_GP_W-1:0];
                            gp_held[slot]   <= gp_held[slot] >> LTM_GP_W;
                        end
                    end
                end
            end
        end
    end

    // VERTICAL SUMS
    // Weights 1 6 1 on rows a - 1, a, a + 1 for an even quad row, 4 4 on rows a, a + 1 for an
    // odd one.
    reg [LTM_G_W-1:0] g_top[0:2];
    reg [LTM_G_W-1:0] g_mid[0:2];
    reg [LTM_G_W-1:0] g_bot[0:2];
    reg [LTM_GP_W-1:0] gp_top[0:2];
    reg [LTM_GP_W-1:0] gp_mid[0:2];
    reg [LTM_GP_W-1:0] gp_bot[0:2];
    reg [VG_W-1:0] g_vert_s5[0:2];
    reg signed [VP_W-1:0] gp_vert_s5[0:2];
    reg [4:3] beat_odd_d;

    integer col;

    always @* begin
        for (col = 0; col < 3; col = col + 1) begin
            g_top[col]  = row_top_mirror ? g_win[2][col] : g_win[0][col];
            g_mid[col]  = g_win[1][col];
            g_bot[col]  = row_bottom_mirror ? g_win[0][col] : g_win[2][col];
            gp_top[col] = row_top_mirror ? gp_win[2][col] : gp_win[0][col];
            gp_mid[col] = gp_win[1][col];
            gp_bot[col] = row_bottom_mirror ? gp_win[0][col] : gp_win[2][col];
        end
    end

    always @(posedge clk) begin
        beat_odd_d <= {beat_odd_d[3], beat_odd_q[3]};
        for (col = 0; col < 3; col = col + 1) begin
            if (row_quad_odd) begin
                g_vert_s5[col] <= ({4'b0000, g_mid[col]} << 2) + ({4'b0000, g_bot[col]} << 2);
                gp_vert_s5[col] <= ($signed(
                    {{3{gp_mid[col][LTM_GP_W-1]}}, gp_mid[col]}
                ) <<< 2) + ($signed(
                    {{3{gp_bot[col][LTM_GP_W-1]}}, gp_bot[col]}
                ) <<< 2);
            end else begin
                g_vert_s5[col] <= {4'b0000, g_top[col]} + {4'b0000, g_bot[col]} + ({4'b0000, g_mid[col]} << 2) +
                    ({4'b0000, g_mid[col]} << 1);
                gp_vert_s5[col] <= $signed(
                    {{3{gp_top[col][LTM_GP_W-1]}}, gp_top[col]}
                ) + $signed(
                    {{3{gp_bot[col][LTM_GP_W-1]}}, gp_bot[col]}
                ) + ($signed(
                    {{3{gp_mid[col][LTM_GP_W-1]}}, gp_mid[col]}
                ) <<< 2) + ($signed(
                    {{3{gp_mid[col][LTM_GP_W-1]}}, gp_mid[col]}
                ) <<< 1);
            end
        end
    end

    // HORIZONTAL SUMS AND ROUND
    // Quad 2q takes columns q - 1, q, q + 1 with weights 1 6 1 and quad 2q + 1 columns q and
    // q + 1 with 4 4. At P = 2 the beat's parity picks the pair.
    reg [LTM_G_W-1:0] e_g_s8[0:LTM_QPC-1];
    reg signed [LTM_GP_W-1:0] e_gp_s8[0:LTM_QPC-1];

    genvar quad;
    generate
        for (quad = 0; quad < LTM_QPC; quad = quad + 1) begin : g_expand
            reg [SG_W-1:0] g_sum_s6;
            reg signed [SP_W-1:0] gp_sum_s6;
            reg [LTM_G_W-1:0] e_g_s7;
            reg signed [LTM_GP_W-1:0] e_gp_s7;
            wire odd_pair = (LTM_PPC == 2) ? beat_odd_d[4] : (quad == 1);
            // The sums stay within the sample ranges, so the bits above them are zero or sign.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [SG_W-1:0] g_round = g_sum_s6 + {{(SG_W - LTM_G_W - 1) {1'b0}}, EXP_ROUND_G};
            wire signed [SP_W-1:0] gp_round = gp_sum_s6 + EXP_ROUND_P;
            /* verilator lint_on UNUSEDSIGNAL */

            always @(posedge clk) begin
                if (odd_pair) begin
                    g_sum_s6 <= ({3'b000, g_vert_s5[1]} << 2) + ({3'b000, g_vert_s5[2]} << 2);
                    gp_sum_s6 <= ($signed(
                        {{3{gp_vert_s5[1][VP_W-1]}}, gp_vert_s5[1]}
                    ) <<< 2) + ($signed(
                        {{3{gp_vert_s5[2][VP_W-1]}}, gp_vert_s5[2]}
                    ) <<< 2);
                end else begin
                    g_sum_s6  <= {3'b000, g_vert_s5[0]} + {3'b000, g_vert_s5[2]} + ({3'b000, g_vert_s5[1]} << 2) +
                        ({3'b000, g_vert_s5[1]} << 1);
                    gp_sum_s6 <= $signed(
                        {{3{gp_vert_s5[0][VP_W-1]}}, gp_vert_s5[0]}
                    ) + $signed(
                        {{3{gp_vert_s5[2][VP_W-1]}}, gp_vert_s5[2]}
                    ) + ($signed(
                        {{3{gp_vert_s5[1][VP_W-1]}}, gp_vert_s5[1]}
                    ) <<< 2) + ($signed(
                        {{3{gp_vert_s5[1][VP_W-1]}}, gp_vert_s5[1]}
                    ) <<< 1);
                end
                e_g_s7 <= g_round[LTM_EXP_SHIFT+:LTM_G_W];
                e_gp_s7 <= gp_round[LTM_EXP_SHIFT+:LTM_GP_W];
                e_g_s8[quad] <= e_g_s7;
                e_gp_s8[quad] <= e_gp_s7;
            end
        end
    endgenerate

    // CONTROL DELAY FROM LUMA
    reg [STAGES:1] valid_q;
    reg [STAGES:1] ctx_q;
    reg [STAGES:1] sof_q;
    reg [STAGES:1] eol_q;
    reg [STAGES:1] eof_q;
    reg [LTM_LUMA_LAT+STAGES:1] flag_q;
    reg [LTM_LUMA_LAT+STAGES:1] odd_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {STAGES{1'b0}};
            ctx_q   <= {STAGES{1'b0}};
            sof_q   <= {STAGES{1'b0}};
            eol_q   <= {STAGES{1'b0}};
            eof_q   <= {STAGES{1'b0}};
            flag_q  <= {(LTM_LUMA_LAT + STAGES) {1'b0}};
            odd_q   <= {(LTM_LUMA_LAT + STAGES) {1'b0}};
        end else begin
            valid_q <= {valid_q[STAGES-1:1], luma_valid};
            ctx_q   <= {ctx_q[STAGES-1:1], luma_valid && luma_ctx};
            sof_q   <= {sof_q[STAGES-1:1], luma_valid && luma_sof};
            eol_q   <= {eol_q[STAGES-1:1], luma_valid && luma_eol};
            eof_q   <= {eof_q[STAGES-1:1], luma_valid && luma_eof};
            flag_q  <= {flag_q[LTM_LUMA_LAT+STAGES-1:1], ring_valid && ring_flag};
            odd_q   <= {odd_q[LTM_LUMA_LAT+STAGES-1:1], ring_valid && ring_odd};
        end
    end

    assign coll_valid = valid_q[STAGES];
    assign coll_ctx   = ctx_q[STAGES];
    assign coll_sof   = sof_q[STAGES];
    assign coll_eol   = eol_q[STAGES];
    assign coll_eof   = eof_q[STAGES];
    assign coll_flag  = flag_q[LTM_LUMA_LAT+STAGES];
    assign coll_odd   = odd_q[LTM_LUMA_LAT+STAGES];

    reg [LTM_IN_W-1:0] pix_q[1:STAGES-1];
    integer stage;

    always @(posedge clk) begin
        pix_q[1] <= luma_pix;
        for (stage = 2; stage < STAGES; stage = stage + 1) begin
            pix_q[stage] <= pix_q[stage-1];
        end
        coll_pix <= pix_q[STAGES-1];
    end

    // DETAIL TABLE AND LIMITS
    wire [LTM_DETAIL_N*LTM_DETAIL_WW-1:0] detail = ctx_q[2] ? cfg_ctx1[LTM_CFG_DETAIL0_LSB+:LTM_DETAIL_N*LTM_DETAIL_WW] :
        cfg_ctx0[LTM_CFG_DETAIL0_LSB+:LTM_DETAIL_N*LTM_DETAIL_WW];
    wire [LTM_GAIN_W-1:0] gain_min = ctx_q[6] ? cfg_ctx1[LTM_CFG_GAIN_MIN_LSB+:LTM_GAIN_W] :
        cfg_ctx0[LTM_CFG_GAIN_MIN_LSB+:LTM_GAIN_W];
    wire [LTM_GAIN_W-1:0] gain_max = ctx_q[6] ? cfg_ctx1[LTM_CFG_GAIN_MAX_LSB+:LTM_GAIN_W] :
        cfg_ctx0[LTM_CFG_GAIN_MAX_LSB+:LTM_GAIN_W];

    // LAPLACIAN, REMAP, COLLAPSE AND GAIN LIMITS
    generate
        for (quad = 0; quad < LTM_QPC; quad = quad + 1) begin : g_quad
            wire [LTM_G_W-1:0] g0 = luma_g0[quad*LTM_G_W+:LTM_G_W];
            reg [LTM_G_W-1:0] g0_q[1:6];
            reg signed [LTM_GP_W-1:0] base_q[1:5];
            reg signed [LTM_L_W-1:0] lap_s1;
            reg [LTM_G_W-1:0] mag_s2;
            reg [4:2] neg_q;
            wire [REMAP_W-1:0] remap_s4;
            reg [LTM_DETAIL_OUT_W-1:0] remap_s5;
            reg signed [LTM_GP_W-1:0] gp0_s6;
            reg signed [LTM_D_W-1:0] diff_s7;
            (* keep *) reg signed [LTM_GAIN_W-1:0] min_s7;
            (* keep *) reg signed [LTM_GAIN_W-1:0] max_s7;
            reg signed [LTM_GAIN_W-1:0] g_s8;
            reg limited_s8;
            reg neg_s5;

            wire signed [SUM_W-1:0] sum_s5 = neg_s5 ? base_q[5] - $signed(
                {3'b000, remap_s5}
            ) : base_q[5] + $signed(
                {3'b000, remap_s5}
            );
            wire signed [LTM_D_W-1:0] min_wide = {{(LTM_D_W - LTM_GAIN_W) {min_s7[LTM_GAIN_W-1]}}, min_s7};
            wire signed [LTM_D_W-1:0] max_wide = {{(LTM_D_W - LTM_GAIN_W) {max_s7[LTM_GAIN_W-1]}}, max_s7};
            wire above = (diff_s7 > max_wide);
            wire below = (diff_s7 < min_wide);
            wire crossed = (min_s7 > max_s7);

            always @(posedge clk) begin
                g0_q[1] <= g0;
                base_q[1] <= e_gp_s8[quad];
                lap_s1 <= $signed({1'b0, g0}) - $signed({1'b0, e_g_s8[quad]});
                mag_s2 <= lap_s1[LTM_L_W-1] ? -lap_s1[LTM_G_W-1:0] : lap_s1[LTM_G_W-1:0];
                // The extended last segment can leave 0 to 65535, so F is clamped here.
                if (remap_s4[REMAP_W-1]) begin
                    remap_s5 <= {LTM_DETAIL_OUT_W{1'b0}};
                end else if (remap_s4[REMAP_W-2:LTM_DETAIL_OUT_W] != {(REMAP_W - 1 - LTM_DETAIL_OUT_W) {1'b0}}) begin
                    remap_s5 <= F_MAX;
                end else begin
                    remap_s5 <= remap_s4[LTM_DETAIL_OUT_W-1:0];
                end
                neg_q  <= {neg_q[3:2], lap_s1[LTM_L_W-1]};
                neg_s5 <= neg_q[4];
                for (stage = 2; stage <= 6; stage = stage + 1) begin
                    g0_q[stage] <= g0_q[stage-1];
                end
                for (stage = 2; stage <= 5; stage = stage + 1) begin
                    base_q[stage] <= base_q[stage-1];
                end
                if (sum_s5 > GP_MAX) begin
                    gp0_s6 <= GP_MAX[LTM_GP_W-1:0];
                end else if (sum_s5 < GP_MIN) begin
                    gp0_s6 <= GP_MIN[LTM_GP_W-1:0];
                end else begin
                    gp0_s6 <= sum_s5[LTM_GP_W-1:0];
                end
                diff_s7 <= $signed({gp0_s6[LTM_GP_W-1], gp0_s6}) - $signed({3'b000, g0_q[6]});
                min_s7  <= gain_min;
                max_s7  <= gain_max;
                if (above || crossed) begin
                    g_s8 <= max_s7;
                    limited_s8 <= (diff_s7 != max_wide);
                end else if (below) begin
                    g_s8 <= min_s7;
                    limited_s8 <= 1'b1;
                end else begin
                    g_s8 <= diff_s7[LTM_GAIN_W-1:0];
                    limited_s8 <= 1'b0;
                end
            end

            stn_lut_interp #(
                .KNOTS      (LTM_DETAIL_N),
                .ENTRY_W    (LTM_DETAIL_WW),
                .OUT_W      (REMAP_W),
                .ROUND_SHIFT(LTM_DETAIL_FRAC_W),
                .INDEX_W    (LTM_G_W),
                .FRAC_W     (LTM_DETAIL_FRAC_W),
                .SIGNED     (0),
                .EXTEND     (1)
            ) u_detail (
                .clk     (clk),
                .table_in(detail),
                .index   (mag_s2),
                .value   (remap_s4)
            );

            assign coll_g[quad*LTM_GAIN_W+:LTM_GAIN_W] = g_s8;
            assign coll_limited[quad] = limited_s8 && valid_q[STAGES] && !odd_q[LTM_LUMA_LAT+STAGES];
        end
    endgenerate

endmodule
