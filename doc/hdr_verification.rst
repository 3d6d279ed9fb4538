HDR merge verification
======================

stn_hdr_top is tested on its own, with its own testbench, models and cases,
in the manner of the demosaic. Every expected value comes from a model written
from the HDR merge block interface and the HDR merge design specification,
never from the RTL. This note is the test plan and gives the results of its
last runs.

Reference models
----------------

The bit-exact model follows the Arithmetic section of the design
specification. It computes a pair's frame at once as arrays: h, l, hc and lc,
the 6 x 6 box sums with mirrored edges, sigma, q and wm through the reciprocal
table and ratio of the shared cells, ws, w and the output, with the flag and
mode rules, and the three statistics.

Pairing depends on arrival times, so the ports-level part lives in the
scenario builder, which knows the clock of every beat it presents. It takes
the register writes, the beats of both streams, drains and resets in order,
decides each pair's outcome (joined, absent, late partner discarded, silent
stream ended) from the rules of the interface specification, section Pairing,
and calls the bit-exact model once per pair (see Stimulus).

The floating-point model computes the same merge in float64 from the raw
frames and the pair's context, with the tables interpolated in floating point.
On motion scenes it takes wm from the bit-exact model.

================================ ===============================================================
File                             Contents
================================ ===============================================================
dv/model/stn_hdr_model.py        bit-exact arithmetic, register map, tables and sensor model
dv/model/stn_hdr_float.py        floating-point merge, optionally with the bit-exact wm
dv/model/hdr_scenario.py         scenario builder, ports-level model, scenes and case writer
dv/model/hdr_targets.py          linearity, noise, ghost, accuracy, stall and delay measures
dv/model/hdr_selftest.py         hand-worked checks and a pixel-by-pixel scalar model
dv/tests/cases/hdr_*.py          one scenario per test
================================ ===============================================================

Stimulus
--------

A case is generated with::

    python3 dv/model/hdr_scenario.py <scenario> --out build/cases/<scenario>

The format is that of the demosaic, except as follows.

- config.json names ``"block": "hdr"`` and a build of two parameters
  (PIXELS_PER_CLOCK, MAX_WIDTH). The runner sends every case whose name
  starts with ``hdr_`` to the HDR testbench and file lists.
- Each source has its own script, hg_stim.txt and lg_stim.txt, of ``B``
  (beat), ``I`` (idle clocks), ``Z`` and ``E`` lines. stim.txt keeps the
  register accesses, drains, resets and the end of test.
- ``Z n`` is a sync point. Each of the three scripts waits there until all
  three have reached it, and they leave together in the same clock. Both
  sources therefore start a phase in the same cycle, and an ``I`` line on one
  of them sets the skew in clocks. A reset follows a sync point, so the beats
  after it are presented in the cycle ``rst_n`` falls when the sources run
  through the reset.
- ``PRES`` and ``ACC`` count beats of the HG stream. A write timed on them is
  placed ahead of the sync point of its phase, so it is armed before the
  phase's first beat.
- Every ``W``, ``R`` and ``T`` line ends with the ``pslverr`` its access must
  answer, 1 for an address outside the register map (HDR merge block
  interface, section Registers). A ``W`` line then always gives its byte
  strobes. The testbench fails an access that answers otherwise, and a line
  without this word.
- Expected beats in expect.txt are 16P bits wide.
- model_frames.npz holds per pair both inputs with their row flags, the
  output, wm and wsat, the context, the sides (joined or absent), the
  statistics and FRAME_STATUS.

The builder never lets a register write or a status read race the sources:
a control line after beats, or beats after a control line, get a sync point
between them, and a write during a frame must be timed on an HG beat. Between
sync points it places every beat on one clock axis from the ``B`` and ``I``
lines and takes the pairing decisions of the interface specification on that
axis:

- a request is raised 1 clock after a ``tuser`` beat is accepted and 2 after
  a missing start of frame, and an opening request is granted 3 clocks later
  when a context is free,
- a partner joins when its request comes at most PAIR_WINDOW clocks after the
  grant, and is absent from the first clock after that,
- a late partner is discarded while the other stream has fewer than H/2 rows
  in its ring (2 clocks after acceptance),
- a silent stream is ended PAIR_WINDOW clocks after the other stream is held
  for the rows it has not sent,
- a timed write before the opening beat's presentation is in the snapshot,
  one completing in that cycle or the next is modelled both ways.

Some times are known only within a range: a grant that waits for a context,
every time after downstream stalls, and the beats of a stream that runs more
than two rows ahead of the other stream or of its padding, which its full
ring may hold. The builder keeps the clock of the scripts and widens the
range of a held stream by the longest hold it may have seen, up to the next
drain. It fails the case when a decision falls inside a range, so a case
that passes depends on no timing the block is free to choose. A pair still
waiting for its partner at a sync point is refused for the same reason.

The builder names every random draw of a case (``draws``, ``scene`` and so
on). The runner passes its seed to the builder, and a seed other than 1 is
added to each name, so a case at seed 3 draws new skews, errors and scenes,
while seed 1 keeps the stimulus the cases had before.

Ring holds in back-to-back pairs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pair that follows the last one without a drain can meet a stream held by
its full ring, and the hold delays every later beat of that source. We bound
the hold from the ring size, the read schedule and the latencies of the
design specification (Row flow, Pipeline latency):

- Each ring has 10 rows. While center row r is read the rings hold rows
  r − 3 to r + 3, the lagging stream writes row r + 4 and the leading stream
  can write rows r + 5 and r + 6. Its row r + 7 waits for a free row.
- That row frees when center row r is done. Row r starts 3 clocks (row
  ready) after row r + 3 of the lagging stream is complete, and its W/P
  beats are issued one per clock with the output always ready.
- If the lagging stream completes each row L clocks after the leader, the
  leader's row r + 7 therefore waits L − 2·W/P + 3 clocks.

In hdr_random_pairs_b2b the lead is largest when one stream is absent and
the other pads ahead of it. The padding starts in the cycle after the window
ends, PAIR_WINDOW + 5 clocks after the opening beat, and the leader may
gain up to 12 more clocks from short rows, so L ≤ PAIR_WINDOW + 17. With
PAIR_WINDOW = 260 and W/P = 128 the worst ring hold is 260 + 17 − 256 + 3
= 24 clocks. Skews drawn inside the window stay below 2·W/P − 15 clocks, so
they cause no hold.

The builder widens a held stream's times by the modelled hold plus an
allowance of 24 clocks (``HOLD_SLACK``), at most 48 clocks here. The case
therefore draws every skew with a margin of 56 clocks from the window end:

- inside, a skew of at most PAIR_WINDOW + 3 − 56 − 4 = 203 clocks either
  way, and the later stream joins,
- outside, a skew of 324 to 420 clocks either way, and the later stream is
  absent, its frame a late partner well before H/2 rows of the other stream.

Every pair starts in a slot of 16 rows and 700 clocks of blanking, counted
on the scripts' clock, so a delayed source stays late by at most one hold and
a padded or discarded frame ends before its stream's next slot. A short row
lacks at most 12 beats, because the ingress pads the rest one beat per clock
and a longer gap would hold the source behind its 16-beat input buffer,
which the builder does not model. With these draws every pairing decision
follows from the pairing rule, and the builder refuses none of them.

Testbench
---------

``tb_hdr_top`` (dv/tb/tb_hdr.f) shares the driver, APB master, sink,
scoreboard and watchdog with the other testbenches through
stn_tb_common.svh, which it follows under the ``s_axis`` names for the HG
stream. Its own parts are the LG source, the two source scripts, the sync
points and the checks below.

================== =====================================================================
Part               Role
================== =====================================================================
driver             runs stim.txt, with ``Z`` lines added through the bench's own commands
HG source          runs hg_stim.txt through the shared beat task, with the hold for
                   accesses timed before a presentation
LG source          runs lg_stim.txt, one beat per ``B`` line until it is accepted
output sink        random ``m_axis_tready`` from ``sink_stall_pct`` and ``sink_stall_run``
scoreboard         compares every output beat in order with expect.txt
input stall count  cycles with ``tvalid`` high and ``tready`` low after the stream's first
                   beat, HG in ready_drop.txt and LG in ready_drop_lg.txt
first access       an access placed right after a reset has its setup phase in the first
                   cycle out of reset and must complete at the next edge
watchdog           no transfer for ``watchdog`` cycles while the driver waits, or a source
                   held that long, fails the case, and ``max_cycles`` caps the run
row times          row_times.txt, one line per row: ``H``, ``L`` or ``M``, frame, row and
                   the edges of its first and last accepted beat
================== =====================================================================

Checkers
--------

==================== =============================== ================================================
Checker              Property                        Checks
==================== =============================== ================================================
stn_hdr_top_chk      a_quiet_in_reset,               no ready, valid or interrupt in reset,
                     a_pready_after_reset            ``pready`` high in the first cycle after it
\                    a_framing_low, a_out_known      ``m_axis_tuser`` and ``tlast`` low without
                                                     valid, no unknown value on the stream ports
\                    a_hg_stable, a_lg_stable,       stream payloads held until ready, on all three
                     a_out_stable
\                    a_apb_setup, a_apb_wait,        APB phases and answers
                     a_pready, a_apb_known
\                    a_irq_masked, a_irq_done_held,  interrupts only with their IRQ_ENABLE bit, and
                     a_irq_error_held                held until a W1C write, an IRQ_ENABLE write or
                                                     a reset
\                    a_out_sof, a_out_eol,           every output frame W x H beats of its pair's
                     a_out_row_length                geometry with ``tuser`` and ``tlast`` in place,
                                                     or rows of one length when GEOMETRY was
                                                     written since output frame k − 2 closed
\                    a_out_has_input                 no output frame without a frame start on an
                                                     input to pair it with
stn_hdr_regs_chk     a_ack_req, a_ack_pulse,         frame-start handshake per stream; skip only
                     a_skip_ack, a_drop_ack          with ack, never with drop
\                    a_join_window,                  a join only with n ≤ PAIR_WINDOW, a frame end
                     a_frame_end_no_open,            for an absent stream only with no open frame
                     a_no_ack_owed_end               of it, no answer while a frame end is owed
\                    a_late_skip                     a skip only for the absent stream of the
                                                     newest pair before H/2 rows of the other
\                    a_opener_owes_none              no pair opened by a stream that owes a frame
                                                     end
\                    a_silent_end                    a silence frame end only after PAIR_WINDOW
                                                     counted clocks
\                    a_row_after_grant               no row of a stream enters its ring before its
                                                     pair's context was granted or padded
\                    a_turn, a_grant_free,           contexts in turn, granted only when free,
                     a_close_open, a_ctx_stable      closed only when open, held while open
stn_hdr_ring_chk     a_one_access, a_read_complete   one access per row RAM per clock, reads of
                                                     complete rows in both rings
\                    a_lockstep                      the n-th row of both streams in the same ring
                                                     row, with the same context bit
\                    a_center_ctx, a_center_one      on every window beat one center ring row,
                                                     whose HG and LG context bits are equal
\                    a_occupancy_hg,                 rows held within 10 per ring, ``ring_*_ready``
                     a_occupancy_lg, a_ready_free    low only without a free row
\                    a_issue_credit,                 a beat only with ``out_credit``, read latency
                     a_read_latency                  of HDR_RING_RD_LAT
stn_stream_out_chk   a_no_overflow, a_no_underflow,  per-beat credits, free + filled + in flight
                     a_accounting                    equals the depth (the checker of the common
                                                     output cell, shared with the demosaic)
\                    a_fifo_order, a_frame_done,     beats leave in issue order, frame done and row
                     a_row_flags                     flags on an accepted last beat
stn_hdr_dsp_chk      a_row_start, a_out_after_in,    rows enter stn_hdr_motion and stn_hdr_merge
                     a_inflight_bound                without interleaving, no output without a
                                                     beat in flight, a bounded number in flight
\                    a_framing_with_valid,           framing and statistics only with a valid beat
                     a_stat_with_valid
\                    a_wm_range, a_wm_quad,          wm at most one, both columns of a quad with one
                     a_hold_copies                   wm, the per-lane copies of the hold control
                                                     agree
stn_dm_ram_chk       a_one_access, a_addr_range      every RAM wrapper of the build
==================== =============================== ================================================

Cover points, each of which must be hit by the test list:

- a partner joining at n = 0, at n = PAIR_WINDOW, and before the opening
  grant while the pair waits for a context,
- both requests rising in one cycle,
- expiry with the absent stream idle, and with its previous frame still open,
- a late partner skipped, skipped while its stream pads, and opening the next
  pair after H/2 rows,
- a silence frame end in each stream, and both streams idle for longer than
  PAIR_WINDOW with no error,
- a dropped pair with and without a partner,
- a frame start waiting for a context, and each ring full with the other not,
- ``out_credit`` low with a beat waiting, and a window beat held at a row end,
- q ≥ 4096, sigma at its minimum, wm forced by a flagged row of each stream
  in the box, and every MODE value,
- a W1C write meeting a raise of the same bit, and a read in the close cycle.

Test plan
---------

Every case runs the scoreboard and all checkers, and ends with
``check_results``, which reads STATUS, FRAME_COUNT, FRAME_STATUS, ERR_STATUS,
IRQ_STATUS and the three statistics against the model.

==================================================== =======================================
Behaviour or finding                                 Tests
==================================================== =======================================
merged output bit exact, framing                     hdr_smoke, every case
MODE 0 to 3, motion enable on and off                hdr_modes
mirrored edges on all four sides, quad boxes         hdr_mirror_edges, hdr_small_frames
smallest frame 16 x 8, widest frame                  hdr_small_frames, hdr_build_width8192
skew of two rows, HG first and LG first              hdr_skew_hg_lead_2rows,
                                                     hdr_skew_lg_lead_2rows
skew of three rows, leading stream held              hdr_skew_held
frame lost in HG, in LG, in both                     hdr_frame_lost_hg, hdr_frame_lost_lg,
                                                     hdr_frame_lost_both
late partner at PAIR_WINDOW + 3 and + 4 clocks       hdr_late_partner_inside,
(both directions)                                    hdr_late_partner_outside
late partner after H/2 rows opens the next pair      hdr_late_partner_second_half
persistent skew beyond PAIR_WINDOW                   hdr_persistent_skew
random skews, lost frames and row errors, 40 pairs   hdr_random_pairs
the same, 42 pairs without a drain, skews inside or  hdr_random_pairs_b2b at seeds 1, 2
outside the window by more than the worst ring hold  and 3
frame lost in HG, in LG, skew beyond PAIR_WINDOW, at hdr_frame_lost_hg, hdr_frame_lost_lg,
seeds 2 and 3                                        hdr_persistent_skew
stream stops in mid-frame, each stream               hdr_silent_hg, hdr_silent_lg
both streams idle, no error                          hdr_both_idle
PAIR_WINDOW written while a pair waits               hdr_pair_window_write
snapshot: writes during a frame and timed at −2,     hdr_reg_write_mid_frame
+1 and +4 edges from the opening start beat
partial ``pstrb`` writes, SAT and MOTION above 1024  hdr_partial_strobes
reads at −1, 0, +1 and +2 edges from the last        hdr_read_at_close
accepted beat of a pair
W1C of IRQ_STATUS in the cycle the bit is raised     hdr_irq_done_w1c_collision,
                                                     hdr_irq_error_w1c_collision
W1C of ERR_STATUS from −1 to +4 edges around a late  hdr_err_w1c_collision
partner's PAIR_MISSED, each stream
unmapped addresses idle and mid-frame: reads of      hdr_unmapped_access
zero, writes that change nothing
short line, long line, missing and early start of    hdr_short_line_hg, hdr_short_line_lg,
frame, on each stream                                hdr_long_line_hg, hdr_long_line_lg,
                                                     hdr_missing_sof_hg, hdr_missing_sof_lg,
                                                     hdr_early_sof_hg, hdr_early_sof_lg
illegal geometry and illegal R (0xFFFF, 0x100001),   hdr_illegal_geometry, hdr_illegal_ratio,
with and without a joining partner                   hdr_dropped_pair_partner
partner joining a dropped pair inside PAIR_WINDOW,   hdr_dropped_pair_joined
illegal geometry, R and both
absent from a pair with its frame still open, next   hdr_owed_pad_late_start
start before the padding, also under an illegal R
or geometry, each stream
the same stream's next start joining a dropped pair  hdr_owed_pad_join
before the padding, each stream
frame start waiting for a context                    hdr_context_wait, hdr_small_frames
reset in mid-traffic, an access in the first cycle   hdr_reset_mid_traffic,
after reset                                          hdr_access_after_reset
downstream backpressure, output FIFO full            hdr_ready70, hdr_long_stalls
status reads during full-rate traffic                hdr_background_reads
back-to-back pairs, full rate at H = 8, W/P = 21     hdr_no_blanking, hdr_full_rate_limits
line delay, 3·W/P + 38 + q clocks after the last     hdr_line_delay, hdr_line_delay_ppc2
beat of input row r
PIXELS_PER_CLOCK 2, MAX_WIDTH 256 and 8192           hdr_build_ppc2, hdr_build_width256,
                                                     hdr_build_width8192
H1 to H6 of the design review                        see the review table
==================================================== =======================================

The line delay measurement requires every output row r to start at least
one clock after the last beat of input row min(r + 3, H − 1) of both streams
is accepted. In the unstalled flow of hdr_line_delay (P = 4) and
hdr_line_delay_ppc2 (P = 2) every output row r ≤ H − 4 must start exactly
3·W/P + 40 clocks after the last beat of input row r of the later stream. LG
is the later stream, and it joins every pair with no gap, so its frame start
wait is q = 2 (design specification, Line delay).

Targets
-------

Each target is a case, run with ``python3 dv/run_tests.py --list <list>``.
The measurements in dv/model/hdr_targets.py take the output frames and row
times that the testbench writes, and compare them with the scene or the
floating-point model. Bit-exactness against the bit-exact model is checked by
the scoreboard of the same run.

===================== ============================ ================================================ =================================
Target                Cases                        Conditions                                       Limit
===================== ============================ ================================================ =================================
throughput            hdr_throughput_target,       three 3840 x 64 pairs back to back, no           no input ready drop after reset;
                      hdr_throughput_target_lg2,   blanking, downstream always ready, one skew      every output row in W/P clocks
                      hdr_throughput_target_lg3,   per case drawn from 0 to W/P clocks, LG after    and no idle clock between the
                      hdr_throughput_target_hg1,   HG in the first three and HG after LG in the     first and last output beat
                      hdr_throughput_target_hg2,   others
                      hdr_throughput_target_hg3
linearity             hdr_linearity_target         static noiseless ramp from 0 to                  every output within R/2 + 1 DN of
                                                   (4095 − 64)·R DN, R = 16, 4 and 5.3, LG made     the scene
                                                   with the exact ratio, R programmed to the
                                                   nearest register value
noise                 hdr_noise_target             128 x 32 flat patches at 20, 100, 400, 1000,     std ≤ 1.1 σ_HG below the knee,
                                                   1800 and 2600 electrons (HG below the knee)      ≤ 1.1 R·σ_LG where HG clips;
                                                   and 4500, 7000, 10000 and 14000 (HG clipped)     wm < 512 on at most 1% of the
                                                                                                    pixels
motion                hdr_motion_target            texture of 200 to 2500 electrons, a bar of       ≥ 95% of the moving region
                                                   12000 electrons, 8 pixels wide and 64 rows       within 4σ of the LG-time scene
                                                   tall, 8 pixels further right in LG, the same     with motion weighting on, below
                                                   captures with motion weighting on and off        80% with it off
accuracy              hdr_accuracy_target          three static scenes (two textures and a ramp)    MAE ≤ 0.5 DN, maximum ≤ 2 DN
                                                   and two motion scenes (a texture moved 2 pixels
                                                   and the bar of hdr_motion_target)
line delay            hdr_line_delay,              three 256 x 24 pairs back to back, LG 7 clocks   3·W/P + 40 clocks for r ≤ H − 4,
                      hdr_line_delay_ppc2          after HG, downstream always ready, P = 4 and 2   output row r after input row
                                                                                                    min(r + 3, H − 1)
clock                 synthesis and layout         ASAP7 slow corner                                333 MHz
===================== ============================ ================================================ =================================

The sensor model of the noise, motion, accuracy and throughput cases has HG
at 1 DN per electron and LG at 1/R DN per electron with R = 4. Each stream
draws its own Poisson shot noise in electrons and adds Gaussian read noise of
2 DN in its own units, and both black levels are 64 DN. The linearity case
uses the same gains and black levels with no noise. σ_HG is sqrt(L + 4) and
R·σ_LG is R·sqrt(L/R² + 4) for a signal of L electrons. NOISE[k] is
programmed as twice the deviation of SH − SL, round(12·sqrt(σ_h² + σ_l²))
limited to 4095, at the mean level 260.1k DN, where σ_h and σ_l are the
per-pixel deviations of hc and lc at that level and both are zero above
CLIP. Every target case programs SAT at one up to HG level 3072 and zero from
3840, and MOTION at one up to q = 3 and zero from q = 4.

The measurements work as follows:

- Noise. The deviation is taken over the whole output frame of each level.
  The share of wm below 512 is taken from the bit-exact model's wm, and the
  case reads STAT_LOW_WM after every pair, so the block's own count is held
  to it.
- Motion. The moving region is both bar positions dilated by 4 pixels in
  each direction (24 x 72 pixels), and σ is R·σ_LG at the LG-time scene.
- Accuracy. The floating-point model computes its own wm on the static pairs
  and takes the bit-exact wm on the motion pairs.
- Line delay. Delays are taken from the rising edge of the last beat of input
  row r of the later stream to that of the first beat of output row r, on
  every pair.

Results on the simulator, with every case bit exact against the model:

==================== ============================== ================================================ ==================
Target               Case                           Figure                                           Limit
==================== ============================== ================================================ ==================
throughput           hdr_throughput_target, _lg2,   0 ready drops on either input, 737,280 pixels    0, 0 idle clocks
                     _lg3, _hg1, _hg2, _hg3         in 184,320 clocks (4.000 px/clk), 0 idle
                                                    clocks; skews of 431, 818 and 528 clocks (LG
                                                    late) and 854, 856 and 800 (HG late)
full rate limits     hdr_full_rate_limits           0 ready drops, 8,064 pixels in 2,016 clocks at    0, 0 idle clocks
                                                    84 x 8 (W/P = 21), 0 idle clocks
linearity            hdr_linearity_target           max 8.000 DN at R = 16, 2.000 DN at R = 4,       9, 3, 3.65 DN
                                                    3.129 DN at R = 5.3
noise                hdr_noise_target               0.969 to 1.025 σ_HG below the knee, 0.986 to     1.1; 1%
                                                    1.010 R·σ_LG where HG clips; wm < 512 on 44 of
                                                    40,960 pixels (0.107%)
motion               hdr_motion_target              100.00% on, 70.37% off, of 1728 pixels           ≥ 95%, < 80%
accuracy             hdr_accuracy_target            MAE 0.008 DN, max 0.722 DN over 45,056 pixels    0.5, 2 DN
line delay           hdr_line_delay                 232 clocks on all 63 rows, ≥ 40 past row r + 3   232
line delay, P = 2    hdr_line_delay_ppc2            424 clocks on all 63 rows, ≥ 40 past row r + 3   424
==================== ============================== ================================================ ==================

The 2 clocks above 3·W/P + 38 are the frame start wait of the joining LG
stream. With 20 idle clocks after the first beat of the first pair the queue
drains and the delay is 3·W/P + 38 exactly.

Unit testbenches
----------------

================ ============================================ ==================== ==========================
Unit test        Stimulus                                     Expected values      Builds
================ ============================================ ==================== ==========================
unit/hdr_dsp     200 frames of both streams' windows through  hdr_dsp_vectors.py   P 4 and 2
                 stn_hdr_motion and stn_hdr_merge, windows at (bit-exact model)
                 every edge, flagged rows, every mode, random
                 gaps within and between rows
================ ============================================ ==================== ==========================

The ring pair, the output cell and the ingress's two pairing controls have no
testbench of their own. They are tested through the top-level cases above
(skews, absent and ended streams, credit pauses, the smallest and widest
frames).

Coverage and mutants
--------------------

``make coverage`` measures the HDR merge's own RTL over the HDR cases, and the
shared cells (ingress, ring cells, credit FIFO, arithmetic cells) over every
test that builds them. In the last run of ``.ci/run`` the HDR merge's RTL
reached 100% of its 593 lines and 232 branches, and every cover property of
the HDR checkers was hit. One branch of the pairing unit that coverage showed
unreached could not be reached by construction (an opening stream never owes
a padded frame), so it was removed and a_opener_owes_none asserts the reason.
One branch of the shared ingress, a pairing frame end in the same clock as the
open frame's last beat, is never reached. It can happen when a stream's
silence count ends in the clock in which its last beat of the frame leaves the
ingress, but the count runs only while the other stream is held by its full
ring, and the case builder cannot time that hold to the clock.

The mutant table has 30 HDR rows, M61 to M90, drawn over the HDR units in
two draws: 16 with the seed name hdr and 14 with hdr-signoff, each half in
control logic and half in data. Of the 30, 24 are caught by a test and 6 are
proved equivalent. No HDR row is waived.

In the first draw, the first run caught six rows with the test the draw
named. A run of the rest against every HDR test found a killing test for six
more, which their rows now name, and M74 (an ERR_STATUS clear of unwritten
byte lanes) is caught by hdr_err_partial_clear, written for it. M68 is proved
equivalent from reset on stn_hdr_pair_stream. M61 and M62 are proved
equivalent by Yosys's equivalence passes on stn_hdr_motion
(``dv/mutants/equiv/stn_hdr_motion_equiv.sh``), because the equivalence tool
gave no answer after 1,549 s.

In the second draw, unit/hdr_dsp caught seven of the nine stn_hdr_motion
rows. M83 and M84 are caught by a_hold_copies, because they part the lane
copies of the hold slot control from the slot itself. A run of the others
against every HDR test found a killing test for the four pairing and
register rows (M86, M88, M89, M90), which their rows now name. Three rows are
proved equivalent:

- M77 widens the all-zero reset constant of eol_q, as M61 does for valid_q.
- M81 clips lc at lc equal to the clip, which gives the same value because
  the clip is as wide as a pixel.
- M87 resets pair_ctx_q to 1. Before the first grant that value reaches only
  the answers of a dropped pair, whose frame the ingress drops without its
  context, and an expiry context that is masked after a drop. It is proved
  from reset on a wrapper of stn_hdr_pair that shows the answer and expiry
  contexts only where the ingresses and registers read them.

M77 and M81 are proved by the Yosys passes. The equivalence tool gave no
answer on M77 after 600 s. On M81 it reported a difference at
box_quad_flagged, a port that the row cannot reach, which comes from the
power-up value of hold_meta (a register without reset).

Not verified
------------

- The formal proofs cover the pairing, the rings and the output FIFO only
  (Formal proofs, section HDR merge). The motion and merge arithmetic is
  checked by simulation against the bit-exact model.
- The two streams' shot noise is drawn independently in the sensor model,
  where a dual-gain sensor shares it.
- Ring holds are known to the case builder only within a range, so
  hdr_random_pairs drains after every pair and hdr_random_pairs_b2b keeps
  its skews clear of the window end by the bound above.
- The builder does not model the clocks in which the ingress pads a short
  row, so no case without a drain has a row short by more than 12 beats.
