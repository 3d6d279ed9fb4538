Spatial filter
==============

``stn_snr`` takes one window beat per clock and returns the P filtered pixels
of that beat exactly SNR_LAT (25) clocks later. There is no backpressure and no
state beyond the pipeline, so the valid bit is the only flop chain that is
reset. The sideband is delayed unchanged next to it.

Each output pixel has its own lane of 25 taps, and the lanes run side by side.
We register the window once on entry and delay one copy of it to the product
stage, because the P lanes share most of its columns. The distances, ratios and
weights are per tap and live in the lanes.

The filter is split into modules that synthesis keeps whole, so that each can
be proved against its RTL on its own:

================== ===========================================================
Module             Contents
================== ===========================================================
``stn_snr``        valid chain, sideband delay, window register and its delay,
                   the context fields, SPATIAL_W per lane, P lanes, output pad
``stn_snr_pixel``  one lane: NOISE interpolation, clamp and sigma reciprocal,
                   25 taps, the three adder trees (``stn_snr_tree``) and the
                   normalization
``stn_snr_tap``    one tap: distance, copies of the reciprocal and msb, the
                   ratio (``stn_ratio``), range weight, ``w`` and the two
                   pieces of ``w·t``
``stn_snr_norm``   ST from the piece sums, the SW reciprocal, ST·RCP, the
                   truncated shift and the output select
================== ===========================================================

A lane and a tap have no parameters. Every port is a slice of the window or a
registered field, so one RTL module serves all their places, and each piece
is proved against it on its own (see the verification plan, section Gate
level and equivalence).

A value that many products of a stage read is registered once more near them,
one copy per group of readers, so that no register drives the multipliers of a
whole lane: the sigma reciprocal and its msb are copied for every tap,
SPATIAL_W for every lane, and the window pixels of each lane's 25 taps are
registered again at stage 12 for its ``w·t`` products, so that a window pixel
drives the multipliers of one lane. The copies carry the ``keep`` attribute, because
synthesis otherwise joins registers that always hold the same value in a flat
build.

The context bit of every beat is read from the sideband delay line, which
carries the beat's sideband down the pipeline. Each field (NOISE, RANGE,
SPATIAL_W and SPATIAL_EN) is picked from the two contexts with the bit of the
beat one stage before the field is used, and the pick is registered. The
select and its fan-out then stay out of the multiply stages. SPATIAL_W is
picked and registered in each lane.
A frame's context is not reloaded while its beats are in flight, so beats of
two frames can follow each other with no gap.

Ports
-----

=================== ===== ============== ================================================
Signal              Dir   Width          Meaning
=================== ===== ============== ================================================
clk                 in    1
rst_n               in    1              resets the valid chain only
regs_cfg            in    2·CFG_W        both contexts
band_win_valid      in    1
band_win_data       in    WIN_W          pixel (a, b) at [(a·(P+8)+b)·12 +: 12]
band_win_side       in    SIDE_W         context in SIDE_CTX
snr_valid           out   1              band_win_valid delayed by SNR_LAT
snr_data            out   16P            pixel i at [16i +: 16], 12.4 DN
snr_side            out   SIDE_W         band_win_side delayed by SNR_LAT
=================== ===== ============== ================================================

Pixel i of a beat takes its center from window row 2, column i + 4, and tap
k = 5a + b from row a, column i + 2b.

Pipeline
--------

Stage n is the logic that loads the registers n clocks after the input. The
cell latencies (LUT_LAT 2, RECIP_LAT 3, RATIO_LAT 2) set the stage numbers
below, and the RTL derives them from the include file.

====== ==================================================================
Stage  Work
====== ==================================================================
1      window and context bit registered
2      distance ``|t − c|`` for every tap, NOISE knot select
3      NOISE interpolation gives the raw sigma
4–6    sigma clamped to 16 on its way into the reciprocal (normalize,
       table, interpolate)
7      reciprocal and msb copied for every tap
8      ``stn_ratio`` first stage: ``d·r[17:9]``, ``d·r[8:0]``, msb − 4 and
       2^(msb−4)
9      ``stn_ratio`` second stage: the two products and the rounding bit
       added and shifted
10–11  RANGE knot select and interpolation, saturation flag carried along
12     range weight or 16·RANGE[16], times SPATIAL_W (w, 20 bits)
13     ``w[19:10]·t`` and ``w[9:0]·t``, first level of the SW tree
14–17  levels 1 to 4 of the two piece trees, SW levels 2 to 5 (SW at 17)
18     level 5 of the piece trees, first stage of the SW reciprocal
19     ST from the two piece sums, second stage of the SW reciprocal
20     last stage of the SW reciprocal, ST delayed one clock to meet it
21     ST[36]·RCP, ST[35:27]·RCP, ST[26:18]·RCP, ST[17:9]·RCP and
       ST[8:0]·RCP
22     products added, giving ST[36:18]·RCP and ST[17:0]·RCP
23     halves added, the low 13 bits dropped
24     shift by msb(SW), overflow flag
25     clamp to 65520, bypass select
====== ==================================================================

The adder trees pair neighbours at each level and pass an odd term through, so
25 terms take five levels, one add per clock.

The ratio ``(d·r + 2^(e+2)) >> (e+3)``, e = msb(sigma), is computed as
``(floor(d·r / 64) + 2^s) >> (s+1)`` with s = e − 4. The clamp keeps e at 4
or more and a 12-bit sigma keeps it at 11 or less, so s has 3 bits, and
``floor(d·r / 64) = 8·d·r[17:9] + floor(d·r[8:0] / 64)``: the low 6 bits of
the second product are dropped. The RANGE table reads the low 12 bits of the
cell's 23-bit ratio, and the OR of the upper 11 bits is the flag of a ratio of
4096 or more. The ratio is below 2^22, so the 24-bit sum never wraps.

We give the wide products two stages, narrow products first and their sum
next. Done in one stage, ``w·t`` and each half of ST·RCP missed 333 MHz at the
slow corner by up to 0.36 ns, and ``d·r`` from a reciprocal shared by 25 taps
met it with 3 ps to spare by the layout estimate. The two pieces of ``w·t``
are not added per tap: each is summed over the taps by a tree of its own, and
the two sums are joined in stage 19, so no adder of ST is wider than 27 bits.
A single tree of 32-bit products had adders of up to 37 bits. Cutting RCP into halves left the products of its
upper half with no slack, so ST is cut into pieces and RCP stays whole. The
top bit of ST is a piece of its own, because the 10-bit piece ST[36:27] was the
slowest product of stage 21.

The filtered pixel is ``(ST·RCP) >> (e+13)`` in 12.4, truncated, and is
computed as ``((ST·RCP) >> 13) >> e``. The high half of the product sits 18
bits up, so stage 23 adds only the upper part of the low half. The result is
kept to 16 bits, and a set bit above them or a value above 65520 clamps the
pixel to 65520 (4095 DN).

Special cases
-------------

- SPATIAL_EN clear or a zero SW passes 16 times the center pixel at stage 25,
  with the same latency as a filtered pixel. The reciprocal of a zero SW is computed
  but not used.
- A ratio of 4096 or more selects 16·RANGE[16]. The RANGE table is still
  read at the ratio's low 12 bits and its result is dropped.
- SNR_LAT must be at least 25. A larger value is met by extra output
  registers.

Resources
---------

Multipliers per clock, for one output pixel:

================================ ========= =======
Product                          Operands  Count
================================ ========= =======
NOISE interpolation              13 x 9    1
sigma reciprocal interpolation   10 x 8    1
``d·r[17:9]`` and ``d·r[8:0]``   12 x 9    50
RANGE interpolation              9 x 9     25
``SPATIAL_W·WR``                 8 x 12    25
``w[19:10]·t`` and ``w[9:0]·t``  10 x 12   50
SW reciprocal interpolation      10 x 8    1
9-bit pieces of ST·RCP           9 x 18    4
================================ ========= =======

ST[36]·RCP is 18 AND gates. This is 157 multipliers per pixel, 628 per clock
at P = 4 and 314 at P = 2. The largest flop groups at P = 4 are the delayed
window (11 x 720 bits), the tap distances (100 x 12 bits over 5 stages), the
reciprocal and msb copies (100 x 23 bits), the two parts of every ``d·r`` with
its scale and rounding bit (100 x 47 bits), the two pieces of every ``w·t`` (100 x 44 bits) and the three adder
trees. No RAM is used.
