module stn_hdr_ring_props #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 32,
    parameter MAX_HEIGHT       = 16,
    parameter PW               = 1
) (
    clk,
    rst_n,
    regs_geometry,
    src_valid,
    src_data,
    src_ctx,
    src_eol,
    src_flag,
    dst_ready
);

    `include "stn_hdr_defs.vh"

    localparam RINGS = 2;
    localparam ROWS = HDR_RING_ROWS;
    localparam HALF = HDR_HALF;
    localparam WORD_BEATS = HDR_WORD_BEATS;
    localparam BEAT_W = PIXELS_PER_CLOCK * PW;
    localparam ROW_BEATS = MAX_WIDTH / PIXELS_PER_CLOCK;
    localparam BEAT_AW = $clog2(ROW_BEATS);
    localparam ROW_WORDS = (ROW_BEATS + WORD_BEATS - 1) / WORD_BEATS;
    localparam WORD_AW = $clog2(ROW_WORDS);
    localparam WINDOW_ROWS = 2 * HALF + 1;
    localparam WINDOW_W = WINDOW_ROWS * BEAT_W;
    localparam REL_W = $clog2(HALF + 2);
    localparam SLOT_W = $clog2(ROWS);
    localparam [CNT_W-1:0] RING_ROWS = ROWS;
    localparam [SLOT_W-1:0] LAST_SLOT = ROWS - 1;
    localparam [CNT_W-1:0] TWO_ROWS = 2;

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire [RINGS-1:0] src_valid;
    input wire [RINGS*BEAT_W-1:0] src_data;
    input wire [RINGS-1:0] src_ctx;
    input wire [RINGS-1:0] src_eol;
    input wire [RINGS-1:0] src_flag;
    input wire dst_ready;

    function automatic [ROWS-1:0] one_hot;
        input [SLOT_W-1:0] index;
        begin
            one_hot = {{(ROWS - 1) {1'b0}}, 1'b1} << index;
        end
    endfunction

    function automatic [SLOT_W-1:0] next_slot;
        input [SLOT_W-1:0] index;
        begin
            next_slot = (index == LAST_SLOT) ? {SLOT_W{1'b0}} : index + 1'b1;
        end
    endfunction

    // Slot count rows after slot index, for -ROWS <= count < 2 * ROWS, without a division.
    function automatic [SLOT_W-1:0] add_slot;
        input [SLOT_W-1:0] index;
        input integer count;
        reg [SLOT_W+2:0] sum;
        begin
            sum = index + ROWS + count;
            if (sum >= 2 * ROWS) begin
                sum = sum - ROWS;
            end
            if (sum >= 2 * ROWS) begin
                sum = sum - ROWS;
            end
            if (sum >= ROWS) begin
                sum = sum - ROWS;
            end
            add_slot = sum[SLOT_W-1:0];
        end
    endfunction

    // Rows from slot first to slot index.
    function automatic [SLOT_W:0] age;
        input [SLOT_W-1:0] index;
        input [SLOT_W-1:0] first;
        begin
            age = (index >= first) ? index - first : index + ROWS - first;
        end
    endfunction

    // Slots of the rows from top rows above to below rows under the one in slot center.
    function automatic [ROWS-1:0] span;
        input [SLOT_W-1:0] center;
        input integer top;
        input integer below;
        integer d;
        begin
            span = {ROWS{1'b0}};
            for (d = -HALF; d <= HALF; d = d + 1) begin
                if ((-d <= top) && (d <= below)) begin
                    span = span | one_hot(add_slot(center, d));
                end
            end
        end
    endfunction

    // Slots of count rows from slot first on.
    function automatic [ROWS-1:0] run;
        input [SLOT_W-1:0] first;
        input [CNT_W-1:0] count;
        integer k;
        begin
            for (k = 0; k < ROWS; k = k + 1) begin
                run[k] = (age(k, first) < count);
            end
        end
    endfunction

    // GEOMETRY
    wire [WIDTH_W-1:0] width0 = regs_geometry[0+:WIDTH_W];
    wire [HEIGHT_W-1:0] height0 = regs_geometry[WIDTH_W+:HEIGHT_W];
    wire [WIDTH_W-1:0] width1 = regs_geometry[GEOMETRY_W+:WIDTH_W];
    wire [HEIGHT_W-1:0] height1 = regs_geometry[GEOMETRY_W+WIDTH_W+:HEIGHT_W];

    // SHARED READ CONTROLS
    wire [RINGS*CNT_W-1:0] rows_done;
    wire [RINGS*ROWS-1:0] row_ctx;
    wire [RINGS*ROWS-1:0] row_flag;
    wire [RINGS-1:0] ring_ready;
    wire [RINGS*WINDOW_W-1:0] ring_data;
    wire [ROWS-1:0] sched_rd_req;
    wire [WORD_AW-1:0] sched_rd_addr;
    wire sched_word_start;
    wire [WINDOW_ROWS*ROWS-1:0] sched_sel;
    wire [REL_W-1:0] sched_release;
    wire ring_alloc;
    wire ring_issue;
    wire ring_valid;
    wire ring_ctx;
    wire ring_sof;
    wire ring_sol;
    wire ring_eol;
    wire ring_eof;
    wire [RINGS-1:0] ring_flag;
    wire ring_odd;

    // RESET
    reg started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // SHARED ROW COUNTS
    // Rows started as a center and released, each with the slot of the next such row.
    reg [CNT_W-1:0] center_count;
    reg [CNT_W-1:0] release_count;
    reg [SLOT_W-1:0] center_slot;
    reg [SLOT_W-1:0] release_slot;
    reg [2:0] stream_top;
    reg [2:0] stream_below;
    reg [HEIGHT_W-1:0] frame_row;  // rows of the planned row's frame above it
    reg [ROWS-1:0] release_mask;
    reg [SLOT_W-1:0] release_walk;
    integer r;

    always @(*) begin
        release_mask = {ROWS{1'b0}};
        release_walk = release_slot;
        for (r = 0; r < HALF + 1; r = r + 1) begin
            if (r < sched_release) begin
                release_mask = release_mask | one_hot(release_walk);
                release_walk = next_slot(release_walk);
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            center_count  <= {CNT_W{1'b0}};
            release_count <= {CNT_W{1'b0}};
            center_slot   <= {SLOT_W{1'b0}};
            release_slot  <= {SLOT_W{1'b0}};
            stream_top    <= 3'd0;
            stream_below  <= 3'd0;
            frame_row     <= {HEIGHT_W{1'b0}};
        end else begin
            release_count <= release_count + sched_release;
            release_slot  <= release_walk;
            if (ring_alloc) begin
                center_count <= center_count + 1'b1;
                center_slot  <= next_slot(center_slot);
                stream_top   <= u_sched.plan_top;
                stream_below <= u_sched.plan_below;
                frame_row    <= u_sched.plan_last ? {HEIGHT_W{1'b0}} : frame_row + 1'b1;
            end
        end
    end

    // STORES
    // The harness keeps the context of the row written into each slot.
    genvar ring;
    generate
        for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
            wire valid = src_valid[ring];
            wire eol = src_eol[ring];
            wire accept = valid && ring_ready[ring];

            reg [CNT_W-1:0] alloc_count;
            reg [CNT_W-1:0] written_count;
            reg [SLOT_W-1:0] written_slot;
            reg [SLOT_W-1:0] done_slot;
            reg row_open;
            reg [BEAT_AW-1:0] row_beat;
            reg [ROWS-1:0] slot_ctx;
            reg [ROWS-1:0] complete_mask;

            stn_ring_store #(
                .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
                .MAX_WIDTH       (MAX_WIDTH),
                .ROWS            (ROWS),
                .HALF            (HALF),
                .PW              (PW),
                .WORD_BEATS      (WORD_BEATS),
                .EXT_ALLOC       (0)
            ) u_store (
                .clk             (clk),
                .rst_n           (rst_n),
                .src_valid       (valid),
                .ring_ready      (ring_ready[ring]),
                .src_data        (src_data[ring*BEAT_W+:BEAT_W]),
                .src_ctx         (src_ctx[ring]),
                .src_sof         (1'b0),
                .src_eol         (eol),
                .src_flag        (src_flag[ring]),
                .src_alloc       (1'b0),
                .ring_free       (),
                .rows_done       (rows_done[ring*CNT_W+:CNT_W]),
                .row_ctx         (row_ctx[ring*ROWS+:ROWS]),
                .row_flag        (row_flag[ring*ROWS+:ROWS]),
                .ring_issue      (ring_issue),
                .sched_rd_req    (sched_rd_req),
                .sched_rd_addr   (sched_rd_addr),
                .sched_word_start(sched_word_start),
                .sched_sel       (sched_sel),
                .sched_release   (sched_release),
                .ring_data       (ring_data[ring*WINDOW_W+:WINDOW_W])
            );

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    alloc_count   <= {CNT_W{1'b0}};
                    written_count <= {CNT_W{1'b0}};
                    written_slot  <= {SLOT_W{1'b0}};
                    done_slot     <= {SLOT_W{1'b0}};
                    row_open      <= 1'b0;
                    row_beat      <= {BEAT_AW{1'b0}};
                    slot_ctx      <= {ROWS{1'b0}};
                    complete_mask <= {ROWS{1'b0}};
                end else begin
                    alloc_count <= alloc_count + (accept && !row_open);
                    if (accept) begin
                        row_open <= !eol;
                        row_beat <= eol ? {BEAT_AW{1'b0}} : row_beat + 1'b1;
                    end
                    if (accept && eol) begin
                        written_count <= written_count + 1'b1;
                        written_slot  <= next_slot(written_slot);
                        slot_ctx[written_slot] <= src_ctx[ring];
                    end
                    if (u_store.row_complete) begin
                        done_slot <= next_slot(done_slot);
                    end
                    complete_mask <= (complete_mask & ~release_mask) |
                        ({ROWS{u_store.row_complete}} & u_store.wr_slot_s1);
                end
            end
        end
    endgenerate

    // SCHEDULE
    stn_ring_sched #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .ROWS            (ROWS),
        .HALF            (HALF),
        .WORD_BEATS      (WORD_BEATS),
        .RINGS           (RINGS)
    ) u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs_geometry   (regs_geometry),
        .rows_done       (rows_done),
        .row_ctx         (row_ctx[0+:ROWS]),
        .row_flag        (row_flag),
        .dst_free        (1'b1),
        .dst_ready       (dst_ready),
        .ring_alloc      (ring_alloc),
        .ring_issue      (ring_issue),
        .sched_rd_req    (sched_rd_req),
        .sched_rd_addr   (sched_rd_addr),
        .sched_word_start(sched_word_start),
        .sched_sel       (sched_sel),
        .sched_release   (sched_release),
        .ring_valid      (ring_valid),
        .ring_ctx        (ring_ctx),
        .ring_sof        (ring_sof),
        .ring_sol        (ring_sol),
        .ring_eol        (ring_eol),
        .ring_eof        (ring_eof),
        .ring_flag       (ring_flag),
        .ring_odd        (ring_odd)
    );

    // ENVIRONMENT
    // Row n carries the same context in both streams, as the pairing gives every pair H rows
    // in each ring. Only the context of a row's last beat is stored. Both contexts hold one legal geometry for the whole run, and no row is longer than
    // MAX_WIDTH.
    reg [NUM_CTX*GEOMETRY_W-1:0] geometry_q;
    wire [CNT_W-1:0] written0 = g_ring[0].written_count;
    wire [CNT_W-1:0] written1 = g_ring[1].written_count;
    wire [CNT_W-1:0] lead = written0 - written1;  // rows HG has written ahead of LG
    wire [CNT_W-1:0] lead_span = lead + RING_ROWS;

    always @(posedge clk) begin
        geometry_q <= regs_geometry;
    end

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
            if (g_ring[0].row_beat == ROW_BEATS - 1) begin
                assume (!src_valid[0] || src_eol[0]);
            end
            if (g_ring[1].row_beat == ROW_BEATS - 1) begin
                assume (!src_valid[1] || src_eol[1]);
            end
            if ((lead_span < RING_ROWS) && src_valid[0] && src_eol[0]) begin
                assume (src_ctx[0] == g_ring[1].slot_ctx[g_ring[0].written_slot]);
            end
            if ((lead_span > RING_ROWS) && src_valid[1] && src_eol[1]) begin
                assume (src_ctx[1] == g_ring[0].slot_ctx[g_ring[1].written_slot]);
            end
            if ((lead == 0) && ((src_valid & src_eol) == 2'b11)) begin
                assume (src_ctx[0] == src_ctx[1]);
            end
        end
    end

    // ASSERTIONS
    wire active = u_sched.active;
    wire [ROWS-1:0] read_rows = active ? u_sched.stream_mask : u_sched.plan_mask;
    wire [HEIGHT_W-1:0] frame_height = u_sched.frame_ctx ? height1 : height0;
    wire [CNT_W-1:0] held_center = center_count - release_count;
    wire [SLOT_W-1:0] last_center_slot = (center_slot == 0) ? LAST_SLOT : center_slot - 1'b1;
    wire [CNT_W-1:0] done0 = rows_done[0+:CNT_W];
    wire [CNT_W-1:0] done1 = rows_done[CNT_W+:CNT_W];
    integer s;

    generate
        for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_check
            wire [CNT_W-1:0] done = rows_done[ring*CNT_W+:CNT_W];
            wire [CNT_W-1:0] allocated = g_ring[ring].u_store.rows_alloc;
            wire [CNT_W-1:0] released = g_ring[ring].u_store.rows_released;
            wire [CNT_W-1:0] written = g_ring[ring].written_count;
            wire [CNT_W-1:0] rows_begun = written + g_ring[ring].row_open;
            wire [CNT_W-1:0] held_done = done - release_count;
            wire [CNT_W-1:0] open_written = written - done;
            wire [ROWS-1:0] ram_write = g_ring[ring].u_store.ram_wr_req;
            wire [ROWS-1:0] ram_read = g_ring[ring].u_store.ram_rd_req;
            wire [ROWS-1:0] complete_mask = g_ring[ring].complete_mask;
            wire [ROWS-1:0] slot_ctx = g_ring[ring].slot_ctx;
            integer k;

            always @(posedge clk) begin
                if (rst_n) begin
                    // occupancy
                    assert (allocated == g_ring[ring].alloc_count);
                    assert (released == release_count);
                    assert (done - released <= allocated - released);
                    assert (allocated - released <= RING_ROWS);
                    assert (g_ring[ring].u_store.free_q == (allocated - released < RING_ROWS));
                    assert (allocated == rows_begun);
                    assert (rows_begun - done <= TWO_ROWS);
                    assert (open_written == (g_ring[ring].u_store.row_complete ? 1 : 0));
                    assert (g_ring[ring].row_open == g_ring[ring].u_store.wr_row_open);
                    assert (center_count - release_count <= done - release_count);

                    // no read of a slot being written or released
                    if (active || ring_alloc) begin
                        assert ((read_rows & ~complete_mask) == {ROWS{1'b0}});
                        assert ((read_rows & ram_write) == {ROWS{1'b0}});
                    end
                    assert ((ram_read & ~complete_mask) == {ROWS{1'b0}});
                    assert ((ram_read & ram_write) == {ROWS{1'b0}});
                    assert ((ram_write & complete_mask) == {ROWS{1'b0}});

                    // slots of the counts
                    assert (g_ring[ring].written_slot <= LAST_SLOT);
                    assert (g_ring[ring].done_slot <= LAST_SLOT);
                    assert (g_ring[ring].done_slot == add_slot(release_slot, held_done[SLOT_W:0]));
                    assert (g_ring[ring].written_slot == add_slot(g_ring[ring].done_slot, open_written[1:0]));
                    assert (g_ring[ring].u_store.wr_slot == one_hot(g_ring[ring].written_slot));
                    if (g_ring[ring].u_store.row_complete) begin
                        assert (g_ring[ring].u_store.wr_slot_s1 == one_hot(g_ring[ring].done_slot));
                        assert (g_ring[ring].u_store.wr_ctx_s1 == slot_ctx[g_ring[ring].done_slot]);
                    end
                    assert (complete_mask == run(release_slot, held_done));

                    // contexts of the written rows
                    for (k = 0; k < ROWS; k = k + 1) begin
                        if (complete_mask[k]) begin
                            assert (g_ring[ring].u_store.row_ctx[k] == slot_ctx[k]);
                        end
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst_n) begin
            // both rings in lockstep
            assert (g_ring[0].u_store.rows_released == g_ring[1].u_store.rows_released);
            assert (lead_span <= 2 * ROWS);
            for (s = 0; s < ROWS; s = s + 1) begin
                if ((age(s, release_slot) < written0 - release_count) &&
                    (age(s, release_slot) < written1 - release_count)) begin
                    assert (g_ring[0].slot_ctx[s] == g_ring[1].slot_ctx[s]);
                end
            end

            // both rings read the same row, complete and of the same context
            if (active || ring_alloc) begin
                assert ((read_rows & ~(g_ring[0].complete_mask & g_ring[1].complete_mask)) == {ROWS{1'b0}});
                assert ((read_rows & (row_ctx[0+:ROWS] ^ row_ctx[ROWS+:ROWS])) == {ROWS{1'b0}});
            end

            // centers in stream order
            assert (u_sched.plan_center == center_count);
            assert (u_sched.plan_slot == one_hot(center_slot));
            if (ring_alloc) begin
                assert ((u_sched.plan_mask & one_hot(center_slot)) != {ROWS{1'b0}});
                assert (done0 - center_count > u_sched.plan_below);
                assert (done1 - center_count > u_sched.plan_below);
            end

            // schedule state that induction needs
            assert (u_sched.plan_top <= HALF);
            assert (center_slot <= LAST_SLOT);
            assert (release_slot <= LAST_SLOT);
            assert (center_slot == add_slot(release_slot, held_center[SLOT_W:0]));
            if (active) begin
                assert (release_count + u_sched.stream_release == center_count - u_sched.plan_top);
                assert (u_sched.stream_mask == span(last_center_slot, stream_top, stream_below));
                assert (done0 - center_count + 1'b1 > stream_below);
                assert (done1 - center_count + 1'b1 > stream_below);
                assert (stream_top <= HALF);
                assert (u_sched.stream_release == (u_sched.stream_last ? HALF + 1 :
                                                   (stream_top == HALF) ? 1 : 0));
                if (u_sched.stream_last) begin
                    assert (frame_row == 0);
                    assert (stream_top == HALF);
                end else begin
                    assert (frame_row != 0);
                    assert (stream_top == ((frame_row - 1'b1 < HALF) ? frame_row - 1'b1 : HALF));
                end
                assert (stream_below <= HALF);
            end else begin
                assert (release_count == center_count - u_sched.plan_top);
            end
            assert (u_sched.plan_first == (frame_row == 0));
            assert (u_sched.plan_odd == frame_row[0]);
            assert (u_sched.plan_top == ((frame_row < HALF) ? frame_row : HALF));
            if (u_sched.frame_ok) begin
                assert (frame_row < frame_height);
                assert (u_sched.plan_left == frame_height - 1'b1 - frame_row);
            end else begin
                assert (frame_row == 0);
                assert (!u_sched.plan_ok);
            end
            if (u_sched.plan_ok) begin
                assert (u_sched.plan_release == ((u_sched.plan_left == 0) ? HALF + 1 :
                                                 (u_sched.plan_top == HALF) ? 1 : 0));
                assert (u_sched.plan_below <= HALF);
                assert (u_sched.plan_mask == span(center_slot, u_sched.plan_top, u_sched.plan_below));
                assert (u_sched.plan_below == u_sched.below_now);
                assert (u_sched.plan_last == (u_sched.plan_left == 0));
            end
            if (u_sched.ready_q) begin
                assert (u_sched.plan_ok);
                assert (done0 - center_count > u_sched.plan_below);
                assert (done1 - center_count > u_sched.plan_below);
            end

            // reachability
            cover (src_valid[0] && !ring_ready[0]);
            cover (ring_issue && (g_ring[1].u_store.ram_wr_req != {ROWS{1'b0}}));
            cover (ring_alloc && (lead == 4));
            cover (sched_release != 0);
        end
    end

endmodule
