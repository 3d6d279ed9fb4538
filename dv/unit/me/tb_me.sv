module tb_me #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
);

`include "stn_defs.vh"

    localparam P     = PPC;
    localparam E     = ENTRY_PIX;
    localparam R     = SEARCH_RANGE;
    localparam GMAX  = 40;                   // frames in the vector file
    localparam NMAX  = 3 * GMAX;             // frames driven
    localparam HMAX  = 40;
    localparam WMAX  = 64;
    localparam KMAX  = 5;
    localparam JMAX  = 8;
    localparam ROW_W = WMAX * PIX_W;

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic [2*CFG_W-1:0]     regs_cfg;
    logic                   regs_flush;
    logic                   band_cp_valid;
    logic [2*ENTRY_W-1:0]   band_cp_data;
    logic                   band_cp_eol;
    logic                   band_cp_sof;
    logic                   band_cp_ctx;
    wire  [CNT_W-1:0]       me_cp_done;
    logic                   band_rp_valid;
    logic [2*ENTRY_W-1:0]   band_rp_data;
    logic                   band_rp_eol;
    logic                   band_rp_poison;
    wire                    me_rp_busy;
    wire  [CNT_W-1:0]       me_rp_done;
    logic [BLOCK_AW:0]      band_vec_raddr;
    wire  [VEC_ENTRY_W-1:0] me_vec_rdata;
    wire  [CNT_W-1:0]       me_vec_rows;
    logic [CNT_W-1:0]       band_vec_done;
    wire                    me_sad_valid;
    wire                    me_sad_ctx;
    wire  [SAD_W-1:0]       me_sad_value;
    wire                    me_poison;
    wire                    me_poison_ctx;

    stn_me #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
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

    // RANDOM STREAMS
    localparam RS_CP = 0;
    localparam RS_RP = 1;
    localparam RS_VEC = 2;
    localparam RS_REGS = 3;
    logic [63:0] rng[4];

    `include "stn_unit_rand.svh"

    // VECTOR FILE
    int ng = 0;
    logic [CFG_W-1:0] g_cfg[GMAX];
    int g_w[GMAX];
    int g_h[GMAX];
    logic [ROW_W-1:0] g_cur[GMAX][HMAX];
    logic [ROW_W-1:0] g_ref[GMAX][HMAX];
    bit g_bad[GMAX][HMAX];
    int g_dy[GMAX][KMAX][JMAX];
    int g_dx[GMAX][KMAX][JMAX];
    bit g_poison[GMAX][KMAX];
    bit g_has_sad[GMAX][KMAX][JMAX];
    int g_sad[GMAX][KMAX][JMAX];

    // DRIVEN FRAMES: per vector-file frame a spatial-only frame, then the frame twice with its reference
    int nf = 0;
    int fr_g[NMAX];
    bit fr_present[NMAX];
    bit fr_flush[NMAX];
    int fr_blk_base[NMAX];
    int fr_cp_base[NMAX];
    int fr_nsad[NMAX];
    int fr_npois[NMAX];
    logic [CFG_W-1:0] fr_cfg[NMAX];

    // RUN STATE
    longint cycle = 0;
    longint last_progress = 0;
    int watchdog = 20000;
    bit run_done = 1'b0;
    bit ctx_loaded[NMAX];
    bit vec_done_fr[NMAX];
    int sad_seen[NMAX];
    int pois_seen[NMAX];
    bit closed_fr[NMAX];
    int cp_rows_sent = 0;                    // global
    int cp_rows_fr[NMAX];                    // proxy rows sent per frame
    int rp_rows_sent = 0;                    // since the flush
    longint flush_cycle = -100;
    int seg_of_flush = 0;
    int n_vec_reads = 0;
    int n_sads = 0;
    int n_pois = 0;
    int n_slot_waits = 0;

    // expected SADs in order
    int sad_fr_q[$];
    int sad_val_q[$];

    // vector read pipeline
    bit rd_tag_valid = 1'b0;
    int rd_tag_f = 0;
    int rd_tag_k = 0;
    int rd_tag_j = 0;
    bit rd_prev_valid = 1'b0;
    int rd_prev_f = 0;
    int rd_prev_k = 0;
    int rd_prev_j = 0;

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
        $display("me: %0d frames, %0d vector reads, %0d SADs, %0d poison pulses, %0d waits for a vector slot",
                 nf, n_vec_reads, n_sads, n_pois, n_slot_waits);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_me failed");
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

    task automatic load_vectors(string path);
        int fd;
        int code;
        int a;
        int b;
        int c;
        int d;
        int e;
        string line;
        logic [CFG_W-1:0] cfg;
        logic [ROW_W-1:0] row;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail($sformatf("cannot open the vector file %s", path));
            finish_run();
        end
        while (!$feof(fd)) begin
            code = $fgets(line, fd);
            if (code <= 0 || line.len() < 2) continue;
            if (line.substr(0, 1) == "C ") begin
                if (ng == GMAX) break;
                code = $sscanf(line, "C %h", cfg);
                g_cfg[ng] = cfg;
                for (int y = 0; y < HMAX; y++) g_bad[ng][y] = 1'b0;
                for (int k = 0; k < KMAX; k++) for (int j = 0; j < JMAX; j++) g_has_sad[ng][k][j] = 1'b0;
                ng++;
            end else if (line.substr(0, 1) == "F ") begin
                code = $sscanf(line, "F %d %d", a, b);
                g_w[ng-1] = a;
                g_h[ng-1] = b;
            end else if (line.substr(0, 3) == "CUR ") begin
                row  = '0;
                code = $sscanf(line, "CUR %d %h", a, row);
                g_cur[ng-1][a] = row;
            end else if (line.substr(0, 3) == "REF ") begin
                row  = '0;
                code = $sscanf(line, "REF %d %h", a, row);
                g_ref[ng-1][a] = row;
            end else if (line.substr(0, 6) == "POISON ") begin
                code = $sscanf(line, "POISON %d", a);
                g_bad[ng-1][a] = 1'b1;
            end else if (line.substr(0, 3) == "VEC ") begin
                code = $sscanf(line, "VEC %d %d %d %d %d", a, b, c, d, e);
                g_dy[ng-1][a][b]  = c;
                g_dx[ng-1][a][b]  = d;
                g_poison[ng-1][a] = e[0];
            end else if (line.substr(0, 3) == "SAD ") begin
                code = $sscanf(line, "SAD %d %d %d", a, b, c);
                g_has_sad[ng-1][a][b] = 1'b1;
                g_sad[ng-1][a][b]     = c;
            end
        end
        $fclose(fd);
    endtask

    task automatic plan_frames();
        int cp_acc;
        int blk_acc;
        int gi;
        logic [CFG_W-1:0] c;
        cp_acc  = 0;
        blk_acc = 0;
        nf      = 0;
        for (int g = 0; g < ng; g++) begin
            for (int i = 0; i < 3; i++) begin
                c = g_cfg[g];
                c[CFG_SEQ_LSB+:FSEQ_W] = FSEQ_W'(nf);
                if (i == 0) begin
                    c[CFG_REF_PRESENT] = 1'b0;
                    c[CFG_REF_VALID]   = 1'b0;
                end
                fr_g[nf]        = g;
                fr_present[nf]  = (i > 0);
                fr_flush[nf]    = (i == 0) && (g > 0 || pick(RS_REGS, 0, 1) == 1);
                fr_cfg[nf]      = c;
                fr_cp_base[nf]  = cp_acc;
                fr_blk_base[nf] = blk_acc;
                fr_nsad[nf]     = 0;
                fr_npois[nf]    = 0;
                cp_acc += g_h[g] / 2;
                blk_acc += (g_h[g] + 7) / 8;
                if (i > 0) begin
                    for (int k = 0; k < (g_h[g] + 7) / 8; k++) begin
                        if (g_poison[g][k]) fr_npois[nf]++;
                        for (int j = 0; j < (g_w[g] + 7) / 8; j++) begin
                            if (g_has_sad[g][k][j]) begin
                                sad_fr_q.push_back(nf);
                                sad_val_q.push_back(g_sad[g][k][j]);
                                fr_nsad[nf]++;
                            end
                        end
                    end
                end
                nf++;
            end
        end
    endtask

    function automatic logic [11:0] pix(logic [ROW_W-1:0] row, int x);
        return row[x*PIX_W+:PIX_W];
    endfunction

    function automatic logic [2*ENTRY_W-1:0] pair(int g, bit reference, int p, int k);
        logic [2*ENTRY_W-1:0] d;
        logic [ROW_W-1:0] even;
        logic [ROW_W-1:0] odd;
        even = reference ? g_ref[g][2*p] : g_cur[g][2*p];
        odd  = reference ? g_ref[g][2*p+1] : g_cur[g][2*p+1];
        for (int i = 0; i < E; i++) begin
            int x;
            x = k * E + i;
            d[i*PIX_W+:PIX_W]         = (x < g_w[g]) ? pix(even, x) : 12'd0;
            d[ENTRY_W+i*PIX_W+:PIX_W] = (x < g_w[g]) ? pix(odd, x) : 12'd0;
        end
        return d;
    endfunction

    // POSEDGE MONITOR
    logic rp_valid_q;  // a reference pair was presented in the cycle before

    always @(posedge clk) begin
        if (!rst_n) rp_valid_q <= 1'b0;
        else rp_valid_q <= band_rp_valid;
    end

    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;

            // a pair is in the builder's write stage for the clock after it is presented
            if (me_rp_busy !== rp_valid_q) fail($sformatf("me_rp_busy %b, a pair presented a clock before %b",
                                                          me_rp_busy, rp_valid_q));

            // vector read, data one cycle after the address
            if (rd_prev_valid) begin
                int g;
                logic [VEC_ENTRY_W-1:0] exp;
                g = fr_g[rd_prev_f];
                if (fr_present[rd_prev_f]) begin
                    exp = {g_poison[g][rd_prev_k], 4'(g_dy[g][rd_prev_k][rd_prev_j]), 4'(g_dx[g][rd_prev_k][rd_prev_j])};
                end else begin
                    exp = '0;
                end
                n_vec_reads++;
                if (me_vec_rdata === exp) n_pass++;
                else fail($sformatf("frame %0d (file frame %0d%s) block %0d,%0d: vector %h, expected %h", rd_prev_f, g,
                                    fr_present[rd_prev_f] ? "" : ", no reference", rd_prev_k, rd_prev_j,
                                    me_vec_rdata, exp));
            end
            rd_prev_valid = rd_tag_valid;
            rd_prev_f     = rd_tag_f;
            rd_prev_k     = rd_tag_k;
            rd_prev_j     = rd_tag_j;

            // counted SADs in block order
            if (me_sad_valid === 1'b1) begin
                n_sads++;
                last_progress = cycle;
                if (sad_fr_q.size() == 0) begin
                    fail($sformatf("SAD %0d counted beyond the expected ones", me_sad_value));
                end else begin
                    int f;
                    f = sad_fr_q.pop_front();
                    if (me_sad_value === SAD_W'(sad_val_q[0]) && me_sad_ctx === f[0]) n_pass++;
                    else fail($sformatf("frame %0d SAD %0d ctx %b, expected %0d ctx %b", f, me_sad_value, me_sad_ctx,
                                        sad_val_q[0], f[0]));
                    void'(sad_val_q.pop_front());
                    sad_seen[f]++;
                end
            end

            // poison pulses go to the oldest open frame of their context
            if (me_poison === 1'b1) begin
                int f;
                n_pois++;
                f = -1;
                for (int i = 0; i < nf && f < 0; i++) if (!closed_fr[i] && i % 2 == int'(me_poison_ctx)) f = i;
                if (f < 0) fail("me_poison with no open frame of its context");
                else pois_seen[f]++;
            end

            // counts
            if (cnt_diff(cp_rows_sent, me_cp_done) > 127) fail("me_cp_done ahead of the proxy rows sent");
            if (cycle > flush_cycle + 2 && cnt_diff(rp_rows_sent, me_rp_done) > 127) begin
                fail($sformatf("me_rp_done %0d ahead of the %0d reference proxy rows sent since the flush", me_rp_done,
                               rp_rows_sent));
            end
            if (cycle == flush_cycle + 2 && me_rp_done !== '0) fail("me_rp_done not cleared by regs_flush");
            if (cnt_diff(int'(me_vec_rows), band_vec_done) > 2) begin
                fail($sformatf("me_vec_rows %0d more than two block rows ahead of band_vec_done %0d", me_vec_rows,
                               band_vec_done));
            end
            if (regs_flush) flush_cycle = cycle;

            if (band_cp_valid || band_rp_valid || rd_prev_valid) last_progress = cycle;
            if (!run_done && cycle - last_progress > longint'(watchdog)) begin
                fail($sformatf("watchdog: no progress for %0d cycles (cp rows %0d, me_cp_done %0d, me_rp_done %0d, me_vec_rows %0d)",
                               watchdog, cp_rows_sent, me_cp_done, me_rp_done, me_vec_rows));
                finish_run();
            end
        end
    end

    // CURRENT PAIRS
    task automatic cp_thread();
        int g;
        int epr;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            g   = fr_g[f];
            epr = entries_per_row(g_w[g]);
            while (!ctx_loaded[f]) @(negedge clk);
            for (int p = 0; p < g_h[g] / 2; p++) begin
                while (!(cnt_diff(cp_rows_sent, me_cp_done) < CPROXY_ROWS)) @(negedge clk);
                cp_rows_sent++;
                for (int k = 0; k < epr; k++) begin
                    band_cp_valid = 1'b1;
                    band_cp_data  = pair(g, 1'b0, p, k);
                    band_cp_eol   = (k == epr - 1);
                    band_cp_sof   = (p == 0 && k == 0);
                    band_cp_ctx   = f[0];
                    @(negedge clk);
                    band_cp_valid = 1'b0;
                    band_cp_data  = (2 * ENTRY_W)'({12{rnd(RS_CP)}});
                    band_cp_eol   = 1'(rnd(RS_CP));
                    band_cp_sof   = 1'(rnd(RS_CP));
                    band_cp_ctx   = 1'(rnd(RS_CP));
                    // an entry takes four input beats
                    repeat ((pick(RS_CP, 0, 3) == 0) ? pick(RS_CP, 4, 12) : 3) @(negedge clk);
                end
                cp_rows_fr[f] = p + 1;
                // the even row arrives between two pair rows
                repeat (pick(RS_CP, 0, g_w[g] / P)) @(negedge clk);
            end
        end
    endtask

    // REFERENCE PAIRS
    task automatic rp_thread();
        int g;
        int epr;
        int hp;
        int need;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            if (!fr_present[f]) continue;
            g   = fr_g[f];
            epr = entries_per_row(g_w[g]);
            hp  = g_h[g] / 2;
            // a reference row exists once the previous frame has output it
            while (!ctx_loaded[f-1]) @(negedge clk);
            for (int p = 0; p < hp; p++) begin
                need = (p + 5 < hp) ? p + 5 : hp;
                while (cp_rows_fr[f-1] < need || !(cnt_diff(rp_rows_sent, me_rp_done) < RPROXY_ROWS)) @(negedge clk);
                rp_rows_sent++;
                for (int k = 0; k < epr; k++) begin
                    band_rp_valid  = 1'b1;
                    band_rp_data   = pair(g, 1'b1, p, k);
                    band_rp_eol    = (k == epr - 1);
                    band_rp_poison = band_rp_eol ? (g_bad[g][2*p] | g_bad[g][2*p+1]) : 1'(rnd(RS_RP));
                    @(negedge clk);
                    band_rp_valid  = 1'b0;
                    band_rp_data   = (2 * ENTRY_W)'({12{rnd(RS_RP)}});
                    band_rp_eol    = 1'(rnd(RS_RP));
                    band_rp_poison = 1'(rnd(RS_RP));
                    repeat ((pick(RS_RP, 0, 1) == 0) ? 0 : pick(RS_RP, 1, 6)) @(negedge clk);
                end
                repeat (pick(RS_RP, 0, 20)) @(negedge clk);
            end
            // the flush before the next file frame clears the count
            if (f + 1 < nf && fr_flush[f+1]) begin
                while (flush_cycle < 0 || seg_of_flush != f + 1) @(negedge clk);
                rp_rows_sent = 0;
            end
        end
    endtask

    // VECTOR READS AND RELEASE
    task automatic vec_thread();
        int g;
        int blk;
        int nb;
        int nk;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            g  = fr_g[f];
            nk = (g_h[g] + 7) / 8;
            nb = (g_w[g] + 7) / 8;
            for (int k = 0; k < nk; k++) begin
                blk = fr_blk_base[f] + k;
                while (!(cnt_diff(int'(me_vec_rows), CNT_W'(blk)) >= 1 && cnt_diff(int'(me_vec_rows), CNT_W'(blk)) <= 2))
                    @(negedge clk);
                // every output row of the block row reads the vectors again
                for (int pass = 0; pass < 2; pass++) begin
                    for (int j = 0; j < nb; j++) begin
                        band_vec_raddr = {1'(blk), BLOCK_AW'(j)};
                        rd_tag_valid   = 1'b1;
                        rd_tag_f       = f;
                        rd_tag_k       = k;
                        rd_tag_j       = j;
                        @(negedge clk);
                        rd_tag_valid   = 1'b0;
                        band_vec_raddr = (BLOCK_AW + 1)'(rnd(RS_VEC));
                        repeat (pick(RS_VEC, 0, 3)) @(negedge clk);
                    end
                    repeat (pick(RS_VEC, 0, 40)) @(negedge clk);
                end
                if (cnt_diff(int'(me_vec_rows), CNT_W'(blk)) == 2) n_slot_waits++;
                repeat ((pick(RS_VEC, 0, 3) == 0) ? pick(RS_VEC, 50, 400) : pick(RS_VEC, 0, 20)) @(negedge clk);
                band_vec_done = CNT_W'(blk + 1);
            end
            vec_done_fr[f] = 1'b1;
        end
    endtask

    // a frame closes once its vectors are used and its statistics are out
    task automatic close_frame(int f);
        while (!vec_done_fr[f] || sad_seen[f] < fr_nsad[f]) @(negedge clk);
        repeat (20) @(negedge clk);
        closed_fr[f] = 1'b1;
        if (sad_seen[f] == fr_nsad[f]) n_pass++;
        else fail($sformatf("frame %0d: %0d SADs counted, %0d expected", f, sad_seen[f], fr_nsad[f]));
        if ((fr_npois[f] == 0) ? (pois_seen[f] == 0) : (pois_seen[f] >= 1 && pois_seen[f] <= fr_npois[f])) begin
            n_pass++;
        end else begin
            fail($sformatf("frame %0d: %0d poison pulses for %0d poisoned block rows", f, pois_seen[f], fr_npois[f]));
        end
    endtask

    // REGISTER STAND-IN
    task automatic regs_thread();
        int next_close;
        next_close = 0;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            if (fr_flush[f]) begin
                while (next_close < f) begin
                    close_frame(next_close);
                    next_close++;
                end
                repeat (pick(RS_REGS, 1, 30)) @(negedge clk);
                regs_flush = 1'b1;
                seg_of_flush = f;
                @(negedge clk);
                regs_flush = 1'b0;
            end
            while (next_close < f - 1) begin
                close_frame(next_close);
                next_close++;
            end
            repeat (pick(RS_REGS, 0, 10)) @(negedge clk);
            regs_cfg[(f%2)*CFG_W+:CFG_W] = fr_cfg[f];
            ctx_loaded[f] = 1'b1;
        end
        while (next_close < nf) begin
            close_frame(next_close);
            next_close++;
        end
        repeat (100) @(negedge clk);
        run_done = 1'b1;
        if (sad_fr_q.size() == 0) n_pass++;
        else fail($sformatf("%0d SADs never counted", sad_fr_q.size()));
        finish_run();
    endtask

    // MAIN
    initial begin
        longint unsigned seed;
        string path;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        for (int i = 0; i < 4; i++) rng[i] = 64'h9E3779B97F4A7C15 * (seed + 64'(i) + 1) ^ 64'hD1B54A32D192ED03;
        // the vector file name carries the search range of the build
        if (!$value$plusargs("vectors=%s", path)) path = "vectors";
        path = $sformatf("%s_r%0d.txt", path, R);
        load_vectors(path);
        for (int f = 0; f < NMAX; f++) begin
            ctx_loaded[f]  = 1'b0;
            vec_done_fr[f] = 1'b0;
            sad_seen[f]    = 0;
            pois_seen[f]   = 0;
            closed_fr[f]   = 1'b0;
            cp_rows_fr[f]  = 0;
        end
        plan_frames();
        $display("me: %0d file frames from %s, %0d frames driven, P %0d, R %0d", ng, path, nf, P, R);

        regs_cfg       = '0;
        regs_flush     = 1'b0;
        band_cp_valid  = 1'b0;
        band_cp_data   = '0;
        band_cp_eol    = 1'b0;
        band_cp_sof    = 1'b0;
        band_cp_ctx    = 1'b0;
        band_rp_valid  = 1'b0;
        band_rp_data   = '0;
        band_rp_eol    = 1'b0;
        band_rp_poison = 1'b0;
        band_vec_raddr = '0;
        band_vec_done  = '0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        fork
            cp_thread();
            rp_thread();
            vec_thread();
            regs_thread();
        join_none
    end

endmodule
