Delay_Req transmitter (lh_ts_tx)
================================

``lh_ts_tx`` sends the slave's Delay_Req messages on the timing port's transmit stream and measures their
egress time t3. The engine asks for one Delay_Req at a time. The transmitter gives the request the next
sequenceId, takes the bus time as the originTimestamp, builds the frame from its registers in the configured
transport and sends it. Once the first beat has been accepted it waits for the transmit PCS sideband, whose
bus time plus the lane offset and the transmit latency register is t3. It reports t3 to the engine, or, when
no sideband comes within the timeout, that the request was abandoned. Only then is it ready for the next
request.

The frame sits in a 112-byte image. In the cycle in which a request is taken, the transmitter copies the frame
registers (every register of the group but ``TX_LATENCY`` and ``TIMEOUT``) into a copy of its own, which holds
until the next request, and takes the sequenceId and originTimestamp beside it. Both checksums are summed from
that copy in registered adder trees, the IPv4 header checksum from 7 words and the IPv6 UDP checksum from 30
words in one tree (23 from the copy, one constant, the sequenceId and five originTimestamp words). No add in the
checksum path is wider than 21 bits. The frame goes out once the UDP sum is through, always 9 cycles after the
request.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Direction
     - Meaning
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
     - ``tstx_cfg_t`` from the register group (below)
   * - ``i_restart``
     - in
     - PTP restart pulse. It has no effect here (see Reset and restart).
   * - ``i_dreq_req``
     - in
     - one-cycle request for a Delay_Req, taken only while ``o_dreq_busy`` is low
   * - ``o_dreq_busy``
     - out
     - high from the cycle after a taken request through the cycle of its outcome report
   * - ``o_dreq_sent_valid``, ``o_dreq_sent_seq``
     - out
     - one-cycle pulse in the cycle after a taken request, with the sequenceId put into the frame
   * - ``o_dreq_done_valid``, ``o_dreq_done``
     - out
     - one-cycle pulse with the outcome (``dreq_done_t``: seq_id, t3, epoch, ok)
   * - ``o_tx_tvalid``, ``i_tx_tready``, ``o_tx_tdata``, ``o_tx_tkeep``, ``o_tx_tlast``, ``o_tx_tuser``
     - out/in
     - AXI4-Stream to the MAC, 16 bytes per beat, byte 0 of the frame in ``tdata[7:0]``. ``tuser`` is always 0.
   * - ``i_tx_sof_valid``, ``i_tx_sof_lane``
     - in
     - transmit PCS sideband: a pulse when the frame's SFD leaves the PCS, with its byte lane (0 to 15)
   * - ``o_sts``
     - out
     - busy, next sequenceId, counters and the abandon pulse (``tstx_sts_t``)

Frame layout
------------

The transport register selects L2 (EtherType 0x88F7), IPv4/UDP or IPv6/UDP. Both UDP transports send to port
319. With the VLAN enable set, a tag (TPID 0x8100) is placed in front of the EtherType and every later byte
moves four bytes on. The table gives the byte offsets of the untagged frames. All multi-byte fields are in
network byte order, and a register value's most significant byte goes first.

.. list-table::
   :header-rows: 1
   :widths: 32 8 8 8 6 38

   * - Field
     - L2
     - IPv4
     - IPv6
     - Bytes
     - Value
   * - destination MAC
     - 0
     - 0
     - 0
     - 6
     - ``DST_MAC``
   * - source MAC
     - 6
     - 6
     - 6
     - 6
     - ``SRC_MAC``
   * - TPID and TCI (tagged frames only)
     - 12
     - 12
     - 12
     - 4
     - 0x8100, then PCP (3 bits), DEI 0 and VID (12 bits) from ``VLAN_TCI``
   * - EtherType
     - 12
     - 12
     - 12
     - 2
     - 0x88F7, 0x0800 or 0x86DD
   * - IPv4 version and IHL
     -
     - 14
     -
     - 1
     - 0x45
   * - IPv4 DSCP and ECN
     -
     - 15
     -
     - 1
     - DSCP << 2, ECN 0
   * - IPv4 total length
     -
     - 16
     -
     - 2
     - 72
   * - IPv4 identification
     -
     - 18
     -
     - 2
     - 0
   * - IPv4 flags and fragment offset
     -
     - 20
     -
     - 2
     - 0x4000 (don't fragment set)
   * - IPv4 TTL
     -
     - 22
     -
     - 1
     - ``HOP_LIMIT``
   * - IPv4 protocol
     -
     - 23
     -
     - 1
     - 17
   * - IPv4 header checksum
     -
     - 24
     -
     - 2
     - see Checksums
   * - IPv4 source, destination
     -
     - 26, 30
     -
     - 4, 4
     - ``SRC_IP4``, ``DST_IP4``
   * - IPv6 version, traffic class, flow label
     -
     -
     - 14
     - 4
     - 6, DSCP << 2 (ECN 0), flow label 0
   * - IPv6 payload length
     -
     -
     - 18
     - 2
     - 52
   * - IPv6 next header, hop limit
     -
     -
     - 20, 21
     - 1, 1
     - 17, ``HOP_LIMIT``
   * - IPv6 source, destination
     -
     -
     - 22, 38
     - 16, 16
     - ``SRC_IP6``, ``DST_IP6``
   * - UDP source port
     -
     - 34
     - 54
     - 2
     - ``UDP_SRC_PORT``
   * - UDP destination port
     -
     - 36
     - 56
     - 2
     - 319
   * - UDP length
     -
     - 38
     - 58
     - 2
     - 52
   * - UDP checksum
     -
     - 40
     - 60
     - 2
     - 0 over IPv4, computed over IPv6
   * - PTP transportSpecific, messageType
     - 14
     - 42
     - 62
     - 1
     - 0x01 (Delay_Req)
   * - PTP versionPTP
     - 15
     - 43
     - 63
     - 1
     - 0x02
   * - PTP messageLength
     - 16
     - 44
     - 64
     - 2
     - 44
   * - PTP domainNumber
     - 18
     - 46
     - 66
     - 1
     - ``DOMAIN``
   * - PTP reserved
     - 19
     - 47
     - 67
     - 1
     - 0
   * - PTP flagField
     - 20
     - 48
     - 68
     - 2
     - 0
   * - PTP correctionField
     - 22
     - 50
     - 70
     - 8
     - 0
   * - PTP messageTypeSpecific
     - 30
     - 58
     - 78
     - 4
     - 0
   * - PTP sourcePortIdentity
     - 34
     - 62
     - 82
     - 10
     - ``CLOCK_ID`` (8 bytes), then ``PORT_NUMBER``
   * - PTP sequenceId
     - 44
     - 72
     - 92
     - 2
     - 0 for the first request after reset, then one more per request, wrapping
   * - PTP controlField
     - 46
     - 74
     - 94
     - 1
     - 0x01
   * - PTP logMessageInterval
     - 47
     - 75
     - 95
     - 1
     - 0x7F
   * - PTP originTimestamp seconds
     - 48
     - 76
     - 96
     - 6
     - bus time seconds of the request cycle
   * - PTP originTimestamp nanoseconds
     - 54
     - 80
     - 100
     - 4
     - bus time nanoseconds of the request cycle
   * - padding
     - 58
     -
     -
     - 2
     - zeros (untagged L2 frames only)

The frame lengths without FCS, the beat counts and the valid bytes of the last beat are:

.. list-table::
   :header-rows: 1

   * - Transport
     - Untagged
     - Tagged
   * - L2
     - 60 bytes, 4 beats, last beat 12 bytes
     - 62 bytes, 4 beats, last beat 14 bytes
   * - IPv4
     - 86 bytes, 6 beats, last beat 6 bytes
     - 90 bytes, 6 beats, last beat 10 bytes
   * - IPv6
     - 106 bytes, 7 beats, last beat 10 bytes
     - 110 bytes, 7 beats, last beat 14 bytes

Every beat but the last has all 16 ``tkeep`` bits set, and the last has the low bits set for its valid bytes.
The MAC appends the FCS. The transport value 3 is reserved and sends L2 frames.

Checksums
---------

Both checksums are the ones' complement of the ones' complement sum of 16-bit words (RFC 1071).

The IPv4 header checksum covers the 20 header bytes with the checksum field taken as zero. Identification is
always 0 and the don't-fragment flag is always set. Over IPv4 the UDP checksum is sent as zero (no checksum),
which IPv4 allows.

Over IPv6 the UDP checksum is mandatory. It covers the pseudo-header (source and destination address, the
upper-layer length 52 as a 32-bit word and the next header 17 as a 32-bit word), the UDP header with the
checksum field taken as zero, and the 44-byte PTP message. A computed value of 0x0000 is sent as 0xFFFF.
The sum uses the originTimestamp and sequenceId that are in the frame.

Timing
------

Cycle 0 is the first cycle with ``i_rst_n`` high. The *bus time of cycle c* is the time on ``i_tod`` in cycle
c - 1, except that the cycle after a reset cycle has bus time 0 in epoch 0. A pulse "in cycle c" is high during
cycle c.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Event
   * - r
     - ``i_dreq_req`` high with ``o_dreq_busy`` low: the request is taken. The originTimestamp is the seconds
       and nanoseconds of the bus time of cycle r (subns dropped), and the other fields are the frame registers
       of cycle r (see Register writes).
   * - r + 1
     - ``o_dreq_sent_valid`` with the sequenceId. ``o_dreq_busy`` goes high.
   * - f = r + 9
     - the first beat is valid
   * - a >= f
     - the first beat is accepted (``tvalid`` and ``tready``). The sideband is taken from cycle a on.
   * - L
     - the last beat is accepted
   * - s
     - the sideband is taken, in any cycle from a to L + T, where T is the ``TIMEOUT`` register
   * - d
     - ``o_dreq_done_valid``: d = max(s + 8, L + 2) with ok = 1, or d = L + T + 2 with ok = 0 when no sideband
       was taken by cycle L + T
   * - d + 1
     - ``o_dreq_busy`` is low and a new request can be taken

With the sideband in cycle s on lane n, the egress time is

   t3 = bus time of s + ((n x byte time + 128) >> 8) + ``TX_LATENCY``

in 2\ :sup:`-16` ns, normalized (ns below 10\ :sup:`9`), and the epoch is the bus epoch of cycle s. This is the
same lane rounding as in the receive units. ``TX_LATENCY`` is added, because the sideband comes before the SFD
reaches the wire. The byte time and the latency are read between cycles s - 2 and s + 2 and are meant to stay
still while a Delay_Req is in flight.

As an example, take a sideband on lane 3 in a cycle with bus time 12 s 999,999,998 ns, the default byte time
(0.32 ns) and a transmit latency of 100 ns (0x0064_0000). The lane adds 62,915 units (0.96 ns), so t3 is
13 s 98 ns with subns 62,915 (13 s 98.96 ns).

A sideband outside the window (before the first beat is accepted, a second one, or after L + T) is counted as
stray and changes nothing else. After the last beat the transmitter keeps ``tvalid`` low until the next request.

Backpressure
------------

``i_tx_tready`` may be low in any cycle, before the first beat or inside the frame. While ``tvalid`` is high
and ``tready`` low, ``tdata``, ``tkeep`` and ``tlast`` hold, and ``tvalid`` stays high. There is no limit on the
stall, and the timeout only starts at the last beat.

Unless a reset ends it, every taken request gives exactly one frame and one report, within a bound that no
register write can stretch. The first beat is valid in cycle r + 9. The frame then needs one cycle with ``tready``
high for each of its 4 to 7 beats, and the report comes by cycle L + T + 8, where T is the ``TIMEOUT`` value of
cycle L - 1. So the report comes at most T + 23 cycles after the request, not counting the cycles in which
``tvalid`` is high and ``tready`` low. With the reset value of ``TIMEOUT`` and a MAC that never stalls, that is
33,356 cycles (about 100.2 us).

Register writes
---------------

A frame carries the frame registers as they were in cycle r, the cycle in which its request was taken. The copy
is not loaded again until the next request, so a value that reaches ``i_cfg`` in cycle r + 1 or later goes into
the next frame and neither delays nor changes the one in flight. This holds at any write rate, a write in every cycle included.
Both checksums always match the fields in the frame.

At the block's ports, the register block changes the transmitter's configuration in cycle h + 2, where h is the
cycle of the write's later AXI4-Lite handshake. That is the cycle in which ``BVALID`` rises (see the register
block's section). So a frame whose request is taken in cycle r carries every write whose ``BVALID`` rose in cycle r
or earlier and none whose ``BVALID`` rises in cycle r + 1 or later. Because the first beat is valid in exactly
cycle r + 9, a frame whose first beat is valid in cycle f carries the writes whose ``BVALID`` rose by cycle f - 9
and none from cycle f - 8 on. For a multi-word group the write of the commit word is the one that counts, because
the staged words reach the transmitter only with it.

As an example, take a write of ``DOMAIN`` whose address and data are both accepted in cycle 100, so that
``BVALID`` rises in cycle 102. A request taken in cycle 102 sends the new domainNumber, with its first beat valid in
cycle 111. A request taken in cycle 101 sends the old one, with its first beat valid in cycle 110, even though the
new value is in force while that frame is built.

Reset and restart
-----------------

Reset ends everything in flight: ``tvalid`` is low from the cycle after the first reset cycle, a frame in the middle is cut off
(the MAC sees no ``tlast``), no outcome is reported for the request, the sequenceId starts again at 0 and the
counters clear. A request in cycle 0 is taken, with originTimestamp 0 and the frame registers at their reset values
(the register group is reset with the transmitter). Its first beat comes in cycle 9.

``i_restart`` has no effect. A request in flight runs to its outcome, and the engine, which has cleared its own
state, drops that report. The sequenceId keeps counting, so a late Delay_Resp to a request from before the
restart can never be mistaken for one sent after it.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``busy``
     - ``o_dreq_busy``
   * - ``next_seq``
     - the sequenceId the next request will get
   * - ``cnt_requests``
     - requests taken
   * - ``cnt_refused``
     - requests while busy, which are ignored
   * - ``cnt_frames``
     - frames whose last beat was accepted
   * - ``cnt_sidebands``
     - sidebands taken for a frame
   * - ``cnt_abandoned``
     - requests abandoned for want of a sideband
   * - ``cnt_stray``
     - sidebands outside the window
   * - ``evt_abandon``
     - one-cycle pulse with each abandon report, in cycle d

Counters are 32 bits and wrap. An event in cycle c shows in its counter from cycle c + 2, where the event is
the request (cycle r), the last beat acceptance (L), the sideband (s) or the abandon report (d - 1).

Registers
---------

The group sits at ``CSR_TSTX_BASE`` (0x0780). Offsets are relative to it. The MAC, IPv6 and clockIdentity
values are multi-word groups: the lower words are staged and the highest word commits the whole value, and every
word reads back the value in force. Register values are numbers whose most significant byte goes first on the
wire (for example ``DST_MAC_HI`` = 0x011B and ``DST_MAC_LO`` = 0x1900_0000 send 01:1B:19:00:00:00).

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - TRANSPORT [1:0] (0 L2, 1 IPv4, 2 IPv6, 3 reserved as L2), VLAN_EN [4]
   * - 0x04
     - ``VLAN_TCI``
     - RW
     - 0
     - VID [11:0], PCP [15:13]. Bit 12 (DEI) reads 0 and is sent as 0.
   * - 0x08, 0x0C
     - ``DST_MAC_LO``, ``DST_MAC_HI``
     - GRP, GRP commit
     - 0x19000000, 0x011B
     - destination MAC bits 31:0 and 47:32
   * - 0x10, 0x14
     - ``SRC_MAC_LO``, ``SRC_MAC_HI``
     - GRP, GRP commit
     - 0, 0
     - source MAC bits 31:0 and 47:32
   * - 0x18
     - ``SRC_IP4``
     - RW
     - 0
     - IPv4 source address
   * - 0x1C
     - ``DST_IP4``
     - RW
     - 0xE0000181
     - IPv4 destination address (224.0.1.129)
   * - 0x20 to 0x2C
     - ``SRC_IP6_0`` to ``SRC_IP6_3``
     - GRP, word 3 commits
     - 0
     - IPv6 source address, word n holds bits 32n + 31 to 32n
   * - 0x30 to 0x3C
     - ``DST_IP6_0`` to ``DST_IP6_3``
     - GRP, word 3 commits
     - 0x00000181, 0, 0, 0xFF0E0000
     - IPv6 destination address (ff0e::181)
   * - 0x40
     - ``IP_TRAFFIC``
     - RW
     - 0x00000100
     - DSCP [5:0], HOP_LIMIT [15:8] (IPv4 TTL or IPv6 hop limit)
   * - 0x44
     - ``UDP_SRC_PORT``
     - RW
     - 319
     - UDP source port [15:0]
   * - 0x48, 0x4C
     - ``CLOCK_ID_LO``, ``CLOCK_ID_HI``
     - GRP, GRP commit
     - 0, 0
     - clockIdentity bits 31:0 and 63:32
   * - 0x50
     - ``PORT_NUMBER``
     - RW
     - 1
     - portNumber [15:0]
   * - 0x54
     - ``DOMAIN``
     - RW
     - 0
     - domainNumber [7:0]
   * - 0x58
     - ``TX_LATENCY``
     - RW
     - 0
     - transmit latency in 2\ :sup:`-16` ns, unsigned, added to t3
   * - 0x5C
     - ``TIMEOUT``
     - RW
     - 33333
     - sideband timeout in cycles after the last beat (100 µs)
   * - 0x60
     - ``STATUS``
     - RO
     - 0
     - BUSY [0], NEXT_SEQ [31:16]
   * - 0x64
     - ``CNT_REQUESTS``
     - RO
     - 0
     - requests taken
   * - 0x68
     - ``CNT_FRAMES``
     - RO
     - 0
     - frames sent
   * - 0x6C
     - ``CNT_SIDEBANDS``
     - RO
     - 0
     - sidebands taken
   * - 0x70
     - ``CNT_ABANDONED``
     - RO
     - 0
     - requests abandoned
   * - 0x74
     - ``CNT_REFUSED``
     - RO
     - 0
     - requests while busy
   * - 0x78
     - ``CNT_STRAY``
     - RO
     - 0
     - sidebands outside the window

The port identity {``CLOCK_ID``, ``PORT_NUMBER``} goes out on ``tstx_cfg_t.own_port`` (clockIdentity in bits
79:16) and ``DOMAIN`` on ``tstx_cfg_t.domain``, so the engine matches Delay_Resp messages against the identity
the transmitter sends.
