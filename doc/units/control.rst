Control, ingress and temporal blend
===================================

Three units sit at the edges of the pixel path. ``stn_regs`` holds the
registers, the two frame contexts and the statistics, ``stn_ingress`` turns
the input stream into exactly W x H pixels per frame, and ``stn_tnr`` blends
the filtered pixels with the reference and sends them out. Their ports are
those of the design specification (Unit interfaces).

==================== ===========================================================
Module               Contents
==================== ===========================================================
``stn_regs``         register map, shadowed registers, snapshot, frame-start
                     grant, contexts, per-frame accumulators, mean divider,
                     interrupts
``stn_apb``          common cell: APB access phases and response
``stn_regs_lut``     common cell: one lookup table with its word writes and read
                     decode
``stn_ingress``      skid buffer, frame-start request, framing state machine,
                     output register to the band
``stn_tnr``          control pipeline, context selection, output FIFO, writeback
                     copy, issue credit, frame-done pulse
``stn_tnr_lane``     blend arithmetic of one pixel lane
==================== ===========================================================

stn_regs
--------

The APB access is the common cell ``stn_apb``, shared with the register
units of the demosaic and the HDR merge. It captures read data and the error
flag in the setup cycle and holds them for the access cycle, so every access takes two cycles and
``pready`` is simply the synchronized reset. Writes take effect at the end of
the access cycle. Fields narrower than a byte lane keep only their own bits,
and ``pstrb`` masks each lane. Unmapped addresses (0x028, 0x02C and the holes
between and after the tables) read as zero with ``pslverr``.

We keep the shadowed registers as flops and assemble them into a context image
in the ``CFG_*`` layout. The snapshot is a copy of that image. Each context is
a full ``CFG_W`` register that is loaded only at its own grant and never
cleared, so the previous legal frame's geometry and base addresses are always
found in the other context.

The four lookup tables (spatial, noise, range and motion) are one
``stn_regs_lut`` each, built by a loop over the tables' entry count, entry
width and first word. They sit back to back in the context image, in that
order. ``stn_regs`` takes every build parameter but MAX_READS. MAX_HEIGHT sets
the statistics widths and the height check, and the other four are those that
the derived sizes of the include file need.

Start of frame
~~~~~~~~~~~~~~

The sequence runs in a small state machine. Cycle numbers count from the
first cycle of ``ing_sof_req``.

===== ============ =====================================================================
Cycle State        Action
===== ============ =====================================================================
0     idle         snapshot and ``ing_sof_missing`` captured, SCENE_CUT cleared if taken
1     check        legality and reconfiguration decided from the snapshot
2     wait         grant when the frame's context (sequence bit 0) is free
3     ack          ``regs_sof_ack`` and ``regs_frame_start`` high, context loaded
===== ============ =====================================================================

An illegal snapshot sends ``regs_sof_ack`` with ``regs_sof_drop`` in cycle 2
and marks that a frame was dropped since the last legal one. A reconfiguring
frame (and the first frame after reset) raises ``regs_spec_stop`` in cycle 2,
waits at least one more cycle so that a read issued as the stop rose shows on
``rd_busy``, then waits for both contexts to be free and ``rd_busy`` and
``ref_busy`` low, so the last fetched entries have been counted. It
pulses ``regs_flush`` and is granted in the following cycle with REF_PRESENT
clear. A CTRL write in the snapshot cycle wins over the SCENE_CUT self-clear,
so that a SCENE_CUT written then applies to the next frame.

The grant writes SEQ, REF_PRESENT, REF_VALID and MISSING_SOF into the context
and clears the context's accumulators. REF_VALID is REF_PRESENT and no drop
since the last legal frame and TEMPORAL_EN and not SCENE_CUT and not
MISSING_SOF.

Close and statistics
~~~~~~~~~~~~~~~~~~~~

A context closes once both ``tnr_frame_done`` and ``wr_frame_done`` have been
seen for it. Frames close in order, so only the oldest open context is
checked. The best SAD from the motion search is registered, with its context
decoded, one clock before it is added to the context's sums, because the
path into the 37-bit sum had no margin left at 333 MHz. A close waits while
a SAD of its context is still in that register, so the latched sum and count
always include it. At the close we latch FRAME_STATUS, STAT_FALLBACK, STAT_SAD_COUNT and
STAT_SAD_SUM, count FRAME_COUNT up, set IRQ_STATUS.FRAME_DONE and start the
mean divider. FRAME_STATUS bit 2 is the OR of the ingress pulses and the
context's MISSING_SOF bit, and bit 8 is the context's REF_VALID.

The divider is a restoring divider that produces one quotient bit per clock
over the full sum width, SAD_W plus the block count width (37 bits at the
default build, 38 at MAX_WIDTH 8192, 29 at MAX_WIDTH 256 with MAX_HEIGHT 256).
STAT_SAD_MEAN is written that many clocks after IRQ_STATUS.FRAME_DONE is set,
and reads zero for a frame with no counted block. The context stays reserved
until the divider is done, so STATUS[1:0] keeps counting the frame and a
reader that waits for STATUS to read zero always sees the final mean. A start
of frame that needs this context waits for those few dozen clocks.

Interrupts
~~~~~~~~~~

Every ERR_STATUS event also sets IRQ_STATUS.ERROR. Both registers clear with
a write of one in byte lane 0, and an event in the same cycle wins. The
interrupt outputs are the AND of IRQ_STATUS and IRQ_ENABLE. READ_ERR comes
from ``rd_err``, CONFIG_ERR from ``ing_cfg_err``, and the per-frame bits from
the pulses that carry a context.

stn_ingress
-----------

Input beats enter a 16-beat skid buffer (``stn_fifo``). ``s_axis_tready`` is
the buffer's ready gated by reset, so it falls only when the band stalls, when
a frame start waits for a context, or in reset.

Frame-start request
~~~~~~~~~~~~~~~~~~~

A ``tuser`` beat normally raises ``ing_sof_req`` in the cycle after it is
accepted into the buffer, while the previous frame's tail is still draining.
The grant then arrives before the beat reaches the head and the stream keeps
one beat per clock across the frame boundary. The first frame after reset
leaves about seven beats in the buffer, and that margin covers the three-cycle
grant of every later frame.

The early request is made only if no beat ahead of the ``tuser`` beat can
start a frame of its own (a missing start of frame). Reaching the end of the
open frame takes one ``tlast`` per remaining row, plus one for a discard in
progress, so we compare the ``tlast`` beats in the buffer (not counting the
last one ahead) with that number. Otherwise, and for frames without ``tuser``,
the request is made when the beat reaches the head. Only one request or
unconsumed grant exists at a time.

Framing
~~~~~~~

==================== ============================================================
State                Behaviour
==================== ============================================================
idle                 head beat starts a frame once granted, or is dropped with
                     the frame on ``regs_sof_drop``
run                  beats pass to the band, column and row counted
pad                  zero beats to the end of a short row
fill                 zero beats to the end of the frame after an early ``tuser``
discard              long row, beats skipped up to ``tlast`` or ``tuser``
drop                 illegal frame, beats skipped up to the next ``tuser``
==================== ============================================================

Rows are flagged on their ``ing_eol`` beat when they were padded, cut at W,
filled after an early start, or belong to a frame that began without
``tuser``. A ``tuser`` seen in run or discard while the frame is open is an
early start: the frame is completed with flagged zero rows and the ``tuser``
beat then starts the next frame. A ``tuser`` in discard after the frame's
last row simply ends the discard.

The error pulses ``ing_err`` carry the frame's context. MISSING_SOF is sent
with the first beat of the frame, so a frame without ``tuser`` that is dropped
for illegal geometry only raises CONFIG_ERR. ``ing_in_frame`` is high from
the request until the frame's last beat has left the output register. It is
low while beats are dropped or discarded after a frame.

stn_tnr
-------

Each lane computes SIGMA16, RCP, the motion index, alpha and the blend in a
13-stage pipeline built from the shared cells. The stages are fixed by the
cell latencies.

===== ===============================================================
Stage Work
===== ===============================================================
0     noise table lookup from the 12.4 filtered pixel, Sc = 2S + 1,
      32·ref − Sc and its absolute value
2     sigma clamped to 256 (1 DN in 8.8)
3     reciprocal of sigma
6     ratio of the difference to sigma, with msb(sigma) − 4 and
      pre-shift 1
8     motion shift, fallback test on the 16-bit index
9     alpha table lookup (16-bit index, knot 16 tied to zero)
11    alpha forced to zero, product with 32·ref − Sc, Sc + 16
12    sum, output bits [28:17]
13    beat into the output FIFO and to ``stn_wr``
===== ===============================================================

A context is reloaded only after its frame has left the unit, so each stage
selects its own fields with the delayed context bit rather than carrying them.
Alpha is forced to zero when the frame is not REF_VALID, the row is flagged or
the block row is poisoned. Only a fallback that none of these forced counts in
``tnr_fb_count``.

The output FIFO holds OUT_FIFO_DEPTH beats with their ``sof``, ``eol``, ``eof``
and context. ``tnr_frame_done`` pulses one cycle after the frame's ``eof`` beat
is accepted on ``m_axis``.

Issue credit
~~~~~~~~~~~~

``tnr_credit`` is a register. We count beats in flight from
``band_win_valid`` to the FIFO push and grant the credit for the next cycle
only if the beats in flight, this cycle's issue and one more beat fit in both
FIFOs as they stand now:

- flight + issue + out_level + 1 ≤ OUT_FIFO_DEPTH
- flight + issue + 1 ≤ ``wr_in_free``

Pops only add room and a push moves a beat from the flight count into a FIFO,
so both bounds still hold a cycle later. With ``m_axis_tready`` low for good or
``wr_in_free`` at zero, at most 64 beats are issued and none is lost. The
pipeline from issue to push is about 37 clocks, so in unstalled flow the
credit stays high and the unit runs at one beat per clock.
