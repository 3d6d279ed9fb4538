// Motion search row sequencer: frame set-up, row start, column stream and releases.
module stn_me_ctrl #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    regs_flush,
    me_cp_rows,
    me_cp_attr,
    me_rp_rows,
    me_rp_poison,
    band_vec_done,
    me_pipe_busy,
    me_cp_done,
    me_rp_done,
    me_vec_claim,
    me_srch_row,
    me_rp_pos,
    me_rp_need,
    me_run,
    me_fr_ctx,
    me_fr_ref_present,
    me_fr_ref_valid,
    me_fr_force_zero,
    me_fr_bias,
    me_cp_rd_req,
    me_rp_rd_req,
    me_rd_addr,
    me_cur_slot,
    me_lane_slot,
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
    me_row_vpar
);

    `include "stn_defs.vh"

    localparam R = SEARCH_RANGE;
    localparam LANES = CAND_SIDE;
    localparam SLOT_W = $clog2(RPROXY_ROWS);
    localparam SEL_W = $clog2(PROXY_ENTRY);
    localparam ENTRY_B = $clog2(ENTRY_PIX);
    localparam COL_W = $clog2(MAX_WIDTH / 2 + 8);
    localparam PROW_W = HEIGHT_W - 1;
    localparam MARGIN_W = 2;

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_PREP = 3'd1;
    localparam [2:0] ST_CALC = 3'd2;
    localparam [2:0] ST_WAIT = 3'd3;
    localparam [2:0] ST_RUN = 3'd4;
    localparam [2:0] ST_DONE = 3'd5;

    localparam integer SLOT_TOP_I = RPROXY_ROWS - 1;
    localparam integer WORD_ROUND_I = ENTRY_PIX - 1;
    localparam integer BLK_ROUND_I = 7;
    localparam integer VEC_ROWS_I = 2;  // vector buffer depth in block rows

    localparam [SLOT_W:0] SLOT_N = RPROXY_ROWS[SLOT_W:0];
    localparam [SLOT_W-1:0] SLOT_TOP = SLOT_TOP_I[SLOT_W-1:0];
    localparam [COL_W-1:0] COL_R = R[COL_W-1:0];
    localparam [PROW_W-1:0] ROW_R = R[PROW_W-1:0];
    localparam [MARGIN_W-1:0] NEED_R = R[MARGIN_W-1:0];
    localparam [CNT_W-1:0] CNT_R = R[CNT_W-1:0];
    localparam [CNT_W-1:0] VEC_ROWS = VEC_ROWS_I[CNT_W-1:0];
    localparam [WIDTH_W:0] WORD_ROUND = WORD_ROUND_I[WIDTH_W:0];
    localparam [WIDTH_W:0] BLK_ROUND = BLK_ROUND_I[WIDTH_W:0];
    localparam [BLOCK_AW-1:0] BLK_TWO = 2;

    input wire clk;
    input wire rst_n;
    input wire [2*CFG_W-1:0] regs_cfg;
    input wire regs_flush;
    input wire [CNT_W-1:0] me_cp_rows;  // complete current proxy rows
    input wire [2*CPROXY_ROWS-1:0] me_cp_attr;  // per slot {ctx, sof}
    input wire [CNT_W-1:0] me_rp_rows;  // complete reference proxy rows
    input wire [RPROXY_ROWS-1:0] me_rp_poison;
    input wire [CNT_W-1:0] band_vec_done;
    input wire me_pipe_busy;
    output reg [CNT_W-1:0] me_cp_done;
    output reg [CNT_W-1:0] me_rp_done;
    output reg [CNT_W-1:0] me_vec_claim;
    output wire [CNT_W-1:0] me_srch_row;
    output reg [CNT_W-1:0] me_rp_pos;
    output reg [MARGIN_W-1:0] me_rp_need;
    output wire me_run;
    output reg me_fr_ctx;
    output reg me_fr_ref_present;
    output reg me_fr_ref_valid;
    output reg me_fr_force_zero;
    output reg [BIAS_W-1:0] me_fr_bias;
    output wire [CPROXY_ROWS-1:0] me_cp_rd_req;
    output wire [RPROXY_ROWS-1:0] me_rp_rd_req;
    output wire [RING_AW-1:0] me_rd_addr;
    output reg me_cur_slot;
    output wire [LANES*SLOT_W-1:0] me_lane_slot;
    output wire me_col_valid_s0;
    output wire me_col_load_s0;
    output wire [SEL_W-1:0] me_col_sel_s0;
    output wire me_col_in_s0;
    output wire me_col_first_s0;
    output wire me_col_last_s0;
    output wire [BLOCK_AW-1:0] me_col_blk_s0;
    output wire me_col_left_s0;
    output wire me_col_right0_s0;
    output wire me_col_right2_s0;
    output reg me_row_first;
    output reg me_row_last;
    output reg me_row_top;
    output reg [MARGIN_W-1:0] me_row_bmargin;
    output reg me_row_poison;
    output reg me_row_vpar;

    // SEQUENCER STATE
    reg  [             2:0] me_state;
    reg  [       CNT_W-1:0] me_srch_cnt;  // rows whose search has started

    // FRAME CONTEXT
    wire [             1:0] cp_attr = me_cp_attr[me_srch_cnt[0]*2+:2];
    wire                    cp_sof = cp_attr[0];
    wire                    cp_ctx = cp_attr[1];

    // Only the geometry, the reference decisions and the bias are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [       CFG_W-1:0] cfg = cp_ctx ? regs_cfg[CFG_W+:CFG_W] : regs_cfg[0+:CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */

    // Upper bits are zero for every legal width, and H is even.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [     WIDTH_W-1:0] cfg_width = cfg[CFG_WIDTH_LSB+:WIDTH_W];
    wire [    HEIGHT_W-1:0] cfg_height = cfg[CFG_HEIGHT_LSB+:HEIGHT_W];
    wire [       WIDTH_W:0] cfg_blocks = ({1'b0, cfg_width} + BLK_ROUND) >> 3;
    wire [       WIDTH_W:0] cfg_words = ({1'b0, cfg_width} + WORD_ROUND) >> ENTRY_B;
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAME GEOMETRY
    reg  [       COL_W-1:0] me_fr_half;  // W/2 proxy columns
    reg  [       COL_W-1:0] me_fr_col_end;  // last stream column of a row
    reg  [     RING_AW-1:0] me_fr_word_last;
    reg  [    BLOCK_AW-1:0] me_fr_blk_last;
    reg  [    BLOCK_AW-1:0] me_fr_blk_prev;
    reg                     me_fr_part;  // last block column is two proxy columns wide
    reg  [      PROW_W-1:0] me_fr_row_last;

    // ROW STATE
    reg  [      PROW_W-1:0] me_row;
    reg                     me_row_end;  // last proxy row of the frame
    reg  [      SLOT_W-1:0] me_rp_used_slot;
    reg  [       CNT_W-1:0] me_rp_used;
    reg  [      SLOT_W-1:0] me_rp_pos_slot;
    reg  [       LANES-1:0] me_lane_on;
    reg  [LANES*SLOT_W-1:0] me_lane_slot_q;

    // The slot select reaches 2^SLOT_W rows; rows past RPROXY_ROWS read as clean.
    localparam SLOTS_POW2 = 1 << SLOT_W;
    wire [SLOTS_POW2-1:0] rp_poison_pad;

    generate
        if (SLOTS_POW2 > RPROXY_ROWS) begin : g_poison_pad
            assign rp_poison_pad = {{(SLOTS_POW2 - RPROXY_ROWS) {1'b0}}, me_rp_poison};
        end else begin : g_poison_exact
            assign rp_poison_pad = me_rp_poison;
        end
    endgenerate
    reg  [      RPROXY_ROWS-1:0] me_lane_mask;
    reg  [            COL_W-1:0] me_col;

    wire [           PROW_W-1:0] rows_below = me_fr_row_last - me_row;

    // LANE MAPPING
    // Lane d carries proxy row p + d - R. Its slot is fixed for the row, and lanes
    // outside the frame are never read because the builder may be filling that slot.
    wire [            LANES-1:0] lane_on_next;
    wire [     LANES*SLOT_W-1:0] lane_slot_next;
    wire [LANES*RPROXY_ROWS-1:0] lane_hit;
    wire [            LANES-1:0] lane_poison;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            localparam integer STEP_I = (lane + RPROXY_ROWS - R) % RPROXY_ROWS;
            localparam integer GAP_I = (lane < R) ? (R - lane) : (lane - R);
            localparam [SLOT_W:0] STEP = STEP_I[SLOT_W:0];
            localparam [PROW_W-1:0] GAP = GAP_I[PROW_W-1:0];

            wire [SLOT_W:0] slot_sum = {1'b0, me_rp_pos_slot} + STEP;
            wire [SLOT_W-1:0] slot_wrap = slot_sum[SLOT_W-1:0] - SLOT_N[SLOT_W-1:0];
            wire [SLOT_W-1:0] slot_q = me_lane_slot_q[lane*SLOT_W+:SLOT_W];
            wire in_frame;

            if (lane < R) begin : g_above
                assign in_frame = (me_row >= GAP);
            end else if (lane > R) begin : g_below
                assign in_frame = (rows_below >= GAP);
            end else begin : g_center
                assign in_frame = 1'b1;
            end

            assign lane_slot_next[lane*SLOT_W+:SLOT_W] = (slot_sum >= SLOT_N) ? slot_wrap : slot_sum[SLOT_W-1:0];
            assign lane_on_next[lane] = me_fr_ref_present && in_frame;
            assign lane_hit[lane*RPROXY_ROWS+:RPROXY_ROWS] =
                {{(RPROXY_ROWS - 1) {1'b0}}, lane_on_next[lane]} << lane_slot_next[lane*SLOT_W+:SLOT_W];
            assign lane_poison[lane] = me_lane_on[lane] && rp_poison_pad[slot_q];
        end
    endgenerate

    reg [RPROXY_ROWS-1:0] lane_mask_next;

    integer d;
    always @(*) begin
        lane_mask_next = {RPROXY_ROWS{1'b0}};
        for (d = 0; d < LANES; d = d + 1) begin
            lane_mask_next = lane_mask_next | lane_hit[d*RPROXY_ROWS+:RPROXY_ROWS];
        end
    end

    // ROW POISON
    wire row_poison_next = |lane_poison;

    // START CONDITIONS
    wire [CNT_W-1:0] rp_ahead = me_rp_rows - me_rp_pos;
    wire [CNT_W-1:0] vec_ahead = me_vec_claim - band_vec_done;
    wire ref_ok = !me_fr_ref_present || (rp_ahead > {{(CNT_W - MARGIN_W) {1'b0}}, me_rp_need});
    wire vec_ok = !me_row_last || (vec_ahead < VEC_ROWS);
    wire cp_ready = (me_cp_rows != me_srch_cnt);

    // SEQUENCER
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_state          <= ST_IDLE;
            me_srch_cnt       <= {CNT_W{1'b0}};
            me_cp_done        <= {CNT_W{1'b0}};
            me_vec_claim      <= {CNT_W{1'b0}};
            me_fr_ctx         <= 1'b0;
            me_fr_ref_present <= 1'b0;
            me_fr_ref_valid   <= 1'b0;
            me_fr_force_zero  <= 1'b0;
            me_fr_bias        <= {BIAS_W{1'b0}};
            me_fr_half        <= {COL_W{1'b0}};
            me_fr_col_end     <= {COL_W{1'b0}};
            me_fr_word_last   <= {RING_AW{1'b0}};
            me_fr_blk_last    <= {BLOCK_AW{1'b0}};
            me_fr_blk_prev    <= {BLOCK_AW{1'b0}};
            me_fr_part        <= 1'b0;
            me_fr_row_last    <= {PROW_W{1'b0}};
            me_row            <= {PROW_W{1'b0}};
            me_row_end        <= 1'b0;
            me_row_first      <= 1'b0;
            me_row_last       <= 1'b0;
            me_row_top        <= 1'b0;
            me_row_bmargin    <= {MARGIN_W{1'b0}};
            me_row_poison     <= 1'b0;
            me_row_vpar       <= 1'b0;
            me_rp_need        <= {MARGIN_W{1'b0}};
            me_cur_slot       <= 1'b0;
            me_lane_on        <= {LANES{1'b0}};
            me_lane_slot_q    <= {(LANES * SLOT_W) {1'b0}};
            me_lane_mask      <= {RPROXY_ROWS{1'b0}};
            me_col            <= {COL_W{1'b0}};
        end else begin
            case (me_state)
                ST_IDLE: begin
                    if (cp_ready) begin
                        me_state <= ST_PREP;
                    end
                end

                // A new frame waits for the last one to leave the pipeline, because the
                // decision reads the frame registers.
                ST_PREP: begin
                    if (!cp_sof) begin
                        me_row   <= me_row + 1'b1;
                        me_state <= ST_CALC;
                    end else if (!me_pipe_busy) begin
                        me_row            <= {PROW_W{1'b0}};
                        me_fr_ctx         <= cp_ctx;
                        me_fr_ref_present <= cfg[CFG_REF_PRESENT];
                        me_fr_ref_valid   <= cfg[CFG_REF_VALID];
                        me_fr_force_zero  <= cfg[CFG_FORCE_ZERO];
                        me_fr_bias        <= cfg[CFG_BIAS_LSB+:BIAS_W];
                        me_fr_half        <= cfg_width[COL_W:1];
                        me_fr_col_end     <= {cfg_blocks[COL_W-3:0], 2'b00} + COL_R - 1'b1;
                        me_fr_word_last   <= cfg_words[RING_AW-1:0] - 1'b1;
                        me_fr_blk_last    <= cfg_blocks[BLOCK_AW-1:0] - 1'b1;
                        me_fr_blk_prev    <= cfg_blocks[BLOCK_AW-1:0] - BLK_TWO;
                        me_fr_part        <= cfg_width[2];
                        me_fr_row_last    <= cfg_height[HEIGHT_W-1:1] - 1'b1;
                        me_state          <= ST_CALC;
                    end
                end

                ST_CALC: begin
                    me_row_first   <= (me_row[1:0] == 2'd0);
                    me_row_last    <= (me_row[1:0] == 2'd3) || (rows_below == {PROW_W{1'b0}});
                    me_row_end     <= (rows_below == {PROW_W{1'b0}});
                    me_row_top     <= (me_row[PROW_W-1:2] == {(PROW_W - 2) {1'b0}});
                    me_row_bmargin <= (rows_below >= 3) ? 2'd3 : rows_below[MARGIN_W-1:0];
                    me_rp_need     <= (rows_below >= ROW_R) ? NEED_R : rows_below[MARGIN_W-1:0];
                    me_cur_slot    <= me_srch_cnt[0];
                    me_lane_on     <= lane_on_next;
                    me_lane_slot_q <= lane_slot_next;
                    me_lane_mask   <= lane_mask_next;
                    me_state       <= ST_WAIT;
                end

                ST_WAIT: begin
                    if (ref_ok && vec_ok) begin
                        me_row_poison <= row_poison_next || (!me_row_first && me_row_poison);
                        me_row_vpar   <= me_vec_claim[0];
                        if (me_row_last) begin
                            me_vec_claim <= me_vec_claim + 1'b1;
                        end
                        me_srch_cnt <= me_srch_cnt + 1'b1;
                        me_col      <= {COL_W{1'b0}};
                        me_state    <= ST_RUN;
                    end
                end

                ST_RUN: begin
                    if (me_col == me_fr_col_end) begin
                        me_state <= ST_DONE;
                    end else begin
                        me_col <= me_col + 1'b1;
                    end
                end

                ST_DONE: begin
                    me_cp_done <= me_cp_done + 1'b1;
                    me_state   <= ST_IDLE;
                end

                default: begin
                    me_state <= ST_IDLE;
                end
            endcase
        end
    end

    // REFERENCE ROW ACCOUNTING
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            me_rp_used      <= {CNT_W{1'b0}};
            me_rp_used_slot <= {SLOT_W{1'b0}};
            me_rp_pos       <= {CNT_W{1'b0}};
            me_rp_pos_slot  <= {SLOT_W{1'b0}};
            me_rp_done      <= {CNT_W{1'b0}};
        end else if (regs_flush) begin
            me_rp_used      <= {CNT_W{1'b0}};
            me_rp_used_slot <= {SLOT_W{1'b0}};
            me_rp_pos       <= {CNT_W{1'b0}};
            me_rp_pos_slot  <= {SLOT_W{1'b0}};
            me_rp_done      <= {CNT_W{1'b0}};
        end else begin
            if (me_state == ST_PREP) begin
                me_rp_pos      <= me_rp_used;
                me_rp_pos_slot <= me_rp_used_slot;
            end
            if ((me_state == ST_DONE) && me_fr_ref_present) begin
                me_rp_used <= me_rp_used + 1'b1;
                me_rp_used_slot <= (me_rp_used_slot == SLOT_TOP) ? {SLOT_W{1'b0}} : me_rp_used_slot + 1'b1;
                if (me_row_end) begin
                    me_rp_done <= me_rp_pos + 1'b1;
                end else if (me_row >= ROW_R) begin
                    me_rp_done <= me_rp_pos + 1'b1 - CNT_R;
                end
            end
        end
    end

    // COLUMN STREAM
    wire [COL_W-1:0] col_word = me_col >> SEL_W;
    wire [COL_W-1:0] col_x = me_col - COL_R;
    wire col_started = (me_col >= COL_R);
    wire [BLOCK_AW-1:0] col_blk = col_x[BLOCK_AW+1:2];

    assign me_run = (me_state == ST_RUN);
    assign me_col_valid_s0 = me_run;
    assign me_col_load_s0   = me_run && (me_col[SEL_W-1:0] == {SEL_W{1'b0}}) &&
                              (col_word <= {{(COL_W - RING_AW) {1'b0}}, me_fr_word_last});
    assign me_col_sel_s0 = me_col[SEL_W-1:0];
    assign me_col_in_s0 = col_started && (col_x < me_fr_half);
    assign me_col_first_s0 = col_started && (col_x[1:0] == 2'd0);
    assign me_col_last_s0 = col_started && (col_x[1:0] == 2'd3);
    assign me_col_blk_s0 = col_blk;
    assign me_col_left_s0 = (col_blk == {BLOCK_AW{1'b0}});
    assign me_col_right0_s0 = (col_blk == me_fr_blk_last);
    assign me_col_right2_s0 = me_fr_part && (col_blk == me_fr_blk_prev);

    assign me_rd_addr = col_word[RING_AW-1:0];
    assign me_cp_rd_req[0] = me_col_load_s0 && !me_cur_slot;
    assign me_cp_rd_req[1] = me_col_load_s0 && me_cur_slot;
    assign me_rp_rd_req = me_col_load_s0 ? me_lane_mask : {RPROXY_ROWS{1'b0}};
    assign me_lane_slot = me_lane_slot_q;
    assign me_srch_row = me_srch_cnt - 1'b1;

endmodule
