// Stancha-TNR top level: motion-compensated temporal and spatial noise reduction for RAW12 Bayer video.
module stn_top #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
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

    // REFERENCE READ
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,
    input  wire [         127:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,

    // REFERENCE WRITE
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [         127:0] m_axi_wdata,
    output wire [          15:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    input  wire [           1:0] m_axi_bresp,

    // INTERRUPTS
    output wire irq_frame_done,
    output wire irq_error
);

    `include "stn_defs.vh"

    // RESET
    wire rst_sync_n;

    stn_reset_sync u_reset_sync (
        .clk      (clk),
        .rst_in_n (rst_n),
        .rst_out_n(rst_sync_n)
    );

    // REGISTERS AND FRAME CONTROL
    wire [     NUM_CTX*CFG_W-1:0] regs_cfg;
    wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    wire                          regs_sof_ack;
    wire                          regs_sof_drop;
    wire                          regs_sof_ctx;
    wire                          regs_frame_start;
    wire                          regs_frame_ctx;
    wire                          regs_spec_stop;
    wire                          regs_flush;

    // INGRESS
    wire                          ing_sof_req;
    wire                          ing_sof_missing;
    wire                          ing_valid;
    wire                          band_ready;
    wire [            BEAT_W-1:0] ing_data;
    wire                          ing_ctx;
    wire                          ing_sof;
    wire                          ing_eol;
    wire                          ing_eof;
    wire                          ing_flag;
    wire [                   3:0] ing_err;
    wire                          ing_err_ctx;
    wire                          ing_cfg_err;
    wire                          ing_in_frame;
    // The band takes padded beats as pixels and needs no mark of them.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                          ing_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // BAND
    wire                          band_fill_ready;
    wire [             CNT_W-1:0] band_ref_released;
    wire                          band_cp_valid;
    wire [         2*ENTRY_W-1:0] band_cp_data;
    wire                          band_cp_eol;
    wire                          band_cp_sof;
    wire                          band_cp_ctx;
    wire                          band_rp_valid;
    wire [         2*ENTRY_W-1:0] band_rp_data;
    wire                          band_rp_eol;
    wire                          band_rp_poison;
    wire [            BLOCK_AW:0] band_vec_raddr;
    wire [             CNT_W-1:0] band_vec_done;
    wire                          band_win_valid;
    wire [             WIN_W-1:0] band_win_data;
    wire [            SIDE_W-1:0] band_win_side;

    // MOTION SEARCH
    wire [             CNT_W-1:0] me_cp_done;
    wire [             CNT_W-1:0] me_rp_done;
    wire [       VEC_ENTRY_W-1:0] me_vec_rdata;
    wire [             CNT_W-1:0] me_vec_rows;
    wire                          me_sad_valid;
    wire                          me_sad_ctx;
    wire [             SAD_W-1:0] me_sad_value;
    wire                          me_poison;
    wire                          me_poison_ctx;

    // SPATIAL FILTER
    wire                          snr_valid;
    wire [   FILTERED_BEAT_W-1:0] snr_data;
    wire [            SIDE_W-1:0] snr_side;

    // TEMPORAL BLEND
    wire                          tnr_credit;
    wire                          tnr_wr_valid;
    wire [            BEAT_W-1:0] tnr_wr_data;
    wire                          tnr_wr_ctx;
    wire                          tnr_wr_sof;
    wire                          tnr_wr_eol;
    wire                          tnr_wr_eof;
    wire                          tnr_wr_flag;
    wire                          tnr_fb_valid;
    wire [                   2:0] tnr_fb_count;
    wire                          tnr_fb_ctx;
    wire                          tnr_frame_done;
    wire                          tnr_frame_ctx;

    // WRITEBACK
    wire [            FREE_W-1:0] wr_in_free;
    wire [          2*FSEQ_W-1:0] wr_buf_seq;
    wire [        2*HEIGHT_W-1:0] wr_buf_rows;
    wire                          wr_bad_ack;
    wire                          wr_bad_bit;
    wire                          wr_frame_done;
    wire                          wr_frame_ctx;
    wire                          wr_err;
    wire                          wr_err_ctx;

    // REFERENCE FETCH
    wire                          rd_fill_valid;
    wire [           ENTRY_W-1:0] rd_fill_data;
    wire                          rd_fill_eol;
    wire                          rd_fill_poison;
    wire                          rd_bad_req;
    wire                          rd_bad_buf;
    wire [          HEIGHT_W-1:0] rd_bad_row;
    wire                          rd_busy;
    wire                          rd_err;

    // Reference entries past the fill and not yet counted by the proxy builder
    wire                          band_ref_busy;
    wire                          me_rp_busy;
    wire                          ref_busy = band_ref_busy || me_rp_busy;

    stn_regs #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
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
        .regs_frame_start(regs_frame_start),
        .regs_frame_ctx  (regs_frame_ctx),
        .regs_spec_stop  (regs_spec_stop),
        .regs_flush      (regs_flush),
        .rd_busy         (rd_busy),
        .ref_busy        (ref_busy),
        .ing_in_frame    (ing_in_frame),
        .ing_err         (ing_err),
        .ing_err_ctx     (ing_err_ctx),
        .ing_cfg_err     (ing_cfg_err),
        .rd_err          (rd_err),
        .wr_err          (wr_err),
        .wr_err_ctx      (wr_err_ctx),
        .me_poison       (me_poison),
        .me_poison_ctx   (me_poison_ctx),
        .me_sad_valid    (me_sad_valid),
        .me_sad_ctx      (me_sad_ctx),
        .me_sad_value    (me_sad_value),
        .tnr_fb_valid    (tnr_fb_valid),
        .tnr_fb_count    (tnr_fb_count),
        .tnr_fb_ctx      (tnr_fb_ctx),
        .tnr_frame_done  (tnr_frame_done),
        .tnr_frame_ctx   (tnr_frame_ctx),
        .wr_frame_done   (wr_frame_done),
        .wr_frame_ctx    (wr_frame_ctx),
        .irq_frame_done  (irq_frame_done),
        .irq_error       (irq_error)
    );

    // Context geometry for the ingress
    genvar ctx;
    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_geometry
            assign regs_geometry[ctx*GEOMETRY_W+:GEOMETRY_W] = {
                regs_cfg[ctx*CFG_W+CFG_HEIGHT_LSB+:HEIGHT_W], regs_cfg[ctx*CFG_W+CFG_WIDTH_LSB+:WIDTH_W]
            };
        end
    endgenerate

    stn_ingress #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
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
        .band_ready     (band_ready),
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

    stn_band #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_band (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .regs_cfg         (regs_cfg),
        .regs_flush       (regs_flush),
        .ing_valid        (ing_valid),
        .band_ready       (band_ready),
        .ing_data         (ing_data),
        .ing_ctx          (ing_ctx),
        .ing_sof          (ing_sof),
        .ing_eol          (ing_eol),
        .ing_eof          (ing_eof),
        .ing_flag         (ing_flag),
        .rd_fill_valid    (rd_fill_valid),
        .band_fill_ready  (band_fill_ready),
        .rd_fill_data     (rd_fill_data),
        .rd_fill_eol      (rd_fill_eol),
        .rd_fill_poison   (rd_fill_poison),
        .band_ref_released(band_ref_released),
        .band_cp_valid    (band_cp_valid),
        .band_cp_data     (band_cp_data),
        .band_cp_eol      (band_cp_eol),
        .band_cp_sof      (band_cp_sof),
        .band_cp_ctx      (band_cp_ctx),
        .me_cp_done       (me_cp_done),
        .band_rp_valid    (band_rp_valid),
        .band_rp_data     (band_rp_data),
        .band_rp_eol      (band_rp_eol),
        .band_rp_poison   (band_rp_poison),
        .band_ref_busy    (band_ref_busy),
        .me_rp_done       (me_rp_done),
        .band_vec_raddr   (band_vec_raddr),
        .me_vec_rdata     (me_vec_rdata),
        .me_vec_rows      (me_vec_rows),
        .band_vec_done    (band_vec_done),
        .band_win_valid   (band_win_valid),
        .band_win_data    (band_win_data),
        .band_win_side    (band_win_side),
        .tnr_credit       (tnr_credit)
    );

    stn_me #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_me (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .regs_cfg      (regs_cfg),
        .regs_flush    (regs_flush),
        .band_cp_valid (band_cp_valid),
        .band_cp_data  (band_cp_data),
        .band_cp_eol   (band_cp_eol),
        .band_cp_sof   (band_cp_sof),
        .band_cp_ctx   (band_cp_ctx),
        .me_cp_done    (me_cp_done),
        .band_rp_valid (band_rp_valid),
        .band_rp_data  (band_rp_data),
        .band_rp_eol   (band_rp_eol),
        .band_rp_poison(band_rp_poison),
        .me_rp_busy    (me_rp_busy),
        .me_rp_done    (me_rp_done),
        .band_vec_raddr(band_vec_raddr),
        .me_vec_rdata  (me_vec_rdata),
        .me_vec_rows   (me_vec_rows),
        .band_vec_done (band_vec_done),
        .me_sad_valid  (me_sad_valid),
        .me_sad_ctx    (me_sad_ctx),
        .me_sad_value  (me_sad_value),
        .me_poison     (me_poison),
        .me_poison_ctx (me_poison_ctx)
    );

    stn_snr #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_snr (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .regs_cfg      (regs_cfg),
        .band_win_valid(band_win_valid),
        .band_win_data (band_win_data),
        .band_win_side (band_win_side),
        .snr_valid     (snr_valid),
        .snr_data      (snr_data),
        .snr_side      (snr_side)
    );

    stn_tnr #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_tnr (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .regs_cfg      (regs_cfg),
        .snr_valid     (snr_valid),
        .snr_data      (snr_data),
        .snr_side      (snr_side),
        .band_win_valid(band_win_valid),
        .tnr_credit    (tnr_credit),
        .m_axis_tvalid (m_axis_tvalid),
        .m_axis_tready (m_axis_tready),
        .m_axis_tdata  (m_axis_tdata),
        .m_axis_tuser  (m_axis_tuser),
        .m_axis_tlast  (m_axis_tlast),
        .tnr_wr_valid  (tnr_wr_valid),
        .tnr_wr_data   (tnr_wr_data),
        .tnr_wr_ctx    (tnr_wr_ctx),
        .tnr_wr_sof    (tnr_wr_sof),
        .tnr_wr_eol    (tnr_wr_eol),
        .tnr_wr_eof    (tnr_wr_eof),
        .tnr_wr_flag   (tnr_wr_flag),
        .wr_in_free    (wr_in_free),
        .tnr_fb_valid  (tnr_fb_valid),
        .tnr_fb_count  (tnr_fb_count),
        .tnr_fb_ctx    (tnr_fb_ctx),
        .tnr_frame_done(tnr_frame_done),
        .tnr_frame_ctx (tnr_frame_ctx)
    );

    stn_wr #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_wr (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_cfg     (regs_cfg),
        .tnr_wr_valid (tnr_wr_valid),
        .tnr_wr_data  (tnr_wr_data),
        .tnr_wr_ctx   (tnr_wr_ctx),
        .tnr_wr_sof   (tnr_wr_sof),
        .tnr_wr_eol   (tnr_wr_eol),
        .tnr_wr_eof   (tnr_wr_eof),
        .tnr_wr_flag  (tnr_wr_flag),
        .wr_in_free   (wr_in_free),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_bresp  (m_axi_bresp),
        .wr_buf_seq   (wr_buf_seq),
        .wr_buf_rows  (wr_buf_rows),
        .rd_bad_req   (rd_bad_req),
        .rd_bad_buf   (rd_bad_buf),
        .rd_bad_row   (rd_bad_row),
        .wr_bad_ack   (wr_bad_ack),
        .wr_bad_bit   (wr_bad_bit),
        .wr_frame_done(wr_frame_done),
        .wr_frame_ctx (wr_frame_ctx),
        .wr_err       (wr_err),
        .wr_err_ctx   (wr_err_ctx)
    );

    stn_refrd #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .MAX_READS       (MAX_READS),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_refrd (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .regs_cfg         (regs_cfg),
        .regs_frame_start (regs_frame_start),
        .regs_frame_ctx   (regs_frame_ctx),
        .regs_spec_stop   (regs_spec_stop),
        .regs_flush       (regs_flush),
        .m_axi_arvalid    (m_axi_arvalid),
        .m_axi_arready    (m_axi_arready),
        .m_axi_araddr     (m_axi_araddr),
        .m_axi_arlen      (m_axi_arlen),
        .m_axi_arsize     (m_axi_arsize),
        .m_axi_arburst    (m_axi_arburst),
        .m_axi_arcache    (m_axi_arcache),
        .m_axi_arprot     (m_axi_arprot),
        .m_axi_rvalid     (m_axi_rvalid),
        .m_axi_rready     (m_axi_rready),
        .m_axi_rdata      (m_axi_rdata),
        .m_axi_rresp      (m_axi_rresp),
        .m_axi_rlast      (m_axi_rlast),
        .rd_fill_valid    (rd_fill_valid),
        .band_fill_ready  (band_fill_ready),
        .rd_fill_data     (rd_fill_data),
        .rd_fill_eol      (rd_fill_eol),
        .rd_fill_poison   (rd_fill_poison),
        .band_ref_released(band_ref_released),
        .wr_buf_seq       (wr_buf_seq),
        .wr_buf_rows      (wr_buf_rows),
        .rd_bad_req       (rd_bad_req),
        .rd_bad_buf       (rd_bad_buf),
        .rd_bad_row       (rd_bad_row),
        .wr_bad_ack       (wr_bad_ack),
        .wr_bad_bit       (wr_bad_bit),
        .rd_busy          (rd_busy),
        .rd_err           (rd_err)
    );

endmodule
