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
the start that puts a channel on its signal. Galileo E1 sources follow the
open service's CBOC(6,1,1/11) modulation, E1-B with a data symbol per 4 ms
code period and E1-C with the 25-chip secondary code, on random 4,092-chip
primary codes from ``gnl_signal.py``. Each input sample takes the mean of the
waveform over its interval, which stands in for the RF filter. Where a start comes from a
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

=========================  =====================================================================================
Test                       What it shows
=========================  =====================================================================================
top_smoke                  The sample path pops one sample per sample clock with SC rising by one, and the
                           host port answers.
top_regs                   Reset value of every register not fed by sample traffic, BUILD0 and BUILD1, RW
                           field masks, RO writes refused and unchanged, W1C, WO reads as zero, staged
                           64-bit pairs, ring pointers masked to the ring size, SLVERR on every hole, on
                           partial strobes and on unaligned addresses with nothing changed and no refusal
                           cause, a read and a write of JOB_TAG in the same cycle, and a refused ring size
                           setting RING_CFG and REFUSED.
top_regs_l1only            The same on the L1-only build.
top_reset_alone            Sample reset alone in mid-traffic sets SAMPLE_RESTART and its interrupt, clears
                           TIMEBASE.VALID and keeps core registers. Core reset alone clears them, and a read
                           and a write presented in the first cycle after it complete (findings L1, L5).
top_reset_record           A core reset with a record burst cut after three W beats and B responses delayed.
                           The next job's record must arrive whole and the write pointer must move by one
                           (finding L5).
top_reset_sweep            Built with 12 L1 and 4 L5 channels and started from random power-up state. The
                           simulator fills every word of the loop engine's state RAM with one value, and the
                           line's seed gives a value with bit sync and seed pending set in ``sync``. Right
                           after the shadow sweep the host starts channels 15, 11 and 10 on 50 dB-Hz signals
                           with lock threshold 0, then sends NCO commits to the other 13 channels, 14 first
                           and the rest in random order, each a few tens of cycles after the last, so many
                           of them reach the loop engine before its own sweep. 12,000 cycles later every
                           committed channel's status must read as after a reinit from cleared state (zero
                           except the committed carrier rate), and the started channels' dumps, updates and
                           correlation records must equal the chained models of a clean start.
top_reset_sweep_l1only     The same on the L1-only build with 12 channels, starting channels 11, 10 and 9.
top_reset_stall_sample     Five bursts of two or three sample resets a few core cycles apart, at seeded times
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
top_reset_stall_core       The same traffic with bursts of core resets while the sample clock is stopped
                           around them. The first access after each burst lands in the first core cycle with
                           the sample clock still stopped, registers read their reset values, the first
                           sample after each reset has SC 0 and was taken after the reset, and no
                           SAMPLE_RESTART or ACQ_ABORT_RESTART appears. After the last reset a capture, a
                           full-range search and channel 1 are checked as above.
top_reset_stall_mixed      Forty bursts, each a stalled sample reset, then a core reset of one to three cycles
                           up to eight cycles after the core clock restarts (while the read side acknowledges
                           the FIFO handshake), then a second sample reset three to five edges into a core
                           clock stop that starts up to two cycles after the core reset. This is the order
                           in which a stale acknowledge could close a write reset the read side never saw.
                           The second sample reset is part of the core reset, so after every burst
                           SAMPLE_RESTART, SAMPLES_LOST, TIMEBASE.VALID and the interrupt must be clear and no
                           acquisition record may appear. The pops, the bound on the samples lost after the
                           release and the final acquisition and tracking are checked as in
                           top_reset_stall_core and top_reset_stall_sample.
top_sample_path            About 21,800 samples of noise with a DC offset and a strong C/A signal on L1 and
                           noise on L5. Every front-end output, every gnl_imit output (with its blank flag)
                           and every L1 and L5 pair is compared with the model bit for bit, together with
                           the pair SCs and the time marks (two adjacent mark samples flag once).
top_sample_path_l1only     The same on the L1-only build, where L5 outputs and pairs must stay absent.
top_mitigation             Blanker (T = 100, hold-off 4) and both notches tracking from 0 Hz (mu 4, r 6) on a
                           1.1 MHz tone of 5 ADC steps over 0.42 steps of noise, plus 10%-duty pulses of 41
                           samples every 410 at +1.5 MHz and 20 steps. Compared bit for bit as above.
top_dc_escape              Blanker alone (T = 70, hold-off 4) on both bands, windows of 128 samples at L = 128,
                           dc_shift 6 (L1) and 10 (L5). L1 I is stuck at +7 from the first sample and released
                           to noise 4,146 samples later, and L5 takes a DC step of -6 ADC steps under 10%-duty
                           pulses. Compared bit for bit as above. Within the specification's recovery bound
                           (with pulses for L5, whose pulses enter the escape) the escape must end, the blanking
                           must follow the pulses alone and the estimate must come within T less the noise.
                           FE_STATUS dc_escape must rise and fall on each event, and the escape must never start
                           under the L5 pulses before the step.
top_snapshot               A capture job on 862,000 samples. The capture SC must be 40,920, the first aligned
                           SC after the request, and all 1,279 snapshot words are compared with the model.
top_acq_search             A capture job, then a search of C/A PRN 3 at 50 dB-Hz and 1,250 Hz over all 2,046
                           bins with NC = 1 (256 passes at 8 lanes), alpha 4.5, two of three 1 ms tests.
                           Every code buffer write, every pass and every corner-turn beat is compared with the
                           model, and so are the search result's peaks, floor, threshold, crossings, test
                           counts and status. Both results must reach the ring and each record must equal its
                           ``acq_result_t`` in the layout of the interface page.
top_acq_straddle           The same with the signal at code bins 2,045 and 0, across the millisecond boundary.
top_acq_midbin             The same with the Doppler midway between bins 3 and 4.
top_acq_edge               The same with the Doppler 40 Hz inside the lowest bin (-32).
top_acq_bitflip            The same at 56 dB-Hz with a data-bit flip 0.3 ms into the first captured
                           millisecond. The flip costs about 8 dB and spreads the peak over Doppler bins, and
                           at 50 dB-Hz the signal fell below the largest noise cell of the 1 ms search, in the
                           model and the design alike.
top_acq_queue              A capture, a one-pass search, a capture queued behind it and five more captures
                           fill the queue. The next submission must be refused with QUEUE_FULL alone, and the
                           second capture must start only after the search's result.
top_acq_restart            A sample reset 10 ms into a capture must end it with ABORT_RESTART. The search
                           queued behind it finds no valid snapshot, so it must take a capture of its own.
top_host_refusals          Every refusal cause of the REFUSE table, each alone where the rules allow (a search
                           with NC, VERIFY and CODE_LEN faults at once reports all three). A job reserving a
                           channel, RESERVED and BAD_CMD together, shadow writes to a reserved channel, and
                           a second job naming it.
top_host_commits           A start far ahead that stays pending, PENDING refusals, CANCEL, a start 2 ms ahead
                           enabling the channel, configuration and NCO commits at the next epoch, DISABLE,
                           the generation and kind in CH_STATE after each, and the two orders of a read and a
                           write of one register in the same cycle.
top_host_rings             Memory backpressure (40% AW, 50% W ready, B delays up to 30 cycles), an SLVERR on
                           the second burst stopping the ring, a dropped record whose job still ends, re-arm
                           rewriting the failed slot, and a full ring holding the engine until RING_RP moves
                           (finding L3).
top_adc_flags              A stuck bit on each band is flagged in FE_STATUS and clears when released, and a
                           full-scale input sets ``saturated``.
top_fifo_overflow          The core clock is stopped for 64 sample clocks, which is the only way to hold the
                           core side because the sample path has no backpressure. SAMPLES_LOST must be set
                           and clear on a write of one.
top_model_stats            The statistics checks above.
top_track_one              One L1 channel (C/A PRN 3, 45 dB-Hz, 1,250 Hz, data bits) programmed through its
                           shadow registers and started at the true code phase. Every pair, every dump
                           gnl_loop takes and every rate update with its generation must equal the chained
                           models bit for bit for at least 20 full dumps, with no overrun, late update or
                           dropped dump.
top_track_all              The same with both L1 channels (PRN 3 and 17) and the L5 channel on their own
                           signals at once.
top_track_cmem             Memory-coded L1 and L5 channels track while the host rewrites a third code region
                           with back-to-back ``CMEM_DATA`` writes (three stale rounds, then the code). The
                           third channel then starts on that region, so a lost or reordered write shows in its
                           dumps, and each of those writes must be answered within 124 cycles of an unheld
                           one.
top_host_vms               V of 21, 24 and 31 refused with VMS alone, with NC and VERIFY faults together, V of
                           0 refused with VERIFY only, and V of 20 accepted.
top_acq_order              A search whose signal enters the peak list last, so the slot order differs from the
                           value order (the checker fails if it does not). The record must list the peaks
                           strongest first, as the model does.
top_acq_order48_s38        The peak-order stimulus at 48 dB-Hz with seed 38 and the code phase at 1,011.4 chips,
                           which ended NOT_FOUND when the tests ran the DC loop at ``dc_shift`` = 4. At the
                           tests' ``dc_shift`` of 10 it is checked bit for bit like top_acq_order, and the
                           search must end VERIFIED, the model's outcome (see the measured results page).
top_acq_order48_s42        The same with seed 42 at 1,010.4 chips, which must end VERIFIED.
top_acq_order48_s43        The same with seed 43 at 1,010.4 chips, which must end VERIFIED.
top_acq_timeout            A search with hand-off to channel 0 and a 2 ms confirmation window. Once the
                           hand-off start is pending the sample clock stops. The job must end with
                           ACQ_ABORT_TIMEOUT no sooner than 3 and no later than 4 core milliseconds
                           (491,040 cycles each) plus 2 cycles after it parked, carrying the model's search
                           result, and free its entry and the channel.
top_acq_cap_timeout        Built with CORE_MS_CYCLES = 122,760, so that a core millisecond lasts about one
                           sample millisecond at SAMPLE_DIV = 3, as in the product. A capture job with a
                           search queued behind it, and the sample clock stops 5 ms into the capture. The
                           capture job must end with an ACQ_ABORT_TIMEOUT record with zero peaks and counts
                           between 63 and 64 core milliseconds plus 24 cycles after acceptance. The sample
                           clock then runs again. The abandoned capture's late done must come before the
                           search's own capture starts, and the search must end on its own snapshot with the
                           model's result, with no third record.
top_acq_wrap               Two searches on one capture, each with a last pass that crosses bin 2,045. The
                           first runs from bin 2,036 over 16 bins, so its second pass holds bins 2,044, 2,045
                           and 0 to 5, and the signal of top_acq_search moved to bin 3 lies in the wrapped
                           lanes alone. The second is one noise-only pass from bin 2,040 over 8 bins. Every
                           wrapped lane must be evaluated and counted in the floor. Both results, every pass
                           and every corner-turn beat are compared with the model, and the checker fails if
                           the model's first result is not VERIFIED on a wrapped bin or its second is not
                           NOT_FOUND.
top_acq_wrap_wide          At 128 lanes: a capture, then one search pass from bin 2,000 over 100 bins (NC = 4,
                           two of three 3 ms tests, alpha 2.5) with a 48 dB-Hz signal at bin 45 and the job's
                           centre rate at its Doppler. Lanes 46 to 99 hold bins 0 to 53 and must be evaluated,
                           and the floor is the mean of all 128 lanes. Checked against the model like
                           top_acq_wrap.
top_acq_start_reduce       A search from bin 1 over 16 bins, with the signal of top_acq_wrap near bin 4,
                           captures and verifies. The same window then runs from 2,047, 28,645, 30,691
                           and 32,737 (2,046 k higher for k = 1, 14, 15 and 16). The first window of
                           top_acq_wrap follows, then the same from 4,082, 30,680 and 32,726. Each job is
                           submitted once the record before it is in the ring. Every pass with its pass
                           number and every record field but job, tag and cycles are compared with the
                           model, and each raised window must repeat its first window's record.
top_acq_start_reduce_wide  At 128 lanes, a search from bin 950 over 100 bins with a 48 dB-Hz signal at
                           bin 1,000 and the centre rate at its Doppler (NC = 4, two of three 3 ms tests,
                           verify_peaks 2, alpha 2.5) captures and verifies. The same job then runs from
                           2,996 and 29,594 (k = 1 and 14). Checked like top_acq_start_reduce.
top_acq_no_bins            A search from bin 588 over 16 bins captures and verifies. Three jobs over no
                           bins follow on its snapshot, with one, two and three attempts. Each must end
                           ACQ_NOT_FOUND with zero floor, threshold, crossings, tests and peaks_verified
                           and four empty slots. Only the job of three attempts re-dwells, so it must take
                           one capture and record attempt 2 with that capture's SC.
top_acq_bins_over          A full-range search captures and verifies, then the same range runs as 2,100
                           and 32,767 bins. Each must issue the 256 passes of a full search, and its record
                           must equal the model's and the first job's, within its wait bound and the
                           watchdog.
top_track_seed             C/A PRN 3 at 45 dB-Hz and 1,250 Hz with a bit edge on every 20th code epoch, and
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
top_track_seed_defaults    The same with no gain ever written and 80 ms of L5 tracking. Both channels must
                           read the reset loop words of their band (``CH_LOOP_*_RESET`` and
                           ``CH_LOOP_*_RESET_L5`` in the register package) and track on them.
top_full_search            At 128 lanes, 48 L1 and 24 L5 channels: a capture, a full-range search (16 passes,
                           NC = 1, two of three 1 ms tests) with hand-off to channel 5, and 5 ms of that
                           channel tracking. Passes, beats and result against the acquisition model, the
                           start request against the loop model's hand-off, and dumps and updates against the
                           chained models.
top_full_search_l1only     The same on the L1-only build.
top_full_load              At 128 lanes, every channel of the build enabled at once at the product sample
                           rate. Three run on LFSR codes and signals at their true phase, the others on
                           stored codes and noise, and one more starts last, after its stored code was
                           rewritten back to back under full load, each write answered within 124 cycles of
                           an unheld one. The host starts the channels one after another a little ahead of
                           SC, so their code epochs fall within a few pairs of each other. Every channel's
                           dumps and updates, and every correlation record in the ring, against the chained
                           models, with no dump dropped. The scheduler's once-per-pair assertion runs
                           throughout.
top_full_load_l1only       The same with 48 L1 channels on the L1-only build.
top_full_spread            As top_full_load, with the host starts spread evenly over a millisecond, so the
                           epochs are spread as satellites' code phases would spread them.
top_full_spread_l1only     The same on the L1-only build.
top_track_e1               Built with 3 L1 channels. One C/A, one E1-B and one E1-C channel at 45 dB-Hz on
                           CBOC signals (random 4,092-chip stored codes, a data symbol per code period on E1-B,
                           the 25-chip secondary code on E1-C), started by the host at the true phase and
                           tracked for 150 ms, past the E1-C channel's secondary code sync. Every dump and
                           update with its E1 fields (signal type, quarter, move, secondary count and phase),
                           and every correlation and measurement record, against the chained models. The
                           model's E1 channels must stay on the main peak with no move, each measurement
                           epoch's chip must lie within 0.1 chip of the signal in the 4,092-chip code, and
                           the E1-C channel's secondary chip must be the signal's once known. CH_STATE must
                           show each start's signal type, and CH_STAT_E1 the secondary phase known on E1-C
                           only.
top_full_load_e1           As top_full_spread, with an E1-C signal channel at its true phase and eight E1-B
                           and E1-C channels on noise, sharing four stored E1 codes, among the C/A channels.
top_full_load_e1_l1only    The same mix on the L1-only build. Every E1 start must be refused with SIG_TYPE
                           alone and leave its channel disabled, with no commit traced, while the other
                           channels run as in top_full_load_l1only.
top_e1_handoff             A two-pass search hands off to channel 0, whose shadow holds E1-C (stored 4,092-chip
                           code, E1 taps). The start must be C/A with the job's code, and CH_STATE must show
                           type 0. Beside it an E1-C channel runs on noise. Its E1 starts with the early tap
                           at +86 or the late tap at -86 are refused with SPACING. Once it runs, a commit to
                           C/A is refused with SIG_FIXED, a commit to a 1,023-chip code with SIG_FIXED and
                           CODE_LEN, writes of E1_SEC_CODE and E1_SEC_LEN with SEC_CFG, and a seed from it
                           with SEED_CH. No refusal may change CH_STATE or the E1 registers, and both
                           channels' dumps and updates are checked against the chained models with exactly
                           one commit traced for each.
top_e1_move_cfg            An E1-C and an E1-B channel at 50 dB-Hz, each started half a chip off its signal on
                           opposite side peaks, with E1_JUMP_LIMIT at 1 and a lock threshold of 8,192, so each
                           asks for a move at its first locked block. On E1-C a configuration commit (new taps)
                           arrives halfway through the moved interval and lands at its closing boundary, where
                           the stale update from the opening dump is dropped. The move must still end there,
                           one dump must report it, and the replica must move by 0.5 chip within 0.01 between
                           the measurement epochs (one per millisecond) around it and by no more than 0.01 chip
                           between any other two. On E1-B the commit lands at the opening boundary together
                           with the update that asks for the move, so no dump may report a move and
                           CH_STAT_E1 must count none. Dumps, updates and records against the chained models,
                           with each commit placed where the traced dumps take its generation. The keep
                           reinit of each configuration commit lets gnl_loop go on closing both loops, and
                           the updates after the commit are held to the models like those before it.
top_e1_move_split          Built with 4 L1 channels. Four E1 channels on side peaks as in top_e1_move_cfg, two
                           moving early and two late, with code fractions a quarter chip apart, so that one move
                           in each direction opens and closes at a split pair whatever sub-pair offset the run
                           gives. Every replica must move by half a chip and end on the main peak, and
                           CH_STAT_E1 must count one move with its direction.
top_e1_refusals            The E1 refusals, each beside the nearest accepted request. On a disabled E1-B
                           channel: early taps at +86 and +12 and a late tap at -86 refused with SPACING, +85
                           and -85 accepted, a 1,023-chip code refused with CODE_LEN, signal type 3 with
                           SIG_TYPE alone, and starts with the early tap at +86 or a 2,046-chip code. On the
                           L5 channel, E1 with the reset taps and code length refused with SIG_TYPE, SPACING
                           and CODE_LEN, and an E1 start with SIG_TYPE alone. E1_SEC_LEN of 33 refused and 32
                           accepted while no E1-C channel runs. With an E1-B and an E1-C channel running on
                           noise: both secondary code registers refused with SEC_CFG, commits that change the
                           signal type (E1-C to E1-B, E1-B to C/A or 3) or the code length refused with
                           SIG_FIXED and the causes of the new value, a commit with the early tap at +86
                           refused with SPACING and one with narrower taps accepted, and seeds from both
                           channels, taken once they have bit sync, refused with SEED_CH. Once E1-C is
                           disabled, its status must read as after a reinit (no bit sync, zero prompt and E1
                           fields), the registers take writes again, a seed from it is refused with SEED_CH
                           and BIT_SYNC, an E1-C start far ahead blocks the registers while it is pending,
                           and its CANCEL frees them. CH_STATE after every step, and the running channels'
                           dumps and records against the chained models with the accepted commit placed as
                           in top_e1_move_cfg and the disable after the last traced dump.
top_e1_refusals_l1only     On the L1-only build, E1-B, E1-C and type 3 refused with SIG_TYPE in both
                           COMMIT_CFG and START, together with SPACING for the reset taps and CODE_LEN for a
                           1,023-chip code on E1, E1_SEC_LEN of 33 refused with SEC_CFG and 32 accepted. A C/A
                           start from the same channel then runs, a commit to E1 on it is refused with
                           SIG_TYPE, SIG_FIXED and CODE_LEN, and CH_STAT_E1 reads zero. Its dumps and records
                           against the chained models.
=========================  =====================================================================================

The escape of the DC loop from blanking is also tested in gnl_fe's unit
testbench, with windows of 128 samples. Every output and status value is
compared with ``fe_model.py``. Where the stand-in blanker (T = 70, hold-off 4)
runs, the recovery is checked as in top_dc_escape, at dc_shift 6 (L1) and 7 (L5)
unless the table says otherwise.

=======================  =====================================================================================
Test                     What it shows
=======================  =====================================================================================
fe_dc_escape_stuck       L1 I stuck at +7 and L5 I at -8 from reset with one code of noise, and again after a
                         core reset.
fe_dc_escape_step        A DC step of -6 codes on every component just after a pulse of a 41-in-820 train, so
                         no pulse arrives during the escape.
fe_dc_escape_pulses      The same step under 10%-duty pulses (41 in 410) at dc_shift 10 and 11, so the pulses
                         enter the escape, with a sample reset inside it.
fe_dc_escape_duty        60,000 samples of 10%-duty pulses alone with two codes of noise. The escape must
                         never start.
fe_dc_escape_limit       Windows blanked by a pattern, with a blanked count at the limit floor(L x 2^W / 256),
                         one above it and (at L = 101 on L1) one below, with L = 0 on L5. Only the windows
                         above the limit may start the escape and publish the full counts.
=======================  =====================================================================================

The E1 additions to gnl_trk and gnl_code are tested in their unit
testbenches, bit for bit against ``trk_model.py`` and the code model of
``gen_code.py``, and the E1 signal itself in Python. The phase checks use a
plain per-sample sum of the code rate over 1,023-chip intervals, written
apart from the model, in which a move adds JUMP_RATE for exactly the samples
of one interval.

=======================  =====================================================================================
Test                     What it shows
=======================  =====================================================================================
trk_e1_signal            The CBOC signal against a BOC(1,1) replica at the front-end rate: the peak at zero,
                         side peaks of -0.5 at half a chip, the zero crossing near a third of a chip and a CBOC
                         loss of 0.41 dB. Past the decimator the peak falls to 0.75 and the side peaks move to
                         0.57 chip. Symbols and secondary chips change with the code period, and an E1-C source
                         through the sample path model peaks on its true delay.
trk_e1_mix               E1-B, E1-C and C/A channels side by side for 14 ms with a secondary length of 3. Every
                         dump and record is compared, and the quarter index, signal type, secondary count and
                         the sign of the very early and very late taps follow the specification. Three
                         measurement epochs show the secondary chip before and after it is known.
trk_e1_split             Two E1 channels at off rates, so that the boundaries at chips 1,023, 2,046 and 3,069
                         fall both between the samples of a pair and at its end.
trk_e1_nco_commit        An NCO commit sent in the first quarter applies at chip 1,023, and the measured phase
                         equals the per-sample sum.
trk_e1_move_split        An early move on an E1-C channel and a late move on an E1-B channel, each opening and
                         closing at a boundary that splits a pair. The replica moves exactly N x JUMP_RATE /
                         2^32 (0.49976 and 0.50024 chip) and only the dump of the moved interval reports it.
trk_e1_move_cfg          A configuration commit and a stale update land while a move is in flight, and a
                         configuration commit pending at the opening boundary drops an update with its move.
                         The replica moves half a chip once and no more.
trk_e1_nompmon           With EN_MPMON = 0 a start that names E1-C gives a C/A channel with SIG_CA in its dumps
                         and record, one dump per 4,092 chips and the monitor taps at zero.
trk_e1_tap_edges         Taps at a full chip early and late, the narrow pair at +-85 and +-13/256, and offsets
                         past the range that clamp to 256, at 0.25 and 0.45 chip per sample. The taps follow
                         the BOC(1,1) shape at 0, a third, a half and a whole chip.
trk_e1_replica           E1-B and E1-C on a noisy signal at code rates off a quarter chip per sample, each at
                         two spacings, every dump against the model. Every tap takes every replica rule
                         (no edge, chip edge, mid-chip edge, each weight) and the invalid-chip cases at start.
trk_e1_late_move         An update that skips a full dump arrives late carrying a move. The move applies at the
                         next boundary for one interval, and a move replaced by a newer update never applies.
trk_e1_move_repeat       Moves in two intervals in a row, the same way and opposite ways. Each lasts one
                         interval, and records on the pairs that open and close a move show the rate of the
                         sample before the boundary. The closing pair is the code epoch, and its record gives
                         the secondary chip of the period that ends.
trk_e1_disable_move      A disable inside a moved interval, and one with a move pending, then a restart on the
                         next code epoch with no move, quarter 0, no secondary phase and stale moves dropped.
trk_e1_disable_meas      An E1-C channel disabled inside a moved interval on the pair of a measurement epoch
                         still writes its record, with the moved rate and the secondary chip, and an E1-B
                         channel restarted on that pair writes one at chip 0.
trk_e1_reset             A core reset inside a moved interval and with a move pending, then starts from the
                         first cycle after it. The restarted channels have no move and quarter 0, and a move
                         after the restart lasts one interval.
trk_e1_nco_move          An NCO commit pending at the boundary that would open a move drops the update and its
                         move, and one pending at the closing boundary ends the move on time.
trk_e1_sec_short         Secondary length 0, then 1 after a restart. sec_count stays 0 and every record's
                         secondary chip follows the offset rule (7, 31, 4, 0 and 30).
trk_e1_sec_wrap          Secondary length 25 over 25 code periods, sec_count wraps from 24 to 0, and the records
                         give chips 0, 2, 30 and 6 at the sum's edges.
trk_e1_dump_drop         The dump port is held off over two boundaries of two E1 channels. Two dumps are
                         dropped, the moved one among them, the move still ends on time, and the updates after
                         the stall are not late. Random ready afterwards drops nothing.
trk_e1_start_phases      Six groups of an E1, a C/A and an L5 channel, each group started at once on its own SC
                         phase of the L1 and L5 pairs. Each first dump lies where the start rule puts it, and an
                         epoch on the first start pair takes records from that group only.
code_e1_full             48 channels on 4,092-chip stored codes filling all 32 code places beside 24 L5
                         channels, served at the full tracking load pattern. Every chip pair is compared and
                         every E1 code wraps at chip 4,091.
code_e1_switch           Eight channels, five on 4,092-chip stored codes, requested every cycle with random
                         restarts. The host rewrites the last code place beside a running code, a channel is
                         switched onto it with its configuration write in the cycle of its restart, and an E1
                         channel goes to C/A and a C/A channel to E1.
=======================  =====================================================================================

The register side of E1 runs in gnl_time's unit testbench, whose stand-ins
and checks the interface specification describes (What was run), and the
E1 boundaries of the NCO step run at full size in the simulation of the
formal properties (formal page, Simulation).

=======================  =====================================================================================
Test                     What it shows
=======================  =====================================================================================
time_e1_refusals         SIG_TYPE for type 3 and for E1 on an L5 channel, the E1 limits of SPACING and CODE_LEN
                         at and just past their edges, several causes at once, SIG_FIXED, a commit of another
                         type to a disabled channel, the signal type in CH_STATE, and SEED_CH from a channel
                         last started as E1.
time_e1_sec_cfg          The E1 global registers at their ports, SEC_CFG for lengths above 32 and while an
                         E1-C start is pending, cancelled or running, never for E1-B, and E1_JUMP_LIMIT written
                         at any time.
time_e1_handoff          A hand-off to a channel whose shadow holds E1-C starts C/A with the job's code, and a
                         seeded L5 start is C/A whatever its shadow holds.
time_e1_status           The CH_STAT_E1 fields and the E1 bytes of measurement and correlation records.
time_e1_l1only           With EN_MPMON = 0, E1-B and E1-C refused with SIG_TYPE, alone and with SPACING or
                         CODE_LEN, and the E1 registers present.
fsva_nco_e1              An E1-B and an E1-C channel at full size with a loop update after every dump, about
                         half of them carrying a move, and commits that leave an update stale or drop it. Every
                         record and dump is chained from the one before, with its quarter, move, direction and
                         secondary count.
=======================  =====================================================================================

The E1 tracking target runs in the tracking harness of ``dv/track`` as
``track_e1_30dbhz`` (``make test-track_e1_30dbhz``, part of ``make test``).
It tracks six E1-B and six E1-C signals at 30 dB-Hz under a 20 Hz/s ramp,
each on its own random stored code, from the true phases with taps 2 and 4
at +64/256 and -64/256 chip, a 16 Hz PLL, ``dll_k1 = 110`` and a lock
threshold of 0.35, which the test line passes to the generator. It pools the
300 ms that follow 500 ms of settling and fails on a carrier slip, on a code
error beyond a third of a chip, on any half-chip move, on a wrong secondary
chip in a measurement record, and on an RMS code error above 0.05 chip or
outside 1/1.5 to 1.5 times the BOC(1,1) textbook jitter, and prints the
ratio. ``make track-e1-figures`` prints the figures of the bit-exact loop
model on model-made dumps and the sample-grid bias beside it. The test fails
on one carrier slip in twelve runs, on the release RTL as before, and is
listed in ``dv/known_failures.txt``. The measured results page gives the
figures of each configuration and the causes.

Bit sync needs 32 bit edges after lock, so the two seeding tests simulate
about 0.8 s of samples before the seed, some 100 million core cycles. They
take over 3,000 CPU seconds each, so ``make test`` leaves them out and
``make test-long`` runs them (``dv/top/long``). The seed's split epoch case
is in ``make test`` through ``loop_seed_split`` (see Seeded starts).

On the release 1.1 design both ran once. ``top_track_seed`` passed, but
``top_track_seed_defaults`` seeded from an L1 dump at SC 2 mod 4, so its L5
channel started on the next pair, half an L5 chip later than the seed meant,
and the replica still sat late enough at the end for early power to exceed
prompt. Its checker took the start error at the seed's SC rather than at the
pair the channel starts on, so it reported 0.024 chip. It now takes the error
at that pair and also requires the start SC to lie on an L5 pair.

With the seed counted from the pair at or before the dump, both tests ran
once side by side (``make test-long``, on two cores of the loaded 8-core
machine) and passed:

=========================  ============  ===============  =====================  ========================
Test                       CPU seconds   L1 dump SC       Seeded start error     Dumps and updates
                                                          (L5 chip)              equal to the model
=========================  ============  ===============  =====================  ========================
top_track_seed             3,922         0 mod 4          +0.052                 859 L1, 156 L5
top_track_seed_defaults    3,604         2 mod 4          +0.024                 779 L1, 76 L5
=========================  ============  ===============  =====================  ========================

In both the start error is ten times that of the L1 replica at the dump
(+0.0052 and +0.0024 L1 chip). Both channels read locked with bit sync at
the end, and over the last ten L5 dumps prompt power exceeded early and late
power.

These runs were made before the Galileo E1 work changed gnl_trk, gnl_loop
and gnl_time and before the top-level checkers were shared with the E1
tests. ``make test-long`` then ran again on the release 1.2 tree before the
missed-dump step of the loop engine (two jobs pinned to two cores of the
loaded 8-core machine at nice 10), and both tests passed with the same
figures as in the table: the same seed dumps and SCs, start errors of
+0.0517 and +0.0244 L5 chip, every dump and update equal to the model and
both channels locked. They took 4,924 and 4,430 CPU seconds under that
load. The second simulator passed both on the same tree in 742 and 654 CPU
seconds (see Second simulator). Neither was run again after the
missed-dump step, which changes only the E1 path of the loop engine.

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
Python, in CI              test_stats.py through top_model_stats, test_e1_signal.py through
                           trk_e1_signal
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
                         Each run must lock within 1.2 s and not slip, and the RMS code
                         error from the first lock must stay within 0.05 chip.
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

Galileo E1 channels
~~~~~~~~~~~~~~~~~~~

The E1 tests use the same testbench and model. Their dumps come from the
correlation of the CBOC(6,1,1/11) signal of E1-B or E1-C with the BOC(1,1)
replica, each averaged over one 4.092 Msps sample, which the generator computes
in double precision (peak 0.703 for E1-C against 0.750 for the replica, side
peak lock point 0.576 chip). The tap noise is correlated between taps as the
replica's own correlation at their offsets, and its power matches the E1 noise
constant. The secondary code is a random 25-chip code, and E1-B carries random
4 ms symbols. Every test is bit for bit against the model, and its check
holds the results to the truth of the stimulus.

=======================  ===================================================================
Test                     What it shows
=======================  ===================================================================
loop_e1_track            C/A, E1-B, E1-C and two L5 channels back to back for 1 s. Lock,
                         symbol timing, C/N0 within 1 dB of the prompt's, the true secondary
                         offset, and one move of an E1-C channel started on a side peak.
loop_e1_mix              The shipped size with 16 C/A, 16 E1-B, 16 E1-C and 24 L5 channels
                         back to back for 400 ms, moves and secondary searches included. The
                         testbench fails an update interval above the budget of 6,800.
loop_e1_sec              The secondary offset found within 144 dumps of a clean start and
                         never wrong, again after NCO commits in quarters 1 and 2, a search
                         that restarts after one period against the code, and lengths of 25,
                         32, 1 and 0.
loop_e1_symbols          E1-B channels whose first full dump falls in each quarter.
loop_e1_drop             E1-C and E1-B channels that miss one or two dumps inside a code period, at a period
                         end, at a block end and at the dump that would take the secondary offset, before and
                         after sync. Every update against the model, block ends on quarter 3 and the offset
                         against the signal.
loop_e1_jump             Moves requested from either side peak and reported two dumps later,
                         a reported move left out of the DLL term and the block sums (taps
                         far above the signal leave C/N0 and the counter unchanged), stale and
                         C/A dumps that report a move, the limit 0, and reinits that clear
                         the E1 status.
loop_e1_escape           20 runs at 35 dB-Hz started on either side peak, each asking for
                         the move by its tenth locked block end and moved to the main peak
                         two dumps later, with early and late at +-26/256 and the L1 reset
                         loop.
loop_e1_bump_main30      The counter's up-probability per locked block with the replica on
                         the main peak at 30 dB-Hz, against the specification's 0.126 within
                         the binomial 99.9% interval of the blocks counted.
loop_e1_bump_side35      The same 0.576 chip off (the side-peak lock point of early and
                         late at +-26/256) at 35 dB-Hz for 5.2 s, against 0.997.
loop_e1_bn_30, 35, 45    E1 DLL noise bandwidth within 25% of the programmed 1.007 Hz, two
                         E1-B and two E1-C channels of 25 s each, with the E1 configuration
                         (early and late at +-64/256, dll_k1 110) and moves off.
loop_e1_slip_30          Carrier slips of 480 runs of 800 ms at 30 dB-Hz under a 20 Hz/s
                         ramp with the E1 configuration, 16 of them through the engine,
                         within the binomial 99.9% interval of the stated 0.42%.
loop_e1_falselock        Two E1-B and two E1-C channels on noise alone for 2 s through the
                         engine and eight runs of 50 s on the model, with the E1
                         configuration. The fraction of blocks in lock and the false locks
                         against the specification's 0.0204 and 0.00595 per block.
=======================  ===================================================================

The figures below were measured on the engine with its E1 update program and
the E1 data decision from the code period's prompt sum, two tests at a time on
a shared machine (load about 24, which also inflates the CPU times).

=====================  ====================================================  =============================
Test                   Measured                                              Target
=====================  ====================================================  =============================
loop_e1_bn_30, 35, 45  1.038, 1.003 and 0.991 Hz, RMS code error 0.0181,     1.007 Hz within 25%
                       0.0069 and 0.0016 chip (427, 374, 435 CPU s)
loop_e1_bump_main30    635 of 4,983 locked blocks up, 0.127 (407 CPU s)      552 to 706 blocks (0.126)
loop_e1_bump_side35    1,016 of 1,022 locked blocks up, 0.9941 in 5.2 s       1,012 to 1,022 blocks (0.997)
                       (82 CPU s at a load average of about 24)
loop_e1_escape         every run asked at its sixth locked block end, and    10 locked blocks
                       moved 102 dumps after its first (40 CPU s)
loop_e1_mix            mean 598 and max 976 cycles per update (115 CPU s)    6,800 cycles
loop_e1_track          mean 603 and max 976 cycles per update (23 CPU s)     6,800 cycles
loop_e1_slip_30        1 of 480 runs slips, RMS code error 0.0182 chip,      0 to 8 slips (0.42%)
                       no move (220 CPU s)
loop_e1_falselock      in lock 0.0181 of 20,280 blocks, 104 false locks      0.0132 to 0.0276, 86 to 158
                       (94 CPU s at a load average of about 22)
=====================  ====================================================  =============================

The counter steps only at locked block ends, and at 35 dB-Hz a channel on a
side peak sometimes loses its lock for a block or two, so the escape bound is
counted in locked blocks. Run through the model alone (the engine matches it
bit for bit), 200 runs of the same stimulus asked for their move at the
sixth locked block end in 194 runs and at the eighth at most, and 4 of them
moved 222 to 242 dumps after their first locked block end because of such
losses.

Seeded starts
~~~~~~~~~~~~~

An L1 code epoch that falls inside an L1 pair ends its dump on the pair's
second sample, whose SC is 2 mod 4 and so halfway through an L5 pair. A seed
from such a dump must still put the L5 channel on an L5 pair, because gnl_trk
starts a channel on the first pair at or after ``start_sc`` and keeps the
commit's phase. ``loop_seed`` and ``loop_seed_l5`` happen to seed only from
dumps at SC 0 mod 4, so two more unit tests hold this case.

=================  ===========================================================================
Test               What it shows
=================  ===========================================================================
loop_seed_split    An L1 channel on a noise-free signal at -4,500 Hz, whose dumps change SC
                   phase about every 86 ms, is seeded eight times after dumps at SC 0 mod 4
                   and eight times after dumps at SC 2 mod 4, from 0 SC to just under one
                   second after the dump. Every start must equal the model bit for bit, lie
                   on an L5 pair 2 to 5 ms after the request and put the code within 0.02 L5
                   chip of the signal at that pair. The signal's phase there is computed in
                   double precision from the stimulus. The carrier rate must be 115/154 of
                   the L1 Doppler to within one unit, and the carrier phase that rate times
                   the L5 samples from the pair boundary at or before the dump.
trk_mid_pair       An L1 and an L5 channel are started with ``start_sc`` on the second sample
                   of a pair and the code phase the signal has there, as a seed that missed
                   the pair would place them. Each must start on the next pair with the
                   commit's phase, so the first dump's SC and code fraction must equal a
                   per-sample sum from that pair. All dumps are compared with the model bit
                   for bit.
=================  ===========================================================================

On the seed arithmetic of release 1.1, which counted from the dump's SC,
``loop_seed_split`` failed: the eight seeds after dumps at SC 2 mod 4 started
2 SC before an L5 pair, so the channel would run 0.500 L5 chip behind the
signal, while the eight after dumps at SC 0 mod 4 were within 0.00004 chip.
With the seed counted from the pair at or before the dump, the design and the
model agree on all 16 starts, and the largest error is 0.00455 chip for the
seeds just under one second after the dump and 0.00004 chip for those within
3 ms. ``trk_mid_pair`` passes on the same gnl_trk. The two tests take 2 and 1
CPU seconds. The check of ``loop_seed_l5`` and the top-level seed check now
also take the start's error at the pair on which the channel starts, rather
than at ``start_sc``.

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

The eight top-level tests at the shipped size run without counters too, and
their manifest lines say ``counters=no``. They are ``top_full_load``,
``top_full_search``, ``top_full_spread`` and ``top_full_load_e1``, each in the
default and the L1-only build. At 128 lanes and 72 channels every simulated
cycle is expensive, and the counters would add to it on every one. What these
tests check is the shipped size under load, while the lines they run are
nearly all run by the smaller top-level tests and the unit tests, which keep
their counters. The report leaves them out like the trials.
``top_acq_wrap_wide`` runs its 128-lane pass without counters for the same
reason, and ``top_acq_wrap`` runs wrapped last passes at 8 lanes with them.

We compared coverage databases of runs with their counters on. The six
full-size tests of the release reached 9 lines and 6 branches that 21 other
tests of the same run (16 top-level and 5 loop engine tests) did not. Those lines sit on paths of the
L1-only and no-monitor builds (``EN_L5`` or ``EN_MPMON`` at 0) and in the job
queue's wait timers, which the unit tests also run, but their databases were
not at hand to confirm it. ``top_full_load_e1`` reached 5 lines beyond
``top_track_e1`` and the E1 loop statistics tests, all of them entries of the
loop engine's L5 NH-sync table. So leaving the eight tests out lowers either
figure by at most 14 lines or 7 branches (about 0.25 and 0.15 points), and
``make coverage`` checks the 90% target on every CI run.

``top_track_e1`` runs without counters too. Against the 214 databases of a
CI run of the release tree it reached no line, branch or cover point that the
other tests missed. Among the top-level tests alone it reached 29 lines and 3
branches of the loop engine and the tracking datapath that no other top-level
test did, and the loop and tracking unit tests with counters reach every one
of them. ``top_e1_move_split`` keeps its counters. Without them a CI run gave
branch coverage of 90.1% instead of 96.2%, because 310 branch points of
gnl_time (in gnl_time_chan, gnl_time_base, gnl_time_rec, gnl_time_regs,
gnl_time_flags and gnl_time_sig) were reached only by that test's build with
four L1 channels. With its database added back the same run gave 96.2%.

These ten lines say ``sim=second`` as well, so ``make test`` runs them on the
second simulator, which needs no testbench build. On the loaded 8-core machine
``top_full_search`` took 61 CPU seconds there against about 120 (and a
full-size build of about 110) in Verilator, ``top_track_e1`` about 220 against
540, and ``top_full_load`` 215 against 220. The second simulator runs in four
states, so these tests also fail on an unknown value that reaches a checked
output or an assertion. A line with ``sim=second`` fails when
``GNL_SIM2_CMD`` is not set (``tools/tools.mk`` sets it for every make target).

Twenty-two more top-level tests run on the second simulator without counters,
because the tests that keep their counters reach every line, branch and cover
point that they do. They are the three stall-reset tests, ``top_reset_record``,
``top_acq_cap_timeout``, the ten acquisition tests of the default build other
than ``top_acq_timeout`` and ``top_acq_restart``, ``top_snapshot``,
``top_track_one``, ``top_track_all``, ``top_track_cmem``, ``top_e1_handoff``,
``top_e1_move_cfg`` and ``top_e1_refusals_l1only``. We ran every test outside
the trials with its counters (215 databases) and merged the databases as the
coverage report does, once with all of them and once without the 22. The two
merges gave the same hit lines and branches in every file and the same cover
points. The coverage report (the script that ``make coverage`` runs) then
printed the same figures for every file on that run with the 22 lines
changed, and again on a fresh run of the changed lines, in which all 215
tests passed and 193 counted: lines 98.1% (6,288/6,411), branches 96.2%
(4,882/5,074) and 26 of 26 cover points, with no exclusion.

Note that a comparison of the databases point by point is not enough. Counted
by file, line, column and kind, every point that ``top_e1_move_split``
reaches is also reached by another test, yet the report's merge without that
test loses 310 branch points (see above). So a test only moves when the
report's merge without it still gives the same figures. Every long top-level
test that keeps its counters fails that check once the 22 are gone.
``top_e1_move_split`` would take 310 branch points with it, ``top_acq_timeout``
12, ``top_host_rings`` 9, ``top_host_commits`` 5, ``top_e1_refusals`` 2 and
``top_acq_restart`` the cover point c_sample_reset_in_capture. The short tests
keep their counters because each runs in a few CPU seconds in Verilator, less
than on the second simulator (``top_smoke`` 0.8 against 2.0). A new test moves
only after the same comparison on a counted run that includes it.

``top_model_stats`` and ``trk_e1_signal`` say ``counters=no`` as well. They
are checks of the Python models, and their testbench (``gnl_tb_result``)
contains no RTL and only prints the result that the generator wrote. Without
counters they share one build with ``stats_acq_false_verify``.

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

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` is a one-line fault in the RTL. It
gives the file and line, the line's old and new text and the tests that must
catch it. ``dv/mutants/draw.py`` draws the lines with shuf from a fixed random
source for each unit, half from control logic (lines that name a state, a
handshake, a count or an enable) and half from the datapath, and gives each
line the first operator of a fixed list that applies to it. With ``--lines``
a draw takes only the named lines of a file, which is how we draw over the
lines of one change. A later draw only adds rows. Generated files are never
drawn, so the loop engine's rows name its assembler source
(``gnl_loop_ucode.uasm``), and the run assembles the table again in the
mutant's copy.

``dv/mutants/run.py`` applies a row to a copy of the tree and runs the row's
tests there, one at a time and cheapest first by the times of the last ``make
test`` (``build/tests/times.tsv``, else the ``cpu=`` fields), and it stops at
the first kill. Each row names the tests that killed it in the last run of
the whole table with every test it then named, so a row usually runs one
test. The copy is removed after its run, and the runner's output is kept as
``build/mutants/ID.log``. The row is killed when one of its tests fails in simulation, by its
self-check, an assertion or the testbench's cycle watchdog. A copy that does
not build, or a test stopped by its wall-clock limit, is not a kill. A row
that survives must be proved equivalent (``dv/mutants/equiv.py``, rows
listed in ``equivalent.txt``) or waived with its reason in ``waived.tsv``, and
at most two rows may be waived. A row of ``equivalent.txt`` is proved with
eqy unless it names a miter under ``formal/``, and a proof that fails or gives
no answer leaves the row a survivor. ``make mutants`` runs every
row of the units in ``active_units.txt``, and ``run.py`` given row names runs
those alone.

The script finds a row's line by its old text, taking the match nearest to the
number in the table, so a row whose line has moved keeps its number. The
number must be changed only when the same text now stands nearer to the old
number than the drawn line. This happened to M04 (``if (!i_rst_n) begin``,
which occurs eleven times in gnl_imit_notch), whose line moved from 438 to 486
when the notches came to share their multipliers, so the row now gives 486,
where ``imit_fixed`` catches it. M28 went with its reset block from
gnl_time_chan to gnl_time_flags when the channel flags were split off, so its
file and number were changed with that move. Every other row still finds its
own line. The loop rows M32 to M35, for example, moved by 264 lines when the
E1 update program went in above them, by three more with the keep reinit,
and by 28 with the missed-dump step of E1 symbol timing, which also moved
M62 and M63.
We checked this for every row on the final E1 RTL, comparing the line the
script finds with the drawn line of the previous design carried over by a
line diff.

Galileo E1 rows
~~~~~~~~~~~~~~~

The E1 rows were drawn over the E1 lines of gnl_trk (M50 to M55), gnl_loop
(M60 to M63) and gnl_time (M70 to M75), and each unit's rows are numbered in
a block of their own. M76 to M81 were then drawn one file at a time over the
E1 lines of the files that had no row: gnl_trk, gnl_loop_alu, gnl_time_regs,
gnl_time_shadow (two rows) and gnl_time_rec. The E1 work left gnl_code's RTL
unchanged, and the other files it touched (the packages, gnl_time, gnl_top
and the generated loop table) hold no line the operators apply to, so they
have no row.

M82 to M88 cover the changes that came after those rows: the keep reinit of
configuration commits in gnl_loop and gnl_time_chan, the E1 Costas decision
taken from the code period's prompt sum, the full reinit of every disable, the
owed-dump count that restarts at every commit's epoch, and the E1 quarter
length that became the datapath's parameter DUMP_CHIPS. They were drawn with
the script's default of three rows per unit (two in control logic, one in the
datapath). A line counts as changed when ``git blame -w -M -C -C`` gives it to
one of those commits. Code that was only moved (gnl_time_flags and
gnl_time_unit_regs, taken out of gnl_time_chan and gnl_time_regs) and lines
whose only change is white space (the formatting of the E1 datapath and
replica) do not count, and the generated loop table is never drawn. gnl_time
had a single changed line that an operator applies to (the keep flag of
gnl_time_chan), so it has one row, and the three changed lines of gnl_top are
port connections.

Results
~~~~~~~

``make mutants`` ran the whole table of 66 rows on the final E1 RTL, each
row against every test it then named, and the table gives those that failed,
so a named test that is not listed passed. 62 rows were killed, M06 was proved
equivalent with eqy, and M14 and M21 survived and are waived
(``waived.tsv``). M88 survived that run and has since been proved equivalent
with a miter (see below). The CI run of the release tree then passed all 66
rows in the same way. With the rows cut down to the tests of this table and
run cheapest first, ``make mutants JOBS=2`` pinned to two cores of the loaded
8-core machine again gave 62 kills, M06 and M88 equivalent and M14 and M21
waived, in 1,276 CPU seconds (883 in the 66 builds, 233 in the tests and
about 160 in the proofs and copies), against about 1,900 for the old flow
with the same compiler cache.

=====  ====================  =====  ==============================  ============================================
Row    File                  Line   Fault                           Failing tests
=====  ====================  =====  ==============================  ============================================
M01    gnl_fe.sv             94     ``1'b1`` to ``1'b0``            fe_basic
M02    gnl_fe_band.sv        59     ``&&`` to ``||``                fe_basic
M03    gnl_fe_band.sv        146    ``-`` to ``+``                  fe_basic
M04    gnl_imit_notch.sv     486    ``!`` removed                   imit_fixed
M05    gnl_imit.sv           154    ``&&`` to ``||``                imit_blank
M06    gnl_imit_notch.sv     564    ``>`` to ``>=``                 none, proved equivalent with eqy
M07    gnl_dec_rq.sv         81     ``!`` removed                   dec_stream
M08    gnl_dec.sv            123    ``1'b0`` to ``1'b1``            dec_stream
M09    gnl_dec.sv            92     ``==`` to ``!=``                dec_stream
M10    gnl_code_load.sv      58     ``1'b0`` to ``1'b1``            code_chips_loads
M11    gnl_code_load.sv      104    ``!`` removed                   code_chips_loads
M12    gnl_code.sv           254    ``==`` to ``!=``                code_chips_loads
M13    gnl_acq.sv            295    ``1'b1`` to ``1'b0``            acq_l8_passes
M14    gnl_acq_lanes.sv      235    ``&&`` to ``||``                none, waived
M16    gnl_dfft_fft.sv       205    ``1'b0`` to ``1'b1``            dfft_fft_model
M17    gnl_dfft.sv           323    ``1'b1`` to ``1'b0``            det_model_jobs
M18    gnl_dfft_fft.sv       213    ``+`` to ``-``                  dfft_fft_model
M19    gnl_det_eval.sv       472    ``!`` removed                   det_model_jobs
M20    gnl_det_eval.sv       442    ``1'b0`` to ``1'b1``            det_model_jobs
M21    gnl_det_eval.sv       516    ``1'b0`` to ``1'b1``            none, waived
M22    gnl_loop_core.sv      296    ``1'b1`` to ``1'b0``            loop_gen
M23    gnl_loop_div.sv       141    ``1'b0`` to ``1'b1``            loop_gen
M24    gnl_loop_mul.sv       37     ``|`` to ``&``                  loop_gen
M25    gnl_trk_fifo.sv       69     ``&&`` to ``||``                trk_single_noisy
M26    gnl_trk_dp.sv         215    ``==`` to ``!=``                trk_single_noisy
M27    gnl_trk_sched.sv      101    ``&`` to ``|``                  trk_sched8
M28    gnl_time_flags.sv     99     ``!`` removed                   time_refusals
M29    gnl_time_jobq.sv      248    ``+`` to ``-``                  time_handoff
M30    gnl_time_rec.sv       196    ``&&`` to ``||``                time_ring_error
M31    gnl_acq.sv            356    ``!`` removed                   acq_l8_passes
M32    gnl_loop_ucode.uasm   1091   ``U_ADD`` to ``U_SUB``          loop_seed_split
M33    gnl_loop_ucode.uasm   1059   ``U_SLL`` to ``U_SRA``          loop_seed_split
M34    gnl_loop_ucode.uasm   1055   ``U_SUB`` to ``U_ADD``          loop_seed_split
M35    gnl_loop_ucode.uasm   1050   ``U_ANDI`` to ``U_ADDI``        loop_seed_split
M36    gnl_fe_band.sv        238    ``>`` to ``>=``                 fe_dc_escape_limit
M37    gnl_fe_band.sv        247    ``1'b0`` to ``1'b1``            fe_dc_escape_stuck, fe_basic,
                                                                    fe_dc_escape_limit
M38    gnl_fe_band.sv        93     ``&&`` to ``||``                fe_dc_escape_stuck,
                                                                    fe_dc_escape_limit, fe_basic
M50    gnl_trk_replica.sv    70     ``!=`` to ``==``                trk_single_noisy
M51    gnl_trk_replica.sv    193    ``==`` to ``!=``                trk_single_noisy, trk_e1_replica
M52    gnl_trk_dp.sv         250    ``!=`` to ``==``                trk_e1_nco_commit, trk_e1_split,
                                                                    trk_e1_move_split, trk_e1_move_cfg
M53    gnl_trk_replica.sv    72     ``1'b1`` to ``1'b0``            trk_single_noisy
M54    gnl_trk_dp.sv         279    ``1'b0`` to ``1'b1``            trk_e1_split, trk_e1_nco_commit
M55    gnl_trk_dp.sv         332    ``1'b0`` to ``1'b1``            trk_single_noisy, trk_e1_nco_commit,
                                                                    trk_e1_split, trk_e1_move_split,
                                                                    trk_e1_move_cfg
M60    gnl_loop.sv           507    ``==`` to ``!=``                loop_e1_jump
M61    gnl_loop.sv           504    ``==`` to ``!=``                loop_e1_jump, loop_e1_sec
M62    gnl_loop_ucode.uasm   895    ``U_SRA`` to ``U_SLL``          loop_e1_sec
M63    gnl_loop_ucode.uasm   764    ``U_ADD`` to ``U_SUB``          loop_e1_jump, loop_e1_escape
M70    gnl_time_chan.sv      520    ``&&`` to ``||``                time_e1_refusals, time_e1_status
M71    gnl_time_chan.sv      533    ``||`` to ``&&``                time_e1_refusals
M72    gnl_time_base.sv      144    ``==`` to ``!=``                time_e1_sec_cfg
M73    gnl_time_sig.sv       83     ``==`` to ``!=``                time_e1_refusals, time_e1_sec_cfg
M74    gnl_time_sig.sv       84     ``!=`` to ``==``                time_e1_refusals, time_e1_status
M75    gnl_time_base.sv      158    ``||`` to ``&&``                time_e1_sec_cfg
M76    gnl_trk.sv            292    ``==`` to ``!=``                trk_e1_move_split, trk_e1_move_cfg
M77    gnl_loop_alu.sv       125    ``&`` to ``|``                  loop_e1_sec, loop_e1_track,
                                                                    loop_e1_jump
M78    gnl_time_regs.sv      367    ``|`` to ``&``                  time_e1_sec_cfg
M79    gnl_time_shadow.sv    258    ``==`` to ``!=``                time_e1_refusals, time_e1_status
M80    gnl_time_shadow.sv    247    ``||`` to ``&&``                time_e1_refusals
M81    gnl_time_rec.sv       118    ``1'b0`` to ``1'b1``            time_e1_status
M82    gnl_loop.sv           234    ``==`` to ``!=``                loop_keep
M83    gnl_loop.sv           88     ``||`` to ``&&``                loop_keep
M84    gnl_loop_ucode.uasm   69     ``U_ADD`` to ``U_SUB``          loop_e1_track
M85    gnl_time_chan.sv      664    ``==`` to ``!=``                time_commit
M86    gnl_trk_dp.sv         302    ``==`` to ``!=``                trk_split
M87    gnl_trk.sv            376    ``&&`` to ``||``                trk_stale_upd
M88    gnl_trk_dp.sv         77     ``-`` to ``+``                  none, proved equivalent with a miter
=====  ====================  =====  ==============================  ============================================

M88 changes the second-last chip of E1 quarter 0 from 1,021 to 1,025. The
datapath reads that chip only for a boundary pair whose fraction after two
samples reaches two chips (f2 at or above 2^33), and that needs a code rate of
at least half a chip per sample. The code rate of an E1 channel, with a move,
must stay below half a chip per sample, and an assertion checks it (see the E1
replica in the tracking specification). So no legal stimulus tells the mutant
from the design, and no test can kill it. eqy cannot prove it either, because
its partitions take the channel state that the datapath reads as free (we
stopped a run after 15 minutes, with 966 of its 3,917 partitions proved).

We prove M88 instead with the miter in ``formal/mutant_dp``, which
``equivalent.txt`` names for the row. It holds gnl_trk_dp and the mutated copy
at full size (72 channels, EN_MPMON = 1, DUMP_CHIPS = 1,023), so the mutated
entry is the one the product uses, and both get the same inputs. The state
RAM's read data is cut, and both copies read the same free value. That stands
for the RAM because the two copies' write ports are asserted equal. The miter
assumes only the following.

* One reset at the start.
* An enabled channel has been written by an earlier live service, and a
  channel keeps its band. A start takes effect inside its service, a channel
  is issued again only after its write-back (Scheduler), and channels below
  NUM_L1_CH are the L1 channels.
* A start, CMT_NCO or update of an E1 channel carries a code rate below 2^31,
  with and without the move. This is the rate limit above, which the
  assertion a_e1_rate checks.
* A CMT_CFG carries the channel's own signal type, as the specification
  states and a_sig_fixed checks.
* The state read for a channel that has been written meets the same rate
  limit if the channel is E1. The miter asserts this on every state written
  and proves it in the same run (assume-guarantee).

It asserts that the two copies give the same outputs, each payload while its
valid is high (as gnl_trk reads them), and that they write the same state.
Lemmas on the epoch at S2 and on each pipeline stage let k-induction close at
depth 4 (smtbmc with yices). On one core the prove task took 77 CPU seconds
and a cover task 64, most of it in Yosys reading the two copies, and the
whole row took 190 s in ``run.py`` with its test. The cover shows that the assumptions still let
a started E1 channel, read back from its written state, reach the
second-last chip of quarter 0, split its pair and dump at the quarter's end
(all at step 15). ``equiv.py`` reports the row equivalent only when both
tasks pass, so ``make mutants`` and ``run.py`` count M88 as proved only then.
As a check that the miter can fail, we ran ``equiv.py`` in a copy of the
tree whose M88 row changed the quarter-0 last-chip entry instead
(``DUMP_CHIPS - 1`` to ``DUMP_CHIPS + 1``). Its induction failed on the epoch
at S2 and on two event outputs, and the row was reported not proved. We did
not get a trace from reset for that copy, because a bounded run from reset
was stopped at step 12 after more than ten minutes.

M50 and M53 sit in the C/A branch of the replica's edge and chip-select
logic, which an E1 channel never takes, so a C/A test is the one that can
catch them. Under either, all 18 E1 tests of the gnl_trk bench gave every E1
channel's dumps bit for bit, and the three that failed did so on their C/A
and L5 channels. M51 serves both signals. ``trk_e1_replica`` catches it on an
E1 channel too, in the partial dump after a start. That test plays an E1-B
and an E1-C channel on a noisy signal at code rates well off a quarter chip
per sample, so that every overlap comes up, at two spacings each (from
+-85/256 to +-13/256 and from +-29/256 to +-64/256 by a configuration
commit), and it checks every dump against the model and that each tap took
every replica rule of the tracking specification at every weight.

CI
--

``.ci/run`` runs ``make lint``, ``make elab``, ``make test``, ``make
coverage``, ``make formal`` and ``make mutants`` and prints one closing line
of passes and failures. A CI machine may have as few as two cores, so the
script sizes itself by ``nproc``. The proofs and the tests start together,
each writing its own log that is printed when the step ends, and lint and elab
run meanwhile. The logs are kept in ``build/ci`` (under ``BUILD_DIR`` when it
is set), so two runs on one machine keep their own. The proofs run one at a
time for every two cores, and at most three at a time. They keep normal
priority because they have time limits, and the tests run at nice 5. The
mutants start when the tests have ended, so that each mutant's build finds the
tests' build of the same testbench in the compiler cache, and ``make
coverage`` runs beside them. Two mutant rows run at a time on two or three
cores, and one for every two cores on more.

``dv/bin/run_tests.py`` runs the builds and the simulations in one pool of
``--jobs`` cores, by default every core that the process may run on. A build
counts as two cores (make runs two compile jobs), and a test line can claim
more with ``cores=``, as the statistics trials (3) and the tracking runs (2)
do for their parallel simulations. No task claims more cores than the pool
has, and a test's scripts get its cores as ``STATS_JOBS`` and ``TRACK_JOBS``,
so on two cores a trial runs two simulations at a time. Such a trial keeps
its cores busy only while its simulations run, and between them its scripts
generate stimulus and analyse results on one core. So one one-core test may
start beside a trial that holds several cores, even when that claims one core
more than the pool has. A test line with
``harness=NAME`` also needs the testbench built for test NAME and finds its
binary in ``HARNESS_SIM``. The tone, pulse and false-pulse trials search their
snapshots this way on the acquisition harness of ``stats_acq_detect`` rather
than on a second build of their own. A test starts as soon as its testbenches
are built, and whenever a core is free the task with the longest chain of work
behind it starts next, so the long trials and the full-size top-level builds
begin first. Every run writes the wall and CPU seconds of each build and test
to ``times.tsv`` in the build folder, and the next run takes its expected
times from there. In a fresh build folder they come from the ``cpu=`` field of
the long tests instead.

Builds compile through ccache where it is installed, so Verilator's runtime
library is compiled once for each set of flags (with counters, without, and at
-O2 with link-time optimization) rather than for each of the 50 builds.
Verilator runs from the repository root with the file lists named relative to
it. The generated C++ then names every source the same way in the tree and in
a mutant's copy, and a mutant's build compiles only the part that its fault
changed. The mutant run builds with coverage counters for the same reason, so
that its builds match those of ``make test``. In a trial with a warm cache the
mutant M01 built tb_fe in 7.9 CPU seconds, against 31.7 for the first build.

The fast-path C++ of every testbench but the trial harnesses is compiled at
-O1 instead of Verilator's default -Os. On the default top-level testbench this halved the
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

The trial harnesses (``tb_stats_fe``, ``tb_stats_acq`` and ``tb_track``)
run for minutes on a build of seconds, so their manifest lines carry
``opt=lto``, which builds them at -O2 with link-time optimization, the
simulator's runtime library included. Every assertion asks the runtime
library's assertion control whether it is enabled, on every clock, and in a
profile of one pulse trial of tb_stats_fe those calls took a third of the CPU
time. gcc can inline them only across the link. The table gives the
simulations alone, each run on the same inputs with both builds on the two
pinned cores of the loaded machine. The outputs (snapshots, search records and
tracking records) were identical.

==========================================  ============  ============
Simulation                                  -O1           -O2, LTO
==========================================  ============  ============
One pulse trial of tb_stats_fe              8.2 to 10.5   4.4 to 4.6
The 99 pulse trials of stats_acq_pulse      684           384
Five searches of tb_stats_acq               10.9          7.5
The 100 searches of stats_acq_pulse         210           133
A 60 ms stream of tb_track, six channels    14.1          11.2
==========================================  ============  ============

The figures are CPU seconds. -O1 with link-time optimization ran the pulse
trial in 7.8 s, and with small-function inlining added in 6.7 to 7.0 s. The
default top-level testbench, which 35 tests share, is built with link-time
optimization as well (``opt=lto``). It takes about 250 CPU seconds to build
against about 105 at -O1, and ``top_track_one`` simulated in 108 against 128
CPU seconds, with the same traces. The other top-level builds serve one or a
few tests each and stay at -O1, where the longer build would cancel the 15 to
20% it saves. On tb_loop ``loop_bn_30`` ran in 176 against 196 CPU seconds,
but that build is shared by over twenty short tests and by the mutants, whose
builds would redo the whole link instead of taking their objects from the
compiler cache. Three of the pull-in tests therefore have a second build of
their own, at -O2 with link-time optimization and without counters
(``counters=no opt=lto``), and the short tests and the mutants keep the
first. The seven 25 s statistics tests of tb_loop (``loop_bn_*``,
``loop_e1_bn_*`` and ``loop_e1_bump_main30``) run without counters on the
second simulator (``sim=second``), where ``loop_bn_30`` took 64 CPU seconds
and ``loop_e1_bn_45`` 74, against 145 and 167 on the optimized build.

A parameter that only sizes a testbench can become a plusarg, so that the
tests of a bench share one build. The gnl_det bench takes its core
millisecond from ``+CORE_MS`` (the testbench's tick generator reads it), so
``det_model_timeout`` runs on the bench's own build at 100 cycles per
millisecond. RTL parameters stay parameters. With the compiler cache warm from
the first build, the second build of the bench had cost 7 CPU seconds
(``det_model_timeout``, ``det_model_jobs`` and ``det_model_nc1`` run together
by ``dv/bin/run_tests.py`` built in 39 CPU seconds before and 32 after).

The gnl_time unit testbench (tb_time) is compiled at -O0. Verilator puts its
whole test sequence into one coroutine, and gcc took 636 CPU seconds for that
one file at -Os and had not finished after 384 at -O1. At -O0 the whole build
takes 73 to 86 CPU seconds, and its 20 tests took 34 to 39 in all.

The trials were left at their sizes. The detection, tone and pulse trials
run the 100 seeded trials that their targets name. The tracking targets of C/A
and E1 each pool twelve 300 ms runs from two streams of six channels, and each stream is one
simulation of the whole harness, so one stream of its eight channels would
give fewer than the ten runs needed. The 500 ms of tracking before each
measured window is needed too (see the tracking results). The crossing rate
uses two noise-only searches (261,888 cells) where one (130,944) would meet
the 100,000 cells. Both run at a non-coherent length of 1 ms, so the second
costs little.

The E1 loop tests that measure a statistic are sized by the bound in their
checks. ``loop_e1_bump_side35`` counts the up-steps of the move counter and
passes when the count lies in the binomial 99.9% interval at 0.997. On 1,000
locked blocks the lowest passing count is 990, and at an up-probability of
0.990 the counter's Markov chain is still short of the limit of 6 after ten
locked blocks in 0.9 runs in 10^4, which keeps the specification's escape
figure of 1 in 10^4. On 800 blocks the lowest passing count is 791 (0.989),
which gives 1.2 in 10^4, so the check would no longer hold that figure. Four
channels end a block every 5 ms between them, and in the earlier 10 s run
1,982 of 2,000 blocks were locked, so the test now runs 5.2 s (1,040 blocks).
That run counted 1,022 locked blocks, and it took 82 CPU seconds at a load
average of about 24, of which 71 were the simulation.

``loop_e1_falselock`` is sized by its budget of about 120 CPU seconds
rather than by its bound. The engine took 4.4 CPU ms per noise-only dump
against 0.18 for the model, so the engine plays 8,000 dumps, which it
matches bit for bit, and the model alone plays 400,000 more. A false lock
lasts several blocks, so the variance of the lock fraction is 4.9 times the
binomial one, while the false locks themselves come as a Poisson count. The
20,280 blocks hold the fraction within 35% and the count within 30% at
99.9%. Bounds of 25% would take 40,800 and 29,100 blocks
(``dv/bin/e1_loop_figures.py --noise-lock``), about twice the budget. The
bound still fails a lock that drops at the threshold itself (1.0% of blocks
in lock), and thresholds of 0.3 and 0.4, which put 4.5% and 0.76% of blocks
in lock in a floating-point run of the chain over 10^7 blocks.

``loop_e1_bump_main30`` keeps its 25 s (5,000 blocks). The highest passing
count there is 708, an up-probability of 0.142, at which the counter reaches
the limit after 83,000 locked blocks (28 minutes in lock) on average instead
of the specification's 175,000. So even the full run only bounds the
false-move interval at about half the stated hour, and a 12.5 s run would pass
a counter that moves after 61,000 blocks (20 minutes).

The E1 and C/A bandwidth tests (``loop_e1_bn_*`` and ``loop_bn_*``) keep
their 25 s as well. Their estimate rests on the variance of the code error,
whose samples are correlated over about 1/(2 Bn) seconds, so its relative
standard deviation is about 1/sqrt(2 Bn S) for S channel-seconds. Four
channels of 24 s after the settling second give S = 96 and 7.2% at 1.006 Hz,
and 400 simulated runs of a first-order loop of that bandwidth gave 7.7%. The
25% bound is then 3.2 standard deviations, and a correct loop fails it for
about one seed in 1,000. At 12 s per channel it would be 2.3 standard
deviations, or about one seed in 50.

Disk
~~~~

A CI run of the release 1.2 tree ran out of disk at the start of the mutant
step. Its build folder had grown to 19.5 GB by the end of a repeat run: every
top-level testbench build kept about 200 MB of precompiled headers and
objects, the top-level tests left sample files, ADC logs and traces of 20 to
600 MB each, and every mutant left its copy of the tree with its own build.
The test runner now removes a build's objects and precompiled headers once
the binary is linked (the compiler cache keeps them for a rebuild), ``make
test`` passes ``--tidy``, which removes every output over 1 MiB of a passed
test other than its logs and counters, and each mutant's copy is removed after
its run, its runner output kept as ``build/mutants/ID.log``. ``make
test-NAME`` keeps every output. ``.ci/run`` prints the free disk at its start
and the build folder's size at its end. The first CI run with these changes
ended with a build folder of 1.46 GB.

Timing
~~~~~~

The CPU time of the CI steps was cut once more, test by test, with every
output the same unless stated. The figures are CPU seconds on the loaded
8-core machine, where they vary by about 15% from run to run.

=================================  =========  =========  =====================================================
Part                               Before     After      What changed
=================================  =========  =========  =====================================================
Top-level tests (56)               6,795      6,144      the default top-level testbench at -O2 with
                                                         link-time optimization, sample files written a row at
                                                         a time, the DC model on plain integers
Nine top-level tests without       1,974      1,062      run on the second simulator (``sim=second``), and
counters                                                 three Verilator builds of about 100 to 250 less
Interference and tracking trials   2,729      2,119      four sample paths per harness run from binary ADC
                                                         files, L1 pairs every 12 cycles in the tracking
                                                         harness, the same records and figures
Loop statistics tests (7)          1,270      965        the loop testbench's monitor without queue temporaries,
                                                         the E1 slip test's model runs on arrays, then the 25 s
                                                         tests on the second simulator (64 to 74 CPU s each)
Mutants (66 rows)                  about      1,276      each row's tests one at a time, cheapest first, up to
                                   1,900                 the first kill
Proofs (seven tasks)               439        281        Bitwuzla or Yices without unrolling (formal plan)
22 counted top-level tests         2,149      699        run on the second simulator without counters, and the
                                                         build of ``top_acq_cap_timeout`` no longer needed, with
                                                         the same coverage figures (light load, see below)
=================================  =========  =========  =====================================================

One run of ``.ci/run`` on a fresh clone of the final tree before the last
change to ``top_e1_move_split``, pinned with ``taskset -c 2-5`` to four cores
of the 8-core machine while other work ran on the other four, passed 315
checks with none failing in 3,518 s: lint and elab, 245 tests with the two
listed known failures (2,969 s for the test step, 8,697 CPU seconds in the
tests and 1,923 in 55 builds), coverage (lines 98.1%, branches 90.1%, 26 of
26 cover points), 21 proofs (845 CPU seconds) and 66 mutant rows (548 s).
Against the CI run of the release tree on the same machine the tests and
builds took 10,620 CPU seconds instead of 14,352. The branch figure led to
the change that counts ``top_e1_move_split`` again (see Coverage), which adds
about 300 CPU seconds with its build, and ``make coverage`` gave 96.2% with
that test's database added to the same run.

The same tree ran ``.ci/run`` on a fresh clone pinned with ``taskset -c 0,1``
to two cores of the 8-core machine, beside the four-core run and other work
on the other six cores. It passed 315 checks with none failing in 6,968 s
(116 minutes): the test step took 5,896 s (8,575 CPU seconds in the tests and
1,924 in the builds), the 21 proofs 1,209 s beside it (858 CPU seconds),
and coverage and the mutants (1,072 s) came after it, with a build folder of
1.46 GB at the end. So on two cores CI stays within the two-hour limit by
only about four minutes, counting ``top_e1_move_split`` again takes about two
and a half of them, and the 90-minute budget is missed by 26 minutes (about 28 with that test). The largest
items left were the counted top-level tests on Verilator (``top_acq_cap_timeout``
alone took 484 CPU seconds there against 62 on the second simulator) and the
interference trials.

Since that run, 22 counted top-level tests run on the second simulator
without counters (see Coverage). We measured them on the 8-core machine at a
load average of about 4 to 8, lighter than that of the runs above, with
``dv/bin/run_tests.py --coverage --jobs 3`` on Verilator and the same runner
with the second simulator's command. The 22 took 2,086 CPU seconds in
Verilator with their counters and 699 on the second simulator, and the build
of ``top_acq_cap_timeout``'s own testbench (63 CPU seconds) is no longer made,
so a CI run saves about 1,450 CPU seconds at that load. The second simulator
runs a test on several threads, and pinned to one core ``top_acq_bitflip``
took 15.7 CPU seconds there against 22.5 unpinned, so the figure for the second
simulator is on the high side for a two-core machine. On two cores the test
step keeps both cores busy (10,499 CPU seconds of tests and builds and 858 of
proofs in 5,896 s), so the cut is worth about half its CPU time in wall time,
12 minutes at the measured load. The same tests took 1.5 to 1.8 times as long
in the loaded runs (their ``cpu=`` fields summed to 3,111 CPU seconds, and
``top_acq_cap_timeout`` took 484 in the two-core run against 274 here), which
puts the cut at about 18 to 21 minutes of two-core wall time there.

``make mutants`` ran one row at a time on two cores. Once the compiler cache
holds the tests' builds, a row's build is mostly single-threaded (Verilator
itself, one changed file and the link), and its tests take one core, so one
core was often idle. Pinned to two cores of the 8-core machine at the same
load, with the same compiler cache copied for each run, ``dv/mutants/run.py``
took 716 s with one row at a time and 416 s with two, with the same 62 kills,
M06 and M88 equivalent and M14 and M21 waived. So two rows at a time on two
cores save about 5 minutes of the mutant step. With both cuts the projected
two-core run is about 23 to 26 minutes shorter than the 116 minutes above,
before the new tests since then.

With both cuts and the tests of release 1.4, ``.ci/run`` ran on a fresh
clone of commit 4782243 pinned with ``taskset -c 0,1`` to two cores of the
8-core machine, while layouts, synthesis and the gate-level search ran on the
other six. It passed 337 checks with none failing in 3,967 s (66 minutes):
269 tests with the two listed known failures in a test step of 3,527 s
(4,756 CPU seconds in the tests), coverage (lines 98.4%, branches 97.2%, 26
of 26 cover points), 24 proofs in 736 s beside the tests (496 CPU seconds)
and 66 mutant rows in 440 s, with a build folder of 1.6 GB at the end. The
release 1.3 tree (commit 9f0df80) took 3,767 s on two cores and 2,105 s on
four. So on two cores CI keeps within the 90-minute budget, by 24 minutes on
this machine.

Earlier measurements
~~~~~~~~~~~~~~~~~~~~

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

One run of ``.ci/run`` on a fresh clone of release 1.1, pinned to two cores
of the quiet 8-core machine, passed in 5,056 s. Its test step took 4,843 s and
9,629 CPU seconds for 186 tests and 51 builds, the proofs ran beside it for
808 s and the mutants took 213 s after it. Both cores were busy through the
test step, so its time follows the CPU seconds of the tests and builds.

The changes since then were measured test by test with ``make
test-NAME`` (``dv/bin/run_tests.py`` with the same options), pinned with
``taskset -c 0,1`` on the same machine while other work loaded every core,
the two pinned ones included (load average 6 to 18). Each earlier figure was
measured the same way on the same day at the commit before the changes. The
figures are the CPU seconds of the test, its generator and check included.

======================  ======  =====  ===================================================
Test                    Before  After  Same outcome
======================  ======  =====  ===================================================
stats_acq_pulse         996     622    all 100 snapshots and search records identical,
                                       100 of 100 detected
stats_acq_tone          1,065   615    all 100 snapshots and search records identical,
                                       99 of 100 detected
stats_acq_detect        224     160    all 100 search records identical,
                                       100 of 100 detected
stats_acq_false_pulse   75      32     0 of 8 noise peaks verified, steady cells 22 to 30
track_30dbhz            336     257    both streams' records identical, RMS code error
                                       0.0467 chip, no slip, 1.16 x textbook
======================  ======  =====  ===================================================

The earlier figure of stats_acq_false_pulse is its ``cpu=`` field, and the
later one was measured with the shared harness build. The pulse figure after
still includes a build of the acquisition harness of its own (36 CPU
seconds), which the tone, pulse and false-pulse trials now take from the
build of ``stats_acq_detect``. At -O2 with link-time optimization the
acquisition harness took 36 CPU seconds to build against 24 at -O1, the
front-end harness 16 against 15 and the tracking harness 51 against 38.

Taken together, with ``track_30dbhz_fll`` counted at the saving of
``track_30dbhz`` because it runs the same harness for as long (it was not run
again), these rows take about 1,100 CPU seconds out of the test step: 1,120
from the tests and the second acquisition harness build, less 26 for the
slower builds. On two cores the 4,843 s of that step would then come to about
4,290 s, and the run to about 4,500 s (75 minutes) with the mutants after it.
This is an estimate from CPU seconds measured on a loaded machine, not a
two-core run of these changes, and it is above the 55 to 60 minutes that
would leave room for later features within 90.

The Galileo E1 work adds 29 tests and four testbench builds (the top level
with three L1 channels, the loop engine at 48 and 24 channels, the code
generator at 72 channels and gnl_time without the monitor taps). We ran the
E1 tests with ``dv/bin/run_tests.py`` as ``make test`` runs it, two jobs
pinned to six cores with ``taskset -c 2-7``, while other work kept the 8-core
machine at a load average of about 24. CPU seconds under that load came out
1.4 to 2 times the ``cpu=`` figures, which were measured at a load of about
15 (``loop_e1_bn_30`` 400 against 292, ``loop_e1_bn_35`` 366 against 180, ``loop_e1_bump_main30`` 399 against
272, ``top_full_load_e1`` 251 against 180). The run was stopped during the
analysis of ``track_e1_30dbhz`` to leave time for the comparisons below, so
the rows marked as not run keep their earlier figures.

=========================  =================  ============
Test                       CPU s, load 24     ``cpu=``
=========================  =================  ============
top_track_e1               1,008              400
track_e1_30dbhz            more than 915      290
loop_e1_bn_30              400                292
loop_e1_bump_main30        399                272
loop_e1_bn_35              366                180
loop_e1_bn_45              354                182
top_full_load_e1           251                180
top_e1_handoff             188                120
loop_e1_bump_side35        82 (5.2 s)         76 (10 s)
top_full_load_e1_l1only    not run            90
19 short unit tests        not run            about 300
=========================  =================  ============

Two tests cost far more than their ``cpu=`` fields. ``top_track_e1``
simulates about 18.8 million cycles of the top level (see below), and 875
of its 1,008 CPU seconds were the simulation. ``track_e1_30dbhz`` ran its two streams in 345
CPU seconds, and its Python analysis took over 570 more, most of it on one
core after the streams had ended (the 480 bit-exact model runs of 800 ms and
the sample-grid bias). Scaled to the
``cpu=`` level (by 0.7), the E1 tests come to about 3,000 CPU seconds and
their builds to about 280, which adds about 1,650 s to a two-core run. The
16 E1 mutant rows add to the mutant step, which took 213 s for 30 rows on
two cores, and we first counted about 200 s for them. The whole table of 66
rows (M82 to M88 included) was then run with ``make mutants JOBS=4``, two rows
at a time, pinned to three cores of the 8-core machine at a load average of
20 to 25. It took 1,616 s and 1,974 CPU seconds, of which its 66 builds took
1,343 and its 134 test runs 554. Every row that changes a large module
recompiles it (a tb_loop row takes about 30 CPU seconds to build), so the
builds dominate. The builds of tb_loop, tb_trk and tb_time were in the
compiler cache before the run and the others were not, whereas ``make test``
leaves them all there in CI. On two cores the step comes to about 1,000 s,
about 580 s more than the 413 s (213 and 200) in the estimate below.

The second round of cuts and what each saved:

======================================  ==========================================================
Cut                                     Measured
======================================  ==========================================================
Full-size top-level tests without       ``top_full_load_e1`` simulated in 99 CPU s against 138
counters (``counters=no``)              with counters. That build also had the runtime library
                                        at -O3, worth about 2% (below). Over the eight tests
                                        (about 580 CPU s of simulation at the ``cpu=`` level) the
                                        counters cost about 150 CPU s. The build without counters
                                        took 112 CPU s, and the one with counters was not timed.
One build of ``gnl_tb_result``          one small build less, not timed
``loop_e1_bump_side35`` at 5.2 s        about 36 CPU s at the ``cpu=`` level (76 to 40)
One one-core test beside a trial        The pinned two-core run of the release that was under way
                                        left one core idle for 391 core-seconds inside
                                        ``track_30dbhz``, ``track_30dbhz_fll`` and
                                        ``stats_acq_detect`` (twice the wall time less the CPU
                                        time), and ``track_e1_30dbhz`` adds most of its 570 CPU s
                                        of analysis. Up to about 670 core-seconds at the ``cpu=``
                                        level can now be used by other tests.
Runtime library at -O3                  ``top_e1_handoff`` simulated in 169 CPU s against 172 at
                                        -Os, which is within the noise, so the library stays at -Os
======================================  ==========================================================

The E1 loop statistics tests other than ``loop_e1_bump_side35`` keep their
lengths (see the sizing above). The proofs were not changed. On this branch
``meas_epoch_trk_cover``, the longest proof of the release run, took 227 CPU
s against 219 there.

Taken together, the run estimated above at about 4,500 s comes to about 6,350
s with the E1 tests, their builds and mutants, and the cuts take about 430 s
of it (75 from the counters, 18 from the shorter test, 335 from the idle
cores). That gives about 5,900 s (98 minutes) on two cores, or about 5,600 s
(93 minutes) if ``top_track_e1`` and ``track_e1_30dbhz`` cost what their
``cpu=`` fields say. The measured mutant step raises these to about 6,500 s
(108 minutes) and 6,200 s (103 minutes). This is an estimate from CPU seconds measured on a
loaded machine, not a two-core run of these changes, and it stays an
estimate until the pinned two-core run of the merged result is taken. It is
above the 90-minute budget and below the two-hour limit. The largest items
left are the analysis of ``track_e1_30dbhz``, whose model runs only print
figures and are not part of its verdict, and the simulation of
``top_track_e1``.

The third round of cuts removes work that decides nothing and the coverage
counters of long runs that add no coverage. Each test was run with
``dv/bin/run_tests.py --coverage --plain-dir dv/stats --plain-dir
dv/track`` (as ``make test-NAME`` runs it), pinned with ``taskset -c 0,1``
while other work kept the 8-core machine at a load average of 17 to 26, and
the runs before and after a change were made within the same hour. The
figures are CPU seconds of the test, its generator and check included.

=====================  =======  =====  ================================================
Test                   Before   After  Same outcome
=====================  =======  =====  ================================================
track_e1_30dbhz        729      443    the same run lines and verdict (1 carrier slip,
                                       RMS code error 0.0179 chip, 0.87 x textbook,
                                       no wrong secondary chip), a known failure
loop_bn_30             418      274    1.084 Hz, bit for bit with the model
loop_e1_bn_30          479      309    1.038 Hz, RMS code error 0.0181 chip, no move
loop_bn_35             not run  244    1.155 Hz
loop_bn_45             not run  255    1.029 Hz
loop_e1_bn_35          not run  276    1.003 Hz, RMS code error 0.0069 chip, no move
loop_e1_bn_45          not run  299    0.991 Hz, RMS code error 0.0016 chip, no move
loop_e1_bump_main30    not run  291    635 of 4,983 locked blocks up, 0.127
loop_pullin_35_100     104      68     the same run lines, 20 of 20 locked in time
loop_pullin_33_242     127      83     the same run lines, 20 of 20 locked in time
loop_pullin_33_100     130      81     the same run lines, 20 of 20 locked in time
=====================  =======  =====  ================================================

``track_e1_30dbhz`` no longer runs the 480 bit-exact loop model runs and
the sample-grid bias in its check, because they only printed figures.
``make track-e1-figures`` runs the test and prints them from its streams.
The 25 s bandwidth draw on the model stays, because the jitter limit is
computed from its bandwidth, and it still runs while the streams do.

The seven 25 s statistics tests of tb_loop (``loop_bn_*``, ``loop_e1_bn_*``
and ``loop_e1_bump_main30``) now run on a build of their own at -O2 with
link-time optimization and without counters. The simulation was 92% of
``loop_bn_30`` (385 of 418 CPU seconds) and fell to 231, and the new build
took 66 CPU seconds. Their lengths and bounds are those given above. The
five tests not run before the change gave the figures that the loop results
record for them, which were measured with counters. To see that no coverage
is lost, the line and branch points that ``loop_bn_30`` and
``loop_e1_bn_30`` reached with counters were compared with those of the 25
other tb_loop tests that keep theirs (all but the pull-in, outage and E1
slip tests). Each of the 1,179 points that the two reached was reached by
the short tests too. tb_loop has no cover points. The other five tests were
not compared. They play the scenarios of these two at other C/N0
(bandwidth) or that of ``loop_e1_bump_side35``, which keeps its counters
(move counter).

Three of the four pull-in tests moved to that build as well. With counters,
the four pull-in tests and ``loop_outage_35`` took 554 CPU seconds and
reached seven RTL lines and branches that the 25 short tests did not (in
gnl_loop and its micro-operation decoder). ``loop_pullin_35_242`` reaches
all of them but one, which ``loop_outage_35`` reaches, so these two keep
their counters. Each of the 1,117 points that the other three reached was
reached by the 27 tb_loop tests that keep counters.

``top_track_e1`` was not changed and not run in this round. Its run ends
when the sample file does, 6,246,300 samples at SAMPLE_DIV = 3 (the fastest
the testbench takes), which by the generator's arithmetic is about 18.8
million core cycles. Its ``+MAX_CYCLES`` of 24 million is the watchdog. The
loop specification puts the E1-C secondary sync 128 to 144 ms after the
first full dump, and the check needs a measurement epoch with the secondary
chip known. Epochs fall every 10 ms from 12 ms, so the last one inside the
150 ms run is at 142 ms. A run of 144 ms would still hold it and save 4%,
with no margin left for the sync, so we kept 150 ms. The test's ``cpu=``
field now gives 700, the 1,008 CPU seconds measured at a load of 24 scaled
by 0.7 as above.

Scaled by 0.7 as above, the E1 tracking cut takes out about 200 CPU
seconds. The loop builds take out 35% of the 1,834 CPU seconds of the ten
loop tests' former
``cpu=`` fields, about 640, less about 45 for the new build. Together that
is about 800 CPU seconds, or 400 s on two cores, and the ``cpu=`` fields of
the eleven tests were lowered by the measured ratios. The run estimated
above at about 5,900 s then comes to about 5,500 s (92 minutes). This is an
estimate from CPU seconds measured on a loaded machine, not a two-core run,
and it is still above the aim of 4,800 s. The largest items left are
``top_track_e1`` (about 700 CPU seconds, of which the counters take about a
quarter, but it would need its coverage compared before it loses them), the
tone and pulse trials (about 620 each, sized by their 100 trials) and the
proofs, which hold one core of two for 800 to 1,100 s.

The pinned two-core run of the release was taken on a fresh clone of commit
312db7a, whose tests, builds and proofs are those of the release (later
commits change the loop multiplier's adder, which is proved equal to the old
one, the mutant flow's proof of M88 and the sharing of test code, and they
were run on all eight cores instead, see below). It ran as CI runs it, with
an empty ``HOME`` and no standard input, pinned with ``taskset -c 0,1`` at
nice -10, while other work ran on the six other cores (load average 1 to
12). Every other process was kept off cores 0 and 1. lint and elab passed in
4 minutes, the 21 proofs passed in 1,251 CPU seconds beside the tests, and
the tests ran at about 1.1 to 2 times their ``cpu=`` fields (for example
``stats_acq_pulse`` 904 CPU seconds, ``stats_acq_tone`` 922,
``top_track_e1`` 987 and ``top_acq_cap_timeout`` 571). After 165 minutes
the run had passed 95 of the 245 tests, none failing, which hold 93%
of the CPU seconds that the ``cpu=`` fields give, and it was stopped there
to land the release. At the rate of its last ten minutes the test step would have
ended after about 210 minutes, and coverage and the mutants (about 1,000 s
on two cores) would have come after it. So on two cores of this machine
``.ci/run`` takes well over the 90-minute budget and over the two-hour
limit. The cuts of the two rounds above were not enough, and the two-core
time was then listed as a known issue.

The release tree (commit 998789d) also ran ``make test`` with six jobs on
the same machine beside the pinned run: 245 tests, 243 passed and the two
listed known failures, in 61 minutes and 15,604 CPU seconds, and ``make
coverage`` on its counters gave lines 98.1%, branches 96.2% and 26 of 26
cover points. The sharing of test code that came after it was run test by
test (every test that uses a changed file, ``top_track_e1`` included), with
the same outputs as before.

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

On release 1.2 ``make test-sim2`` (JOBS = 2, pinned to two cores of the
loaded 8-core machine) was stopped after 46 minutes for CI time, on the
tree before the missed-dump step of the loop engine. The 27 tests that had
ended all passed: both seeding tests of ``dv/top/long`` (``top_track_seed``
in 742 and ``top_track_seed_defaults`` in 654 CPU seconds, against over 3,000
each in Verilator), 18 other top-level tests and the seven 25 s loop
statistics tests. The second simulator ran every one of them in a half to a
sixth of Verilator's CPU time. The other tests of the target were not run on
this release. On the final tree the nine top-level lines that ``make test``
runs on the second simulator, and ``loop_e1_bn_45``, passed there again
before the CI runs below. The 22 counted top-level tests that moved there
later (see Coverage) passed there too, each run once by the test runner with
the second simulator's command.

Open cases
----------

The tests listed in ``dv/known_failures.txt`` fail and stay in the suite,
each with its reason there and a line in the README's known issues:
``track_dll_pullin`` (the loop design, the model agrees) and
``track_e1_30dbhz`` (one carrier slip in 12 runs).

The reset tests check what the interface specification states for a reset
of one domain, including a sample reset that meets a core reset's FIFO
handshake, the bound on the samples a restart loses, and which captures a
restart aborts. A capture started in the last 16 core cycles before the first
pop after a reset may start after the restart pulse, which the trace does not
show, so ``top_reset_stall_sample`` accepts either outcome for such a capture.

Level loops that run (rather than frozen steps) are checked only in the decimator's
unit tests, because the moment a released loop starts is not visible at the
top level.
