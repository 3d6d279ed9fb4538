Stancha-TNR interface
=====================

Stancha-TNR takes a RAW12 Bayer stream, filters every pixel with a same-color
bilateral filter, blends it with a motion-compensated pixel of the previous
denoised frame and sends the result downstream. The blended frame is also
written to memory, where it becomes the reference of the next frame. This
note gives everything that can be seen at the ports and registers. The
arithmetic that fixes every output value is in the design specification,
sections Arithmetic and Motion search.

Parameters
----------

=================== ======= ============ =============================================
Parameter           Default Tested       Meaning
=================== ======= ============ =============================================
PIXELS_PER_CLOCK    4       2, 4         pixels per stream beat (P)
MAX_WIDTH           4096    256 to 8192  widest frame, a multiple of 64
MAX_HEIGHT          4096    64 to 4096   tallest frame
SEARCH_RANGE        2       1 to 3       motion search range in proxy pixels (R)
MAX_READS           8       2 to 16      outstanding read bursts
ADDR_WIDTH          32      32, 40       AXI address width
=================== ======= ============ =============================================

Ports
-----

One clock and one reset domain.

================== ===== ============ ===============================================
Port               Dir   Width        Notes
================== ===== ============ ===============================================
clk                in    1            333 MHz
rst_n              in    1            active low, asynchronous assert
s_axis_tvalid      in    1            pixel input
s_axis_tready      out   1
s_axis_tdata       in    12P          pixel i of the beat in bits [12i+11:12i], i = 0 leftmost
s_axis_tuser       in    1            start of frame, on the first beat of a frame
s_axis_tlast       in    1            last beat of a row
m_axis_tvalid      out   1            pixel output, same framing as the input
m_axis_tready      in    1
m_axis_tdata       out   12P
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
m_axi_arvalid      out   1            AXI4 read master, reference fetch
m_axi_arready      in    1
m_axi_araddr       out   ADDR_WIDTH
m_axi_arlen        out   8            0 to 15
m_axi_arsize       out   3            always 4 (16 bytes)
m_axi_arburst      out   2            always INCR
m_axi_arcache      out   4            always 4'b0011
m_axi_arprot       out   3            always 0
m_axi_rvalid       in    1
m_axi_rready       out   1
m_axi_rdata        in    128
m_axi_rresp        in    2
m_axi_rlast        in    1
m_axi_awvalid      out   1            AXI4 write master, reference writeback
m_axi_awready      in    1
m_axi_awaddr       out   ADDR_WIDTH
m_axi_awlen        out   8            0 to 15
m_axi_awsize       out   3            always 4
m_axi_awburst      out   2            always INCR
m_axi_awcache      out   4            always 4'b0011
m_axi_awprot       out   3            always 0
m_axi_wvalid       out   1
m_axi_wready       in    1
m_axi_wdata        out   128
m_axi_wstrb        out   16           always all ones
m_axi_wlast        out   1
m_axi_bvalid       in    1
m_axi_bready       out   1
m_axi_bresp        in    2
irq_frame_done     out   1            level, high
irq_error          out   1            level, high
================== ===== ============ ===============================================

Both AXI masters use a single transaction ID, so the ID ports are left out and
the interconnect sees ID zero. Read data and write responses are expected in
order.

The port delays of the timing constraints, at most 600 ps and at least 50 ps
on every data input and output, are measured from the clock edge at the
``clk`` pin, which is ideal before clock tree synthesis. After clock tree
synthesis the layout is timed with the propagated clock, so the registers
behind the ports see the edge later by the insertion delay of the clock tree.
Compared with timing against ``clk``, every input path therefore gains that
delay and every output path loses it. Neighbouring registers clocked in
balance with this block's registers, rather than with its ``clk`` pin, leave
every input path that much less time than the layout was timed with. In the
sign-off layout (``make pnr``) the clock reaches the register clock pins
522 to 661 ps after ``clk`` at the WC corner and 316 to 389 ps after it at
the BC corner.

Reset
-----

``rst_n`` clears every control flop of the block at once and is released through a
two-stage synchronizer, so the block leaves reset two rising edges after
``rst_n`` rises. While the block is in reset:

- ``s_axis_tready``, ``pready``, ``m_axis_tvalid`` and every AXI valid and ready
  output are low, so no port accepts a transfer.
- The interrupts are low.

``m_axis_tuser``, ``m_axis_tlast`` and ``m_axi_wlast`` are low whenever their
valid is low, in reset and after it, so every control output is known from
the first cycle after reset even though the data storage behind them has no
reset.

There is one reset domain. The AXI slaves and the stream source and sink must
be reset with the block, as AXI requires for AXI ports. A stream source that is
not reset and is in mid-frame is handled as a missing start of frame. An APB
master that is not reset with the block must keep ``psel`` low until the
block has left reset, two rising edges after ``rst_n`` rises. Read data is
registered in the setup phase, so an access whose setup phase falls in reset
completes in the first cycle after it with ``pready`` high and ``prdata``
zero.

In the first cycle after reset ends ``pready``, ``m_axi_rready`` and
``s_axis_tready`` are high (``s_axis_tready`` because the input buffer is
empty, see Frames). ``m_axi_bready`` rises in the next cycle, which loses
nothing because no write response can come before a write. Every register
returns to its reset value, no reference exists, and the first frame is
spatial-only.

Pixel streams
-------------

A frame is H rows of W pixels, W a multiple of 4 and H even, with
``MIN_WIDTH`` = 16 ≤ W ≤ MAX_WIDTH and ``MIN_HEIGHT`` = 8 ≤ H ≤ MAX_HEIGHT.
A row is W/P beats, the first beat of a frame carries ``tuser``, and the last
beat of each row carries ``tlast``. Blanking between beats, rows and frames is
free. The output has exactly the programmed geometry and framing: every input
pixel gives one output pixel in raster order. ``m_axis_tuser`` marks the first
beat of each frame and ``m_axis_tlast`` the last beat of each row.

The first beat of output row r of a frame is sent only after the last beat of
input row min(r + 9, H − 1) of the same frame has been accepted. In unstalled
flow output row r leaves while input row r + 10 arrives, so the line delay is
10 rows plus a fixed pipeline latency, and the output of a frame's last 10
rows needs no further input. ``m_axis_tready`` may be low at
any time, and ``s_axis_tready`` then falls once the block's row buffers and
the input buffer are full. No pixel is lost or repeated.

Reference frames in memory
--------------------------

A reference frame is RAW12 packed little-endian: pixel i of a row starts at bit
12i of the row, and byte 0 of a beat is ``data[7:0]``. The row stride is
S = ceil(12W / 128) beats of 16 bytes. Row y of buffer b starts at
``REF_BASE_b`` + 16·S·y and a frame takes H strides. Bits past the last pixel
of a row are written as zero. Both base addresses must be 16-byte aligned
(their bits [3:0] are ignored).

Frame n (counted from the first legal frame after reset) writes its output to
buffer n mod 2, and frame n + 1 reads it back as its reference. Every burst is
INCR with 16-byte beats, at most 16 beats long, and never crosses a 4 KB
boundary or a row end. At most MAX_READS read bursts and at most 8 write
bursts are outstanding. ``awvalid`` is raised only when the whole burst is
buffered, the burst's W beats follow in order and may start in the same cycle
as its AW, and every write strobe is set.

Registers
---------

All registers are 32 bits. Unmapped addresses read as zero and answer with
``pslverr``. Writes honour ``pstrb``. Writes to read-only registers are
ignored without an error. Bits outside a register's fields read as zero.
``pready`` is high in every access outside reset, so an access takes two
cycles.

Registers marked S are shadowed. They are copied into a snapshot when the
ingress requests a frame start (see Frames), and a write during a frame takes
effect at the next frame.

=========== ====================== ==== ============ ==============================================
Offset      Register               S    Reset        Fields
=========== ====================== ==== ============ ==============================================
0x000       ID                          0x534E5401   read-only
0x004       CTRL                   S    0x3          [0] SPATIAL_EN, [1] TEMPORAL_EN, [2] FORCE_ZERO_MV, [3] SCENE_CUT
0x008       GEOMETRY               S    0            [13:0] WIDTH, [28:16] HEIGHT
0x00C       BAYER                  S    0            [1:0] PHASE: 0 RGGB, 1 GRBG, 2 GBRG, 3 BGGR
0x010       MOTION                 S    0            [2:0] MOTION_SHIFT
0x014       ZERO_BIAS              S    0            [17:0] bias in SAD units
0x018       REF_BASE0_LO           S    0            address bits [31:4] in [31:4]
0x01C       REF_BASE0_HI           S    0            address bits [ADDR_WIDTH-1:32]
0x020       REF_BASE1_LO           S    0
0x024       REF_BASE1_HI           S    0
0x030       IRQ_STATUS                  0            [0] FRAME_DONE, [1] ERROR, write one to clear
0x034       IRQ_ENABLE                  0            [0] FRAME_DONE, [1] ERROR
0x038       ERR_STATUS                  0            sticky error bits, write one to clear
0x03C       STATUS                      0            [1:0] open frames, [2] ingress inside a frame, [3] reads outstanding
0x040       FRAME_COUNT                 0            frames completed since reset
0x044       FRAME_STATUS                0            outcome of the last completed frame
0x048       STAT_FALLBACK               0            motion-fallback pixels of the last completed frame
0x04C       STAT_SAD_COUNT              0            blocks counted in the SAD statistics
0x050       STAT_SAD_SUM_LO             0            sum of best SADs, bits [31:0]
0x054       STAT_SAD_SUM_HI             0            bits [39:32]
0x058       STAT_SAD_MEAN               0            floor(sum / count), zero when count is zero
0x100+4i    SPATIAL_W[i], i < 25   S    0            [7:0] weight of tap (dy, dx), i = 5(dy/2 + 2) + (dx/2 + 2)
0x180+4k    NOISE[k], k < 17       S    0            [11:0] sigma at level 256k, unsigned 8.4 DN
0x200+4k    RANGE[k], k < 17       S    0            [7:0] range weight at a difference of k/4 sigma
0x280+4k    MOTION_LUT[k], k < 16  S    0            [7:0] reference weight / 256 at point k
=========== ====================== ==== ============ ==============================================

SCENE_CUT clears itself when a frame's registers are copied, so it applies to
exactly one frame. A SCENE_CUT written after that copy, or by a CTRL write in
the cycle of the copy, applies to the next frame. With the reset values every weight and every LUT point is zero, so the
block passes its input unchanged.

ERR_STATUS and FRAME_STATUS share one bit layout:

=== ============== ==================================================== ==============================
Bit Name           ERR_STATUS (sticky, any frame)                       FRAME_STATUS (last completed frame)
=== ============== ==================================================== ==============================
0   SHORT_LINE     a row ended early                                    same, in this frame's input
1   LONG_LINE      a row ran past W pixels                              same
2   MISSING_SOF    a frame began without ``tuser``                      same
3   EARLY_SOF      ``tuser`` arrived before the frame's last row ended  same
4   READ_ERR /     a read response was not OKAY                         REF_POISONED: a block row of
    REF_POISONED                                                        this blended frame fell back
                                                                        because its reference rows
                                                                        were bad
5   WRITE_ERR      a write response was not OKAY                        same, for this frame's writes
6   CONFIG_ERR     a frame with illegal geometry was dropped            never set
8   BLENDED        never set                                            the frame had a valid reference
=== ============== ==================================================== ==============================

Every event that sets an ERR_STATUS bit also sets IRQ_STATUS.ERROR. A frame's
completion latches FRAME_STATUS and the statistics and starts the division for
STAT_SAD_MEAN. When the mean is written, at most 48 clocks later, the frame's
context is freed, STATUS stops counting the frame and IRQ_STATUS.FRAME_DONE is
set. A frame that completes while the previous frame's mean is being divided
waits for that division first, so its registers never overwrite a set that
has not been signalled. ``irq_frame_done`` is IRQ_STATUS[0] AND IRQ_ENABLE[0], and
``irq_error`` is IRQ_STATUS[1] AND IRQ_ENABLE[1]. When an event sets a status
bit in the same cycle as a write clears it, the bit ends set.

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
   next ``tuser``, CONFIG_ERR is raised, and the frame takes no frame number
   and makes no output.
#. The start beat of a legal frame waits at the head of the input buffer until
   one of the two frame contexts is free. A frame whose WIDTH, HEIGHT, PHASE,
   REF_BASE0 or REF_BASE1 differs from the previous legal frame's waits
   further, until every earlier frame has completed and no read is
   outstanding. Then the frame starts with that beat. The beats behind a
   waiting start beat fill the input buffer, and ``s_axis_tready`` falls only
   when it is full. No beat is lost.

A frame completes when its last output beat has been accepted and the write
responses of all its rows have arrived. At most two frames are open at once.

A frame is blended with the previous frame's output (FRAME_STATUS.BLENDED)
only if all of the following hold. Otherwise it is spatial-only: its output is
the spatial filter's, and no motion search is counted.

- It is not the first legal frame after reset.
- Its WIDTH, HEIGHT, PHASE and both base addresses equal the previous legal
  frame's.
- No frame was dropped for illegal geometry since the previous legal frame.
- TEMPORAL_EN is set and SCENE_CUT is clear in its snapshot.
- It did not begin with a missing start of frame.

Even in a blended frame, some rows fall back to spatial-only, as described
under Errors. Pixels of those rows are not counted as motion fallbacks.

Malformed input
---------------

No error stops the block. The frame is flagged, the affected rows are
spatial-only, and the next frame starts clean.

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
read error (RRESP not OKAY)       the beat's pixels read as zero and its reference row is bad, READ_ERR
write error (BRESP not OKAY)      every row that the burst touches is recorded as bad, WRITE_ERR
================================= ==========================================================================

A flagged input row r makes output rows r − 4 to r + 4 of its frame flagged. A
flagged output row is spatial-only and is recorded as bad in its buffer. When
the next frame reads a reference row, the row is bad if it was recorded bad
(the record is final by then, because the read waits for the row's write
responses) or if any of its beats return an error. Block row k of a frame
(rows 8k to 8k + 7) is spatial-only when any reference row from
8k − 2R to 8k + 7 + 2R, clipped to the frame, is bad. A blended frame with
such a block row sets FRAME_STATUS.REF_POISONED, and the block row is left
out of the SAD statistics. A frame that is not blended leaves REF_POISONED
clear, even when a reference row it reads is bad.

Ordering
--------

- A reference row is read for frame n + 1 only after every write response of
  that row from frame n has arrived.
- Frame n + 2 issues its first write burst to buffer n mod 2 only after every
  read of that buffer for frame n + 1 has completed.
- A start of frame that arrives while two frames are open waits at the head
  of the input buffer until the older one completes.
- Register writes during a frame change only the next frame's snapshot.
  Status and interrupt registers change at once.
- Reads and writes of the two AXI channels are otherwise independent: the
  block makes no assumption about their relative order.

Statistics
----------

Latched when a frame completes, for that frame:

- STAT_FALLBACK counts the pixels of blended, non-fallback rows whose motion
  index reached the end of the motion LUT (alpha forced to zero by motion).
- STAT_SAD_COUNT counts the frame's blocks in blended, non-poisoned block rows.
  STAT_SAD_SUM is the sum of their best SADs and STAT_SAD_MEAN its quotient,
  rounded down, or zero when the count is zero.
