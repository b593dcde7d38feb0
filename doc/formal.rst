Formal proofs
=============

We check five properties with SymbiYosys at the small size that the
requirements name: 4 lanes, 3 channels (two L1 and one L5) and 31-chip codes.
All five are proved unbounded. The FIFO property is proved at 4 entries,
in CI under the product's clock ratio and, in a longer run outside CI, with
both clocks free (below). The job-queue bound holds with the samples stopped
as well. A sixth proof covers the word synchronizer, whose restart after a
reset is easy to get wrong in the same way as the FIFO's, and a seventh the
search passes of the detection unit at 8 lanes and the L1 code length.
Each proof lives in its own folder under formal/ with a .sby file and a
harness module that instantiates the unit, constrains its inputs and holds
the assertions. The RTL is read with read_slang and SYNTHESIS defined, so
only the harness assertions are checked. The asynchronous FIFO harness turns
each clock into an edge input of its own (see its section).

The properties come from the specification (``doc/interface.rst`` and
``doc/spec``). Where a proof needs to see inside a unit, for example to cut a
datapath or to state a helper invariant, the harness names the RTL register
by its hierarchical path. Such a name binds the proof to the RTL but never
defines the expected behaviour.

``make formal`` runs ``formal/run.sh``, which runs the proofs three at a time
and prints one line per proof. A proof counts as passed only when SymbiYosys
itself reports PASS. A time-out (FORMAL_TIMEOUT, 1,200 s by default), an
unknown, an error or a missing proof is a failure, and the script then exits
non-zero. FORMAL_JOBS sets how many proofs run at once. A k-induction proof
runs its base case and induction step side by side, so three jobs use at most
six cores.

Kinds of proof
--------------

=============  ===============================================================================
Kind           Meaning
=============  ===============================================================================
Unbounded      abc pdr, or k-induction with smtbmc, proves the assertions in every reachable
               state.
Bounded        smtbmc proves the assertions in the first N steps after reset only. The
               depth and the reason it was chosen are given with the proof.
Cover          smtbmc reaches each cover statement, which shows that the assumptions leave
               the interesting behaviour possible.
=============  ===============================================================================

A time bound ("within N cycles") is proved as a safety property: a counter
starts with the waiting and an unbounded proof shows that it never reaches
the limit.

Tracking scheduler (trk_sched)
------------------------------

gnl_trk_sched runs with two L1 channels and one L5 channel. Pair landings and
the serve mask (enabled or waiting to start) are free. The write-back is
modelled as gnl_trk_dp does it, exactly 10 cycles after issue.

One channel is tagged, and one landing of its band is the tagged pair. The
scheduler never reads the pair contents, so the two lowest pair bits mark
each landing of that band as earlier than, equal to or later than the tagged
pair, and the other bits fall out of the proof. For the tagged channel we
keep whether its serve bit was high at some point since the landing
(serve_seen) and whether it stayed high throughout (serve_held).

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_issue_band                  Every issue is a channel of the pass's band
a_issue_free                  No channel is issued while its previous service is in the pipeline
a_no_tag_early                No pair is served as tagged or later before the tagged landing
a_tag_once                    The tagged channel is served at most once for the tagged pair
a_tag_enabled                 It is served only if its serve bit was high since the landing
a_tag_accepted                A pair refused with o_overrun is never served
a_earlier_first               Every earlier pair is served to it before the tagged one
a_tag_before_later            No later pair is served to it before the tagged one
a_tag_done_first              Before any channel gets a later pair, the tagged channel has its
                              tagged service if its serve bit stayed high
a_pass_stay                   A pass ends within 13 cycles of its load (bound task)
============================  =================================================================

The earlier harness followed every channel and carried the full 14-bit pair
as a tag, so the queue held about 130 bits that mattered, and abc pdr timed
out on it. Tagging one channel and two pair bits brought that down, and the
helper invariants h_* state what the properties rely on:
the band counts equal the passes queued and active per band, the in-flight
set equals the channels in the write-back pipe (each at most once), the marks
never fall along the queue and the tag appears once, and the tagged
channel's progress matches where the tagged pass is (queued, active with the
channel still in the mask, or gone). With these, k-induction closes at depth
3.

The time bound is split. a_pass_stay bounds one pass to 13 active cycles. Its
helper h_stay_wait says that the cycles a pass has been active, the cycles a
channel of its mask still waits for its own write-back (10 - k at pipe stage
k) and the channels left in the mask never add up to more than 13. A pair
that lands has at most seven passes queued ahead of it, and each pass takes
one load cycle, so every channel that stays enabled is served within
8 x (13 + 1) = 112 cycles of the landing. The simulation test checks the
112-cycle figure directly.

Job queue (jobq_end)
--------------------

gnl_time_jobq runs with JOB_DEPTH = 2. gnl_det is replaced by free inputs
under these assumptions: it answers only a job it holds, once per issue,
holds an offered result until it is taken, and answers within 3 cycles. The
host submits only when an entry is free, with at most 2 attempts and
confirmation and penalty times of at most 2 ms. The record, false-alarm and
issue ready signals are high at least every third cycle. Confirmations are
free. One entry is tagged, and we follow it from the cycle o_held rises.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_record_held                 A record names an entry that is held
a_one_record                  No held entry gets a second record
a_freed_by_record             An entry is released only with exactly one record of its own
a_stay                        The tagged entry leaves each state within its limit (bound tasks)
a_attempts                    An entry never runs more attempts than the limit (bound tasks)
h_limits                      Every entry keeps the host's limits on attempts and windows
                              (bound tasks)
h_wait_max                    No waiting entry's counter exceeds its start value (bound tasks)
h_wait_start                  The tagged entry's counter starts full (bound tasks)
h_wait_used                   The tagged entry's cycles in a wait are paid for by the ticks it
                              has used (bound tasks)
h_prescale                    The core millisecond prescaler stays below its period
                              (core_bound task)
c_record, c_retry             Covers: a record for the tagged entry, a second attempt issued
c_abort                       Cover: a parked ACQ_ABORT_TIMEOUT record of the tagged entry
                              (core_cover task)
c_wait_full                   Cover: the tagged entry waits for the whole of its limit
                              (core_cover task)
============================  =================================================================

The safety task (prove) leaves the millisecond tick free. The time bound is
stated per entry state, because a single counter over the whole life of an
entry had not finished after 80 PDR frames and 12 minutes. a_stay allows the
tagged entry at most limit + 1 cycles in each state, with limits of 12
queued, 12 running, 8 in false alarm, 8 with a final result and W in
confirmation or penalty. With two attempts an entry passes through at most
ten states (queued, running, confirmation, false alarm and penalty, then
queued, running, confirmation, false alarm and final), so it is held for at
most 2 x (13 + 13 + 2 x (W + 1) + 9) + 9 cycles.

The bound task assumes a sample tick at least every fourth cycle. A wait
then ends within W = (2 + 1) x 4 + 2 = 14 cycles, so an entry is held for at
most 139 cycles.

The core_bound task leaves the sample tick free, so the samples may stop for
good, and builds gnl_time_jobq with CORE_MS_CYCLES = 5. W is then the wait
bound of doc/interface.rst for the tagged entry's own window,
5 x (window_ms + 2) cycles, which is 20 at the 2 ms limit, and an entry is
held for at most 163 cycles. c_wait_full shows that a wait can last all
W + 1 cycles, so the limit is exact and one cycle less would fail.

Helper invariants
~~~~~~~~~~~~~~~~~

Without helpers abc pdr needed 205 to 321 s for the bound task and did not
close core_bound in 600 s. The helpers state the counting argument that the
bound rests on. A core tick comes exactly every CORE_MS_CYCLES cycles and
takes one from the entry's wait_r, which starts at window_ms + 2. After n
cycles in the state, n + p = 5 x (window_ms + 2 - wait_r) + prescale_r, where
p is the prescaler count when the wait began. With stay + 1 = n and p left
out, h_wait_used reads::

   stay + 1 + 5 x wait_r <= 5 x (window_ms + 2) + prescale_r

wait_r reaches zero just after a tick, when prescale_r is zero, so stay is
then below W and the entry leaves in the next cycle. In the bound task
timer_r takes the place of wait_r, the 4-cycle tick gap the place of 5, and
the harness's count of cycles since the last tick the place of prescale_r.
The helpers are assertions, so they are proved with the rest, and nothing is
assumed about the state of gnl_time_jobq. With them abc pdr closes bound in
26 to 42 s and core_bound in 37 to 62 s (two runs on a loaded machine).

We take a period of 5 rather than 4 because it is not a power of two. The
3-bit prescaler then has to clear itself at 4, and h_prescale shows that 5
to 7 never occur. With a period of 4 its natural wrap would hide a prescaler
that never clears. Nothing in the counting argument depends on the period,
and in the product the prescaler is the same logic at 19 bits, with its
terminal count of 491,039 below 2^19. wait_r has 17 bits and is loaded with
at most 65,535 + 2, so it cannot overflow, and it only counts down to zero.
The proof takes it no higher than 4, so its upper bits rest on this
argument, and a wide prescaler runs in simulation in ``time_wait_bound``
(CORE_MS_CYCLES = 70,000). With the product's prescaler a wait therefore
leaves its state within (window_ms + 2) x 491,040 + 1 cycles of entering it.

Faults planted in the wait bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each fault below was put into a copy of gnl_time_jobq in the build folder and
run once against core_bound. Where a helper fails first, we also ran the copy
with the helpers turned into covers as a 45-step bounded check (smtbmc
bitwuzla), to see that a_stay itself fails.

=========================================================  ===============================================
Fault                                                      Outcome
=========================================================  ===============================================
The prescaler never clears at its terminal count           h_prescale fails, and without helpers a_stay
                                                           fails at step 22
A penalty wait starts at penalty_ms + 3                    h_wait_max and h_wait_start fail, and without
                                                           helpers a_stay fails at step 24
The wait bound leaves out the penalty state                a_stay and h_wait_used fail at step 32
wait_r counts sample ticks instead of core ticks           h_wait_used fails at step 7, and without
                                                           helpers a_stay fails at step 22
A directly written record of entry 0 leaves it held        a_stay fails at step 18 (step 19 in the bound
                                                           task)
=========================================================  ===============================================

Epoch latch (meas_epoch)
------------------------

The latch rule spans two units, so it is proved in two halves that meet at
the epoch request (o_meas_arm with o_meas_sc) and its end (o_meas_done and
o_meas_abandon into i_meas_done and i_meas_abandon). Each half assumes of the
other exactly what the other half asserts.

An epoch normally ends with a record from every channel enabled at it, and
the time base then presents those records in write order. When a full pair
ring refuses an epoch pair, gnl_trk still ends the epoch, with o_meas_abandon
high, and the time base drops whatever records the other band already wrote.
Both halves allow this at any time, so the proofs cover kept and abandoned
epochs in any order.

The latch task runs gnl_time_base with NUM_CH = 3. The bus, SC and sample
inputs are free, and the comparison of the next epoch with SC is cut, so an
epoch may be armed at any time and at any SC. From gnl_trk we assume that it
writes only while an epoch is armed and not yet ended, at most one record per
channel, ends each armed epoch once, and raises i_meas_abandon only together
with i_meas_done. One record index of each epoch is tagged. An abandon clears
the harness's count of written records and the tag, because none of them may
be presented.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_shown_after_done            No record is presented while its epoch is still open
a_shown_kept                  No record is presented for an abandoned epoch
a_shown_written               No more records are presented than were written (none after an
                              abandon)
a_shown_sc                    Every record presented carries the SC of its own epoch
a_tag_valid, a_tag_record     Record K presented is record K written (channel, band, gen,
                              ms_count)
a_all_shown                   Every record of a kept epoch is presented before the next one is
                              armed
a_arm_held                    The request and its SC hold until the epoch ends
a_arm_drop                    The request is low in the cycle after the end
a_abandon_skip                An abandoned epoch raises the skip event and not the record event
c_three, c_two_epochs         Covers: a third record presented, a second epoch armed after two
                              records
c_abandon, c_after_abandon    Covers: an epoch abandoned after two records, and the second
                              record of the next epoch presented after that
============================  =================================================================

The trk task runs gnl_trk with two L1 channels and one L5 channel. Pairs
carry one of two SC values, the epoch SC or another one, because only
equality with i_meas_sc matters. To keep the proof small, the channel state,
the pending commit and update words, the reciprocal units and the start-time
comparison are cut, so every service may start, disable or run on from any
state. A cut start is allowed only when a start commit is pending. From
gnl_time_base we assume that the request holds until the epoch ends and drops
after it, and that the epoch pair of each band lands once while armed, after
the arming cycle. Pair landings are otherwise free, so any epoch pair may
find its ring full. The harness learns of a refusal from o_overrun in the
cycle after the landing, as the specification gives it, and never from inside
the scheduler.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_write_armed                 A record is written only while the epoch is armed and open
a_write_accepted              Only after the epoch pair of the record's band was accepted
a_write_channel               The record names a channel of its band
a_write_once                  Each channel writes at most once per epoch
a_write_enabled               Only a channel that is enabled, or was in the cycle before, writes
a_done_armed                  The end comes once per armed epoch
a_done_landed                 The end comes after both bands' epoch pairs landed
a_abandon_with_done           o_meas_abandon is high only with o_meas_done
a_abandon_refused             An epoch is abandoned exactly when one of its epoch pairs was
                              refused
a_done_complete               In a kept epoch, every channel enabled from its band's epoch
                              landing up to and including the end cycle has written
a_epoch_ends                  The end comes within 151 cycles of the later epoch pair's
                              landing, accepted or refused
c_done, c_second              Covers: an end after all three channels wrote, a second epoch
                              armed
c_abandon, c_after_abandon    Covers: an abandoned epoch with records written, and a kept epoch
                              with records after an abandoned one
============================  =================================================================

The 151 cycles are the specification's bound (2 x RING_DEPTH + 1) x
(NUM_CH + 12) + 16 at RING_DEPTH = 4 and NUM_CH = 3.

Together, the buffer becomes visible only for an epoch that ended without
abandon, once every channel enabled at it has written, and a record never
mixes two epochs. An epoch whose pair was refused still ends, so the next one
is armed as usual.

Both halves are proved unbounded. The latch half closes with abc pdr. For
the trk half abc pdr ran 25 minutes without finishing before the helper
invariants h_* were written, so it runs as k-induction at depth 4. The
helpers state that the scheduler's band counts and in-flight set match its
queue and the datapath pipeline (each channel at most once between issue and
write-back), that the epoch of each band sits in exactly one place from its
landing to the end (pass queued, pass active, last service in the pipeline,
refusal pulse, or the band's completion flag), that a refused band has
nothing in flight, that an epoch service comes before the last one of its
pass, and that a channel still owed a record has exactly one place ahead of
it (queued pass, mask of the active pass, or a service in the pipeline)
while a channel that has written has none.

The time bound is closed the way the scheduler proof closes a_pass_stay. The
active pass ends within 13 cycles of its load (h_stay_left, h_stay_wait), and
one load cycle comes between passes. From where each band's epoch sits we
then bound the cycles left before its completion flag is set: 0 once set, 1
for a refusal pulse or a last record being written, 2 and 3 for a last
service in the pipeline, 16 minus the stay for the active epoch pass, and
17 + 14 p plus what is left of the active pass for an epoch pass with p
passes queued ahead of it. h_wait says that the cycles waited so far plus
one more than the larger of the two bands' figures stay below 151. The
figure falls by at least one every cycle, so the invariant is inductive. A
full queue gives at most 17 + 14 x 7 + 13 + 1 = 129 cycles, well inside the
bound.

An earlier version of the trk harness allowed only one epoch after reset,
because it kept the request low for good after a completion. The request now
drops only in the cycle after the end, and the cover c_second shows a second
epoch being armed.

NCO step at a dump boundary (nco_epoch)
---------------------------------------

gnl_trk_dp runs with NUM_CH = 3, and code_len is 31 on the channel and in
every commit. The channel state read from the state RAM is cut, so a service
may start from any state that the datapath can write (see the assumptions
below). For each live service the harness steps the state at the start of
the pair one sample at a time, as the Code NCO, Code epochs and Dump
boundaries sections of the gnl_trk specification describe, and switches to
the new rates for every sample that starts at or after a dump boundary. Only
a code epoch wraps the chip. The new rates and the move are taken from the
pending commit and update words that the service reads, by the rules of the
Pending configuration section and of Half-chip moves and the secondary
phase, so the harness makes that choice itself
instead of reading the datapath's. The tap sums are cut because they never
reach a checked value. The control pipe is mapped to plain flops
(memory_map), so a counterexample maps back to a trace.

There are three tasks. The prove task builds the datapath with
EN_MPMON = 0, as in the L1-only part, where every channel is C/A. The e1
task builds it with EN_MPMON = 1 and DUMP_CHIPS = 8, so an E1 channel has
dump boundaries at chips 8, 16 and 24 and at the code epoch (quarter 3 then
has 7 chips). The signal type and the band of each service are free, so the
e1 task covers C/A and L5 channels beside E1-B and E1-C. DUMP_CHIPS only
sets the three compare constants of the quarter table, which are 1,023,
2,046 and 3,069 in the product. The e1_cover task reaches the cases below.

The harness assumes the following of its inputs.

* Every commit and every channel state has a code length of 31.
* A configuration commit carries the channel's own signal type, because
  gnl_time refuses any other.
* An update's step rate is its code rate plus JUMP_RATE (JUMP_EARLY) or
  minus JUMP_RATE (JUMP_LATE) when it carries a move, and its code rate
  otherwise. gnl_trk forms it this way when it takes the update.
* i_sec_len is at most 32.
* The state read at issue satisfies the state rule of a_state_ok. Because
  a_state_ok proves the rule for every state that the datapath writes back,
  and a start builds its own state, the assumption only leaves out states
  that the state RAM never holds.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_live_write                  A state is written back exactly for every live service
a_chip, a_frac                The code phase after the pair, sample by sample
a_carr, a_cycles              The carrier phase and its signed wrap count
a_code_rate, a_step_rate,     The applied code rate, the rate that steps the phase (with the
a_carr_rate                   move) and the carrier rate, new from the boundary on
a_move, a_move_dir            The move flag of the next interval is set only by an applied
                              update that carries one, and is held until the next boundary
a_quarter                     The quarter steps at every boundary of an E1 channel, and from 3
                              to 0, and stays 0 on every other channel
a_sec_count                   The secondary code period count steps at the code epoch of an
                              E1-C channel, to 0 at or above i_sec_len
a_ms_count, a_epoch_dump      One count and one dump for every boundary
a_state_ok                    Every written state has its chip inside its quarter and its step
                              rate equal to the applied rate with the move
a_dump_valid, a_dump_carr,    The dump's carrier phase, code fraction and SC at the first
a_dump_frac, a_dump_sc        sample after the boundary, in split and unsplit pairs
a_dump_quarter                The quarter of the interval that the sums cover
a_dump_jump, a_dump_jump_dir  The dump reports the move of the interval that it closes
a_dump_sec                    The secondary count of the code period that holds the sums
a_upd_consumed                A boundary clears the pending update, applied or not
a_cmt_done                    A boundary completes a pending configuration or NCO commit
============================  =================================================================

Together these say that a half-chip move lasts exactly one interval. It
starts at the boundary where the update that carries it is applied, it keeps
its rate up to the next boundary, and it ends there unless the update
applied at that boundary carries a new move. A stale update or one that a
pending NCO commit replaces carries no move into the interval, and the update
is consumed at the boundary, so no move is applied twice. Because the
pending flags, generations and words of every service are free, this holds
for a late update that carries a move, a disable or a start inside a moved
interval, a pending NCO or configuration commit at the opening boundary, and
every secondary code length from 0 to 32. The proof does not
show that the move is half a chip, because that depends on how many samples
the 1,023-chip interval holds. fsva_nco_e1 checks every pair of full-size E1
intervals instead (see Simulation).

=============  ===========================================================================
Cover          What e1_cover reaches, each at step 12
=============  ===========================================================================
c_split_q0     A pair split at the boundary from quarter 0 to quarter 1
c_split_q1     A pair split at the boundary from quarter 1 to quarter 2
c_split_q2     A pair split at the boundary from quarter 2 to quarter 3
c_split_q3     A pair split at the code epoch
c_move_opens   A split pair that opens a moved interval (JUMP_LATE)
c_move_closes  A split pair that closes a moved interval with no new move
=============  ===========================================================================

The prove and e1 tasks run as k-induction at depth 13 with smtbmc and
yices, and e1_cover is a cover run to the same depth. With the
state read cut, no register of the datapath outlives a service: every
register is a stage of the 11-cycle pipe from issue to write-back, and the
harness's expected values travel in a pipe of their own beside it. Any
state after 12 steps is therefore fixed by the inputs of those steps, so the
induction step closes without helper invariants. The prove task used abc pdr
before the E1 addition. In one run on a loaded machine that took
195 CPU s against 42 CPU s by induction, so both tasks now use induction.

The rates in the pending words are free in every task. An E1 rate may
therefore reach half a chip per sample or more, which the E1 replica section
of the gnl_trk specification forbids, and a move may come on any channel,
which the unit applies as on E1. The proof covers these cases as well. The
RTL's own assertions on them are not checked here, because the RTL is read
with SYNTHESIS defined. The proof does not check the secondary phase that an
update carries (``sec_known`` and ``sec_offset``).

The first runs reported a failure whose trace could not be replayed, because
the witness of the unpacked control pipe did not map back to the design.
With the pipe mapped to flops, the trace showed a_cycles failing at step 12,
with an expected carr_cycles step of 7. The harness had zero-extended the
three-bit wrap count, so a carrier phase that wraps downward in its pair
(a count of 3'b111) was expected to add seven cycles, where the
specification counts the signed number of wraps and the datapath correctly
subtracts one. This was a modelling error of the proof, not of the RTL. With
the count sign-extended the proof passes. The case became the start of
fsva_nco_epoch, which starts a channel at carr_phase 0x100 with a carrier
rate of -1/16 cycle per sample, so its first pair wraps downward, and checks
every later record. With the same zero extension put into the test's own
model, the test fails (tried once by hand), so it tells the two readings
apart.

Asynchronous FIFO (fifo_order)
------------------------------

gnl_async_fifo is read with WIDTH = 2 and DEPTH = 4, so its Gray pointers
are three bits wide and each pointer wraps after eight words. gnl_fe builds
the FIFO with 16 entries, and the simulation tests below keep that depth.
Each solver step is one instant of time, and a clock input that is high in a
step is a rising edge of that clock in that step. Before ``prep``,
formal/fifo_order/clock_tick.v replaces every flop by a global-clock flop
that loads only in steps where its own clock input is high, and the script
then checks that no clocked flop is left. Either clock, or both together,
may rise in any step, the resets and all other inputs are free, and both
sides start in reset. A step with no edge at all changes nothing, so it is
left out.

We use two tagged words. The solver picks an accepted word as the first tag
and a later accepted word as the second, writes 01 and 10 into them and 00
into every other word. A segment is the stretch of write edges with
``o_wr_run`` high, so it ends with every reset or handshake. Since the
solver may pick any pair, the assertions below say that the popped words are
accepted words, each popped at most once and in order, and that a word is
only lost at the end of its segment. They are stated on the ports alone.

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_written                     No pop returns an entry that was never written (11)
a_first_once, a_second_once   A tagged word is popped only after it was accepted, and only once
a_first_order                 The first tag is never popped after the second
a_second_after                If both are in one segment, the second is popped only after the
                              first
a_first_lost                  The first tag is popped with the lost bit that it was written with
a_drop_full                   No word is dropped while the write side has seen the first tag
                              popped and fewer than DEPTH words were accepted after it
c_drop, c_lost_pop            Covers: a word dropped at a full FIFO, and a pop with the lost
                              bit set
c_wr_wrap, c_rd_wrap          Covers: the write pointer and the read pointer wrap
============================  =================================================================

The write side "has seen" a pop when the pop is three write edges old, the
age of its synchronized read pointer. With the skew model below a pointer
sample may take one edge more, so the skew task reads the harness with SKEW
and a_drop_full then waits four edges.

Tasks
~~~~~

The prove task runs abc pdr under READ_FAST, which gnl_fe guarantees (a
40.92 MHz write clock and a 491.04 MHz read clock): a read edge comes after
every write edge and before or with the next one. ABC first merges the
registers that always agree (scorr), which roughly halved the run time. Both
resets stay free. The proof holds in every reachable state, so it covers
full FIFOs, dropped words, any number of pointer wraps and resets at any
point of the traffic.

The skew task checks the same assertions to a bounded depth with both clocks
free and with the synchronizer model that the word synchronizer proof uses
(formal/common/gnl_sync_bit_skew.sv, described below) in place of
gnl_sync_bit. A synchronized bit may then take a change one edge late, so
two signals changed at one edge of one side can be seen one edge apart by
the other side. For the read pointer we restrict this to the whole sample.
The read clock can move the read pointer several steps between two write
edges, and bits late on their own would mix two samples into a pointer that
the read side never held, which no synchronizer does (at one edge only the
bit that is changing can resolve either way). So the harness assumes that
the write side's sample of the read pointer is either new or the previous
sample, and never late at two edges in a row. The write pointer, the levels,
the toggle and the echo keep the free per-bit model.

The free task does the same with the real synchronizers. The prove_free
task is the prove task without READ_FAST, so both clocks are free and the
read clock may be the slower one. It closes too, but took 263, 444 and
831 CPU s in three runs, more than all earlier FIFO tasks together, so
``make formal`` runs it only with FORMAL_EXTRA=1 and CI leaves it out. The
cover task runs under READ_FAST, as the prove task does, and shows that its assumptions leave the
interesting behaviour possible.

==========  ===============  ===========  ========================================================
Task        Engine           Depth        What it covers
==========  ===============  ===========  ========================================================
prove       abc scorr, pdr   unbounded    READ_FAST, resets free
prove_free  abc scorr, pdr   unbounded    Both clocks and both resets free (FORMAL_EXTRA=1 only)
skew        smtbmc yices     27 steps     Both clocks and both resets free, late synchronizer
                                          samples
free        smtbmc yices     26 steps     Both clocks and both resets free
cover       smtbmc yices     34 steps     READ_FAST, resets free: c_drop at step 21, c_lost_pop
                                          and c_wr_wrap at step 29, c_rd_wrap at step 33
==========  ===============  ===========  ========================================================

A pointer wrap needs eight pushes here against 32 at 16 entries, and the
handshake after reset alone takes 17 steps, so no bounded run at 16 entries
reached one. At 4 entries the first write pointer wrap comes at step 29 with
free clocks, but each step past about 26 roughly doubles the time of a
bounded run. A free task to 30 steps, which reaches that wrap, passed outside
``make formal`` in 119 CPU s, about two thirds of the five earlier FIFO tasks
together, so the bounded tasks stop short of it and the wraps rest on the
prove tasks. A cover run with free clocks had not reached a second read
pointer wrap by step 49. abc pdr closes at 4 entries, where at 16 entries it
had not finished after 20 minutes. Without scorr it ran 18 minutes on the
prove_free model without finishing. On the skew model under READ_FAST abc
pdr ran 25 minutes (about ten CPU minutes, with scorr) without finishing, so
the skew task stays a bounded check.

Why four entries stand for sixteen
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DEPTH enters gnl_async_fifo in three places only: the width of the pointers
and their synchronizers (log2(DEPTH) + 1 bits), the number of entries, and
the full compare, which inverts the two top Gray bits and compares the rest.
The states, the toggle and echo, the request levels, the settle counters and
the synchronizer depths are the same text at every depth. A fault in the
handshake therefore shows at 4 entries as it does at 16.

The ordering argument needs three facts about the pointers. Each
synchronized pointer is a value that the other side's pointer held a few
edges earlier, because a Gray pointer changes one bit per edge of its own
clock, so a sample catches at most one bit in change, and a reset clears it
only behind a request level. The write side never runs more than
DEPTH entries ahead of what it sees of the read pointer. The read side never
passes what it sees of the write pointer. Each is a statement about pointer
differences modulo 2 x DEPTH, compared with 0 and DEPTH, and reads the same
at every power-of-two depth from 4 up. At 2 entries the pointer has only the
two bits that the full compare inverts, so the compare takes another form,
which is why the FIFO requires at least 4.

What a smaller depth changes is how many words it takes to reach a case. We
need these, with the pushes that each takes at D entries:

================================================  ======================  ==========
Behaviour                                         Pushes at D entries     At 4
================================================  ======================  ==========
Full FIFO, a dropped word and the lost bit        D without a pop         4
Entry index wrap (storage reused)                 D                       4
Pointer wrap (top Gray bit falls back to 0)       2 D                     8
Both pointers wrapped twice                       4 D                     16
================================================  ======================  ==========

The synchronizers delay each pointer by a number of edges, which does not
depend on the depth. Measured against the FIFO, the lag is therefore largest
at 4 entries, where the three pushes that a pointer sample can miss are most
of the FIFO. The argument above is reasoning, not a proof of the 16-entry
FIFO itself. That FIFO is covered by the simulation tests (fsva_fifo_* and
lib_fifo_*), which run thousands of pops through many wraps with resets in
traffic.

History
~~~~~~~

With the earlier acknowledge handshake the free task failed at step 18. A
read reset in RD_ACK let the write side enter WR_RUN while the read side was
back in RD_ACK, a later write reset was closed by the stale acknowledge
while the read clock made no edge, and the read side popped an entry that
was never written. fsva_fifo_stale_ack replays this trace edge by edge. The
toggle handshake described in the specification replaced it. The skew task
also failed on early versions of the new handshake, in which an old echo or a
synchronizer still settling after a reset closed a handshake early (at steps
15 to 26). The rules given in the specification close those cases.

At 16 entries the bounded tasks reached 24 to 34 steps, with a full FIFO at
step 33 and the first pointer wrap out of reach at step 48. k-induction with
helper invariants for the toggle handshake stayed unknown after three
attempts, because the helpers could not tell an echo of an older toggle
from a fresh one. abc pdr at 4 entries needs no helpers, so they were
removed.

The first abc pdr runs on the skew model under READ_FAST (outside ``make
formal``) failed a_drop_full, at step 45 with a three-edge view of the pop
and at steps 30 and 34 with per-bit late samples of the read pointer. In
each trace the write side dropped a word while its view of the read pointer
was older than a real synchronizer allows (a mix of two samples, or a sample
late at two edges in a row). Such a view only makes the write side think the
FIFO is fuller, which can cost a word dropped with the overflow flag but
never a word popped twice or out of order. The restrictions above describe
what the synchronizer really does.

Word synchronizer (req_ack)
---------------------------

gnl_sync_req_ack is read with WIDTH = 2 under the same edge model as the
FIFO, with both clocks and both resets free. A proof model of gnl_sync_bit
(formal/common/gnl_sync_bit_skew.sv) replaces the real one. At any edge
where its input differs from its first flop, that flop may keep its old value
once, so two levels that change at one edge can be seen one edge apart, and
a short pulse can be seen or missed.

The harness tags two accepted words as in fifo_order. It also counts rounds,
where a round ends at a destination edge that follows at least one source
edge, and starts the count again at any reset.

=============================  ================================================================
Assertion                      Meaning
=============================  ================================================================
a_written                      No delivered word comes from the unwritten holding register (11)
a_first_once, a_second_once    A tagged word is delivered only after it was accepted, and once
a_first_order                  The first tag is never delivered after the second
a_second_after                 The second tag is delivered after the first, unless a reset came
                               after the first was accepted or it was raised over an
                               acknowledge still held high by a destination reset
a_word_settled                 The holding register is not written between the destination
                               edge before a take and the take itself
a_restart_ends                 Both restarts have ended 72 rounds after the last reset
a_word_ends                    ``o_src_busy`` is low 18 rounds after the last accepted word,
                               once 90 rounds have passed since the last reset
=============================  ================================================================

The prove task runs abc pdr and proves all of them unbounded. The cover task
reaches a second tag delivered after the first and one delivered after the
first was lost. The proof fails, as it should, on copies of the RTL with two
beats instead of eight, with an acknowledge that resets low or that follows
the request during a destination restart, and with a beat that toggles
without waiting for its echo (the restart bound then fails, because a fast
side can toggle the beat twice between two edges of the other side). The
handshake before the restart was added fails a_word_settled.

Search passes of the detection unit (det_pass)
----------------------------------------------

gnl_det_pass runs with NUM_LANES = 8 and CODE_CHIPS = 1,023, so a full
search takes 256 passes and the job's start_bin and bin_count range over all
15 bits. We keep the L1 code length because the number of reduction steps
follows from it and from BIN_W (five here, as in the product), and the proof
is quick at that size. gnl_det is replaced by free inputs under the rules
that its sequencer keeps:

* at most one of i_dwell_init, i_test_init and i_abort is high in a cycle,
* i_searching is high only between a dwell start and the next test start or
  abort, and i_test_issue only after a test start, never in a cycle with one
  of those strobes,
* the job's start_bin, bin_count and nc_ms hold from the cycle of
  i_dwell_init to the end of the search. The search ends with the next strobe
  or with a free harness input (i_search_end), after which i_searching stays
  low until the next dwell, so the job may change between two dwells.

Everything else is free: i_hold, i_pd_room, i_pass_ready, the counting
strobes, the test inputs and the other job fields. An nc_ms above 20 splits
each pass into segments, and a pass counts as taken at its last segment. We
say that the search runs with the channel free in a cycle where i_searching
and i_pd_room are high and i_hold and o_segment_capture are low. The
properties below hold for every search pass offered (o_pass_valid with
i_searching), with N = ceil(min(bin_count, 2 CODE_CHIPS) / NUM_LANES).

============================  =================================================================
Assertion                     Meaning
============================  =================================================================
a_start_range                 The pass starts below 2 CODE_CHIPS
a_start_bin                   Pass p starts at (start_bin + p x NUM_LANES) mod 2 CODE_CHIPS,
                              where p is its own pass number
a_pass_number                 The pass number is the count of passes taken in the dwell
a_pass_count                  No pass is offered once N have been taken, so none for a
                              bin_count of 0
a_last_pass                   last_pass is set on pass N - 1 and on no other
a_first_pass                  If the search has run with the channel free since the dwell
                              start and N > 0, the first pass is offered 6 cycles after
                              i_dwell_init at the latest
a_pass_offered                From the sixth cycle on, a pass is offered in every cycle that
                              the search runs with the channel free, until N are taken
c_first_due                   Cover: a first pass offered exactly 6 cycles after i_dwell_init,
                              the search having run with the channel free since the start
c_reduced_last                Cover: the last of two passes of a start_bin of 15 x 2,046 or
                              more
c_reduced_wrap                Cover: a reduced start bin whose second pass wraps to bin 0 to 7
c_clipped                     Cover: the second pass of a bin_count of 32,767 (256 passes)
c_segment                     Cover: the last segment of a split last pass
============================  =================================================================

Together these say that a search which runs to its end takes exactly N
passes, numbered from 0 in order, each starting where the specification puts
it. The six cycles are the one cycle that a pass would wait without the
reduction and the five that the specification allows it. c_first_due
shows that the first pass can take all six, so the bound is exact.

The prove task closes by k-induction at depth 2 with the helper invariants
below, which name registers of gnl_det_pass. With them every property
follows from one cycle to the next, and each helper is proved with the rest.

============================  =================================================================
Helper                        Meaning
============================  =================================================================
h_count, h_total, h_taken     The pass counter and the pass count of the module equal the
                              passes taken and N, and no more than N are taken
h_reducing, h_reduce_step     The reduction runs in cycles 1 to 5 after i_dwell_init, with
                              step 5 - c due in cycle c
h_reduce_bin, h_reduce_none   While step k is due, the start bin is the job's modulo
                              2 CODE_CHIPS x 2^(k + 1), and no pass has been taken
h_next_start                  After the reduction the start bin register holds
                              (start_bin + taken x NUM_LANES) mod 2 CODE_CHIPS
h_age                         The harness's dwell cycle count is never 0
============================  =================================================================

The bmc task checks the same assertions without the helpers to 12 steps,
which take in the reset, the dwell start, the five reduction steps and the
first four passes. It needs no register names, so it runs on any version of the module.
The cover task runs to 12 steps.

Each of the faults below was put into a copy of gnl_det_pass.sv and run
against the prove and bmc tasks. The prove task ends UNKNOWN on each, because
the induction step fails first, and the bmc task gives the trace.
fsva_det_pass or fsva_det_pass_lanes128 fails on each fault as well.

=========================================================  ===============================================
Fault                                                      Outcome
=========================================================  ===============================================
Four reduction steps instead of five                       induction fails on h_reduce_step, and
                                                           a_start_range and a_start_bin fail at step 7
No clamp of the pass count at 2 CODE_CHIPS                 induction fails on h_total, and a_last_pass,
                                                           a_first_pass and a_pass_offered fail at step 8
A search pass offered while the reduction runs             induction fails on a_start_range, which fails at
                                                           step 3
The reduction runs on when its last step subtracts         induction fails on a_pass_offered, which fails
                                                           at step 8 with a_first_pass
A pass start wraps above 2 CODE_CHIPS instead of at it     induction fails on h_next_start, and
                                                           a_start_range and a_start_bin fail at step 9
=========================================================  ===============================================

Results
-------

Every row below comes from one ``make formal FORMAL_JOBS=2`` at commit
67505b6, the RTL of the Galileo E1 release, except the prove_free row, which
comes from ``make formal FORMAL_PROOFS=fifo_order_prove_free FORMAL_EXTRA=1
FORMAL_JOBS=1`` at the same commit, and the det_pass rows, which come from
``make formal FORMAL_PROOFS=det_pass FORMAL_JOBS=1`` with gnl_det_pass.sv of
commit 36ffe40 at a load average of about 1.5. The tools were Yosys 0.69, SBY 0.68,
Yices 2.7.0 and Bitwuzla 0.8.2 on the 8-core machine, with a limit of
1,200 s per proof (3,000 s for prove_free). Other work kept the load average between 17 and 29, so a
proof got about a third of a core and the wall times are about three times
the CPU times. Each result gives the wall time and, in parentheses, the CPU
time of the proof's own processes, solvers included, as ``formal/run.sh``
reports it.

===========  ============  ======================  ===============  ==========  ===================
Proof        Task          Size                    Engine           Depth       Result
===========  ============  ======================  ===============  ==========  ===================
fifo_order   prove         WIDTH 2, 4 words        abc scorr, pdr   unbounded   pass, 369 s (140)
fifo_order   prove_free    WIDTH 2, 4 words        abc scorr, pdr   unbounded   pass, 1,434 s (831)
fifo_order   skew          WIDTH 2, 4 words        smtbmc yices     27 steps    pass, 54 s (33)
fifo_order   free          WIDTH 2, 4 words        smtbmc yices     26 steps    pass, 42 s (19)
fifo_order   cover         WIDTH 2, 4 words        smtbmc yices     34 steps    pass, 156 s (54)
trk_sched    prove         2 L1 + 1 L5             smtbmc yices     k = 3       pass, 145 s (43)
trk_sched    bound         2 L1 + 1 L5             smtbmc yices     k = 3       pass, 246 s (75)
trk_sched    cover         2 L1 + 1 L5             smtbmc yices     40 cycles   pass, 99 s (30)
jobq_end     prove         JOB_DEPTH 2             abc pdr          unbounded   pass, 33 s (10)
jobq_end     bound         JOB_DEPTH 2             abc pdr          unbounded   pass, 105 s (32)
jobq_end     core_bound    JOB_DEPTH 2, 5-cycle    abc pdr          unbounded   pass, 166 s (46)
                           core milliseconds
jobq_end     cover         JOB_DEPTH 2             smtbmc yices     60 cycles   pass, 29 s (7)
jobq_end     core_cover    JOB_DEPTH 2, 5-cycle    smtbmc bitwuzla  60 cycles   pass, 171 s (52)
                           core milliseconds
meas_epoch   latch         NUM_CH 3                abc pdr          unbounded   pass, 51 s (16)
meas_epoch   latch_cover   NUM_CH 3                smtbmc yices     30 cycles   pass, 8 s (2)
meas_epoch   trk           2 L1 + 1 L5             smtbmc yices     k = 4       pass, 245 s (76)
meas_epoch   trk_cover     2 L1 + 1 L5             smtbmc yices     30 cycles   pass, 1,111 s (370)
nco_epoch    prove         3 channels, 31 chips    smtbmc yices     k = 13      pass, 118 s (46)
nco_epoch    e1            3 channels, 31 chips,   smtbmc yices     k = 13      pass, 126 s (53)
                           8-chip quarters
nco_epoch    e1_cover      as e1                   smtbmc yices     13 cycles   pass, 146 s (46)
req_ack      prove         WIDTH 2                 abc pdr          unbounded   pass, 368 s (117)
req_ack      cover         WIDTH 2                 smtbmc yices     60 steps    pass, 194 s (96)
det_pass     prove         8 lanes, 1,023 chips    smtbmc bitwuzla  k = 2       pass, 2 s (2)
det_pass     bmc           8 lanes, 1,023 chips    smtbmc bitwuzla  12 steps    pass, 3 s (3)
det_pass     cover         8 lanes, 1,023 chips    smtbmc bitwuzla  12 steps    pass, 1 s (1)
===========  ============  ======================  ===============  ==========  ===================

Seven tasks have since moved to other engines to save CPU time in CI. Every
mode, depth and property is unchanged, and each cover is reached at the
same step as before. The table compares the CI run of the release tree with
one ``make formal FORMAL_JOBS=2`` on the new engines, both on the loaded
8-core machine (load average about 20), in CPU seconds. Unchanged tasks
moved by -30% to +25% between these two runs, so the smaller differences
are noise.

============  ============  ======================  ===========================  ======  =====
Proof         Task          Engine before           Engine now                   Before  After
============  ============  ======================  ===========================  ======  =====
fifo_order    skew          smtbmc yices            smtbmc bitwuzla              21      10
fifo_order    free          smtbmc yices            smtbmc bitwuzla              13      6
trk_sched     prove         smtbmc yices            smtbmc bitwuzla              30      8
trk_sched     bound         smtbmc yices            smtbmc bitwuzla              41      8
trk_sched     cover         smtbmc yices            smtbmc bitwuzla              16      4
meas_epoch    trk_cover     smtbmc yices            smtbmc --nounroll yices      237     210
req_ack       cover         smtbmc yices            smtbmc bitwuzla              81      35
============  ============  ======================  ===========================  ======  =====

The whole run on the new engines took 854 CPU seconds. The figures of the
release run below are from the old engines.

The whole run gives the figures below. They matter most for CI on a
two-core machine.

=====================  ==============================================================
Item                   ``make formal FORMAL_JOBS=2``, commit 67505b6
=====================  ==============================================================
Tasks                  21 passed, 0 failed, none known
Wall time              2,032 s (33 min 52 s), load average 17 to 29
CPU time               1,363 s (1,347 s user, 17 s system), the same as the sum of
                       the proofs' own times that ``formal/run.sh`` prints
Longest task           meas_epoch trk_cover, 370 CPU s, one solver process
=====================  ==============================================================

On an idle two-core machine the proofs therefore cannot take less than about
680 s, half the CPU time. ``.ci/run`` runs them one at a time there
(FORMAL_JOBS = 1), and then only the five k-induction tasks, with 293 CPU s
between them, can use both cores, so we expect about 1,200 s. This is an
estimate from the CPU times, not a run on two cores, and CPU times measured
on a loaded machine can be higher than on an idle one. meas_epoch trk_cover
came within 89 s of its limit in wall time (see Weaknesses).

The trk_sched and meas_epoch trk tasks close by k-induction at depths 3 and
4 with helper invariants, so they hold at every depth. The FIFO is proved at
4 entries under READ_FAST in CI. With both clocks free it is proved by the
prove_free task, which only ``make formal FORMAL_EXTRA=1`` runs, and in CI
the free and skew tasks are bounded checks that stop short of the first
pointer wrap (step 29).

A task listed in ``dv/known_failures.txt`` prints as KNOWN and does not fail
the run, because ``formal/run.sh`` reads that file. No proof is listed
there now. The job queue is proved to end every accepted job in exactly
one record, within a bound while sample ticks come, and within window_ms + 2
core milliseconds per wait when samples stop.

The four fifo_order tasks replace five at 16 entries. In an earlier run of
``.ci/run`` (FORMAL_JOBS = 3, 600 s per proof, load average 17 to 29) those
five took 956 s of wall time (prove 4 s, bmc 38 s, free 90 s, skew 227 s,
traffic 597 s). That run timed the proofs by wall clock only, so their CPU
times come from ``formal/run.sh`` on a copy of the earlier files, one proof
at a time: 173 CPU s in all (prove 4, bmc 5, free 16, skew 80 and traffic
68). The four tasks at 4 entries took 169 CPU s in their first run and
246 CPU s in the run above. Most of the difference is abc pdr on the prove
task, which has taken 83 to 140 CPU s on the same files.

Planted faults
--------------

Each unbounded proof was run once against a copy of the RTL with one planted
fault, to see that it fails. The copies live only in the build folder.

=============  ===========================================================  ===========================================
Proof          Fault                                                        Outcome
=============  ===========================================================  ===========================================
trk_sched      The scheduler picks a channel whose service is in flight     induction fails on a_issue_free
jobq_end       A directly written record of entry 0 leaves it held          a_stay fails at step 19 (bound task)
meas_epoch     gnl_trk completes an epoch on the L1 band alone              induction fails on a_done_landed
meas_epoch     The latch buffer drains while its epoch is still armed       a_shown_after_done fails at step 7
meas_epoch     A refused epoch pair does not count its band as finished     induction fails on h_band_stage
meas_epoch     gnl_trk never raises o_meas_abandon                          induction fails on a_abandon_refused
meas_epoch     The time base drains an abandoned epoch                      a_shown_kept fails at step 8
nco_epoch      The wrap count is added to carr_cycles as unsigned           a_cycles fails at step 12
nco_epoch      A boundary with no update applied keeps the moved step       a_step_rate fails at step 12 (e1 task)
               rate, so the move runs on
nco_epoch      The boundary from quarter 0 to quarter 1 is one chip late    a_upd_consumed fails at step 4 (e1 task)
nco_epoch      The dump reports the quarter after the boundary              a_dump_quarter fails at step 12 (e1 task)
nco_epoch      An update of an older generation is applied                  a_code_rate fails at step 12 (e1 task)
fifo_order     The full compare inverts only the top Gray bit               a_second_after fails at step 29 (prove)
fifo_order     The write Gray pointer keeps its top bit at the wrap, so     a_second_once fails at step 44 (prove)
               the fault shows only once the pointer wraps
=============  ===========================================================  ===========================================

A failed induction step gives no trace from reset, but SymbiYosys reports it
as UNKNOWN, which ``make formal`` counts as a failure.

The four E1 faults were run as bounded checks of the e1 task to depth 13
(the task's script with ``mode bmc``), which gives a trace from reset. Each
took under 30 CPU s.

Simulation
----------

The same properties are written again as concurrent SVA in small testbenches
under dv/unit/formal_sva, driven by random traffic that keeps to the proof's
assumptions, and run through the test runner with assertions on.

=======================  ========================  ================================================
Test                     Unit                      Properties
=======================  ========================  ================================================
fsva_trk_sched           gnl_trk_sched             Band, no issue while in the pipeline, pair
                                                   order per channel, refused pair not served,
                                                   112-cycle bound, with every channel followed
fsva_fifo_rd_fast        gnl_async_fifo            Words in order within the segment, lost flag,
                                                   fill level, drops only at a full FIFO (seen
                                                   three write edges late), read clock 12 times
                                                   the write clock, 30 resets, pointer wraps
                                                   (14,565 pops)
fsva_fifo_wr_fast        gnl_async_fifo            The same with the write clock faster than the
                                                   read clock (7 ns and 10.3 ns), so the FIFO
                                                   fills (17,709 pops, 11,372 words dropped)
fsva_fifo_depth4         gnl_async_fifo            The clocks of fsva_fifo_wr_fast at 4 entries,
                                                   as in the proof, with another seed (14,024
                                                   pops, 15,237 words dropped)
fsva_fifo_stale_ack      gnl_async_fifo            The free-clock trace that broke the earlier
                                                   handshake, edge by edge, then traffic on both
                                                   clocks: pops never outnumber accepted words
fsva_jobq_end            gnl_time_jobq             Record only for a held entry, record ends the
                                                   entry, entry ends only with its record,
                                                   100-cycle bound with samples running
fsva_jobq_core_ms        gnl_time_jobq             The same with samples stopping for long
                                                   stretches, CORE_MS_CYCLES = 4, a 200-cycle
                                                   bound and at least 10 timeout records
fsva_meas_epoch          gnl_trk, gnl_time_base    Both halves of the latch rule over 429 epochs,
                                                   with starts and disables at random and the
                                                   record port stalling, and no epoch abandoned
fsva_meas_refused_epoch  gnl_trk, gnl_time_base    The same with one epoch pair refused by a full
                                                   L5 ring. Its epoch is abandoned with the L1
                                                   record dropped, and 321 later epochs end with
                                                   419 records presented
fsva_nco_epoch           gnl_trk                   Every measurement record and dump chained from
                                                   the one before across NCO commits at random
                                                   epochs, with a falling carrier from the first
                                                   pair (291 commits, 955 falling wraps)
fsva_nco_e1              gnl_trk                   The same chaining on an E1-B and an E1-C channel
                                                   at full size (1,023-chip quarters, E1_SEC_LEN
                                                   25, code rates of 0.35 to 0.49 chip per
                                                   sample), with a loop update after every dump,
                                                   about half of them with a move, and
                                                   configuration commits that leave an update stale
                                                   or NCO commits that drop it. Every dump's
                                                   quarter, jump, direction and secondary count are
                                                   checked (60,000 pairs, 96 boundaries, 22 moves,
                                                   10 stale updates inside a moved interval, 17
                                                   moves dropped, splits at every boundary kind)
fsva_det_pass            gnl_det_pass              The seven search pass properties at 8 lanes
                                                   over 2,000 dwells, with start bins and counts
                                                   drawn from all 15 bits and from the edges of
                                                   the window and the pass count, segmented
                                                   passes, aborts and test passes between dwells
                                                   (430,740 passes, 357,570 of them from a
                                                   start_bin of 2,046 or more, 1,208 clipped
                                                   counts, 204 dwells without passes, 893 first
                                                   passes timed from the dwell start)
fsva_det_pass_lanes128   gnl_det_pass              The same at 128 lanes, as in the default build
                                                   (24,426 passes, 980 clipped counts)
=======================  ========================  ================================================

Every test passes. fsva_det_pass and fsva_det_pass_lanes128 were run with
``make test-NAME`` and in the second simulator with the command of ``make
test-sim2``, on gnl_det_pass.sv of commit 36ffe40, and gave the counts above
in the first. Every timed first pass came exactly six cycles after the dwell
start. fsva_nco_epoch, fsva_nco_e1, fsva_meas_epoch and
fsva_meas_refused_epoch were run again at commit 67505b6 with the test runner that ``make
test-NAME`` calls, and gave the counts above. The other seven were not run
again at that commit. The pop and drop counts of the FIFO tests are from
``make test-NAME`` after the FIFO depth became a parameter. The four FIFO
tests also pass in the second simulator, run alone with the simulator command
of ``make test-sim2``.

fsva_meas_refused_epoch was also run once by hand against two of the planted
faults of the epoch latch. It fails on a_epoch_ends when a refused band is
not counted as finished, and on a_shown_record when the time base drains an
abandoned epoch (with the time base's own assertion on this taken out).

fsva_nco_e1 was run once the same way against a copy of gnl_trk_dp that
applies an update of an older generation, one of the planted faults of the
e1 task. It fails on a_pair_step.

Weaknesses
----------

FIFO proof with free clocks runs outside CI
  The FIFO property is proved unbounded at 4 entries with the read clock at
  least as fast as the write clock, as gnl_fe runs it, in every ``make
  formal``. The proof with both clocks free takes 263 to 831 CPU s and runs
  only with FORMAL_EXTRA=1. In CI a reuse of the FIFO with a slower read
  clock rests on the free and skew tasks (26 and 27 steps) and on simulation
  (lib_fifo_overflow, fsva_fifo_wr_fast).

The 16-entry FIFO is covered by reasoning and simulation
  The proofs run at 4 entries. That they stand for the 16 entries of gnl_fe
  is the argument of the FIFO section, not a proof. The simulation tests run
  the 16-entry FIFO through many wraps with resets in traffic.

Skew model of the read pointer
  The skew task takes the read pointer's sample on the write side as new or
  one edge late as a whole, never bit by bit and never late twice in a row.
  That is what a Gray pointer synchronizer does, but it is an assumption of
  the proof, and with bits late on their own the proof fails on a_drop_full
  (see the FIFO section).

Time limit of the epoch latch cover
  meas_epoch trk_cover took 1,111 s of wall time against the limit of
  1,200 s in the run of the results table, at 370 CPU s (264 CPU s in an
  earlier run, one proof at a time). On a machine loaded
  more heavily it can time out, which ``make formal`` counts as a failure.
  FORMAL_TIMEOUT raises the limit of every proof.

E1 quarters and the move at a small size
  The nco_epoch e1 task runs 8-chip quarters in a 31-chip code, not the
  1,023-chip quarters of the product, and it takes the step rate of an
  update as gnl_trk's ingress forms it, without proving that ingress. It
  does not show that a move is half a chip, which depends on how many
  samples a full interval holds. fsva_nco_e1 checks these at full size in
  simulation, and the trk_e1 unit tests check the ingress against the model.
