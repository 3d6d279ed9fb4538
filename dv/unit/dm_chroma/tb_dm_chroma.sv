module tb_dm_chroma #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
);

`include "stn_dm_defs.vh"

    localparam BMAX = 20000;                 // beats
    localparam FMAX = 400;                   // frames
    localparam FULL_RATE_FRAMES = 3;         // frames sent with no stall at all

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic [2*DM_CFG_W-1:0] regs_cfg;
    logic ring_issue;
    logic ring_valid;
    logic [DM_CHROMA_WIN_W-1:0] ring_data;
    logic ring_ctx;
    logic ring_sof;
    logic ring_sol;
    logic ring_eol;
    logic ring_eof;
    logic ring_flag;
    wire out_credit;
    wire chroma_valid;
    wire [DM_OUT_W-1:0] chroma_data;
    wire chroma_ctx;
    wire chroma_sof;
    wire chroma_eol;
    wire chroma_eof;
    wire chroma_flag;
    wire m_axis_tvalid;
    logic m_axis_tready;
    wire [DM_OUT_W-1:0] m_axis_tdata;
    wire m_axis_tuser;
    wire m_axis_tlast;
    wire out_frame_done;
    wire out_done_ctx;
    wire out_row_flag;
    wire out_flag_ctx;

    stn_dm_chroma #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .regs_cfg    (regs_cfg),
        .ring_valid  (ring_valid),
        .ring_data   (ring_data),
        .ring_ctx    (ring_ctx),
        .ring_sof    (ring_sof),
        .ring_sol    (ring_sol),
        .ring_eol    (ring_eol),
        .ring_eof    (ring_eof),
        .ring_flag   (ring_flag),
        .chroma_valid(chroma_valid),
        .chroma_data (chroma_data),
        .chroma_ctx  (chroma_ctx),
        .chroma_sof  (chroma_sof),
        .chroma_eol  (chroma_eol),
        .chroma_eof  (chroma_eof),
        .chroma_flag (chroma_flag)
    );

    stn_stream_out #(
        .DATA_W(DM_OUT_W),
        .DEPTH (DM_OUT_DEPTH),
        .FLAGS (1)
    ) u_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .ring_issue    (ring_issue),
        .out_credit    (out_credit),
        .in_valid      (chroma_valid),
        .in_data       (chroma_data),
        .in_ctx        (chroma_ctx),
        .in_sof        (chroma_sof),
        .in_eol        (chroma_eol),
        .in_eof        (chroma_eof),
        .in_flags      (chroma_flag),
        .m_axis_tvalid (m_axis_tvalid),
        .m_axis_tready (m_axis_tready),
        .m_axis_tdata  (m_axis_tdata),
        .m_axis_tuser  (m_axis_tuser),
        .m_axis_tlast  (m_axis_tlast),
        .out_frame_done(out_frame_done),
        .out_done_ctx  (out_done_ctx),
        .out_row_flags (out_row_flag),
        .out_flag_ctx  (out_flag_ctx)
    );

    // RANDOM STREAMS: 0 issue, 1 ready, 2 fill
    logic [63:0] rng[3];
`include "stn_unit_rand.svh"

    // VECTORS
    int nb = 0;
    int nf = 0;
    logic [DM_CFG_W-1:0] f_cfg[FMAX];
    int f_ctx[FMAX];
    int f_first[FMAX];
    int b_frame[BMAX];
    logic [4:0] b_flags[BMAX];               // {flag, eof, eol, sol, sof}
    logic [DM_CHROMA_WIN_W-1:0] b_win[BMAX];
    logic [DM_OUT_W-1:0] b_exp[BMAX];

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
        string line;
        logic [DM_CFG_W-1:0] cfg;
        logic [DM_CHROMA_WIN_W-1:0] win;
        logic [DM_OUT_W-1:0] exp;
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
                f_first[nf] = nb;
                nf++;
            end else if (line.substr(0, 1) == "B ") begin
                code = $sscanf(line, "B %h %h %h", flags, win, exp);
                if (code != 3 || nf == 0) begin
                    fail($sformatf("bad vector line: %s", line));
                    continue;
                end
                b_frame[nb] = nf - 1;
                b_flags[nb] = 5'(flags);
                b_win[nb] = win;
                b_exp[nb] = exp;
                nb++;
            end
        end
        $fclose(fd);
    endtask

    // RING
    // A beat is issued only with out_credit and arrives DM_RING_RD_LAT clocks later.
    int issue_next = 0;                      // next beat to issue, advanced at the rising edge
    int issue_beat = 0;                      // the beat offered in this cycle
    int read_idx[DM_RING_RD_LAT];
    logic read_valid[DM_RING_RD_LAT];
    longint issue_cycle[BMAX];
    int frames_done = 0;
    bit full_rate = 1'b1;
    bit want = 1'b0;
    int credit_misses = 0;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (int i = 0; i < DM_RING_RD_LAT; i++) read_valid[i] <= 1'b0;
        end else begin
            read_valid[0] <= ring_issue;
            read_idx[0]   <= issue_beat;
            for (int i = 1; i < DM_RING_RD_LAT; i++) begin
                read_valid[i] <= read_valid[i-1];
                read_idx[i]   <= read_idx[i-1];
            end
        end
    end

    always_comb begin
        int i;
        i = read_idx[DM_RING_RD_LAT-1];
        ring_valid = read_valid[DM_RING_RD_LAT-1];
        if (ring_valid) begin
            ring_data = b_win[i];
            {ring_flag, ring_eof, ring_eol, ring_sol, ring_sof} = b_flags[i];
            ring_ctx = 1'(f_ctx[b_frame[i]]);
        end else begin
            ring_data = '0;
            {ring_flag, ring_eof, ring_eol, ring_sol, ring_sof} = '0;
            ring_ctx = 1'b0;
        end
    end

    // A frame takes its context slot once the frame that used the slot before has
    // left the block.
    function automatic bit frame_may_start(int f);
        return f < 2 || frames_done >= f - 1;
    endfunction

    int issue_mode = 0;
    int ready_mode = 0;
    int mode_left = 0;
    int sink_stall = -1;                     // percent of cycles with tready low, from +sink_stall
    int edge_hold = 0;                       // cycles left of a pause at a row edge

    task automatic pick_modes();
        issue_mode = pick(0, 0, 4);
        ready_mode = pick(1, 0, 5);
        mode_left = pick(0, 20, 400);
    endtask

    // Mode 4 pauses before the second and before the last beat of a row.
    function automatic bit issue_wish();
        case (issue_mode)
            0: return 1'b1;
            1: return pick(0, 0, 99) < 75;
            2: return pick(0, 0, 99) < 30;
            4: begin
                if (edge_hold > 0) begin
                    edge_hold--;
                    return 1'b0;
                end
                if (issue_next > 0 && (b_flags[issue_next][2] || b_flags[issue_next-1][1]) && pick(0, 0, 1) == 0) begin
                    edge_hold = pick(0, 0, 12);
                    return 1'b0;
                end
                return 1'b1;
            end
            default: return pick(0, 0, 99) < 95;
        endcase
    endfunction

    function automatic bit ready_wish();
        case (ready_mode)
            0: return 1'b1;
            1: return pick(1, 0, 99) < 80;
            2: return pick(1, 0, 99) < 40;
            3: return pick(1, 0, 99) < 8;
            4: return pick(1, 0, 99) < 97;
            default: return (cycle % 97) > 30;  // long stalls that empty the credit
        endcase
    endfunction

    // driven at the falling edge for the next rising edge
    task automatic drive_cycle();
        bit can;
        ring_issue = 1'b0;
        issue_beat = issue_next;
        if (!full_rate) begin
            if (mode_left == 0) pick_modes();
            mode_left--;
        end
        if (sink_stall >= 0) begin
            m_axis_tready = pick(1, 0, 99) >= sink_stall;
            want = issue_next < nb;
        end else begin
            m_axis_tready = full_rate ? 1'b1 : ready_wish();
            want = (issue_next < nb) && (full_rate || issue_wish());
        end
        if (want && b_flags[issue_next][0]) begin
            int f;
            f = b_frame[issue_next];
            want = frame_may_start(f);
            if (want) begin
                regs_cfg[f_ctx[f]*DM_CFG_W+:DM_CFG_W] = f_cfg[f];
            end
        end
        if (want && full_rate && sink_stall < 0 && !out_credit) credit_misses++;
        if (want && !out_credit) count_pause();
        can = want && out_credit;
        if (can) begin
            ring_issue = 1'b1;
        end
    endtask

    // CREDIT PAUSES
    // The ring was held for lack of credit with the next beat at a row's start, after
    // its first beat, before its last beat, or elsewhere in the row.
    int pause_start = 0;
    int pause_second = 0;
    int pause_last = 0;
    int pause_middle = 0;

    task automatic count_pause();
        if (b_flags[issue_next][1]) pause_start++;
        else if (b_flags[issue_next-1][1]) pause_second++;
        else if (b_flags[issue_next][2]) pause_last++;
        else pause_middle++;
    endtask

    // SCOREBOARD
    int write_idx = 0;
    int out_idx = 0;
    longint lat_min = 1 << 30;
    longint lat_max = 0;
    int fifo_max = 0;

    always @(posedge clk) begin
        if (rst_n) begin
            if (ring_issue) begin
                issue_cycle[issue_next] = cycle;
                issue_next++;
                if (full_rate && issue_next < nb && b_frame[issue_next] >= FULL_RATE_FRAMES) full_rate = 1'b0;
            end
            if (chroma_valid) begin
                if (write_idx >= nb) begin
                    fail("chroma beat with no beat issued");
                end else begin
                    longint lat;
                    lat = cycle - issue_cycle[write_idx];
                    if (lat < lat_min) lat_min = lat;
                    if (lat > lat_max) lat_max = lat;
                    if ({chroma_flag, chroma_eof, chroma_eol, chroma_sof} !==
                            {b_flags[write_idx][4:2], b_flags[write_idx][0]} ||
                        chroma_ctx !== 1'(f_ctx[b_frame[write_idx]])) begin
                        fail($sformatf("beat %0d: chroma sideband %b%b%b%b ctx %b, flags %b", write_idx,
                                       chroma_flag, chroma_eof, chroma_eol, chroma_sof, chroma_ctx,
                                       b_flags[write_idx]));
                    end
                end
                write_idx++;
            end
            if (int'(u_out.fifo_level) > fifo_max) fifo_max = int'(u_out.fifo_level);
            if (m_axis_tvalid !== 1'b1 && (m_axis_tuser !== 1'b0 || m_axis_tlast !== 1'b0)) begin
                fail("tuser or tlast high while tvalid is low");
            end
            if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
                if (out_idx >= nb) begin
                    fail("output beat with no beat issued");
                end else begin
                    int i;
                    bit ok;
                    i = out_idx;
                    ok = 1'b1;
                    if (m_axis_tdata !== b_exp[i]) begin
                        ok = 1'b0;
                        fail($sformatf("beat %0d (frame %0d): data %h expected %h", i, b_frame[i], m_axis_tdata,
                                       b_exp[i]));
                    end
                    if (m_axis_tuser !== b_flags[i][0] || m_axis_tlast !== b_flags[i][2]) begin
                        ok = 1'b0;
                        fail($sformatf("beat %0d: tuser %b tlast %b, flags %b", i, m_axis_tuser, m_axis_tlast,
                                       b_flags[i]));
                    end
                    if (out_frame_done !== b_flags[i][3] ||
                        (b_flags[i][3] && out_done_ctx !== 1'(f_ctx[b_frame[i]]))) begin
                        ok = 1'b0;
                        fail($sformatf("beat %0d: out_frame_done %b ctx %b, flags %b", i, out_frame_done,
                                       out_done_ctx, b_flags[i]));
                    end
                    if (out_row_flag !== (b_flags[i][2] && b_flags[i][4]) ||
                        (out_row_flag && out_flag_ctx !== 1'(f_ctx[b_frame[i]]))) begin
                        ok = 1'b0;
                        fail($sformatf("beat %0d: out_row_flag %b ctx %b, flags %b", i, out_row_flag,
                                       out_flag_ctx, b_flags[i]));
                    end
                    if (ok) n_pass++;
                    if (b_flags[i][3]) frames_done++;
                end
                out_idx++;
            end else if (out_frame_done !== 1'b0 || out_row_flag !== 1'b0) begin
                fail("out_frame_done or out_row_flag without an accepted beat");
            end
            cycle++;
        end
    end

    // MAIN
    task automatic finish_run();
        $display("dm_chroma: %0d beats in %0d frames, issue-to-write latency %0d to %0d clocks, FIFO up to %0d",
                 nb, nf, lat_min, lat_max, fifo_max);
        $display("dm_chroma: credit pauses at row start %0d, after the first beat %0d, before the last beat %0d, mid-row %0d",
                 pause_start, pause_second, pause_last, pause_middle);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_dm_chroma failed");
`endif
        $finish;
    endtask

    initial begin
        longint unsigned seed;
        string path;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        void'($value$plusargs("sink_stall=%d", sink_stall));
        for (int s = 0; s < 3; s++) rng[s] = 64'h9E3779B97F4A7C15 * (seed + 1 + 7 * s) ^ 64'hD1B54A32D192ED03;
        if (!$value$plusargs("vectors=%s", path)) path = "vectors";
        path = $sformatf("%s_p%0d.txt", path, DM_PPC);
        load_vectors(path);
        $display("dm_chroma: %0d beats and %0d frames from %s", nb, nf, path);
        regs_cfg = '0;
        ring_issue = 1'b0;
        m_axis_tready = 1'b0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        while (out_idx < nb && cycle < longint'(watchdog) * 10) begin
            drive_cycle();
            @(negedge clk);
        end
        ring_issue = 1'b0;
        m_axis_tready = 1'b1;
        repeat (DM_OUT_DEPTH + 10) @(negedge clk);
        if (out_idx < nb) fail($sformatf("watchdog: %0d of %0d beats came out", out_idx, nb));
        if (write_idx != nb) fail($sformatf("%0d beats written for %0d issued", write_idx, nb));
        if (credit_misses != 0) fail($sformatf("out_credit low %0d times in the unstalled frames", credit_misses));
        if (lat_min >= DM_OUT_DEPTH - 4) fail($sformatf("latency %0d is not below %0d", lat_min, DM_OUT_DEPTH - 4));
        if (pause_start == 0 || pause_second == 0 || pause_last == 0 || pause_middle == 0) begin
            fail("a credit pause pattern was never seen");
        end
        finish_run();
    end

endmodule
