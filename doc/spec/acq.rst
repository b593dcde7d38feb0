Acquisition correlator (gnl_acq)
================================

gnl_acq is the serial-parallel correlator of the thesis "Spread Spectrum
Receiver Architectures" (Povey), chapter 3, sections 3.3 and 3.4. A bank of
NUM_LANES lanes works as the parallel matched filter, each lane holding one
code bin, and the snapshot streams through it at one sample per cycle. Every
PARTIAL_SAMPLES samples each lane hands out a partial correlation, and the
Doppler FFT in gnl_dfft combines the 31 partials of a millisecond afterwards.
A pass covers NUM_LANES code bins for nc_ms milliseconds, so 16 passes of 128
lanes cover the 2,046 half-chip bins of a 1,023-chip code.

In what follows C is CODE_CHIPS, a millisecond (ms) is one code period of
M = 2C samples (2,046 at 2.046 Msps in the product) and P = M / 31 is
PARTIAL_SAMPLES (66 in the product, 2 for 31-chip codes).

Snapshot
--------

The snapshot RAM (1,280 x 256 bits) sits inside gnl_acq and is written by
gnl_dec through ``i_snap_we``, ``i_snap_addr`` and ``i_snap_wdata``. Byte k of
word a (bits 8k+7 to 8k) is sample 32a + k, as a ``snap_byte_t``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7
     - parity, making the XOR of all eight bits zero
   * - 6
     - blank
   * - 5, 4:3
     - Q sign and magnitude
   * - 2, 1:0
     - I sign and magnitude

A component with sign s and magnitude m has the level (1 - 2s)(2m + 1), so the
levels are -7, -5, ..., 7. A write has priority over the reader, and job
control never runs a capture while a pass reads the snapshot (an assertion
checks that no write happens while a pass is held).

Passes
------

gnl_det offers a pass with ``i_pass_valid`` and ``i_pass`` (``acq_pass_t``),
and the pass is taken in a cycle where ``o_pass_ready`` is also high and
``i_abort`` is low. gnl_acq holds two passes. ``o_pass_ready`` is high while a
slot is free, which includes the whole time a single pass runs, so the next
pass can be handed over early and starts right after the current one. The
fields used are:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - start_bin
     - Code bin of lane 0, 0 to M-1.
   * - nc_ms
     - Milliseconds in the pass, at least 1.
   * - snap_ms
     - First millisecond of the snapshot. The pass reads samples
       snap_ms x M to (snap_ms + nc_ms) x M - 1, which must lie in the
       snapshot.
   * - centre_rate
     - Centre frequency of the job, in cycles per sample x 2^32 (signed).
   * - last_pass
     - Enables the lane mask of the job's last pass.
   * - pass
     - Number p of the pass in its job, from 0, which places the lane mask.
   * - resume
     - The descriptor continues a pass begun by an earlier one, so its first
       millisecond does not raise ``o_ct_first_ms``.
   * - more_segments
     - The pass goes on in a later descriptor, so its last millisecond does
       not raise ``o_ct_last_ms``.

A search pass longer than the snapshot reaches us as several descriptors
(segments), each read from a fresh capture. To gnl_acq every segment is an
ordinary pass with its own slot, replica preload and ``o_pass_done``. The two
flags only change the first and last millisecond marks on the stream, so
gnl_dfft keeps adding into the same NC cells across the segments. A
descriptor with both flags clear is a whole pass. Passes are read ahead, so
the snapshot reads of the next pass start while the current pass is still in
the lanes.

Rotation
--------

Let n count the samples of a pass from 0 (continuing across its milliseconds)
and I, Q be the levels of sample n. The NCO phase is

  phase(n) = (n x centre_rate) mod 2^32

so it is 0 at the first sample of every pass, and of every segment too. The
segments are added non-coherently, so this restart costs nothing. With p = phase(n) >> 27 (the top
five bits) and the table

  T[p] = floor(24 x cos(2 pi (p + 0.5) / 32) + 0.5),   p = 0 to 31

which is 24, 23, 21, 19, 15, 11, 7, 2 for p = 0 to 7 and symmetric around it,
the cosine is c = T[p] and the sine is s = T[(p - 8) mod 32]. The rotated
sample is the sample times exp(-j 2 pi phase / 2^32):

  r_I = floor((I x c + Q x s + 16) / 32)

  r_Q = floor((Q x c - I x s + 16) / 32)

that is, rounded half up after a shift by 5. A blanked sample has
r_I = r_Q = 0, and its phase still advances. Over every level and table entry
the magnitudes of r_I and r_Q never exceed 7, so a sum of 66 samples stays within
66 x 7 = 462 and fits the 10-bit two's complement partial (PART_W) without
saturation. The amplitude 24 over 32 keeps the rotated sample near the input
scale while leaving this margin.

Lanes and bins
--------------

Lane k of a pass holds code bin b = (start_bin + k) mod M. For the sample at
position m = n mod M within its millisecond, lane k uses the chip with index
floor(((m + b) mod M) / 2) of the code buffer, as +1 for chip value 0 and -1
for chip value 1. So bin b is a code delay of b half-chips, and with C = 1,023
a start_bin of 2,040 on 8 lanes gives the bins 2,040 to 2,045, 0 and 1.

Every P samples of each millisecond all lanes copy their sums to hold
registers and restart from zero. Partial j (0 to 30) of lane k in a
millisecond is

  I_j = sum of (chip sign x r_I) over m = jP to jP + P - 1

and Q_j likewise from r_Q. The sums are exact in 10 bits.

The chips come from a NUM_LANES-tap shift register. At each sample the
register moves one tap towards lane 0 and takes the next half-chip at the top
from the code buffer, which is written by gnl_code through ``i_cbuf_*``
(address = chip index). Because M samples are exactly one code period, the
register runs on across millisecond boundaries without a reload. A second
register is filled in the background with the next pass's taps (one per
cycle, NUM_LANES cycles) and is copied in as that pass's first sample reaches
the lanes. The code buffer must not be written while a pass is held.

Corner-turn RAM
---------------

The hold registers drain two lanes per cycle into the corner-turn RAM, lanes
2i and 2i+1 in the i-th cycle after the capture, so a drain takes
NUM_LANES / 2 cycles (64 of the 66 at 128 lanes). This requires
NUM_LANES / 2 <= P, which rules out more than 4 lanes with 31-chip codes.

The RAM has two buffers, one per millisecond in turn (the first millisecond
after reset or an abort uses buffer 0). Each buffer has four one-port banks of
NUM_LANES / 2 x 8 words of 40 bits. Partial j of lanes 2i and 2i+1 is at word
8i + floor(j / 4) of bank j mod 4, the even lane in bits 19:0 and the odd lane
in bits 39:20 (each a ``part_t``, I in the upper half). The drain writes one
bank of one buffer per cycle, and the stream reads all four banks of the other
buffer, so every bank has at most one access per cycle.

Output stream
-------------

For each millisecond the stream sends lanes 0 to NUM_LANES-1 in order, 16
cycles per lane, with ``o_ct_valid`` high in every one of those cycles. Cycle c
of a lane carries points 4c to 4c+3 in ``o_ct_pts[0]`` to ``o_ct_pts[3]``.
Points 0 to 30 are the partials I_j, Q_j with j the point number, and points 31
to 63 are zero.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning during a valid cycle
   * - o_ct_pts
     - Four points of lane o_ct_lane.
   * - o_ct_lane
     - Lane number k.
   * - o_ct_first_ms
     - The millisecond is the first of its pass (never set when resume is
       set).
   * - o_ct_last_ms
     - The millisecond is the last of its pass (never set when
       more_segments is set).
   * - o_ct_lane_mask
     - last_pass is set and p x NUM_LANES + k >= M, so the lane repeats a bin
       of the job's pass 0 (lanes 126 and 127 of pass 15 in a 128-lane search
       from bin 2,000). The lane's own bin does not enter, so a one-pass job
       from bin 2,000 masks no lane.

A millisecond is streamed once its last partial has been fully drained, and
streams follow each other without a gap. ``o_pass_done`` is high for one cycle,
one cycle after the last valid cycle of a pass's last millisecond. It comes
for every descriptor, whatever its flags, because job control uses it to know
that the snapshot is free for the next capture.

Timing
------

The correlator takes M cycles per millisecond, one sample per cycle, and only
waits at the start of a millisecond. A millisecond may start filling buffer X
when X has finished its previous fill, X is not waiting to be streamed, and,
if X is being streamed, at most P + 4 stream cycles of it remain. The four is
the latency from the snapshot to the lanes, so the first drain write into X
always comes after the stream's last read of X. A pass also waits for its
preloaded replica, which is ready about NUM_LANES + 3 cycles after the pass
is taken when no other pass is queued.

A stream takes 16 x NUM_LANES cycles per millisecond. With 128 lanes that is
2,048 cycles, longer than the 2,046 of the correlator, so the stream sets the
pace and every millisecond after the first two takes exactly 2,048 cycles,
including those of back-to-back passes. With fewer lanes the correlator sets
the pace at M cycles per millisecond (2,046 at 8 lanes). At 4 lanes and 31
chips the stream takes 64 cycles against the correlator's 62.

From the first sample of a millisecond, its first beat leaves about
M + NUM_LANES / 2 + 6 cycles later (the drain of the last partial plus the
pipeline).

Errors and abort
----------------

Every sample read for a pass has its parity checked. A byte whose eight bits
XOR to 1 pulses ``o_parity_err`` one cycle after it is read. The sample is
still used, and job control is expected to abort the job. ``i_abort`` clears
both pass slots, the reader, the lanes, the corner-turn buffer flags and the
stream at once, and ``o_ct_valid`` is low from the cycle after the abort.
Partials held in the RAM are abandoned. After an abort the unit accepts a new
pass at once.

A core reset has the same effect as an abort. ``o_pass_ready`` stays low during
reset and for one cycle after it. The snapshot RAM and the code buffer keep
their contents over a reset, since RAMs are never cleared, but a snapshot is
only used again after job control has checked that it is valid.

Build limits
------------

CODE_CHIPS must be a multiple of 31, NUM_LANES a power of two of at least 4,
and NUM_LANES / 2 <= P. The unit elaborates with an error otherwise. The tests
run 128 and 8 lanes with 1,023 chips and 4 lanes with 31 chips.

Verification
------------

The testbench loads the snapshot and the code buffer through their write
ports, issues the passes, and compares every stream beat (lane, flags, mask
and all four points) with a NumPy model written from this page.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - acq_l8_passes
     - 8 lanes, four back-to-back passes with bins across the millisecond
       boundary (2,040 to 1), the last-pass mask, blanked samples, several
       rates and unaligned snapshot starts. The model peak is at bin 2,045
       with bin 0 beside it. Checks 2,046 cycles per millisecond.
   * - acq_l128_passes
     - 128 lanes, three back-to-back passes including the last pass (lanes
       126 and 127 masked) and a pass across the boundary. Checks 2,048 cycles
       per millisecond.
   * - acq_l8_parity
     - A parity error in the second pass, the abort that follows, and a clean
       pass afterwards.
   * - acq_l4_c31
     - 4 lanes and a 31-chip code, all 16 passes, with the mask on the last.
       Checks 64 cycles per millisecond.
   * - acq_l8_segments
     - 8 lanes, a pass in three segments (3, 2 and 1 ms) and a masked last
       pass in two, back to back, then a whole pass. Checks the first and
       last millisecond marks of every segment and 2,046 cycles per
       millisecond.
   * - acq_l8_reset
     - A core reset 50 beats into the second millisecond of a 3 ms pass, a
       snapshot write and a pass offer in the cycle the reset ends, and the
       next pass checked against the model.
   * - acq_l8_wrap
     - 8 lanes, last passes across bin 2,045 whose wrapped lanes stay
       unmasked (a job from 2,040 over 8 bins and one from 2,036 over 16),
       and the last passes of full searches from bins 1,000 and 0, which mask
       lanes 6 and 7.
   * - acq_l128_wrap
     - 128 lanes, a one-pass job from bin 2,000 whose lanes 46 to 127 (bins
       0 to 81) stay unmasked, and pass 15 of a full search from bin 2,000,
       which masks lanes 126 and 127.
