module stn_credit_fifo_props #(
    parameter DATA_W         = 8,
    parameter DEPTH          = 40,
    parameter MAX_ARRAY_BITS = 160,
    parameter LEVEL_W        = $clog2(DEPTH + 1),
    parameter PTR_W          = $clog2(DEPTH)
) (
    input wire              clk,
    input wire              rst_n,
    input wire              in_reserve,
    input wire              in_valid,
    input wire [DATA_W-1:0] in_data,
    input wire              out_ready,
    input wire              watch        // follow this push
);

    wire               in_credit;
    wire               out_valid;
    wire [ DATA_W-1:0] out_data;
    wire [LEVEL_W-1:0] level;
    wire [LEVEL_W-1:0] free_count;

    stn_credit_fifo #(
        .DATA_W        (DATA_W),
        .DEPTH         (DEPTH),
        .MAX_ARRAY_BITS(MAX_ARRAY_BITS),
        .LEVEL_W       (LEVEL_W)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_reserve(in_reserve),
        .in_credit (in_credit),
        .in_valid  (in_valid),
        .in_data   (in_data),
        .out_valid (out_valid),
        .out_ready (out_ready),
        .out_data  (out_data),
        .level     (level),
        .free_count(free_count)
    );

    localparam [LEVEL_W-1:0] FULL = DEPTH;
    localparam [PTR_W-1:0] LAST_SLOT = DEPTH - 1;

    wire pop = out_valid && out_ready;

    // RESET
    reg  started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // The credit is registered and stays low in the first clock after reset.
    reg running;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else begin
            running <= 1'b1;
        end
    end

    // BEATS IN FLIGHT
    // Issued beats that have reserved an entry and are not yet written.
    reg [LEVEL_W-1:0] flight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flight <= {LEVEL_W{1'b0}};
        end else begin
            flight <= flight + in_reserve - in_valid;
        end
    end

    // POINTER INDICES
    reg [PTR_W-1:0] wr_index;
    reg [PTR_W-1:0] rd_index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_index <= {PTR_W{1'b0}};
            rd_index <= {PTR_W{1'b0}};
        end else begin
            if (in_valid) begin
                wr_index <= (wr_index == LAST_SLOT) ? {PTR_W{1'b0}} : wr_index + 1'b1;
            end
            if (pop) begin
                rd_index <= (rd_index == LAST_SLOT) ? {PTR_W{1'b0}} : rd_index + 1'b1;
            end
        end
    end

    wire [PTR_W:0] fill_dist = (wr_index >= rd_index) ? ({1'b0, wr_index} - {1'b0, rd_index}) :
                                                        ({1'b0, wr_index} + DEPTH[PTR_W:0] - {1'b0, rd_index});

    // TAGGED TOKEN
    reg held;
    reg gone;
    reg [LEVEL_W-1:0] ahead;
    reg [PTR_W-1:0] slot;
    reg [DATA_W-1:0] token;

    wire take = in_valid && watch && !held && !gone;
    wire leave = held && pop && (ahead == {LEVEL_W{1'b0}});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held  <= 1'b0;
            gone  <= 1'b0;
            ahead <= {LEVEL_W{1'b0}};
            slot  <= {PTR_W{1'b0}};
            token <= {DATA_W{1'b0}};
        end else begin
            if (take) begin
                held  <= 1'b1;
                ahead <= level - {{(LEVEL_W - 1) {1'b0}}, pop};
                slot  <= wr_index;
                token <= in_data;
            end else if (leave) begin
                held <= 1'b0;
                gone <= 1'b1;
            end else if (held && pop) begin
                ahead <= ahead - 1'b1;
            end
        end
    end

    wire [PTR_W:0] slot_dist = (slot >= rd_index) ? ({1'b0, slot} - {1'b0, rd_index}) :
                                                    ({1'b0, slot} + DEPTH[PTR_W:0] - {1'b0, rd_index});

    // ENVIRONMENT
    // Beats are issued only against a credit, and every write was issued earlier.
    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
        if (rst_n) begin
            if (in_reserve) begin
                assume (in_credit);
            end
            if (in_valid) begin
                assume (flight != {LEVEL_W{1'b0}});
            end
        end
    end

    // ASSERTIONS
    always @(posedge clk) begin
        if (rst_n) begin
            // accounting
            assert ({1'b0, free_count} + level + flight == DEPTH);
            assert (level <= FULL);
            if (running) begin
                assert (in_credit == (free_count != {LEVEL_W{1'b0}}));
            end else begin
                assert (!in_credit);
            end
            assert (out_valid == (level != {LEVEL_W{1'b0}}));
            if (level == FULL) begin
                assert (!in_valid);
            end

            // pointers
            assert (u_dut.wr_sel == ({{(DEPTH - 1) {1'b0}}, 1'b1} << wr_index));
            assert (u_dut.rd_sel == ({{(DEPTH - 1) {1'b0}}, 1'b1} << rd_index));
            assert (wr_index <= LAST_SLOT);
            assert (rd_index <= LAST_SLOT);
            if (level == FULL || level == {LEVEL_W{1'b0}}) begin
                assert (wr_index == rd_index);
            end else begin
                assert (fill_dist == level);
            end

            // tagged token
            if (held) begin
                assert (ahead < level);
                assert (slot <= LAST_SLOT);
                assert (slot_dist == ahead);
            end
            if (leave) begin
                assert (out_data == token);
            end

            // reachability
            cover (level == FULL);
            cover (leave && in_valid && (slot == LAST_SLOT));
            cover ((flight == FULL) && !in_credit);
        end
    end

    // STORED TOKEN, SLICE BY SLICE
    localparam SLICE_MAX = MAX_ARRAY_BITS / DEPTH;
    localparam SLICE_W = (SLICE_MAX < DATA_W) ? SLICE_MAX : DATA_W;
    localparam SLICES = (DATA_W + SLICE_W - 1) / SLICE_W;

    genvar slice;
    generate
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
            localparam LSB = slice * SLICE_W;
            localparam W = (DATA_W - LSB < SLICE_W) ? DATA_W - LSB : SLICE_W;

            always @(posedge clk) begin
                if (rst_n && held) begin
                    assert (u_dut.g_slice[slice].mem[slot] == token[LSB+:W]);
                end
            end
        end
    endgenerate

endmodule
