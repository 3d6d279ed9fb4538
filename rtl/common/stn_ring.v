// Row ring with its own read schedule: rows written a beat at a time and read as a mirrored window.
module stn_ring #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter LEAD             = HALF,  // rows below the center written before it starts
    parameter PW               = 12,
    parameter WORD_BEATS       = 1,
    parameter EXT_ALLOC        = 0
) (
    clk,
    rst_n,
    regs_geometry,
    src_valid,
    ring_ready,
    src_data,
    src_ctx,
    src_sof,
    src_eol,
    src_flag,
    src_alloc,
    ring_free,
    dst_free,
    ring_alloc,
    dst_ready,
    ring_issue,
    ring_valid,
    ring_data,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_flag,
    ring_odd
);

    `include "stn_consts.vh"

    localparam BEAT_W = PIXELS_PER_CLOCK * PW;
    localparam ROW_BEATS = MAX_WIDTH / PIXELS_PER_CLOCK;
    localparam ROW_WORDS = (ROW_BEATS + WORD_BEATS - 1) / WORD_BEATS;
    localparam WORD_AW = $clog2(ROW_WORDS);
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam WINDOW_W = WINDOW_ROWS * BEAT_W;
    localparam REL_W = $clog2(HALF + 2);

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire src_valid;
    output wire ring_ready;
    input wire [BEAT_W-1:0] src_data;
    input wire src_ctx;
    input wire src_sof;
    input wire src_eol;
    input wire src_flag;
    input wire src_alloc;
    output wire ring_free;
    input wire dst_free;
    output wire ring_alloc;
    input wire dst_ready;
    output wire ring_issue;
    output wire ring_valid;
    output wire [WINDOW_W-1:0] ring_data;
    output wire ring_ctx;
    output wire ring_sof;
    output wire ring_sol;
    output wire ring_eol;
    output wire ring_eof;
    output wire ring_flag;
    output wire ring_odd;

    // STORE
    wire [           CNT_W-1:0] rows_done;
    wire [            ROWS-1:0] row_ctx;
    wire [            ROWS-1:0] row_flag;
    wire [            ROWS-1:0] sched_rd_req;
    wire [         WORD_AW-1:0] sched_rd_addr;
    wire                        sched_word_start;
    wire [WINDOW_ROWS*ROWS-1:0] sched_sel;
    wire [           REL_W-1:0] sched_release;

    stn_ring_store #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (HALF),
        .PW              (PW),
        .WORD_BEATS      (WORD_BEATS),
        .EXT_ALLOC       (EXT_ALLOC)
    ) u_store (
        .clk             (clk),
        .rst_n           (rst_n),
        .src_valid       (src_valid),
        .ring_ready      (ring_ready),
        .src_data        (src_data),
        .src_ctx         (src_ctx),
        .src_sof         (src_sof),
        .src_eol         (src_eol),
        .src_flag        (src_flag),
        .src_alloc       (src_alloc),
        .ring_free       (ring_free),
        .rows_done       (rows_done),
        .row_ctx         (row_ctx),
        .row_flag        (row_flag),
        .ring_issue      (ring_issue),
        .sched_rd_req    (sched_rd_req),
        .sched_rd_addr   (sched_rd_addr),
        .sched_word_start(sched_word_start),
        .sched_sel       (sched_sel),
        .sched_release   (sched_release),
        .ring_data       (ring_data)
    );

    // SCHEDULE
    stn_ring_sched #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (HALF),
        .LEAD            (LEAD),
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
