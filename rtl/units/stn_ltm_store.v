// Level row store: a ring of row RAMs written in level stream order and read by row count.
module stn_ltm_store #(
    parameter ROWS         = 18,
    parameter SAMPLES      = 1024,
    parameter SAMPLE_W     = 16,
    parameter WORD_SAMPLES = 16,
    parameter READERS      = 1
) (
    clk,
    rst_n,
    st_wr_valid,
    st_wr_data,
    st_wr_ctx,
    st_wr_sof,
    st_wr_eol,
    st_full,
    st_rows_done,
    st_row_base,
    st_rd_req,
    st_rd_row,
    st_rd_word,
    st_rd_data,
    st_release
);

    `include "stn_ltm_consts.vh"

    localparam WORD_W = WORD_SAMPLES * SAMPLE_W;
    localparam ROW_WORDS = (SAMPLES + WORD_SAMPLES - 1) / WORD_SAMPLES;
    localparam WORD_AW = (ROW_WORDS > 1) ? $clog2(ROW_WORDS) : 1;
    localparam RAM_DEPTH = (ROW_WORDS > 1) ? ROW_WORDS : 2;
    localparam LANE_W = (WORD_SAMPLES > 1) ? $clog2(WORD_SAMPLES) : 1;
    localparam SLOTS = 3;  // rows one reader can read per request
    localparam REQS = SLOTS * READERS;

    localparam LAST_LANE_INDEX = WORD_SAMPLES - 1;
    localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_INDEX[LANE_W-1:0];
    localparam [CNT_W-1:0] STORE_ROWS = ROWS[CNT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire st_wr_valid;
    input wire [SAMPLE_W-1:0] st_wr_data;
    input wire st_wr_ctx;
    input wire st_wr_sof;
    input wire st_wr_eol;
    output wire st_full;
    output reg [CNT_W-1:0] st_rows_done;
    output wire [NUM_CTX*CNT_W-1:0] st_row_base;
    input wire [REQS-1:0] st_rd_req;
    input wire [REQS*CNT_W-1:0] st_rd_row;
    input wire [READERS*WORD_AW-1:0] st_rd_word;
    output wire [REQS*RAM_WORD_W-1:0] st_rd_data;
    input wire [READERS*CNT_W-1:0] st_release;

    // ROW ALLOCATION
    // A row is allocated with its first sample. Slots are taken in turn, so each slot's tag
    // holds the row count it was last given, and the tags always cover ROWS consecutive
    // counts. The reset tags continue that sequence below zero.
    reg wr_open;
    reg [ROWS-1:0] wr_slot;  // one-hot
    reg [CNT_W-1:0] rows_alloc;
    reg [CNT_W-1:0] rows_freed;
    reg [CNT_W-1:0] row_base[0:NUM_CTX-1];
    reg [CNT_W-1:0] tag[0:ROWS-1];
    reg free_q;
    wire wr_first = st_wr_valid && !wr_open;
    integer s;
    integer c;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_open <= 1'b0;
            wr_slot <= {{(ROWS - 1) {1'b0}}, 1'b1};
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                row_base[c] <= {CNT_W{1'b0}};
            end
            for (s = 0; s < ROWS; s = s + 1) begin
                tag[s] <= s[CNT_W-1:0] - STORE_ROWS;
            end
        end else if (st_wr_valid) begin
            wr_open <= !st_wr_eol;
            if (st_wr_eol) begin
                wr_slot <= {wr_slot[ROWS-2:0], wr_slot[ROWS-1]};
            end
            if (wr_first) begin
                for (s = 0; s < ROWS; s = s + 1) begin
                    if (wr_slot[s]) begin
                        tag[s] <= rows_alloc;
                    end
                end
                if (st_wr_sof) begin
                    row_base[st_wr_ctx] <= rows_alloc;
                end
            end
        end
    end

    genvar ctx;

    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_base
            assign st_row_base[ctx*CNT_W+:CNT_W] = row_base[ctx];
        end
    endgenerate

    // RELEASE
    // Every reader names its oldest row still needed. The store frees up to the reader
    // that lags most, measured from the oldest held row so that the counts may wrap.
    reg [CNT_W-1:0] advance;
    reg [CNT_W-1:0] reader_ahead;
    integer r;

    always @(*) begin
        advance = st_release[0+:CNT_W] - rows_freed;
        for (r = 1; r < READERS; r = r + 1) begin
            reader_ahead = st_release[r*CNT_W+:CNT_W] - rows_freed;
            if (reader_ahead < advance) begin
                advance = reader_ahead;
            end
        end
    end

    wire [CNT_W-1:0] alloc_next = rows_alloc + {{(CNT_W - 1) {1'b0}}, wr_first};
    wire [CNT_W-1:0] freed_next = rows_freed + advance;
    wire [CNT_W-1:0] held_next = alloc_next - freed_next;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rows_alloc <= {CNT_W{1'b0}};
            rows_freed <= {CNT_W{1'b0}};
            free_q     <= 1'b1;
        end else begin
            rows_alloc <= alloc_next;
            rows_freed <= freed_next;
            free_q     <= (held_next < STORE_ROWS);
        end
    end

    // The level streams cannot wait, so a refused row is written over the oldest one and
    // only flagged.
    assign st_full = wr_first && !free_q;

    // WORD ASSEMBLY
    reg [LANE_W-1:0] wr_lane;
    reg [WORD_W-1:0] wr_data_s1;
    reg [WORD_AW-1:0] wr_word;
    reg wr_write_s1;
    reg wr_eol_s1;
    reg [ROWS-1:0] wr_slot_s1;
    reg [WORD_AW-1:0] wr_addr_s1;
    wire wr_word_end = (wr_lane == LAST_LANE) || st_wr_eol;
    integer lane;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_lane     <= {LANE_W{1'b0}};
            wr_word     <= {WORD_AW{1'b0}};
            wr_write_s1 <= 1'b0;
            wr_eol_s1   <= 1'b0;
            wr_slot_s1  <= {ROWS{1'b0}};
            wr_addr_s1  <= {WORD_AW{1'b0}};
        end else begin
            wr_write_s1 <= st_wr_valid && wr_word_end;
            wr_eol_s1   <= st_wr_valid && st_wr_eol;
            if (st_wr_valid) begin
                wr_slot_s1 <= wr_slot;
                wr_addr_s1 <= wr_word;
                if (st_wr_eol) begin
                    wr_lane <= {LANE_W{1'b0}};
                    wr_word <= {WORD_AW{1'b0}};
                end else if (wr_lane == LAST_LANE) begin
                    wr_lane <= {LANE_W{1'b0}};
                    wr_word <= wr_word + 1'b1;
                end else begin
                    wr_lane <= wr_lane + 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (st_wr_valid) begin
            for (lane = 0; lane < WORD_SAMPLES; lane = lane + 1) begin
                if ({{(32 - LANE_W) {1'b0}}, wr_lane} == lane) begin
                    wr_data_s1[lane*SAMPLE_W+:SAMPLE_W] <= st_wr_data;
                end
            end
        end
    end

    // ROW COMPLETION
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            st_rows_done <= {CNT_W{1'b0}};
        end else if (wr_eol_s1) begin
            st_rows_done <= st_rows_done + 1'b1;
        end
    end

    // READ REQUESTS
    // Each request slot finds its row by tag and is registered before the RAM. Readers
    // only ask for complete rows, which the writer never touches.
    reg [ROWS-1:0] rd_sel_s1[0:REQS-1];
    reg [ROWS-1:0] rd_sel_s2[0:REQS-1];
    reg [WORD_AW-1:0] rd_word_s1[0:READERS-1];
    integer q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (q = 0; q < REQS; q = q + 1) begin
                rd_sel_s1[q] <= {ROWS{1'b0}};
                rd_sel_s2[q] <= {ROWS{1'b0}};
            end
        end else begin
            for (q = 0; q < REQS; q = q + 1) begin
                for (s = 0; s < ROWS; s = s + 1) begin
                    rd_sel_s1[q][s] <= st_rd_req[q] && (tag[s] == st_rd_row[q*CNT_W+:CNT_W]);
                end
                rd_sel_s2[q] <= rd_sel_s1[q];
            end
        end
    end

    always @(posedge clk) begin
        for (r = 0; r < READERS; r = r + 1) begin
            rd_word_s1[r] <= st_rd_word[r*WORD_AW+:WORD_AW];
        end
    end

    // Per RAM, which reader reads it. A reader reads one word of every row it names.
    reg [ROWS-1:0] reader_rd  [0:READERS-1];
    reg [ROWS-1:0] ram_rd_req;

    always @(*) begin
        ram_rd_req = {ROWS{1'b0}};
        for (r = 0; r < READERS; r = r + 1) begin
            reader_rd[r] = rd_sel_s1[r*SLOTS] | rd_sel_s1[r*SLOTS+1] | rd_sel_s1[r*SLOTS+2];
            ram_rd_req   = ram_rd_req | reader_rd[r];
        end
    end

    wire [ROWS-1:0] ram_wr_req = {ROWS{wr_write_s1}} & wr_slot_s1;

    // ROW RAMS
    wire [ROWS*WORD_W-1:0] ram_rdata;

    genvar row;

    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            reg [WORD_AW-1:0] rd_addr;
            integer k;

            always @(*) begin
                rd_addr = {WORD_AW{1'b0}};
                for (k = 0; k < READERS; k = k + 1) begin
                    if (reader_rd[k][row]) begin
                        rd_addr = rd_word_s1[k];
                    end
                end
            end

            stn_ram_sp #(
                .DATA_W(WORD_W),
                .DEPTH (RAM_DEPTH)
            ) u_ram (
                .clk  (clk),
                .en   (ram_wr_req[row] || ram_rd_req[row]),
                .we   (ram_wr_req[row]),
                .addr (ram_wr_req[row] ? wr_addr_s1 : rd_addr),
                .wdata(wr_data_s1),
                .rdata(ram_rdata[row*WORD_W+:WORD_W])
            );
        end
    endgenerate

    // READ DATA
    genvar req;

    generate
        for (req = 0; req < REQS; req = req + 1) begin : g_req
            reg [WORD_W-1:0] data;
            integer k;

            always @(*) begin
                data = {WORD_W{1'b0}};
                for (k = 0; k < ROWS; k = k + 1) begin
                    data = data | ({WORD_W{rd_sel_s2[req][k]}} & ram_rdata[k*WORD_W+:WORD_W]);
                end
            end

            if (WORD_W < RAM_WORD_W) begin : g_pad
                assign st_rd_data[req*RAM_WORD_W+:RAM_WORD_W] = {{(RAM_WORD_W - WORD_W) {1'b0}}, data};
            end else begin : g_full
                assign st_rd_data[req*RAM_WORD_W+:RAM_WORD_W] = data;
            end
        end
    endgenerate

endmodule
