// Invariants of stn_dm_out: credits, FIFO bounds and the output framing.
module stn_dm_out_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    ring_issue,
    out_credit,
    chroma_valid,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    out_frame_done,
    out_row_flag,
    free_count,
    fifo_level,
    fifo_in_ready
);

    `include "stn_dm_defs.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam LEVEL_W = $clog2(DM_OUT_DEPTH + 1);
    localparam COUNT_W = LEVEL_W + 1;

    input wire clk;
    input wire rst_n;
    input wire ring_issue;
    input wire out_credit;
    input wire chroma_valid;
    input wire m_axis_tvalid;
    input wire m_axis_tready;
    input wire [DM_OUT_W-1:0] m_axis_tdata;
    input wire m_axis_tuser;
    input wire m_axis_tlast;
    input wire out_frame_done;
    input wire out_row_flag;
    input wire [LEVEL_W-1:0] free_count;
    input wire [LEVEL_W-1:0] fifo_level;
    input wire fifo_in_ready;

    // ISSUED BEATS NOT YET WRITTEN
    reg [COUNT_W-1:0] in_flight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= {COUNT_W{1'b0}};
        end else begin
            in_flight <= in_flight + COUNT_W'(ring_issue) - COUNT_W'(chroma_valid);
        end
    end

    // FIFO BOUNDS
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) chroma_valid |-> fifo_in_ready)
    else $error("stn_dm_out: beat written into a full FIFO");

    a_level_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= LEVEL_W'(DM_OUT_DEPTH))
    else $error("stn_dm_out: FIFO level %0d above its depth", fifo_level);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> fifo_level != '0)
    else $error("stn_dm_out: tvalid from an empty FIFO");

    // CREDITS
    a_issue_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> out_credit)
    else $error("stn_dm_out: beat issued without a credit");

    a_credit_has_entry :
    assert property (@(posedge clk) disable iff (!rst_n) out_credit |-> free_count != '0)
    else $error("stn_dm_out: credit with no free entry");

    a_write_was_issued :
    assert property (@(posedge clk) disable iff (!rst_n) chroma_valid |-> in_flight != '0)
    else $error("stn_dm_out: beat written that was never issued");

    a_accounting :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(free_count) + COUNT_W'(fifo_level) + in_flight == COUNT_W'(DM_OUT_DEPTH))
    else $error("stn_dm_out: free %0d + filled %0d + in flight %0d is not the depth", free_count, fifo_level,
                in_flight);

    // OUTPUT FRAMING
    a_tuser_low :
    assert property (@(posedge clk) !m_axis_tvalid |-> !m_axis_tuser && !m_axis_tlast)
    else $error("stn_dm_out: tuser or tlast high while tvalid is low");

    a_tvalid_held :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser) && $stable(m_axis_tlast))
    else $error("stn_dm_out: output beat changed before it was accepted");

    a_frame_done :
    assert property (@(posedge clk) disable iff (!rst_n) out_frame_done |-> m_axis_tvalid && m_axis_tready &&
        m_axis_tlast)
    else $error("stn_dm_out: out_frame_done without an accepted last beat");

    a_row_flag :
    assert property (@(posedge clk) disable iff (!rst_n) out_row_flag |-> m_axis_tvalid && m_axis_tready &&
        m_axis_tlast)
    else $error("stn_dm_out: out_row_flag without an accepted last beat");

endmodule
