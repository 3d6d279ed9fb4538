// Unit test of stn_lut_interp against integer arithmetic written out here.
module tb_lut_interp #(
    parameter ENTRY_W     = 12,
    parameter OUT_W       = 12,
    parameter ROUND_SHIFT = 8,
    parameter KNOTS       = 17,
    parameter INDEX_W     = 12,
    parameter FRAC_W      = 8,
    parameter SIGNED      = 0,
    parameter EXTEND      = 0
);

    localparam SAMPLES = 40000;
    localparam TABLE_EVERY = 64;  // samples between new tables
    localparam LATENCY = 2;

    // CLOCK
    logic clk = 1'b0;
    always #1 clk = ~clk;

    // DUT
    logic [KNOTS*ENTRY_W-1:0] table_in;
    logic [INDEX_W-1:0] index;
    wire [OUT_W-1:0] value;

    stn_lut_interp #(
        .ENTRY_W    (ENTRY_W),
        .OUT_W      (OUT_W),
        .ROUND_SHIFT(ROUND_SHIFT),
        .KNOTS      (KNOTS),
        .INDEX_W    (INDEX_W),
        .FRAC_W     (FRAC_W),
        .SIGNED     (SIGNED),
        .EXTEND     (EXTEND)
    ) dut (
        .clk     (clk),
        .table_in(table_in),
        .index   (index),
        .value   (value)
    );

    // RANDOM STREAMS: 0 tables, 1 indices
    logic [63:0] rng[2];
`include "stn_unit_rand.svh"

    // REFERENCE
    function automatic longint knot_value(int k);
        logic [ENTRY_W-1:0] raw;
        raw = table_in[k*ENTRY_W+:ENTRY_W];
        if (SIGNED != 0 && raw[ENTRY_W-1]) return longint'(raw) - (longint'(1) << ENTRY_W);
        return longint'(raw);
    endfunction

    function automatic logic [OUT_W-1:0] expected_value();
        longint k;
        longint offset;
        longint low;
        longint high;
        longint exact;
        k = longint'(index) >> FRAC_W;
        if (EXTEND != 0 && k > KNOTS - 2) k = KNOTS - 2;
        offset = longint'(index) - (k << FRAC_W);
        low = knot_value(int'(k));
        high = knot_value(int'(k) + 1);
        exact = (low << FRAC_W) + (high - low) * offset + (longint'(1) << (ROUND_SHIFT - 1));
        exact = exact >>> ROUND_SHIFT;
        return OUT_W'(exact);
    endfunction

    // STIMULUS
    function automatic logic [ENTRY_W-1:0] draw_knot(int style, int k);
        logic [ENTRY_W-1:0] low_end;
        logic [ENTRY_W-1:0] high_end;
        low_end  = (SIGNED != 0) ? {1'b1, {(ENTRY_W - 1) {1'b0}}} : '0;
        high_end = (SIGNED != 0) ? {1'b0, {(ENTRY_W - 1) {1'b1}}} : '1;
        case (style)
            0: return (k % 2 == 0) ? low_end : high_end;
            1: return (k % 2 == 0) ? high_end : low_end;
            2: return (k < KNOTS - 1) ? low_end : high_end;
            default: return ENTRY_W'({rnd(0), rnd(0)});
        endcase
    endfunction

    function automatic logic [INDEX_W-1:0] draw_index(int sample);
        case (rnd(1) % 8)
            0: return '1;
            1: return '0;
            2: return INDEX_W'(pick(1, 0, KNOTS - 1)) << FRAC_W;
            default: return INDEX_W'({rnd(1), rnd(1)});
        endcase
    endfunction

    // CHECK
    logic [OUT_W-1:0] expect_pipe[LATENCY];
    logic [LATENCY-1:0] valid_pipe = '0;
    int n_pass = 0;
    int n_fail = 0;

    initial begin
        longint unsigned seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        for (int s = 0; s < 2; s++) rng[s] = 64'h9E3779B97F4A7C15 * (seed + 1 + 7 * s) ^ 64'hD1B54A32D192ED03;
        for (int sample = 0; sample < SAMPLES + LATENCY; sample++) begin
            if (sample < SAMPLES) begin
                if (sample % TABLE_EVERY == 0) begin
                    int style;
                    style = (sample / TABLE_EVERY) % 6;
                    for (int k = 0; k < KNOTS; k++) table_in[k*ENTRY_W+:ENTRY_W] = draw_knot(style, k);
                end
                index = draw_index(sample);
            end
            @(posedge clk);
            if (valid_pipe[LATENCY-1]) begin
                if (value === expect_pipe[LATENCY-1]) begin
                    n_pass++;
                end else begin
                    n_fail++;
                    if (n_fail <= 20) $display("%%Error: sample %0d: value %h expected %h", sample - LATENCY, value,
                                               expect_pipe[LATENCY-1]);
                end
            end
            for (int stage = LATENCY - 1; stage > 0; stage--) begin
                expect_pipe[stage] = expect_pipe[stage-1];
            end
            expect_pipe[0] = expected_value();
            valid_pipe = {valid_pipe[LATENCY-2:0], sample < SAMPLES};
            @(negedge clk);
        end
        $display("lut_interp: KNOTS %0d, INDEX_W %0d, FRAC_W %0d, SIGNED %0d, EXTEND %0d", KNOTS, INDEX_W, FRAC_W,
                 SIGNED, EXTEND);
        $display("%0d passed, %0d failed", n_pass, n_fail);
        if (n_fail > 0) $error("tb_lut_interp failed");
        $finish;
    end

endmodule
