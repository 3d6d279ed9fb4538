// Demosaic top level with chroma denoise for RAW12 Bayer video.
module stn_dm_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    input wire clk,
    input wire rst_n,

    // PIXEL INPUT
    input  wire                           s_axis_tvalid,
    output wire                           s_axis_tready,
    input  wire [12*PIXELS_PER_CLOCK-1:0] s_axis_tdata,
    input  wire                           s_axis_tuser,
    input  wire                           s_axis_tlast,

    // PIXEL OUTPUT
    output wire                           m_axis_tvalid,
    input  wire                           m_axis_tready,
    output wire [36*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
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

    `include "stn_dm_defs.vh"

    // RESET
    wire rst_sync_n;

    stn_reset_sync u_reset_sync (
        .clk      (clk),
        .rst_in_n (rst_n),
        .rst_out_n(rst_sync_n)
    );

    // REGISTERS AND FRAME CONTROL
    wire [  NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    wire                          regs_sof_ack;
    wire                          regs_sof_drop;
    wire                          regs_sof_ctx;

    // INGRESS
    wire                          ing_sof_req;
    wire                          ing_sof_missing;
    wire                          ing_valid;
    wire [           DM_IN_W-1:0] ing_data;
    wire                          ing_ctx;
    wire                          ing_sof;
    wire                          ing_eol;
    wire                          ing_flag;
    wire [                   3:0] ing_err;
    wire                          ing_err_ctx;
    wire                          ing_cfg_err;
    wire                          ing_in_frame;

    // RAW RING
    wire                          raw_ring_ready;
    wire                          raw_ring_alloc;
    wire                          raw_ring_valid;
    wire [    DM_GREEN_WIN_W-1:0] raw_ring_data;
    wire                          raw_ring_ctx;
    wire                          raw_ring_sof;
    wire                          raw_ring_sol;
    wire                          raw_ring_eol;
    wire                          raw_ring_eof;
    wire                          raw_ring_flag;
    wire                          raw_ring_odd;

    // GREEN
    wire                          green_valid;
    wire [  DM_INTERP_BEAT_W-1:0] green_data;
    wire                          green_ctx;
    wire                          green_sof;
    wire                          green_eol;
    wire                          green_flag;
    wire                          green_stat_valid;
    wire                          green_stat_ctx;
    wire [            DM_PPC-1:0] green_stat_h;
    wire [            DM_PPC-1:0] green_stat_v;

    // INTERP RING
    wire                          interp_ring_free;
    wire                          interp_ring_alloc;
    wire                          interp_ring_valid;
    wire [       DM_RB_WIN_W-1:0] interp_ring_data;
    wire                          interp_ring_ctx;
    wire                          interp_ring_sof;
    wire                          interp_ring_sol;
    wire                          interp_ring_eol;
    wire                          interp_ring_eof;
    wire                          interp_ring_flag;
    wire                          interp_ring_odd;

    // RED AND BLUE
    wire                          rb_valid;
    wire [  DM_CHROMA_BEAT_W-1:0] rb_data;
    wire                          rb_ctx;
    wire                          rb_sof;
    wire                          rb_eol;
    wire                          rb_flag;

    // CHROMA RING
    wire                          chroma_ring_free;
    wire                          chroma_ring_issue;
    wire                          chroma_ring_valid;
    wire [   DM_CHROMA_WIN_W-1:0] chroma_ring_data;
    wire                          chroma_ring_ctx;
    wire                          chroma_ring_sof;
    wire                          chroma_ring_sol;
    wire                          chroma_ring_eol;
    wire                          chroma_ring_eof;
    wire                          chroma_ring_flag;

    // CHROMA FILTER
    wire                          chroma_valid;
    wire [          DM_OUT_W-1:0] chroma_data;
    wire                          chroma_ctx;
    wire                          chroma_sof;
    wire                          chroma_eol;
    wire                          chroma_eof;
    wire                          chroma_flag;

    // OUTPUT
    wire                          out_credit;
    wire                          out_frame_done;
    wire                          out_done_ctx;
    wire                          out_row_flag;
    wire                          out_flag_ctx;

    // UNUSED UNIT OUTPUTS
    // The rings with external allocation never refuse a beat, the raw ring
    // allocates on its own, only the chroma ring's reads are counted, and the
    // rings find frame ends from the geometry. The chroma filter is the same
    // for every Bayer phase, so it takes no row parity. Padded input beats
    // are taken as pixels.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                          ing_eof;
    wire                          ing_pad;
    wire                          raw_ring_free;
    wire                          raw_ring_issue;
    wire                          green_eof;
    wire                          interp_ring_ready;
    wire                          interp_ring_issue;
    wire                          rb_eof;
    wire                          chroma_ring_ready;
    wire                          chroma_ring_alloc;
    wire                          chroma_ring_odd;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_dm_regs #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT)
    ) u_regs (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .psel            (psel),
        .penable         (penable),
        .pwrite          (pwrite),
        .paddr           (paddr),
        .pwdata          (pwdata),
        .pstrb           (pstrb),
        .pprot           (pprot),
        .prdata          (prdata),
        .pready          (pready),
        .pslverr         (pslverr),
        .regs_cfg        (regs_cfg),
        .ing_sof_req     (ing_sof_req),
        .ing_sof_missing (ing_sof_missing),
        .regs_sof_ack    (regs_sof_ack),
        .regs_sof_drop   (regs_sof_drop),
        .regs_sof_ctx    (regs_sof_ctx),
        .ing_err         (ing_err),
        .ing_err_ctx     (ing_err_ctx),
        .ing_cfg_err     (ing_cfg_err),
        .ing_in_frame    (ing_in_frame),
        .green_stat_valid(green_stat_valid),
        .green_stat_ctx  (green_stat_ctx),
        .green_stat_h    (green_stat_h),
        .green_stat_v    (green_stat_v),
        .out_frame_done  (out_frame_done),
        .out_done_ctx    (out_done_ctx),
        .out_row_flag    (out_row_flag),
        .out_flag_ctx    (out_flag_ctx),
        .irq_frame_done  (irq_frame_done),
        .irq_error       (irq_error)
    );

    // Context geometry for the ingress and the rings
    genvar ctx;
    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_geometry
            assign regs_geometry[ctx*GEOMETRY_W+:GEOMETRY_W] = {
                regs_cfg[ctx*DM_CFG_W+DM_CFG_HEIGHT_LSB+:HEIGHT_W], regs_cfg[ctx*DM_CFG_W+DM_CFG_WIDTH_LSB+:WIDTH_W]
            };
        end
    endgenerate

    // The ingress sizes itself from the stn_top include, whose search range and
    // address width have no effect on it.
    stn_ingress #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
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
        .band_ready     (raw_ring_ready),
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

    // RAW RING AND GREEN
    stn_ring #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (DM_RAW_ROWS),
        .HALF            (DM_GREEN_HALF),
        .PW              (DM_RAW_PW),
        .WORD_BEATS      (DM_RAW_WORD_BEATS),
        .EXT_ALLOC       (0)
    ) u_raw_ring (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_geometry(regs_geometry),
        .src_valid    (ing_valid),
        .ring_ready   (raw_ring_ready),
        .src_data     (ing_data),
        .src_ctx      (ing_ctx),
        .src_sof      (ing_sof),
        .src_eol      (ing_eol),
        .src_flag     (ing_flag),
        .src_alloc    (1'b0),
        .ring_free    (raw_ring_free),
        .dst_free     (interp_ring_free),
        .ring_alloc   (raw_ring_alloc),
        .dst_ready    (1'b1),
        .ring_issue   (raw_ring_issue),
        .ring_valid   (raw_ring_valid),
        .ring_data    (raw_ring_data),
        .ring_ctx     (raw_ring_ctx),
        .ring_sof     (raw_ring_sof),
        .ring_sol     (raw_ring_sol),
        .ring_eol     (raw_ring_eol),
        .ring_eof     (raw_ring_eof),
        .ring_flag    (raw_ring_flag),
        .ring_odd     (raw_ring_odd)
    );

    stn_dm_green #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_green (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .regs_cfg        (regs_cfg),
        .ring_valid      (raw_ring_valid),
        .ring_data       (raw_ring_data),
        .ring_ctx        (raw_ring_ctx),
        .ring_sof        (raw_ring_sof),
        .ring_sol        (raw_ring_sol),
        .ring_eol        (raw_ring_eol),
        .ring_eof        (raw_ring_eof),
        .ring_flag       (raw_ring_flag),
        .ring_odd        (raw_ring_odd),
        .green_valid     (green_valid),
        .green_data      (green_data),
        .green_ctx       (green_ctx),
        .green_sof       (green_sof),
        .green_eol       (green_eol),
        .green_eof       (green_eof),
        .green_flag      (green_flag),
        .green_stat_valid(green_stat_valid),
        .green_stat_ctx  (green_stat_ctx),
        .green_stat_h    (green_stat_h),
        .green_stat_v    (green_stat_v)
    );

    // INTERP RING AND RED AND BLUE
    stn_ring #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (DM_INTERP_ROWS),
        .HALF            (DM_RB_HALF),
        .PW              (DM_INTERP_PW),
        .WORD_BEATS      (DM_INTERP_WORD_BEATS),
        .EXT_ALLOC       (1)
    ) u_interp_ring (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_geometry(regs_geometry),
        .src_valid    (green_valid),
        .ring_ready   (interp_ring_ready),
        .src_data     (green_data),
        .src_ctx      (green_ctx),
        .src_sof      (green_sof),
        .src_eol      (green_eol),
        .src_flag     (green_flag),
        .src_alloc    (raw_ring_alloc),
        .ring_free    (interp_ring_free),
        .dst_free     (chroma_ring_free),
        .ring_alloc   (interp_ring_alloc),
        .dst_ready    (1'b1),
        .ring_issue   (interp_ring_issue),
        .ring_valid   (interp_ring_valid),
        .ring_data    (interp_ring_data),
        .ring_ctx     (interp_ring_ctx),
        .ring_sof     (interp_ring_sof),
        .ring_sol     (interp_ring_sol),
        .ring_eol     (interp_ring_eol),
        .ring_eof     (interp_ring_eof),
        .ring_flag    (interp_ring_flag),
        .ring_odd     (interp_ring_odd)
    );

    stn_dm_rb #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_rb (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .regs_cfg  (regs_cfg),
        .ring_valid(interp_ring_valid),
        .ring_data (interp_ring_data),
        .ring_ctx  (interp_ring_ctx),
        .ring_sof  (interp_ring_sof),
        .ring_sol  (interp_ring_sol),
        .ring_eol  (interp_ring_eol),
        .ring_eof  (interp_ring_eof),
        .ring_flag (interp_ring_flag),
        .ring_odd  (interp_ring_odd),
        .rb_valid  (rb_valid),
        .rb_data   (rb_data),
        .rb_ctx    (rb_ctx),
        .rb_sof    (rb_sof),
        .rb_eol    (rb_eol),
        .rb_eof    (rb_eof),
        .rb_flag   (rb_flag)
    );

    // CHROMA RING, FILTER AND OUTPUT
    stn_ring #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (DM_CHROMA_ROWS),
        .HALF            (DM_CHROMA_HALF),
        .PW              (DM_CHROMA_PW),
        .WORD_BEATS      (DM_CHROMA_WORD_BEATS),
        .EXT_ALLOC       (1)
    ) u_chroma_ring (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_geometry(regs_geometry),
        .src_valid    (rb_valid),
        .ring_ready   (chroma_ring_ready),
        .src_data     (rb_data),
        .src_ctx      (rb_ctx),
        .src_sof      (rb_sof),
        .src_eol      (rb_eol),
        .src_flag     (rb_flag),
        .src_alloc    (interp_ring_alloc),
        .ring_free    (chroma_ring_free),
        .dst_free     (1'b1),
        .ring_alloc   (chroma_ring_alloc),
        .dst_ready    (out_credit),
        .ring_issue   (chroma_ring_issue),
        .ring_valid   (chroma_ring_valid),
        .ring_data    (chroma_ring_data),
        .ring_ctx     (chroma_ring_ctx),
        .ring_sof     (chroma_ring_sof),
        .ring_sol     (chroma_ring_sol),
        .ring_eol     (chroma_ring_eol),
        .ring_eof     (chroma_ring_eof),
        .ring_flag    (chroma_ring_flag),
        .ring_odd     (chroma_ring_odd)
    );

    stn_dm_chroma #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_chroma (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .regs_cfg    (regs_cfg),
        .ring_valid  (chroma_ring_valid),
        .ring_data   (chroma_ring_data),
        .ring_ctx    (chroma_ring_ctx),
        .ring_sof    (chroma_ring_sof),
        .ring_sol    (chroma_ring_sol),
        .ring_eol    (chroma_ring_eol),
        .ring_eof    (chroma_ring_eof),
        .ring_flag   (chroma_ring_flag),
        .chroma_valid(chroma_valid),
        .chroma_data (chroma_data),
        .chroma_ctx  (chroma_ctx),
        .chroma_sof  (chroma_sof),
        .chroma_eol  (chroma_eol),
        .chroma_eof  (chroma_eof),
        .chroma_flag (chroma_flag)
    );

    stn_stream_out #(
        .DATA_W(DM_OUT_W),
        .DEPTH (DM_OUT_DEPTH),
        .FLAGS (1)
    ) u_out (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .ring_issue    (chroma_ring_issue),
        .out_credit    (out_credit),
        .in_valid      (chroma_valid),
        .in_data       (chroma_data),
        .in_ctx        (chroma_ctx),
        .in_sof        (chroma_sof),
        .in_eol        (chroma_eol),
        .in_eof        (chroma_eof),
        .in_flags      (chroma_flag),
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
