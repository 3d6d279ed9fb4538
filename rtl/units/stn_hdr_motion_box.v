// Clipped HG and LG proxies and their mirrored 6 x 6 box sums, one pair per 2x2 quad of a window beat.
module stn_hdr_motion_box #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ring_valid,
    ring_hg_data,
    ring_lg_data,
    ring_hg_flags,
    ring_lg_flags,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_odd,
    box_valid,
    box_sh,
    box_sl,
    box_quad_ctx,
    box_quad_flagged,
    box_hg,
    box_lg,
    box_ctx,
    box_sof,
    box_eol,
    box_eof,
    box_hg_flag,
    box_lg_flag
);

    `include "stn_hdr_defs.vh"

    // WIDTHS
    localparam QUADS = HDR_PPC / 2;
    localparam COLUMN_W = PIX_W + 3;  // six clipped pixels
    localparam EDGE = 2;  // box columns on each side of the beat
    localparam WIN_COLS = HDR_PPC + 2 * EDGE;
    localparam BEAT_SUM_W = HDR_PPC * COLUMN_W;
    localparam RATIO_SPLIT = 11;  // g * R as g * R[20:11] and g * R[10:0]
    localparam LOW_W = PIX_W + RATIO_SPLIT;
    localparam HIGH_W = PIX_W + HDR_R_W - RATIO_SPLIT;
    localparam PROD_W = HDR_LR_PROD_W;
    localparam LC_W = PROD_W - HDR_LC_SHIFT;
    localparam CENTER_ROW = HDR_HALF;
    localparam META_W = 7;  // {flagged, lg flag, hg flag, ctx, eof, eol, sof}

    // l is rounded at 2^11 and its integer at 2^15, together (p + 34816) >> 16.
    localparam [PROD_W-1:0] LC_ROUND = (1 << (HDR_LC_SHIFT - 1)) + (1 << (HDR_L_SHIFT - 1));

    // STAGES (clocks after ring_valid)
    localparam S_IN = 1;
    localparam S_COLUMN = 6;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [2*HDR_CFG_W-1:0] regs_cfg;
    input wire ring_valid;
    input wire [HDR_WIN_W-1:0] ring_hg_data;
    input wire [HDR_WIN_W-1:0] ring_lg_data;
    input wire [HDR_WIN_ROWS-1:0] ring_hg_flags;
    input wire [HDR_WIN_ROWS-1:0] ring_lg_flags;
    input wire ring_ctx;
    input wire ring_sof;
    input wire ring_sol;
    input wire ring_eol;
    input wire ring_eof;
    input wire ring_odd;
    output reg box_valid;
    output reg [QUADS*HDR_BOX_W-1:0] box_sh;
    output reg [QUADS*HDR_BOX_W-1:0] box_sl;
    output reg [QUADS-1:0] box_quad_ctx;
    output reg [QUADS-1:0] box_quad_flagged;
    output reg [HDR_RAW_BEAT_W-1:0] box_hg;
    output reg [HDR_RAW_BEAT_W-1:0] box_lg;
    output reg box_ctx;
    output reg box_sof;
    output reg box_eol;
    output reg box_eof;
    output reg box_hg_flag;
    output reg box_lg_flag;

    // INPUT REGISTER
    // The context and row parity are copied per lane so that each lane's row
    // select and context pick have their own driver. The copies are equal, so
    // keep stops synthesis from joining them.
    wire even_flagged = |(ring_hg_flags[HDR_BOX_ROWS:1] | ring_lg_flags[HDR_BOX_ROWS:1]);
    wire odd_flagged = |(ring_hg_flags[HDR_BOX_ROWS-1:0] | ring_lg_flags[HDR_BOX_ROWS-1:0]);

    reg [HDR_WIN_W-1:0] raw_hg_s1;
    reg [HDR_WIN_W-1:0] raw_lg_s1;
    (* keep *)
    reg [HDR_PPC-1:0] ctx_lane_s1;
    (* keep *)
    reg [HDR_PPC-1:0] odd_lane_s1;
    reg [S_COLUMN:S_IN] valid_q;
    reg [S_COLUMN:S_IN] sol_q;
    reg [S_COLUMN:S_IN] eol_q;
    reg [META_W-1:0] meta_q[S_IN:S_COLUMN];
    reg [2*HDR_RAW_BEAT_W-1:0] center_q[S_IN+1:S_COLUMN];
    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {S_COLUMN{1'b0}};
            sol_q   <= {S_COLUMN{1'b0}};
            eol_q   <= {S_COLUMN{1'b0}};
        end else begin
            valid_q <= {valid_q[S_COLUMN-1:S_IN], ring_valid};
            sol_q   <= {sol_q[S_COLUMN-1:S_IN], ring_valid && ring_sol};
            eol_q   <= {eol_q[S_COLUMN-1:S_IN], ring_valid && ring_eol};
        end
    end

    always @(posedge clk) begin
        raw_hg_s1 <= ring_hg_data;
        raw_lg_s1 <= ring_lg_data;
        ctx_lane_s1 <= {HDR_PPC{ring_ctx}};
        odd_lane_s1 <= {HDR_PPC{ring_odd}};
        meta_q[S_IN] <= {
            ring_odd ? odd_flagged : even_flagged,
            ring_lg_flags[CENTER_ROW],
            ring_hg_flags[CENTER_ROW],
            ring_ctx,
            ring_valid && ring_eof,
            ring_valid && ring_eol,
            ring_valid && ring_sof
        };
        center_q[S_IN+1] <= {
            raw_lg_s1[CENTER_ROW*HDR_RAW_BEAT_W+:HDR_RAW_BEAT_W], raw_hg_s1[CENTER_ROW*HDR_RAW_BEAT_W+:HDR_RAW_BEAT_W]
        };
        for (stage = S_IN + 1; stage <= S_COLUMN; stage = stage + 1) begin
            meta_q[stage] <= meta_q[stage-1];
        end
        for (stage = S_IN + 2; stage <= S_COLUMN; stage = stage + 1) begin
            center_q[stage] <= center_q[stage-1];
        end
    end

    // PER-LANE PROXIES AND HOLD SLOT
    wire [BEAT_SUM_W-1:0] hold_hg;
    wire [BEAT_SUM_W-1:0] hold_lg;
    wire [BEAT_SUM_W-1:0] left_hg;
    wire [BEAT_SUM_W-1:0] left_lg;
    wire [2*HDR_RAW_BEAT_W-1:0] hold_center;

    // Only the black levels, R and CLIP of the contexts are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HDR_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:HDR_CFG_W];
    wire [HDR_CFG_W-1:0] cfg_ctx1 = regs_cfg[HDR_CFG_W+:HDR_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [BEAT_SUM_W-1:0] column_hg_s6;
    wire [BEAT_SUM_W-1:0] column_lg_s6;

    genvar px;
    genvar row;

    generate
        for (px = 0; px < HDR_PPC; px = px + 1) begin : g_lane
            // context fields of this lane
            wire [PIX_W-1:0] black_hg = ctx_lane_s1[px] ? cfg_ctx1[HDR_CFG_BLACK_HG_LSB+:PIX_W] :
                cfg_ctx0[HDR_CFG_BLACK_HG_LSB+:PIX_W];
            wire [PIX_W-1:0] black_lg = ctx_lane_s1[px] ? cfg_ctx1[HDR_CFG_BLACK_LG_LSB+:PIX_W] :
                cfg_ctx0[HDR_CFG_BLACK_LG_LSB+:PIX_W];
            wire [HDR_R_W-1:0] ratio = ctx_lane_s1[px] ? cfg_ctx1[HDR_CFG_R_LSB+:HDR_R_W] :
                cfg_ctx0[HDR_CFG_R_LSB+:HDR_R_W];
            wire [HDR_CLIP_W-1:0] clip = ctx_lane_s1[px] ? cfg_ctx1[HDR_CFG_CLIP_LSB+:HDR_CLIP_W] :
                cfg_ctx0[HDR_CFG_CLIP_LSB+:HDR_CLIP_W];

            reg [HDR_CLIP_W-1:0] clip_s2;
            reg [HDR_CLIP_W-1:0] clip_s3;
            reg [HDR_CLIP_W-1:0] clip_s4;

            always @(posedge clk) begin
                clip_s2 <= clip;
                clip_s3 <= clip_s2;
                clip_s4 <= clip_s3;
            end

            reg [ HDR_BOX_ROWS*PIX_W-1:0] h_s2;
            reg [ HDR_BOX_ROWS*PIX_W-1:0] g_s2;
            reg [ HDR_BOX_ROWS*PIX_W-1:0] h_s3;
            reg [ HDR_BOX_ROWS*PIX_W-1:0] h_s4;
            reg [ HDR_BOX_ROWS*LOW_W-1:0] low_s3;
            reg [HDR_BOX_ROWS*HIGH_W-1:0] high_s3;
            reg [  HDR_BOX_ROWS*LC_W-1:0] lc_s4;
            reg [ HDR_BOX_ROWS*PIX_W-1:0] hc_s5;
            reg [ HDR_BOX_ROWS*PIX_W-1:0] lcc_s5;

            for (row = 0; row < HDR_BOX_ROWS; row = row + 1) begin : g_row
                // BLACK LEVEL
                // Window rows 0 to 5 hold the box of an odd center row, 1 to 6 that of an even one.
                wire [PIX_W-1:0] hg_raw = odd_lane_s1[px] ? raw_hg_s1[(row*HDR_PPC+px)*PIX_W+:PIX_W] :
                    raw_hg_s1[((row+1)*HDR_PPC+px)*PIX_W+:PIX_W];
                wire [PIX_W-1:0] lg_raw = odd_lane_s1[px] ? raw_lg_s1[(row*HDR_PPC+px)*PIX_W+:PIX_W] :
                    raw_lg_s1[((row+1)*HDR_PPC+px)*PIX_W+:PIX_W];

                always @(posedge clk) begin
                    h_s2[row*PIX_W+:PIX_W] <= (hg_raw > black_hg) ? hg_raw - black_hg : {PIX_W{1'b0}};
                    g_s2[row*PIX_W+:PIX_W] <= (lg_raw > black_lg) ? lg_raw - black_lg : {PIX_W{1'b0}};
                end

                // GAIN PRODUCT
                // Each partial product reads its own registered half of R. The halves
                // are equal in every row and lane, and one joined flop per bit would
                // drive all products through about 1 ns of buffers, so keep stops
                // synthesis from joining them.
                (* keep *)
                reg [RATIO_SPLIT-1:0] ratio_low_s2;
                (* keep *)
                reg [HDR_R_W-RATIO_SPLIT-1:0] ratio_high_s2;

                always @(posedge clk) begin
                    ratio_low_s2  <= ratio[RATIO_SPLIT-1:0];
                    ratio_high_s2 <= ratio[HDR_R_W-1:RATIO_SPLIT];
                end

                wire [PIX_W-1:0] g_row_s2 = g_s2[row*PIX_W+:PIX_W];
                wire [HIGH_W-1:0] high_s3_row = high_s3[row*HIGH_W+:HIGH_W];
                // Only the rounded integer of l is kept.
                /* verilator lint_off UNUSEDSIGNAL */
                wire [PROD_W-1:0] lc_sum = {high_s3_row, {RATIO_SPLIT{1'b0}}} +
                    {{(PROD_W - LOW_W) {1'b0}}, low_s3[row*LOW_W+:LOW_W]} + LC_ROUND;
                /* verilator lint_on UNUSEDSIGNAL */

                always @(posedge clk) begin
                    low_s3[row*LOW_W+:LOW_W] <= g_row_s2 * ratio_low_s2;
                    high_s3[row*HIGH_W+:HIGH_W] <= g_row_s2 * ratio_high_s2;
                    h_s3[row*PIX_W+:PIX_W] <= h_s2[row*PIX_W+:PIX_W];
                    lc_s4[row*LC_W+:LC_W] <= lc_sum[PROD_W-1:HDR_LC_SHIFT];
                    h_s4[row*PIX_W+:PIX_W] <= h_s3[row*PIX_W+:PIX_W];
                end

                // CLIP
                wire [PIX_W-1:0] h_row_s4 = h_s4[row*PIX_W+:PIX_W];
                wire [ LC_W-1:0] lc_row_s4 = lc_s4[row*LC_W+:LC_W];
                wire [ LC_W-1:0] clip_wide_s4 = {{(LC_W - HDR_CLIP_W) {1'b0}}, clip_s4};

                always @(posedge clk) begin
                    hc_s5[row*PIX_W+:PIX_W]  <= (h_row_s4 > clip_s4) ? clip_s4 : h_row_s4;
                    lcc_s5[row*PIX_W+:PIX_W] <= (lc_row_s4 > clip_wide_s4) ? clip_s4 : lc_row_s4[PIX_W-1:0];
                end
            end

            // COLUMN SUMS
            reg [COLUMN_W-1:0] sum_hg;
            reg [COLUMN_W-1:0] sum_lg;
            reg [COLUMN_W-1:0] sum_hg_s6;
            reg [COLUMN_W-1:0] sum_lg_s6;
            integer box_row;

            always @(*) begin
                sum_hg = {COLUMN_W{1'b0}};
                sum_lg = {COLUMN_W{1'b0}};
                for (box_row = 0; box_row < HDR_BOX_ROWS; box_row = box_row + 1) begin
                    sum_hg = sum_hg + {3'b000, hc_s5[box_row*PIX_W+:PIX_W]};
                    sum_lg = sum_lg + {3'b000, lcc_s5[box_row*PIX_W+:PIX_W]};
                end
            end

            always @(posedge clk) begin
                sum_hg_s6 <= sum_hg;
                sum_lg_s6 <= sum_lg;
            end

            // HOLD SLOT
            // Each lane keeps its own copy of the slot control, so the slot enable
            // has one driver per lane.
            reg  valid_copy_s6;
            reg  eol_copy_s6;
            reg  hold_valid_copy;
            reg  hold_eol_copy;
            wire advance_copy = valid_copy_s6 || (hold_valid_copy && hold_eol_copy);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    valid_copy_s6   <= 1'b0;
                    eol_copy_s6     <= 1'b0;
                    hold_valid_copy <= 1'b0;
                    hold_eol_copy   <= 1'b0;
                end else begin
                    valid_copy_s6 <= valid_q[S_COLUMN-1];
                    eol_copy_s6   <= eol_q[S_COLUMN-1];
                    if (advance_copy) begin
                        hold_valid_copy <= valid_copy_s6;
                        hold_eol_copy   <= eol_copy_s6;
                    end
                end
            end

            reg [COLUMN_W-1:0] hold_hg_sum;
            reg [COLUMN_W-1:0] hold_lg_sum;
            reg [COLUMN_W-1:0] left_hg_sum;
            reg [COLUMN_W-1:0] left_lg_sum;
            reg [PIX_W-1:0] hold_hg_pixel;
            reg [PIX_W-1:0] hold_lg_pixel;

            always @(posedge clk) begin
                if (advance_copy) begin
                    hold_hg_sum   <= sum_hg_s6;
                    hold_lg_sum   <= sum_lg_s6;
                    left_hg_sum   <= hold_hg_sum;
                    left_lg_sum   <= hold_lg_sum;
                    hold_hg_pixel <= center_q[S_COLUMN][px*PIX_W+:PIX_W];
                    hold_lg_pixel <= center_q[S_COLUMN][HDR_RAW_BEAT_W+px*PIX_W+:PIX_W];
                end
            end

            assign column_hg_s6[px*COLUMN_W+:COLUMN_W] = sum_hg_s6;
            assign column_lg_s6[px*COLUMN_W+:COLUMN_W] = sum_lg_s6;
            assign hold_hg[px*COLUMN_W+:COLUMN_W] = hold_hg_sum;
            assign hold_lg[px*COLUMN_W+:COLUMN_W] = hold_lg_sum;
            assign left_hg[px*COLUMN_W+:COLUMN_W] = left_hg_sum;
            assign left_lg[px*COLUMN_W+:COLUMN_W] = left_lg_sum;
            assign hold_center[px*PIX_W+:PIX_W] = hold_hg_pixel;
            assign hold_center[HDR_RAW_BEAT_W+px*PIX_W+:PIX_W] = hold_lg_pixel;
        end
    endgenerate

    // HOLD CONTROL
    // A beat waits in the hold slot until the beat to its right has its column
    // sums, or leaves in the next clock when it ends its row. The beat before it
    // stays in the left slot for the left box columns.
    reg hold_valid;
    reg hold_sol;
    reg hold_eol;
    reg [META_W-1:0] hold_meta;
    wire advance = valid_q[S_COLUMN] || (hold_valid && hold_eol);
    wire launch = hold_valid && advance;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hold_valid <= 1'b0;
            hold_sol   <= 1'b0;
            hold_eol   <= 1'b0;
        end else if (advance) begin
            hold_valid <= valid_q[S_COLUMN];
            hold_sol   <= sol_q[S_COLUMN];
            hold_eol   <= eol_q[S_COLUMN];
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            hold_meta <= meta_q[S_COLUMN];
        end
    end

    // MIRRORED WINDOW
    // Beat-relative column c of the box window is source c + P of {right, hold, left},
    // or its mirror about the row's first or last pixel.
    // At P = 4 the outer pixels of the neighbouring beats lie outside every box.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [3*BEAT_SUM_W-1:0] source_hg = {column_hg_s6, hold_hg, left_hg};
    wire [3*BEAT_SUM_W-1:0] source_lg = {column_lg_s6, hold_lg, left_lg};
    /* verilator lint_on UNUSEDSIGNAL */
    wire [WIN_COLS*COLUMN_W-1:0] window_hg;
    wire [WIN_COLS*COLUMN_W-1:0] window_lg;

    genvar col;

    generate
        for (col = 0; col < WIN_COLS; col = col + 1) begin : g_window
            localparam integer OFFSET = col - EDGE;
            localparam integer PLAIN = OFFSET + HDR_PPC;
            localparam integer LEFT_MIRROR = HDR_PPC - OFFSET;
            localparam integer RIGHT_MIRROR = 3 * HDR_PPC - 2 - OFFSET;

            if (OFFSET < 0) begin : g_left
                assign window_hg[col*COLUMN_W+:COLUMN_W] = hold_sol ? source_hg[LEFT_MIRROR*COLUMN_W+:COLUMN_W] :
                    source_hg[PLAIN*COLUMN_W+:COLUMN_W];
                assign window_lg[col*COLUMN_W+:COLUMN_W] = hold_sol ? source_lg[LEFT_MIRROR*COLUMN_W+:COLUMN_W] :
                    source_lg[PLAIN*COLUMN_W+:COLUMN_W];
            end else if (OFFSET >= HDR_PPC) begin : g_right
                assign window_hg[col*COLUMN_W+:COLUMN_W] = hold_eol ? source_hg[RIGHT_MIRROR*COLUMN_W+:COLUMN_W] :
                    source_hg[PLAIN*COLUMN_W+:COLUMN_W];
                assign window_lg[col*COLUMN_W+:COLUMN_W] = hold_eol ? source_lg[RIGHT_MIRROR*COLUMN_W+:COLUMN_W] :
                    source_lg[PLAIN*COLUMN_W+:COLUMN_W];
            end else begin : g_inside
                assign window_hg[col*COLUMN_W+:COLUMN_W] = source_hg[PLAIN*COLUMN_W+:COLUMN_W];
                assign window_lg[col*COLUMN_W+:COLUMN_W] = source_lg[PLAIN*COLUMN_W+:COLUMN_W];
            end
        end
    endgenerate

    // WINDOW REGISTER
    reg window_valid_s8;
    reg [WIN_COLS*COLUMN_W-1:0] window_hg_s8;
    reg [WIN_COLS*COLUMN_W-1:0] window_lg_s8;
    reg [META_W-2:0] meta_s8;
    reg [2*HDR_RAW_BEAT_W-1:0] center_s8;
    reg [QUADS-1:0] quad_ctx_s8;
    reg [QUADS-1:0] quad_flagged_s8;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            window_valid_s8 <= 1'b0;
            box_valid <= 1'b0;
        end else begin
            window_valid_s8 <= launch;
            box_valid <= window_valid_s8;
        end
    end

    always @(posedge clk) begin
        window_hg_s8 <= window_hg;
        window_lg_s8 <= window_lg;
        meta_s8 <= hold_meta[META_W-2:0] & {{(META_W - 4) {1'b1}}, {3{launch}}};
        center_s8 <= hold_center;
        quad_ctx_s8 <= {QUADS{hold_meta[3]}};
        quad_flagged_s8 <= {QUADS{hold_meta[6]}};
    end

    // BOX SUMS
    genvar quad;

    generate
        for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
            reg [HDR_BOX_W-1:0] sum_hg;
            reg [HDR_BOX_W-1:0] sum_lg;
            integer box_col;

            always @(*) begin
                sum_hg = {HDR_BOX_W{1'b0}};
                sum_lg = {HDR_BOX_W{1'b0}};
                for (box_col = 0; box_col < HDR_BOX_COLS; box_col = box_col + 1) begin
                    sum_hg = sum_hg + {3'b000, window_hg_s8[(2*quad+box_col)*COLUMN_W+:COLUMN_W]};
                    sum_lg = sum_lg + {3'b000, window_lg_s8[(2*quad+box_col)*COLUMN_W+:COLUMN_W]};
                end
            end

            always @(posedge clk) begin
                box_sh[quad*HDR_BOX_W+:HDR_BOX_W] <= sum_hg;
                box_sl[quad*HDR_BOX_W+:HDR_BOX_W] <= sum_lg;
            end
        end
    endgenerate

    always @(posedge clk) begin
        box_quad_ctx <= quad_ctx_s8;
        box_quad_flagged <= quad_flagged_s8;
        {box_lg, box_hg} <= center_s8;
        {box_lg_flag, box_hg_flag, box_ctx} <= meta_s8[5:3];
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            box_sof <= 1'b0;
            box_eol <= 1'b0;
            box_eof <= 1'b0;
        end else begin
            {box_eof, box_eol, box_sof} <= meta_s8[2:0];
        end
    end

endmodule
