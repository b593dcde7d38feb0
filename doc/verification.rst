Verification
============

We verify Gunnel-GNSS against one transaction model written from the
specification (``doc/interface.rst`` and ``doc/spec``) without reference to
the RTL. Directed top-level tests drive the block through its own ports,
observe the nets between units that the architecture fixes, and compare what
they see with the model. The statistical targets are checked twice: first in
Python, where a floating-point correlator is held to detection theory, then on
the RTL in unit-level harnesses, because the whole top is too slow for the
number of trials.

Testbench
---------

The top-level testbench ``gnl_tb_top`` instantiates ``gnl_top`` with its
parameters passed through. Tests run at 8 lanes, 2 L1 channels and 1 L5
channel unless a manifest line overrides them with ``-G``. The L1-only build
is run with ``-GEN_L5=0 -GEN_MPMON=0``.

==================  ===============================================================================
Component           What it does
==================  ===============================================================================
Clocks              Core clock at 2,036 ps. The sample clock runs at ``SAMPLE_DIV`` core periods
                    (12 by default, 3 at the fastest) plus 7 ps, so its phase drifts through every
                    value against the core clock. ``+SAMPLE_PHASE_PS`` sets the starting offset.
``gnl_tb_adc``      Reads a sample file, one line per sample clock (``l1_i l1_q l5_i l5_q mark``).
                    In raw mode the numbers are ADC codes. In rf mode they are in 1/256 of an ADC
                    step and an RF gain model applies the AGC word (0.25 dB per step around 128)
                    before an ideal 4-bit quantizer. Any ADC bit can be forced to stick. Every
                    driven sample is logged to ``adc_log.txt``.
``gnl_axil_host``   AXI4-Lite read and write tasks with optional random ``bready``/``rready``,
                    checked accesses, and a read and a write started in the same cycle.
``gnl_tb_axi_mem``  AXI4 slave memory for the record master, with a ready percentage on AW and W,
                    a random B delay, injected error responses by burst number, and checks of
                    burst shape, ``wlast``, 4 KB crossing and at most four bursts outstanding.
Record monitor      Sorts completed bursts into rings by address and logs them to ``records.txt``.
Scoreboard          Compares records with the model's expected records, in order per ring, under a
                    mask. Fields that timing decides are masked and checked by their own rule.
Watchdog            Fails the test after ``+MAX_CYCLES`` core cycles.
SC checker          Every pop must carry the SC after the previous one, except across a core reset.
Reset tasks         Core or sample reset alone, returning in the cycle the reset is released, so
                    the next access lands in the first cycle after it. The stalled variants stop
                    the other domain's clock for a given number of sample periods before and after
                    the reset. A stalled core reset still returns at its release, so the next
                    access lands in the first cycle with the sample clock stopped.
Pop log             ``POPS`` logs every popped sample with its SC and the ADC model's sample count
                    at the pop, and every reset of either domain with that count.
Traces              The nets between units that the checkers read: front-end samples with SC,
                    gnl_imit outputs of both bands counted from reset (which is their SC), pairs,
                    snapshot writes, capture events, code buffer writes, passes, corner-turn beats,
                    job issues and ``acq_result_t`` hand-overs. ``TRACE 2`` writes only the
                    acquisition nets, which keeps the 20 ms captures fast. ``TRACE 3`` writes the
                    tracking nets: pairs, every ``trk_cmt_t`` gnl_trk takes, every dump gnl_loop
                    takes, every ``nco_upd_t`` it hands back, hand-offs and start requests.
                    ``TRACE 4`` writes the acquisition and tracking nets together, and ``TRACE 5`` the
                    tracking nets without the pairs, which keeps runs of a second small. The
                    acquisition trace also carries the core cycle of every sample reset and of the
                    first pop after it.
File start          The SC of the first sample file entry, found as the first non-zero pop after
                    the file opens and written to ``file_sc.txt``.
==================  ===============================================================================

Interface assertions check that AXI4-Lite responses and master requests hold
until accepted, that record bursts are eight 64-bit beats on a 64-byte
boundary, and that neither side is active once its reset has been low for
four cycles. The allowance covers the reset synchronizer inside the block.

Most tests are host scripts. A generator writes ``host.txt`` from the model,
and the testbench executes it line by line (write, read under a mask, a
same-cycle read and write, waits, resets of one domain, ADC stuck bits,
memory backpressure and errors, ring layout, record counts, waits for a number
of records, and SC plus an offset written to a pair of registers). So every
expected value in a script comes from the model, and the testbench itself
holds no knowledge of the register map.

A few operations serve tests whose stimulus depends on timing. ``TAB`` waits
for the first sample file entry to pop and then runs the lines of a table
whose key equals that entry's SC. The tracking generators write, for every SC
the file may start at, the phases and start SC that put a channel exactly on
the signal, so a channel starts at the true code phase although the file's
arrival is only known during the run. ``WAITF`` waits until SC reaches a
given file entry, ``WAITREG`` polls a register until it matches, and
``SCLK`` stops or restarts the sample clock. ``WT`` times a write's response
against one taken while nothing could hold it (``WTB``), which checks the
stated worst-case hold of a ``CMEM_DATA`` write.

Model
-----

``dv/model/gnl_regs.py`` reads the register tables of ``doc/interface.rst``
and places the per-band, per-ring and per-channel blocks, so the register
tests follow the document as it changes. ``dv/model/gnl_model.py`` holds the
rules the architecture fixes: the 3-bit code and its levels, the snapshot byte
with even parity, the SC step and phase of each decimated stream, and capture
alignment to 40,920 samples.

``dv/model/gnl_path.py`` is the bit-exact sample path, written from the
front-end, mitigation and decimation specifications. It runs DC removal, the
blanker and its hold-off counter, both notches with their pole recursion,
LMS centre word, CORDIC refresh every six samples and depth estimates, the
integrate-and-dump filters, the requantizers with their level loops, and the
snapshot bytes. ``dv/model/gnl_acq_model.py`` holds the code generator
(Fibonacci LFSR pair with early reset and wrap) and the correlator: rotation
by the 32-entry table, lanes, bins and partials. The C/A table for a PRN is
written from its G2 delay, which the model finds by matching the tap-pair
generator of ``gnl_signal.py``, so the two code generators check each other.

Where timing decides a value we read it from the trace and check its rule.
Two values are taken this way: the SC at which the sample file reaches the
core, and the capture SC. The testbench's ADC model drives code 0 until the
host script opens the sample file, and with the requantizer steps frozen a
zero input leaves every filter and loop of the path at its reset state. So the configuration lands before any
sample that matters, and the model starts at SC 0 with zeros up to the first
file sample, which the generator makes non-zero so that it can be found.

``gnl_acq_model.py`` also carries the Doppler FFT (the radix-2^2 paths with their table
rotations, checked against numpy.fft within 5 LSB), the powers and saturating
NC sums, and a search model of gnl_det: the floor through the reciprocal
table, R from alpha in Q4.12, crossings, the candidate per lane, the four-slot
peak list with its neighbour rule, verification strongest first on the
milliseconds after the search with the drift correction, and the result
fields. It predicts every pass that gnl_det issues and every field of the
search's result except ``cycles``, with the peaks listed strongest first as
the record holds them. Verification that needs captures of its own (NC plus
A x V above 20 ms) and re-dwells are not modelled yet.

``dv/model/gnl_track.py`` chains the models for tracking. It runs the sample
path model to the L1 and L5 pairs, feeds them to the unit model of gnl_trk
(``dv/unit/trk/trk_model.py``) one channel at a time, passes every dump to the
unit model of gnl_loop (``dv/unit/loop/loop_model.py``) and hands each update
back to the tracking model before the next epoch, which is when the design
applies it while the loop engine answers within the millisecond. It also makes
the tracking test signals (C/A or L5 codes, stored codes, data edges on code
epochs, each input sample taking the chip at the middle of its interval) and
the start that puts a channel on its signal. Where a start comes from a
hand-off, the checker takes the start request from the trace, checks it
against the loop model's hand-off for an SC between the hand-off and the
request, and models the channel from the commit.

The acquisition checker takes the snapshot from the traced RAM writes rather
than from the sample path model, because top_snapshot already compares those
words with the model and the acquisition tests trace only the acquisition
nets. It also compares the best listed peak with a double-precision FFT of
the model's partials, which shows that each corner case put the signal where
it was meant to be.

Statistics
----------

``dv/model/gnl_stats.py`` is a double-precision correlator with the
architecture's geometry: 2,046 samples per ms, 31 partials of 66 samples, a
64-point FFT of the zero-padded partials (484.375 Hz bins), magnitude squared
and non-coherent sums. The theory follows the parallel search of "Low
complexity code acquisition" (Yu and Collings, section 3). A noise-only cell
in units of 2 sigma^2 is Gamma(NC, 1), which at NC = 1 crosses R with
probability exp(-R/2 sigma^2). A signal cell is a scaled noncentral
chi-square with 2 NC degrees of freedom. Maximum selection, A-of-B
verification and the mean acquisition time (1 + A + J PF) T / PD are taken
from equations 9, 19, 22 and 23.

``dv/model/test_stats.py`` makes these checks with seed 2026:

==============================================================  =====================================
Check                                                           Limit
==============================================================  =====================================
Noise-only crossing rate, NC = 1, R = 4.5 x floor, float        within 25% of exp(-4.5), >= 100,000 cells
Same with 3-bit samples                                         within 25%
Noise-only crossing rate, NC = 10, R = 1.8 x floor              within 25% of the Erlang tail
Signal cell at 40 dB-Hz, NC = 1 and 10                          KS test against ncx2, p > 0.001
Closed-form mean acquisition time                               within 5% of a Monte Carlo of the chain
Detection at 40 dB-Hz, 10 ms NC, 2 of 3 tests of 3 ms, 3-bit    within 3 sigma of theory, and >= 90%
==============================================================  =====================================

The floor is the mean of each block of 128 code bins, as the detector measures
it per pass. Signals carry a random sub-bin code offset, because a code phase
placed exactly on a sample boundary turns a tiny code Doppler into a large and
unrealistic loss.

Tests
-----

Top-level tests are listed in ``dv/top/tests.txt`` and run with
``python3 dv/bin/run_tests.py <name>``. The sample path and acquisition tests
run the sample clock at a third of the core clock with the AGC and all three
requantizer steps frozen (60, 85 and 27 for the L1 tracking, L1 acquisition
and L5 streams).

=======================  =====================================================================================
Test                     What it shows
=======================  =====================================================================================
top_smoke                The sample path pops one sample per sample clock with SC rising by one, and the
                         host port answers.
top_regs                 Reset value of every register not fed by sample traffic, BUILD0 and BUILD1, RW
                         field masks, RO writes refused and unchanged, W1C, WO reads as zero, staged
                         64-bit pairs, ring pointers masked to the ring size, SLVERR on every hole, on
                         partial strobes and on unaligned addresses with nothing changed and no refusal
                         cause, a read and a write of JOB_TAG in the same cycle, and a refused ring size
                         setting RING_CFG and REFUSED.
top_regs_l1only          The same on the L1-only build.
top_reset_alone          Sample reset alone in mid-traffic sets SAMPLE_RESTART and its interrupt, clears
                         TIMEBASE.VALID and keeps core registers. Core reset alone clears them, and a read
                         and a write presented in the first cycle after it complete (findings L1, L5).
top_reset_record         A core reset with a record burst cut after three W beats and B responses delayed.
                         The next job's record must arrive whole and the write pointer must move by one
                         (finding L5).
top_reset_stall_sample   Five bursts of two or three sample resets a few core cycles apart, at seeded times
                         under traffic (captures and a search queued, channel 0 tracking), and one more
                         burst while the final search reads the snapshot. The core clock stops from up to
                         three sample edges before each reset until two to six edges after it. Every pop
                         must be the next ADC sample, or after a reset a later one taken after the
                         release, so a missed FIFO reset shows as a repeated or unknown sample. The first
                         sample after each burst must have been taken at most 20 samples after the release
                         (one more for the ADC log). After each burst SAMPLE_RESTART and its interrupt are
                         set, SAMPLES_LOST is clear and TIMEBASE.VALID is cleared. The third burst follows
                         the second by 0.05 to 0.2 ms, so it finds a capture still waiting for its aligned
                         start. Every capture in progress at a restart, waiting or writing, must end in an
                         abort and its job in one ACQ_ABORT_RESTART record with zero results, every other
                         capture must complete with its capture SC, and the search must take a capture of
                         its own exactly when no valid snapshot is held. The checker fails if no restart
                         hits a waiting capture, a writing capture or the search's own capture. The final
                         capture and full-range search, every pair, the dumps and updates of channel 0
                         (across the resets) and channel 1, and every record must equal the chained models
                         fed with the popped samples.
top_reset_stall_core     The same traffic with bursts of core resets while the sample clock is stopped
                         around them. The first access after each burst lands in the first core cycle with
                         the sample clock still stopped, registers read their reset values, the first
                         sample after each reset has SC 0 and was taken after the reset, and no
                         SAMPLE_RESTART or ACQ_ABORT_RESTART appears. After the last reset a capture, a
                         full-range search and channel 1 are checked as above.
top_reset_stall_mixed    Forty bursts, each a stalled sample reset, then a core reset of one to three cycles
                         up to eight cycles after the core clock restarts (while the read side acknowledges
                         the FIFO handshake), then a second sample reset three to five edges into a core
                         clock stop that starts up to two cycles after the core reset. This is the order
                         in which a stale acknowledge could close a write reset the read side never saw.
                         The second sample reset is part of the core reset, so after every burst
                         SAMPLE_RESTART, SAMPLES_LOST, TIMEBASE.VALID and the interrupt must be clear and no
                         acquisition record may appear. The pops, the bound on the samples lost after the
                         release and the final acquisition and tracking are checked as in
                         top_reset_stall_core and top_reset_stall_sample.
top_sample_path          About 21,800 samples of noise with a DC offset and a strong C/A signal on L1 and
                         noise on L5. Every front-end output, every gnl_imit output (with its blank flag)
                         and every L1 and L5 pair is compared with the model bit for bit, together with
                         the pair SCs and the time marks (two adjacent mark samples flag once).
top_sample_path_l1only   The same on the L1-only build, where L5 outputs and pairs must stay absent.
top_mitigation           Blanker (T = 100, hold-off 4) and both notches tracking from 0 Hz (mu 4, r 6) on a
                         1.1 MHz tone of 5 ADC steps over 0.42 steps of noise, plus 10%-duty pulses of 41
                         samples every 410 at +1.5 MHz and 20 steps. Compared bit for bit as above.
top_snapshot             A capture job on 862,000 samples. The capture SC must be 40,920, the first aligned
                         SC after the request, and all 1,279 snapshot words are compared with the model.
top_acq_search           A capture job, then a search of C/A PRN 3 at 50 dB-Hz and 1,250 Hz over all 2,046
                         bins with NC = 1 (256 passes at 8 lanes), alpha 4.5, two of three 1 ms tests.
                         Every code buffer write, every pass and every corner-turn beat is compared with the
                         model, and so are the search result's peaks, floor, threshold, crossings, test
                         counts and status. Both results must reach the ring and each record must equal its
                         ``acq_result_t`` in the layout of the interface page.
top_acq_straddle         The same with the signal at code bins 2,045 and 0, across the millisecond boundary.
top_acq_midbin           The same with the Doppler midway between bins 3 and 4.
top_acq_edge             The same with the Doppler 40 Hz inside the lowest bin (-32).
top_acq_bitflip          The same at 56 dB-Hz with a data-bit flip 0.3 ms into the first captured
                         millisecond. The flip costs about 8 dB and spreads the peak over Doppler bins, and
                         at 50 dB-Hz the signal fell below the largest noise cell of the 1 ms search, in the
                         model and the design alike.
top_acq_queue            A capture, a one-pass search, a capture queued behind it and five more captures
                         fill the queue. The next submission must be refused with QUEUE_FULL alone, and the
                         second capture must start only after the search's result.
top_acq_restart          A sample reset 10 ms into a capture must end it with ABORT_RESTART. The search
                         queued behind it finds no valid snapshot, so it must take a capture of its own.
top_host_refusals        Every refusal cause of the REFUSE table, each alone where the rules allow (a search
                         with NC, VERIFY and CODE_LEN faults at once reports all three). A job reserving a
                         channel, RESERVED and BAD_CMD together, shadow writes to a reserved channel, and
                         a second job naming it.
top_host_commits         A start far ahead that stays pending, PENDING refusals, CANCEL, a start 2 ms ahead
                         enabling the channel, configuration and NCO commits at the next epoch, DISABLE,
                         the generation and kind in CH_STATE after each, and the two orders of a read and a
                         write of one register in the same cycle.
top_host_rings           Memory backpressure (40% AW, 50% W ready, B delays up to 30 cycles), an SLVERR on
                         the second burst stopping the ring, a dropped record whose job still ends, re-arm
                         rewriting the failed slot, and a full ring holding the engine until RING_RP moves
                         (finding L3).
top_adc_flags            A stuck bit on each band is flagged in FE_STATUS and clears when released, and a
                         full-scale input sets ``saturated``.
top_fifo_overflow        The core clock is stopped for 64 sample clocks, which is the only way to hold the
                         core side because the sample path has no backpressure. SAMPLES_LOST must be set
                         and clear on a write of one.
top_model_stats          The statistics checks above.
top_track_one            One L1 channel (C/A PRN 3, 45 dB-Hz, 1,250 Hz, data bits) programmed through its
                         shadow registers and started at the true code phase. Every pair, every dump
                         gnl_loop takes and every rate update with its generation must equal the chained
                         models bit for bit for at least 20 full dumps, with no overrun, late update or
                         dropped dump.
top_track_all            The same with both L1 channels (PRN 3 and 17) and the L5 channel on their own
                         signals at once.
top_track_cmem           Memory-coded L1 and L5 channels track while the host rewrites a third code region
                         with back-to-back ``CMEM_DATA`` writes (three stale rounds, then the code). The
                         third channel then starts on that region, so a lost or reordered write shows in its
                         dumps, and each of those writes must be answered within 124 cycles of an unheld
                         one.
top_host_vms             V of 21, 24 and 31 refused with VMS alone, with NC and VERIFY faults together, V of
                         0 refused with VERIFY only, and V of 20 accepted.
top_acq_order            A search whose signal enters the peak list last, so the slot order differs from the
                         value order (the checker fails if it does not). The record must list the peaks
                         strongest first, as the model does.
top_acq_order48_s38      The peak-order stimulus at 48 dB-Hz with seed 38 and the code phase at 1,011.4 chips,
                         which ended NOT_FOUND when the tests ran the DC loop at ``dc_shift`` = 4. At the
                         tests' ``dc_shift`` of 10 it is checked bit for bit like top_acq_order, and the
                         search must end VERIFIED, the model's outcome (see the measured results page).
top_acq_order48_s42      The same with seed 42 at 1,010.4 chips, which must end VERIFIED.
top_acq_order48_s43      The same with seed 43 at 1,010.4 chips, which must end VERIFIED.
top_acq_timeout          A search with hand-off to channel 0 and a 2 ms confirmation window. Once the
                         hand-off start is pending the sample clock stops. The job must end with
                         ACQ_ABORT_TIMEOUT no sooner than 3 and no later than 4 core milliseconds
                         (491,040 cycles each) plus 2 cycles after it parked, carrying the model's search
                         result, and free its entry and the channel.
top_acq_cap_timeout      Built with CORE_MS_CYCLES = 122,760, so that a core millisecond lasts about one
                         sample millisecond at SAMPLE_DIV = 3, as in the product. A capture job with a
                         search queued behind it, and the sample clock stops 5 ms into the capture. The
                         capture job must end with an ACQ_ABORT_TIMEOUT record with zero peaks and counts
                         between 63 and 64 core milliseconds plus 24 cycles after acceptance. The sample
                         clock then runs again. The abandoned capture's late done must come before the
                         search's own capture starts, and the search must end on its own snapshot with the
                         model's result, with no third record.
top_track_seed           C/A PRN 3 at 45 dB-Hz and 1,250 Hz with a bit edge on every 20th code epoch, and
                         the same satellite's L5 pilot with NH20, its code 2,345.678 L5 chips ahead of ten
                         times the L1 phase. The L1 channel starts at the true phase on its reset gains. A
                         seed before bit sync must be refused with BIT_SYNC alone. Once CH_STAT_FLAGS shows
                         bit sync the host seeds the L5 channel, whose shadow holds 15 Hz PLL and 1 Hz DLL
                         gains, and tracking runs 160 ms more, because the model's lock detector sets only
                         after about 134 ms at these gains. The start request must be the loop model's
                         seed from one of the last L1 states before it, the start must lie within 0.02 L5
                         chip of ten times the L1 replica's error and within 0.5 chip of the signal, the
                         seeded NH chip must be that of the first full dump's code period, and both
                         channels' dumps and updates must equal the chained models bit for bit, locked and
                         with bit sync at the end. About 0.9 s of samples at SAMPLE_DIV = 3, on the
                         default testbench build.
top_track_seed_defaults  The same with no gain ever written and 80 ms of L5 tracking. Both channels must
                         read the reset loop words of their band (``CH_LOOP_*_RESET`` and
                         ``CH_LOOP_*_RESET_L5`` in the register package) and track on them.
top_full_search          At 128 lanes, 48 L1 and 24 L5 channels: a capture, a full-range search (16 passes,
                         NC = 1, two of three 1 ms tests) with hand-off to channel 5, and 5 ms of that
                         channel tracking. Passes, beats and result against the acquisition model, the
                         start request against the loop model's hand-off, and dumps and updates against the
                         chained models.
top_full_search_l1only   The same on the L1-only build.
top_full_load            At 128 lanes, every channel of the build enabled at once at the product sample
                         rate. Three run on LFSR codes and signals at their true phase, the others on
                         stored codes and noise, and one more starts last, after its stored code was
                         rewritten back to back under full load, each write answered within 124 cycles of
                         an unheld one. The host starts the channels one after another a little ahead of
                         SC, so their code epochs fall within a few pairs of each other. Every channel's
                         dumps and updates, and every correlation record in the ring, against the chained
                         models, with no dump dropped. The scheduler's once-per-pair assertion runs
                         throughout.
top_full_load_l1only     The same with 48 L1 channels on the L1-only build.
top_full_spread          As top_full_load, with the host starts spread evenly over a millisecond, so the
                         epochs are spread as satellites' code phases would spread them.
top_full_spread_l1only   The same on the L1-only build.
=======================  =====================================================================================

Bit sync needs 32 bit edges after lock, so the two seeding tests simulate
about 0.8 s of samples before the seed, some 100 million core cycles. They
take over 3,000 CPU seconds each, so ``make test`` leaves them out and
``make test-long`` runs them (``dv/top/long``). On this release both ran
once on the loaded 8-core machine. ``top_track_seed`` passed in 3,759 CPU
seconds, with all 859 L1 and 156 L5 dumps and updates equal to the model and
the seeded start 0.052 L5 chip from the signal. ``top_track_seed_defaults``
took 3,354 CPU seconds. Its 779 L1 and 76 L5 dumps and updates equalled the
model and both channels were locked at the end, but the L5 replica still
sat late enough that early power exceeded prompt, so its check failed
(``dv/known_failures.txt``). Its seed came from an L1 dump that ended on a
split epoch, whose SC is 2 mod 4, so the L5 channel started on the next pair,
half an L5 chip later than the seed meant. The DLL at the L5 reset gains had
pulled that in to 0.263 chip by the end of the run. The checker measures the
start error at the seed's SC rather than at the pair the channel starts on,
so it reported 0.024 chip.

In the last runs of the reset tests the first sample kept after a sample reset
was taken 12 to 16 samples after the release in ``top_reset_stall_sample``
(six bursts, one of which found a capture waiting for its aligned start and
one the search's own capture) and 11 to 18 in ``top_reset_stall_mixed``,
against the bound of 20. They took 305, 206 and 166 CPU seconds for the
sample, core and mixed tests.

The acquisition tests place the signal through the code phase at file sample
0. The file reaches the core about 100 samples after SC 0, so the code phase
seen by a capture at SC 40,920 is about 2.5 chips less. The checker recomputes
where the signal landed and fails a corner case that missed its corner.

Review findings
~~~~~~~~~~~~~~~

=======  ================================================================================
Finding  Covered by
=======  ================================================================================
L1       top_reset_alone (sample reset alone, SC checker, SAMPLE_RESTART), top_reset_stall_sample
L5       top_reset_alone, top_reset_record
B4       top_model_stats (NC = 1 with alpha 4.5, and the Erlang tail at NC = 10)
B5, B7   top_sample_path at SAMPLE_DIV = 3
O1       top_host_commits (a start far ahead, PENDING, CANCEL), top_host_refusals (MARGIN)
L2       top_host_refusals (hand-off channel absent, L5, reserved, RESERVED on a command)
L3       top_host_rings
O4       top_full_search, top_full_search_l1only (a hand-off starts its channel at chip 0
         on the loop model's start, and the channel tracks bit for bit)
B7       top_track_all (an L5 channel served every 12 cycles at the fastest sample rate,
         bit for bit)
=======  ================================================================================

The other findings are not covered by a top-level test yet.

Cover points
~~~~~~~~~~~~

The top-level testbench carries the test plan's cover points as cover
properties in ``gnl_tb_cover``, an instance of the testbench that watches the
ports and a few nets of gnl_time. Their counts are read from the coverage
database by ``make coverage``, which fails if any of them is never reached.

==================================  ==============================================================
Cover property                      Reached when
==================================  ==============================================================
``c_refuse_<cause>``                The refusal cause is set, one point per bit of REFUSE (for
                                    example ``c_refuse_QUEUE_FULL``)
``c_ring<r>_stopped``               Ring r (0 to 2) stops on an error response
``c_ring<r>_rearmed``               Ring r is re-armed after stopping
``c_burst_cut_by_reset``            A core reset lands between the first and the last W beat
``c_b_delayed_four_outstanding``    Four bursts are outstanding and no B response is offered
``c_sample_reset_in_capture``       The sample reset is low while a capture is busy
``c_mark_first_of_pair``            A time mark falls on the first sample of an L1 pair
``c_mark_last_of_pair``             A time mark falls on the last sample of an L1 pair
``c_axil_read_write_one_register``  An AXI4-Lite read and write to one address are offered
                                    together
==================================  ==============================================================

What runs where
---------------

=========================  ==================================================================
Where                      What
=========================  ==================================================================
Python, in CI              test_stats.py through top_model_stats
Top level, in CI           the tests above, at 8 lanes and 3 channels, and the top_full tests at
                           the shipped sizes of both builds
Unit harnesses             detection trials, crossing rate on RTL cells, interference trials,
                           false verification with pulses (stats_acq_false_pulse) and tracking
                           runs (see the measured results page)
Bit-exact model, in CI     false verification of noise-only peaks (stats_acq_false_verify)
=========================  ==================================================================

The acquisition tests take about 2.6 million core cycles each, because a
20 ms capture at the fastest sample clock costs 2.5 million, so each runs for
three to four minutes on a loaded machine rather than one. The tracking tests
at 8 lanes take about 80 CPU seconds of simulation each. The top_full tests
share one testbench build per build variant, which took 129 s of wall time at
two compile jobs and about 150 CPU seconds. Run one at a time on a shared
machine, top_full_search took 134 s, top_full_search_l1only 99 s,
top_full_spread 123 s and top_full_spread_l1only 75 s, generator, simulation
and check included.

Loop engine trials
------------------

The carrier pull-in and the behaviour without a signal are checked in the
loop engine's own testbench (``dv/unit/loop``), on dumps that its channel
model makes in closed loop with the one-epoch update delay of gnl_trk. Every
update, correlation record, confirmation and start is compared with the
bit-exact model, and a check script then holds the runs to the figures of
the loop specification. Four channels run at once, and each takes its next
run when the last one ends. A run ends once it has held lock for 1 s, so the
CPU time follows the lock times rather than a fixed length.

=======================  ===================================================================  ============
Test                     What it shows                                                        Runs
=======================  ===================================================================  ============
loop_pullin_35_242       Hand-offs at 35 dB-Hz with the true Doppler 242 Hz (the edge of the  20
                         bin) off the handed-off bin centre, on alternate sides, under a
                         20 Hz/s ramp and up to a quarter chip of code error, with the L1
                         reset configuration. Each run must lock within 1.2 s, hold the
                         lock flag on every dump for 1 s, and not slip.
loop_pullin_35_100       The same 100 Hz off.                                                 20
loop_pullin_33_242       The same at 33 dB-Hz, the lowest C/N0 the specification claims,      20
                         locking within 1.5 s.
loop_pullin_33_100       The same 100 Hz off.                                                 20
loop_outage_35           Locked channels at 35 dB-Hz under a 20 Hz/s ramp lose the signal     8
                         for 500 ms and must lock again within 0.3 s of its return and hold
                         it for 1 s, with no pull-in. ``acc`` must hold on every dump
                         after a weak block, and after two weak blocks in a row every
                         update must show the loops stopped: the code rate equal to the
                         carrier aiding alone and the carrier rate on a straight coast.
loop_reset_gains         Host starts on both bands with the reset configuration that the      4 + 4
                         register package holds, which must equal the specification's table.
                         Each run must lock within 1.2 s and not slip, and the RMS code error
                         from the first lock must stay within 0.05 chip.
=======================  ===================================================================  ============

The testbench does not read the loop state RAM. The engine's state words are
compared through every update and correlation record, which the model
predicts bit for bit, so a word that wound up would show in the next rates
it sends. The model's own ``acc`` and ``freq`` are then held to the
specification's state table on every dump of an outage.

Twenty runs that all pass put the chance of a failing run below about 14%
at 95% confidence, not at zero, so each pull-in check also prints the figure
of the floating-point model of the same loop (``dv/track/track_float.py``)
over 1,000 runs, which takes a few seconds. The outage test has eight runs,
four on each ramp sign. Each checks several hundred held dumps, but eight
relocks bound the chance of a slow relock only below about 31%.

Run two at a time by name on the shared machine (load about 15),
the four pull-in tests took 63, 57, 73 and 82 CPU seconds, the outage test
54 and the reset-configuration test 22, 351 in all, with the testbench
build shared with the other loop tests.

Coverage
--------

``make test`` builds every testbench outside ``dv/stats`` and ``dv/track``
with Verilator's line, branch and user coverage, and ``make coverage`` reads
the databases that the last ``make test`` left (it runs ``make test`` first if
there are none). ``dv/bin/coverage_report.py`` merges the databases and
prints the figures of each RTL file, the exclusions and the cover points. The
figures are those of the shipped default build (EN_L5 = 1, EN_MPMON = 1).
Lines and branches that exist only in the L1-only build are counted apart
and left out, while the L1-only tests count on the lines that both builds
share. The target is 90% of the lines and of the branches, and every cover
point reached at least once. The report fails when a test left no database,
when the coverage tool fails, when a figure misses the target, when a cover
point is never reached and when an exclusion matches nothing.

Exclusions are kept in ``dv/coverage_exclusions.txt``, one file or line range
a line, each followed by its reason. The report prints every exclusion with
the number of lines and branches it removes. Assertions carry no line
points, while the few helper registers that assertions read (inside
``ifndef SYNTHESIS``) are counted like any other line. The branches of
``ifdef GNL_ASAP7_MACROS`` in the RAM wrappers are not compiled in
simulation, so they are not counted.

So CI builds and runs every testbench once. The trials run the acquisition,
front-end and tracking RTL at full size for hundreds of trials, which would
take several times as long with the counters on, so they run without them and
the figures below leave out whatever they alone reach. A known failure that
stops before it writes its database is left out and named in the report.

Four tests were written for cover points that no other test reached, and
``dv/cover/tests.txt`` lists them. ``top_marks_pairs`` runs the sample path
test with twenty more time marks 41 samples apart, so marks fall on every
sample of an L1 pair, and compares every mark with the model. The other three
run in gnl_time's unit testbench, which carries the cover points too.
``time_ring_four`` fills the job queue, holds every B response and checks
that four bursts stay outstanding with the write pointer still, then that all
four records land. ``time_meas_stop`` and ``time_corr_stop`` answer the first
burst of the measurement and correlation rings with an error, check that the
ring stops, re-arm it and check that the next record lands in the failed
slot.

The figures below come from the ``make test`` and ``make coverage`` of one
run of ``.ci/run`` on a fresh clone, over 144 tests of the default build and
21 of other builds. No exclusion was needed.

=====================  ===================  =========================
Figure                 Measured             Target
=====================  ===================  =========================
Line coverage          97.7% (5,526/5,654)  90%
Branch coverage        95.7% (4,680/4,889)  90%
Cover points           26 of 26 reached     every point at least once
=====================  ===================  =========================

``build/tests/missed_lines.txt`` lists the lines and branches that no test
reaches. Many of them are entries of constant tables written as functions
(the rotation table of gnl_acq_lanes, the twiddle table of gnl_dfft, and the
shadow reset values and field masks of gnl_time_chan). They are not excluded.

With the counters on, the simulation time of 24 tests that were also run
without them rose by 16% in all, and by 33% for ``top_acq_search`` (66.6 s
against 88.8 s of CPU), the largest of them. The default top-level testbench
took 19 minutes to build with the counters and 17.5 without them on a loaded
machine. Running the tests once, instrumented, instead of once for ``make
test`` and again for ``make coverage`` saves about half of the CPU time of the
two.

CI
--

``.ci/run`` runs ``make lint``, ``make elab``, ``make test``, ``make
coverage``, ``make formal`` and ``make mutants`` and prints one closing line
of passes and failures. A CI machine may have as few as two cores, so the
script sizes itself by ``nproc``. The proofs and the tests start together,
each writing its own log that is printed when the step ends, and lint and
elab run meanwhile. The proofs run one at a time for every two cores, and at
most three at a time. They keep normal priority because they have time
limits, and the tests run at nice 5. The mutants start when the tests have
ended, so that each mutant's build finds the tests' build of the same
testbench in the compiler cache, and ``make coverage`` runs beside them.

``dv/bin/run_tests.py`` runs the builds and the simulations in one pool of
``--jobs`` cores, by default every core that the process may run on. A build
counts as two cores (make runs two compile jobs), and a test line can claim
more with ``cores=``, as the statistics trials (3) and the tracking runs (2)
do for their parallel simulations. No task claims more cores than the pool
has, and a test's scripts get its cores as ``STATS_JOBS`` and ``TRACK_JOBS``,
so on two cores a trial runs two simulations at a time. A test starts as
soon as its own testbench is built, and whenever a core is free the task with
the longest chain of work behind it starts next, so the long trials and the
full-size top-level builds begin first. Every run writes the wall and CPU
seconds of each build and test to ``times.tsv`` in the build folder, and the
next run takes its expected times from there. In a fresh build folder they
come from the ``cpu=`` field of the long tests instead.

Builds compile through ccache where it is installed, so Verilator's runtime
library is compiled once rather than for each of the 49 builds. Verilator
runs from the repository root with the file lists named relative to it. The
generated C++ then names every source the same way in the tree and in a
mutant's copy, and a mutant's build compiles only the part that its fault
changed. The mutant run builds with coverage counters for the same reason,
so that its builds match those of ``make test``. In a trial with a warm
cache the mutant M01 built tb_fe in 7.9 CPU seconds, against 31.7 for the
first build.

The fast-path C++ of every testbench is compiled at -O1 instead of
Verilator's default -Os. On the default top-level testbench this halved the
compile (66 against 138 CPU seconds), and ``top_acq_search`` then ran in 80
CPU seconds against 83. At -O0 the same build took 35 CPU seconds, but
top_smoke ran about six times slower, and -O3 did not speed up the
interference trial harness (9.7 and 9.9 CPU seconds for one tone trial). The
slow path (construction and initial blocks) stays unoptimized, as Verilator
leaves it. At -O1 gcc spent over ten minutes on one slow-path file of the
full-size top-level testbench. With that file unoptimized the whole
testbench built with its counters in 122 CPU seconds on two cores, starting
from an empty cache. These were single measurements on the loaded 8-core
machine.

The gnl_time unit testbench (tb_time) is compiled at -O0. Verilator puts its
whole test sequence into one coroutine, and gcc took 636 CPU seconds for that
one file at -Os and had not finished after 384 at -O1. At -O0 the whole build
takes 73 to 86 CPU seconds, and its 20 tests took 34 to 39 in all.

The trials were left at their sizes. The detection, tone and pulse trials
run the 100 seeded trials that their targets name. The tracking target pools
twelve 300 ms runs from two streams of six channels, and each stream is one
simulation of the whole harness, so one stream of its eight channels would
give fewer than the ten runs needed. The 500 ms of tracking before each
measured window is needed too (see the tracking results). The crossing rate
uses two noise-only searches (261,888 cells) where one (130,944) would meet
the 100,000 cells. Both run at a non-coherent length of 1 ms, so the second
costs little.

Timing
~~~~~~

One run of ``.ci/run`` on a fresh clone of the release, before these
changes, took 2,270 s on the 8-core machine. Its tests took 11,632 CPU
seconds and its 49 builds 3,238. The proofs ran three at a time for 763 s
and the mutants four at a time for 496 s. Its commit and the machine's load
were not recorded.

The runs below used a fresh clone, as CI runs it (``CI=true``, an empty
``HOME``, no standard input), pinned to two cores with ``taskset -c 0,1`` on
the 8-core machine while other work ran on all eight cores. Each run was
given priority over that work on its two cores (nice -10 for the script and
-5 for its tests), the first from its twentieth minute on.

=========================  ===========================  ===========================
Item                       Earlier figure               Commit 0cea586, 2 cores
=========================  ===========================  ===========================
``make formal``            763 s, three at a time       1,114 s, one at a time
                           (the release run above)      (19 passes, 1 known)
stats_acq_pulse            991 CPU s (``cpu=``)         1,056 CPU s
stats_acq_tone             962 CPU s (``cpu=``)         926 CPU s
loop_bn_30, 35, 45         231, 231, 226 CPU s          270, 312, 300 CPU s
top_acq_cap_timeout        280 CPU s (``cpu=``)         418 CPU s
=========================  ===========================  ===========================

The run at commit 0cea586 (load average 10 to 24) was stopped after 77
minutes. lint and elab had passed and the proofs had ended as above, and
every test that had ended had passed, but the full-size top-level testbench
had then been compiling one slow-path file at -O1 for over ten minutes with
the second core idle. Commit 7dc986d leaves the slow path unoptimized.

The second run, at commit 7dc986d, started at a load average of about 16.
Its proofs passed in 953 s one at a time, with the same known failure, and
stats_acq_pulse passed in 1,099 s and 1,109 CPU seconds. It was stopped
after 35 minutes, when two trials had ended, to free the machine, so its time
is not given either.

These are CPU seconds on a loaded machine, and several are above the
``cpu=`` figures of the same tests from earlier runs. No two-core run has yet
gone from start to end, so whether ``.ci/run`` meets the 90-minute aim on two
cores, or the two-hour limit, is not shown.

The last run on a fresh clone of release 1.1 (commit 610ef64) used all eight
cores while the seeding tests, synthesis and layout ran beside it (load
average 8 to 12). It took 2,053 s and passed 220 checks with none failing:
lint, elab, 186 tests with ``track_dll_pullin`` a listed known failure,
coverage, 19 proof tasks and 30 mutant rows. Its 51 builds took 1,475 CPU
seconds, its tests 10,225 and its proofs 833, and the mutants ran in 76 s of
wall time. Spread over two cores, the builds, tests and proofs alone come to
about 6,270 s, so a two-core machine would be close to the two-hour limit.

A CI run of the release failed two top-level tests whose stimulus no longer
reached its case once the FIFO's new restart handshake moved the first
sample's SC from 117 to 106: ``top_acq_straddle`` (the peak fell at bin 2043,
just outside the millisecond boundary) and ``top_acq_order`` (the model's
peak slots were already in order). The straddle signal now starts at 2.6
chips instead of 2.3 and the order signal at 1,009.9 chips instead of
1,010.4, and both reach their case again with the first sample at SC 106 or
at SC 117.

Second simulator
----------------

``make test-sim2`` runs the same testbenches in the second simulator, which
simulates in four states with assertions on, so an unknown value that reaches
an assertion or a checked output fails the test. It takes the ``-G`` and
``+define+`` options of each manifest line and its plusargs, and the same
generators and check scripts. The trials of ``dv/stats`` and ``dv/track`` are
left out, because their check scripts run the Verilator binary for every
further trial.

Three kinds of unknown value were found and removed. The reset synchronizers
had no reset of their own, so the unit resets were unknown for two edges and
every assertion fired there. gnl_trk_dp read the state of channels that were
never started from its RAM, and its fetch bound was checked on those slots
too. The front-end testbench logged the FIFO run flag, the AGC word and the
status before its first reset. Testbenches now log nothing before reset.

With these changes every test of ``dv/top`` and ``dv/unit`` passed in the
second simulator except ``lib_req_ack_slow_to_fast``. There, the assertion
``a_src_valid_not_busy`` of gnl_sync_req_ack fired about 37 ns after a
destination reset. The random sequence differs between the two simulators,
and this one held a case that the Verilator run did not reach: after the
destination reset, a request that was still high was taken again and its
acknowledge raised ``o_src_busy`` in the cycle in which the source offered
its next word. This was a fault of the synchronizer, not of the testbench, and
the same stale request also delivered words twice. The synchronizer now runs
a restart after each reset (see ``doc/spec/lib.rst``). After the change the
``lib_req_ack`` and ``fe`` tests pass in both simulators.

On the RTL of this release ``make test-sim2`` (JOBS = 3) ran 165 tests in
1,006 s of wall time and 2,124 CPU seconds on a loaded machine. All passed
except ``loop_fll_pullin``, a listed known failure, and the two acquisition
cases above, which failed in both simulators before their stimulus was moved
and pass in both after. Every top-level test warns once per clock at the first
edge that a unique case of gnl_async_fifo matched no item, because its
synchronized resets and state are still unknown there. The warning is not a
failure.

Open cases
----------

The tests listed in ``dv/known_failures.txt`` fail and stay in the suite,
each with its reason there and a line in the README's known issues:
``track_dll_pullin`` (the loop design, the model agrees) and
``top_track_seed_defaults`` (a seed after a split L1 epoch starts half a
chip late, see above).

The reset tests check what the interface specification states for a reset
of one domain, including a sample reset that meets a core reset's FIFO
handshake, the bound on the samples a restart loses, and which captures a
restart aborts. A capture started in the last 16 core cycles before the first
pop after a reset may start after the restart pulse, which the trace does not
show, so ``top_reset_stall_sample`` accepts either outcome for such a capture.

Level loops that run (rather than frozen steps) are checked only in the decimator's
unit tests, because the moment a released loop starts is not visible at the
top level.

