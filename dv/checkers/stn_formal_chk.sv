// bind stn_fifo stn_formal_fifo_chk #(
//     .DATA_W (DATA_W),
//     .DEPTH  (DEPTH),
//     .LEVEL_W(LEVEL_W)
// ) u_formal_chk (.*);
//
// bind stn_refrd_ar stn_formal_ar_chk #(
//     .MAX_READS (MAX_READS),
//     .ADDR_WIDTH(ADDR_WIDTH)
// ) u_formal_chk (.*);
//
// bind stn_wr stn_formal_wr_chk #(
//     .ADDR_WIDTH(ADDR_WIDTH)
// ) u_formal_chk (.*);

// The three checkers share one file, next to the proofs they mirror.
/* verilator lint_off DECLFILENAME */

// FIFO
module stn_formal_fifo_chk #(
    parameter DATA_W  = 32,
    parameter DEPTH   = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_valid,
    input wire               in_ready,
    input wire [ DATA_W-1:0] in_data,
    input wire               out_valid,
    input wire               out_ready,
    input wire [ DATA_W-1:0] out_data,
    input wire [LEVEL_W-1:0] level
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

    wire push = in_valid && in_ready;
    wire pop = out_valid && out_ready;

    // Reference queue with its own counters
    reg [DATA_W-1:0] model[0:DEPTH-1];
    integer model_wr;
    integer model_rd;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            model_wr <= 0;
            model_rd <= 0;
        end else begin
            if (push) begin
                model[model_wr%DEPTH] <= in_data;
                model_wr <= model_wr + 1;
            end
            if (pop) begin
                model_rd <= model_rd + 1;
            end
        end
    end

    // Previous clock
    reg               running;
    reg [LEVEL_W-1:0] level_q;
    reg               push_q;
    reg               pop_q;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
            level_q <= {LEVEL_W{1'b0}};
            push_q  <= 1'b0;
            pop_q   <= 1'b0;
        end else begin
            running <= 1'b1;
            level_q <= level;
            push_q  <= push;
            pop_q   <= pop;
        end
    end

    // Clocks with out_ready high and nothing offered
    integer quiet;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            quiet <= 0;
        end else if (in_valid || !out_ready) begin
            quiet <= 0;
        end else if (quiet <= DEPTH) begin
            quiet <= quiet + 1;
        end
    end

    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n) level <= FULL)
    else $error("FIFO level %0d above its depth %0d", level, DEPTH);

    a_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_ready == (level != FULL)) && (out_valid == (level != {LEVEL_W{1'b0}})))
    else $error("FIFO ready or valid does not follow the level");

    a_level_step :
    assert property (@(posedge clk) disable iff (!rst_n) running |-> (level == level_q + push_q - pop_q))
    else $error("FIFO level does not count pushes and pops");

    a_full_refuses :
    assert property (@(posedge clk) disable iff (!rst_n) (level == FULL) |-> !push)
    else $error("FIFO accepted a push while full");

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) pop |-> (out_data == model[model_rd%DEPTH]))
    else $error("FIFO output is not the oldest entry pushed");

    a_drain :
    assert property (@(posedge clk) disable iff (!rst_n) (quiet >= DEPTH) |-> (level == {LEVEL_W{1'b0}}))
    else $error("FIFO not empty after %0d clocks with out_ready high and no input", DEPTH);

    /* verilator lint_on SYNCASYNCNET */

endmodule

// READ BURST SPLITTER
module stn_formal_ar_chk #(
    parameter MAX_READS  = 8,
    parameter ADDR_WIDTH = 32
) (
    clk,
    rst_n,
    cmd_valid,
    cmd_ready,
    cmd_addr,
    cmd_beats,
    read_done,
    ar_load,
    beat_addr,
    burst_len,
    reads_open,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot
);

    `include "stn_consts.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam BA_W = ADDR_WIDTH - 4;
    localparam OPEN_W = $clog2(MAX_READS + 1);

    input wire clk;
    input wire rst_n;
    input wire cmd_valid;
    input wire cmd_ready;
    input wire [BA_W-1:0] cmd_addr;
    input wire [STRIDE_W-1:0] cmd_beats;
    input wire read_done;
    input wire ar_load;
    input wire [BA_W-1:0] beat_addr;
    input wire [4:0] burst_len;
    input wire [OPEN_W-1:0] reads_open;
    input wire m_axi_arvalid;
    input wire m_axi_arready;
    input wire [ADDR_WIDTH-1:0] m_axi_araddr;
    input wire [7:0] m_axi_arlen;
    input wire [2:0] m_axi_arsize;
    input wire [1:0] m_axi_arburst;
    input wire [3:0] m_axi_arcache;
    input wire [2:0] m_axi_arprot;

    // ROW OF EACH BURST
    reg [BA_W:0] row_start;
    reg [BA_W:0] row_end;
    reg [BA_W:0] row_next;
    reg [BA_W:0] ar_row_start;
    reg [BA_W:0] ar_row_end;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_start    <= {(BA_W + 1) {1'b0}};
            row_end      <= {(BA_W + 1) {1'b0}};
            row_next     <= {(BA_W + 1) {1'b0}};
            ar_row_start <= {(BA_W + 1) {1'b0}};
            ar_row_end   <= {(BA_W + 1) {1'b0}};
        end else begin
            if (ar_load) begin
                ar_row_start <= row_start;
                ar_row_end   <= row_end;
            end
            if (cmd_valid && cmd_ready) begin
                row_start <= {1'b0, cmd_addr};
                row_end   <= {1'b0, cmd_addr} + {{(BA_W + 1 - STRIDE_W) {1'b0}}, cmd_beats};
                row_next  <= {1'b0, cmd_addr};
            end else if (ar_load) begin
                row_next <= row_next + {{(BA_W - 4) {1'b0}}, burst_len};
            end
        end
    end

    // BURSTS ON THE BUS
    reg [OPEN_W+1:0] in_flight;  // two spare bits, so an excess shows
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= {(OPEN_W + 2) {1'b0}};
        end else begin
            in_flight <= in_flight + {{(OPEN_W + 1) {1'b0}}, m_axi_arvalid && m_axi_arready} -
                         {{(OPEN_W + 1) {1'b0}}, read_done};
        end
    end

    // Previous clock
    reg                  ar_stall_q;
    reg [ADDR_WIDTH-1:0] araddr_q;
    reg [           7:0] arlen_q;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ar_stall_q <= 1'b0;
            araddr_q   <= {ADDR_WIDTH{1'b0}};
            arlen_q    <= 8'd0;
        end else begin
            ar_stall_q <= m_axi_arvalid && !m_axi_arready;
            araddr_q   <= m_axi_araddr;
            arlen_q    <= m_axi_arlen;
        end
    end

    wire [BA_W:0] ar_first = {1'b0, m_axi_araddr[ADDR_WIDTH-1:4]};
    wire [BA_W:0] ar_stop = ar_first + {{(BA_W - 8) {1'b0}}, m_axi_arlen} + {{BA_W{1'b0}}, 1'b1};

    a_reads_max :
    assert property (@(posedge clk) disable iff (!rst_n) (int'(in_flight) <= MAX_READS) && (int'(reads_open) <= MAX_READS))
    else $error("%0d read bursts outstanding, MAX_READS is %0d", in_flight, MAX_READS);

    a_reads_count :
    assert property (@(posedge clk) disable iff (!rst_n) {2'b00, reads_open} == in_flight + {{(OPEN_W + 1) {1'b0}}, m_axi_arvalid})
    else $error("read credit count %0d disagrees with the bursts on the bus", reads_open);

    a_load_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> ({1'b0, beat_addr} == row_next))
    else $error("read burst does not start where the previous burst of its row ended");

    a_arlen :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (m_axi_arlen <= 8'd15))
    else $error("arlen %0d above 15", m_axi_arlen);

    a_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:4]} + m_axi_arlen <= 9'd255))
    else $error("read burst at 0x%0h crosses a 4 KB boundary", m_axi_araddr);

    a_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> (ar_first >= ar_row_start) && (ar_stop <= ar_row_end))
    else $error("read burst at 0x%0h leaves its row", m_axi_araddr);

    a_ar_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> (m_axi_araddr[3:0] == 4'h0) && (m_axi_arsize == AXI_SIZE) &&
            (m_axi_arburst == AXI_BURST_INCR) && (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000))
    else $error("AR attributes differ from the interface specification");

    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        ar_stall_q |-> m_axi_arvalid && (m_axi_araddr == araddr_q) && (m_axi_arlen == arlen_q))
    else $error("AR changed before arready");

    /* verilator lint_on SYNCASYNCNET */

endmodule

// WRITE MASTER
module stn_formal_wr_chk #(
    parameter ADDR_WIDTH = 32
) (
    clk,
    rst_n,
    tnr_wr_valid,
    in_room,
    word_valid,
    word_ready,
    aw_load,
    wlen_room,
    bq_room,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready
);

    `include "stn_consts.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    input wire clk;
    input wire rst_n;
    input wire tnr_wr_valid;
    input wire in_room;
    input wire word_valid;
    input wire word_ready;
    input wire aw_load;
    input wire wlen_room;
    input wire bq_room;
    input wire m_axi_awvalid;
    input wire m_axi_awready;
    input wire [ADDR_WIDTH-1:0] m_axi_awaddr;
    input wire [7:0] m_axi_awlen;
    input wire [2:0] m_axi_awsize;
    input wire [1:0] m_axi_awburst;
    input wire [3:0] m_axi_awcache;
    input wire [2:0] m_axi_awprot;
    input wire m_axi_wvalid;
    input wire m_axi_wready;
    input wire [AXI_DW-1:0] m_axi_wdata;
    input wire [AXI_BYTES-1:0] m_axi_wstrb;
    input wire m_axi_wlast;
    input wire m_axi_bvalid;
    input wire m_axi_bready;

    wire aw_take = m_axi_awvalid && m_axi_awready;
    wire w_take = m_axi_wvalid && m_axi_wready;
    wire b_take = m_axi_bvalid && m_axi_bready;
    wire [31:0] aw_words = {28'd0, m_axi_awlen[3:0]} + 32'd1;

    // WORDS AND BURSTS
    // AW lengths wait in a reference queue until their W burst has gone.
    reg [3:0] aw_lens[0:WR_OUTSTANDING-1];
    integer pushed;  // words into the W data FIFO
    integer claimed;  // words of bursts accepted on AW
    integer aw_count;
    integer w_count;  // W bursts complete
    integer b_count;
    reg [4:0] beat;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pushed   <= 0;
            claimed  <= 0;
            aw_count <= 0;
            w_count  <= 0;
            b_count  <= 0;
            beat     <= 5'd0;
        end else begin
            pushed <= pushed + (word_valid && word_ready);
            if (aw_take) begin
                aw_lens[aw_count%WR_OUTSTANDING] <= m_axi_awlen[3:0];
                claimed <= claimed + aw_words;
                aw_count <= aw_count + 1;
            end
            if (w_take) begin
                beat <= m_axi_wlast ? 5'd0 : beat + 5'd1;
                w_count <= w_count + m_axi_wlast;
            end
            b_count <= b_count + b_take;
        end
    end

    wire [           3:0] w_len = aw_lens[w_count%WR_OUTSTANDING];

    // Previous clock
    reg                   aw_stall_q;
    reg                   w_stall_q;
    reg  [ADDR_WIDTH-1:0] awaddr_q;
    reg  [           7:0] awlen_q;
    reg  [    AXI_DW-1:0] wdata_q;
    reg                   wlast_q;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_stall_q <= 1'b0;
            w_stall_q  <= 1'b0;
            awaddr_q   <= {ADDR_WIDTH{1'b0}};
            awlen_q    <= 8'd0;
            wdata_q    <= {AXI_DW{1'b0}};
            wlast_q    <= 1'b0;
        end else begin
            aw_stall_q <= m_axi_awvalid && !m_axi_awready;
            w_stall_q  <= m_axi_wvalid && !m_axi_wready;
            awaddr_q   <= m_axi_awaddr;
            awlen_q    <= m_axi_awlen;
            wdata_q    <= m_axi_wdata;
            wlast_q    <= m_axi_wlast;
        end
    end

    a_aw_buffered :
    assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> (claimed + aw_words <= pushed))
    else $error("AW for a burst whose words are not all buffered");

    a_w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (w_count < aw_count))
    else $error("W beat before the address of its burst");

    a_wlast :
    assert property (@(posedge clk) disable iff (!rst_n) w_take |-> (m_axi_wlast == (beat == {1'b0, w_len})))
    else $error("wlast on beat %0d of a burst with awlen %0d", beat, w_len);

    a_awaiting_b :
    assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= WR_OUTSTANDING)
    else $error("%0d write bursts await a response", aw_count - b_count);

    a_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!tnr_wr_valid || in_room) && (!aw_load || wlen_room) && (!b_take || bq_room))
    else $error("a writer queue dropped an entry while full");

    a_aw_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> (m_axi_awlen <= 8'd15) && (m_axi_awaddr[3:0] == 4'h0) &&
            ({1'b0, m_axi_awaddr[11:4]} + m_axi_awlen <= 9'd255) && (m_axi_awsize == AXI_SIZE) &&
            (m_axi_awburst == AXI_BURST_INCR) && (m_axi_awcache == 4'b0011) && (m_axi_awprot == 3'b000))
    else $error("AW at 0x%0h with awlen %0d breaks a burst rule", m_axi_awaddr, m_axi_awlen);

    a_wstrb :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (&m_axi_wstrb))
    else $error("write strobes not all set");

    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_stall_q |-> m_axi_awvalid && (m_axi_awaddr == awaddr_q) && (m_axi_awlen == awlen_q))
    else $error("AW changed before awready");

    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        w_stall_q |-> m_axi_wvalid && (m_axi_wdata == wdata_q) && (m_axi_wlast == wlast_q))
    else $error("W changed before wready");

    /* verilator lint_on SYNCASYNCNET */

endmodule
