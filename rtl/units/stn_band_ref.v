// Reference row ring of the band: fill, row RAMs, reference pairs and row poison.
module stn_band_ref #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_flush,
    rd_fill_valid,
    band_fill_ready,
    rd_fill_data,
    rd_fill_eol,
    rd_fill_poison,
    band_ref_released,
    band_rp_valid,
    band_rp_data,
    band_rp_eol,
    band_rp_poison,
    band_ref_busy,
    me_rp_done,
    ref_rows_started,
    ref_rows_done,
    ref_rp_started,
    ref_row_open,
    ref_row_slot,
    ref_mc_req,
    ref_mc_addr,
    ref_rdata,
    ref_wr_req,
    ref_pair_req
);

    `include "stn_defs.vh"

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire regs_flush;
    input wire rd_fill_valid;
    output wire band_fill_ready;
    input wire [ENTRY_W-1:0] rd_fill_data;
    input wire rd_fill_eol;
    input wire rd_fill_poison;
    input wire [CNT_W-1:0] band_ref_released;
    output wire band_rp_valid;
    output wire [2*ENTRY_W-1:0] band_rp_data;
    output wire band_rp_eol;
    output wire band_rp_poison;
    output wire band_ref_busy;  // an entry in the write or pair stage
    input wire [CNT_W-1:0] me_rp_done;
    output reg [CNT_W-1:0] ref_rows_started;
    output reg [CNT_W-1:0] ref_rows_done;
    output reg [CNT_W-1:0] ref_rp_started;
    output reg ref_row_open;
    output reg [REF_RW-1:0] ref_row_slot;
    input wire [REF_ROWS-1:0] ref_mc_req;
    input wire [RING_AW-1:0] ref_mc_addr;
    output wire [REF_ROWS*ENTRY_W-1:0] ref_rdata;
    output wire [REF_ROWS-1:0] ref_wr_req;
    output wire [REF_ROWS-1:0] ref_pair_req;

    localparam integer LAST_SLOT_I = REF_ROWS - 1;
    localparam [REF_RW-1:0] LAST_SLOT = LAST_SLOT_I[REF_RW-1:0];
    localparam [CNT_W-1:0] RING_ROWS = REF_ROWS[CNT_W-1:0];
    localparam [CNT_W-1:0] PROXY_ROWS = RPROXY_ROWS[CNT_W-1:0];

    // ROW STATE
    reg                 row_odd;
    reg  [  REF_RW-1:0] next_slot;
    reg  [ RING_AW-1:0] entry_idx;
    reg  [REF_ROWS-1:0] row_poison;

    // ROW START GATE
    // As on the current side, the gate is a flop computed from the counts after this
    // clock's row start, so band_fill_ready leaves the unit straight from flops.
    reg                 start_ok;
    wire                next_odd = ref_rows_started[0];

    assign band_fill_ready = ref_row_open || start_ok;

    wire accept = rd_fill_valid && band_fill_ready;
    wire row_start = accept && !ref_row_open;

    wire [CNT_W-1:0] started_next = ref_rows_started + {{(CNT_W - 1) {1'b0}}, row_start};
    wire [CNT_W-1:0] rp_next = ref_rp_started + {{(CNT_W - 1) {1'b0}}, row_start && next_odd};
    wire [CNT_W-1:0] ring_used = started_next - band_ref_released;
    wire [CNT_W-1:0] rp_used = rp_next - me_rp_done;
    wire start_ok_next = (ring_used < RING_ROWS) && (!started_next[0] || (rp_used < PROXY_ROWS));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            start_ok <= 1'b1;
        end else begin
            start_ok <= start_ok_next && !regs_flush;
        end
    end

    wire [REF_RW-1:0] slot_now = ref_row_open ? ref_row_slot : next_slot;
    wire              odd_now = ref_row_open ? row_odd : next_odd;

    // Flush clears every count at once, because nothing is in flight on this side.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ref_row_open     <= 1'b0;
            row_odd          <= 1'b0;
            ref_row_slot     <= {REF_RW{1'b0}};
            next_slot        <= {REF_RW{1'b0}};
            entry_idx        <= {RING_AW{1'b0}};
            ref_rows_started <= {CNT_W{1'b0}};
            ref_rp_started   <= {CNT_W{1'b0}};
        end else if (regs_flush) begin
            ref_row_open     <= 1'b0;
            row_odd          <= 1'b0;
            ref_row_slot     <= {REF_RW{1'b0}};
            next_slot        <= {REF_RW{1'b0}};
            entry_idx        <= {RING_AW{1'b0}};
            ref_rows_started <= {CNT_W{1'b0}};
            ref_rp_started   <= {CNT_W{1'b0}};
        end else begin
            if (row_start) begin
                ref_row_slot     <= next_slot;
                row_odd          <= next_odd;
                next_slot        <= (next_slot == LAST_SLOT) ? {REF_RW{1'b0}} : next_slot + 1'b1;
                ref_rows_started <= ref_rows_started + 1'b1;
                if (next_odd) begin
                    ref_rp_started <= ref_rp_started + 1'b1;
                end
            end
            if (accept) begin
                ref_row_open <= !rd_fill_eol;
                entry_idx <= rd_fill_eol ? {RING_AW{1'b0}} : entry_idx + 1'b1;
            end
        end
    end

    // WRITE STAGE
    reg               wr_valid_s1;
    reg               wr_odd_s1;
    reg               wr_eol_s1;
    reg               wr_poison_s1;
    reg [ REF_RW-1:0] wr_slot_s1;
    reg [RING_AW-1:0] wr_addr_s1;
    reg [ENTRY_W-1:0] wr_data_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_valid_s1  <= 1'b0;
            wr_odd_s1    <= 1'b0;
            wr_eol_s1    <= 1'b0;
            wr_poison_s1 <= 1'b0;
            wr_slot_s1   <= {REF_RW{1'b0}};
            wr_addr_s1   <= {RING_AW{1'b0}};
        end else begin
            wr_valid_s1 <= accept && !regs_flush;
            if (accept) begin
                wr_odd_s1    <= odd_now;
                wr_eol_s1    <= rd_fill_eol;
                wr_poison_s1 <= rd_fill_poison;
                wr_slot_s1   <= slot_now;
                wr_addr_s1   <= entry_idx;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            wr_data_s1 <= rd_fill_data;
        end
    end

    // ROW COMPLETION AND POISON
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ref_rows_done <= {CNT_W{1'b0}};
            row_poison    <= {REF_ROWS{1'b0}};
        end else if (regs_flush) begin
            ref_rows_done <= {CNT_W{1'b0}};
        end else if (wr_valid_s1 && wr_eol_s1) begin
            ref_rows_done          <= ref_rows_done + 1'b1;
            row_poison[wr_slot_s1] <= wr_poison_s1;
        end
    end

    // ROW RAMS AND PAIRS
    // Either row bad, known with the last entry
    wire pair_poison = wr_eol_s1 && (wr_poison_s1 || |(row_poison & ref_pair_req));

    stn_band_rows #(
        .ROWS  (REF_ROWS),
        .DATA_W(ENTRY_W),
        .DEPTH (RING_DEPTH),
        .TAG_W (2)
    ) u_rows (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (wr_valid_s1),
        .wr_odd    (wr_odd_s1),
        .wr_slot   (wr_slot_s1),
        .wr_addr   (wr_addr_s1),
        .wr_data   (wr_data_s1),
        .wr_tag    ({wr_eol_s1, pair_poison}),
        .walk_req  (ref_mc_req),
        .walk_addr (ref_mc_addr),
        .rdata     (ref_rdata),
        .wr_req    (ref_wr_req),
        .pair_req  (ref_pair_req),
        .pair_valid(band_rp_valid),
        .pair_data (band_rp_data),
        .pair_tag  ({band_rp_eol, band_rp_poison})
    );

    assign band_ref_busy = wr_valid_s1 || band_rp_valid;

endmodule
