// Edge-preserving chroma filter of the demosaic, P output pixels per window beat.
module stn_dm_chroma #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ring_valid,
    ring_data,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_flag,
    chroma_valid,
    chroma_data,
    chroma_ctx,
    chroma_sof,
    chroma_eol,
    chroma_eof,
    chroma_flag
);

    `include "stn_dm_defs.vh"

    // WINDOW
    localparam LOOK = (4 + DM_PPC - 1) / DM_PPC;  // beats on each side of the output beat
    localparam SLOTS = 2 * LOOK + 1;
    localparam TAP_SIDE = 5;
    localparam TAP_PITCH = 2;
    localparam COLS = DM_PPC + 2 * TAP_PITCH * 2;  // output beat and four columns each side
    localparam EDGE = TAP_PITCH * 2;  // columns left of the output beat
    localparam CENTER_ROW = TAP_SIDE / 2;
    localparam CHROMA_W = 2 * DM_DIFF_W;  // {Cb, Cr}
    localparam SLOT_W = TAP_SIDE * DM_PPC * CHROMA_W;
    localparam WINDOW_W = TAP_SIDE * COLS * CHROMA_W;
    localparam META_W = 5;  // {flag, eof, eol, sof, ctx}

    // STAGES (clocks after the window register)
    localparam S_CENTER = 3;  // center differences, copied per tap row
    localparam S_DIST = S_CENTER + 1;
    localparam S_RANGE = 7;  // range table
    localparam S_SPATIAL = 9;  // class weights
    localparam S_PRODUCT = 11;
    localparam S_ENABLE = 23;
    localparam LATENCY = 25;

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [2*DM_CFG_W-1:0] regs_cfg;
    input wire ring_valid;
    input wire [DM_CHROMA_WIN_W-1:0] ring_data;
    input wire ring_ctx;
    input wire ring_sof;
    input wire ring_sol;
    input wire ring_eol;
    input wire ring_eof;
    input wire ring_flag;
    output wire chroma_valid;
    output wire [DM_PPC*DM_RGB_W-1:0] chroma_data;
    output wire chroma_ctx;
    output wire chroma_sof;
    output wire chroma_eol;
    output wire chroma_eof;
    output wire chroma_flag;

    // Window column of the output beat's offset, mirrored where asked, as a pixel
    // index into the slots (slot LOOK holds the output beat, lower slots are newer).
    function integer spot_of;
        input integer offset;
        begin
            spot_of = (LOOK - ((offset + 8 * DM_PPC) / DM_PPC - 8)) * DM_PPC + (offset + 8 * DM_PPC) % DM_PPC;
        end
    endfunction

    // RING BEATS
    // The odd window rows and the G of every row but the center are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DM_CHROMA_WIN_W-1:0] ring_window = ring_data;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [SLOT_W-1:0] ring_chroma;
    wire [DM_PPC*PIX_W-1:0] ring_green;

    genvar row;
    genvar px;

    generate
        for (row = 0; row < TAP_SIDE; row = row + 1) begin : g_ring_row
            for (px = 0; px < DM_PPC; px = px + 1) begin : g_ring_px
                localparam BASE = ((TAP_PITCH * row) * DM_PPC + px) * DM_CHROMA_PW;

                assign ring_chroma[(row*DM_PPC+px)*CHROMA_W+:CHROMA_W] = ring_window[BASE+DM_CR_LSB+:CHROMA_W];
            end
        end

        for (px = 0; px < DM_PPC; px = px + 1) begin : g_ring_green
            localparam BASE = (DM_CHROMA_HALF * DM_PPC + px) * DM_CHROMA_PW;

            assign ring_green[px*PIX_W+:PIX_W] = ring_window[BASE+DM_G_LSB+:PIX_W];
        end
    endgenerate

    // SLOTS
    // A beat waits in the slots until the LOOK beats to its right have arrived or its
    // row has ended. With no new beat, the slots still advance while the end of a
    // row is the newest beat in the newer half, so a row's last beats leave without
    // the next row. Once a beat of the next row has arrived no gap is put behind it,
    // because the window assumes that the beats of a row are in adjacent slots.
    reg [SLOTS-1:0] slot_valid;
    reg [SLOTS-1:0] slot_sol;
    reg [SLOTS-1:0] slot_eol;
    reg [SLOTS*META_W-1:0] slot_meta;
    reg [SLOTS*SLOT_W-1:0] slot_chroma;
    reg [(LOOK+1)*DM_PPC*PIX_W-1:0] slot_green;
    reg center_new;
    wire [LOOK-1:0] row_end;

    genvar step;

    generate
        for (step = 0; step < LOOK; step = step + 1) begin : g_row_end
            if (step == 0) begin : g_newest
                assign row_end[step] = slot_eol[step];
            end else begin : g_older
                assign row_end[step] = slot_eol[step] && !(|slot_valid[step-1:0]);
            end
        end
    endgenerate

    wire flush = |row_end;
    wire advance = ring_valid || flush;
    wire [META_W-1:0] ring_meta = {ring_flag, ring_eof, ring_eol, ring_sof, ring_ctx};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slot_valid <= {SLOTS{1'b0}};
            slot_sol   <= {SLOTS{1'b0}};
            slot_eol   <= {SLOTS{1'b0}};
            slot_meta  <= {(SLOTS * META_W) {1'b0}};
            center_new <= 1'b0;
        end else begin
            center_new <= advance;
            if (advance) begin
                slot_valid <= {slot_valid[SLOTS-2:0], ring_valid};
                slot_sol   <= {slot_sol[SLOTS-2:0], ring_valid && ring_sol};
                slot_eol   <= {slot_eol[SLOTS-2:0], ring_valid && ring_eol};
                slot_meta  <= {slot_meta[(SLOTS-1)*META_W-1:0], ring_meta};
            end
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            slot_chroma <= {slot_chroma[(SLOTS-1)*SLOT_W-1:0], ring_chroma};
            slot_green  <= {slot_green[LOOK*DM_PPC*PIX_W-1:0], ring_green};
        end
    end

    // ROW EDGES
    // left_hit[k] is set when the output beat is beat k of its row, and right_hit[k]
    // when it is k beats before the end of its row. Rows are at least SLOTS beats long.
    wire [LOOK-1:0] left_hit;
    wire [LOOK-1:0] right_hit;

    generate
        for (step = 0; step < LOOK; step = step + 1) begin : g_edge
            if (step == 0) begin : g_first
                assign left_hit[step]  = slot_sol[LOOK];
                assign right_hit[step] = slot_eol[LOOK];
            end else begin : g_next
                assign left_hit[step]  = slot_sol[LOOK+step] && !(|slot_sol[LOOK+step-1:LOOK]);
                assign right_hit[step] = slot_eol[LOOK-step] && !(|slot_eol[LOOK:LOOK-step+1]);
            end
        end
    endgenerate

    // MIRRORED WINDOW
    reg [WINDOW_W-1:0] window_next;
    integer window_row;
    integer column;
    integer side;
    integer offset;
    integer spot;

    always @(*) begin
        window_next = {WINDOW_W{1'b0}};
        for (window_row = 0; window_row < TAP_SIDE; window_row = window_row + 1) begin
            for (column = 0; column < COLS; column = column + 1) begin
                offset = column - EDGE;
                spot = spot_of(offset);
                window_next[(window_row*COLS+column)*CHROMA_W+:CHROMA_W] =
                    slot_chroma[(((spot/DM_PPC)*TAP_SIDE+window_row)*DM_PPC+spot%DM_PPC)*CHROMA_W+:CHROMA_W];
                for (side = 0; side < LOOK; side = side + 1) begin
                    if (left_hit[side] && (side * DM_PPC + offset < 0)) begin
                        spot = spot_of(-2 * side * DM_PPC - offset);
                        window_next[(window_row*COLS+column)*CHROMA_W+:CHROMA_W] =
                            slot_chroma[(((spot/DM_PPC)*TAP_SIDE+window_row)*DM_PPC+spot%DM_PPC)*CHROMA_W+:CHROMA_W];
                    end
                    if (right_hit[side] && (offset > side * DM_PPC + DM_PPC - 1)) begin
                        spot = spot_of(2 * (side * DM_PPC + DM_PPC - 1) - offset);
                        window_next[(window_row*COLS+column)*CHROMA_W+:CHROMA_W] =
                            slot_chroma[(((spot/DM_PPC)*TAP_SIDE+window_row)*DM_PPC+spot%DM_PPC)*CHROMA_W+:CHROMA_W];
                    end
                end
            end
        end
    end

    // WINDOW REGISTER
    wire launch = center_new && slot_valid[LOOK];
    wire center_ctx = slot_meta[LOOK*META_W];
    reg [WINDOW_W-1:0] window_s0;
    reg [DM_PPC*PIX_W-1:0] green_s0;
    reg [DM_CNOISE_N*DM_CNOISE_WW-1:0] noise_s0;
    reg [META_W-1:0] meta_s0;

    always @(posedge clk) begin
        window_s0 <= window_next;
        green_s0 <= slot_green[LOOK*DM_PPC*PIX_W+:DM_PPC*PIX_W];
        noise_s0  <= center_ctx ? regs_cfg[DM_CFG_W+DM_CFG_CNOISE_LSB+:DM_CNOISE_N*DM_CNOISE_WW] :
            regs_cfg[DM_CFG_CNOISE_LSB+:DM_CNOISE_N*DM_CNOISE_WW];
        meta_s0 <= slot_meta[LOOK*META_W+:META_W];
    end

    // VALID AND SIDEBAND
    reg [LATENCY:0] valid_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_q <= {(LATENCY + 1) {1'b0}};
        end else begin
            valid_q <= {valid_q[LATENCY-1:0], launch};
        end
    end

    wire [META_W-1:0] meta_s25;

    stn_snr_delay #(
        .WIDTH(META_W),
        .DEPTH(LATENCY)
    ) u_meta_delay (
        .clk     (clk),
        .data_in (meta_s0),
        .data_out(meta_s25)
    );

    assign chroma_valid = valid_q[LATENCY];
    assign {chroma_flag, chroma_eof, chroma_eol, chroma_sof, chroma_ctx} = meta_s25;

    // CONTEXT FIELDS
    // A context is never reloaded while beats of its frame are in flight, so each
    // field is picked with the context bit of the beat one stage before its use.
    // The pick is registered once here and copied again in each pixel.
    reg [S_ENABLE-2:0] ctx_q;  // context bit of stage s in bit s - 1

    always @(posedge clk) begin
        ctx_q <= {ctx_q[S_ENABLE-3:0], meta_s0[0]};
    end

    wire ctx_s6 = ctx_q[S_RANGE-2];
    wire ctx_s8 = ctx_q[S_SPATIAL-2];
    wire ctx_s22 = ctx_q[S_ENABLE-2];
    reg [DM_CRANGE_N*DM_CRANGE_WW-1:0] range_s7;
    reg [DM_CSW_N*DM_CSW_WW-1:0] spatial_s9;
    reg enable_s23;

    always @(posedge clk) begin
        range_s7 <= ctx_s6 ? regs_cfg[DM_CFG_W+DM_CFG_CRANGE_LSB+:DM_CRANGE_N*DM_CRANGE_WW] :
            regs_cfg[DM_CFG_CRANGE_LSB+:DM_CRANGE_N*DM_CRANGE_WW];
        spatial_s9 <= ctx_s8 ? regs_cfg[DM_CFG_W+DM_CFG_CSW_LSB+:DM_CSW_N*DM_CSW_WW] :
            regs_cfg[DM_CFG_CSW_LSB+:DM_CSW_N*DM_CSW_WW];
        enable_s23 <= ctx_s22 ? regs_cfg[DM_CFG_W+DM_CFG_CHROMA_EN] : regs_cfg[DM_CFG_CHROMA_EN];
    end

    // WINDOW DELAY
    wire [WINDOW_W-1:0] window_s3;
    wire [WINDOW_W-1:0] window_s4;
    wire [WINDOW_W-1:0] window_s11;

    stn_snr_delay #(
        .WIDTH(WINDOW_W),
        .DEPTH(S_CENTER)
    ) u_window_center_delay (
        .clk     (clk),
        .data_in (window_s0),
        .data_out(window_s3)
    );

    stn_snr_delay #(
        .WIDTH(WINDOW_W),
        .DEPTH(S_DIST - S_CENTER)
    ) u_window_dist_delay (
        .clk     (clk),
        .data_in (window_s3),
        .data_out(window_s4)
    );

    stn_snr_delay #(
        .WIDTH(WINDOW_W),
        .DEPTH(S_PRODUCT - S_DIST)
    ) u_window_product_delay (
        .clk     (clk),
        .data_in (window_s4),
        .data_out(window_s11)
    );

    // PIXELS
    genvar tap;

    generate
        for (px = 0; px < DM_PPC; px = px + 1) begin : g_pixel
            localparam CENTER = (CENTER_ROW * COLS + EDGE + px) * CHROMA_W;

            wire [DM_CTAPS*CHROMA_W-1:0] taps_s4;
            wire [DM_CTAPS*CHROMA_W-1:0] taps_s11;

            for (tap = 0; tap < DM_CTAPS; tap = tap + 1) begin : g_tap
                localparam SPOT = ((tap / TAP_SIDE) * COLS + px + TAP_PITCH * (tap % TAP_SIDE)) * CHROMA_W;

                assign taps_s4[tap*CHROMA_W+:CHROMA_W]  = window_s4[SPOT+:CHROMA_W];
                assign taps_s11[tap*CHROMA_W+:CHROMA_W] = window_s11[SPOT+:CHROMA_W];
            end

            stn_dm_chroma_pixel u_pixel (
                .clk             (clk),
                .center_g_s0     (green_s0[px*PIX_W+:PIX_W]),
                .noise_s0        (noise_s0),
                .center_chroma_s3(window_s3[CENTER+:CHROMA_W]),
                .taps_s4         (taps_s4),
                .range_s7        (range_s7),
                .spatial_s9      (spatial_s9),
                .taps_s11        (taps_s11),
                .enable_s23      (enable_s23),
                .pixel_s25       (chroma_data[px*DM_RGB_W+:DM_RGB_W])
            );
        end
    endgenerate

endmodule
