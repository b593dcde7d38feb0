Decimation and snapshot writer (gnl_dec)
========================================

gnl_dec turns the cleaned 40.92 Msps samples of each band into the 3-bit
streams that the engines use. L1 goes to 4.092 Msps for tracking and to
2.046 Msps for acquisition, L5 goes to 20.46 Msps, and the acquisition stream
also feeds the snapshot writer. Every stream has its own requantizer with its
own level loop.

gnl_dec has no SC input. Each band counts its own input strobes from zero after
a core reset, and because no sample is dropped between gnl_fe and gnl_dec, the
count of a sample is its SC. Every output is phase-locked to that count. A
core reset drops everything in flight, including a pair or an acquisition
sample whose last input arrived just before the reset and had not yet left.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_l1_valid, i_l1, i_l1_blank
     - in
     - L1 samples from gnl_imit, at least three cycles apart
   * - i_l5_valid, i_l5, i_l5_blank
     - in
     - L5 samples, same rule
   * - o_l1_pair_valid, o_l1_pair, o_l1_pair_sc
     - out
     - L1 tracking pair and the SC of its first input sample
   * - o_l5_pair_valid, o_l5_pair, o_l5_pair_sc
     - out
     - L5 tracking pair and the SC of its first input sample
   * - i_cap_start
     - in
     - One-cycle request for a snapshot
   * - i_sample_restart
     - in
     - One-cycle pulse after a sample-domain reset
   * - o_cap_busy, o_cap_done, o_cap_abort, o_cap_sc
     - out
     - Capture state and result
   * - o_snap_we, o_snap_addr, o_snap_wdata
     - out
     - Write port of the snapshot RAM in gnl_acq
   * - i_cfg, o_status
     - in, out
     - ``dec_cfg_t`` and ``dec_status_t``

Decimation filters
------------------

We use integrate and dump, whose nulls fall on the centres of the bands that
alias. At the edge of the C/A main lobe (1.023 MHz) the 10-sample sum loses
0.9 dB and the 20-sample sum 3.9 dB. A blanked input sample adds zero to its
sum.

.. list-table::
   :header-rows: 1

   * - Stream
     - Output sample n sums inputs
     - Sum width
     - Blank flag set when
   * - L1 tracking
     - 10n to 10n + 9
     - 14 bits
     - at least 5 of the 10 inputs are blanked
   * - L1 acquisition
     - 20n to 20n + 19
     - 15 bits
     - at least 10 of the 20 inputs are blanked
   * - L5 tracking
     - 2n to 2n + 1
     - 11 bits
     - at least 1 of the 2 inputs is blanked

The sums are exact and never overflow. The filters add no delay beyond their
own span, so tracking pair n of L1 contains samples 2n and 2n + 1 of the L1
tracking stream, which come from inputs 20n to 20n + 19, and
o_l1_pair_sc = 20n. Likewise L5 pair n comes from inputs 4n to 4n + 3 and
o_l5_pair_sc = 4n, and acquisition sample m comes from inputs 20m to 20m + 19.
In a pair, s0 is the earlier sample.

A pair leaves 3 cycles after the strobe of its last input sample. If input
20n + 19 arrives in cycle t, o_l1_pair_valid is high in cycle t + 3, and the
same holds for input 4n + 3 of L5.

Requantizer
-----------

Each sum s is mapped to 3-bit sign and magnitude (``q3_t``, level
plus or minus 2 mag + 1). The sign is the sign bit of s. The size is s for
s >= 0 and -s - 1 otherwise (the one's complement), so the quantizer is
symmetric about -1/2 and no value sits on the boundary between the signs. With
the step T taken from the level,

.. list-table::
   :header-rows: 1

   * - Size
     - mag
   * - size >= 3T
     - 3
   * - 2T <= size < 3T
     - 2
   * - T <= size < 2T
     - 1
   * - size < T
     - 0

A blanked sample is still quantized from its non-blanked inputs and carries its
blank flag, and the engines force it to zero.

Level loop
~~~~~~~~~~

The loop keeps a 24-bit accumulator A with 16 fractional bits, and the step
is T = A >> 16 (8 bits). A starts at 32 x 2^16 after reset. Every sample is
quantized with the T that stands after the previous sample's update. Then,
unless the sample is blanked, the loop counts the outer values among its I and
Q (k = 0, 1 or 2 with mag = 3) and updates

.. math::

   A \leftarrow \mathrm{clamp}\big(A + \lfloor (k \cdot 2^{16} - 2\,\mathrm{rq\_target}) / 2^{\mathrm{rq\_loop\_log2}} \rfloor,\ 2^{16},\ 2^{24} - 1\big)

so rq_target / 65536 is the target share of I and Q values in the outer
levels. For Gaussian noise the usual 3-bit optimum (T about 0.59 sigma) puts
7.9 % there, which is rq_target = 5160.

While rq_freeze is 1, A is held at rq_manual x 2^16 and T = rq_manual. A
manual value of 0 is allowed and maps every sample to magnitude 3. When freeze
is released the loop continues from the manual value.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - rq_target
     - Target share of outer values, in units of 2^-16
   * - rq_loop_log2
     - Loop gain 2^-rq_loop_log2
   * - rq_freeze
     - Holds the step at rq_manual
   * - rq_manual
     - Manual step
   * - l1_trk_level, l1_acq_level, l5_trk_level (status)
     - Current step T of each stream

Every stream's loop closes in four cycles, which the three-cycle input spacing
allows because a stream's samples are at least six cycles apart.

Snapshot writer
---------------

A snapshot is 40,920 acquisition samples (20 ms), one ``snap_byte_t`` each:
bits 2:0 hold I (sign in bit 2), bits 5:3 hold Q, bit 6 the blank flag and
bit 7 an even parity bit, chosen so that the XOR of all eight bits is zero.
Byte k of word a (bits 8k + 7 to 8k of the 256-bit word) is sample 32a + k of
the capture. The capture fills words 0 to 1278, and word 1278 holds samples
40,896 to 40,919 in bytes 0 to 23 with zeros in bytes 24 to 31. Words are
written in address order, each once.

i_cap_start arms the writer when o_cap_busy is low, and is ignored otherwise.
The capture begins with the first L1 input sample whose SC is a multiple of
CAPTURE_ALIGN (40,920) and that arrives in a cycle after the one in which
i_cap_start was high. That sample is the first input of acquisition sample m0,
and o_cap_sc = 20 m0. For example, a start just before the input with SC
123,457 gives o_cap_sc = 163,680. A start before the first sample after reset
captures from SC 0.

o_cap_busy is high from the cycle after i_cap_start until the capture ends.
After the last word is written, o_cap_done is high for one cycle, in the cycle
after the final o_snap_we, and o_cap_busy is low in that same cycle.
o_cap_sc holds its value until the next capture begins.

A pulse on i_sample_restart while o_cap_busy is high ends the capture,
whether it is still waiting for alignment or already writing. o_cap_abort is
high for one cycle in the cycle after the pulse, o_cap_busy is low in that
cycle, and no o_cap_done follows. The RAM contents are then undefined. The
job engine reports the abort with cause ``ACQ_ABORT_RESTART``. A restart while
idle has no effect. The SC count itself is not touched by a sample restart.

Builds
------

With EN_L5 = 0 the L5 chain is left out. The L5 inputs are ignored,
o_l5_pair_valid stays low, and l5_trk_level reads zero.

Verification
------------

The unit tests drive both bands at one sample every three cycles with random
longer gaps, compare every pair, level and snapshot word with a NumPy model of
this page, and check the pair SCs, the pair latency, the capture alignment, the
done and abort rules and the parity of every byte.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - dec_stream
     - 200,000 samples per band with blanked bursts and full-scale values, all
       three level loops running
   * - dec_capture
     - A capture from SC 0 aborted by a restart, then a capture that waits for
       alignment and completes
   * - dec_freeze_l1only
     - EN_L5 = 0, frozen levels including a manual step of 0
   * - dec_reset
     - A sample restart with the next sample in the following cycle, then a
       core reset while a capture writes, and a capture start with the first
       sample after it
