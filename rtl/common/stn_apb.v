// APB4 completer access: word decode, byte strobes, and the response of a register file.
module stn_apb (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    word,
    write_en,
    wmask,
    read_data,
    read_mapped
);

    `include "stn_consts.vh"

    localparam WORD_AW = APB_AW - 2;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire psel;
    input wire penable;
    input wire pwrite;
    // Byte offsets within a word are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [APB_AW-1:0] paddr;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [3:0] pstrb;
    // APB protection attributes carry no meaning for these blocks.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] pprot;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] prdata;
    output wire pready;
    output wire pslverr;
    output wire [WORD_AW-1:0] word;
    output wire write_en;  // access phase of a write
    output wire [31:0] wmask;  // pstrb widened to bits
    input wire [31:0] read_data;  // value of the addressed word
    input wire read_mapped;  // the addressed word exists

    // DECODE
    wire access = psel && penable;
    wire setup = psel && !penable;

    assign word     = paddr[APB_AW-1:2];
    assign write_en = access && pwrite;
    assign wmask    = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

    // Every access ends in its second cycle, so pready is the synchronized
    // reset and stays low only while the block is in reset.
    assign pready   = rst_n;

    // RESPONSE
    // Read data and the error are captured in the setup cycle and held for
    // the access cycle. A write to an unmapped word gets the error too.
    reg [31:0] prdata_q;
    reg slverr_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            prdata_q <= 32'd0;
            slverr_q <= 1'b0;
        end else if (setup) begin
            prdata_q <= read_data;
            slverr_q <= !read_mapped;
        end
    end

    assign prdata  = prdata_q;
    assign pslverr = slverr_q && access;

endmodule
