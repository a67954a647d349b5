Layout
======

We lay out Lhotse-ISAC on ASAP7 with the stock OpenROAD flow scripts, from
the same ``syn/config.mk`` and ``syn/constraint.sdc`` that ``make synth``
uses. The default build has 660,809 cells after synthesis (``make synth
SYNTH_KEEP_UNITS=1``). The flow routes
about 30,000 cells an hour on our machines and needs 18 GB for 60,000, so the
block is not laid out whole. Instead every instance of ``lh_isac`` (a unit)
is laid out on its own, as the top of its own run, when it has at most 40,000
cells after synthesis. The units are sized by the constants of ``lh_pkg`` and
have no size parameters of their own, so a larger unit cannot be shrunk for
layout. It is left out and listed below.

Running it
----------

``make pnr LH_UNIT=lh_axi_mst`` lays out one unit, and ``LH_UNIT`` can also
be a list, which runs in turn. Without ``LH_UNIT`` the target runs every unit
of the table below that is within the limit. ``FLOW_HOME`` must point to the
``flow`` folder of the OpenROAD flow scripts. Each unit runs in
``$(BUILD)/pnr/<unit>/`` (or ``$(PNR_DIR)/<unit>/``) from its own copy of
``rtl/`` and ``syn/``, with ``NUM_CORES = 4`` (``PNR_CORES``). The flow's
output goes to ``flow.log`` there, and the reports are under
``reports/asap7/<unit>/base/``. The target is not part of CI.

After the flow has finished, ``syn/pnr_check.py`` reads the flow's reports,
prints the figures of the results table and fails the unit if any of them
misses. The target fails if the flow or the check failed on any unit.

========================================  =======================================
Report                                    What the check takes from it
========================================  =======================================
``reports/.../synth_stat.txt``            cells after synthesis
``reports/.../6_finish.rpt``              worst setup and hold path after
                                          detailed route, each with its corner,
                                          total negative setup slack, setup and
                                          hold violation counts
``logs/.../6_report.json``                cells, macros, area, utilization, and
                                          the worst slacks again, which must
                                          agree with the report
``logs/.../5_2_route.json``,              router DRC violations after the last
``reports/.../5_route_drc.rpt``           iteration, which must agree
``logs/.../5_2_route.log``                routing completed
every step log                            run time and peak memory
========================================  =======================================

The check fails if a report is missing, a value section of the final report
holds a line it does not recognise, a path section does not name exactly one
corner and one slack, or a value it needs is absent. The flow itself stops with an
error if any net is left unrouted after detailed route. It also stops right
after the power grid is built if a macro or tap cell has no supply, with the
open shapes in ``reports/.../2_4_pdn_VDD.rpt`` and ``2_4_pdn_VSS.rpt``.

Setup
-----

Top. ``LH_UNIT`` sets ``DESIGN_NAME`` in ``syn/config.mk``, and the default
is ``lh_isac``, so ``make synth`` is unchanged. Every unit reads the whole
source list of ``rtl/lh_isac.f``, which starts with the shared modules of
``rtl/lh_common.f`` (among them the float converter ``lh_float`` that the
Doppler engine and the detector both use). Yosys elaborates only what the top
instantiates. The top-level parameters ``CFAR_EN`` and
``MAP_EXPORT_EN`` are passed only to ``lh_isac``.

Constraints. The SDC takes its ``current_design`` from ``DESIGN_NAME``, so
the same file serves the block and every unit. The clock ``clk`` on ``i_clk``
has a period of 3,255 ps. Every other input and every output has a maximum
delay of 651 ps (20% of the period) and a minimum delay of 20 ps. These
delays are taken from the clock as it arrives at one register of the design
(``-reference_pin``), not at ``i_clk``. The flops on the other side of a port
hang on the same clock tree, so they see the same insertion delay as ours.
Taken from ``i_clk``, 631 endpoints of ``lh_axi_mst`` missed hold by up to
139 ps after clock tree synthesis, because the insertion delay of the tree
(158 ps at the slow corner) counted on the capture side only, and the hold
repair of the flow stopped at its buffer limit. Before clock tree
synthesis the clock is ideal and the reference changes nothing.

Corners. Setup and hold are timed at both corners, WC (SS, 0.63 V, 100 C) and
BC (FF). The final report of the flow times both corners together and prints
the worst path with its corner. So the hold figure below is the worst over
both corners, and the hold slack at BC is at least that much. Parasitics
after detailed route come from OpenRCX.

Floorplan. Core utilization 40%, aspect ratio 1, 2 um margin, placement
density 0.55, and a 2 um halo around every RAM macro. The small units have
many ports for their size (``lh_axi_mst`` has 1,142 pins around a die of
39 um square).

Power grid. ``syn/pdn.tcl`` builds the platform's grid, with M1 and M2
rails, M5 straps 0.12 um wide at a pitch of 5.4 um and M6 straps above
them, and adds M5 straps of our own over every RAM macro. A macro is
supplied where its VDD and VSS pins, horizontal M4 bars across its width,
cross an M5 strap. The platform's straps sit at fixed positions in the
core, and the bars of two shapes are short enough to fall between them:

==================  ===========  ==========================================
Shape               Bar length   x positions where a platform strap pair
                                 misses VDD or VSS
==================  ===========  ==========================================
``fakeram_512x8``   4.084 um     26% (1.388 um of every 5.4 um)
``fakeram_64x20``   5.224 um     2% (two windows of 0.056 um)
every other shape   5.414 um     none
                    and more
==================  ===========  ==========================================

Our straps are placed from the left edge of each macro, so their place on
the bars does not depend on where the macro is. The first pair runs from
0.94 to 1.252 um (VSS, then VDD 0.192 um further on), and further pairs
follow every 5.4 um. The bars of every shape in ``LH_RAM_MACROS`` start at
most 0.096 um from the macro's edge and are at least 4.084 um long, so the
first pair lies inside them. Over a macro and its halo these straps replace
the core's M5 straps and connect up to the M6 straps, which are 0.288 um
wide at a pitch of 5.4 um. Our straps run the height of the macro's supply
pins, at least 5.856 um (64x25 and 64x28). That is more than one pitch and
one M6 width (5.688 um), so they cross a whole M6 strap of each net wherever
the macro is placed.

Hold margin. The flow repairs hold in clock tree synthesis and again after
global route, on parasitics estimated from the global route. With the flow's
default margin of zero the repair stopped exactly at zero, and the extraction
after detailed route then left 17 endpoints of the delay-feedback stage up
to 1.57 ps short at BC. ``HOLD_SLACK_MARGIN = 10`` (ps) in ``syn/config.mk``
makes both repairs aim 10 ps above zero. The runs of ``lh_axi_mst`` and
``lh_refdiv_lane``, the first runs of ``lh_mapx`` and ``lh_ctrl`` and the
first run of that stage were made before it was set.

Units
-----

Cells after synthesis, from the flow's ``synth`` target run by hand with the
same ``syn/config.mk`` and ``LH_UNIT`` set to the unit, on the RTL before the
channel map and the time stamp. For ``lh_axi_mst`` and ``lh_mapx``, ``make
pnr`` gave the same counts:

==============  ==========  ====================================================
Unit            Cells       Layout
==============  ==========  ====================================================
``lh_axi_mst``  3,357       laid out
``lh_mapx``     5,908       laid out, again with macro buffers (10,562) and
                            on the grid of ``syn/pdn.tcl``
``lh_ctrl``     18,495      laid out at 19,476 with the deferred enable, again
                            on the release RTL (21,712), with the frame
                            start at the port (22,210) and with the enable
                            held in the flush cycle (21,866)
``lh_ingest``   24,115      within the limit, two layouts stopped unfinished
``lh_ctdma``    56,428      over the limit
``lh_refdiv``   89,052      over the limit
``lh_cfar``     112,111     over the limit
``lh_doppler``  144,051     over the limit
``lh_xform``    194,684     over the limit
==============  ==========  ====================================================

``lh_xform`` is the scheduler ``lh_xform_sched``, the clock gate and the
transform core ``lh_fft_core``. The core alone has 193,004 cells after
synthesis, so the units over the limit are laid out one module further down.
``LH_UNIT`` takes any module of the design, with parameter overrides after a
colon, so one instance of each distinct module and parameter set can be laid
out on its own (``make pnr LH_UNIT=lh_fft_rotator:SPAN=256,SPATIAL=0``). With
``PNR_STOP=synth`` the run stops after synthesis and prints the cell count,
which is how the modules below were sized.

=========================================  ==========  ======================
Module and parameters                      Cells       Layout
=========================================  ==========  ======================
``lh_fft_rotator:SPAN=256,SPATIAL=0``      34,857      laid out, passed
``lh_fft_sdf_stage:DELAY=128,TRIVIAL=0``   6,527       laid out, passed, again on the grid
``lh_refdiv_lane``                         19,098      laid out, passed
=========================================  ==========  ======================

The other modules of the five large units have not been sized yet.

Results
-------

Every figure of this table was measured with ``make pnr LH_UNIT=<unit>`` and
printed by ``syn/pnr_check.py``. Setup slack is the worst over both corners,
and its path was at WC. Run time is the sum of the flow's steps on a machine
shared with other jobs, and peak memory is that of the largest step.

=================================  ==============  ==============  ==============
Quantity                           ``lh_axi_mst``  ``lh_mapx``     ``lh_ctrl``
=================================  ==============  ==============  ==============
cells after synthesis              3,357           5,908           19,476
standard cells after layout        4,583           7,114           20,578
RAM macros                         0               4 (128x64)      0
standard-cell area                 581.3 um²       907.4 um²       2,883.2 um²
macro area                         0               1,444.6 um²     0
utilization                        47.7%           41.7%           42.1%
worst setup slack (WC)             +1,629.95 ps    +1,800.60 ps    +1,229.35 ps
total negative setup slack         0               0               0
worst hold slack (both corners)    +5.28 ps (WC)   +0.40 ps (BC)   +34.30 ps (BC)
router DRC violations              0               0               0
unrouted nets                      none            none            none
run time                           41.1 min        48.4 min        93.6 min
peak memory                        2.46 GB         4.31 GB         6.91 GB
check                              passed          passed          passed
=================================  ==============  ==============  ==============

In ``lh_axi_mst`` the worst hold path runs from ``i_axi_rdata[116]``
through its input buffer to the register of ``o_r_data[116]``, at the slow
corner. Its 5 ps of slack is the clock skew between that register and the
reference register of the port delays, which is what the hold margin of a
port comes down to with this SDC. The worst setup path is combinational from
``i_wr_req_valid`` to ``o_wr_req_ready``. The detailed router took 29 of the
41 minutes and cleared 825 violations in four iterations.

In ``lh_mapx`` the worst hold path is at the fast corner, from
``i_cell_data[2]`` to the write data of a row macro, after the flow added 111
hold buffers in clock tree synthesis. The worst setup path runs from
``i_cell_valid`` to ``bank_addr_r``. The detailed router took 32 of the 48
minutes and cleared 1,515 violations in four iterations.

``lh_ctrl`` was laid out from the RTL with the deferred ``ENABLE`` of
control (DR25). Its release RTL adds the staged copy of the configuration
for the commit at channel 0's port and the APB rule for a transfer that
meets a reset. Laid out again on it (``make pnr LH_UNIT=lh_ctrl``), with
21,712 cells after synthesis and 23,048 after layout, it passes every
check: +1,294.15 ps setup at WC, +38.31 ps hold at BC, no DRC violation,
42.3% utilization, 39.8 minutes at 8.58 GB. The layout of ``lh_ingest`` was started after it and stopped
unfinished. A second run on the RTL with the channel map and time stamp was
stopped in detailed route, in the first iteration at 80% with 3,052
violations left, after 95 minutes of detailed route at up to 12.6 GB.

With the frame start decided at channel 0's port, control takes the context
in the cycle after the start and holds the decision for the framer, so it was
laid out a third time on that RTL (``make pnr LH_UNIT=lh_ctrl``): 22,210
cells after synthesis and 23,526 after layout, +1,374.77 ps setup at WC (from
``i_apb_paddr`` to the read data register), +39.12 ps hold at BC, no DRC
violation, 42.2% utilization, 17.7 minutes at 9.21 GB. It passes every
check.

Control holds the run enable low in the cycle of its own flush abort, and it
was laid out a fourth time on that RTL (``make pnr LH_UNIT=lh_ctrl``): 21,866
cells after synthesis and 23,174 after layout, +1,361.58 ps setup at WC
(again from ``i_apb_paddr`` to the read data register), +36.15 ps hold at BC
(from ``i_list_overflow`` to its interrupt status bit), no DRC violation,
42.1% utilization, 21.1 minutes at 8.36 GB. It passes every check.

The map export was laid out again after its reorder buffers moved to
register-file macros (Microarchitecture, Channel map). It passes every
check in its first run on that RTL:

=================================  ==========================
Quantity                           ``lh_mapx`` (macro buffers)
=================================  ==========================
cells after synthesis              10,562
standard cells after layout        12,376
RAM macros                         8 (4 128x64, 4 regfile 128x64)
standard-cell area                 1,568.9 um²
macro area                         2,568.2 um²
utilization                        41.6%
worst setup slack (WC)             +1,802.53 ps
total negative setup slack         0
worst hold slack (BC)              +6.52 ps
router DRC violations              0
unrouted nets                      none
run time                           17.9 min
peak memory                        5.89 GB
check                              passed
=================================  ==========================

The write-mask nets that synthesis left unbuffered (one inverter on 32 mask
pins per lane) no longer limit timing once the flow has repaired the design,
and the worst setup path runs from ``i_cell_valid`` to the address of a row
macro. The worst hold path
runs from ``i_cell_data`` to the write data of a row macro.

That run used the platform's grid. Laid out again with the macro straps of
``syn/pdn.tcl`` on the release RTL (``make pnr LH_UNIT=lh_mapx``, the same
10,562 cells and 12,376 after layout), the map export passes every check:
+1,805.53 ps setup at WC, +7.21 ps hold at BC on the same two paths, no DRC
violation, 41.6% utilization, 20.5 minutes at 7.01 GB. The supply check after
the grid found every macro connected.

Modules below the large units
-----------------------------

These were measured the same way as the units above, with
``LH_UNIT=<module>:<parameters>``. Both runs were made before the hold
margin was set, and ``lh_refdiv_lane`` from the RTL before the channel map
and the time stamp, which left the lane and its reciprocal table unchanged.

=================================  =====================  ==================
Quantity                           ``lh_fft_sdf_stage``   ``lh_refdiv_lane``
                                   ``DELAY=128``
=================================  =====================  ==================
cells after synthesis              6,527                  19,098
standard cells after layout        7,286                  19,706
RAM macros                         14 (64x21)             0
standard-cell area                 910.9 um²              2,453.3 um²
macro area                         864.0 um²              0
utilization                        41.5%                  41.0%
worst setup slack (WC)             +1,709.80 ps           +1,653.68 ps
total negative setup slack         0                      0
worst hold slack (both corners)    -1.57 ps (BC)          +5.57 ps (WC)
hold violations                    17                     0
router DRC violations              0                      0
unrouted nets                      none                   none
run time                           76.8 min               31.4 min
peak memory                        4.03 GB                6.34 GB
check                              failed (hold)          passed
=================================  =====================  ==================

In ``lh_refdiv_lane`` the worst setup path runs from the bit length of the
product (``len11_r``) through the final rounding shift to ``o_mant``, and
the worst hold path from ``i_ref[0]`` to its input register. The detailed
router took 20 of the 31 minutes.

The delay-feedback stage of delay 128 is the first stage of the 256-point
pair, with ``TRIVIAL=0`` and its delay line in 14 RAM macros. The worst of
its 17 hold violations runs at BC from a register of the delay line's high
word to ``wd_in[13]`` of a 64 x 21 macro, whose library hold time is 50 ps.
After global route the flow had found 18 endpoints short of hold and
repaired them with a margin of zero, so the small change of parasitics
after the detailed route was enough to put them back below zero.

The second attempt ran with the hold margin of 10 ps now in
``syn/config.mk`` and passed every check:

=================================  =====================
Quantity                           ``lh_fft_sdf_stage``
                                   ``DELAY=128``, second
=================================  =====================
cells after synthesis              6,527
standard cells after layout        7,441
RAM macros                         14 (64x21)
standard-cell area                 922.2 um²
macro area                         864.0 um²
utilization                        41.8%
worst setup slack (WC)             +1,711.71 ps
total negative setup slack         0
worst hold slack (both corners)    +3.92 ps (BC)
hold violations                    0
router DRC violations              0
unrouted nets                      none
run time                           52.7 min
peak memory                        3.12 GB
check                              passed
=================================  =====================

With the margin the flow inserted 191 hold buffers in clock tree synthesis
and 35 more after global route, and the layout has 155 more standard cells
than the first attempt.

Those two runs used the platform's grid. On the grid of ``syn/pdn.tcl``
(``make pnr LH_UNIT=lh_fft_sdf_stage:DELAY=128,TRIVIAL=0``) the first run
stopped at the supply check after the grid (PSM-0069), because a 9.7 um row
segment between two line-buffer macros had lost its M2 to M5 vias. With the
macros placed with a 4 um halo, the second stopped in macro placement
(MPL-0065), because the macros and halos did not fit at 40%. The third, at
30% utilization, passes every check: 6,527 cells (9,297 after layout),
+1,643.68 ps setup at WC from ``i_valid`` to ``o_data``, +9.38 ps hold at BC
from the line buffer's ``low_r`` to a macro, no DRC violation, 32.4%
utilization, 9.1 minutes at 5.19 GB.

The rotator of the 256-point span, the largest module of the transform core
below 40,000 cells, passed every check in its first attempt:

=================================  =====================
Quantity                           ``lh_fft_rotator``
                                   ``SPAN=256``
=================================  =====================
cells after synthesis              34,857
standard cells after layout        36,117
RAM macros                         0
standard-cell area                 4,412.0 um²
macro area                         0
utilization                        40.8%
worst setup slack (WC)             +1,212.12 ps
total negative setup slack         0
worst hold slack (both corners)    +13.15 ps (WC)
hold violations                    0
router DRC violations              0
unrouted nets                      none
run time                           85.9 min
peak memory                        10.41 GB
check                              passed
=================================  =====================

The flow inserted 166 hold buffers in clock tree synthesis.

Estimator
---------

The estimator ``lh_aoa`` is laid out from the same ``syn/config.mk`` and
SDC, which read ``rtl/lh_aoa.f`` instead of ``rtl/lh_isac.f`` for every top
whose name starts with ``lh_aoa``. The ports of the estimator and of its
units get the same minimum and maximum delays as those of Lhotse-ISAC. The
whole estimator has 154,710 cells after synthesis (``make synth
SYNTH_TOP=lh_aoa``), so it is laid out unit by unit like Lhotse-ISAC.

The beamformer is over the limit. Its two stages are the two instances of
the dot-product module ``lh_aoa_dot``, which are laid out instead, one run
for each parameter set. The rest of the beamformer (the azimuth buffer of
5,120 flops, its read multiplexers and the control) has no layout of its
own, because a run always takes a module with everything below it.

Cells after synthesis, from ``make pnr PNR_STOP=synth`` with the unit as
``LH_UNIT``:

========================================  ======  =========================
Unit                                      Cells   Layout
========================================  ======  =========================
``lh_aoa_ctrl``                           11,482  laid out on the release RTL
                                                  (11,375), passed
``lh_aoa_fetch``                          18,732  not yet laid out
``lh_aoa_snap``                           17,786  laid out, passed, again on the
                                                  release RTL (17,580)
``lh_aoa_beam``                           92,169  over the limit
``lh_aoa_dot:IN_W=18,OUT_W=20,TAG_W=7``   30,376  not yet laid out
``lh_aoa_dot:IN_W=20,OUT_W=22,TAG_W=68``  33,591  not yet laid out
``lh_aoa_peak``                           21,670  stopped in detailed route
``lh_aoa_wr``                             13,947  laid out on the release RTL
                                                  (13,814), passed
========================================  ======  =========================

The count of ``lh_aoa_beam`` is that of the synthesis in the estimator's
datapath description, made by hand before the split. The first
``lh_aoa_dot`` is the azimuth stage and the second the elevation stage.

We started with the units that hold the multipliers and the worst paths of
the synthesis, the snapshot unit (the 16 x 16 calibration product) and the
peak unit (the beam power square and the fit). Both ran at the lowest
priority beside test suites and synthesis runs, with a load average above
20 on the 8 cores.

The layout of ``lh_aoa_peak`` was stopped after 135 minutes, in the first
iteration of detailed route at 20% with no violation, to leave its cores
to the snapshot unit, which was further along. Up to global route it
took 114 minutes at up to 0.87 GB, 20 of them in macro placement of its 16
power RAM macros (64 x 22) and 31 in global placement, and detailed route
had reached 4.76 GB. After global route and the hold repair (94 endpoints
and 119 buffers in clock tree synthesis, 19 and 16 after global route) the
worst setup slack was +1,380.6 ps at WC, from the fit step counter
``fit_step_r`` to the fit register ``f1_b_r``, and the worst hold slack
+10.2 ps at BC, from ``p3_power_r`` to the write data of a power RAM macro.
These are not sign-off figures, because they use the global route's
parasitics.

The snapshot unit passes every check:

=================================  ===============
Quantity                           ``lh_aoa_snap``
=================================  ===============
cells after synthesis              17,786
standard cells after layout        19,312
RAM macros                         0
standard-cell area                 2,483.0 um²
macro area                         0
utilization                        42.4%
worst setup slack (WC)             +1,703.85 ps
total negative setup slack         0
worst hold slack (both corners)    +25.35 ps (BC)
router DRC violations              0
unrouted nets                      none
run time                           163.3 min
peak memory                        6.29 GB
check                              passed
=================================  ===============

Its worst setup path is the calibration product, from ``s2_re_r`` to
``s3_ri_r``, and its worst hold path runs from ``i_elem[47]`` to the tag
register ``tag_r``. Clock tree synthesis and global route found no hold
violation with the 10 ps margin. The detailed router took 78 of the 163
minutes and cleared 3,405 violations in four iterations.

That run was made before the unit reported its idle state to control. Laid
out again on the release RTL (``make pnr LH_UNIT=lh_aoa_snap``, 17,580 cells
after synthesis, 19,101 after layout), the snapshot unit passes every check:
+1,657.95 ps setup at WC on the same calibration product (``s2_cal_r`` to
``s3_ir_r``), +24.94 ps hold at BC from ``i_rst_n`` to ``s3_valid_r``, no DRC
violation, 42.4% utilization, 21.8 minutes at 7.28 GB on an otherwise quiet
machine.

The writer passes every check in its first layout, on the release RTL
(``make pnr LH_UNIT=lh_aoa_wr``, 13,814 cells after synthesis, 14,304 after
layout): +1,347.71 ps setup at WC from a data register to ``o_axi_wdata``,
+32.16 ps hold at BC from ``i_axi_bresp`` to ``o_axi_error``, no DRC
violation, 41.5% utilization, 14.6 minutes at 6.36 GB.
The control unit passes every check in its first layout as well (``make pnr
LH_UNIT=lh_aoa_ctrl``, 11,375 cells after synthesis, 12,658 after layout):
+1,440.85 ps setup at WC from ``i_apb_paddr`` into the job queue
``queue_r``, +32.96 ps hold at BC from ``i_apb_psel`` to ``pready_r``, no DRC
violation, 43.3% utilization, 15.6 minutes at 6.05 GB.

Tracker
-------

The tracker ``lh_trk`` has 182,643 cells after synthesis (``make synth
SYNTH_TOP=lh_trk``), so it is laid out unit by unit from the same
``syn/config.mk`` and SDC, which read ``rtl/lh_trk.f`` for every tracker
top. Cells after synthesis, from ``make pnr PNR_STOP=synth`` on the RTL
before the wider datapath, except the prediction unit, from ``make synth
SYNTH_TOP=lh_trk_predict`` on the release RTL:

=====================  ==========  ===========================================
Unit                   Cells       Layout
=====================  ==========  ===========================================
``lh_trk_fetch``       3,745       laid out at 20% utilization, passed
``lh_trk_ctrl``        6,295       laid out, passed
``lh_trk_wr``          13,618      laid out, passed, again on the release RTL
                                   (15,724)
``lh_trk_predict``     29,680      laid out on the release RTL, passed
``lh_trk_assoc``       74,727      over the limit, two ``lh_trk_gate`` of 26,043
``lh_trk_update``      47,723      over the limit, with ``lh_trk_birth``
                                   (28,975) and ``lh_trk_kalman`` (11,632)
=====================  ==========  ===========================================

The fetch unit is mostly its measurement RAM, 14 macros of 512x8 (2,458 um²)
beside 520 um² of cells. At 40% utilization the macros and their halos took
71% of the core and the macro placer found no tiling (MPL-0003), so the
fetch unit alone is floorplanned at 20%. Its first run stopped there, and
the second, at 20%, passes every check:

=================================  ================
Quantity                           ``lh_trk_fetch``
=================================  ================
cells after synthesis              3,745
standard cells after layout        5,876
RAM macros                         14 (512x8)
standard-cell area                 634.0 um²
macro area                         2,457.8 um²
utilization                        20.8%
worst setup slack (WC)             +1,692.23 ps
total negative setup slack         0
worst hold slack (BC)              +16.63 ps
router DRC violations              0
unrouted nets                      none
run time                           14.6 min
peak memory                        4.34 GB
check                              passed
=================================  ================

Its worst setup path runs from ``i_job`` into the entry address
``entry_addr_r``, and its worst hold path from ``i_axi_rdata`` to the read
data register ``r_data_q``. That run used the platform's grid. Laid out again
with the macro straps of ``syn/pdn.tcl`` on the same RTL (``make pnr
LH_UNIT=lh_trk_fetch``), the fetch unit passes every check: +1,694.22 ps setup at WC, +18.72 ps hold at BC, no DRC
violation, 20.8% utilization, 20.6 minutes at 4.22 GB.

=================================  ===============  ==============
Quantity                           ``lh_trk_ctrl``  ``lh_trk_wr``
=================================  ===============  ==============
cells after synthesis              6,295            13,618
standard cells after layout        7,159            14,466
RAM macros                         0                0
standard-cell area                 1,011.3 um²      2,013.2 um²
utilization                        43.6%            42.3%
worst setup slack (WC)             +1,468.38 ps     +1,571.27 ps
total negative setup slack         0                0
worst hold slack (BC)              +27.37 ps        +31.21 ps
router DRC violations              0                0
unrouted nets                      none             none
run time                           12.0 min         19.1 min
peak memory                        3.45 GB          5.41 GB
check                              passed           passed
=================================  ===============  ==============

In the control unit the worst setup path runs from ``i_apb_paddr`` into the
job registers ``o_job`` and the worst hold path from ``i_fetch_result`` to
``o_predict_start``. In the writer the worst setup path is a data register to
``o_axi_wdata`` and the worst hold path runs from ``i_axi_bresp`` to
``o_axi_error``. These two runs of the control unit and the writer were
made on the RTL before ``ABORT`` moved to its setup cycle. The control unit
was laid out again after the change (6,294 cells, 7,163 after layout) and
passes every check: +1,401.13 ps setup at WC, now on the new path from
``i_apb_paddr`` to ``o_abort``, +25.54 ps hold at BC from ``i_apb_psel`` to
``pready_r``, no DRC violation, 8.8 minutes at 3.43 GB. The writer was laid out
again on the release RTL, with its wider track list words (``make pnr
LH_UNIT=lh_trk_wr``, 15,724 cells after synthesis, 16,627 after layout), and
passes every check: +1,473.39 ps setup at WC, +26.53 ps hold at BC, no DRC
violation, 42.2% utilization, 22.5 minutes at 6.44 GB.

The first layout of the prediction unit (22,603 cells) routed with no
violation left, but the flow's final report stopped on the power-grid check
(PSM-0069). The VDD bars of one working-set macro, ``u_ws`` column 9, a
``fakeram_64x20``, lay between two of the platform's M5 straps. On that RTL
the floorplan passes the supply check with the macro straps of
``syn/pdn.tcl`` (``make pnr LH_UNIT=lh_trk_predict PNR_STOP=floorplan``).
The release RTL of the unit has 29,680 cells (``make synth
SYNTH_TOP=lh_trk_predict``) and a working set of 16 macros of 64x28.

Its first layout (``make pnr LH_UNIT=lh_trk_predict``) stopped in the power
grid step (PDN-0179). The macro placer had put two working-set macros at the
left core edge with their 2 um grid halos 1.1 um apart, and the grid could
not connect the M2 VSS rail of that strip. ``syn/config.mk`` therefore places
the macros of this unit with a 4 um halo, which keeps such strips at least
4 um tall. The second run passes every check:

=================================  ==================
Quantity                           ``lh_trk_predict``
=================================  ==================
cells after synthesis              29,680
standard cells after layout        32,615
RAM macros                         16 (64x28)
standard-cell area                 3,961.6 um²
macro area                         1,404.5 um²
utilization                        41.6%
worst setup slack (WC)             +628.76 ps
total negative setup slack         0
worst hold slack (BC)              +10.52 ps
router DRC violations              0
unrouted nets                      none
run time                           29.5 min
peak memory                        12.13 GB
check                              passed
=================================  ==================

Its worst setup path runs from the port ``i_fetch_result`` into a partial
product register of the multiplier ``u_mul``, and its worst hold path from
``i_rr_r`` to the write data of a working-set macro.

