// Invariants of a ring store: RAM ports, row counts and allocation.
module stn_dm_ring_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter ROWS             = 8,
    parameter HALF             = 2,
    parameter PW               = 12,
    parameter WORD_BEATS       = 1,
    parameter EXT_ALLOC        = 0
) (
    clk,
    rst_n,
    src_valid,
    ring_ready,
    src_alloc,
    ring_free,
    ring_issue,
    sched_word_start,
    ram_wr_req,
    ram_rd_req,
    rows_alloc,
    rows_done,
    rows_released,
    wr_valid_s1,
    wr_row_open
);

    `include "stn_consts.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    input wire clk;
    input wire rst_n;
    input wire src_valid;
    input wire ring_ready;
    input wire src_alloc;
    input wire ring_free;
    input wire ring_issue;
    input wire sched_word_start;
    input wire [ROWS-1:0] ram_wr_req;
    input wire [ROWS-1:0] ram_rd_req;
    input wire [CNT_W-1:0] rows_alloc;
    input wire [CNT_W-1:0] rows_done;
    input wire [CNT_W-1:0] rows_released;
    input wire wr_valid_s1;
    input wire wr_row_open;

    localparam [CNT_W-1:0] RING_ROWS = ROWS[CNT_W-1:0];

    wire [CNT_W-1:0] held = rows_alloc - rows_released;
    wire [CNT_W-1:0] complete = rows_done - rows_released;
    wire [CNT_W-1:0] unwritten = rows_alloc - rows_done;

    // RELEASED SLOT
    // Slot of the oldest row still held, followed from the released count.
    logic [CNT_W-1:0] rel_slot_q;
    logic [CNT_W-1:0] released_q;
    wire  [CNT_W-1:0] released_step = rows_released - released_q;
    wire  [CNT_W-1:0] rel_slot = CNT_W'((int'(rel_slot_q) + int'(released_step)) % ROWS);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rel_slot_q <= '0;
            released_q <= '0;
        end else begin
            rel_slot_q <= rel_slot;
            released_q <= rows_released;
        end
    end

    // ONE ACCESS PER RAM AND CLOCK, COMPLETE ROWS ONLY
    genvar k;
    generate
        for (k = 0; k < ROWS; k = k + 1) begin : g_slot
            wire [CNT_W-1:0] age = CNT_W'((k - int'(rel_slot) + ROWS) % ROWS);
            wire             slot_complete = (age < complete);

            a_one_access :
            assert property (@(posedge clk) disable iff (!rst_n) !(ram_wr_req[k] && ram_rd_req[k]))
            else $error("row RAM %0d written and read in one clock", k);

            c_one_access :
            cover property (@(posedge clk) disable iff (!rst_n) ram_rd_req[k] && (ram_wr_req != '0));

            a_read_complete :
            assert property (@(posedge clk) disable iff (!rst_n) ram_rd_req[k] |-> slot_complete)
            else $error("read of ring row %0d, which holds no complete row (age %0d, %0d complete)", k, age, complete);

            c_read_complete :
            cover property (@(posedge clk) disable iff (!rst_n) ram_rd_req[k] && (age + 1'b1 == complete));

            // Rows that are complete and not released may still be read by a window.
            a_write_unread :
            assert property (@(posedge clk) disable iff (!rst_n) ram_wr_req[k] |-> !slot_complete)
            else $error("write into ring row %0d, which a window can still read (age %0d, %0d complete)", k, age,
                        complete);

            c_write_unread :
            cover property (@(posedge clk) disable iff (!rst_n) ram_wr_req[k] && (complete + 1'b1 == RING_ROWS));
        end
    endgenerate

    // ROW COUNTS
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n) (held <= RING_ROWS) && (complete <= held))
    else $error("ring holds %0d rows, %0d complete", held, complete);

    c_held :
    cover property (@(posedge clk) disable iff (!rst_n) held == RING_ROWS);

    a_free_level :
    assert property (@(posedge clk) disable iff (!rst_n) ring_free == (held < RING_ROWS))
    else $error("ring_free %0b with %0d rows held", ring_free, held);

    c_free_level :
    cover property (@(posedge clk) disable iff (!rst_n) !ring_free ##1 ring_free);

    // ALLOCATION
    a_write_allocated :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid_s1 |-> (unwritten != 0) && (unwritten <= RING_ROWS))
    else $error("write into a row that is not allocated (%0d allocated rows not complete)", unwritten);

    c_write_allocated :
    cover property (@(posedge clk) disable iff (!rst_n) wr_valid_s1 && (held == RING_ROWS));

    generate
        if (EXT_ALLOC != 0) begin : g_ext_alloc
            a_alloc_free :
            assert property (@(posedge clk) disable iff (!rst_n) src_alloc |-> ring_free)
            else $error("src_alloc while no row is free");

            c_alloc_free :
            cover property (@(posedge clk) disable iff (!rst_n) src_alloc && (held + 1'b1 == RING_ROWS));

            a_never_refused :
            assert property (@(posedge clk) disable iff (!rst_n) ring_ready)
            else $error("ring_ready low with external allocation");

            c_never_refused :
            cover property (@(posedge clk) disable iff (!rst_n) src_valid && !ring_free);
        end else begin : g_own_alloc
            a_ready_in_row :
            assert property (@(posedge clk) disable iff (!rst_n) wr_row_open |-> ring_ready)
            else $error("ring_ready low inside a row");

            c_ready_in_row :
            cover property (@(posedge clk) disable iff (!rst_n) src_valid && !ring_ready);
        end
    endgenerate

    // PACKED READS
    // A beat reads the RAMs only when it opens a word, and every issue reads at least the center row.
    a_read_on_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ram_rd_req != '0) == (ring_issue && sched_word_start))
    else $error("row RAM read %b with issue %b, word start %b", ram_rd_req, ring_issue, sched_word_start);

    generate
        if (WORD_BEATS > 1) begin : g_packed
            c_read_on_word :
            cover property (@(posedge clk) disable iff (!rst_n) ring_issue && !sched_word_start);

            c_stall_in_word :
            cover property (@(posedge clk) disable iff (!rst_n)
                ring_issue && sched_word_start ##1 !ring_issue ##1 ring_issue && !sched_word_start);
        end
    endgenerate

    /* verilator lint_on SYNCASYNCNET */

endmodule
