// Row RAM bank of one band ring, with the pair read that pairs an odd row with the row before it.
module stn_band_rows #(
    parameter ROWS   = 16,
    parameter DATA_W = 192,
    parameter DEPTH  = 256,
    parameter TAG_W  = 1
) (
    clk,
    rst_n,
    wr_valid,
    wr_odd,
    wr_slot,
    wr_addr,
    wr_data,
    wr_tag,
    walk_req,
    walk_addr,
    rdata,
    wr_req,
    pair_req,
    pair_valid,
    pair_data,
    pair_tag
);

    localparam SLOT_W = $clog2(ROWS);
    localparam ADDR_W = $clog2(DEPTH);
    localparam integer LAST_SLOT_I = ROWS - 1;
    localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_I[SLOT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire wr_valid;
    input wire wr_odd;
    input wire [SLOT_W-1:0] wr_slot;
    input wire [ADDR_W-1:0] wr_addr;
    input wire [DATA_W-1:0] wr_data;
    input wire [TAG_W-1:0] wr_tag;  // carried to the pair
    input wire [ROWS-1:0] walk_req;
    input wire [ADDR_W-1:0] walk_addr;
    output wire [ROWS*DATA_W-1:0] rdata;
    output wire [ROWS-1:0] wr_req;
    output wire [ROWS-1:0] pair_req;
    output wire pair_valid;
    output wire [2*DATA_W-1:0] pair_data;
    output wire [TAG_W-1:0] pair_tag;

    wire [SLOT_W-1:0] pair_slot = (wr_slot == {SLOT_W{1'b0}}) ? LAST_SLOT : wr_slot - 1'b1;

    // ROW RAMS
    genvar row;
    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            assign wr_req[row]   = wr_valid && (wr_slot == row);
            assign pair_req[row] = wr_valid && wr_odd && (pair_slot == row);

            wire ram_en = wr_req[row] || pair_req[row] || walk_req[row];
            wire [ADDR_W-1:0] ram_addr = (wr_req[row] || pair_req[row]) ? wr_addr : walk_addr;

            stn_ram_sp #(
                .DATA_W(DATA_W),
                .DEPTH (DEPTH)
            ) u_ram (
                .clk  (clk),
                .en   (ram_en),
                .we   (wr_req[row]),
                .addr (ram_addr),
                .wdata(wr_data),
                .rdata(rdata[row*DATA_W+:DATA_W])
            );
        end
    endgenerate

    // PAIR OUTPUT
    reg              valid_s2;
    reg [ TAG_W-1:0] tag_s2;
    reg [SLOT_W-1:0] slot_s2;
    reg [DATA_W-1:0] odd_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s2 <= 1'b0;
            tag_s2   <= {TAG_W{1'b0}};
            slot_s2  <= {SLOT_W{1'b0}};
        end else begin
            valid_s2 <= wr_valid && wr_odd;
            if (wr_valid && wr_odd) begin
                tag_s2  <= wr_tag;
                slot_s2 <= pair_slot;
            end
        end
    end

    always @(posedge clk) begin
        if (wr_valid && wr_odd) begin
            odd_s2 <= wr_data;
        end
    end

    // The ring size need not be a power of two, so the even row is picked by a one-hot select.
    reg     [DATA_W-1:0] even_s2;
    integer              slot;

    always @* begin
        even_s2 = {DATA_W{1'b0}};
        for (slot = 0; slot < ROWS; slot = slot + 1) begin
            even_s2 = even_s2 | ({DATA_W{slot_s2 == slot[SLOT_W-1:0]}} & rdata[slot*DATA_W+:DATA_W]);
        end
    end

    assign pair_valid = valid_s2;
    assign pair_data  = {odd_s2, even_s2};
    assign pair_tag   = tag_s2;

endmodule
