// Invariants of stn_dm_regs: frame-start handshake, contexts in turn, context stability and APB response.
module stn_dm_regs_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter MAX_HEIGHT       = 4096
) (
    clk,
    rst_n,
    psel,
    penable,
    pready,
    pslverr,
    regs_cfg,
    ing_sof_req,
    regs_sof_ack,
    regs_sof_drop,
    regs_sof_ctx,
    out_frame_done,
    out_done_ctx,
    irq_frame_done,
    irq_error
);

    `include "stn_dm_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire psel;
    input wire penable;
    input wire pready;
    input wire pslverr;
    input wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    input wire ing_sof_req;
    input wire regs_sof_ack;
    input wire regs_sof_drop;
    input wire regs_sof_ctx;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire irq_frame_done;
    input wire irq_error;

    // OPEN CONTEXTS FROM THE PORTS
    reg [NUM_CTX-1:0] open_q;
    reg next_q;
    reg waited_q;  // the pending start has seen its context still open
    wire grant = regs_sof_ack && !regs_sof_drop;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            open_q   <= {NUM_CTX{1'b0}};
            next_q   <= 1'b0;
            waited_q <= 1'b0;
        end else begin
            if (regs_sof_ack) begin
                waited_q <= 1'b0;
            end else if (ing_sof_req && open_q[next_q]) begin
                waited_q <= 1'b1;
            end
            if (grant) begin
                open_q[regs_sof_ctx] <= 1'b1;
                next_q <= !regs_sof_ctx;
            end
            if (out_frame_done) begin
                open_q[out_done_ctx] <= 1'b0;
            end
        end
    end

    // FRAME-START HANDSHAKE
    a_ack_req :
    assert property (@(posedge clk) disable iff (!rst_n) regs_sof_ack |-> ing_sof_req)
    else $error("frame start answered without a request");

    a_ack_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) regs_sof_ack |=> !regs_sof_ack)
    else $error("frame-start answer longer than one cycle");

    a_drop_ack :
    assert property (@(posedge clk) disable iff (!rst_n) regs_sof_drop |-> regs_sof_ack)
    else $error("drop without an answer");

    // CONTEXTS
    a_turn :
    assert property (@(posedge clk) disable iff (!rst_n) grant |-> (regs_sof_ctx == next_q))
    else $error("frame took context %0d out of turn", regs_sof_ctx);

    a_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n) grant |-> !open_q[regs_sof_ctx])
    else $error("frame took context %0d while it was open", regs_sof_ctx);

    a_close_open :
    assert property (@(posedge clk) disable iff (!rst_n) out_frame_done |-> open_q[out_done_ctx])
    else $error("context %0d closed while it was not open", out_done_ctx);

    genvar c;
    generate
        for (c = 0; c < NUM_CTX; c = c + 1) begin : g_ctx
            // The context is loaded with the answer's edge and then held until the close.
            a_ctx_stable :
            assert property (@(posedge clk) disable iff (!rst_n)
                open_q[c] && $past(open_q[c]) && $past(rst_n) |-> $stable(regs_cfg[c*DM_CFG_W+:DM_CFG_W]))
            else $error("context %0d changed while its frame was open", c);

            c_both_open :
            cover property (@(posedge clk) disable iff (!rst_n) open_q == {NUM_CTX{1'b1}} && ing_sof_req);
        end
    endgenerate

    // APB RESPONSE
    a_pready_reset :
    assert property (@(posedge clk) pready == rst_n)
    else $error("pready differs from the synchronized reset");

    a_slverr_access :
    assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
    else $error("pslverr outside an access cycle");

    a_irq_reset :
    assert property (@(posedge clk) !rst_n |-> !irq_frame_done && !irq_error)
    else $error("interrupt high in reset");

    // COVERS
    c_drop :
    cover property (@(posedge clk) disable iff (!rst_n) regs_sof_ack && regs_sof_drop);

    c_grant_wait :
    cover property (@(posedge clk) disable iff (!rst_n) waited_q && grant);

    c_close_while_waiting :
    cover property (@(posedge clk) disable iff (!rst_n) out_frame_done && ing_sof_req && open_q[next_q]);

    c_slverr :
    cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule
