Tracking results
================

The tracking target is measured on the full-size RTL (48 L1 and 24 L5
channels, EN_MPMON = 1) in a harness of gnl_code, gnl_trk and gnl_loop, wired
to each other as gnl_top wires them. The testbench stands in for gnl_time. It
writes each channel's C/A code setup into gnl_code and its loop configuration
into gnl_loop, commits a start to gnl_trk and sends gnl_loop the matching
reinit, exactly as a host START would. It then plays a sample file into
gnl_trk and arms a measurement epoch every millisecond. The requirement reads:
at 30 dB-Hz under a 20 Hz/s Doppler ramp, no cycle slip over 300 ms, and RMS
code error at most 0.05 chip and within 1.5 times textbook DLL jitter.

How the runs work
-----------------

A stream is one sample file that carries four C/A signals, and four channels
track them, one channel per signal. We use three streams with their own
seeds, so each figure pools twelve runs of 300 ms. Each signal has its own
PRN, a Doppler drawn from plus or minus 4 kHz, a ramp of plus or minus
20 Hz/s, its own carrier and code phases and its own 50 bit/s data. Every run
starts at the true code phase, carrier phase and rates, on the pair where its
code starts chip 0. The four starts lie 511 pairs apart, so the dumps do not
reach the loop engine together.

Pairs enter gnl_trk every 60 cycles, which is the fastest rate the sample
path can deliver (one input sample every third core cycle). Blanked L5 pairs
arrive every 12 cycles as gnl_dec would send them, although no L5 channel is
enabled, because a measurement epoch in this build ends only after both bands'
passes. The harness checks that no pair ring overruns, no dump is dropped and
no loop update is late.

The samples come from ``dv/track/track_signal.py``. Every 4.092 Msps sample
is the mean of the signal over its own interval, which is what gnl_dec's
10-sample integrate and dump delivers. Code chips come from the G2 tap pairs
and are checked against the LFSR setup that gnl_code receives. Data bits
change on code epochs. White complex noise sets each signal to 30 dB-Hz, and
both components are requantized to 3 bits with a step that puts 7.87% of the
values in the outer levels (the level loop's nominal target). The other three
signals of a stream raise the noise by about 0.005 dB, which we ignore.

Measuring the errors
--------------------

Each epoch gives one ``meas_t`` per channel, holding the NCO state at the
first sample of the epoch pair. The code error is ``code_chip + code_frac /
2^32`` less the true code phase at the start of that sample, wrapped to plus
or minus half a code period. The carrier error is ``carr_cycles + carr_phase /
2^32`` less the true carrier phase at the centre of that sample, because each
sample carries the carrier averaged over its interval. A run has a cycle slip
when its carrier error reaches half a cycle at any epoch. The RMS code error
pools the 300 epochs of every run after its start (3,600 in all).

The textbook jitter is the noncoherent early-minus-late power DLL jitter for a
wide front end, from Understanding GPS: Principles and Applications (second
edition), section 5.6.3, equation 5.23:

.. math::

   \sigma = \sqrt{\frac{B_n}{2\,C/N_0}\,D\left(1 + \frac{2}{T\,C/N_0\,(2 - D)}\right)}\ \text{chips}

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Source
   * - D, early-late spacing
     - 1 chip
     - tap offsets -128 and +128 (1/256 chip) of taps 2 and 4
   * - B_n, DLL noise bandwidth
     - 1.006 Hz
     - ``dll_k1 = 66`` with ``B_n = dll_k1 N / (2^28 T)`` and N = 4,092
   * - T, integration time
     - 1 ms
     - one dump per code period
   * - C/N0
     - 30 dB-Hz
     - the signal

This gives 0.0388 chip, so the pooled RMS must stay below 0.05 chip and
0.058 chip, and the first is the tighter bound.

Loop configuration
------------------

Every channel uses the L1 gains of the loop specification for a 15 Hz PLL, a
5 Hz FLL and a 1 Hz DLL. The target test runs with the FLL assist off, and a
second test repeats the same runs with it on.

==============  =======
Field           Value
==============  =======
pll_k1          2625
pll_k2          13452
fll_k1          1312
fll_en          0 (1 in track_30dbhz_fll)
dll_k1          66
alpha_log2      5
lock_thresh     32768
==============  =======

We also hold the RTL to a floating-point model of the same loop equations
(``dv/track/track_float.py``), one step per millisecond, with correlated
early, prompt and late noise, the one-epoch update delay and 0.2 dB of
implementation loss. The model takes the sign convention the loop
specification states, a positive discriminator raising the code rate when the
replica lags.

Results
-------

.. list-table::
   :header-rows: 1

   * - Test (make target)
     - Requirement or check
     - Measured
     - Model
     - Result
   * - track_30dbhz (``make test-track_30dbhz``)
     - No cycle slip in 300 ms, RMS code error at most 0.05 chip and 1.5
       times the textbook jitter, at 30 dB-Hz and 20 Hz/s, FLL off
     - 0 of 12 runs slip, RMS code error 0.0075 chip, 0.19 times the
       textbook jitter
     - 1.1% of runs slip, RMS 0.0068 chip
     - pass
   * - track_30dbhz_fll (``make test-track_30dbhz_fll``)
     - The same with the 5 Hz FLL assist on
     - 12 of 12 runs slip, RMS code error 0.0091 chip
     - 99.3% of runs slip
     - miss
   * - track_dll_pullin (``make test-track_dll_pullin``)
     - At 45 dB-Hz, a channel started 0.3 chip ahead and one started 0.3
       chip behind must both end nearer the true code phase after 100 ms
     - +0.300 to +0.231 chip and -0.300 to -0.227 chip
     - +0.228 and -0.228 chip
     - pass

One finding explains the miss.

The FLL assist of the example gains cannot hold phase lock at 30 dB-Hz with
1 ms dumps. The frequency discriminator is so noisy there that the FLL kicks
the NCO frequency by a few hertz every millisecond, and every run lost the
phase by half a cycle between 40 and 96 ms after its start. The
floating-point model does the same, so this is a property of the
configuration and not of the RTL. Weak-signal tracking needs the assist off
once the PLL has locked, or a much narrower FLL.

The pull-in test was added because a run of 300 ms started at the true phase
cannot show a DLL of the wrong sign. At 30 dB-Hz the normalized discriminator
slope drops from about 4 to about 0.56 per chip, so the DLL's time constant
grows to about 1.8 s and a drift barely starts within one run. The test did
find such a fault: the host defaults once put the early tap at a negative
offset, which gnl_trk reads behind the prompt, and both errors grew. The
defaults and the spacing rule now put the early tap ahead of the prompt.

The C/N0 that gnl_loop reports after 300 ms reads 23.7 to 29.1 dB-Hz. No run
reaches bit sync in 300 ms (it needs about 32 bit transitions), so the 20 ms
blocks straddle data bit edges and the narrow-band power reads low. This does
not enter the target.

Running the tests
-----------------

``gen_track.py`` writes the streams and ``truth.json`` in the test's build
folder. The test's own simulation is a 5 ms run of stream 0, which shows that
the harness comes up cleanly. ``run_track.py`` then runs the three full
streams, three processes at a time (``TRACK_JOBS`` lowers that), and prints a
line per run and the summary. The pull-in test runs its single stream as the
test's own simulation and only analyses it afterwards.

A 300 ms stream is 37 million core cycles and takes 5.5 to 7 minutes of CPU
time, so each of the two 300 ms tests takes about 7 minutes when the three
streams get a core each (the last run of track_30dbhz took 7.1 minutes). On
the shared 8-core machine under heavy load the same tests took 11 to 17
minutes, and the pull-in test took 3.

.. code-block:: text

   python3 dv/bin/run_tests.py track_30dbhz
   python3 dv/bin/run_tests.py track_30dbhz_fll
   python3 dv/bin/run_tests.py track_dll_pullin
