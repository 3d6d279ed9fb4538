// Proxy row builder that sums the 2x2 quads of each row pair into proxy words.
module stn_me_proxy #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32,
    parameter ROWS             = 2,     // proxy rows held, one RAM each
    parameter ATTR_W           = 1      // row attribute bits, ORed over the row
) (
    clk,
    rst_n,
    regs_flush,
    band_pair_valid,
    band_pair_data,
    band_pair_eol,
    band_pair_attr,
    me_rows,
    me_busy,
    me_wr_req,
    me_wr_addr,
    me_wr_data,
    me_row_attr
);

    `include "stn_defs.vh"

    localparam PAIR_W = 2 * ENTRY_W;
    localparam PWORD_W = PROXY_ENTRY * PROXY_W;
    localparam SLOT_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam integer SLOT_LAST_I = ROWS - 1;
    localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_I[SLOT_W-1:0];

    input wire clk;
    input wire rst_n;
    input wire regs_flush;  // clears the row count, tie low when unused
    input wire band_pair_valid;
    input wire [PAIR_W-1:0] band_pair_data;
    input wire band_pair_eol;
    input wire [ATTR_W-1:0] band_pair_attr;
    output reg [CNT_W-1:0] me_rows;  // complete rows since reset or flush
    output wire me_busy;  // an entry in the write stage, not yet counted
    output wire [ROWS-1:0] me_wr_req;
    output wire [RING_AW-1:0] me_wr_addr;
    output wire [PWORD_W-1:0] me_wr_data;
    output wire [ROWS*ATTR_W-1:0] me_row_attr;

    // QUAD SUMS
    wire [ENTRY_W-1:0] even_entry = band_pair_data[ENTRY_W-1:0];
    wire [ENTRY_W-1:0] odd_entry = band_pair_data[PAIR_W-1:ENTRY_W];
    reg [PWORD_W-1:0] me_quad_sum;

    integer i;
    always @(*) begin
        for (i = 0; i < PROXY_ENTRY; i = i + 1) begin
            me_quad_sum[i*PROXY_W+:PROXY_W] =
                {2'b00, even_entry[(2*i)*PIX_W+:PIX_W]} +
                {2'b00, even_entry[(2*i+1)*PIX_W+:PIX_W]} +
                {2'b00, odd_entry[(2*i)*PIX_W+:PIX_W]} +
                {2'b00, odd_entry[(2*i+1)*PIX_W+:PIX_W]};
        end
    end

    // WRITE STAGE
    reg               me_valid_s1;
    reg               me_eol_s1;
    reg [ ATTR_W-1:0] me_attr_s1;
    reg [PWORD_W-1:0] me_sum_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_valid_s1 <= 1'b0;
            me_eol_s1   <= 1'b0;
            me_attr_s1  <= {ATTR_W{1'b0}};
        end else begin
            me_valid_s1 <= band_pair_valid;
            me_eol_s1   <= band_pair_valid && band_pair_eol;
            me_attr_s1  <= band_pair_valid ? band_pair_attr : {ATTR_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (band_pair_valid) begin
            me_sum_s1 <= me_quad_sum;
        end
    end

    // ROW POINTERS
    reg  [     SLOT_W-1:0] me_slot;
    reg  [    RING_AW-1:0] me_word;
    reg  [     ATTR_W-1:0] me_attr_acc;
    reg  [ROWS*ATTR_W-1:0] me_attr_q;

    wire [     ATTR_W-1:0] attr_row = me_attr_acc | me_attr_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_slot     <= {SLOT_W{1'b0}};
            me_word     <= {RING_AW{1'b0}};
            me_rows     <= {CNT_W{1'b0}};
            me_attr_acc <= {ATTR_W{1'b0}};
            me_attr_q   <= {(ROWS * ATTR_W) {1'b0}};
        end else if (regs_flush) begin
            me_slot     <= {SLOT_W{1'b0}};
            me_word     <= {RING_AW{1'b0}};
            me_rows     <= {CNT_W{1'b0}};
            me_attr_acc <= {ATTR_W{1'b0}};
            me_attr_q   <= {(ROWS * ATTR_W) {1'b0}};
        end else if (me_valid_s1) begin
            if (me_eol_s1) begin
                me_word <= {RING_AW{1'b0}};
                me_slot <= (me_slot == SLOT_LAST) ? {SLOT_W{1'b0}} : me_slot + 1'b1;
                me_rows <= me_rows + 1'b1;
                me_attr_acc <= {ATTR_W{1'b0}};
                me_attr_q[me_slot*ATTR_W+:ATTR_W] <= attr_row;
            end else begin
                me_word     <= me_word + 1'b1;
                me_attr_acc <= attr_row;
            end
        end
    end

    // RAM WRITE PORT
    genvar s;
    generate
        for (s = 0; s < ROWS; s = s + 1) begin : g_req
            assign me_wr_req[s] = me_valid_s1 && (me_slot == s);
        end
    endgenerate

    assign me_busy     = me_valid_s1;
    assign me_wr_addr  = me_word;
    assign me_wr_data  = me_sum_s1;
    assign me_row_attr = me_attr_q;

endmodule
