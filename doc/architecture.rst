Architecture
============

Gunnel-GNSS takes 4-bit complex samples from an L1 and an L5 RF front end,
cleans them of pulses and tones, decimates them and feeds two engines. The
acquisition engine searches a 20 ms L1 snapshot for one PRN at a time over
2,046 half-chip code bins and 64 Doppler bins, verifies the best peak on fresh
data and hands it to a tracking channel. The tracking engine runs 48 L1 C/A
and 24 L5 channels through one time-multiplexed correlator, and a shared loop
engine closes the carrier and code loops once per millisecond. A host drives
everything through AXI4-Lite registers, and an AXI4 master writes records into
rings in system memory.

.. code-block:: text

    L1 4b I/Q --+                        +-- imit L1 -- dec L1 --+-- 4.092 Msps ----------+
                +-- fe (async FIFO) -----+                       +-- 2.046 Msps -- snapshot
    L5 4b I/Q --+   AGC words out        +-- imit L5 -- dec L5 ----- 20.46 Msps ------+   |
                                                                                       v   v
      snapshot RAM - acq lanes - corner-turn RAM - dfft - NC RAM - det --hand-off--> loop  trk <-- code
           code -------+                                            |                 |  ^   | dumps
                                                         job control <---- time <-----+  +---+
                                                                          |  AXI4-Lite, IRQ
                                                                          +- AXI4 master (records)

Units
-----

==========  ===================================================================
Unit        What it does
==========  ===================================================================
gnl_fe      Captures both bands in the sample clock, carries them into the core
            clock through one asynchronous FIFO, removes DC, keeps the input
            histogram and AGC word per band and flags stuck or saturated bits.
gnl_imit    Per band: a pulse blanker and two cascaded adaptive complex notches.
gnl_dec     Decimates L1 to 4.092 and 2.046 Msps and L5 to 20.46 Msps,
            requantizes to 3 bits and writes the 20 ms snapshot.
gnl_code    Per-channel LFSR pairs and the stored-code memory, the chip service
            for tracking and the code loader for acquisition.
gnl_acq     Snapshot reader, centre-frequency rotation, NUM_LANES correlator
            lanes and the corner-turn RAM.
gnl_dfft    64-point pipelined FFT over each lane's partial correlations,
            magnitude squared and non-coherent accumulation.
gnl_det     Acquisition job control, maximum selection, CFAR threshold,
            A-of-B verification and hand-off.
gnl_trk     Channel scheduler and correlator datapath (NCOs, seven taps, dumps,
            commits and the measurement latch).
gnl_loop    The shared loop engine (PLL, FLL, DLL, lock, C/N0, bit sync,
            alpha trackers, hand-off and L5 seeding arithmetic).
gnl_time    Registers, time base, PPS and time marks, the job queue, channel
            programming and the record master.
==========  ===================================================================

Clocks and resets
-----------------

Two clocks run the block. The sample clock (40.92 MHz) only captures the ADC
words and drives the AGC words to the RF chip. Everything else, the two AXI
ports included, runs on the core clock at 491.04 MHz, twelve times the sample
rate but of unknown phase. Four things cross between them: the sample FIFO,
the FIFO's samples-lost marker (carried on the next accepted entry), the AGC
words through a request and acknowledge handshake, and each domain's reset
state through a synchronizer. Either reset resets the FIFO as a whole. A
sample reset alone leaves the core running but marks the time base invalid,
so the host must re-arm it.

The sample counter
------------------

The core counts samples as it pops them from the FIFO. That 64-bit count (SC)
is the time base for every unit. Each decimated stream is phase-locked to it:
L1 tracking pair n comes from input samples 20n to 20n+19, L5 pair n from 4n
to 4n+3, and acquisition sample m from 20m to 20m+19. Captures start where SC
is a multiple of 40,920, so a code bin keeps its meaning from one capture to
the next.

Acquisition
-----------

A pass streams NC milliseconds of the snapshot through the lanes at one sample
per cycle. Lane k holds one half-chip code bin and adds up 66 samples at a
time into a partial correlation, so a millisecond gives 31 partials per lane.
The FFT pads those to 64 points and turns them into 64 Doppler bins
484.375 Hz apart, and the magnitudes add up in the NC RAM. Sixteen passes of
128 lanes cover all 2,046 bins. While the first millisecond of one pass
overwrites the NC RAM, the old contents stream out to gnl_det, which keeps the
four best peaks, measures the noise floor and counts threshold crossings. The
best peak is then verified on fresh milliseconds (two of three tests by
default), following the parallel search of "Low complexity code acquisition"
(Yu and Collings).

Tracking
--------

gnl_trk serves one channel and two consecutive samples per cycle. Every
enabled channel is served exactly once per sample pair of its band. At full
load (48 L1 and 24 L5 channels) that takes 168 of every 240 cycles. Channel
state lives in a RAM that is read at issue and written back at the end of the
pipeline. At each code epoch a channel dumps its seven taps to gnl_loop, which
writes new carrier and code rates back into the channel's pending
configuration. They take effect at the channel's next epoch, with both phase
accumulators continuing.

Host interface
--------------

The register map, channel programming, the job descriptor, the record layouts
and the ring rules are in ``doc/interface.rst``. Unit arithmetic, which a
bit-exact model needs, is in the unit sections under ``doc/spec``.
