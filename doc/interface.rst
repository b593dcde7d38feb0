Interface
=========

Gunnel-GNSS is seen from outside through two front-end sample ports, an
AXI4-Lite register slave, an AXI4 write master that puts records into rings
in system memory, one interrupt line and a PPS output. The host programs the
front ends, the acquisition job queue and the tracking channels through the
registers, and reads results from the rings. This page specifies everything
visible at those ports. The arithmetic behind the values in the records is in
the unit specifications under ``doc/spec``.

Ports and clocks
----------------

There are two clock domains. The sample domain runs on ``i_sample_clk``
(40.92 MHz in the product) and holds only the ADC capture, the time-mark
synchronizer and the AGC outputs. Everything else, both AXI interfaces
included, runs on ``i_core_clk`` (491.04 MHz, twelve times the sample clock,
of unknown phase). Tests may run the sample clock up to one third of the core
clock.

====================  ======  =====  ======  ============================================================
Port                  Dir     Width  Clock   Meaning
====================  ======  =====  ======  ============================================================
i_sample_clk          in      1      n/a     Sample clock of both front ends
i_sample_rst_n        in      1      async   Sample-domain reset, active low
i_l1_i, i_l1_q        in      4      sample  L1 ADC codes, two's complement
i_l5_i, i_l5_q        in      4      sample  L5 ADC codes, two's complement (unused if EN_L5 = 0)
i_time_mark           in      1      async   Time-mark input, captured to one sample
o_agc_l1, o_agc_l5    out     8      sample  AGC words to the RF chip
i_core_clk            in      1      n/a     Core clock
i_core_rst_n          in      1      async   Core reset, active low, and ARESETn of both AXI interfaces
i_s_axil_*            in/out         core    AXI4-Lite slave, 16-bit address, 32-bit data
o_m_axi_*, i_m_axi_*  in/out         core    AXI4 write master, 32-bit address, 64-bit data
o_irq                 out     1      core    Level interrupt, OR of the sticky status bits under the mask
o_pps                 out     1      core    Pulse per second
====================  ======  =====  ======  ============================================================

``i_time_mark`` is sampled only at the rising edges of ``i_sample_clk``. A
mark must therefore stay high for at least one sample period plus the setup
time of the capture flop (about 25 ns in the product), and low for as long
before the next mark. A shorter pulse can fall between two edges and is never
recorded, and two marks with a shorter gap between them merge into one.

The AXI4 master has no read channels. Its attributes are fixed: ``awid`` is 0,
``awlen`` is 7, ``awsize`` is 3 (8 bytes), ``awburst`` is INCR, ``awcache`` is
``0011`` (normal, bufferable, modifiable) and ``awprot`` is 0. Every beat has
all strobes set.

Build parameters
~~~~~~~~~~~~~~~~

==========  =======  =========================================================
Parameter   Default  Meaning
==========  =======  =========================================================
NUM_LANES   128      Acquisition lanes
NUM_L1_CH   48       L1 tracking channels (C/A or E1), numbered 0 to NUM_L1_CH - 1
NUM_L5_CH   24       L5 tracking channels, numbered NUM_L1_CH upwards
EN_L5       1        0 removes the L5 path and channels, its ports stay unused
EN_MPMON    1        0 removes the multipath taps 0, 1, 5 and 6, and with them E1 tracking
CODE_CHIPS  1023     Length of the acquisition code buffer in chips
JOB_DEPTH   8        Acquisition job queue entries (at most 8)
==========  =======  =========================================================

The host reads the values of a build from ``BUILD0`` and ``BUILD1``.

Resets
------

Each domain has its own active-low reset, synchronized inside the block and
used synchronously. A reset must be held low for at least two edges of its
own clock, and that clock must run meanwhile. No port accepts a transfer
while the logic behind it is in reset: the AXI4-Lite ``awready``,
``wready``, ``arready``, ``bvalid`` and ``rvalid`` and the master's
``awvalid`` and ``wvalid`` are held low, and front-end samples are ignored.
The first core cycle after the synchronized reset ends can already accept an
AXI4-Lite request.

A core reset alone clears every register, job, channel and ring to its reset
value. ``i_core_rst_n`` is also ARESETn of both AXI interfaces, so the
interconnect and the memory behind the master must be reset with it. A burst
cut off by the reset is never completed by the block, and a write response
that arrives after the reset is not expected. After a core reset the channel
shadow registers are filled with their reset values by an internal sweep of
``17 x NUM_CH`` cycles. A channel register access during the sweep is
accepted and answered once the sweep has finished.

A sample reset alone leaves the core running. The asynchronous sample FIFO is
always reset as a whole, and samples taken while either side is in reset are
discarded. When the FIFO runs again, the core sets the sticky
``SAMPLE_RESTART`` status bit, clears ``TIMEBASE.VALID``, and aborts a
snapshot capture in progress with an acquisition record of status
``ACQ_ABORT_RESTART``. SC keeps counting the samples that reach the core, so
after a restart it no longer matches the number of samples the ADC delivered.
The host re-arms the time base by writing ``TIMEBASE.REARM`` once it has
re-established time.

A restart loses every sample taken from the sample edge before the first edge
that sees ``i_sample_rst_n`` low until the FIFO's reset handshake has closed.
After the release the handshake needs two edges for the reset synchronizer,
four settling edges and two rounds of toggle and echo. Each round crosses
three flops in each domain and takes at most six sample edges while the core
clock runs at least three times as fast. The first sample to reach the core
is therefore one taken at most 20 sample edges after the first edge that sees
``i_sample_rst_n`` high. A reset seen low on n sample edges loses at most
n + 21 samples. Words that were already in the FIFO are popped before the core
side clears its pointer as long as the core clock runs, and are lost too if
it stops meanwhile.

The cases below follow from these rules.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Sample reset asserted before the FIFO handshake of a core reset has closed
     - It is part of that core reset. ``SAMPLE_RESTART`` stays clear, no
       capture is aborted and ``TIMEBASE`` is left as it is. The first sample
       after both has SC 0 and was taken after the sample reset. The handshake
       closes a few core cycles before that first sample arrives, and a sample
       reset asserted in between is an ordinary restart.
   * - Capture waiting for its aligned start
     - In progress. It is aborted with ``ACQ_ABORT_RESTART``.
   * - Search taking a capture of its own (for its dwell, a later segment, a
       verification test or a re-dwell)
     - The capture is in progress, and the search ends with one
       ``ACQ_ABORT_RESTART`` record. A capture is in progress from the cycle
       its job starts it until its done.
   * - Search reading a snapshot taken before the restart
     - Runs on unchanged, because the snapshot holds contiguous samples. Its
       record is the one it would have had without the reset.
   * - Jobs waiting in the queue
     - Not affected. They run later on the samples after the restart.
   * - Tracking channels, measurement epochs and PPS
     - Run on unchanged, with no status and no disable. SC counts only the
       samples that arrive, so a replica falls behind its signal by the time
       the lost samples span (24 samples are 0.6 L1 chip or 6 L5 chips). The
       loops pull it back or lose lock, and a hand-off start predicted from a
       snapshot taken before the restart is off by the same amount. The host
       decides from ``SAMPLE_RESTART`` whether to restart them.

Register map
------------

The slave decodes 16-bit byte addresses of 32-bit registers. Every access must
be a whole, aligned word with all four write strobes set. A read or write of
an unmapped address, a write of a read-only register, and a write with
partial strobes end in SLVERR and change nothing. ``awprot`` and ``arprot``
are ignored. Write-only registers read as zero.

Access types used below:

====  =========================================================
Type  Meaning
====  =========================================================
RO    Read only, writes end in SLVERR
RW    Read and write
W1C   Sticky, set by hardware, a write of one clears the bit
WO    Write only, the write starts an action, reads return zero
====  =========================================================

Bits outside the fields listed for a register are reserved. They read as zero
and writes to them are ignored. A register whose fields column names a single
value without a bit range uses all 32 bits. For example, writing 0xFFFFFFFF to
``CH_TAP6`` reads back as 0x000303FF.

Global registers
~~~~~~~~~~~~~~~~

======  ==============  =====  ==========  =========================================================================
Offset  Name            Type   Reset       Fields
======  ==============  =====  ==========  =========================================================================
0x0000  ID              RO     0x474E4C53  Block identifier
0x0004  VERSION         RO     0x00010001  Register map version, [31:16] major, [15:0] minor
0x0008  BUILD0          RO     build       [15:0] NUM_LANES, [23:16] NUM_L1_CH, [31:24] L5 channels (0 if EN_L5 = 0)
0x000C  BUILD1          RO     build       [15:0] CODE_CHIPS, [19:16] JOB_DEPTH, [24] EN_L5, [25] EN_MPMON
0x0010  CTRL            RW     0           [0] MEAS_EN, [1] PPS_EN
0x0014  STATUS          W1C    0           Sticky status, see below
0x0018  IRQ_MASK        RW     0           [16:0] one enable per STATUS bit
0x001C  REFUSE          W1C    0           Sticky refusal causes, see below
0x0020  SC_LO           RO     0           SC[31:0], a read also latches SC[63:32] into SC_HI
0x0024  SC_HI           RO     0           SC[63:32] as latched by the last SC_LO read
0x0028  TIMEBASE        RO/WO  0           [0] VALID (RO), [1] REARM (WO, sets VALID)
0x0030  PPS_NEXT_LO     RW     0           Next PPS SC, low word, staged until PPS_NEXT_HI is written
0x0034  PPS_NEXT_HI     RW     0           Next PPS SC, high word, a write loads both halves
0x0038  PPS_PERIOD      RW     40920000    Samples between PPS edges (one second)
0x003C  PPS_WIDTH       RW     4092000     Samples o_pps stays high (100 ms)
0x0040  TMARK_LO        RO     0           SC of the last time mark, low word, a read latches TMARK_HI
0x0044  TMARK_HI        RO     0           High word as latched by the last TMARK_LO read
0x0048  MEAS_NEXT_LO    RW     0           Next measurement epoch in L1 pairs (SC / 20), low word, staged
0x004C  MEAS_NEXT_HI    RW     0           High word, a write loads both halves
0x0050  MEAS_PERIOD     RW     204600      Epoch period in L1 pairs of 20 samples (100 ms)
0x0054  MEAS_SKIPPED    RO     0           Epochs skipped since MEAS_EN was last set, saturating
0x0058  MEAS_STATUS     RO     0           [0] armed, [1] draining, [15:8] records left in the latch buffer
0x005C  E1_SEC_CODE     RW     0           Secondary code of E1-C, chip k in bit k, a one is a chip of -1
0x0060  E1_SEC_LEN      RW     0           [5:0] secondary code length in chips, 0 (none) to 32
0x0064  E1_JUMP_LIMIT   RW     6           [3:0] bump-jump counter limit, 0 turns half-chip moves off
======  ==============  =====  ==========  =========================================================================

STATUS and IRQ_MASK bits:

===  ==============  ============================================================
Bit  Name            Set when
===  ==============  ============================================================
0    SAMPLE_RESTART  The sample domain was reset alone
1    SAMPLES_LOST    The sample FIFO overflowed
2    TRK_OVERRUN_L1  The tracking scheduler overran its L1 pair ring
3    TRK_OVERRUN_L5  The tracking scheduler overran its L5 pair ring
4    LATE_UPD        A loop update reached the datapath after its epoch
5    DUMP_DROP       A tracking dump was lost
6    REFUSED         A request was refused, the cause is in REFUSE
7    ACQ_RING_ERR    The acquisition ring stopped on an error response
8    MEAS_RING_ERR   The measurement ring stopped on an error response
9    CORR_RING_ERR   The correlation ring stopped on an error response
10   RING_DROP       A record was dropped by any ring
11   ACQ_REC         An acquisition record became visible (write pointer moved)
12   MEAS_REC        The last record of a measurement epoch left the latch buffer
13   MEAS_SKIP       A measurement epoch was skipped
14   TMARK           A time mark was captured
15   PPS             o_pps rose
16   CMT_DONE        A channel's pending flag cleared
===  ==============  ============================================================

``o_irq`` is high while ``STATUS & IRQ_MASK`` is not zero. A status event and
a write of one to the same bit in the same cycle leave the bit set.

REFUSE bits. A refused request ends in SLVERR, changes nothing else, and sets
``STATUS.REFUSED`` and its cause bits. A channel command or a seed is checked
in steps and reports the causes of the step that refused it (see Channel
programming and Seeding). Any other request sets every cause bit that applies:

===  ==========  =======================================================================================================
Bit  Name        Request refused
===  ==========  =======================================================================================================
0    PENDING     A write to a channel (other than CANCEL or a CMD of zero) whose commit is still pending, a seed to such
                 an L5 channel
1    MARGIN      A START whose start SC is less than START_MARGIN (4,092) samples ahead of SC
2    QUEUE_FULL  A job submitted while JOB_DEPTH jobs are held
3    NC          A search job with NC of 0 or above 64
4    VERIFY      A search job with A of 0, B of 0 or above A, V of 0, or VERIFY_PEAKS of 0 or above 4
5    SPACING     A channel commit or start with tap offsets out of range, narrower for E1 (see Channel programming)
6    CODE_LEN    A code length of 0, above CODE_CHIPS for a job, above 10,230 for a channel, or other than 4,092 for E1
7    BIT_SYNC    A seed whose L1 channel has no bit sync
8    HANDOFF     A job whose hand-off channel is absent, not L1, enabled, reserved or has a commit pending
9    RESERVED    A CMD write to a channel reserved by a job
10   SEED_CH     A seed with EN_L5 = 0, whose L1 channel is absent, not L1 or was last started as E1, or whose L5 channel is
                 absent, not L5, enabled or reserved
11   BAD_CMD     A CMD with more than one bit set, or a START to an enabled channel
12   RING_CFG    A ring ADDR or SIZE write while the ring is enabled, or SIZE outside 1 to 16
13   VMS         A search job with V above 20, because a test must fit the 20 ms snapshot
14   SIG_TYPE    A channel commit or start whose shadow selects E1 with EN_MPMON = 0, E1 on an L5 channel, or signal type 3
15   SIG_FIXED   A channel commit to an enabled channel whose shadow differs from it in signal type or code length
16   SEC_CFG     An E1_SEC_CODE or E1_SEC_LEN write while a channel last started as E1-C is enabled or has a
                 commit pending, or an E1_SEC_LEN above 32
===  ==========  =======================================================================================================

Front end, interference mitigation and decimation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each band has a front-end block at ``0x0100 + 0x40 x band`` and a mitigation
block at ``0x0200 + 0x40 x band`` (band 0 is L1, band 1 is L5). The fields are
those of ``fe_band_cfg_t``, ``fe_band_status_t``, ``imit_cfg_t``,
``imit_status_t``, ``dec_cfg_t`` and ``dec_status_t``, whose meaning is given in
``doc/spec/fe.rst``, ``doc/spec/imit.rst`` and ``doc/spec/dec.rst``.
Configuration fields reach the units the cycle after the register write.
Signed status fields are sign-extended.

======  =========  ====  =====  ============================================================================================================
Offset  Name       Type  Reset  Fields
======  =========  ====  =====  ============================================================================================================
0x00    FE_CFG0    RW    0      [3:0] dc_shift, [7:4] agc_win_log2, [11:8] stuck_win_log2, [14:12] agc_step, [16] agc_en, [31:24] agc_manual
0x04    FE_CFG1    RW    0      [15:0] agc_target, [23:16] agc_blank_limit
0x08    FE_STATUS  RO    0      [7:0] agc_word, [15:8] stuck, [16] saturated, [17] dc_escape
0x0C    FE_DC      RO    0      [15:0] dc_i, [31:16] dc_q
0x10    FE_HIST01  RO    0      [15:0] hist[0], [31:16] hist[1]
0x14    FE_HIST23  RO    0      [15:0] hist[2], [31:16] hist[3]
0x18    FE_HIST45  RO    0      [15:0] hist[4], [31:16] hist[5]
0x1C    FE_HIST67  RO    0      [15:0] hist[6], [31:16] hist[7]
======  =========  ====  =====  ============================================================================================================

======  ================  ====  =====  =============================================================================================================================================
Offset  Name              Type  Reset  Fields
======  ================  ====  =====  =============================================================================================================================================
0x00    IMIT_CFG0         RW    0      [0] blank_en, [2:1] notch_en, [4:3] notch_track, [11:8] blank_frac_log2, [15:12] notch_mu_log2, [19:16] notch_rho_log2, [31:24] blank_holdoff
0x04    IMIT_CFG1         RW    0      [8:0] blank_thresh
0x08    IMIT_NOTCH_INIT   RW    0      [15:0] notch_freq_init[0], [31:16] notch_freq_init[1]
0x0C    IMIT_BLANK_COUNT  RO    0      blank_count
0x10    IMIT_NOTCH_FREQ   RO    0      [15:0] notch_freq[0], [31:16] notch_freq[1]
0x14    IMIT_NOTCH_DEPTH  RO    0      [15:0] notch_depth[0], [31:16] notch_depth[1]
======  ================  ====  =====  =============================================================================================================================================

======  ==========  ====  =====  =========================================================================
Offset  Name        Type  Reset  Fields
======  ==========  ====  =====  =========================================================================
0x0300  DEC_L1_TRK  RW    0      [15:0] rq_target, [19:16] rq_loop_log2, [20] rq_freeze, [31:24] rq_manual
0x0304  DEC_L1_ACQ  RW    0      Same fields for the L1 acquisition stream
0x0308  DEC_L5_TRK  RW    0      Same fields for the L5 tracking stream
0x030C  DEC_STATUS  RO    build  [7:0] l1_trk_level, [15:8] l1_acq_level, [23:16] l5_trk_level
======  ==========  ====  =====  =========================================================================

Each level of ``DEC_STATUS`` starts at 32 after a core reset (decimation
specification, Level loop), so the register reads 0x00202020 until samples
arrive, and 0x00002020 with EN_L5 = 0.

With EN_L5 = 0 the L5 blocks stay in the map. Their configuration registers
are written and read as usual but drive nothing, and their status registers
read as zero.

Code memory
~~~~~~~~~~~

======  =========  ====  =====  ========================================================================
Offset  Name       Type  Reset  Fields
======  =========  ====  =====  ========================================================================
0x0400  CMEM_ADDR  RW    0      [11:0] word address of the next CMEM_DATA write
0x0404  CMEM_DATA  WO    n/a    32 chips, written to the code memory at CMEM_ADDR, which then increments
======  =========  ====  =====  ========================================================================

The chip order within a word is given in ``doc/spec/code.rst``. The host must
not rewrite words that a running job or an enabled channel is reading, and the
block does not check it.

A ``CMEM_DATA`` write is never lost. It goes into a write buffer of four words
in gnl_code, which writes the oldest word into the code memory in every cycle
in which the tracking chip service does not read that word's bank. When the
buffer is full, the write response is held until a word has left it, and
because the slave serves one request at a time, every later request waits too.
The chip service makes at most one request per cycle, so the hold ends after
the first cycle without a request at most. At the full tracking load (48 L1
and 24 L5 channels, a sample every 12 core cycles) the longest run of
back-to-back requests is 120 cycles, when an L1 pair lands with an L5 pair and
two more L5 pairs follow before the queue empties. A ``CMEM_DATA`` write
response is therefore held at most 124 core cycles longer than an unheld
write. The buffer of four takes a burst of four writes at full speed, and a
longer burst runs at the rate the chip service leaves free (at least 72 cycles
in every 240 at full load).

Acquisition job descriptor
~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor registers stage one ``job_t``. They keep their values after a
submit, so the next job only needs the fields that change.

======  ===============  ====  ==========  ============================================================================================================================
Offset  Name             Type  Reset       Fields
======  ===============  ====  ==========  ============================================================================================================================
0x0500  JOB_CTRL         RW    0x00000100  [1:0] kind (0 search, 1 capture), [2] new_capture, [3] search_thresh_en, [4] handoff_en, [11:8] attempts, [22:16] handoff_ch
0x0504  JOB_TAG          RW    0           [15:0] tag, returned in the record
0x0508  JOB_CODE_POLY    RW    0           [13:0] poly_a, [29:16] poly_b
0x050C  JOB_CODE_INIT    RW    0           [13:0] init_a, [29:16] init_b
0x0510  JOB_CODE_LEN     RW    0x03FF0000  [13:0] len_a, [29:16] code_len
0x0514  JOB_CODE_CTRL    RW    0           [3:0] stages_a, [7:4] stages_b, [8] out_inv, [9] use_mem, [27:16] mem_base
0x0518  JOB_CENTRE_RATE  RW    0           centre_rate, signed
0x051C  JOB_BINS         RW    0x07FE0000  [14:0] start_bin, [30:16] bin_count
0x0520  JOB_DWELL        RW    0x0203230A  [6:0] nc_ms (10), [10:8] a_tests (3), [14:12] b_needed (2), [20:16] v_ms (3), [26:24] verify_peaks (2)
0x0524  JOB_ALPHA        RW    0x00002800  [15:0] alpha (2.5)
0x0528  JOB_TIMING       RW    0x07D00064  [15:0] penalty_ms (100), [31:16] confirm_ms (2000)
0x052C  JOB_SUBMIT       WO    n/a         Any write submits the staged descriptor
0x0530  JOBQ_STATUS      RO    0           [3:0] entries held, [15:8] entry held mask, [16] engine busy, [17] full
0x0534  JOBQ_LAST        RO    0           [2:0] entry index of the last accepted job
======  ===============  ====  ==========  ============================================================================================================================

The meaning of the search fields is in ``doc/spec/det.rst``.

L1-to-L5 seeding
~~~~~~~~~~~~~~~~

======  =========  ====  =====  ==============================================================
Offset  Name       Type  Reset  Fields
======  =========  ====  =====  ==============================================================
0x0600  SEED_BIAS  RW    0      code_bias of the seed request
0x0604  SEED_REQ   WO    n/a    [6:0] L1 channel, [14:8] L5 channel, the write requests a seed
======  =========  ====  =====  ==============================================================

Rings
~~~~~

Ring r (0 acquisition, 1 measurement, 2 correlation) has its block at
``0x0700 + 0x20 x r``.

======  ===========  =====  =====  =================================================================
Offset  Name         Type   Reset  Fields
======  ===========  =====  =====  =================================================================
0x00    RING_ADDR    RW     0      [31:6] base address of the ring, bits [5:0] read as zero
0x04    RING_SIZE    RW     1      [4:0] log2 of the ring size in records, 1 to 16
0x08    RING_WP      RO     0      [15:0] hardware write pointer, in records
0x0C    RING_RP      RW     0      [15:0] host read pointer, in records, masked to the ring size
0x10    RING_CTRL    RW/WO  0      [0] ENABLE (RW), [1] REARM (WO)
0x14    RING_STATUS  RO     0      [0] stopped, [1] full, [2] re-arm waiting, [6:4] bursts in flight
0x18    RING_DROPS   RO     0      Records dropped since the ring was last armed, saturating
0x1C    RING_ERRORS  RO     0      Error responses since the ring was last armed, saturating
======  ===========  =====  =====  =================================================================

Tracking channels
~~~~~~~~~~~~~~~~~

Channel c has its block at ``0x4000 + 0x80 x c``. L1 channels come first,
then the L5 channels. An access to a channel at or above the build's channel
count ends in SLVERR. Words 0x00 to 0x40 are the channel's shadow registers.
They are read and written by the host only and reach the datapath through the
commit commands of ``CH_CMD``.

======  ==================  ====  ==========  ==============================================================================================================
Offset  Name                Type  Reset       Fields
======  ==================  ====  ==========  ==============================================================================================================
0x00    CH_TAP01            RW    0x00800100  [9:0] tap_off[0], [25:16] tap_off[1]
0x04    CH_TAP23            RW    0x00000080  [9:0] tap_off[2], [25:16] tap_off[3]
0x08    CH_TAP45            RW    0x03800380  [9:0] tap_off[4], [25:16] tap_off[5]
0x0C    CH_TAP6             RW    0x00000300  [9:0] tap_off[6], [16] rec_corr, [17] rec_meas
0x10    CH_CODE_POLY        RW    0           [13:0] poly_a, [29:16] poly_b
0x14    CH_CODE_INIT        RW    0           [13:0] init_a, [29:16] init_b
0x18    CH_CODE_LEN         RW    0x03FF0000  [13:0] len_a, [29:16] code_len
0x1C    CH_CODE_CTRL        RW    0           [3:0] stages_a, [7:4] stages_b, [8] out_inv, [9] use_mem, [11:10] sig_type, [27:16] mem_base
0x20    CH_LOOP_PLL         RW    0x25FD0E1C  [15:0] pll_k1, [31:16] pll_k2
0x24    CH_LOOP_FD          RW    0x00420520  [15:0] fll_k1, [31:16] dll_k1
0x28    CH_LOOP_CTRL        RW    0x00158000  [15:0] lock_thresh, [19:16] alpha_log2, [20] fll_en
0x2C    CH_CARR_RATE        RW    0           nco_set_t.carr_rate
0x30    CH_CODE_RATE        RW    0           nco_set_t.code_rate
0x34    CH_CARR_PHASE       RW    0           nco_set_t.carr_phase
0x38    CH_CODE_FRAC        RW    0           nco_set_t.code_frac
0x3C    CH_START_LO         RW    0           start SC, low word
0x40    CH_START_HI         RW    0           start SC, high word
0x44    CH_CMD              WO    n/a         [0] COMMIT_CFG, [1] COMMIT_NCO, [2] START, [3] DISABLE, [4] CANCEL
0x48    CH_STATE            RO    0           [0] pending, [1] enabled, [2] reserved, [7:4] generation, [9:8] kind of the last commit, [14:12] reserving job, [17:16] signal type of the last start
0x50    CH_STAT_FLAGS       RO    n/a         [0] locked, [1] bit_sync, [2] false_lock, [31:16] cn0
0x54    CH_STAT_SLIPS       RO    n/a         [15:0] slips
0x58    CH_STAT_PROMPT_I    RO    n/a         prompt_i, sign-extended
0x5C    CH_STAT_PROMPT_Q    RO    n/a         prompt_q, sign-extended
0x60    CH_STAT_CARR_RATE   RO    n/a         carr_rate
0x64    CH_STAT_CODE_PHASE  RO    n/a         code_phase
0x68    CH_STAT_AMP01       RO    n/a         [15:0] tap_amp[0], [31:16] tap_amp[1]
0x6C    CH_STAT_AMP23       RO    n/a         [15:0] tap_amp[2], [31:16] tap_amp[3]
0x70    CH_STAT_AMP45       RO    n/a         [15:0] tap_amp[4], [31:16] tap_amp[5]
0x74    CH_STAT_AMP6        RO    n/a         [15:0] tap_amp[6], [31:16] mp_asym
0x78    CH_STAT_E1          RO    n/a         [15:0] jumps, [16] jump_dir, [17] sec_known, [23:20] bump, [28:24] sec_chip
======  ==================  ====  ==========  ==============================================================================================================


The shadow words are not reset by the register reset itself. After a core
reset an internal sweep writes the reset values above into every channel. For
the three loop words the table above gives the L1 gains. They reset to the
gains of the channel's band, the L1 set in channels 0 to NUM_L1_CH - 1 and the
L5 set in channels NUM_L1_CH and up:

============  ==========  ==========
Register      L1 reset    L5 reset
============  ==========  ==========
CH_LOOP_PLL   0x25FD0E1C  0x079902D2
CH_LOOP_FD    0x00420520  0x000D0106
CH_LOOP_CTRL  0x00158000  0x00158000
============  ==========  ==========

A channel that the host starts, or that a hand-off or a seed starts, without
any write to its loop words therefore runs with its own band's gains (see
Starts from the loop engine). The L5 gains are the L1 gains scaled to the L5
sample rate (loop specification, Configuration).

A tap offset is a 10-bit two's complement number of 1/256 chip, added to the
prompt code phase. A positive offset reads the code ahead of prompt, so the
early tap has a positive offset and the late tap a negative one. For example,
0x080 is +128 and puts tap 2 half a chip early, while 0x380 is -128 and puts
tap 4 half a chip late. The reset taps 0 to 6 lie at +1, +0.5, +0.5, 0, -0.5,
-0.5 and -1 chip. Early and late sit half a chip from prompt, and the
multipath taps 1 and 5 start on top of them, so the host moves those two
before it relies on the multipath monitor. ``CH_STAT_*``
reads fetch ``ch_status_t`` from the loop engine through its status port at
the time of the read, so two reads of one channel can come from different
updates.

Channel programming
-------------------

A channel is programmed in two steps. The host writes the shadow words, which
changes nothing in the datapath, and then writes ``CH_CMD`` with exactly one
bit set. A ``CH_CMD`` write of zero is accepted and does nothing, also on a
reserved or pending channel. Each command bumps the channel's 4-bit commit
generation, travels to the tracking datapath as one ``trk_cmt_t``, and sets
the channel's pending flag until gnl_trk reports the commit done. Dumps and loop updates carry the
generation they were computed under, and the datapath drops any from an older
one, so an update computed before a command never lands after it.

==========  ==============  =========================================================================
Command     trk_cmt_t kind  What goes with it
==========  ==============  =========================================================================
COMMIT_CFG  CMT_CFG         Tap offsets, record options, code length and signal type in ``cfg``. The loop
                            configuration goes to gnl_loop with a keep reinit, which moves its
                            generation on and nothing else. The code setup goes to gnl_code only if
                            the channel is disabled. NCO rates and loop state are left alone.
COMMIT_NCO  CMT_NCO         Rates and phases in ``nco``. gnl_loop reinitializes its filters from them
                            with the new generation.
START       CMT_START       Everything above plus ``start_sc``. Code setup, loop configuration and
                            reinit are all sent. The channel must be disabled.
DISABLE     CMT_DISABLE     A reinit with zero rates, which clears the channel's loop state (bit sync,
                            prompt, lock and E1 counts). gnl_trk clears the channel's pending loop update.
CANCEL      CMT_DISABLE     As DISABLE, and accepted while a commit is pending, which it
                            replaces.
==========  ==============  =========================================================================

A COMMIT_CFG writes the code setup when the channel is disabled in the cycle
before the write, as gnl_trk reports it on ``i_ch_enabled``. The bit changes
only when gnl_trk applies a start or a disable, and a COMMIT_CFG is refused
while any commit of the channel is pending, so the bit is the channel's state
for the whole time the command is handled.

The signal type in ``cfg`` is always the channel's own, the type of its last
start, because a COMMIT_CFG never changes it. A configuration or NCO commit
applies at the channel's next dump boundary (its code epoch on C/A and L5). A
start applies at the pair that begins at ``start_sc`` (the first pair that
begins at or after it, if ``start_sc`` is not a pair boundary). A NCO commit
wins over a loop update at the same epoch because the update carries the old
generation.

A command is checked in the steps below, in this order, and a refusal reports
only the causes of the first step that fails.

1. RESERVED if a job holds the channel, with BAD_CMD if more than one bit is
   set.
2. BAD_CMD if more than one bit is set. A CANCEL that passes this step is
   accepted.
3. PENDING if a commit is still pending.
4. The checks of the command itself, reported together. DISABLE and
   COMMIT_NCO have none, and the others have these:

   * COMMIT_CFG and START: SPACING unless the early tap (tap 2) is +13 to
     +256 (0.05 to 1 chip ahead of prompt), the late tap (tap 4) is -256 to
     -13, the prompt offset (tap 3) is 0 and, with EN_MPMON = 1, taps 0, 1, 5
     and 6 lie within plus or minus 256. CODE_LEN unless the code length is 1
     to 10,230. The shadow's signal type decides SIG_TYPE and whether the E1
     limits of SPACING and CODE_LEN apply (see Galileo E1 channels),
   * COMMIT_CFG to an enabled channel: SIG_FIXED if the shadow's signal type
     or code length differs from the channel's,
   * START: MARGIN unless ``start_sc`` is at least SC + 4,092 when the
     command is checked, and BAD_CMD if the channel is enabled.

So a write of 0x3 to a channel whose start is pending is refused with BAD_CMD
alone (REFUSE 0x00800), and a START there with PENDING alone (0x00001), even
when its ``start_sc`` is too close or the shadow holds taps out of range.

For example, to start channel 5 about 1 ms ahead the host writes the shadow
words, reads ``SC_LO`` and ``SC_HI``, writes ``SC + 40,920`` to
``CH_START_LO`` and ``CH_START_HI``, writes 0x4 to ``CH_CMD``, and polls
``CH_STATE.pending`` until it clears.

CANCEL is how the host withdraws a commit it no longer wants, for example a
start programmed far ahead. It always leaves the channel disabled. gnl_trk
keeps one commit per channel, and the DISABLE sent for a CANCEL takes the
place of the commit still pending there. The replaced commit is never
applied, so a cancelled start never starts the channel and a cancelled
configuration or NCO commit never changes it. The false-alarm disable of a
hand-off channel works the same way.

gnl_trk answers every commit with one done that carries the commit's
generation, except a commit that a DISABLE replaced, which gets none. The
pending flag is set by every commit and cleared only by a done whose
generation equals the channel's newest generation (the one ``CH_STATE``
shows). A commit and a done in the same cycle leave it set. A done for an
older commit leaves the flag alone. It comes when a start reached its pair
just before the DISABLE arrived, so the start was applied and the channel is
disabled again in its next service. For example, a START with generation 4
for a pair far ahead followed by a CANCEL (generation 5) ends with one done of
generation 5, and ``CH_STATE`` then shows the channel disabled, not pending,
generation 5.

The write response of a command returns after the commit has been accepted by
gnl_trk, or at once with SLVERR if it was refused. A shadow word can be read
at any time and returns what the host wrote last, never the active value.

Starts from the loop engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~

gnl_loop requests starts for acquisition hand-offs and L1-to-L5 seeds
(``start_req_t``). They pass through the same path as a host START, with a
generation bump, the channel's own tap offsets, loop configuration and record
options from its shadow, and ``nco`` and ``start_sc`` from the request. A
hand-off start therefore sends the L1 channel's loop words and a seeded start
the L5 channel's, each at its band's reset values unless the host has written
others. The
code setup comes from the job's descriptor for an L1 hand-off and from the
shadow for an L5 channel. A start for a channel with a pending commit waits
(``o_start_ready`` low) until the commit is done. A start is accepted and
dropped, with no commit, if it has ``refused`` set, if its ``start_sc`` is
less than 4,092 samples ahead of SC (a stale hand-off), or if it is for an L5
channel whose generation no longer matches the one sent with the seed because
the host has programmed the channel since. A dropped hand-off start never
confirms, so its job ends through the confirmation window. A hand-off start
is always a C/A start, whatever signal type the shadow holds, and a seeded
start has signal type 0 like every L5 start.

Seeding
~~~~~~~

A write of ``SEED_REQ`` reads the L1 channel's status from gnl_loop and sends
``seed_req_t`` with the L5 channel's current generation and ``SEED_BIAS``. It
is refused with BIT_SYNC if the L1 channel has no bit sync, SEED_CH if the
channel numbers do not name an L1 and a disabled, unreserved L5 channel of the
build or the L1 channel was last started as E1, and PENDING if the L5 channel
has a commit pending, all that apply together. BIT_SYNC is judged only when
EN_L5 = 1 and the first number names an L1 channel of the build. A seed whose
first channel is absent or an L5 channel, and every seed with EN_L5 = 0, is
refused with SEED_CH and without BIT_SYNC, whatever the bit sync. The write
response returns once gnl_loop has taken the request.

Galileo E1 channels
~~~~~~~~~~~~~~~~~~~

Every L1 channel can track the Galileo E1 open-service signal instead of GPS
C/A, in builds with EN_MPMON = 1. The signal type is the ``sig_type`` field of
``CH_CODE_CTRL`` and goes with the code setup:

====  ======  ==================================================================
Type  Signal  Code setup
====  ======  ==================================================================
0     C/A     Any code of 1 to 10,230 chips (also every L5 channel)
1     E1-B    Data component, a code of 4,092 chips (4 ms), stored in the code memory
2     E1-C    Pilot component, a stored code of 4,092 chips and the secondary code
3     none    Refused with SIG_TYPE
====  ======  ==================================================================

A START takes the signal type from the shadow, and the channel keeps it until
its next start, so the type never changes under a running channel.
``CH_STATE`` shows the type of the last start sent to gnl_trk. A COMMIT_CFG
never changes it. On an enabled channel a COMMIT_CFG is refused with SIG_FIXED
when the shadow differs from the channel in signal type or code length, and on a
disabled channel the shadow's type waits for the next START. A hand-off start
is C/A with the job's code whatever the shadow holds, so acquisition never
starts an E1 channel, and the host starts E1 channels itself from a code phase
and Doppler it predicts. In a build with EN_MPMON = 0, a COMMIT_CFG or START
whose shadow selects type 1 or 2 is refused with SIG_TYPE, and so is one on an
L5 channel. The E1 limits of SPACING and CODE_LEN below follow the shadow's
type alone, so such a refusal can carry those causes as well. Type 3 gets the
C/A limits.

Firmware writes the E1 primary codes into the code memory like any stored
code, with ``use_mem`` set and a code length of 4,092. A code takes 128 words,
so the memory holds 32 of them at ``mem_base`` 0, 128, 256 and so on, for
example both components of 16 satellites. Any other code length on an E1
channel is refused with CODE_LEN.

Taps. On an E1 channel the taps have these roles, with offsets in 1/256 chip
and positive offsets early, as for C/A:

===  ==========  =====================  =================================
Tap  Role        Usual offset           Range accepted on E1
===  ==========  =====================  =================================
0    monitor     free                   -256 to +256
1    very early  +128 (half a chip)     -256 to +256
2    early       +64                    +13 to +85
3    prompt      0                      0
4    late        -64                    -85 to -13
5    very late   -128 (half a chip)     -256 to +256
6    monitor     free                   -256 to +256
===  ==========  =====================  =================================

Early and late at +64 and -64 (half a chip early minus late) are the
recommended setting. At the L1 code rate they lie exactly two samples apart,
so the zero of early minus late stays on the peak wherever the sample grid
falls on the chips. A narrower pair settles off the peak by an amount that
depends on the grid phase, and a channel with little code Doppler follows that
bias for seconds. The loop specification states its bandwidth, slip and jitter
figures for +-64 with the loop words below, the move figures for both +-64 and
+-26, and the discriminator scale at other spacings. The BOC(1,1) correlation
peak crosses zero a third of a chip from prompt, and beyond that the
discriminator settles off the peak, so an early tap above +85 or a late tap
below -85 is refused with SPACING. Note that the reset taps (early and late
half a chip out) are refused for E1, so the host writes ``CH_TAP23`` and
``CH_TAP45`` before an E1 start. Taps 1 and 5 feed the ambiguity check below
and keep their reset offsets of +128 and -128 in normal use. The correlation
has its side peaks there.

The reset loop words are set for C/A. Before an E1 start the host writes the
E1 words below together with the taps. The loop specification derives them
and gives the slip and jitter figures that they reach at 30 dB-Hz.

=============  ==========  ====================================================
Register       E1 value    Fields
=============  ==========  ====================================================
CH_TAP01       0x008000C0  tap 0 +192 (monitor), tap 1 +128
CH_TAP23       0x00000040  tap 2 +64, tap 3 0
CH_TAP45       0x038003C0  tap 4 -64, tap 5 -128
CH_TAP6        0x00000340  tap 6 -192 (monitor), record bits as needed
CH_LOOP_PLL    0x1E040C8B  pll_k1 3211, pll_k2 7684 (16 Hz PLL)
CH_LOOP_FD     0x006E0520  fll_k1 1312 (not used on E1), dll_k1 110 (1.007 Hz)
CH_LOOP_CTRL   0x0005599A  lock_thresh 22938 (0.35), alpha_log2 5, fll_en 0
=============  ==========  ====================================================

Dumps. An E1 channel dumps every 1,023 chips, at chips 0, 1,023, 2,046 and
3,069 of its 4 ms code, so every channel dumps about once a millisecond. We
call these points, and the code epochs of C/A and L5 channels, dump
boundaries. Configuration and NCO commits and loop updates apply at the next
dump boundary. A channel starts at chip 0, and the dump that covers chips
1,023q to 1,023q + 1,022 has quarter index q, so the first, partial dump has
quarter 0. Correlation records carry the quarter index.

Secondary code. ``E1_SEC_CODE`` and ``E1_SEC_LEN`` hold the E1-C secondary
code (25 chips of 4 ms for Galileo), chip k in bit k, a one standing for a
chip of -1. They are firmware's like the primary codes. The loop finds the
secondary code's phase in the signs of each E1-C channel's prompts and then
wipes it off. From then on ``CH_STAT_E1`` and the measurement records give the
secondary chip with ``sec_known`` set. A length of 0 or 1 means that there is
no secondary code, and ``sec_known`` then stays clear. The two registers can
only be written while no channel whose last start was E1-C is enabled or has a
commit pending, and a length above 32 is refused, both with SEC_CFG. A pending
CANCEL of such a start also blocks them, because the start can reach its pair
before the CANCEL and run until the disable lands. For example, firmware
writes the 25 signs of the code with the first chip in bit 0 and a length of
25 before it starts the first E1-C channel.

Half-chip moves. The code loop of an E1 channel can settle on a side peak half
a chip from the true delay, where no lock detector sees it. The loop engine
therefore keeps a counter (``bump``) per channel that steps once per 20 ms
block while the carrier loop is locked, up when very early or very late was
stronger than prompt over the block and down otherwise. When a step leaves it
at or above ``E1_JUMP_LIMIT`` the loop asks for a half-chip move towards the
stronger tap and clears the counter. gnl_trk makes the move by raising or
lowering the code rate by ``JUMP_RATE`` (524,801, which is 2^31 / 4,092
rounded) for exactly one dump interval, so no chip is skipped or repeated and
the replica moves by half a chip to within 0.0004 chip. The correlation record
of the dump whose interval held the move has ``jump`` set with the direction,
and only such a move is counted in ``jumps``. A limit of 0 turns the moves
off. The loop specification gives the false-move interval on the main peak at
30 dB-Hz and the escape time from a side peak at 35 dB-Hz for the default
limit of 6.

``CH_STAT_E1`` fields, read from gnl_loop like the other status words:

=========  ==================================================================
Field      Value
=========  ==================================================================
jumps      Moves reported by gnl_trk since the channel's last reinit (start,
           NCO commit or disable), saturating at 65,535
jump_dir   Direction of the last reported move, 0 early (code ahead), 1 late
sec_known  The loop knows the secondary code's phase (E1-C only)
bump       The counter, 0 to 15
sec_chip   Secondary chip of the code period of the last dump taken, valid
           with ``sec_known``
=========  ==================================================================

Every field reads zero on C/A and L5 channels, and ``sec_known`` and
``sec_chip`` read zero on E1-B channels.

Acquisition jobs
----------------

A write of ``JOB_SUBMIT`` copies the staged descriptor into a free queue entry.
It is refused with QUEUE_FULL when all JOB_DEPTH entries are held. A search
job (kind 0) is also refused with NC, VERIFY, VMS or CODE_LEN as listed in the
REFUSE table, and a capture job (kind 1) is checked for the queue and the
hand-off channel only. An ``attempts`` value of 0 behaves as 1.

With ``handoff_en`` set, the hand-off channel must be an L1 channel of the
build that is disabled, not reserved and has no commit pending, or the job is
refused with HANDOFF. The check and the reservation are made in the same
cycle, and no host command can fall between them because the slave serves
one request at a time. The channel stays reserved until the job's record is
handed to the record master, and every ``CH_CMD`` write to it is refused with
RESERVED in the meantime. Shadow writes to a reserved channel are accepted, so
the host can set the taps a hand-off will use.

An entry is held from acceptance until its one record is handed to the record
master, whatever the outcome. Entries that are ready to run are issued to
gnl_det round robin as ``job_issue_t`` (entry index, attempt from 1, and
``force_capture``), and other jobs run while a job waits for a confirmation
or a penalty.

A result from gnl_det without a hand-off is final and becomes the job's record
at once. A result with a hand-off parks in its entry, and the confirmation
window of ``confirm_ms`` milliseconds starts. The loop engine answers with a
``confirm_t`` that carries the entry index.
The reset window of 2,000 ms leaves a margin over the lock time that the
loop specification gives for a hand-off at the lowest C/N0 it claims
(1.5 s), because a channel declares lock only once its pull-in has closed.

* Lock within the window: the record is written with status
  ``ACQ_ACQUIRED``.
* No lock, or the window expires: it is a false alarm. The channel is
  disabled with a CMT_DISABLE, and the entry waits ``penalty_ms``
  milliseconds and is issued again with ``attempt + 1`` and ``force_capture``
  set, while ``attempt < attempts``.
* Otherwise the parked result is written with status ``ACQ_FALSE_ALARM``.

Milliseconds are counted in samples (one tick per 40,920 samples counted by
the core), so a window of N ms ends between N - 1 and N ms after it starts. A
lock and a window expiry in the same cycle count as a lock. A confirmation
for an entry that is not waiting is ignored.

Wait bound
~~~~~~~~~~

Because the windows count samples, they would never end if the samples
stopped. An entry that waits for a confirmation or serves a penalty therefore
also counts core milliseconds, the ticks of one free-running prescaler in
gnl_time of CORE_MS_CYCLES core cycles (491,040 in the product, a parameter of
gnl_top so that tests and proofs can make it small). When the entry has seen window_ms + 2 of these ticks (window_ms being
``confirm_ms`` or ``penalty_ms``) without its sample-counted window ending,
the job ends:

* A confirmation wait is treated like a false alarm for the channel, which is
  disabled with a CMT_DISABLE. No further attempt is made.
* A penalty wait needs no disable, because the false alarm before it has
  already disabled the channel.
* The parked result is written with status ``ACQ_ABORT_TIMEOUT``, the channel
  is released with the record, and the entry is freed.

The first tick comes 1 to CORE_MS_CYCLES cycles after the wait starts, so a
wait ends at most (window_ms + 2) x CORE_MS_CYCLES + 2 core cycles after it
starts, however the samples run. With samples at their product rate the
sample-counted window always ends first, because N sample milliseconds are
N x 491,040 core cycles, less than the (N + 1) x CORE_MS_CYCLES at which the
bound can fire. The bound cannot fire early either when tests run the samples
faster than real time. A window end and the bound in the same cycle count as
the window end, and a lock and the bound in the same cycle count as a lock.

gnl_time hands the same ticks to gnl_det on ``o_core_tick``. The output is
high for exactly one core cycle in every CORE_MS_CYCLES, and the first tick
comes in the CORE_MS_CYCLES-th cycle after the core reset ends (with
CORE_MS_CYCLES = 5, in cycles 4, 9, 14 and so on, counting the first cycle
out of reset as 0). It is the tick that steps the wait counters above, and it
comes straight from the prescaler's register.

A capture is the other wait that needs samples, and gnl_det bounds it by
counting these ticks. A capture step (waiting for the
snapshot writer to be free, then for the capture to end) that sees 64 core
milliseconds without the capture ending cuts the job off as a sample restart
would, and the job ends in one ACQ_ABORT_TIMEOUT record with zero peaks and
counts. The record is offered to gnl_time at most 64 x CORE_MS_CYCLES + 25
core cycles after the step starts, which is 31,426,585 cycles (about 64 ms)
in the product. At the product rate a capture step needs about 43 ms at the
most, so the bound does not fire while samples come. A hand-off job whose
capture times out releases its channel with the record, as any job without a
parked result does. A capture abandoned at the bound carries on in gnl_dec if
the samples return, and its end is ignored, so a later capture waits for it
and no second record is made (``doc/spec/det.rst``, Capture wait bound).

With the samples stopped, every accepted job therefore ends. A job that
needs no capture runs on the snapshot it has, each capture step ends within
the bound above, and a parked result ends within the confirmation and penalty
bounds.

Time base
---------

SC is a 64-bit count of the samples popped from the sample FIFO. The first
sample after a core reset has SC 0, and every time in the registers and
records is an SC value. ``SC_LO`` returns the live low word of the latest
sample's SC (0 before the first sample) and latches the high word for the
next ``SC_HI`` read.

The time base is invalid after a core reset and after every sample restart,
and the host makes it valid with ``TIMEBASE.REARM``. While it is invalid no
PPS edge is made and no measurement epoch is armed.

PPS rises one cycle after the sample whose SC equals ``PPS_NEXT`` when
``PPS_EN`` is set, stays high for ``PPS_WIDTH`` samples, and ``PPS_NEXT``
advances by ``PPS_PERIOD``. A ``PPS_NEXT`` value that SC has already passed
never fires, and the host must program a new one.

A time mark is carried through the sample FIFO on the sample it coincides
with. ``TMARK`` holds that sample's SC and ``STATUS.TMARK`` is set. A later
mark overwrites an unread one.

Measurement epochs
~~~~~~~~~~~~~~~~~~

An epoch is an L1 pair boundary, so it is programmed in pairs of 20 samples
(``MEAS_NEXT`` and ``MEAS_PERIOD``). With ``MEAS_EN`` set and the time base
valid, the next epoch is armed in gnl_trk as soon as the latch buffer is
empty, provided it lies more than 40 samples ahead of SC. ``o_meas_arm`` is
then held high, with ``o_meas_sc`` equal to 20 x ``MEAS_NEXT``, until
``i_meas_done``. ``MEAS_NEXT`` advances by ``MEAS_PERIOD`` as the epoch is
armed. An armed epoch stays armed and is recorded at its pair, whatever is
written to ``MEAS_EN`` or ``MEAS_NEXT`` meanwhile. gnl_trk writes one
``meas_t`` per channel enabled at the epoch and then raises ``i_meas_done``,
also when no channel was enabled. Only then do the records go to the
measurement ring, in the order gnl_trk wrote them. An epoch that comes within 40
samples while the buffer is still armed or draining is skipped, counted in
``MEAS_SKIPPED`` and flagged by ``STATUS.MEAS_SKIP``. A record never mixes
two epochs. The host should program ``MEAS_NEXT`` ahead of SC before it
sets ``MEAS_EN``, because every epoch that SC has already passed is counted
as skipped while the block steps through them, one every two cycles. The
``rec_meas`` bit of ``CH_TAP6`` is stored and has no effect, because every
enabled channel is recorded at every epoch.

The tracking scheduler refuses a pair when its band's pair ring is full
(``STATUS.TRK_OVERRUN_L1`` or ``STATUS.TRK_OVERRUN_L5``). If the refused pair
is the epoch pair, the channels of that band have no state at the epoch, and
the epoch is abandoned. gnl_trk still waits until the other band's pass has
written its records, and then raises ``i_meas_done`` together with
``i_meas_abandon``. The time base drops the records that the epoch left in the
latch buffer, counts the epoch in ``MEAS_SKIPPED``, sets
``STATUS.MEAS_SKIP`` and arms the next epoch as usual. ``STATUS.MEAS_REC`` is
not set and nothing is written to the ring, so the ring only ever holds whole
epochs. As an example, when the L5 ring is full as the L5 pair at
SC = 20 x ``MEAS_NEXT`` lands, the L1 channels still write their records for
that epoch, the time base discards them, ``MEAS_SKIPPED`` goes up by one, and
the following epoch is recorded for every enabled channel.

Records and rings
-----------------

Every record is 64 bytes, written as one INCR burst of eight 64-bit beats at
``RING_ADDR + 64 x index``. Multi-byte fields are little-endian, and signed
fields are two's complement. Byte 0 holds the record type.

Acquisition record (type 0x01), from ``acq_result_t``:

====  ====  =================================================
Byte  Size  Field
====  ====  =================================================
0     1     0x01
1     1     status (``acq_status_e``)
2     1     [2:0] entry index, [7:4] attempt
3     1     [0] saturated, [1] handoff, [4:2] peaks_verified
4     2     tag
6     1     [6:0] hand-off channel, [7] handoff_en of the job
7     1     [2:0] tests_run, [5:3] tests_passed
8     8     capture_sc
16    4     floor
20    4     threshold
24    4     crossings
28    4     cycles
32    8     peak 0, then peaks 1 to 3 at 40, 48 and 56
====  ====  =================================================

A peak is 8 bytes: the cell value in bytes 0 to 3, the code bin in bytes 4
and 5, the Doppler bin sign-extended to a byte in byte 6, and zero in byte 7.
The four peaks are listed strongest first, by cell value in descending order.
Peaks of equal value keep the order of their slots in gnl_det's peak list
(``doc/spec/det.rst``), and empty slots, all zero, come last. For example,
slots holding 500, 0 (empty), 900 and 500 are recorded as 900, 500 (slot 0),
500 (slot 3) and the empty slot.

``tests_run`` and ``tests_passed`` count up to 7 and then stay at 7, so a
dwell of ten tests with eight crossings records 7 and 7. ``saturated`` is set
when an NC cell of the last dwell reached the cell limit of 2^32 - 1
(``doc/spec/det.rst`` says what the peaks, floor and threshold then hold).

====  ==================  ================================================================
Code  Status              Meaning
====  ==================  ================================================================
0x00  ACQ_ACQUIRED        Verified, handed off, and the channel confirmed lock
0x01  ACQ_VERIFIED        Verified, without a hand-off
0x02  ACQ_NOT_FOUND       No peak verified in any attempt
0x03  ACQ_CAPTURED        A capture job completed
0x04  ACQ_FALSE_ALARM     The channel did not lock, and no attempt is left
0x10  ACQ_ABORT_RESTART   A capture was cut off by a sample restart
0x11  ACQ_ABORT_PARITY    A snapshot parity error
0x15  ACQ_ABORT_TIMEOUT   A capture, confirmation or penalty wait reached its bound (see Wait bound)
====  ==================  ================================================================

Codes 0x12 to 0x14 are reserved and not written by this version. An
ACQ_ABORT_RESTART or ACQ_ABORT_PARITY record, and an ACQ_ABORT_TIMEOUT record
of a capture wait, carry zero peaks, floor, threshold, crossings, test counts,
peaks_verified and saturated, whichever step of the job was cut off.
ACQ_FALSE_ALARM records, and ACQ_ABORT_TIMEOUT records of a confirmation or
penalty wait, carry the search result that was parked for the confirmation,
with only the status changed. The two kinds of ACQ_ABORT_TIMEOUT record can be
told apart by ``handoff``, which is set only in the second.

Measurement record (type 0x02), from ``meas_t``:

====  ====  =====================
Byte  Size  Field
====  ====  =====================
0     1     0x02
1     1     [0] band (0 L1, 1 L5)
2     1     channel
3     1     [3:0] generation, [5:4] signal type
4     4     ms_count
8     8     epoch SC
16    2     code_chip
18    1     [4:0] secondary chip, [7] secondary chip known
20    4     code_frac
24    4     carr_phase
28    4     carr_cycles
32    4     carr_rate
36    4     code_rate
40    24    zero
====  ====  =====================

On an E1 channel ``code_chip`` is the chip within the 4,092-chip code,
``ms_count`` counts dump boundaries since the start, four to a code period,
and ``code_rate`` includes a half-chip move in progress (``JUMP_RATE`` added
or taken off). Byte 18 gives the secondary chip of the code period that holds
the epoch once the loop has found the secondary code's phase, and is zero
before that and on every channel other than E1-C.

Correlation record (type 0x03), from ``corr_t``. It is written only for
channels whose last configuration commit or start had ``rec_corr`` set:

====  ====  ======================================================================
Byte  Size  Field
====  ====  ======================================================================
0     1     0x03
1     1     [0] band, [1] partial, [2] locked, [3] jump, [4] jump direction, [6:5] quarter
2     1     channel
3     1     [3:0] generation, [5:4] signal type
4     4     ms_count
8     8     sc
16    4     carr_phase
20    2     cn0
22    42    tap_i[k] at 22 + 6k and tap_q[k] at 25 + 6k (k = 0 to 6), 3 bytes each
====  ====  ======================================================================

``jump`` is set in the one dump whose interval held a half-chip move, with
its direction (0 early, 1 late), and ``quarter`` is the dump's quarter index.
Both are zero on C/A and L5 channels, so records of those channels are the
same as before E1.

Ring rules
~~~~~~~~~~

A ring of size 2^n holds at most 2^n - 1 records. It is full when the slot
after the last one handed out is the host's read pointer. The write pointer
moves only when a burst's response comes back OKAY (or EXOKAY), in order,
so every record below ``RING_WP`` is in memory. The host consumes records
from ``RING_RP`` up to ``RING_WP`` and then writes ``RING_RP``.

Up to four bursts of any rings wait for responses at once on ID 0. The
sources are served round robin. A correlation dump that arrives while four
are queued is dropped and counted, because the loop engine cannot be held.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Measurement or correlation ring full
     - The record is dropped and RING_DROPS counts it.
   * - Acquisition ring full
     - The record waits, and gnl_det is held (``o_res_ready`` low) until the host moves RING_RP.
   * - Error response (SLVERR or DECERR)
     - The ring stops, RING_ERRORS counts it, STATUS sets the ring's error bit, and the write pointer stays below the failed record.
   * - Response for a burst behind the error
     - Counted in RING_DROPS whatever its response. The write pointer does not move.
   * - Record for a stopped or disabled ring
     - Dropped and counted. An acquisition job still ends and releases its entry and reservation.

Setting ``ENABLE`` on a disabled ring, or writing ``RING_CTRL`` with both
``ENABLE`` and ``REARM`` set, arms the ring once its bursts in flight have
returned. Arming clears the stop, ``RING_DROPS`` and ``RING_ERRORS``. Enabling
also sets ``RING_WP`` and ``RING_RP`` to zero, while re-arming continues at
``RING_WP``, so the failed record's slot is written again. Clearing
``ENABLE`` drops every later record and lets bursts in flight finish.
``RING_ADDR`` and ``RING_SIZE`` can be written only while the ring is
disabled.

Interrupts
----------

``o_irq`` is a level, high while any STATUS bit under IRQ_MASK is set. Every
STATUS bit is sticky and is cleared only by writing one to it. The host
clears the bits it has handled, and the line falls the cycle after the write
if nothing else is pending.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Read and write of one register arrive in the same cycle
     - The slave serves one request at a time. When a read and a write wait together, the kind not served last goes first, and after reset a read goes first. So after a write the read returns the old value, and after a read it returns the new one.
   * - A status event and a W1C write of the same bit in one cycle
     - The bit stays set.
   * - Host commit and loop update at one dump boundary
     - The commit wins, because the update carries the old generation and gnl_trk drops it.
   * - Configuration commit and dumps of the old generation still due
     - gnl_loop takes them as current and the loop state moves on, but gnl_trk drops their updates, so the NCO keeps its rates over the two intervals after the commit's boundary. The loop closes again from the first dump of the new generation.
   * - Host command and a loop start for one channel
     - Both go through one engine. Whichever is taken first makes the channel pending. A host command is then refused with PENDING, and a loop start waits.
   * - Host command and a job submit naming the same channel
     - They cannot interleave. Both go through the slave one at a time, and the submit reserves the channel in the same cycle as its check.
   * - Two jobs naming one hand-off channel
     - The second is refused with HANDOFF while the first holds the channel.
   * - False-alarm disable or CANCEL and a pending start on one channel
     - The disable replaces the start in gnl_trk, which answers both with one done of the disable's generation. If the start reaches its pair first, it is applied and answered, and the disable stops the channel in its next service. Its done clears the pending flag either way, and the channel ends disabled.
   * - Snapshot capture and a search
     - A capture is a job, so gnl_det never runs one while a search reads the snapshot (``doc/spec/det.rst``).
   * - Confirmation and window expiry in the same cycle
     - A lock wins.
   * - Records from two sources ready in the same cycle
     - Served round robin. The order between rings is free.
   * - Host writes ``RING_RP`` while a burst is launched
     - The ring's fullness uses the new pointer from the cycle after the write.
   * - Host writes code memory that a running job or channel reads
     - Not checked. The host must avoid it.
   * - ``CMEM_DATA`` write while the code memory's write buffer is full
     - The write response is held until a buffered word has been written, and requests behind it wait (see Code memory). No write is lost or reordered.
   * - Wait bound and the end of a sample-counted confirmation or penalty window in the same cycle
     - The window end wins. A confirmation window becomes a false alarm and a penalty ends in the next attempt, with no ACQ_ABORT_TIMEOUT record.
   * - Wait bound and a lock confirmation in the same cycle
     - The lock wins and the record is ACQ_ACQUIRED.
   * - Capture wait bound and the capture's done or abort in the same cycle
     - The done or abort wins. A done or abort that comes after the bound is ignored.
   * - Configuration or NCO commit and a half-chip move on one channel
     - A move covers the one interval that opens at the dump boundary where its loop update is applied. A commit applied at that boundary drops the update, and the move with it. A commit applied at the boundary that closes the interval leaves the move whole. Either way the replica moves by one interval of JUMP_RATE or not at all.
   * - Stale or late loop update while a move is in flight
     - gnl_trk ends the move at the closing boundary on its own, whether or not an update is applied there. A late update that carries a move is applied one boundary later, and the move covers that interval instead.
   * - Hand-off to a channel whose shadow holds E1
     - The channel starts as C/A with the job's code. The shadow keeps its contents, and ``CH_STATE`` shows C/A.
   * - COMMIT_CFG on a disabled channel whose shadow holds another signal type
     - Accepted. The type takes effect with the next START, and a hand-off start still makes the channel C/A.
   * - Secondary code write and an E1-C start
     - The slave serves one request at a time. A write before the START is used by the channel, and one after it is refused with SEC_CFG until the channel is disabled again.
   * - ``E1_JUMP_LIMIT`` write while channels track
     - Each channel uses the new limit from its next block end. The order between channels is free.

What was run
------------

The unit tests in ``dv/unit/time`` run gnl_time alone at four L1 and two L5
channels and a job depth of four. The testbench has its own AXI4-Lite host
tasks, an AXI4 memory model whose write responses can be delayed or turned
into SLVERR, and stand-ins for gnl_det, gnl_trk and gnl_loop. Expected record
bytes are built by the testbench from the record tables above, not taken from
the design.

================  ==========================================================================
Test              What it shows
================  ==========================================================================
time_regs         Reset values (the loop words of both bands), build registers, unmapped
                  and read-only accesses, partial strobes, W1C status with the interrupt,
                  the SC latch, the code memory window, and that include/gnl_regs.h
                  matches the package and gives the E1 signal types, register fields and
                  record fields of the tables above
time_same_cycle   A read and a write of one register in the same cycle, in both orders,
                  on a local register and on a channel shadow word
time_refusals     Every REFUSE cause, each on its own, and two causes at once (VMS with V
                  of 21 and 31, V of 20 accepted, and V ignored for a capture job)
time_commit       Configuration, NCO and start commits with what goes to gnl_trk, gnl_code
                  and gnl_loop, the pending flag, cancel, a stale L5 loop start, and the
                  loop words sent by an L5 loop start and an L1 host start at reset
                  values
time_queue_full   QUEUE_FULL with every entry held, and an entry freed by its record
time_ring_error   An error response stops the ring, the record behind it and a later one
                  are dropped and counted, their jobs end, and re-arm rewrites the slot
time_ring_okay    The write pointer waits for the OKAY response
time_acq_full     A full acquisition ring holds ``o_res_ready`` low until RING_RP moves
time_handoff      Reservation at acceptance, HANDOFF and RESERVED refusals, a false alarm
                  with disable, penalty and forced-capture retry, an ACQ_FALSE_ALARM record
                  that releases the channel, and an ACQ_ACQUIRED record
time_reset        Core reset with three beats of a burst sent, no handshake during reset,
                  a read and a write taken in the first cycle after reset
time_meas         PPS edge and width, epoch arming, measurement records, and a skipped epoch
time_abandon      An abandoned epoch after one record leaves the ring empty and counts as
                  skipped, and the next epoch is recorded in full
time_corr         Correlation records filtered by rec_corr, and drops on a full ring
time_cancel       A START far ahead cancelled, and a hand-off start replaced by the
                  false-alarm disable. A done for the replaced start leaves the channel
                  pending and sets no CMT_DONE, and the disable's done clears it
time_reserved     Every read-write register written with ones and with its reserved bits
                  alone reads back its field bits only
time_cmem_hold    A ``CMEM_DATA`` write held 300 cycles by a full code-memory buffer, with
                  no write, no response and a read waiting behind it, then a burst of
                  twelve writes against a buffer that drains every 37 cycles, each
                  landing once and in order
time_wait_bound   Built with CORE_MS_CYCLES = 70,000. With the samples stopped, a
                  confirmation wait and a penalty wait each end in one ACQ_ABORT_TIMEOUT
                  record within the bound, the first with one disable and the second
                  with none. With samples running a window ends first. A window end and
                  a lock each meet the bound in the same cycle and win
time_e1_refusals  SIG_TYPE for type 3 and for E1 on an L5 channel, the E1 limits of SPACING
                  (+85 and -85 taken, +86, -86, +12 and -12 refused, taps 1 and 5 still
                  within 256) and CODE_LEN (4,091, 4,093, 1,023 and 10,230), several causes
                  at once, SIG_FIXED on E1-B and C/A channels, a commit of another type to
                  a disabled channel, ``CH_STATE`` signal type, and SEED_CH from a channel
                  last started as E1
time_e1_sec_cfg   The E1 global registers at their ports, SEC_CFG for lengths of 33 and 63,
                  while an E1-C start is pending, cancelled and running, and never for
                  E1-B, and ``E1_JUMP_LIMIT`` written at any time
time_e1_handoff   A hand-off to a channel whose shadow holds E1-C starts C/A with the job's
                  code, and a seeded L5 start is C/A whatever its shadow holds
time_e1_status    ``CH_STAT_E1`` fields, and the E1 bytes of measurement and correlation
                  records
time_e1_l1only    Built with EN_MPMON = 0. E1-B and E1-C refused with SIG_TYPE, alone and
                  with SPACING or CODE_LEN, and the E1 registers present
================  ==========================================================================

Every test also checks ``o_core_tick`` in every cycle against a count of the
cycles since reset, and time_wait_bound sees it tick many times. The two
bands share the reset value of ``CH_LOOP_CTRL``, so only ``CH_LOOP_PLL`` and
``CH_LOOP_FD`` tell a channel given the wrong band's set.

gnl_time sees a sample reset only through ``i_fe_evt.sample_restart``. These
tests do not drive it, so the clearing of ``TIMEBASE.VALID`` by a sample
restart is not exercised here.
