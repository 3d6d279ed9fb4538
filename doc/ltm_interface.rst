Local tone mapper interface
===========================

``stn_ltm_top`` turns the linear RAW16 Bayer stream of the HDR merge into
RAW12 Bayer at four pixels per clock. It builds a Laplacian pyramid of log
luma at quad resolution as the rows arrive, compresses the pyramid's base
with a programmable tone curve, remaps each detail level, collapses the
pyramid and applies the resulting gain, the same for the four pixels of each
2x2 quad, to the delayed raw pixels. The output keeps the framing of the
input, so the block can feed ``stn_top`` and is usable alone. This note gives
everything that can be seen at the ports and registers. The arithmetic that
fixes every output value is in the local tone mapper design specification,
section Arithmetic.

Parameters
----------

=================== ======= ============ =============================================
Parameter           Default Tested       Meaning
=================== ======= ============ =============================================
PIXELS_PER_CLOCK    4       2, 4         pixels per beat (P)
MAX_WIDTH           4096    256 to 8192  widest frame, a multiple of 64
MAX_HEIGHT          4096    4096         tallest frame
=================== ======= ============ =============================================

Ports
-----

One clock and one reset domain.

================== ===== ============ ===============================================
Port               Dir   Width        Notes
================== ===== ============ ===============================================
clk                in    1            333 MHz
rst_n              in    1            active low, asynchronous assert
s_axis_tvalid      in    1            linear RAW16 input
s_axis_tready      out   1
s_axis_tdata       in    16P          pixel i of the beat in bits [16i+15:16i], i = 0 leftmost
s_axis_tuser       in    1            start of frame, on the first beat of a frame
s_axis_tlast       in    1            last beat of a row
m_axis_tvalid      out   1            RAW12 output, same framing as the input
m_axis_tready      in    1
m_axis_tdata       out   12P          pixel i in bits [12i+11:12i]
m_axis_tuser       out   1
m_axis_tlast       out   1
psel               in    1            APB4 slave
penable            in    1
pwrite             in    1
paddr              in    12           byte address, bits [1:0] ignored
pwdata             in    32
pstrb              in    4            byte lanes of a write
pprot              in    3            ignored
prdata             out   32
pready             out   1
pslverr            out   1
irq_frame_done     out   1            level, high
irq_error          out   1            level, high
================== ===== ============ ===============================================

The port delays of the timing constraints, at most 600 ps and at least 50 ps
on every data input and output, are measured from the clock edge at the
``clk`` pin, which is ideal before clock tree synthesis. The tone mapper has
no layout yet. A layout is timed after clock tree synthesis with the
propagated clock, so the registers behind the ports see the edge later by the
insertion delay of the clock tree. Compared with timing against ``clk``,
every input path therefore gains that delay and every output path loses it.
Neighbouring registers clocked in balance with this block's registers, rather
than with its ``clk`` pin, leave every input path that much less time than
a layout is timed with.

Reset
-----

``rst_n`` clears every control flop at once and is released through a
two-stage synchronizer, so the block leaves reset two rising edges after
``rst_n`` rises. While the block is in reset ``s_axis_tready``, ``pready``,
``m_axis_tvalid`` and both interrupts are low, so no port accepts a transfer.
``m_axis_tuser`` and ``m_axis_tlast`` are low whenever ``m_axis_tvalid`` is
low.

There is one reset domain, and the stream sink must be reset with the block.
A stream source that is not reset and is in mid-frame is handled as a missing
start of frame. An APB master that is not reset with the block must keep
``psel`` low until the block has left reset, two rising edges after ``rst_n``
rises. Read data is registered in the setup phase, so an access whose setup
phase falls in reset completes in the first cycle after it with ``pready``
high and ``prdata`` zero.

In the first cycle after reset ends ``pready`` and ``s_axis_tready`` are high
(``s_axis_tready`` because the input buffer is empty, see Frames). Every
register returns to its reset value, both frame contexts are free, both
statistics sets are zero and every row buffer and level store is empty.

Pixel streams
-------------

A frame is H rows of W pixels, W a multiple of 4 and H even, with
64 ≤ W ≤ MAX_WIDTH and 64 ≤ H ≤ MAX_HEIGHT. A row is W/P beats, the first
beat of a frame carries ``tuser`` and the last beat of each row carries
``tlast``. Blanking between beats, rows and frames is free. Every input pixel
gives exactly one output pixel in raster order, with ``m_axis_tuser`` on the
first beat of each frame and ``m_axis_tlast`` on the last beat of each row.
Input pixels are unsigned 16-bit linear values and output pixels unsigned
12-bit values.

The first beat of output row r is sent only after the last beat of input row
min(r + 61, H − 1) of the same frame has been accepted, and only when the
pyramid rows that the output row needs are complete. The lead D = 61 rows is
the worst case of the pyramid chain (design specification, Line delay). In
unstalled flow (no blanking, downstream always ready) at widths that keep
full rate, the first beat of output row r ≤ H − 62 is presented exactly
32 + q clocks after the last beat of input row r + 61 was accepted, and the
rows after H − 62 follow with no gap, because a frame's last rows need no
further input. The frame start wait q is 4 clocks less the idle clocks the
source leaves after the frame's start beat, and never below 0 (design
specification, Line delay).

Back-to-back frames with no blanking keep full rate, with ``s_axis_tready``
high and P pixels per clock out, for every legal H and for W/P ≥ 98 at P = 4
(W ≥ 392). At P = 2 every legal width keeps full rate. Narrower frames are
processed bit-exact at a lower rate: output rows then also wait for the
pyramid, and the input is held when the row buffer is full.
``m_axis_tready`` may be low at any time, and ``s_axis_tready`` then falls
once the 65-row raw row buffer and the 16-beat input buffer are full. No
pixel is lost or repeated.

Registers
---------

All registers are 32 bits. Unmapped addresses read as zero and answer with
``pslverr``. Writes honour ``pstrb``, and writes to read-only registers are
ignored without an error. Bits outside a register's fields read as zero.
``pready`` is high in every access outside reset, so an access takes two
cycles.

Registers marked S are shadowed. They are copied into a snapshot when the
ingress requests a frame start (see Frames), and a write during a frame takes
effect at the next frame.

=========== ====================== ==== ============ ==============================================
Offset      Register               S    Reset        Fields
=========== ====================== ==== ============ ==============================================
0x000       ID                          0x534E4C01   read-only
0x008       GEOMETRY               S    0            [13:0] WIDTH, [28:16] HEIGHT
0x00C       LUMA_TOP               S    0x00400040   [8:0] W00, [24:16] W01, units of 1/256
0x010       LUMA_BOTTOM            S    0x00400040   [8:0] W10, [24:16] W11, units of 1/256
0x014       GAIN_LIMIT             S    0x7FFF8000   [15:0] GAIN_MIN, [31:16] GAIN_MAX, signed
                                                     with 12 fraction bits (stops)
0x030       IRQ_STATUS                  0            [0] FRAME_DONE, [1] ERROR, write one to clear
0x034       IRQ_ENABLE                  0            [0] FRAME_DONE, [1] ERROR
0x038       ERR_STATUS                  0            sticky error bits, write one to clear
0x03C       STATUS                      0            [1:0] open frames, [2] ingress inside a frame
0x040       FRAME_COUNT                 0            frames completed since reset
0x044       FRAME_STATUS                0            input errors of the last completed frame, bits
                                                     [3:0]
0x048       STAT_LIMITED                0            gain-limited quads of the last completed frame
0x04C       STAT_CLAMPED                0            clamped output pixels of the last completed
                                                     frame
0x050       STAT_FLAGGED                0            flagged rows of the last completed frame
0x080+4k    HIST[k], k < 32             0            G3 samples of the last completed frame in bin
                                                     k, read-only
0x100+4k    TONE[k], k < 33        S    0            [17:0] T at G3 = k/2 stops, signed with 12
                                                     fraction bits
0x200+4k    DETAIL0[k], k < 17     S    0            [15:0] F0 at \|L\| = k/4 stops, unsigned with 12
                                                     fraction bits
0x280+4k    DETAIL1[k], k < 17     S    0            [15:0] F1, as DETAIL0
0x300+4k    DETAIL2[k], k < 17     S    0            [15:0] F2, as DETAIL0
=========== ====================== ==== ============ ==============================================

The luma weights give the quad luma Y = W00·p00 + W01·p01 + W10·p10 +
W11·p11 in units of 1/256 DN, p00 being the quad's top-left pixel. Software
maps the weights to colors for the Bayer phase and white balance. A sum of
weights up to 256 keeps Y below 2^24, and above that Y saturates at
2^24 − 1. The reset weights (64 each) give the mean of the quad.

GAIN_MIN and GAIN_MAX bound the log gain g in stops. The reset values, −8 and
8 − 1/4096 stops, leave it open. GAIN_MIN above GAIN_MAX is legal and gives
every quad the gain GAIN_MAX, because the upper limit is applied last.

TONE, DETAIL0, DETAIL1 and DETAIL2 are interpolated linearly. A TONE field
holds an 18-bit two's complement value. DETAILk applies to Laplacian level
k, and its last segment continues beyond 4 stops. TONE[k] = 2048k + c with
every DETAILk[j] = 1024j gives G'0 = G0 + c exactly, so with c = −16384
(TONE[k] = 2048k − 16384) every output pixel is min(floor(p/16 + 1/2), 4095)
for input p. With every table at its reset value of zero the output is
defined but not useful, and software programs the tables before the first
frame.

ERR_STATUS and FRAME_STATUS share the bit layout of ``stn_top``:

=== ============== ============================================= ================================
Bit Name           ERR_STATUS (sticky, any frame)                FRAME_STATUS (last completed frame)
=== ============== ============================================= ================================
0   SHORT_LINE     a row ended early                             same, in this frame's input
1   LONG_LINE      a row ran past W pixels                       same
2   MISSING_SOF    a frame began without ``tuser``               same
3   EARLY_SOF      ``tuser`` arrived before the frame ended      same
6   CONFIG_ERR     a frame with illegal geometry was dropped     never set
=== ============== ============================================= ================================

Every event that sets an ERR_STATUS bit also sets IRQ_STATUS.ERROR. When a
frame's last output beat is accepted downstream, its context closes.
FRAME_STATUS, STAT_LIMITED, STAT_CLAMPED, STAT_FLAGGED and the 32 HIST
registers are latched from that context's counting set, the set is cleared,
FRAME_COUNT is incremented, STATUS stops counting the frame and
IRQ_STATUS.FRAME_DONE is set. These registers and ``irq_frame_done`` hold
their new values from the cycle after the last beat's acceptance.
``irq_frame_done`` is IRQ_STATUS[0] AND IRQ_ENABLE[0], and ``irq_error`` is
IRQ_STATUS[1] AND IRQ_ENABLE[1].

Frames
------

The ingress receives the input stream into a 16-beat input buffer, and
``s_axis_tready`` is high while that buffer has room. A frame start is handled
in three steps.

#. The ingress requests a frame start for the first beat of a frame. The
   request is raised in the cycle after the beat is accepted when every beat
   ahead of it in the input buffer belongs to the open frame, and otherwise in
   the cycle after the beat reaches the head of the buffer. A missing start of
   frame is always requested at the head. The shadowed registers are copied
   into a snapshot at the end of the request's first cycle. A write that
   completes before that cycle is in the snapshot, and a write that completes
   in the cycle of the copy, or later, is not. For a ``tuser`` beat accepted
   into an empty input buffer in cycle c, the copy is made in cycle c + 1.
#. A snapshot with illegal geometry (W or H out of range, W not a multiple of
   4, H odd) drops the frame: its beats are accepted and discarded up to the
   next ``tuser``, CONFIG_ERR is raised, and the frame takes no context, no
   frame number and no statistics set, and makes no output.
#. The start beat of a legal frame waits at the head of the input buffer until
   one of the two frame contexts is free. Then the snapshot becomes that
   context and the frame starts with that beat. The beats behind a waiting
   start beat fill the input buffer, and ``s_axis_tready`` falls only when it
   is full. No beat is lost.

A frame holds its context from its start until its last output beat has been
accepted, so at most two frames are open at once. Every row carries its
frame's context bit through the row buffer, the level stores and the
pipeline, so a change of geometry, weights or tables between frames needs no
draining. The pyramid of a frame never uses rows of another frame.

Malformed input
---------------

No error stops the block. The output always has the programmed geometry, the
frame is flagged in FRAME_STATUS and ERR_STATUS, and the next frame starts
clean.

================================= ==========================================================================
Event                             Outcome
================================= ==========================================================================
short line (``tlast`` before W)   the row is padded with zero pixels to W and flagged, SHORT_LINE
long line (no ``tlast`` at W)     the row ends at W and is flagged, LONG_LINE; later beats are discarded up
                                  to and including the next ``tlast``, or up to the next ``tuser``, which
                                  ends the discard and starts a frame
missing start of frame            a beat without ``tuser`` that follows a completed frame (or reset) starts a
                                  frame, MISSING_SOF, and every row of that frame is flagged
early start of frame              ``tuser`` inside a frame: the open row is padded with zeros, the remaining
                                  rows are zero, all of these rows are flagged, EARLY_SOF, then the ``tuser``
                                  beat starts the next frame
illegal geometry                  see Frames, CONFIG_ERR
================================= ==========================================================================

Padding is treated apart from the row flag. A padded pixel is one that the
ingress made up (the tail of a short row, and every pixel of a zero row
after an early start of frame). A quad that holds a padded pixel takes the
log luma G0 of the quad above it in the same frame instead of its own, and the
first quad row of a frame keeps its own G0, computed from the zero pixels.
This keeps zero padding from darkening the gain of the good rows around it.
The padded pixels themselves are output through the gain like any other
pixel. Rows of a long line and of a frame without ``tuser`` hold real pixels
and are processed as data.

Ordering
--------

- Register writes during a frame change only the next frame's snapshot.
  Status and interrupt registers change at once.
- A start of frame that arrives while two frames are open waits at the head
  of the input buffer until the older one completes.
- A register read whose setup phase falls in the cycle of the last beat's
  acceptance returns the values from before the close. A read set up in the
  next cycle returns the new ones.
- When an event sets a status bit in the same cycle as a write clears it, the
  bit ends set. A write of one to a bit that no event sets in that cycle
  clears it. A bit set in cycle c reads as set from cycle c + 1.
- The latched statistics registers are read-only and change only when a
  context closes. The counting sets cannot be read.

Statistics
----------

Two counting sets are kept, one per frame context. Each event is counted in
the set of the context of the row it belongs to, so rows of the next frame
that form before the current frame completes count for the next frame. A set
is latched into the statistics registers and cleared when its own context
closes.

- HIST[k] counts the samples of the base level G3 with G3 >> 11 = k, the
  half-stop bin of k/2 to (k + 1)/2 stops. The bins add up to
  ceil(W/16)·ceil(H/16) for the frame.
- STAT_LIMITED counts the quads (2x2 pixels) whose log gain d was changed by
  GAIN_MIN or GAIN_MAX. With GAIN_MIN above GAIN_MAX a quad counts when d
  differs from GAIN_MAX.
- STAT_CLAMPED counts the output pixels whose gained value exceeded 4095 and
  was output as 4095.
- STAT_FLAGGED counts the output rows whose input row was flagged.

Counters saturate at 2^32 − 1, which no legal frame reaches.
