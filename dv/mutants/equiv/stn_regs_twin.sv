// stn_regs and its M22 mutant side by side, from reset, with every output and register but tnr_seen equal.
module stn_regs_twin #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    ing_sof_req,
    ing_sof_missing,
    rd_busy,
    ref_busy,
    ing_in_frame,
    ing_err,
    ing_err_ctx,
    ing_cfg_err,
    rd_err,
    wr_err,
    wr_err_ctx,
    me_poison,
    me_poison_ctx,
    me_sad_valid,
    me_sad_ctx,
    me_sad_value,
    tnr_fb_valid,
    tnr_fb_count,
    tnr_fb_ctx,
    tnr_frame_done,
    tnr_frame_ctx,
    wr_frame_done,
    wr_frame_ctx
);

    `include "stn_defs.vh"

    localparam FB_CNT_W = 3;  // as in stn_regs

    input wire clk;
    input wire rst_n;
    input wire psel;
    input wire penable;
    input wire pwrite;
    input wire [APB_AW-1:0] paddr;
    input wire [31:0] pwdata;
    input wire [3:0] pstrb;
    input wire [2:0] pprot;
    input wire ing_sof_req;
    input wire ing_sof_missing;
    input wire rd_busy;
    input wire ref_busy;
    input wire ing_in_frame;
    input wire [3:0] ing_err;
    input wire ing_err_ctx;
    input wire ing_cfg_err;
    input wire rd_err;
    input wire wr_err;
    input wire wr_err_ctx;
    input wire me_poison;
    input wire me_poison_ctx;
    input wire me_sad_valid;
    input wire me_sad_ctx;
    input wire [SAD_W-1:0] me_sad_value;
    input wire tnr_fb_valid;
    input wire [FB_CNT_W-1:0] tnr_fb_count;
    input wire tnr_fb_ctx;
    input wire tnr_frame_done;
    input wire tnr_frame_ctx;
    input wire wr_frame_done;
    input wire wr_frame_ctx;

    // OUTPUTS OF BOTH COPIES
    wire [31:0] prdata_a;
    wire [31:0] prdata_b;
    wire pready_a;
    wire pready_b;
    wire pslverr_a;
    wire pslverr_b;
    wire [NUM_CTX*CFG_W-1:0] regs_cfg_a;
    wire [NUM_CTX*CFG_W-1:0] regs_cfg_b;
    wire regs_sof_ack_a;
    wire regs_sof_ack_b;
    wire regs_sof_drop_a;
    wire regs_sof_drop_b;
    wire regs_sof_ctx_a;
    wire regs_sof_ctx_b;
    wire regs_frame_start_a;
    wire regs_frame_start_b;
    wire regs_frame_ctx_a;
    wire regs_frame_ctx_b;
    wire regs_spec_stop_a;
    wire regs_spec_stop_b;
    wire regs_flush_a;
    wire regs_flush_b;
    wire irq_frame_done_a;
    wire irq_frame_done_b;
    wire irq_error_a;
    wire irq_error_b;

    stn_regs #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_original (
        .clk             (clk),
        .rst_n           (rst_n),
        .psel            (psel),
        .penable         (penable),
        .pwrite          (pwrite),
        .paddr           (paddr),
        .pwdata          (pwdata),
        .pstrb           (pstrb),
        .pprot           (pprot),
        .prdata          (prdata_a),
        .pready          (pready_a),
        .pslverr         (pslverr_a),
        .regs_cfg        (regs_cfg_a),
        .ing_sof_req     (ing_sof_req),
        .ing_sof_missing (ing_sof_missing),
        .regs_sof_ack    (regs_sof_ack_a),
        .regs_sof_drop   (regs_sof_drop_a),
        .regs_sof_ctx    (regs_sof_ctx_a),
        .regs_frame_start(regs_frame_start_a),
        .regs_frame_ctx  (regs_frame_ctx_a),
        .regs_spec_stop  (regs_spec_stop_a),
        .regs_flush      (regs_flush_a),
        .rd_busy         (rd_busy),
        .ref_busy        (ref_busy),
        .ing_in_frame    (ing_in_frame),
        .ing_err         (ing_err),
        .ing_err_ctx     (ing_err_ctx),
        .ing_cfg_err     (ing_cfg_err),
        .rd_err          (rd_err),
        .wr_err          (wr_err),
        .wr_err_ctx      (wr_err_ctx),
        .me_poison       (me_poison),
        .me_poison_ctx   (me_poison_ctx),
        .me_sad_valid    (me_sad_valid),
        .me_sad_ctx      (me_sad_ctx),
        .me_sad_value    (me_sad_value),
        .tnr_fb_valid    (tnr_fb_valid),
        .tnr_fb_count    (tnr_fb_count),
        .tnr_fb_ctx      (tnr_fb_ctx),
        .tnr_frame_done  (tnr_frame_done),
        .tnr_frame_ctx   (tnr_frame_ctx),
        .wr_frame_done   (wr_frame_done),
        .wr_frame_ctx    (wr_frame_ctx),
        .irq_frame_done  (irq_frame_done_a),
        .irq_error       (irq_error_a)
    );

    stn_regs_mutant #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_mutant (
        .clk             (clk),
        .rst_n           (rst_n),
        .psel            (psel),
        .penable         (penable),
        .pwrite          (pwrite),
        .paddr           (paddr),
        .pwdata          (pwdata),
        .pstrb           (pstrb),
        .pprot           (pprot),
        .prdata          (prdata_b),
        .pready          (pready_b),
        .pslverr         (pslverr_b),
        .regs_cfg        (regs_cfg_b),
        .ing_sof_req     (ing_sof_req),
        .ing_sof_missing (ing_sof_missing),
        .regs_sof_ack    (regs_sof_ack_b),
        .regs_sof_drop   (regs_sof_drop_b),
        .regs_sof_ctx    (regs_sof_ctx_b),
        .regs_frame_start(regs_frame_start_b),
        .regs_frame_ctx  (regs_frame_ctx_b),
        .regs_spec_stop  (regs_spec_stop_b),
        .regs_flush      (regs_flush_b),
        .rd_busy         (rd_busy),
        .ref_busy        (ref_busy),
        .ing_in_frame    (ing_in_frame),
        .ing_err         (ing_err),
        .ing_err_ctx     (ing_err_ctx),
        .ing_cfg_err     (ing_cfg_err),
        .rd_err          (rd_err),
        .wr_err          (wr_err),
        .wr_err_ctx      (wr_err_ctx),
        .me_poison       (me_poison),
        .me_poison_ctx   (me_poison_ctx),
        .me_sad_valid    (me_sad_valid),
        .me_sad_ctx      (me_sad_ctx),
        .me_sad_value    (me_sad_value),
        .tnr_fb_valid    (tnr_fb_valid),
        .tnr_fb_count    (tnr_fb_count),
        .tnr_fb_ctx      (tnr_fb_ctx),
        .tnr_frame_done  (tnr_frame_done),
        .tnr_frame_ctx   (tnr_frame_ctx),
        .wr_frame_done   (wr_frame_done),
        .wr_frame_ctx    (wr_frame_ctx),
        .irq_frame_done  (irq_frame_done_b),
        .irq_error       (irq_error_b)
    );

    // RESET AT THE START
    reg first = 1'b1;

    always @(posedge clk) begin
        first <= 1'b0;
    end

    always @* begin
        if (first) begin
            assume (!rst_n);
        end
    end

    // The mutant may leave tnr_seen set at a close, but only while its context is
    // idle or its mean is still being divided, so close_fire never reads it.
    genvar c;
    generate
        for (c = 0; c < NUM_CTX; c = c + 1) begin : g_ctx
            wire same = (u_original.tnr_seen[c] == u_mutant.tnr_seen[c]);
            wire masked = !u_original.ctx_busy[c] ||
                (u_original.div_busy && (u_original.div_ctx == c) && (u_original.close_ptr != c));

            always @* begin
                if (rst_n && !first) begin
                    assert (same || (u_mutant.tnr_seen[c] && masked));
                end
            end
        end
    endgenerate

    always @* begin
        if (rst_n && !first) begin
            assert (!u_original.div_busy || u_original.ctx_busy[u_original.div_ctx]);

            assert (prdata_a == prdata_b);
            assert (pready_a == pready_b);
            assert (pslverr_a == pslverr_b);
            assert (regs_cfg_a == regs_cfg_b);
            assert (regs_sof_ack_a == regs_sof_ack_b);
            assert (regs_sof_drop_a == regs_sof_drop_b);
            assert (regs_sof_ctx_a == regs_sof_ctx_b);
            assert (regs_frame_start_a == regs_frame_start_b);
            assert (regs_frame_ctx_a == regs_frame_ctx_b);
            assert (regs_spec_stop_a == regs_spec_stop_b);
            assert (regs_flush_a == regs_flush_b);
            assert (irq_frame_done_a == irq_frame_done_b);
            assert (irq_error_a == irq_error_b);
            assert (u_original.ctrl_q == u_mutant.ctrl_q);
            assert (u_original.width_q == u_mutant.width_q);
            assert (u_original.height_q == u_mutant.height_q);
            assert (u_original.phase_q == u_mutant.phase_q);
            assert (u_original.shift_q == u_mutant.shift_q);
            assert (u_original.bias_q == u_mutant.bias_q);
            assert (u_original.base0_q == u_mutant.base0_q);
            assert (u_original.base1_q == u_mutant.base1_q);
            assert (u_original.lut_q == u_mutant.lut_q);
            assert (u_original.sof_state == u_mutant.sof_state);
            assert (u_original.snapshot_q == u_mutant.snapshot_q);
            assert (u_original.shadow_cfg == u_mutant.shadow_cfg);
            assert (u_original.ctx0_q == u_mutant.ctx0_q);
            assert (u_original.ctx1_q == u_mutant.ctx1_q);
            assert (u_original.ctx_busy == u_mutant.ctx_busy);
            assert (u_original.seq_q == u_mutant.seq_q);
            assert (u_original.have_prev_q == u_mutant.have_prev_q);
            assert (u_original.dropped_q == u_mutant.dropped_q);
            assert (u_original.missing_q == u_mutant.missing_q);
            assert (u_original.reconfig_q == u_mutant.reconfig_q);
            assert (u_original.stop_settled_q == u_mutant.stop_settled_q);
            assert (u_original.grant_cfg == u_mutant.grant_cfg);
            assert (u_original.wr_seen == u_mutant.wr_seen);
            assert (u_original.fb_acc[0] == u_mutant.fb_acc[0]);
            assert (u_original.fb_acc[1] == u_mutant.fb_acc[1]);
            assert (u_original.sad_cnt_acc[0] == u_mutant.sad_cnt_acc[0]);
            assert (u_original.sad_cnt_acc[1] == u_mutant.sad_cnt_acc[1]);
            assert (u_original.sad_sum_acc[0] == u_mutant.sad_sum_acc[0]);
            assert (u_original.sad_sum_acc[1] == u_mutant.sad_sum_acc[1]);
            assert (u_original.fst_acc[0] == u_mutant.fst_acc[0]);
            assert (u_original.fst_acc[1] == u_mutant.fst_acc[1]);
            assert (u_original.close_ptr == u_mutant.close_ptr);
            assert (u_original.div_busy == u_mutant.div_busy);
            assert (u_original.frame_count_q == u_mutant.frame_count_q);
            assert (u_original.frame_status_q == u_mutant.frame_status_q);
            assert (u_original.stat_fb_q == u_mutant.stat_fb_q);
            assert (u_original.stat_cnt_q == u_mutant.stat_cnt_q);
            assert (u_original.stat_sum_q == u_mutant.stat_sum_q);
            assert (u_original.stat_mean_q == u_mutant.stat_mean_q);
            assert (u_original.div_iter == u_mutant.div_iter);
            assert (u_original.div_quot == u_mutant.div_quot);
            assert (u_original.div_rem == u_mutant.div_rem);
            assert (u_original.div_ctx == u_mutant.div_ctx);
            assert (u_original.err_status_q == u_mutant.err_status_q);
            assert (u_original.irq_status_q == u_mutant.irq_status_q);
            assert (u_original.irq_enable_q == u_mutant.irq_enable_q);
            assert (u_original.read_value == u_mutant.read_value);
            assert (u_original.read_mapped == u_mutant.read_mapped);
            assert (u_original.u_apb.prdata_q == u_mutant.u_apb.prdata_q);
            assert (u_original.u_apb.slverr_q == u_mutant.u_apb.slverr_q);
        end
    end

endmodule
