Tracking engine (gnl_trk)
=========================

gnl_trk runs every tracking channel through one correlator datapath. Each
service takes one channel and one pair of samples of that channel's band, so
the datapath handles two sample-channels per cycle. A service reads the
channel's state from a 1R1W RAM, steps the carrier and code NCOs over the two
samples, wipes off the carrier, correlates both samples against seven code
taps and writes the state back. At every dump boundary (the code epoch, where
the code wraps at its length, and on an E1 channel also every 1,023 chips)
the seven tap sums go to gnl_loop as a dump, and any rates waiting in the
channel's pending configuration take over.

Channels 0 to NUM_L1_CH-1 are L1 channels and take L1 pairs. Channels
NUM_L1_CH to NUM_L1_CH+NUM_L5_CH-1 are L5 channels and take L5 pairs. With
EN_L5 = 0 there are no L5 channels and L5 pairs are ignored. An L1 channel
tracks GPS C/A or, with EN_MPMON = 1, Galileo E1-B or E1-C, as its start
sets it. We call an L1 channel an E1 channel when EN_MPMON = 1 and its
``cfg.sig`` is SIG_E1B or SIG_E1C. Every other channel is a C/A channel here,
whatever its ``sig`` holds, and reports SIG_CA in its dumps and measurement
records (gnl_time never sends such a combination).

Ports
-----

=====================  =====  ==================================================
Port                   Dir    Meaning
=====================  =====  ==================================================
i_l1_pair_valid        in     One L1 pair, i_l1_pair_sc = 20n for pair n
i_l1_pair, _sc         in     s0 is the earlier sample
i_l5_pair_valid        in     One L5 pair, i_l5_pair_sc = 4n
i_l5_pair, _sc         in
i_cmt_valid, i_cmt     in     Host commit from gnl_time (trk_cmt_t)
o_cmt_ready            out    High when a commit can be taken
o_cmt_done_valid       out    One-cycle pulse when a commit has completed
o_cmt_done_ch, _gen    out    Its channel and the commit's generation
i_upd_valid, i_upd     in     Loop update from gnl_loop (nco_upd_t)
o_upd_ready            out    High when an update can be taken
o_chip_req             out    Chip request to gnl_code
i_chip_valid, i_chips  in     The two chips, CHIP_LAT cycles after the request
o_dump_valid, o_dump   out    Dump to gnl_loop (dump_t), held until i_dump_ready
i_dump_ready           in
i_meas_arm, i_meas_sc  in     Measurement epoch request
o_meas_valid, o_meas   out    One measurement record (meas_t) per cycle, no stall
o_meas_done            out    Pulse when every channel of the epoch has written
o_meas_abandon         out    High with o_meas_done when the epoch was abandoned
o_overrun[band]        out    Pulse when a pair was refused because its ring was full
o_late_upd             out    Pulse when a loop update arrived after its epoch
o_dump_drop            out    Pulse when a dump was lost because the FIFO was full
o_ch_enabled           out    One bit per channel
i_sec_len              in     E1-C secondary code length (``E1_SEC_LEN``), 0 to 32
=====================  =====  ==================================================

Samples
-------

A sample component (3-bit sign and magnitude) has the value
``(sign ? -1 : 1) * (2 * mag + 1)``, and both components are 0 when the
sample's blank flag is set. We number the samples of a channel's band in
order. The first sample of L1 pair n is at SC = 20n and the second at 20n+10.
For L5 pair n they are at 4n and 4n+2. We call the distance between the two
samples of a pair the half-pair step H (10 for L1, 2 for L5).

Scheduler
---------

Each band has a ring of RING_DEPTH = 4 pairs. A landing pair is appended to a
queue of passes in arrival order (L1 first when both bands land in the same
cycle). If its band already holds four pairs that have not finished issuing,
the pair is refused and o_overrun pulses for that band one cycle later. A
refused pair is not served by any channel.

The scheduler runs one pass at a time. When a pass starts, its channel mask
is the set of channels of the pass's band that are enabled or have a start
commit pending. Each cycle the lowest channel in the mask whose previous
service has left the pipeline is issued and removed from the mask, and the
pass ends with its last issue. A pass with an empty mask takes one cycle.
Because enable, start and disable all take effect inside a service, every
enabled channel is served exactly once for every accepted pair of its band,
in pair order. A concurrent assertion checks that every channel of a pass's
mask is issued exactly once.

A channel is written back 10 cycles after it is issued and can be issued
again in the 11th cycle. At the product rate a full load of 48 L1 and 24 L5
channels needs 168 services per 240 cycles, plus one cycle per pass to load
its mask (174 cycles). Only the product rate is sized for the full load. At
faster test rates the L5 passes that queue behind an L1 pass issue each
channel at most every 11 cycles, so a load can overrun. For example, 24 L1
and 2 L5 channels at an input sample every third core cycle overrun the L5
ring, where L5 pairs land every 12 cycles.

Carrier NCO and wipe-off
------------------------

The carrier phase θ is 32 bits in cycles times 2^32 and wraps. The carrier
rate is a signed 32-bit number of cycles per sample times 2^32. Sample s1 has
the phase θ0 + rate, and the next pair starts at θ0 + 2 * rate (with the rate
change described under epochs). The 32-bit count carr_cycles gains the signed
number of times the phase wrapped, so ``carr_cycles * 2^32 + θ`` is the
unwrapped phase.

The table is indexed by the top six bits of the phase, k = θ >> 26:

* ``COS[k] = round(7.5 * cos(2 * pi * (k + 0.5) / 64))``
* ``SIN[k] = COS[(k - 16) mod 64]``

No entry is a tie for rounding and every value lies in -7 to 7. With the
sample values i and q the wiped components are

* ``I' = i * COS[k] + q * SIN[k]``
* ``Q' = q * COS[k] - i * SIN[k]``

which is a multiplication by exp(-j θ). ``|I'|`` and ``|Q'|`` never exceed 77.

Code NCO
--------

The code phase is an integer chip code_chip (0 to code_len-1) and a 32-bit
fraction code_frac. The code rate is unsigned 32-bit chips per sample times
2^32, so it is below one chip per sample. The phase belongs to the start of a
sample's interval, and the sample covers the code from its phase to its phase
plus the rate. The rate that steps the phase is the applied rate, or over a
moved interval the applied rate plus or minus JUMP_RATE (see Half-chip
moves). With f0 the fraction at s0 and r that rate we form the sums

* ``f1 = f0 + r`` (33 bits, the phase of s1 relative to the chip of s0)
* ``f2 = f0 + 2 * r`` (34 bits)
* ``f2n = f0 + r + rn`` (34 bits, rn is the candidate new rate below, with
  the move of the interval that opens, if any)

All tap positions below are relative to c, the integer chip of s0.

Code epochs
-----------

An epoch is the step at which code_chip wraps from code_len-1 to 0. With L =
code_len there are two cases in a pair.

* Split: ``f1 >= 2^32`` and c = L-1. s0 is the last sample of the period and
  s1 the first of the next.
* Boundary: not split, and either c = L-1 with ``f2 >= 2^32`` or c = L-2 with
  ``f2 >= 2^33``. s1 is the last sample of the period and the first sample of
  the next pair is the first of the next period.

code_len must be at least 3. The step across the epoch always uses the old
rates. The new rates (below) apply from the first sample after the epoch. In a
split pair the state after the pair therefore holds f2n, the carrier phase
``θ0 + rate + rate_new`` and the new rates, and in a boundary pair it holds
f2, ``θ0 + 2 * rate`` and the new rates. The prompt chip advances by
``adv = f2n >> 32`` in a split pair and ``f2 >> 32`` otherwise, and
``code_chip = c + adv``, less L when that reaches L.

Dump boundaries
---------------

A channel dumps at every dump boundary. On C/A and L5 channels that is the
code epoch. An E1 channel (code_len 4,092) also has a boundary where the
prompt chip reaches 1,023, 2,046 and 3,069, so it dumps every 1,023 chips.
Everything this page says of an epoch holds at every dump boundary: the split
and boundary cases, the dump, the commits and updates that apply,
``ms_count`` and the owed-dump count. Only a code epoch wraps code_chip to 0.

The channel keeps its quarter ``q`` (0 to 3). The next boundary lies at chip
B, which is 1,023(q + 1) for q = 0, 1 and 2 of an E1 channel and code_len
otherwise, and the split and boundary cases of Code epochs are tested with
``c = B - 1`` and ``c = B - 2`` in place of L - 1 and L - 2. At every
boundary q steps to q + 1 on an E1 channel, and to 0 from 3 or on any other
channel. With code_len 4,092 the boundary of quarter 3 is the code epoch, and
quarter q covers chips 1,023q to 1,023q + 1,022. A dump's quarter index is
the q of the interval its sums cover, so it is 0 on C/A and L5 channels. A
start puts the channel at chip 0 with q = 0, so its first, partial dump has
quarter 0. For example, an E1 channel at chip 1,022 with fraction 0.9 and a
quarter-chip rate splits its pair, dumps with quarter 0 and continues at chip
1,023 in quarter 1. gnl_time sets code_len to 4,092 on every E1 channel, and
another length follows the same rules. The quarter length of 1,023 chips is
the datapath's parameter DUMP_CHIPS, which only the formal proof changes (to
8, with 31-chip codes). It must be at least 3.

For the secondary code of an E1-C channel we count code periods in
``sec_count`` (0 to 31). It is 0 after a start and steps at every boundary of
quarter 3 (the code epoch), to ``sec_count + 1``, or to 0 when that is at or
above i_sec_len, so it stays 0 when i_sec_len is 0 or 1. It is 0 on every
other channel. i_sec_len does not change while an E1-C channel is enabled,
because gnl_time refuses the write.

Chip window and the chip service
--------------------------------

The state holds four chips, w[0..3] = chips c-1 to c+2, each with a valid bit.
gnl_code keeps its own pointer per channel. A request with ``advance = a``
returns the chip at the pointer in i_chips[0] and the next one in i_chips[1]
exactly CHIP_LAT (3) cycles later, then moves the pointer by a, and
``restart`` puts the pointer back to chip 0 first. Our pointer runs
``debt`` chips behind c+3. After a start debt is 3, and in steady state it is
0.

Every service requests ``fetch = min(2, debt + adv)``. The returned chips are
placed into an extended window of six positions E[0..5] (chips c-1 to c+4).
E[0..3] come from w, E[4..5] start invalid, and the first ``fetch`` returned
chips go to positions 4-debt and 5-debt, marked valid. After the pair the
window is E[adv..adv+3] and debt becomes ``debt + adv - fetch``. The
datapath indexes E with 3-bit positions, so it also holds E[6] and E[7] as
invalid zero chips, and a position past E[5] reads an invalid chip. A start
requests with restart set and finds w all invalid, so the start pair only
sees chips 0 and 1, and the window fills within a few pairs. Only the first,
partial dump is affected.

Taps and chip weights
---------------------

Each of the seven taps has an offset tap_off[t] (signed, 1/256 chip, relative
to prompt), clamped to -256..256. Taps 2, 3 and 4 are early, prompt and late.
A tap reads the code at the prompt phase plus its offset, so a positive offset
is early (ahead of prompt) and a negative one is late.
Taps 0, 1, 5 and 6 serve the multipath monitor and are always zero with
EN_MPMON = 0.

A tap's interval for a sample starts at the sample's phase plus the offset.
For s0 that start is f0 and the end is f1. For s1 the start is f1 and the end
is g1, which is f2n in a split pair and f2 otherwise. With F the start or end,
its position is ``P(F) = (F >> 24) + off`` (an integer in 1/256 chip), and the
chip index is ``P >> 8`` (floor). For each sample

* ``k = (P(start) >> 8) + 1`` selects chips a = E[k] and b = E[k+1],
* an edge lies inside the interval when ``P(end) >> 8 != P(start) >> 8``,
* the overlap is ``x = ((P(end) mod 256) << 24) | (end mod 2^24)``, the part
  of the interval past the edge, in 2^-32 chip.

The weight of chip b is x divided by the rate of the sample, which is r for
s0 and, for s1, rn in a split pair and r otherwise. Over a moved interval we
take the reciprocal of the applied rate, without JUMP_RATE, which changes the
weight by less than 0.1%. We keep a normalized
reciprocal of every code rate so that no divide is needed per sample. For a
rate R above zero, ``e`` is its number of leading zeros (0 to 31),
``top = ((R << e) mod 2^32) >> 16`` and ``rec = floor((2^31 - 1) / top)``, a
16-bit value. R = 0 gives e = 0 and rec = 0. The weight in 1/32 of the sample
is then

* ``xt = ((x << e) mod 2^32) >> 16``
* ``m = min(32, (xt * rec + 2^25) >> 26)`` when an edge lies inside, else 0.

The chip factor h (in 1/16) is 16 when m = 0 or a = b, and 16 - m when the
chips differ. It is 0 when a is invalid, or m > 0 and b is invalid. A chip
bit 1 stands for -1, so the factor is -h when a = 1 and h otherwise. The tap
contribution of a sample is ``I' * factor`` and ``Q' * factor`` (at most
1,232 in magnitude).

As an example, an L1 channel at zero Doppler has r = 2^30 (a quarter chip per
sample, e = 1, rec = 65535). A prompt sample starting at chip fraction 0.875
has its edge 0.125 chip in, so x = 2^29, xt = 16384, m = 16 and h = 0 if the
two chips differ. Without the weights, early minus late would stay at zero
over a range of code phases and the DLL would wander.

E1 replica
~~~~~~~~~~

On an E1 channel every tap correlates with the BOC(1,1) replica, the chip
times a square subcarrier of one cycle per chip that is +1 on the first half
of the chip and -1 on the second (sine phase). We form it at half-chip
resolution from the tap's position P, whose half-chip index is ``P >> 7``.
The replica over half-chip j is chip ``j >> 1``, negated when j is odd. A
subcarrier edge at mid-chip is weighted exactly as a chip edge between
differing chips. Because a sample spans about a quarter chip, at most one edge
of either kind lies inside a sample for any tap. The code rate of an E1
channel, with a move, must therefore stay below half a chip per sample
(2^31), and an assertion checks it. For each sample, with k as above and
replica bits in which 1 stands for -1:

* ``h0 = (P(start) >> 7) mod 2`` is 1 when the sample starts on the second
  half of its chip,
* an edge lies inside when ``P(end) >> 7 != P(start) >> 7``,
* the overlap is ``x = ((P(end) mod 128) << 24) | (end mod 2^24)``,
* the first replica bit is ``a = E[k] XOR h0``,
* the second is ``b = E[k] XOR 1`` when h0 = 0 (a mid-chip edge) and
  ``b = E[k+1]`` when h0 = 1 (a chip edge).

m follows from x as for C/A, and h and the factor follow from a and b as for
C/A. The chip that b is taken from, E[k] or E[k+1], is the one whose valid
bit counts for b. So a mid-chip edge is always weighted, and a chip edge is
weighted when the two chips are equal.

For example, at r = 2^30 a prompt sample from chip fraction 0.375 to 0.625
has P(start) = 96 and P(end) = 160, so the mid-chip edge lies inside, x =
2^29, m = 16 and h = 0. A sample from 0.875 to 1.125 over two +1 chips has
h0 = 1, a = 1 and b = 0, so h = 0 again, and over a +1 chip followed by a -1
chip a and b are both 1 and the factor is -16.

On E1, taps 2, 3 and 4 are early, prompt and late at a narrow spacing (early
at +13 to +85 and late at -85 to -13, +64 and -64 in normal use), taps 1 and 5
are very early and very late at +128 and -128, and taps 0 and 6 stay
multipath monitor taps. gnl_time checks the offsets, and this unit takes
whatever it is given. There are no E1 channels with EN_MPMON = 0.

Accumulation and dumps
----------------------

Each tap has a 24-bit signed I and Q accumulator. An addition that would leave
the range saturates to -2^23 or 2^23 - 1. With c0 and c1 the contributions of
s0 and s1 and A the accumulator:

* no epoch: ``A = sat(A + (c0 + c1))``,
* boundary: the dump is ``sat(A + (c0 + c1))`` and A becomes 0,
* split: the dump is ``sat(A + c0)`` and A becomes c1.

Saturation can only happen on an L5 channel with a coherent full-scale input.

=============  ====================================================================
dump_t field   Value
=============  ====================================================================
ch, band       The channel and its band
gen            The channel's generation before any commit applied at this epoch
partial        1 for the first dump after a start
sig            The channel's signal type (sig_type_e), SIG_CA on every channel but E1
quarter        The quarter index (see Dump boundaries)
jump           1 when a half-chip move was applied over this dump's interval
jump_dir       Its direction (jump_dir_e), JUMP_EARLY when jump is 0
sec_count      ``sec_count`` of the code period that holds the sums
sc             SC of the first sample after the epoch (pair SC + H when split, + 2H otherwise)
ms_count       Number of dump boundaries since the start, 0 for the first dump
carr_phase     Carrier phase of the first sample after the epoch
code_frac      Code fraction of that sample (f1 mod 2^32 when split, f2 mod 2^32 otherwise)
tap_i, tap_q   The seven dumped sums
=============  ====================================================================

Dumps enter a FIFO towards gnl_loop, in service order. It holds NUM_CH
dumps, one per channel, in a two-port RAM with the head prefetched into a
register, so a whole millisecond of dumps fits even when every channel's epoch
falls within a few pairs (channels that the host started together stay
aligned for seconds). The loop engine takes a dump in well under 1,000 cycles,
so the FIFO drains long before any channel dumps again. A dump that finds the
FIFO full is dropped and o_dump_drop pulses one cycle later.

Pending configuration
---------------------

Each channel has one pending commit and one pending loop update, kept in two
1R1W RAMs with a valid flag each, plus its enable flag and its generation
(gen). A commit or update is taken when ready is high, then an iterative
divider forms the reciprocal of its code rate (18 cycles), and the entry is
written. The write waits while its channel is between issue and the event
stage (the first three cycles of a service), so a service never sees half of
an entry.

=============  ===========================================================================
Commit kind    Effect
=============  ===========================================================================
CMT_CFG        New chan_cfg_t (tap_off, code_len, rec_corr, rec_meas) at the next epoch.
               The pair that holds the epoch still uses the old taps, also for s1 of a
               split pair. Rates and phases are left alone.
CMT_NCO        New carrier and code rates at the next epoch. Phases continue.
CMT_START      Starts the channel on the first pair whose SC is at or after start_sc,
               with code_chip 0, code_frac and carr_phase from the commit, both rates,
               the configuration, cleared taps and ms_count 0.
CMT_DISABLE    Disables the channel in its next service. The open taps are discarded.
               Replaces a pending commit of any kind.
=============  ===========================================================================

A CMT_CFG, CMT_NCO or CMT_DISABLE to a channel that is not enabled completes at
once. It sets the channel's gen and clears its pending update and its pending
commit, and has no other effect, because a start carries the whole
configuration. A start and a disable also clear the pending update. The
channel's gen becomes the commit's gen when the commit is applied.

Only a CMT_DISABLE may be sent while the channel has a commit pending. It
takes that commit's place, so the replaced commit is never applied. On a
channel that is not enabled this withdraws a start still waiting for its pair,
and the channel never starts. On an enabled channel the disable is stored in
place of a CMT_CFG or CMT_NCO waiting for its epoch and applies in the next
service. Any other commit sent while one is pending is a protocol error, and
an assertion catches it.

o_cmt_done_valid pulses one cycle after a commit is applied or completes at
once, with the channel on o_cmt_done_ch and the commit's gen on
o_cmt_done_gen. Every commit gets exactly one pulse, except a commit that a
CMT_DISABLE replaced, which gets none. A start that reaches its pair before
the disable is written is not replaced. It is applied and answered, and the
disable then waits for the next service like any disable to an enabled
channel. A few cases, with the gen in brackets:

==========================================================  ====================================
Commits to one channel                                      Pulses
==========================================================  ====================================
START (4) for a pair far ahead, then DISABLE (5)            One, gen 5, when the disable is
                                                            written. The channel never starts.
NCO (6) waiting for its epoch, then DISABLE (7)             One, gen 7, in the next service
START (4) reaches its pair, then DISABLE (5) is written     Two, gen 4 and then gen 5
==========================================================  ====================================

A loop update is stored only if its channel is enabled and its gen equals the
channel's gen at the time of the write. Otherwise it is dropped. A newer
update replaces a stored one. At an epoch, the candidate new rates are chosen
as follows:

1. a pending CMT_NCO gives its rates, and any pending update is dropped,
2. otherwise a pending update gives its rates if its gen equals the gen the
   channel will have after this epoch (a pending CMT_CFG changes it),
3. otherwise the rates stay.

Every epoch consumes the pending update, applied or not. A loop update
computed from dump n therefore applies from epoch n+1, and an update computed
before a commit never lands after it.

A dump is owed an update when it is not partial. We count owed dumps per
channel (saturating at 3), counting at the event stage of the epoch service,
taking one off for every stored update and for every non-partial dump that is
dropped. A stored update that finds two or more owed dumps arrived after its
epoch, and o_late_upd pulses. Such an update is applied at the next epoch. A
start or a disable clears the count, and so does the epoch at which a
configuration or NCO commit applies, whose own dump is not counted. The updates
still owed then carry the old generation and are never stored, so without
the clear every later update of the channel would count as late.

Half-chip moves and the secondary phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A loop update can carry a move request (``jump``) with its direction. The
request is stored, dropped and applied together with its update. The channel
keeps a move flag and direction for its current interval. At every dump
boundary the flag is cleared, and it is set again only when the update
applied at that boundary carries a move, so the interval that opens there is
moved. Over a moved interval the code rate r is the applied rate plus
JUMP_RATE (JUMP_EARLY) or minus JUMP_RATE (JUMP_LATE), modulo 2^32, and at the
next boundary the rate falls back to the applied rate or to whatever a commit
or update applies there. So a commit, a dropped stale update or a late update
at either boundary can neither stretch nor repeat a move, and a pending
CMT_CFG or CMT_NCO at the opening boundary drops the update and its move.

In a split pair the added rate follows the rules of the rates themselves. At
the opening boundary s0 runs at the old rate and s1 at the moved one (rn
includes JUMP_RATE), and at the closing boundary s0 still runs at the moved
rate and s1 at the new one. Over a moved interval of N samples the replica
moves N x JUMP_RATE / 2^32 chip further than at the applied rate. An L1
interval of 1,023 chips has N = 4,092 at zero Doppler, which gives 0.5000005
chip. The moved rate itself shortens an early interval to about 4,090
samples and lengthens a late one to about 4,094, and the start fraction and
the Doppler range add one sample either way, so N lies between 4,089 and
4,095 and the move is half a chip to within 0.0004 chip (0.49963 to
0.50037). The dump of that interval has ``jump``
set with the direction, and a measurement record inside the interval shows
the code rate with the move. A start clears the flag.

gnl_loop sends moves for E1 channels only. A move on any other channel is a
protocol error that an assertion catches, and the unit would apply it as on
E1.

An update also carries the loop's knowledge of the secondary code phase,
``sec_known`` and ``sec_offset``. Both are stored and applied with the update,
and a start clears them. A dropped update leaves the values before it. The
secondary chip of a code period is ``sec_count + sec_offset``, less
i_sec_len when the sum is at or above i_sec_len, taken modulo 32.

Measurement epochs
------------------

A pair that lands while i_meas_arm is high and whose SC equals i_meas_sc
belongs to the measurement epoch. i_meas_sc must be a multiple of 20, so both
bands have a pair there. Every channel that is enabled in its service of that
pair, or starts on it, writes one meas_t through o_meas_valid three cycles
after issue. The record holds the state at the first sample of the pair
(code_chip, code_frac, carr_phase, carr_cycles, carr_rate, code_rate,
ms_count), the channel's gen and signal type, and, on an E1-C channel whose
last applied update had ``sec_known`` set, ``sec_known`` and the secondary
chip of the code period holding that sample in ``sec_chip`` (both 0
otherwise). On an E1 channel code_chip is the chip within the 4,092-chip code,
ms_count counts dump boundaries, and code_rate is r, so it includes a move in
progress. A channel disabled in that service still writes. o_meas_done
pulses once both bands' passes for the epoch have written (L1 only with
EN_L5 = 0). Dropping i_meas_arm clears the epoch.

When a band's ring is full as its epoch pair lands, the pair is refused like
any other (see Scheduler), no channel of that band writes, and the epoch is
abandoned. We count that band as finished for the epoch, so o_meas_done still
pulses once the other band's pass has written, and o_meas_abandon is high in
the same cycle. The other band's records have then already gone out on
o_meas_valid, and gnl_time drops them together with the epoch, so a partial
epoch never reaches the measurement ring. No record of the epoch follows
o_meas_done. For example, with four L1 and four L5 channels enabled, let the
four L5 pairs before the epoch pair land with it in five consecutive cycles.
The first of their passes cannot end before the fifth pair lands, so the
epoch pair finds the ring full. The four L1 channels still write, and
o_meas_done comes with o_meas_abandon. The next epoch then ends normally with
a record from each of the eight channels.

Once both epoch pairs have landed, accepted or refused, o_meas_done follows
within (2 x RING_DEPTH + 1) x (NUM_CH + 12) + 16 cycles. That covers a full
queue of passes ahead of the last epoch pass, each with every channel and one
wait for the pipeline, and a concurrent assertion checks it.

Reset
-----

gnl_trk runs on the core clock and i_rst_n is the core reset. A reset disables
every channel, clears every pending commit and update, every generation, the
pair rings, the pipeline and the dump FIFO. Dumps, commits and updates in
flight are lost. The RAM contents are not cleared, which is safe because a
channel only reads its state after a start. o_cmt_ready and o_upd_ready are low
while i_rst_n is low, and pairs that land during reset are ignored. A commit or
update can be taken in the first cycle after the reset ends.

Latencies
---------

=======================================  ==================================
Step                                     Cycles after issue
=======================================  ==================================
State, commit and update RAM read        0
Commit applied, enable flag, gen         2 (flags change at the end of it)
Chip request on o_chip_req               3
Chips on i_chips                         6
Measurement record                       3
State write-back, next issue allowed     10, 11
Dump into the FIFO                       11
o_dump_valid, from an empty FIFO         14
=======================================  ==================================

Configuration and status fields
-------------------------------

chan_cfg_t carries tap_off[7], code_len (added for this unit, the channel's
code length in chips), sig (the signal type, SIG_CA on L5 channels), rec_corr
and rec_meas. gnl_trk uses tap_off, code_len and sig, and carries the two
record flags for gnl_time. A CMT_CFG always carries the channel's own signal
type, and a start sets it. nco_set_t gives
carr_rate (signed), code_rate, carr_phase and code_frac.

Verification
------------

The unit tests in dv/unit/trk run the RTL against a NumPy model written from
this page and compare every dump and measurement record bit for bit, together
with the count and generations of commit completions, late updates, dropped dumps and
overruns.

==================  ===================================================================
Test                What it shows
==================  ===================================================================
trk_single_clean    One L1 channel on a noise-free C/A signal, fixed NCO, 5 ms
trk_single_noisy    The same with noise
trk_split           Short code at off-rate replicas, both split and boundary epochs
trk_nco_commit      NCO commit at an epoch, and the measured phase equals a plain
                    per-sample sum of the old and new rates
trk_cfg_commit      Configuration commit changes the taps and leaves the rates
trk_stale_upd       Update from an older gen is dropped, late updates are counted
trk_cfg_owed        Updates on time after a configuration commit that dropped one are
                    not late
trk_start_disable   Disable clears a pending update, a stale update is dropped, restart
trk_cancel          A start 1,300 pairs ahead that a disable withdraws never starts,
                    a disable that replaces an NCO commit stops the channel, and each
                    commit pair gets one completion with the disable's gen
trk_sched8          Four L1 and four L5 channels, jittered pairs at the fastest rate,
                    measurement epoch
trk_full_load       48 L1 and 24 L5 channels at the product rate, no overrun
trk_overrun         Eight L5 pairs in eight cycles, the overrun is flagged and L1 is
                    unaffected
trk_meas_refused    The L5 ring is full when an epoch pair lands, the epoch ends
                    abandoned, and the next epoch ends normally with every record
trk_dump_drop       Dump port held off, the FIFO keeps NUM_CH dumps and the rest are
                    dropped and counted
trk_nompmon         EN_MPMON = 0, the four monitor taps stay zero
trk_reset           Reset in mid-traffic, then a start commit in the first cycle after
                    it, with no stale dump afterwards
trk_el_smooth       16 L1 channels at zero Doppler stepped by 1/64 chip, early minus
                    late rises at every step and matches a floating-point reference
trk_mid_pair        An L1 and an L5 start whose start SC falls inside a pair begin on
                    the next pair with the commit's phase
==================  ===================================================================

The E1 tests of this unit (``trk_e1_*``) run in the same testbench, except
``trk_e1_signal``, which checks the E1 signal model in Python. The
verification plan (Tests) describes them.
