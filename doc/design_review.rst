Design review
=============

The architecture was reviewed before design work against the requirements
alone. Each finding below was shown with a concrete failing case, and the plan
was changed before the RTL was written. A second reading of the plan against
the requirements added DR15 to DR19. The detector, the abort handshake and
the handling of skipped frames were reviewed the same way once built (DR20 to
DR23), and a later reading of the reference stream rules added DR24. A
reading of how a run restarts while symbols of the last one wait added DR25.
Moving the frame start decision to channel 0's port was reviewed the same way
and added DR26.
The last column names the test or run that shows the fix, as listed by
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The Doppler pipeline advances only on input, so the last bin of a frame
       waits for the next frame's samples, which cannot be read before that
       frame is written. The list misses 2.5 ms and strict frame order
       deadlocks.
     - high
     - Flush the Doppler engine with zeros at the frame's size after its last
       channel, and change the size only after the flush.
     - ``doppler_flen``, ``top_flen_change``
   * - DR2
     - Level (1, 1) is both a QPSK point and an inner 256-QAM point. With DMRS
       beside data, dividing by the bare level gives a 19 dB step between
       subcarriers and ghost peaks every 14 symbols.
     - high
     - Each reference subcarrier carries a 4-bit scale code that selects one
       of 16 scale registers.
     - ``refdiv_main`` (QPSK DMRS beside 256-QAM), ``top_scene_m128``
   * - DR3
     - At M = 128 a bin is 2 KB, so a 256-beat burst from a 4 KB boundary
       carried two bins and the second landed in the bank still being fed.
     - high
     - Bin pairs are interleaved in memory, a pair is 4, 8 or 16 KB, and no
       read burst spans two pairs.
     - ``ctdma_basic``, ``ctdma_flen`` (every read 256 beats at M = 128)
   * - DR4
     - A clipped (32767, 32767) input normalised to full scale becomes
       (sqrt(2) FS, 0) at the twiddle e^(-j pi/4) and wraps.
     - high
     - Normalise the largest component to half scale, one guard bit.
     - ``xform_engine`` (equal-corner blocks at every twiddle)
   * - DR5
     - With 56 CP entries and M = 512, restarting the table at each frame
       gives frame 2 a long prefix where the air has a short one, and the
       error grows by 64 samples at each wrap.
     - medium
     - The table index is the symbol count since the marker, across frames,
       and the table changes only while the framer is idle.
     - ``ingest_cp_default`` (three 512-symbol frames)
   * - DR6
     - Frame A at M = 512 in context 0, then M = 128 with a smaller stride:
       frame B in context 1 writes into A's bins before A is read.
     - high
     - Each context's region is sized for M = 512, and base addresses are
       written only while no context is live.
     - ``ctdma_flen``, ``top_flen_change``
   * - DR7
     - Symbol 7 is dropped, staging group 0 never completes, symbol 16 waits
       for its slot forever and the context is never released.
     - high
     - A dropped symbol passes as a token, marks its slot empty and writes an
       invalid exponent entry. A group closes when each symbol is done or
       dropped, and abort closes the partial group.
     - ``ctdma_drops``, ``xform_drop``
   * - DR8
     - After an abort the mapper keeps sending, the stale frames fill the
       buffer, and the next run pairs with them. Every later map is wrong
       with nothing flagged.
     - high
     - Discard references while the run is stopped, empty the store when
       ENABLE is set, and pair from the first reference frame after it.
     - ``refdiv_pairing``, ``top_abort``
   * - DR9
     - A tile write fails and memory still holds the same context's frame
       from three frames ago, which the back end reads as good data.
     - high
     - A frame with a failed tile write is finished with headers only and
       flagged AXI_ERROR.
     - ``ctdma_wr_error``, ``top_axi_error``
   * - DR10
     - Reset with a write burst half sent and a read in progress. The memory
       side is not reset, so old beats are taken as the next bursts.
     - high
     - The block reset is the AXI interface reset, and STATUS.IDLE lets
       software quiesce first.
     - ``top_reset``, ``axi_mst_reset``, ``ctrl_reset``, ``ingest_reset``, ``refdiv_reset``
   * - DR11
     - Software writes a coefficient bank that no live frame uses but that a
       pending commit selects, and the next frame starts on a half-written
       table.
     - medium
     - Table accesses are refused with PSLVERR to a bank that a live context
       uses or the pending configuration selects.
     - ``ctrl_regs`` (each bank in each of the three states)
   * - DR12
     - Accumulating channels needs a read and a write of one single-port bank
       every clock, so the Doppler engine runs at half rate (65% load, 3.0 ms
       latency).
     - high
     - Each accumulator word holds the two bins the pipeline emits on
       consecutive clocks, read on one clock and written on the next.
     - ``doppler_load512`` (37.4% enabled)
   * - DR13
     - An 18 x 16 multiply, a 35-bit add and rounding in one stage take about
       3.8 ns against 3.255 ns.
     - medium
     - Every complex multiply takes two stages.
     - ``make synth``: setup met at the slow corner before placement, worst
       slack +1,107 ps
   * - DR14
     - 128-byte tiles at an 8 KB stride open a new DRAM row for almost every
       write.
     - medium
     - Interleaved bin pairs make 256-byte tiles of 16 beats.
     - ``ctdma_random``, ``ctdma_flen`` (every tile write 16 beats)
   * - DR15
     - Symbol 7 is processed, symbols 8 to 16 are dropped. The engine holds
       symbol 7's last IFFT because it is clocked only when fed, so group 0
       never closes, tokens 8 to 15 fill group 1 and token 16 waits for group
       0. Nothing moves until an abort.
     - high
     - The scheduler flushes the engine before a token passes and whenever it
       waits for a staging group while the engine still holds output.
     - ``xform_drop``
   * - DR16
     - The mapper runs ahead and sends frame 0 before the marker, while one
       rule discards references whenever the framer is idle. Frame 0 then
       pairs with reference frame 1. At the end of a run a slightly late
       reference is discarded although its symbol waits for it.
     - high
     - References are discarded only while ENABLE is clear, the framer is
       idle and no framed symbol awaits one. After ENABLE rises they are kept
       from the first TUSER, even before the marker.
     - ``refdiv_pairing`` (reference before the marker, late reference after ENABLE falls)
   * - DR17
     - A symbol with every subcarrier at zero power is processed, so it enters
       the clutter mean as zero. A static target then leaves three ghost
       peaks 9.5 dB below the removed one at M = 128 with every fourth symbol
       blank.
     - high
     - Such a symbol is blank: counted as done, but its exponent entry is
       invalid, so it reads as zero and stays out of the mean.
     - ``top_blank_clutter`` (every fourth symbol blank, clutter removal on, no ghosts), ``refdiv_main``, ``ctdma_random``
   * - DR18
     - A frame's map is overwritten by a later frame of the same context about
       1.85 ms after it completes, and the header written last still shows
       the old sequence number, so a slow reader gets a mixed map it cannot
       detect.
     - high
     - The header is written invalid before the first row and valid after the
       last row's response, and software reads header, rows, header.
     - ``mapx_m128``, ``mapx_m512``, ``mapx_errors`` (header order)
   * - DR19
     - With skewed streams the first beat at or after the marker is a
       different beat at the port and at the join, which shifts the whole run
       by one beat (two range bins).
     - medium
     - The marker is defined by channel 0's port, and the tag travels with the
       beat through the skew FIFO.
     - ``ingest_marker_skew``
   * - DR20
     - The last symbols of frame f - 1 are dropped as tokens after their
       references were stored, and frame f is skipped because every context
       is live. The four store slots stay ready for symbols that no one will
       need, so the skipped frame's packets, which need no slot, still find
       ``o_ref_tready`` low. The mapper is held for the whole of frame f and
       frame f + 1 then drops symbols (counted, no data mixed).
     - medium
     - A packet of a skipped frame is accepted whether or not a slot is free
       and leaves the slot at the fill pointer alone. The scheduler's tokens
       also go to the divider, which frees the reference of a dropped symbol
       when its token passes, or when it arrives after the token.
     - ``refdiv_skip_drops``, ``refdiv_skip_drops_abort``,
       ``top_skip_after_drops`` (the freed references of dropped symbols),
       ``top_skip_full_store`` (the skipped frame's packets taken while every
       slot holds the reference of a dropped symbol)
   * - DR21
     - With ``i_test_en`` high the detector's gate is open while control's
       enable is low, so the core takes a cell that the unit's port does not
       show as taken, and sees it twice.
     - high
     - Every transfer with the detector's core is qualified by the enable or
       the test enable.
     - ``cfar_gate``, ``cfar_list_unit_test_en``
   * - DR22
     - The frame boundary falls inside the beat accepted in the cycle of an
       ``ABORT``. Control flags the frame before the boundary ``ABORTED`` and
       it gets headers only, although it has all its samples.
     - medium
     - The framer reports a frame's end when channel 0 accepts the beat with
       its last sample, and an abort after that only stops the next frame.
     - ``top_abort_start``, ``ingest_abort_cases``
   * - DR23
     - A frame is skipped while the mapper is one symbol ahead. Its reference
       packets fill the store and hold the mapper until the next frame is
       needed, so that frame drops 37 symbols.
     - medium
     - The divider learns the number of each skipped frame and drops its
       packets as they arrive.
     - ``top_frame_skip``, ``refdiv_skip``
   * - DR24
     - The mapper leaves out ``TLAST`` on the 512th beat of symbol ``k``. The
       specification let that packet run on to the next ``TLAST``, so it took
       symbol ``k + 1``'s beats as well, and every later reference of the
       frame was paired with the received symbol before its own.
     - medium
     - A packet ends with ``TLAST`` or its 512th beat, whichever comes
       first, and a 512th beat without ``TLAST`` is a reference error. The
       divider already did this, so only the specification changed.
     - ``refdiv_pairing`` (a packet without ``TLAST`` followed by a good one),
       ``refdiv_random``
   * - DR25
     - ``ENABLE`` is cleared during a frame and set again while the frame's
       last symbol still waits for a late reference. The reference store is
       emptied and numbers frames from 0 again, so that symbol pairs with the
       new run's reference of the same index when its frame was frame 0 (a
       wrong map), and otherwise the new run's references are discarded as
       older than needed and the new run drops symbols.
     - high
     - Control holds a rising ``ENABLE`` back while the framer has run since
       the last abort and the block has not been idle since. It waits for the
       framer to stop, sends an abort of its own, which drops the waiting
       symbols as an ``ABORT`` while idle does, and gives the units the
       enable in the next cycle.
     - ``ctrl_reenable``, ``ctrl_flush_release``, ``top_reenable_pending``,
       ``top_enable_release``, proof ``ctrl_abort_enable``
   * - DR26
     - The first frame of a run starts at the port in ``T`` and takes its
       context in ``T + 1``, and channels 1 to 3 stop before its first sample
       reaches the framer. An ``ABORT`` in ``T + 1`` waited for the frame to
       open in the framer, so the framer, the context and the ``ABORT`` were
       held until reset, and ``STATUS.IDLE`` never came.
     - medium
     - A late ``ABORT`` waits only for the frame before to end in the
       framer, and aborts a frame that is not open yet at once, with the
       context that control took for it. A stop in mid-run before the frame
       before has ended is still held (known issues).
     - ``top_abort_stall``

The angle-of-arrival estimator was reviewed the same way before its design
work (AR1 to AR8).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR1
     - Block 2 has a tile-write error, so its channel map is finished with
       headers only and its region still holds an older frame's rows. A job
       that checks only magic, ``VALID`` and sequence uses four stale
       elements in every entry.
     - high
     - A channel map is taken only with ``VALID`` set and ``HEADERS_ONLY``,
       ``ABORTED`` and ``AXI_ERROR`` clear, otherwise ``MISMATCH``. The list's
       ``AXI_ERROR`` and ``OVERFLOW`` are copied into the result header.
     - ``aoa_mismatch`` (each flag on one source's header, list flags copied)
   * - AR2
     - At ``M`` = 128 a job for frame f starts late, and frame f + 2 rewrites
       rows of the same context before the job reads them. The result still
       claims frame f.
     - high
     - After the last element read has returned, the five headers are read
       again, and ``STALE`` is set if a time stamp changed or a ``VALID`` is
       clear.
     - ``aoa_stale`` (a source header and row rewritten in mid-job, then the
       list header)
   * - AR3
     - One block is reset alone or misses a marker, so its frame numbers are
       shifted and equal sequence numbers label different sample times.
     - high
     - Every block latches a shared 64-bit time base at each frame's first
       sample into its headers, and the estimator compares time stamps.
     - ``aoa_mismatch`` (time stamp of one source and of the list)
   * - AR4
     - The estimator is reset with element reads and a result burst in
       flight while the interconnect keeps running, so the next job takes the
       old data.
     - high
     - The block's reset is its own AXI interface reset. Software quiesces
       with ``ABORT`` and ``STATUS.IDLE`` before a reset the interconnect
       does not share.
     - ``aoa_reset`` (reset in mid-job with the memory, an access in the
       first cycle after it, a clean job)
   * - AR5
     - A list entry read returns an error, or holds Doppler bin 300 at
       ``M`` = 128. Fetch addresses 16 cells of another row and writes an
       unflagged result.
     - high
     - Such an entry is flagged and reads no element, and the final header
       has ``AXI_ERROR`` or ``FORMAT``. A failed element takes the smallest
       exponent, so the alignment ignores it.
     - ``aoa_errors`` (entry read, element read, whole cell, format entries)
   * - AR6
     - A target at (0.97, 0.2). The maximum over the visible region is at
       (0.875, 0.25) while its invisible neighbour at u = 1 is stronger, and
       the fit offset is 0.85 of a step.
     - medium
     - The maximum is taken over all 256 grid points, the fit is made there,
       and the entry is flagged if the refined point is invisible.
     - ``aoa_model``, ``aoa_scene`` (targets at the edge of the visible
       region, beyond it and at u, v = ±1)
   * - AR7
     - Every element read fails, or only one row of the array has signal, so
       the fit along an axis computes 0/0.
     - medium
     - A zero denominator gives a zero offset.
     - ``aoa_model`` (an empty cell and a single-row cell), ``aoa_errors``
       (every element of a cell failed)
   * - AR8
     - While the Doppler engine runs, the channel map export writes 0.25 beat
       per clock, four times the power map, so a buffer sized from the frame
       average overflows or stalls the engine for long.
     - medium
     - The reorder buffer and the write path are sized for the peak, and the
       README states the peak and average memory load.
     - ``top_scene_m512``, ``top_latency_m512`` (channel map on, slow memory), ``mapx_chan_m512``

The Kalman tracker was reviewed the same way before its design work (TR1 to
TR5). The recomputed cycle budget (about 105,000 to 110,000 clocks for 1,024
entries against 64 tracks, against 175,000) and the storage sizes held.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR1
     - At ``M`` = 128 a target moves at a steady 1 unit with noise-free
       detections. Every detection says 0 units, so the range drifts by
       ``tau`` a job with nothing in the model to allow it. With acceleration
       noise alone ``p_rr`` settles near 4e-4 and the range gain near 0.004,
       the range error grows to about 1.1 bins, and after job 184 the track
       misses until it is deleted while its detections start a duplicate.
     - high
     - A range process noise term ``QR x dt`` is added to ``q_rr``.
     - ``trk_tr1_slow`` (slow targets at ``M`` = 128, 256 and 512 for 2,000
       jobs with no miss)
   * - TR2
     - At ``M`` = 512 a confirmed track accelerates through 256 units. Kept
       wrapped as -256, the next prediction moves the range 1.12 bins the
       wrong way, ``d^2`` passes 50, and the track and its successor are
       lost.
     - medium
     - The state velocity is kept unwrapped in a wide saturating field and
       only the velocity innovation is wrapped. A target first seen beyond
       the span stays aliased.
     - ``trk_tr2_span`` (a target crossing +256 and -256 units, against the
       truth)
   * - TR3
     - One clutter birth per job at ``M`` = 128 wraps a 16-bit ID counter in
       75 s, and the next birth takes the ID of a track live since ID 1.
     - medium
     - The ID is ``{26-bit birth counter, slot}``, unique among live tracks
       because they hold different slots.
     - ``trk_tr3_id_wrap`` (``ID_NEXT`` preloaded near 2^26 with a track live
       across the wrap)
   * - TR4
     - Lists of 1,024 mostly clutter entries with 3-of-5 confirmation fill
       the table with the lowest rows, and a target appearing at row 200 is
       refused in every job.
     - medium
     - The strongest candidates start first, ties to the lower entry index,
       and a tentative track is deleted as soon as its confirmation is out of
       reach.
     - ``trk_tr4_clutter``, ``trk_full_table``
   * - TR5
     - ``TRACK_CLEAR`` written while idle finds the gate closed, so the table
       in the gated domain never clears. Separately, a ``dt`` of 2^32 ticks
       makes ``q_rr`` span about 2^35, more than a format that also holds
       ``P_LIMIT`` can carry.
     - low
     - ``TRACK_CLEAR`` requests the clock as a job does, and a ``dt`` above
       ``GAP_LIMIT`` deletes every track before the list's measurements start
       new ones, so the formats cover intervals up to ``GAP_LIMIT`` only.
     - ``trk_clear``, ``trk_tr5_gap`` (gaps just above and just below
       ``GAP_LIMIT``)
