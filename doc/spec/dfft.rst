Doppler FFT and NC accumulation (gnl_dfft)
==========================================

gnl_dfft turns each lane's 31 partial correlations from gnl_acq into 64
Doppler cells and adds them, millisecond by millisecond, into the NC RAM. A
lane arrives as 16 cycles of four points. We run a 64-point radix-2^2 FFT at
four points per cycle, square the magnitudes, and accumulate them with a
read-modify-write on the one-port NC RAM. While the first millisecond of a
pass overwrites the cells, the words it reads are the previous pass's final
cells. We forward those reads to gnl_det as the evaluation stream, so every
final cell is seen once without a separate read-out.

Input stream
------------

For each millisecond gnl_acq sends lanes 0 to NUM_LANES-1, 16 cycles per
lane. Cycle c of a lane carries points 4c to 4c+3 (``part_t``, 10-bit I and Q)
in ``i_ct_pts[0]`` to ``i_ct_pts[3]``. There is no backpressure. The 16 cycles
of one lane must be back to back with the same lane number (an assertion
checks both), while gaps between lanes and milliseconds are allowed. We count
the 16 cycles ourselves from the first valid cycle after reset or an abort.
Points 31 to 63 are forced to zero, whatever arrives on them.

FFT arithmetic
--------------

Write the input point number as n = 4c + j, with j the point's position in
the cycle (its path) and c the cycle. The output bin is k = k1 + 16 k2
(k1 = 0 to 15, k2 = 0 to 3). Path j runs a 16-point transform over its own
points x(4c + j), c = 0 to 15, then rotates its result by W64^(j k1), and a
4-point transform across the paths gives X(k1 + 16 k2). Here
W64^m = exp(-2 pi i m / 64).

All values are 16-bit two's complement from the first butterfly on (the
10-bit input is sign-extended). Butterflies are exact and nothing is scaled.
With at most 31 non-zero points of magnitude at most 512 sqrt(2), every
partial sum has magnitude below 22,450, so no stage can overflow (the model
asserts this on every test vector). Multiplying by -i is exact:
(a + ib)(-i) = b - ia.

The 16-point path transform takes its inputs in natural order c and is a
radix-2 decimation in frequency with the twiddles grouped as radix-2^2.
Positions are numbered i = 0 to 15 throughout.

1. Span 8. For i < 8: u(i) = x(i) + x(i+8), u(i+8) = x(i) - x(i+8).
2. Span 4. Within each half (base 0 and base 8) and r = 0 to 3, take
   a = u(base + r) and b = u(base + r + 4). In the half with base 8, b is
   first multiplied by -i. Then v(base + r) = a + b and v(base + r + 4) = a - b.
3. Twiddle. v(i) is rotated by W64^(4 e), with e = (i mod 4) x rev2(i div 4)
   and rev2 the 2-bit bit reversal (so the exponent is 0 for i < 4).
4. Span 2. In each block of four (base 4m) and t = 0, 1: w(base + t) =
   v(base + t) + v(base + t + 2), and the difference v(base + t) -
   v(base + t + 2) goes to w(base + t + 2), multiplied by -i when t = 1.
5. Span 1. y(2m) = w(2m) + w(2m+1), y(2m+1) = w(2m) - w(2m+1).

Position i then holds bin k1 = rev4(i) of the path's transform, rev4 being the
4-bit bit reversal. Each path rotates y(i) by W64^(j x rev4(i)) (path 0 is
left alone, because the exponent is always 0). With z_j the rotated value of
path j at one position:

- t0 = z0 + z2, t2 = z0 - z2, t1 = z1 + z3, t3 = (z1 - z3) x (-i)
- X(k1) = t0 + t1, X(k1 + 16) = t2 + t3, X(k1 + 32) = t0 - t1,
  X(k1 + 48) = t2 - t3

Every rotation uses the same table and rounding. For m = 0 to 63

  COS(m) = round(2^14 cos(2 pi m / 64)),  SIN(m) = round(2^14 sin(2 pi m / 64))

(no value falls on a half, so the rounding direction never matters). The
rotation of a + ib by W64^m is

  re = (a COS(m) + b SIN(m) + 2^13) >> 14

  im = (b COS(m) - a SIN(m) + 2^13) >> 14

with >> an arithmetic shift (rounding half up), kept in 16 bits. The table
value 2^14 makes W64^0 exact. Against a floating-point FFT of the same points,
the largest error seen on the unit test vectors is 4.8 LSB, and the test
allows 16.

The FFT has a latency of 30 cycles, and its outputs leave in position order,
one position per cycle, so a lane's 64 bins take 16 cycles with bins k1,
k1 + 16, k1 + 32 and k1 + 48 together.

Magnitude and Doppler bins
--------------------------

Each bin's power is P = re^2 + im^2, exact in 32 bits unsigned (it never
exceeds 2^31). Bin k is Doppler bin d = k for k < 32 and d = k - 64 otherwise,
so d is simply k read as a 6-bit two's complement number. Bins are
484.375 Hz apart, the partial rate of 31 kHz over 64, and bin d sits at the
job's centre frequency plus d x 484.375 Hz.

NC accumulation
---------------

The NC RAM holds NUM_LANES x 64 cells of NC_W = 32 bits, eight cells to a
256-bit word (``nc_word_t``). Word w of lane l is at address 8l + w and holds
bins 8w to 8w + 7, bin 8w + c in bits 32c + 31 to 32c.

In the first millisecond of a pass (``i_ct_first_ms``) each cell is written
with the new power. In later milliseconds it becomes min(old + P, 2^32 - 1),
so a cell saturates rather than wraps. A cell equal to 2^32 - 1 counts as
saturated.

A lane's 64 powers collect in one of two lane buffers (flops) while the
other buffer's lane is accumulated. We read the RAM on even slots and write on
odd slots of a free-running slot counter, so a lane's eight words take eight
reads and eight writes in 16 to 19 cycles and the RAM is busy every cycle at
full rate. Word w is read in slot s + 2w and written in slot s + 2w + 3. A lane
of one millisecond never meets the same lane of the next one, which comes
NUM_LANES x 16 cycles later.

Evaluation stream
-----------------

The reads of a first millisecond return the previous pass's final cells, and
each one leaves on ``o_ev_*`` two cycles after its read. The stream therefore
runs lane by lane and word by word (lane 0 word 0 first), one word every other
cycle. The first pass after reset, an abort or a flush has no previous pass,
so its first millisecond sends nothing. The evaluation of pass p takes place
during the first millisecond of pass p + 1, and a flush takes care of the last
pass.

``i_flush`` may come at any time. It waits until nothing is in flight and then
reads every word once, one per cycle in the same order (1,024 cycles at 128
lanes), and streams them the same way. The flush also ends the pass sequence,
so the next first millisecond is not evaluated.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - o_ev_valid
     - One word of final cells.
   * - o_ev_cells
     - The eight cells, bin 8w + c in cell c.
   * - o_ev_lane, o_ev_word
     - Lane l and word w.
   * - o_ev_sat
     - A cell of the word equals 2^32 - 1.
   * - o_ev_mask
     - ``i_ct_lane_mask`` of that lane in the evaluated pass.
   * - o_ev_last
     - Lane NUM_LANES - 1, word 7, the last word of the pass.

Floor sum
---------

gnl_det needs each pass's noise floor before that pass's cells arrive, so we
sum the final cells as they are written. In the last millisecond of a pass
(``i_ct_last_ms``) every word written for an unmasked lane adds its eight cells
to a 48-bit sum. After the write of lane NUM_LANES - 1, word 7, ``o_fl_valid``
is high for one cycle with ``o_fl_sum`` (the sum, NC_SUM_W = 48 bits) and
``o_fl_lanes`` (the number of unmasked lanes), and both counts restart. The
pulse comes five cycles after that last write, which can be a few cycles after
the first word of the next pass's evaluation stream has been read. gnl_det delays
the stream to cover this.

Abort, flush and idle
---------------------

``i_abort`` clears the lane counter, the FFT's valid flags, both lane
buffers' pending lanes, the read and write pipeline, a pending or running flush,
the floor sum and the pass history. RAM contents are left as they are, because
the next first millisecond overwrites them. ``o_idle`` is high when no lane is
in the FFT or waiting for the RAM, no word is in the pipeline, no flush is
pending or running and no floor sum is on its way. A core reset acts as an
abort and also clears the stored lane masks.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - i_ct_valid, i_ct_pts, i_ct_lane
     - in
     - Input stream from gnl_acq.
   * - i_ct_first_ms, i_ct_last_ms, i_ct_lane_mask
     - in
     - Millisecond position in the pass, lane mask.
   * - i_flush
     - in
     - Read out and stream the last pass.
   * - i_abort
     - in
     - Drop everything in flight.
   * - o_ev_*
     - out
     - Evaluation stream.
   * - o_fl_valid, o_fl_sum, o_fl_lanes
     - out
     - Floor sum of the pass just finished.
   * - o_idle
     - out
     - Nothing in flight.

Verification
------------

``dfft_fft_model`` drives 200 lanes (every single impulse position, full-scale
inputs and random inputs at three scales, with junk on points 31 to 63 and
gaps between some lanes) through the FFT. It compares every bin bit for bit
with ``dfft_model.py``, a NumPy model written from this page, and compares
the results with numpy.fft within 16 LSB. The accumulation, evaluation stream
and floor sum are checked bit for bit through gnl_det's records in
``det_model_jobs`` and the acquisition harness tests (see the detection page).
