// Sizes of the HDR merge block that follow from the build parameters.

// Included in a module body after PIXELS_PER_CLOCK and MAX_WIDTH are declared.

`include "stn_hdr_consts.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXELS AND STREAMS
localparam HDR_PPC           = PIXELS_PER_CLOCK;
localparam HDR_IN_W          = HDR_PPC * PIX_W;           // tdata of each input
localparam HDR_OUT_W         = HDR_PPC * HDR_OUT_PIX_W;   // output tdata
localparam HDR_ROW_BEATS     = MAX_WIDTH / HDR_PPC;       // beats in the widest row
localparam HDR_BEAT_AW       = $clog2(HDR_ROW_BEATS);

// RING WINDOWS (rows x pixels of one beat)
localparam HDR_RAW_BEAT_W    = HDR_PPC * PIX_W;
localparam HDR_WIN_W         = HDR_WIN_ROWS * HDR_RAW_BEAT_W;  // one stream

// RING PACKING (whole beats per row RAM word)
localparam HDR_WORD_BEATS    = (RAM_WORD_W >= 2 * HDR_RAW_BEAT_W) ? RAM_WORD_W / HDR_RAW_BEAT_W : 1;
localparam HDR_ROW_WORDS     = (HDR_ROW_BEATS + HDR_WORD_BEATS - 1) / HDR_WORD_BEATS;

// WEIGHTS
localparam HDR_WM_BEAT_W     = HDR_PPC * HDR_WEIGHT_W;    // wm per pixel, equal within a quad

/* verilator lint_on UNUSEDPARAM */
