// Reference fetch unpack: 128-bit read beats into ring entries of 4P pixels.
module stn_refrd_unpack #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    info_valid,
    info_ready,
    info_bad,
    info_beats,
    info_ne_last,
    info_lastg,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rdata,
    m_axi_rresp,
    rd_fill_valid,
    band_fill_ready,
    rd_fill_data,
    rd_fill_eol,
    rd_fill_poison,
    rd_err
);

    `include "stn_defs.vh"

    localparam NE_W = (RING_AW > 0) ? RING_AW : 1;
    localparam LASTG_W = (PPC > 1) ? $clog2(PPC) : 1;
    localparam GROUP_W = 4 * PIX_W;  // four pixels, the width granule
    localparam GROUPS = ENTRY_W / GROUP_W;

    // The fill level counts in units of the largest power of two that divides both the
    // beat and the entry width, so the insert shifter has only a few positions.
    localparam UNIT_SH = (PPC % 4 == 0) ? 6 : (PPC % 2 == 0) ? 5 : 4;
    localparam UNIT = 1 << UNIT_SH;
    localparam ACC_W = ENTRY_W + AXI_DW;
    localparam ENTRY_U = ENTRY_W / UNIT;
    localparam BEAT_U = AXI_DW / UNIT;
    localparam FU_W = $clog2(ACC_W / UNIT + 1);
    localparam INSERT_W = FU_W + UNIT_SH;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire info_valid;
    output wire info_ready;
    input wire info_bad;
    input wire [STRIDE_W-1:0] info_beats;
    input wire [NE_W-1:0] info_ne_last;
    input wire [LASTG_W-1:0] info_lastg;
    input wire m_axi_rvalid;
    output wire m_axi_rready;
    input wire [AXI_DW-1:0] m_axi_rdata;
    input wire [1:0] m_axi_rresp;
    output wire rd_fill_valid;
    input wire band_fill_ready;
    output wire [ENTRY_W-1:0] rd_fill_data;
    output wire rd_fill_eol;
    output wire rd_fill_poison;
    output wire rd_err;

    // STATE
    reg  [   ACC_W-1:0] acc;
    reg  [    FU_W-1:0] fill;  // valid bits of acc, in units
    reg  [STRIDE_W-1:0] beats_in;
    reg  [    NE_W-1:0] entries_out;
    reg                 row_err;
    reg                 run_q;
    reg                 fill_valid_q;
    reg  [ ENTRY_W-1:0] fill_data_q;
    reg                 fill_eol_q;
    reg                 fill_poison_q;
    reg                 err_q;

    // ENTRY OUT
    wire                out_free = !fill_valid_q || band_fill_ready;
    wire                beats_done = (beats_in == info_beats);
    wire                have_entry = (fill >= ENTRY_U[FU_W-1:0]);
    wire                emit = info_valid && out_free && (have_entry || beats_done);
    wire                last_entry = emit && (entries_out == info_ne_last);

    wire [    FU_W-1:0] fill_left = last_entry ? {FU_W{1'b0}} : emit ? (fill - ENTRY_U[FU_W-1:0]) : fill;

    // BEAT IN
    // A beat of the next row is taken only in the clock that sends the last entry of
    // the current row, and it then lands at the bottom of the cleared accumulator.
    wire                room = (fill_left <= ENTRY_U[FU_W-1:0]);
    assign m_axi_rready = run_q && info_valid && (!beats_done || last_entry) && room;

    wire                accept = m_axi_rvalid && m_axi_rready;
    wire                beat_err = (m_axi_rresp != 2'b00);
    wire [  AXI_DW-1:0] beat_bits = beat_err ? {AXI_DW{1'b0}} : m_axi_rdata;
    wire [INSERT_W-1:0] insert_at = {fill_left, {UNIT_SH{1'b0}}};

    wire [   ACC_W-1:0] acc_kept = last_entry ? {ACC_W{1'b0}} : emit ? (acc >> ENTRY_W) : acc;
    wire [   ACC_W-1:0] acc_beat = {{ENTRY_W{1'b0}}, beat_bits} << insert_at;

    // LAST ENTRY MASK
    wire [ ENTRY_W-1:0] last_mask;

    genvar group;
    generate
        for (group = 0; group < GROUPS; group = group + 1) begin : g_mask
            if (group == 0) begin : g_first
                assign last_mask[0+:GROUP_W] = {GROUP_W{1'b1}};
            end else begin : g_rest
                assign last_mask[group*GROUP_W+:GROUP_W] = {GROUP_W{(info_lastg >= group)}};
            end
        end
    endgenerate

    wire [ENTRY_W-1:0] entry_bits = acc[ENTRY_W-1:0] & (last_entry ? last_mask : {ENTRY_W{1'b1}});

    // ACCUMULATOR
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            acc         <= {ACC_W{1'b0}};
            fill        <= {FU_W{1'b0}};
            beats_in    <= {STRIDE_W{1'b0}};
            entries_out <= {NE_W{1'b0}};
            row_err     <= 1'b0;
            run_q       <= 1'b0;
            err_q       <= 1'b0;
        end else begin
            run_q       <= 1'b1;
            acc         <= acc_kept | (accept ? acc_beat : {ACC_W{1'b0}});
            fill        <= fill_left + (accept ? BEAT_U[FU_W-1:0] : {FU_W{1'b0}});
            beats_in    <= (last_entry ? {STRIDE_W{1'b0}} : beats_in) + {{(STRIDE_W - 1) {1'b0}}, accept};
            entries_out <= last_entry ? {NE_W{1'b0}} : entries_out + {{(NE_W - 1) {1'b0}}, emit};
            row_err     <= (row_err && !last_entry) || (accept && beat_err);
            err_q       <= accept && beat_err;
        end
    end

    // OUTPUT REGISTER
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fill_valid_q  <= 1'b0;
            fill_data_q   <= {ENTRY_W{1'b0}};
            fill_eol_q    <= 1'b0;
            fill_poison_q <= 1'b0;
        end else begin
            if (emit) begin
                fill_valid_q  <= 1'b1;
                fill_data_q   <= entry_bits;
                fill_eol_q    <= last_entry;
                fill_poison_q <= last_entry && (info_bad || row_err);
            end else if (band_fill_ready) begin
                fill_valid_q <= 1'b0;
            end
        end
    end

    assign info_ready     = last_entry;
    assign rd_fill_valid  = fill_valid_q;
    assign rd_fill_data   = fill_data_q;
    assign rd_fill_eol    = fill_eol_q;
    assign rd_fill_poison = fill_poison_q;
    assign rd_err         = err_q;

endmodule
