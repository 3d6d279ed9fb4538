// Reference fetch burst splitter and read address channel.
module stn_refrd_ar #(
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

    localparam BA_W = ADDR_WIDTH - 4;
    localparam OPEN_W = $clog2(MAX_READS + 1);
    localparam LEN_W = 5;  // 1 to 16 beats
    localparam PAGE_SH = 8;  // beats in a 4 KB page, log2
    localparam AR_CACHE = 4'b0011;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire cmd_valid;
    output wire cmd_ready;
    input wire [BA_W-1:0] cmd_addr;
    input wire [STRIDE_W-1:0] cmd_beats;
    input wire read_done;
    output wire m_axi_arvalid;
    input wire m_axi_arready;
    output wire [ADDR_WIDTH-1:0] m_axi_araddr;
    output wire [7:0] m_axi_arlen;
    output wire [2:0] m_axi_arsize;
    output wire [1:0] m_axi_arburst;
    output wire [3:0] m_axi_arcache;
    output wire [2:0] m_axi_arprot;

    // ROW IN PROGRESS
    reg                 active;
    reg  [    BA_W-1:0] beat_addr;
    reg  [STRIDE_W-1:0] beats_left;

    // ADDRESS REGISTER
    reg                 ar_valid_q;
    reg  [    BA_W-1:0] ar_addr_q;
    reg  [         3:0] ar_len_q;
    reg  [  OPEN_W-1:0] reads_open;

    // A burst is at most 16 beats and never passes the row end or a 4 KB page.
    wire                page_tail = (beat_addr[4+:PAGE_SH-4] == {(PAGE_SH - 4) {1'b1}});
    wire [   LEN_W-1:0] page_room = page_tail ? (5'd16 - {1'b0, beat_addr[3:0]}) : 5'd16;
    wire                row_short = (beats_left < {{(STRIDE_W - LEN_W) {1'b0}}, page_room});
    wire [   LEN_W-1:0] burst_len = row_short ? beats_left[LEN_W-1:0] : page_room;
    wire [         3:0] burst_len_m1 = burst_len[3:0] - 1'b1;  // 16 wraps to 15
    wire                burst_last = row_short || (beats_left == {{(STRIDE_W - LEN_W) {1'b0}}, page_room});

    wire                reads_full = (reads_open >= MAX_READS[OPEN_W-1:0]);
    wire                ar_load = active && (!ar_valid_q || m_axi_arready) && !reads_full;

    assign cmd_ready = !active || (ar_load && burst_last);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active     <= 1'b0;
            beat_addr  <= {BA_W{1'b0}};
            beats_left <= {STRIDE_W{1'b0}};
        end else begin
            if (cmd_valid && cmd_ready) begin
                active     <= 1'b1;
                beat_addr  <= cmd_addr;
                beats_left <= cmd_beats;
            end else if (ar_load) begin
                active     <= !burst_last;
                beat_addr  <= beat_addr + {{(BA_W - LEN_W) {1'b0}}, burst_len};
                beats_left <= beats_left - {{(STRIDE_W - LEN_W) {1'b0}}, burst_len};
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ar_valid_q <= 1'b0;
            ar_addr_q  <= {BA_W{1'b0}};
            ar_len_q   <= 4'd0;
            reads_open <= {OPEN_W{1'b0}};
        end else begin
            if (ar_load) begin
                ar_valid_q <= 1'b1;
                ar_addr_q  <= beat_addr;
                ar_len_q   <= burst_len_m1;
            end else if (m_axi_arready) begin
                ar_valid_q <= 1'b0;
            end

            // Bursts count from the load of the address register to their last beat.
            if (ar_load && !read_done) begin
                reads_open <= reads_open + 1'b1;
            end else if (!ar_load && read_done) begin
                reads_open <= reads_open - 1'b1;
            end
        end
    end

    // AR CHANNEL
    assign m_axi_arvalid = ar_valid_q;
    assign m_axi_araddr  = {ar_addr_q, 4'h0};
    assign m_axi_arlen   = {4'h0, ar_len_q};
    assign m_axi_arsize  = AXI_SIZE;
    assign m_axi_arburst = AXI_BURST_INCR;
    assign m_axi_arcache = AR_CACHE;
    assign m_axi_arprot  = 3'b000;

endmodule
