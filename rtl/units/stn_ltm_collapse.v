// Collapse of pyramid level 1 or 2 of the local tone mapper: G'k rows from the Gk, Gk+1 and G'k+1 stores.
module stn_ltm_collapse #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter LEVEL            = 2
) (
    clk,
    rst_n,
    regs_cfg,
    coll_fine_sof,
    coll_fine_ctx,
    coll_rows_fine,
    coll_rows_crs,
    coll_rows_gp,
    coll_out_release,
    coll_fine_rd_req,
    coll_fine_rd_row,
    coll_fine_rd_word,
    coll_fine_rd_data,
    coll_fine_release,
    coll_crs_rd_req,
    coll_crs_rd_row,
    coll_crs_rd_word,
    coll_crs_rd_data,
    coll_crs_release,
    coll_gp_rd_req,
    coll_gp_rd_row,
    coll_gp_rd_word,
    coll_gp_rd_data,
    coll_gp_release,
    coll_valid,
    coll_data,
    coll_ctx,
    coll_sof,
    coll_eol,
    coll_eof
);

    `include "stn_ltm_defs.vh"

    localparam SLOTS = 3;
    localparam TONE = (LEVEL == 2);
    localparam FINE_SAMPLES = MAX_WIDTH >> (LEVEL + 1);
    localparam CRS_SAMPLES = MAX_WIDTH >> (LEVEL + 2);
    localparam FINE_WORDS = (FINE_SAMPLES + LTM_G_WORD_SAMPLES - 1) / LTM_G_WORD_SAMPLES;
    localparam CRS_WORDS = (CRS_SAMPLES + LTM_G_WORD_SAMPLES - 1) / LTM_G_WORD_SAMPLES;
    localparam GP_WORDS = (CRS_SAMPLES + LTM_GP_WORD_SAMPLES - 1) / LTM_GP_WORD_SAMPLES;
    localparam FINE_AW = (FINE_WORDS > 1) ? $clog2(FINE_WORDS) : 1;
    localparam CRS_AW = (CRS_WORDS > 1) ? $clog2(CRS_WORDS) : 1;
    localparam GP_AW = (GP_WORDS > 1) ? $clog2(GP_WORDS) : 1;
    localparam OUT_ROWS = (LEVEL == 2) ? LTM_GP2_ROWS : LTM_GP1_ROWS;
    localparam DETAIL_LSB = (LEVEL == 2) ? LTM_CFG_DETAIL2_LSB : LTM_CFG_DETAIL1_LSB;
    localparam DETAIL_W = LTM_DETAIL_N * LTM_DETAIL_WW;
    localparam TONE_W = LTM_TONE_N * LTM_TONE_WW;
    localparam COL_W = $clog2(FINE_SAMPLES) + 1;
    localparam ROW_W = HEIGHT_W;
    localparam G_LANE_W = $clog2(LTM_G_WORD_SAMPLES);
    localparam GP_LANE_W = $clog2(LTM_GP_WORD_SAMPLES);
    localparam [G_LANE_W-1:0] G_LANE_LAST = {G_LANE_W{1'b1}};
    localparam [GP_LANE_W-1:0] GP_LANE_LAST = LTM_GP_WORD_SAMPLES - 1;
    localparam VG_W = LTM_G_W + 4;  // unsigned vertical sum, weight 8
    localparam SG_W = LTM_G_W + 7;  // unsigned 2-D sum, weight 64
    localparam VP_W = LTM_GP_W + 3;  // signed vertical sum
    localparam SP_W = LTM_EXP_SUM_W;  // signed 2-D sum
    localparam REMAP_W = LTM_DETAIL_WW + LTM_G_W + 3 - LTM_DETAIL_FRAC_W;  // F before the clamp, signed
    localparam SUM_W = LTM_GP_W + 1;  // expand(G'k+1) + f
    localparam [SG_W-1:0] EXP_ROUND_G = LTM_EXP_ROUND;
    localparam [SP_W-1:0] EXP_ROUND_P = LTM_EXP_ROUND;
    localparam [LTM_DETAIL_OUT_W-1:0] F_MAX = {LTM_DETAIL_OUT_W{1'b1}};
    localparam signed [SUM_W-1:0] GP_MAX = (1 <<< (LTM_GP_W - 1)) - 1;
    localparam signed [SUM_W-1:0] GP_MIN = -(1 <<< (LTM_GP_W - 1));
    localparam [CNT_W-1:0] OUT_ROWS_CNT = OUT_ROWS;

    // Stages of a sample after its issue (s0): store data in s2, column feed s3, window s6,
    // vertical sums s7, expand s8, |L| s9, F s11, signed f s12, G' s13.
    localparam FEED = 3;
    localparam WIN = FEED + LTM_LUT_LAT + 1;
    localparam VERT = WIN + 1;
    localparam EXPAND = VERT + 1;
    localparam MAG = EXPAND + 1;
    localparam REMAP = MAG + LTM_LUT_LAT;
    localparam SIGN = REMAP + 1;
    localparam LAST = SIGN + 1;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    input wire coll_fine_sof;  // first Gk sample of a frame written
    input wire coll_fine_ctx;
    input wire [CNT_W-1:0] coll_rows_fine;
    input wire [CNT_W-1:0] coll_rows_crs;
    input wire [CNT_W-1:0] coll_rows_gp;
    input wire [CNT_W-1:0] coll_out_release;  // release of the G'k store's reader
    output reg [SLOTS-1:0] coll_fine_rd_req;
    output reg [SLOTS*CNT_W-1:0] coll_fine_rd_row;
    output reg [FINE_AW-1:0] coll_fine_rd_word;
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [SLOTS*RAM_WORD_W-1:0] coll_fine_rd_data;  // slot 0 only
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [CNT_W-1:0] coll_fine_release;
    output reg [SLOTS-1:0] coll_crs_rd_req;
    output reg [SLOTS*CNT_W-1:0] coll_crs_rd_row;
    output reg [CRS_AW-1:0] coll_crs_rd_word;
    input wire [SLOTS*RAM_WORD_W-1:0] coll_crs_rd_data;
    output reg [CNT_W-1:0] coll_crs_release;
    output reg [SLOTS-1:0] coll_gp_rd_req;
    output reg [SLOTS*CNT_W-1:0] coll_gp_rd_row;
    output reg [GP_AW-1:0] coll_gp_rd_word;
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [SLOTS*RAM_WORD_W-1:0] coll_gp_rd_data;  // level 1 only
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [CNT_W-1:0] coll_gp_release;
    output wire coll_valid;
    output reg [LTM_GP_W-1:0] coll_data;
    output wire coll_ctx;
    output wire coll_sof;
    output wire coll_eol;
    output wire coll_eof;

    // CONTEXT FIELDS
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LTM_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:LTM_CFG_W];
    wire [LTM_CFG_W-1:0] cfg_ctx1 = regs_cfg[LTM_CFG_W+:LTM_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAME QUEUE
    // The contexts of the frames whose Gk rows have begun, two at most because a third frame
    // waits for a free context.
    reg [1:0] queue_ctx;
    reg queue_wr;
    reg queue_rd;
    reg [1:0] queue_count;
    wire queue_head = queue_ctx[queue_rd];

    // FRAME AND ROW STATE
    reg frame_open;
    reg frame_ctx;
    reg [ROW_W-1:0] frame_rows;  // nk
    reg [ROW_W-1:0] frame_crs_rows;  // nk+1
    reg [COL_W-1:0] frame_cols;  // mk
    reg [COL_W-1:0] frame_crs_cols;  // mk+1
    reg [CNT_W-1:0] base_fine;
    reg [CNT_W-1:0] base_crs;
    reg [CNT_W-1:0] base_gp;
    reg [CNT_W-1:0] out_count;  // G'k store count of the next row
    reg [ROW_W-1:0] row_y;
    reg [CNT_W-1:0] need_fine;  // store counts the next row waits for
    reg [CNT_W-1:0] need_crs;
    reg start_ok;
    reg run;

    wire load_now = !frame_open && (queue_count != 2'd0);
    wire start_now = frame_open && !run && start_ok;
    wire frame_last = (row_y + 1'b1 == frame_rows);

    wire [WIDTH_W-1:0] head_width = queue_head ? cfg_ctx1[LTM_CFG_WIDTH_LSB+:WIDTH_W] : cfg_ctx0[LTM_CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] head_height = queue_head ? cfg_ctx1[LTM_CFG_HEIGHT_LSB+:HEIGHT_W] :
        cfg_ctx0[LTM_CFG_HEIGHT_LSB+:HEIGHT_W];
    // Level sizes round up, ceil(H / 2^(k+1)) rows and ceil(W / 2^(k+1)) columns.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HEIGHT_W:0] rows_sum = {1'b0, head_height} + ((1 << (LEVEL + 1)) - 1);
    wire [HEIGHT_W:0] crs_rows_sum = {1'b0, head_height} + ((1 << (LEVEL + 2)) - 1);
    wire [WIDTH_W:0] cols_sum = {1'b0, head_width} + ((1 << (LEVEL + 1)) - 1);
    wire [WIDTH_W:0] crs_cols_sum = {1'b0, head_width} + ((1 << (LEVEL + 2)) - 1);
    wire [HEIGHT_W:0] rows_shift = rows_sum >> (LEVEL + 1);
    wire [HEIGHT_W:0] crs_rows_shift = crs_rows_sum >> (LEVEL + 2);
    wire [WIDTH_W:0] cols_shift = cols_sum >> (LEVEL + 1);
    wire [WIDTH_W:0] crs_cols_shift = crs_cols_sum >> (LEVEL + 2);
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ROW_W-1:0] head_rows = rows_shift[ROW_W-1:0];
    wire [ROW_W-1:0] head_crs_rows = crs_rows_shift[ROW_W-1:0];
    wire [COL_W-1:0] head_cols = cols_shift[COL_W-1:0];
    wire [COL_W-1:0] head_crs_cols = crs_cols_shift[COL_W-1:0];

    // Coarse rows of fine row y: q - 1, q, q + 1 for even y, q, q + 1 for odd y, mirrored.
    wire [ROW_W-1:0] row_q = row_y >> 1;
    wire row_odd = row_y[0];
    wire top_mirror = (row_q == {ROW_W{1'b0}});
    wire bottom_mirror = (row_q + 1'b1 >= frame_crs_rows);
    wire [SLOTS-1:0] slot_req = {!bottom_mirror, 1'b1, !top_mirror && (!row_odd || bottom_mirror)};
    wire [CNT_W-1:0] crs_count = base_crs + row_q[CNT_W-1:0];
    wire [CNT_W-1:0] gp_count = base_gp + row_q[CNT_W-1:0];
    wire [CNT_W-1:0] fine_count = base_fine + row_y[CNT_W-1:0];
    wire [CNT_W-1:0] low_offset = (top_mirror || (row_odd && !bottom_mirror)) ? {CNT_W{1'b0}} : {{(CNT_W - 1) {1'b0}}, 1'b1};

    // Need of the row after this one: fine row y + 1 and coarse rows up to min(q' + 1, n - 1).
    wire [ROW_W-1:0] next_q = (row_y + 1'b1) >> 1;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ROW_W-1:0] next_need = (next_q + 1'b1 >= frame_crs_rows) ? frame_crs_rows - 1'b1 : next_q + 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [CNT_W-1:0] base_fine_next = base_fine + frame_rows[CNT_W-1:0];
    wire [CNT_W-1:0] base_crs_next = base_crs + frame_crs_rows[CNT_W-1:0];

    // START CONDITION
    // Every count difference stays far below 2^(CNT_W-1), so its sign bit tells the order.
    wire [CNT_W-1:0] fine_left = coll_rows_fine - need_fine;
    wire [CNT_W-1:0] crs_left = coll_rows_crs - need_crs;
    wire [CNT_W-1:0] gp_left = coll_rows_gp - (need_crs - base_crs + base_gp);
    wire [CNT_W-1:0] out_held = out_count - coll_out_release;
    wire fine_ready = !fine_left[CNT_W-1] && (fine_left != {CNT_W{1'b0}});
    wire crs_ready = !crs_left[CNT_W-1] && (crs_left != {CNT_W{1'b0}});
    wire gp_ready = !TONE ? (!gp_left[CNT_W-1] && (gp_left != {CNT_W{1'b0}})) : 1'b1;
    wire out_free = (out_held < OUT_ROWS_CNT);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            start_ok <= 1'b0;
        end else begin
            start_ok <= frame_open && !run && !start_now && fine_ready && crs_ready && gp_ready && out_free;
        end
    end

    // FRAMES AND ROWS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            queue_ctx      <= 2'b00;
            queue_wr       <= 1'b0;
            queue_rd       <= 1'b0;
            queue_count    <= 2'd0;
            frame_open     <= 1'b0;
            frame_ctx      <= 1'b0;
            frame_rows     <= {ROW_W{1'b0}};
            frame_crs_rows <= {ROW_W{1'b0}};
            frame_cols     <= {COL_W{1'b0}};
            frame_crs_cols <= {COL_W{1'b0}};
            base_fine      <= {CNT_W{1'b0}};
            base_crs       <= {CNT_W{1'b0}};
            base_gp        <= {CNT_W{1'b0}};
            out_count      <= {CNT_W{1'b0}};
            row_y          <= {ROW_W{1'b0}};
            need_fine      <= {CNT_W{1'b0}};
            need_crs       <= {CNT_W{1'b0}};
        end else begin
            if (coll_fine_sof) begin
                queue_ctx[queue_wr] <= coll_fine_ctx;
                queue_wr            <= !queue_wr;
            end
            queue_count <= queue_count + {1'b0, coll_fine_sof} - {1'b0, load_now};
            if (load_now) begin
                queue_rd       <= !queue_rd;
                frame_open     <= 1'b1;
                frame_ctx      <= queue_head;
                frame_rows     <= head_rows;
                frame_crs_rows <= head_crs_rows;
                frame_cols     <= head_cols;
                frame_crs_cols <= head_crs_cols;
                row_y          <= {ROW_W{1'b0}};
                need_fine      <= base_fine;
                need_crs       <= base_crs + 1'b1;
            end else if (start_now) begin
                out_count <= out_count + 1'b1;
                if (frame_last) begin
                    frame_open <= 1'b0;
                    base_fine  <= base_fine_next;
                    base_crs   <= base_crs_next;
                    base_gp    <= base_gp + frame_crs_rows[CNT_W-1:0];
                end else begin
                    row_y     <= row_y + 1'b1;
                    need_fine <= fine_count + 1'b1;
                    need_crs  <= base_crs + next_need[CNT_W-1:0];
                end
            end
        end
    end

    // ROW RUN
    // A run issues a feed of coarse column 0 and then one sample a clock. Coarse column c + 1
    // enters the window at every even x = 2c, and column 1 at x = 0.
    reg [COL_W-1:0] run_x;
    reg [COL_W-1:0] run_cols;
    reg [COL_W-1:0] run_crs_cols;
    reg [COL_W-1:0] col_next;  // coarse column of the next step
    reg run_first_row;
    reg run_last_row;
    reg run_ctx;
    reg run_odd;
    reg run_top_mirror;
    reg run_bottom_mirror;
    reg [SLOTS-1:0] run_slots;
    reg [G_LANE_W-1:0] fine_lane;
    reg [FINE_AW-1:0] fine_word;
    reg [G_LANE_W-1:0] crs_lane;
    reg [CRS_AW-1:0] crs_word;
    reg [GP_LANE_W-1:0] gp_lane;
    reg [GP_AW-1:0] gp_word;
    reg [CNT_W-1:0] release_row_fine;  // releases of this row, taken when its feed starts
    reg [CNT_W-1:0] release_row_crs;
    reg [CNT_W-1:0] release_row_gp;
    reg [CNT_W-1:0] release_end_fine;  // releases at the end of the frame
    reg [CNT_W-1:0] release_end_crs;
    reg [CNT_W-1:0] release_end_gp;

    wire run_step = run && !run_x[0] && (run_x != {COL_W{1'b0}});
    wire run_edge = (col_next >= run_crs_cols);
    wire run_end = (run_x + 1'b1 == run_cols);
    wire crs_read = run_step && !run_edge && (crs_lane == {G_LANE_W{1'b0}});
    wire gp_read = run_step && !run_edge && (gp_lane == {GP_LANE_W{1'b0}});
    wire fine_read = run && (fine_lane == {G_LANE_W{1'b0}});

    // Issue flags (s0) of the sample or feed in flight
    reg smp_s0;
    reg pro_s0;
    reg first_s0;
    reg step_s0;
    reg edge_s0;
    reg xodd_s0;
    reg sof_s0;
    reg eol_s0;
    reg eof_s0;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            run               <= 1'b0;
            run_x             <= {COL_W{1'b0}};
            run_cols          <= {COL_W{1'b0}};
            run_crs_cols      <= {COL_W{1'b0}};
            col_next          <= {COL_W{1'b0}};
            run_first_row     <= 1'b0;
            run_last_row      <= 1'b0;
            run_ctx           <= 1'b0;
            run_odd           <= 1'b0;
            run_top_mirror    <= 1'b0;
            run_bottom_mirror <= 1'b0;
            run_slots         <= {SLOTS{1'b0}};
            fine_lane         <= {G_LANE_W{1'b0}};
            fine_word         <= {FINE_AW{1'b0}};
            crs_lane          <= {G_LANE_W{1'b0}};
            crs_word          <= {CRS_AW{1'b0}};
            gp_lane           <= {GP_LANE_W{1'b0}};
            gp_word           <= {GP_AW{1'b0}};
            release_row_fine  <= {CNT_W{1'b0}};
            release_row_crs   <= {CNT_W{1'b0}};
            release_row_gp    <= {CNT_W{1'b0}};
            release_end_fine  <= {CNT_W{1'b0}};
            release_end_crs   <= {CNT_W{1'b0}};
            release_end_gp    <= {CNT_W{1'b0}};
            smp_s0            <= 1'b0;
            pro_s0            <= 1'b0;
            first_s0          <= 1'b0;
            step_s0           <= 1'b0;
            edge_s0           <= 1'b0;
            xodd_s0           <= 1'b0;
            sof_s0            <= 1'b0;
            eol_s0            <= 1'b0;
            eof_s0            <= 1'b0;
            coll_fine_rd_req  <= {SLOTS{1'b0}};
            coll_fine_rd_row  <= {(SLOTS * CNT_W) {1'b0}};
            coll_fine_rd_word <= {FINE_AW{1'b0}};
            coll_crs_rd_req   <= {SLOTS{1'b0}};
            coll_crs_rd_row   <= {(SLOTS * CNT_W) {1'b0}};
            coll_crs_rd_word  <= {CRS_AW{1'b0}};
            coll_gp_rd_req    <= {SLOTS{1'b0}};
            coll_gp_rd_row    <= {(SLOTS * CNT_W) {1'b0}};
            coll_gp_rd_word   <= {GP_AW{1'b0}};
        end else begin
            smp_s0           <= run;
            pro_s0           <= start_now;
            first_s0         <= run && (run_x == {COL_W{1'b0}});
            step_s0          <= start_now || run_step || (run && (run_x == {COL_W{1'b0}}));
            edge_s0          <= run_step && run_edge;
            xodd_s0          <= run_x[0];
            sof_s0           <= run && run_first_row && (run_x == {COL_W{1'b0}});
            eol_s0           <= run && run_end;
            eof_s0           <= run && run_end && run_last_row;
            coll_fine_rd_req <= {{(SLOTS - 1) {1'b0}}, fine_read};
            coll_crs_rd_req  <= start_now ? slot_req : {SLOTS{crs_read}} & run_slots;
            coll_gp_rd_req   <= (start_now && !TONE) ? slot_req : {SLOTS{gp_read && !TONE}} & run_slots;
            if (start_now) begin
                run               <= 1'b1;
                run_x             <= {COL_W{1'b0}};
                run_cols          <= frame_cols;
                run_crs_cols      <= frame_crs_cols;
                col_next          <= {{(COL_W - 2) {1'b0}}, 2'd2};
                run_first_row     <= (row_y == {ROW_W{1'b0}});
                run_last_row      <= frame_last;
                run_ctx           <= frame_ctx;
                run_odd           <= row_odd;
                run_top_mirror    <= top_mirror;
                run_bottom_mirror <= bottom_mirror;
                run_slots         <= slot_req;
                fine_lane         <= {G_LANE_W{1'b0}};
                fine_word         <= {FINE_AW{1'b0}};
                crs_lane          <= {{(G_LANE_W - 2) {1'b0}}, 2'd2};
                crs_word          <= {CRS_AW{1'b0}};
                gp_lane           <= {{(GP_LANE_W - 2) {1'b0}}, 2'd2};
                gp_word           <= {GP_AW{1'b0}};
                release_row_fine  <= fine_count;
                release_row_crs   <= crs_count - low_offset;
                release_row_gp    <= gp_count - low_offset;
                if (frame_last) begin
                    release_end_fine <= base_fine_next;
                    release_end_crs  <= base_crs_next;
                    release_end_gp   <= base_gp + frame_crs_rows[CNT_W-1:0];
                end
                coll_fine_rd_row <= {3{fine_count}};
                coll_crs_rd_row  <= {crs_count + 1'b1, crs_count, crs_count - 1'b1};
                coll_gp_rd_row   <= {gp_count + 1'b1, gp_count, gp_count - 1'b1};
                coll_crs_rd_word <= {CRS_AW{1'b0}};
                coll_gp_rd_word  <= {GP_AW{1'b0}};
            end else if (run) begin
                run_x             <= run_x + 1'b1;
                run               <= !run_end;
                fine_lane         <= fine_lane + 1'b1;
                coll_fine_rd_word <= fine_word;
                if (fine_lane == G_LANE_LAST) begin
                    fine_word <= fine_word + 1'b1;
                end
                coll_crs_rd_word <= crs_word;
                coll_gp_rd_word  <= gp_word;
                if (run_step) begin
                    col_next <= col_next + 1'b1;
                    crs_lane <= (crs_lane == G_LANE_LAST) ? {G_LANE_W{1'b0}} : crs_lane + 1'b1;
                    gp_lane  <= (gp_lane == GP_LANE_LAST) ? {GP_LANE_W{1'b0}} : gp_lane + 1'b1;
                    if (crs_lane == G_LANE_LAST) begin
                        crs_word <= crs_word + 1'b1;
                    end
                    if (gp_lane == GP_LANE_LAST) begin
                        gp_word <= gp_word + 1'b1;
                    end
                end
            end
        end
    end

    // STAGE FLAGS
    reg [LAST:1] smp_q;
    reg [LAST:1] ctx_q;
    reg [LAST:1] sof_q;
    reg [LAST:1] eol_q;
    reg [LAST:1] eof_q;
    reg [WIN-1:1] pro_q;
    reg [WIN-1:1] first_q;
    reg [WIN-1:1] step_q;
    reg [WIN-1:1] edge_q;
    reg [FEED-1:1] fine_rd_q;
    reg [FEED-1:1] crs_rd_q;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [FEED-1:1] gp_rd_q;  // level 1 only
    /* verilator lint_on UNUSEDSIGNAL */
    reg [VERT:1] xodd_q;
    reg [WIN:1] odd_q;
    reg [WIN:1] top_q;
    reg [WIN:1] bottom_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_q     <= {LAST{1'b0}};
            ctx_q     <= {LAST{1'b0}};
            sof_q     <= {LAST{1'b0}};
            eol_q     <= {LAST{1'b0}};
            eof_q     <= {LAST{1'b0}};
            pro_q     <= {(WIN - 1) {1'b0}};
            first_q   <= {(WIN - 1) {1'b0}};
            step_q    <= {(WIN - 1) {1'b0}};
            edge_q    <= {(WIN - 1) {1'b0}};
            fine_rd_q <= {(FEED - 1) {1'b0}};
            crs_rd_q  <= {(FEED - 1) {1'b0}};
            gp_rd_q   <= {(FEED - 1) {1'b0}};
            xodd_q    <= {VERT{1'b0}};
            odd_q     <= {WIN{1'b0}};
            top_q     <= {WIN{1'b0}};
            bottom_q  <= {WIN{1'b0}};
        end else begin
            smp_q     <= {smp_q[LAST-1:1], smp_s0};
            ctx_q     <= {ctx_q[LAST-1:1], run_ctx};
            sof_q     <= {sof_q[LAST-1:1], sof_s0};
            eol_q     <= {eol_q[LAST-1:1], eol_s0};
            eof_q     <= {eof_q[LAST-1:1], eof_s0};
            pro_q     <= {pro_q[WIN-2:1], pro_s0};
            first_q   <= {first_q[WIN-2:1], first_s0};
            step_q    <= {step_q[WIN-2:1], step_s0};
            edge_q    <= {edge_q[WIN-2:1], edge_s0};
            fine_rd_q <= {fine_rd_q[FEED-2:1], |coll_fine_rd_req};
            crs_rd_q  <= {crs_rd_q[FEED-2:1], |coll_crs_rd_req};
            gp_rd_q   <= {gp_rd_q[FEED-2:1], |coll_gp_rd_req};
            xodd_q    <= {xodd_q[VERT-1:1], xodd_s0};
            odd_q     <= {odd_q[WIN-1:1], run_odd};
            top_q     <= {top_q[WIN-1:1], run_top_mirror};
            bottom_q  <= {bottom_q[WIN-1:1], run_bottom_mirror};
        end
    end

    // RELEASES
    // A row is released once the data of its last read is in, at the feed of the next row or
    // of the frame's last sample.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            coll_fine_release <= {CNT_W{1'b0}};
            coll_crs_release  <= {CNT_W{1'b0}};
            coll_gp_release   <= {CNT_W{1'b0}};
        end else if (smp_q[FEED-1] && eof_q[FEED-1]) begin
            coll_fine_release <= release_end_fine;
            coll_crs_release  <= release_end_crs;
            coll_gp_release   <= release_end_gp;
        end else if (pro_q[FEED-1]) begin
            coll_fine_release <= release_row_fine;
            coll_crs_release  <= release_row_crs;
            coll_gp_release   <= release_row_gp;
        end
    end

    // FINE ROW FEED
    reg [LTM_G_W-1:0] fine_q[FEED:EXPAND];
    reg [RAM_WORD_W-1:0] fine_held;
    integer stage;

    always @(posedge clk) begin
        if (smp_q[FEED-1]) begin
            if (fine_rd_q[FEED-1]) begin
                fine_q[FEED] <= coll_fine_rd_data[LTM_G_W-1:0];
                fine_held    <= coll_fine_rd_data[RAM_WORD_W-1:0] >> LTM_G_W;
            end else begin
                fine_q[FEED] <= fine_held[LTM_G_W-1:0];
                fine_held    <= fine_held >> LTM_G_W;
            end
        end
        for (stage = FEED + 1; stage <= EXPAND; stage = stage + 1) begin
            fine_q[stage] <= fine_q[stage-1];
        end
    end

    // COARSE COLUMN FEEDS AND WINDOWS
    // Each slot keeps the rest of its last word, shifted down a sample per feed.
    reg [ LTM_G_W-1:0] g_win [0:SLOTS-1][0:2];
    reg [LTM_GP_W-1:0] gp_win[0:SLOTS-1][0:2];

    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            wire [RAM_WORD_W-1:0] crs_word_in = coll_crs_rd_data[slot*RAM_WORD_W+:RAM_WORD_W];
            reg [RAM_WORD_W-1:0] crs_held;
            reg [LTM_G_W-1:0] g_new_s3;
            reg [LTM_G_W-1:0] g_new_q[FEED+1:WIN-1];
            wire [LTM_GP_W-1:0] gp_new;
            wire feed_in = step_q[FEED-1] && !edge_q[FEED-1];

            always @(posedge clk) begin
                if (feed_in) begin
                    if (crs_rd_q[FEED-1]) begin
                        g_new_s3 <= crs_word_in[LTM_G_W-1:0];
                        crs_held <= crs_word_in >> LTM_G_W;
                    end else begin
                        g_new_s3 <= crs_held[LTM_G_W-1:0];
                        crs_held <= crs_held >> LTM_G_W;
                    end
                end
                g_new_q[FEED+1] <= g_new_s3;
                for (stage = FEED + 2; stage < WIN; stage = stage + 1) begin
                    g_new_q[stage] <= g_new_q[stage-1];
                end
            end

            if (TONE) begin : g_tone
                // Each slot loads its table as the row's first feed reaches it, so the samples
                // ahead keep the table of their own frame.
                wire [TONE_W-1:0] tone_table = ctx_q[FEED-1] ? cfg_ctx1[LTM_CFG_TONE_LSB+:TONE_W] :
                    cfg_ctx0[LTM_CFG_TONE_LSB+:TONE_W];
                reg [TONE_W-1:0] table_s3;

                always @(posedge clk) begin
                    if (pro_q[FEED-1]) begin
                        table_s3 <= tone_table;
                    end
                end

                stn_lut_interp #(
                    .KNOTS      (LTM_TONE_N),
                    .ENTRY_W    (LTM_TONE_WW),
                    .OUT_W      (LTM_GP_W),
                    .ROUND_SHIFT(LTM_TONE_FRAC_W),
                    .INDEX_W    (LTM_G_W),
                    .FRAC_W     (LTM_TONE_FRAC_W),
                    .SIGNED     (1),
                    .EXTEND     (0)
                ) u_tone (
                    .clk     (clk),
                    .table_in(table_s3),
                    .index   (g_new_s3),
                    .value   (gp_new)
                );
            end else begin : g_stored
                wire [RAM_WORD_W-1:0] gp_word_in = coll_gp_rd_data[slot*RAM_WORD_W+:RAM_WORD_W];
                reg [RAM_WORD_W-1:0] gp_held;
                reg [LTM_GP_W-1:0] gp_new_s3;
                reg [LTM_GP_W-1:0] gp_new_q[FEED+1:WIN-1];

                always @(posedge clk) begin
                    if (feed_in) begin
                        if (gp_rd_q[FEED-1]) begin
                            gp_new_s3 <= gp_word_in[LTM_GP_W-1:0];
                            gp_held   <= gp_word_in >> LTM_GP_W;
                        end else begin
                            gp_new_s3 <= gp_held[LTM_GP_W-1:0];
                            gp_held   <= gp_held >> LTM_GP_W;
                        end
                    end
                    gp_new_q[FEED+1] <= gp_new_s3;
                    for (stage = FEED + 2; stage < WIN; stage = stage + 1) begin
                        gp_new_q[stage] <= gp_new_q[stage-1];
                    end
                end

                assign gp_new = gp_new_q[WIN-1];
            end

            // Column 0 goes in first, and column 1 then also takes the place of column -1.
            always @(posedge clk) begin
                if (step_q[WIN-1]) begin
                    if (first_q[WIN-1]) begin
                        g_win[slot][0]  <= g_new_q[WIN-1];
                        gp_win[slot][0] <= gp_new;
                    end else begin
                        g_win[slot][0]  <= g_win[slot][1];
                        gp_win[slot][0] <= gp_win[slot][1];
                    end
                    g_win[slot][1]  <= g_win[slot][2];
                    gp_win[slot][1] <= gp_win[slot][2];
                    if (edge_q[WIN-1]) begin
                        g_win[slot][2]  <= g_win[slot][1];
                        gp_win[slot][2] <= gp_win[slot][1];
                    end else begin
                        g_win[slot][2]  <= g_new_q[WIN-1];
                        gp_win[slot][2] <= gp_new;
                    end
                end
            end
        end
    endgenerate

    // VERTICAL SUMS
    // Weights 1 6 1 on rows q - 1, q, q + 1 for an even fine row, 4 4 on rows q, q + 1 for an
    // odd one.
    reg [LTM_G_W-1:0] g_top[0:2];
    reg [LTM_G_W-1:0] g_mid[0:2];
    reg [LTM_G_W-1:0] g_bot[0:2];
    reg [LTM_GP_W-1:0] gp_top[0:2];
    reg [LTM_GP_W-1:0] gp_mid[0:2];
    reg [LTM_GP_W-1:0] gp_bot[0:2];
    reg [VG_W-1:0] g_vert[0:2];
    reg signed [VP_W-1:0] gp_vert[0:2];

    integer col;

    always @* begin
        for (col = 0; col < 3; col = col + 1) begin
            g_top[col]  = top_q[WIN] ? g_win[2][col] : g_win[0][col];
            g_mid[col]  = g_win[1][col];
            g_bot[col]  = bottom_q[WIN] ? g_win[0][col] : g_win[2][col];
            gp_top[col] = top_q[WIN] ? gp_win[2][col] : gp_win[0][col];
            gp_mid[col] = gp_win[1][col];
            gp_bot[col] = bottom_q[WIN] ? gp_win[0][col] : gp_win[2][col];
        end
    end

    always @(posedge clk) begin
        for (col = 0; col < 3; col = col + 1) begin
            if (odd_q[WIN]) begin
                g_vert[col] <= ({4'b0000, g_mid[col]} << 2) + ({4'b0000, g_bot[col]} << 2);
                gp_vert[col] <= ($signed(
                    {{3{gp_mid[col][LTM_GP_W-1]}}, gp_mid[col]}
                ) <<< 2) + ($signed(
                    {{3{gp_bot[col][LTM_GP_W-1]}}, gp_bot[col]}
                ) <<< 2);
            end else begin
                g_vert[col] <= {4'b0000, g_top[col]} + {4'b0000, g_bot[col]} + ({4'b0000, g_mid[col]} << 2) +
                    ({4'b0000, g_mid[col]} << 1);
                gp_vert[col] <= $signed(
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
    // Even x takes columns c - 1, c, c + 1 with weights 1 6 1, odd x columns c, c + 1 with 4 4.
    // The rounding constant goes into the same sum.
    wire [SG_W-1:0] g_vert0 = {3'b000, g_vert[0]};
    wire [SG_W-1:0] g_vert1 = {3'b000, g_vert[1]};
    wire [SG_W-1:0] g_vert2 = {3'b000, g_vert[2]};
    wire signed [SP_W-1:0] gp_vert0 = {{3{gp_vert[0][VP_W-1]}}, gp_vert[0]};
    wire signed [SP_W-1:0] gp_vert1 = {{3{gp_vert[1][VP_W-1]}}, gp_vert[1]};
    wire signed [SP_W-1:0] gp_vert2 = {{3{gp_vert[2][VP_W-1]}}, gp_vert[2]};
    reg [SG_W-1:0] g_sum;
    reg signed [SP_W-1:0] gp_sum;

    always @(posedge clk) begin
        if (xodd_q[VERT]) begin
            g_sum  <= (g_vert1 << 2) + (g_vert2 << 2) + EXP_ROUND_G;
            gp_sum <= (gp_vert1 <<< 2) + (gp_vert2 <<< 2) + EXP_ROUND_P;
        end else begin
            g_sum  <= g_vert0 + g_vert2 + (g_vert1 << 2) + (g_vert1 << 1) + EXP_ROUND_G;
            gp_sum <= gp_vert0 + gp_vert2 + (gp_vert1 <<< 2) + (gp_vert1 <<< 1) + EXP_ROUND_P;
        end
    end

    // The sums stay within the sample ranges, so the bits above them are zero or sign.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SG_W-1:0] g_sum_bits = g_sum;
    wire [SP_W-1:0] gp_sum_bits = gp_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [LTM_G_W-1:0] expand_g = g_sum_bits[LTM_EXP_SHIFT+:LTM_G_W];
    wire signed [LTM_GP_W-1:0] expand_gp = gp_sum_bits[LTM_EXP_SHIFT+:LTM_GP_W];

    // LAPLACIAN MAGNITUDE
    // Both differences are formed at once and the sign of the first picks one.
    wire signed [LTM_L_W-1:0] lap = $signed({1'b0, fine_q[EXPAND]}) - $signed({1'b0, expand_g});
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [LTM_L_W-1:0] lap_neg = $signed({1'b0, expand_g}) - $signed({1'b0, fine_q[EXPAND]});
    /* verilator lint_on UNUSEDSIGNAL */
    reg [LTM_G_W-1:0] mag_s9;
    reg [SIGN:MAG] neg_q;
    reg signed [LTM_GP_W-1:0] base_q[MAG:SIGN];

    always @(posedge clk) begin
        mag_s9 <= lap[LTM_L_W-1] ? lap_neg[LTM_G_W-1:0] : lap[LTM_G_W-1:0];
        neg_q[MAG] <= lap[LTM_L_W-1];
        base_q[MAG] <= expand_gp;
        for (stage = MAG + 1; stage <= SIGN; stage = stage + 1) begin
            neg_q[stage]  <= neg_q[stage-1];
            base_q[stage] <= base_q[stage-1];
        end
    end

    // DETAIL REMAP
    wire [DETAIL_W-1:0] detail_table = ctx_q[MAG-1] ? cfg_ctx1[DETAIL_LSB+:DETAIL_W] : cfg_ctx0[DETAIL_LSB+:DETAIL_W];
    reg  [DETAIL_W-1:0] detail_s9;
    wire [ REMAP_W-1:0] remap;

    always @(posedge clk) begin
        if (smp_q[MAG-1] && !smp_q[MAG]) begin
            detail_s9 <= detail_table;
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
        .table_in(detail_s9),
        .index   (mag_s9),
        .value   (remap)
    );

    // SIGNED DETAIL AND COLLAPSE
    // The extended last segment can leave 0 to 65535, so F is clamped here.
    wire remap_low = remap[REMAP_W-1];
    wire remap_high = !remap_low && (remap[REMAP_W-2:LTM_DETAIL_OUT_W] != {(REMAP_W - 1 - LTM_DETAIL_OUT_W) {1'b0}});
    wire [LTM_DETAIL_OUT_W-1:0] f_mag = remap_low ? {LTM_DETAIL_OUT_W{1'b0}} : remap_high ? F_MAX :
        remap[LTM_DETAIL_OUT_W-1:0];
    reg signed [LTM_L_W-1:0] f_s12;

    always @(posedge clk) begin
        f_s12 <= neg_q[REMAP] ? -$signed({1'b0, f_mag}) : $signed({1'b0, f_mag});
    end

    wire signed [SUM_W-1:0] sum = $signed(
        {base_q[SIGN][LTM_GP_W-1], base_q[SIGN]}
    ) + $signed(
        {{(SUM_W - LTM_L_W) {f_s12[LTM_L_W-1]}}, f_s12}
    );

    always @(posedge clk) begin
        if (sum > GP_MAX) begin
            coll_data <= GP_MAX[LTM_GP_W-1:0];
        end else if (sum < GP_MIN) begin
            coll_data <= GP_MIN[LTM_GP_W-1:0];
        end else begin
            coll_data <= sum[LTM_GP_W-1:0];
        end
    end

    assign coll_valid = smp_q[LAST];
    assign coll_ctx   = smp_q[LAST] && ctx_q[LAST];
    assign coll_sof   = smp_q[LAST] && sof_q[LAST];
    assign coll_eol   = smp_q[LAST] && eol_q[LAST];
    assign coll_eof   = smp_q[LAST] && eof_q[LAST];

endmodule
