Stancha-TNR implementation
==========================

We lay the block out on ASAP7 from the netlist that synthesis writes at the
slow corner. The stock OpenROAD flow scripts (ORFS) take that netlist as their
synthesis result and run every later stage on the router: floorplan, macro
placement, taps and power grid, global and detailed placement, clock tree,
global and detailed routing, fill and the final report with extraction at
both corners. The tools that run each step are listed in the document Tools,
section Versions.

Running a layout
----------------

``make pnr`` synthesizes the build, runs the flow, checks its reports and then
runs the sign-off checks on the layout's netlists. It is not part of CI. The
layout is chosen by name with ``PNR_LAYOUT``, and each name carries its own
parameter overrides for synthesis:

============ =================================== ================================
Layout       Parameters                          Use
============ =================================== ================================
units        none, the eight units kept whole    the sign-off layout (the default)
             through synthesis and layout, with
             the pieces of stn_snr and the
             lanes of stn_tnr
default      none (4 pixels per clock, 4096 x    the shipped build, flat
             4096)
ppc2         PIXELS_PER_CLOCK=2                  reduced build (half the filters)
ppc2_w512    PIXELS_PER_CLOCK=2 MAX_WIDTH=512    reduced build, not laid out
============ =================================== ================================

The whole block is laid out at the default build, 370,910 cells before layout
when flat, in 12 to 17 minutes on 8 cores. The ``units`` layout is the same
build with the units of stn_top kept as modules of their own, and inside them
the taps, lanes and normalization of stn_snr and the lanes of stn_tnr
(392,537 cells before layout on the RTL of commit 3223476). It is linked
with its hierarchy (``OPENROAD_HIERARCHICAL``), so its synthesized netlist
can be proved against the RTL unit by unit, which a proof of the whole block
does not finish (see the verification plan, section Gate level and equivalence).

A layout writes into ``build/pnr/<layout>/``:

============================ ===================================================
File                         Contents
============================ ===================================================
``syn/``                     synthesis netlist and reports of the build
``flow/``                    the flow's results, logs and reports
``stn_top_routed.v``         routed netlist, without fill and tap cells
``stn_top_routed.def``       routed DEF
``stn_top_routed.odb``       routed database
``stn_top_routed.sdc``       constraints as the flow wrote them after routing
``summary.txt``              figures per corner and the pass or fail result
============================ ===================================================

``make layout-report`` repeats the report check on a finished layout. After it,
``make pnr`` runs the targets of ``PNR_CHECKS`` and fails if any of them fails:

- ``pnr-lec-routed``: the equivalence checker proves the routed netlist equal
  to the synthesized netlist it was laid out from.
- ``pnr-lec-rtl``: it proves the synthesized netlist equal to the RTL, unit by
  unit from the innermost kept modules up and then the logic around the
  units for ``units``, whole otherwise.
- ``pnr-gls``: smoke_small and the X-start check run on the routed netlist.

Settings
--------

All layout settings are flow variables in ``syn/layout/config.mk``, and the
layout reads the same constraints as synthesis, ``syn/stn_top.sdc``.

=========================== ====================================================
Setting                     Value
=========================== ====================================================
Floorplan                   45% core utilization, aspect ratio 1, 2 µm core margin
Placement density           0.60
Macros                      fakeram7_256x256, fakeram7_2048x39, fakeram7_64x256
                            (LEF and Liberty added to the platform's), 2 µm halo,
                            5 µm for stn_top
Corners                     WC (SS, 0.63 V, 100 °C) and BC (FF, 0.77 V, 25 °C),
                            both timed and repaired at every stage
=========================== ====================================================

The fakeram models have a single corner, so the macros keep the same timing at
WC and BC. Hold is repaired by the flow after the clock tree and again after
global routing, on estimated wires, aiming 25 ps past zero
(``HOLD_SLACK_MARGIN``), because routing cost up to 18 ps of hold slack in the
first layouts.

Constraints
-----------

The SDC is written in picoseconds, which is also the time unit of the
platform's cell libraries (read first, ahead of the macro models in ns). The
report check confirms the unit from the flow's own unit report.

- One clock ``clk`` of 3,000 ps (333 MHz) with 50 ps of setup uncertainty
  and 20 ps of hold uncertainty. Hold is checked on a single edge, where
  jitter does not apply, and after clock tree synthesis the skew is that of
  the propagated tree, so hold keeps a margin for variation of the tree only.
- Every data input has a maximum input delay of 600 ps and a minimum of
  50 ps, every output the same output delays, and outputs drive 2 fF.
- Inputs are driven by BUFx2.
- The only exception is a false path from ``rst_n``, which feeds only the
  reset synchronizer's asynchronous clears.

After the final report the flow writes the constraints it holds, and the
report check fails if any data port lacks a minimum or a maximum delay.

Floorplan and macros
--------------------

The die of the default build is 696.7 µm square. The 57 macros take
159,152 µm² of the 479,476 µm² core and are placed by the flow's macro placer:

================ ======= ====================================================
Macro            Count   Use
================ ======= ====================================================
fakeram7_256x256 16      current band rows (``u_band.u_cur``)
fakeram7_256x256 24      reference band rows (``u_band.u_ref``)
fakeram7_256x256 14      motion search proxy rows and SAD store (``u_me``)
fakeram7_2048x39 2       motion vector banks (``u_me``)
fakeram7_64x256  1       bad-row map of the writer (``u_wr``)
================ ======= ====================================================

Pass criteria
-------------

A layout passes when every net is routed, the router reports no DRC
violation, and neither setup nor hold slack is negative at WC or at BC.
``syn/layout/layout_report.py`` reads the flow's metrics, its reports and the
per-corner reports of the final-report hook ``syn/layout/corner_report.tcl``,
and fails on a missing report, a missing figure or a line it cannot parse.

Results
-------

Both layouts of the default build pass. The ``units`` layout is from the RTL
with the common APB access and table register cells, and the flat layout
from the RTL before the spatial filter was split. Slack is after extraction of the
routed layout, in ps. Measured by ``make pnr`` (``PNR_LAYOUT=units``) and
``make pnr PNR_LAYOUT=default``, on 8 cores shared with other jobs.

======================== ============================= =============================
Figure                   units (sign-off)              default (flat)
======================== ============================= =============================
Cells, without fill      544,431                       519,477
Hold buffers             69,695                        66,005
Macros                   57                            57
Cell area                228,861 µm² (macros 159,152)  226,139 µm² (macros 159,152)
Die                      492,140 µm²                   486,388 µm²
Utilization              47.1%                         47.1%
Router DRC violations    0                             0
Unrouted nets            0 of 553,437                  0 of 527,586
Data ports with min and  587 of 587                    587 of 587
max delays
WC setup, hold slack     +560.3, +47.4                 +419.9, +52.4
BC setup, hold slack     +1,561.0, +16.9               +1,383.0, +13.4
Failing endpoints        0                             0
Flow time                27.2 min                      16.8 min
======================== ============================= =============================

The ``units`` layout ran once through ``make pnr`` from an empty build
folder on the RTL of commit 3223476, where the spatial filter sends its pixel
in 12.4 and the temporal blend works in 1/32 DN with a four-fraction-bit
motion index, and the report check and every sign-off check passed in that
run. It took 54 minutes on 8 cores shared with test runs. The worst setup
path at WC and the worst hold path at BC both start at the reset
synchronizer. The clock reaches the register clock pins 522 to 661 ps after
the clock port at WC and 316 to 389 ps at BC. The wide blend products of
stn_tnr's lanes make each lane's proof against the RTL take 182 to 210 s,
where the 8-bit alpha took 24 to 31 s. The run before, on the RTL of commit
7993744 with the 12-bit filtered pixel, had 542,727 cells and +706.5 and
+37.2 ps at WC, +1,574.0 and +15.8 ps at BC. The one before that, on the RTL
of commit 945d13d with the common APB access
and table register cells, had 536,108 cells and +511.1 and +51.9 ps at WC,
+1,565.0 and +10.4 ps at BC. The same layout on the RTL with the ingress's two
pairing controls (commit cf574d9) had 542,264 cells and +639.4 and +51.1 ps
at WC, +1,366.0 and +11.0 ps at BC. The first call on that RTL, with a 2 µm
halo, stopped in global routing: 5,153 nets had to cross a group of the
reference band's macros over 4,048 tracks. With the 5 µm halo the route
closed. The release layout before the ingress change had 521,426 cells and
+400.3 and +40.8 ps at WC, +1,507.0 and +15.5 ps at BC. An earlier ``units`` layout of the same spatial filter
split, before the ingress took its geometry port, gave +359.9 and +49.4 ps at
WC and +1,370.0 and +11.5 ps at BC.

The clock tree of the flat layout reaches the registers 626 to 652 ps after
the clock port, with 25.6 ps of skew. The worst setup path at WC starts at
the APB select input (``psel`` to the lookup table registers of stn_regs).

Earlier layouts
---------------

Three earlier layouts of the default build missed hold at BC. They ran on the
RTL before the R channel slice, with 50 ps of uncertainty for setup and hold
alike:

======================== =========================== =========================== ===========================
Figure                   First (no margin)           Second (30 ps margin)       ppc2 (no margin)
======================== =========================== =========================== ===========================
Cells, without fill      531,930                     626,986                     421,573
Hold buffers             96,297                      191,502                     93,631
WC setup, hold slack     +120.2, +13.8               +462.8, −104.7              +159.6, +27.5
BC setup, hold slack     +1,367.0, −17.7             +1,521.0, −123.7            +1,365.0, −15.6
BC hold TNS, endpoints   −2,244.8, 1,414             −5,550.4, 227               −176.2, 35
Flow time                37.5 min                    30.4 min                    18.9 min
======================== =========================== =========================== ===========================

- With 50 ps of hold uncertainty every register-to-register path needed
  padding on top of the tree's own skew. After the clock tree 38,230
  endpoints missed hold, and the repair stopped at its buffer limit (a fifth
  of the instances) in every run.
- In the first run the repair after global routing reached zero on estimated
  wires, and the extracted layout then missed by up to 17.7 ps at BC, mostly
  in the writer, the spatial filter and the band buffer.
- With a 30 ps margin the repair met its buffer limit sooner and left input
  paths unrepaired, the worst from ``m_axi_rresp[1]`` through the unpacker's
  barrel shift into ``u_refrd.u_unpack.acc`` (−123.7 ps at BC). The R channel
  now stops in a two-entry slice at the boundary of stn_refrd, so no read
  data input fans out into logic.
- ``ppc2`` (``make pnr PNR_LAYOUT=ppc2``, 222,824 cells before layout, 107
  macros, 865.1 µm square) missed hold at BC in the same way.

The final layouts split the uncertainty (50 ps setup, 20 ps hold) and aim the
hold repair 25 ps past zero. They need about 66,000 hold buffers and close
hold at both corners.

Demosaic
--------

The demosaic ``stn_dm_top`` is laid out by the same flow with the same
settings and corners, from its own constraints ``syn/stn_dm_top.sdc``, which
give it the clock, uncertainty and I/O budget of ``stn_top``. ``make pnr-dm``
(or ``make pnr PNR_DESIGN=stn_dm_top``) runs its sign-off layout ``units`` in
``build/pnr/dm-units/``, where the routed files are ``stn_dm_top_routed.*``,
and then the same three checks. The gate-level check is dm_smoke, and the
X-start check watches the eight control outputs of the demosaic.

The ``units`` layout keeps these modules whole through synthesis and layout:

======================= ==================================================
Module                  Kept inside
======================= ==================================================
stn_ring_store          each of the three row rings
stn_ring_sched          each of the three row rings
stn_credit_fifo         stn_stream_out
stn_dm_chroma_tap       stn_dm_chroma_pixel (25 taps)
stn_dm_chroma_norm      stn_dm_chroma_pixel (two, for Cr and Cb)
stn_dm_chroma_pixel     stn_dm_chroma (one per pixel of the beat)
stn_ring                stn_dm_top (raw, interpolated and chroma rings)
stn_dm_regs             stn_dm_top
stn_ingress             stn_dm_top
stn_dm_green            stn_dm_top
stn_dm_rb               stn_dm_top
stn_dm_chroma           stn_dm_top
stn_stream_out          stn_dm_top
======================= ==================================================

Each module is proved against its RTL before the module that holds it, with
the kept modules inside it as boxes. The three rings, their stores and
schedules and the chroma taps are built at parameters other than their
defaults, so each is proved at the parameters of its own place, which the
proof reads from the RTL of the module around it.

The die is 745.2 µm square at 45% utilization. Its 62 fakeram7_256x256
macros take 173,166 µm² of the 549,063 µm² core:

================ ======= ==================================================
Macro            Count   Use
================ ======= ==================================================
fakeram7_256x256 8       raw ring, 8 rows (``u_raw_ring.u_store``)
fakeram7_256x256 10      interpolated ring, 5 rows (``u_interp_ring.u_store``)
fakeram7_256x256 44      chroma ring, 11 rows (``u_chroma_ring.u_store``)
================ ======= ==================================================

Demosaic results
----------------

The layout passes at both corners. It ran once through ``make pnr-dm`` from
an empty build folder on the RTL of commit 3c80464, after the output stage,
the APB access and the table registers became common cells, and the report
check and every sign-off check passed in that call, which took 57 minutes on
8 cores shared with two other layouts and test runs. Slack is after
extraction of the routed layout, in ps.

========================= ==================================================
Figure                    units (sign-off)
========================= ==================================================
Cells before layout       478,034 (103,127 registers)
Cells, without fill       632,018
Hold buffers              69,271 (60,073 after the clock tree, 9,198 after
                          global routing)
Macros                    62
Cell area                 257,890 µm² (macros 173,166)
Die                       555,281 µm²
Utilization               47.0%
Router DRC violations     0
Unrouted nets             0 of 669,213
Data ports with min and   291 of 291
max delays
WC setup, hold slack      +788.5, +36.0
BC setup, hold slack      +1,598.0, +12.6
Failing endpoints         0
Flow time                 36.7 min
========================= ==================================================

The worst setup path at WC and the worst hold path at BC both start at the
reset synchronizer, into the chroma ring's schedule and the ingress's input
buffer. The run before the common cells, on the RTL of commit 4bc4282, had
632,603 cells and +719.1 and +46.7 ps at WC, +1,599.0 and +14.9 ps at BC.

====================== =====================================================
Sign-off check         Result
====================== =====================================================
Routed netlist         proved equal to the synthesized netlist in 30 s
Synthesized netlist    every job against the RTL proved (exit 0), the
                       longest the chroma pixel with its taps and
                       normalizations as boxes (208 s), then stn_dm_chroma
                       (64 s) and stn_dm_rb (25 s), every other job in 9 s
                       or less
Gate level             dm_smoke passed on the routed netlist
X start                passed on the routed netlist, 526 cycles checked,
                       none unknown
====================== =====================================================

A trial layout of an earlier state of this RTL, while the ring cells and
the ingress were still changing, passed the report check with +735.7 and
+53.8 ps at WC and +1,606.0 and +17.0 ps at BC, in 33.0 minutes of flow on
a busier machine. Its routed netlist proved against its synthesized one and
passed dm_smoke and the X-start check, and the proofs against the RTL failed
only where the RTL had changed after its synthesis. Since then ``make pnr``
keeps the checksums of the RTL it synthesized and refuses the proof against
the RTL once they differ.

HDR merge
---------

The HDR merge ``stn_hdr_top`` is laid out by the same flow with the same
settings and corners, from its own constraints ``syn/stn_hdr_top.sdc``, which
give it the clock, uncertainty and I/O budget of ``stn_top``. ``make pnr-hdr``
(or ``make pnr PNR_DESIGN=stn_hdr_top``) runs its sign-off layout ``units`` in
``build/pnr/hdr-units/``, where the routed files are ``stn_hdr_top_routed.*``,
and then the same three checks. The gate-level check is hdr_smoke, two pairs
of 32 x 16 captures, and the X-start check watches the nine control outputs
of the block (both input ``tready``, the output ``tvalid``, ``tuser`` and
``tlast``, ``pready``, ``pslverr`` and the two interrupts).

The ``units`` layout keeps these modules whole through synthesis and layout:

======================= ==================================================
Module                  Kept inside
======================= ==================================================
stn_ring_store          stn_hdr_ring (HG and LG stores)
stn_ring_sched          stn_hdr_ring
stn_credit_fifo         stn_stream_out
stn_recip               stn_hdr_motion (one per quad, two)
stn_ratio               stn_hdr_motion (one per quad, two)
stn_hdr_merge_lane      stn_hdr_merge (one per pixel of the beat, four)
stn_hdr_regs            stn_hdr_top
stn_ingress             stn_hdr_top (HG and LG)
stn_hdr_ring            stn_hdr_top
stn_hdr_motion          stn_hdr_top
stn_hdr_merge           stn_hdr_top
stn_stream_out          stn_hdr_top
======================= ==================================================

The motion quads and the merge lanes hold the block's products. The
equivalence checker gave no answer on two mutants of the motion unit as one
piece, and stn_tnr needed its lanes kept for the same reason, so the
reciprocal and ratio cells of each quad and the merge lanes are proved on
their own, as boxes in the proofs of the units that hold them. Every kept
module of this block is built at a single set of parameters, which the proof
reads from the RTL of the module around it.

The die is 403.6 µm square at 45% utilization. Its 20 fakeram7_256x256
macros take 55,860 µm² of the 159,529 µm² core:

================ ======= ==================================================
Macro            Count   Use
================ ======= ==================================================
fakeram7_256x256 10      HG ring, 10 rows (``u_ring.u_hg_store``)
fakeram7_256x256 10      LG ring, 10 rows (``u_ring.u_lg_store``)
================ ======= ==================================================

HDR merge results
-----------------

The sign-off layout ran once through ``make pnr-hdr`` from an empty build
folder, on the RTL of commit 5143bf1, after the output stage, the table
registers and the APB access became common cells. It took 32 minutes on 8
cores shared with other jobs, 13.8 of them in the layout flow, and the same
call ran every check below. Slack is after extraction of the routed layout,
in ps.

========================= ==================================================
Figure                    units (sign-off)
========================= ==================================================
Cells before layout       104,567 (21,958 registers)
Cells, without fill       145,898
Hold buffers              19,150 (12,907 after the clock tree, 6,243 after
                          global routing)
Macros                    20
Cell area                 74,638 µm² (macros 55,860)
Die                       162,881 µm²
Utilization               46.8%
Router DRC violations     0
Unrouted nets             0 of 145,379
Data ports with min and   263 of 263
max delays
WC setup, hold slack      +1,103.0, +55.6
BC setup, hold slack      +1,701.0, +16.9
Failing endpoints         0
Flow time                 13.8 min
========================= ==================================================

The worst setup path at WC starts at the reset synchronizer and ends at the
HG ring store's write lane, and the worst hold path at BC runs from the same
synchronizer to the ring schedule.

====================== =====================================================
Sign-off check         Result
====================== =====================================================
Routed netlist         proved equal to the synthesized netlist in 18 s
Synthesized netlist    every job against the RTL proved (exit 0), the
                       longest stn_hdr_motion with its reciprocal and ratio
                       cells as boxes (291 s), then the ring store (19 s)
                       and stn_hdr_regs (18 s), every other job in 16 s or
                       less
Gate level             hdr_smoke passed on the routed netlist
X start                passed on the routed netlist, 470 cycles checked,
                       none unknown
====================== =====================================================

A trial call of the same target on the RTL of commit 5986099, before the
common cells, passed the layout with +1,150.0 and +54.6 ps at WC and
+1,702.0 and +15.0 ps at BC. Its proofs against the RTL first failed for the
ring, output, reciprocal and ratio cells, whose ports differed from those of
the RTL at its defaults. These cells keep their plain names in the netlist
although they are built at other parameters, and the proof now looks up the
parameters of every kept module's place in such netlists (see the document
Tools, section Equivalence).
