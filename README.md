# Stancha-TNR

Stancha-TNR is a motion-compensated temporal and spatial noise-reduction
engine for RAW12 Bayer video. It takes four pixels per clock at 333 MHz on
ASAP7 (1.33 Gpix/s peak), filters every pixel with a same-color bilateral
filter, blends it with a motion-compensated pixel of the previous denoised
frame, and writes the result back to memory as the next frame's reference.

```
 s_axis ──► stn_ingress ──► stn_band (current ring) ──window──► stn_snr ──► stn_tnr ──► m_axis
                                 │ pairs                      ▲ MC pixels     │
                                 └──────────► stn_me ─vectors─┘               └──► stn_wr ──► AXI AW/W/B
 AXI AR/R ──► stn_refrd ──► stn_band (reference ring) ──pairs──► stn_me
 APB ◄──► stn_regs (registers, frame contexts, interrupts, statistics) ──► every unit
```

## Features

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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file list `rtl/stn_top.f`, shared localparams in `rtl/include/` |
| `sw/stn_regs.h` | register header for software |
| `doc/` | interface (`interface.rst`), design specification, unit notes, implementation, verification plan, design review |
| `dv/` | reference models, scenarios, testbenches, checkers, gate-level benches, mutants |
| `syn/` | timing constraints and the layout settings (`syn/layout/`) |
| `formal/` | SymbiYosys proofs |
| `tools/` | the recipes that call the team's synthesis, layout, simulation and equivalence tools, with their versions |

## Building and testing

The test command is `make ci`, which runs:

- `make lint`: Verilator `-Wall` and slang on the eight shipped builds;
- `make test`: the reference model's self-test, then every top-level scenario, build variant and
  unit testbench of `dv/tests/ci.txt`, bit-exact against the reference model;
- `make elab`: the synthesis tool's design check (no latch, loop, undriven or multiply driven net);
- `make coverage`: line and branch coverage of the RTL on Verilator over the same tests, at least 90%,
  and every cover property of the checkers hit;
- `make formal`: the SymbiYosys proofs of `formal/`;
- `make mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL.

Outside CI:

- `make synth` synthesizes the default build for ASAP7 at the slow corner.
- `make pnr` lays out the whole block at the default build with its units kept whole (layout
  `units`) under the OpenROAD flow scripts, at 333 MHz with the WC and BC corners, checks the
  reports, then proves the routed netlist equal to its synthesized netlist and that netlist equal
  to the RTL unit by unit, and runs the gate-level and X-start tests on the routed netlist.
  `make pnr PNR_LAYOUT=default` lays out the same build flat. `doc/implementation.rst` describes
  the flow.
- `make gls` and `make xstart` run smoke_small on a netlist, the second checking that no control
  output is unknown after reset.

The tools used for each step are listed in `tools/README.rst`. Python 3 with NumPy and SciPy runs
the models (`dv/requirements.txt`).

## Measured results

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
| units (sign-off) | WC | +359.9 ps | +49.4 ps | 540,506 | 228,003 µm² | 57 | 0 | 0 | `make pnr` |
| units (sign-off) | BC | +1,370.0 ps | +11.5 ps | | | | | | `make pnr` |
| default (flat), earlier RTL | WC | +419.9 ps | +52.4 ps | 519,477 | 226,139 µm² | 57 | 0 | 0 | `make pnr PNR_LAYOUT=default` |
| default (flat), earlier RTL | BC | +1,383.0 ps | +13.4 ps | | | | | | `make pnr PNR_LAYOUT=default` |

The `units` layout ran once through `make pnr` from an empty build folder, on the RTL with the
split spatial filter and the registered mean SAD, and every one of its 587 data ports has a
minimum and a maximum delay. Its flow took 11.5 minutes on 8 cores, and `make pnr` ran the
checks below on it. The flat layout ran on the RTL before these changes and was not repeated.

| Sign-off check | Result | Measured by |
|---|---|---|
| Routed `units` netlist against its synthesized netlist | proved (29 s) | `make pnr` (pnr-lec-routed) |
| Synthesized `units` netlist against the RTL, module by module | every job proved (exit 0): the 25 tap variants (2 to 14 s), the normalization, the lane and stn_snr with its lanes as boxes, the 4 lane variants of stn_tnr and stn_tnr, the other six units and the logic around the units; the longest was stn_band at 73 s | `make pnr` (pnr-lec-rtl) |
| smoke_small on the routed `units` netlist | passed | `make pnr` (pnr-gls) |
| Control outputs known from the first cycle after reset, started from X | passed, 2,349 cycles checked, none unknown | `make pnr` (pnr-gls) |
| smoke_small and the X-start check on the flat netlist of `make synth` | passed, 2,349 cycles checked, none unknown | `make gls`, `make xstart` |
| Routed `default` netlist against its synthesized netlist, earlier RTL | proved (37 s) | `make pnr-lec-routed PNR_LAYOUT=default` |

`make synth` reports 370,910 cells (81,673 registers), 57 fakeram macros and 214,958 µm² for the
default build, with a worst slack of +377 ps on fan-out wire loads before repair, on the ST·RCP
product of a spatial filter lane (`u_snr.g_pixel[0].u_lane.u_norm`, from the delayed ST into
`lo_bottom_s21`). The synthesis tool's own layout estimate is met by 392 ps, on the path from the
registered SAD hit of stn_regs into FRAME_COUNT (`sad_hit_q` to `frame_count_q`). The mean-SAD
sum, which met that estimate by 11 ps before its input was registered, is no longer among the 400
worst endpoints. The estimate varies from run to run (between 11 and 318 ps over the earlier
runs of this release), because the tool builds adders only as fast as the clock needs. The worst WC setup path of the routed
`units` layout is the APB read (`paddr[5]` to `prdata_q`) at +359.9 ps. The spatial filter is
most of the area (157 multipliers per pixel, 628 per clock).

`make test` runs 57 tests (42 top-level scenarios and build variants, 15 unit testbench runs) in
under three minutes on 8 cores. `make coverage` measures 99.8% of lines (1,923 of 1,927) and 99.3%
of branches (864 of 870) of the RTL over the same tests, with six exclusions, each with its reason
in `dv/coverage/exclusions.txt`. `.ci/run` took 7 minutes 54 seconds on 8 cores.
`make formal` passes 15 tasks (11 proofs by k-induction, 4 cover checks), and `make mutants` shows 22 of the 30
deliberate faults caught by a test, 7 proved equivalent (their proofs rerun on this release's RTL)
and one waived (M30, whose proof passed before this release and is undecided on it; the reason is
in `dv/mutants/waivers.tsv`).

## Release status

Release 1.0 is not declared. In the sign-off run of `make pnr` above, layout, timing at both
corners, routing, port delays, the proof of the routed netlist against its synthesized netlist,
the module-by-module proof of that netlist against the RTL, the gate-level test and the X-start
check all pass.

## Known issues

- stn_snr and stn_tnr are proved only through their kept pieces. stn_snr as one flat job was
  undecided (exit 2) after 2,540 s, and stn_tnr as one job was still open after 20 minutes with
  the two-stage ratio cell, where it had proved in 206 s with the earlier cell. The `units`
  synthesis therefore keeps the taps, lanes and normalization of stn_snr and the lanes of
  stn_tnr whole. Its synthesis gives 215,978 µm² against 214,958 µm² for the flat `make synth`.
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
