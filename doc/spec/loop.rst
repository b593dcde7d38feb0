Loop engine (gnl_loop)
======================

gnl_loop closes the carrier and code loops of every tracking channel. It is a
small programmable engine: a sequencer walks a table of
micro-operations, one per cycle, on a 48-bit fixed-point datapath with a
pipelined multiplier, a CORDIC unit, an iterative divider and a base-2
logarithm. Each channel keeps 48 state words of 48 bits in a one-port RAM.
The engine runs one task at a time. A task is one of five programs in the
table (update, reinit, hand-off, seed, status), and it loads the channel's
state words it needs, computes, stores them back and fires its outputs.

In normal operation gnl_trk hands over one dump per channel per millisecond,
the update program turns it into new carrier and code rates for the channel
and a correlation record for gnl_time, and the status program answers the
host's reads. Hand-offs from acquisition and L5 seeds produce channel starts,
which gnl_time commits and then reports back as reinits.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``i_dump_valid``, ``i_dump``, ``o_dump_ready``
     - in
     - Dumps from gnl_trk, taken in arrival order, one per update task.
   * - ``o_upd_valid``, ``o_upd``, ``i_upd_ready``
     - out
     - New carrier and code rates with the dump's channel and generation.
   * - ``i_lcfg_we``, ``i_lcfg_ch``, ``i_lcfg``
     - in
     - Loop configuration (``loop_cfg_t``) of one channel. Always accepted.
   * - ``i_reinit_valid``, ``i_reinit_ch``, ``i_reinit_gen``, ``i_reinit_nco``, ``i_reinit_keep``
     - in
     - Sent by gnl_time on every NCO commit, start and disable, and with
       ``i_reinit_keep`` set on every configuration commit (see Keep reinit).
       Always accepted.
   * - ``i_ho_valid``, ``i_ho``, ``o_ho_ready``
     - in
     - Verified peak from gnl_det (``handoff_t``).
   * - ``i_seed_valid``, ``i_seed``, ``o_seed_ready``
     - in
     - L1-to-L5 seed request from gnl_time (``seed_req_t``).
   * - ``o_start_valid``, ``o_start``, ``i_start_ready``
     - out
     - Channel start for gnl_time (``start_req_t``), or a seed refusal.
   * - ``o_confirm_valid``, ``o_confirm``
     - out
     - One pulse when a handed-off channel first declares lock.
   * - ``o_corr_valid``, ``o_corr``
     - out
     - One pulse per dump taken, with the dump, ``locked`` and ``cn0``.
   * - ``i_stat_req``, ``i_stat_ch``, ``o_stat_valid``, ``o_stat``
     - in/out
     - Status read of one channel (``ch_status_t``).
   * - ``i_sec_code``, ``i_sec_len``
     - in
     - E1-C secondary code and its length, from ``E1_SEC_CODE`` and ``E1_SEC_LEN``.
   * - ``i_jump_limit``
     - in
     - Limit of the half-chip move counter, from ``E1_JUMP_LIMIT``.

``o_dump_ready``, ``o_ho_ready`` and ``o_seed_ready`` depend on the matching
valid in the same cycle. ``o_upd`` and ``o_start`` are held until their ready
is seen. Two fields were added to gnl_pkg for this unit:
``start_req_t.refused`` and ``ch_status_t.mp_asym``.

Channels ``0`` to ``NUM_L1_CH - 1`` are L1 and the rest are L5 (band 1).

E1 channels
-----------

A dump whose ``sig`` is SIG_E1B or SIG_E1C comes from an L1 channel that
tracks Galileo E1, and the update program takes the signal type from the
dump, so no configuration field is needed. An E1 channel dumps every 1,023
chips, four times per 4 ms code, and ``dump.quarter`` says which quarter of
the code the dump covers. The carrier loop is the L1 loop. The code loop is
early minus late on taps 2 and 4, carrier-aided as on C/A and normalized so
that ``D`` is the code error with unit slope as on C/A. Its noise constant and
its discriminator scale are E1's own (see Galileo E1 updates). On E1-B the
data symbols last 4 ms and start at quarter 0, so symbol timing needs no
search. On E1-C the loop sums the four dumps of
each code period, finds the phase of the secondary code (``i_sec_code``,
``i_sec_len``) in the signs of those sums, and then wipes it off. Lock and
C/N0 blocks hold whole symbols or whole secondary chips.

The secondary chip of a dump's code period is ``(dump.sec_count + off) mod
i_sec_len`` for an offset ``off`` that the search finds. From then on every
update of the channel carries ``sec_known = 1`` and ``sec_offset = off``, and
gnl_trk uses them for the measurement records. Every other update carries
zeros. An offset is the same for every dump of a run, so a dropped update
loses nothing.

Half-chip moves (bump-jumping) protect an E1 channel from a side peak of the
BOC correlation. The counter ``bump`` of a channel steps once per 20 ms block
while ``locked(c)``, on the block's sums of ``I^2 + Q^2`` of taps 1 (very
early), 3 (prompt) and 5 (very late). It goes up when the larger of the very
early and very late sums exceeds the prompt sum, and down, not below zero,
otherwise. When it is at or above ``i_jump_limit`` (and the limit is not 0)
the update of that dump carries ``jump = 1`` with ``jump_dir`` JUMP_EARLY if
the very early sum is the larger and JUMP_LATE otherwise, and ``bump`` is
cleared. gnl_trk applies the update at the next dump boundary and moves the
replica over the interval after it, so the move shows in the dump two after
the one that asked for it, with ``dump.jump`` set. Only such a reported move
counts in ``jumps`` (saturating at 65,535) and sets ``jump_dir``, and that
dump is left out of the DLL term and of every block sum. Moves go to E1
channels only. The per-block step probabilities, the false-move interval and
the escape time are given in Half-chip moves below.

A seed never names an E1 channel, because gnl_time refuses it, and hand-offs
start C/A channels only.

The status program adds these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``jumps``
     - reported moves since the last reinit, saturating
   * - ``jump_dir``
     - direction of the last reported move
   * - ``bump``
     - the move counter
   * - ``sec_known``
     - the secondary code's phase is known
   * - ``sec_chip``
     - secondary chip of the code period of the last dump taken

All five are zero on C/A and L5 channels and after a reinit.

Tasks and ordering
------------------

When the engine is idle it picks the next task in this priority order:

1. A reinit. A full reinit (``i_reinit_keep`` low) writes the generation and
   the two rates into a small RAM and sets a pending flag for the channel, so
   any number of reinits can arrive back to back. A keep reinit sets a flag
   of its own and leaves the RAM alone. The lowest channel with either flag
   is served first, its full reinit before its keep, and for a channel
   reinitialized twice before it is served only the last values count. A
   full reinit clears a keep of its channel that is still waiting.
2. A status read. One request may wait. ``i_stat_req`` must not be asserted
   again before ``o_stat_valid``.
3. A seed request.
4. A hand-off.
5. A dump.

Because a pending reinit always wins over the next dump, every dump taken
after a reinit sees the new generation. A task that is already running
finishes first, so an update computed just before a reinit still goes out
with its old generation, and gnl_trk drops it.

Latency from a request to its output depends on what runs before it. A status
read waits for any pending reinit and at most one running task (the longest
is an update of about 980 cycles) and then takes about 80 cycles. A read
that meets a reinit of its channel therefore returns the state after it.

Reset
-----

A core reset clears the task in progress, the pending requests and the
outputs. In the first ``NUM_CH`` cycles after reset the engine clears the
loop configuration of every channel, one channel per cycle, and
``i_lcfg_we`` must stay low during that time. Every channel is also marked
pending with zero values, so the engine then runs the reinit program once per
channel (gen 0, zero rates), about 100 cycles each. Dumps, hand-offs, seeds
and status reads wait during this sweep, and are taken afterwards. A real
``i_reinit_valid`` that arrives during the sweep replaces the zero values of
its channel. Because the state RAM is not reset, the first reinit of each
channel after a core reset clears ``sync``, ``conf`` and ``fll``, whether the
sweep or a real request brings it.

Datapath arithmetic
-------------------

All registers and state words are 48-bit two's complement. The operations
below are the only ones used, and the algorithm sections name them.

.. list-table::
   :header-rows: 1

   * - Name
     - Result
   * - ``sat(x, n)``
     - ``x`` clamped to ``[-2^(n-1), 2^(n-1) - 1]``
   * - ``satu(x, n)``
     - ``x`` clamped to ``[0, 2^n - 1]``
   * - ``x + y``, ``x - y``
     - ``sat(x + y, 48)``. Every sum and difference below saturates at 48
       bits unless it is marked as wrapping.
   * - ``x << n``
     - wrapping left shift, the low 48 bits reinterpreted as signed
   * - ``x >> n``
     - arithmetic right shift (floor division by ``2^n``)
   * - ``mul(a, b, s)``
     - ``sat(floor(a32 * b32 / 2^s), 48)``, where ``a32`` and ``b32`` are the
       low 32 bits of the operands read as signed
   * - ``mull(a, b)``
     - low 48 bits of ``a32 * b32``, read as signed
   * - ``div(n, d)``
     - quotient in units of ``2^-16``, see below
   * - ``atan(x, y)``
     - angle in units of ``2^-16`` cycle and magnitude, see below
   * - ``log2(x)``
     - base-2 logarithm in units of ``2^-16``, see below

Every ``mul`` operand in the programs fits in 32 bits for taps of 24 bits.

Divider
~~~~~~~

``div(n, d)`` returns 0 if ``d <= 0``. Otherwise let ``a = min(|n|, 2^47 - 1)``.
If ``a >= d`` the magnitude is ``2^16``. If not, the divisor is normalized:
``p`` is the position of the leading one of ``d`` (0 to 46) and ``s = 31 - p``.
For ``s >= 0`` we take ``a' = a * 2^s`` and ``d' = d * 2^s``, and for ``s < 0``
we take ``a' = floor(a / 2^-s)`` and ``d' = floor(d / 2^-s)``. The magnitude is
then ``floor(a' * 2^16 / d')``, limited to ``2^16``. The result carries the
sign of ``n``. The hardware forms the 17 quotient bits by restoring division,
one bit per cycle, and a division takes 23 cycles from issue to a usable
result.

For example ``div(1, 3) = 21845`` and ``div(-5, 3) = -65536``.

CORDIC
~~~~~~

``atan(x, y)`` works in the right half plane, which is what a Costas loop
wants. If ``x < 0``, both components are negated first (each negation
saturates at ``2^47 - 1``). If both are then zero, the angle and the magnitude
are 0. Otherwise:

1. ``p`` is the position of the leading one of ``|x| OR |y|``. If ``p > 21``,
   ``s = p - 21`` and both components are shifted right by ``s`` (floor).
   Otherwise both are shifted left by ``21 - p`` and ``s = p - 21`` is negative.
2. With ``z = 0``, for ``i = 0`` to ``15``: if ``y >= 0`` then
   ``x, y, z = x + (y >> i), y - (x >> i), z + T[i]``, else
   ``x, y, z = x - (y >> i), y + (x >> i), z - T[i]``, all updated together.
   ``T[i] = round(atan(2^-i) / (2 pi) * 2^20)``, which is 131072, 77376,
   40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5.
3. The angle is ``z >> 4`` in units of ``2^-16`` cycle (a quarter cycle is
   16384).
4. The magnitude is ``m = floor(x * 39797 / 2^16)``, which removes the CORDIC
   gain (``39797 = round(2^16 / 1.6467603)``), then ``m * 2^s`` for
   ``s >= 0`` or ``floor(m / 2^-s)`` for ``s < 0``, limited to ``2^47 - 1``.

The unit is iterative, one iteration per cycle, and also takes 23 cycles.

Logarithm
~~~~~~~~~

``log2(x)`` is 0 for ``x <= 0``. Otherwise ``p`` is the position of the
leading one and ``f`` is the 16 bits right below it (zeros fill in when
``p < 16``), that is ``f = floor(x * 2^(47-p) / 2^31) mod 2^16``. The result
is ``p * 2^16 + f + C[f >> 10]`` with
``C[i] = round(2^16 * (log2(1 + (i + 0.5) / 64) - (i + 0.5) / 64))``
for ``i`` from 0 to 63. The error stays below 0.003 (0.01 dB).

Channel state
-------------

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Contents
   * - 0
     - ``gen``
     - generation taken from the last reinit
   * - 1
     - ``freq``
     - PLL frequency state, carrier rate times ``2^8``
   * - 2
     - ``rate``
     - last carrier rate sent
   * - 3
     - ``cbase``
     - code rate less the carrier aiding at reinit
   * - 4
     - ``dlld``
     - last DLL discriminator
   * - 5, 6
     - ``pi``, ``pq``
     - last prompt (unwiped)
   * - 7
     - ``bin``
     - position of the next dump modulo 20
   * - 8
     - ``sync``
     - bit 5 bit sync, bits 4:0 edge bin, bit 6 seed pending
   * - 9 to 11
     - ``hist``
     - 24 six-bit counters, bin ``b`` in word ``9 + b / 8`` at bit ``6 (b mod 8)``
   * - 12 to 14
     - ``si``, ``sq``, ``wbp``
     - block sums
   * - 15
     - ``mu``
     - filtered normalized power, ``-1`` before the first block
   * - 16
     - ``cn0``
     - C/N0 in units of ``2^-8`` dB-Hz
   * - 17
     - ``lockm``
     - filtered lock metric
   * - 18
     - ``false``
     - sidelobe flag, sticky until reinit
   * - 19
     - ``slips``
     - half-cycle slip count
   * - 20 to 22
     - ``hs``, ``hm``, ``ha``
     - half-bit sums and the first half's sign
   * - 23 to 29
     - ``amp[0..6]``
     - alpha tracker amplitudes, tap units times ``2^8``
   * - 30
     - ``conf``
     - bit 4 confirmation pending, bit 5 start pending, bits 2:0 job
   * - 31
     - ``lastsc``
     - low 48 bits of the last dump's ``sc``
   * - 32
     - ``acc``
     - third PLL integrator, in ``freq`` units times ``2^6``
   * - 33
     - ``pavg``
     - filtered prompt power ``I^2 + Q^2``
   * - 34
     - ``npow``
     - dumps in ``pavg``, up to 64
   * - 35
     - ``samp``
     - prompt amplitude, square root of the signal power, in tap units
   * - 36
     - ``fll``
     - carrier mode, bits 1:0 mode (0 wait, 1 pull-in, 2 lock), bit 2 weak block, bit 3 signal gone, bits 12:8 wait count
   * - 37
     - ``lastfrac``
     - code fraction of the last dump (``dump.code_frac``)
   * - 38
     - ``nhs``
     - signs of the last 20 prompts, newest in bit 0
   * - 39
     - ``fcnt``
     - dumps since the start of the pull-in schedule
   * - 40, 41
     - ``fcr``, ``fdt``
     - frequency block sums, cross and dot
   * - 42, 43
     - ``fsi``, ``fsq``
     - coherent prompt sum in progress
   * - 44, 45
     - ``fpi``, ``fpq``
     - last complete coherent prompt sum
   * - 46, 47
     - ``li``, ``lq``
     - block sums ``si``, ``sq`` at the middle of the block

An E1 channel never uses the bit sync histogram, the half-cycle words or the
pull-in words, so it keeps its own values there:

.. list-table::
   :header-rows: 1

   * - Word
     - E1 name
     - Contents
   * - 9, 10
     - ``s0``, ``s1``
     - secondary search, candidate offsets in phase and in antiphase
   * - 11
     - ``secchip``
     - secondary chip of the last dump, once the offset is known
   * - 20
     - ``bump``
     - move counter
   * - 21
     - ``jumps``
     - bits 15:0 reported moves, bit 16 direction of the last one
   * - 22
     - ``sec``
     - bit 5 offset known, bits 4:0 offset
   * - 39
     - ``scnt``
     - code periods in the current secondary search, up to 32
   * - 40, 41
     - ``bve``, ``bvl``
     - block sums of ``I^2 + Q^2`` of taps 1 and 5
   * - 42, 43
     - ``psi``, ``psq``
     - prompt sum of the code period in progress
   * - 44, 45
     - ``np4``, ``hd4``
     - block sums of the code periods' power and of ``I^2 - Q^2``

Bits 8:7 of ``sync`` hold the signal type of an E1 channel once its first
full dump is taken, and are zero on every other channel.

Units and conventions
---------------------

The carrier rate is cycles per sample times ``2^32``, signed, at 4.092 Msps
for L1 and 20.46 Msps for L5. The code rate is chips per sample times ``2^32``,
unsigned. Nominal code rates are ``2^30`` (L1) and ``2^31`` (L5). We assume the
tracking streams sit at zero IF, so the carrier rate is the Doppler.

The prompt is tap 3, early tap 2 and late tap 4. We take a positive prompt
angle to mean the signal leads the NCO (the rate goes up), and a positive DLL
discriminator to mean the replica lags (the code rate goes up). The dump's
``sc`` is taken as the SC of the dump boundary that ended the dump (the
code epoch on C/A and L5).

Configuration
-------------

``loop_cfg_t`` is written per channel at any time and read at the start of
each task, so a change takes effect from the next dump.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``pll_k1``
     - PLL proportional gain, rate units per ``2^-16`` cycle of phase error, times ``2^12``
   * - ``pll_k2``
     - PLL integral gain into ``freq``, per ``2^-16`` cycle, times ``2^12``. The
       third integrator gain is ``pll_k2 / 64``.
   * - ``fll_k1``
     - pull-in FLL gain of the widest stage, into ``freq`` per ``2^-16`` cycle per millisecond of frequency error, at each 8 ms block
   * - ``fll_en``
     - pull-in allowed (see Carrier modes)
   * - ``dll_k1``
     - DLL gain, code rate units per ``2^-14`` chip of discriminator, times ``2^8``
   * - ``alpha_log2``
     - ``k`` of the alpha trackers, pole ``1 - 2^-k``
   * - ``lock_thresh``
     - lock threshold on ``lockm`` (``2^16`` is a perfect lock)

Gains follow from the noise bandwidths. With ``R = 2^32 / fs`` rate units per
Hz and ``T = 1 ms``, the PLL is a third-order loop of bandwidth ``Bn``
(``w0 = Bn / 0.7845``) with ``pll_k1 = 2.4 w0 R / 16`` and
``pll_k2 = 17.6 w0^2 T R``. Its third integrator takes ``pll_k2 / 64`` per
millisecond, which is the textbook ``w0^3`` at ``Bn = 13.5 Hz`` and stays
stable for ``Bn`` of 6 Hz and more. The pull-in FLL is a first-order loop
updated every 8 ms. Its widest stage has a noise bandwidth ``Bf`` for
``fll_k1 = Bf R / 8``, and each later stage halves it. The DLL is first order, its discriminator has a slope of
one per chip for an E-L spacing of one chip, and for bandwidth ``Bd`` we use
``dll_k1 = 2^28 Bd T / N``, ``N`` being the samples per millisecond.

The reset configuration of a channel depends on its band. Both bands get an
18 Hz PLL, a pull-in FLL that starts at 10 Hz and a 1 Hz DLL. The L5 values
follow from the formulas with ``R`` five times smaller (``2^32 / 20.46e6``,
209.9 per Hz) and ``N = 20460``, so each L1 gain is divided by five and
rounded:

.. list-table::
   :header-rows: 1

   * - Field
     - L1 channel
     - L5 channel
   * - ``pll_k1``
     - 3612
     - 722
   * - ``pll_k2``
     - 9725
     - 1945
   * - ``fll_k1``
     - 1312
     - 262
   * - ``fll_en``
     - 1
     - 1
   * - ``dll_k1``
     - 66
     - 13
   * - ``alpha_log2``
     - 5
     - 5
   * - ``lock_thresh``
     - 32768
     - 32768

The rounding leaves the L5 loops within 0.2% of the L1 bandwidths, except
the DLL, whose ``dll_k1`` of 13 programs 0.991 Hz against 1.006 Hz. The
register package holds these values as ``CH_LOOP_*_RESET`` and
``CH_LOOP_*_RESET_L5``.

Update program
--------------

The update runs for every dump taken. ``c`` is the channel's state, ``g`` its
configuration, ``I[k]``, ``Q[k]`` the dump's taps (24-bit signed) and
``locked(c)`` is true when the channel's carrier mode is lock (``c.fll & 3``
equals 2, see Carrier modes).

Stale and partial dumps
~~~~~~~~~~~~~~~~~~~~~~~

The engine keeps two generations per channel, ``c.gen`` from the last reinit
of either kind and ``base`` from the last full reinit. Only configuration
commits lie between the two, and they leave the loop state alone, so every
dump of a generation from ``base`` to ``c.gen`` belongs to the current run. A
dump is stale when ``(dump.gen - base) mod 16`` exceeds ``(c.gen - base) mod
16``. After a full reinit the two generations are equal and the test is plain
equality. Reset sets both to 0.

If the dump is stale or ``dump.partial`` is set, nothing changes and no
update goes out. The correlation record still goes out, with ``locked(c)`` and
``c.cn0``. An update always carries the dump's own generation, so gnl_trk
drops one computed from a dump older than its last commit.

Signal power and amplitude
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both loops are normalized by the prompt's signal power with the noise taken
out, so their gains do not change with C/N0.

.. code-block:: text

   pp = mul(I[3], I[3], 0) + mul(Q[3], Q[3], 0)
   c.npow = min(c.npow + 1, 64)
   sh = min(log2(c.npow) >> 16, 6)
   c.pavg = c.pavg + ((pp - c.pavg) >> sh)
   nz = NZ << 8                 NZ = 4564403 (L1) or 20817815 (L5)
   s  = max(c.pavg - nz, nz >> 2)
   a2 = mul(c.samp, c.samp, 0)
   c.samp = c.samp + mul(c.samp, div(s - a2, a2 << 1), 16)

``pavg`` is a running mean over the first 64 dumps after a reinit and then a
filter with a pole of ``1 - 2^-6``. ``nz`` is the expected noise power
``E[I^2 + Q^2]`` of one tap over one millisecond, so ``s`` is the signal power
``A^2`` of the prompt. The floor ``nz / 4`` (about 24 dB-Hz) bounds the loop
gains when the signal fades. ``samp`` follows ``sqrt(s)`` by one Newton step per
dump on the relative error, which the divider limits to a doubling or a
halving. It starts at 4096 after a reinit and reaches the amplitude of a
30 dB-Hz signal in four dumps. Every value in these lines is evaluated in the
order written, each with the new values of the lines above it.

The level loop of the requantizer holds 7.87% of the values in the outer
levels, so a sample component has a mean square of 11.209 in level units. The
carrier table multiplies that by 54.125 (the mean of ``COS^2 + SIN^2``) and the
chip factor by 235.3 at L1 and 214.7 at L5 (the mean of ``h^2``, which is 256
except at a changing chip edge inside the sample, a quarter or half of the
samples times one half). Over 4,092 or 20,460 samples and two components that
gives ``1.1685e9`` and ``5.3294e9``, stored as ``NZ`` in units of ``2^8``.

Carrier loop
~~~~~~~~~~~~

The phase discriminator and the PLL filter run on every update. ``mode``,
``weak``, ``gone`` and ``cnt`` are fields of ``c.fll`` (see Carrier modes).

.. code-block:: text

   (-, mp) = atan(I[3], Q[3])
   dec = e1 ? c.psi + I[3] : I[3]
   qs = (dec < 0) ? -Q[3] : Q[3]
   ep = mul(div(qs, c.samp << 1), 20861, 16)
   mode = c.fll & 3;  weak = (c.fll >> 2) & 1;  gone = (c.fll >> 3) & 1
   cnt = (c.fll >> 8) & 31
   if mode == 1 and (g.fll_en == 0 or e1):  mode = 0
   t1 = gone ? 0 : mul(g.pll_k1, ep, 12)
   t2 = gone ? 0 : mul(g.pll_k2, ep, 12)
   if mode == 2 and weak == 0:  c.acc = c.acc + t2
   c.freq = (c.freq + t2) + (c.acc >> 6)
   if mode == 1:  pull-in step (below)
   r = sat((c.freq >> 8) + t1, 32)
   c.rate = r
   c.fll = mode + (weak << 2) + (gone << 3) + (cnt << 8)

``e1`` is set for a dump of an E1 channel (see Galileo E1 updates), which
therefore never runs the pull-in step. On E1 the data decision ``dec`` is the
prompt sum of the code period so far, this dump included, because ``c.psi``
holds the earlier dumps of the period at this point.

The phase discriminator is the decision-directed ``Q sign(I) / A``. The
divider returns ``qs / 2A`` in ``2^-16`` units, limited to plus or minus one,
and ``20861 = round(2^16 / pi)`` turns it into ``2^-16`` cycle, so ``ep`` is
the phase error in cycles with a slope of one at any C/N0 and a limit of two
radians. At 30 dB-Hz its noise for the same slope is about 20% below that of
the two-quadrant arctangent, whose slope also falls to about 0.6 there. The
magnitude ``mp`` feeds the half-cycle check.

``acc`` makes the PLL third order, so a constant Doppler rate (20 Hz/s) leaves
no static phase error. It integrates only in lock mode and only while the
last block was not weak. In every other state it holds its value, and it is
still added to ``freq`` every dump:

.. list-table::
   :header-rows: 1

   * - State
     - ``acc``
     - ``freq`` every dump
   * - Lock, block not weak
     - ``acc + t2``
     - ``+ t2 + (acc >> 6)``
   * - Pull-in (frequency assist acting)
     - held
     - ``+ t2 + (acc >> 6)``, and the FLL step every 8 ms
   * - Wait (PLL not yet locked)
     - held
     - ``+ t2 + (acc >> 6)``
   * - Any mode, last block weak
     - held
     - as in the mode
   * - Any mode, last two blocks weak (signal gone)
     - held
     - ``+ (acc >> 6)``, with ``t1 = t2 = 0``, so the NCO coasts on the last frequency and ramp

A phase error that rotates during pull-in, or noise while the signal is gone,
would otherwise wind ``acc`` up, and the PLL would then carry a false Doppler
rate into lock. After a reinit ``acc`` is zero, so the PLL tracks a ramp with
its second-order lag (about 0.035 cycle at 20 Hz/s) until lock is declared.

Pull-in
~~~~~~~

A hand-off puts the carrier within half a Doppler bin (242 Hz) of the signal.
In pull-in mode a first-order FLL works alongside the PLL and narrows in
four stages. The discriminator is the four-quadrant angle between
consecutive coherent prompt sums, summed over 8 ms blocks. With 1 ms sums its
range is plus or minus 500 Hz, so 242 Hz sits in its middle half. A data bit
flip between two sums turns one product of the twenty in a bit around, which
lowers the mean slope by about 5% and never folds the angle. After 192 ms the
sums grow to 4 ms, which cuts the discriminator noise by more than four and
narrows its range to plus or minus 125 Hz, by then many times the remaining
error.

The step runs on every update in pull-in mode, after ``c.freq`` is updated as
above, with ``n = c.fcnt``:

.. code-block:: text

   clen = (n >= 192) ? 4 : 1
   if n == 192:  c.fpi = 0;  c.fpq = 0
   c.fsi = c.fsi + I[3];  c.fsq = c.fsq + Q[3]
   if (n mod clen) == clen - 1:
       c.fcr = (c.fcr + mul(c.fpi, c.fsq, 0)) - mul(c.fpq, c.fsi, 0)
       c.fdt = (c.fdt + mul(c.fpi, c.fsi, 0)) + mul(c.fpq, c.fsq, 0)
       c.fpi = c.fsi;  c.fpq = c.fsq;  c.fsi = 0;  c.fsq = 0
   if (n mod 8) == 7:
       blk = n >> 3
       (a, -) = atan(c.fdt, c.fcr)
       a4 = a            if c.fdt >= 0
            a + 32768    if c.fdt < 0 and c.fcr >= 0
            a - 32768    otherwise
       e  = (clen == 4) ? (a4 >> 2) : a4
       st = (log2(blk + 8) >> 16) - 3
       if c.lockm > (g.lock_thresh >> 1):  st = 5
       if weak == 0:  c.freq = c.freq + mul(g.fll_k1 >> st, e, 0)
       c.fcr = 0;  c.fdt = 0
       if blk == 119:  mode = 0;  cnt = 0
   c.fcnt = n + 1

``e`` is the frequency error in ``2^-16`` cycle per millisecond (65.536 per
Hz). The stage ``st`` is 0 for blocks 0 to 7, 1 for blocks 8 to 23, 2 for
blocks 24 to 55 and 3 for blocks 56 to 119. Each stage lasts twice as long as
the one before at half its bandwidth, about 2.5 time constants of the loop.
With the default ``fll_k1`` the stages have noise bandwidths of 10, 5, 2.5
and 1.25 Hz. The schedule ends after block 119 (960 ms), and the channel
goes to wait mode. While the lock metric is above half the threshold the
PLL is already holding the phase, so the FLL drops to ``st = 5`` (0.31 Hz)
and no longer pushes it off. Lock declared at a block end ends the pull-in
early (see Carrier modes).

The gain follows from ``f' = 4 Bf e`` updated every ``Tu = 8 ms``. One unit
of ``e`` moves ``freq`` by ``4 Bf Tu R 2^8 / 65.536``, which is ``Bf R / 8``.
The FLL is first order on purpose. Under a 20 Hz/s ramp it lags by
``20 / (4 Bf)``, 4 Hz in the last stage, which the PLL pulls in at once, and
the third PLL integrator takes the ramp over in lock. A second integrator
with a damping of 0.707 at these bandwidths needs about ten time constants to
settle from a 242 Hz step, longer than each stage, and overshoots by
several hundred hertz per second, which the PLL then has to undo.

Carrier modes
~~~~~~~~~~~~~

``c.fll`` holds the carrier mode (bits 1:0), the weak flag of the last block
(bit 2), the gone flag, set when the last two blocks were both weak (bit 3),
and the wait count (bits 12:8). A reinit sets pull-in mode
(``fcnt = 0``) after a hand-off start and wait mode after any other, with the
weak flag and count clear.

* Pull-in (1): FLL and PLL both act, ``acc`` holds. Ends in lock when the
  lock metric passes 1.5 times the threshold, or in wait mode at the end of
  the schedule. With ``fll_en = 0`` the next update turns it into wait
  mode.
* Wait (0): the PLL acts alone, ``acc`` holds. Ends in lock when the lock
  metric passes the threshold, or after 25 blocks of 20 ms that were not
  weak (500 ms with a signal present) with a return to pull-in at stage 2
  when ``fll_en`` is set on a C/A channel.
* Lock (2): the PLL acts alone and ``acc`` integrates. Ends in wait mode when
  the lock metric falls below half the threshold.

The higher bar out of pull-in keeps the hand-over from firing while the FLL
still moves the frequency. L5 channels never enter pull-in. Their prompt
carries the NH20 code, which turns the sign around from one millisecond to
the next, so the cross and dot products would cancel. Hand-offs go to L1
channels only, and an L5 channel that loses lock stays in wait mode and
relocks with the PLL from its coasted frequency. The checks run at each block end, after the lock
metric is updated, with ``nz`` from the signal power step and ``c.wbp``
before it is cleared:

.. code-block:: text

   weak = c.wbp < ((nz << 4) + (nz << 3)) + nz          mean below 1.25 nz
   gone = weak and ((c.fll >> 2) & 1)
   mode = c.fll & 3;  cnt = (c.fll >> 8) & 31;  th = g.lock_thresh
   if mode == 2:
       if c.lockm < (th >> 1):  mode = 0;  cnt = 0
   else if mode == 1:
       if c.lockm > th + (th >> 1):  mode = 2
   else if c.lockm > th:
       mode = 2
   else if weak == 0:
       cnt = cnt + 1
       if cnt >= 25 and g.fll_en and band == 0 and not e1:
           mode = 1;  cnt = 0;  c.fcnt = 192
           c.fcr = c.fdt = c.fsi = c.fsq = c.fpi = c.fpq = 0
   c.fll = mode + (weak << 2) + (gone << 3) + (cnt << 8)

A block is weak when its mean prompt power is below 1.25 times the noise
power, which a present signal of 30 dB-Hz (mean 2 ``nz``) gives in about 3%
of blocks and an absent one (mean ``nz``, deviation 0.22 ``nz``) in about 87%.
A weak block holds ``acc`` and the FLL step for the next 20 ms, and wait
mode does not count it. Two weak blocks in a row also stop the PLL and DLL
terms, so a signal that is gone for 500 ms leaves the channel coasting in
wait mode with ``acc`` held, and the PLL relocks from there when the signal
returns. We stop the loops only after the second weak block because a false
weak block at 30 dB-Hz, which would stop the PLL for 20 ms, raised the slip
rate of the floating-point loop model of the tracking tests from 0.09% to
0.175% of 800 ms runs at 20 Hz/s (20,000 runs each), while two false weak
blocks in a row come about once in 1,400 blocks.

Pull-in range and lock time
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop claims lock from a hand-off down to 33 dB-Hz. That is about where a
64 ms search dwell verifies. With 64 ms of non-coherent search, verification
tests of V = 20 ms (the register's limit), two of three tests, and a
threshold that gives a noise cell the same 2.0% chance per test as the
alpha of 2.5 of the detection trials gives at V = 3 (alpha = 1.51 at
V = 20), the
noncentral chi-square puts the chance of finding and verifying the signal at
82% at 33 dB-Hz, 92% at 33.5 dB-Hz and 47% at 32 dB-Hz. These figures take
3.5 dB of correlation loss (half a code bin, Doppler scalloping and 3-bit
quantization), the loss that puts the 10 ms search of the detection target
at 90% at 38.8 dB-Hz, 1.2 dB below its 40 dB-Hz figure as the Monte Carlo
margin of the architecture found. Below 33 dB-Hz a hand-off is possible, but
the loop makes no claim there.

From a hand-off 242 Hz or 100 Hz off, with a 20 Hz/s ramp, the channel
declares lock within 1.2 s at 35 dB-Hz and within 1.5 s at 33 dB-Hz, and
then holds it. A locked channel at 35 dB-Hz whose signal is gone for 500 ms
declares lock again within 0.3 s of the signal's return, without a pull-in.
Lock from a hand-off needs the lock metric above 1.5 times the threshold,
which takes at least five blocks of 20 ms, so even a strong signal locks
after more than 100 ms. The acquisition job's confirmation window
(``confirm_ms``) must therefore be at least 1.5 s for a signal at 33 dB-Hz to
confirm.

Code loop
~~~~~~~~~

.. code-block:: text

   pe = mul(I[2], I[2], 0) + mul(Q[2], Q[2], 0)
   pl = mul(I[4], I[4], 0) + mul(Q[4], Q[4], 0)
   D  = div(pe - pl, s << 3)
   aid = mul(r, A, 37)        A = 89246074 (L1) or 1195121335 (L5)
   code = satu((aid + c.cbase) + (gone ? 0 : mul(g.dll_k1, D, 8)), 32)
   c.dlld = D

For an E-L spacing of one chip ``pe - pl = 2 s e`` near the tracking point,
``e`` being the code error in chips (positive when the replica lags), so ``D``
is the code error in ``2^-14`` chip with a slope of one whatever the C/N0. The
divider limits it to four chips, well beyond the noise of a 30 dB-Hz dump
(about 0.75 chip), so the mean slope does not drop at low C/N0 as it would
with a limit of one chip. Away from the tracking point ``s`` follows the
prompt's power, which falls as ``(1 - |e|)^2``, so the gain grows by
``1 / (1 - |e|)^2`` (twice the small-signal gain at 0.3 chip) once ``pavg`` has
settled, and a pull-in from 0.3 chip runs faster than a linear loop of the
same bandwidth. ``A`` is ``round(2^37 / 1540)`` or
``round(2^37 / 115)``, so ``aid`` is the carrier rate scaled to chips. The
update sends ``(dump.ch, dump.gen, r mod 2^32, code)``.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

Before the checks below, the sign of ``I[3]`` is shifted into the history,
``c.nhs = ((c.nhs << 1) + (I[3] < 0 ? 1 : 0)) & 0xFFFFF`` (a value is negative
when below zero).

On L1, if ``locked(c)`` (before this dump), bit sync is not yet set, and the
sign of ``I[3]`` differs from the sign of ``c.pi``, the counter for ``c.bin``
goes up by one. If it reaches 32, bit sync is declared with edge ``c.bin``
(``c.sync = 32 + c.bin``), and the block and half-bit sums (``si``, ``sq``,
``wbp``, ``hs``, ``hm``, ``ha``) are cleared before this dump is added to them.

On L5 the pilot carries the NH20 code instead of data bits, so we look for the
whole code in the sign history. If bit sync is not yet set and ``c.nhs``
equals ``0x04D4E`` or ``0xFB2B1`` (the NH20 code
ending with its last chip in bit 0, or its complement), the counter for
``c.bin`` goes up by one. If it reaches 3, bit sync is declared with edge
``e = (c.bin + 1) mod 20`` (``c.sync = 32 + e``). This dump was NH chip 19, so
the six sums are cleared and the dump skips the block sums, the block end and
the half-cycle check and goes on with the lock state (alpha trackers). The
next dump is NH chip 0. Two different rotations of NH20 differ in at least 8
of the 20 signs, so a false match needs 8 sign errors at once, and random
signs match with a chance of ``2^-19`` per dump. The search does not wait for
lock, because the block lock metric of an L5 channel stays low until the NH
code is wiped off. A seeded L5 channel starts with bit sync and never
searches.

Position in the bit and NH wipe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``edge = c.sync mod 32`` and ``ph = (c.bin - edge) mod 20`` (0 to 19). On an L5
channel with bit sync set, the dump is multiplied by ``-1`` when bit ``ph`` of
the NH20 code ``0x72B20`` is one (bit 0 is the first NH chip, sequence
00000100110101001110). That gives ``Iw``, ``Qw``. Elsewhere ``Iw = I[3]`` and
``Qw = Q[3]``.

Block sums, C/N0 and lock metric
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   c.si += Iw;  c.sq += Qw
   c.wbp += mul(I[3], I[3], 0) + mul(Q[3], Q[3], 0)

When ``ph == 9``, after the sums above, ``c.li = c.si`` and ``c.lq = c.sq``.
When ``ph == 19`` a 20 ms block ends (aligned to the bit once bit sync is set):

.. code-block:: text

   ni = c.si >> 4;  nq = c.sq >> 4
   ni2 = mul(ni, ni, 0);  nq2 = mul(nq, nq, 0)
   wb = c.wbp >> 8;  wb20 = (wb << 4) + (wb << 2)
   npk = div(ni2 + nq2, wb20)                 NP / 20 in 2^-16 units
   ai = c.li >> 4;  aq = c.lq >> 4;  bi = (c.si - c.li) >> 4;  bq = (c.sq - c.lq) >> 4
   hd = (mul(ai, ai, 0) - mul(aq, aq, 0)) + (mul(bi, bi, 0) - mul(bq, bq, 0))
   hp = (mul(ai, ai, 0) + mul(aq, aq, 0)) + (mul(bi, bi, 0) + mul(bq, bq, 0))
   lk  = div(hd, hp)                          cos 2 phi in 2^-16 units
   c.mu = (c.mu < 0) ? npk : c.mu + ((npk - c.mu) >> 3)
   m20 = (c.mu << 4) + (c.mu << 2)
   num = m20 - 65536;  den = 1310720 - m20
   c.cn0 = 0                         if num <= 0
           65535                     if den <= 0
           satu(mul(log2(num) - log2(den), 197283, 24) + 7680, 16)   otherwise
   c.lockm = c.lockm + ((lk - c.lockm) >> 2)
   carrier mode checks (see Carrier modes)
   c.si = c.sq = c.wbp = 0

The lock metric adds the two 10 ms halves of the block non-coherently. Before
bit sync a data bit edge can fall anywhere in the block, and one in its
middle would leave the whole block sum near zero and ``lk`` near -1, which
throws a channel at 35 dB-Hz out of lock within a second. With halves the
edge costs one half at most.

C/N0 estimate
~~~~~~~~~~~~~

This is the narrow-band to wide-band power method with ``K = 20``:
``C/N0 = 10 log10((NP - 1) / (K - NP) / T)``, where ``197283`` is
``10 log10(2)`` times ``2^16`` and ``7680`` is 30 dB (``1 / T``) in
``2^-8`` dB.

Half-cycle check
~~~~~~~~~~~~~~~~

Only with bit sync set: ``c.hs += Iw`` and ``c.hm += mp``. When ``ph`` is 9
or 19, the half bit ends. It is valid if ``c.hm < 2 min(|c.hs|, 2^47 - 1)``
(the shift wraps), and then ``h`` is ``-1`` for ``c.hs < 0`` and ``+1``
otherwise, else ``h = 0``. Both sums are cleared. At ``ph == 9``
``c.ha = h``. At ``ph == 19``, if ``c.ha * h < 0`` the slip counter goes up
(``satu(c.slips + 1, 16)``), and ``c.ha = 0``. A Costas slip by half a cycle
in mid-bit flips the sign between the two halves of a strong bit, which is
what this catches.

Alpha trackers and sidelobe check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lock state is recomputed, ``L = locked(c)``, with the new ``lockm``. For
each tracked tap (all seven, or taps 2, 3 and 4 when ``EN_MPMON = 0``) the
tap's in-phase value is data-wiped with the sign of the prompt,
``x = (I[3] < 0) ? -I[k] : I[k]``, and

.. code-block:: text

   c.amp[k] = c.amp[k] + (((x << 8) - c.amp[k]) >> g.alpha_log2)

This is the alpha tracker of the thesis "Spread Spectrum Receiver
Architectures" (section 5.1.4, equation 5.4) with pole ``1 - 2^-k``, the data
decision being the prompt's sign in the same millisecond.

Then, with ``ap = c.amp[3]`` and ``amax`` the largest amplitude of the other
tracked taps, the sidelobe flag is set if ``L`` and ``(ap + (ap >> 3)) <
amax``. A prompt that is not the largest tap by an eighth means the channel
sits beside the correlation peak.

Confirmation and bookkeeping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

If ``L`` and confirmation is pending (``c.conf`` bit 4), ``o_confirm`` fires
with job ``c.conf mod 8`` and ``c.conf = 0``. Then
``c.bin = (c.bin + 1) mod 20``, ``c.pi, c.pq = I[3], Q[3]``,
``c.lastsc = dump.sc mod 2^48``, ``c.lastfrac = dump.code_frac``, and the
correlation record goes out with
``L`` and ``c.cn0``.

Galileo E1 updates
~~~~~~~~~~~~~~~~~~

A dump with ``dump.sig`` SIG_E1B or SIG_E1C runs the update program above
with the changes in this section. We write ``e1`` for such a dump, ``e1c``
for SIG_E1C, ``q`` for ``dump.quarter``, ``mv`` for ``dump.jump``, ``Ls``
for ``i_sec_len`` and ``Cs`` for ``i_sec_code``. Stale and partial dumps are
handled as on C/A. An E1 channel never runs the hand-off, seed or pull-in
parts of the engine, so it keeps its own values in state words that only
those parts use on C/A (see Channel state), and a reinit clears them.

Carrier decision. The Costas discriminator needs the sign of the data, and
a single E1 dump at 30 dB-Hz has an SNR of only 0.66 (see Half-chip moves),
so its own sign is wrong in about 13% of dumps and the mean slope of
``Q sign(I)`` falls to 0.75 of its noise-free value. The data symbol (E1-B)
and the secondary chip (E1-C) hold for a whole code period, so we take the
sign of the period's prompt sum up to and including the dump. The sum holds
one to four dumps, and the slope rises to 0.75, 0.89, 0.95 and 0.98 over the
four quarters (0.89 on average). The noise of ``qs`` stays the same, so the
discriminator's noise against its slope falls by ``20 log10(0.89 / 0.75)``,
about 1.5 dB, and the PLL's effective bandwidth comes closer to the
programmed one. A reported move adds nothing to ``c.psi``, as below, so the
dump after it decides on a shorter sum.

Noise constant. The signal power step uses ``NZ = 3735270``. A sample
component and the carrier table give the same factors as on C/A, but the BOC
replica changes sign in 3/8 of the samples (every mid-chip edge and half of
the chip edges) against 1/8 on C/A. Drawn at random code phases with the
weights of gnl_trk at the L1 code rate, the mean of ``h^2`` is 234.6 on C/A
and 192.0 on E1. The draw's C/A figure sits slightly below the 235.3 of the
C/A constant, so we apply the ratio of the two draws, 0.81835, to the C/A
constant rather than use the E1 figure alone. The same ``nz`` serves the weak
block test.

Code loop. The early and late taps sit at +64/256 and -64/256 chip in normal
use (see E1 channel configuration). The 4.092 Msps stream is a sum over a quarter
chip, and the replica's edge weights average the ideal replica over the same
span, so the correlation that the taps see is the ideal one smoothed by a
triangle of a quarter chip each side. For BOC(1,1) that peak is 0.75 high,
crosses zero near a third of a chip and has side peaks of -0.49 of the peak
at 0.573 chip. Near the tracking point ``pe - pl = K s e`` with ``K = 8.879``
at +-26/256 chip, where an unfiltered C/A peak at a one-chip spacing gives the
2 of the C/A code loop. On E1 the discriminator and the code rate are:

.. code-block:: text

   D   = mul(div(pe - pl, s << 3), 14762, 16)        14762 = round(2^17 / K)
   code = satu((aid + c.cbase) + ((gone or mv) ? 0 : mul(g.dll_k1, D, 8)), 32)
   c.dlld = D

The constant is fixed at the ``K`` of +-26/256, so at any other spacing ``D``
has a slope of ``K / 8.879`` chip per chip, and firmware scales ``dll_k1`` by
``8.879 / K`` to keep its bandwidth. ``K`` holds for a BOC(1,1) signal and
depends on the spacing as below. ``dv/bin/e1_loop_figures.py`` computes the
noise ratio, ``K`` and the move figures below.

.. list-table::
   :header-rows: 1

   * - Early and late (1/256 chip)
     - ``K``
     - ``K`` on E1-B, E1-C
     - Slope of ``D``
     - ``dll_k1`` for 1 Hz
   * - +-13
     - 5.614
     - 5.444, 5.788
     - 0.632
     - 104
   * - +-26
     - 8.879
     - 8.821, 8.938
     - 1
     - 66
   * - +-38
     - 9.583
     - 9.532, 9.633
     - 1.079
     - 61
   * - +-51
     - 8.186
     - 8.126, 8.243
     - 0.922
     - 72
   * - +-64
     - 5.333
     - 5.439, 5.217
     - 0.6006
     - 110
   * - +-85
     - 0.194
     - 0.418, -0.040
     - 0.022
     - none

At +-64 early and late sit where the filtered peak already bends towards its
zero crossing, so ``K`` falls to 5.333, ``D`` has a slope of 0.6006 and
``dll_k1 = round(66 / 0.6006) = 110`` programs 1.007 Hz. Note that the
spacing rule accepts +-85, where the filtered peak has flattened into
its zero crossing and the discriminator has almost no slope. A loop there
cannot hold the code, so firmware should stay at +-64 or below.

A dump with ``mv`` set that is neither stale nor partial reports a move. It
counts whatever else the dump does:

.. code-block:: text

   n = c.jumps & 65535
   c.jumps = min(n + 1, 65535) + (dump.jump_dir << 16)

Symbol timing. On E1 bit sync comes from the quarter index at the first full
dump. If bit 5 of ``c.sync`` is clear, then
``c.sync = 32 + (dump.sig << 7) + ((c.bin - q) mod 20)``, and nothing else of
the bit sync section runs, so ``ph = (c.bin - edge) mod 20`` gives
``ph mod 4 = q`` at that dump. A 20 ms block ends on quarter 3 and holds five
whole symbols or secondary chips. Bit sync is set by the first full dump
after a reinit, when every sum is still zero, so nothing is cleared.

Missed dumps. ``c.bin`` steps once per dump taken, but gnl_trk drops a dump
that finds its dump FIFO full, and ``ph`` would then fall behind the quarter
index for good. So every E1 dump, once ``ph`` is computed as above, counts
the dumps missed since the last one taken and moves ``ph`` and ``c.bin`` on
by that many:

.. code-block:: text

   d  = (q - ph) mod 4
   c.bin = (c.bin + d) mod 20
   if d > q:        c.psi = c.psq = 0
   if ph + d >= 20: c.si = c.sq = c.wbp = c.bve = c.bvl = c.np4 = c.hd4 = 0
   ph = (ph + d) mod 20

``d`` is 0 unless a dump was missed, and ``ph mod 4 = q`` holds again on
every dump, so blocks and code periods still end on quarter 3. For example,
if the dump at ``ph == 6`` (``q == 2``) is dropped, the next one arrives
with ``ph == 6`` and ``q == 3``, so ``d = 1`` and it is taken at
``ph == 7``. A missed dump adds nothing, so a code period or block that lost
one holds one dump less and ends as usual. Anything due on a missed dump
does not happen. ``d > q`` means that a code period's last dump was missed,
so that period takes no step of the secondary search and adds nothing to
``np4`` and ``hd4``, and its prompt sums are dropped so that they do not run
on into the next period. ``ph + d >= 20`` means that the block's last dump
was missed. The whole block is then dropped, with no block end, so ``c.mu``,
``c.cn0``, the lock metric, the carrier mode and the move counter keep their
values and the next block starts with this dump. A block that only lost
dumps ends as usual and steps the move counter, whose three sums
(``c.bve``, ``c.bvl`` and ``c.wbp``) lack the same dumps. The data decision comes
before this step, so the first dump after a missed period end still decides
on the old period's sum with its own prompt added. A missed dump at
``ph == 9`` leaves ``li`` and ``lq`` from the block before. The quarter index
cannot show four or more dumps missed in a row, and ``ph`` then falls behind
by whole code periods, so blocks still end on quarter 3.

Secondary wipe. With ``c.sec`` bit 5 set (the offset is known) an E1-C dump
has secondary chip ``j = dump.sec_count + (c.sec & 31)``, less ``Ls`` when at
or above it, and ``Iw, Qw = -I[3], -Q[3]`` when bit ``j`` of ``Cs`` is one.
``c.secchip = j``. Elsewhere on E1 ``Iw = I[3]`` and ``Qw = Q[3]``.

Block sums. A dump with ``mv`` set adds nothing to ``si``, ``sq``, ``wbp``
or the sums below (``li`` and ``lq`` are still copied at ``ph == 9``). Every
other E1 dump adds

.. code-block:: text

   c.psi = c.psi + I[3];  c.psq = c.psq + Q[3]
   c.bve = c.bve + (mul(I[1], I[1], 0) + mul(Q[1], Q[1], 0))
   c.bvl = c.bvl + (mul(I[5], I[5], 0) + mul(Q[5], Q[5], 0))

and at the end of every code period (``q == 3``), after those and whether or
not the dump reports a move:

.. code-block:: text

   pi = c.psi >> 4;  pq = c.psq >> 4
   c.np4 = c.np4 + (mul(pi, pi, 0) + mul(pq, pq, 0))
   c.hd4 = c.hd4 + (mul(pi, pi, 0) - mul(pq, pq, 0))

Block end. E1-C with ``c.sec`` bit 5 set keeps the C/A block end, because its
wiped prompt is coherent over the whole block. Every other E1 block combines
its five code periods non-coherently, and its ``npk`` and ``lk`` replace
those of C/A:

.. code-block:: text

   wb  = c.wbp >> 8
   n4  = div(c.np4, wb << 2)                  NP / 4 of the code periods
   npk = max(mul(n4, 83012, 16) - 17476, 0)   mapped onto NP / 20
   lk  = div(c.hd4, c.np4)                    cos 2 phi in 2^-16 units

With ``g`` the SNR of one dump, the code periods' ratio has the mean
``NP4 = (4g + 1) / (g + 1)`` and twenty dumps' ``NP20 = (20g + 1) / (g + 1)``,
so ``NP20 = 1 + (19 / 3) (NP4 - 1)``. ``83012`` and ``17476`` are
``round(2^16 76 / 60)`` and ``round(2^16 16 / 60)``, and the C/A lines that
follow then estimate the same ``g``. The floor at 0 keeps ``c.mu`` from
turning negative on noise. ``c.mu``, ``c.cn0``, the lock metric, the weak
test and the carrier modes are those of C/A, except that an E1 channel never
returns to pull-in. The move counter steps after the carrier mode, with
``L`` the new ``locked(c)`` and ``lim = i_jump_limit``:

.. code-block:: text

   jmp = 0;  dir = JUMP_EARLY
   if L:
       up = max(c.bve, c.bvl) > c.wbp
       c.bump = up ? min(c.bump + 1, 15) : max(c.bump - 1, 0)
       if lim != 0 and c.bump >= lim:
           jmp = 1;  dir = (c.bve > c.bvl) ? JUMP_EARLY : JUMP_LATE;  c.bump = 0
   c.bve = c.bvl = c.np4 = c.hd4 = 0

Secondary search. An E1-C dump with ``q == 3`` and ``Ls >= 2`` whose
``c.sec`` bit 5 is clear then takes one step with the period's sign
``b = (c.psi < 0)`` and ``k = dump.sec_count``. Offsets are candidates in two
masks, ``c.s0`` for a prompt in phase with the code and ``c.s1`` for one in
antiphase, and ``c.scnt`` counts the code periods of the current search:

.. code-block:: text

   mask = (1 << Ls) - 1
   cd   = Cs & mask
   m    = ((cd >> k) | (cd << (Ls - k))) & mask      bit o: code chip (k + o) mod Ls
   a    = b ? m : mask - m
   if c.scnt == 0:  c.s0 = mask;  c.s1 = mask
   c.s0 = c.s0 & a;  c.s1 = c.s1 & (mask - a)
   c.scnt = min(c.scnt + 1, 32)
   x = c.s0 | c.s1;  o = log2(x) >> 16
   if x == 0:  c.scnt = 0
   else if c.scnt == 32 and ph == 19 and x == 1 << o:  c.sec = 32 + o

Then, on every E1 dump with ``q == 3``, ``c.psi = c.psq = 0``. A candidate
survives only while every period sign agrees with the code at its offset, so
an error empties both masks and the search starts again. The secondary code
of E1-C (25 chips) differs from each of its rotations in at least 11 signs,
so only the true offset survives a search of 32 periods, and noise alone
leaves exactly one of the 50 candidates in about one search in 10^8. The
offset is taken at a block end, so the first block that is wiped starts
after it. With a clean signal sync comes at the first block end after 32 full
code periods, 128 to 144 ms after the first full dump. ``c.scnt`` counts
the code period ends taken, so with missed dumps sync comes at the first
block end taken after 32 of them, a block later when the missed dump was
the block end that would have taken the offset. The wipe takes the chip
from ``dump.sec_count``, which counts on in gnl_trk through dropped dumps,
so once the offset is known a drop costs only the dumps missed. An ``Ls``
below 2 means no secondary code, and ``c.sec`` stays 0.

Update. On E1 the update goes out at this point, after the block end, with
``jump = jmp``, ``jump_dir = dir``, ``sec_known = (c.sec >> 5) & 1`` and
``sec_offset = c.sec & 31``. The half-cycle check does not run on E1, and the
alpha trackers, the sidelobe check and the bookkeeping follow as on C/A.

Half-chip moves
~~~~~~~~~~~~~~~

We derive the counter's figures for an E1-C (CBOC) signal of the given C/N0
at the antenna, with the correlation above and the tap noise of the BOC
replica, which is correlated between taps as the replica's own correlation.
The requantizer's loss is left out. A tap then has an SNR of
``C/N0 T R(tau)^2 / 0.75`` per millisecond, ``R`` being the peak above
(0.703 high for CBOC against the BOC replica). At 30 dB-Hz on the main peak
``P`` has 0.66 per millisecond and each very early or very late tap about
0.17, and a block steps up when the larger of two noisy sums of 20 such
values beats the prompt's. On a side peak the DLL settles where early minus
late crosses zero beyond the side peak, 0.576 chip from the main peak, and
the very early tap then sits 0.076 chip from it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Up-probability per block, main peak, 30 dB-Hz
     - 0.126
   * - Up-probability per block, side peak, 35 dB-Hz
     - 0.997
   * - Mean locked blocks from 0 to the limit of 6, main peak, 30 dB-Hz
     - 175,000 (about one hour in lock)
   * - Mean locked blocks from 0 to the limit of 6, side peak, 35 dB-Hz
     - 6.03
   * - Locked blocks from 0 to the limit, side peak, 35 dB-Hz, 1 in 10^4 more than
     - 10

The up-probabilities come from 400,000 simulated blocks each, with a
standard error below 0.0006, and the passage times from the counter's
Markov chain (up with probability ``p``, down or held at 0 otherwise). Both
count locked block ends only, because the counter holds in a block that ends
without lock. The escape time is therefore given in locked blocks, and the
first locked block end already steps. On a side peak that keeps its lock the
request comes with the sixth locked block end, 100 ms after the first, in
most runs, and with the tenth (180 ms after the first) in all but one run in
10^4. The move lands in the dump two after the request and puts the replica
0.076 chip from the main peak, inside the discriminator's linear range
(about 0.15 chip). At 35 dB-Hz a side peak's prompt is about 6 dB below the
main peak's, so a channel there can lose its lock for a few blocks, which
lengthens the escape in milliseconds by those blocks.

These figures hold for the +-26/256 pair of the loop tests. At the
recommended +-64/256 the side-peak lock point moves out to 0.626 chip, so the
very early tap sits 0.126 chip from the main peak. The up-probability on the
side peak at 35 dB-Hz falls to 0.976, the mean escape to 6.27 locked blocks
and the 1 in 10^4 bound to 12 locked blocks. The move then lands 0.126 chip
from the main peak, inside the linear range of the wider pair (0.13 chip)
and well inside the main peak's pull-in, which reaches 0.5 chip. The loop
tests hold the side peak at +-26/256 only, so these +-64/256 figures come
from ``dv/bin/e1_loop_figures.py`` alone.

E1 channel configuration
~~~~~~~~~~~~~~~~~~~~~~~~

The reset loop configuration is set for C/A, and an E1 channel needs its own.
We recommend the values below, which the host writes before the start (the
register words are in the interface specification).

.. list-table::
   :header-rows: 1

   * - Field
     - E1
     - L1 reset
   * - early and late taps
     - +64, -64
     - +128, -128 (refused on E1)
   * - ``pll_k1``, ``pll_k2``
     - 3211, 7684 (16 Hz)
     - 3612, 9725 (18 Hz)
   * - ``dll_k1``
     - 110 (1.007 Hz at +-64)
     - 66
   * - ``lock_thresh``
     - 22938 (0.35)
     - 32768 (0.5)
   * - ``fll_en``
     - 0
     - 1
   * - ``fll_k1``, ``alpha_log2``
     - 1312, 5
     - 1312, 5

Taps. At +-64/256 early and late lie exactly two samples apart, so each
sample meets the same stretch of the BOC waveform in both taps and the zero
of early minus late stays on the peak wherever the sample grid falls on the
chips. A narrower pair settles off the peak by an amount that depends on the
grid phase (up to 0.030 chip at +-26, as ``make test-track_e1_30dbhz``
prints it), and a channel with little code Doppler keeps the same grid phase
for seconds and follows that bias. The
price is noise. The textbook BOC(1,1) jitter at an early-minus-late spacing
``D`` grows with ``(D / 3) (1 + 2 / (T C/N0 (2 - 3 D)))``, which gives 0.0204
chip at 0.5 chip, 1 Hz and 30 dB-Hz, against 0.0091 chip at 0.2 chip. Both
are far inside the 0.05 chip target. ``dll_k1`` follows from the table in
Galileo E1 updates.

Carrier loop. At 30 dB-Hz an E1 prompt has an SNR of 0.66 per dump, which is
1.8 dB below a C/A prompt, so the PLL runs near its threshold. The thermal
phase jitter ``sigma^2 = Bn / C (1 + 1 / (2 T C))`` with ``C = 660`` Hz is 12.6
degrees at 18 Hz and 11.8 degrees at 16 Hz. The channel also starts with
``acc = 0``, and ``acc`` integrates only in lock, so until the third
integrator has learned the Doppler rate the loop lags a 20 Hz/s ramp by
``20 / (pll_k2 1000 / (16 R))`` cycles, where ``R = 2^32 / 4.092e6`` rate
units per hertz. That is 0.035 cycle at 18 Hz, 0.044 at 16 Hz and 0.078 at
12 Hz, and the lag lowers the lock metric too. A narrower loop trades
noise for this lag, and between 14 and 18 Hz the two balance. At 12 Hz with
the reset threshold, 26 of 240 runs never reached lock and every one of them
slipped (with the single-dump decision described in Galileo E1 updates).

Lock threshold. Outside the E1-C pilot, an E1 block's lock metric is
non-coherent over five code periods. At 30 dB-Hz it has a mean of 0.71 at no
phase error and 0.62 at 15 degrees, with a standard deviation of about 0.2
per block. The metric filter reaches 0.5 only after about six blocks
(120 ms), during which the ramp lag builds, and 0.35 after three. Lock at
0.35 starts ``acc`` about 60 ms after the start, and the drop point of
0.175 lies four standard deviations of the filtered metric below its mean.
The weak test and the coasting that follows two weak blocks do not depend on
the threshold. The low threshold costs false locks on noise, as the next
section shows.

The table gives carrier slips of 800 ms runs at 30 dB-Hz under a 20 Hz/s
ramp, started at the true phase and rates as in the tracking target, on the
model with model-made CBOC dumps. A run slips when its carrier phase error
moves half a cycle from the start. We state a slip rate of 0.42% of such runs
for the E1 configuration, and ``loop_e1_slip_30`` holds its 480 runs to it.
At that rate the twelve runs of the tracking target all come through without
a slip with a probability of ``0.9958^12``, about 0.95.
The rows with the reset loop come from the same generator
(``gen_loop.py e1_slip --loop reset --spacing 26`` or ``64``,
``--model-runs 480 --seed 301``).

.. list-table::
   :header-rows: 1

   * - Setting
     - Runs
     - Slips
   * - E1 configuration (``make test-loop_e1_slip_30``)
     - 480
     - 1
   * - L1 reset loop, +-26/256
     - 480
     - 1
   * - L1 reset loop, +-64/256 and ``dll_k1 = 110``
     - 480
     - 2

The data decision of Galileo E1 updates does most of the work. With the
single dump's own sign as the decision, the same kinds of runs slipped in
3.5% (reset loop, +-26/256) and 1.7% (E1 configuration), most of them 150 to
300 ms after the start, while ``acc`` was still learning the ramp. With the
period's sum, 480 runs cannot tell the E1 loop words from the reset ones, and
we keep the E1 words for the earlier lock and the lower phase noise argued
above. The RMS code error after 500 ms is 0.0182 chip in
``loop_e1_slip_30``, 0.87 times the textbook figure (0.0208 chip) at the
1.038 Hz that ``loop_e1_bn_30`` measures.

False lock on noise
~~~~~~~~~~~~~~~~~~~

Without a signal the prompt sums of the code periods are circular Gaussian
whatever the carrier loop does (on noise the E1-C secondary search almost
never finds an offset), so ``(lk + 1) / 2`` follows a Beta(5/2, 5/2) distribution (two
chi-square sums of five degrees each). ``lk`` then has a mean of 0 and a
deviation of 0.41, and the filtered metric a deviation of 0.154. We treat the
filtered metric and the carrier mode as one Markov chain over 20 ms blocks,
which ``dv/bin/e1_loop_figures.py --noise-lock`` solves on cells of 1/800. The
filtered metric lies above 0.35 in 1.0% of blocks, but a channel that has
declared lock keeps it until the metric falls below 0.175, so a channel
without a signal reports lock in 2.0% of its blocks. A false lock starts once
in 168 blocks (every 3.4 s) and lasts 3.4 blocks (69 ms) on average, one in
100 lasts 11 blocks or more and one in 10^4 21 or more. The L1 reset threshold
of 0.5 gives one false lock in 6,160 blocks (about two minutes).

The measured columns come from the bit-exact model on noise-only E1-B and
E1-C dumps with the E1 configuration, the reset column with only
``lock_thresh`` changed. Eight runs of 250 s (99,920 blocks after the first
200 ms of each) and eight of 500 s (199,920 blocks) were played by
``gen_loop.py e1_falselock --ms 20 --model-runs 8 --settle 200`` with
``--model-ms 250000 --seed 401`` and ``--loop reset --model-ms 500000
--seed 402``. ``make test-loop_e1_falselock`` holds the E1 figures on four
channels of 2 s through the engine and eight runs of 50 s on the model
(20,280 blocks), which gives bounds of 35% on the lock fraction and 30% on
the false locks at 99.9%. It measured 1.81% of blocks in lock and 104 false
locks (1 in 195 blocks) of 3.5 blocks on average, against 1.32% to 2.76%
and 86 to 158.

.. list-table::
   :header-rows: 1

   * - Figure
     - 0.35, computed
     - 0.35, measured
     - 0.5, computed
     - 0.5, measured
   * - Blocks with the filtered metric above the threshold
     - 1.00%
     - 0.94%
     - 0.020%
     - 0.021%
   * - Blocks in lock
     - 2.04%
     - 2.00%
     - 0.054%
     - 0.057%
   * - False locks
     - 1 in 168 blocks
     - 582, 1 in 172 blocks
     - 1 in 6,160 blocks
     - 35, 1 in 5,710 blocks
   * - Mean false lock
     - 3.43 blocks
     - 3.44 blocks
     - 3.31 blocks
     - 3.26 blocks

This is a weakness of the receiver with the recommended configuration, not a
fault of the engine, which does what this page specifies. Firmware has to
allow for it. An E1 channel whose signal is blocked, or that was started
where there is none, reports lock for about 70 ms every few seconds, with a
C/N0 that stayed below 22 dB-Hz in every false lock of the test. ``locked`` alone is therefore no
proof of a signal on E1. Firmware should also ask for a C/N0 above about
25 dB-Hz, or for a lock held longer than 500 ms. Each false lock also lets
``acc`` integrate the phase error of noise, and ``acc`` keeps its value when
the lock drops, so a channel left on noise gathers a false Doppler rate and
its carrier runs away. After 250 s on noise the eight E1 runs above held
rates of 6 to 50 Hz/s (35 Hz/s RMS) and carrier offsets of 0.2 to 9.9 kHz
(6.4 kHz RMS), and each had asked for 14 to 23 half-chip moves.
With the reset threshold the eight runs of 500 s held 0 to 10 Hz/s (6.0 Hz/s
RMS) and 0.02 to 3.8 kHz (1.9 kHz RMS), so the higher threshold slows the
run-away but does not remove it. Firmware should therefore stop or restart
an E1 channel that has shown no C/N0 above its floor for a few seconds,
rather than leave it coasting.

Reinit program
--------------

With ``rc``, ``kc`` the committed carrier and code rates (``rc`` signed 32-bit,
``kc`` unsigned) and the new generation:

.. code-block:: text

   c.gen = gen;  c.rate = rc;  c.freq = rc << 8
   c.cbase = kc - mul(rc, A, 37)
   c.mu = -1;  c.samp = 4096
   c.fll = (c.conf & 32) ? 1 : 0        pull-in after a hand-off start
   every other word zero, except:
   c.sync = (c.sync & 64) ? (c.sync & 63) : 0
   c.conf = (c.conf & 32) ? (16 + (c.conf & 7)) : 0

So a start that follows a hand-off arms the confirmation, and a start that
follows a seed keeps the seeded bit sync and edge. Any other reinit clears
both, and so does the first reinit of a channel after a core reset (see
Reset). The phases of ``i_reinit_nco`` are not used.

Keep reinit
~~~~~~~~~~~

A configuration commit changes taps, loop gains and record options, but the
rates and the signal stay, so the loop carries on where it was. gnl_time sends
a keep reinit (``i_reinit_keep`` set, ``i_reinit_nco`` zero) in the first
cycle it offers the commit to gnl_trk, as it sends the full reinit of an NCO
commit. The keep program only sets ``c.gen = gen``. Filters, lock, C/N0, bit
sync, the E1 secondary offset and the move counter all carry over, and the
new gains apply from the next dump (see Configuration). Elsewhere on this page
a reinit means a full reinit.

The commit applies at the channel's next dump boundary, so dumps of the old
generation still reach the engine after the keep: the one that ends at that
boundary, and one that may still wait in gnl_trk's dump FIFO. Under the rule
of Stale and partial dumps both are current, so the position in the bit and
the block sums stay aligned with the signal. Their updates carry the old
generation and gnl_trk drops them, which leaves the NCO on its rates for the
two intervals after the boundary, and a move requested in one of them is lost
with it. The first dump of the new generation closes the loop again.

For example, a channel at generation 6 takes a configuration commit with
generation 7. ``c.gen`` becomes 7 and ``base`` stays 6, so the two dumps of
generation 6 still due update the state as usual. Their updates go out with
generation 6 and are dropped, and the update of the first dump of generation
7 is applied.

A full reinit that arrives while a keep of its channel waits replaces it,
because its generation is newer. A keep that arrives while a full reinit
waits leaves that in place. The engine runs the full reinit first and the
keep after it, so the channel starts from the full reinit's rates with the
keep's generation, and ``base`` is the full reinit's generation.

Hand-off program
----------------

A hand-off gives the code bin ``b`` (half chips of code phase at the snapshot's
first sample ``snap_sc``), the Doppler bin ``d`` and the job's centre rate
``cr`` (cycles per 2.046 Msps sample times ``2^32``). The SC at the cycle the
hand-off is taken is ``sc``.

.. code-block:: text

   r  = sat((((cr << 7) + mul(d, 130150524, 0)) + 128) >> 8, 32)
   a  = mul(r, 89246074, 37);  k = 2^30 + a
   E  = clamp(sc - snap_sc, 0, 2^28 - 1)        64-bit difference
   j1 = mul(E >> 3, 859833141, 42) + 4           j1 = floor(E / 40920) + 4
   N0 = mul(j1, 4092, 0) - 2 b                  samples to the epoch
   X  = (N0 << 16) - mul(N0, a, 14)             same, Doppler-corrected, 2^-16
   ns = ((X + 131071) >> 17) << 1               first pair at or after it
   dl = (ns << 16) - X
   code_frac  = mul(dl, a, 16) + (dl << 14)
   carr_phase = mull(r, ns) mod 2^32
   start_sc   = snap_sc + 10 ns

``130150524`` is ``round(2^40 / 8448)``, one 484.375 Hz bin in rate units
times ``2^8``, and ``859833141`` is ``ceil(2^42 / 5115)``. The code rate is
``k = 2^30 (1 + f / 1575.42 MHz)`` to within a unit, and ``r`` matches
``f / 4.092 MHz * 2^32`` to within 0.5 plus the bin constant's rounding.

The start is the pair after code epoch ``j1 - 1``, counted from the first
epoch after ``snap_sc``. With ``E`` below the clamp, that epoch lies more than
2 ms and at most 4 ms after ``sc``, less the Doppler share ``f / 1575.42 MHz``
of the elapsed time (6.3 us per second at 10 kHz). The channel starts at chip 0 with the predicted
fraction ``code_frac`` (below half a chip) and ``carr_phase``, which counts
from zero at ``snap_sc`` because acquisition gives no carrier phase. The
prediction uses ``n = N0 (1 - a / 2^30)`` for ``N0 / (1 + a / 2^30)``, which
is off by less than ``N0 (a / 2^30)^2``, under 0.001 sample for any
elapsed time below the clamp. A stale hand-off (elapsed time at the clamp)
produces a start in the past, which gnl_time refuses.

``o_start`` carries the job, the channel, the channel's current generation,
the four NCO values and ``start_sc``, with ``refused = 0``. The program also
sets the channel's ``conf`` to ``32 + job``, so the reinit that follows the
start arms the confirmation.

Seed program
------------

A seed copies an L1 channel to an L5 channel. It is refused if the L1 channel
has no bit sync or the build has ``EN_L5 = 0``. A refusal is an ``o_start``
with ``refused = 1``, the L5 channel and generation from the request, zero
NCO values and ``start_sc = sc``. Otherwise, with ``c`` the L1 channel's state
and ``bias`` the request's ``code_bias`` (signed, L5 chips times ``2^16``, the
L5 code phase at the L1 epoch, ``|bias|`` below 5115 chips):

.. code-block:: text

   r5 = mul(c.rate, 320728077, 31)              23/154 of the L1 rate
   a5 = mul(r5, 1195121335, 37);  k5 = 2^31 + a5
   h  = c.lastsc mod 4                          0, or 2 after a split L1 epoch
   E  = satu((sc mod 2^48) - (c.lastsc - h), 28)    difference wraps at 48 bits
   j1 = mul(E >> 3, 859833141, 42) + 4
   N0 = ((((mul(j1, 10230, 0) << 16) - bias) << 1) - mul(c.lastfrac, 20, 16)) + (h << 15)
   X  = N0 - mul(N0 >> 16, a5, 15)
   ns = ((X + 131071) >> 17) << 1
   dl = (ns << 16) - X
   code_frac  = mul(dl, a5, 16) + (dl << 15)
   carr_phase = mull(r5, ns) mod 2^32
   start_sc   = sc + ((ns << 1) - E)

``320728077`` is ``round(2^31 * 23 / 154)``: the carrier scales by 115/154 and
the sample rate by 1/5. ``dump.sc`` is the first sample after the L1 epoch and
``lastfrac`` its code fraction, below the code rate (under ``2^31``), so the
epoch itself lay ``4 lastfrac / 2^32`` L1 samples, or ``20 lastfrac / 2^32``
L5 samples, earlier. When the epoch falls inside an L1 pair, ``lastsc`` is
that pair's second sample, which is 2 mod 4 and so halfway through an L5
pair. We count from the L5 pair boundary at or before the dump,
``lastsc - h``, which lies ``h / 2`` L5 samples before ``lastsc``. ``N0``
counts L5 samples times ``2^16`` from that boundary to the L5 epoch at the
nominal code rate, and ``X`` the same at the seeded rate. ``ns`` rounds
``X`` up to whole L5 pairs, so ``start_sc`` is the first L5 pair boundary (a
multiple of 4 SC) at or after the epoch, with the code at chip 0 and less
than one chip of fraction.

The seed must meet this bound. Take the L1 channel's code phase at
``lastsc`` and its carrier rate as exact, the L5 Doppler as 115/154 of the
L1 Doppler and the L5 code phase at the L1 epoch as ``bias``. Then the
start's code phase (chip 0 plus ``code_frac`` at ``start_sc``) must lie
within 0.02 L5 chip of the true L5 phase at ``start_sc``, for any ``E``
below 40,920,000 (one second). The arithmetic alone stays below 0.0001 chip
for a seed a few milliseconds after the dump and below 0.005 chip at one
second (``loop_seed_split`` measured 0.00455), because the first-order rate
correction in ``X`` and the truncation of ``a5`` grow with the elapsed time.
An error of the L1 replica adds ten times itself in L5 chips. The bound
keeps the L5 replica close to the peak, so the channel tracks from its first
dump on the reset gains. A start one L5 sample away from this one is half a
chip off, at the edge of the discriminator's linear range.

The NH phase comes from the L1 bit edge. With ``u = (c.bin - edge) mod 20``,
``x = u + j1 + 1`` and ``nh = x - 20 mul(x, 52429, 20)`` (that is ``x mod
20``), the L5 channel's ``sync`` word is set to ``96 + e5`` with
``e5 = (20 - nh) mod 20``. After the start's reinit the L5 channel has bit
sync, and its first full dump is NH chip ``nh``.

Status program
--------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``locked``
     - ``locked(c)``, the carrier mode is lock
   * - ``bit_sync``
     - bit 5 of ``c.sync``
   * - ``false_lock``
     - sidelobe flag
   * - ``cn0``
     - ``c.cn0``, ``2^-8`` dB-Hz
   * - ``slips``
     - ``c.slips``
   * - ``prompt_i``, ``prompt_q``
     - last prompt
   * - ``carr_rate``
     - ``c.rate``
   * - ``code_phase``
     - ``c.dlld``, the last DLL discriminator (code error) in ``2^-14`` chip, sign-extended
   * - ``tap_amp[k]``
     - ``sat(c.amp[k] >> 12, 16)``, in units of 16 tap counts
   * - ``mp_asym``
     - ``sat((((a4 + a5) + a6) - ((a0 + a1) + a2)) >> 12, 16)``

``mp_asym`` is late minus early amplitude. A reflection, which arrives late,
makes it positive. With ``EN_MPMON = 0`` the outer amplitudes stay zero.

On a channel whose ``sync`` bits 8:7 are not zero (an E1 channel after its
first full dump) the E1 fields are ``jumps = c.jumps & 65535``,
``jump_dir = (c.jumps >> 16) & 1``, ``bump = c.bump``,
``sec_known = (c.sec >> 5) & 1`` and ``sec_chip = c.secchip``. On every
other channel they are zero.

Cycles
------

The table is written as assembler source (``rtl/loop/gnl_loop_ucode.uasm``),
one micro-operation a line in program order, with a label on every branch
target and task entry point. ``make ucode`` runs ``dv/bin/gen_ucode.py``,
which gives the entries their addresses and writes the table
(``gnl_loop_ucode.sv``) and the entry points (``gnl_loop_ucode_pkg.sv``).
Entries can therefore be inserted anywhere without renumbering, and
``make lint`` fails when the committed table differs from the assembler's
output.

The update program has 802 entries, with branches that skip the block end,
the bit and NH sync search, the pull-in step and the outer taps, and that
take an E1 dump through its own sections. Within each commented group of the
table the entries are ordered so that independent operations fill the
latency of the one before, because every dependent ALU operation otherwise
waits four cycles for its operand. The table has room for 2,048 entries
(``PC_W = 11``). The interval between dumps taken back to back, measured in
the testbench with the stimulus of the named tests:

.. list-table::
   :header-rows: 1

   * - Build and stimulus
     - Mean
     - Max
     - Budget
   * - Full build, ``loop_track`` (40 dB-Hz, 1,500 dumps)
     - 569
     - 860
     - 6,800
   * - Full build, ``loop_track_bp`` (40% backpressure on ``o_upd``, 400 dumps)
     - 550
     - 750
     - 6,800
   * - ``EN_L5 = 0``, ``EN_MPMON = 0``, ``loop_track_l1only`` (600 dumps)
     - 519
     - 818
     - 6,800
   * - Full build at the shipped size, ``loop_e1_mix`` (16 C/A, 16 E1-B, 16 E1-C and 24 L5 channels, 40 dB-Hz, 28,800 dumps)
     - 611
     - 1,007
     - 6,800
   * - Full build, ``loop_e1_track`` (C/A, E1-B, E1-C and L5 channels, 6,000 dumps)
     - 618
     - 1,007
     - 6,800

With E1 channels the longest update is an E1-C dump that ends a block and
takes the secondary offset, which runs the E1 block end, the move counter and
the whole search. Among C/A updates the longest is a dump in pull-in mode
that ends both an 8 ms FLL block and a 20 ms block. It runs all five
divisions of the update and the CORDIC twice, and a cycle trace of the
``loop_fll_pullin`` stimulus put it at 845 cycles before the E1 sections were
added, which cost a C/A update 5 to 13 cycles. The E1 data decision costs
every update about 10 cycles more, and the missed-dump step of an E1 update
about 30. 72 channels at 1,007 cycles use about 72,500 of the 491,040
cycles in a millisecond.

Verification
------------

The testbench in dv/unit/loop plays command files through the engine and
compares every update, correlation record, confirmation, start and status
read with the model in loop_model.py, written from this page. Dumps come from
a simulated channel (a Doppler ramp, Gaussian noise on every tap, data bits),
and in the tracking tests the model's own updates steer the simulated NCO
with the one-epoch delay of gnl_trk. A check script then holds the results to
floating-point expectations.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``loop_track``
     - 1,500 closed-loop updates at 40 dB-Hz with a 20 Hz/s ramp, bit for bit, and the cycles per update
   * - ``loop_track_bp``
     - the same under 40% backpressure on updates and starts
   * - ``loop_track_l1only``
     - the ``EN_L5 = 0``, ``EN_MPMON = 0`` build
   * - ``loop_gen``
     - stale generations dropped, the partial dump skipped, the 4-bit wrap
   * - ``loop_keep``
     - keep reinits on C/A, E1-B, E1-C and L5 channels that track, with the
       status unchanged across each, old-generation dumps still taken, a full
       reinit waiting beside a keep, a keep replaced by a full reinit, and a
       wrap of the generation
   * - ``loop_handoff``
     - ten hand-offs against floating point (rates, start rule, code and carrier phase)
   * - ``loop_cn0``
     - C/N0 within 1 dB at 30 dB-Hz and 0.75 dB at 40 and 45 dB-Hz, lock and bit sync, and no lock on noise
   * - ``loop_alpha``, ``loop_alpha_mp0``
     - alpha tracker amplitudes within 3.5 standard deviations of the true profile for k = 2, 5 and 8
   * - ``loop_seed``
     - refusal before bit sync, then two seeds against the 115/154 Doppler and the start rule
   * - ``loop_reset``
     - three resets in mid-traffic, a dump offered in the first cycle after reset, tracking again afterwards
   * - ``loop_reset_sweep``, ``loop_reset_sweep_l1only``
     - host starts in random order during the reset sweep, after power-up with random state words, after a core
       reset that follows hand-offs and after a second reset in mid-sweep, with every status and record as from
       cleared loop state (both builds)
   * - ``loop_bn_30``, ``loop_bn_35``, ``loop_bn_45``
     - DLL noise bandwidth at 30, 35 and 45 dB-Hz within 25% of the programmed value, from long runs on model-made dumps
   * - ``loop_fll_pullin``
     - four hand-offs at 35 dB-Hz started 30 Hz off lock and stay locked
   * - ``loop_pullin_35_242``, ``loop_pullin_35_100``, ``loop_pullin_33_242``, ``loop_pullin_33_100``
     - 20 hand-offs each, 242 or 100 Hz off with a 20 Hz/s ramp, lock within 1.2 s at 35 dB-Hz and 1.5 s at 33 dB-Hz, held for 1 s
   * - ``loop_outage_35``
     - locked channels at 35 dB-Hz lose the signal for 500 ms, coast by the state table, and lock again within 0.3 s of its return
   * - ``loop_reset_gains``
     - host starts on both bands with the reset configuration of their band lock and track
   * - ``loop_halfslip``
     - a half-cycle slip at mid-bit after bit sync is counted once
   * - ``loop_bitsync``
     - L1 bit sync with the data edge on bins 7, 15, 3 and 19
   * - ``loop_sidelobe``
     - replicas held 0.5 and 0.75 chip off the peak set the sidelobe flag and 0.25 chip does not
   * - ``loop_seed_l5``
     - seeded L5 starts on a noise-free signal within 0.02 L5 chip of the true phase
   * - ``loop_seed_split``
     - eight seeds each from dumps at SC 0 and 2 mod 4, up to one second after the dump, every start on an L5 pair and within 0.02 L5 chip of the signal there
   * - ``loop_l5_nh``
     - a host-started L5 channel finds its NH phase and reports C/N0
   * - ``loop_e1_track``, ``loop_e1_mix``
     - C/A, E1-B, E1-C and L5 channels back to back, bit for bit, with the cycles per update (``loop_e1_mix`` at the shipped size)
   * - ``loop_e1_sec``
     - the E1-C secondary offset found and wiped, again after NCO commits, for code lengths 25, 32, 1 and 0
   * - ``loop_e1_symbols``
     - E1-B symbol timing from the quarter index
   * - ``loop_e1_drop``
     - E1-C and E1-B channels that miss one or two dumps inside a code period, at a period end, at a block end
       and at the dump that would take the offset, before and after the secondary sync, with the block ends
       and the offset held to the signal's own timing
   * - ``loop_e1_jump``
     - moves requested from either side peak, reported moves counted and left out of the DLL term and the sums, stale and C/A dumps, the limit 0, reinit of the E1 status
   * - ``loop_e1_escape``
     - 20 runs started on either side peak at 35 dB-Hz reach the main peak within 10 locked blocks (+-26/256, L1 reset loop)
   * - ``loop_e1_bump_main30``, ``loop_e1_bump_side35``
     - the move counter's up-probability per block against 0.126 and 0.997 (+-26/256)
   * - ``loop_e1_bn_30``, ``loop_e1_bn_35``, ``loop_e1_bn_45``
     - E1 DLL noise bandwidth within 25% of the programmed value, with the E1 configuration (+-64/256, ``dll_k1 = 110``, 1.007 Hz) and moves off
   * - ``loop_e1_slip_30``
     - carrier slips of 480 runs of 800 ms at 30 dB-Hz and 20 Hz/s with the E1 configuration, 16 of them through the engine, against the stated rate
   * - ``loop_e1_falselock``
     - E1-B and E1-C channels on noise alone with the E1 configuration, 8,000 dumps through the engine and 400,000 on the model, the blocks in lock and the false locks against False lock on noise

Limits
------

* The seed takes the L1 code rate as exactly a quarter chip per sample when
  it places the epoch before ``dump.sc``. The error is below ``10^-5`` sample.
* The noise power ``NZ`` assumes the level loop's nominal outer share, no
  blanking and a chip edge between differing chips in half of the chips.
  Blanked samples lower the true noise, so ``s`` then reads low and both
  loop gains rise, by a factor of about two when the blanked share of the
  noise power equals the signal power.
* Taps with another noise level, for example from a testbench that sets its
  own tap noise, shift ``s`` by the difference, so the loop gains no longer
  match the programmed bandwidths. A tap noise of ``sqrt(nz / 2)`` per
  component (24,171 at L1, 51,620 at L5) matches the receiver.
* The weak-block test uses the same ``nz`` as the loop gains, so a testbench
  with another tap noise moves its threshold too.
* The hand-off treats the acquisition and tracking streams as having the same
  filter delay.
* The lock times from a hand-off are statistical. The floating-point model
  of this loop locks in time and holds lock in 994 and 996 of 1,000 runs at
  33 dB-Hz (242 and 100 Hz off) and in 997 and 1,000 at 35 dB-Hz (printed by the
  ``loop_pullin_*`` tests), so a small share of weak hand-offs needs longer
  or a second try.
* A block is found weak only at its end, so ``acc`` integrates noise from the
  moment the signal goes until the first weak block end, 20 to 40 ms later,
  and again in any later noise block that is not weak while the mode is still
  lock. Over a 500 ms gap at 35 dB-Hz it moved by 0.9 to 11.4 Hz/s in the
  eight runs of ``loop_outage_35``, against a true ramp of 20 Hz/s.
* Bit sync is a race of 20 counters to 32 sign changes while locked. It is
  reliable above about 28 dB-Hz.
* The NH search of a host-started L5 channel needs three error-free runs of
  20 prompt signs at the same position. At 30 dB-Hz about one period in five
  has no sign error, so sync takes about 0.3 s there.
* NH wipe-off assumes the L5 channel tracks the pilot with its NH20 code.
* On E1 the noise constant assumes the L1 code rate, so the replica's edges
  fall uniformly within the samples. The discriminator constant holds the
  scale of +-26/256 chip, so at any other spacing, the recommended +-64/256
  included, ``dll_k1`` carries the correction (see Galileo E1 updates).
* E1 channels run no half-cycle check, so their slip count stays zero.
* The move counter's figures leave out the requantizer's loss and the code
  error of the DLL, which at 30 dB-Hz both lower the prompt against the very
  early and very late taps a little and so raise the up-probability on the
  main peak.
* At +-64/256 the code jitter at 30 dB-Hz is about 0.018 chip, which raises
  the move counter's up-probability on the main peak to about 0.13 and
  shortens the mean false-move interval to about 130,000 locked blocks
  (43 minutes). The bandwidth tests therefore run with moves off, because
  one false move in 100 channel-seconds of the ``loop_e1_bn_30`` stimulus
  put a half-chip step into the code error and halved the bandwidth that the
  regression read.
* A reported move leaves one dump out of a 20 ms block, which lowers that
  block's C/N0 estimate by about 0.2 dB.
