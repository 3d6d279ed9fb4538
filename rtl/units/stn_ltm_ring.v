// Raw row delay of the local tone mapper: a 65-row ring read as a three-row window, with each row's padding start.
module stn_ltm_ring #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    src_valid,
    ring_ready,
    src_data,
    src_ctx,
    src_sof,
    src_eol,
    src_flag,
    src_pad,
    dst_free,
    dst_ready,
    ring_issue,
    ring_valid,
    ring_data,
    ring_pad,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_flag,
    ring_odd
);

    `include "stn_ltm_defs.vh"

    localparam ROWS = LTM_RING_ROWS;
    localparam WINDOW_ROWS = 2 * LTM_RING_HALF + 1;
    localparam ROW_WORDS = (LTM_ROW_BEATS + LTM_RAW_WORD_BEATS - 1) / LTM_RAW_WORD_BEATS;
    localparam WORD_AW = $clog2(ROW_WORDS);
    localparam REL_W = $clog2(LTM_RING_HALF + 2);
    localparam SEL_W = WINDOW_ROWS * ROWS;
    localparam [LTM_PAD_W-1:0] NO_PAD = {1'b1, {LTM_BEAT_AW{1'b0}}};  // LTM_ROW_BEATS

    // PORTS
    input wire clk;
    input wire rst_n;
    // Only the geometry of each context is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire src_valid;
    output wire ring_ready;
    input wire [LTM_RAW_BEAT_W-1:0] src_data;
    input wire src_ctx;
    input wire src_sof;
    input wire src_eol;
    input wire src_flag;
    input wire src_pad;
    input wire dst_free;
    input wire dst_ready;
    output wire ring_issue;
    output wire ring_valid;
    output wire [LTM_RAW_WIN_W-1:0] ring_data;
    output reg [WINDOW_ROWS-1:0] ring_pad;
    output wire ring_ctx;
    output wire ring_sof;
    output wire ring_sol;
    output wire ring_eol;
    output wire ring_eof;
    output wire ring_flag;
    output wire ring_odd;

    // CONTEXT GEOMETRY
    wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;

    genvar ctx;
    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_geometry
            assign regs_geometry[ctx*GEOMETRY_W+:GEOMETRY_W] = {
                regs_cfg[ctx*LTM_CFG_W+LTM_CFG_HEIGHT_LSB+:HEIGHT_W], regs_cfg[ctx*LTM_CFG_W+LTM_CFG_WIDTH_LSB+:WIDTH_W]
            };
        end
    endgenerate

    // READ CONTROLS
    wire [  CNT_W-1:0] rows_done;
    wire [   ROWS-1:0] row_ctx;
    wire [   ROWS-1:0] row_flag;
    wire [   ROWS-1:0] sched_rd_req;
    wire [WORD_AW-1:0] sched_rd_addr;
    wire               sched_word_start;
    wire [  SEL_W-1:0] sched_sel;
    wire [  REL_W-1:0] sched_release;

    // The ring allocates its own rows, so the allocation strobe and free flag stay unused.
    /* verilator lint_off UNUSEDSIGNAL */
    wire               ring_free;
    wire               sched_alloc;
    /* verilator lint_on UNUSEDSIGNAL */

    // ROW STORE
    stn_ring_store #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (LTM_RING_HALF),
        .PW              (LTM_IN_PIX_W),
        .WORD_BEATS      (LTM_RAW_WORD_BEATS),
        .EXT_ALLOC       (0)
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
        .src_alloc       (1'b0),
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
    // A center row waits for the row LEAD rows below it, or the frame's last row.
    stn_ring_sched #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (LTM_RING_HALF),
        .LEAD            (LTM_LEAD),
        .WORD_BEATS      (LTM_RAW_WORD_BEATS),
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
        .ring_flag       (ring_flag),
        .ring_odd        (ring_odd)
    );

    // PAD START, WRITE SIDE
    // The slot follows the store's own write slot, which moves on at each accepted row end.
    wire                      src_accept = src_valid && ring_ready;
    reg     [       ROWS-1:0] wr_slot;  // one-hot
    reg     [LTM_BEAT_AW-1:0] wr_beat;
    reg                       wr_padded;
    reg     [  LTM_PAD_W-1:0] wr_pad_start;
    reg     [  LTM_PAD_W-1:0] pad_table                                                                     [0:ROWS-1];
    wire    [  LTM_PAD_W-1:0] row_pad_start = wr_padded ? wr_pad_start : src_pad ? {1'b0, wr_beat} : NO_PAD;

    integer                   slot;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_slot      <= {{(ROWS - 1) {1'b0}}, 1'b1};
            wr_beat      <= {LTM_BEAT_AW{1'b0}};
            wr_padded    <= 1'b0;
            wr_pad_start <= NO_PAD;
        end else if (src_accept) begin
            if (src_eol) begin
                wr_slot      <= {wr_slot[ROWS-2:0], wr_slot[ROWS-1]};
                wr_beat      <= {LTM_BEAT_AW{1'b0}};
                wr_padded    <= 1'b0;
                wr_pad_start <= NO_PAD;
            end else begin
                wr_beat      <= wr_beat + 1'b1;
                wr_padded    <= wr_padded || src_pad;
                wr_pad_start <= row_pad_start;
            end
        end
    end

    // The entry is written with the row's last beat, two clocks before the row counts as
    // complete, so the read side never sees a stale entry.
    always @(posedge clk) begin
        for (slot = 0; slot < ROWS; slot = slot + 1) begin
            if (src_accept && src_eol && wr_slot[slot]) begin
                pad_table[slot] <= row_pad_start;
            end
        end
    end

    // PAD START, READ SIDE
    // The selects change with a row start, which is also its first issue, so the entries taken
    // a clock after each issue belong to that beat's window, mirrors included.
    reg issue_s1;
    reg [LTM_BEAT_AW-1:0] out_beat;
    reg [LTM_PAD_W-1:0] win_pad_start[0:WINDOW_ROWS-1];
    wire [LTM_BEAT_AW-1:0] next_beat = !ring_valid ? out_beat : ring_eol ? {LTM_BEAT_AW{1'b0}} : out_beat + 1'b1;

    integer row;

    always @* begin
        for (row = 0; row < WINDOW_ROWS; row = row + 1) begin
            win_pad_start[row] = {LTM_PAD_W{1'b0}};
            for (slot = 0; slot < ROWS; slot = slot + 1) begin
                win_pad_start[row] = win_pad_start[row] | ({LTM_PAD_W{sched_sel[row*ROWS+slot]}} & pad_table[slot]);
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            issue_s1 <= 1'b0;
            out_beat <= {LTM_BEAT_AW{1'b0}};
            ring_pad <= {WINDOW_ROWS{1'b0}};
        end else begin
            issue_s1 <= ring_issue;
            out_beat <= next_beat;
            for (row = 0; row < WINDOW_ROWS; row = row + 1) begin
                ring_pad[row] <= issue_s1 && ({1'b0, next_beat} >= win_pad_start[row]);
            end
        end
    end

endmodule
