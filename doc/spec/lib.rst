Library wrappers
================

Every RAM, clock gate, synchronizer and clock-domain FIFO in Gunnel-GNSS sits
behind one of the ``gnl_`` wrappers in ``rtl/lib``. Units never instantiate a
PDK cell or macro directly, so the design can move to another library by
changing these files alone. Every wrapper resets synchronously with an
active-low reset that is already synchronized to its own clock.

RAMs
----

``gnl_ram_1p`` is a one-port RAM and ``gnl_ram_1r1w`` has one write port and
one read port on a single clock. In both, the read data appears on ``o_rdata``
the cycle after the read and stays there until the next read. A write does not
disturb ``o_rdata``.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Parameters
     - Ports
   * - gnl_ram_1p
     - WIDTH, DEPTH
     - i_clk, i_rst_n, i_en, i_we, i_addr, i_wdata, o_rdata
   * - gnl_ram_1r1w
     - WIDTH, DEPTH
     - i_clk, i_rst_n, i_we, i_waddr, i_wdata, i_re, i_raddr, o_rdata

``i_rst_n`` resets the wrapper's own control state in the macro path (the
registered read strobe and bank). The port has no default, so every instance
connects it to its unit's reset. The stored words are never reset, and
``o_rdata`` is unknown until the first read.

Reading the address that ``gnl_ram_1r1w`` writes in the same cycle is illegal
and an assertion fires, because the register-file macro does not define the
result. Designs must keep the two apart, for example by forwarding the written
word. An address at or above DEPTH also fires an assertion, and a read of such
an address returns zero on both the model and the macro path. The wrappers
choose that value so that no read index can pass the end of an array when
DEPTH is not a power of two.

Macro mapping
~~~~~~~~~~~~~

Simulation and lint use the behavioural model inside each wrapper. When the
macro ``GNL_ASAP7_MACROS`` is defined and WIDTH x DEPTH exceeds 4,096 bits, the
wrapper tiles ASAP7 macros instead. Smaller arrays stay as flops.

Each wrapper keeps its own table of macros (words, bits and LEF footprint) and
passes it to one constant function, ``best_kind`` in ``gnl_ram_pkg``, which
both wrappers share. For every macro in the table it counts the tiles (word
columns times depth banks) and multiplies them by the macro's LEF footprint
grown by the 2 um placement halo on each side. The macro with the least total
wins, and the first one listed wins a tie. The halo counts because nothing
else can be placed in it, and it keeps the wrapper from choosing dozens of tiny
macros where one larger macro fits.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros in the table (words x bits)
   * - gnl_ram_1p
     - fakeram7 64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256, 2048x39
   * - gnl_ram_1r1w
     - fakeregfile 32x46, 64x64, 128x64

The word is padded up to a whole number of macro columns, and the depth is split
into banks selected by the upper address bits. The bank of a read is registered
so the right bank drives ``o_rdata`` in the next cycle. A macro's output is only
defined in the cycle after a read, so the wrapper keeps a copy of the last read
word and drives it in every other cycle. The fakeram macros have no write mask
and the register-file mask is tied high.

.. list-table::
   :header-rows: 1

   * - Array (words x bits)
     - Build
     - Macros
   * - Snapshot (1,280 x 256)
     - full and layout
     - 5 fakeram7_256x256
   * - NC accumulator (1,024 x 256)
     - full
     - 4 fakeram7_256x256
   * - Corner-turn bank (512 x 40, eight banks)
     - full
     - 4 fakeram7_128x64 each
   * - Corner-turn bank (128 x 40, eight banks)
     - layout
     - 1 fakeram7_128x64 each
   * - Code memory bank (2,048 x 32, two banks)
     - full and layout
     - 1 fakeram7_2048x39 each
   * - Loop state (2,304 x 48)
     - full
     - 18 fakeram7_128x64
   * - Tracking channel state (72 x 660)
     - full
     - 11 fakeregfile_128x64
   * - Tracking channel state (8 x 660)
     - layout
     - 15 fakeregfile_32x46
   * - Tracking channel state (48 x 660)
     - L1-only
     - 11 fakeregfile_64x64

The layout build has 32 lanes and 6 L1 plus 2 L5 channels. The table lists the
larger arrays. The full list follows from the rule above.

Simulation models
~~~~~~~~~~~~~~~~~

The testbench has its own behavioural model of every macro in the tables, in
``dv/macros``, with the macros' own module and port names. A fakeram model
writes when ``ce_in`` and ``we_in`` are high and reads when ``ce_in`` is high
and ``we_in`` low. Its ``rd_out`` is unknown in every cycle that does not
follow a read. A fakeregfile model writes ``wdata_in`` under ``wmask_in`` on
``wclk`` and reads on ``rclk`` when ``ren_in`` is high. Its ``rdata_out`` is
unknown after a cycle without a read and after a read of the word being
written. Both models assert that their enables are known and that no access
has an unknown address.

Synchronizers and delay
-----------------------

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Parameters
     - Behaviour
   * - gnl_rst_sync
     - none
     - Two flops carry ``i_rst_n`` into ``i_clk``. Both flops clear at the first edge that samples ``i_rst_n`` low, so the output is known one edge after power-up. Release takes two edges, and ``i_rst_n`` must be held for at least two edges.
   * - gnl_sync_bit
     - STAGES (2), RESET_VAL (0)
     - STAGES flops in series, reset to RESET_VAL.
   * - gnl_delay
     - WIDTH, DEPTH
     - DEPTH flops per bit, reset to zero. DEPTH = 0 is a wire.
   * - gnl_clk_gate
     - none
     - Latch-based gate. The enable ``i_en | i_test_en`` is latched while ``i_clk`` is low and ANDed with the clock. This latch is the only one in the design.

Word synchronizer
-----------------

``gnl_sync_req_ack`` carries a WIDTH-bit word from ``i_src_clk`` to
``i_dst_clk`` with a four-phase handshake, so the destination always sees a
whole word. The source loads ``i_src_data`` into a holding register when
``i_src_valid`` is high and ``o_src_busy`` is low, and raises its request once
it sees the acknowledge low. The destination synchronizes the request through
two flops, loads the held word into ``o_dst_data`` on its rising edge and
pulses ``o_dst_valid`` for one cycle. Its registered request is the
acknowledge. The source drops its request when the acknowledge arrives, and
``o_src_busy`` falls in the same cycle. A word accepted while the acknowledge
is still high waits in the holding register until the acknowledge has fallen.

``i_src_valid`` must not be raised while ``o_src_busy`` is high, and an
assertion checks this. ``o_src_busy`` rises only in the cycle after an
accepted word or during a source reset and restart, never on its own, so a
source may tie ``i_src_valid`` to ``!o_src_busy`` (gnl_fe does this with the
AGC words). ``o_dst_data`` changes only with ``o_dst_valid`` or a destination
reset, which clears it.

In normal operation a word reaches ``o_dst_valid`` three destination edges
after its request rises, and a full handshake takes about three edges of each
clock per phase.

Restart after a reset
~~~~~~~~~~~~~~~~~~~~~

A level that is still high from before a reset must never be taken for a new
request or a new acknowledge. Each side therefore comes out of reset in a
restart. It raises a restart level to the other side, which answers with a
beat. The beat toggles only after its previous toggle has come back as an
echo, so a fast side cannot toggle it twice between two edges of a slow one.
The restart ends after eight beat changes. Each change after the first shows
at least one more edge of the other side after the reset, and five such
edges are enough to flush every synchronizer between the two sides.

During a source restart ``o_src_busy`` is high and the request is low. During
a destination restart the acknowledge is held high, so the source raises no
new request and drops one that is still high. When the destination restart
ends, the acknowledge follows the request again, so a request that is still
high is treated as already answered and its word is not taken a second time.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect on a word in flight
   * - source alone
     - The word is delivered whole or not at all. The holding register has no reset and does not change until the restart has ended, so a destination that saw the request just before the reset still takes the old word. ``o_src_busy`` stays high until the restart ends.
   * - destination alone
     - ``o_dst_data`` clears. A word whose request is high at the reset may be lost, even if the destination had not taken it yet. A word raised by the source in the two or three source edges before it sees the held acknowledge can be lost too. No word is delivered twice. A word accepted during the restart waits in the holding register and is delivered after it.
   * - both
     - Both restarts run at once and end after the later one.

A stopped clock on one side delays the other side's restart until it runs
again, and no side waits for a level that the other side needs it to change
first, so the handshake cannot deadlock.

Assertions check the source rules above, that ``o_src_busy`` never rises
without an accepted word, that the held word is stable while it is offered,
that the request is raised only over a low acknowledge outside a restart and
is held until its acknowledge, that ``o_dst_valid`` is a single-cycle pulse
on a rising request, that ``o_dst_data`` is stable without it, and that the
acknowledge stays high through a destination restart.

Asynchronous FIFO
-----------------

``gnl_async_fifo`` holds DEPTH entries of WIDTH bits plus a lost bit in flops
written by the write clock. DEPTH must be a power of two and at least 4, and
an elaboration check stops the simulation otherwise. gnl_fe uses the default
of 16 entries. The pointers are log2(DEPTH) + 1 bits wide and cross in Gray
code. The write side compares its Gray pointer with the synchronized read
pointer for full (the two top bits differ and the rest are equal), and the read
side compares for empty (all bits equal). Entry storage is read
combinationally through the read pointer, so ``o_rd_data`` is valid whenever
``o_rd_valid`` is high, and ``i_rd_ready`` pops it. Nothing else depends on
DEPTH, so the handshake, the synchronizers and the states below are the same
at every depth.

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Meaning
   * - i_wr_valid, i_wr_data
     - write
     - Offered word.
   * - o_wr_ready
     - write
     - The word is taken this cycle.
   * - o_wr_overflow
     - write
     - The word is dropped because the FIFO is full.
   * - o_wr_run
     - write
     - The write side is out of reset and the reset handshake has closed.
   * - o_rd_valid, o_rd_data
     - read
     - Oldest entry, first-word fall-through.
   * - o_rd_lost
     - read
     - The entry follows one or more dropped words.
   * - i_rd_ready
     - read
     - Pop the entry.
   * - o_rd_restart
     - read
     - One-cycle pulse when a handshake started by the write side has closed.

Overflow is never silent. A word offered while ``o_wr_run`` is high and the
FIFO is full is dropped, and the next word accepted carries the lost bit. The
bit is cleared by that entry and by any FIFO reset.

Reset handshake
~~~~~~~~~~~~~~~

The FIFO is always reset as a whole. Resetting one pointer alone would leave
the other side computing a wrong fill level (write pointer at 0, read pointer
at 9, 23 entries) and reading stale words. We let the write side own every
pointer clear. Each clear flips a toggle bit, and the read side clears its own
pointer when it sees the toggle move and echoes the new value back. The write
side starts accepting words only when its latest toggle has come back. Two
levels complete the handshake: ``wr_req`` is high from every write pointer
clear until the write side runs again, and ``rd_req`` is high from a read
reset until the read side has answered a toggle sent after that reset.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
     - Flops on the other side
   * - ``wr_req``
     - write
     - The write side is not running, and its pointer may have been cleared.
     - 2
   * - ``wr_toggle``
     - write
     - Flips at every write pointer clear.
     - 3
   * - ``rd_req``
     - read
     - The read side was reset and waits for a toggle sent after the reset.
     - 2, and one more flop for closing the handshake
   * - ``rd_echo``
     - read
     - The last toggle value the read side has seen.
     - 3
   * - Gray pointers
     - both
     - Write and read position.
     - 3

.. list-table::
   :header-rows: 1

   * - Side
     - State
     - Behaviour
     - Leaves when
   * - write
     - WR_SETTLE
     - Entered on a write reset. Pointer is 0 and ``wr_req`` is high.
     - Four edges have passed. The toggle is then set to the inverse of the echo, so a request is pending.
   * - write
     - WR_REQ
     - Pointer is 0 and ``wr_req`` is high.
     - The echo equals the toggle with ``rd_req`` seen low. If the echo equals the toggle while ``rd_req`` is seen high, the toggle is flipped once more and the state is kept.
   * - write
     - WR_RELEASE
     - A second look at the same condition, one edge later.
     - The condition still holds. After a write reset one more round is run first (the toggle flips and the state goes back to WR_REQ), otherwise the write side runs. If the condition no longer holds, back to WR_REQ.
   * - write
     - WR_RUN
     - Words accepted, ``wr_req`` low.
     - ``rd_req`` is seen high, which clears the pointer, flips the toggle and goes to WR_REQ.
   * - read
     - RD_SETTLE
     - Entered on a read reset. Pointer is 0 and ``rd_req`` is high.
     - Four edges have passed. The toggle seen then becomes the echo, the starting value.
   * - read
     - RD_WAIT
     - Pointer is 0 and ``rd_req`` is high.
     - The toggle differs from the echo while ``wr_req`` is seen high. The echo takes the toggle and ``rd_req`` falls.
   * - read
     - RD_ACK
     - Pointer is 0, nothing offered. A further toggle is echoed at once.
     - ``wr_req`` is seen low with no toggle pending.
   * - read
     - RD_RUN
     - Entries offered.
     - A toggle arrives while ``wr_req`` is seen high, which clears the pointer, echoes the toggle and goes to RD_ACK.

In normal operation only the read side is reset now and then. Take a core
reset while samples flow. The read side raises ``rd_req`` and clears its
pointer, the write side sees the request, clears its pointer, flips the
toggle and raises ``wr_req``. The read side echoes the toggle and drops
``rd_req``, the write side sees the echo twice and drops ``wr_req``, and the
read side then runs again. Words offered from the write side's clear until
then are dropped without the lost bit.

The rules below are what make the handshake safe when resets and clock
stalls meet it in the middle. The earlier design closed the handshake on an
acknowledge level. A read reset in mid-handshake could then end that level
early and let the write side run while the read side was still to clear, and
a later write reset could be closed by the stale level while the read clock
was stopped, so the read side missed the clear and read entries that were
never written.

* The write side runs only on the echo of its latest toggle, seen on two
  successive edges with ``rd_req`` low both in its two-flop view and in a view
  delayed to the echo's age. An echo from an earlier handshake, or one cut
  short by a read reset, therefore never starts it.
* After a write reset the first echo may still belong to a toggle sent before
  the reset, so the write side runs one more round. Its toggle leaves with no
  other toggle in flight.
* The read side answers a toggle, clearing its pointer, only while ``wr_req``
  is seen high. Every real request raises ``wr_req`` no later than the
  toggle, so a toggle that arrives with ``wr_req`` seen low is a late copy of
  one already answered. The read side echoes it without clearing its pointer.
* After a reset each side waits four edges before it uses what it sees of the
  other side. Three refill the synchronizer, and the fourth skips a first
  sample that may still resolve to the value from before the reset.
* Every synchronized change may resolve one edge late, so two signals changed
  at one edge can be seen one edge apart. The pointers, the toggle and the
  echo take one flop more than the levels. A pointer that jumps to zero is
  therefore never used before the level that announces it (``wr_req`` on the
  read side, ``rd_req`` on the write side), and the second look in
  WR_RELEASE also covers a read pointer clear that leaves with the echo but
  resolves one edge late.

Neither side holds a level while it waits for the other to drop one, so the
handshake cannot lock up. A toggle flipped again in WR_REQ needs ``rd_req``
seen high with the echo in place, which happens only when the read side took
the current toggle as its starting value after its own reset, or while its
answer is still on the way, so extra rounds happen only around a read reset.

.. list-table::
   :header-rows: 1

   * - Reset
     - What the FIFO does
   * - write side alone
     - Entries still in the FIFO may be read until the read side sees ``wr_req``. The read side clears its pointer when the new toggle arrives. All words the write side offers until the handshake closes are dropped without the lost bit. ``o_rd_restart`` pulses when the read side goes back to RD_RUN.
   * - read side alone
     - The write side sees ``rd_req``, clears its pointer and drops every word until the handshake closes. Entries not yet read are lost. ``o_rd_restart`` does not pulse, because the reader was reset anyway.
   * - both
     - Same as a write reset, except that ``o_rd_restart`` does not pulse.

Neither side moves a word while its own reset is asserted, and
``o_wr_ready`` and ``o_rd_valid`` are gated by the reset inputs, so even the
first cycle of a reset transfers nothing.

Assertions check that the fill level never exceeds DEPTH on either side, that
no pop happens when empty and no push when full, that each Gray pointer moves
by at most one bit per cycle outside a reset, and that no port transfers
during the handshake. They also check the handshake itself: the request
levels match the states, both pointers stay at 0 outside a run, the toggle
moves only while ``wr_req`` is high, the write side runs only after two
looks at its echoed toggle, ``rd_req`` falls only on a new toggle with
``wr_req`` seen high, every toggle so answered clears the read pointer, and
nothing is offered while a toggle or ``wr_req`` is pending.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - lib_fifo_wr_third
     - Write clock at a third of the read clock (30.7 ns and 10 ns), random pops, six resets of each side alone and of both.
   * - lib_fifo_overflow
     - Read slower than write (13.7 ns against 10 ns, 40% pops), at least 1,000 drops, each run of drops flagged on the next accepted entry.
   * - lib_fifo_resets
     - Thirty resets in mid-traffic, a third each of the write side, the read side and both.
   * - lib_fifo_rd_fast_resets
     - Read clock twelve times the write clock, thirty resets.
   * - lib_fifo_reset_race
     - 2,000 cases with hand-placed edges. Each resets the read side for one edge around its answer while the edges of the two clocks interleave at random, pushes a few words once the write side runs, then resets the write side with the read clock stopped for up to eight write edges. Popped words must be accepted ones, each at most once and in order.
   * - lib_req_ack_core_to_sample
     - 1,500 words from a 2.036 ns clock to a 24.44 ns clock with eight resets.
   * - lib_req_ack_slow_to_fast
     - 4,000 words from a 9.1 ns clock to a 2.3 ns clock with eight resets.
   * - lib_req_ack_dst_reset_dup
     - The same clocks with forty resets (seed 2). The earlier handshake delivered a word twice here, because a destination reset let it take a request that was still high again.
   * - lib_req_ack_src_resets
     - 2,000 words from a 2.3 ns clock to a 9.1 ns clock with forty source resets.
   * - lib_req_ack_dst_resets_stall
     - 800 words from a 24.44 ns clock to a 2.036 ns clock with forty destination resets, the source clock stopped across about half of them.
   * - lib_req_ack_mixed_stall_dense
     - 800 words from a 2.036 ns clock to a 24.44 ns clock, forty resets of a random side with the other clock stopped across about half of them, and a word offered in every free cycle.
   * - lib_req_ack_near_equal
     - 2,000 words between a 10 ns and a 10.01 ns clock, with the same random resets, stops and offers.

The FIFO scoreboard tags every accepted word with its write segment (the
stretch between two handshakes). Each pop must be the next accepted word of
the current segment, with the lost bit set exactly when words were dropped
since the previous accepted one. A new segment may start only after a restart
pulse or a read reset, and its first pop must be its first accepted word. A
drop is accepted only when the scoreboard itself holds DEPTH entries of the
segment, allowing for pops still crossing to the write side. The word
synchronizer scoreboard requires every received word to equal a sent one, in
order, and never twice. A word may be missing only if a reset of either side
began after it was accepted, or it was accepted before four edges of each
clock had passed since the end of a reset. The testbench can reset one side
or a random side, stop the other clock across the reset (``+stall``) and
offer a word in a chosen share of the free cycles (``+offer_pct``).

The tests in ``dv/macros/tests.txt`` build with ``GNL_ASAP7_MACROS`` and the
macro models, so the RAMs above 4,096 bits run on the macro path. Each one
repeats a test of another manifest, with the same stimulus and checker.

.. list-table::
   :header-rows: 1

   * - Test
     - Macros it runs
   * - top_acq_search_macros
     - The top-level search at 8 lanes and 2 L1 plus 1 L5 channels:
       snapshot (fakeram7_256x256), NC accumulator (fakeram7_64x256), code
       memory (fakeram7_2048x39) and loop state (fakeram7_128x64). The
       corner-turn and channel RAMs are flops at this size.
   * - top_acq_search_full_macros
     - The same search at full size (128 lanes, 48 L1 and 24 L5 channels),
       so every RAM of the default build is on the macro path.
   * - trk_full_load_macros
     - gnl_trk at 72 channels (fakeregfile_128x64 for the channel state,
       the pending configuration and the updates).
   * - trk_sched8_macros
     - gnl_trk at 4 L1 and 4 L5 channels (fakeregfile_32x46 for the
       channel state, as in the layout build).
   * - acq_l128_passes_macros
     - gnl_acq at 128 lanes (fakeram7_256x256 snapshot, fakeram7_128x64
       corner-turn banks).
   * - loop_track_bp_macros
     - gnl_loop at 4 L1 and 2 L5 channels (two fakeram7_128x64 banks of loop
       state).

No array of either shipped build picks fakeram7_64x21, 64x25, 64x28 or
256x34. The L1-only build puts its channel state in fakeregfile_64x64, and no
test runs that model yet.
