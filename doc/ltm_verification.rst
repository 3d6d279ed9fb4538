Local tone mapper verification
==============================

stn_ltm_top is tested on its own, with its own testbench, models and cases,
in the manner of the demosaic and the HDR merge. Every expected value comes
from a model written from the local tone mapper interface and design
specifications, never from the RTL. This note is the test plan.

Reference models
----------------

The bit-exact model follows the Arithmetic section of the design
specification. It computes a frame at once as arrays: Y with its saturation,
G0 through the LOG2 table, the padded-quad substitution, the three reduce
levels with mirrored edges, T on G3, the Laplacians and detail remaps, the
collapse with its clamps, the gain through the EXP2 table, the output pixels
and every statistic. The bit-exact model computes the LOG2 and EXP2 tables
from their formulas in the design specification (section Arithmetic).

The ports-level part lives in the scenario builder, which presents beats,
register writes, drains and resets in order and decides each frame's snapshot,
drops and padding from the interface specification.

The floating-point model computes the same pyramid in float64 from the raw
frame and the context: exact log2 of Y, the binomial reduce and expand with
mirrored edges, T and F interpolated in floating point, and 2^g applied
without rounding before the final rounding and clamp to 12 bits.

Testbench
---------

The testbench of the other blocks is reused: the pixel source with blanking
and malformed lines, the backpressuring sink, the APB master and the case
runner. It runs on the simulator and on Verilator. The sink compares every
output beat, the status and statistics registers after each frame, and the
interrupt lines.

For writes timed against a held start beat the testbench takes two stimulus
lines of the demosaic testbench. ``S period [offset]`` paces the sink to one
beat every period clocks, from now or from offset clocks after the next beat
is presented, and period 0 ends the pacing. ``P offset addr data pslverr``
is a write that completes offset clocks after the next beat is presented,
while that beat still waits at the port. The model applies it ahead of the
beat, and the testbench fails the case if the beat is accepted first.

Bound checkers
--------------

============================= =================================================================
Checker                       Property
============================= =================================================================
AXI-Stream handshakes         tdata, tuser and tlast stable while valid and not ready; no valid
                              in reset
APB                           pready high outside reset; pslverr only on unmapped addresses
output cell                   never written without a reserved entry; never overflows
RAM wrapper                   at most one access per RAM per clock
one output per input pixel    per frame, W·H output pixels, tuser once, tlast every W/P beats,
                              W and H from the frame's snapshot (below)
frame-start requests          every request belongs to an accepted beat that opens a frame, and
                              every such beat is requested
level stores                  no store refuses a row (st_full never asserted at a write)
row order                     every level's rows written in order within a frame, frame by
                              frame, with the writer's ctx
line delay                    no output row starts before input row min(r + 61, H − 1) of its
                              frame is written
statistics sets               a G3 sample, quad or pixel is counted in the set of its row's ctx
============================= =================================================================

stn_ltm_top_chk follows the ingress from the ports through its instance of
stn_in_frames_chk, a block that the demosaic's port checker uses as well. It
keeps the accepted beats in a copy of the input buffer and places them in
frames in order. A beat that opens a frame waits there for the frame's
snapshot, which is the GEOMETRY value of the checker's own register copy in
the first cycle of the ingress's frame-start request (``ing_sof_req``,
connected by the bind). A write that completes before that cycle is
therefore in the snapshot, as the interface specifies (Frames). The frame is
then dropped or gives one output frame of that shape. The tracker holds the
assertions on the output frames' shape and on the frame-start requests
(a_out_has_input, a_out_sof, a_out_eol, a_snapshot_placed,
a_start_requested) for both blocks.

Directed cases
--------------

============================== ==================================================================
Case                           What it checks
============================== ==================================================================
ltm_identity_ramp              T(x) = x − 4, identity F, open limits, a full 0 to 65535 ramp and
                               a textured HDR scene: every pixel min((p + 8) >> 4, 4095)
ltm_smallest_frame             64 x 64, back to back with different tables
ltm_largest_frame              MAX_WIDTH x 4096 (reduced build for the CI run)
ltm_odd_levels                 H = 1080 and widths giving odd sizes at every level, the extra
                               reduce passes at the frame end and the mirrors
ltm_mirror_edges               steps on the first and last two rows and columns of each level
ltm_register_write_mid_frame   writes to every shadowed register during a frame, at the beat
                               before, the cycle of and the cycle after the start beat
ltm_geometry_change            back-to-back frames of different geometry, weights and tables
ltm_two_contexts_wait          a frame start presented while two frames are open
ltm_geometry_held_start        GEOMETRY written while the next start beat waits behind a full
                               input buffer, 68 x 64 then 64 x 64, the new geometry taken
ltm_geometry_held_missing_sof  the same with that beat sent without tuser
ltm_short_line_top             a short row near the top and one near the bottom of a frame,
                               padded-quad substitution, bit-exact
ltm_short_line_w3840           short row 101 ending at beat 400 of 960
ltm_early_sof                  early start of frame in mid-frame, then two good frames
ltm_long_line                  long row, and a long last row whose discard ends at tuser
ltm_missing_sof                a frame without tuser
ltm_illegal_geometry           two illegal frames in a row, then good frames, CONFIG_ERR
ltm_gain_limits                limits hit both ways, and GAIN_MIN above GAIN_MAX
ltm_clamp                      gains that push pixels past 4095, STAT_CLAMPED
ltm_saturated_luma             weights summing above 256 and Y at 2^24 − 1
ltm_irq_w1c                    a W1C write in the cycle an event sets the bit
ltm_reset_mid_traffic          reset in mid-frame with the source not reset, then good frames
ltm_access_after_reset         an APB access in the first cycle after reset
ltm_ready70                    downstream ready 70% at random, bit-exact
ltm_long_stalls                downstream stalled for many rows, input held, nothing lost
ltm_narrow_frames              W/P below the full-rate limit, 64 x 64 back to back, no hang
ltm_full_rate_limits           W/P = 98 at P = 4 with odd level sizes, no blanking, tready high
============================== ==================================================================

Targets
-------

============================================ ================================================= ==========================
Target                                       Conditions                                        Case
============================================ ================================================= ==========================
tready never drops after reset, 4 px/clk     three 3840 x 128 frames back to back, no          ltm_throughput_target
out                                          blanking, downstream always ready
every pixel min(round(in/16), 4095) with     T(x) = x − 4, identity F, open limits, textured   ltm_identity_target
(p + 8) >> 4                                 HDR scene and the full 16-bit ramp
MAE ≤ 0.5 DN, max ≤ 2 DN at 12 bits          floating-point model, compressive T, non-identity ltm_accuracy_target
                                             F
interior contrast within 15%, mean ratio     two regions 10 stops apart, ±10% texture at 4 to  ltm_contrast_target
within 10% of 2^5                            16 px, T of slope 1/2, identity F, 64 px margins
halo at most half that of identity F         8-stop step, T of slope 1/2, F of slope 1/4       ltm_halo_target
                                             above one stop on every level
output row r ≤ H − 62 exactly 32 + q clocks  three frames back to back, no blanking,           ltm_line_delay,
after the last beat of input row r + 61,     downstream always ready, 392 x 64 at P = 4 and    ltm_line_delay_ppc2
no output row before input row               64 x 64 at P = 2
min(r + 61, H − 1)
333 MHz at the slow corner                   synthesis, then the router at closure             synth-ltm, pnr
============================================ ================================================= ==========================

The halo figure is the peak deviation, in DN at 12 bits, of the mean column
profile from its plateau within 64 px of the edge, over both sides of the
step as one figure. The profile averages each column over every row but the
first and last 16, and the plateau of a side is the mean of the profile over
the 64 columns beyond those 64. The step rises from 200 to 51,200 DN at
column 256 of a 512 x 128 frame. Both frames use T(x) = x/2 + 2 stops. The
compressing remap is F(x) = x up to one stop and a slope of 1/4 beyond, on
all three levels, and the reference frame uses the identity F on all three.

The line delay measurement takes q per row from the stimulus, never from the
delays it measures. It counts the idle clocks of the source (beat gaps and
idle lines) from the frame's start beat to the last beat of input row r + 61
and applies q = max(4 − g, 0) from the design specification (Line delay).
It refuses a frame in which a register access or a reset holds the source,
because the stimulus does not give that time. The source of ltm_line_delay
leaves no gap, so every frame keeps q = 4 and every row must take 36 clocks.

Coverage and mutants
--------------------

``make coverage`` measures the tone mapper's own RTL (the top, its units and
its LOG2 and EXP2 tables) over every ltm_* case and the pyramid and collapse
unit tests, and the shared cells over every test that builds them. We hold
the tone mapper's files to 95% of their lines and branches, while the run
itself fails any group below 90%.

The default arms of the LOG2 and EXP2 tables are excluded, because the
address is a 6-bit segment or that segment plus one and never passes 64.
ltm_tone_floor sets every T knot to the floor and then the ceiling of G', so
that the low clamp of G' is reached in each collapse level, which no other
case reaches.

The cover points are cover properties of stn_ltm_cov_chk, which sees only the
top's wiring between units, and the bins of its covergroup frame_cg, sampled
at each frame's first G0 sample: the frame's context, whether its width is
at the full-rate limit or above, and their cross. Every one must be hit in
the run, and the coverage script counts covergroup bins as it counts cover
properties.

================================ ==================================================================
Cover point                      Condition
================================ ==================================================================
level sizes                      at the first row of each level, its width even (levels 0 to 3)
                                 and odd (levels 1 to 3), its height even and odd (levels 0 to 3)
reduce rows at the edges         first row of G1, G2 and G3, and last row with an odd and with an
                                 even level above
expand rows at the edges         first row of G'0, G'1 and G'2, and last row with an odd and with
                                 an even level height
padded quads                     a padded beat in quad row 0, a middle quad row and the last one
contexts                         a frame start requested while both contexts are open, and frame
                                 completion in context 0 and in context 1
gain limits                      a quad limited at GAIN_MIN, at GAIN_MAX, and at GAIN_MAX with
                                 GAIN_MIN above it
clamped pixels                   a beat with a pixel clamped at 4095
backpressure                     output stalled while collapse 0, 1 or 2 sends
raw ring full                    the ingress holds a beat the ring refuses
store full                       each of the G1, G'2 and G'1 stores holding all its rows
================================ ==================================================================

A legal width is a multiple of 4, so level 0 is never odd across and has no
cover point for it. No case fills the G2 or the G3 store, even with the
output stalled for many rows, so neither has a cover point. Whether the two
can fill at all is not known.

In the last full run the tone mapper's group reached every one of its 1440
lines and 576 branches, and the 50 cover properties of stn_ltm_cov_chk were
all hit. The pyramid and collapse unit tests did not run on Verilator in that
run, so these figures come from the top-level cases alone. Both unit benches
have since been fixed to run on Verilator, and the covergroup was added
after that run.

========== ================== ================
Group      Lines              Branches
========== ================== ================
stn_top    1502/1506 (99.7 %) 619/623 (99.4 %)
demosaic   453/453 (100 %)    193/193 (100 %)
HDR merge  569/569 (100 %)    220/220 (100 %)
LTM        1440/1440 (100 %)  576/576 (100 %)
common     751/751 (100 %)    380/381 (99.7 %)
========== ================== ================

The mutant table has 16 tone mapper rows, M91 to M106. They were drawn once
with the seed name tone-mapper over rtl/units/stn_ltm_*.v, eight in control
logic and eight in data. The draw numbered them M77 to M92, and they were
renumbered because the HDR rows drawn at the same time take the ids after
M76. For the draw, each unit names the test that should catch its faults.

===================================================== ============================
Units                                                 Test
===================================================== ============================
stn_ltm_luma, stn_ltm_reduce                          unit/ltm_pyramid
stn_ltm_collapse, stn_ltm_collapse0, stn_ltm_gain     unit/ltm_collapse
stn_ltm_store                                         ltm_two_contexts_wait
stn_ltm_ring                                          ltm_short_line_top
stn_ltm_regs                                          ltm_register_write_mid_frame
stn_ltm_regs_stats                                    ltm_histogram_frames
===================================================== ============================

The draw fell on the collapse units, the gain, the luma and the reduce, so
no row tests the level stores, the raw ring or the register file yet.

We ran the 16 rows with ``dv/mutants/run_mutants.py`` on the committed tree.

=================================== ================= ==================
Rows                                Test              Result
=================================== ================= ==================
M91 to M93, M95, M97, M99 to M103   unit/ltm_collapse killed
M104                                ltm_smoke         killed
M105, M106                          unit/ltm_pyramid  killed
M94, M96                            unit/ltm_collapse proved equivalent
M98                                 unit/ltm_collapse open
=================================== ================= ==================

M92 miscounts the output rows the collapse holds, so it stops after 32 rows
and the unit testbench's cycle watchdog ends the run. M104 leaves the luma's
first-row flag set past row 1, which unit/ltm_pyramid reports as a frame
start on every G0 row. That
testbench then waits without a cycle limit for a frame to leave the last
level before it reuses the frame's context, so its run ends only at the
runner's wall-clock limit, which is no kill. The row names ltm_smoke instead,
where the tone mapper stops taking input and the testbench's watchdog ends
the run after 200,000 cycles without progress.

The three survivors cannot change an output, so each needs an equivalence
proof (``dv/mutants/equiv/Mxx.sh``) instead of a test. The synthesis-based
check gave no answer on any of them within its 1,800 s budget (it stopped
after 1,658 s, 1,734 s and 1,688 s, and noted that registers without a reset
stop it), so Yosys's equivalence passes prove M94 and M96.

- M94 widens the constant that restarts col_next at a row start, and the
  assignment cuts it back to the same value. Proved in every state on
  stn_ltm_collapse (142 s).
- M96 clamps a G'k sum of exactly GP_MAX, which writes the value the sum
  already has. Proved in every state on stn_ltm_collapse (229 s).
- M98 sets row_even of stn_ltm_collapse0 in reset. It is read only with a
  ring beat that does not start a row, and the ring's first beat after reset
  starts a row and loads it. The row has no finished proof yet, so it is
  open.

No tone mapper row is waived. The tone mapper units except stn_ltm_collapse0
are listed in ``dv/mutants/enabled_units.txt``, so ``make mutants`` runs
their rows in CI. stn_ltm_collapse0 joins them when M98 is proved. The 16
rows took 122 s, four at a time on 8 cores shared with other jobs.
