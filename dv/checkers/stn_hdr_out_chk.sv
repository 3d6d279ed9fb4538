// Invariants of stn_hdr_out: per-beat credits, FIFO order and the output events.
module stn_hdr_out_chk #(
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
    out_flag_ctx,
    fifo_level,
    fifo_free
);

    `include "stn_hdr_defs.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam LEVEL_W = $clog2(HDR_OUT_DEPTH + 1);
    localparam COUNT_W = LEVEL_W + 1;
    localparam DEPTH = HDR_OUT_DEPTH;
    localparam ENTRY_W = HDR_OUT_W + 6;

    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    input wire out_credit;
    input wire merge_valid;
    input wire [HDR_OUT_W-1:0] merge_data;
    input wire merge_ctx;
    input wire merge_sof;
    input wire merge_eol;
    input wire merge_eof;
    input wire merge_hg_flag;
    input wire merge_lg_flag;
    input wire m_axis_tvalid;
    input wire m_axis_tready;
    input wire [HDR_OUT_W-1:0] m_axis_tdata;
    input wire m_axis_tuser;
    input wire m_axis_tlast;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire [1:0] out_row_flags;
    input wire out_flag_ctx;
    input wire [LEVEL_W-1:0] fifo_level;
    input wire [LEVEL_W-1:0] fifo_free;

    wire pop = m_axis_tvalid && m_axis_tready;

    // COUNTS
    logic [COUNT_W-1:0] in_flight;  // issued beats not yet written
    logic [COUNT_W-1:0] filled;  // written beats not yet taken

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= '0;
            filled    <= '0;
        end else begin
            in_flight <= in_flight + COUNT_W'(ring_issue) - COUNT_W'(merge_valid);
            filled    <= filled + COUNT_W'(merge_valid) - COUNT_W'(pop);
        end
    end

    // SHADOW OF THE ENTRIES, IN WRITE ORDER
    logic [ENTRY_W-1:0] shadow[DEPTH];
    int wr_index;
    int rd_index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_index <= 0;
            rd_index <= 0;
        end else begin
            if (merge_valid) begin
                shadow[wr_index] <= {merge_lg_flag, merge_hg_flag, merge_ctx, merge_eof, merge_eol, merge_sof, merge_data};
                wr_index <= (wr_index + 1) % DEPTH;
            end
            if (pop) begin
                rd_index <= (rd_index + 1) % DEPTH;
            end
        end
    end

    wire [ENTRY_W-1:0] expected = shadow[rd_index];
    wire [HDR_OUT_W-1:0] expected_data = expected[HDR_OUT_W-1:0];
    wire expected_sof = expected[HDR_OUT_W];
    wire expected_eol = expected[HDR_OUT_W+1];
    wire expected_eof = expected[HDR_OUT_W+2];
    wire expected_ctx = expected[HDR_OUT_W+3];
    wire [1:0] expected_flags = expected[HDR_OUT_W+4+:2];

    // CREDITS
    a_issue_credit :
    assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> out_credit)
    else $error("stn_hdr_out: beat issued without a credit");

    a_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> in_flight != '0)
    else $error("stn_hdr_out: merged beat written that was never issued");

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> filled < COUNT_W'(DEPTH))
    else $error("stn_hdr_out: merged beat written into a full FIFO");

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid == (filled != '0) && COUNT_W'(fifo_level) == filled)
    else $error("stn_hdr_out: tvalid %b with %0d beats written and not taken, level %0d", m_axis_tvalid, filled,
                fifo_level);

    a_accounting :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(fifo_free) + filled + in_flight == COUNT_W'(DEPTH))
    else $error("stn_hdr_out: free %0d + filled %0d + in flight %0d is not %0d", fifo_free, filled, in_flight,
                DEPTH);

    // ORDER AND FRAMING
    a_fifo_order :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
        m_axis_tdata == expected_data && m_axis_tuser == expected_sof && m_axis_tlast == expected_eol)
    else $error("stn_hdr_out: head %h tuser %b tlast %b, written %h tuser %b tlast %b", m_axis_tdata, m_axis_tuser,
                m_axis_tlast, expected_data, expected_sof, expected_eol);

    a_framing_low :
    assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |-> !m_axis_tuser && !m_axis_tlast)
    else $error("stn_hdr_out: tuser or tlast high while tvalid is low");

    a_frame_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_frame_done == (pop && expected_eof) && out_done_ctx == (out_frame_done && expected_ctx))
    else $error("stn_hdr_out: out_frame_done %b ctx %b at accepted %b, last of a pair %b", out_frame_done,
                out_done_ctx, pop, expected_eof);

    a_row_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_row_flags == ({2{pop && expected_eol}} & expected_flags) &&
        out_flag_ctx == ((out_row_flags != 2'b00) && expected_ctx))
    else $error("stn_hdr_out: out_row_flags %b ctx %b at accepted %b, row end %b, flags %b", out_row_flags,
                out_flag_ctx, pop, expected_eol, expected_flags);

    // COVERS
    c_no_credit :
    cover property (@(posedge clk) disable iff (!rst_n) !out_credit && in_flight != '0);

    c_full :
    cover property (@(posedge clk) disable iff (!rst_n) filled == COUNT_W'(DEPTH));

    c_stalled_frame_done :
    cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready ##1 out_frame_done);

    /* verilator lint_on SYNCASYNCNET */

endmodule
