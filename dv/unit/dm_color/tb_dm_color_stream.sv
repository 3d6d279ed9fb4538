module tb_dm_color_stream #(
    parameter string NAME     = "green",
    parameter        PPC      = 4,
    parameter        CFG_W    = 848,      // both contexts
    parameter        WIN_W    = 240,
    parameter        OUT_W    = 96,
    parameter        LATENCY  = 7,
    parameter        HAS_STAT = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic [CFG_W-1:0] regs_cfg,
    output logic             ring_valid,
    output logic [WIN_W-1:0] ring_data,
    output logic             ring_ctx,
    output logic             ring_sof,
    output logic             ring_sol,
    output logic             ring_eol,
    output logic             ring_eof,
    output logic             ring_flag,
    output logic             ring_odd,
    input  logic             out_valid,
    input  logic [OUT_W-1:0] out_data,
    input  logic             out_ctx,
    input  logic             out_sof,
    input  logic             out_eol,
    input  logic             out_eof,
    input  logic             out_flag,
    input  logic             stat_valid,
    input  logic             stat_ctx,
    input  logic [  PPC-1:0] stat_h,
    input  logic [  PPC-1:0] stat_v,
    output logic             done,
    output int               n_pass,
    output int               n_fail
);

    localparam BMAX = 60000;  // beats
    localparam RMAX = 4000;  // rows and contexts
    localparam SIDE_W = 6;  // {ctx, sof, eol, eof, flag, valid}

    // RANDOM STREAMS
    logic [63:0] rng[1];
    `include "stn_unit_rand.svh"

    // VECTORS
    int nb = 0;
    int nr = 0;
    int nc = 0;
    logic [CFG_W-1:0] cfg_list[RMAX];
    int row_cfg[RMAX];
    logic row_ctx[RMAX];
    logic row_odd[RMAX];
    logic row_sof[RMAX];
    logic row_eof[RMAX];
    logic row_flag[RMAX];
    int row_first[RMAX];
    int row_beats[RMAX];
    logic [WIN_W-1:0] beat_win[BMAX];
    logic [OUT_W-1:0] beat_exp[BMAX];
    logic [PPC-1:0] beat_h[BMAX];
    logic [PPC-1:0] beat_v[BMAX];

    int n_print = 0;
    longint cycle = 0;
    int n_back = 0;  // rows started in the clock after the previous row's end

    task automatic fail(string msg);
        n_fail++;
        if (n_print < 30) begin
            n_print++;
`ifdef VERILATOR
            $display("%%Error: [%0t] %s: %s", $time, NAME, msg);
`else
            $error("%s: %s", NAME, msg);
`endif
        end
    endtask

    task automatic load(string path);
        int fd;
        int code;
        string line;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail($sformatf("cannot open the vector file %s", path));
            return;
        end
        while (!$feof(
            fd
        )) begin
            code = $fgets(line, fd);
            if (code <= 0 || line.len() < 2) continue;
            if (line.substr(0, 1) == "C ") begin
                logic [CFG_W-1:0] cfg;
                code = $sscanf(line, "C %h", cfg);
                cfg_list[nc] = cfg;
                nc++;
            end else if (line.substr(0, 1) == "R ") begin
                int ctx, odd, sof, eof, flag, beats;
                code = $sscanf(line, "R %d %d %d %d %d %d", ctx, odd, sof, eof, flag, beats);
                if (code != 6 || nc == 0) fail($sformatf("bad row line: %s", line));
                row_cfg[nr]   = nc - 1;
                row_ctx[nr]   = 1'(ctx);
                row_odd[nr]   = 1'(odd);
                row_sof[nr]   = 1'(sof);
                row_eof[nr]   = 1'(eof);
                row_flag[nr]  = 1'(flag);
                row_first[nr] = nb;
                row_beats[nr] = beats;
                nr++;
            end else if (line.substr(0, 1) == "B ") begin
                logic [WIN_W-1:0] win;
                logic [OUT_W-1:0] exp;
                logic [PPC-1:0] h, v;
                code = $sscanf(line, "B %h %h %h %h", win, exp, h, v);
                if (code != 4) fail($sformatf("bad beat line: %s", line));
                beat_win[nb] = win;
                beat_exp[nb] = exp;
                beat_h[nb]   = h;
                beat_v[nb]   = v;
                nb++;
            end
        end
        $fclose(fd);
    endtask

    // SCOREBOARD
    // Every beat taken is due exactly LATENCY clocks later.
    longint due_q[$];
    int beat_q[$];
    logic [SIDE_W-1:0] side_q[$];
    int drive_beat = 0;

    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;
            if (ring_valid) begin
                due_q.push_back(cycle + LATENCY);
                beat_q.push_back(drive_beat);
                side_q.push_back({ring_ctx, ring_sof, ring_eol, ring_eof, ring_flag, 1'b1});
            end
            if (due_q.size() > 0 && due_q[0] == cycle) begin
                int b;
                logic [SIDE_W-1:0] side;
                logic [SIDE_W-1:0] got;
                b = beat_q[0];
                side = side_q[0];
                got = {out_ctx, out_sof, out_eol, out_eof, out_flag, out_valid};
                if (got !== side) begin
                    fail($sformatf("beat %0d: framing {ctx sof eol eof flag valid} %b expected %b", b, got, side));
                end else if (out_data !== beat_exp[b]) begin
                    fail($sformatf("beat %0d: data %h expected %h", b, out_data, beat_exp[b]));
                end else if (HAS_STAT && ({stat_valid, stat_ctx, stat_h, stat_v} !== {1'b1, side[5], beat_h[b], beat_v[b]})) begin
                    fail($sformatf(
                         "beat %0d: decisions valid %b ctx %b h %b v %b expected h %b v %b",
                         b,
                         stat_valid,
                         stat_ctx,
                         stat_h,
                         stat_v,
                         beat_h[b],
                         beat_v[b]
                         ));
                end else begin
                    n_pass++;
                end
                void'(due_q.pop_front());
                void'(beat_q.pop_front());
                void'(side_q.pop_front());
            end else begin
                if (out_valid !== 1'b0)
                    fail($sformatf("output valid %b with no beat %0d clocks before", out_valid, LATENCY));
                if (HAS_STAT && stat_valid !== 1'b0) fail("decisions valid with no output beat");
            end
        end
    end

    // DRIVER
    task automatic idle_inputs();
        ring_valid = 1'b0;
        for (int i = 0; i < WIN_W; i++) ring_data[i] = 1'(rnd(0));
        {ring_ctx, ring_sof, ring_sol, ring_eol, ring_eof, ring_flag, ring_odd} = 7'(rnd(0));
    endtask

    task automatic drive();
        int cfg_now = -1;
        int gap;
        for (int r = 0; r < nr; r++) begin
            if (row_cfg[r] != cfg_now) begin
                // a context is rewritten only while none of its beats is in flight
                while (due_q.size() > 0) @(negedge clk);
                regs_cfg = cfg_list[row_cfg[r]];
                cfg_now  = row_cfg[r];
            end
            gap = pick(0, 0, 99);
            if (gap < 40) gap = 0;
            else if (gap < 80) gap = pick(0, 1, 3);
            else gap = pick(0, 4, LATENCY + 4);
            repeat (gap) begin
                idle_inputs();
                @(negedge clk);
            end
            if (gap == 0 && r > 0) n_back++;
            for (int k = 0; k < row_beats[r]; k++) begin
                drive_beat = row_first[r] + k;
                ring_valid = 1'b1;
                ring_data  = beat_win[drive_beat];
                ring_ctx   = row_ctx[r];
                ring_odd   = row_odd[r];
                ring_sol   = (k == 0);
                ring_eol   = (k == row_beats[r] - 1);
                ring_sof   = row_sof[r] && (k == 0);
                ring_eof   = row_eof[r] && (k == row_beats[r] - 1);
                ring_flag  = row_flag[r];
                @(negedge clk);
            end
            idle_inputs();
        end
        while (due_q.size() > 0) @(negedge clk);
        repeat (LATENCY + 4) @(negedge clk);
        if (n_pass + n_fail < nb) fail($sformatf("%0d of %0d beats checked", n_pass + n_fail, nb));
        $display("%s: %0d rows, %0d beats, %0d contexts, %0d rows back to back", NAME, nr, nb, nc, n_back);
    endtask

    // MAIN
    initial begin
        longint unsigned seed;
        string path;
        n_pass = 0;
        n_fail = 0;
        done   = 1'b0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        rng[0] = 64'h9E3779B97F4A7C15 * (seed + 1) ^ (NAME == "green" ? 64'hD1B54A32D192ED03 : 64'h8CB92BA72F3D8DD7);
        // the vector file name carries the unit and the pixels per clock
        if (!$value$plusargs("vectors=%s", path)) path = "vectors";
        path = $sformatf("%s_%s_p%0d.txt", path, NAME, PPC);
        regs_cfg = '0;
        idle_inputs();
        load(path);
        $display("%s: %0d beats in %0d rows from %s", NAME, nb, nr, path);
        if (nb == 0) fail("no beats loaded");
        @(posedge rst_n);
        repeat (2) @(negedge clk);
        if (nb > 0) drive();
        done = 1'b1;
    end

endmodule
