// Constants of Stancha-TNR that no build parameter changes.

/* verilator lint_off UNUSEDPARAM */

// PIXELS AND STREAMS
localparam PIX_W        = 12;

// GEOMETRY
localparam WIDTH_W      = 14;
localparam HEIGHT_W     = 13;
localparam MIN_WIDTH    = 16;
localparam MIN_HEIGHT   = 8;
localparam LINE_DELAY   = 10;                       // output row r waits for input row r+LINE_DELAY
localparam GEOMETRY_W   = WIDTH_W + HEIGHT_W;       // {height, width} of one context

// ROW RINGS
localparam CUR_ROWS     = 16;
localparam CUR_RW       = $clog2(CUR_ROWS);
localparam CNT_W        = 8;                        // free-running row counters

// FRAMES
localparam FSEQ_W       = 4;
localparam NUM_CTX      = 2;

// MOTION SEARCH
localparam PROXY_W      = PIX_W + 2;                // sum of one 2x2 quad
localparam SAD_W        = 18;
localparam VEC_W        = 4;                        // signed, Bayer pixels, per component
localparam VEC_ENTRY_W  = 2 * VEC_W + 1;            // {poisoned, dy, dx}
localparam CPROXY_ROWS  = 2;

// SPATIAL FILTER WINDOW
localparam WIN_ROWS     = 5;
localparam SNR_LAT      = 25;                       // stn_snr input to output, clocks
localparam LUT_LAT      = 2;                        // stn_lut_interp
localparam RECIP_LAT    = 3;                        // stn_recip
localparam RATIO_LAT    = 2;                        // stn_ratio
localparam RATIO_W      = 23;
localparam MSB_W        = 5;

// LOOKUP TABLES
localparam SPATIAL_N    = 25;
localparam SPATIAL_WW   = 8;
localparam NOISE_N      = 17;
localparam NOISE_WW     = 12;
localparam RANGE_N      = 17;
localparam RANGE_WW     = 8;
localparam MOTION_N     = 16;
localparam MOTION_WW    = 8;
localparam SIGMA_MIN    = 16;                       // 1.0 DN in U8.4
localparam FILTERED_FRAC = 4;                       // fraction bits of the filtered pixel
localparam FILTERED_W   = PIX_W + FILTERED_FRAC;     // filtered pixel, U12.4
localparam BLEND_DIFF_W = FILTERED_W + 1;            // |32*ref - Sc|, 1/32 DN
localparam SIGMA16_W    = 16;                       // blend sigma, U8.8
localparam SIGMA16_MIN  = 256;                      // 1.0 DN in U8.8
localparam RCP_IN_W     = 16;
localparam RCP_OUT_W    = 18;
localparam BIAS_W       = 18;
localparam SHIFT_W      = 3;

// FRAME CONTEXT LAYOUT (one context, LSB first)
localparam CFG_WIDTH_LSB     = 0;
localparam CFG_HEIGHT_LSB    = CFG_WIDTH_LSB + WIDTH_W;
localparam CFG_PHASE_LSB     = CFG_HEIGHT_LSB + HEIGHT_W;
localparam CFG_SPATIAL_EN    = CFG_PHASE_LSB + 2;
localparam CFG_TEMPORAL_EN   = CFG_SPATIAL_EN + 1;
localparam CFG_FORCE_ZERO    = CFG_TEMPORAL_EN + 1;
localparam CFG_SCENE_CUT     = CFG_FORCE_ZERO + 1;
localparam CFG_SHIFT_LSB     = CFG_SCENE_CUT + 1;
localparam CFG_BIAS_LSB      = CFG_SHIFT_LSB + SHIFT_W;
localparam CFG_SEQ_LSB       = CFG_BIAS_LSB + BIAS_W;
localparam CFG_REF_PRESENT   = CFG_SEQ_LSB + FSEQ_W;
localparam CFG_REF_VALID     = CFG_REF_PRESENT + 1;
localparam CFG_MISSING_SOF   = CFG_REF_VALID + 1;
localparam CFG_BASE0_LSB     = CFG_MISSING_SOF + 1;

// REGISTER MAP (byte addresses)
localparam APB_AW            = 12;
localparam REG_ID            = 12'h000;
localparam REG_CTRL          = 12'h004;
localparam REG_GEOMETRY      = 12'h008;
localparam REG_BAYER         = 12'h00C;
localparam REG_MOTION        = 12'h010;
localparam REG_ZERO_BIAS     = 12'h014;
localparam REG_REF_BASE0_LO  = 12'h018;
localparam REG_REF_BASE0_HI  = 12'h01C;
localparam REG_REF_BASE1_LO  = 12'h020;
localparam REG_REF_BASE1_HI  = 12'h024;
localparam REG_IRQ_STATUS    = 12'h030;
localparam REG_IRQ_ENABLE    = 12'h034;
localparam REG_ERR_STATUS    = 12'h038;
localparam REG_STATUS        = 12'h03C;
localparam REG_FRAME_COUNT   = 12'h040;
localparam REG_FRAME_STATUS  = 12'h044;
localparam REG_STAT_FALLBACK = 12'h048;
localparam REG_STAT_SAD_CNT  = 12'h04C;
localparam REG_STAT_SAD_LO   = 12'h050;
localparam REG_STAT_SAD_HI   = 12'h054;
localparam REG_STAT_SAD_MEAN = 12'h058;
localparam REG_SPATIAL_BASE  = 12'h100;
localparam REG_NOISE_BASE    = 12'h180;
localparam REG_RANGE_BASE    = 12'h200;
localparam REG_MOTION_BASE   = 12'h280;
localparam STN_ID_VALUE      = 32'h534E_5401;

// ERROR BITS (ERR_STATUS and FRAME_STATUS)
localparam ERR_SHORT_LINE    = 0;
localparam ERR_LONG_LINE     = 1;
localparam ERR_MISSING_SOF   = 2;
localparam ERR_EARLY_SOF     = 3;
localparam ERR_READ          = 4;
localparam ERR_WRITE         = 5;
localparam ERR_CONFIG        = 6;
localparam ERR_N             = 7;
localparam FST_REF_POISONED  = 4;                   // FRAME_STATUS reuses bit 4
localparam FST_BLENDED       = 8;

// AXI
localparam AXI_DW            = 128;
localparam AXI_BYTES         = AXI_DW / 8;
localparam AXI_SIZE          = 3'd4;
localparam AXI_BURST_INCR    = 2'b01;
localparam AXI_MAX_BEATS     = 16;
localparam WR_OUTSTANDING    = 8;
localparam STRIDE_W          = $clog2((8192 * PIX_W + AXI_DW - 1) / AXI_DW) + 1;

// SIDEBAND CARRIED WITH A SPATIAL WINDOW THROUGH stn_snr
localparam SIDE_MC_LSB       = 0;                   // motion-compensated reference pixels

// OUTPUT BUFFERING
localparam OUT_FIFO_DEPTH    = 64;                  // beats, stn_tnr output FIFO
localparam WR_IN_DEPTH       = 64;                  // beats, stn_wr input FIFO
localparam FREE_W            = 8;

/* verilator lint_on UNUSEDPARAM */
