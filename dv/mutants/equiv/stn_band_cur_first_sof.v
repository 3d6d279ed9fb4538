// stn_band_cur fed as the ingress feeds it: the first beat after reset starts a frame.
module stn_band_cur_first_sof #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    ing_valid,
    band_ready,
    ing_data,
    ing_ctx,
    ing_sof,
    ing_eol,
    ing_flag,
    band_cp_valid,
    band_cp_data,
    band_cp_eol,
    band_cp_sof,
    band_cp_ctx,
    me_cp_done,
    cur_released,
    cur_release_ahead,
    cur_release_now,
    fq_room,
    fq_push,
    fq_push_ctx,
    fq_push_base,
    cur_rows_started,
    cur_rows_done,
    cur_cp_started,
    cur_row_open,
    cur_row_slot,
    cur_flags,
    cur_win_req,
    cur_win_addr,
    cur_rdata,
    cur_wr_req,
    cur_pair_req
);

    `include "stn_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire ing_valid;
    output wire band_ready;
    input wire [BEAT_W-1:0] ing_data;
    input wire ing_ctx;
    input wire ing_sof;
    input wire ing_eol;
    input wire ing_flag;
    output wire band_cp_valid;
    output wire [2*ENTRY_W-1:0] band_cp_data;
    output wire band_cp_eol;
    output wire band_cp_sof;
    output wire band_cp_ctx;
    input wire [CNT_W-1:0] me_cp_done;
    input wire [CNT_W-1:0] cur_released;
    input wire [CNT_W-1:0] cur_release_ahead;
    input wire cur_release_now;
    input wire fq_room;
    output wire fq_push;
    output wire fq_push_ctx;
    output wire [CNT_W-1:0] fq_push_base;
    output wire [CNT_W-1:0] cur_rows_started;
    output wire [CNT_W-1:0] cur_rows_done;
    output wire [CNT_W-1:0] cur_cp_started;
    output wire cur_row_open;
    output wire [CUR_RW-1:0] cur_row_slot;
    output wire [CUR_ROWS-1:0] cur_flags;
    input wire [CUR_ROWS-1:0] cur_win_req;
    input wire [RING_AW-1:0] cur_win_addr;
    output wire [CUR_ROWS*ENTRY_W-1:0] cur_rdata;
    output wire [CUR_ROWS-1:0] cur_wr_req;
    output wire [CUR_ROWS-1:0] cur_pair_req;

    // The ingress starts every stream after reset with a frame, so its first beat carries ing_sof.
    reg  beat_seen;
    wire unit_sof = ing_sof || !beat_seen;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beat_seen <= 1'b0;
        end else if (ing_valid && band_ready) begin
            beat_seen <= 1'b1;
        end
    end

    stn_band_cur #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_cur (
        .clk              (clk),
        .rst_n            (rst_n),
        .ing_valid        (ing_valid),
        .band_ready       (band_ready),
        .ing_data         (ing_data),
        .ing_ctx          (ing_ctx),
        .ing_sof          (unit_sof),
        .ing_eol          (ing_eol),
        .ing_flag         (ing_flag),
        .band_cp_valid    (band_cp_valid),
        .band_cp_data     (band_cp_data),
        .band_cp_eol      (band_cp_eol),
        .band_cp_sof      (band_cp_sof),
        .band_cp_ctx      (band_cp_ctx),
        .me_cp_done       (me_cp_done),
        .cur_released     (cur_released),
        .cur_release_ahead(cur_release_ahead),
        .cur_release_now  (cur_release_now),
        .fq_room          (fq_room),
        .fq_push          (fq_push),
        .fq_push_ctx      (fq_push_ctx),
        .fq_push_base     (fq_push_base),
        .cur_rows_started (cur_rows_started),
        .cur_rows_done    (cur_rows_done),
        .cur_cp_started   (cur_cp_started),
        .cur_row_open     (cur_row_open),
        .cur_row_slot     (cur_row_slot),
        .cur_flags        (cur_flags),
        .cur_win_req      (cur_win_req),
        .cur_win_addr     (cur_win_addr),
        .cur_rdata        (cur_rdata),
        .cur_wr_req       (cur_wr_req),
        .cur_pair_req     (cur_pair_req)
    );

endmodule
