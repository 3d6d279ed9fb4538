module tb_dm_ring #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter PW               = 12,
    parameter WORD_BEATS       = 1,
    parameter EXT_ALLOC        = 0,
    parameter RINGS            = 1,
    parameter RING1_LAG        = 3               // clocks ring 1's writes trail ring 0's
);

`include "stn_dm_defs.vh"

    localparam P        = DM_PPC;
    localparam K        = HALF;
    localparam BEAT_W   = P * PW;
    localparam WIN      = 2 * K + 1;
    localparam WINDOW_W = WIN * BEAT_W;
    localparam NF_MAX   = 40;
    localparam HMAX     = 24;                // random frames
    localparam TALL_H   = 4096;
    localparam LAT      = 3;                 // last beat accepted to the first read that needs the row
    localparam FAST_FRAMES = 4;              // unstalled frames at the start of a run
    localparam LAG      = (RINGS > 1) ? RING1_LAG : 0;

    // traffic of one frame
    localparam MODE_FAST     = 0;            // no gaps, consumer always ready
    localparam MODE_GAPS     = 1;            // random gaps on both sides
    localparam MODE_SLOW_DST = 2;            // consumer stalls often
    localparam MODE_SLOW_SRC = 3;            // producer gaps between rows

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    logic                  src_valid;
    wire                   ring_ready;
    logic [BEAT_W-1:0]     src_data;
    logic                  src_ctx;
    logic                  src_sof;
    logic                  src_eol;
    logic                  src_flag;
    logic                  src_alloc;
    wire                   ring_free;
    logic                  dst_free;
    wire                   ring_alloc;
    logic                  dst_ready;
    wire                   ring_issue;
    wire                   ring_valid;
    wire  [WINDOW_W-1:0]   ring_data;
    wire                   ring_ctx;
    wire                   ring_sof;
    wire                   ring_sol;
    wire                   ring_eol;
    wire                   ring_eof;
    wire                   ring_flag;
    wire  [RINGS-1:0]      ring_flags;
    wire  [WINDOW_W-1:0]   ring_data1;       // ring 1, inverted data
    wire                   ring_odd;

    assign ring_flag = ring_flags[0];

    generate
        if (RINGS == 1) begin : g_one_ring
            assign ring_data1 = ~ring_data;

            stn_ring #(
                .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
                .MAX_WIDTH       (MAX_WIDTH),
                .ROWS            (ROWS),
                .HALF            (HALF),
                .PW              (PW),
                .WORD_BEATS      (WORD_BEATS),
                .EXT_ALLOC       (EXT_ALLOC)
            ) dut (
                .clk          (clk),
                .rst_n        (rst_n),
                .regs_geometry(regs_geometry),
                .src_valid    (src_valid),
                .ring_ready   (ring_ready),
                .src_data     (src_data),
                .src_ctx      (src_ctx),
                .src_sof      (src_sof),
                .src_eol      (src_eol),
                .src_flag     (src_flag),
                .src_alloc    (src_alloc),
                .ring_free    (ring_free),
                .dst_free     (dst_free),
                .ring_alloc   (ring_alloc),
                .dst_ready    (dst_ready),
                .ring_issue   (ring_issue),
                .ring_valid   (ring_valid),
                .ring_data    (ring_data),
                .ring_ctx     (ring_ctx),
                .ring_sof     (ring_sof),
                .ring_sol     (ring_sol),
                .ring_eol     (ring_eol),
                .ring_eof     (ring_eof),
                .ring_flag    (ring_flags),
                .ring_odd     (ring_odd)
            );
        end else begin : g_two_rings
            // Two stores read in lockstep. Ring 1 takes ring 0's beats inverted and RING1_LAG
            // clocks later, so the schedule must wait for the later ring.
            localparam ROW_WORDS = (MAX_WIDTH / P + WORD_BEATS - 1) / WORD_BEATS;
            localparam REL_W = $clog2(HALF + 2);

            logic [RING1_LAG-1:0] lag_valid = '0;
            logic [RING1_LAG-1:0] lag_ctx;
            logic [RING1_LAG-1:0] lag_sof;
            logic [RING1_LAG-1:0] lag_eol;
            logic [RING1_LAG-1:0] lag_flag;
            logic [BEAT_W-1:0]    lag_data[RING1_LAG];

            always @(posedge clk) begin
                lag_valid <= {lag_valid[RING1_LAG-2:0], src_valid && ring_ready};
                lag_ctx   <= {lag_ctx[RING1_LAG-2:0], src_ctx};
                lag_sof   <= {lag_sof[RING1_LAG-2:0], src_sof};
                lag_eol   <= {lag_eol[RING1_LAG-2:0], src_eol};
                lag_flag  <= {lag_flag[RING1_LAG-2:0], src_flag};
                lag_data[0] <= ~src_data;
                for (int i = 1; i < RING1_LAG; i++) lag_data[i] <= lag_data[i-1];
            end

            wire [2*CNT_W-1:0]          rows_done;
            wire [2*ROWS-1:0]           row_ctx;
            wire [2*ROWS-1:0]           row_flag;
            wire [ROWS-1:0]             sched_rd_req;
            wire [$clog2(ROW_WORDS)-1:0] sched_rd_addr;
            wire                        sched_word_start;
            wire [(2*HALF+1)*ROWS-1:0]  sched_sel;
            wire [REL_W-1:0]            sched_release;
            wire [1:0]                  store_ready;
            wire [1:0]                  store_free;

            assign ring_ready = store_ready[0];
            assign ring_free  = store_free[0];

            stn_ring_store #(
                .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
                .MAX_WIDTH       (MAX_WIDTH),
                .ROWS            (ROWS),
                .HALF            (HALF),
                .PW              (PW),
                .WORD_BEATS      (WORD_BEATS),
                .EXT_ALLOC       (EXT_ALLOC)
            ) u_store0 (
                .clk             (clk),
                .rst_n           (rst_n),
                .src_valid       (src_valid),
                .ring_ready      (store_ready[0]),
                .src_data        (src_data),
                .src_ctx         (src_ctx),
                .src_sof         (src_sof),
                .src_eol         (src_eol),
                .src_flag        (src_flag),
                .src_alloc       (src_alloc),
                .ring_free       (store_free[0]),
                .rows_done       (rows_done[0+:CNT_W]),
                .row_ctx         (row_ctx[0+:ROWS]),
                .row_flag        (row_flag[0+:ROWS]),
                .ring_issue      (ring_issue),
                .sched_rd_req    (sched_rd_req),
                .sched_rd_addr   (sched_rd_addr),
                .sched_word_start(sched_word_start),
                .sched_sel       (sched_sel),
                .sched_release   (sched_release),
                .ring_data       (ring_data)
            );

            stn_ring_store #(
                .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
                .MAX_WIDTH       (MAX_WIDTH),
                .ROWS            (ROWS),
                .HALF            (HALF),
                .PW              (PW),
                .WORD_BEATS      (WORD_BEATS),
                .EXT_ALLOC       (EXT_ALLOC)
            ) u_store1 (
                .clk             (clk),
                .rst_n           (rst_n),
                .src_valid       (lag_valid[RING1_LAG-1]),
                .ring_ready      (store_ready[1]),
                .src_data        (lag_data[RING1_LAG-1]),
                .src_ctx         (lag_ctx[RING1_LAG-1]),
                .src_sof         (lag_sof[RING1_LAG-1]),
                .src_eol         (lag_eol[RING1_LAG-1]),
                .src_flag        (lag_flag[RING1_LAG-1]),
                .src_alloc       (src_alloc),
                .ring_free       (store_free[1]),
                .rows_done       (rows_done[CNT_W+:CNT_W]),
                .row_ctx         (row_ctx[ROWS+:ROWS]),
                .row_flag        (row_flag[ROWS+:ROWS]),
                .ring_issue      (ring_issue),
                .sched_rd_req    (sched_rd_req),
                .sched_rd_addr   (sched_rd_addr),
                .sched_word_start(sched_word_start),
                .sched_sel       (sched_sel),
                .sched_release   (sched_release),
                .ring_data       (ring_data1)
            );

            stn_ring_sched #(
                .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
                .MAX_WIDTH       (MAX_WIDTH),
                .ROWS            (ROWS),
                .HALF            (HALF),
                .WORD_BEATS      (WORD_BEATS),
                .RINGS           (2)
            ) u_sched (
                .clk             (clk),
                .rst_n           (rst_n),
                .regs_geometry   (regs_geometry),
                .rows_done       (rows_done),
                .row_ctx         (row_ctx[0+:ROWS]),
                .row_flag        (row_flag),
                .dst_free        (dst_free),
                .dst_ready       (dst_ready),
                .ring_alloc      (ring_alloc),
                .ring_issue      (ring_issue),
                .sched_rd_req    (sched_rd_req),
                .sched_rd_addr   (sched_rd_addr),
                .sched_word_start(sched_word_start),
                .sched_sel       (sched_sel),
                .sched_release   (sched_release),
                .ring_valid      (ring_valid),
                .ring_ctx        (ring_ctx),
                .ring_sof        (ring_sof),
                .ring_sol        (ring_sol),
                .ring_eol        (ring_eol),
                .ring_eof        (ring_eof),
                .ring_flag       (ring_flags),
                .ring_odd        (ring_odd)
            );

            // Both stores allocate and release together.
            always @(posedge clk) begin
                if (rst_n && store_free[1] !== store_free[0]) fail("ring_free differs between the two stores");
            end
        end
    endgenerate

    // RANDOM STREAMS
    localparam RS_PLAN  = 0;
    localparam RS_SRC   = 1;
    localparam RS_ALLOC = 2;
    localparam RS_DST   = 3;
    localparam RS_DATA  = 4;
    logic [63:0] rng[5];

    `include "stn_unit_rand.svh"

    // FRAME PLAN
    int nf;
    int nrows;                               // rows of all frames
    int fr_w[NF_MAX];
    int fr_h[NF_MAX];
    int fr_beats[NF_MAX];
    int fr_mode[NF_MAX];
    bit fr_ctx[NF_MAX];
    int fr_base[NF_MAX];                     // stream row of the frame's row 0
    bit fr_flag[NF_MAX][];
    logic [BEAT_W-1:0] fdata[NF_MAX][];      // row y, beat b at y * beats + b

    function automatic int mirror(int v, int n);
        if (v < 0) return -v;
        if (v > n - 1) return 2 * (n - 1) - v;
        return v;
    endfunction

    function automatic logic [BEAT_W-1:0] random_beat();
        logic [BEAT_W+31:0] v;
        for (int i = 0; i < BEAT_W; i += 32) v[i+:32] = rnd(RS_DATA);
        return v[BEAT_W-1:0];
    endfunction

    task automatic add_frame(int w, int h, int mode, bit ctx);
        int f;
        f = nf;
        fr_w[f]     = w;
        fr_h[f]     = h;
        fr_beats[f] = w / P;
        fr_mode[f]  = mode;
        fr_ctx[f]   = ctx;
        fr_base[f]  = nrows;
        fr_flag[f] = new[h];
        for (int y = 0; y < h; y++) fr_flag[f][y] = (pick(RS_PLAN, 0, 9) < 3);
        fdata[f] = new[h * fr_beats[f]];
        for (int i = 0; i < h * fr_beats[f]; i++) fdata[f][i] = random_beat();
        nf++;
        nrows += h;
    endtask

    function automatic int rand_width(int hi);
        int cap;
        cap = (hi < MAX_WIDTH) ? hi : MAX_WIDTH;
        return 4 * pick(RS_PLAN, 4, cap / 4);
    endfunction

    // Unstalled frames of full-rate geometry first, then random traffic, the widest
    // frames and the smallest frames back to back.
    task automatic plan_frames();
        int w;
        bit ctx;
        nf    = 0;
        nrows = 0;
        w     = (P * 48 < MAX_WIDTH) ? P * 48 : MAX_WIDTH;
        for (int f = 0; f < FAST_FRAMES; f++) add_frame(w, 2 * pick(RS_PLAN, 6, 8), MODE_FAST, 1'(f));
        ctx = 1'b0;
        for (int f = 0; f < 18; f++) begin
            ctx = (pick(RS_PLAN, 0, 3) == 0) ? ctx : !ctx;
            add_frame(rand_width(128), 2 * pick(RS_PLAN, 4, HMAX / 2), pick(RS_PLAN, 0, 3), ctx);
        end
        add_frame(MAX_WIDTH, 8, MODE_FAST, 1'b0);
        add_frame(rand_width(MAX_WIDTH), 2 * pick(RS_PLAN, 4, 6), MODE_GAPS, 1'b1);
        add_frame(MAX_WIDTH, 10, MODE_GAPS, 1'b1);
        for (int f = 0; f < 3; f++) add_frame(16, 8, MODE_FAST, 1'(f));
        add_frame(16, 8, MODE_SLOW_DST, 1'b1);
        add_frame(32, TALL_H, MODE_FAST, 1'b0);
        add_frame(16, 8, MODE_GAPS, 1'b1);
    endtask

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

    // MONITOR STATE
    longint cycle = 0;
    longint last_progress = 0;
    int watchdog = 20000;
    longint up_lat = 12;                         // unstalled upstream, row start to its first write, clocks - 1
    bit run_done = 1'b0;

    // producer side
    int wr_row = 0;                          // stream row being written
    int wr_beat = 0;
    int wr_f = 0;
    int wr_y = 0;
    longint done_cycle[];                    // last beat accepted
    longint alloc_cycle[];
    int allocs = 0;
    int released = 0;
    bit ctx_busy[2];

    // consumer side
    int rd_f = 0;
    int rd_y = 0;
    int rd_b = 0;
    bit rd_open = 1'b0;
    longint rd_last_cycle = -10;             // last beat of the previous row
    longint start_cycle[];
    int beats_out = 0;
    int frames_out = 0;

    // expected beats two and one clocks after their issue
    typedef struct {
        bit valid;
        int f;
        int y;
        int b;
    } issue_t;
    issue_t pipe1;
    issue_t pipe2;

    // figures of the unstalled frames
    int held_max_fast = 0;
    int held_min_fast = ROWS;
    int stall_fast = 0;
    longint rate_first = 0;                  // issues of the unstalled frames after the first
    longint rate_last = 0;
    int rate_beats = 0;
    int cycles_fast = 0;
    int start_late_max = 0;
    int start_late_rows = 0;
    int fast_rows = 0;
    longint use_lag_min = 1 << 30;
    longint use_lag_max = 0;
    longint use_lag_sum = 0;
    int use_lag_n = 0;

    function automatic int held_now();
        return allocs - released;
    endfunction

    // WINDOW CHECK
    task automatic check_beat(issue_t e);
        logic [WINDOW_W-1:0] want;
        int y;
        int h;
        int beats;
        bit last;
        h     = fr_h[e.f];
        beats = fr_beats[e.f];
        for (int i = 0; i < WIN; i++) begin
            y = mirror(e.y + i - K, h);
            want[i*BEAT_W+:BEAT_W] = fdata[e.f][y*beats+e.b];
        end
        last = (e.b == beats - 1);
        if (RINGS > 1) begin
            if (ring_data1 !== ~want || ring_flags[RINGS-1] !== fr_flag[e.f][e.y]) begin
                fail($sformatf("frame %0d row %0d beat %0d: ring 1 window or flag differs", e.f, e.y, e.b));
            end else begin
                n_pass++;
            end
        end
        if (ring_data !== want) begin
            fail($sformatf("frame %0d row %0d beat %0d: window differs", e.f, e.y, e.b));
            for (int i = 0; i < WIN; i++) begin
                if (ring_data[i*BEAT_W+:BEAT_W] !== want[i*BEAT_W+:BEAT_W]) begin
                    $display("  window row %0d (frame row %0d): got %h want %h", i, mirror(e.y + i - K, h),
                             ring_data[i*BEAT_W+:BEAT_W], want[i*BEAT_W+:BEAT_W]);
                end
            end
        end else begin
            n_pass++;
        end
        if (ring_sof !== (e.y == 0 && e.b == 0) || ring_sol !== (e.b == 0) || ring_eol !== last ||
            ring_eof !== (last && e.y == h - 1)) begin
            fail($sformatf("frame %0d row %0d beat %0d: framing sof %b sol %b eol %b eof %b", e.f, e.y, e.b,
                           ring_sof, ring_sol, ring_eol, ring_eof));
        end else begin
            n_pass++;
        end
        if (ring_ctx !== fr_ctx[e.f] || ring_flag !== fr_flag[e.f][e.y] || ring_odd !== e.y[0]) begin
            fail($sformatf("frame %0d row %0d beat %0d: ctx %b flag %b odd %b, want %b %b %b", e.f, e.y, e.b,
                           ring_ctx, ring_flag, ring_odd, fr_ctx[e.f], fr_flag[e.f][e.y], e.y[0]));
        end else begin
            n_pass++;
        end
        if (ring_eof === 1'b1) ctx_busy[fr_ctx[e.f]] = 1'b0;
    endtask

    // ROW START CHECK
    // A row may start once the rows its window needs are complete, the next ring has a row
    // free and the previous row has issued its last beat.
    task automatic check_start();
        int need;
        int h;
        longint ready;
        int late;
        int n;
        if (rd_f >= nf) begin
            fail("row started after the last frame");
            return;
        end
        h    = fr_h[rd_f];
        need = (rd_y + K < h - 1) ? rd_y + K : h - 1;
        if (rd_open) fail($sformatf("frame %0d row %0d started before the previous row ended", rd_f, rd_y));
        if (dst_free !== 1'b1) fail($sformatf("frame %0d row %0d started without dst_free", rd_f, rd_y));
        if (fr_base[rd_f] + need >= wr_row || done_cycle[fr_base[rd_f]+need] >= cycle) begin
            fail($sformatf("frame %0d row %0d started before row %0d was complete", rd_f, rd_y, need));
        end else begin
            n_pass++;
        end
        start_cycle[fr_base[rd_f]+rd_y] = cycle;

        // delay beyond the earliest start in unstalled flow
        if (fr_mode[rd_f] == MODE_FAST && (rd_f == 0 || fr_mode[rd_f-1] == MODE_FAST)) begin
            ready = done_cycle[fr_base[rd_f]+need] + LAT;
            if (rd_last_cycle + 1 > ready) ready = rd_last_cycle + 1;
            late = int'(cycle - ready);
            fast_rows++;
            if (late > 0) start_late_rows++;
            if (late > start_late_max) start_late_max = late;
            if (late > 0) begin
                fail($sformatf("unstalled frame %0d row %0d started %0d clocks late", rd_f, rd_y, late));
            end else begin
                n_pass++;
            end
        end

        // clocks from each newly used row's completion to its first read
        if (fr_mode[rd_f] == MODE_FAST) begin
            for (int y = (rd_y == 0 ? 0 : rd_y + K); y <= need; y++) begin
                n = fr_base[rd_f] + y;
                use_lag_sum += cycle - done_cycle[n];
                use_lag_n++;
                if (cycle - done_cycle[n] < use_lag_min) use_lag_min = cycle - done_cycle[n];
                if (cycle - done_cycle[n] > use_lag_max) use_lag_max = cycle - done_cycle[n];
            end
        end
        rd_open = 1'b1;
        rd_b    = 0;
    endtask

    task automatic on_issue();
        int h;
        int base;
        if (!rd_open) begin
            fail("beat issued outside a row");
            return;
        end
        if (dst_ready !== 1'b1) fail("beat issued while dst_ready was low");
        pipe1 = '{1'b1, rd_f, rd_y, rd_b};
        if (rd_f >= 1 && rd_f < FAST_FRAMES) begin
            if (rd_f == 1 && rd_y == 0 && rd_b == 0) rate_first = cycle;
            rate_last = cycle;
            rate_beats++;
        end
        if (rd_b == fr_beats[rd_f] - 1) begin
            h    = fr_h[rd_f];
            base = fr_base[rd_f];
            if (rd_y == h - 1) released = base + h;
            else if (rd_y >= K) released = base + rd_y - K + 1;
            rd_open       = 1'b0;
            rd_last_cycle = cycle;
            rd_y++;
            if (rd_y == h) begin
                rd_y = 0;
                rd_f++;
            end
        end else begin
            rd_b++;
        end
    endtask

    // MONITOR
    always @(posedge clk) begin
        bit accept;
        issue_t out;
        if (rst_n) begin
            cycle++;
            accept = src_valid && ring_ready;

            // allocation and release follow the counts of this testbench
            if (ring_free !== (held_now() < ROWS)) begin
                fail($sformatf("ring_free %b with %0d rows held", ring_free, held_now()));
            end
            if (EXT_ALLOC != 0 && ring_ready !== 1'b1) fail("ring_ready low with external allocation");
            if (EXT_ALLOC == 0 && src_valid && wr_beat != 0 && ring_ready !== 1'b1) fail("ring_ready low inside a row");
            if (EXT_ALLOC == 0 && wr_beat == 0 && ring_ready !== (held_now() < ROWS)) begin
                fail($sformatf("ring_ready %b before a row's first beat with %0d rows held", ring_ready, held_now()));
            end

            // occupancy while the first frames stream unstalled
            if (rd_f < FAST_FRAMES && wr_row < fr_base[FAST_FRAMES] && start_cycle[0] > 0) begin
                if (held_now() > held_max_fast) held_max_fast = held_now();
                if (held_now() < held_min_fast) held_min_fast = held_now();
                if (EXT_ALLOC == 0 && src_valid && !ring_ready) stall_fast++;
                if (EXT_ALLOC != 0 && !ring_free) stall_fast++;
                cycles_fast++;
            end

            // output two clocks after the issue
            out = pipe2;
            pipe2 = pipe1;
            pipe1.valid = 1'b0;
            if (ring_valid !== out.valid) begin
                fail($sformatf("ring_valid %b, issue two clocks before %b", ring_valid, out.valid));
            end else if (out.valid) begin
                check_beat(out);
                beats_out++;
                if (ring_eof === 1'b1) frames_out++;
            end else if ({ring_sof, ring_sol, ring_eol, ring_eof, ring_ctx, ring_flag, ring_odd} !== '0) begin
                fail("framing output high without ring_valid");
            end

            if (ring_alloc === 1'b1) check_start();
            if (ring_issue === 1'b1) on_issue();

            // writes
            if (EXT_ALLOC != 0 && src_alloc) begin
                if (ring_free !== 1'b1) fail("testbench allocated a row while none was free");
                alloc_cycle[allocs] = cycle;
                allocs++;
            end
            if (accept) begin
                if (EXT_ALLOC == 0 && wr_beat == 0) allocs++;
                if (EXT_ALLOC != 0 && wr_row >= allocs) fail($sformatf("row %0d written before its allocation", wr_row));
                if (src_eol) begin
                    done_cycle[wr_row] = cycle + LAG;
                    wr_row++;
                    wr_beat = 0;
                end else begin
                    wr_beat++;
                end
            end

            if (accept || ring_valid) last_progress = cycle;
            if (!run_done && cycle - last_progress > longint'(watchdog)) begin
                fail($sformatf("watchdog: no progress for %0d cycles (writing row %0d, reading frame %0d row %0d)",
                               watchdog, wr_row, rd_f, rd_y));
                finish_run();
            end
        end
    end

    // PRODUCER
    task automatic src_thread();
        int beats;
        int mode;
        int n;
        @(negedge clk);
        n = 0;
        for (int f = 0; f < nf; f++) begin
            beats = fr_beats[f];
            mode  = fr_mode[f];

            // a context is free once the last beat of its previous frame has left
            while (ctx_busy[fr_ctx[f]]) @(negedge clk);
            ctx_busy[fr_ctx[f]] = 1'b1;
            regs_geometry[fr_ctx[f]*GEOMETRY_W+:GEOMETRY_W] = {HEIGHT_W'(fr_h[f]), WIDTH_W'(fr_w[f])};

            for (int y = 0; y < fr_h[f]; y++) begin
                if (mode == MODE_SLOW_SRC) repeat (pick(RS_SRC, 0, 3 * beats)) @(negedge clk);
                if (EXT_ALLOC != 0) begin
                    while (allocs <= n || cycle < alloc_cycle[n] + ((mode == MODE_FAST) ? up_lat : 1)) @(negedge clk);
                end
                for (int b = 0; b < beats; b++) begin
                    if (mode == MODE_GAPS || mode == MODE_SLOW_SRC) begin
                        if (pick(RS_SRC, 0, 9) < 2) repeat (pick(RS_SRC, 1, 3)) @(negedge clk);
                    end
                    src_valid = 1'b1;
                    src_data  = fdata[f][y*beats+b];
                    src_ctx   = fr_ctx[f];
                    src_sof   = (y == 0 && b == 0);
                    src_eol   = (b == beats - 1);
                    src_flag  = src_eol ? fr_flag[f][y] : 1'(rnd(RS_SRC));
                    @(negedge clk);
                    while (!(wr_row > n || (wr_row == n && wr_beat > b))) @(negedge clk);
                    src_valid = 1'b0;
                    src_data  = random_beat();
                    src_ctx   = 1'(rnd(RS_SRC));
                    src_sof   = 1'(rnd(RS_SRC));
                    src_eol   = 1'(rnd(RS_SRC));
                    src_flag  = 1'(rnd(RS_SRC));
                end
                n++;
            end
        end
    endtask

    // UPSTREAM ROW STARTS
    // The stage writing the ring allocates a row when it starts reading its own input row,
    // at most one row per row time in unstalled flow and a few rows ahead of its writes.
    task automatic alloc_thread();
        int mode;
        int spacing;
        int ahead;
        longint last = -1000;
        for (int n = 0; n < nrows; n++) begin
            mode = MODE_FAST;
            for (int f = 0; f < nf; f++) if (n >= fr_base[f]) mode = fr_mode[f];
            spacing = 0;
            for (int f = 0; f < nf; f++) if (n >= fr_base[f]) spacing = fr_beats[f];
            if (mode != MODE_FAST) spacing = pick(RS_ALLOC, 0, 2 * spacing);
            ahead = (mode == MODE_FAST) ? 2 : pick(RS_ALLOC, 1, 3);
            while (!(ring_free === 1'b1 && n - wr_row < ahead && cycle + 1 >= last + longint'(spacing))) @(negedge clk);
            src_alloc = 1'b1;
            @(negedge clk);
            src_alloc = 1'b0;
            last = cycle;
        end
    endtask

    // CONSUMER
    task automatic dst_thread();
        int mode;
        int hold;
        hold = 0;
        forever begin
            @(negedge clk);
            mode = (rd_f < nf) ? fr_mode[rd_f] : MODE_FAST;
            case (mode)
                MODE_GAPS: begin
                    dst_free  = (pick(RS_DST, 0, 3) != 0);
                    dst_ready = (pick(RS_DST, 0, 3) != 0);
                end
                MODE_SLOW_DST: begin
                    if (hold > 0) begin
                        hold--;
                    end else begin
                        dst_free = !dst_free;
                        hold     = pick(RS_DST, 0, 20);
                    end
                    dst_ready = (pick(RS_DST, 0, 9) < 3);
                end
                default: begin
                    dst_free  = 1'b1;
                    dst_ready = 1'b1;
                end
            endcase
        end
    endtask

    task automatic finish_run();
        $display("dm_ring: %0d frames, %0d rows, %0d window beats", nf, nrows, beats_out);
        $display("dm_ring: unstalled frames held %0d to %0d of %0d rows, ring full or producer held off %0d of %0d clocks",
                 held_min_fast, held_max_fast, ROWS, stall_fast, cycles_fast);
        $display("dm_ring: unstalled frames 1 to %0d issued %0d beats in %0d clocks", FAST_FRAMES - 1, rate_beats,
                 rate_last - rate_first + 1);
        $display("dm_ring: %0d of %0d unstalled row starts later than %0d clocks after the rows they need, by at most %0d",
                 start_late_rows, fast_rows, LAT, start_late_max);
        if (use_lag_n > 0) begin
            $display("dm_ring: row complete to first read %0d to %0d clocks, mean %0.1f, in unstalled flow",
                     use_lag_min, use_lag_max, real'(use_lag_sum) / use_lag_n);
        end
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_dm_ring failed");
`endif
        $finish;
    endtask

    // MAIN
    initial begin
        longint unsigned seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        void'($value$plusargs("up_lat=%d", up_lat));
        for (int i = 0; i < 5; i++) rng[i] = 64'h9E3779B97F4A7C15 * (seed + 64'(i) + 1) ^ 64'hD1B54A32D192ED03;
        plan_frames();
        done_cycle  = new[nrows];
        alloc_cycle = new[nrows];
        start_cycle = new[nrows];
        foreach (start_cycle[n]) start_cycle[n] = 0;
        $display("dm_ring: seed %0d, P %0d, MAX_WIDTH %0d, ROWS %0d, HALF %0d, PW %0d, WORD_BEATS %0d, EXT_ALLOC %0d, RINGS %0d, %0d frames",
                 seed, P, MAX_WIDTH, ROWS, HALF, PW, WORD_BEATS, EXT_ALLOC, RINGS, nf);
        if (RINGS > 1 && EXT_ALLOC == 0) fail("two rings are tested with external allocation only");
        for (int f = 0; f < nf; f++) begin
            $display("  frame %0d: %0dx%0d ctx %0d mode %0d", f, fr_w[f], fr_h[f], fr_ctx[f], fr_mode[f]);
        end
        pipe1      = '{1'b0, 0, 0, 0};
        pipe2      = '{1'b0, 0, 0, 0};
        ctx_busy   = '{1'b0, 1'b0};
        regs_geometry = '0;
        src_valid  = 1'b0;
        src_data   = '0;
        src_ctx    = 1'b0;
        src_sof    = 1'b0;
        src_eol    = 1'b0;
        src_flag   = 1'b0;
        src_alloc  = 1'b0;
        dst_free   = 1'b1;
        dst_ready  = 1'b1;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        fork
            src_thread();
            dst_thread();
        join_none
        if (EXT_ALLOC != 0) begin
            fork
                alloc_thread();
            join_none
        end

        while (frames_out < nf) @(negedge clk);
        repeat (50) @(negedge clk);
        run_done = 1'b1;

        // closing state
        if (released == nrows && allocs == nrows && wr_row == nrows) n_pass++;
        else fail($sformatf("%0d rows written, %0d allocated, %0d released of %0d", wr_row, allocs, released, nrows));
        if (rd_f == nf && !rd_open && frames_out == nf) n_pass++;
        else fail($sformatf("read ends at frame %0d row %0d, %0d frames out", rd_f, rd_y, frames_out));
        if (rate_beats == int'(rate_last - rate_first + 1)) n_pass++;
        else fail($sformatf("unstalled frames issued %0d beats in %0d clocks", rate_beats, rate_last - rate_first + 1));
        if (ring_free === 1'b1 && ring_valid === 1'b0) n_pass++;
        else fail("ring not empty at the end");
        finish_run();
    end

endmodule
