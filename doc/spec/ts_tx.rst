Timing transmitter (lh_ts_tx)
=============================

``lh_ts_tx`` sends every frame the block puts on the timing port and measures its egress time. In end-to-end
mode these are the slave's Delay_Req messages. In peer-to-peer mode they are our own Pdelay_Req and the
responder's Pdelay_Resp and Pdelay_Resp_Follow_Up. All four kinds come from one frame builder, one frame at a time.
When the transmitter takes a request, it copies the message fields and the frame registers, builds the frame in the
configured transport and sends it. Once the first beat has been accepted it waits for the transmit PCS sideband,
whose bus time plus the lane offset and the transmit latency register is the egress time. It reports that time,
or, when no sideband comes within the timeout, that the frame was abandoned. Only then does it take the next
request.

The frame sits in a 128-byte image. In the cycle in which a request is taken, the transmitter copies the frame
registers (every register of the group but ``TX_LATENCY`` and ``TIMEOUT``) into a copy of its own, which holds until
the next request, and takes the message fields beside it. Both checksums are summed from that copy in registered
adder trees, the IPv4 header checksum from 7 words and the IPv6 UDP checksum from 32 terms in one tree (23 words of
the copy, the sequenceId, and 8 pairs of message words that are added in the cycle the request is taken). No add in
the checksum path is wider than 22 bits. The frame goes out once the UDP sum is through, always 9 cycles after the
request, whatever its kind.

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
     - one-cycle request for a Delay_Req
   * - ``o_dreq_busy``
     - out
     - high from the cycle after a taken request of any kind through the cycle of its report
   * - ``o_dreq_sent_valid``, ``o_dreq_sent_seq``
     - out
     - one-cycle pulse in the cycle after a taken Delay_Req, with the sequenceId put into the frame
   * - ``o_dreq_done_valid``, ``o_dreq_done``
     - out
     - one-cycle pulse with a Delay_Req's outcome (``dreq_done_t``: seq_id, t3, epoch, ok)
   * - ``i_pd_log_interval``
     - in
     - logMessageInterval of our Pdelay_Req, signed (the ``PDELAY_INTERVAL`` register)
   * - ``i_preq_valid``, ``o_preq_ready``
     - in, out
     - our own Pdelay_Req, valid held until ready, ready a one-cycle pulse in the cycle the request is taken
   * - ``i_resp_valid``, ``i_resp``, ``o_resp_ready``
     - in, in, out
     - a Pdelay_Resp (``tx_answer_t``), same handshake, fields held while valid
   * - ``i_fup_valid``, ``i_fup``, ``o_fup_ready``
     - in, in, out
     - a Pdelay_Resp_Follow_Up (``tx_answer_t``), same handshake
   * - ``o_pd_sent_valid``, ``o_pd_sent_kind``, ``o_pd_sent_seq``
     - out
     - one-cycle pulse in the cycle after a taken peer delay request, with its kind (``tx_kind_e``) and the
       sequenceId put into the frame
   * - ``o_pd_done_valid``, ``o_pd_done``
     - out
     - one-cycle pulse with a peer delay frame's outcome (``tx_done_t``: kind, seq_id, egress, epoch, ok)
   * - ``o_tx_tvalid``, ``i_tx_tready``, ``o_tx_tdata``, ``o_tx_tkeep``, ``o_tx_tlast``, ``o_tx_tuser``
     - out/in
     - AXI4-Stream to the MAC, 16 bytes per beat, byte 0 of the frame in ``tdata[7:0]``. ``tuser`` is always 0.
   * - ``i_tx_sof_valid``, ``i_tx_sof_lane``
     - in
     - transmit PCS sideband: a pulse when the frame's SFD leaves the PCS, with its byte lane (0 to 15)
   * - ``o_sts``
     - out
     - busy, next sequenceIds, counters and the abandon pulse (``tstx_sts_t``)

Requests
--------

While it holds no frame, the transmitter takes the first waiting request in this order:

1. the Pdelay_Resp_Follow_Up,
2. our own request, a Delay_Req before a Pdelay_Req,
3. the Pdelay_Resp.

The Delay_Req request is a pulse. A pulse that is not taken, because a frame is held or a Follow_Up is taken in the
same cycle, is refused, counted in ``CNT_REFUSED`` and forgotten. The three peer delay requests are held with their
fields until their ready pulse. The engine withdraws a waiting request at a PTP restart, and a request withdrawn
before its ready pulse is not sent. A request that is taken gives exactly one frame and one report, and its sent pulse
comes in the next cycle, on ``o_dreq_sent_valid`` for a Delay_Req and on ``o_pd_sent_valid`` for the others. The
outcome likewise comes on ``o_dreq_done_valid`` or ``o_pd_done_valid``.

The Follow_Up is taken only while the last answer the transmitter reported was a Pdelay_Resp with ``ok`` set and no
answer has been taken since. The responder asks for it only then, and a Follow_Up that waits at any other time is
left waiting until such a report comes. Our own frames may be sent between a Pdelay_Resp and its Follow_Up, for
example a Pdelay_Req that was due while the Pdelay_Resp was in flight.

Each kind takes these fields. The body timestamp is the originTimestamp, requestReceiptTimestamp or
responseOriginTimestamp of the table under Frame layout.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Kind
     - sequenceId
     - body timestamp
     - correction and requestingPortIdentity
   * - Delay_Req
     - the Delay_Req counter, 0 after reset, then one more per Delay_Req, wrapping
     - seconds and ns of the bus time of the request cycle
     - none
   * - Pdelay_Req
     - a counter of its own, 0 after reset, then one more per Pdelay_Req, wrapping
     - seconds and ns of the bus time of the request cycle
     - none (correction 0, 10 reserved bytes of zero)
   * - Pdelay_Resp
     - ``i_resp.seq_id``
     - ``i_resp.body_sec``, ``i_resp.body_ns``
     - ``i_resp.correction``, ``i_resp.req_port``
   * - Follow_Up
     - ``i_fup.seq_id``
     - ``i_fup.body_sec``, ``i_fup.body_ns``
     - ``i_fup.correction``, ``i_fup.req_port``

A Delay_Req, a Pdelay_Req and a Pdelay_Resp carry the frame registers of their request cycle. A Follow_Up carries
the copy made for the last Pdelay_Resp the transmitter took, so both frames have the same sourcePortIdentity,
domainNumber, transport, VLAN tag, source addresses, DSCP and UDP source port, whatever was written between them.
``TX_LATENCY`` and ``TIMEOUT`` are not part of the copy and act on every frame as they are when it is sent.

Frame layout
------------

The transport register selects L2 (EtherType 0x88F7), IPv4/UDP or IPv6/UDP. With the VLAN enable set, a tag (TPID
0x8100) is placed in front of the EtherType and every later byte moves four bytes on. A Delay_Req goes to the
destination registers. The peer delay kinds go to the link-local peer delay destinations of IEEE 1588 with a TTL or
hop limit of 1, whatever the registers hold:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Transport
     - destination MAC
     - destination IP
     - UDP destination port
   * - L2
     - 01-80-C2-00-00-0E
     -
     -
   * - IPv4
     - 01-00-5E-00-00-6B
     - 224.0.0.107
     - 319, or 320 for a Follow_Up
   * - IPv6
     - 33-33-00-00-00-6B
     - FF02::6B
     - 319, or 320 for a Follow_Up

The table gives the byte offsets of the untagged frames. All multi-byte fields are in network byte order, and a
register value's most significant byte goes first.

.. list-table::
   :header-rows: 1
   :widths: 30 7 7 7 6 43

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
     - ``DST_MAC`` for a Delay_Req, else the table above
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
     - 72 for a Delay_Req, 82 for the others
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
     - ``HOP_LIMIT`` for a Delay_Req, else 1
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
     - ``SRC_IP4``, then ``DST_IP4`` for a Delay_Req, else 224.0.0.107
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
     - 52 for a Delay_Req, 62 for the others
   * - IPv6 next header, hop limit
     -
     -
     - 20, 21
     - 1, 1
     - 17, then ``HOP_LIMIT`` for a Delay_Req, else 1
   * - IPv6 source, destination
     -
     -
     - 22, 38
     - 16, 16
     - ``SRC_IP6``, then ``DST_IP6`` for a Delay_Req, else FF02::6B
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
     - 320 for a Follow_Up, else 319
   * - UDP length
     -
     - 38
     - 58
     - 2
     - 52 for a Delay_Req, 62 for the others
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
     - 0x01 Delay_Req, 0x02 Pdelay_Req, 0x03 Pdelay_Resp, 0x0A Follow_Up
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
     - 44 for a Delay_Req, 54 for the others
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
     - 0x0200 (twoStepFlag) for a Pdelay_Resp, else 0
   * - PTP correctionField
     - 22
     - 50
     - 70
     - 8
     - the answer's correction for a Pdelay_Resp or Follow_Up, else 0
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
     - see Requests
   * - PTP controlField
     - 46
     - 74
     - 94
     - 1
     - 0x01 for a Delay_Req, else 0x05
   * - PTP logMessageInterval
     - 47
     - 75
     - 95
     - 1
     - ``i_pd_log_interval`` of the request cycle for a Pdelay_Req, else 0x7F
   * - PTP body timestamp, seconds
     - 48
     - 76
     - 96
     - 6
     - see Requests
   * - PTP body timestamp, nanoseconds
     - 54
     - 80
     - 100
     - 4
     - see Requests
   * - PTP requestingPortIdentity (not in a Delay_Req)
     - 58
     - 86
     - 106
     - 10
     - the answer's ``req_port`` for a Pdelay_Resp or Follow_Up, zeros for a Pdelay_Req
   * - padding (untagged L2 Delay_Req only)
     - 58
     -
     -
     - 2
     - zeros

The frame lengths without FCS, the beat counts and the valid bytes of the last beat are:

.. list-table::
   :header-rows: 1

   * - Transport
     - Delay_Req, untagged
     - Delay_Req, tagged
     - peer delay, untagged
     - peer delay, tagged
   * - L2
     - 60 bytes, 4 beats, last 12
     - 62 bytes, 4 beats, last 14
     - 68 bytes, 5 beats, last 4
     - 72 bytes, 5 beats, last 8
   * - IPv4
     - 86 bytes, 6 beats, last 6
     - 90 bytes, 6 beats, last 10
     - 96 bytes, 6 beats, last 16
     - 100 bytes, 7 beats, last 4
   * - IPv6
     - 106 bytes, 7 beats, last 10
     - 110 bytes, 7 beats, last 14
     - 116 bytes, 8 beats, last 4
     - 120 bytes, 8 beats, last 8

Every beat but the last has all 16 ``tkeep`` bits set, and the last has the low bits set for its valid bytes.
The MAC appends the FCS. The transport value 3 is reserved and sends L2 frames.

Checksums
---------

Both checksums are the ones' complement of the ones' complement sum of 16-bit words (RFC 1071).

The IPv4 header checksum covers the 20 header bytes with the checksum field taken as zero. Identification is
always 0 and the don't-fragment flag is always set. Over IPv4 the UDP checksum is sent as zero (no checksum),
which IPv4 allows.

Over IPv6 the UDP checksum is mandatory. It covers the pseudo-header (source and destination address, the
upper-layer length, 52 or 62, as a 32-bit word and the next header 17 as a 32-bit word), the UDP header with the
checksum field taken as zero, and the PTP message of 44 or 54 bytes. A computed value of 0x0000 is sent as 0xFFFF.
The sum uses the fields that are in the frame, the destination of a peer delay frame included.

Timing
------

Cycle 0 is the first cycle with ``i_rst_n`` high. The *bus time of cycle c* is the time on ``i_tod`` in cycle
c - 1, except that the cycle after a reset cycle has bus time 0 in epoch 0. A pulse "in cycle c" is high during
cycle c. The table holds for every kind.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Event
   * - r
     - a request is taken: ``i_dreq_req`` high, or the ready pulse of a peer delay request, with ``o_dreq_busy`` low.
       The body timestamp of our own request is the seconds and nanoseconds of the bus time of cycle r (subns
       dropped), and the frame registers are those of cycle r (see Register writes).
   * - r + 1
     - ``o_dreq_sent_valid`` or ``o_pd_sent_valid`` with the sequenceId. ``o_dreq_busy`` goes high.
   * - f = r + 9
     - the first beat is valid
   * - a >= f
     - the first beat is accepted (``tvalid`` and ``tready``). The sideband is taken from cycle a on.
   * - L
     - the last beat is accepted
   * - s
     - the sideband is taken, in any cycle from a to L + T, where T is the ``TIMEOUT`` register
   * - d
     - ``o_dreq_done_valid`` or ``o_pd_done_valid``: d = max(s + 8, L + 2) with ok = 1, or d = L + T + 2 with
       ok = 0 when no sideband was taken by cycle L + T
   * - d + 1
     - ``o_dreq_busy`` is low and a new request can be taken

With the sideband in cycle s on lane n, the egress time is

   t = bus time of s + ((n x byte time + 128) >> 8) + ``TX_LATENCY``

in 2\ :sup:`-16` ns, normalized (ns below 10\ :sup:`9`), and the epoch is the bus epoch of cycle s. This is the
same lane rounding as in the receive units. ``TX_LATENCY`` is added, because the sideband comes before the SFD
reaches the wire. The byte time and the latency are read between cycles s - 2 and s + 2 and are meant to stay
still while a frame is in flight. An abandoned frame reports time 0, epoch 0 and ok = 0.

As an example, take a sideband on lane 3 in a cycle with bus time 12 s 999,999,998 ns, the default byte time
(0.32 ns) and a transmit latency of 100 ns (0x0064_0000). The lane adds 62,915 units (0.96 ns), so the egress
time is 13 s 98 ns with subns 62,915 (13 s 98.96 ns). For a Delay_Req this is the engine's t3, and for our
Pdelay_Req it is t1.

A sideband outside the window (before the first beat is accepted, a second one, or after L + T) is counted as
stray and changes nothing else. After the last beat the transmitter keeps ``tvalid`` low until the next request.

Backpressure
------------

``i_tx_tready`` may be low in any cycle, before the first beat or inside the frame. While ``tvalid`` is high
and ``tready`` low, ``tdata``, ``tkeep`` and ``tlast`` hold, and ``tvalid`` stays high. There is no limit on the
stall, and the timeout only starts at the last beat.

Unless a reset ends it, every taken request gives exactly one frame and one report, within a bound that no
register write can stretch. The first beat is valid in cycle r + 9. The frame then needs one cycle with ``tready``
high for each of its n beats (4 to 8), and the report comes by cycle L + T + 8, where T is the ``TIMEOUT`` value of
cycle L - 1. So the report comes at most T + 16 + n cycles after the request, not counting the cycles in which
``tvalid`` is high and ``tready`` low. That is T + 23 for a Delay_Req, which has at most 7 beats, and T + 24 for a
peer delay frame. With the reset value of ``TIMEOUT`` and a MAC that never stalls, a Delay_Req reports within
33,356 cycles (about 100.2 us).

Register writes
---------------

A frame carries the frame registers as they were in cycle r, the cycle in which its request was taken, except that
a Follow_Up carries those of its Pdelay_Resp (see Requests). The copy is not loaded again until the next request, so
a value that reaches ``i_cfg`` in cycle r + 1 or later goes into the next frame and neither delays nor changes the
one in flight. This holds at any write rate, a write in every cycle included. Both checksums always match the
fields in the frame.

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
new value is in force while that frame is built. If that request was a Pdelay_Resp, its Follow_Up sends the old
domainNumber too.

Where two events meet
---------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - events
     - outcome
   * - a Delay_Req pulse in the cycle a Follow_Up is taken
     - the Follow_Up is taken and the pulse is refused
   * - a Delay_Req pulse and a waiting Pdelay_Req
     - the Delay_Req is taken, and the Pdelay_Req waits
   * - a request in the cycle of a report
     - not taken in that cycle, since a frame is still held. It can be taken in the next.
   * - a Follow_Up waiting with no ok Pdelay_Resp report since the last answer taken
     - it waits, and the other requests are taken past it
   * - a frame register write in the cycle of a request
     - the write goes into the next frame
   * - a PTP restart while a frame is held
     - no effect, the frame is sent and reported

Reset and restart
-----------------

Reset ends everything in flight: ``tvalid`` is low in every cycle with ``i_rst_n`` low, a frame in the middle
is cut off (the MAC sees no ``tlast``), no outcome is reported for it, both sequenceIds start again at 0, the
Follow_Up permission is withdrawn and the counters clear. No request is taken and no ready pulse goes out while
``i_rst_n`` is low. A request in cycle 0 is taken, with a body timestamp of 0 for our own kinds and the frame
registers at their reset values (the register group is reset with the transmitter). Its first beat comes in cycle 9.
Peer delay requests held through the reset are taken from cycle 0 on, in the usual order, and a Follow_Up among them
waits for the next ok Pdelay_Resp report.

``i_restart`` has no effect. A frame in flight runs to its outcome, and the engine, which has cleared its own
state, drops that report. The sequenceIds keep counting, so a late answer to a request from before the restart can
never be mistaken for one sent after it.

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
     - the sequenceId the next Delay_Req will get
   * - ``cnt_requests``
     - Delay_Req requests taken
   * - ``cnt_refused``
     - Delay_Req pulses not taken, which are ignored
   * - ``cnt_frames``
     - Delay_Req frames whose last beat was accepted
   * - ``cnt_sidebands``
     - sidebands taken for a Delay_Req frame
   * - ``cnt_abandoned``
     - Delay_Req frames abandoned for want of a sideband
   * - ``cnt_stray``
     - sidebands outside the window, for a frame of any kind
   * - ``evt_abandon``
     - one-cycle pulse with each Delay_Req abandon report, in cycle d
   * - ``next_pd_seq``
     - the sequenceId the next Pdelay_Req will get
   * - ``cnt_pd_req_frames``, ``cnt_pd_resp_frames``, ``cnt_pd_fup_frames``
     - Pdelay_Req, Pdelay_Resp and Follow_Up frames whose last beat was accepted
   * - ``cnt_pd_abandoned``
     - peer delay frames of any kind abandoned for want of a sideband

The Delay_Req counters keep to Delay_Req frames, so the end-to-end figures read the same whatever the peer delay
side does. Counters are 32 bits and wrap. An event in cycle c shows in its counter from cycle c + 2, where the event
is the request (cycle r), the refused pulse, the last beat acceptance (L), the sideband (s) or the abandon report
(d - 1). The peer delay group of registers shows ``next_pd_seq`` and the four peer delay counters.

Registers
---------

The group sits at ``CSR_TSTX_BASE`` (0x0780). Offsets are relative to it. The MAC, IPv6 and clockIdentity values
are multi-word groups. A write to a lower word of a group only stages it. A write to the highest word of the group
(its commit word) puts the staged words and its own value in force together, so the transmitter never sees half of
an address or identity. Every word reads back the value in force, so a staged word reads its old value until the
commit. Byte strobes merge a lower word with its staged value and the commit word with the value in force.

As an example, writing ``CLOCK_ID_LO`` = 0x0000_0001 stages it and ``CLOCK_ID_LO`` still reads the old value. The
next frame still carries the old clockIdentity. Writing ``CLOCK_ID_HI`` = 0x0011_2233 then puts 0x0011_2233_0000_0001
in force, and both words read it back. Register values are numbers whose most significant byte goes first on the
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
     - destination MAC of Delay_Req frames, bits 31:0 and 47:32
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
     - IPv4 destination address of Delay_Req frames (224.0.1.129)
   * - 0x20 to 0x2C
     - ``SRC_IP6_0`` to ``SRC_IP6_3``
     - GRP, word 3 commits
     - 0
     - IPv6 source address, word n holds bits 32n + 31 to 32n
   * - 0x30 to 0x3C
     - ``DST_IP6_0`` to ``DST_IP6_3``
     - GRP, word 3 commits
     - 0x00000181, 0, 0, 0xFF0E0000
     - IPv6 destination address of Delay_Req frames (ff0e::181)
   * - 0x40
     - ``IP_TRAFFIC``
     - RW
     - 0x00000100
     - DSCP [5:0], HOP_LIMIT [15:8] (IPv4 TTL or IPv6 hop limit of Delay_Req frames)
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
     - transmit latency in 2\ :sup:`-16` ns, unsigned, added to the egress time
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
     - Delay_Req requests taken
   * - 0x68
     - ``CNT_FRAMES``
     - RO
     - 0
     - Delay_Req frames sent
   * - 0x6C
     - ``CNT_SIDEBANDS``
     - RO
     - 0
     - sidebands taken for Delay_Req frames
   * - 0x70
     - ``CNT_ABANDONED``
     - RO
     - 0
     - Delay_Req frames abandoned
   * - 0x74
     - ``CNT_REFUSED``
     - RO
     - 0
     - Delay_Req pulses not taken
   * - 0x78
     - ``CNT_STRAY``
     - RO
     - 0
     - sidebands outside the window

The port identity {``CLOCK_ID``, ``PORT_NUMBER``} goes out on ``tstx_cfg_t.own_port`` (clockIdentity in bits
79:16) and ``DOMAIN`` on ``tstx_cfg_t.domain``, so the engine matches answers against the identity the
transmitter sends.
