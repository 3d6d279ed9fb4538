// Motion search datapath: proxy pixel streams, absolute differences and SAD accumulation.
module stn_me_sad #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    me_col_valid_s0,
    me_col_load_s0,
    me_col_sel_s0,
    me_col_in_s0,
    me_col_first_s0,
    me_col_last_s0,
    me_col_blk_s0,
    me_col_left_s0,
    me_col_right0_s0,
    me_col_right2_s0,
    me_row_first,
    me_row_last,
    me_row_top,
    me_row_bmargin,
    me_row_poison,
    me_row_vpar,
    me_cur_slot,
    me_lane_slot,
    me_cp_rdata,
    me_rp_rdata,
    me_sad_rdata,
    me_sadram_rd_req,
    me_sadram_wr_req,
    me_sad_raddr,
    me_sad_waddr,
    me_sad_wdata,
    me_blk_valid,
    me_blk_sad,
    me_blk_tag,
    me_sad_busy
);

    `include "stn_defs.vh"

    localparam R = SEARCH_RANGE;
    localparam LANES = CAND_SIDE;
    localparam SLOT_W = $clog2(RPROXY_ROWS);
    localparam SEL_W = $clog2(PROXY_ENTRY);
    localparam PWORD_W = PROXY_ENTRY * PROXY_W;
    localparam TAPS = 2 * R + 1;
    localparam ACC_W = PROXY_W + 2;  // four proxy columns
    localparam SADS_W = CAND_N * SAD_W;
    localparam MARGIN_W = 2;

    // TAG FIELDS
    localparam T_IN = 0;
    localparam T_FIRST = 1;  // first column of a block column
    localparam T_LAST = 2;  // last column of a block column
    localparam T_RFIRST = 3;  // first proxy row of the block row
    localparam T_RLAST = 4;  // last proxy row of the block row
    localparam T_LEFT = 5;
    localparam T_RIGHT0 = 6;
    localparam T_RIGHT2 = 7;
    localparam T_TOP = 8;
    localparam T_POISON = 9;
    localparam T_VPAR = 10;
    localparam T_BM = 11;
    localparam T_BLK = T_BM + MARGIN_W;
    localparam TAG_W = T_BLK + BLOCK_AW;
    localparam BTAG_W = TAG_W - T_LEFT;  // fields passed to the decision

    input wire clk;
    input wire rst_n;
    input wire me_col_valid_s0;
    input wire me_col_load_s0;
    input wire [SEL_W-1:0] me_col_sel_s0;
    input wire me_col_in_s0;
    input wire me_col_first_s0;
    input wire me_col_last_s0;
    input wire [BLOCK_AW-1:0] me_col_blk_s0;
    input wire me_col_left_s0;
    input wire me_col_right0_s0;
    input wire me_col_right2_s0;
    input wire me_row_first;
    input wire me_row_last;
    input wire me_row_top;
    input wire [MARGIN_W-1:0] me_row_bmargin;
    input wire me_row_poison;
    input wire me_row_vpar;
    input wire me_cur_slot;
    input wire [LANES*SLOT_W-1:0] me_lane_slot;
    input wire [CPROXY_ROWS*PWORD_W-1:0] me_cp_rdata;
    input wire [RPROXY_ROWS*PWORD_W-1:0] me_rp_rdata;
    input wire [SADS_W-1:0] me_sad_rdata;
    output wire me_sadram_rd_req;
    output wire me_sadram_wr_req;
    output wire [BLOCK_AW-1:0] me_sad_raddr;
    output wire [BLOCK_AW-1:0] me_sad_waddr;
    output wire [SADS_W-1:0] me_sad_wdata;
    output wire me_blk_valid;
    output wire [SADS_W-1:0] me_blk_sad;
    output wire [BTAG_W-1:0] me_blk_tag;
    output wire me_sad_busy;

    // STAGE TAGS
    reg              me_valid_s1;
    reg              me_valid_s2;
    reg              me_valid_s3;
    reg              me_valid_s4;
    reg              me_valid_s5;
    reg              me_valid_s6;
    reg              me_load_s1;
    reg  [SEL_W-1:0] me_sel_s1;
    reg  [SEL_W-1:0] me_sel_s2;
    reg  [TAG_W-1:0] me_tag_s1;
    reg  [TAG_W-1:0] me_tag_s2;
    reg  [TAG_W-1:0] me_tag_s3;
    reg  [TAG_W-1:0] me_tag_s4;
    reg  [TAG_W-1:0] me_tag_s5;
    reg  [TAG_W-1:0] me_tag_s6;

    wire [TAG_W-1:0] tag_s0;

    assign tag_s0[T_IN]            = me_col_in_s0;
    assign tag_s0[T_FIRST]         = me_col_first_s0;
    assign tag_s0[T_LAST]          = me_col_last_s0;
    assign tag_s0[T_RFIRST]        = me_row_first;
    assign tag_s0[T_RLAST]         = me_row_last;
    assign tag_s0[T_LEFT]          = me_col_left_s0;
    assign tag_s0[T_RIGHT0]        = me_col_right0_s0;
    assign tag_s0[T_RIGHT2]        = me_col_right2_s0;
    assign tag_s0[T_TOP]           = me_row_top;
    assign tag_s0[T_POISON]        = me_row_poison;
    assign tag_s0[T_VPAR]          = me_row_vpar;
    assign tag_s0[T_BM+:MARGIN_W]  = me_row_bmargin;
    assign tag_s0[T_BLK+:BLOCK_AW] = me_col_blk_s0;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_valid_s1 <= 1'b0;
            me_valid_s2 <= 1'b0;
            me_valid_s3 <= 1'b0;
            me_valid_s4 <= 1'b0;
            me_valid_s5 <= 1'b0;
            me_valid_s6 <= 1'b0;
            me_load_s1  <= 1'b0;
            me_sel_s1   <= {SEL_W{1'b0}};
            me_sel_s2   <= {SEL_W{1'b0}};
            me_tag_s1   <= {TAG_W{1'b0}};
            me_tag_s2   <= {TAG_W{1'b0}};
            me_tag_s3   <= {TAG_W{1'b0}};
            me_tag_s4   <= {TAG_W{1'b0}};
            me_tag_s5   <= {TAG_W{1'b0}};
            me_tag_s6   <= {TAG_W{1'b0}};
        end else begin
            me_valid_s1 <= me_col_valid_s0;
            me_valid_s2 <= me_valid_s1;
            me_valid_s3 <= me_valid_s2;
            me_valid_s4 <= me_valid_s3;
            me_valid_s5 <= me_valid_s4;
            me_valid_s6 <= me_valid_s5;
            me_load_s1  <= me_col_load_s0;
            me_sel_s1   <= me_col_sel_s0;
            me_sel_s2   <= me_sel_s1;
            me_tag_s1   <= tag_s0;
            me_tag_s2   <= me_tag_s1;
            me_tag_s3   <= me_tag_s2;
            me_tag_s4   <= me_tag_s3;
            me_tag_s5   <= me_tag_s4;
            me_tag_s6   <= me_tag_s5;
        end
    end

    // WORD LOAD
    // Each lane takes the word of its reference proxy row. A row stays in one RAM,
    // so the crossbar select is static during a row.
    reg [LANES*PWORD_W-1:0] me_lane_word_s2;
    reg [      PWORD_W-1:0] me_cur_word_s2;

    // The slot select reaches 2^SLOT_W words; rows past RPROXY_ROWS read as zero.
    localparam SLOTS_POW2 = 1 << SLOT_W;
    wire [SLOTS_POW2*PWORD_W-1:0] me_rp_words;

    generate
        if (SLOTS_POW2 > RPROXY_ROWS) begin : g_slot_pad
            assign me_rp_words = {{((SLOTS_POW2 - RPROXY_ROWS) * PWORD_W) {1'b0}}, me_rp_rdata};
        end else begin : g_slot_exact
            assign me_rp_words = me_rp_rdata;
        end
    endgenerate

    integer d;
    always @(posedge clk) begin
        if (me_valid_s1 && me_load_s1) begin
            for (d = 0; d < LANES; d = d + 1) begin
                me_lane_word_s2[d*PWORD_W+:PWORD_W] <= me_rp_words[me_lane_slot[d*SLOT_W+:SLOT_W]*PWORD_W+:PWORD_W];
            end
            me_cur_word_s2 <= me_cp_rdata[me_cur_slot*PWORD_W+:PWORD_W];
        end
    end

    // PIXEL TAPS
    reg [LANES*TAPS*PROXY_W-1:0] me_taps_s3;  // per lane, tap 0 is the newest column
    reg [     (R+1)*PROXY_W-1:0] me_cur_s3;  // current pixel delayed by 0..R columns

    always @(posedge clk) begin
        if (me_valid_s2) begin
            for (d = 0; d < LANES; d = d + 1) begin
                me_taps_s3[d*TAPS*PROXY_W+:TAPS*PROXY_W] <= {
                    me_taps_s3[d*TAPS*PROXY_W+:(TAPS-1)*PROXY_W], me_lane_word_s2[d*PWORD_W+me_sel_s2*PROXY_W+:PROXY_W]
                };
            end
            me_cur_s3 <= {me_cur_s3[0+:R*PROXY_W], me_cur_word_s2[me_sel_s2*PROXY_W+:PROXY_W]};
        end
    end

    // ABSOLUTE DIFFERENCES
    reg [CAND_N*PROXY_W-1:0] me_ad_s4;
    wire [PROXY_W-1:0] cur_s3 = me_cur_s3[R*PROXY_W+:PROXY_W];

    genvar dy;
    genvar dx;
    generate
        for (dy = 0; dy < LANES; dy = dy + 1) begin : g_dy
            for (dx = 0; dx < LANES; dx = dx + 1) begin : g_dx
                // Candidate (dy - R, dx - R) needs column x + dx - R, which is tap 2R - dx.
                wire [PROXY_W-1:0] ref_px = me_taps_s3[(dy*TAPS+TAPS-1-dx)*PROXY_W+:PROXY_W];
                wire [PROXY_W-1:0] diff = (cur_s3 >= ref_px) ? cur_s3 - ref_px : ref_px - cur_s3;

                always @(posedge clk) begin
                    if (me_valid_s3) begin
                        me_ad_s4[(dy*LANES+dx)*PROXY_W+:PROXY_W] <= me_tag_s3[T_IN] ? diff : {PROXY_W{1'b0}};
                    end
                end
            end
        end
    endgenerate

    // BLOCK COLUMN SUMS
    reg     [CAND_N*ACC_W-1:0] me_acc_s5;
    reg     [      SADS_W-1:0] me_sad_s6;

    integer                    c;
    always @(posedge clk) begin
        if (me_valid_s4) begin
            for (c = 0; c < CAND_N; c = c + 1) begin
                me_acc_s5[c*ACC_W+:ACC_W] <=
                    (me_tag_s4[T_FIRST] ? {ACC_W{1'b0}} : me_acc_s5[c*ACC_W+:ACC_W]) +
                    {2'b00, me_ad_s4[c*PROXY_W+:PROXY_W]};
            end
        end
    end

    // The first proxy row of a block row starts from zero and never reads the RAM.
    always @(posedge clk) begin
        if (me_valid_s5 && me_tag_s5[T_LAST]) begin
            for (c = 0; c < CAND_N; c = c + 1) begin
                me_sad_s6[c*SAD_W+:SAD_W] <=
                    {{(SAD_W - ACC_W) {1'b0}}, me_acc_s5[c*ACC_W+:ACC_W]} +
                    (me_tag_s5[T_RFIRST] ? {SAD_W{1'b0}} : me_sad_rdata[c*SAD_W+:SAD_W]);
            end
        end
    end

    // SAD RAM PORT
    assign me_sadram_rd_req = me_valid_s4 && me_tag_s4[T_LAST] && !me_tag_s4[T_RFIRST];
    assign me_sad_raddr = me_tag_s4[T_BLK+:BLOCK_AW];
    assign me_sadram_wr_req = me_valid_s6 && me_tag_s6[T_LAST] && !me_tag_s6[T_RLAST];
    assign me_sad_waddr = me_tag_s6[T_BLK+:BLOCK_AW];
    assign me_sad_wdata = me_sad_s6;

    // BLOCK OUT
    assign me_blk_valid = me_valid_s6 && me_tag_s6[T_LAST] && me_tag_s6[T_RLAST];
    assign me_blk_sad = me_sad_s6;
    assign me_blk_tag = me_tag_s6[TAG_W-1:T_LEFT];
    assign me_sad_busy = me_valid_s1 || me_valid_s2 || me_valid_s3 || me_valid_s4 || me_valid_s5 || me_valid_s6;

endmodule
