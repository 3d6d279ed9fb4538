# Stancha-TNR

This repository holds two blocks for a camera pipeline: Stancha-TNR
(`stn_top`), a motion-compensated temporal and spatial noise-reduction engine
for RAW12 Bayer video, and its companion demosaic with chroma denoise
(`stn_dm_top`), which turns the RAW12 stream into RGB. Each is usable alone,
and both share the common cells and the ingress.

## Noise reduction (stn_top)

Stancha-TNR takes four pixels per clock at 333 MHz on ASAP7 (1.33 Gpix/s
peak), filters every pixel with a same-color bilateral
filter, blends it with a motion-compensated pixel of the previous denoised
frame, and writes the result back to memory as the next frame's reference.

```
 s_axis ──► stn_ingress ──► stn_band (current ring) ──window──► stn_snr ──► stn_tnr ──► m_axis
                                 │ pairs                      ▲ MC pixels     │
                                 └──────────► stn_me ─vectors─┘               └──► stn_wr ──► AXI AW/W/B
 AXI AR/R ──► stn_refrd ──► stn_band (reference ring) ──pairs──► stn_me
 APB ◄──► stn_regs (registers, frame contexts, interrupts, statistics) ──► every unit
```

### Features

- AXI4-Stream in and out, 48 bits (4 x RAW12), `tuser` start of frame and `tlast` end of line,
  frames from 16 x 8 up to MAX_WIDTH x MAX_HEIGHT (4096 x 4096 by default).
- Same-color 5x5 bilateral filter over a 9x9 footprint with mirrored edges, range weights scaled
  by an interpolated 16-segment noise profile, 100 weighted taps per clock.
- Motion search on a half-resolution luma proxy: full search over ±2 proxy pixels (even Bayer
  vectors within ±4) per 8x8 block, zero-vector bias and forced-zero mode.
- Motion-compensated blend with an interpolated motion LUT that falls back to spatial-only on
  large differences, scene cuts, the first frame and reconfiguration.
- Reference frames in memory as packed RAW12 in two ping-pong buffers, 128-bit AXI4 read and write
  masters, up to 8 outstanding 16-beat reads, no burst across 4 KB, read-after-write ordering per
  row, and a register slice on the read data channel.
- Recovery from short and long lines, missing and early start of frame, illegal geometry and AXI
  read or write errors without a hang; bad rows are tracked per row and never blended later.
- APB4 registers shadowed per frame, frame-done and error interrupts, per-frame motion-fallback
  count and mean best SAD.
- Every control output is known from the first cycle after reset, also when the block starts
  from an unknown state.
- Build parameters PIXELS_PER_CLOCK (4, or 2), MAX_WIDTH (256 to 8192), SEARCH_RANGE (1 to 3) and
  MAX_READS (2 to 16).

## Demosaic (stn_dm_top)

The demosaic takes the same RAW12 stream at four pixels per clock and 333 MHz
and sends 4 x RGB36 per clock. Green is interpolated along the edge with the
lower gradient, red and blue are rebuilt from color differences, and the
differences are smoothed by an edge-preserving chroma filter.

```
 s_axis ──► stn_ingress ──► raw ring ──► stn_dm_green ──► interp ring ──► stn_dm_rb ──► chroma ring ──► stn_dm_chroma ──► stn_dm_out ──► m_axis
 APB ◄──► stn_dm_regs (registers, two frame contexts, interrupts, statistics) ──► every unit
```

### Features

- AXI4-Stream in, 48 bits (4 x RAW12), and out, 144 bits (4 x RGB, 12 bits a color), with
  `tuser` start of frame and `tlast` end of line, frames from 16 x 8 to MAX_WIDTH x MAX_HEIGHT.
- Edge-directed green at R and B sites from horizontal and vertical gradients with a programmed
  threshold, and red and blue from color differences, horizontal and vertical at G sites and along
  the diagonal with the lower gradient at R and B sites, all four Bayer phases.
- Green carried in eighths and color differences in quarters of a DN between the stages.
- Chroma filter of 25 taps at 0, ±2 and ±4 pixels (9 x 9 footprint) with six symmetric spatial
  weights and a range weight from a 16-point table at the chroma distance over sigma, sigma from an
  interpolated 16-segment chroma noise profile at the center's green, normalized through the shared
  reciprocal table. With the filter off, R and B pass at the same latency.
- Three row rings of single-port RAMs (8, 5 and 11 rows), at most one access per RAM per clock,
  edges mirrored by row select and in the window registers. The line delay is 10 rows plus 61
  clocks.
- Per-beat credits into a 40-entry output FIFO in flops, so downstream backpressure pauses the
  chroma ring's reads and never stalls the filter pipeline.
- Full rate for back-to-back frames with no blanking when H ≥ 12 and W/P ≥ 40. Smaller frames are
  processed at a lower rate.
- The ingress of `stn_top`, so the same recovery from short and long lines, missing and early start
  of frame and illegal geometry. APB4 registers copied per frame into two contexts, frame-done and
  error interrupts, and per-frame counts of horizontal and vertical green decisions and flagged rows.
- Build parameters PIXELS_PER_CLOCK (4, or 2) and MAX_WIDTH (256 to 8192).

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file lists `rtl/stn_top.f` and `rtl/stn_dm_top.f`, shared localparams in `rtl/include/` |
| `sw/` | register headers for software, `stn_regs.h` and `stn_dm_regs.h` |
| `doc/` | interfaces (`interface.rst`, `dm_interface.rst`), design specifications, unit notes, implementation, verification plans, design review |
| `dv/` | reference models, scenarios, testbenches, checkers, gate-level benches, mutants |
| `syn/` | timing constraints (`stn_top.sdc`, `stn_dm_top.sdc`) and the layout settings (`syn/layout/`) |
| `formal/` | SymbiYosys proofs |
| `tools/` | the recipes that call the team's synthesis, layout, simulation and equivalence tools, with their versions |

## Building and testing

The test command is `make ci`, which runs:

- `make lint`: Verilator `-Wall` and slang on the eight shipped builds of `stn_top` and the four of
  `stn_dm_top`;
- `make test`: the self-tests of both reference models, then every top-level scenario, build
  variant and unit testbench of `dv/tests/ci.txt`, bit-exact against the reference models;
- `make elab`: the synthesis tool's design check (no latch, loop, undriven or multiply driven net);
- `make coverage`: line and branch coverage of each block's RTL on Verilator over the same tests,
  at least 90% each, and every cover property of the checkers hit;
- `make formal`: the SymbiYosys proofs of `formal/`;
- `make mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL.

Outside CI:

- `make synth` and `make synth-dm` synthesize the default build of `stn_top` and of `stn_dm_top`
  for ASAP7 at the slow corner.
- `make pnr` lays out the whole of `stn_top` at the default build with its units kept whole (layout
  `units`) under the OpenROAD flow scripts, at 333 MHz with the WC and BC corners, checks the
  reports, then proves the routed netlist equal to its synthesized netlist and that netlist equal
  to the RTL unit by unit, and runs the gate-level and X-start tests on the routed netlist.
  `units` is the sign-off layout. `make pnr PNR_LAYOUT=default` lays out the same build flat for
  comparison. `doc/implementation.rst` describes the flow.
- `make gls` and `make xstart` run smoke_small on a netlist, the second checking that no control
  output is unknown after reset.

The tools used for each step are listed in `tools/README.rst`. Python 3 with NumPy and SciPy runs
the models (`dv/requirements.txt`).

## Measured results

### Noise reduction (stn_top)

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Ingress ready after the first-frame prefetch, 3840x64 frames, 64-clock blanking, read latency 50 to 300, writes stalled 30% | never drops | 0 cycles low, also with background register reads | `make test` (throughput_target, throughput_target_reg_reads) |
| Steady-state variance, flat scene, spatial filter off, a = 0.25 | within 10% of a/(2−a)·σ² | 1.3% off | `make test` (variance_target) |
| Error against the floating-point model | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.271 DN, max 1.578 DN | `make test` (accuracy_target) |
| Interior blocks on the true vector, σ = 2% of full scale | ≥ 95% | 100% (900 of 900) | `make test` (motion_target) |

Layout of the whole block at the default build, 333 MHz (3,000 ps), slack after extraction of
the routed layout:

| Layout | Corner | Setup slack | Hold slack | Cells (without fill) | Cell area | Macros | Router DRC | Unrouted nets | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| units (sign-off) | WC | +400.3 ps | +40.8 ps | 521,426 | 227,627 µm² | 57 | 0 | 0 | `make pnr` |
| units (sign-off) | BC | +1,507.0 ps | +15.5 ps | | | | | | `make pnr` |
| default (flat), earlier RTL | WC | +419.9 ps | +52.4 ps | 519,477 | 226,139 µm² | 57 | 0 | 0 | `make pnr PNR_LAYOUT=default` |
| default (flat), earlier RTL | BC | +1,383.0 ps | +13.4 ps | | | | | | `make pnr PNR_LAYOUT=default` |

`units` is the sign-off layout, and the flat `default` layout is kept for comparison only: it ran
on the RTL before the spatial filter was split and was not repeated. The sign-off run was one call
of `make pnr` from an empty build folder on the release RTL (commit fdd1a7d, whose `stn_top`
sources are unchanged since). It took 31 minutes on 8 cores, 13.9 of them in the layout flow, and
every one of its 587 data ports has a minimum and a maximum delay. The same call ran every check
below.

| Sign-off check | Result | Measured by |
|---|---|---|
| Routed `units` netlist against its synthesized netlist | proved (26 s) | `make pnr` (pnr-lec-routed) |
| Synthesized `units` netlist against the RTL, module by module | every job proved (exit 0): the 25 variants of the spatial filter's tap (2 to 9 s each), its normalization (9 s), its lane with taps and normalization as boxes (20 s), stn_snr with its lanes as boxes (7 s), the 4 lane variants of stn_tnr (26 to 29 s) and stn_tnr with its lanes as boxes (5 s), stn_regs (13 s), stn_ingress (2 s), stn_band (59 s), stn_me (48 s), stn_wr (18 s), stn_refrd (3 s) and the logic around the units (1 s) | `make pnr` (pnr-lec-rtl) |
| smoke_small on the routed `units` netlist | passed | `make pnr` (pnr-gls) |
| Control outputs known from the first cycle after reset, started from X, on the routed netlist | passed, 2,349 cycles checked, none unknown | `make pnr` (pnr-gls) |
| smoke_small and the X-start check on the flat netlist of `make synth` | passed, 2,349 cycles checked, none unknown | `make gls`, `make xstart` |
| Routed `default` netlist against its synthesized netlist, earlier RTL | proved (37 s) | `make pnr-lec-routed PNR_LAYOUT=default` |

`make synth` reports 370,910 cells (81,673 registers), 57 fakeram macros and 214,958 µm² for the
default build, with a worst slack of +377 ps on fan-out wire loads before repair, on the ST·RCP
product of a spatial filter lane (`u_snr.g_pixel[0].u_lane.u_norm`, from the delayed ST into
`lo_bottom_s21`). The synthesis tool's own layout estimate is met by 392 ps, on the path from the
registered SAD hit of stn_regs into FRAME_COUNT (`sad_hit_q` to `frame_count_q`). The mean-SAD
sum, which met that estimate by 11 ps before its input was registered, is no longer among the 400
worst endpoints. The estimate varies from run to run (between 11 and 318 ps over the earlier
runs of this release), because the tool builds adders only as fast as the clock needs. The
synthesis inside `make pnr`, with the units and the spatial filter's pieces kept whole, reports
387,577 cells and a worst slack of +371 ps. The spatial filter is most of the area (157
multipliers per pixel, 628 per clock).

`make test` runs both model self-tests (203 and 93 checks), then 101 tests: 42 top-level
scenarios and build variants of `stn_top` and 15 runs of its unit testbenches, 31 top-level
scenarios, targets and build variants of the demosaic and 13 runs of its unit testbenches.
`make coverage` measures, over the same tests, 99.8% of lines (1,923 of 1,927) and 99.3% of
branches (864 of 870) of `stn_top`'s RTL, with six exclusions, each with its reason in
`dv/coverage/exclusions.txt`, and 100% of lines (633) and branches (236) of the demosaic's RTL,
and every one of the 108 cover properties of the checkers is hit. `make formal` passes 15 tasks
(11 proofs by k-induction, 4 cover checks). `make mutants` runs 42 deliberate faults: of the 30
rows of `stn_top`, 22 are caught by a test, 7 are proved equivalent (their proofs rerun on this
release's RTL) and one is waived (M30, whose proof passed before this release and is undecided on
it; the reason is in `dv/mutants/waivers.tsv`); of the 12 rows of the demosaic, 11 are caught and
M42 is proved equivalent. `.ci/run` took 11 minutes 35 seconds on 8 cores from a clean clone.

### Demosaic (stn_dm_top)

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| `s_axis_tready` after reset, 3840 x 64 frames back to back with no blanking, downstream always ready | never drops | 0 cycles low | `make test` (dm_throughput_target) |
| The same at the full-rate limits, 160 x 12 frames | never drops | 0 cycles low | `make test` (dm_full_rate_limits) |
| CPSNR against bilinear demosaic of the same mosaic, chroma filter off, four synthetic scenes with known RGB | at least +3 dB | +8.9 dB (slanted edges), +11.0 dB (steep edges), +16.4 dB (zone plate), +7.8 dB (colored texture) | `make test` (dm_cpsnr_target) |
| Standard deviation of R − G and B − G, flat gray patch at mid scale, σ = 2% of full scale on the mosaic, filter on against off | at most half | 0.423 and 0.450 | `make test` (dm_chroma_target) |
| Widening of the 10-90% transition of R − G across a step of +800 DN in R − G and −800 DN in B − G, same settings | at most 1 pixel | −0.06 pixel (1.72 against 1.79) | `make test` (dm_chroma_target) |
| Error against the floating-point model given the bit-exact green and diagonal decisions | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.244 DN, max 1.198 DN | `make test` (dm_accuracy_target) |
| Line delay in unstalled flow, 256 x 24 frames | 10 rows plus the specified pipeline latency | 10·W/P + 61 clocks at P = 4, + 62 at P = 2 | `make test` (dm_line_delay, dm_line_delay_ppc2) |

`make synth-dm` reports 442,879 cells (98,936 registers), 96 fakeram macros and 335,403 µm² for
the default build, with a worst slack of +396 ps on fan-out wire loads before repair, on the
normalization of a chroma filter pixel (`u_norm_recip.rcp` into `u_cb_norm.hi_top_s20`). The
synthesis tool's layout estimate is met by 641 ps, on a weighted product of a chroma tap. The row
rings take 264,181 µm² of macros. The demosaic has not been laid out.

## Release status

Release 1.0 of `stn_top` is declared. In the one sign-off call of `make pnr` above, layout,
routing, timing at both corners, port delays, the proof of the routed netlist against its
synthesized netlist, the module-by-module proof of that netlist against the RTL, the gate-level
test and the X-start check all pass, every feature of the requirements is built, and no known
issue below is a data corruption or a hang.

The demosaic `stn_dm_top` is complete in RTL and meets its targets in simulation, but it has no
layout, equivalence proof or formal proof yet, so it is not part of the release.

## Known issues

- stn_snr and stn_tnr are proved only through their kept pieces. stn_snr as one flat job was
  undecided (exit 2) after 2,540 s, and stn_tnr as one job was still open after 20 minutes with
  the two-stage ratio cell, where it had proved in 206 s with the earlier cell. The `units`
  synthesis therefore keeps the taps, lanes and normalization of stn_snr and the lanes of
  stn_tnr whole.
- A proof of the whole flat netlist against the RTL was undecided after 3,293 s, so the flat
  `default` layout is proved equal only to its synthesized netlist.
- The equivalence proof of mutant M30 (a reset value in stn_wr that no output shows) was undecided
  after 1,577 s and 1,443 s on this release's RTL, so the row is waived with its reason instead
  of counted as proved.
- Without any horizontal blanking the motion search adds R + 5 clocks per proxy row, which holds the
  input back about 0.3% of the time at W = 4096. With the target's 64 clocks of blanking there is no loss.
- Rows of 256 pixels or fewer, with 300-cycle memory latency, fetch and write back below 4 pixels
  per clock, because bursts stop at row ends. No target covers that case.
- The vectors of a block row that contains a flagged input row are searched on its zero-padded data.
  Rows inside the flag footprint are spatial-only; other rows of that block row blend with those
  vectors, limited by the motion table's fallback.
- Demosaic: no layout, no proof of a netlist against the RTL, no gate-level run and no formal
  proof yet. `make synth-dm` is its only implementation run.
- Demosaic: on edges between strongly saturated colors the color-difference interpolation does
  worse than bilinear. On slanted edges between primaries at 3800 and 300 DN the bit-exact model
  is 3.1 to 4.0 dB below bilinear, and with four times the color content of the CPSNR case's edge
  scenes it gains only +1.4 to +2.4 dB, below the 3 dB target. Neither scene is in
  dm_cpsnr_target. These figures come from scripts run on the model, not from a case in the
  repository.
- Demosaic: the row rings pack whole beats into 256-bit RAM words (62 fakeram7_256x256 macros
  instead of 96), but the chroma ring's 168-bit beat fits only once per word, so its 44 macros
  leave a third of their bits unused (design specification, Row RAM packing).
