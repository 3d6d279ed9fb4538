// Demosaic register file, frame contexts, frame-start arbitration, statistics and interrupts.
module stn_dm_regs #(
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
    ing_sof_req,
    ing_sof_missing,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_ctx,
    ing_err,
    ing_err_ctx,
    ing_cfg_err,
    ing_in_frame,
    green_stat_valid,
    green_stat_ctx,
    green_stat_h,
    green_stat_v,
    out_frame_done,
    out_done_ctx,
    out_row_flag,
    out_flag_ctx,
    irq_frame_done,
    irq_error
);

    `include "stn_dm_defs.vh"

    localparam WORD_AW = APB_AW - 2;
    localparam FST_W = ERR_EARLY_SOF + 1;
    localparam SITES_MAX = MAX_WIDTH / 2 * MAX_HEIGHT;  // R and B sites of the largest frame
    localparam SITE_CNT_W = $clog2(SITES_MAX + 1);
    localparam ROW_CNT_W = $clog2(MAX_HEIGHT + 1);
    localparam POP_W = $clog2(DM_PPC + 1);
    localparam CSW_W = DM_CSW_N * DM_CSW_WW;
    localparam LUT_W = DM_CFG_W - DM_CFG_CNOISE_LSB;  // CNOISE and CRANGE, back to back

    // REGISTER WORD ADDRESSES
    localparam [WORD_AW-1:0] W_ID = DM_REG_ID[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CTRL = DM_REG_CTRL[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_GEOMETRY = DM_REG_GEOMETRY[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_BAYER = DM_REG_BAYER[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_THRESHOLD = DM_REG_THRESHOLD[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CHROMA_SW0 = DM_REG_CHROMA_SW0[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CHROMA_SW1 = DM_REG_CHROMA_SW1[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_STATUS = DM_REG_IRQ_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_IRQ_ENABLE = DM_REG_IRQ_ENABLE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_ERR_STATUS = DM_REG_ERR_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STATUS = DM_REG_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_COUNT = DM_REG_FRAME_COUNT[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_FRAME_STATUS = DM_REG_FRAME_STATUS[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_GREEN_H = DM_REG_STAT_GREEN_H[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_GREEN_V = DM_REG_STAT_GREEN_V[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_STAT_FLAGGED = DM_REG_STAT_FLAGGED[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CNOISE = DM_REG_CNOISE_BASE[APB_AW-1:2];
    localparam [WORD_AW-1:0] W_CRANGE = DM_REG_CRANGE_BASE[APB_AW-1:2];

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
    output wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    input wire ing_sof_req;
    // The ingress reports a missing start of frame on ing_err as well.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ing_sof_missing;
    /* verilator lint_on UNUSEDSIGNAL */
    output reg regs_sof_ack;
    output reg regs_sof_drop;
    output reg regs_sof_ctx;
    input wire [3:0] ing_err;
    input wire ing_err_ctx;
    input wire ing_cfg_err;
    input wire ing_in_frame;
    input wire green_stat_valid;
    input wire green_stat_ctx;
    input wire [DM_PPC-1:0] green_stat_h;
    input wire [DM_PPC-1:0] green_stat_v;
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
    reg chroma_en_q;
    reg [WIDTH_W-1:0] width_q;
    reg [HEIGHT_W-1:0] height_q;
    reg [1:0] phase_q;
    reg [DM_GRAD_W-1:0] threshold_q;
    reg [CSW_W-1:0] csw_q;
    wire [LUT_W-1:0] lut_q;

    wire [31:0] csw0_view = csw_q[0+:32];
    wire [31:0] csw1_view = {{(32 - (CSW_W - 32)) {1'b0}}, csw_q[CSW_W-1:32]};

    // Merged words are wider than the fields they update.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] ctrl_write = merge({31'd0, chroma_en_q}, pwdata, strobe_mask);
    wire [31:0] geometry_write = merge({3'd0, height_q, 2'd0, width_q}, pwdata, strobe_mask);
    wire [31:0] phase_write = merge({30'd0, phase_q}, pwdata, strobe_mask);
    wire [31:0] threshold_write = merge({{(32 - DM_GRAD_W) {1'b0}}, threshold_q}, pwdata, strobe_mask);
    wire [31:0] csw0_write = merge(csw0_view, pwdata, strobe_mask);
    wire [31:0] csw1_write = merge(csw1_view, pwdata, strobe_mask);
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chroma_en_q <= 1'b0;
            width_q     <= {WIDTH_W{1'b0}};
            height_q    <= {HEIGHT_W{1'b0}};
            phase_q     <= 2'd0;
            threshold_q <= {DM_GRAD_W{1'b0}};
            csw_q       <= {CSW_W{1'b0}};
        end else if (write_en) begin
            case (word)
                W_CTRL: chroma_en_q <= ctrl_write[0];
                W_GEOMETRY: begin
                    width_q  <= geometry_write[WIDTH_W-1:0];
                    height_q <= geometry_write[16+:HEIGHT_W];
                end
                W_BAYER: phase_q <= phase_write[1:0];
                W_THRESHOLD: threshold_q <= threshold_write[DM_GRAD_W-1:0];
                W_CHROMA_SW0: csw_q[0+:32] <= csw0_write;
                W_CHROMA_SW1: csw_q[CSW_W-1:32] <= csw1_write[CSW_W-33:0];
                default: ;
            endcase
        end
    end

    // LOOKUP TABLES
    wire [ 1:0] lut_hit;
    wire [31:0] cnoise_rdata;
    wire [31:0] crange_rdata;

    stn_regs_lut #(
        .ENTRIES(DM_CNOISE_N),
        .WIDTH  (DM_CNOISE_WW),
        .FIRST  (W_CNOISE)
    ) u_cnoise (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[DM_CNOISE_WW-1:0]),
        .wmask    (strobe_mask[DM_CNOISE_WW-1:0]),
        .values   (lut_q[0+:DM_CNOISE_N*DM_CNOISE_WW]),
        .read_hit (lut_hit[0]),
        .read_data(cnoise_rdata)
    );

    stn_regs_lut #(
        .ENTRIES(DM_CRANGE_N),
        .WIDTH  (DM_CRANGE_WW),
        .FIRST  (W_CRANGE)
    ) u_crange (
        .clk      (clk),
        .rst_n    (rst_n),
        .write_en (write_en),
        .word     (word),
        .wdata    (pwdata[DM_CRANGE_WW-1:0]),
        .wmask    (strobe_mask[DM_CRANGE_WW-1:0]),
        .values   (lut_q[DM_CFG_CRANGE_LSB-DM_CFG_CNOISE_LSB+:DM_CRANGE_N*DM_CRANGE_WW]),
        .read_hit (lut_hit[1]),
        .read_data(crange_rdata)
    );

    // SHADOW CONTEXT IMAGE
    reg [DM_CFG_W-1:0] shadow_cfg;

    always @(*) begin
        shadow_cfg = {DM_CFG_W{1'b0}};
        shadow_cfg[DM_CFG_WIDTH_LSB+:WIDTH_W] = width_q;
        shadow_cfg[DM_CFG_HEIGHT_LSB+:HEIGHT_W] = height_q;
        shadow_cfg[DM_CFG_PHASE_LSB+:2] = phase_q;
        shadow_cfg[DM_CFG_CHROMA_EN] = chroma_en_q;
        shadow_cfg[DM_CFG_T_LSB+:DM_GRAD_W] = threshold_q;
        shadow_cfg[DM_CFG_CSW_LSB+:CSW_W] = csw_q;
        shadow_cfg[DM_CFG_CNOISE_LSB+:LUT_W] = lut_q;
    end

    // SNAPSHOT AND LEGALITY
    reg [1:0] sof_state;
    reg [DM_CFG_W-1:0] snapshot_q;
    reg next_ctx_q;  // context of the next legal frame
    reg [NUM_CTX-1:0] ctx_open;

    wire [WIDTH_W-1:0] snap_width = snapshot_q[DM_CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] snap_height = snapshot_q[DM_CFG_HEIGHT_LSB+:HEIGHT_W];
    wire width_legal = (snap_width >= MIN_WIDTH[WIDTH_W-1:0]) &&
        ({1'b0, snap_width} <= MAX_WIDTH[WIDTH_W:0]) && (snap_width[1:0] == 2'b00);
    wire height_legal = (snap_height >= MIN_HEIGHT[HEIGHT_W-1:0]) &&
        ({1'b0, snap_height} <= MAX_HEIGHT[HEIGHT_W:0]) && !snap_height[0];
    wire snap_legal = width_legal && height_legal;

    wire drop_fire = (sof_state == SOF_CHECK) && !snap_legal;
    wire grant_fire = (sof_state == SOF_WAIT) && !ctx_open[next_ctx_q];

    // FRAME START SEQUENCE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sof_state     <= SOF_IDLE;
            snapshot_q    <= {DM_CFG_W{1'b0}};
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
    reg [DM_CFG_W-1:0] ctx0_q;
    reg [DM_CFG_W-1:0] ctx1_q;

    assign regs_cfg = {ctx1_q, ctx0_q};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx0_q <= {DM_CFG_W{1'b0}};
            ctx1_q <= {DM_CFG_W{1'b0}};
        end else if (grant_fire) begin
            if (next_ctx_q) begin
                ctx1_q <= snapshot_q;
            end else begin
                ctx0_q <= snapshot_q;
            end
        end
    end

    // DECISION COUNTS OF ONE BEAT
    // The popcounts are registered ahead of the accumulators to keep the adders short.
    function [POP_W-1:0] popcount;
        input [DM_PPC-1:0] bits;
        integer bit_index;
        begin
            popcount = {POP_W{1'b0}};
            for (bit_index = 0; bit_index < DM_PPC; bit_index = bit_index + 1) begin
                popcount = popcount + {{(POP_W - 1) {1'b0}}, bits[bit_index]};
            end
        end
    endfunction

    reg stat_valid_q;
    reg stat_ctx_q;
    reg [POP_W-1:0] stat_h_q;
    reg [POP_W-1:0] stat_v_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            stat_valid_q <= 1'b0;
            stat_ctx_q   <= 1'b0;
            stat_h_q     <= {POP_W{1'b0}};
            stat_v_q     <= {POP_W{1'b0}};
        end else begin
            stat_valid_q <= green_stat_valid;
            stat_ctx_q   <= green_stat_ctx;
            stat_h_q     <= popcount(green_stat_h);
            stat_v_q     <= popcount(green_stat_v);
        end
    end

    // PER-CONTEXT ACCUMULATION
    reg [SITE_CNT_W-1:0] green_h_acc[0:NUM_CTX-1];
    reg [SITE_CNT_W-1:0] green_v_acc[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flagged_acc[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_acc[0:NUM_CTX-1];

    // The last row's flag can arrive with the frame's close, so the latch takes it from here.
    reg [ROW_CNT_W-1:0] flagged_next[0:NUM_CTX-1];

    integer c;

    always @(*) begin
        for (c = 0; c < NUM_CTX; c = c + 1) begin
            flagged_next[c] = flagged_acc[c] + {{(ROW_CNT_W - 1) {1'b0}}, out_row_flag && (out_flag_ctx == c[0])};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                green_h_acc[c] <= {SITE_CNT_W{1'b0}};
                green_v_acc[c] <= {SITE_CNT_W{1'b0}};
                flagged_acc[c] <= {ROW_CNT_W{1'b0}};
                fst_acc[c]     <= {FST_W{1'b0}};
            end
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if (grant_fire && (next_ctx_q == c[0])) begin
                    green_h_acc[c] <= {SITE_CNT_W{1'b0}};
                    green_v_acc[c] <= {SITE_CNT_W{1'b0}};
                    flagged_acc[c] <= {ROW_CNT_W{1'b0}};
                    fst_acc[c]     <= {FST_W{1'b0}};
                end else begin
                    if (stat_valid_q && (stat_ctx_q == c[0])) begin
                        green_h_acc[c] <= green_h_acc[c] + {{(SITE_CNT_W - POP_W) {1'b0}}, stat_h_q};
                        green_v_acc[c] <= green_v_acc[c] + {{(SITE_CNT_W - POP_W) {1'b0}}, stat_v_q};
                    end
                    flagged_acc[c] <= flagged_next[c];
                    if (ing_err_ctx == c[0]) begin
                        fst_acc[c] <= fst_acc[c] | ing_err;
                    end
                end
            end
        end
    end

    // CLOSE AND LATCH
    reg [31:0] frame_count_q;
    reg [FST_W-1:0] frame_status_q;
    reg [SITE_CNT_W-1:0] stat_green_h_q;
    reg [SITE_CNT_W-1:0] stat_green_v_q;
    reg [ROW_CNT_W-1:0] stat_flagged_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx_open       <= {NUM_CTX{1'b0}};
            frame_count_q  <= 32'd0;
            frame_status_q <= {FST_W{1'b0}};
            stat_green_h_q <= {SITE_CNT_W{1'b0}};
            stat_green_v_q <= {SITE_CNT_W{1'b0}};
            stat_flagged_q <= {ROW_CNT_W{1'b0}};
        end else begin
            if (grant_fire) begin
                ctx_open[next_ctx_q] <= 1'b1;
            end

            if (out_frame_done) begin
                ctx_open[out_done_ctx] <= 1'b0;
                frame_count_q          <= frame_count_q + 1'b1;
                frame_status_q         <= fst_acc[out_done_ctx];
                stat_green_h_q         <= green_h_acc[out_done_ctx];
                stat_green_v_q         <= green_v_acc[out_done_ctx];
                stat_flagged_q         <= flagged_next[out_done_ctx];
            end
        end
    end

    // INTERRUPTS AND ERRORS
    reg [ERR_N-1:0] err_status_q;
    reg [1:0] irq_status_q;
    reg [1:0] irq_enable_q;

    wire [ERR_N-1:0] err_event = {ing_cfg_err, 2'b00, ing_err};
    wire err_clear_en = write_en && (word == W_ERR_STATUS) && pstrb[0];
    wire irq_clear_en = write_en && (word == W_IRQ_STATUS) && pstrb[0];
    wire [ERR_N-1:0] err_clear = err_clear_en ? pwdata[ERR_N-1:0] : {ERR_N{1'b0}};
    wire [1:0] irq_clear = irq_clear_en ? pwdata[1:0] : 2'b00;
    wire [1:0] irq_event = {(err_event != {ERR_N{1'b0}}), out_frame_done};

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
    wire [1:0] open_frames = {1'b0, ctx_open[0]} + {1'b0, ctx_open[1]};
    reg [31:0] read_value;
    reg read_mapped;

    always @(*) begin
        read_value  = 32'd0;
        read_mapped = 1'b1;
        case (word)
            W_ID: read_value = DM_ID_VALUE;
            W_CTRL: read_value = {31'd0, chroma_en_q};
            W_GEOMETRY: read_value = {3'd0, height_q, 2'd0, width_q};
            W_BAYER: read_value = {30'd0, phase_q};
            W_THRESHOLD: read_value = {{(32 - DM_GRAD_W) {1'b0}}, threshold_q};
            W_CHROMA_SW0: read_value = csw0_view;
            W_CHROMA_SW1: read_value = csw1_view;
            W_IRQ_STATUS: read_value = {30'd0, irq_status_q};
            W_IRQ_ENABLE: read_value = {30'd0, irq_enable_q};
            W_ERR_STATUS: read_value = {{(32 - ERR_N) {1'b0}}, err_status_q};
            W_STATUS: read_value = {29'd0, ing_in_frame, open_frames};
            W_FRAME_COUNT: read_value = frame_count_q;
            W_FRAME_STATUS: read_value = {{(32 - FST_W) {1'b0}}, frame_status_q};
            W_STAT_GREEN_H: read_value = {{(32 - SITE_CNT_W) {1'b0}}, stat_green_h_q};
            W_STAT_GREEN_V: read_value = {{(32 - SITE_CNT_W) {1'b0}}, stat_green_v_q};
            W_STAT_FLAGGED: read_value = {{(32 - ROW_CNT_W) {1'b0}}, stat_flagged_q};
            default: begin
                read_mapped = |lut_hit;
                read_value  = cnoise_rdata | crange_rdata;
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
