// Merge of the HG and LG center pixels into linear RAW16, with the per-beat statistics events.
module stn_hdr_merge #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    motion_valid,
    motion_hg,
    motion_lg,
    motion_wm,
    motion_ctx,
    motion_sof,
    motion_eol,
    motion_eof,
    motion_hg_flag,
    motion_lg_flag,
    merge_valid,
    merge_data,
    merge_ctx,
    merge_sof,
    merge_eol,
    merge_eof,
    merge_hg_flag,
    merge_lg_flag,
    merge_stat_valid,
    merge_stat_ctx,
    merge_stat_low_wm,
    merge_stat_sat
);

    `include "stn_hdr_defs.vh"

    localparam S_IN = 1;
    localparam S_OUT = HDR_MERGE_LAT;
    localparam META_W = 3;  // {lg flag, hg flag, ctx}

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [2*HDR_CFG_W-1:0] regs_cfg;
    input wire motion_valid;
    input wire [HDR_RAW_BEAT_W-1:0] motion_hg;
    input wire [HDR_RAW_BEAT_W-1:0] motion_lg;
    input wire [HDR_WM_BEAT_W-1:0] motion_wm;
    input wire motion_ctx;
    input wire motion_sof;
    input wire motion_eol;
    input wire motion_eof;
    input wire motion_hg_flag;
    input wire motion_lg_flag;
    output wire merge_valid;
    output wire [HDR_OUT_W-1:0] merge_data;
    output wire merge_ctx;
    output wire merge_sof;
    output wire merge_eol;
    output wire merge_eof;
    output wire merge_hg_flag;
    output wire merge_lg_flag;
    output wire merge_stat_valid;
    output wire merge_stat_ctx;
    output wire [HDR_PPC-1:0] merge_stat_low_wm;
    output wire [HDR_PPC-1:0] merge_stat_sat;

    // SIDEBAND
    reg [S_OUT:S_IN] valid_q;
    reg [S_OUT:S_IN] sof_q;
    reg [S_OUT:S_IN] eol_q;
    reg [S_OUT:S_IN] eof_q;
    reg [META_W-1:0] meta_q[S_IN:S_OUT];
    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {S_OUT{1'b0}};
            sof_q   <= {S_OUT{1'b0}};
            eol_q   <= {S_OUT{1'b0}};
            eof_q   <= {S_OUT{1'b0}};
        end else begin
            valid_q <= {valid_q[S_OUT-1:S_IN], motion_valid};
            sof_q   <= {sof_q[S_OUT-1:S_IN], motion_valid && motion_sof};
            eol_q   <= {eol_q[S_OUT-1:S_IN], motion_valid && motion_eol};
            eof_q   <= {eof_q[S_OUT-1:S_IN], motion_valid && motion_eof};
        end
    end

    always @(posedge clk) begin
        meta_q[S_IN] <= {motion_lg_flag, motion_hg_flag, motion_ctx};
        for (stage = S_IN + 1; stage <= S_OUT; stage = stage + 1) begin
            meta_q[stage] <= meta_q[stage-1];
        end
    end

    assign merge_valid = valid_q[S_OUT];
    assign merge_sof = sof_q[S_OUT];
    assign merge_eol = eol_q[S_OUT];
    assign merge_eof = eof_q[S_OUT];
    assign {merge_lg_flag, merge_hg_flag, merge_ctx} = meta_q[S_OUT];
    assign merge_stat_valid = valid_q[S_OUT];
    assign merge_stat_ctx = meta_q[S_OUT][0];

    // LANES
    // The input register gives each lane its own copy of the context bit and the
    // row flags. The context copies are equal, so keep stops synthesis from
    // joining them.
    genvar px;

    generate
        for (px = 0; px < HDR_PPC; px = px + 1) begin : g_lane
            reg [PIX_W-1:0] hg_m1;
            reg [PIX_W-1:0] lg_m1;
            reg [HDR_WEIGHT_W-1:0] wm_m1;
            (* keep *)
            reg ctx_m1;
            reg hg_flag_m1;
            reg lg_flag_m1;

            always @(posedge clk) begin
                hg_m1      <= motion_hg[px*PIX_W+:PIX_W];
                lg_m1      <= motion_lg[px*PIX_W+:PIX_W];
                wm_m1      <= motion_wm[px*HDR_WEIGHT_W+:HDR_WEIGHT_W];
                ctx_m1     <= motion_ctx;
                hg_flag_m1 <= motion_hg_flag;
                lg_flag_m1 <= motion_lg_flag;
            end

            stn_hdr_merge_lane #(
                .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
                .MAX_WIDTH       (MAX_WIDTH)
            ) u_lane (
                .clk       (clk),
                .regs_cfg  (regs_cfg),
                .hg_m1     (hg_m1),
                .lg_m1     (lg_m1),
                .wm_m1     (wm_m1),
                .ctx_m1    (ctx_m1),
                .hg_flag_m1(hg_flag_m1),
                .lg_flag_m1(lg_flag_m1),
                .pixel_m9  (merge_data[px*HDR_OUT_PIX_W+:HDR_OUT_PIX_W]),
                .low_wm_m9 (merge_stat_low_wm[px]),
                .sat_m9    (merge_stat_sat[px])
            );
        end
    endgenerate

endmodule
