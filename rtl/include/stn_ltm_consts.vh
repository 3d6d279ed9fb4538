// Constants of the local tone mapper that no build parameter changes.

`include "stn_consts.vh"
`include "stn_ring_defs.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXELS
localparam LTM_IN_PIX_W       = 16;                        // linear input
localparam LTM_OUT_PIX_W      = 12;
localparam [LTM_OUT_PIX_W-1:0] LTM_OUT_MAX = 12'd4095;

// GEOMETRY
localparam LTM_MIN_WIDTH      = 64;
localparam LTM_MIN_HEIGHT     = 64;
localparam LTM_LEVELS         = 3;                         // reduce steps, G1 to G3

// LUMA
localparam LTM_LUMA_WT_W      = 9;                         // weight, units of 1/256
localparam [LTM_LUMA_WT_W-1:0] LTM_LUMA_WT_RESET = 9'd64;
localparam LTM_LUMA_PROD_W    = LTM_IN_PIX_W + LTM_LUMA_WT_W;  // w * p
localparam LTM_LUMA_PART_W    = LTM_LUMA_PROD_W + 1;       // top row of a quad, w00 p00 + w01 p01
localparam LTM_Y_W            = 24;                        // Y in 1/256 DN, saturated
localparam [LTM_Y_W-1:0] LTM_Y_MAX = 24'hFF_FFFF;
localparam LTM_Y_FLOOR_MSB    = 8;                         // Y below 256 gives G0 = 0

// LOG VALUES
localparam LTM_LOG_FRAC       = 12;
localparam LTM_G_W            = 16;                        // G0 to G3, unsigned 4.12
localparam [LTM_G_W-1:0] LTM_G_MAX = 16'hFFFF;
localparam LTM_GP_W           = 18;                        // G'0 to G'3 and T, signed 5.12
localparam LTM_L_W            = LTM_G_W + 1;               // Laplacian, signed
localparam LTM_D_W            = LTM_GP_W + 1;              // G'0 - G0, signed
localparam LTM_GAIN_W         = 16;                        // gain limits and g, signed 3.12
localparam [LTM_GAIN_W-1:0] LTM_GAIN_MIN_RESET = 16'h8000;  // -8 stops
localparam [LTM_GAIN_W-1:0] LTM_GAIN_MAX_RESET = 16'h7FFF;  // 8 stops less one LSB

// LOG2 TABLE (mantissa of Y, 64 segments)
localparam LTM_LOG2_SEG_W     = 6;
localparam LTM_LOG2_FRAC_W    = 11;                        // interpolation fraction
localparam LTM_LOG2_ENTRY_W   = 13;                        // entry 64 is 4096

// EXP2 TABLE (fraction of g, 64 segments)
localparam LTM_EXP2_SEG_W     = 6;
localparam LTM_EXP2_FRAC_W    = 6;
localparam LTM_EXP2_ENTRY_W   = 17;                        // entry 64 is 65536
localparam LTM_M_W            = 16;                        // M, unsigned 1.15
localparam LTM_M_FRAC         = 15;
localparam LTM_PROD_W         = LTM_IN_PIX_W + LTM_M_W;    // p * M
localparam LTM_SHIFT_W        = 5;                         // s = 15 - n, 8 to 23

// FILTER SUMS
localparam LTM_RED_H_W        = LTM_G_W + 4;               // horizontal 1 4 6 4 1 sum
localparam LTM_RED_V_W        = LTM_G_W + 8;               // 2-D sum, weight 256
localparam LTM_RED_ROUND      = 128;
localparam LTM_RED_SHIFT      = 8;
localparam LTM_EXP_SUM_W      = LTM_GP_W + 6;              // expand 2-D sum, weight 64
localparam LTM_EXP_ROUND      = 32;
localparam LTM_EXP_SHIFT      = 6;

// TONE CURVE AND DETAIL REMAPS
localparam LTM_TONE_N         = 33;                        // half-stop knots over 0 to 16
localparam LTM_TONE_WW        = LTM_GP_W;
localparam LTM_TONE_FRAC_W    = 11;
localparam LTM_DETAIL_N       = 17;                        // quarter-stop knots over 0 to 4
localparam LTM_DETAIL_WW      = 16;
localparam LTM_DETAIL_FRAC_W  = 10;
localparam LTM_DETAIL_OUT_W   = 16;                        // F(|L|), saturated
localparam LTM_LUT_LAT        = 2;                         // stn_lut_interp, clocks

// STATISTICS
localparam LTM_HIST_BINS      = 32;                        // G3 >> 11
localparam LTM_HIST_SHIFT     = 11;
localparam LTM_STAT_W         = 32;

// ROWS AND DELAY
localparam LTM_LEAD           = 61;                        // D, output row r waits for input row r + D
localparam LTM_RING_HALF      = 1;
localparam LTM_RING_ROWS      = LTM_LEAD + 4;
localparam LTM_G1_ROWS        = 18;
localparam LTM_G2_ROWS        = 10;
localparam LTM_G3_ROWS        = 5;
localparam LTM_GP2_ROWS       = 7;
localparam LTM_GP1_ROWS       = 9;
localparam LTM_RED_BUF_ROWS   = 6;                         // horizontal sums per reduce
localparam LTM_G_WORD_SAMPLES  = 16;                       // 16-bit samples per 256-bit word
localparam LTM_GP_WORD_SAMPLES = 14;                       // 18-bit samples
localparam LTM_RED_WORD_SAMPLES = 12;                      // 20-bit horizontal sums

// LATENCIES (clocks)
localparam LTM_ING_LAT        = 2;                         // port acceptance to ingress beat
localparam LTM_ROW_READY_LAT  = 3;                         // last row write to first read of it
localparam LTM_RING_RD_LAT    = 2;                         // ring_issue to ring_valid
localparam LTM_LUMA_LAT       = 8;                         // beat to G0
localparam LTM_REDUCE_LAT     = 10;                        // input sample to the output sample it completes
localparam LTM_STORE_LAT      = 2;                         // last sample written to row complete
localparam LTM_START_LAT      = 2;                         // start condition to first sample issued
localparam LTM_COLLAPSE_LAT   = 14;                        // first issue to first G' sample written
localparam LTM_COLLAPSE0_LAT  = 8;                         // G0 to g
localparam LTM_GAIN_LAT       = 8;                         // g to output beat
localparam LTM_OUT_LAT        = 1;                         // output cell
localparam LTM_LINE_LAT       = LTM_ING_LAT + LTM_ROW_READY_LAT + LTM_RING_RD_LAT + LTM_LUMA_LAT
                                + LTM_COLLAPSE0_LAT + LTM_GAIN_LAT + LTM_OUT_LAT;

// OUTPUT
localparam LTM_OUT_DEPTH      = 40;                        // beats, credit FIFO in flops
localparam LTM_OUT_FLAGS      = 1;                         // row flag

// ERROR BITS (ERR_STATUS and FRAME_STATUS)
localparam LTM_ERR_SHORT_LINE  = 0;
localparam LTM_ERR_LONG_LINE   = 1;
localparam LTM_ERR_MISSING_SOF = 2;
localparam LTM_ERR_EARLY_SOF   = 3;
localparam LTM_ERR_CONFIG      = 6;
localparam LTM_ERR_W           = 7;
localparam LTM_FST_MASK        = 7'h0F;                    // bits a completed frame can carry

// STATUS
localparam LTM_STATUS_OPEN_LSB = 0;                        // open frames, 0 to 2
localparam LTM_STATUS_IN_FRAME = 2;

// FRAME CONTEXT LAYOUT (one context, LSB first); geometry matches GEOMETRY_W
localparam LTM_CFG_WIDTH_LSB    = 0;
localparam LTM_CFG_HEIGHT_LSB   = LTM_CFG_WIDTH_LSB + WIDTH_W;
localparam LTM_CFG_W00_LSB      = LTM_CFG_HEIGHT_LSB + HEIGHT_W;
localparam LTM_CFG_W01_LSB      = LTM_CFG_W00_LSB + LTM_LUMA_WT_W;
localparam LTM_CFG_W10_LSB      = LTM_CFG_W01_LSB + LTM_LUMA_WT_W;
localparam LTM_CFG_W11_LSB      = LTM_CFG_W10_LSB + LTM_LUMA_WT_W;
localparam LTM_CFG_GAIN_MIN_LSB = LTM_CFG_W11_LSB + LTM_LUMA_WT_W;
localparam LTM_CFG_GAIN_MAX_LSB = LTM_CFG_GAIN_MIN_LSB + LTM_GAIN_W;
localparam LTM_CFG_TONE_LSB     = LTM_CFG_GAIN_MAX_LSB + LTM_GAIN_W;
localparam LTM_CFG_DETAIL0_LSB  = LTM_CFG_TONE_LSB + LTM_TONE_N * LTM_TONE_WW;
localparam LTM_CFG_DETAIL1_LSB  = LTM_CFG_DETAIL0_LSB + LTM_DETAIL_N * LTM_DETAIL_WW;
localparam LTM_CFG_DETAIL2_LSB  = LTM_CFG_DETAIL1_LSB + LTM_DETAIL_N * LTM_DETAIL_WW;
localparam LTM_CFG_W            = LTM_CFG_DETAIL2_LSB + LTM_DETAIL_N * LTM_DETAIL_WW;

// REGISTER MAP (byte addresses)
localparam LTM_REG_ID            = 12'h000;
localparam LTM_REG_GEOMETRY      = 12'h008;
localparam LTM_REG_LUMA_TOP      = 12'h00C;
localparam LTM_REG_LUMA_BOTTOM   = 12'h010;
localparam LTM_REG_GAIN_LIMIT    = 12'h014;
localparam LTM_REG_IRQ_STATUS    = 12'h030;
localparam LTM_REG_IRQ_ENABLE    = 12'h034;
localparam LTM_REG_ERR_STATUS    = 12'h038;
localparam LTM_REG_STATUS        = 12'h03C;
localparam LTM_REG_FRAME_COUNT   = 12'h040;
localparam LTM_REG_FRAME_STATUS  = 12'h044;
localparam LTM_REG_STAT_LIMITED  = 12'h048;
localparam LTM_REG_STAT_CLAMPED  = 12'h04C;
localparam LTM_REG_STAT_FLAGGED  = 12'h050;
localparam LTM_REG_HIST_BASE     = 12'h080;
localparam LTM_REG_TONE_BASE     = 12'h100;
localparam LTM_REG_DETAIL0_BASE  = 12'h200;
localparam LTM_REG_DETAIL1_BASE  = 12'h280;
localparam LTM_REG_DETAIL2_BASE  = 12'h300;
localparam LTM_ID_VALUE          = 32'h534E_4C01;

// REGISTER FIELDS
localparam LTM_LUMA_LEFT_LSB     = 0;                      // w00 or w10
localparam LTM_LUMA_RIGHT_LSB    = 16;                     // w01 or w11
localparam LTM_GAIN_MIN_FIELD    = 0;
localparam LTM_GAIN_MAX_FIELD    = 16;

/* verilator lint_on UNUSEDPARAM */
