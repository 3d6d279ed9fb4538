// Motion-compensated fetch of the band: vector lookup, reference entry reads and block pixels.
module stn_band_mc #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    regs_flush,
    fq_ctx,
    fq_wr_ptr,
    me_vec_rows,
    band_vec_raddr,
    me_vec_rdata,
    ref_rdata,
    ref_mc_req,
    ref_mc_addr,
    mc_valid,
    mc_pop,
    mc_pixels,
    mc_poison,
    mc_in_flight
);

    `include "stn_defs.vh"

    localparam FQ_DEPTH = 4;
    localparam FQ_PW = 2;
    localparam MC_DEPTH = 8;  // blocks between vector read and window
    localparam LEVEL_W = 4;
    localparam BLOCK_PIX = 8;
    localparam BLOCK_SH = 3;
    localparam ENTRY_SH = $clog2(ENTRY_PIX);
    localparam OFF_W = ENTRY_SH + 1;  // pixel offset into two entries
    localparam REL_W = 6;  // signed column offset inside a block
    localparam ROW_OFF_W = 5;  // signed row offset
    localparam SLOT_SW = REF_RW + 2;
    localparam BLOCK_W = BLOCK_PIX * PIX_W;

    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_SETUP = 2'd1;
    localparam [1:0] ST_RUN = 2'd2;

    localparam OP_W = 3;  // read low, read high, shift high to low
    localparam OP_LOW = 0;
    localparam OP_HIGH = 1;
    localparam OP_SHIFT = 2;

    localparam integer LAST_SLOT_I = REF_ROWS - 1;
    localparam [REF_RW-1:0] LAST_SLOT = LAST_SLOT_I[REF_RW-1:0];

    localparam DESC_W = OP_W + 1 + 1 + REF_RW + RING_AW + BLOCK_PIX * OFF_W;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire regs_flush;
    input wire [FQ_DEPTH-1:0] fq_ctx;
    input wire [FQ_PW:0] fq_wr_ptr;
    input wire [CNT_W-1:0] me_vec_rows;
    output wire [BLOCK_AW:0] band_vec_raddr;
    input wire [VEC_ENTRY_W-1:0] me_vec_rdata;
    input wire [REF_ROWS*ENTRY_W-1:0] ref_rdata;
    output wire [REF_ROWS-1:0] ref_mc_req;
    output wire [RING_AW-1:0] ref_mc_addr;
    output wire mc_valid;
    input wire mc_pop;
    output wire [BLOCK_W-1:0] mc_pixels;
    output wire mc_poison;
    output reg [LEVEL_W-1:0] mc_in_flight;

    // FRAME STATE
    reg  [         1:0] state;
    reg  [     FQ_PW:0] fq_ptr;
    reg                 frame_ref;
    reg  [ WIDTH_W-1:0] frame_width;
    reg  [HEIGHT_W-1:0] frame_height;
    reg  [BLOCK_AW-1:0] last_col;

    // BLOCK STATE
    reg  [BLOCK_AW-1:0] block_col;
    reg  [ WIDTH_W-1:0] cols_left;  // W-8j
    reg  [HEIGHT_W-1:0] rows_left;  // H-1-y
    reg  [         2:0] top_near;  // min(y, 7)
    reg  [         2:0] bottom_near;  // min(H-1-y, 7)
    reg  [         2:0] row_low;  // y mod 8
    reg  [  REF_RW-1:0] ref_slot;  // reference slot of row y
    reg  [   CNT_W-1:0] block_row;  // free-running block row count
    reg                 first_block;

    wire [   FQ_PW-1:0] fq_index = fq_ptr[FQ_PW-1:0];
    wire                fq_has = (fq_ptr != fq_wr_ptr);
    wire                head_ctx = fq_ctx[fq_index];
    wire [   CFG_W-1:0] head_cfg = regs_cfg[head_ctx*CFG_W+:CFG_W];
    // Only the block column field of W-1 is used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ WIDTH_W-1:0] width_m1 = frame_width - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [HEIGHT_W-1:0] height_m1 = frame_height - 1'b1;

    // ISSUE
    wire [   CNT_W-1:0] vec_margin = me_vec_rows - block_row;
    wire                vec_ok = (vec_margin != {CNT_W{1'b0}}) && !vec_margin[CNT_W-1];
    wire                issue = (state == ST_RUN) && vec_ok && (mc_in_flight < MC_DEPTH);
    wire                row_end = (block_col == last_col);
    wire                frame_end = row_end && (rows_left == {HEIGHT_W{1'b0}});

    assign band_vec_raddr = {block_row[0], block_col};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            mc_in_flight <= {LEVEL_W{1'b0}};
        end else if (issue && !mc_pop) begin
            mc_in_flight <= mc_in_flight + 1'b1;
        end else if (mc_pop && !issue) begin
            mc_in_flight <= mc_in_flight - 1'b1;
        end
    end

    // WALKER
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state        <= ST_IDLE;
            fq_ptr       <= {(FQ_PW + 1) {1'b0}};
            frame_ref    <= 1'b0;
            frame_width  <= {WIDTH_W{1'b0}};
            frame_height <= {HEIGHT_W{1'b0}};
            last_col     <= {BLOCK_AW{1'b0}};
            block_col    <= {BLOCK_AW{1'b0}};
            cols_left    <= {WIDTH_W{1'b0}};
            rows_left    <= {HEIGHT_W{1'b0}};
            top_near     <= 3'd0;
            bottom_near  <= 3'd0;
            row_low      <= 3'd0;
            ref_slot     <= {REF_RW{1'b0}};
            block_row    <= {CNT_W{1'b0}};
            first_block  <= 1'b0;
        end else begin
            case (state)
                ST_IDLE: begin
                    if (regs_flush) begin
                        ref_slot <= {REF_RW{1'b0}};
                    end
                    if (fq_has) begin
                        frame_ref    <= head_cfg[CFG_REF_PRESENT];
                        frame_width  <= head_cfg[CFG_WIDTH_LSB+:WIDTH_W];
                        frame_height <= head_cfg[CFG_HEIGHT_LSB+:HEIGHT_W];
                        state        <= ST_SETUP;
                    end
                end
                ST_SETUP: begin
                    last_col    <= width_m1[BLOCK_SH+:BLOCK_AW];
                    block_col   <= {BLOCK_AW{1'b0}};
                    cols_left   <= frame_width;
                    rows_left   <= height_m1;
                    top_near    <= 3'd0;
                    bottom_near <= (height_m1 > 7) ? 3'd7 : height_m1[2:0];
                    row_low     <= 3'd0;
                    first_block <= 1'b1;
                    state       <= ST_RUN;
                end
                ST_RUN: begin
                    if (issue) begin
                        first_block <= 1'b0;
                        if (!row_end) begin
                            block_col <= block_col + 1'b1;
                            cols_left <= cols_left - BLOCK_PIX[WIDTH_W-1:0];
                        end else begin
                            block_col <= {BLOCK_AW{1'b0}};
                            cols_left <= frame_width;
                            if (frame_ref) begin
                                ref_slot <= (ref_slot == LAST_SLOT) ? {REF_RW{1'b0}} : ref_slot + 1'b1;
                            end
                            if ((row_low == 3'd7) || (rows_left == {HEIGHT_W{1'b0}})) begin
                                block_row <= block_row + 1'b1;
                            end
                            if (frame_end) begin
                                fq_ptr <= fq_ptr + 1'b1;
                                state  <= ST_IDLE;
                            end else begin
                                rows_left   <= rows_left - 1'b1;
                                top_near    <= (top_near == 3'd7) ? 3'd7 : top_near + 3'd1;
                                bottom_near <= (rows_left >= 8) ? 3'd7 : rows_left[2:0] - 3'd1;
                                row_low     <= row_low + 3'd1;
                            end
                        end
                    end
                end
                default: state <= ST_IDLE;
            endcase
        end
    end

    // VECTOR STAGE
    reg                v_m1;
    reg [         2:0] top_m1;
    reg [         2:0] bottom_m1;
    reg [  REF_RW-1:0] slot_m1;
    reg [BLOCK_AW-1:0] col_m1;
    reg [         3:0] cols_m1;  // min(W-8j, 15)
    reg                ref_m1;
    reg                first_m1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            v_m1      <= 1'b0;
            top_m1    <= 3'd0;
            bottom_m1 <= 3'd0;
            slot_m1   <= {REF_RW{1'b0}};
            col_m1    <= {BLOCK_AW{1'b0}};
            cols_m1   <= 4'd0;
            ref_m1    <= 1'b0;
            first_m1  <= 1'b0;
        end else begin
            v_m1 <= issue;
            if (issue) begin
                top_m1    <= top_near;
                bottom_m1 <= bottom_near;
                slot_m1   <= ref_slot;
                col_m1    <= block_col;
                cols_m1   <= (cols_left > 15) ? 4'd15 : cols_left[3:0];
                ref_m1    <= frame_ref;
                first_m1  <= first_block;
            end
        end
    end

    wire signed [VEC_W-1:0] vec_dx = me_vec_rdata[0+:VEC_W];
    wire signed [VEC_W-1:0] vec_dy = me_vec_rdata[VEC_W+:VEC_W];
    wire vec_poison = me_vec_rdata[2*VEC_W];

    // Reference rows and columns outside the frame are clamped to the edge, as the
    // reference model does. The search never produces such vectors.
    wire signed [ROW_OFF_W-1:0] top_s = -$signed({2'b00, top_m1});
    wire signed [ROW_OFF_W-1:0] bottom_s = $signed({2'b00, bottom_m1});
    wire signed [ROW_OFF_W-1:0] dy_s = {vec_dy[VEC_W-1], vec_dy};
    wire signed [ROW_OFF_W-1:0] row_off_m1 = (dy_s < top_s) ? top_s : (dy_s > bottom_s) ? bottom_s : dy_s;

    // ROW AND COLUMN STAGE
    reg v_m2;
    reg signed [ROW_OFF_W-1:0] row_off_m2;
    reg signed [VEC_W-1:0] dx_m2;
    reg poison_m2;
    reg [REF_RW-1:0] slot_m2;
    reg [BLOCK_AW-1:0] col_m2;
    reg [3:0] cols_m2;
    reg ref_m2;
    reg first_m2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            v_m2       <= 1'b0;
            row_off_m2 <= {ROW_OFF_W{1'b0}};
            dx_m2      <= {VEC_W{1'b0}};
            poison_m2  <= 1'b0;
            slot_m2    <= {REF_RW{1'b0}};
            col_m2     <= {BLOCK_AW{1'b0}};
            cols_m2    <= 4'd0;
            ref_m2     <= 1'b0;
            first_m2   <= 1'b0;
        end else begin
            v_m2 <= v_m1;
            if (v_m1) begin
                row_off_m2 <= row_off_m1;
                dx_m2      <= vec_dx;
                poison_m2  <= vec_poison;
                slot_m2    <= slot_m1;
                col_m2     <= col_m1;
                cols_m2    <= cols_m1;
                ref_m2     <= ref_m1;
                first_m2   <= first_m1;
            end
        end
    end

    localparam signed [SLOT_SW-1:0] SLOT_SPAN = REF_ROWS[SLOT_SW-1:0];

    wire signed [SLOT_SW-1:0] row_off_ext = {{(SLOT_SW - ROW_OFF_W) {row_off_m2[ROW_OFF_W-1]}}, row_off_m2};
    wire signed [SLOT_SW-1:0] slot_sum = $signed({2'b00, slot_m2}) + row_off_ext;
    // The wrapped slot is in range, so its sign and top bit are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [SLOT_SW-1:0] slot_wrap = slot_sum[SLOT_SW-1] ? slot_sum + SLOT_SPAN :
                                          (slot_sum >= SLOT_SPAN) ? slot_sum - SLOT_SPAN : slot_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    wire signed [REL_W-1:0] cols_max = $signed({2'b00, cols_m2}) - $signed({{(REL_W - 1) {1'b0}}, 1'b1});
    wire signed [REL_W-1:0] dx_rel = {{(REL_W - VEC_W) {dx_m2[VEC_W-1]}}, dx_m2};
    reg [BLOCK_PIX*REL_W-1:0] rel_m2;
    reg signed [REL_W-1:0] rel_pix;
    integer pix_rel;

    always @* begin
        rel_m2 = {(BLOCK_PIX * REL_W) {1'b0}};
        for (pix_rel = 0; pix_rel < BLOCK_PIX; pix_rel = pix_rel + 1) begin
            rel_pix = dx_rel + $signed(pix_rel[REL_W-1:0]);
            if ((col_m2 == {BLOCK_AW{1'b0}}) && rel_pix[REL_W-1]) begin
                rel_pix = {REL_W{1'b0}};
            end else if (rel_pix > cols_max) begin
                rel_pix = cols_max;
            end
            rel_m2[pix_rel*REL_W+:REL_W] = rel_pix;
        end
    end

    // ENTRY STAGE
    reg                       v_m3;
    reg [BLOCK_PIX*REL_W-1:0] rel_m3;
    reg                       poison_m3;
    reg [         REF_RW-1:0] slot_m3;
    reg [       BLOCK_AW-1:0] col_m3;
    reg                       ref_m3;
    reg                       first_m3;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            v_m3      <= 1'b0;
            rel_m3    <= {(BLOCK_PIX * REL_W) {1'b0}};
            poison_m3 <= 1'b0;
            slot_m3   <= {REF_RW{1'b0}};
            col_m3    <= {BLOCK_AW{1'b0}};
            ref_m3    <= 1'b0;
            first_m3  <= 1'b0;
        end else begin
            v_m3 <= v_m2;
            if (v_m2) begin
                rel_m3    <= rel_m2;
                poison_m3 <= poison_m2;
                slot_m3   <= slot_wrap[REF_RW-1:0];
                col_m3    <= col_m2;
                ref_m3    <= ref_m2;
                first_m3  <= first_m2;
            end
        end
    end

    // The two held entries start at entry a, the entry of the leftmost needed pixel.
    wire [RING_AW-1:0] block_entry;
    wire [  REL_W-1:0] block_start;  // column of the block within its entry

    generate
        if (ENTRY_PIX == 2 * BLOCK_PIX) begin : g_two_blocks
            assign block_entry = col_m3[BLOCK_AW-1:1];
            assign block_start = {2'b00, col_m3[0], 3'b000};
        end else begin : g_one_block
            assign block_entry = col_m3[RING_AW-1:0];
            assign block_start = {REL_W{1'b0}};
        end
    endgenerate

    localparam signed [REL_W:0] ENTRY_SPAN = ENTRY_PIX[REL_W:0];

    wire signed [REL_W:0] first_rel = {rel_m3[REL_W-1], rel_m3[0+:REL_W]};
    wire signed [REL_W:0] first_pix = $signed({1'b0, block_start}) + first_rel;
    wire step_down = first_pix[REL_W];
    wire step_up = (first_pix >= ENTRY_SPAN);
    wire signed [REL_W:0] step_adjust = step_down ? ENTRY_SPAN : step_up ? -ENTRY_SPAN : {(REL_W + 1) {1'b0}};
    wire [RING_AW-1:0] entry_a = step_down ? block_entry - 1'b1 : step_up ? block_entry + 1'b1 : block_entry;

    reg [BLOCK_PIX*OFF_W-1:0] offs_m3;
    // Offsets are in 0..2E-1, so the upper bits of the sum are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [REL_W:0] off_pix;
    /* verilator lint_on UNUSEDSIGNAL */
    integer pix_off;

    always @* begin
        offs_m3 = {(BLOCK_PIX * OFF_W) {1'b0}};
        for (pix_off = 0; pix_off < BLOCK_PIX; pix_off = pix_off + 1) begin
            off_pix = $signed({1'b0, block_start}) +
                $signed({rel_m3[pix_off*REL_W+REL_W-1], rel_m3[pix_off*REL_W+:REL_W]}) + step_adjust;
            offs_m3[pix_off*OFF_W+:OFF_W] = off_pix[OFF_W-1:0];
        end
    end

    // HELD ENTRY TAGS
    // Two entries are held, low at entry a and high at a+1. A block reads only the
    // entries it needs and does not hold yet, so a row of blocks with one vector costs
    // about one read per entry. A tag names a ring slot and an entry; a slot holds the
    // same row for as long as the frame can name it, so tags are dropped only at a new frame.
    reg low_valid;
    reg [REF_RW-1:0] low_slot;
    reg [RING_AW-1:0] low_entry;
    reg high_valid;
    reg [REF_RW-1:0] high_slot;
    reg [RING_AW-1:0] high_entry;

    wire [RING_AW-1:0] entry_b = entry_a + 1'b1;
    wire two_entries = offs_m3[(BLOCK_PIX-1)*OFF_W+ENTRY_SH];
    wire low_is_a = low_valid && !first_m3 && (low_slot == slot_m3) && (low_entry == entry_a);
    wire high_is_a = high_valid && !first_m3 && (high_slot == slot_m3) && (high_entry == entry_a);
    wire high_is_b = high_valid && !first_m3 && (high_slot == slot_m3) && (high_entry == entry_b);
    reg [OP_W-1:0] op_m3;

    always @* begin
        op_m3 = {OP_W{1'b0}};
        if (ref_m3) begin
            if (high_is_a) begin
                op_m3[OP_SHIFT] = 1'b1;
                op_m3[OP_HIGH]  = two_entries;
            end else begin
                op_m3[OP_LOW]  = !low_is_a;
                op_m3[OP_HIGH] = two_entries && !(low_is_a && high_is_b);
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            low_valid  <= 1'b0;
            low_slot   <= {REF_RW{1'b0}};
            low_entry  <= {RING_AW{1'b0}};
            high_valid <= 1'b0;
            high_slot  <= {REF_RW{1'b0}};
            high_entry <= {RING_AW{1'b0}};
        end else if (v_m3) begin
            if (!ref_m3) begin
                low_valid  <= 1'b0;
                high_valid <= 1'b0;
            end else begin
                low_valid  <= 1'b1;
                low_slot   <= slot_m3;
                low_entry  <= entry_a;
                high_valid <= op_m3[OP_HIGH] || (!first_m3 && high_valid && !op_m3[OP_SHIFT]);
                if (op_m3[OP_HIGH]) begin
                    high_slot  <= slot_m3;
                    high_entry <= entry_b;
                end
            end
        end
    end

    wire [DESC_W-1:0] desc_in = {op_m3, !ref_m3, poison_m3, slot_m3, entry_a, offs_m3};
    wire [DESC_W-1:0] desc_out;
    wire              desc_valid;
    wire              desc_pop;

    // Blocks in flight never exceed MC_DEPTH, so neither queue can be full.
    /* verilator lint_off PINCONNECTEMPTY */
    stn_fifo #(
        .DATA_W (DESC_W),
        .DEPTH  (MC_DEPTH),
        .LEVEL_W(LEVEL_W)
    ) u_desc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (v_m3),
        .in_ready (),
        .in_data  (desc_in),
        .out_valid(desc_valid),
        .out_ready(desc_pop),
        .out_data (desc_out),
        .level    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    wire [BLOCK_PIX*OFF_W-1:0] desc_offs = desc_out[0+:BLOCK_PIX*OFF_W];
    wire [RING_AW-1:0] desc_entry = desc_out[BLOCK_PIX*OFF_W+:RING_AW];
    wire [REF_RW-1:0] desc_slot = desc_out[BLOCK_PIX*OFF_W+RING_AW+:REF_RW];
    wire desc_poison = desc_out[BLOCK_PIX*OFF_W+RING_AW+REF_RW];
    wire desc_zero = desc_out[BLOCK_PIX*OFF_W+RING_AW+REF_RW+1];
    wire [OP_W-1:0] desc_op = desc_out[BLOCK_PIX*OFF_W+RING_AW+REF_RW+2+:OP_W];

    // READ STAGE
    reg second_read;
    wire two_reads = desc_op[OP_LOW] && desc_op[OP_HIGH];
    wire read_low = desc_valid && desc_op[OP_LOW] && !second_read;
    wire read_high = desc_valid && desc_op[OP_HIGH] && (!desc_op[OP_LOW] || second_read);

    assign desc_pop    = desc_valid && !(two_reads && !second_read);
    assign ref_mc_addr = read_low ? desc_entry : desc_entry + 1'b1;

    genvar slot;
    generate
        for (slot = 0; slot < REF_ROWS; slot = slot + 1) begin : g_req
            assign ref_mc_req[slot] = (read_low || read_high) && (desc_slot == slot);
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            second_read <= 1'b0;
        end else if (read_low && two_reads) begin
            second_read <= 1'b1;
        end else if (desc_pop) begin
            second_read <= 1'b0;
        end
    end

    // CAPTURE STAGE
    reg                       low_r1;
    reg                       high_r1;
    reg                       shift_r1;
    reg                       done_r1;
    reg [         REF_RW-1:0] slot_r1;
    reg [BLOCK_PIX*OFF_W-1:0] offs_r1;
    reg                       zero_r1;
    reg                       poison_r1;
    reg [        ENTRY_W-1:0] held_low;
    reg [        ENTRY_W-1:0] held_high;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            low_r1    <= 1'b0;
            high_r1   <= 1'b0;
            shift_r1  <= 1'b0;
            done_r1   <= 1'b0;
            slot_r1   <= {REF_RW{1'b0}};
            offs_r1   <= {(BLOCK_PIX * OFF_W) {1'b0}};
            zero_r1   <= 1'b0;
            poison_r1 <= 1'b0;
        end else begin
            low_r1   <= read_low;
            high_r1  <= read_high;
            shift_r1 <= desc_pop && desc_op[OP_SHIFT];
            done_r1  <= desc_pop;
            slot_r1  <= desc_slot;
            if (desc_pop) begin
                offs_r1   <= desc_offs;
                zero_r1   <= desc_zero;
                poison_r1 <= desc_poison;
            end
        end
    end

    // The slot count is not a power of two, so the row is picked by a one-hot select.
    reg     [ENTRY_W-1:0] read_entry;
    integer               slot_sel;

    always @* begin
        read_entry = {ENTRY_W{1'b0}};
        for (slot_sel = 0; slot_sel < REF_ROWS; slot_sel = slot_sel + 1) begin
            read_entry = read_entry |
                ({ENTRY_W{slot_r1 == slot_sel[REF_RW-1:0]}} & ref_rdata[slot_sel*ENTRY_W+:ENTRY_W]);
        end
    end

    always @(posedge clk) begin
        if (low_r1) begin
            held_low <= read_entry;
        end else if (shift_r1) begin
            held_low <= held_high;
        end
        if (high_r1) begin
            held_high <= read_entry;
        end
    end

    // EXTRACT STAGE
    reg                       done_r2;
    reg [BLOCK_PIX*OFF_W-1:0] offs_r2;
    reg                       zero_r2;
    reg                       poison_r2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            done_r2   <= 1'b0;
            offs_r2   <= {(BLOCK_PIX * OFF_W) {1'b0}};
            zero_r2   <= 1'b0;
            poison_r2 <= 1'b0;
        end else begin
            done_r2 <= done_r1;
            if (done_r1) begin
                offs_r2   <= offs_r1;
                zero_r2   <= zero_r1;
                poison_r2 <= poison_r1;
            end
        end
    end

    wire [2*ENTRY_W-1:0] held_pair = {held_high, held_low};
    reg [BLOCK_W-1:0] block_r2;

    integer pix_out;

    always @* begin
        for (pix_out = 0; pix_out < BLOCK_PIX; pix_out = pix_out + 1) begin
            block_r2[pix_out*PIX_W+:PIX_W] = zero_r2 ? {PIX_W{1'b0}} :
                                             held_pair[offs_r2[pix_out*OFF_W+:OFF_W]*PIX_W+:PIX_W];
        end
    end

    // BLOCK QUEUE
    wire [BLOCK_W:0] block_out;

    /* verilator lint_off PINCONNECTEMPTY */
    stn_fifo #(
        .DATA_W (BLOCK_W + 1),
        .DEPTH  (MC_DEPTH),
        .LEVEL_W(LEVEL_W)
    ) u_blocks (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (done_r2),
        .in_ready (),
        .in_data  ({poison_r2, block_r2}),
        .out_valid(mc_valid),
        .out_ready(mc_pop),
        .out_data (block_out),
        .level    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign mc_pixels = block_out[0+:BLOCK_W];
    assign mc_poison = block_out[BLOCK_W];

endmodule
