// HDR register file, snapshot and frame contexts, pairing, statistics and interrupts.
module stn_hdr_regs #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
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
    prdata,
    pready,
    pslverr,
    regs_cfg,
    ing_hg_sof_req,
    ing_hg_sof_missing,
    regs_hg_sof_ack,
    regs_hg_sof_drop,
    regs_hg_sof_skip,
    regs_hg_sof_ctx,
    regs_hg_frame_end,
    ing_hg_err,
    ing_hg_err_ctx,
    ing_hg_cfg_err,
    ing_hg_in_frame,
    ing_hg_valid,
    ring_hg_ready,
    ing_hg_ctx,
    ing_hg_eol,
    ing_hg_eof,
    ing_lg_sof_req,
    ing_lg_sof_missing,
    regs_lg_sof_ack,
    regs_lg_sof_drop,
    regs_lg_sof_skip,
    regs_lg_sof_ctx,
    regs_lg_frame_end,
    ing_lg_err,
    ing_lg_err_ctx,
    ing_lg_cfg_err,
    ing_lg_in_frame,
    ing_lg_valid,
    ring_lg_ready,
    ing_lg_ctx,
    ing_lg_eol,
    ing_lg_eof,
    merge_stat_valid,
    merge_stat_ctx,
    merge_stat_low_wm,
    merge_stat_sat,
    out_frame_done,
    out_done_ctx,
    out_row_flags,
    out_flag_ctx,
    irq_frame_done,
    irq_error
);

    `include "stn_hdr_defs.vh"

    localparam WORD_AW = APB_AW - 2;
    localparam PW_W = HDR_PAIR_WINDOW_W;
    localparam PIX_CNT_W = $clog2(MAX_WIDTH * MAX_HEIGHT + 1);
    localparam ROW_CNT_W = $clog2(MAX_HEIGHT + 1);
    localparam POP_W = $clog2(HDR_PPC + 1);
    localparam FST_W = HDR_ERR_SILENT + 1;  // FRAME_STATUS bits of one stream
    localparam SAT_W = HDR_SAT_N * HDR_SAT_WW;
    localparam NOISE_W = HDR_NOISE_N * HDR_NOISE_WW;
    localparam MOTION_W = HDR_MOTION_N * HDR_MOTION_WW;
    localparam [HDR_WEIGHT_W-1:0] WEIGHT_LIMIT = HDR_WEIGHT_ONE;

    // REGISTER WORD ADDRESSES
    localparam [WORD_AW-1:0] W_ID = HDR_REG_ID[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CTRL = HDR_REG_CTRL[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_GEOMETRY = HDR_REG_GEOMETRY[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BLACK_HG = HDR_REG_BLACK_HG[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BLACK_LG = HDR_REG_BLACK_LG[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_RATIO = HDR_REG_RATIO[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CLIP = HDR_REG_CLIP[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_PAIR_WINDOW = HDR_REG_PAIR_WINDOW[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_STATUS = HDR_REG_IRQ_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_ENABLE = HDR_REG_IRQ_ENABLE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_ERR_STATUS = HDR_REG_ERR_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STATUS = HDR_REG_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_COUNT = HDR_REG_FRAME_COUNT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_STATUS = HDR_REG_FRAME_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_LOW_WM = HDR_REG_STAT_LOW_WM[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_SAT = HDR_REG_STAT_SAT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_FLAGGED = HDR_REG_STAT_FLAGGED[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_SAT = HDR_REG_SAT_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_NOISE = HDR_REG_NOISE_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_MOTION = HDR_REG_MOTION_BASE[APB_AW-1:2];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire psel;
    input wire penable;
    input wire pwrite;
    input wire [APB_AW-1:0] paddr;
    input wire [31:0] pwdata;
    input wire [3:0] pstrb;
    input wire [2:0] pprot;
    output wire [31:0] prdata;
    output wire pready;
    output wire pslverr;
    output wire [NUM_CTX*HDR_CFG_W-1:0] regs_cfg;
    input wire ing_hg_sof_req;
    // Each ingress reports a missing start of frame on its ing_err as well.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ing_hg_sof_missing;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire regs_hg_sof_ack;
    output wire regs_hg_sof_drop;
    output wire regs_hg_sof_skip;
    output wire regs_hg_sof_ctx;
    output wire regs_hg_frame_end;
    input wire [3:0] ing_hg_err;
    input wire ing_hg_err_ctx;
    input wire ing_hg_cfg_err;
    input wire ing_hg_in_frame;
    input wire ing_hg_valid;
    input wire ring_hg_ready;
    input wire ing_hg_ctx;
    input wire ing_hg_eol;
    input wire ing_hg_eof;
    input wire ing_lg_sof_req;
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ing_lg_sof_missing;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire regs_lg_sof_ack;
    output wire regs_lg_sof_drop;
    output wire regs_lg_sof_skip;
    output wire regs_lg_sof_ctx;
    output wire regs_lg_frame_end;
    input wire [3:0] ing_lg_err;
    input wire ing_lg_err_ctx;
    input wire ing_lg_cfg_err;
    input wire ing_lg_in_frame;
    input wire ing_lg_valid;
    input wire ring_lg_ready;
    input wire ing_lg_ctx;
    input wire ing_lg_eol;
    input wire ing_lg_eof;
    input wire merge_stat_valid;
    input wire merge_stat_ctx;
    input wire [HDR_PPC-1:0] merge_stat_low_wm;
    input wire [HDR_PPC-1:0] merge_stat_sat;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire [1:0] out_row_flags;
    input wire out_flag_ctx;
    output wire irq_frame_done;
    output wire irq_error;

    // APB DECODE
    wire [WORD_AW-1:0] word;
    wire write_en;
    wire [31:0] strobe_mask;

    // BYTE LANE MERGE
    function [31:0] merge;
        input [31:0] old_value;
        input [31:0] new_value;
        input [31:0] mask;
        begin
            merge = (old_value & ~mask) | (new_value & mask);
        end
    endfunction

    // PROGRAMMED REGISTERS
    reg [HDR_MODE_W-1:0] mode_q;
    reg motion_en_q;
    reg [WIDTH_W-1:0] width_q;
    reg [HEIGHT_W-1:0] height_q;
    reg [PIX_W-1:0] black_hg_q;
    reg [PIX_W-1:0] black_lg_q;
    reg [HDR_R_W-1:0] ratio_q;
    reg [HDR_CLIP_W-1:0] clip_q;
    reg [PW_W-1:0] pair_window_q;

    wire [31:0] ctrl_view = {29'd0, motion_en_q, mode_q};
    wire [31:0] geometry_view = {3'd0, height_q, 2'd0, width_q};
    wire [31:0] black_hg_view = {{(32 - PIX_W) {1'b0}}, black_hg_q};
    wire [31:0] black_lg_view = {{(32 - PIX_W) {1'b0}}, black_lg_q};
    wire [31:0] ratio_view = {{(32 - HDR_R_W) {1'b0}}, ratio_q};
    wire [31:0] clip_view = {{(32 - HDR_CLIP_W) {1'b0}}, clip_q};
    wire [31:0] pair_window_view = {{(32 - PW_W) {1'b0}}, pair_window_q};

    // Merged words are wider than the fields they update.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] ctrl_write = merge(ctrl_view, pwdata, strobe_mask);
    wire [31:0] geometry_write = merge(geometry_view, pwdata, strobe_mask);
    wire [31:0] black_hg_write = merge(black_hg_view, pwdata, strobe_mask);
    wire [31:0] black_lg_write = merge(black_lg_view, pwdata, strobe_mask);
    wire [31:0] ratio_write = merge(ratio_view, pwdata, strobe_mask);
    wire [31:0] clip_write = merge(clip_view, pwdata, strobe_mask);
    wire [31:0] pair_window_write = merge(pair_window_view, pwdata, strobe_mask);
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            mode_q        <= HDR_MODE_MERGE;
            motion_en_q   <= 1'b0;
            width_q       <= {WIDTH_W{1'b0}};
            height_q      <= {HEIGHT_W{1'b0}};
            black_hg_q    <= {PIX_W{1'b0}};
            black_lg_q    <= {PIX_W{1'b0}};
            ratio_q       <= HDR_R_RESET;
            clip_q        <= HDR_CLIP_RESET;
            pair_window_q <= HDR_PAIR_WINDOW_RESET;
        end else if (write_en) begin
            case (word)
                W_CTRL: begin
                    mode_q      <= ctrl_write[HDR_CTRL_MODE_LSB+:HDR_MODE_W];
                    motion_en_q <= ctrl_write[HDR_CTRL_MOTION_EN];
                end
                W_GEOMETRY: begin
                    width_q  <= geometry_write[WIDTH_W-1:0];
                    height_q <= geometry_write[16+:HEIGHT_W];
                end
                W_BLACK_HG: black_hg_q <= black_hg_write[PIX_W-1:0];
                W_BLACK_LG: black_lg_q <= black_lg_write[PIX_W-1:0];
                W_RATIO: ratio_q <= ratio_write[HDR_R_W-1:0];
                W_CLIP: clip_q <= clip_write[HDR_CLIP_W-1:0];
                W_PAIR_WINDOW: pair_window_q <= pair_window_write[PW_W-1:0];
                default: ;
            endcase
        end
    end

    // LOOKUP TABLES
    wire [SAT_W-1:0] sat_q;
    wire [NOISE_W-1:0] noise_q;
    wire [MOTION_W-1:0] motion_q;
    wire [2:0] lut_hit;
    wire [31:0] sat_rdata;
    wire [31:0] noise_rdata;
    wire [31:0] motion_rdata;

    stn_regs_lut #(
        .ENTRIES(HDR_SAT_N),
        .WIDTH  (HDR_SAT_WW),
        .FIRST  (W_SAT),
        .LIMIT  (WEIGHT_LIMIT)
    ) u_sat (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[HDR_SAT_WW-1:0]),
        .wmask    (strobe_mask[HDR_SAT_WW-1:0]),
        .values   (sat_q),
        .read_hit (lut_hit[0]),
        .read_data(sat_rdata)
    );

    stn_regs_lut #(
        .ENTRIES(HDR_NOISE_N),
        .WIDTH  (HDR_NOISE_WW),
        .FIRST  (W_NOISE),
        .LIMIT  (0)
    ) u_noise (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[HDR_NOISE_WW-1:0]),
        .wmask    (strobe_mask[HDR_NOISE_WW-1:0]),
        .values   (noise_q),
        .read_hit (lut_hit[1]),
        .read_data(noise_rdata)
    );

    stn_regs_lut #(
        .ENTRIES(HDR_MOTION_N),
        .WIDTH  (HDR_MOTION_WW),
        .FIRST  (W_MOTION),
        .LIMIT  (WEIGHT_LIMIT)
    ) u_motion (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[HDR_MOTION_WW-1:0]),
        .wmask    (strobe_mask[HDR_MOTION_WW-1:0]),
        .values   (motion_q),
        .read_hit (lut_hit[2]),
        .read_data(motion_rdata)
    );

    // SHADOW CONTEXT IMAGE
    reg [HDR_CFG_W-1:0] shadow_cfg;

    always @(*) begin
        shadow_cfg = {HDR_CFG_W{1'b0}};
        shadow_cfg[HDR_CFG_WIDTH_LSB+:WIDTH_W] = width_q;
        shadow_cfg[HDR_CFG_HEIGHT_LSB+:HEIGHT_W] = height_q;
        shadow_cfg[HDR_CFG_MODE_LSB+:HDR_MODE_W] = mode_q;
        shadow_cfg[HDR_CFG_MOTION_EN] = motion_en_q;
        shadow_cfg[HDR_CFG_BLACK_HG_LSB+:PIX_W] = black_hg_q;
        shadow_cfg[HDR_CFG_BLACK_LG_LSB+:PIX_W] = black_lg_q;
        shadow_cfg[HDR_CFG_R_LSB+:HDR_R_W] = ratio_q;
        shadow_cfg[HDR_CFG_CLIP_LSB+:HDR_CLIP_W] = clip_q;
        shadow_cfg[HDR_CFG_SAT_LSB+:SAT_W] = sat_q;
        shadow_cfg[HDR_CFG_NOISE_LSB+:NOISE_W] = noise_q;
        shadow_cfg[HDR_CFG_MOTION_LSB+:MOTION_W] = motion_q;
    end

    // SNAPSHOT AND LEGALITY
    wire snap_take;
    reg [HDR_CFG_W-1:0] snapshot_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            snapshot_q <= {HDR_CFG_W{1'b0}};
        end else if (snap_take) begin
            snapshot_q <= shadow_cfg;
        end
    end

    wire [WIDTH_W-1:0] snap_width = snapshot_q[HDR_CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] snap_height = snapshot_q[HDR_CFG_HEIGHT_LSB+:HEIGHT_W];
    wire [HDR_R_W-1:0] snap_ratio = snapshot_q[HDR_CFG_R_LSB+:HDR_R_W];
    wire width_legal = (snap_width >= MIN_WIDTH[WIDTH_W-1:0]) &&
        ({1'b0, snap_width} <= MAX_WIDTH[WIDTH_W:0]) && (snap_width[1:0] == 2'b00);
    wire height_legal = (snap_height >= MIN_HEIGHT[HEIGHT_W-1:0]) &&
        ({1'b0, snap_height} <= MAX_HEIGHT[HEIGHT_W:0]) && !snap_height[0];
    wire snap_config_err = !(width_legal && height_legal);
    wire snap_ratio_err = (snap_ratio < HDR_R_MIN) || (snap_ratio > HDR_R_MAX);

    // PAIRING
    wire pair_grant;
    wire pair_grant_ctx;
    wire [1:0] pair_expire;
    wire pair_expire_ctx;
    wire pair_waiting;
    wire [NUM_CTX-1:0] ctx_open;
    wire [3:0] pair_hg_err;
    wire [3:0] pair_lg_err;
    wire pair_hg_silent_ctx;
    wire pair_lg_silent_ctx;
    wire [NUM_CTX*HEIGHT_W-1:0] ctx_height;

    stn_hdr_pair u_pair (
        .clk               (clk),
        .rst_n             (rst_n),
        .pair_window       (pair_window_q),
        .ctx_height        (ctx_height),
        .snap_take         (snap_take),
        .snap_config_err   (snap_config_err),
        .snap_ratio_err    (snap_ratio_err),
        .pair_grant        (pair_grant),
        .pair_grant_ctx    (pair_grant_ctx),
        .pair_expire       (pair_expire),
        .pair_expire_ctx   (pair_expire_ctx),
        .pair_waiting      (pair_waiting),
        .pair_ctx_open     (ctx_open),
        .ing_hg_sof_req    (ing_hg_sof_req),
        .regs_hg_sof_ack   (regs_hg_sof_ack),
        .regs_hg_sof_drop  (regs_hg_sof_drop),
        .regs_hg_sof_skip  (regs_hg_sof_skip),
        .regs_hg_sof_ctx   (regs_hg_sof_ctx),
        .regs_hg_frame_end (regs_hg_frame_end),
        .ing_hg_cfg_err    (ing_hg_cfg_err),
        .ing_hg_valid      (ing_hg_valid),
        .ring_hg_ready     (ring_hg_ready),
        .ing_hg_ctx        (ing_hg_ctx),
        .ing_hg_eol        (ing_hg_eol),
        .ing_hg_eof        (ing_hg_eof),
        .ing_lg_sof_req    (ing_lg_sof_req),
        .regs_lg_sof_ack   (regs_lg_sof_ack),
        .regs_lg_sof_drop  (regs_lg_sof_drop),
        .regs_lg_sof_skip  (regs_lg_sof_skip),
        .regs_lg_sof_ctx   (regs_lg_sof_ctx),
        .regs_lg_frame_end (regs_lg_frame_end),
        .ing_lg_cfg_err    (ing_lg_cfg_err),
        .ing_lg_valid      (ing_lg_valid),
        .ring_lg_ready     (ring_lg_ready),
        .ing_lg_ctx        (ing_lg_ctx),
        .ing_lg_eol        (ing_lg_eol),
        .ing_lg_eof        (ing_lg_eof),
        .out_frame_done    (out_frame_done),
        .out_done_ctx      (out_done_ctx),
        .pair_hg_err       (pair_hg_err),
        .pair_hg_silent_ctx(pair_hg_silent_ctx),
        .pair_lg_err       (pair_lg_err),
        .pair_lg_silent_ctx(pair_lg_silent_ctx)
    );

    // FRAME CONTEXTS
    reg [HDR_CFG_W-1:0] ctx0_q;
    reg [HDR_CFG_W-1:0] ctx1_q;

    assign regs_cfg   = {ctx1_q, ctx0_q};
    assign ctx_height = {ctx1_q[HDR_CFG_HEIGHT_LSB+:HEIGHT_W], ctx0_q[HDR_CFG_HEIGHT_LSB+:HEIGHT_W]};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx0_q <= {HDR_CFG_W{1'b0}};
            ctx1_q <= {HDR_CFG_W{1'b0}};
        end else if (pair_grant) begin
            if (pair_grant_ctx) begin
                ctx1_q <= snapshot_q;
            end else begin
                ctx0_q <= snapshot_q;
            end
        end
    end

    // PIXEL COUNTS OF ONE BEAT
    function [POP_W-1:0] popcount;
        input [HDR_PPC-1:0] bits;
        integer bit_index;
        begin
            popcount = {POP_W{1'b0}};
            for (bit_index = 0; bit_index < HDR_PPC; bit_index = bit_index + 1) begin
                popcount = popcount + {{(POP_W - 1) {1'b0}}, bits[bit_index]};
            end
        end
    endfunction

    wire [PIX_CNT_W-1:0] low_wm_beat = {{(PIX_CNT_W - POP_W) {1'b0}}, popcount(merge_stat_low_wm)};
    wire [PIX_CNT_W-1:0] sat_beat = {{(PIX_CNT_W - POP_W) {1'b0}}, popcount(merge_stat_sat)};

    // PER-CONTEXT ACCUMULATION
    // The last beat's statistics and the last row's flags can arrive with the
    // close, so the latch takes the next values.
    reg [PIX_CNT_W-1:0] low_wm_acc[0:NUM_CTX-1];
    reg [PIX_CNT_W-1:0] sat_acc[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flag_hg_acc[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flag_lg_acc[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_hg_acc[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_lg_acc[0:NUM_CTX-1];

    reg [PIX_CNT_W-1:0] low_wm_next[0:NUM_CTX-1];
    reg [PIX_CNT_W-1:0] sat_next[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flag_hg_next[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flag_lg_next[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_hg_next[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_lg_next[0:NUM_CTX-1];

    integer c;

    always @(*) begin
        for (c = 0; c < NUM_CTX; c = c + 1) begin
            low_wm_next[c] = low_wm_acc[c];
            sat_next[c] = sat_acc[c];
            if (merge_stat_valid && (merge_stat_ctx == c[0])) begin
                low_wm_next[c] = low_wm_acc[c] + low_wm_beat;
                sat_next[c] = sat_acc[c] + sat_beat;
            end
            flag_hg_next[c] = flag_hg_acc[c] + {{(ROW_CNT_W - 1) {1'b0}}, out_row_flags[0] && (out_flag_ctx == c[0])};
            flag_lg_next[c] = flag_lg_acc[c] + {{(ROW_CNT_W - 1) {1'b0}}, out_row_flags[1] && (out_flag_ctx == c[0])};

            fst_hg_next[c]  = fst_hg_acc[c];
            fst_lg_next[c]  = fst_lg_acc[c];
            if (ing_hg_err_ctx == c[0]) begin
                fst_hg_next[c][HDR_ERR_EARLY_SOF:0] = fst_hg_acc[c][HDR_ERR_EARLY_SOF:0] | ing_hg_err;
            end
            if (ing_lg_err_ctx == c[0]) begin
                fst_lg_next[c][HDR_ERR_EARLY_SOF:0] = fst_lg_acc[c][HDR_ERR_EARLY_SOF:0] | ing_lg_err;
            end
            if (pair_expire[0] && (pair_expire_ctx == c[0])) begin
                fst_hg_next[c][HDR_ERR_PAIR_MISSED] = 1'b1;
            end
            if (pair_expire[1] && (pair_expire_ctx == c[0])) begin
                fst_lg_next[c][HDR_ERR_PAIR_MISSED] = 1'b1;
            end
            if (pair_hg_err[1] && (pair_hg_silent_ctx == c[0])) begin
                fst_hg_next[c][HDR_ERR_SILENT] = 1'b1;
            end
            if (pair_lg_err[1] && (pair_lg_silent_ctx == c[0])) begin
                fst_lg_next[c][HDR_ERR_SILENT] = 1'b1;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                low_wm_acc[c]  <= {PIX_CNT_W{1'b0}};
                sat_acc[c]     <= {PIX_CNT_W{1'b0}};
                flag_hg_acc[c] <= {ROW_CNT_W{1'b0}};
                flag_lg_acc[c] <= {ROW_CNT_W{1'b0}};
                fst_hg_acc[c]  <= {FST_W{1'b0}};
                fst_lg_acc[c]  <= {FST_W{1'b0}};
            end
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if (pair_grant && (pair_grant_ctx == c[0])) begin
                    low_wm_acc[c]  <= {PIX_CNT_W{1'b0}};
                    sat_acc[c]     <= {PIX_CNT_W{1'b0}};
                    flag_hg_acc[c] <= {ROW_CNT_W{1'b0}};
                    flag_lg_acc[c] <= {ROW_CNT_W{1'b0}};
                    fst_hg_acc[c]  <= {FST_W{1'b0}};
                    fst_lg_acc[c]  <= {FST_W{1'b0}};
                end else begin
                    low_wm_acc[c]  <= low_wm_next[c];
                    sat_acc[c]     <= sat_next[c];
                    flag_hg_acc[c] <= flag_hg_next[c];
                    flag_lg_acc[c] <= flag_lg_next[c];
                    fst_hg_acc[c]  <= fst_hg_next[c];
                    fst_lg_acc[c]  <= fst_lg_next[c];
                end
            end
        end
    end

    // CLOSE AND LATCH
    reg [31:0] frame_count_q;
    reg [FST_W-1:0] frame_status_hg_q;
    reg [FST_W-1:0] frame_status_lg_q;
    reg [PIX_CNT_W-1:0] stat_low_wm_q;
    reg [PIX_CNT_W-1:0] stat_sat_q;
    reg [ROW_CNT_W-1:0] stat_flag_hg_q;
    reg [ROW_CNT_W-1:0] stat_flag_lg_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_count_q     <= 32'd0;
            frame_status_hg_q <= {FST_W{1'b0}};
            frame_status_lg_q <= {FST_W{1'b0}};
            stat_low_wm_q     <= {PIX_CNT_W{1'b0}};
            stat_sat_q        <= {PIX_CNT_W{1'b0}};
            stat_flag_hg_q    <= {ROW_CNT_W{1'b0}};
            stat_flag_lg_q    <= {ROW_CNT_W{1'b0}};
        end else if (out_frame_done) begin
            frame_count_q     <= frame_count_q + 1'b1;
            frame_status_hg_q <= fst_hg_next[out_done_ctx];
            frame_status_lg_q <= fst_lg_next[out_done_ctx];
            stat_low_wm_q     <= low_wm_next[out_done_ctx];
            stat_sat_q        <= sat_next[out_done_ctx];
            stat_flag_hg_q    <= flag_hg_next[out_done_ctx];
            stat_flag_lg_q    <= flag_lg_next[out_done_ctx];
        end
    end

    // INTERRUPTS AND ERRORS
    reg [HDR_ERR_W-1:0] err_status_q;
    reg [1:0] irq_status_q;
    reg [1:0] irq_enable_q;

    wire [HDR_ERR_STREAM_W-1:0] err_hg_event = {pair_hg_err, ing_hg_err};
    wire [HDR_ERR_STREAM_W-1:0] err_lg_event = {pair_lg_err, ing_lg_err};
    wire [HDR_ERR_W-1:0] err_event = {err_lg_event, err_hg_event};
    wire err_clear_en = write_en && (word == W_ERR_STATUS);
    wire irq_clear_en = write_en && (word == W_IRQ_STATUS);
    wire [HDR_ERR_W-1:0] err_clear = err_clear_en ? (pwdata[HDR_ERR_W-1:0] & strobe_mask[HDR_ERR_W-1:0]) :
        {HDR_ERR_W{1'b0}};
    wire [1:0] irq_clear = (irq_clear_en && pstrb[0]) ? pwdata[1:0] : 2'b00;
    wire [1:0] irq_event = {(err_event != {HDR_ERR_W{1'b0}}), out_frame_done};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            err_status_q <= {HDR_ERR_W{1'b0}};
            irq_status_q <= 2'b00;
            irq_enable_q <= 2'b00;
        end else begin
            err_status_q <= (err_status_q & ~err_clear) | err_event;
            irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
            if (write_en && (word == W_IRQ_ENABLE) && pstrb[0]) begin
                irq_enable_q <= pwdata[1:0];
            end
        end
    end

    assign irq_frame_done = irq_status_q[0] && irq_enable_q[0];
    assign irq_error = irq_status_q[1] && irq_enable_q[1];

    // READ MUX
    wire [1:0] open_pairs = {1'b0, ctx_open[0]} + {1'b0, ctx_open[1]};
    wire [31:0] status_view = {27'd0, pair_waiting, ing_lg_in_frame, ing_hg_in_frame, open_pairs};
    wire [31:0] frame_status_view = {
        16'd0,
        {(HDR_ERR_STREAM_W - FST_W) {1'b0}},
        frame_status_lg_q,
        {(HDR_ERR_STREAM_W - FST_W) {1'b0}},
        frame_status_hg_q
    };
    wire [31:0] flagged_view = {{(16 - ROW_CNT_W) {1'b0}}, stat_flag_lg_q, {(16 - ROW_CNT_W) {1'b0}}, stat_flag_hg_q};
    reg [31:0] read_value;
    reg read_mapped;

    always @(*) begin
        read_value  = 32'd0;
        read_mapped = 1'b1;
        case (word)
            W_ID: read_value = HDR_ID_VALUE;
            W_CTRL: read_value = ctrl_view;
            W_GEOMETRY: read_value = geometry_view;
            W_BLACK_HG: read_value = black_hg_view;
            W_BLACK_LG: read_value = black_lg_view;
            W_RATIO: read_value = ratio_view;
            W_CLIP: read_value = clip_view;
            W_PAIR_WINDOW: read_value = pair_window_view;
            W_IRQ_STATUS: read_value = {30'd0, irq_status_q};
            W_IRQ_ENABLE: read_value = {30'd0, irq_enable_q};
            W_ERR_STATUS: read_value = {{(32 - HDR_ERR_W) {1'b0}}, err_status_q};
            W_STATUS: read_value = status_view;
            W_FRAME_COUNT: read_value = frame_count_q;
            W_FRAME_STATUS: read_value = frame_status_view;
            W_STAT_LOW_WM: read_value = {{(32 - PIX_CNT_W) {1'b0}}, stat_low_wm_q};
            W_STAT_SAT: read_value = {{(32 - PIX_CNT_W) {1'b0}}, stat_sat_q};
            W_STAT_FLAGGED: read_value = flagged_view;
            default: begin
                read_mapped = |lut_hit;
                read_value  = sat_rdata | noise_rdata | motion_rdata;
            end
        endcase
    end

    // APB RESPONSE
    stn_apb u_apb (
        .clk        (clk),
        .rst_n      (rst_n),
        .psel       (psel),
        .penable    (penable),
        .pwrite     (pwrite),
        .paddr      (paddr),
        .pstrb      (pstrb),
        .pprot      (pprot),
        .prdata     (prdata),
        .pready     (pready),
        .pslverr    (pslverr),
        .word       (word),
        .write_en   (write_en),
        .wmask      (strobe_mask),
        .read_data  (read_value),
        .read_mapped(read_mapped)
    );

endmodule
