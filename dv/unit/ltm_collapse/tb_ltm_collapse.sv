module tb_ltm_collapse #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 256
);

`include "stn_ltm_defs.vh"

    localparam FMAX = 12;                    // frames
    localparam PLANE = MAX_WIDTH * 80;       // samples of the largest plane
    localparam G_BEAT_W = LTM_QPC * LTM_GAIN_W;
    localparam G1_AW = (LTM_G1_WORDS > 1) ? $clog2(LTM_G1_WORDS) : 1;
    localparam G2_AW = (LTM_G2_WORDS > 1) ? $clog2(LTM_G2_WORDS) : 1;
    localparam G3_AW = (LTM_G3_WORDS > 1) ? $clog2(LTM_G3_WORDS) : 1;
    localparam GP1_AW = (LTM_GP1_WORDS > 1) ? $clog2(LTM_GP1_WORDS) : 1;
    localparam GP2_AW = (LTM_GP2_WORDS > 1) ? $clog2(LTM_GP2_WORDS) : 1;

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // FRAMES
    int nf = 0;
    int f_ctx[FMAX];
    int f_w[FMAX];
    int f_h[FMAX];
    logic [LTM_CFG_W-1:0] f_cfg[FMAX];
    int unsigned p_flag[FMAX][PLANE];
    int unsigned p_g1[FMAX][PLANE];
    int unsigned p_g2[FMAX][PLANE];
    int unsigned p_g3[FMAX][PLANE];
    int unsigned p_q2[FMAX][PLANE];
    int unsigned p_q1[FMAX][PLANE];
    int unsigned p_g0[FMAX][PLANE];
    int unsigned p_d[FMAX][PLANE];
    int unsigned p_lim[FMAX][PLANE];
    int unsigned p_pix[FMAX][PLANE];
    int unsigned p_out[FMAX][PLANE];
    int unsigned p_clamp[FMAX][PLANE];
    logic frame_go[FMAX];
    logic frame_done[FMAX];

    function automatic int rows_of(int f, int level);
        return (f_h[f] + (1 << (level + 1)) - 1) >> (level + 1);
    endfunction

    function automatic int cols_of(int f, int level);
        return (f_w[f] + (1 << (level + 1)) - 1) >> (level + 1);
    endfunction

    // RESULTS
    int n_pass = 0;
    int n_fail = 0;
    int n_print = 0;
    int max_print = 40;
    longint cycle = 0;
    int watchdog = 400000;

    task automatic fail(string msg);
        n_fail++;
        if (n_print < max_print) begin
            n_print++;
            $display("%%Error: [%0t] %s", $time, msg);
        end
    endtask

    // RANDOM STREAMS: 0 ring, 1 to 3 level writers
    logic [63:0] rng[4];
`include "stn_unit_rand.svh"

    // DUT PORTS
    logic [NUM_CTX*LTM_CFG_W-1:0] regs_cfg = '0;

    // level writers
    logic g_wr_valid[1:3];
    logic [LTM_G_W-1:0] g_wr_data[1:3];
    logic g_wr_eol[1:3];
    logic g_wr_sof[1:3];
    logic g_wr_ctx[1:3];

    // stores
    wire [7:0] g1_rows_done;
    wire [7:0] g2_rows_done;
    wire [7:0] g3_rows_done;
    wire [7:0] gp1_rows_done;
    wire [7:0] gp2_rows_done;
    int g_held[1:3];
    int gp1_held;
    int gp2_held;
    int g1_errors;
    int g2_errors;
    int g3_errors;
    int gp1_errors;
    int gp2_errors;

    // collapse-2
    wire [2:0] c2_fine_req;
    wire [3*CNT_W-1:0] c2_fine_row;
    wire [G2_AW-1:0] c2_fine_word;
    wire [3*RAM_WORD_W-1:0] c2_fine_data;
    wire [CNT_W-1:0] c2_fine_release;
    wire [2:0] c2_crs_req;
    wire [3*CNT_W-1:0] c2_crs_row;
    wire [G3_AW-1:0] c2_crs_word;
    wire [3*RAM_WORD_W-1:0] c2_crs_data;
    wire [CNT_W-1:0] c2_crs_release;
    wire [2:0] c2_gp_req;
    wire [3*CNT_W-1:0] c2_gp_row;
    wire [0:0] c2_gp_word;
    wire [CNT_W-1:0] c2_gp_release;
    wire c2_valid;
    wire [LTM_GP_W-1:0] c2_data;
    wire c2_ctx;
    wire c2_sof;
    wire c2_eol;
    wire c2_eof;

    // collapse-1
    wire [2:0] c1_fine_req;
    wire [3*CNT_W-1:0] c1_fine_row;
    wire [G1_AW-1:0] c1_fine_word;
    wire [3*RAM_WORD_W-1:0] c1_fine_data;
    wire [CNT_W-1:0] c1_fine_release;
    wire [2:0] c1_crs_req;
    wire [3*CNT_W-1:0] c1_crs_row;
    wire [G2_AW-1:0] c1_crs_word;
    wire [3*RAM_WORD_W-1:0] c1_crs_data;
    wire [CNT_W-1:0] c1_crs_release;
    wire [2:0] c1_gp_req;
    wire [3*CNT_W-1:0] c1_gp_row;
    wire [GP2_AW-1:0] c1_gp_word;
    wire [3*RAM_WORD_W-1:0] c1_gp_data;
    wire [CNT_W-1:0] c1_gp_release;
    wire c1_valid;
    wire [LTM_GP_W-1:0] c1_data;
    wire c1_ctx;
    wire c1_sof;
    wire c1_eol;
    wire c1_eof;

    // collapse-0 and gain
    logic ring_valid = 1'b0;
    logic ring_ctx = 1'b0;
    logic ring_sof = 1'b0;
    logic ring_sol = 1'b0;
    logic ring_eol = 1'b0;
    logic ring_eof = 1'b0;
    logic ring_flag = 1'b0;
    logic ring_odd = 1'b0;
    logic [LTM_G0_BEAT_W-1:0] ring_g0 = '0;
    logic [LTM_IN_W-1:0] ring_pix = '0;
    wire coll_ready;
    wire [2:0] c0_g1_req;
    wire [3*CNT_W-1:0] c0_g1_row;
    wire [G1_AW-1:0] c0_g1_word;
    wire [3*RAM_WORD_W-1:0] c0_g1_data;
    wire [CNT_W-1:0] c0_g1_release;
    wire [2:0] c0_gp1_req;
    wire [3*CNT_W-1:0] c0_gp1_row;
    wire [GP1_AW-1:0] c0_gp1_word;
    wire [3*RAM_WORD_W-1:0] c0_gp1_data;
    wire [CNT_W-1:0] c0_gp1_release;
    wire c0_valid;
    wire [G_BEAT_W-1:0] c0_g;
    wire [LTM_QPC-1:0] c0_limited;
    wire [LTM_IN_W-1:0] c0_pix;
    wire c0_ctx;
    wire c0_sof;
    wire c0_eol;
    wire c0_eof;
    wire c0_flag;
    wire c0_odd;
    wire gain_valid;
    wire [LTM_OUT_W-1:0] gain_data;
    wire gain_ctx;
    wire gain_sof;
    wire gain_eol;
    wire gain_eof;
    wire gain_flag;
    wire gain_stat_valid;
    wire gain_stat_ctx;
    wire [1:0] gain_limited;
    wire [2:0] gain_clamped;

    // LUMA DELAY
    // The output-side luma unit gives G0 and the pixels of a ring beat LTM_LUMA_LAT clocks on.
    localparam LUMA_ENTRY_W = LTM_G0_BEAT_W + LTM_IN_W + 5;
    logic [LUMA_ENTRY_W-1:0] luma_pipe[LTM_LUMA_LAT];

    always @(posedge clk) begin
        luma_pipe[0] <= {ring_valid, ring_ctx, ring_sof, ring_eol, ring_eof, ring_g0, ring_pix};
        for (int i = 1; i < LTM_LUMA_LAT; i++) luma_pipe[i] <= luma_pipe[i-1];
    end

    wire [LUMA_ENTRY_W-1:0] luma_entry = rst_n ? luma_pipe[LTM_LUMA_LAT-1] : '0;
    wire luma_valid = luma_entry[LUMA_ENTRY_W-1];
    wire luma_ctx = luma_entry[LUMA_ENTRY_W-2];
    wire luma_sof = luma_entry[LUMA_ENTRY_W-3];
    wire luma_eol = luma_entry[LUMA_ENTRY_W-4];
    wire luma_eof = luma_entry[LUMA_ENTRY_W-5];
    wire [LTM_G0_BEAT_W-1:0] luma_g0 = luma_entry[LTM_IN_W+:LTM_G0_BEAT_W];
    wire [LTM_IN_W-1:0] luma_pix = luma_entry[LTM_IN_W-1:0];

    // STORES
    ltm_store_model #(
        .NAME        ("G1"),
        .ROWS        (LTM_G1_ROWS),
        .SAMPLE_W    (LTM_G_W),
        .WORD_SAMPLES(LTM_G_WORD_SAMPLES),
        .READERS     (2),
        .AW          (G1_AW),
        .MAX_SAMPLES (LTM_G1_SAMPLES)
    ) u_g1 (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (g_wr_valid[1]),
        .wr_data   (g_wr_data[1]),
        .wr_eol    (g_wr_eol[1]),
        .rows_done (g1_rows_done),
        .held      (g_held[1]),
        .rd_req    ({c1_fine_req, c0_g1_req}),
        .rd_row    ({c1_fine_row, c0_g1_row}),
        .rd_word   ({c1_fine_word, c0_g1_word}),
        .rd_data   ({c1_fine_data, c0_g1_data}),
        .rd_release({c1_fine_release, c0_g1_release}),
        .errors    (g1_errors)
    );

    ltm_store_model #(
        .NAME        ("G2"),
        .ROWS        (LTM_G2_ROWS),
        .SAMPLE_W    (LTM_G_W),
        .WORD_SAMPLES(LTM_G_WORD_SAMPLES),
        .READERS     (2),
        .AW          (G2_AW),
        .MAX_SAMPLES (LTM_G2_SAMPLES)
    ) u_g2 (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (g_wr_valid[2]),
        .wr_data   (g_wr_data[2]),
        .wr_eol    (g_wr_eol[2]),
        .rows_done (g2_rows_done),
        .held      (g_held[2]),
        .rd_req    ({c1_crs_req, c2_fine_req}),
        .rd_row    ({c1_crs_row, c2_fine_row}),
        .rd_word   ({c1_crs_word, c2_fine_word}),
        .rd_data   ({c1_crs_data, c2_fine_data}),
        .rd_release({c1_crs_release, c2_fine_release}),
        .errors    (g2_errors)
    );

    ltm_store_model #(
        .NAME        ("G3"),
        .ROWS        (LTM_G3_ROWS),
        .SAMPLE_W    (LTM_G_W),
        .WORD_SAMPLES(LTM_G_WORD_SAMPLES),
        .READERS     (1),
        .AW          (G3_AW),
        .MAX_SAMPLES (LTM_G3_SAMPLES)
    ) u_g3 (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (g_wr_valid[3]),
        .wr_data   (g_wr_data[3]),
        .wr_eol    (g_wr_eol[3]),
        .rows_done (g3_rows_done),
        .held      (g_held[3]),
        .rd_req    (c2_crs_req),
        .rd_row    (c2_crs_row),
        .rd_word   (c2_crs_word),
        .rd_data   (c2_crs_data),
        .rd_release(c2_crs_release),
        .errors    (g3_errors)
    );

    ltm_store_model #(
        .NAME        ("G'2"),
        .ROWS        (LTM_GP2_ROWS),
        .SAMPLE_W    (LTM_GP_W),
        .WORD_SAMPLES(LTM_GP_WORD_SAMPLES),
        .READERS     (1),
        .AW          (GP2_AW),
        .MAX_SAMPLES (LTM_G2_SAMPLES)
    ) u_gp2 (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (c2_valid),
        .wr_data   (c2_data),
        .wr_eol    (c2_eol),
        .rows_done (gp2_rows_done),
        .held      (gp2_held),
        .rd_req    (c1_gp_req),
        .rd_row    (c1_gp_row),
        .rd_word   (c1_gp_word),
        .rd_data   (c1_gp_data),
        .rd_release(c1_gp_release),
        .errors    (gp2_errors)
    );

    ltm_store_model #(
        .NAME        ("G'1"),
        .ROWS        (LTM_GP1_ROWS),
        .SAMPLE_W    (LTM_GP_W),
        .WORD_SAMPLES(LTM_GP_WORD_SAMPLES),
        .READERS     (1),
        .AW          (GP1_AW),
        .MAX_SAMPLES (LTM_G1_SAMPLES)
    ) u_gp1 (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (c1_valid),
        .wr_data   (c1_data),
        .wr_eol    (c1_eol),
        .rows_done (gp1_rows_done),
        .held      (gp1_held),
        .rd_req    (c0_gp1_req),
        .rd_row    (c0_gp1_row),
        .rd_word   (c0_gp1_word),
        .rd_data   (c0_gp1_data),
        .rd_release(c0_gp1_release),
        .errors    (gp1_errors)
    );

    // UNITS
    stn_ltm_collapse #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (2)
    ) u_collapse2 (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_cfg         (regs_cfg),
        .coll_fine_sof    (g_wr_valid[2] && g_wr_sof[2]),
        .coll_fine_ctx    (g_wr_ctx[2]),
        .coll_rows_fine   (g2_rows_done),
        .coll_rows_crs    (g3_rows_done),
        .coll_rows_gp     (8'd0),
        .coll_out_release (c1_gp_release),
        .coll_fine_rd_req (c2_fine_req),
        .coll_fine_rd_row (c2_fine_row),
        .coll_fine_rd_word(c2_fine_word),
        .coll_fine_rd_data(c2_fine_data),
        .coll_fine_release(c2_fine_release),
        .coll_crs_rd_req  (c2_crs_req),
        .coll_crs_rd_row  (c2_crs_row),
        .coll_crs_rd_word (c2_crs_word),
        .coll_crs_rd_data (c2_crs_data),
        .coll_crs_release (c2_crs_release),
        .coll_gp_rd_req   (c2_gp_req),
        .coll_gp_rd_row   (c2_gp_row),
        .coll_gp_rd_word  (c2_gp_word),
        .coll_gp_rd_data  ('0),
        .coll_gp_release  (c2_gp_release),
        .coll_valid       (c2_valid),
        .coll_data        (c2_data),
        .coll_ctx         (c2_ctx),
        .coll_sof         (c2_sof),
        .coll_eol         (c2_eol),
        .coll_eof         (c2_eof)
    );

    stn_ltm_collapse #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .LEVEL           (1)
    ) u_collapse1 (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_cfg         (regs_cfg),
        .coll_fine_sof    (g_wr_valid[1] && g_wr_sof[1]),
        .coll_fine_ctx    (g_wr_ctx[1]),
        .coll_rows_fine   (g1_rows_done),
        .coll_rows_crs    (g2_rows_done),
        .coll_rows_gp     (gp2_rows_done),
        .coll_out_release (c0_gp1_release),
        .coll_fine_rd_req (c1_fine_req),
        .coll_fine_rd_row (c1_fine_row),
        .coll_fine_rd_word(c1_fine_word),
        .coll_fine_rd_data(c1_fine_data),
        .coll_fine_release(c1_fine_release),
        .coll_crs_rd_req  (c1_crs_req),
        .coll_crs_rd_row  (c1_crs_row),
        .coll_crs_rd_word (c1_crs_word),
        .coll_crs_rd_data (c1_crs_data),
        .coll_crs_release (c1_crs_release),
        .coll_gp_rd_req   (c1_gp_req),
        .coll_gp_rd_row   (c1_gp_row),
        .coll_gp_rd_word  (c1_gp_word),
        .coll_gp_rd_data  (c1_gp_data),
        .coll_gp_release  (c1_gp_release),
        .coll_valid       (c1_valid),
        .coll_data        (c1_data),
        .coll_ctx         (c1_ctx),
        .coll_sof         (c1_sof),
        .coll_eol         (c1_eol),
        .coll_eof         (c1_eof)
    );

    stn_ltm_collapse0 #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_cfg     (regs_cfg),
        .ring_valid   (ring_valid),
        .ring_ctx     (ring_ctx),
        .ring_sof     (ring_sof),
        .ring_sol     (ring_sol),
        .ring_eof     (ring_eof),
        .ring_flag    (ring_flag),
        .ring_odd     (ring_odd),
        .coll_ready   (coll_ready),
        .g1_rows_done (g1_rows_done),
        .gp1_rows_done(gp1_rows_done),
        .g1_rd_req    (c0_g1_req),
        .g1_rd_row    (c0_g1_row),
        .g1_rd_word   (c0_g1_word),
        .g1_rd_data   (c0_g1_data),
        .g1_release   (c0_g1_release),
        .gp1_rd_req   (c0_gp1_req),
        .gp1_rd_row   (c0_gp1_row),
        .gp1_rd_word  (c0_gp1_word),
        .gp1_rd_data  (c0_gp1_data),
        .gp1_release  (c0_gp1_release),
        .luma_valid   (luma_valid),
        .luma_g0      (luma_g0),
        .luma_ctx     (luma_ctx),
        .luma_sof     (luma_sof),
        .luma_eol     (luma_eol),
        .luma_eof     (luma_eof),
        .luma_pix     (luma_pix),
        .coll_valid   (c0_valid),
        .coll_g       (c0_g),
        .coll_limited (c0_limited),
        .coll_pix     (c0_pix),
        .coll_ctx     (c0_ctx),
        .coll_sof     (c0_sof),
        .coll_eol     (c0_eol),
        .coll_eof     (c0_eof),
        .coll_flag    (c0_flag),
        .coll_odd     (c0_odd)
    );

    stn_ltm_gain #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_gain (
        .clk            (clk),
        .rst_n          (rst_n),
        .coll_valid     (c0_valid),
        .coll_g         (c0_g),
        .coll_limited   (c0_limited),
        .coll_pix       (c0_pix),
        .coll_ctx       (c0_ctx),
        .coll_sof       (c0_sof),
        .coll_eol       (c0_eol),
        .coll_eof       (c0_eof),
        .coll_flag      (c0_flag),
        .coll_odd       (c0_odd),
        .gain_valid     (gain_valid),
        .gain_data      (gain_data),
        .gain_ctx       (gain_ctx),
        .gain_sof       (gain_sof),
        .gain_eol       (gain_eol),
        .gain_eof       (gain_eof),
        .gain_flag      (gain_flag),
        .gain_stat_valid(gain_stat_valid),
        .gain_stat_ctx  (gain_stat_ctx),
        .gain_limited   (gain_limited),
        .gain_clamped   (gain_clamped)
    );

    // VECTORS
    task automatic read_plane(int fd, string tag, int f, int count, ref int unsigned plane[FMAX][PLANE]);
        string got;
        int code;
        int unsigned value;
        code = $fscanf(fd, "%s", got);
        if (code != 1 || got != tag) begin
            fail($sformatf("frame %0d: plane %s expected, %s found", f, tag, got));
            return;
        end
        for (int i = 0; i < count; i++) begin
            code = $fscanf(fd, "%h", value);
            plane[f][i] = value;
        end
    endtask

    task automatic load_vectors(string path);
        int fd;
        int code;
        string tag;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail($sformatf("cannot open the vector file %s", path));
            return;
        end
        while (nf < FMAX) begin
            int ctx;
            int width;
            int height;
            logic [LTM_CFG_W-1:0] cfg;
            code = $fscanf(fd, "%s", tag);
            if (code != 1 || tag != "F") break;
            code = $fscanf(fd, "%d %d %d %h", ctx, width, height, cfg);
            f_ctx[nf] = ctx;
            f_w[nf] = width;
            f_h[nf] = height;
            f_cfg[nf] = cfg;
            read_plane(fd, "R", nf, height, p_flag);
            read_plane(fd, "G1", nf, rows_of(nf, 1) * cols_of(nf, 1), p_g1);
            read_plane(fd, "G2", nf, rows_of(nf, 2) * cols_of(nf, 2), p_g2);
            read_plane(fd, "G3", nf, rows_of(nf, 3) * cols_of(nf, 3), p_g3);
            read_plane(fd, "Q2", nf, rows_of(nf, 2) * cols_of(nf, 2), p_q2);
            read_plane(fd, "Q1", nf, rows_of(nf, 1) * cols_of(nf, 1), p_q1);
            read_plane(fd, "G0", nf, rows_of(nf, 0) * cols_of(nf, 0), p_g0);
            read_plane(fd, "D", nf, rows_of(nf, 0) * cols_of(nf, 0), p_d);
            read_plane(fd, "L", nf, rows_of(nf, 0) * cols_of(nf, 0), p_lim);
            read_plane(fd, "P", nf, height * width, p_pix);
            read_plane(fd, "O", nf, height * width, p_out);
            read_plane(fd, "C", nf, height * width, p_clamp);
            frame_go[nf] = 1'b0;
            frame_done[nf] = 1'b0;
            nf++;
        end
        $fclose(fd);
    endtask

    // FRAME STARTS
    // A frame takes its context once the last frame that used the same one is out.
    task automatic run_frames();
        for (int f = 0; f < nf; f++) begin
            int last;
            last = -1;
            for (int e = 0; e < f; e++) if (f_ctx[e] == f_ctx[f]) last = e;
            while (last >= 0 && !frame_done[last]) @(negedge clk);
            regs_cfg[f_ctx[f]*LTM_CFG_W+:LTM_CFG_W] = f_cfg[f];
            frame_go[f] = 1'b1;
        end
    endtask

    // LEVEL WRITERS
    // Rows go in with random gaps and wait for a free row, as the reduce units would.
    task automatic write_level(int level);
        g_wr_valid[level] = 1'b0;
        for (int f = 0; f < nf; f++) begin
            int rows = rows_of(f, level);
            int cols = cols_of(f, level);
            int rows_cap = (level == 1) ? LTM_G1_ROWS : (level == 2) ? LTM_G2_ROWS : LTM_G3_ROWS;
            while (!frame_go[f]) @(negedge clk);
            for (int r = 0; r < rows; r++) begin
                while (g_held[level] >= rows_cap) @(negedge clk);
                for (int x = 0; x < cols; x++) begin
                    while (pick(level, 0, 99) < 10) begin
                        g_wr_valid[level] = 1'b0;
                        @(negedge clk);
                    end
                    g_wr_valid[level] = 1'b1;
                    g_wr_ctx[level] = f_ctx[f][0];
                    g_wr_sof[level] = (r == 0) && (x == 0);
                    g_wr_eol[level] = (x == cols - 1);
                    case (level)
                        1: g_wr_data[level] = LTM_G_W'(p_g1[f][r*cols+x]);
                        2: g_wr_data[level] = LTM_G_W'(p_g2[f][r*cols+x]);
                        default: g_wr_data[level] = LTM_G_W'(p_g3[f][r*cols+x]);
                    endcase
                    @(negedge clk);
                    g_wr_valid[level] = 1'b0;
                end
            end
        end
    endtask

    // RING BEATS
    // Each center row waits for coll_ready, and beats have random gaps as under output credits.
    int ring_rows = 0;

    task automatic drive_ring();
        for (int f = 0; f < nf; f++) begin
            int beats = f_w[f] / LTM_PPC;
            int m0 = cols_of(f, 0);
            while (!frame_go[f]) @(negedge clk);
            for (int c = 0; c < f_h[f]; c++) begin
                repeat (3) @(negedge clk);
                while (!coll_ready) @(negedge clk);
                for (int b = 0; b < beats; b++) begin
                    while (pick(0, 0, 99) < 8) begin
                        ring_valid = 1'b0;
                        @(negedge clk);
                    end
                    ring_valid = 1'b1;
                    ring_ctx = f_ctx[f][0];
                    ring_sof = (c == 0) && (b == 0);
                    ring_sol = (b == 0);
                    ring_eol = (b == beats - 1);
                    ring_eof = (c == f_h[f] - 1) && (b == beats - 1);
                    ring_flag = p_flag[f][c][0];
                    ring_odd = c[0];
                    for (int q = 0; q < LTM_QPC; q++) begin
                        ring_g0[q*LTM_G_W+:LTM_G_W] = c[0] ? '0 : LTM_G_W'(p_g0[f][(c/2)*m0+b*LTM_QPC+q]);
                    end
                    for (int i = 0; i < LTM_PPC; i++) begin
                        ring_pix[i*LTM_IN_PIX_W+:LTM_IN_PIX_W] = LTM_IN_PIX_W'(p_pix[f][c*f_w[f]+b*LTM_PPC+i]);
                    end
                    @(negedge clk);
                    ring_valid = 1'b0;
                    ring_sof = 1'b0;
                    ring_eof = 1'b0;
                end
                ring_rows++;
            end
        end
    endtask

    // LEVEL OUTPUT CHECKS
    int c2_frame = 0;
    int c2_index = 0;
    int c1_frame = 0;
    int c1_index = 0;

    task automatic check_level(string name, int level, ref int frame, ref int index, input logic valid,
                               input logic [LTM_GP_W-1:0] data, input logic ctx, input logic sof, input logic eol,
                               input logic eof);
        int cols;
        int total;
        int unsigned want;
        if (!valid) return;
        if (frame >= nf) begin
            fail($sformatf("%s: sample after the last frame", name));
            return;
        end
        cols = cols_of(frame, level);
        total = rows_of(frame, level) * cols;
        want = (level == 2) ? p_q2[frame][index] : p_q1[frame][index];
        if (data !== LTM_GP_W'(want) || ctx !== f_ctx[frame][0] || sof !== (index == 0) ||
            eol !== (index % cols == cols - 1) || eof !== (index == total - 1)) begin
            fail($sformatf("%s frame %0d row %0d col %0d: %h ctx %b sof %b eol %b eof %b, expected %h ctx %0d",
                           name, frame, index / cols, index % cols, data, ctx, sof, eol, eof, want, f_ctx[frame]));
        end else begin
            n_pass++;
        end
        index++;
        if (index == total) begin
            index = 0;
            frame++;
        end
    endtask

    always @(posedge clk) begin
        if (rst_n) begin
            check_level("G'2", 2, c2_frame, c2_index, c2_valid, c2_data, c2_ctx, c2_sof, c2_eol, c2_eof);
            check_level("G'1", 1, c1_frame, c1_index, c1_valid, c1_data, c1_ctx, c1_sof, c1_eol, c1_eof);
        end
    end

    // GAIN AND OUTPUT CHECKS
    int g_frame = 0;
    int g_row = 0;
    int g_beat = 0;
    int o_frame = 0;
    int o_row = 0;
    int o_beat = 0;
    int limited_seen = 0;
    int clamped_seen = 0;

    always @(posedge clk) begin
        if (rst_n && c0_valid && !c0_odd && g_frame < nf) begin
            for (int q = 0; q < LTM_QPC; q++) begin
                int at;
                at = (g_row / 2) * cols_of(g_frame, 0) + g_beat * LTM_QPC + q;
                if (c0_g[q*LTM_GAIN_W+:LTM_GAIN_W] !== LTM_GAIN_W'(p_d[g_frame][at]) ||
                    c0_limited[q] !== p_lim[g_frame][at][0]) begin
                    fail($sformatf("g frame %0d quad row %0d quad %0d: %h limited %b, expected %h limited %0d", g_frame,
                                   g_row / 2, g_beat * LTM_QPC + q, c0_g[q*LTM_GAIN_W+:LTM_GAIN_W], c0_limited[q],
                                   p_d[g_frame][at], p_lim[g_frame][at]));
                end else begin
                    n_pass++;
                end
            end
        end
        if (rst_n && c0_valid && g_frame < nf) begin
            if (c0_odd !== g_row[0]) fail($sformatf("collapse-0 row %0d odd flag %b", g_row, c0_odd));
            g_beat++;
            if (c0_eol) begin
                if (g_beat != f_w[g_frame] / LTM_PPC) fail($sformatf("collapse-0 row %0d of %0d beats", g_row, g_beat));
                g_beat = 0;
                g_row++;
                if (g_row == f_h[g_frame]) begin
                    g_row = 0;
                    g_frame++;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n && gain_valid) begin
            if (o_frame >= nf) begin
                fail("output beat after the last frame");
            end else begin
                int beats;
                int m0;
                int clamps;
                int limits;
                logic bad;
                beats = f_w[o_frame] / LTM_PPC;
                m0 = cols_of(o_frame, 0);
                clamps = 0;
                limits = 0;
                bad = 1'b0;
                for (int i = 0; i < LTM_PPC; i++) begin
                    int at;
                    at = o_row * f_w[o_frame] + o_beat * LTM_PPC + i;
                    clamps += p_clamp[o_frame][at];
                    if (gain_data[i*LTM_OUT_PIX_W+:LTM_OUT_PIX_W] !== LTM_OUT_PIX_W'(p_out[o_frame][at])) begin
                        bad = 1'b1;
                        fail($sformatf("out frame %0d row %0d pixel %0d: %0d, expected %0d (p %0d)", o_frame, o_row,
                                       o_beat * LTM_PPC + i, gain_data[i*LTM_OUT_PIX_W+:LTM_OUT_PIX_W],
                                       p_out[o_frame][at], p_pix[o_frame][at]));
                    end
                end
                if (!o_row[0]) begin
                    for (int q = 0; q < LTM_QPC; q++) limits += p_lim[o_frame][(o_row/2)*m0+o_beat*LTM_QPC+q];
                end
                if (!gain_stat_valid || gain_stat_ctx !== f_ctx[o_frame][0] || int'(gain_clamped) != clamps ||
                    int'(gain_limited) != limits) begin
                    bad = 1'b1;
                    fail($sformatf("out frame %0d row %0d beat %0d: %0d clamped %0d limited, expected %0d and %0d",
                                   o_frame, o_row, o_beat, gain_clamped, gain_limited, clamps, limits));
                end
                if (gain_ctx !== f_ctx[o_frame][0] || gain_sof !== (o_row == 0 && o_beat == 0) ||
                    gain_eol !== (o_beat == beats - 1) || gain_eof !== (o_row == f_h[o_frame] - 1 && o_beat == beats - 1) ||
                    gain_flag !== p_flag[o_frame][o_row][0]) begin
                    bad = 1'b1;
                    fail($sformatf("out frame %0d row %0d beat %0d: framing ctx %b sof %b eol %b eof %b flag %b", o_frame,
                                   o_row, o_beat, gain_ctx, gain_sof, gain_eol, gain_eof, gain_flag));
                end
                if (!bad) n_pass++;
                limited_seen += limits;
                clamped_seen += clamps;
                o_beat++;
                if (o_beat == beats) begin
                    o_beat = 0;
                    o_row++;
                    if (o_row == f_h[o_frame]) begin
                        frame_done[o_frame] = 1'b1;
                        o_row = 0;
                        o_frame++;
                    end
                end
            end
        end
    end

    // MAIN
    always @(posedge clk) cycle++;

    initial begin
        longint unsigned seed;
        string path;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        void'($value$plusargs("max_print=%d", max_print));
        for (int s = 0; s < 4; s++) rng[s] = 64'h9E3779B97F4A7C15 * (seed + 1 + 7 * s) ^ 64'hD1B54A32D192ED03;
        if (!$value$plusargs("vectors=%s", path)) path = "vectors";
        path = $sformatf("%s_p%0d.txt", path, LTM_PPC);
        for (int level = 1; level <= 3; level++) begin
            g_wr_valid[level] = 1'b0;
            g_wr_data[level] = '0;
            g_wr_eol[level] = 1'b0;
            g_wr_sof[level] = 1'b0;
            g_wr_ctx[level] = 1'b0;
        end
        load_vectors(path);
        $display("ltm_collapse: %0d frames from %s", nf, path);
        // Reset outlasts the bench's luma delay line, which has no reset of its own.
        repeat (LTM_LUMA_LAT + 5) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        fork
            run_frames();
            write_level(1);
            write_level(2);
            write_level(3);
            drive_ring();
        join_none
        while (o_frame < nf && cycle < longint'(watchdog)) @(negedge clk);
        repeat (20) @(negedge clk);
        if (o_frame < nf) begin
            fail($sformatf("watchdog: frame %0d row %0d out, G'2 frame %0d, G'1 frame %0d, %0d ring rows", o_frame, o_row,
                           c2_frame, c1_frame, ring_rows));
        end
        if (c2_frame != nf || c1_frame != nf) fail($sformatf("%0d G'2 and %0d G'1 frames", c2_frame, c1_frame));
        if (g1_errors + g2_errors + g3_errors + gp1_errors + gp2_errors > 0) fail("store access errors");
        if (limited_seen == 0 || clamped_seen == 0) fail("no gain-limited quad or no clamped pixel");
        $display("ltm_collapse: %0d limited quads, %0d clamped pixels, %0d cycles", limited_seen, clamped_seen, cycle);
        $display("%0d passed, %0d failed", n_pass, n_fail);
`ifdef VERILATOR
        if (n_fail > 0) $error("tb_ltm_collapse failed");
`endif
        $finish;
    end

endmodule
