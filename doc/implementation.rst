Implementation
==============

Gunnel-GNSS is built for the open ASAP7 PDK with its fakeram macros. The core
clock runs at 491.04 MHz (2,036 ps) and the sample clock at 40.92 MHz
(24,438 ps). Synthesis and timing use the slow corner (SS, 0.63 V, 100 C),
and the layout signs off at the slow (WC) and the fast (BC) corners. Every
figure on this page was measured with the make target named beside it, and the
tools behind each target are listed in ``tools/README.rst``.

The RTL is that of commit 084a0ed. It differs from the RTL of release 1.3
(commit 49139f5) only in gnl_det, whose search window was corrected and whose
drift multiplier now sums its total as a carry-select pair. Every figure on
this page was measured at 084a0ed, from one run of each target in the order of the table below, unless it names another commit or
comes from a trial. The trials (runs with changed constraints, margins or
testbenches, made outside the repository) ran on earlier RTL and were not
repeated.

=====================================  =====================================  ===========  =======
Figures                                Make target                            Wall time    Threads
=====================================  =====================================  ===========  =======
Layout of all ten units                ``make pnr``, ``make pnr-table``       772 s        4
Full-size synthesis, both builds       ``make synth``                         66 s         4
Unit synthesis and proofs              ``make synth-eq``                      133 s        4
Whole-build proofs, both builds        ``make synth-eq-top``                  348 s        4
Gate-level reset check                 ``make gates-synth``,                  32 s, 2 s    4
                                       ``make gates-reset``
Acquisition search on gates            ``make gates-acq``                     1,671 s      4
=====================================  =====================================  ===========  =======

Every target passed. Each ran with ``JOBS=4``, and the gate-level
simulations also with ``GATES_THREADS=4``.

Constraints
-----------

Three constraint files live in ``syn/``.

================  ==============================================================
File              Used for
================  ==============================================================
gnl_top.sdc       The whole design (``make synth``)
gnl_unit.sdc      Any core-clock unit on its own (``make synth-unit``, layout)
gnl_fe.sdc        gnl_fe, the one unit with both clocks
================  ==============================================================

A unit's ports meet registers of its neighbours, so each side of a port gets
40% of the period as its input or output delay, and a path from one port
straight to another has only 20% left. The top-level ports get 30% of their
own clock. Every port has a separate minimum delay (20 ps on the core clock,
200 ps on the sample clock, and the negative of these on outputs), and the
reset ports are timed like any input, because each one feeds only the two
flops of its synchronizer.

The setup uncertainty is 50 ps on the core clock and 100 ps on the sample
clock. Hold keeps 20 ps, because it launches and captures on the same edge
and jitter does not reach it.

Clock crossings
~~~~~~~~~~~~~~~

The core and sample clocks have no phase relation, and every path between
them lies in gnl_fe. It ends at the first flop of a synchronizer, at the AGC
word register of the sample side, or at the core's sample register ``smp_r``.
None of these can be timed against an edge of the other clock, but each is
correct only while its paths are short:

* The FIFO word is read from the storage through the read multiplexer into
  ``smp_r``, and it must settle there before the write pointer that announces
  it has come through its three synchronizer flops.
* A Gray pointer steps at most every third core cycle, so its bits must not
  reach the other side more than that period apart, or the other side can
  see a value that the pointer never held.
* The reset handshake of the library specification relies on every
  synchronized change resolving at most one edge late, so that a pointer that
  jumps to zero (three flops) is never used before the request level that
  announces it (two flops). A long path would add edges to that delay.
* The AGC word handshake has the same kind of dependence, between the held
  word and its request, with a margin of several edges.

Every path from one clock to the other, in both directions, is therefore
bounded to half a core period (1,018 ps) with clock latency ignored
(``set_max_delay -ignore_clock_latency``). The bound does not see clock
latency or skew, and the reset handshake relies on a change resolving at most
one capture edge late, so the other half of the period is left for that skew.
Hold is not checked between the two clocks (``set_false_path -hold``), because
no edge of one has a fixed place against the other. These two commands,
written the same way in ``gnl_top.sdc`` and ``gnl_fe.sdc``, are the only
timing exceptions in the design. The timer checks the bound against the delay
of the data path plus the capturing flop's setup time, without the clock
uncertainty, which it does not apply to a delay limit.

Synthesis, placement and repair take the bound like any other constraint,
and the layout sign-off reports the worst slack of the crossing paths at each
corner on a line of its own. ``make pnr-gnl_fe`` fails when either line is
missing or negative. The synthesis targets print the worst crossing path in
each direction, timed with ideal clocks.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst crossing slack (ps)
     - Make target
   * - gnl_fe layout, slow corner (WC)
     - 649.8
     - ``make pnr``
   * - gnl_fe layout, fast corner (BC)
     - 844.4
     - ``make pnr``
   * - gnl_fe synthesis, ideal clocks
     - 662.6 sample to core, 830.6 core to sample
     - ``make synth-eq``
   * - Default build synthesis, ideal clocks
     - 709.9 sample to core, 816.5 core to sample
     - ``make synth``
   * - L1-only build synthesis, ideal clocks
     - 709.3 sample to core, 814.2 core to sample
     - ``make synth``

The worst crossing path of the routed gnl_fe, at both corners, is the FIFO
word into the sample register (``u_fifo.mem_r`` through the read multiplexer
to ``smp_r``), 350 ps of data path at the slow corner. The worst path from the
core clock is the restart level of an AGC word handshake into its first
synchronizer flop (155 ps and 848.9 ps of slack at the slow corner in
``report_checks`` on the routed block of ``make pnr`` at commit dc4fea9,
which was not run again here). In both builds the worst path from the core
clock is an AGC handshake level into its first synchronizer flop.

Two levels changed at one edge are seen at most one edge apart while they
arrive less than one period of the capturing clock apart, less the flop's
setup and hold window. A request path at the bound beside a short pointer
path leaves half a core period for the clock skew between the two launching
and the two capturing flops. The crossing paths as laid out are 350 ps at
most.

To see that the flow honours the bound, we laid out gnl_fe again outside the
repository from copies of ``gnl_fe.sdc`` with lower limits. With the
sample-to-core limit at 250 ps, synthesis and repair shortened the FIFO word
path, and the crossing lines read 20.5 ps (WC) and 137.9 ps (BC). At 120 ps
the slow corner missed by 89.1 ps on that path, and ``make pnr-gnl_fe``
failed.

The synthesis estimate of gnl_fe on its own misses the clock by 76 ps
(``make synth-eq``), on paths from the port ``i_sample_rst_n`` to the first
flops of the sample side's synchronizers. Those are sample-clock paths. The
one to ``u_fifo.g_wr_ptr_sync[2]`` has 19,367.7 ps of slack against the sample
clock in ``report_checks`` on the synthesized netlist of ``make pnr``, and
19,318.5 ps at the slow corner on the routed block. The same flop input also
ends a crossing path from the read pointer, through the AND gate of the
synchronous reset, with 846.7 ps of slack under the bound. These three
figures were read at commit dc4fea9 and not again, and gnl_fe, its
constraints and its sign-off figures are the same here. The estimate gives
each pin a single required time, and the trials below show that here it is set
by the core-to-sample limit, to which the reset path is then held. They ran
``make synth-unit UNIT=gnl_fe`` with copies of ``gnl_fe.sdc`` outside the
repository.

======================================================  ==============
Change to the constraints                               Estimate (ps)
======================================================  ==============
None                                                    -76
Input delay of ``i_sample_rst_n`` 1,000 ps, not 4,888   -75
Both limits one core period                             -75
Core-to-sample limit 10,000 ps                          +41
Core-to-sample limit replaced by a false path           +2
Clock groups instead of both limits                     +6
======================================================  ==============

The port's delay is referred to the sample clock, and moving it moves the
start and the required time of the estimated path together. The figure is
therefore the estimate's, not a fault of the constraints, which stay as they
are. The whole design, whose sample reset reaches these flops from its
synchronizer, shows no such path.

Timing fixes
------------

Three paths missed the clock when their units were synthesized on their
own, and gnl_time missed setup and hold in layout. All four were fixed in the
RTL, and no unit computes any value differently.

gnl_dfft (8 ps short)
    The floor sum's first pair add read ``sum_r``, which also drives the
    write pins of the NC RAM, and the 33-bit saturating add before it was
    equally tight. The sums now keep their carry in ``total_r`` and saturate
    after the register, a first millisecond adds to zero instead of bypassing
    the adder, and the floor adders read their own copy of the final cells.
    The copy adds one cycle, so ``o_fl_valid`` now comes five cycles after the
    last write of a pass (``doc/spec/dfft.rst``). gnl_det delays the
    evaluation stream by 20 cycles, which still covers it.
gnl_det (8 ps short)
    The drift multiplier (``u_drift.u_mul``) summed its two pair sums into
    the 80-bit product in one add, from ``pair_r`` to ``o_p``, which missed
    the clock by 8 ps at commit 2b2c1c0, after the search window correction.
    The upper half is now summed with and without a carry in and picked by
    the carry of the lower half, with the same latency.
gnl_loop (37 ps short)
    The three readies (``o_seed_ready``, ``o_ho_ready``, ``o_dump_ready``)
    went through the priority mux and the channel compare of the dispatcher,
    a port-to-port path. Each ready is now built from registered state, the
    valids ahead of it and its own channel compare. Assertions check that each
    ready equals the dispatcher's pick.
gnl_time (layout, 30 ps setup and 124 ps hold short)
    Three wide inputs were written straight into storage: the acquisition
    results into all eight job entries, the measurement records into every
    word of the latch buffer and the correlation dumps into every entry of the
    record FIFO, about 7,400 flops in all. Hold repair has to delay each of
    those flops' inputs, and it stopped at its buffer limit. Each of these
    inputs now goes through one register first, so the records reach their
    storage one cycle later. SC is registered before the two 64-bit adds
    behind it (the epoch lead and the start margin), so both checks compare
    with an SC one cycle older than before. Loop starts and acquisition
    results are held by their senders until taken, so gnl_time now checks a
    copy registered in the request's first cycle, and ``o_res_ready`` rises
    from a flop one cycle after the queue has taken the result. Neither
    ready depends on a port in its own cycle any more, and assertions check
    that each request holds while it waits.

RAM macros
----------

The RAM wrappers (``doc/spec/lib.rst``) map every array above 4,096 bits to
the fakeram or fakeregfile macro whose tiles, each grown by the 2 um placement
halo, take the least floorplan area. The default build holds 114 macros with
64,222 square micrometres of macro area (``make synth``). On the earlier RTL
where the choice was first measured it gave 107 macros and 62,021 square
micrometres, against 60 macros and 109,611 square micrometres with the earlier
fixed choice. Most of the saving is the corner-turn RAM, whose 512 x 40 banks
take four fakeram7_128x64 each instead of two fakeram7_2048x39.

Register files in layout
~~~~~~~~~~~~~~~~~~~~~~~~

gnl_trk first failed to route with 419 DRC violations at its register files.
A layout of the wrapper alone with two fakeregfile_128x64 tiles
(``make pnr-gnl_ram_1r1w PNR_PARAMS_gnl_ram_1r1w="WIDTH=128 DEPTH=128"``)
showed the cause. The router left 387 shorts, spacing and end-of-line faults,
all at the one tile that the macro placer had put against the left core edge
with its pin edge facing that edge. The other tile, whose pins faced the core,
had none. A fakeregfile carries every signal pin on one edge, 144 nm apart
(96 nm on the smaller ones), and its M4 power straps end 24 nm from that
edge, so all of its pins must escape sideways through the 2 um halo. The power
grid and the halo were not the cause. With the platform's 2 um halo and the
two tiles placed by ``syn/pnr/macro_columns.tcl`` (pins facing the core,
``POST_MACRO_PLACE_TCL`` set to the script in the environment) the same
layout routed with no violation.

The gnl_trk layout therefore places its register files with that script, in
two columns along the left and right core edges, each facing inward. The area
choice also changed its channel state at 8 channels from eleven
fakeregfile_128x64 to fifteen fakeregfile_32x46. Without the script gnl_trk
also routed cleanly with the smaller tiles (WC setup 86.3 ps, hold 35.5 ps),
but the full-size tracking unit uses fakeregfile_128x64 again, so the layout
keeps the columns.

With the E1 fields in the channel state and the dump records, gnl_trk holds 28
fakeregfile_32x46 at 8 channels (16 for the channel state and 12 for the dump
FIFO). Each tile takes 18.8 um of a column with its halo, so the two columns
need 14 tiles and about 266 um each, where a square core at 40% utilization is
only 174 um high. The layout configuration therefore gives gnl_trk a core 2.6
times as high as it is wide (``CORE_ASPECT_RATIO``), about 280 by 108 um at
the same area.

Unit synthesis and equivalence
------------------------------

Measured with ``make synth-eq`` at full size, which synthesizes each unit on
its own with ``syn/gnl_unit.sdc`` (``syn/gnl_fe.sdc`` for gnl_fe) and proves
the netlist equal to the unit's RTL. The whole target took 133 s on four
threads (from 2 s for gnl_dec to 25 s for gnl_time). Area is in square
micrometres and includes the RAM macros. Slack is the synthesis estimate
after placement wires, clock tree and port buffers.
Synthesis trades spare time for area, so a met unit shows little slack.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Slack (ps)
     - Equivalence
   * - gnl_fe
     - 8,867
     - 2,024
     - 1,266
     - -76
     - equal
   * - gnl_imit
     - 16,298
     - 2,426
     - 2,265
     - +17
     - equal
   * - gnl_dec
     - 5,001
     - 1,199
     - 700
     - +177
     - equal
   * - gnl_code
     - 19,248
     - 5,019
     - 10,056
     - +15
     - equal
   * - gnl_acq
     - 36,793
     - 8,703
     - 30,173
     - +27
     - equal
   * - gnl_dfft
     - 52,724
     - 13,063
     - 19,085
     - +91
     - equal
   * - gnl_det
     - 33,665
     - 10,314
     - 5,390
     - +1
     - equal
   * - gnl_trk
     - 54,248
     - 15,269
     - 16,081
     - +58
     - equal
   * - gnl_loop
     - 40,320
     - 7,470
     - 15,999
     - +8
     - equal
   * - gnl_time
     - 61,826
     - 15,582
     - 11,789
     - +38
     - equal

Every unit but gnl_fe meets the clock on its own by the estimate. The miss
of gnl_fe is on sample-clock paths from its reset port, which the estimate
misjudges under the delay limit and which meet the sample clock by over 19 ns
in ``report_checks`` and after layout (Clock crossings above).

gnl_loop meets the clock by 8 ps. Its latest paths run from the
micro-instruction register ``u_core.uop_r`` to the multiplier's partial
products (``u_core.u_mul.pp_r``). The multiplier's last stage sums the upper
half of its 34-bit word twice, with and without a carry in, and picks one by
the carry of the lower half. A single add there was built as a ripple chain
of full adders and missed the clock by 16 ps. The unit's margin depends on
how synthesis sizes the rest of it, and it was 36 ps before the E1
missed-dump step and the reinit clear flag were added.

gnl_det meets the clock by 1 ps, on a path from the job register to the
slice products of the threshold multiplier (``job_r`` to
``u_eval.u_thresh.part_r``). It missed by 8 ps before the drift multiplier's
total was split (Timing fixes above), so a small change elsewhere in the unit
can make it miss again.

gnl_time used to miss the clock by 6 ps on a path from ``i_ch_enabled`` to
``o_ccfg_we``, which ran from port to port through the 72-way pick of the
channel's enable bit, so the unit constraints left it only 20% of the period.
``o_ccfg_we`` now comes from a registered copy of that bit.

Full-size synthesis
-------------------

Measured with ``make synth`` (``make synth-default`` and
``make synth-l1only``) with the RAM wrappers mapped to the fakeram macros
(``GNL_ASAP7_MACROS``). Each build took 33 s on four threads.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area
     - Slack (ps)
     - Macros
   * - default
     - 350,787
     - 84,056
     - 116,023
     - +49
     - 59 fakeram7_128x64, 9 fakeram7_256x256, 5 fakeram7_256x32, 2 fakeram7_2048x39, 39 fakeregfile_128x64
   * - l1only (EN_L5 = 0, EN_MPMON = 0)
     - 331,708
     - 83,825
     - 107,491
     - +23
     - 50 fakeram7_128x64, 9 fakeram7_256x256, 4 fakeram7_256x32, 2 fakeram7_2048x39, 35 fakeregfile_64x64

In the default build the latest path runs from the output valid flag of an
L1 notch filter to the low half-product register of an L5 notch
(``u_imit_l1.g_notch[0].u_notch.out_valid_r`` to
``g_imit_l5.u_imit_l5.g_notch[1].u_notch.lo_r``). In the L1-only build it runs
between two stages of the tracking datapath (``u_trk.u_dp.s2_r`` to
``u_trk.u_dp.ctl_r``). The 100 macros of the L1-only build take 58,076
square micrometres.

``make synth-eq-top`` synthesizes each shipped build whole, with the same
script and constraints as ``make synth``, and proves the netlist equal to the
RTL in one proof (``make synth-eq-top-default`` and
``make synth-eq-top-l1only``, 186 s and 162 s on four threads). The macros
(114 in the default build, 100 in the L1-only build) are compared at their
pins. The proof runs with both clocks, so glitches on clocks and resets and
the clock-domain crossings are not checked, and values the RTL leaves unknown
(an out-of-range index, a read of an unwritten word) may take any value in
the netlist. Both netlists have the cell counts of the table above.

.. list-table::
   :header-rows: 1

   * - Build
     - Result
   * - default
     - equal
   * - l1only
     - equal

Layout
------

The layout build has 32 lanes, 6 L1 and 2 L5 channels and both options on.
It is well over 40,000 cells, so ``make pnr`` lays it out unit by unit from
one flow configuration (``syn/pnr/config.mk``) and the unit constraints
above. ``syn/pnr/units.mk`` gives each unit's parameters. gnl_dfft, gnl_det,
gnl_trk, gnl_loop and gnl_time are over 40,000 cells on their own even at
these sizes, and each is still laid out whole. A unit passes when every net is
routed, the router leaves no DRC violation, setup and hold slack are not
negative at either corner, and the routed netlist is proved equal to the RTL.
gnl_fe, the one unit with both clocks, must also show the worst slack of its
crossing paths at both corners, and it must not be negative.
``make pnr-table`` prints the table below from the units' reports. Every row
is from one run of ``make pnr``, which took 772 s on four threads (from 35 s
for gnl_dec to 121 s for gnl_time).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Core area
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Routing
     - Equivalence
     - Macros
   * - gnl_fe
     - 10,968
     - 3,157
     - 20 / 45
     - 618 / 10
     - clean
     - equal
     - none
   * - gnl_imit
     - 18,713
     - 5,646
     - 72 / 50
     - 655 / 12
     - clean
     - equal
     - none
   * - gnl_dec
     - 6,654
     - 1,738
     - 220 / 55
     - 727 / 12
     - clean
     - equal
     - none
   * - gnl_code
     - 17,475
     - 40,082
     - 266 / 55
     - 313 / 5
     - clean
     - equal
     - 2 fakeram7_2048x39
   * - gnl_acq
     - 35,258
     - 49,162
     - 200 / 43
     - 688 / 8
     - clean
     - equal
     - 5 fakeram7_256x256, 8 fakeram7_128x64
   * - gnl_dfft
     - 61,246
     - 26,639
     - 210 / 41
     - 286 / 8
     - clean
     - equal
     - 1 fakeram7_256x256
   * - gnl_det
     - 47,407
     - 13,323
     - 54 / 40
     - 661 / 9
     - clean
     - equal
     - none
   * - gnl_trk
     - 84,216
     - 30,163
     - 100 / 30
     - 467 / 5
     - clean
     - equal
     - 28 fakeregfile_32x46
   * - gnl_loop
     - 56,214
     - 16,810
     - 22 / 47
     - 240 / 12
     - clean
     - equal
     - 3 fakeram7_128x64
   * - gnl_time
     - 92,188
     - 22,560
     - 51 / 48
     - 247 / 10
     - clean
     - equal
     - 1 fakeram7_256x32

Cells are the standard cells after routing, fillers and taps left out, and the
core area is in square micrometres. "Clean" means every net routed and no
DRC violation left by the router.

Every unit meets every target. gnl_fe has the least setup slack at the slow
corner (20.2 ps, from the port ``i_cfg[95]`` to the accumulator
``g_band[1].u_band.acc_q_r``), followed by gnl_loop (22.1 ps, from the port
``i_seed_valid`` to the dump register ``dump_r``) and gnl_time (51 ps, from
the channel shadow's staging register to the response error flag
``u_chan.resp_err_r``). Under the one-period bound the routed gnl_fe kept 277
ps of setup slack at the slow corner (commit b33149e). The worst crossing path
of gnl_fe meets its bound by 649.8 ps at the slow corner. The synthesis of
gnl_loop at the layout size meets the clock by 3 ps by its estimate (39,998
cells), on a path from ``u_core.uop_r`` to ``u_core.u_mul.pp_r``. The
synthesis of gnl_acq at the layout size misses it by 12 ps by its estimate
(19,577 cells), from ``ext_active_r`` to the lane phase ``u_lanes.phase_r``,
where the RTL before the lane-mask correction met it by 5 ps. The routed
gnl_acq meets the clock with 199.9 ps to spare at the slow corner. In the same
way the synthesis of gnl_det at the layout size misses the clock by 11 ps by
its estimate (33,397 cells), on the first pair add of the drift multiplier
(``u_drift.u_mul.part_r`` to ``pair_r``), and the routed gnl_det meets it with
54.1 ps to spare at the slow corner, from the port ``i_fl_lanes[2]`` to the
reciprocal register ``u_eval.recip_r``. At commit 2b2c1c0, before the drift
multiplier's total was split, the same synthesis met the clock by 9 ps and the
routed block by 89.9 ps. A trial that split every add of the multiplier and
the drift's rate sum the same way met the clock by 9 ps at the layout size but
missed it by 10 ps at full size (``make synth-eq-gnl_det``), on the pair add
of the floor mean (``u_eval.u_mean``), so it was not taken. The least hold slack is 5 ps, in gnl_code and gnl_trk
at the fast corner. In gnl_trk it is a flop-to-flop path between two stages of
the datapath's control pipeline (``u_dp.ctl_r``) whose capture flop sits later
on the clock tree than its launch flop.

The gnl_loop layout keeps 12 ps of hold margin before routing and the gnl_acq
layout 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``), where the
other units keep 10 ps. In gnl_loop, routing takes hold from bit 5 of the
state RAM's address, which runs through one inverter from
``u_core.o_ram_addr[5]`` to ``addr_in[5]`` of the three fakeram7_128x64
tiles of ``u_state_ram``, and with 10 ps the fast corner missed hold there by
4.2 ps on earlier RTL. A larger margin costs setup instead, because the hold
buffers on the paths from the request ports also sit on their long paths
into the hand-off and dump registers. On the RTL of commit 8f4e657, 15 ps
missed setup at the slow corner by 33.7 ps, from ``i_seed_valid`` to
``ho_r[134]`` through about twenty hold buffers (WC -33.7 / 55.6 ps,
BC 239.7 / 13.2 ps, otherwise clean and equal). With 12 ps, given on the make
command line (``make pnr-gnl_loop HOLD_SLACK_MARGIN_gnl_loop=12``), every
target was met, as it is in the table above. So a small change to gnl_loop
can make its layout fail again on one side or the other.

In gnl_acq, the default 10 ps left the fast corner 6.5 ps short of hold from
the port ``i_snap_wdata[44]`` to the write-data pin of a snapshot RAM tile
(fakeram7_256x256, whose hold time is 50 ps), on a net that feeds five tiles
(WC 419.8 / 45.9 ps, BC 832.0 / -6.5 ps, otherwise clean and equal). With
20 ps every target was met, and the slow corner kept 199.9 ps of setup slack.
The release 1.1 layout of gnl_acq met hold with 10 ps (9 ps at the fast
corner), and its RTL differs only in the lane mask, so this margin depends on
placement more than on the RTL.

Note that gnl_time still needs far more hold buffers than the other units:
about 13,900 after clock tree synthesis and 8,900 more after global routing,
against 11,500 and 2,400 in gnl_trk (release 1.1 took 13,300 and 5,600 in
gnl_time). The unit constraints launch an input 20 ps after an ideal clock
edge, while the registers of gnl_time capture about 200 ps after that edge
through the unit's own clock tree (190 to 220 ps at the slow corner after
routing, read at commit dc4fea9), so every flop fed from a port needs that
delay added. Before the fix, about 7,400 such flops sat behind the three wide
record inputs and repair ran out of buffers (15,204, with 124 ps of hold still
missing). A trial outside the repository timed the ports against a virtual
clock with the spread of the unit's own clock latency (80.9 ps early, 356.2 ps
late), which made hold worse (-259 ps at BC), so the constraints were left as
they are.

Gate level
----------

The default build at full size, synthesized whole by ``make gates-synth``
(the same script, constraints and cells as ``make synth-default``), runs in
the simulator with the platform's RVT cell models and the testbench's macro
models.

``make gates-reset`` starts every flop and every macro word unknown, holds
both resets for 40 core cycles, releases them, and checks for 400 core cycles
that every control output is known: the AXI valid and ready outputs, the
record master's valids and ``o_m_axi_bready``, ``o_irq``, ``o_pps`` and both
AGC words. It passes on the netlist (350,787 cells, the figures of
``make synth-default``), where ``make gates-synth`` took 32 s and the check
2 s. A copy of the testbench outside the repository with the resets never
asserted failed the same check on the netlist of commit cc94158, with the
control outputs unknown in all 400 cycles, so the check does see unknown
values.

``make gates-acq`` runs the acquisition search (``top_acq_search`` at full
size, as ``top_acq_search_full_macros``) on the netlist, from synthesis to
the check. It first elaborates the shell of ``dv/gates`` with the top
testbench (``make gates-shell``), with the RTL top renamed to stand in for
the netlist, so a probe or a file that the shell lacks stops the target
within a minute rather than after synthesis. It then synthesizes the netlist
and runs the RTL and the netlist from the same test line, the netlist as soon
as synthesis ends. The netlist keeps none of the internal nets that the
checker traces. The target therefore requires the stimulus files and the ring
records of the two runs to be equal byte for byte, and then gives the RTL's
trace and the netlist's records to the checker, which holds them to the
transaction model's results.

One run of the target, pinned to four cores of the 8-core machine with four
simulator threads, gave these results.

==========================  ===================================================
Step                        Result
==========================  ===================================================
Shell check                 elaborates with the top testbench
Synthesis                   350,787 cells, clock met by 49 ps (estimate)
RTL run                     passed, 63 CPU s to run
Netlist run                 passed, 862,320 samples in 27 minutes (3,956 CPU s)
Stimulus and ring records   equal byte for byte (captured and verified records)
Check                       no problem, peak at code bin 595, Doppler bin 2, as
                            the model's
==========================  ===================================================

The whole target took 28 minutes of wall time and passed. At commit dc4fea9,
pinned to two cores with two simulator threads, it had taken 27 minutes,
2,236 CPU s of them in the netlist's simulation, so the two further threads
gave no gain in wall time on the shared machine. At commit b69d145, on the
RTL of release 1.0, it had taken 120 minutes on a more heavily loaded machine.

What was not run
----------------

gnl_top is not laid out whole, since it is far over 40,000 cells, and no unit
is signed off at full size. The full-size tracking unit would place
fakeregfile_128x64 tiles, and the column placement was shown to route that
macro only on the wrapper alone with two tiles.

gnl_loop is under 40,000 cells at full size, so we tried it once, on earlier
RTL, with the layout-size flow
(``make pnr-gnl_loop PNR_PARAMS_gnl_loop=``, 39,636 cells from synthesis,
27 fakeram7_128x64 and 4 fakeregfile_128x64). It did not reach sign-off.
The router left 69 violations, 46 of them at the pin edge of one
fakeregfile_128x64 tile of the configuration RAM (``u_cfg_ram``), and the
final report stopped on four nets shorted to the power straps beside that
tile. This is the pin escape fault described above, and the unit has no
column placement. After global routing the worst setup slack at the slow
corner was 0.7 ps, from the reinit pending bits (``ri_pend_r``) to the
hand-off register (``ho_r``), so before detailed routing every path met the
clock, the multiplier add that misses the synthesis estimate included.

The gate-level runs use the default build at full size. The L1-only netlist
and the layout-size netlist were not simulated, and no netlist was simulated
with timing. The full-size design is timed at the slow corner only, by the
synthesis estimate.

At full size the crossing paths are timed by synthesis alone, with ideal
clocks.
