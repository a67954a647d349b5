Known issues
============

Each line is a feature not yet built, a test that fails, a target not met, or a
weakness found by review, with its reason.

Not yet run or not met
----------------------

* ``make pnr`` lays out the block unit by unit, and only the units within
  40,000 cells after synthesis. ``lh_axi_mst``, ``lh_mapx`` and ``lh_ctrl``
  pass every check (doc/layout.rst). ``lh_ingest`` (24,115 cells) is within
  the limit but its layout was stopped unfinished. The other
  five units are larger (``lh_ctdma`` 56,428 cells, ``lh_refdiv`` 89,052,
  ``lh_cfar`` 112,111, ``lh_doppler`` 144,051, ``lh_xform`` 194,684, of which
  ``lh_fft_core`` alone is 193,004) and have no size parameters of their own,
  so they are not laid out. At about 30,000 cells an hour and 18 GB for
  60,000 cells, the shared engine alone is beyond the 24 GB machines. The
  clock gates, which sit in three of those units, are therefore not checked
  in layout.
* The final report of the flow gives the worst hold path over both corners
  together, so the hold figure is an exact fast-corner figure only where that
  path is at the fast corner.
* ``make gate-test`` has not completed a run of ``top_scene_m128`` on a
  netlist (see synthesis.rst, Gate-level simulation).
* CI takes longer than its aim of half an hour. The figure of the last run is
  in the README.
* ``make coverage`` is run by CI but does not yet decide its result. In the
  last full CI run every line and branch figure met the target and 30 of 31
  cover points were hit. The 31st, ``c_abort_frame_start``, required the run
  enable in the cycle of the abort, but control clears the enable in that
  cycle, and the framer opens a frame a few cycles after the port cycle of
  its first beat, so the point could never be hit. It now covers an abort
  between the report of a frame's end and the opening of the next frame in
  the running state, with the enable of the cycle before. That definition
  has not yet completed a run, so the report is printed in CI and not
  counted until a run shows the point hit.
* ``top_axi_error_rows`` (map row writes answered with SLVERR and DECERR, then
  a clean frame) failed its first run because its DECERR range did not hold
  the start of a burst. The corrected test has not run. ``top_skip_after_drops``
  in its DR20 form (writes refused at the end of frame 2, so that its last
  symbols are dropped with their references stored before the skipped frame)
  has not yet completed a run.
* The top-level testbench drives the time base and checks the time stamps
  and the channel map only in a build with ``make CHAN_MAP=1``, which needs a
  block with the ``i_time`` port. Until the block has it, the scene and
  latency tests run without the channel map, and those checks have not run.

Open points
-----------

* Receive channels stay aligned across a reset of the block only if the front
  end restarts its streams aligned, which the specification requires. With
  streams that keep running through reset at a skew, the channels lose
  different numbers of beats and one channel ends up a beat out of step. The
  top-level reset test runs with zero skew across reset for this reason.
* The least-area macro choice gives 395 macros, many of them small (64 x 22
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
* An ``ABORT`` written one cycle after the beat that starts a frame can still
  stop that frame from starting, because the framer judges the start at its
  first sample rather than at the port cycle. The specification names only
  the cycle of the frame start.
* The proof of the frequency buffer's ownership assumes that the scheduler
  starts a symbol only after all four channels are released. The buffer does
  not check this itself.
* The divider's port ``i_framer_running`` carries "framer running or symbols
  pending" at the top level, so its name says less than it carries.
* The detector converts its sums with the Doppler engine's float converter
  (``lh_doppler_float``), which now serves two units under a unit's name.
* The top-level testbench and the gap tests each keep a watch of the marker
  beat on the receive ports, written twice.
* After ``ENABLE`` is cleared during the last frame, the divider counts as
  idle for about six cycles after the frame end while the last symbol is
  still in the framer's event pipeline. A reference packet that arrives in
  those cycles is discarded and that symbol is dropped and counted. This was
  found by reading and has no test.
