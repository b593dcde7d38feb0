Code generation (gnl_code)
==========================

gnl_code makes the spreading codes for both engines. Every tracking channel
has a pair of programmable LFSRs of up to 14 stages, or a position in a shared
code memory, and asks for chips as its code NCO advances. For each acquisition
job the unit writes the PRN's chips into the correlator's code buffer. The
code tables belong to firmware, so the RTL holds no PRN-specific values.

Code configuration
------------------

A code is described by one ``code_cfg_t`` record (gnl_pkg). Tracking channels
get theirs through ``i_ccfg_we``, ``i_ccfg_ch`` and ``i_ccfg``, and an
acquisition load carries its own in ``i_load_code``.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - poly_a, poly_b
     - 14
     - Feedback taps of registers A and B. Bit k-1 set means stage k is tapped
       (the term x^k of the polynomial).
   * - init_a, init_b
     - 14
     - Initial states. Bit k-1 is stage k.
   * - stages_a, stages_b
     - 4
     - Register lengths n, 1 to 14. A length of 0 removes that register from
       the output, and so does 15, because the register has no stage 15.
   * - len_a
     - 14
     - Register A returns to init_a after every len_a chips.
   * - code_len
     - 14
     - Code length. After chip code_len-1 both registers return to their
       initial states (and a stored code returns to chip 0).
   * - out_inv
     - 1
     - Inverts every output chip.
   * - use_mem
     - 1
     - Take chips from the code memory instead of the LFSRs.
   * - mem_base
     - 12
     - Code memory word that holds chips 0 to 31 of a stored code.

Poly and init bits above stage n (bit n and up) must be zero.

LFSR convention
---------------

Both registers are Fibonacci LFSRs numbered as in the GPS interface
specifications. Stage n is the output. On every chip each stage k takes the
value of stage k-1, and stage 1 takes the feedback, which is the XOR of all
tapped stages. The chip is

  chip = out_A XOR out_B XOR out_inv

where out_A is stage stages_a of register A (0 if stages_a is 0) and likewise
for B. Chip 0 of a code is the output of the initial states.

Counting chips from 0, register A is reloaded with init_a instead of being
stepped after chip len_a-1, 2 x len_a-1 and so on, and both registers are
reloaded after chip code_len-1. The A count restarts with the code, so a
code_len that is not a multiple of len_a leaves a short last A period.

Writing tables
~~~~~~~~~~~~~~

Because stage k at chip 0 is output at chip n-k, a register that must produce
a given sequence y from chip 0 has stage k = y[n-k] in its initial state. A
code delayed by d chips against its all-ones phase is made by taking
y[t] = m[t-d], where m is the all-ones output sequence.

GPS L1 C/A uses G1 = 1 + x^3 + x^10 and G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 +
x^10, so

.. list-table::
   :header-rows: 1

   * - Field
     - L1 C/A
     - L5 (I5 or Q5)
   * - poly_a
     - 0x204
     - 0x1B00 (XA, 1 + x^9 + x^10 + x^12 + x^13)
   * - poly_b
     - 0x3A6
     - 0x18ED (XB, 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13)
   * - init_a
     - 0x3FF
     - 0x1FFF
   * - init_b
     - G2 delayed by the PRN's delay
     - XB advanced by the PRN's advance
   * - stages_a, stages_b
     - 10, 10
     - 13, 13
   * - len_a
     - 1023
     - 8190
   * - code_len
     - 1023
     - 10230

For example PRN 1 has a G2 delay of 5 chips and starts 1100100000 (octal 1440).
The testbench builds the C/A table for PRN 1 to 32 from the G2 delays and
checks it chip for chip against a generator that uses the G2 tap pairs.

Code memory
-----------

The code memory holds 4,096 words of 32 bits and is written by the host
through ``i_cmem_we``, ``i_cmem_addr`` and ``i_cmem_wdata``, one word per
cycle at most. Chip k of a stored code is bit k mod 32 of word
mem_base + floor(k / 32). A code of up to 10,230 chips (320 words) fits, and
words may start at any address. The memory is two banks of 2,048 words, even
and odd word addresses, so chips k and k+1 of any code can be read in the same
cycle.

A host write waits in a four-entry buffer until its bank has no chip service
read, and is written in that cycle. Host writes therefore land in order but
not at a fixed time. The host should not write a region that an enabled
channel or a running load is reading, because the read may see either value.

``o_cmem_ready`` is high while the buffer has room for one more word besides a
write arriving in the same cycle, and the writer must not pulse ``i_cmem_we``
in a cycle after ``o_cmem_ready`` was low (an assertion checks this). gnl_time
holds the AXI write response of ``CMEM_DATA`` until then, so no host write is
lost. The buffer drains one word in every cycle in which the chip service does
not read the head word's bank, and loads never take a bank from it. The
service makes at most one request per cycle, so a full buffer frees a place
in the first cycle without a request at the latest. At the full tracking load
(168 requests in every 240 cycles) the longest run of requests is 120 cycles,
and the code_cmem_hold test measures the hold at that load.

Chip service
------------

A tracking request (``i_chip_req``, ``chip_req_t``) names a channel, an advance
of 0, 1 or 2 chips and a restart bit. Exactly CHIP_LAT (3) cycles later
``o_chip_valid`` is high for one cycle with

* ``o_chips[0]``, the chip at the channel's current position p,
* ``o_chips[1]``, the chip at p+1 (wrapping to chip 0 after code_len-1),

and the position becomes p + advance, wrapping at code_len. With restart the
position is first set to chip 0 (both registers at their initial states), so
the response carries chips 0 and 1 and the position becomes the advance. A
channel that has had no request since reset is treated as restarted.

One request can be made every cycle, to any mix of channels. A channel must
not be requested again within CHIP_LAT cycles of its previous request, so two
requests for one channel are at least four cycles apart (an assertion checks
this). Advance 3 is illegal.

The channel's configuration is read when the request is taken. A
configuration write in the same cycle as a request for the same channel is
used by that request. Writing a configuration does not move the position, so
a new code should be started with a restart.

The pipeline has three stages. The request cycle reads the channel's
configuration and state RAMs. The next cycle applies the restart, forms the
wrap flags and issues the code memory reads. The third cycle steps the LFSRs
by up to two chips, picks the chips, writes the new state back and registers
the output.

Galileo E1 codes
~~~~~~~~~~~~~~~~

The E1-B and E1-C primary codes are stored codes of 4,092 chips, written by
firmware, with ``use_mem`` set and a code_len of 4,092. A code takes 128
words, so the memory holds 32 of them at ``mem_base`` 0, 128, 256 and so on
up to 3,968. gnl_code does not know a channel's signal type, and the chip
service above already serves every E1 channel of the shipped build at once,
so E1 needs no change here. The E1 chip rate is the C/A chip rate, so an E1
channel asks for chips as a C/A channel does, one request per L1 pair for
about half a chip, never more than two chips. With all 48 L1 channels on E1
the tracking load stays at 48 + 24 x 5 = 168 requests in 240 cycles, and the
service takes one request in every cycle. A request reads chips k and k+1,
which lie in one word or in two neighbouring words of different banks, so it
never needs a bank twice, whatever the mix of channels. The chip position
counts to 4,091 in 14 bits and the last word of a code is mem_base + 127,
which stays within the 12-bit word address for every base up to 3,968. An E1
channel's dump boundaries every 1,023 chips are gnl_trk's, and its chip
position only wraps at chip 4,091. The loader is not used for E1, because acquisition searches C/A
only.

Acquisition loader
------------------

When ``i_load_valid`` is high and the loader is idle, the loader takes
``i_load_code`` and writes chips 0 to CODE_CHIPS-1 of that code, chip 0 first,
through ``o_cbuf_we``, ``o_cbuf_addr`` and ``o_cbuf_chip``. Chip k goes to
address k, and the chip index wraps at code_len exactly as in tracking. The
chips include out_inv. One cycle after the last write, ``o_load_done`` is high
for one cycle. A new load starts only after ``i_load_valid`` has been low for a
cycle, so the request may be a single-cycle pulse or held until done.

An LFSR code is written at one chip per cycle, 1,023 chips in 1,023 cycles. A
stored code is read one word at a time, two cycles for the read and then up to
32 chips, so 1,023 chips take about 1,090 cycles. The loader reads the code
memory only in cycles when neither the chip service nor a host write uses the
bank, so tracking never waits for a load. The loader and the chip service
share no other state.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - i_cmem_we, i_cmem_addr, i_cmem_wdata
     - in
     - Code memory write.
   * - o_cmem_ready
     - out
     - The write buffer can take a word in the next cycle.
   * - i_ccfg_we, i_ccfg_ch, i_ccfg
     - in
     - Channel code configuration write.
   * - i_load_valid, i_load_code
     - in
     - Acquisition load request and its code.
   * - o_load_done
     - out
     - One-cycle pulse after the last code buffer write.
   * - o_cbuf_we, o_cbuf_addr, o_cbuf_chip
     - out
     - Code buffer write into gnl_acq.
   * - i_chip_req
     - in
     - Chip request (valid, ch, advance, restart).
   * - o_chip_valid, o_chips
     - out
     - Chips, CHIP_LAT cycles after the request.

Reset
-----

A core reset clears the loader, the host write buffer, the pipeline and the
per-channel started flags. Configuration and state RAM contents are not
cleared, but the started flags make every channel's first request a restart,
so no uncleared state is ever used. Configurations must be written again after
a reset.

Verification
------------

The unit test (``code_chips_loads``) writes eight channel configurations (C/A
PRN 1, 7, 19 and 32, two L5 codes, a 1,023-chip stored code at an odd base and
a 10,230-chip stored code), then runs 100,000 cycles of random requests with
advances of 0, 1 and 2, restarts, configuration writes that coincide with
requests, host writes during traffic and one load during traffic. Every
response is compared with a Python model that expands each code into its chip
sequence, and every load is compared chip for chip. Each long code wraps at
least once, so the L5 early reset of XA and the code wrap are both exercised.

``code_cmem_hold`` parks eight memory-coded channels on even words and
requests chips every cycle, so bank 0 is read in every cycle. A host writer
that sends a word whenever ``o_cmem_ready`` allows gets four words into the
buffer and is then held for the whole 400 cycles. The test then runs the
full tracking load pattern (an L1 pair of 48 services every 240 cycles and an
L5 pair of 24 every 48, served one per cycle), checks that every word is
taken with a hold of at most 124 cycles, and reads all sixteen words back
through the chip service.

``code_reset`` resets the core 300 cycles into a stored-code load and, in the
first cycle after it, writes a channel's configuration, requests chips
without a restart on the same channel, writes the code memory and asks for
the load again. Every chip and the reloaded buffer are checked against the
model.

The E1 tests ``code_e1_full`` and ``code_e1_switch`` are described in the
verification plan (Tests).
