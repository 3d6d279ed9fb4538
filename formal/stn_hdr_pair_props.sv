module stn_hdr_pair_props #(
    parameter MAX_HEIGHT = 16,
    parameter WINDOW_MAX = 7
) (
    clk,
    rst_n,
    pair_window,
    ctx_height,
    snap_config_err,
    snap_ratio_err,
    ing_sof_req,
    ing_cfg_err,
    ing_valid,
    ring_ready,
    ing_ctx,
    ing_eol,
    ing_eof,
    out_frame_done,
    out_done_ctx
);

    `include "stn_hdr_consts.vh"

    localparam PW_W = HDR_PAIR_WINDOW_W;
    localparam WAIT_W = 4;
    localparam ANSWER_BOUND = 4;  // counted clocks from a request to its answer
    localparam LATE_ROWS = 3;  // rows of the newest pair while the other stream ends an older frame
    localparam [1:0] P_IDLE = 2'd0;
    localparam [1:0] P_CHECK = 2'd1;
    localparam [1:0] P_CTX = 2'd2;
    localparam [1:0] P_WINDOW = 2'd3;

    input wire clk;
    input wire rst_n;
    input wire [PW_W-1:0] pair_window;
    input wire [NUM_CTX*HEIGHT_W-1:0] ctx_height;
    input wire snap_config_err;
    input wire snap_ratio_err;
    input wire [1:0] ing_sof_req;  // bit 0 HG, bit 1 LG
    input wire [1:0] ing_cfg_err;
    input wire [1:0] ing_valid;
    input wire [1:0] ring_ready;
    input wire [1:0] ing_ctx;
    input wire [1:0] ing_eol;
    input wire [1:0] ing_eof;
    input wire out_frame_done;
    input wire out_done_ctx;

    wire snap_take;
    wire pair_grant;
    wire pair_grant_ctx;
    wire [1:0] pair_expire;
    wire pair_expire_ctx;
    wire pair_waiting;
    wire [NUM_CTX-1:0] pair_ctx_open;
    wire [1:0] sof_ack;
    wire [1:0] sof_drop;
    wire [1:0] sof_skip;
    wire [1:0] sof_ctx;
    wire [1:0] frame_end;
    wire [3:0] hg_err;
    wire [3:0] lg_err;
    wire hg_silent_ctx;
    wire lg_silent_ctx;

    stn_hdr_pair u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .pair_window       (pair_window),
        .ctx_height        (ctx_height),
        .snap_take         (snap_take),
        .snap_config_err   (snap_config_err),
        .snap_ratio_err    (snap_ratio_err),
        .pair_grant        (pair_grant),
        .pair_grant_ctx    (pair_grant_ctx),
        .pair_expire       (pair_expire),
        .pair_expire_ctx   (pair_expire_ctx),
        .pair_waiting      (pair_waiting),
        .pair_ctx_open     (pair_ctx_open),
        .ing_hg_sof_req    (ing_sof_req[0]),
        .regs_hg_sof_ack   (sof_ack[0]),
        .regs_hg_sof_drop  (sof_drop[0]),
        .regs_hg_sof_skip  (sof_skip[0]),
        .regs_hg_sof_ctx   (sof_ctx[0]),
        .regs_hg_frame_end (frame_end[0]),
        .ing_hg_cfg_err    (ing_cfg_err[0]),
        .ing_hg_valid      (ing_valid[0]),
        .ring_hg_ready     (ring_ready[0]),
        .ing_hg_ctx        (ing_ctx[0]),
        .ing_hg_eol        (ing_eol[0]),
        .ing_hg_eof        (ing_eof[0]),
        .ing_lg_sof_req    (ing_sof_req[1]),
        .regs_lg_sof_ack   (sof_ack[1]),
        .regs_lg_sof_drop  (sof_drop[1]),
        .regs_lg_sof_skip  (sof_skip[1]),
        .regs_lg_sof_ctx   (sof_ctx[1]),
        .regs_lg_frame_end (frame_end[1]),
        .ing_lg_cfg_err    (ing_cfg_err[1]),
        .ing_lg_valid      (ing_valid[1]),
        .ring_lg_ready     (ring_ready[1]),
        .ing_lg_ctx        (ing_ctx[1]),
        .ing_lg_eol        (ing_eol[1]),
        .ing_lg_eof        (ing_eof[1]),
        .out_frame_done    (out_frame_done),
        .out_done_ctx      (out_done_ctx),
        .pair_hg_err       (hg_err),
        .pair_hg_silent_ctx(hg_silent_ctx),
        .pair_lg_err       (lg_err),
        .pair_lg_silent_ctx(lg_silent_ctx)
    );

    wire [1:0] grant_ack = sof_ack & ~sof_drop & ~sof_skip;
    wire [1:0] beat = ing_valid & ring_ready;
    wire [1:0] row_end = beat & ing_eol;
    wire [1:0] frame_last = beat & ing_eof;
    wire [1:0] silent = {lg_err[1], hg_err[1]};
    wire [1:0] missed = u_dut.pair_missed;
    wire [1:0] owed = {u_dut.u_lg.owed, u_dut.u_hg.owed};
    wire [1:0] silent_fire = {u_dut.u_lg.silent_fire, u_dut.u_hg.silent_fire};
    wire [1:0] stream_owe = {u_dut.u_lg.owe_q, u_dut.u_hg.owe_q};
    wire [1:0] pstate = u_dut.pstate;
    wire [1:0] hold = {u_dut.u_lg.hold_q, u_dut.u_hg.hold_q};
    wire forming = (pstate == P_CHECK) || (pstate == P_CTX);
    wire [1:0] hold_grant = hold & ~{u_dut.u_lg.hold_drop_q, u_dut.u_hg.hold_drop_q} &
        ~{u_dut.u_lg.hold_skip_q, u_dut.u_hg.hold_skip_q};
    wire [1:0] hold_drop = {u_dut.u_lg.hold_drop_q, u_dut.u_hg.hold_drop_q};
    wire [1:0] hold_skip = {u_dut.u_lg.hold_skip_q, u_dut.u_hg.hold_skip_q};
    wire [1:0] hold_ctx = {u_dut.u_lg.hold_ctx_q, u_dut.u_hg.hold_ctx_q};
    wire [1:0] owe_ctx = {u_dut.u_lg.owe_ctx_q, u_dut.u_hg.owe_ctx_q};
    wire legal_window = (pstate == P_WINDOW) && !u_dut.drop_q;
    wire [1:0] unit_open_count[0:1];
    wire [1:0] unit_first = {u_dut.u_lg.open_first_ctx_q, u_dut.u_hg.open_first_ctx_q};
    wire [1:0] unit_second = {u_dut.u_lg.open_second_ctx_q, u_dut.u_hg.open_second_ctx_q};
    wire [HEIGHT_W-1:0] unit_rows[0:1];

    assign unit_open_count[0] = u_dut.u_hg.open_count_q;
    assign unit_open_count[1] = u_dut.u_lg.open_count_q;
    assign unit_rows[0] = u_dut.rows_hg;
    assign unit_rows[1] = u_dut.rows_lg;

    // RESET
    reg started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // CONTEXTS FROM THE GRANTS
    reg [NUM_CTX-1:0] ctx_open_q;
    reg [NUM_CTX-1:0] loaded_q;
    reg [1:0] in_flight_q;
    reg next_q;
    reg newest_q;
    reg [NUM_CTX*HEIGHT_W-1:0] height_q;
    reg [PW_W-1:0] window_q;  // PAIR_WINDOW of the previous clock

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx_open_q  <= {NUM_CTX{1'b0}};
            loaded_q    <= {NUM_CTX{1'b0}};
            in_flight_q <= 2'd0;
            next_q      <= 1'b0;
            newest_q    <= 1'b0;
        end else begin
            in_flight_q <= in_flight_q + pair_grant - out_frame_done;
            if (pair_grant) begin
                ctx_open_q[pair_grant_ctx] <= 1'b1;
                loaded_q[pair_grant_ctx]   <= 1'b1;
                next_q                     <= !pair_grant_ctx;
                newest_q                   <= pair_grant_ctx;
            end
            if (out_frame_done) begin
                ctx_open_q[out_done_ctx] <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        height_q <= ctx_height;
        window_q <= pair_window;
    end

    reg pair_grant_q;
    reg grant_ctx_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pair_grant_q <= 1'b0;
            grant_ctx_q  <= 1'b0;
        end else begin
            pair_grant_q <= pair_grant;
            grant_ctx_q  <= pair_grant_ctx;
        end
    end

    // WINDOW
    reg [PW_W-1:0] window_age;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            window_age <= {PW_W{1'b0}};
        end else if (pstate == P_WINDOW) begin
            window_age <= window_age + 1'b1;
        end else begin
            window_age <= {PW_W{1'b0}};
        end
    end

    // STREAMS
    // Open frames, rows of the newest pair, owed frame ends, the frames each stream has ended
    // for each context, request rises since the pair opened and the counted wait of a request.
    reg [1:0] req_q;
    reg [1:0] ack_q;
    reg [1:0] silent_q;
    reg [1:0] owe_q;
    reg [1:0] absent_q;
    reg [1:0] absent_seen_q;
    reg [1:0] rose_q;
    reg [1:0] finished_q[0:NUM_CTX-1];
    reg [1:0] open_count[0:1];
    reg [1:0] open_first[0:1];
    reg [1:0] open_second[0:1];
    reg [HEIGHT_W-1:0] rows_q[0:1];
    reg [WAIT_W-1:0] wait_q[0:1];

    wire [1:0] rise = ing_sof_req & ~req_q;
    wire [1:0] pad_pulse = frame_end & ~silent_q;
    wire [1:0] opens = grant_ack | pad_pulse;
    wire [1:0] held = ing_valid & ~ring_ready;
    wire [1:0] member = u_dut.members_q;
    wire window_open = (pstate != P_WINDOW) || (window_age <= pair_window);
    wire ctx_wait = (pstate == P_CTX) && ctx_open_q[next_q];
    wire [1:0] stalled = {2{ctx_wait}} | owed | silent_fire | ({2{pair_waiting}} & member);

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
            req_q    <= ing_sof_req;
            ack_q    <= sof_ack;
            silent_q <= silent;
            owe_q    <= (owe_q | pair_expire) & ~pad_pulse;
            if (pair_grant) begin
                absent_q <= 2'b00;
                finished_q[pair_grant_ctx] <= 2'b00;
            end else begin
                absent_q <= absent_q | pair_expire;
            end
            absent_seen_q <= (absent_seen_q | (absent_q & ing_sof_req)) & ~sof_ack;
            rose_q <= snap_take ? 2'b00 : rose_q | (rise & {2{window_open}});

            for (s = 0; s < 2; s = s + 1) begin
                // open frames, oldest first
                open_count[s] <= open_count[s] + opens[s] - frame_last[s];
                if (frame_last[s]) begin
                    open_first[s] <= open_second[s];
                    finished_q[open_first[s]][s] <= 1'b1;
                end
                if (opens[s]) begin
                    assert (open_count[s] <= 2'd1);
                    assert ((open_count[s] == 2'd0) || (open_first[s] != sof_ctx[s]));
                    if (open_count[s] - frame_last[s] == 2'd0) begin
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

                if (!ing_sof_req[s] || sof_ack[s]) begin
                    wait_q[s] <= {WAIT_W{1'b0}};
                end else if (!stalled[s] && (wait_q[s] != {WAIT_W{1'b1}})) begin
                    wait_q[s] <= wait_q[s] + 1'b1;
                end
            end
        end
    end

    // ENVIRONMENT
    // The ingress holds a request until its answer and drops it for at least the next clock.
    // A stream writes rows only into its oldest open frame. A context closes only once both
    // streams have ended their frames of it. Loaded contexts hold legal heights, and change
    // only in the clock after their grant. While a stream still writes a frame older than the
    // newest pair, the other stream has at most three rows of that pair in its ring, because
    // the rings are read in lockstep (HDR merge design specification, section Row flow).
    integer c;
    integer i;

    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
        assume (pair_window <= WINDOW_MAX);
        for (c = 0; c < NUM_CTX; c = c + 1) begin
            if (loaded_q[c]) begin
                assume (ctx_height[c*HEIGHT_W+:HEIGHT_W] >= MIN_HEIGHT);
                assume (ctx_height[c*HEIGHT_W+:HEIGHT_W] <= MAX_HEIGHT);
                assume (!ctx_height[c*HEIGHT_W]);
            end
        end
        if (rst_n) begin
            for (i = 0; i < 2; i = i + 1) begin
                if (req_q[i] && !ack_q[i]) begin
                    assume (ing_sof_req[i]);
                end
                if (ack_q[i]) begin
                    assume (!ing_sof_req[i]);
                end
                if (ing_valid[i]) begin
                    assume (open_count[i] != 2'd0);
                    assume (ing_ctx[i] == open_first[i]);
                end
                if (ing_valid[i] && ing_eof[i]) begin
                    assume (ing_eol[i]);
                end
                if ((open_count[i] != 2'd0) && (open_first[i] != newest_q)) begin
                    assume (rows_q[1-i] <= LATE_ROWS);
                end
            end
            if (out_frame_done) begin
                assume (ctx_open_q[out_done_ctx]);
                assume (finished_q[out_done_ctx] == 2'b11);
            end
        end
        if (started && rst_n) begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if (!(pair_grant_q && (grant_ctx_q == c))) begin
                    assume (ctx_height[c*HEIGHT_W+:HEIGHT_W] == height_q[c*HEIGHT_W+:HEIGHT_W]);
                end
            end
        end
    end

    // ASSERTIONS
    integer t;

    always @(posedge clk) begin
        if (rst_n) begin
            for (t = 0; t < 2; t = t + 1) begin
                // one answer per request, within the bound
                if (sof_ack[t]) begin
                    assert (ing_sof_req[t]);
                end
                if (sof_drop[t] || sof_skip[t]) begin
                    assert (sof_ack[t]);
                end
                assert (!(sof_drop[t] && sof_skip[t]));
                assert (!(hold_drop[t] && hold_skip[t]));
                assert (wait_q[t] <= ANSWER_BOUND);
                if (ing_sof_req[t] && !u_dut.decided_q[t]) begin
                    assert (wait_q[t] <= 1);
                end
                if ((pstate == P_CHECK) && member[t]) begin
                    assert (wait_q[t] <= 2);
                end
                if (((pstate == P_CTX) && member[t]) || hold[t]) begin
                    assert (wait_q[t] <= 3);
                end

                // no grant while a padded frame is owed, and no opener owes one
                if (grant_ack[t]) begin
                    assert (!owe_q[t]);
                end
                if (snap_take && u_dut.opening[t]) begin
                    assert (!owed[t]);
                end

                // PAIR_MISSED only for a stream absent from the window
                if (missed[t]) begin
                    assert (!rose_q[t] && !(rise[t] && window_open));
                    assert (!member[t]);
                end
                if (sof_skip[t] || (hold[t] && hold_skip[t])) begin
                    assert (absent_q[t] || absent_seen_q[t]);
                end

                // bookkeeping that induction needs
                if (u_dut.decided_q[t]) begin
                    assert (ing_sof_req[t]);
                    assert (sof_ack[t] || hold[t] || (forming && member[t]));
                end
                if ((forming && member[t]) || hold[t] || sof_ack[t]) begin
                    assert (u_dut.decided_q[t]);
                end
                if (forming && member[t]) begin
                    assert (!hold[t] && !sof_ack[t]);
                end
                if ((pstate != P_IDLE) && rose_q[t]) begin
                    assert (member[t]);
                end
                assert (owe_q[t] == (stream_owe[t] || pad_pulse[t]));
                assert (unit_rows[t] == rows_q[t]);
                assert (open_count[t] <= 2'd2);
                assert (unit_open_count[t] == open_count[t] + opens[t]);
                assert (!(grant_ack[t] && pad_pulse[t]));
                if (pad_pulse[t]) begin
                    assert (open_count[t] == 2'd0);
                end
                if (open_count[t] != 2'd0) begin
                    assert (unit_first[t] == open_first[t]);
                    assert (ctx_open_q[open_first[t]] && !finished_q[open_first[t]][t]);
                end
                if (open_count[t] == 2'd2) begin
                    assert (unit_second[t] == open_second[t]);
                    assert (ctx_open_q[open_second[t]] && !finished_q[open_second[t]][t]);
                    assert (open_second[t] != open_first[t]);
                end
                if (opens[t]) begin
                    assert (open_count[t] <= 2'd1);
                    assert ((open_count[t] == 2'd0) || (open_first[t] != sof_ctx[t]));
                    assert (((open_count[t] == 2'd0) ? unit_first[t] : unit_second[t]) == sof_ctx[t]);
                    assert (ctx_open_q[sof_ctx[t]] && !finished_q[sof_ctx[t]][t]);
                end
                if (hold_grant[t]) begin
                    assert (ctx_open_q[hold_ctx[t]] && !finished_q[hold_ctx[t]][t]);
                    assert (unit_open_count[t] <= 2'd1);
                    assert ((unit_open_count[t] == 2'd0) || (unit_first[t] != hold_ctx[t]));
                    assert (hold_ctx[t] == newest_q);
                    assert (!owed[t]);
                    assert (!legal_window || member[t]);
                end
                if (legal_window && !member[t]) begin
                    assert (!finished_q[newest_q][t]);
                    assert (unit_open_count[t] <= 2'd1);
                    assert ((unit_open_count[t] == 2'd0) || (unit_first[t] != newest_q));
                end
                if (stream_owe[t]) begin
                    assert (owe_ctx[t] == newest_q);
                    assert (ctx_open_q[newest_q] && !finished_q[newest_q][t]);
                    assert (unit_open_count[t] == 2'd1);
                    assert (unit_first[t] != newest_q);
                    assert (absent_q[t]);
                    assert ((pstate != P_WINDOW) || !member[t]);
                end
            end

            // contexts: in turn, never loaded while open, at most two pairs hold one
            if (pair_grant) begin
                assert (pair_grant_ctx == next_q);
                assert (!ctx_open_q[pair_grant_ctx]);
            end
            assert (in_flight_q <= NUM_CTX);
            assert (in_flight_q == ctx_open_q[0] + ctx_open_q[1]);
            assert (pair_ctx_open == ctx_open_q);
            assert (u_dut.next_ctx_q == next_q);
            assert (u_dut.newest_ctx_q == newest_q);
            assert (u_dut.absent_q == absent_q);
            assert (stream_owe != 2'b11);
            assert (absent_q != 2'b11);
            assert ((ctx_open_q & ~loaded_q) == 2'b00);
            if ((absent_q != 2'b00) || legal_window) begin
                assert (loaded_q[newest_q]);
            end
            if (legal_window) begin
                assert (stream_owe == 2'b00);
                assert (absent_q == 2'b00);
                assert (u_dut.pair_ctx_q == newest_q);
                assert (ctx_open_q[newest_q]);
            end
            if (loaded_q != 2'b00) begin
                assert (next_q == !newest_q);
                assert (loaded_q[newest_q]);
            end

            if (pstate != P_IDLE) begin
                assert (member != 2'b00);
            end
            if (pstate == P_WINDOW) begin
                assert (member != 2'b11);
            end

            // the window ends by n = PAIR_WINDOW
            if (pstate == P_WINDOW) begin
                assert (u_dut.count_q == window_age);
                if (window_age != 0) begin
                    assert (window_age <= window_q);
                end
            end

            // reachability
            cover (grant_ack == 2'b11);
            cover (pstate == P_WINDOW && window_age == WINDOW_MAX);
            cover (missed[0] && (pair_window == WINDOW_MAX));
            cover (sof_skip[1]);
            cover (frame_end[0] && (open_count[0] == 2'd0));
            cover (frame_end[1] && (open_count[1] != 2'd0));
            cover ((wait_q[0] == ANSWER_BOUND) && sof_ack[0]);
            cover (hold_grant[1]);
            cover (hold[0] && hold_skip[0] && owed[0]);
            cover (pair_grant && (ctx_open_q != 2'b00));
        end
    end

endmodule
