Measured results
================

The requirements set four targets. Three of them (detection with the crossing
rate, interference and acquisition throughput) are measured on the full-size
RTL in two unit-level harnesses under ``dv/stats``, because the whole top is
far too slow for hundreds of searches. The tracking target is measured
elsewhere and is not covered on this page.

How the trials run
------------------

The acquisition harness (``tb_stats_acq``) connects gnl_code, gnl_acq,
gnl_dfft and gnl_det as gnl_top does, with 128 lanes and 1,023-chip codes. It
stands in for gnl_dec's capture side. When gnl_det asks for a capture, the
harness writes a snapshot file into gnl_acq through its own snapshot write
port, one 256-bit word per cycle, and answers with a capture SC that is a
multiple of 40,920. Every trial starts from reset, runs a capture job and then
one full-range search job (2,046 bins, centre frequency 0, one attempt), and
logs the result record. The search cycles in the record therefore exclude the
harness's snapshot write.

The C/A code is configured through the job's ``code_cfg_t`` using the LFSR
convention of the code specification. Our own Python generator builds every
PRN from the G2 tap pairs and checks it against the delayed-G2 initial state
before any trial runs.

Snapshots for the detection and crossing trials come from
``gen_acq_trials.py``. A trial draws a PRN from 1 to 32, a code phase over a
whole data bit, a Doppler uniform in plus or minus 10 kHz, a carrier phase and
50 bit/s data bits, all from a seed and the trial number. Each 2.046 Msps
sample averages the code and carrier over its own interval, as gnl_dec's
20-sample integrate and dump does. White complex noise is added at the C/N0 of
the test, and each component is requantized to 3 bits with a floating step at
the level loop's target (7.87% of the values in the outer levels).

The interference snapshots go through the sample path instead. The front-end
harness (``tb_stats_fe``) runs gnl_fe, gnl_imit and gnl_dec on L1 (built with
EN_L5 = 0, since only L1 reaches the snapshot) with the sample clock a little
slower than a third of the core clock. It plays a binary 4-bit ADC file from
``gen_fe_trials.py``, in which every code is the floor of the input in ADC
steps clipped to -8 to 7, and each input sample averages the signal over its
own 24 ns. The harness asks for a capture at SC 60,000 (so the
capture starts at SC 81,840, after 2 ms of settling) and writes the snapshot
words that gnl_dec sends to its snapshot port. A time mark on ADC sample 2,000
gives the SC of a known input sample, from which the true code bin of the
capture is computed. The acquisition harness then searches that file.
One simulation of the harness runs four trials side by side, each with its
own sample path, reset synchronizers and files on shared clocks, which costs
about 60% of four single runs and gives the same snapshots.

A trial counts as a detection when the record says ACQ_VERIFIED and the
verified peak lies within one code bin and one Doppler bin of the truth. The
truth is the code bin nearest to the signal's code delay 5 ms into the
snapshot, and its Doppler divided by 484.375 Hz, rounded. Peaks are verified
largest first, so the verified one is the entry of the peak list whose rank
by value equals ``peaks_verified``.

Every search uses NC = 10, A = 3 tests of V = 3 ms with B = 2, two peaks per
dwell and alpha = 2.5 (10,240 in Q4.12). For a 3 ms test this gives a false
pass of one noise test in about 50 and of a 2-of-3 verification in about 800.

Results
-------

All figures below were measured on the RTL as it stood when the tests ran, with
the commands in the last section.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - Make target (test)
     - Measured
     - Result
   * - Detection
     - At least 90% of 100 seeded trials at 40 dB-Hz, 1 ms coherent, 10 ms
       non-coherent, plus or minus 10 kHz
     - make test-stats_acq_detect
     - 100 of 100 (100%)
     - pass
   * - Crossing rate
     - Within 25% of exp(-R/2 sigma^2) over 100,000 noise-only cells
     - make test-stats_acq_crossing
     - 0.01107 against 0.01111 (ratio 0.996) over 261,888 cells
     - pass
   * - Tone
     - The detection figure at 42 dB-Hz with a tone 30 dB above the noise
     - make test-stats_acq_tone
     - 99 of 100 (99%), no wrong peak verified
     - pass
   * - Pulses
     - The detection figure at 42 dB-Hz with 10%-duty pulses
     - make test-stats_acq_pulse
     - 100 of 100 (100%), no wrong peak verified
     - pass
   * - Throughput
     - At most 390,000 core cycles per PRN for a full-range 10 ms search
     - make test-stats_acq_cycles
     - 353,913 with one peak verified, 375,760 for an absent PRN with two
       peaks verified
     - pass

Every one of the 100 detection trials took 353,913 cycles, because each
verified its first peak. The absent PRN is the worst case of the default
configuration, since it runs all six tests of both peaks.

Crossing rate
~~~~~~~~~~~~~

The crossing test searches two noise-only snapshots at NC = 1 with
alpha = 4.5, which gives 261,888 cells. A noise-only cell is the squared
magnitude of a complex Gaussian, so with the threshold R and the cell's mean
2 sigma^2 it crosses with probability exp(-R / 2 sigma^2). The pass's floor is
the measured mean cell, so the expected rate is exp(-threshold / floor) from
the record's own threshold and floor (exp(-4.5) = 0.0111). The test counts the
record's crossings over 2,046 x 64 cells per search.

The run gave 2,898 crossings in 261,888 cells, a rate of 0.01107 against
0.01111 (ratio 0.996). gnl_det holds its pass issue while the evaluation
queue is full, which a search at NC = 1 reaches, so the run now completes
with every assertion on.

False verification
~~~~~~~~~~~~~~~~~~

A peak that is only noise passes two of three 3 ms tests at alpha = 2.5 with
the probability P_FV = 1.21e-3 of the detection specification (section False
verification), about once in 823 peaks. Checking a rate that small takes
millions of test cells, so ``stats_acq_false_verify`` runs on the bit-exact
acquisition model instead of the harness. The model forms the partials, the
fixed-point FFT, the floor through the reciprocal table and R exactly as the
RTL does, and ``acqh_l8_exact`` and the top-level acquisition tests compare
it with the RTL bit for bit, so its test outcomes are those of the RTL.

The test draws 32 noise-only 3-bit snapshots as the detection trials draw
theirs and runs every test pass that a verification could run on
milliseconds 10 to 18, which is 16 windows of 128 lanes with three 3 ms tests
each, every test against R from its own pass. Each of the 130,944 cells of a
snapshot is then taken as a peak. That is fair for noise-only peaks, because
their tests read milliseconds that the search never saw. Neighbouring cells
are correlated, so crossings come in small clusters, and we take the
standard error from the spread between snapshots.

The closed form also needs each cell's noise to be new in every
millisecond. A waveform that repeats every millisecond (a DC offset, or the
pulse residue described under Interference) gives some cells a steady part.
We count the cells whose mean over the 19 ms of a snapshot exceeds twice the
floor, in double precision. For noise that is 130,944 times the Erlang tail
at 38 with 19 degrees, 32.1 cells per snapshot, and a snapshot fails above
twice that.

.. list-table::
   :header-rows: 1

   * - Figure
     - Closed form
     - Measured
     - Make target (test)
   * - Noise cell crossing one 3 ms test
     - 2.026e-2
     - 2.017e-2 over 12,582,912 test cells (ratio 0.996)
     - make test-stats_acq_false_verify
   * - Noise-only peak passing 2 of 3 tests
     - 1.214e-3
     - 1.203e-3 over 4,190,208 peaks (ratio 0.990, standard error 0.019)
     - make test-stats_acq_false_verify
   * - Cells above twice the floor over 19 ms, noise only
     - 32.1 per snapshot, at most 64
     - 22 to 42 per snapshot over 32 snapshots
     - make test-stats_acq_false_verify
   * - Noise-only peaks verified, 10%-duty pulses, 4 searches
     - 1.21e-3 per peak, at most 1 of 8
     - 0 of 8 (71, 82, 170 and 414 steady cells before the DC loop held on
       blanked samples)
     - make test-stats_acq_false_pulse
   * - Cells above twice the floor over 19 ms, same 4 snapshots
     - 32.1 per snapshot, at most 64
     - 30, 26, 22 and 28
     - make test-stats_acq_false_pulse
   * - Noise-only peaks verified, 10%-duty pulses, 100 searches, before the DC
       loop held on blanked samples
     - 1.21e-3 per peak, at most 3 of 192
     - 8 of 192 (4.2e-2, 34 times the closed form), and 67 to 553 cells above
       twice the floor per snapshot
     - run by hand, see Running the tests

The pulse rows run the stimulus of ``stats_acq_pulse`` with the signal left
out (the same noise and pulses, trial for trial) through the front-end and
acquisition harnesses, with maximum selection and two peaks verified per
search as in the detection trials. They cannot take every cell as a peak,
because the pulse residue makes the cells that win the search the very
cells that cross again in the tests.

The 100 searches verified a noise peak in 8 of them, 8 of the 192 peaks
tested, where noise alone would give at most 3 in 999 runs of 1,000. Six of
the eight peaks lay at Doppler bin -26, as in trial 38, and every snapshot
had 67 to 553 cells above twice the floor against 32.1 for noise. So with
10%-duty pulses an absent PRN is reported found in about one search in 12,
and the closed form does not hold until the DC loop is fixed.

The model test takes about 25 CPU seconds. A pulse search costs about 8
CPU seconds in the two harnesses, so the CI test runs four of them (27 CPU
seconds in all), and the 100-search run is left outside CI. Four searches
are too few to show the false verifications themselves, but the steady-cell
count fails on every one of them, so ``stats_acq_false_pulse`` fails until
the DC loop is fixed. P_FV at the reset value of alpha (0) is 1, because R
is then 0 and every test crosses.

Interference
~~~~~~~~~~~~

Both interference tests run at 42 dB-Hz with the same search settings as the
detection test, 100 seeded trials each. The AGC is left in manual mode and the
ADC file already carries the level that a settled AGC would give, so the tests
do not depend on an RF gain model.

In the tone case the noise is 0.42 ADC steps RMS per component and the tone
has an amplitude of 6 steps, so its power is 1,000 times the noise power in the
4.092 MHz L1 band. Its frequency is drawn between 0.2 and 1.5 MHz on either
side of the carrier. Notch 0 is enabled and tracking from 0 Hz (mu = 4,
r = 6), notch 1 is off and the blanker is off. Every notch converged on its
tone and read a depth of about 18.2 dB, which is the whole-band figure the
imit specification predicts.

In the pulse case the noise is 2 ADC steps RMS per component, and pulses of
41 samples in every 410 (10% duty) at +1.5 MHz and 20 ADC steps start at a
random offset. The blanker runs with a threshold of 100 and a hold-off of 4,
and both notches are off. About 13% of the input samples were blanked, of
which 11% are the pulses with their hold-off and the rest are noise peaks
above the threshold.

The tone case used to verify a wrong peak in 4 of 100 trials, three of them
at the edge of the Doppler window. With noise alone a wrong peak passes two of
three tests about once in 800, so four in 100 pointed at something in the
samples. The float correlator of the next section, run on the same snapshots,
verified wrong peaks too, so the cause lay ahead of the acquisition engine. It
was gnl_fe's DC estimate, which was truncated and left every sample half an
LSB high. The tone brings the noise down to 0.42 of an ADC step, and at that
level the offset survived the notch and decimation as a DC line about 10 dB
below the noise in every snapshot. That line correlates with the code into
the same cells every millisecond, so verification on fresh data passes it
like a weak signal. The tone itself was not the cause: with the notch off and
no tone the snapshot carried the same DC. The estimate is now rounded, the
snapshot's DC falls to about -28 dB against the rest, and the 100 trials
detect all 100 with no wrong peak verified. The test prints the snapshot DC level
and the count of wrong peaks verified beside the detection figure.

The FIFO's reset handshake changed after the earlier runs, and the first
sample now reaches the core at a different SC, so every trial's snapshot
holds other samples than before. In the pulse case trial 38 then verified a
wrong peak (code bin 700 and Doppler bin -26, against the signal at 506 and
-19), which was the strongest peak of its dwell. It is a residue of the
pulses, not a noise draw. With the signal left out of the same ADC file (same
noise, same pulses) the search still verifies bin 700 at Doppler -26, and all
four listed peaks lie at Doppler -26. Averaged over the snapshot's 19 ms,
the cells at Doppler -26 and code bins 700 to 705, 573, 903 and 970 sit at
about three times the floor in every millisecond, and 436 cells of the
snapshot have a 19 ms mean above twice the floor. With an ideal DC removal
the same samples give 32 such cells and a largest mean of 2.3, as noise
alone does.

The bit-exact sample path model gives this snapshot word for word, so the
RTL does what its specification says, and the residue comes from the
specification. The DC loop of gnl_fe runs on every sample, the pulses
included, so its estimate follows the pulse train, and subtracting that
estimate leaves a waveform locked to the pulses in every sample that the
blanker keeps. Like the DC offset of the tone case, the waveform repeats in
every millisecond, so the cells it reaches cross in test after test. In the
model, holding the DC loop on every sample that the blanker removes takes it
away (33 cells above twice the floor, and every Doppler bin's mean within 1%
of the rest). The other pulse trials carry the same residue, more weakly
(trials 0 to 5 have 71 to 414 cells above twice the floor). How often it
passes verification is measured above (False verification). The fix belongs
in gnl_fe, which now holds its DC loop on every sample that the blanker
removes (front-end specification, DC removal). With it the pulse trials
detect 100 of 100 with no wrong peak verified, and the four noise-only pulse
snapshots of ``stats_acq_false_pulse`` keep 22 to 30 steady cells, as noise
alone does. The 100-search figure above was not repeated after the fix.

The hold also delays the estimate by one more sample, which changes every
snapshot slightly. In the tone trials one signal was then missed (trial 67,
no peak verified), where the earlier runs detected all 100.

A rough estimate of the signal energy in the true cells of the first eight
trials of each test gives about the same value for the 40 dB-Hz detection
trials and for both 42 dB-Hz interference cases, so the sample path costs
about 2 dB under either interferer. That is the whole of the 2 dB allowance
between the two targets.

Misses of the peak-order stimulus at 48 dB-Hz
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level peak-order stimulus (C/A PRN 3 at 48 dB-Hz and -1,700 Hz,
midway between Doppler bins -3 and -4, no data bits, 8 lanes, NC = 1, two
of three 1 ms tests at alpha = 4.5) ended NOT_FOUND in some probe runs while
the top-level acquisition tests programmed the DC loop with ``dc_shift`` = 4.
We ran those cases through the bit-exact sample path and search models. The
path model, fed with the sample file from SC 106 on (where the testbench
puts it), gives the traced snapshot of ``top_acq_order`` word for word, and
the three tests below compare the RTL with the model bit for bit, so the
model runs stand for the RTL.

The signal is lost ahead of the acquisition engine. The DC loop is a
first-order high-pass with its corner at 2^-k x 40.92 MHz / 2 pi, 407 kHz
at k = 4. That takes the low-frequency part of the C/A main lobe away and
distorts the correlation peak. In double precision, with the estimate
delayed by two samples as in the front end, the best 1 ms cell of this
signal falls from 39 to 11.3 times the noise mean at k = 4, a loss of 5.4 dB
(1.45 dB at k = 6 and 0.03 dB at k = 10). The half-bin Doppler and
quarter-chip code losses alone would leave about 28. A cell near 11 times
the noise mean is level with the largest of 130,944 noise cells (about 12),
so at NC = 1 the largest cell is often noise, or a weak bin of the spread
peak that then fails its tests (see Signal loss in the tests in the
detection specification). No data bit is involved, since the stimulus has
none, and no fault either.

The acquisition tests now run the loop at ``dc_shift`` = 10, the setting the
front-end specification recommends, and there none of the seeds below
misses. The dc_shift = 4 column is kept to show the size of the effect.

.. list-table::
   :header-rows: 1

   * - Seed, code phase
     - dc_shift = 4
     - dc_shift = 10
     - Test
   * - 38, 1,011.4 chips
     - NOT_FOUND. Bin 2,015 is listed first, its tests average 4.5 floors
       against R = 4.5, and one of six tests over two peaks crosses
     - VERIFIED, 3 of 3
     - top_acq_order48_s38
   * - 43, 1,010.4 chips
     - NOT_FOUND. No signal bin among the four listed peaks
     - VERIFIED, 3 of 3
     - top_acq_order48_s43
   * - 42, 1,010.4 chips
     - VERIFIED on its second peak (bin 2,014), 3 of 6
     - VERIFIED, 3 of 3
     - top_acq_order48_s42
   * - 100 to 115, 1,010.4 chips
     - 16 of 16 VERIFIED, two on their second peak
     - 16 of 16 VERIFIED
     - none, model only (``dv/stats/order_loss.py``)
   * - 100 to 115, 1,011.4 chips
     - 13 of 16 VERIFIED, 3 NOT_FOUND
     - 16 of 16 VERIFIED
     - none, model only (``dv/stats/order_loss.py``)

Every entry is the model's outcome. The three tests run at dc_shift = 10
and expect VERIFIED, which is what the model predicts for them.
``dv/stats/order_loss.py`` prints the loss and the model outcome for a range
of seeds, for example
``python3 dv/stats/order_loss.py --seeds 38 38 --code 1011.4 --dc-shift 10``.

Comparison with the model
-------------------------

``model_detect.py`` runs a double-precision correlator with the same geometry
(31 partials of 66 samples, a 64-point FFT of the zero-padded partials,
magnitude squared, 10 ms sums, max selection over a peak list merged within
one code bin, and 2-of-3 verification against alpha times the mean cell of a
128-lane test pass) on the same 3-bit snapshots. It also predicts each trial's
detection probability from SciPy's noncentral chi-square, following the
parallel search in section 3.1 of "Performance of low-complexity code
acquisition for direct-sequence spread spectrum systems" (Yu and Collings).
The signal's noncentrality comes from the noise-free signal through the
correlator, scaled by the 3-bit efficiency (0.17 dB), and every one of the
130,944 cells is taken as independent. The maximum selection counts the case
where the signal is second to one noise cell, because the second peak is
verified too.

.. list-table::
   :header-rows: 1

   * - 40 dB-Hz, 100 trials
     - Detection
   * - RTL (stats_acq_detect)
     - 100%
   * - Float correlator on the same snapshots
     - 100%
   * - Noncentral chi-square prediction
     - 99.9%

The prediction leaves the RTL at +0.3 sigma. The model's sweep over the same
100 trial geometries gives 87.3% at 37 dB-Hz, 96.8% at 38 dB-Hz and 99.4% at
39 dB-Hz, so the requirement holds with about 2.8 dB to spare. The model
leaves out the rotation table and the fixed-point FFT, which cost a few
hundredths of a dB.

Running the tests
-----------------

Each test is a line in ``dv/stats/tests.txt``. The simulation that
``run_tests.py`` starts runs the first trial, and the check script
(``run_trials.py``) runs the rest in three processes at a time and prints the
figure. The process count can be changed with ``STATS_JOBS``. The tone and
pulse checks search their snapshots on the acquisition harness that the test
runner built for ``stats_acq_detect`` (``harness=`` in the manifest).

.. code-block:: text

   python3 dv/bin/run_tests.py --jobs 2 stats_acq_detect stats_acq_crossing \
       stats_acq_cycles stats_acq_tone stats_acq_pulse

The 100-search pulse run of the false-verification table is not a CI test.
It runs in an empty folder with

.. code-block:: text

   python3 <repo>/dv/stats/gen_fe_trials.py --case pulse --trials 100 --seed 43 --absent
   STATS_JOBS=2 python3 <repo>/dv/stats/run_trials.py pulse --standalone \
       --fe-plusargs '+BLANK_EN=1 +BLANK_T=100 +HOLDOFF=4'

and took about 1,100 CPU seconds with the harnesses built at -O1.
``--standalone`` builds both harnesses into ``build/stats_cache`` and runs
trial 0 as well.

``--jobs 2`` runs one test at a time. ``make test-stats_acq_detect`` runs a
single test. The check scripts run ``STATS_JOBS`` trial processes at a time
(three by default). A front-end trial simulates about 2.7 million core cycles
and takes about 4 s of CPU, against 1.3 s for a search, with both harnesses
built at -O2 with link-time optimization (see the CI section of the
verification plan). ``make test-stats_acq_pulse`` then took 622 CPU seconds
for its 100 trials on two loaded cores, against 996 at -O1.
