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
| 333 MHz at the ASAP7 slow corner | no negative slack | see below | `make synth` |

## Known issues

See the list at the end of `doc/verification.rst`.
