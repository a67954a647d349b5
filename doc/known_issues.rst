Known issues
============

Each line is a feature not yet built, a test that fails, a target not met, or a
weakness found by review, with its reason.

Not yet run or not met
----------------------

* ``make pnr`` does not pass yet. Its list (``syn/pnr_units.mk``) covers
  every unit of the three blocks in 59 runs (Layout, Units). Of the runs made
  on the current settings, ``lh_ingest``, ``lh_aoa_peak``,
  ``lh_trk_assoc/lh_trk_gate`` and the detector's fixed-point converter pass
  every check. ``lh_trk_update/lh_trk_birth`` misses hold at BC by 0.16 ps
  on two endpoints in its first attempt (+1,172.03 ps setup, no DRC
  violation). Thirteen runs passed in earlier layouts on the platform's 2 um
  macro regions and were not run again. Two more passed on earlier settings
  and were not run again: the estimator's fetch unit with rows at 3 um, and
  the detector's own logic (``lh_cfar/lh_cfar_core``) before a cut instance
  on a gated clock kept its clock pin, so its clock gate was in no run. The
  other 39 runs have not been laid out on the
  current settings. The beamformer's own logic (``lh_aoa_beam/lh_aoa_dot``,
  32,575 cells, +1,095.7 ps setup after global route) was stopped in its
  second detailed-route pass with 4,239 violations left (7,773 after the
  first), to leave the machine to the test suite.
* The detector core's own logic has 73,430 cells after synthesis with its
  rank and threshold units cut out (less its 14 converters of 727 cells),
  over the 40,000 of every other run, because its window sums are written in
  the core itself. It has not been laid out.
* A path that crosses a cut between two runs is timed as two port paths,
  each against a port delay of 651 ps, and ``syn/pnr_check.py`` checks each
  run alone. The two halves fit in one period only if their setup slacks add
  up to at least 1,953 ps, which no check adds up, and the clock skew between
  two runs is not modelled.
* The top of each block is laid out in no run. With its units cut out it is
  the wiring between them plus a few gates (9 logic gates in ``lh_isac``),
  and in the estimator and the tracker the top also holds the clock gate,
  which is therefore not checked in layout.
* A detailed route of ``lh_ingest`` takes about 15 GB, and detailed routes
  running beside other large jobs were stopped by the machine's memory limit
  three times. ``make pnr`` therefore routes one run at a time.
* The final report of the flow gives the worst hold path over both corners
  together, so the hold figure is an exact fast-corner figure only where that
  path is at the fast corner.
* ``make gate-test`` has not completed a run on a Lhotse-ISAC netlist, and it
  was not tried on the netlist of the release RTL. The third attempt, on an
  earlier netlist of 815,735 cells with ``top_cfar_ca_m128`` and the C++ in
  many files at ``-O1``, needed 2 h 28 min of synthesis on the shared
  machine. The flatten finished in 6 minutes at 8.1 GB, and
  Verilator was stopped by the run's memory watch after 9 minutes at
  10.0 GB, the limit set to keep the shared machine usable, before any C++
  was written. No gate-level run of Lhotse-ISAC has finished after three
  attempts (Synthesis, Gate-level simulation).
* The estimator's tests do not offer an AXI response in the first cycle after
  reset, because the memory model is reset with the block and drops every
  burst. An APB access in that cycle is tested (``aoa_reset``).
* The estimator's specification does not say whether a register read returns
  the state of its setup cycle or of its access cycle. A ``JOBS_DONE`` read
  whose access cycle follows the job's end returns the old count, while a
  W1C and ``COUNT_CLEAR`` take effect in their access cycle, and
  ``aoa_end_requests`` accepts either reading for the read.
* The channel map's reorder buffers are on four register-file macros
  (``fakeregfile_128x64``), whose Liberty files state neither the polarity of
  the write mask nor what a read of a word being written returns. Our models
  assume that a set mask bit writes its data bit, and the wrapper never reads
  a word in the clock it is written. The map export with these buffers
  passed its layout on the earlier grid (Layout).
* Frames that the abort and gap tests plan by hand have no watch on the
  ports, so their time stamps are only compared across their own headers,
  and a wrong stamp at the source would not show there. The scene tests
  predict every stamp from the port.
* The specification does not say what a channel map cell holds when its
  exponent would exceed 127, which needs a frame exponent above about 108.
  The RTL only asserts that it does not happen.

Open points
-----------

* The fetch proofs (``aoa_fetch_pairing``, ``aoa_fetch_progress``) pass by
  k-induction at depth 8 with lemmas on the unit's internal FIFOs, counters
  and state codes. Their cover runs (``aoa_fetch_watch_cover``,
  ``aoa_fetch_end_cover``) check one step each, the shortest trace to the
  watched record and to a job's end, so a slower unit makes them fail until
  their depth is moved, and the end cover needs a slave that answers at
  once. The planted faults of the pairing proof were caught by lemmas in the
  induction step, not by the pairing property on a trace from reset. The
  lemmas copy the unit's state encodings, so a change to the internals of
  ``lh_aoa_fetch`` needs them updated.
* ``make mutants`` passes when rows do not build. A change to the Makefile
  that the mutation copies could not read (they carry no ``syn/``) left 87
  of 93 rows unbuilt in one run, which reported 0 killed and passed. A row
  that does not build should fail the target unless its line is gone.
* ``dv/mutants_waived.txt`` holds five waivers: M003 and M018 among the
  Lhotse-ISAC rows, M043 among the estimator's rows and M079 and M093 among
  the tracker's, at most two for each block.

* The top-level testbench compiles its tasks as functions of their own and
  turns off Verilator's ``IMPURE`` warning, which says that such a function
  may see module variables scheduled differently from another simulator.
  ``top_reset`` and ``top_abort_start`` gave the same log line for line and
  the same coverage before and after the change, and the whole suite passes.
* The new top-level checks of the channel map, the time stamps and the map
  row errors were each shown to fail on a planted fault, run outside the
  repository. A zero cell written with the wrong exponent passes the scene
  tests, because their scenes have no zero cell, hence
  ``top_zero_scale_blank_chan``.
* ``top_skip_after_drops`` shows only the token half of the DR20 fix, and
  ``top_skip_full_store`` adds the other half, a skipped frame's packets taken
  without a free slot. In that test the references of frame 2 from symbol 360
  to 379 are one beat short and writes are refused from symbol 349, so the
  engine stops while the last four references of frame 2 fill the store and
  those four symbols are dropped too. The packets of the skipped frame 3 then
  meet four slots that hold references of dropped symbols. As a deliberate
  test fault in a copy of the RTL outside the repository, ``start_discard``
  was taken out of ``can_store`` in ``lh_refdiv_store``, so that the skipped
  frame's packets wait for a free slot again. That run stopped on the store's
  assertion ``a_discard_not_held`` at the first packet of frame 3. Run on past
  the assertion (``+verilator+error+limit``), the test failed on its own
  checks, with that packet held for 312,897 cycles (the bound is 64), 17
  symbols of frame 4 dropped, 110 of its map cells outside the bound and
  ``SYM_DROPPED`` at 169 instead of 152.
  ``top_skip_after_drops`` still passed with the fault.
* The scene of ``top_skip_full_store`` depends on where the engine stops
  behind the refused writes. The test therefore expects frame 2 to drop
  exactly its last 24 symbols, and fails if the engine stops elsewhere.
  Writes refused from symbol 347, 353 or 357 instead of 349 gave the same
  scene, and so did run seeds 1 and 2. From symbol 345 the engine stopped a
  group early and the test failed.

* Receive channels stay aligned across a reset of the block only if the front
  end restarts its streams aligned, which the specification requires. With
  streams that keep running through reset at a skew, the channels lose
  different numbers of beats and one channel ends up a beat out of step. The
  top-level reset test runs with zero skew across reset for this reason.
* The least-area macro choice gives 399 macros (``make synth SYNTH_KEEP_UNITS=1``), many of them small (64 x 22
  in the frequency buffer). The placement halo and the routing around them
  are not counted in that choice, and before layout the address nets of the
  large tilings fan out to up to 32 macros unbuffered, which are the worst
  paths of ``make synth``.
* Stored references of a frame that is skipped after they arrived, and those
  of dropped symbols, are freed only when they reach the head of the reference
  store. They no longer hold the skipped frame's own packets, which need no
  slot, but while the head waits for a symbol that is still on its way to the
  transforms they can hold the first packets of the next frame.
  ``REF_ERRORS`` also counts malformed packets of a skipped frame.
* The divider trusts the scheduler's tokens only after the first reference
  request of a run, because tokens of an aborted run can still pass after
  ``ENABLE`` rises again. The references of symbols dropped before that
  request are freed only when it comes.
* The progress proof of the master port bounds each step against the room the
  slave and the clients leave. A write request is granted by the third cycle
  with room, a read request in the first, an offered beat of the oldest burst
  at once, and whatever a slice holds is on the bus. No end-to-end time bound
  is stated, because that needs a bound on the slave's latency.
* The proof of the frequency buffer's ownership assumes that the scheduler
  starts a symbol only after all four channels are released. The buffer does
  not check this itself.
* The divider's port ``i_framer_running`` carries "framer running or symbols
  pending" at the top level, so its name says less than it carries.
* The top-level testbench and the gap tests each keep a watch of the marker
  beat on the receive ports, written twice.
* ``top_enable_last_ref`` clears ``ENABLE`` during the frame and releases the
  last reference packet 0 to 12 cycles after every channel has taken the beat
  with the frame's last sample, one run per delay (its first beat reaches the
  port 2 cycles after the release). On the RTL before the framer busy flag
  (today's testbench, the flag taken out of ``lh_ingest`` and
  ``lh_ingest_queue`` and the old busy and running terms restored in
  ``lh_isac``, built without coverage outside the repository, seed 21) every
  delay from 0 to 12 still passed. We take this to mean that the transforms
  were still busy with the symbol before the last at the frame end, which kept
  the reference store active. The test therefore drops that symbol with a
  short packet (``+short_before_last``), and each run expects one drop and one
  reference error. With it, delays 2, 5 and 8 fail on the RTL before the fix,
  because the last symbol is dropped as well (``SYM_DROPPED`` 2, expected 1)
  and 23 to 32 map cells fall outside the bound. The other delays were not
  run there. On today's RTL with coverage, ``top_enable_last_ref``,
  ``top_enable_last_ref_d4``, ``top_enable_last_ref_d7`` and
  ``top_enable_last_ref_d10`` (delays 0 to 12) pass with every map checked
  against the model and the detections confirmed by ``check_cfar.py``, at 80
  to 115 CPU seconds each. The variant without the short packet is no
  longer in the suite. The busy flag itself is checked by the ingest unit
  tests.

* A symbol whose reference can no longer arrive is counted as dropped when
  the transforms reach it, which can be long after its packet was discarded
  (a transform or a staging credit ahead of it may wait). Only the drop
  behind two full buffers and the drops of an abort are counted at once.
* A channel whose stream stops while channel 0 runs on holds the framer on
  the frame that channel 0 has already ended at the port, because the framer
  needs the beats of all four channels. An ``ABORT`` after that frame's
  ``E`` lets it finish first (Abort, errors and reset), so neither ``ABORT``
  nor clearing ``ENABLE`` brings the framer to idle until the stream resumes
  or the block is reset. An ``ABORT`` before ``E`` acts at once, and so does
  one in ``T + 1`` or later when the frame before has ended in the framer or
  the frame is the first of a run.
* A run setting (CP table, marker offset) written while the framer is idle
  can meet the marker in its setup or access cycle. The write is accepted and
  applies only to the next run, which the specification does not state.

Kalman tracker
--------------

* The tracker's proofs run at small sizes. Association is proved for two
  tracks and two measurements, where a job has one pass per round and no
  third round, and its induction must be longer than a job, so it does not
  scale. The ID proof takes the track table RAM as ordinary memory, and the
  birth ranking and the Kalman filter are outside every proof. The lemmas of
  the update, ID, fetch and writer proofs copy state codes of the units. No
  cover reaches the write-back of a stored track in a later commit, and the
  progress bounds follow the units' own issue policy, so they show that a
  due step is taken in time, not that it falls due as early as it could.
* ``ABORT`` now reaches the units in its setup cycle, from the APB inputs
  through control's decode into the issue logic of fetch and the writer.
  This is the tracker's worst path in synthesis (+781.5 ps into the writer's
  next address, ``make synth SYNTH_TOP=lh_trk``), and a layout of the whole tracker would have to keep it,
  while the unit layouts see it only as port delays.
* The chain test (``make chain-trk``) moves each target's delay once a
  symbol and keeps its echo level at the starting distance. Its truth is
  taken at each list's time stamp, while a detection measures the range at
  mid-frame, a bias of about 0.1 bin inside the 0.6-bin bound. It runs one
  seed and one scene. The Lhotse-ISAC specification does not say whether a
  positive velocity bin is closing or opening, so the sign of ``TAU_SCALE``
  follows the radio model, in which a positive bin is a closing target.
* ``make run-trk_list1024`` takes 57,185 clocks with two association
  rounds. The three-round worst case of 64 tracks on one spot is measured on
  the association unit alone (97,354 clocks in ``make run-trk_assoc_full``),
  not in a whole job at the top level.
* The sweeps of the simultaneous requests (``trk_simul_*``) use one memory
  timing and one small table, and they find each boundary at the ports.
  ``i_test_en`` is checked only by results (``trk_test_en``), because the
  clock gate cannot be seen at the ports. The W1C of a bit already set and
  ``COUNT_CLEAR`` against ``AXI_ERRORS`` are not swept. No test reaches a
  counter's wrap from 2^32 - 1 to 0, because no counter can be preset and
  the fastest, ``BUSY_CYCLES``, needs 2^32 clocks.
* The specification does not say in which cycle ``AXI_ERRORS`` counts a
  failed burst, at its response or when its job ends.
  ``trk_simul_counts`` therefore reads it only across a failed final header
  write, whose response ends the job, so both readings give the same cycle.
* The specification does not say whether a track clear still runs in the
  cycle it raises ``CLEAR_DONE``, as a job does in the cycle it ends. So
  ``trk_simul_w1c`` only requires a W1C of ``CLEAR_DONE`` to keep the bit up
  to the last setup cycle whose ``STATUS`` shows ``CLEARING``, and to clear it
  once ``o_irq`` has risen. The block keeps the bit for a W1C whose access
  cycle is that last ``CLEARING`` cycle, the job's rule.
* An ``ABORT`` in the cycle a job starts or ends may now meet the start or
  finish pulse at the units, and the assertion that kept them apart is gone.
  The sweeps pass through both cycles and the writer and association proofs
  allow the abort in those cycles. ``trk_simul_abort_phases`` puts an abort
  in every cycle from the return of the second header read to the commit,
  which holds the prediction and association starts, where those units drop
  the start, and every run ends with the model's result. A review run of the
  unit testbenches with that change passed. Two of the
  control unit's abort assertions (``a_abort_while_running``,
  ``a_abort_held``) now restate how the pulse is made and check little.
