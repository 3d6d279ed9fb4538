Stancha-TNR verification
========================

Reference model
---------------

Every expected value in the top-level and unit tests comes from a NumPy model
written from the interface and design specifications, never from the RTL. The
model sees the block as its ports do. It takes the register writes, the input
beats (malformed framing and resets included) and the memory error injections
of a test in the order the testbench driver issues them, and it returns the
output beats, the final content of both reference buffers, the register values
and the motion vectors. Inside, every legal frame is computed at once as
arrays, with the arithmetic of the design specification bit for bit.
The demosaic block has its own notes, Demosaic verification.

============================== ==============================================================
File                           Contents
============================== ==============================================================
dv/model/stn_model.py          bit-exact arithmetic, frame pipeline and the ports-level model
dv/model/stn_float.py          floating-point filters for the accuracy target (NumPy, SciPy)
dv/model/scenario.py           scenario builder, register profiles and test scenes
dv/model/gen_case.py           turns a scenario into a case folder
dv/model/targets.py            target measurements on testbench dumps
dv/model/unit_vectors.py       vectors for the stn_snr and stn_me unit testbenches
dv/model/selftest.py           hand-worked checks of the model
dv/tests/cases/                one scenario per test, a Python file with ``build(s)``
============================== ==============================================================

We generate a case with::

    python3 dv/model/gen_case.py <scenario> --out build/cases/<scenario>

Besides config.json, stim.txt, expect.txt and mem_expect.txt the folder holds
model_frames.npz (inputs, outputs, vectors, row flags and contexts of every
frame) and model_vectors.txt (the model's vectors in the vectors.txt format),
which targets.py reads. ``python3 dv/model/targets.py <case folder>`` runs the
measurements listed in config.json on the testbench dumps, and ``--model``
runs them on the model's own output as a check of the scenario.

Structure
~~~~~~~~~

- The ingress is a small state machine (idle, in frame, long-line discard,
  illegal-frame drop) fed one beat at a time. It rebuilds each legal frame as
  exactly W x H pixels with one flag per input row.
- The snapshot is taken at the stimulus position of a frame's first beat.
  Since an APB write in the driver completes before the next beat is
  presented, a write placed before that beat is in the snapshot and a write
  placed after it is not.
- A write timed on a beat (see Timed accesses) is applied before that beat
  when it completes before the beat is first presented, and after it
  otherwise. A held write (``P``) completes before the beat is accepted, so
  it is applied before the beat. A write that completes in the presentation
  cycle of a frame's first beat may or may not be in the snapshot, so the
  generator runs the model both ways and expects either result (see below).
- When a frame's last input row is in (or an early start of frame ends it),
  the model decides REF_PRESENT and REF_VALID, reads the previous frame's
  buffer through the packed memory image with the armed read errors, and runs
  the spatial filter, the search, motion compensation and the blend.
- The output is written to buffer n mod 2 as packed RAW12 with zero padding,
  together with the per-row bad bits (output flag, or a write error on the
  row).
- FRAME_STATUS, the statistics, FRAME_COUNT and IRQ_STATUS.FRAME_DONE are
  latched when the frame completes. ERR_STATUS collects every error bit.

The spatial filter of the model returns the filtered pixel S in 12.4, and
the blend takes S as it is. A pixel with zero alpha, and every pixel of a
frame that does not blend, leaves as (S + 8) >> 4.

The self-test (``python3 dv/model/selftest.py``) works through the reciprocal
table, RATIO, SIGMA and its clamp, SIGMA16, the interpolated tables, flat
windows, truncation of S and rounding of the blend, raster tie order,
exclusion and bias, flag footprints, poisoned block rows, packing, every
ingress error and the register behaviour. The blend checks are worked by hand
for a few pixels and bounded on random ones: the motion index against
16·1024·\|ref − (S + 0.5)/16\|/(max(SIGMA16(S), 256)/256) in floating point,
and the output between the rounded S and ref. On 20,000 random sums the
rounded S equals the weighted mean rounded to 12 bits, computed separately,
and a gated blend returns the rounded S. The
self-test also parses the shared include file and compares the context
layout and register map with the model's own, and it checks the mirrored taps
of the floating-point model's footprint.

Floating-point model
~~~~~~~~~~~~~~~~~~~~

The accuracy target compares the output with a second model of the spatial
filter and the blend, written in float64 from the design specification. It
uses none of the fixed-point steps (reciprocal ROM, ratio index, rounding
shifts), so the target measures what that arithmetic costs.

================================== ==============================================================
Step                               Library
================================== ==============================================================
sigma from the noise profile       ``numpy.interp`` over the 17 NOISE knots, clamped at 1.0 DN
range weight                       ``numpy.interp`` over RANGE, the last knot held beyond 4 sigma
9x9 same-color footprint           ``scipy.ndimage.generic_filter``, mode ``mirror``
weighted mean of the 25 taps       NumPy, per pixel inside the footprint kernel
reference weight                   ``numpy.interp`` over MOTION_LUT and a 17th point of 0
motion compensation                the bit-exact model's vectors and pixel lookup
================================== ==============================================================

SciPy's ``mirror`` mode reflects about the edge pixel without repeating it,
which is the edge rule my(v) of the spatial filter. Its ``reflect`` mode
repeats the edge pixel and must not be used. The self-test compares all 25
taps with my(v) at the top-left corner and with the bit-exact model's padding
over an 8 x 12 frame, and it fails when the mode is set to ``reflect``.

The weighted mean is taken as c + Σw(t − c) / Σw, so a flat window returns c
exactly. The footprint kernel runs in Python once per pixel, which takes about
0.4 s for a 128 x 64 frame.

Deterministic error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``Q RD`` injection counts reads of one beat since the start of the test, so
it must land on a read whose position in that count is known. The reference
fetch reads every row of a buffer exactly once for the next frame, but the
fetch of the last frame's buffer runs speculatively before a reconfiguring
frame, before a reset and at the end of the test, and we cannot tell how far.
The model marks every beat of such a buffer as uncertain. The generator stops
with an error when an injection could fall on an uncertain read or never fires
on a counted one. Writes are never speculative, so a ``Q WR`` occurrence k on
a beat of buffer b is the write of the k-th frame that writes buffer b, unless
a reset cut a frame short in between.

Resets
~~~~~~

At an ``X`` the model lists, before the X mark, every beat that could have
left: all rows of frames whose input was complete, and of a frame cut by the
reset the rows r whose input row r + 9 had been accepted. The testbench drops
the ones it did not receive. Memory written by any frame since the last drain
is left out of mem_expect.txt until a later frame writes it again, and its
read and write counts become uncertain.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice open we took the following reading.
The scenarios avoid the cases marked (avoided), so the tests do not depend on
them.

- A frame dropped for illegal geometry raises CONFIG_ERR only, even when its
  first beat had no ``tuser`` (avoided). Its snapshot still clears SCENE_CUT.
- An early start of frame at a row boundary flags and zeroes rows y to H − 1,
  where y is the first row not yet started. A ``tuser`` during a long-line
  discard inside a frame is an early start of frame for that frame.
- A long-line discard after the last row of a frame lasts until ``tlast`` or
  ``tuser``. The scenarios never drain in that state, because it is not clear
  whether STATUS[2] is set during it. Likewise a drain never falls inside an
  illegal-frame drop.
- FRAME_STATUS.REF_POISONED and the poisoned bit of a vector are set only in
  REF_VALID frames. A frame that is REF_PRESENT but not REF_VALID writes (0, 0)
  vectors with the poisoned bit clear (bad reference rows in such a frame are
  avoided).
- A read error zeroes the 128 bits of its beat, so a pixel that straddles two
  beats loses only the bits in the failed beat. This is visible only in the
  vectors of poisoned block rows, which the model reports as the search found
  them and which no test checks.
- The floating-point model clamps sigma at 1.0 DN like the fixed-point one,
  and it uses the spatial output before rounding as the blend's s.
- Vectors in vectors.txt, model_vectors.txt and the stn_me unit vectors are in
  Bayer pixels (2dy, 2dx).
- REF_BASEn_LO is checked under the mask 0xFFFFFFF0, and the HI registers are
  not read back in 32-bit builds.
- Status and statistics registers are read only after a drain, and the model
  refuses to generate such a read elsewhere. Background reads during a frame
  are checked by the testbench alone, and a timed W1C write of IRQ_STATUS or
  ERR_STATUS is not given to the model, whose outcome the testbench checks
  instead.
- The expect.txt file carries a ``D`` line at every drain, matching the ``D``
  commands of stim.txt in order (``--no-drain-marks`` leaves them out).

Unit vectors
~~~~~~~~~~~~

``unit_vectors.py snr --seed S --count N --ppc P --out F`` writes random
contexts and windows. Window pixel (row a, column b) sits at bit
12(a(P + 8) + b), row 0 being y − 4 and column 0 being x0 − 4, and the
expected P filtered pixels follow the stn_snr output layout, 16 bits each in
12.4. Contexts come in four
styles: smooth profiles, fully random tables, tiny sigmas that hit the clamp,
and tables without a center weight whose range weight falls to zero, which
give windows with a zero weight sum. About one context in ten has SPATIAL_EN
clear and one in twenty has no spatial weight at all.

``unit_vectors.py me --seed S --ppc P --sr R --out F`` writes frames of 16 to
64 by 8 to 40 pixels, many with partial blocks. Every context has REF_PRESENT
set, most have REF_VALID, some FORCE_ZERO_MV and a range of ZERO_BIAS values.
The current frame is the reference moved per block (or as a whole), with or
without noise, or unrelated random data. POISON lines appear only in REF_VALID
frames and SAD lines only for counted blocks.

Model results
~~~~~~~~~~~~~

Run on the model's own output with ``targets.py --model`` on the case folder
of each scenario. The RTL matches the model bit for bit in these scenarios, so
``make test`` (same scenario names) reports the same figures for it.

=================================== ================================================== ======
Scenario                            Figure                                             Limit
=================================== ================================================== ======
variance_target                     229.0 DN² expected, 231.9 DN² measured (1.3 % off) 10 %
accuracy_target                     MAE 0.251 DN, max 0.615 DN                         0.5, 2
accuracy_target_motion_tail         MAE 0.243 DN, max 0.879 DN                         0.5, 2
accuracy_target_motion_tail_scenes  MAE 0.245 DN, max 1.197 DN over 48 scenes          0.5, 2
motion_target                       900 of 900 interior blocks on the true vector      95 %
=================================== ================================================== ======

The self-test reports 257 passed, 0 failed.

Top-level testbench
-------------------

The testbench ``tb_top`` (dv/tb/) places stn_top between plain SystemVerilog
models and drives it from the case folder of one scenario. It uses no class
library. Every model is a module or a set of tasks in ``tb_top``, so the same
sources run in both simulators.

================== =========================================================================
Part               Role
================== =========================================================================
driver             reads stim.txt line by line and runs each command to completion
stream source      presents one beat per ``B`` command and holds it until it is accepted
APB master         two-cycle accesses for ``W``, ``R`` and the STATUS polls of ``D`` and ``E``,
                   timed accesses in their own threads and background reads, one at a time
stn_axi_mem        AXI4 memory with random latencies and stalls, error injection and a backdoor
output sink        random ``m_axis_tready``, dumps every beat to out_beats.txt
scoreboard         compares every output beat in order with expect.txt
watchdog           fails the test when the stream stops while the driver waits
stn_vec_mon        bound into stn_me, writes vectors.txt
stn_top_chk        bound into stn_top, protocol and ordering assertions
================== =========================================================================

The driver changes its outputs with blocking assignments just after the
falling clock edge and samples the DUT a moment later. We do this because the
two simulators resume a task after a rising edge at different points of the
time step, and a rising-edge driver with nonblocking assignments showed lost
beats in one of them.

Memory model
~~~~~~~~~~~~

stn_axi_mem holds 16-byte beats in an associative array. A beat that was never
written reads as a hash of its address. The model behaves as follows:

- Every accepted AR gets a latency drawn uniformly from
  [``rd_lat_min``, ``rd_lat_max``]. Bursts return in order, and a burst never
  starts before the one ahead of it. Any number can be outstanding.
- R beats come one per cycle. With ``r_gap_pct`` above zero a beat that is due
  is held back in that percent of cycles, which leaves gaps inside and between
  bursts. The default is 0, and then no random number is drawn for it, so the
  traffic of a seed is the same as without the setting.
- ``arready``, ``awready`` and ``wready`` are dropped at random in
  ``ar_stall_pct``, ``aw_stall_pct`` and ``wr_stall_pct`` percent of cycles.
  The default plusargs have no ``ar_stall_pct``, so it is 10 and a test sees
  AR stalls unless its case sets it.
- Write data is stored as it arrives. W beats may come before their AW is
  accepted and wait for it.
- The response of a write burst is due between ``b_lat_min`` and ``b_lat_max``
  cycles after its last W beat. Responses stay in order.
- ``Q RD`` and ``Q WR`` arm errors by occurrence. Reads are counted per beat
  and writes per burst for each beat they contain, from the start of the test
  and across resets. An erroneous read beat carries random data.
- Reset drops every burst in flight. The stored data and the counts are kept.
- ``check_expected`` compares mem_expect.txt through the backdoor.

Timed accesses
~~~~~~~~~~~~~~

The driver runs the stimulus in one thread, so a ``W`` or ``R`` falls between
two beats. A ``T`` command instead arms one access and lets the driver go on.
The access completes (its access phase is sampled with ``pready``) exactly
``offset`` rising edges after an event, counted from the ``T`` line:

========= ==================================================================
Event     Edge
========= ==================================================================
``PRES``  first presentation of an input beat (``tvalid`` sampled high)
``ACC``   acceptance of an input beat
``OEND``  acceptance of the last output beat of a frame
``IRQD``  rise of ``irq_frame_done``, which needs IRQ_ENABLE[0]
``IRQE``  rise of ``irq_error``, which needs IRQ_ENABLE[1]
========= ==================================================================

``P <k> <offset> <a> <d>`` is a write timed on ``PRES`` that must also
complete while the block holds the beat at the port, or in the cycle in
which it takes it. The test fails when the beat is accepted earlier. The
frame-start request of that beat comes after its acceptance, so the write is
in the snapshot of a frame that the beat starts. ``S <percent> <run>`` sets
the sink's stalls from that line on, as the plusargs ``sink_stall_pct`` and
``sink_stall_run`` do.

The setup phase goes out in the cycle before, so an access reacting to an
event completes two edges after it at the earliest, and the scenario API
refuses smaller offsets for every event but ``PRES``. For ``PRES`` the driver
holds the beat back until the access can start first, so any offset can be
met, zero and negative ones included. Each access checks that it completed at
the planned edge, and fails when the bus was busy or the event came too late.
Background reads pause while an access is armed, and ``D``, ``E`` and ``K``
wait until every armed access has run, so a STATUS poll never holds the bus
when one is due. A plain ``W`` or ``R`` between a ``T`` and its event is the
scenario's concern.

The edges are counted as the testbench samples them. An interrupt pin that is
first seen high after the falling edge that follows rising edge e was raised
at e, because the pins are IRQ_STATUS AND IRQ_ENABLE without a register
between them.

A W1C write of IRQ_STATUS that is timed against the raising of its bit is
checked by ``K``. The raising edge E is the rise of the bit's pin, and the
write's edge is W. A bit raised at the edge where the write clears it ends
set, so the bit must read one when W ≤ E and zero when W > E. A pin that never
rises fails, since a write that wins over a set in the same cycle shows
exactly that. ``H`` fails when no checked write landed at W = E, so a sweep
must really hit the raising edge.

Background reads
~~~~~~~~~~~~~~~~

``G lo hi seed`` starts reads of ID, IRQ_STATUS, ERR_STATUS, STATUS,
FRAME_COUNT, FRAME_STATUS and the five STAT registers, one every lo to hi
clocks, with the register and the gap drawn from their own xorshift stream.
They run through frames, drains and gaps, but never during a reset or an
armed timed access. Only what holds at any moment is checked:

- ID reads 0x534E5401, and no read answers with ``pslverr``.
- ERR_STATUS[8] and FRAME_STATUS[6] (never set per the bit layout) are zero,
  and STATUS shows at most two open frames.
- A set IRQ_STATUS or ERR_STATUS bit stays set until a W1C write of it, and
  FRAME_COUNT never falls. A reset clears this history.

Driver commands
~~~~~~~~~~~~~~~

- ``D`` waits for the expected beats up to the matching ``D`` line of
  expect.txt (when the file has such lines), then reads STATUS every 16 cycles
  until it is zero.
- ``E`` waits for every expected beat, polls STATUS to zero, checks
  mem_expect.txt and ends the test. The test passes when the error count is
  zero, and the testbench then prints ``TEST PASSED``.
- ``X n`` holds ``rst_n`` low for n cycles. The memory model and the sink are
  reset with the block, while the stream source keeps its place. Expected
  beats not yet received are dropped up to the next ``X`` line of expect.txt.
  The driver continues in the first cycle after the block leaves reset, two
  rising edges after ``rst_n`` rises.

The watchdog counts cycles without a beat accepted on either stream while the
driver waits on a beat, a drain or the end. It fails the test after
``watchdog`` such cycles and names the stim.txt line it was waiting on.

Vector monitor
~~~~~~~~~~~~~~

The vector buffer write port is internal to stn_me, so stn_vec_mon watches the
read port instead (``band_vec_raddr`` and ``me_vec_rdata``). A read carries only
the parity of its block row, and the monitor recovers the global block row as
follows:

- It extends ``me_vec_rows`` (block rows written) and ``band_vec_done`` (block
  rows released) to 64 bits by adding their increments modulo 2^CNT_W.
- A read names block row k when k is written and not yet released
  (done ≤ k < rows) and k has the parity of the address bit. At most two rows
  qualify and they differ in parity. A read that matches neither is ignored.
- Data arrives one cycle after the address, and the first read of each
  (block row, column) is logged.

The global block row counts from the first frame after reset, and a reset
continues the count after the last written row, so rows of frame n are rows
n·ceil(H/8) onwards when no frame was cut short. The method assumes that the
address bit is the parity of the free-running block row count.

Randomness and seeds
~~~~~~~~~~~~~~~~~~~~

Each model draws from its own xorshift generator seeded by a plusarg:
``mem_seed`` for the memory model and ``sink_seed`` for the sink (the source
has no random behaviour of its own, its gaps come from stim.txt). The draws
are made once per burst or per cycle of a channel, never per pixel, and
they do not depend on the simulator's seed, so a case produces the same
traffic in both simulators. The runner also passes a fixed simulator seed
(``--seed``, 1 by default), which only sets the random start state of the DUT.

Test vector files
-----------------

A case folder ``build/cases/<case>/`` holds the files below. Hex values have
no ``0x`` prefix and counts are decimal.

================ ==========================================================================
File             Contents
================ ==========================================================================
config.json      ``case``, ``build`` (the six parameters), ``plusargs`` passed as ``+name=value``,
                 optional ``measure`` and ``targets``
stim.txt         one driver command per line (table below)
expect.txt       expected output beats ``<data> <tuser> <tlast>``, ``X`` at a reset, ``D`` at
                 a drain, ``A <n>`` before two alternatives of n lines each
mem_expect.txt   ``<addr> <data128>``, the expected 16-byte beats after ``E``
out_beats.txt    every received output beat, written by the testbench
vectors.txt      ``<global block row> <block col> <dy> <dx> <poisoned>``, written by the
                 testbench
ready_drop.txt   cycles out of reset with ``s_axis_tvalid`` high and ``s_axis_tready`` low after
                 the first accepted beat, written by the testbench
row_times.txt    ``S|M <frame> <row> <first> <last>``, one line per row accepted at ``s_axis`` (S)
                 or ``m_axis`` (M), with the rising edges of the row's first and last beats,
                 written by the demosaic testbench
================ ==========================================================================

========================================== ==============================================================
Command                                    Action
========================================== ==============================================================
``B <data> <tuser> <tlast> <g>``           present one input beat until accepted, then idle g cycles
``W <addr> <data>``                        APB write with every byte strobe
``R <addr> <expected> <mask>``             APB read, error if the masked value differs
``I <n>``                                  idle n cycles
``D``                                      drain (see above)
``X <n>``                                  reset for n cycles
``Q RD <addr> <k>``                        the k-th read of the beat at addr returns SLVERR
``Q WR <addr> <k>``                        the k-th write burst containing addr gets SLVERR
``T <event> <k> <offset> W <a> <d>``       write completing ``offset`` edges after the (k + 1)-th event
``T <event> <k> <offset> R <a> <e> <m>``   timed read, error if the masked value differs
``P <k> <offset> <a> <d>``                 timed write on ``PRES`` that must complete before the beat is taken
``S <percent> <run>``                      sink stalls from here on
``G <lo> <hi> <seed>``                     background reads every lo to hi clocks, ``G 0 0 0`` stops them
``K <bit>``                                outcome of the last timed W1C write of IRQ_STATUS[bit]
``H <bit> <n>``                            at least n such writes landed at the raising edge
``E``                                      end of test
========================================== ==============================================================

An ``A`` region holds the part of expect.txt where the two model runs of a
write of uncertain effect differ, one alternative after the other. Drain marks
sit at the same lines in both. The scoreboard matches each beat against both
and drops an alternative at its first mismatch, so the output must follow one
of them from start to end, and the log names the one taken. Register reads
after such a write are checked under a mask that leaves out the bits in which
the two runs differ, and memory only where both runs agree.

Checkers
--------

stn_top_chk is bound to stn_top by dv/checkers/stn_bind.sv, which also binds
the vector monitor, the unit checkers of stn_me and stn_band and the flush
checker stn_top_flush_chk, so those run in every top-level test too. The
checks use concurrent SVA where the property is a simple implication and
immediate assertions in a clocked block where they need queues of bursts.
Both simulators run them (Verilator with ``--assert``).

===================== ===================================================================
Check                 Property
===================== ===================================================================
quiet in reset        no valid, ready or interrupt output while ``rst_n`` is low and for the
                      two edges after it rises
handshake stability   AR, AW, W, R, B, input and output stream payloads hold until ready
burst attributes      len ≤ 15, size 4, INCR, cache 4'b0011, prot 0, 16-byte aligned, every
                      write strobe set
4 KB boundary         no read or write burst crosses a 4 KB boundary
outstanding reads     at most MAX_READS read bursts between AR and the last R beat
outstanding writes    at most 8 write bursts between AW and B
W framing             ``wlast`` exactly on the last beat of each burst, no W burst ahead of
                      its AW
read after write      no AR overlaps a write burst whose response has not arrived
write after read      no AW overlaps a read burst whose last beat has not arrived
pready                ``pready`` high in every access phase
interrupt masking     ``irq_frame_done`` and ``irq_error`` only while their IRQ_ENABLE bit,
                      followed from the APB writes, is set
output framing        each output frame belongs to a legal input frame and has the geometry
                      of that frame's snapshot: ``tuser`` on its first beat only, ``tlast``
                      every W/P beats, W·H/P beats in all
line delay            the first beat of output row r is presented only after input row
                      min(r + 9, H − 1) of the same frame was accepted
reconfiguration flush in the cycle of ``regs_flush``, ``rd_busy`` is low with no read
                      burst open, no reference entry is in the fill register, the ring's
                      write or pair stage or the proxy builder's write stage, the band
                      and the search hold no frame and no frame started in the last three
                      clocks. After it, no reference count (rows queried, started,
                      completed and released, pairs sent, proxy rows built and searched)
                      passes the count it follows, so nothing issued before the flush
                      advances one
===================== ===================================================================

A burst that completes at a clock edge no longer holds its range for a burst
accepted at the same edge. The output framing check follows GEOMETRY from
the APB writes and the ingress from the input beats. A beat starts a frame
when it carries ``tuser``, or when it follows reset or the last row of a
frame and no discard is running. The frame takes GEOMETRY as the snapshot
does (interface specification, Frames): the checker is bound to the
ingress's frame-start request, and a frame's geometry is GEOMETRY with every
write that completed before the request's first cycle. Accepted beats wait
in the checker until the start beat ahead of them has its request, and a
request with no start beat accepted before it fails. A frame with illegal
geometry queues nothing, and its beats up to the next ``tuser`` start no
frame. The line delay check takes its frames' geometry the same way. The
gate-level bench has no request to bind, so there a start beat takes
GEOMETRY at the edge after its acceptance, which is the snapshot of a beat
accepted into an empty input buffer. Its cases write no GEOMETRY while a
start beat waits.

``stn_ingress_chk``, bound in the benches of all blocks, checks when the
request is raised. It mirrors the input buffer from the port and the
buffer's pops, and follows the open frame from its granted start beat with
the geometry of its context. A ``tuser`` beat must be requested in the cycle
after its acceptance when every beat ahead of it in the buffer belongs to
the open frame, and otherwise in the cycle after it reaches the head. A
missing start of frame must be requested at the head, never earlier. A
pairing answer of the HDR merge (a skip or a frame end) discards beats that
this mirror does not follow, so from then until reset only the order of the
requests is checked.

The line delay check pairs input and output frames by their order since
reset. That pairing is only safe while every input frame is legal and well
formed, so the check stops at the first missing or early ``tuser``, short or
long row or dropped frame and starts again after the next reset. The
scenarios with malformed input are therefore not covered by it.

Power-up needs one exception. Flops reset by a synchronizer output that
starts low see no falling edge and clear only at the first clock edge, so the
quiet-in-reset check starts after the first edge. The testbench also starts
with ``rst_n`` high and pulls it low at time 1, to give every
asynchronously reset flop a falling edge.

Cover properties record full 16-beat reads, bursts that end exactly on a
4 KB boundary, stalls on every channel, W in the same cycle as its AW, read
and write errors, ``pslverr``, both interrupts, resets with reads or writes
outstanding and the read count reaching MAX_READS.

Test runner
-----------

``dv/run_tests.py`` runs the tests of a list (``dv/tests/ci.txt`` by default,
one name a line, ``#`` starts a comment). A name is a scenario of
dv/tests/cases/ or ``unit/<unit>`` for every build of a unit testbench
(``unit/<unit>:<i>`` for one build). A case name followed by ``seed=N`` runs
that case at seed N as the test ``<case>:seedN``. For each test it:

#. generates the case into build/cases/<case>/ with gen_case.py, or runs the
   ``pre`` commands of the unit's unit.json with ``CASE_DIR`` set, or copies
   the case's folder from ``--inputs`` when it is there,
#. compiles each distinct build once into build/sim/<build>/ (skipped when
   the sources and options are unchanged),
#. runs the simulation with the case's plusargs and a fixed seed,
#. runs the ``measure`` list of config.json through targets.py.

Compiles and runs share one queue. The build of the costliest case compiles
first, and each test runs as soon as its build is ready, the costliest first.
Under ``make ci`` every step takes a job slot from make's jobserver.

It prints one line per test and ends with ``N passed, N failed``. A test
listed in dv/tests/known_failing.txt still runs and is reported as a known
failure, which does not fail the run.

==================== ====================================================================
Option               Meaning
==================== ====================================================================
``--sim NAME``       simulator; the default comes from ``SIM`` or the default recipe in
                     tools/
``--list FILE``      test list
``--jobs N``         parallel compiles and runs (default: the number of cores)
``--keep``           keep the case folders of passing tests
``--seed N``         simulator seed and seed of the HDR case builder's draws (default 1)
``--rtl FILE``       file list of the design (default rtl/stn_top.f)
``--tb FILE``        file list of the top-level testbench (default dv/tb/tb.f)
``--cases DIR``      folder for the case folders (default build/cases)
``--prepare-only``   prepare the case folders into ``--cases`` and stop; a folder whose
                     preparation failed is removed
``--inputs DIR``     copy each case folder from DIR, made by ``--prepare-only`` at the same
                     ``--seed``, where it is there
``PATTERN``          run only tests whose name contains or matches a pattern
==================== ====================================================================

Verilator builds use ``--binary --assert --timing --x-initial unique`` and run
with ``+verilator+rand+reset+2``, so every flop starts random. The other
simulator starts the DUT in a random two-state image. A top-level test passes
when the simulator exits with zero, prints ``TEST PASSED`` and no error or
assertion message, and its measurements meet their targets. A unit test
passes when it ends with ``N passed, 0 failed`` and N is above zero.

Test plan
---------

Every top-level test runs the scoreboard, the memory check and all
checkers, so the protocol rules are covered by every row below.

====================================================== =====================================
Behaviour                                              Tests
====================================================== =====================================
pass-through framing, spatial filter and blend,        smoke_small, multi_frame_motion
bit exact over several frames
random memory latency, write stalls, sink backpressure multi_frame_motion, slow_input,
                                                       sof_snapshot_wait
input blanking between beats and rows                  slow_input, multi_frame_motion
motion vectors at frame edges and corners,             edge_vectors
dx = ±4 at the first and last block columns
smallest frames, partial blocks, W = 4 mod 8           small_frames
register snapshot, writes during a frame               reg_write_mid_frame, sof_snapshot_wait
GEOMETRY written while a frame's start beat waits at   geometry_held_start,
the port behind the previous frame's last row, with    geometry_held_missing_sof
and without ``tuser``
frame start waiting for a free context                 sof_snapshot_wait
SCENE_CUT for exactly one frame                        scene_cut_mid
SCENE_CUT written one edge before, in and after the    scene_cut_snapshot
snapshot copy, and in the presentation cycle
W1C of IRQ_STATUS in the cycle the bit is raised,      irq_done_w1c_collision,
FRAME_DONE and ERROR                                   irq_error_w1c_collision
reconfiguration flush (phase, geometry, base address)  bayer_phase_change, geometry_change,
                                                       base_address_change
flush just after the last fetched reference entry,     flush_ref_in_flight
read latency fixed at 240 clocks
the same under random memory timing, spatial-only      flush_spec_hang
frames that read their reference, a source pause,
no read outstanding after the last frame
the same after a dropped frame, for a new Bayer        flush_after_drop
phase and a new width
bursts split at 4 KB boundaries                        base_address_change, build_width8192
read error, poisoned block rows, REF_POISONED          read_error_mid_frame
write error, bad rows of the next frame                write_error, bad_rows_per_row
status and statistics read at random times in frames   throughput_target_reg_reads,
                                                       read_error_reg_reads, write_error_reg_reads
short line, flag footprint rows r − 4 to r + 4         short_line, flagged_row_footprint,
                                                       bad_rows_per_row
long line, discard up to ``tlast`` or ``tuser``        long_line, long_line_last_row,
                                                       long_line_discards
missing start of frame                                 missing_sof, reset_mid_frame_source_running
frame without ``tuser`` keeps its geometry when        missing_sof_geometry_write
GEOMETRY is written during it
early start of frame                                   early_sof
illegal geometry dropped, CONFIG_ERR                   illegal_geometry_twice, build_width256
statistics, mean SAD without a search                  stats_first_frame, every check_results
reset during a frame with the source running           reset_mid_frame_source_running
reset with reads and writes outstanding,               reset_mid_traffic
APB access and beat in the first cycle after reset
throughput, no input stall at full rate                throughput_target,
                                                       throughput_target_reg_reads
line delay of 10 rows at full rate                     throughput_target, every well-formed case
noise variance of a static scene                       variance_target
accuracy against the floating-point model              accuracy_target
the same with a motion table that ends at 25, 8 scenes accuracy_target_motion_tail
the same over 48 scenes with per-pixel texture and     accuracy_target_motion_tail_scenes
NOISE knots raised at random
motion search finds the true vector                    motion_target
PIXELS_PER_CLOCK 2                                     build_ppc2
MAX_WIDTH 256 and 8192                                 build_width256, build_width8192
MAX_READS 2 and 16                                     build_reads2, build_reads16
SEARCH_RANGE 1 and 3                                   build_range1, build_range3
unit behaviour of stn_snr, stn_me, stn_band, stn_refrd unit/snr, unit/me, unit/band, unit/refrd
====================================================== =====================================

The interrupt outputs are checked against their enables at the ports, and
their rises time the W1C collision tests. IRQ_STATUS itself is covered by the
register reads of the scenarios.

The collision and snapshot tests place their writes as follows. The SCENE_CUT
write of scene_cut_snapshot completes at P − 1, P + 1, P + 2 and P, where P
is the first presentation of the frame's first beat and the snapshot is
copied at P + 1. The first cuts its own frame, the next two cut the following
frame (at P + 1 the write wins over the self-clear), and the last may do
either, so it comes last and its two outcomes are alternatives. The W1C sweeps
have no exact raising edge to aim at, so each point is a frame of its own and
the write moves one edge per frame: from 30 to 100 edges after the last
output beat for FRAME_DONE, with a write channel of fixed latency so the
distance barely moves, and from −2 to 20 edges after the presentation of the
tlast beat of a short row for ERROR.

Unit testbenches
----------------

Four units, the shared ingress and the interpolation cell are also tested alone, the units with stand-ins for its neighbours that
follow the row-flow rules of the design specification. A testbench drives its
inputs on the falling clock edge and samples on the rising edge, and every
driver thread has its own random stream seeded by ``+seed``, so a run repeats
exactly on both simulators. Each testbench counts its checks, reports every
mismatch as an error, stops on a cycle watchdog (``+watchdog``, cycles without
a transfer) and closes with the line ``N passed, N failed``. Under Verilator a
mismatch is printed as an error line and the run is failed once at the end,
because Verilator stops at the first ``$error``.

========= ============================================ ================================ ===========================
Unit      Stimulus                                     Expected values                  Builds
========= ============================================ ================================ ===========================
stn_snr   model windows, two contexts interleaved      model (``unit_vectors.py snr``)  P 4, P 2
stn_me    model frames as current and reference pairs  model (``unit_vectors.py me``)   R 2, R 1, R 3, P 2
stn_band  random frames 16, 20, 64 by 8, 10, 24        own computation in the bench     P 4, P 2, R 1, R 3
stn_refrd random frames up to 4096 wide, AXI errors    own computation in the bench     MAX_READS 2, 8, 16, P 2, ADDR_WIDTH 40
lut       random tables and tables of alternating      own computation in the bench     default, 8-bit knots, 33
interp    extremes, random indices, knot starts and                                     signed knots, EXTEND 1
          the ends of the index range
ingress   frame ends around a frame's last beat, then  own computation in the bench     P 4, P 2, each at PIXEL_W
          160 random frames with malformed rows and                                     12 and 16
          frame ends at random clocks
========= ============================================ ================================ ===========================

The builds and the vector generation are in ``dv/unit/<unit>/unit.json``, and
``python3 dv/run_tests.py unit/band`` runs one unit in all its builds. The
interpolation cell's bench is ``unit/lut_interp``. Its third build is the
tone mapper's T table (33 signed 18-bit knots, 16-bit index, 11-bit
fraction), and its fourth the detail remap (17 unsigned 16-bit knots, 10-bit
fraction, EXTEND 1, with a 24-bit output so that the extended values are
compared whole).

stn_snr
~~~~~~~

- Each context of the vector file goes into one slot of ``regs_cfg``, two at
  a time, and the windows of both are issued in a random interleave with
  ``SIDE_CTX`` naming the slot and the other side bits random.
- Windows come back to back and with gaps, and the data and side inputs are
  random while ``band_win_valid`` is low.
- ``snr_valid`` must be high exactly ``SNR_LAT`` cycles after each window and
  at no other time, with the model's pixels and the window's side word.

stn_me
~~~~~~

Every frame of the vector file is driven three times after a flush: once with
REF_PRESENT clear, then twice with its reference, so two referenced frames
follow each other through one reference proxy count.

- Current pairs honour ``me_cp_done`` and come at most one entry every four
  cycles, as the ingress writes them. Reference pairs honour ``me_rp_done``,
  may come every cycle, and a reference row is sent only after the previous
  frame has sent the current row five proxy rows below it.
- The vectors of a block row are read twice through ``band_vec_raddr`` once
  ``me_vec_rows`` shows it, then released after a random delay, sometimes a
  long one.
- Checked: every vector and poisoned bit (all zero without a reference), the
  counted SADs in block order with their context, one to n poison pulses for
  n poisoned block rows, ``me_vec_rows`` never more than two block rows ahead
  of ``band_vec_done``, and ``me_rp_done`` cleared two cycles after
  ``regs_flush``.

stn_band
~~~~~~~~

The bench keeps every current and reference image and computes each window,
pair and MC pixel itself. A run has four to six segments of two or three
frames of one geometry, the first frame of a segment without a reference and
a flush between segments.

- The reference fill behaves as the fetch does: a row starts only with a free
  ring row, row q of a frame's reference only after the previous frame has
  issued output row q, and before a flush some rows of a frame that never
  comes are filled, sometimes stopping inside a row.
- The motion-search stand-in releases proxy rows and writes vectors in the
  order of the search, waits for the reference rows q + R, and gives legal
  random vectors, mostly dx = +4 or the largest legal value in the first
  column and dx = −4 or the smallest in the last, and dy changing from block
  to block.
- Checked on every beat: the 5 x (P + 8) window with mirroring, the MC
  pixels at the block's vector, the flag over rows r − 4 to r + 4, the
  poisoned bit, context, sof, eol and eof, ``tnr_credit`` high, the line delay
  and the vectors written. Pairs are checked against both images, with their
  credits. ``band_ref_released`` never passes the rows whose last output row
  was issued and reaches it before each flush and at the end.

stn_refrd
~~~~~~~~~

The bench plays the AXI slave (random address acceptance and latency, 1 in
300 beats answered SLVERR or DECERR with random data), the writer (rows
completing one by one, bad bits from a table, a buffer switching to a new
frame only after the reads of its previous reference), the band (random
``band_fill_ready``, rows released in order after their frame has started,
with slow phases) and the register file (frame starts, spec stop and flush on
every reconfiguration).

- Every read: INCR, 16-byte beats, cache 0011, at most 16 beats, inside one
  4 KB page and one row, at the next address of the row being read, with at
  most MAX_READS outstanding and ``rd_busy`` high while one is presented or
  outstanding.
- A row is read only after its writes completed, with a free ring row and
  after its bad bit was answered. Before its frame has started, a job reads
  only its first 2·RPROXY_ROWS rows. A bad-bit query must be held until its
  answer.
- Fill entries are unpacked from the packed row, zero past W and over error
  beats, with eol and the poison of the bad bit and the error beats.
- After a flush only rows of new jobs arrive. At half of the
  reconfigurations the band holds the fill once the earlier frames have
  closed, and ``rd_busy`` must still fall.

stn_ingress
~~~~~~~~~~~

The bench drives the ingress ports alone and plays the register file: it
answers each frame-start request one to four clocks after it rises, with a
grant, a drop or a skip, and it drives ``regs_frame_end``. ``band_ready`` is
random, but high whenever the output holds a beat of an open row, and
``stn_ingress_chk`` is bound as in the block benches. The reference follows
the ingress rules of the interface specification (Pixel streams, Malformed
input) and of the HDR merge design specification (Ingress pairing controls).
It works from the port events only: input transfers, answers, frame ends and
the clock in which each beat enters the output register, which is the clock
before the beat is first presented, because the output is registered.

- Directed cases come first. The input beat that gives the frame's last
  output beat is held back until the ingress has drained, so it leaves a
  fixed number of clocks after its transfer. A first frame measures that
  delay, and then ``regs_frame_end`` is placed two and one clocks before the
  last beat leaves, in its clock, and one and two clocks after. This is done
  for a full last row and for a short one, whose last beat is padding.
- 160 random frames follow in batches of ten, each batch with new geometries
  of both contexts (16 to 64 pixels by 8 to 12 rows), input gaps and 0 or
  30 % refusals at row starts. Frames have short rows, long rows (some
  without ``tlast``, ended by the next frame's ``tuser``), no ``tuser``, or
  are cut short by the next frame. Up to 10 % of ``tuser`` requests are
  dropped and as many skipped.
- In 45 % of the whole frames a frame end is armed after the frame's answer
  and sent after a random delay of up to 1.5 frame times, so it cuts the
  frame or pads a whole frame after it.
- Checked on every output beat: data, context, sof, eol, eof, the row flag
  on eol and ``ing_pad``. Checked at the end: the sequence of contexts of
  each ``ing_err`` bit, the number of ``ing_cfg_err`` pulses, the
  ``ing_sof_missing`` of every answered request, that every input beat and
  answer was used, and that both directed frame ends in the last beat's clock
  met it.

The measured delay from the held beat's transfer to the clock in which the
last beat is loaded is one clock for a full row, and five (P = 4) or nine
(P = 2) clocks for the short row, whose tlast beat is followed by four or
eight padded beats. The bench counts a frame end whose clock equals the
reference's clock of the frame's last beat, and it fails when either
directed case in that clock misses it. Both meet it in all four builds, and
the RTL leaves the frame complete, starts the input-side discard and sends
no frame of zeros. The coverage run of ``unit/ingress`` alone
(``python3 dv/coverage/run_coverage.py unit/ingress``) reaches every line
(242) and branch (100) of ``stn_ingress.v``. It reports the other groups as
not built, which is expected for a run of one test.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A beat leaves the ingress in the clock in which it is loaded into the
  output register. A frame end acts after that clock's beat: the beat is
  kept as it would be without the frame end, and the frame end pads what
  follows. A frame end one clock before the last beat leaves therefore turns
  that beat into padding, and one clock after it opens a frame of zeros.
- The bench places a random frame end only while no request is pending or
  being answered and every grant has opened its frame, so it never meets a
  grant or a pending request, whose handling the specification leaves to the
  pairing logic.
- Drops and skips are answered only to requests with ``tuser``, because the
  specification does not say whether a dropped or skipped frame without
  ``tuser`` raises MISSING_SOF.
- ``ing_err`` pulses are compared in order per bit, not by clock.
- Window pixel (a, b) sits at bits [12(a(P + 8) + b) +: 12], row-major. The
  model's unit vectors use the same layout.
- The row bit of ``band_vec_raddr`` is the block row count modulo 2, counted
  across frames like ``me_vec_rows``.
- A pixel split across an error beat and a good beat may read with only its
  bits in the bad beat zeroed or as zero. No output depends on it, because
  such a row poisons every block row that could use it.
- Spec stop is checked when the row's bad bit is queried, with two cycles of
  slack, because a row may wait in the read queue after it was started.
- The stand-ins keep ``rd_fill_valid`` and ``band_fill_ready`` low in the
  flush cycle, and the band bench leaves four to eight cycles between the last
  fill and the flush, so no transfer meets the flush.
- ``tnr_credit`` must be high in the cycle a window beat is issued.

Coverage
--------

Line and branch coverage of the RTL is measured with Verilator over the CI
test list. ``dv/coverage/run_coverage.py`` runs every test of
``dv/tests/ci.txt`` through the test runner with the recipe
``dv/coverage/verilator_cov.json`` (``--coverage-line --coverage-user``),
gives each run its own coverage file, merges the files of the passing runs
with ``verilator_coverage`` and writes ``build/coverage/summary.txt`` and an
annotated copy of the sources. Builds go to ``build/cov/``. The Verilator
runtime files come out the same in every build, so their compiles go through
ccache (``dv/coverage/runtime_cache.sh``, cache in ``build/cov/ccache``) and
only the first build of a run compiles them.

- Only files under ``rtl/`` are counted.
- A line is covered when a block containing it ran.
- A branch is one outcome of an ``if``, a ``case`` item or a ``?:`` operator.
- Points are summed over instances, builds and tests, so a module counts once
  whatever its number of instances.
- A failed run adds nothing.

Files are measured in groups. A file that only one block's file list names
(``rtl/stn_top.f``, ``rtl/stn_dm_top.f``, ``rtl/stn_hdr_top.f`` or
``rtl/stn_ltm_top.f``) belongs to that block, and a file that two or more lists name (the ingress, the ring and
FIFO cells and the arithmetic cells) to the common group, which is measured
once over every test that builds it. The run fails when a test fails, when a
group is below 90 % of its lines or branches, when an exclusion is stale or
when a cover property of the checkers was never hit.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line as
``file:line`` or ``file:first-last``, the text of the first line in quotes
and the reason. The quoted text places the entry, so it follows edits that
move lines. An entry whose text is gone is reported stale and must be
updated. We exclude only points that no legal build or stimulus can reach,
such as unused state encodings and the one-pixel-per-clock arm of a
``PIXELS_PER_CLOCK`` select.

Line coverage makes Verilator report MULTIDRIVEN on a function of the band
fetch and UNOPTFLAT on a generate loop of the window builder, which the plain
build does not report. The coverage recipe waives both, because lint runs on
the plain build.

The builds of the block-level cases are compiled at ``-O1`` and those of the
unit testbenches at ``-O0``. A unit testbench runs for seconds, so its compile
dominates and ``-O0`` compiles fastest. A case runs for minutes: the tone
mapper's default build took 121 CPU seconds to compile at ``-O1`` against 78 at
``-O0``, and ltm_long_stalls then ran in 132 s instead of 836 s. At ``-Os`` the
same build took 200 s to compile and the case 100 s to run. The coverage file of
ltm_long_stalls is byte for byte the same at all three levels.

``--commit REV`` measures a commit exported to ``build/cov/src`` instead of
the working tree, and ``--report-only`` redoes the merge and the summary.

Results of ``make coverage`` in the clean-clone run of ``.ci/run`` on commit
dd9f04b, with all 259 coverage runs of the four blocks passing and all 172
cover properties and covergroup bins of the checkers hit:

=========== ==================== ================
Group       Lines                Branches
=========== ==================== ================
stn_top     1505/1509 (99.7 %)   619/623 (99.4 %)
demosaic    453/453 (100 %)      193/193 (100 %)
HDR merge   569/569 (100 %)      220/220 (100 %)
tone mapper 1440/1440 (100 %)    576/576 (100 %)
common      751/751 (100 %)      381/381 (100 %)
=========== ==================== ================

On commit d701549, counted as before the groups, with its shared files and
over its own tests only, stn_top reached 1960/1964 lines (99.8 %) and
881/888 branches (99.2 %). Five exclusions fall in stn_top's own files, the
reciprocal table's in the common group and two in the tone mapper's log2
and exp2 tables.

Two ingress branches that no test reached are closed. A cycle without a beat
while a long line is discarded is reached by the last frame of
long_line_discards, whose source sends at half rate. A granted first beat
waiting for the output register cannot happen, so the branch is removed. With
no open frame the register holds at most a frame's last beat, never the first
beat of a row (a legal row has four beats or more), and every consumer keeps
``band_ready`` high from a row's first beat to its last (the band's and the
rings' ready is high while a row is open). ``stn_ingress_chk`` asserts both
the consumer's rule (a_ready_in_row) and that a granted frame start finds the
output free (a_granted_start_free), in the benches of all three blocks.
A pairing frame end in the clock of a frame's last beat, which no HDR case
can time, is reached by the ingress testbench (see stn_ingress under Unit
testbenches).

The stn_top points never reached are the REF_BASE0_HI and REF_BASE1_HI
registers at ``ADDR_WIDTH`` 32. Accesses of both in a top-level
``ADDR_WIDTH`` 40 build would close them. The HDR merge's misses are listed
in its verification notes.

Gate level and equivalence
--------------------------

A netlist of stn_top is checked in three ways: the equivalence checker proves
it equal to the RTL at the same build parameters, the simulator runs
smoke_small on it, and a second run of that test checks that no control
output is unknown after reset. The netlist is simulated in four states with
every flop unknown at time 0, with the ASAP7 cell models and without timing
(specify blocks off), and the fakeram macros use the models of dv/macros.

Equivalence
~~~~~~~~~~~

``make lec`` compares ``LEC_NETLIST`` (the synthesized default build by
default) with the RTL at the parameters of the shipped build ``LEC_BUILD``.
The reference is written from the RTL by the synthesis tool, with the fakeram
macros as boxes. The netlist is copied without tap, filler and decap cells,
and its ports must match the RTL's by name, direction and width, so a netlist
with renamed or split ports fails before the proof starts. The macros are
compared at their pins.

The claim is that every power-up state of the netlist behaves as some
power-up state of the RTL, cycle by cycle at every output, with registers
free to be merged, duplicated or inverted. An unknown value of the RTL may be
either value, and the netlist must agree for both. ``LEC_MODE=reset`` instead holds ``rst_n`` low for a clock in both designs
and compares from there. Only a proof passes. A
difference, an undecided run or a run past its time budget
(``LEC_WALL``, 5,400 s by default) fails the target. The synthesis run writes
its inner stages beside the netlist, and the check reads them as hints. A
routed netlist is checked with the stages of the synthesis run that produced
it.

Where one proof of the whole netlist is too slow, ``make syn-units`` builds
the default build with its eight units kept whole (their ports as in the
RTL), and ``make lec-units`` proves each unit on its own and then the logic
around them with the units as boxes on both sides. This proves that
netlist, which is a different netlist from that of ``make synth``.

The proof runs bottom-up where a unit is itself too large for one job. The
tap, normalization and lane modules of stn_snr and the lane of stn_tnr are
kept whole as well. Each is proved against its RTL module first, then the
module that holds them is proved with them as boxes on both sides (the taps
and the normalization in a lane of stn_snr, the lanes in stn_snr and in
stn_tnr). Synthesis builds each place of a kept module where it stands and
writes places that come out unlike as variants of the module (the 25 taps
of a lane are 25 variants). Every variant is proved against the one RTL
module, so the variants of a box are taken as the box above it.

Gate-level test
~~~~~~~~~~~~~~~

``make gls`` runs smoke_small through the test runner with the netlist's file
list and the testbench list dv/gls/tb_gates.f. The testbench is the top-level
one with ``STN_GATE_LEVEL`` defined, which instantiates stn_top without
parameters. The unit checkers, the flush checker and the vector monitor reach
into RTL modules and are left out. The port checker stn_top_chk is bound to
tb_top instead, whose nets carry the port names. The scoreboard compares every output beat,
and the memory check compares the final reference buffers, against the
reference model as in the RTL tests.

X start
~~~~~~~

``make xstart`` runs the same test with dv/gls/stn_xstart_chk.sv bound to
tb_top. From the first rising edge after ``rst_n`` rises to the end of the
test, an assertion per output fails on any x or z in the value sampled before
the edge. The checked outputs are ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tuser``, ``m_axis_tlast``, ``pready``, ``pslverr``,
``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_wlast``, ``m_axi_bready``, ``irq_frame_done`` and ``irq_error``. The
checker prints the number of checked cycles at the end, and the target fails
if that line is missing or the count is zero.

Results
~~~~~~~

Run on the default build, on 8 cores shared with other jobs. The ``units``
rows come from one run of ``make pnr`` on the RTL of commit 3223476, which
differs from the current RTL only in where the width of a beat of filtered
pixels is declared. The flat synthesized netlist of ``make synth`` (370,910
cells) and its two tests are of the release RTL before the ingress change.
The flat ``default`` layout and the flat proof are from the RTL before the
spatial filter was split and were not repeated.

=============================== ======================================== ============================
Check                           Result                                   Measured by
=============================== ======================================== ============================
smoke_small, routed ``units``   passed                                   ``make pnr`` (``pnr-gls``)
control outputs known after     passed on the routed ``units`` netlist:  ``make pnr`` (``pnr-gls``)
reset                           2,349 cycles checked, none unknown
routed ``units`` against its    proved, 34 s                             ``pnr-lec-routed``
synthesized netlist
stn_snr_tap                     25 variants, each proved in 2 to 12 s    ``pnr-lec-rtl``
stn_snr_norm                    proved, 7 s                              ``pnr-lec-rtl``
stn_snr_pixel, taps and         proved, 12 s                             ``pnr-lec-rtl``
normalization as boxes
stn_snr, lanes as boxes         proved, 6 s                              ``pnr-lec-rtl``
stn_tnr_lane                    4 variants, each proved in 182 to 210 s  ``pnr-lec-rtl``
stn_tnr, lanes as boxes         proved, 4 s                              ``pnr-lec-rtl``
stn_regs                        proved, 12 s                             ``pnr-lec-rtl``
stn_ingress                     proved, 2 s                              ``pnr-lec-rtl``
stn_refrd                       proved, 2 s                              ``pnr-lec-rtl``
stn_wr                          proved, 14 s                             ``pnr-lec-rtl``
stn_me                          proved, 34 s                             ``pnr-lec-rtl``
stn_band                        proved, 43 s                             ``pnr-lec-rtl``
logic around the units          proved, 1 s                              ``pnr-lec-rtl``
smoke_small, synthesized flat   passed                                   ``make gls``
control outputs known after     passed on the flat synthesized netlist:  ``make xstart``
reset                           2,349 cycles checked, none unknown
smoke_small, routed ``default`` passed (earlier RTL)                     ``make pnr``, default layout
control outputs known after     passed on the routed ``default``         ``make pnr``, default layout
reset                           netlist, 2,349 cycles (earlier RTL)
routed ``default`` against its  proved, 37 s (earlier RTL)               ``pnr-lec-routed``
synthesized netlist
whole flat synthesized netlist  not proved: undecided (exit 2) after     ``make lec``
                                3,293 s (earlier RTL)
=============================== ======================================== ============================

The unit proofs ran on the synthesized netlist of the ``units`` layout.
Every job ended with exit 0, so the routed ``units`` netlist is proved
equal to the RTL through its synthesized netlist. The jobs of the units run
without hints, because the stages of a synthesis with kept modules are of
the whole design.

stn_snr as one job was undecided after 2,540 s on the earlier RTL, with 803
registers left without a partner (and after 2,463 s and 2,538 s in two
attempts before that). A synthesis of that stn_snr alone made 548 register
bits constant, starting with the distance registers of the center tap, whose
distance is always zero, while the reference keeps them. Split into kept
modules, the center tap keeps its registers (nothing passes the ports of a
kept module), no context chain repeats a bit of the sideband delay, and
each job is small. stn_tnr proved in 206 s as one job with the
earlier ratio cell, and with the two-stage cell it was still open after 20
minutes on the shared machine, when it was stopped. Its lanes are now kept
and proved on their own as well.

The router adds ports to the kept units of the routed netlist where it
buffers a net across their boundary, so the units of the routed netlist are
not compared with the RTL directly.

X start found three outputs unknown after reset in an earlier RTL:
``m_axis_tuser`` and ``m_axis_tlast``, read from the head of the output FIFO
of stn_tnr, and ``m_axi_wlast``, which compares the beat count with the head
of the burst length FIFO of stn_wr. Neither FIFO's storage is reset. The
three outputs are now held low while their valid is low, and the check
passes.
