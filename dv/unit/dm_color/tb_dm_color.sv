module tb_dm_color #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
);

    `include "stn_dm_defs.vh"

    // Latency of both units, ring_valid to the output valid
    localparam LATENCY = 7;

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // GREEN
    logic [NUM_CTX*DM_CFG_W-1:0] green_cfg;
    logic green_in_valid;
    logic [DM_GREEN_WIN_W-1:0] green_in_data;
    logic green_in_ctx;
    logic green_in_sof;
    logic green_in_sol;
    logic green_in_eol;
    logic green_in_eof;
    logic green_in_flag;
    logic green_in_odd;
    wire green_valid;
    wire [DM_INTERP_BEAT_W-1:0] green_data;
    wire green_ctx;
    wire green_sof;
    wire green_eol;
    wire green_eof;
    wire green_flag;
    wire green_stat_valid;
    wire green_stat_ctx;
    wire [DM_PPC-1:0] green_stat_h;
    wire [DM_PPC-1:0] green_stat_v;
    logic green_done;
    int green_pass;
    int green_fail;

    stn_dm_green #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_green (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs_cfg        (green_cfg),
        .ring_valid      (green_in_valid),
        .ring_data       (green_in_data),
        .ring_ctx        (green_in_ctx),
        .ring_sof        (green_in_sof),
        .ring_sol        (green_in_sol),
        .ring_eol        (green_in_eol),
        .ring_eof        (green_in_eof),
        .ring_flag       (green_in_flag),
        .ring_odd        (green_in_odd),
        .green_valid     (green_valid),
        .green_data      (green_data),
        .green_ctx       (green_ctx),
        .green_sof       (green_sof),
        .green_eol       (green_eol),
        .green_eof       (green_eof),
        .green_flag      (green_flag),
        .green_stat_valid(green_stat_valid),
        .green_stat_ctx  (green_stat_ctx),
        .green_stat_h    (green_stat_h),
        .green_stat_v    (green_stat_v)
    );

    tb_dm_color_stream #(
        .NAME    ("green"),
        .PPC     (DM_PPC),
        .CFG_W   (NUM_CTX * DM_CFG_W),
        .WIN_W   (DM_GREEN_WIN_W),
        .OUT_W   (DM_INTERP_BEAT_W),
        .LATENCY (LATENCY),
        .HAS_STAT(1)
    ) u_green_stream (
        .clk       (clk),
        .rst_n     (rst_n),
        .regs_cfg  (green_cfg),
        .ring_valid(green_in_valid),
        .ring_data (green_in_data),
        .ring_ctx  (green_in_ctx),
        .ring_sof  (green_in_sof),
        .ring_sol  (green_in_sol),
        .ring_eol  (green_in_eol),
        .ring_eof  (green_in_eof),
        .ring_flag (green_in_flag),
        .ring_odd  (green_in_odd),
        .out_valid (green_valid),
        .out_data  (green_data),
        .out_ctx   (green_ctx),
        .out_sof   (green_sof),
        .out_eol   (green_eol),
        .out_eof   (green_eof),
        .out_flag  (green_flag),
        .stat_valid(green_stat_valid),
        .stat_ctx  (green_stat_ctx),
        .stat_h    (green_stat_h),
        .stat_v    (green_stat_v),
        .done      (green_done),
        .n_pass    (green_pass),
        .n_fail    (green_fail)
    );

    // RED AND BLUE
    logic [NUM_CTX*DM_CFG_W-1:0] rb_cfg;
    logic rb_in_valid;
    logic [DM_RB_WIN_W-1:0] rb_in_data;
    logic rb_in_ctx;
    logic rb_in_sof;
    logic rb_in_sol;
    logic rb_in_eol;
    logic rb_in_eof;
    logic rb_in_flag;
    logic rb_in_odd;
    wire rb_valid;
    wire [DM_CHROMA_BEAT_W-1:0] rb_data;
    wire rb_ctx;
    wire rb_sof;
    wire rb_eol;
    wire rb_eof;
    wire rb_flag;
    logic rb_done;
    int rb_pass;
    int rb_fail;

    stn_dm_rb #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH)
    ) u_rb (
        .clk       (clk),
        .rst_n     (rst_n),
        .regs_cfg  (rb_cfg),
        .ring_valid(rb_in_valid),
        .ring_data (rb_in_data),
        .ring_ctx  (rb_in_ctx),
        .ring_sof  (rb_in_sof),
        .ring_sol  (rb_in_sol),
        .ring_eol  (rb_in_eol),
        .ring_eof  (rb_in_eof),
        .ring_flag (rb_in_flag),
        .ring_odd  (rb_in_odd),
        .rb_valid  (rb_valid),
        .rb_data   (rb_data),
        .rb_ctx    (rb_ctx),
        .rb_sof    (rb_sof),
        .rb_eol    (rb_eol),
        .rb_eof    (rb_eof),
        .rb_flag   (rb_flag)
    );

    tb_dm_color_stream #(
        .NAME    ("rb"),
        .PPC     (DM_PPC),
        .CFG_W   (NUM_CTX * DM_CFG_W),
        .WIN_W   (DM_RB_WIN_W),
        .OUT_W   (DM_CHROMA_BEAT_W),
        .LATENCY (LATENCY),
        .HAS_STAT(0)
    ) u_rb_stream (
        .clk       (clk),
        .rst_n     (rst_n),
        .regs_cfg  (rb_cfg),
        .ring_valid(rb_in_valid),
        .ring_data (rb_in_data),
        .ring_ctx  (rb_in_ctx),
        .ring_sof  (rb_in_sof),
        .ring_sol  (rb_in_sol),
        .ring_eol  (rb_in_eol),
        .ring_eof  (rb_in_eof),
        .ring_flag (rb_in_flag),
        .ring_odd  (rb_in_odd),
        .out_valid (rb_valid),
        .out_data  (rb_data),
        .out_ctx   (rb_ctx),
        .out_sof   (rb_sof),
        .out_eol   (rb_eol),
        .out_eof   (rb_eof),
        .out_flag  (rb_flag),
        .stat_valid(1'b0),
        .stat_ctx  (1'b0),
        .stat_h    ('0),
        .stat_v    ('0),
        .done      (rb_done),
        .n_pass    (rb_pass),
        .n_fail    (rb_fail)
    );

    // WATCHDOG
    int watchdog = 20000;
    longint clocks = 0;

    always @(posedge clk) begin
        clocks++;
        if (clocks > longint'(watchdog) * 100) begin
            $error("watchdog: the run did not end");
            finish_run();
        end
    end

    task automatic finish_run();
        int passed;
        int failed;
        passed = green_pass + rb_pass;
        failed = green_fail + rb_fail + ((green_done && rb_done) ? 0 : 1);
        $display("%0d passed, %0d failed", passed, failed);
`ifdef VERILATOR
        if (failed > 0) $error("tb_dm_color failed");
`endif
        $finish;
    endtask

    // MAIN
    initial begin
        void'($value$plusargs("watchdog=%d", watchdog));
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        wait (green_done && rb_done);
        repeat (2) @(negedge clk);
        finish_run();
    end

endmodule
