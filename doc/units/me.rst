stn_me motion search
====================

``stn_me`` turns the band's row pairs into proxy rows, searches one proxy row at a
time against the reference proxy and writes one vector per 8x8 block into a
two-block-row vector buffer. The arithmetic and the port list are those of the
design specification (Motion search, Unit interfaces). This note covers how the
unit is built and why every single-port RAM sees at most one access per clock.

Structure
---------

=================== ==============================================================
Module              Contents
=================== ==============================================================
``stn_me``          RAM instances, port muxes of every RAM, vector read port
``stn_me_proxy``    quad sums and row pointers, used once for the current and once
                    for the reference proxy
``stn_me_ctrl``     frame set-up, row start conditions, lane mapping, block-row
                    poison, column stream, releases
``stn_me_sad``      word load, pixel taps, absolute differences, block-column sums,
                    SAD RAM port
``stn_me_decide``   exclusion, minimum tree, zero bias, vector write, statistics
=================== ==============================================================

=================== ================ ====================== ==============================
RAM                 Count            Words x bits           Accesses
=================== ================ ====================== ==============================
current proxy       CPROXY_ROWS (2)  RING_DEPTH x 7E        builder write, search read
reference proxy     2R + 4           RING_DEPTH x 7E        builder write, search read
SAD                 1                BLOCK_COLS x 18CAND_N  search read, search write
vector              2                BLOCK_COLS x 9         decision write, band read
=================== ================ ====================== ==============================

Every RAM is an ``stn_ram_sp``. Its enable is the OR of two named requests
(``me_cpram_wr_req``/``me_cpram_rd_req``, ``me_rpram_*``, ``me_sadram_*``,
``me_vecram_*``) and the write request selects the address. For the proxy and
SAD RAMs the bound checker asserts that the two requests are never high
together. The band's vector read is requested in every clock, so for the vector
RAMs the checker asserts the credit rule given below instead.

Proxy build
-----------

A pair is summed into E/2 proxy pixels in the clock it arrives and written one
clock later as one word at the row's entry index. The row's slot is the row count
modulo the number of rows, so the current side alternates between its two RAMs and
the reference side walks its ring. At ``eol`` the count advances. The current side
keeps ``{ctx, sof}`` per slot and the reference side keeps the poison bit, both
ORed over the row. ``regs_flush`` clears the reference builder, and
``me_rp_busy`` shows a pair in its write stage, so the flush waits until that
pair is counted.

Row sequencing
--------------

The sequencer takes one current proxy row at a time in the states IDLE, PREP,
CALC, WAIT, RUN and DONE.

- PREP reads the slot's ``sof`` and ``ctx``. A row with ``sof`` starts a frame: it
  waits until the search and decision pipelines are empty, then latches W, H,
  REF_PRESENT, REF_VALID, FORCE_ZERO_MV and ZERO_BIAS from ``regs_cfg`` together
  with the derived geometry. The decision reads these frame registers directly, so
  two frames never share the pipeline.
- CALC works out the row flags (first or last row of its block row, top block row,
  rows left below) and the lane mapping described below.
- WAIT holds until the reference rows up to min(p+R, H/2-1) are complete
  (REF_PRESENT frames only) and, for the last row of a block row, until
  ``me_vec_claim - band_vec_done < 2``. On leaving it claims the block row and
  latches the block-row poison.
- RUN streams 4·ceil(W/8) + R columns, one per clock.
- DONE releases the current row (``me_cp_done`` + 1) and, for a REF_PRESENT frame,
  reference rows: row p−R after row p, or every remaining row of the frame after
  its last row.

A REF_PRESENT frame takes its reference rows in order from a running index,
``me_rp_used``, which advances by one per searched row and is cleared by
``regs_flush``. A frame without REF_PRESENT takes none and reads none. A REF_PRESENT
frame that is not REF_VALID is searched and released like any other.

A row takes W/2 + R + 5 clocks when nothing waits, two more when W mod 8 = 4,
because the last block column is padded to four columns. At 4 pixels per clock
two input rows take W/2 clocks, so with no horizontal blanking at all the input
is held back by about (R + 5)/(W/2) of the time (0.3 % at W = 4096, R = 2). With
the blanking of a normal sensor the search has slack.

Search pipeline
---------------

Lane d (0 to 2R) carries reference proxy row p + d − R, which stays in one RAM for
the whole row. CALC computes each lane's slot from the slot of row p and switches
off lanes outside the frame. Those lanes are never read, because their slot can
hold the row the builder is filling. Their pixels, and columns left or right of
the frame, only feed excluded candidates.

======= ================================================================================
Stage   Work
======= ================================================================================
S0      column counter; at every E/2-th column one read of the current RAM and of
        every enabled lane RAM, same word address
S1      RAM data into the lane word registers (crossbar from slot to lane)
S2      pixel select within the word, shift into 2R+1 taps per lane and R+1 taps of
        the current pixel
S3      (2R+1)^2 absolute differences of P(x) against Q(x+dx) of every lane, set to
        zero outside the frame's W/2 columns
S4      14-bit differences added into a 16-bit sum per candidate over the four
        columns of a block column; SAD RAM read at the fourth column
S5      block-column sum plus the partial SAD from the RAM (zero on the first row
        of the block row)
S6      SAD RAM write, or on the last row of the block row, hand-off to the
        decision
======= ================================================================================

The stream leads the current pixel by R columns, so column x is in S3 while the
taps hold Q(x−R) to Q(x+R).

Decision
--------

The decision takes the CAND_N SADs of a block with its tag. Leaves are marked
invalid for the zero vector and for excluded candidates. The margins come from the
tag: zero at the frame edge, two for the block column before a two-column last one,
and unlimited elsewhere. The bottom margin is the number of proxy rows below the
block, up to three. A binary tree of ceil(log2(CAND_N)) registered levels keeps
the left node unless the right one is valid and strictly smaller, which gives the
first minimum in raster order. The last stage compares N + ZERO_BIAS with Z and
registers the vector write, ``me_sad_*`` and ``me_poison``. FORCE_ZERO_MV and a
missing REF_VALID force (0, 0) and report Z. The poisoned bit and the statistics
follow REF_VALID as the specification says, and ``me_poison`` is given with the
last block of a poisoned block row.

RAM access schedule
-------------------

- Current proxy. The builder writes only the row after the last complete one, and
  the search reads only a complete row that it has not yet released. The band
  starts a row only while fewer than two are held, so the two are always in
  different RAMs.
- Reference proxy. The builder writes the first incomplete row. The search reads
  rows p−R to p+R of the frame, all complete before RUN and none released before
  DONE. Lanes outside the frame are off.
- SAD. Within a row the read is in S4 and the write in S6 of the fourth column
  of a block column, so they fall two clocks apart in a four-clock pattern. The
  next row's first column enters S0 six clocks after the last column of the
  previous row, and its first read comes R + 7 clocks after that row's last
  write. The first row of a block row does not read, and the last does not
  write.
- Vector. Block row k goes to the RAM of parity k[0]. The band reads every clock,
  so the decision's write takes the port. It is only claimed once
  ``band_vec_done`` has reached k − 1, and the band then reads only block row
  k − 1, in the other RAM.

Timing of a block row
---------------------

With no waiting, a row runs as follows. Clocks are counted from the edge that
takes the band's last pair (``eol``) of the row to the edge at which the event's
register changes.

============================================= =====================================
Event                                         Clock
============================================= =====================================
row count of the builder                      1
RUN entered, column 0 in S0                   5
last stream column in S0                      4·ceil(W/8) + R + 4
``me_cp_done`` and ``me_rp_done``             4·ceil(W/8) + R + 6
last vector written, ``me_vec_rows`` + 1      4·ceil(W/8) + R + ceil(log2(CAND_N)) + 13
============================================= =====================================

Rows follow each other every 4·ceil(W/8) + R + 5 clocks when the next row is
already complete. The vector latency and the row period agree with the smoke
simulation (72 clocks for W = 100 and R = 2, 27 clocks per row for W = 36).
