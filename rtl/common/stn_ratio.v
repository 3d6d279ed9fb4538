// Difference over sigma, the product with the reciprocal and a rounded shift.
module stn_ratio (
    input  wire        clk,
    input  wire [11:0] d,
    input  wire [17:0] rcp,
    input  wire [ 4:0] msb,
    output reg  [22:0] v
);

    localparam DIFF_W = 12;
    localparam RCP_W = 18;
    localparam MSB_W = 5;
    localparam RATIO_W = 23;
    localparam PROD_W = DIFF_W + RCP_W;
    localparam SHIFT_W = MSB_W + 1;
    localparam [SHIFT_W-1:0] PRE_SHIFT = 2;

    // PRODUCT
    reg [PROD_W-1:0] prod_s1;
    reg [ MSB_W-1:0] msb_s1;

    always @(posedge clk) begin
        prod_s1 <= d * rcp;
        msb_s1  <= msb;
    end

    // ROUND AND SHIFT
    // (p + 2^(n-1)) >> n is taken as ((p >> (n-1)) + 1) >> 1 with n = msb + 3
    wire [SHIFT_W-1:0] shift = {1'b0, msb_s1} + PRE_SHIFT;
    wire [ PROD_W-1:0] halved = prod_s1 >> shift;

    // Bits above RATIO_W are dropped. A sigma of at least 16 keeps the ratio
    // below 2^22.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [   PROD_W:0] rounded = {1'b0, halved} + 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        v <= rounded[RATIO_W:1];
    end

endmodule
