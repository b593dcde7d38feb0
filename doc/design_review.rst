Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each row below is a case that failed on the
plan as it then stood, with the fix that went into the design and the test or
run that covers it. The second table holds the cases of a later review of the
same plan, and the third the faults that reading the RTL, its results and its
test runs showed once every unit ran at the top level. The fourth holds the
faults that a review of release 1.0 found, and the fifth those of release
1.1. The sixth holds the cases found when the Galileo E1 plan was reviewed in
the same way before its RTL was written, the seventh the faults that the
Galileo E1 top-level tests showed, the eighth those of a reading of the E1
RTL, and the ninth those of a review of release 1.2. A row whose test is missing, or whose test still fails, says so.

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
     - ``loop_handoff``, ``trk_start_disable``, ``top_full_search``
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
     - ``lib_fifo_resets``, ``fe_sample_reset``, ``top_reset_alone``, ``top_acq_restart``,
       ``top_reset_stall_sample``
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
     - ``det_model_saturated``
   * - B7
     - At a two-cycle gap one channel cannot be re-issued through a deep
       pipeline.
     - low
     - The three-cycle gap gives 12 cycles per L5 pair.
     - ``trk_sched8``, ``trk_full_load``, ``top_track_all``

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

Code review of the RTL
----------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The DLL discriminator is divided by the total early and late power,
       noise included, so its slope falls from about 4 to 0.56 per chip at 30
       dB-Hz and the 1 Hz loop runs at about a seventh of its bandwidth.
     - high
     - The discriminator is divided by the prompt's signal power with the known
       noise power of the 3-bit samples taken out, with four chips of divider
       range so noise does not clip it.
     - ``loop_bn_30``, ``loop_bn_35``, ``loop_bn_45`` (1.084, 1.155 and 1.029
       Hz against 1.006 Hz)
   * - C2
     - The tracking RMS code error came from 300 ms runs started at the true
       phase, shorter than the DLL's time constant, so it read 0.19 times the
       textbook jitter.
     - high
     - Each run settles for 500 ms before its 300 ms window, and the ratio to
       the textbook jitter at the measured bandwidth must lie between 1/1.5 and
       1.5.
     - ``track_30dbhz``
   * - C3
     - With the FLL assist on every 30 dB-Hz run slips within 100 ms, because
       nothing takes the assist out once the PLL has locked.
     - high
     - The assist is handed over when the lock indicator sets and comes back on
       loss of lock, and acts only on signals strong enough for a 1 ms
       frequency discriminator. The PLL is third order, so a 20 Hz/s ramp
       leaves no static phase error.
     - ``track_30dbhz_fll`` (default configuration)
   * - C4
     - The micro-operation table names engine registers by bare numbers, so it
       cannot be read against the loop specification.
     - low
     - Register roles are named in the loop package and used throughout the
       table.
     - ``loop_*`` (bit for bit against the model)
   * - C5
     - A seeded L5 channel can start up to 0.25 L1 chip early because a dump
       carries no code fraction, and an L5 channel started by the host never
       finds its NH phase.
     - medium
     - The dump carries the code fraction, and the loop engine finds the NH
       phase of a host-started L5 channel from its prompt signs.
     - ``loop_seed_l5``, ``loop_l5_nh``, ``trk_split``
   * - C6
     - The floating-point loop model slips in 1.1% of 300 ms runs at 30 dB-Hz
       and 20 Hz/s.
     - medium
     - Third-order PLL and the FLL hand-over of C3. The model now slips in
       0.09% of 800 ms runs (loop specification, Carrier modes), which
       stands in the known issues.
     - ``track_30dbhz`` (model runs beside it)
   * - C7
     - With a tone 30 dB above the noise 4 of 100 trials verify a wrong peak.
       gnl_fe truncates its DC estimate, and the half-LSB offset becomes a DC
       line 10 dB below the noise once the AGC has brought the noise down to
       0.4 of an ADC step. It correlates with the code alike in every
       millisecond.
     - high
     - The DC estimate is rounded. The snapshot's DC falls to -28 dB and no
       wrong peak is verified in 100 trials.
     - ``stats_acq_tone``, ``fe_basic``, ``top_sample_path``
   * - C8
     - A search job with V of 24 is accepted, and a test that cannot fit the
       snapshot only trips an assertion.
     - medium
     - Refused at submission with its own cause, VMS.
     - ``time_refusals``, ``top_host_vms``
   * - C9
     - Five CMEM_DATA writes while memory-coded channels read one bank overrun
       the four-entry write buffer and a write is lost.
     - high
     - The write response is held while the buffer is full, for at most 124
       cycles.
     - ``code_cmem_hold``, ``time_cmem_hold``, ``top_track_cmem``
   * - C10
     - Samples stop while a job waits for its confirmation or penalty, and the
       job, its entry and its channel are held for good.
     - high
     - Waits also count core milliseconds and end with an ACQ_ABORT_TIMEOUT
       record after the window plus two.
     - ``time_wait_bound``, ``top_acq_timeout``, ``fsva_jobq_core_ms``, the
       ``jobq_end`` proofs
   * - C11
     - A dwell of ten tests records tests_run as 2.
     - low
     - tests_run and tests_passed saturate at 7.
     - ``det_model_saturated``
   * - C12
     - The record lists its peaks in slot order, which the specification does
       not state.
     - low
     - Peaks are listed strongest first, empty slots last.
     - ``det_model_segments``, ``top_acq_order``
   * - C13
     - A capture that aborts between the segments of an NC = 24 pass leaves a
       partly accumulated pass, which the next job evaluates.
     - high
     - Every capture abort clears gnl_acq, gnl_dfft and the evaluation, and the
       job ends in one abort record.
     - ``det_model_abort``
   * - C14
     - No test drives an NC cell into saturation, so the saturated flag and
       what the floor and peak list do are untested.
     - low
     - The behaviour is specified and tested.
     - ``det_model_saturated``
   * - C15
     - Channels that the host starts together keep their code epochs within a
       few pairs, and the four-entry dump FIFO drops most of their dumps every
       millisecond.
     - high
     - The dump FIFO holds one dump per channel in a two-port RAM.
     - ``top_full_load``, ``top_full_load_l1only``, ``trk_dump_drop``
   * - C16
     - An epoch pair refused by a full pair ring gets no pass, so the
       measurement epoch never completes and every later epoch is skipped until
       a core reset.
     - high
     - A refused epoch pair ends the epoch as abandoned. Its records are
       dropped and it is counted as skipped.
     - ``trk_meas_refused``, ``time_abandon``, ``fsva_meas_refused_epoch``, the
       ``meas_epoch`` proofs
   * - C17
     - The macro path of the RAM wrappers has never been simulated, a 512 x 40
       corner-turn bank takes two 2,048 x 39 macros, and the wrappers' read
       strobe and bank register have no reset.
     - medium
     - Behavioural macro models run the acquisition search and tracking tests
       on the macro path. Each array's tiling is chosen by footprint with the
       placement halo, and every instance connects its unit reset.
     - ``dv/macros`` tests, ``make synth``
   * - C18
     - gnl_trk's layout leaves 419 router DRC violations at its register-file
       macros.
     - high
     - A register file whose pin edge faces the core boundary cannot be
       reached. The macros are placed in columns facing inward.
     - ``make pnr``
   * - C19
     - Each notch has 28 multipliers, 112 in both bands, though a sample leaves
       three core cycles.
     - medium
     - Four shared multipliers and two small squarers per notch, bit-exact with
       the specification.
     - ``imit_*``, ``make synth-unit UNIT=gnl_imit``
   * - C20
     - In a four-state start the reset synchronizers' outputs stay unknown for
       two edges, and every assertion that the unit reset disables fires.
     - low
     - Both synchronizer flops clear at the first edge that samples the reset.
     - ``make test-sim2``
   * - C21
     - gnl_dec, gnl_acq and gnl_code have no test of a reset in mid-traffic.
     - medium
     - Tests added, each with an access in the first cycle after the reset.
     - ``dec_reset``, ``code_reset``, ``acq_l8_reset``
   * - C22
     - After a destination reset gnl_sync_req_ack raised its busy flag with no
       word pending, so an offered word was refused and the interface
       assertion fired in the second simulator.
     - low
     - Each reset starts a restart that waits for eight echoed beats of the
       other side. The destination holds its acknowledge high through its
       restart, and busy rises only after an accepted word.
     - ``lib_req_ack_slow_to_fast`` in ``make test-sim2``, formal ``req_ack``
       prove task
   * - C23
     - L1 bit sync is never declared when the data edge falls on histogram bin
       7 or 15, whose counters reach the sign bit of their state word.
     - high
     - The histogram step used the saturating add, which clamped the word at
       the sign bit. It now uses a wrapping add.
     - ``loop_bitsync``, ``loop_halfslip``
   * - C24
     - At 35 dB-Hz a channel handed off 30 Hz off is pulled in by the PLL
       alone, because the assist acts only above about 38 dB-Hz, and it loses
       lock again after its first lock.
     - medium
     - None yet. The model and the RTL agree, so the fault is in the loop
       design.
     - ``loop_fll_pullin`` (fails)
   * - C25
     - The third PLL integrator is held only while the FLL assist acts, so a
       weak channel that loses its signal integrates noise into its frequency.
     - medium
     - None yet.
     - none
   * - C26
     - From 0.3 chip off at 45 dB-Hz the DLL closes its error about 1.4 times
       faster than a first-order loop at its programmed bandwidth (0.15 chip
       after 100 ms against 0.20).
     - low
     - None yet. The discriminator is divided by the prompt power at the
       current error, which falls as (1 - \|e\|)^2 away from the peak, so the
       gain grows during pull-in. The loop is at its bandwidth at the tracking
       point (C1).
     - ``track_dll_pullin`` (fails)
   * - C27
     - A read reset while the read side acknowledges, then a write reset while
       the read clock makes no edge for three write edges: the FIFO's write
       side leaves its request on the acknowledge still high from the earlier
       handshake, the read side never sees the reset and pops entries that were
       never written.
     - high
     - Every write pointer clear flips a toggle bit that the read side
       echoes once it has cleared its own pointer. The write side runs only on
       its latest toggle echoed on two edges with no read request, and after a
       write reset runs one more round. The read side answers a toggle only
       while it sees the write request high.
     - ``lib_fifo_reset_race``, ``fsva_fifo_stale_ack``, formal
       ``fifo_order`` prove, free and skew tasks; ``top_reset_stall_mixed``
       passes before and after the fix, because the top level did not reach
       the fault
   * - C28
     - A destination reset on the edge that delivered a word let the
       destination take the still-high request again, so the word came out
       twice (word 779 with 40 resets, seed 2). Source resets alone also
       doubled words, and with free clocks the holding register could change
       while the destination took it.
     - high
     - The restart of C22, and the request now falls only on the acknowledge.
       A word in flight at a destination reset may be lost, never doubled.
     - ``lib_req_ack_dst_reset_dup``, ``lib_req_ack_src_resets``,
       ``lib_req_ack_dst_resets_stall``, ``lib_req_ack_mixed_stall_dense``,
       ``lib_req_ack_near_equal``, formal ``req_ack`` prove and cover tasks
   * - C29
     - The ADC samples stop without a sample reset while gnl_det waits for a
       capture. No done or abort comes, so the job, its queue entry and any
       reserved hand-off channel are held for good.
     - high
     - Each capture step counts core milliseconds and after 64 ends the job
       through the abort path in one ACQ_ABORT_TIMEOUT record with zero peaks.
       A late done or abort of the abandoned capture is ignored, and the next
       capture waits for busy low.
     - ``det_model_timeout``, ``top_acq_cap_timeout``
   * - C30
     - At a four-state start gnl_async_fifo evaluates its unique state case
       while its synchronized resets and state are still unknown, and the
       second simulator warns once per clock at the first edge.
     - low
     - None yet. The warning stops at the first reset edge and no test fails.
     - every ``dv/top`` test in ``make test-sim2`` (a warning)

Review of release 1.0
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A hand-off puts the carrier up to 242 Hz off, but the FLL assist acts
       only above about 38 dB-Hz and the PLL alone pulls in about 10 Hz. A weak
       signal that a 64 ms dwell verifies never locks, and the job ends as a
       false alarm (35 dB-Hz and 30 Hz off: lock lost again after the first
       lock).
     - high
     - A staged first-order pull-in FLL on 8 ms blocks of consecutive prompt
       sums (1 ms, then 4 ms), in four stages from 10 Hz to 1.25 Hz, hands over
       to the PLL on lock. Lock is claimed from a hand-off down to 33 dB-Hz
       within 1.5 s.
     - ``loop_fll_pullin``, ``loop_pullin_35_242``, ``loop_pullin_35_100``,
       ``loop_pullin_33_242``, ``loop_pullin_33_100`` (20 runs each)
   * - F2
     - The third PLL integrator integrates while the FLL acts, before the PLL
       has locked and while the signal is gone, so it carries a false rate into
       lock.
     - medium
     - It integrates only in lock mode on a block that is not weak, and holds
       in pull-in, wait and weak blocks. It still takes noise for the 20 to 40
       ms before the first weak block is flagged (0.9 to 11.4 Hz/s over a 500
       ms gap), which is listed.
     - ``loop_outage_35``
   * - F3
     - Every channel resets to L1 loop gains, so an L5 channel started or
       seeded with defaults runs its loops about five times too wide.
     - medium
     - L5 channels reset to their own gain set, the L1 gains scaled to the L5
       sample rate.
     - ``loop_reset_gains``, ``time_regs``, ``top_regs``,
       ``top_track_seed_defaults``
   * - F4
     - A seeded L5 start has never run through gnl_trk on L5 samples.
     - medium
     - Top-level tests track an L1 channel to bit sync, seed an L5 channel and
       compare every dump and update with the model.
     - ``top_track_seed`` and ``top_track_seed_defaults`` (both run by
       ``make test-long``, outside CI), and ``loop_seed_split`` for seeds after
       a split L1 epoch
   * - F5
     - The confirmation window resets to 100 ms, but a channel declares lock
       from a hand-off only after its pull-in, which takes at least five 20 ms
       blocks. Nearly every hand-off at the reset value ends as a false alarm.
     - high
     - ``confirm_ms`` resets to 2,000 ms, a margin over the loop's lock bound
       of 1.5 s.
     - ``time_regs``, ``top_regs``, with the lock times of ``loop_pullin_*``
   * - F6
     - ``JOB_ALPHA`` resets to 0, so R is 0 and a search with the reset
       descriptor verifies its strongest peak whatever it holds.
     - high
     - ``JOB_ALPHA`` resets to 2.5, the value at which the detection figures
       were measured, where a noise-only peak passes two of three tests with a
       probability of 1.21e-3.
     - ``time_regs``, ``top_regs``, ``stats_acq_false_verify``
   * - F7
     - Trial 38 of the pulse trials verifies a wrong peak. The DC loop of
       gnl_fe runs on the blanked pulse samples, so its estimate follows the
       pulse train and leaves a residue that repeats every millisecond. With
       10%-duty pulses 8 of 192 noise-only peaks verify, 34 times the closed
       form.
     - high
     - The DC loop takes no update from a sample that the blanker removes, with
       a lag of two samples.
     - ``stats_acq_false_pulse``, ``stats_acq_pulse``, ``fe_dc_pulses``
   * - F8
     - The peak-order stimulus at 48 dB-Hz ends NOT_FOUND for some seeds. The
       tests run the DC loop at ``dc_shift`` = 4, a 407 kHz high-pass that
       costs the best 1 ms cell 5.4 dB, and a test reads only the listed bin.
     - low
     - No RTL fault. The front-end and detection specifications state the loss
       against ``dc_shift`` and the listed-bin loss, and the acquisition tests
       run at ``dc_shift`` = 10. The seeds stay as tests with the outcome of
       the model there.
     - ``top_acq_order48_s38``, ``top_acq_order48_s42``,
       ``top_acq_order48_s43``
   * - F9
     - The interface specification leaves open whether a sample reset inside a
       core reset's FIFO handshake is a sample restart, how many samples a
       restart loses, which captures are in progress, and what runs on through
       a restart, so the reset tests accept either outcome.
     - medium
     - Each case is decided in the interface specification (Resets), and the
       tests check the stated outcome.
     - ``top_reset_stall_sample``, ``top_reset_stall_core``,
       ``top_reset_stall_mixed``
   * - F10
     - No FIFO proof reaches a pointer wrap at the product depth of 16, and the
       induction does not close.
     - medium
     - The depth is a parameter. At 4 entries the order property is proved with
       no step limit under the product's clock ratio, and with both clocks free
       outside CI. That 4 entries stand for 16 is an argument in
       ``doc/formal.rst``, not a proof.
     - formal ``fifo_order`` prove, free, skew and cover tasks, ``prove_free``
       (``FORMAL_EXTRA=1``), ``fsva_fifo_depth4``
   * - F11
     - gnl_time alone misses the clock by 6 ps on the port-to-port path from
       ``i_ch_enabled`` to ``o_ccfg_we``.
     - low
     - ``o_ccfg_we`` comes from a registered copy of the channel's enable bit.
     - ``make synth-unit UNIT=gnl_time`` (+89 ps)
   * - F12
     - Elaboration warns that 18 reads can pass the end of their arrays
       (gnl_time_jobq, gnl_ram_1p, gnl_time_chan, gnl_time_rec and others).
     - low
     - Every such read is guarded or reads a copy padded to a power of two. No
       waiver is used.
     - ``make elab``
   * - F13
     - gnl_det keeps a core-millisecond prescaler of its own beside the job
       queue's.
     - low
     - gnl_time sends its tick to gnl_det (``o_core_tick``).
     - ``det_model_timeout``, ``top_acq_cap_timeout``, ``fsva_jobq_core_ms``
   * - F14
     - The acquisition search on gates was run step by step by hand.
     - low
     - ``make gates-acq`` runs it from synthesis to the record check.
     - ``make gates-acq``
   * - F15
     - gnl_det and gnl_time_chan are past the house limit of about 600 lines of
       logic.
     - low
     - gnl_det is split into the job sequencer, gnl_det_pass and gnl_det_ver,
       and the channel shadows move from gnl_time_chan into gnl_time_shadow.
     - ``make lint``, the ``det``, ``acqh`` and ``time`` unit tests
   * - F16
     - On a machine of two cores ``.ci/run`` would take longer than the two
       hours that CI has.
     - high
     - Builds and tests are sized to the cores the machine has, and the trials
       to what each target needs (``doc/verification.rst``, CI).
     - ``.ci/run`` pinned to two cores

Review of release 1.1
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - An L1 epoch that splits a sample pair ends its dump at SC 2 mod 4. The
       seed counts L5 samples from that SC, so about half of all seeded L5
       channels start on the next L5 pair, 0.476 L5 chip late. The seed
       checker measured the error at the seed's SC and reported 0.024 chip.
     - high
     - The seed counts from the L5 pair boundary at or before the L1 dump
       (loop specification, Seed program), in the specification, the model
       and the micro-operations alike. The checker takes the error at the pair
       the channel starts on and requires that pair to be an L5 pair.
     - ``loop_seed_split``, ``loop_seed_l5``, ``trk_mid_pair``;
       ``top_track_seed``, ``top_track_seed_defaults`` (``make test-long``)
   * - H2
     - The DC loop holds on blanked samples, and the blanker decides on the
       DC-removed sample. An offset above the blank threshold with little
       noise (a component stuck at +7, or a DC step while the blanker runs)
       keeps every sample blanked and the estimate frozen for good.
     - high
     - After a histogram window that is mostly blanked, the DC loop takes
       every sample of the next window, and software sees the escape in
       ``FE_STATUS``. The front-end specification bounds the recovery, with
       and without pulses.
     - ``fe_dc_escape_stuck``, ``fe_dc_escape_step``,
       ``fe_dc_escape_pulses``, ``fe_dc_escape_duty``,
       ``fe_dc_escape_limit``, ``top_dc_escape``; ``stats_acq_pulse``,
       ``stats_acq_tone`` and ``stats_acq_false_pulse`` unchanged
   * - H3
     - One ``.ci/run`` pinned to two cores took 84 minutes on a quiet
       machine, which leaves no room for the E1 tests within CI's two hours.
       Two runs on one machine also wrote their step logs to the same files.
     - high
     - The trial harnesses are built with link-time optimization, the
       interference trials share the detection trial's acquisition harness,
       and benches that differed only in a size share one build. Step logs go
       to the run's build folder.
     - ``.ci/run`` pinned to two cores (``doc/verification.rst``, CI). With
       the E1 tests the pinned run had not ended after 165 minutes
       (stopped at 95 of 245 tests). After further cuts the
       pinned run of release 1.4 passed in 66 minutes.
   * - H4
     - The loop engine's table numbers its entries by hand, with every branch
       target an absolute address, so inserting the E1 program would renumber
       every later entry and target by hand.
     - medium
     - The table is assembled from labelled source by ``make ucode``, and
       ``make lint`` fails when the committed table differs from the
       assembler's output. The table was compared entry by entry before and
       after, and its content did not change.
     - ``make lint``; ``loop_track`` cycles per update unchanged

Galileo E1 addition
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - An E1-C channel on the main peak at 30 dB-Hz. In about half of all
       1 ms dumps the larger of very early and very late exceeds the prompt,
       so a counter stepped on every dump drifts up and throws the replica
       off the main peak within seconds at any limit.
     - high
     - The bump-jump counter steps once per 20 ms block on the block's
       non-coherent sums, and only while the carrier loop is locked. The loop
       specification gives the up-probability per block (0.126 on the main
       peak at 30 dB-Hz, 0.997 on a side peak at 35 dB-Hz) and, at the
       default limit of 6, a false move after about an hour of lock and an
       escape within ten locked blocks in all but one run in 10^4, with
       early and late at +-26/256. At the recommended +-64/256 the false
       move comes after about 43 minutes and the escape within twelve
       locked blocks.
     - ``loop_e1_bump_main30``, ``loop_e1_bump_side35``,
       ``loop_e1_escape``, ``loop_e1_jump``, all at +-26/256. The
       +-64/256 figures are computed only.
   * - E2
     - A move's half-chip rate rides in one update. A configuration commit
       bumps the generation before the restoring update lands, the stale
       update is dropped, and the rate runs for three intervals, so the
       replica moves 1.5 chips and the code is lost.
     - medium
     - The move is a one-interval code increment that gnl_trk adds and
       removes by itself. The dump reports it, and the loop counts only
       reported moves.
     - ``trk_e1_move_split``, ``trk_e1_move_cfg``, ``loop_e1_jump``,
       ``top_e1_move_cfg``
   * - E3
     - An E1 channel keeps the reset taps (early at +0.5 chip). The
       discriminator changes sign where the BOC peak crosses zero at a third
       of a chip, so the DLL settles 0.25 chip off the peak.
     - medium
     - An E1 start or configuration commit with the early tap above +85/256
       chip or the late tap below -85/256 chip is refused with the spacing
       cause.
     - ``time_e1_refusals``, ``top_e1_refusals``
   * - E4
     - The E1 loop uses the C/A noise constant and the ideal BOC peak's
       slope of three. The BOC replica's edges make its tap noise 0.82 of
       C/A's, and the peak that the 4.092 Msps stream and the replica's
       edge weights leave has another slope, so the DLL would run well away
       from its programmed bandwidth. The loop specification gives the
       discriminator scale ``K`` of the filtered peak at each spacing
       (8.879 at +-26/256, an early-minus-late spacing of 0.2 chip).
     - medium
     - The loop keeps a noise constant per signal type and a discriminator
       scale taken from the filtered BOC peak at +-26/256. At another
       spacing ``dll_k1`` carries the correction, which the loop
       specification tabulates (110 for about 1 Hz at the recommended
       +-64/256).
     - ``loop_e1_bn_30``, ``loop_e1_bn_35``, ``loop_e1_bn_45``,
       ``loop_e1_track``
   * - E5
     - A configuration commit turns an E1-C channel at chip 2,046 into C/A
       with length 1,023. The chip count is already past the new length, so
       no epoch or dump comes. A shadow written to E1 after a job's check
       also reaches the hand-off start.
     - low
     - Signal type and code setup change only with a start. A commit that
       would change them on an enabled channel is refused, and a hand-off
       start sets C/A by itself.
     - ``time_e1_refusals``, ``time_e1_handoff``, ``top_e1_handoff``,
       ``top_e1_refusals``

Review of the Galileo E1 tests
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A configuration commit to a tracking channel (new taps, for example a
       narrower spacing) bumps its generation, but gnl_loop learned a new
       generation only from the reinit of an NCO commit or a start. Every
       later dump was stale, so the channel ran open loop on its last rates
       until the next NCO commit. The fault dates from release 1.0 and held
       on C/A and L5 as well as on E1.
     - high
     - gnl_time sends a keep reinit with every configuration commit, which
       sets the loop's generation and leaves every other state word. Dumps of
       the generations since the last full reinit count as current, so the
       old generation's dumps still due keep the state aligned. A full
       reinit runs before a keep of its channel and replaces a keep still
       waiting (loop specification, Keep reinit). The update of the dump at
       the commit's epoch is dropped, which left gnl_trk's owed-dump count one
       high, so every later update raised LATE_UPD. This held after an NCO
       commit as well. The count now restarts at every commit's epoch.
     - ``loop_keep``, ``time_commit``, ``trk_cfg_owed``,
       ``top_e1_move_cfg``, ``top_host_commits``
   * - G2
     - A DISABLE or CANCEL bumped the channel's generation but sent no
       reinit, though the loop specification has gnl_time send one with
       every disable. The loop state of the disabled channel (prompt, bit
       sync, lock, E1 counts) stayed as it was, so its status read as
       tracking and a seed from it was judged on the stale bit sync. The
       fault dates from release 1.0.
     - medium
     - gnl_time sends a full reinit with zero rates and the new generation
       with every disable (interface specification, commit table).
     - ``time_commit``, ``top_e1_refusals``

Review of the Galileo E1 RTL
----------------------------

A reading of the E1 tracking RTL (the replica, the E1 parts of the tracking
datapath, the stored-code service and the E1 update program) against the
specifications, working cases through the logic, gave the rows below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - gnl_trk drops one dump of an E1-C channel because its dump FIFO is
       full. The loop took E1 symbol timing from the quarter index only at
       the first full dump and then advanced its position by one per dump
       taken, so from then on the position was one behind the quarter. The
       secondary-code search then never completed (the candidates narrowed
       to one offset, but the position never reached the block end on a
       quarter-3 dump), the secondary phase stayed unknown until the next
       full reinit, and E1 blocks no longer ended on quarter 3.
     - medium
     - On every E1 dump the loop advances its position by the dumps missed
       since the last one taken, from the quarter index, so a block and a
       code period still end on quarter 3. A period or block that lost its
       end dump is dropped (loop specification, Missed dumps). Up to three
       dumps in a row can be followed this way.
     - ``loop_e1_drop``
   * - R2
     - A late half-chip move lowers the code rate by JUMP_RATE, which
       lengthens its interval to about 4,094 samples, and at a slightly
       negative code Doppler to 4,095. The move is then 0.50037 chip, while
       the tracking specification stated half a chip to within 0.0003 chip
       and the unit check used that bound, so it would have failed a correct
       design in that case.
     - low
     - The specification gives 4,089 to 4,095 samples and half a chip to
       within 0.0004 chip, and the check uses that bound. The design was
       right.
     - ``trk_e1_move_repeat``, ``trk_e1_nco_move``
   * - R3
     - The host starts an E1 channel with a code rate at or above 2^31 (half
       a chip per sample, the L5 nominal rate for example). The tracking
       specification requires E1 rates below that, but gnl_time refuses
       nothing, so a sample can hold two replica edges and is weighted
       wrongly.
     - low
     - None yet. The assertion ``a_e1_rate`` of gnl_trk_dp catches it in
       simulation, and the README lists it as a known issue.
     - none
   * - R4
     - An E1-C start with early and late at +-85/256 is accepted, but the
       loop specification's discriminator scale there is -0.040 after the
       decimator's filtering, so the code loop pushes away from the peak.
     - low
     - None. The limit is the one of the design review (E3), and the
       interface specification recommends +-64/256 or less. The README lists
       it as a known issue.
     - none
   * - R5
     - The replica module has no concurrent assertions on its invariants
       and uses unnamed bit ranges and constants, and the tracking datapath
       holds about 640 lines of logic.
     - low
     - None yet. Listed in the README.
     - none

Review of release 1.2
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - The loop state RAM is not reset. A full reinit that reached the loop
       engine during its reset sweep, for a channel the sweep had not served
       yet, cleared the channel's sweep flag, and with it the clearing of
       ``sync``, ``conf`` and ``fll``. After power-up, or after a core reset
       that followed a hand-off or a seed, such a channel read bit sync
       after an NCO commit, and a started channel ended its 20-dump blocks
       and reported C/N0 at the wrong dumps, armed a confirmation and ran
       the pull-in FLL.
     - high
     - A second flag per channel, set by the reset and cleared when the
       channel's first full reinit is dispatched, decides the clearing, and
       the sweep flag only picks the zero generation and rates (loop
       specification, Reset). Assertions keep every other task behind it.
     - ``loop_reset_sweep``, ``loop_reset_sweep_l1only``,
       ``top_reset_sweep``, ``top_reset_sweep_l1only``
   * - K2
     - A 128-lane search from bin 2,000 over 100 bins (one pass, so the
       last) with a signal on bin 45. The corner turn masked a last-pass lane
       when its unwrapped bin reached 2 CODE_CHIPS, so lanes 46 to 127 (bins
       0 to 81) were neither evaluated nor counted in the floor, and the job
       ended ACQ_NOT_FOUND with peaks between bins 2,005 and 2,036. Every
       window whose last pass crosses bin 2,045 lost its wrapped bins, and a
       full search from a bin other than 0 kept its repeated lanes. The
       acquisition and detection models had the same rule.
     - high
     - A last-pass lane is masked when p x NUM_LANES + lane reaches
       2 CODE_CHIPS, from the pass number that the corner turn now keeps
       with each buffer (acquisition specification, Output stream). The models
       follow the same rule.
     - ``acq_l8_wrap``, ``acq_l128_wrap``, ``acqh_l8_wrap``,
       ``acqh_l128_wrap``, ``det_model_nc1``, ``top_acq_wrap``,
       ``top_acq_wrap_wide``
   * - K3
     - The two clocks were declared asynchronous with no bound on the paths
       between them. Synthesis and layout could then make a Gray pointer's
       bits, a request level or the FIFO word into the core's sample register
       arbitrarily long, and a layout that passed every check could lose,
       repeat or corrupt samples with no status bit to show it.
     - medium
     - Every path between the clocks is bounded to half a core period with
       clock latency ignored, hold between them is not checked, and the
       layout sign-off reports the crossing slack of each corner and fails
       without it (``doc/implementation.rst``, Constraints).
     - ``make pnr-gnl_fe``, ``make synth``
   * - K4
     - ``JOB_BINS`` takes any 15-bit ``start_bin`` and ``bin_count``, and no
       REFUSE cause covers either. A search from bin s + 2,046 k (3,996 for
       s = 1,950) offered its passes unreduced, so the acquisition's start
       bin assertion fired and the lanes held the wrong code phases. A job
       over no bins went from the search straight to the pick, whose scan of
       the earlier dwell was still complete, so it tested a slot of the
       cleared peak list and, with alpha 0 and hand-off on, could end
       ACQ_VERIFIED with a hand-off of bin 0. A ``bin_count`` above 2,046
       ran passes that repeated bins, and from 32,641 at 128 lanes (fewer at
       8 lanes) the pass count wrapped to none or too few.
     - medium
     - gnl_det_pass reduces the start bin modulo 2 CODE_CHIPS in five
       compare-and-subtract steps at the start of each dwell and offers no
       pass before they end. The pass count is ceil(min(bin_count,
       2 CODE_CHIPS) / NUM_LANES), so a window of 2,046 bins or more searches
       every bin once. A search without passes ends through the search-end
       step, which restarts the pick scan (detection specification, Search
       and Verification). Assertions check every pass's start bin and every
       entry into the pick.
     - ``det_model_start_mod``, ``det_model_no_bins``,
       ``det_model_full_count`` and their 128-lane runs,
       ``top_acq_start_reduce``, ``top_acq_start_reduce_wide``,
       ``top_acq_no_bins``, ``top_acq_bins_over``, ``make formal``
       (``det_pass``)
