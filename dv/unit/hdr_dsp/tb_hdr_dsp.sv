module tb_hdr_dsp #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
);

`include "stn_hdr_defs.vh"

    localparam BMAX = 100000;                // beats
    localparam FMAX = 400;                   // frames
    localparam FULL_RATE_FRAMES = 3;         // frames sent with no gap at all
    localparam FLAG_W = 5;                   // {odd, eof, eol, sol, sof}

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic [2*HDR_CFG_W-1:0] regs_cfg;
    logic ring_valid;
    logic [HDR_WIN_W-1:0] ring_hg_data;
    logic [HDR_WIN_W-1:0] ring_lg_data;
    logic [HDR_WIN_ROWS-1:0] ring_hg_flags;
    logic [HDR_WIN_ROWS-1:0] ring_lg_flags;
    logic ring_ctx;
    logic ring_sof;
    logic ring_sol;
    logic ring_eol;
    logic ring_eof;
    logic ring_odd;
    wire motion_valid;
    wire [HDR_RAW_BEAT_W-1:0] motion_hg;
    wire [HDR_RAW_BEAT_W-1:0] motion_lg;
    wire [HDR_WM_BEAT_W-1:0] motion_wm;
    wire motion_ctx;
    wire motion_sof;
    wire motion_eol;
    wire motion_eof;
    wire motion_hg_flag;
    wire motion_lg_flag;
    wire merge_valid;
    wire [HDR_OUT_W-1:0] merge_data;
    wire merge_ctx;
    wire merge_sof;
    wire merge_eol;
    wire merge_eof;
    wire merge_hg_flag;
    wire merge_lg_flag;
    wire merge_stat_valid;
    wire merge_stat_ctx;
    wire [HDR_PPC-1:0] merge_stat_low_wm;
    wire [HDR_PPC-1:0] merge_stat_sat;

    stn_hdr_motion #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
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

    stn_hdr_merge #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_merge (
        .clk              (clk),
        .rst_n            (rst_n),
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

    // RANDOM STREAMS: 0 gaps, 1 modes
    logic [63:0] rng[2];
`include "stn_unit_rand.svh"

    // VECTORS
    int nb = 0;
    int nf = 0;
    logic [HDR_CFG_W-1:0] f_cfg[FMAX];
    int f_ctx[FMAX];
    int b_frame[BMAX];
    logic [FLAG_W-1:0] b_flags[BMAX];
    logic [HDR_WIN_W-1:0] b_hg[BMAX];
    logic [HDR_WIN_W-1:0] b_lg[BMAX];
    logic [HDR_WIN_ROWS-1:0] b_hg_rows[BMAX];
    logic [HDR_WIN_ROWS-1:0] b_lg_rows[BMAX];
    logic [HDR_WM_BEAT_W-1:0] b_wm[BMAX];
    logic [HDR_OUT_W-1:0] b_out[BMAX];
    logic [HDR_PPC-1:0] b_low[BMAX];
    logic [HDR_PPC-1:0] b_sat[BMAX];

    // RESULTS
    int n_pass = 0;
    int n_fail = 0;
    int n_print = 0;
    longint cycle = 0;
    int watchdog = 200000;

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

    task automatic load_vectors(string path);
        int fd;
        int code;
        int ctx;
        int flags;
        int hg_rows;
        int lg_rows;
        string line;
        logic [HDR_CFG_W-1:0] cfg;
        logic [HDR_WIN_W-1:0] hg;
        logic [HDR_WIN_W-1:0] lg;
        logic [HDR_WM_BEAT_W-1:0] wm;
        logic [HDR_OUT_W-1:0] out;
        logic [HDR_PPC-1:0] low;
        logic [HDR_PPC-1:0] sat;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail($sformatf("cannot open the vector file %s", path));
            return;
        end
        while (!$feof(fd)) begin
            code = $fgets(line, fd);
            if (code <= 0 || line.len() < 2) continue;
            if (line.substr(0, 1) == "F ") begin
                code = $sscanf(line, "F %d %h", ctx, cfg);
                f_cfg[nf] = cfg;
                f_ctx[nf] = ctx;
                nf++;
            end else if (line.substr(0, 1) == "B ") begin
                code = $sscanf(line, "B %h %h %h %h %h %h %h %h %h", flags, hg, lg, hg_rows, lg_rows, wm, out, low,
                               sat);
                if (code != 9 || nf == 0 || nb >= BMAX) begin
                    fail($sformatf("bad vector line: %s", line));
                    continue;
                end
                b_frame[nb] = nf - 1;
                b_flags[nb] = FLAG_W'(flags);
                b_hg[nb] = hg;
                b_lg[nb] = lg;
                b_hg_rows[nb] = HDR_WIN_ROWS'(hg_rows);
                b_lg_rows[nb] = HDR_WIN_ROWS'(lg_rows);
                b_wm[nb] = wm;
                b_out[nb] = out;
                b_low[nb] = low;
                b_sat[nb] = sat;
                nb++;
            end
        end
        $fclose(fd);
    endtask

    // RING
    // Beats are presented on the ring ports with random gaps. A frame's context
    // is written when its first beat is presented, once the frame that used the
    // context before it has left the merge.
    int issue_next = 0;
    int frames_done = 0;
    bit full_rate = 1'b1;
    int issue_mode = 0;
    int mode_left = 0;
    int edge_hold = 0;
    longint ring_cycle[BMAX];

    function automatic bit frame_may_start(int f);
        return f < 2 || frames_done >= f - 1;
    endfunction

    // Mode 3 pauses at row edges: before the second and before the last beat.
    function automatic bit issue_wish();
        case (issue_mode)
            0: return 1'b1;
            1: return pick(0, 0, 99) < 75;
            2: return pick(0, 0, 99) < 30;
            3: begin
                if (edge_hold > 0) begin
                    edge_hold--;
                    return 1'b0;
                end
                if (issue_next > 0 && (b_flags[issue_next][2] || b_flags[issue_next-1][1]) && pick(0, 0, 1) == 0) begin
                    edge_hold = pick(0, 0, 30);
                    return 1'b0;
                end
                return 1'b1;
            end
            default: return pick(0, 0, 99) < 95;
        endcase
    endfunction

    task automatic present(int i);
        ring_valid = 1'b1;
        ring_hg_data = b_hg[i];
        ring_lg_data = b_lg[i];
        ring_hg_flags = b_hg_rows[i];
        ring_lg_flags = b_lg_rows[i];
        ring_ctx = 1'(f_ctx[b_frame[i]]);
        {ring_odd, ring_eof, ring_eol, ring_sol, ring_sof} = b_flags[i];
    endtask

    // Idle ports carry noise, which the units must ignore.
    task automatic idle();
        ring_valid = 1'b0;
        ring_hg_data = {HDR_WIN_W{1'b1}} ^ (HDR_WIN_W'(rnd(1)) << 7);
        ring_lg_data = HDR_WIN_W'(rnd(1));
        ring_hg_flags = HDR_WIN_ROWS'(rnd(1));
        ring_lg_flags = HDR_WIN_ROWS'(rnd(1));
        {ring_odd, ring_eof, ring_eol, ring_sol, ring_sof, ring_ctx} = 6'(rnd(1));
    endtask

    // driven at the falling edge for the next rising edge
    task automatic drive_cycle();
        bit want;
        if (!full_rate) begin
            if (mode_left == 0) begin
                issue_mode = pick(1, 0, 4);
                mode_left = pick(1, 20, 400);
            end
            mode_left--;
        end
        want = (issue_next < nb) && (full_rate || issue_wish());
        if (want && b_flags[issue_next][0]) begin
            int f;
            f = b_frame[issue_next];
            want = frame_may_start(f);
            if (want) regs_cfg[f_ctx[f]*HDR_CFG_W+:HDR_CFG_W] = f_cfg[f];
        end
        if (want) present(issue_next);
        else idle();
    endtask

    // SCOREBOARD
    int motion_idx = 0;
    int merge_idx = 0;
    int late_beats = 0;                      // beats that waited for the beat to their right
    longint motion_cycle[BMAX];

    function automatic logic [HDR_RAW_BEAT_W-1:0] center_row(logic [HDR_WIN_W-1:0] window);
        return window[HDR_HALF*HDR_RAW_BEAT_W+:HDR_RAW_BEAT_W];
    endfunction

    task automatic check_motion();
        int i;
        longint expect_cycle;
        i = motion_idx;
        if (i >= issue_next) begin
            fail("motion beat with no beat presented");
            return;
        end
        // A beat leaves 21 clocks after the beat to its right was presented, or
        // after its own when it ends its row.
        expect_cycle = b_flags[i][2] ? ring_cycle[i] : ring_cycle[i+1] - 1;
        expect_cycle += HDR_MOTION_LAT;
        if (!b_flags[i][2] && ring_cycle[i+1] > ring_cycle[i] + 1) late_beats++;
        motion_cycle[i] = cycle;
        if (cycle != expect_cycle) begin
            fail($sformatf("beat %0d: motion_valid at %0d, expected at %0d", i, cycle, expect_cycle));
        end
        if (motion_wm !== b_wm[i]) begin
            fail($sformatf("beat %0d (frame %0d): wm %h expected %h", i, b_frame[i], motion_wm, b_wm[i]));
        end
        if (motion_hg !== center_row(b_hg[i]) || motion_lg !== center_row(b_lg[i])) begin
            fail($sformatf("beat %0d: center pixels %h %h expected %h %h", i, motion_hg, motion_lg,
                           center_row(b_hg[i]), center_row(b_lg[i])));
        end
        if ({motion_eof, motion_eol, motion_sof} !== {b_flags[i][3:2], b_flags[i][0]} ||
            motion_ctx !== 1'(f_ctx[b_frame[i]]) ||
            motion_hg_flag !== b_hg_rows[i][HDR_HALF] || motion_lg_flag !== b_lg_rows[i][HDR_HALF]) begin
            fail($sformatf("beat %0d: motion sideband eof %b eol %b sof %b ctx %b flags %b%b, flags %b", i,
                           motion_eof, motion_eol, motion_sof, motion_ctx, motion_lg_flag, motion_hg_flag,
                           b_flags[i]));
        end
        motion_idx++;
    endtask

    task automatic check_merge();
        int i;
        bit ok;
        i = merge_idx;
        ok = 1'b1;
        if (i >= motion_idx) begin
            fail("merge beat with no motion beat");
            return;
        end
        if (cycle != motion_cycle[i] + HDR_MERGE_LAT) begin
            ok = 1'b0;
            fail($sformatf("beat %0d: merge_valid %0d clocks after motion_valid", i, cycle - motion_cycle[i]));
        end
        if (merge_data !== b_out[i]) begin
            ok = 1'b0;
            fail($sformatf("beat %0d (frame %0d): data %h expected %h", i, b_frame[i], merge_data, b_out[i]));
        end
        if ({merge_eof, merge_eol, merge_sof} !== {b_flags[i][3:2], b_flags[i][0]} ||
            merge_ctx !== 1'(f_ctx[b_frame[i]]) ||
            merge_hg_flag !== b_hg_rows[i][HDR_HALF] || merge_lg_flag !== b_lg_rows[i][HDR_HALF]) begin
            ok = 1'b0;
            fail($sformatf("beat %0d: merge sideband eof %b eol %b sof %b ctx %b flags %b%b, flags %b", i,
                           merge_eof, merge_eol, merge_sof, merge_ctx, merge_lg_flag, merge_hg_flag, b_flags[i]));
        end
        if (merge_stat_valid !== 1'b1 || merge_stat_ctx !== 1'(f_ctx[b_frame[i]]) ||
            merge_stat_low_wm !== b_low[i] || merge_stat_sat !== b_sat[i]) begin
            ok = 1'b0;
            fail($sformatf("beat %0d: statistics valid %b ctx %b low_wm %b sat %b, expected low_wm %b sat %b", i,
                           merge_stat_valid, merge_stat_ctx, merge_stat_low_wm, merge_stat_sat, b_low[i],
                           b_sat[i]));
        end
        if (ok) n_pass++;
        if (b_flags[i][3]) frames_done++;
        merge_idx++;
    endtask

    always @(posedge clk) begin
        if (rst_n) begin
            if (ring_valid) begin
                ring_cycle[issue_next] = cycle;
                issue_next++;
                if (full_rate && issue_next < nb && b_frame[issue_next] >= FULL_RATE_FRAMES) full_rate = 1'b0;
            end
            if (motion_valid === 1'b1) check_motion();
            else if (motion_valid !== 1'b0) fail("motion_valid is unknown");
            if (merge_valid === 1'b1) check_merge();
            else if (merge_valid !== 1'b0 || merge_stat_valid !== 1'b0) fail("merge_valid or merge_stat_valid wrong");
            if (motion_valid !== 1'b1 && {motion_sof, motion_eol, motion_eof} !== 3'b000) begin
                fail("motion framing without motion_valid");
            end
            if (merge_valid !== 1'b1 && {merge_sof, merge_eol, merge_eof} !== 3'b000) begin
                fail("merge framing without merge_valid");
            end
            cycle++;
        end
    end

    // MAIN
    initial begin
        longint unsigned seed;
        string path;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        for (int s = 0; s < 2; s++) rng[s] = 64'h9E3779B97F4A7C15 * (seed + 1 + 7 * s) ^ 64'hD1B54A32D192ED03;
        if (!$value$plusargs("vectors=%s", path)) path = "vectors";
        path = $sformatf("%s_p%0d.txt", path, HDR_PPC);
        load_vectors(path);
        $display("hdr_dsp: %0d beats and %0d frames from %s", nb, nf, path);
        regs_cfg = '0;
        idle();
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        while (merge_idx < nb && cycle < longint'(watchdog) * 10) begin
            drive_cycle();
            @(negedge clk);
        end
        idle();
        repeat (HDR_MOTION_LAT + HDR_MERGE_LAT + 5) @(negedge clk);
        if (merge_idx < nb) fail($sformatf("watchdog: %0d of %0d beats came out", merge_idx, nb));
        if (motion_idx != nb) fail($sformatf("%0d motion beats for %0d presented", motion_idx, nb));
        if (late_beats == 0) fail("no beat ever waited for the beat to its right");
        $display("hdr_dsp: %0d beats waited for the beat to their right", late_beats);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_hdr_dsp failed");
`endif
        $finish;
    end

endmodule
