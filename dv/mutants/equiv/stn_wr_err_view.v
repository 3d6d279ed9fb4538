// stn_wr as the registers see it: wr_err_ctx only with wr_err.
module stn_wr_err_view #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_ctx,
    tnr_wr_sof,
    tnr_wr_eol,
    tnr_wr_eof,
    tnr_wr_flag,
    wr_in_free,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    wr_buf_seq,
    wr_buf_rows,
    rd_bad_req,
    rd_bad_buf,
    rd_bad_row,
    wr_bad_ack,
    wr_bad_bit,
    wr_frame_done,
    wr_frame_ctx,
    wr_err,
    wr_err_ctx
);

    `include "stn_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire tnr_wr_valid;
    input wire [BEAT_W-1:0] tnr_wr_data;
    input wire tnr_wr_ctx;
    input wire tnr_wr_sof;
    input wire tnr_wr_eol;
    input wire tnr_wr_eof;
    input wire tnr_wr_flag;
    output wire [FREE_W-1:0] wr_in_free;
    output wire m_axi_awvalid;
    input wire m_axi_awready;
    output wire [ADDR_WIDTH-1:0] m_axi_awaddr;
    output wire [7:0] m_axi_awlen;
    output wire [2:0] m_axi_awsize;
    output wire [1:0] m_axi_awburst;
    output wire [3:0] m_axi_awcache;
    output wire [2:0] m_axi_awprot;
    output wire m_axi_wvalid;
    input wire m_axi_wready;
    output wire [AXI_DW-1:0] m_axi_wdata;
    output wire [AXI_BYTES-1:0] m_axi_wstrb;
    output wire m_axi_wlast;
    input wire m_axi_bvalid;
    output wire m_axi_bready;
    input wire [1:0] m_axi_bresp;
    output wire [2*FSEQ_W-1:0] wr_buf_seq;
    output wire [2*HEIGHT_W-1:0] wr_buf_rows;
    input wire rd_bad_req;
    input wire rd_bad_buf;
    input wire [HEIGHT_W-1:0] rd_bad_row;
    output wire wr_bad_ack;
    output wire wr_bad_bit;
    output wire wr_frame_done;
    output wire wr_frame_ctx;
    output wire wr_err;
    output wire wr_err_ctx;

    // The context is read only with the error pulse.
    wire unit_err_ctx;

    assign wr_err_ctx = wr_err && unit_err_ctx;

    stn_wr #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_wr (
        .clk          (clk),
        .rst_n        (rst_n),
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
        .wr_err_ctx   (unit_err_ctx)
    );

endmodule
