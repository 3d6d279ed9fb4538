// Single-port RAM wrapper, one access per clock, read data one clock later.
module stn_ram_sp #(
    parameter DATA_W = 192,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output reg  [DATA_W-1:0] rdata
);

    // STORAGE
    reg [DATA_W-1:0] mem [0:DEPTH-1];

    always @(posedge clk) begin
        if (en) begin
            if (we) begin
                mem[addr] <= wdata;
            end else begin
                rdata <= mem[addr];
            end
        end
    end

endmodule
