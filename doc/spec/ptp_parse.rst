PTP parser (lh_ptp_parse)
=========================

The parser watches the timing receive stream, the same beats that the timing receive unit (port 4) stamps, and turns
every PTP Sync, Follow_Up, Delay_Resp, Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up that it finds into one
message descriptor for the PTP engine. It takes one beat per cycle and never stalls, so back-to-back minimum frames
pass at line rate. Every frame is counted once, in the counter of the outcome it had, whether it gave a descriptor or
not.

The parser does not know which delay mechanism is in force. It hands the engine the end-to-end and the peer delay
messages alike, and the engine decides what to use and what to count as ignored.

The unit first reads the Ethernet, VLAN and IP headers of a frame, which sit in its first two beats, and works out the
byte offset at which the PTP header starts. Every offset the unit accepts is 2 modulo 4, so the PTP header starts in
byte lane 2, 6, 10 or 14 of some beat. The unit then rotates each beat by that lane and writes it into a small capture
window that holds the UDP header and the first 54 bytes of the PTP message. Each field is therefore taken from a fixed
place of the window, whatever the headers in front of it. A field that straddles two beats simply gets its two parts
from consecutive beats.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - core clock, synchronous active-low reset
   * - ``i_tod``
     - in
     - time bus (``tod_bus_t``), not used
   * - ``i_cfg``
     - in
     - transport enables (``parse_cfg_t``: ``l2_en``, ``ipv4_en``, ``ipv6_en``)
   * - ``i_rx_tvalid``, ``i_rx_tdata``, ``i_rx_tkeep``, ``i_rx_tlast``, ``i_rx_tuser``
     - in
     - timing receive stream, no ready. Byte 0 of a beat is in bits 7:0. ``i_rx_tuser`` is the MAC error flag.
   * - ``i_sof_info_valid``, ``i_sof_info``
     - in
     - frame start report of the timing receive unit (``sof_info_t``), three cycles after each frame's first beat
   * - ``o_msg_valid``, ``o_msg``
     - out
     - one-cycle pulse with the message descriptor (``ptp_msg_t``). There is no ready.
   * - ``o_sts``
     - out
     - counters and the drop pulse (``parse_sts_t``)

Frames and bytes
----------------

A beat is a cycle with ``i_rx_tvalid`` high. The first beat of a frame is the first beat after reset or after a beat
with ``i_rx_tlast`` high, and cycles without a beat may fall anywhere. Byte p of a frame (p counted from 0, the first
byte of the destination MAC address) is lane p mod 16 of the frame's beat number p div 16, in bits
8 x lane + 7 down to 8 x lane of ``i_rx_tdata``.

The frame length N is 16 for every beat before the last, plus the highest lane with ``i_rx_tkeep`` set in the last
beat plus one (0 when no bit is set). ``i_rx_tkeep`` of the other beats is ignored, and the last beat is expected
to have its bytes in lanes 0 upwards. Every byte that the stream delivers counts, including the padding of a short
frame and an FCS if the MAC passes one on. Beat numbers stop at 8,191, so a frame longer than 131,072 bytes is
taken as 131,056 bytes plus the bytes of its last beat. ``i_rx_tuser`` is looked at on the last beat only.

Formats
-------

The unit walks the headers as follows. Numbers are byte positions in the frame.

1. Tags. The type field at 12 is a TPID when it is 0x8100 or 0x88A8, and so is the one at 16 when the one at 12 was.
   The number of tags t (0, 1 or 2) is the number of these TPIDs, and the ethertype is the 16-bit field at
   12 + 4t. A third TPID is not looked at as a tag, so a frame with three tags has an unknown ethertype.
2. Ethertype 0x88F7 is PTP over Ethernet, and the PTP header starts at H = 14 + 4t.
3. Ethertype 0x0800 is IPv4 when the byte at L = 14 + 4t has version 4 (bits 7:4) and an IHL (bits 3:0) of 5 or
   more. The protocol is the byte at L + 9. The frame is a fragment when the more-fragments flag (bit 5 of the byte
   at L + 6) is set or the fragment offset (bits 4:0 of L + 6 and the byte at L + 7) is not zero. With protocol 17,
   a fragment is counted as a fragment, and otherwise the UDP header starts at U = L + 4 x IHL.
4. Ethertype 0x86DD is IPv6 when the byte at L has version 6 (bits 7:4). With next header 17 (the byte at L + 6) the
   UDP header starts at U = L + 40. The next header values of the IPv6 extension headers (0, 43, 44, 50, 51, 60,
   135, 139, 140, 253 and 254) are counted as an extension header.
5. Over UDP the destination port (the 16-bit field at U + 2) must be 319 or 320, and the PTP header starts at
   H = U + 8. Either port is taken for any message type.

Every other frame is not PTP. This covers other ethertypes, an IPv4 or IPv6 header of the wrong version, an IHL below
5, other IP protocols and next headers, and other UDP ports. The IPv4 header checksum, the UDP checksum, the IPv4
total length, the IPv6 payload length and the UDP length are not checked, and addresses are not looked at. IPv4
options are skipped unread.

.. list-table:: Offset of the PTP header
   :header-rows: 1

   * - format
     - H with t tags
     - H for t = 0, 1, 2
   * - Ethernet
     - 14 + 4t
     - 14, 18, 22
   * - IPv4, IHL 5 to 15
     - 22 + 4t + 4 x IHL
     - 42 to 82, 46 to 86, 50 to 90
   * - IPv6
     - 62 + 4t
     - 62, 66, 70

The frame holds its headers when N is at least the required length R. R is L + 20 for an IPv4 fragment, L + 40 for
an IPv6 extension header and H for a PTP frame. A frame shorter than its required length is counted as not PTP, so
that a frame never counts by a byte it does not have. For example, a 38-byte IPv4 fragment without tags
(R = 34) counts as a fragment, and a 40-byte IPv4 UDP frame to port 319 (H = 42) counts as not PTP.

The PTP message then has A = N - H bytes in the frame, counted to the end of the frame.

PTP fields
----------

The message bytes are numbered from 0 at H. The unit reads these fields, all of them big-endian:

.. list-table::
   :header-rows: 1
   :widths: 16 36 48

   * - bytes
     - field
     - descriptor field
   * - 0, bits 3:0
     - messageType
     - ``msg_type``
   * - 1, bits 3:0
     - versionPTP (minorVersionPTP in bits 7:4 is ignored)
     - ``version``
   * - 2 and 3
     - messageLength
     - ``msg_len``
   * - 4
     - domainNumber
     - ``domain``
   * - 6 and 7
     - flagField, byte 6 in bits 15:8 (twoStepFlag is bit 9)
     - ``flags``
   * - 8 to 15
     - correctionField, signed, 2\ :sup:`-16` ns
     - ``correction``
   * - 20 to 29
     - sourcePortIdentity, clockIdentity in bits 79:16 and portNumber in bits 15:0
     - ``src_port``
   * - 30 and 31
     - sequenceId
     - ``seq_id``
   * - 33
     - logMessageInterval, signed
     - ``log_interval``
   * - 34 to 39
     - seconds of the body timestamp
     - ``body_sec``
   * - 40 to 43
     - nanoseconds of the body timestamp
     - ``body_ns``
   * - 44 to 53
     - requestingPortIdentity (Delay_Resp, Pdelay_Resp and Pdelay_Resp_Follow_Up, zero for the other types)
     - ``req_port``

The body timestamp is the originTimestamp of a Sync or a Pdelay_Req, the preciseOriginTimestamp of a Follow_Up, the
receiveTimestamp of a Delay_Resp, the requestReceiptTimestamp of a Pdelay_Resp and the responseOriginTimestamp of a
Pdelay_Resp_Follow_Up. Bytes 44 to 53 of a Pdelay_Req are reserved, and its ``req_port`` is zero. The unit ignores the other header bytes, including majorSdoId, minorSdoId,
messageTypeSpecific and controlField. It does not check the domain, which is left to the engine.

Outcomes
--------

Each frame gets exactly one outcome, the first of this list that applies:

.. list-table::
   :header-rows: 1
   :widths: 6 50 22 22

   * - step
     - condition
     - outcome
     - counter
   * - 1
     - ``i_rx_tuser`` high on the last beat
     - MAC error
     - ``CNT_MAC_ERR``
   * - 2
     - no known format, or N below the required length R
     - not PTP
     - ``CNT_NON_PTP``
   * - 3
     - IPv4 fragment with protocol 17
     - fragment
     - ``CNT_FRAGMENT``
   * - 4
     - IPv6 extension header
     - extension header
     - ``CNT_IPV6_EXT``
   * - 5
     - transport disabled (``l2_en``, ``ipv4_en`` or ``ipv6_en`` low)
     - not PTP
     - ``CNT_NON_PTP``
   * - 6
     - A below 34 (no complete PTP header)
     - truncated
     - ``CNT_TRUNCATED``
   * - 7
     - versionPTP other than 2
     - bad version
     - ``CNT_VERSION``
   * - 8
     - messageType Announce (0xB)
     - ignored
     - ``CNT_ANNOUNCE``
   * - 9
     - messageType Signaling (0xC)
     - ignored
     - ``CNT_SIGNALING``
   * - 10
     - messageType Management (0xD)
     - ignored
     - ``CNT_MANAGEMENT``
   * - 11
     - any messageType but Sync (0x0), Follow_Up (0x8), Delay_Resp (0x9), Pdelay_Req (0x2), Pdelay_Resp (0x3) and
       Pdelay_Resp_Follow_Up (0xA). That is Delay_Req (0x1) and the reserved values 0x4 to 0x7, 0xE and 0xF.
     - ignored
     - ``CNT_OTHER_TYPE``
   * - 12
     - messageLength below the type's length (44 for Sync and Follow_Up, 54 for Delay_Resp and the three peer delay
       types), or A below messageLength
     - truncated
     - ``CNT_TRUNCATED``
   * - 13
     - body nanoseconds 1,000,000,000 or more, in any type but Pdelay_Req
     - bad timestamp
     - ``CNT_BAD_NS``
   * - 14
     - none of the above
     - descriptor
     - ``CNT_SYNC``, ``CNT_FOLLOW_UP``, ``CNT_DELAY_RESP``, or ``CNT_PDELAY`` for the three peer delay types

``CNT_FRAMES`` counts every frame, so it equals the sum of the other counters. The Announce, Signaling, Management
and other-type frames are counted whatever their length.

A peer delay message therefore becomes a descriptor only when its messageLength is 54 or more and the frame holds
that many bytes from H on. Otherwise it counts as truncated. The nanoseconds of a Pdelay_Req are not checked, because
nothing uses its originTimestamp and 802.1AS peers send those bytes as reserved. The transport enables in force are the values on
``i_cfg`` in the cycle three cycles after the last beat.

As an example, a Sync over IPv4 with one 0x88A8 tag and an IHL of 6 has H = 22 + 4 + 24 = 50. Its messageType is
byte 50 of the frame (beat 3, lane 2) and its sequenceId is bytes 80 and 81 (beat 5, lanes 0 and 1). A 44-byte Sync
there makes a frame of 94 bytes. Cut to 93 bytes it counts as truncated by step 12, and cut to 83 bytes (A = 33) by
step 6. A Pdelay_Resp over Ethernet without tags (H = 14) with a messageLength of 54 needs a frame of 68 bytes or
more, and with a messageLength of 53 it counts as truncated by step 12 whatever the frame length.

SOF time
--------

The descriptor carries the SOF report of its frame. The report that arrives on ``i_sof_info_valid`` exactly three
cycles after the cycle of a frame's first beat belongs to that frame, and a report in any other cycle is ignored.
If the frame's report has arrived by the cycle of its last beat (which is always the case for a frame of four beats
or more with the timing receive unit in front), ``sof``, ``sof_epoch`` and ``sof_ok`` are the report's ``sof``,
``epoch`` and ``ok``. Otherwise they are zero. A frame that gives a descriptor always has at least 58 bytes, so
four beats.

Timing
------

With the last beat of a frame in cycle c, the frame's outcome is settled in cycle c + 3:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - event
   * - c
     - last beat
   * - c + 3
     - the transport enables are sampled
   * - c + 4
     - ``o_msg_valid`` and ``o_msg`` for a descriptor, ``o_sts.evt_drop`` for a drop
   * - c + 5
     - the counters show the frame

``o_msg`` is meaningful only in the cycle of ``o_msg_valid``. Since a frame with a descriptor has four beats or
more, two pulses of ``o_msg_valid`` are at least four cycles apart. ``evt_drop`` pulses for the outcomes MAC error,
fragment, extension header, truncated, bad version and bad timestamp, and not for the ignored or not-PTP frames. The
register block turns it into the ``PARSE_DROP`` interrupt (bit 8).

Reset
-----

While ``i_rst_n`` is low the unit ignores its inputs. Reset clears the counters and the framing, so the next beat is
a first beat. A frame gets its outcome only when ``i_rst_n`` is high in the cycle of its last beat and in the three
cycles after it, and otherwise it gives no descriptor and no count. A reset of one cycle has the full effect, and a
frame whose first beat comes in the first cycle after reset is handled like any other.

Registers
---------

The parser's registers sit at 0x700 to 0x77F. Offsets not listed read as zero and ignore writes. The counters are
read-only, 32 bits wide, wrap and are never cleared except by reset.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 10 54

   * - offset
     - name
     - access
     - reset
     - fields and meaning
   * - 0x700
     - ``CTRL``
     - RW
     - 0x7
     - bit 0 ``L2_EN``, bit 1 ``IPV4_EN``, bit 2 ``IPV6_EN``: PTP over Ethernet, IPv4/UDP and IPv6/UDP accepted
   * - 0x704
     - ``CNT_FRAMES``
     - RO
     - 0
     - every frame
   * - 0x708
     - ``CNT_SYNC``
     - RO
     - 0
     - Sync descriptors
   * - 0x70C
     - ``CNT_FOLLOW_UP``
     - RO
     - 0
     - Follow_Up descriptors
   * - 0x710
     - ``CNT_DELAY_RESP``
     - RO
     - 0
     - Delay_Resp descriptors
   * - 0x714
     - ``CNT_MAC_ERR``
     - RO
     - 0
     - frames with the MAC error flag
   * - 0x718
     - ``CNT_TRUNCATED``
     - RO
     - 0
     - truncated PTP messages (steps 6 and 12)
   * - 0x71C
     - ``CNT_VERSION``
     - RO
     - 0
     - PTP messages with a versionPTP other than 2
   * - 0x720
     - ``CNT_BAD_NS``
     - RO
     - 0
     - body timestamps with nanoseconds of 10\ :sup:`9` or more
   * - 0x724
     - ``CNT_FRAGMENT``
     - RO
     - 0
     - IPv4 UDP fragments
   * - 0x728
     - ``CNT_IPV6_EXT``
     - RO
     - 0
     - IPv6 frames with an extension header
   * - 0x72C
     - ``CNT_NON_PTP``
     - RO
     - 0
     - frames that are not PTP, or of a disabled transport
   * - 0x730
     - ``CNT_ANNOUNCE``
     - RO
     - 0
     - Announce messages
   * - 0x734
     - ``CNT_SIGNALING``
     - RO
     - 0
     - Signaling messages
   * - 0x738
     - ``CNT_MANAGEMENT``
     - RO
     - 0
     - Management messages
   * - 0x73C
     - ``CNT_PDELAY``
     - RO
     - 0
     - Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up descriptors handed to the engine
   * - 0x740
     - ``CNT_OTHER_TYPE``
     - RO
     - 0
     - Delay_Req and reserved message types

A write to ``CTRL`` in cycle w is in force on ``i_cfg`` from cycle w + 1, where w is the cycle in which the register
block hands the write to the group. A read returns the value of the register in the cycle of the read request.
