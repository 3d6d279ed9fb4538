// Output FIFO of the demosaic with per-beat credits to the chroma ring and the output framing.
module stn_dm_out #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    ring_issue,
    out_credit,
    chroma_valid,
    chroma_data,
    chroma_ctx,
    chroma_sof,
    chroma_eol,
    chroma_eof,
    chroma_flag,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    out_frame_done,
    out_done_ctx,
    out_row_flag,
    out_flag_ctx
);

    `include "stn_dm_defs.vh"

    localparam META_W = 5;  // {flag, ctx, eof, eol, sof}
    localparam ENTRY_W = DM_OUT_W + META_W;
    localparam LEVEL_W = $clog2(DM_OUT_DEPTH + 1);

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    output wire out_credit;
    input wire chroma_valid;
    input wire [DM_OUT_W-1:0] chroma_data;
    input wire chroma_ctx;
    input wire chroma_sof;
    input wire chroma_eol;
    input wire chroma_eof;
    input wire chroma_flag;
    output wire m_axis_tvalid;
    input wire m_axis_tready;
    output wire [DM_OUT_W-1:0] m_axis_tdata;
    output wire m_axis_tuser;
    output wire m_axis_tlast;
    output wire out_frame_done;
    output wire out_done_ctx;
    output wire out_row_flag;
    output wire out_flag_ctx;

    // FIFO
    // Every beat written here was issued against a reserved entry, so the FIFO
    // never refuses a write. Its counts are left to the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LEVEL_W-1:0] fifo_level;
    wire [LEVEL_W-1:0] fifo_free;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ META_W-1:0] head;

    stn_credit_fifo #(
        .DATA_W(ENTRY_W),
        .DEPTH (DM_OUT_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_reserve(ring_issue),
        .in_credit (out_credit),
        .in_valid  (chroma_valid),
        .in_data   ({chroma_flag, chroma_ctx, chroma_eof, chroma_eol, chroma_sof, chroma_data}),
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
    wire head_flag = head[4];
    wire pop = m_axis_tvalid && m_axis_tready;

    // OUTPUT FRAMING
    assign m_axis_tuser   = m_axis_tvalid && head_sof;
    assign m_axis_tlast   = m_axis_tvalid && head_eol;
    assign out_frame_done = pop && head_eof;
    assign out_done_ctx   = out_frame_done && head_ctx;
    assign out_row_flag   = pop && head_eol && head_flag;
    assign out_flag_ctx   = out_row_flag && head_ctx;

endmodule
