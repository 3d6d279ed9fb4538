// Temporal blend, output buffering, writeback copy and the issue credit for the band.
module stn_tnr #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    clk,
    rst_n,
    regs_cfg,
    snr_valid,
    snr_data,
    snr_side,
    band_win_valid,
    tnr_credit,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_ctx,
    tnr_wr_sof,
    tnr_wr_eol,
    tnr_wr_eof,
    tnr_wr_flag,
    wr_in_free,
    tnr_fb_valid,
    tnr_fb_count,
    tnr_fb_ctx,
    tnr_frame_done,
    tnr_frame_ctx
);

    `include "stn_defs.vh"

    // LANE STAGES, matching stn_tnr_lane
    localparam INDEX_AT = LUT_LAT + 1 + RECIP_LAT + RATIO_LAT;
    localparam ALPHA_AT = INDEX_AT + 1;
    localparam BLEND_AT = ALPHA_AT + LUT_LAT;
    localparam OUT_AT = BLEND_AT + 2;

    // OUTPUT BUFFER AND CREDIT
    localparam OUT_LEVEL_W = $clog2(OUT_FIFO_DEPTH + 1);
    localparam OUT_WORD_W = BEAT_W + 4;
    localparam CREDIT_W = OUT_LEVEL_W + 2;
    localparam FB_CNT_W = 3;

    // CONTROL WORD
    localparam CTL_VALID = 0;
    localparam CTL_CTX = 1;
    localparam CTL_SOF = 2;
    localparam CTL_EOL = 3;
    localparam CTL_EOF = 4;
    localparam CTL_FLAG = 5;
    localparam CTL_POISON = 6;
    localparam CTL_W = 7;

    // PORTS
    input wire clk;
    input wire rst_n;
    // Each stage reads only the fields it needs from the frame's context.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CTX*CFG_W-1:0] regs_cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire snr_valid;
    input wire [FILTERED_BEAT_W-1:0] snr_data;  // 12.4 pixels
    input wire [SIDE_W-1:0] snr_side;
    input wire band_win_valid;
    output reg tnr_credit;
    output wire m_axis_tvalid;
    input wire m_axis_tready;
    output wire [BEAT_W-1:0] m_axis_tdata;
    output wire m_axis_tuser;
    output wire m_axis_tlast;
    output wire tnr_wr_valid;
    output wire [BEAT_W-1:0] tnr_wr_data;
    output wire tnr_wr_ctx;
    output wire tnr_wr_sof;
    output wire tnr_wr_eol;
    output wire tnr_wr_eof;
    output wire tnr_wr_flag;
    input wire [FREE_W-1:0] wr_in_free;
    output wire tnr_fb_valid;
    output wire [FB_CNT_W-1:0] tnr_fb_count;
    output wire tnr_fb_ctx;
    output reg tnr_frame_done;
    output reg tnr_frame_ctx;

    // CONTROL PIPELINE
    // Contexts are reloaded only after their frame has left this unit, so
    // every stage can select its fields with the delayed context bit.
    wire [CTL_W-1:0] ctl_in;
    reg [CTL_W-1:0] ctl_d[1:OUT_AT];
    integer stage;

    assign ctl_in[CTL_VALID] = snr_valid;
    assign ctl_in[CTL_CTX] = snr_side[SIDE_CTX];
    assign ctl_in[CTL_SOF] = snr_side[SIDE_SOF];
    assign ctl_in[CTL_EOL] = snr_side[SIDE_EOL];
    assign ctl_in[CTL_EOF] = snr_side[SIDE_EOF];
    assign ctl_in[CTL_FLAG] = snr_side[SIDE_FLAG];
    assign ctl_in[CTL_POISON] = snr_side[SIDE_POISON];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (stage = 1; stage <= OUT_AT; stage = stage + 1) begin
                ctl_d[stage] <= {CTL_W{1'b0}};
            end
        end else begin
            ctl_d[1] <= ctl_in;
            for (stage = 2; stage <= OUT_AT; stage = stage + 1) begin
                ctl_d[stage] <= ctl_d[stage-1];
            end
        end
    end

    // CONTEXT FIELDS
    wire ctx_in = snr_side[SIDE_CTX];
    wire ctx_index = ctl_d[INDEX_AT][CTL_CTX];
    wire ctx_alpha = ctl_d[ALPHA_AT][CTL_CTX];
    wire ctx_blend = ctl_d[BLEND_AT][CTL_CTX];

    wire [NOISE_N*NOISE_WW-1:0] noise_knots = regs_cfg[ctx_in*CFG_W+CFG_NOISE_LSB+:NOISE_N*NOISE_WW];
    wire [SHIFT_W-1:0] motion_shift = regs_cfg[ctx_index*CFG_W+CFG_SHIFT_LSB+:SHIFT_W];
    wire [MOTION_N*MOTION_WW-1:0] motion_knots = regs_cfg[ctx_alpha*CFG_W+CFG_MOTION_LSB+:MOTION_N*MOTION_WW];
    wire ref_valid = regs_cfg[ctx_blend*CFG_W+CFG_REF_VALID];
    wire alpha_zero = !ref_valid || ctl_d[BLEND_AT][CTL_FLAG] || ctl_d[BLEND_AT][CTL_POISON];

    // LANES
    wire [BEAT_W-1:0] blend_beat;
    wire [PPC-1:0] lane_fallback;

    genvar lane;
    generate
        for (lane = 0; lane < PPC; lane = lane + 1) begin : g_lane
            stn_tnr_lane u_lane (
                .clk         (clk),
                .spatial_pix (snr_data[lane*FILTERED_W+:FILTERED_W]),
                .ref_pix     (snr_side[SIDE_MC_LSB+lane*PIX_W+:PIX_W]),
                .noise_knots (noise_knots),
                .motion_shift(motion_shift),
                .motion_knots(motion_knots),
                .alpha_zero  (alpha_zero),
                .blend_pix   (blend_beat[lane*PIX_W+:PIX_W]),
                .fallback    (lane_fallback[lane])
            );
        end
    endgenerate

    // FALLBACK COUNT
    reg [FB_CNT_W-1:0] fallback_sum;
    integer bit_index;

    always @(*) begin
        fallback_sum = {FB_CNT_W{1'b0}};
        for (bit_index = 0; bit_index < PPC; bit_index = bit_index + 1) begin
            fallback_sum = fallback_sum + {{(FB_CNT_W - 1) {1'b0}}, lane_fallback[bit_index]};
        end
    end

    wire [CTL_W-1:0] ctl_out = ctl_d[OUT_AT];
    wire out_push = ctl_out[CTL_VALID];

    assign tnr_fb_valid = out_push && (fallback_sum != {FB_CNT_W{1'b0}});
    assign tnr_fb_count = fallback_sum;
    assign tnr_fb_ctx   = ctl_out[CTL_CTX];

    // WRITEBACK COPY
    assign tnr_wr_valid = out_push;
    assign tnr_wr_data  = blend_beat;
    assign tnr_wr_ctx   = ctl_out[CTL_CTX];
    assign tnr_wr_sof   = ctl_out[CTL_SOF];
    assign tnr_wr_eol   = ctl_out[CTL_EOL];
    assign tnr_wr_eof   = ctl_out[CTL_EOF];
    assign tnr_wr_flag  = ctl_out[CTL_FLAG];

    // OUTPUT FIFO
    wire [OUT_LEVEL_W-1:0] out_level;
    wire [OUT_WORD_W-1:0] head_word;
    // The credit keeps a free slot for every beat in flight, so the push
    // never meets a full FIFO.
    /* verilator lint_off UNUSEDSIGNAL */
    wire out_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    stn_fifo #(
        .DATA_W(OUT_WORD_W),
        .DEPTH (OUT_FIFO_DEPTH)
    ) u_out_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(out_push),
        .in_ready(out_in_ready),
        .in_data({ctl_out[CTL_CTX], ctl_out[CTL_EOF], ctl_out[CTL_EOL], ctl_out[CTL_SOF], blend_beat}),
        .out_valid(m_axis_tvalid),
        .out_ready(m_axis_tready),
        .out_data(head_word),
        .level(out_level)
    );

    // The FIFO storage has no reset, so the framing bits are forced low while no
    // beat is offered. That keeps every control output known from reset.
    assign m_axis_tdata = head_word[BEAT_W-1:0];
    assign m_axis_tuser = m_axis_tvalid && head_word[BEAT_W];
    assign m_axis_tlast = m_axis_tvalid && head_word[BEAT_W+1];
    wire head_eof = head_word[BEAT_W+2];
    wire head_ctx = head_word[BEAT_W+3];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tnr_frame_done <= 1'b0;
            tnr_frame_ctx  <= 1'b0;
        end else begin
            tnr_frame_done <= m_axis_tvalid && m_axis_tready && head_eof;
            tnr_frame_ctx  <= head_ctx;
        end
    end

    // ISSUE CREDIT
    // A beat issued by the band reaches both FIFOs a fixed time later with
    // no way to stall. The credit for the next cycle is therefore granted
    // only if every beat in flight, plus this cycle's issue and one more,
    // fits in each FIFO as it stands now:
    //   flight + issue + out_level + 1 <= OUT_FIFO_DEPTH
    //   flight + issue + 1 <= wr_in_free
    // Pops only add room, and a push moves a beat from the flight count into
    // the FIFO, so both bounds still hold one cycle later. With m_axis_tready
    // low for good or wr_in_free at zero the credit stays low and no beat is
    // lost.
    reg [CREDIT_W-1:0] flight;

    wire [CREDIT_W-1:0] flight_next = flight + {{(CREDIT_W - 1) {1'b0}}, band_win_valid} -
        {{(CREDIT_W - 1) {1'b0}}, out_push};
    wire [CREDIT_W-1:0] committed = flight + {{(CREDIT_W - 1) {1'b0}}, band_win_valid};
    wire [CREDIT_W-1:0] out_used = committed + {{(CREDIT_W - OUT_LEVEL_W) {1'b0}}, out_level};
    wire out_room = (out_used < OUT_FIFO_DEPTH[CREDIT_W-1:0]);
    wire wr_room = (committed < {{(CREDIT_W - FREE_W) {1'b0}}, wr_in_free});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flight     <= {CREDIT_W{1'b0}};
            tnr_credit <= 1'b0;
        end else begin
            flight     <= flight_next;
            tnr_credit <= out_room && wr_room;
        end
    end

endmodule
