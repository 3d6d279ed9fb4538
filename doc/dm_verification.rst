Demosaic verification
=====================

stn_dm_top is tested on its own, with its own testbench, reference models and
cases, in the manner of the Stancha-TNR verification notes. Every expected
value comes from a model written from the Demosaic block interface and the
Demosaic design specification, never from the RTL.

Reference models
----------------

The bit-exact model follows the Arithmetic section of the design
specification. It computes every stage of a frame at once as arrays: green in
eighths with its decision per R and B site, Cr and Cb in quarters with the
diagonal decision, and the chroma filter with the reciprocal table, ratio
index and rounding of the shared cells. Its ports-level class DmModel takes
the register writes, input beats and resets in the order the driver issues
them. The ingress rules (frame starts, short and long lines, missing and early
starts, dropped frames) are inherited from the stn_top model. It returns the
output beats, the register values and, per frame, the input, output, row flags
and both decision planes.

The floating-point model computes the same frame in float64 with SciPy
(``mirror`` mode). It takes the mosaic, the frame context and two planes from
the bit-exact model: the green decision (horizontal, vertical or mean) and the
diagonal decision of the red and blue stage. The reason is review finding D3.
The diagonal gradients use rounded G, so a model with its own decisions can
choose one diagonal where the block averages both and move B by tens of DN.
With the decisions shared, the target measures only what the fixed-point
arithmetic costs.

============================== ================================================================
File                           Contents
============================== ================================================================
dv/model/stn_dm_model.py       bit-exact arithmetic, registers and the ports-level model
dv/model/stn_dm_float.py       floating-point demosaic with the bit-exact model's decisions
dv/model/dm_scenario.py        scenario builder, register profiles, scenes and case writer
dv/model/dm_targets.py         CPSNR, chroma noise, accuracy and input stall measurements
dv/model/dm_selftest.py        hand-worked checks and a pixel-by-pixel scalar model
dv/model/dm_color_vectors.py   row vectors of stn_dm_green and stn_dm_rb, own formulas
dv/model/dm_chroma_vectors.py  frames of chroma windows and RGB beats of stn_dm_chroma
dv/tests/cases/dm_*.py         one scenario per test
============================== ================================================================

The self-test works through the green and diagonal decisions at the
threshold, mirroring at all four corners, clamps and rounding, the chroma
ratio, range weight and signed mean, the register masks and the ingress. It
compares random frames in every phase against a scalar model written pixel by
pixel from the formulas, and checks that the float model returns G8 / 8
exactly under shared decisions. ``python3 dv/model/dm_selftest.py`` reports
93 passed, 0 failed.

The two unit vector generators do not import the bit-exact model.
dm_color_vectors.py carries its own green and red-blue formulas, and
dm_chroma_vectors.py takes only the reciprocal table and NORM from the
stn_top model.

Stimulus
--------

A case is generated with::

    python3 dv/model/dm_scenario.py <scenario> --out build/cases/<scenario>

The format is that of stn_top, except as follows.

- config.json names ``"block": "dm"`` and a build of three parameters
  (PIXELS_PER_CLOCK, MAX_WIDTH, MAX_HEIGHT). The runner sends every case
  whose name starts with ``dm_`` to the demosaic testbench and file lists.
- Expected beats in expect.txt are 36P bits wide, R, G and B per pixel.
- There is no memory port, so there is no mem_expect.txt or vectors.txt. A
  ``Q`` line fails the test.
- ``X n 1`` keeps the source's next beat on the bus through the reset. The
  generator refuses a snapshot register write that would race that beat.
- A ``W`` line may carry a fourth word, the ``pstrb`` of the write. Without
  it every lane is written, as in stn_top.
- A timed write of a shadowed register must be timed on an input beat
  (``PRES`` or ``ACC``). One write of uncertain effect per case is modelled
  both ways, as in stn_top.
- ``S period`` paces the sink, which then takes one beat and holds
  ``m_axis_tready`` low for period − 1 clocks. ``S period offset`` makes the
  change offset clocks after the next beat is presented, and period 0 gives
  the sink back its random stalls.
- ``P offset addr data`` is a write that completes offset clocks after the
  next beat is presented, while that beat still waits at the port. The model
  puts it ahead of the beat, because a write that completes no later than a
  start beat's acceptance is in that frame's snapshot. The testbench fails
  the case if the beat is accepted first.
- model_frames.npz holds per frame the input, the output, the row flags, the
  green and diagonal decisions and, where the scenario gives it, the true RGB
  of the scene.

Testbench
---------

``tb_dm_top`` (dv/tb/tb_dm.f) shares the driver, source, APB master, sink,
scoreboard and watchdog with the top-level testbench through
stn_tb_common.svh. Only the DUT, the background read set and the end of test
are its own, with the sink pacing and held-beat writes of stn_tb_pace.svh.

================== =====================================================================
Part               Role
================== =====================================================================
driver             runs stim.txt line by line, including ``X n 1`` and timed accesses
stream source      presents one beat per ``B`` command until it is accepted
APB master         plain and timed accesses, partial ``pstrb`` writes, background reads
                   of the nine status registers
output sink        random ``m_axis_tready`` from ``sink_stall_pct`` or one beat per ``S``
                   period, holds a frame's last beat for an access timed before its
                   acceptance, writes out_beats.txt
scoreboard         compares every output beat in order with expect.txt
input stall count  cycles with ``s_axis_tvalid`` high and ``s_axis_tready`` low after the
                   first beat, written to ready_drop.txt
watchdog           fails after ``watchdog`` cycles without a transfer, ``max_cycles`` caps
                   the run
checkers           bound by the stn_dm_*_bind.sv files (below)
================== =====================================================================

A timed access completes at the rising edge ``event + offset``, and a read
returns the ``prdata`` of the access cycle that ends at that edge. An access
on ``OEND`` with an offset below 2 has to start before the frame ends. The
sink therefore lowers ``m_axis_tready`` two beats before the frame's last
beat, and once that beat is valid it chooses the edge at which to accept it
and starts the access in time. The scoreboard fails the case if the beat is
accepted at any other edge.

Background reads check only invariants (the ID, no ``pslverr``, no bit
outside its field, at most two open frames, sticky bits and FRAME_COUNT
never falling). dm_background_reads runs them every 4 to 40 clocks through
the throughput target's stream.

Checkers
--------

==================== =============================== ================================================
Checker              Property                        Checks
==================== =============================== ================================================
stn_dm_top_chk       a_quiet_in_reset,               no ready, valid or interrupt in reset,
                     a_pready_after_reset            ``pready`` high in the first cycle after it
\                    a_framing_low                   ``m_axis_tuser`` and ``tlast`` low without valid
\                    a_in_stable, a_out_stable,      stream payloads held until ready, no unknown
                     a_out_known                     value on the stream ports
\                    a_apb_setup, a_apb_wait,        APB phases, ``pready`` in every access, known
                     a_pready, a_apb_known           answer
\                    a_irq_masked                    interrupts only with their IRQ_ENABLE bit
\                    a_out_has_input, a_out_sof,     each legal input frame gives one output frame
                     a_out_eol                       of its snapshot's shape, in order
\                    a_snapshot_placed,              every frame-start request belongs to a beat
                     a_start_requested               that opens a frame, and every such beat is
                                                     requested
stn_dm_regs_chk      a_ack_req, a_ack_pulse,         frame-start handshake and drop
                     a_drop_ack
\                    a_turn, a_grant_free,           contexts granted in turn and only when free,
                     a_close_open, a_ctx_stable      closed only when open, held while open
\                    a_pready_reset,                 APB response and interrupts in reset
                     a_slverr_access, a_irq_reset
stn_dm_ring_chk,     a_one_access, a_read_complete   one access per row RAM, reads of complete rows
stn_dm_ring_port_chk
\                    a_held, a_occupancy,            rows held within the ring, ``ring_free`` and
                     a_open_rows, a_free_level,      allocation consistent, no write to a row never
                     a_alloc_free, a_full,           allocated
                     a_write_allocated
\                    a_alloc_dst_free,               a row read starts only with a free row in the
                     a_issue_ready                   next ring, a beat only with ``dst_ready``
\                    a_valid_after_issue,            read latency of DM_RING_RD_LAT, window framing
                     a_read_latency,
                     a_window_framing
stn_dm_color_chk     a_row_gapless, a_row_start      rows enter green and red-blue without gaps
\                    a_out_follows, a_out_caused,    fixed latency, sideband carried with the data,
                     a_side_delay, a_framing_idle    framing low when idle
\                    a_stat_valid, a_stat_exclusive  a site counts as horizontal or vertical, never
                                                     both
stn_stream_out_chk   a_issue_credit, a_credit_level, per-beat credit, no FIFO overflow or
                     a_no_overflow, a_no_underflow,  underflow, free + filled + in flight equals
                     a_reserved_bound, a_accounting  the depth
\                    a_fifo_order, a_frame_done,     beats leave in filter order, frame done and row
                     a_row_flags, a_tvalid_held      flags on an accepted last beat
stn_dm_ram_chk       a_one_access, a_addr_range,     every RAM wrapper of the build: one defined
                     a_wdata_known                   access per clock, address in range
==================== =============================== ================================================

stn_dm_top_chk follows the ingress from the ports through its instance of
stn_in_frames_chk, a block that the tone mapper's port checker uses as well.
It keeps the accepted beats in a copy of the input buffer and places them in
frames in order. A beat that opens a frame waits there for the frame's
snapshot, which is the GEOMETRY value of the checker's own register copy in
the first cycle of the ingress's frame-start request (``ing_sof_req``,
connected by the bind). A write that completes before that cycle is
therefore in the snapshot, as the interface specifies (Frames). The frame is
then dropped or gives one output frame of that shape. The tracker holds the
assertions on the output frames' shape and on the frame-start requests
(a_out_has_input, a_out_sof, a_out_eol, a_snapshot_placed,
a_start_requested) for both blocks. The netlist testbench binds the checker
to the testbench, so the request is taken from the ingress instance by its
hierarchical name.

The line delay is checked from the row times that tb_dm_top writes to
row_times.txt, the edges of the first and last accepted beat of every input
and output row. The ``line_delay`` measurement of dm_targets.py requires
every output row r to start at least one clock after the last beat of input
row min(r + 7, H − 1) is accepted. In the unstalled flow of dm_line_delay and
dm_line_delay_ppc2 it also requires every interior output row to start
exactly 10·W/P + 61 clocks (P = 4) or 10·W/P + 62 clocks (P = 2) after its
own input row, the figure of the design specification, section Line delay.

Test plan
---------

Every case runs the scoreboard and all checkers, and ends its drains with
``check_results``, which reads STATUS, FRAME_COUNT, FRAME_STATUS, ERR_STATUS,
IRQ_STATUS and the three statistics against the model.

==================================================== =======================================
Behaviour or finding                                 Tests
==================================================== =======================================
RGB output bit exact, framing, chroma filter on      dm_smoke, every case
all four Bayer phases, phase change between frames   dm_phases, dm_accuracy_target
mirrored edges on all four sides                     dm_mirror_edges, dm_small_frames
smallest legal frames, W = 20, H = 10                dm_small_frames, dm_build_ppc2
geometry change between frames without draining      dm_geometry_change
GEOMETRY written while a start beat waits behind a   dm_geometry_held_start,
full input buffer, with and without ``tuser``        dm_geometry_held_missing_sof
frame start waiting for a free context               dm_small_frames, dm_no_blanking
                                                     (a_grant_free)
snapshot, writes inside a frame, writes timed at     dm_reg_write_mid_frame
−2, +1 and +4 edges from the first beat
unmapped reads, read-only registers ignore writes    dm_reg_write_mid_frame
partial ``pstrb`` writes of the shadowed registers,  dm_partial_strobes
CNOISE, CRANGE, IRQ_ENABLE and IRQ_STATUS, frames
with the merged settings
reads at −1, 0, +1 and +2 edges from the             dm_read_at_close
acceptance of a frame's last beat, old values up
to the close edge (+1), new ones from +2
status and statistics reads during full-rate         dm_background_reads
traffic, ready never drops
W1C of IRQ_STATUS in the cycle the bit is raised     dm_irq_done_w1c_collision,
                                                     dm_irq_error_w1c_collision
interrupt masking                                    every case (a_irq_masked)
short line padded and flagged                        dm_short_line
long line, discard to ``tlast`` or ``tuser``         dm_long_line, dm_long_line_last_row
missing start of frame                               dm_missing_sof, dm_reset_mid_traffic
early start of frame, at and inside a row            dm_early_sof
illegal geometry, CONFIG_ERR, no context taken       dm_illegal_geometry_twice,
                                                     dm_build_width256
reset mid traffic, source running through it         dm_reset_mid_traffic
STAT_GREEN_H, STAT_GREEN_V, STAT_FLAGGED             every ``check_results``
downstream backpressure, output FIFO full            dm_ready70, dm_long_stalls, sink
                                                     stalls in seven cases
back-to-back frames with no blanking                 dm_no_blanking, dm_throughput_target
full rate at H ≥ 12 and the longest stage latency    dm_full_rate_limits
line delay, output row r after input row             dm_line_delay, dm_line_delay_ppc2
min(r + 7, H − 1), 10 rows plus 61 or 62 clocks
PIXELS_PER_CLOCK 2, MAX_WIDTH 256 and 8192           dm_build_ppc2, dm_build_width256,
                                                     dm_build_width8192
D1 per-beat output credits                           dm_throughput_target, dm_ready70,
                                                     unit/dm_chroma; a_no_overflow
D2 25-tap chroma filter halves the chroma noise      dm_chroma_target
D3 float model with the bit-exact decisions          dm_accuracy_target, model self-test
D4 small frames slower, full rate from H = 12        dm_small_frames, dm_full_rate_limits,
                                                     dm_build_ppc2
==================================================== =======================================

dm_read_at_close reads each of FRAME_COUNT, FRAME_STATUS, STAT_GREEN_H,
STAT_GREEN_V, STAT_FLAGGED, STATUS and IRQ_STATUS at the four offsets, one
read per 16 x 8 frame, 28 frames in all. The last output beat is accepted at
edge E and the context closes in the next cycle, at edge E + 1. The read
completing at E + 1 is the read in the close cycle and must return the old
values, and the read completing at E + 2 must return the new ones. The
interface specification fixes all four offsets this way, so no read accepts
both values. The old and new values come from the model just before and
after the frame's completion, except STATUS, which is 1 before the close
(one open frame, ingress between frames) and 0 after it. IRQ_STATUS and
ERR_STATUS are cleared before every frame, and every odd frame has a short
row, so every register read changes at the close. The generator refuses a
read whose old and new values are equal.

Targets
-------

Run with ``python3 dv/run_tests.py --list <list>`` on the target cases,
all passing:

==================== ===================== ============================================= ==========
Target               Case                  Figure                                        Limit
==================== ===================== ============================================= ==========
CPSNR over bilinear  dm_cpsnr_target       edges +10.81 dB, steep edges +12.41 dB,       +3.0 dB
                                           zone plate +16.31 dB, texture +7.76 dB        each
saturated edges      dm_saturated_edges    edges +6.49 and +6.28 dB, steep edges +5.71   +3.0 dB
                                           and +5.71 dB                                  each
strong color edges   dm_strong_color_edges edges +9.41 to +9.53 dB, steep edges +9.52    +3.0 dB
                                           to +9.64 dB, four phases each                 each
chroma noise         dm_chroma_target      std R−G 0.423 and B−G 0.450 of the filter     0.5
                                           off
chroma edge          dm_chroma_target      R−G step 10–90 % width 1.72 px on,            +1.0 px
                                           1.79 px off (−0.06 px)
accuracy             dm_accuracy_target    MAE 0.244 DN, max 1.198 DN                    0.5, 2 DN
throughput           dm_throughput_target  0 input stall cycles, 3840 x 64               0
throughput, reads    dm_background_reads   0 input stall cycles, 3840 x 64, 8091 reads   0
full rate limits     dm_full_rate_limits   0 input stall cycles, 160 x 12 at P = 4       0
line delay           dm_line_delay         701 clocks on 32 rows, ≥ 190 past row r + 7   701, ≥ 1
line delay, P = 2    dm_line_delay_ppc2    1342 clocks on 32 rows, ≥ 319 past row r + 7  1342, ≥ 1
==================== ===================== ============================================= ==========

The CPSNR scenes use moderately saturated colors. dm_saturated_edges adds
slanted edges between the saturated primaries red, green, blue and yellow at
3800 and 300 DN, T = 16 and the chroma filter off, two scenes in two phases
each. Before the red-blue stage split disagreeing pairs (design
specification, Red and blue) these edges fell below bilinear, at −3.99 and
−3.96 dB on the edges and −3.11 and −3.14 dB on the steep edges. The split
left the chroma target and the accuracy target unchanged.
dm_strong_color_edges takes the edge scenes of dm_cpsnr_target with each
color's chroma scaled fourfold about its gray level (the mean of R, G and
B), in all four phases. Before the split these scenes gained only +1.44 dB
on the edges and +2.38 dB on the steep edges, averaged over the phases.
They now gain about +9.5 dB and +9.6 dB.

Unit testbenches
----------------

=============== ============================================ ==================== ==========================
Unit test       Stimulus                                     Expected values      Builds
=============== ============================================ ==================== ==========================
unit/dm_ring    random frames, unstalled full-rate frames,   own computation in   P 4 and 2, ROWS 5, 8, 11,
                the widest and smallest frames, a frame of   the bench            MAX_WIDTH 256, 4096, 8192
                4096 rows
unit/dm_color   300 rows each for stn_dm_green and           dm_color_vectors.py  P 4, P 2
                stn_dm_rb: random, extremes, flat, edges,
                stripes, mosaicked color scenes
unit/dm_chroma  60 frames of chroma windows through          dm_chroma_vectors.py P 4, P 2
                stn_dm_chroma and stn_stream_out, six
                context styles, credit pauses around row
                ends
=============== ============================================ ==================== ==========================

All 13 builds passed when run for these notes (129,296 to 498,080 checks per
ring build, 6,767 and 14,812 for dm_color, 4,476 and 9,996 for dm_chroma).

Coverage and mutants
--------------------

``dv/coverage/run_coverage.py`` measures the demosaic's own RTL over the
demosaic cases, and the common cells (the ring cells, the credit FIFO, the
ingress and the arithmetic cells) over every test of the three blocks that
builds them. It fails when a cover property of a checker was never hit. On
commit d701549 the demosaic's own RTL reached 100% of its 460 lines and 196
branches, and the common group 100% of lines and 99.2% of branches, where the
three branches missed are in the ingress and listed in the verification
notes of stn_top and of the HDR merge.

The demosaic has 30 rows in the mutant table, M31 to M60. M31 to M42 were
drawn with the seed name demosaic. M43 to M60 were drawn once with the seed
name demosaic-signoff over the common ring cells, the credit FIFO and the
demosaic units, nine in control logic and nine in data. For the draw, rows in
stn_ring, stn_ring_store and stn_ring_sched belong to the ring unit and are
tested by unit/dm_ring, and rows in stn_credit_fifo belong to the output cell
and are tested by unit/dm_chroma. A draw skips lines that already have a row.

When the row ring moved into the common cells, the lines of M39 to M42 moved
unchanged into rtl/common/stn_ring_sched.v. M39 (formerly in stn_dm_ring) now
points at line 347, and M40 to M42 (formerly in stn_dm_ring_sched) at lines
111, 155 and 228. No row was removed.

We ran all 30 rows with ``dv/mutants/run_mutants.py`` on the committed tree.

=================================== ========================= ====================
Rows                                Test                      Result
=================================== ========================= ====================
M31, M43 to M46, M55, M58           unit/dm_chroma            killed
M32 to M34, M56, M57, M59, M60      unit/dm_color             killed
M35 to M38                          dm_illegal_geometry_twice killed
M39 to M41, M47 to M49, M51, M53    unit/dm_ring              killed
M42, M50, M52, M54                  unit/dm_ring              proved equivalent
=================================== ========================= ====================

The four survivors cannot change an output, so each has an equivalence proof
from reset on stn_ring_sched (``dv/mutants/equiv/Mxx.sh``) instead of a test.

- M42 and M52 change the reset value of plan_last and frame_ctx. Both are
  read only at a row start, which needs plan_ok and frame_ok, and the clock
  that sets plan_ok or frame_ok loads them. We reran the M42 proof on the
  new cell, where it passed in 310 s. M52 passed in 11 s.
- M50 changes the reset value of plan_flag, which is loaded on every clock
  while a row can start two clocks after reset at the earliest (10 s).
- M54 widens the constant that resets the word lane, and the assignment cuts
  it back to the same value. The lanes exist only with more than one beat to
  a word, so the proof runs on a wrapper with four (3 s).

As a check of the proof setup, M51 and M53, which unit/dm_ring kills, were
both reported not equivalent. No demosaic row is waived. The demosaic units
are listed in ``dv/mutants/enabled_units.txt``, so ``make mutants`` runs these
rows in CI.

Formal proofs and sign-off
--------------------------

The context handling of stn_dm_regs, the credit FIFO's accounting and the
ring's row ownership and center order are proved by k-induction at small
sizes (Formal proofs), and each property also runs as a bound checker in
the demosaic bench. ``make pnr-dm`` lays out the default build and proves the
routed netlist against the synthesized one and that netlist against the RTL
module by module, then runs dm_smoke and the X-start check on the routed
netlist (Stancha-TNR implementation).

Not verified
------------

- The ring's data path (word packing, held words, window select and
  mirroring) is covered by simulation only, not by a proof.
- The flat netlist of the whole demosaic is not proved against the RTL in
  one job, only module by module.
