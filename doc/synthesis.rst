Synthesis
=========

We synthesize ``lh_isac`` on ASAP7 with the stock OpenROAD flow scripts and
time the netlist at 307.2 MHz (3.255 ns) at the slow corner. ``make synth``
runs its default build (``CFAR_EN = 1``, ``MAP_EXPORT_EN = 1``) together with
the estimator and the tracker. This run is
how DR13 (every complex multiply in two stages) and the pipelining of the
other units are checked before layout. The figures of the default build are
at the end of this page, after the earlier runs of the build without the
detector.

Running it
----------

``make synth`` needs ``FLOW_HOME`` set to the ``flow`` folder of the OpenROAD
flow scripts, with the asap7 platform and its fakeram macros. It synthesizes
the three blocks (``lh_isac``, ``lh_aoa`` and ``lh_trk``), up to
``SYNTH_JOBS`` (default 3) at a time with ``SYNTH_CORES`` (default 2) cores
each. ``make synth SYNTH_TOP=lh_trk`` runs one block alone, and
``SYNTH_TOPS`` takes a list. Each block copies ``rtl/`` and ``syn/`` into a
folder of its own (``build/synth/`` for ``lh_isac``, ``build/synth-lh_aoa/``
and ``build/synth-lh_trk/`` for the others) and runs there, in three steps:

#. ``syn/memcheck.tcl`` elaborates the design in Yosys, fails if any
   written array over 4,096 bits is left outside the RAM macros, and counts
   the macros of each shape (in ``memcheck.log``).
#. The flow runs ``synth`` (Yosys with the slang front end, then ABC).
#. ``syn/timing.tcl`` loads the netlist in OpenROAD with the slow-corner
   libraries and writes the timing reports.

The output of each block goes to ``build/synth-<top>.log``. The logs are
printed once every block has ended, with the cell count, the worst setup
slack and the slack of every unit, and a last line names the blocks that
failed. The target fails if the flow or the timing run fails on any block, or
if any setup slack is negative.

A run of ``lh_isac`` takes about 55 minutes and 2 GB, most of it in the ABC
speed script, which runs on one core. ``make synth ABC_AREA=1`` maps for area
instead and takes about 25 minutes, but ABC then needs 9 GB. The estimator and
the tracker took 10 and 14 minutes on one core each on a shared machine, so
with three jobs the target takes about as long as ``lh_isac`` alone. Set
``BUILD`` to run it somewhere else, for example ``make synth BUILD=build/try``
runs in ``build/try/synth/``.

============================  ==============================================
File                          Contents
============================  ==============================================
``syn/config.mk``             flow settings (sources, defines, corners,
                              macros, memory limit)
``syn/constraint.sdc``        clock and port delays
``syn/flist.awk``             expands ``rtl/lh_isac.f`` into a source list
``syn/memcheck.tcl``          RAM size check and macro count
``syn/timing.tcl``            setup timing of the netlist, grouped by unit
============================  ==============================================

The reports are in ``reports/asap7/<top>/base/`` of the block's folder (for
example ``build/synth/reports/asap7/lh_isac/base/``).

===================================  =========================================
Report                               Contents
===================================  =========================================
``synth_stat.txt``                   cells and area by library cell
``timing/wns.txt``, ``tns.txt``      worst and total negative setup slack
``timing/slack_by_unit.txt``         worst endpoint and failing endpoints
                                     of every unit
``timing/slack_by_block.txt``        the same one level down
``timing/slack_by_instance.txt``     the same for every module instance
``timing/worst_path_by_unit.txt``    full path to the worst endpoint of every
                                     unit
``timing/check_setup.txt``           unclocked and unconstrained endpoints
===================================  =========================================

Setup
-----

RAMs. ``syn/config.mk`` defines ``LH_ASAP7_MACROS``, so ``lh_ram_sp`` builds
every array over 4,096 bits from the platform's single-port fakeram macros.
The flow reads the macros as black boxes from their Liberty files, and the LEF
and Liberty files of every shape the wrapper can choose are listed in
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. Smaller arrays stay behavioural
and the flow maps them to flops.

For each array the wrapper picks, at elaboration, the macro shape that gives
the least total macro area and tiles it in width and depth. The Liberty areas
of the candidate shapes all work out to 0.042 um² a bit, so the least area is
the tiling that leaves the fewest macro bits unused. Tilings within 0.1 % of
each other are taken as equal, and then the one with fewer macros wins (a
256 x 64 array takes one 256x64 macro rather than two 256x32). The 64x256
macro costs twice as much a bit and is not a candidate. For example, a
frequency-buffer bank of 256 x 44 used to take two columns of 256x32, with 20
bits of the second one unused, for 688 um². Four rows of two 64x22 hold it
with no spare bit in 473 um².

=====================================  =========  ==================  ======  ===========
Arrays                                 Size       Macro, tiling       Macros  Area (um²)
=====================================  =========  ==================  ======  ===========
ingest banks (32)                      256 x 32   256x32, 1 x 1       32      11,007.5
corner-turn staging (8)                2048 x 32  256x32, 8 x 1       64      22,015.0
corner-turn bin buffers (8)            1024 x 33  256x34, 4 x 1       32      11,695.5
reference store slots (4)              256 x 64   256x64, 1 x 1       4       2,751.9
map export rows (2)                    128 x 128  128x64, 1 x 2       4       1,375.9
reference coefficients (4)             512 x 16   512x8, 1 x 2        8       1,375.9
corner-turn exponents (3)              512 x 36   512x8, 1 x 5        15      2,579.9
Doppler window (1)                     1024 x 16  512x8, 2 x 2        4       688.0
frequency-buffer banks (16)            256 x 44   64x22, 4 x 2        128     7,567.6
Doppler delay line of 256 (2 banks)    128 x 44   64x22, 2 x 2        8       473.0
Doppler accumulator banks (2)          256 x 124  64x25, 4 x 5        40      2,687.4
engine delay line of 128 beats (1)     64 x 288   64x21, 1 x 14       14      790.1
engine delay lines of 64 and 32 (2)    32 x 288,  32x46, 1 x 7        14      865.3
                                       16 x 288
total                                                                 367     65,873.1
=====================================  =========  ==================  ======  ===========

The tiling is rows x columns of one array, and the area is the Liberty area
of all the macros on the line. ``syn/memcheck.tcl`` prints the count of every
shape, and the test ``ram_macros`` checks the tiling of each of these sizes.

Note that the least area comes from many small macros. The design now has 367
macros instead of 244, and 136 of them are the 64x22 (5.9 x 11.2 um). The
placement halo and the power and signal routing around that many small blocks
are not in the area above, and layout may show that fewer, larger macros are
the better trade for the frequency buffer and the Doppler accumulator.

Macro models. The platform files give pins and timing only. Our simulation
models in ``dv/models/`` (one for each shape the design uses) do one access a
clock and hold the read data until the next read, which is what
``lh_ram_sp`` promises and what its users rely on. The tests ``ram_macros``
and ``xform_engine_macros`` are built with ``LH_ASAP7_MACROS`` and run on
these models.

Engine delay lines. The delay-feedback stages of ``u_xform`` hold 255 beats
of 144 bits in eight lines of 128 beats down to 1. A line advances one slot a
beat of the engine clock and writes one row, and nothing shifts. The lines of
32 beats and more keep two beats in each row of a single-port RAM, written on
even beats and read on odd ones (64 x 288, 32 x 288 and 16 x 288, all above
4,096 bits and so in macros). A beat waits in a parking register until its
pair is complete, so the RAM write has a stage of its own. The shorter lines
are flop arrays.

Clock gates. ``LH_ASAP7_CELLS`` makes ``lh_clock_gate`` instantiate
``OPENROAD_CLKGATE``, and ``OPENROAD_CLKGATE`` makes the platform map it to
``ICGx1_ASAP7_75t_R``. ``ICG*`` is in the platform's ``DONT_USE_CELLS``,
which only stops the mapper from choosing the cell. Both instances
(``u_xform.u_gate`` and ``u_doppler.u_gate``) are in the netlist.

Memory limit. The flow counts constant tables as memories and refuses any
memory over ``SYNTH_MEMORY_MAX_BITS``. Our tables are mapped to logic, and the
largest is the 1024 x 26 reciprocal table of the corner-turn read side, so the
limit is raised to 26,624 bits. The 4,096-bit rule for RAMs is enforced by
``syn/memcheck.tcl`` instead, which skips arrays that are never written.

Mapping. ``SYNTH_ARGS = -noabc`` keeps Yosys from running its own ABC pass
inside ``synth``, because the flow runs ABC with the Liberty files
afterwards with the clock period as its delay target. The slack depends on
the ABC script, and not in the obvious direction. On the RTL before the
engine delay lines moved to RAM, area mapping (``ABC_AREA=1``) gave
+1,236.5 ps worst slack against +1,106.7 ps for the default speed script.
The figures below are for the default speed script.

Constraints. The clock ``clk`` on ``i_clk`` has a period of 3,255 ps with no
uncertainty. Every other input and every output has a maximum delay of 20% of
the period (651 ps) and a minimum delay of 20 ps against ``clk``. The SDC has
no exceptions.

Corners. ``CORNER = WC`` makes synthesis map against the slow libraries (SS,
0.63 V, 100 C). ``CORNERS = WC BC`` is set for the later layout stages.

Results
-------

The figures below were measured with ``make synth`` (default speed script)
on the RTL with the engine delay lines in RAM and the macro shapes chosen as
above. The column "before" repeats the previous run, on the RTL with shift
registers for the delay lines and 256x32 macros throughout.

=============================  ==============  ==============
Quantity                       Before          After
=============================  ==============  ==============
cells                          524,322         521,046
flip-flops                     82,745          51,405
RAM macros                     244             367
clock gates (ICG)              2               2
standard-cell area             76,729 um²      67,749 um²
macro area                     83,932 um²      65,873 um²
total area                     160,662 um²     133,622 um²
endpoints timed                91,514          64,586
worst setup slack (WC)         +1,106.7 ps     +1,172.0 ps
total negative slack (WC)      0               0
=============================  ==============  ==============

The cell count hardly falls, although 31,340 flops are gone. The addressed
flop lines need a write-enable and a read multiplexer on every bit, and the
deeper tilings of the other units add read multiplexers after their macros.
A flop is about four times the area of a two-input gate, so the standard-cell
area falls by 9,000 um² all the same.

Flip-flops and macros by unit, counted by instance name in the netlist:

==============  ==========  ==========  ========  ========
Unit            Flip-flops  Flip-flops  Macros    Macros
                before      after       before    after
==============  ==========  ==========  ========  ========
``u_xform``     43,429      12,064      0         28
``u_doppler``   16,119      16,124      16        52
``u_ctdma``     8,293       8,290       140       111
``u_refdiv``    6,013       6,033       48        140
``u_ingest``    4,118       4,123       32        32
``u_ctrl``      3,172       3,171       0         0
``g_mapx``      944         944         8         4
``u_axi_mst``   605         605         0         0
==============  ==========  ==========  ========  ========

In ``u_xform`` the 36,720 data flops of the shift registers became 4,464 flops
in the short lines, 864 parking flops and 32,256 RAM bits in 28 macros
(1,655 um²). The small changes in the other units come from the row selects
of their new tilings.

The netlist is flat and most gates lose their names in mapping, so cells and
area by unit can only be estimated. We charged every unnamed gate to the unit
of the nearest named register or macro that it feeds, walking the netlist of
this run outside the flow. By that count ``u_xform`` has about 188,000 cells
and 24,030 um² of standard cells, plus its 1,655 um² of macros. The previous
run gave flops by unit only, so there is no such figure for the old
``u_xform``.

Worst setup path of every unit at the slow corner:

=============  ==========  =====================================================
Unit           Slack (ps)  Worst path
=============  ==========  =====================================================
``u_doppler``  1,172.0     ``o_frame`` to the address of the ``u_acc`` bank
                           macros (64x25), one net to 20 macros
``u_refdiv``   1,192.4     ``lane_valid_r`` to the address of the ``u_fbuf``
                           bank macros (64x22), one net to 32 macros
``u_xform``    1,264.1     ``twiddle_r`` to ``prod_qq_r`` in the rotator of
                           pair 0 (multiply stage)
``u_ctrl``     1,419.5     ``g_mapx.u_mapx.state_r`` to
                           ``u_ctx.lat_sample_r``
``u_ctdma``    1,446.0     ``u_rd.u_recip.o_recip`` to ``u_rd.m2_low_r``
                           (reciprocal scale multiply)
ports          1,463.3     ``i_apb_pwdata`` to ``o_apb_pready``, combinational
                           through ``u_ctrl``
``u_ingest``   2,141.2     ``u_bank.wr_data_r`` to ``u_bank.mag_r``
``g_mapx``     2,160.3     ``flen_r`` to ``bank_addr_r``
``u_axi_mst``  2,295.6     ``i_axi_arready`` to ``u_ar_slice.o_data``
=============  ==========  =====================================================

The two worst paths are address nets that reach many small macros through
single unbuffered gates, with slews of 1.4 ns and 2.3 ns. Repair in layout
will buffer them (see below). In ``u_xform`` the delay lines are not near the
limit. Their worst path, from the slot pointer through the write enable of a
16-beat flop line, has 1,304 ps of slack. The butterflies of the three stages
that take read data straight from the macros have 1,727 ps or more at their
output registers.

DR13. Every complex multiply meets timing in two stages with room to spare.
The worst stage of each multiplier is:

===============================================  ==========
Multiplier instance                              Slack (ps)
===============================================  ==========
``u_refdiv.g_lane[*].u_lane``                    1,197.1
``u_doppler.u_acc`` (channel power)              1,206.1
``u_doppler.u_fft.g_stage[*].g_mul.u_twmul``     1,216.8
``u_xform.u_core.g_pair[*].g_rotate.u_rotate``   1,264.1
``u_xform.u_core.u_rotate_lanes``                1,351.8
``u_ctdma.u_rd`` (reciprocal scale)              1,446.0
===============================================  ==========

The tightest of these stages leaves 1.2 ns, about a third of the period, for
wires and clock skew after placement.

What this run does not cover
----------------------------

The netlist is not placed, so the clock is ideal, wires have no capacitance
and high-fanout nets have no buffers. The macro address nets of the Doppler
accumulator and the frequency buffer show the effect. They drive 20 and 32
macro pins through single gates with slews up to 2.3 ns, which repair in
layout will buffer. Slack will shrink after
placement, and this run only shows that no unit is near the limit in logic
depth.

``syn/timing.tcl`` sets a false path from ``i_rst_n``, because the reset net
reaches every flop unbuffered until placement. The reset paths are timed in
layout. For the same reason one endpoint shows as unconstrained
(``u_ctrl.u_count.cycle_en_r[0]``, whose input depends only on reset).

Hold and the fast corner are not timed, because they mean little before the
clock tree is built. The CFAR detector is not in this build.

Default build
-------------

The run below is ``make synth`` on the default build, with the detector, the
engine delay lines in RAM and the macro shapes chosen as above. The detector
adds its fourteen 512 x 32 row RAMs (28 macros of 256x32) and about 14,000
flops, most of them in its 25-cell window, the row taps, the rank network
and the threshold pipelines. The column "before" is the first run of the
default build. The column "now" is the run on the RTL in which the RAM users
keep their read data in flops of their own (649 flops, see
Microarchitecture, RAMs) and the reference store frees the slots of
dropped symbols (DR20). The deferred ``ENABLE`` of control (DR25) came after
this run.

===================================  ==============  ==============
Quantity                             Before          Now
===================================  ==============  ==============
cells                                633,631         638,361
flip-flops                           65,414          66,114
RAM macros                           395             395
clock gates (ICG)                    3               3
total area (cells and macros)        158,226 um²     158,806 um²
macro area                           75,549 um²      75,549 um²
endpoints timed                      79,744          80,444
worst setup slack (WC)               +1,042.5 ps     +1,028.8 ps
total negative slack (WC)            0               0
worst slack at an ICG enable pin     +2,473.3 ps     +2,473.2 ps
===================================  ==============  ==============

In the latest run the worst endpoint is in the detector (``g_cfar``), from a
register of the frame's settings into the rank network, at +1,028.8 ps, and
the next are in the divider (+1,056.6 ps) and the Doppler engine
(+1,109.7 ps) (``timing/slack_by_unit.txt``). The enable
pins of the three clock gates are timed by ``syn/timing.tcl``, which writes
``timing/icg_enable.txt`` and fails on a negative slack or a missing gate.
Each request comes from a flop, so the worst path to an enable pin is the
test enable from its port.


Doppler engine alone
~~~~~~~~~~~~~~~~~~~~

Keeping the clutter mean to a quarter LSB widened the Doppler window
multiplier from 18 x 17 to 20 x 17 bits after the runs above. We timed it
with ``make synth SYNTH_TOP=lh_doppler``, which synthesizes the engine alone
from the same file list and constraints (149,433 cells, 17,262 flip-flops,
23,675 um², about 9 minutes with ``SYNTH_CORES=4``). No setup slack is
negative. The window product runs from the read data of the window macro
through the multiplier into ``s1_re_r`` and ``s1_im_r`` in one stage and has
+1,220.0 ps, beside +1,214.3 ps for the channel power (``u_acc``) and
+1,220.7 ps in the transform (``u_fft``), so the wider multiplier is not the
engine's worst path. Port delays here are those of a block, so the paths from
the engine's ports are pessimistic.


Estimator
---------

``make synth SYNTH_TOP=lh_aoa`` synthesizes the angle-of-arrival estimator
alone, from ``rtl/lh_aoa.f``, with the same flow settings, constraints and
timing script, in ``build/synth-lh_aoa/``. Its only RAMs are the two power
banks of the peak unit (256 x 44 each), which take eight 64x22 macros a
bank. The run below took 23 minutes with ``SYNTH_CORES=4``, 20 of them in
the flow's synthesis step at a peak of 0.7 GB, on a machine shared with the
test suite and a layout.

===================================  ==============
Quantity                             Value
===================================  ==============
cells                                172,114
flip-flops                           19,273
RAM macros                           16 (64x22)
clock gates (ICG)                    1
standard-cell area                   22,550 um²
macro area                           946 um²
total area                           23,496 um²
endpoints timed                      20,010
worst setup slack (WC)               +1,473.5 ps
total negative slack (WC)            0
worst slack at an ICG enable pin     +2,510.8 ps
===================================  ==============

Flip-flops and worst setup endpoint of every unit at the slow corner, from
``timing/slack_by_unit.txt``:

==================  ==========  ==========  ===========================================
Unit                Flip-flops  Slack (ps)  Worst path
==================  ==========  ==========  ===========================================
``u_beam``          7,720       1,473.5     ``az1_tw_im_r`` to ``az2_ii_r`` (azimuth
                                            twiddle product)
``u_snap``          2,057       1,478.3     ``s2_im_r`` to ``s3_ir_r`` (calibration
                                            multiply)
``u_peak``          1,683       1,493.2     ``fit_step_r`` to ``f1_b_r`` (fit)
``u_ctrl``          2,245       1,675.3     ``i_apb_paddr`` to ``queue_r``
``u_fetch``         3,304       1,832.7     ``entry_left_r`` to ``entry_addr_r``
ports                           2,054.9     a register to ``o_axi_wdata``
``u_wr``            2,240       2,067.0     ``i_axi_wready`` to ``flagged_r``
``u_clock_gate``                2,510.8     ``i_test_en`` to the ICG enable
==================  ==========  ==========  ===========================================

Flops are counted by instance name in the netlist, and 24 flops lost their
names in mapping. The enable pin of the one clock gate is timed by
``syn/timing.tcl`` as in Lhotse-ISAC, and its request comes from a flop in
``u_ctrl``, so its worst path is the test enable from the port. One endpoint
is unconstrained (``u_fetch.o_axi_rready``), whose input depends only on
reset, for the same reason as the one in Lhotse-ISAC. No setup slack is
negative, so no path is reported for an RTL fix.

Azimuth stage folded
~~~~~~~~~~~~~~~~~~~~

The azimuth stage of the beamformer now issues one complex term a clock
instead of a whole output of four terms, so it keeps the 256-clock entry
time with 4 multipliers instead of 16 (Angle-of-arrival estimator datapath,
Beamformer). The runs below were made on the same day, with
``SYNTH_CORES=4``. The one before the fold ran the flow's synthesis and the
timing script directly, because ``make synth`` now stops at its memory check
on that RTL: the azimuth buffer ``u_beam.b1_r`` was one flop array of 5,120
bits. The fold keeps the buffer in two flop banks of 2,560 bits, one per
half. The run after the fold is ``make synth SYNTH_TOP=lh_aoa``, and it came
before the peak unit took its binary32 converter from ``lh_float``.

===================================  ==============  ==============
Quantity                             Before          After
===================================  ==============  ==============
cells                                171,878         153,492
flip-flops                           19,267          18,812
flip-flops of ``u_beam``             7,714           7,256
total area (cells and macros)        23,472 um²      21,224 um²
worst setup slack (WC)               +1,465.3 ps     +1,405.5 ps
worst slack at an ICG enable pin     +2,510.8 ps     +2,510.8 ps
===================================  ==============  ==============

The fold saves 18,386 cells, 10.7% of the estimator. The worst path of both
runs is a twiddle product of the elevation stage. The azimuth accumulator,
from the products into the sum register that feeds back into itself, has
+1,409.7 ps (``u_beam.u_az_dot`` in ``timing/slack_by_instance.txt``).

Release RTL
~~~~~~~~~~~

The release RTL of the estimator adds the idle outputs of the datapath
units, which hold the job end and the clock gate until every unit has
drained, the APB rule for a transfer that meets a reset, and the writer's
rule for an ``ABORT`` that meets the final header. ``make synth
SYNTH_TOP=lh_aoa SYNTH_CORES=8`` on it took 6.7 minutes at 0.7 GB on an
otherwise quiet machine:

===================================  ==============
Quantity                             Value
===================================  ==============
cells                                154,710
flip-flops                           18,989
RAM macros                           16 (64x22)
total area (cells and macros)        21,393 um²
endpoints timed                      19,725
worst setup slack (WC)               +1,389.5 ps
total negative slack (WC)            0
worst slack at an ICG enable pin     +2,510.8 ps
===================================  ==============

==================  ==========  ===========================================
Unit                Slack (ps)  Worst path
==================  ==========  ===========================================
``u_beam``          1,389.5     ``ii_r`` to ``sum_re_r`` (elevation stage)
``u_peak``          1,395.7     ``fit_step_r`` to ``f1_b_r`` (fit)
``u_snap``          1,453.4     ``s3_rr_r`` to ``o_snap``
``u_wr``            1,512.2     ``i_axi_awready`` to ``next_addr_r``
``u_ctrl``          1,605.9     ``i_apb_paddr`` to ``queue_r``
``u_fetch``         1,881.5     ``entry_left_r`` to ``entry_res_r``
ports               1,992.7     a register to ``o_axi_wdata``
==================  ==========  ===========================================

``make gate-reset GATE_TOP=lh_aoa`` passes on this netlist (52 output
checks, 12 register reads, 23 s in all), and ``make gate-test
GATE_TOP=lh_aoa JOBS=3`` passes ``aoa_errors`` on it (flatten 25 s,
Verilator 2 minutes at 1.9 GB, C++ compile 74 minutes at 5.2 GB, nearly all
of it one 20 MB file of the netlist, run 13 s).

Tracker
-------

``make synth SYNTH_TOP=lh_trk`` synthesizes the Kalman tracker alone, from
``rtl/lh_trk.f``, in ``build/synth-lh_trk/``. Its reciprocal table
(1024 x 28) is the largest constant table of the design, so for the tracker
and its units ``syn/config.mk`` raises the flow's memory limit to 28,672
bits. The RAMs are the measurement RAM (1024 entries, 14 macros of 512x8),
the working set and the track table (64 slots each), and in the RTL of
this run the claims of the association unit (64x20). The run below took
about 9 minutes with ``SYNTH_CORES=4``, 7 of them in the flow's synthesis
step at a peak of 0.94 GB, on a machine shared with the test suite.

===================================  ==============
Quantity                             Value
===================================  ==============
cells                                166,908
flip-flops                           19,029
RAM macros                           51 (14 512x8, 16 64x25, 8 64x28, 13 64x20)
clock gates (ICG)                    1
standard-cell area                   22,189 um²
macro area                           4,786 um²
total area                           26,975 um²
endpoints timed                      20,714
worst setup slack (WC)               +1,192.7 ps
total negative slack (WC)            0
worst slack at an ICG enable pin     +2,511.1 ps
===================================  ==============

Flip-flops and worst setup endpoint of every unit at the slow corner, from
``timing/slack_by_unit.txt``:

==================  ==========  ==========  ===========================================
Unit                Flip-flops  Slack (ps)  Worst path
==================  ==========  ==========  ===========================================
``u_predict``       1,537       1,192.7     ``step_r`` to the multiplier's partial
                                            product ``high_low_r``
``u_assoc``         7,807       1,195.9     gate lane 1, ``qprod_r_high_r`` to
                                            ``quad_r`` (quadratic form)
``u_update``        5,272       1,245.7     Kalman multiplier, partial products to
                                            ``o_product``
``u_fetch``         587         1,453.8     ``u_ctrl.o_last_ts`` to ``diff_r``
                                            (time-stamp difference)
``u_wr``            2,534       1,720.0     ``i_axi_awready`` to ``next_addr_r``
``u_ctrl``          1,278       1,868.4     ``i_apb_paddr`` to ``o_apb_prdata``
ports                           1,977.4     a register to ``o_axi_wdata``
``u_clock_gate``                2,511.1     ``i_test_en`` to the ICG enable
==================  ==========  ==========  ===========================================

Flops are counted by instance name in the netlist, and 14 flops lost their
names in mapping. The worst paths are the split multipliers of prediction,
gate and update, each of which leaves more than a third of the period. One
endpoint is unconstrained (``u_wr.bready_r``), whose input depends only on
reset. The tracker is above 40,000 cells, so it is laid out unit by unit.

A second run of ``make synth SYNTH_TOP=lh_trk`` followed when ``ABORT``
moved to its setup cycle, which makes a path from the APB inputs through
control's decode into the issue logic of fetch and the writer. It gave
166,265 cells, 19,028 flip-flops and 26,927 um², and no negative slack. Its
worst endpoint is now ``u_wr.next_addr_r`` at +914.6 ps, from
``i_apb_paddr`` through the abort decode and the writer's burst planning
into the 40-bit address add, which includes the 651 ps input delay of the
SDC. The multipliers follow at +1,211.8 ps (``u_predict``) and above, and
the ICG enable has +2,511.1 ps.

The release RTL widens the datapath (covariance with 32 fraction bits, a
46-bit inverse for the update, range and velocity with 24 fraction bits).
Prediction takes a 35 x 45 multiplier in three clocks and the Kalman
update a 44 x 46 one in four. ``make synth SYNTH_TOP=lh_trk SYNTH_CORES=4``
took 13 minutes in the flow's synthesis step at 1.0 GB:

===================================  ==============
Quantity                             Value
===================================  ==============
cells                                182,643
flip-flops                           21,300
RAM macros                           57 (14 512x8, 27 64x25, 16 64x28)
total area (cells and macros)        29,937 um²
endpoints timed                      23,275
worst setup slack (WC)               +781.5 ps
total negative slack (WC)            0
worst slack at an ICG enable pin     +2,511.1 ps
===================================  ==============

==================  ==========  ===========================================
Unit                Slack (ps)  Worst path
==================  ==========  ===========================================
``u_wr``            781.5       ``i_apb_paddr`` (abort) to ``next_addr_r``
``u_predict``       1,076.5     multiplier product to ``p_rr_pred_r``
``u_assoc``         1,101.1     gate lane, ``prod_vv_low_r`` to ``sum_v_r``
``u_update``        1,211.7     Kalman ``acc_tag_r`` to ``rnd_r``
``u_fetch``         1,466.5     ``ts_r`` to ``diff_r``
ports               1,783.8     ``i_apb_paddr`` to a register
``u_ctrl``          1,934.7     ``i_apb_paddr`` to ``o_apb_prdata``
==================  ==========  ===========================================

The worst path is the abort path into the writer. One endpoint is
unconstrained, ``u_wr.bready_r``. ``make gate-reset
GATE_TOP=lh_trk`` passes on this netlist (68 output checks, 30 register
reads, compile 20 s at 1.8 GB, run 20 s), and ``make gate-test GATE_TOP=lh_trk``
passes ``trk_errors`` on it (flatten 51 s, Verilator 3 minutes at 2.2 GB,
C++ compile 7 minutes, run 7 s).

Gate-level simulation
---------------------

Two make targets run a netlist of ``make synth`` outside CI. ``GATE_TOP``
picks the block, ``lh_isac`` (the default build, and the default) or
``lh_aoa``, and the netlist is the mapped Verilog that Yosys writes for it
(``build/synth/results/asap7/lh_isac/base/1_2_yosys.v`` or
``build/synth-lh_aoa/results/asap7/lh_aoa/base/1_2_yosys.v``).
``NETLIST=<file>`` points them at another netlist, and they stop with a
message if the file or ``FLOW_HOME`` is missing. They work in ``build/gate/``
or ``build/gate-lh_aoa/``, and both print their run time and peak memory.

Reset from X
~~~~~~~~~~~~

``make gate-reset`` loads the netlist in Icarus with the platform's cell
models (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the RVT files and
``empty.v``) and our RAM models from ``dv/models/``. The testbench leaves
every flop and RAM word at X. It holds ``i_rst_n`` low for 16 clocks
(``GATE_RESET_CYCLES``) with every input idle: no stream beat or marker,
AXI ``AWREADY``, ``WREADY`` and ``ARREADY`` high and no response, and no
APB access. It then releases reset and checks the control outputs in the
last four reset cycles and in the cycles after release. Each must be 0 or 1,
and where the specification gives a value it must have it. The test passes
only when every one of these checks has run without an error.

For Lhotse-ISAC (``dv/gate/tb_gate_reset.sv``) the outputs are checked in
the 32 cycles after release, and ten APB reads then check ``ID``,
``STATUS``, ``IRQ_STATUS``, ``FRAME_CFG``, ``CP_COUNT``, ``CFAR_CFG``,
``CFAR_ALPHA``, ``SYM_DROPPED`` and the first two ``CP_TABLE`` entries
against their reset values.

=====================  ===========  ===========
Output                 In reset     After reset
=====================  ===========  ===========
``o_rx_tready[3:0]``   0            1
``o_ref_tready``       0            1
``o_axi_awvalid``      0            0
``o_axi_wvalid``       0            0
``o_axi_arvalid``      0            0
``o_axi_bready``       0            known
``o_axi_rready``       0            known
``o_apb_pready``       0            known
``o_axi_wlast``        known        known
``o_apb_pslverr``      known        known
``o_irq``              known        0
=====================  ===========  ===========

For the estimator (``make gate-reset GATE_TOP=lh_aoa``,
``dv/gate/tb_aoa_gate_reset.sv``) the first APB read is offered in the
first cycle after release, because the specification says that such an
access is served normally. Twelve reads follow back to back, each of which
must complete in its first access cycle with its reset value: ``ID``,
``STATUS``, ``IRQ_STATUS``, ``IRQ_ENABLE``, ``CFG``, ``CAP``, both
``ELEM_MAP`` words, ``CAL[0]``, ``CAL[15]``, ``JOBS_DONE`` and
``AXI_ERRORS``. The control outputs are checked in each of the 48 cycles
after release, while the reads run.

=====================  ===========  ===========
Output                 In reset     After reset
=====================  ===========  ===========
``o_axi_awvalid``      0            0
``o_axi_wvalid``       0            0
``o_axi_arvalid``      0            0
``o_axi_bready``       0            known
``o_axi_rready``       0            known
``o_apb_pready``       0            known
``o_axi_wlast``        known        known
``o_apb_pslverr``      known        known
``o_irq``              known        0
=====================  ===========  ===========

For the tracker (``make gate-reset GATE_TOP=lh_trk``,
``dv/gate/tb_trk_gate_reset.sv``) the same checks run on the same nine
control outputs, 68 of them through and after reset, and 30 APB reads follow
from the first cycle after release, among them every configuration register,
``STATUS``, ``IRQ_STATUS``, ``ID_NEXT``, the counters and an unmapped address
that must return 0 with ``PSLVERR``. The three reset testbenches share their
reset hold, output checks and APB read in ``dv/gate/gate_reset_checks.svh``.
The first run, on the tracker's first netlist, failed on ``o_axi_wlast``,
which was X in reset and after it, because the writer compared its beat
count with the head of a FIFO that is not reset. WLAST is now held low while
no burst is open, and the run on the netlist after that change passes (68
output checks, 30 reads, no error; compile 8 s at 1.6 GB, run 7 s).

One top-level test
~~~~~~~~~~~~~~~~~~

``make gate-test`` runs one top-level test (``GATE_TEST``) on the netlist
in Verilator, with its arguments, seed and NumPy checks from
``dv/top/test.mk`` or ``dv/aoa/test.mk``. The defaults are the shortest tests
that take data through every unit with the results checked:

* ``top_cfar_ca_m128`` for Lhotse-ISAC. One 128-symbol frame of the
  three-target scene (about 490,000 clocks) is checked cell by cell against
  the model, and its map and detection list are checked by NumPy.
* ``aoa_errors`` for the estimator. Eleven jobs each get an error response
  on one kind of access, and each is followed by a clean job (about 42,000
  clocks). Every result entry and header is checked against the model.
* ``trk_errors`` for the tracker. Six kinds of error response each end a
  job, and each is followed by a clean job, with every track list word
  checked against the model.

Verilator 5.052 needs two workarounds here:

* It reads the UDP tables of the platform's flop and clock-gate models, but
  then a flop on the main clock samples the new value of a flop behind the
  ICG cell. ``dv/gate/asap7_seq_models.sv`` models ``DFFHQx4_ASAP7_75t_R``
  and ``ICGx1_ASAP7_75t_R`` with nonblocking assignments instead, like the
  flow's own ``dff.v``. ``make gate-models`` (run first by ``gate-test``)
  compares a trace of six flops around a clock gate between these models in
  Verilator and the platform's models in Icarus. It fails with the platform
  models in Verilator.
* It spends hours in its inlining pass on hundreds of thousands of instances
  of one module. Yosys therefore flattens the netlist first, reading the
  combinational cells from the platform's models with ``read_slang``, the
  flops from our model, and keeping the clock gates and RAM macros as
  instances. No optimization runs, only ``opt_clean`` to drop unused wires.

The testbench is then built in two steps, Verilator and then the C++
compile with ``JOBS`` jobs, so that Verilator has released its memory before
the compiler starts. The C++ is left in many files of about 1 MB, one
compiler job each, and compiled at ``-O1``, with the initialization code,
which runs once, at ``-O0``. On one such file of the estimator, ``-O0`` took
66 s and ``-O1`` 125 s. The earlier build grouped the C++ into 16 files at
the default ``-Os``, and each took more than 3 GB in the compiler.

The flattened netlist is renamed ``<block>_netlist``, and
``dv/gate/lh_isac_gate.sv`` or ``dv/gate/lh_aoa_gate.sv`` wraps it under the
block's own name. The Lhotse-ISAC wrapper has the parameters of the RTL and
fails at start unless they select the default build. That netlist has no
internal hierarchy, so ``tb_isac`` is built with ``LH_GATE`` defined and
without the files that reach inside ``lh_isac``. This leaves out the trace
of the scheduler handshake (``+trace_from``), which is a debugging aid, the
cover points of ``dv/cover/lh_isac_cover.sv``, and the bound properties of
``dv/formal/*_props_bind.sv``. The assertions inside the RTL are absent from
the netlist as well. Every other check stays: the scoreboard against the
model, the NumPy checks, the port rules of the testbench and the port
invariants of ``lh_isac_invariants``, which bind to the wrapper. The
estimator's testbench ``tb_aoa`` does not reach inside ``lh_aoa`` and runs
unchanged.

Units kept by the synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_KEEP_UNITS=1`` sets the flow's ``SYNTH_KEEP_MODULES`` to
the nine units of ``lh_isac``, which the flow's ``synth.tcl`` marks
``keep_hierarchy`` before it flattens. Each unit then stays a module of the
netlist, and ABC maps one unit at a time. ``gate-test`` inlines the units
as it reads such a netlist and then flattens it like a flat one.

Such a netlist also gives exact cells and area by unit. The run below is
``make synth SYNTH_KEEP_UNITS=1 SYNTH_CORES=2`` on the RTL with the
channel map and the time stamp, before the clutter mean was kept to a
quarter LSB (which widens the Doppler window multiplier from 18 x 17 to
20 x 17 bits, timed on its own in Doppler engine alone). Its synthesis step took 2 h 28 min at the
lowest priority on the shared machine, at 2.5 GB.

==============  =========  ==========  ======  ===========
Unit            Cells      Flip-flops  Macros  Area (um²)
==============  =========  ==========  ======  ===========
``u_xform``     194,898    12,502      28      26,392
``u_mapx``      162,691    34,664      4       25,722
``u_doppler``   149,524    17,246      52      23,692
``u_cfar``      112,611    13,594      28      24,522
``u_refdiv``    88,646     6,256       140     22,802
``u_ctdma``     56,490     8,469       111     43,665
``u_ingest``    27,280     4,735       32      14,705
``u_ctrl``      20,234     3,730       0       2,878
``u_axi_mst``   3,352      672         0       492
top             9
total           815,735    101,868     395     184,871
==============  =========  ==========  ======  ===========

Cells include the macros and the three clock gates, and area includes the
macro area (75,549 um² in all). The map export has grown from 944 flops to
34,664 with the channel map, whose eight reorder buffers of 4,096 bits were
flop arrays, and it was the second largest unit.

The reorder buffers have since moved onto four register-file macros
(``fakeregfile_128x64``, Microarchitecture, Channel map).
``make synth SYNTH_TOP=lh_mapx`` on the unit alone, on the same day:

===================================  ==============  ==============
Quantity                             Flop buffers    Macro buffers
===================================  ==============  ==============
cells                                159,019         10,562
flip-flops                           34,664          1,653
RAM macros                           4 (128x64)      8 (4 128x64, 4 regfile 128x64)
worst setup slack (WC)               +1,867.1 ps     +1,733.3 ps
===================================  ==============  ==============

The first macro version missed setup by 2,553 ps, because one register drove
the write mask of all four macros (128 pins) through one inverter, and
nothing buffers a net before placement. Each lane now has its own copy of
that address bit, so the worst path is one such copy and its inverter
driving 32 mask pins. That inverter's output slew (about 2.1 ns) is far
beyond the range of the macro's Liberty tables, so the figure rests on
extrapolation until layout buffers the net. The run with flop buffers timed
every path but stopped at the timing script's check for a clock gate, which
a unit without one now passes.

No setup slack of this netlist is negative at the slow corner. The worst is
+1,168.9 ps, from ``lane_valid_r`` of the divider to the address of its
frequency-buffer macros, over 116,243 endpoints, and the three ICG enable
pins have +2,496.7 ps or more. With the hierarchy kept, OpenROAD names
instances with ``/`` after the unit, so ``timing/slack_by_unit.txt`` groups
them one level lower than on a flat netlist.

We meant to build each unit as a Verilator hierarchical block of its own.
Verilator runs one process for each block, but each of them parses every
source of the testbench, the whole flattened netlist included, before it
keeps its own block. A Verilator lint run on four copies of the estimator's
flattened netlist (124 MB, and Lhotse-ISAC has 3.7 times the estimator's
cells) had reached 5.3 GB when we stopped it after 10 minutes. Three blocks
built side by side would therefore pass the 10 GB that we allow a
gate-level build on the shared machines, so the build stays flat.

Release RTL
~~~~~~~~~~~

The figures of this section are those of the release RTL, which has every
change since the run above, among them the clutter mean kept to a quarter
LSB, the map export's reorder buffers on register-file macros, the commit
judged at channel 0's port, the APB rule for a transfer that meets a reset,
the drop count kept by the framer, the frame start decided at channel 0's
port, with its context taken a cycle later and its time stamp in one register
instead of in channel 0's skew FIFO, and the run enable held low in the cycle
of control's own flush abort. ``make synth SYNTH_KEEP_UNITS=1`` took 29.5
minutes at 2.5 GB, on a machine shared with other builds.

==============  =========  ==========  ======  ===========
Unit            Cells      Flip-flops  Macros  Area (um²)
==============  =========  ==========  ======  ===========
``u_xform``     195,807    12,502      28      26,494
``u_doppler``   148,709    17,262      52      23,620
``u_cfar``      113,148    13,594      28      24,559
``u_refdiv``    87,945     6,256       140     22,728
``u_ctdma``     56,744     8,550       111     43,702
``u_ingest``    24,696     4,240       32      14,339
``u_ctrl``      21,759     4,085       0       3,113
``u_mapx``      10,404     1,653       8       3,881
``u_axi_mst``   3,354      672         0       492
top             9
total           662,575    68,814      399     162,930
==============  =========  ==========  ======  ===========

No setup slack is negative at the slow corner over 83,765 endpoints. The
worst is +1,168.9 ps, from ``lane_valid_r`` of the divider to the
address of its frequency-buffer macros, followed by the Doppler window
product (+1,297.1 ps) and the Doppler FFT's twiddle product (+1,332.4 ps).
In control the worst path runs from ``i_tx_marker`` through the start seen
at the port into the event counters (+1,666.9 ps). The three ICG enable pins
have +2,510.4 ps or more. Against the run before, on the RTL without the
held enable, ``u_xform`` comes out 1,863 cells larger and ``u_mapx`` 27
smaller although their RTL did not change, which we have not looked into,
and ``u_ctrl`` 70 smaller.

``make gate-reset`` passes on this netlist: 36 output checks of 14 control
bits and 10 register reads, no error (Icarus compile 50 s at 6.5 GB, run
43 s). ``make gate-test`` was not run on it (see the known issues).

Results
~~~~~~~

Times are wall clock on a machine shared with seven other builds and two
layouts (a load average of about 25 on 8 cores during these runs). Peak
memory is that of the largest single process, as ``/usr/bin/time`` reports
it. The estimator's runs used the netlist of the estimator section above
(172,114 cells).

====================================  ==========================  ============  ===========  ========
Target                                Step                        Time          Peak memory  Result
====================================  ==========================  ============  ===========  ========
``make gate-models``                  both traces, 400 cycles     under 1 min                pass
``make gate-reset GATE_TOP=lh_aoa``   Icarus compile              3 min 35 s    1.7 GB
``make gate-reset GATE_TOP=lh_aoa``   reset, 52 checked cycles    2 min 30 s    0.6 GB       pass
                                      and 12 register reads
``make gate-test GATE_TOP=lh_aoa``    Yosys flatten               2 min 16 s    1.7 GB
``make gate-test GATE_TOP=lh_aoa``    Verilator                   6 min 49 s    2.2 GB
``make gate-test GATE_TOP=lh_aoa``    C++ compile, 107 files,     36 min 35 s   1.8 GB
                                      3 jobs
``make gate-test GATE_TOP=lh_aoa``    ``aoa_errors``, 41,800      46 s          0.1 GB       pass
                                      clocks
``make gate-test GATE_TOP=lh_aoa``    ``GATE_TEST=aoa_scene``,    2 min 24 s    0.1 GB       pass
                                      109,700 clocks, NumPy
                                      check
====================================  ==========================  ============  ===========  ========

On the tracker's netlist after the WLAST change (166,265 cells), with the
machine shared with a layout and a CI run:

====================================  ==========================  ============  ===========  ========
Target                                Step                        Time          Peak memory  Result
====================================  ==========================  ============  ===========  ========
``make gate-reset GATE_TOP=lh_trk``   Icarus compile              8 s           1.6 GB
``make gate-reset GATE_TOP=lh_trk``   reset, 68 output checks     7 s           0.6 GB       pass
                                      and 30 register reads
``make gate-test GATE_TOP=lh_trk``    Yosys flatten               22 s          1.6 GB
``make gate-test GATE_TOP=lh_trk``    Verilator                   1 min 32 s    2.0 GB
``make gate-test GATE_TOP=lh_trk``    C++ compile                 1 min 21 s    0.6 GB
``make gate-test GATE_TOP=lh_trk``    ``trk_errors``              4 s                        pass
====================================  ==========================  ============  ===========  ========

On the first netlist ``trk_reset`` and ``trk_scene`` (500 jobs) also passed
as gate-level tests (``make gate-test GATE_TOP=lh_trk`` with
``GATE_TEST=trk_reset`` and ``GATE_TEST=trk_scene``). The gate builds of the
estimator and the tracker leave out the cover module and the bound
properties, which reach inside the block, as the Lhotse-ISAC build does.

The estimator's reset test also passes with a reset of four cycles
(``make gate-reset GATE_TOP=lh_aoa GATE_RESET_CYCLES=4``). The whole
estimator build never held more than 2.2 GB at once. Its flattened netlist
is 31 MB of Verilog and its C++ 90 MB. The netlist runs at about 0.75 ms of
CPU a clock, and ``aoa_scene`` passes its NumPy check on it as well.

For Lhotse-ISAC the runs below used the netlist of the units table above
(815,735 cells, synthesized with ``SYNTH_KEEP_UNITS=1``).

====================  ==========================  ============  ===========  ============
Target                Step                        Time          Peak memory  Result
====================  ==========================  ============  ===========  ============
``make gate-reset``   Icarus compile              3 min 53 s    7.9 GB
``make gate-reset``   reset, 36 checked cycles    3 min 0 s     2.9 GB       pass
                      and 10 register reads
``make gate-test``    Yosys flatten               6 min         8.1 GB
``make gate-test``    Verilator                   stopped at    10.0 GB      not finished
                                                  9 min
====================  ==========================  ============  ===========  ============

The first ``gate-reset`` on this netlist failed on one read. ``ID`` returned
0x4C48_0110, the value of the specification, where the testbench still
expected the older 0x4C48_0100. The testbench was corrected, and the run
above passed. The first ``gate-test`` on it stopped in the Yosys flatten,
because ``read_slang --keep-hierarchy`` made module names from the escaped
instance names of the units, which RTLIL refuses. The netlist is now read
without that option, and the second ``gate-test`` was started after the
reset test, under a memory watch that stops it above 10 GB. Its flatten
finished in 6 minutes at 8.1 GB, and the watch stopped Verilator after
9 minutes at 10.0 GB, before any C++ was written. Scaled by cells from the
estimator's build (4.7 times as many), the build needs about half an hour
of Verilator and three hours of C++ on the machine as loaded here.

Before this, ``gate-reset`` passed on the netlist of the default build in
the table above (638,361 cells), with a compile of 2 min 7 s at 6.3 GB and a
run of 1 min 44 s at 2.3 GB, and also with a reset of four cycles on the
earlier netlist of the same build. Two builds of ``make gate-test`` on flat
netlists of that build, with the C++ in 16 groups at ``-Os``, were stopped
before they finished, once after 8 minutes of C++ and once after 80 minutes
in all at 8.5 GB (Yosys flatten about 5 minutes at 6.5 GB).
