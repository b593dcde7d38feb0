Detection and job control (gnl_det)
===================================

gnl_det runs one acquisition job at a time. A search job loads the PRN's code,
sends its passes through gnl_acq and gnl_dfft, and watches the evaluation
stream to keep the four largest peaks. It then verifies the peaks on fresh
snapshot milliseconds and hands a verified peak to tracking. This follows the
parallel search of the paper "Performance of low-complexity code acquisition
for direct-sequence spread spectrum systems" by Yu and Collings, section 3.1
(Parallel search structure): maximum selection over all cells at the search
stage, then A tests at the verification stage that must cross the threshold at
least B times, with a false-alarm penalty handled by gnl_time. The paper's
crossing probability for one cell, exp(-R^2 / 2 sigma^2) in its section
3.2.2 (Conventional correlator detector with frequency offset), is for the
amplitude. On our power cells it reads exp(-R / 2 sigma^2) at NC = 1.

The unit has five parts. gnl_det itself sequences the job (captures, code
load, search, tests, re-dwells and aborts) and holds every state transition.
gnl_det_pass forms the search and test passes and counts them as they are
issued, read, accumulated and evaluated. gnl_det_eval computes each pass's
floor and threshold and keeps the peak list. gnl_det_ver picks the peaks to
verify, counts their tests, decides B of A and puts the record's peaks in
order. gnl_det_drift does the drift correction. The sequencer tells
gnl_det_pass and gnl_det_ver which step is running by one-cycle strobes, and
they answer with flags that the sequencer tests in the same cycle, so
no step takes a cycle more than it would in one module.

Jobs
----

gnl_time offers a job with ``i_job_valid`` and ``i_job`` (``job_issue_t``), and
``o_job_ready`` is high only while the engine is idle. Every accepted job ends
in exactly one ``o_res`` (``acq_result_t``), held until ``i_res_ready``. The
record's peaks are put in order by a two-stage compare network, so
``o_res_valid`` rises two cycles after the job's last step. While
``i_res_ready`` is low the engine waits and takes no new job. ``o_busy`` is high
from acceptance until the result is taken.

A capture job (kind JOB_CAPTURE) pulses ``o_cap_start`` once ``i_cap_busy`` is
low and no pass is left in gnl_acq. It ends with ACQ_CAPTURED and
``capture_sc`` = ``i_cap_sc`` on ``i_cap_done``, with ACQ_ABORT_RESTART on
``i_cap_abort``, or with ACQ_ABORT_TIMEOUT if neither comes in time (see
Capture wait bound). We keep a snapshot-valid flag. A capture start clears it and
only a completed capture sets it, and a parity error clears it as well. A
search that finds the flag clear, or has ``new_capture`` or ``force_capture``
set, takes a capture first. If that capture aborts, the search ends with
ACQ_ABORT_RESTART.

Search
------

After the capture (if any) we pulse ``o_load_valid`` with the job's code and
wait for ``i_load_done``. A search over bins [start_bin, start_bin +
bin_count) takes passes = ceil(min(bin_count, 2 CODE_CHIPS) / NUM_LANES)
passes (none if bin_count is 0). Every start_bin that JOB_BINS can hold is
taken modulo 2 CODE_CHIPS, so on L1 a start_bin of 3,996 searches the same
bins as 1,950. A bin_count of 2 CODE_CHIPS or more searches every bin once,
as 2 CODE_CHIPS does, and the mask of the last pass (see Evaluation) drops
its lanes whose place in the window is 2 CODE_CHIPS or more. Pass p has

- start_bin = (start_bin + p x NUM_LANES) mod 2 CODE_CHIPS,
- nc_ms = the job's nc_ms, snap_ms = 0, the job's centre_rate,
- last_pass set only on the last pass, and pass = p,
- resume and more_segments clear (unless the pass is split, see below).

Passes are offered as soon as gnl_acq takes them (it holds two), so they run
back to back. When ``o_fl_valid`` has come for every pass (the last
millisecond of each is accumulated) we pulse ``o_flush``, and the search ends
when the flush's evaluation has been processed. A search without passes sends
no flush and ends at once. Its peak list stays empty, so the dwell has no
peak to verify and ends like a dwell whose peaks all failed their tests, with
zero crossings, tests and peaks_verified.

The start bin is reduced by a subtraction of 2 CODE_CHIPS x 2^k where it
fits, for k = 4 down to 0, one step per cycle from the start of each dwell.
The dwell's first pass is offered once the five steps are done, which can
delay it by up to five cycles.

The evaluation needs each pass's start bin, lane offset and test Doppler bin
when its cells arrive, so we keep them in a queue of four from issue until the
pass's evaluation ends. A pass (search or test) is offered only while the queue
has room. The queue fills only at NC = 1 while the FFT sets the pace, as it
does at 128 lanes. There the evaluation of pass p ends about 150 cycles after
gnl_acq frees the slot for pass p + 4, and that pass is offered this much
later. The correlator does not notice, because pass p + 3 is already loaded
and pass p + 4 still has most of a millisecond to preload. A 128-lane search
at NC = 1 takes 2,048 cycles per pass, the FFT's own rate.

Passes longer than the snapshot
-------------------------------

The snapshot holds 20 ms, so when nc_ms is above 20 we split every search pass
into segments of 20 ms and a last segment of the remainder, and read each
segment from a capture of its own. NC = 24 gives 20 + 4, and NC = 64 gives
20 + 20 + 20 + 4. Segment s of pass p has the pass's start_bin, last_pass and
pass number, snap_ms = 0, its own length as nc_ms, and

- resume set for s > 0, so gnl_acq does not mark its first millisecond as the
  first of the pass,
- more_segments set on every segment but the last, so gnl_acq does not mark
  its last millisecond as the last of the pass.

Segment 0 of pass 0 is read from the dwell's capture (the one taken at the
start of the job, or the snapshot already held). Every later segment,
including segment 0 of each later pass, waits until ``i_pass_done`` has come
for all segments issued, then takes a capture and is issued once it has
completed. The order is therefore segment, capture, segment, capture and so
on, for example 32 segments and 31 captures in a 16-pass search at NC = 24.

A capture that aborts between two segments leaves the pass partly
accumulated in the NC RAM, without its last millisecond. We then abort as for
a parity error (see Errors), so gnl_dfft drops the partial cells and never
evaluates them, and the job ends with one ACQ_ABORT_RESTART record. Without
the abort, the first millisecond of the next job's first pass would read the
partial cells as the evaluation stream of a pass that never ended.

gnl_dfft adds the segments into the same NC cells, so the floor, the
evaluation and the peak list see one pass of nc_ms milliseconds. Only
segment 0 enters the evaluation queue, and ``i_fl_valid`` comes once per pass.
Because nc_ms + A x V is then above 20, every peak's verification starts on a
capture of its own, as described under Verification.

Each pass keeps the SC of the capture its segment 0 was read from, and each
listed peak keeps that of its pass. Drift correction starts from it. With
nc_ms up to 20 every pass of a dwell is read from the dwell's capture, so all
peaks share its SC. Note that every segment after the first costs a capture of
20 ms of samples, so a full search at NC = 24 takes well over half a second
and is meant for weak signals only.

Floor and threshold
-------------------

For each pass the floor sum S and lane count n from gnl_dfft give

  floor = min(((S >> 6) x RECIP(n)) >> 24, 2^32 - 1),
  RECIP(n) = floor((2^24 + floor(n / 2)) / n) for n >= 1, RECIP(0) = 0

which is the mean cell of the unmasked lanes through a constant table, never a
divide. The table has NUM_LANES + 1 entries and is built when the design is
elaborated. A lane count above NUM_LANES, which gnl_dfft never sends, reads
RECIP = 0. The threshold is

  R = min((alpha x floor) >> 12, 2^32 - 1)

with ``alpha`` unsigned Q4.12 (4,096 is 1.0). A cell crosses when it is
strictly greater than R. The floor includes every lane that gnl_acq did not
mask, even lanes past bin_count. Note that alpha = 0 gives R = 0, so every
nonzero cell crosses and every test of every peak passes. gnl_det takes alpha
from the job as it is. The register resets to 2.5, the value at which the
detection figures were measured, where a noise-only peak passes two of three
3 ms tests with a probability of 1.21e-3 (False verification). A verified
noise peak is handed to a channel that cannot lock, so the confirmation
window turns it into a false alarm rather than a false track.

The floor and threshold take 8 cycles from ``i_fl_valid``. The evaluation
stream is delayed by EV_DELAY = 20 cycles before it is compared, which covers
the arithmetic and the few cycles by which the first evaluated word can lead
the floor pulse. An assertion checks that every delayed word finds its
threshold ready. After an abort or a new dwell the words still in the delay
line are dropped.

Evaluation
----------

For a search pass a lane is masked when ``i_ev_mask`` is set or when
p x NUM_LANES + lane >= bin_count. gnl_acq sets ``i_ev_mask`` on the last
pass where p x NUM_LANES + lane >= 2 CODE_CHIPS, for the lanes that repeat
bins of pass 0. Both rules take the lane's place in the job, never its code
bin, so a window that wraps at bin 0 is evaluated whole. For every unmasked
lane we

- add the number of its 64 cells above R to ``crossings``,
- set ``saturated`` if any of its words has ``i_ev_sat``,
- take its largest cell as a candidate (the first one in bin order when two
  are equal), with code bin (pass start + lane) mod 2 CODE_CHIPS and Doppler
  bin k, and offer it to the peak list. With ``search_thresh_en`` set only a
  candidate above R is offered.

The peak list has four slots (0 to 3), each holding bin, Doppler, value, and
the floor, threshold and capture SC of its pass. It is cleared at the start of every dwell. A
candidate is near a listed peak when their code bins differ by 0 or 1,
circularly over 2 CODE_CHIPS bins (bins 2,045 and 0 are neighbours), whatever
the Doppler bins. Then:

1. If the candidate is near a listed peak, it replaces the lowest-numbered
   such slot if its value is strictly larger, and is dropped otherwise.
2. Otherwise it fills the lowest-numbered empty slot.
3. Otherwise it replaces the slot with the smallest value (the lowest-numbered
   one on a tie) if its value is strictly larger.

Taking the lane's largest cell first gives the same list as offering all 64
cells in bin order, because cells of one lane are always near each other.

Saturated dwells
~~~~~~~~~~~~~~~~

gnl_dfft stops an NC cell at 2^32 - 1 rather than letting it wrap, and flags
the word that holds it. The record's ``saturated`` bit is set when any word
of the last dwell that gnl_acq did not mask held such a cell, in a search
pass or a test pass. Lanes past bin_count count too, as they do for the
floor. Everything else follows the rules above with the saturated value,
which gives the following:

- The floor is the mean of the cells as stored, so saturated cells enter it
  at 2^32 - 1 and the floor is too low by whatever they lost.
- A lane with several saturated cells offers the first of them, in Doppler
  bin order k = 0 to 63, which need not be the true Doppler bin.
- A saturated peak is never replaced by another saturated neighbour, because
  a replacement must be strictly larger. Saturated candidates that are not
  near a listed peak fill the empty slots and then cannot displace a
  saturated smallest entry.
- When R itself saturates at 2^32 - 1, no cell crosses, in the search or in
  a test.

Verification
------------

Peaks are verified strongest first (the largest value, the lowest slot on a
tie), each at most once, and at most ``verify_peaks`` per dwell. The record's
floor and threshold are those of the first peak picked. Each pick scans the
four slots afresh, one per cycle, both when the search ends (with or without
passes) and when a peak fails its tests.

For a picked peak we run A = ``a_tests`` tests of V = ``v_ms`` milliseconds.
Test t (from 0) is a pass with nc_ms = V, last_pass clear, and a start bin
that puts the peak's corrected bin b' (below) on lane NUM_LANES / 2, that is
(b' - NUM_LANES / 2) mod 2 CODE_CHIPS. Its snapshot milliseconds are:

- If nc_ms + A x V <= 20, test t starts at snap_ms = nc_ms + t x V in the
  search's snapshot. Every peak of the dwell uses these same milliseconds.
- Otherwise each peak's verification starts with a new capture and test 0 at
  snap_ms = 0. Each later test follows on the next millisecond, and a test
  that would run past millisecond 20 takes another capture and starts at 0.

A test crosses when the cell of lane NUM_LANES / 2 and Doppler bin k of that
test pass is strictly greater than R from the same pass's own floor. After
the A tests we flush. With at least B = ``b_needed`` crossings the peak is
verified. Otherwise the next peak is tried. When no peak is left (or
verify_peaks have been tried), the job re-dwells while attempt + 1 <
``attempts``: it takes a new capture, increments attempt and searches again
(the code is still loaded). Without attempts left it ends as ACQ_NOT_FOUND.

False verification
~~~~~~~~~~~~~~~~~~

A peak that is only noise still gets its A tests. They read milliseconds
that the search never saw, so its test cells are noise cells like any other,
whatever made the peak the largest of its dwell. A test cell of V ms is the
sum of V independent exponential cells, and the floor of its pass is the
mean of such sums, V times the mean of one exponential cell. With
R = alpha x floor a noise cell therefore crosses with the Erlang tail

  p = exp(-alpha V) x sum over k = 0 to V - 1 of (alpha V)^k / k!

which is exp(-R / 2 sigma^2) at V = 1. The floor is itself an estimate, the
mean of 8,192 cells that are partly correlated between neighbours. Its
spread of about 2% raises the mean of p by about 0.5% at the defaults, so we
leave it out. The tests of one peak are independent, and the peak passes as
the paper's verification stage does (Yu and Collings, section 3.2, the
false-alarm probability of the verification stage), with

  P_FV = sum over i = B to A of C(A, i) p^i (1 - p)^(A - i).

.. list-table::
   :header-rows: 1

   * - alpha (Q4.12)
     - p, V = 3 ms
     - P_FV, 2 of 3
     - One false verification in
   * - 0 (register reset value)
     - 1
     - 1
     - every peak
   * - 2.5 (10,240)
     - 0.0203
     - 1.21e-3
     - 823 peaks
   * - 3.0 (12,288)
     - 6.23e-3
     - 1.16e-4
     - 8,600 peaks
   * - 3.5 (14,336)
     - 1.83e-3
     - 1.01e-5
     - 99,000 peaks
   * - 4.0 (16,384)
     - 5.22e-4
     - 8.2e-7
     - 1.2 million peaks

An absent PRN has two peaks verified at the default ``verify_peaks``, so it
is reported found with about twice the per-peak figure (2.4e-3 at
alpha = 2.5). Note that with the
reset value of ``alpha`` R is 0, every cell crosses, and every search
verifies its strongest peak, so the host must always program ``alpha``.
``make test-stats_acq_false_verify`` checks p and P_FV at alpha = 2.5 on the
bit-exact model (see the results page).

The figure holds only while a cell's noise is independent from one
millisecond to the next. An input that puts the same waveform into every
millisecond (a DC offset, or a residue locked to a pulse train) gives some
cells a steady part that crosses in test after test like a weak signal.

Signal loss in the tests
~~~~~~~~~~~~~~~~~~~~~~~~

A test reads only the listed bin, never its neighbours. A signal's
correlation peak spans the two half-chip bins on either side of its code
phase, and the search lists whichever of them came out larger. At a short
dwell noise can make that the one farther from the signal. That bin is a
quarter to half a chip off, so its test cells carry 2.5 to 6 dB less signal
than the peak of the correlation triangle, a loss that the search did not
see. A high-pass ahead of the engine (a fast DC loop in gnl_fe) widens the
loss, because it spreads the peak over more bins. For example, the
peak-order stimulus of the top-level tests at 48 dB-Hz with seed 38 and a
code phase of 1,011.4 chips, run with dc_shift = 4, lists bin 2,015. Over
the snapshot's 19 ms that bin averages 4.5 floors against R = 4.5 floors,
while bins 2,016 and 2,018 average 8.7 and 14.2 floors, so the job ends
ACQ_NOT_FOUND in the model. At dc_shift = 10 the same stimulus verifies
(``top_acq_order48_s38``).

Drift correction
----------------

The signal's code phase moves with its Doppler, by the carrier Doppler / 1540
chips per second, or 2 bins per chip. Before each test and before a
hand-off we move the peak's bin by the time elapsed since the capture its pass
was read from. With d the peak's Doppler bin (k as a signed 6-bit number),
centre_rate the job's rate, SC_now the latest capture's SC, SC_peak the
capture SC kept with the peak and ms the test's snap_ms (0 for the hand-off):

  F = centre_rate + d x 1,016,800 (cycles per acquisition sample x 2^32)

  G = (F x 43,535) >> 16 (bins per millisecond x 2^30)

  D = min(max(SC_now - SC_peak, 0), 2^40 - 1)

  E = min(((D x 1,679,380) >> 36) + ms, 2^24 - 1) (milliseconds)

  delta = (E x G + 2^29) >> 30

  b' = (b + delta) mod 2 CODE_CHIPS (a mathematical modulo, so b' >= 0)

All shifts are arithmetic (rounding down). The constants are
round(2^32 / 4,224), round(2^14 x 2.046e6 / 770,000) and ceil(2^36 / 40,920),
and E is exact for any SC gap that is a multiple of 40,920 (captures always
are) below about 45 minutes. The sign is such that a positive Doppler moves
the peak to higher bins, matching gnl_acq's bin convention. The correction
uses one shared three-stage multiplier and a compare-and-subtract loop for the
modulo, about 40 cycles per use.

Hand-off and results
--------------------

A verified peak ends the job as ACQ_VERIFIED. With ``handoff_en`` set, we first
present ``o_ho`` (``handoff_t``) until ``i_ho_ready``: job index, handoff_ch,
the bin corrected to the verifying capture (ms = 0), the Doppler bin, the
job's centre_rate and code, and snap_sc = the latest capture's SC. The record
then has handoff = 1, and gnl_time holds it until the channel confirms.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - job, tag
     - Job index and tag.
   * - status
     - ACQ_VERIFIED, ACQ_NOT_FOUND, ACQ_CAPTURED, ACQ_ABORT_RESTART,
       ACQ_ABORT_PARITY or ACQ_ABORT_TIMEOUT.
   * - attempt
     - The job's attempt number plus the re-dwells in this job.
   * - saturated
     - Some unmasked word of the last dwell had a saturated cell, in a
       search or a test pass.
   * - handoff
     - A hand-off was sent.
   * - capture_sc
     - SC of the last dwell's capture (the one segment 0 of pass 0 was read
       from).
   * - peaks
     - The four slots of the last dwell (bin, Doppler, value), strongest
       first: by value in descending order, equal values in slot order,
       and empty slots (all zero) last.
   * - floor, threshold
     - Floor and R of the first peak picked, zero if none.
   * - crossings
     - Crossing cells of the last dwell's search passes.
   * - tests_run, tests_passed, peaks_verified
     - Tests run, tests crossed and peaks tried in the last dwell. The
       fields are three bits wide and the two test counts stop at 7, so ten
       tests read as 7.
   * - cycles
     - Core cycles from acceptance to the record, captures included.

Errors
------

``i_parity_err`` in any state between acceptance and the record pulses
``o_acq_abort`` (which clears gnl_acq and gnl_dfft), clears the evaluation
state and the snapshot-valid flag, waits for gnl_dfft to go idle, and ends the
job with ACQ_ABORT_PARITY. ``i_cap_abort`` does the same and ends the job
with ACQ_ABORT_RESTART, whichever capture of the job it cuts off (the
dwell's, a segment's, a test's or a re-dwell's). The capture has already
cleared the snapshot-valid flag.

An aborted job's record carries the job, tag, status, attempt (including
re-dwells started), capture_sc of the last completed dwell capture (0 if there
was none since reset) and cycles. Its peaks, floor, threshold, crossings, test
counts, peaks_verified and saturated are zero. This holds for the capture
timeout below as well.

Capture wait bound
------------------

A capture is the only step of a job that needs samples. If the ADC samples
stop without a sample reset, gnl_dec never pulses ``i_cap_done`` or
``i_cap_abort``, and without a bound the job would never end. We therefore
count core milliseconds through every capture step, which is the time a job
spends in ST_CAP_WAIT (waiting for ``i_cap_busy`` low and for gnl_acq to
finish with the snapshot) and then in ST_CAP_RUN (waiting for the done or
abort). A core millisecond is a one-cycle pulse on ``i_core_tick``. In
gnl_top the pulse is gnl_time's ``o_core_tick``, which the job queue's
prescaler raises once every CORE_MS_CYCLES core cycles, counted from reset
release, so the capture bound and the job queue's waits count the same
milliseconds. CORE_MS_CYCLES is 491,040 in the product and a gnl_top
parameter, so tests can make it small. Unit testbenches of gnl_det make the
pulse with a prescaler of their own. The count starts at zero in every
capture step.

When a step has seen CAP_WAIT_MS = 64 ticks without a done or abort, we end
the job as for a capture abort. ``o_acq_abort`` is pulsed, the evaluation
state and the snapshot-valid flag are cleared, and once gnl_dfft and the
evaluation are idle the job ends with ACQ_ABORT_TIMEOUT and the fields listed
under Errors. In ST_CAP_RUN a done or abort in the cycle the bound is reached
wins, and in ST_CAP_WAIT the bound wins over a start in that cycle. A parity
error in that cycle makes the record ACQ_ABORT_PARITY.

The step starts in its first cycle in ST_CAP_WAIT, which is the cycle after
acceptance for a job's first capture. The first tick comes 1 to
CORE_MS_CYCLES cycles later, so ``o_acq_abort`` is pulsed between
63 x CORE_MS_CYCLES + 2 and 64 x CORE_MS_CYCLES + 1 cycles after the step
starts. ``o_res_valid`` rises at most 24 cycles after the pulse, because the
evaluation's delay line drains for EV_DELAY cycles after the clear.

The value 64 leaves room for the longest capture step at the product rate,
where a sample millisecond is also 491,040 core cycles. A step can wait for
gnl_acq to finish its last pass (well under a millisecond), for a capture
still running in gnl_dec (up to 1 ms of alignment and its 20 ms), for the
alignment of its own start to a multiple of CAPTURE_ALIGN = 40,920 samples
(up to 1 ms), and for its own 20 ms. That is about 43 ms at most, against at
least 63 ms before the bound can fire. Tests that run the samples faster
than real time only make captures shorter.

Abandoned captures
~~~~~~~~~~~~~~~~~~

We do not stop gnl_dec's writer at the bound. gnl_dec runs on the core clock
and raises ``i_cap_busy`` the cycle after ``o_cap_start`` whether or not
samples come, so a capture started just as the samples stop is simply armed
and busy, like any other capture that waits for samples. When the samples
resume, the abandoned capture aligns or carries on, writes the snapshot and
pulses ``i_cap_done`` (or ``i_cap_abort`` after a sample reset). Only
ST_CAP_RUN looks at these pulses, and we are never in ST_CAP_RUN for an
abandoned capture: a new capture starts only once ``i_cap_busy`` is low, and
gnl_dec drops busy in the same cycle as it pulses done or abort. So the late
pulse is dropped, no second record is made, and its snapshot is never read
because the snapshot-valid flag stays clear until one of our own captures
completes.

As an example, say the samples stop 5 ms into the capture of a capture job,
with a search queued behind it. The capture job ends with ACQ_ABORT_TIMEOUT
about 64 ms after it started. The search is issued, finds the flag clear and
waits in ST_CAP_WAIT with busy high. When the samples come back, the old
capture needs its remaining 15 ms, the search's own capture aligns and takes
20 ms, and the search then runs as usual on its own snapshot. If the samples
stay away, the search ends with ACQ_ABORT_TIMEOUT 64 ms later, and so does
every later job that needs a capture.

Ports added to the plan
-----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Source
     - Use
   * - ``i_fl_valid``, ``i_fl_sum``, ``i_fl_lanes``
     - gnl_dfft
     - The floor sum of a pass. The floor must be known before the pass's
       cells reach the comparison, and the evaluation stream itself only ends
       after the last cell.
   * - ``i_core_tick``
     - gnl_time (``o_core_tick``)
     - The core millisecond of the capture wait bound.

Throughput
----------

The 128-lane harness measures 353,952 cycles for a full-range 10 ms search of
PRN 7 with one verified peak (A = 3, V = 3), from job acceptance to the record,
not counting the harness's own snapshot write. The target is 390,000. Each
search millisecond takes 2,048 cycles, so the 16 passes take 327,680 cycles,
and the three tests with their flush about 21,500. A second verified peak adds
about 21,500 more.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - det_model_jobs
     - gnl_det and gnl_dfft at 8 lanes with a stand-in correlator playing
       hashed noise and a tone. Ten jobs: a verified peak across the bin wrap
       with hand-off, a re-dwell, verification with captures and a drifted
       hand-off bin, capture jobs, a capture abort, a parity abort, the search
       threshold, weak signals, a last pass across the wrap with the signal on
       its wrapped lanes, and a large negative drift. Every record field
       except cycles, every hand-off and every pass issued are compared with
       ``det_model.py``.
   * - det_model_nc1
     - The same bench with the stand-in holding two passes, as gnl_acq does,
       so the FFT sets the pace as it does at 128 lanes. Six jobs: NC = 1
       across the bin wrap with three 1 ms tests and a hand-off, two weak
       peaks of five 1 ms tests each (ten tests, recorded as 7), NC = 1 with
       the last pass across the wrap and a re-dwell, NC = 2 with the search
       threshold, NC = 64 in segments of 20, 20, 20 and 4 ms with a capture
       for the verification, and a full search from bin 2,016 whose last pass
       masks lanes 6 and 7. Compared with ``det_model.py`` like
       det_model_jobs.
   * - det_model_segments
     - The same bench with two passes held. Three segmented searches: NC = 24
       over three passes across the bin wrap with the signal in the last pass,
       verified and handed off. NC = 40 with a fast drift, so the two peaks'
       own capture SCs set their test windows, and a re-dwell. NC = 21 with
       the last pass across the wrap and the search threshold. Every
       segment's flags are compared too.
   * - det_model_abort
     - The same bench with two passes held. Captures cut off in mid-job,
       each followed by a plain search that would evaluate whatever the
       abort left behind: between the two segments of pass 1 of an NC = 24
       search, the first test capture of a verification past the snapshot,
       a re-dwell's capture, and the first segment's capture. Each aborted
       job must end in one ACQ_ABORT_RESTART record with zero peaks and
       counts, and the next job's record must match the model.
   * - det_model_timeout
     - The same bench with two passes held, its tick made every 100 cycles,
       so the bound is 6,400 cycles and a normal capture step here takes up
       to about 3,000. The stand-in leaves one capture busy with no end in
       each of four jobs:
       a capture job's capture, the capture after the first segment of an
       NC = 24 pass, the first test capture of a verification past the
       snapshot, and a writer already busy before a search starts, so that no
       capture is started. Each job must end in one ACQ_ABORT_TIMEOUT record
       with zero peaks and counts, with the abort and the record in the
       window given above (counted from acceptance for the busy writer, and
       from ``o_cap_start`` otherwise). The abandoned capture then ends late
       with a done or an abort, while the engine is idle or while the next
       job waits for it, and every following job must match the model. The
       last job is an NC = 64 search over three passes whose eleven capture
       steps add up to more than the bound, so each step must count from
       zero. A record with no job open or a start while the writer is busy
       fails.
   * - det_model_saturated
     - The same bench with two passes held. A saturated lane at NC = 20, an
       NC = 40 dwell whose signal bin and both neighbours saturate so equal
       peaks meet in the list, saturated 20 ms tests, and two peaks of seven
       tests each so the test counts stop at 7.
   * - det_model_start_mod, det_model_start_mod_l128
     - At 8 and 128 lanes, four pairs of searches. Each pair searches a new
       capture from bin s and then the same snapshot from s + 2,046 k, with
       k drawn from 1 to 15: five passes with drift and a hand-off, a window
       that wraps at bin 0 from 2,043, start 31 against 32,767, and a full
       window from 1,990. The model gives both searches of a pair the same
       record apart from tag, entry and cycles, and the stand-in fails any
       pass whose start bin is 2,046 or more.
   * - det_model_no_bins, det_model_no_bins_l128
     - At 8 and 128 lanes, a job with bin_count 0 after each of three
       verified searches with hand-off: one attempt with hand-off enabled,
       three attempts, and a new capture from a start past 2,046 with two
       attempts. Each must end ACQ_NOT_FOUND with empty slots, zero counts
       and no hand-off, and the next search must match the model.
   * - det_model_full_count, det_model_full_count_l128
     - At 8 and 128 lanes at NC = 1 on one snapshot, 130 jobs with
       bin_count 2,046, 2,047, 2,100 and every value from 32,641 to 32,767,
       from four starts. Each must give the record of the 2,046-bin search
       from its start.
   * - acqh_l128_full
     - gnl_code, gnl_acq, gnl_dfft and gnl_det at 128 lanes, full-range 10 ms
       search of a simulated C/A PRN at 47 dB-Hz. Checks the peak against the
       true cell and the cycle count against 390,000.
   * - acqh_l8_exact
     - The same units at 8 lanes over 64 bins across the wrap, compared bit
       for bit with the correlator model and ``det_model.py``.
   * - acqh_l8_midbin, acqh_l8_edge, acqh_l8_bitflip
     - Doppler midway between bins, Doppler at the -15.5 kHz window edge, and
       a data-bit flip inside a coherent millisecond, each bit for bit and
       checked for detection.
   * - acqh_l8_parity
     - A snapshot parity error during the search, bit for bit, ending in
       ACQ_ABORT_PARITY.
   * - acqh_l8_nc1
     - A search of 16 passes at NC = 1 with 1 ms tests, bit for bit and
       checked for detection.
   * - acqh_l8_nc24
     - Two passes at NC = 24, each of two segments (20 + 4 ms) on their own
       captures of five different snapshots, then 3 ms tests on a further
       capture, bit for bit and checked for detection. The signal has no
       Doppler bin, so the test window stays on the true bin although the
       harness does not move the code phase between captures.
   * - acqh_l8_wrap
     - A search from bin 2,036 over 16 bins with the signal on bin 2, which
       only the wrapped lanes of the last pass hold, bit for bit and checked
       for detection.
   * - acqh_l128_wrap
     - A one-pass search from bin 2,000 over 100 bins at 128 lanes with the
       signal on bin 45, checked for detection.
