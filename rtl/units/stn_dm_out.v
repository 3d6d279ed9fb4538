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
    localparam LEVEL_W = $clog2(DM_OUT_DEPTH + 1);

    localparam [LEVEL_W-1:0] FREE_ALL = DM_OUT_DEPTH;
    localparam [LEVEL_W-1:0] FREE_ONE = 1;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    output reg out_credit;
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
    // One FIFO per pixel lane and one for the flags, all pushed and popped together,
    // so that no array exceeds the size that synthesis builds from registers. Every
    // beat written here was issued against a reserved entry, so in_ready is always
    // high when a beat arrives and is not looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DM_PPC:0] lane_in_ready;
    wire [DM_PPC:0] lane_valid;
    wire [(DM_PPC+1)*LEVEL_W-1:0] lane_level;
    wire fifo_in_ready = &lane_in_ready;
    wire [LEVEL_W-1:0] fifo_level = lane_level[DM_PPC*LEVEL_W+:LEVEL_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [META_W-1:0] head;

    genvar lane;

    generate
        for (lane = 0; lane < DM_PPC; lane = lane + 1) begin : g_lane
            stn_fifo #(
                .DATA_W(DM_RGB_W),
                .DEPTH (DM_OUT_DEPTH)
            ) u_fifo (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (chroma_valid),
                .in_ready (lane_in_ready[lane]),
                .in_data  (chroma_data[lane*DM_RGB_W+:DM_RGB_W]),
                .out_valid(lane_valid[lane]),
                .out_ready(m_axis_tready),
                .out_data (m_axis_tdata[lane*DM_RGB_W+:DM_RGB_W]),
                .level    (lane_level[lane*LEVEL_W+:LEVEL_W])
            );
        end
    endgenerate

    stn_fifo #(
        .DATA_W(META_W),
        .DEPTH (DM_OUT_DEPTH)
    ) u_meta_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (chroma_valid),
        .in_ready (lane_in_ready[DM_PPC]),
        .in_data  ({chroma_flag, chroma_ctx, chroma_eof, chroma_eol, chroma_sof}),
        .out_valid(lane_valid[DM_PPC]),
        .out_ready(m_axis_tready),
        .out_data (head),
        .level    (lane_level[DM_PPC*LEVEL_W+:LEVEL_W])
    );

    assign m_axis_tvalid = lane_valid[DM_PPC];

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

    // CREDITS
    // free_count holds the entries that are neither filled nor reserved by an issued
    // beat, so a reserved beat always finds its entry.
    reg [LEVEL_W-1:0] free_count;
    wire [LEVEL_W-1:0] free_next = free_count - (ring_issue ? FREE_ONE : {LEVEL_W{1'b0}}) +
        (pop ? FREE_ONE : {LEVEL_W{1'b0}});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            free_count <= FREE_ALL;
            out_credit <= 1'b0;
        end else begin
            free_count <= free_next;
            out_credit <= (free_next != {LEVEL_W{1'b0}});
        end
    end

endmodule
