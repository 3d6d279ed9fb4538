// Read schedule of one or more row rings read in lockstep: row starts, window selects, beat issue and release.
module stn_ring_sched #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter LEAD             = HALF,  // rows below the center written before it starts
    parameter WORD_BEATS       = 1,
    parameter RINGS            = 1
) (
    clk,
    rst_n,
    regs_geometry,
    rows_done,
    row_ctx,
    row_flag,
    dst_free,
    dst_ready,
    ring_alloc,
    ring_issue,
    sched_rd_req,
    sched_rd_addr,
    sched_word_start,
    sched_sel,
    sched_release,
    ring_valid,
    ring_ctx,
    ring_sof,
    ring_sol,
    ring_eol,
    ring_eof,
    ring_flag,
    ring_odd
);

    `include "stn_consts.vh"

    localparam ROW_BEATS = MAX_WIDTH / PIXELS_PER_CLOCK;
    localparam BEAT_AW = $clog2(ROW_BEATS);
    localparam ROW_WORDS = (ROW_BEATS + WORD_BEATS - 1) / WORD_BEATS;
    localparam WORD_AW = $clog2(ROW_WORDS);
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam REL_W = $clog2(HALF + 2);
    localparam LEAD_W = $clog2(LEAD + 2);
    localparam P_SHIFT = $clog2(PIXELS_PER_CLOCK);
    localparam [REL_W-1:0] HALF_R = HALF[REL_W-1:0];
    localparam [REL_W-1:0] ALL_R = HALF_R + 1'b1;  // rows left at the end of a frame
    localparam [HEIGHT_W-1:0] HALF_H = HALF[HEIGHT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire [RINGS*CNT_W-1:0] rows_done;
    input wire [ROWS-1:0] row_ctx;  // ring 0
    input wire [RINGS*ROWS-1:0] row_flag;
    input wire dst_free;
    input wire dst_ready;
    output wire ring_alloc;
    output wire ring_issue;
    output wire [ROWS-1:0] sched_rd_req;
    output wire [WORD_AW-1:0] sched_rd_addr;
    output wire sched_word_start;
    output reg [WINDOW_ROWS*ROWS-1:0] sched_sel;  // row of the last start, one-hot slot per window row
    output wire [REL_W-1:0] sched_release;  // rows released this clock
    output reg ring_valid;
    output reg ring_ctx;
    output reg ring_sof;
    output reg ring_sol;
    output reg ring_eol;
    output reg ring_eof;
    output reg [RINGS-1:0] ring_flag;
    output reg ring_odd;

    // Slot of the row d rows below the one in one-hot slot v.
    function automatic [ROWS-1:0] rotate;
        input [ROWS-1:0] v;
        input integer d;
        integer s;
        begin
            for (s = 0; s < ROWS; s = s + 1) begin
                rotate[s] = v[((s-d)%ROWS+ROWS)%ROWS];
            end
        end
    endfunction

    // CONTEXT GEOMETRY
    wire    [      GEOMETRY_W-1:0] geometry0 = regs_geometry[0+:GEOMETRY_W];
    wire    [      GEOMETRY_W-1:0] geometry1 = regs_geometry[GEOMETRY_W+:GEOMETRY_W];
    wire    [         WIDTH_W-1:0] cfg_width0 = geometry0[WIDTH_W-1:0];
    wire    [         WIDTH_W-1:0] cfg_width1 = geometry1[WIDTH_W-1:0];
    wire    [        HEIGHT_W-1:0] cfg_height0 = geometry0[WIDTH_W+:HEIGHT_W];
    wire    [        HEIGHT_W-1:0] cfg_height1 = geometry1[WIDTH_W+:HEIGHT_W];

    // PLANNED ROW
    // The next row to start. Its frame geometry is taken once the frame's row 0 is complete
    // in ring 0, its descriptor a clock later and its readiness in every ring a clock after
    // that, all while the previous row streams.
    reg     [           CNT_W-1:0] plan_center;  // stream row number
    reg     [            ROWS-1:0] plan_slot;
    reg     [        HEIGHT_W-1:0] plan_left;  // rows of the frame below it
    reg     [           REL_W-1:0] plan_top;  // rows above it, at most HALF
    reg                            plan_first;
    reg                            plan_odd;
    reg     [           RINGS-1:0] plan_flag;
    reg                            frame_ok;
    reg                            frame_ctx;
    reg     [         BEAT_AW-1:0] frame_beats_m1;
    reg                            plan_ok;
    reg                            ready_q;

    wire    [           CNT_W-1:0] ahead = rows_done[0+:CNT_W] - plan_center;
    wire                           center_done = (ahead != {CNT_W{1'b0}});
    wire                           first_ctx = |(row_ctx & plan_slot);
    wire    [         WIDTH_W-1:0] first_width = first_ctx ? cfg_width1 : cfg_width0;
    wire    [        HEIGHT_W-1:0] first_height = first_ctx ? cfg_height1 : cfg_height0;
    wire    [         WIDTH_W-1:0] first_beats = first_width >> P_SHIFT;
    // Bits above the widest row are zero in a legal context.
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [         WIDTH_W-1:0] first_beats_m1 = first_beats - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */

    // ROW DESCRIPTOR
    // With LEAD above HALF only the checkers read it.
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [           REL_W-1:0] plan_below;  // rows below the center that the window reads
    /* verilator lint_on UNUSEDSIGNAL */
    reg     [            ROWS-1:0] plan_mask;
    reg     [WINDOW_ROWS*ROWS-1:0] plan_sel;
    reg     [           REL_W-1:0] plan_release;
    reg                            plan_last;

    wire    [           REL_W-1:0] below_now = (plan_left >= HALF_H) ? HALF_R : plan_left[REL_W-1:0];
    reg     [            ROWS-1:0] mask_now;
    reg     [WINDOW_ROWS*ROWS-1:0] sel_now;

    integer                        i;
    integer                        d;
    integer                        m;
    integer                        top_i;
    integer                        below_i;

    // Window row i stands for center offset i - HALF, mirrored at the frame's top and
    // bottom rows, so it reads the row m rows from the center.
    always @* begin
        top_i    = {{(32 - REL_W) {1'b0}}, plan_top};
        below_i  = {{(32 - REL_W) {1'b0}}, below_now};
        mask_now = {ROWS{1'b0}};
        sel_now  = {(WINDOW_ROWS * ROWS) {1'b0}};
        for (d = -HALF; d <= HALF; d = d + 1) begin
            if ((-d <= top_i) && (d <= below_i)) begin
                mask_now = mask_now | rotate(plan_slot, d);
            end
        end
        for (i = 0; i < WINDOW_ROWS; i = i + 1) begin
            m = i - HALF;
            if (-m > top_i) begin
                m = -2 * top_i - m;
            end else if (m > below_i) begin
                m = 2 * below_i - m;
            end
            for (d = -HALF; d <= HALF; d = d + 1) begin
                if (m == d) begin
                    sel_now[i*ROWS+:ROWS] = rotate(plan_slot, d);
                end
            end
        end
    end

    // RING READINESS
    // Every ring must hold LEAD rows below the center, or the frame's rows below it
    // where fewer are left.
    wire [ RINGS-1:0] rings_ready;
    wire [LEAD_W-1:0] plan_lead;

    genvar ring;
    generate
        for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
            wire [CNT_W-1:0] ring_ahead = rows_done[ring*CNT_W+:CNT_W] - plan_center;

            assign rings_ready[ring] = (ring_ahead > {{(CNT_W - LEAD_W) {1'b0}}, plan_lead});

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    plan_flag[ring] <= 1'b0;
                end else begin
                    plan_flag[ring] <= |(row_flag[ring*ROWS+:ROWS] & plan_slot);
                end
            end
        end
    endgenerate

    // STREAMED ROW
    reg                active;
    reg  [BEAT_AW-1:0] beat;
    reg  [BEAT_AW-1:0] stream_beats_m1;
    reg  [   ROWS-1:0] stream_mask;
    reg  [  REL_W-1:0] stream_release;
    reg                stream_first;
    reg                stream_last;
    reg                stream_ctx;
    reg  [  RINGS-1:0] stream_flag;
    reg                stream_odd;
    wire               word_start;

    wire               start = !active && ready_q && dst_free;
    wire               beat_last = active && (beat == stream_beats_m1);
    wire               row_end = ring_issue && beat_last;
    wire               beat_sol = (beat == {BEAT_AW{1'b0}});

    assign ring_alloc       = start;
    assign ring_issue       = (active || start) && dst_ready;
    assign sched_rd_req     = {ROWS{ring_issue && word_start}} & (active ? stream_mask : plan_mask);
    assign sched_word_start = word_start;
    assign sched_release    = row_end ? stream_release : {REL_W{1'b0}};

    // LEAD ROWS
    // At LEAD = HALF the rows to wait for are those of the window.
    generate
        if (LEAD == HALF) begin : g_lead_window
            assign plan_lead = plan_below;
        end else begin : g_lead_ahead
            localparam [LEAD_W-1:0] LEAD_L = LEAD[LEAD_W-1:0];
            localparam [HEIGHT_W-1:0] LEAD_H = LEAD[HEIGHT_W-1:0];

            reg  [LEAD_W-1:0] lead_q;
            wire [LEAD_W-1:0] lead_now = (plan_left >= LEAD_H) ? LEAD_L : plan_left[LEAD_W-1:0];

            assign plan_lead = lead_q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    lead_q <= {LEAD_W{1'b0}};
                end else if (!start && frame_ok && !plan_ok) begin
                    lead_q <= lead_now;
                end
            end
        end
    endgenerate

    // PLAN PIPELINE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            plan_center    <= {CNT_W{1'b0}};
            plan_slot      <= {{(ROWS - 1) {1'b0}}, 1'b1};
            plan_left      <= {HEIGHT_W{1'b0}};
            plan_top       <= {REL_W{1'b0}};
            plan_first     <= 1'b1;
            plan_odd       <= 1'b0;
            frame_ok       <= 1'b0;
            frame_ctx      <= 1'b0;
            frame_beats_m1 <= {BEAT_AW{1'b0}};
            plan_ok        <= 1'b0;
            ready_q        <= 1'b0;
            plan_below     <= {REL_W{1'b0}};
            plan_mask      <= {ROWS{1'b0}};
            plan_sel       <= {(WINDOW_ROWS * ROWS) {1'b0}};
            plan_release   <= {REL_W{1'b0}};
            plan_last      <= 1'b0;
        end else begin
            ready_q <= !start && plan_ok && (&rings_ready);

            if (start) begin
                plan_center <= plan_center + 1'b1;
                plan_slot   <= rotate(plan_slot, 1);
                plan_ok     <= 1'b0;
                if (plan_last) begin
                    plan_top   <= {REL_W{1'b0}};
                    plan_first <= 1'b1;
                    plan_odd   <= 1'b0;
                    frame_ok   <= 1'b0;
                end else begin
                    plan_left  <= plan_left - 1'b1;
                    plan_top   <= (plan_top == HALF_R) ? HALF_R : plan_top + 1'b1;
                    plan_first <= 1'b0;
                    plan_odd   <= !plan_odd;
                end
            end else begin
                if (!frame_ok && center_done) begin
                    frame_ok       <= 1'b1;
                    frame_ctx      <= first_ctx;
                    frame_beats_m1 <= first_beats_m1[BEAT_AW-1:0];
                    plan_left      <= first_height - 1'b1;
                end
                if (frame_ok && !plan_ok) begin
                    plan_ok <= 1'b1;
                    plan_below <= below_now;
                    plan_mask <= mask_now;
                    plan_sel <= sel_now;
                    plan_last <= (plan_left == {HEIGHT_W{1'b0}});
                    plan_release <= (plan_left == {HEIGHT_W{1'b0}}) ? ALL_R :
                        (plan_top == HALF_R) ? {{(REL_W - 1) {1'b0}}, 1'b1} : {REL_W{1'b0}};
                end
            end
        end
    end

    // ROW STREAM
    // A row has at least two beats, so the start clock never carries a row's last beat.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active          <= 1'b0;
            beat            <= {BEAT_AW{1'b0}};
            stream_beats_m1 <= {BEAT_AW{1'b0}};
            stream_mask     <= {ROWS{1'b0}};
            stream_release  <= {REL_W{1'b0}};
            sched_sel       <= {(WINDOW_ROWS * ROWS) {1'b0}};
            stream_first    <= 1'b0;
            stream_last     <= 1'b0;
            stream_ctx      <= 1'b0;
            stream_flag     <= {RINGS{1'b0}};
            stream_odd      <= 1'b0;
        end else begin
            if (start) begin
                active          <= 1'b1;
                stream_beats_m1 <= frame_beats_m1;
                stream_mask     <= plan_mask;
                stream_release  <= plan_release;
                sched_sel       <= plan_sel;
                stream_first    <= plan_first;
                stream_last     <= plan_last;
                stream_ctx      <= frame_ctx;
                stream_flag     <= plan_flag;
                stream_odd      <= plan_odd;
            end else if (row_end) begin
                active <= 1'b0;
            end
            if (ring_issue) begin
                beat <= beat_last ? {BEAT_AW{1'b0}} : beat + 1'b1;
            end
        end
    end

    // WORD ADDRESS
    // Only a word's first beat reads the RAMs, and the rings hold the word for its later beats.
    generate
        if (WORD_BEATS == 1) begin : g_word_one
            assign word_start    = 1'b1;
            assign sched_rd_addr = beat;
        end else begin : g_word_lanes
            reg [WORD_BEATS-1:0] lane;  // one-hot
            reg [   WORD_AW-1:0] word;

            assign word_start    = lane[0];
            assign sched_rd_addr = word;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    lane <= {{(WORD_BEATS - 1) {1'b0}}, 1'b1};
                    word <= {WORD_AW{1'b0}};
                end else if (ring_issue) begin
                    if (beat_last) begin
                        lane <= {{(WORD_BEATS - 1) {1'b0}}, 1'b1};
                        word <= {WORD_AW{1'b0}};
                    end else if (lane[WORD_BEATS-1]) begin
                        lane <= {{(WORD_BEATS - 1) {1'b0}}, 1'b1};
                        word <= word + 1'b1;
                    end else begin
                        lane <= {lane[WORD_BEATS-2:0], 1'b0};
                    end
                end
            end
        end
    endgenerate

    // OUTPUT STAGE
    reg issue_s1;
    reg sol_s1;
    reg eol_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            issue_s1   <= 1'b0;
            sol_s1     <= 1'b0;
            eol_s1     <= 1'b0;
            ring_valid <= 1'b0;
            ring_ctx   <= 1'b0;
            ring_sof   <= 1'b0;
            ring_sol   <= 1'b0;
            ring_eol   <= 1'b0;
            ring_eof   <= 1'b0;
            ring_flag  <= {RINGS{1'b0}};
            ring_odd   <= 1'b0;
        end else begin
            issue_s1   <= ring_issue;
            sol_s1     <= ring_issue && beat_sol;
            eol_s1     <= ring_issue && beat_last;
            ring_valid <= issue_s1;
            ring_ctx   <= issue_s1 && stream_ctx;
            ring_sof   <= sol_s1 && stream_first;
            ring_sol   <= sol_s1;
            ring_eol   <= eol_s1;
            ring_eof   <= eol_s1 && stream_last;
            ring_flag  <= {RINGS{issue_s1}} & stream_flag;
            ring_odd   <= issue_s1 && stream_odd;
        end
    end

endmodule
