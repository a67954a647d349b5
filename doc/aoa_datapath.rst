Angle-of-arrival estimator datapath
===================================

The datapath of the estimator is three units in a row: ``lh_aoa_snap`` turns
16 element records into a calibrated snapshot, ``lh_aoa_beam`` forms the 256
grid beams, and ``lh_aoa_peak`` finds and refines the peak and builds the
result entry. The arithmetic is the one of aoa_interface.rst, section
Numerics, bit for bit, and the stream rules and port lists are in
aoa_microarchitecture.rst. Each unit works on two entries at a time, one
being filled and one being worked on, so the elevation stage always finds its
next entry waiting.

Snapshot unit
-------------

Records are written by element number into one of two slots of 16 cells, and
the largest exponent and the failed count of the entry are kept as the records
arrive. A failed record is stored as ``(0, 0, -128)`` whatever cell it
carries. Once a slot has its last record, and the snapshot register is free,
the slot is walked one element a clock through four stages:

=====  ===========================================================
Stage  Work
=====  ===========================================================
1      cell and coefficient selected, shift ``Emax - E`` clamped to 17
2      alignment to ``Emax - 4``, rounded to nearest even
3      the four 16 x 16 calibration products
4      sum and rounding of the complex product, or the aligned value
       when ``CAL_EN`` is clear, written into the snapshot register
=====  ===========================================================

A shift above 17 leaves nothing of a 12-bit mantissa after rounding, which is
why the shift is clamped. The snapshot register is offered to the beamformer
after element 15, about 20 clocks after the last record. In the snapshot type
``z[e][0]`` is the real part and ``z[e][1]`` the imaginary part. A skipped
entry is walked like any other with zero cells.

Beamformer
----------

The azimuth stage takes the whole snapshot and forms the 64 outputs in the
order ``4 p + m``, one a clock, each a 4-term complex dot product with four
twiddle look-ups (operands, products, sum, rounding). The outputs go into one
half of a ping-pong buffer of 2 x 64 complex 20-bit values, kept in flops
because the elevation stage reads the four rows of a column in one clock. The
snapshot register is free again after output 63 has been issued, so the next
snapshot can be taken about 65 clocks after the previous one.

The elevation stage reads a full half and forms the 256 beams in grid order
through the same four stages. When the peak unit holds off, the whole
elevation pipeline stops, and the half is released after beam 255 has been
issued. When the other half is full by then, the stage goes straight on with
it, so the stage issues one beam every clock of a long list and an entry
takes exactly 256 clocks. The entry tag travels down the pipeline with every
beam.

Both stages are built from one module, ``lh_aoa_dot``, which forms one output
a clock from four complex operands and a grid bin ``k`` (``p`` in azimuth,
``q`` in elevation). It looks up ``T[(n (k + 8)) mod 16]`` for each term
``n``, registers operands and twiddles, takes the 16 real products in the
next stage and the exact sums in the one after, and rounds the sums behind
that register. A tag of ``TAG_W`` bits travels with each output. All three
stages hold while ``i_advance`` is low, and an operand is taken only when
``i_valid`` and ``i_advance`` are both high. The azimuth stage advances every
clock and writes the rounded output into the buffer, and the elevation stage
advances with the beam handshake and registers the rounded output into
``o_beam``, which is its fourth stage.

=========  ========  =========  ======================================
Instance   ``IN_W``  ``OUT_W``  ``TAG_W``
=========  ========  =========  ======================================
azimuth    18        20         7 (buffer half, output index)
elevation  20        22         68 (beam index, ``lh_aoa_beam_tag_t``)
=========  ========  =========  ======================================

Peak unit
---------

Each beam is squared (two products, then the sum, 44 bits) and written at its
grid index into one half of the power RAM, two ``lh_ram_sp`` of 256 x 44
bits. A compare stage keeps the running maximum, replaced only by a strictly
larger power, so the lowest grid index wins a tie. After beam 255 the half
waits for the fit sequence, and the next entry goes into the other half.

The fit sequence runs on one entry at a time, counted in steps from its
start:

=======  ==============================================================
Step     Work
=======  ==============================================================
0-3      reads of ``(p-1, q)``, ``(p+1, q)``, ``(p, q-1)``, ``(p, q+1)``,
         all modulo 16, each taken in the step after its read
3, 5     the u and then the v fit enter the fit pipeline
4        the RAM half is released for the next entry
13-15    refined direction, squares and their sum
16       result entry into the output register, held until accepted
=======  ==============================================================

The fit pipeline has seven stages: the two drops ``a`` and ``b``, then
``D = a + b`` and ``N = a - b``, the leading one of ``D``, the table index and
``Nt`` by two barrel shifts, the reciprocal look-up, the 17 x 17 product, and
the rounding of the offset. A zero ``D`` gives a zero offset. The beam power
is converted to binary32 in three stages beside the fit. A power whose exact
value is below ``2^-126`` gives 0, and one that rounds past the largest finite
value gives 0x7F7F_FFFF.

An entry that was flagged ``ENTRY_ERROR`` or ``FORMAT`` by the fetch unit
passes as a token of 256 zero beams and leaves with words 1 and 2 zero and
only its own flag in word 3, so the results stay in list order.

Abort
-----

``i_abort`` clears the slots, the buffer halves, the power RAM halves, every
pipeline valid bit and the output registers of all three units in one clock.
A transfer offered in the abort cycle is dropped. The RAM and buffer contents
are left as they are, because nothing reads a half that has not been
written again.

Constant tables
---------------

The twiddle ROM (16 entries of two 18-bit parts) and the reciprocal table
(1024 entries of 17 bits) are generated by ``rtl/gen/lh_aoa_tables.py`` into
``rtl/lh_aoa_twiddle_rom.sv`` and ``rtl/lh_aoa_recip_rom.sv``. Run it from
the repository root after a change of the table definitions.

Synthesis
---------

Each unit was synthesized alone with the OpenROAD flow scripts and the
repository's ``syn/config.mk`` (``LH_UNIT`` set to the unit and the file
list replaced by the seven datapath files), up to the floorplan. The timing
below is at the slow corner before placement, with ideal clocks, against the
3.255 ns clock. No placed or routed figures exist yet, and no make target runs
this.

================  =======  ==========  ===========  ====================================
Unit              Cells    Area (um2)  Worst slack  Worst path
================  =======  ==========  ===========  ====================================
``lh_aoa_snap``   17,786   2,358       1.95 ns      16 x 16 calibration product, 1.28 ns
``lh_aoa_beam``   92,169   11,810      1.50 ns      18 x 18 azimuth product, 1.75 ns
``lh_aoa_peak``   21,670   3,701       1.76 ns      22 x 22 beam power square, 1.48 ns
================  =======  ==========  ===========  ====================================

The beamformer is the largest unit, because both stages have four complex
multipliers and the azimuth buffer is 5,120 flops.

Unit testbench
--------------

``dv/units/aoa_dsp`` drives the three units chained, with random gaps between
element records and random backpressure on the result, and compares every
result entry bit for bit with a reference of the Numerics section in the
testbench. The reference works in 64-bit integers and computes its own
twiddle and reciprocal tables. Directed tests add their own expectations:

==================  ============================================================
Test                Checks, besides the reference
==================  ============================================================
``random``          plane waves, random cells, failed elements and skipped
                    entries, calibration off then on with a random table
``random_stall``    the same with 50% record gaps and 40% result backpressure
``targets``         noise-free targets within 256 units of the true (u, v)
``grid``            targets on grid points give that grid point
``alias``           targets at u or v = +-1 land on index 0, and a refined
                    point wraps past -1
``edge``            targets near the visible edge, some flagged invisible
``ties``            one or two elements alone, so many grid points tie
``flat``            equal powers everywhere give g = 0 and (-1, -1)
``single_row``      one array row alone gives a flat v axis and a zero offset
``failed``          all elements failed give (-1, -1), some failed elements
``exponents``       exponents up to 255 apart, saturated and zero powers
``cal``             identity, random and disabled calibration tables
``abort``           aborts at random points, then a clean stream
``rate``            no gaps or backpressure, at most 256 clocks an entry
==================  ============================================================

Each test runs in well under a second of CPU time.
