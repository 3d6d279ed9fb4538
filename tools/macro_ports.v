// Port-only declarations of the ASAP7 fakeram macros, read as black boxes by the design check.
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [5:0]   addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
endmodule

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [7:0]   addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
endmodule

module fakeram7_2048x39 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [10:0]  addr_in,
    input  wire [38:0]  wd_in,
    output wire [38:0]  rd_out
);
endmodule
