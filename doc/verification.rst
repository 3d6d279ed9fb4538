Stancha-TNR verification
========================

Reference model
---------------

Every expected value in the top-level and unit tests comes from a NumPy model
written from the interface and design specifications, never from the RTL. The
model sees the block as its ports do. It takes the register writes, the input
beats (malformed framing and resets included) and the memory error injections
of a test in the order the testbench driver issues them, and it returns the
output beats, the final content of both reference buffers, the register values
and the motion vectors. Inside, every legal frame is computed at once as
arrays, with the arithmetic of the design specification bit for bit.

============================== ==============================================================
File                           Contents
============================== ==============================================================
dv/model/stn_model.py          bit-exact arithmetic, frame pipeline and the ports-level model
dv/model/stn_float.py          floating-point filters for the accuracy target
dv/model/scenario.py           scenario builder, register profiles and test scenes
dv/model/gen_case.py           turns a scenario into a case folder
dv/model/targets.py            target measurements on testbench dumps
dv/model/unit_vectors.py       vectors for the stn_snr and stn_me unit testbenches
dv/model/selftest.py           hand-worked checks of the model
dv/tests/cases/                one scenario per test, a Python file with ``build(s)``
============================== ==============================================================

We generate a case with::

    python3 dv/model/gen_case.py <scenario> --out build/cases/<scenario>

Besides config.json, stim.txt, expect.txt and mem_expect.txt the folder holds
model_frames.npz (inputs, outputs, vectors, row flags and contexts of every
frame) and model_vectors.txt (the model's vectors in the vectors.txt format),
which targets.py reads. ``python3 dv/model/targets.py <case folder>`` runs the
measurements listed in config.json on the testbench dumps, and ``--model``
runs them on the model's own output as a check of the scenario.

Structure
~~~~~~~~~

- The ingress is a small state machine (idle, in frame, long-line discard,
  illegal-frame drop) fed one beat at a time. It rebuilds each legal frame as
  exactly W x H pixels with one flag per input row.
- The snapshot is taken at the stimulus position of a frame's first beat.
  Since an APB write in the driver completes before the next beat is
  presented, a write placed before that beat is in the snapshot and a write
  placed after it is not.
- When a frame's last input row is in (or an early start of frame ends it),
  the model decides REF_PRESENT and REF_VALID, reads the previous frame's
  buffer through the packed memory image with the armed read errors, and runs
  the spatial filter, the search, motion compensation and the blend.
- The output is written to buffer n mod 2 as packed RAW12 with zero padding,
  together with the per-row bad bits (output flag, or a write error on the
  row).
- FRAME_STATUS, the statistics, FRAME_COUNT and IRQ_STATUS.FRAME_DONE are
  latched when the frame completes. ERR_STATUS collects every error bit.

The self-test (``python3 dv/model/selftest.py``) works through the reciprocal
table, RATIO, SIGMA and its clamp, the interpolated tables, flat windows,
rounding of the weighted mean and of the blend, raster tie order, exclusion
and bias, flag footprints, poisoned block rows, packing, every ingress error
and the register behaviour. It also parses the shared include file and
compares the context layout and register map with the model's own.

Deterministic error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``Q RD`` injection counts reads of one beat since the start of the test, so
it must land on a read whose position in that count is known. The reference
fetch reads every row of a buffer exactly once for the next frame, but the
fetch of the last frame's buffer runs speculatively before a reconfiguring
frame, before a reset and at the end of the test, and we cannot tell how far.
The model marks every beat of such a buffer as uncertain. The generator stops
with an error when an injection could fall on an uncertain read or never fires
on a counted one. Writes are never speculative, so a ``Q WR`` occurrence k on
a beat of buffer b is the write of the k-th frame that writes buffer b, unless
a reset cut a frame short in between.

Resets
~~~~~~

At an ``X`` the model lists, before the X mark, every beat that could have
left: all rows of frames whose input was complete, and of a frame cut by the
reset the rows r whose input row r + 9 had been accepted. The testbench drops
the ones it did not receive. Memory written by any frame since the last drain
is left out of mem_expect.txt until a later frame writes it again, and its
read and write counts become uncertain.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice open we took the following reading.
The scenarios avoid the cases marked (avoided), so the tests do not depend on
them.

- A frame dropped for illegal geometry raises CONFIG_ERR only, even when its
  first beat had no ``tuser`` (avoided). Its snapshot still clears SCENE_CUT.
- An early start of frame at a row boundary flags and zeroes rows y to H − 1,
  where y is the first row not yet started. A ``tuser`` during a long-line
  discard inside a frame is an early start of frame for that frame.
- A long-line discard after the last row of a frame lasts until ``tlast`` or
  ``tuser``. The scenarios never drain in that state, because it is not clear
  whether STATUS[2] is set during it. Likewise a drain never falls inside an
  illegal-frame drop.
- FRAME_STATUS.REF_POISONED and the poisoned bit of a vector are set only in
  REF_VALID frames. A frame that is REF_PRESENT but not REF_VALID writes (0, 0)
  vectors with the poisoned bit clear (bad reference rows in such a frame are
  avoided).
- A read error zeroes the 128 bits of its beat, so a pixel that straddles two
  beats loses only the bits in the failed beat. This is visible only in the
  vectors of poisoned block rows, which the model reports as the search found
  them and which no test checks.
- The floating-point model clamps sigma at 1.0 DN like the fixed-point one,
  and it uses the spatial output before rounding as the blend's s.
- Vectors in vectors.txt, model_vectors.txt and the stn_me unit vectors are in
  Bayer pixels (2dy, 2dx).
- REF_BASEn_LO is checked under the mask 0xFFFFFFF0, and the HI registers are
  not read back in 32-bit builds.
- Status and statistics registers are read only after a drain, and the model
  refuses to generate such a read elsewhere.
- The expect.txt file carries a ``D`` line at every drain, matching the ``D``
  commands of stim.txt in order (``--no-drain-marks`` leaves them out).

Unit vectors
~~~~~~~~~~~~

``unit_vectors.py snr --seed S --count N --ppc P --out F`` writes random
contexts and windows. Window pixel (row a, column b) sits at bit
12(a(P + 8) + b), row 0 being y − 4 and column 0 being x0 − 4, and the
expected P pixels follow the stn_snr output layout. Contexts come in four
styles: smooth profiles, fully random tables, tiny sigmas that hit the clamp,
and tables without a center weight whose range weight falls to zero, which
give windows with a zero weight sum. About one context in ten has SPATIAL_EN
clear and one in twenty has no spatial weight at all.

``unit_vectors.py me --seed S --ppc P --sr R --out F`` writes frames of 16 to
64 by 8 to 40 pixels, many with partial blocks. Every context has REF_PRESENT
set, most have REF_VALID, some FORCE_ZERO_MV and a range of ZERO_BIAS values.
The current frame is the reference moved per block (or as a whole), with or
without noise, or unrelated random data. POISON lines appear only in REF_VALID
frames and SAD lines only for counted blocks.

Model results
~~~~~~~~~~~~~

Run on the model's own output with ``targets.py --model``:

================= ===================================================== ======
Target            Figure                                                Limit
================= ===================================================== ======
variance          229.0 DN² expected, 231.9 DN² measured (1.3 % off)    10 %
accuracy          MAE 0.271 DN, max 1.578 DN                            0.5, 2
motion            900 of 900 interior blocks on the true vector         95 %
================= ===================================================== ======

The self-test reports 153 passed, 0 failed.
