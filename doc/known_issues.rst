Known issues
============

Each line is a feature not yet built, a test that fails, a target not met, or a
weakness found by review, with its reason.

Features not built
------------------

* The CFAR detector (``lh_cfar``) and the detection list are not built. The
  default build (``CFAR_EN = 1``) and the build without map export
  (``MAP_EXPORT_EN = 0``) need it, so ``make lint``, ``make elab`` and
  ``make test`` cover only the build with ``CFAR_EN = 0``. The 2.5 ms target
  applies to the detection list and is not measured.
* ``make coverage``, ``make formal`` and ``make pnr`` do not exist yet, so
  line and branch coverage, proofs of the control properties, hold timing,
  layout and gate-level simulation have not been run. ``make synth`` exists
  and met setup at 307.2 MHz at the slow corner before placement (worst
  slack +1,107 ps, see synthesis.rst). It takes about an hour, so it is run by
  hand and not in CI, and slack will shrink once wires and buffers exist.

Open points
-----------

* Receive channels stay aligned across a reset of the block only if the front
  end restarts its streams aligned, which the specification now requires.
  With streams that keep running through reset at a skew, the channels lose
  different numbers of beats and one channel ends up a beat out of step. The
  top-level reset test runs with zero skew across reset for this reason.
* The shared-engine scheduler ends an abort that finds no open frame after 64
  quiet cycles, because the framer sends no abort entry then. This relies on
  the framer having nothing in flight by that time.
* The Doppler engine's clock-gate enable is combinational from the corner
  turn's output FIFO through the Doppler ready logic and control. It has not
  been timed.
* The delay lines of the shared engine are flops (43,429 of them in
  synthesis), which costs area and power. Moving the long lines into RAM
  macros would save most of them.
* ``o_apb_pready`` and ``o_apb_pslverr`` depend combinationally on the APB
  write data (refused values are decided in the access cycle). Timing meets,
  but the path runs from port to port.
* ``lh_ram_sp`` maps every large array to 256 x 32 macros. Arrays 33 to 44
  bits wide (bin buffer, frequency buffer) take two macro columns.
* The end-to-end tests run on one seed each. ``top_late_ref`` checks counters
  and progress but not the map, and no top-level test makes a frame skip for
  lack of a context.
* A block made blank only by zero scale registers or coefficients is covered
  by the design (an all-zero block is blank) but by no directed test. The
  top-level blank-symbol test uses zero-power references.
* CI takes about 16 minutes on an 8-core machine (lint, elab, 88 tests and
  the 30 mutation rows), over the ten-minute aim. The two longest tests are
  the 512-symbol end-to-end runs at about 6 minutes each.
