// Sizes of the demosaic block that follow from the build parameters.

// Included in a module body after PIXELS_PER_CLOCK and MAX_WIDTH are declared.

`include "stn_dm_consts.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXELS AND STREAMS
localparam DM_PPC           = PIXELS_PER_CLOCK;
localparam DM_IN_W          = DM_PPC * PIX_W;            // input tdata
localparam DM_OUT_W         = DM_PPC * DM_RGB_W;         // output tdata
localparam DM_ROW_BEATS     = MAX_WIDTH / DM_PPC;        // entries in one row RAM
localparam DM_BEAT_AW       = $clog2(DM_ROW_BEATS);

// RING WINDOWS (rows x pixels of one beat)
localparam DM_RAW_BEAT_W    = DM_PPC * DM_RAW_PW;
localparam DM_INTERP_BEAT_W = DM_PPC * DM_INTERP_PW;
localparam DM_CHROMA_BEAT_W = DM_PPC * DM_CHROMA_PW;
localparam DM_GREEN_WIN_W   = (2 * DM_GREEN_HALF + 1) * DM_RAW_BEAT_W;
localparam DM_RB_WIN_W      = (2 * DM_RB_HALF + 1) * DM_INTERP_BEAT_W;
localparam DM_CHROMA_WIN_W  = (2 * DM_CHROMA_HALF + 1) * DM_CHROMA_BEAT_W;

// RING PACKING (whole beats per row RAM word)
localparam DM_RAW_WORD_BEATS    = (RAM_WORD_W >= 2 * DM_RAW_BEAT_W) ? RAM_WORD_W / DM_RAW_BEAT_W : 1;
localparam DM_INTERP_WORD_BEATS = (RAM_WORD_W >= 2 * DM_INTERP_BEAT_W) ? RAM_WORD_W / DM_INTERP_BEAT_W : 1;
localparam DM_CHROMA_WORD_BEATS = (RAM_WORD_W >= 2 * DM_CHROMA_BEAT_W) ? RAM_WORD_W / DM_CHROMA_BEAT_W : 1;

/* verilator lint_on UNUSEDPARAM */
