// Write side of a row ring: row allocation and counts, packed row RAMs and the window register.
module stn_ring_store #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter PW               = 12,
    parameter WORD_BEATS       = 1,
    parameter EXT_ALLOC        = 0
) (
    clk,
    rst_n,
    src_valid,
    ring_ready,
    src_data,
    src_ctx,
    src_sof,
    src_eol,
    src_flag,
    src_alloc,
    ring_free,
    rows_done,
    row_ctx,
    row_flag,
    ring_issue,
    sched_rd_req,
    sched_rd_addr,
    sched_word_start,
    sched_sel,
    sched_release,
    ring_data
);

    `include "stn_consts.vh"

    localparam BEAT_W = PIXELS_PER_CLOCK * PW;
    localparam WORD_W = WORD_BEATS * BEAT_W;
    localparam ROW_BEATS = MAX_WIDTH / PIXELS_PER_CLOCK;
    localparam ROW_WORDS = (ROW_BEATS + WORD_BEATS - 1) / WORD_BEATS;
    localparam WORD_AW = $clog2(ROW_WORDS);
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam WINDOW_W = WINDOW_ROWS * BEAT_W;
    localparam REL_W = $clog2(HALF + 2);
    localparam [CNT_W-1:0] RING_ROWS = ROWS[CNT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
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
    output reg [CNT_W-1:0] rows_done;
    output reg [ROWS-1:0] row_ctx;
    output reg [ROWS-1:0] row_flag;
    input wire ring_issue;
    input wire [ROWS-1:0] sched_rd_req;
    input wire [WORD_AW-1:0] sched_rd_addr;
    // With one beat per word every beat opens a word.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire sched_word_start;  // with ring_issue, the beat opens a word
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [WINDOW_ROWS*ROWS-1:0] sched_sel;
    input wire [REL_W-1:0] sched_release;
    output reg [WINDOW_W-1:0] ring_data;

    // ROW COUNTS
    reg  [  CNT_W-1:0] rows_alloc;
    reg  [  CNT_W-1:0] rows_released;
    reg                free_q;

    // WRITE SIDE
    // With EXT_ALLOC = 1 the open row is left to the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    reg                wr_row_open;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [   ROWS-1:0] wr_slot;  // one-hot
    reg  [WORD_AW-1:0] wr_word;
    wire               wr_word_end;  // the beat closes its word
    wire               alloc_now;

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
            wr_word     <= {WORD_AW{1'b0}};
        end else if (accept) begin
            wr_row_open <= !src_eol;
            if (src_eol) begin
                wr_slot <= {wr_slot[ROWS-2:0], wr_slot[ROWS-1]};
                wr_word <= {WORD_AW{1'b0}};
            end else if (wr_word_end) begin
                wr_word <= wr_word + 1'b1;
            end
        end
    end

    // WORD ASSEMBLY
    // The beats of a word collect in wr_data_s1 and the word is written with its last beat
    // or the row's last beat. A word's first beat clears the lanes above it, so the partial
    // word at a row end is written with known data.
    reg [WORD_W-1:0] wr_data_s1;

    generate
        if (WORD_BEATS == 1) begin : g_word_one
            assign wr_word_end = 1'b1;

            always @(posedge clk) begin
                if (accept) begin
                    wr_data_s1 <= src_data;
                end
            end
        end else begin : g_word_lanes
            reg [WORD_BEATS-1:0] wr_lane;  // one-hot

            assign wr_word_end = wr_lane[WORD_BEATS-1];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    wr_lane <= {{(WORD_BEATS - 1) {1'b0}}, 1'b1};
                end else if (accept) begin
                    if (src_eol || wr_word_end) begin
                        wr_lane <= {{(WORD_BEATS - 1) {1'b0}}, 1'b1};
                    end else begin
                        wr_lane <= {wr_lane[WORD_BEATS-2:0], 1'b0};
                    end
                end
            end

            integer lane;

            always @(posedge clk) begin
                if (accept) begin
                    for (lane = 0; lane < WORD_BEATS; lane = lane + 1) begin
                        if (wr_lane[lane] || wr_lane[0]) begin
                            wr_data_s1[lane*BEAT_W+:BEAT_W] <= {BEAT_W{wr_lane[lane]}} & src_data;
                        end
                    end
                end
            end
        end
    endgenerate

    // WRITE STAGE
    reg               wr_valid_s1;
    reg               wr_write_s1;
    reg               wr_eol_s1;
    reg               wr_flag_s1;
    reg               wr_ctx_s1;
    reg [   ROWS-1:0] wr_slot_s1;
    reg [WORD_AW-1:0] wr_addr_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_valid_s1 <= 1'b0;
            wr_write_s1 <= 1'b0;
            wr_eol_s1   <= 1'b0;
            wr_flag_s1  <= 1'b0;
            wr_ctx_s1   <= 1'b0;
            wr_slot_s1  <= {ROWS{1'b0}};
            wr_addr_s1  <= {WORD_AW{1'b0}};
        end else begin
            wr_valid_s1 <= accept;
            wr_write_s1 <= accept && (src_eol || wr_word_end);
            if (accept) begin
                wr_eol_s1  <= src_eol;
                wr_flag_s1 <= src_flag;
                wr_ctx_s1  <= src_ctx;
                wr_slot_s1 <= wr_slot;
                wr_addr_s1 <= wr_word;
            end
        end
    end

    // ROW COMPLETION
    // A row counts as complete in the clock its last word is written, with its context
    // and flag.
    wire row_complete = wr_valid_s1 && wr_eol_s1;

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
    // A row RAM deeper than one macro is split into tiles of MACRO_WORDS words. Every tile
    // has a power-of-two depth, so no read can address past the end of an array. The
    // padding of the last tile costs no macro.
    localparam MACRO_WORDS = 256;
    localparam TILE_AW = $clog2(MACRO_WORDS);
    localparam TILES = (ROW_WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam LAST_WORDS = ROW_WORDS - (TILES - 1) * MACRO_WORDS;
    localparam LAST_DEPTH = (LAST_WORDS > 2) ? (1 << $clog2(LAST_WORDS)) : 2;

    wire [       ROWS-1:0] ram_wr_req = {ROWS{wr_write_s1}} & wr_slot_s1;
    wire [       ROWS-1:0] ram_rd_req = sched_rd_req;
    wire [ROWS*WORD_W-1:0] ram_rdata;

    genvar row;
    genvar tile;
    generate
        if (TILES == 1) begin : g_one_tile
            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                wire [WORD_AW-1:0] ram_addr = ram_wr_req[row] ? wr_addr_s1 : sched_rd_addr;

                stn_ram_sp #(
                    .DATA_W(WORD_W),
                    .DEPTH (LAST_DEPTH)
                ) u_ram (
                    .clk  (clk),
                    .en   (ram_wr_req[row] || ram_rd_req[row]),
                    .we   (ram_wr_req[row]),
                    .addr (ram_addr),
                    .wdata(wr_data_s1),
                    .rdata(ram_rdata[row*WORD_W+:WORD_W])
                );
            end
        end else begin : g_tiles
            localparam SEL_W = WORD_AW - TILE_AW;

            wire [SEL_W-1:0] wr_tile = wr_addr_s1[WORD_AW-1:TILE_AW];
            wire [SEL_W-1:0] rd_tile = sched_rd_addr[WORD_AW-1:TILE_AW];
            reg [TILES-1:0] rd_tile_s1;  // one-hot, tile of the last read

            integer t;

            // All rows read the same word, so one select serves every row.
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    rd_tile_s1 <= {TILES{1'b0}};
                end else if (ram_rd_req != {ROWS{1'b0}}) begin
                    for (t = 0; t < TILES; t = t + 1) begin
                        rd_tile_s1[t] <= (rd_tile == t[SEL_W-1:0]);
                    end
                end
            end

            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                wire    [TILES*WORD_W-1:0] tile_rdata;
                reg     [      WORD_W-1:0] row_rdata;

                integer                    u;

                for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
                    localparam DEPTH = (tile == TILES - 1) ? LAST_DEPTH : MACRO_WORDS;
                    localparam ADDR_W = $clog2(DEPTH);
                    localparam [SEL_W-1:0] TILE_ID = tile;

                    wire              tile_wr = ram_wr_req[row] && (wr_tile == TILE_ID);
                    wire              tile_rd = ram_rd_req[row] && (rd_tile == TILE_ID);
                    wire [ADDR_W-1:0] tile_addr = tile_wr ? wr_addr_s1[ADDR_W-1:0] : sched_rd_addr[ADDR_W-1:0];

                    stn_ram_sp #(
                        .DATA_W(WORD_W),
                        .DEPTH (DEPTH)
                    ) u_ram (
                        .clk  (clk),
                        .en   (tile_wr || tile_rd),
                        .we   (tile_wr),
                        .addr (tile_addr),
                        .wdata(wr_data_s1),
                        .rdata(tile_rdata[tile*WORD_W+:WORD_W])
                    );
                end

                always @* begin
                    row_rdata = {WORD_W{1'b0}};
                    for (u = 0; u < TILES; u = u + 1) begin
                        row_rdata = row_rdata | ({WORD_W{rd_tile_s1[u]}} & tile_rdata[u*WORD_W+:WORD_W]);
                    end
                end

                assign ram_rdata[row*WORD_W+:WORD_W] = row_rdata;
            end
        end
    endgenerate

    // WINDOW SELECT
    reg     [WINDOW_ROWS*WORD_W-1:0] window;

    integer                          i;
    integer                          s;

    always @* begin
        window = {(WINDOW_ROWS * WORD_W) {1'b0}};
        for (i = 0; i < WINDOW_ROWS; i = i + 1) begin
            for (s = 0; s < ROWS; s = s + 1) begin
                window[i*WORD_W+:WORD_W] = window[i*WORD_W+:WORD_W] |
                    ({WORD_W{sched_sel[i*ROWS+s]}} & ram_rdata[s*WORD_W+:WORD_W]);
            end
        end
    end

    // WINDOW REGISTER
    reg issue_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            issue_s1 <= 1'b0;
        end else begin
            issue_s1 <= ring_issue;
        end
    end

    generate
        if (WORD_BEATS == 1) begin : g_window_one
            always @(posedge clk) begin
                if (issue_s1) begin
                    ring_data <= window;
                end
            end
        end else begin : g_window_held
            // The later beats of each window row's word wait in window_held, lowest lane first.
            localparam HELD_W = (WORD_BEATS - 1) * BEAT_W;

            reg                           word_start_s1;
            reg  [WINDOW_ROWS*HELD_W-1:0] window_held;
            wire [          WINDOW_W-1:0] word_first;
            wire [WINDOW_ROWS*HELD_W-1:0] word_rest;
            wire [          WINDOW_W-1:0] held_first;
            wire [WINDOW_ROWS*HELD_W-1:0] held_rest;

            genvar wrow;
            for (wrow = 0; wrow < WINDOW_ROWS; wrow = wrow + 1) begin : g_window_row
                wire [WORD_W-1:0] word = window[wrow*WORD_W+:WORD_W];
                wire [HELD_W-1:0] held = window_held[wrow*HELD_W+:HELD_W];

                assign word_first[wrow*BEAT_W+:BEAT_W] = word[BEAT_W-1:0];
                assign word_rest[wrow*HELD_W+:HELD_W]  = word[WORD_W-1:BEAT_W];
                assign held_first[wrow*BEAT_W+:BEAT_W] = held[BEAT_W-1:0];

                if (WORD_BEATS > 2) begin : g_shift
                    assign held_rest[wrow*HELD_W+:HELD_W] = {{BEAT_W{1'b0}}, held[HELD_W-1:BEAT_W]};
                end else begin : g_last
                    assign held_rest[wrow*HELD_W+:HELD_W] = held;
                end
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    word_start_s1 <= 1'b0;
                end else begin
                    word_start_s1 <= ring_issue && sched_word_start;
                end
            end

            always @(posedge clk) begin
                if (issue_s1) begin
                    if (word_start_s1) begin
                        ring_data   <= word_first;
                        window_held <= word_rest;
                    end else begin
                        ring_data   <= held_first;
                        window_held <= held_rest;
                    end
                end
            end
        end
    endgenerate

endmodule
