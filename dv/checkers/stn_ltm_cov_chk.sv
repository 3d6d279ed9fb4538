// Cover points of the local tone mapper's test plan, taken from the unit ports of stn_ltm_top.
module stn_ltm_cov_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ing_sof_req,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_ctx,
    out_frame_done,
    out_done_ctx,
    ing_valid,
    ring_ready,
    ing_ctx,
    ing_sof,
    ing_eol,
    ing_pad,
    g0_valid,
    g0_ctx,
    g0_sof,
    red_valid,
    red_ctx,
    red_sof,
    red_eof,
    coll_valid,
    coll_ctx,
    coll_sof,
    coll_eof,
    coll0_g,
    coll0_limited,
    st_wr_valid,
    st_wr_eol,
    g1_release,
    gp2_release,
    gp1_release,
    gain_stat_valid,
    gain_clamped,
    m_axis_tvalid,
    m_axis_tready
);

    `include "stn_ltm_defs.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    input wire ing_sof_req;
    input wire regs_sof_ack;
    input wire regs_sof_drop;
    input wire regs_sof_ctx;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire ing_valid;
    input wire ring_ready;
    input wire ing_ctx;
    input wire ing_sof;
    input wire ing_eol;
    input wire ing_pad;
    input wire g0_valid;  // input side G0
    input wire g0_ctx;
    input wire g0_sof;
    input wire [2:0] red_valid;  // index k for the reduce to level k + 1
    input wire [2:0] red_ctx;
    input wire [2:0] red_sof;
    input wire [2:0] red_eof;
    input wire [2:0] coll_valid;  // index k for the collapse to level k
    input wire [2:0] coll_ctx;
    input wire [2:0] coll_sof;
    input wire [2:0] coll_eof;
    input wire [LTM_QPC*LTM_GAIN_W-1:0] coll0_g;
    input wire [LTM_QPC-1:0] coll0_limited;
    input wire [4:0] st_wr_valid;  // G1, G2, G3, G'2 and G'1 stores, G2 and G3 unused
    input wire [4:0] st_wr_eol;
    input wire [2*CNT_W-1:0] g1_release;
    input wire [CNT_W-1:0] gp2_release;
    input wire [CNT_W-1:0] gp1_release;
    input wire gain_stat_valid;
    input wire [2:0] gain_clamped;
    input wire m_axis_tvalid;
    input wire m_axis_tready;

    // LEVEL SIZES
    // Level k of a frame is ceil(W / 2^(k+1)) samples by ceil(H / 2^(k+1)) rows.
    function automatic int level_size(input int size, input int level);
        level_size = (size + (2 << level) - 1) >> (level + 1);
    endfunction

    function automatic int width_of(input bit ctx, input int level);
        width_of = level_size(int'(regs_cfg[ctx*LTM_CFG_W+LTM_CFG_WIDTH_LSB+:WIDTH_W]), level);
    endfunction

    function automatic int height_of(input bit ctx, input int level);
        height_of = level_size(int'(regs_cfg[ctx*LTM_CFG_W+LTM_CFG_HEIGHT_LSB+:HEIGHT_W]), level);
    endfunction

    wire g1_start = red_valid[0] && red_sof[0];
    wire g2_start = red_valid[1] && red_sof[1];
    wire g3_start = red_valid[2] && red_sof[2];

    // A legal width is a multiple of 4, so level 0 is never odd across.
    c_g0_width_even : cover property (@(posedge clk) disable iff (!rst_n)
        g0_valid && g0_sof && width_of(g0_ctx, 0) % 2 == 0);
    c_g0_height_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g0_valid && g0_sof && height_of(g0_ctx, 0) % 2 == 1);
    c_g0_height_even : cover property (@(posedge clk) disable iff (!rst_n)
        g0_valid && g0_sof && height_of(g0_ctx, 0) % 2 == 0);
    c_g1_width_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g1_start && width_of(red_ctx[0], 1) % 2 == 1);
    c_g1_width_even : cover property (@(posedge clk) disable iff (!rst_n)
        g1_start && width_of(red_ctx[0], 1) % 2 == 0);
    c_g1_height_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g1_start && height_of(red_ctx[0], 1) % 2 == 1);
    c_g1_height_even : cover property (@(posedge clk) disable iff (!rst_n)
        g1_start && height_of(red_ctx[0], 1) % 2 == 0);
    c_g2_width_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g2_start && width_of(red_ctx[1], 2) % 2 == 1);
    c_g2_width_even : cover property (@(posedge clk) disable iff (!rst_n)
        g2_start && width_of(red_ctx[1], 2) % 2 == 0);
    c_g2_height_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g2_start && height_of(red_ctx[1], 2) % 2 == 1);
    c_g2_height_even : cover property (@(posedge clk) disable iff (!rst_n)
        g2_start && height_of(red_ctx[1], 2) % 2 == 0);
    c_g3_width_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g3_start && width_of(red_ctx[2], 3) % 2 == 1);
    c_g3_width_even : cover property (@(posedge clk) disable iff (!rst_n)
        g3_start && width_of(red_ctx[2], 3) % 2 == 0);
    c_g3_height_odd : cover property (@(posedge clk) disable iff (!rst_n)
        g3_start && height_of(red_ctx[2], 3) % 2 == 1);
    c_g3_height_even : cover property (@(posedge clk) disable iff (!rst_n)
        g3_start && height_of(red_ctx[2], 3) % 2 == 0);

    // MIRRORED ROWS
    // The first row of a reduce or expand mirrors the rows above the level, and its last row
    // mirrors one row below an even level and two below an odd one.
    c_reduce_top_g1 : cover property (@(posedge clk) disable iff (!rst_n) g1_start);
    c_reduce_top_g2 : cover property (@(posedge clk) disable iff (!rst_n) g2_start);
    c_reduce_top_g3 : cover property (@(posedge clk) disable iff (!rst_n) g3_start);
    c_reduce_bottom_odd_g1 : cover property (@(posedge clk) disable iff (!rst_n)
        red_valid[0] && red_eof[0] && height_of(red_ctx[0], 0) % 2 == 1);
    c_reduce_bottom_even_g1 : cover property (@(posedge clk) disable iff (!rst_n)
        red_valid[0] && red_eof[0] && height_of(red_ctx[0], 0) % 2 == 0);
    c_reduce_bottom_odd_g2 : cover property (@(posedge clk) disable iff (!rst_n)
        red_valid[1] && red_eof[1] && height_of(red_ctx[1], 1) % 2 == 1);
    c_reduce_bottom_even_g2 : cover property (@(posedge clk) disable iff (!rst_n)
        red_valid[1] && red_eof[1] && height_of(red_ctx[1], 1) % 2 == 0);
    c_reduce_bottom_odd_g3 : cover property (@(posedge clk) disable iff (!rst_n)
        red_valid[2] && red_eof[2] && height_of(red_ctx[2], 2) % 2 == 1);
    c_reduce_bottom_even_g3 : cover property (@(posedge clk) disable iff (!rst_n)
        red_valid[2] && red_eof[2] && height_of(red_ctx[2], 2) % 2 == 0);
    c_expand_top_l0 : cover property (@(posedge clk) disable iff (!rst_n) coll_valid[0] && coll_sof[0]);
    c_expand_top_l1 : cover property (@(posedge clk) disable iff (!rst_n) coll_valid[1] && coll_sof[1]);
    c_expand_top_l2 : cover property (@(posedge clk) disable iff (!rst_n) coll_valid[2] && coll_sof[2]);
    c_expand_bottom_odd_l0 : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[0] && coll_eof[0] && height_of(coll_ctx[0], 0) % 2 == 1);
    c_expand_bottom_even_l0 : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[0] && coll_eof[0] && height_of(coll_ctx[0], 0) % 2 == 0);
    c_expand_bottom_odd_l1 : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[1] && coll_eof[1] && height_of(coll_ctx[1], 1) % 2 == 1);
    c_expand_bottom_even_l1 : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[1] && coll_eof[1] && height_of(coll_ctx[1], 1) % 2 == 0);
    c_expand_bottom_odd_l2 : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[2] && coll_eof[2] && height_of(coll_ctx[2], 2) % 2 == 1);
    c_expand_bottom_even_l2 : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[2] && coll_eof[2] && height_of(coll_ctx[2], 2) % 2 == 0);

    // PADDED QUADS
    wire ing_accept = ing_valid && ring_ready;
    int input_row;
    wire [31:0] row_now = ing_sof ? 0 : input_row;
    wire [31:0] quad_row = row_now >> 1;
    wire [31:0] last_quad_row = height_of(ing_ctx, 0) - 1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) input_row <= 0;
        else if (ing_accept && ing_eol) input_row <= row_now + 1;
    end

    c_pad_first_quad_row : cover property (@(posedge clk) disable iff (!rst_n)
        ing_accept && ing_pad && quad_row == 0);
    c_pad_middle_quad_row : cover property (@(posedge clk) disable iff (!rst_n)
        ing_accept && ing_pad && quad_row > 0 && quad_row < last_quad_row);
    c_pad_last_quad_row : cover property (@(posedge clk) disable iff (!rst_n)
        ing_accept && ing_pad && quad_row == last_quad_row);

    // CONTEXTS
    logic [NUM_CTX-1:0] open_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            open_q <= '0;
        end else begin
            if (regs_sof_ack && !regs_sof_drop) open_q[regs_sof_ctx] <= 1'b1;
            if (out_frame_done) open_q[out_done_ctx] <= 1'b0;
        end
    end

    c_start_waits_on_both : cover property (@(posedge clk) disable iff (!rst_n)
        open_q == 2'b11 && ing_sof_req);
    c_frame_done_ctx0 : cover property (@(posedge clk) disable iff (!rst_n) out_frame_done && !out_done_ctx);
    c_frame_done_ctx1 : cover property (@(posedge clk) disable iff (!rst_n) out_frame_done && out_done_ctx);

    // GAIN LIMITS
    wire gain_ctx = coll_ctx[0];
    wire signed [LTM_GAIN_W-1:0] gain_min = regs_cfg[gain_ctx*LTM_CFG_W+LTM_CFG_GAIN_MIN_LSB+:LTM_GAIN_W];
    wire signed [LTM_GAIN_W-1:0] gain_max = regs_cfg[gain_ctx*LTM_CFG_W+LTM_CFG_GAIN_MAX_LSB+:LTM_GAIN_W];
    logic at_min;
    logic at_max;

    always_comb begin
        at_min = 1'b0;
        at_max = 1'b0;
        for (int quad = 0; quad < LTM_QPC; quad++) begin
            if (coll0_limited[quad] && coll0_g[quad*LTM_GAIN_W+:LTM_GAIN_W] == gain_min) at_min = 1'b1;
            if (coll0_limited[quad] && coll0_g[quad*LTM_GAIN_W+:LTM_GAIN_W] == gain_max) at_max = 1'b1;
        end
    end

    c_gain_at_min : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[0] && at_min && gain_min < gain_max);
    c_gain_at_max : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[0] && at_max && gain_min < gain_max);
    c_gain_min_above_max : cover property (@(posedge clk) disable iff (!rst_n)
        coll_valid[0] && at_max && gain_min > gain_max);
    c_pixels_clamped : cover property (@(posedge clk) disable iff (!rst_n)
        gain_stat_valid && gain_clamped != 3'd0);

    // BACKPRESSURE
    wire out_stalled = m_axis_tvalid && !m_axis_tready;

    c_stall_in_collapse0 : cover property (@(posedge clk) disable iff (!rst_n) out_stalled && coll_valid[0]);
    c_stall_in_collapse1 : cover property (@(posedge clk) disable iff (!rst_n) out_stalled && coll_valid[1]);
    c_stall_in_collapse2 : cover property (@(posedge clk) disable iff (!rst_n) out_stalled && coll_valid[2]);
    c_raw_ring_full : cover property (@(posedge clk) disable iff (!rst_n) ing_valid && !ring_ready);

    // STORES FULL
    // No case fills the G2 or G3 store, so only the other three stores have a cover point.
    wire [4:0] store_full;

    assign store_full[2:1] = 2'b00;

    stn_ltm_cov_store #(.ROWS(LTM_G1_ROWS), .READERS(2)) u_g1 (
        .clk(clk), .rst_n(rst_n), .st_wr_valid(st_wr_valid[0]), .st_wr_eol(st_wr_eol[0]),
        .st_release(g1_release), .full(store_full[0]));
    stn_ltm_cov_store #(.ROWS(LTM_GP2_ROWS), .READERS(1)) u_gp2 (
        .clk(clk), .rst_n(rst_n), .st_wr_valid(st_wr_valid[3]), .st_wr_eol(st_wr_eol[3]),
        .st_release(gp2_release), .full(store_full[3]));
    stn_ltm_cov_store #(.ROWS(LTM_GP1_ROWS), .READERS(1)) u_gp1 (
        .clk(clk), .rst_n(rst_n), .st_wr_valid(st_wr_valid[4]), .st_wr_eol(st_wr_eol[4]),
        .st_release(gp1_release), .full(store_full[4]));

    c_g1_store_full : cover property (@(posedge clk) disable iff (!rst_n) store_full[0]);
    c_gp2_store_full : cover property (@(posedge clk) disable iff (!rst_n) store_full[3]);
    c_gp1_store_full : cover property (@(posedge clk) disable iff (!rst_n) store_full[4]);

    // FRAME CLASSES
    // Sampled once a frame, at its first G0 sample: the frame's context and whether its rows
    // are wide enough for the full rate.
    wire g0_start = g0_valid && g0_sof;
    wire g0_full_rate = (2 * width_of(g0_ctx, 0)) / PIXELS_PER_CLOCK >= LTM_MIN_FULL_BEATS;

    covergroup frame_cg @(posedge clk iff (rst_n && g0_start));
        cp_ctx: coverpoint g0_ctx;
        cp_rate: coverpoint g0_full_rate;
        cx_ctx_rate: cross cp_ctx, cp_rate;
    endgroup

    frame_cg frame_cov = new();

endmodule

// Full flag of a level store, from the rows its write and release ports count.
module stn_ltm_cov_store #(
    parameter ROWS    = 5,
    parameter READERS = 1
) (
    clk,
    rst_n,
    st_wr_valid,
    st_wr_eol,
    st_release,
    full
);

    `include "stn_consts.vh"

    input wire clk;
    input wire rst_n;
    input wire st_wr_valid;
    input wire st_wr_eol;
    input wire [READERS*CNT_W-1:0] st_release;
    output wire full;

    logic in_row;
    logic [CNT_W-1:0] written;
    logic [CNT_W-1:0] freed;
    logic [CNT_W-1:0] advance;

    // The slowest reader frees rows, measured from the oldest held row as the counts wrap.
    always_comb begin
        advance = st_release[0+:CNT_W] - freed;
        for (int reader = 1; reader < READERS; reader++) begin
            if (CNT_W'(st_release[reader*CNT_W+:CNT_W] - freed) < advance) begin
                advance = st_release[reader*CNT_W+:CNT_W] - freed;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_row  <= 1'b0;
            written <= '0;
            freed   <= '0;
        end else begin
            if (st_wr_valid) in_row <= !st_wr_eol;
            written <= written + CNT_W'(st_wr_valid && !in_row);
            freed   <= freed + advance;
        end
    end

    wire [CNT_W-1:0] held = written - freed;

    assign full = (held == CNT_W'(ROWS));

endmodule
