// Read schedule of a demosaic row ring: row starts, window row selects, beat issue and row release.
module stn_dm_ring_sched #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2
) (
    clk,
    rst_n,
    regs_cfg,
    rows_done,
    row_ctx,
    row_flag,
    dst_free,
    dst_ready,
    ring_alloc,
    ring_issue,
    sched_rd_req,
    sched_rd_addr,
    sched_release,
    sched_sol,
    sched_eol,
    sched_sel,
    sched_first,
    sched_last,
    sched_ctx,
    sched_flag,
    sched_odd
);

    `include "stn_dm_defs.vh"

    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam REL_W = $clog2(HALF + 2);
    localparam P_SHIFT = $clog2(DM_PPC);
    localparam [REL_W-1:0] HALF_R = HALF[REL_W-1:0];
    localparam [REL_W-1:0] ALL_R = HALF_R + 1'b1;  // rows left at the end of a frame
    localparam [HEIGHT_W-1:0] HALF_H = HALF[HEIGHT_W-1:0];

    // PORTS
    input wire clk;
    input wire rst_n;
    // Only the geometry of each context is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*DM_CFG_W-1:0] regs_cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [CNT_W-1:0] rows_done;
    input wire [ROWS-1:0] row_ctx;
    input wire [ROWS-1:0] row_flag;
    input wire dst_free;
    input wire dst_ready;
    output wire ring_alloc;
    output wire ring_issue;
    output wire [ROWS-1:0] sched_rd_req;
    output wire [DM_BEAT_AW-1:0] sched_rd_addr;
    output wire [REL_W-1:0] sched_release;  // rows released this clock
    output wire sched_sol;
    output wire sched_eol;
    output reg [WINDOW_ROWS*ROWS-1:0] sched_sel;  // row of the last start, one-hot slot per window row
    output reg sched_first;
    output reg sched_last;
    output reg sched_ctx;
    output reg sched_flag;
    output reg sched_odd;

    // Slot of the row d rows below the one in one-hot slot v.
    function [ROWS-1:0] rotate;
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
    wire    [         WIDTH_W-1:0] cfg_width0 = regs_cfg[DM_CFG_WIDTH_LSB+:WIDTH_W];
    wire    [         WIDTH_W-1:0] cfg_width1 = regs_cfg[DM_CFG_W+DM_CFG_WIDTH_LSB+:WIDTH_W];
    wire    [        HEIGHT_W-1:0] cfg_height0 = regs_cfg[DM_CFG_HEIGHT_LSB+:HEIGHT_W];
    wire    [        HEIGHT_W-1:0] cfg_height1 = regs_cfg[DM_CFG_W+DM_CFG_HEIGHT_LSB+:HEIGHT_W];

    // PLANNED ROW
    // The next row to start. Its frame geometry is taken once the frame's row 0 is complete,
    // its descriptor a clock later and its readiness a clock after that, all while the
    // previous row streams.
    reg     [           CNT_W-1:0] plan_center;  // stream row number
    reg     [            ROWS-1:0] plan_slot;
    reg     [        HEIGHT_W-1:0] plan_left;  // rows of the frame below it
    reg     [           REL_W-1:0] plan_top;  // rows above it, at most HALF
    reg                            plan_first;
    reg                            plan_odd;
    reg                            plan_flag;
    reg                            frame_ok;
    reg                            frame_ctx;
    reg     [      DM_BEAT_AW-1:0] frame_beats_m1;
    reg                            plan_ok;
    reg                            ready_q;

    wire    [           CNT_W-1:0] ahead = rows_done - plan_center;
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
    reg     [           REL_W-1:0] plan_below;  // rows below the center that the window reads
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

    // STREAMED ROW
    reg                   active;
    reg  [DM_BEAT_AW-1:0] beat;
    reg  [DM_BEAT_AW-1:0] stream_beats_m1;
    reg  [      ROWS-1:0] stream_mask;
    reg  [     REL_W-1:0] stream_release;

    wire                  start = !active && ready_q && dst_free;
    wire                  beat_last = active && (beat == stream_beats_m1);
    wire                  row_end = ring_issue && beat_last;

    assign ring_alloc    = start;
    assign ring_issue    = (active || start) && dst_ready;
    assign sched_rd_req  = {ROWS{ring_issue}} & (active ? stream_mask : plan_mask);
    assign sched_rd_addr = beat;
    assign sched_release = row_end ? stream_release : {REL_W{1'b0}};
    assign sched_sol     = (beat == {DM_BEAT_AW{1'b0}});
    assign sched_eol     = beat_last;

    // PLAN PIPELINE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            plan_center    <= {CNT_W{1'b0}};
            plan_slot      <= {{(ROWS - 1) {1'b0}}, 1'b1};
            plan_left      <= {HEIGHT_W{1'b0}};
            plan_top       <= {REL_W{1'b0}};
            plan_first     <= 1'b1;
            plan_odd       <= 1'b0;
            plan_flag      <= 1'b0;
            frame_ok       <= 1'b0;
            frame_ctx      <= 1'b0;
            frame_beats_m1 <= {DM_BEAT_AW{1'b0}};
            plan_ok        <= 1'b0;
            ready_q        <= 1'b0;
            plan_below     <= {REL_W{1'b0}};
            plan_mask      <= {ROWS{1'b0}};
            plan_sel       <= {(WINDOW_ROWS * ROWS) {1'b0}};
            plan_release   <= {REL_W{1'b0}};
            plan_last      <= 1'b0;
        end else begin
            plan_flag <= |(row_flag & plan_slot);
            ready_q   <= !start && plan_ok && (ahead > {{(CNT_W - REL_W) {1'b0}}, plan_below});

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
                    frame_beats_m1 <= first_beats_m1[DM_BEAT_AW-1:0];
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
            beat            <= {DM_BEAT_AW{1'b0}};
            stream_beats_m1 <= {DM_BEAT_AW{1'b0}};
            stream_mask     <= {ROWS{1'b0}};
            stream_release  <= {REL_W{1'b0}};
            sched_sel       <= {(WINDOW_ROWS * ROWS) {1'b0}};
            sched_first     <= 1'b0;
            sched_last      <= 1'b0;
            sched_ctx       <= 1'b0;
            sched_flag      <= 1'b0;
            sched_odd       <= 1'b0;
        end else begin
            if (start) begin
                active          <= 1'b1;
                stream_beats_m1 <= frame_beats_m1;
                stream_mask     <= plan_mask;
                stream_release  <= plan_release;
                sched_sel       <= plan_sel;
                sched_first     <= plan_first;
                sched_last      <= plan_last;
                sched_ctx       <= frame_ctx;
                sched_flag      <= plan_flag;
                sched_odd       <= plan_odd;
            end else if (row_end) begin
                active <= 1'b0;
            end
            if (ring_issue) begin
                beat <= beat_last ? {DM_BEAT_AW{1'b0}} : beat + 1'b1;
            end
        end
    end

endmodule
