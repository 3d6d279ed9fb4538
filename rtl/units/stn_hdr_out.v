// Output FIFO of the HDR merge with per-beat credits to the ring schedule and the output framing.
module stn_hdr_out #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    ring_issue,
    out_credit,
    merge_valid,
    merge_data,
    merge_ctx,
    merge_sof,
    merge_eol,
    merge_eof,
    merge_hg_flag,
    merge_lg_flag,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    out_frame_done,
    out_done_ctx,
    out_row_flags,
    out_flag_ctx
);

    `include "stn_hdr_defs.vh"

    localparam META_W = HDR_OUT_ENTRY_W - HDR_OUT_W;  // {lg flag, hg flag, ctx, eof, eol, sof}
    localparam LEVEL_W = $clog2(HDR_OUT_DEPTH + 1);

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    output wire out_credit;
    input wire merge_valid;
    input wire [HDR_OUT_W-1:0] merge_data;
    input wire merge_ctx;
    input wire merge_sof;
    input wire merge_eol;
    input wire merge_eof;
    input wire merge_hg_flag;
    input wire merge_lg_flag;
    output wire m_axis_tvalid;
    input wire m_axis_tready;
    output wire [HDR_OUT_W-1:0] m_axis_tdata;
    output wire m_axis_tuser;
    output wire m_axis_tlast;
    output wire out_frame_done;
    output wire out_done_ctx;
    output wire [1:0] out_row_flags;
    output wire out_flag_ctx;

    // FIFO
    // Every merged beat was issued against a reserved entry, so the FIFO never refuses a
    // write. Its counts are left to the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LEVEL_W-1:0] fifo_level;
    wire [LEVEL_W-1:0] fifo_free;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ META_W-1:0] head;

    stn_credit_fifo #(
        .DATA_W(HDR_OUT_ENTRY_W),
        .DEPTH (HDR_OUT_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_reserve(ring_issue),
        .in_credit (out_credit),
        .in_valid  (merge_valid),
        .in_data   ({merge_lg_flag, merge_hg_flag, merge_ctx, merge_eof, merge_eol, merge_sof, merge_data}),
        .out_valid (m_axis_tvalid),
        .out_ready (m_axis_tready),
        .out_data  ({head, m_axis_tdata}),
        .level     (fifo_level),
        .free_count(fifo_free)
    );

    wire head_sof = head[0];
    wire head_eol = head[1];
    wire head_eof = head[2];
    wire head_ctx = head[3];
    wire [1:0] head_flags = head[5:4];
    wire pop = m_axis_tvalid && m_axis_tready;
    wire row_done = pop && head_eol;

    // OUTPUT FRAMING
    assign m_axis_tuser   = m_axis_tvalid && head_sof;
    assign m_axis_tlast   = m_axis_tvalid && head_eol;
    assign out_frame_done = pop && head_eof;
    assign out_done_ctx   = out_frame_done && head_ctx;
    assign out_row_flags  = {2{row_done}} & head_flags;
    assign out_flag_ctx   = (out_row_flags != 2'b00) && head_ctx;

endmodule
