// Invariants of one pyramid level: row order of its stream, store occupancy, RAM ports and refusals.
module stn_ltm_pyramid_chk #(
    parameter LEVEL    = 1,
    parameter ROWS     = 18,
    parameter BUF_ROWS = 6
) (
    clk,
    rst_n,
    regs_cfg,
    st_wr_valid,
    st_wr_ctx,
    st_wr_sof,
    st_wr_eol,
    st_full,
    st_rows_done,
    rows_alloc,
    rows_freed,
    ram_wr_req,
    ram_rd_req,
    buf_wr_req,
    buf_rd_req,
    ring_free
);

    `include "stn_ltm_consts.vh"

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam SHIFT = LEVEL + 1;

    input wire clk;
    input wire rst_n;
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    input wire st_wr_valid;
    input wire st_wr_ctx;
    input wire st_wr_sof;
    input wire st_wr_eol;
    input wire st_full;
    input wire [CNT_W-1:0] st_rows_done;
    input wire [CNT_W-1:0] rows_alloc;
    input wire [CNT_W-1:0] rows_freed;
    input wire [ROWS-1:0] ram_wr_req;
    input wire [ROWS-1:0] ram_rd_req;
    input wire [BUF_ROWS-1:0] buf_wr_req;
    input wire [BUF_ROWS-1:0] buf_rd_req;
    input wire ring_free;

    // LEVEL SIZE OF THE WRITTEN FRAME
    function automatic int level_size(input int full);
        return (full + (1 << SHIFT) - 1) >> SHIFT;
    endfunction

    // Only the geometry of the context is read.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LTM_CFG_W-1:0] cfg = st_wr_ctx ? regs_cfg[LTM_CFG_W+:LTM_CFG_W] : regs_cfg[0+:LTM_CFG_W];
    /* verilator lint_on UNUSEDSIGNAL */
    int width;
    int height;

    always_comb begin
        width  = level_size(int'(cfg[LTM_CFG_WIDTH_LSB+:WIDTH_W]));
        height = level_size(int'(cfg[LTM_CFG_HEIGHT_LSB+:HEIGHT_W]));
    end

    // ROW ORDER
    int col;
    int row;
    bit in_frame;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            col <= 0;
            row <= 0;
            in_frame <= 1'b0;
        end else if (st_wr_valid) begin
            if (st_wr_sof) begin
                assert (!in_frame && col == 0)
                else $error("G%0d: start of frame inside a frame", LEVEL);
            end else begin
                assert (in_frame)
                else $error("G%0d: sample outside a frame", LEVEL);
            end
            if (st_wr_eol) begin
                assert (col + 1 == width)
                else $error("G%0d: row %0d has %0d samples, not %0d", LEVEL, row, col + 1, width);
                col <= 0;
                if ((st_wr_sof ? 0 : row) + 1 == height) begin
                    row <= 0;
                    in_frame <= 1'b0;
                end else begin
                    row <= (st_wr_sof ? 0 : row) + 1;
                    in_frame <= 1'b1;
                end
            end else begin
                assert (col + 1 < width)
                else $error("G%0d: row %0d runs past %0d samples", LEVEL, row, width);
                col <= col + 1;
                if (st_wr_sof) row <= 0;
                in_frame <= 1'b1;
            end
        end
    end

    // OCCUPANCY
    wire [CNT_W-1:0] held = rows_alloc - rows_freed;
    wire [CNT_W-1:0] done_ahead = st_rows_done - rows_freed;

    a_held :
    assert property (@(posedge clk) disable iff (!rst_n) held <= ROWS)
    else $error("G%0d store holds %0d rows", LEVEL, held);

    a_done :
    assert property (@(posedge clk) disable iff (!rst_n) done_ahead <= held)
    else $error("G%0d store: more rows complete than allocated", LEVEL);

    // ONE ACCESS PER RAM
    a_store_ram :
    assert property (@(posedge clk) disable iff (!rst_n) (ram_wr_req & ram_rd_req) == '0)
    else $error("G%0d store: a row RAM is read and written in one clock", LEVEL);

    a_buffer_ram :
    assert property (@(posedge clk) disable iff (!rst_n) (buf_wr_req & buf_rd_req) == '0)
    else $error("G%0d reduce: a row buffer is read and written in one clock", LEVEL);

    // REFUSALS
    a_refused :
    assert property (@(posedge clk) disable iff (!rst_n) !(st_full && ring_free))
    else $error("G%0d store refused a row while the raw ring had a free row", LEVEL);

    a_full :
    assert property (@(posedge clk) disable iff (!rst_n) !st_full)
    else $error("G%0d store refused a row", LEVEL);

endmodule
