Angle-of-arrival estimator microarchitecture
============================================

This page describes how the units of the estimator talk to each other. The
ports and registers seen from outside are in aoa_interface.rst. Types and
widths named here are in ``rtl/lh_aoa_pkg.sv`` and the wiring is in
``rtl/lh_aoa.sv``. Every ``valid``/``ready`` pair follows the AXI4-Stream
rules: a transfer happens in a cycle where both are high, ``valid`` never
waits for ``ready``, and the payload holds while ``valid`` waits.

Units
-----

=================  ===========================================================
Unit               Job
=================  ===========================================================
``lh_aoa_ctrl``    APB registers, job queue, element map and calibration
                   table, interrupts, counters, clock-gate request
``lh_aoa_fetch``   header reads and checks, entry reads, element reads, the
                   second header read, the AR and R channels
``lh_aoa_snap``    two-slot snapshot buffer, exponent alignment, calibration
``lh_aoa_beam``    azimuth and elevation stages with ping-pong buffers
``lh_aoa_peak``    beam power, maximum, neighbour read, fit, result entry
``lh_aoa_wr``      result headers and entries, the AW, W and B channels
``lh_aoa``         top: the units, the AXI port and the clock gate
=================  ===========================================================

``lh_aoa_ctrl`` runs on the free clock. The other five units run on the
gated clock, which ``lh_aoa`` takes from one ``lh_clock_gate`` driven by the
control unit's registered request.

Job start and end
-----------------

Control pulses ``job_start`` for one cycle when a job leaves the queue and
holds the job (``lh_aoa_job_t``), the element map, the calibration table and
``CAL_EN`` steady until the job ends. The clock-gate request rises from a
flop in the same edge as ``job_start``, so the gated units see the pulse. It
stays high until the cycle after ``job_done``.

The result writer pulses ``job_done`` once per job, after the write response
of the final header, with the final flags (``lh_aoa_hdr_flags_t``) and the
header's own error bit. By then every read and write burst of the job has
completed, because the fetch unit sends its end record only after its last
read returned. The writer also pulses ``entry_written`` (with ``flagged``) for
every result entry whose burst it issues, and the fetch and result writer
each pulse ``axi_error`` once per burst with an error response, for the
counters.

Control pulses ``abort`` for one cycle while a job runs. In that cycle the
snapshot, beamformer and peak units drop everything they hold, including a
transfer accepted in that cycle, and the fetch unit offers no element record
after it. The result writer accepts no result after the abort cycle.

Fetch to result writer
----------------------

The fetch unit sends exactly two records per job to the result writer, in
this order:

* ``check`` (``lh_aoa_check_t``), once the five headers are checked: the
  list header's sequence number, count, ``M``, ``RANGE_START`` and time
  stamp, the number of entries to process (``min(count, CAP)``, 0 for a
  headers-only job), and the outcome (``headers_only``, ``axi_error``,
  ``mismatch``, ``overflow``, the copied list flags). An abort before the
  check sends it with ``headers_only`` set and the fields read so far.
* ``end`` (``lh_aoa_fetch_end_t``), once every read of the job has returned:
  ``stale`` from the second header read, ``axi_error`` from entry, element
  and second header reads, ``format``, and ``aborted``.

Element records
---------------

For each entry the fetch unit sends the snapshot unit 16 element records
(``lh_aoa_elem_t``) in element order, the last with ``last`` set, each with
the entry tag (``lh_aoa_tag_t``: entry index, the entry's word 0, and its
``entry_error`` and ``format`` flags). A failed element read has ``error``
set and the value ``(0, 0, -128)``. An entry that reads no element
(``entry_error`` or ``format``) sends one record with ``skip`` and ``last``
set, and it passes the snapshot, beamformer and peak units as a token that
takes at most the time of a normal entry, so that results stay in list order.

The fetch unit keeps at most 32 reads outstanding and issues a read only when
it has room for its data, so ``rready`` stays high.

Snapshot to beamformer to peak
------------------------------

The snapshot unit gathers the 16 records of an entry into one of two slots,
aligns and calibrates them (``lh_aoa_snap_t``, 18-bit ``Z`` per element and
the snapshot exponent) and offers the slot to the beamformer, which takes all
16 values at once. The beamformer forms the 64 azimuth outputs into one half
of its ping-pong buffer and, from the other half, the 256 elevation outputs,
one per clock, in grid index order ``g = 16 p + q`` with ``last`` on
``g = 255``. ``lh_aoa_beam_tag_t`` travels with every beam of the entry. The
peak unit writes the 256 powers into one half of its own ping-pong buffer
while it tracks the maximum, then reads the four neighbours from that half,
fits, and offers the result entry (``lh_aoa_result_t``: the 128-bit entry
beat and whether it carries a flag) to the result writer.

An entry holds each stage for 256 clocks at most, so the elevation stage
sets the pace of one entry per 256 clocks.
