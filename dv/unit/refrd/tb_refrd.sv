module tb_refrd #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
);

`include "stn_defs.vh"

    localparam P       = PPC;
    localparam E       = ENTRY_PIX;
    localparam NF_MAX  = 16;
    localparam HMAX    = 32;
    localparam WMAX    = 4096;
    localparam RESP_OKAY   = 2'b00;
    localparam RESP_SLVERR = 2'b10;
    localparam RESP_DECERR = 2'b11;

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic [2*CFG_W-1:0]      regs_cfg;
    logic                    regs_frame_start;
    logic                    regs_frame_ctx;
    logic                    regs_spec_stop;
    logic                    regs_flush;
    wire                     m_axi_arvalid;
    logic                    m_axi_arready;
    wire  [ADDR_WIDTH-1:0]   m_axi_araddr;
    wire  [7:0]              m_axi_arlen;
    wire  [2:0]              m_axi_arsize;
    wire  [1:0]              m_axi_arburst;
    wire  [3:0]              m_axi_arcache;
    wire  [2:0]              m_axi_arprot;
    logic                    m_axi_rvalid;
    wire                     m_axi_rready;
    logic [AXI_DW-1:0]       m_axi_rdata;
    logic [1:0]              m_axi_rresp;
    logic                    m_axi_rlast;
    wire                     rd_fill_valid;
    logic                    band_fill_ready;
    wire  [ENTRY_W-1:0]      rd_fill_data;
    wire                     rd_fill_eol;
    wire                     rd_fill_poison;
    logic [CNT_W-1:0]        band_ref_released;
    logic [2*FSEQ_W-1:0]     wr_buf_seq;
    logic [2*HEIGHT_W-1:0]   wr_buf_rows;
    wire                     rd_bad_req;
    wire                     rd_bad_buf;
    wire  [HEIGHT_W-1:0]     rd_bad_row;
    logic                    wr_bad_ack;
    logic                    wr_bad_bit;
    wire                     rd_busy;
    wire                     rd_err;

    stn_refrd #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .MAX_READS       (MAX_READS),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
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

    // RANDOM STREAMS
    localparam RS_PLAN = 0;
    localparam RS_REGS = 1;
    localparam RS_WR = 2;
    localparam RS_AXI = 3;
    localparam RS_BAND = 4;
    localparam RS_BAD = 5;
    logic [63:0] rng[6];

    `include "stn_unit_rand.svh"

    // FRAME PLAN
    int nf;
    int fr_w[NF_MAX];
    int fr_h[NF_MAX];
    int fr_s[NF_MAX];                        // row stride in beats
    longint unsigned fr_base[NF_MAX][2];
    bit fr_reconfig[NF_MAX];
    bit fr_hold_fill[NF_MAX];                // band holds the fill through this reconfiguration
    bit fr_bad[NF_MAX][HMAX];
    logic [11:0] img[NF_MAX][HMAX][WMAX];
    logic [CFG_W-1:0] fr_cfg[NF_MAX];
    int nseg;

    // RUN STATE
    longint cycle = 0;
    longint last_progress = 0;
    int watchdog = 20000;
    bit run_done = 1'b0;
    bit started[NF_MAX + 1];
    bit job_done[NF_MAX];
    bit job_dropped[NF_MAX];
    bit wr_done[NF_MAX];
    int n_started = 0;
    int flush_to_job = 0;                    // first job after a flush
    bit fill_hold = 1'b0;
    logic [AXI_DW-1:0] mem[longint unsigned];
    bit bad_tbl[2][HMAX];
    int wr_rows[2];
    int wr_seq[2];

    // AR cursor
    int ar_job = 0;
    int ar_row = 0;
    int ar_off = 0;
    int rows_started = 0;
    int outstanding = 0;
    int max_outstanding = 0;
    int n_bursts = 0;
    bit query_ok[2][HMAX];
    bit query_bit[2][HMAX];
    bit row_bad[longint];                    // bad bit answered for (job, row)
    bit beat_err[longint];                   // (job, row, beat) returned an error
    bit row_err[longint];                    // (job, row) had an error beat
    int n_err_beats = 0;
    int n_err_bursts = 0;
    int n_rd_err = 0;
    int n_spec_rows = 0;
    int n_spec_limit = 0;
    int n_ring_full = 0;
    int n_split = 0;
    int n_holds = 0;
    longint last_err_cycle = -100;
    bit burst_err;
    logic [2:0] spec_hist = '0;
    longint spec_rise = 0;
    bit ar_held = 1'b0;
    longint ar_shown = 0;
    logic [2:0] ar_shown_spec;
    logic [ADDR_WIDTH-1:0] ar_held_addr;
    logic [7:0] ar_held_len;

    // R bookkeeping, one record per accepted burst
    int rq_job[$];
    int rq_row[$];
    int rq_off[$];
    int rq_len[$];
    int r_beat = 0;
    longint slice_rows[$];                   // (job, row) of every beat held in the read data slice
    bit slice_errs[$];                       // and whether it was an error beat

    // fill cursor
    int fl_job = 0;
    int fl_row = 0;
    int fl_ent = 0;
    int n_entries = 0;
    int filled_rows = 0;
    int fill_row_job[$];                     // job of every filled row since the flush
    int row_beats_in[longint];               // read beats passed to the unpack stage for (job, row)
    bit fill_due = 1'b0;                     // a whole entry was held with the band ready
    int n_fill_due = 0;

    // handshake events for the drivers
    bit r_acc_evt = 1'b0;
    bit ack_pending = 1'b0;
    logic query_buf;
    logic [HEIGHT_W-1:0] query_row;
    bit band_flush_evt = 1'b0;
    bit flush_block = 1'b0;
    int busy_wait = 0;

    // RESULTS
    int n_pass = 0;
    int n_fail = 0;
    int n_print = 0;

    task automatic fail(string msg);
        n_fail++;
        if (n_print < 40) begin
            n_print++;
`ifdef VERILATOR
            $display("%%Error: [%0t] %s", $time, msg);
`else
            $error("%s", msg);
`endif
        end
    endtask

    task automatic finish_run();
        $display("refrd: %0d frames, %0d bursts, %0d fill entries, %0d error beats, %0d rd_err pulses, %0d reads outstanding at most",
                 nf, n_bursts, n_entries, n_err_beats, n_rd_err, max_outstanding);
        $display("refrd: %0d speculative rows, %0d at the speculation limit, %0d rows taking the last ring row, %0d bursts cut at 4 KB, %0d flushes with the fill held",
                 n_spec_rows, n_spec_limit, n_ring_full, n_split, n_holds);
        $display("refrd: %0d clocks with a whole entry held and the band ready", n_fill_due);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_refrd failed");
`endif
        $finish;
    endtask

    // free-running row counts: a minus b modulo 2^CNT_W
    function automatic int cnt_diff(int a, logic [CNT_W-1:0] b);
        logic [CNT_W-1:0] d;
        d = CNT_W'(a) - b;
        return int'(d);
    endfunction

    function automatic int entries_per_row(int w);
        return (w + E - 1) / E;
    endfunction

    function automatic int job_buf(int j);
        return j % 2;
    endfunction

    // one beat of a packed row, bits past the last pixel zero
    function automatic logic [AXI_DW-1:0] row_beat(int f, int y, int beat);
        logic [AXI_DW-1:0] d;
        int bit0;
        d = '0;
        for (int i = 0; i < AXI_DW; i++) begin
            int pos;
            int px;
            pos = beat * AXI_DW + i;
            px  = pos / PIX_W;
            if (px < fr_w[f]) d[i] = img[f][y][px][pos%PIX_W];
        end
        return d;
    endfunction

    // whole entries of the row being unpacked that have not gone into the fill register
    function automatic int entries_held();
        int j;
        int y;
        int sent;
        int beats;
        int whole;
        j    = fl_job;
        y    = fl_row;
        sent = fl_ent + ((rd_fill_valid === 1'b1) ? 1 : 0);
        if (j >= n_started) return 0;
        if (rd_fill_valid === 1'b1 && fl_ent == entries_per_row(fr_w[j]) - 1) begin
            y++;
            if (y == fr_h[j]) begin
                y = 0;
                j++;
            end
            sent = 0;
            if (j >= n_started) return 0;
        end
        beats = row_beats_in.exists(key2(j, y)) ? row_beats_in[key2(j, y)] : 0;
        whole = (beats == fr_s[j]) ? entries_per_row(fr_w[j]) : (AXI_DW * beats) / ENTRY_W;
        return whole - sent;
    endfunction

    function automatic logic [CFG_W-1:0] make_cfg(int f);
        logic [CFG_W-1:0] c;
        for (int i = 0; i < CFG_W; i++) c[i] = 1'(rnd(RS_PLAN));
        c[CFG_WIDTH_LSB+:WIDTH_W]    = WIDTH_W'(fr_w[f]);
        c[CFG_HEIGHT_LSB+:HEIGHT_W]  = HEIGHT_W'(fr_h[f]);
        c[CFG_SEQ_LSB+:FSEQ_W]       = FSEQ_W'(f);
        c[CFG_REF_PRESENT]           = !fr_reconfig[f];
        c[CFG_BASE0_LSB+:ADDR_WIDTH] = ADDR_WIDTH'(fr_base[f][0]);
        c[CFG_BASE1_LSB+:ADDR_WIDTH] = ADDR_WIDTH'(fr_base[f][1]);
        return c;
    endfunction

    task automatic plan_frames();
        int widths[9];
        int heights[6];
        int f;
        int w;
        int h;
        int s;
        int nfs;
        longint unsigned span;
        longint unsigned b0;
        longint unsigned b1;
        longint unsigned top;
        widths  = '{16, 20, 64, 100, 340, 1024, 1364, 2048, 4096};
        heights = '{8, 10, 12, 16, 24, 32};
        nseg    = pick(RS_PLAN, 3, 5);
        top     = (ADDR_WIDTH >= 40) ? 64'h100_0000_0000 : 64'h1_0000_0000;
        f       = 0;
        for (int sg = 0; sg < nseg; sg++) begin
            w = widths[pick(RS_PLAN, 0, 8)];
            while (w > MAX_WIDTH) w = widths[pick(RS_PLAN, 0, 5)];
            h    = heights[pick(RS_PLAN, 0, 5)];
            s    = (PIX_W * w + AXI_DW - 1) / AXI_DW;
            span = 64'(16 * s * h);
            // base on a random page, often just below a 4 KB boundary
            b0 = ((64'(rnd(RS_PLAN)) << 32 | 64'(rnd(RS_PLAN))) % (top - 4 * span - 64'h10000)) & ~64'hFFF;
            if (pick(RS_PLAN, 0, 1) == 1) b0 = b0 + 64'h1000 - 64'(16 * pick(RS_PLAN, 1, (s < 200) ? s : 200));
            else b0 = b0 + 64'(16 * pick(RS_PLAN, 0, 255));
            b1 = b0 + span + 64'(16 * pick(RS_PLAN, 0, 400));
            if (pick(RS_PLAN, 0, 1) == 1) begin
                longint unsigned t;
                t  = b0;
                b0 = b1;
                b1 = t;
            end
            nfs = pick(RS_PLAN, 2, 5);
            if (f + nfs > NF_MAX) nfs = NF_MAX - f;
            for (int i = 0; i < nfs; i++) begin
                fr_w[f]         = w;
                fr_h[f]         = h;
                fr_s[f]         = s;
                fr_base[f][0]   = b0;
                fr_base[f][1]   = b1;
                fr_reconfig[f]  = (i == 0);
                fr_hold_fill[f] = (i == 0) && (pick(RS_PLAN, 0, 1) == 1);
                for (int y = 0; y < h; y++) begin
                    fr_bad[f][y] = (pick(RS_PLAN, 0, 9) == 0);
                    for (int x = 0; x < w; x++) img[f][y][x] = 12'(rnd(RS_PLAN));
                end
                fr_cfg[f] = make_cfg(f);
                f++;
            end
        end
        nf = f;
    endtask

    function automatic longint key3(int j, int y, int beat);
        return (longint'(j) << 40) + (longint'(y) << 20) + longint'(beat);
    endfunction

    function automatic longint key2(int j, int y);
        return (longint'(j) << 40) + (longint'(y) << 20);
    endfunction

    // expected pixel of a fill entry, with the error beats of the row zeroed
    function automatic bit pixel_ok(int j, int y, int x, logic [11:0] seen, output logic [11:0] exp);
        int lo;
        int hi;
        bit lo_err;
        bit hi_err;
        int split;
        logic [11:0] v;
        if (x >= fr_w[j]) begin
            exp = '0;
            return seen === 12'd0;
        end
        v      = img[j][y][x];
        lo     = (PIX_W * x) / AXI_DW;
        hi     = (PIX_W * x + PIX_W - 1) / AXI_DW;
        lo_err = beat_err.exists(key3(j, y, lo));
        hi_err = beat_err.exists(key3(j, y, hi));
        exp    = v;
        if (!lo_err && !hi_err) return seen === v;
        exp = '0;
        if (lo == hi || (lo_err && hi_err)) return seen === 12'd0;
        // a pixel split across two beats may lose only its bits in the bad beat, or all of them
        split = AXI_DW - (PIX_W * x) % AXI_DW;
        if (lo_err) v = v & ~((12'd1 << split) - 12'd1);
        else v = v & ((12'd1 << split) - 12'd1);
        exp = v;
        return seen === v || seen === 12'd0;
    endfunction


    // next row to start after the AR cursor
    task automatic next_row(inout int j, inout int y);
        y++;
        if (y == fr_h[j]) begin
            y = 0;
            j++;
        end
    endtask

    // POSEDGE MONITOR
    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;
            if (regs_spec_stop && !spec_hist[0]) spec_rise = cycle;
            spec_hist = {spec_hist[1:0], regs_spec_stop};

            // rd_busy covers every presented and outstanding read
            if ((outstanding > 0 || m_axi_arvalid) && rd_busy !== 1'b1) begin
                fail($sformatf("rd_busy low with %0d reads outstanding and arvalid %b", outstanding, m_axi_arvalid));
            end

            // BAD-BIT QUERY
            if (ack_pending && !wr_bad_ack && (rd_bad_req !== 1'b1 || rd_bad_buf !== query_buf || rd_bad_row !== query_row)) begin
                fail("bad-bit query changed before its answer");
            end
            if (wr_bad_ack) begin
                ack_pending = 1'b0;
            end else if (rd_bad_req === 1'b1 && !ack_pending) begin
                int b;
                int q;
                int nj;
                int ny;
                ack_pending = 1'b1;
                query_buf = rd_bad_buf;
                query_row = rd_bad_row;
                b = int'(rd_bad_buf);
                q = int'(rd_bad_row);
                // the row belongs to the first job at or after the read cursor that reads this buffer
                nj = -1;
                ny = ar_row + ((ar_off != 0) ? 1 : 0);
                for (int j = ar_job; j < n_started && nj < 0; j++) begin
                    if (job_buf(j) == b && (j != ar_job || q >= ny)) nj = j;
                end
                if (nj < 0) begin
                    fail($sformatf("bad-bit query buffer %0d row %0d matches no row still to be read (cursor job %0d row %0d)",
                                   b, q, ar_job, ar_row));
                end else if (wr_seq[b] != nj % 16 || wr_rows[b] <= q) begin
                    fail($sformatf("bad-bit query buffer %0d row %0d before the row's writes completed", b, q));
                end else if (!started[nj+1] && spec_hist == 3'b111) begin
                    fail($sformatf("job %0d row %0d started %0d cycles after regs_spec_stop rose", nj, q, cycle - spec_rise));
                end else if (!started[nj+1] && q >= 2 * RPROXY_ROWS) begin
                    fail($sformatf("job %0d row %0d started before its frame, past the first %0d rows", nj, q,
                                   2 * RPROXY_ROWS));
                end else begin
                    n_pass++;
                end
            end

            // FILL RATE
            // With the band ready, an entry whose bits have all reached the unpack stage goes out
            // in the next clock. Beats reach it through the read data slice.
            if (fill_due && rd_fill_valid !== 1'b1) begin
                fail($sformatf("fill idle for a clock with a whole entry of job %0d row %0d held and the band ready",
                               fl_job, fl_row));
            end
            fill_due = (band_fill_ready === 1'b1) && !regs_flush && (entries_held() > 0);
            if (fill_due) n_fill_due++;

            // READ DATA SLICE
            // A beat taken at the port is offered to the unpack stage from the next clock on.
            if (dut.beat_valid !== (slice_rows.size() > 0)) begin
                fail($sformatf("read data slice shows valid %b with %0d beats taken at the port and not passed on",
                               dut.beat_valid, slice_rows.size()));
            end
            if (dut.beat_valid === 1'b1 && dut.beat_ready === 1'b1 && slice_rows.size() > 0) begin
                longint k;
                k = slice_rows.pop_front();
                if (row_beats_in.exists(k)) row_beats_in[k]++;
                else row_beats_in[k] = 1;
                if (slice_errs.pop_front()) last_err_cycle = cycle;
            end

            // R
            r_acc_evt = m_axi_rvalid && m_axi_rready;
            if (r_acc_evt) begin
                if (rq_job.size() == 0) begin
                    fail("read data without a read");
                end else begin
                    if (m_axi_rresp != RESP_OKAY) begin
                        beat_err[key3(rq_job[0], rq_row[0], rq_off[0] + r_beat)] = 1'b1;
                        row_err[key2(rq_job[0], rq_row[0])] = 1'b1;
                        n_err_beats++;
                        if (!burst_err) n_err_bursts++;
                        burst_err = 1'b1;
                    end
                    slice_rows.push_back(key2(rq_job[0], rq_row[0]));
                    slice_errs.push_back(m_axi_rresp != RESP_OKAY);
                    r_beat++;
                    if (r_beat == rq_len[0]) begin
                        void'(rq_job.pop_front());
                        void'(rq_row.pop_front());
                        void'(rq_off.pop_front());
                        void'(rq_len.pop_front());
                        r_beat = 0;
                        burst_err = 1'b0;
                        outstanding--;
                    end
                end
            end
            // AR
            if (m_axi_arvalid === 1'b1) begin
                if (!ar_held) begin
                    ar_shown      = cycle;
                    ar_shown_spec = spec_hist;
                    ar_held_addr  = m_axi_araddr;
                    ar_held_len   = m_axi_arlen;
                end else if (m_axi_araddr !== ar_held_addr || m_axi_arlen !== ar_held_len) begin
                    fail("read address changed before arready");
                end
                ar_held = !m_axi_arready;
            end else if (ar_held) begin
                fail("arvalid dropped before arready");
                ar_held = 1'b0;
            end
            if (m_axi_arvalid && m_axi_arready) begin
                bit ok;
                string why;
                longint unsigned exp_addr;
                int len;
                int j;
                int b;
                ok  = 1'b1;
                why = "";
                len = int'(m_axi_arlen) + 1;
                j   = ar_job;
                n_bursts++;
                if (m_axi_arsize !== AXI_SIZE || m_axi_arburst !== AXI_BURST_INCR || m_axi_arcache !== 4'b0011 ||
                    m_axi_arprot !== 3'b000) begin
                    ok = 1'b0;
                    why = {why, $sformatf(" attributes size %0d burst %0d cache %h prot %0d", m_axi_arsize,
                                          m_axi_arburst, m_axi_arcache, m_axi_arprot)};
                end
                if (m_axi_arlen > 8'd15) begin
                    ok = 1'b0;
                    why = {why, " longer than 16 beats"};
                end
                if ((64'(m_axi_araddr) & 64'hFFF) + 64'(16 * len) > 64'h1000) begin
                    ok = 1'b0;
                    why = {why, " crosses a 4 KB boundary"};
                end
                if (outstanding >= MAX_READS) begin
                    ok = 1'b0;
                    why = {why, $sformatf(" more than %0d reads outstanding", MAX_READS)};
                end
                if (j >= n_started) begin
                    fail($sformatf("read %h with no job", m_axi_araddr));
                end else begin
                    b = job_buf(j);
                    exp_addr = fr_base[j][b] + 64'(16 * fr_s[j] * ar_row) + 64'(16 * ar_off);
                    exp_addr = exp_addr & ((64'd1 << ADDR_WIDTH) - 1);
                    if (64'(m_axi_araddr) != exp_addr) begin
                        ok = 1'b0;
                        why = {why, $sformatf(" address, expected %h for job %0d row %0d beat %0d", exp_addr, j,
                                              ar_row, ar_off)};
                    end
                    if (ar_off + len > fr_s[j]) begin
                        ok = 1'b0;
                        why = {why, " runs past the row end"};
                    end
                    if (ar_off == 0) begin
                        if (wr_seq[b] != j % 16 || wr_rows[b] <= ar_row) begin
                            ok = 1'b0;
                            why = {why, $sformatf(" row read before its writes completed (seq %0d rows %0d)",
                                                  wr_seq[b], wr_rows[b])};
                        end
                        if (!(cnt_diff(rows_started, band_ref_released) < REF_ROWS)) begin
                            ok = 1'b0;
                            why = {why, $sformatf(" row started without a free ring row (%0d started, %0d released)",
                                                  rows_started, band_ref_released)};
                        end
                        if (!query_ok[b][ar_row]) begin
                            ok = 1'b0;
                            why = {why, " row read before its bad bit"};
                        end
                        row_bad[key2(j, ar_row)] = query_bit[b][ar_row];
                        if (!started[j+1]) begin
                            n_spec_rows++;
                            if (ar_row == 2 * RPROXY_ROWS - 1) n_spec_limit++;
                            if (ar_row >= 2 * RPROXY_ROWS) begin
                                ok = 1'b0;
                                why = {why, $sformatf(" row %0d read before its frame, past the first %0d rows", ar_row,
                                                      2 * RPROXY_ROWS)};
                            end
                        end
                        if (cnt_diff(rows_started, band_ref_released) == REF_ROWS - 1) n_ring_full++;
                        query_ok[b][ar_row] = 1'b0;
                        rows_started++;
                    end
                    rq_job.push_back(j);
                    rq_row.push_back(ar_row);
                    rq_off.push_back(ar_off);
                    rq_len.push_back(len);
                    if (len < AXI_MAX_BEATS && ar_off + len < fr_s[j]) n_split++;
                    ar_off += len;
                    if (ar_off >= fr_s[j]) begin
                        ar_off = 0;
                        next_row(ar_job, ar_row);
                    end
                end
                if (ok) n_pass++;
                else fail($sformatf("read %h len %0d:%s", m_axi_araddr, m_axi_arlen, why));
                outstanding++;
                if (outstanding > max_outstanding) max_outstanding = outstanding;
            end

            if (rd_err === 1'b1) begin
                n_rd_err++;
                if (cycle - last_err_cycle > 4) fail("rd_err without an error response");
            end

            // FILL
            if (rd_fill_valid && band_fill_ready) begin
                bit ok;
                string why;
                int j;
                int epr;
                logic [11:0] exp;
                logic [11:0] seen;
                ok  = 1'b1;
                why = "";
                j   = fl_job;
                n_entries++;
                if (j >= n_started) begin
                    fail("fill entry with no job");
                end else begin
                    epr = entries_per_row(fr_w[j]);
                    for (int i = 0; i < E; i++) begin
                        seen = rd_fill_data[i*PIX_W+:PIX_W];
                        if (!pixel_ok(j, fl_row, fl_ent * E + i, seen, exp)) begin
                            if (ok) why = {why, $sformatf(" pixel %0d seen %h expected %h", fl_ent * E + i, seen, exp)};
                            ok = 1'b0;
                        end
                    end
                    if (rd_fill_eol !== (fl_ent == epr - 1)) begin
                        ok = 1'b0;
                        why = {why, " eol"};
                    end
                    if (fl_ent == epr - 1) begin
                        bit bad;
                        bad = row_err.exists(key2(j, fl_row));
                        if (row_bad.exists(key2(j, fl_row))) bad = bad | row_bad[key2(j, fl_row)];
                        if (rd_fill_poison !== bad) begin
                            ok = 1'b0;
                            why = {why, $sformatf(" poison %b, expected %b", rd_fill_poison, bad)};
                        end
                    end
                    if (ok) n_pass++;
                    else fail($sformatf("fill job %0d row %0d entry %0d:%s", j, fl_row, fl_ent, why));
                    fl_ent++;
                    if (fl_ent == epr) begin
                        fl_ent = 0;
                        filled_rows++;
                        fill_row_job.push_back(j);
                        fl_row++;
                        if (fl_row == fr_h[j]) begin
                            fl_row = 0;
                            job_done[j] = 1'b1;
                            fl_job++;
                        end
                    end
                end
            end

            if (regs_flush) begin
                // the flush drops every job and every row counted so far
                for (int j = 0; j < flush_to_job; j++) if (!job_done[j]) job_dropped[j] = 1'b1;
                ar_job       = flush_to_job;
                ar_row       = 0;
                ar_off       = 0;
                fl_job       = flush_to_job;
                fl_row       = 0;
                fl_ent       = 0;
                rows_started = 0;
                filled_rows  = 0;
                fill_row_job.delete();
                for (int b = 0; b < 2; b++) for (int y = 0; y < HMAX; y++) query_ok[b][y] = 1'b0;
                band_flush_evt = 1'b1;
            end

            if ((m_axi_arvalid && m_axi_arready) || r_acc_evt || (rd_fill_valid && band_fill_ready) ||
                regs_frame_start || wr_bad_ack) begin
                last_progress = cycle;
            end
            if (!run_done && cycle - last_progress > longint'(watchdog)) begin
                fail($sformatf("watchdog: no progress for %0d cycles (reads job %0d row %0d, fill job %0d row %0d, %0d frames started)",
                               watchdog, ar_job, ar_row, fl_job, fl_row, n_started));
                $display("  outstanding %0d, read data queued %0d, rvalid %b rready %b, fill valid %b ready %b, released %0d of %0d, spec_stop %b, rd_busy %b",
                         outstanding, r_ready_at.size(), m_axi_rvalid, m_axi_rready, rd_fill_valid, band_fill_ready,
                         band_ref_released, filled_rows, regs_spec_stop, rd_busy);
                finish_run();
            end
        end
    end

    // AXI READ SLAVE
    longint r_ready_at[$];
    longint unsigned r_addr[$];
    int r_len[$];
    int rs_beat = 0;
    bit r_present = 1'b0;
    int ar_stall = 0;
    always @(posedge clk) begin
        if (rst_n && m_axi_arvalid && m_axi_arready) begin
            int lat;
            lat = pick(RS_AXI, 0, 99) < 80 ? pick(RS_AXI, 2, 30) : pick(RS_AXI, 30, 200);
            r_ready_at.push_back(cycle + longint'(lat));
            r_addr.push_back(64'(m_axi_araddr));
            r_len.push_back(int'(m_axi_arlen) + 1);
        end
    end
    always @(negedge clk) begin
        if (rst_n) begin
            if (ar_stall > 0) begin
                ar_stall--;
                m_axi_arready = 1'b0;
            end else if (pick(RS_AXI, 0, 199) == 0) begin
                ar_stall = pick(RS_AXI, 10, 300);
                m_axi_arready = 1'b0;
            end else begin
                m_axi_arready = pick(RS_AXI, 0, 99) < 70;
            end
            if (r_acc_evt && r_present) begin
                r_present = 1'b0;
                rs_beat++;
                if (rs_beat == r_len[0]) begin
                    rs_beat = 0;
                    void'(r_ready_at.pop_front());
                    void'(r_addr.pop_front());
                    void'(r_len.pop_front());
                end
            end
            if (!r_present) begin
                m_axi_rvalid = 1'b0;
                m_axi_rdata  = {4{rnd(RS_AXI)}};
                m_axi_rresp  = 2'(rnd(RS_AXI));
                m_axi_rlast  = 1'(rnd(RS_AXI));
                if (r_ready_at.size() > 0 && cycle >= r_ready_at[0] && pick(RS_AXI, 0, 99) < 85) begin
                    longint unsigned a;
                    a = (r_addr[0] + 64'(16 * rs_beat)) & ((64'd1 << ADDR_WIDTH) - 1);
                    m_axi_rvalid = 1'b1;
                    m_axi_rlast  = (rs_beat == r_len[0] - 1);
                    if (pick(RS_AXI, 0, 299) == 0) begin
                        m_axi_rresp = (pick(RS_AXI, 0, 3) == 0) ? RESP_DECERR : RESP_SLVERR;
                    end else begin
                        m_axi_rresp = RESP_OKAY;
                        m_axi_rdata = mem.exists(a >> 4) ? mem[a>>4] : {4{32'hDEADBEEF}};
                    end
                    r_present = 1'b1;
                end
            end
        end
    end

    // BAD-BIT ANSWERS
    int bad_wait = -1;
    always @(negedge clk) begin
        wr_bad_ack = 1'b0;
        wr_bad_bit = 1'(rnd(RS_BAD));
        if (rst_n && ack_pending) begin
            if (bad_wait < 0) bad_wait = pick(RS_BAD, 0, 4);
            if (bad_wait == 0) begin
                int b;
                int q;
                b = int'(rd_bad_buf);
                q = int'(rd_bad_row);
                wr_bad_ack = 1'b1;
                wr_bad_bit = (q < HMAX) ? bad_tbl[b][q] : 1'b0;
                if (q < HMAX) begin
                    query_ok[b][q]  = 1'b1;
                    query_bit[b][q] = wr_bad_bit;
                end
                bad_wait = -1;
            end else begin
                bad_wait--;
            end
        end
    end

    // BAND STAND-IN
    int ready_hold = 0;
    int release_stall = 0;
    int released = 0;
    bit slow_release = 1'b0;
    always @(negedge clk) begin
        if (rst_n) begin
            if (fill_hold || flush_block) begin
                band_fill_ready = 1'b0;
            end else if (ready_hold > 0) begin
                ready_hold--;
            end else if (pick(RS_BAND, 0, 299) == 0) begin
                band_fill_ready = 1'b0;
                ready_hold = pick(RS_BAND, 20, 1500);
            end else begin
                band_fill_ready = pick(RS_BAND, 0, 99) < 75;
            end

            // rows are released in order once their frame has started
            if (pick(RS_BAND, 0, 1999) == 0) slow_release = !slow_release;
            if (release_stall > 0) begin
                release_stall--;
            end else if (pick(RS_BAND, 0, 199) == 0) begin
                release_stall = pick(RS_BAND, 200, 4000);
            end else if (released < filled_rows && started[fill_row_job[released]+1] &&
                         pick(RS_BAND, 0, 999) < (slow_release ? 5 : 300)) begin
                released++;
            end
            if (band_flush_evt) begin
                band_flush_evt = 1'b0;
                released = 0;
            end
            band_ref_released = CNT_W'(released);
        end
    end

    // WRITER STAND-IN
    task automatic writer_thread();
        int b;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            while (!started[f] || (f >= 2 && !job_done[f-2] && !job_dropped[f-2])) @(negedge clk);
            repeat (pick(RS_WR, 5, 60)) @(negedge clk);
            b = f % 2;
            wr_seq[b]  = f % 16;
            wr_rows[b] = 0;
            wr_buf_seq[b*FSEQ_W+:FSEQ_W]     = FSEQ_W'(wr_seq[b]);
            wr_buf_rows[b*HEIGHT_W+:HEIGHT_W] = '0;
            for (int y = 0; y < fr_h[f]; y++) begin
                int gap;
                gap = pick(RS_WR, 0, 99);
                if (gap < 60) gap = pick(RS_WR, 0, 20);
                else if (gap < 97) gap = pick(RS_WR, 20, 200);
                else gap = pick(RS_WR, 500, 2000);
                repeat (gap) @(negedge clk);
                for (int i = 0; i < fr_s[f]; i++) begin
                    longint unsigned a;
                    a = (fr_base[f][b] + 64'(16 * fr_s[f] * y) + 64'(16 * i)) & ((64'd1 << ADDR_WIDTH) - 1);
                    mem[a>>4] = row_beat(f, y, i);
                end
                bad_tbl[b][y] = fr_bad[f][y];
                wr_rows[b] = y + 1;
                wr_buf_rows[b*HEIGHT_W+:HEIGHT_W] = HEIGHT_W'(y + 1);
                last_progress = cycle;
            end
            wr_done[f] = 1'b1;
        end
    endtask

    // a frame's context is closed once its rows are written and its own reference was used
    function automatic bit closed(int f);
        if (f < 0) return 1'b1;
        if (!wr_done[f]) return 1'b0;
        if (f == 0 || fr_reconfig[f]) return 1'b1;
        return job_done[f-1] || job_dropped[f-1];
    endfunction

    // REGISTER STAND-IN
    task automatic flush_all(int next_job, bit hold);
        regs_spec_stop = 1'b1;
        repeat (pick(RS_REGS, 1, 200)) @(negedge clk);
        while (!closed(next_job - 1) || !closed(next_job - 2)) @(negedge clk);
        fill_hold = hold;
        repeat (pick(RS_REGS, 0, 100)) @(negedge clk);
        busy_wait = 0;
        while (rd_busy !== 1'b0) begin
            @(negedge clk);
            busy_wait++;
            if (hold && busy_wait == 4000) begin
                fail("rd_busy stays high while the band holds the fill, so the flush never comes");
                fill_hold = 1'b0;
            end
        end
        if (hold && busy_wait < 4000) begin
            n_pass++;
            n_holds++;
        end
        flush_to_job = next_job;
        flush_block  = 1'b1;
        @(negedge clk);
        regs_flush = 1'b1;
        @(negedge clk);
        regs_flush = 1'b0;
        fill_hold  = 1'b0;
        @(negedge clk);
        flush_block = 1'b0;
    endtask

    task automatic regs_thread();
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            if (fr_reconfig[f] && (f > 0 || pick(RS_REGS, 0, 1) == 1)) begin
                flush_all(f, fr_hold_fill[f]);
            end else begin
                while (!closed(f - 2)) @(negedge clk);
                repeat ((pick(RS_REGS, 0, 2) == 0) ? pick(RS_REGS, 200, 3000) : pick(RS_REGS, 0, 40)) @(negedge clk);
            end
            regs_spec_stop = 1'b0;
            regs_cfg[(f%2)*CFG_W+:CFG_W] = fr_cfg[f];
            regs_frame_start = 1'b1;
            regs_frame_ctx   = f[0];
            started[f]       = 1'b1;
            n_started        = f + 1;
            @(negedge clk);
            regs_frame_start = 1'b0;
            regs_frame_ctx   = 1'(rnd(RS_REGS));
        end

        // let the last job run ahead, then stop it with a reconfiguration
        repeat (pick(RS_REGS, 100, 3000)) @(negedge clk);
        flush_all(nf, 1'b0);
        repeat (200) @(negedge clk);
        run_done = 1'b1;

        // closing state
        for (int j = 0; j + 1 < nf; j++) begin
            if (started[j+1] && !fr_reconfig[j+1] && !job_done[j]) fail($sformatf("job %0d was used by a started frame but not completed", j));
            else n_pass++;
        end
        if (rq_job.size() != 0) fail($sformatf("%0d reads still outstanding", rq_job.size()));
        if (n_fill_due == 0) fail("the fill rate was never measured");
        else n_pass++;
        if (n_err_beats > 0 && (n_rd_err < n_err_bursts || n_rd_err > n_err_beats)) begin
            fail($sformatf("%0d rd_err pulses for %0d error beats in %0d bursts", n_rd_err, n_err_beats, n_err_bursts));
        end else begin
            n_pass++;
        end
        finish_run();
    endtask

    // MAIN
    initial begin
        longint unsigned seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        for (int i = 0; i < 6; i++) rng[i] = 64'h9E3779B97F4A7C15 * (seed + 64'(i) + 1) ^ 64'hD1B54A32D192ED03;
        for (int i = 0; i <= NF_MAX; i++) started[i] = 1'b0;
        for (int i = 0; i < NF_MAX; i++) begin
            job_done[i]    = 1'b0;
            job_dropped[i] = 1'b0;
            wr_done[i]     = 1'b0;
        end
        for (int b = 0; b < 2; b++) begin
            wr_rows[b] = 0;
            wr_seq[b]  = 0;
            for (int y = 0; y < HMAX; y++) begin
                bad_tbl[b][y]   = 1'b0;
                query_ok[b][y]  = 1'b0;
                query_bit[b][y] = 1'b0;
            end
        end
        burst_err = 1'b0;
        plan_frames();
        $display("refrd: seed %0d, %0d frames in %0d segments, P %0d, MAX_READS %0d, ADDR_WIDTH %0d",
                 seed, nf, nseg, P, MAX_READS, ADDR_WIDTH);
        for (int f = 0; f < nf; f++) begin
            $display("  frame %0d: %0dx%0d stride %0d bases %h %h reconfig %0b hold %0b", f, fr_w[f], fr_h[f],
                     fr_s[f], fr_base[f][0], fr_base[f][1], fr_reconfig[f], fr_hold_fill[f]);
        end

        regs_cfg          = '0;
        regs_frame_start  = 1'b0;
        regs_frame_ctx    = 1'b0;
        regs_spec_stop    = 1'b0;
        regs_flush        = 1'b0;
        m_axi_arready     = 1'b0;
        m_axi_rvalid      = 1'b0;
        m_axi_rdata       = '0;
        m_axi_rresp       = '0;
        m_axi_rlast       = 1'b0;
        band_fill_ready   = 1'b0;
        band_ref_released = '0;
        wr_buf_seq        = '0;
        wr_buf_rows       = '0;
        wr_bad_ack        = 1'b0;
        wr_bad_bit        = 1'b0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        fork
            writer_thread();
            regs_thread();
        join_none
    end

endmodule
