// The packer is cut out in the proof script. Its outputs are free under the contract
// that the packer's own proof establishes, so bursts of any length and order reach
// the AW and W logic within a few clocks.
(* blackbox *)
module stn_wr_pack #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    in_ctx,
    in_sof,
    in_eol,
    in_eof,
    in_flag,
    ctx_stride,
    ctx_base,
    ctx_buf,
    word_valid,
    word_ready,
    word_data,
    desc_valid,
    desc_ready,
    desc_addr,
    desc_len,
    desc_ctx,
    desc_buf,
    desc_row,
    desc_row_end,
    desc_frame_end,
    flag_valid,
    flag_ready,
    flag_buf,
    flag_row,
    flag_value
);

    `include "stn_defs.vh"

    localparam BA_W = ADDR_WIDTH - 4;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    output wire in_ready;
    input wire [BEAT_W-1:0] in_data;
    input wire in_ctx;
    input wire in_sof;
    input wire in_eol;
    input wire in_eof;
    input wire in_flag;
    input wire [NUM_CTX*STRIDE_W-1:0] ctx_stride;
    input wire [NUM_CTX*BA_W-1:0] ctx_base;
    input wire [NUM_CTX-1:0] ctx_buf;
    output wire word_valid;
    input wire word_ready;
    output wire [AXI_DW-1:0] word_data;
    output wire desc_valid;
    input wire desc_ready;
    output wire [BA_W-1:0] desc_addr;
    output wire [3:0] desc_len;
    output wire desc_ctx;
    output wire desc_buf;
    output wire [HEIGHT_W-1:0] desc_row;
    output wire desc_row_end;
    output wire desc_frame_end;
    output wire flag_valid;
    input wire flag_ready;
    output wire flag_buf;
    output wire [HEIGHT_W-1:0] flag_row;
    output wire flag_value;

endmodule

(* blackbox *)
module stn_wr_badmap #(
    parameter MAX_HEIGHT = 4096
) (
    clk,
    rst_n,
    flag_valid,
    flag_ready,
    flag_buf,
    flag_row,
    flag_value,
    err_valid,
    err_grant,
    err_buf,
    err_row,
    rd_bad_req,
    rd_bad_buf,
    rd_bad_row,
    wr_bad_ack,
    wr_bad_bit
);

    `include "stn_consts.vh"

    input wire clk;
    input wire rst_n;
    input wire flag_valid;
    output wire flag_ready;
    input wire flag_buf;
    input wire [HEIGHT_W-1:0] flag_row;
    input wire flag_value;
    input wire err_valid;
    output wire err_grant;
    input wire err_buf;
    input wire [HEIGHT_W-1:0] err_row;
    input wire rd_bad_req;
    input wire rd_bad_buf;
    input wire [HEIGHT_W-1:0] rd_bad_row;
    output wire wr_bad_ack;
    output wire wr_bad_bit;

endmodule

// Pointer and level bookkeeping of one FIFO, as proved for stn_fifo on its own.
// Induction needs it for every queue whose contents the properties count.
module stn_fifo_inv #(
    parameter DEPTH   = 8,
    parameter LEVEL_W = $clog2(DEPTH + 1),
    parameter PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire [LEVEL_W-1:0] level,
    input wire [  PTR_W-1:0] wr_ptr,
    input wire [  PTR_W-1:0] rd_ptr
);

    localparam [LEVEL_W-1:0] FULL = DEPTH;
    localparam [PTR_W-1:0] LAST_SLOT = DEPTH - 1;

    wire [PTR_W:0] fill = (wr_ptr >= rd_ptr) ? ({1'b0, wr_ptr} - {1'b0, rd_ptr}) :
                                               ({1'b0, wr_ptr} + DEPTH[PTR_W:0] - {1'b0, rd_ptr});

    always @(posedge clk) begin
        if (rst_n) begin
            assert (level <= FULL);
            assert (wr_ptr <= LAST_SLOT);
            assert (rd_ptr <= LAST_SLOT);
            if (level == FULL || level == {LEVEL_W{1'b0}}) begin
                assert (wr_ptr == rd_ptr);
            end else begin
                assert (fill == level);
            end
        end
    end

endmodule

module stn_wr_props #(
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
    m_axi_awready,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bresp,
    rd_bad_req,
    rd_bad_buf,
    rd_bad_row,
    watch
);

    `include "stn_defs.vh"

    localparam BA_W = ADDR_WIDTH - 4;
    localparam INFO_W = 1 + 1 + HEIGHT_W + 1 + 1;
    localparam Q_DEPTH = 8;  // descriptors, burst lengths, response info
    localparam N_W = 10;  // counts, with room to show an error
    // Words pushed but not yet accepted on AW: the queued bursts, the open one and the
    // burst in the AW register. A larger value means AW ran ahead of the data.
    localparam UNCLAIMED_MAX = Q_DEPTH * 16 + 15 + 16;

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
    input wire m_axi_awready;
    input wire m_axi_wready;
    input wire m_axi_bvalid;
    input wire [1:0] m_axi_bresp;
    input wire rd_bad_req;
    input wire rd_bad_buf;
    input wire [HEIGHT_W-1:0] rd_bad_row;
    input wire watch;  // follow this burst

    wire [FREE_W-1:0] wr_in_free;
    wire m_axi_awvalid;
    wire [ADDR_WIDTH-1:0] m_axi_awaddr;
    wire [7:0] m_axi_awlen;
    wire [2:0] m_axi_awsize;
    wire [1:0] m_axi_awburst;
    wire [3:0] m_axi_awcache;
    wire [2:0] m_axi_awprot;
    wire m_axi_wvalid;
    wire [AXI_DW-1:0] m_axi_wdata;
    wire [AXI_BYTES-1:0] m_axi_wstrb;
    wire m_axi_wlast;
    wire m_axi_bready;

    /* verilator lint_off PINCONNECTEMPTY */
    stn_wr #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_dut (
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
        .wr_buf_seq   (),
        .wr_buf_rows  (),
        .rd_bad_req   (rd_bad_req),
        .rd_bad_buf   (rd_bad_buf),
        .rd_bad_row   (rd_bad_row),
        .wr_bad_ack   (),
        .wr_bad_bit   (),
        .wr_frame_done(),
        .wr_frame_ctx (),
        .wr_err       (),
        .wr_err_ctx   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // UNIT INTERNALS
    wire word_valid = u_dut.word_valid;
    wire desc_valid = u_dut.desc_valid;
    wire [3:0] desc_len = u_dut.desc_len;
    wire aw_load = u_dut.aw_load;
    wire aw_valid_q = u_dut.aw_valid_q;
    wire [3:0] aw_len_q = u_dut.aw_len_q;
    wire [3:0] dq_len = u_dut.dq_out[INFO_W+:4];
    wire [3:0] w_bursts = u_dut.w_bursts;
    wire [3:0] w_beat = u_dut.w_beat;
    wire w_take = u_dut.w_take;
    wire w_done = u_dut.w_done;
    wire [3:0] wlen_out = u_dut.wlen_out;
    wire wlen_valid = u_dut.wlen_valid;
    wire [3:0] wlen_level = u_dut.wlen_level;
    wire [3:0] bi_level = u_dut.bi_level;
    wire [3:0] bq_level = u_dut.bq_level;
    wire [5:0] wq_level = u_dut.wq_level;

    wire aw_take = m_axi_awvalid && m_axi_awready;
    wire b_take = m_axi_bvalid && m_axi_bready;
    wire [4:0] aw_words = {1'b0, m_axi_awlen[3:0]} + 5'd1;

    // QUEUE BOOKKEEPING
    stn_fifo_inv #(
        .DEPTH(WR_IN_DEPTH)
    ) u_in_inv (
        .clk   (clk),
        .rst_n (rst_n),
        .level (u_dut.u_in.level),
        .wr_ptr(u_dut.u_in.wr_ptr),
        .rd_ptr(u_dut.u_in.rd_ptr)
    );

    stn_fifo_inv #(
        .DEPTH(32)
    ) u_wdata_inv (
        .clk   (clk),
        .rst_n (rst_n),
        .level (u_dut.u_wdata.level),
        .wr_ptr(u_dut.u_wdata.wr_ptr),
        .rd_ptr(u_dut.u_wdata.rd_ptr)
    );

    stn_fifo_inv #(
        .DEPTH(Q_DEPTH)
    ) u_desc_inv (
        .clk   (clk),
        .rst_n (rst_n),
        .level (u_dut.u_desc.level),
        .wr_ptr(u_dut.u_desc.wr_ptr),
        .rd_ptr(u_dut.u_desc.rd_ptr)
    );

    stn_fifo_inv #(
        .DEPTH(WR_OUTSTANDING)
    ) u_wlen_inv (
        .clk   (clk),
        .rst_n (rst_n),
        .level (u_dut.u_wlen.level),
        .wr_ptr(u_dut.u_wlen.wr_ptr),
        .rd_ptr(u_dut.u_wlen.rd_ptr)
    );

    stn_fifo_inv #(
        .DEPTH(WR_OUTSTANDING)
    ) u_binfo_inv (
        .clk   (clk),
        .rst_n (rst_n),
        .level (u_dut.u_binfo.level),
        .wr_ptr(u_dut.u_binfo.wr_ptr),
        .rd_ptr(u_dut.u_binfo.rd_ptr)
    );

    stn_fifo_inv #(
        .DEPTH(WR_OUTSTANDING)
    ) u_bresp_inv (
        .clk   (clk),
        .rst_n (rst_n),
        .level (u_dut.u_bresp.level),
        .wr_ptr(u_dut.u_bresp.wr_ptr),
        .rd_ptr(u_dut.u_bresp.rd_ptr)
    );

    // RESET
    reg started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // PACKER CONTRACT
    reg [4:0] burst_words;  // words of the open burst, sent before this clock
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            burst_words <= 5'd0;
        end else if (desc_valid) begin
            burst_words <= 5'd0;
        end else if (word_valid) begin
            burst_words <= burst_words + 1'b1;
        end
    end

    always @(*) begin
        if (u_dut.in_ready) begin
            assume (u_dut.in_valid);
        end
        if (word_valid) begin
            assume (u_dut.word_ready);
        end
        if (desc_valid) begin
            assume (word_valid && u_dut.desc_ready);
            assume ({1'b0, desc_len} == burst_words);
            assume ({1'b0, u_dut.desc_addr[7:0]} + desc_len <= 9'd255);
        end
        if (word_valid && !desc_valid) begin
            assume (burst_words < 5'd15);
        end
        if (u_dut.desc_frame_end) begin
            assume (u_dut.desc_row_end);
        end
        if (u_dut.flag_valid) begin
            assume (u_dut.flag_ready);
        end
    end
    // COUNTS
    reg signed [N_W-1:0] awaiting;  // AW accepted, B not yet
    reg signed [N_W-1:0] unanswered;  // W burst complete, B not yet
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            awaiting   <= {N_W{1'b0}};
            unanswered <= {N_W{1'b0}};
        end else begin
            awaiting   <= awaiting + aw_take - b_take;
            unanswered <= unanswered + (w_take && m_axi_wlast) - b_take;
        end
    end

    // WORD POSITIONS
    // Positions count words modulo 2^N_W. Each queued descriptor keeps the position
    // just past its last word, so neighbouring entries differ by exactly one burst.
    reg [N_W-1:0] pushed;  // words into the W FIFO
    reg [N_W-1:0] loaded;  // words of bursts loaded into the AW register
    reg [N_W-1:0] claimed;  // words of bursts accepted on AW
    reg [N_W-1:0] desc_end[0:Q_DEPTH-1];
    integer slot_index;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pushed  <= {N_W{1'b0}};
            loaded  <= {N_W{1'b0}};
            claimed <= {N_W{1'b0}};
            for (slot_index = 0; slot_index < Q_DEPTH; slot_index = slot_index + 1) begin
                desc_end[slot_index] <= {N_W{1'b0}};
            end
        end else begin
            pushed  <= pushed + word_valid;
            loaded  <= loaded + (aw_load ? ({1'b0, dq_len} + 5'd1) : 5'd0);
            claimed <= claimed + (aw_take ? aw_words : 5'd0);
            if (desc_valid) begin
                desc_end[u_dut.u_desc.wr_ptr] <= pushed + 1'b1;
            end
        end
    end

    wire    [N_W-1:0] unloaded = pushed - loaded;  // words pushed, burst not yet loaded
    wire    [N_W-1:0] unclaimed = pushed - claimed;  // words pushed, burst not yet accepted on AW

    // DESCRIPTOR QUEUE
    wire    [    2:0] desc_last = u_dut.u_desc.wr_ptr - 3'd1;
    wire    [    2:0] wlen_last = u_dut.u_wlen.wr_ptr - 3'd1;
    reg     [N_W-1:0] desc_last_end;
    reg               desc_chain;  // every queued burst starts where the one before it ends
    reg               desc_pages;  // every queued burst stays within its 4 KB page
    reg     [    2:0] desc_pos;
    reg     [    2:0] desc_next;
    reg     [    3:0] entry_len;
    reg     [    3:0] next_len;
    integer           entry;
    always @(*) begin
        desc_chain    = 1'b1;
        desc_pages    = 1'b1;
        desc_last_end = {N_W{1'b0}};
        for (entry = 0; entry < Q_DEPTH; entry = entry + 1) begin
            desc_pos  = entry[2:0] - u_dut.u_desc.rd_ptr;
            desc_next = entry[2:0] + 3'd1;
            entry_len = u_dut.u_desc.mem[entry][INFO_W+:4];
            if (entry[2:0] == desc_last) begin
                desc_last_end = desc_end[entry];
            end
            next_len = u_dut.u_desc.mem[desc_next][INFO_W+:4];
            if ({1'b0, desc_pos} < u_dut.u_desc.level) begin
                if ({1'b0, u_dut.u_desc.mem[entry][INFO_W+4+:8]} + entry_len > 9'd255) begin
                    desc_pages = 1'b0;
                end
                if (desc_pos == 3'd0 && desc_end[entry] - loaded != {1'b0, entry_len} + 5'd1) begin
                    desc_chain = 1'b0;
                end
                if ({1'b0, desc_pos} + 4'd1 < u_dut.u_desc.level &&
                    desc_end[desc_next] - desc_end[entry] != {1'b0, next_len} + 5'd1) begin
                    desc_chain = 1'b0;
                end
            end
        end
    end

    wire       desc_empty = (u_dut.u_desc.level == 4'd0);

    // WATCHED BURST
    // One loaded burst, chosen freely, is followed through AW and W.
    reg        held;
    reg        gone;
    reg        in_aw;  // still in the AW register
    reg        aw_seen;
    reg  [3:0] ahead;  // bursts before it in the length queue
    reg  [2:0] slot;
    reg  [3:0] len;
    reg  [4:0] beat;

    wire       take = aw_load && watch && !held && !gone;
    wire       at_head = held && (ahead == 4'd0);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held    <= 1'b0;
            gone    <= 1'b0;
            in_aw   <= 1'b0;
            aw_seen <= 1'b0;
            ahead   <= 4'd0;
            slot    <= 3'd0;
            len     <= 4'd0;
            beat    <= 5'd0;
        end else if (take) begin
            held    <= 1'b1;
            in_aw   <= 1'b1;
            aw_seen <= 1'b0;
            ahead   <= wlen_level - w_done;
            slot    <= u_dut.u_wlen.wr_ptr;
            len     <= dq_len;
            beat    <= 5'd0;
        end else if (held) begin
            if (in_aw && aw_take) begin
                in_aw   <= 1'b0;
                aw_seen <= 1'b1;
            end
            if (!at_head && w_done) begin
                ahead <= ahead - 1'b1;
            end
            if (at_head && w_take) begin
                beat <= beat + 1'b1;
                if (m_axi_wlast) begin
                    held <= 1'b0;
                    gone <= 1'b1;
                end
            end
        end
    end

    // STABILITY
    reg                  past_aw_stall;
    reg                  past_w_stall;
    reg [ADDR_WIDTH-1:0] past_awaddr;
    reg [           7:0] past_awlen;
    reg [    AXI_DW-1:0] past_wdata;
    reg                  past_wlast;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            past_aw_stall <= 1'b0;
            past_w_stall  <= 1'b0;
            past_awaddr   <= {ADDR_WIDTH{1'b0}};
            past_awlen    <= 8'd0;
            past_wdata    <= {AXI_DW{1'b0}};
            past_wlast    <= 1'b0;
        end else begin
            past_aw_stall <= m_axi_awvalid && !m_axi_awready;
            past_w_stall  <= m_axi_wvalid && !m_axi_wready;
            past_awaddr   <= m_axi_awaddr;
            past_awlen    <= m_axi_awlen;
            past_wdata    <= m_axi_wdata;
            past_wlast    <= m_axi_wlast;
        end
    end

    // ENVIRONMENT
    // The blend's credit keeps the input FIFO from overflowing, and a B response
    // only follows a complete W burst.
    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
        if (tnr_wr_valid) begin
            assume (wr_in_free != {FREE_W{1'b0}});
        end
        if (m_axi_bvalid) begin
            assume (unanswered > 0);
        end
    end

    // ASSERTIONS
    wire [8:0] page_stop = {1'b0, m_axi_awaddr[11:4]} + m_axi_awlen;
    wire [4:0] aw_reg_words = aw_valid_q ? ({1'b0, aw_len_q} + 5'd1) : 5'd0;

    always @(posedge clk) begin
        if (rst_n) begin
            // AW only for a fully buffered burst
            assert (unclaimed <= UNCLAIMED_MAX);
            assert (unclaimed == unloaded + aw_reg_words);
            assert (desc_chain);
            if (desc_empty) begin
                assert (unloaded == burst_words);
            end else begin
                assert (pushed - desc_last_end == burst_words);
            end
            assert (desc_pages);

            // at most 8 bursts awaiting B, no response or length dropped
            assert (awaiting >= 0);
            assert (awaiting <= Q_DEPTH);
            assert (awaiting == bi_level - aw_valid_q - bq_level);
            assert (unanswered >= 0);
            assert (unanswered == bi_level - wlen_level - bq_level);
            if (m_axi_bvalid && m_axi_bready) begin
                assert (u_dut.bq_room);
            end
            if (aw_load) begin
                assert (u_dut.wlen_room);
            end
            if (tnr_wr_valid) begin
                assert (u_dut.in_room);
            end

            // W credit and length queue
            assert (wlen_level >= aw_valid_q);
            assert (w_bursts == wlen_level - aw_valid_q);
            if (aw_valid_q) begin
                assert (u_dut.u_wlen.mem[wlen_last] == aw_len_q);
            end
            if (wlen_valid) begin
                assert (w_beat <= wlen_out);
            end else begin
                assert (w_beat == 4'd0);
            end

            // watched burst: W after its AW, wlast exactly on its last beat
            if (held) begin
                assert (ahead < wlen_level);
                assert (slot - u_dut.u_wlen.rd_ptr == ahead[2:0]);
                assert (u_dut.u_wlen.mem[slot] == len);
                assert (beat <= {1'b0, len});
                assert (in_aw != aw_seen);
                if (in_aw) begin
                    assert (aw_valid_q && (slot == wlen_last));
                end
                if (ahead == 4'd0) begin
                    assert (beat == {1'b0, w_beat});
                end else begin
                    assert (beat == 5'd0);
                end
            end
            if (at_head && w_take) begin
                assert (aw_seen);
                assert (m_axi_wlast == (beat == {1'b0, len}));
            end

            // AW and W channel rules
            if (m_axi_awvalid) begin
                assert (m_axi_awlen <= 8'd15);
                assert (m_axi_awaddr[3:0] == 4'h0);
                assert (page_stop <= 9'd255);
                assert (m_axi_awsize == 3'd4);
                assert (m_axi_awburst == 2'b01);
                assert (m_axi_awcache == 4'b0011);
                assert (m_axi_awprot == 3'b000);
            end
            if (m_axi_wvalid) begin
                assert (m_axi_wstrb == 16'hffff);
            end
            if (past_aw_stall) begin
                assert (m_axi_awvalid);
                assert (m_axi_awaddr == past_awaddr);
                assert (m_axi_awlen == past_awlen);
            end
            if (past_w_stall) begin
                assert (m_axi_wvalid);
                assert (m_axi_wdata == past_wdata);
                assert (m_axi_wlast == past_wlast);
            end

            // reachability
            cover (awaiting == Q_DEPTH);
            cover (at_head && w_take && m_axi_wlast && (len == 4'd3) && (ahead == 4'd0));
        end
    end

endmodule
