module tb_ltm_pyramid #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 512
);

`include "stn_ltm_defs.vh"

    localparam P = PIXELS_PER_CLOCK;
    localparam STREAMS = LTM_LEVELS + 1;
    localparam FMAX = 64;
    localparam HMAX = 128;
    localparam SMAX = FMAX * (MAX_WIDTH / 2) * (HMAX / 2);

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT CHAIN
    logic [NUM_CTX*LTM_CFG_W-1:0] regs_cfg = '0;
    logic in_valid = 1'b0;
    logic [LTM_IN_W-1:0] in_top = '0;
    logic in_pad = 1'b0;
    logic in_ctx = 1'b0;
    logic in_sof = 1'b0;
    logic in_eol = 1'b0;
    logic in_eof = 1'b0;
    wire luma_valid;
    wire [LTM_G0_BEAT_W-1:0] luma_g0;
    wire luma_ctx;
    wire luma_sof;
    wire luma_sol;
    wire luma_eol;
    wire luma_eof;
    wire red_valid[1:LTM_LEVELS];
    wire [LTM_G_W-1:0] red_data[1:LTM_LEVELS];
    wire red_ctx[1:LTM_LEVELS];
    wire red_sof[1:LTM_LEVELS];
    wire red_sol[1:LTM_LEVELS];
    wire red_eol[1:LTM_LEVELS];
    wire red_eof[1:LTM_LEVELS];

    stn_ltm_luma #(
        .PIXELS_PER_CLOCK(P),
        .MAX_WIDTH       (MAX_WIDTH),
        .PAIRED          (0)
    ) u_luma (
        .clk           (clk),
        .rst_n         (rst_n),
        .regs_cfg      (regs_cfg),
        .luma_in_valid (in_valid),
        .luma_in_top   (in_top),
        .luma_in_bottom({LTM_IN_W{1'b0}}),
        .luma_in_pad   (in_pad),
        .luma_in_ctx   (in_ctx),
        .luma_in_sof   (in_sof),
        .luma_in_eol   (in_eol),
        .luma_in_eof   (in_eof),
        .luma_in_odd   (1'b0),
        .luma_in_flag  (1'b0),
        .luma_in_pix   ({LTM_IN_W{1'b0}}),
        .luma_valid    (luma_valid),
        .luma_g0       (luma_g0),
        .luma_ctx      (luma_ctx),
        .luma_sof      (luma_sof),
        .luma_sol      (luma_sol),
        .luma_eol      (luma_eol),
        .luma_eof      (luma_eof),
        .luma_odd      (),
        .luma_flag     (),
        .luma_pix      ()
    );

    stn_ltm_reduce #(
        .PIXELS_PER_CLOCK(P),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (0),
        .IN_LANES        (LTM_QPC)
    ) u_reduce0 (
        .clk         (clk),
        .rst_n       (rst_n),
        .regs_cfg    (regs_cfg),
        .red_in_valid(luma_valid),
        .red_in_data (luma_g0),
        .red_in_ctx  (luma_ctx),
        .red_in_sof  (luma_sof),
        .red_in_eol  (luma_eol),
        .red_in_eof  (luma_eof),
        .red_valid   (red_valid[1]),
        .red_data    (red_data[1]),
        .red_ctx     (red_ctx[1]),
        .red_sof     (red_sof[1]),
        .red_sol     (red_sol[1]),
        .red_eol     (red_eol[1]),
        .red_eof     (red_eof[1])
    );

    genvar level;
    generate
        for (level = 1; level < LTM_LEVELS; level = level + 1) begin : g_level
            stn_ltm_reduce #(
                .PIXELS_PER_CLOCK(P),
                .MAX_WIDTH       (MAX_WIDTH),
                .LEVEL           (level),
                .IN_LANES        (1)
            ) u_reduce (
                .clk         (clk),
                .rst_n       (rst_n),
                .regs_cfg    (regs_cfg),
                .red_in_valid(red_valid[level]),
                .red_in_data (red_data[level]),
                .red_in_ctx  (red_ctx[level]),
                .red_in_sof  (red_sof[level]),
                .red_in_eol  (red_eol[level]),
                .red_in_eof  (red_eof[level]),
                .red_valid   (red_valid[level+1]),
                .red_data    (red_data[level+1]),
                .red_ctx     (red_ctx[level+1]),
                .red_sof     (red_sof[level+1]),
                .red_sol     (red_sol[level+1]),
                .red_eol     (red_eol[level+1]),
                .red_eof     (red_eof[level+1])
            );
        end
    endgenerate

    // EXPECTED STREAMS
    int frames;
    int rows_of[STREAMS][FMAX];
    int cols_of[STREAMS][FMAX];
    int base_of[STREAMS][FMAX];
    logic [15:0] expect_q[STREAMS][$];
    int errors = 0;
    int checked[STREAMS];
    int frames_done = 0;

    task automatic fail(string msg);
        errors++;
        if (errors <= 20) $display("ERROR: %s", msg);
    endtask

    // Position of each stream in its frame, checked sample by sample.
    int pos_frame[STREAMS];
    int pos_row[STREAMS];
    int pos_col[STREAMS];

    task automatic check_sample(int s, logic [15:0] value, logic ctx, logic sof, logic sol, logic eol, logic eof);
        int f = pos_frame[s];
        int rows = rows_of[s][f];
        int cols = cols_of[s][f];
        logic [15:0] want;
        if (f >= frames || expect_q[s].size() == 0) begin
            fail($sformatf("stream G%0d: sample after the last frame", s));
            return;
        end
        want = expect_q[s].pop_front();
        if (value !== want)
            fail($sformatf("G%0d frame %0d row %0d col %0d: got %h, expected %h", s, f, pos_row[s], pos_col[s], value, want));
        if (ctx !== f[0]) fail($sformatf("G%0d frame %0d: ctx %0d", s, f, ctx));
        if (sof !== (pos_row[s] == 0 && pos_col[s] == 0))
            fail($sformatf("G%0d frame %0d row %0d col %0d: sof %0d", s, f, pos_row[s], pos_col[s], sof));
        if (sol !== (pos_col[s] == 0))
            fail($sformatf("G%0d frame %0d row %0d col %0d: sol %0d", s, f, pos_row[s], pos_col[s], sol));
        if (eol !== (pos_col[s] == cols - 1))
            fail($sformatf("G%0d frame %0d row %0d col %0d: eol %0d", s, f, pos_row[s], pos_col[s], eol));
        if (eof !== (pos_col[s] == cols - 1 && pos_row[s] == rows - 1))
            fail($sformatf("G%0d frame %0d row %0d col %0d: eof %0d", s, f, pos_row[s], pos_col[s], eof));
        checked[s]++;
        if (pos_col[s] == cols - 1) begin
            pos_col[s] = 0;
            if (pos_row[s] == rows - 1) begin
                pos_row[s] = 0;
                pos_frame[s]++;
                if (s == STREAMS - 1) frames_done++;
            end else begin
                pos_row[s]++;
            end
        end else begin
            pos_col[s]++;
        end
    endtask

    always @(posedge clk) begin
        if (rst_n) begin
            if (luma_valid) begin
                for (int q = 0; q < LTM_QPC; q++) begin
                    check_sample(0, luma_g0[q*16+:16], luma_ctx, luma_sof && q == 0, luma_sol && q == 0,
                                 luma_eol && q == LTM_QPC - 1, luma_eof && q == LTM_QPC - 1);
                end
            end
            for (int s = 1; s < STREAMS; s++) begin
                if (red_valid[s]) check_sample(s, red_data[s], red_ctx[s], red_sof[s], red_sol[s], red_eol[s], red_eof[s]);
            end
        end
    end

    // STIMULUS
    string prefix;
    int fd_in;
    int fd_exp;
    int width_of[FMAX];
    int height_of[FMAX];
    int weights_of[FMAX][4];
    int gap_of[FMAX];
    int seed;

    function automatic logic [LTM_CFG_W-1:0] context_of(int f);
        logic [LTM_CFG_W-1:0] cfg = '0;
        cfg[LTM_CFG_WIDTH_LSB+:WIDTH_W] = WIDTH_W'(width_of[f]);
        cfg[LTM_CFG_HEIGHT_LSB+:HEIGHT_W] = HEIGHT_W'(height_of[f]);
        cfg[LTM_CFG_W00_LSB+:LTM_LUMA_WT_W] = LTM_LUMA_WT_W'(weights_of[f][0]);
        cfg[LTM_CFG_W01_LSB+:LTM_LUMA_WT_W] = LTM_LUMA_WT_W'(weights_of[f][1]);
        cfg[LTM_CFG_W10_LSB+:LTM_LUMA_WT_W] = LTM_LUMA_WT_W'(weights_of[f][2]);
        cfg[LTM_CFG_W11_LSB+:LTM_LUMA_WT_W] = LTM_LUMA_WT_W'(weights_of[f][3]);
        return cfg;
    endfunction

    initial begin
        int value;
        int pad_beat;
        logic [15:0] row[$];
        if (!$value$plusargs("vectors=%s", prefix)) $fatal(1, "no +vectors");
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        fd_in = $fopen($sformatf("%s_p%0d_in.txt", prefix, P), "r");
        fd_exp = $fopen($sformatf("%s_p%0d_exp.txt", prefix, P), "r");
        if (fd_in == 0 || fd_exp == 0) $fatal(1, "cannot open the vectors %s", prefix);
        void'($fscanf(fd_in, "%d", frames));
        if (frames > FMAX) $fatal(1, "too many frames");
        for (int f = 0; f < frames; f++) begin
            for (int s = 0; s < STREAMS; s++) begin
                void'($fscanf(fd_exp, "%d %d", rows_of[s][f], cols_of[s][f]));
                for (int i = 0; i < rows_of[s][f] * cols_of[s][f]; i++) begin
                    void'($fscanf(fd_exp, "%h", value));
                    expect_q[s].push_back(value[15:0]);
                end
            end
        end

        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        for (int f = 0; f < frames; f++) begin
            void'($fscanf(fd_in, "%d %d %d %d %d %d %d", width_of[f], height_of[f], weights_of[f][0],
                          weights_of[f][1], weights_of[f][2], weights_of[f][3], gap_of[f]));
            // A context is reused only after the frame two back has left the last level.
            while (frames_done < f - 1) @(posedge clk);
            regs_cfg[f[0]*LTM_CFG_W+:LTM_CFG_W] <= context_of(f);
            @(posedge clk);
            for (int r = 0; r < height_of[f]; r++) begin
                void'($fscanf(fd_in, "%h", pad_beat));
                row.delete();
                for (int x = 0; x < width_of[f]; x++) begin
                    void'($fscanf(fd_in, "%h", value));
                    row.push_back(value[15:0]);
                end
                for (int b = 0; b < width_of[f] / P; b++) begin
                    while (gap_of[f] != 0 && $urandom_range(0, 3 * gap_of[f]) == 0) begin
                        in_valid <= 1'b0;
                        @(posedge clk);
                    end
                    in_valid <= 1'b1;
                    for (int i = 0; i < P; i++) in_top[16*i+:16] <= row[b*P+i];
                    in_pad <= (b >= pad_beat);
                    in_ctx <= f[0];
                    in_sof <= (r == 0 && b == 0);
                    in_eol <= (b == width_of[f] / P - 1);
                    in_eof <= (r == height_of[f] - 1 && b == width_of[f] / P - 1);
                    @(posedge clk);
                end
            end
            in_valid <= 1'b0;
        end
        in_valid <= 1'b0;

        fork
            begin
                while (frames_done < frames) @(posedge clk);
            end
            begin
                repeat (400000) @(posedge clk);
                fail("watchdog: the last level did not complete");
            end
        join_any
        repeat (20) @(posedge clk);
        for (int s = 0; s < STREAMS; s++) begin
            if (expect_q[s].size() != 0) fail($sformatf("G%0d: %0d samples missing", s, expect_q[s].size()));
        end
        $display("tb_ltm_pyramid: %0d frames, %0d G0, %0d G1, %0d G2, %0d G3 samples checked", frames,
                 checked[0], checked[1], checked[2], checked[3]);
        if (errors == 0) $display("1 passed, 0 failed");
        else $display("0 passed, 1 failed");
        $finish;
    end

    // WATCHDOG
    // A fault that stops a frame would hold the context wait above forever, so the whole run
    // has a cycle limit as well.
    initial begin
        int limit;
        limit = 2000000;
        void'($value$plusargs("watchdog=%d", limit));
        repeat (limit) @(posedge clk);
        $display("ERROR: watchdog: %0d cycles without the end of the run", limit);
        $fatal(1, "watchdog");
    end

endmodule
