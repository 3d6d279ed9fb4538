// Bad-row map of both reference buffers, one bit per row, in a single-port RAM.
module stn_wr_badmap #(
    parameter MAX_HEIGHT = 4096
) (
    clk,
    rst_n,
    flag_valid,
    flag_ready,
    flag_buf,
    flag_row,
    flag_value,
    err_valid,
    err_grant,
    err_buf,
    err_row,
    rd_bad_req,
    rd_bad_buf,
    rd_bad_row,
    wr_bad_ack,
    wr_bad_bit
);

    `include "stn_consts.vh"

    localparam ROW_AW = $clog2(MAX_HEIGHT);
    // Words of 256 rows fill one fakeram7_64x256 at MAX_HEIGHT 4096, the smallest macro.
    localparam BIT_W = (ROW_AW > 8) ? 8 : ROW_AW - 1;
    localparam WORD_BITS = 1 << BIT_W;  // rows per RAM word
    localparam MAP_AW = 1 + ROW_AW - BIT_W;  // {buffer, row / WORD_BITS}
    localparam MAP_DEPTH = 1 << MAP_AW;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire flag_valid;
    output wire flag_ready;
    input wire flag_buf;
    input wire [HEIGHT_W-1:0] flag_row;
    input wire flag_value;
    input wire err_valid;
    output wire err_grant;
    input wire err_buf;
    input wire [HEIGHT_W-1:0] err_row;
    input wire rd_bad_req;
    input wire rd_bad_buf;
    input wire [HEIGHT_W-1:0] rd_bad_row;
    output wire wr_bad_ack;
    output wire wr_bad_bit;

    // PENDING ROW FLAG
    reg flag_pend;
    reg [MAP_AW-1:0] flag_addr;
    reg [BIT_W-1:0] flag_bit;
    reg flag_val;

    // WRITE-BACK HALF OF A READ-MODIFY-WRITE
    reg back_pend;
    reg [MAP_AW-1:0] back_addr;
    reg [BIT_W-1:0] back_bit;
    reg back_val;

    // QUERY IN FLIGHT
    reg query_wait;
    reg [BIT_W-1:0] query_bit;

    // Only rows below MAX_HEIGHT exist, so the upper row bits are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HEIGHT_W-1:0] flag_row_w = flag_row;
    wire [HEIGHT_W-1:0] err_row_w = err_row;
    wire [HEIGHT_W-1:0] query_row_w = rd_bad_row;
    /* verilator lint_on UNUSEDSIGNAL */

    // ARBITER
    // The write-back of a read-modify-write always takes the clock after its read, so
    // no other access can slip between the two. Row flags go ahead of write errors
    // because a row's error can only follow its own flag.
    wire op_back = back_pend;
    wire op_flag = !back_pend && flag_pend;
    wire op_err = !back_pend && !flag_pend && err_valid;
    wire op_query = !back_pend && !flag_pend && !err_valid && rd_bad_req && !query_wait;

    wire [MAP_AW-1:0] err_addr = {err_buf, err_row_w[ROW_AW-1:BIT_W]};
    wire [MAP_AW-1:0] query_addr = {rd_bad_buf, query_row_w[ROW_AW-1:BIT_W]};

    wire ram_en = op_back || op_flag || op_err || op_query;
    wire [MAP_AW-1:0] ram_addr = op_back ? back_addr : op_flag ? flag_addr : op_err ? err_addr : query_addr;
    wire [WORD_BITS-1:0] ram_rdata;
    reg [WORD_BITS-1:0] ram_wdata;

    integer bit_index;
    always @(*) begin
        ram_wdata = ram_rdata;
        for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin
            if (back_bit == bit_index[BIT_W-1:0]) begin
                ram_wdata[bit_index] = back_val;
            end
        end
    end

    stn_ram_sp #(
        .DATA_W(WORD_BITS),
        .DEPTH (MAP_DEPTH)
    ) u_map (
        .clk  (clk),
        .en   (ram_en),
        .we   (op_back),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flag_pend  <= 1'b0;
            flag_addr  <= {MAP_AW{1'b0}};
            flag_bit   <= {BIT_W{1'b0}};
            flag_val   <= 1'b0;
            back_pend  <= 1'b0;
            back_addr  <= {MAP_AW{1'b0}};
            back_bit   <= {BIT_W{1'b0}};
            back_val   <= 1'b0;
            query_wait <= 1'b0;
            query_bit  <= {BIT_W{1'b0}};
        end else begin
            if (flag_valid) begin
                flag_pend <= 1'b1;
                flag_addr <= {flag_buf, flag_row_w[ROW_AW-1:BIT_W]};
                flag_bit  <= flag_row_w[BIT_W-1:0];
                flag_val  <= flag_value;
            end else if (op_flag) begin
                flag_pend <= 1'b0;
            end

            back_pend <= op_flag || op_err;
            if (op_flag) begin
                back_addr <= flag_addr;
                back_bit  <= flag_bit;
                back_val  <= flag_val;
            end else if (op_err) begin
                back_addr <= err_addr;
                back_bit  <= err_row_w[BIT_W-1:0];
                back_val  <= 1'b1;
            end

            query_wait <= op_query;
            if (op_query) begin
                query_bit <= query_row_w[BIT_W-1:0];
            end
        end
    end

    assign flag_ready = !flag_pend;
    assign err_grant  = op_err;
    assign wr_bad_ack = query_wait;
    assign wr_bad_bit = ram_rdata[query_bit];

endmodule
