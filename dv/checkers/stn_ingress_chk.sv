// Invariants of stn_ingress: padded beats, the rule its consumer keeps within a row, and the
// timing of its frame-start requests.
module stn_ingress_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter PIXEL_W          = 12
) (
    clk,
    rst_n,
    ing_valid,
    band_ready,
    ing_data,
    ing_eol,
    ing_pad,
    idle_granted,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tuser,
    s_axis_tlast,
    head_valid,
    head_pop,
    ing_sof_req,
    ing_sof_missing,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_skip,
    regs_sof_ctx,
    regs_geometry,
    regs_frame_end
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    `include "stn_consts.vh"

    localparam STREAM_W = PIXELS_PER_CLOCK * PIXEL_W;

    input wire clk;
    input wire rst_n;
    input wire ing_valid;
    input wire band_ready;
    input wire [STREAM_W-1:0] ing_data;
    input wire ing_eol;
    input wire ing_pad;
    input wire idle_granted;  // no open frame, and the head beat is granted a frame
    input wire s_axis_tvalid;
    input wire s_axis_tready;
    input wire s_axis_tuser;
    input wire s_axis_tlast;
    input wire head_valid;  // input buffer
    input wire head_pop;
    input wire ing_sof_req;
    input wire ing_sof_missing;
    input wire regs_sof_ack;
    input wire regs_sof_drop;
    input wire regs_sof_skip;
    input wire regs_sof_ctx;
    input wire [NUM_CTX*GEOMETRY_W-1:0] regs_geometry;
    input wire regs_frame_end;

    wire accept = ing_valid && band_ready;

    // ROW STATE AT THE CONSUMER
    logic row_open;  // a beat of the row was taken, its last one not yet
    logic row_padded;  // a padded beat of the row was taken

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_open   <= 1'b0;
            row_padded <= 1'b0;
        end else if (accept) begin
            row_open   <= !ing_eol;
            row_padded <= !ing_eol && (row_padded || ing_pad);
        end
    end

    // PADDING
    a_pad_zero :
    assert property (@(posedge clk) disable iff (!rst_n) ing_valid && ing_pad |-> ing_data == '0)
    else $error("stn_ingress: padded beat with data %h", ing_data);

    a_pad_suffix :
    assert property (@(posedge clk) disable iff (!rst_n) ing_valid && row_padded |-> ing_pad)
    else $error("stn_ingress: a beat of the stream follows padding in the same row");

    // CONSUMER
    // The consumer may refuse only a row's first beat. The ingress relies on it to
    // start a granted frame without a test of its output register.
    a_ready_in_row :
    assert property (@(posedge clk) disable iff (!rst_n) ing_valid && row_open |-> band_ready)
    else $error("stn_ingress: band_ready low within a row");

    a_granted_start_free :
    assert property (@(posedge clk) disable iff (!rst_n) idle_granted |-> !ing_valid || band_ready)
    else $error("stn_ingress: a granted frame start waits for the output register");

    // FRAME-START REQUESTS
    // The input buffer is mirrored from the port and the buffer's pops. A tuser beat must be
    // requested in the cycle after its acceptance when every beat ahead of it in the buffer
    // belongs to the open frame, and otherwise in the cycle after it reaches the head. A missing
    // start of frame is requested at the head. The open frame starts when its granted start
    // beat leaves the buffer, and from then on the beats of the buffer and the port are followed
    // with its geometry to tell which belong to it (interface specification, Frames, and
    // Malformed input). Pairing answers (a skipped request, a frame end) discard beats outside
    // this model, so after the first of them only the order of requests is checked.
    localparam [1:0] C_NONE = 2'd0;  // no open frame, or its input is complete
    localparam [1:0] C_RUN = 2'd1;
    localparam [1:0] C_DISCARD = 2'd2;  // long row, up to tlast
    localparam [1:0] C_DROP = 2'd3;  // dropped frame, up to tuser

    typedef struct {
        bit     tuser;
        bit     tlast;
        bit     member;  // belongs to the open frame
        bit     early;  // to be requested in the cycle after its acceptance
        bit     requested;
        bit     granted;
        bit     drop;
        bit     skip;
        int     width;
        int     height;
        longint accepted;  // cycle of its acceptance
        longint head;  // first cycle at the head, -1 before
    } entry_t;

    entry_t buffer[$];
    longint now;
    bit request_seen;
    bit paired;
    logic [1:0] cursor;
    int cursor_col;
    int cursor_row;
    int cursor_beats;
    int cursor_rows;

    function automatic bit follow(bit tuser, bit tlast);
        if (cursor == C_NONE) return 0;
        if (tuser) begin
            cursor = C_NONE;
            return 0;
        end
        if (cursor == C_RUN) begin
            cursor_col++;
            if (tlast || cursor_col == cursor_beats) begin
                cursor_col = 0;
                cursor_row++;
                if (!tlast) cursor = C_DISCARD;
                else if (cursor_row == cursor_rows) cursor = C_NONE;
            end
        end else if (cursor == C_DISCARD && tlast) begin
            cursor = (cursor_row == cursor_rows) ? C_NONE : C_RUN;
        end
        return 1;
    endfunction

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            buffer.delete();
            now = 0;
            request_seen = 0;
            paired = 0;
            cursor = C_NONE;
            cursor_col = 0;
            cursor_row = 0;
            cursor_beats = 0;
            cursor_rows = 0;
        end else begin
            int target;
            bit early;
            longint due;
            entry_t entry;

            if (regs_frame_end || (ing_sof_req && regs_sof_ack && regs_sof_skip)) paired = 1;

            // request
            if (ing_sof_req && !request_seen) begin
                target = -1;
                if (ing_sof_missing) begin
                    if (buffer.size() > 0 && !buffer[0].tuser && !buffer[0].requested) target = 0;
                end else begin
                    foreach (buffer[i]) if (target < 0 && buffer[i].tuser && !buffer[i].requested) target = i;
                end
                a_sof_req_beat :
                assert (target >= 0)
                else $error("stn_ingress: frame-start request (missing %b) with no start beat accepted before it",
                            ing_sof_missing);
                if (target >= 0) begin
                    buffer[target].requested = 1;
                    if (ing_sof_missing) begin
                        a_sof_req_missing_head :
                        assert (paired || now > buffer[0].head)
                        else $error("stn_ingress: missing start of frame requested before it reached the head");
                    end else if (!paired) begin
                        due = buffer[target].early ? buffer[target].accepted + 1 :
                            (buffer[target].head < 0 ? -1 : buffer[target].head + 1);
                        a_sof_req_cycle :
                        assert (now == due)
                        else $error("stn_ingress: tuser beat %0d of the buffer, accepted in cycle %0d (%s), requested in cycle %0d",
                                    target, buffer[target].accepted,
                                    buffer[target].early ? "behind beats of the open frame only" :
                                    $sformatf("at the head from cycle %0d", buffer[target].head), now);
                    end
                end
            end
            request_seen = ing_sof_req;

            // answer
            if (ing_sof_req && regs_sof_ack) begin
                target = -1;
                foreach (buffer[i]) if (target < 0 && buffer[i].requested && !buffer[i].granted) target = i;
                if (target >= 0) begin
                    buffer[target].granted = 1;
                    buffer[target].drop = regs_sof_drop;
                    buffer[target].skip = regs_sof_skip;
                    buffer[target].width = int'(regs_geometry[regs_sof_ctx*GEOMETRY_W+:WIDTH_W]);
                    buffer[target].height = int'(regs_geometry[regs_sof_ctx*GEOMETRY_W+WIDTH_W+:HEIGHT_W]);
                end
            end

            // a tuser beat not requested when due
            target = -1;
            foreach (buffer[i]) if (target < 0 && buffer[i].tuser && !buffer[i].requested) target = i;
            if (!paired && target >= 0) begin
                due = buffer[target].early ? buffer[target].accepted + 1 :
                    (buffer[target].head < 0 ? -1 : buffer[target].head + 1);
                a_sof_req_missed :
                assert (due < 0 || now < due)
                else $error("stn_ingress: tuser beat %0d of the buffer, accepted in cycle %0d, not requested in cycle %0d",
                            target, buffer[target].accepted, due);
                if (due >= 0 && now >= due) buffer[target].requested = 1;
            end

            // acceptance, against the buffer of this cycle
            early = 1;
            foreach (buffer[i]) if (!buffer[i].member) early = 0;

            // pop, and the start of the open frame
            if (head_valid && head_pop && buffer.size() > 0) begin
                entry = buffer.pop_front();
                if (entry.granted && !entry.skip) begin
                    cursor = entry.drop ? C_DROP : C_RUN;
                    cursor_col = 0;
                    cursor_row = 0;
                    cursor_beats = entry.width / PIXELS_PER_CLOCK;
                    cursor_rows = entry.height;
                    void'(follow(1'b0, entry.tlast));
                    foreach (buffer[i]) buffer[i].member = follow(buffer[i].tuser, buffer[i].tlast);
                end
            end

            if (s_axis_tvalid && s_axis_tready) begin
                entry = '{default: 0};
                entry.tuser = s_axis_tuser;
                entry.tlast = s_axis_tlast;
                entry.early = s_axis_tuser && early;
                entry.accepted = now;
                entry.head = -1;
                entry.member = follow(s_axis_tuser, s_axis_tlast);
                buffer.push_back(entry);
            end
            if (buffer.size() > 0 && buffer[0].head < 0) buffer[0].head = now + 1;
            now++;
        end
    end

    // COVERS
    c_pad_row_end :
    cover property (@(posedge clk) disable iff (!rst_n) accept && ing_pad && row_open && !row_padded);

    c_pad_row_start :
    cover property (@(posedge clk) disable iff (!rst_n) accept && ing_pad && !row_open);

    /* verilator lint_on SYNCASYNCNET */

endmodule
