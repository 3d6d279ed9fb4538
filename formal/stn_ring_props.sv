module stn_ring_props #(
    parameter PIXELS_PER_CLOCK = 2,
    parameter MAX_WIDTH        = 16,
    parameter MAX_HEIGHT       = 16,
    parameter ROWS             = 5,
    parameter HALF             = 1,
    parameter LEAD             = HALF,
    parameter PW               = 1,
    parameter WORD_BEATS       = 1,
    parameter EXT_ALLOC        = 1
) (
    clk,
    rst_n,
    regs_geometry,
    src_valid,
    src_data,
    src_ctx,
    src_sof,
    src_eol,
    src_flag,
    src_alloc,
    dst_free,
    dst_ready
);

    `include "stn_consts.vh"

    localparam BEAT_W = PIXELS_PER_CLOCK * PW;
    localparam ROW_BEATS = MAX_WIDTH / PIXELS_PER_CLOCK;
    localparam BEAT_AW = $clog2(ROW_BEATS);
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam WINDOW_W = WINDOW_ROWS * BEAT_W;
    localparam SLOT_W = $clog2(ROWS);
    localparam [CNT_W-1:0] RING_ROWS = ROWS;
    localparam [SLOT_W-1:0] LAST_SLOT = ROWS - 1;
    localparam [CNT_W-1:0] TWO_ROWS = 2;

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire src_valid;
    input wire [BEAT_W-1:0] src_data;
    input wire src_ctx;
    input wire src_sof;
    input wire src_eol;
    input wire src_flag;
    input wire src_alloc;
    input wire dst_free;
    input wire dst_ready;

    wire ring_ready;
    wire ring_free;
    wire ring_alloc;
    wire ring_issue;
    wire ring_valid;
    wire [WINDOW_W-1:0] ring_data;
    wire ring_ctx;
    wire ring_sof;
    wire ring_sol;
    wire ring_eol;
    wire ring_eof;
    wire ring_flag;
    wire ring_odd;

    stn_ring #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (HALF),
        .LEAD            (LEAD),
        .PW              (PW),
        .WORD_BEATS      (WORD_BEATS),
        .EXT_ALLOC       (EXT_ALLOC)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_geometry(regs_geometry),
        .src_valid    (src_valid),
        .ring_ready   (ring_ready),
        .src_data     (src_data),
        .src_ctx      (src_ctx),
        .src_sof      (src_sof),
        .src_eol      (src_eol),
        .src_flag     (src_flag),
        .src_alloc    (src_alloc),
        .ring_free    (ring_free),
        .dst_free     (dst_free),
        .ring_alloc   (ring_alloc),
        .dst_ready    (dst_ready),
        .ring_issue   (ring_issue),
        .ring_valid   (ring_valid),
        .ring_data    (ring_data),
        .ring_ctx     (ring_ctx),
        .ring_sof     (ring_sof),
        .ring_sol     (ring_sol),
        .ring_eol     (ring_eol),
        .ring_eof     (ring_eof),
        .ring_flag    (ring_flag),
        .ring_odd     (ring_odd)
    );

    wire accept = src_valid && ring_ready;
    wire [ROWS-1:0] ram_write = u_dut.u_store.ram_wr_req;
    wire [ROWS-1:0] ram_read = u_dut.u_store.ram_rd_req;
    wire active = u_dut.u_sched.active;
    wire [ROWS-1:0] stream_mask = u_dut.u_sched.stream_mask;
    wire [ROWS-1:0] plan_mask = u_dut.u_sched.plan_mask;
    wire [CNT_W-1:0] done = u_dut.u_store.rows_done;
    wire [CNT_W-1:0] released = u_dut.u_store.rows_released;
    wire [CNT_W-1:0] allocated = u_dut.u_store.rows_alloc;
    wire [2:0] release_now = u_dut.u_sched.sched_release;

    function [ROWS-1:0] one_hot;
        input [SLOT_W-1:0] index;
        begin
            one_hot = {{(ROWS - 1) {1'b0}}, 1'b1} << index;
        end
    endfunction

    function [SLOT_W-1:0] next_slot;
        input [SLOT_W-1:0] index;
        begin
            next_slot = (index == LAST_SLOT) ? {SLOT_W{1'b0}} : index + 1'b1;
        end
    endfunction

    // Slots of the rows from top rows above to below rows under the one in slot center.
    function [ROWS-1:0] span;
        input [SLOT_W-1:0] center;
        input integer top;
        input integer below;
        integer d;
        begin
            span = {ROWS{1'b0}};
            for (d = -HALF; d <= HALF; d = d + 1) begin
                if ((-d <= top) && (d <= below)) begin
                    span = span | one_hot((center + d + ROWS) % ROWS);
                end
            end
        end
    endfunction

    // Slots of count rows from slot first on.
    function [ROWS-1:0] run;
        input [SLOT_W-1:0] first;
        input [CNT_W-1:0] count;
        integer k;
        begin
            run = {ROWS{1'b0}};
            for (k = 0; k < ROWS; k = k + 1) begin
                if (k < count) begin
                    run = run | one_hot((first + k) % ROWS);
                end
            end
        end
    endfunction

    // RESET
    reg started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // ROW COUNTS
    // Rows allocated, written (last beat accepted), centered and released, each with the
    // slot of the next such row.
    reg [CNT_W-1:0] alloc_count;
    reg [CNT_W-1:0] written_count;
    reg [CNT_W-1:0] center_count;
    reg [CNT_W-1:0] release_count;
    reg [SLOT_W-1:0] written_slot;
    reg [SLOT_W-1:0] center_slot;
    reg [SLOT_W-1:0] release_slot;
    reg [SLOT_W-1:0] done_slot;
    reg row_open;
    reg [BEAT_AW-1:0] row_beat;
    reg [2:0] stream_top;
    reg [2:0] stream_below;
    reg [HEIGHT_W-1:0] frame_row;  // rows of the planned row's frame above it

    wire alloc_now = (EXT_ALLOC != 0) ? src_alloc : (accept && !row_open);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alloc_count   <= {CNT_W{1'b0}};
            written_count <= {CNT_W{1'b0}};
            center_count  <= {CNT_W{1'b0}};
            release_count <= {CNT_W{1'b0}};
            written_slot  <= {SLOT_W{1'b0}};
            center_slot   <= {SLOT_W{1'b0}};
            done_slot     <= {SLOT_W{1'b0}};
            stream_top    <= 3'd0;
            stream_below  <= 3'd0;
            frame_row     <= {HEIGHT_W{1'b0}};
            row_open      <= 1'b0;
            row_beat      <= {BEAT_AW{1'b0}};
        end else begin
            alloc_count   <= alloc_count + alloc_now;
            release_count <= release_count + release_now;
            if (accept) begin
                row_open <= !src_eol;
                row_beat <= src_eol ? {BEAT_AW{1'b0}} : row_beat + 1'b1;
            end
            if (accept && src_eol) begin
                written_count <= written_count + 1'b1;
                written_slot  <= next_slot(written_slot);
            end
            if (ring_alloc) begin
                center_count <= center_count + 1'b1;
                center_slot  <= next_slot(center_slot);
                stream_top   <= u_dut.u_sched.plan_top;
                stream_below <= u_dut.u_sched.plan_below;
                frame_row    <= u_dut.u_sched.plan_last ? {HEIGHT_W{1'b0}} : frame_row + 1'b1;
            end
            if (u_dut.u_store.row_complete) begin
                done_slot <= next_slot(done_slot);
            end
        end
    end

    // COMPLETE ROWS
    // Slots that hold a complete row not yet released, and the slots released this clock.
    reg [ROWS-1:0] complete_mask;
    reg [ROWS-1:0] release_mask;
    reg [SLOT_W-1:0] release_walk;
    integer r;

    always @(*) begin
        release_mask = {ROWS{1'b0}};
        release_walk = release_slot;
        for (r = 0; r < HALF + 1; r = r + 1) begin
            if (r < release_now) begin
                release_mask = release_mask | one_hot(release_walk);
                release_walk = next_slot(release_walk);
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            complete_mask <= {ROWS{1'b0}};
            release_slot  <= {SLOT_W{1'b0}};
        end else begin
            complete_mask <= (complete_mask & ~release_mask) |
                ({ROWS{u_dut.u_store.row_complete}} & u_dut.u_store.wr_slot_s1);
            release_slot <= release_walk;
        end
    end

    // ENVIRONMENT
    // Both contexts hold one legal geometry for the whole run. A producer with external
    // allocation allocates only while the ring has a free row and writes only rows it has
    // allocated. No row is longer than MAX_WIDTH.
    wire [WIDTH_W-1:0] width0 = regs_geometry[0+:WIDTH_W];
    wire [HEIGHT_W-1:0] height0 = regs_geometry[WIDTH_W+:HEIGHT_W];
    wire [WIDTH_W-1:0] width1 = regs_geometry[GEOMETRY_W+:WIDTH_W];
    wire [HEIGHT_W-1:0] height1 = regs_geometry[GEOMETRY_W+WIDTH_W+:HEIGHT_W];
    reg [NUM_CTX*GEOMETRY_W-1:0] geometry_q;

    always @(posedge clk) begin
        geometry_q <= regs_geometry;
    end

    wire [CNT_W-1:0] rows_begun = written_count + row_open;

    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
        assume ((width0 >= MIN_WIDTH) && (width0 <= MAX_WIDTH) && (width0 % 4 == 0));
        assume ((width1 >= MIN_WIDTH) && (width1 <= MAX_WIDTH) && (width1 % 4 == 0));
        assume ((height0 >= MIN_HEIGHT) && (height0 <= MAX_HEIGHT) && (height0 % 2 == 0));
        assume ((height1 >= MIN_HEIGHT) && (height1 <= MAX_HEIGHT) && (height1 % 2 == 0));
        if (started) begin
            assume (regs_geometry == geometry_q);
        end
        if (rst_n) begin
            if (row_beat == ROW_BEATS - 1) begin
                assume (!src_valid || src_eol);
            end
            if (EXT_ALLOC != 0) begin
                if (src_alloc) begin
                    assume (ring_free);
                end
                if (src_valid && !row_open) begin
                    assume (alloc_count != written_count);
                end
            end
        end
    end

    // ASSERTIONS
    wire [ROWS-1:0] read_rows = active ? stream_mask : plan_mask;
    wire [CNT_W-1:0] held_done = done - release_count;
    wire [HEIGHT_W-1:0] frame_height = u_dut.u_sched.frame_ctx ? height1 : height0;
    wire [CNT_W-1:0] held_center = center_count - release_count;
    wire [CNT_W-1:0] open_written = written_count - done;
    wire [SLOT_W-1:0] last_center_slot = (center_slot == 0) ? LAST_SLOT : center_slot - 1'b1;

    always @(posedge clk) begin
        if (rst_n) begin
            // counts
            assert (allocated == alloc_count);
            assert (released == release_count);
            assert (done - release_count <= RING_ROWS);
            assert (allocated - release_count <= RING_ROWS);
            assert (done - release_count <= allocated - release_count);
            assert (center_count - release_count <= RING_ROWS);
            assert (done - center_count <= RING_ROWS);
            assert (rows_begun - done <= TWO_ROWS);
            assert (open_written == (u_dut.u_store.row_complete ? 1 : 0));
            assert (row_open == u_dut.u_store.wr_row_open);
            assert (allocated - rows_begun <= RING_ROWS);

            // window rows are complete and never written
            if (active || ring_alloc) begin
                assert ((read_rows & ~complete_mask) == {ROWS{1'b0}});
                assert ((read_rows & ram_write) == {ROWS{1'b0}});
            end
            assert ((ram_read & ram_write) == {ROWS{1'b0}});
            assert ((ram_write & complete_mask) == {ROWS{1'b0}});

            // centers in stream order
            assert (u_dut.u_sched.plan_center == center_count);
            assert (u_dut.u_sched.plan_slot == one_hot(center_slot));
            if (ring_alloc) begin
                assert ((plan_mask & one_hot(center_slot)) != {ROWS{1'b0}});
                assert (done - center_count > u_dut.u_sched.plan_below);
                assert (done - center_count > u_dut.u_sched.plan_lead);
            end

            // schedule state that induction needs
            assert (u_dut.u_sched.plan_top <= HALF);
            assert (written_slot <= LAST_SLOT);
            assert (center_slot <= LAST_SLOT);
            assert (release_slot <= LAST_SLOT);
            assert (done_slot <= LAST_SLOT);
            assert (done_slot == (release_slot + held_done) % ROWS);
            assert (center_slot == (release_slot + held_center) % ROWS);
            assert (written_slot == (done_slot + open_written) % ROWS);
            assert (u_dut.u_store.wr_slot == one_hot(written_slot));
            if (u_dut.u_store.row_complete) begin
                assert (u_dut.u_store.wr_slot_s1 == one_hot(done_slot));
            end
            assert (complete_mask == run(release_slot, done - release_count));
            if (active) begin
                assert (released + u_dut.u_sched.stream_release == center_count - u_dut.u_sched.plan_top);
                assert (stream_mask == span(last_center_slot, stream_top, stream_below));
                assert (done - center_count + 1'b1 > stream_below);
                assert (stream_top <= HALF);
                assert (u_dut.u_sched.stream_release == (u_dut.u_sched.stream_last ? HALF + 1 :
                                                         (stream_top == HALF) ? 1 : 0));
                if (u_dut.u_sched.stream_last) begin
                    assert (frame_row == 0);
                    assert (stream_top == HALF);
                end else begin
                    assert (frame_row != 0);
                    assert (stream_top == ((frame_row - 1'b1 < HALF) ? frame_row - 1'b1 : HALF));
                end
                assert (stream_below <= HALF);
            end else begin
                assert (released == center_count - u_dut.u_sched.plan_top);
            end
            assert (u_dut.u_sched.plan_first == (frame_row == 0));
            assert (u_dut.u_sched.plan_odd == frame_row[0]);
            assert (u_dut.u_sched.plan_top == ((frame_row < HALF) ? frame_row : HALF));
            if (u_dut.u_sched.frame_ok) begin
                assert (frame_row < frame_height);
                assert (u_dut.u_sched.plan_left == frame_height - 1'b1 - frame_row);
            end else begin
                assert (frame_row == 0);
                assert (!u_dut.u_sched.plan_ok);
            end
            if (u_dut.u_sched.plan_ok) begin
                assert (u_dut.u_sched.plan_release == ((u_dut.u_sched.plan_left == 0) ? HALF + 1 :
                                                       (u_dut.u_sched.plan_top == HALF) ? 1 : 0));
                assert (u_dut.u_sched.plan_below <= HALF);
                assert (plan_mask == span(center_slot, u_dut.u_sched.plan_top, u_dut.u_sched.plan_below));
                assert (u_dut.u_sched.plan_below == u_dut.u_sched.below_now);
                assert (u_dut.u_sched.plan_last == (u_dut.u_sched.plan_left == 0));
                assert (u_dut.u_sched.plan_lead == ((u_dut.u_sched.plan_left >= LEAD) ? LEAD :
                                                    u_dut.u_sched.plan_left));
            end
            if (u_dut.u_sched.ready_q) begin
                assert (u_dut.u_sched.plan_ok);
                assert (done - center_count > u_dut.u_sched.plan_below);
                assert (done - center_count > u_dut.u_sched.plan_lead);
            end

            // reachability
            cover (ring_alloc && (allocated - release_count == RING_ROWS));
            cover (ring_issue && (ram_write != {ROWS{1'b0}}));
            cover (release_now == HALF + 1);
        end
    end

endmodule
