HDR merge design specification
==============================

``stn_hdr_top`` merges a high-gain (HG) and a low-gain (LG) RAW12 capture into
one linear RAW16 stream at P pixels per clock (P = 4 by default). Each stream
has its own ingress and its own row ring. One read schedule reads both rings
in lockstep, ``stn_hdr_motion`` turns the two 7-row windows into a motion
weight per 2x2 quad, and ``stn_hdr_merge`` blends each pixel. What is seen at
the ports is in the HDR merge interface. This note fixes the arithmetic, the
row flow, the pairing and the unit interfaces, so the bit-exact model needs
nothing else.

::

   s_hg_axis -> stn_ingress (HG) -> HG ring --+                        +-> center pixels --+
                                              +-> one read schedule ---+                   +-> stn_hdr_merge -> stn_stream_out -> m_axis
   s_lg_axis -> stn_ingress (LG) -> LG ring --+   (stn_hdr_ring)       +-> stn_hdr_motion -+
   APB <-> stn_hdr_regs (registers, pairing, two frame contexts, interrupts, statistics) -> every unit

Fixed formats are in ``rtl/include/stn_hdr_consts.vh`` and sizes that follow
from the build parameters in ``rtl/include/stn_hdr_defs.vh``. The ingress, the
RAM wrapper, the reset synchronizer, the ring cells, the credit FIFO and the
arithmetic cells (``stn_lut_interp``, ``stn_recip``, ``stn_ratio``) are
shared with the other blocks. The arithmetic cells keep the behavior given in
the Stancha-TNR design specification, section Arithmetic.

Arithmetic
----------

All values are integers, ``>>`` is a shift that rounds towards minus infinity
and ``msb(x)`` is the index of the highest set bit of x > 0. HG(y, x) and
LG(y, x) are the raw pixels of the pair's two frames, and FH(y) and FL(y) tell
whether row y is flagged in HG and in LG. Register values are those of the
pair's context.

Linearize
~~~~~~~~~

::

    h  = max(HG − BLACK_HG, 0)                         (12 bits, DN)
    g  = max(LG − BLACK_LG, 0)                         (12 bits)
    p  = g · R                                         (33 bits, 16 fraction bits)
    l  = (p + 2^11) >> 12                              (20 bits, unsigned 16.4, ≤ 1,048,320)

l keeps four fraction bits, so its rounding error is 1/32 DN. R has 16
fraction bits because with 8 the error of R alone at ratios such as 5.3 exceeds
the linearity target at LG full scale.

Motion weight
~~~~~~~~~~~~~

The proxy compares the two streams on values clipped at CLIP, so static areas
where HG clips compare equal::

    hc = min(h, CLIP)
    lc = min((p + 34816) >> 16, CLIP)                  (= min((l + 8) >> 4, CLIP))

A quad is the 2x2 block of pixels with rows 2i, 2i + 1 and columns 2j, 2j + 1.
The box of pixel (y, x) is the 3 x 3 quads centered on its quad, a 6 x 6 pixel
footprint with top-left corner (Y0, X0) = (2⌊y/2⌋ − 2, 2⌊x/2⌋ − 2)::

    SH = sum of hc(my(Y0 + i), mx(X0 + j)) over i, j in 0..5      (18 bits)
    SL = the same sum of lc                                       (18 bits)

``my`` mirrors a row about the edge pixel, my(v) = −v for v < 0 and
2(H − 1) − v for v > H − 1, and ``mx`` mirrors a column likewise with W. At the
top edge the box rows of y = 0 and 1 are 2, 1, 0, 1, 2, 3, and at the right
edge the box columns of x = W − 2 and W − 1 are W − 4, W − 3, W − 2, W − 1,
W − 2, W − 3. Both pixels of a quad column and both rows of a quad have the
same box, so every value below up to the motion weight is per quad. The box
of an even row y uses rows y − 2 to y + 3 and that of an odd row y − 3 to
y + 2, all within the 7-row window y − 3 to y + 3 that the ring delivers.

::

    d  = |SH − SL|                                     (18 bits)
    n  = (7 · SL) >> 8                                 (noise index, ≤ 4031)
    s0 = (256 NOISE[k] + (NOISE[k+1] − NOISE[k]) f + 128) >> 8,  k = n >> 8, f = n & 255
    s  = max(s0, 16)                                   (sigma, unsigned 11.1, 8.0 to 2047.5 DN)
    q  = (d · RCP(NORM(s)) + 2^(e+5)) >> (e+6),  e = msb(s)
    wm0 = 0                                                       if q ≥ 4096
        = (256 MOTION[k] + (MOTION[k+1] − MOTION[k]) f + 128) >> 8   otherwise,
          k = q >> 8, f = q & 255, MOTION[16] = 0

The noise index scales SL by 7/256, so knot k sits at SL = 9362.3k, a mean
pixel level of 260.1k DN over the 36 pixels, and n stays below 4096 for any
CLIP. Software programs NOISE[k] as twice the standard deviation of SH − SL of
a static scene at that level. The products in s0 and wm0 are signed.

s0 is ``stn_lut_interp`` with ENTRY_W 12, OUT_W 12 and ROUND_SHIFT 8. RCP and
NORM are the reciprocal table and normalization of the Stancha-TNR design
specification, here ``stn_recip`` with IN_W 12 (s is never zero). q is
``stn_ratio`` with DIFF_W 18, PRE_SHIFT 3 and RATIO_W 26, and equals
1024 d / (s/2) to within the table's error, so q = 1024 is one sigma and
q = 4096 four. wm0 is ``stn_lut_interp`` with ENTRY_W 11, OUT_W 11 and
ROUND_SHIFT 8, fed the 16 MOTION knots with a zero knot 16. q ≥ 4096 is
decided beside the table, whose index is q[11:0].

::

    wm = 1024    if MOTION_EN = 0, or FH or FL is set for any of the six box rows my(Y0 + i)
       = wm0     otherwise

Merge
~~~~~

::

    ws = (256 SAT[k] + (SAT[k+1] − SAT[k]) f + 128) >> 8,  k = HG >> 8, f = HG & 255, SAT[16] = 0
    w0 = (ws · wm + 512) >> 10                         (unsigned 1.10, 0 to 1024)
    w  = 1024    if FL(y)
       = 0       if FH(y) and not FL(y)
       = w0      otherwise
    out = min(max((1024 l + w (16 h − l) + 2^13) >> 14, 0), 65535)

ws is indexed by the raw HG pixel, before the black level, through
``stn_lut_interp`` with ENTRY_W 11, OUT_W 11 and ROUND_SHIFT 8. The sum in
``out`` has 14 fraction bits and is rounded half up. It lies between 1024 l
and 2^14 h, so it is never negative and ``out`` never exceeds 65,520. The
clamp only states the output range. w = 1024 gives out = h exactly, and
w = 0 gives out = (l + 8) >> 4.

Modes
~~~~~

============ ================================= =========================================
MODE         Output                            Weights and statistics
============ ================================= =========================================
0 and 3      ``out`` above                     as above
1 (HG only)  h                                 computed and counted as in mode 0
2 (LG only)  (l + 8) >> 4                      computed and counted as in mode 0
============ ================================= =========================================

Flagged rows
~~~~~~~~~~~~

A flagged row holds padding, not data. The rules above keep it out of the
output in merge mode:

- A pixel whose row is flagged in one stream takes the other stream alone:
  w = 0 when HG is flagged and w = 1024 when LG is flagged. When both are
  flagged w = 1024.
- A box that reads a flagged row of either stream, including a mirrored one,
  gives wm = 1024, so padding never turns the weight towards LG.

Statistics
~~~~~~~~~~

Per output pixel, in every mode: wm < 512 counts in STAT_LOW_WM and ws = 0
in STAT_SAT. Per output row: FH(y) counts in the HG field of STAT_FLAGGED and
FL(y) in the LG field.

Row flow
--------

``stn_hdr_ring`` holds one ring per stream, each a ``stn_ring_store`` with 10
rows, and one ``stn_ring_sched`` that reads both. Row n of a stream, counted
across pairs from reset, sits in ring row n mod 10. Every pair puts exactly H
rows into each ring, with an absent or ended stream's rows made by its
ingress, so the two rings stay in lockstep and one schedule serves both.

======== ===== ======= ============================================ ==========================
Ring     Rows  Window  Row RAM at P = 4, MAX_WIDTH 4096             Producer
======== ===== ======= ============================================ ==========================
HG       10    7 rows  1024 beats x 48 bits, 5 beats per 256-bit    HG ingress
                       word, 205 words
LG       10    7 rows  the same                                     LG ingress
======== ===== ======= ============================================ ==========================

A row RAM word holds HDR_WORD_BEATS whole beats: 5 beats of 48 bits at P = 4
and 10 beats of 24 bits at P = 2. The write side collects a word's beats and
writes the word once, and the read side reads a word once and shifts its
beats out, so each RAM sees at most one access per clock.

Each store allocates a row when its ingress writes the row's first beat, and
its ``ring_ready`` is low at a row's first beat while no row is free. The
schedule starts center row r of a pair when both rings hold rows 0 to
min(r + 3, H − 1) of the pair complete. It then issues the row's W/P beats,
one per clock and each only with ``out_credit`` high, reading the same word
of the seven window rows in both rings. Window row i (i = 0 at the top) is
frame row my(r − 3 + i). Each distinct row is read once and the mirror is a
row select after the RAM. Column mirroring is done in the motion unit's
window registers from the neighbouring beats, never by extra RAM reads. When
row r is done, rows up to frame row r − 3 are released in both rings, and
when row H − 1 is done every row of the pair is released.

While center row r is read the rings hold rows r − 3 to r + 3, the lagging
stream writes row r + 4 and two rows are left, so a stream can lead by two
rows before its ring is full. Every ring row keeps the pair's context bit and
its flag, written with the row. The schedule takes the geometry from the
context of the pair's row 0.

Rates
-----

The schedule issues a row at P pixels per clock with no gap and starts the
next row in the following clock when it is ready. A pair's last rows need
only mirrors of rows already held, so they are read with no further input.
Back-to-back pairs with no blanking keep full rate when both of these hold:

- H ≥ 8, the smallest legal height.
- W/P ≥ 21 clocks, the latency of ``stn_hdr_motion``, the longest unit.
  The condition that binds is the context: a pair's context is free
  4·W/P + 38 + q clocks after its last input beat, where q is the frame
  start wait of the line delay (at most 4), and the pair two behind it asks
  for that context H·W/P + 5 clocks after the same beat, which needs
  (H − 4)·W/P ≥ 33 + q. H = 8 with W/P = 21 leaves a margin of at least 47
  clocks.

Pairs that miss either limit are processed bit-exact at a lower rate.

Pipeline latency
~~~~~~~~~~~~~~~~

============================== =========== =========== ==================================================
Step                           P = 4       P = 2       From, to
============================== =========== =========== ==================================================
frame start wait               0, 2 or 4   0, 2 or 4   beats queued behind a start beat that waits for
                                                       its pairing answer (see Line delay)
ingress                        2           2           acceptance at the port to the ring write
row ready                      3           3           a row's last write to the first read that uses it
ring read                      2           2           ``ring_issue`` to ``ring_valid``
``stn_hdr_motion``             21          21          ``ring_valid`` to ``motion_valid``, unstalled
``stn_hdr_merge``              9           9           ``motion_valid`` to ``merge_valid``
output FIFO                    1           1           ``merge_valid`` to acceptance with tready high
============================== =========== =========== ==================================================

The motion latency is the sum of these stage groups:

======================================================== ======= =======
Stage group                                              P = 4   P = 2
======================================================== ======= =======
input register                                           1       1
row select and black level                               1       1
gain product g · R (two partial products)                2       2
rounding and clip (hc, lc)                               1       1
column sums over the six box rows                        1       1
wait for the beat to the right                           1       1
mirrored window register (column select)                 1       1
box sums                                                 1       1
d and noise index                                        1       1
noise table                                              2       2
sigma minimum                                            1       1
reciprocal                                               3       3
ratio                                                    2       2
motion table and the q limit                             2       2
motion enable and flag rule                              1       1
total                                                    21      21
======================================================== ======= =======

The proxies are formed on the beat as it comes from the ring, and each
column's six box rows are summed before the window, so the window registers
hold column sums instead of pixels and the box of a quad is the sum of six
mirrored column sums. The box needs two columns on each side of the beat,
which lie in the neighbouring beats at both values of P, so the wait is one
clock at both. The hold slot takes a beat's column sums when they are ready,
and the window register is loaded in the clock in which the column sums of
the beat to its right appear, or in the clock after the hold slot takes the
last beat of a row.

The merge takes the center pixels from the motion unit with wm. Its input
register gives every pixel lane its own copy of the context bit and the row
flags:

======================================================== ======= =======
Stage group                                              P = 4   P = 2
======================================================== ======= =======
input register                                           1       1
black level, first saturation table stage                1       1
gain partial products, second saturation table stage     1       1
gain sum, weight product ws · wm                         1       1
l rounding, weight rounding                              1       1
flag rule and mode, 16h − l                              1       1
blend partial products w · (16h − l)                     1       1
blend sum with 1024 l and the rounding constant          1       1
shift, clamp and output register                         1       1
total                                                    9       9
======================================================== ======= =======

The context copies hold the same value in every lane, and synthesis joins
equal registers unless told otherwise. We therefore mark them with the keep
attribute, and give every partial product of g · R (48 in the motion unit at
P = 4, two in each merge lane) its own registered copy of its half of R, and
each of the two blend partial products its own copy of w. A joined flop per
bit would drive all the products through about 1 ns of buffers. The blend is
split at bit 10 of 16h − l, so both products have short carry chains.

Every step has a fixed latency except the frame start wait, which depends on
the pairing, and the motion unit's wait for the beat to the right, which
depends on the credits.

Line delay
~~~~~~~~~~

In unstalled flow (no blanking, downstream always ready) the first beat of
output row r, for r ≤ H − 4, is accepted exactly 3·W/P + 38 + q clocks after
the last beat of input row r of the later stream, which is 4·W/P + 37 + q
clocks after its first beat, at P = 4 and at P = 2. The 3 rows are input rows
r + 1 to r + 3, which the window needs, the 38 clocks are the fixed steps of
the table above, and q is the stream's frame start wait. The later stream is
the one for which this sum is larger.

The frame start wait comes from the pairing. A start beat waits at the head
of its input buffer until its request is answered, and the beats that arrive
meanwhile queue behind it. A joining partner is answered in the cycle after
its request and its start beat leaves the buffer one cycle later, so q = 2.
An opening stream with a context free is granted three cycles after its
request, so q = 4. Each idle clock of the source afterwards drains one beat
of the queue, so a stream with no gap keeps q for all of its later beats. A
later frame start adds only the part of its own wait that exceeds the queue,
because its request rises as soon as its start beat is accepted. A source
that leaves at least q idle clocks after the start beat has q = 0.

Blanking, skew and backpressure add to the delay, and output row r never
starts before input row min(r + 3, H − 1) of both streams is in.

Output and credits
------------------

The common output cell ``stn_stream_out`` holds HDR_OUT_DEPTH (40) output
beats in a ``stn_credit_fifo`` in flops. The FIFO counts the entries that are neither
filled nor reserved, reserves one when the schedule issues a beat
(``ring_issue``), and drives ``out_credit`` from a register of that count
after this cycle's issue and pop. A reserved beat always finds its entry, so
downstream backpressure pauses the schedule and never stalls a pipeline. A
beat takes 2 + 21 + 9 + 1 = 33 clocks from its issue to its FIFO write in
unstalled flow, below HDR_OUT_DEPTH − 4, so the FIFO never limits an
unstalled stream.

The motion unit keeps at most one window beat in its window slots while the
beat to its right is read. At the end of a row the slots advance without a
new beat once the row's last beat has been read, as long as no beat of the
next row has arrived. The held beat holds a reserved entry, so a drained FIFO
always has credit for the beat it waits for. After the window register the
pipeline has a fixed latency and no enable.

``m_axis_tdata`` is the FIFO head, and ``m_axis_tuser`` and ``m_axis_tlast``
are the head's flags gated with ``m_axis_tvalid``. ``out_frame_done`` and
``out_row_flags`` are high in the cycle the beat is accepted, so
``stn_hdr_regs`` closes the context in the next cycle.

Ingress pairing controls
------------------------

Both streams use the ingress of ``stn_top`` with its frame-start handshake.
Pairing adds two inputs, ``regs_sof_skip`` and ``regs_frame_end``, which the
other blocks tie to zero. With both at zero the ingress behaves exactly as
before.

The ingress gets an input-side discard, separate from its frame state. While
the discard is on, every beat at the head of the input buffer is popped and
dropped, one per clock, until a ``tuser`` beat reaches the head. That beat
ends the discard and raises a frame-start request as usual. The output side
meanwhile goes on padding, so a stream whose frame was ended or skipped keeps
``tready`` high.

``regs_sof_skip`` comes with ``regs_sof_ack`` (``regs_sof_drop`` low). The
granted start is skipped: its beat is popped and dropped, the input-side
discard then drops the beats after it up to the next ``tuser``, and the frame
takes no context and raises no ``ing_cfg_err``. A skip grant is taken at once, also while the
output side pads a frame.

``regs_frame_end`` is a pulse, with the context on ``regs_sof_ctx`` in the
same cycle. It never raises an ``ing_err`` bit.

- With a frame open, the frame ends as on an early start of frame: the open
  row is padded with zeros to W and the remaining rows are zero, all of them
  flagged. The input-side discard starts in the same cycle. A frame that is
  already padding its remaining rows is not changed.
- With no frame open, the ingress opens a frame with the context on
  ``regs_sof_ctx`` and that context's geometry, and emits its H rows of zeros,
  all flagged, with ``ing_sof`` on the first beat. A discard state it was in
  (a long row or a dropped frame) is left for the padding. The input-side
  discard starts too, unless a frame-start request is pending, in which case
  no beat is dropped until that request is answered.

A few cases are settled in the ingress as follows:

- A frame end in the cycle in which the frame's last beat leaves the ingress
  changes nothing but the input-side discard. A frame end in the cycle in
  which a grant is taken ends the frame that has just started.
- The ``tuser`` beat that ends the discard is seen by the frame state in that
  same cycle, so its request rises as it would without a discard.
- A skipped missing start of frame has no ``tuser`` beat of its own, so the
  discard alone drops it. A skipped ``tuser`` start is dropped by the discard
  even when beats of the previous frame are still ahead of it.

Pairing
-------

``stn_hdr_regs`` answers both ingresses and pairs their frames. In each
cycle it evaluates the rules of the interface specification (section
Pairing) on these timings:

- A request is decided in the first cycle t in which ``ing_*_sof_req`` is
  high, except that a request of the stream that opened the pair still
  waiting for its partner is decided in the first cycle after that wait
  ends. No request of a stream is answered before the cycle after a
  ``regs_*_frame_end`` pulse that the stream still owes, so an answer below
  comes at that cycle when it would come earlier.
- An opening request takes the snapshot at the end of cycle t. A drop is
  answered in cycle t + 2 with ``regs_*_sof_ack`` and ``regs_*_sof_drop``,
  and a legal pair is granted in cycle t + 3 when a context is free, or in
  the cycle after a context closes. A context closed at the end of the cycle
  of ``out_frame_done`` is free in the next cycle. The answer to the opening
  request (grant or drop) is cycle n = 0 of the window.
- A joining request is answered with the pair's context (or with the drop of
  a dropped pair) in cycle t + 1, or together with the opening answer when it
  came before it. A join is decided on n ≤ PAIR_WINDOW in cycle t.
- A late partner's request is answered with ``regs_*_sof_ack`` and
  ``regs_*_sof_skip`` in cycle t + 1. "Fewer than H/2 rows" counts the other
  stream's ``ing_*_eol`` beats of the pair's context accepted by its ring
  before cycle t.
- Expiry is decided at the end of the cycle with n = PAIR_WINDOW. The absent
  stream's PAIR_MISSED is set in the next cycle, and ``regs_*_frame_end``
  pulses in that cycle when the absent stream has no open frame, or in the
  cycle after its open frames end. A frame is open from its grant (or its
  frame end pulse) until its ``ing_*_eof`` beat is accepted by the ring. A
  dropped pair expires without a pulse.

The silence count of stream X runs in the cycles in which X has an open
frame, X's ``ing_*_valid`` is low, and the other stream's ingress holds a
beat that its ring refuses (``ing_*_valid`` high, ``ring_*_ready`` low). Any
other cycle sets it to zero. When it reaches PAIR_WINDOW, ``regs_*_frame_end``
pulses for X with X's frame context, SILENT is set for X and the count
returns to zero.

The implementation settles these details of the timings above:

- The wait of the opening stream ends in the cycle in which its partner's
  join is decided, so the opener's next request is decided in the cycle after
  it.
- A request that meets a window already past a lowered PAIR_WINDOW is decided
  in the cycle after the expiry.
- An opening stream never owes a frame end. A stream that owes one still has
  its previous frame open, which holds the other stream to at most three rows
  of the newest pair (see Row flow), so its request is a late partner. A
  joining stream that owes a frame end gets its answer after the pulse,
  without delaying the pair.
- A legal pair is granted in cycle max(t + 3, c + 2), where c is the cycle of
  the ``out_frame_done`` that frees the next context.
- A silence count that reaches PAIR_WINDOW in cycle c gives the
  ``regs_*_frame_end`` pulse in cycle c + 1. An answer to the same stream that
  falls due in cycle c + 1 is given one cycle later.
- A late partner's PAIR_MISSED is set in ERR_STATUS in cycle t, the cycle its
  skip is decided, so it reads as set from the cycle of the skip answer on. A
  write of one to it in cycle t leaves it set. FRAME_STATUS takes PAIR_MISSED
  only at the expiry of the pair.
- CONFIG_ERR and RATIO_ERR are set when the ingress takes the dropped frame
  (``ing_*_cfg_err``), with the reason of the pair's snapshot.
- ERR_STATUS clears the bits of the byte lanes written. IRQ_STATUS and
  IRQ_ENABLE use byte lane 0.

The pairing state is in ``stn_hdr_pair``, with one ``stn_hdr_pair_stream``
per stream for its answers, owed frame ends, open frames, rows of the newest
pair and silence count. The SAT, NOISE and MOTION tables are instances of
the common table cell ``stn_regs_lut``. SAT and MOTION are built with LIMIT =
1024, which applies the ceiling after the byte lanes are merged.

Frame contexts
--------------

``stn_hdr_regs`` keeps the programmed registers, one snapshot and two frame
contexts, each an ``HDR_CFG_W``-bit vector laid out by the ``HDR_CFG_*``
offsets. Legal pairs take contexts in turn. Both contexts go to every unit
on ``regs_cfg``, and a unit picks one with the context bit that travels with
its data. A context is never rewritten while rows of its pair are in the
block, because it closes only when the output cell has sent the pair's last
beat (``out_frame_done``). A flagged row reported in the cycle of
``out_frame_done`` still counts for the closing pair. Statistics and
FRAME_STATUS bits are kept per context and latched when the context closes.
The latch takes the counts including the statistics beat and row flags of
the ``out_frame_done`` cycle itself, so the last beat's statistics may
arrive with the close.
Errors reach a context through ``ing_*_err_ctx`` or, for PAIR_MISSED and
SILENT, through the pair they belong to.

Unit interfaces
---------------

Every unit has the parameters PIXELS_PER_CLOCK and MAX_WIDTH, which size the
include file, ``clk`` and the synchronized ``rst_n``. A signal is named after
the unit that drives it, with ``hg`` or ``lg`` for the stream (``ing_hg_*``
from the HG ingress, ``ring_lg_*`` for the LG ring). A valid/ready pair moves
a transfer in every cycle in which both are high, and a pulse is high for one
cycle. Pixel p of a beat sits in bits [p·PW +: PW] for a pixel of PW bits.
Window row i of a window sits in bits [i·P·12 +: P·12].

stn_ingress
~~~~~~~~~~~

Two instances, ``u_ingress_hg`` and ``u_ingress_lg``, as in ``stn_top`` with
the two controls above. The context geometry is on ``regs_geometry``, and
``band_ready`` is the stream's ``ring_*_ready``.

================== ===== ======= ====================================================
Signal             Dir   Width   Meaning
================== ===== ======= ====================================================
regs_sof_skip      in    1       with ``regs_sof_ack``: skip the starting frame
regs_frame_end     in    1       pulse, end the open frame or pad a whole frame,
                                 context on ``regs_sof_ctx``
================== ===== ======= ====================================================

stn_hdr_ring
~~~~~~~~~~~~

================== ===== ================= ====================================================
Signal             Dir   Width             Meaning
================== ===== ================= ====================================================
regs_cfg           in    2·HDR_CFG_W       both contexts, geometry read
ing_hg_valid       in    1                 HG beat written
ring_hg_ready      out   1                 low at a row's first beat while no HG row is free
ing_hg_data        in    12P
ing_hg_ctx         in    1                 context of the row
ing_hg_sof         in    1                 first beat of a frame (checked only)
ing_hg_eol         in    1                 last beat of a row
ing_hg_flag        in    1                 with ``ing_hg_eol``: the row is flagged
ing_lg_*           —     —                 the same for LG, with ``ring_lg_ready``
out_credit         in    1                 a beat may be issued this cycle
ring_issue         out   1                 pulse, a beat was read from both rings
ring_valid         out   1                 window beat, HDR_RING_RD_LAT (2) clocks after the
                                           issue
ring_hg_data       out   7·12P             HG window, row i = frame row my(r − 3 + i)
ring_lg_data       out   7·12P             LG window
ring_hg_flags      out   7                 bit i: window row i is flagged in HG
ring_lg_flags      out   7                 the same for LG
ring_ctx           out   1
ring_sof           out   1                 first beat of a frame
ring_sol           out   1                 first beat of a row
ring_eol           out   1                 last beat of a row
ring_eof           out   1                 last beat of a frame
ring_odd           out   1                 the center row r is odd
================== ===== ================= ====================================================

stn_hdr_motion
~~~~~~~~~~~~~~

Takes ``regs_cfg`` and the ``ring_*`` window. The mirrored window, the black
level, the gain product, the clip and the box sums are in
``stn_hdr_motion_box``, and sigma, the ratio and wm in ``stn_hdr_motion``.
The latency from ``ring_valid`` to ``motion_valid`` is 21 clocks except for
the wait for the beat to the right.

================== ===== ================= ====================================================
Signal             Dir   Width             Meaning
================== ===== ================= ====================================================
motion_valid       out   1                 one beat per window beat, never refused
motion_hg          out   12P               raw HG center pixels
motion_lg          out   12P               raw LG center pixels
motion_wm          out   11P               wm per pixel, equal within a quad
motion_ctx         out   1
motion_sof         out   1
motion_eol         out   1
motion_eof         out   1
motion_hg_flag     out   1                 the center row is flagged in HG
motion_lg_flag     out   1                 the center row is flagged in LG
================== ===== ================= ====================================================

stn_hdr_merge
~~~~~~~~~~~~~

Takes ``regs_cfg`` and the ``motion_*`` beats, with one ``stn_hdr_merge_lane``
per pixel. Fixed latency of 9 clocks.

================== ===== ================= ====================================================
Signal             Dir   Width             Meaning
================== ===== ================= ====================================================
merge_valid        out   1                 output beat, written into the output FIFO
merge_data         out   16P               output pixels
merge_ctx          out   1
merge_sof          out   1
merge_eol          out   1
merge_eof          out   1
merge_hg_flag      out   1                 the row is flagged in HG
merge_lg_flag      out   1                 the row is flagged in LG
merge_stat_valid   out   1                 with each output beat
merge_stat_ctx     out   1
merge_stat_low_wm  out   P                 bit p: pixel p has wm < 512
merge_stat_sat     out   P                 bit p: pixel p has ws = 0
================== ===== ================= ====================================================

stn_stream_out
~~~~~~~~~~~~~~

The output cell is built with DATA_W = HDR_OUT_W, DEPTH = HDR_OUT_DEPTH and
FLAGS = 2, and its ports are given in the Stancha-TNR design specification
(section Common cells). Its inputs are the ``merge_*`` beats with
``in_flags`` = {``merge_lg_flag``, ``merge_hg_flag``}, so bit 0 of
``out_row_flags`` marks a row flagged in HG and bit 1 a row flagged in LG.

stn_hdr_regs
~~~~~~~~~~~~

Also takes MAX_HEIGHT, for the geometry check.

================== ===== ================= ====================================================
Signal             Dir   Width             Meaning
================== ===== ================= ====================================================
p*                 —     —                 APB4 slave
regs_cfg           out   2·HDR_CFG_W       both contexts
ing_hg_sof_req     in    1                 HG frame-start handshake, as in ``stn_top``
ing_hg_sof_missing in    1
regs_hg_sof_ack    out   1
regs_hg_sof_drop   out   1
regs_hg_sof_skip   out   1
regs_hg_sof_ctx    out   1                 also the context of ``regs_hg_frame_end``
regs_hg_frame_end  out   1
ing_hg_err         in    4                 pulses, bit order of the stream's ERR_STATUS byte
ing_hg_err_ctx     in    1
ing_hg_cfg_err     in    1                 a dropped frame was taken, CONFIG_ERR or RATIO_ERR
ing_hg_in_frame    in    1                 for STATUS
ing_hg_valid       in    1                 with ``ring_hg_ready``, ``ing_hg_ctx``,
                                           ``ing_hg_eol`` and ``ing_hg_eof``: rows written,
                                           open frames and silence
ring_hg_ready      in    1
ing_hg_ctx         in    1
ing_hg_eol         in    1
ing_hg_eof         in    1
\*_lg_*            —     —                 the same for LG (``ing_lg_*``, ``regs_lg_*``,
                                           ``ring_lg_ready``)
merge_stat_*       in    —                 pixel statistics
out_frame_done     in    1                 closes the context ``out_done_ctx``
out_done_ctx       in    1
out_row_flags      in    2
out_flag_ctx       in    1
irq_frame_done     out   1
irq_error          out   1
================== ===== ================= ====================================================
