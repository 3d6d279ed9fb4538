// Pipelined adder tree of the spatial filter, one adder level per clock.
module stn_snr_tree #(
    parameter COUNT = 25,
    parameter IN_W  = 20
) (
    clk,
    terms,
    total
);

    localparam LEVELS = $clog2(COUNT);  // also the latency
    localparam OUT_W = IN_W + LEVELS;

    // PORTS
    input wire clk;
    input wire [COUNT*IN_W-1:0] terms;
    output wire [OUT_W-1:0] total;

    // LEVELS
    genvar level;
    genvar item;

    generate
        for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
            localparam LEVEL_N = (COUNT + (1 << level) - 1) >> level;
            localparam LEVEL_W = IN_W + level;

            wire [LEVEL_N*LEVEL_W-1:0] sums;

            if (level == 0) begin : g_terms
                assign sums = terms;
            end else begin : g_adders
                localparam PREV_N = (COUNT + (1 << (level - 1)) - 1) >> (level - 1);
                localparam PREV_W = LEVEL_W - 1;

                for (item = 0; item < LEVEL_N; item = item + 1) begin : g_item
                    reg  [LEVEL_W-1:0] sum_q;
                    wire [ PREV_W-1:0] left = g_level[level-1].sums[2*item*PREV_W+:PREV_W];

                    if (2 * item + 1 < PREV_N) begin : g_pair
                        wire [PREV_W-1:0] right = g_level[level-1].sums[(2*item+1)*PREV_W+:PREV_W];

                        always @(posedge clk) begin
                            sum_q <= {1'b0, left} + {1'b0, right};
                        end
                    end else begin : g_single
                        always @(posedge clk) begin
                            sum_q <= {1'b0, left};
                        end
                    end

                    assign sums[item*LEVEL_W+:LEVEL_W] = sum_q;
                end
            end
        end
    endgenerate

    assign total = g_level[LEVELS].sums;

endmodule
