HDR merge block interface
=========================

``stn_hdr_top`` merges two RAW12 Bayer captures of the same scene into one
linear RAW16 stream at four pixels per clock. The high-gain capture (HG) is
used where it is below its clip knee, the low-gain capture (LG), scaled by the
gain ratio R, takes over towards the knee, and where the two disagree by more
than their noise the weight moves to LG, so a moving object is never drawn
from two captures. The block is usable alone. This note gives everything that
can be seen at the ports and registers. The arithmetic that fixes every output
value is in the HDR merge design specification, section Arithmetic.

Parameters
----------

=================== ======= ============ =============================================
Parameter           Default Tested       Meaning
=================== ======= ============ =============================================
PIXELS_PER_CLOCK    4       2, 4         pixels per stream beat (P)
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
s_hg_axis_tvalid   in    1            HG input
s_hg_axis_tready   out   1
s_hg_axis_tdata    in    12P          pixel i of the beat in bits [12i+11:12i], i = 0 leftmost
s_hg_axis_tuser    in    1            start of frame, on the first beat of a frame
s_hg_axis_tlast    in    1            last beat of a row
s_lg_axis_tvalid   in    1            LG input, same format as HG
s_lg_axis_tready   out   1
s_lg_axis_tdata    in    12P
s_lg_axis_tuser    in    1
s_lg_axis_tlast    in    1
m_axis_tvalid      out   1            merged output, same framing as the inputs
m_axis_tready      in    1
m_axis_tdata       out   16P          pixel i in bits [16i+15:16i], linear, HG scale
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
``clk`` pin, which is ideal before clock tree synthesis. After clock tree
synthesis the layout is timed with the propagated clock, so the registers
behind the ports see the edge later by the insertion delay of the clock tree.
Compared with timing against ``clk``, every input path therefore gains that
delay and every output path loses it. Neighbouring registers clocked in
balance with this block's registers, rather than with its ``clk`` pin, leave
every input path that much less time than the layout was timed with. In the
sign-off layout (``make pnr-hdr``) the clock reaches the register clock pins
271 to 334 ps after ``clk`` at the WC corner and 159 to 210 ps after it at
the BC corner.

Reset
-----

``rst_n`` clears every control flop at once and is released through a
two-stage synchronizer, so the block leaves reset two rising edges after
``rst_n`` rises. While the block is in reset both ``s_*_axis_tready``,
``pready``, ``m_axis_tvalid`` and both interrupts are low, so no port accepts
a transfer. ``m_axis_tuser`` and ``m_axis_tlast`` are low whenever
``m_axis_tvalid`` is low.

There is one reset domain, and the stream sink must be reset with the block.
A stream source that is not reset and is in mid-frame is handled as a missing
start of frame. An APB master that is not reset with the block must keep
``psel`` low until the block has left reset, two rising edges after ``rst_n``
rises. Read data is registered in the setup phase, so an access whose setup
phase falls in reset completes in the first cycle after it with ``pready``
high and ``prdata`` zero.

In the first cycle after reset ends ``pready`` is high, and each
``s_*_axis_tready`` is high until the stream's input buffer (16 beats) fills
while its first frame start waits for its pair (see Pairing). Every register
returns to its reset value, no pair is open and every row buffer is empty.

Pixel streams
-------------

Both inputs carry frames of the programmed geometry: H rows of W pixels, W a
multiple of 4 and H even, with 16 ≤ W ≤ MAX_WIDTH and 8 ≤ H ≤ MAX_HEIGHT. A
row is W/P beats, the first beat of a frame carries ``tuser`` and the last
beat of each row carries ``tlast``. Blanking between beats, rows and frames is
free on each input. The two inputs need not be aligned. One frame of each
stream forms a pair (see Pairing), and every pair gives exactly one output
frame of W x H pixels in raster order, with ``m_axis_tuser`` on its first
beat and ``m_axis_tlast`` on the last beat of each row. Output pixels are
unsigned 16-bit values in HG digital numbers.

Each stream writes its own row buffer and sees ``tready`` low only when that
buffer is full. A stream may run up to two rows ahead of the other before its
buffer is full. A longer lead holds the leading stream until the other one
catches up, and nothing is lost.

The first beat of output row r is sent only after the last beat of input row
min(r + 3, H − 1) of the pair has been accepted on both inputs. In unstalled
flow (no blanking inside the rows concerned, downstream always ready) the
first beat of output row r is accepted exactly 3·W/P + 38 + q clocks after the
last beat of input row r of the later stream, that is 4·W/P + 37 + q clocks
after its first beat, at P = 4 and at P = 2. q is the time the stream's beats
stay queued behind a frame start. A start beat waits in the input buffer for
its pairing answer, 2 clocks when its stream joins a pair and 4 when it opens
one with a context free, and on a stream without gaps the beats behind it keep
that wait. A source that leaves at least q idle clocks after the start beat
has q = 0. The later stream is the one with the later sum. A pair's last rows
need no further input, so back-to-back pairs with no blanking keep full rate
when H ≥ 8 and W/P ≥ 21. Smaller legal frames are processed correctly at a
lower rate. ``m_axis_tready`` may be low at any time, and the inputs are then
held once the row buffers are full.

Registers
---------

All registers are 32 bits. Unmapped addresses read as zero and answer with
``pslverr``. Writes honour ``pstrb``, and writes to read-only registers are
ignored without an error. Bits outside a register's fields read as zero.
``pready`` is high in every access outside reset, so an access takes two
cycles.

Registers marked S are shadowed. They are copied into a snapshot when a pair
opens (see Pairing), and a write during a frame takes effect at the next pair.
PAIR_WINDOW is not shadowed and applies from the cycle after the write.

=========== ====================== ==== ============ ==============================================
Offset      Register               S    Reset        Fields
=========== ====================== ==== ============ ==============================================
0x000       ID                          0x534E4801   read-only
0x004       CTRL                   S    0            [1:0] MODE: 0 merge, 1 HG only, 2 LG only,
                                                     3 merge; [2] MOTION_EN
0x008       GEOMETRY               S    0            [13:0] WIDTH, [28:16] HEIGHT
0x00C       BLACK_HG               S    0            [11:0] black level of HG, DN
0x010       BLACK_LG               S    0            [11:0] black level of LG, DN
0x014       RATIO                  S    0x00010000   [20:0] R, unsigned with 16 fraction bits
0x018       CLIP                   S    0x00000F80   [11:0] proxy clip level, HG DN
0x01C       PAIR_WINDOW                 0x00001000   [19:0] clocks
0x030       IRQ_STATUS                  0            [0] FRAME_DONE, [1] ERROR, write one to clear
0x034       IRQ_ENABLE                  0            [0] FRAME_DONE, [1] ERROR
0x038       ERR_STATUS                  0            sticky error bits, write one to clear
0x03C       STATUS                      0            [1:0] open pairs, [2] HG ingress inside a
                                                     frame, [3] LG ingress inside a frame, [4] a
                                                     pair waits for its partner
0x040       FRAME_COUNT                 0            pairs completed since reset
0x044       FRAME_STATUS                0            errors of the last completed pair
0x048       STAT_LOW_WM                 0            pixels of the last completed pair with
                                                     wm below one half
0x04C       STAT_SAT                    0            pixels of the last completed pair with
                                                     wsat = 0
0x050       STAT_FLAGGED                0            [12:0] flagged HG rows, [28:16] flagged LG
                                                     rows of the last completed pair
0x100+4k    SAT[k], k < 16         S    0            [10:0] wsat at HG raw level 256k, 1024 is one
0x180+4k    NOISE[k], k < 17       S    0            [11:0] sigma of SH − SL at knot k, unsigned
                                                     11.1 DN
0x200+4k    MOTION[k], k < 16      S    0            [10:0] wm at q = k/4, 1024 is one
=========== ====================== ==== ============ ==============================================

R is legal from 1.0 to 16.0 (0x00010000 to 0x00100000). A SAT or MOTION field
written above 1024 is stored as 1024, after the byte lanes of the write are
merged, and reads back as 1024. The tables are interpolated linearly. SAT and
MOTION have an implied knot 16 of zero, so wsat falls to zero at HG level 4096
and wm is zero from q = 4 (four sigma). The noise knots are spaced 9362.3 apart
in SL, which is a mean pixel level of about 260k DN at knot k (design
specification, section Motion weight). With the reset values the block merges
with motion weighting off, R = 1 and a saturation weight of zero, so the
output is LG − BLACK_LG until the tables are written.

ERR_STATUS and FRAME_STATUS have one byte per stream, HG in bits [7:0] and LG
in bits [15:8], with the same bit order in each byte:

=== ============== ============================================= ==================================
Bit Name           ERR_STATUS (sticky, any pair)                 FRAME_STATUS (last completed pair)
=== ============== ============================================= ==================================
0   SHORT_LINE     a row ended early                             same, in this pair's frame
1   LONG_LINE      a row ran past W pixels                       same
2   MISSING_SOF    a frame began without ``tuser``               same
3   EARLY_SOF      ``tuser`` arrived before the frame ended      same
4   PAIR_MISSED    the stream was absent from a pair, or a late  the stream was absent from the pair
                   frame of it was discarded
5   SILENT         the stream stopped in mid-frame and its       same
                   frame was ended
6   CONFIG_ERR     a frame of the stream was dropped with its    never set
                   pair for illegal geometry
7   RATIO_ERR      a frame of the stream was dropped with its    never set
                   pair for an illegal R
=== ============== ============================================= ==================================

Every event that sets an ERR_STATUS bit also sets IRQ_STATUS.ERROR. When a
pair's last output beat is accepted downstream, its context closes.
FRAME_STATUS and the three statistics are latched, FRAME_COUNT is incremented,
STATUS stops counting the pair and IRQ_STATUS.FRAME_DONE is set.
These registers and ``irq_frame_done`` hold their new values from the cycle
after the last beat's acceptance.
``irq_frame_done`` is IRQ_STATUS[0] AND IRQ_ENABLE[0], and ``irq_error`` is
IRQ_STATUS[1] AND IRQ_ENABLE[1].

Pairing
-------

Each stream's ingress raises a frame-start request for the first beat of a
frame: a ``tuser`` beat, or a beat without ``tuser`` that follows a completed
frame (a missing start of frame). The request is raised in the clock after the
beat is accepted when the beats ahead of it in the stream's 16-beat input
buffer all belong to the open frame, and otherwise when the beat reaches the
head of that buffer. A ``tuser`` beat accepted into an empty input buffer
raises it in the next clock, and a missing start of frame one clock later.
A start beat waits at the head of its buffer, and beats behind it fill the
buffer, until its request is answered.

Requests are answered by these rules, in this order:

#. Join. A pair waits for its partner from the cycle after its opening
   request, and the partner's request joins it if it is high in any cycle up
   to and including the cycle in which the pair's window count n reaches
   PAIR_WINDOW. The count n is 0 in the cycle of the opening grant and rises
   by one per clock. A request that was already high
   at the opening grant is granted with it, and a later one in the cycle after
   it is raised. The joining stream takes the pair's context without a new
   snapshot.
#. Late partner. A request of the stream that was absent from the newest
   pair (dropped pairs do not count), raised while the other stream has
   written fewer than H/2 rows of that pair, belongs to that pair. Its frame is discarded from the start beat up to the
   next ``tuser`` with ``tready`` high, and PAIR_MISSED is set for the stream.
#. Open. Any other request opens a new pair. The shadowed registers are copied
   into the snapshot at the end of the request's first cycle. A snapshot with
   illegal geometry or an illegal R drops the pair (see Errors). A legal pair
   waits, with its start beat held at the head of its buffer, until one of the
   two frame contexts is free. It is granted three clocks after the request
   when a context is free then, and otherwise in the cycle after a context
   closes. That grant is n = 0 of the pair's window. When both streams'
   requests rise in the same cycle, both open the pair together.

A stream whose partner does not join by the end of the cycle with
n = PAIR_WINDOW is absent from the pair. PAIR_MISSED is set for the absent
stream, and its ingress produces the pair's H rows as zero rows, all flagged,
as fast as its row buffer takes them. The padding starts in the cycle after
that, or when the absent stream's previous frame has ended if it still has one
open. While it pads, the absent stream's beats are discarded up to the next
``tuser``, so its ``tready`` stays high. A flagged row is never used as
data: the output takes the other stream alone there (design specification,
section Flagged rows).

A stream's next request waits while the pair it opened still waits for its
partner, and a request is not granted while the stream still has to pad an
earlier pair. At most two pairs hold contexts, and a pair holds its context
from its grant until its last output beat has been accepted. So a frame lost
in one stream costs one flagged output frame, the streams pair again at the
next frame, and a skew beyond PAIR_WINDOW shows as one flagged frame per pair,
never as a hang or a drift. When neither stream sends anything, no pair opens
and nothing is reported.

A stream that stops in mid-frame is ended. When stream X has nothing left to write into its row buffer while the other
stream is held by its full row buffer, for PAIR_WINDOW consecutive clocks
(design specification, section Pairing), X's frame ends as on an early start
of frame. The rest of its open row and its remaining rows are zero and
flagged, produced at full rate, SILENT is set for X, and X's beats are
discarded up to its next ``tuser``. Both streams idle is not an error.
PAIR_WINDOW must therefore exceed the longest pause inside a row or between
rows that a source makes while the other stream runs.

For two ``tuser`` beats accepted into empty input buffers with a context
free, the later beat joins the pair when it is accepted at most
PAIR_WINDOW + 3 clocks after the earlier one, and its stream is absent from
the pair when it is accepted PAIR_WINDOW + 4 clocks or more after it.

Errors
------

No error stops the block. The output always has the programmed geometry, the
pair is flagged in FRAME_STATUS and ERR_STATUS, and the next pair starts
clean. Each stream is checked on its own, and its errors set bits in its own
byte. The beats that are discarded up to the next ``tuser``, of a late
partner's frame or after SILENT, are not checked, so they report no errors
of their own.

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
illegal geometry or R             the pair is dropped: the frame of each stream in it (the opening stream and
                                  a partner that joins within PAIR_WINDOW) is accepted and discarded up to
                                  its next ``tuser``, CONFIG_ERR or RATIO_ERR (both if both are illegal) is
                                  set for each such stream, and the pair takes no context and makes no
                                  output; a stream that does not join is not padded but gets
                                  PAIR_MISSED
absent stream                     see Pairing, PAIR_MISSED
late partner                      see Pairing, PAIR_MISSED
stream stops in mid-frame         see Pairing, SILENT
================================= ==========================================================================

Ordering
--------

- Register writes during a frame change only the next pair's snapshot.
  Status and interrupt registers change at once.
- The snapshot is taken at the end of the opening request's first cycle. With
  an empty input buffer a write that completes before the opening start beat
  is presented is in the snapshot, a write that completes two or more cycles
  after it is not, and a write that completes in the cycle the beat is
  presented, or the cycle after, may or may not be.
- A start of frame that would open a pair while two pairs are open waits
  until the older one completes.
- A register read whose setup phase falls in the cycle of the last beat's
  acceptance returns the values from before the close. A read set up in the
  next cycle returns the new ones.
- When an event sets a status bit in the same cycle as a write clears it, the
  bit ends set. A write of one to a bit that no event sets in that cycle
  clears it. A bit set in cycle c reads as set from cycle c + 1.
- A write of PAIR_WINDOW applies to the window and silence counts from the
  next cycle, including those already running.

Statistics
----------

Latched when a pair completes, for that pair, in every mode:

- STAT_LOW_WM counts the output pixels whose motion weight wm, after the
  motion enable and the flagged-row rule, is below 512 (one half).
- STAT_SAT counts the output pixels whose saturation weight wsat is zero.
- STAT_FLAGGED counts, per stream, the output rows whose center row was
  flagged in that stream. An absent stream counts H rows.
