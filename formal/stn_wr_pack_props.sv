module stn_wr_pack_props #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_ctx,
    in_sof,
    in_eol,
    in_eof,
    in_flag,
    ctx_stride,
    ctx_base,
    ctx_buf,
    word_ready,
    desc_ready,
    flag_ready
);

    `include "stn_defs.vh"

    localparam BA_W = ADDR_WIDTH - 4;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [BEAT_W-1:0] in_data;
    input wire in_ctx;
    input wire in_sof;
    input wire in_eol;
    input wire in_eof;
    input wire in_flag;
    input wire [NUM_CTX*STRIDE_W-1:0] ctx_stride;
    input wire [NUM_CTX*BA_W-1:0] ctx_base;
    input wire [NUM_CTX-1:0] ctx_buf;
    input wire word_ready;
    input wire desc_ready;
    input wire flag_ready;

    wire in_ready;
    wire word_valid;
    wire [AXI_DW-1:0] word_data;
    wire desc_valid;
    wire [BA_W-1:0] desc_addr;
    wire [3:0] desc_len;
    wire desc_ctx;
    wire desc_buf;
    wire [HEIGHT_W-1:0] desc_row;
    wire desc_row_end;
    wire desc_frame_end;
    wire flag_valid;
    wire flag_buf;
    wire [HEIGHT_W-1:0] flag_row;
    wire flag_value;

    stn_wr_pack #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (in_valid),
        .in_ready      (in_ready),
        .in_data       (in_data),
        .in_ctx        (in_ctx),
        .in_sof        (in_sof),
        .in_eol        (in_eol),
        .in_eof        (in_eof),
        .in_flag       (in_flag),
        .ctx_stride    (ctx_stride),
        .ctx_base      (ctx_base),
        .ctx_buf       (ctx_buf),
        .word_valid    (word_valid),
        .word_ready    (word_ready),
        .word_data     (word_data),
        .desc_valid    (desc_valid),
        .desc_ready    (desc_ready),
        .desc_addr     (desc_addr),
        .desc_len      (desc_len),
        .desc_ctx      (desc_ctx),
        .desc_buf      (desc_buf),
        .desc_row      (desc_row),
        .desc_row_end  (desc_row_end),
        .desc_frame_end(desc_frame_end),
        .flag_valid    (flag_valid),
        .flag_ready    (flag_ready),
        .flag_buf      (flag_buf),
        .flag_row      (flag_row),
        .flag_value    (flag_value)
    );

    // RESET
    reg started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
    end

    // BURST BOOKKEEPING
    reg [4:0] burst_words;  // words of the open burst, sent before this clock
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            burst_words <= 5'd0;
        end else if (desc_valid) begin
            burst_words <= 5'd0;
        end else if (word_valid) begin
            burst_words <= burst_words + 1'b1;
        end
    end

    wire [BA_W-1:0] burst_end = u_dut.burst_addr + u_dut.burst_count;

    // ASSERTIONS
    always @(posedge clk) begin
        if (rst_n) begin
            // handshakes
            if (word_valid) begin
                assert (word_ready);
            end
            if (desc_valid) begin
                assert (word_valid && desc_ready);
            end
            if (flag_valid) begin
                assert (flag_ready);
            end
            if (in_ready) begin
                assert (in_valid);
            end

            // packer state
            assert (u_dut.fill <= u_dut.WORD_U + u_dut.BEAT_U);
            if (u_dut.tail) begin
                assert (u_dut.row_start);
            end
            if (u_dut.row_start && !u_dut.tail) begin
                assert (u_dut.fill == 0);
                assert (u_dut.burst_count == 4'd0);
            end

            // burst length and 4 KB pages
            assert (burst_words <= 5'd15);
            assert ({1'b0, u_dut.burst_count} == burst_words);
            assert (burst_end == u_dut.next_addr);
            assert ({1'b0, u_dut.burst_addr[7:0]} + u_dut.burst_count <= 9'd255);
            if (desc_valid) begin
                assert ({1'b0, desc_len} == burst_words);
                assert ({1'b0, desc_addr[7:0]} + desc_len <= 9'd255);
            end
            if (word_valid && !desc_valid) begin
                assert (burst_words < 5'd15);
            end
            if (desc_frame_end) begin
                assert (desc_row_end);
            end

            // reachability
            cover (desc_valid && (desc_len == 4'd1) && !desc_row_end);
            cover (desc_valid && desc_row_end && (desc_len == 4'd1));
        end
    end

endmodule
