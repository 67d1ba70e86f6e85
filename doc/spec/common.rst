Common RTL
==========

The modules in ``rtl/common`` are the building blocks that every unit shares: a flop FIFO, the RAM
wrapper, a two-flop synchronizer, a round-robin arbiter, and the two pipelined time adders. All of them
run on ``i_clk`` and, where they hold control state, take the synchronous active-low reset ``i_rst_n``.
Datapath flops and RAM contents are not reset. Each module carries its concurrent assertions at the end
of its file, inside ``ifndef SYNTHESIS``. They are off in every cycle whose sampled ``i_rst_n`` is low
(``disable iff (!$sampled(i_rst_n))``). A reset flop releases the reset just after the edge that ends it, so
with ``!i_rst_n`` alone the attempt of that edge would judge the state from before the reset, which after a
one-cycle reset at power-up is arbitrary.

Time arithmetic
---------------

``lh_ts_add`` adds a signed interval (``ival_t``, 2\ :sup:`-16` ns) to a timestamp (``ts_t``), and
``lh_ts_sub`` returns the difference of two timestamps as an interval. Both are fully pipelined, take a
new operation in every cycle, and have a latency of exactly two cycles: an operation presented with
``i_valid`` in cycle *n* appears with ``o_valid`` in cycle *n* + 2. ``o_valid`` is low while in reset and in
the first two cycles after it, whatever ``i_valid`` was.

.. list-table:: lh_ts_add ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_valid``, ``i_ts``, ``i_ival``
     - in
     - the timestamp and the interval to add
   * - ``o_valid``, ``o_ts``
     - out
     - the sum, normalized so that ``ns`` is below 10\ :sup:`9`
   * - ``o_err``
     - out
     - the operation was out of range, ``o_ts`` is then undefined

The sum is exact, with the carry or borrow of the sub-second part taken into the seconds. ``o_err`` is
set when the magnitude of ``i_ival`` is one second (65,536,000,000,000 units) or more, when ``i_ts.ns`` is
10\ :sup:`9` or more, or when the result would be before time zero. Seconds wrap modulo 2\ :sup:`48`
without an error. For example, 5 s 999,999,999 ns 0xFFFF plus an interval of 1 gives 6 s 0 ns 0, and
5 s 0 ns 0 plus an interval of -1 gives 4 s 999,999,999 ns 0xFFFF.

.. list-table:: lh_ts_sub ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_valid``, ``i_a``, ``i_b``
     - in
     - the two timestamps
   * - ``o_valid``, ``o_ival``
     - out
     - ``i_a`` minus ``i_b`` as a signed interval
   * - ``o_err``
     - out
     - the seconds differ by more than one, or an ``ns`` field is 10\ :sup:`9` or more

A good difference is exact and lies strictly between minus two and plus two seconds. The seconds are
compared without wrap, so 0 s minus 2\ :sup:`48` - 1 s is an error.

Inside, the first stage of ``lh_ts_add`` adds the subns parts in 17 bits and the ns parts in 33 bits,
once with and once without the subns carry, and keeps the one the carry selects. Beside it, the seconds
plus one and minus one are formed. The second stage adds and subtracts 10\ :sup:`9` in parallel and
selects the ns result and the seconds together. ``lh_ts_sub`` works the same way with borrows, and finds
whether the seconds are equal or one apart without a subtractor: x - y is 1 modulo 2\ :sup:`48` exactly
when x ^ ~y equals (x | ~y) << 1, and the one wrapped case is excluded. No add is wider than 33 bits,
and none is followed by more than a mux.

FIFO
----

``lh_fifo #(WIDTH, DEPTH, LATE_PUSH)`` is a flop FIFO with first-word fall-through. Any ``DEPTH`` of one or
more is allowed.

``LATE_PUSH`` chooses how an entry is written, and the ports behave the same either way. At its default
of 0 the entry at the write pointer loads ``i_data`` only on a push. At 1 it loads ``i_data`` in every
cycle in which ``o_ready`` is high, and a push only advances the write pointer and the count. That entry
holds nothing until it is pushed, so the extra loads are harmless, and the push decision then drives
only the pointer and count flops instead of the enables of every data bit. The record writer uses it
for its write command queue and its completion log, whose pushes depend on an AXI ready or response
that arrives late in the cycle.

.. list-table:: lh_fifo ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_valid``, ``o_ready``, ``i_data``
     - in, out, in
     - push when ``i_valid`` and ``o_ready`` are both high
   * - ``o_valid``, ``i_ready``, ``o_data``
     - out, in, out
     - pop when ``o_valid`` and ``i_ready`` are both high
   * - ``o_count``
     - out
     - entries held, ``$clog2(DEPTH + 1)`` bits

``o_valid``, ``o_ready`` and ``o_count`` come from registered state only, so neither ready depends on the
other side's valid. ``o_ready`` is high exactly when fewer than ``DEPTH`` entries are held, so a full FIFO
refuses a push even in a cycle that pops. A push and a pop in the same cycle leave the count unchanged.
The head entry is on ``o_data`` in the cycle after its push. While ``o_valid`` is high and no pop happens,
``o_data`` does not change.

Reset empties the FIFO: from the first reset edge ``o_count`` is 0, ``o_valid`` is low and ``o_ready`` is
high. A push offered during reset is not stored, and a push in the first cycle after reset is taken. Note
that ``o_ready`` is high during reset, so a unit whose own port must refuse transfers in reset gates it.

The assertions check that the count stays within ``DEPTH``, that no push happens when full and no pop when
empty, that the pointers agree with the count, that a pushed entry holds its data, and that a held head
entry is stable.

RAM wrapper
-----------

``lh_ram_1r1w #(WIDTH, DEPTH)`` has one write port and one read port on ``i_clk``.

.. list-table:: lh_ram_1r1w ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_wr_en``, ``i_wr_addr``, ``i_wr_data``
     - in
     - write of one word at the clock edge
   * - ``i_rd_en``, ``i_rd_addr``
     - in
     - read request
   * - ``o_rd_data``
     - out
     - the word read, in the cycle after ``i_rd_en``

The read latency is one cycle. A read of the address written in the same cycle returns the old word, so
users forward their own writes. ``o_rd_data`` holds its value until the next cycle with ``i_rd_en``. The
contents are not reset and start undefined. Addresses must be below ``DEPTH``, which the assertions check.
A read from an address that has never been written returns an undefined word.

Arrays of up to 4,096 bits are built from flops. Larger arrays are tiled from the ASAP7 register file
macros, and the wrapper picks the macro that gives the least total macro area for the shape. Tiles form
rows of ``ceil(WIDTH / macro width)`` macros, and there are ``ceil(DEPTH / macro depth)`` rows. Only the
addressed row is enabled, and the read data of the row last read is selected by a registered row number.

.. list-table:: Register file macros
   :header-rows: 1

   * - macro
     - words x bits
     - area (um\ :sup:`2`)
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 82.4
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 229.3

The platform also has a 128 x 64 register file, which the wrapper never uses. Its LEF view starts the M4
supply bars 0.024 um past the signal pins, closer than the 0.04 um end-to-end spacing of M4, and the router
cannot clear the violations this leaves at its pins (407 of them with just two such macros, see the build
page).

For example, the 4,096 x 128 pairing table payload uses 64 rows of two 64x64 macros, the 64 x 111 SOF table of
a feed port uses two 64x64 macros, and the 64 x 259 main record FIFO uses two rows of six 32x46 macros. The
Liberty views of the macros carry timing only, so their behaviour is set by our simulation models in
``dv/models``. In those models a write merges ``wdata_in`` under ``wmask_in``, a read registers the old word
on the same edge, ``rdata_out`` holds while ``ren_in`` is low, and an unknown enable or address makes the
touched words unknown. The wrapper always writes whole words.

Synchronizer
------------

``lh_sync2 #(WIDTH, RESET_VALUE)`` passes ``i_async`` through two flops, so ``o_sync`` follows the input two
cycles late. Reset loads ``RESET_VALUE`` into both flops. Each bit is synchronized on its own, so a
multi-bit input must be gray coded or held stable by its source.

Round-robin arbiter
-------------------

``lh_rr_arb #(N)`` grants one of ``N`` requesters.

.. list-table:: lh_rr_arb ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_req``
     - in
     - one request bit per requester
   * - ``o_gnt``, ``o_gnt_idx``
     - out
     - the one-hot grant and its index, combinational from ``i_req``
   * - ``i_accept``
     - in
     - the grant was used in this cycle

The grant goes to the first requester at or after the priority pointer, counting upwards and wrapping.
After reset the pointer is at requester 0. In a cycle with ``i_accept`` and at least one request, the
pointer moves to the requester just past the one granted, so it becomes the lowest priority. Without
``i_accept`` the pointer stays, and the same requester keeps the grant while it requests. With no request
``o_gnt`` is zero and ``o_gnt_idx`` is 0.

For example, with ``N`` of 4 and all four requesting and accepting in every cycle, the grants run 0, 1, 2,
3, 0. If only requesters 1 and 3 then request, after a grant to 0 they are granted 1, 3, 1, 3.
