// Row rings of the HG and LG streams read in lockstep by one schedule.
module stn_hdr_ring #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ing_hg_valid,
    ring_hg_ready,
    ing_hg_data,
    ing_hg_ctx,
    ing_hg_sof,
    ing_hg_eol,
    ing_hg_flag,
    ing_lg_valid,
    ring_lg_ready,
    ing_lg_data,
    ing_lg_ctx,
    ing_lg_sof,
    ing_lg_eol,
    ing_lg_flag,
    out_credit,
    ring_issue,
    ring_valid,
    ring_hg_data,
    ring_lg_data,
    ring_hg_flags,
    ring_lg_flags,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_odd
);

    `include "stn_hdr_defs.vh"

    localparam RINGS = 2;
    localparam WORD_AW = $clog2(HDR_ROW_WORDS);
    localparam REL_W = $clog2(HDR_HALF + 2);
    localparam SEL_W = HDR_WIN_ROWS * HDR_RING_ROWS;

    // PORTS
    input wire clk;
    input wire rst_n;
    // Only the geometry of each context is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CTX*HDR_CFG_W-1:0] regs_cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ing_hg_valid;
    output wire ring_hg_ready;
    input wire [HDR_RAW_BEAT_W-1:0] ing_hg_data;
    input wire ing_hg_ctx;
    input wire ing_hg_sof;
    input wire ing_hg_eol;
    input wire ing_hg_flag;
    input wire ing_lg_valid;
    output wire ring_lg_ready;
    input wire [HDR_RAW_BEAT_W-1:0] ing_lg_data;
    input wire ing_lg_ctx;
    input wire ing_lg_sof;
    input wire ing_lg_eol;
    input wire ing_lg_flag;
    input wire out_credit;
    output wire ring_issue;
    output wire ring_valid;
    output wire [HDR_WIN_W-1:0] ring_hg_data;
    output wire [HDR_WIN_W-1:0] ring_lg_data;
    output reg [HDR_WIN_ROWS-1:0] ring_hg_flags;
    output reg [HDR_WIN_ROWS-1:0] ring_lg_flags;
    output wire ring_ctx;
    output wire ring_sof;
    output wire ring_sol;
    output wire ring_eol;
    output wire ring_eof;
    output wire ring_odd;

    // CONTEXT GEOMETRY
    wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;

    genvar ctx;
    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_geometry
            assign regs_geometry[ctx*GEOMETRY_W+:GEOMETRY_W] = {
                regs_cfg[ctx*HDR_CFG_W+HDR_CFG_HEIGHT_LSB+:HEIGHT_W], regs_cfg[ctx*HDR_CFG_W+HDR_CFG_WIDTH_LSB+:WIDTH_W]
            };
        end
    endgenerate

    // SHARED READ CONTROLS
    wire [        CNT_W-1:0] hg_rows_done;
    wire [        CNT_W-1:0] lg_rows_done;
    wire [HDR_RING_ROWS-1:0] hg_row_ctx;
    wire [HDR_RING_ROWS-1:0] hg_row_flag;
    wire [HDR_RING_ROWS-1:0] lg_row_flag;
    wire [HDR_RING_ROWS-1:0] sched_rd_req;
    wire [      WORD_AW-1:0] sched_rd_addr;
    wire                     sched_word_start;
    wire [        SEL_W-1:0] sched_sel;
    wire [        REL_W-1:0] sched_release;

    // The schedule finds frame ends from the geometry and the window flags are taken per row
    // below, so the allocation strobe, the free flags, the LG row contexts and the center flags
    // stay unused.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                     hg_ring_free;
    wire                     lg_ring_free;
    wire [HDR_RING_ROWS-1:0] lg_row_ctx;
    wire                     sched_alloc;
    wire [        RINGS-1:0] sched_flag;
    /* verilator lint_on UNUSEDSIGNAL */

    // HG STORE
    stn_ring_store #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (HDR_RING_ROWS),
        .HALF            (HDR_HALF),
        .PW              (PIX_W),
        .WORD_BEATS      (HDR_WORD_BEATS),
        .EXT_ALLOC       (0)
    ) u_hg_store (
        .clk             (clk),
        .rst_n           (rst_n),
        .src_valid       (ing_hg_valid),
        .ring_ready      (ring_hg_ready),
        .src_data        (ing_hg_data),
        .src_ctx         (ing_hg_ctx),
        .src_sof         (ing_hg_sof),
        .src_eol         (ing_hg_eol),
        .src_flag        (ing_hg_flag),
        .src_alloc       (1'b0),
        .ring_free       (hg_ring_free),
        .rows_done       (hg_rows_done),
        .row_ctx         (hg_row_ctx),
        .row_flag        (hg_row_flag),
        .ring_issue      (ring_issue),
        .sched_rd_req    (sched_rd_req),
        .sched_rd_addr   (sched_rd_addr),
        .sched_word_start(sched_word_start),
        .sched_sel       (sched_sel),
        .sched_release   (sched_release),
        .ring_data       (ring_hg_data)
    );

    // LG STORE
    stn_ring_store #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (HDR_RING_ROWS),
        .HALF            (HDR_HALF),
        .PW              (PIX_W),
        .WORD_BEATS      (HDR_WORD_BEATS),
        .EXT_ALLOC       (0)
    ) u_lg_store (
        .clk             (clk),
        .rst_n           (rst_n),
        .src_valid       (ing_lg_valid),
        .ring_ready      (ring_lg_ready),
        .src_data        (ing_lg_data),
        .src_ctx         (ing_lg_ctx),
        .src_sof         (ing_lg_sof),
        .src_eol         (ing_lg_eol),
        .src_flag        (ing_lg_flag),
        .src_alloc       (1'b0),
        .ring_free       (lg_ring_free),
        .rows_done       (lg_rows_done),
        .row_ctx         (lg_row_ctx),
        .row_flag        (lg_row_flag),
        .ring_issue      (ring_issue),
        .sched_rd_req    (sched_rd_req),
        .sched_rd_addr   (sched_rd_addr),
        .sched_word_start(sched_word_start),
        .sched_sel       (sched_sel),
        .sched_release   (sched_release),
        .ring_data       (ring_lg_data)
    );

    // SCHEDULE
    // Beats are issued only against a reserved output entry, and no ring follows this one.
    stn_ring_sched #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (HDR_RING_ROWS),
        .HALF            (HDR_HALF),
        .WORD_BEATS      (HDR_WORD_BEATS),
        .RINGS           (RINGS)
    ) u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs_geometry   (regs_geometry),
        .rows_done       ({lg_rows_done, hg_rows_done}),
        .row_ctx         (hg_row_ctx),
        .row_flag        ({lg_row_flag, hg_row_flag}),
        .dst_free        (1'b1),
        .dst_ready       (out_credit),
        .ring_alloc      (sched_alloc),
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
        .ring_flag       (sched_flag),
        .ring_odd        (ring_odd)
    );

    // WINDOW FLAGS
    // The flags follow the row selects of the window data, mirrors included. A row of the
    // window is released with the last issue of the center row, and a new row completes in
    // its slot only several clocks later, so the flags taken a clock after each issue belong
    // to that beat's window.
    reg                        issue_s1;
    reg     [HDR_WIN_ROWS-1:0] hg_flags_sel;
    reg     [HDR_WIN_ROWS-1:0] lg_flags_sel;

    integer                    i;

    always @* begin
        for (i = 0; i < HDR_WIN_ROWS; i = i + 1) begin
            hg_flags_sel[i] = |(hg_row_flag & sched_sel[i*HDR_RING_ROWS+:HDR_RING_ROWS]);
            lg_flags_sel[i] = |(lg_row_flag & sched_sel[i*HDR_RING_ROWS+:HDR_RING_ROWS]);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            issue_s1      <= 1'b0;
            ring_hg_flags <= {HDR_WIN_ROWS{1'b0}};
            ring_lg_flags <= {HDR_WIN_ROWS{1'b0}};
        end else begin
            issue_s1      <= ring_issue;
            ring_hg_flags <= {HDR_WIN_ROWS{issue_s1}} & hg_flags_sel;
            ring_lg_flags <= {HDR_WIN_ROWS{issue_s1}} & lg_flags_sel;
        end
    end

endmodule
