Register block (lh_csr)
=======================

``lh_csr`` is the AXI4-Lite slave that holds the block's registers. It takes one write and one read at a time,
decodes every register address in full, and drives the configuration structures of the units from registers.
The registers themselves are listed in the Loggerhead-TSU register reference. This section says when things
happen, so that a test can predict every response and every configuration change to the cycle.

Internally a front end (``lh_csr_axil``) takes the handshakes and hands each accepted write and read to every
register group: global, time of day, receive ports and stamp lanes, matchers and histograms, the record writer, and
the timing-path groups of the PTP parser, the transmitter, the PTP engine, the servo, the pulse-per-second unit and
the peer delay mechanism (``lh_csr_pdelay``). Each group decodes the address, registers its read word (zero for an
address that is not its own), and the words of all groups are ORed into the response.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``i_csr_*``, ``o_csr_*``
     - AXI4-Lite
     - The register port, 16-bit byte addresses and 32-bit data, the same signals as on ``lh_tsu``
   * - ``i_tod``
     - ``tod_bus_t``
     - Time bus, registered once on entry like in every other unit
   * - ``o_tod_cfg``, ``i_tod_sts``
     - ``tod_cfg_t``, ``tod_sts_t``
     - Commands to the time-of-day counter and its status
   * - ``o_byte_time``
     - 32 bits
     - The ``BYTE_TIME`` register
   * - ``o_tsrx_cfg[5]``, ``i_tsrx_sts[5]``
     - ``tsrx_cfg_t``, ``tsrx_sts_t``
     - Receive units, port 4 is the timing port
   * - ``o_stamp_cfg[4]``, ``i_stamp_sts[4]``
     - ``stamp_cfg_t``, ``stamp_sts_t``
     - Stamp lanes. ``line`` is bit n of ``LINE_SEL`` for lane n
   * - ``o_match_cfg[2]``, ``i_match_sts[2]``
     - ``match_cfg_t``, ``match_sts_t``
     - Matchers
   * - ``o_hist_cfg[2]``, ``i_hist_sts[2]``
     - ``hist_cfg_t``, ``hist_sts_t``
     - Histogram units
   * - ``o_dma_cfg``, ``i_dma_sts``
     - ``dma_cfg_t``, ``dma_sts_t``
     - Record writer
   * - ``o_parse_cfg``, ``i_parse_sts``
     - ``parse_cfg_t``, ``parse_sts_t``
     - PTP parser
   * - ``o_tstx_cfg``, ``i_tstx_sts``
     - ``tstx_cfg_t``, ``tstx_sts_t``
     - Timing transmitter. Its peer delay counters and next peer delay sequenceId are shown in the peer delay group
   * - ``o_engine_cfg``, ``i_engine_sts``
     - ``engine_cfg_t``, ``engine_sts_t``
     - PTP engine
   * - ``o_servo_cfg``, ``i_servo_sts``
     - ``servo_cfg_t``, ``servo_sts_t``
     - Servo. Its link delay counters are shown in the peer delay group
   * - ``o_pps_cfg``, ``i_pps_sts``
     - ``pps_cfg_t``, ``pps_sts_t``
     - Pulse-per-second and event capture unit
   * - ``o_pdelay_cfg``, ``i_pdelay_sts``
     - ``pdelay_cfg_t``, ``pdelay_sts_t``
     - Peer delay part of the engine: the delay mechanism, interval and timeout, and its status
   * - ``o_irq``
     - logic
     - Interrupt level, registered

Every output is driven from a register, and the five AXI4-Lite handshake outputs are also gated with ``i_rst_n``.
Cycle numbers below follow the convention of the time-of-day section: a
value "in cycle n" is what a flop holds during cycle n, and a handshake "in cycle n" has valid and ready both high
in cycle n.

Writes
------

``AWREADY`` and ``WREADY`` are registers, gated with the reset like ``BVALID`` and ``RVALID``. Each is high while the register block holds no address (or data) of an
unfinished write and no write response is waiting. The address and the data are taken independently and in either
order, and each ready falls in the cycle after its own handshake. Let h be the cycle of the later of the two
handshakes.

* The write is performed at the end of cycle h + 1. A register read back shows the new value for reads decoded
  from cycle h + 2 on.
* ``BVALID`` rises in cycle h + 2 and stays high until the ``BREADY`` handshake. ``BRESP`` is always OKAY.
* Configuration outputs change in cycle h + 2, and a command pulse (the ``*_wr``, ``snap_req``, ``flush``,
  ``resync``, ``ring_reset`` and ``tail_wr`` members) is high in cycle h + 2 only. So a unit sees a command in the
  same cycle in which ``BVALID`` rises.
* ``AWREADY`` and ``WREADY`` rise again in the cycle after the ``B`` handshake.

With ``BREADY`` held high a write takes three cycles, from one accepted address to the next.

Byte strobes
~~~~~~~~~~~~

Byte lanes whose ``WSTRB`` bit is low keep their old value. Bits above a register's implemented fields are dropped
on write and read as zero. A write-one-to-clear bit is cleared only when its byte's strobe is high and the bit is
written as one, and a command bit (``SNAP_REQ``, ``FLUSH``, ``RESYNC``, ``SNAP``, ``RING_RESET``) raises its pulse
under the same condition. Two registers act on any write whatever its strobes: the highest word of a multi-word
group commits the group, and ``RING_TAIL`` posts the tail.

Multi-word groups
~~~~~~~~~~~~~~~~~

A value wider than 32 bits, or a command made of several words, is written through a group. The lower words are
held in staging registers inside the register block, and a write of the highest-addressed word commits the group:
the configuration outputs take the staged words together with the new high word, and the group's pulse (if any)
rises, all in cycle h + 2. Until then the unit keeps its old value, so writing only some words of a group has no
effect. The staging registers keep their contents after a commit, so a group can be committed again after changing
only some of its lower words.

Every word of a group reads back the value in force, meaning the value of the last commit (or the reset value).
A staged word that has been written but not yet committed does not read back. A strobe-masked write of a staged
word merges into the staged copy, and one of the high word merges into the value in force.

.. list-table::
   :header-rows: 1

   * - Group
     - Staged words
     - Commit word
     - Pulse
   * - addend
     - ``ADDEND_FRAC``
     - ``ADDEND_NS``
     - ``addend_wr``
   * - addend clamp
     - ``ADDEND_MIN_FRAC``, ``ADDEND_MIN_NS``, ``ADDEND_MAX_FRAC``
     - ``ADDEND_MAX_NS``
     - ``clamp_wr``
   * - phase step
     - ``STEP_SUBNS``, ``STEP_NS``, ``STEP_SEC_LO``
     - ``STEP_SEC_HI``
     - ``step_wr``
   * - absolute set
     - ``SET_SUBNS``, ``SET_NS``, ``SET_SEC_LO``
     - ``SET_SEC_HI``
     - ``set_wr``
   * - slew
     - ``SLEW_AMT_LO``
     - ``SLEW_AMT_HI``
     - ``slew_wr``
   * - UTC change
     - ``UTC_PENDING``, ``UTC_APPLY_SEC_LO``
     - ``UTC_APPLY_SEC_HI``
     - ``utc_wr``
   * - ring base
     - ``RING_BASE_LO``
     - ``RING_BASE_HI``
     - none, ``ring_base`` is a level

For example, a step of -1.5 ns is written as ``STEP_SUBNS`` = 0x8000, ``STEP_NS`` = 999,999,998,
``STEP_SEC_LO`` = 0xFFFFFFFF and then ``STEP_SEC_HI`` = 0xFFFF. The counter receives ``step_wr`` with
``step_sec`` = -1 in the cycle in which the last write's ``BVALID`` rises.

Reads
-----

``ARREADY`` is a register (gated with the reset), high while no read is in progress. A read accepted in cycle a is decoded in cycle
a + 1, which is when the register or the unit status is sampled. ``RVALID`` rises in cycle a + 3 with ``RDATA``,
and both hold until the ``R`` handshake. ``RRESP`` is always OKAY. ``ARREADY`` rises again in the cycle after the
``R`` handshake, so with ``RREADY`` held high a read takes four cycles. A read has no side effect, apart from the
latching reads (``TIME_NS`` here, the engine's ``LAST_T1_NS`` and ``MASTER_USE_CLOCK_LO``, the low words of the
servo's pairs, the pulse-per-second unit's ``EVT_NS`` and ``LAST_SEC_LO``, and ``PDELAY_LAST_SEQ``) and the event
FIFO pop of ``EVT_SUBNS``, each described with its group.

Address bits 1:0 are ignored, and the other fourteen bits are decoded in full. An address that names no register
reads as zero, and a write to it is ignored. Both answer OKAY. ``AWPROT`` and ``ARPROT`` are ignored.

The read and write channels are independent, so a read can be accepted while a write waits for its response.
When they meet on one register, the read returns the old value if it was accepted in or before cycle h (the write's
last handshake), and the new value if it was accepted in cycle h + 1 or later. Counters and status words are sampled
in the decode cycle a + 1, so a counter read is a value the unit's status held in that cycle.

Full-time read
~~~~~~~~~~~~~~

Reading ``TIME_NS`` returns the nanoseconds of the bus time of cycle a + 1 (the register block's own bus copy) and,
in the same cycle, latches its seconds, subns and epoch and the UTC seconds of that time. ``TIME_SEC_LO``,
``TIME_SEC_HI``, ``TIME_SUBNS``, ``TIME_UTC_SEC_LO`` and ``TIME_UTC_SEC_HI`` return the latched copy until the next
``TIME_NS`` read, whenever they are read. Software reads ``TIME_NS`` first and then the other words, and the six
words always belong to one bus time. The UTC seconds come from the counter's status, which is aligned with the bus,
so they are the TAI seconds of the same time minus the UTC offset in force. After reset the latch holds zero.

Peer delay exchange read
~~~~~~~~~~~~~~~~~~~~~~~~

The peer delay group reads its last exchange the same way. A read of ``PDELAY_LAST_SEQ`` decoded in cycle a + 1
returns the sequenceId that ``pdelay_sts.last`` holds in that cycle and copies the rest of ``pdelay_sts.last`` in the
same cycle. ``PDELAY_LINK_*``, ``PDELAY_T1_*`` to ``PDELAY_T4_*``, ``PDELAY_CORR_*`` and ``PDELAY_RESP_*`` return
that copy until the next ``PDELAY_LAST_SEQ`` read, whenever they are read, and zero before the first one after
reset. So every word read after ``PDELAY_LAST_SEQ`` belongs to the exchange whose sequenceId it returned, even when
the engine releases new samples between the reads.

Interrupts
----------

``IRQ_STATUS`` has one bit per source. A source's one-cycle event pulse in cycle c sets its bit at the end of
cycle c, so a read decoded in cycle c + 1 or later sees it. Writing a one to a status bit clears it at the end of
cycle h + 1. If a source pulses in that same cycle h + 1 the bit stays set, because a set wins over a clear. A
pulse in cycle h or earlier is cleared by the write. Bits are set whatever ``IRQ_ENABLE`` holds.

``o_irq`` is registered from ``IRQ_STATUS`` and ``IRQ_ENABLE``. In cycle n + 1 it equals the OR over all bits of
the two registers ANDed in cycle n. So an enabled source that pulses in cycle c raises ``o_irq`` in cycle c + 2,
and a clear performed at the end of cycle h + 1 lowers it in cycle h + 3. Software clears the status bits it has
handled and then re-reads ``IRQ_STATUS``.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``DMA_DONE``
     - the record writer's completion interrupt (``dma_sts.evt_done``)
   * - 1
     - ``DMA_ERR``
     - an AXI error response in the record writer (``evt_err``)
   * - 2
     - ``DMA_DROP``
     - a matcher record dropped by the record writer (``evt_drop``)
   * - 3
     - ``HIST_DONE``
     - either histogram unit finishing a dump (``evt_done``)
   * - 4
     - ``TOD_REFUSED``
     - a refused step or set (``tod_sts.evt_refused``)
   * - 5
     - ``SOF_ERR``
     - any receive unit counting a missing or stray sideband (``tsrx_sts.evt_err``)
   * - 6
     - ``STAMP_FLAG``
     - any stamp lane returning a flagged stamp (``stamp_sts.evt_flag``)
   * - 7
     - ``TOD_SNAP``
     - a time-of-day snapshot (``tod_sts.evt_snap``)
   * - 8
     - ``PARSE_DROP``
     - a PTP frame discarded by the parser (``parse_sts.evt_drop``)
   * - 9
     - ``PTP_DISCARD``
     - a PTP message or measurement discarded by the engine (``engine_sts.evt_discard``)
   * - 10
     - ``DREQ_LOST``
     - a Delay_Req that expired in the engine (``engine_sts.evt_dreq_lost``) or that the transmitter abandoned
       (``tstx_sts.evt_abandon``)
   * - 11
     - ``SERVO_HOLDOVER``
     - the servo entering holdover (``servo_sts.evt_holdover``)
   * - 12
     - ``SERVO_STEP``
     - a step commanded by the servo (``servo_sts.evt_step``)
   * - 13
     - ``SERVO_LOCK``
     - the servo reaching lock (``servo_sts.evt_lock``)
   * - 14
     - ``PPS_EVENT``
     - an external event captured (``pps_sts.evt_event``)
   * - 15
     - ``PPS_OVERFLOW``
     - an external event lost to a full event FIFO (``pps_sts.evt_overflow``)
   * - 16
     - ``PDELAY_DISCARD``
     - a peer delay message, request or exchange discarded, or a peer delay frame abandoned
       (``pdelay_sts.evt_discard``)
   * - 17
     - ``PDELAY_SAMPLE``
     - a link delay sample released to the servo (``pdelay_sts.evt_sample``)

Reset
-----

``AWREADY``, ``WREADY``, ``ARREADY``, ``BVALID`` and ``RVALID`` are gated with ``i_rst_n``, so they are low in
every cycle in which ``i_rst_n`` is low, the first one included, and nothing is offered or accepted during reset.
From the first reset edge on, every register, staging register and the time latch holds its reset value, and every
command pulse and ``o_irq`` are low. A write or read that was accepted before the reset and not yet answered is
dropped without a response, because the master is reset with the block. In the first cycle with ``i_rst_n`` high
the readies are still low, and they are high from the next cycle, so an access presented in the first cycle after
reset is accepted one cycle later. The configuration outputs return to the reset
values listed in the register reference. A reset of one cycle has the same effect as a longer one.

Assertions
----------

The front end checks at the end of its module that no address, data or read is accepted while one is in progress
(one outstanding write and one outstanding read), that ``BVALID`` and ``RVALID`` with ``RDATA`` hold until taken,
that every performed write gets ``BVALID`` in the next cycle and every read ``RVALID`` three cycles after its
handshake, that the master holds its valid signals until ready, and that nothing is offered or accepted in any cycle
of reset. The
register groups check that status bits stay set until cleared and that a set wins over a clear, that command pulses
last one cycle, and that a group's value in force changes only with its commit. The peer delay group checks that its
settings change only with a write to the group, that its exchange copy changes only with a ``PDELAY_LAST_SEQ`` read
and then takes the exchange of that cycle, and that it reads zero outside its own addresses. A check that compares a value with the
cycle before, or looks one cycle ahead, asks for ``i_rst_n`` high in the cycle whose edge makes the change, so the
change that reset itself makes is left out and resets of any length are checked alike.
