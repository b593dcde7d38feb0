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
word. An address at or above DEPTH also fires an assertion.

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
``i_src_valid`` is high and ``o_src_busy`` is low, and raises its request. The
destination synchronizes the request through two flops, loads the held word
into ``o_dst_data`` on its rising edge and pulses ``o_dst_valid`` for one cycle.
Its registered request is the acknowledge. The source drops its request when
the acknowledge arrives, and ``o_src_busy`` falls when the acknowledge has
fallen again. ``i_src_valid`` must not be raised while ``o_src_busy`` is high,
and an assertion checks this. ``o_dst_data`` changes only with
``o_dst_valid`` or a destination reset, which clears it.

A round trip takes about two destination edges and two source edges for each
phase. A source that wants to send continuously can tie ``i_src_valid`` to
``!o_src_busy``, which is what gnl_fe does with the AGC words.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect on a word in flight
   * - source alone
     - The word is delivered whole or not at all. The holding register has no reset, so it cannot change under the destination. After the reset the source stays busy until it has seen the acknowledge low, because the acknowledge synchronizer resets to one.
   * - destination alone
     - ``o_dst_data`` clears. If the source has not yet seen the acknowledge, the destination takes the same word again after its reset. The reset can also split one acknowledge into two, so ``o_src_busy`` can rise once with no request pending, and a word offered in that cycle is refused and must be offered again (gnl_fe does). This breaks the ``a_src_valid_not_busy`` check of ``lib_req_ack_slow_to_fast`` in the four-state simulator and is listed as a known issue.

Asynchronous FIFO
-----------------

``gnl_async_fifo`` holds 16 entries of WIDTH bits plus a lost bit in flops
written by the write clock. The pointers are five bits wide and cross in Gray
code. The write side compares its Gray pointer with the synchronized read
pointer for full, and the read side compares for empty. Entry storage is read
combinationally through the read pointer, so ``o_rd_data`` is valid whenever
``o_rd_valid`` is high, and ``i_rd_ready`` pops it.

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
at 9, 23 entries) and reading stale words. The two sides therefore run a
request and acknowledge on three levels: ``wr_req`` from the write side, and
``rd_req`` and ``rd_ack`` from the read side.

.. list-table::
   :header-rows: 1

   * - Side
     - State
     - Behaviour
     - Leaves when
   * - write
     - WR_REQ
     - Pointer is 0, ``wr_req`` high, no word accepted.
     - ``rd_ack`` is seen high.
   * - write
     - WR_RELEASE
     - ``wr_req`` low, no word accepted.
     - ``rd_ack`` is seen low.
   * - write
     - WR_RUN
     - Words accepted.
     - ``rd_req`` is seen high, which clears the pointer and returns to WR_REQ.
   * - read
     - RD_WAIT
     - Pointer is 0, ``rd_req`` high, nothing offered.
     - ``wr_req`` is seen high.
   * - read
     - RD_ACK
     - Pointer is 0, ``rd_ack`` high, nothing offered.
     - ``wr_req`` is seen low.
   * - read
     - RD_RUN
     - Entries offered.
     - ``wr_req`` is seen high, which clears the pointer and goes to RD_ACK.

A write reset enters WR_REQ and a read reset enters RD_WAIT. A read reset
therefore reaches the write side through ``rd_req``, which stays high until
the write side has answered, so even a one-cycle read reset is never missed.
The write side discards every word until both sides are out of reset and the
handshake has closed. Neither side moves a word while its own reset is
asserted, and ``o_wr_ready`` and ``o_rd_valid`` are gated by the reset inputs
so even the first cycle of a reset transfers nothing.

Each side clears its Gray pointer in the same cycle as it raises its request,
which is the only time a pointer moves by more than one bit. The pointers pass
through three synchronizer flops and the request levels through two, and each
side gates its port with the synchronized request of the other side. A pointer
cleared by a reset is therefore never used before the request that explains
it.

.. list-table::
   :header-rows: 1

   * - Reset
     - What the FIFO does
   * - write side alone
     - Entries still in the FIFO may be read until the read side sees ``wr_req``, then the read side clears its pointer. All words the write side offers until the handshake closes are dropped without the lost bit. ``o_rd_restart`` pulses when the read side goes back to RD_RUN.
   * - read side alone
     - The write side sees ``rd_req``, clears its pointer and drops every word until the handshake closes. Entries not yet read are lost. ``o_rd_restart`` does not pulse, because the reader was reset anyway.
   * - both
     - Same as a read reset.

Assertions check that the fill level never exceeds 16 on either side, that
no pop happens when empty and no push when full, that each Gray pointer moves
by at most one bit per cycle outside a reset, and that no port transfers
during the handshake.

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
   * - lib_req_ack_core_to_sample
     - 1,500 words from a 2.036 ns clock to a 24.44 ns clock with eight resets.
   * - lib_req_ack_slow_to_fast
     - 4,000 words from a 9.1 ns clock to a 2.3 ns clock with eight resets.

The FIFO scoreboard tags every accepted word with its write segment (the
stretch between two handshakes). Each pop must be the next accepted word of
the current segment, with the lost bit set exactly when words were dropped
since the previous accepted one. A new segment may start only after a restart
pulse or a read reset, and its first pop must be its first accepted word. A
drop is accepted only when the scoreboard itself holds 16 entries of the
segment, allowing for pops still crossing to the write side. The word
synchronizer scoreboard requires every received word to equal a sent one, in
order, with gaps only after a source reset and repeats only after a
destination reset.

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
