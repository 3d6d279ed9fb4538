// Single-port RAM wrapper, one access per clock, read data one clock after the address.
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
    output wire [DATA_W-1:0] rdata
);

    // MACRO SELECTION
    localparam BITS = DATA_W * DEPTH;
    localparam USE_MACRO = (BITS > 4096);
    localparam KIND_64 = 0;  // fakeram7_64x256
    localparam KIND_256 = 1;  // fakeram7_256x256
    localparam KIND_2048 = 2;  // fakeram7_2048x39
    localparam KIND = (DEPTH <= 64) ? KIND_64 : ((DATA_W <= 39) && (DEPTH > 256)) ? KIND_2048 : KIND_256;
    localparam MACRO_D = (KIND == KIND_64) ? 64 : (KIND == KIND_256) ? 256 : 2048;
    localparam MACRO_W = (KIND == KIND_2048) ? 39 : 256;
    localparam MACRO_AW = $clog2(MACRO_D);
    localparam TILE_ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam TILE_COLS = (DATA_W + MACRO_W - 1) / MACRO_W;
    localparam ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam PAD_W = TILE_COLS * MACRO_W;

    generate
        if (!USE_MACRO) begin : g_flops
            reg [DATA_W-1:0] mem[0:DEPTH-1];
            reg [DATA_W-1:0] rdata_q;

            always @(posedge clk) begin
                if (en) begin
                    if (we) begin
                        mem[addr] <= wdata;
                    end else begin
                        rdata_q <= mem[addr];
                    end
                end
            end

            assign rdata = rdata_q;
        end else begin : g_macro
            wire [ MACRO_AW-1:0] tile_addr;
            wire [ROW_SEL_W-1:0] tile_row;
            wire [    PAD_W-1:0] wdata_pad = {{(PAD_W - DATA_W) {1'b0}}, wdata};
            wire [    PAD_W-1:0] row_rdata                                      [0:TILE_ROWS-1];

            if (TILE_ROWS > 1) begin : g_row_sel
                assign tile_addr = addr[MACRO_AW-1:0];
                assign tile_row  = addr[ADDR_W-1:MACRO_AW];
            end else if (ADDR_W < MACRO_AW) begin : g_short_addr
                assign tile_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
                assign tile_row  = {ROW_SEL_W{1'b0}};
            end else begin : g_one_row
                assign tile_addr = addr[MACRO_AW-1:0];
                assign tile_row  = {ROW_SEL_W{1'b0}};
            end

            genvar row;
            genvar col;
            for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
                wire row_ce = en && (tile_row == row);
                for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
                    if (KIND == KIND_64) begin : g_m64
                        fakeram7_64x256 u_macro (
                            .clk    (clk),
                            .ce_in  (row_ce),
                            .we_in  (we),
                            .addr_in(tile_addr),
                            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
                            .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
                        );
                    end else if (KIND == KIND_256) begin : g_m256
                        fakeram7_256x256 u_macro (
                            .clk    (clk),
                            .ce_in  (row_ce),
                            .we_in  (we),
                            .addr_in(tile_addr),
                            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
                            .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
                        );
                    end else begin : g_m2048
                        fakeram7_2048x39 u_macro (
                            .clk    (clk),
                            .ce_in  (row_ce),
                            .we_in  (we),
                            .addr_in(tile_addr),
                            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
                            .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
                        );
                    end
                end
            end

            // Macro columns past DATA_W are padding and never read.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [PAD_W-1:0] rdata_pad;
            /* verilator lint_on UNUSEDSIGNAL */

            if (TILE_ROWS > 1) begin : g_row_mux
                reg [ROW_SEL_W-1:0] tile_row_q;

                // Read data returns a clock after the address, so the row select is registered.
                always @(posedge clk) begin
                    if (en && !we) begin
                        tile_row_q <= tile_row;
                    end
                end

                assign rdata_pad = row_rdata[tile_row_q];
            end else begin : g_row_one
                assign rdata_pad = row_rdata[0];
            end
            assign rdata = rdata_pad[DATA_W-1:0];
        end
    endgenerate

endmodule
