// HDR merge of a high-gain and a low-gain RAW12 capture into linear RAW16.
module stn_hdr_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    input wire clk,
    input wire rst_n,

    // HG INPUT
    input  wire                           s_hg_axis_tvalid,
    output wire                           s_hg_axis_tready,
    input  wire [12*PIXELS_PER_CLOCK-1:0] s_hg_axis_tdata,
    input  wire                           s_hg_axis_tuser,
    input  wire                           s_hg_axis_tlast,

    // LG INPUT
    input  wire                           s_lg_axis_tvalid,
    output wire                           s_lg_axis_tready,
    input  wire [12*PIXELS_PER_CLOCK-1:0] s_lg_axis_tdata,
    input  wire                           s_lg_axis_tuser,
    input  wire                           s_lg_axis_tlast,

    // PIXEL OUTPUT
    output wire                           m_axis_tvalid,
    input  wire                           m_axis_tready,
    output wire [16*PIXELS_PER_CLOCK-1:0] m_axis_tdata,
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

    `include "stn_hdr_defs.vh"

    // RESET
    wire rst_sync_n;

    stn_reset_sync u_reset_sync (
        .clk      (clk),
        .rst_in_n (rst_n),
        .rst_out_n(rst_sync_n)
    );

    // REGISTERS AND PAIRING
    wire [ NUM_CTX*HDR_CFG_W-1:0] regs_cfg;
    wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    wire                          regs_hg_sof_ack;
    wire                          regs_hg_sof_drop;
    wire                          regs_hg_sof_skip;
    wire                          regs_hg_sof_ctx;
    wire                          regs_hg_frame_end;
    wire                          regs_lg_sof_ack;
    wire                          regs_lg_sof_drop;
    wire                          regs_lg_sof_skip;
    wire                          regs_lg_sof_ctx;
    wire                          regs_lg_frame_end;

    // HG INGRESS
    wire                          ing_hg_sof_req;
    wire                          ing_hg_sof_missing;
    wire                          ing_hg_valid;
    wire [    HDR_RAW_BEAT_W-1:0] ing_hg_data;
    wire                          ing_hg_ctx;
    wire                          ing_hg_sof;
    wire                          ing_hg_eol;
    wire                          ing_hg_eof;
    wire                          ing_hg_flag;
    wire [                   3:0] ing_hg_err;
    wire                          ing_hg_err_ctx;
    wire                          ing_hg_cfg_err;
    wire                          ing_hg_in_frame;

    // LG INGRESS
    wire                          ing_lg_sof_req;
    wire                          ing_lg_sof_missing;
    wire                          ing_lg_valid;
    wire [    HDR_RAW_BEAT_W-1:0] ing_lg_data;
    wire                          ing_lg_ctx;
    wire                          ing_lg_sof;
    wire                          ing_lg_eol;
    wire                          ing_lg_eof;
    wire                          ing_lg_flag;
    wire [                   3:0] ing_lg_err;
    wire                          ing_lg_err_ctx;
    wire                          ing_lg_cfg_err;
    wire                          ing_lg_in_frame;

    // The rings take padded beats as pixels and need no mark of them.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                          ing_hg_pad;
    wire                          ing_lg_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // RINGS
    wire                          ring_hg_ready;
    wire                          ring_lg_ready;
    wire                          ring_issue;
    wire                          ring_valid;
    wire [         HDR_WIN_W-1:0] ring_hg_data;
    wire [         HDR_WIN_W-1:0] ring_lg_data;
    wire [      HDR_WIN_ROWS-1:0] ring_hg_flags;
    wire [      HDR_WIN_ROWS-1:0] ring_lg_flags;
    wire                          ring_ctx;
    wire                          ring_sof;
    wire                          ring_sol;
    wire                          ring_eol;
    wire                          ring_eof;
    wire                          ring_odd;

    // MOTION
    wire                          motion_valid;
    wire [    HDR_RAW_BEAT_W-1:0] motion_hg;
    wire [    HDR_RAW_BEAT_W-1:0] motion_lg;
    wire [     HDR_WM_BEAT_W-1:0] motion_wm;
    wire                          motion_ctx;
    wire                          motion_sof;
    wire                          motion_eol;
    wire                          motion_eof;
    wire                          motion_hg_flag;
    wire                          motion_lg_flag;

    // MERGE
    wire                          merge_valid;
    wire [         HDR_OUT_W-1:0] merge_data;
    wire                          merge_ctx;
    wire                          merge_sof;
    wire                          merge_eol;
    wire                          merge_eof;
    wire                          merge_hg_flag;
    wire                          merge_lg_flag;
    wire                          merge_stat_valid;
    wire                          merge_stat_ctx;
    wire [           HDR_PPC-1:0] merge_stat_low_wm;
    wire [           HDR_PPC-1:0] merge_stat_sat;

    // OUTPUT
    wire                          out_credit;
    wire                          out_frame_done;
    wire                          out_done_ctx;
    wire [                   1:0] out_row_flags;
    wire                          out_flag_ctx;

    stn_hdr_regs #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT)
    ) u_regs (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .psel              (psel),
        .penable           (penable),
        .pwrite            (pwrite),
        .paddr             (paddr),
        .pwdata            (pwdata),
        .pstrb             (pstrb),
        .pprot             (pprot),
        .prdata            (prdata),
        .pready            (pready),
        .pslverr           (pslverr),
        .regs_cfg          (regs_cfg),
        .ing_hg_sof_req    (ing_hg_sof_req),
        .ing_hg_sof_missing(ing_hg_sof_missing),
        .regs_hg_sof_ack   (regs_hg_sof_ack),
        .regs_hg_sof_drop  (regs_hg_sof_drop),
        .regs_hg_sof_skip  (regs_hg_sof_skip),
        .regs_hg_sof_ctx   (regs_hg_sof_ctx),
        .regs_hg_frame_end (regs_hg_frame_end),
        .ing_hg_err        (ing_hg_err),
        .ing_hg_err_ctx    (ing_hg_err_ctx),
        .ing_hg_cfg_err    (ing_hg_cfg_err),
        .ing_hg_in_frame   (ing_hg_in_frame),
        .ing_hg_valid      (ing_hg_valid),
        .ring_hg_ready     (ring_hg_ready),
        .ing_hg_ctx        (ing_hg_ctx),
        .ing_hg_eol        (ing_hg_eol),
        .ing_hg_eof        (ing_hg_eof),
        .ing_lg_sof_req    (ing_lg_sof_req),
        .ing_lg_sof_missing(ing_lg_sof_missing),
        .regs_lg_sof_ack   (regs_lg_sof_ack),
        .regs_lg_sof_drop  (regs_lg_sof_drop),
        .regs_lg_sof_skip  (regs_lg_sof_skip),
        .regs_lg_sof_ctx   (regs_lg_sof_ctx),
        .regs_lg_frame_end (regs_lg_frame_end),
        .ing_lg_err        (ing_lg_err),
        .ing_lg_err_ctx    (ing_lg_err_ctx),
        .ing_lg_cfg_err    (ing_lg_cfg_err),
        .ing_lg_in_frame   (ing_lg_in_frame),
        .ing_lg_valid      (ing_lg_valid),
        .ring_lg_ready     (ring_lg_ready),
        .ing_lg_ctx        (ing_lg_ctx),
        .ing_lg_eol        (ing_lg_eol),
        .ing_lg_eof        (ing_lg_eof),
        .merge_stat_valid  (merge_stat_valid),
        .merge_stat_ctx    (merge_stat_ctx),
        .merge_stat_low_wm (merge_stat_low_wm),
        .merge_stat_sat    (merge_stat_sat),
        .out_frame_done    (out_frame_done),
        .out_done_ctx      (out_done_ctx),
        .out_row_flags     (out_row_flags),
        .out_flag_ctx      (out_flag_ctx),
        .irq_frame_done    (irq_frame_done),
        .irq_error         (irq_error)
    );

    // Context geometry for both ingresses
    genvar ctx;
    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_geometry
            assign regs_geometry[ctx*GEOMETRY_W+:GEOMETRY_W] = {
                regs_cfg[ctx*HDR_CFG_W+HDR_CFG_HEIGHT_LSB+:HEIGHT_W], regs_cfg[ctx*HDR_CFG_W+HDR_CFG_WIDTH_LSB+:WIDTH_W]
            };
        end
    endgenerate

    // INGRESSES
    // The ingress sizes itself from the stn_top include, whose search range and address
    // width have no effect on it.
    stn_ingress #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_ingress_hg (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .s_axis_tvalid  (s_hg_axis_tvalid),
        .s_axis_tready  (s_hg_axis_tready),
        .s_axis_tdata   (s_hg_axis_tdata),
        .s_axis_tuser   (s_hg_axis_tuser),
        .s_axis_tlast   (s_hg_axis_tlast),
        .regs_geometry  (regs_geometry),
        .ing_sof_req    (ing_hg_sof_req),
        .ing_sof_missing(ing_hg_sof_missing),
        .regs_sof_ack   (regs_hg_sof_ack),
        .regs_sof_drop  (regs_hg_sof_drop),
        .regs_sof_skip  (regs_hg_sof_skip),
        .regs_sof_ctx   (regs_hg_sof_ctx),
        .regs_frame_end (regs_hg_frame_end),
        .ing_valid      (ing_hg_valid),
        .band_ready     (ring_hg_ready),
        .ing_data       (ing_hg_data),
        .ing_ctx        (ing_hg_ctx),
        .ing_sof        (ing_hg_sof),
        .ing_eol        (ing_hg_eol),
        .ing_eof        (ing_hg_eof),
        .ing_flag       (ing_hg_flag),
        .ing_pad        (ing_hg_pad),
        .ing_err        (ing_hg_err),
        .ing_err_ctx    (ing_hg_err_ctx),
        .ing_cfg_err    (ing_hg_cfg_err),
        .ing_in_frame   (ing_hg_in_frame)
    );

    stn_ingress #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_ingress_lg (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .s_axis_tvalid  (s_lg_axis_tvalid),
        .s_axis_tready  (s_lg_axis_tready),
        .s_axis_tdata   (s_lg_axis_tdata),
        .s_axis_tuser   (s_lg_axis_tuser),
        .s_axis_tlast   (s_lg_axis_tlast),
        .regs_geometry  (regs_geometry),
        .ing_sof_req    (ing_lg_sof_req),
        .ing_sof_missing(ing_lg_sof_missing),
        .regs_sof_ack   (regs_lg_sof_ack),
        .regs_sof_drop  (regs_lg_sof_drop),
        .regs_sof_skip  (regs_lg_sof_skip),
        .regs_sof_ctx   (regs_lg_sof_ctx),
        .regs_frame_end (regs_lg_frame_end),
        .ing_valid      (ing_lg_valid),
        .band_ready     (ring_lg_ready),
        .ing_data       (ing_lg_data),
        .ing_ctx        (ing_lg_ctx),
        .ing_sof        (ing_lg_sof),
        .ing_eol        (ing_lg_eol),
        .ing_eof        (ing_lg_eof),
        .ing_flag       (ing_lg_flag),
        .ing_pad        (ing_lg_pad),
        .ing_err        (ing_lg_err),
        .ing_err_ctx    (ing_lg_err_ctx),
        .ing_cfg_err    (ing_lg_cfg_err),
        .ing_in_frame   (ing_lg_in_frame)
    );

    // RINGS
    stn_hdr_ring #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_ring (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_cfg     (regs_cfg),
        .ing_hg_valid (ing_hg_valid),
        .ring_hg_ready(ring_hg_ready),
        .ing_hg_data  (ing_hg_data),
        .ing_hg_ctx   (ing_hg_ctx),
        .ing_hg_sof   (ing_hg_sof),
        .ing_hg_eol   (ing_hg_eol),
        .ing_hg_flag  (ing_hg_flag),
        .ing_lg_valid (ing_lg_valid),
        .ring_lg_ready(ring_lg_ready),
        .ing_lg_data  (ing_lg_data),
        .ing_lg_ctx   (ing_lg_ctx),
        .ing_lg_sof   (ing_lg_sof),
        .ing_lg_eol   (ing_lg_eol),
        .ing_lg_flag  (ing_lg_flag),
        .out_credit   (out_credit),
        .ring_issue   (ring_issue),
        .ring_valid   (ring_valid),
        .ring_hg_data (ring_hg_data),
        .ring_lg_data (ring_lg_data),
        .ring_hg_flags(ring_hg_flags),
        .ring_lg_flags(ring_lg_flags),
        .ring_ctx     (ring_ctx),
        .ring_sof     (ring_sof),
        .ring_sol     (ring_sol),
        .ring_eol     (ring_eol),
        .ring_eof     (ring_eof),
        .ring_odd     (ring_odd)
    );

    // MOTION WEIGHT
    stn_hdr_motion #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_motion (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .regs_cfg      (regs_cfg),
        .ring_valid    (ring_valid),
        .ring_hg_data  (ring_hg_data),
        .ring_lg_data  (ring_lg_data),
        .ring_hg_flags (ring_hg_flags),
        .ring_lg_flags (ring_lg_flags),
        .ring_ctx      (ring_ctx),
        .ring_sof      (ring_sof),
        .ring_sol      (ring_sol),
        .ring_eol      (ring_eol),
        .ring_eof      (ring_eof),
        .ring_odd      (ring_odd),
        .motion_valid  (motion_valid),
        .motion_hg     (motion_hg),
        .motion_lg     (motion_lg),
        .motion_wm     (motion_wm),
        .motion_ctx    (motion_ctx),
        .motion_sof    (motion_sof),
        .motion_eol    (motion_eol),
        .motion_eof    (motion_eof),
        .motion_hg_flag(motion_hg_flag),
        .motion_lg_flag(motion_lg_flag)
    );

    // MERGE
    stn_hdr_merge #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_merge (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .regs_cfg         (regs_cfg),
        .motion_valid     (motion_valid),
        .motion_hg        (motion_hg),
        .motion_lg        (motion_lg),
        .motion_wm        (motion_wm),
        .motion_ctx       (motion_ctx),
        .motion_sof       (motion_sof),
        .motion_eol       (motion_eol),
        .motion_eof       (motion_eof),
        .motion_hg_flag   (motion_hg_flag),
        .motion_lg_flag   (motion_lg_flag),
        .merge_valid      (merge_valid),
        .merge_data       (merge_data),
        .merge_ctx        (merge_ctx),
        .merge_sof        (merge_sof),
        .merge_eol        (merge_eol),
        .merge_eof        (merge_eof),
        .merge_hg_flag    (merge_hg_flag),
        .merge_lg_flag    (merge_lg_flag),
        .merge_stat_valid (merge_stat_valid),
        .merge_stat_ctx   (merge_stat_ctx),
        .merge_stat_low_wm(merge_stat_low_wm),
        .merge_stat_sat   (merge_stat_sat)
    );

    // OUTPUT
    stn_stream_out #(
        .DATA_W(HDR_OUT_W),
        .DEPTH (HDR_OUT_DEPTH),
        .FLAGS (2)
    ) u_out (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .ring_issue    (ring_issue),
        .out_credit    (out_credit),
        .in_valid      (merge_valid),
        .in_data       (merge_data),
        .in_ctx        (merge_ctx),
        .in_sof        (merge_sof),
        .in_eol        (merge_eol),
        .in_eof        (merge_eof),
        .in_flags      ({merge_lg_flag, merge_hg_flag}),
        .m_axis_tvalid (m_axis_tvalid),
        .m_axis_tready (m_axis_tready),
        .m_axis_tdata  (m_axis_tdata),
        .m_axis_tuser  (m_axis_tuser),
        .m_axis_tlast  (m_axis_tlast),
        .out_frame_done(out_frame_done),
        .out_done_ctx  (out_done_ctx),
        .out_row_flags (out_row_flags),
        .out_flag_ctx  (out_flag_ctx)
    );

endmodule
