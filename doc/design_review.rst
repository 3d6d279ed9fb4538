Design review
=============

The architecture plan was reviewed twice before the RTL was written, each time
from the requirements and the plan alone, by working concrete cases through
it. Every finding below was checked against the plan, and the design
specification carries the fix. The last column names the test or run in this
repository that covers the case.

First review
------------

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix                                                        Covered by
==== ========================================================= ======== ========================================================== ==========================================
R1   One write-completion count serves two frames, so the      high     Per buffer, the sequence number of the frame that last     multi_frame_motion, throughput_target;
     fetch of frame n's last rows waits on frame n+1's count            started writing it and its completed rows; a read of row   assertion a_read_after_write in
     and the block hangs.                                               q checks the buffer that the previous frame wrote.         stn_top_chk
R2   The MC window of a block with dx = −4 spans two entries   medium   The band fetches a block's entries one block ahead into    edge_vectors; stn_band unit test
     of one single-port row RAM in one clock.                           a two-entry buffer.
R3   Mirrored spatial taps at rows 0, 1, H−2 and H−1 name the  medium   Each distinct row is read once and the mirror is a tap     small_frames; stn_band unit test;
     same row twice.                                                    select after the RAM.                                      a_cur_port in stn_band_chk
R4   The write-after-read argument named the wrong frame.      low      Argument restated (design specification, Writeback and     assertion a_write_after_read in
                                                                        fetch).                                                    stn_top_chk
R5   The variance target's alpha is the current-frame weight   low      Target wording kept, tested with a blend weight of 1 − a.  variance_target
     while the blend's alpha weights the reference.
R6   A long line's drop swallows the next frame's ``tuser``.   high     ``tuser`` ends any drop and starts a frame.                long_line_last_row
R7   Rows padded by an ingress error are used as a good        high     Bad rows recorded per row and buffer; the next frame       reset_mid_frame_source_running,
     reference by the next frame.                                       treats them as poisoned.                                   short_line, early_sof
R8   An illegal-geometry frame takes a context that never      high     An illegal frame takes no context and no frame number;     illegal_geometry_twice
     closes, and two of them hang the block.                            the next legal frame is spatial-only.
R9   A geometry or phase change waits for an empty pipeline    high     Reference validity decided when the frame's first beat is  geometry_change, bayer_phase_change
     that the speculative prefetch never lets empty.                    presented; speculative fetch stopped, then flushed.
R10  Mean best SAD divides by zero on a frame without search.  low      Reported as zero.                                          stats_first_frame
R11  On a static noisy scene the strict minimum-SAD search     high     Programmable zero-vector bias and a forced-zero bit.       variance_target
     follows the noise and the variance misses its target.
R12  Stepped range and motion tables jump between fixed and    high     Both tables interpolated, the motion table ramps to zero;  accuracy_target
     floating point by whole steps.                                     accuracy measured one frame at a time.
R13  Test builds with 16 outstanding reads break the           low      Each build asserts its own MAX_READS.                      a_reads_outstanding in stn_top_chk,
     invariant of 8.                                                                                                               builds reads2 and reads16
R14  The proxy pair read of row s collides with its write.     low      Row s is paired with row s − 1 from the ring while row s   a_cur_port in stn_band_chk
                                                                        is written.
==== ========================================================= ======== ========================================================== ==========================================

Second review
-------------

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix                                                        Covered by
==== ========================================================= ======== ========================================================== ==========================================
S1   A changed reference base address keeps the reference      high     A change of either base address is a reconfiguration,      base_address_change
     valid, so memory the previous frame never wrote is                 like a geometry change.
     blended.
S2   With slow input, output rows run ahead of the fixed line  high     Output row r waits for min(r + 10, H) complete input rows  slow_input, a_line_delay
     delay and the window read meets the pair read in one               of its frame.
     row RAM.
S3   Reference validity and the frame's settings are sampled   medium   One snapshot, taken when the first beat is presented,      sof_snapshot_wait
     at different times.                                                serves every check and the frame context.
S4   The bad-row range grows after its rows were fetched, so   high     One bad bit per row and buffer, final when the row's       bad_rows_per_row
     the output depends on memory latency.                              write responses are in and read when its fetch starts.
S5   Zero padding of a short line leaks through the spatial    medium   An input row's flag marks output rows r − 4 to r + 4       flagged_row_footprint
     filter into rows kept as good reference.                           flagged.
==== ========================================================= ======== ========================================================== ==========================================

Review of the changed design
----------------------------

The speculative fetch limit, the reconfiguration flush, the row flow, the
per-row bad bits and the late frame-done interrupt were reviewed again the
same way once the RTL existed. The RTL already held in F1, F2, F6 and F7, and
the specification was corrected to say what it does. F9 was found later by a
top-level case with long read latency, and the RTL was fixed.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix or reason for none                                     Covered by
==== ========================================================= ======== ========================================================== ==========================================
F1   A flush overtakes a read whose AR still waits for         high     ``rd_busy`` covers a row from its bad-bit query to its     geometry_change, base_address_change;
     ``arready``, and its data lands in the emptied ring.               last unpacked entry, and the flush waits one cycle after   unit/refrd (rd_busy checks)
                                                                        ``regs_spec_stop`` rises.
F2   Two frames complete within one division of the mean, so   medium   One divider; a completion waits for the previous           reset_mid_traffic, multi_frame_motion
     the statistics of one frame are signalled with the                 division, and the context closes when its mean is
     other's values.                                                    written.
F3   Reference proxy rows of a frame's last R rows are never   medium   Released at the search of min(q + R, H/2 − 1).             multi_frame_motion, geometry_change
     released, so the reconfiguration wait hangs.
F4   The stated reference ring occupancy holds for R = 2 only. low      Restated as 4R + 10 rows in use and 6 of prefetch.         build_range1, build_range3
F5   One single-port vector buffer would meet the search's     low      One bank per block-row parity.                             unit/me, edge_vectors
     write and the band's read.
F6   A row is counted complete before its write error reaches  low      The bad map serializes the error's read-modify-write       bad_rows_per_row, write_error
     the bad map, so a query reads a stale bit.                         before any query.
F7   A SCENE_CUT write meets its own self-clear.               low      The write wins and applies to the next frame.              scene_cut_snapshot
F8   A flagged current row enters the proxy of its block row,  low      None: rows inside the flag footprint are spatial-only,     flagged_row_footprint (footprint only)
     so unflagged rows of that block row blend with a vector            and a wrong vector on other rows only raises the motion
     found on padded data, and the block's SAD is counted.              index, which the motion table turns into fallback.
F9   The flush fires two cycles after ``rd_busy`` falls, while high     The flush also waits for ``ref_busy``, which is high while flush_ref_in_flight, flush_spec_hang,
     the last fetched pair is still in the reference ring's             the ring's write or pair stage or the builder's write      flush_after_drop
     pair stage. The proxy builder counts it after the flush,           stage holds an entry.
     one row ahead of the band and the search, so every later
     blended frame is wrong and the proxy ring overfills until
     reads stay outstanding.
==== ========================================================= ======== ========================================================== ==========================================

Review of the sign-off changes
------------------------------

The gate-level runs and the layouts found two faults that simulation of the
RTL in two states did not show. Both were fixed in the RTL.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix or reason for none                                     Covered by
==== ========================================================= ======== ========================================================== ==========================================
G1   After reset from an unknown state, ``m_axis_tuser``,      medium   The three outputs are held low while their valid is low.   xstart on the synthesized and routed
     ``m_axis_tlast`` and ``m_axi_wlast`` are unknown until             The interface specification now says so.                   netlists; a_framing_low in stn_top_chk
     the first beat, because they are read from FIFO storage
     without reset.
G2   The read data inputs reach the unpacker's barrel shift    medium   A two-entry slice at the boundary of stn_refrd takes the   unit/refrd, throughput_target,
     and accumulator through logic, so one input bit drives             R channel into registers, drives ``rready`` from a         read_error_mid_frame; the final layouts
     hundreds of flops, and its hold repair at BC failed by             register, and returns a burst's credit when its last beat
     up to 124 ps when the repair ran out of buffers.                   leaves the slice, never earlier than at the port.
==== ========================================================= ======== ========================================================== ==========================================


Review of the demosaic plan
---------------------------

The demosaic plan was reviewed from the requirements, its own plan and the
main plan before its RTL was written. Each finding was checked and the plan
changed. The demosaic design specification carries the fix.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix                                                        Covered by
==== ========================================================= ======== ========================================================== ==========================================
D1   With whole-row credit the output buffer must hold a row   high     Per-beat credits: the chroma ring reads a beat only with   dm_throughput_target, dm_ready70;
     of 144-bit beats, which maps to a one-port macro that              a credit for a free output entry, and the output FIFO is   a_no_overflow in stn_credit_fifo_chk,
     cannot push and pop in one clock, and a FIFO exactly one           a few entries deeper than the filter's latency, in flops.  the proof in formal/stn_credit_fifo.sby
     row deep adds the filter latency as a bubble per row.
D2   Nine chroma taps at 0 and ±2 reach only neighbours whose  medium   25 taps at 0, ±2 and ±4 with six symmetric spatial         dm_chroma_target
     color-difference noise is correlated through shared                weights, an 11-row chroma ring and a line delay of 10
     green, so the noise of R − G falls only to about half.             rows.
D3   The diagonal gradients of red and blue use rounded G, so  medium   The floating-point model takes the green and diagonal      dm_accuracy_target
     a floating-point model can pick one diagonal where the             decisions from the bit-exact model.
     fixed one averages four, moving B by tens of DN.
D4   Back-to-back frames of H ≤ 8 need a third context, and    low      Full rate is stated for H ≥ 12 and W/P of at least the     dm_small_frames, dm_full_rate_limits;
     rows of fewer beats than a stage's latency wait for the            longest stage latency; smaller frames run slower.          the limits in the README
     row above to leave the previous stage.
==== ========================================================= ======== ========================================================== ==========================================

Review of the HDR merge plan
----------------------------

The HDR merge plan was reviewed from the requirements and its own plan before
its RTL was written, by working concrete cases through it. Each finding was
checked and the plan changed. The HDR merge design specification carries the
fix, and H5 changed the throughput target's conditions.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix                                                        Covered by
==== ========================================================= ======== ========================================================== ==========================================
H1   LG's frame start comes 3 rows after HG's, beyond          high     A late partner never gets a pair of its own. A start of    hdr_late_partner_outside,
     PAIR_WINDOW. Pair k runs HG alone, LG's late start opens           the absent stream while the other stream has written fewer hdr_persistent_skew, hdr_frame_lost_hg,
     pair k+1 alone, and the streams alternate for good as              than H/2 rows of the pair belongs to that pair and its     hdr_frame_lost_lg; a_late_skip in
     flagged single-stream frames, each input held half the             frame is discarded at full rate. Later starts pair as      stn_hdr_regs_chk
     time.                                                              usual.
H2   LG sends a frame start and 10 rows, then stops. The read  high     When one stream is held by its full ring and the other has hdr_silent_hg, hdr_silent_lg,
     side waits for LG row 10, HG fills its ring and is held,           had nothing to write for PAIR_WINDOW clocks, the silent    hdr_both_idle; a_silent_end in
     and there is no output, error or frame done.                       stream's frame ends as on an early start of frame: its     stn_hdr_regs_chk
                                                                        rows are padded and flagged and SILENT is set.
H3   R = 5.3 with 8 fraction bits is 0.015% high: 3.1 DN at LG medium   R has 16 fraction bits. The linearity case generates LG    hdr_linearity_target
     full scale plus 2.65 DN of LG step and rounding, 6.3 DN            with the exact ratio and programs the nearest register
     against a bound of 3.65.                                           value.
H4   The motion-off half of the ghost target with a 64 x 64    medium   The object is a bar 8 pixels wide and 64 rows tall,        hdr_motion_target
     object: where HG shows the object HG clips and the output          displaced 8 pixels across its width, so the captures
     is LG anyway, so about 91% pass with motion off and below          disagree on 30% of the moving region.
     80% fails for any design.
H5   No blanking with a random skew per row: gap-free streams  medium   One skew per run, drawn from 0 to 1 row, in each direction hdr_throughput_target (six seeds, three
     keep a fixed skew, and changing it needs idle clocks,              and over several seeds, streams otherwise gap-free.        per direction)
     which breaks the no-blanking condition and the 4 px/clk
     output.
H6   Rows of a stream could enter its ring before its pair has medium   A frame start that opens a pair waits at its ingress for a hdr_context_wait, hdr_small_frames;
     a context, framed with live geometry that the pair's               context, as in the other blocks, and the joining stream    a_row_after_grant in stn_hdr_regs_chk
     later copy may change.                                             takes the pair's context.
==== ========================================================= ======== ========================================================== ==========================================

Design review of the ring packing and common cells
--------------------------------------------------

The packed row RAM words, the common ring store and read schedule, and the
credit FIFO cell were reviewed from the requirements and the two design
specifications, without the RTL. We found no fault in the rings or the FIFO.
Both findings are latency arithmetic in the specifications. The demosaic
design specification now names the 4-clock start wait in its line delay, and
the HDR merge design specification states its context condition with q.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix or reason for none                                     Covered by
==== ========================================================= ======== ========================================================== ==========================================
C1   Demosaic frames back to back with no blanking. The        low      Give the delay as 10·W/P + 57 + q (58 + q at P = 2) and    dm_line_delay, dm_line_delay_ppc2,
     ingress (2), three row-ready waits, two stages and the             list the ingress and the start wait q in the latency       dm_no_blanking
     chroma filter add up to 10·W/P + 57, so 4 of the stated            table, as the HDR merge note does. Say that the request
     61 clocks are the frame start wait, which the text does            rises when the start beat is accepted.
     not name. Frame contexts has the request rise only when
     the start beat reaches the head of the ingress, which
     with 4 beats queued delays each later frame by 4 more.
C2   HDR pairs back to back at H = 8, W/P = 21. Rates frees    low      State the condition as (H − 4)·W/P ≥ 33 + q. The limits    hdr_no_blanking, hdr_throughput_target
     the context 4·W/P + 38 clocks after the last input beat,           still hold, so no rate changes.
     but by the line delay it is 4·W/P + 38 + q, with q = 4
     for an opener with no gap, so the margin is 47 clocks,
     not 51.
==== ========================================================= ======== ========================================================== ==========================================

Checks that held: macro use of 75%, 84% and 66% in the raw, interp and chroma
rings at P = 4 (75%, 84% and 88% at P = 2) and 75% in the HDR rings, with 62
macros against 96; at most one access per macro per clock, because writes go
only to the allocated row, reads only to complete rows and the release follows
the last word's read; partial last words (1,023 beats at 5 per word) and rows
shorter than a word; credit stalls between the beats of a word and across a
row end; frames of different widths back to back; short rows padded by the
ingress; reset in mid-row; the two-ring schedule with a two-row lead or a
padded absent stream, which holds only the leading ring and cannot deadlock;
the credit FIFO at full with a pop and an issue in one clock, which needs 32
of 40 entries in the demosaic and 34 in the HDR merge; the 102 and 47 bit
slices; the 960 and 324 flops of the read shift registers; the latency tables
(30, 31, 21 and 9 clocks); and the demosaic context margin at H = 12, W/P =
40, about 20 clocks (unit/dm_ring, dm_ready70, dm_long_stalls,
dm_geometry_change, dm_short_line, dm_reset_mid_traffic, dm_full_rate_limits,
hdr_skew_hg_lead_2rows, hdr_frame_lost_lg, hdr_long_stalls,
formal/stn_ring.sby, formal/stn_credit_fifo.sby).

Review of the local tone mapper plan
------------------------------------

The local tone mapper plan was reviewed from the requirements and its own plan
before its RTL was written, by working concrete cases through it. Each
finding was checked and the plan changed. The local tone mapper design
specification carries the fix, and L5 changed the identity target's wording.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix                                                        Covered by
==== ========================================================= ======== ========================================================== ==========================================
L1   3840 x 128 frames back to back. The next frame's first    high     Two counting sets, chosen by each row's context bit, each  ltm_throughput_target with statistics
     G3 rows form about 31 and 47 row times after it starts,            latched and cleared when its own context closes.           checked per frame; statistics-set
     while the current frame's context closes about 61 row                                                                         checker
     times after, so with one counting set two of every
     eight G3 rows land in the wrong frame's histogram.
L2   A G1 store of about 15 rows. Collapse of quad row 8p + 2  high     Every store sized from its worst-case hold, counting the   ltm_long_stalls, ltm_odd_levels,
     still reads G1 rows 4p to 4p + 2 while the input-driven            rows still being written (G1 18 rows), each size derived   ltm_full_rate_limits; level store
     reduce writes up to row 4p + 16, so the reduce stalls              in the specification. The reduce units follow the input    checker
     the input while the raw ring has room, row 4p + 14                 with no start condition.
     never completes and nothing frees.
L3   A short raw row 101 at W = 3840 ends at beat 400 of 960,  high     The ingress marks each padded beat. A quad with a padded   ltm_short_line_w3840,
     after 800 of its quads have entered the reduce with                pixel takes the G0 of the quad above, from a one-row       ltm_short_line_top, ltm_early_sof
     their own luma, so a flag known at the row's end cannot            buffer in both luma units and in the model, and each raw
     drive a per-quad substitution and pyramid, collapse and            ring row keeps where its padding starts.
     model disagree.
L4   Rows started as soon as their data is ready. The          high     Output row r starts only when input row min(r + 61, H − 1) ltm_throughput_target,
     lookahead is 22 quad rows at i = 8p and 28 at 8p + 2               is written, D = 61 being the worst case of the chain at    ltm_full_rate_limits,
     plus each level's own wait, so output rows 0 to 3 leave            the full-rate width, with a 65-row raw ring; the           ltm_narrow_frames; line delay checker
     at about 50 row times and row 4 at about 64.5, a gap of            specification gives D, that width and the ring size from
     about 10,000 clocks at W = 3840, and at W = 128 the                the chain's latencies.
     chain's latencies overflow a 64-row ring.
L5   Identity target on a full-range ramp. Inputs 65528 to     medium   The target is min(round(in/16), 4095) with the             ltm_identity_target
     65535 give round(in/16) = 4096, which the 12-bit output            specification's rounding, still checked on every pixel of
     clamps to 4095, so eight codes fail for any design.                the full ramp.
==== ========================================================= ======== ========================================================== ==========================================

Checks that held: the 28-quad-row lookahead, the identity G'0 = G0 + c for a
whole number c of LSBs with G and G' expanded alike, the reach of the
contrast and halo targets inside their 64-pixel margins, and the ring and
memory sizes.

Review of the blend precision
-----------------------------

The 12.4 filtered pixel and the blend in 1/32 DN were reviewed from the
requirements and the design specification before the RTL changed, with the
shared arithmetic cells as the contract. The reviewer recomputed every width,
checked the rounding identity of the spatial-only output on 300,000 sums and
measured the blend step alone against a floating-point blend for four motion
tables. The specification carries each fix.

==== ========================================================= ======== ========================================================== ==========================================
#    Failing case                                              Severity Fix or reason for none                                     Covered by
==== ========================================================= ======== ========================================================== ==========================================
P1   The blend's ratio at pre-shift 5 drops 11 low bits of     high     Pre-shift 1 with msb(sigma) − 4, which gives the index     unit/snr, accuracy_target_motion_tail,
     d·rcp[8:0] while the upper half sits at bit 9, so carries          with four fraction bits. The cell's limit, pre-shift at    ``make lint``
     are lost (sigma 968, S 25933, ref 2774 gives 312284                most 3, is stated.
     instead of 312285), and the cell does not elaborate.
P2   The motion index is still truncated to whole units of t.  high     t keeps four fraction bits, fallback at 65536, and alpha   accuracy_target_motion_tail_scenes
     Flat 255 table, MOTION_SHIFT 1, s = 3912.061, ref = 3510           is interpolated with a 12-bit f.
     gives 3824 against 3826.245.
P3   The error budget leaves out that the blend multiplies an  medium   None in the arithmetic: the bound is stated in the         accuracy_target_motion_tail_scenes;
     error of S by about M[15]/16 near the table's end, so a            specification, and tables with a large last knot are       probes of the model listed in the
     spatial error of 0.05 DN costs 0.8 DN with M[15] = 255.            listed as missing the 2 DN bound.                          README's known issues
P4   The spatial filter and blend unit notes still give a      low      Both unit notes updated with the RTL.                      ``make lint``, unit/snr
     12-bit filtered pixel, rounding and a clamp at 16.
P5   "1024·|ref − S|/sigma in DN" is not what the formula      low      Restated with Sc/32 and sigma/256.                         selftest of the model
     computes.
==== ========================================================= ======== ========================================================== ==========================================
