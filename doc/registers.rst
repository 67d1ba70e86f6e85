Loggerhead-TSU register reference
=================================

The registers sit on the AXI4-Lite port at 16-bit byte addresses, one 32-bit register per aligned word. The C
header ``sw/lh_tsu_regs.h`` carries every offset, field mask and reset value below. Timing, byte strobes, the
multi-word groups and the full-time read are described in the register block section of the interface
specification.

Access types:

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - read only, writes are ignored
   * - RW
     - read and write
   * - W1C
     - a one written to a bit clears it
   * - CMD
     - a one written to the bit raises a one-cycle command, and the bit reads as zero
   * - GRP
     - part of a multi-word group, read back as the value in force (the last committed value)
   * - GRP commit
     - the highest word of a group, and any write to it commits the group

A field not listed reads as zero and ignores writes. Addresses not listed read as zero, ignore writes, and answer
OKAY. Counters are 32 bits and wrap.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - 0x000
     - ``ID``
     - RO
     - 0x4C485453
     - Block identity ("LHTS")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010100
     - Register map version 1.1, the 1.0 map with the peer delay group and interrupt bits 16 and 17
   * - 0x008
     - ``SCRATCH``
     - RW
     - 0
     - Free for software
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [17:0] interrupt status, one bit per source: 0 record writer completion, 1 record writer error, 2 matcher
       record dropped, 3 histogram dump done, 4 step or set refused, 5 receive sideband error, 6 flagged stamp,
       7 time-of-day snapshot taken, 8 PTP frame discarded by the parser, 9 PTP message or measurement discarded by
       the engine, 10 Delay_Req lost (expired in the engine or abandoned by the transmitter), 11 servo entered
       holdover, 12 servo commanded a step, 13 servo reached lock, 14 external event captured, 15 event FIFO
       overflow, 16 peer delay message, request or exchange discarded, 17 link delay sample released
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [17:0] enables, bit for bit with ``IRQ_STATUS``. ``o_irq`` is high while an enabled status bit is set
   * - 0x020
     - ``BYTE_TIME``
     - RW
     - 5,368,709
     - Time of one byte on the wire in 2^-24 ns (0.32 ns after reset), used for SFD lanes and end offsets
   * - 0x024
     - ``LINE_SEL``
     - RW
     - 0xA
     - [3:0] bit n set makes feed port n line B, clear makes it line A. After reset ports 0 and 2 are line A and
       ports 1 and 3 line B

Time of day (0x100)
-------------------

The time-of-day counter section gives the effect of each command and its timing from the pulse.

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - 0x100
     - ``TIME_NS``
     - RO
     - live
     - Nanoseconds of the bus time. The read latches the rest of the time for the five registers below
   * - 0x104
     - ``TIME_SEC_LO``
     - RO
     - 0
     - Latched TAI seconds [31:0]
   * - 0x108
     - ``TIME_SEC_HI``
     - RO
     - 0
     - [15:0] latched TAI seconds [47:32]
   * - 0x10C
     - ``TIME_SUBNS``
     - RO
     - 0
     - [15:0] latched subns in 2^-16 ns, [19:16] latched step epoch
   * - 0x110
     - ``TIME_UTC_SEC_LO``
     - RO
     - 0
     - Latched UTC seconds [31:0]
   * - 0x114
     - ``TIME_UTC_SEC_HI``
     - RO
     - 0
     - [15:0] latched UTC seconds [47:32]
   * - 0x120
     - ``ADDEND_FRAC``
     - GRP
     - 0
     - Rate addend, fraction of a ns in 2^-32 ns
   * - 0x124
     - ``ADDEND_NS``
     - GRP commit
     - 3
     - [7:0] rate addend, whole ns. The commit sends the addend to the counter, which clamps it
   * - 0x128
     - ``ADDEND_MIN_FRAC``
     - GRP
     - 0xE6666666
     - Lower addend bound, fraction (2.9 ns after reset)
   * - 0x12C
     - ``ADDEND_MIN_NS``
     - GRP
     - 2
     - [7:0] lower addend bound, whole ns
   * - 0x130
     - ``ADDEND_MAX_FRAC``
     - GRP
     - 0x1999999A
     - Upper addend bound, fraction (3.1 ns after reset)
   * - 0x134
     - ``ADDEND_MAX_NS``
     - GRP commit
     - 3
     - [7:0] upper addend bound, whole ns. The commit sends both bounds
   * - 0x140
     - ``STEP_SUBNS``
     - GRP
     - 0
     - [15:0] phase step, subns part in 2^-16 ns
   * - 0x144
     - ``STEP_NS``
     - GRP
     - 0
     - Phase step, ns part, below 10^9 (larger values are refused by the counter)
   * - 0x148
     - ``STEP_SEC_LO``
     - GRP
     - 0
     - Phase step, seconds [31:0]
   * - 0x14C
     - ``STEP_SEC_HI``
     - GRP commit
     - 0
     - [15:0] phase step, seconds [47:32]. The seconds are signed and the step is
       seconds + (ns + subns / 65536) ns. The commit requests the step
   * - 0x150
     - ``SET_SUBNS``
     - GRP
     - 0
     - [15:0] absolute time to set, subns
   * - 0x154
     - ``SET_NS``
     - GRP
     - 0
     - Absolute time to set, ns, below 10^9
   * - 0x158
     - ``SET_SEC_LO``
     - GRP
     - 0
     - Absolute time to set, seconds [31:0]
   * - 0x15C
     - ``SET_SEC_HI``
     - GRP commit
     - 0
     - [15:0] absolute time to set, seconds [47:32]. The commit requests the set
   * - 0x160
     - ``SLEW_AMT_LO``
     - GRP
     - 0
     - Slew amount [31:0], a signed 64-bit interval in 2^-16 ns
   * - 0x164
     - ``SLEW_AMT_HI``
     - GRP commit
     - 0
     - Slew amount [63:32]. The commit starts the slew and replaces any remainder
   * - 0x168
     - ``SLEW_RATE``
     - RW
     - 0x00640000
     - Largest slew correction per cycle in 2^-32 ns (about 1.5 ps after reset). The counter applies no more than
       the addend in use shifted right by 9 (about 0.2 % of it), whatever this register holds
   * - 0x16C
     - ``SLEW_REMAIN_LO``
     - RO
     - 0
     - Slew amount still to apply [31:0], signed, in 2^-16 ns
   * - 0x170
     - ``SLEW_REMAIN_HI``
     - RO
     - 0
     - Slew amount still to apply [63:32]. The two words are sampled by separate reads
   * - 0x178
     - ``UTC_OFFSET``
     - RO
     - 0
     - UTC offset in force in seconds (TAI minus UTC), signed 16 bits sign-extended to 32
   * - 0x17C
     - ``UTC_PENDING``
     - GRP
     - 0
     - [15:0] next UTC offset, signed. Reads back sign-extended to 32 bits
   * - 0x180
     - ``UTC_APPLY_SEC_LO``
     - GRP
     - 0
     - TAI second at which the pending offset takes effect [31:0]
   * - 0x184
     - ``UTC_APPLY_SEC_HI``
     - GRP commit
     - 0
     - [15:0] TAI second at which the pending offset takes effect [47:32]. The commit schedules the change
   * - 0x188
     - ``TOD_CTRL``
     - CMD
     - 0
     - [0] ``SNAP_REQ``, take a snapshot of the bus into the ``SNAP_*`` registers
   * - 0x18C
     - ``TOD_STATUS``
     - RO
     - 0
     - [0] slew active, [1] UTC change pending, [7:4] step epoch of the register block's bus copy in the decode
       cycle, the epoch that a ``TIME_NS`` read decoded in that cycle latches, [8] a snapshot has been taken
   * - 0x190
     - ``SNAP_NS``
     - RO
     - 0
     - Snapshot time, ns
   * - 0x194
     - ``SNAP_SEC_LO``
     - RO
     - 0
     - Snapshot time, TAI seconds [31:0]
   * - 0x198
     - ``SNAP_SEC_HI``
     - RO
     - 0
     - [15:0] snapshot time, TAI seconds [47:32]
   * - 0x19C
     - ``SNAP_SUBNS``
     - RO
     - 0
     - [15:0] snapshot subns, [19:16] snapshot step epoch
   * - 0x1A0
     - ``SNAP_UTC_SEC_LO``
     - RO
     - 0
     - Snapshot time, UTC seconds [31:0]
   * - 0x1A4
     - ``SNAP_UTC_SEC_HI``
     - RO
     - 0
     - [15:0] snapshot time, UTC seconds [47:32]
   * - 0x1B0
     - ``CNT_STEP``
     - RO
     - 0
     - Steps applied
   * - 0x1B4
     - ``CNT_SET``
     - RO
     - 0
     - Sets applied
   * - 0x1B8
     - ``CNT_STEP_REFUSED``
     - RO
     - 0
     - Steps and sets refused
   * - 0x1BC
     - ``CNT_ADDEND_CLAMP``
     - RO
     - 0
     - Addend or clamp commits whose clamped addend differs from the requested one
   * - 0x1C0
     - ``ADDEND_CUR_FRAC``
     - RO
     - 0
     - Addend in use after clamping, fraction
   * - 0x1C4
     - ``ADDEND_CUR_NS``
     - RO
     - 3
     - [7:0] addend in use after clamping, whole ns

The snapshot, counter and ``ADDEND_CUR`` registers show the counter's status, whose reset values are the counter's.

Receive ports (0x200 + port x 0x20)
-----------------------------------

Ports 0 to 3 are the feed ports and port 4 is the timing port. The receive timestamp unit section defines the
counters.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - +0x00
     - ``RX_LATENCY``
     - RW
     - 0
     - Receive latency of the port in 2^-16 ns, unsigned, subtracted from each SOF time
   * - +0x04
     - ``CNT_FRAMES``
     - RO
     - 0
     - Frames received
   * - +0x08
     - ``CNT_NO_SIDEBAND``
     - RO
     - 0
     - First beats without a PCS sideband pulse
   * - +0x0C
     - ``CNT_STRAY_SIDEBAND``
     - RO
     - 0
     - Sideband pulses without a first beat
   * - +0x10
     - ``CNT_MAC_ERR``
     - RO
     - 0
     - Frames with the MAC error flag on their last beat
   * - +0x14
     - ``LAST_TAG``
     - RO
     - 0
     - [15:0] tag of the most recent frame

Stamp lanes (0x300 + lane x 0x20)
---------------------------------

Lane n carries the events of feed port n. The message stamper section defines the counters.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - +0x00
     - ``CNT_EVENTS``
     - RO
     - 0
     - Events accepted
   * - +0x04
     - ``CNT_STALE``
     - RO
     - 0
     - Stamps flagged stale (the SOF entry belongs to another frame)
   * - +0x08
     - ``CNT_SOF_BAD``
     - RO
     - 0
     - Stamps flagged SOF bad (entry empty or its SOF time not valid)
   * - +0x0C
     - ``CNT_EPOCH``
     - RO
     - 0
     - Stamps flagged epoch crossing
   * - +0x10
     - ``FIFO_LEVEL``
     - RO
     - 0
     - [4:0] messages held in the lane FIFO

Matchers (0x400 + feed x 0x80)
------------------------------

The A/B matcher section defines each outcome and counter.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - +0x00
     - ``CTRL``
     - CMD, RW
     - 0x100
     - [0] ``FLUSH`` (CMD) empties the pairing table and counts the pending entries as flushed, [1] ``RESYNC``
       (CMD) flushes and also forgets the high-water sequence, [8] ``SCRUB_EN`` (RW) lets the scrubber retire aged
       entries
   * - +0x04
     - ``AGE_OUT_NS``
     - RW
     - 100,000
     - Age in ns past which the scrubber retires a pending entry, measured on the elapsed count in slots of
       1,024 ns. All 32 bits are kept as written, and a value of 2,097,151 or more acts as 2,097,151 (about
       2.1 ms)
   * - +0x08
     - ``STATUS``
     - RO
     - 0
     - [0] the high-water sequence is valid
   * - +0x0C
     - ``HIGH_SEQ``
     - RO
     - 0
     - High-water sequence number
   * - +0x10
     - ``PENDING``
     - RO
     - 0
     - [12:0] entries waiting for their other line
   * - +0x14
     - ``CNT_LOOKUPS``
     - RO
     - 0
     - Messages looked up
   * - +0x18
     - ``CNT_PAIRS``
     - RO
     - 0
     - Pair records
   * - +0x1C
     - ``CNT_LATE``
     - RO
     - 0
     - Messages at or below the window, reported one-sided as late
   * - +0x20
     - ``CNT_DUP``
     - RO
     - 0
     - Duplicates
   * - +0x24
     - ``CNT_AGED_SEQ``
     - RO
     - 0
     - Pending entries evicted by a newer sequence in their slot
   * - +0x28
     - ``CNT_AGED``
     - RO
     - 0
     - Pending entries retired by the scrubber
   * - +0x2C
     - ``CNT_FLUSHED``
     - RO
     - 0
     - Pending entries discarded by flushes and resyncs
   * - +0x30
     - ``CNT_INSTALLS``
     - RO
     - 0
     - Entries installed
   * - +0x34
     - ``CNT_STAMP_INVALID``
     - RO
     - 0
     - Records whose stamp was marked invalid
   * - +0x38
     - ``CNT_SCRUB_PAUSE``
     - RO
     - 0
     - Cycles the scrubber waited for room in the record writer

Histograms (0x500 + feed x 0x80)
--------------------------------

The histograms section defines the bins, snapshots and dumps.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - +0x00
     - ``CTRL``
     - CMD, RW
     - 0x100
     - [0] ``SNAP`` (CMD) requests a snapshot, [8] ``ENABLE`` (RW) lets samples into the histograms
   * - +0x04
     - ``SNAP_PERIOD``
     - RW
     - 0
     - [7:0] seconds between periodic snapshots, 0 turns them off
   * - +0x08
     - ``LAT_BASE``
     - RW
     - 0
     - Latency histogram base in 2^-8 ns, unsigned
   * - +0x0C
     - ``LAT_SHIFT``
     - RW
     - 8
     - [4:0] latency bin width as a power of two of 2^-8 ns (1 ns after reset)
   * - +0x10
     - ``SKEW_BASE``
     - RW
     - 0xFFFFE000
     - Skew histogram base in 2^-8 ns, signed (-32 ns after reset)
   * - +0x14
     - ``SKEW_SHIFT``
     - RW
     - 10
     - [4:0] skew bin width as a power of two of 2^-8 ns (4 ns after reset)
   * - +0x18
     - ``STATUS``
     - RO
     - 0
     - [0] dump busy, [1] snapshot pending, [2] active bank, [3] latency histogram saturated, [4] skew histogram
       saturated
   * - +0x1C
     - ``CNT_SNAPSHOTS``
     - RO
     - 0
     - Snapshots taken
   * - +0x20
     - ``CNT_MERGED``
     - RO
     - 0
     - Snapshot requests merged into a pending one
   * - +0x24
     - ``CNT_LAT_SAMPLES``
     - RO
     - 0
     - Latency samples counted
   * - +0x28
     - ``CNT_SKEW_SAMPLES``
     - RO
     - 0
     - Skew samples counted

Record writer (0x600)
---------------------

The record writer section defines the ring, the descriptor status and each counter.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - 0x600
     - ``CTRL``
     - RW, CMD
     - 0
     - [0] ``ENABLE`` (RW) starts a stopped ring, [1] ``RING_RESET`` (CMD) stops intake, drains and clears the ring
   * - 0x604
     - ``STATUS``
     - RO
     - 0
     - [1:0] state (0 stopped, 1 running, 2 resetting, 3 error), [15:8] error code
   * - 0x608
     - ``RING_BASE_LO``
     - GRP
     - 0
     - Descriptor ring address [31:0]
   * - 0x60C
     - ``RING_BASE_HI``
     - GRP commit
     - 0
     - Descriptor ring address [63:32]
   * - 0x610
     - ``RING_LOG2``
     - RW
     - 1
     - [4:0] the ring holds 2^n descriptors, n from 1 to 16. The record writer takes a new
       value while the ring is unused (from a hard reset or the end of a ring reset up to the
       first ``RING_TAIL`` write) and at the end of each ring reset, and keeps its size
       otherwise. A write reads back at once in every state
   * - 0x614
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] index after the last descriptor posted. Any write posts the new tail
   * - 0x618
     - ``RING_HEAD``
     - RO
     - 0
     - [15:0] index after the last descriptor whose status write-back has been answered
   * - 0x61C
     - ``FLUSH_TIME``
     - RW
     - 256
     - [15:0] cycles the oldest queued record may wait before a short burst is written
   * - 0x620
     - ``BUF_TIMEOUT``
     - RW
     - 33,333
     - Cycles without a new record after which the open buffer is completed (100 us)
   * - 0x624
     - ``IRQ_COUNT``
     - RW
     - 1
     - [7:0] pending completions that raise the completion interrupt (0 acts as 1)
   * - 0x628
     - ``IRQ_TIME``
     - RW
     - 3,333
     - Cycles after the first pending completion after which the interrupt is raised anyway (10 us), 0 turns
       the timer off
   * - 0x62C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - Address of the failed AXI transaction [31:0]
   * - 0x630
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - Address of the failed AXI transaction [63:32]
   * - 0x634
     - ``CNT_RECORDS``
     - RO
     - 0
     - Record beats, loss records included, of data bursts answered OKAY
   * - 0x638
     - ``CNT_LOSS_RECORDS``
     - RO
     - 0
     - Loss records queued
   * - 0x63C
     - ``CNT_DROP0``
     - RO
     - 0
     - Records of matcher 0 dropped at a full queue
   * - 0x640
     - ``CNT_DROP1``
     - RO
     - 0
     - Records of matcher 1 dropped at a full queue
   * - 0x644 to 0x650
     - ``CNT_LOST_SRC0`` to ``CNT_LOST_SRC3``
     - RO
     - 0
     - Records of source 0 to 3 (matcher 0, matcher 1, histogram 0, histogram 1) lost to errors and ring resets
   * - 0x654
     - ``CNT_BURSTS``
     - RO
     - 0
     - Data bursts issued
   * - 0x658
     - ``CNT_BAD_DESC``
     - RO
     - 0
     - Bad descriptors taken
   * - 0x65C
     - ``CNT_COMPLETIONS``
     - RO
     - 0
     - Write-back responses
   * - 0x660
     - ``CNT_BRESP_ERR``
     - RO
     - 0
     - Write error responses
   * - 0x664
     - ``CNT_RRESP_ERR``
     - RO
     - 0
     - Read error responses

Timing path (0x700 to 0xCFF)
----------------------------

The registers of the PTP parser (0x700), the Delay_Req transmitter (0x780), the PTP engine (0x800), the servo (0xA00),
the pulse-per-second unit (0xB00) and the peer delay mechanism (0xC00) are listed with their fields, access types and
reset values in the Registers part of each unit's section of the interface specification, next to the behaviour they
control. The peer delay group also shows the transmitter's and the servo's peer delay counters.
