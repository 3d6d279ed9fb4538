// Current row ring of the band: entry assembly, row RAMs, proxy pairs and row flags.
module stn_band_cur #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    ing_valid,
    band_ready,
    ing_data,
    ing_ctx,
    ing_sof,
    ing_eol,
    ing_flag,
    band_cp_valid,
    band_cp_data,
    band_cp_eol,
    band_cp_sof,
    band_cp_ctx,
    me_cp_done,
    cur_released,
    cur_release_ahead,
    cur_release_now,
    fq_room,
    fq_push,
    fq_push_ctx,
    fq_push_base,
    cur_rows_started,
    cur_rows_done,
    cur_cp_started,
    cur_row_open,
    cur_row_slot,
    cur_flags,
    cur_win_req,
    cur_win_addr,
    cur_rdata,
    cur_wr_req,
    cur_pair_req
);

    `include "stn_defs.vh"

    localparam [1:0] LAST_BEAT = 2'd3;  // four beats per entry
    localparam [CNT_W-1:0] RING_ROWS = CUR_ROWS[CNT_W-1:0];
    localparam [CNT_W-1:0] PROXY_ROWS = CPROXY_ROWS[CNT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire ing_valid;
    output wire band_ready;
    input wire [BEAT_W-1:0] ing_data;
    input wire ing_ctx;
    input wire ing_sof;
    input wire ing_eol;
    input wire ing_flag;
    output wire band_cp_valid;
    output wire [2*ENTRY_W-1:0] band_cp_data;
    output wire band_cp_eol;
    output wire band_cp_sof;
    output wire band_cp_ctx;
    input wire [CNT_W-1:0] me_cp_done;
    input wire [CNT_W-1:0] cur_released;
    input wire [CNT_W-1:0] cur_release_ahead;
    input wire cur_release_now;
    input wire fq_room;
    output wire fq_push;
    output wire fq_push_ctx;
    output wire [CNT_W-1:0] fq_push_base;
    output reg [CNT_W-1:0] cur_rows_started;
    output reg [CNT_W-1:0] cur_rows_done;
    output reg [CNT_W-1:0] cur_cp_started;
    output reg cur_row_open;
    output reg [CUR_RW-1:0] cur_row_slot;
    output reg [CUR_ROWS-1:0] cur_flags;
    input wire [CUR_ROWS-1:0] cur_win_req;
    input wire [RING_AW-1:0] cur_win_addr;
    output wire [CUR_ROWS*ENTRY_W-1:0] cur_rdata;
    output wire [CUR_ROWS-1:0] cur_wr_req;
    output wire [CUR_ROWS-1:0] cur_pair_req;

    // ROW STATE
    reg row_odd;
    reg row_ctx;
    reg [1:0] beat_idx;
    reg [RING_AW-1:0] entry_idx;
    reg [ENTRY_W-1:0] entry_acc;
    reg sof_pending;  // first pair of the frame not sent yet

    // ROW START GATE
    // Neither the ring nor the proxy credit is ever overdrawn, so each is used up exactly
    // when the consumer's count equals the started count minus the size. The limits are
    // flops, and band_ready waits only on equality compares. A row released in this clock
    // frees its slot at once, which keeps narrow rows at one beat per clock.
    reg fq_ok;
    reg [CNT_W-1:0] ring_limit;
    reg [CNT_W-1:0] cp_limit;
    wire next_odd = cur_rows_started[0];
    wire ring_free_now = (cur_released != ring_limit);
    wire ring_free_ahead = (cur_release_ahead != ring_limit);
    wire ring_free = cur_release_now ? ring_free_ahead : ring_free_now;
    wire cp_free = (me_cp_done != cp_limit);

    assign band_ready = cur_row_open || (fq_ok && ring_free && (!next_odd || cp_free));

    wire             accept = ing_valid && band_ready;
    wire             row_start = accept && !cur_row_open;
    wire             entry_end = accept && ((beat_idx == LAST_BEAT) || ing_eol);

    wire [CNT_W-1:0] started_next = cur_rows_started + {{(CNT_W - 1) {1'b0}}, row_start};
    wire [CNT_W-1:0] cp_next = cur_cp_started + {{(CNT_W - 1) {1'b0}}, row_start && next_odd};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fq_ok      <= 1'b1;
            ring_limit <= {CNT_W{1'b0}} - RING_ROWS;
            cp_limit   <= {CNT_W{1'b0}} - PROXY_ROWS;
        end else begin
            fq_ok      <= fq_room;
            ring_limit <= started_next - RING_ROWS;
            cp_limit   <= cp_next - PROXY_ROWS;
        end
    end

    wire [CUR_RW-1:0] slot_now = cur_row_open ? cur_row_slot : cur_rows_started[CUR_RW-1:0];
    wire              odd_now = cur_row_open ? row_odd : next_odd;
    wire              ctx_now = cur_row_open ? row_ctx : ing_ctx;

    assign fq_push      = accept && ing_sof;
    assign fq_push_ctx  = ing_ctx;
    assign fq_push_base = cur_rows_started;

    // ENTRY ASSEMBLY
    reg [ENTRY_W-1:0] acc_next;

    always @* begin
        acc_next = (beat_idx == 2'd0) ? {ENTRY_W{1'b0}} : entry_acc;
        acc_next[beat_idx*BEAT_W+:BEAT_W] = ing_data;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_row_open     <= 1'b0;
            cur_row_slot     <= {CUR_RW{1'b0}};
            row_odd          <= 1'b0;
            row_ctx          <= 1'b0;
            beat_idx         <= 2'd0;
            entry_idx        <= {RING_AW{1'b0}};
            cur_rows_started <= {CNT_W{1'b0}};
            cur_cp_started   <= {CNT_W{1'b0}};
            sof_pending      <= 1'b0;
        end else begin
            if (row_start) begin
                cur_row_slot     <= cur_rows_started[CUR_RW-1:0];
                row_odd          <= next_odd;
                row_ctx          <= ing_ctx;
                cur_rows_started <= cur_rows_started + 1'b1;
                if (next_odd) begin
                    cur_cp_started <= cur_cp_started + 1'b1;
                end
            end
            if (accept) begin
                cur_row_open <= !ing_eol;
                beat_idx     <= entry_end ? 2'd0 : beat_idx + 2'd1;
                if (entry_end) begin
                    entry_idx <= ing_eol ? {RING_AW{1'b0}} : entry_idx + 1'b1;
                end
            end
            if (fq_push) begin
                sof_pending <= 1'b1;
            end else if (entry_end && odd_now) begin
                sof_pending <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            entry_acc <= acc_next;
        end
    end

    // WRITE STAGE
    reg               wr_valid_s1;
    reg               wr_odd_s1;
    reg               wr_eol_s1;
    reg               wr_flag_s1;
    reg               wr_sof_s1;
    reg               wr_ctx_s1;
    reg [ CUR_RW-1:0] wr_slot_s1;
    reg [RING_AW-1:0] wr_addr_s1;
    reg [ENTRY_W-1:0] wr_data_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_valid_s1 <= 1'b0;
            wr_odd_s1   <= 1'b0;
            wr_eol_s1   <= 1'b0;
            wr_flag_s1  <= 1'b0;
            wr_sof_s1   <= 1'b0;
            wr_ctx_s1   <= 1'b0;
            wr_slot_s1  <= {CUR_RW{1'b0}};
            wr_addr_s1  <= {RING_AW{1'b0}};
        end else begin
            wr_valid_s1 <= entry_end;
            if (entry_end) begin
                wr_odd_s1  <= odd_now;
                wr_eol_s1  <= ing_eol;
                wr_flag_s1 <= ing_flag;
                wr_sof_s1  <= odd_now && sof_pending;
                wr_ctx_s1  <= ctx_now;
                wr_slot_s1 <= slot_now;
                wr_addr_s1 <= entry_idx;
            end
        end
    end

    always @(posedge clk) begin
        if (entry_end) begin
            wr_data_s1 <= acc_next;
        end
    end

    // ROW COMPLETION AND FLAGS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_rows_done <= {CNT_W{1'b0}};
            cur_flags     <= {CUR_ROWS{1'b0}};
        end else if (wr_valid_s1 && wr_eol_s1) begin
            cur_rows_done         <= cur_rows_done + 1'b1;
            cur_flags[wr_slot_s1] <= wr_flag_s1;
        end
    end

    // ROW RAMS AND PAIRS
    stn_band_rows #(
        .ROWS  (CUR_ROWS),
        .DATA_W(ENTRY_W),
        .DEPTH (RING_DEPTH),
        .TAG_W (3)
    ) u_rows (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid  (wr_valid_s1),
        .wr_odd    (wr_odd_s1),
        .wr_slot   (wr_slot_s1),
        .wr_addr   (wr_addr_s1),
        .wr_data   (wr_data_s1),
        .wr_tag    ({wr_eol_s1, wr_sof_s1, wr_ctx_s1}),
        .walk_req  (cur_win_req),
        .walk_addr (cur_win_addr),
        .rdata     (cur_rdata),
        .wr_req    (cur_wr_req),
        .pair_req  (cur_pair_req),
        .pair_valid(band_cp_valid),
        .pair_data (band_cp_data),
        .pair_tag  ({band_cp_eol, band_cp_sof, band_cp_ctx})
    );

endmodule
