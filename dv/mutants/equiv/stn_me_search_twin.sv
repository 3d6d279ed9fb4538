// The search control and SAD pipeline of stn_me with the M17 mutant beside the original, from reset.
module stn_me_search_twin #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    regs_flush,
    me_cp_rows,
    me_cp_attr,
    me_rp_rows,
    me_rp_poison,
    band_vec_done,
    me_cp_rdata,
    me_rp_rdata,
    me_sad_rdata,
    me_dec_busy
);

    `include "stn_defs.vh"

    // as in stn_me_ctrl and stn_me_sad
    localparam LANES = CAND_SIDE;
    localparam SLOT_W = $clog2(RPROXY_ROWS);
    localparam SEL_W = $clog2(PROXY_ENTRY);
    localparam PWORD_W = PROXY_ENTRY * PROXY_W;
    localparam SADS_W = CAND_N * SAD_W;
    localparam MARGIN_W = 2;
    localparam BTAG_W = 8 + BLOCK_AW;
    localparam T_LAST = 2;
    localparam [2:0] ST_IDLE = 3'd0;

    input wire clk;
    input wire rst_n;
    input wire [2*CFG_W-1:0] regs_cfg;
    input wire regs_flush;
    input wire [CNT_W-1:0] me_cp_rows;
    input wire [2*CPROXY_ROWS-1:0] me_cp_attr;
    input wire [CNT_W-1:0] me_rp_rows;
    input wire [RPROXY_ROWS-1:0] me_rp_poison;
    input wire [CNT_W-1:0] band_vec_done;
    input wire [CPROXY_ROWS*PWORD_W-1:0] me_cp_rdata;
    input wire [RPROXY_ROWS*PWORD_W-1:0] me_rp_rdata;
    input wire [SADS_W-1:0] me_sad_rdata;
    input wire me_dec_busy;

    // BOTH COPIES
    wire [CNT_W-1:0] me_cp_done_a;
    wire [CNT_W-1:0] me_rp_done_a;
    wire [CNT_W-1:0] me_vec_claim_a;
    wire [CNT_W-1:0] me_srch_row_a;
    wire [CNT_W-1:0] me_rp_pos_a;
    wire [MARGIN_W-1:0] me_rp_need_a;
    wire me_run_a;
    wire me_fr_ctx_a;
    wire me_fr_ref_present_a;
    wire me_fr_ref_valid_a;
    wire me_fr_force_zero_a;
    wire [BIAS_W-1:0] me_fr_bias_a;
    wire [CPROXY_ROWS-1:0] me_cp_rd_req_a;
    wire [RPROXY_ROWS-1:0] me_rp_rd_req_a;
    wire [RING_AW-1:0] me_rd_addr_a;
    wire me_cur_slot_a;
    wire [LANES*SLOT_W-1:0] me_lane_slot_a;
    wire me_col_valid_s0_a;
    wire me_col_load_s0_a;
    wire [SEL_W-1:0] me_col_sel_s0_a;
    wire me_col_in_s0_a;
    wire me_col_first_s0_a;
    wire me_col_last_s0_a;
    wire [BLOCK_AW-1:0] me_col_blk_s0_a;
    wire me_col_left_s0_a;
    wire me_col_right0_s0_a;
    wire me_col_right2_s0_a;
    wire me_row_first_a;
    wire me_row_last_a;
    wire me_row_top_a;
    wire [MARGIN_W-1:0] me_row_bmargin_a;
    wire me_row_poison_a;
    wire me_row_vpar_a;
    wire me_sadram_rd_req_a;
    wire me_sadram_wr_req_a;
    wire [BLOCK_AW-1:0] me_sad_raddr_a;
    wire [BLOCK_AW-1:0] me_sad_waddr_a;
    wire [SADS_W-1:0] me_sad_wdata_a;
    wire me_blk_valid_a;
    wire [SADS_W-1:0] me_blk_sad_a;
    wire [BTAG_W-1:0] me_blk_tag_a;
    wire me_sad_busy_a;
    wire me_pipe_busy_a = me_sad_busy_a || me_dec_busy;
    wire [CNT_W-1:0] me_cp_done_b;
    wire [CNT_W-1:0] me_rp_done_b;
    wire [CNT_W-1:0] me_vec_claim_b;
    wire [CNT_W-1:0] me_srch_row_b;
    wire [CNT_W-1:0] me_rp_pos_b;
    wire [MARGIN_W-1:0] me_rp_need_b;
    wire me_run_b;
    wire me_fr_ctx_b;
    wire me_fr_ref_present_b;
    wire me_fr_ref_valid_b;
    wire me_fr_force_zero_b;
    wire [BIAS_W-1:0] me_fr_bias_b;
    wire [CPROXY_ROWS-1:0] me_cp_rd_req_b;
    wire [RPROXY_ROWS-1:0] me_rp_rd_req_b;
    wire [RING_AW-1:0] me_rd_addr_b;
    wire me_cur_slot_b;
    wire [LANES*SLOT_W-1:0] me_lane_slot_b;
    wire me_col_valid_s0_b;
    wire me_col_load_s0_b;
    wire [SEL_W-1:0] me_col_sel_s0_b;
    wire me_col_in_s0_b;
    wire me_col_first_s0_b;
    wire me_col_last_s0_b;
    wire [BLOCK_AW-1:0] me_col_blk_s0_b;
    wire me_col_left_s0_b;
    wire me_col_right0_s0_b;
    wire me_col_right2_s0_b;
    wire me_row_first_b;
    wire me_row_last_b;
    wire me_row_top_b;
    wire [MARGIN_W-1:0] me_row_bmargin_b;
    wire me_row_poison_b;
    wire me_row_vpar_b;
    wire me_sadram_rd_req_b;
    wire me_sadram_wr_req_b;
    wire [BLOCK_AW-1:0] me_sad_raddr_b;
    wire [BLOCK_AW-1:0] me_sad_waddr_b;
    wire [SADS_W-1:0] me_sad_wdata_b;
    wire me_blk_valid_b;
    wire [SADS_W-1:0] me_blk_sad_b;
    wire [BTAG_W-1:0] me_blk_tag_b;
    wire me_sad_busy_b;
    wire me_pipe_busy_b = me_sad_busy_b || me_dec_busy;

    stn_me_ctrl #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_ctrl_a (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_cfg         (regs_cfg),
        .regs_flush       (regs_flush),
        .me_cp_rows       (me_cp_rows),
        .me_cp_attr       (me_cp_attr),
        .me_rp_rows       (me_rp_rows),
        .me_rp_poison     (me_rp_poison),
        .band_vec_done    (band_vec_done),
        .me_pipe_busy     (me_pipe_busy_a),
        .me_cp_done       (me_cp_done_a),
        .me_rp_done       (me_rp_done_a),
        .me_vec_claim     (me_vec_claim_a),
        .me_srch_row      (me_srch_row_a),
        .me_rp_pos        (me_rp_pos_a),
        .me_rp_need       (me_rp_need_a),
        .me_run           (me_run_a),
        .me_fr_ctx        (me_fr_ctx_a),
        .me_fr_ref_present(me_fr_ref_present_a),
        .me_fr_ref_valid  (me_fr_ref_valid_a),
        .me_fr_force_zero (me_fr_force_zero_a),
        .me_fr_bias       (me_fr_bias_a),
        .me_cp_rd_req     (me_cp_rd_req_a),
        .me_rp_rd_req     (me_rp_rd_req_a),
        .me_rd_addr       (me_rd_addr_a),
        .me_cur_slot      (me_cur_slot_a),
        .me_lane_slot     (me_lane_slot_a),
        .me_col_valid_s0  (me_col_valid_s0_a),
        .me_col_load_s0   (me_col_load_s0_a),
        .me_col_sel_s0    (me_col_sel_s0_a),
        .me_col_in_s0     (me_col_in_s0_a),
        .me_col_first_s0  (me_col_first_s0_a),
        .me_col_last_s0   (me_col_last_s0_a),
        .me_col_blk_s0    (me_col_blk_s0_a),
        .me_col_left_s0   (me_col_left_s0_a),
        .me_col_right0_s0 (me_col_right0_s0_a),
        .me_col_right2_s0 (me_col_right2_s0_a),
        .me_row_first     (me_row_first_a),
        .me_row_last      (me_row_last_a),
        .me_row_top       (me_row_top_a),
        .me_row_bmargin   (me_row_bmargin_a),
        .me_row_poison    (me_row_poison_a),
        .me_row_vpar      (me_row_vpar_a)
    );

    stn_me_sad #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_sad_a (
        .clk             (clk),
        .rst_n           (rst_n),
        .me_col_valid_s0 (me_col_valid_s0_a),
        .me_col_load_s0  (me_col_load_s0_a),
        .me_col_sel_s0   (me_col_sel_s0_a),
        .me_col_in_s0    (me_col_in_s0_a),
        .me_col_first_s0 (me_col_first_s0_a),
        .me_col_last_s0  (me_col_last_s0_a),
        .me_col_blk_s0   (me_col_blk_s0_a),
        .me_col_left_s0  (me_col_left_s0_a),
        .me_col_right0_s0(me_col_right0_s0_a),
        .me_col_right2_s0(me_col_right2_s0_a),
        .me_row_first    (me_row_first_a),
        .me_row_last     (me_row_last_a),
        .me_row_top      (me_row_top_a),
        .me_row_bmargin  (me_row_bmargin_a),
        .me_row_poison   (me_row_poison_a),
        .me_row_vpar     (me_row_vpar_a),
        .me_cur_slot     (me_cur_slot_a),
        .me_lane_slot    (me_lane_slot_a),
        .me_cp_rdata     (me_cp_rdata),
        .me_rp_rdata     (me_rp_rdata),
        .me_sad_rdata    (me_sad_rdata),
        .me_sadram_rd_req(me_sadram_rd_req_a),
        .me_sadram_wr_req(me_sadram_wr_req_a),
        .me_sad_raddr    (me_sad_raddr_a),
        .me_sad_waddr    (me_sad_waddr_a),
        .me_sad_wdata    (me_sad_wdata_a),
        .me_blk_valid    (me_blk_valid_a),
        .me_blk_sad      (me_blk_sad_a),
        .me_blk_tag      (me_blk_tag_a),
        .me_sad_busy     (me_sad_busy_a)
    );

    stn_me_ctrl #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_ctrl_b (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_cfg         (regs_cfg),
        .regs_flush       (regs_flush),
        .me_cp_rows       (me_cp_rows),
        .me_cp_attr       (me_cp_attr),
        .me_rp_rows       (me_rp_rows),
        .me_rp_poison     (me_rp_poison),
        .band_vec_done    (band_vec_done),
        .me_pipe_busy     (me_pipe_busy_b),
        .me_cp_done       (me_cp_done_b),
        .me_rp_done       (me_rp_done_b),
        .me_vec_claim     (me_vec_claim_b),
        .me_srch_row      (me_srch_row_b),
        .me_rp_pos        (me_rp_pos_b),
        .me_rp_need       (me_rp_need_b),
        .me_run           (me_run_b),
        .me_fr_ctx        (me_fr_ctx_b),
        .me_fr_ref_present(me_fr_ref_present_b),
        .me_fr_ref_valid  (me_fr_ref_valid_b),
        .me_fr_force_zero (me_fr_force_zero_b),
        .me_fr_bias       (me_fr_bias_b),
        .me_cp_rd_req     (me_cp_rd_req_b),
        .me_rp_rd_req     (me_rp_rd_req_b),
        .me_rd_addr       (me_rd_addr_b),
        .me_cur_slot      (me_cur_slot_b),
        .me_lane_slot     (me_lane_slot_b),
        .me_col_valid_s0  (me_col_valid_s0_b),
        .me_col_load_s0   (me_col_load_s0_b),
        .me_col_sel_s0    (me_col_sel_s0_b),
        .me_col_in_s0     (me_col_in_s0_b),
        .me_col_first_s0  (me_col_first_s0_b),
        .me_col_last_s0   (me_col_last_s0_b),
        .me_col_blk_s0    (me_col_blk_s0_b),
        .me_col_left_s0   (me_col_left_s0_b),
        .me_col_right0_s0 (me_col_right0_s0_b),
        .me_col_right2_s0 (me_col_right2_s0_b),
        .me_row_first     (me_row_first_b),
        .me_row_last      (me_row_last_b),
        .me_row_top       (me_row_top_b),
        .me_row_bmargin   (me_row_bmargin_b),
        .me_row_poison    (me_row_poison_b),
        .me_row_vpar      (me_row_vpar_b)
    );

    stn_me_sad_mutant #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_sad_b (
        .clk             (clk),
        .rst_n           (rst_n),
        .me_col_valid_s0 (me_col_valid_s0_b),
        .me_col_load_s0  (me_col_load_s0_b),
        .me_col_sel_s0   (me_col_sel_s0_b),
        .me_col_in_s0    (me_col_in_s0_b),
        .me_col_first_s0 (me_col_first_s0_b),
        .me_col_last_s0  (me_col_last_s0_b),
        .me_col_blk_s0   (me_col_blk_s0_b),
        .me_col_left_s0  (me_col_left_s0_b),
        .me_col_right0_s0(me_col_right0_s0_b),
        .me_col_right2_s0(me_col_right2_s0_b),
        .me_row_first    (me_row_first_b),
        .me_row_last     (me_row_last_b),
        .me_row_top      (me_row_top_b),
        .me_row_bmargin  (me_row_bmargin_b),
        .me_row_poison   (me_row_poison_b),
        .me_row_vpar     (me_row_vpar_b),
        .me_cur_slot     (me_cur_slot_b),
        .me_lane_slot    (me_lane_slot_b),
        .me_cp_rdata     (me_cp_rdata),
        .me_rp_rdata     (me_rp_rdata),
        .me_sad_rdata    (me_sad_rdata),
        .me_sadram_rd_req(me_sadram_rd_req_b),
        .me_sadram_wr_req(me_sadram_wr_req_b),
        .me_sad_raddr    (me_sad_raddr_b),
        .me_sad_waddr    (me_sad_waddr_b),
        .me_sad_wdata    (me_sad_wdata_b),
        .me_blk_valid    (me_blk_valid_b),
        .me_blk_sad      (me_blk_sad_b),
        .me_blk_tag      (me_blk_tag_b),
        .me_sad_busy     (me_sad_busy_b)
    );

    // RESET
    // The current proxy row count is a register of stn_me_proxy that reset clears.
    reg  first = 1'b1;
    reg  in_reset_q;
    wire first_out = rst_n && in_reset_q;

    always @(posedge clk) begin
        first      <= 1'b0;
        in_reset_q <= !rst_n;
    end

    // The mutant holds me_valid_s5 in the first clock after reset and me_valid_s6 in the
    // second, with empty tags, while the sequencer is idle and never reads busy.
    wire diff_s5 = (u_sad_a.me_valid_s5 != u_sad_b.me_valid_s5);
    wire diff_s6 = (u_sad_a.me_valid_s6 != u_sad_b.me_valid_s6);

    wire same = (me_cp_done_a == me_cp_done_b) &&
        (me_rp_done_a == me_rp_done_b) &&
        (me_vec_claim_a == me_vec_claim_b) &&
        (me_srch_row_a == me_srch_row_b) &&
        (me_rp_pos_a == me_rp_pos_b) &&
        (me_rp_need_a == me_rp_need_b) &&
        (me_run_a == me_run_b) &&
        (me_fr_ctx_a == me_fr_ctx_b) &&
        (me_fr_ref_present_a == me_fr_ref_present_b) &&
        (me_fr_ref_valid_a == me_fr_ref_valid_b) &&
        (me_fr_force_zero_a == me_fr_force_zero_b) &&
        (me_fr_bias_a == me_fr_bias_b) &&
        (me_cp_rd_req_a == me_cp_rd_req_b) &&
        (me_rp_rd_req_a == me_rp_rd_req_b) &&
        (me_rd_addr_a == me_rd_addr_b) &&
        (me_cur_slot_a == me_cur_slot_b) &&
        (me_lane_slot_a == me_lane_slot_b) &&
        (me_col_valid_s0_a == me_col_valid_s0_b) &&
        (me_col_load_s0_a == me_col_load_s0_b) &&
        (me_col_sel_s0_a == me_col_sel_s0_b) &&
        (me_col_in_s0_a == me_col_in_s0_b) &&
        (me_col_first_s0_a == me_col_first_s0_b) &&
        (me_col_last_s0_a == me_col_last_s0_b) &&
        (me_col_blk_s0_a == me_col_blk_s0_b) &&
        (me_col_left_s0_a == me_col_left_s0_b) &&
        (me_col_right0_s0_a == me_col_right0_s0_b) &&
        (me_col_right2_s0_a == me_col_right2_s0_b) &&
        (me_row_first_a == me_row_first_b) &&
        (me_row_last_a == me_row_last_b) &&
        (me_row_top_a == me_row_top_b) &&
        (me_row_bmargin_a == me_row_bmargin_b) &&
        (me_row_poison_a == me_row_poison_b) &&
        (me_row_vpar_a == me_row_vpar_b) &&
        (me_sadram_rd_req_a == me_sadram_rd_req_b) &&
        (me_sadram_wr_req_a == me_sadram_wr_req_b) &&
        (me_sad_raddr_a == me_sad_raddr_b) &&
        (me_sad_waddr_a == me_sad_waddr_b) &&
        (me_sad_wdata_a == me_sad_wdata_b) &&
        (me_blk_valid_a == me_blk_valid_b) &&
        (me_blk_sad_a == me_blk_sad_b) &&
        (me_blk_tag_a == me_blk_tag_b) &&
        (u_ctrl_a.me_state == u_ctrl_b.me_state) &&
        (u_ctrl_a.me_srch_cnt == u_ctrl_b.me_srch_cnt) &&
        (u_ctrl_a.me_fr_half == u_ctrl_b.me_fr_half) &&
        (u_ctrl_a.me_fr_col_end == u_ctrl_b.me_fr_col_end) &&
        (u_ctrl_a.me_fr_word_last == u_ctrl_b.me_fr_word_last) &&
        (u_ctrl_a.me_fr_blk_last == u_ctrl_b.me_fr_blk_last) &&
        (u_ctrl_a.me_fr_blk_prev == u_ctrl_b.me_fr_blk_prev) &&
        (u_ctrl_a.me_fr_part == u_ctrl_b.me_fr_part) &&
        (u_ctrl_a.me_fr_row_last == u_ctrl_b.me_fr_row_last) &&
        (u_ctrl_a.me_row == u_ctrl_b.me_row) &&
        (u_ctrl_a.me_row_end == u_ctrl_b.me_row_end) &&
        (u_ctrl_a.me_rp_used_slot == u_ctrl_b.me_rp_used_slot) &&
        (u_ctrl_a.me_rp_used == u_ctrl_b.me_rp_used) &&
        (u_ctrl_a.me_rp_pos_slot == u_ctrl_b.me_rp_pos_slot) &&
        (u_ctrl_a.me_lane_on == u_ctrl_b.me_lane_on) &&
        (u_ctrl_a.me_lane_slot_q == u_ctrl_b.me_lane_slot_q) &&
        (u_ctrl_a.me_lane_mask == u_ctrl_b.me_lane_mask) &&
        (u_ctrl_a.me_col == u_ctrl_b.me_col) &&
        (u_ctrl_a.lane_mask_next == u_ctrl_b.lane_mask_next) &&
        (u_sad_a.me_valid_s1 == u_sad_b.me_valid_s1) &&
        (u_sad_a.me_valid_s2 == u_sad_b.me_valid_s2) &&
        (u_sad_a.me_valid_s3 == u_sad_b.me_valid_s3) &&
        (u_sad_a.me_valid_s4 == u_sad_b.me_valid_s4) &&
        (u_sad_a.me_load_s1 == u_sad_b.me_load_s1) &&
        (u_sad_a.me_sel_s1 == u_sad_b.me_sel_s1) &&
        (u_sad_a.me_sel_s2 == u_sad_b.me_sel_s2) &&
        (u_sad_a.me_tag_s1 == u_sad_b.me_tag_s1) &&
        (u_sad_a.me_tag_s2 == u_sad_b.me_tag_s2) &&
        (u_sad_a.me_tag_s3 == u_sad_b.me_tag_s3) &&
        (u_sad_a.me_tag_s4 == u_sad_b.me_tag_s4) &&
        (u_sad_a.me_tag_s5 == u_sad_b.me_tag_s5) &&
        (u_sad_a.me_tag_s6 == u_sad_b.me_tag_s6) &&
        (u_sad_a.me_lane_word_s2 == u_sad_b.me_lane_word_s2) &&
        (u_sad_a.me_cur_word_s2 == u_sad_b.me_cur_word_s2) &&
        (u_sad_a.me_taps_s3 == u_sad_b.me_taps_s3) &&
        (u_sad_a.me_cur_s3 == u_sad_b.me_cur_s3) &&
        (u_sad_a.me_ad_s4 == u_sad_b.me_ad_s4) &&
        (u_sad_a.me_acc_s5 == u_sad_b.me_acc_s5) &&
        (u_sad_a.me_sad_s6 == u_sad_b.me_sad_s6);

    // Registers without a reset power up alike in both copies.
    wire same_unreset = (u_sad_a.me_lane_word_s2 == u_sad_b.me_lane_word_s2) &&
        (u_sad_a.me_cur_word_s2 == u_sad_b.me_cur_word_s2) &&
        (u_sad_a.me_taps_s3 == u_sad_b.me_taps_s3) &&
        (u_sad_a.me_cur_s3 == u_sad_b.me_cur_s3) &&
        (u_sad_a.me_ad_s4 == u_sad_b.me_ad_s4) &&
        (u_sad_a.me_acc_s5 == u_sad_b.me_acc_s5) &&
        (u_sad_a.me_sad_s6 == u_sad_b.me_sad_s6);

    always @* begin
        if (first) begin
            assume (!rst_n);
            assume (same_unreset);
        end else begin
            assert (same);
        end
        if (first_out) begin
            assume (me_cp_rows == {CNT_W{1'b0}});
        end
        if (rst_n && !first) begin
            assert (!diff_s5 || (first_out && (u_sad_a.me_tag_s5 == 0) && (u_ctrl_a.me_state == ST_IDLE) &&
                                 (u_ctrl_a.me_srch_cnt == {CNT_W{1'b0}})));
            assert (!diff_s6 || (!diff_s5 && !u_sad_a.me_tag_s6[T_LAST] && (u_ctrl_a.me_state == ST_IDLE)));
        end
    end

endmodule
