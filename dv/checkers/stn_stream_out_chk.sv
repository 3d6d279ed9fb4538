// Invariants of stn_stream_out: per-beat credits, FIFO order and the output events.
module stn_stream_out_chk #(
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
    out_flag_ctx,
    fifo_level,
    fifo_free
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam LEVEL_W = $clog2(DEPTH + 1);
    localparam COUNT_W = LEVEL_W + 1;
    localparam ENTRY_W = DATA_W + FLAGS + 4;

    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    input wire out_credit;
    input wire in_valid;
    input wire [DATA_W-1:0] in_data;
    input wire in_ctx;
    input wire in_sof;
    input wire in_eol;
    input wire in_eof;
    input wire [FLAGS-1:0] in_flags;
    input wire m_axis_tvalid;
    input wire m_axis_tready;
    input wire [DATA_W-1:0] m_axis_tdata;
    input wire m_axis_tuser;
    input wire m_axis_tlast;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire [FLAGS-1:0] out_row_flags;
    input wire out_flag_ctx;
    input wire [LEVEL_W-1:0] fifo_level;
    input wire [LEVEL_W-1:0] fifo_free;

    wire pop = m_axis_tvalid && m_axis_tready;

    // COUNTS
    logic [COUNT_W-1:0] in_flight;  // issued beats not yet written
    logic [COUNT_W-1:0] filled;  // written beats not yet taken
    logic settled;  // the credit is registered and low in the first clock

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= '0;
            filled    <= '0;
            settled   <= 1'b0;
        end else begin
            in_flight <= in_flight + COUNT_W'(ring_issue) - COUNT_W'(in_valid);
            filled    <= filled + COUNT_W'(in_valid) - COUNT_W'(pop);
            settled   <= 1'b1;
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
            if (in_valid) begin
                shadow[wr_index] <= {in_flags, in_ctx, in_eof, in_eol, in_sof, in_data};
                wr_index <= (wr_index + 1) % DEPTH;
            end
            if (pop) begin
                rd_index <= (rd_index + 1) % DEPTH;
            end
        end
    end

    wire [ENTRY_W-1:0] expected = shadow[rd_index];
    wire [DATA_W-1:0] expected_data = expected[DATA_W-1:0];
    wire expected_sof = expected[DATA_W];
    wire expected_eol = expected[DATA_W+1];
    wire expected_eof = expected[DATA_W+2];
    wire expected_ctx = expected[DATA_W+3];
    wire [FLAGS-1:0] expected_flags = expected[DATA_W+4+:FLAGS];

    // CREDITS
    a_issue_credit :
    assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> out_credit)
    else $error("stn_stream_out: beat issued without a credit");

    a_credit_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> out_credit == (in_flight + filled < COUNT_W'(DEPTH)))
    else $error("stn_stream_out: out_credit %b with %0d in flight and %0d filled of %0d", out_credit, in_flight,
                filled, DEPTH);

    a_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_flight != '0)
    else $error("stn_stream_out: beat written that was never issued");

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> filled < COUNT_W'(DEPTH))
    else $error("stn_stream_out: beat written into a full FIFO");

    a_reserved_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight + filled <= COUNT_W'(DEPTH))
    else $error("stn_stream_out: %0d in flight and %0d filled of %0d", in_flight, filled, DEPTH);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid == (filled != '0) && COUNT_W'(fifo_level) == filled)
    else $error("stn_stream_out: tvalid %b with %0d beats written and not taken, level %0d", m_axis_tvalid, filled,
                fifo_level);

    a_accounting :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(fifo_free) + filled + in_flight == COUNT_W'(DEPTH))
    else $error("stn_stream_out: free %0d + filled %0d + in flight %0d is not %0d", fifo_free, filled, in_flight,
                DEPTH);

    // ORDER AND FRAMING
    a_fifo_order :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
        m_axis_tdata == expected_data && m_axis_tuser == expected_sof && m_axis_tlast == expected_eol)
    else $error("stn_stream_out: head %h tuser %b tlast %b, written %h tuser %b tlast %b", m_axis_tdata,
                m_axis_tuser, m_axis_tlast, expected_data, expected_sof, expected_eol);

    a_framing_low :
    assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid |-> !m_axis_tuser && !m_axis_tlast)
    else $error("stn_stream_out: tuser or tlast high while tvalid is low");

    a_tvalid_held :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser) && $stable(m_axis_tlast))
    else $error("stn_stream_out: output beat changed before it was accepted");

    a_frame_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_frame_done == (pop && expected_eof) && out_done_ctx == (out_frame_done && expected_ctx))
    else $error("stn_stream_out: out_frame_done %b ctx %b at accepted %b, last of a frame %b", out_frame_done,
                out_done_ctx, pop, expected_eof);

    a_row_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_row_flags == ({FLAGS{pop && expected_eol}} & expected_flags) &&
        out_flag_ctx == ((out_row_flags != '0) && expected_ctx))
    else $error("stn_stream_out: out_row_flags %b ctx %b at accepted %b, row end %b, flags %b", out_row_flags,
                out_flag_ctx, pop, expected_eol, expected_flags);

    // COVERS
    c_no_credit :
    cover property (@(posedge clk) disable iff (!rst_n) !out_credit && in_flight != '0);

    c_full :
    cover property (@(posedge clk) disable iff (!rst_n) filled == COUNT_W'(DEPTH));

    c_push_and_pop :
    cover property (@(posedge clk) disable iff (!rst_n) in_valid && pop);

    c_stalled_frame_done :
    cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready ##1 out_frame_done);

    /* verilator lint_on SYNCASYNCNET */

endmodule
