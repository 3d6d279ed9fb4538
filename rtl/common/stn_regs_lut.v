// One lookup table of a register file, one APB word per entry with byte strobes.
module stn_regs_lut #(
    parameter ENTRIES = 17,
    parameter WIDTH   = 8,
    parameter FIRST   = 64,  // word address of entry 0
    parameter LIMIT   = 0    // largest stored value, 0 for none
) (
    clk,
    rst_n,
    write_en,
    word,
    wdata,
    wmask,
    values,
    read_hit,
    read_data
);

    `include "stn_consts.vh"

    localparam WORD_AW = APB_AW - 2;
    localparam [WORD_AW-1:0] FIRST_WORD = FIRST[WORD_AW-1:0];
    localparam [WIDTH-1:0] CEILING = LIMIT[WIDTH-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire write_en;
    input wire [WORD_AW-1:0] word;
    input wire [WIDTH-1:0] wdata;
    input wire [WIDTH-1:0] wmask;
    output reg [ENTRIES*WIDTH-1:0] values;
    output reg read_hit;
    output reg [31:0] read_data;  // zero unless read_hit

    integer entry;

    // The ceiling applies to the value after the byte lanes are merged.
    function [WIDTH-1:0] limited;
        input [WIDTH-1:0] value;
        begin
            limited = ((LIMIT != 0) && (value > CEILING)) ? CEILING : value;
        end
    endfunction

    // WRITE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            values <= {(ENTRIES * WIDTH) {1'b0}};
        end else if (write_en) begin
            for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                if (word == FIRST_WORD + entry[WORD_AW-1:0]) begin
                    values[entry*WIDTH+:WIDTH] <= limited((values[entry*WIDTH+:WIDTH] & ~wmask) | (wdata & wmask));
                end
            end
        end
    end

    // READ
    always @(*) begin
        read_hit  = 1'b0;
        read_data = 32'd0;
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            if (word == FIRST_WORD + entry[WORD_AW-1:0]) begin
                read_hit  = 1'b1;
                read_data = {{(32 - WIDTH) {1'b0}}, values[entry*WIDTH+:WIDTH]};
            end
        end
    end

endmodule
