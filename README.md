# Gunnel-GNSS baseband

Gunnel-GNSS is a dual-band GNSS baseband subsystem in SystemVerilog. It takes
4-bit complex samples from an L1 and an L5 front end, removes pulses and tones,
decimates them, searches a 20 ms L1 snapshot with a 128-lane serial-parallel
correlator and an FFT Doppler search, verifies the best peak and hands it to
one of 48 L1 or 24 L5 tracking channels. An L1 channel tracks GPS C/A, or
Galileo E1-B or E1-C when the host starts it so. A shared loop engine closes
the carrier and code loops. The host sees AXI4-Lite registers and an AXI4 master
that writes result, measurement and correlation records into rings.

This is release 1.4, which corrects the search window of an acquisition job.
Every `start_bin` that `JOB_BINS` can hold is taken modulo 2,046, a
`bin_count` of 2,046 or more searches every code bin once, and a job over no
bins ends ACQ_NOT_FOUND without testing a peak.

Release 1.3 corrected release 1.2. A channel that the host
starts while the loop engine is still sweeping its state after a core reset
starts from cleared loop state, a search window whose last pass wraps past
bin 2,045 evaluates its wrapped bins, and every path between the core and
sample clocks is bounded in synthesis and layout, with its slack reported at
both corners by the layout sign-off. The interface, tracking and code
generation specifications state the order of the command checks, the seed
refusals and the reset values of each build.

Release 1.2 added Galileo E1 open-service tracking to the default build. Any
L1 channel can track the E1-B data or E1-C pilot signal against a BOC(1,1)
replica, with the secondary code searched and wiped off on E1-C and a
bump-jump counter that moves a channel locked on a side peak by half a chip.
E1 symbol timing follows the dumps' quarter index, so after a dump that the
tracking FIFO drops the secondary-code search still completes, one block
later at most. The L1-only part refuses E1.

No data corruption or hang is known. Each figure below names the make target
that measured it, and a figure not measured on the RTL of this release says
so. What still misses a target or a sign-off check is listed, with its best
figure, under Known issues.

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
  blanked samples (when a window is mostly blanked, the histogram takes all of
  its samples and the DC loop all samples of the next window), AGC
  words carried whole to the sample clock, stuck and saturated ADC bit flags.
- Interference mitigation per band: a pulse blanker with threshold and
  hold-off, and two cascaded adaptive complex notches with LMS-tracked centres
  that report frequency and depth, sharing four multipliers per notch.
- Decimation to 4.092 and 2.046 Msps (L1) and 20.46 Msps (L5), 3-bit
  requantizers with level loops, and the 20 ms snapshot writer with parity.
- Code generation: programmable LFSR pairs of up to 14 stages and a
  4,096-word code memory that also holds stored 4,092-chip E1 codes, a fixed-latency chip service for tracking and the
  code loader for acquisition.
- Acquisition: NUM_LANES correlator lanes with background replica preload,
  66-sample partials, a banked double-buffered corner turn, a 64-point
  radix-2^2 FFT at four points per cycle, saturating non-coherent accumulation
  up to 64 ms (passes past 20 ms run on fresh captures), maximum selection
  with a four-peak list, CFAR threshold from the measured floor, A-of-B
  verification, re-dwell, drift correction of long searches, and hand-off.
- Tracking: a scheduler that serves every enabled channel once per sample
  pair, carrier and code NCOs, seven taps with chip-edge weighting, 1 ms dumps
  into a FIFO of one dump per channel, commits at the next dump boundary with
  generation tags, cancel, and an atomic measurement latch that abandons an
  epoch whose pair a full ring refused.
- Loop engine: a microcoded fixed-point engine with a third-order Costas PLL,
  a staged pull-in FLL that hands over to the PLL on lock, carrier modes that
  hold the third integrator while it could wind up, a carrier-aided DLL
  normalized by the noise-free prompt power, lock and C/N0 estimators, bit
  synchronization, slip and false-lock checks, per-tap alpha trackers,
  hand-off, L1-to-L5 seeding, and reset gains for each band.
- Galileo E1 (default build): E1-B and E1-C on any L1 channel from a host
  start, a sine-phased BOC(1,1) replica at half-chip resolution with
  mid-chip edges weighted like chip edges, dumps every 1,023 chips with their
  quarter index, the BOC discriminator and E1 noise constant, the E1-C
  secondary-code search and wipe-off, E1-B symbol timing, lock and C/N0 over
  20 ms blocks, and a bump-jump counter whose move request shifts the replica
  by half a chip for one interval, reported in the dump and counted in the
  status and records. The refusals of the interface specification keep E1
  off the L5 channels, off the L1-only part and away from seeds and
  hand-offs.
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
`EN_MPMON = 0`, and it refuses every E1 start and commit. Lint,
elaboration and the tests run on both.

## Running

The tests need Verilator 5, the second simulator, slang, Python 3 with NumPy
and SciPy, SymbiYosys for `make formal`, and the synthesis tool for `make
elab`. The testbench
builds go through ccache where it is installed. `.ci/run` installs the Python
packages and ccache and runs the CI set.

| Command | What it does |
|---|---|
| `make lint` | Checks that the loop engine's micro-operation table matches its assembler source, then runs Verilator `-Wall` and slang on both builds |
| `make ucode` | Assembles `rtl/loop/gnl_loop_ucode.uasm` into the micro-operation table and its entry points (`dv/bin/gen_ucode.py`) |
| `make test` | Every unit and top-level test and the statistical and tracking trials (`python3 dv/bin/run_tests.py`). Tests outside the trials run with coverage counters, except a few long ones, of which the top-level tests without counters run on the second simulator (`sim=second` in their `tests.txt` line, see `tools/README.rst`). A passed test keeps only its logs and counters |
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
A fresh-clone run of `.ci/run` on commit 4782243, pinned to two cores of the
8-core machine, passed 337 checks with none failing in 66 minutes, with a
build folder of 1.6 GB at its end. Its tests are those of this release, and
its RTL lacks only the carry-select total of the detection unit's drift
multiplier (`doc/verification.rst`, CI).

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
| E1 channels at the top level, one C/A, one E1-B and one E1-C at the true phase for 150 ms | every dump and update bit for bit, past secondary-code sync | bit-exact, no move, every epoch within 0.1 chip, the E1-C secondary chip right once known | `make test` (`top_track_e1`) |
| E1 tracking at 30 dB-Hz, 20 Hz/s ramp, 12 runs of 300 ms after 500 ms, E1 configuration of the loop specification | no slip, RMS code error within 1.5 times the BOC(1,1) textbook | 1 slip in 12 runs (known issue); RMS code error 0.0179 chip, 0.87 times textbook at the measured 1.029 Hz; no code slip or move | `make test` (`track_e1_30dbhz`) |
| E1 DLL noise bandwidth, programmed 1.007 Hz at ±64/256 | within 25% | 1.038, 1.003 and 0.991 Hz at 30, 35 and 45 dB-Hz | `make test` (`loop_e1_bn_30`, `_35`, `_45`) |
| E1 start on either side peak at 35 dB-Hz, 20 runs, ±26/256 | on the main peak within the escape time of 10 locked blocks | every run asked at its sixth locked block end and moved | `make test` (`loop_e1_escape`) |
| Bump-jump counter up-probability per locked block, ±26/256 | within the binomial 99.9% interval of 0.126 (main peak, 30 dB-Hz) and 0.997 (side peak, 35 dB-Hz) | 0.127 (635 of 4,983) and 0.994 (1,016 of 1,022) | `make test` (`loop_e1_bump_main30`, `loop_e1_bump_side35`) |
| E1 carrier slips on the loop model, 480 runs of 800 ms at 30 dB-Hz | within the binomial 99.9% interval of the stated 0.42% | 1 of 480 | `make test` (`loop_e1_slip_30`) |
| Loop engine cycles per update at a full mix of 16 C/A, 16 E1-B, 16 E1-C and 24 L5 channels | 6,800 available | 598 mean, 976 worst | `make test` (`loop_e1_mix`) |
| E1 refusals, directed moves and hand-off at the top level, both builds | each refusal with its cause bits, moves of exactly half a chip, hand-offs always C/A | all pass | `make test` (`top_e1_refusals`, `top_e1_refusals_l1only`, `top_e1_move_cfg`, `top_e1_move_split`, `top_e1_handoff`, `top_full_load_e1`, `top_full_load_e1_l1only`) |
| Loop engine cycles per update | 6,800 available | 569 mean, 860 worst | `make test` (`loop_track`) |
| DLL noise bandwidth, programmed 1.006 Hz | within 25% | 1.084, 1.155 and 1.029 Hz at 30, 35 and 45 dB-Hz | `make test` (`loop_bn_30`, `loop_bn_35`, `loop_bn_45`) |
| False verification of a noise-only peak, two of three 3 ms tests at alpha 2.5 | the closed form of the detection specification, 1.214e-3 | 1.203e-3 over 4,190,208 peaks (ratio 0.990); with 10%-duty pulses 0 of 8 peaks and no cell steady over 19 ms beyond noise | `make test` (`stats_acq_false_verify`, `stats_acq_false_pulse`) |
| Tracking at the shipped sizes, 72 (48) channels at the product rate | no overrun, no lost dump | records bit-exact, no overrun, no dump lost | `make test` (`top_full_load`, `top_full_spread` and their L1-only runs) |
| Full-range search at 128 lanes with hand-off, both builds | records equal to the model | bit-exact | `make test` (`top_full_search`, `top_full_search_l1only`) |
| Search windows from any 15-bit start bin, over no bins and over 2,046 bins or more, at 8 and 128 lanes | records equal to the model, a raised start bin searching the window of its reduced one | bit-exact, every raised window's record equal to its first window's, every job over no bins ACQ_NOT_FOUND with empty peaks | `make test` (`top_acq_start_reduce`, `top_acq_start_reduce_wide`, `top_acq_no_bins`, `top_acq_bins_over`, `det_model_start_mod`, `det_model_no_bins`, `det_model_full_count` and their 128-lane runs) |
| Line and branch coverage, default build | 90% each | lines 98.4%, branches 97.2%, 26 of 26 cover points (fresh-clone CI run of commit 4782243) | `make coverage` |
| Proofs at 4 lanes, 3 channels, 31-chip codes, and the detection unit's passes at 8 lanes | all six proved | all 24 tasks pass in CI, 496 CPU s on two cores (seven tasks on faster engines, `doc/formal.rst`); the detection unit's search passes proved unbounded for every 15-bit start bin and bin count; scheduler, epoch latch, NCO step (E1 dump boundaries and the one-interval half-chip move included) and job queue (exactly one record, and within a bound with or without samples) proved unbounded; FIFO order proved unbounded at 4 entries with the product's clock ratio, and with free clocks outside CI (known issues) | `make formal` |
| Mutants | every one caught, at most two waived | 66 rows: 62 caught by their tests, M06 proved equivalent with eqy and M88 with a miter under the E1 code rate limit, M14 and M21 waived with reasons, in CI | `make mutants` |
| Full-size synthesis at 491.04 MHz, ASAP7 slow corner | no negative slack | default 350,787 cells +49 ps, L1-only 331,708 cells +23 ps; paths between the clocks within their bound of half a core period by 709.3 ps or more (ideal clocks) | `make synth` |
| Layout at 32 lanes, unit by unit | routed, no DRC, slack at both corners, equivalent | all ten units meet all four; least setup slack 20.2 ps (gnl_fe, slow corner), least hold slack 5.2 ps (gnl_trk, fast corner); paths between the clocks of gnl_fe within their bound by 649.8 ps (slow corner) and 844.4 ps (fast corner) | `make pnr`, `make pnr-table` |
| Equivalence of the full-size netlists | proved | every unit and both whole builds | `make synth-eq`, `make synth-eq-top` |
| Netlist from unknown values, and the acquisition search on gates | control outputs known, records equal | both pass (the search in 28 minutes on four cores, records equal to the RTL's and the model's) | `make gates-reset`, `make gates-acq` |

Every implementation figure above was measured at commit 084a0ed (`doc/implementation.rst`). The layout
build is over 40,000 cells, so `make pnr` lays out each unit on its own from
one configuration (`syn/pnr/config.mk`, `syn/pnr/units.mk`) and the unit
constraints (`syn/gnl_unit.sdc`, `syn/gnl_fe.sdc`). The tools behind each
target are listed in `tools/README.rst`.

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
| Seeded L5 tests outside CI | The two top-level seeding tests simulate about a second of samples and take over 4,000 CPU s each in Verilator, so `make test` leaves them to `make test-long` and CI does not run them. On the release 1.2 tree, before the missed-dump step of the loop engine's E1 path, both passed in `make test-long` and in the second simulator, with the seed counted from the L5 pair and start errors of +0.0517 and +0.0244 L5 chip. In CI, `loop_seed_split` seeds from both halves of a split epoch at the loop engine's own testbench. |
| FIFO proof with free clocks | The FIFO's order is proved with no step limit at 4 entries under the product's clock ratio, and with both clocks free only outside CI (`FORMAL_EXTRA=1`, 263 to 831 CPU s). In CI the free-clock tasks are bounded to 26 steps (27 with late synchronizer samples), short of a pointer wrap. That 4 entries stand for the 16 of gnl_fe is an argument (`doc/formal.rst`), not a proof, and the skew model takes the write side's sample of the read pointer as new or one edge late as a whole. Simulation covers the 16-entry FIFO (`fsva_fifo_*`, `lib_fifo_*`). |
| DC loop settings | The DC loop is a first-order high-pass whose corner is 407 kHz at `dc_shift` = 4, which costs a C/A cell about 5.4 dB. The front-end specification recommends 10 or more, and the reset value 0 leaves the loop off. An offset above the blank threshold gets every sample blanked, and the loop then takes every sample from the next histogram window on, so it recovers by itself within the bound of the front-end specification (3,193 samples at `dc_shift` = 10, windows of 1,024 and a step to code 7 against a threshold of 100). |
| DC escape at the reset window | The DC loop's escape uses the histogram window and its blanked-share limit. At their reset values (a window of one sample and a limit of 0) every blanked sample lets the next one into the loop, so with the blanker on the loop follows pulses again. Software must set `agc_win_log2` to 7 or more and `agc_blank_limit` to 128 wherever the blanker is on (front-end specification). With dc_shift 4 or 6 and pulses at an end code, the front-end specification gives no recovery bound, because the pulses' pull and the noise reach the blank threshold. |
| Listed-bin verification | A verification test reads only the listed cell, so a peak split between code bins can be verified on its weaker side, which costs 2.5 to 6 dB in the worst case (detection specification, Signal loss in the tests). |
| False verification | At the reset threshold of 2.5 a noise-only peak passes two of three tests with a probability of 1.21e-3 (1.20e-3 measured, `stats_acq_false_verify`), about 2.4e-3 for an absent PRN with two peaks tried. Such a hand-off cannot lock, so the confirmation window turns it into a false alarm after up to 2 s. |
| Second simulator | `make test-sim2` ran only in part on release 1.2: 27 tests of `dv/top`, `dv/top/long` and `dv/unit/loop` passed, among them both seeding tests and five of the eight full-size tests, before it was stopped for CI time (the tree before the missed-dump step of the loop engine). The nine top-level tests that `make test` now runs on the second simulator passed there on the final tree. On release 1.0 every testbench outside the trials passed there (165 tests). Every top-level test warns once per clock at the first edge that a unique case of gnl_async_fifo matched no item while its synchronized resets are still unknown. |
| E1 tracking at 30 dB-Hz | One of the 12 runs of `track_e1_30dbhz` slips the carrier (the E1-B run at -274 Hz), in its third run as in its second. Its code error meets the target (0.0179 chip, 0.87 times the BOC(1,1) textbook). At 30 dB-Hz an E1 prompt loses 1.5 to 1.8 dB against the replica on the 4.092 Msps stream, and a channel with little code Doppler stays for seconds at a sample grid phase that loses up to 0.8 dB more, plus the requantizer's loss, so the PLL runs at its threshold. The bit-exact loop model carries only the average loss and slips in 1 of 480 runs (`loop_e1_slip_30`), so it under-predicts the RTL. The two configurations tried are in `doc/results_tracking.rst`. |
| E1 lost lock | E1 has no pull-in and no acquisition. An E1 channel that loses lock holds its DLL on weak blocks and follows only the carrier aid, so its code drifts (0.57 chip after 10 s in one model run), and the host must restart it. |
| E1 false moves and side peaks | At the recommended ±64/256 the move counter's mean false-move interval at 30 dB-Hz is about 43 minutes of lock per channel (loop specification), a computed figure. The escape and counter tests run at ±26/256 with the reset loop; the ±64/256 side-peak figures are computed only. The move tests at the top level use a move limit of 1. |
| E1 tap spacing | Early and late taps up to ±85/256 are accepted, as the design review's limit gives, but the loop specification's discriminator scale on E1-C at ±85/256 has the wrong sign (-0.040) after the decimator's filtering, so a loop there cannot hold the code, and the grid bias grows again (0.022 chip). The interface specification recommends ±64/256 or less. A refusal limit set from the filtered peak would be tighter. |
| E1 lock on noise | At the E1 lock threshold of 0.35 a channel with no signal reports lock in about 2.0% of its blocks (2.04% computed, 1.81% measured over 20,280 blocks, `make test-loop_e1_falselock`), a false lock starting about every 3.4 s and lasting about 70 ms. Each false lock lets the third PLL integrator take noise, so an E1 channel left on noise gathers a false Doppler rate (6 to 50 Hz/s after 250 s in eight model runs) and runs off in frequency. The loop specification tells firmware to require C/N0 above about 25 dB-Hz with `locked` on E1 and to restart an E1 channel that has shown no C/N0 above its floor for a few seconds. The design does not hold the integrator itself. |
| E1 code rate | The tracking specification requires an E1 channel's code rate to stay below 2^31 (half a chip per sample), but the host can program any `CH_CODE_RATE` and gnl_time refuses none. Above the limit a sample can hold two replica edges, and the simulation assertion `a_e1_rate` of gnl_trk_dp fires, while a netlist would weight such samples wrongly. |
| E1 dumps missed in a row | The loop follows E1 symbol timing across up to three dumps missed in a row, from the quarter index. Four or more in a row cannot be seen there, so the position falls behind by whole code periods until the next start (loop specification, Missed dumps). |
| Replica module style | gnl_trk_replica carries no concurrent assertions on its invariants (edge count per sample, factor range), uses several unnamed bit ranges and constants, and gnl_trk_dp holds about 640 lines of logic, just past the 600-line split guide. Found in a reading of the E1 RTL and not yet changed. |
| Mutant M88 | No legal stimulus can kill M88, and it is proved equivalent by a miter that assumes the E1 code rate limit and the scheduler's issue rules (doc/verification.rst). Two of its assumptions are taken from the tracking specification and not proved there (an enabled channel has been written by an earlier service, and a channel keeps its band), and it runs at 72 channels only. The whole mutant table was not run again after that proof went in, only M88 and M06 alone. |
| Implementation figures | No unit is laid out at full size, and fakeregfile_128x64 is shown to route with the column placement only on the wrapper alone. The L1-only and layout-size netlists are not simulated, no netlist is simulated with timing, and at full size the crossing paths are timed by synthesis alone. `make gates-acq` is not in CI. The layouts of gnl_loop and gnl_acq sign off only with their own hold margins of 12 and 20 ps (`syn/pnr/config.mk`). At 15 ps gnl_loop missed setup by 33.7 ps, and at 10 ps gnl_acq missed hold by 6.5 ps at the fast corner, so a small change to either can make its layout fail again. gnl_fe synthesized on its own (`make synth-eq`) shows an estimate of -76 ps under the crossing bound, on sample-clock paths from `i_sample_rst_n` that have over 19 ns of slack in the detailed timing after synthesis and layout. Its layout meets every check, and the trials behind that reading are in `doc/implementation.rst`. gnl_acq and gnl_det synthesized at the layout size miss the clock by 12 and 11 ps by the estimate (on the lane phase and on the drift multiplier's first pair add), and both meet it after layout, by 199.9 and 54.1 ps at the slow corner. For gnl_det two changes were tried: the carry-select total of the multiplier, which is in and took the full-size unit from -8 to +1 ps, and the same split on every add, which met at the layout size but missed by 10 ps at full size. |
| Record floor after a re-dwell | A re-dwell clears which peak was picked first but keeps its floor and threshold, so a job whose last dwell picks no peak (possible with `search_thresh_en`) records the floor and threshold of an earlier dwell, where the model gives 0. The detection specification's "first peak picked" does not say which dwell. Found by reading, not tested. |
| Re-dwells per job | A job's first dwell is attempt 1, and the detection specification re-dwells while attempt + 1 < `attempts`, so a search that verifies nothing takes N - 1 dwells for `attempts` = N above 1, and `attempts` of 2 gives no re-dwell, as 1 does. The RTL and the model agree with the specification (`top_acq_no_bins`), which may not be what software expects of the field. Found by a test, not changed. |
| Record cycle count | The record's `cycles` field is 32 bits and wraps after 8.7 s, which a search at NC = 64 over many attempts can exceed. The detection specification gives no saturation. Found by reading. |
| Saturated dwells | A lane with several saturated cells offers the lowest Doppler bin among them, and the floor is low by what the saturated cells lost, so a saturated dwell can verify the wrong Doppler bin (`det_model_saturated`). |
| Held code-memory writes at the top | Only `top_full_load` fills the code memory's write buffer at the top level (a 38-cycle hold). The unit tests reach the stated 124-cycle worst case. |
| Decimation filter | Integrate and dump loses 3.9 dB at the edge of the C/A main lobe in the 2.046 Msps stream. |
| Sample-path residues | After the DC fix the requantizer's own offset leaves a DC line about 26 dB below the noise (model figure). The notch centre is read to the top 16 bits of its word (624 Hz steps), so in some tone trials the tone left behind reaches 18 dB below the in-band noise. Neither cost a detection in the 100 tone trials. |
