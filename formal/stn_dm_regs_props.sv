module stn_dm_regs_props #(
    parameter PIXELS_PER_CLOCK = 2,
    parameter MAX_WIDTH        = 32,
    parameter MAX_HEIGHT       = 16
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    ing_sof_req,
    ing_sof_missing,
    ing_err,
    ing_err_ctx,
    ing_cfg_err,
    ing_in_frame,
    green_stat_valid,
    green_stat_ctx,
    green_stat_h,
    green_stat_v,
    out_frame_done,
    out_done_ctx,
    out_row_flag,
    out_flag_ctx
);

    `include "stn_dm_defs.vh"

    localparam AGE_W = 3;

    input wire clk;
    input wire rst_n;
    input wire psel;
    input wire penable;
    input wire pwrite;
    input wire [APB_AW-1:0] paddr;
    input wire [31:0] pwdata;
    input wire [3:0] pstrb;
    input wire [2:0] pprot;
    input wire ing_sof_req;
    input wire ing_sof_missing;
    input wire [3:0] ing_err;
    input wire ing_err_ctx;
    input wire ing_cfg_err;
    input wire ing_in_frame;
    input wire green_stat_valid;
    input wire green_stat_ctx;
    input wire [DM_PPC-1:0] green_stat_h;
    input wire [DM_PPC-1:0] green_stat_v;
    input wire out_frame_done;
    input wire out_done_ctx;
    input wire out_row_flag;
    input wire out_flag_ctx;

    wire [31:0] prdata;
    wire pready;
    wire pslverr;
    wire [NUM_CTX*DM_CFG_W-1:0] regs_cfg;
    wire regs_sof_ack;
    wire regs_sof_drop;
    wire regs_sof_ctx;
    wire irq_frame_done;
    wire irq_error;

    stn_dm_regs #(
        .PIXELS_PER_CLOCK(PIXELS_PER_CLOCK),
        .MAX_WIDTH       (MAX_WIDTH),
        .MAX_HEIGHT      (MAX_HEIGHT)
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .psel            (psel),
        .penable         (penable),
        .pwrite          (pwrite),
        .paddr           (paddr),
        .pwdata          (pwdata),
        .pstrb           (pstrb),
        .pprot           (pprot),
        .prdata          (prdata),
        .pready          (pready),
        .pslverr         (pslverr),
        .regs_cfg        (regs_cfg),
        .ing_sof_req     (ing_sof_req),
        .ing_sof_missing (ing_sof_missing),
        .regs_sof_ack    (regs_sof_ack),
        .regs_sof_drop   (regs_sof_drop),
        .regs_sof_ctx    (regs_sof_ctx),
        .ing_err         (ing_err),
        .ing_err_ctx     (ing_err_ctx),
        .ing_cfg_err     (ing_cfg_err),
        .ing_in_frame    (ing_in_frame),
        .green_stat_valid(green_stat_valid),
        .green_stat_ctx  (green_stat_ctx),
        .green_stat_h    (green_stat_h),
        .green_stat_v    (green_stat_v),
        .out_frame_done  (out_frame_done),
        .out_done_ctx    (out_done_ctx),
        .out_row_flag    (out_row_flag),
        .out_flag_ctx    (out_flag_ctx),
        .irq_frame_done  (irq_frame_done),
        .irq_error       (irq_error)
    );

    wire [DM_CFG_W-1:0] ctx0 = regs_cfg[0+:DM_CFG_W];
    wire [DM_CFG_W-1:0] ctx1 = regs_cfg[DM_CFG_W+:DM_CFG_W];
    wire grant = regs_sof_ack && !regs_sof_drop;

    // RESET
    reg started;
    initial started = 1'b0;
    always @(posedge clk) begin
        started <= 1'b1;
    end

    // CONTEXTS SEEN AT THE PORTS
    reg [NUM_CTX-1:0] open_q;
    reg next_q;
    reg next_free_q;  // the next context was free in the previous clock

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
    // The request is answered against the registers it saw when it rose.
    reg pending_q;
    reg [AGE_W-1:0] age_q;
    reg ack_q;
    reg legal_q;
    reg [DM_CFG_W-1:0] shadow_q;

    wire rise = ing_sof_req && !pending_q && !ack_q;
    wire [AGE_W-1:0] age = pending_q ? age_q : {AGE_W{1'b0}};

    wire [WIDTH_W-1:0] reg_width = u_dut.width_q;
    wire [HEIGHT_W-1:0] reg_height = u_dut.height_q;
    wire reg_legal = (reg_width >= MIN_WIDTH) && (reg_width <= MAX_WIDTH) && (reg_width % 4 == 0) &&
        (reg_height >= MIN_HEIGHT) && (reg_height <= MAX_HEIGHT) && (reg_height % 2 == 0);

    wire [WIDTH_W-1:0] held_width = shadow_q[DM_CFG_WIDTH_LSB+:WIDTH_W];
    wire [HEIGHT_W-1:0] held_height = shadow_q[DM_CFG_HEIGHT_LSB+:HEIGHT_W];
    wire held_legal = (held_width >= MIN_WIDTH) && (held_width <= MAX_WIDTH) && (held_width % 4 == 0) &&
        (held_height >= MIN_HEIGHT) && (held_height <= MAX_HEIGHT) && (held_height % 2 == 0);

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
                shadow_q  <= u_dut.shadow_cfg;
            end else if (pending_q && (age_q != {AGE_W{1'b1}})) begin
                age_q <= age_q + 1'b1;
            end
        end
    end

    // PREVIOUS CLOCK
    reg running_q;
    reg [DM_CFG_W-1:0] ctx0_q;
    reg [DM_CFG_W-1:0] ctx1_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running_q <= 1'b0;
            ctx0_q    <= {DM_CFG_W{1'b0}};
            ctx1_q    <= {DM_CFG_W{1'b0}};
        end else begin
            running_q <= 1'b1;
            ctx0_q    <= ctx0;
            ctx1_q    <= ctx1;
        end
    end

    // ENVIRONMENT
    // The ingress holds its request until the answer and drops it in the next
    // clock. Frames leave the output in the order they were granted.
    always @(*) begin
        if (!started) begin
            assume (!rst_n);
        end
        if (rst_n) begin
            if (pending_q) begin
                assume (ing_sof_req);
            end
            if (ack_q) begin
                assume (!ing_sof_req);
            end
            if (out_frame_done) begin
                assume (open_q[out_done_ctx]);
                if (open_q == {NUM_CTX{1'b1}}) begin
                    assume (out_done_ctx == next_q);
                end
            end
        end
    end

    // ASSERTIONS
    always @(posedge clk) begin
        if (rst_n) begin
            // bookkeeping that induction needs
            assert (u_dut.ctx_open == (open_q | ({NUM_CTX{grant}} & (2'b01 << regs_sof_ctx))));
            assert (u_dut.next_ctx_q == (grant ? !regs_sof_ctx : next_q));
            assert (!open_q[next_q] || open_q[!next_q]);
            if (!pending_q) begin
                assert (u_dut.sof_state == 2'd0);
            end else begin
                assert (u_dut.snapshot_q == shadow_q);
                assert (legal_q == held_legal);
                assert (legal_q || (age <= 2));
                if (age == 1) begin
                    assert (u_dut.sof_state == 2'd1);
                end
                if (age >= 2) begin
                    assert ((u_dut.sof_state == 2'd2) || (u_dut.sof_state == 2'd3));
                    assert ((u_dut.sof_state == 2'd3) == regs_sof_ack);
                end
            end
            if (regs_sof_ack) begin
                assert (pending_q);
                assert (u_dut.sof_state == 2'd3);
            end

            // answer and its timing
            if (regs_sof_drop) begin
                assert (regs_sof_ack);
                assert (age == 2);
                assert (!legal_q);
            end
            if (pending_q && (age == 2) && !legal_q) begin
                assert (regs_sof_drop);
            end
            if (grant) begin
                assert (legal_q);
                assert (age >= 3);
                assert (next_free_q);
            end
            if (pending_q && legal_q && (age >= 3) && next_free_q) begin
                assert (grant);
            end

            // contexts in turn, never reloaded while open
            if (grant) begin
                assert (regs_sof_ctx == next_q);
                assert (!open_q[regs_sof_ctx]);
                assert ((regs_sof_ctx ? ctx1 : ctx0) == shadow_q);
            end
            if (running_q && (ctx0 != ctx0_q)) begin
                assert (grant && !regs_sof_ctx);
            end
            if (running_q && (ctx1 != ctx1_q)) begin
                assert (grant && regs_sof_ctx);
            end

            // reachability
            cover (grant && (age == 5));
            cover (grant && open_q[!regs_sof_ctx]);
            cover (out_frame_done && pending_q && open_q[next_q]);
            cover (regs_sof_drop);
        end
    end

endmodule
