# Lhotse-ISAC

Lhotse-ISAC is a four-channel OFDM sensing processor for a 28 GHz small-cell
baseband. It takes the four receive streams and the transmitted reference
symbols and writes a range-Doppler power map and a list of detections per
frame to system memory. It runs on one 307.2 MHz clock on ASAP7.

```
 rx0..rx3 (AXI4-Stream) --> ingest and framer --> symbol banks
 tx marker ------------->        |                    | 4 samples/clock
                                 v                    v
 reference (AXI4-Stream) --> reference divider <--> shared FFT/IFFT engine
                                 |  frequency buffer   |  (scheduler, block floating point)
                                 +---------------------+
                                                       | range profiles
                                                       v
                                          corner-turn write (window, staging, tiles)
                                                       |
 APB --> control (registers, contexts,          AXI4 master port <--> system memory
         interrupts, clock gates)                      |
                                          corner-turn read (alignment, clutter mean)
                                                       |
                                          Doppler engine (window, FFT, |x|^2, channel sum)
                                                       |
                                          +------------+-------------+
                                          |                          |
                               map export (rows, header)   CFAR detector (line RAMs,
                                                           CA/OS, peak grouping,
                                                           capped detection list)
```

## Features

| Feature | State |
| --- | --- |
| Four 64-bit receive streams, skew FIFOs, marker with sample-resolution offset, CP table across frames | built |
| One 1024-point four-lane FFT/IFFT shared by demodulation and ranging, per-symbol block floating point | built |
| Reference pairing, division by conj(L) with a reciprocal table and scale codes, masking, frequency window | built |
| Corner turn through memory in 256-byte tiles, exponent alignment, static-clutter removal | built |
| Doppler FFT of 128, 256 or 512 points, slow-time window, channel sum, binary32 map cells | built |
| Map export with a header written invalid first and valid last | built |
| APB registers with commit at the frame boundary, three frame contexts, interrupts, counters, clock gates | built |
| CFAR detector (cell average or ordered statistic, 3 x 3 peak grouping, exact integer sums) and a capped detection list by DMA (`CFAR_EN`) | built |
| Builds without the detector (`CFAR_EN = 0`) or without the map export (`MAP_EXPORT_EN = 0`) | built, each linted, elaborated and tested at the top level |

The specification is `doc/interface.rst`. The unit-level design is in
`doc/microarchitecture.rst`, the review of the plan in `doc/design_review.rst`
and open items in `doc/known_issues.rst`. Software uses `sw/lh_isac_regs.h`.

## Running

The flow needs Verilator 5, slang, Yosys with `read_slang`, Python 3 with
NumPy, and GNU make. `.ci/run` installs what Debian or PyPI provide and then
runs the test command:

```
make ci
```

which runs `make lint` and `make elab`, then `make test` with `make formal`
beside it, then `make mutants`:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build, waivers in `rtl/lint_waivers.vlt` with their reasons |
| `make elab` | Yosys `read_slang` on the whole design; fails on a latch outside the clock gate, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit and top-level test, fixed seeds, random initial state, assertions on |
| `make run-<test>` | one test; logs in `build/results/` |
| `make formal` | SymbiYosys proofs of the master port, the frame contexts and the buffer ownership rules, in `dv/formal/` |
| `make mutants` | the one-line faults of `dv/mutants.tsv` against their tests (killed, proved equivalent with eqy, or waived in `dv/mutants_waived.txt`) |
| `make coverage` | `make test`, then line, branch and cover-point figures of `rtl/` (not in CI, see the known issues) |
| `make synth` | synthesis and setup timing of the default build at the slow corner, by hand (about an hour) |

The three shipped builds are the default (detector and map export), `CFAR_EN = 0`
and `MAP_EXPORT_EN = 0`.

## Measured results

Measured by the top-level tests on the three-target scene of the reference
thesis (Table 3.2, 28 GHz) at 20 dB SNR per channel, with four channels of
continuous input and the memory model adding random latency and backpressure.
Each figure is printed on a `MEASURE` line of the test's log.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Dropped symbols over two 512-symbol frames | none | 0 | `make run-top_scene_m512` |
| Shared-engine enabled cycles | at most 80% | 74.7% (M = 512), 74.8% (M = 128) | `make run-top_scene_m512`, `make run-top_scene_m128` |
| Doppler-engine enabled cycles | at most 45% | 37.4% | `make run-top_scene_m128` |
| Peak bins of the three targets | exact | exact at M = 128 and 512 | `make run-top_scene_m128`, `make run-top_scene_m512` |
| Peak-to-noise against the NumPy periodogram | within 0.5 dB | within 0.01 dB | `make run-top_scene_m128` |
| Largest cell error against the double-precision model | within the bound of the specification | 9.2e-6 of the peak cell | `make run-top_scene_m128` |
| Last sample to list header, M = 512, continuous input, random memory latency and backpressure | within 2.5 ms | 1.744 ms over two frames | `make run-top_latency_m512` (also `run-top_cfar_ca_m512`, `run-top_cfar_os_m512`) |
| Last sample to list header, M = 128 | within 2.5 ms | 0.450 ms | `make run-top_scene_m128` |
| Three-target scene, detection list | the three targets at their exact bins and nothing else | exact, cell average and ordered statistic, M = 128 and 512 | `make run-top_cfar_ca_m128`, `run-top_cfar_os_m128`, `run-top_cfar_ca_m512`, `run-top_cfar_os_m512` |
| More detections than `DET_CAP` | exactly `DET_CAP` entries, `OVERFLOW` and its interrupt | as required (40 of 3,505) | `make run-top_cfar_cap` |
| Setup slack at 307.2 MHz, slow corner, before placement | no negative slack | +1,042 ps, ICG enables +2,473 ps | `make synth` |
| Engine accuracy, random full-scale blocks | none stated | 67.8 dB signal to quantisation noise | `make run-xform_engine` |

The list latency is measured at the ports, from the last sample of the frame
accepted on all four channels to the write response of the final list
header. The last `.ci/run` on a fresh clone (8 cores, shared with other
work) took 60 minutes: 147 tests passed and 3 failed (two wall-clock limits
under coverage and one testbench slip, all mended or listed since), the
mutation rows gave 27 killed, 5 proved equivalent and the 2 waivers, and 9 of
10 proofs passed (the tenth is listed in the known issues). That is over the
half-hour aim, most of it in the C++ compile of the three top-level testbench
builds and the 512-symbol tests with coverage on.
