Interference mitigation (gnl_imit)
==================================

gnl_imit cleans one band of samples before decimation. There is one instance
per band, both fed by the same strobe from gnl_fe. A pulse blanker zeroes
samples that a strong pulse has hit, then two adaptive complex notch filters in
cascade remove up to two continuous-wave tones, and the result is rounded back
to the core sample format. Everything below is exact integer arithmetic, so a
model written from this page matches the RTL bit for bit.

Samples arrive as ``iq_t`` (10-bit two's complement I and Q with 4 fractional
bits below the ADC step, DC already removed) with ``i_valid``. Strobes must be
at least three core cycles apart. Every result depends only on the order of the
samples and never on the gaps between them.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_cfg
     - in
     - ``imit_cfg_t``, static while samples flow
   * - o_status
     - out
     - ``imit_status_t``
   * - i_valid, i_smp
     - in
     - Input sample
   * - o_blank_valid, o_blank
     - out
     - Blank decision for gnl_fe, ``BLANK_LAT`` (2) cycles after ``i_valid``
   * - o_valid, o_smp, o_smp_blank
     - out
     - Output sample and its blank flag, 9 cycles after ``i_valid``

Both latencies are fixed. If ``i_valid`` is high in cycle t, ``o_blank_valid``
is high in cycle t + 2 and ``o_valid`` in cycle t + 9.

Configuration and status
------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - blank_en
     - Enables the blanker. When it is 0 no sample is blanked and the hold-off
       counter is cleared.
   * - blank_thresh
     - Threshold T (9 bits, same units as the samples)
   * - blank_holdoff
     - Hold-off H in samples (0 to 255)
   * - blank_frac_log2
     - Not used here. gnl_fe reads it for its histogram.
   * - notch_en[k]
     - Enables notch k. A disabled notch passes its input through unchanged.
   * - notch_track[k]
     - 1 lets notch k adapt its centre, 0 holds it at notch_freq_init[k]
   * - notch_freq_init[k]
     - Starting or fixed centre, 16-bit two's complement in units of
       2^-16 cycle per sample (624.4 Hz at 40.92 Msps)
   * - notch_mu_log2
     - LMS step shift mu, shared by both notches (4 is a good default)
   * - notch_rho_log2
     - Pole radius shift r, shared by both notches, clamped to 1..12 (6 is a
       good default)
   * - blank_count
     - Number of blanked samples since reset, saturating at 2^32 - 1
   * - notch_freq[k]
     - Current centre of notch k, same format as notch_freq_init
   * - notch_depth[k]
     - Power ratio of input to output of notch k, in units of 1/256 of a
       factor of two (see below)

Notch 0 is the first in the cascade.

Pulse blanker
-------------

A sample triggers the blanker when blank_en is 1 and ``|I| > T`` or ``|Q| > T``. The
magnitude is exact, so -512 always triggers. A sample is blanked if it
triggers, or if any of the H samples before it triggered. In the RTL a counter
is loaded with H on a trigger and counts down on each later sample that does
not trigger, and a sample is blanked while the counter is not zero.

A blanked sample enters the notches as zero, leaves gnl_imit as zero with
``o_smp_blank`` set, and counts in blank_count. gnl_fe receives the same
decision on ``o_blank`` and keeps the raw code out of its histogram.

For the 10 % duty case we use rectangular pulses of 41 samples every 410
samples (about 1 us in every 10 us), with a complex carrier at +1.5 MHz and an
amplitude of 20 ADC steps, which drives the 4-bit ADC to its end codes for the
whole pulse. With T = 100 and H = 4, every pulse sample is blanked together
with the four samples after it.

Notch filter
------------

Inside the notches a sample x is a 16-bit complex integer in units of 2^-8 ADC
step, which is the input value shifted left by 4. Each notch is the usual
first-order complex notch

.. math::

   H(z) = \frac{1 - z_0 z^{-1}}{1 - \rho z_0 z^{-1}},
   \qquad z_0 = e^{j 2\pi w}, \qquad \rho \approx 1 - 2^{-r}

with its zero on the unit circle at the centre frequency w and its pole just
inside it. We realize it zero first. For sample n,

* v(n) is the rounded product z0 x(n-1), computed while sample n-1 was
  processed (17-bit complex)
* u(n) = x(n) - v(n) (18-bit complex)
* y(n) = sat16(u(n) + round14(c y(n-1))), where c is the pole coefficient
* the output of the notch is y(n) when notch_en is 1 and x(n) otherwise.

Here round14(p) = floor((p + 2^13) / 2^14) of the exact complex product, taken
separately for the real and imaginary parts, and sat16 clamps each part to
-32768..32767. The real part of a product is ac - bd and the imaginary part
ad + bc, both exact before rounding. In particular
y_re(n) = sat16(floor((u_re(n) 2^14 + 2^13 + c_re y_re(n-1) - c_im y_im(n-1)) / 2^14)),
and v_re(n+1) = floor((z0_re x_re(n) - z0_im x_im(n) + 2^13) / 2^14).

The coefficients z0 and c are 16-bit complex values with 14 fractional bits.
The pole coefficient is c = z0 - (z0 >> r) per part, where >> is an
arithmetic shift (floor) and r is notch_rho_log2 clamped to 1..12. The notch
half-width is about 2^-r x 40.92 MHz / (2 pi), or 100 kHz at r = 6.

Centre frequency loop
~~~~~~~~~~~~~~~~~~~~~

The centre is a 32-bit word W in units of 2^-32 cycle per sample, and
notch_freq is its top 16 bits. The LMS rule follows the phase gradient of the
zero path. For each sample we form

.. math::

   g(n) = \mathrm{Im}\{\overline{y(n)}\, v(n)\} = y_{re}(n) v_{im}(n) - y_{im}(n) v_{re}(n)

which is exact (up to 33 bits), and a step s(n) = (g(n) >> mu) mod 2^32. If the
tone sits above the centre, g is negative and W rises.

The hardware pipelines this, so W moves two samples late. Before sample n is
processed, W is replaced by

* notch_freq_init x 2^16, for the first sample after reset, or when notch_en
  or notch_track is 0
* otherwise (W - s(n-2)) mod 2^32, with s(-2) = s(-1) = 0.

With a strong tone (6 ADC steps), r = 6 and mu = 4 the loop settles in a few
hundred samples, and its steady jitter is about 1 kHz RMS.

Coefficient refresh
~~~~~~~~~~~~~~~~~~~

An iterative CORDIC converts the centre into z0 once every six samples. Count
samples from 0 after reset. At every sample n that is a multiple of 6, in this
order:

1. Sample n's products (v(n+1) and the pole term of y(n)) still use the old
   z0 and c.
2. z0 becomes the CORDIC result of the previous frame, and c is derived from
   it as above. After reset that result is zero, so z0 = c = 0 until sample 6
   and the filter passes its input.
3. The CORDIC starts on the top 16 bits p of W, as W stands after its update
   for sample n. Its result becomes z0 at sample n + 6.

So z0 and c change only at multiples of 6 and hold the CORDIC value of the
centre six samples earlier.

The CORDIC is exact as follows, in Python notation with >> an arithmetic
shift::

   X0 = 159188                        # round(2**18 / 1.6467602578654548)
   ATAN = [round(atan(2**-i) * 2**24 / (2 * pi)) for i in range(16)]
   x, y = [(X0, 0), (0, X0), (-X0, 0), (0, -X0)][p >> 14]
   z = (p & 0x3FFF) << 8
   for i in range(16):
       if z >= 0:
           x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
       else:
           x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
   z0 = ((x + 8) >> 4, (y + 8) >> 4)

The table starts 2097152, 1238021, 654136, 332050 and ends 163, 81. The
quadrant is applied to the start vector, so the iterations only ever rotate by
0 to 90 degrees. The result is cos and sin of 2 pi p / 2^16 to within 1.3
LSBs of 2^-14.

Depth
~~~~~

Each notch keeps two smoothed powers, of its input x(n) and of its output. For
a sample a + jb (16-bit parts),

.. math::

   s = \lfloor (\lfloor a/16 \rfloor^2 + \lfloor b/16 \rfloor^2) / 4 \rfloor,
   \qquad P \leftarrow P + s - \lfloor P / 1024 \rfloor

with P a 32-bit unsigned value that starts at zero, so P is about 1024 times
the mean of s over the last thousand samples. The log-like form is
L(P) = 256 e + m, where e is the position of the leading one of P and m the
eight bits just below it (L(0) = L(1) = 0). Then

.. math::

   \mathrm{notch\_depth} = \max(0, L(P_{in}) - L(P_{out}))

which is 256 log2(P_in / P_out) to within the usual 0.09 error of this
approximation, or depth x 0.01176 dB. It measures the whole 40.92 MHz band.
A 30 dB tone (as defined below) in the L1 band reads about 18 dB, because the
noise outside the 4.092 MHz band passes the notch.

Output
------

The second notch's output is rounded back to the sample format,
o = clamp(floor((y + 8) / 16), -512, 511) per part, and a blanked sample is
output as zero.

Performance
-----------

A tone 30 dB above the noise means that the tone power is 1000 times the
noise power inside the 4.092 MHz L1 tracking band, the band the receiver
processes. With white noise over the full 40.92 MHz that is 20 dB above the
total noise power. The unit tests set the tone amplitude to 6 ADC steps ahead
of a 4-bit mid-rise ADC, start both notches at 0 Hz with mu = 4 and r = 6, and
measure over the second half of 40,920 samples. The in-band figure is the
drop in power within +/-2.046 MHz from input to output.

.. list-table::
   :header-rows: 1

   * - Case (test)
     - RMS centre error
     - Worst error
     - notch_depth
     - In-band power removed
   * - Fixed tone at +1.1 MHz (imit_tone)
     - 0.8 kHz
     - 2.9 kHz
     - 18.3 dB
     - 28.6 dB
   * - Sweep +0.2 to +1.2 MHz in 1 ms (imit_sweep)
     - 1.7 kHz
     - 4.2 kHz
     - 18.2 dB
     - 27.9 dB
   * - Sweep -1.8 to +1.8 MHz in 1 ms (imit_sweep_fast)
     - 5.4 kHz
     - 8.1 kHz
     - 17.3 dB
     - 22.8 dB
   * - Tone appearing after 0.25 ms, sweeping from 0.5 ms (imit_appear)
     - 1.7 kHz
     - 4.3 kHz
     - 18.2 dB
     - 28.1 dB
   * - Fixed centre at the tone, notch_track = 0 (imit_fixed)
     - 0.2 kHz
     - 0.2 kHz
     - 18.1 dB
     - 28.7 dB

The loop tracks sweeps up to about 1 MHz per ms with at least 25 dB removed.
Faster sweeps leave a lag of R / K, so at 3.6 MHz per ms we lose about 5 dB.
The requirement's detection figure with a tone is measured at the sample path
level, not here.

Pipeline
--------

For the timing-minded, each sample opens a window of three cycles, and every
register of a notch moves in a fixed cycle of that window or of the two cycles
after it. Four 16 x 17 multipliers are shared across the window. Each one is
split at bit 8 of its second operand into two 16 x 9 products in the cycle that
issues it, and the halves are recombined by one add in the next cycle.

.. list-table::
   :header-rows: 1

   * - Window cycle
     - Products issued
     - Where they are used
   * - 1
     - c y(n-1), all four parts
     - Pole sum of y(n) in cycle 3
   * - 2
     - z0 x(n), all four parts
     - v(n+1), in the cycle after the window
   * - 3
     - y(n-1) v(n-1) for g(n-1), and the two input squares of x(n)
     - s(n-1) and the input power, two cycles after the window

u(n) is formed in cycle 2, and the three-operand pole sum is formed and
saturated in cycle 3, which closes the recursion in three cycles. W is replaced
in cycle 3, by which time s(n-2) has been waiting since the window of sample
n - 1. The output squares have two 12 x 12 multipliers of their own, because
the output is ready only at the end of cycle 3, when the next window may
already need all four shared ones. A notch thus has eight 16 x 9 arrays and two
12 x 12 arrays.

The CORDIC takes one step per window cycle, 18 cycles per frame. In the
frame's first window the previous result is rounded in cycle 1, z0 and c are
refreshed in cycle 2 after that window's products have read them, and the new
angle is loaded in cycle 3. Because the angle starts non-negative, the first
iteration always turns by +45 degrees and is folded into the load, which leaves
15 cycles for the other 15 iterations. The power estimates run in a separate
pipeline after each output and close their loop in two cycles.
