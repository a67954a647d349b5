Synthesis
=========

We synthesize ``lh_isac`` on ASAP7 with the stock OpenROAD flow scripts and
time the netlist at 307.2 MHz (3.255 ns) at the slow corner. The build is
``CFAR_EN = 0`` and ``MAP_EXPORT_EN = 1``, the only one whose units all exist.
This run is how DR13 (every complex multiply in two stages) and the pipelining
of the other units are checked before layout.

Running it
----------

``make synth`` needs ``FLOW_HOME`` set to the ``flow`` folder of the OpenROAD
flow scripts, with the asap7 platform and its fakeram macros. It copies
``rtl/`` and ``syn/`` into ``build/synth/`` and runs there, in three steps:

#. ``syn/memcheck.tcl`` elaborates the design in Yosys and fails if any
   written array over 4,096 bits is left outside the RAM macros.
#. The flow runs ``synth`` (Yosys with the slang front end, then ABC).
#. ``syn/timing.tcl`` loads the netlist in OpenROAD with the slow-corner
   libraries and writes the timing reports.

The target fails if the flow cannot run or if any setup slack is negative. A
run takes about 55 minutes and 2 GB, most of it in the ABC speed script,
which runs on one core. ``make synth ABC_AREA=1`` maps for area instead and
takes about 25 minutes, but ABC then needs 9 GB. Set ``BUILD`` to run it
somewhere else, for example ``make synth BUILD=build/try`` runs in
``build/try/synth/``.

============================  ==============================================
File                          Contents
============================  ==============================================
``syn/config.mk``             flow settings (sources, defines, corners,
                              macros, memory limit)
``syn/constraint.sdc``        clock and port delays
``syn/flist.awk``             expands ``rtl/lh_isac.f`` into a source list
``syn/memcheck.tcl``          RAM size check
``syn/timing.tcl``            setup timing of the netlist, grouped by unit
============================  ==============================================

The reports are in ``build/synth/reports/asap7/lh_isac/base/``.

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

RAMs. ``syn/config.mk`` defines ``LH_ASAP7_MACROS``, so ``lh_ram_sp`` builds every
array over 4,096 bits from ``fakeram7_256x32`` macros. The flow reads the
macro as a black box from its Liberty file, and its LEF and Liberty files are
listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.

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
the ABC script, and not in the obvious direction. Area mapping
(``ABC_AREA=1``) gave +1,236.5 ps worst slack against +1,106.7 ps for the
default speed script, whose figures are the ones given below.

Constraints. The clock ``clk`` on ``i_clk`` has a period of 3,255 ps with no
uncertainty. Every other input and every output has a maximum delay of 20% of
the period (651 ps) and a minimum delay of 20 ps against ``clk``. The SDC has
no exceptions.

Corners. ``CORNER = WC`` makes synthesis map against the slow libraries (SS,
0.63 V, 100 C). ``CORNERS = WC BC`` is set for the later layout stages.

Results
-------

The figures are for the RTL as it was when this page was written, mapped with
the default speed script.

=============================  ===============
Quantity                       Value
=============================  ===============
cells                          524,322
flip-flops                     82,745
RAM macros (256 x 32)          244
clock gates (ICG)              2
standard-cell area             76,729 um2
macro area                     83,932 um2
total area                     160,662 um2
endpoints timed                91,514
worst setup slack (WC)         +1,106.7 ps
total negative slack (WC)      0
=============================  ===============

The flip-flops by unit show where the area goes. The delay lines of the shared
engine are shift registers of flops, and those of the first radix-2² pair
alone hold 28,148 flops.

==============  ===========  ========
Unit            Flip-flops   Macros
==============  ===========  ========
``u_xform``     43,429       0
``u_doppler``   16,119       16
``u_ctdma``     8,293        140
``u_refdiv``    6,013        48
``u_ingest``    4,118        32
``u_ctrl``      3,172        0
``g_mapx``      944          8
``u_axi_mst``   605          0
==============  ===========  ========

Worst setup path of every unit at the slow corner:

=============  ==========  =====================================================
Unit           Slack (ps)  Worst path
=============  ==========  =====================================================
``u_doppler``  1,106.7     last butterfly output ``u_fft.g_stage[8].u_bf.o_im``
                           to ``u_acc.sq_im_r`` (power square)
``u_refdiv``   1,170.2     ``ii8_r`` to ``pi9_r`` in lane 0 (sum of products)
``u_xform``    1,248.2     ``twiddle_r`` to ``prod_qq_r`` in the rotator of
                           pair 2 (multiply stage)
``u_ctdma``    1,341.2     ``u_rd.u_recip.o_recip`` to ``u_rd.m2_low_r``
                           (reciprocal scale multiply)
ports          1,412.2     ``i_apb_pwdata`` to ``o_apb_pready``, combinational
                           through ``u_ctrl``
``u_ctrl``     1,510.5     ``g_mapx.u_mapx.state_r`` to
                           ``u_ctx.lat_sample_r``
``u_ingest``   2,056.9     ``u_bank.wr_data_r`` to ``u_bank.mag_r``
``g_mapx``     2,154.1     ``flen_r`` to ``bank_addr_r``
``u_axi_mst``  2,311.0     ``i_axi_arready`` to ``u_ar_slice.o_data``
=============  ==========  =====================================================

DR13. Every complex multiply meets timing in two stages with room to spare.
The worst stage of each multiplier is:

===============================================  ==========
Multiplier instance                              Slack (ps)
===============================================  ==========
``u_doppler.u_acc`` (channel power)              1,106.7
``u_doppler.u_fft.g_stage[*].g_mul.u_twmul``     1,154.3
``u_refdiv.g_lane[*].u_lane``                    1,170.2
``u_xform.u_core.g_pair[*].g_rotate.u_rotate``   1,248.2
``u_xform.u_core.u_rotate_lanes``                1,320.0
``u_ctdma.u_rd`` (reciprocal scale)              1,341.2
===============================================  ==========

The longest of these stages (the power square) arrives at 2.14 ns, which
leaves about a third of the period for wires and clock skew after placement.

What this run does not cover
----------------------------

The netlist is not placed, so the clock is ideal, wires have no capacitance
and high-fanout nets have no buffers. The select of the corner-turn bin
buffers (``u_ctdma.u_rd.f4_valid_r``) shows the effect. In the area-mapped
netlist it drives 41 and then 32 macro pins through single gates with a
2.3 ns slew, which repair in layout will buffer. Slack will shrink after
placement, and this run only shows that no unit is near the limit in logic
depth.

``syn/timing.tcl`` sets a false path from ``i_rst_n``, because the reset net
reaches every flop unbuffered until placement. The reset paths are timed in
layout. For the same reason one endpoint shows as unconstrained
(``u_ctrl.u_count.cycle_en_r[0]``, whose input depends only on reset).

Hold and the fast corner are not timed, because they mean little before the
clock tree is built. The CFAR detector is not in this build.
