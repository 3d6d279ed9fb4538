// Motion vector decision per block: exclusion, minimum tree, zero bias and statistics.
module stn_me_decide #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    me_blk_valid,
    me_blk_sad,
    me_blk_tag,
    me_fr_ctx,
    me_fr_ref_valid,
    me_fr_force_zero,
    me_fr_bias,
    me_vecram_wr,
    me_vec_wpar,
    me_vec_waddr,
    me_vec_wdata,
    me_vec_rows,
    me_sad_valid,
    me_sad_ctx,
    me_sad_value,
    me_poison,
    me_poison_ctx,
    me_dec_busy
);

    `include "stn_defs.vh"

    localparam R = SEARCH_RANGE;
    localparam SADS_W = CAND_N * SAD_W;
    localparam MARGIN_W = 2;
    localparam CENTER = CAND_N / 2;
    localparam LEVELS = $clog2(CAND_N);

    // BLOCK TAG FIELDS
    localparam B_LEFT = 0;
    localparam B_RIGHT0 = 1;  // last block column
    localparam B_RIGHT2 = 2;  // block column before a two-column last one
    localparam B_TOP = 3;
    localparam B_POISON = 4;
    localparam B_VPAR = 5;
    localparam B_BM = 6;
    localparam B_BLK = B_BM + MARGIN_W;
    localparam BTAG_W = B_BLK + BLOCK_AW;

    // TREE NODE FIELDS
    localparam N_VX = 0;
    localparam N_VY = VEC_W;
    localparam N_SAD = 2 * VEC_W;
    localparam N_VALID = N_SAD + SAD_W;
    localparam NODE_W = N_VALID + 1;

    input wire clk;
    input wire rst_n;
    input wire me_blk_valid;
    input wire [SADS_W-1:0] me_blk_sad;
    input wire [BTAG_W-1:0] me_blk_tag;
    input wire me_fr_ctx;
    input wire me_fr_ref_valid;
    input wire me_fr_force_zero;
    input wire [BIAS_W-1:0] me_fr_bias;
    output reg me_vecram_wr;
    output reg me_vec_wpar;
    output reg [BLOCK_AW-1:0] me_vec_waddr;
    output reg [VEC_ENTRY_W-1:0] me_vec_wdata;
    output reg [CNT_W-1:0] me_vec_rows;
    output reg me_sad_valid;
    output reg me_sad_ctx;
    output reg [SAD_W-1:0] me_sad_value;
    output reg me_poison;
    output reg me_poison_ctx;
    output wire me_dec_busy;

    // LEAVES
    // A candidate is left out when the displaced block leaves the frame. The margins
    // are zero at an edge, two beside a two-column last block and unlimited elsewhere.
    wire [MARGIN_W-1:0] bmargin = me_blk_tag[B_BM+:MARGIN_W];
    reg [CAND_N*NODE_W-1:0] leaf;

    integer dy;
    integer dx;
    integer idx;
    always @(*) begin
        leaf = {(CAND_N * NODE_W) {1'b0}};
        for (dy = -R; dy <= R; dy = dy + 1) begin
            for (dx = -R; dx <= R; dx = dx + 1) begin
                idx = (dy + R) * CAND_SIDE + (dx + R);
                leaf[idx*NODE_W+N_VX+:VEC_W] = {dx[VEC_W-2:0], 1'b0};
                leaf[idx*NODE_W+N_VY+:VEC_W] = {dy[VEC_W-2:0], 1'b0};
                leaf[idx*NODE_W+N_SAD+:SAD_W] = me_blk_sad[idx*SAD_W+:SAD_W];
                leaf[idx*NODE_W+N_VALID] =
                    !((dy == 0) && (dx == 0)) &&
                    !((dx < 0) && me_blk_tag[B_LEFT]) &&
                    !((dx > 0) && me_blk_tag[B_RIGHT0]) &&
                    !((dx > 2) && me_blk_tag[B_RIGHT2]) &&
                    !((dy < 0) && me_blk_tag[B_TOP]) &&
                    !((dy > 0) && (dy > bmargin));
            end
        end
    end

    // MINIMUM TREE
    // Each level keeps the left node unless the right one is strictly smaller, so the
    // first minimum in raster order wins.
    function [NODE_W-1:0] pick;
        input [NODE_W-1:0] left_node;
        input [NODE_W-1:0] right_node;
        begin
            if (right_node[N_VALID] &&
                (!left_node[N_VALID] || (right_node[N_SAD+:SAD_W] < left_node[N_SAD+:SAD_W]))) begin
                pick = right_node;
            end else begin
                pick = left_node;
            end
        end
    endfunction

    reg     [CAND_N*NODE_W-1:0] me_tree_q   [0:LEVELS];
    reg     [        SAD_W-1:0] me_zero_q   [0:LEVELS];
    reg     [       BTAG_W-1:0] me_tag_q    [0:LEVELS];
    reg     [         LEVELS:0] me_dvalid_q;

    integer                     lvl;
    integer                     n;
    always @(posedge clk) begin
        me_tree_q[0] <= leaf;
        me_zero_q[0] <= me_blk_sad[CENTER*SAD_W+:SAD_W];
        me_tag_q[0]  <= me_blk_tag;
        for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
            for (n = 0; n < CAND_N; n = n + 1) begin
                if (2 * n + 1 < CAND_N) begin
                    me_tree_q[lvl+1][n*NODE_W+:NODE_W] <=
                        pick(me_tree_q[lvl][2*n*NODE_W+:NODE_W], me_tree_q[lvl][(2*n+1)*NODE_W+:NODE_W]);
                end else if (2 * n < CAND_N) begin
                    me_tree_q[lvl+1][n*NODE_W+:NODE_W] <= me_tree_q[lvl][2*n*NODE_W+:NODE_W];
                end else begin
                    me_tree_q[lvl+1][n*NODE_W+:NODE_W] <= {NODE_W{1'b0}};
                end
            end
            me_zero_q[lvl+1] <= me_zero_q[lvl];
            me_tag_q[lvl+1]  <= me_tag_q[lvl];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_dvalid_q <= {(LEVELS + 1) {1'b0}};
        end else begin
            me_dvalid_q <= {me_dvalid_q[LEVELS-1:0], me_blk_valid};
        end
    end

    // ZERO BIAS
    wire [NODE_W-1:0] best_node = me_tree_q[LEVELS][0+:NODE_W];
    wire [SAD_W-1:0] zero_sad = me_zero_q[LEVELS];
    wire [BTAG_W-1:0] fin_tag = me_tag_q[LEVELS];
    wire fin_valid = me_dvalid_q[LEVELS];
    wire [SAD_W:0] biased = {1'b0, best_node[N_SAD+:SAD_W]} + {1'b0, me_fr_bias};
    wire take = me_fr_ref_valid && !me_fr_force_zero && best_node[N_VALID] && (biased < {1'b0, zero_sad});
    wire row_poison = me_fr_ref_valid && fin_tag[B_POISON];

    // VECTOR AND STATISTICS
    reg me_vec_end;  // last block of the block row

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_vecram_wr  <= 1'b0;
            me_vec_wpar   <= 1'b0;
            me_vec_waddr  <= {BLOCK_AW{1'b0}};
            me_vec_wdata  <= {VEC_ENTRY_W{1'b0}};
            me_vec_end    <= 1'b0;
            me_vec_rows   <= {CNT_W{1'b0}};
            me_sad_valid  <= 1'b0;
            me_sad_ctx    <= 1'b0;
            me_sad_value  <= {SAD_W{1'b0}};
            me_poison     <= 1'b0;
            me_poison_ctx <= 1'b0;
        end else begin
            me_vecram_wr <= fin_valid;
            if (fin_valid) begin
                me_vec_wpar  <= fin_tag[B_VPAR];
                me_vec_waddr <= fin_tag[B_BLK+:BLOCK_AW];
                me_vec_wdata <= {row_poison, take ? best_node[N_VX+:2*VEC_W] : {(2 * VEC_W) {1'b0}}};
                me_vec_end   <= fin_tag[B_RIGHT0];
                me_sad_value <= take ? best_node[N_SAD+:SAD_W] : zero_sad;
                me_sad_ctx   <= me_fr_ctx;
            end
            me_sad_valid  <= fin_valid && me_fr_ref_valid && !fin_tag[B_POISON];
            me_poison     <= fin_valid && fin_tag[B_RIGHT0] && row_poison;
            me_poison_ctx <= me_fr_ctx;
            if (me_vecram_wr && me_vec_end) begin
                me_vec_rows <= me_vec_rows + 1'b1;
            end
        end
    end

    assign me_dec_busy = (|me_dvalid_q) || me_vecram_wr;

endmodule
