// Constants of the common row ring cells.

/* verilator lint_off UNUSEDPARAM */

// ROW RAMS
localparam RAM_WORD_W       = 256;                       // widest word of one macro column

/* verilator lint_on UNUSEDPARAM */
