HDR merge verification
======================

stn_hdr_top is tested on its own, with its own testbench, models and cases,
in the manner of the demosaic. Every expected value comes from a model written
from the HDR merge block interface and the HDR merge design specification,
never from the RTL. This note is the test plan. No case has been run yet.

Reference models
----------------

The bit-exact model follows the Arithmetic section of the design
specification. It computes a pair's frame at once as arrays: h, l, hc and lc,
the 6 x 6 box sums with mirrored edges, sigma, q and wm through the reciprocal
table and ratio of the shared cells, ws, w and the output, with the flag and
mode rules, and the three statistics. Its ports-level class takes the register
writes, the input beats of both streams and resets in the order the driver
issues them. The ingress rules are inherited from the stn_top model, with the
skip and frame-end controls added.

Pairing depends on arrival times. The scenario builder knows the clock at
which it presents every beat, so it computes each pair's outcome (joined,
absent, late partner discarded, silent stream ended) from the rules of the
interface specification, section Pairing, and hands it to the model. A case
keeps every start at least 8 clocks away from a decision boundary, except the
boundary cases, which place a start exactly on the boundary and one clock
past it.

The floating-point model computes the same merge in float64 from the raw
frames and the pair's context, with the tables interpolated in floating point.
On motion scenes it takes wm from the bit-exact model.

================================ ===============================================================
File                             Contents
================================ ===============================================================
dv/model/stn_hdr_model.py        bit-exact arithmetic, registers, pairing outcomes, ports model
dv/model/stn_hdr_float.py        floating-point merge, optionally with the bit-exact wm
dv/model/hdr_scenario.py         scenario builder, sensor model, scenes and case writer
dv/model/hdr_targets.py          linearity, noise, ghost, accuracy, stall and delay measures
dv/model/hdr_selftest.py         hand-worked checks and a pixel-by-pixel scalar model
dv/tests/cases/hdr_*.py          one scenario per test
================================ ===============================================================

Testbench
---------

``tb_hdr_top`` shares the driver, APB master, sink, scoreboard and watchdog
with the other testbenches through stn_tb_common.svh, and has two stream
sources, HG and LG. Each source takes its own ``B`` commands with blanking,
malformed rows and dropped frames, and the stimulus fixes the clock of every
start beat relative to the other stream. The sink backpressures at random
from ``sink_stall_pct``. Ready drops are counted per input after the first
beat, and row_times.txt holds the edges of the first and last accepted beat
of every input row of both streams and every output row.

Checkers
--------

==================== =============================== ================================================
Checker              Property                        Checks
==================== =============================== ================================================
stn_hdr_top_chk      a_quiet_in_reset,               no ready, valid or interrupt in reset,
                     a_pready_after_reset            ``pready`` high in the first cycle after it
\                    a_framing_low, a_out_known      ``m_axis_tuser`` and ``tlast`` low without
                                                     valid, no unknown value on the stream ports
\                    a_in_stable, a_out_stable       stream payloads held until ready, on all three
\                    a_apb_setup, a_pready,          APB phases and answers
                     a_apb_known
\                    a_irq_masked                    interrupts only with their IRQ_ENABLE bit
\                    a_one_output_per_pair           one output frame of the programmed shape per
                                                     granted pair, in order
stn_hdr_regs_chk     a_ack_req, a_ack_pulse,         frame-start handshake per stream; skip only
                     a_skip_ack, a_drop_ack          with ack, never with drop
\                    a_join_window,                  a join only with n ≤ PAIR_WINDOW, a frame end
                     a_frame_end_no_open,            for an absent stream only with no open frame
                     a_no_ack_owed_end               of it, no answer while a frame end is owed
\                    a_late_skip                     a skip only for the absent stream of the
                                                     newest pair before H/2 rows of the other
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
\                    a_occupancy_hg,                 rows held within 10 per ring, ``ring_*_ready``
                     a_occupancy_lg, a_ready_free    low only without a free row
\                    a_issue_credit,                 a beat only with ``out_credit``, read latency
                     a_read_latency                  of HDR_RING_RD_LAT
stn_hdr_out_chk      a_no_overflow, a_no_underflow,  per-beat credits, free + filled + in flight
                     a_accounting                    equals the depth
\                    a_fifo_order, a_frame_done,     beats leave in issue order, frame done and row
                     a_row_flags                     flags on an accepted last beat
stn_hdr_motion_chk   a_latency, a_wm_quad            fixed latency unstalled, both rows and columns
                                                     of a quad with one wm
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
skew of two rows, HG first and LG first              hdr_skew_hg_lead, hdr_skew_lg_lead
skew of three rows, leading stream held              hdr_skew_held
frame lost in HG, in LG, in both                     hdr_frame_lost_hg, hdr_frame_lost_lg,
                                                     hdr_frame_lost_both
late partner at PAIR_WINDOW + 3 and + 4 clocks       hdr_late_partner_inside,
(both directions)                                    hdr_late_partner_outside
late partner after H/2 rows opens the next pair      hdr_late_partner_second_half
persistent skew beyond PAIR_WINDOW                   hdr_persistent_skew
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
short line, long line, missing and early start of    hdr_short_line_hg, hdr_short_line_lg,
frame, on each stream                                hdr_long_line_hg, hdr_long_line_lg,
                                                     hdr_missing_sof_hg, hdr_missing_sof_lg,
                                                     hdr_early_sof_hg, hdr_early_sof_lg
illegal geometry and illegal R (0xFFFF, 0x100001),   hdr_illegal_geometry, hdr_illegal_ratio,
with and without a joining partner                   hdr_dropped_pair_partner
frame start waiting for a context                    hdr_context_wait, hdr_small_frames
reset in mid-traffic, an access in the first cycle   hdr_reset_mid_traffic,
after reset                                          hdr_access_after_reset
downstream backpressure, output FIFO full            hdr_ready70, hdr_long_stalls
status reads during full-rate traffic                hdr_background_reads
back-to-back pairs, full rate at H = 8, W/P = 21     hdr_no_blanking, hdr_full_rate_limits
line delay, 3·W/P + 38 clocks after the last beat    hdr_line_delay, hdr_line_delay_ppc2
of input row r
PIXELS_PER_CLOCK 2, MAX_WIDTH 256 and 8192           hdr_build_ppc2, hdr_build_width256,
                                                     hdr_build_width8192
H1 to H6 of the design review                        see the review table
==================================================== =======================================

The line delay measurement requires every output row r to start at least
one clock after the last beat of input row min(r + 3, H − 1) of both streams
is accepted. In the unstalled flow of hdr_line_delay (P = 4) and
hdr_line_delay_ppc2 (P = 2) every output row r ≤ H − 4 must start exactly
3·W/P + 38 clocks after the last beat of input row r of the later stream.

Targets
-------

Each target is a case, run with ``python3 dv/run_tests.py --list <list>``.

===================== ======================= ===================================================== ====================================
Target                Case                    Conditions                                            Limit
===================== ======================= ===================================================== ====================================
throughput            hdr_throughput_target   3840 x 64 pairs back to back, no blanking,            no input ready drop after reset,
                                              downstream always ready, one skew per run from 0 to   4 px/clk at the output
                                              1 row, three seeds with LG after HG and three with
                                              HG after LG
linearity             hdr_linearity_target    static noiseless ramp over the merged range,          every output within R/2 + 1 DN of
                                              R = 16, 4 and 5.3, LG made with the exact ratio and   the true value
                                              R programmed to the nearest register value
noise                 hdr_noise_target        flat patches at eight or more levels, sensor model    std ≤ 1.1 σ_HG below the knee and
                                              below, NOISE programmed from it                       ≤ 1.1 R·σ_LG where HG clips; at most
                                                                                                    1% of static pixels with wm < 512
ghost                 hdr_ghost_target        textured background inside HG's range, a bar 8        ≥ 95% of the moving region within
                                              pixels wide and 64 rows tall that clips HG,           4σ of the LG-time scene; below 80%
                                              displaced 8 pixels across its width; moving region =  with motion weighting off
                                              both positions dilated by 4 pixels
accuracy              hdr_accuracy_target     against the floating-point model, static scenes, and  MAE ≤ 0.5 DN, maximum ≤ 2 DN
                                              motion scenes with the bit-exact wm
clock                 synthesis and layout    ASAP7 slow corner                                     333 MHz
===================== ======================= ===================================================== ====================================

The sensor model of the noise, ghost and accuracy cases: HG has 1 DN per
electron and LG 1/R DN per electron with R = 4, shot noise is Poisson in
electrons, each stream adds Gaussian read noise of 2 DN in its own units,
and both black levels are 64 DN. σ in the ghost target is the LG-scaled noise
at the pixel, R·sqrt(L/R² + 4) for a signal of L electrons. NOISE[k] is
programmed as twice the deviation of SH − SL, round(12·sqrt(σ_h² + σ_l²))
limited to 4095, at the mean level 260.1k DN, where σ_h and σ_l are the
per-pixel deviations of hc and lc at that level and both are zero above
CLIP.

Unit testbenches
----------------

================ ============================================ ==================== ==========================
Unit test        Stimulus                                     Expected values      Builds
================ ============================================ ==================== ==========================
unit/hdr_ring    both streams with random gaps and skew,      own computation in   P 4 and 2, MAX_WIDTH 256
                 absent and ended streams, credit pauses,     the bench            and 8192
                 the smallest and widest frames
unit/hdr_motion  windows at all edges, flags in every box     own formulas in a    P 4 and 2
                 row, sigma at its minimum, q at the limit    vector generator
unit/hdr_ingress the skip and frame-end controls in every     own computation in   P 4
                 frame state, with and without a pending      the bench
                 request
================ ============================================ ==================== ==========================
