// Writeback packer: output beats into 128-bit words and write bursts.
module stn_wr_pack #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    in_ctx,
    in_sof,
    in_eol,
    in_eof,
    in_flag,
    ctx_stride,
    ctx_base,
    ctx_buf,
    word_valid,
    word_ready,
    word_data,
    desc_valid,
    desc_ready,
    desc_addr,
    desc_len,
    desc_ctx,
    desc_buf,
    desc_row,
    desc_row_end,
    desc_frame_end,
    flag_valid,
    flag_ready,
    flag_buf,
    flag_row,
    flag_value
);

    `include "stn_defs.vh"

    localparam BA_W = ADDR_WIDTH - 4;
    localparam UNIT_SH = (PPC % 4 == 0) ? 4 : (PPC % 2 == 0) ? 3 : 2;
    localparam UNIT = 1 << UNIT_SH;
    localparam ACC_W = AXI_DW + BEAT_W;
    localparam WORD_U = AXI_DW / UNIT;
    localparam BEAT_U = BEAT_W / UNIT;
    localparam FU_W = $clog2(ACC_W / UNIT + 1);
    localparam INS_W = FU_W + UNIT_SH;
    localparam PAGE_SH = 8;  // beats in a 4 KB page, log2

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire in_valid;
    output wire in_ready;
    input wire [BEAT_W-1:0] in_data;
    input wire in_ctx;
    input wire in_sof;
    input wire in_eol;
    input wire in_eof;
    input wire in_flag;
    input wire [NUM_CTX*STRIDE_W-1:0] ctx_stride;
    input wire [NUM_CTX*BA_W-1:0] ctx_base;
    input wire [NUM_CTX-1:0] ctx_buf;
    output wire word_valid;
    input wire word_ready;
    output wire [AXI_DW-1:0] word_data;
    output wire desc_valid;
    input wire desc_ready;
    output wire [BA_W-1:0] desc_addr;
    output wire [3:0] desc_len;
    output wire desc_ctx;
    output wire desc_buf;
    output wire [HEIGHT_W-1:0] desc_row;
    output wire desc_row_end;
    output wire desc_frame_end;
    output wire flag_valid;
    input wire flag_ready;
    output wire flag_buf;
    output wire [HEIGHT_W-1:0] flag_row;
    output wire flag_value;

    // STATE
    reg [ACC_W-1:0] acc;
    reg [FU_W-1:0] fill;  // valid bits of acc, in units
    reg tail;  // the row's last beat is in acc
    reg tail_eof;
    reg row_start;  // next beat opens a row
    reg row_ctx;
    reg row_buf;
    reg [HEIGHT_W-1:0] row_y;
    reg [BA_W-1:0] row_base;
    reg [STRIDE_W-1:0] frame_stride;
    reg [BA_W-1:0] next_addr;
    reg [BA_W-1:0] burst_addr;
    reg [3:0] burst_count;

    // WORD OUT
    wire have_word = (fill >= WORD_U[FU_W-1:0]);
    wire last_word = tail && (fill <= WORD_U[FU_W-1:0]);
    wire page_end = (next_addr[PAGE_SH-1:0] == {PAGE_SH{1'b1}});
    wire burst_end = last_word || (burst_count == 4'd15) || page_end;
    wire emit = (have_word || tail) && word_ready && (!burst_end || desc_ready);
    wire last_emit = emit && last_word;

    wire [FU_W-1:0] fill_left = last_emit ? {FU_W{1'b0}} : emit ? (fill - WORD_U[FU_W-1:0]) : fill;

    // BEAT IN
    // A beat of the next row is taken only in the clock that sends the last word of
    // the current row, so a word never mixes two rows.
    wire room = (fill_left <= WORD_U[FU_W-1:0]);
    wire absorb = in_valid && (!tail || last_emit) && room && (!row_start || flag_ready);
    wire open_row = absorb && row_start;

    wire [INS_W-1:0] insert_at = {fill_left, {UNIT_SH{1'b0}}};
    wire [ACC_W-1:0] acc_kept = last_emit ? {ACC_W{1'b0}} : emit ? (acc >> AXI_DW) : acc;
    wire [ACC_W-1:0] acc_beat = {{AXI_DW{1'b0}}, in_data} << insert_at;

    // NEW ROW
    wire new_buf = in_sof ? ctx_buf[in_ctx] : row_buf;
    wire [HEIGHT_W-1:0] new_y = in_sof ? {HEIGHT_W{1'b0}} : (row_y + 1'b1);
    wire [STRIDE_W-1:0] new_stride = in_sof ? ctx_stride[in_ctx*STRIDE_W+:STRIDE_W] : frame_stride;
    wire [BA_W-1:0]    new_base = in_sof ? ctx_base[in_ctx*BA_W+:BA_W] :
                                  (row_base + {{(BA_W - STRIDE_W) {1'b0}}, frame_stride});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            acc       <= {ACC_W{1'b0}};
            fill      <= {FU_W{1'b0}};
            tail      <= 1'b0;
            tail_eof  <= 1'b0;
            row_start <= 1'b1;
        end else begin
            acc  <= acc_kept | (absorb ? acc_beat : {ACC_W{1'b0}});
            fill <= fill_left + (absorb ? BEAT_U[FU_W-1:0] : {FU_W{1'b0}});
            if (absorb && in_eol) begin
                tail     <= 1'b1;
                tail_eof <= in_eof;
            end else if (last_emit) begin
                tail <= 1'b0;
            end
            if (absorb) begin
                row_start <= in_eol;
            end
        end
    end

    // ROW AND BURST ADDRESS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_ctx      <= 1'b0;
            row_buf      <= 1'b0;
            row_y        <= {HEIGHT_W{1'b0}};
            row_base     <= {BA_W{1'b0}};
            frame_stride <= {STRIDE_W{1'b0}};
            next_addr    <= {BA_W{1'b0}};
            burst_addr   <= {BA_W{1'b0}};
            burst_count  <= 4'd0;
        end else if (open_row) begin
            row_ctx      <= in_sof ? in_ctx : row_ctx;
            row_buf      <= new_buf;
            row_y        <= new_y;
            row_base     <= new_base;
            frame_stride <= new_stride;
            next_addr    <= new_base;
            burst_addr   <= new_base;
            burst_count  <= 4'd0;
        end else if (emit) begin
            next_addr <= next_addr + 1'b1;
            if (burst_end) begin
                burst_addr  <= next_addr + 1'b1;
                burst_count <= 4'd0;
            end else begin
                burst_count <= burst_count + 1'b1;
            end
        end
    end

    // OUTPUTS
    assign in_ready       = absorb;
    assign word_valid     = emit;
    assign word_data      = acc[AXI_DW-1:0];
    assign desc_valid     = emit && burst_end;
    assign desc_addr      = burst_addr;
    assign desc_len       = burst_count;
    assign desc_ctx       = row_ctx;
    assign desc_buf       = row_buf;
    assign desc_row       = row_y;
    assign desc_row_end   = last_word;
    assign desc_frame_end = last_word && tail_eof;
    assign flag_valid     = open_row;
    assign flag_buf       = new_buf;
    assign flag_row       = new_y;
    assign flag_value     = in_flag;

endmodule
