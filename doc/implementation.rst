Implementation
==============

Gunnel-GNSS is built for the open ASAP7 PDK with its fakeram macros. The core
clock runs at 491.04 MHz (2,036 ps) and the sample clock at 40.92 MHz
(24,438 ps). Synthesis and timing use the slow corner (SS, 0.63 V, 100 C),
and the layout signs off at the slow (WC) and the fast (BC) corners. Every
figure on this page was measured with the make target named beside it, and the
tools behind each target are listed in ``tools/README.rst``.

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
reset ports are timed like any input, because each one only feeds the first
flop of its two-flop synchronizer.

The setup uncertainty is 50 ps on the core clock and 100 ps on the sample
clock. Hold keeps 20 ps, because it launches and captures on the same edge
and jitter does not reach it. The two clocks are declared asynchronous. Every
crossing is a Gray pointer of the sample FIFO, a synchronizer input or AGC
data held under a request, so no crossing path is timed. This is the only
timing exception in the design.

Timing fixes
------------

Two paths missed the clock when the units were first synthesized on their
own. Both were fixed in the RTL, and neither unit computes any value differently.

gnl_dfft (8 ps short)
    The floor sum's first pair add read ``sum_r``, which also drives the
    write pins of the NC RAM, and the 33-bit saturating add before it was
    equally tight. The sums now keep their carry in ``total_r`` and saturate
    after the register, a first millisecond adds to zero instead of bypassing
    the adder, and the floor adders read their own copy of the final cells.
    The copy adds one cycle, so ``o_fl_valid`` now comes five cycles after the
    last write of a pass (``doc/spec/dfft.rst``). gnl_det delays the
    evaluation stream by 20 cycles, which still covers it.
gnl_loop (37 ps short)
    The three readies (``o_seed_ready``, ``o_ho_ready``, ``o_dump_ready``)
    went through the priority mux and the channel compare of the dispatcher,
    a port-to-port path. Each ready is now built from registered state, the
    valids ahead of it and its own channel compare. Assertions check that each
    ready equals the dispatcher's pick.

Unit synthesis
--------------

Measured with ``make synth-unit UNIT=<unit>`` at full size. Area is in square
micrometres and includes the RAM macros. Slack is the synthesis estimate
after placement wires, clock tree and port buffers. Synthesis trades spare
time for area, so a met unit shows little slack.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Slack (ps)
   * - gnl_fe
     - 8,704
     - 1,897
     - 1,200
     - +2
   * - gnl_imit
     - 23,565
     - 3,371
     - 3,364
     - +9
   * - gnl_dec
     - 5,001
     - 1,199
     - 700
     - +177
   * - gnl_code
     - 19,067
     - 5,022
     - 10,027
     - +20
   * - gnl_acq
     - 35,786
     - 8,698
     - 72,723
     - +68
   * - gnl_dfft
     - 52,713
     - 13,063
     - 19,084
     - +65
   * - gnl_det
     - 31,815
     - 9,880
     - 5,157
     - +17
   * - gnl_trk
     - 52,621
     - 15,032
     - 13,054
     - +13
   * - gnl_loop
     - 32,684
     - 6,577
     - 19,273
     - +4

Full-size synthesis
-------------------

Measured with ``make synth`` (``make synth-default`` and
``make synth-l1only``) with the RAM wrappers mapped to the fakeram macros
(``GNL_ASAP7_MACROS``).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area
     - Slack (ps)
     - Macros
   * - default
     - 338,316
     - 79,960
     - 160,029
     - +1
     - 23 fakeram7_2048x39, 9 fakeram7_256x256, 28 fakeregfile_128x64
   * - l1only (EN_L5 = 0, EN_MPMON = 0)
     - 316,947
     - 79,781
     - 149,424
     - +48
     - 21 fakeram7_2048x39, 9 fakeram7_256x256, 24 fakeregfile_128x64

The macros take 109,611 of the 160,029 square micrometres of the default
build. The RAM wrapper gives each of the eight corner-turn banks (512 words of
40 bits at full size) two fakeram7_2048x39 macros, which are filled a quarter
deep and about half wide. Four fakeram7_256x32 macros per bank would hold the
same words in a fifth of the area.

Layout
------

The layout build has 32 lanes, 6 L1 and 2 L5 channels and both options on.
It is well over 40,000 cells, so ``make pnr`` lays it out unit by unit from
one flow configuration (``syn/pnr/config.mk``) and the unit constraints
above. ``syn/pnr/units.mk`` gives each unit's parameters. gnl_dfft and
gnl_trk are over 40,000 cells on their own. Their size barely depends on
lanes or channels, since the FFT, the correlator datapath and, below 4,096
bits, the channel state in flops make up most of it, so they are laid out
whole. A unit passes when every net is routed, the router leaves no DRC
violation, setup and hold slack are not negative at either corner, and the
routed netlist is proved equal to the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Core area
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Routing
     - Equivalence
   * - gnl_fe
     - 10,767
     - 2,983
     - 237 / 48
     - 730 / 10
     - clean
     - equal
   * - gnl_imit
     - 27,089
     - 8,388
     - 26 / 54
     - 621 / 13
     - clean
     - equal
   * - gnl_dec
     - 6,654
     - 1,738
     - 220 / 55
     - 727 / 12
     - clean
     - equal
   * - gnl_code
     - 17,054
     - 40,082
     - 424 / 55
     - 837 / 11
     - clean
     - equal
   * - gnl_acq
     - 35,967
     - 56,006
     - 337 / 42
     - 783 / 10
     - clean
     - equal
   * - gnl_dfft
     - 61,565
     - 26,639
     - 155 / 41
     - 282 / 9
     - clean
     - equal
   * - gnl_det
     - 46,138
     - 12,762
     - 81 / 40
     - 677 / 7
     - clean
     - equal
   * - gnl_trk
     - 78,148
     - 30,338
     - see below
     - see below
     - 419 DRC violations
     - not run
   * - gnl_loop
     - 51,014
     - 14,980
     - 81 / 38
     - 238 / 8
     - clean
     - equal

Cells are the standard cells after routing, fillers and taps left out, and the
core area is in square micrometres. "Clean" means every net routed and no
DRC violation left by the router. Eight units meet every target.

At 32 lanes the synthesis estimate of gnl_det misses the clock by 11 ps,
but the routed block meets setup with 81 ps to spare at the slow corner.

gnl_trk misses the routing target. Its channel state at 8 channels goes to
eleven fakeregfile_128x64 macros spread through the core, and the router
leaves spacing faults and shorts between signal wires and the macros' own
power pins along their M4 edges. With a 2 um halo it left 1,120 violations,
and with the 10 um halo in the configuration 419. Extraction refuses a
layout with shorts, so the flow stops before its sign-off report. After
global routing the worst setup slack was 134 ps and the worst hold slack
10 ps over both corners.

What was not run
----------------

The layout covers the nine units above. gnl_time is not in
``syn/pnr/units.mk`` and has not been laid out, and gnl_top is not laid out
whole, since it is far over 40,000 cells. The full-size design is synthesized and timed at
the slow corner only, and no equivalence check was run on the full-size
netlists. The synthesized netlist has not been simulated, so neither the
top-level test on the gates nor the check that every control output is
known after reset from an unknown start has been run.
