Tracking results
================

The tracking target is measured on the RTL of gnl_code, gnl_trk and gnl_loop,
wired to each other as gnl_top wires them, with the testbench standing in for
gnl_time. It writes each channel's C/A code setup into gnl_code and its loop
configuration into gnl_loop, commits a start to gnl_trk and sends gnl_loop the
matching reinit, exactly as a host START would. It then plays a sample file
into gnl_trk and arms a measurement epoch every millisecond. The requirement
reads: at 30 dB-Hz under a 20 Hz/s Doppler ramp, no cycle slip over 300 ms,
and RMS code error at most 0.05 chip and within 1.5 times textbook DLL jitter.

How the runs work
-----------------

A stream is one sample file that carries six C/A signals, and six channels
track them, one channel per signal. Two streams with their own seeds give
twelve runs. Each signal has its own PRN, a Doppler drawn from plus or minus
4 kHz, a ramp of plus or minus 20 Hz/s, its own carrier and code phases and
its own 50 bit/s data. Every run starts at the true code phase, carrier phase
and rates, and then tracks for 800 ms. The first 500 ms let the loops settle
and the last 300 ms are measured.

The settling time matters because the DLL is slow. A first-order loop of
noise bandwidth ``Bn`` has a time constant of ``1 / (4 Bn)``, 0.25 s at
1 Hz, and a run that starts with no code error only reaches the loop's
steady jitter after a few time constants (its variance grows as
``1 - exp(-2 t / tau)``). A 300 ms run measured from its start therefore
shows well below the steady jitter. After 500 ms of settling the measured
window holds about 98% of the steady variance at the bandwidth we measure at
30 dB-Hz (1.08 Hz, below).

The harness is built with 8 L1 channels and one L5 channel, with the
default ``EN_L5 = 1`` and ``EN_MPMON = 1``, and L1 pairs enter gnl_trk every
12 cycles, five times faster than the fastest front-end rate. No L5 channel
is enabled, so each L1 pair is followed by one blanked L5 pair at the same SC,
because a measurement epoch in this build ends only after both bands' passes.
Six channels need 7 cycles per L1 pass, so the datapath keeps up, and the
harness checks that no pair ring overruns, no dump is dropped and no loop
update is late. At 10 cycles the L1 ring overruns.

The samples come from ``dv/track/track_signal.py``. Every 4.092 Msps sample
is the mean of the signal over its own interval, which is what gnl_dec's
10-sample integrate and dump delivers. Code chips come from the G2 tap pairs
and are checked against the LFSR setup that gnl_code receives. Data bits
change on code epochs. White complex noise sets each signal to 30 dB-Hz, and
both components are requantized to 3 bits with a step that puts 7.87% of the
values in the outer levels (the level loop's nominal target). The other five
signals of a stream raise the noise by about 0.005 dB, which we ignore.

Measuring the errors
--------------------

Each epoch gives one ``meas_t`` per channel, holding the NCO state at the
first sample of the epoch pair. The code error is ``code_chip + code_frac /
2^32`` less the true code phase at the start of that sample, wrapped to plus
or minus half a code period. The carrier error is ``carr_cycles + carr_phase /
2^32`` less the true carrier phase at the centre of that sample. A run has a
cycle slip when its carrier error moves half a cycle from its start at any
epoch of the 800 ms, so a slip while settling also counts. The RMS code
error pools the 300 measured epochs of every run (3,600 in all).

The textbook jitter is the usual noncoherent early-minus-late power DLL
jitter for a wide front end, as given in the code tracking chapter of
Understanding GPS: Principles and Applications:

.. math::

   \sigma = \sqrt{\frac{B_n}{2\,C/N_0}\,D\left(1 + \frac{2}{T\,C/N_0\,(2 - D)}\right)}\ \text{chips}

with an early-late spacing D of one chip (tap offsets +128 and -128 of taps 2
and 4), T = 1 ms and C/N0 = 30 dB-Hz. We take ``B_n`` as the DLL noise
bandwidth measured at 30 dB-Hz (test ``loop_bn_30``, below), which is
1.084 Hz, where ``dll_k1 = 66`` programs 1.006 Hz. The textbook jitter is
then 0.0403 chip (0.0388 chip at the programmed bandwidth). A ratio far
below one would mean that the loop is narrower than measured or that the
runs are not in steady state, so the check also fails a ratio below 1/1.5.

Loop configuration
------------------

Every channel uses the L1 reset configuration of the loop specification,
which the generator decodes from the register package's reset words: an
18 Hz third-order PLL, a pull-in FLL whose widest stage is 10 Hz, and a
1 Hz DLL. ``track_30dbhz`` runs it with ``fll_en = 0`` and
``track_30dbhz_fll`` with the reset value ``fll_en = 1``. A host start
leaves the channel in wait mode, where the PLL acts alone and its third
integrator holds until the first lock. The pull-in only starts after 25
blocks without lock, which a run started on the signal never reaches, so
both tests run the same loop. At 30 dB-Hz about 3% of the 20 ms blocks are
weak, which holds the third integrator for the next block, and two weak
blocks in a row, about one block in 1,400, also stop the PLL and DLL.

==============  =======
Field           Value
==============  =======
pll_k1          3612
pll_k2          9725
fll_k1          1312
fll_en          0 (1 in track_30dbhz_fll)
dll_k1          66
alpha_log2      5
lock_thresh     32768
==============  =======

We also hold the RTL to a floating-point model of the same loop equations
(``dv/track/track_float.py``), one step per millisecond, with correlated
early, prompt and late noise, the one-epoch update delay and 0.2 dB of
implementation loss. It carries the carrier modes, weak blocks, bit sync and
the pull-in of the loop specification, and runs 2,000 runs of the same
800 ms. The loop engine's pull-in tests use it too, for 1,000 hand-offs of
each case.

Results
-------

.. list-table::
   :header-rows: 1

   * - Test (make target)
     - Requirement or check
     - RTL
     - Model
     - Result
   * - track_30dbhz (``make test-track_30dbhz``)
     - No cycle slip, RMS code error at most 0.05 chip and 1.5 times the
       textbook jitter (0.0403 chip), at 30 dB-Hz and 20 Hz/s, ``fll_en = 0``
     - 0 of 12 runs slip in 800 ms, RMS code error 0.0467 chip over
       3,600 epochs, 1.16 times the textbook jitter (1.20 times at the
       programmed bandwidth)
     - 0 of 2,000 runs slip in 800 ms, RMS code error 0.0421 chip, 1.04
       times
     - pass
   * - track_30dbhz_fll (``make test-track_30dbhz_fll``)
     - The same with the host default, ``fll_en = 1``
     - the same 12 runs, figure for figure
     - the same as above, the pull-in never starts on these runs
     - pass
   * - track_dll_pullin (``make test-track_dll_pullin``)
     - At 45 dB-Hz, channels started 0.3 chip ahead and 0.3 chip behind
       end within 25% of a first-order loop at the programmed 1.006 Hz
       after 100 ms (0.202 chip over the last five epochs)
     - +0.151 and -0.144 chip, 25% and 29% short of the first-order loop
     - +0.148 and -0.149 chip (floating point, 200 runs each)
     - fail

The RTL tracks without a slip, and its code error is 11% above the
floating-point model's. Two things stand behind that gap.

* The implementation loss is larger than the model's 0.2 dB. From the
  early, prompt and late powers of the 12 runs we measure a signal to noise
  ratio per dump of 0.69 to 0.86 where 30 dB-Hz would give 1.0, about
  1.2 dB of loss from the 3-bit samples and the rounded correlation peak.
  At the C/N0 the runs actually see, the textbook jitter at 1.084 Hz is
  about 0.050 chip.
* The noise power in the taps is not exactly ``NZ``. We measure 0.99 to
  1.12 times ``NZ``, depending on the PRN, and the excess reads as signal
  power, so the loop gains of those channels are up to 15% low at 30 dB-Hz.

Per-run means of the code error reach 0.086 chip. With a time constant of
about 0.23 s a 300 ms window holds little more than one independent sample
of the slow error, so run means of that size are expected.

Before the weak-block rule stopped the PLL and DLL only after two weak
blocks in a row, the same runs gave 0.0430 chip (1.10 times the textbook
jitter at the bandwidth measured then), because a single false weak block
then held the DLL for 20 ms as well. The loop specification (Carrier modes)
gives the reason for the change, a slip rate of the floating-point model of
0.175% of 800 ms runs with the old rule and 0.09% with the new.

The pull-in test fails in the model as well as in the RTL. The DLL
discriminator is divided by the prompt's signal power at the current code
error, ``s (1 - |e|)^2``, which is half the peak power at 0.3 chip, so the
loop closes a large error about 1.4 times faster than a first-order loop of
the programmed bandwidth. Near the peak, where the tracking target is
measured, the slope is one.

Measured from the start, as this page did before, the same model gives an
RMS code error of 0.035 chip over 300 ms, 84% of its steady value, and the
earlier loop with its slope falling to a seventh at 30 dB-Hz showed far
less. That is why the runs now settle first.

Loop engine measurements
------------------------

The loop engine's own tests (``dv/unit/loop``) play dumps made by the
testbench's channel model through gnl_loop and compare every output with the
bit-exact model of the loop specification, then hold the results to the
figures below. The model's expected outcome is the same check run on the
model's own outputs.

.. list-table::
   :header-rows: 1

   * - Test (make target)
     - Check
     - RTL
     - Model
     - Result
   * - loop_bn_30, loop_bn_35, loop_bn_45 (``make test-loop_bn_30`` and so on)
     - DLL noise bandwidth within 25% of the programmed 1.006 Hz, from
       four channels of 25 s each at 30, 35 and 45 dB-Hz
     - 1.084, 1.155 and 1.029 Hz, bit for bit with the model
     - the same
     - pass
   * - loop_fll_pullin (``make test-loop_fll_pullin``)
     - Four hand-offs at 35 dB-Hz, started 30 Hz off with ``fll_en = 1``,
       lock within 1 s and stay locked to 2 s
     - locked by the status reads at 200 to 250 ms and held to 2 s, bit for
       bit with the model
     - the same
     - pass
   * - loop_pullin_35_242 (``make test-loop_pullin_35_242``)
     - 20 hand-offs at 35 dB-Hz, the true Doppler 242 Hz off the handed-off
       bin centre, 20 Hz/s ramp: lock within 1.2 s and hold it for 1 s,
       no slip
     - all 20 lock and hold, after 350 ms median and 960 ms worst, phase
       within 0.12 cycle of its value at lock, bit for bit with the model
     - 997 of 1,000 floating-point runs, 339 ms median
     - pass
   * - loop_pullin_35_100 (``make test-loop_pullin_35_100``)
     - The same 100 Hz off
     - all 20, 270 ms median, 760 ms worst, 0.10 cycle
     - 1,000 of 1,000, 319 ms median
     - pass
   * - loop_pullin_33_242 (``make test-loop_pullin_33_242``)
     - The same at 33 dB-Hz and 242 Hz off, within 1.5 s
     - all 20, 400 ms median, 760 ms worst, 0.12 cycle
     - 994 of 1,000, 399 ms median
     - pass
   * - loop_pullin_33_100 (``make test-loop_pullin_33_100``)
     - The same at 33 dB-Hz and 100 Hz off, within 1.5 s
     - all 20, 460 ms median, 1,020 ms worst, 0.13 cycle
     - 996 of 1,000, 399 ms median
     - pass
   * - loop_outage_35 (``make test-loop_outage_35``)
     - Eight locked channels at 35 dB-Hz and 20 Hz/s lose the signal for
       500 ms: lock again within 0.3 s of its return and hold it for 1 s,
       no pull-in, and the loops held as the state table says on every
       dump of the gap
     - relock after 40 to 120 ms, all held, no state-table break in 4,000
       gap dumps (2,700 of them coasting after two weak blocks), ``acc``
       moved by 0.9 to 11.4 Hz/s (see below), bit for bit with the model
     - the same
     - pass
   * - loop_reset_gains (``make test-loop_reset_gains``)
     - The register package's reset words equal the specification's table
       for both bands, and four L1 and four L5 host starts at 35 dB-Hz and
       20 Hz/s with them lock within 1.2 s without a slip, with an RMS code
       error within 0.05 chip
     - equal; L1 locks after 60 to 100 ms and L5 after 60 to 187 ms, RMS
       code error 0.018 chip (L1) and 0.020 L5 chip, lock held 1 s in all
       eight, bit for bit with the model
     - the same
     - pass
   * - loop_halfslip (``make test-loop_halfslip``)
     - A half-cycle slip at mid-bit after bit sync is counted once
     - 0 before, 1 after, bit for bit with the model
     - 0 before, 1 after
     - pass
   * - loop_bitsync (``make test-loop_bitsync``)
     - L1 bit sync with the data edge on bins 7, 15, 3 and 19
     - bit sync on the right edge on all four, bit for bit with the model
     - bit sync on the right edge on all four
     - pass
   * - loop_sidelobe (``make test-loop_sidelobe``)
     - Replicas held 0.5, -0.5 and 0.75 chip off the peak set the sidelobe
       flag, 0.25 chip does not
     - as expected, bit for bit
     - as expected
     - pass
   * - loop_seed_l5 (``make test-loop_seed_l5``)
     - Four seeds from an L1 channel on a noise-free signal start within
       0.02 L5 chip of the true L5 phase
     - errors of 0.00001 to 0.00002 L5 chip
     - the same
     - pass
   * - loop_l5_nh (``make test-loop_l5_nh``)
     - Host-started L5 channels on the NH20 pilot reach bit sync on the
       right NH phase and read C/N0 within 1 dB at 40 dB-Hz
     - 40.11 to 40.20 dB-Hz, bit for bit
     - the same
     - pass

The hand-off runs start with the code up to a quarter chip off, as a half-chip
code bin leaves it, and a run ends once it has held lock for 1 s. The lock
flag is the correlation record's, which follows the carrier mode, and a slip
is a move of half a cycle in the carrier phase error after the first lock.
All 80 RTL runs pass, but the floating-point model shows that at 33 dB-Hz
about 0.5% of hand-offs still miss (lock after 1.5 s, or a lock lost within
the second), so "every run" holds to that rate and not absolutely.

The outage runs keep every rule of the specification's state table, but
``acc`` is not wholly held while the signal is gone. The block in which the
signal goes is never weak, because the flag only holds the block after it,
and a noise block that happens not to be weak still counts while the mode is
lock, which lasts about five blocks until the lock metric falls below half
the threshold. Over the eight gaps ``acc`` moved by 0.9 to 11.4 Hz/s this
way. The relock within 0.3 s was not affected.

The bandwidth is measured from the loop's response to its own code error.
With ``x`` the true code error at each dump and ``u`` the DLL's share of
the code rate that the loop engine sends back (in chips per second), we fit
``u = K (x + v)``, take ``v`` as the equivalent code noise at the
discriminator and form ``Bn = var(x) / (2 T var(v))``. The first second of
each run is left out. Over 100,000 dumps the estimate scatters by about 5%.

Galileo E1
----------

E1 channels are held to the same tracking target in the same harness,
``track_e1_30dbhz`` (``make test-track_e1_30dbhz``). Each stream carries three
E1-B and three E1-C signals at 30 dB-Hz under a 20 Hz/s ramp, each on its
own random 4,092-chip code, which the testbench writes into gnl_code's code
memory at ``mem_base`` 0, 128 and so on before the starts. The signals
follow the open service's CBOC(6,1,1/11) modulation, with a random data
symbol per 4 ms code period on E1-B and the 25-chip secondary code on E1-C
at a random phase. The testbench drives the secondary code and its length
(``E1_SEC_CODE`` and ``E1_SEC_LEN``) and the move limit into gnl_trk and
gnl_loop as gnl_time would. Every channel starts at the true phases and
rates with ``fll_en = 0``, and runs 500 ms of settling and 300 ms measured,
as on C/A. Two streams give six E1-B and six E1-C runs.

The tap set, the loop fields and the move limit are options of
``gen_track.py`` (``--taps``, ``--loop FIELD=VALUE`` and ``--jump-limit``),
and the test line in ``dv/track/tests.txt`` holds the E1 configuration. The
test now runs the second configuration below. The first is the interface's
usual E1 taps with the L1 reset loop, and the same streams were also run at
+-64/256 with the reset loop to tell the two causes of the first miss apart.

==================  =====================  ======================  =====================
Setting             First run              Diagnostic run          Second run (the test)
==================  =====================  ======================  =====================
Taps 0 and 6        +192, -192             +192, -192              +192, -192
Taps 1 and 5        +128, -128             +128, -128              +128, -128
Taps 2 and 4        +26, -26               +64, -64                +64, -64
pll_k1, pll_k2      3612, 9725 (18 Hz)     3612, 9725 (18 Hz)      3211, 7684 (16 Hz)
dll_k1              66 (1.006 Hz)          66 (0.604 Hz)           110 (1.007 Hz)
lock_thresh         32768 (0.5)            32768 (0.5)             22938 (0.35)
alpha_log2, fll_k1  5, 1312                5, 1312                 5, 1312
Move limit          6                      6                       6
==================  =====================  ======================  =====================

A run fails on a carrier slip as on C/A, on a code error beyond a third of a
chip at any epoch (the BOC main peak crosses zero there), and on any
half-chip move, whether a correlation record reports it or the final status
counts it, because the loop specification puts false moves hours apart at
30 dB-Hz. The measurement records must carry the channel's signal type, and
on E1-C every epoch with the secondary phase known must name the true
secondary chip.

The textbook jitter is the formula above with the BOC(1,1) peak
``1 - 3|x|`` (sine phase, for spacings up to half a chip) in place of the
C/A triangle, which divides the spacing term by three and turns ``2 - D``
into ``2 - 3D``:

.. math::

   \sigma = \sqrt{\frac{B_n}{2\,C/N_0}\,\frac{D}{3}\left(1 + \frac{2}{T\,C/N_0\,(2 - 3D)}\right)}\ \text{chips}

D is the programmed spacing of taps 2 and 4, T = 1 ms and C/N0 = 30 dB-Hz.
``B_n`` is the E1 DLL bandwidth measured on the bit-exact loop model at the
test's own taps and loop fields. The check repeats the draw of the
``loop_e1_bn_30`` run (two E1-B and two E1-C channels, 25 s each, seed 130)
with them. A channel that loses lock holds its DLL on weak blocks, so each
channel counts only up to its first unlocked dump or move after the first
second.

The loop's discriminator constant is set for the filtered BOC peak at
+-26/256, where its slope K is 8.879. At another spacing the DLL gain moves
with K, which is 5.333 at +-64/256, so ``dll_k1 = 66`` programs 1.006 Hz at
+-26/256 but 0.604 Hz at +-64/256, and ``dll_k1 = 110`` programs 1.007 Hz
there. The check prints the programmed bandwidth with this factor, from the
same shape computation as ``dv/bin/e1_loop_figures.py``.

The figures include what the CBOC signal gives away against the BOC(1,1)
replica (0.41 dB) and what the 4.092 Msps stream does to the BOC peak (its
height falls to 0.703 of the unfiltered one, against 0.75 for the replica
itself), because the formula assumes a wide front end and a BOC(1,1) signal.

``make track-e1-figures`` runs the test and then prints, beside the RTL
figures, 480 runs of the same length on the bit-exact loop model at the
test's taps and loop fields, fed with dumps made from the CBOC correlation
shape (``gen_loop.py``'s E1 channel model, as in the loop engine's E1
tests). The model has no requantizer and no sample grid. The target also
computes the grid bias described below and prints the RTL's RMS code error
with that bias taken out. These figures take about 300 CPU seconds and
decide nothing, so the test's own check (``make test-track_e1_30dbhz``)
leaves them out. It is ``run_track.py --reuse --model-figures`` in the
test's build folder. ``run_track.py --model-only RUNS`` runs only the model
side at the configuration of a ``truth.json``, which is how we try settings
before an RTL run.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run (make target)
     - RTL, 12 runs
     - Model, 480 runs
     - Result
   * - First run, ``make test-track_e1_30dbhz`` at the first configuration
     - 1 slip (an E1-C carrier, while unlocked), no code slip or move,
       RMS code error 0.0203 chip, 2.16 times the textbook jitter of
       0.0094 chip (measured 1.070 Hz)
     - 15 slips, no move, RMS code error 0.0118 chip, 1.25 times
     - fail
   * - Diagnostic run, the first run's streams at +-64/256 (commands below)
     - 3 slips (two E1-B Costas half cycles below 300 Hz Doppler and the
       same E1-C channel), no code slip or move, RMS code error
       0.0130 chip, 0.76 times the textbook jitter of 0.0170 chip
       (measured 0.696 Hz)
     - 14 slips, no move, RMS code error 0.0147 chip
     - fail
   * - Second run, ``make test-track_e1_30dbhz``
     - 1 slip (an E1-B Costas half cycle at 193 ms, in the settling time),
       no code slip or move, RMS code error 0.0179 chip, 0.85 times the
       textbook jitter of 0.0210 chip (measured 1.059 Hz)
     - 12 slips, no move, RMS code error 0.0190 chip, 0.91 times
     - fail
   * - Third run, ``make test-track_e1_30dbhz`` on the release RTL, with
       the E1 data decision from the code period's prompt sum
     - 1 slip (the same E1-B run, carrier error up to 0.59 cycle), no code
       slip or move, RMS code error 0.0179 chip, 0.87 times the textbook
       jitter of 0.0207 chip (measured 1.029 Hz)
     - 1 slip, no move, RMS code error 0.0189 chip, 0.91 times
     - fail

The third run took 1,176 CPU seconds on the shared machine under a load of
17 to 30. The new data decision took the model's slips from 2.5% to 0.2% of
its runs, but the RTL run at -274 Hz still slips. Its low code Doppler holds
it at one sample grid phase, whose loss the model's dumps leave out (see
below).

The second run took 853 CPU seconds and 27.5 minutes of wall time on the
shared machine under a load of about 21, of which the two streams took
8.4 minutes at two at a time. The rest is the check's model work: the 25 s
bandwidth draw, the 480 model runs and the grid-bias tables. The diagnostic
run took 957 CPU seconds by hand, with the same steps. The first run's
figures are those recorded when the test was added, with the bandwidth of
``loop_e1_bn_30`` itself, and its CPU time was not recorded. The model columns of the table come from those runs, when the
test's check still printed them. It now leaves the model runs and the
grid-bias tables to ``make track-e1-figures``, and pinned to two loaded
cores the test took 443 CPU seconds against 729 with them.

The diagnostic run was made by hand with the test's build, in a folder of
its own:

.. code-block:: text

   python3 dv/track/gen_track.py --signal e1 --streams 2 --channels 6 --seed 310 \
       --settle-ms 500 --ms 300 --taps 192,128,64,0,-64,-128,-192
   ln -s <build>/tests/track_e1_30dbhz/obj obj
   python3 dv/track/run_track.py

Its bandwidth was measured afterwards with the same rule as the test's. The
fit without the rule took a channel that had lost lock and came out at
0.001 Hz, which is why the rule is there.

Two faults stand behind the first miss, and neither is a difference between
the RTL and its models. Every E1 dump and update of gnl_trk and gnl_loop is
compared bit for bit in their own tests.

The first is a bias of the narrow early-minus-late pair that depends on
where the sample grid falls on the chips. The 4.092 Msps stream has exactly
four samples per chip, and the subcarrier changes sign every two samples.
With noise-free E1-C samples and an ideal replica that takes the mean of the
BOC(1,1) waveform over each sample, the zero of early minus late at +-26/256
moves with the grid phase (the code phase of a sample edge, in quarters of
a chip) as below.

============  ========================
Grid phase    Zero of E - L (chip)
============  ========================
0             0
1/8           -0.017
1/4           -0.028
3/8           -0.030
1/2           0, the middle of a flat stretch
5/8           +0.030
3/4           +0.028
7/8           +0.017
============  ========================

A channel whose code Doppler is large sweeps the grid phase many times within
the DLL's time constant and the bias averages out. Below about 300 Hz the
grid phase takes over a second per cycle, and the replica follows the bias.
In the first run the two low-Doppler runs, at 96 Hz and -274 Hz, have mean
code errors of +0.044 and -0.028 chip over their windows. With the bias
taken out the pooled RMS falls from 0.0203 to 0.0135 chip (1.43 times). The
worst bias over the grid phase is 0.062 chip at +-13/256, 0.030 at +-26/256,
0.012 at +-38/256, 0.003 at +-51/256 and zero at +-64/256, where early and
late lie exactly two samples apart. At +-85/256 it grows again to 0.022
chip. The diagnostic run confirms it: at +-64/256 the same two runs have
means of -0.011 and -0.008 chip, and the pooled RMS is 0.0130 chip.

The second fault is the carrier loop at 30 dB-Hz on E1. The prompt of a
CBOC signal against the BOC(1,1) replica on the 4.092 Msps stream loses
1.5 dB (E1-B) and 1.8 dB (E1-C) of signal to noise ratio on average, where
a C/A prompt loses 0.4 dB, so the 18 Hz PLL works close to its threshold.
The loss also depends on the grid phase. With sample edges on the chip
edges it is 0.41 dB, and with the edges an eighth of a chip off it is
2.27 dB (E1-B) and 2.63 dB (E1-C), because every other sample then straddles
a subcarrier or chip edge. A channel with little code Doppler stays at one
grid phase for seconds, and the requantizer adds its own loss, so the RTL
runs report 26.4 to 28.8 dB-Hz in their status. The model's dumps carry the
average loss only, so it slips less often than the RTL. In the first run 15
of 480 model runs slipped (3.1%), all while the lock flag was clear, and
the RTL run that slipped (E1-C at 2,324 Hz) held lock for one block at
80 ms and never again. In the diagnostic run the same channel slipped and
so did the two low-Doppler E1-B runs.

The second configuration removes the grid bias and brings the RMS code
error within the target, 0.0179 chip against a limit of 0.0315 chip, but the
test still fails on one carrier slip. The run that slipped is the E1-B
channel of stream 0 at -274 Hz and -20 Hz/s. It held lock from about 50 ms
to 100 ms and lost it until about 320 ms, and in that time its carrier
error went from 0.18 to 0.52 cycle. It then locked again
half a cycle off, which the Costas loop cannot tell apart. The model slips
in 2.5% of its runs, all after a lock was lost. Most model slips fall 150 to
300 ms after the start, while the third integrator is still learning the
ramp. A narrower PLL lowers the noise but lengthens that transient, and on
the model (240 runs each) 14 Hz and 18 Hz with a threshold of 0.35 slipped
in 2.5% and 2.1% of runs, 16 Hz with 0.25 in 1.2%, and 12 Hz with 0.5 in
27%. At 2% per run twelve runs come out clean about four times in five, but
the RTL slips more often than the model (5 of 36 runs over the three
configurations, all on the same two streams), because of the losses the
model leaves out. Meeting the
target needs more carrier margin on E1 at 30 dB-Hz than the host's loop
fields give.

A long run on the model also shows what a lost lock costs on E1. In the
25 s bandwidth draw one E1-C channel loses lock at 13.9 s and stays mostly
unlocked. With two weak blocks in a row its DLL holds, so the code follows
only the carrier aid, and its code error grows to 0.57 chip by 24.5 s,
where the move counter fires. E1 has no pull-in or acquisition to bring it
back.

Running the tests
-----------------

``gen_track.py`` writes the streams and ``truth.json`` in the test's build
folder. The test's own simulation is a 5 ms run of stream 0, which shows that
the harness comes up cleanly. ``run_track.py`` then runs the two full streams
at once (``TRACK_JOBS`` sets how many, 2 by default) and, while they run,
repeats the ``loop_bn_30`` measurement (``loop_e1_bn_30`` for E1, at the
test's own configuration) on the bit-exact model to get the bandwidth. It
prints a line per run and the summary. The pull-in test runs its single
stream as the test's own simulation and only analyses it afterwards.

An 800 ms stream is 19.7 million core cycles. With the harness built at -O2
with link-time optimization (see the CI section of the verification plan),
``make test-track_30dbhz`` took 205 CPU seconds pinned to two cores of the
loaded 8-core machine, with the same records as at the slower pair rate
before (319 CPU seconds).

.. code-block:: text

   python3 dv/bin/run_tests.py track_30dbhz
   python3 dv/bin/run_tests.py track_30dbhz_fll
   python3 dv/bin/run_tests.py track_dll_pullin
   python3 dv/bin/run_tests.py track_e1_30dbhz
