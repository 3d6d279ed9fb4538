// Constants of the HDR merge block that no build parameter changes.

`include "stn_consts.vh"
`include "stn_ring_defs.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXELS
localparam HDR_OUT_PIX_W     = 16;                        // linear output, HG scale
localparam HDR_L_FRAC        = 4;                         // fraction bits of l
localparam HDR_L_W           = HDR_OUT_PIX_W + HDR_L_FRAC; // l, unsigned 16.4
localparam HDR_DIFF_W        = HDR_L_W + 1;               // signed h - l in sixteenths

// GAIN RATIO R
localparam HDR_R_W           = 21;                        // unsigned 5.16
localparam HDR_R_FRAC        = 16;
localparam [HDR_R_W-1:0] HDR_R_MIN = 21'h01_0000;         // 1.0
localparam [HDR_R_W-1:0] HDR_R_MAX = 21'h10_0000;         // 16.0
localparam [HDR_R_W-1:0] HDR_R_RESET = 21'h01_0000;
localparam HDR_LR_PROD_W     = PIX_W + HDR_R_W;           // (LG - BLACK_LG) * R
localparam HDR_L_SHIFT       = HDR_R_FRAC - HDR_L_FRAC;   // product to l
localparam HDR_LC_SHIFT      = HDR_R_FRAC;                // product to the rounded integer of l

// CLIP AND PROXY
localparam HDR_CLIP_W        = PIX_W;
localparam [HDR_CLIP_W-1:0] HDR_CLIP_RESET = 12'd3968;
localparam HDR_QUAD_W        = PIX_W + 2;                 // sum of one 2x2 quad
localparam HDR_BOX_W         = PIX_W + 6;                 // SH, SL and d: 36 clipped pixels
localparam HDR_BOX_ROWS      = 6;
localparam HDR_BOX_COLS      = 6;
localparam HDR_NIDX_MUL      = 7;                         // noise index (7 SL) >> 8
localparam HDR_NIDX_SHIFT    = 8;

// NOISE, RATIO AND WEIGHTS
localparam HDR_SIGMA_W       = 12;                        // unsigned 11.1
localparam HDR_SIGMA_MIN     = 16;                        // 8.0 DN
localparam HDR_Q_PRE_SHIFT   = 3;                         // stn_ratio PRE_SHIFT
localparam HDR_Q_W           = HDR_BOX_W + 11 - HDR_Q_PRE_SHIFT;
localparam HDR_Q_LIMIT       = 4096;                      // 4 sigma, wm is zero from here
localparam HDR_WEIGHT_W      = 11;                        // unsigned 1.10
localparam HDR_WEIGHT_FRAC   = 10;
localparam [HDR_WEIGHT_W-1:0] HDR_WEIGHT_ONE = 11'd1024;
localparam HDR_WEIGHT_HALF   = 512;
localparam HDR_BLEND_FRAC    = HDR_WEIGHT_FRAC + HDR_L_FRAC;
localparam HDR_BLEND_W       = HDR_WEIGHT_W + HDR_DIFF_W; // signed w * (h - l)

// LOOKUP TABLES
localparam HDR_SAT_N         = 16;                        // knot 16 is zero
localparam HDR_SAT_WW        = HDR_WEIGHT_W;
localparam HDR_NOISE_N       = 17;
localparam HDR_NOISE_WW      = HDR_SIGMA_W;
localparam HDR_MOTION_N      = 16;                        // knot 16 is zero
localparam HDR_MOTION_WW     = HDR_WEIGHT_W;

// MODES
localparam HDR_MODE_W        = 2;
localparam [HDR_MODE_W-1:0] HDR_MODE_MERGE = 2'd0;
localparam [HDR_MODE_W-1:0] HDR_MODE_HG    = 2'd1;
localparam [HDR_MODE_W-1:0] HDR_MODE_LG    = 2'd2;        // 3 merges as 0

// ROW RINGS AND LATENCIES (clocks)
localparam HDR_RING_ROWS     = 10;
localparam HDR_HALF          = 3;                         // window rows above and below the center
localparam HDR_WIN_ROWS      = 2 * HDR_HALF + 1;
localparam HDR_RING_RD_LAT   = 2;                         // ring_issue to ring_valid
localparam HDR_ROW_READY_LAT = 3;                         // last row write to the first read of it
localparam HDR_ING_LAT       = 2;                         // port acceptance to the ring write
localparam HDR_MOTION_LAT    = 21;                        // ring_valid to motion_valid, unstalled
localparam HDR_MERGE_LAT     = 9;                         // motion_valid to merge_valid
localparam HDR_LINE_LAT      = 38;                        // last beat of input row r to output row r
localparam HDR_MIN_FULL_H    = 8;
localparam HDR_MAX_STAGE_LAT = HDR_MOTION_LAT;            // full rate needs W/P at least this

// OUTPUT
localparam HDR_OUT_DEPTH     = 40;                        // beats, credit FIFO in flops

// PAIRING
localparam HDR_PAIR_WINDOW_W = 20;
localparam [HDR_PAIR_WINDOW_W-1:0] HDR_PAIR_WINDOW_RESET = 20'd4096;

// ERROR BITS, ONE BYTE PER STREAM (ERR_STATUS and FRAME_STATUS)
localparam HDR_ERR_SHORT_LINE  = 0;
localparam HDR_ERR_LONG_LINE   = 1;
localparam HDR_ERR_MISSING_SOF = 2;
localparam HDR_ERR_EARLY_SOF   = 3;
localparam HDR_ERR_PAIR_MISSED = 4;
localparam HDR_ERR_SILENT      = 5;
localparam HDR_ERR_CONFIG      = 6;                       // illegal geometry
localparam HDR_ERR_RATIO       = 7;                       // R outside 1.0 to 16.0
localparam HDR_ERR_STREAM_W    = 8;
localparam HDR_ERR_HG_LSB      = 0;
localparam HDR_ERR_LG_LSB      = HDR_ERR_STREAM_W;
localparam HDR_ERR_W           = 2 * HDR_ERR_STREAM_W;
localparam HDR_FST_STREAM_MASK = 8'h3F;                   // bits a completed pair can carry

// STATUS
localparam HDR_STATUS_OPEN_LSB = 0;                       // open pairs, 0 to 2
localparam HDR_STATUS_HG_IN    = 2;
localparam HDR_STATUS_LG_IN    = 3;
localparam HDR_STATUS_WAITING  = 4;                       // a pair waits for its partner

// FRAME CONTEXT LAYOUT (one context, LSB first); geometry matches GEOMETRY_W
localparam HDR_CFG_WIDTH_LSB     = 0;
localparam HDR_CFG_HEIGHT_LSB    = HDR_CFG_WIDTH_LSB + WIDTH_W;
localparam HDR_CFG_MODE_LSB      = HDR_CFG_HEIGHT_LSB + HEIGHT_W;
localparam HDR_CFG_MOTION_EN     = HDR_CFG_MODE_LSB + HDR_MODE_W;
localparam HDR_CFG_BLACK_HG_LSB  = HDR_CFG_MOTION_EN + 1;
localparam HDR_CFG_BLACK_LG_LSB  = HDR_CFG_BLACK_HG_LSB + PIX_W;
localparam HDR_CFG_R_LSB         = HDR_CFG_BLACK_LG_LSB + PIX_W;
localparam HDR_CFG_CLIP_LSB      = HDR_CFG_R_LSB + HDR_R_W;
localparam HDR_CFG_SAT_LSB       = HDR_CFG_CLIP_LSB + HDR_CLIP_W;
localparam HDR_CFG_NOISE_LSB     = HDR_CFG_SAT_LSB + HDR_SAT_N * HDR_SAT_WW;
localparam HDR_CFG_MOTION_LSB    = HDR_CFG_NOISE_LSB + HDR_NOISE_N * HDR_NOISE_WW;
localparam HDR_CFG_W             = HDR_CFG_MOTION_LSB + HDR_MOTION_N * HDR_MOTION_WW;

// REGISTER MAP (byte addresses)
localparam HDR_REG_ID           = 12'h000;
localparam HDR_REG_CTRL         = 12'h004;
localparam HDR_REG_GEOMETRY     = 12'h008;
localparam HDR_REG_BLACK_HG     = 12'h00C;
localparam HDR_REG_BLACK_LG     = 12'h010;
localparam HDR_REG_RATIO        = 12'h014;
localparam HDR_REG_CLIP         = 12'h018;
localparam HDR_REG_PAIR_WINDOW  = 12'h01C;
localparam HDR_REG_IRQ_STATUS   = 12'h030;
localparam HDR_REG_IRQ_ENABLE   = 12'h034;
localparam HDR_REG_ERR_STATUS   = 12'h038;
localparam HDR_REG_STATUS       = 12'h03C;
localparam HDR_REG_FRAME_COUNT  = 12'h040;
localparam HDR_REG_FRAME_STATUS = 12'h044;
localparam HDR_REG_STAT_LOW_WM  = 12'h048;
localparam HDR_REG_STAT_SAT     = 12'h04C;
localparam HDR_REG_STAT_FLAGGED = 12'h050;
localparam HDR_REG_SAT_BASE     = 12'h100;
localparam HDR_REG_NOISE_BASE   = 12'h180;
localparam HDR_REG_MOTION_BASE  = 12'h200;
localparam HDR_ID_VALUE         = 32'h534E_4801;

// REGISTER FIELDS
localparam HDR_CTRL_MODE_LSB    = 0;
localparam HDR_CTRL_MOTION_EN   = 2;
localparam HDR_FLAGGED_LG_LSB   = 16;                     // STAT_FLAGGED, HG rows at bit 0

/* verilator lint_on UNUSEDPARAM */
