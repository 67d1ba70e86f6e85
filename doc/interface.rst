Loggerhead-TSU interface specification
======================================

Loggerhead-TSU stamps market-data messages with the time their last byte crossed the wire, pairs the A and B copies of
two exchange feeds, and writes the results to memory as 32-byte records. This page gives everything that can be seen
at the block's ports and registers. The behaviour of each unit follows in its own section, included at the end.

Everything runs on one clock, ``i_clk``, at 333 MHz (3 ns). Reset is ``i_rst_n``, synchronous and active low. There is
no second clock domain. The only asynchronous input is ``i_ext_event``, which enters through a synchronizer.

What is built
-------------

Every unit of the plan is built: the time-of-day counter, the five receive timestamp units, the four message
stampers, the lane router, the two A/B matchers, the two histogram units, the record writer, the PTP parser, the PTP
engine, the Delay_Req transmitter, the servo, the pulse-per-second and event capture unit, and the register block. The
peer delay mechanism has its own section below, and it is built only as far as the README's feature list and the
known issues say.

Time formats
------------

.. list-table::
   :header-rows: 1

   * - Format
     - Fields
     - Use
   * - timestamp
     - seconds (48 bits), ns (32 bits, below 10^9), subns (16 bits, units of 2^-16 ns)
     - the time bus and every captured time
   * - interval
     - signed 64-bit count of 2^-16 ns
     - differences, latencies and corrections inside the block, receive latency registers
   * - record interval
     - 32-bit count of 2^-8 ns, saturating
     - skew (signed) and latency (unsigned) fields of records and histogram inputs
   * - byte time
     - 32-bit count of 2^-24 ns
     - the ``BYTE_TIME`` register, 5,368,709 (0.32 ns) after reset

Intervals become record intervals by an arithmetic shift right by 8 (rounding toward minus infinity) followed by
saturation to the 32-bit range. A latency below zero becomes 0. A count of n bytes (a lane number or an end offset)
becomes an interval as ``(n * BYTE_TIME + 128) >> 8``, which rounds half up to the nearest 2^-16 ns.

Ports
-----

All ports are listed in ``rtl/top/lh_tsu.sv``. Port groups with four copies are packed arrays indexed by the feed port
number. Feed ports 0 to 3 carry the A and B lines of the two feeds (the ``LINE_SEL`` register says which line each port
is), and the timing port is port 4 in the receive unit's registers.

.. list-table:: Feed and timing receive streams (from the MACs, no ready)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_feed_rx_tvalid``, ``i_tim_rx_tvalid``
     - 1 per port
     - a beat is present
   * - ``i_feed_rx_tdata``, ``i_tim_rx_tdata``
     - 128
     - frame bytes, the first byte in bits 7:0
   * - ``i_feed_rx_tkeep``, ``i_tim_rx_tkeep``
     - 16
     - byte enables
   * - ``i_feed_rx_tlast``, ``i_tim_rx_tlast``
     - 1
     - last beat of the frame
   * - ``i_feed_rx_tuser``, ``i_tim_rx_tuser``
     - 1
     - MAC error, valid on the last beat
   * - ``i_feed_sof_valid``, ``i_tim_sof_valid``
     - 1
     - PCS sideband, asserted in the cycle of a frame's first beat
   * - ``i_feed_sof_lane``, ``i_tim_sof_lane``
     - 4
     - byte lane of the SFD, valid with the sideband
   * - ``o_feed_tag_valid``, ``o_feed_tag``
     - 1, 16
     - the frame tag, presented one cycle after the frame's first beat

The first beat of a frame is the first beat after reset or after a beat with ``tlast``. The block never stalls these
streams and never alters a frame.

.. list-table:: Decode events (from the feed handler, valid/ready per lane)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_evt_valid`` / ``o_evt_ready``
     - 1 / 1
     - an event transfers in a cycle where both are high
   * - ``i_evt_tag``
     - 16
     - the frame tag that the receive unit gave the frame holding the message
   * - ``i_evt_end_off``
     - 14
     - the message's last byte, in bytes from the first byte after the SFD
   * - ``i_evt_feed``
     - 1
     - feed number (0 or 1), which selects the matcher
   * - ``i_evt_seq``
     - 32
     - the message's sequence number
   * - ``i_evt_winner``
     - 1
     - the feed handler took this copy as the arbitration winner

Lane n carries the events of messages received on feed port n. ``o_evt_ready`` is low during reset and whenever the
lane's FIFO could not hold the events already in flight plus one more. An accepted event is never dropped.

.. list-table:: Stamps (to the feed handler, valid only)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``o_stamp_valid``
     - 1
     - exactly 4 cycles after the event was accepted
   * - ``o_stamp_tag``, ``o_stamp_seq``
     - 16, 32
     - the event's tag and sequence number
   * - ``o_stamp_time``
     - 96
     - the stamp, ``{seconds[47:0], ns[31:0], subns[15:0]}``
   * - ``o_stamp_epoch``
     - 4
     - the step epoch of the stamp, which the message stamper's section gives
   * - ``o_stamp_flags``
     - 3
     - bit 0 SOF bad, bit 1 stale tag, bit 2 epoch crossing

.. list-table:: Timing port transmit stream (to the MAC, AXI4-Stream)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``o_tim_tx_tvalid`` / ``i_tim_tx_tready``
     - 1 / 1
     - a beat transfers in a cycle where both are high. Data is held while valid is high and ready is low.
   * - ``o_tim_tx_tdata``, ``o_tim_tx_tkeep``, ``o_tim_tx_tlast``
     - 128, 16, 1
     - PTP frame bytes, the first byte in bits 7:0, padded to 60 bytes (the MAC appends the FCS)
   * - ``o_tim_tx_tuser``
     - 1
     - always 0
   * - ``i_tim_tx_sof_valid``, ``i_tim_tx_sof_lane``
     - 1, 4
     - transmit PCS sideband, a pulse when the frame's SFD leaves, with its byte lane

The transmit stream carries only the PTP engine's frames: Delay_Req in end-to-end mode, and Pdelay_Req, Pdelay_Resp
and Pdelay_Resp_Follow_Up in peer-to-peer mode. Their layouts and egress times are given in the transmitter's
section.

.. list-table:: Pulse per second, event input and interrupt
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``o_pps``
     - 1
     - pulse per second, aligned to the counter's second less a programmed lead
   * - ``i_ext_event``
     - 1
     - asynchronous event input. Each rising edge captures the time.
   * - ``o_irq``
     - 1
     - level interrupt, the OR of the enabled interrupt status bits

The AXI4 master (``o_axi_*``, ``i_axi_*``) has 256-bit data, 64-bit addresses and 4-bit IDs. The block writes records
and descriptor status with ``AWID`` 0, INCR bursts of 32-byte beats, and reads descriptors with ``ARID`` 0. The
AXI4-Lite slave (``i_csr_*``, ``o_csr_*``) has 32-bit data and 16-bit byte addresses. Neither has a combinational path
from a ready input to a valid output. ``o_irq`` is a level, high while any enabled interrupt status bit is set.

Records
-------

Every record is 32 bytes, written as one 256-bit beat. Word n is bits ``32n+31:32n`` of the beat and sits at byte
offset ``4n``. Word 0 of every record except bin records is a header.

.. list-table:: Record header (word 0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - type
     - 1 pair, 2 one-sided, 3 loss, 4 histogram header, 5 histogram bins
   * - 7:4
     - source
     - 0 and 1 matcher of feed 0 and 1, 2 and 3 histogram unit of feed 0 and 1
   * - 11:8
     - epoch
     - the step epoch of the record's stamp
   * - 15:12
     - reason
     - one-sided records: 1 late, 2 duplicate, 3 aged by sequence, 4 aged
   * - 31:16
     - flags
     - see below

A time in a record takes three words: ns, seconds bits 31:0, then seconds bits 47:32 in bits 31:16 with subns in bits
15:0.

.. list-table:: Pair and one-sided record flags (header bits 31:16, numbered from 0)
   :header-rows: 1

   * - Flag
     - Meaning
   * - 0
     - the stamp is valid
   * - 1
     - the skew is valid (pairs)
   * - 2, 3
     - line A's and line B's decision latency is valid. A one-sided record of either line uses bit 2 for its only
       latency and leaves bit 3 clear.
   * - 4, 5
     - line A's and line B's copy was the winner
   * - 6
     - a one-sided record's message came from line B
   * - 9:7, 12:10
     - the stamp flags of line A's and line B's message (SOF bad, stale, epoch crossing)

.. list-table:: Record layouts
   :header-rows: 1

   * - Type
     - Words
   * - pair
     - 0 header, 1 sequence, 2-4 line A's stamp, 5 skew (B minus A, signed), 6 line A's latency, 7 line B's latency
   * - one-sided
     - 0 header, 1 sequence, 2-4 stamp, 5 zero, 6 latency, 7 zero
   * - loss
     - 0 header, 1 records dropped, 2-4 first drop time, 5-7 last drop time
   * - histogram header
     - 0 header (flags bit 0 latency saturated, bit 1 skew saturated), 1-3 snapshot time, 4 latency total bits 31:0,
       5 skew total bits 31:0, 6 bits 23:16 latency total bits 39:32 and bits 31:24 skew total bits 39:32 (bits 15:0
       zero), 7 bits 15:0 snapshot index and bits 31:16 merged requests
   * - histogram bins
     - bits 3:0 type, 7:4 source, 8 set for the skew histogram, 15:10 first bin, then six 40-bit counts from bit 16
       upward; counts past bin 63 are zero

Descriptors
-----------

Software posts buffers through a ring of 32-byte descriptors at ``RING_BASE``. The ring holds 2^``RING_LOG2``
descriptors. Software writes a descriptor and then writes the index after it to ``RING_TAIL``. The block writes the
status over the descriptor when it completes the buffer, and ``RING_HEAD`` moves past it when that write is answered.

.. list-table:: Descriptor words
   :header-rows: 1

   * - Words
     - Written by software
     - Written back by the block
   * - 0-1
     - buffer address, 256-byte aligned
     - unchanged
   * - 2
     - length in bytes, a multiple of 256 and at least 4,096
     - unchanged
   * - 3
     - bit 0 requests an interrupt on completion
     - unchanged
   * - 4
     - zero
     - bytes of records written to the buffer
   * - 5
     - zero
     - status: bit 0 done, 1 error, 2 loss seen, 3 bad descriptor, 4 completed by the buffer timeout, 5 completed by a
       ring reset
   * - 6-7
     - zero
     - zero

Registers
---------

The register map, with every field, access type and reset value, is in the Loggerhead-TSU register reference. The C
header ``sw/lh_tsu_regs.h`` carries the same offsets. A write to a register group that spans several words (the addend,
the addend clamp, the step, the set, the slew, the UTC change and the ring base) takes effect when its highest-addressed word is written.

Resets
------

The hard reset, ``i_rst_n``, clears all control state: time restarts at zero in epoch 0, the SOF tables and the pairing
tables are empty, the histograms are zero, the record writer is stopped with its pointers at zero, and every register
returns to its reset value. During reset ``o_evt_ready``, ``o_csr_awready``, ``o_csr_wready`` and ``o_csr_arready`` are
low and every valid output is low. The soft resets act on one unit each and are described with it: the matcher flush
and resync, the ring reset of the record writer, and the PTP restart, which clears the engine's and the servo's state
while the counter keeps running at its current addend.

.. include:: spec/common.rst
.. include:: spec/tod.rst
.. include:: spec/ts_rx.rst
.. include:: spec/msg_stamp.rst
.. include:: spec/ab_match.rst
.. include:: spec/hist.rst
.. include:: spec/rec_dma.rst
.. include:: spec/ptp_parse.rst
.. include:: spec/ptp_engine.rst
.. include:: spec/ptp_pdelay.rst
.. include:: spec/ts_tx.rst
.. include:: spec/servo.rst
.. include:: spec/pps.rst
.. include:: spec/csr.rst
