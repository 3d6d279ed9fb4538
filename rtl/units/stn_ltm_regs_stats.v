// Two statistics counting sets of the local tone mapper, latched and cleared when their context closes.
module stn_ltm_regs_stats #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    clk,
    rst_n,
    word,
    ing_err,
    ing_err_ctx,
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
    frame_count,
    frame_status,
    stat_limited,
    stat_clamped,
    stat_flagged,
    hist_hit,
    hist_data
);

    `include "stn_ltm_defs.vh"

    localparam WORD_AW = APB_AW - 2;
    localparam FST_W = LTM_ERR_EARLY_SOF + 1;
    localparam BIN_W = $clog2(LTM_HIST_BINS);
    localparam HIST_CNT_W = $clog2((MAX_WIDTH / 16) * (MAX_HEIGHT / 16) + 1);
    localparam QUAD_CNT_W = $clog2((MAX_WIDTH / 2) * (MAX_HEIGHT / 2) + 1);
    localparam PIX_CNT_W = $clog2(MAX_WIDTH * MAX_HEIGHT + 1);
    localparam ROW_CNT_W = $clog2(MAX_HEIGHT + 1);
    localparam [WORD_AW-1:0] W_HIST = LTM_REG_HIST_BASE[APB_AW-1:2];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [WORD_AW-1:0] word;
    input wire [FST_W-1:0] ing_err;
    input wire ing_err_ctx;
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
    output reg [31:0] frame_count;
    output reg [FST_W-1:0] frame_status;
    output reg [QUAD_CNT_W-1:0] stat_limited;
    output reg [PIX_CNT_W-1:0] stat_clamped;
    output reg [ROW_CNT_W-1:0] stat_flagged;
    output wire hist_hit;
    output wire [31:0] hist_data;

    // HISTOGRAM BIN
    reg hist_valid_q;
    reg hist_ctx_q;
    reg [BIN_W-1:0] hist_bin_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hist_valid_q <= 1'b0;
            hist_ctx_q   <= 1'b0;
            hist_bin_q   <= {BIN_W{1'b0}};
        end else begin
            hist_valid_q <= g3_valid;
            hist_ctx_q   <= g3_ctx;
            hist_bin_q   <= g3_bin;
        end
    end

    // COUNTING SETS
    reg [HIST_CNT_W-1:0] hist_acc[0:NUM_CTX*LTM_HIST_BINS-1];
    reg [QUAD_CNT_W-1:0] limited_acc[0:NUM_CTX-1];
    reg [PIX_CNT_W-1:0] clamped_acc[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flagged_acc[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_acc[0:NUM_CTX-1];

    // The last beat's events and the last row's flag can come with the close,
    // so the latch takes the values after this cycle's events.
    reg [QUAD_CNT_W-1:0] limited_next[0:NUM_CTX-1];
    reg [PIX_CNT_W-1:0] clamped_next[0:NUM_CTX-1];
    reg [ROW_CNT_W-1:0] flagged_next[0:NUM_CTX-1];
    reg [FST_W-1:0] fst_next[0:NUM_CTX-1];

    integer c;
    integer bin;

    always @(*) begin
        for (c = 0; c < NUM_CTX; c = c + 1) begin
            limited_next[c] = limited_acc[c];
            clamped_next[c] = clamped_acc[c];
            fst_next[c] = fst_acc[c];
            if (gain_stat_valid && (gain_stat_ctx == c[0])) begin
                limited_next[c] = limited_acc[c] + {{(QUAD_CNT_W - 2) {1'b0}}, gain_limited};
                clamped_next[c] = clamped_acc[c] + {{(PIX_CNT_W - 3) {1'b0}}, gain_clamped};
            end
            flagged_next[c] = flagged_acc[c] + {{(ROW_CNT_W - 1) {1'b0}}, out_row_flag && (out_flag_ctx == c[0])};
            if (ing_err_ctx == c[0]) begin
                fst_next[c] = fst_acc[c] | ing_err;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                limited_acc[c] <= {QUAD_CNT_W{1'b0}};
                clamped_acc[c] <= {PIX_CNT_W{1'b0}};
                flagged_acc[c] <= {ROW_CNT_W{1'b0}};
                fst_acc[c]     <= {FST_W{1'b0}};
            end
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if (out_frame_done && (out_done_ctx == c[0])) begin
                    limited_acc[c] <= {QUAD_CNT_W{1'b0}};
                    clamped_acc[c] <= {PIX_CNT_W{1'b0}};
                    flagged_acc[c] <= {ROW_CNT_W{1'b0}};
                    fst_acc[c]     <= {FST_W{1'b0}};
                end else begin
                    limited_acc[c] <= limited_next[c];
                    clamped_acc[c] <= clamped_next[c];
                    flagged_acc[c] <= flagged_next[c];
                    fst_acc[c]     <= fst_next[c];
                end
            end
        end
    end

    // Every G3 sample of a frame leaves reduce-2 long before the frame's last
    // output beat, so the histogram latch takes the sets as they stand.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (bin = 0; bin < NUM_CTX * LTM_HIST_BINS; bin = bin + 1) begin
                hist_acc[bin] <= {HIST_CNT_W{1'b0}};
            end
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                for (bin = 0; bin < LTM_HIST_BINS; bin = bin + 1) begin
                    if (out_frame_done && (out_done_ctx == c[0])) begin
                        hist_acc[c*LTM_HIST_BINS+bin] <= {HIST_CNT_W{1'b0}};
                    end else if (hist_valid_q && (hist_ctx_q == c[0]) && (hist_bin_q == bin[BIN_W-1:0])) begin
                        hist_acc[c*LTM_HIST_BINS+bin] <= hist_acc[c*LTM_HIST_BINS+bin] + 1'b1;
                    end
                end
            end
        end
    end

    // CLOSE AND LATCH
    reg [HIST_CNT_W-1:0] hist_q[0:LTM_HIST_BINS-1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_count  <= 32'd0;
            frame_status <= {FST_W{1'b0}};
            stat_limited <= {QUAD_CNT_W{1'b0}};
            stat_clamped <= {PIX_CNT_W{1'b0}};
            stat_flagged <= {ROW_CNT_W{1'b0}};
            for (bin = 0; bin < LTM_HIST_BINS; bin = bin + 1) begin
                hist_q[bin] <= {HIST_CNT_W{1'b0}};
            end
        end else if (out_frame_done) begin
            frame_count  <= frame_count + 1'b1;
            frame_status <= fst_next[out_done_ctx];
            stat_limited <= limited_next[out_done_ctx];
            stat_clamped <= clamped_next[out_done_ctx];
            stat_flagged <= flagged_next[out_done_ctx];
            for (bin = 0; bin < LTM_HIST_BINS; bin = bin + 1) begin
                hist_q[bin] <= hist_acc[{out_done_ctx, bin[BIN_W-1:0]}];
            end
        end
    end

    // HISTOGRAM READ
    wire [WORD_AW-1:0] hist_offset = word - W_HIST;

    assign hist_hit  = (hist_offset < LTM_HIST_BINS[WORD_AW-1:0]);
    assign hist_data = hist_hit ? {{(32 - HIST_CNT_W) {1'b0}}, hist_q[hist_offset[BIN_W-1:0]]} : 32'd0;

endmodule
