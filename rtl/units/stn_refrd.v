// Reference fetch: reads each frame's buffer back, row by row, into the reference ring.
module stn_refrd #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    regs_frame_start,
    regs_frame_ctx,
    regs_spec_stop,
    regs_flush,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    rd_fill_valid,
    band_fill_ready,
    rd_fill_data,
    rd_fill_eol,
    rd_fill_poison,
    band_ref_released,
    wr_buf_seq,
    wr_buf_rows,
    rd_bad_req,
    rd_bad_buf,
    rd_bad_row,
    wr_bad_ack,
    wr_bad_bit,
    rd_busy,
    rd_err
);

    `include "stn_defs.vh"

    localparam BA_W = ADDR_WIDTH - 4;  // 16-byte beat address
    localparam NE_W = (RING_AW > 0) ? RING_AW : 1;  // last entry index of a row
    localparam LASTG_W = (PPC > 1) ? $clog2(PPC) : 1;  // last 4-pixel group of the last entry
    localparam ENTRY_SH = $clog2(ENTRY_PIX);
    localparam JOB_DEPTH = 4;  // three at most, rounded up to a power of two
    localparam JOB_LW = $clog2(JOB_DEPTH + 1);
    localparam JOB_W = 1 + FSEQ_W + HEIGHT_W + STRIDE_W + NE_W + LASTG_W + BA_W;
    localparam CMD_DEPTH = 2;
    localparam CMD_W = BA_W + STRIDE_W;
    localparam INFO_DEPTH = MAX_READS;  // more rows could not have a burst open
    localparam INFO_W = 1 + STRIDE_W + NE_W + LASTG_W;
    localparam INFO_LW = $clog2(INFO_DEPTH + 1);
    localparam SPEC_ROWS = 2 * RPROXY_ROWS;
    localparam SLICE_DEPTH = 2;  // full rate with a registered rready
    localparam SLICE_W = AXI_DW + 3;  // rlast, rresp, rdata
    localparam ROW_IDLE = 1'b0;
    localparam ROW_QUERY = 1'b1;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    input wire regs_frame_start;
    input wire regs_frame_ctx;
    input wire regs_spec_stop;
    input wire regs_flush;
    output wire m_axi_arvalid;
    input wire m_axi_arready;
    output wire [ADDR_WIDTH-1:0] m_axi_araddr;
    output wire [7:0] m_axi_arlen;
    output wire [2:0] m_axi_arsize;
    output wire [1:0] m_axi_arburst;
    output wire [3:0] m_axi_arcache;
    output wire [2:0] m_axi_arprot;
    input wire m_axi_rvalid;
    output wire m_axi_rready;
    input wire [AXI_DW-1:0] m_axi_rdata;
    input wire [1:0] m_axi_rresp;
    input wire m_axi_rlast;
    output wire rd_fill_valid;
    input wire band_fill_ready;
    output wire [ENTRY_W-1:0] rd_fill_data;
    output wire rd_fill_eol;
    output wire rd_fill_poison;
    input wire [CNT_W-1:0] band_ref_released;
    input wire [2*FSEQ_W-1:0] wr_buf_seq;
    input wire [2*HEIGHT_W-1:0] wr_buf_rows;
    output wire rd_bad_req;
    output wire rd_bad_buf;
    output wire [HEIGHT_W-1:0] rd_bad_row;
    input wire wr_bad_ack;
    input wire wr_bad_bit;
    output wire rd_busy;
    output wire rd_err;

    // JOB CAPTURE
    // The context is read one clock after the frame start, so either timing of the
    // context load around regs_frame_start is covered. It stays put for the whole frame.
    reg                 start_s1;
    reg                 start_ctx_s1;
    reg                 job_s2;
    reg  [ WIDTH_W-1:0] job_width_s2;
    reg  [HEIGHT_W-1:0] job_height_s2;
    reg  [  FSEQ_W-1:0] job_seq_s2;
    reg  [    BA_W-1:0] job_base_s2;
    reg                 epoch;

    // Only the geometry, sequence and base fields of a context are needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [   CFG_W-1:0] start_cfg = start_ctx_s1 ? regs_cfg[CFG_W+:CFG_W] : regs_cfg[0+:CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [  FSEQ_W-1:0] start_seq = start_cfg[CFG_SEQ_LSB+:FSEQ_W];
    wire [    BA_W-1:0] start_base0 = start_cfg[CFG_BASE0_LSB+4+:BA_W];
    wire [    BA_W-1:0] start_base1 = start_cfg[CFG_BASE1_LSB+4+:BA_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            start_s1      <= 1'b0;
            start_ctx_s1  <= 1'b0;
            job_s2        <= 1'b0;
            job_width_s2  <= {WIDTH_W{1'b0}};
            job_height_s2 <= {HEIGHT_W{1'b0}};
            job_seq_s2    <= {FSEQ_W{1'b0}};
            job_base_s2   <= {BA_W{1'b0}};
        end else begin
            start_s1     <= regs_frame_start;
            start_ctx_s1 <= regs_frame_start ? regs_frame_ctx : start_ctx_s1;
            job_s2       <= start_s1;
            if (start_s1) begin
                job_width_s2  <= start_cfg[CFG_WIDTH_LSB+:WIDTH_W];
                job_height_s2 <= start_cfg[CFG_HEIGHT_LSB+:HEIGHT_W];
                job_seq_s2    <= start_seq;
                job_base_s2   <= start_seq[0] ? start_base1 : start_base0;
            end
        end
    end

    // Row stride ceil(12W / 128) beats, last entry index and its last pixel group.
    // The low bits of the rounded sum and of W - 1 are remainders and are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [WIDTH_W+4:0] job_bits_s2 = {2'b00, job_width_s2, 3'b000} + {3'b000, job_width_s2, 2'b00};
    wire [WIDTH_W+4:0] job_round_s2 = job_bits_s2 + {{(WIDTH_W - 2) {1'b0}}, 7'd127};
    wire [WIDTH_W-1:0] job_wlast_s2 = job_width_s2 - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [STRIDE_W-1:0] job_stride_s2 = job_round_s2[7+:STRIDE_W];
    wire [NE_W-1:0] job_ne_last_s2 = job_wlast_s2[ENTRY_SH+:NE_W];
    wire [LASTG_W-1:0] job_lastg_s2 = (PPC > 1) ? job_wlast_s2[2+:LASTG_W] : {LASTG_W{1'b0}};
    wire [HEIGHT_W-1:0] job_hlast_s2 = job_height_s2 - 1'b1;

    wire [JOB_W-1:0] job_in = {
        epoch, job_seq_s2, job_hlast_s2, job_stride_s2, job_ne_last_s2, job_lastg_s2, job_base_s2
    };

    // JOB QUEUE
    wire job_valid;
    wire job_pop;
    wire [JOB_W-1:0] job_out;
    wire [JOB_LW-1:0] job_level;
    // At most three frames have a job at once, so the queue never refuses one.
    /* verilator lint_off UNUSEDSIGNAL */
    wire job_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(JOB_W),
        .DEPTH (JOB_DEPTH)
    ) u_jobs (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (job_s2),
        .in_ready (job_in_ready),
        .in_data  (job_in),
        .out_valid(job_valid),
        .out_ready(job_pop),
        .out_data (job_out),
        .level    (job_level)
    );

    wire [    BA_W-1:0] head_base;
    wire [ LASTG_W-1:0] head_lastg;
    wire [    NE_W-1:0] head_ne_last;
    wire [STRIDE_W-1:0] head_stride;
    wire [HEIGHT_W-1:0] head_hlast;
    wire [  FSEQ_W-1:0] head_seq;
    wire                head_epoch;

    assign {head_epoch, head_seq, head_hlast, head_stride, head_ne_last, head_lastg, head_base} = job_out;

    // ROW START
    reg row_state;
    reg head_loaded;
    reg [HEIGHT_W-1:0] row_index;
    reg [BA_W-1:0] row_addr;
    reg [CNT_W-1:0] rows_started;
    reg bad_req_q;
    reg bad_buf_q;
    reg [HEIGHT_W-1:0] bad_row_q;

    wire cmd_in_ready;
    wire info_in_ready;
    wire [INFO_LW-1:0] info_level;

    wire head_stale = job_valid && (head_epoch != epoch);
    wire head_live = job_valid && !head_stale;
    wire head_buf = head_seq[0];
    wire [FSEQ_W-1:0] buf_seq = head_buf ? wr_buf_seq[FSEQ_W+:FSEQ_W] : wr_buf_seq[0+:FSEQ_W];
    wire [HEIGHT_W-1:0] buf_rows = head_buf ? wr_buf_rows[HEIGHT_W+:HEIGHT_W] : wr_buf_rows[0+:HEIGHT_W];
    wire [CNT_W-1:0] ring_used = rows_started - band_ref_released;
    wire ring_free = (ring_used < REF_ROWS[CNT_W-1:0]);
    wire row_written = (buf_seq == head_seq) && (buf_rows > row_index);

    // A later job means the target frame of the head job has started. Until then the
    // job fetches at most 2 x RPROXY_ROWS rows, which the band takes without a search
    // running, so rd_busy can fall while no frame is open.
    wire target_started = (job_level > {{(JOB_LW - 1) {1'b0}}, 1'b1});
    wire spec_room = (row_index < SPEC_ROWS[HEIGHT_W-1:0]);
    wire spec_ok = target_started || (!regs_spec_stop && spec_room);

    wire row_go = (row_state == ROW_IDLE) && head_live && head_loaded && row_written && ring_free &&
                  spec_ok && cmd_in_ready && info_in_ready;
    wire row_ack = (row_state == ROW_QUERY) && wr_bad_ack;
    wire row_last = (row_index == head_hlast);

    assign job_pop = head_stale || (row_ack && row_last);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_state    <= ROW_IDLE;
            head_loaded  <= 1'b0;
            row_index    <= {HEIGHT_W{1'b0}};
            row_addr     <= {BA_W{1'b0}};
            rows_started <= {CNT_W{1'b0}};
            epoch        <= 1'b0;
            bad_req_q    <= 1'b0;
            bad_buf_q    <= 1'b0;
            bad_row_q    <= {HEIGHT_W{1'b0}};
        end else if (regs_flush) begin
            row_state    <= ROW_IDLE;
            head_loaded  <= 1'b0;
            rows_started <= {CNT_W{1'b0}};
            epoch        <= ~epoch;
            bad_req_q    <= 1'b0;
        end else begin
            if (head_live && !head_loaded) begin
                head_loaded <= 1'b1;
                row_index   <= {HEIGHT_W{1'b0}};
                row_addr    <= head_base;
            end

            if (row_go) begin
                row_state    <= ROW_QUERY;
                rows_started <= rows_started + 1'b1;
                bad_req_q    <= 1'b1;
                bad_buf_q    <= head_buf;
                bad_row_q    <= row_index;
            end

            if (row_ack) begin
                row_state <= ROW_IDLE;
                bad_req_q <= 1'b0;
                row_index <= row_index + 1'b1;
                row_addr  <= row_addr + {{(BA_W - STRIDE_W) {1'b0}}, head_stride};
                if (row_last) begin
                    head_loaded <= 1'b0;
                end
            end
        end
    end

    assign rd_bad_req = bad_req_q;
    assign rd_bad_buf = bad_buf_q;
    assign rd_bad_row = bad_row_q;

    // ROW QUEUES
    wire              cmd_valid;
    wire              cmd_ready;
    wire [ CMD_W-1:0] cmd_out;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [       1:0] cmd_level;  // rd_busy follows the row queue instead
    /* verilator lint_on UNUSEDSIGNAL */
    wire              info_valid;
    wire              info_ready;
    wire [INFO_W-1:0] info_out;

    stn_fifo #(
        .DATA_W(CMD_W),
        .DEPTH (CMD_DEPTH)
    ) u_cmds (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (row_ack),
        .in_ready (cmd_in_ready),
        .in_data  ({row_addr, head_stride}),
        .out_valid(cmd_valid),
        .out_ready(cmd_ready),
        .out_data (cmd_out),
        .level    (cmd_level)
    );

    stn_fifo #(
        .DATA_W(INFO_W),
        .DEPTH (INFO_DEPTH)
    ) u_rows (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (row_ack),
        .in_ready (info_in_ready),
        .in_data  ({wr_bad_bit, head_stride, head_ne_last, head_lastg}),
        .out_valid(info_valid),
        .out_ready(info_ready),
        .out_data (info_out),
        .level    (info_level)
    );

    // READ DATA SLICE
    // Every R input stops in the slice, so no port bit fans out into the unpack logic.
    // The empty slice shows ready, so rready is held low through reset.
    wire beat_valid;
    wire beat_ready;
    wire [SLICE_W-1:0] beat_word;
    wire slice_in_ready;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [1:0] slice_level;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(SLICE_W),
        .DEPTH (SLICE_DEPTH)
    ) u_rslice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (m_axi_rvalid && rst_n),
        .in_ready (slice_in_ready),
        .in_data  ({m_axi_rlast, m_axi_rresp, m_axi_rdata}),
        .out_valid(beat_valid),
        .out_ready(beat_ready),
        .out_data (beat_word),
        .level    (slice_level)
    );

    assign m_axi_rready = rst_n && slice_in_ready;

    wire beat_last = beat_word[AXI_DW+2];
    wire [1:0] beat_resp = beat_word[AXI_DW+:2];
    wire [AXI_DW-1:0] beat_data = beat_word[0+:AXI_DW];

    // BURSTS
    // A burst's credit returns when its last beat leaves the slice, which is never
    // earlier than at the port, so the port sees at most MAX_READS bursts open.
    wire read_done = beat_valid && beat_ready && beat_last;

    stn_refrd_ar #(
        .MAX_READS (MAX_READS),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_ar (
        .clk          (clk),
        .rst_n        (rst_n),
        .cmd_valid    (cmd_valid),
        .cmd_ready    (cmd_ready),
        .cmd_addr     (cmd_out[STRIDE_W+:BA_W]),
        .cmd_beats    (cmd_out[0+:STRIDE_W]),
        .read_done    (read_done),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot)
    );

    // UNPACK
    stn_refrd_unpack #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) u_unpack (
        .clk            (clk),
        .rst_n          (rst_n),
        .info_valid     (info_valid),
        .info_ready     (info_ready),
        .info_bad       (info_out[INFO_W-1]),
        .info_beats     (info_out[NE_W+LASTG_W+:STRIDE_W]),
        .info_ne_last   (info_out[LASTG_W+:NE_W]),
        .info_lastg     (info_out[0+:LASTG_W]),
        .m_axi_rvalid   (beat_valid),
        .m_axi_rready   (beat_ready),
        .m_axi_rdata    (beat_data),
        .m_axi_rresp    (beat_resp),
        .rd_fill_valid  (rd_fill_valid),
        .band_fill_ready(band_fill_ready),
        .rd_fill_data   (rd_fill_data),
        .rd_fill_eol    (rd_fill_eol),
        .rd_fill_poison (rd_fill_poison),
        .rd_err         (rd_err)
    );

    // STATUS
    assign rd_busy = (row_state == ROW_QUERY) || (info_level != {INFO_LW{1'b0}}) || rd_fill_valid;

endmodule
