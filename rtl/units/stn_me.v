// Motion search unit: proxy rows, full search per 8x8 block and the vector buffer.
module stn_me #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    regs_flush,
    band_cp_valid,
    band_cp_data,
    band_cp_eol,
    band_cp_sof,
    band_cp_ctx,
    me_cp_done,
    band_rp_valid,
    band_rp_data,
    band_rp_eol,
    band_rp_poison,
    me_rp_busy,
    me_rp_done,
    band_vec_raddr,
    me_vec_rdata,
    me_vec_rows,
    band_vec_done,
    me_sad_valid,
    me_sad_ctx,
    me_sad_value,
    me_poison,
    me_poison_ctx
);

    `include "stn_defs.vh"

    localparam PAIR_W = 2 * ENTRY_W;
    localparam PWORD_W = PROXY_ENTRY * PROXY_W;
    localparam SADS_W = CAND_N * SAD_W;
    localparam LANES = CAND_SIDE;
    localparam SLOT_W = $clog2(RPROXY_ROWS);
    localparam SEL_W = $clog2(PROXY_ENTRY);
    localparam MARGIN_W = 2;
    localparam BTAG_W = 8 + BLOCK_AW;
    localparam CP_ATTR = 2;  // {ctx, sof}

    input wire clk;
    input wire rst_n;
    input wire [2*CFG_W-1:0] regs_cfg;
    input wire regs_flush;
    input wire band_cp_valid;
    input wire [PAIR_W-1:0] band_cp_data;
    input wire band_cp_eol;
    input wire band_cp_sof;
    input wire band_cp_ctx;
    output wire [CNT_W-1:0] me_cp_done;
    input wire band_rp_valid;
    input wire [PAIR_W-1:0] band_rp_data;
    input wire band_rp_eol;
    input wire band_rp_poison;
    output wire me_rp_busy;
    output wire [CNT_W-1:0] me_rp_done;
    input wire [BLOCK_AW:0] band_vec_raddr;
    output wire [VEC_ENTRY_W-1:0] me_vec_rdata;
    output wire [CNT_W-1:0] me_vec_rows;
    input wire [CNT_W-1:0] band_vec_done;
    output wire me_sad_valid;
    output wire me_sad_ctx;
    output wire [SAD_W-1:0] me_sad_value;
    output wire me_poison;
    output wire me_poison_ctx;

    // RAM REQUESTS
    wire [        CPROXY_ROWS-1:0] me_cpram_wr_req;
    wire [        CPROXY_ROWS-1:0] me_cpram_rd_req;
    wire [        RPROXY_ROWS-1:0] me_rpram_wr_req;
    wire [        RPROXY_ROWS-1:0] me_rpram_rd_req;
    wire                           me_sadram_wr_req;
    wire                           me_sadram_rd_req;
    wire [                    1:0] me_vecram_wr_req;
    wire [                    1:0] me_vecram_rd_req;

    // CURRENT PROXY BUILD
    wire [              CNT_W-1:0] me_cp_rows;
    wire [            RING_AW-1:0] me_cp_waddr;
    wire [            PWORD_W-1:0] me_cp_wdata;
    wire [CPROXY_ROWS*CP_ATTR-1:0] me_cp_attr;
    /* verilator lint_off UNUSEDSIGNAL */
    wire                           me_cp_busy;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_me_proxy #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH),
        .ROWS            (CPROXY_ROWS),
        .ATTR_W          (CP_ATTR)
    ) u_cur (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_flush     (1'b0),
        .band_pair_valid(band_cp_valid),
        .band_pair_data (band_cp_data),
        .band_pair_eol  (band_cp_eol),
        .band_pair_attr ({band_cp_ctx, band_cp_sof}),
        .me_rows        (me_cp_rows),
        .me_busy        (me_cp_busy),
        .me_wr_req      (me_cpram_wr_req),
        .me_wr_addr     (me_cp_waddr),
        .me_wr_data     (me_cp_wdata),
        .me_row_attr    (me_cp_attr)
    );

    // REFERENCE PROXY BUILD
    wire [      CNT_W-1:0] me_rp_rows;
    wire [    RING_AW-1:0] me_rp_waddr;
    wire [    PWORD_W-1:0] me_rp_wdata;
    wire [RPROXY_ROWS-1:0] me_rp_poison;

    stn_me_proxy #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH),
        .ROWS            (RPROXY_ROWS),
        .ATTR_W          (1)
    ) u_ref (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_flush     (regs_flush),
        .band_pair_valid(band_rp_valid),
        .band_pair_data (band_rp_data),
        .band_pair_eol  (band_rp_eol),
        .band_pair_attr (band_rp_eol && band_rp_poison),
        .me_rows        (me_rp_rows),
        .me_busy        (me_rp_busy),
        .me_wr_req      (me_rpram_wr_req),
        .me_wr_addr     (me_rp_waddr),
        .me_wr_data     (me_rp_wdata),
        .me_row_attr    (me_rp_poison)
    );

    // ROW SEQUENCER
    wire                    me_pipe_busy;
    wire                    me_fr_ctx;

    // Sequencer state seen only by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [       CNT_W-1:0] me_vec_claim;
    wire [       CNT_W-1:0] me_srch_row;
    wire [       CNT_W-1:0] me_rp_pos;
    wire [    MARGIN_W-1:0] me_rp_need;
    wire                    me_run;
    wire                    me_fr_ref_present;
    /* verilator lint_on UNUSEDSIGNAL */

    wire                    me_fr_ref_valid;
    wire                    me_fr_force_zero;
    wire [      BIAS_W-1:0] me_fr_bias;
    wire [     RING_AW-1:0] me_rd_addr;
    wire                    me_cur_slot;
    wire [LANES*SLOT_W-1:0] me_lane_slot;
    wire                    me_col_valid_s0;
    wire                    me_col_load_s0;
    wire [       SEL_W-1:0] me_col_sel_s0;
    wire                    me_col_in_s0;
    wire                    me_col_first_s0;
    wire                    me_col_last_s0;
    wire [    BLOCK_AW-1:0] me_col_blk_s0;
    wire                    me_col_left_s0;
    wire                    me_col_right0_s0;
    wire                    me_col_right2_s0;
    wire                    me_row_first;
    wire                    me_row_last;
    wire                    me_row_top;
    wire [    MARGIN_W-1:0] me_row_bmargin;
    wire                    me_row_poison;
    wire                    me_row_vpar;

    stn_me_ctrl #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_ctrl (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_cfg         (regs_cfg),
        .regs_flush       (regs_flush),
        .me_cp_rows       (me_cp_rows),
        .me_cp_attr       (me_cp_attr),
        .me_rp_rows       (me_rp_rows),
        .me_rp_poison     (me_rp_poison),
        .band_vec_done    (band_vec_done),
        .me_pipe_busy     (me_pipe_busy),
        .me_cp_done       (me_cp_done),
        .me_rp_done       (me_rp_done),
        .me_vec_claim     (me_vec_claim),
        .me_srch_row      (me_srch_row),
        .me_rp_pos        (me_rp_pos),
        .me_rp_need       (me_rp_need),
        .me_run           (me_run),
        .me_fr_ctx        (me_fr_ctx),
        .me_fr_ref_present(me_fr_ref_present),
        .me_fr_ref_valid  (me_fr_ref_valid),
        .me_fr_force_zero (me_fr_force_zero),
        .me_fr_bias       (me_fr_bias),
        .me_cp_rd_req     (me_cpram_rd_req),
        .me_rp_rd_req     (me_rpram_rd_req),
        .me_rd_addr       (me_rd_addr),
        .me_cur_slot      (me_cur_slot),
        .me_lane_slot     (me_lane_slot),
        .me_col_valid_s0  (me_col_valid_s0),
        .me_col_load_s0   (me_col_load_s0),
        .me_col_sel_s0    (me_col_sel_s0),
        .me_col_in_s0     (me_col_in_s0),
        .me_col_first_s0  (me_col_first_s0),
        .me_col_last_s0   (me_col_last_s0),
        .me_col_blk_s0    (me_col_blk_s0),
        .me_col_left_s0   (me_col_left_s0),
        .me_col_right0_s0 (me_col_right0_s0),
        .me_col_right2_s0 (me_col_right2_s0),
        .me_row_first     (me_row_first),
        .me_row_last      (me_row_last),
        .me_row_top       (me_row_top),
        .me_row_bmargin   (me_row_bmargin),
        .me_row_poison    (me_row_poison),
        .me_row_vpar      (me_row_vpar)
    );

    // PROXY ROW RAMS
    // A row RAM is written only while its row is being built and read only once the row
    // is complete, so the write takes the port whenever it asks.
    wire [CPROXY_ROWS*PWORD_W-1:0] me_cp_rdata;
    wire [RPROXY_ROWS*PWORD_W-1:0] me_rp_rdata;

    genvar s;
    generate
        for (s = 0; s < CPROXY_ROWS; s = s + 1) begin : g_cpram
            stn_ram_sp #(
                .DATA_W(PWORD_W),
                .DEPTH (RING_DEPTH)
            ) u_ram (
                .clk  (clk),
                .en   (me_cpram_wr_req[s] || me_cpram_rd_req[s]),
                .we   (me_cpram_wr_req[s]),
                .addr (me_cpram_wr_req[s] ? me_cp_waddr : me_rd_addr),
                .wdata(me_cp_wdata),
                .rdata(me_cp_rdata[s*PWORD_W+:PWORD_W])
            );
        end

        for (s = 0; s < RPROXY_ROWS; s = s + 1) begin : g_rpram
            stn_ram_sp #(
                .DATA_W(PWORD_W),
                .DEPTH (RING_DEPTH)
            ) u_ram (
                .clk  (clk),
                .en   (me_rpram_wr_req[s] || me_rpram_rd_req[s]),
                .we   (me_rpram_wr_req[s]),
                .addr (me_rpram_wr_req[s] ? me_rp_waddr : me_rd_addr),
                .wdata(me_rp_wdata),
                .rdata(me_rp_rdata[s*PWORD_W+:PWORD_W])
            );
        end
    endgenerate

    // SEARCH DATAPATH
    wire [  SADS_W-1:0] me_sad_rdata;
    wire [BLOCK_AW-1:0] me_sad_raddr;
    wire [BLOCK_AW-1:0] me_sad_waddr;
    wire [  SADS_W-1:0] me_sad_wdata;
    wire                me_blk_valid;
    wire [  SADS_W-1:0] me_blk_sad;
    wire [  BTAG_W-1:0] me_blk_tag;
    wire                me_sad_busy;

    stn_me_sad #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_sad (
        .clk             (clk),
        .rst_n           (rst_n),
        .me_col_valid_s0 (me_col_valid_s0),
        .me_col_load_s0  (me_col_load_s0),
        .me_col_sel_s0   (me_col_sel_s0),
        .me_col_in_s0    (me_col_in_s0),
        .me_col_first_s0 (me_col_first_s0),
        .me_col_last_s0  (me_col_last_s0),
        .me_col_blk_s0   (me_col_blk_s0),
        .me_col_left_s0  (me_col_left_s0),
        .me_col_right0_s0(me_col_right0_s0),
        .me_col_right2_s0(me_col_right2_s0),
        .me_row_first    (me_row_first),
        .me_row_last     (me_row_last),
        .me_row_top      (me_row_top),
        .me_row_bmargin  (me_row_bmargin),
        .me_row_poison   (me_row_poison),
        .me_row_vpar     (me_row_vpar),
        .me_cur_slot     (me_cur_slot),
        .me_lane_slot    (me_lane_slot),
        .me_cp_rdata     (me_cp_rdata),
        .me_rp_rdata     (me_rp_rdata),
        .me_sad_rdata    (me_sad_rdata),
        .me_sadram_rd_req(me_sadram_rd_req),
        .me_sadram_wr_req(me_sadram_wr_req),
        .me_sad_raddr    (me_sad_raddr),
        .me_sad_waddr    (me_sad_waddr),
        .me_sad_wdata    (me_sad_wdata),
        .me_blk_valid    (me_blk_valid),
        .me_blk_sad      (me_blk_sad),
        .me_blk_tag      (me_blk_tag),
        .me_sad_busy     (me_sad_busy)
    );

    // SAD RAM
    stn_ram_sp #(
        .DATA_W(SADS_W),
        .DEPTH (BLOCK_COLS)
    ) u_sad_ram (
        .clk  (clk),
        .en   (me_sadram_wr_req || me_sadram_rd_req),
        .we   (me_sadram_wr_req),
        .addr (me_sadram_wr_req ? me_sad_waddr : me_sad_raddr),
        .wdata(me_sad_wdata),
        .rdata(me_sad_rdata)
    );

    // DECISION
    wire                   me_vecram_wr;
    wire                   me_vec_wpar;
    wire [   BLOCK_AW-1:0] me_vec_waddr;
    wire [VEC_ENTRY_W-1:0] me_vec_wdata;
    wire                   me_dec_busy;

    stn_me_decide #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_decide (
        .clk             (clk),
        .rst_n           (rst_n),
        .me_blk_valid    (me_blk_valid),
        .me_blk_sad      (me_blk_sad),
        .me_blk_tag      (me_blk_tag),
        .me_fr_ctx       (me_fr_ctx),
        .me_fr_ref_valid (me_fr_ref_valid),
        .me_fr_force_zero(me_fr_force_zero),
        .me_fr_bias      (me_fr_bias),
        .me_vecram_wr    (me_vecram_wr),
        .me_vec_wpar     (me_vec_wpar),
        .me_vec_waddr    (me_vec_waddr),
        .me_vec_wdata    (me_vec_wdata),
        .me_vec_rows     (me_vec_rows),
        .me_sad_valid    (me_sad_valid),
        .me_sad_ctx      (me_sad_ctx),
        .me_sad_value    (me_sad_value),
        .me_poison       (me_poison),
        .me_poison_ctx   (me_poison_ctx),
        .me_dec_busy     (me_dec_busy)
    );

    assign me_pipe_busy = me_sad_busy || me_dec_busy;

    // VECTOR BUFFER
    // One RAM per block-row parity. The band reads every clock, so a write takes the
    // port. The credit keeps the band off the parity being written.
    wire [     BLOCK_AW-1:0] vec_raddr = band_vec_raddr[BLOCK_AW-1:0];
    wire                     vec_rpar = band_vec_raddr[BLOCK_AW];
    wire [2*VEC_ENTRY_W-1:0] me_vec_q;
    reg                      me_vec_rpar_q;

    assign me_vecram_wr_req[0] = me_vecram_wr && !me_vec_wpar;
    assign me_vecram_wr_req[1] = me_vecram_wr && me_vec_wpar;
    assign me_vecram_rd_req[0] = !vec_rpar;
    assign me_vecram_rd_req[1] = vec_rpar;

    generate
        for (s = 0; s < 2; s = s + 1) begin : g_vecram
            stn_ram_sp #(
                .DATA_W(VEC_ENTRY_W),
                .DEPTH (BLOCK_COLS)
            ) u_ram (
                .clk  (clk),
                .en   (me_vecram_wr_req[s] || me_vecram_rd_req[s]),
                .we   (me_vecram_wr_req[s]),
                .addr (me_vecram_wr_req[s] ? me_vec_waddr : vec_raddr),
                .wdata(me_vec_wdata),
                .rdata(me_vec_q[s*VEC_ENTRY_W+:VEC_ENTRY_W])
            );
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_vec_rpar_q <= 1'b0;
        end else begin
            me_vec_rpar_q <= vec_rpar;
        end
    end

    assign me_vec_rdata = me_vec_q[me_vec_rpar_q*VEC_ENTRY_W+:VEC_ENTRY_W];

endmodule
