// Concurrent forms of the HDR merge proofs in formal/, bound to the same units.

// The checkers share one file, next to the proofs they mirror.
/* verilator lint_off DECLFILENAME */

// OUTPUT FIFO UNDER CREDITS
module stn_hdr_formal_fifo_chk #(
    parameter DATA_W  = 32,
    parameter DEPTH   = 40,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_reserve,
    input wire               in_credit,
    input wire               in_valid,
    input wire               out_valid,
    input wire               out_ready,
    input wire [LEVEL_W-1:0] level,
    input wire [LEVEL_W-1:0] free_count
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam COUNT_W = LEVEL_W + 1;
    localparam [COUNT_W-1:0] ALL = DEPTH[COUNT_W-1:0];
    localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

    wire pop = out_valid && out_ready;

    // BEATS IN FLIGHT
    reg [COUNT_W-1:0] flight;
    reg running;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flight  <= {COUNT_W{1'b0}};
            running <= 1'b0;
        end else begin
            flight  <= flight + {{(COUNT_W - 1) {1'b0}}, in_reserve} - {{(COUNT_W - 1) {1'b0}}, in_valid};
            running <= 1'b1;
        end
    end

    // ENVIRONMENT OF THE PROOF
    a_reserve_credit :
    assert property (@(posedge clk) disable iff (!rst_n) in_reserve |-> in_credit)
    else $error("output entry reserved without a credit");

    a_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (flight != {COUNT_W{1'b0}}))
    else $error("beat written into the output FIFO that was never issued");

    // ACCOUNTING
    a_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, free_count} + {1'b0, level} + flight == ALL)
    else $error("free %0d + filled %0d + in flight %0d is not %0d", $sampled(free_count), $sampled(level),
                $sampled(flight), DEPTH);

    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n) level <= FULL)
    else $error("output FIFO level %0d above its depth", $sampled(level));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) (level == FULL) |-> !in_valid)
    else $error("beat written into a full output FIFO");

    a_credit_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        running |-> (in_credit == (free_count != {LEVEL_W{1'b0}})))
    else $error("output credit does not follow the free count");

    c_no_credit :
    cover property (@(posedge clk) disable iff (!rst_n) (flight == ALL) && !in_credit);

    c_full :
    cover property (@(posedge clk) disable iff (!rst_n) level == FULL);

    /* verilator lint_on SYNCASYNCNET */

endmodule
