# Lhotse-ISAC

Release 1.0.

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

Every feature below is built and runs in the top-level tests of `make test`.

| Feature | Top-level tests |
| --- | --- |
| Four 64-bit receive streams, skew FIFOs, marker with sample-resolution offset, CP table across frames | `top_scene_m128`, `top_scene_m512`, `top_flen_change`, `top_drop_skew`, `top_abort_skew` |
| One 1024-point four-lane FFT/IFFT shared by demodulation and ranging, per-symbol block floating point | `top_scene_m128`, `top_near` |
| Reference pairing, division by conj(L) with a reciprocal table and scale codes, masking, frequency window | `top_masked`, `top_bad_ref`, `top_late_ref`, `top_late_ref_max`, `top_drop_count`, `top_drop_skew` |
| Corner turn through memory in 256-byte tiles, exponent alignment, static-clutter removal | `top_clutter`, `top_blank_clutter`, `top_fast_mem`, `top_slow_mem` |
| Doppler FFT of 128, 256 or 512 points, slow-time window, channel sum, binary32 map cells | `top_scene_m128`, `top_scene_m512`, `top_flen_change` |
| Map export with a header written invalid first and valid last | every scene test, `top_axi_error_exports` |
| APB registers with commit at the frame boundary, three frame contexts, interrupts, counters, clock gates | `top_reset`, `top_apb_reset`, `top_apb_reset_err`, `top_commit_start`, `top_commit_abort`, `top_commit_skew`, `top_commit_cancel`, `top_ctx_start`, `top_base_start`, `top_enable_clear_*`, `top_abort*`, `top_frame_skip`, `top_reenable_pending`, `top_enable_release` |
| CFAR detector (cell average or ordered statistic, 3 x 3 peak grouping, exact integer sums) and a capped detection list by DMA (`CFAR_EN`) | `top_cfar_ca_m128`, `top_cfar_os_m512`, `top_cfar_cap` and others |
| AXI error responses on every client, each followed by a clean frame | `top_axi_error`, `top_axi_error_tiles`, `top_axi_error_exports`, `top_axi_error_rows` |
| Builds without the detector (`CFAR_EN = 0`) or without the map export (`MAP_EXPORT_EN = 0`) | `top_cfar0_scene`, `top_nomap_scene` |
| Channel map export (`FRAME_CFG.CHAN_EN`): every channel's Doppler spectrum as complex block floating point cells, with its own two-write header | `top_scene_m128`, `top_scene_m512`, `top_latency_m512` |
| 64-bit time base input, stamped into every map, channel map and list header | every scene test |

The angle-of-arrival estimator (`lh_aoa`, below) is a block of its own in
this repository.

The specification is `doc/interface.rst`. The unit-level design is in
`doc/microarchitecture.rst`, the review of the plan in `doc/design_review.rst`,
synthesis and gate-level runs in `doc/synthesis.rst`, layout in
`doc/layout.rst`, and open items in `doc/known_issues.rst`. Software uses
`sw/lh_isac_regs.h`.

## Angle-of-arrival estimator

`lh_aoa` estimates the direction of every detection of a 4 x 4 array that is
served by four Lhotse-ISAC blocks. For each entry of a cell list it reads the
16 complex cells of that range-Doppler cell from the four channel maps,
aligns and calibrates them, forms a 16 x 16 beamscan over the direction
cosines u and v, and refines the peak by a parabolic fit along each axis. It
has its own APB registers, AXI4 master, interrupt and clock gate, uses only
the shared RAM, FIFO and clock-gate wrappers of Lhotse-ISAC, and builds from
`rtl/lh_aoa.f` alone. The specification is `doc/aoa_interface.rst`, the units
are in `doc/aoa_microarchitecture.rst`, `doc/aoa_fetch.rst` and
`doc/aoa_datapath.rst`, and software uses `sw/lh_aoa_regs.h`.

```
 APB --> control (registers, two-entry job queue, element map,
         calibration table, interrupts, counters, clock gate)
            |
 AXI4 R <-- fetch (list and channel map headers, entries, 16 element
            |      reads per cell, up to 32 outstanding, second header read)
            v
         snapshot (two slots, exponent alignment, calibration multiply)
            v
         beamformer (azimuth 64 and elevation 256 beams, one per clock)
            v
         peak (power, maximum, neighbours, parabolic fit, u and v, binary32)
            v
 AXI4 W <-- result writer (opening header, entries, final header)
```

| Feature | Tests |
| --- | --- |
| Jobs from a two-entry queue, element map and calibration table taken at job start, PSLVERR refusals, counters, interrupts | `aoa_regs_queue`, `aoa_ctrl_*` |
| Header checks (magic, flags, time stamp, M, RANGE_START) giving MISMATCH with headers only | `aoa_mismatch`, `aoa_fetch_header_checks` |
| Second header read after the last element, STALE on a rewritten map | `aoa_stale`, `aoa_fetch_stale` |
| Error responses on header, entry, element, result and header writes, each followed by a clean job; out-of-range entries | `aoa_errors`, `aoa_fetch_entry_checks`, `aoa_wr_errors` |
| Beamscan, maximum with the lowest-index tie rule, fit, visibility flag, bit for bit against the model | `aoa_scene`, `aoa_model`, `aoa_fit_axes`, `aoa_dsp_*` |
| ABORT in each phase and late in a job followed by a clean job, reset in mid-job, APB transfers that meet a reset | `aoa_abort`, `aoa_abort_phases`, `aoa_abort_late`, `aoa_reset`, `aoa_reset_apb` |
| Requests that meet an aborted job's drain, the final header's address offer or a job's end, ABORT after error responses, writes refused by their setup cycle and cut by a reset | `aoa_abort_drain`, `aoa_abort_edge`, `aoa_end_requests`, `aoa_abort_errors`, `aoa_reset_busy` |

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 1024-entry list with random memory latency (20 to 180 clocks) and backpressure | within 300,000 clocks of the job start | 262,923 clocks | `make run-aoa_list1024` |
| Results against the transaction-level model | every word equal | equal on every entry and header word of the suite | `make test` |
| Model against a double-precision NumPy beamscan | within the bounds of `dv/scripts/check_aoa.py` | pass on 582 and 422 cells | `make run-aoa_model`, `make run-aoa_scene` |
| Mutation rows M042 to M071 | each killed, proved equivalent with eqy or one of at most two waivers | 27 killed, M061 proved equivalent, M043 waived (29 rows, M049 is retired in `dv/mutants_retired.txt`) | `make mutants` (in the last `.ci/run`) |
| Setup slack at 307.2 MHz, slow corner, before placement | no negative slack | +1,389.5 ps, ICG enable +2,510.8 ps, 154,710 cells | `make synth SYNTH_TOP=lh_aoa` |
| Four Lhotse-ISAC blocks of a 4 x 4 array, three targets at M = 128, 20 dB SNR, the estimator on block 0's list | each direction within 0.01 of the scene along each axis (estimator specification) and within the NumPy beamscan bounds | errors up to 0.0046, design within 1e-5 of NumPy, every result word equal to the model | `make chain-aoa` |

The estimator's mutation rows were drawn with one test per unit file, the
one of its testbench that covers most of the unit (`aoa_ctrl_queue`,
`aoa_fetch_abort`, `aoa_wr_abort`, `aoa_dsp_random_stall` for the datapath
units and `aoa_reset` for the top). The build of the copy costs far more
than the run. Three rows that these tests missed moved to the
unit test that catches them, and a fourth is caught by a new check that
`o_irq` is low after reset. The generated ROMs are not drawn.

The chain test runs four Lhotse-ISAC blocks on one memory, sharing the
marker and the time base, on one 16-channel radio scene in which each target
has its own direction. It runs outside CI (41 CPU-seconds, after a build of
about 21 CPU-minutes). The beamformer's three runs of `make pnr` have not
been laid out, and the estimator's other five runs were laid out as the
Layout document (`doc/layout.rst`) gives for each.

## Kalman tracker

`lh_trk` follows the targets of one Lhotse-ISAC block from frame to frame.
Each job reads one detection list, predicts every track it holds with a
constant-velocity model over range and radial velocity, gates the list's
entries against the predictions, associates them by global nearest neighbour
in up to three rounds, updates or coasts every track, confirms and deletes
tracks, starts new ones strongest first, and writes a track list. All
arithmetic is fixed point with every rounding fixed by the specification, so
the model is bit exact. It has its own APB registers, AXI4 master, interrupt
and clock gate, uses only the shared RAM, FIFO and clock-gate wrappers, and
builds from `rtl/lh_trk.f` alone. The specification is
`doc/trk_interface.rst`, the units are in `doc/trk_microarchitecture.rst`,
and software uses `sw/lh_trk_regs.h`.

```
 APB --> control (registers, two-entry job queue, configuration copy,
         phases, ID_NEXT and last time stamp, clear, counters, interrupts)
            |
 AXI4 R <-- fetch (list header checks, entry bursts, measurement RAM,
            |      second header read)
            v
         predict (tau and Q per job, x-, P-, S, det, reciprocal, S^-1)
            v
         associate (two gate pairs per clock, picks, claims, rounds)
            v
         update (Kalman update or coast, confirmation, deletion, births,
            |     track table, commit)
            v
 AXI4 W <-- track list writer (opening header, entries, final header)
```

| Feature | Tests |
| --- | --- |
| Jobs from a two-entry queue, configuration taken at job start, PSLVERR refusals, counters, interrupts | `trk_regs`, `trk_reset` |
| List checks (magic, flags, count, `M`, `RANGE_START`, time-stamp order) with a headers-only track list and the table unchanged | `trk_input_flags`, `trk_order` |
| Second header read after the last entry, `STALE` on a rewritten list | `trk_stale` |
| Error responses on header and entry reads and on every kind of write, each followed by a clean job | `trk_errors` |
| Prediction with process noise in range and velocity, reciprocal by table and Newton step, bit for bit against the model | `trk_predict_*`, `trk_scene` |
| Gate, nearest picks, claims with confirmed tracks first, up to three rounds | `trk_assoc_*`, `trk_scene` |
| Hit history, M-of-N confirmation, deletion on misses, covariance limit, determinant and unreachable confirmation; strongest-first births and 32-bit IDs | `trk_full_table`, `trk_tr3_id_wrap`, `trk_tr4_clutter`, `trk_sat_limits` |
| Velocity innovation wrapped through the span, velocity state unwrapped | `trk_tr2_span` |
| `ABORT` in each phase, `TRACK_CLEAR`, gaps above `GAP_LIMIT`, reset in mid-job, APB transfers that meet a reset | `trk_abort`, `trk_clear`, `trk_tr5_gap`, `trk_reset`, `trk_reset_apb` |
| Requests that meet in one cycle (`PUSH`, `ABORT`, W1C, counter reads, `COUNT_CLEAR`, configuration writes), swept across the job's port events, and the test enable | `trk_simul_irq`, `trk_simul_start`, `trk_simul_abort`, `trk_test_en` |

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Job of 1,024 entries against 64 live tracks, random memory latency (20 to 180 clocks) and backpressure | within 175,000 clocks of leaving the queue | 57,185 clocks (two association rounds) | `make run-trk_list1024` |
| Association of 64 tracks and 1,024 measurements, every track on one spot (three full rounds) | part of the job budget above | 97,354 clocks | `make run-trk_assoc_full` |
| Prediction of 64 live tracks | part of the job budget above | 2,385 clocks | `make run-trk_predict_rate` |
| Track list words against the transaction-level model | every word equal | equal in every job of the suite | `make test` |
| Scene of 500 jobs with ten targets, clutter, three changes of `M` and a gap: target sightings covered by a confirmed track, and confirmed tracks away from every target | none in the specification; the test asks at least 98% and at most 1% | 2,853 of 2,873 (99.3%), and 0 of 3,425 | `make run-trk_scene` |
| Slow targets at `M` = 128, 256 and 512 for 2,000 jobs at the reset registers | no miss | no miss | `make run-trk_tr1_slow` |
| Model against a double-precision Kalman filter on the model's own assignments | within the accuracy table of the specification | met on 45,048 track states of three scenes (the model's scene, one of 2,000 jobs and one of 300 jobs with `M` stepping through 512, 128 and 256): largest error 0.010 of its bound for `r`, 0.031 for `v`, 0.002 for `p_rr`, 0.001 for `p_rv` and 0.016 for `p_vv` | `make run-trk_model_accuracy` |
| Mutation rows M072 to M101, drawn across the tracker's units with the same script | each killed, proved equivalent with eqy or one of at most two waivers | 28 killed (M073, M074 and M088 by the test they moved to), M079 and M093 waived | `make mutants MUTANTS="M072 ... M101"` |
| Line and branch coverage of the tracker, cover points of its test plan | at least 90%, every point hit | lines 2,735 of 2,754 (99.3%), branches 1,913 of 1,927 (99.3%), 63 of 63 points | `make coverage` (in the last `.ci/run`) |

The chain test runs Lhotse-ISAC on the three-target scene at 20 dB SNR for
16 frames of 128 symbols with the detector on. The targets move at -160,
-200 and +230 m/s, so each range changes by 2.3 to 3.2 bins over the run.
Each detection list is copied to the tracker's memory when its final header
is written, and one job is pushed for it. The test checks every list against
the detector model, every track list word against the tracker model, and the
confirmed tracks against the scene at each list's time stamp. With
`TAU_SCALE` of the wrong sign (`+tau_scale_flip`) it fails, with tracks
coasting away from their targets. It runs outside CI (about 80 CPU-seconds
after the build):

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lhotse-ISAC lists into the tracker, three moving targets, 16 frames at `M` = 128 | every target has one confirmed track within 0.6 bin and 2.5 units from its confirmation on, with one ID, no other confirmed track, every track list word equal to the model | every target confirmed on the third list and kept its ID, errors up to 0.212 bin and 1.22 units, no other confirmed track, 1,088 of 1,088 words equal | `make chain-trk` |

Closure figures of the tracker:

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Setup slack at 307.2 MHz, slow corner, before placement | no negative slack | +781.5 ps (the abort path from APB into the writer), ICG enable +2,511.1 ps, 182,643 cells, 57 RAM macros | `make synth SYNTH_TOP=lh_trk` |
| Proofs: job queue, one measurement per track and one track per measurement, table written only in the commit, distinct live IDs, fetch and writer progress bounds | every proof passes and its cover run reaches its target | 6 of 6 unbounded, 6 of 6 covers reached | `make formal` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at either corner | see the layout results below | `make pnr` |

The tracker is above 40,000 cells, so it is laid out unit by unit.

## Running

The flow needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and
eqy, Python 3 with NumPy, and GNU make. `.ci/run` installs what Debian or
PyPI provide and then runs the test command:

```
make ci
```

which runs `make lint` and `make elab`, then `make test` with `make formal`
beside it, then the coverage report on the suite's own data, then `make
mutants`. CI fails if any of them fails, the coverage report included. Each
step leaves its wall and CPU time in `build/<step>.time`, and `make test`
prints the CPU time of its builds and runs, the largest first.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build and on the estimator and the tracker, waivers in `rtl/lint_waivers.vlt` with their reasons |
| `make elab` | Yosys `read_slang` on the whole design; fails on a latch outside the clock gate, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit and top-level test, fixed seeds, random initial state, assertions on |
| `make run-<test>` | one test; logs in `build/results/` |
| `make formal` | SymbiYosys proofs of the master port, the frame contexts, control's abort and run enable and the buffer ownership rules, of the estimator's result order, read pairing, job queue and progress bounds, and of the tracker's job queue, assignments, commit, IDs and progress bounds, with their cover runs, in `dv/formal/` |
| `make coverage` | `make test`, then line, branch and cover-point figures of each block (Lhotse-ISAC, the estimator and the tracker) against 90%, the shared wrappers on a line of their own, exclusions in `dv/coverage_exclusions.txt`, data of listed failing tests left out (`make coverage-report` reads the data of an earlier `make test`) |
| `make mutants` | the one-line faults of `dv/mutants.tsv` against their tests (killed, proved equivalent with eqy, or waived in `dv/mutants_waived.txt`), `MUTANTS="M016 M021"` for some rows only. Rows that left the table are listed in `dv/mutants_retired.txt` |
| `make synth` | synthesis and setup timing at the slow corner of the default build, the estimator and the tracker, three at a time, each log printed when all have ended (`SYNTH_TOP=lh_aoa` for one block), by hand (about an hour) |
| `make pnr` | layout of every unit of the three blocks in runs within 40,000 cells, except the detector core's own logic, a larger unit as its own logic with its large children cut out plus one run of each distinct child (the list in `syn/pnr_units.mk`, or `LH_UNIT="<unit>[.<instance path>][:P=V,...][/<child>+...] ..."`), `PNR_JOBS` runs at a time up to global route and one at a time through detailed route, each checked by `syn/pnr_check.py`, by hand (9 minutes to nearly three hours a run so far) |
| `make chain-trk` | the chain test of Lhotse-ISAC feeding the tracker on moving targets, outside CI (about 8 CPU-minutes with the build) |
| `make chain-aoa` | the chain test of four Lhotse-ISAC blocks feeding the estimator, outside CI (about 22 CPU-minutes, nearly all of it the build) |
| `make gate-reset`, `make gate-test` | the netlist of `make synth` from X through reset in Icarus, and one top-level test on the netlist in Verilator (`GATE_TOP=lh_aoa` or `lh_trk` for the other blocks), by hand |

The three shipped builds are the default (detector and map export), `CFAR_EN = 0`
and `MAP_EXPORT_EN = 0`. Every block is well over 40,000 cells after
synthesis, so `make pnr` lays them out unit by unit: a unit within 40,000
cells is one run, and a larger one is laid out as its own logic with its
large children cut out, plus one run of each distinct child taken from inside
it (`doc/layout.rst`).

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
| Last sample to list header, M = 512, continuous input, channel map on, random memory latency and backpressure | within 2.5 ms | 1.744 ms over two frames | `make run-top_scene_m512` |
| The same with slow memory (latency 100 to 400 clocks, AW and AR ready 30%, W ready 40%, R and B offered 40% of the cycles) | within 2.5 ms, no symbol dropped | 1.864 ms, 0 dropped over two frames | `make run-top_latency_m512` |
| Channel map cells against the double-precision model | within the bound of the specification | 0 of 131,072 (M = 128) and 524,288 (M = 512) cells a frame outside it | `make run-top_scene_m128`, `make run-top_scene_m512` |
| Last sample to list header, M = 128 | within 2.5 ms | 0.450 ms | `make run-top_scene_m128` |
| Three-target scene, detection list | the three targets at their exact bins and nothing else | exact, cell average and ordered statistic, M = 128 and 512 | `make run-top_cfar_ca_m128`, `run-top_cfar_os_m128`, `run-top_cfar_ca_m512`, `run-top_cfar_os_m512` |
| More detections than `DET_CAP` | exactly `DET_CAP` entries, `OVERFLOW` and its interrupt | as required (40 of 3,505) | `make run-top_cfar_cap` |
| Engine accuracy, random full-scale blocks | none stated | 67.8 dB signal to quantisation noise | `make run-xform_engine` |

The list latency of the tests is measured at the ports, from the last sample
of the frame accepted on all four channels to the write response of the
final list header. The ``LATENCY_*`` registers count as the specification
states.

### Channel map export

With `FRAME_CFG.CHAN_EN`, the map export also writes each frame's channel
map: the Doppler spectrum of every channel before the magnitude, as 32-bit
block floating point cells (12-bit I and Q, 8-bit exponent). Every header
(map, channel map and list) carries the frame's 64-bit time stamp from
`i_time`. The channel map is built only with `MAP_EXPORT_EN`.

The memory load follows from the cell format, as the specification states it
(Lhotse-ISAC interface specification, Channel map region). It is not a
measured figure.

| Memory load of the channel map | Value |
| --- | --- |
| Peak, while the Doppler engine runs | 0.25 beat per clock, 1.2 GB/s at 307.2 MHz (four times the map) |
| Average over a 512-symbol frame | 2 MB per frame, about 0.15 beat per clock |

The reorder buffers and the write path are sized for the peak. The buffers
sit on four register-file macros, one 256 x 32 array per lane that holds both
buffers, which took the map export from 159,019 cells and 34,664 flops to
10,562 cells and 1,653 flops (`make synth SYNTH_TOP=lh_mapx`). The unit test
`make run-mapx_chan_m512` took 1,048,576 channel map values of two 512-symbol
frames in 1,049,468 clocks (one value per clock) beside the map, with a fast
memory. The scene and latency tests of the table above run with the channel
map on and check every cell and header.

Sign-off figures:

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unit and top-level tests, all three blocks | every test passes | 313 of 313 in the last `.ci/run`, no listed known failure | `make test` |
| Line and branch coverage of each block, less listed exclusions | at least 90% each | Lhotse-ISAC lines 4,262 of 4,262 (100.0%), branches 2,495 of 2,499 (99.8%); the estimator lines 2,029 of 2,036 (99.7%), branches 1,517 of 1,524 (99.5%); the tracker lines 2,735 of 2,754 (99.3%), branches 1,913 of 1,927 (99.3%); the shared files 89 of 89 and 40 of 40, in the last `.ci/run` | `make coverage` (in CI as `make coverage-report` after `make test`) |
| Cover points of the Lhotse-ISAC test plan | every point hit | 31 of 31 | `make coverage` |
| Cover points of the estimator's test plan | every point hit | 31 of 31 | `make coverage` |
| Cover points of the tracker's test plan | every point hit | 63 of 63 | `make coverage` |
| Proofs and cover runs | every proof passes, depth stated if bounded, every cover reached | 31 of 31: 23 proofs, all unbounded (k-induction or pdr), 6 of them the estimator's and 6 the tracker's, and 8 cover runs | `make formal` |
| Mutation rows, all three blocks | each killed, proved equivalent or at most two waivers a block | 93 rows: 82 killed, 6 proved equivalent with eqy, 5 waived (M003, M018, M043, M079, M093) | `make mutants` (in the last `.ci/run`) |
| Setup slack at 307.2 MHz, slow corner, before placement, all three blocks | no negative slack | Lhotse-ISAC +1,092.8 ps (649,907 cells), the estimator +1,389.5 ps (154,710), the tracker +781.5 ps (182,643) | `make synth` |
| Setup slack of Lhotse-ISAC with its units kept | no negative slack | +1,168.9 ps, ICG enable +2,510.4 ps, 662,575 cells, 399 RAM macros | `make synth SYNTH_TOP=lh_isac SYNTH_KEEP_UNITS=1` |
| Layout of every unit of the three blocks, 59 runs | every net routed, no DRC violation, no negative setup or hold slack at either corner | not passed: 4 runs pass on the current settings (among them `lh_ingest`), `lh_trk_update/lh_trk_birth` misses hold by 0.16 ps at BC, 13 runs passed on the earlier grid and 2 on earlier settings (the estimator's fetch unit on earlier rows, the detector's own logic before its clock gate was kept in the run) and were not run again, 39 not yet laid out (see the layout results and the known issues) | `make pnr` |
| Netlist from X through reset | every control output known | pass on the netlist of the current RTL, 36 output checks and 10 register reads | `make gate-reset` |
| Estimator netlist from X through reset | every control output known, register reads at their reset values | pass on the netlist of the release RTL, 52 output checks and 12 register reads | `make gate-reset GATE_TOP=lh_aoa` |
| One top-level test on the netlist | `top_cfar_ca_m128` passes | not completed (see the known issues) | `make gate-test` |
| One estimator test on its netlist | `aoa_errors` passes | pass on the netlist of the release RTL | `make gate-test GATE_TOP=lh_aoa` |
| Tracker netlist from X through reset | every control output known, register reads at their reset values | pass on the netlist of the release RTL, 68 output checks and 30 register reads | `make gate-reset GATE_TOP=lh_trk` |
| One tracker test on its netlist | `trk_errors` passes | pass on the netlist of the release RTL | `make gate-test GATE_TOP=lh_trk` |

A `.ci/run` on a fresh clone with an empty HOME and a cold compiler
cache, on 2 cores of a 2.0 GHz Xeon, took 77.1 minutes and 168.6 CPU-minutes
over its steps: `make test` 120.4 (builds 50.3, simulations 64.6, the rest
mostly the Python checks after them, 60.8 minutes wall), `make formal` 17.5
(31 runs beside the suite), `make mutants` 30.1 (93 rows), and lint,
elaboration and the coverage report under a minute together. That is within
the 180 CPU-minutes that let it finish on 2 cores inside the two-hour limit.
The last run, on all 8 cores of the same machine, took 22.9 minutes and
177.9 CPU-minutes over its steps. The mutation copies build from the
compiler cache of the suite, which needs ccache's sloppiness options for the
precompiled header and a fixed number of output files (`--output-groups 8`).
The top-level testbench compiles each task as a function of its
own instead of inlining it at every call, which took one build of `tb_isac`
from 48 to about 13 CPU-minutes and made its runs eight to ten times faster.
Builds whose tests take little CPU time compile the model at `-O0` instead of
Verilator's `-Os`, set as `<top>_OPT_FAST` in their `test.mk`. These are the
control, reference divider, CFAR list, AXI master, RAM macro and estimator
testbenches, and the top-level builds without the detector or without the map
export, which run one test each. Most of these unit testbenches inline their
whole test selection into one coroutine of 30,000 to 90,000 lines of C++,
which gcc takes minutes to optimize. At `-O0` their tests run two to five
times slower and the two top-level tests about seven times slower, which costs
far less than the optimization did.
The synthesis and gate-level figures of all three blocks are from the
release RTL.

### Layout

Runs of `make pnr`, each checked by `syn/pnr_check.py`. The first five are
on the current settings, and the last two were laid out on earlier settings,
as their rows say, and not run again. Setup slack is at WC, hold slack the
worst over both corners with its corner. The full list of runs and the
earlier layouts are in `doc/layout.rst`.

| Run | Cells after synthesis | Setup slack | Hold slack | Router DRC | Run time, peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- |
| `lh_ingest` | 24,743 | +1,037.10 ps | +22.46 ps (BC) | 0 | 70.7 min, 18.8 GB | pass |
| `lh_aoa_peak` | 22,094 | +1,324.35 ps | +14.78 ps (WC) | 0 | 49.4 min, 8.5 GB | pass |
| `lh_trk_assoc/lh_trk_gate` | 25,989 | +1,377.26 ps | +20.77 ps (BC) | 0 | 78.3 min, 12.7 GB | pass |
| `lh_trk_update/lh_trk_birth` | 29,963 | +1,172.03 ps | -0.16 ps (BC), 2 endpoints | 0 | 77.7 min, 12.9 GB | hold missed |
| `lh_cfar.u_core.g_fix[0].u_fix` | 727 | +1,176.43 ps | +81.55 ps (BC) | 0 | 5.1 min, 0.9 GB | pass |
| `lh_cfar/lh_cfar_core`, before its clock gate was kept in the run | 17,120 | +1,340.62 ps | +8.92 ps (WC) | 0 | 36.3 min, 7.0 GB | pass |
| `lh_aoa_fetch`, rows at 3 um and 2 um macro regions | 18,767 | +1,726.15 ps | +30.59 ps (BC) | 0 | 68.0 min, 6.3 GB | pass |
