Demosaic design specification
=============================

``stn_dm_top`` demosaics a RAW12 Bayer stream at P pixels per clock (P = 4 by
default). Three stages run one after the other, each reading a window of rows
from a row ring and writing its result into the next ring: green
(``stn_dm_green``), red and blue (``stn_dm_rb``) and the chroma filter
(``stn_dm_chroma``). What is seen at the ports is in the demosaic interface. This
note fixes the arithmetic, the row flow and the unit interfaces, so the
bit-exact model needs nothing else.

::

   s_axis -> stn_ingress -> raw ring -> stn_dm_green -> interp ring -> stn_dm_rb -> chroma ring -> stn_dm_chroma -> stn_stream_out -> m_axis
   APB <-> stn_dm_regs (registers, two frame contexts, interrupts, statistics) -> every unit

Fixed formats are in ``rtl/include/stn_dm_consts.vh`` and sizes that follow
from the build parameters in ``rtl/include/stn_dm_defs.vh``. The ingress, the
RAM wrapper, the reset synchronizer, the FIFO and the arithmetic cells
(``stn_lut_interp``, ``stn_recip``, ``stn_ratio``) are the ones of ``stn_top``
and keep the behavior given in its design specification.

Arithmetic
----------

All values are integers, ``>>`` is an arithmetic shift (floor, also for
negative values), ``clamp(x)`` limits x to 0..4095 and ``msb(x)`` is the index
of the highest set bit of x > 0.

Colors and edges
~~~~~~~~~~~~~~~~

I(y, x) is the raw pixel at row y and column x of a W x H frame. The color of
a site follows from the phase and the parities of y and x:

===== ======= ================ ================
Phase Name    R at (y%2, x%2)  B at (y%2, x%2)
===== ======= ================ ================
0     RGGB    (0, 0)           (1, 1)
1     GRBG    (0, 1)           (1, 0)
2     GBRG    (1, 0)           (0, 1)
3     BGGR    (1, 1)           (0, 0)
===== ======= ================ ================

The other two sites of a quad are G. Every window is mirrored about the edge
pixel: a row index v outside the frame is read as my(v) = −v for v < 0 and
2(H − 1) − v for v > H − 1, and a column index as mx(u) likewise with W. The
mirror keeps the parity, so a mirrored pixel has the color of the site it
stands for. Every stage mirrors its own input, so a stage's window reads the
previous stage's results at mirrored positions.

Green
~~~~~

At a G site G(y, x) = I(y, x). At an R or B site, with I the raw frame and all
positions mirrored::

    lH  = 2 I(y, x) − I(y, x−2) − I(y, x+2)
    gH  = |I(y, x−1) − I(y, x+1)| + |lH|
    eH  = 2 (I(y, x−1) + I(y, x+1)) + lH                 (four times the estimate)
    lV, gV and eV likewise along the column
    S   = 2 eH          if gH + T < gV                    (horizontal)
        = 2 eV          if gV + T < gH                    (vertical)
        = eH + eV       otherwise                         (mean)
    G8(y, x) = min(max(S, 0), 32760)                      (green in eighths, 15 bits)
    G(y, x)  = (G8(y, x) + 4) >> 3                        (= clamp((S + 4) >> 3))

At a G site G8(y, x) = 8 I(y, x). gH and gV are below 2^14 and T is 14 bits,
so the decision is the same in fixed and floating point. The decision of every
R and B site is counted in STAT_GREEN_H or STAT_GREEN_V, or in neither for the
mean. The interp ring keeps G8, so red and blue work from the unrounded
estimate, while the output G and the diagonal gradients use the rounded G.

Red and blue
~~~~~~~~~~~~

The stage reads the raw frame I and the green plane G8 in a 3 x 3 window and
writes the rounded G with the two color differences Cr = R − G and Cb = B − G
in quarters of a DN, each a 15-bit two's complement value. With
D8(y, x) = 8 I(y, x) − G8(y, x), a 16-bit signed difference in eighths, and G
the rounded green:

- At an R site Cr = (D8(y, x) + 1) >> 1, and at a B site
  Cb = (D8(y, x) + 1) >> 1.
- At a G site the difference of the color found in the same row comes from the
  row pair (y, x−1), (y, x+1) as (S + 2) >> 2, and the difference of the other
  color from the column pair (y−1, x), (y+1, x) likewise.
- At an R site Cb comes from the four diagonal B sites, and at a B site Cr is
  the mirror case::

      dD1 = |I(y−1, x−1) − I(y+1, x+1)| + |2 G(y, x) − G(y−1, x−1) − G(y+1, x+1)|
      dD2 = |I(y−1, x+1) − I(y+1, x−1)| + |2 G(y, x) − G(y−1, x+1) − G(y+1, x−1)|
      S1  = pair sum of (y−1, x−1), (y+1, x+1);   S2 = pair sum of (y−1, x+1), (y+1, x−1)
      C   = (S1 + 2) >> 2          if dD1 + T < dD2
          = (S2 + 2) >> 2          if dD2 + T < dD1
          = (S1 + S2 + 4) >> 3     otherwise

The pair sum S of two same-color neighbours a and b is normally
D8(a) + D8(b). Across an edge between strong colors the two differences
disagree, and their mean fits neither side, so the pair is split when
\|D8(a) − D8(b)\| > 4096 (512 DN). A split pair takes the side nearer the center
in green::

    S = 2 D8(a)          if split and |G(a) − G(y, x)| < |G(b) − G(y, x)|
      = 2 D8(b)          if split and |G(b) − G(y, x)| < |G(a) − G(y, x)|
      = D8(a) + D8(b)    otherwise

A difference C built from a split pair is then limited to the range of the
raw samples it came from::

    L(v) = (8 v + 1 − G8(y, x)) >> 1
    C'   = min(max(C, L(Imin)), L(Imax))

Imin and Imax are the lowest and highest raw value of the pair at a G site and
of all four diagonal samples at an R or B site. A diagonal difference is
limited when its chosen pair is split, or for the mean when either pair is.
The output color then stays within a DN of that range, where the plain mean
could land thousands of DN off. Both rules leave smooth and gray detail
alone, because there the differences of a pair agree to well under 512 DN.

The differences need no clamp, because every value above stays in
−16380..16380. Carrying green in eighths and the differences in quarters
keeps the rounding error of Cr and Cb at an eighth of a DN. The range weights of
the chroma filter amplify an error of their inputs, and with integer
differences the error against a floating-point model reached several DN at
some range tables. The diagonal gradients and the pair choices use the
rounded G, so a floating-point model may decide differently. Such a model
takes the green, diagonal and pair decisions from this one.

Chroma filter
~~~~~~~~~~~~~

For the pixel (y, x) with center values Gc, Crc and Cbc, the 25 taps are the
chroma entries at (my(y + dy), mx(x + dx)) for dy, dx in {−4, −2, 0, 2, 4}::

    s   = max(SIGMA_C(Gc), 16)
          SIGMA_C: k = Gc >> 8, f = Gc & 255,
          (256 CNOISE[k] + (CNOISE[k+1] − CNOISE[k]) f + 128) >> 8
    d   = |Cr(tap) − Crc| + |Cb(tap) − Cbc|                  (quarters of a DN, 16 bits)
    v   = (d r + 2^(e+4)) >> (e+5),  e = msb(s), r = RCP(NORM(s))
    WR  = 0                                                   if v ≥ 4096
        = (256 CRANGE[k] + (CRANGE[k+1] − CRANGE[k]) f + 8) >> 4   otherwise,
          k = v >> 8, f = v & 255, CRANGE[16] = 0
    w   = CSW[class(dy, dx)] WR                               (20 bits)
    w   = max(w, 1) for the center tap
    SW  = sum of w over the 25 taps                           (25 bits, never zero)
    SR  = sum of w Cr(tap);  SB = sum of w Cb(tap)            (signed, 40 bits)
    Cr' = sign(SR) min(4095, (|SR| q + 2^(e'+18)) >> (e'+19)),  q = RCP(NORM(SW)), e' = msb(SW)
    Cb' likewise from SB
    R   = clamp(Gc + Cr');  B = clamp(Gc + Cb');  G = Gc

RCP and NORM are the reciprocal table and normalization of ``stn_top``'s
design specification (section Arithmetic). v is its ratio index of d/4
against s, computed without dropping the quarters: ``stn_ratio`` with
PRE_SHIFT 2. v = 4096 is a chroma distance of four sigma, so CRANGE[k] is the
weight at k/4 sigma and the weight falls linearly to zero at four sigma. The
normalization takes the weighted mean of quarters and rounds it once to whole
DN. The center weight is forced to at least one, so SW is never zero and a
pixel whose neighbours all differ by more than four sigma keeps its own
differences. With CHROMA_EN clear, R = clamp(Gc + ((Crc + 2) >> 2)) and
B = clamp(Gc + ((Cbc + 2) >> 2)) with the same latency.

Rates
-----

A stage streams a row at P pixels per clock with no gap and starts the next
row in the following clock when that row is ready. Each stage does exactly H
rows per frame, and a frame's last rows need only mirrors of rows already
held, so back-to-back frames keep full rate when both of these hold:

- H ≥ 12, because a shorter frame would need a third context while the
  previous frame drains.
- W/P ≥ 40 clocks, the longest stage latency from a ring read to the write
  of its result (``stn_dm_chroma`` into the output FIFO). A stage cannot start
  a row before the row above it has left the previous stage's pipeline.

The chroma filter takes 30 clocks at P = 4 and 31 at P = 2 from a ring read to
the FIFO write in unstalled flow (section Output and credits), so the limit
leaves room for the other stages.

Frames that miss either limit are processed bit-exact at a lower rate.

Pipeline latency
~~~~~~~~~~~~~~~~

============================== =========== =========== ==================================================
Step                           P = 4       P = 2       From, to
============================== =========== =========== ==================================================
ring read                      2           2           ``ring_issue`` to ``ring_valid``
``stn_dm_green``               7           7           ``ring_valid`` to ``green_valid``
``stn_dm_rb``                  7           7           ``ring_valid`` to ``rb_valid``
``stn_dm_chroma``              30          31          ``ring_issue`` to the output FIFO write, unstalled
row ready                      3           3           a row's last write to the first read that uses it
============================== =========== =========== ==================================================

Every step has a fixed latency except the chroma filter's window, which waits
for credits.

Line delay
~~~~~~~~~~

In unstalled flow (no blanking, downstream always ready, W/P ≥ 40) the first
beat of output row r is accepted exactly 10·W/P + 61 clocks after the first
beat of input row r at P = 4, and 10·W/P + 62 clocks at P = 2. Of the clocks
beyond the 10 rows, 57 at P = 4 are spent in the ingress, the three rings and
the three stages, and 4 are the wait of the frame's start beat at the head of
the ingress for its context answer (Frame contexts), which the beats queued
behind it keep in gap-free flow. The extra clock at P = 2 is the chroma filter's wait for a second
beat to its right (Pipeline latency). Blanking and backpressure add to the
delay, and output row r never starts before input row min(r + 7, H − 1) of
its frame is in.

Row flow
--------

Rows are the unit of flow control. Each ring is a ``stn_ring`` cell of
``rtl/common``, a store (``stn_ring_store``) and a read schedule
(``stn_ring_sched``). The store holds a row RAM per row (through
``stn_ram_sp``), each touched at most once per clock, and counts rows with
free-running ``CNT_W``-bit counters of allocated, completed and released rows.
Row n of the ring's stream (counted across frames) sits in ring row n mod ROWS.
The cells take the frame geometry on ``regs_geometry`` and nothing else of a
context.

============ ========= ======= ============================ ========================================
Ring         Rows      Window  Producer                     Consumer
============ ========= ======= ============================ ========================================
raw          8         5 rows  ingress                      ``stn_dm_green``
interp       5         3 rows  ``stn_dm_green``             ``stn_dm_rb``
chroma       11        9 rows  ``stn_dm_rb``                ``stn_dm_chroma``
============ ========= ======= ============================ ========================================

A consumer with window half-height K starts output row r of a frame when all
of these hold:

- rows 0 to min(r + K, H − 1) of the frame are complete in its ring,
- the consumer's output has room: the next ring has a free row (allocated
  minus released is below its size), and the row is allocated there in the
  same clock. The chroma ring's consumer has no next ring and instead issues
  each beat only against a credit from the output cell (below).

It then reads the row's W/P beats, one per clock, each beat taking the same
beat of 2K + 1 ring rows (the RAMs are read once per word, see Row RAM
packing). Row r + i of the window (i = −K..K) is frame row
my(r + i). Each distinct row is read once and the mirror is done by a row
select after the RAM, so no row RAM sees two accesses in one clock. Column
mirroring is done in the consumer's window registers from the neighbouring
beats, never by extra RAM reads. When row r is done, ring rows up to frame
row r − K are released, and when row H − 1 is done every row of the frame is
released. In unstalled flow green runs output row r while input row r + 3
arrives, red and blue while input row r + 5 arrives and the chroma filter
while input row r + 10 arrives.

The raw ring allocates a row when the ingress writes the row's first beat, and
``ing`` is held off (``ring_ready`` low) at the first beat of a row while no
row is free. The interp and chroma rings are allocated by their producers'
row starts (``src_alloc``), so a write to them is never refused.

Every ring row keeps the frame context bit and the input row's flag, written
with the row. The consumer takes the frame's geometry and every other field
from the context of the frame's row 0, and carries the context bit and the
center row's flag through its pipeline into the next ring.

Row RAM packing
~~~~~~~~~~~~~~~

A row RAM word holds as many whole beats as fit in ``RAM_WORD_W`` (256) bits,
the width of one macro column (``rtl/include/stn_ring_defs.vh``). The counts
are ``DM_RAW_WORD_BEATS``, ``DM_INTERP_WORD_BEATS`` and
``DM_CHROMA_WORD_BEATS``. Beat b of a row sits in lane b mod WORD_BEATS of word
b / WORD_BEATS, with lane 0 in the low bits.

======== ========= ============== ========== ============== ================
Ring     Beat bits Beats per word Word bits  Words per row  Macros per row
======== ========= ============== ========== ============== ================
raw      48        5              240        205            1
interp   108       2              216        512            2
chroma   168       1              168        1024           4
======== ========= ============== ========== ============== ================

The table is for the default build (P = 4, MAX_WIDTH 4096). At P = 2 the rings
pack 10, 4 and 3 beats. The three rings take 62 ``fakeram7_256x256`` macros,
where one beat per word needed 96. A row RAM deeper than one macro (256 words) is
split by the store into tiles of 256 words, and the last tile is rounded up to
a power of two, so no read can address past the end of an array at any build.

The store collects a word's beats in its word register and writes the word
once, with the word's last beat or with the row's last beat, so the last word of
a row may be partial. The first beat of a word clears the lanes above it, so a
partial word is written with zeros in its unused lanes. The word address and
the lane come from counters. A row counts as complete in the clock its last word
is written, the same clock as with one beat per word, so the row-ready latency
and the line delay do not change.

The schedule reads the RAMs only at the first beat of a word. The store keeps
the later lanes of each window row in a shift register and sends one per beat,
so a beat still reaches ``ring_valid`` DM_RING_RD_LAT (2) clocks after its
issue, rows stream at one beat per clock with no gap, and a stall between two
beats of a word only holds the register. The register costs (WORD_BEATS − 1)
beats per window row: 960 flops in the raw ring and 324 in the interp ring at
the default build.

``stn_ring_sched`` can also wait for more rows than the window reads
(parameter LEAD, HALF by default, and never below it). Row r then starts only
when rows up to min(r + LEAD, H − 1) are complete, while the window stays
2·HALF + 1 rows and rows are released as above. The ring must then hold
HALF + LEAD + 2 rows for a row to be written while one is read, and its
row counters (CNT_W, 8 bits) allow at most 255. The demosaic builds every
ring with LEAD = HALF.

``stn_ring_sched`` can also read several stores in lockstep (parameter RINGS).
It then starts a row only when every ring holds the rows its window needs,
drives one set of read controls for all of them, releases the same rows in
each and returns a flag per ring. The context bit and the geometry come from
ring 0. The demosaic uses one store per schedule.

Output and credits
~~~~~~~~~~~~~~~~~~

The common output cell ``stn_stream_out`` holds DM_OUT_DEPTH (40) output
beats in ``stn_credit_fifo``, a FIFO cell that also does the credit accounting. An entry is a beat with its
five flags (sof, eol, eof, ctx and flag). The cell keeps a count of free
entries, those neither filled nor reserved. An issue by the chroma ring
(``ring_issue``) reserves an entry and a pop returns one. ``out_credit`` is
registered from the count after this cycle's issue and pop, and is high when it
is above zero. A reserved beat always finds its entry, so downstream
backpressure pauses the chroma ring's reads and no stall reaches the filter
pipeline.

The chroma filter keeps at most two window beats in its window slots while
the beats to their right are read (one at P = 4, two at P = 2). At the end of
a row the slots advance without new beats until the row's last beat has left,
as long as no beat of the next row has arrived. The held beats hold reserved
entries, so a drained FIFO always has credit for the beats they wait for.
After the window register the pipeline has a fixed latency and no enable.

The latency from the issue of a beat to its FIFO write in unstalled flow is
the sum of these stage groups:

======================================================== ======= =======
Stage group                                              P = 4   P = 2
======================================================== ======= =======
ring read into the window slots                          2       2
wait for the beats to the right                          1       2
mirrored window register                                 1       1
sigma and its reciprocal                                 5       5
per-tap copies of the reciprocal                         1       1
ratio                                                    2       2
range weight                                             2       2
weight                                                   1       1
weighted differences                                     1       1
adder trees                                              5       5
offset removal and magnitude                             2       2
normalization (product, partial sums, shift, limit)      5       5
RGB and clamp                                            1       1
FIFO write                                               1       1
total                                                    30      31
======================================================== ======= =======

Both totals are below DM_OUT_DEPTH − 4 (36), so the FIFO never limits an
unstalled stream, and the ring can issue every clock while ``m_axis_tready``
is high.

The synthesis flow refuses a memory array above 4096 bits, so the cell splits
its storage into column slices of at most 4096 / DM_OUT_DEPTH bits (two slices
of 102 and 47 bits for the 149-bit entry at P = 4). All slices share one write
pointer, one read pointer, one level and one free count. Both pointers are one-hot and the head
is an AND-OR of the entries, so no read can address a slot past the last entry
although the depth is not a power of two. We keep 40 entries because a depth of
64 would add 24 entries of P·36 + 5 bits (about 3,600 flops at P = 4, 60% more
than the FIFO has now) and buy no rate, since 40 already covers the latency
with the margin that the credit loop needs.

``m_axis_tdata`` is the FIFO head, and ``m_axis_tuser`` and ``m_axis_tlast``
are the head's flags gated with ``m_axis_tvalid``. ``out_frame_done`` and
``out_row_flag`` are high in the cycle the beat is accepted, with their
context bits low outside the pulse, so ``stn_dm_regs`` closes the context in
the next cycle.

Frame contexts
--------------

``stn_dm_regs`` keeps the programmed registers, one snapshot and two frame
contexts, each a ``DM_CFG_W``-bit vector laid out by the ``DM_CFG_*``
offsets. Legal frames take contexts in turn (frame n of the legal frames since
reset uses context n mod 2). Both contexts go to every unit on ``regs_cfg``,
and a unit picks one with the context bit that travels with its data. A
context is never rewritten while rows of its frame are in the block, because
it closes only when the output cell has sent the frame's last beat
(``out_frame_done``).

The start of frame follows ``stn_top``: ``ing_sof_req`` rises when a frame's
first beat waits at the head of the ingress, the snapshot is taken at the next
clock edge, and ``regs_sof_ack`` answers with ``regs_sof_drop`` (illegal
geometry) two clocks after the request, or with ``regs_sof_ctx`` once a context
is free, three clocks after the request at the earliest. A context closes at
the clock edge that ends the cycle of ``out_frame_done``, and a flagged row
reported in that cycle still counts for the closing frame. Statistics are counted per
context and latched with FRAME_STATUS when the context closes.

Unit interfaces
---------------

Every unit has the parameters PIXELS_PER_CLOCK and MAX_WIDTH, which size the
include file, ``clk`` and the synchronized ``rst_n``. A signal is named after
the unit that drives it (``ring_*`` for a ring). A valid/ready pair moves a
transfer in every cycle in which both are high, and a pulse is high for one
cycle. Pixel p of a beat sits in bits [p·PW +: PW] for an entry of PW bits.
Window row i (i = 0 at the top, frame row my(r + i − K)) of a window sits in
bits [i·P·PW +: P·PW].

stn_ingress
~~~~~~~~~~~

As in ``stn_top``, with the context geometry on ``regs_geometry`` (two
``GEOMETRY_W`` fields, context c at [c·GEOMETRY_W +: GEOMETRY_W], width in
the low 14 bits and height above). ``band_ready`` is the raw ring's
``ring_ready``.

stn_ring
~~~~~~~~

Parameters ROWS, HALF (K), LEAD (rows written below the center before a row
starts, K by default), PW (entry bits per pixel), WORD_BEATS (beats per row
RAM word) and EXT_ALLOC (0 for the raw ring, 1 for the others).

================== ===== ================= ====================================================
Signal             Dir   Width             Meaning
================== ===== ================= ====================================================
regs_geometry      in    2·GEOMETRY_W      both contexts' {height, width}, as for the ingress
src_valid          in    1                 beat written
ring_ready         out   1                 with EXT_ALLOC = 0, low at a row's first beat while
                                           no row is free; else always high
src_data           in    P·PW
src_ctx            in    1                 frame context of the row
src_sof            in    1                 first beat of a frame (not used: a frame's rows are
                                           counted from the height of its context)
src_eol            in    1                 last beat of a row
src_flag           in    1                 with ``src_eol``: the row is flagged; the row's
                                           context bit is taken with it
src_alloc          in    1                 pulse, the producer has started a row (EXT_ALLOC = 1)
ring_free          out   1                 level, a row can be allocated this cycle
dst_free           in    1                 level, the consumer's next ring has a free row
ring_alloc         out   1                 pulse, a row read starts (to the next ring's
                                           ``src_alloc``)
dst_ready          in    1                 a beat may be read this cycle (1 except for the chroma
                                           ring, where it is ``out_credit``)
ring_issue         out   1                 pulse, a beat was read
ring_valid         out   1                 window beat, DM_RING_RD_LAT (2) clocks after the issue
ring_data          out   (2K+1)·P·PW       window, row i = frame row my(r + i − K)
ring_ctx           out   1
ring_sof           out   1                 first beat of a frame
ring_sol           out   1                 first beat of a row
ring_eol           out   1                 last beat of a row
ring_eof           out   1                 last beat of a frame
ring_flag          out   1                 the center row is flagged
ring_odd           out   1                 the center row r is odd
================== ===== ================= ====================================================

stn_dm_green, stn_dm_rb, stn_dm_chroma
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each takes ``regs_cfg`` and the ``ring_*`` window of its input ring (the chroma
filter takes no ``ring_odd``) and has a fixed latency from ``ring_valid`` to its
output, except that the chroma filter
may hold up to two window beats while it waits for the beats to their right.
Its outputs are ``<unit>_valid``, ``<unit>_data``, ``<unit>_ctx``,
``<unit>_sof``, ``<unit>_eol``, ``<unit>_eof`` and ``<unit>_flag`` (with
``_eol``), with ``green``, ``rb`` and ``chroma`` as the unit names. Green and
red-blue write the next ring (their ``_valid`` is its ``src_valid``), so
``_eof`` is left unconnected there.

Green and red-blue share ``stn_dm_stage_side``, which carries the framing flags
through their seven stages and picks the Bayer phase and threshold of each
beat's context.

================== =============== ==========================================================
Unit               Output pixel    Format
================== =============== ==========================================================
stn_dm_green       27 bits         raw in [11:0], G8 in [26:12]
stn_dm_rb          42 bits         G in [11:0], Cr in [26:12], Cb in [41:27]
stn_dm_chroma      36 bits         R in [11:0], G in [23:12], B in [35:24]
================== =============== ==========================================================

``stn_dm_green`` also reports its decisions: ``green_stat_valid`` (with each
output beat), ``green_stat_ctx``, ``green_stat_h`` and ``green_stat_v`` (P
bits each, bit p set when pixel p is an R or B site that took the horizontal
or vertical estimate).

stn_stream_out
~~~~~~~~~~~~~~

The output cell is built with DATA_W = DM_OUT_W, DEPTH = DM_OUT_DEPTH and
FLAGS = 1, and its ports are given in the Stancha-TNR design specification
(section Common cells). Its inputs are the ``chroma_*`` beats, its
``ring_issue`` is the chroma ring's, and ``out_row_flags[0]`` is the
``out_row_flag`` of ``stn_dm_regs``.

stn_dm_regs
~~~~~~~~~~~

================== ===== ================= ====================================================
Signal             Dir   Width             Meaning
================== ===== ================= ====================================================
p*                 —     —                 APB4 slave
regs_cfg           out   2·DM_CFG_W        both contexts
ing_sof_req        in    1                 as in ``stn_top``
ing_sof_missing    in    1
regs_sof_ack       out   1
regs_sof_drop      out   1
regs_sof_ctx       out   1
ing_err            in    4                 pulses, bit order of ERR_STATUS[3:0]
ing_err_ctx        in    1
ing_cfg_err        in    1
ing_in_frame       in    1
green_stat_*       in    —                 decisions
out_frame_done     in    1                 closes the context ``out_done_ctx``
out_done_ctx       in    1
out_row_flag       in    1
out_flag_ctx       in    1
irq_frame_done     out   1
irq_error          out   1
================== ===== ================= ====================================================
