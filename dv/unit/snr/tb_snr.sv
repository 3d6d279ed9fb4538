module tb_snr #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
);

`include "stn_defs.vh"

    localparam VMAX = 20000;                 // vectors
    localparam CMAX = 2000;                  // contexts

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic [2*CFG_W-1:0] regs_cfg;
    logic               band_win_valid;
    logic [WIN_W-1:0]   band_win_data;
    logic [SIDE_W-1:0]  band_win_side;
    wire                snr_valid;
    wire  [FILTERED_BEAT_W-1:0] snr_data;
    wire  [SIDE_W-1:0]  snr_side;

    stn_snr #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .SEARCH_RANGE    (SEARCH_RANGE),
        .ADDR_WIDTH      (ADDR_WIDTH)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .regs_cfg      (regs_cfg),
        .band_win_valid(band_win_valid),
        .band_win_data (band_win_data),
        .band_win_side (band_win_side),
        .snr_valid     (snr_valid),
        .snr_data      (snr_data),
        .snr_side      (snr_side)
    );

    // RANDOM STREAM
    logic [63:0] rng;

    function automatic int unsigned rnd();
        rng = rng ^ (rng >> 12);
        rng = rng ^ (rng << 25);
        rng = rng ^ (rng >> 27);
        return 32'((rng * 64'h2545F4914F6CDD1D) >> 32);
    endfunction

    function automatic int pick(int lo, int hi);
        return lo + int'(rnd() % (hi - lo + 1));
    endfunction

    // VECTORS
    int nv = 0;
    int nc = 0;
    logic [CFG_W-1:0] ctx_cfg[CMAX];
    int v_ctx[VMAX];
    logic [WIN_W-1:0] v_win[VMAX];
    logic [FILTERED_BEAT_W-1:0] v_exp[VMAX];

    // RESULTS
    int n_pass = 0;
    int n_fail = 0;
    int n_print = 0;
    longint cycle = 0;
    int watchdog = 20000;
    int issue_idx = 0;
    int n_back = 0;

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
        $display("snr: %0d windows in %0d contexts, %0d issued back to back", nv, nc, n_back);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_snr failed");
`endif
        $finish;
    endtask

    task automatic load_vectors(string path);
        int fd;
        int code;
        string line;
        string tag;
        logic [CFG_W-1:0] cfg;
        logic [WIN_W-1:0] win;
        logic [FILTERED_BEAT_W-1:0] exp;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail($sformatf("cannot open the vector file %s", path));
            finish_run();
        end
        while (!$feof(fd)) begin
            code = $fgets(line, fd);
            if (code <= 0 || line.len() < 2) continue;
            if (line.substr(0, 1) == "C ") begin
                code = $sscanf(line, "C %h", cfg);
                ctx_cfg[nc] = cfg;
                nc++;
            end else if (line.substr(0, 1) == "V ") begin
                code = $sscanf(line, "V %h %h", win, exp);
                if (code != 2 || nc == 0) begin
                    fail($sformatf("bad vector line: %s", line));
                    continue;
                end
                v_ctx[nv] = nc - 1;
                v_win[nv] = win;
                v_exp[nv] = exp;
                nv++;
            end
        end
        $fclose(fd);
    endtask

    // SCOREBOARD
    longint due_q[$];
    int idx_q[$];
    logic [SIDE_W-1:0] side_q[$];
    longint last_issue = -10;

    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;
            if (band_win_valid) begin
                due_q.push_back(cycle + SNR_LAT);
                idx_q.push_back(issue_idx);
                side_q.push_back(band_win_side);
                if (last_issue == cycle - 1) n_back++;
                last_issue = cycle;
            end
            if (due_q.size() > 0 && due_q[0] == cycle) begin
                int i;
                i = idx_q[0];
                if (snr_valid !== 1'b1) begin
                    fail($sformatf("window %0d: no snr_valid %0d cycles after the input", i, SNR_LAT));
                end else if (snr_data !== v_exp[i] || snr_side !== side_q[0]) begin
                    fail($sformatf("window %0d (context %0d): data %h expected %h, side %h expected %h", i, v_ctx[i],
                                   snr_data, v_exp[i], snr_side, side_q[0]));
                end else begin
                    n_pass++;
                end
                void'(due_q.pop_front());
                void'(idx_q.pop_front());
                void'(side_q.pop_front());
            end else if (snr_valid !== 1'b0) begin
                fail($sformatf("snr_valid %b with no window %0d cycles before", snr_valid, SNR_LAT));
            end
        end
    end

    // DRIVER

    // contexts go in pairs, one per slot, and their windows are interleaved at random
    task automatic drive();
        int list_a[$];
        int list_b[$];
        int gap;
        for (int c = 0; c < nc; c += 2) begin
            // the slots change only when the pipeline is empty
            while (due_q.size() > 0) @(negedge clk);
            repeat (pick(0, 3)) @(negedge clk);
            regs_cfg[0+:CFG_W] = ctx_cfg[c];
            if (c + 1 < nc) regs_cfg[CFG_W+:CFG_W] = ctx_cfg[c+1];
            else for (int i = 0; i < CFG_W; i++) regs_cfg[CFG_W+i] = 1'(rnd());
            list_a.delete();
            list_b.delete();
            for (int v = 0; v < nv; v++) begin
                if (v_ctx[v] == c) list_a.push_back(v);
                else if (v_ctx[v] == c + 1) list_b.push_back(v);
            end
            while (list_a.size() > 0 || list_b.size() > 0) begin
                int v;
                if (list_b.size() == 0 || (list_a.size() > 0 && pick(0, 1) == 0)) v = list_a.pop_front();
                else v = list_b.pop_front();
                issue_idx      = v;
                band_win_valid = 1'b1;
                band_win_data  = v_win[v];
                for (int i = 0; i < SIDE_W; i++) band_win_side[i] = 1'(rnd());
                band_win_side[SIDE_CTX] = (v_ctx[v] != c);
                @(negedge clk);
                band_win_valid = 1'b0;
                for (int i = 0; i < WIN_W; i++) band_win_data[i] = 1'(rnd());
                for (int i = 0; i < SIDE_W; i++) band_win_side[i] = 1'(rnd());
                gap = pick(0, 99);
                if (gap < 60) gap = 0;
                else if (gap < 90) gap = pick(1, 3);
                else gap = pick(4, SNR_LAT + 4);
                repeat (gap) @(negedge clk);
            end
        end
        while (due_q.size() > 0) @(negedge clk);
        repeat (SNR_LAT + 10) @(negedge clk);
        if (n_pass + n_fail != nv) fail($sformatf("%0d of %0d windows checked", n_pass + n_fail, nv));
        finish_run();
    endtask

    // WATCHDOG
    always @(posedge clk) begin
        if (cycle > longint'(watchdog) * 100) begin
            fail("watchdog: the run did not end");
            finish_run();
        end
    end

    // MAIN
    initial begin
        longint unsigned seed;
        string path;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        rng = 64'h9E3779B97F4A7C15 * (seed + 1) ^ 64'hD1B54A32D192ED03;
        // the vector file name carries the pixels per clock of the build
        if (!$value$plusargs("vectors=%s", path)) path = "vectors";
        path = $sformatf("%s_p%0d.txt", path, PPC);
        load_vectors(path);
        $display("snr: %0d windows and %0d contexts from %s", nv, nc, path);
        regs_cfg       = '0;
        band_win_valid = 1'b0;
        band_win_data  = '0;
        band_win_side  = '0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        drive();
    end

endmodule
