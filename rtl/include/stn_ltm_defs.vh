// Sizes of the local tone mapper that follow from the build parameters.

// Included in a module body after PIXELS_PER_CLOCK and MAX_WIDTH are declared.

`include "stn_ltm_consts.vh"

/* verilator lint_off UNUSEDPARAM */

// PIXELS AND STREAMS
localparam LTM_PPC            = PIXELS_PER_CLOCK;
localparam LTM_QPC            = LTM_PPC / 2;               // quads of one row pair per beat
localparam LTM_IN_W           = LTM_PPC * LTM_IN_PIX_W;    // input tdata
localparam LTM_OUT_W          = LTM_PPC * LTM_OUT_PIX_W;   // output tdata
localparam LTM_ROW_BEATS      = MAX_WIDTH / LTM_PPC;
localparam LTM_BEAT_AW        = $clog2(LTM_ROW_BEATS);
localparam LTM_PAD_W          = LTM_BEAT_AW + 1;           // beat where padding starts, ROW_BEATS for none

// LEVEL WIDTHS (samples in the widest row)
localparam LTM_G0_SAMPLES     = MAX_WIDTH / 2;
localparam LTM_G1_SAMPLES     = MAX_WIDTH / 4;
localparam LTM_G2_SAMPLES     = MAX_WIDTH / 8;
localparam LTM_G3_SAMPLES     = MAX_WIDTH / 16;
localparam LTM_G0_AW          = $clog2(LTM_G0_SAMPLES);
localparam LTM_G0_BEAT_W      = LTM_QPC * LTM_G_W;          // G0 of one beat

// RAW RING
localparam LTM_RAW_BEAT_W     = LTM_IN_W;
localparam LTM_RAW_WIN_W      = (2 * LTM_RING_HALF + 1) * LTM_RAW_BEAT_W;
localparam LTM_RAW_WORD_BEATS = (RAM_WORD_W >= 2 * LTM_RAW_BEAT_W) ? RAM_WORD_W / LTM_RAW_BEAT_W : 1;

// LEVEL STORE WORDS PER ROW
localparam LTM_G1_WORDS       = (LTM_G1_SAMPLES + LTM_G_WORD_SAMPLES - 1) / LTM_G_WORD_SAMPLES;
localparam LTM_G2_WORDS       = (LTM_G2_SAMPLES + LTM_G_WORD_SAMPLES - 1) / LTM_G_WORD_SAMPLES;
localparam LTM_G3_WORDS       = (LTM_G3_SAMPLES + LTM_G_WORD_SAMPLES - 1) / LTM_G_WORD_SAMPLES;
localparam LTM_GP1_WORDS      = (LTM_G1_SAMPLES + LTM_GP_WORD_SAMPLES - 1) / LTM_GP_WORD_SAMPLES;
localparam LTM_GP2_WORDS      = (LTM_G2_SAMPLES + LTM_GP_WORD_SAMPLES - 1) / LTM_GP_WORD_SAMPLES;

// FULL RATE (W/P at least this)
localparam LTM_MIN_FULL_BEATS = (LTM_PPC == 4) ? 98 : 32;

// OUTPUT ENTRY
localparam LTM_OUT_ENTRY_W    = LTM_OUT_W + 5;             // {flag, ctx, eof, eol, sof, data}

/* verilator lint_on UNUSEDPARAM */
