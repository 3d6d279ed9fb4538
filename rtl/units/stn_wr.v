// Reference writeback: packs output rows into write bursts and tracks each buffer's rows.
module stn_wr #(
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

    localparam BA_W = ADDR_WIDTH - 4;
    localparam IN_W = BEAT_W + 5;  // {flag, eof, eol, sof, ctx, pixels}
    localparam IN_LW = $clog2(WR_IN_DEPTH + 1);
    localparam WDATA_DEPTH = 32;  // two full bursts, 4,096 bits at most in flops
    localparam DESC_DEPTH = 8;
    localparam INFO_W = 1 + 1 + HEIGHT_W + 1 + 1;  // {ctx, buffer, row, row end, frame end}
    localparam DESC_W = BA_W + 4 + INFO_W;
    localparam CREDIT_W = $clog2(WR_OUTSTANDING + 1);
    localparam AW_CACHE = 4'b0011;

    // PORTS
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

    // CONTEXT FIELDS
    // Registered copies are one clock late, which is harmless because a context is
    // loaded long before its frame's first beat reaches the writer.
    reg [  NUM_CTX*FSEQ_W-1:0] ctx_seq;
    reg [NUM_CTX*STRIDE_W-1:0] ctx_stride;
    reg [    NUM_CTX*BA_W-1:0] ctx_base;
    reg [         NUM_CTX-1:0] ctx_buf;

    genvar ctx;
    generate
        for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_ctx
            // Only the width, sequence and base fields are needed here.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [  CFG_W-1:0] cfg = regs_cfg[ctx*CFG_W+:CFG_W];
            wire [WIDTH_W-1:0] width = cfg[CFG_WIDTH_LSB+:WIDTH_W];
            wire [WIDTH_W+4:0] bits = {2'b00, width, 3'b000} + {3'b000, width, 2'b00};
            wire [WIDTH_W+4:0] round = bits + {{(WIDTH_W - 2) {1'b0}}, 7'd127};
            /* verilator lint_on UNUSEDSIGNAL */
            wire [ FSEQ_W-1:0] seq = cfg[CFG_SEQ_LSB+:FSEQ_W];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    ctx_seq[ctx*FSEQ_W+:FSEQ_W]        <= {FSEQ_W{1'b0}};
                    ctx_stride[ctx*STRIDE_W+:STRIDE_W] <= {STRIDE_W{1'b0}};
                    ctx_base[ctx*BA_W+:BA_W]           <= {BA_W{1'b0}};
                    ctx_buf[ctx]                       <= 1'b0;
                end else begin
                    ctx_seq[ctx*FSEQ_W+:FSEQ_W] <= seq;
                    ctx_stride[ctx*STRIDE_W+:STRIDE_W] <= round[7+:STRIDE_W];
                    ctx_base[ctx*BA_W+:BA_W] <= seq[0] ? cfg[CFG_BASE1_LSB+4+:BA_W] : cfg[CFG_BASE0_LSB+4+:BA_W];
                    ctx_buf[ctx] <= seq[0];
                end
            end
        end
    endgenerate

    // INPUT FIFO
    // No ready goes back to the blend, whose credit keeps the FIFO from overflowing.
    wire             in_valid;
    wire             in_ready;
    wire [ IN_W-1:0] in_out;
    wire [IN_LW-1:0] in_level;

    /* verilator lint_off UNUSEDSIGNAL */
    wire             in_room;  // always set when a beat arrives
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(IN_W),
        .DEPTH (WR_IN_DEPTH)
    ) u_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tnr_wr_valid),
        .in_ready (in_room),
        .in_data  ({tnr_wr_flag, tnr_wr_eof, tnr_wr_eol, tnr_wr_sof, tnr_wr_ctx, tnr_wr_data}),
        .out_valid(in_valid),
        .out_ready(in_ready),
        .out_data (in_out),
        .level    (in_level)
    );

    wire [IN_LW-1:0] in_free = WR_IN_DEPTH[IN_LW-1:0] - in_level;

    assign wr_in_free = {{(FREE_W - IN_LW) {1'b0}}, in_free};

    // PACKER
    wire                word_valid;
    wire                word_ready;
    wire [  AXI_DW-1:0] word_data;
    wire                desc_valid;
    wire                desc_ready;
    wire [    BA_W-1:0] desc_addr;
    wire [         3:0] desc_len;
    wire                desc_ctx;
    wire                desc_buf;
    wire [HEIGHT_W-1:0] desc_row;
    wire                desc_row_end;
    wire                desc_frame_end;
    wire                flag_valid;
    wire                flag_ready;
    wire                flag_buf;
    wire [HEIGHT_W-1:0] flag_row;
    wire                flag_value;

    stn_wr_pack #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_pack (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (in_valid),
        .in_ready      (in_ready),
        .in_data       (in_out[0+:BEAT_W]),
        .in_ctx        (in_out[BEAT_W]),
        .in_sof        (in_out[BEAT_W+1]),
        .in_eol        (in_out[BEAT_W+2]),
        .in_eof        (in_out[BEAT_W+3]),
        .in_flag       (in_out[BEAT_W+4]),
        .ctx_stride    (ctx_stride),
        .ctx_base      (ctx_base),
        .ctx_buf       (ctx_buf),
        .word_valid    (word_valid),
        .word_ready    (word_ready),
        .word_data     (word_data),
        .desc_valid    (desc_valid),
        .desc_ready    (desc_ready),
        .desc_addr     (desc_addr),
        .desc_len      (desc_len),
        .desc_ctx      (desc_ctx),
        .desc_buf      (desc_buf),
        .desc_row      (desc_row),
        .desc_row_end  (desc_row_end),
        .desc_frame_end(desc_frame_end),
        .flag_valid    (flag_valid),
        .flag_ready    (flag_ready),
        .flag_buf      (flag_buf),
        .flag_row      (flag_row),
        .flag_value    (flag_value)
    );

    // W DATA FIFO
    wire                             wq_valid;
    wire                             wq_ready;
    wire [               AXI_DW-1:0] wq_out;

    /* verilator lint_off UNUSEDSIGNAL */
    wire [$clog2(WDATA_DEPTH+1)-1:0] wq_level;  // flow follows valid and ready only
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(AXI_DW),
        .DEPTH (WDATA_DEPTH)
    ) u_wdata (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (word_valid),
        .in_ready (word_ready),
        .in_data  (word_data),
        .out_valid(wq_valid),
        .out_ready(wq_ready),
        .out_data (wq_out),
        .level    (wq_level)
    );

    // BURST DESCRIPTORS
    // A descriptor is queued with the last word of its burst, so a burst in this queue
    // is always complete in the W data FIFO.
    wire                            dq_valid;
    wire                            dq_ready;
    wire [              DESC_W-1:0] dq_out;

    /* verilator lint_off UNUSEDSIGNAL */
    wire [$clog2(DESC_DEPTH+1)-1:0] dq_level;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(DESC_W),
        .DEPTH (DESC_DEPTH)
    ) u_desc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (desc_valid),
        .in_ready (desc_ready),
        .in_data  ({desc_addr, desc_len, desc_ctx, desc_buf, desc_row, desc_row_end, desc_frame_end}),
        .out_valid(dq_valid),
        .out_ready(dq_ready),
        .out_data (dq_out),
        .level    (dq_level)
    );

    // AW CHANNEL
    // A burst counts against WR_OUTSTANDING from the load of the address register until
    // its response has been handled.
    reg             aw_valid_q;
    reg  [BA_W-1:0] aw_addr_q;
    reg  [     3:0] aw_len_q;
    reg             run_q;

    wire            bi_room;
    wire            aw_load = dq_valid && (!aw_valid_q || m_axi_awready) && bi_room;

    assign dq_ready = aw_load;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_valid_q <= 1'b0;
            aw_addr_q  <= {BA_W{1'b0}};
            aw_len_q   <= 4'd0;
            run_q      <= 1'b0;
        end else begin
            run_q <= 1'b1;
            if (aw_load) begin
                aw_valid_q <= 1'b1;
                aw_addr_q  <= dq_out[DESC_W-1-:BA_W];
                aw_len_q   <= dq_out[INFO_W+:4];
            end else if (m_axi_awready) begin
                aw_valid_q <= 1'b0;
            end
        end
    end

    assign m_axi_awvalid = aw_valid_q;
    assign m_axi_awaddr  = {aw_addr_q, 4'h0};
    assign m_axi_awlen   = {4'h0, aw_len_q};
    assign m_axi_awsize  = AXI_SIZE;
    assign m_axi_awburst = AXI_BURST_INCR;
    assign m_axi_awcache = AW_CACHE;
    assign m_axi_awprot  = 3'b000;

    // W CHANNEL
    // W beats of a burst go out only after its address, in burst order. The burst
    // lengths wait in their own queue, which keeps the W data FIFO at 128 bits.
    reg  [CREDIT_W-1:0] w_bursts;
    reg  [         3:0] w_beat;
    wire [         3:0] wlen_out;
    wire                wlen_valid;

    /* verilator lint_off UNUSEDSIGNAL */
    wire                wlen_room;  // never full, one entry per loaded burst
    wire [CREDIT_W-1:0] wlen_level;
    /* verilator lint_on UNUSEDSIGNAL */

    wire                aw_done = aw_valid_q && m_axi_awready;
    wire                w_go = wq_valid && wlen_valid && (w_bursts != {CREDIT_W{1'b0}});
    wire                w_take = w_go && m_axi_wready;
    wire                w_last = (w_beat == wlen_out);
    wire                w_done = w_take && w_last;

    stn_fifo #(
        .DATA_W(4),
        .DEPTH (WR_OUTSTANDING)
    ) u_wlen (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (aw_load),
        .in_ready (wlen_room),
        .in_data  (dq_out[INFO_W+:4]),
        .out_valid(wlen_valid),
        .out_ready(w_done),
        .out_data (wlen_out),
        .level    (wlen_level)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            w_bursts <= {CREDIT_W{1'b0}};
            w_beat   <= 4'd0;
        end else begin
            if (aw_done && !w_done) begin
                w_bursts <= w_bursts + 1'b1;
            end else if (!aw_done && w_done) begin
                w_bursts <= w_bursts - 1'b1;
            end
            if (w_take) begin
                w_beat <= w_last ? 4'd0 : (w_beat + 1'b1);
            end
        end
    end

    assign m_axi_wvalid = w_go;
    assign m_axi_wdata  = wq_out;
    assign m_axi_wlast  = w_go && w_last;  // burst lengths sit in unreset storage
    assign m_axi_wstrb  = {AXI_BYTES{1'b1}};
    assign wq_ready     = w_take;

    // B CHANNEL
    wire                                bi_valid;
    wire                                bi_pop;
    wire [                  INFO_W-1:0] bi_out;
    wire                                bq_valid;
    wire                                bq_err;

    /* verilator lint_off UNUSEDSIGNAL */
    wire [$clog2(WR_OUTSTANDING+1)-1:0] bi_level;
    wire                                bq_room;  // never full, one entry per burst
    wire [$clog2(WR_OUTSTANDING+1)-1:0] bq_level;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(INFO_W),
        .DEPTH (WR_OUTSTANDING)
    ) u_binfo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (aw_load),
        .in_ready (bi_room),
        .in_data  (dq_out[INFO_W-1:0]),
        .out_valid(bi_valid),
        .out_ready(bi_pop),
        .out_data (bi_out),
        .level    (bi_level)
    );

    assign m_axi_bready = run_q;

    stn_fifo #(
        .DATA_W(1),
        .DEPTH (WR_OUTSTANDING)
    ) u_bresp (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (m_axi_bvalid && run_q),
        .in_ready (bq_room),
        .in_data  (m_axi_bresp != 2'b00),
        .out_valid(bq_valid),
        .out_ready(bi_pop),
        .out_data (bq_err),
        .level    (bq_level)
    );

    // RESPONSE HANDLING
    // An error response holds until its bad bit is being written, so the row count
    // never runs ahead of the bad map.
    wire                bi_ctx = bi_out[INFO_W-1];
    wire                bi_buf = bi_out[INFO_W-2];
    wire [HEIGHT_W-1:0] bi_row = bi_out[2+:HEIGHT_W];
    wire                bi_row_end = bi_out[1];
    wire                bi_frame_end = bi_out[0];
    wire                err_grant;
    wire                resp_go = bq_valid && bi_valid && (!bq_err || err_grant);

    assign bi_pop = resp_go;

    reg     [  FSEQ_W-1:0] buf_seq                                        [0:NUM_CTX-1];
    reg     [HEIGHT_W-1:0] buf_rows                                       [0:NUM_CTX-1];
    reg                    frame_done_q;
    reg                    frame_ctx_q;
    reg                    err_q;
    reg                    err_ctx_q;

    // A frame's first beat claims its buffer as it enters the input FIFO.
    wire                   claim = tnr_wr_valid && tnr_wr_sof;
    wire                   claim_buf = ctx_buf[tnr_wr_ctx];
    wire    [  FSEQ_W-1:0] claim_seq = ctx_seq[tnr_wr_ctx*FSEQ_W+:FSEQ_W];

    integer                buf_index;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (buf_index = 0; buf_index < NUM_CTX; buf_index = buf_index + 1) begin
                buf_seq[buf_index]  <= {FSEQ_W{1'b0}};
                buf_rows[buf_index] <= {HEIGHT_W{1'b0}};
            end
        end else begin
            for (buf_index = 0; buf_index < NUM_CTX; buf_index = buf_index + 1) begin
                if (claim && (claim_buf == buf_index[0])) begin
                    buf_seq[buf_index]  <= claim_seq;
                    buf_rows[buf_index] <= {HEIGHT_W{1'b0}};
                end else if (resp_go && bi_row_end && (bi_buf == buf_index[0])) begin
                    buf_rows[buf_index] <= buf_rows[buf_index] + 1'b1;
                end
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_done_q <= 1'b0;
            frame_ctx_q  <= 1'b0;
            err_q        <= 1'b0;
            err_ctx_q    <= 1'b0;
        end else begin
            frame_done_q <= resp_go && bi_frame_end;
            err_q        <= resp_go && bq_err;
            if (resp_go) begin
                frame_ctx_q <= bi_ctx;
                err_ctx_q   <= bi_ctx;
            end
        end
    end

    assign wr_buf_seq    = {buf_seq[1], buf_seq[0]};
    assign wr_buf_rows   = {buf_rows[1], buf_rows[0]};
    assign wr_frame_done = frame_done_q;
    assign wr_frame_ctx  = frame_ctx_q;
    assign wr_err        = err_q;
    assign wr_err_ctx    = err_ctx_q;

    // BAD MAP
    stn_wr_badmap #(
        .MAX_HEIGHT(MAX_HEIGHT)
    ) u_badmap (
        .clk       (clk),
        .rst_n     (rst_n),
        .flag_valid(flag_valid),
        .flag_ready(flag_ready),
        .flag_buf  (flag_buf),
        .flag_row  (flag_row),
        .flag_value(flag_value),
        .err_valid (bq_valid && bi_valid && bq_err),
        .err_grant (err_grant),
        .err_buf   (bi_buf),
        .err_row   (bi_row),
        .rd_bad_req(rd_bad_req),
        .rd_bad_buf(rd_bad_buf),
        .rd_bad_row(rd_bad_row),
        .wr_bad_ack(wr_bad_ack),
        .wr_bad_bit(wr_bad_bit)
    );

endmodule
