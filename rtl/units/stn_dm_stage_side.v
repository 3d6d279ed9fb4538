// Framing delay line and per-beat context fields of the green and red-blue stages.
module stn_dm_stage_side #(
    parameter LATENCY = 7
) (
    clk,
    rst_n,
    regs_cfg,
    in_valid,
    in_ctx,
    in_sof,
    in_sol,
    in_eol,
    in_eof,
    in_flag,
    in_odd,
    sol_s2,
    eol_s2,
    odd_s2,
    phase_s2,
    thr_s4,
    out_valid,
    out_ctx,
    out_sof,
    out_eol,
    out_eof,
    out_flag
);

    `include "stn_dm_consts.vh"

    // WIDTHS
    localparam PHASE_W = 2;

    // STAGES (clocks after in_valid)
    localparam S_IN = 1;
    localparam S_CUR = S_IN + 1;  // the next beat of the row is in S_IN
    localparam S_OUT = LATENCY;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    input wire in_valid;
    input wire in_ctx;
    input wire in_sof;
    input wire in_sol;
    input wire in_eol;
    input wire in_eof;
    input wire in_flag;
    input wire in_odd;
    output wire sol_s2;
    output wire eol_s2;
    output wire odd_s2;
    output reg [PHASE_W-1:0] phase_s2;
    output reg [DM_GRAD_W-1:0] thr_s4;
    output wire out_valid;
    output wire out_ctx;
    output wire out_sof;
    output wire out_eol;
    output wire out_eof;
    output wire out_flag;

    // FRAMING
    reg [S_OUT:S_IN] valid_q;
    reg [S_OUT:S_IN] sof_q;
    reg [S_OUT:S_IN] eol_q;
    reg [S_OUT:S_IN] eof_q;
    reg [S_OUT:S_IN] flag_q;
    reg [S_CUR:S_IN] sol_q;
    reg [S_OUT:S_IN] ctx_q;
    reg [S_CUR:S_IN] odd_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {LATENCY{1'b0}};
            sof_q   <= {LATENCY{1'b0}};
            eol_q   <= {LATENCY{1'b0}};
            eof_q   <= {LATENCY{1'b0}};
            flag_q  <= {LATENCY{1'b0}};
            sol_q   <= {S_CUR{1'b0}};
        end else begin
            valid_q <= {valid_q[S_OUT-1:S_IN], in_valid};
            sof_q   <= {sof_q[S_OUT-1:S_IN], in_valid & in_sof};
            eol_q   <= {eol_q[S_OUT-1:S_IN], in_valid & in_eol};
            eof_q   <= {eof_q[S_OUT-1:S_IN], in_valid & in_eof};
            flag_q  <= {flag_q[S_OUT-1:S_IN], in_valid & in_flag};
            sol_q   <= {sol_q[S_CUR-1:S_IN], in_valid & in_sol};
        end
    end

    always @(posedge clk) begin
        ctx_q <= {ctx_q[S_OUT-1:S_IN], in_ctx};
        odd_q <= {odd_q[S_CUR-1:S_IN], in_odd};
    end

    assign sol_s2    = sol_q[S_CUR];
    assign eol_s2    = eol_q[S_CUR];
    assign odd_s2    = odd_q[S_CUR];
    assign out_valid = valid_q[S_OUT];
    assign out_ctx   = ctx_q[S_OUT];
    assign out_sof   = sof_q[S_OUT];
    assign out_eol   = eol_q[S_OUT];
    assign out_eof   = eof_q[S_OUT];
    assign out_flag  = flag_q[S_OUT];

    // CONTEXT FIELDS
    // The phase and threshold are picked once per beat at the input and follow it
    // down the pipeline. The threshold leaves at stage 4 so that each unit copies it
    // per pixel one stage before its compare, which keeps the fan-out off that path.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ DM_CFG_W-1:0] cfg_ctx0 = regs_cfg[0+:DM_CFG_W];
    wire [ DM_CFG_W-1:0] cfg_ctx1 = regs_cfg[DM_CFG_W+:DM_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */

    reg  [  PHASE_W-1:0] phase_s1;
    reg  [DM_GRAD_W-1:0] thr_s1;
    reg  [DM_GRAD_W-1:0] thr_s2;
    reg  [DM_GRAD_W-1:0] thr_s3;

    always @(posedge clk) begin
        phase_s1 <= in_ctx ? cfg_ctx1[DM_CFG_PHASE_LSB+:PHASE_W] : cfg_ctx0[DM_CFG_PHASE_LSB+:PHASE_W];
        thr_s1   <= in_ctx ? cfg_ctx1[DM_CFG_T_LSB+:DM_GRAD_W] : cfg_ctx0[DM_CFG_T_LSB+:DM_GRAD_W];
        phase_s2 <= phase_s1;
        thr_s2   <= thr_s1;
        thr_s3   <= thr_s2;
        thr_s4   <= thr_s3;
    end

endmodule
