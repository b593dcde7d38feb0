Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each row below is a case that failed on the
plan as it then stood, with the fix that went into the design and the test or
run that covers it. The second table holds the cases of a later review of the
same plan. A row whose test is missing says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - A disabled channel's start pair is set 1,000 pairs ahead but the commit
       lands 1,500 pairs later, so the commit stays pending for good and every
       later write to the channel is refused.
     - high
     - A start pair less than the margin ahead is refused with its own cause,
       and a cancel bit drops a pending commit.
     - ``time_refusals``, ``time_cancel``, ``trk_cancel``
   * - O2
     - Narrowing a tracking channel's spacing copies the whole shadow, so the
       carrier rate steps back and the PLL slips.
     - high
     - Two commit groups. A configuration commit leaves rates and loop state
       alone.
     - ``trk_cfg_commit``, ``time_commit``, ``top_host_commits``
   * - O3
     - A false alarm's retry reuses the snapshot, picks the same peak and hands
       it to a channel that is still enabled.
     - high
     - A failed confirmation disables the channel and the next attempt always
       takes a new capture.
     - ``time_handoff``
   * - O4
     - A hand-off lands near chip 500 while the LFSRs sit at chip 0.
     - medium
     - A channel always starts on the first pair after a code epoch with its
       LFSRs at their initial state, and its first dump is marked partial.
     - ``loop_handoff``, ``trk_start_disable``
   * - O5
     - An alpha tracker with alpha a power of two averages at most two
       updates, a 40% error on the prompt at 30 dB-Hz.
     - medium
     - alpha = 1 - 2^-k, a shift and two adds, k up to 8.
     - ``loop_alpha``
   * - O6
     - The first cells of a pass's evaluation stream arrive before that pass's
       threshold is known.
     - low
     - The evaluation stream passes a fixed delay that covers the floor and
       threshold arithmetic.
     - ``acqh_l8_exact``, ``det_model_jobs``
   * - L1
     - A sample reset alone zeroes the FIFO write pointer while the read
       pointer stays, so stale samples are popped twice.
     - high
     - The FIFO is always reset as a whole by request and acknowledge, and a
       capture in progress ends with cause SAMPLE_RESTART.
     - ``lib_fifo_resets``, ``fe_sample_reset``, ``top_reset_alone``, ``top_acq_restart``
   * - L2
     - Two jobs name one channel and the second hand-off overwrites the first.
     - high
     - The channel is reserved at acceptance, and a job naming an absent,
       non-L1, enabled or reserved channel is refused.
     - ``time_handoff``, ``time_refusals``, ``top_host_refusals``
   * - L3
     - An acquisition record burst returns SLVERR, the ring stops, its jobs
       never end and the queue fills for good.
     - high
     - A stopped ring drops and counts records, and their jobs still end.
     - ``time_ring_error``, ``top_host_rings``
   * - L4
     - A loop update computed before a disable lands after a later hand-off
       and starts the channel 7 kHz off.
     - high
     - A commit generation per channel, stale updates dropped, and start and
       disable clear the pending configuration.
     - ``trk_stale_upd``, ``trk_start_disable``, ``loop_gen``
   * - L5
     - A core reset alone in mid-burst leaves the interconnect finishing the
       old burst with the next record's data.
     - high
     - i_core_rst_n is the ARESETn of both AXI interfaces, and the
       interconnect must be reset with it.
     - ``time_reset``, ``top_reset_alone``
   * - B1
     - Verifying a second peak needs fresh milliseconds the snapshot no longer
       has, and a new capture costs 26 times the budget.
     - high
     - Later peaks are verified on the same fresh milliseconds, two peaks per
       dwell by default.
     - ``stats_acq_cycles``, ``acqh_l128_full``
   * - B2
     - The statistical trials need far more cycles of the whole top than a CI
       run can simulate.
     - high
     - Trials run on unit-level harnesses with the snapshot loaded by backdoor.
     - ``stats_acq_detect``, ``stats_acq_tone``, ``stats_acq_pulse``
   * - B3
     - One 300 ms tracking run holds about one independent DLL error sample.
     - medium
     - The tracking figure pools at least ten seeded runs started at the true
       code phase.
     - ``track_30dbhz``
   * - B4
     - At NC = 10 the crossing rate is an Erlang tail, and 100,000 cells give
       almost no crossings.
     - medium
     - The crossing-rate test runs at NC = 1 with alpha near 4 to 5.
     - ``stats_acq_crossing``, ``top_model_stats``
   * - B5
     - The notch's pole recursion leaves 2% slack in a two-cycle sample gap.
     - medium
     - The sample path's minimum gap is three core cycles.
     - ``imit_tone``, ``imit_sweep``
   * - B6
     - A full-scale cell accumulated over 64 ms exceeds 32 bits.
     - low
     - Cells saturate and the record flags a saturated dwell.
     - not yet written (no test drives a cell into saturation)
   * - B7
     - At a two-cycle gap one channel cannot be re-issued through a deep
       pipeline.
     - low
     - The three-cycle gap gives 12 cycles per L5 pair.
     - ``trk_sched8``, ``trk_full_load``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At L1 and zero Doppler there are exactly four samples per chip, so
       early and late 0.05 chip apart pick the same chip for a range of code
       phases and the DLL drifts.
     - high
     - Where a chip edge falls inside a sample's interval, the tap weights the
       two chips by their shares of it.
     - ``trk_el_smooth``
   * - R2
     - A strong tone gets every sample blanked, the histogram counts nothing
       and the AGC freezes at too high a gain.
     - high
     - A window whose blanked share passes a set fraction builds its
       histogram from all samples.
     - ``fe_blank_storm``
   * - R3
     - At NC = 64 a peak is verified about a second after it was found, when
       the signal has moved six bins.
     - high
     - Each listed peak keeps its capture SC and its code bin is moved by the
       code Doppler before verification and hand-off.
     - ``det_model_jobs``, ``det_model_segments``
   * - R4
     - A search queued behind an aborted capture runs on a mixed snapshot and
       reports a verified peak with the wrong code phase.
     - high
     - A snapshot-valid flag is cleared when a capture starts and set when it
       completes, and a search finding it clear takes a new capture.
     - ``det_model_jobs``, ``top_acq_restart``
   * - R5
     - A job reserves a channel whose host start is already pending, so one of
       the two is lost silently.
     - medium
     - A job whose hand-off channel has any commit pending is refused, in one
       step with the reservation.
     - ``time_handoff``, ``top_host_refusals``
   * - R6
     - The FIFO overflow flag can't be cleared, so a later overflow is silent
       or the interrupt can't be cleared.
     - high
     - The first entry accepted after an overflow carries a samples-lost bit,
       which sets a clearable status in the core.
     - ``lib_fifo_overflow``, ``fe_overflow``, ``top_fifo_overflow``
