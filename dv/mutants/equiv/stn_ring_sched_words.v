// stn_ring_sched with four beats to a RAM word, so the word lanes are built.
module stn_ring_sched_words #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2
) (
    clk,
    rst_n,
    regs_geometry,
    rows_done,
    row_ctx,
    row_flag,
    dst_free,
    dst_ready,
    ring_alloc,
    ring_issue,
    sched_rd_req,
    sched_rd_addr,
    sched_word_start,
    sched_sel,
    sched_release,
    ring_valid,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_flag,
    ring_odd
);

    `include "stn_consts.vh"

    localparam WORD_BEATS = 4;
    localparam ROW_BEATS = MAX_WIDTH / PIXELS_PER_CLOCK;
    localparam ROW_WORDS = (ROW_BEATS + WORD_BEATS - 1) / WORD_BEATS;
    localparam WORD_AW = $clog2(ROW_WORDS);
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam REL_W = $clog2(HALF + 2);

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire [CNT_W-1:0] rows_done;
    input wire [ROWS-1:0] row_ctx;
    input wire [ROWS-1:0] row_flag;
    input wire dst_free;
    input wire dst_ready;
    output wire ring_alloc;
    output wire ring_issue;
    output wire [ROWS-1:0] sched_rd_req;
    output wire [WORD_AW-1:0] sched_rd_addr;
    output wire sched_word_start;
    output wire [WINDOW_ROWS*ROWS-1:0] sched_sel;
    output wire [REL_W-1:0] sched_release;
    output wire ring_valid;
    output wire ring_ctx;
    output wire ring_sof;
    output wire ring_sol;
    output wire ring_eol;
    output wire ring_eof;
    output wire ring_flag;
    output wire ring_odd;

    stn_ring_sched #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (HALF),
        .WORD_BEATS      (WORD_BEATS),
        .RINGS           (1)
    ) u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs_geometry   (regs_geometry),
        .rows_done       (rows_done),
        .row_ctx         (row_ctx),
        .row_flag        (row_flag),
        .dst_free        (dst_free),
        .dst_ready       (dst_ready),
        .ring_alloc      (ring_alloc),
        .ring_issue      (ring_issue),
        .sched_rd_req    (sched_rd_req),
        .sched_rd_addr   (sched_rd_addr),
        .sched_word_start(sched_word_start),
        .sched_sel       (sched_sel),
        .sched_release   (sched_release),
        .ring_valid      (ring_valid),
        .ring_ctx        (ring_ctx),
        .ring_sof        (ring_sof),
        .ring_sol        (ring_sol),
        .ring_eol        (ring_eol),
        .ring_eof        (ring_eof),
        .ring_flag       (ring_flag),
        .ring_odd        (ring_odd)
    );

endmodule
