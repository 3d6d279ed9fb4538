module stn_refrd_ar_props #(
    parameter MAX_READS  = 8,
    parameter ADDR_WIDTH = 32,
    parameter BA_W       = ADDR_WIDTH - 4,
    parameter STRIDE_W   = 11,
    parameter OPEN_W     = 4,
    parameter LEN_W      = 5
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  cmd_valid,
    input wire                  cmd_ready,
    input wire [      BA_W-1:0] cmd_addr,
    input wire [  STRIDE_W-1:0] cmd_beats,
    input wire                  read_done,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [ADDR_WIDTH-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire [           2:0] m_axi_arsize,
    input wire [           1:0] m_axi_arburst,
    input wire [           3:0] m_axi_arcache,
    input wire [           2:0] m_axi_arprot,
    input wire                  active,
    input wire [      BA_W-1:0] beat_addr,
    input wire [  STRIDE_W-1:0] beats_left,
    input wire                  ar_load,
    input wire [     LEN_W-1:0] burst_len,
    input wire                  burst_last,
    input wire [    OPEN_W-1:0] reads_open
);

    // Rows of the proof are at most 256 pixels wide, which keeps the induction short.
    localparam ROW_PIXELS = 256;
    localparam ROW_BEATS = (12 * ROW_PIXELS + 127) / 128;  // widest row stride
    localparam [OPEN_W-1:0] READS = MAX_READS;
    localparam W = BA_W + 1;  // addresses with a carry bit

    wire cmd_take = cmd_valid && cmd_ready;
    wire ar_take = m_axi_arvalid && m_axi_arready;

    // RESET
    reg  started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // ROW BOOKKEEPING
    reg  [W-1:0] row_lo;  // row under the splitter
    reg  [W-1:0] row_end;
    reg  [W-1:0] row_next;
    reg  [W-1:0] ar_lo;  // row of the burst in the address register
    reg  [W-1:0] ar_end;
    wire [W-1:0] cmd_end = {1'b0, cmd_addr} + cmd_beats;
    wire [W-1:0] load_end = {1'b0, beat_addr} + burst_len;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_lo   <= {W{1'b0}};
            row_end  <= {W{1'b0}};
            row_next <= {W{1'b0}};
            ar_lo    <= {W{1'b0}};
            ar_end   <= {W{1'b0}};
        end else begin
            if (ar_load) begin
                ar_lo  <= row_lo;
                ar_end <= row_end;
            end
            if (cmd_take) begin
                row_lo   <= {1'b0, cmd_addr};
                row_end  <= cmd_end;
                row_next <= {1'b0, cmd_addr};
            end else if (ar_load) begin
                row_next <= load_end;
            end
        end
    end

    // OUTSTANDING BURSTS (accepted on AR, last beat not back)
    reg [OPEN_W+1:0] in_flight;  // two spare bits, so an excess shows
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= {(OPEN_W + 2) {1'b0}};
        end else begin
            in_flight <= in_flight + ar_take - read_done;
        end
    end

    // STABILITY
    reg                  past_stall;
    reg [ADDR_WIDTH-1:0] past_addr;
    reg [           7:0] past_len;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            past_stall <= 1'b0;
            past_addr  <= {ADDR_WIDTH{1'b0}};
            past_len   <= 8'd0;
        end else begin
            past_stall <= m_axi_arvalid && !m_axi_arready;
            past_addr  <= m_axi_araddr;
            past_len   <= m_axi_arlen;
        end
    end

    // ENVIRONMENT
    // Rows are at least one beat, at most the widest stride, and do not wrap the
    // address space. A last R beat only comes for a burst accepted earlier.
    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
        if (cmd_valid) begin
            assume (cmd_beats != {STRIDE_W{1'b0}});
            assume (cmd_beats <= ROW_BEATS);
            assume (!cmd_end[W-1]);
        end
        if (read_done) begin
            assume (in_flight != {(OPEN_W + 2) {1'b0}});
        end
    end

    // ASSERTIONS
    wire [W-1:0] ar_first = {1'b0, m_axi_araddr[ADDR_WIDTH-1:4]};
    wire [W-1:0] ar_stop = ar_first + m_axi_arlen + 1'b1;
    wire [  8:0] page_stop = {1'b0, m_axi_araddr[11:4]} + m_axi_arlen;

    always @(posedge clk) begin
        if (rst_n) begin
            // read credits
            assert (reads_open <= READS);
            assert (in_flight <= READS);
            assert (reads_open == in_flight + m_axi_arvalid);

            // splitter state
            assert (!row_end[W-1]);
            assert (row_next <= row_end);
            if (active) begin
                assert (beats_left != {STRIDE_W{1'b0}});
                assert ({1'b0, beat_addr} == row_next);
                assert (row_next + beats_left == row_end);
                assert (row_lo <= row_next);
            end
            if (ar_load) begin
                assert (burst_len != {LEN_W{1'b0}});
                assert (burst_len <= 5'd16);
                assert (load_end <= row_end);
                assert ({1'b0, beat_addr[7:0]} + burst_len <= 9'd256);
                assert (burst_last == (load_end == row_end));
            end

            // AR channel
            if (m_axi_arvalid) begin
                assert (m_axi_arlen <= 8'd15);
                assert (m_axi_araddr[3:0] == 4'h0);
                assert (page_stop <= 9'd255);
                assert (ar_first >= ar_lo);
                assert (ar_stop <= ar_end);
                assert (m_axi_arsize == 3'd4);
                assert (m_axi_arburst == 2'b01);
                assert (m_axi_arcache == 4'b0011);
                assert (m_axi_arprot == 3'b000);
            end
            if (past_stall) begin
                assert (m_axi_arvalid);
                assert (m_axi_araddr == past_addr);
                assert (m_axi_arlen == past_len);
            end

            // reachability
            cover (in_flight == READS);
            cover (ar_load && (burst_len < 5'd16) && !burst_last);
        end
    end

endmodule

bind stn_refrd_ar stn_refrd_ar_props #(
    .MAX_READS (MAX_READS),
    .ADDR_WIDTH(ADDR_WIDTH),
    .BA_W      (BA_W),
    .STRIDE_W  (STRIDE_W),
    .OPEN_W    (OPEN_W),
    .LEN_W     (LEN_W)
) u_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd_addr     (cmd_addr),
    .cmd_beats    (cmd_beats),
    .read_done    (read_done),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .active       (active),
    .beat_addr    (beat_addr),
    .beats_left   (beats_left),
    .ar_load      (ar_load),
    .burst_len    (burst_len),
    .burst_last   (burst_last),
    .reads_open   (reads_open)
);
