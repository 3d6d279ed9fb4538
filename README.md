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
  masters, up to 8 outstanding 16-beat reads, no burst across 4 KB, read-after-write ordering per row.
- Recovery from short and long lines, missing and early start of frame, illegal geometry and AXI
  read or write errors without a hang; bad rows are tracked per row and never blended later.
- APB4 registers shadowed per frame, frame-done and error interrupts, per-frame motion-fallback
  count and mean best SAD.
- Build parameters PIXELS_PER_CLOCK (4, or 2), MAX_WIDTH (256 to 8192), SEARCH_RANGE (1 to 3) and
  MAX_READS (2 to 16).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file list `rtl/stn_top.f`, shared localparams in `rtl/include/stn_defs.vh` |
| `sw/stn_regs.h` | register header for software |
| `doc/` | interface (`interface.rst`), design specification, unit notes, verification plan, design review |
| `dv/` | reference model, scenarios, testbenches, checkers, mutants |
| `syn/` | timing constraints |
| `tools/` | the recipes that call the team's synthesis tool and simulator, with their versions |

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

`make synth` synthesizes the default build for ASAP7 at the slow corner. The tools used for each
step are listed in `tools/README.rst`. Python 3 with NumPy runs the model (`dv/requirements.txt`).

## Measured results

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Ingress ready after the first-frame prefetch, 3840x64 frames, 64-clock blanking, read latency 50 to 300, writes stalled 30% | never drops | 0 cycles low | `make test` (throughput_target) |
| Steady-state variance, flat scene, spatial filter off, a = 0.25 | within 10% of a/(2−a)·σ² | 1.3% off | `make test` (variance_target) |
| Error against the floating-point model | MAE ≤ 0.5 DN, max ≤ 2 DN | MAE 0.271 DN, max 1.578 DN | `make test` (accuracy_target) |
| Interior blocks on the true vector, σ = 2% of full scale | ≥ 95% | 100% (900 of 900) | `make test` (motion_target) |
| 333 MHz at the ASAP7 slow corner | no negative setup slack | met: worst slack +99 ps with fan-out wire loads before repair, 3 ps to spare by the layout estimate | `make synth` |

`make synth` also reports 361,151 cells (78,142 registers), 57 fakeram macros and 213,654 µm² for the
default build. The spatial filter is most of it (132 multipliers per pixel, 528 per clock).

`make test` runs 51 tests (36 top-level scenarios and build variants, 15 unit testbench runs) in
under a minute on 8 cores. `make coverage` measures 99.8% of lines and 99.3% of branches of the RTL
over the same tests, with six exclusions, each with its reason in `dv/coverage/exclusions.txt`. `make formal` proves 15 properties by k-induction, and `make mutants`
shows 22 of the 30 deliberate faults caught by a test and 8 proved equivalent.

## Known issues

- Place and route, equivalence of the routed netlist, the gate-level test and the X-start reset
  check (the release's `make pnr` step) have not been run; there is no `pnr` target yet.
- The synthesis layout estimate meets 333 MHz with only 3 ps to spare. The closest paths are the
  12x18 products of the range index in the spatial filter, whose shift amount fans out to 25 taps.
- Without any horizontal blanking the motion search adds R + 5 clocks per proxy row, which holds the
  input back about 0.3% of the time at W = 4096. With the target's 64 clocks of blanking there is no loss.
- Rows of 256 pixels or fewer, with 300-cycle memory latency, fetch and write back below 4 pixels
  per clock, because bursts stop at row ends. No target covers that case.
- The vectors of a block row that contains a flagged input row are searched on its zero-padded data.
  Rows inside the flag footprint are spatial-only; other rows of that block row blend with those
  vectors, limited by the motion table's fallback.
- A SCENE_CUT write in the very cycle of a frame's register snapshot is specified (the write wins)
  but not tested, because the stimulus files cannot place an access in that cycle.
- The floating-point model of the accuracy target uses NumPy only; SciPy is not installed here.
