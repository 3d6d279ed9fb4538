// Reciprocal of a positive integer, normalized mantissa and table interpolation.
module stn_recip #(
    parameter IN_W = 16
) (
    input  wire            clk,
    input  wire [IN_W-1:0] x,
    output reg  [    17:0] rcp,
    output reg  [     4:0] msb
);

    localparam RCP_W = 18;
    localparam MSB_W = 5;
    localparam MANT_W = 16;
    localparam WIDE_W = IN_W + MANT_W - 1;
    localparam INDEX_W = 7;
    localparam FRAC_W = 8;
    localparam STEP_W = 10;
    localparam ROM_AW = 8;
    localparam PROD_W = STEP_W + FRAC_W;
    localparam [PROD_W-1:0] ROUND = 1 << (FRAC_W - 1);

    // NORMALIZE
    reg [MSB_W-1:0] top_bit;
    integer bit_index;

    always @(*) begin
        top_bit = {MSB_W{1'b0}};
        for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
            if (x[bit_index]) begin
                top_bit = bit_index[MSB_W-1:0];
            end
        end
    end

    // x << (15 - e) and x >> (e - 15) are both {x, 15 zeros} >> e. The leading
    // one and everything above it are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [WIDE_W-1:0] wide = {x, {(MANT_W - 1) {1'b0}}} >> top_bit;
    /* verilator lint_on UNUSEDSIGNAL */

    reg  [MANT_W-2:0] mant_s1;
    reg  [ MSB_W-1:0] msb_s1;

    always @(posedge clk) begin
        mant_s1 <= wide[MANT_W-2:0];
        msb_s1  <= top_bit;
    end

    // TABLE
    wire [INDEX_W-1:0] slot = mant_s1[MANT_W-2:FRAC_W];
    wire [ ROM_AW-1:0] addr_lo = {1'b0, slot};
    wire [ ROM_AW-1:0] addr_hi = addr_lo + 1'b1;
    wire [  RCP_W-1:0] knot_lo;
    wire [  RCP_W-1:0] knot_hi;
    // Only STEP_W bits are kept because no table step exceeds 1016.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  RCP_W-1:0] knot_step = knot_lo - knot_hi;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_rcp_rom u_rom_lo (
        .addr(addr_lo),
        .data(knot_lo)
    );

    stn_rcp_rom u_rom_hi (
        .addr(addr_hi),
        .data(knot_hi)
    );

    reg [ RCP_W-1:0] knot_s2;
    reg [STEP_W-1:0] step_s2;
    reg [FRAC_W-1:0] frac_s2;
    reg [ MSB_W-1:0] msb_s2;

    always @(posedge clk) begin
        knot_s2 <= knot_lo;
        step_s2 <= knot_step[STEP_W-1:0];
        frac_s2 <= mant_s1[FRAC_W-1:0];
        msb_s2  <= msb_s1;
    end

    // INTERPOLATE
    wire [PROD_W-1:0] drop = step_s2 * frac_s2 + ROUND;

    always @(posedge clk) begin
        rcp <= knot_s2 - (drop >> FRAC_W);
        msb <= msb_s2;
    end

endmodule
