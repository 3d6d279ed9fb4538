module tb_band #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter MAX_READS        = 8,
    parameter ADDR_WIDTH       = 32
);

`include "stn_defs.vh"

    localparam P       = PPC;
    localparam E       = ENTRY_PIX;
    localparam R       = SEARCH_RANGE;
    localparam NF_MAX  = 20;                 // frames of one run
    localparam NI_MAX  = NF_MAX + 8;         // reference images, speculative ones after the frames
    localparam HMAX    = 24;
    localparam WMAX    = 64;
    localparam KMAX    = 3;                  // block rows
    localparam JMAX    = 8;                  // block columns
    localparam VSLOT   = 1 << BLOCK_AW;
    localparam SEG_MAX = 6;

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic                   ing_valid;
    wire                    band_ready;
    logic [BEAT_W-1:0]      ing_data;
    logic                   ing_ctx;
    logic                   ing_sof;
    logic                   ing_eol;
    logic                   ing_eof;
    logic                   ing_flag;
    logic                   rd_fill_valid;
    wire                    band_fill_ready;
    logic [ENTRY_W-1:0]     rd_fill_data;
    logic                   rd_fill_eol;
    logic                   rd_fill_poison;
    wire  [CNT_W-1:0]       band_ref_released;
    wire                    band_cp_valid;
    wire  [2*ENTRY_W-1:0]   band_cp_data;
    wire                    band_cp_eol;
    wire                    band_cp_sof;
    wire                    band_cp_ctx;
    logic [CNT_W-1:0]       me_cp_done;
    wire                    band_rp_valid;
    wire  [2*ENTRY_W-1:0]   band_rp_data;
    wire                    band_rp_eol;
    wire                    band_rp_poison;
    wire                    band_ref_busy;
    logic [CNT_W-1:0]       me_rp_done;
    wire  [BLOCK_AW:0]      band_vec_raddr;
    logic [VEC_ENTRY_W-1:0] me_vec_rdata;
    logic [CNT_W-1:0]       me_vec_rows;
    wire  [CNT_W-1:0]       band_vec_done;
    wire                    band_win_valid;
    wire  [WIN_W-1:0]       band_win_data;
    wire  [SIDE_W-1:0]      band_win_side;
    logic                   tnr_credit;
    logic                   regs_flush;
    logic [2*CFG_W-1:0]     regs_cfg;

    stn_band #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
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

    // RANDOM STREAMS
    // One xorshift stream per thread keeps the stimulus identical on every simulator.
    localparam RS_PLAN = 0;
    localparam RS_ING = 1;
    localparam RS_FILL = 2;
    localparam RS_ME = 3;
    localparam RS_CREDIT = 4;
    logic [63:0] rng[5];

    `include "stn_unit_rand.svh"

    // FRAME PLAN
    int nf;
    int nseg;
    int fr_w[NF_MAX];
    int fr_h[NF_MAX];
    int fr_seg[NF_MAX];
    bit fr_present[NF_MAX];
    bit fr_valid[NF_MAX];
    bit fr_zero[NF_MAX];
    bit fr_missing[NF_MAX];
    bit fr_flush[NF_MAX];
    int cp_base[NF_MAX];                     // global proxy row of the frame's first row
    int blk_base[NF_MAX];                    // global block row
    int rp_base[NF_MAX];                     // reference proxy row since the flush
    int ref_base[NF_MAX];                    // reference row since the flush
    logic [CFG_W-1:0] fr_cfg[NF_MAX];
    logic [11:0] cur_img[NF_MAX][HMAX][WMAX];
    bit row_flag[NF_MAX][HMAX];
    logic [11:0] ref_img[NI_MAX][HMAX][WMAX];
    bit ref_bad[NI_MAX][HMAX];
    int vec_dy[NF_MAX][KMAX][JMAX];          // Bayer pixels
    int vec_dx[NF_MAX][KMAX][JMAX];
    bit vec_poison[NF_MAX][KMAX];

    // fill jobs in fill order, a speculative one ends its segment
    int nj;
    int job_img[NI_MAX];
    int job_src[NI_MAX];                     // frame whose output rows gate the fill
    int job_entries[NI_MAX];
    int job_w[NI_MAX];
    int job_h[NI_MAX];
    int job_seg[NI_MAX];
    bit job_spec[NI_MAX];

    // free-running row counts: a minus b modulo 2^CNT_W
    function automatic int cnt_diff(int a, logic [CNT_W-1:0] b);
        logic [CNT_W-1:0] d;
        d = CNT_W'(a) - b;
        return int'(d);
    endfunction

    function automatic int entries_per_row(int w);
        return (w + E - 1) / E;
    endfunction

    function automatic int mirror(int v, int n);
        if (v < 0) return -v;
        if (v > n - 1) return 2 * (n - 1) - v;
        return v;
    endfunction

    function automatic logic [CFG_W-1:0] make_cfg(int f);
        logic [CFG_W-1:0] c;
        for (int i = 0; i < CFG_W; i++) c[i] = 1'(rnd(RS_PLAN));
        c[CFG_WIDTH_LSB+:WIDTH_W]   = WIDTH_W'(fr_w[f]);
        c[CFG_HEIGHT_LSB+:HEIGHT_W] = HEIGHT_W'(fr_h[f]);
        c[CFG_TEMPORAL_EN]          = fr_valid[f] | 1'(rnd(RS_PLAN));
        c[CFG_FORCE_ZERO]           = fr_zero[f];
        c[CFG_SCENE_CUT]            = 1'b0;
        c[CFG_SEQ_LSB+:FSEQ_W]      = FSEQ_W'(f);
        c[CFG_REF_PRESENT]          = fr_present[f];
        c[CFG_REF_VALID]            = fr_valid[f];
        c[CFG_MISSING_SOF]          = fr_missing[f];
        return c;
    endfunction

    // legal proxy displacement range of one block along one axis
    function automatic void legal_range(int first, int size, bit moving, output int lo, output int hi);
        int last;
        last = (first + 3 < size - 1) ? first + 3 : size - 1;
        lo = (-first > -R) ? -first : -R;
        hi = (size - 1 - last < R) ? size - 1 - last : R;
        if (!moving) begin
            lo = 0;
            hi = 0;
        end
    endfunction

    task automatic plan_frames();
        int f;
        int w;
        int h;
        int nfs;
        int seg_rp;
        int seg_ref;
        int cp_acc;
        int blk_acc;
        int widths[3];
        int heights[3];
        widths  = '{16, 20, 64};
        heights = '{8, 10, 24};
        nseg    = pick(RS_PLAN, 4, 6);
        f       = 0;
        nj      = 0;
        cp_acc  = 0;
        blk_acc = 0;
        for (int s = 0; s < nseg; s++) begin
            w       = widths[pick(RS_PLAN, 0, 2)];
            h       = heights[pick(RS_PLAN, 0, 2)];
            nfs     = pick(RS_PLAN, 2, 3);
            seg_rp  = 0;
            seg_ref = 0;
            for (int i = 0; i < nfs; i++) begin
                fr_w[f]       = w;
                fr_h[f]       = h;
                fr_seg[f]     = s;
                fr_present[f] = (i > 0);
                fr_valid[f]   = fr_present[f] && (pick(RS_PLAN, 0, 4) != 0);
                fr_zero[f]    = fr_valid[f] && (pick(RS_PLAN, 0, 5) == 0);
                fr_missing[f] = (pick(RS_PLAN, 0, 7) == 0);
                fr_flush[f]   = (i == 0) && (s > 0 || pick(RS_PLAN, 0, 1) == 1);
                cp_base[f]    = cp_acc;
                blk_base[f]   = blk_acc;
                rp_base[f]    = seg_rp;
                ref_base[f]   = seg_ref;
                cp_acc += h / 2;
                blk_acc += (h + 7) / 8;
                for (int y = 0; y < h; y++) begin
                    row_flag[f][y] = fr_missing[f] || (pick(RS_PLAN, 0, 9) == 0);
                    for (int x = 0; x < w; x++) cur_img[f][y][x] = 12'(rnd(RS_PLAN));
                end
                if (fr_present[f]) begin
                    for (int y = 0; y < h; y++) begin
                        ref_bad[f][y] = (pick(RS_PLAN, 0, 9) == 0);
                        for (int x = 0; x < w; x++) ref_img[f][y][x] = 12'(rnd(RS_PLAN));
                    end
                    job_img[nj]     = f;
                    job_src[nj]     = f - 1;
                    job_entries[nj] = h * entries_per_row(w);
                    job_w[nj]       = w;
                    job_h[nj]       = h;
                    job_seg[nj]     = s;
                    job_spec[nj]    = 1'b0;
                    nj++;
                    seg_rp += h / 2;
                    seg_ref += h;
                end
                plan_vectors(f);
                fr_cfg[f] = make_cfg(f);
                f++;
            end
            if (s < nseg - 1 && pick(RS_PLAN, 0, 3) != 0) begin
                int img;
                int rows;
                img  = NF_MAX + s;
                rows = (h < 2 * RPROXY_ROWS) ? h : 2 * RPROXY_ROWS;
                for (int y = 0; y < h; y++) begin
                    ref_bad[img][y] = (pick(RS_PLAN, 0, 9) == 0);
                    for (int x = 0; x < w; x++) ref_img[img][y][x] = 12'(rnd(RS_PLAN));
                end
                job_img[nj]     = img;
                job_src[nj]     = f - 1;
                job_entries[nj] = pick(RS_PLAN, 1, rows * entries_per_row(w));
                job_w[nj]       = w;
                job_h[nj]       = h;
                job_seg[nj]     = s;
                job_spec[nj]    = 1'b1;
                nj++;
            end
        end
        nf = f;
    endtask

    task automatic plan_vectors(int f);
        int w;
        int h;
        int nk;
        int nb;
        int lo;
        int hi;
        int dy;
        int dx;
        int prev_dy;
        bit moving;
        w       = fr_w[f];
        h       = fr_h[f];
        nk      = (h + 7) / 8;
        nb      = (w + 7) / 8;
        moving  = fr_valid[f] && !fr_zero[f];
        prev_dy = 99;
        for (int k = 0; k < nk; k++) begin
            vec_poison[f][k] = 1'b0;
            if (fr_present[f]) begin
                for (int q = 8 * k - 2 * R; q <= 8 * k + 7 + 2 * R; q++) begin
                    if (q >= 0 && q < h && ref_bad[f][q]) vec_poison[f][k] = 1'b1;
                end
            end
            for (int j = 0; j < nb; j++) begin
                legal_range(4 * j, w / 2, moving, lo, hi);
                // edge columns favour the widest legal step and a step of 4 pixels
                dx = pick(RS_PLAN, lo, hi);
                if (j == 0 && pick(RS_PLAN, 0, 2) != 0) dx = (pick(RS_PLAN, 0, 1) == 1 || hi < 2) ? hi : 2;
                if (j == nb - 1 && pick(RS_PLAN, 0, 2) != 0) dx = (pick(RS_PLAN, 0, 1) == 1 || lo > -2) ? lo : -2;
                legal_range(4 * k, h / 2, moving, lo, hi);
                dy = pick(RS_PLAN, lo, hi);
                for (int t = 0; t < 4 && dy == prev_dy && lo != hi; t++) dy = pick(RS_PLAN, lo, hi);
                prev_dy = dy;
                vec_dy[f][k][j] = 2 * dy;
                vec_dx[f][k][j] = 2 * dx;
            end
        end
    endtask

    // MONITOR STATE
    longint cycle = 0;
    longint last_progress = 0;
    longint flush_cycle = -100;
    int watchdog = 20000;
    bit ing_acc_evt = 1'b0;
    bit fill_acc_evt = 1'b0;
    bit flush_req = 1'b0;
    int flush_seg = 0;
    int flush_next_job = 0;
    bit run_done = 1'b0;

    int ing_rows_done[NF_MAX];
    int ing_mon_f = 0;
    int win_f = 0;
    int win_y = 0;
    int win_c = 0;
    int win_rows_done[NF_MAX];
    longint win_last_cycle[NF_MAX];
    int win_frames_done = 0;
    int win_beats = 0;
    int blk_rows_done = 0;
    int ref_allowed = 0;
    int cp_f = 0;
    int cp_p = 0;
    int cp_k = 0;
    int cp_rows_rcvd = 0;
    int cp_entries = 0;
    int rp_job = 0;
    int rp_p = 0;
    int rp_k = 0;
    int rp_rows_rcvd = 0;
    int rp_entries = 0;
    logic [VEC_ENTRY_W-1:0] vec_rdata_q;
    logic [VEC_ENTRY_W-1:0] vec_mem[2][VSLOT];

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
        $display("band: %0d frames, %0d window beats, %0d current pairs, %0d reference pairs",
                 nf, win_beats, cp_entries, rp_entries);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_band failed");
`endif
        $finish;
    endtask

    function automatic bit cnt_le(int a, logic [CNT_W-1:0] b);
        // b <= a for free-running counts
        logic [CNT_W-1:0] d;
        d = CNT_W'(a) - b;
        return d < (1 << (CNT_W - 1));
    endfunction

    // WINDOW CHECK
    task automatic check_window();
        int f;
        int w;
        int h;
        int x0;
        int k;
        int j;
        int dy;
        int dx;
        int need;
        int beats;
        bit flag;
        bit ok;
        logic [WIN_W-1:0] exp_win;
        logic [BEAT_W-1:0] exp_mc;
        string why;
        f  = win_f;
        if (f >= nf) begin
            fail($sformatf("window beat after the last frame"));
            return;
        end
        w     = fr_w[f];
        h     = fr_h[f];
        beats = w / P;
        x0    = win_c * P;
        k     = win_y / 8;
        j     = x0 / 8;
        dy    = vec_dy[f][k][j];
        dx    = vec_dx[f][k][j];
        for (int a = 0; a < WIN_ROWS; a++) begin
            for (int b = 0; b < WIN_COLS; b++) begin
                exp_win[(a*WIN_COLS+b)*PIX_W+:PIX_W] =
                    cur_img[f][mirror(win_y - 4 + 2 * a, h)][mirror(x0 - 4 + b, w)];
            end
        end
        for (int i = 0; i < P; i++) exp_mc[i*PIX_W+:PIX_W] = ref_img[f][win_y+dy][x0+i+dx];
        flag = 1'b0;
        for (int y = win_y - 4; y <= win_y + 4; y++) begin
            if (y >= 0 && y < h && row_flag[f][y]) flag = 1'b1;
        end
        ok  = 1'b1;
        why = "";
        if (band_win_data !== exp_win) begin
            ok = 1'b0;
            why = {why, " data"};
        end
        if (fr_present[f] && band_win_side[SIDE_MC_LSB+:BEAT_W] !== exp_mc) begin
            ok = 1'b0;
            why = {why, $sformatf(" mc(seen %h expected %h vector %0d,%0d)",
                                  band_win_side[SIDE_MC_LSB+:BEAT_W], exp_mc, dy, dx)};
        end
        if (band_win_side[SIDE_CTX] !== f[0]) begin
            ok = 1'b0;
            why = {why, " ctx"};
        end
        if (band_win_side[SIDE_SOF] !== (win_y == 0 && win_c == 0)) begin
            ok = 1'b0;
            why = {why, " sof"};
        end
        if (band_win_side[SIDE_EOL] !== (win_c == beats - 1)) begin
            ok = 1'b0;
            why = {why, " eol"};
        end
        if (band_win_side[SIDE_EOF] !== (win_c == beats - 1 && win_y == h - 1)) begin
            ok = 1'b0;
            why = {why, " eof"};
        end
        if (band_win_side[SIDE_FLAG] !== flag) begin
            ok = 1'b0;
            why = {why, $sformatf(" flag(seen %b)", band_win_side[SIDE_FLAG])};
        end
        if (band_win_side[SIDE_POISON] !== vec_poison[f][k]) begin
            ok = 1'b0;
            why = {why, $sformatf(" poison(seen %b)", band_win_side[SIDE_POISON])};
        end
        if (tnr_credit !== 1'b1) begin
            ok = 1'b0;
            why = {why, " issued without tnr_credit"};
        end
        need = (win_y + LINE_DELAY < h) ? win_y + LINE_DELAY : h;
        if (ing_rows_done[f] < need) begin
            ok = 1'b0;
            why = {why, $sformatf(" line delay(%0d input rows complete, %0d needed)", ing_rows_done[f], need)};
        end
        if (cnt_le(blk_base[f] + k, me_vec_rows)) begin
            ok = 1'b0;
            why = {why, " before its vectors were written"};
        end
        if (ok) n_pass++;
        else fail($sformatf("window frame %0d row %0d beat %0d:%s", f, win_y, win_c, why));

        // advance
        win_beats++;
        if (win_c == beats - 1) begin
            win_rows_done[f] = win_y + 1;
            if (fr_present[f]) begin
                ref_allowed = ref_base[f] + ((win_y == h - 1) ? h : ((win_y - 2 * R + 1 > 0) ? win_y - 2 * R + 1 : 0));
            end
            if (win_y % 8 == 7 || win_y == h - 1) blk_rows_done++;
            win_c = 0;
            if (win_y == h - 1) begin
                win_y = 0;
                win_last_cycle[f] = cycle;
                win_f++;
                win_frames_done++;
            end else begin
                win_y++;
            end
        end else begin
            win_c++;
        end
    endtask

    // CURRENT PAIR CHECK
    task automatic check_cp();
        int f;
        int w;
        int epr;
        logic [2*ENTRY_W-1:0] exp;
        bit ok;
        string why;
        f = cp_f;
        if (f >= nf) begin
            fail("current pair after the last frame");
            return;
        end
        w   = fr_w[f];
        epr = entries_per_row(w);
        for (int i = 0; i < E; i++) begin
            int x;
            x = cp_k * E + i;
            exp[i*PIX_W+:PIX_W]           = (x < w) ? cur_img[f][2*cp_p][x] : 12'd0;
            exp[ENTRY_W+i*PIX_W+:PIX_W]   = (x < w) ? cur_img[f][2*cp_p+1][x] : 12'd0;
        end
        ok  = 1'b1;
        why = "";
        if (band_cp_data !== exp) begin
            ok = 1'b0;
            why = {why, " data"};
        end
        if (band_cp_eol !== (cp_k == epr - 1)) begin
            ok = 1'b0;
            why = {why, " eol"};
        end
        if (band_cp_sof !== (cp_p == 0 && cp_k == 0)) begin
            ok = 1'b0;
            why = {why, " sof"};
        end
        if (band_cp_ctx !== f[0]) begin
            ok = 1'b0;
            why = {why, " ctx"};
        end
        if (cp_k == 0 && !(cnt_diff(cp_base[f] + cp_p, me_cp_done) < CPROXY_ROWS)) begin
            ok = 1'b0;
            why = {why, $sformatf(" started without credit (me_cp_done %0d)", me_cp_done)};
        end
        if (ok) n_pass++;
        else fail($sformatf("current pair frame %0d proxy row %0d entry %0d:%s", f, cp_p, cp_k, why));
        cp_entries++;
        if (cp_k == epr - 1) begin
            cp_k = 0;
            cp_rows_rcvd++;
            if (cp_p == fr_h[f] / 2 - 1) begin
                cp_p = 0;
                cp_f++;
            end else begin
                cp_p++;
            end
        end else begin
            cp_k++;
        end
    endtask

    // REFERENCE PAIR CHECK
    task automatic check_rp();
        int jb;
        int img;
        int w;
        int epr;
        logic [2*ENTRY_W-1:0] exp;
        bit ok;
        string why;
        jb = rp_job;
        if (jb >= nj) begin
            fail("reference pair without a filled reference row");
            return;
        end
        img = job_img[jb];
        w   = job_w[jb];
        epr = entries_per_row(w);
        for (int i = 0; i < E; i++) begin
            int x;
            x = rp_k * E + i;
            exp[i*PIX_W+:PIX_W]         = (x < w) ? ref_img[img][2*rp_p][x] : 12'd0;
            exp[ENTRY_W+i*PIX_W+:PIX_W] = (x < w) ? ref_img[img][2*rp_p+1][x] : 12'd0;
        end
        ok  = 1'b1;
        why = "";
        if (band_rp_data !== exp) begin
            ok = 1'b0;
            why = {why, " data"};
        end
        if (band_rp_eol !== (rp_k == epr - 1)) begin
            ok = 1'b0;
            why = {why, " eol"};
        end
        if (rp_k == epr - 1 && band_rp_poison !== (ref_bad[img][2*rp_p] | ref_bad[img][2*rp_p+1])) begin
            ok = 1'b0;
            why = {why, " poison"};
        end
        if (band_ref_busy !== 1'b1) begin
            ok = 1'b0;
            why = {why, " busy low"};
        end
        if (rp_k == 0 && !(cnt_diff(rp_rows_rcvd, me_rp_done) < RPROXY_ROWS)) begin
            ok = 1'b0;
            why = {why, $sformatf(" started without credit (me_rp_done %0d)", me_rp_done)};
        end
        if (ok) n_pass++;
        else fail($sformatf("reference pair job %0d proxy row %0d entry %0d:%s", jb, rp_p, rp_k, why));
        rp_entries++;
        if (rp_k == epr - 1) begin
            rp_k = 0;
            rp_rows_rcvd++;
            if (rp_p == job_h[jb] / 2 - 1) begin
                rp_p = 0;
                rp_job++;
            end else begin
                rp_p++;
            end
        end else begin
            rp_k++;
        end
    endtask

    // POSEDGE MONITOR
    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;
            ing_acc_evt  = ing_valid && band_ready;
            fill_acc_evt = rd_fill_valid && band_fill_ready;
            if (band_win_valid === 1'b1) check_window();
            if (band_cp_valid === 1'b1) check_cp();
            if (band_rp_valid === 1'b1) check_rp();
            vec_rdata_q = vec_mem[band_vec_raddr[BLOCK_AW]][band_vec_raddr[BLOCK_AW-1:0]];

            // row releases never run ahead of the rows' last use
            if (cycle > flush_cycle + 2 && !cnt_le(ref_allowed, band_ref_released)) begin
                fail($sformatf("band_ref_released %0d ahead of the %0d reference rows whose last output row was issued",
                               band_ref_released, ref_allowed));
            end
            if (!cnt_le(blk_rows_done, band_vec_done)) begin
                fail($sformatf("band_vec_done %0d ahead of the %0d block rows issued", band_vec_done, blk_rows_done));
            end

            // input rows
            if (ing_acc_evt && ing_eol) begin
                ing_rows_done[ing_mon_f]++;
                if (ing_eof) ing_mon_f++;
            end

            if (regs_flush) begin
                rp_job       = flush_next_job;
                rp_p         = 0;
                rp_k         = 0;
                rp_rows_rcvd = 0;
                ref_allowed  = 0;
                flush_cycle  = cycle;
            end

            if (ing_acc_evt || fill_acc_evt || band_win_valid || band_cp_valid || band_rp_valid) last_progress = cycle;
            if (!run_done && cycle - last_progress > longint'(watchdog)) begin
                fail($sformatf("watchdog: no progress for %0d cycles (window frame %0d row %0d, input frame %0d, pairs %0d/%0d)",
                               watchdog, win_f, win_y, ing_mon_f, cp_f, rp_job));
                finish_run();
            end
        end
    end

    // VECTOR READ PORT
    always @(negedge clk) me_vec_rdata = vec_rdata_q;

    // CREDIT
    int credit_hold = 0;
    always @(negedge clk) begin
        if (credit_hold > 0) begin
            credit_hold--;
        end else if (pick(RS_CREDIT, 0, 99) < 2) begin
            tnr_credit  = 1'b0;
            credit_hold = pick(RS_CREDIT, 1, 60);
        end else begin
            tnr_credit = (pick(RS_CREDIT, 0, 99) < 80);
        end
    end

    // INGRESS
    task automatic ing_thread();
        int w;
        int h;
        int gap;
        int slot;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            w = fr_w[f];
            h = fr_h[f];
            if (fr_flush[f]) begin
                while (win_frames_done < f) @(negedge clk);
                repeat (pick(RS_ING, 30, 80)) @(negedge clk);
                if (band_ref_released !== CNT_W'(ref_allowed)) begin
                    fail($sformatf("before the flush of frame %0d: band_ref_released %0d, %0d rows used",
                                   f, band_ref_released, ref_allowed));
                end else begin
                    n_pass++;
                end
                flush_seg = fr_seg[f];
                flush_req = 1'b1;
                while (flush_req) @(negedge clk);
            end

            // a context is free once the frame two back has closed
            if (f >= 2) begin
                while (win_frames_done < f - 1 || cycle < win_last_cycle[f-2] + 30) @(negedge clk);
            end
            slot = f % 2;
            regs_cfg[slot*CFG_W+:CFG_W] = fr_cfg[f];
            repeat (pick(RS_ING, 1, 4)) @(negedge clk);

            for (int y = 0; y < h; y++) begin
                for (int c = 0; c < w / P; c++) begin
                    ing_valid = 1'b1;
                    for (int i = 0; i < P; i++) ing_data[i*PIX_W+:PIX_W] = cur_img[f][y][c*P+i];
                    ing_ctx = slot[0];
                    ing_sof = (y == 0 && c == 0);
                    ing_eol = (c == w / P - 1);
                    ing_eof = ing_eol && (y == h - 1);
                    ing_flag = ing_eol ? row_flag[f][y] : 1'(rnd(RS_ING));
                    @(negedge clk);
                    while (!ing_acc_evt) @(negedge clk);
                    ing_valid = 1'b0;
                    ing_data  = BEAT_W'({2{rnd(RS_ING)}});
                    ing_flag  = 1'(rnd(RS_ING));
                    gap = pick(RS_ING, 0, 99);
                    if (gap < 70) gap = 0;
                    else if (gap < 95) gap = pick(RS_ING, 1, 3);
                    else gap = pick(RS_ING, 10, 3 * w);
                    repeat (gap) @(negedge clk);
                end
            end
        end
    endtask

    // REFERENCE FILL AND FLUSH
    task automatic fill_thread();
        int jcur;
        int e;
        int fill_seg;
        int rows_started;
        int gap;
        int flush_phase;
        int flush_wait;
        bit presenting;
        jcur         = 0;
        e            = 0;
        fill_seg     = 0;
        rows_started = 0;
        gap          = 0;
        flush_phase  = 0;
        flush_wait   = 0;
        presenting   = 1'b0;
        forever begin
            @(negedge clk);
            if (fill_acc_evt && presenting) begin
                e++;
                presenting = 1'b0;
            end
            regs_flush = 1'b0;
            if (flush_phase == 0 && flush_req) begin
                rd_fill_valid = 1'b0;
                presenting    = 1'b0;
                flush_phase   = 1;
                flush_wait    = pick(RS_FILL, 4, 8);
            end
            if (flush_phase == 1) begin
                flush_wait--;
                if (flush_wait == 0) begin
                    flush_next_job = nj;
                    for (int i = nj - 1; i >= 0; i--) if (job_seg[i] >= flush_seg) flush_next_job = i;
                    regs_flush  = 1'b1;
                    flush_phase = 2;
                end
                continue;
            end
            if (flush_phase == 2) begin
                me_rp_done   = '0;
                rows_started = 0;
                jcur         = flush_next_job;
                e            = 0;
                fill_seg     = flush_seg;
                flush_phase  = 0;
                flush_req    = 1'b0;
                continue;
            end
            if (presenting) continue;
            rd_fill_valid  = 1'b0;
            rd_fill_data   = ENTRY_W'({6{rnd(RS_FILL)}});
            rd_fill_eol    = 1'(rnd(RS_FILL));
            rd_fill_poison = 1'(rnd(RS_FILL));
            if (jcur >= nj || job_seg[jcur] != fill_seg) continue;
            if (e == job_entries[jcur]) begin
                if (!job_spec[jcur]) begin
                    jcur++;
                    e = 0;
                end
                continue;
            end
            if (gap > 0) begin
                gap--;
                continue;
            end
            begin
                int epr;
                int q;
                int k;
                int img;
                epr = entries_per_row(job_w[jcur]);
                q   = e / epr;
                k   = e % epr;
                img = job_img[jcur];
                if (k == 0) begin
                    if (!(cnt_diff(rows_started, band_ref_released) < REF_ROWS)) continue;
                    if (win_rows_done[job_src[jcur]] <= q && win_f <= job_src[jcur]) continue;
                    rows_started++;
                end
                for (int i = 0; i < E; i++) begin
                    int x;
                    x = k * E + i;
                    rd_fill_data[i*PIX_W+:PIX_W] = (x < job_w[jcur]) ? ref_img[img][q][x] : 12'd0;
                end
                rd_fill_eol    = (k == epr - 1);
                rd_fill_poison = rd_fill_eol ? ref_bad[img][q] : 1'(rnd(RS_FILL));
                rd_fill_valid  = 1'b1;
                presenting     = 1'b1;
                gap = pick(RS_FILL, 0, 99);
                if (gap < 75) gap = 0;
                else if (gap < 97) gap = pick(RS_FILL, 1, 4);
                else gap = pick(RS_FILL, 20, 200);
            end
        end
    endtask

    // MOTION SEARCH STAND-IN
    task automatic me_thread();
        int w;
        int h;
        int hp;
        int g;
        int rel;
        int need;
        int nb;
        @(negedge clk);
        for (int f = 0; f < nf; f++) begin
            w  = fr_w[f];
            h  = fr_h[f];
            hp = h / 2;
            nb = (w + 7) / 8;
            for (int q = 0; q < hp; q++) begin
                while (cp_rows_rcvd < cp_base[f] + q + 1) @(negedge clk);
                if (fr_present[f]) begin
                    need = (q + R < hp - 1) ? q + R : hp - 1;
                    while (rp_rows_rcvd < rp_base[f] + need + 1) @(negedge clk);
                end
                repeat (pick(RS_ME, 0, w / 2)) @(negedge clk);
                me_cp_done = CNT_W'(cp_base[f] + q + 1);
                if (fr_present[f]) begin
                    rel = (q == hp - 1) ? hp : ((q - R + 1 > 0) ? q - R + 1 : 0);
                    me_rp_done = CNT_W'(rp_base[f] + rel);
                end
                if (q % 4 == 3 || q == hp - 1) begin
                    g = blk_base[f] + q / 4;
                    while (!(cnt_diff(g, band_vec_done) < 2)) @(negedge clk);
                    for (int j = 0; j < nb; j++) begin
                        vec_mem[g%2][j] = {vec_poison[f][q/4], 4'(vec_dy[f][q/4][j]), 4'(vec_dx[f][q/4][j])};
                    end
                    me_vec_rows = CNT_W'(g + 1);
                end
                @(negedge clk);
            end
        end
    endtask

    // MAIN
    initial begin
        longint unsigned seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        for (int i = 0; i < 5; i++) rng[i] = 64'h9E3779B97F4A7C15 * (seed + 64'(i) + 1) ^ 64'hD1B54A32D192ED03;
        for (int i = 0; i < NF_MAX; i++) begin
            ing_rows_done[i]  = 0;
            win_rows_done[i]  = 0;
            win_last_cycle[i] = 0;
        end
        for (int s = 0; s < 2; s++) for (int j = 0; j < VSLOT; j++) vec_mem[s][j] = '0;
        plan_frames();
        $display("band: seed %0d, %0d frames in %0d segments, %0d fill jobs, P %0d, R %0d",
                 seed, nf, nseg, nj, P, R);
        for (int f = 0; f < nf; f++) begin
            $display("  frame %0d: %0dx%0d segment %0d present %0b valid %0b zero %0b missing %0b flush %0b",
                     f, fr_w[f], fr_h[f], fr_seg[f], fr_present[f], fr_valid[f], fr_zero[f], fr_missing[f],
                     fr_flush[f]);
        end

        ing_valid      = 1'b0;
        ing_data       = '0;
        ing_ctx        = 1'b0;
        ing_sof        = 1'b0;
        ing_eol        = 1'b0;
        ing_eof        = 1'b0;
        ing_flag       = 1'b0;
        rd_fill_valid  = 1'b0;
        rd_fill_data   = '0;
        rd_fill_eol    = 1'b0;
        rd_fill_poison = 1'b0;
        me_cp_done     = '0;
        me_rp_done     = '0;
        me_vec_rows    = '0;
        tnr_credit     = 1'b0;
        regs_flush     = 1'b0;
        regs_cfg       = '0;
        vec_rdata_q    = '0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        fork
            ing_thread();
            fill_thread();
            me_thread();
        join_none

        while (win_frames_done < nf) @(negedge clk);
        repeat (200) @(negedge clk);
        run_done = 1'b1;

        // closing state
        if (band_vec_done === CNT_W'(blk_rows_done)) n_pass++;
        else fail($sformatf("band_vec_done %0d at the end, %0d block rows issued", band_vec_done, blk_rows_done));
        if (band_ref_released === CNT_W'(ref_allowed)) n_pass++;
        else fail($sformatf("band_ref_released %0d at the end, %0d rows used", band_ref_released, ref_allowed));
        if (cp_f == nf && cp_p == 0 && cp_k == 0) n_pass++;
        else fail($sformatf("current pairs end at frame %0d proxy row %0d entry %0d", cp_f, cp_p, cp_k));
        if (rp_job == nj && rp_p == 0 && rp_k == 0) n_pass++;
        else fail($sformatf("reference pairs end at job %0d proxy row %0d entry %0d", rp_job, rp_p, rp_k));
        if (ing_mon_f == nf) n_pass++;
        else fail($sformatf("%0d of %0d frames entered", ing_mon_f, nf));
        finish_run();
    end

endmodule
