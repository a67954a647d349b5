Angle-of-arrival estimator microarchitecture
============================================

This page describes how the units of the estimator talk to each other. The
ports and registers seen from outside are in the estimator's interface
specification. Types and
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
``lh_aoa_beam``    azimuth and elevation stages with a column buffer of two halves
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
flop in the same edge as ``job_start``, so the gated units see the pulse.

Every gated unit reports ``o_idle`` when it holds nothing of a job: no
record, no burst and no partly gathered entry. The job ends with the result
writer's ``job_done`` once all five units are idle, and the clock-gate
request stays high while a job runs or any unit is not idle, and in the
cycle after the job ends. After a normal job every unit is idle by the time
of ``job_done``, because the writer waits for every result. After an abort
the fetch unit can still be emptying its FIFOs, one entry a clock, when the
final header's response arrives. For example, with an ``ABORT`` shortly
after the second header read, 32 element records may still be queued in the
fetch unit while the writer needs about ten clocks for the final header. If
the gate closed then, the records would stay in the FIFOs and the next job
would pick them up as its own. Control therefore holds the flags of
``job_done`` and ends the job, with ``JOB_DONE``, ``STATUS.IDLE`` and the
next start, only when the flush is over.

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
16 values at once. The beamformer forms the 64 azimuth outputs one term a
clock into a column buffer of two halves and, one column behind, the 256
elevation outputs, one per clock, in grid index order ``g = 16 p + q`` with
``last`` on ``g = 255``. ``lh_aoa_beam_tag_t`` goes with every beam. The
peak unit writes the 256 powers into one half of its own ping-pong buffer
while it tracks the maximum, then reads the four neighbours from that half,
fits, and offers the result entry (``lh_aoa_result_t``: the 128-bit entry
beat and whether it carries a flag) to the result writer. The beam power in
the entry comes from ``lh_float``, the binary32 converter of the Doppler
engine. The peak unit turns off its subnormal results and its infinity, so a
power below ``2^-126`` gives 0 and one past the largest finite value gives
0x7F7F_FFFF.

An entry holds each stage for 256 clocks at most. The azimuth stage of the
beamformer and its elevation stage both take exactly 256 clocks an entry, and
together they set the pace of one entry per 256 clocks.

Port lists
----------

Every unit has ``i_clk`` and ``i_rst_n``. ``lh_aoa_ctrl`` takes the free
clock, the others the gated clock. Types are from ``lh_aoa_pkg``. The AXI
signals of a unit have the names and widths of the top-level port
(aoa_interface.rst, Ports). A ``_valid``/``_ready`` group is one stream, and
``o_axi_error``, ``o_job_done`` and ``o_entry_written`` are one-cycle pulses.

``lh_aoa_ctrl``:

=========================  =======  ===============================================
Port                       Dir      Type
=========================  =======  ===============================================
``i_apb_*``, ``o_apb_*``   in/out   APB4 slave as on the top level
``o_job_start``            out      ``logic``
``o_job``                  out      ``lh_aoa_job_t``
``o_elem_map``             out      ``lh_aoa_elem_map_t [NUM_ELEM-1:0]``
``o_cal``                  out      ``lh_aoa_cal_t [NUM_ELEM-1:0]``
``o_cal_en``               out      ``logic``
``o_abort``                out      ``logic``
``i_job_done``             in       ``logic``
``i_done_flags``           in       ``lh_aoa_hdr_flags_t``
``i_done_header_error``    in       ``logic``
``i_entry_written``        in       ``logic``
``i_entry_flagged``        in       ``logic``
``i_fetch_axi_error``      in       ``logic``
``i_wr_axi_error``         in       ``logic``
``i_units_idle``           in       ``logic``, AND of the units' ``o_idle``
``o_cg_en``                out      ``logic``, from a flop
``o_irq``                  out      ``logic``
=========================  =======  ===============================================

``lh_aoa_fetch``:

=========================  =======  ===============================================
Port                       Dir      Type
=========================  =======  ===============================================
``i_job_start``            in       ``logic``
``i_job``                  in       ``lh_aoa_job_t``
``i_elem_map``             in       ``lh_aoa_elem_map_t [NUM_ELEM-1:0]``
``i_abort``                in       ``logic``
``o_axi_ar*``              out/in   AR channel (``arvalid``, ``arready`` in,
                                    ``arid``, ``araddr``, ``arlen``, ``arsize``,
                                    ``arburst``)
``i_axi_r*``               in/out   R channel (``rvalid``, ``rready`` out,
                                    ``rid``, ``rdata``, ``rresp``, ``rlast``)
``o_elem_valid``           out      ``logic``
``i_elem_ready``           in       ``logic``
``o_elem``                 out      ``lh_aoa_elem_t``
``o_check_valid``          out      ``logic``
``i_check_ready``          in       ``logic``
``o_check``                out      ``lh_aoa_check_t``
``o_end_valid``            out      ``logic``
``i_end_ready``            in       ``logic``
``o_end``                  out      ``lh_aoa_fetch_end_t``
``o_axi_error``            out      ``logic``
``o_idle``                 out      ``logic``
=========================  =======  ===============================================

``lh_aoa_snap``:

=========================  =======  ===============================================
Port                       Dir      Type
=========================  =======  ===============================================
``i_cal``                  in       ``lh_aoa_cal_t [NUM_ELEM-1:0]``
``i_cal_en``               in       ``logic``
``i_abort``                in       ``logic``
``i_elem_valid``           in       ``logic``
``o_elem_ready``           out      ``logic``
``i_elem``                 in       ``lh_aoa_elem_t``
``o_snap_valid``           out      ``logic``
``i_snap_ready``           in       ``logic``
``o_snap``                 out      ``lh_aoa_snap_t``
``o_idle``                 out      ``logic``
=========================  =======  ===============================================

``lh_aoa_beam``:

=========================  =======  ===============================================
Port                       Dir      Type
=========================  =======  ===============================================
``i_abort``                in       ``logic``
``i_snap_valid``           in       ``logic``
``o_snap_ready``           out      ``logic``
``i_snap``                 in       ``lh_aoa_snap_t``
``o_beam_valid``           out      ``logic``
``i_beam_ready``           in       ``logic``
``o_beam``                 out      ``lh_aoa_beam_t``
``o_beam_tag``             out      ``lh_aoa_beam_tag_t``, valid with ``o_beam``
``o_idle``                 out      ``logic``
=========================  =======  ===============================================

``lh_aoa_peak``:

=========================  =======  ===============================================
Port                       Dir      Type
=========================  =======  ===============================================
``i_abort``                in       ``logic``
``i_beam_valid``           in       ``logic``
``o_beam_ready``           out      ``logic``
``i_beam``                 in       ``lh_aoa_beam_t``
``i_beam_tag``             in       ``lh_aoa_beam_tag_t``
``o_result_valid``         out      ``logic``
``i_result_ready``         in       ``logic``
``o_result``               out      ``lh_aoa_result_t``
``o_idle``                 out      ``logic``
=========================  =======  ===============================================

``lh_aoa_wr``:

=========================  =======  ===============================================
Port                       Dir      Type
=========================  =======  ===============================================
``i_job_start``            in       ``logic``
``i_job``                  in       ``lh_aoa_job_t``
``i_abort``                in       ``logic``
``i_check_valid``          in       ``logic``
``o_check_ready``          out      ``logic``
``i_check``                in       ``lh_aoa_check_t``
``i_end_valid``            in       ``logic``
``o_end_ready``            out      ``logic``
``i_end``                  in       ``lh_aoa_fetch_end_t``
``i_result_valid``         in       ``logic``
``o_result_ready``         out      ``logic``
``i_result``               in       ``lh_aoa_result_t``
``o_axi_aw*``              out/in   AW channel (``awvalid``, ``awready`` in,
                                    ``awid``, ``awaddr``, ``awlen``, ``awsize``,
                                    ``awburst``)
``o_axi_w*``               out/in   W channel (``wvalid``, ``wready`` in,
                                    ``wdata``, ``wstrb``, ``wlast``)
``i_axi_b*``               in/out   B channel (``bvalid``, ``bready`` out,
                                    ``bid``, ``bresp``)
``o_job_done``             out      ``logic``
``o_done_flags``           out      ``lh_aoa_hdr_flags_t``, valid with
                                    ``o_job_done``
``o_done_header_error``    out      ``logic``, valid with ``o_job_done``
``o_entry_written``        out      ``logic``, one pulse per entry beat sent
``o_entry_flagged``        out      ``logic``, valid with ``o_entry_written``
``o_axi_error``            out      ``logic``
``o_idle``                 out      ``logic``
=========================  =======  ===============================================

The abort pulse never falls in the cycle of ``job_start``, and a unit with no
job running ignores it. The result writer takes ``check`` and ``end`` at any
time during the job, and it waits for ``check.entries`` results (or the
abort) before the final header, since the last results leave the peak unit
well after the end record.

Control unit
------------

The control unit decodes and judges every APB access in its setup phase and
registers the outcome, so ``PREADY``, ``PSLVERR`` and ``PRDATA`` come from
flops and the access completes in the next cycle. A write takes effect at the
end of its access phase. A read returns the register as it stood in the setup
cycle, which is why a counter read in the cycle it increments gives the old
value.

The queue is two registers rather than an ``lh_fifo``, because ``ABORT``
empties it in one cycle. A job leaves the queue in the first cycle with no
job running and no table write in its setup phase, and ``job_start`` follows
one cycle later together with the clock-gate request. Holding the start for
a table write in its setup phase lets the write land first, so the starting
job takes the written value, as the specification requires. The request
stays high in the cycle after the job ends so that the gated units clear
their done pulses, and ``CG_CTRL`` holds it high at any time.

An access phase that finds ``PREADY`` low is one whose setup phase fell in
reset or was cut by it, because outside reset every access completes in the
cycle after its setup phase. Control takes such a cycle as a new setup phase
(``setup = psel && (!penable || !pready_r)``), so the transfer completes one
cycle after the reset with what the master holds, and a write cut by the
reset takes effect then.

An ``ABORT`` write while a job runs gives one ``abort`` pulse per job. If it
meets the start of the job, the pulse waits for the cycle after
``job_start``, and if it meets ``job_done``, or comes while the units are
still draining after it, there is no pulse and the job ends normally. Either
way the queue is emptied in the cycle of the write.

Result writer
-------------

Results wait in a 16-entry ``lh_fifo``. Once the opening header's write
response is in, the writer turns whatever the FIFO holds into one burst each
time the write channels are free, cut at the next 4 KB boundary (a full FIFO
gives 16 beats), and sends the W beats straight from the FIFO after the
address. At most 16 bursts wait for a response. The opening header is the
first burst of a job and the final header the last, so responses are told
apart by order alone.

After an abort the writer finishes the burst it has started, drops what the
FIFO still holds, and skips the opening header if it had not yet issued it.
The final header goes out once the check and end records are in, every
expected result has been written (or the job was aborted) and no response is
outstanding. Its word 2 is the number of entries issued, which after an
abort is the number whose burst had started.
An abort that arrives once the final header has been issued is ignored, so
``LAST_FLAGS`` always matches the header in memory.

Test plan
---------

The cover points of the estimator are in ``dv/cover/lh_aoa_cover.sv``, which
is bound into ``lh_aoa`` in the top-level testbench, and ``make coverage``
fails unless every one of them is hit. Results and errors are taken at the
ports. The cover module tells the kind of each burst from its address
against the running job: the list header, a channel map header, a list entry
or else an element for reads, and the result header or else an entry for
writes. A header read after the first five of a job is the second read, and
a header write whose first beat has ``VALID`` set is the final header. The
specification gives SLVERR and DECERR the same outcome on every kind of
access, so each error point counts either response. The tests use SLVERR,
and ``aoa_fit_axes`` also uses DECERR on an element read and an entry write.
Only the abort phases, the fit, the maximum and the queue are taken from
inside the units.

For the abort points we split a job by its records into these phases:

==================  ==========================================================
Phase               Abort pulse
==================  ==========================================================
job start           the ``ABORT`` write meets the cycle a job leaves the queue
                    or its ``job_start``, so the pulse waits
header reads        fetch has not yet sent the check record
entries             check record sent, last element not yet returned
second header read  the five headers are being read again
results             end record sent, final header not yet issued
final header        final header issued, so the abort is ignored
==================  ==========================================================

``ABORT`` with no job running or queued sends no pulse at all and has a
point of its own.

==============================  ==============================================  ======================
Point                           Event                                           Tests
==============================  ==============================================  ======================
``c_flag_valid``                final header with ``VALID``                     every test
``c_flag_aborted``              final header with ``ABORTED``                   ``aoa_abort``
``c_flag_axi_error``            final header with ``AXI_ERROR``                 ``aoa_errors``
``c_flag_headers_only``         final header with ``HEADERS_ONLY``              ``aoa_mismatch``
``c_flag_overflow``             final header with ``OVERFLOW``                  ``aoa_errors``
``c_flag_mismatch``             final header with ``MISMATCH``                  ``aoa_mismatch``
``c_flag_stale``                final header with ``STALE``                     ``aoa_stale``
``c_flag_format``               final header with ``FORMAT``                    ``aoa_errors``
``c_flag_list_axi_error``       final header with ``LIST_AXI_ERROR``            ``aoa_mismatch``
``c_flag_list_overflow``        final header with ``LIST_OVERFLOW``             ``aoa_mismatch``
``c_error_list_header_read``    error response on a list header read            ``aoa_errors``
``c_error_map_header_read``     error response on a channel map header read     ``aoa_errors``
``c_error_entry_read``          error response on a list entry read             ``aoa_errors``
``c_error_element_read``        error response on an element read               ``aoa_errors``
``c_error_header_reread``       error response on the second header read        ``aoa_errors``
``c_error_entry_write``         error response on a result entry write          ``aoa_errors``
``c_error_open_header_write``   error response on the opening header write      ``aoa_errors``
``c_error_final_header_write``  error response on the final header write        ``aoa_errors``
``c_queue_full``                ``PUSH`` with two jobs queued                   ``aoa_regs_queue``
``c_abort_idle``                ``ABORT`` with no job running or queued         ``aoa_abort_phases``
``c_abort_job_start``           abort in the job start phase                    ``aoa_abort_phases``
``c_abort_header_reads``        abort in the header reads                       ``aoa_abort``
``c_abort_entries``             abort in the entries                            ``aoa_abort``
``c_abort_header_reread``       abort in the second header read                 ``aoa_abort_phases``
``c_abort_results``             abort in the results                            ``aoa_abort``
``c_abort_final_header``        abort after the final header is issued          ``aoa_abort``
``c_fit_zero_u``                zero fit denominator on u alone                 ``aoa_fit_axes``
``c_fit_zero_v``                zero fit denominator on v alone                 ``aoa_scene``
``c_fit_zero_both``             zero fit denominator on both axes               ``aoa_errors``
``c_max_tie``                   a later grid point equal to a non-zero maximum  ``aoa_fit_axes``
``c_entry_invisible``           ``INVISIBLE`` on an entry with a good element   ``aoa_scene``
==============================  ==============================================  ======================

Entries that read no element pass the peak unit as zero beams, so they are
left out of the fit and tie points, and the tie point needs a non-zero
maximum. A cell whose elements all failed is left out of the invisible point,
because its direction is ``(-1, -1)`` by rule.

Proofs
------

``make formal`` runs SymbiYosys proofs of the ordering and progress rules of
three units, each at a small size. Every property is written once, in a
checker module (``dv/formal/lh_aoa_<unit>_props_bind.sv``) that looks only at
the unit's ports. A proof instantiates the checker in its harness
(``dv/formal/lh_aoa_<unit>_formal.sv``), which plays the rest of the block and
the AXI slave, and the simulations of ``tb_aoa`` and of the unit testbenches
bind the same checker into every instance of the unit and run its conditions
as concurrent assertions.

The ordering proofs follow one watched item with a counter model. The
checker numbers the items as they go in and as they come out, keeps the tag
of the item whose number is the watched one, and compares it when that
number comes out. In a proof the watched number is a free constant, so the
proof holds for every number. In simulation the checker watches the next
item to go in after each comparison.

+-------------------------+-----------------------------------------------+----------------------------+--------------+
| Proof                   | Property                                      | Size                       | Mode         |
+=========================+===============================================+============================+==============+
| ``aoa_wr_order``        | The n-th result taken from the peak unit      | 16-entry FIFO cut to 2,    | unbounded    |
|                         | leaves as the n-th entry beat, in a burst at  | 2 bursts outstanding, up   |              |
|                         | ``RESULT + 64 + 16 n``. No beat leaves before | to 2 entries a job         |              |
|                         | its result came in, a job that was not        |                            |              |
|                         | aborted writes every result it was promised,  |                            |              |
|                         | and the final header counts the entries       |                            |              |
|                         | written.                                      |                            |              |
+-------------------------+-----------------------------------------------+----------------------------+--------------+
| ``aoa_fetch_pairing``   | The n-th element read is the n-th element     | 2 reads outstanding,       | unbounded,   |
|                         | record. The record leaves only after its read | 1-beat entry bursts,       | k-induction, |
|                         | returned, with element number ``n mod 16``,   | ``CAP`` 2, ``M`` = 128     | depth 8      |
|                         | the read's error flag and the cell that its   |                            |              |
|                         | entry's Doppler bin selects from the returned |                            |              |
|                         | beat. Element reads are single beats, and a   |                            |              |
|                         | job that was not aborted sends one record per |                            |              |
|                         | element read.                                 |                            |              |
+-------------------------+-----------------------------------------------+----------------------------+--------------+
| ``aoa_ctrl_queue``      | The n-th accepted push starts with the job    | queue of 2 (as shipped),   | unbounded    |
|                         | registers it was pushed with, and every start | pushes counted modulo 4,   |              |
|                         | is a queued push, so no job is dropped,       | one bit of every job field |              |
|                         | repeated or reordered. ``PUSH`` is refused    |                            |              |
|                         | exactly when two jobs were queued in its      |                            |              |
|                         | setup cycle, and a refused push leaves the    |                            |              |
|                         | queue as it was.                              |                            |              |
+-------------------------+-----------------------------------------------+----------------------------+--------------+
| ``aoa_wr_progress``,    | The bounds in the next table                  | as above                   | unbounded    |
| ``aoa_ctrl_progress``   |                                               |                            |              |
+-------------------------+-----------------------------------------------+----------------------------+--------------+
| ``aoa_fetch_progress``  | The bounds in the next table                  | as above                   | unbounded,   |
|                         |                                               |                            | k-induction, |
|                         |                                               |                            | depth 8      |
+-------------------------+-----------------------------------------------+----------------------------+--------------+

The progress proofs bound each step that the unit takes on its own, counted
from the cycle in which nothing outside the unit holds it back. A bound of 0
means the same cycle.

===================  =======================================================  =======
Unit                 Handshake                                                Bound
===================  =======================================================  =======
``lh_aoa_wr``        check and end records taken while the job runs           0
``lh_aoa_wr``        result taken while fewer than the FIFO depth are held    0
                     and the job is not aborted
``lh_aoa_wr``        B taken while a burst is open                            0
``lh_aoa_wr``        W beats of an accepted address offered                   0
``lh_aoa_wr``        entry burst on AW once results wait behind the           1
                     acknowledged opening header, the channels are idle and
                     a burst may still be opened
``lh_aoa_wr``        final header on AW once the check and end records are    2
                     in, every promised result is written (or the job was
                     aborted) and nothing is outstanding
``lh_aoa_fetch``     ``RREADY`` high in every cycle after the first out of    0
                     reset
``lh_aoa_fetch``     first read on AR after the job start                     3
``lh_aoa_fetch``     check record after the last of the 20 header beats       3
``lh_aoa_fetch``     end record after the last beat of the second header      3
                     read, or after a headers-only check record is taken
``lh_aoa_fetch``     element record offered after its beat returned, while    3
                     the sink takes the records before it
``lh_aoa_ctrl``      ``PREADY`` in every access phase                         0
``lh_aoa_ctrl``      start pulse once a job is queued, none runs and no       1
                     table write is in its setup phase
``lh_aoa_ctrl``      abort pulse after an ``ABORT`` write to a running job    2
                     that has not ended
===================  =======================================================  =======

The fetch proof also checks that AR holds its address and length until it is
taken and that no more reads are outstanding than the unit's limit. Progress
of the snapshot, beamformer and peak links is not proved. They are covered
by the cycle counts of ``aoa_beam_rate``, ``aoa_dsp_rate`` and
``aoa_list1024``.

The harnesses assume what the rest of the block guarantees: one job at a
time, at most one abort pulse per job and never in the cycle of the start,
the check record once and then the end record once, no more results than
the check promised and none after the abort, and valid and payload held
until ready. The AXI slave answers only outstanding bursts, in order, with
``RLAST`` on the last beat and B only after the last W beat. The fetch
harness returns headers that pass the check (error responses still make a
job headers only) and starts a new job only while the unit reports
``o_idle``, as control does. The control harness keeps the units idle
outside a job and lets a transfer that met a reset show ``PENABLE`` in the
first cycle after it. The result base of the writer proof is 0, because the first four
entries of a list share one 64-byte block and cannot meet a 4 KB boundary.

Before each proof, Yosys simulates one reset cycle and keeps the state it
reaches as the initial state, and ABC simplifies the model (``scorr``,
``dc2``, ``dretime``) before ``pdr``. Without the reset state every flop
starts free, so ``scorr`` finds almost nothing to merge and ``pdr`` takes
several times longer.

The two fetch proofs use k-induction instead (``smtbmc yices``, depth 8),
because ``pdr`` did not converge on the fetch unit. The induction step only
closes with lemmas, which the fetch harness asserts next to the checker's
properties. They are assertions like any other, so a lemma that does not
hold fails the proof. No lemma is an assumption, and the harness assumes
nothing beyond what is listed above. The lemmas tie the unit to the checker
and the slave model:

* ``bursts_r`` equals the read-tag FIFO count plus the AR and request
  registers, and the read-tag count equals the checker's open bursts plus a
  last beat in the return register.
* Each open burst has the same kind (header, entry or element) in the
  checker, the slave and the read-tag FIFO, and the slave's beat counter is
  within the burst length.
* Every FIFO keeps ``wr_ptr_r`` equal to ``rd_ptr_r + count_r`` modulo its
  depth.
* The state, the abort flags and the check and end records agree with the
  checker's view of the job, and a new job starts with every FIFO empty.
* Header beats, entry reads and element reads are counted twice (issued by
  the unit, seen by the checker) and the counts match, including the
  reservations ``entry_res_r`` and ``elem_res_r`` and the elements that the
  entry tags still owe.
* The next entry address of the checker lies between the list start and
  ``entry_addr_r``.

The pairing proof adds lemmas on the watched read. It has been issued
exactly when more element reads than its number were issued, and has
returned likewise. While in flight it sits in the open burst that
``watch_burst_r`` names, behind as many element bursts as elements returned
before it. We number the elements each entry tag in the tag FIFO still owes,
starting from the records already loaded, and every element read in flight,
in the request and AR registers and in the return register carries the
Doppler word of the tag that owns its number. The watched beat carries the
checker's copy of its data in the return register, in the element FIFO and
in the record register, and ``out_idx_r`` is the number of records loaded
modulo 16.

To check that the lemmas do not hide a fault, four faults were planted by
hand in a scratch copy of the unit, and each made its proof fail:

=========================================================  ======================  ====================================
Fault                                                      Proof                   Failing assertion (induction step)
=========================================================  ======================  ====================================
record stage stalls while one element waits alone          ``aoa_fetch_progress``  ``ok_record_bound``
end record waits for ``i_end_ready`` before it is offered  ``aoa_fetch_progress``  ``ok_end_bound``
element reads take their word from ``elem_idx_r``          ``aoa_fetch_pairing``   word lemma
an entry ends after 15 records                             ``aoa_fetch_pairing``   ``out_idx_r`` and tag lemmas
=========================================================  ======================  ====================================

These runs stop in the induction step, because a counterexample from reset
needs more than 30 cycles (20 header beats come first), which is beyond
depth 8. Bounded runs of the first and third faults to depth 40, without the
lemmas, had reached steps 28 and 30 with no counterexample after 15 minutes
and were stopped, so no full trace from reset was seen.

Most lemmas are relaxed after an abort, where the unit drops a request that
has not reached AR and flushes its FIFOs, one entry per cycle.

Two cover runs show that the fetch harness reaches what the proofs watch.
``aoa_fetch_watch_cover`` runs the proofs' harness with their assumptions
and covers the watched read issued, its data returned and its record sent,
which a trace first reaches at step 40. ``aoa_fetch_end_cover`` covers a
job ending, without an abort, after the watched record has left, at step
110 with all 16 records sent, and for that it adds a slave and sinks that
answer at once, no abort and only OKAY responses. Both check one step only
(``skip`` in the .sby), because checking every step from reset took minutes
more, so they must be moved if the unit becomes slower. Every harness takes
its AXI slave from ``dv/formal/lh_axi_slave_formal.sv``, whose parameters keep
the assumptions of each harness as listed above.

A run of ``make formal`` with three jobs, on a machine shared with other
builds (load about 20 on 8 cores), gave these times:

=======================  ==========  ======
Proof                    Status      Time
=======================  ==========  ======
``aoa_wr_order``         PASS        93 s
``aoa_wr_progress``      PASS        94 s
``aoa_ctrl_queue``       PASS        106 s
``aoa_ctrl_progress``    PASS        21 s
``aoa_fetch_pairing``    PASS        61 s
``aoa_fetch_progress``   PASS        42 s
=======================  ==========  ======

An earlier run of the same four passing proofs on the same machine took
51 s, 77 s, 69 s and 10 s, so the times vary with the load. The two fetch
times are from ``make build/formal/aoa_fetch_pairing.result`` and
``make build/formal/aoa_fetch_progress.result``, each run on its own (load
about 13) after the proofs moved to k-induction. Earlier runs of the same
proofs took 42 s and 21 s to 34 s. In a whole ``.ci/run`` beside the test
suite they took 116 s and 94 s, so they run under the ``make formal``
timeout of 600 s like the others.
