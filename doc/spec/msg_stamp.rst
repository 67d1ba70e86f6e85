Message stamper (lh_msg_stamp) and lane router (lh_lane_route)
==============================================================

There are four stampers, one per event lane, and lane *n* takes the decode events of messages received on feed port
*n*. An event names the frame by its tag and the message's last byte by its end offset. The stamper reads the frame's
SOF entry from its port's SOF table and returns the stamp, the time the message's last byte crossed the wire, exactly
four cycles after it accepted the event. Each accepted event gets exactly one stamp, in the order accepted, whatever
the state of its SOF entry.

Two cycles after the stamp the stamper also has the decision latency, the bus time at acceptance minus the stamp. The
stamped message then enters a 16-entry lane FIFO, and the lane router passes each FIFO head on to the matcher of the
message's feed.

Stamper ports
-------------

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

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
     - byte time in 2\ :sup:`-24` ns
   * - ``i_cfg``
     - in
     - ``line``, the port's line (A or B) from the ``LINE_SEL`` register
   * - ``i_evt_valid``, ``o_evt_ready``, ``i_evt``
     - in, out, in
     - decode events (``evt_t``). An event is accepted in a cycle with both valid and ready high.
   * - ``o_sof_rd_en``, ``o_sof_rd_idx``
     - out
     - SOF table read of the port's receive unit
   * - ``i_sof_rd_data``, ``i_sof_rd_valid``
     - in
     - the entry and its valid bit, one cycle after the read
   * - ``o_stamp_valid``, ``o_stamp``
     - out
     - the stamp (``stamp_t``), with no ready
   * - ``o_msg_valid``, ``i_msg_ready``, ``o_msg``
     - out, in, out
     - head of the lane FIFO (``smsg_t``), popped in a cycle with both valid and ready high
   * - ``o_sts``
     - out
     - FIFO level, counters and the flag pulse (``stamp_sts_t``)

Accepting events
----------------

An event offered with ``i_evt_valid`` must be held, unchanged, until it is accepted. The stamper reserves a FIFO
entry for every event it accepts, from acceptance until the message leaves the FIFO. ``o_evt_ready`` is high in a
cycle when ``i_rst_n`` is high and fewer than 16 events are reserved, that is, when the FIFO can hold every event
still in the pipeline plus one more. So an accepted event always finds room and is never dropped. ``o_evt_ready``
depends on registers and ``i_rst_n`` only, never on ``i_evt_valid`` or ``i_msg_ready`` in the same cycle.

With the FIFO drained every cycle the reservation count stays at 7 or below, so a lane takes one event per cycle.
When the head waits, the lane takes 16 events in all and then holds ready low until a pop, and every pop in cycle
*k* lets one more event in from cycle *k* + 1.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - event
   * - *a*
     - event accepted, SOF table read at index tag[5:0] (``o_sof_rd_en`` is high exactly in cycles of acceptance),
       decision time taken
   * - *a* + 1
     - SOF entry arrives and is checked, offset product summed
   * - *a* + 4
     - ``o_stamp_valid`` with the stamp, counters step one cycle later
   * - *a* + 6
     - the stamped message is written into the lane FIFO
   * - *a* + 7
     - earliest cycle with the message at the head (``o_msg_valid``), when the FIFO was empty

The event reads the table as it stands in cycle *a*. A frame whose first beat was in cycle *c* is in the table from
cycle *c* + 4 (see the receive unit), so the feed handler must not present an event before then. An event that does
finds the entry of the frame 64 tags earlier, or an invalid entry, and is flagged below.

The stamp
---------

As in the receive unit, the stamper registers ``i_tod`` on entry, so the bus time of cycle *a* is the time on
``i_tod`` in cycle *a* - 1, or time 0 in epoch 0 when ``i_rst_n`` was low in cycle *a* - 1. The stamp's time is

   stamp = entry SOF time + ((end offset x byte time + 128) >> 8)

in 2\ :sup:`-16` ns, exact and normalized. The end offset arrives late in cycle *a*, so there it selects five
radix-8 partial products from multiples of the byte time that the stamper keeps in registers, and three levels of
carry-save adders reduce the products and the rounding bias to a sum word and a carry word. Cycle *a* + 1 adds the
two words, which leaves that cycle a single 47-bit add. The multiples follow ``i_byte_time`` two cycles behind, so
an event accepted in cycle *a* uses the byte time on ``i_byte_time`` in cycle *a* - 2, whether or not reset came
between. The stamp's epoch is the
entry's epoch, except for an invalid entry (below). The decision time is the bus time of cycle *a*, and the
decision epoch is the bus epoch of cycle *a*.

The entry is checked as follows, and the flags ride on the stamp and the message.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - entry
     - flags
     - meaning
   * - valid bit low
     - ``sof_bad``
     - nothing was written there since reset
   * - valid, tag bits 15:6 differ from the event's
     - ``stale``
     - the entry belongs to another frame
   * - valid, same tag bits, ok low
     - ``sof_bad``
     - the frame had no sideband pulse (or a negative SOF time)
   * - valid, same tag bits, epoch differs from the decision epoch
     - ``epoch_cross``
     - a step or set came between the frame and the decision

The last two rows can apply together. ``stale`` is never set with another flag, and an invalid entry gives
``sof_bad`` alone, because the rest of such an entry says nothing about this event's frame. For a stale entry the
stamp is the other frame's SOF time plus this event's offset, in that frame's epoch, and for a frame without its
pulse it is the time taken with lane 0.

An invalid entry is read as SOF time 0 in the decision epoch, whatever the RAM returned. The stamp is then the
offset alone, with seconds 0 (192 ns for an end offset of 600 at the default byte time), and its epoch is the
decision epoch. The SOF RAM holds arbitrary data after power-up, and without this a stamp taken just after a hard
reset would carry an arbitrary epoch into its record.

A frame tag repeats after 65,536 frames. An event that late finds the newer frame's entry with the same tag bits, and
gets that frame's time with no flag. At the worst-case frame rate this takes 1.76 ms.

Decision latency
----------------

The latency is the decision time minus the stamp, as an interval, converted to a record interval by an arithmetic
shift right by 8 and saturated to 0 .. 2\ :sup:`32` - 1 (so a decision before the stamp gives 0). ``lat_valid`` is
high when the stamp has no flag and the two times are less than two seconds apart in whole seconds (their seconds
fields differ by at most one). When ``lat_valid`` is low the latency field is 0.

For example, a frame with SOF time 100 s 999,999,791 ns subns 39,322 and a message with end offset 600 at the default
byte time give a stamp of 100 s 999,999,983 ns subns 39,322 (192 ns later). A decision at 101 s 0 ns subns 4,096 is
1,078,886 units (16.46 ns) later, so the latency field is 4,214.

Stamped message
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - ``feed``, ``seq``, ``winner``
     - from the event
   * - ``line``
     - ``i_cfg.line`` in cycle *a*
   * - ``stamp``, ``epoch``, ``flags``
     - as returned on ``o_stamp``
   * - ``latency``, ``lat_valid``
     - the decision latency

The FIFO is first-word fall-through and keeps the order of acceptance.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - meaning
   * - ``fifo_level``
     - messages in the lane FIFO (0 to 16)
   * - ``cnt_events``
     - stamps returned
   * - ``cnt_stale``, ``cnt_sof_bad``, ``cnt_epoch``
     - stamps with each flag. A stamp with two flags steps both counters.
   * - ``evt_flag``
     - one-cycle pulse in the cycle after a stamp with any flag

The counters are 32 bits wide and wrap. Each steps in the cycle after the stamp it counts.

Reset
-----

``o_evt_ready`` is low in every cycle in which ``i_rst_n`` is low. Reset empties the pipeline and the FIFO, clears the
reservation count and the counters, and events in the pipeline get no stamp. A reset of one cycle has the full
effect. In the first cycle after reset ``o_evt_ready`` is high and an event is accepted there as in any other cycle.
The receive unit is reset with the stamper, so such an event finds the entry valid bits cleared and is stamped
``sof_bad``, unless its frame started after the reset.

Lane router
-----------

``lh_lane_route`` connects the four lane FIFO heads to the two matchers. Each matcher has its own round-robin arbiter
over the lane heads whose ``feed`` field names it, and its own output register.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - port
     - direction
     - meaning
   * - ``i_msg_valid``, ``o_msg_ready``, ``i_msg``
     - in, out, in
     - lane FIFO heads, one per lane (``smsg_t``)
   * - ``o_msg_valid``, ``i_msg_ready``, ``o_msg``
     - out, in, out
     - one message stream per feed, to the matchers

A feed's output register can load in a cycle when it is empty or its message is taken (``i_msg_ready`` high). In such
a cycle the arbiter picks one of the lane heads addressed to the feed, pops it (``o_msg_ready`` high for that lane
only), and the message appears on ``o_msg`` in the next cycle. So each matcher gets at most one message per cycle, and
a message spends one cycle in the router. After reset lane 0 ranks first. After a pop from lane *g* the ranking starts
at lane *g* + 1 and wraps around, so with all four lanes asking, they are served 0, 1, 2, 3, 0 and so on. The ranking
of a feed moves only in cycles when that feed pops a lane.

A lane whose head is addressed to a feed that cannot load waits, and holds up the messages behind it in its own FIFO.
The other lanes, and the other feed, are not held up. ``o_msg_ready`` has a combinational path from ``i_msg_valid``,
the feed bits of the heads, and ``i_msg_ready``. ``o_msg_valid`` comes from a register.

While ``i_rst_n`` is low ``o_msg_ready`` is low. Reset empties both output registers, and a message held there is
lost, and resets both rankings to lane 0 first. In the first cycle after reset a waiting head is popped as in any
other cycle.
