// Local tone mapper top level: linear RAW16 Bayer in, RAW12 Bayer out through a Laplacian pyramid of log luma.
module stn_ltm_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    input wire clk,
    input wire rst_n,

    // PIXEL INPUT
    input  wire                           s_axis_tvalid,
    output wire                           s_axis_tready,
    input  wire [16*PIXELS_PER_CLOCK-1:0] s_axis_tdata,
    input  wire                           s_axis_tuser,
    input  wire                           s_axis_tlast,

    // PIXEL OUTPUT
    output wire                           m_axis_tvalid,
    input  wire                           m_axis_tready,
    output wire [12*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
    output wire                           m_axis_tuser,
    output wire                           m_axis_tlast,

    // REGISTERS
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // INTERRUPTS
    output wire irq_frame_done,
    output wire irq_error
);

    `include "stn_ltm_defs.vh"

    localparam SLOTS = 3;
    localparam BIN_W = $clog2(LTM_HIST_BINS);
    localparam RD_W = SLOTS * RAM_WORD_W;
    localparam G1_AW = (LTM_G1_WORDS > 1) ? $clog2(LTM_G1_WORDS) : 1;
    localparam G2_AW = (LTM_G2_WORDS > 1) ? $clog2(LTM_G2_WORDS) : 1;
    localparam G3_AW = (LTM_G3_WORDS > 1) ? $clog2(LTM_G3_WORDS) : 1;
    localparam GP1_AW = (LTM_GP1_WORDS > 1) ? $clog2(LTM_GP1_WORDS) : 1;
    localparam GP2_AW = (LTM_GP2_WORDS > 1) ? $clog2(LTM_GP2_WORDS) : 1;
    localparam GP3_WORDS = (LTM_G3_SAMPLES + LTM_GP_WORD_SAMPLES - 1) / LTM_GP_WORD_SAMPLES;
    localparam GP3_AW = (GP3_WORDS > 1) ? $clog2(GP3_WORDS) : 1;  // level 2 has no G'3 store

    // RESET
    wire rst_sync_n;

    stn_reset_sync u_reset_sync (
        .clk      (clk),
        .rst_in_n (rst_n),
        .rst_out_n(rst_sync_n)
    );

    // REGISTERS AND FRAME CONTROL
    wire [ NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    wire                          regs_sof_ack;
    wire                          regs_sof_drop;
    wire                          regs_sof_ctx;

    // INGRESS
    wire                          ing_sof_req;
    wire                          ing_sof_missing;
    wire                          ing_valid;
    wire [          LTM_IN_W-1:0] ing_data;
    wire                          ing_ctx;
    wire                          ing_sof;
    wire                          ing_eol;
    wire                          ing_eof;
    wire                          ing_flag;
    wire                          ing_pad;
    wire [                   3:0] ing_err;
    wire                          ing_err_ctx;
    wire                          ing_cfg_err;
    wire                          ing_in_frame;

    // INPUT SIDE LUMA AND REDUCE
    wire                          in_luma_valid;
    wire [     LTM_G0_BEAT_W-1:0] in_luma_g0;
    wire                          in_luma_ctx;
    wire                          in_luma_sof;
    wire                          in_luma_eol;
    wire                          in_luma_eof;
    wire                          red0_valid;
    wire [           LTM_G_W-1:0] red0_data;
    wire                          red0_ctx;
    wire                          red0_sof;
    wire                          red0_eol;
    wire                          red0_eof;
    wire                          red1_valid;
    wire [           LTM_G_W-1:0] red1_data;
    wire                          red1_ctx;
    wire                          red1_sof;
    wire                          red1_eol;
    wire                          red1_eof;
    wire                          red2_valid;
    wire [           LTM_G_W-1:0] red2_data;
    wire                          red2_ctx;
    wire                          red2_sof;
    wire                          red2_eol;

    // LEVEL STORES
    wire [             CNT_W-1:0] g1_rows_done;
    wire [             CNT_W-1:0] g2_rows_done;
    wire [             CNT_W-1:0] g3_rows_done;
    wire [             CNT_W-1:0] gp2_rows_done;
    wire [             CNT_W-1:0] gp1_rows_done;
    wire [     2*SLOTS*CNT_W-1:0] g1_rd_row;
    wire [           2*SLOTS-1:0] g1_rd_req;
    wire [           2*G1_AW-1:0] g1_rd_word;
    wire [            2*RD_W-1:0] g1_rd_data;
    wire [           2*CNT_W-1:0] g1_release;
    wire [           2*SLOTS-1:0] g2_rd_req;
    wire [     2*SLOTS*CNT_W-1:0] g2_rd_row;
    wire [           2*G2_AW-1:0] g2_rd_word;
    wire [            2*RD_W-1:0] g2_rd_data;
    wire [           2*CNT_W-1:0] g2_release;
    wire [             SLOTS-1:0] g3_rd_req;
    wire [       SLOTS*CNT_W-1:0] g3_rd_row;
    wire [             G3_AW-1:0] g3_rd_word;
    wire [              RD_W-1:0] g3_rd_data;
    wire [             CNT_W-1:0] g3_release;
    wire [             SLOTS-1:0] gp2_rd_req;
    wire [       SLOTS*CNT_W-1:0] gp2_rd_row;
    wire [            GP2_AW-1:0] gp2_rd_word;
    wire [              RD_W-1:0] gp2_rd_data;
    wire [             CNT_W-1:0] gp2_release;
    wire [             SLOTS-1:0] gp1_rd_req;
    wire [       SLOTS*CNT_W-1:0] gp1_rd_row;
    wire [            GP1_AW-1:0] gp1_rd_word;
    wire [              RD_W-1:0] gp1_rd_data;
    wire [             CNT_W-1:0] gp1_release;

    // COLLAPSE LEVELS 2 AND 1
    wire                          coll2_valid;
    wire [          LTM_GP_W-1:0] coll2_data;
    wire                          coll2_ctx;
    wire                          coll2_sof;
    wire                          coll2_eol;
    wire                          coll1_valid;
    wire [          LTM_GP_W-1:0] coll1_data;
    wire                          coll1_ctx;
    wire                          coll1_sof;
    wire                          coll1_eol;

    // RAW RING
    wire                          ring_ready;
    wire                          ring_issue;
    wire                          ring_valid;
    // Window row 0, the row above the center, is never read: a quad's rows
    // are the center and the row below it.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [     LTM_RAW_WIN_W-1:0] ring_data;
    wire [                   2:0] ring_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                          ring_ctx;
    wire                          ring_sof;
    wire                          ring_sol;
    wire                          ring_eol;
    wire                          ring_eof;
    wire                          ring_flag;
    wire                          ring_odd;

    // OUTPUT SIDE LUMA, LAST COLLAPSE AND GAIN
    wire                          out_luma_valid;
    wire [     LTM_G0_BEAT_W-1:0] out_luma_g0;
    wire                          out_luma_ctx;
    wire                          out_luma_sof;
    wire                          out_luma_eol;
    wire                          out_luma_eof;
    wire [          LTM_IN_W-1:0] out_luma_pix;
    wire                          coll_ready;
    wire                          coll0_valid;
    wire [LTM_QPC*LTM_GAIN_W-1:0] coll0_g;
    wire [           LTM_QPC-1:0] coll0_limited;
    wire [          LTM_IN_W-1:0] coll0_pix;
    wire                          coll0_ctx;
    wire                          coll0_sof;
    wire                          coll0_eol;
    wire                          coll0_eof;
    wire                          coll0_flag;
    wire                          coll0_odd;
    wire                          gain_valid;
    wire [         LTM_OUT_W-1:0] gain_data;
    wire                          gain_ctx;
    wire                          gain_sof;
    wire                          gain_eol;
    wire                          gain_eof;
    wire                          gain_flag;
    wire                          gain_stat_valid;
    wire                          gain_stat_ctx;
    wire [                   1:0] gain_limited;
    wire [                   2:0] gain_clamped;

    // OUTPUT
    wire                          out_credit;
    wire                          out_frame_done;
    wire                          out_done_ctx;
    wire                          out_row_flag;
    wire                          out_flag_ctx;

    // UNUSED UNIT OUTPUTS
    // The level streams' row starts and the output luma's row parity and flag
    // are taken from elsewhere, the level stores' full flags and frame bases
    // are left to the checkers, and level 2 reads no G'3 store.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                          in_luma_sol;
    wire                          in_luma_odd;
    wire                          in_luma_flag;
    wire [          LTM_IN_W-1:0] in_luma_pix;
    wire                          red0_sol;
    wire                          red1_sol;
    wire                          red2_sol;
    wire                          red2_eof;
    wire [                   4:0] st_full;
    wire [     NUM_CTX*CNT_W-1:0] g1_row_base;
    wire [     NUM_CTX*CNT_W-1:0] g2_row_base;
    wire [     NUM_CTX*CNT_W-1:0] g3_row_base;
    wire [     NUM_CTX*CNT_W-1:0] gp2_row_base;
    wire [     NUM_CTX*CNT_W-1:0] gp1_row_base;
    wire [             SLOTS-1:0] coll2_gp_rd_req;
    wire [       SLOTS*CNT_W-1:0] coll2_gp_rd_row;
    wire [            GP3_AW-1:0] coll2_gp_rd_word;
    wire [             CNT_W-1:0] coll2_gp_release;
    wire                          coll2_eof;
    wire                          coll1_eof;
    wire                          out_luma_sol;
    wire                          out_luma_odd;
    wire                          out_luma_flag;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_ltm_regs #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT)
    ) u_regs (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .psel           (psel),
        .penable        (penable),
        .pwrite         (pwrite),
        .paddr          (paddr),
        .pwdata         (pwdata),
        .pstrb          (pstrb),
        .pprot          (pprot),
        .prdata         (prdata),
        .pready         (pready),
        .pslverr        (pslverr),
        .regs_cfg       (regs_cfg),
        .regs_geometry  (regs_geometry),
        .ing_sof_req    (ing_sof_req),
        .ing_sof_missing(ing_sof_missing),
        .regs_sof_ack   (regs_sof_ack),
        .regs_sof_drop  (regs_sof_drop),
        .regs_sof_ctx   (regs_sof_ctx),
        .ing_err        (ing_err),
        .ing_err_ctx    (ing_err_ctx),
        .ing_cfg_err    (ing_cfg_err),
        .ing_in_frame   (ing_in_frame),
        .g3_valid       (red2_valid),
        .g3_bin         (red2_data[LTM_HIST_SHIFT+:BIN_W]),
        .g3_ctx         (red2_ctx),
        .gain_stat_valid(gain_stat_valid),
        .gain_stat_ctx  (gain_stat_ctx),
        .gain_limited   (gain_limited),
        .gain_clamped   (gain_clamped),
        .out_frame_done (out_frame_done),
        .out_done_ctx   (out_done_ctx),
        .out_row_flag   (out_row_flag),
        .out_flag_ctx   (out_flag_ctx),
        .irq_frame_done (irq_frame_done),
        .irq_error      (irq_error)
    );

    // INGRESS
    // The ingress sizes itself from the stn_top include, whose search range and
    // address width have no effect on it.
    stn_ingress #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .PIXEL_W         (LTM_IN_PIX_W)
    ) u_ingress (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .s_axis_tvalid  (s_axis_tvalid),
        .s_axis_tready  (s_axis_tready),
        .s_axis_tdata   (s_axis_tdata),
        .s_axis_tuser   (s_axis_tuser),
        .s_axis_tlast   (s_axis_tlast),
        .regs_geometry  (regs_geometry),
        .ing_sof_req    (ing_sof_req),
        .ing_sof_missing(ing_sof_missing),
        .regs_sof_ack   (regs_sof_ack),
        .regs_sof_drop  (regs_sof_drop),
        .regs_sof_skip  (1'b0),
        .regs_sof_ctx   (regs_sof_ctx),
        .regs_frame_end (1'b0),
        .ing_valid      (ing_valid),
        .band_ready     (ring_ready),
        .ing_data       (ing_data),
        .ing_ctx        (ing_ctx),
        .ing_sof        (ing_sof),
        .ing_eol        (ing_eol),
        .ing_eof        (ing_eof),
        .ing_flag       (ing_flag),
        .ing_pad        (ing_pad),
        .ing_err        (ing_err),
        .ing_err_ctx    (ing_err_ctx),
        .ing_cfg_err    (ing_cfg_err),
        .ing_in_frame   (ing_in_frame)
    );

    // The level streams cannot wait, so they take only the beats the ring accepts.
    wire ing_accept = ing_valid && ring_ready;

    // INPUT SIDE PYRAMID
    stn_ltm_luma #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .PAIRED          (0)
    ) u_in_luma (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .regs_cfg      (regs_cfg),
        .luma_in_valid (ing_accept),
        .luma_in_top   (ing_data),
        .luma_in_bottom({LTM_IN_W{1'b0}}),
        .luma_in_pad   (ing_pad),
        .luma_in_ctx   (ing_ctx),
        .luma_in_sof   (ing_sof),
        .luma_in_eol   (ing_eol),
        .luma_in_eof   (ing_eof),
        .luma_in_odd   (1'b0),
        .luma_in_flag  (ing_flag),
        .luma_in_pix   ({LTM_IN_W{1'b0}}),
        .luma_valid    (in_luma_valid),
        .luma_g0       (in_luma_g0),
        .luma_ctx      (in_luma_ctx),
        .luma_sof      (in_luma_sof),
        .luma_sol      (in_luma_sol),
        .luma_eol      (in_luma_eol),
        .luma_eof      (in_luma_eof),
        .luma_odd      (in_luma_odd),
        .luma_flag     (in_luma_flag),
        .luma_pix      (in_luma_pix)
    );

    stn_ltm_reduce #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (0),
        .IN_LANES        (LTM_QPC)
    ) u_reduce0 (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .regs_cfg    (regs_cfg),
        .red_in_valid(in_luma_valid),
        .red_in_data (in_luma_g0),
        .red_in_ctx  (in_luma_ctx),
        .red_in_sof  (in_luma_sof),
        .red_in_eol  (in_luma_eol),
        .red_in_eof  (in_luma_eof),
        .red_valid   (red0_valid),
        .red_data    (red0_data),
        .red_ctx     (red0_ctx),
        .red_sof     (red0_sof),
        .red_sol     (red0_sol),
        .red_eol     (red0_eol),
        .red_eof     (red0_eof)
    );

    stn_ltm_reduce #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (1),
        .IN_LANES        (1)
    ) u_reduce1 (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .regs_cfg    (regs_cfg),
        .red_in_valid(red0_valid),
        .red_in_data (red0_data),
        .red_in_ctx  (red0_ctx),
        .red_in_sof  (red0_sof),
        .red_in_eol  (red0_eol),
        .red_in_eof  (red0_eof),
        .red_valid   (red1_valid),
        .red_data    (red1_data),
        .red_ctx     (red1_ctx),
        .red_sof     (red1_sof),
        .red_sol     (red1_sol),
        .red_eol     (red1_eol),
        .red_eof     (red1_eof)
    );

    stn_ltm_reduce #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (2),
        .IN_LANES        (1)
    ) u_reduce2 (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .regs_cfg    (regs_cfg),
        .red_in_valid(red1_valid),
        .red_in_data (red1_data),
        .red_in_ctx  (red1_ctx),
        .red_in_sof  (red1_sof),
        .red_in_eol  (red1_eol),
        .red_in_eof  (red1_eof),
        .red_valid   (red2_valid),
        .red_data    (red2_data),
        .red_ctx     (red2_ctx),
        .red_sof     (red2_sof),
        .red_sol     (red2_sol),
        .red_eol     (red2_eol),
        .red_eof     (red2_eof)
    );

    // LEVEL STORES
    // G1 is read by collapse-1 (reader 0) and collapse-0 (reader 1), G2 by
    // collapse-2 (reader 0) and collapse-1 (reader 1).
    stn_ltm_store #(
        .ROWS        (LTM_G1_ROWS),
        .SAMPLES     (LTM_G1_SAMPLES),
        .SAMPLE_W    (LTM_G_W),
        .WORD_SAMPLES(LTM_G_WORD_SAMPLES),
        .READERS     (2)
    ) u_g1_store (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .st_wr_valid (red0_valid),
        .st_wr_data  (red0_data),
        .st_wr_ctx   (red0_ctx),
        .st_wr_sof   (red0_sof),
        .st_wr_eol   (red0_eol),
        .st_full     (st_full[0]),
        .st_rows_done(g1_rows_done),
        .st_row_base (g1_row_base),
        .st_rd_req   (g1_rd_req),
        .st_rd_row   (g1_rd_row),
        .st_rd_word  (g1_rd_word),
        .st_rd_data  (g1_rd_data),
        .st_release  (g1_release)
    );

    stn_ltm_store #(
        .ROWS        (LTM_G2_ROWS),
        .SAMPLES     (LTM_G2_SAMPLES),
        .SAMPLE_W    (LTM_G_W),
        .WORD_SAMPLES(LTM_G_WORD_SAMPLES),
        .READERS     (2)
    ) u_g2_store (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .st_wr_valid (red1_valid),
        .st_wr_data  (red1_data),
        .st_wr_ctx   (red1_ctx),
        .st_wr_sof   (red1_sof),
        .st_wr_eol   (red1_eol),
        .st_full     (st_full[1]),
        .st_rows_done(g2_rows_done),
        .st_row_base (g2_row_base),
        .st_rd_req   (g2_rd_req),
        .st_rd_row   (g2_rd_row),
        .st_rd_word  (g2_rd_word),
        .st_rd_data  (g2_rd_data),
        .st_release  (g2_release)
    );

    stn_ltm_store #(
        .ROWS        (LTM_G3_ROWS),
        .SAMPLES     (LTM_G3_SAMPLES),
        .SAMPLE_W    (LTM_G_W),
        .WORD_SAMPLES(LTM_G_WORD_SAMPLES),
        .READERS     (1)
    ) u_g3_store (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .st_wr_valid (red2_valid),
        .st_wr_data  (red2_data),
        .st_wr_ctx   (red2_ctx),
        .st_wr_sof   (red2_sof),
        .st_wr_eol   (red2_eol),
        .st_full     (st_full[2]),
        .st_rows_done(g3_rows_done),
        .st_row_base (g3_row_base),
        .st_rd_req   (g3_rd_req),
        .st_rd_row   (g3_rd_row),
        .st_rd_word  (g3_rd_word),
        .st_rd_data  (g3_rd_data),
        .st_release  (g3_release)
    );

    stn_ltm_store #(
        .ROWS        (LTM_GP2_ROWS),
        .SAMPLES     (LTM_G2_SAMPLES),
        .SAMPLE_W    (LTM_GP_W),
        .WORD_SAMPLES(LTM_GP_WORD_SAMPLES),
        .READERS     (1)
    ) u_gp2_store (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .st_wr_valid (coll2_valid),
        .st_wr_data  (coll2_data),
        .st_wr_ctx   (coll2_ctx),
        .st_wr_sof   (coll2_sof),
        .st_wr_eol   (coll2_eol),
        .st_full     (st_full[3]),
        .st_rows_done(gp2_rows_done),
        .st_row_base (gp2_row_base),
        .st_rd_req   (gp2_rd_req),
        .st_rd_row   (gp2_rd_row),
        .st_rd_word  (gp2_rd_word),
        .st_rd_data  (gp2_rd_data),
        .st_release  (gp2_release)
    );

    stn_ltm_store #(
        .ROWS        (LTM_GP1_ROWS),
        .SAMPLES     (LTM_G1_SAMPLES),
        .SAMPLE_W    (LTM_GP_W),
        .WORD_SAMPLES(LTM_GP_WORD_SAMPLES),
        .READERS     (1)
    ) u_gp1_store (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .st_wr_valid (coll1_valid),
        .st_wr_data  (coll1_data),
        .st_wr_ctx   (coll1_ctx),
        .st_wr_sof   (coll1_sof),
        .st_wr_eol   (coll1_eol),
        .st_full     (st_full[4]),
        .st_rows_done(gp1_rows_done),
        .st_row_base (gp1_row_base),
        .st_rd_req   (gp1_rd_req),
        .st_rd_row   (gp1_rd_row),
        .st_rd_word  (gp1_rd_word),
        .st_rd_data  (gp1_rd_data),
        .st_release  (gp1_release)
    );

    // COLLAPSE LEVELS 2 AND 1
    stn_ltm_collapse #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (2)
    ) u_collapse2 (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .regs_cfg         (regs_cfg),
        .coll_fine_sof    (red1_valid && red1_sof),
        .coll_fine_ctx    (red1_ctx),
        .coll_rows_fine   (g2_rows_done),
        .coll_rows_crs    (g3_rows_done),
        .coll_rows_gp     ({CNT_W{1'b0}}),
        .coll_out_release (gp2_release),
        .coll_fine_rd_req (g2_rd_req[0+:SLOTS]),
        .coll_fine_rd_row (g2_rd_row[0+:SLOTS*CNT_W]),
        .coll_fine_rd_word(g2_rd_word[0+:G2_AW]),
        .coll_fine_rd_data(g2_rd_data[0+:RD_W]),
        .coll_fine_release(g2_release[0+:CNT_W]),
        .coll_crs_rd_req  (g3_rd_req),
        .coll_crs_rd_row  (g3_rd_row),
        .coll_crs_rd_word (g3_rd_word),
        .coll_crs_rd_data (g3_rd_data),
        .coll_crs_release (g3_release),
        .coll_gp_rd_req   (coll2_gp_rd_req),
        .coll_gp_rd_row   (coll2_gp_rd_row),
        .coll_gp_rd_word  (coll2_gp_rd_word),
        .coll_gp_rd_data  ({RD_W{1'b0}}),
        .coll_gp_release  (coll2_gp_release),
        .coll_valid       (coll2_valid),
        .coll_data        (coll2_data),
        .coll_ctx         (coll2_ctx),
        .coll_sof         (coll2_sof),
        .coll_eol         (coll2_eol),
        .coll_eof         (coll2_eof)
    );

    stn_ltm_collapse #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (1)
    ) u_collapse1 (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .regs_cfg         (regs_cfg),
        .coll_fine_sof    (red0_valid && red0_sof),
        .coll_fine_ctx    (red0_ctx),
        .coll_rows_fine   (g1_rows_done),
        .coll_rows_crs    (g2_rows_done),
        .coll_rows_gp     (gp2_rows_done),
        .coll_out_release (gp1_release),
        .coll_fine_rd_req (g1_rd_req[0+:SLOTS]),
        .coll_fine_rd_row (g1_rd_row[0+:SLOTS*CNT_W]),
        .coll_fine_rd_word(g1_rd_word[0+:G1_AW]),
        .coll_fine_rd_data(g1_rd_data[0+:RD_W]),
        .coll_fine_release(g1_release[0+:CNT_W]),
        .coll_crs_rd_req  (g2_rd_req[SLOTS+:SLOTS]),
        .coll_crs_rd_row  (g2_rd_row[SLOTS*CNT_W+:SLOTS*CNT_W]),
        .coll_crs_rd_word (g2_rd_word[G2_AW+:G2_AW]),
        .coll_crs_rd_data (g2_rd_data[RD_W+:RD_W]),
        .coll_crs_release (g2_release[CNT_W+:CNT_W]),
        .coll_gp_rd_req   (gp2_rd_req),
        .coll_gp_rd_row   (gp2_rd_row),
        .coll_gp_rd_word  (gp2_rd_word),
        .coll_gp_rd_data  (gp2_rd_data),
        .coll_gp_release  (gp2_release),
        .coll_valid       (coll1_valid),
        .coll_data        (coll1_data),
        .coll_ctx         (coll1_ctx),
        .coll_sof         (coll1_sof),
        .coll_eol         (coll1_eol),
        .coll_eof         (coll1_eof)
    );

    // RAW RING
    stn_ltm_ring #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_ring (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .regs_cfg  (regs_cfg),
        .src_valid (ing_valid),
        .ring_ready(ring_ready),
        .src_data  (ing_data),
        .src_ctx   (ing_ctx),
        .src_sof   (ing_sof),
        .src_eol   (ing_eol),
        .src_flag  (ing_flag),
        .src_pad   (ing_pad),
        .dst_free  (coll_ready),
        .dst_ready (out_credit),
        .ring_issue(ring_issue),
        .ring_valid(ring_valid),
        .ring_data (ring_data),
        .ring_pad  (ring_pad),
        .ring_ctx  (ring_ctx),
        .ring_sof  (ring_sof),
        .ring_sol  (ring_sol),
        .ring_eol  (ring_eol),
        .ring_eof  (ring_eof),
        .ring_flag (ring_flag),
        .ring_odd  (ring_odd)
    );

    // OUTPUT SIDE
    // At even center rows the quad's rows are window rows 1 and 2.
    stn_ltm_luma #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .PAIRED          (1)
    ) u_out_luma (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .regs_cfg      (regs_cfg),
        .luma_in_valid (ring_valid),
        .luma_in_top   (ring_data[LTM_RAW_BEAT_W+:LTM_RAW_BEAT_W]),
        .luma_in_bottom(ring_data[2*LTM_RAW_BEAT_W+:LTM_RAW_BEAT_W]),
        .luma_in_pad   (ring_pad[1] || ring_pad[2]),
        .luma_in_ctx   (ring_ctx),
        .luma_in_sof   (ring_sof),
        .luma_in_eol   (ring_eol),
        .luma_in_eof   (ring_eof),
        .luma_in_odd   (ring_odd),
        .luma_in_flag  (ring_flag),
        .luma_in_pix   (ring_data[LTM_RAW_BEAT_W+:LTM_RAW_BEAT_W]),
        .luma_valid    (out_luma_valid),
        .luma_g0       (out_luma_g0),
        .luma_ctx      (out_luma_ctx),
        .luma_sof      (out_luma_sof),
        .luma_sol      (out_luma_sol),
        .luma_eol      (out_luma_eol),
        .luma_eof      (out_luma_eof),
        .luma_odd      (out_luma_odd),
        .luma_flag     (out_luma_flag),
        .luma_pix      (out_luma_pix)
    );

    stn_ltm_collapse0 #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_collapse0 (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_cfg     (regs_cfg),
        .ring_valid   (ring_valid),
        .ring_ctx     (ring_ctx),
        .ring_sof     (ring_sof),
        .ring_sol     (ring_sol),
        .ring_eof     (ring_eof),
        .ring_flag    (ring_flag),
        .ring_odd     (ring_odd),
        .coll_ready   (coll_ready),
        .g1_rows_done (g1_rows_done),
        .gp1_rows_done(gp1_rows_done),
        .g1_rd_req    (g1_rd_req[SLOTS+:SLOTS]),
        .g1_rd_row    (g1_rd_row[SLOTS*CNT_W+:SLOTS*CNT_W]),
        .g1_rd_word   (g1_rd_word[G1_AW+:G1_AW]),
        .g1_rd_data   (g1_rd_data[RD_W+:RD_W]),
        .g1_release   (g1_release[CNT_W+:CNT_W]),
        .gp1_rd_req   (gp1_rd_req),
        .gp1_rd_row   (gp1_rd_row),
        .gp1_rd_word  (gp1_rd_word),
        .gp1_rd_data  (gp1_rd_data),
        .gp1_release  (gp1_release),
        .luma_valid   (out_luma_valid),
        .luma_g0      (out_luma_g0),
        .luma_ctx     (out_luma_ctx),
        .luma_sof     (out_luma_sof),
        .luma_eol     (out_luma_eol),
        .luma_eof     (out_luma_eof),
        .luma_pix     (out_luma_pix),
        .coll_valid   (coll0_valid),
        .coll_g       (coll0_g),
        .coll_limited (coll0_limited),
        .coll_pix     (coll0_pix),
        .coll_ctx     (coll0_ctx),
        .coll_sof     (coll0_sof),
        .coll_eol     (coll0_eol),
        .coll_eof     (coll0_eof),
        .coll_flag    (coll0_flag),
        .coll_odd     (coll0_odd)
    );

    stn_ltm_gain #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_gain (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .coll_valid     (coll0_valid),
        .coll_g         (coll0_g),
        .coll_limited   (coll0_limited),
        .coll_pix       (coll0_pix),
        .coll_ctx       (coll0_ctx),
        .coll_sof       (coll0_sof),
        .coll_eol       (coll0_eol),
        .coll_eof       (coll0_eof),
        .coll_flag      (coll0_flag),
        .coll_odd       (coll0_odd),
        .gain_valid     (gain_valid),
        .gain_data      (gain_data),
        .gain_ctx       (gain_ctx),
        .gain_sof       (gain_sof),
        .gain_eol       (gain_eol),
        .gain_eof       (gain_eof),
        .gain_flag      (gain_flag),
        .gain_stat_valid(gain_stat_valid),
        .gain_stat_ctx  (gain_stat_ctx),
        .gain_limited   (gain_limited),
        .gain_clamped   (gain_clamped)
    );

    // OUTPUT
    stn_stream_out #(
        .DATA_W(LTM_OUT_W),
        .DEPTH (LTM_OUT_DEPTH),
        .FLAGS (LTM_OUT_FLAGS)
    ) u_out (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .ring_issue    (ring_issue),
        .out_credit    (out_credit),
        .in_valid      (gain_valid),
        .in_data       (gain_data),
        .in_ctx        (gain_ctx),
        .in_sof        (gain_sof),
        .in_eol        (gain_eol),
        .in_eof        (gain_eof),
        .in_flags      (gain_flag),
        .m_axis_tvalid (m_axis_tvalid),
        .m_axis_tready (m_axis_tready),
        .m_axis_tdata  (m_axis_tdata),
        .m_axis_tuser  (m_axis_tuser),
        .m_axis_tlast  (m_axis_tlast),
        .out_frame_done(out_frame_done),
        .out_done_ctx  (out_done_ctx),
        .out_row_flags (out_row_flag),
        .out_flag_ctx  (out_flag_ctx)
    );

endmodule
