// Sizes of Stancha-TNR that follow from the build parameters.

// Included in a module body after PIXELS_PER_CLOCK, MAX_WIDTH, SEARCH_RANGE and
// ADDR_WIDTH are declared.

`include "stn_consts.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXELS AND STREAMS
localparam PPC          = PIXELS_PER_CLOCK;
localparam BEAT_W       = PPC * PIX_W;              // stream tdata
localparam FILTERED_BEAT_W = PPC * FILTERED_W;        // spatial filter to blend, 12.4 pixels
localparam ENTRY_PIX    = 4 * PPC;                  // pixels in one ring entry
localparam ENTRY_W      = ENTRY_PIX * PIX_W;
localparam RING_DEPTH   = MAX_WIDTH / ENTRY_PIX;    // entries in one row RAM
localparam RING_AW      = $clog2(RING_DEPTH);
localparam GROUPS_MAX   = MAX_WIDTH / PPC;          // beats in the widest row
localparam GROUP_AW     = $clog2(GROUPS_MAX);

// ROW RINGS
localparam REF_ROWS     = 16 + 4 * SEARCH_RANGE;
localparam REF_RW       = $clog2(REF_ROWS);

// MOTION SEARCH
localparam PROXY_ENTRY  = ENTRY_PIX / 2;            // proxy pixels per pair entry
localparam CAND_SIDE    = 2 * SEARCH_RANGE + 1;
localparam CAND_N       = CAND_SIDE * CAND_SIDE;
localparam BLOCK_COLS   = MAX_WIDTH / 8;
localparam BLOCK_AW     = $clog2(BLOCK_COLS);
localparam RPROXY_ROWS  = 2 * SEARCH_RANGE + 4;

// SPATIAL FILTER WINDOW
localparam WIN_COLS     = PPC + 8;
localparam WIN_W        = WIN_ROWS * WIN_COLS * PIX_W;

// FRAME CONTEXT LAYOUT (one context, LSB first)
localparam CFG_BASE1_LSB     = CFG_BASE0_LSB + ADDR_WIDTH;
localparam CFG_SPATIAL_LSB   = CFG_BASE1_LSB + ADDR_WIDTH;
localparam CFG_NOISE_LSB     = CFG_SPATIAL_LSB + SPATIAL_N * SPATIAL_WW;
localparam CFG_RANGE_LSB     = CFG_NOISE_LSB + NOISE_N * NOISE_WW;
localparam CFG_MOTION_LSB    = CFG_RANGE_LSB + RANGE_N * RANGE_WW;
localparam CFG_W             = CFG_MOTION_LSB + MOTION_N * MOTION_WW;

// SIDEBAND CARRIED WITH A SPATIAL WINDOW THROUGH stn_snr
localparam SIDE_CTX          = SIDE_MC_LSB + BEAT_W;
localparam SIDE_SOF          = SIDE_CTX + 1;        // first beat of the frame
localparam SIDE_EOL          = SIDE_SOF + 1;        // last beat of the row
localparam SIDE_EOF          = SIDE_EOL + 1;        // last beat of the frame
localparam SIDE_FLAG         = SIDE_EOF + 1;        // output row flagged
localparam SIDE_POISON       = SIDE_FLAG + 1;       // block row without a usable reference
localparam SIDE_W            = SIDE_POISON + 1;

/* verilator lint_on UNUSEDPARAM */
