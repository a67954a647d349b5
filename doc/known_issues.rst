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
* CI has not completed a full run since the top-level testbench stopped
  inlining its tasks, so it is not known whether it meets its aim of half an
  hour and its budget of 180 CPU-minutes, which lets it finish on two cores
  within the two-hour limit. The last complete run took 82 minutes on 8
  cores. Since then one build of ``tb_isac`` went from 48 to 19 CPU-minutes
  and ``top_abort_start`` from 774 to 77 CPU-seconds on the shared machine
  (see the README).
* ``make coverage`` decides CI, but the whole report has not been run since
  the cover point ``c_abort_frame_start`` was mended. In the last complete
  run every line and branch figure met the target and 30 of 31 cover points
  were hit. The mended point is hit twice by ``top_abort_start``.
* ``top_axi_error_rows`` (map row writes answered with SLVERR and DECERR, then
  a clean frame) failed its first run because its DECERR range did not hold
  the start of a burst. The corrected test has not run. ``top_skip_after_drops``
  in its DR20 form (writes refused at the end of frame 2, so that its last
  symbols are dropped with their references stored before the skipped frame)
  has not yet completed a run.

* The estimator's tests do not offer an AXI response in the first cycle after
  reset, because the memory model is reset with the block and drops every
  burst. An APB access in that cycle is tested (``aoa_reset``).
* The chain test of four Lhotse-ISAC blocks feeding the estimator is not yet
  written.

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
* Which frame an ``ABORT`` around a frame start stops is now judged at the
  port (interface.rst, Abort, errors and reset), and the framer holds back an
  abort that comes after the beat holding the frame's first sample until the
  frame has started. The ingest unit tests pass on this rule, but the new
  top-level test ``top_abort_start_window`` (an ``ABORT`` in each cycle from
  two before to two after that beat) has not yet completed a run, because the
  top-level testbench could not be built and run in the time available.
* The proof of the frequency buffer's ownership assumes that the scheduler
  starts a symbol only after all four channels are released. The buffer does
  not check this itself.
* The divider's port ``i_framer_running`` carries "framer running or symbols
  pending" at the top level, so its name says less than it carries.
* The top-level testbench and the gap tests each keep a watch of the marker
  beat on the receive ports, written twice.
* After ``ENABLE`` is cleared during the last frame, the divider counted as
  idle for about six cycles after the frame end while the last symbol was
  still in the framer's event pipeline, and discarded a reference packet that
  arrived then. The framer's busy flag now covers those cycles, and the
  ingest unit tests check it on every framed symbol. The top-level test
  ``top_enable_last_ref``, which delivers the last reference in that window,
  has not yet completed a run, neither on the old nor on the new RTL.
