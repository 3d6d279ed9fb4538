// Output FIFO with per-beat credits to the read schedule, and the AXI4-Stream framing.
module stn_stream_out #(
    parameter DATA_W = 48,
    parameter DEPTH  = 40,
    parameter FLAGS  = 1
) (
    clk,
    rst_n,
    ring_issue,
    out_credit,
    in_valid,
    in_data,
    in_ctx,
    in_sof,
    in_eol,
    in_eof,
    in_flags,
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

    localparam META_W = FLAGS + 4;  // {flags, ctx, eof, eol, sof}
    localparam ENTRY_W = DATA_W + META_W;
    localparam LEVEL_W = $clog2(DEPTH + 1);

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    output wire out_credit;
    input wire in_valid;
    input wire [DATA_W-1:0] in_data;
    input wire in_ctx;
    input wire in_sof;
    input wire in_eol;
    input wire in_eof;
    input wire [FLAGS-1:0] in_flags;
    output wire m_axis_tvalid;
    input wire m_axis_tready;
    output wire [DATA_W-1:0] m_axis_tdata;
    output wire m_axis_tuser;
    output wire m_axis_tlast;
    output wire out_frame_done;
    output wire out_done_ctx;
    output wire [FLAGS-1:0] out_row_flags;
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
        .DEPTH (DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_reserve(ring_issue),
        .in_credit (out_credit),
        .in_valid  (in_valid),
        .in_data   ({in_flags, in_ctx, in_eof, in_eol, in_sof, in_data}),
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
    wire [FLAGS-1:0] head_flags = head[4+:FLAGS];
    wire pop = m_axis_tvalid && m_axis_tready;
    wire row_done = pop && head_eol;

    // OUTPUT FRAMING
    assign m_axis_tuser   = m_axis_tvalid && head_sof;
    assign m_axis_tlast   = m_axis_tvalid && head_eol;
    assign out_frame_done = pop && head_eof;
    assign out_done_ctx   = out_frame_done && head_ctx;
    assign out_row_flags  = {FLAGS{row_done}} & head_flags;
    assign out_flag_ctx   = (out_row_flags != {FLAGS{1'b0}}) && head_ctx;

endmodule
