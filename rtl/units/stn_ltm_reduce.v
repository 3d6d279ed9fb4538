// One pyramid reduce step: 5-tap horizontal filter with decimation, then the vertical filter over buffered rows.
module stn_ltm_reduce #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter LEVEL            = 0,
    parameter IN_LANES         = 1
) (
    clk,
    rst_n,
    regs_cfg,
    red_in_valid,
    red_in_data,
    red_in_ctx,
    red_in_sof,
    red_in_eol,
    red_in_eof,
    red_valid,
    red_data,
    red_ctx,
    red_sof,
    red_sol,
    red_eol,
    red_eof
);

    `include "stn_ltm_defs.vh"

    // SIZES
    localparam IN_SAMPLES = MAX_WIDTH >> (LEVEL + 1);
    localparam OUT_SAMPLES = IN_SAMPLES / 2;
    localparam IN_BEATS = IN_SAMPLES / IN_LANES;
    localparam X_W = $clog2(IN_BEATS);
    localparam Y_W = HEIGHT_W;
    localparam ROW_SHIFT = LEVEL + 1;  // input rows of this level are ceil(H / 2^ROW_SHIFT)
    localparam BUF_ROWS = LTM_RED_BUF_ROWS;
    localparam LANES = LTM_RED_WORD_SAMPLES;
    localparam LANE_W = $clog2(LANES);
    localparam WORD_W = LANES * LTM_RED_H_W;
    localparam ROW_WORDS = (OUT_SAMPLES + LANES - 1) / LANES;
    localparam WORD_AW = (ROW_WORDS > 1) ? $clog2(ROW_WORDS) : 1;
    localparam RAM_DEPTH = (ROW_WORDS > 1) ? ROW_WORDS : 2;
    localparam READS = 4;  // rows read per vertical sample
    localparam TAPS_W = 5 * LTM_G_W;
    localparam VTAPS_W = 5 * LTM_RED_H_W;

    // ROW KINDS
    localparam MODE_W = 2;
    localparam [MODE_W-1:0] MODE_MID = 2'd0;  // rows y - 4 to y
    localparam [MODE_W-1:0] MODE_TOP = 2'd1;  // y = 2, rows 2 1 0 1 2
    localparam [MODE_W-1:0] MODE_BOTTOM = 2'd2;  // odd last row, rows y - 3 to y and y - 1
    localparam [MODE_W-1:0] MODE_EXTRA = 2'd3;  // extra pass, rows y - 2 y - 1 y y - 1 y - 2
    localparam INFO_W = MODE_W + 5;  // {ctx, mode, vertical, arm, out_sof, out_eof}

    // STAGES (clocks after red_in_valid)
    localparam S_H = 4;  // horizontal sum, and read data of the rows above
    localparam S_OUT = LTM_REDUCE_LAT;

    localparam [LANE_W-1:0] LAST_LANE = LANES - 1;
    localparam [LTM_RED_V_W-1:0] V_ROUND = LTM_RED_ROUND;

    // PORTS
    input wire clk;
    input wire rst_n;
    // Only the height of each context is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CTX*LTM_CFG_W-1:0] regs_cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire red_in_valid;
    input wire [IN_LANES*LTM_G_W-1:0] red_in_data;
    input wire red_in_ctx;
    input wire red_in_sof;
    input wire red_in_eol;
    // The last row is known from the height before it starts.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire red_in_eof;
    /* verilator lint_on UNUSEDSIGNAL */
    output reg red_valid;
    output reg [LTM_G_W-1:0] red_data;
    output reg red_ctx;
    output reg red_sof;
    output reg red_sol;
    output reg red_eol;
    output reg red_eof;

    // LAST INPUT ROW PER CONTEXT
    wire [HEIGHT_W-1:0] height_ctx0 = regs_cfg[LTM_CFG_HEIGHT_LSB+:HEIGHT_W];
    wire [HEIGHT_W-1:0] height_ctx1 = regs_cfg[LTM_CFG_W+LTM_CFG_HEIGHT_LSB+:HEIGHT_W];
    // Heights stay below 2^13, so the top bit of the rounded count is clear.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HEIGHT_W:0] rows_ctx0 = ({1'b0, height_ctx0} + ((1 << ROW_SHIFT) - 1)) >> ROW_SHIFT;
    wire [HEIGHT_W:0] rows_ctx1 = ({1'b0, height_ctx1} + ((1 << ROW_SHIFT) - 1)) >> ROW_SHIFT;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [Y_W-1:0] last_row_ctx0;
    reg [Y_W-1:0] last_row_ctx1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            last_row_ctx0 <= {Y_W{1'b0}};
            last_row_ctx1 <= {Y_W{1'b0}};
        end else begin
            last_row_ctx0 <= rows_ctx0[Y_W-1:0] - 1'b1;
            last_row_ctx1 <= rows_ctx1[Y_W-1:0] - 1'b1;
        end
    end

    // INPUT ROW STATE
    reg [X_W-1:0] x_q;
    reg [Y_W-1:0] y_q;
    wire [Y_W-1:0] y_in = red_in_sof ? {Y_W{1'b0}} : y_q;
    wire in_last_row = (y_in == (red_in_ctx ? last_row_ctx1 : last_row_ctx0));
    wire in_even = !y_in[0];
    wire in_past_top = |y_in[Y_W-1:1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            x_q <= {X_W{1'b0}};
            y_q <= {Y_W{1'b0}};
        end else if (red_in_valid) begin
            if (red_in_eol) begin
                x_q <= {X_W{1'b0}};
                y_q <= y_in + 1'b1;
            end else begin
                x_q <= x_q + 1'b1;
                y_q <= y_in;
            end
        end
    end

    // Row y makes an output row when y is even and at least 2, or when it is the last row.
    // An even last row of an odd-sized level completes two output rows, and the second is
    // the extra pass.
    reg [MODE_W-1:0] in_mode;

    always @(*) begin
        if (!in_even) begin
            in_mode = MODE_BOTTOM;
        end else if (y_in == 2) begin
            in_mode = MODE_TOP;
        end else begin
            in_mode = MODE_MID;
        end
    end

    wire in_vertical = in_even ? in_past_top : in_last_row;
    wire in_arm = in_even && in_last_row;
    wire in_out_sof = (y_in == 2);
    wire in_out_eof = !in_even && in_last_row;
    wire [INFO_W-1:0] in_info = {red_in_ctx, in_mode, in_vertical, in_arm, in_out_sof, in_out_eof};

    // INPUT STAGE
    reg valid_s1;
    reg [IN_LANES*LTM_G_W-1:0] data_s1;
    reg [X_W-1:0] x_s1;
    reg eol_s1;
    reg [INFO_W-1:0] info_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s1 <= 1'b0;
        end else begin
            valid_s1 <= red_in_valid;
        end
    end

    always @(posedge clk) begin
        data_s1 <= red_in_data;
        x_s1    <= x_q;
        eol_s1  <= red_in_eol;
        info_s1 <= in_info;
    end

    // HORIZONTAL TAPS
    // An input completes at most one horizontal sample, except at a row end, where it can
    // complete two. The second waits a clock in extra_taps. The next row's first input
    // completes none, so the two never meet.
    reg primary;
    reg primary_last;
    reg extra;
    reg [TAPS_W-1:0] primary_taps;  // {t4, t3, t2, t1, t0}, t0 the leftmost
    reg [TAPS_W-1:0] extra_taps;

    generate
        if (IN_LANES == 1) begin : g_one_lane
            reg  [LTM_G_W-1:0] back1;
            reg  [LTM_G_W-1:0] back2;
            reg  [LTM_G_W-1:0] back3;
            reg  [LTM_G_W-1:0] back4;
            wire [LTM_G_W-1:0] now = data_s1;

            always @(posedge clk) begin
                if (valid_s1) begin
                    back1 <= now;
                    back2 <= back1;
                    back3 <= back2;
                    back4 <= back3;
                end
            end

            // Sample x completes column (x - 2) / 2 when x is even. At the row end an odd x
            // completes the last column with the right edge mirrored, and an even x also
            // completes one more.
            always @(*) begin
                primary      = valid_s1 && ((!x_s1[0] && |x_s1[X_W-1:1]) || eol_s1);
                primary_last = eol_s1 && x_s1[0];
                extra        = valid_s1 && eol_s1 && !x_s1[0];
                if (eol_s1 && x_s1[0]) begin
                    primary_taps = {back1, now, back1, back2, back3};
                end else if (x_s1 == 2) begin
                    primary_taps = {now, back1, back2, back1, now};
                end else begin
                    primary_taps = {now, back1, back2, back3, back4};
                end
                extra_taps = {back2, back1, now, back1, back2};
            end
        end else begin : g_two_lanes
            reg  [LTM_G_W-1:0] prev0;
            reg  [LTM_G_W-1:0] prev1;
            reg  [LTM_G_W-1:0] older0;
            reg  [LTM_G_W-1:0] older1;
            wire [LTM_G_W-1:0] now0 = data_s1[0+:LTM_G_W];
            wire [LTM_G_W-1:0] now1 = data_s1[LTM_G_W+:LTM_G_W];

            always @(posedge clk) begin
                if (valid_s1) begin
                    prev0  <= now0;
                    prev1  <= now1;
                    older0 <= prev0;
                    older1 <= prev1;
                end
            end

            // Beat t completes column t - 1. Level widths are even here, so the last beat
            // also completes column t with the right edge mirrored.
            always @(*) begin
                primary      = valid_s1 && (x_s1 != {X_W{1'b0}});
                primary_last = 1'b0;
                extra        = valid_s1 && eol_s1;
                if (x_s1 == 1) begin
                    primary_taps = {now0, prev1, prev0, prev1, now0};
                end else begin
                    primary_taps = {now0, prev1, prev0, older1, older0};
                end
                extra_taps = {now0, now1, now0, prev1, prev0};
            end
        end
    endgenerate

    reg extra_wait;
    reg [TAPS_W-1:0] extra_taps_q;
    reg [INFO_W-1:0] extra_info_q;
    reg h_valid_s2;
    reg h_last_s2;
    reg [TAPS_W-1:0] taps_s2;
    reg [INFO_W-1:0] info_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            extra_wait <= 1'b0;
            h_valid_s2 <= 1'b0;
        end else begin
            extra_wait <= extra;
            h_valid_s2 <= primary || extra_wait;
        end
    end

    always @(posedge clk) begin
        if (extra) begin
            extra_taps_q <= extra_taps;
            extra_info_q <= info_s1;
        end
        if (primary) begin
            taps_s2   <= primary_taps;
            info_s2   <= info_s1;
            h_last_s2 <= primary_last;
        end else begin
            taps_s2   <= extra_taps_q;
            info_s2   <= extra_info_q;
            h_last_s2 <= 1'b1;
        end
    end

    // COLUMN COUNT
    // Columns are counted as lane and word of the row buffer, so no divide is needed.
    reg [ LANE_W-1:0] col_lane;
    reg [WORD_AW-1:0] col_word;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            col_lane <= {LANE_W{1'b0}};
            col_word <= {WORD_AW{1'b0}};
        end else if (h_valid_s2) begin
            if (h_last_s2) begin
                col_lane <= {LANE_W{1'b0}};
                col_word <= {WORD_AW{1'b0}};
            end else if (col_lane == LAST_LANE) begin
                col_lane <= {LANE_W{1'b0}};
                col_word <= col_word + 1'b1;
            end else begin
                col_lane <= col_lane + 1'b1;
            end
        end
    end

    // HORIZONTAL SUM
    wire [LTM_G_W-1:0] tap0 = taps_s2[0+:LTM_G_W];
    wire [LTM_G_W-1:0] tap1 = taps_s2[LTM_G_W+:LTM_G_W];
    wire [LTM_G_W-1:0] tap2 = taps_s2[2*LTM_G_W+:LTM_G_W];
    wire [LTM_G_W-1:0] tap3 = taps_s2[3*LTM_G_W+:LTM_G_W];
    wire [LTM_G_W-1:0] tap4 = taps_s2[4*LTM_G_W+:LTM_G_W];
    reg h_valid_s3;
    reg h_valid_s4;
    reg h_last_s3;
    reg h_last_s4;
    reg [LANE_W-1:0] lane_s3;
    reg [LANE_W-1:0] lane_s4;
    reg [WORD_AW-1:0] word_s3;
    reg [WORD_AW-1:0] word_s4;
    reg [INFO_W-1:0] info_s3;
    reg [LTM_G_W:0] h_outer_s3;  // t0 + t4
    reg [LTM_G_W:0] h_inner_s3;  // t1 + t3
    reg [LTM_G_W+2:0] h_center_s3;  // 6 t2
    reg [LTM_RED_H_W-1:0] h_s4;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            h_valid_s3 <= 1'b0;
            h_valid_s4 <= 1'b0;
        end else begin
            h_valid_s3 <= h_valid_s2;
            h_valid_s4 <= h_valid_s3;
        end
    end

    always @(posedge clk) begin
        h_last_s3   <= h_last_s2;
        lane_s3     <= col_lane;
        word_s3     <= col_word;
        info_s3     <= info_s2;
        h_outer_s3  <= {1'b0, tap0} + {1'b0, tap4};
        h_inner_s3  <= {1'b0, tap1} + {1'b0, tap3};
        h_center_s3 <= {1'b0, tap2, 2'b00} + {2'b00, tap2, 1'b0};
        h_last_s4   <= h_last_s3;
        lane_s4     <= lane_s3;
        word_s4     <= word_s3;
        h_s4        <= {3'b000, h_outer_s3} + {1'b0, h_inner_s3, 2'b00} + {1'b0, h_center_s3};
    end

    wire info_ctx_s3 = info_s3[INFO_W-1];
    wire [MODE_W-1:0] info_mode_s3 = info_s3[INFO_W-2-:MODE_W];
    wire info_vertical_s3 = info_s3[3];
    wire info_arm_s3 = info_s3[2];
    wire info_sof_s3 = info_s3[1];
    wire info_eof_s3 = info_s3[0];

    // ROW SLOTS
    // Rows take the six buffers in turn across frames. row_slot is the buffer of the row
    // whose samples are at the read stage, and rotating it gives the rows above.
    reg [BUF_ROWS-1:0] row_slot;  // one-hot
    wire [BUF_ROWS-1:0] slot_up1 = {row_slot[0], row_slot[BUF_ROWS-1:1]};
    wire [BUF_ROWS-1:0] slot_up2 = {slot_up1[0], slot_up1[BUF_ROWS-1:1]};
    wire [BUF_ROWS-1:0] slot_up3 = {slot_up2[0], slot_up2[BUF_ROWS-1:1]};
    wire [BUF_ROWS-1:0] slot_up4 = {slot_up3[0], slot_up3[BUF_ROWS-1:1]};
    reg [BUF_ROWS-1:0] wr_slot_s4;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_slot <= {{(BUF_ROWS - 1) {1'b0}}, 1'b1};
        end else if (h_valid_s3 && h_last_s3) begin
            row_slot <= {row_slot[BUF_ROWS-2:0], row_slot[BUF_ROWS-1]};
        end
    end

    always @(posedge clk) begin
        wr_slot_s4 <= row_slot;
    end

    // EXTRA PASS
    // The extra pass reads rows y - 2, y - 1 and y once row y's last word is written, so
    // it starts two clocks after that row's last sample leaves the read stage.
    reg ext_wait;
    reg ext_run;
    reg ext_ctx;
    reg [LANE_W-1:0] ext_lane;
    reg [WORD_AW-1:0] ext_word;
    reg [LANE_W-1:0] ext_end_lane;
    reg [WORD_AW-1:0] ext_end_word;
    reg [3*BUF_ROWS-1:0] ext_slots;  // {y - 2, y - 1, y}
    wire ext_arm = h_valid_s3 && h_last_s3 && info_arm_s3;
    wire ext_last = (ext_lane == ext_end_lane) && (ext_word == ext_end_word);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ext_wait <= 1'b0;
            ext_run  <= 1'b0;
            ext_lane <= {LANE_W{1'b0}};
            ext_word <= {WORD_AW{1'b0}};
        end else begin
            ext_wait <= ext_arm;
            if (ext_wait) begin
                ext_run  <= 1'b1;
                ext_lane <= {LANE_W{1'b0}};
                ext_word <= {WORD_AW{1'b0}};
            end else if (ext_run) begin
                if (ext_last) begin
                    ext_run <= 1'b0;
                end else if (ext_lane == LAST_LANE) begin
                    ext_lane <= {LANE_W{1'b0}};
                    ext_word <= ext_word + 1'b1;
                end else begin
                    ext_lane <= ext_lane + 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (ext_arm) begin
            ext_ctx      <= info_ctx_s3;
            ext_end_lane <= lane_s3;
            ext_end_word <= word_s3;
            ext_slots    <= {slot_up2, slot_up1, row_slot};
        end
    end

    // VERTICAL SAMPLE AT THE READ STAGE
    wire v_from_h = h_valid_s3 && info_vertical_s3;
    wire v_valid_s3 = v_from_h || ext_run;
    wire [LANE_W-1:0] v_lane_s3 = ext_run ? ext_lane : lane_s3;
    wire [WORD_AW-1:0] v_word_s3 = ext_run ? ext_word : word_s3;
    wire [MODE_W-1:0] v_mode_s3 = ext_run ? MODE_EXTRA : info_mode_s3;
    wire v_first_s3 = (v_lane_s3 == {LANE_W{1'b0}}) && (v_word_s3 == {WORD_AW{1'b0}});
    wire v_last_s3 = ext_run ? ext_last : h_last_s3;
    wire v_sof_s3 = !ext_run && info_sof_s3 && v_first_s3;
    wire v_eof_s3 = v_last_s3 && (ext_run || info_eof_s3);
    wire v_ctx_s3 = ext_run ? ext_ctx : info_ctx_s3;

    // ROW BUFFER READS
    // Read lane k holds row y - 1 - k, or row y - k in the extra pass. A mirrored row is
    // read once and picked again after the RAM.
    reg [READS-1:0] rd_lanes;
    reg [READS*BUF_ROWS-1:0] rd_slots;

    always @(*) begin
        if (ext_run) begin
            rd_lanes = 4'b0111;
            rd_slots = {{BUF_ROWS{1'b0}}, ext_slots};
        end else begin
            case (info_mode_s3)
                MODE_TOP: rd_lanes = 4'b0011;
                MODE_BOTTOM: rd_lanes = 4'b0111;
                default: rd_lanes = 4'b1111;
            endcase
            rd_slots = {slot_up4, slot_up3, slot_up2, slot_up1};
        end
    end

    wire rd_word_start = v_valid_s3 && (v_lane_s3 == {LANE_W{1'b0}});
    reg [BUF_ROWS-1:0] ram_rd_req;
    integer read;

    always @(*) begin
        ram_rd_req = {BUF_ROWS{1'b0}};
        for (read = 0; read < READS; read = read + 1) begin
            if (rd_word_start && rd_lanes[read]) begin
                ram_rd_req = ram_rd_req | rd_slots[read*BUF_ROWS+:BUF_ROWS];
            end
        end
    end

    // ROW BUFFER WRITES
    // Samples collect in wr_word and the word is written with its last lane or the row's
    // last sample, merged with the newest sample on the way to the RAM.
    reg [WORD_W-1:0] wr_word;
    reg [WORD_W-1:0] wr_data;
    wire wr_now = h_valid_s4 && ((lane_s4 == LAST_LANE) || h_last_s4);
    wire [BUF_ROWS-1:0] ram_wr_req = {BUF_ROWS{wr_now}} & wr_slot_s4;
    integer lane;

    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            if ({{(32 - LANE_W) {1'b0}}, lane_s4} == lane) begin
                wr_data[lane*LTM_RED_H_W+:LTM_RED_H_W] = h_s4;
            end else begin
                wr_data[lane*LTM_RED_H_W+:LTM_RED_H_W] = wr_word[lane*LTM_RED_H_W+:LTM_RED_H_W];
            end
        end
    end

    always @(posedge clk) begin
        if (h_valid_s4) begin
            wr_word <= wr_data;
        end
    end

    // ROW BUFFER RAMS
    wire [BUF_ROWS*WORD_W-1:0] ram_rdata;

    genvar slot;

    generate
        for (slot = 0; slot < BUF_ROWS; slot = slot + 1) begin : g_slot
            stn_ram_sp #(
                .DATA_W(WORD_W),
                .DEPTH (RAM_DEPTH)
            ) u_ram (
                .clk  (clk),
                .en   (ram_wr_req[slot] || ram_rd_req[slot]),
                .we   (ram_wr_req[slot]),
                .addr (ram_wr_req[slot] ? word_s4 : v_word_s3),
                .wdata(wr_data),
                .rdata(ram_rdata[slot*WORD_W+:WORD_W])
            );
        end
    endgenerate

    // VERTICAL SIDEBAND
    reg [S_OUT-1:S_H] v_valid_q;
    reg [S_OUT-1:S_H] v_ctx_q;
    reg [S_OUT-1:S_H] v_sof_q;
    reg [S_OUT-1:S_H] v_sol_q;
    reg [S_OUT-1:S_H] v_eol_q;
    reg [S_OUT-1:S_H] v_eof_q;
    reg [MODE_W-1:0] v_mode_s4;
    reg [MODE_W-1:0] v_mode_s5;
    reg v_load_s4;
    reg [READS*BUF_ROWS-1:0] rd_slots_s4;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            v_valid_q <= {(S_OUT - S_H) {1'b0}};
        end else begin
            v_valid_q <= {v_valid_q[S_OUT-2:S_H], v_valid_s3};
        end
    end

    always @(posedge clk) begin
        v_ctx_q     <= {v_ctx_q[S_OUT-2:S_H], v_ctx_s3};
        v_sof_q     <= {v_sof_q[S_OUT-2:S_H], v_sof_s3};
        v_sol_q     <= {v_sol_q[S_OUT-2:S_H], v_first_s3};
        v_eol_q     <= {v_eol_q[S_OUT-2:S_H], v_last_s3};
        v_eof_q     <= {v_eof_q[S_OUT-2:S_H], v_eof_s3};
        v_mode_s4   <= v_mode_s3;
        v_mode_s5   <= v_mode_s4;
        v_load_s4   <= rd_word_start;
        rd_slots_s4 <= rd_slots;
    end

    // SAMPLES OF THE ROWS ABOVE
    // Each read lane keeps the rest of its word and shifts one sample out per column.
    reg [LTM_RED_H_W-1:0] h_s5;
    wire [READS*LTM_RED_H_W-1:0] above_s5;

    genvar rd;

    generate
        for (rd = 0; rd < READS; rd = rd + 1) begin : g_read
            reg [WORD_W-1:0] rd_word;
            reg [WORD_W-1:0] held;
            reg [LTM_RED_H_W-1:0] sample_s5;
            integer s;

            always @(*) begin
                rd_word = {WORD_W{1'b0}};
                for (s = 0; s < BUF_ROWS; s = s + 1) begin
                    rd_word = rd_word | ({WORD_W{rd_slots_s4[rd*BUF_ROWS+s]}} & ram_rdata[s*WORD_W+:WORD_W]);
                end
            end

            always @(posedge clk) begin
                if (v_valid_q[S_H]) begin
                    if (v_load_s4) begin
                        sample_s5 <= rd_word[0+:LTM_RED_H_W];
                        held      <= {{LTM_RED_H_W{1'b0}}, rd_word[WORD_W-1:LTM_RED_H_W]};
                    end else begin
                        sample_s5 <= held[0+:LTM_RED_H_W];
                        held      <= {{LTM_RED_H_W{1'b0}}, held[WORD_W-1:LTM_RED_H_W]};
                    end
                end
            end

            assign above_s5[rd*LTM_RED_H_W+:LTM_RED_H_W] = sample_s5;
        end
    endgenerate

    always @(posedge clk) begin
        h_s5 <= h_s4;
    end

    // VERTICAL TAPS
    wire [LTM_RED_H_W-1:0] above1 = above_s5[0+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] above2 = above_s5[LTM_RED_H_W+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] above3 = above_s5[2*LTM_RED_H_W+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] above4 = above_s5[3*LTM_RED_H_W+:LTM_RED_H_W];
    reg [VTAPS_W-1:0] vtaps_s6;  // {v4, v3, v2, v1, v0}, v0 the top row

    always @(posedge clk) begin
        case (v_mode_s5)
            MODE_TOP: vtaps_s6 <= {h_s5, above1, above2, above1, h_s5};
            MODE_BOTTOM: vtaps_s6 <= {above1, h_s5, above1, above2, above3};
            MODE_EXTRA: vtaps_s6 <= {above3, above2, above1, above2, above3};
            default: vtaps_s6 <= {h_s5, above1, above2, above3, above4};
        endcase
    end

    // VERTICAL SUM AND ROUNDING
    wire [LTM_RED_H_W-1:0] vtap0 = vtaps_s6[0+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] vtap1 = vtaps_s6[LTM_RED_H_W+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] vtap2 = vtaps_s6[2*LTM_RED_H_W+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] vtap3 = vtaps_s6[3*LTM_RED_H_W+:LTM_RED_H_W];
    wire [LTM_RED_H_W-1:0] vtap4 = vtaps_s6[4*LTM_RED_H_W+:LTM_RED_H_W];
    reg [LTM_RED_H_W:0] v_outer_s7;
    reg [LTM_RED_H_W:0] v_inner_s7;
    reg [LTM_RED_H_W+2:0] v_center_s7;
    reg [LTM_RED_V_W-1:0] v_sum_s8;
    reg [LTM_G_W-1:0] g_s9;
    // The sum stays below 2^24 - 128, so the rounding never carries out.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LTM_RED_V_W-1:0] v_rounded = v_sum_s8 + V_ROUND;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        v_outer_s7  <= {1'b0, vtap0} + {1'b0, vtap4};
        v_inner_s7  <= {1'b0, vtap1} + {1'b0, vtap3};
        v_center_s7 <= {1'b0, vtap2, 2'b00} + {2'b00, vtap2, 1'b0};
        v_sum_s8    <= {3'b000, v_outer_s7} + {1'b0, v_inner_s7, 2'b00} + {1'b0, v_center_s7};
        g_s9        <= v_rounded[LTM_RED_SHIFT+:LTM_G_W];
    end

    // OUTPUT
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            red_valid <= 1'b0;
        end else begin
            red_valid <= v_valid_q[S_OUT-1];
        end
    end

    always @(posedge clk) begin
        red_data <= g_s9;
        red_ctx  <= v_ctx_q[S_OUT-1];
        red_sof  <= v_sof_q[S_OUT-1] && v_valid_q[S_OUT-1];
        red_sol  <= v_sol_q[S_OUT-1] && v_valid_q[S_OUT-1];
        red_eol  <= v_eol_q[S_OUT-1] && v_valid_q[S_OUT-1];
        red_eof  <= v_eof_q[S_OUT-1] && v_valid_q[S_OUT-1];
    end

endmodule
