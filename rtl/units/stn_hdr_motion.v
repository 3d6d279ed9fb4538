// Motion weight of each 2x2 quad from the box sums of the HG and LG proxies and the noise table.
module stn_hdr_motion #(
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
    motion_valid,
    motion_hg,
    motion_lg,
    motion_wm,
    motion_ctx,
    motion_sof,
    motion_eol,
    motion_eof,
    motion_hg_flag,
    motion_lg_flag
);

    `include "stn_hdr_defs.vh"

    // WIDTHS
    localparam QUADS = HDR_PPC / 2;
    localparam NIDX_W = 12;
    localparam NIDX_PROD_W = HDR_BOX_W + 3;  // 7 SL
    localparam SHIFT = 8;  // table interpolation
    localparam META_W = 3;  // {lg flag, hg flag, ctx}
    localparam PASS_W = 2 * HDR_RAW_BEAT_W + META_W;

    localparam [HDR_SIGMA_W-1:0] SIGMA_FLOOR = HDR_SIGMA_MIN;
    localparam [HDR_MOTION_WW-1:0] KNOT_ZERO = {HDR_MOTION_WW{1'b0}};

    // STAGES (clocks after ring_valid)
    localparam S_BOX = 9;
    localparam S_INDEX = 10;
    localparam S_RECIP = 16;
    localparam S_RATIO = 18;
    localparam S_TABLE = 20;
    localparam S_OUT = HDR_MOTION_LAT;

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
    output wire motion_valid;
    output wire [HDR_RAW_BEAT_W-1:0] motion_hg;
    output wire [HDR_RAW_BEAT_W-1:0] motion_lg;
    output wire [HDR_WM_BEAT_W-1:0] motion_wm;
    output wire motion_ctx;
    output wire motion_sof;
    output wire motion_eol;
    output wire motion_eof;
    output wire motion_hg_flag;
    output wire motion_lg_flag;

    // BOX SUMS
    wire box_valid;
    wire [QUADS*HDR_BOX_W-1:0] box_sh;
    wire [QUADS*HDR_BOX_W-1:0] box_sl;
    wire [QUADS-1:0] box_quad_ctx;
    wire [QUADS-1:0] box_quad_flagged;
    wire [HDR_RAW_BEAT_W-1:0] box_hg;
    wire [HDR_RAW_BEAT_W-1:0] box_lg;
    wire box_ctx;
    wire box_sof;
    wire box_eol;
    wire box_eof;
    wire box_hg_flag;
    wire box_lg_flag;

    stn_hdr_motion_box #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_box (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs_cfg        (regs_cfg),
        .ring_valid      (ring_valid),
        .ring_hg_data    (ring_hg_data),
        .ring_lg_data    (ring_lg_data),
        .ring_hg_flags   (ring_hg_flags),
        .ring_lg_flags   (ring_lg_flags),
        .ring_ctx        (ring_ctx),
        .ring_sof        (ring_sof),
        .ring_sol        (ring_sol),
        .ring_eol        (ring_eol),
        .ring_eof        (ring_eof),
        .ring_odd        (ring_odd),
        .box_valid       (box_valid),
        .box_sh          (box_sh),
        .box_sl          (box_sl),
        .box_quad_ctx    (box_quad_ctx),
        .box_quad_flagged(box_quad_flagged),
        .box_hg          (box_hg),
        .box_lg          (box_lg),
        .box_ctx         (box_ctx),
        .box_sof         (box_sof),
        .box_eol         (box_eol),
        .box_eof         (box_eof),
        .box_hg_flag     (box_hg_flag),
        .box_lg_flag     (box_lg_flag)
    );

    // VALID AND SIDEBAND
    reg [S_OUT:S_BOX+1] valid_q;
    reg [S_OUT:S_BOX+1] sof_q;
    reg [S_OUT:S_BOX+1] eol_q;
    reg [S_OUT:S_BOX+1] eof_q;
    reg [PASS_W-1:0] pass_q[S_BOX+1:S_OUT];
    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {(S_OUT - S_BOX) {1'b0}};
            sof_q   <= {(S_OUT - S_BOX) {1'b0}};
            eol_q   <= {(S_OUT - S_BOX) {1'b0}};
            eof_q   <= {(S_OUT - S_BOX) {1'b0}};
        end else begin
            valid_q <= {valid_q[S_OUT-1:S_BOX+1], box_valid};
            sof_q   <= {sof_q[S_OUT-1:S_BOX+1], box_sof};
            eol_q   <= {eol_q[S_OUT-1:S_BOX+1], box_eol};
            eof_q   <= {eof_q[S_OUT-1:S_BOX+1], box_eof};
        end
    end

    always @(posedge clk) begin
        pass_q[S_BOX+1] <= {box_lg_flag, box_hg_flag, box_ctx, box_lg, box_hg};
        for (stage = S_BOX + 2; stage <= S_OUT; stage = stage + 1) begin
            pass_q[stage] <= pass_q[stage-1];
        end
    end

    assign motion_valid = valid_q[S_OUT];
    assign motion_sof = sof_q[S_OUT];
    assign motion_eol = eol_q[S_OUT];
    assign motion_eof = eof_q[S_OUT];
    assign {motion_lg_flag, motion_hg_flag, motion_ctx, motion_lg, motion_hg} = pass_q[S_OUT];

    // PER-QUAD WEIGHT
    // Each quad keeps its own copy of the context bit and picks the tables with
    // it in the clock that reads them.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HDR_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:HDR_CFG_W];
    wire [HDR_CFG_W-1:0] cfg_ctx1 = regs_cfg[HDR_CFG_W+:HDR_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */

    genvar quad;

    generate
        for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
            reg [S_TABLE:S_BOX+1] ctx_q;
            reg [S_TABLE:S_BOX+1] flagged_q;

            always @(posedge clk) begin
                ctx_q     <= {ctx_q[S_TABLE-1:S_BOX+1], box_quad_ctx[quad]};
                flagged_q <= {flagged_q[S_TABLE-1:S_BOX+1], box_quad_flagged[quad]};
            end

            // DIFFERENCE AND NOISE INDEX
            wire [HDR_BOX_W-1:0] sh_s9 = box_sh[quad*HDR_BOX_W+:HDR_BOX_W];
            wire [HDR_BOX_W-1:0] sl_s9 = box_sl[quad*HDR_BOX_W+:HDR_BOX_W];
            // 7 SL is below 2^20, so its top bit stays clear.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [NIDX_PROD_W-1:0] sl_times7 = {sl_s9, 3'b000} - {3'b000, sl_s9};
            /* verilator lint_on UNUSEDSIGNAL */
            reg [HDR_BOX_W-1:0] d_q[S_INDEX:S_RECIP];
            reg [NIDX_W-1:0] nidx_s10;
            integer step;

            always @(posedge clk) begin
                d_q[S_INDEX] <= (sh_s9 > sl_s9) ? sh_s9 - sl_s9 : sl_s9 - sh_s9;
                nidx_s10 <= sl_times7[HDR_NIDX_SHIFT+:NIDX_W];
                for (step = S_INDEX + 1; step <= S_RECIP; step = step + 1) begin
                    d_q[step] <= d_q[step-1];
                end
            end

            // SIGMA
            wire [HDR_NOISE_N*HDR_NOISE_WW-1:0] noise_s10 = ctx_q[S_INDEX] ?
                cfg_ctx1[HDR_CFG_NOISE_LSB+:HDR_NOISE_N*HDR_NOISE_WW] :
                cfg_ctx0[HDR_CFG_NOISE_LSB+:HDR_NOISE_N*HDR_NOISE_WW];
            wire [HDR_SIGMA_W-1:0] sigma_s12;
            reg [HDR_SIGMA_W-1:0] sigma_s13;

            stn_lut_interp #(
                .ENTRY_W    (HDR_NOISE_WW),
                .OUT_W      (HDR_SIGMA_W),
                .ROUND_SHIFT(SHIFT)
            ) u_noise (
                .clk     (clk),
                .table_in(noise_s10),
                .index   (nidx_s10),
                .value   (sigma_s12)
            );

            always @(posedge clk) begin
                sigma_s13 <= (sigma_s12 < SIGMA_FLOOR) ? SIGMA_FLOOR : sigma_s12;
            end

            // RATIO
            wire [RCP_OUT_W-1:0] rcp_s16;
            wire [MSB_W-1:0] msb_s16;
            wire [HDR_Q_W-1:0] q_s18;

            stn_recip #(
                .IN_W(HDR_SIGMA_W)
            ) u_recip (
                .clk(clk),
                .x  (sigma_s13),
                .rcp(rcp_s16),
                .msb(msb_s16)
            );

            stn_ratio #(
                .DIFF_W   (HDR_BOX_W),
                .PRE_SHIFT(HDR_Q_PRE_SHIFT),
                .RATIO_W  (HDR_Q_W)
            ) u_ratio (
                .clk(clk),
                .d  (d_q[S_RECIP]),
                .rcp(rcp_s16),
                .msb(msb_s16),
                .v  (q_s18)
            );

            // MOTION TABLE
            // q from four sigma up takes weight zero, decided beside the table.
            wire [HDR_MOTION_N*HDR_MOTION_WW-1:0] motion_s18 = ctx_q[S_RATIO] ?
                cfg_ctx1[HDR_CFG_MOTION_LSB+:HDR_MOTION_N*HDR_MOTION_WW] :
                cfg_ctx0[HDR_CFG_MOTION_LSB+:HDR_MOTION_N*HDR_MOTION_WW];
            wire [HDR_WEIGHT_W-1:0] wm0_s20;
            reg [S_TABLE:S_RATIO+1] far_q;

            stn_lut_interp #(
                .ENTRY_W    (HDR_MOTION_WW),
                .OUT_W      (HDR_WEIGHT_W),
                .ROUND_SHIFT(SHIFT)
            ) u_motion (
                .clk     (clk),
                .table_in({KNOT_ZERO, motion_s18}),
                .index   (q_s18[NIDX_W-1:0]),
                .value   (wm0_s20)
            );

            always @(posedge clk) begin
                far_q <= {far_q[S_TABLE-1:S_RATIO+1], |q_s18[HDR_Q_W-1:NIDX_W]};
            end

            // ENABLE AND FLAGGED ROWS
            wire enable_s20 = ctx_q[S_TABLE] ? cfg_ctx1[HDR_CFG_MOTION_EN] : cfg_ctx0[HDR_CFG_MOTION_EN];
            reg [HDR_WEIGHT_W-1:0] wm_s21;

            always @(posedge clk) begin
                if (!enable_s20 || flagged_q[S_TABLE]) begin
                    wm_s21 <= HDR_WEIGHT_ONE;
                end else if (far_q[S_TABLE]) begin
                    wm_s21 <= {HDR_WEIGHT_W{1'b0}};
                end else begin
                    wm_s21 <= wm0_s20;
                end
            end

            assign motion_wm[2*quad*HDR_WEIGHT_W+:2*HDR_WEIGHT_W] = {wm_s21, wm_s21};
        end
    endgenerate

endmodule
