Stancha-TNR design specification
================================

The block denoises a RAW12 Bayer stream at P pixels per clock (P = 4 by
default). Every pixel goes through a same-color 5x5 bilateral filter with a
9x9 footprint, is blended with a motion-compensated pixel of the previous
denoised frame, and leaves on the output stream. The blended frame is written
back to memory as the next frame's reference. What is seen at the ports is in the
interface specification. This note fixes the microarchitecture, the unit interfaces
and every rounding, so the bit-exact model needs nothing else.

.. code-block:: text

    s_axis -> stn_ingress -> stn_band (current ring) --window--> stn_snr -> stn_tnr -> m_axis
                                |  pairs                    ^  MC pixels      |
                                +--------> stn_me --vectors-+                 +-> stn_wr -> AXI AW/W/B
    AXI AR/R -> stn_refrd -> stn_band (reference ring) --pairs--> stn_me
    APB <-> stn_regs (registers, frame contexts, interrupts, statistics) -> every unit

Sizes come from ``rtl/include/stn_defs.vh``, which every unit includes, and
fixed formats from ``rtl/include/stn_consts.vh``, which it pulls in. R is
SEARCH_RANGE and E = 4P is the number of pixels in one ring entry.

Frame contexts
--------------

``stn_regs`` keeps the programmed registers, one snapshot and two frame
contexts. Frame n (counting legal frames from reset) uses context n mod 2,
writes buffer n mod 2 and carries the sequence number n mod 16. A context is
one ``CFG_W`` bit vector laid out by the ``CFG_*`` offsets of the include file.
Both contexts go to every unit on ``regs_cfg``, and a unit selects the context
of the frame it is working on with the frame's context bit, which travels with
the data.

Besides the shadowed registers a context holds three decisions made at the
start of the frame:

- REF_PRESENT: the reference rows of this frame are in the reference ring.
  This holds for every frame after the first one following reset or a flush.
- REF_VALID: the frame is blended (interface, section Frames). REF_VALID
  implies REF_PRESENT.
- MISSING_SOF: the frame began without ``tuser``.

Start of frame
~~~~~~~~~~~~~~

#. ``stn_ingress`` sees the first beat of a frame and raises ``ing_sof_req``
   (with ``ing_sof_missing`` when the beat has no ``tuser``). It holds
   ``s_axis_tready`` low.
#. In the first cycle of the request ``stn_regs`` copies the shadowed registers
   into the snapshot and clears CTRL.SCENE_CUT if it was taken.
#. An illegal snapshot is answered at once with ``regs_sof_ack`` and
   ``regs_sof_drop``. The ingress then discards beats up to the next
   ``tuser``.
#. A legal frame waits for a free context. A reconfiguring frame (WIDTH,
   HEIGHT, PHASE or either base address differs from the last legal frame)
   also raises ``regs_spec_stop``, lets one cycle pass so that a row started
   in the cycle before is seen, and waits until both contexts are closed and
   ``rd_busy`` and ``ref_busy`` are low. It then pulses ``regs_flush``, and the
   frame is granted in the next cycle with REF_PRESENT clear.
#. On grant the context is loaded and ``regs_sof_ack`` and ``regs_frame_start``
   pulse together with the context bit. The ingress accepts the beat in the
   next cycle.

The flush empties the reference side: ``stn_refrd`` drops its jobs,
``stn_band`` empties the reference ring and ``stn_me`` its reference proxy
rows. ``rd_busy`` is high from a row's bad-bit query, through its bursts
(including an AR that waits for ``arready``), until its last entry has left
the unpack stage. That entry then passes the reference ring's write and pair
stages and the proxy builder's write stage before the last row is counted, and
``ref_busy`` (``band_ref_busy`` or ``me_rp_busy``) is high while any of these
stages holds an entry. With both low, no entry of a dropped job is in flight
anywhere between the read port and the counts that the flush clears. The
first frame after reset behaves as a flushed one.

A frame completes when ``tnr_frame_done`` (its last output beat was accepted)
and ``wr_frame_done`` (its last write response arrived) have both been seen
for it. The statistics and FRAME_STATUS are then latched and the mean best SAD
is divided out, one quotient bit per clock. When the mean is written the
context closes and IRQ_STATUS.FRAME_DONE is set. One divider serves both
contexts, so a frame that completes during the other frame's division waits
for it.

Row flow
--------

Rows are the unit of flow control. Producers and consumers exchange
free-running ``CNT_W``-bit row counts, and a producer starts a row only when
its count minus the consumer's count is below the buffer's size in rows. Every
count runs across frames, so no handshake needs frame bookkeeping. Each
consumer waits for the rows it needs, so a stall backs up to
``s_axis_tready`` and nothing is lost.

============================= ======================== ============================ ===========
Buffer                        Producer                 Consumer and release         Rows
============================= ======================== ============================ ===========
current ring                  ingress write            output row min(r+4, H-1)     16
reference ring                ``stn_refrd`` fill       output row min(q+2R, H-1)    16 + 4R
current proxy rows            odd current rows         search of the proxy row      2
reference proxy rows          odd reference rows       search of min(q+R, H/2-1)    2R + 4
vector buffer                 ``stn_me``               output of the block row      2 banks
============================= ======================== ============================ ===========

Output row r of a frame is started when all of these hold:

- the frame has min(r + 10, H) complete current rows (line delay),
- ``stn_me`` has written the vectors of block row floor(r / 8),
- ``tnr_credit`` is high for each beat issued.

The vectors of block row k need current proxy row 4k + 3, which is complete at
the end of input row 8k + 7, and a search of 2 row times, so in unstalled flow
output row 8k starts just after input row 8k + 9 ends. The ring then holds
current rows s − 14 to s while row s arrives (15 of 16) and reference rows
s − 10 − 2R to s + 2R − 1 (4R + 10 of 4R + 16), which leaves 6 rows of
prefetch at every search range. The vector buffer has one bank per block-row
parity, so the search writes block row k + 1 while the band reads block row k.

Every row RAM has one port and is touched at most once per clock. The ports
that use a row are kept apart by the row schedule, not by time slots:

- Current ring: the ingress writes row s, the pair read takes row s − 1 (odd
  s), and the window reads rows up to r + 4 ≤ s − 6. Rows r + 5 and above are
  never read by the window while row s is written.
- Reference ring: the fill writes row f, the pair read takes row f − 1 (odd f),
  and the MC read takes rows up to r + 2R of a block row whose search is done,
  which needed all rows up to 8k + 7 + 2R. An MC row is therefore never a
  fill or pair row.

The rings reach a new frame's rows with no gap. A frame's ring rows start at
the ring's count when its first row is written, and the output side, the
search and the fill all take frames in order.

Arithmetic
----------

All values are unsigned unless marked, ``>>`` is an arithmetic shift (floor)
and ``msb(x)`` is the index of the highest set bit of x > 0.

Noise profile
~~~~~~~~~~~~~

``SIGMA(L)`` for a 12-bit level L, with the 17 knots NOISE[0..16] in unsigned
8.4 DN::

    k = L >> 8;  f = L & 255
    s = (256*NOISE[k] + (NOISE[k+1] - NOISE[k])*f + 128) >> 8    (signed product)
    SIGMA(L) = max(s, 16)

Reciprocal
~~~~~~~~~~

A normalized mantissa m, 2^15 ≤ m < 2^16, has the reciprocal ``RCP(m)``
≈ 2^32 / m from a 129-entry ROM with linear interpolation::

    T[i] = floor(2^24 / (128 + i) + 1/2),  i = 0..128      (T[0] = 131072, T[128] = 65536)
    i = m[14:8];  g = m[7:0]
    RCP(m) = T[i] - (((T[i] - T[i+1])*g + 128) >> 8)       (18 bits)

``NORM(x)`` for x > 0 with e = msb(x) is x << (15 − e) for e ≤ 15 and
x >> (e − 15) otherwise. The table is generated by
``rtl/common/gen_rcp_rom.py`` into ``stn_rcp_rom.v``.

Ratio index
~~~~~~~~~~~

``RATIO(d, s)`` ≈ 1024·d / (s/16) for a 12-bit difference d and a sigma s in
unsigned 8.4, s ≥ 16::

    e = msb(s);  r = RCP(NORM(s))
    RATIO(d, s) = (d*r + 2^(e+2)) >> (e+3)

Spatial filter
~~~~~~~~~~~~~~

For output pixel (y, x) with center c = I(y, x) and the 25 taps
t(i, j) = I(my(y + 2i), mx(x + 2j)), i, j in −2..2, where
``my(v)`` mirrors about the edge pixel (−v for v < 0, 2(H−1) − v for v > H−1)
and ``mx`` likewise with W::

    s   = SIGMA(c)
    v   = RATIO(|t - c|, s)
    WR  = 16*RANGE[16]                                            if v >= 4096
        = (256*RANGE[k] + (RANGE[k+1] - RANGE[k])*f + 8) >> 4     otherwise, k = v >> 8, f = v & 255
    w   = SPATIAL_W[5(i+2) + (j+2)] * WR                          (20 bits)
    SW  = sum of w over the 25 taps                               (25 bits)
    ST  = sum of w*t                                              (37 bits)
    S   = 16*c                                                    if SPATIAL_EN = 0 or SW = 0
        = min(65520, (ST*RCP(NORM(SW))) >> (e+13))                 otherwise, e = msb(SW)

The filtered pixel S is in unsigned 12.4 DN, truncated. Its rounded value
(S + 8) >> 4 equals min(4095, (ST*RCP(NORM(SW)) + 2^(e+16)) >> (e+17)), the
weighted mean rounded to 12 bits, and is the output of a pixel whose alpha is
zero.

Temporal blend
~~~~~~~~~~~~~~

With S the filtered pixel in 12.4, ref the motion-compensated reference pixel
and M[16] = 0, the blend works in units of 1/32 DN. Sc = 2S + 1 puts the
filtered pixel in the middle of its truncation step. The motion index t keeps
four fraction bits, so one table step is 4096 units of t::

    Sc    = 2*S + 1                                                (17 bits)
    d     = |32*ref - Sc|                                          (17 bits)
    sigma = max(SIGMA16(S), 256)                                   (unsigned 8.8 DN)
    e     = msb(sigma);  r = RCP(NORM(sigma))
    v     = (d*r + 2^(e-1)) >> e;  t = v >> MOTION_SHIFT          (27 bits)
    fallback = (t >= 65536)
    alpha = 0                                                      if fallback
          = (4096*M[k] + (M[k+1] - M[k])*f + 128) >> 8             otherwise, k = t >> 12, f = t & 4095
    alpha = 0 also when the frame is not REF_VALID, the output row is flagged or its block row is poisoned
    out   = (4096*Sc + alpha*(32*ref - Sc) + 2^16) >> 17           (signed)

``SIGMA16(L)`` is the noise profile at a 12.4 level L with four more
fraction bits in its value::

    k = L >> 12;  f = L & 4095
    SIGMA16(L) = (4096*NOISE[k] + (NOISE[k+1] - NOISE[k])*f + 128) >> 8    (signed product)

v is 16 times 1024·abs(ref − Sc/32) / (sigma/256), the RATIO index of the
12-bit filter with four more fraction bits, so fallback still means a
difference of 4·2^MOTION_SHIFT sigma or more. With alpha zero, out is
(S + 8) >> 4. The output always lies between the rounded filtered pixel and
ref, so it needs no clamp.

A pixel counts in STAT_FALLBACK when fallback holds and none of the other
conditions forced alpha to zero. Alpha is the weight of the reference in
units of 1/4096, so a current-frame weight a of the variance target is
programmed as M[k] = 256(1 − a).

The blend keeps fraction bits in S, sigma, the index and alpha because of
motion tables that end above zero. In their last segment the difference is
near 4·2^MOTION_SHIFT sigma, and an index error of δ table steps moves the
output by δ·M[15]/256 of that difference. With a 12-bit S, an 8.4
sigma and an integer index, rounding alone could put the output over 2 DN
off the floating-point model for M[15] = 25. Even with these bits, the blend
amplifies an error ε of S near the table's end by about M[15]/16, whatever
the shift, so the spatial filter's own fixed-point error keeps tables with a
large last knot from the 2 DN bound.

Motion search
-------------

The proxy of a frame is P(y, x) = I(2y, 2x) + I(2y, 2x+1) + I(2y+1, 2x) +
I(2y+1, 2x+1) for 0 ≤ y < H/2 and 0 ≤ x < W/2, 14 bits. Every quad holds one
pixel of each color whatever the Bayer phase, so the search is phase-free.
Block (k, j) covers proxy rows 4k to min(4k+3, H/2−1) and proxy columns 4j to
min(4j+3, W/2−1), the Bayer pixels 8k..8k+7 by 8j..8j+7 clipped to the frame.

For each candidate (dy, dx) in −R..R, the SAD is the sum over the block's
proxy pixels of ``|P(y, x) − Q(y + dy, x + dx)|``, with Q the reference proxy. A
candidate is excluded when the displaced block leaves the frame:
4j + dx < 0, min(4j+3, W/2−1) + dx > W/2 − 1, 4k + dy < 0 or
min(4k+3, H/2−1) + dy > H/2 − 1. The zero vector is never excluded.

The decision takes Z, the zero vector's SAD, and the smallest SAD N among the
other candidates, scanned in raster order of (dy, dx) from (−R, −R) with the
first minimum kept. The block takes the vector of N when N + ZERO_BIAS < Z,
and (0, 0) otherwise. The vector in Bayer pixels is (2dy, 2dx). The best SAD is
the SAD of the chosen vector.

Without REF_VALID, or with FORCE_ZERO_MV, every vector is (0, 0). The search
still runs when REF_PRESENT is set, and its best SAD (with FORCE_ZERO_MV, the
zero vector's SAD) is counted in the statistics only for blocks of a
REF_VALID frame whose block row is not poisoned.

Hardware
~~~~~~~~

The current proxy is built while odd input rows arrive: the band hands every
written entry of odd row s to ``stn_me`` together with the same entry of row
s − 1, read from the ring in the same clock. The reference proxy is built the
same way from the fill. The search takes one proxy row at a time, one proxy
column per clock, and computes all (2R+1)^2 absolute differences of that
column, so one proxy row takes W/2 clocks, exactly the time two input rows
take at full rate. The partial SADs of a block row sit in a single-port RAM of
ceil(W/8) entries by (2R+1)^2 SADs, read once and written once per block
column and proxy row (4 clocks apart).

Writeback and fetch
-------------------

``stn_wr`` packs the output rows into beats, issues a burst when it is fully
buffered, and counts write responses in order. For each buffer it keeps the
sequence number of the frame that last wrote it and how many of that frame's
rows are complete (all responses in). The pair switches to the new frame when
the frame's first output beat reaches ``stn_wr``. By then the previous frame
has sent its last output row, which needed every reference row it reads, so
no read of that buffer is outstanding.

``stn_wr`` also keeps one bad bit per row and buffer (2 x MAX_HEIGHT bits). A
row's bit is written with the row's flag when the row's first beat is packed
and set again by a write error on any of its bursts.

``stn_refrd`` creates a job at every frame start: read frame n's buffer, with
frame n's geometry and base address, as the reference of frame n + 1. Jobs run
in order. A job's row q is requested when:

- ``wr_buf_seq`` of the buffer equals n and ``wr_buf_rows`` is above q,
- the reference ring has a free row (``band_ref_released`` + REF_ROWS is above
  the rows already started),
- the job's target frame has started, or ``regs_spec_stop`` is low,
- the job's target frame has started, or the row is one of the first
  2·RPROXY_ROWS rows of the job.

The last rule bounds the speculative fetch to what the band accepts while no
search runs (the reference proxy rows), so a fetch for a frame that has not
arrived never leaves a read waiting on the R channel, and ``rd_busy`` falls.

Before a row's first burst the row's bad bit is read. The row is poisoned if
the bit is set or any of its beats returns an error, and the poison travels
with the row's last entry. A row's bursts are at most 16 beats and are split
at 4 KB boundaries. At most MAX_READS bursts are outstanding. Every R beat is
registered in a two-entry slice at the unit boundary, which adds a clock to the
read latency, and the unpack stage then turns the beats into ring entries of E
pixels.

Unit interfaces
---------------

Every unit has the parameters PIXELS_PER_CLOCK, MAX_WIDTH, SEARCH_RANGE and
ADDR_WIDTH, which size the shared include, and takes MAX_HEIGHT or MAX_READS
only where it uses them (stn_wr and stn_refrd). Generic cells take only their
own sizes. Every unit has ``clk`` and the synchronized ``rst_n``. A signal is named after the unit that drives it. A valid/ready pair
moves a transfer in every cycle in which both are high. A pulse is high for
one cycle. Entry pixel j of an entry sits in bits [12j+11:12j]; pixels past W
are zero.

stn_ingress
~~~~~~~~~~~

The ingress is shared with the demosaic, the HDR merge and the local tone
mapper. The HDR
block pairs two streams and uses the skip and frame-end controls (HDR merge
design specification, section Ingress pairing controls), which stn_top ties
low. With both low the ingress behaves as described here. Its consumer may
hold ``band_ready`` low only at the first beat of a row, because a granted
frame start does not test the output register. Its pixel width
PIXEL_W is 12 by default. stn_top, the demosaic and the HDR merge build it
so, and the tone mapper builds it at 16 bits. A beat carries P·PIXEL_W
bits.

================== ===== ========= ==========================================================
Signal             Dir   Width     Meaning
================== ===== ========= ==========================================================
s_axis_*           in    —         input stream
regs_geometry      in    2·27      geometry of both contexts, context c in bits
                                   [27c+26:27c], width in [13:0] of it, height above
ing_sof_req        out   1         level, a frame's first beat is waiting
ing_sof_missing    out   1         with the request: the beat has no ``tuser``
regs_sof_ack       in    1         pulse, request answered
regs_sof_drop      in    1         with the ack: illegal frame, discard it
regs_sof_skip      in    1         with the ack: skip the frame, tied low here
regs_sof_ctx       in    1         with the ack: context of the granted frame
regs_frame_end     in    1         pulse, end the open frame, tied low here
ing_valid          out   1         regenerated stream to the band, exactly W x H pixels
band_ready         in    1
ing_data           out   P·PIXEL_W
ing_ctx            out   1
ing_sof            out   1         first beat of a frame
ing_eol            out   1         last beat of a row
ing_eof            out   1         last beat of a frame
ing_flag           out   1         with ``ing_eol``: the row is flagged
ing_pad            out   1         the beat is zeros put in by the ingress (the rest of a short
                                   row, or the rows after an early or forced frame end); the
                                   padded beats of a row are always its last ones. Only the
                                   tone mapper reads it
ing_err            out   4         pulses, bit order of ERR_STATUS[3:0]
ing_err_ctx        out   1         frame of ``ing_err``
ing_cfg_err        out   1         pulse, a frame was dropped
ing_in_frame       out   1         level, for STATUS
================== ===== ========= ==========================================================

stn_band
~~~~~~~~

================== ===== ============ =======================================================
Signal             Dir   Width        Meaning
================== ===== ============ =======================================================
ing_*              in    —            current rows from the ingress (``band_ready`` out)
rd_fill_valid      in    1            reference rows, one entry per transfer
band_fill_ready    out   1
rd_fill_data       in    12E
rd_fill_eol        in    1            last entry of a reference row
rd_fill_poison     in    1            with ``rd_fill_eol``: the row is bad
band_ref_released  out   CNT_W        reference rows released since the last flush
band_cp_valid      out   1            current pair, no ready: ``stn_me`` always takes it
band_cp_data       out   24E          [12E-1:0] entry of even row 2p, [24E-1:12E] of row 2p+1
band_cp_eol        out   1            last entry of the proxy row
band_cp_sof        out   1            first entry of a frame
band_cp_ctx        out   1
me_cp_done         in    CNT_W        current proxy rows released by ``stn_me``
band_rp_valid      out   1            reference pair, no ready
band_rp_data       out   24E
band_rp_eol        out   1
band_rp_poison     out   1            with ``band_rp_eol``: either row is bad
band_ref_busy      out   1            a reference entry in the ring's write or pair stage
me_rp_done         in    CNT_W        reference proxy rows released by ``stn_me``
band_vec_raddr     out   1+BLOCK_AW   {block row bit, block column}
me_vec_rdata       in    VEC_ENTRY_W  one cycle after the address
me_vec_rows        in    CNT_W        block rows whose vectors are written
band_vec_done      out   CNT_W        block rows fully issued to the window
band_win_valid     out   1            one beat of windows, no ready
band_win_data      out   WIN_W        5 rows x (P+8) columns, row 0 = y−4, column 0 = x−4, mirrored
band_win_side      out   SIDE_W       MC pixels and flags, ``SIDE_*`` layout
tnr_credit         in    1            a beat may be issued in this cycle
regs_flush         in    1
================== ===== ============ =======================================================

Window row a holds image row my(y − 4 + 2a) and column b holds image column
mx(x0 − 4 + b), where x0 is the beat's first pixel. The band tracks frames on
each of its sides from the ``ing_sof``, ``rd_fill`` order and context fields.
A reference ring entry whose MC pixels are needed is read only inside the
frame, because excluded candidates never point outside it.

stn_me
~~~~~~

================== ===== ============ =======================================================
Signal             Dir   Width        Meaning
================== ===== ============ =======================================================
band_cp_*          in    —            current pairs
band_rp_*          in    —            reference pairs
me_cp_done         out   CNT_W
me_rp_busy         out   1            a reference pair in the builder's write stage, not yet counted
me_rp_done         out   CNT_W        reset by ``regs_flush``
band_vec_raddr     in    1+BLOCK_AW
me_vec_rdata       out   VEC_ENTRY_W  {poisoned, dy, dx}, dx and dy signed Bayer pixels
me_vec_rows        out   CNT_W
band_vec_done      in    CNT_W
me_sad_valid       out   1            pulse, one counted block
me_sad_ctx         out   1
me_sad_value       out   SAD_W
me_poison          out   1            pulse, a block row of the frame was poisoned
me_poison_ctx      out   1
regs_cfg           in    2·CFG_W
regs_flush         in    1
================== ===== ============ =======================================================

stn_snr
~~~~~~~

================== ===== ============ =======================================================
Signal             Dir   Width        Meaning
================== ===== ============ =======================================================
band_win_valid     in    1
band_win_data      in    WIN_W
band_win_side      in    SIDE_W       context in ``SIDE_CTX``
snr_valid          out   1            exactly SNR_LAT cycles after the input
snr_data           out   16P          filtered pixels, 12.4 DN
snr_side           out   SIDE_W       the input side, delayed
regs_cfg           in    2·CFG_W
================== ===== ============ =======================================================

stn_tnr
~~~~~~~

================== ===== ============ =======================================================
Signal             Dir   Width        Meaning
================== ===== ============ =======================================================
snr_*              in    —
band_win_valid     in    1            counts beats in flight for the credit
tnr_credit         out   1
m_axis_*           out   —            output stream
tnr_wr_valid       out   1            copy of every output beat, no ready
tnr_wr_data        out   12P
tnr_wr_ctx         out   1
tnr_wr_sof         out   1
tnr_wr_eol         out   1
tnr_wr_eof         out   1
tnr_wr_flag        out   1            the beat's row is flagged
wr_in_free         in    FREE_W       free beats in the writer's input FIFO
tnr_fb_valid       out   1            pulse with a count of fallback pixels
tnr_fb_count       out   3
tnr_fb_ctx         out   1
tnr_frame_done     out   1            pulse, a frame's last beat was accepted on m_axis
tnr_frame_ctx      out   1
regs_cfg           in    2·CFG_W
================== ===== ============ =======================================================

``tnr_credit`` is high only when the beats in flight plus the fuller of the
two FIFOs leave room for one more beat, counting a beat issued in the same
cycle. The band qualifies its registered beat with ``tnr_credit`` in the same
cycle, so ``tnr_credit`` must come from flops and never from
``band_win_valid`` combinationally.

stn_wr
~~~~~~

================== ===== ============== =====================================================
Signal             Dir   Width          Meaning
================== ===== ============== =====================================================
tnr_wr_*           in    —
wr_in_free         out   FREE_W
m_axi_aw*, w*, b*  —     —              write master
wr_buf_seq         out   2·FSEQ_W       per buffer, the last frame that started writing it
wr_buf_rows        out   2·HEIGHT_W     per buffer, that frame's complete rows
rd_bad_req         in    1              bad-bit query, held until acknowledged
rd_bad_buf         in    1
rd_bad_row         in    HEIGHT_W
wr_bad_ack         out   1              pulse, answers the query
wr_bad_bit         out   1              with the ack
wr_frame_done      out   1              pulse, a frame's last write response arrived
wr_frame_ctx       out   1
wr_err             out   1              pulse, a write response was not OKAY
wr_err_ctx         out   1
regs_cfg           in    2·CFG_W
================== ===== ============== =====================================================

stn_refrd
~~~~~~~~~

================== ===== ============== =====================================================
Signal             Dir   Width          Meaning
================== ===== ============== =====================================================
m_axi_ar*, r*      —     —              read master
rd_fill_*          out   —              to the band
band_fill_ready    in    1
band_ref_released  in    CNT_W
wr_buf_seq         in    2·FSEQ_W
wr_buf_rows        in    2·HEIGHT_W
rd_bad_*           out   —              bad-bit query
wr_bad_ack         in    1
wr_bad_bit         in    1
regs_frame_start   in    1              pulse, a frame was granted
regs_frame_ctx     in    1
regs_spec_stop     in    1
regs_flush         in    1
rd_busy            out   1              a row is queried, requested or unpacked
rd_err             out   1              pulse, a read response was not OKAY
regs_cfg           in    2·CFG_W
================== ===== ============== =====================================================

stn_regs
~~~~~~~~

``stn_regs`` takes the APB port, the interrupts and every signal above that
names it as a driver or consumer: the start-of-frame handshake, the flush,
``rd_busy``, ``ref_busy`` (``band_ref_busy`` OR ``me_rp_busy``), the frame-done and error pulses and the statistics pulses. It
drives ``regs_cfg``.

Common cells
------------

=================== ===========================================================================
Cell                Use
=================== ===========================================================================
stn_ram_sp          single-port RAM, one access per clock, read data one clock after the address;
                    arrays over 4,096 bits map to ASAP7 fakeram macros, smaller ones to flops
stn_fifo            synchronous FIFO with valid/ready on both sides
stn_reset_sync      two-flop reset synchronizer, asynchronous assert
stn_rcp_rom         the reciprocal table, a generated constant table
stn_recip           NORM and RCP around the table
stn_lut_interp      table of 17 knots by default, with linear interpolation
stn_ratio           the RATIO product and rounded shift, in two stages, for the temporal blend,
                    every tap of the spatial filter and the demosaic's chroma filter
stn_stream_out      output FIFO with per-beat credits and the AXI4-Stream framing of the
                    demosaic and the HDR merge
stn_apb             APB4 access of the three register units: word decode, byte strobes,
                    ``pready`` and the registered read data and ``pslverr``
stn_regs_lut        one lookup table of a register unit, with an optional ceiling
=================== ===========================================================================

The arithmetic cells have no reset, no build parameters and a fixed latency,
which the include file repeats for the units that align with them:

- ``stn_lut_interp #(ENTRY_W, OUT_W, ROUND_SHIFT, KNOTS, INDEX_W, FRAC_W,
  SIGNED, EXTEND)``: ports ``clk``, ``table_in`` (KNOTS x ENTRY_W, knot k at
  [k·ENTRY_W +: ENTRY_W]), ``index`` (INDEX_W bits, k = index >> FRAC_W,
  f = index − k·2^FRAC_W) and ``value`` (OUT_W bits)
  = (2^FRAC_W·T[k] + (T[k+1] − T[k])·f + 2^(ROUND_SHIFT−1)) >> ROUND_SHIFT,
  rounded half up, after LUT_LAT clocks. The defaults (17, 12, 8, 0, 0) are
  the cell of this block, with a 4-bit k and an 8-bit f. SIGMA uses
  (12, 12, 8) before its clamp, SIGMA16 uses (12, 16, 8) with a 16-bit
  index and a 12-bit f, the range weight uses (8, 12, 4), and alpha uses
  (8, 12, 8) with a 16-bit index, a 12-bit f and knot 16 tied to zero. Saturation at index 4096 is
  left to the caller. With SIGNED = 1 the knots and the value are two's
  complement. With EXTEND = 1, k is held at KNOTS − 2 for every index past
  the last segment's start, so f grows past 2^FRAC_W and the last segment's
  slope goes on, and OUT_W must hold the extended values, because the value
  is the low OUT_W bits of the result. Otherwise the index must stay below
  (KNOTS − 1)·2^FRAC_W. The first stage registers T[k], T[k+1] − T[k] and f,
  and the second the one product with its sum.
- ``stn_recip #(IN_W)``: ports ``clk``, ``x`` (IN_W bits, x > 0), ``rcp``
  (18 bits, RCP(NORM(x))) and ``msb`` (MSB_W bits, msb(x)), after RECIP_LAT
  clocks.
- ``stn_ratio #(DIFF_W, PRE_SHIFT)``: ports ``clk``, ``d`` (DIFF_W bits, 12 by
  default), ``rcp`` (18 bits), ``msb`` (MSB_W bits, 4 to 11), k = PRE_SHIFT at most 3 and ``v``
  (DIFF_W + 11 − PRE_SHIFT bits, RATIO_W at the default)
  = (d·rcp + 2^(msb+2+k)) >> (msb+3+k) with k = PRE_SHIFT, after RATIO_LAT
  clocks. The first stage registers d·rcp[17:9], d·rcp[8:0] without its low
  6 + k bits, msb − 4 and 2^(msb−4), and the second the rounded shift. The
  spatial filter uses k = 0. The blend gives the cell DIFF_W = 17, k = 1
  and msb(sigma) − 4 for its 8.8 sigma, which is (d·r + 2^(e−1)) >> e with
  e = msb(sigma), in RATIO_W = 27 bits. The demosaic's chroma filter takes a
  distance in quarters of a DN with k = 2.

The output cell ``stn_stream_out #(DATA_W, DEPTH, FLAGS)`` holds DEPTH beats
in ``stn_credit_fifo``, each stored with its sof, eol, eof, context bit and
FLAGS row flags. A beat is issued against a credit and written some clocks
later, and it is never refused.

================== ===== ========= ==========================================================
Signal             Dir   Width     Meaning
================== ===== ========= ==========================================================
ring_issue         in    1         a beat was issued, one entry is reserved
out_credit         out   1         registered, an entry can be reserved this clock
in_valid           in    1         an issued beat is written
in_data            in    DATA_W
in_ctx             in    1
in_sof             in    1         first beat of a frame
in_eol             in    1         last beat of a row
in_eof             in    1         last beat of a frame
in_flags           in    FLAGS     with ``in_eol``: the row's flags
m_axis_*           out   —         output stream, ``tuser`` and ``tlast`` low while
                                   ``tvalid`` is low
out_frame_done     out   1         pulse in the cycle the frame's last beat is accepted
out_done_ctx       out   1         with ``out_frame_done``
out_row_flags      out   FLAGS     pulses in the cycle the last beat of a row is accepted,
                                   its flags
out_flag_ctx       out   1         with any bit of ``out_row_flags``
================== ===== ========= ==========================================================

``stn_apb`` has no parameters. It takes the APB port of its register unit
(``psel``, ``penable``, ``pwrite``, ``paddr``, ``pstrb``, ``pprot``,
``prdata``, ``pready``, ``pslverr``) and gives the unit the word address
``word`` (``paddr`` without its two byte bits), ``write_en`` (the access
phase of a write) and ``wmask`` (``pstrb`` widened to 32 bits). The unit
returns the addressed word's value on ``read_data`` and whether the word
exists on ``read_mapped``. Both are registered in the setup phase, so every
access takes two cycles, ``pready`` is the synchronized reset, and
``pslverr`` is high in the access phase of an access to an unmapped word,
read or write. ``pprot`` is ignored. Which words are writable and how a write
merges into a field stay in the register unit.

``stn_regs_lut #(ENTRIES, WIDTH, FIRST, LIMIT)`` holds ENTRIES values of
WIDTH bits at the word addresses FIRST to FIRST + ENTRIES − 1, each written
through ``wmask`` and read back zero-extended on ``read_data`` with
``read_hit``. With LIMIT above zero, a merged value above LIMIT is stored as
LIMIT. Its ports are ``clk``, ``rst_n``, ``write_en``, ``word``, ``wdata``,
``wmask``, ``values`` (ENTRIES x WIDTH, entry k at [k·WIDTH +: WIDTH]),
``read_hit`` and ``read_data``.
