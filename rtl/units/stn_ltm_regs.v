// Tone mapper register file, snapshot and frame contexts, frame-start arbitration, statistics and interrupts.
module stn_ltm_regs #(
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
    regs_geometry,
    ing_sof_req,
    ing_sof_missing,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_ctx,
    ing_err,
    ing_err_ctx,
    ing_cfg_err,
    ing_in_frame,
    g3_valid,
    g3_bin,
    g3_ctx,
    gain_stat_valid,
    gain_stat_ctx,
    gain_limited,
    gain_clamped,
    out_frame_done,
    out_done_ctx,
    out_row_flag,
    out_flag_ctx,
    irq_frame_done,
    irq_error
);

    `include "stn_ltm_defs.vh"

    localparam WORD_AW = APB_AW - 2;
    localparam FST_W = LTM_ERR_EARLY_SOF + 1;
    localparam BIN_W = $clog2(LTM_HIST_BINS);
    localparam QUAD_CNT_W = $clog2((MAX_WIDTH / 2) * (MAX_HEIGHT / 2) + 1);
    localparam PIX_CNT_W = $clog2(MAX_WIDTH * MAX_HEIGHT + 1);
    localparam ROW_CNT_W = $clog2(MAX_HEIGHT + 1);
    localparam TONE_W = LTM_TONE_N * LTM_TONE_WW;
    localparam DETAIL_W = LTM_DETAIL_N * LTM_DETAIL_WW;
    localparam LUTS = 4;

    // REGISTER WORD ADDRESSES
    localparam [WORD_AW-1:0] W_ID = LTM_REG_ID[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_GEOMETRY = LTM_REG_GEOMETRY[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_LUMA_TOP = LTM_REG_LUMA_TOP[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_LUMA_BOTTOM = LTM_REG_LUMA_BOTTOM[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_GAIN_LIMIT = LTM_REG_GAIN_LIMIT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_STATUS = LTM_REG_IRQ_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_ENABLE = LTM_REG_IRQ_ENABLE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_ERR_STATUS = LTM_REG_ERR_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STATUS = LTM_REG_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_COUNT = LTM_REG_FRAME_COUNT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_STATUS = LTM_REG_FRAME_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_LIMITED = LTM_REG_STAT_LIMITED[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_CLAMPED = LTM_REG_STAT_CLAMPED[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_FLAGGED = LTM_REG_STAT_FLAGGED[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_TONE = LTM_REG_TONE_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_DETAIL0 = LTM_REG_DETAIL0_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_DETAIL1 = LTM_REG_DETAIL1_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_DETAIL2 = LTM_REG_DETAIL2_BASE[APB_AW-1:2];

    // FRAME START STATES
    localparam [1:0] SOF_IDLE = 2'd0;
    localparam [1:0] SOF_CHECK = 2'd1;  // snapshot taken, legality known
    localparam [1:0] SOF_WAIT = 2'd2;  // legal, waiting for the next context
    localparam [1:0] SOF_ACK = 2'd3;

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
    output wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    output wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire ing_sof_req;
    // The ingress reports a missing start of frame on ing_err as well.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ing_sof_missing;
    /* verilator lint_on UNUSEDSIGNAL */
    output reg regs_sof_ack;
    output reg regs_sof_drop;
    output reg regs_sof_ctx;
    input wire [FST_W-1:0] ing_err;
    input wire ing_err_ctx;
    input wire ing_cfg_err;
    input wire ing_in_frame;
    input wire g3_valid;
    input wire [BIN_W-1:0] g3_bin;  // G3 >> LTM_HIST_SHIFT
    input wire g3_ctx;
    input wire gain_stat_valid;
    input wire gain_stat_ctx;
    input wire [1:0] gain_limited;
    input wire [2:0] gain_clamped;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire out_row_flag;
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
    reg [WIDTH_W-1:0] width_q;
    reg [HEIGHT_W-1:0] height_q;
    reg [LTM_LUMA_WT_W-1:0] w00_q;
    reg [LTM_LUMA_WT_W-1:0] w01_q;
    reg [LTM_LUMA_WT_W-1:0] w10_q;
    reg [LTM_LUMA_WT_W-1:0] w11_q;
    reg [LTM_GAIN_W-1:0] gain_min_q;
    reg [LTM_GAIN_W-1:0] gain_max_q;

    localparam WT_PAD = 16 - LTM_LUMA_WT_W;

    wire [31:0] geometry_view = {3'd0, height_q, 2'd0, width_q};
    wire [31:0] luma_top_view = {{WT_PAD{1'b0}}, w01_q, {WT_PAD{1'b0}}, w00_q};
    wire [31:0] luma_bottom_view = {{WT_PAD{1'b0}}, w11_q, {WT_PAD{1'b0}}, w10_q};
    wire [31:0] gain_limit_view = {gain_max_q, gain_min_q};

    // Merged words are wider than the fields they update.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] geometry_write = merge(geometry_view, pwdata, strobe_mask);
    wire [31:0] luma_top_write = merge(luma_top_view, pwdata, strobe_mask);
    wire [31:0] luma_bottom_write = merge(luma_bottom_view, pwdata, strobe_mask);
    /* verilator lint_on UNUSEDSIGNAL */
    wire [31:0] gain_limit_write = merge(gain_limit_view, pwdata, strobe_mask);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            width_q    <= {WIDTH_W{1'b0}};
            height_q   <= {HEIGHT_W{1'b0}};
            w00_q      <= LTM_LUMA_WT_RESET;
            w01_q      <= LTM_LUMA_WT_RESET;
            w10_q      <= LTM_LUMA_WT_RESET;
            w11_q      <= LTM_LUMA_WT_RESET;
            gain_min_q <= LTM_GAIN_MIN_RESET;
            gain_max_q <= LTM_GAIN_MAX_RESET;
        end else if (write_en) begin
            case (word)
                W_GEOMETRY: begin
                    width_q  <= geometry_write[WIDTH_W-1:0];
                    height_q <= geometry_write[16+:HEIGHT_W];
                end
                W_LUMA_TOP: begin
                    w00_q <= luma_top_write[LTM_LUMA_LEFT_LSB+:LTM_LUMA_WT_W];
                    w01_q <= luma_top_write[LTM_LUMA_RIGHT_LSB+:LTM_LUMA_WT_W];
                end
                W_LUMA_BOTTOM: begin
                    w10_q <= luma_bottom_write[LTM_LUMA_LEFT_LSB+:LTM_LUMA_WT_W];
                    w11_q <= luma_bottom_write[LTM_LUMA_RIGHT_LSB+:LTM_LUMA_WT_W];
                end
                W_GAIN_LIMIT: begin
                    gain_min_q <= gain_limit_write[LTM_GAIN_MIN_FIELD+:LTM_GAIN_W];
                    gain_max_q <= gain_limit_write[LTM_GAIN_MAX_FIELD+:LTM_GAIN_W];
                end
                default: ;
            endcase
        end
    end

    // LOOKUP TABLES
    wire [TONE_W-1:0] tone_q;
    wire [DETAIL_W-1:0] detail0_q;
    wire [DETAIL_W-1:0] detail1_q;
    wire [DETAIL_W-1:0] detail2_q;
    wire [LUTS-1:0] lut_hit;
    wire [31:0] tone_rdata;
    wire [31:0] detail0_rdata;
    wire [31:0] detail1_rdata;
    wire [31:0] detail2_rdata;

    stn_regs_lut #(
        .ENTRIES(LTM_TONE_N),
        .WIDTH  (LTM_TONE_WW),
        .FIRST  (W_TONE),
        .LIMIT  (0)
    ) u_tone (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[LTM_TONE_WW-1:0]),
        .wmask    (strobe_mask[LTM_TONE_WW-1:0]),
        .values   (tone_q),
        .read_hit (lut_hit[0]),
        .read_data(tone_rdata)
    );

    stn_regs_lut #(
        .ENTRIES(LTM_DETAIL_N),
        .WIDTH  (LTM_DETAIL_WW),
        .FIRST  (W_DETAIL0),
        .LIMIT  (0)
    ) u_detail0 (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[LTM_DETAIL_WW-1:0]),
        .wmask    (strobe_mask[LTM_DETAIL_WW-1:0]),
        .values   (detail0_q),
        .read_hit (lut_hit[1]),
        .read_data(detail0_rdata)
    );

    stn_regs_lut #(
        .ENTRIES(LTM_DETAIL_N),
        .WIDTH  (LTM_DETAIL_WW),
        .FIRST  (W_DETAIL1),
        .LIMIT  (0)
    ) u_detail1 (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[LTM_DETAIL_WW-1:0]),
        .wmask    (strobe_mask[LTM_DETAIL_WW-1:0]),
        .values   (detail1_q),
        .read_hit (lut_hit[2]),
        .read_data(detail1_rdata)
    );

    stn_regs_lut #(
        .ENTRIES(LTM_DETAIL_N),
        .WIDTH  (LTM_DETAIL_WW),
        .FIRST  (W_DETAIL2),
        .LIMIT  (0)
    ) u_detail2 (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[LTM_DETAIL_WW-1:0]),
        .wmask    (strobe_mask[LTM_DETAIL_WW-1:0]),
        .values   (detail2_q),
        .read_hit (lut_hit[3]),
        .read_data(detail2_rdata)
    );

    // SHADOW CONTEXT IMAGE
    reg [LTM_CFG_W-1:0] shadow_cfg;

    always @(*) begin
        shadow_cfg = {LTM_CFG_W{1'b0}};
        shadow_cfg[LTM_CFG_WIDTH_LSB+:WIDTH_W] = width_q;
        shadow_cfg[LTM_CFG_HEIGHT_LSB+:HEIGHT_W] = height_q;
        shadow_cfg[LTM_CFG_W00_LSB+:LTM_LUMA_WT_W] = w00_q;
        shadow_cfg[LTM_CFG_W01_LSB+:LTM_LUMA_WT_W] = w01_q;
        shadow_cfg[LTM_CFG_W10_LSB+:LTM_LUMA_WT_W] = w10_q;
        shadow_cfg[LTM_CFG_W11_LSB+:LTM_LUMA_WT_W] = w11_q;
        shadow_cfg[LTM_CFG_GAIN_MIN_LSB+:LTM_GAIN_W] = gain_min_q;
        shadow_cfg[LTM_CFG_GAIN_MAX_LSB+:LTM_GAIN_W] = gain_max_q;
        shadow_cfg[LTM_CFG_TONE_LSB+:TONE_W] = tone_q;
        shadow_cfg[LTM_CFG_DETAIL0_LSB+:DETAIL_W] = detail0_q;
        shadow_cfg[LTM_CFG_DETAIL1_LSB+:DETAIL_W] = detail1_q;
        shadow_cfg[LTM_CFG_DETAIL2_LSB+:DETAIL_W] = detail2_q;
    end

    // SNAPSHOT AND LEGALITY
    reg [1:0] sof_state;
    reg [LTM_CFG_W-1:0] snapshot_q;
    reg next_ctx_q;  // context of the next legal frame
    reg [NUM_CTX-1:0] ctx_open;

    wire [WIDTH_W-1:0] snap_width = snapshot_q[LTM_CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] snap_height = snapshot_q[LTM_CFG_HEIGHT_LSB+:HEIGHT_W];
    wire width_legal = (snap_width >= LTM_MIN_WIDTH[WIDTH_W-1:0]) &&
        ({1'b0, snap_width} <= MAX_WIDTH[WIDTH_W:0]) && (snap_width[1:0] == 2'b00);
    wire height_legal = (snap_height >= LTM_MIN_HEIGHT[HEIGHT_W-1:0]) &&
        ({1'b0, snap_height} <= MAX_HEIGHT[HEIGHT_W:0]) && !snap_height[0];
    wire snap_legal = width_legal && height_legal;

    wire drop_fire = (sof_state == SOF_CHECK) && !snap_legal;
    wire grant_fire = (sof_state == SOF_WAIT) && !ctx_open[next_ctx_q];

    // FRAME START SEQUENCE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sof_state     <= SOF_IDLE;
            snapshot_q    <= {LTM_CFG_W{1'b0}};
            next_ctx_q    <= 1'b0;
            regs_sof_ack  <= 1'b0;
            regs_sof_drop <= 1'b0;
            regs_sof_ctx  <= 1'b0;
        end else begin
            regs_sof_ack  <= 1'b0;
            regs_sof_drop <= 1'b0;

            case (sof_state)
                SOF_IDLE: begin
                    if (ing_sof_req) begin
                        snapshot_q <= shadow_cfg;
                        sof_state  <= SOF_CHECK;
                    end
                end

                SOF_CHECK: begin
                    sof_state <= snap_legal ? SOF_WAIT : SOF_ACK;
                end

                SOF_WAIT: begin
                    if (grant_fire) begin
                        sof_state <= SOF_ACK;
                    end
                end

                default: begin
                    sof_state <= SOF_IDLE;
                end
            endcase

            if (drop_fire) begin
                regs_sof_ack  <= 1'b1;
                regs_sof_drop <= 1'b1;
            end

            if (grant_fire) begin
                regs_sof_ack <= 1'b1;
                regs_sof_ctx <= next_ctx_q;
                next_ctx_q   <= !next_ctx_q;
            end
        end
    end

    // FRAME CONTEXTS
    reg [LTM_CFG_W-1:0] ctx0_q;
    reg [LTM_CFG_W-1:0] ctx1_q;

    assign regs_cfg = {ctx1_q, ctx0_q};
    assign regs_geometry = {
        ctx1_q[LTM_CFG_HEIGHT_LSB+:HEIGHT_W],
        ctx1_q[LTM_CFG_WIDTH_LSB+:WIDTH_W],
        ctx0_q[LTM_CFG_HEIGHT_LSB+:HEIGHT_W],
        ctx0_q[LTM_CFG_WIDTH_LSB+:WIDTH_W]
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx0_q <= {LTM_CFG_W{1'b0}};
            ctx1_q <= {LTM_CFG_W{1'b0}};
        end else if (grant_fire) begin
            if (next_ctx_q) begin
                ctx1_q <= snapshot_q;
            end else begin
                ctx0_q <= snapshot_q;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx_open <= {NUM_CTX{1'b0}};
        end else begin
            if (grant_fire) begin
                ctx_open[next_ctx_q] <= 1'b1;
            end
            if (out_frame_done) begin
                ctx_open[out_done_ctx] <= 1'b0;
            end
        end
    end

    // STATISTICS
    wire [31:0] frame_count;
    wire [FST_W-1:0] frame_status;
    wire [QUAD_CNT_W-1:0] stat_limited;
    wire [PIX_CNT_W-1:0] stat_clamped;
    wire [ROW_CNT_W-1:0] stat_flagged;
    wire hist_hit;
    wire [31:0] hist_rdata;

    stn_ltm_regs_stats #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT)
    ) u_stats (
        .clk            (clk),
        .rst_n          (rst_n),
        .word           (word),
        .ing_err        (ing_err),
        .ing_err_ctx    (ing_err_ctx),
        .g3_valid       (g3_valid),
        .g3_bin         (g3_bin),
        .g3_ctx         (g3_ctx),
        .gain_stat_valid(gain_stat_valid),
        .gain_stat_ctx  (gain_stat_ctx),
        .gain_limited   (gain_limited),
        .gain_clamped   (gain_clamped),
        .out_frame_done (out_frame_done),
        .out_done_ctx   (out_done_ctx),
        .out_row_flag   (out_row_flag),
        .out_flag_ctx   (out_flag_ctx),
        .frame_count    (frame_count),
        .frame_status   (frame_status),
        .stat_limited   (stat_limited),
        .stat_clamped   (stat_clamped),
        .stat_flagged   (stat_flagged),
        .hist_hit       (hist_hit),
        .hist_data      (hist_rdata)
    );

    // INTERRUPTS AND ERRORS
    reg [LTM_ERR_W-1:0] err_status_q;
    reg [1:0] irq_status_q;
    reg [1:0] irq_enable_q;

    wire [LTM_ERR_W-1:0] err_event = {ing_cfg_err, {(LTM_ERR_CONFIG - FST_W) {1'b0}}, ing_err};
    wire err_clear_en = write_en && (word == W_ERR_STATUS);
    wire irq_clear_en = write_en && (word == W_IRQ_STATUS);
    wire [LTM_ERR_W-1:0] err_clear = err_clear_en ? (pwdata[LTM_ERR_W-1:0] & strobe_mask[LTM_ERR_W-1:0]) :
        {LTM_ERR_W{1'b0}};
    wire [1:0] irq_clear = irq_clear_en ? (pwdata[1:0] & strobe_mask[1:0]) : 2'b00;
    wire [1:0] irq_event = {(err_event != {LTM_ERR_W{1'b0}}), out_frame_done};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            err_status_q <= {LTM_ERR_W{1'b0}};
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
    wire [1:0] open_frames = {1'b0, ctx_open[0]} + {1'b0, ctx_open[1]};
    reg [31:0] read_value;
    reg read_mapped;

    always @(*) begin
        read_value  = 32'd0;
        read_mapped = 1'b1;
        case (word)
            W_ID: read_value = LTM_ID_VALUE;
            W_GEOMETRY: read_value = geometry_view;
            W_LUMA_TOP: read_value = luma_top_view;
            W_LUMA_BOTTOM: read_value = luma_bottom_view;
            W_GAIN_LIMIT: read_value = gain_limit_view;
            W_IRQ_STATUS: read_value = {30'd0, irq_status_q};
            W_IRQ_ENABLE: read_value = {30'd0, irq_enable_q};
            W_ERR_STATUS: read_value = {{(32 - LTM_ERR_W) {1'b0}}, err_status_q};
            W_STATUS: read_value = {29'd0, ing_in_frame, open_frames};
            W_FRAME_COUNT: read_value = frame_count;
            W_FRAME_STATUS: read_value = {{(32 - FST_W) {1'b0}}, frame_status};
            W_STAT_LIMITED: read_value = {{(32 - QUAD_CNT_W) {1'b0}}, stat_limited};
            W_STAT_CLAMPED: read_value = {{(32 - PIX_CNT_W) {1'b0}}, stat_clamped};
            W_STAT_FLAGGED: read_value = {{(32 - ROW_CNT_W) {1'b0}}, stat_flagged};
            default: begin
                read_mapped = hist_hit || (|lut_hit);
                read_value  = hist_rdata | tone_rdata | detail0_rdata | detail1_rdata | detail2_rdata;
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
