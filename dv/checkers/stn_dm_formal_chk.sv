// Concurrent forms of the demosaic proofs in formal/, bound to the same units.

// The checkers share one file, next to the proofs they mirror.
/* verilator lint_off DECLFILENAME */

// FRAME CONTEXTS
module stn_dm_formal_regs_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    clk,
    rst_n,
    regs_cfg,
    ing_sof_req,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_ctx,
    out_frame_done,
    out_done_ctx,
    width_q,
    height_q,
    shadow_cfg
);

    `include "stn_dm_defs.vh"

    localparam AGE_W = 3;
    localparam [WIDTH_W-1:0] WIDTH_MAX = MAX_WIDTH[WIDTH_W-1:0];
    localparam [HEIGHT_W-1:0] HEIGHT_MAX = MAX_HEIGHT[HEIGHT_W-1:0];

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    input wire ing_sof_req;
    input wire regs_sof_ack;
    input wire regs_sof_drop;
    input wire regs_sof_ctx;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire [WIDTH_W-1:0] width_q;
    input wire [HEIGHT_W-1:0] height_q;
    input wire [DM_CFG_W-1:0] shadow_cfg;

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    wire grant = regs_sof_ack && !regs_sof_drop;

    // CONTEXTS SEEN AT THE PORTS
    reg [NUM_CTX-1:0] open_q;
    reg next_q;
    reg next_free_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            open_q      <= {NUM_CTX{1'b0}};
            next_q      <= 1'b0;
            next_free_q <= 1'b0;
        end else begin
            next_free_q <= !open_q[next_q];
            if (grant) begin
                open_q[regs_sof_ctx] <= 1'b1;
                next_q <= !regs_sof_ctx;
            end
            if (out_frame_done) begin
                open_q[out_done_ctx] <= 1'b0;
            end
        end
    end

    // PENDING REQUEST
    reg pending_q;
    reg [AGE_W-1:0] age_q;
    reg ack_q;
    reg legal_q;
    reg [DM_CFG_W-1:0] shadow_q;

    wire rise = ing_sof_req && !pending_q && !ack_q;
    wire [AGE_W-1:0] age = pending_q ? age_q : {AGE_W{1'b0}};
    wire reg_legal = (width_q >= MIN_WIDTH) && (width_q <= WIDTH_MAX) && (width_q % 4 == 0) &&
        (height_q >= MIN_HEIGHT) && (height_q <= HEIGHT_MAX) && (height_q % 2 == 0);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pending_q <= 1'b0;
            age_q     <= {AGE_W{1'b0}};
            ack_q     <= 1'b0;
            legal_q   <= 1'b0;
            shadow_q  <= {DM_CFG_W{1'b0}};
        end else begin
            ack_q <= regs_sof_ack;
            if (regs_sof_ack) begin
                pending_q <= 1'b0;
            end else if (rise) begin
                pending_q <= 1'b1;
                age_q     <= 1;
                legal_q   <= reg_legal;
                shadow_q  <= shadow_cfg;
            end else if (pending_q && (age_q != {AGE_W{1'b1}})) begin
                age_q <= age_q + 1'b1;
            end
        end
    end

    reg running_q;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running_q <= 1'b0;
        end else begin
            running_q <= 1'b1;
        end
    end

    // ENVIRONMENT OF THE PROOF
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> ing_sof_req)
    else $error("frame-start request withdrawn before its answer");

    a_req_gap :
    assert property (@(posedge clk) disable iff (!rst_n) ack_q |-> !ing_sof_req)
    else $error("frame-start request high in the clock after its answer");

    a_close_open :
    assert property (@(posedge clk) disable iff (!rst_n) out_frame_done |-> open_q[out_done_ctx])
    else $error("context %0d closed while not open", out_done_ctx);

    a_close_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_frame_done && (open_q == {NUM_CTX{1'b1}}) |-> (out_done_ctx == next_q))
    else $error("context %0d closed ahead of the older frame", out_done_ctx);

    // ANSWER TIMING
    a_drop_time :
    assert property (@(posedge clk) disable iff (!rst_n) regs_sof_drop |-> regs_sof_ack && (age == 2) && !legal_q)
    else $error("frame dropped %0d clocks after the request, legal %0d", $sampled(age), $sampled(legal_q));

    a_drop_due :
    assert property (@(posedge clk) disable iff (!rst_n) pending_q && (age == 2) && !legal_q |-> regs_sof_drop)
    else $error("illegal frame not dropped 2 clocks after the request");

    a_grant_time :
    assert property (@(posedge clk) disable iff (!rst_n) grant |-> legal_q && (age >= 3) && next_free_q)
    else $error("frame granted early: %0d clocks after the request", $sampled(age));

    a_grant_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q && legal_q && (age >= 3) && next_free_q |-> grant)
    else $error("frame not granted 1 clock after its context became free");

    // CONTEXT LOADS
    a_grant_closed :
    assert property (@(posedge clk) disable iff (!rst_n) grant |-> !open_q[regs_sof_ctx] && (regs_sof_ctx == next_q))
    else $error("frame granted context %0d while open or out of turn", regs_sof_ctx);

    a_grant_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant |-> (regs_cfg[regs_sof_ctx*DM_CFG_W+:DM_CFG_W] == shadow_q))
    else $error("context %0d loaded with other than the registers at the request", regs_sof_ctx);

    genvar c;
    generate
        for (c = 0; c < NUM_CTX; c = c + 1) begin : g_ctx
            a_load_grant :
            assert property (@(posedge clk) disable iff (!rst_n)
                running_q && !$stable(regs_cfg[c*DM_CFG_W+:DM_CFG_W]) |-> grant && (regs_sof_ctx == c))
            else $error("context %0d changed without a grant", c);
        end
    endgenerate

    c_grant_late :
    cover property (@(posedge clk) disable iff (!rst_n) grant && (age >= 5));

    /* verilator lint_on SYNCASYNCNET */

endmodule

// OUTPUT FIFO UNDER CREDITS
module stn_dm_formal_fifo_chk #(
    parameter DATA_W  = 32,
    parameter DEPTH   = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_reserve,
    input wire               in_credit,
    input wire               in_valid,
    input wire [ DATA_W-1:0] in_data,
    input wire               out_valid,
    input wire               out_ready,
    input wire [ DATA_W-1:0] out_data,
    input wire [LEVEL_W-1:0] level,
    input wire [LEVEL_W-1:0] free_count
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

    wire pop = out_valid && out_ready;
    wire [31:0] free_wide = {{(32 - LEVEL_W) {1'b0}}, free_count};
    wire [31:0] level_wide = {{(32 - LEVEL_W) {1'b0}}, level};

    // Issued beats not yet written
    integer flight;
    reg running;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flight  <= 0;
            running <= 1'b0;
        end else begin
            flight  <= flight + in_reserve - in_valid;
            running <= 1'b1;
        end
    end

    // Reference queue
    reg [DATA_W-1:0] model[0:DEPTH-1];
    integer model_wr;
    integer model_rd;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            model_wr <= 0;
            model_rd <= 0;
        end else begin
            if (in_valid) begin
                model[model_wr%DEPTH] <= in_data;
                model_wr <= model_wr + 1;
            end
            if (pop) begin
                model_rd <= model_rd + 1;
            end
        end
    end

    // ENVIRONMENT OF THE PROOF
    a_reserve_credit :
    assert property (@(posedge clk) disable iff (!rst_n) in_reserve |-> in_credit)
    else $error("entry reserved without a credit");

    a_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (flight > 0))
    else $error("beat written that was never issued");

    // ACCOUNTING
    a_entries :
    assert property (@(posedge clk) disable iff (!rst_n) free_wide + level_wide + flight == DEPTH)
    else $error("free %0d + filled %0d + in flight %0d is not %0d", $sampled(free_count), $sampled(level),
                $sampled(flight), DEPTH);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) (level == FULL) |-> !in_valid)
    else $error("beat written into a full output FIFO");

    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n) level <= FULL)
    else $error("output FIFO level %0d above its depth", $sampled(level));

    a_credit_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        running |-> (in_credit == (free_count != {LEVEL_W{1'b0}})))
    else $error("credit does not follow the free count");

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) pop |-> (out_data == model[model_rd%DEPTH]))
    else $error("output FIFO head is not the oldest beat written");

    /* verilator lint_on SYNCASYNCNET */

endmodule

// ROW RING
module stn_dm_formal_ring_chk #(
    parameter ROWS = 8,
    parameter HALF = 2
) (
    clk,
    rst_n,
    ring_alloc,
    ram_write,
    ram_read,
    row_complete,
    complete_slot,
    rows_alloc,
    rows_done,
    rows_released,
    sched_release,
    active,
    stream_mask,
    plan_mask,
    plan_slot,
    plan_below
);

    `include "stn_consts.vh"

    localparam REL_W = $clog2(HALF + 2);
    localparam [CNT_W-1:0] RING_ROWS = ROWS[CNT_W-1:0];

    input wire clk;
    input wire rst_n;
    input wire ring_alloc;
    input wire [ROWS-1:0] ram_write;
    input wire [ROWS-1:0] ram_read;
    input wire row_complete;
    input wire [ROWS-1:0] complete_slot;
    input wire [CNT_W-1:0] rows_alloc;
    input wire [CNT_W-1:0] rows_done;
    input wire [CNT_W-1:0] rows_released;
    input wire [REL_W-1:0] sched_release;
    input wire active;
    input wire [ROWS-1:0] stream_mask;
    input wire [ROWS-1:0] plan_mask;
    input wire [ROWS-1:0] plan_slot;
    input wire [REL_W-1:0] plan_below;

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    function [ROWS-1:0] one_hot;
        input integer index;
        begin
            one_hot = {{(ROWS - 1) {1'b0}}, 1'b1} << index;
        end
    endfunction

    // Centers started and rows released, with the slot of the next of each
    reg [CNT_W-1:0] center_count;
    integer center_slot;
    integer release_slot;
    reg [ROWS-1:0] complete_mask;
    reg [ROWS-1:0] release_mask;
    integer r;

    always @(*) begin
        release_mask = {ROWS{1'b0}};
        for (r = 0; r <= HALF; r = r + 1) begin
            if (r < sched_release) begin
                release_mask = release_mask | one_hot((release_slot + r) % ROWS);
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            center_count  <= {CNT_W{1'b0}};
            center_slot   <= 0;
            release_slot  <= 0;
            complete_mask <= {ROWS{1'b0}};
        end else begin
            if (ring_alloc) begin
                center_count <= center_count + 1'b1;
                center_slot  <= (center_slot + 1) % ROWS;
            end
            release_slot  <= (release_slot + {{(32 - REL_W) {1'b0}}, sched_release}) % ROWS;
            complete_mask <= (complete_mask & ~release_mask) | ({ROWS{row_complete}} & complete_slot);
        end
    end

    wire [ROWS-1:0] read_rows = active ? stream_mask : plan_mask;
    wire [CNT_W-1:0] held = rows_alloc - rows_released;
    wire [CNT_W-1:0] complete = rows_done - rows_released;
    wire [CNT_W-1:0] centered = center_count - rows_released;
    wire [CNT_W-1:0] waiting = rows_done - center_count;

    // COUNTS
    a_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (complete <= held) && (held <= RING_ROWS) && (centered <= RING_ROWS) && (waiting <= RING_ROWS))
    else $error("ring counts out of order: allocated %0d, complete %0d, centered %0d, released %0d",
                $sampled(rows_alloc), $sampled(rows_done), $sampled(center_count), $sampled(rows_released));

    // WINDOW ROWS
    a_window_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        (active || ring_alloc) |-> ((read_rows & ~complete_mask) == {ROWS{1'b0}}))
    else $error("window reads slots %b that hold no complete row", $sampled(read_rows & ~complete_mask));

    a_window_not_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        (active || ring_alloc) |-> ((read_rows & ram_write) == {ROWS{1'b0}}))
    else $error("slot %b written while the streaming window reads it", $sampled(ram_write));

    a_complete_not_written :
    assert property (@(posedge clk) disable iff (!rst_n) (ram_write & complete_mask) == {ROWS{1'b0}})
    else $error("complete row in slot %b overwritten before its release", $sampled(ram_write));

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) (ram_write & ram_read) == {ROWS{1'b0}})
    else $error("row RAM read and written in one clock");

    // CENTERS IN STREAM ORDER
    a_center_slot :
    assert property (@(posedge clk) disable iff (!rst_n) plan_slot == one_hot(center_slot))
    else $error("planned center in slot %b, expected slot %0d", $sampled(plan_slot), $sampled(center_slot));

    a_center_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_alloc |-> ((plan_mask & plan_slot) != {ROWS{1'b0}}) && (waiting > {{(CNT_W - REL_W) {1'b0}}, plan_below}))
    else $error("row started before the rows of its window were complete");

    /* verilator lint_on SYNCASYNCNET */

endmodule
