Demosaic block interface
========================

``stn_dm_top`` turns a RAW12 Bayer stream into RGB at four pixels per clock.
Green is interpolated along the edge with the lower gradient, red and blue are
rebuilt from color differences, and the two color differences are smoothed by
an edge-preserving chroma filter. The block takes the output of ``stn_top``
directly but does not need it. This note gives everything that can be seen at
the ports and registers. The arithmetic that fixes every output value is in
the demosaic design specification, section Arithmetic.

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
s_axis_tvalid      in    1            Bayer input
s_axis_tready      out   1
s_axis_tdata       in    12P          pixel i of the beat in bits [12i+11:12i], i = 0 leftmost
s_axis_tuser       in    1            start of frame, on the first beat of a frame
s_axis_tlast       in    1            last beat of a row
m_axis_tvalid      out   1            RGB output, same framing as the input
m_axis_tready      in    1
m_axis_tdata       out   36P          pixel i in bits [36i+35:36i]: R in [11:0], G in [23:12], B in [35:24]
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
sign-off layout (``make pnr-dm``) the clock reaches the register clock pins
520 to 609 ps after ``clk`` at the WC corner and 311 to 382 ps after it at
the BC corner.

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
register returns to its reset value and every row buffer is empty.

Pixel streams
-------------

A frame is H rows of W pixels, W a multiple of 4 and H even, with
16 ≤ W ≤ MAX_WIDTH and 8 ≤ H ≤ MAX_HEIGHT. A row is W/P beats, the first
beat of a frame carries ``tuser`` and the last beat of each row carries
``tlast``. Blanking between beats, rows and frames is free. Every input pixel
gives exactly one output pixel in raster order, with ``m_axis_tuser`` on the
first beat of each frame and ``m_axis_tlast`` on the last beat of each row.

The first beat of output row r is sent only after the last beat of input row
min(r + 7, H − 1) of the same frame has been accepted. In unstalled flow output
row r leaves while input row r + 10 arrives, so the line delay is 10 rows plus
the pipeline latency given in the design specification. A frame's last rows
need no further input, so back-to-back frames with no blanking keep full rate
when H ≥ 12 and W/P is at least the longest stage latency (design
specification, Rates). Smaller legal frames are processed correctly at a lower
rate. ``m_axis_tready`` may be low at any time, and ``s_axis_tready`` then
falls once the row buffers and the input buffer are full. No pixel is lost or
repeated.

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
0x000       ID                          0x534E4401   read-only
0x004       CTRL                   S    0            [0] CHROMA_EN
0x008       GEOMETRY               S    0            [13:0] WIDTH, [28:16] HEIGHT
0x00C       BAYER                  S    0            [1:0] PHASE: 0 RGGB, 1 GRBG, 2 GBRG, 3 BGGR
0x010       THRESHOLD              S    0            [13:0] T, in the units of the gradients
0x014       CHROMA_SW0             S    0            [7:0] class 0, [15:8] class 1, [23:16] class 2, [31:24] class 3
0x018       CHROMA_SW1             S    0            [7:0] class 4, [15:8] class 5
0x030       IRQ_STATUS                  0            [0] FRAME_DONE, [1] ERROR, write one to clear
0x034       IRQ_ENABLE                  0            [0] FRAME_DONE, [1] ERROR
0x038       ERR_STATUS                  0            sticky error bits, write one to clear
0x03C       STATUS                      0            [1:0] open frames, [2] ingress inside a frame
0x040       FRAME_COUNT                 0            frames completed since reset
0x044       FRAME_STATUS                0            input errors of the last completed frame, bits [3:0]
0x048       STAT_GREEN_H                0            R and B sites of the last completed frame that took the horizontal estimate
0x04C       STAT_GREEN_V                0            the same for the vertical estimate
0x050       STAT_FLAGGED                0            flagged rows of the last completed frame
0x100+4k    CNOISE[k], k < 17      S    0            [11:0] chroma sigma at G level 256k, unsigned 8.4
0x180+4k    CRANGE[k], k < 16      S    0            [7:0] range weight at a chroma distance of k/4 sigma
=========== ====================== ==== ============ ==============================================

The phase names the colors of the top-left 2x2 quad of the frame, row by row.
A chroma spatial weight class is the tap's distance from the center in steps
of two pixels, (a, b) = (\|dy\|/2, \|dx\|/2) sorted so that a ≤ b: (0,0) is class
0, (0,1) class 1, (1,1) class 2, (0,2) class 3, (1,2) class 4 and (2,2) class
5. With the reset values the chroma filter is off and T is zero.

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
FRAME_STATUS and the three statistics are latched, FRAME_COUNT is incremented,
STATUS stops counting the frame and IRQ_STATUS.FRAME_DONE is set.
These registers and ``irq_frame_done`` hold their new values from the cycle
after the last beat's acceptance.
``irq_frame_done`` is IRQ_STATUS[0] AND IRQ_ENABLE[0], and ``irq_error`` is
IRQ_STATUS[1] AND IRQ_ENABLE[1]. When an event sets a status bit in the same
cycle as a write clears it, the bit ends set. A write of one to a bit that no
event sets in that cycle clears it.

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
   next ``tuser``, CONFIG_ERR is raised, and the frame takes no context and
   makes no output.
#. The start beat of a legal frame waits at the head of the input buffer until
   one of the two frame contexts is free. Then the frame starts with that
   beat. The beats behind a waiting start beat fill the input buffer, and
   ``s_axis_tready`` falls only when it is full. No beat is lost.

A frame holds its context from its start until its last output beat has been
accepted, so at most two frames are open at once. A change of geometry or
phase between frames needs no draining, because every row carries the context
of its frame through the block.

Malformed input
---------------

No error stops the block. The output always has the programmed geometry, the
frame is flagged in FRAME_STATUS and ERR_STATUS, and the next frame starts
clean. Flagged rows are demosaiced as data.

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

Output row r of a frame is counted in STAT_FLAGGED when input row r was
flagged.

Ordering
--------

- Register writes during a frame change only the next frame's snapshot.
  Status and interrupt registers change at once.
- A start of frame that arrives while two frames are open waits at the head
  of the input buffer until the older one completes.
- A register read whose setup phase falls in the cycle of the last beat's
  acceptance returns the values from before the close. A read set up in the
  next cycle returns the new ones.

Statistics
----------

Latched when a frame completes, for that frame:

- STAT_GREEN_H counts the R and B sites where green took the horizontal
  estimate, and STAT_GREEN_V those where it took the vertical one. Sites that
  took the mean count in neither.
- STAT_FLAGGED counts the output rows whose input row was flagged.
