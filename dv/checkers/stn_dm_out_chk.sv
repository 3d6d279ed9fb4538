// Invariants of stn_dm_out: credits at its ports and the output framing.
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
    out_row_flag
);

    `include "stn_dm_defs.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam COUNT_W = $clog2(DM_OUT_DEPTH + 1) + 1;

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

    // ISSUED BEATS NOT YET WRITTEN
    reg [COUNT_W-1:0] in_flight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= {COUNT_W{1'b0}};
        end else begin
            in_flight <= in_flight + COUNT_W'(ring_issue) - COUNT_W'(chroma_valid);
        end
    end

    // CREDITS
    a_issue_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) ring_issue |-> out_credit)
    else $error("stn_dm_out: beat issued without a credit");

    a_write_was_issued :
    assert property (@(posedge clk) disable iff (!rst_n) chroma_valid |-> in_flight != '0)
    else $error("stn_dm_out: beat written that was never issued");

    a_in_flight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight <= COUNT_W'(DM_OUT_DEPTH))
    else $error("stn_dm_out: %0d beats in flight", in_flight);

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
