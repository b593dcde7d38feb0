# Gunnel-GNSS baseband

Gunnel-GNSS is a dual-band GNSS baseband subsystem in SystemVerilog. It takes
4-bit complex samples from an L1 and an L5 front end, removes pulses and tones,
decimates them, searches a 20 ms L1 snapshot with a 128-lane serial-parallel
correlator and an FFT Doppler search, verifies the best peak and hands it to
one of 48 L1 C/A or 24 L5 tracking channels. A shared loop engine closes the
carrier and code loops. The host sees AXI4-Lite registers and an AXI4 master
that writes result, measurement and correlation records into rings.

This is release 1.1, which corrects release 1.0. A hand-off now pulls the
carrier in from a Doppler bin's edge down to 33 dB-Hz, the third PLL
integrator holds whenever it could wind up, L5 channels reset to gains of
their own, and the DC loop no longer follows blanked pulses. The confirmation
window and the search threshold reset to usable values, the open reset cases
are decided, and the FIFO's order is proved at four entries. No data
corruption or hang is known, and every figure below was measured on this RTL
unless it says otherwise. What still misses a target or a sign-off check is
listed, with its best figure, under Known issues.

```
 L1 4b I/Q --+                      +-- imit L1 -- dec L1 --+-- 4.092 Msps ----------+
             +-- fe (async FIFO) ---+                       +-- 2.046 Msps -- snapshot
 L5 4b I/Q --+   AGC words out      +-- imit L5 -- dec L5 ----- 20.46 Msps ------+   |
                                                                                  v   v
   snapshot RAM - acq lanes - corner turn - dfft - NC RAM - det --hand-off--> loop  trk <-- code
                                                             |                  |  ^    | dumps
                                                  job control <---- time <------+  +----+
                                                                     |  AXI4-Lite, IRQ
                                                                     +- AXI4 master (records)
```

## Features

Each item below is built and has tests that pass today (see `doc/verification.rst`).

- Front end: two 4-bit complex ports, one asynchronous FIFO with a whole-FIFO
  reset and a samples-lost marker, rounded DC removal that holds on blanked
  samples, input histograms that skip
  blanked samples (or take all samples when a window is mostly blanked), AGC
  words carried whole to the sample clock, stuck and saturated ADC bit flags.
- Interference mitigation per band: a pulse blanker with threshold and
  hold-off, and two cascaded adaptive complex notches with LMS-tracked centres
  that report frequency and depth, sharing four multipliers per notch.
- Decimation to 4.092 and 2.046 Msps (L1) and 20.46 Msps (L5), 3-bit
  requantizers with level loops, and the 20 ms snapshot writer with parity.
- Code generation: programmable LFSR pairs of up to 14 stages and a
  4,096-word code memory, a fixed-latency chip service for tracking and the
  code loader for acquisition.
- Acquisition: NUM_LANES correlator lanes with background replica preload,
  66-sample partials, a banked double-buffered corner turn, a 64-point
  radix-2^2 FFT at four points per cycle, saturating non-coherent accumulation
  up to 64 ms (passes past 20 ms run on fresh captures), maximum selection
  with a four-peak list, CFAR threshold from the measured floor, A-of-B
  verification, re-dwell, drift correction of long searches, and hand-off.
- Tracking: a scheduler that serves every enabled channel once per sample
  pair, carrier and code NCOs, seven taps with chip-edge weighting, 1 ms dumps
  into a FIFO of one dump per channel, commits at the code epoch with
  generation tags, cancel, and an atomic measurement latch that abandons an
  epoch whose pair a full ring refused.
- Loop engine: a microcoded fixed-point engine with a third-order Costas PLL,
  a staged pull-in FLL that hands over to the PLL on lock, carrier modes that
  hold the third integrator while it could wind up, a carrier-aided DLL
  normalized by the noise-free prompt power, lock and C/N0 estimators, bit
  synchronization, slip and false-lock checks, per-tap alpha trackers,
  hand-off, L1-to-L5 seeding, and reset gains for each band.
- Host interface: AXI4-Lite registers with shadowed channel programming in two
  commit groups, every refusal cause, held code-memory writes, a job queue of
  JOB_DEPTH entries with a core-clock bound on its waits, PPS,
  time marks, interrupts, and an AXI4 master writing three rings of 64-byte
  records.

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | The RTL, one folder per unit, with `.f` file lists (`rtl/gnl.f` is the whole design) |
| include/ | `gnl_regs.h`, the register header for software |
| doc/ | Architecture, interface specification, unit specifications, review table, verification plan and results |
| dv/ | Testbenches, the NumPy reference model, statistics and mutant scripts |
| formal/ | SymbiYosys proofs |
| syn/ | Timing constraints and the layout configuration |
| tools/ | Everything that names the synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Builds

The default build is the full part (`NUM_LANES = 128`, 48 L1 and 24 L5
channels, `EN_L5 = 1`, `EN_MPMON = 1`). The L1-only part sets `EN_L5 = 0` and
`EN_MPMON = 0`. Lint, elaboration and the tests run on both.

## Running

The tests need Verilator 5, slang, Python 3 with NumPy and SciPy, SymbiYosys
for `make formal`, and the synthesis tool for `make elab`. The testbench
builds go through ccache where it is installed. `.ci/run` installs the Python
packages and ccache and runs the CI set.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Every unit and top-level test and the statistical and tracking trials (`python3 dv/bin/run_tests.py`). Tests outside the trials run with coverage counters |
| `make test-NAME` | One test, by its name in a `tests.txt` |
| `make test-long` | The two seeded L5 top-level tests, over an hour of CPU each, which `make test` leaves out |
| `make elab` | Structural check of both builds for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line, branch and cover-point coverage of the last `make test` (it runs `make test` first if there is none) |
| `make formal` | The SymbiYosys proofs at 4 lanes, 3 channels and 31-chip codes |
| `make mutants` | The mutant table against its tests |
| `make test-sim2` | The unit and top-level testbenches in the second simulator, four-state |
| `make synth` | Full-size synthesis at the ASAP7 slow corner |
| `make pnr` | Layout of the reduced build (32 lanes, 6 L1 and 2 L5 channels), unit by unit |

The test command is `make test`. `.ci/run` runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants` and prints a
closing line of passes and failures, and sizes itself to the cores it has.
One run on a fresh clone took 2,053 s on 8 cores with other work on the same
machine, and passed 220 checks with none failing (`doc/verification.rst`,
CI).

## Measured results

Each figure names the make target and test that measured it. The details are
in `doc/results.rst`, `doc/results_tracking.rst`, `doc/implementation.rst`,
`doc/formal.rst` and `doc/verification.rst`.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Detection at 40 dB-Hz, 1 ms coherent, 10 ms NC, ±10 kHz | at least 90% of 100 trials | 100 of 100, no wrong peak verified | `make test` (`stats_acq_detect`) |
| Per-cell crossing rate on noise, NC = 1, 261,888 cells | within 25% of exp(-R/2σ²) | 0.01107 against 0.01111 (ratio 0.996) | `make test` (`stats_acq_crossing`) |
| Detection at 42 dB-Hz with a tone 30 dB above the noise, 100 trials | at least 90% | 99 of 100, no wrong peak verified | `make test` (`stats_acq_tone`) |
| Detection at 42 dB-Hz with 10%-duty pulses, 100 trials | at least 90% | 100 of 100, no wrong peak verified | `make test` (`stats_acq_pulse`) |
| Core cycles per PRN, full-range 10 ms search, 128 lanes | at most 390,000 | 353,913 (one peak verified), 375,760 (absent PRN, two peaks verified) | `make test` (`stats_acq_cycles`) |
| Tracking at 30 dB-Hz, 20 Hz/s ramp, 12 runs of 300 ms after 500 ms of settling, reset loop configuration | no slip, RMS code error at most 0.05 chip and 1.5 times textbook | 0 slips in 12 runs, RMS code error 0.0467 chip, 1.16 times textbook at the measured 1.084 Hz | `make test` (`track_30dbhz_fll`, `track_30dbhz`) |
| Lock from a hand-off 242 Hz and 100 Hz off, 20 runs each, 20 Hz/s ramp | lock within 1.2 s at 35 dB-Hz and 1.5 s at 33 dB-Hz, held for 1 s (loop specification) | 20 of 20 in each case, worst 960 and 760 ms at 35 dB-Hz, 760 and 1,020 ms at 33 dB-Hz | `make test` (`loop_pullin_35_242`, `_35_100`, `_33_242`, `_33_100`) |
| Relock after a 500 ms signal loss at 35 dB-Hz, 8 runs | within 0.3 s, integrators held as specified | 40 to 120 ms, every gap dump as the state table gives | `make test` (`loop_outage_35`) |
| Loop engine cycles per update | 6,800 available | 554 mean, 837 worst | `make test` (`loop_track`) |
| DLL noise bandwidth, programmed 1.006 Hz | within 25% | 1.084, 1.155 and 1.029 Hz at 30, 35 and 45 dB-Hz | `make test` (`loop_bn_30`, `loop_bn_35`, `loop_bn_45`) |
| False verification of a noise-only peak, two of three 3 ms tests at alpha 2.5 | the closed form of the detection specification, 1.214e-3 | 1.203e-3 over 4,190,208 peaks (ratio 0.990); with 10%-duty pulses 0 of 8 peaks and no cell steady over 19 ms beyond noise | `make test` (`stats_acq_false_verify`, `stats_acq_false_pulse`) |
| Tracking at the shipped sizes, 72 (48) channels at the product rate | no overrun, no lost dump | records bit-exact, no overrun, no dump lost | `make test` (`top_full_load`, `top_full_spread` and their L1-only runs) |
| Full-range search at 128 lanes with hand-off, both builds | records equal to the model | bit-exact | `make test` (`top_full_search`, `top_full_search_l1only`) |
| Line and branch coverage, default build | 90% each | lines 97.8%, branches 95.4%, 26 of 26 cover points | `make coverage` |
| Proofs at 4 lanes, 3 channels, 31-chip codes | all five proved | scheduler, epoch latch, NCO step and job queue (exactly one record, and within a bound with or without samples) proved unbounded; FIFO order proved unbounded at 4 entries with the product's clock ratio, and with free clocks outside CI (known issues) | `make formal` |
| Mutants | every one caught, at most two waived | 30 rows: 27 caught by their tests, one proved equivalent, two waived with reasons | `make mutants` |
| Full-size synthesis at 491.04 MHz, ASAP7 slow corner | no negative slack | default 340,025 cells +99 ps, L1-only 322,618 cells +43 ps | `make synth` |
| Layout at 32 lanes, unit by unit | routed, no DRC, slack at both corners, equivalent | all ten units meet all four; least setup slack 56 ps (gnl_loop, slow corner) | `make pnr`, `make pnr-table` |
| Equivalence of the full-size netlists | proved | every unit and both whole builds | `make synth-eq`, `make synth-eq-top` |
| Netlist from unknown values, and the acquisition search on gates | control outputs known, records equal | the reset check passes on this release; the search passed on the RTL of release 1.0 and was not repeated | `make gates-reset`, `make gates-acq` |

The synthesis, layout, equivalence and gate-level reset figures were
measured on the RTL of this release (`doc/implementation.rst` names the
commits). The layout build is over 40,000 cells, so `make pnr` lays
out each unit on its own from one configuration (`syn/pnr/config.mk`,
`syn/pnr/units.mk`) and the unit constraints (`syn/gnl_unit.sdc`,
`syn/gnl_fe.sdc`). The tools behind each target are listed in
`tools/README.rst`.

## Known issues

Tests that fail today stay in the suite and are listed in
`dv/known_failures.txt`, which the test runner reads so that they do not fail
CI. Everything else below is a missed target, an unbuilt part or a weakness
found by a probe or by reasoning.

| Item | Reason |
|---|---|
| Carrier slips at 30 dB-Hz | The floating-point model of the loop slips in about 9 of 10,000 runs of 800 ms (settling included) at 30 dB-Hz and 20 Hz/s (loop specification). The 12 RTL runs of `track_30dbhz_fll` show none, so "no cycle slip over 300 ms" holds to that rate and not absolutely. |
| Lock from a hand-off | Lock is claimed down to 33 dB-Hz, within 1.2 s at 35 dB-Hz and 1.5 s at 33 dB-Hz. The RTL locked in time and held lock for 1 s in 20 of 20 runs of each case (`loop_pullin_*`), but the floating-point model misses in 3 to 6 of 1,000 runs at 33 dB-Hz, so the bound holds to that rate. Nothing is claimed below 33 dB-Hz. |
| Third PLL integrator after a signal loss | A block is found weak only at its end, so the integrator still takes noise for the 20 to 40 ms before the first weak block, and in later noise blocks that are not weak while the mode is still lock. Over a 500 ms gap at 35 dB-Hz it moved by 0.9 to 11.4 Hz/s (`loop_outage_35`, eight runs), and relock took 40 to 120 ms. A stricter weak level removed it but tripled the model's slip rate at 30 dB-Hz, so it was not taken. |
| DLL pull-in | The discriminator is normalized by the prompt power at the current error, so far from the peak the gain grows. From 0.3 chip at 45 dB-Hz the error after 100 ms is 0.15 chip against 0.20 for a first-order loop at 1.006 Hz (`track_dll_pullin` fails; the model agrees). At the tracking point the bandwidth is as programmed (`loop_bn_*`). |
| Loop normalization | The loops assume the requantizer's nominal noise level (7.87% of values in the outer levels). Blanking, or a level loop away from its target, changes the loop gains. |
| Seeded L5 start half a chip late | The seed counts L5 samples from the L1 dump's SC, which is 2 mod 4 when the L1 epoch splits a pair, so the L5 channel then starts on the next pair, half an L5 chip late, in about half of all seeds. The DLL pulls it in (0.476 chip to 0.263 in 76 ms at the L5 reset gains, to 0.116 at 195 ms in the model), but `top_track_seed_defaults` fails its check that the channel tracks the peak. The design and the model agree on every dump, the fault is in the seed arithmetic of the loop specification, and the fix (count from the pair at or before the L1 dump) is not made. `top_track_seed`, whose seed fell on a pair, passes. |
| Seeded L5 tests outside CI | The two top-level seeding tests simulate about a second of samples and take over 3,000 CPU s each, so `make test` leaves them to `make test-long` and CI does not run them. They ran once each on this release. |
| FIFO proof with free clocks | The FIFO's order is proved with no step limit at 4 entries under the product's clock ratio, and with both clocks free only outside CI (`FORMAL_EXTRA=1`, 263 to 444 CPU s). In CI the free-clock tasks are bounded to 26 steps (27 with late synchronizer samples), short of a pointer wrap. That 4 entries stand for the 16 of gnl_fe is an argument (`doc/formal.rst`), not a proof, and the skew model takes the write side's sample of the read pointer as new or one edge late as a whole. Simulation covers the 16-entry FIFO (`fsva_fifo_*`, `lib_fifo_*`). |
| DC loop settings | The DC loop is a first-order high-pass whose corner is 407 kHz at `dc_shift` = 4, which costs a C/A cell about 5.4 dB. The front-end specification recommends 10 or more, and the reset value 0 leaves the loop off. With the blanker enabled before the loop has settled, a large offset can keep every sample blanked and the estimate at zero, so software must enable the blanker after the loop has settled. |
| Listed-bin verification | A verification test reads only the listed cell, so a peak split between code bins can be verified on its weaker side, which costs 2.5 to 6 dB in the worst case (detection specification, Signal loss in the tests). |
| False verification | At the reset threshold of 2.5 a noise-only peak passes two of three tests with a probability of 1.21e-3 (1.20e-3 measured, `stats_acq_false_verify`), about 2.4e-3 for an absent PRN with two peaks tried. Such a hand-off cannot lock, so the confirmation window turns it into a false alarm after up to 2 s. |
| Second simulator | `make test-sim2` was not run on release 1.1. On release 1.0 every testbench outside the trials passed there (165 tests), with `loop_fll_pullin` then a known failure. Every top-level test warns once per clock at the first edge that a unique case of gnl_async_fifo matched no item while its synchronized resets are still unknown. `make test-sim2` is not part of CI. |
| CI on two cores | Two runs of `.ci/run` pinned to two cores of this machine, with other work on every core, were stopped before they ended (after 77 and 35 minutes), so whether CI fits its two hours on a two-core machine is not shown. The last 8-core run spent 1,475 CPU s on builds, 10,225 on tests and 833 on proofs, measured with every core loaded. Spread over two cores that is at least 1.7 hours before the mutants, close to the limit, so a two-core machine may not finish CI in time. |
| Implementation figures | No unit is laid out at full size, and fakeregfile_128x64 is shown to route with the column placement only on the wrapper alone. The L1-only and layout-size netlists are not simulated, and no netlist is simulated with timing. `make gates-acq` ran whole on the RTL of release 1.0 (120 minutes, records equal) and was not repeated on release 1.1. It is not in CI. |
| Saturated dwells | A lane with several saturated cells offers the lowest Doppler bin among them, and the floor is low by what the saturated cells lost, so a saturated dwell can verify the wrong Doppler bin (`det_model_saturated`). |
| Held code-memory writes at the top | Only `top_full_load` fills the code memory's write buffer at the top level (a 38-cycle hold). The unit tests reach the stated 124-cycle worst case. |
| Decimation filter | Integrate and dump loses 3.9 dB at the edge of the C/A main lobe in the 2.046 Msps stream. |
| Sample-path residues | After the DC fix the requantizer's own offset leaves a DC line about 26 dB below the noise (model figure). The notch centre is read to the top 16 bits of its word (624 Hz steps), so in some tone trials the tone left behind reaches 18 dB below the in-band noise. Neither cost a detection in the 100 tone trials. |
