Formal proofs
=============

We prove five properties with SymbiYosys at the small size that the
requirements name (4 lanes, 3 channels, 31-chip codes). Each proof lives in
its own folder under formal/ with a .sby file and a harness module that
instantiates the unit, constrains its inputs and holds the assertions. The
RTL is read with read_slang and SYNTHESIS defined, so only the harness
assertions are checked. The asynchronous FIFO harness needs the global clock
of multiclock mode, which read_slang does not accept, so that one harness is
read with read_verilog -formal.

``formal/run.sh`` runs every proof in turn and prints one line per proof.
A proof counts as passed only when SymbiYosys itself reports PASS. A
time-out (FORMAL_TIMEOUT, 300 s by default), an unknown, an error or a
missing proof is a failure, and the script then exits non-zero.
``formal/formal.mk`` wraps the script as ``make formal`` once the top Makefile
includes it. The script runs one proof at a time, so it never needs more than
two cores (k-induction runs its base case and induction step side by side).

Properties
----------

Asynchronous FIFO (fifo_order)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gnl_async_fifo is read with WIDTH = 1. Both clocks and all inputs are free,
except that each input changes only at an edge of its own clock and both
sides start in reset. Either reset can then be asserted at any time and for
any length, so the whole-FIFO handshake is part of every run.

We use a tagged-word argument. The harness picks an arbitrary index K and
counts accepted words within a write segment, which starts whenever the write
side clears its pointer (its own reset, or a handshake started by the read
side). Word K of the segment is remembered together with whether a drop came
just before it. The read side is tied to a segment once it has seen that
segment's request while waiting or acknowledging. The harness keeps its own
copy of the two request flops for this, so a request sampled before the
segment started never counts. From then on pop number K must carry word K and
its lost flag. One data bit is enough, because the solver may give word K
any value and every other word the opposite one, so a lost, duplicated or
reordered word shows up as a wrong bit.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_tag_data, a_tag_lost        Pop K of the read run carries word K and its lost flag
a_pop_was_pushed              No pop without an accepted word behind it
a_capacity                    At most 16 words are held
a_word_offered                A word accepted three read edges ago is offered
a_drop_only_full              A word is dropped exactly when 16 words are held as the write side last saw the read count
============================  =================================================================

The harness exposes two FIFO nets with the expose command, the read state
and the read side's synchronized copy of wr_req. They only decide which
segment a read run belongs to and never enter a checked value.

Tracking scheduler (trk_sched)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gnl_trk_sched runs with NUM_L1_CH = 2 and NUM_CH = 3 (two L1 channels and
one L5 channel). Pair landings and the per-channel serve mask are free. The
write-back is modelled exactly as gnl_trk_dp does it, 10 cycles after issue.
One landing of an arbitrary band is tagged. The scheduler never looks at pair
contents, so we let the tagged pair carry one chosen value, every later pair
of that band a second one and every earlier pair neither. An issue then shows
which pair it serves.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_issue_band                  Every issue is a channel of the pass's band
a_issue_free                  No channel is issued while its previous service is in the pipeline
a_tag_once                    No channel is served twice for the tagged pair
a_tag_enabled                 Only a channel that was enabled after the landing is served
a_tag_accepted                A pair refused with o_overrun is never served
a_earlier_first               Every earlier pair is served before the tagged one
a_tag_before_later            No later pair is served before the tagged one
a_tag_done_first              When a later pair is served, every channel enabled throughout has been served for the tagged pair
a_tag_complete                Every channel enabled throughout is served within 112 cycles (bound task only)
============================  =================================================================

The bound of 112 cycles assumes a full queue of eight passes ahead, each
waiting up to 11 cycles for a channel of the previous pass and issuing up to
three channels.

Job queue (jobq_end)
~~~~~~~~~~~~~~~~~~~~

gnl_time_jobq runs with JOB_DEPTH = 2. gnl_det is replaced by free inputs
under these assumptions: it answers only a job it holds, once per issue,
holds an offered result until it is taken, and answers within 3 cycles. The
host submits only when an entry is free, with at most 2 attempts and
confirmation and penalty times of at most 2 ms. The record, false-alarm and
issue ready signals are high at least every third cycle, and the millisecond
tick comes at least every fourth cycle. Confirmations are free.

One entry is tagged, and we follow it from the cycle o_held rises.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_record_held                 A record names an entry that is held
a_one_record                  No held entry gets a second record
a_freed_by_record             An entry is released only with exactly one record of its own
a_bounded                     No entry is held for 100 cycles (bound task only)
c_record, c_retry             Covers: a record for the tagged entry, a second attempt issued
============================  =================================================================

NCO step at an epoch (nco_epoch)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gnl_trk_dp runs with NUM_CH = 3 and EN_MPMON = 0, and code_len is 31 on the
channel and in every commit. The channel state read from the state RAM is cut
with the cutpoint command, so a service may start from any state and the
harness does not need the RAM. For each live service the harness steps the
state at the start of the pair one sample at a time, switching to the new
rates for every sample that starts at or after the code wrap, and carries the
result alongside the pipeline. At write-back it compares code_chip,
code_frac, carr_phase, carr_cycles, both rates, ms_count and the epoch flag,
and at a dump the dump's carr_phase and sc. The tap sums are cut as well,
because they never reach a checked value.

Epoch latch (meas_epoch)
~~~~~~~~~~~~~~~~~~~~~~~~

This proof is not written yet, and run.sh reports it as missing. While
reading the RTL for its harness we found that gnl_trk and gnl_time_base
disagree on i_meas_arm, so the composed proof could only fail or pass
vacuously. The case is given under Failures below.

Results
-------

All runs used yosys 0.69 and SBY 0.68 on a shared machine with a load of 15
to 18 on 8 cores, so run times are long and vary.

=============  ===========  ===========================  ==========================  ===============  ==================================
Proof          Task         Size                         Engine                      Depth            Result
=============  ===========  ===========================  ==========================  ===============  ==================================
fifo_order     prove        WIDTH 1, 16 entries          abc pdr                     unbounded        time-out (300 s, and 20 min alone)
fifo_order     bmc          WIDTH 1, 16 entries          smtbmc bitwuzla             40 solver steps  pass, 101 s
trk_sched      prove        2 L1 + 1 L5 channels         abc pdr                     unbounded        time-out (300 s, and 10 min alone)
trk_sched      bmc          2 L1 + 1 L5 channels         smtbmc yices                16 cycles        time-out (300 s)
trk_sched      bound        2 L1 + 1 L5 channels         smtbmc yices                125 cycles       time-out (step 12 at 10 min)
jobq_end       prove        JOB_DEPTH 2                  abc pdr                     unbounded        pass, 13 s
jobq_end       cover        JOB_DEPTH 2                  smtbmc yices                60 cycles        both covers reached, 7 s
jobq_end       bound        JOB_DEPTH 2                  smtbmc yices                110 cycles       time-out (step 18 at 8 min)
meas_epoch     prove        none                         none                        none             not written
nco_epoch      prove        3 channels, 31-chip code     abc pdr                     unbounded        fail, no trace (see below)
=============  ===========  ===========================  ==========================  ===============  ==================================

The first four lines come from one run of ``formal/run.sh``. The others were
run one at a time with the same .sby files, several of them with a longer
limit than the script's 300 s, as given.

In multiclock mode a solver step is one step of the global clock, and every
clock edge takes at least two steps, so 40 steps cover at most 20 edges of
each clock. That is enough for a full reset handshake, a segment of a few
words and a second reset, but not for a full FIFO.

Every line other than a pass is a failure of ``make formal``. The time-outs
need a faster machine or a smaller model (fewer queue entries, helper
invariants for PDR) before they can pass. abc bmc3 found no failure of
nco_epoch within 12 cycles, so the failure that PDR reports lies deeper.

Simulation
----------

The same properties are written again as concurrent SVA in small testbenches
under dv/unit/formal_sva, driven by random traffic that keeps to the proof's
assumptions, and run through the test runner with assertions on. Pair
contents there are sequence numbers instead of chosen values, and the FIFO
data carries the segment and index of every word, so every pop is checked and
not only a tagged one.

=====================  ==================  ===================================================================
Test                   Unit                Properties
=====================  ==================  ===================================================================
fsva_jobq_end          gnl_time_jobq       Record only for a held entry, record ends the entry, entry ends only with its record, 100-cycle bound
fsva_trk_sched         gnl_trk_sched       Band, no issue while in the pipeline, pair order per channel, refused pair not served, 112-cycle bound
fsva_fifo_rd_fast      gnl_async_fifo      Words in order within the segment, lost flag, fill level, read clock 12 times the write clock, 30 resets
fsva_fifo_wr_fast      gnl_async_fifo      The same with the write clock faster than the read clock (7 ns and 10.3 ns)
=====================  ==================  ===================================================================

All four pass. The NCO and epoch latch properties have no simulation
testbench yet.

Failures
--------

Measurement epoch never completes
  Stimulus: MEAS_EN and the time base valid, MEAS_NEXT a few hundred pairs
  ahead of SC, one enabled L1 channel.
  Expected: i_meas_arm stays high from the arm until o_meas_done, the pair
  with SC equal to o_meas_sc is tagged, the channel writes the latch buffer
  and gnl_time_base moves to M_DRAIN.
  Seen (by reading the RTL, not by a run): gnl_time_base drives o_meas_arm
  from ``arm``, which is true only in the one cycle that leaves M_IDLE, so it
  is a one-cycle pulse. gnl_trk tags a landing pair only while i_meas_arm is
  high and clears meas_band_r in every cycle where it is low. The epoch pair
  is therefore never tagged, o_meas_done never pulses, gnl_time_base stays in
  M_ARMED, and no measurement record is ever written.

NCO step reported failing without a trace
  abc pdr returns FAIL for nco_epoch after about three minutes, but SBY
  cannot turn the counterexample into a trace. Its witness mapping rejects
  the unpacked array ctl_r[3:10] of gnl_trk_dp (address out of bounds). The
  failing assertion and its stimulus are therefore not known yet, and the
  harness itself has not been ruled out as the cause. abc bmc3 finds no
  failure within 12 cycles.

Notes
-----

The first FIFO runs showed that the write side can pass WR_REQ on an
acknowledge that is still in its synchronizer from an earlier handshake.
This happens after a read reset that lands while the read side acknowledges,
or after a write reset while the read side is still in RD_ACK. The read side
then sees the new request later and clears its pointer again, and within the
40 steps run no word was lost or duplicated. The harness ties a read run to a
segment by the request it has seen for this reason.
