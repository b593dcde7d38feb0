Loop engine (gnl_loop)
======================

gnl_loop closes the carrier and code loops of every tracking channel. It is a
small programmable engine: a sequencer walks a hand-written table of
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
   * - ``i_reinit_valid``, ``i_reinit_ch``, ``i_reinit_gen``, ``i_reinit_nco``
     - in
     - Sent by gnl_time on every NCO commit, start and disable. Always accepted.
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

``o_dump_ready``, ``o_ho_ready`` and ``o_seed_ready`` depend on the matching
valid in the same cycle. ``o_upd`` and ``o_start`` are held until their ready
is seen. Two fields were added to gnl_pkg for this unit:
``start_req_t.refused`` and ``ch_status_t.mp_asym``.

Channels ``0`` to ``NUM_L1_CH - 1`` are L1 and the rest are L5 (band 1).

Tasks and ordering
------------------

When the engine is idle it picks the next task in this priority order:

1. A reinit. ``i_reinit_*`` writes the generation and the two rates into a
   small RAM and sets a pending flag for the channel, so any number of reinits
   can arrive back to back. The lowest pending channel is served first, and
   for a channel reinitialized twice before it is served only the last values
   count.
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
is an update of about 850 cycles) and then takes about 60 cycles. A read
that meets a reinit of its channel therefore returns the state after it.

Reset
-----

A core reset clears the task in progress, the pending requests and the
outputs. In the first ``NUM_CH`` cycles after reset the engine clears the
loop configuration of every channel, one channel per cycle, and
``i_lcfg_we`` must stay low during that time. Every channel is also marked
pending with zero values, so the engine then runs the reinit program once per
channel (gen 0, zero rates, ``sweep`` set), about 100 cycles each. Dumps,
hand-offs, seeds and status reads wait during this sweep, and are taken
afterwards. A real ``i_reinit_valid`` that arrives during the sweep replaces
the zero values of its channel.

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

Units and conventions
---------------------

The carrier rate is cycles per sample times ``2^32``, signed, at 4.092 Msps
for L1 and 20.46 Msps for L5. The code rate is chips per sample times ``2^32``,
unsigned. Nominal code rates are ``2^30`` (L1) and ``2^31`` (L5). We assume the
tracking streams sit at zero IF, so the carrier rate is the Doppler.

The prompt is tap 3, early tap 2 and late tap 4. We take a positive prompt
angle to mean the signal leads the NCO (the rate goes up), and a positive DLL
discriminator to mean the replica lags (the code rate goes up). The dump's
``sc`` is taken as the SC of the code epoch that ended the dump.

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

If ``dump.gen != c.gen`` or ``dump.partial`` is set, nothing changes and no
update goes out. The correlation record still goes out, with ``locked(c)`` and
``c.cn0``. Generations compare for equality, so the 4-bit wrap does not
matter.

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
   qs = (I[3] < 0) ? -Q[3] : Q[3]
   ep = mul(div(qs, c.samp << 1), 20861, 16)
   mode = c.fll & 3;  weak = (c.fll >> 2) & 1;  gone = (c.fll >> 3) & 1
   cnt = (c.fll >> 8) & 31
   if mode == 1 and g.fll_en == 0:  mode = 0
   t1 = gone ? 0 : mul(g.pll_k1, ep, 12)
   t2 = gone ? 0 : mul(g.pll_k2, ep, 12)
   if mode == 2 and weak == 0:  c.acc = c.acc + t2
   c.freq = (c.freq + t2) + (c.acc >> 6)
   if mode == 1:  pull-in step (below)
   r = sat((c.freq >> 8) + t1, 32)
   c.rate = r
   c.fll = mode + (weak << 2) + (gone << 3) + (cnt << 8)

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
  when ``fll_en`` is set on an L1 channel.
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
       if cnt >= 25 and g.fll_en and band == 0:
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
both. During the reset sweep ``gen``, ``rc`` and ``kc`` are 0 and ``sync``,
``conf`` and ``fll`` are cleared. The phases of ``i_reinit_nco`` are not used.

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
   E  = satu((sc mod 2^48) - c.lastsc, 28)      difference wraps at 48 bits
   j1 = mul(E >> 3, 859833141, 42) + 4
   N0 = (((mul(j1, 10230, 0) << 16) - bias) << 1) - mul(c.lastfrac, 20, 16)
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
L5 samples, earlier. ``N0`` counts L5 samples times ``2^16`` from
``lastsc``. The start lies on an L5 pair (a multiple of 4 SC)
with the code at chip 0 and less than one chip of fraction.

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

Cycles
------

The update program has 540 entries, with branches that skip the block end,
the bit and NH sync search, the pull-in step and the outer taps. Within each
commented group of the table the entries are ordered so that independent
operations fill the latency of the one before, because every dependent ALU
operation otherwise waits four cycles for its operand. The interval between
dumps taken back to back, measured in the testbench with the stimulus of the
named tests:

.. list-table::
   :header-rows: 1

   * - Build and test
     - Mean
     - Max
     - Budget
   * - Full build, ``loop_track`` (40 dB-Hz, 1,500 dumps)
     - 554
     - 837
     - 6,800
   * - Full build, ``loop_track_bp`` (40% backpressure on ``o_upd``, 400 dumps)
     - 534
     - 727
     - 6,800
   * - ``EN_L5 = 0``, ``EN_MPMON = 0``, ``loop_track_l1only`` (600 dumps)
     - 503
     - 795
     - 6,800

The longest update is a dump in pull-in mode that ends both an 8 ms FLL block
and a 20 ms block. It runs all five divisions of the update and the CORDIC
twice. The back-to-back stimulus above does not contain it, and a cycle
trace of the ``loop_fll_pullin`` stimulus in the same testbench, outside the
suite, put it at 845 cycles. 72 channels at 845 cycles use about 61,000 of
the 491,040 cycles in a millisecond.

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
   * - ``loop_l5_nh``
     - a host-started L5 channel finds its NH phase and reports C/N0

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
