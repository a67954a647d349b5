Angle-of-arrival estimator interface specification
==================================================

The angle-of-arrival estimator (``lh_aoa``) finds the direction of each
detected target of a 16-element array. The array is served by four
Lhotse-ISAC blocks of four channels each, and each block writes a channel map
(the complex Doppler spectrum of every channel, see the Lhotse-ISAC interface
specification, section Channel map region). For every entry of a cell list,
normally the detection list of one block, the estimator reads the 16 complex
values of that range-Doppler cell from the four channel maps, corrects each
element by a calibration coefficient, forms a 16 x 16 beam spectrum over the
direction cosines ``u`` and ``v``, finds its peak, refines it by a parabolic
fit and writes one result entry. It has its own APB registers, AXI4 master
port and interrupt, runs on one clock at 307.2 MHz, and works with any source
that writes the same formats.

This page is what a user or a testbench sees of the block. The split into
units is in aoa_microarchitecture.rst.

Array and method
----------------

The array is 4 x 4, uniform and rectangular, with half-wavelength spacing.
Element ``e`` (0 to 15) sits in row ``m = e / 4`` (elevation) and column
``n = e mod 4`` (azimuth). A plane wave from direction cosines ``(u, v)``
gives element ``(m, n)`` the phase ``pi (n u + m v)``. The estimator is a
beamscan (Bartlett) estimator on the grid ``u_p = -1 + p / 8`` and
``v_q = -1 + q / 8`` for ``p, q = 0 .. 15``, which is a 16-point DFT of the
zero-padded aperture along each axis. Because ``u = -1`` and ``u = 1`` alias
at half-wavelength spacing, the grid is circular along both axes. The maximum
is taken over all 256 grid points, also those outside the visible region
(``u^2 + v^2 > 1``), because a target near the edge of the visible region
can have its strongest grid point just outside it. One peak is reported per
cell.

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
write strobe set, and never a burst that crosses a 4 KB boundary. Every read
uses ID 0 and every write uses ID 0, so read data and write responses return
in order. At most 32 read bursts are outstanding at a time. Every burst the
block issues is completed (all W beats are sent, every B and R is accepted),
even after an error response or an abort.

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
0x000    ``ID``                   RO      0x4C41_0100
0x004    ``CTRL``                 WO      push, abort, counter clear (reads 0)
0x008    ``STATUS``               RO      idle, busy, queued jobs
0x00C    ``IRQ_STATUS``           W1C     interrupt status
0x010    ``IRQ_ENABLE``           RW      interrupt enables
0x014    ``CG_CTRL``              RW      clock-gate debug override
0x018    ``CFG``                  RW      calibration enable (table)
0x01C    ``LAST_FLAGS``           RO      final header flags of the last job
0x020    ``LIST_LO``              RW      cell list address [31:6] (job)
0x024    ``LIST_HI``              RW      cell list address [39:32] (job)
0x028    ``RESULT_LO``            RW      result list address [31:6] (job)
0x02C    ``RESULT_HI``            RW      result list address [39:32] (job)
0x030    ``CAP``                  RW      result cap (job)
0x040    ``SRC_ROW_LO[s]``        RW      channel map rows of source ``s``
                                          [31:12], 0x040 + 16 x s (job)
0x044    ``SRC_ROW_HI[s]``        RW      rows [39:32], 0x044 + 16 x s (job)
0x048    ``SRC_HDR_LO[s]``        RW      channel map header of source ``s``
                                          [31:6], 0x048 + 16 x s (job)
0x04C    ``SRC_HDR_HI[s]``        RW      header [39:32], 0x04C + 16 x s (job)
0x080    ``ELEM_MAP0``            RW      sources and channels of elements 0-7
                                          (table)
0x084    ``ELEM_MAP1``            RW      sources and channels of elements 8-15
                                          (table)
0x0C0    ``CAL[e]``               RW      calibration coefficient of element
                                          ``e``, 0x0C0 + 4 x e (table)
0x100    ``JOBS_DONE``            RO      jobs completed
0x104    ``ENTRIES_DONE``         RO      result entries written
0x108    ``ENTRIES_FLAGGED``      RO      result entries with a flag
0x10C    ``BUSY_CYCLES``          RO      cycles with a job running
0x110    ``AXI_ERRORS``           RO      bursts with an error response
=======  =======================  ======  ===========================================

=================  =======  ============  ==========================================
Register           Bits     Reset         Field
=================  =======  ============  ==========================================
``CTRL``           [0]      0             ``PUSH``: write 1 to push the job
                                          registers into the queue
``CTRL``           [1]      0             ``ABORT``: write 1 to abort
``CTRL``           [2]      0             ``COUNT_CLEAR``: write 1 to clear the
                                          five counters
``STATUS``         [0]      1             ``IDLE``: no job running, none queued,
                                          no burst outstanding
``STATUS``         [1]      0             ``BUSY``: a job runs
``STATUS``         [5:4]    0             ``QUEUED``: jobs waiting, 0 to 2
``IRQ_*``          [0]      0             ``JOB_DONE``: a job has ended
``IRQ_*``          [1]      0             ``ERROR``: a job has ended with an
                                          error flag, or its final header
                                          write failed
``CG_CTRL``        [0]      0             force the datapath clock on
``CFG``            [0]      0             ``CAL_EN``: apply the calibration
``LAST_FLAGS``     [15:0]   0             flags word of the last final header
``LAST_FLAGS``     [16]     0             ``HEADER_ERROR``: that header's write
                                          got an error response
``*_LO``           [31:k]   0             address bits [31:k], k = 6 for list,
                                          result and headers, 12 for rows;
                                          bits below k read 0
``*_HI``           [7:0]    0             address bits [39:32]
``CAP``            [10:0]   1024          result cap, 1 to 1024; others refused
``ELEM_MAP*``      4 bits   identity      element ``e`` at bits
                   each                   ``[4 (e mod 8) + 3 : 4 (e mod 8)]``:
                                          [1:0] channel, [3:2] source. The
                                          reset value maps element ``e`` to
                                          source ``e / 4``, channel ``e mod 4``
                                          (0x7654_3210, 0xFEDC_BA98)
``CAL[e]``         [15:0]   0x7FFF        real part, signed Q1.15
``CAL[e]``         [31:16]  0             imaginary part, signed Q1.15
=================  =======  ============  ==========================================

Counters are 32 bits, count from 0 after reset or ``COUNT_CLEAR`` and wrap.
``ENTRIES_DONE`` counts result entries whose write was issued and
``ENTRIES_FLAGGED`` those among them with any entry flag set. An entry flag
is any of bits [3:0] of word 3, ``INVISIBLE`` included.
``AXI_ERRORS`` counts every read or write burst that got an error response
(a read burst once, whatever the number of failed beats).

Each case below gets ``PSLVERR`` and changes nothing:

* a partial write (``PSTRB`` not all ones), an unmapped address, a write to a
  read-only register;
* ``CAP`` of 0 or above 1024;
* ``CTRL.PUSH`` while two jobs are queued;
* a write of ``CFG``, ``ELEM_MAP*`` or ``CAL[e]`` while ``STATUS.BUSY`` is
  set.

A ``CTRL`` write with both ``PUSH`` and ``ABORT`` set aborts and pushes
nothing, and gets no ``PSLVERR``. A write is judged by the state in its
setup cycle.

Jobs
----

Software writes the job registers (``LIST``, ``RESULT``, ``CAP`` and the
four ``SRC`` pairs) and sets ``CTRL.PUSH``, which copies them into the job
queue. The queue holds two jobs that have not started. A job starts in the
cycle after it reaches the head of the queue while no job runs, and it takes
the element map, the calibration table and ``CFG`` as they stand then. These
table registers cannot be written while a job runs, so they hold for the
whole job, and software may change them while a job is queued but not yet
running. Jobs run one at a time in push order.

A job goes through these steps:

1. It reads the list header at ``LIST`` and the four channel map headers at
   ``SRC_HDR[s]``, each as one 4-beat burst, and checks them (Header check).
   A failed check ends the job with headers only.
2. It writes the opening result header at ``RESULT``.
3. For each list entry ``i`` below ``min(count, CAP)`` it reads the entry at
   ``LIST + 64 + 16 i`` and the 16 elements of its cell, and writes result
   entry ``i`` at ``RESULT + 64 + 16 i``. Entries are read in order, in bursts
   of 1 to 16 beats that never cross a 4 KB boundary. Result entries are
   written in order, in bursts of 1 to 16 beats that never cross a 4 KB
   boundary, and only after the write response of the opening header.
4. After the last element read has returned, it reads the five headers again
   and sets ``STALE`` if any time stamp differs from the first read or any
   ``VALID`` is clear. A header that gets an error response on this read
   sets ``AXI_ERROR`` and is left out of the ``STALE`` test.
5. After the write response of the last result entry and the end of step 4,
   it writes the final result header, and the job ends once that header's
   write response has arrived and the block holds nothing more of the job
   (Abort and reset).

How reads and writes are grouped into bursts is free within these rules, and
reads of one entry may overlap writes and reads of other entries. Entries
past ``CAP`` are not read. A job with no entries (``count`` of 0) goes from
step 2 to step 4.

When a job ends, ``JOBS_DONE`` counts it, ``LAST_FLAGS`` takes its final
flags, ``JOB_DONE`` is raised, and ``ERROR`` is raised as well when the flags
have any of ``ABORTED``, ``AXI_ERROR``, ``MISMATCH``, ``STALE``, ``FORMAT``
or ``OVERFLOW``, or when the final header write got an error response.

Element addresses
~~~~~~~~~~~~~~~~~

List entry word 0 holds the cell: ``[15:0]`` the row ``n`` (kept bin index)
and ``[31:16]`` the Doppler bin ``d``. Element ``e`` with element map entry
(source ``s``, channel ``c``) is the channel map cell at::

    SRC_ROW[s] + ((c x 256 + n) x M + d) x 4

where ``M`` is the list's frame length, computed modulo 2^40. The estimator
reads the 16-byte beat that holds the cell as a single-beat burst and takes
the cell from word ``address[3:2]`` of the beat. ``SRC_ROW[s]`` is the base
of the source's channel map context (``CHAN_BASE + k x 0x20_0000`` for
context ``k`` in Lhotse-ISAC) and ``SRC_HDR[s]`` its header
(``CHAN_BASE + 0x60_0000 + k x 64``). Elements are read in element order 0 to
15, and entries in list order.

Header check
~~~~~~~~~~~~

The list header must have the list magic 0x5444_484C, ``VALID`` set,
``HEADERS_ONLY`` and ``ABORTED`` clear, an entry count (word 2) of at most
1024 and ``M`` (word 5) of 128, 256 or 512. Each channel map header must have
the channel map magic 0x4D43_484C, ``VALID`` set, ``HEADERS_ONLY``,
``ABORTED`` and ``AXI_ERROR`` clear, and the same ``M`` (word 2), the same
``RANGE_START`` (word 6) and the same time stamp (words 12 and 13) as the list
header. Any failed check sets ``MISMATCH``. A headers-only map leaves an
older frame's rows in place, and a map with a failed row write leaves one
stale row, so neither can be used. Sequence numbers are not compared, because
each block counts its own frames.

A list header with ``AXI_ERROR`` or ``OVERFLOW`` set is used, and those flags
are copied into the result header as ``LIST_AXI_ERROR`` and
``LIST_OVERFLOW`` whenever the first list header read had no error response,
whatever the header check found.

A header read with an error response on any beat sets ``AXI_ERROR``, and
then ``MISMATCH`` is not judged. Either way the job writes the opening
header, then the final header with ``HEADERS_ONLY``, and reads no entry. It
does not read the headers again.

Entry checks
~~~~~~~~~~~~

An entry whose read got an error response is flagged ``ENTRY_ERROR`` and sets
``AXI_ERROR`` in the final header. An entry whose row is 256 or more, or
whose Doppler bin is ``M`` or more, is flagged ``FORMAT`` and sets ``FORMAT``
in the final header. Neither reads any element: its result entry has words 1
and 2 zero, and in word 3 only its own flag set.

An element read with an error response uses that element as zero with the
smallest exponent, so that the alignment of the cell ignores it. The entry is
flagged ``ELEM_ERROR``, counts the element in its failed count, and the final
header has ``AXI_ERROR``.

Result list
-----------

The result list is a 64-byte header followed by up to ``CAP`` entries of 16
bytes, entry ``i`` at offset ``64 + 16 i``, in list order, one entry per list
entry. Words are 32-bit little-endian.

=====  ===================================================================
Word   Entry content
=====  ===================================================================
0      the list entry's word 0 as read (row and Doppler bin), zero after an
       entry read error
1      [15:0] ``u``, [31:16] ``v``, signed Q1.15 (value / 32768)
2      beam power at the peak grid point, binary32
3      [0] ``INVISIBLE``, [1] ``ELEM_ERROR``, [2] ``ENTRY_ERROR``,
       [3] ``FORMAT``, [19:16] ``p``, [23:20] ``q`` (grid indices of the
       maximum), [28:24] failed elements (0 to 16)
=====  ===================================================================

=====  ===================================================================
Word   Header content
=====  ===================================================================
0      magic 0x414F_484C
1      list sequence number (list header word 1)
2      entries written, ``min(count, CAP)`` when the job ran to its end
3      flags: [0] ``VALID``, [1] ``ABORTED``, [2] ``AXI_ERROR``,
       [3] ``HEADERS_ONLY``, [4] ``OVERFLOW``, [5] ``MISMATCH``,
       [6] ``STALE``, [7] ``FORMAT``, [8] ``LIST_AXI_ERROR``,
       [9] ``LIST_OVERFLOW``
4      ``CAP``
5      ``M`` (list header word 5)
6      ``RANGE_START`` (list header word 6)
7      list entry count (list header word 2)
8      entries written with an entry flag set
9-11   zero
12     time stamp [31:0] (list header word 12)
13     time stamp [63:32] (list header word 13)
14-15  zero
=====  ===================================================================

The header is written twice, as the Lhotse-ISAC headers are. The opening
header has ``VALID`` clear and words 2, 3 and 8 zero, and the other words as
in the final header. The final header has ``VALID`` set. Software reads the
header, and if ``VALID`` is set with the expected sequence number and time
stamp, the entries belong to it. ``OVERFLOW`` is set when the list count is
above ``CAP`` in a job that passed its header check, and never with
``HEADERS_ONLY``, because such a job drops no entry. An ``ABORT`` whose
access cycle is at most one cycle after the last beat of the header reads in
step 1 (the list header and the four channel map headers) sets
``HEADERS_ONLY``, and a later one does not unless the header check failed.
Words taken from the list header are zero when its read got an error
response or was not issued because of an ``ABORT``. A list header read that
was issued completes and is used.

A failed write of a result entry or of the opening header is not retried,
later writes go on, and the final header has ``AXI_ERROR``. A failed final
header write is reported only in ``LAST_FLAGS.HEADER_ERROR`` and by
``ERROR``.

Numerics
--------

Every step below is exact integer arithmetic unless it says it rounds, and
every rounding is to nearest with ties to even. The transaction-level model
follows these steps exactly, so results are compared bit for bit.

Alignment
~~~~~~~~~

Each element ``e`` arrives as a channel map cell ``(I_e, Q_e, E_e)``, value
``(I_e + jQ_e) x 2^E_e``. A failed element is ``(0, 0, -128)``. Let ``Emax``
be the largest ``E_e`` of the 16 elements. Each element is aligned to it with
four guard bits::

    A_e = round((I_e + jQ_e) x 2^(E_e - Emax + 4))

per component, which fits 16-bit signed. The snapshot exponent is
``Es = Emax - 4``, so ``A_e x 2^Es`` stands for the element.

Calibration
~~~~~~~~~~~

With ``CFG.CAL_EN`` clear, ``Z_e = A_e``. Otherwise, with ``C_e`` the
coefficient ``CAL[e]`` as two signed 16-bit integers::

    Z_e = round(A_e x C_e / 2^15)

per component, where the complex product is formed exactly before the one
rounding. ``Z_e`` fits 18-bit signed.

Beamforming
~~~~~~~~~~~

The twiddle table holds ``T[k] = round(65536 x e^(-j 2 pi k / 16))`` for
``k = 0 .. 15``, per component (18-bit signed, 16 fraction bits). The
azimuth stage forms, for row ``m`` and azimuth beam ``p``::

    B1[m][p] = round( sum over n of Z[4m + n] x T[(n (p + 8)) mod 16] / 2^16 )

and the elevation stage, for beam ``(p, q)``::

    B2[p][q] = round( sum over m of B1[m][p] x T[(m (q + 8)) mod 16] / 2^16 )

Each sum of four complex products is exact before its one rounding per
component. The factor ``(-1)^n`` folded into the twiddle index steers the
grid from ``u = -1``, so ``B2[p][q]`` is the beam towards ``(u_p, v_q)``.
``B1`` fits 20-bit signed and ``B2`` 22-bit signed. The beam power is the
exact integer ``S[p][q] = Re(B2)^2 + Im(B2)^2`` (44 bits).

Maximum and fit
~~~~~~~~~~~~~~~

The grid index is ``g = 16 p + q``. The maximum is the largest ``S`` over all
256 points, and of equal values the one with the lowest ``g``. Call it
``(p*, q*)`` and ``S0``.

Along ``u`` the fit takes ``a = S0 - S[p* - 1][q*]`` and
``b = S0 - S[p* + 1][q*]``, with ``p* +- 1`` taken modulo 16, and along ``v``
the same with ``q* +- 1`` modulo 16 at ``p*``. Both are 0 or more. The offset
in Q1.15 units (a grid step is 4096) is ``2048 (a - b) / (a + b)``, computed
as follows from ``D = a + b`` and ``N = a - b``:

* If ``D = 0``, the offset is 0.
* Otherwise let ``k`` be the bit position of the leading one of ``D``, so
  ``2^k <= D < 2^(k+1)``, and ``i = floor(D x 2^(10 - k)) - 1024`` (the ten
  bits below the leading one, 0 to 1023).
* ``R[i] = round(2^27 / (1024 + i + 0.5))`` from a constant table of 1024
  entries (17-bit unsigned).
* ``Nt = floor(N x 2^(14 - k))`` (17-bit signed, ``|Nt| <= 2^15``).
* The offset is ``round(Nt x R[i] / 2^20)``.

The offset is within 2048 plus a few units either way, half a grid step. The
refined direction is::

    u = (-32768 + 4096 p* + offset_u) mod 2^16
    v = (-32768 + 4096 q* + offset_v) mod 2^16

as 16-bit signed values (value / 32768), so a refined point beyond ``u = -1``
wraps to the aliased point near ``u = 1`` and the other way round.
``INVISIBLE`` is set when ``u^2 + v^2 > 2^30`` with ``u`` and ``v`` as signed
integers.

For one plane wave without noise the fit has a bias of its own, because the
beam of a 4-element aperture is not a parabola. A double-precision beamscan
of the grid and fit above puts it at no more than 0.0019 along each axis for
``|u|``, ``|v|`` up to 0.9. Against the true direction of a target at 20 dB
SNR, with other targets in the map, the refined ``(u, v)`` must be within
0.01 along each axis, which leaves room for noise and for the leakage of
other cells.

Beam power
~~~~~~~~~~

Result word 2 is ``S0 x 2^(2 Es)`` rounded to binary32, to nearest with ties
to even, in units of the channel map cells squared. A value below the
smallest normal binary32 (``2^-126``) gives 0, and a value above the largest
finite one gives 0x7F7F_FFFF. ``S0 = 0`` gives 0.

A cell whose elements all failed has ``S = 0`` everywhere, so its maximum is
``g = 0`` with zero offsets, ``(u, v) = (-1, -1)``, and ``INVISIBLE`` is set.

Throughput
----------

The estimator sustains one entry per 256 clocks once its element reads
return within about 200 clocks: a 1024-entry list finishes within 300,000
clocks of the job's start with random memory latency and backpressure. A
flagged entry that reads no element costs at most the same as a normal one.

Abort and reset
---------------

``ABORT`` acts in the access cycle of its ``CTRL`` write. Writing
``CTRL.ABORT`` while a job runs stops it: no new entry or element
read is issued, outstanding bursts complete, entries whose results are not
yet being written are dropped, and the final header is written with
``ABORTED`` set. Its word 2 counts the result entries whose writes were
issued. If the opening header had not yet been written, only the final header
is written. The queue is emptied, and the jobs in it never start and write
nothing. ``ABORT`` with no job running empties the queue. From two cycles
before the final header's write address is offered, ``ABORT`` only empties
the queue and the job ends normally. The job ends, and
``JOB_DONE`` and ``ERROR`` are raised, when the final header's write response
has arrived, every burst of the job has completed and the block holds nothing
more of the job. After an ``ABORT`` the last of these can come some clocks
after the final header's response. ``STATUS.IDLE`` then means that no burst
is outstanding, and a queued job starts only then.

There is one clock and one reset. ``i_rst_n`` is also the reset of the AXI
interface (ARESETn): the memory side must be reset with the block, and no
burst survives a reset. Software that keeps the interconnect running resets
the estimator only after ``ABORT`` and ``STATUS.IDLE``. While ``i_rst_n`` is
low every AXI ``VALID`` and ``READY`` output and ``o_apb_pready`` are low, so
no port accepts a transfer, and the clock gate is open. After reset the
registers hold their reset values, the queue is empty and the counters are
zero. A transfer offered in the first cycle after reset is accepted normally.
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
   * - ``ABORT`` whose access cycle is the cycle a job starts
     - the job starts and is aborted at once: it writes only its final
       header, with ``ABORTED``
   * - ``ABORT`` in the cycle a job ends
     - the job ends normally and the queue is emptied
   * - table write in the cycle a job starts
     - judged by the setup cycle: accepted if no job ran then, and the
       starting job takes the written value
   * - W1C of an ``IRQ_STATUS`` bit in the cycle its event fires
     - the bit stays set
   * - counter read in the cycle it increments
     - the read returns the value before the increment
   * - ``COUNT_CLEAR`` in the cycle a counter increments
     - the counter reads 0 afterwards
   * - the same address read for an element of two entries
     - each read is issued and used for its own entry

Clock gating
------------

The datapath (fetch, snapshot, beamformer, peak and result writer) sits
behind one clock gate, enabled from a register while a job runs and until
every unit has dropped what the job left in it, and forced open by
``CG_CTRL`` or ``i_test_en``.
The registers, the queue and the counters run on the free clock.
``BUSY_CYCLES`` counts the cycles with a job running.
