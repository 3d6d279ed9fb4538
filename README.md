# Stancha-TNR

This repository holds four blocks for a camera pipeline: Stancha-TNR
(`stn_top`), a motion-compensated temporal and spatial noise-reduction engine
for RAW12 Bayer video, and three companion blocks, a demosaic with chroma
denoise (`stn_dm_top`), which turns the RAW12 stream into RGB, a dual-gain
HDR merge (`stn_hdr_top`), which merges a high-gain and a low-gain RAW12
capture into one linear RAW16 stream, and a local tone mapper
(`stn_ltm_top`), which compresses that RAW16 stream into RAW12 with a
Laplacian pyramid. They chain as HDR merge, tone mapper, noise reduction and
demosaic. Each is usable alone, and all four share the common cells in
`rtl/common/`: the ingress, the row ring store and schedule, the output cell
with its credit FIFO, the APB access, the table registers, the table
interpolation and the RAM wrapper.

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
 s_axis ──► stn_ingress ──► raw ring ──► stn_dm_green ──► interp ring ──► stn_dm_rb ──► chroma ring ──► stn_dm_chroma ──► stn_stream_out ──► m_axis
 APB ◄──► stn_dm_regs (registers, two frame contexts, interrupts, statistics) ──► every unit
```

### Features

- AXI4-Stream in, 48 bits (4 x RAW12), and out, 144 bits (4 x RGB, 12 bits a color), with
  `tuser` start of frame and `tlast` end of line, frames from 16 x 8 to MAX_WIDTH x MAX_HEIGHT.
- Edge-directed green at R and B sites from horizontal and vertical gradients with a programmed
  threshold, and red and blue from color differences, horizontal and vertical at G sites and along
  the diagonal with the lower gradient at R and B sites, all four Bayer phases.
- Green carried in eighths and color differences in quarters of a DN between the stages.
- A color-difference pair whose two differences disagree by more than 512 DN is split and the
  side whose green is nearer the center's is taken, limited to its samples' range, so edges
  between saturated colors keep their colors.
- Chroma filter of 25 taps at 0, ±2 and ±4 pixels (9 x 9 footprint) with six symmetric spatial
  weights and a range weight from a 16-point table at the chroma distance over sigma, sigma from an
  interpolated 16-segment chroma noise profile at the center's green, normalized through the shared
  reciprocal table. With the filter off, R and B pass at the same latency.
- Three row rings of single-port RAMs (8, 5 and 11 rows) with whole beats packed into 256-bit RAM
  words (5, 2 and 1 beats a word at P = 4), at most one access per RAM per clock, edges mirrored
  by row select and in the window registers. The line delay is 10 rows plus 61 clocks.
- Per-beat credits into a 40-entry output FIFO in flops, one cell with one pointer pair, so
  downstream backpressure pauses the chroma ring's reads and never stalls the filter pipeline.
- Full rate for back-to-back frames with no blanking when H ≥ 12 and W/P ≥ 40. Smaller frames are
  processed at a lower rate.
- The ingress of `stn_top`, so the same recovery from short and long lines, missing and early start
  of frame and illegal geometry. APB4 registers copied per frame into two contexts, frame-done and
  error interrupts, and per-frame counts of horizontal and vertical green decisions and flagged rows.
- Build parameters PIXELS_PER_CLOCK (4, or 2) and MAX_WIDTH (256 to 8192).

## HDR merge (stn_hdr_top)

The HDR merge takes a high-gain (HG) and a low-gain (LG) RAW12 capture of the
same scene at four pixels per clock each and 333 MHz, and sends one linear
RAW16 stream in HG digital numbers. Below HG's clip knee the output is HG,
towards the knee it blends into LG scaled by the gain ratio, and where the two
captures disagree by more than their noise the weight moves to LG, so a moving
object is never drawn from two captures.

```
 s_hg_axis ──► stn_ingress (HG) ──► HG ring ──┐                      ┌──► stn_hdr_motion ── wm ──┐
                                              ├── one read schedule ─┤                           ├──► stn_hdr_merge ──► stn_stream_out ──► m_axis
 s_lg_axis ──► stn_ingress (LG) ──► LG ring ──┘   (stn_hdr_ring)     └──► center pixels ─────────┘
 APB ◄──► stn_hdr_regs (registers, pairing of the streams, two frame contexts, interrupts, statistics) ──► every unit
```

### Features

- Two AXI4-Stream inputs, 48 bits (4 x RAW12) each, and one output of 64 bits (4 x RAW16), with
  `tuser` start of frame and `tlast` end of line, frames from 16 x 8 to MAX_WIDTH x MAX_HEIGHT.
- Black levels per stream, gain ratio R from 1.0 to 16.0 with 16 fraction bits, LG kept with 4
  fraction bits, weights with 10 fraction bits and the blend rounded half up into 16 bits.
- Saturation weight from a 16-point table at HG's raw level, and a motion weight per 2x2 quad
  from the 3 x 3 quad boxes of both streams clipped at CLIP, their difference over an
  interpolated 16-segment noise profile through the shared reciprocal and ratio cells, and a
  16-point motion table. Modes merge, HG only and LG only, and motion weighting on or off.
- Pairing of the two streams in clocks (PAIR_WINDOW): a late partner is dropped at full rate and
  never opens a pair of its own, an absent stream's rows are padded and flagged, and a stream that
  stops in mid-frame is ended after PAIR_WINDOW clocks, so a lost frame costs one flagged frame and
  a lasting skew never hangs or drifts. Flagged rows take the other stream alone.
- Two row rings of 10 rows (five 48-bit beats to a 256-bit RAM word, 20 macros), each with its
  own `tready`, read in lockstep by one schedule of the common ring cells, so either stream may
  lead by two rows with no stall. The line delay is 3 rows plus 38 clocks after the later
  stream's row, plus a frame start wait of 0 to 4 clocks (2 when LG joins HG's pair with no
  gap).
- The output cell of the demosaic (`stn_stream_out`), so backpressure pauses the ring reads and never
  stalls a pipeline. Full rate for back-to-back pairs with no blanking when W/P ≥ 21.
- The shared ingress on each stream, with its two pairing controls, so the same recovery from
  short and long lines, missing and early start of frame and illegal geometry. APB4 registers
  copied per pair into two contexts, frame-done and error interrupts with one error byte per
  stream, and per-frame counts of pixels with wm below one half, pixels with wsat = 0 and flagged
  rows of each stream.
- Build parameters PIXELS_PER_CLOCK (4, or 2) and MAX_WIDTH (256 to 8192).

## Local tone mapper (stn_ltm_top)

The tone mapper takes the linear RAW16 Bayer stream of the HDR merge at four
pixels per clock and 333 MHz and sends RAW12 Bayer with the framing of
`stn_top`'s input. It builds a Laplacian pyramid of log luma at quad
resolution as the rows stream in, compresses the base with a tone curve,
remaps the three detail levels, collapses the pyramid and applies the
resulting gain, the same for the four pixels of a 2x2 quad, to the delayed
raw pixels.

```
 s_axis ──► stn_ingress ─┬─► stn_ltm_luma ── G0 ──► stn_ltm_reduce x3 ──► G1, G2, G3 stores
                         │                                                     │
                         │                       stn_ltm_collapse (level 2, T on G3) ──► G'2 store
                         │                       stn_ltm_collapse (level 1)         ──► G'1 store
                         │                                                     │
                         └─► stn_ltm_ring (65 raw rows) ──► stn_ltm_luma ──► stn_ltm_collapse0 ──► stn_ltm_gain ──► stn_stream_out ──► m_axis
 APB ◄──► stn_ltm_regs (registers, two frame contexts, two statistics sets, interrupts) ──► every unit
```

### Features

- AXI4-Stream in, 64 bits (4 x RAW16), and out, 48 bits (4 x RAW12), with `tuser` start of
  frame and `tlast` end of line, frames from 64 x 64 to MAX_WIDTH x MAX_HEIGHT.
- Log luma G0 per quad from four programmed position weights, through a leading-one detector
  and a generated 64-segment log2 table with interpolation, in stops with 12 fraction bits.
- Three reduce levels with the 5 x 5 binomial filter and decimation, mirrored edges and odd
  level sizes, fed by the input as it arrives, and a one-row G0 buffer per luma unit so a quad
  with a padded pixel takes the G0 of the quad above.
- Tone curve of 33 half-stop knots on the base, three detail remaps of 17 quarter-stop knots
  that go on with their last segment's slope, expand with mirrored edges, and G'0 = G0 + c
  exactly for T(x) = x + c with identity remaps.
- Gain 2^g with g limited to GAIN_MIN and GAIN_MAX, through a generated exp2 table, rounded
  half up and clamped to 12 bits. Per-frame statistics: a 32-bin histogram of the base,
  gain-limited quads, clamped pixels and flagged rows, in two counting sets chosen by each row's
  context.
- A raw ring of 65 rows on the common ring cells (four 64-bit beats to a 256-bit word, one
  macro a row at W = 4096), read two rows at a time for the gain. Output row r starts when input
  row min(r + 61, H − 1) is written, so the line delay is 61 rows plus 32 clocks plus the frame
  start wait of 0 to 4 clocks.
- The common output cell under per-beat credits, so backpressure pauses the ring's read side and
  never stalls a pipeline. Full rate for back-to-back frames with no blanking when W/P ≥ 98.
- The shared ingress at 16-bit pixels with its per-beat pad mark, so the same recovery from short
  and long lines, missing and early start of frame and illegal geometry. APB4 registers copied
  per frame into two contexts, frame-done and error interrupts.
- Build parameters PIXELS_PER_CLOCK (4, or 2) and MAX_WIDTH (256 to 8192).

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file lists `rtl/stn_top.f`, `rtl/stn_dm_top.f`, `rtl/stn_hdr_top.f` and `rtl/stn_ltm_top.f`, common cells in `rtl/common/`, shared localparams in `rtl/include/` |
| `sw/` | register headers for software, `stn_regs.h`, `stn_dm_regs.h`, `stn_hdr_regs.h` and `stn_ltm_regs.h` |
| `doc/` | interfaces (`interface.rst`, `dm_interface.rst`, `hdr_interface.rst`, `ltm_interface.rst`), design specifications, unit notes, implementation, verification plans, formal proofs, design review |
| `dv/` | reference models, scenarios, testbenches, checkers, gate-level benches, mutants |
| `syn/` | timing constraints (`stn_top.sdc`, `stn_dm_top.sdc`, `stn_hdr_top.sdc`, `stn_ltm_top.sdc`) and the layout settings (`syn/layout/`) |
| `formal/` | SymbiYosys proofs |
| `tools/` | the recipes that call the team's synthesis, layout, simulation and equivalence tools, with their versions |

## Building and testing

The test command is `make ci`, which runs:

- `make lint`: Verilator `-Wall` and slang on the eight shipped builds of `stn_top` and the four
  each of `stn_dm_top`, `stn_hdr_top` and `stn_ltm_top`, and on `stn_ingress` alone with 16-bit
  pixels;
- `make test`: the self-tests of the four reference models, then every top-level scenario, target,
  build variant and unit testbench of `dv/tests/ci.txt`, bit-exact against the reference models;
- `make elab`: the synthesis tool's design check (no latch, loop, undriven or multiply driven net);
- `make coverage`: line and branch coverage of each block's RTL on Verilator over the same tests,
  at least 90% each, and every cover property of the checkers hit;
- `make formal`: the SymbiYosys proofs of `formal/`;
- `make mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL.

The six phases run side by side on one job slot per core (`CI_JOBS`), which the runners share
through make's jobserver. The case folders of `dv/tests/ci.txt` are prepared once, in
`build/ci/cases/`, and the test, coverage and mutant phases start when they are ready and copy
them instead of running the case builders again. Each phase's output is kept in `build/ci/` and
printed whole when the phase ends, and `make ci` ends with a line per phase and the count of
passed and failed phases.

Outside CI:

- `make synth`, `make synth-dm`, `make synth-hdr` and `make synth-ltm` synthesize the default
  build of `stn_top`, `stn_dm_top`, `stn_hdr_top` and `stn_ltm_top` for ASAP7 at the slow corner.
- `make pnr` lays out the whole of `stn_top` at the default build with its units kept whole (layout
  `units`) under the OpenROAD flow scripts, at 333 MHz with the WC and BC corners, checks the
  reports, then proves the routed netlist equal to its synthesized netlist and that netlist equal
  to the RTL unit by unit, and runs the gate-level and X-start tests on the routed netlist.
  `units` is the sign-off layout. `make pnr PNR_LAYOUT=default` lays out the same build flat for
  comparison. `make pnr-dm` (`make pnr PNR_DESIGN=stn_dm_top`) and `make pnr-hdr`
  (`make pnr PNR_DESIGN=stn_hdr_top`) do the same for the demosaic and the HDR merge, from the
  same layout settings and their own constraints. `doc/implementation.rst` describes the flow.
- `make gls` and `make xstart` run smoke_small on a netlist, the second checking that no control
  output is unknown after reset, and `gls-dm`, `xstart-dm`, `gls-hdr` and `xstart-hdr` do the same
  for the demosaic and the HDR merge.

The tools used for each step are listed in `tools/README.rst`. Python 3 with NumPy and SciPy runs
the models (`dv/requirements.txt`).

## Measured results

### Noise reduction (stn_top)

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Ingress ready after the first-frame prefetch, 3840x64 frames, 64-clock blanking, read latency 50 to 300, writes stalled 30% | never drops | 0 cycles low, also with background register reads | `make test` (throughput_target, throughput_target_reg_reads) |
| Steady-state variance, flat scene, spatial filter off, a = 0.25 | within 10% of a/(2−a)·σ² | 1.3% off | `make test` (variance_target) |
| Error against the floating-point model, 128x64 texture (σ 360 DN around 2048) moving 2 pixels along x, y or both each frame, 6 frames, noise σ² = 4 + L/4 DN², default tables (motion table from 192 down to zero at knot 6), MOTION_SHIFT 2 | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.251 DN, max 0.615 DN over 49,152 pixels | `make test` (accuracy_target) |
| The same, eight 128x32 scenes of six sinusoids (400 DN in all) around 2048 and ±150 DN of texture, moving 2 pixels right and down a frame, 6 frames each, noise σ = 30 DN, NOISE 4 + 3k DN, motion table 250 − 15k (25 at knot 15), MOTION_SHIFT 1 | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.243 DN, max 0.879 DN over 196,608 pixels | `make test` (accuracy_target_motion_tail) |
| The same motion table and MOTION_SHIFT, 48 128x32 scenes of six sinusoids of up to 400 DN each around 2048 and ±150 DN of per-pixel texture, moving 2 pixels right and down a frame, 6 frames each, noise σ = 30 DN, NOISE 4 + 3k DN each raised by up to 2 DN, SPATIAL_W 255 − 40(dy² + dx²) ± 20, RANGE 255 − 16k ± 8 | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.245 DN, max 1.197 DN over 1,179,648 pixels | `make test` (accuracy_target_motion_tail_scenes) |
| Interior blocks on the true vector, σ = 2% of full scale | ≥ 95% | 100% (900 of 900) | `make test` (motion_target) |

Layout of the whole block at the default build, 333 MHz (3,000 ps), slack after extraction of
the routed layout:

| Layout | Corner | Setup slack | Hold slack | Cells (without fill) | Cell area | Macros | Router DRC | Unrouted nets | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| units (sign-off) | WC | +560.3 ps | +47.4 ps | 544,431 | 228,861 µm² | 57 | 0 | 0 | `make pnr` |
| units (sign-off) | BC | +1,561.0 ps | +16.9 ps | | | | | | `make pnr` |
| default (flat), earlier RTL | WC | +419.9 ps | +52.4 ps | 519,477 | 226,139 µm² | 57 | 0 | 0 | `make pnr PNR_LAYOUT=default` |
| default (flat), earlier RTL | BC | +1,383.0 ps | +13.4 ps | | | | | | `make pnr PNR_LAYOUT=default` |

`units` is the sign-off layout, and the flat `default` layout is kept for comparison only: it ran
on the RTL before the spatial filter was split and was not repeated. The sign-off run was one call
of `make pnr` from an empty build folder on the RTL of commit 3223476, where the spatial filter
sends its pixel in 12.4 and the temporal blend works in 1/32 DN with a motion index of four
fraction bits. It took 54 minutes on 8 cores shared with test runs, 27.2 of them in the layout
flow, and every one of its 587 data ports has a minimum and a maximum delay. The clock reaches
the register clock pins 522 to 661 ps after `clk` at WC and 316 to 389 ps after it at BC. The
same call ran every check below. The run before, on the RTL of commit 7993744 with the 12-bit
filtered pixel, had +706.5 and +37.2 ps at WC and +1,574.0 and +15.8 ps at BC on 542,727 cells,
and the release layout before the ingress change (commit fdd1a7d) had +400.3 and +40.8 ps at WC
and +1,507.0 and +15.5 ps at BC on 521,426 cells.

| Sign-off check | Result | Measured by |
|---|---|---|
| Routed `units` netlist against its synthesized netlist | proved (34 s) | `make pnr` (pnr-lec-routed) |
| Synthesized `units` netlist against the RTL, module by module | every job proved (exit 0): the 25 variants of the spatial filter's tap (2 to 12 s each), its normalization (7 s), its lane with taps and normalization as boxes (12 s), stn_snr with its lanes as boxes (6 s), the 4 lane variants of stn_tnr (182 to 210 s) and stn_tnr with its lanes as boxes (4 s), stn_regs (12 s), stn_ingress (2 s), stn_band (43 s), stn_me (34 s), stn_wr (14 s), stn_refrd (2 s) and the logic around the units (1 s) | `make pnr` (pnr-lec-rtl) |
| smoke_small on the routed `units` netlist | passed | `make pnr` (pnr-gls) |
| Control outputs known from the first cycle after reset, started from X, on the routed netlist | passed, 2,349 cycles checked, none unknown | `make pnr` (pnr-gls) |
| smoke_small and the X-start check on the flat netlist of `make synth`, release RTL before the ingress change | passed, 2,349 cycles checked, none unknown | `make gls`, `make xstart` |
| Routed `default` netlist against its synthesized netlist, earlier RTL | proved (37 s) | `make pnr-lec-routed PNR_LAYOUT=default` |

`make synth` reports 370,910 cells (81,673 registers), 57 fakeram macros and 214,958 µm² for the
default build, with a worst slack of +377 ps on fan-out wire loads before repair, on the ST·RCP
product of a spatial filter lane (`u_snr.g_pixel[0].u_lane.u_norm`, from the delayed ST into
`lo_bottom_s21`). The synthesis tool's own layout estimate is met by 392 ps, on the path from the
registered SAD hit of stn_regs into FRAME_COUNT (`sad_hit_q` to `frame_count_q`). The mean-SAD
sum, which met that estimate by 11 ps before its input was registered, is no longer among the 400
worst endpoints. The estimate varies from run to run (between 11 and 318 ps over the earlier
runs of this release), because the tool builds adders only as fast as the clock needs. These
`make synth` figures are of the release RTL before the ingress change. The synthesis inside
`make pnr` on the current RTL, with the units and the spatial filter's pieces kept whole, reports
392,537 cells (83,402 registers) and a worst slack of +115 ps, on the top piece of the weight
product of a spatial filter tap (`u_snr.g_pixel[0].u_lane.g_tap[9].u_tap.piece_top_s13`), with
the layout estimate met by 760 ps. Every lane registers its own copy of its taps for those
products, so a window pixel drives the multipliers of one lane only. The spatial filter is most
of the area (157 multipliers per pixel, 628 per clock).

### Demosaic (stn_dm_top)

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| `s_axis_tready` after reset, 3840 x 64 frames back to back with no blanking, downstream always ready | never drops | 0 cycles low | `make test` (dm_throughput_target) |
| The same at the full-rate limits, 160 x 12 frames | never drops | 0 cycles low | `make test` (dm_full_rate_limits) |
| CPSNR against bilinear demosaic of the same mosaic, chroma filter off, four synthetic scenes with known RGB: slanted edges and steep edges between bands of four moderately saturated colors, RGB (2600, 2400, 1800), (900, 1000, 1300), (3000, 3100, 2900) and (1500, 1200, 900) DN, a gray zone plate of 2048 ± 1500 DN, and a colored texture around RGB (1800, 2048, 1600) DN | at least +3 dB | +10.8 dB (slanted edges), +12.4 dB (steep edges), +16.3 dB (zone plate), +7.8 dB (colored texture) | `make test` (dm_cpsnr_target) |
| The same on slanted edges between saturated red, green, blue and yellow at 3800 and 300 DN, two phases each | at least +3 dB | +6.5 and +6.3 dB (edges), +5.7 and +5.7 dB (steep edges) | `make test` (dm_saturated_edges) |
| Standard deviation of R − G and B − G, flat gray patch at mid scale, σ = 2% of full scale on the mosaic, filter on against off | at most half | 0.423 and 0.450 | `make test` (dm_chroma_target) |
| Widening of the 10-90% transition of R − G across a step of +800 DN in R − G and −800 DN in B − G, same settings | at most 1 pixel | −0.07 pixel | `make test` (dm_chroma_target) |
| Error against the floating-point model given the bit-exact green and diagonal decisions | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.244 DN, max 1.198 DN | `make test` (dm_accuracy_target) |
| Line delay in unstalled flow, 256 x 24 frames | 10 rows plus the specified pipeline latency | 10·W/P + 61 clocks at P = 4, + 62 at P = 2 | `make test` (dm_line_delay, dm_line_delay_ppc2) |
| Macro bits used in each row ring, default build | at least 60% | raw 75%, interp 84%, chroma 66% (5, 2 and 1 beats a 256-bit word) | `make synth-dm` (62 macros) |

Layout of the demosaic at the default build, 333 MHz (3,000 ps), slack after extraction of the
routed layout:

| Layout | Corner | Setup slack | Hold slack | Cells (without fill) | Cell area | Macros | Router DRC | Unrouted nets | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| units (sign-off) | WC | +788.5 ps | +36.0 ps | 632,018 | 257,890 µm² | 62 | 0 | 0 | `make pnr-dm` |
| units (sign-off) | BC | +1,598.0 ps | +12.6 ps | | | | | | `make pnr-dm` |

The sign-off run was one call of `make pnr-dm` from an empty build folder on the RTL of commit
3c80464, with the common output cell, APB access and table registers. It took 57 minutes on 8
cores shared with other layouts and test runs, 36.7 of them in the layout flow, and every one of
its 291 data ports has a minimum and a maximum delay. The same call ran every check below. The
same call on commit 67852e0, whose demosaic RTL is unchanged, gave the same figures and passed
the same checks, and its clock reaches the register clock pins 520 to 609 ps after `clk` at WC
and 311 to 382 ps after it at BC. The run before the common cells, on the RTL of commit
4bc4282, had +719.1 and +46.7 ps at WC and +1,599.0 and +14.9 ps at BC on 632,603 cells.

| Sign-off check | Result | Measured by |
|---|---|---|
| Routed `units` netlist against its synthesized netlist | proved (30 s) | `make pnr-dm` (pnr-lec-routed) |
| Synthesized `units` netlist against the RTL, module by module, each at the parameters of its place | every job proved (exit 0): the 3 ring stores (1 to 6 s), the 3 ring schedules (1 s each), the credit FIFO (5 s), the 25 variants of the chroma tap (2 to 4 s each), the 2 of its normalization (2 and 5 s), the chroma pixel with taps and normalizations as boxes (208 s), stn_dm_regs (9 s), stn_ingress (4 s), the 3 rings with their stores and schedules as boxes (2 to 3 s), stn_dm_green (8 s), stn_dm_rb (25 s), stn_dm_chroma with its pixels as boxes (64 s), the output cell with its FIFO as a box (2 s) and the logic around the units (2 s) | `make pnr-dm` (pnr-lec-rtl) |
| dm_smoke on the routed `units` netlist | passed | `make pnr-dm` (pnr-gls) |
| Control outputs known from the first cycle after reset, started from X, on the routed netlist | passed, 526 cycles checked, none unknown | `make pnr-dm` (pnr-gls) |

`make synth-dm` reports 456,464 cells (102,051 registers), 62 fakeram macros and 244,103 µm² for
the default build, with a worst slack of +350 ps on fan-out wire loads before repair, on the
normalization of a chroma filter pixel (`u_cb_norm.mag_s19` into `u_cb_norm.hi_top_s20`). The
synthesis tool's layout estimate is met by 634 ps. The row rings take 170,617 µm² of macros.
Before the rings packed whole beats into 256-bit words, the same run gave 442,879 cells (98,936
registers), 96 macros and 335,403 µm², of which 264,181 µm² were macros, and +396 ps. The
synthesis inside `make pnr-dm`, with the units and their pieces kept whole, reports 478,034 cells
and a worst slack of +326 ps.

### HDR merge (stn_hdr_top)

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Neither input `tready` drops after reset and the output carries 4 px/clk, 3840 x 64 pairs back to back with no blanking, downstream always ready, one skew per run (LG late by 431, 818 and 528 clocks, HG late by 854, 856 and 800) | never drops, 4 px/clk | 0 cycles low on either input, 737,280 pixels in 184,320 clocks with no idle clock | `make test` (hdr_throughput_target, _lg2, _lg3, _hg1, _hg2, _hg3) |
| The same at the full-rate limits, 84 x 8 pairs (W/P = 21) back to back, streams in step | never drops, 4 px/clk | 0 cycles low, 8,064 pixels in 2,016 clocks with no idle clock | `make test` (hdr_full_rate_limits) |
| Every output of a static noiseless ramp over the full range, LG made with the exact ratio, R programmed to the nearest register value | within R/2 + 1 DN | max 8.000 DN at R = 16 (limit 9), 2.000 at R = 4 (3), 3.129 at R = 5.3 (3.65) | `make test` (hdr_linearity_target) |
| Output standard deviation on static flat patches at eight levels, read and shot noise on each stream, noise table from the same sensor model | ≤ 1.1 σ_HG below the knee, ≤ 1.1 R·σ_LG where HG clips, ≤ 1% of pixels with wm < 1/2 | 0.969 to 1.025 σ_HG, 0.986 to 1.010 R·σ_LG, 0.107% | `make test` (hdr_noise_target) |
| Pixels of the moving region within 4σ of the LG-time scene, a bar 8 pixels wide and 64 rows tall that clips HG, moved 8 pixels between the captures | ≥ 95% with motion weighting, < 80% without | 100.00% and 70.37% of 1,728 pixels | `make test` (hdr_motion_target) |
| Error of the 16-bit output against the floating-point model, static scenes, and motion scenes given the bit-exact wm | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.008 DN, max 0.722 DN over 45,056 pixels | `make test` (hdr_accuracy_target) |
| Line delay in unstalled flow, 256-pixel rows, from the last beat of input row r of the later stream | 3 rows plus the specified pipeline latency | 3·W/P + 40 clocks at P = 4 and at P = 2 (38 clocks of pipeline and the joining stream's 2-clock frame start wait) | `make test` (hdr_line_delay, hdr_line_delay_ppc2) |

`make synth-hdr` reports 103,532 cells (21,844 registers), 20 fakeram7_256x256 macros and
70,941 µm² for the default build, with a worst slack of +507 ps on fan-out wire loads before
repair, on the reciprocal of a motion quad into its ratio cell (`u_motion.g_quad[1].u_recip.rcp`
into `u_ratio.high_s1`). The synthesis tool's layout estimate is met by 740 ps on the same path.
Before every gain and blend product got its own kept copy of its operand, the same run met the
layout estimate by only 3 ps, on the gain ratio's fan-out to the motion unit's products. These
`make synth-hdr` figures are of the RTL before the output stage, the table registers and the APB
access became common cells.

Layout of the HDR merge at the default build, 333 MHz (3,000 ps), slack after extraction of the
routed layout:

| Layout | Corner | Setup slack | Hold slack | Cells (without fill) | Cell area | Macros | Router DRC | Unrouted nets | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| units (sign-off) | WC | +1,103.0 ps | +55.6 ps | 145,898 | 74,638 µm² | 20 | 0 | 0 | `make pnr-hdr` |
| units (sign-off) | BC | +1,701.0 ps | +16.9 ps | | | | | | `make pnr-hdr` |

The sign-off run was one call of `make pnr-hdr` from an empty build folder on the RTL of commit
5143bf1, with the common output cell, table registers and APB access. It took 32 minutes on 8
cores shared with other jobs, 13.8 of them in the layout flow, and every one of its 263 data
ports has a minimum and a maximum delay. The same call on commit 67852e0, whose HDR merge RTL is
unchanged, gave the same figures and passed the same checks, and its clock reaches the register
clock pins 271 to 334 ps after `clk` at WC and 159 to 210 ps after it at BC. The synthesis inside it, with the units, the ring,
FIFO, reciprocal and ratio cells and the merge lanes kept whole, reports 104,567 cells (21,958
registers) and a worst slack of +516 ps. The same call ran every check below.

| Sign-off check | Result | Measured by |
|---|---|---|
| Routed `units` netlist against its synthesized netlist | proved (18 s) | `make pnr-hdr` (pnr-lec-routed) |
| Synthesized `units` netlist against the RTL, module by module, each at the parameters of its place | every job proved (exit 0): the 2 ring stores (19 and 8 s), the ring schedule (5 s), the credit FIFO (10 s), the 2 reciprocal and 2 ratio cells (2 to 14 s), the 4 merge lanes (7 to 16 s), stn_hdr_regs (18 s), the 2 ingresses (3 s each), stn_hdr_ring (3 s), stn_hdr_motion with its reciprocal and ratio cells as boxes (291 s), stn_hdr_merge with its lanes as boxes (3 s), the output cell (3 s) and the logic around the units (3 s) | `make pnr-hdr` (pnr-lec-rtl) |
| hdr_smoke on the routed `units` netlist | passed | `make pnr-hdr` (pnr-gls) |
| Control outputs known from the first cycle after reset, started from X, on the routed netlist | passed, 470 cycles checked, none unknown | `make pnr-hdr` (pnr-gls) |

### Local tone mapper (stn_ltm_top)

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| `s_axis_tready` after reset and the output rate, three 3840 x 128 frames back to back with no blanking, downstream always ready | never drops, 4 px/clk | 0 cycles low, 1,474,560 pixels in 368,640 clocks with no idle clock | `make test` (ltm_throughput_target) |
| The same at the full-rate width limit, 392-pixel rows (W/P = 98) | never drops, 4 px/clk | 0 cycles low, 82,320 pixels in 20,580 clocks with no idle clock | `make test` (ltm_full_rate_limits) |
| Every output with T(x) = x − 4, identity remaps and open gain limits, a textured HDR scene and a full 16-bit ramp | equal to min(round(in/16), 4095) | 0 of 98,304 pixels differ | `make test` (ltm_identity_target) |
| Error of the 12-bit output against the floating-point model, compressive T and non-identity remaps | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.259 DN, max 1.611 DN over 65,536 pixels | `make test` (ltm_accuracy_target) |
| Interior texture contrast and ratio of region means, two regions 10 stops apart with ±10% texture at 4 to 16 px, T of slope 1/2, identity remaps | contrast within 15% of the input's, ratio within 10% of 2^5 | −7.3% (dark) and −9.5% (bright), ratio 31.99 | `make test` (ltm_contrast_target) |
| Overshoot beside an 8-stop step, T of slope 1/2, remaps of slope 1/4 above one stop, against identity remaps | at most half | 954 DN against 2,412 DN, ratio 0.396 | `make test` (ltm_halo_target) |
| Line delay in unstalled flow, from the last beat of input row r + 61 to the first beat of output row r, back-to-back frames at the full-rate width limit | 61 rows plus the specified pipeline latency | 32 clocks plus the frame start wait q = 4 on every row measured, at P = 4 (392-pixel rows) and P = 2 (64-pixel rows) | `make test` (ltm_line_delay, ltm_line_delay_ppc2) |

`make synth-ltm` reports 246,347 cells (56,794 registers), 136 fakeram macros and 357,272 µm²
for the default build, with a worst slack of +212 ps on fan-out wire loads before repair, on a
pixel product of the gain unit (`u_gain.g_pixel[0].prod_s6`), and the synthesis tool's layout
estimate met by 125 ps. The first run missed by 86 ps on the same products, because synthesis had
joined the two equal copies of a quad's gain mantissa into one flop driving both pixels' products.
The copies are now kept apart, as are the output-side luma unit's per-quad context flops. The
tone mapper has not been laid out, and no netlist of it has been proved against its RTL.

### Tests of the four blocks

`make test` runs the four model self-tests (257, 97, 135 and 159 checks), then 244 tests: 50
top-level scenarios and build variants of `stn_top` and 15 runs of its unit testbenches, 35
top-level scenarios, targets and build variants of the demosaic and 19 runs of its unit
testbenches, 73 top-level scenarios, targets and build variants of the HDR merge (8 of them
seeded reruns) and 2 runs of its unit testbench, 38 of the tone mapper and 4 runs of its unit
testbenches, and 4 runs each of the testbenches of the table interpolation cell and the shared
ingress. `make coverage` measures, over the same tests, each block's own RTL and the common cells
that two or more blocks build: `stn_top` 99.7% of lines (1,505 of 1,509) and 99.4% of branches
(619 of 623), the demosaic 100% (453 lines, 193 branches), the HDR merge 100% (569 lines, 220
branches), the tone mapper 100% (1,440 lines, 576 branches) and the common cells 100% (751 lines,
381 branches), with eight exclusions, each with its reason in `dv/coverage/exclusions.txt`, and
every cover property and covergroup bin of the checkers (172 in all) is hit. `make formal`
passes 35 tasks (25 proofs by k-induction, 10 cover checks). `make mutants` runs 106 deliberate
faults: of the 30 rows of `stn_top`, 22 are caught by a test, 7 are proved equivalent and one is
waived (M30); of the 30 rows of the demosaic, 26 are caught and 4 are proved equivalent; of the
30 rows of the HDR merge, 24 are caught and 6 are proved equivalent; of the 16 rows of the tone
mapper, 13 are caught, 2 are proved equivalent and one is waived (M98). The reasons of both
waivers are in `dv/mutants/waivers.tsv`. `.ci/run` took 25 minutes 48 seconds on 8 cores from a
clean clone of commit dd9f04b with an empty HOME, with all of the above passing, while another
clean-clone run shared the machine for most of that time. Its `make ci` line gave 1,336 s, of
which the first 260 s prepared the case folders. The phases took lint 159 s, test 658 s, elab
20 s, coverage 1,076 s, formal 226 s and mutants 547 s, the test, coverage and mutant phases
counted from the end of that preparation.

## Release status

Release 1.0 of `stn_top` is declared. Its register file uses the common APB access and table
register cells. It shares the ingress with the companion blocks at a pixel width of 12 bits and
leaves the HDR merge's pairing controls and the pad mark unused. The reconfiguration flush waits
until both frame contexts are closed, no reference row is being queried, read or unpacked, and
the band and the proxy builder have counted the last fetched reference entry. The temporal blend
works in 1/32 DN on a 12.4 filtered pixel, so the accuracy target holds for the motion tables of
its tests, which end at 25 or at zero; a last knot of 100 or more can miss it (see Known issues).
The sign-off call of `make pnr` above ran on the RTL of commit 3223476, which differs from the
current RTL only in where the width of a beat of filtered pixels is declared. In that call the
layout, routing, timing at both corners, port delays, the proof of the routed netlist against its
synthesized netlist, the module-by-module proof of that netlist against the RTL, the gate-level
test and the X-start check all passed. Its tests pass in `make test` on the current RTL.

Release 1.0 of the demosaic `stn_dm_top` is declared. Its output stage, APB access and table
registers have since become common cells, and the sign-off call of `make pnr-dm` above ran again
on that RTL. Its row rings pack whole beats into RAM words (62 macros, every ring at least 60%
used), its output FIFO is one cell, the saturated-edge
case meets the CPSNR target, its context handling, credit FIFO and ring ownership are proved by
`make formal`, its 30 mutant rows are each caught by a test or proved equivalent, and in the one
sign-off call of `make pnr-dm` above the layout, both corners, port delays, every proof, the
gate-level test and the X-start check pass. Every feature of its plan is built, and no known
issue below is a data corruption or a hang.

Release 1.0 of the HDR merge `stn_hdr_top` is declared. Its output stage, table registers and
APB access are the common cells, it meets every target in simulation, including 42 pairs back to
back with lost frames and row errors at three seeds, its pairing, lockstep rings and output FIFO
are proved by `make formal`, its 30 mutant rows are each caught by a test or proved equivalent,
and in the one sign-off call of `make pnr-hdr` above the layout, both corners, port delays,
every proof, the gate-level test and the X-start check pass. Every feature of its plan is built,
and no known issue below is a data corruption or a hang.

The local tone mapper `stn_ltm_top` is complete in RTL on the common cells and meets every
target of its plan in simulation, with 100% line and branch coverage of its units, and
`make synth-ltm` meets 333 MHz. It has no layout, netlist equivalence proof or formal proof yet,
so it is not part of the release.

## Known issues

- stn_snr and stn_tnr are proved only through their kept pieces. stn_snr as one flat job was
  undecided (exit 2) after 2,540 s, and stn_tnr as one job was still open after 20 minutes with
  the two-stage ratio cell, where it had proved in 206 s with the earlier cell. The `units`
  synthesis therefore keeps the taps, lanes and normalization of stn_snr and the lanes of
  stn_tnr whole.
- A proof of the whole flat netlist against the RTL was undecided after 3,293 s, so the flat
  `default` layout is proved equal only to its synthesized netlist. It was not laid out again
  on the current RTL.
- The equivalence proof of mutant M30 (a reset value in stn_wr that no output shows) was undecided
  after 1,577 s and 1,443 s on this release's RTL, so the row is waived with its reason instead
  of counted as proved.
- Without any horizontal blanking the motion search adds R + 5 clocks per proxy row, which holds the
  input back about 0.3% of the time at W = 4096. With the target's 64 clocks of blanking there is no loss.
- Rows of 256 pixels or fewer, with 300-cycle memory latency, fetch and write back below 4 pixels
  per clock, because bursts stop at row ends. No target covers that case.
- The accuracy target (max ≤ 2 DN against the floating-point model) is missed for motion tables
  whose last knot M[15] is large. Near the table's end the blend multiplies the spatial filter's
  own fixed-point error by about M[15]/16 (design specification, Temporal blend). Probes of the
  bit-exact model over the 48 scenes of accuracy_target_motion_tail_scenes, with the motion table
  a linear ramp from 250 at knot 0 to M[15] and the rest of the case unchanged, gave a maximum of
  2.006 DN for M[15] = 100 at MOTION_SHIFT 0 (1.803 DN at 1), 3.603 and 2.525 DN for M[15] = 180
  at MOTION_SHIFT 0 and 1, and 4.788 and 3.858 DN for M[15] = 255, with MAE 0.245 to 0.284 DN in
  every case. M[15] = 25 gives 0.845 and 1.197 DN. The probe reproduces the case's own figures at
  M[15] = 25 and MOTION_SHIFT 1; it is not in the test list and has no make target.
- The vectors of a block row that contains a flagged input row are searched on its zero-padded data.
  Rows inside the flag footprint are spatial-only; other rows of that block row blend with those
  vectors, limited by the motion table's fallback.
- Demosaic: the chroma ring's 168-bit beat fits only once into a 256-bit word, so its 44 macros
  use 66% of their bits (design specification, Row RAM packing).
- Demosaic: the ring's data path (word packing, held words, window select and mirroring) is
  covered by simulation only, and the whole demosaic netlist is proved against the RTL module by
  module, not in one job.
- HDR merge: the formal proofs cover the pairing, the rings and the output FIFO, not the motion
  and merge arithmetic. The ring proof shows both rings read the same row number with the same
  context, and that every row of a window belongs to the center row's frame is checked in
  simulation only. The pairing proof assumes that while one stream has an older frame open the
  other has written at most 3 rows of the newest pair, which follows from the lockstep rings and
  is asserted in the HDR testbench but not proved (formal notes, HDR merge).
- HDR merge: the line delay is not one figure. It includes the frame start wait q of 0, 2 or 4
  clocks, the beats queued behind a start beat while its pairing request is answered, which
  depends on whether the stream opens or joins the pair and on the idle clocks after its start
  beat. For gap-free streams where LG joins HG's pair it is 3·W/P + 40 clocks (design
  specification, Line delay).
- HDR merge: the noise target's sensor model draws the shot noise of the two streams
  independently. A dual-gain sensor reads the same charge twice, so their shot noise is shared,
  and no case models that.
- HDR merge: the case builder knows a ring hold only within a range and does not model the
  clocks in which the ingress pads a short row, so hdr_random_pairs drains after every pair, and
  hdr_random_pairs_b2b keeps its skews 56 clocks clear of the window end and its short rows within
  12 beats of W/P.
- HDR merge: the equivalence tool gave no answer on mutants M61 and M62 of stn_hdr_motion after
  1,549 s and on M77 after 600 s, and on M81 it reported a difference at a port the row cannot
  reach, which comes from the power-up value of a register without reset. These four are proved
  equivalent by Yosys's equivalence passes instead (`dv/mutants/equiv/stn_hdr_motion_equiv.sh`).
- The equivalence tool's reading of stn_ingress reports one constant x in the reference, which the
  proof treats as free, so the netlist's value in its place is not checked. The source of the x
  was not found.
- The common ring store and schedule do not build when a whole row fits in one RAM word (for
  example MAX_WIDTH 16 at P = 4). No shipped build of any block has such rows.
- The elaboration check warns that a table read can pass the end of its array in
  `stn_lut_interp` at 33 and 17 knots (the tone mapper's tables, whose index is limited before
  the read) and in `stn_ram_sp` at the tone mapper's MAX_WIDTH 256 build. It passes, and the
  warnings were not removed.
- Tone mapper: no layout, no proof of a netlist against the RTL and no formal proof yet.
  `make synth-ltm` is its only implementation run.
- Tone mapper: the accuracy target holds with up to 1.87 DN over four seeds of its scene, but
  the 12 fraction bits of G' and g leave little room. With small details boosted twice by the
  remaps the floating-point models give a maximum of 2.26 to 2.30 DN near full scale, where one
  LSB of g is about 0.7 DN. No case runs that setting.
- Tone mapper: the halo target is one figure over both sides of the step (0.396). Taken side by
  side, the dark side's undershoot is 0.522 of that with identity remaps, and the result depends
  on the remap's slope.
- Tone mapper: no case fills the G2 or G3 store, so their cover points were dropped. Whether
  they can fill was not worked out; their sizes are the design specification's (Level stores).
- Tone mapper: its 16 mutant rows landed on the collapse, gain, luma and reduce units only, so no
  row tests the level stores, the raw ring or the register files. M98 (a reset value of
  stn_ltm_collapse0 that the first row start always overwrites) is waived, with its reason in
  `dv/mutants/waivers.tsv`, after its proof gave no answer in 1,688 s.
- Tone mapper: the line delay includes the frame start wait q = max(4 − g, 0) clocks, g being the
  source's idle clocks after the frame's start beat, as in the HDR merge (design specification,
  Line delay).
