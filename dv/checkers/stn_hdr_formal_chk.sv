// Concurrent forms of the HDR merge proofs in formal/, bound to the same units.

// The checkers share one file, next to the proofs they mirror.
/* verilator lint_off DECLFILENAME */

// OUTPUT FIFO UNDER CREDITS
module stn_hdr_formal_fifo_chk #(
    parameter DATA_W  = 32,
    parameter DEPTH   = 40,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_reserve,
    input wire               in_credit,
    input wire               in_valid,
    input wire               out_valid,
    input wire               out_ready,
    input wire [LEVEL_W-1:0] level,
    input wire [LEVEL_W-1:0] free_count
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam COUNT_W = LEVEL_W + 1;
    localparam [COUNT_W-1:0] ALL = DEPTH[COUNT_W-1:0];
    localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

    wire pop = out_valid && out_ready;

    // BEATS IN FLIGHT
    reg [COUNT_W-1:0] flight;
    reg running;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flight  <= {COUNT_W{1'b0}};
            running <= 1'b0;
        end else begin
            flight  <= flight + {{(COUNT_W - 1) {1'b0}}, in_reserve} - {{(COUNT_W - 1) {1'b0}}, in_valid};
            running <= 1'b1;
        end
    end

    // ENVIRONMENT OF THE PROOF
    a_reserve_credit :
    assert property (@(posedge clk) disable iff (!rst_n) in_reserve |-> in_credit)
    else $error("output entry reserved without a credit");

    a_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (flight != {COUNT_W{1'b0}}))
    else $error("beat written into the output FIFO that was never issued");

    // ACCOUNTING
    a_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, free_count} + {1'b0, level} + flight == ALL)
    else $error("free %0d + filled %0d + in flight %0d is not %0d", $sampled(free_count), $sampled(level),
                $sampled(flight), DEPTH);

    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n) level <= FULL)
    else $error("output FIFO level %0d above its depth", $sampled(level));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) (level == FULL) |-> !in_valid)
    else $error("beat written into a full output FIFO");

    a_credit_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        running |-> (in_credit == (free_count != {LEVEL_W{1'b0}})))
    else $error("output credit does not follow the free count");

    c_no_credit :
    cover property (@(posedge clk) disable iff (!rst_n) running && !in_credit);

    c_full :
    cover property (@(posedge clk) disable iff (!rst_n) level == FULL);

    /* verilator lint_on SYNCASYNCNET */

endmodule

// PAIRING
module stn_hdr_formal_pair_chk (
    clk,
    rst_n,
    pair_window,
    ctx_height,
    snap_take,
    pair_grant,
    pair_grant_ctx,
    pair_expire,
    pair_waiting,
    pair_ctx_open,
    sof_req,
    sof_ack,
    sof_drop,
    sof_skip,
    sof_ctx,
    frame_end,
    ing_valid,
    ring_ready,
    ing_ctx,
    ing_eol,
    ing_eof,
    out_frame_done,
    out_done_ctx,
    stream_silent,
    pair_state,
    pair_members,
    pair_opening,
    pair_missed,
    stream_owed,
    stream_silent_fire
);

    `include "stn_hdr_consts.vh"

    localparam PW_W = HDR_PAIR_WINDOW_W;
    localparam WAIT_W = 4;
    localparam ANSWER_BOUND = 4;
    localparam LATE_ROWS = 3;
    localparam [1:0] P_IDLE = 2'd0;
    localparam [1:0] P_CTX = 2'd2;
    localparam [1:0] P_WINDOW = 2'd3;

    // Streams are vectors with HG in bit 0 and LG in bit 1.
    input wire clk;
    input wire rst_n;
    input wire [PW_W-1:0] pair_window;
    input wire [NUM_CTX*HEIGHT_W-1:0] ctx_height;
    input wire snap_take;
    input wire pair_grant;
    input wire pair_grant_ctx;
    input wire [1:0] pair_expire;
    input wire pair_waiting;
    input wire [NUM_CTX-1:0] pair_ctx_open;
    input wire [1:0] sof_req;
    input wire [1:0] sof_ack;
    input wire [1:0] sof_drop;
    input wire [1:0] sof_skip;
    input wire [1:0] sof_ctx;
    input wire [1:0] frame_end;
    input wire [1:0] ing_valid;
    input wire [1:0] ring_ready;
    input wire [1:0] ing_ctx;
    input wire [1:0] ing_eol;
    input wire [1:0] ing_eof;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire [1:0] stream_silent;
    input wire [1:0] pair_state;
    input wire [1:0] pair_members;
    input wire [1:0] pair_opening;
    input wire [1:0] pair_missed;
    input wire [1:0] stream_owed;
    input wire [1:0] stream_silent_fire;

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    wire [1:0] grant_ack = sof_ack & ~sof_drop & ~sof_skip;
    wire [1:0] beat = ing_valid & ring_ready;
    wire [1:0] row_end = beat & ing_eol;
    wire [1:0] frame_last = beat & ing_eof;

    // CONTEXTS FROM THE GRANTS
    reg [NUM_CTX-1:0] ctx_open_q;
    reg [NUM_CTX-1:0] loaded_q;
    reg [1:0] in_flight_q;
    reg next_q;
    reg newest_q;
    reg grant_q;
    reg grant_ctx_q;
    reg running_q;
    reg [NUM_CTX*HEIGHT_W-1:0] height_q;
    reg [PW_W-1:0] window_q;
    reg [PW_W-1:0] window_age;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx_open_q  <= {NUM_CTX{1'b0}};
            loaded_q    <= {NUM_CTX{1'b0}};
            in_flight_q <= 2'd0;
            next_q      <= 1'b0;
            newest_q    <= 1'b0;
            grant_q     <= 1'b0;
            grant_ctx_q <= 1'b0;
            running_q   <= 1'b0;
            height_q    <= {(NUM_CTX * HEIGHT_W) {1'b0}};
            window_q    <= {PW_W{1'b0}};
            window_age  <= {PW_W{1'b0}};
        end else begin
            in_flight_q <= in_flight_q + {1'b0, pair_grant} - {1'b0, out_frame_done};
            if (pair_grant) begin
                ctx_open_q[pair_grant_ctx] <= 1'b1;
                loaded_q[pair_grant_ctx]   <= 1'b1;
                next_q                     <= !pair_grant_ctx;
                newest_q                   <= pair_grant_ctx;
            end
            if (out_frame_done) begin
                ctx_open_q[out_done_ctx] <= 1'b0;
            end
            grant_q     <= pair_grant;
            grant_ctx_q <= pair_grant_ctx;
            running_q   <= 1'b1;
            height_q    <= ctx_height;
            window_q    <= pair_window;
            window_age  <= (pair_state == P_WINDOW) ? window_age + 1'b1 : {PW_W{1'b0}};
        end
    end

    wire window_open = (pair_state != P_WINDOW) || (window_age <= pair_window);
    wire ctx_wait = (pair_state == P_CTX) && ctx_open_q[next_q];
    wire [1:0] stalled = {2{ctx_wait}} | stream_owed | stream_silent_fire | ({2{pair_waiting}} & pair_members);

    // PER STREAM
    reg [1:0] req_q;
    reg [1:0] ack_q;
    reg [1:0] silent_q;
    reg [1:0] owe_q;
    reg [1:0] absent_q;
    reg [1:0] absent_seen_q;
    reg [1:0] rose_q;
    reg [1:0] finished_q[0:NUM_CTX-1];
    reg [1:0] open_count[0:1];
    reg open_first[0:1];
    reg open_second[0:1];
    reg [HEIGHT_W-1:0] rows_q[0:1];
    reg [WAIT_W-1:0] wait_q[0:1];

    wire [1:0] rise = sof_req & ~req_q;
    wire [1:0] pad_pulse = frame_end & ~silent_q;
    wire [1:0] opens = grant_ack | pad_pulse;

    integer s;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            req_q         <= 2'b00;
            ack_q         <= 2'b00;
            silent_q      <= 2'b00;
            owe_q         <= 2'b00;
            absent_q      <= 2'b00;
            absent_seen_q <= 2'b00;
            rose_q        <= 2'b00;
            for (s = 0; s < NUM_CTX; s = s + 1) begin
                finished_q[s] <= 2'b00;
            end
            for (s = 0; s < 2; s = s + 1) begin
                open_count[s]  <= 2'd0;
                open_first[s]  <= 1'b0;
                open_second[s] <= 1'b0;
                rows_q[s]      <= {HEIGHT_W{1'b0}};
                wait_q[s]      <= {WAIT_W{1'b0}};
            end
        end else begin
            req_q    <= sof_req;
            ack_q    <= sof_ack;
            silent_q <= stream_silent;
            owe_q    <= (owe_q | pair_expire) & ~pad_pulse;
            if (pair_grant) begin
                absent_q <= 2'b00;
                finished_q[pair_grant_ctx] <= 2'b00;
            end else begin
                absent_q <= absent_q | pair_expire;
            end
            absent_seen_q <= (absent_seen_q | (absent_q & sof_req)) & ~sof_ack;
            rose_q <= snap_take ? 2'b00 : rose_q | (rise & {2{window_open}});

            for (s = 0; s < 2; s = s + 1) begin
                open_count[s] <= open_count[s] + {1'b0, opens[s]} - {1'b0, frame_last[s]};
                if (frame_last[s]) begin
                    open_first[s] <= open_second[s];
                    finished_q[open_first[s]][s] <= 1'b1;
                end
                if (opens[s]) begin
                    if (open_count[s] == {1'b0, frame_last[s]}) begin
                        open_first[s] <= sof_ctx[s];
                    end else begin
                        open_second[s] <= sof_ctx[s];
                    end
                end

                if (pair_grant) begin
                    rows_q[s] <= {HEIGHT_W{1'b0}};
                end else if (row_end[s] && (ing_ctx[s] == newest_q)) begin
                    rows_q[s] <= rows_q[s] + 1'b1;
                end

                if (!sof_req[s] || sof_ack[s]) begin
                    wait_q[s] <= {WAIT_W{1'b0}};
                end else if (!stalled[s] && (wait_q[s] != {WAIT_W{1'b1}})) begin
                    wait_q[s] <= wait_q[s] + 1'b1;
                end
            end
        end
    end

    genvar g;
    generate
        for (g = 0; g < 2; g = g + 1) begin : g_stream
            localparam string NAME = (g == 0) ? "HG" : "LG";

            wire [WAIT_W-1:0] wait_now = wait_q[g];
            wire [HEIGHT_W-1:0] other_rows = rows_q[1-g];

            // ENVIRONMENT OF THE PROOF
            a_req_held :
            assert property (@(posedge clk) disable iff (!rst_n) sof_req[g] && !sof_ack[g] |=> sof_req[g])
            else $error("%s frame-start request withdrawn before its answer", NAME);

            a_req_gap :
            assert property (@(posedge clk) disable iff (!rst_n) sof_ack[g] |=> !sof_req[g])
            else $error("%s frame-start request high in the clock after its answer", NAME);

            a_beat_open :
            assert property (@(posedge clk) disable iff (!rst_n)
                ing_valid[g] |-> (open_count[g] != 2'd0) && (ing_ctx[g] == open_first[g]))
            else $error("%s beat of context %0d outside its oldest open frame", NAME, $sampled(ing_ctx[g]));

            a_eof_eol :
            assert property (@(posedge clk) disable iff (!rst_n) ing_valid[g] && ing_eof[g] |-> ing_eol[g])
            else $error("%s frame end without a row end", NAME);

            a_late_rows :
            assert property (@(posedge clk) disable iff (!rst_n)
                (open_count[g] != 2'd0) && (open_first[g] != newest_q) |-> (rows_q[1-g] <= LATE_ROWS))
            else $error("%s still writes an older frame while the other stream has %0d rows of the newest pair",
                        NAME, $sampled(other_rows));

            // ANSWERS
            a_ack_req :
            assert property (@(posedge clk) disable iff (!rst_n) sof_ack[g] |-> sof_req[g])
            else $error("%s answer without a request", NAME);

            a_ack_kind :
            assert property (@(posedge clk) disable iff (!rst_n)
                (sof_drop[g] || sof_skip[g]) |-> sof_ack[g] && !(sof_drop[g] && sof_skip[g]))
            else $error("%s drop or skip without an answer, or both", NAME);

            a_answer_bound :
            assert property (@(posedge clk) disable iff (!rst_n) wait_q[g] <= ANSWER_BOUND)
            else $error("%s request unanswered after %0d counted clocks", NAME, $sampled(wait_now));

            // OWED FRAMES
            a_grant_owed :
            assert property (@(posedge clk) disable iff (!rst_n) grant_ack[g] |-> !owe_q[g])
            else $error("%s granted a pair while it owes a padded frame", NAME);

            a_opener_owed :
            assert property (@(posedge clk) disable iff (!rst_n) snap_take && pair_opening[g] |-> !stream_owed[g])
            else $error("%s opened a pair while it owes a padded frame", NAME);

            // PAIR_MISSED
            a_missed_absent :
            assert property (@(posedge clk) disable iff (!rst_n)
                pair_missed[g] |-> !pair_members[g] && !rose_q[g] && !(rise[g] && window_open))
            else $error("%s reported absent from a pair whose window it joined", NAME);

            a_skip_absent :
            assert property (@(posedge clk) disable iff (!rst_n) sof_skip[g] |-> absent_q[g] || absent_seen_q[g])
            else $error("%s frame skipped without being absent from the newest pair", NAME);

            c_missed :
            cover property (@(posedge clk) disable iff (!rst_n) pair_missed[g]);
        end
    endgenerate

    c_long_answer :
    cover property (@(posedge clk) disable iff (!rst_n)
        (sof_ack[0] && (wait_q[0] >= 3)) || (sof_ack[1] && (wait_q[1] >= 3)));

    // ENVIRONMENT OF THE PROOF, CONTEXTS
    a_close_finished :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_frame_done |-> ctx_open_q[out_done_ctx] && (finished_q[out_done_ctx] == 2'b11))
    else $error("context %0d closed before both streams ended their frames of it", $sampled(out_done_ctx));

    genvar c;
    generate
        for (c = 0; c < NUM_CTX; c = c + 1) begin : g_ctx
            wire [HEIGHT_W-1:0] height = ctx_height[c*HEIGHT_W+:HEIGHT_W];

            a_height_legal :
            assert property (@(posedge clk) disable iff (!rst_n)
                loaded_q[c] |-> (height >= MIN_HEIGHT) && !height[0])
            else $error("context %0d holds the illegal height %0d", c, $sampled(height));

            a_height_load :
            assert property (@(posedge clk) disable iff (!rst_n)
                running_q && !(grant_q && (grant_ctx_q == c)) |-> (height == height_q[c*HEIGHT_W+:HEIGHT_W]))
            else $error("context %0d height changed without a grant", c);
        end
    endgenerate

    // CONTEXTS
    a_grant_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        pair_grant |-> (pair_grant_ctx == next_q) && !ctx_open_q[pair_grant_ctx])
    else $error("pair granted context %0d out of turn or while open", $sampled(pair_grant_ctx));

    a_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) (in_flight_q <= NUM_CTX) && (pair_ctx_open == ctx_open_q))
    else $error("%0d pairs hold contexts", $sampled(in_flight_q));

    // WINDOW
    a_window_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pair_state == P_WINDOW) && (window_age != {PW_W{1'b0}}) |-> (window_age <= window_q))
    else $error("pair still waits for its partner at n = %0d, PAIR_WINDOW %0d", $sampled(window_age),
                $sampled(window_q));

    c_window_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        (pair_state == P_WINDOW) && (window_age == pair_window) && (pair_window != {PW_W{1'b0}}));

    /* verilator lint_on SYNCASYNCNET */

endmodule

// ROW RINGS IN LOCKSTEP
module stn_hdr_formal_ring_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096
) (
    clk,
    rst_n,
    regs_geometry,
    ing_valid,
    ring_ready,
    ing_ctx,
    ing_eol,
    rows_alloc,
    rows_done,
    rows_released,
    row_ctx,
    ram_write,
    ram_read,
    ring_alloc,
    sched_release,
    active,
    stream_mask,
    plan_mask,
    stream_ctx
);

    `include "stn_hdr_defs.vh"

    localparam ROWS = HDR_RING_ROWS;
    localparam REL_W = $clog2(HDR_HALF + 2);
    localparam [CNT_W-1:0] RING_ROWS = ROWS[CNT_W-1:0];

    // Rings are vectors with HG in the low part and LG in the high part.
    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire [1:0] ing_valid;
    input wire [1:0] ring_ready;
    input wire [1:0] ing_ctx;
    input wire [1:0] ing_eol;
    input wire [2*CNT_W-1:0] rows_alloc;
    input wire [2*CNT_W-1:0] rows_done;
    input wire [2*CNT_W-1:0] rows_released;
    input wire [2*ROWS-1:0] row_ctx;
    input wire [2*ROWS-1:0] ram_write;
    input wire [2*ROWS-1:0] ram_read;
    input wire ring_alloc;
    input wire [REL_W-1:0] sched_release;
    input wire active;
    input wire [ROWS-1:0] stream_mask;
    input wire [ROWS-1:0] plan_mask;
    input wire stream_ctx;

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    function automatic int frame_height(input logic ctx);
        return int'(regs_geometry[int'(ctx)*GEOMETRY_W+WIDTH_W+:HEIGHT_W]);
    endfunction

    // Slot of the oldest row held, shared by both rings
    int release_slot;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            release_slot <= 0;
        end else begin
            release_slot <= (release_slot + int'(sched_release)) % ROWS;
        end
    end

    wire [ROWS-1:0] read_rows = active ? stream_mask : plan_mask;
    wire [1:0] row_end = ing_valid & ring_ready & ing_eol;

    // Rows written by each stream and the context of each, by row number
    localparam ROW_LOG = 256;

    int written[0:1];
    logic row_log_ctx[0:1][0:ROW_LOG-1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            written[0] <= 0;
            written[1] <= 0;
        end else begin
            for (int r = 0; r < 2; r++) begin
                if (row_end[r]) begin
                    row_log_ctx[r][written[r]%ROW_LOG] <= ing_ctx[r];
                    written[r] <= written[r] + 1;
                end
            end
        end
    end

    genvar ring;
    generate
        for (ring = 0; ring < 2; ring = ring + 1) begin : g_ring
            localparam string NAME = (ring == 0) ? "HG" : "LG";

            wire [CNT_W-1:0] allocated = rows_alloc[ring*CNT_W+:CNT_W];
            wire [CNT_W-1:0] done = rows_done[ring*CNT_W+:CNT_W];
            wire [CNT_W-1:0] released = rows_released[ring*CNT_W+:CNT_W];
            wire [CNT_W-1:0] held = allocated - released;
            wire [CNT_W-1:0] complete = done - released;
            wire [ROWS-1:0] ctx = row_ctx[ring*ROWS+:ROWS];
            wire [ROWS-1:0] write = ram_write[ring*ROWS+:ROWS];
            wire [ROWS-1:0] read = ram_read[ring*ROWS+:ROWS];
            logic [ROWS-1:0] complete_mask;

            always @* begin
                for (int s = 0; s < ROWS; s++) begin
                    complete_mask[s] = ((s - release_slot + ROWS) % ROWS) < int'(complete);
                end
            end

            // Frames of the stream, contexts in turn from context 0
            logic frame_ctx;
            int frame_row;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    frame_ctx <= 1'b0;
                    frame_row <= 0;
                end else if (row_end[ring]) begin
                    if (frame_row == frame_height(frame_ctx) - 1) begin
                        frame_ctx <= !frame_ctx;
                        frame_row <= 0;
                    end else begin
                        frame_row <= frame_row + 1;
                    end
                end
            end

            // ENVIRONMENT OF THE PROOF
            // Row n carries the same context in both streams.
            wire other_ahead = written[1-ring] > written[ring];
            wire other_ctx = row_log_ctx[1-ring][written[ring]%ROW_LOG];

            a_row_ctx_pair :
            assert property (@(posedge clk) disable iff (!rst_n)
                row_end[ring] && other_ahead |-> (ing_ctx[ring] == other_ctx))
            else $error("%s row %0d of context %0d, the other stream's of context %0d", NAME, $sampled(written[ring]),
                        $sampled(ing_ctx[ring]), $sampled(other_ctx));

            // With frames of H rows and contexts in turn, equal contexts of one row number mean
            // the same frame.
            a_frame_order :
            assert property (@(posedge clk) disable iff (!rst_n) row_end[ring] |-> (ing_ctx[ring] == frame_ctx))
            else $error("%s row of context %0d where frame order gives context %0d", NAME, $sampled(ing_ctx[ring]),
                        $sampled(frame_ctx));

            // OCCUPANCY
            a_occupancy :
            assert property (@(posedge clk) disable iff (!rst_n) (complete <= held) && (held <= RING_ROWS))
            else $error("%s ring out of order: allocated %0d, complete %0d, released %0d", NAME, $sampled(allocated),
                        $sampled(done), $sampled(released));

            // SLOTS READ, WRITTEN AND RELEASED
            a_read_complete :
            assert property (@(posedge clk) disable iff (!rst_n)
                (active || ring_alloc) |-> ((read_rows & ~complete_mask) == {ROWS{1'b0}}) &&
                    ((read & ~complete_mask) == {ROWS{1'b0}}))
            else $error("%s window reads slots %b that hold no complete row", NAME, $sampled(read_rows & ~complete_mask));

            a_read_not_written :
            assert property (@(posedge clk) disable iff (!rst_n)
                (active || ring_alloc) |-> ((read_rows & write) == {ROWS{1'b0}}) && ((read & write) == {ROWS{1'b0}}))
            else $error("%s slot %b written while the window reads it", NAME, $sampled(write));

            a_complete_not_written :
            assert property (@(posedge clk) disable iff (!rst_n) (write & complete_mask) == {ROWS{1'b0}})
            else $error("%s complete row in slot %b overwritten before its release", NAME, $sampled(write));

            // SAME FRAME
            a_window_ctx :
            assert property (@(posedge clk) disable iff (!rst_n)
                active |-> ((stream_mask & (ctx ^ {ROWS{stream_ctx}})) == {ROWS{1'b0}}))
            else $error("%s window rows %b of another context than the center's", NAME,
                        $sampled(stream_mask & (ctx ^ {ROWS{stream_ctx}})));
        end
    endgenerate

    // LOCKSTEP
    a_row_ctx_same_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
        (row_end == 2'b11) && (written[0] == written[1]) |-> (ing_ctx[0] == ing_ctx[1]))
    else $error("row %0d ends in both streams with contexts %b", $sampled(written[0]), $sampled(ing_ctx));

    a_release_together :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows_released[0+:CNT_W] == rows_released[CNT_W+:CNT_W])
    else $error("rings released %0d and %0d rows", $sampled(rows_released[0+:CNT_W]),
                $sampled(rows_released[CNT_W+:CNT_W]));

    c_window_both :
    cover property (@(posedge clk) disable iff (!rst_n)
        active && (rows_done[0+:CNT_W] != rows_done[CNT_W+:CNT_W]));

    /* verilator lint_on SYNCASYNCNET */

endmodule
