Front end (gnl_fe)
==================

gnl_fe takes the 4-bit I and Q codes of both bands in the sample clock, carries
them into the core clock through one asynchronous FIFO, and numbers every
sample with the 64-bit sample counter SC. In the core domain each band gets DC
removal, an input histogram that drives an AGC word back to its RF chip, and
flags for stuck and saturated ADC bits. The FIFO itself is described in the
library specification.

Sample domain
-------------

On every rising edge of ``i_sample_clk`` the codes of both bands enter a
two-stage delay line, and ``i_time_mark`` enters a two-flop synchronizer. The
mark flag is the rising edge of the synchronized mark, so a long mark pulse
flags one sample. The delay line matches the synchronizer, so the flag lands
on the sample taken at the same edge that first saw the mark high. Written
as edges k of the sample clock, with c[k] and m[k] the codes and mark sampled
at edge k, the word offered to the FIFO at edge k + 2 is

* codes c[k],
* tmark = m[k] and not m[k - 1].

A sample reset clears the delay line and the synchronizer, so the values above
count as zero for edges taken in reset. One word is offered at every edge,
and the FIFO takes it whenever its write side is running and not full.

The FIFO word holds the L1 codes, the L5 codes and the mark bit (fifo_word_t
in gnl_pkg). The FIFO adds the lost bit. With EN_L5 = 0 the L5 codes are not
stored at all.

Core domain
-----------

The core pops a word when the FIFO offers one and at least three cycles have
passed since the previous pop. It presents the word two cycles after the pop,
with ``o_smp_valid`` high for one cycle. Samples are therefore at least three
core cycles apart, which is the rate gnl_imit and gnl_dec are built for. In the
product a sample arrives every twelve cycles. With a sample clock faster than a
third of the core clock the FIFO fills and overflows, and the loss is reported
as below.

SC counts popped samples. The first sample after a core reset has SC 0, and
every later sample has the SC of the previous one plus one. ``o_sc`` is the SC
of the sample presented with ``o_smp_valid``. SC is not reset by a sample reset
alone, so it keeps counting across the gap.

.. list-table:: Core-side outputs
   :header-rows: 1

   * - Port
     - Meaning
   * - o_smp_valid
     - One-cycle strobe of a sample.
   * - o_smp_l1, o_smp_l5
     - DC-removed sample (iq_t, SMP_W = 10 bits, SMP_FRAC = 4 fractional bits).
   * - o_sc
     - SC of the sample, held until the next one.
   * - o_smp_tmark
     - The sample carries the time mark.
   * - o_evt.tmark
     - Same as o_smp_tmark.
   * - o_evt.samples_lost
     - With o_smp_valid. The sample is the first one after samples were dropped in the FIFO.
   * - o_evt.sample_restart
     - One-cycle pulse. The sample domain went through reset and the FIFO was reset as a whole.
   * - o_status[b]
     - Status of band b (fe_band_status_t).
   * - o_agc_l1, o_agc_l5
     - AGC words in the sample domain.

DC removal
~~~~~~~~~~

Each band and component (I and Q) has its own loop. An ADC code c (-8 to 7)
enters as x = 16c. The estimate is kept in a signed accumulator A of 25 bits
with 15 fractional bits below the sample LSB, and A is 0 after a core reset.
The loop is counted in samples, not cycles. With samples numbered n in the
order they leave gnl_fe, A[n] is the accumulator after the update of sample
n, and A[n] = 0 for every n below the first sample after a core reset. With
k = ``i_cfg[b].dc_shift``, b[n] the blank decision that gnl_imit returns for
sample n, e[n] the escape flag of sample n (0 in normal operation, see
"Escape from blanking" below), and ``>>`` an arithmetic shift (rounding toward
minus infinity), every sample n does

.. code-block:: text

   dc[n] = (A[n-2] + 2^14) >> 15
   y[n]  = x[n] - dc[n]                              (output, never saturates)
   A[n]  = A[n-1]                                    if b[n] = 1 and e[n] = 0
   A[n]  = A[n-1] + ((x[n] * 2^15 - A[n-1]) >> k)    otherwise

So the output of sample n subtracts the estimate after the updates of the
samples up to n - 2, and a sample that the blanker removes leaves A as it
was. Without the hold, the loop follows a pulse train, and the estimate that
is then subtracted leaves a waveform locked to the pulses in every sample
that the blanker keeps. It repeats every millisecond, so the same code and
Doppler cells see it in every test, and a noise peak can pass verification.

For k = 0 the loop is off and A is held at 0, so y = x. For example, with
k = 6, A = 0, no blanking and a steady code of 3, the first update gives
A = 24,576, and the outputs are 48, 48, 47, 47 and so on. If the first of
those samples is blanked, the first update comes one sample later and the
outputs are 48, 48, 48, 47.

The rule holds for any gap of three or more core cycles between samples, so
a test at one sample every third cycle and the product at one every twelfth
give the same outputs. The update of sample n waits for b[n], which arrives
BLANK_LAT (2) cycles after the output of sample n, so it is applied when
sample n + 1 enters and is rounded in time for sample n + 2. A change of
dc_shift takes effect within two samples of the write. Which sample first
uses the new value is not specified, so bit-exact tests keep dc_shift steady
while samples flow.

The estimate is rounded to the nearest LSB. Truncating it would leave every
output half an LSB (1/32 of an ADC step) high on average. With a strong tone
the AGC brings the noise down to about 0.4 of a step, and that offset then
survives the notch and decimation as a DC line about 10 dB below the noise,
which correlates with the code into the same cells every millisecond and can
pass verification as a weak signal.

Both x and dc lie between -128 and 112, so y fits in 10 bits without
saturation. ``o_status[b].dc_i`` and ``dc_q`` show dc of the next sample,
which is (A[n-1] + 2^14) >> 15 once sample n has been processed.

Signal loss
^^^^^^^^^^^

The loop is a first-order high-pass filter with its corner at
2^-k x 40.92 MHz / 2 pi. A fast loop takes away the low-frequency part of
the C/A main lobe and bends the correlation peak. The table gives the drop of
the best 1 ms cell of a C/A signal in the acquisition search against an ideal
DC removal. It was computed in double precision through the sample path and
acquisition models for the 48 dB-Hz peak-order stimulus (PRN 3, code phase
1,011.4 chips) by ``dv/stats/order_loss.py``, which is run by hand and has
no make target. The script delays the estimate by two samples, as above.

.. list-table::
   :header-rows: 1

   * - dc_shift
     - Corner
     - Loss of the best 1 ms cell
   * - 4
     - 407 kHz
     - 5.41 dB
   * - 6
     - 102 kHz
     - 1.45 dB
   * - 10
     - 6.4 kHz
     - 0.03 dB

We recommend dc_shift of at least 10 on any band that feeds acquisition or
tracking. At 10 the loop still settles in about 1,000 samples (25 us), far
faster than the DC of an RF chip drifts. Smaller values are for bring-up
only. The statistical acquisition trials run at 10 and the tracking tests at
12. The reset value of FE_CFG0 is 0, which leaves the loop off, so software
must set dc_shift before it starts a search.

Escape from blanking
^^^^^^^^^^^^^^^^^^^^

The blanker decides on the DC-removed sample, so an offset larger than the
blank threshold with little noise gets every sample blanked, and a loop that
held on every blanked sample would never remove it. This happens when a
component sticks near an end code, or when the RF chip changes its gain while
the blanker runs and the DC steps. The loop therefore escapes the way the
histogram does. While the histogram windows are mostly blanked, it takes every
sample and ignores the blank decision until the blanking stops.

The escape uses the histogram window and limit (``agc_win_log2`` = W and
``agc_blank_limit`` = L) and has no setting of its own. A window is mostly
blanked when its count of blanked samples B exceeds floor(L x 2^W / 256),
which is the same test that publishes the window's full counts (see
Histogram). The flag of sample n is

* e[n] = 1 when the last window that ended before sample n was mostly blanked,
* e[n] = 0 when it was not, and for every sample before the first window end after a core reset.

The flag changes only between windows, which are aligned to SC. The escape
starts with the first sample of the window after a mostly blanked window,
whose SC has its low W bits all zero. It ends with the last sample of the
first window that is not mostly blanked, whose SC has its low W bits all
ones. B counts the blanker's decisions b[n], which the escape leaves as they
are, so gnl_imit still removes those samples and the histogram still leaves
them out of its passed counts. For example, with W = 7 and L = 128, a window
with 65 or more blanked samples puts the whole next window into the escape,
and the first later window with 64 or fewer ends it.

The flag is kept whatever the value of dc_shift. With k = 0 it is still
computed and shown, and A stays at 0. Which window first uses a new W or L
is not specified, so bit-exact tests keep both steady while samples flow. A
core reset clears the flag and the count. A sample reset alone
keeps both, like the rest of the histogram state, because the gap falls
inside a window.

Software sees the flag as ``dc_escape`` in ``fe_band_status_t`` (bit 17 of
FE_STATUS). It shows e of the next sample and changes together with hist. A
flag that stays set means that every window is mostly blanked. The cause can
be a strong tone, a stuck component or a threshold below the noise, and in
each case the DC loop then runs on every sample, as with the blanker off.

Pulses never start the escape at the recommended settings, which are L = 128
and W of 7 or more on every band whose blanker is enabled. The 10% duty case
of gnl_imit (41 samples in every 410, hold-off 4) blanks 45 samples per
pulse. The table gives the most blanked samples that any window can hold,
against the limit at L = 128.

.. list-table::
   :header-rows: 1

   * - W
     - Most blanked samples from pulses
     - Limit at L = 128
   * - 7
     - 45
     - 64
   * - 8
     - 45
     - 128
   * - 9
     - 90
     - 256
   * - 10
     - 135
     - 512
   * - 11 to 15
     - 11% of the window
     - 1,024 to 16,384

The pulse trials (stats_acq_pulse and stats_acq_false_pulse) run at W = 10
and L = 128 with T = 100, where noise alone blanks a few percent of the
samples. Their windows stay far below the limit, so the escape never starts
and the loop runs as it did before the escape existed. The tone trials leave
the blanker off. Note that at the reset values (W = 0 and L = 0) a window is
one sample with a limit of 0, so every blanked sample puts the next sample
into the escape, and the loop follows all but the first sample of each pulse.

Recovery
^^^^^^^^

Take a band with a steady offset and no noise, where every sample from sample
s on is blanked. This is the blanker enabled from reset with the offset above
its threshold, or a DC step above the threshold while the blanker runs. Let
N = 2^W, M = floor(L x N / 256), T the blank threshold, H the hold-off, and D
the magnitude of the error x - dc at sample s, the larger of I and Q, in
sample LSBs. The recovery has three parts:

* the loop holds until the window after the first mostly blanked one begins, at most N + M samples,
* in the escape the error falls by a factor of (1 - 2^-k) per sample, J = ceil(2^k x ln(D / T)) updates bring it to T or below, and the blanker removes at most H + 1 samples after the last of them (one for the lag of dc, then the hold-off),
* the escape ends with the first window that is not mostly blanked, at most 2N - M samples after the last blanked sample.

So from sample s on, at most 3N + J + H samples pass before the escape has
ended, every later sample is passed and the error is T or below. The bound
holds for k up to 14. With noise on the codes, T in J is replaced by T less
the largest excursion of the noise.

Pulses that arrive during the escape enter the loop. Take pulses of P samples
every R samples whose codes lie at most V sample LSBs from the offset, and
a = 1 - 2^-k. They move the error by at most B_p = V x (1 - a^P) / (1 - a^R),
so J is computed with T - B_p in place of T, which needs B_p below T. The
pulses also count in the window that ends the escape, which adds M, so the
bound becomes 3N + M + J + H samples at the recommended settings, where the
pulses alone never make a window mostly blanked. After it, only the pulses and their
hold-off are blanked, and the normal loop removes what is left of B_p.

For example, take k = 10, T = 100 and H = 4, and an I component that steps
from a settled code of 0 to a steady 7 (D = 112). Then J = ceil(1,024 x
ln 1.12) = 117. At the reset window (W = 0) the bound is 3 + 117 + 4 = 124
samples (3.0 us). At W = 10 and L = 128 it is 3,072 + 117 + 4 = 3,193
samples (78 us). A code stuck at -8 (D = 128) gives J = 253 and bounds of 260
and 3,329 samples.

With the 10% pulses at code 7 (P = 41, R = 410), k = 10, T = 70, W = 7 and
L = 128, a step from a settled code of 0 to code -6 (D = 96, V = 208) gives
a^P = 0.961, a^R = 0.670, B_p = 24.7 and J = ceil(1,024 x ln(96 / (70 -
B_p))) = 771, so the bound is 384 + 64 + 771 + 4 = 1,223 samples (30 us).

Stuck and saturated bits
~~~~~~~~~~~~~~~~~~~~~~~~

A stuck window ends with every sample whose SC has its low
``stuck_win_log2`` bits all ones (every sample when the field is 0). Over a
window the unit records, for each of the eight code bits {I[3:0], Q[3:0]},
whether it was seen at 0 and at 1, and whether any I or Q code was -8 or +7.
At the end of the window, which includes the ending sample,

* ``stuck`` bit n is set when code bit n did not take both values (bits 7 to 4 are I[3:0], bits 3 to 0 are Q[3:0]),
* ``saturated`` is set when a code of -8 or +7 was seen.

Both fields hold until the next window ends and are 0 after a core reset. The
first window after a reset may be shorter. Windows are aligned to SC, so a gap
from a sample reset falls inside a window.

Histogram
~~~~~~~~~

The histogram counts the folded magnitude of the raw codes in eight bins. A
code c with bits c[3:0] goes to bin c[2:0] when c[3] is 0 and to bin
~c[2:0] when c[3] is 1, so bins 0 to 7 hold the codes {0, -1}, {1, -2} and so
on up to {7, -8}. I and Q of a sample are both counted.

gnl_imit returns its blank decision for every sample on ``i_blank[b]`` with
``i_blank_valid[b]`` exactly BLANK_LAT (2) core cycles after ``o_smp_valid``.
The raw codes wait in a matching delay line and are counted only then. For
every window the unit keeps two sets of counts and the number of blanked
samples B:

* the passed counts take samples whose blank decision is 0,
* the full counts take every sample.

A histogram window ends with every sample whose SC has its low
``agc_win_log2`` bits all ones. With W = ``agc_win_log2`` and
L = ``agc_blank_limit``, the window is published from

* the full counts when B > floor(L x 2^W / 256),
* the passed counts otherwise.

So L is the largest blanked share of a window, in units of 1/256, for which
blanked samples stay out of the histogram. The exception exists because a
strong tone that gets every sample blanked would otherwise leave the
histogram empty and freeze the AGC at too high a gain. A pulse train of 10%
duty stays under a limit of 128 (one half), so its pulses never reach the AGC.
The DC loop applies the same test to decide its escape from blanking, one
window later.

Each count saturates at 65,535. This matters only for W = 15, where one bin can
receive 65,536 codes. The published ``hist`` holds until the next window ends
and is 0 after a core reset.

AGC
~~~

The AGC word is a gain code from 0 to 255, where a larger word means more
gain. When ``agc_en`` is 0 the word follows ``agc_manual``. When ``agc_en`` is
1 the word is stepped once per published window, using the published
histogram h:

.. code-block:: text

   metric = h[4] + h[5] + h[6] + h[7]
   metric > agc_target : word = max(word - agc_step, 0)
   metric < agc_target : word = min(word + agc_step, 255)
   otherwise           : word unchanged

The word is 0 after a core reset and starts from its current value when
``agc_en`` is set. ``o_status[b].agc_word`` shows it. The core resends the word
to the sample domain through gnl_sync_req_ack whenever the crossing is free, so
``o_agc_l1`` and ``o_agc_l5`` always change as whole words, follow the core
word within about ten sample clocks, and are 0 after a sample reset until the
next word arrives.

Latencies
~~~~~~~~~

Counted in core cycles from ``o_smp_valid`` of the sample that ends a window:

.. list-table::
   :header-rows: 1

   * - Result
     - Cycle
   * - stuck, saturated
     - 0
   * - dc_i, dc_q (dc of the next sample)
     - 2
   * - hist, dc_escape
     - BLANK_LAT + 2
   * - agc_word
     - BLANK_LAT + 5

Verification only compares the sequence of values, so these figures are given
for software that polls the status.

Configuration and status
------------------------

.. list-table:: fe_band_cfg_t
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - dc_shift
     - 4
     - DC loop shift k, 0 turns DC removal off.
   * - agc_en
     - 1
     - 1 runs the AGC loop, 0 drives agc_manual.
   * - agc_manual
     - 8
     - AGC word while agc_en is 0.
   * - agc_win_log2
     - 4
     - Histogram and DC escape window of 2^W samples.
   * - agc_target
     - 16
     - Target for the count of the upper four bins.
   * - agc_step
     - 3
     - AGC step per window.
   * - agc_blank_limit
     - 8
     - Largest blanked share of a window, in 1/256, for which blanked samples stay out of the histogram and the DC loop.
   * - stuck_win_log2
     - 4
     - Stuck and saturation window of 2^n samples.

.. list-table:: fe_band_status_t
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - agc_word
     - 8
     - Core-side AGC word.
   * - hist
     - 8 x 16
     - Published histogram, hist[n] is bin n.
   * - stuck
     - 8
     - Bits that did not toggle in the last stuck window.
   * - saturated
     - 1
     - A code of -8 or +7 was seen in the last stuck window.
   * - dc_escape
     - 1
     - The last histogram window was mostly blanked, so the DC loop takes every sample.
   * - dc_i, dc_q
     - 10 each
     - DC estimates, same scale as the samples.

Resets and events
-----------------

Each domain resets on its own synchronized reset. No port accepts a transfer
while the logic behind it is in reset.

.. list-table::
   :header-rows: 1

   * - Reset
     - Result
   * - sample alone
     - The FIFO is reset as a whole and words already in it may still be popped until the core side sees the request. Samples taken until the handshake closes are lost. The core keeps running, SC, DC, escape, histogram and AGC state are kept, and ``o_evt.sample_restart`` pulses once when the FIFO runs again. The lost samples are not counted in SC.
   * - core alone
     - Every core register clears, SC starts at 0 again and the FIFO is reset as a whole. The first sample after the handshake has SC 0. No sample_restart event.
   * - both
     - As a core reset.

The time mark flag travels with its sample, so its SC is exact to one sample.
A mark on a sample that is dropped by an overflow or a reset is lost with it.
``o_evt.samples_lost`` marks the first sample after a run of overflow drops and
never marks samples discarded by a reset, which sample_restart covers.

EN_L5 = 0 removes every L5 register and the L5 AGC crossing. The L5 ports
stay, the L5 outputs and status are 0, and the L5 configuration and blank
inputs are ignored.

Verification
------------

The testbench (``dv/unit/fe/tb_fe.sv``) drives bell-shaped random codes with a
DC offset, one L1 I bit stuck at 0 for the first half of the run, time marks
every 777 sample edges, and a blanker stand-in that answers BLANK_LAT cycles
after every sample, at random or by the gnl_imit threshold rule. It logs the ADC inputs, the words the FIFO accepts and
pops, every output sample and every status change. ``fe_model.py`` is written
from this specification and checks that each accepted word equals the delayed
input, that pops follow pushes except across a whole-FIFO reset, that the lost
bit marks exactly the overflow gaps, and then recomputes SC, the DC-removed
samples, the time marks, and the sequences of dc, stuck, saturated, hist and
AGC values for each core-reset epoch.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - fe_basic
     - 40,000 samples at 6.9 ns against 2.036 ns, AGC running.
   * - fe_blank_storm
     - Every fourth stretch of 700 samples is fully blanked, so windows use the all-samples rule.
   * - fe_sample_reset
     - Sample reset alone in mid-traffic, one sample_restart event, SC continues.
   * - fe_core_reset
     - Core reset alone in mid-traffic, SC restarts at 0 on the first sample after it.
   * - fe_both_resets
     - A core reset and later a sample reset, windows of 16 and 64 samples.
   * - fe_overflow
     - Sample clock at 5 ns, faster than a third of the core clock, so samples_lost events appear.
   * - fe_real_rate
     - Twelve core cycles per sample, DC removal off, manual AGC.
   * - fe_l1_only
     - EN_L5 = 0, dc_shift = 15, windows of 2^15 samples.
   * - fe_dc_pulses
     - Pulses of 41 samples in every 410 at code 7 on a steady DC offset, with a stand-in blanker that follows the gnl_imit rule (threshold 70, hold-off 4) on the output samples, so the DC estimate must hold through every pulse.
   * - fe_dc_pulses_noise
     - As fe_dc_pulses with noise on the codes and a sample reset in mid-traffic.
   * - fe_dc_escape_stuck
     - L1 I pinned at +7 and L5 I at -8 from reset with the blanker on, and again after a core reset. The escape must start, the estimate settle and the blanking stop within the recovery bound.
   * - fe_dc_escape_step
     - A DC step of -6 codes on every component just after a pulse, with no pulse inside the escape.
   * - fe_dc_escape_pulses
     - The same step under 10%-duty pulses at dc_shift 10 and 11, with a sample reset inside the escape, held to the bound with pulses.
   * - fe_dc_escape_duty
     - 10%-duty pulses alone at W = 7 and L = 128, which must never start the escape.
   * - fe_dc_escape_limit
     - Windows blanked to exactly the limit, one above and one below it, and L = 0 on L5.
