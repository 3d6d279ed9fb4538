// Band buffer: current and reference row rings, proxy pairs, window and MC pixel beats.
module stn_band #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    regs_flush,
    ing_valid,
    band_ready,
    ing_data,
    ing_ctx,
    ing_sof,
    ing_eol,
    ing_eof,
    ing_flag,
    rd_fill_valid,
    band_fill_ready,
    rd_fill_data,
    rd_fill_eol,
    rd_fill_poison,
    band_ref_released,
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
    band_ref_busy,
    me_rp_done,
    band_vec_raddr,
    me_vec_rdata,
    me_vec_rows,
    band_vec_done,
    band_win_valid,
    band_win_data,
    band_win_side,
    tnr_credit
);

    `include "stn_defs.vh"

    localparam FQ_DEPTH = 4;  // frames between ingress and window
    localparam FQ_PW = 2;
    localparam BLOCK_W = 8 * PIX_W;
    localparam MC_LVL_W = 4;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire regs_flush;
    input wire ing_valid;
    output wire band_ready;
    input wire [BEAT_W-1:0] ing_data;
    input wire ing_ctx;
    input wire ing_sof;
    input wire ing_eol;
    // The frame end follows from the frame's height, so the marker is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ing_eof;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ing_flag;
    input wire rd_fill_valid;
    output wire band_fill_ready;
    input wire [ENTRY_W-1:0] rd_fill_data;
    input wire rd_fill_eol;
    input wire rd_fill_poison;
    output wire [CNT_W-1:0] band_ref_released;
    output wire band_cp_valid;
    output wire [2*ENTRY_W-1:0] band_cp_data;
    output wire band_cp_eol;
    output wire band_cp_sof;
    output wire band_cp_ctx;
    input wire [CNT_W-1:0] me_cp_done;
    output wire band_rp_valid;
    output wire [2*ENTRY_W-1:0] band_rp_data;
    output wire band_rp_eol;
    output wire band_rp_poison;
    output wire band_ref_busy;
    input wire [CNT_W-1:0] me_rp_done;
    output wire [BLOCK_AW:0] band_vec_raddr;
    input wire [VEC_ENTRY_W-1:0] me_vec_rdata;
    input wire [CNT_W-1:0] me_vec_rows;
    output wire [CNT_W-1:0] band_vec_done;
    output wire band_win_valid;
    output wire [WIN_W-1:0] band_win_data;
    output wire [SIDE_W-1:0] band_win_side;
    input wire tnr_credit;

    // ROW RAM REQUESTS
    // Requests, counts and levels below are left visible for the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [        CUR_ROWS-1:0] cur_wr_req;
    wire [        CUR_ROWS-1:0] cur_pair_req;
    wire [        CUR_ROWS-1:0] cur_win_req;
    wire [        REF_ROWS-1:0] ref_wr_req;
    wire [        REF_ROWS-1:0] ref_pair_req;
    wire [        REF_ROWS-1:0] ref_mc_req;

    // RING STATE
    wire [           CNT_W-1:0] cur_rows_started;
    wire [           CNT_W-1:0] cur_rows_done;
    wire [           CNT_W-1:0] cur_cp_started;
    wire [           CNT_W-1:0] cur_released;
    wire [           CNT_W-1:0] cur_release_ahead;
    wire                        cur_release_now;
    wire                        cur_row_open;
    wire [          CUR_RW-1:0] cur_row_slot;
    wire [        CUR_ROWS-1:0] cur_flags;
    wire [         RING_AW-1:0] cur_win_addr;
    wire [CUR_ROWS*ENTRY_W-1:0] cur_rdata;
    wire [           CNT_W-1:0] ref_rows_started;
    wire [           CNT_W-1:0] ref_rows_done;
    wire [           CNT_W-1:0] ref_rp_started;
    wire                        ref_row_open;
    wire [          REF_RW-1:0] ref_row_slot;
    wire [         RING_AW-1:0] ref_mc_addr;
    wire [REF_ROWS*ENTRY_W-1:0] ref_rdata;
    wire [        MC_LVL_W-1:0] mc_in_flight;
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAME QUEUE
    // One entry per frame in the current ring: its context and the ring count of its row 0.
    reg  [        FQ_DEPTH-1:0] fq_ctx;
    reg  [  FQ_DEPTH*CNT_W-1:0] fq_base;
    reg  [             FQ_PW:0] fq_wr_ptr;
    reg  [             FQ_PW:0] fq_done_ptr;
    wire [             FQ_PW:0] fq_used = fq_wr_ptr - fq_done_ptr;
    // Room is judged one frame early, because the ingress gate is a flop.
    wire                        fq_room = (fq_used < FQ_DEPTH - 1);
    wire                        fq_push;
    wire                        fq_push_ctx;
    wire [           CNT_W-1:0] fq_push_base;
    wire                        frame_done;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fq_ctx      <= {FQ_DEPTH{1'b0}};
            fq_base     <= {(FQ_DEPTH * CNT_W) {1'b0}};
            fq_wr_ptr   <= {(FQ_PW + 1) {1'b0}};
            fq_done_ptr <= {(FQ_PW + 1) {1'b0}};
        end else begin
            if (fq_push) begin
                fq_ctx[fq_wr_ptr[FQ_PW-1:0]]               <= fq_push_ctx;
                fq_base[fq_wr_ptr[FQ_PW-1:0]*CNT_W+:CNT_W] <= fq_push_base;
                fq_wr_ptr                                  <= fq_wr_ptr + 1'b1;
            end
            if (frame_done) begin
                fq_done_ptr <= fq_done_ptr + 1'b1;
            end
        end
    end

    // CURRENT RING
    stn_band_cur #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_cur (
        .clk              (clk),
        .rst_n            (rst_n),
        .ing_valid        (ing_valid),
        .band_ready       (band_ready),
        .ing_data         (ing_data),
        .ing_ctx          (ing_ctx),
        .ing_sof          (ing_sof),
        .ing_eol          (ing_eol),
        .ing_flag         (ing_flag),
        .band_cp_valid    (band_cp_valid),
        .band_cp_data     (band_cp_data),
        .band_cp_eol      (band_cp_eol),
        .band_cp_sof      (band_cp_sof),
        .band_cp_ctx      (band_cp_ctx),
        .me_cp_done       (me_cp_done),
        .cur_released     (cur_released),
        .cur_release_ahead(cur_release_ahead),
        .cur_release_now  (cur_release_now),
        .fq_room          (fq_room),
        .fq_push          (fq_push),
        .fq_push_ctx      (fq_push_ctx),
        .fq_push_base     (fq_push_base),
        .cur_rows_started (cur_rows_started),
        .cur_rows_done    (cur_rows_done),
        .cur_cp_started   (cur_cp_started),
        .cur_row_open     (cur_row_open),
        .cur_row_slot     (cur_row_slot),
        .cur_flags        (cur_flags),
        .cur_win_req      (cur_win_req),
        .cur_win_addr     (cur_win_addr),
        .cur_rdata        (cur_rdata),
        .cur_wr_req       (cur_wr_req),
        .cur_pair_req     (cur_pair_req)
    );

    // REFERENCE RING
    stn_band_ref #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_ref (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_flush       (regs_flush),
        .rd_fill_valid    (rd_fill_valid),
        .band_fill_ready  (band_fill_ready),
        .rd_fill_data     (rd_fill_data),
        .rd_fill_eol      (rd_fill_eol),
        .rd_fill_poison   (rd_fill_poison),
        .band_ref_released(band_ref_released),
        .band_rp_valid    (band_rp_valid),
        .band_rp_data     (band_rp_data),
        .band_rp_eol      (band_rp_eol),
        .band_rp_poison   (band_rp_poison),
        .band_ref_busy    (band_ref_busy),
        .me_rp_done       (me_rp_done),
        .ref_rows_started (ref_rows_started),
        .ref_rows_done    (ref_rows_done),
        .ref_rp_started   (ref_rp_started),
        .ref_row_open     (ref_row_open),
        .ref_row_slot     (ref_row_slot),
        .ref_mc_req       (ref_mc_req),
        .ref_mc_addr      (ref_mc_addr),
        .ref_rdata        (ref_rdata),
        .ref_wr_req       (ref_wr_req),
        .ref_pair_req     (ref_pair_req)
    );

    // WINDOW FETCH
    wire                        win_valid;
    wire                        win_pop;
    wire [WIN_ROWS*ENTRY_W-1:0] win_rows;
    wire                        win_first;
    wire                        win_last;
    wire                        win_sof;
    wire                        win_frame_end;
    wire                        win_cur_release;
    wire                        win_ref_release;
    wire                        win_block_end;
    wire                        win_ctx;
    wire                        win_ref_present;
    wire                        win_flag;
    wire [                 1:0] win_last_beat;
    wire [                 1:0] win_last_group;

    stn_band_fetch #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_fetch (
        .clk            (clk),
        .rst_n          (rst_n),
        .regs_cfg       (regs_cfg),
        .fq_ctx         (fq_ctx),
        .fq_base        (fq_base),
        .fq_wr_ptr      (fq_wr_ptr),
        .cur_rows_done  (cur_rows_done),
        .cur_flags      (cur_flags),
        .cur_rdata      (cur_rdata),
        .cur_win_req    (cur_win_req),
        .cur_win_addr   (cur_win_addr),
        .win_valid      (win_valid),
        .win_pop        (win_pop),
        .win_rows       (win_rows),
        .win_first      (win_first),
        .win_last       (win_last),
        .win_sof        (win_sof),
        .win_frame_end  (win_frame_end),
        .win_cur_release(win_cur_release),
        .win_ref_release(win_ref_release),
        .win_block_end  (win_block_end),
        .win_ctx        (win_ctx),
        .win_ref_present(win_ref_present),
        .win_flag       (win_flag),
        .win_last_beat  (win_last_beat),
        .win_last_group (win_last_group)
    );

    // MC FETCH
    wire               mc_valid;
    wire               mc_pop;
    wire [BLOCK_W-1:0] mc_pixels;
    wire               mc_poison;

    stn_band_mc #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_mc (
        .clk           (clk),
        .rst_n         (rst_n),
        .regs_cfg      (regs_cfg),
        .regs_flush    (regs_flush),
        .fq_ctx        (fq_ctx),
        .fq_wr_ptr     (fq_wr_ptr),
        .me_vec_rows   (me_vec_rows),
        .band_vec_raddr(band_vec_raddr),
        .me_vec_rdata  (me_vec_rdata),
        .ref_rdata     (ref_rdata),
        .ref_mc_req    (ref_mc_req),
        .ref_mc_addr   (ref_mc_addr),
        .mc_valid      (mc_valid),
        .mc_pop        (mc_pop),
        .mc_pixels     (mc_pixels),
        .mc_poison     (mc_poison),
        .mc_in_flight  (mc_in_flight)
    );

    // WINDOW BUILDER
    stn_band_out #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_out (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_flush       (regs_flush),
        .tnr_credit       (tnr_credit),
        .win_valid        (win_valid),
        .win_pop          (win_pop),
        .win_rows         (win_rows),
        .win_first        (win_first),
        .win_last         (win_last),
        .win_sof          (win_sof),
        .win_frame_end    (win_frame_end),
        .win_cur_release  (win_cur_release),
        .win_ref_release  (win_ref_release),
        .win_block_end    (win_block_end),
        .win_ctx          (win_ctx),
        .win_ref_present  (win_ref_present),
        .win_flag         (win_flag),
        .win_last_beat    (win_last_beat),
        .win_last_group   (win_last_group),
        .mc_valid         (mc_valid),
        .mc_pop           (mc_pop),
        .mc_pixels        (mc_pixels),
        .mc_poison        (mc_poison),
        .band_win_valid   (band_win_valid),
        .band_win_data    (band_win_data),
        .band_win_side    (band_win_side),
        .band_vec_done    (band_vec_done),
        .band_ref_released(band_ref_released),
        .cur_released     (cur_released),
        .cur_release_ahead(cur_release_ahead),
        .cur_release_now  (cur_release_now),
        .frame_done       (frame_done)
    );

endmodule
