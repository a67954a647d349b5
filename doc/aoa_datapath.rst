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

The azimuth stage works on one snapshot at a time and issues one complex
term a clock, so a snapshot takes exactly 256 clocks, which is also the time
of an entry in the elevation stage. A step counter of 8 bits walks the
snapshot:

=========  ====================================================
Step bits  Meaning
=========  ====================================================
7-4        azimuth bin ``p``
3-2        array row ``m``
1-0        term ``n``, so bits 3-0 are the element ``4 m + n``
=========  ====================================================

The four terms of output ``B1[m][p]`` are summed in the accumulator of the
dot product, and the rounded output is written into a column buffer. A
column holds the four rows of one ``p`` (4 x 2 x 20 bits), and the buffer
has two halves of 16 columns, one half per entry, kept in flops because the
elevation stage reads a whole column in one clock. Every output is complete
3 clocks after its last term, so column ``p`` of a snapshot whose first term
issues in clock 0 is written in clock ``16 p + 18`` when nothing waits.

The elevation stage forms the 256 beams of an entry in grid order through
the same stages, reading column ``p`` for beams ``16 p`` to ``16 p + 15``.
It starts a column as soon as the last row of that column is written, so on
the first entry of a list it runs one column behind the azimuth stage, and
the first beam issues 19 clocks after the first term. Both stages then use
one column every 16 clocks. When the peak unit holds off, the whole
elevation pipeline stops and the azimuth stage runs on.

Both stages count entries modulo 4, and the low bit of the count selects the
half. Column ``p`` of entry ``e`` goes where entry ``e - 2`` had its column
``p``, so the azimuth stage issues a term of that column only once the
elevation stage is past it. The azimuth stage can therefore be up to 31
columns ahead. A counter of written columns (6 bits, entry count and column)
advances with every fourth row, and the elevation stage issues while its
own column is below that count.

The snapshot register is released with the last term of a snapshot, and a
waiting snapshot is taken in that same clock, so a long list keeps the
azimuth stage busy every clock. The entry tag of a half is copied from the
snapshot register while the azimuth stage works on the entry, but only after
the elevation stage has left entry ``e - 2``, which used the same half. The
elevation stage passes it down its pipeline with every beam, and it stays
steady until the last beam of the entry has issued.

Both stages are built from one module, ``lh_aoa_dot``, which forms the
dot product of four complex operands with the twiddles of a grid bin ``k``
(``p`` in azimuth, ``q`` in elevation). Its ``TERMS`` operands come in
together with the number of the first of them (``i_term``), and it looks up
``T[(n (k + 8)) mod 16]`` for each term ``n``, registers operands and
twiddles, takes the real products in the next stage and the exact sum in the
one after, and rounds the sum behind that register. With ``TERMS`` below 4
the sum stage adds the products to its register from ``i_first`` to
``i_last`` and offers the output after the last term. The sum is exact in
both cases, so the result does not depend on how the terms are split. A tag
of ``TAG_W`` bits goes with each output. All three stages hold while
``i_advance`` is low, and an operand is taken only when ``i_valid`` and
``i_advance`` are both high. The azimuth stage advances every clock, and the
elevation stage advances with the beam handshake and registers the rounded
output into ``o_beam``, which is its fourth stage.

=========  =========  ========  =========  ===========  ====================================
Instance   ``TERMS``  ``IN_W``  ``OUT_W``  Multipliers  ``TAG_W``
=========  =========  ========  =========  ===========  ====================================
azimuth    1          18        20         4            8 (entry count, ``p``, ``m``)
elevation  4          20        22         16           68 (beam index, ``lh_aoa_beam_tag_t``)
=========  =========  ========  =========  ===========  ====================================

Each multiplier is 18 bits (the twiddle) by ``IN_W`` bits.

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
is converted to binary32 by ``lh_float`` in five stages beside the fit. A power whose exact
value is below ``2^-126`` gives 0, and one that rounds past the largest finite
value gives 0x7F7F_FFFF.

An entry that was flagged ``ENTRY_ERROR`` or ``FORMAT`` by the fetch unit
passes as a token of 256 zero beams and leaves with words 1 and 2 zero and
only its own flag in word 3, so the results stay in list order.

Abort
-----

``i_abort`` clears the slots, the entry, step and column counters of the
beamformer, the power RAM halves, every pipeline valid bit and the output
registers of all three units in one clock. A transfer offered in the abort
cycle is dropped. The RAM and buffer contents are left as they are, because
nothing reads a half or a column that has not been written again.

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
3.255 ns clock. These runs were made by hand, before ``make synth`` took a
``SYNTH_TOP``. The layouts of the units, with their cell counts from ``make pnr
PNR_STOP=synth``, are in the Layout document (section Estimator).

================  =======  ==========  ===========  ====================================
Unit              Cells    Area (um2)  Worst slack  Worst path
================  =======  ==========  ===========  ====================================
``lh_aoa_snap``   17,786   2,358       1.95 ns      16 x 16 calibration product, 1.28 ns
``lh_aoa_beam``   92,169   11,810      1.50 ns      18 x 18 azimuth product, 1.75 ns
``lh_aoa_peak``   21,670   3,701       1.76 ns      22 x 22 beam power square, 1.48 ns
================  =======  ==========  ===========  ====================================

The beamformer is the largest unit, because of its multipliers and the 5,120
flops of its column buffer. Its row was measured while the azimuth stage
still had 16 multipliers and four twiddle look-ups, so it does not show the
folded azimuth stage yet.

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

``dv/units/aoa_beam`` drives the beamformer alone and compares every beam,
with its index, ``last`` and tag, with a reference of the beamforming rules
in the Numerics section of the specification. Snapshots carry random values up to ``|Z| < 2^16``,
full-scale values, or a plane wave on a grid point, which gives the largest
beams. Besides random backpressure, the beam ready is held low for 300 to
1500 clocks at random, which lets the azimuth stage refill a half while the
elevation stage still reads it. A test fails if this never happens.

===================  ========================================================
Test                 Checks, besides the reference
===================  ========================================================
``aoa_beam_random``  snapshot gaps, backpressure and holds, half refills
``aoa_beam_abort``   aborts at random points, then a clean stream
``aoa_beam_rate``    no gaps or backpressure, exactly 256 clocks an entry
===================  ========================================================

