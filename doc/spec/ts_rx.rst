Receive timestamp unit (lh_ts_rx)
=================================

There are five receive units, one on each MAC receive stream. Ports 0 to 3 are the feed ports and port 4 is the
timing port. A unit watches the beat framing of its stream and the PCS sideband, and for every frame it works out the
time the frame's SFD crossed the wire (its SOF time). The stream itself has no ready and passes the unit untouched, so
the unit never stalls the MAC and never drops or alters a frame.

Every frame gets a 16-bit frame tag, counting up from 0 after reset. A feed unit presents the tag to the feed handler
one cycle after the frame's first beat and writes the SOF time into its SOF table, a 64-entry table indexed by the low
six tag bits. The message stampers read the table back by tag. The timing unit has no table and reports each frame's
SOF time on its SOF info output instead, for the PTP parser.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - core clock, synchronous active-low reset
   * - ``i_tod``
     - in
     - time bus (``tod_bus_t``)
   * - ``i_byte_time``
     - in
     - byte time in 2\ :sup:`-24` ns (the ``BYTE_TIME`` register)
   * - ``i_cfg``
     - in
     - ``rx_latency``, the port's receive latency in 2\ :sup:`-16` ns (unsigned, ``RX_LATENCY`` register)
   * - ``i_rx_tvalid``, ``i_rx_tlast``, ``i_rx_tuser``
     - in
     - beat framing of the MAC stream. ``tuser`` is the MAC error flag, looked at on the last beat only.
   * - ``i_rx_tdata``, ``i_rx_tkeep``
     - in
     - frame contents, not used
   * - ``i_sof_valid``, ``i_sof_lane``
     - in
     - PCS sideband. The pulse belongs in the cycle of a frame's first beat, and the lane (0 to 15) is the byte lane
       of the SFD.
   * - ``o_tag_valid``, ``o_tag``
     - out
     - frame tag, one cycle after the first beat (feed units only)
   * - ``i_sof_rd_en``, ``i_sof_rd_idx``
     - in
     - SOF table read request (feed units only)
   * - ``o_sof_rd_data``, ``o_sof_rd_valid``
     - out
     - SOF table entry (``sof_entry_t``) and its valid bit, one cycle after the request
   * - ``o_sof_info_valid``, ``o_sof_info``
     - out
     - one pulse per frame with its SOF time, epoch, ok bit and tag (``sof_info_t``)
   * - ``o_sts``
     - out
     - last tag, counters and the error pulse (``tsrx_sts_t``)

The parameter ``FEED`` is 1 for the feed units and 0 for the timing unit. With ``FEED`` at 0 there is no table,
``o_tag_valid`` and ``o_sof_rd_valid`` stay low, and ``o_tag`` and ``o_sof_rd_data`` are zero. The unit still
numbers its frames, and ``o_sts.last_tag`` (``LAST_TAG`` of port 4) shows the latest number.

Frames and tags
---------------

A beat is a cycle with ``i_rx_tvalid`` high. The first beat of a frame is the first beat after reset or after a beat
with ``i_rx_tlast`` high. Cycles without ``i_rx_tvalid`` may fall anywhere, inside a frame or between frames. A frame
of one beat has its first and last beat in the same cycle.

The first frame after reset gets tag 0, and each later frame gets the previous tag plus one, wrapping from 65,535 to 0.
With the first beat in cycle *c*, ``o_tag_valid`` is high in cycle *c* + 1 with the tag on ``o_tag``.
``o_sts.last_tag`` shows the tag from that cycle until the next frame's tag replaces it (0 after reset), and in a
feed unit so does ``o_tag``.

SOF time
--------

The unit registers ``i_tod`` on entry, so the *bus time of cycle c* is the time on ``i_tod`` in cycle *c* - 1. The
one exception is a cycle that follows a reset cycle, whose bus time is 0 in epoch 0, as on the block's own bus after
reset. For a first beat in cycle *c*, the SOF time is

   SOF = bus time of *c* + ((lane x byte time + 128) >> 8) - receive latency

in 2\ :sup:`-16` ns. The lane is ``i_sof_lane`` when ``i_sof_valid`` is high in cycle *c*, and 0 when it is low. The
sum is exact, and the result is normalized (ns below 10\ :sup:`9`). The entry's epoch is the bus epoch of cycle *c*.

The sideband arrives late in the cycle, so the unit keeps a table of the lane term minus the receive latency for all
16 lanes, and the first beat only selects its entry. The table is rebuilt in every cycle from ``i_byte_time`` and
``i_cfg`` of four cycles earlier, so a first beat in cycle *c* uses the values on those inputs in cycle *c* - 4.
Reset loads the table with the entries for the reset values of the two registers (byte time 5,368,709 and receive
latency 0), and the table keeps them until the registers in front of it hold inputs from after the reset. So when
``i_rst_n`` was low in any of cycles *c* - 4 to *c* - 1, the first beat uses those reset values instead of the inputs
of cycle *c* - 4.

The SOF time is ok when the sideband pulse came with the first beat and the result is not below time zero. A result
below zero can only follow a set of the counter to a time close to zero, and its time field is then undefined.

As an example, take a bus time of 100 s 999,999,990 ns in cycle *c*, lane 5, the default byte time of 5,368,709
(0.32 ns) and a receive latency of 200 ns (0x00C8_0000). The lane adds 104,858 units (1.6 ns), so the SOF time is
100 s 999,999,791 ns with subns 39,322 (999,999,791.6 ns).

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - event
   * - *c*
     - first beat, tag taken, frame counter incremented
   * - *c* + 1
     - ``o_tag_valid`` and ``o_tag`` (feed units)
   * - *c* + 3
     - ``o_sof_info_valid`` with the SOF time, and the SOF table write at index tag[5:0]
   * - *c* + 4
     - the first cycle in which a table read returns the new entry

A read request in cycle *r* returns the entry on ``o_sof_rd_data`` and ``o_sof_rd_valid`` in cycle *r* + 1, and they
hold until the next request. A read in the same cycle as a write to the same index returns the entry as it was
before the write. One frame may start in every cycle, and every frame is written three cycles after its own first
beat, so the writes of different frames never meet.

Pipeline
--------

Each stage holds at most one add, so that the unit keeps its timing margin at 3 ns. The lane table is built in three
stages behind the input registers. The first forms six odd multiples of the byte time (1, 3, 5, 7, 9 and 15 times),
each the sum or difference of two shifted copies. The second rounds every lane's product, which is one of these
multiples shifted left, or for lanes 11 and 13 the sum of two of them (3 + 8 and 5 + 8). The third adds the negated
receive latency. The products do not depend on the port, so synthesis builds them once for all five units.

The SOF add uses the shared timestamp adder, whose first stage adds subns and ns. To keep the subns carry out of that
stage, the capture stage works out for each of the 16 table entries whether the bus subns plus the entry's subns
carries into ns, and the lane selects that carry together with the entry. The adder then gets the carry as both of
its subns inputs (carry x 2\ :sup:`15` twice), so its ns sum starts from a register, and the true subns sum is
formed beside its first stage. The bus time loads into the capture registers only at a first beat. Loaded in every
cycle, the five units' copies would be identical, and synthesis would merge them into one register driving all five
adders.

SOF table
---------

Each entry (``sof_entry_t``) holds the SOF time, the epoch, tag bits 15:6 and the ok bit. The table sits in a RAM
that reset does not clear, so every entry has a valid bit in a reset flop. Reset clears all 64 valid bits, and the
write of an entry sets its bit. ``o_sof_rd_valid`` is the valid bit at the time of the read.

An entry is overwritten 64 frames later by the frame whose tag has the same six low bits. The stamper tells the two
apart by tag bits 15:6, which only repeat after 65,536 frames.

Sideband faults and MAC errors
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - effect
   * - first beat with ``i_sof_valid`` low
     - ``cnt_no_sideband`` counts it, the SOF time is taken with lane 0 and marked not ok
   * - ``i_sof_valid`` high in a cycle without a first beat
     - ``cnt_stray_sideband`` counts it, nothing else changes
   * - last beat with ``i_rx_tuser`` high
     - ``cnt_mac_err`` counts it, the SOF time is not changed

A pulse that arrives a cycle early or late leaves its frame's first beat without a pulse, so that frame is marked
not ok and both counters step. We leave a stray pulse inside a frame otherwise alone, because the frame's own first
beat had its pulse and its SOF time stands.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - field
     - meaning
   * - ``last_tag``
     - the tag of the latest frame, 0 after reset
   * - ``cnt_frames``
     - first beats seen
   * - ``cnt_no_sideband``
     - first beats without the sideband pulse
   * - ``cnt_stray_sideband``
     - sideband pulses without a first beat
   * - ``cnt_mac_err``
     - last beats with the MAC error flag
   * - ``evt_err``
     - one-cycle pulse for a beat that steps any of the three error counters

The counters are 32 bits wide and wrap. A beat in cycle *c* shows in its counter from cycle *c* + 2, and
``evt_err`` pulses in cycle *c* + 1.

Reset
-----

While ``i_rst_n`` is low the unit ignores its stream. Reset clears the frame framing (the next beat is a first beat),
sets the next tag to 0, clears the table valid bits and the counters, and cancels every frame whose table write had
not happened yet. It also loads the lane table for the reset configuration, as described under SOF time. The RAM keeps its old contents, but they are never read as valid. A reset of one cycle has the full
effect, so there is no minimum reset length. A frame whose first beat falls in the first cycle after reset is handled
like any other, with bus time 0 in epoch 0 (for example, with lane 0 its SOF time is exactly 0).
