// Log luma G0 of each 2x2 quad, on the input side row by row or on the output side with both rows.
module stn_ltm_luma #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter PAIRED           = 0
) (
    clk,
    rst_n,
    regs_cfg,
    luma_in_valid,
    luma_in_top,
    luma_in_bottom,
    luma_in_pad,
    luma_in_ctx,
    luma_in_sof,
    luma_in_eol,
    luma_in_eof,
    luma_in_odd,
    luma_in_flag,
    luma_in_pix,
    luma_valid,
    luma_g0,
    luma_ctx,
    luma_sof,
    luma_sol,
    luma_eol,
    luma_eof,
    luma_odd,
    luma_flag,
    luma_pix
);

    `include "stn_ltm_defs.vh"

    localparam QUADS = LTM_QPC;
    localparam SUM_W = LTM_LUMA_PART_W + 1;  // top pair plus bottom pair
    localparam EXP_W = 4;  // e - 8
    localparam PART_WORD_W = QUADS * LTM_LUMA_PART_W + 1;  // {pad, partial sums}

    // STAGES (clocks after luma_in_valid)
    localparam S_PAIR = 3;
    localparam S_SUM = 5;
    localparam S_ROM = 6;
    localparam S_INTERP = 7;
    localparam S_OUT = LTM_LUMA_LAT;

    localparam STEP_PROD_W = LTM_LOG2_ENTRY_W + LTM_LOG2_FRAC_W;
    localparam INTERP_W = STEP_PROD_W - LTM_LOG2_FRAC_W;

    localparam [STEP_PROD_W-1:0] LOG_ROUND = 1 << (LTM_LOG2_FRAC_W - 1);
    localparam [LTM_Y_W-1:0] Y_FLOOR = 1 << LTM_Y_FLOOR_MSB;
    localparam EXP_TOP_BIT = LTM_Y_W - 1 - LTM_Y_FLOOR_MSB;
    localparam [EXP_W-1:0] EXP_TOP = EXP_TOP_BIT[EXP_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    input wire luma_in_valid;
    input wire [LTM_IN_W-1:0] luma_in_top;
    // Only the output side reads the bottom row and passes the pixels on.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [LTM_IN_W-1:0] luma_in_bottom;
    input wire luma_in_pad;
    input wire luma_in_ctx;
    input wire luma_in_sof;
    input wire luma_in_eol;
    input wire luma_in_eof;
    input wire luma_in_odd;
    input wire luma_in_flag;
    input wire [LTM_IN_W-1:0] luma_in_pix;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire luma_valid;
    output wire [LTM_G0_BEAT_W-1:0] luma_g0;
    output wire luma_ctx;
    output wire luma_sof;
    output wire luma_sol;
    output wire luma_eol;
    output wire luma_eof;
    output wire luma_odd;
    output wire luma_flag;
    output wire [LTM_IN_W-1:0] luma_pix;

    // CONTEXT FIELDS
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LTM_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:LTM_CFG_W];
    wire [LTM_CFG_W-1:0] cfg_ctx1 = regs_cfg[LTM_CFG_W+:LTM_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [4*LTM_LUMA_WT_W-1:0] weights_ctx0 = cfg_ctx0[LTM_CFG_W00_LSB+:4*LTM_LUMA_WT_W];
    wire [4*LTM_LUMA_WT_W-1:0] weights_ctx1 = cfg_ctx1[LTM_CFG_W00_LSB+:4*LTM_LUMA_WT_W];

    // ROW STATE
    // The input side sees rows 2i and 2i + 1 in turn and makes G0 on the odd one. The output
    // side sees every center row and makes G0 on the even ones.
    reg [LTM_BEAT_AW-1:0] beat_q;
    reg row_odd_q;
    reg first_q;  // inside the frame's first quad row
    reg bank_q;  // G0 row buffer written by this quad row

    wire in_odd = (PAIRED != 0) ? luma_in_odd : (!luma_in_sof && row_odd_q);
    wire in_g0_row = (PAIRED != 0) ? !in_odd : in_odd;
    wire in_first = luma_in_sof || first_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beat_q    <= {LTM_BEAT_AW{1'b0}};
            row_odd_q <= 1'b0;
            first_q   <= 1'b0;
            bank_q    <= 1'b0;
        end else if (luma_in_valid) begin
            if (luma_in_eol) begin
                beat_q    <= {LTM_BEAT_AW{1'b0}};
                row_odd_q <= !in_odd;
                first_q   <= in_first && !in_g0_row;
                bank_q    <= bank_q ^ in_g0_row;
            end else begin
                beat_q    <= beat_q + 1'b1;
                row_odd_q <= in_odd;
                first_q   <= in_first;
            end
        end
    end

    // VALID AND SIDEBAND
    reg [S_OUT:1] valid_q;
    reg [S_OUT:1] g0_row_q;
    reg [S_OUT:1] odd_q;
    reg [S_OUT:1] ctx_q;
    reg [S_OUT:1] sof_q;
    reg [S_OUT:1] sol_q;
    reg [S_OUT:1] eol_q;
    reg [S_OUT:1] eof_q;
    reg [S_OUT:1] flag_q;
    reg [S_OUT:1] first_row_q;
    reg [S_OUT:1] bank_row_q;
    reg [LTM_BEAT_AW-1:0] beat_s[1:S_OUT];
    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {S_OUT{1'b0}};
        end else begin
            valid_q <= {valid_q[S_OUT-1:1], luma_in_valid};
        end
    end

    always @(posedge clk) begin
        g0_row_q    <= {g0_row_q[S_OUT-1:1], in_g0_row};
        odd_q       <= {odd_q[S_OUT-1:1], in_odd};
        ctx_q       <= {ctx_q[S_OUT-1:1], luma_in_ctx};
        sof_q       <= {sof_q[S_OUT-1:1], luma_in_sof};
        sol_q       <= {sol_q[S_OUT-1:1], beat_q == {LTM_BEAT_AW{1'b0}}};
        eol_q       <= {eol_q[S_OUT-1:1], luma_in_eol};
        eof_q       <= {eof_q[S_OUT-1:1], luma_in_eof};
        flag_q      <= {flag_q[S_OUT-1:1], luma_in_flag};
        first_row_q <= {first_row_q[S_OUT-1:1], in_first};
        bank_row_q  <= {bank_row_q[S_OUT-1:1], bank_q};
        beat_s[1]   <= beat_q;
        for (stage = 2; stage <= S_OUT; stage = stage + 1) begin
            beat_s[stage] <= beat_s[stage-1];
        end
    end

    // The G0 stream of the input side starts on row 1, so its start of frame is the first
    // beat of quad row 0.
    wire out_g0_row = g0_row_q[S_OUT];

    assign luma_valid = valid_q[S_OUT] && ((PAIRED != 0) || out_g0_row);
    assign luma_ctx   = ctx_q[S_OUT];
    assign luma_sof   = (PAIRED != 0) ? sof_q[S_OUT] : (first_row_q[S_OUT] && sol_q[S_OUT] && out_g0_row);
    assign luma_sol   = sol_q[S_OUT];
    assign luma_eol   = eol_q[S_OUT];
    assign luma_eof   = eof_q[S_OUT];
    assign luma_odd   = odd_q[S_OUT];
    assign luma_flag  = flag_q[S_OUT];

    // PIXEL PASS-THROUGH
    generate
        if (PAIRED != 0) begin : g_pix
            reg [LTM_IN_W-1:0] pix_s[1:S_OUT];

            always @(posedge clk) begin
                pix_s[1] <= luma_in_pix;
                for (stage = 2; stage <= S_OUT; stage = stage + 1) begin
                    pix_s[stage] <= pix_s[stage-1];
                end
            end

            assign luma_pix = pix_s[S_OUT];
        end else begin : g_no_pix
            assign luma_pix = {LTM_IN_W{1'b0}};
        end
    endgenerate

    // PARTIAL SUM ROW BUFFER
    // Row 2i writes W00 p00 + W01 p01 of each quad and the beat's pad bit, and row 2i + 1
    // reads them back. Both sides use the same stage, so the last writes of a row and the first reads
    // of the next never meet in one clock.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [QUADS*LTM_LUMA_PART_W-1:0] pair_s3_all;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PART_WORD_W-1:0] part_rdata;
    reg [S_SUM-1:1] pad_q;

    always @(posedge clk) begin
        pad_q <= {pad_q[S_SUM-2:1], luma_in_pad};
    end

    generate
        if (PAIRED == 0) begin : g_part
            stn_ram_sp #(
                .DATA_W(PART_WORD_W),
                .DEPTH (LTM_ROW_BEATS)
            ) u_part_ram (
                .clk  (clk),
                .en   (valid_q[S_PAIR]),
                .we   (!odd_q[S_PAIR]),
                .addr (beat_s[S_PAIR]),
                .wdata({pad_q[S_PAIR], pair_s3_all}),
                .rdata(part_rdata)
            );
        end else begin : g_no_part
            assign part_rdata = {PART_WORD_W{1'b0}};
        end
    endgenerate

    // G0 ROW BUFFERS
    // Quad rows write the two buffers in turn and read the other one for the quad above.
    // Rows of the other kind lie between two quad rows, so a quad row's last writes are
    // done before the next one reads.
    wire [LTM_G0_BEAT_W-1:0] g0_s8;
    wire [LTM_G0_BEAT_W-1:0] above_rdata[0:1];
    wire [LTM_G0_BEAT_W-1:0] above_s7 = bank_row_q[S_INTERP] ? above_rdata[0] : above_rdata[1];
    wire above_rd = valid_q[S_ROM] && g0_row_q[S_ROM] && !first_row_q[S_ROM];
    wire g0_wr = valid_q[S_OUT] && out_g0_row;

    genvar bank;

    generate
        for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
            wire wr = g0_wr && (bank_row_q[S_OUT] == bank);
            wire rd = above_rd && (bank_row_q[S_ROM] != bank);

            stn_ram_sp #(
                .DATA_W(LTM_G0_BEAT_W),
                .DEPTH (LTM_ROW_BEATS)
            ) u_g0_ram (
                .clk  (clk),
                .en   (wr || rd),
                .we   (wr),
                .addr (wr ? beat_s[S_OUT] : beat_s[S_ROM]),
                .wdata(g0_s8),
                .rdata(above_rdata[bank])
            );
        end
    endgenerate

    // PER-QUAD LOG LUMA
    genvar quad;

    generate
        for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
            // INPUT STAGE
            // Each quad keeps its own copy of the beat's context and row bits. The copies are
            // equal, so keep stops synthesis from joining the context flops into one that
            // selects the weights of every quad's products.
            reg [LTM_IN_PIX_W-1:0] top_left_s1;
            reg [LTM_IN_PIX_W-1:0] top_right_s1;
            (* keep *)
            reg ctx_s1;

            always @(posedge clk) begin
                top_left_s1  <= luma_in_top[2*quad*LTM_IN_PIX_W+:LTM_IN_PIX_W];
                top_right_s1 <= luma_in_top[(2*quad+1)*LTM_IN_PIX_W+:LTM_IN_PIX_W];
                ctx_s1       <= luma_in_ctx;
            end

            wire [4*LTM_LUMA_WT_W-1:0] weights = ctx_s1 ? weights_ctx1 : weights_ctx0;
            wire [  LTM_LUMA_WT_W-1:0] w00 = weights[0+:LTM_LUMA_WT_W];
            wire [  LTM_LUMA_WT_W-1:0] w01 = weights[LTM_LUMA_WT_W+:LTM_LUMA_WT_W];
            wire [  LTM_LUMA_WT_W-1:0] w10 = weights[2*LTM_LUMA_WT_W+:LTM_LUMA_WT_W];
            wire [  LTM_LUMA_WT_W-1:0] w11 = weights[3*LTM_LUMA_WT_W+:LTM_LUMA_WT_W];
            wire [LTM_LUMA_PART_W-1:0] top_part_s4;
            reg  [LTM_LUMA_PART_W-1:0] pair_s3;
            reg  [LTM_LUMA_PART_W-1:0] pair_s4;

            // PRODUCTS AND PAIRS
            if (PAIRED != 0) begin : g_both_rows
                reg [LTM_IN_PIX_W-1:0] bottom_left_s1;
                reg [LTM_IN_PIX_W-1:0] bottom_right_s1;
                reg [LTM_LUMA_PROD_W-1:0] prod00_s2;
                reg [LTM_LUMA_PROD_W-1:0] prod01_s2;
                reg [LTM_LUMA_PROD_W-1:0] prod10_s2;
                reg [LTM_LUMA_PROD_W-1:0] prod11_s2;
                reg [LTM_LUMA_PART_W-1:0] top_pair_s3;
                reg [LTM_LUMA_PART_W-1:0] top_pair_s4;

                always @(posedge clk) begin
                    bottom_left_s1  <= luma_in_bottom[2*quad*LTM_IN_PIX_W+:LTM_IN_PIX_W];
                    bottom_right_s1 <= luma_in_bottom[(2*quad+1)*LTM_IN_PIX_W+:LTM_IN_PIX_W];
                    prod00_s2       <= w00 * top_left_s1;
                    prod01_s2       <= w01 * top_right_s1;
                    prod10_s2       <= w10 * bottom_left_s1;
                    prod11_s2       <= w11 * bottom_right_s1;
                    top_pair_s3     <= {1'b0, prod00_s2} + {1'b0, prod01_s2};
                    pair_s3         <= {1'b0, prod10_s2} + {1'b0, prod11_s2};
                    top_pair_s4     <= top_pair_s3;
                end

                assign top_part_s4 = top_pair_s4;
            end else begin : g_one_row
                // The current row arrives on luma_in_top and takes the bottom weights on odd
                // rows. The top pair of an odd row comes back from the partial-sum buffer.
                reg odd_s1;

                always @(posedge clk) begin
                    odd_s1 <= in_odd;
                end

                wire [  LTM_LUMA_WT_W-1:0] left_weight = odd_s1 ? w10 : w00;
                wire [  LTM_LUMA_WT_W-1:0] right_weight = odd_s1 ? w11 : w01;
                reg  [LTM_LUMA_PROD_W-1:0] left_s2;
                reg  [LTM_LUMA_PROD_W-1:0] right_s2;

                always @(posedge clk) begin
                    left_s2  <= left_weight * top_left_s1;
                    right_s2 <= right_weight * top_right_s1;
                    pair_s3  <= {1'b0, left_s2} + {1'b0, right_s2};
                end

                assign top_part_s4 = part_rdata[quad*LTM_LUMA_PART_W+:LTM_LUMA_PART_W];
            end

            always @(posedge clk) begin
                pair_s4 <= pair_s3;
            end

            assign pair_s3_all[quad*LTM_LUMA_PART_W+:LTM_LUMA_PART_W] = pair_s3;

            // QUAD LUMA
            reg [SUM_W-1:0] y_sum_s5;
            reg [S_OUT-1:S_SUM] pad_lane_q;
            reg [S_OUT-1:S_SUM] keep_lane_q;  // the frame's first quad row keeps its own G0
            wire pad_s4 = (PAIRED != 0) ? pad_q[S_SUM-1] : (pad_q[S_SUM-1] || part_rdata[PART_WORD_W-1]);

            always @(posedge clk) begin
                y_sum_s5    <= {1'b0, top_part_s4} + {1'b0, pair_s4};
                pad_lane_q  <= {pad_lane_q[S_OUT-2:S_SUM], pad_s4};
                keep_lane_q <= {keep_lane_q[S_OUT-2:S_SUM], first_row_q[S_SUM-1]};
            end

            // NORMALIZE
            // Y is saturated at 2^24 - 1 and floored at 256, then shifted so that its leading
            // one sits at bit 23.
            reg [LTM_Y_W-1:0] y_clip;
            reg [EXP_W-1:0] lead;
            integer bit_index;

            always @(*) begin
                if (|y_sum_s5[SUM_W-1:LTM_Y_W]) begin
                    y_clip = LTM_Y_MAX;
                end else if (y_sum_s5[LTM_Y_W-1:LTM_Y_FLOOR_MSB] == {(LTM_Y_W - LTM_Y_FLOOR_MSB) {1'b0}}) begin
                    y_clip = Y_FLOOR;
                end else begin
                    y_clip = y_sum_s5[LTM_Y_W-1:0];
                end
                lead = {EXP_W{1'b0}};
                for (bit_index = 0; bit_index < LTM_Y_W - LTM_Y_FLOOR_MSB; bit_index = bit_index + 1) begin
                    if (y_clip[LTM_Y_FLOOR_MSB+bit_index]) begin
                        lead = bit_index[EXP_W-1:0];
                    end
                end
            end

            // The leading one and the mantissa bits below bit 6 are dropped.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [LTM_Y_W-1:0] y_norm = y_clip << (EXP_TOP - lead);
            /* verilator lint_on UNUSEDSIGNAL */
            wire [LTM_LOG2_SEG_W-1:0] seg = y_norm[LTM_Y_W-2-:LTM_LOG2_SEG_W];
            wire [LTM_LOG2_SEG_W:0] seg_next = {1'b0, seg} + 1'b1;

            // TABLE
            wire [LTM_LOG2_ENTRY_W-1:0] log_base;
            wire [LTM_LOG2_ENTRY_W-1:0] log_next;

            stn_ltm_log2_rom u_base_rom (
                .addr({1'b0, seg}),
                .data(log_base)
            );

            stn_ltm_log2_rom u_next_rom (
                .addr(seg_next),
                .data(log_next)
            );

            reg [EXP_W-1:0] exp_s6;
            reg [LTM_LOG2_FRAC_W-1:0] frac_s6;
            reg [LTM_LOG2_ENTRY_W-1:0] base_s6;
            reg [LTM_LOG2_ENTRY_W-1:0] next_s6;

            always @(posedge clk) begin
                exp_s6  <= lead;
                frac_s6 <= y_norm[LTM_Y_W-2-LTM_LOG2_SEG_W-:LTM_LOG2_FRAC_W];
                base_s6 <= log_base;
                next_s6 <= log_next;
            end

            // INTERPOLATION
            // The table rises, so the step is positive. Entries below 64 stay under 4096, so
            // the octave and the entry concatenate.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [LTM_LOG2_ENTRY_W-1:0] step = next_s6 - base_s6;
            wire [STEP_PROD_W-1:0] step_prod = step * frac_s6 + LOG_ROUND;
            /* verilator lint_on UNUSEDSIGNAL */
            reg [LTM_G_W-1:0] head_s7;
            reg [INTERP_W-1:0] interp_s7;

            always @(posedge clk) begin
                head_s7   <= {exp_s6, base_s6[LTM_LOG_FRAC-1:0]};
                interp_s7 <= step_prod[STEP_PROD_W-1:LTM_LOG2_FRAC_W];
            end

            // CLAMP AND PADDED QUADS
            wire [  LTM_G_W:0] g0_sum = {1'b0, head_s7} + {{(LTM_G_W + 1 - INTERP_W) {1'b0}}, interp_s7};
            wire [LTM_G_W-1:0] g0_own = g0_sum[LTM_G_W] ? LTM_G_MAX : g0_sum[LTM_G_W-1:0];
            wire [LTM_G_W-1:0] g0_above = above_s7[quad*LTM_G_W+:LTM_G_W];
            reg  [LTM_G_W-1:0] g0_q;

            always @(posedge clk) begin
                if (pad_lane_q[S_INTERP] && !keep_lane_q[S_INTERP]) begin
                    g0_q <= g0_above;
                end else begin
                    g0_q <= g0_own;
                end
            end

            assign g0_s8[quad*LTM_G_W+:LTM_G_W] = g0_q;
        end
    endgenerate

    assign luma_g0 = g0_s8;

endmodule
