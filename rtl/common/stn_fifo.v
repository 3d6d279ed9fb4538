// Synchronous FIFO with valid/ready on both sides and a fill level.
module stn_fifo #(
    parameter DATA_W  = 32,
    parameter DEPTH   = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [ DATA_W-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [ DATA_W-1:0] out_data,
    output reg  [LEVEL_W-1:0] level
);

    localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    // STORAGE
    reg [DATA_W-1:0] mem[0:DEPTH-1];
    reg [PTR_W-1:0] wr_ptr;
    reg [PTR_W-1:0] rd_ptr;

    wire push = in_valid && in_ready;
    wire pop = out_valid && out_ready;

    assign in_ready  = (level != DEPTH[LEVEL_W-1:0]);
    assign out_valid = (level != {LEVEL_W{1'b0}});
    assign out_data  = mem[rd_ptr];

    // POINTERS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ptr <= {PTR_W{1'b0}};
            rd_ptr <= {PTR_W{1'b0}};
            level  <= {LEVEL_W{1'b0}};
        end else begin
            if (push) begin
                wr_ptr <= (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
            end
            if (pop) begin
                rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
            end
            if (push && !pop) begin
                level <= level + 1'b1;
            end else if (pop && !push) begin
                level <= level - 1'b1;
            end
        end
    end

    // DATA
    always @(posedge clk) begin
        if (push) begin
            mem[wr_ptr] <= in_data;
        end
    end

endmodule
