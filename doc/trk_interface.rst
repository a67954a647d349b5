Kalman tracker interface specification
======================================

The Kalman tracker (``lh_trk``) follows the targets of one Lhotse-ISAC block
from frame to frame. Each job reads one detection list (Lhotse-ISAC interface
specification, section Detection list region), associates its entries with
the tracks it holds, runs a Kalman filter over range and radial velocity for
every track, starts and ends tracks, and writes a track list. It has its own
APB registers, AXI4 master port and interrupt, runs on one clock at
307.2 MHz, and works with any source that writes the same list format. All
arithmetic is fixed point, and every format and rounding is fixed below, so
the transaction-level model is bit exact.

This page is what a user or a testbench sees of the block. The split into
units is in trk_microarchitecture.rst.

Model
-----

A track's state is ``x = (r, v)``. Range ``r`` is in range bins, absolute,
so a detection in kept row ``n`` of a list with ``RANGE_START`` is at range
``RANGE_START + n``. Velocity ``v`` is in velocity units, one unit being a
Doppler bin at ``M`` = 512. A Doppler bin is then 2 units at ``M`` = 256 and
4 units at ``M`` = 128, and the unambiguous span is 512 units at every
``M``, because the symbol period is fixed. A list entry with row ``n`` and
Doppler bin ``d`` gives the measurement::

    z_r = RANGE_START + n
    z_v = s x 512 / M,  s = d for d < M/2, s = d - M otherwise

Both components are measured, so ``H = I``. The motion model is constant
velocity, ``F = [[1, tau], [0, 1]]``, where ``tau`` converts the time-stamp
interval ``dt`` of two lists into range bins per velocity unit. For example,
with 1 ns ticks at 28 GHz a range bin is c / (2 x 122.88 MHz) = 1.22 m and a
velocity unit about 1.17 m/s, so ``|TAU_SCALE|`` is about 0.96e-9 per tick
(``TAU_SCALE`` = 270,000 in the register's units). The sign of
``TAU_SCALE`` sets the Doppler sign convention.

Process noise is white acceleration plus a range term::

    Q = QV x dt x [[tau^2/3, tau/2], [tau/2, 1]] + diag(QR x dt, 0)

The range term is there because the measured velocity is quantized to a
Doppler bin (4 units at ``M`` = 128), so a slow target's range drifts from
the prediction faster than the acceleration term alone allows. Measurement
noise is ``R = diag(R_RANGE, R_VEL x (512/M)^2)``, by default 1/12 bin^2 and
1/12 unit^2, the variance of quantization to a bin.

Each job, for each live track: predict ``x- = F x`` and ``P- = F P F' + Q``,
form ``S = P- + R`` and ``S^-1``, and gate every measurement by
``d^2 = y' S^-1 y`` with the innovation ``y = z - x-``. Its velocity part is
wrapped into [-256, 256) units, so a target that crosses the end of the span
keeps its track. An assigned track is updated with ``K = P- S^-1``,
``x = x- + K y`` and ``P = R S^-1 P-`` (equal to ``(I - K) P-`` for
``H = I``, and symmetric by construction). An unassigned track coasts with
``x-`` and ``P-``. The state velocity is never wrapped: it is kept in a wide
saturating field, so the range prediction of a target beyond the span stays
right, while a target first seen beyond the span stays aliased.

Ports
-----

All ports are synchronous to ``i_clk``.

=====================  =====  =========  =========================================
Port                   Width  Direction  Description
=====================  =====  =========  =========================================
``i_clk``              1      in         clock, 307.2 MHz
``i_rst_n``            1      in         synchronous reset, active low
``i_test_en``          1      in         forces the clock gate open (scan)
``o_axi_aw*``                 out/in     write address: ``awvalid``, ``awready``
                                         (in), ``awid`` (2), ``awaddr`` (40),
                                         ``awlen`` (8), ``awsize`` (3),
                                         ``awburst`` (2)
``o_axi_w*``                  out/in     write data: ``wvalid``, ``wready`` (in),
                                         ``wdata`` (128), ``wstrb`` (16),
                                         ``wlast``
``i_axi_b*``                  in/out     write response: ``bvalid``, ``bready``
                                         (out), ``bid`` (2), ``bresp`` (2)
``o_axi_ar*``                 out/in     read address, as for writes
``i_axi_r*``                  in/out     read data: ``rvalid``, ``rready``
                                         (out), ``rid`` (2), ``rdata`` (128),
                                         ``rresp`` (2), ``rlast``
``i_apb_psel``         1      in         APB4 select
``i_apb_penable``      1      in         APB4 enable
``i_apb_pwrite``       1      in         APB4 write
``i_apb_paddr``        12     in         APB4 byte address
``i_apb_pwdata``       32     in         APB4 write data
``i_apb_pstrb``        4      in         APB4 write strobes
``i_apb_pprot``        3      in         APB4 protection, ignored
``o_apb_prdata``       32     out        APB4 read data
``o_apb_pready``       1      out        APB4 ready
``o_apb_pslverr``      1      out        APB4 error
``o_irq``              1      out        interrupt, level, active high
=====================  =====  =========  =========================================

The AXI4 port is a master with 128-bit data and 40-bit addresses. It issues
only INCR bursts of 16-byte beats (``awsize`` = ``arsize`` = 4) with every
write strobe set, of 1 to 16 beats, never crossing a 4 KB boundary. Every
read uses ID 0 and every write uses ID 0. At most 8 read bursts are
outstanding at a time. Every burst the block issues is completed (all W beats
are sent, every B and R is accepted), even after an error response or an
abort. ``bready`` and ``rready`` are high whenever a response is expected,
and the port never waits on a read to issue a write or the other way round.

Registers
---------

The register block is an APB4 slave with 32-bit registers in a 4 KB space.
Registers take full-word writes only. Every access completes with no wait
state, and ``PREADY`` is low during reset. Unused bits read 0 and ignore
writes. Any other address gets ``PSLVERR`` and reads 0, and a write to a
read-only register gets ``PSLVERR`` and changes nothing.

=======  =======================  ======  ===========================================
Offset   Name                     Access  Description
=======  =======================  ======  ===========================================
0x000    ``ID``                   RO      0x4C54_0100
0x004    ``CTRL``                 WO      push, abort, track clear, counter clear
                                          (reads 0)
0x008    ``STATUS``               RO      idle, busy, clearing, queued jobs, live
                                          tracks
0x00C    ``IRQ_STATUS``           W1C     interrupt status
0x010    ``IRQ_ENABLE``           RW      interrupt enables
0x014    ``CG_CTRL``              RW      clock-gate debug override
0x018    ``LAST_FLAGS``           RO      final header flags of the last job
0x01C    ``ID_NEXT``              RW      birth counter of the next track ID
0x020    ``LIST_LO``              RW      detection list address [31:6] (job)
0x024    ``LIST_HI``              RW      detection list address [39:32] (job)
0x028    ``TRACK_LO``             RW      track list address [31:6] (job)
0x02C    ``TRACK_HI``             RW      track list address [39:32] (job)
0x040    ``TAU_SCALE``            RW      tau per tick (config)
0x044    ``QV``                   RW      velocity process noise per tick (config)
0x048    ``QR``                   RW      range process noise per tick (config)
0x04C    ``R_RANGE``              RW      range measurement variance (config)
0x050    ``R_VEL``                RW      velocity measurement variance at
                                          ``M`` = 512 (config)
0x054    ``P0_RANGE``             RW      range variance of a new track (config)
0x058    ``P0_VEL``               RW      velocity variance of a new track at
                                          ``M`` = 512 (config)
0x05C    ``GATE``                 RW      gate threshold on ``d^2`` (config)
0x060    ``P_LIMIT``              RW      deletion limit on ``p_rr`` (config)
0x064    ``GAP_LIMIT``            RW      longest interval predicted over (config)
0x068    ``TRACK_CFG``            RW      confirmation and deletion rules (config)
0x100    ``JOBS_DONE``            RO      jobs completed
0x104    ``BIRTHS``               RO      tracks started
0x108    ``DELETIONS``            RO      tracks deleted
0x10C    ``REFUSED``              RO      births refused for want of a slot
0x110    ``BUSY_CYCLES``          RO      cycles with a job or a clear running
0x114    ``AXI_ERRORS``           RO      bursts with an error response
=======  =======================  ======  ===========================================

=================  =======  ============  ==========================================
Register           Bits     Reset         Field
=================  =======  ============  ==========================================
``CTRL``           [0]      0             ``PUSH``: write 1 to push the job
                                          registers into the queue
``CTRL``           [1]      0             ``ABORT``: write 1 to abort
``CTRL``           [2]      0             ``TRACK_CLEAR``: write 1 to delete
                                          every track
``CTRL``           [3]      0             ``COUNT_CLEAR``: write 1 to clear the
                                          six counters
``STATUS``         [0]      1             ``IDLE``: no job or clear running,
                                          none queued, no burst outstanding
``STATUS``         [1]      0             ``BUSY``: a job runs
``STATUS``         [2]      0             ``CLEARING``: a track clear runs
``STATUS``         [5:4]    0             ``QUEUED``: jobs waiting, 0 to 2
``STATUS``         [14:8]   0             ``LIVE``: live tracks, 0 to 64, as
                                          committed by the last job
``IRQ_*``          [0]      0             ``JOB_DONE``: a job has ended
``IRQ_*``          [1]      0             ``ERROR``: a job has ended with
                                          ``ABORTED``, ``AXI_ERROR``,
                                          ``INPUT_BAD`` or ``STALE``, or its
                                          final header write failed
``IRQ_*``          [2]      0             ``CLEAR_DONE``: a track clear has
                                          ended
``CG_CTRL``        [0]      0             force the datapath clock on
``LAST_FLAGS``     [15:0]   0             flags word of the last final header
``LAST_FLAGS``     [16]     0             ``HEADER_ERROR``: that header's write
                                          got an error response
``ID_NEXT``        [25:0]   1             birth counter the next birth takes
``*_LO``           [31:6]   0             address bits [31:6], bits [5:0] read 0
``*_HI``           [7:0]    0             address bits [39:32]
``TAU_SCALE``      [23:0]   0x041EB0      signed, ``tau = dt x TAU_SCALE /
                                          2^48`` (reset: 270,000, 1 ns ticks)
``QV``             [31:0]   0x0000_0800   unsigned, unit^2 per tick x 2^48
``QR``             [31:0]   0x0040_0000   unsigned, bin^2 per tick x 2^48
``R_RANGE``        [23:0]   0x01_5555     unsigned, bin^2 x 2^20, at least
                                          0x100 (reset: 1/12)
``R_VEL``          [23:0]   0x01_5555     unsigned, unit^2 x 2^20, at least
                                          0x100 (reset: 1/12)
``P0_RANGE``       [23:0]   0x01_5555     unsigned, bin^2 x 2^20
``P0_VEL``         [23:0]   0x40_0000     unsigned, unit^2 x 2^20 (reset: 4)
``GATE``           [15:0]   0x0936        unsigned, ``d^2`` x 2^8 (reset:
                                          9.21)
``P_LIMIT``        [30:0]   0x0400_0000   unsigned, bin^2 x 2^20 (reset: 64)
``GAP_LIMIT``      [27:0]   0x0400_0000   unsigned, ticks (reset: 2^26)
``TRACK_CFG``      [3:0]    3             ``CONFIRM_M``, 1 to 8
``TRACK_CFG``      [7:4]    5             ``CONFIRM_N``, ``CONFIRM_M`` to 8
``TRACK_CFG``      [15:8]   5             ``DELETE_MISSES``, 1 to 255
=================  =======  ============  ==========================================

Counters are 32 bits, count from 0 after reset or ``COUNT_CLEAR`` and wrap.
``BIRTHS``, ``DELETIONS`` and ``REFUSED`` add each job's counts when the job
ends (the header words 6, 7 and 8 of its final header), and a track clear adds
nothing. ``AXI_ERRORS`` counts every read or write burst that got an error
response, a read burst once whatever the number of failed beats.

Each case below gets ``PSLVERR`` and changes nothing:

* a partial write (``PSTRB`` not all ones), an unmapped address, a write to a
  read-only register;
* ``R_RANGE`` or ``R_VEL`` below 0x100;
* ``TRACK_CFG`` with ``CONFIRM_M`` of 0, ``CONFIRM_N`` below ``CONFIRM_M`` or
  above 8, or ``DELETE_MISSES`` of 0;
* ``ID_NEXT`` of 0, or a write of ``ID_NEXT`` while ``STATUS.IDLE`` is clear;
* ``CTRL.PUSH`` while two jobs are queued;
* ``CTRL.TRACK_CLEAR`` while ``STATUS.IDLE`` is clear.

A ``CTRL`` write with ``ABORT`` set aborts, and its ``PUSH`` and
``TRACK_CLEAR`` bits are ignored with no ``PSLVERR``. A write with both
``PUSH`` and ``TRACK_CLEAR`` but not ``ABORT`` gets ``PSLVERR`` and changes
nothing. A write is
judged by the state in its setup cycle, and a read returns the state of its
setup cycle. An accepted write takes effect at the end of its access cycle,
so the logic sees it from the next cycle on. ``ABORT`` is the exception, as
Abort, track clear and reset describes.

The configuration registers (marked config) can be written at any time. A job
takes all of them as they stand in the cycle it starts and keeps that copy to
its end. The lower bound on ``R_RANGE`` and ``R_VEL`` keeps every entry of
``S^-1`` below 4096 in magnitude.

Jobs
----

Software writes ``LIST`` and ``TRACK`` and sets ``CTRL.PUSH``, which copies
them into the job queue. The queue holds two jobs that have not started. A
job starts in the cycle after it reaches the head of the queue while no job
or track clear runs. Jobs run one at a time in push order, and each goes
through these phases:

1. It reads the list header at ``LIST`` as one 4-beat burst and checks it
   (List checks). After that read it writes the opening track list header at
   ``TRACK``. A failed check ends the job before the commit.
2. It reads entries ``i = 0 .. count - 1`` at ``LIST + 64 + 16 i``, in
   bursts of 1 to 16 beats that never cross a 4 KB boundary, and converts and
   checks each one (Entry checks).
3. After the last entry has returned, it reads the list header again. If
   that read shows ``VALID`` clear or another time stamp, the source rewrote
   the list during the job: ``STALE``, and the job ends before the commit.
4. It predicts every live track, gates and associates the measurements, and
   then commits: every track is updated, coasted or deleted, births start new
   tracks, and the table, the ID counter and the last time stamp take their
   new values. This is the commit point.
5. It writes one track list entry per live track and per track deleted in
   this job, then the final header after the write response of the last
   entry. The job ends with that header's write response.

A job runs up to and including the cycle in which it ends.

A job that ends before the commit (a failed check, ``STALE``, a read error
response or ``ABORT``) leaves the track table, the ID counter and the last
time stamp exactly as they were, writes no entry, and its final header has
``HEADERS_ONLY`` set. The next good list then predicts over the whole
interval. The final header has ``UPDATED`` set exactly when the job
committed.

When a job ends, ``JOBS_DONE`` counts it, ``LAST_FLAGS`` takes its final
flags, ``JOB_DONE`` is raised, and ``ERROR`` is raised as well when the flags
have any of ``ABORTED``, ``AXI_ERROR``, ``INPUT_BAD`` or ``STALE``, or when
the final header write got an error response.

List checks
~~~~~~~~~~~

The list is unusable, and the job sets ``INPUT_BAD`` and ends before the
commit, when its header has any of these:

* a magic other than 0x5444_484C;
* ``VALID`` clear, or any of ``ABORTED``, ``AXI_ERROR`` or ``HEADERS_ONLY``
  set (a failed entry write leaves an older frame's entry in memory);
* an entry count (word 2) above 1024;
* ``M`` (word 5) other than 128, 256 or 512;
* ``RANGE_START`` (word 6) above 768;
* a time stamp (words 12 and 13, unsigned 64 bits) not above the last time
  stamp, while there is one. This also sets ``ORDER``.

A list with ``OVERFLOW`` is used. The flag is copied into the final header
whenever the first header read returned with no error response, whatever the
other checks found. Sequence numbers are not checked. A list with no entry is
read again like any other, so it too can end with ``STALE``.

The last time stamp is that of the last job that committed. After reset and
after a track clear there is none. Then the job predicts nothing, and every
measurement may start a track. Otherwise ``dt`` is the time-stamp difference.
When ``dt`` is above ``GAP_LIMIT``, every track is deleted (cause ``GAP``)
before any measurement is used, ``GAP`` is set in the final header, and the
job goes on as after a clear, except that ``ID_NEXT`` keeps its value. So no
prediction spans more than ``GAP_LIMIT`` ticks, which is what keeps every
format below in range.

Entry checks
~~~~~~~~~~~~

List entry word 0 holds ``[15:0]`` the row ``n`` and ``[31:16]`` the
Doppler bin ``d``, and word 1 the cell power, a binary32 that is compared as
an unsigned 32-bit integer. Words 2 and 3 are not used. An entry whose row is
above 255 or whose Doppler bin is ``M`` or more is skipped: it takes no part
in association or births, it counts in header word 9, and it sets ``FORMAT``.
Its index still names it, so entry indices in the track list are always list
indices.

A read error response on the first header read, an entry read or the second
header read sets ``AXI_ERROR`` and ends the job before the commit, because a
missing measurement would turn into wrong misses and births. The reads
already issued are completed and their data is ignored. A job whose first
header read fails writes its opening header with zero in every word taken
from the list.

Association
-----------

Association is global nearest neighbour in rounds. Only tracks that were
predicted with a positive determinant take part. In each round, every such
track not yet assigned picks its nearest measurement among those that are
in its gate, not skipped, and not yet assigned: the smallest ``d^2``, and of
equal values the lowest entry index. A measurement picked by several tracks
goes to the one with the best key ``{tentative, d^2, slot}``: a confirmed
track wins over a tentative one, then the smaller ``d^2``, then the lower
slot. Status here is the status at the start of the job. Rounds repeat until
one assigns nothing, and there are at most three.

A measurement that is not skipped, not assigned and in the gate of no track
(over all tracks that take part, before any assignment) is a birth candidate.

Track management
----------------

Each track keeps an 8-bit hit history (bit 0 is the latest job), an age
(jobs since birth, the birth job being 1, saturating at 65,535) and a miss
count (consecutive misses, saturating at 255). After association, every
track that existed before the job is handled in slot order:

1. An assigned track is updated and gets a hit, an unassigned one coasts and
   gets a miss. A track deleted for its determinant coasts. The age grows by
   one, the history shifts left taking the hit bit, and the miss count is
   cleared on a hit and grows on a miss.
2. A tentative track with ``h`` hits among its ``age`` jobs (the set bits of
   the history) becomes confirmed when ``age <= CONFIRM_N`` and
   ``h >= CONFIRM_M``. It is deleted (cause ``UNCONFIRMED``) when
   ``h + CONFIRM_N - age < CONFIRM_M``, that is, as soon as confirmation is
   out of reach, so a tentative track never outlives ``CONFIRM_N`` jobs.
3. A track that was confirmed at the start of the job is deleted (cause
   ``MISSES``) when its miss count is ``DELETE_MISSES`` or more.
4. Any track whose new ``p_rr`` is above ``P_LIMIT`` is deleted (cause
   ``COVARIANCE``).

When several causes apply, the lowest cause code is reported. Then births
fill free slots. A slot is free when it holds no live track after the
deletions of this job, so a slot freed in this job can take a birth in the
same job. With ``F`` free slots and ``C`` candidates, all candidates start
when ``C <= F``. Otherwise the ``F`` strongest start (largest power word,
and of equal powers the lower entry index), and the other ``C - F`` are
refused, counted in header word 8, and ``BIRTHS_REFUSED`` is set. The
candidates that start are taken in entry order and given the free slots in
ascending order.

A new track has ``r = z_r``, ``v = z_v``, ``p_rr = P0_RANGE``, ``p_rv = 0``,
``p_vv = P0_VEL x (512/M)^2`` (in real units, stored as Numerics gives),
history 1, age 1, no miss, and is tentative,
or confirmed when ``CONFIRM_M`` is 1. It takes the ID ``{ID_NEXT[25:0],
slot[5:0]}``, after which ``ID_NEXT`` grows by one, wrapping from
``2^26 - 1`` to 1. Two live tracks never share an ID, because they hold
different slots, and an ID recurs only after 2^26 births. Reset and a track
clear set ``ID_NEXT`` to 1.

Track list
----------

The track list is a 64-byte header at ``TRACK`` followed by entries of 48
bytes (three beats), entry ``j`` at offset ``64 + 48 j``. Entries are in
slot order. A slot can have two entries: first the track deleted in this job,
then the track born into it. Words are 32-bit little-endian.

=====  ===================================================================
Word   Entry content
=====  ===================================================================
0      [5:0] slot, [9:8] status (0 tentative, 1 confirmed, 2 deleted),
       [14:12] deletion cause (0 none, 1 ``GAP``, 2 ``DETERMINANT``,
       3 ``COVARIANCE``, 4 ``UNCONFIRMED``, 5 ``MISSES``), [15] born in
       this job, [23:16] hit history, [31:24] miss count
1      track ID
2      [15:0] age, [25:16] assigned entry index, [31] assigned
3      [15:0] ``d^2`` of the assignment (0 when unassigned), [16] velocity
       innovation wrapped, [17] a saturation in this track this job
4      ``r`` bits [39:8], signed, 16 fraction bits (bins)
5      ``v`` bits [39:8], signed, 16 fraction bits (velocity units)
6      ``p_rr`` bits [42:12], 20 fraction bits (bin^2)
7      ``p_rv`` bits [43:12], signed, 20 fraction bits (bin unit)
8      ``p_vv`` bits [42:12], 20 fraction bits (unit^2)
9      [11:0] ``p_rr`` bits [11:0], [23:16] ``r`` bits [7:0]
10     [11:0] ``p_rv`` bits [11:0], [23:16] ``v`` bits [7:0]
11     [11:0] ``p_vv`` bits [11:0]
=====  ===================================================================

A deleted track's entry carries its state of this job: updated or coasted,
and for ``GAP`` everything as committed before the job (state, age, history
and miss count, with the assigned bit clear). Its status field is 2, and bit
15 is clear. A track born in this job has word 2 bits [31:16] and word 3
zero, and an unassigned track has word 2 bits [31:16] and word 3 bits [16:0]
zero as well. A track born and deleted in the same job does not
occur. A confirmed track's entry has status 1, also in the job it was
confirmed.

=====  ===================================================================
Word   Header content
=====  ===================================================================
0      magic 0x4B54_484C
1      list sequence number (list header word 1)
2      entries written
3      flags: [0] ``VALID``, [1] ``ABORTED``, [2] ``AXI_ERROR``,
       [3] ``HEADERS_ONLY``, [4] ``OVERFLOW``, [5] ``INPUT_BAD``,
       [6] ``STALE``, [7] ``FORMAT``, [8] ``ORDER``, [9] ``SATURATED``,
       [10] ``BIRTHS_REFUSED``, [11] ``UPDATED``, [12] ``GAP``
4      list entries read and converted (0 to 1024)
5      assignments
6      births
7      deletions
8      births refused
9      entries skipped (``FORMAT``)
10     [9:0] ``M`` (list header word 5)
11     [9:0] ``RANGE_START`` (list header word 6)
12     time stamp [31:0] (list header word 12)
13     time stamp [63:32] (list header word 13)
14     [6:0] live tracks, [22:16] confirmed tracks, after the job
15     zero
=====  ===================================================================

The header is written twice, as the Lhotse-ISAC headers are. The opening
header has ``VALID`` clear and words 2 to 9, 14 and the flags word zero, and
words 1 and 10 to 13 as in the final header. The final header has ``VALID``
set. Software reads the header, and if ``VALID`` is set with the expected
sequence number and time stamp, the entries belong to it. Words taken from a
list header that could not be read, or was never read because the job was
aborted first, are zero. A list header counts as read from the second cycle
after its last beat. Words 5 to 8 and 14 of a job that ended before the
commit are zero. Words 4 and 9 and ``FORMAT`` are reported only by a job that committed or
ended with ``STALE``, and are zero otherwise.

Entries are written after the opening header's write has been issued, in
bursts of 1 to 16 beats that never cross a 4 KB boundary, and how they are
grouped into bursts is free. A failed write of an entry or of the opening
header is not retried, later writes go on, and the final header has
``AXI_ERROR``, while the table is committed as normal. A failed final header
write is reported only in ``LAST_FLAGS.HEADER_ERROR`` and by ``ERROR``.

``SATURATED`` is set when any step below saturated for any track of the job,
and entry word 3 bit 17 marks the tracks concerned. A saturation in the terms
computed once per job marks every track predicted in that job.

Numerics
--------

Every step below is exact integer arithmetic on the stated fields unless it
says it rounds or saturates. ``rnd(X, s)`` is ``X / 2^s`` rounded to the
nearest integer with ties to even, for any signed ``X``. ``sat(X, w)``
clamps ``X`` to the signed range ``[-2^(w-1), 2^(w-1) - 1]``, and
``satu(X, w)`` clamps to ``[0, 2^w - 1]``, negative values going to 0. Each
clamp that changes its value is a saturation. The transaction-level model
follows these steps exactly, so results are compared bit for bit.

Formats
~~~~~~~

+-------------------------------+---------------------------------------------+
| Quantity                      | Stored as                                   |
+===============================+=============================================+
| ``r``, ``v``, ``r-``          | ``sat(., 40)``, 24 fraction bits            |
+-------------------------------+---------------------------------------------+
| ``p_rr``, ``p_vv`` and their  | ``satu(., 43)``, 32 fraction bits           |
| predictions                   |                                             |
+-------------------------------+---------------------------------------------+
| ``s_rr``, ``s_vv``            | unsigned 44 bits, 32 fraction bits, exact   |
+-------------------------------+---------------------------------------------+
| ``p_rv`` and its prediction   | ``sat(., 44)``, 32 fraction bits            |
+-------------------------------+---------------------------------------------+
| ``tau``                       | signed, 28 fraction bits                    |
+-------------------------------+---------------------------------------------+
| ``S^-1`` entries ``i``        | ``sat(., 46)``, 32 fraction bits            |
+-------------------------------+---------------------------------------------+
| gate inverse ``g``            | signed 32 bits, 18 fraction bits            |
+-------------------------------+---------------------------------------------+
| ``K`` entries                 | ``sat(., 32)``, 24 fraction bits            |
+-------------------------------+---------------------------------------------+
| ``d^2``                       | unsigned 16 bits, 8 fraction bits           |
+-------------------------------+---------------------------------------------+

The registers ``R_RANGE``, ``R_VEL``, ``P0_RANGE``, ``P0_VEL`` and ``P_LIMIT``
have 20 fraction bits, and the covariance 32, so each is taken times 2^12
where it meets a covariance term. Let ``RV = R_VEL x 4^c`` and
``PV = P0_VEL x 4^c`` with ``c = 0, 1, 2`` for ``M = 512, 256, 128``.

Prediction
~~~~~~~~~~

With ``dt`` the interval in ticks (0 < ``dt`` <= ``GAP_LIMIT`` < 2^28) and
``T`` = ``TAU_SCALE`` as a signed integer::

    tau   = rnd(dt x T, 20)
    tau2  = rnd(tau x tau, 28)
    tau23 = rnd(tau2 x 21845, 16)
    q_vv  = satu(rnd(QV x dt, 16), 43)
    q_rv  = sat(rnd(q_vv x tau, 29), 44)
    q_rr  = satu(rnd(q_vv x tau23, 28) + rnd(QR x dt, 16), 43)

Then for each live track::

    r-    = sat(r + rnd(v x tau, 28), 40)
    v-    = v
    p_rr- = satu(p_rr + rnd(p_rv x tau, 27) + rnd(p_vv x tau2, 28) + q_rr, 43)
    p_rv- = sat(p_rv + rnd(p_vv x tau, 28) + q_rv, 44)
    p_vv- = satu(p_vv + q_vv, 43)

``tau``, ``tau2``, ``tau23`` and the ``q`` terms are computed once per job.
``|tau| < 8``, so ``tau2`` and ``tau23`` stay below 2^34.

Innovation covariance and its inverse
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

::

    s_rr = p_rr- + R_RANGE x 2^12
    s_rv = p_rv-
    s_vv = p_vv- + RV x 2^12
    D    = s_rr x s_vv - s_rv^2

A track with ``D <= 0`` is not gated, coasts and is deleted (cause
``DETERMINANT``). Otherwise the reciprocal of ``D`` comes from a table and
one Newton step:

1. ``k`` is the position of the leading one of ``D``, so ``2^k <= D <
   2^(k+1)``.
2. ``m = floor(D x 2^(30 - k))``, in [2^30, 2^31).
3. ``j = floor(m / 2^20) - 1024``, 0 to 1023.
4. ``y0 = T[j]``, where ``T[j] = round(2^38 / (1024 + j + 0.5))`` (28-bit
   unsigned, exact halves do not occur).
5. ``h = 2^58 - m x y0`` and ``h1 = rnd(h, 28)``.
6. ``y1 = y0 + rnd(y0 x h1, 30)``.

Then ``y1 x 2^(36 - k)`` is ``1/D`` in the real units of ``S`` and::

    i_rr = sat(rnd( s_vv x y1, k - 36), 46)
    i_rv = sat(rnd(-s_rv x y1, k - 36), 46)
    i_vv = sat(rnd( s_rr x y1, k - 36), 46)

where ``rnd(X, s)`` with ``s < 0`` is ``X x 2^-s``. The gate uses the inverse
rounded to 18 fraction bits, ``g_rr = sat(rnd(i_rr, 14), 32)``, ``g_rv =
sat(rnd(i_rv, 14), 32)`` and ``g_vv = sat(rnd(i_vv, 14), 32)``, and the update
uses ``i`` itself. Only an ``i`` of ``2^45 - 2^13`` or more rounds to a
value that clamps, and the clamp then moves ``g`` by one LSB, so it is not
counted as a saturation.

Gate
~~~~

For track ``t`` and measurement ``z``::

    Yr = z_r x 2^24 - r-
    Yv = ((z_v x 2^24 - v- + 2^32) mod 2^33) - 2^32
    yr = rnd(Yr, 16)
    yv = rnd(Yv, 16)

The velocity innovation is wrapped when ``z_v x 2^24 - v-`` lies outside
[-2^32, 2^32). If ``yr`` is outside [-2^19, 2^19) the pair is outside the
gate. Otherwise::

    wr = rnd(g_rr x yr + g_rv x yv, 14)
    wv = rnd(g_rv x yr + g_vv x yv, 14)

If ``wr`` or ``wv`` is outside [-2^23, 2^23) the pair is outside the gate.
Otherwise ``d^2 = min(max(rnd(yr x wr + yv x wv, 12), 0), 0xFFFF)``, and the
pair is in the gate when ``d^2 < 0xFFFF`` and ``d^2 <= GATE``. These clamps
decide the gate and are not saturations.

Update
~~~~~~

For an assigned track, with ``Yr`` and ``Yv`` of its measurement::

    k_rr = sat(rnd(p_rr- x i_rr + p_rv- x i_rv, 40), 32)
    k_rv = sat(rnd(p_rr- x i_rv + p_rv- x i_vv, 40), 32)
    k_vr = sat(rnd(p_rv- x i_rr + p_vv- x i_rv, 40), 32)
    k_vv = sat(rnd(p_rv- x i_rv + p_vv- x i_vv, 40), 32)
    r    = sat(r- + rnd(k_rr x Yr + k_rv x Yv, 24), 40)
    v    = sat(v- + rnd(k_vr x Yr + k_vv x Yv, 24), 40)
    p_rr = satu(rnd(R_RANGE x k_rr, 12), 43)
    p_rv = sat(rnd(R_RANGE x k_vr, 12), 44)
    p_vv = satu(rnd(RV x k_vv, 12), 43)

A coasting track keeps ``r-``, ``v-`` and ``P-``. A new track is as in Track
management, with ``r = z_r x 2^24``, ``v = z_v x 2^24``, ``p_rr = P0_RANGE x
2^12`` and ``p_vv = satu(PV x 2^12, 43)``. The ``COVARIANCE`` check compares
``p_rr`` with ``P_LIMIT x 2^12``.

Accuracy against double precision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run in double precision from the same register values (``tau = dt x
TAU_SCALE / 2^48``, exact thirds and halves, ``S^-1`` by division) and with
the same assignments, births and deletions, a track of up to 2,000 jobs stays
within these bounds of the fixed-point result after every job, as long as
nothing saturated:

============================  ===================================================
Quantity                      Bound
============================  ===================================================
``r``                         2^-12 bin
``v``                         2^-12 unit
``p_rr``, ``p_rv``, ``p_vv``  2^-16 plus 2^-12 of the double-precision value
============================  ===================================================

Throughput
----------

A job of 1,024 entries against 64 live tracks finishes within 175,000 clocks
of leaving the queue, with random memory latency and backpressure. The gate
runs at two track-measurement pairs per clock, so three full rounds take
about 98,000 clocks, and every other phase a few thousand.

Abort, track clear and reset
----------------------------

Writing ``CTRL.ABORT`` empties the queue: the jobs in it never start and
write nothing. ``ABORT`` with no job running does nothing else. While a job
runs, what happens depends on its phase in the abort's setup cycle:

* Before the commit (phases 1 to 3, prediction and association): no new read
  is issued, outstanding bursts complete, and the job writes its final header
  with ``ABORTED`` and ``HEADERS_ONLY``, after the opening header if that
  had already been issued and only the final header otherwise. The table is
  unchanged.
* From the cycle the commit starts: the commit runs to its end, which takes
  at most 6,000 clocks when nothing holds the write channel, entries whose writes were not yet issued are dropped,
  and the final header is written with ``ABORTED`` and ``UPDATED``. Its word
  2 counts the entries whose writes were issued.
* Once the final header write has been issued, ``ABORT`` only empties the
  queue, and the job ends normally.

The job ends, and ``JOB_DONE`` and ``ERROR`` are raised, when the final
header's write response has arrived and every burst of the job has
completed, so ``STATUS.IDLE`` then means that no burst is outstanding.

``CTRL.TRACK_CLEAR`` is taken only while ``STATUS.IDLE`` is set. It opens
the datapath clock, deletes every track without a track list entry, clears
the last time stamp and sets ``ID_NEXT`` to 1, and then raises
``CLEAR_DONE``. ``STATUS.CLEARING`` is set for its few cycles, and a job
pushed meanwhile starts after it.

There is one clock and one reset. ``i_rst_n`` is also the reset of the AXI
interface (ARESETn): the memory side must be reset with the block, and no
burst survives a reset. Software that keeps the interconnect running resets
the tracker only after ``ABORT`` and ``STATUS.IDLE``. Reset deletes every
track, clears the last time stamp and sets ``ID_NEXT`` to 1. While
``i_rst_n`` is low every AXI ``VALID`` and ``READY`` output and
``o_apb_pready`` are low, so no port accepts a transfer, and the clock gate
is open. After reset the registers hold their reset values, the queue is
empty and the counters are zero. A transfer offered in the first cycle after
reset is accepted normally: an APB access completes in its access cycle as
usual.
An APB transfer that meets a reset is not lost. When its setup phase fell in
reset, or reset came during its access phase, the first cycle after reset in
which ``PSEL`` is high is taken as its setup phase, and the transfer then
completes as a new one with the address, data and direction that the master
holds. A write cut by a reset therefore takes effect after it.

Simultaneous requests
---------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests that meet
     - Outcome
   * - ``PUSH`` in the cycle a job ends, with two jobs queued
     - refused, because the state of the setup cycle decides
   * - ``PUSH`` in the cycle the running job ends, with one job queued
     - accepted; the queued job starts first
   * - ``TRACK_CLEAR`` while a job runs or is queued
     - refused with ``PSLVERR``; the table is unchanged
   * - ``PUSH`` while a track clear runs
     - accepted; the job starts after the clear
   * - ``ABORT`` in the cycle a job starts
     - the job starts and is aborted at once: it writes only its final
       header, with ``ABORTED`` and ``HEADERS_ONLY``
   * - ``ABORT`` in the cycle the commit would start
     - the job stops before the commit
   * - ``ABORT`` in the cycle a job ends
     - the job ends normally and the queue is emptied
   * - configuration write whose access cycle is the cycle a job starts
     - the starting job takes the value the register held before the write
   * - W1C of an ``IRQ_STATUS`` bit whose access cycle is the cycle its
       event fires
     - the bit stays set
   * - counter read whose setup cycle is the cycle it increments
     - the read returns the value before the increment
   * - ``COUNT_CLEAR`` whose access cycle is the cycle a counter increments
     - the counter reads 0 afterwards
   * - two tracks with equal keys for one measurement
     - cannot happen, because the slot is part of the key
   * - two candidates with equal power for the last free slot
     - the lower entry index starts

Clock gating
------------

The datapath (fetch, predict, associate, update and the track list writer)
sits behind one clock gate, enabled from a register while a job or a track
clear runs and for the cycles it needs to finish, and forced open by
``CG_CTRL`` or ``i_test_en``. The registers, the queue and the counters run
on the free clock. The track table holds its contents while the gate is
closed. ``BUSY_CYCLES`` counts the cycles with a job or a clear running.
