// Register file, frame contexts, frame-start arbitration, statistics and interrupts.
module stn_regs #(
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
    prdata,
    pready,
    pslverr,
    regs_cfg,
    ing_sof_req,
    ing_sof_missing,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_ctx,
    regs_frame_start,
    regs_frame_ctx,
    regs_spec_stop,
    regs_flush,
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
    wr_frame_ctx,
    irq_frame_done,
    irq_error
);

    `include "stn_defs.vh"

    // STATISTICS WIDTHS
    localparam FB_W = $clog2(MAX_WIDTH * MAX_HEIGHT + 1);
    localparam BLOCKS_MAX = (MAX_WIDTH / 8) * ((MAX_HEIGHT + 7) / 8);
    localparam SCNT_W = $clog2(BLOCKS_MAX + 1);
    localparam SSUM_W = SAD_W + SCNT_W;
    localparam ITER_W = $clog2(SSUM_W + 1);
    localparam WORD_AW = APB_AW - 2;
    localparam FST_W = FST_BLENDED + 1;
    localparam FB_CNT_W = 3;
    localparam LUTS = 4;
    localparam LUT_W = CFG_W - CFG_SPATIAL_LSB;  // the four tables, back to back

    // REGISTER WORD ADDRESSES
    localparam [WORD_AW-1:0] W_ID = REG_ID[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CTRL = REG_CTRL[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_GEOMETRY = REG_GEOMETRY[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BAYER = REG_BAYER[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_MOTION = REG_MOTION[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_ZERO_BIAS = REG_ZERO_BIAS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BASE0_LO = REG_REF_BASE0_LO[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BASE0_HI = REG_REF_BASE0_HI[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BASE1_LO = REG_REF_BASE1_LO[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BASE1_HI = REG_REF_BASE1_HI[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_STATUS = REG_IRQ_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_ENABLE = REG_IRQ_ENABLE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_ERR_STATUS = REG_ERR_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STATUS = REG_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_COUNT = REG_FRAME_COUNT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_STATUS = REG_FRAME_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_FALLBACK = REG_STAT_FALLBACK[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_SAD_CNT = REG_STAT_SAD_CNT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_SAD_LO = REG_STAT_SAD_LO[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_SAD_HI = REG_STAT_SAD_HI[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_SAD_MEAN = REG_STAT_SAD_MEAN[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_SPATIAL = REG_SPATIAL_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_NOISE = REG_NOISE_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_RANGE = REG_RANGE_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_MOTION_LUT = REG_MOTION_BASE[APB_AW-1:2];

    // RESET VALUES
    localparam [3:0] CTRL_RESET = 4'b0011;
    localparam CTRL_SCENE_CUT = 3;

    // FRAME START STATES
    localparam [2:0] SOF_IDLE = 3'd0;
    localparam [2:0] SOF_CHECK = 3'd1;
    localparam [2:0] SOF_WAIT = 3'd2;
    localparam [2:0] SOF_GRANT = 3'd3;
    localparam [2:0] SOF_ACK = 3'd4;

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
    output wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire ing_sof_req;
    input wire ing_sof_missing;
    output reg regs_sof_ack;
    output reg regs_sof_drop;
    output reg regs_sof_ctx;
    output reg regs_frame_start;
    output reg regs_frame_ctx;
    output reg regs_spec_stop;
    output reg regs_flush;
    input wire rd_busy;
    input wire ref_busy;  // reference entries between the fill and the proxy count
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

    // SHADOWED REGISTERS
    reg [3:0] ctrl_q;
    reg [WIDTH_W-1:0] width_q;
    reg [HEIGHT_W-1:0] height_q;
    reg [1:0] phase_q;
    reg [SHIFT_W-1:0] shift_q;
    reg [BIAS_W-1:0] bias_q;
    reg [ADDR_WIDTH-5:0] base0_q;  // address bits [ADDR_WIDTH-1:4]
    reg [ADDR_WIDTH-5:0] base1_q;
    wire [LUT_W-1:0] lut_q;

    wire [63:0] base0_view = {{(64 - ADDR_WIDTH) {1'b0}}, base0_q, 4'b0000};
    wire [63:0] base1_view = {{(64 - ADDR_WIDTH) {1'b0}}, base1_q, 4'b0000};
    // Merged words are wider than the fields they update.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [63:0] base0_lo_write = {base0_view[63:32], merge(base0_view[31:0], pwdata, strobe_mask)};
    wire [63:0] base0_hi_write = {merge(base0_view[63:32], pwdata, strobe_mask), base0_view[31:0]};
    wire [63:0] base1_lo_write = {base1_view[63:32], merge(base1_view[31:0], pwdata, strobe_mask)};
    wire [63:0] base1_hi_write = {merge(base1_view[63:32], pwdata, strobe_mask), base1_view[31:0]};

    wire [31:0] ctrl_write = merge({28'd0, ctrl_q}, pwdata, strobe_mask);
    wire [31:0] geometry_write = merge({3'd0, height_q, 2'd0, width_q}, pwdata, strobe_mask);
    wire [31:0] phase_write = merge({30'd0, phase_q}, pwdata, strobe_mask);
    wire [31:0] shift_write = merge({29'd0, shift_q}, pwdata, strobe_mask);
    wire [31:0] bias_write = merge({14'd0, bias_q}, pwdata, strobe_mask);
    /* verilator lint_on UNUSEDSIGNAL */

    // SOF HANDSHAKE SIGNALS
    reg [2:0] sof_state;
    wire snapshot_take = (sof_state == SOF_IDLE) && ing_sof_req;
    reg [CFG_W-1:0] snapshot_q;
    wire snapshot_scene_cut = ctrl_q[CTRL_SCENE_CUT];

    // A CTRL write in the snapshot cycle wins over the self-clear so that a
    // SCENE_CUT written then applies to the following frame.
    wire ctrl_write_en = write_en && (word == W_CTRL);

    wire scene_cut_clear = snapshot_take && snapshot_scene_cut && !(ctrl_write_en && pstrb[0]);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctrl_q   <= CTRL_RESET;
            width_q  <= {WIDTH_W{1'b0}};
            height_q <= {HEIGHT_W{1'b0}};
            phase_q  <= 2'd0;
            shift_q  <= {SHIFT_W{1'b0}};
            bias_q   <= {BIAS_W{1'b0}};
            base0_q  <= {(ADDR_WIDTH - 4) {1'b0}};
            base1_q  <= {(ADDR_WIDTH - 4) {1'b0}};
        end else begin
            if (scene_cut_clear) begin
                ctrl_q[CTRL_SCENE_CUT] <= 1'b0;
            end
            if (write_en) begin
                case (word)
                    W_CTRL: ctrl_q <= ctrl_write[3:0];
                    W_GEOMETRY: begin
                        width_q  <= geometry_write[WIDTH_W-1:0];
                        height_q <= geometry_write[16+:HEIGHT_W];
                    end
                    W_BAYER: phase_q <= phase_write[1:0];
                    W_MOTION: shift_q <= shift_write[SHIFT_W-1:0];
                    W_ZERO_BIAS: bias_q <= bias_write[BIAS_W-1:0];
                    W_BASE0_LO: base0_q <= base0_lo_write[ADDR_WIDTH-1:4];
                    W_BASE0_HI: base0_q <= base0_hi_write[ADDR_WIDTH-1:4];
                    W_BASE1_LO: base1_q <= base1_lo_write[ADDR_WIDTH-1:4];
                    W_BASE1_HI: base1_q <= base1_hi_write[ADDR_WIDTH-1:4];
                    default: ;
                endcase
            end
        end
    end

    // LOOKUP TABLES
    wire [LUTS-1:0] lut_hit;
    wire [32*LUTS-1:0] lut_rdata;

    genvar lut;
    generate
        for (lut = 0; lut < LUTS; lut = lut + 1) begin : g_lut
            // Table in context layout order
            localparam ENTRIES = (lut == 0) ? SPATIAL_N : (lut == 1) ? NOISE_N : (lut == 2) ? RANGE_N : MOTION_N;
            localparam WIDTH = (lut == 0) ? SPATIAL_WW : (lut == 1) ? NOISE_WW : (lut == 2) ? RANGE_WW : MOTION_WW;
            localparam [WORD_AW-1:0] FIRST =
                (lut == 0) ? W_SPATIAL : (lut == 1) ? W_NOISE : (lut == 2) ? W_RANGE : W_MOTION_LUT;
            localparam OFFSET = ((lut == 0) ? CFG_SPATIAL_LSB : (lut == 1) ? CFG_NOISE_LSB :
                (lut == 2) ? CFG_RANGE_LSB : CFG_MOTION_LSB) - CFG_SPATIAL_LSB;

            stn_regs_lut #(
                .ENTRIES(ENTRIES),
                .WIDTH  (WIDTH),
                .FIRST  (FIRST)
            ) u_lut (
                .clk      (clk),
                .rst_n    (rst_n),
                .write_en (write_en),
                .word     (word),
                .wdata    (pwdata[WIDTH-1:0]),
                .wmask    (strobe_mask[WIDTH-1:0]),
                .values   (lut_q[OFFSET+:ENTRIES*WIDTH]),
                .read_hit (lut_hit[lut]),
                .read_data(lut_rdata[32*lut+:32])
            );
        end
    endgenerate

    // SHADOW CONTEXT IMAGE
    reg [CFG_W-1:0] shadow_cfg;

    always @(*) begin
        shadow_cfg = {CFG_W{1'b0}};
        shadow_cfg[CFG_WIDTH_LSB+:WIDTH_W] = width_q;
        shadow_cfg[CFG_HEIGHT_LSB+:HEIGHT_W] = height_q;
        shadow_cfg[CFG_PHASE_LSB+:2] = phase_q;
        shadow_cfg[CFG_SPATIAL_EN] = ctrl_q[0];
        shadow_cfg[CFG_TEMPORAL_EN] = ctrl_q[1];
        shadow_cfg[CFG_FORCE_ZERO] = ctrl_q[2];
        shadow_cfg[CFG_SCENE_CUT] = ctrl_q[3];
        shadow_cfg[CFG_SHIFT_LSB+:SHIFT_W] = shift_q;
        shadow_cfg[CFG_BIAS_LSB+:BIAS_W] = bias_q;
        shadow_cfg[CFG_BASE0_LSB+:ADDR_WIDTH] = {base0_q, 4'b0000};
        shadow_cfg[CFG_BASE1_LSB+:ADDR_WIDTH] = {base1_q, 4'b0000};
        shadow_cfg[CFG_SPATIAL_LSB+:LUT_W] = lut_q;
    end

    // FRAME CONTEXTS
    reg [CFG_W-1:0] ctx0_q;
    reg [CFG_W-1:0] ctx1_q;
    reg [NUM_CTX-1:0] ctx_busy;  // granted and not yet fully reported
    reg [FSEQ_W-1:0] seq_q;
    reg have_prev_q;
    reg dropped_q;  // an illegal frame since the last legal one
    reg missing_q;
    reg reconfig_q;
    reg stop_settled_q;

    assign regs_cfg = {ctx1_q, ctx0_q};

    wire grant_ctx = seq_q[0];
    localparam GEO_BITS = WIDTH_W + HEIGHT_W + 2;
    localparam BASE_BITS = 2 * ADDR_WIDTH;
    wire [GEO_BITS-1:0] prev_geometry = grant_ctx ? ctx0_q[CFG_WIDTH_LSB+:GEO_BITS] : ctx1_q[CFG_WIDTH_LSB+:GEO_BITS];
    wire [BASE_BITS-1:0] prev_bases = grant_ctx ? ctx0_q[CFG_BASE0_LSB+:BASE_BITS] : ctx1_q[CFG_BASE0_LSB+:BASE_BITS];

    // LEGALITY AND RECONFIGURATION
    wire [WIDTH_W-1:0] snap_width = snapshot_q[CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] snap_height = snapshot_q[CFG_HEIGHT_LSB+:HEIGHT_W];
    wire width_legal = (snap_width >= MIN_WIDTH[WIDTH_W-1:0]) &&
        ({1'b0, snap_width} <= MAX_WIDTH[WIDTH_W:0]) && (snap_width[1:0] == 2'b00);
    wire height_legal = (snap_height >= MIN_HEIGHT[HEIGHT_W-1:0]) &&
        ({1'b0, snap_height} <= MAX_HEIGHT[HEIGHT_W:0]) && !snap_height[0];
    wire snap_legal = width_legal && height_legal;

    wire same_geometry = (snapshot_q[CFG_WIDTH_LSB+:GEO_BITS] == prev_geometry);
    wire same_bases = (snapshot_q[CFG_BASE0_LSB+:BASE_BITS] == prev_bases);
    wire reconfig = !have_prev_q || !same_geometry || !same_bases;

    // GRANT CONDITIONS
    // The flush waits one extra cycle after regs_spec_stop rises so that a
    // read issued in that cycle is seen on rd_busy. It also waits for the last
    // fetched entries to be counted by the band and the proxy builder, whose
    // counts it clears.
    wire all_closed = (ctx_busy == {NUM_CTX{1'b0}});
    wire flush_ok = stop_settled_q && all_closed && !rd_busy && !ref_busy;
    wire drop_fire = (sof_state == SOF_CHECK) && !snap_legal;
    wire flush_fire = (sof_state == SOF_WAIT) && reconfig_q && flush_ok;
    wire grant_fire = (sof_state == SOF_GRANT) || ((sof_state == SOF_WAIT) && !reconfig_q && !ctx_busy[grant_ctx]);

    wire ref_present = !reconfig_q;
    wire ref_valid = ref_present && !dropped_q && snapshot_q[CFG_TEMPORAL_EN] &&
        !snapshot_q[CFG_SCENE_CUT] && !missing_q;

    reg [CFG_W-1:0] grant_cfg;

    always @(*) begin
        grant_cfg = snapshot_q;
        grant_cfg[CFG_SEQ_LSB+:FSEQ_W] = seq_q;
        grant_cfg[CFG_REF_PRESENT] = ref_present;
        grant_cfg[CFG_REF_VALID] = ref_valid;
        grant_cfg[CFG_MISSING_SOF] = missing_q;
    end

    // FRAME START SEQUENCE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sof_state        <= SOF_IDLE;
            snapshot_q       <= {CFG_W{1'b0}};
            missing_q        <= 1'b0;
            reconfig_q       <= 1'b0;
            stop_settled_q   <= 1'b0;
            seq_q            <= {FSEQ_W{1'b0}};
            have_prev_q      <= 1'b0;
            dropped_q        <= 1'b0;
            regs_sof_ack     <= 1'b0;
            regs_sof_drop    <= 1'b0;
            regs_sof_ctx     <= 1'b0;
            regs_frame_start <= 1'b0;
            regs_frame_ctx   <= 1'b0;
            regs_spec_stop   <= 1'b0;
            regs_flush       <= 1'b0;
        end else begin
            regs_sof_ack     <= 1'b0;
            regs_sof_drop    <= 1'b0;
            regs_frame_start <= 1'b0;
            regs_flush       <= 1'b0;

            case (sof_state)
                SOF_IDLE: begin
                    if (ing_sof_req) begin
                        snapshot_q <= shadow_cfg;
                        missing_q  <= ing_sof_missing;
                        sof_state  <= SOF_CHECK;
                    end
                end

                SOF_CHECK: begin
                    reconfig_q     <= reconfig;
                    regs_spec_stop <= snap_legal && reconfig;
                    stop_settled_q <= 1'b0;
                    sof_state      <= snap_legal ? SOF_WAIT : SOF_ACK;
                end

                SOF_WAIT: begin
                    stop_settled_q <= 1'b1;
                    if (flush_fire) begin
                        sof_state <= SOF_GRANT;
                    end
                end

                default: begin
                    sof_state <= SOF_IDLE;
                end
            endcase

            if (drop_fire) begin
                regs_sof_ack  <= 1'b1;
                regs_sof_drop <= 1'b1;
                dropped_q     <= 1'b1;
            end

            if (flush_fire) begin
                regs_flush <= 1'b1;
            end

            if (grant_fire) begin
                regs_sof_ack     <= 1'b1;
                regs_sof_ctx     <= grant_ctx;
                regs_frame_start <= 1'b1;
                regs_frame_ctx   <= grant_ctx;
                regs_spec_stop   <= 1'b0;
                seq_q            <= seq_q + 1'b1;
                have_prev_q      <= 1'b1;
                dropped_q        <= 1'b0;
                sof_state        <= SOF_ACK;
            end
        end
    end

    // CONTEXT REGISTERS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx0_q <= {CFG_W{1'b0}};
            ctx1_q <= {CFG_W{1'b0}};
        end else if (grant_fire) begin
            if (grant_ctx) begin
                ctx1_q <= grant_cfg;
            end else begin
                ctx0_q <= grant_cfg;
            end
        end
    end

    // PER-FRAME ACCUMULATION
    reg [NUM_CTX-1:0] tnr_seen;
    reg [NUM_CTX-1:0] wr_seen;
    reg [FB_W-1:0] fb_acc[0:NUM_CTX-1];
    reg [SCNT_W-1:0] sad_cnt_acc[0:NUM_CTX-1];
    reg [SSUM_W-1:0] sad_sum_acc[0:NUM_CTX-1];
    reg [ERR_WRITE:0] fst_acc[0:NUM_CTX-1];

    // SAD INPUT STAGE
    // The best SAD is registered with its context decoded before it reaches the
    // sums, because the path from the motion search into the 37-bit adder had no
    // margin left. A close waits while a SAD of its context is still in this stage.
    reg [NUM_CTX-1:0] sad_hit_q;
    reg [SAD_W-1:0] sad_value_q;

    integer c;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sad_hit_q   <= {NUM_CTX{1'b0}};
            sad_value_q <= {SAD_W{1'b0}};
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                sad_hit_q[c] <= me_sad_valid && (me_sad_ctx == c[0]);
            end
            if (me_sad_valid) begin
                sad_value_q <= me_sad_value;
            end
        end
    end

    reg close_ptr;
    reg div_busy;
    wire close_fire = ctx_busy[close_ptr] && tnr_seen[close_ptr] && wr_seen[close_ptr] && !div_busy &&
        !sad_hit_q[close_ptr];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tnr_seen <= {NUM_CTX{1'b0}};
            wr_seen  <= {NUM_CTX{1'b0}};
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                fb_acc[c]      <= {FB_W{1'b0}};
                sad_cnt_acc[c] <= {SCNT_W{1'b0}};
                sad_sum_acc[c] <= {SSUM_W{1'b0}};
                fst_acc[c]     <= {(ERR_WRITE + 1) {1'b0}};
            end
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if (grant_fire && (grant_ctx == c[0])) begin
                    tnr_seen[c]    <= 1'b0;
                    wr_seen[c]     <= 1'b0;
                    fb_acc[c]      <= {FB_W{1'b0}};
                    sad_cnt_acc[c] <= {SCNT_W{1'b0}};
                    sad_sum_acc[c] <= {SSUM_W{1'b0}};
                    fst_acc[c]     <= {(ERR_WRITE + 1) {1'b0}};
                end else begin
                    if (close_fire && (close_ptr == c[0])) begin
                        tnr_seen[c] <= 1'b0;
                        wr_seen[c]  <= 1'b0;
                    end else begin
                        if (tnr_frame_done && (tnr_frame_ctx == c[0])) begin
                            tnr_seen[c] <= 1'b1;
                        end
                        if (wr_frame_done && (wr_frame_ctx == c[0])) begin
                            wr_seen[c] <= 1'b1;
                        end
                    end
                    if (tnr_fb_valid && (tnr_fb_ctx == c[0])) begin
                        fb_acc[c] <= fb_acc[c] + {{(FB_W - FB_CNT_W) {1'b0}}, tnr_fb_count};
                    end
                    if (sad_hit_q[c]) begin
                        sad_cnt_acc[c] <= sad_cnt_acc[c] + 1'b1;
                        sad_sum_acc[c] <= sad_sum_acc[c] + {{(SSUM_W - SAD_W) {1'b0}}, sad_value_q};
                    end
                    if (ing_err_ctx == c[0]) begin
                        fst_acc[c][ERR_EARLY_SOF:ERR_SHORT_LINE] <= fst_acc[c][ERR_EARLY_SOF:ERR_SHORT_LINE] | ing_err;
                    end
                    if (me_poison && (me_poison_ctx == c[0])) begin
                        fst_acc[c][FST_REF_POISONED] <= 1'b1;
                    end
                    if (wr_err && (wr_err_ctx == c[0])) begin
                        fst_acc[c][ERR_WRITE] <= 1'b1;
                    end
                end
            end
        end
    end

    // CLOSE AND LATCH
    reg [31:0] frame_count_q;
    reg [FST_W-1:0] frame_status_q;
    reg [FB_W-1:0] stat_fb_q;
    reg [SCNT_W-1:0] stat_cnt_q;
    reg [SSUM_W-1:0] stat_sum_q;
    reg [SAD_W-1:0] stat_mean_q;

    wire [CFG_W-1:0] close_cfg = close_ptr ? ctx1_q : ctx0_q;
    wire [ERR_WRITE:0] close_fst = fst_acc[close_ptr];
    wire [FST_W-1:0] close_status = {
        close_cfg[CFG_REF_VALID],
        {(FST_BLENDED - ERR_WRITE - 1) {1'b0}},
        close_fst[ERR_WRITE:ERR_MISSING_SOF+1],
        close_fst[ERR_MISSING_SOF] | close_cfg[CFG_MISSING_SOF],
        close_fst[ERR_MISSING_SOF-1:0]
    };

    // MEAN DIVIDER
    // Restoring division, one quotient bit per clock from the top of the sum.
    reg [ITER_W-1:0] div_iter;
    reg [SSUM_W-1:0] div_quot;
    reg [SCNT_W-1:0] div_rem;
    reg div_ctx;
    wire [SCNT_W:0] div_trial = {div_rem, div_quot[SSUM_W-1]};
    wire div_fits = (div_trial >= {1'b0, stat_cnt_q});
    wire [SCNT_W-1:0] div_diff = div_trial[SCNT_W-1:0] - stat_cnt_q;
    wire div_last = (div_iter == SSUM_W[ITER_W-1:0] - 1'b1);
    wire [SSUM_W-1:0] div_result = {div_quot[SSUM_W-2:0], div_fits};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            close_ptr      <= 1'b0;
            ctx_busy       <= {NUM_CTX{1'b0}};
            frame_count_q  <= 32'd0;
            frame_status_q <= {FST_W{1'b0}};
            stat_fb_q      <= {FB_W{1'b0}};
            stat_cnt_q     <= {SCNT_W{1'b0}};
            stat_sum_q     <= {SSUM_W{1'b0}};
            stat_mean_q    <= {SAD_W{1'b0}};
            div_busy       <= 1'b0;
            div_iter       <= {ITER_W{1'b0}};
            div_quot       <= {SSUM_W{1'b0}};
            div_rem        <= {SCNT_W{1'b0}};
            div_ctx        <= 1'b0;
        end else begin
            if (grant_fire) begin
                ctx_busy[grant_ctx] <= 1'b1;
            end

            if (close_fire) begin
                close_ptr      <= !close_ptr;
                frame_count_q  <= frame_count_q + 1'b1;
                frame_status_q <= close_status;
                stat_fb_q      <= fb_acc[close_ptr];
                stat_cnt_q     <= sad_cnt_acc[close_ptr];
                stat_sum_q     <= sad_sum_acc[close_ptr];
                div_busy       <= 1'b1;
                div_iter       <= {ITER_W{1'b0}};
                div_quot       <= sad_sum_acc[close_ptr];
                div_rem        <= {SCNT_W{1'b0}};
                div_ctx        <= close_ptr;
            end else if (div_busy) begin
                div_iter <= div_iter + 1'b1;
                div_quot <= div_result;
                div_rem  <= div_fits ? div_diff : div_trial[SCNT_W-1:0];
                if (div_last) begin
                    div_busy <= 1'b0;
                    ctx_busy[div_ctx] <= 1'b0;
                    // The quotient never exceeds the largest SAD.
                    stat_mean_q <= (stat_cnt_q == {SCNT_W{1'b0}}) ? {SAD_W{1'b0}} : div_result[SAD_W-1:0];
                end
            end
        end
    end

    // INTERRUPTS AND ERRORS
    reg [ERR_N-1:0] err_status_q;
    reg [1:0] irq_status_q;
    reg [1:0] irq_enable_q;

    wire [ERR_N-1:0] err_event = {ing_cfg_err, wr_err, rd_err, ing_err};
    wire err_clear_en = write_en && (word == W_ERR_STATUS) && pstrb[0];
    wire irq_clear_en = write_en && (word == W_IRQ_STATUS) && pstrb[0];
    wire [ERR_N-1:0] err_clear = err_clear_en ? pwdata[ERR_N-1:0] : {ERR_N{1'b0}};
    wire [1:0] irq_clear = irq_clear_en ? pwdata[1:0] : 2'b00;
    // Frame done waits for the mean, so an interrupt handler reads a complete set of statistics.
    wire [1:0] irq_event = {(err_event != {ERR_N{1'b0}}), div_busy && div_last};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            err_status_q <= {ERR_N{1'b0}};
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
    wire [1:0] open_frames = {1'b0, ctx_busy[0]} + {1'b0, ctx_busy[1]};
    wire [63:0] sum_view = {{(64 - SSUM_W) {1'b0}}, stat_sum_q};
    reg [31:0] read_value;
    reg read_mapped;
    integer table_index;

    always @(*) begin
        read_value  = 32'd0;
        read_mapped = 1'b1;
        case (word)
            W_ID: read_value = STN_ID_VALUE;
            W_CTRL: read_value = {28'd0, ctrl_q};
            W_GEOMETRY: read_value = {3'd0, height_q, 2'd0, width_q};
            W_BAYER: read_value = {30'd0, phase_q};
            W_MOTION: read_value = {29'd0, shift_q};
            W_ZERO_BIAS: read_value = {14'd0, bias_q};
            W_BASE0_LO: read_value = base0_view[31:0];
            W_BASE0_HI: read_value = base0_view[63:32];
            W_BASE1_LO: read_value = base1_view[31:0];
            W_BASE1_HI: read_value = base1_view[63:32];
            W_IRQ_STATUS: read_value = {30'd0, irq_status_q};
            W_IRQ_ENABLE: read_value = {30'd0, irq_enable_q};
            W_ERR_STATUS: read_value = {{(32 - ERR_N) {1'b0}}, err_status_q};
            W_STATUS: read_value = {28'd0, rd_busy, ing_in_frame, open_frames};
            W_FRAME_COUNT: read_value = frame_count_q;
            W_FRAME_STATUS: read_value = {{(32 - FST_W) {1'b0}}, frame_status_q};
            W_STAT_FALLBACK: read_value = {{(32 - FB_W) {1'b0}}, stat_fb_q};
            W_STAT_SAD_CNT: read_value = {{(32 - SCNT_W) {1'b0}}, stat_cnt_q};
            W_STAT_SAD_LO: read_value = sum_view[31:0];
            W_STAT_SAD_HI: read_value = sum_view[63:32];
            W_STAT_SAD_MEAN: read_value = {{(32 - SAD_W) {1'b0}}, stat_mean_q};
            default: begin
                read_mapped = |lut_hit;
                for (table_index = 0; table_index < LUTS; table_index = table_index + 1) begin
                    read_value = read_value | lut_rdata[32*table_index+:32];
                end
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
