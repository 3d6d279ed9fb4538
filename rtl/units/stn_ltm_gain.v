// Quad gain of the local tone mapper: 2^g times the four pixels of each quad, rounded to RAW12.
module stn_ltm_gain #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    coll_valid,
    coll_g,
    coll_limited,
    coll_pix,
    coll_ctx,
    coll_sof,
    coll_eol,
    coll_eof,
    coll_flag,
    coll_odd,
    gain_valid,
    gain_data,
    gain_ctx,
    gain_sof,
    gain_eol,
    gain_eof,
    gain_flag,
    gain_stat_valid,
    gain_stat_ctx,
    gain_limited,
    gain_clamped
);

    `include "stn_ltm_defs.vh"

    localparam STAGES = LTM_GAIN_LAT;
    localparam G_BEAT_W = LTM_QPC * LTM_GAIN_W;
    localparam STEP_W = LTM_EXP2_ENTRY_W;
    localparam SLOPE_W = STEP_W + LTM_EXP2_FRAC_W;
    localparam SHIFTED_W = LTM_PROD_W - 7;  // p * M >> (s - 1), s at least 8
    localparam [SLOPE_W-1:0] SLOPE_ROUND = 1 << (LTM_EXP2_FRAC_W - 1);
    localparam [SHIFTED_W-1:0] SHIFTED_LIMIT = {{(SHIFTED_W - LTM_OUT_PIX_W - 1) {1'b0}}, LTM_OUT_MAX, 1'b1};
    localparam [LTM_SHIFT_W-1:0] SHIFT_BASE = LTM_M_FRAC - 1;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire coll_valid;
    input wire [G_BEAT_W-1:0] coll_g;
    input wire [LTM_QPC-1:0] coll_limited;
    input wire [LTM_IN_W-1:0] coll_pix;
    input wire coll_ctx;
    input wire coll_sof;
    input wire coll_eol;
    input wire coll_eof;
    input wire coll_flag;
    input wire coll_odd;
    output wire gain_valid;
    output reg [LTM_OUT_W-1:0] gain_data;
    output wire gain_ctx;
    output wire gain_sof;
    output wire gain_eol;
    output wire gain_eof;
    output wire gain_flag;
    output wire gain_stat_valid;
    output wire gain_stat_ctx;
    output reg [1:0] gain_limited;
    output reg [2:0] gain_clamped;

    // CONTROL DELAY
    reg [STAGES:1] valid_q;
    reg [STAGES:1] ctx_q;
    reg [STAGES:1] sof_q;
    reg [STAGES:1] eol_q;
    reg [STAGES:1] eof_q;
    reg [STAGES:1] flag_q;
    reg            odd_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {STAGES{1'b0}};
            ctx_q   <= {STAGES{1'b0}};
            sof_q   <= {STAGES{1'b0}};
            eol_q   <= {STAGES{1'b0}};
            eof_q   <= {STAGES{1'b0}};
            flag_q  <= {STAGES{1'b0}};
            odd_s1  <= 1'b0;
        end else begin
            valid_q <= {valid_q[STAGES-1:1], coll_valid};
            ctx_q   <= {ctx_q[STAGES-1:1], coll_valid && coll_ctx};
            sof_q   <= {sof_q[STAGES-1:1], coll_valid && coll_sof};
            eol_q   <= {eol_q[STAGES-1:1], coll_valid && coll_eol};
            eof_q   <= {eof_q[STAGES-1:1], coll_valid && coll_eof};
            flag_q  <= {flag_q[STAGES-1:1], coll_valid && coll_flag};
            odd_s1  <= coll_valid && coll_odd;
        end
    end

    assign gain_valid      = valid_q[STAGES];
    assign gain_ctx        = ctx_q[STAGES];
    assign gain_sof        = sof_q[STAGES];
    assign gain_eol        = eol_q[STAGES];
    assign gain_eof        = eof_q[STAGES];
    assign gain_flag       = flag_q[STAGES];
    assign gain_stat_valid = valid_q[STAGES];
    assign gain_stat_ctx   = ctx_q[STAGES];

    // GAIN ROW BUFFER
    // The even row writes g at its beat address and the odd row reads it back, so the RAM
    // sees one access per clock.
    reg  [LTM_BEAT_AW-1:0] beat;
    wire [   G_BEAT_W-1:0] row_g;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beat <= {LTM_BEAT_AW{1'b0}};
        end else if (coll_valid) begin
            beat <= coll_eol ? {LTM_BEAT_AW{1'b0}} : beat + 1'b1;
        end
    end

    stn_ram_sp #(
        .DATA_W(G_BEAT_W),
        .DEPTH (LTM_ROW_BEATS)
    ) u_row_g (
        .clk  (clk),
        .en   (coll_valid),
        .we   (!coll_odd),
        .addr (beat),
        .wdata(coll_g),
        .rdata(row_g)
    );

    // LIMITED QUADS
    reg [1:0] limited_count;
    reg [1:0] limited_q[2:STAGES-1];

    integer quad;
    integer lane;
    integer stage;

    always @* begin
        limited_count = 2'd0;
        for (quad = 0; quad < LTM_QPC; quad = quad + 1) begin
            limited_count = limited_count + {1'b0, coll_limited[quad] && !coll_odd};
        end
    end

    reg [1:0] limited_s1;

    always @(posedge clk) begin
        limited_s1   <= limited_count;
        limited_q[2] <= limited_s1;
        for (stage = 3; stage < STAGES; stage = stage + 1) begin
            limited_q[stage] <= limited_q[stage-1];
        end
    end

    // PIXEL DELAY
    reg [LTM_IN_W-1:0] pix_q[1:STAGES-3];

    always @(posedge clk) begin
        pix_q[1] <= coll_pix;
        for (stage = 2; stage <= STAGES - 3; stage = stage + 1) begin
            pix_q[stage] <= pix_q[stage-1];
        end
    end

    // GAIN SELECT
    reg [G_BEAT_W-1:0] even_g_s1;
    reg [G_BEAT_W-1:0] g_s2;

    always @(posedge clk) begin
        even_g_s1 <= coll_g;
        g_s2      <= odd_s1 ? row_g : even_g_s1;
    end

    // QUAD GAIN
    // M = EXP2[i] + ((EXP2[i+1] - EXP2[i]) v + 32) >> 6 and s = 15 - n, one copy per pixel.
    // The two pixels of a quad hold equal copies of M, so keep stops synthesis from joining
    // them into one flop per bit that drives both products.
    (* keep *)
    reg [    LTM_M_W-1:0] m_s5    [0:LTM_PPC-1];
    reg [LTM_SHIFT_W-1:0] shift_s5[0:LTM_PPC-1];

    genvar q;
    generate
        for (q = 0; q < LTM_QPC; q = q + 1) begin : g_quad
            wire [   LTM_GAIN_W-1:0] g = g_s2[q*LTM_GAIN_W+:LTM_GAIN_W];
            wire [LTM_EXP2_SEG_W-1:0] seg = g[LTM_EXP2_FRAC_W+:LTM_EXP2_SEG_W];
            wire [LTM_EXP2_ENTRY_W-1:0] exp_lo;
            wire [LTM_EXP2_ENTRY_W-1:0] exp_hi;

            stn_ltm_exp2_rom u_exp_lo (
                .addr({1'b0, seg}),
                .data(exp_lo)
            );

            stn_ltm_exp2_rom u_exp_hi (
                .addr({1'b0, seg} + 7'd1),
                .data(exp_hi)
            );

            reg [LTM_EXP2_ENTRY_W-1:0] base_s3;
            reg [STEP_W-1:0] step_s3;
            reg [LTM_EXP2_FRAC_W-1:0] frac_s3;
            reg [LTM_SHIFT_W-1:0] shift_s3;
            reg [LTM_EXP2_ENTRY_W-1:0] base_s4;
            reg [SLOPE_W-1:0] slope_s4;
            reg [LTM_SHIFT_W-1:0] shift_s4;

            // EXP2[0] <= base < 65536 and the slope term stays below 2^16 - base.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [SLOPE_W-1:0] slope_round = slope_s4 + SLOPE_ROUND;
            wire [LTM_EXP2_ENTRY_W-1:0] m_sum = base_s4 + slope_round[LTM_EXP2_FRAC_W+:LTM_EXP2_ENTRY_W];
            /* verilator lint_on UNUSEDSIGNAL */

            always @(posedge clk) begin
                base_s3 <= exp_lo;
                step_s3 <= exp_hi - exp_lo;
                frac_s3 <= g[LTM_EXP2_FRAC_W-1:0];
                // s - 1 = 14 - n, with n the signed top four bits of g
                shift_s3 <= SHIFT_BASE - {{(LTM_SHIFT_W - 4) {g[LTM_GAIN_W-1]}}, g[LTM_GAIN_W-1:LTM_LOG_FRAC]};
                base_s4 <= base_s3;
                slope_s4 <= step_s3 * frac_s3;
                shift_s4 <= shift_s3;
                m_s5[2*q] <= m_sum[LTM_M_W-1:0];
                m_s5[2*q+1] <= m_sum[LTM_M_W-1:0];
                shift_s5[2*q] <= shift_s4;
                shift_s5[2*q+1] <= shift_s4;
            end
        end
    endgenerate

    // PIXEL PRODUCT, SHIFT AND CLAMP
    // (p M + 2^(s-1)) >> s is taken as ((p M >> (s - 1)) + 1) >> 1, so the round is a single
    // increment after the shift.
    reg [LTM_PPC-1:0] clamped_s8;

    genvar pixel;
    generate
        for (pixel = 0; pixel < LTM_PPC; pixel = pixel + 1) begin : g_pixel
            reg  [ LTM_PROD_W-1:0] prod_s6;
            reg  [LTM_SHIFT_W-1:0] shift_s6;
            reg  [  SHIFTED_W-1:0] shifted_s7;
            // The shift is at least 7, so the top bits of the shifted product are zero.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [ LTM_PROD_W-1:0] shifted = prod_s6 >> shift_s6;
            /* verilator lint_on UNUSEDSIGNAL */
            // Bit 0 of the increment is dropped by the final halving.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [LTM_OUT_PIX_W:0] rounded = shifted_s7[LTM_OUT_PIX_W:0] + 1'b1;
            /* verilator lint_on UNUSEDSIGNAL */

            always @(posedge clk) begin
                prod_s6 <= pix_q[STAGES-3][pixel*LTM_IN_PIX_W+:LTM_IN_PIX_W] * m_s5[pixel];
                shift_s6 <= shift_s5[pixel];
                shifted_s7 <= shifted[SHIFTED_W-1:0];
                if (shifted_s7 >= SHIFTED_LIMIT) begin
                    gain_data[pixel*LTM_OUT_PIX_W+:LTM_OUT_PIX_W] <= LTM_OUT_MAX;
                    clamped_s8[pixel] <= 1'b1;
                end else begin
                    gain_data[pixel*LTM_OUT_PIX_W+:LTM_OUT_PIX_W] <= rounded[LTM_OUT_PIX_W:1];
                    clamped_s8[pixel] <= 1'b0;
                end
            end
        end
    endgenerate

    // STATISTICS
    always @* begin
        gain_clamped = 3'd0;
        for (lane = 0; lane < LTM_PPC; lane = lane + 1) begin
            gain_clamped = gain_clamped + {2'b00, clamped_s8[lane]};
        end
    end

    always @(posedge clk) begin
        gain_limited <= limited_q[STAGES-1];
    end

endmodule
