Known issues
============

Each line is a feature not yet built, a test that fails, a target not met, or a
weakness found by review, with its reason.

Not yet run or not met
----------------------

* ``make pnr`` does not exist, so layout, hold timing at the fast corner and
  the gate-level runs (the synthesized netlist in one top-level test, and
  reset from X in Icarus) have not been done. ``make synth`` runs by hand and
  not in CI because it takes about an hour (see synthesis.rst).
* ``make coverage`` fails its target and is not part of ``make ci``. The test
  builds are instrumented, so ``make coverage`` (or ``make coverage-report``
  after ``make test``) gives the figures. The last full run is in the table
  below. Seven cover points are never hit because no top-level test answers
  with an error on any client other than a SLVERR on a tile write:
  ``c_tile_write_decerr``, ``c_tile_read_slverr``, ``c_tile_read_decerr``,
  ``c_map_write_slverr``, ``c_map_write_decerr``, ``c_list_write_slverr`` and
  ``c_list_write_decerr``. The unit tests of the corner turn, the map export
  and the detector do cover those responses.
* CI takes longer than its aim of half an hour on a loaded machine. The
  figure of the last run is in the README.

Tests and proofs listed in dv/known_fails.txt
---------------------------------------------

* ``top_abort_start`` failed in the last full run because the latency
  cross-check of the top-level scoreboard also ran on the frames that the
  abort tests plan by hand, which have no watch of their last sample at the
  ports. The check now runs only on watched frames, but the mended test had
  not completed a run when this was written, so it stays listed until it
  has.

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
