// Level store of the tone mapper bench: rows by free-running count, three read slots per reader.
module ltm_store_model #(
    parameter string NAME         = "store",
    parameter        ROWS         = 8,
    parameter        SAMPLE_W     = 16,
    parameter        WORD_SAMPLES = 16,
    parameter        READERS      = 1,
    parameter        AW           = 1,
    parameter        MAX_SAMPLES  = 256
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          wr_valid,
    input  logic [          SAMPLE_W-1:0] wr_data,
    input  logic                          wr_eol,
    output logic [                   7:0] rows_done,
    output int                            held,
    input  logic [         3*READERS-1:0] rd_req,
    input  logic [       3*8*READERS-1:0] rd_row,
    input  logic [      AW*READERS-1:0]   rd_word,
    output logic [   3*256*READERS-1:0]   rd_data,
    input  logic [         8*READERS-1:0] rd_release,
    output int                            errors
);

    localparam WORD_W = 256;

    logic [SAMPLE_W-1:0] mem[256][MAX_SAMPLES];
    logic [7:0] wr_count;
    int wr_col;
    logic [3*WORD_W*READERS-1:0] data_q;
    logic [7:0] release_q[READERS];

    // Rows allocated and not yet released by the reader that lags most
    always_comb begin
        held = 0;
        for (int r = 0; r < READERS; r++) begin
            logic [7:0] span;
            span = wr_count + 8'(wr_col != 0) - rd_release[8*r+:8];
            if (int'(span) > held) held = int'(span);
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_count  <= '0;
            rows_done <= '0;
            wr_col    <= 0;
            errors    <= 0;
            for (int r = 0; r < READERS; r++) release_q[r] <= '0;
        end else begin
            rows_done <= wr_count;

            // WRITES
            if (wr_valid) begin
                if (wr_col == 0 && held >= ROWS) begin
                    errors <= errors + 1;
                    $display("%%Error: [%0t] %s: row %0d started with no free row", $time, NAME, wr_count);
                end
                if (wr_col < MAX_SAMPLES) mem[wr_count][wr_col] <= wr_data;
                if (wr_eol) begin
                    wr_count <= wr_count + 1'b1;
                    wr_col   <= 0;
                end else begin
                    wr_col <= wr_col + 1;
                end
            end

            // READS AND RELEASES
            for (int r = 0; r < READERS; r++) begin
                logic [7:0] step;
                step = rd_release[8*r+:8] - release_q[r];
                release_q[r] <= rd_release[8*r+:8];
                if (step[7]) begin
                    errors <= errors + 1;
                    $display("%%Error: [%0t] %s: reader %0d release moved back", $time, NAME, r);
                end
                for (int s = 0; s < 3; s++) begin
                    logic [7:0] row;
                    logic [7:0] left;
                    logic [7:0] kept;
                    row  = rd_row[8*(3*r+s)+:8];
                    left = rows_done - row;
                    kept = row - rd_release[8*r+:8];
                    if (rd_req[3*r+s] && (left[7] || left == 0 || kept[7])) begin
                        errors <= errors + 1;
                        $display("%%Error: [%0t] %s: reader %0d slot %0d read row %0d (done %0d, released %0d)", $time,
                                 NAME, r, s, row, rows_done, rd_release[8*r+:8]);
                    end
                    for (int i = 0; i < WORD_SAMPLES; i++) begin
                        int col;
                        col = int'(rd_word[AW*r+:AW]) * WORD_SAMPLES + i;
                        data_q[(3*r+s)*WORD_W+i*SAMPLE_W+:SAMPLE_W] <=
                            (rd_req[3*r+s] && col < MAX_SAMPLES) ? mem[row][col] : 'x;
                    end
                end
            end
            rd_data <= data_q;
        end
    end

endmodule
