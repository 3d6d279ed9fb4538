module stn_fifo_props #(
    parameter DATA_W  = 32,
    parameter DEPTH   = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1),
    parameter PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              in_valid,
    input wire [DATA_W-1:0] in_data,
    input wire              out_ready,
    input wire              watch       // follow this push
);

    wire               in_ready;
    wire               out_valid;
    wire [ DATA_W-1:0] out_data;
    wire [LEVEL_W-1:0] level;

    stn_fifo #(
        .DATA_W (DATA_W),
        .DEPTH  (DEPTH),
        .LEVEL_W(LEVEL_W)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .level    (level)
    );

    wire [PTR_W-1:0] wr_ptr = u_dut.wr_ptr;
    wire [PTR_W-1:0] rd_ptr = u_dut.rd_ptr;

    localparam [LEVEL_W-1:0] FULL = DEPTH;
    localparam [PTR_W-1:0] LAST_SLOT = DEPTH - 1;

    wire push = in_valid && in_ready;
    wire pop = out_valid && out_ready;

    // RESET
    reg  started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
    end

    // TAGGED TOKEN
    // One push, chosen freely, is watched until it leaves. Its data must come out
    // exactly when every entry ahead of it has left.
    reg                held;
    reg                gone;
    reg  [LEVEL_W-1:0] ahead;
    reg  [  PTR_W-1:0] slot;
    reg  [ DATA_W-1:0] token;

    wire               take = push && watch && !held && !gone;
    wire               leave = held && pop && (ahead == {LEVEL_W{1'b0}});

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
                slot  <= wr_ptr;
                token <= in_data;
            end else if (leave) begin
                held <= 1'b0;
                gone <= 1'b1;
            end else if (held && pop) begin
                ahead <= ahead - 1'b1;
            end
        end
    end

    // Position of an entry counted from the read pointer, modulo DEPTH.
    wire [PTR_W:0] slot_dist = (slot >= rd_ptr) ? ({1'b0, slot} - {1'b0, rd_ptr}) :
                                                  ({1'b0, slot} + DEPTH[PTR_W:0] - {1'b0, rd_ptr});
    wire [PTR_W:0] fill_dist = (wr_ptr >= rd_ptr) ? ({1'b0, wr_ptr} - {1'b0, rd_ptr}) :
                                                    ({1'b0, wr_ptr} + DEPTH[PTR_W:0] - {1'b0, rd_ptr});

    // DRAIN
    reg [LEVEL_W:0] quiet;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            quiet <= {(LEVEL_W + 1) {1'b0}};
        end else if (in_valid || !out_ready) begin
            quiet <= {(LEVEL_W + 1) {1'b0}};
        end else if (quiet <= FULL) begin
            quiet <= quiet + 1'b1;
        end
    end

    // ASSERTIONS
    reg               past_valid;
    reg [LEVEL_W-1:0] past_level;
    reg               past_push;
    reg               past_pop;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            past_valid <= 1'b0;
            past_level <= {LEVEL_W{1'b0}};
            past_push  <= 1'b0;
            past_pop   <= 1'b0;
        end else begin
            past_valid <= 1'b1;
            past_level <= level;
            past_push  <= push;
            past_pop   <= pop;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            // level and flags
            assert (level <= FULL);
            assert (in_ready == (level != FULL));
            assert (out_valid == (level != {LEVEL_W{1'b0}}));
            assert (wr_ptr <= LAST_SLOT);
            assert (rd_ptr <= LAST_SLOT);
            if (level == FULL || level == {LEVEL_W{1'b0}}) begin
                assert (wr_ptr == rd_ptr);
            end else begin
                assert (fill_dist == level);
            end
            if (past_valid) begin
                assert (level == past_level + past_push - past_pop);
            end

            // no push while full
            if (level == FULL) begin
                assert (!push);
            end

            // tagged token
            if (held) begin
                assert (ahead < level);
                assert (slot <= LAST_SLOT);
                assert (slot_dist == ahead);
                assert (u_dut.mem[slot] == token);
            end
            if (leave) begin
                assert (out_data == token);
            end

            // reachability
            cover (leave && (ahead == {LEVEL_W{1'b0}}) && (level == FULL));
            cover (leave && push && (slot == LAST_SLOT));

            // drain with out_ready held high
            assert ((level == {LEVEL_W{1'b0}}) || (level + quiet <= FULL));
            if (quiet >= FULL) begin
                assert (level == {LEVEL_W{1'b0}});
            end
        end
    end

endmodule
