module tb_ingress #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter PIXEL_W          = 12
);

    localparam P = PIXELS_PER_CLOCK;
    localparam STREAM_W = P * PIXEL_W;
    localparam WORD_W = STREAM_W + 2;  // {tuser, tlast, tdata}
    localparam GEO_W = 27;
    localparam RANDOM_FRAMES = 160;
    localparam BATCH = 10;  // frames between geometry changes

    localparam [1:0] A_GRANT = 2'd0;
    localparam [1:0] A_DROP = 2'd1;
    localparam [1:0] A_SKIP = 2'd2;

    localparam [1:0] M_TAKE = 2'd0;  // pixels from the stream
    localparam [1:0] M_SHORT = 2'd1;  // zeros to the end of a short row
    localparam [1:0] M_ZERO = 2'd2;  // zeros to the end of the frame, every row flagged

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // DUT PORTS
    logic s_axis_tvalid = 1'b0;
    wire s_axis_tready;
    logic [STREAM_W-1:0] s_axis_tdata = '0;
    logic s_axis_tuser = 1'b0;
    logic s_axis_tlast = 1'b0;
    logic [2*GEO_W-1:0] regs_geometry = '0;
    wire ing_sof_req;
    wire ing_sof_missing;
    logic regs_sof_ack = 1'b0;
    logic regs_sof_drop = 1'b0;
    logic regs_sof_skip = 1'b0;
    logic regs_sof_ctx = 1'b0;
    logic regs_frame_end = 1'b0;
    wire ing_valid;
    logic band_ready = 1'b1;
    wire [STREAM_W-1:0] ing_data;
    wire ing_ctx;
    wire ing_sof;
    wire ing_eol;
    wire ing_eof;
    wire ing_flag;
    wire ing_pad;
    wire [3:0] ing_err;
    wire ing_err_ctx;
    wire ing_cfg_err;
    wire ing_in_frame;

    stn_ingress #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .PIXEL_W         (PIXEL_W)
    ) dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_axis_tvalid  (s_axis_tvalid),
        .s_axis_tready  (s_axis_tready),
        .s_axis_tdata   (s_axis_tdata),
        .s_axis_tuser   (s_axis_tuser),
        .s_axis_tlast   (s_axis_tlast),
        .regs_geometry  (regs_geometry),
        .ing_sof_req    (ing_sof_req),
        .ing_sof_missing(ing_sof_missing),
        .regs_sof_ack   (regs_sof_ack),
        .regs_sof_drop  (regs_sof_drop),
        .regs_sof_skip  (regs_sof_skip),
        .regs_sof_ctx   (regs_sof_ctx),
        .regs_frame_end (regs_frame_end),
        .ing_valid      (ing_valid),
        .band_ready     (band_ready),
        .ing_data       (ing_data),
        .ing_ctx        (ing_ctx),
        .ing_sof        (ing_sof),
        .ing_eol        (ing_eol),
        .ing_eof        (ing_eof),
        .ing_flag       (ing_flag),
        .ing_pad        (ing_pad),
        .ing_err        (ing_err),
        .ing_err_ctx    (ing_err_ctx),
        .ing_cfg_err    (ing_cfg_err),
        .ing_in_frame   (ing_in_frame)
    );

    // RANDOM STREAMS: 0 frame shapes, 1 stream gaps, 2 band_ready, 3 answers, 4 pixels, 5 frame ends
    logic [63:0] rng[6];
`include "stn_unit_rand.svh"

    // RESULTS
    int n_pass = 0;
    int n_fail = 0;
    int watchdog = 400000;

    function automatic void fail(string text);
        n_fail++;
        if (n_fail <= 20) $display("%%Error: edge %0d: %s", edge_n, text);
    endfunction

    // GEOMETRY
    int geo_w[2];  // pixels
    int geo_h[2];

    function automatic void set_geometry(int ctx, int width, int height);
        geo_w[ctx] = width;
        geo_h[ctx] = height;
        regs_geometry[ctx*GEO_W+:GEO_W] = {13'(height), 14'(width)};
    endfunction

    // SHARED STATE
    longint edge_n = 0;  // rising edges since time 0, the monitor counts them
    logic [WORD_W-1:0] in_q[$];  // beats accepted, not yet used by the reference
    logic [2:0] ans_q[$];  // {missing, kind}, one per answered request
    bit ans_ctx_q[$];
    int answers = 0;
    int held_grants = 0;  // grants the reference has not opened a frame for
    longint last_in_edge = -1;
    longint last_out_edge = -1;
    longint last_prod_edge = -1;
    bit row_open = 1'b0;

    // Stimulus settings read by the control process
    int stall_pct = 0;
    int answer_mix = 0;  // percent of tuser requests dropped, and as many skipped
    int grant_ctx = -1;  // context of every grant, or -1 for a random one
    longint fe_edge = -1;  // a frame end placed exactly on this edge
    bit fe_arm = 1'b0;  // a frame end at the first free edge after fe_wait
    int fe_wait = 0;
    bit fe_ctx = 1'b0;
    int fe_sent = 0;

    // REFERENCE
    bit r_open = 1'b0;
    bit r_ctx;
    int r_wb;
    int r_h;
    int r_row;
    int r_col;
    bit r_missing;
    bit r_first;  // the frame's start beat is not yet taken
    bit r_row_flag;
    logic [1:0] r_mode;
    bit r_to_tuser = 1'b0;  // input discard, up to a tuser beat
    bit r_to_tlast = 1'b0;  // rest of a long row, up to a tlast or tuser beat
    longint r_eof_edge = -1;
    bit exp_err[4][$];
    bit obs_err[4][$];
    int exp_cfg = 0;
    int obs_cfg = 0;
    int aligned = 0;  // frame ends on the edge of a frame's last beat
    int ended_open = 0;  // frame ends that cut an open frame
    int padded_frames = 0;  // frames of zeros opened by a frame end
    int beats_out = 0;

    function automatic bit ref_start();
        logic [WORD_W-1:0] head;
        logic [2:0] answer;
        bit ctx;
        forever begin
            while (in_q.size() > 0) begin
                head = in_q[0];
                if (head[WORD_W-1]) begin
                    r_to_tuser = 1'b0;
                    r_to_tlast = 1'b0;
                    break;
                end
                if (r_to_tuser) begin
                    void'(in_q.pop_front());
                end else if (r_to_tlast) begin
                    void'(in_q.pop_front());
                    if (head[WORD_W-2]) r_to_tlast = 1'b0;
                end else begin
                    break;
                end
            end
            if (in_q.size() == 0) begin
                fail("a frame starts with no beat left to start it");
                return 1'b0;
            end
            if (ans_q.size() == 0) begin
                fail("a frame starts without an answered request");
                return 1'b0;
            end
            head = in_q[0];
            answer = ans_q.pop_front();
            ctx = ans_ctx_q.pop_front();
            if (answer[2] != !head[WORD_W-1]) fail($sformatf("ing_sof_missing %0d, start beat tuser %0d", answer[2],
                                                            head[WORD_W-1]));
            if (answer[1:0] == A_GRANT) break;
            void'(in_q.pop_front());
            r_to_tuser = 1'b1;
            if (answer[1:0] == A_DROP) exp_cfg++;
        end
        held_grants--;
        r_open = 1'b1;
        r_ctx = ctx;
        r_wb = geo_w[ctx] / P;
        r_h = geo_h[ctx];
        r_row = 0;
        r_col = 0;
        r_missing = !head[WORD_W-1];
        r_first = 1'b1;
        r_row_flag = 1'b0;
        r_mode = M_TAKE;
        if (r_missing) exp_err[2].push_back(ctx);
        return 1'b1;
    endfunction

    // The next output beat, as {data, ctx, sof, eol, eof, flag, pad}
    function automatic bit ref_beat(longint at, output logic [STREAM_W+5:0] beat);
        logic [WORD_W-1:0] word;
        logic [STREAM_W-1:0] data;
        bit pad;
        bit eol;
        bit eof;
        beat = '0;
        if (!r_open && !ref_start()) return 1'b0;
        data = '0;
        pad  = 1'b1;
        if (r_mode == M_TAKE) begin
            while (r_to_tlast && in_q.size() > 0 && !in_q[0][WORD_W-1]) begin
                word = in_q.pop_front();
                if (word[WORD_W-2]) r_to_tlast = 1'b0;
            end
            if (in_q.size() == 0) begin
                fail("a pixel beat leaves before its input beat arrived");
                return 1'b0;
            end
            word = in_q[0];
            if (word[WORD_W-1] && !r_first) begin
                // early start of frame, the tuser beat waits for the next frame
                exp_err[3].push_back(r_ctx);
                r_mode = M_ZERO;
                r_to_tlast = 1'b0;
            end else begin
                void'(in_q.pop_front());
                r_first = 1'b0;
                data = word[STREAM_W-1:0];
                pad = 1'b0;
                if (r_col == r_wb - 1 && !word[WORD_W-2]) begin
                    exp_err[1].push_back(r_ctx);
                    r_row_flag = 1'b1;
                    r_to_tlast = 1'b1;
                end else if (r_col < r_wb - 1 && word[WORD_W-2]) begin
                    exp_err[0].push_back(r_ctx);
                    r_row_flag = 1'b1;
                    r_mode = M_SHORT;
                end
            end
        end
        if (r_mode == M_ZERO) r_row_flag = 1'b1;
        eol  = (r_col == r_wb - 1);
        eof  = eol && (r_row == r_h - 1);
        beat = {data, r_ctx, r_row == 0 && r_col == 0, eol, eof, eol && (r_row_flag || r_missing), pad};
        r_col++;
        if (eol) begin
            r_col = 0;
            r_row++;
            r_row_flag = 1'b0;
            if (r_mode == M_SHORT) r_mode = M_TAKE;
        end
        if (eof) begin
            r_open = 1'b0;
            r_eof_edge = at;
        end
        return 1'b1;
    endfunction

    // A frame end sampled on edge at, after that edge's output beat
    function automatic void ref_frame_end(longint at, bit ctx);
        r_to_tuser = 1'b1;
        if (r_open) begin
            r_mode = M_ZERO;
            ended_open++;
        end else if (r_eof_edge == at) begin
            aligned++;
        end else begin
            r_open = 1'b1;
            r_ctx = ctx;
            r_wb = geo_w[ctx] / P;
            r_h = geo_h[ctx];
            r_row = 0;
            r_col = 0;
            r_missing = 1'b0;
            r_first = 1'b0;
            r_row_flag = 1'b1;
            r_mode = M_ZERO;
            padded_frames++;
        end
    endfunction

    // MONITOR
    logic prev_valid = 1'b0;
    logic prev_ready = 1'b0;
    logic prev_fe = 1'b0;
    logic prev_fe_ctx = 1'b0;
    logic [STREAM_W+5:0] seen;
    logic [STREAM_W+5:0] expected;

    always @(posedge clk) begin
        edge_n++;
        if (rst_n) begin
            // a new beat in the output register was loaded on the previous edge
            if (ing_valid && (!prev_valid || prev_ready)) begin
                last_prod_edge = edge_n - 1;
                seen = {ing_data, ing_ctx, ing_sof, ing_eol, ing_eof, ing_eol && ing_flag, ing_pad};
                if (ref_beat(edge_n - 1, expected)) begin
                    if (seen === expected) begin
                        n_pass++;
                    end else begin
                        fail($sformatf("beat %0d: {data,ctx,sof,eol,eof,flag,pad} %h_%b expected %h_%b", beats_out,
                                       seen[STREAM_W+5:6], seen[5:0], expected[STREAM_W+5:6], expected[5:0]));
                    end
                end
                beats_out++;
            end
            if (prev_fe) ref_frame_end(edge_n - 1, prev_fe_ctx);

            if (s_axis_tvalid && s_axis_tready) begin
                in_q.push_back({s_axis_tuser, s_axis_tlast, s_axis_tdata});
                last_in_edge = edge_n;
            end
            if (ing_valid && band_ready) begin
                row_open = !ing_eol;
                last_out_edge = edge_n;
            end
            for (int b = 0; b < 4; b++) if (ing_err[b]) obs_err[b].push_back(ing_err_ctx);
            if (ing_cfg_err) obs_cfg++;
        end
        prev_valid  = rst_n && ing_valid;
        prev_ready  = band_ready;
        prev_fe     = rst_n && regs_frame_end;
        prev_fe_ctx = regs_sof_ctx;
    end

    // CONTROL: ANSWERS, FRAME ENDS, BAND_READY
    int resp_state = 0;  // 0 idle, 1 request seen
    int resp_wait = 0;
    int blackout = 0;

    always @(negedge clk) begin
        bit fire;
        bit missing;
        int roll;
        regs_sof_ack   = 1'b0;
        regs_sof_drop  = 1'b0;
        regs_sof_skip  = 1'b0;
        regs_frame_end = 1'b0;
        regs_sof_ctx   = 1'(rnd(3));

        fire = 1'b0;
        if (fe_edge == edge_n + 1) begin
            fire = 1'b1;
        end else if (fe_arm) begin
            if (fe_wait > 0) fe_wait--;
            else if (!ing_sof_req && resp_state == 0 && blackout == 0 && held_grants == 0) fire = 1'b1;
        end
        if (fire) begin
            regs_frame_end = 1'b1;
            regs_sof_ctx = fe_ctx;
            fe_arm = 1'b0;
            fe_sent++;
        end

        if (blackout > 0) blackout--;
        if (resp_state == 0 && ing_sof_req && blackout == 0) begin
            resp_state = 1;
            resp_wait  = pick(3, 1, 4);
        end else if (resp_state == 1 && resp_wait > 0) begin
            resp_wait--;
        end else if (resp_state == 1 && !fire) begin
            missing = ing_sof_missing;
            roll = pick(3, 0, 99);
            regs_sof_ack = 1'b1;
            regs_sof_ctx = (grant_ctx >= 0) ? 1'(grant_ctx) : 1'(rnd(3));
            if (!missing && roll < answer_mix) begin
                regs_sof_drop = 1'b1;
                ans_q.push_back({missing, A_DROP});
            end else if (!missing && roll < 2 * answer_mix) begin
                regs_sof_skip = 1'b1;
                ans_q.push_back({missing, A_SKIP});
            end else begin
                held_grants++;
                ans_q.push_back({missing, A_GRANT});
            end
            ans_ctx_q.push_back(regs_sof_ctx);
            answers++;
            resp_state = 0;
            blackout = 2;
        end

        if (ing_valid && row_open) band_ready = 1'b1;
        else band_ready = (pick(2, 0, 99) >= stall_pct);
    end

    // STREAM DRIVER
    logic [WORD_W-1:0] frame_q[$];
    int gap_q[$];
    int gap_pct = 10;

    function automatic logic [STREAM_W-1:0] pixels();
        logic [127:0] value;
        for (int i = 0; i < 4; i++) value[32*i+:32] = rnd(4);
        return value[STREAM_W-1:0];
    endfunction

    function automatic void add_beat(bit tuser, bit tlast);
        frame_q.push_back({tuser, tlast, pixels()});
        gap_q.push_back(pick(1, 0, 99) < gap_pct ? pick(1, 1, 4) : 0);
    endfunction

    function automatic void add_row(bit tuser, int beats, bit tlast);
        for (int i = 0; i < beats; i++) add_beat(tuser && i == 0, tlast && i == beats - 1);
    endfunction

    // shape 0 normal, 1 short rows, 2 long rows, 3 without tuser, 4 cut short by the next frame
    function automatic void add_frame(int ctx, int shape);
        int wb;
        int rows;
        int beats;
        wb   = geo_w[ctx] / P;
        rows = (shape == 4) ? pick(0, 1, geo_h[ctx] - 1) : geo_h[ctx];
        for (int r = 0; r < rows; r++) begin
            beats = wb;
            if (shape == 1 && pick(0, 0, 2) == 0) beats = pick(0, 1, wb - 1);
            if (shape == 2 && pick(0, 0, 2) == 0) begin
                beats = wb + pick(0, 1, 3);
                // a long row without tlast, ended by the next frame's tuser
                if (pick(0, 0, 3) == 0) begin
                    add_row(r == 0, beats, 1'b0);
                    break;
                end
            end
            add_row(shape != 3 && r == 0, beats, 1'b1);
        end
        if (shape == 4 && pick(0, 0, 1) == 0) add_row(rows == 0, pick(0, 1, wb - 1), 1'b0);
    endfunction

    task automatic put(logic [WORD_W-1:0] word, int gap);
        repeat (gap) @(negedge clk);
        {s_axis_tuser, s_axis_tlast, s_axis_tdata} = word;
        s_axis_tvalid = 1'b1;
        do @(negedge clk); while (last_in_edge != edge_n);
        s_axis_tvalid = 1'b0;
    endtask

    task automatic send_all();
        while (frame_q.size() > 0) put(frame_q.pop_front(), gap_q.pop_front());
    endtask

    task automatic wait_quiet(int clocks);
        longint limit;
        limit = edge_n + longint'(watchdog);
        while (edge_n < limit && !(edge_n - last_out_edge > longint'(clocks) && edge_n - last_in_edge > longint'(clocks) && !ing_valid
                                   && !ing_sof_req && resp_state == 0 && !fe_arm && fe_edge <= edge_n))
            @(negedge clk);
        if (edge_n >= limit) fail("watchdog: the ingress did not settle");
    endtask

    // DIRECTED: A FRAME END AROUND THE CLOCK OF THE LAST BEAT
    // The beat that makes the frame's last output beat is held back until the
    // ingress has drained, so it leaves a fixed number of clocks after its transfer.
    longint last_beat_delay[2] = '{-1, -1};

    task automatic held_last_beat(bit short_row, int offset, bit use_fe);
        logic [WORD_W-1:0] held;
        int wb;
        longint sent;
        int hits;
        wb = geo_w[0] / P;
        add_row(1'b1, wb, 1'b1);
        for (int r = 1; r < geo_h[0] - 1; r++) add_row(1'b0, wb, 1'b1);
        add_row(1'b0, short_row ? wb / 2 : wb, 1'b1);
        held = frame_q.pop_back();
        void'(gap_q.pop_back());
        send_all();
        wait_quiet(8);
        hits = aligned;
        sent = edge_n + 2;
        if (use_fe) begin
            fe_ctx  = 1'(pick(5, 0, 1));
            fe_edge = sent + last_beat_delay[short_row] + longint'(offset);
            if (fe_edge <= edge_n) fail($sformatf("frame end at offset %0d falls before the beat is sent", offset));
        end
        put(held, 1);
        if (last_in_edge != sent) fail("the held beat was not taken at once");
        wait_quiet(8);
        if (!use_fe) begin
            last_beat_delay[short_row] = r_eof_edge - sent;
            $display("last beat of a %s row leaves %0d edges after its transfer", short_row ? "short" : "full",
                     last_beat_delay[short_row]);
        end else if (offset == 0 && aligned != hits + 1) begin
            fail($sformatf("frame end on edge %0d missed the last beat (%s row)", fe_edge, short_row ? "short" : "full"));
        end
        fe_edge = -1;
    endtask

    function automatic bit same(bit seen[$], bit wanted[$]);
        if (seen.size() != wanted.size()) return 1'b0;
        foreach (seen[i]) if (seen[i] != wanted[i]) return 1'b0;
        return 1'b1;
    endfunction

    // MAIN
    int aligned_directed;

    initial begin
        longint unsigned seed;
        int shape;
        int ctx;
        int given;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($value$plusargs("watchdog=%d", watchdog));
        for (int s = 0; s < 6; s++) rng[s] = 64'h9E3779B97F4A7C15 * (seed + 1 + 7 * s) ^ 64'hD1B54A32D192ED03;
        set_geometry(0, 32, 8);
        set_geometry(1, 16, 10);
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        repeat (4) @(negedge clk);

        // Directed frame ends, grants only, no stalls
        grant_ctx = 0;
        gap_pct   = 0;
        for (int short_row = 0; short_row < 2; short_row++) begin
            held_last_beat(1'(short_row), 0, 1'b0);
            for (int offset = -2; offset <= 2; offset++) held_last_beat(1'(short_row), offset, 1'b1);
        end
        aligned_directed = aligned;

        // Random frames
        for (int f = 0; f < RANDOM_FRAMES; f++) begin
            if (f % BATCH == 0) begin
                wait_quiet(32);
                for (int c = 0; c < 2; c++) set_geometry(c, 4 * pick(0, 4, 16), 2 * pick(0, 4, 6));
                stall_pct  = pick(0, 0, 1) * 30;
                gap_pct    = pick(0, 0, 30);
                answer_mix = pick(0, 0, 10);
            end
            ctx   = pick(0, 0, 1);
            shape = pick(0, 0, 5);
            if (shape == 5) shape = 0;
            if (pick(5, 0, 99) < 45 && shape < 3) begin
                // Frame end at a random clock of a whole frame, or after it
                wait_quiet(4);
                grant_ctx = ctx;
                add_frame(ctx, shape);
                given = answers;
                put(frame_q.pop_front(), gap_q.pop_front());
                for (int i = 0; i < 64 && answers == given; i++) @(negedge clk);
                fe_ctx  = 1'(pick(5, 0, 1));
                fe_wait = pick(5, 0, 3 * geo_w[ctx] / P * geo_h[ctx] / 2);
                fe_arm  = 1'b1;
                send_all();
                wait_quiet(4);
            end else begin
                grant_ctx = (pick(3, 0, 1) == 0) ? ctx : -1;
                add_frame(ctx, shape);
                if (shape == 4) add_frame(ctx, 0);
                send_all();
            end
        end

        // Closing frame, so every answer and beat is used
        wait_quiet(32);
        grant_ctx  = 0;
        answer_mix = 0;
        add_frame(0, 0);
        send_all();
        wait_quiet(32);

        // CHECKS AT THE END
        if (r_open) fail("the reference still expects beats");
        if (in_q.size() != 0) fail($sformatf("%0d input beats never used", in_q.size()));
        if (ans_q.size() != 0) fail($sformatf("%0d answers never used", ans_q.size()));
        for (int b = 0; b < 4; b++) begin
            if (same(obs_err[b], exp_err[b])) n_pass++;
            else fail($sformatf("ing_err[%0d]: %0d pulses, contexts %p, expected %0d, contexts %p", b, obs_err[b].size(),
                                obs_err[b], exp_err[b].size(), exp_err[b]));
        end
        if (obs_cfg == exp_cfg) n_pass++;
        else fail($sformatf("ing_cfg_err: %0d pulses, expected %0d", obs_cfg, exp_cfg));
        if (aligned_directed < 2) fail($sformatf("only %0d directed frame ends met a last beat", aligned_directed));
        $display("ingress P=%0d PIXEL_W=%0d: %0d beats, %0d frame ends (%0d on a last beat, %0d in directed cases), %0d cut a frame, %0d padded a whole frame",
                 P, PIXEL_W, beats_out, fe_sent, aligned, aligned_directed, ended_open, padded_frames);
        $display("%0d passed, %0d failed", n_pass, n_fail);
        if (n_fail > 0) $error("tb_ingress failed");
        $finish;
    end

endmodule
