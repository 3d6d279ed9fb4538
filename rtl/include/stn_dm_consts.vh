// Constants of the demosaic block that no build parameter changes.

`include "stn_consts.vh"
`include "stn_ring_defs.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXEL ENTRIES
localparam DM_G8_W          = PIX_W + 3;                 // green in eighths of a DN
localparam DM_DIFF_W        = PIX_W + 3;                 // signed color difference in quarters of a DN
localparam DM_RAW_PW        = PIX_W;                     // raw ring, per pixel
localparam DM_INTERP_PW     = PIX_W + DM_G8_W;           // interp ring: {G8, raw}
localparam DM_CHROMA_PW     = PIX_W + 2 * DM_DIFF_W;     // chroma ring: {Cb, Cr, G}
localparam DM_RGB_W         = 3 * PIX_W;                 // output pixel: {B, G, R}

// FIELDS OF ONE ENTRY PIXEL
localparam DM_RAW_LSB       = 0;                         // interp ring
localparam DM_IG_LSB        = PIX_W;
localparam DM_G_LSB         = 0;                         // chroma ring
localparam DM_CR_LSB        = PIX_W;
localparam DM_CB_LSB        = PIX_W + DM_DIFF_W;

// ROW RINGS
localparam DM_RAW_ROWS      = 8;
localparam DM_INTERP_ROWS   = 5;
localparam DM_CHROMA_ROWS   = 11;
localparam DM_GREEN_HALF    = 2;                         // window rows above and below the center
localparam DM_RB_HALF       = 1;
localparam DM_CHROMA_HALF   = 4;
localparam DM_RING_RD_LAT   = 2;                         // ring_issue to ring_valid, clocks
localparam DM_MIN_FULL_H    = 12;                        // shortest frame at full rate back to back
localparam DM_MAX_STAGE_LAT = 40;                        // full rate needs W/P at least this

// OUTPUT
localparam DM_OUT_DEPTH     = 40;                        // beats, output FIFO in flops

// GRADIENTS AND WEIGHTS
localparam DM_GRAD_W        = PIX_W + 2;                 // gH, gV, dD1, dD2 and T
localparam DM_CSW_N         = 6;                         // chroma spatial weight classes
localparam DM_CSW_WW        = 8;
localparam DM_CNOISE_N      = 17;
localparam DM_CNOISE_WW     = 12;
localparam DM_CRANGE_N      = 16;                        // knot 16 is zero
localparam DM_CRANGE_WW     = 8;
localparam DM_CDIST_W       = DM_DIFF_W + 1;             // |dCr| + |dCb|, quarters of a DN
localparam DM_CDIST_SHIFT   = 2;                         // the distance's fraction bits
localparam DM_CTAPS         = 25;

// FRAME CONTEXT LAYOUT (one context, LSB first); geometry matches GEOMETRY_W
localparam DM_CFG_WIDTH_LSB   = 0;
localparam DM_CFG_HEIGHT_LSB  = DM_CFG_WIDTH_LSB + WIDTH_W;
localparam DM_CFG_PHASE_LSB   = DM_CFG_HEIGHT_LSB + HEIGHT_W;
localparam DM_CFG_CHROMA_EN   = DM_CFG_PHASE_LSB + 2;
localparam DM_CFG_T_LSB       = DM_CFG_CHROMA_EN + 1;
localparam DM_CFG_CSW_LSB     = DM_CFG_T_LSB + DM_GRAD_W;
localparam DM_CFG_CNOISE_LSB  = DM_CFG_CSW_LSB + DM_CSW_N * DM_CSW_WW;
localparam DM_CFG_CRANGE_LSB  = DM_CFG_CNOISE_LSB + DM_CNOISE_N * DM_CNOISE_WW;
localparam DM_CFG_W           = DM_CFG_CRANGE_LSB + DM_CRANGE_N * DM_CRANGE_WW;

// REGISTER MAP (byte addresses)
localparam DM_REG_ID          = 12'h000;
localparam DM_REG_CTRL        = 12'h004;
localparam DM_REG_GEOMETRY    = 12'h008;
localparam DM_REG_BAYER       = 12'h00C;
localparam DM_REG_THRESHOLD   = 12'h010;
localparam DM_REG_CHROMA_SW0  = 12'h014;
localparam DM_REG_CHROMA_SW1  = 12'h018;
localparam DM_REG_IRQ_STATUS  = 12'h030;
localparam DM_REG_IRQ_ENABLE  = 12'h034;
localparam DM_REG_ERR_STATUS  = 12'h038;
localparam DM_REG_STATUS      = 12'h03C;
localparam DM_REG_FRAME_COUNT = 12'h040;
localparam DM_REG_FRAME_STATUS = 12'h044;
localparam DM_REG_STAT_GREEN_H = 12'h048;
localparam DM_REG_STAT_GREEN_V = 12'h04C;
localparam DM_REG_STAT_FLAGGED = 12'h050;
localparam DM_REG_CNOISE_BASE = 12'h100;
localparam DM_REG_CRANGE_BASE = 12'h180;
localparam DM_ID_VALUE        = 32'h534E_4401;

/* verilator lint_on UNUSEDPARAM */
