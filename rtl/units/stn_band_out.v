// Window builder of the band: slides the fetched entries into beats and releases rows.
module stn_band_out #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_flush,
    tnr_credit,
    win_valid,
    win_pop,
    win_rows,
    win_first,
    win_last,
    win_sof,
    win_frame_end,
    win_cur_release,
    win_ref_release,
    win_block_end,
    win_ctx,
    win_ref_present,
    win_flag,
    win_last_beat,
    win_last_group,
    mc_valid,
    mc_pop,
    mc_pixels,
    mc_poison,
    band_win_valid,
    band_win_data,
    band_win_side,
    band_vec_done,
    band_ref_released,
    cur_released,
    cur_release_ahead,
    cur_release_now,
    frame_done
);

    `include "stn_defs.vh"

    localparam GROUP_W = 4 * PIX_W;
    localparam GROUPS = ENTRY_PIX / 4;
    localparam LINE_W = ENTRY_W + 2 * GROUP_W;  // tail, entry, head
    localparam ROW_W = WIN_COLS * PIX_W;
    localparam BLOCK_PIX = 8;
    localparam BLOCK_W = BLOCK_PIX * PIX_W;
    localparam BEATS_PER_BLOCK = BLOCK_PIX / PPC;
    localparam BLOCK_BEAT_W = $clog2(BEATS_PER_BLOCK);
    localparam [CNT_W-1:0] CUR_LAST_RELEASE = 5;  // rows H-5..H-1
    localparam integer REF_LAST_I = 2 * SEARCH_RANGE + 1;
    localparam [CNT_W-1:0] REF_LAST_RELEASE = REF_LAST_I[CNT_W-1:0];  // rows H-1-2R..H-1

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire regs_flush;
    input wire tnr_credit;
    input wire win_valid;
    output wire win_pop;
    input wire [WIN_ROWS*ENTRY_W-1:0] win_rows;
    input wire win_first;
    input wire win_last;
    input wire win_sof;
    input wire win_frame_end;
    input wire win_cur_release;
    input wire win_ref_release;
    input wire win_block_end;
    input wire win_ctx;
    input wire win_ref_present;
    input wire win_flag;
    input wire [1:0] win_last_beat;
    input wire [1:0] win_last_group;
    input wire mc_valid;
    output wire mc_pop;
    input wire [BLOCK_W-1:0] mc_pixels;
    input wire mc_poison;
    output wire band_win_valid;
    output reg [WIN_W-1:0] band_win_data;
    output reg [SIDE_W-1:0] band_win_side;
    output reg [CNT_W-1:0] band_vec_done;
    output reg [CNT_W-1:0] band_ref_released;
    output reg [CNT_W-1:0] cur_released;
    output wire [CNT_W-1:0] cur_release_ahead;
    output wire cur_release_now;
    output wire frame_done;

    // CURRENT ENTRY
    reg                     entry_valid;
    reg                     entry_first;
    reg                     entry_last;
    reg                     entry_sof;
    reg                     entry_frame_end;
    reg                     entry_cur_release;
    reg                     entry_ref_release;
    reg                     entry_block_end;
    reg                     entry_ctx;
    reg                     entry_ref_present;
    reg                     entry_flag;
    reg  [             1:0] entry_last_beat;
    reg  [             1:0] beat;

    // BEAT CONTROL
    reg                     out_valid;
    wire                    out_free = !out_valid || tnr_credit;
    wire                    beat_ready = entry_valid && (entry_last || win_valid) && mc_valid;
    wire                    prepare = beat_ready && out_free;
    wire                    beat_last = entry_last ? (beat == entry_last_beat) : (beat == 2'd3);
    wire                    row_last = beat_last && entry_last;

    wire [BLOCK_BEAT_W-1:0] block_beat = beat[BLOCK_BEAT_W-1:0];
    wire                    block_last = (&block_beat) || beat_last;

    wire                    load_next = prepare && beat_last && (!entry_last || win_valid);
    wire                    load_idle = !entry_valid && win_valid;

    assign win_pop = load_next || load_idle;
    assign mc_pop  = prepare && block_last;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            entry_valid       <= 1'b0;
            entry_first       <= 1'b0;
            entry_last        <= 1'b0;
            entry_sof         <= 1'b0;
            entry_frame_end   <= 1'b0;
            entry_cur_release <= 1'b0;
            entry_ref_release <= 1'b0;
            entry_block_end   <= 1'b0;
            entry_ctx         <= 1'b0;
            entry_ref_present <= 1'b0;
            entry_flag        <= 1'b0;
            entry_last_beat   <= 2'd0;
            beat              <= 2'd0;
        end else begin
            if (win_pop) begin
                entry_valid       <= 1'b1;
                entry_first       <= win_first;
                entry_last        <= win_last;
                entry_sof         <= win_sof;
                entry_frame_end   <= win_frame_end;
                entry_cur_release <= win_cur_release;
                entry_ref_release <= win_ref_release;
                entry_block_end   <= win_block_end;
                entry_ctx         <= win_ctx;
                entry_ref_present <= win_ref_present;
                entry_flag        <= win_flag;
                entry_last_beat   <= win_last_beat;
            end else if (prepare && beat_last) begin
                entry_valid <= 1'b0;
            end
            if (prepare) begin
                beat <= beat_last ? 2'd0 : beat + 2'd1;
            end
        end
    end

    // LINE REGISTERS AND WINDOW
    reg  [WIN_ROWS*GROUP_W-1:0] tail_q;
    reg  [WIN_ROWS*ENTRY_W-1:0] entry_q;
    reg  [WIN_ROWS*GROUP_W-1:0] head_q;  // mirrored head of a row's last entry
    wire [ WIN_ROWS*LINE_W-1:0] line_load;
    wire [           WIN_W-1:0] window;

    genvar tap;
    genvar group;
    genvar pix;
    generate
        for (tap = 0; tap < WIN_ROWS; tap = tap + 1) begin : g_tap
            wire [ENTRY_W-1:0] next_row = win_rows[tap*ENTRY_W+:ENTRY_W];
            wire [ENTRY_W-1:0] held_row = entry_q[tap*ENTRY_W+:ENTRY_W];

            // window: sliding view of tail, entry and head
            wire [GROUP_W-1:0] head = entry_last ? head_q[tap*GROUP_W+:GROUP_W] : next_row[0+:GROUP_W];
            wire [ LINE_W-1:0] line = {head, held_row, tail_q[tap*GROUP_W+:GROUP_W]};
            // The window keeps the low WIN_COLS pixels of the shifted line.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [ LINE_W-1:0] line_shift = line >> (beat * BEAT_W);
            /* verilator lint_on UNUSEDSIGNAL */

            assign window[tap*ROW_W+:ROW_W] = line_shift[0+:ROW_W];

            // load: the left edge mirrors columns 1..4 into the tail
            wire [GROUP_W-1:0] tail_mirror;
            for (pix = 0; pix < 4; pix = pix + 1) begin : g_mirror
                assign tail_mirror[pix*PIX_W+:PIX_W] = next_row[(4-pix)*PIX_W+:PIX_W];
            end

            wire [GROUP_W-1:0] tail_keep = held_row[ENTRY_W-GROUP_W+:GROUP_W];
            wire [LINE_W-1:0] line_plain = {{GROUP_W{1'b0}}, next_row, win_first ? tail_mirror : tail_keep};

            // load: columns W..W+3 of a row's last entry take W-2..W-5
            wire [LINE_W-1:0] line_patch[0:GROUPS];
            assign line_patch[0] = line_plain;
            for (group = 0; group < GROUPS; group = group + 1) begin : g_patch
                wire [GROUP_W-1:0] mirrored;
                for (pix = 0; pix < 4; pix = pix + 1) begin : g_pix
                    assign mirrored[pix*PIX_W+:PIX_W] = line_plain[(6+4*group-pix)*PIX_W+:PIX_W];
                end
                wire hit = win_last && (win_last_group == group);
                if (group == GROUPS - 1) begin : g_head
                    assign line_patch[group+1] = hit ? {mirrored, line_patch[group][0+:LINE_W-GROUP_W]} :
                                                       line_patch[group];
                end else begin : g_inner
                    assign line_patch[group+1] = hit ?
                        {line_patch[group][LINE_W-1:(12+4*group)*PIX_W], mirrored,
                         line_patch[group][0+:(8+4*group)*PIX_W]} :
                        line_patch[group];
                end
            end

            assign line_load[tap*LINE_W+:LINE_W] = line_patch[GROUPS];
        end
    endgenerate

    integer row;
    always @(posedge clk) begin
        if (win_pop) begin
            for (row = 0; row < WIN_ROWS; row = row + 1) begin
                tail_q[row*GROUP_W+:GROUP_W]  <= line_load[row*LINE_W+:GROUP_W];
                entry_q[row*ENTRY_W+:ENTRY_W] <= line_load[row*LINE_W+GROUP_W+:ENTRY_W];
                head_q[row*GROUP_W+:GROUP_W]  <= line_load[row*LINE_W+GROUP_W+ENTRY_W+:GROUP_W];
            end
        end
    end

    // OUTPUT BEAT
    reg out_row_end;
    reg out_frame_end;
    reg out_cur_release;
    reg out_ref_release;
    reg out_block_end;
    reg out_ref_present;

    wire [SIDE_W-1:0] side = {
        mc_poison,
        entry_flag,
        row_last && entry_frame_end,
        row_last,
        entry_sof && entry_first && (beat == 2'd0),
        entry_ctx,
        mc_pixels[block_beat*BEAT_W+:BEAT_W]
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_valid       <= 1'b0;
            out_row_end     <= 1'b0;
            out_frame_end   <= 1'b0;
            out_cur_release <= 1'b0;
            out_ref_release <= 1'b0;
            out_block_end   <= 1'b0;
            out_ref_present <= 1'b0;
            band_win_side   <= {SIDE_W{1'b0}};
        end else begin
            if (prepare) begin
                out_valid       <= 1'b1;
                out_row_end     <= row_last;
                out_frame_end   <= row_last && entry_frame_end;
                out_cur_release <= entry_cur_release;
                out_ref_release <= entry_ref_release;
                out_block_end   <= entry_block_end;
                out_ref_present <= entry_ref_present;
                band_win_side   <= side;
            end else if (tnr_credit) begin
                out_valid <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (prepare) begin
            band_win_data <= window;
        end
    end

    assign band_win_valid = out_valid && tnr_credit;

    // RELEASES
    wire row_issued = band_win_valid && out_row_end;

    assign frame_done = row_issued && out_frame_end;

    // The current ring sees a release in the clock the row's last beat issues. The count
    // after that beat is ready from flops, so only the select waits on tnr_credit.
    wire [CNT_W-1:0] cur_release_step = !out_row_end ? {CNT_W{1'b0}} :
                                        out_frame_end ? CUR_LAST_RELEASE :
                                        {{(CNT_W - 1) {1'b0}}, out_cur_release};

    assign cur_release_ahead = cur_released + cur_release_step;
    assign cur_release_now   = row_issued;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_released      <= {CNT_W{1'b0}};
            band_ref_released <= {CNT_W{1'b0}};
            band_vec_done     <= {CNT_W{1'b0}};
        end else begin
            if (row_issued) begin
                cur_released <= cur_release_ahead;
                if (out_block_end) begin
                    band_vec_done <= band_vec_done + 1'b1;
                end
            end
            if (regs_flush) begin
                band_ref_released <= {CNT_W{1'b0}};
            end else if (row_issued && out_ref_present) begin
                if (out_frame_end) begin
                    band_ref_released <= band_ref_released + REF_LAST_RELEASE;
                end else if (out_ref_release) begin
                    band_ref_released <= band_ref_released + 1'b1;
                end
            end
        end
    end

endmodule
