Layout
======

We lay out the three blocks on ASAP7 with the stock OpenROAD flow scripts,
from the same ``syn/config.mk`` and ``syn/constraint.sdc`` that ``make
synth`` uses. Each block is several times the 40,000 cells after synthesis
that we allow one run, and its units are sized by the constants of the
block's package, so they cannot be shrunk for layout. Plain ``make pnr``
therefore lays out every unit of Lhotse-ISAC, the estimator and the tracker
in runs within 40,000 cells, except the detector core's own logic, and signs
off each run on its own.

Runs
----

A unit within 40,000 cells after synthesis is one run. A larger unit is
laid out as its own logic with its large children cut out, plus one run of
each distinct child taken from inside the unit, and so on down to runs
within 40,000 cells, except the detector core's own logic (see Units).
Identical children are laid out once, such as the four ``lh_refdiv_lane``
instances, the fourteen ``lh_cfar_fix`` instances and the two
``lh_trk_gate`` instances.

Each run is one entry of ``LH_UNIT``::

   <unit>[.<instance path>][:<parameters>][/<child>+<child>...]

The unit is elaborated from its block's file list (``rtl/lh_isac.f``,
``rtl/lh_aoa.f`` or ``rtl/lh_trk.f``). An instance path makes that instance
the top of the run, as elaborated inside the unit, so a child is laid out
with the parameters its parent gives it. Parameters after the colon
(``P=V,...``) override those of the top. Every instance of the modules
after the slash is cut out, and its pins other than the clock become ports
of the run, named ``cut_<instance>__<pin>``. ``syn/split.tcl`` does both
steps in the flow's Yosys front end (``SYNTH_CANONICALIZE_TCL``).

For example, ``lh_xform.u_core/lh_fft_rotator+lh_fft_sdf_stage`` is the
transform core without its rotators and delay-feedback stages, and
``lh_xform.u_core.g_pair[0].u_first`` is the first of those stages.

The ports of a cut get the same delays as every other port (see
Constraints), so a path crossing a cut is timed as two port paths, each half
in its own run against a port delay of 651 ps. The two halves fit in one
period only if their setup slacks add up to at least 1,953 ps (the period
less both maximum port delays), and the check of a run does not add them
up.

The top of a block is not a run and has no layout of its own. With every
unit cut out, its netlist is the wiring between the units, which synthesis
turns into feedthrough buffers, plus a few gates. These counts are from
``make pnr PNR_STOP=synth`` with every unit of the block after the slash:

===========  ======  =================================
Block top    Cells   Of which
===========  ======  =================================
``lh_isac``  10,589  10,580 ``BUFx2`` and 9 logic gates
``lh_aoa``   3,128   3,125 ``BUFx2``
``lh_trk``   6,328   6,287 buffers
===========  ======  =================================

Running it
----------

``FLOW_HOME`` must point to the ``flow`` folder of the OpenROAD flow
scripts. Plain ``make pnr`` runs every entry of ``syn/pnr_units.mk`` (the
tables under Units), and ``LH_UNIT`` runs a chosen list instead (``make pnr
LH_UNIT="lh_axi_mst lh_refdiv.g_lane[0].u_lane"``). Up to ``PNR_JOBS`` runs
(default 3) go through global route at once, each on ``PNR_CORES`` cores
(default 2), and then through detailed route and the final report one at a
time on ``PNR_ROUTE_CORES`` (default 6), because one detailed route can take
15 GB. Each run works in
``$(BUILD)/pnr/<run name>`` with its own copy of ``rtl/`` and ``syn/``
and the flow's output in ``flow.log``. The run name is the entry with every
stretch of characters other than letters and digits turned into one
underscore (``lh_refdiv_g_lane_0_u_lane``). ``PNR_STOP=synth`` stops every
run after synthesis and prints its cells. The target is not part of CI.

After the flow, ``syn/pnr_check.py`` reads the run's reports, prints the
figures below and fails the run on negative setup or hold slack, a router
DRC violation or an unrouted net. The target fails if the flow or the check
failed on any run, and lists the failed runs at the end.

==================  ===================================================================
Report              What the check takes from it
==================  ===================================================================
``synth_stat.txt``  cells after synthesis
``6_finish.rpt``    worst setup and hold paths with their corners, total negative
                    setup slack, setup and hold violation counts
``6_report.json``   cells, macros, area, utilization and the worst slacks, which must
                    agree with ``6_finish.rpt``
``5_2_route.json``  router DRC violations, which must agree with ``5_route_drc.rpt``
``5_2_route.log``   routing completed
every step log      run time and peak memory
==================  ===================================================================

The check also fails if a report is missing or holds a line or value it
cannot read. The flow itself stops if a net is left unrouted, and right
after the power grid if a macro or tap cell has no supply
(``syn/pdn_check.tcl``, open shapes in ``2_4_pdn_VDD.rpt`` and
``2_4_pdn_VSS.rpt``).

Setup
-----

Constraints. The SDC takes its ``current_design`` from ``DESIGN_NAME``, so
one file serves every run. The clock ``clk`` on ``i_clk`` has a period of
3,255 ps. Every other input and every output has a maximum delay of 651 ps
(20% of the period) and a minimum delay of 20 ps. These delays are taken
from the clock as it arrives at one register of the run
(``-reference_pin``), because the flops on the far side of a port hang on
the same clock tree. Taken from ``i_clk``, the insertion delay of the tree
(about 160 ps at the slow corner) would count on the capture side only and
show as a hold violation at every input.

Corners. Setup and hold are timed at WC (SS, 0.63 V, 100 C) and BC (FF),
with OpenRCX parasitics after detailed route. The final report gives the
worst path over both corners, with its corner.

Hold margin. ``HOLD_SLACK_MARGIN = 10`` (ps) makes the hold repairs in
clock tree synthesis and after global route aim 10 ps above zero. Repaired
to exactly zero on the global route's parasitics, a few macro data pins fell
1 to 2 ps short once the detailed route was extracted.

Floorplan. Core utilization 40%, aspect ratio 1, a 2 um core margin,
placement density 0.55 and a 2 um halo around every RAM macro
(``MACRO_PLACE_HALO``). Settings of single runs are ``PNR_ARGS_<run name>``
in ``syn/pnr_units.mk``, apart from the last two below, which
``syn/config.mk`` keeps. Cut tops with many ports get a lower utilization,
for about 0.14 um of die edge a pin (as ``lh_axi_mst`` has, with 1,142 pins
around a die of 39 um square).

===================================================  ========================  ===================================================
Run                                                  Setting                   Reason
===================================================  ========================  ===================================================
``lh_xform.u_core/lh_fft_rotator+lh_fft_sdf_stage``  ``CORE_UTILIZATION=4``    die edge for the ports of the cut
``lh_xform/lh_fft_core``                             ``CORE_UTILIZATION=30``   die edge for the ports of the cut
``lh_trk_assoc/lh_trk_gate``                         ``CORE_UTILIZATION=30``   die edge for the ports of the cut
``lh_trk_update/lh_trk_birth``                       ``CORE_UTILIZATION=25``   die edge for the ports of the cut
``lh_ingest``                                        ``CORE_UTILIZATION=30``,  its 32 bank macros, 8 um wide with their pins on
                                                     ``MACRO_PLACE_HALO=6 6``  one long edge, sat 4 um apart, and detailed route
                                                                               left 5,010 M2 violations in those channels
``lh_refdiv/lh_refdiv_lane``                         ``CORE_UTILIZATION=30``,  140 macros in its own logic
                                                     ``MACRO_PLACE_HALO=4 4``
``lh_ctdma/lh_ctdma_rd+lh_ctdma_tile``               ``CORE_UTILIZATION=30``,  111 macros in its own logic
                                                     ``MACRO_PLACE_HALO=6 6``
``lh_trk_fetch``                                     ``CORE_UTILIZATION=20``   its 14 macros of 512x8 and their halos leave the
                                                                               macro placer no tiling at 40% (MPL-0003)
``lh_trk_predict``                                   ``MACRO_PLACE_HALO=4 4``  at 2 um a strip of rows between two macro grid
                                                                               regions could not be supplied (PDN-0179)
===================================================  ========================  ===================================================

Power grid. ``syn/pdn.tcl`` writes out the platform's core grid in full, with
M1 and M2 rails and M5 and M6 straps at a pitch of 5.4 um (0.12 um and
0.288 um wide). Around every RAM macro, in a region reaching 1 um beyond it,
our own M5 straps replace the core's. A macro is supplied where its VDD and
VSS bars, horizontal M4 shapes across its width, cross an M5 strap, and the
bars of two shapes can fall between the platform's straps:

==================  ===========  ==========================================
Shape               Bar length   x positions where a platform strap pair
                                 misses VDD or VSS
==================  ===========  ==========================================
``fakeram_512x8``   4.084 um     26% (1.388 um of every 5.4 um)
``fakeram_64x20``   5.224 um     2% (two windows of 0.056 um)
every other shape   5.414 um     none
                    and more
==================  ===========  ==========================================

Our straps are placed from the left edge of each macro instead. The first
pair runs from 0.94 to 1.252 um (VSS, then VDD 0.192 um further on), with
further pairs every 5.4 um. The bars of every shape in ``LH_RAM_MACROS``
start at most 0.096 um from the macro's edge and are at least 4.084 um long,
so the first pair lies on them wherever the macro is placed. The straps run
the height of the macro's supply pins, at least 5.856 um (64x25 and 64x28),
which is more than one pitch and one M6 width (5.688 um), so they cross a
whole M6 strap of each net.

Rows. ``syn/tapcell.tcl`` stops the rows 2 um from every macro (the
platform's ``MACRO_ROWS_HALO``), so every row rail ends at least 1 um
outside the macro's grid region, under the core straps. With the region at
2 um as well, the VDD rail of a row in ``lh_ingest`` began 0.046 um outside
a macro's region and reached no strap (PSM-0069). Row pieces shorter than
6 um, which can fall between two straps, are not made. Rows stopped at 3 um
were all supplied but left too few rows between the 140 macros of the
divider's cut top, and detailed placement failed in clock tree synthesis.

Units
-----

Cells after synthesis are from ``make pnr PNR_STOP=synth`` on the current
RTL.

Lhotse-ISAC
~~~~~~~~~~~

``lh_axi_mst``, ``lh_mapx``, ``lh_ctrl`` and ``lh_ingest`` are runs of
their own. The corner turn is cut at its reader and its tile unit (with the
reader alone cut out it has 42,621 cells), and the divider at its lanes.
The detector is cut at its core, and the core (96,990 cells) again at its
fixed-point converters, its rank unit and its two threshold units. Its own
logic is then still over the limit (73,430 cells with the rank and thresholds
cut), because the window sums are written in the core itself. The Doppler engine is cut at its
FFT, and the FFT (119,536 cells) again at its nine butterfly stages and four
twiddle multipliers, which all differ in delay or width. ``lh_xform`` is cut
at its transform core, and the core again at its four rotators and eight
delay-feedback stages (with the rotators alone cut out it has 66,563 cells).

==========================================================  ============  ========================
Run                                                         Cells         Layout
==========================================================  ============  ========================
``lh_axi_mst``                                              not measured  passed on earlier grid
``lh_mapx``                                                 not measured  passed on earlier grid
``lh_ctrl``                                                 not measured  passed on earlier grid
``lh_ingest``                                                     24,743  passed
``lh_ctdma/lh_ctdma_rd+lh_ctdma_tile``                            16,574  not run
``lh_ctdma.u_rd``                                                 15,803  not run
``lh_ctdma.u_tile``                                               26,576  not run
``lh_refdiv/lh_refdiv_lane``                                      19,027  not run
``lh_refdiv.g_lane[0].u_lane``                              not measured  passed on earlier grid
``lh_cfar/lh_cfar_core``                                          17,120  passed, without its gate
``lh_cfar.u_core/lh_cfar_fix+lh_cfar_rank+lh_cfar_thresh``  not measured  not run
``lh_cfar.u_core.g_fix[0].u_fix``                                    727  passed
``lh_cfar.u_core.u_rank``                                         14,756  not run
``lh_cfar.u_core.u_range_thresh``                           not measured  not run
``lh_doppler/lh_doppler_fft``                                     30,894  not run
``lh_doppler.u_fft/lh_doppler_bf+lh_doppler_twmul``                1,049  not run
``lh_doppler.u_fft.g_stage[0].u_bf``                               1,649  not run
``lh_doppler.u_fft.g_stage[1].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[2].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[3].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[4].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[5].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[6].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[7].u_bf``                        not measured  not run
``lh_doppler.u_fft.g_stage[8].u_bf``                               2,110  not run
``lh_doppler.u_fft.g_stage[0].g_mul.u_twmul``                     12,457  not run
``lh_doppler.u_fft.g_stage[2].g_mul.u_twmul``               not measured  not run
``lh_doppler.u_fft.g_stage[4].g_mul.u_twmul``               not measured  not run
``lh_doppler.u_fft.g_stage[6].g_mul.u_twmul``               not measured  not run
``lh_xform/lh_fft_core``                                           2,689  not run
``lh_xform.u_core/lh_fft_rotator+lh_fft_sdf_stage``                6,483  not run
``lh_xform.u_core.u_rotate_lanes``                                29,840  not run
``lh_xform.u_core.g_pair[0].g_rotate.u_rotate``             not measured  passed on earlier grid
``lh_xform.u_core.g_pair[1].g_rotate.u_rotate``             not measured  not run
``lh_xform.u_core.g_pair[2].g_rotate.u_rotate``             not measured  not run
``lh_xform.u_core.g_pair[0].u_first``                       not measured  passed on earlier grid
``lh_xform.u_core.g_pair[0].u_second``                      not measured  not run
``lh_xform.u_core.g_pair[1].u_first``                       not measured  not run
``lh_xform.u_core.g_pair[1].u_second``                      not measured  not run
``lh_xform.u_core.g_pair[2].u_first``                       not measured  not run
``lh_xform.u_core.g_pair[2].u_second``                      not measured  not run
``lh_xform.u_core.g_pair[3].u_first``                       not measured  not run
``lh_xform.u_core.g_pair[3].u_second``                      not measured  not run
==========================================================  ============  ========================

Estimator
~~~~~~~~~

Every unit of ``lh_aoa`` is a run of its own except the beamformer, which
is laid out as its own logic (the azimuth buffer, its read multiplexers and
the control) with its two ``lh_aoa_dot`` stages cut out. The azimuth and
elevation stages differ in width and are two runs.

==========================  ============  ======================
Run                         Cells         Layout
==========================  ============  ======================
``lh_aoa_ctrl``             not measured  passed on earlier grid
``lh_aoa_fetch``                  18,767  passed on earlier rows
``lh_aoa_snap``             not measured  passed on earlier grid
``lh_aoa_peak``                   22,094  passed
``lh_aoa_wr``               not measured  passed on earlier grid
``lh_aoa_beam/lh_aoa_dot``        32,575  not run
``lh_aoa_beam.u_az_dot``    not measured  not run
``lh_aoa_beam.u_el_dot``    not measured  not run
==========================  ============  ======================

Tracker
~~~~~~~

``lh_trk_ctrl``, ``lh_trk_fetch``, ``lh_trk_predict`` and ``lh_trk_wr`` are
runs of their own. The association unit is cut at its two gates and the
update unit at its birth unit. The Kalman filter of the update unit stays
in its cut top.

=================================  ============  ======================
Run                                Cells         Layout
=================================  ============  ======================
``lh_trk_ctrl``                    not measured  passed on earlier grid
``lh_trk_fetch``                   not measured  passed on earlier grid
``lh_trk_predict``                 not measured  passed on earlier grid
``lh_trk_wr``                      not measured  passed on earlier grid
``lh_trk_assoc/lh_trk_gate``             25,989  passed
``lh_trk_assoc.g_lane[0].u_gate``        26,286  not run
``lh_trk_update/lh_trk_birth``           29,963  failed, hold -0.16 ps
``lh_trk_update.u_birth``                28,197  not run
=================================  ============  ======================

Results
-------

Every figure below was printed by ``syn/pnr_check.py`` after a run of
``make pnr`` with the run as ``LH_UNIT`` (or the same flow calls one at a
time). Setup slack is the worst over both corners and was at WC, hold slack
is the worst over both corners with its corner. Run time is the sum of the
flow's steps on a machine shared with other runs, and peak memory is that of
the largest step.

==============================  =======  =======  ==========  ===========  =====  ==========  ======
Run                             Cells    After    Setup (ps)  Hold (ps)    DRC    Time, GB    Check
==============================  =======  =======  ==========  ===========  =====  ==========  ======
``lh_ingest``                   24,743   37,534   +1,037.10   +22.46 BC    0      70.7, 18.8  passed
``lh_aoa_peak``                 22,094   23,189   +1,324.35   +14.78 WC    0      49.4, 8.5   passed
``lh_trk_assoc/lh_trk_gate``    25,989   29,324   +1,377.26   +20.77 BC    0      78.3, 12.7  passed
``lh_trk_update/lh_trk_birth``  29,963   34,207   +1,172.03   -0.16 BC     0      77.7, 12.9  failed
``lh_cfar.u_core.g_fix[0]...``  727      848      +1,176.43   +81.55 BC    0      5.1, 0.9    passed
``lh_cfar/lh_cfar_core``        17,120   18,580   +1,340.62   +8.92 WC     0      36.3, 7.0   passed
``lh_aoa_fetch``                18,767   19,719   +1,726.15   +30.59 BC    0      68.0, 6.3   passed
==============================  =======  =======  ==========  ===========  =====  ==========  ======

The ingest unit, whose plain ``make pnr`` stopped at the supply check after
the grid (PSM-0069), passes with rows at 2 um, the 1 um macro regions and its
wider macro halo. Its detailed route took 15 GB at four threads and 18.8 GB
in all, so it must not route beside another large run. The tracker's update
unit misses hold at BC by 0.16 ps on two endpoints after detailed route, in
its first attempt. The detector's own logic was laid out before a cut
instance on a gated clock kept its clock pin, so its clock gate was left out
of that run. The estimator's fetch unit was laid out with rows at 3 um and
the platform's 2 um macro regions, before the settings above.

The runs marked "passed on earlier grid" passed every check in earlier
layouts, with the platform's macro regions of 2 um and without the minimum
row width, and were not run again on the current RTL and settings. Every other run of
the list has not been run on the current settings, and the runs marked "not
measured" have not been synthesized on their own either.
