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

``make pnr`` synthesizes the build, runs the flow and checks its reports. It
is not part of CI. The layout is chosen by name with ``PNR_LAYOUT`` (default
``default``), and each name carries its own parameter overrides for synthesis:

============ =================================== ================================
Layout       Parameters                          Use
============ =================================== ================================
default      none (4 pixels per clock, 4096 x    the shipped build
             4096)
ppc2         PIXELS_PER_CLOCK=2                  reduced build (half the filters)
ppc2_w512    PIXELS_PER_CLOCK=2 MAX_WIDTH=512    reduced build, not laid out yet
============ =================================== ================================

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

``make layout-report`` repeats the report check on a finished layout. The
variable ``PNR_CHECKS`` names further targets that ``make pnr`` runs after the
layout, for checks of the routed netlist.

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
                            (LEF and Liberty added to the platform's), 2 µm halo
Corners                     WC (SS, 0.63 V, 100 °C) and BC (FF, 0.77 V, 25 °C),
                            both timed and repaired at every stage
=========================== ====================================================

The fakeram models have a single corner, so the macros keep the same timing at
WC and BC. Hold is repaired by the flow after the clock tree and again after
global routing, on estimated wires, with the flow's default margin of zero.

Constraints
-----------

The SDC is written in picoseconds, which is also the time unit of the
platform's cell libraries (read first, ahead of the macro models in ns). The
report check confirms the unit from the flow's own unit report.

- One clock ``clk`` of 3,000 ps (333 MHz) with 50 ps of uncertainty.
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

Two runs of ``make pnr`` on the default build, on 8 cores shared with other
jobs. The first used the settings above. The second added a hold repair
margin of 30 ps (``HOLD_SLACK_MARGIN``) to cover the shift from estimated to
extracted wires, and was worse, so the margin was taken out again.

======================== ============================= =============================
Figure                   First run (no hold margin)    Second run (30 ps hold margin)
======================== ============================= =============================
Cells, without fill      531,930                       626,986
Hold buffers             96,297                        191,502
Macros                   57                            57
Cell area                228,524 µm² (macros 159,152)  236,379 µm²
Utilization              47.7%                         49.3%
Router DRC violations    0                             0
Unrouted nets            0 of 557,674                  0 of 652,730
Data ports with min and  587 of 587                    587 of 587
max delays
Flow time                37.5 min                      30.4 min
======================== ============================= =============================

Slack after extraction of the routed layout, in ps, with the total negative
slack and the number of failing endpoints:

======= ======== ============ ================================ ==================================
Run     Corner   Setup slack  Hold slack                       Result
======= ======== ============ ================================ ==================================
first   WC       +120.2       +13.8                            met
first   BC       +1,367.0     −17.7 (TNS −2,244.8, 1,414)      hold missed
second  WC       +462.8       −104.7 (TNS −649.0, 8)           hold missed
second  BC       +1,521.0     −123.7 (TNS −5,550.4, 227)       hold missed
======= ======== ============ ================================ ==================================

Neither run passes. Setup is met at both corners with room to spare. The
worst setup path of the first run starts at the APB address (``paddr[2]`` to
``u_regs.prdata_q[7]``), not in the spatial filter, whose closest path had
99 ps in synthesis.

We also laid out the reduced build ``ppc2`` once, with the settings above
(``make pnr PNR_LAYOUT=ppc2``). Synthesis gives 222,824 cells (50,664
registers) and 107 macros (104 fakeram7_256x256), so the die grows to
865.1 µm square. It misses hold at BC in the same way:

======================== ==============================================
Figure                   ppc2
======================== ==============================================
Cells, without fill      421,573 (93,631 hold buffers)
Cell area                347,926 µm² (macros 298,802)
Utilization              46.9%
Router DRC violations    0
Unrouted nets            0 of 424,505
Data ports with min and  539 of 539
max delays
WC setup, hold slack     +159.6 ps, +27.5 ps
BC setup, hold slack     +1,365.0 ps, −15.6 ps (TNS −176.2, 35)
Flow time                18.9 min
======================== ==============================================

Hold
----

Hold is what fails, and it is costly to repair here:

- The clock tree reaches some registers 580 ps after the clock port (WC),
  while the inputs' minimum delay is 50 ps. After the clock tree the worst
  endpoint, ``u_regs.prdata_q[7]`` behind the APB inputs, missed hold by
  586 ps.
  Register-to-register paths also need padding for the 50 ps of clock
  uncertainty, which applies to hold as well.
- After the clock tree, 38,230 endpoints missed hold (63,057 against the
  30 ps margin). The repair stopped at its buffer limit (a fifth of the
  instances) in both runs, after about 87,000 hold buffers. In the first run
  the repair after global routing (10,019 endpoints, 9,299 more buffers)
  reached zero slack on estimated wires, and the extracted layout then missed
  by up to 17.7 ps at BC on 1,414 endpoints, mostly of the writer (428), the
  spatial filter (360) and the band buffer (295).
- With a 30 ps margin the second repair met its buffer limit too
  (104,506 buffers) and left input paths unrepaired, the worst from
  ``m_axi_rresp[1]`` to ``u_refrd.u_unpack.acc[166]`` (−123.7 ps at BC).
- In ``ppc2`` the worst misses are between the register file's frame
  contexts and the spatial filter's noise inputs (``u_regs.ctx1_q`` to
  ``u_snr.noise_s1``, ``u_regs.snapshot_q`` to ``u_regs.ctx0_q``).
