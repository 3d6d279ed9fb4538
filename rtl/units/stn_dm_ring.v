// Row ring of the demosaic: one RAM per row, written a row at a time and read as a mirrored window.
module stn_dm_ring #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter PW               = 12,
    parameter EXT_ALLOC        = 0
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

    `include "stn_dm_defs.vh"

    localparam BEAT_W = DM_PPC * PW;
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam WINDOW_W = WINDOW_ROWS * BEAT_W;
    localparam REL_W = $clog2(HALF + 2);
    localparam [CNT_W-1:0] RING_ROWS = ROWS[CNT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [2*DM_CFG_W-1:0] regs_cfg;
    input wire src_valid;
    output wire ring_ready;
    input wire [BEAT_W-1:0] src_data;
    input wire src_ctx;
    // Frames start every H rows, so the start of frame marker is only checked.
    // With EXT_ALLOC = 0 the ring allocates its own rows.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire src_sof;
    input wire src_alloc;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire src_eol;
    input wire src_flag;
    output wire ring_free;
    input wire dst_free;
    output wire ring_alloc;
    input wire dst_ready;
    output wire ring_issue;
    output reg ring_valid;
    output reg [WINDOW_W-1:0] ring_data;
    output reg ring_ctx;
    output reg ring_sof;
    output reg ring_sol;
    output reg ring_eol;
    output reg ring_eof;
    output reg ring_flag;
    output reg ring_odd;

    // ROW COUNTS
    reg  [     CNT_W-1:0] rows_alloc;
    reg  [     CNT_W-1:0] rows_done;
    reg  [     CNT_W-1:0] rows_released;
    reg                   free_q;

    // WRITE SIDE
    // With EXT_ALLOC = 1 the open row is left to the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    reg                   wr_row_open;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [      ROWS-1:0] wr_slot;  // one-hot
    reg  [DM_BEAT_AW-1:0] wr_beat;
    wire                  alloc_now;

    generate
        if (EXT_ALLOC != 0) begin : g_ext_alloc
            assign ring_ready = 1'b1;
            assign alloc_now  = src_alloc;
        end else begin : g_own_alloc
            assign ring_ready = wr_row_open || free_q;
            assign alloc_now  = src_valid && !wr_row_open && free_q;
        end
    endgenerate

    wire accept = src_valid && ring_ready;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_row_open <= 1'b0;
            wr_slot     <= {{(ROWS - 1) {1'b0}}, 1'b1};
            wr_beat     <= {DM_BEAT_AW{1'b0}};
        end else if (accept) begin
            wr_row_open <= !src_eol;
            if (src_eol) begin
                wr_slot <= {wr_slot[ROWS-2:0], wr_slot[ROWS-1]};
                wr_beat <= {DM_BEAT_AW{1'b0}};
            end else begin
                wr_beat <= wr_beat + 1'b1;
            end
        end
    end

    // WRITE STAGE
    reg                  wr_valid_s1;
    reg                  wr_eol_s1;
    reg                  wr_flag_s1;
    reg                  wr_ctx_s1;
    reg [      ROWS-1:0] wr_slot_s1;
    reg [DM_BEAT_AW-1:0] wr_addr_s1;
    reg [    BEAT_W-1:0] wr_data_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_valid_s1 <= 1'b0;
            wr_eol_s1   <= 1'b0;
            wr_flag_s1  <= 1'b0;
            wr_ctx_s1   <= 1'b0;
            wr_slot_s1  <= {ROWS{1'b0}};
            wr_addr_s1  <= {DM_BEAT_AW{1'b0}};
        end else begin
            wr_valid_s1 <= accept;
            if (accept) begin
                wr_eol_s1  <= src_eol;
                wr_flag_s1 <= src_flag;
                wr_ctx_s1  <= src_ctx;
                wr_slot_s1 <= wr_slot;
                wr_addr_s1 <= wr_beat;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            wr_data_s1 <= src_data;
        end
    end

    // ROW COMPLETION
    // A row counts as complete in the clock after its last beat is written, with its
    // context and flag.
    reg  [ROWS-1:0] row_ctx;
    reg  [ROWS-1:0] row_flag;
    wire            row_complete = wr_valid_s1 && wr_eol_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rows_done <= {CNT_W{1'b0}};
            row_ctx   <= {ROWS{1'b0}};
            row_flag  <= {ROWS{1'b0}};
        end else if (row_complete) begin
            rows_done <= rows_done + 1'b1;
            row_ctx   <= (row_ctx & ~wr_slot_s1) | ({ROWS{wr_ctx_s1}} & wr_slot_s1);
            row_flag  <= (row_flag & ~wr_slot_s1) | ({ROWS{wr_flag_s1}} & wr_slot_s1);
        end
    end

    // READ SCHEDULE
    wire [            ROWS-1:0] sched_rd_req;
    wire [      DM_BEAT_AW-1:0] sched_rd_addr;
    wire [           REL_W-1:0] sched_release;
    wire                        sched_sol;
    wire                        sched_eol;
    wire [WINDOW_ROWS*ROWS-1:0] sched_sel;
    wire                        sched_first;
    wire                        sched_last;
    wire                        sched_ctx;
    wire                        sched_flag;
    wire                        sched_odd;

    stn_dm_ring_sched #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (HALF)
    ) u_sched (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_cfg     (regs_cfg),
        .rows_done    (rows_done),
        .row_ctx      (row_ctx),
        .row_flag     (row_flag),
        .dst_free     (dst_free),
        .dst_ready    (dst_ready),
        .ring_alloc   (ring_alloc),
        .ring_issue   (ring_issue),
        .sched_rd_req (sched_rd_req),
        .sched_rd_addr(sched_rd_addr),
        .sched_release(sched_release),
        .sched_sol    (sched_sol),
        .sched_eol    (sched_eol),
        .sched_sel    (sched_sel),
        .sched_first  (sched_first),
        .sched_last   (sched_last),
        .sched_ctx    (sched_ctx),
        .sched_flag   (sched_flag),
        .sched_odd    (sched_odd)
    );

    // ALLOCATION
    // ring_free is a flop holding whether the count after this clock's allocation and
    // release is below the ring size.
    wire [CNT_W-1:0] alloc_next = rows_alloc + {{(CNT_W - 1) {1'b0}}, alloc_now};
    wire [CNT_W-1:0] released_next = rows_released + {{(CNT_W - REL_W) {1'b0}}, sched_release};
    wire [CNT_W-1:0] held_next = alloc_next - released_next;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rows_alloc    <= {CNT_W{1'b0}};
            rows_released <= {CNT_W{1'b0}};
            free_q        <= 1'b1;
        end else begin
            rows_alloc    <= alloc_next;
            rows_released <= released_next;
            free_q        <= (held_next < RING_ROWS);
        end
    end

    assign ring_free = free_q;

    // ROW RAMS
    wire [ROWS-1:0] ram_wr_req = {ROWS{wr_valid_s1}} & wr_slot_s1;
    wire [ROWS-1:0] ram_rd_req = sched_rd_req;
    wire [ROWS*BEAT_W-1:0] ram_rdata;

    genvar row;
    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            wire [DM_BEAT_AW-1:0] ram_addr = ram_wr_req[row] ? wr_addr_s1 : sched_rd_addr;

            stn_ram_sp #(
                .DATA_W(BEAT_W),
                .DEPTH (DM_ROW_BEATS)
            ) u_ram (
                .clk  (clk),
                .en   (ram_wr_req[row] || ram_rd_req[row]),
                .we   (ram_wr_req[row]),
                .addr (ram_addr),
                .wdata(wr_data_s1),
                .rdata(ram_rdata[row*BEAT_W+:BEAT_W])
            );
        end
    endgenerate

    // WINDOW SELECT
    reg                    issue_s1;
    reg                    sol_s1;
    reg                    eol_s1;
    reg     [WINDOW_W-1:0] window;

    integer                i;
    integer                s;

    always @* begin
        window = {WINDOW_W{1'b0}};
        for (i = 0; i < WINDOW_ROWS; i = i + 1) begin
            for (s = 0; s < ROWS; s = s + 1) begin
                window[i*BEAT_W+:BEAT_W] = window[i*BEAT_W+:BEAT_W] |
                    ({BEAT_W{sched_sel[i*ROWS+s]}} & ram_rdata[s*BEAT_W+:BEAT_W]);
            end
        end
    end

    // OUTPUT STAGE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            issue_s1   <= 1'b0;
            sol_s1     <= 1'b0;
            eol_s1     <= 1'b0;
            ring_valid <= 1'b0;
            ring_ctx   <= 1'b0;
            ring_sof   <= 1'b0;
            ring_sol   <= 1'b0;
            ring_eol   <= 1'b0;
            ring_eof   <= 1'b0;
            ring_flag  <= 1'b0;
            ring_odd   <= 1'b0;
        end else begin
            issue_s1   <= ring_issue;
            sol_s1     <= ring_issue && sched_sol;
            eol_s1     <= ring_issue && sched_eol;
            ring_valid <= issue_s1;
            ring_ctx   <= issue_s1 && sched_ctx;
            ring_sof   <= sol_s1 && sched_first;
            ring_sol   <= sol_s1;
            ring_eol   <= eol_s1;
            ring_eof   <= eol_s1 && sched_last;
            ring_flag  <= issue_s1 && sched_flag;
            ring_odd   <= issue_s1 && sched_odd;
        end
    end

    always @(posedge clk) begin
        if (issue_s1) begin
            ring_data <= window;
        end
    end

endmodule
