// Synchronous FIFO whose writes are reserved ahead by credits, stored in column slices.
module stn_credit_fifo #(
    parameter DATA_W         = 32,
    parameter DEPTH          = 16,
    parameter MAX_ARRAY_BITS = 4096,
    parameter LEVEL_W        = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_reserve,  // one entry reserved for a later write
    output reg                in_credit,   // an entry can be reserved this clock
    input  wire               in_valid,
    input  wire [ DATA_W-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [ DATA_W-1:0] out_data,
    output reg  [LEVEL_W-1:0] level,       // entries filled
    output reg  [LEVEL_W-1:0] free_count   // entries neither filled nor reserved
);

    localparam SLICE_MAX = MAX_ARRAY_BITS / DEPTH;
    localparam SLICE_W = (SLICE_MAX < DATA_W) ? SLICE_MAX : DATA_W;
    localparam SLICES = (DATA_W + SLICE_W - 1) / SLICE_W;

    localparam [LEVEL_W-1:0] FREE_ALL = DEPTH;
    localparam [LEVEL_W-1:0] ONE = 1;

    wire push = in_valid;
    wire pop = out_valid && out_ready;

    assign out_valid = (level != {LEVEL_W{1'b0}});

    // POINTERS
    // Both pointers are one-hot, so every index is in range whatever the depth.
    reg [DEPTH-1:0] wr_sel;
    reg [DEPTH-1:0] rd_sel;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_sel <= {{(DEPTH - 1) {1'b0}}, 1'b1};
            rd_sel <= {{(DEPTH - 1) {1'b0}}, 1'b1};
            level  <= {LEVEL_W{1'b0}};
        end else begin
            if (push) begin
                wr_sel <= {wr_sel[DEPTH-2:0], wr_sel[DEPTH-1]};
            end
            if (pop) begin
                rd_sel <= {rd_sel[DEPTH-2:0], rd_sel[DEPTH-1]};
            end
            if (push && !pop) begin
                level <= level + ONE;
            end else if (pop && !push) begin
                level <= level - ONE;
            end
        end
    end

    // CREDITS
    wire [LEVEL_W-1:0] free_next = free_count - (in_reserve ? ONE : {LEVEL_W{1'b0}}) + (pop ? ONE : {LEVEL_W{1'b0}});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            free_count <= FREE_ALL;
            in_credit  <= 1'b0;
        end else begin
            free_count <= free_next;
            in_credit  <= (free_next != {LEVEL_W{1'b0}});
        end
    end

    // STORAGE
    genvar slice;
    generate
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
            localparam LSB = slice * SLICE_W;
            localparam W = (DATA_W - LSB < SLICE_W) ? DATA_W - LSB : SLICE_W;

            reg     [W-1:0] mem      [0:DEPTH-1];
            reg     [W-1:0] head;

            integer         wr_entry;
            integer         rd_entry;

            always @(posedge clk) begin
                for (wr_entry = 0; wr_entry < DEPTH; wr_entry = wr_entry + 1) begin
                    if (push && wr_sel[wr_entry]) begin
                        mem[wr_entry] <= in_data[LSB+:W];
                    end
                end
            end

            always @* begin
                head = {W{1'b0}};
                for (rd_entry = 0; rd_entry < DEPTH; rd_entry = rd_entry + 1) begin
                    head = head | ({W{rd_sel[rd_entry]}} & mem[rd_entry]);
                end
            end

            assign out_data[LSB+:W] = head;
        end
    endgenerate

endmodule
