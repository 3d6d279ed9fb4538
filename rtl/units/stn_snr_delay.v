// Datapath delay line of the spatial filter, at least one clock, no reset.

// Every module takes the build parameters and the shared include, and this one
// uses none of them.
/* verilator lint_off UNUSEDPARAM */
module stn_snr_delay #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32,
    parameter WIDTH            = 12,
    parameter DEPTH            = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] data_in,
    output wire [WIDTH-1:0] data_out
);

    `include "stn_defs.vh"

    reg     [WIDTH-1:0] stage_q[0:DEPTH-1];
    integer             index;

    always @(posedge clk) begin
        stage_q[0] <= data_in;
        for (index = 1; index < DEPTH; index = index + 1) begin
            stage_q[index] <= stage_q[index-1];
        end
    end

    assign data_out = stage_q[DEPTH-1];

endmodule
/* verilator lint_on UNUSEDPARAM */
