// Datapath delay line of the spatial filter, at least one clock, no reset.
module stn_snr_delay #(
    parameter WIDTH = 12,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] data_in,
    output wire [WIDTH-1:0] data_out
);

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
