Known issues
============

Each line is a feature not yet built, a test that fails, a target not met, or a
weakness found by review, with its reason.

Not yet run or not met
----------------------

* ``make pnr`` lays out the block unit by unit, within 40,000 cells after
  synthesis. ``lh_axi_mst``, ``lh_mapx`` and ``lh_ctrl`` pass every check
  (doc/layout.rst), ``lh_mapx`` on its RTL before the channel map. The five
  larger units (``lh_ctdma`` 56,428 cells, ``lh_refdiv`` 89,052, ``lh_cfar``
  112,111, ``lh_doppler`` 144,051, ``lh_xform`` 194,684) are now laid out one
  module further down, with ``LH_UNIT=<module>:<parameters>``. Sized so far
  with ``PNR_STOP=synth``: the rotator ``lh_fft_rotator`` of a 256-point
  span 34,857 cells, the delay-feedback stage ``lh_fft_sdf_stage`` of delay
  128 6,527, the divider lane ``lh_refdiv_lane`` 19,098. The second layout
  of ``lh_ingest`` (24,115 cells) was stopped in detailed route, in the
  first iteration at 80% with 3,052 violations left, after 95 minutes of
  detailed route at up to 12.6 GB on a machine shared with the test suite,
  so ``lh_ingest`` has no layout figure after two attempts. The layout of
  that delay-feedback stage routes clean and meets setup (+1,709.8 ps) but
  misses hold by 1.57 ps at BC on 17 endpoints (first attempt). The other
  modules have not been sized or laid out. The clock
  gates are therefore not yet checked in layout.
* The final report of the flow gives the worst hold path over both corners
  together, so the hold figure is an exact fast-corner figure only where that
  path is at the fast corner.
* ``make gate-test`` has not completed a run on a Lhotse-ISAC netlist. The
  third attempt, on the current RTL (815,735 cells) with ``top_cfar_ca_m128``
  and the C++ in many files at ``-O1``, needed 2 h 28 min of synthesis on the
  shared machine, and its build was still in the Yosys flatten when this was
  written. It was left running, so its build time, run time and result are
  open (synthesis.rst, Gate-level simulation).
* ``make coverage`` now counts the estimator's RTL in the figures of
  ``rtl/``, but the estimator has no cover points of its own and no figure
  of its own against the target yet.
* The estimator's tests do not offer an AXI response in the first cycle after
  reset, because the memory model is reset with the block and drops every
  burst. An APB access in that cycle is tested (``aoa_reset``).
* The chain test of four Lhotse-ISAC blocks feeding the estimator is not yet
  written.
* The estimator has no proofs, mutation rows or layout yet. Its beamformer
  alone is about 92,000 cells in a synthesis run made by hand to the
  floorplan (doc/aoa_datapath.rst), so it will need a layout one module
  further down. Its synthesis and gate-level runs pass (synthesis.rst).
* The channel map's reorder buffers are eight flop arrays of 4,096 bits
  (32 kbit of flops), each just under the size at which ``lh_ram_sp`` maps to
  a macro. In synthesis the map export is now 162,691 cells with 34,664
  flops (synthesis.rst), and no layout has been run on it.
* ``top_zero_scale_blank_chan`` (the blank-symbol scene with clutter removal
  and the channel map on, added so that zero cells with ``E = -128`` are
  written at the top level) fails: 788 channel map cells at Doppler 0 lie
  outside the bound, for example channel 0 cell (0, 0) at about 1.6e6 where
  the model has about 1e-7, while the channels still sum to the power map.
  The power map check of the same scene allows for the blank symbols in the
  slow-time mean and the channel map check does not, so the difference is
  in the clutter removal around blank symbols. Which of the model or the
  design follows the specification there is not yet decided.
* ``top_skip_after_drops`` shows the token half of the DR20 fix (the
  references of dropped symbols are freed) but not the other half (a skipped
  frame's packets taken without a free slot). A planted fault in that half
  still passes it, and only the divider's unit tests
  (``refdiv_skip_drops``, ``refdiv_skip_drops_abort``) catch it.
* Frames that the abort and gap tests plan by hand have no watch on the
  ports, so their time stamps are only compared across their own headers,
  and a wrong stamp at the source would not show there. The scene tests
  predict every stamp from the port.
* The specification does not say what a channel map cell holds when its
  exponent would exceed 127, which needs a frame exponent above about 108.
  The RTL only asserts that it does not happen.

Open points
-----------

* The top-level testbench compiles its tasks as functions of their own and
  turns off Verilator's ``IMPURE`` warning, which says that such a function
  may see module variables scheduled differently from another simulator.
  ``top_reset`` and ``top_abort_start`` gave the same log line for line and
  the same coverage before and after the change, and the whole suite passes.
* The new top-level checks of the channel map, the time stamps and the map
  row errors were each shown to fail on a planted fault, run outside the
  repository. A zero cell written with the wrong exponent passes the scene
  tests, because their scenes have no zero cell, hence the test above.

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
* The proof of the frequency buffer's ownership assumes that the scheduler
  starts a symbol only after all four channels are released. The buffer does
  not check this itself.
* The divider's port ``i_framer_running`` carries "framer running or symbols
  pending" at the top level, so its name says less than it carries.
* The top-level testbench and the gap tests each keep a watch of the marker
  beat on the receive ports, written twice.
* ``top_enable_last_ref`` (``ENABLE`` cleared during a frame, the last
  reference delivered in the cycles after the frame end) passes on the fixed
  RTL with the map checked against the model. It has not been run on the RTL
  before the fix, so it is not shown to fail there.
