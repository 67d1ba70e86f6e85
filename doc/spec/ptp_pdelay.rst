Peer delay (lh_ptp_pdelay)
==========================

The timing port can measure its link delay with the peer delay mechanism instead of Delay_Req and Delay_Resp.
We then send our own Pdelay_Req once per peer delay interval, take the neighbour's Pdelay_Resp and
Pdelay_Resp_Follow_Up, and hand the servo one link delay sample per complete exchange. At the same time we answer
the neighbour's Pdelay_Req with a two-step Pdelay_Resp and Follow_Up, so that the neighbour can measure the same
link. Sync and Follow_Up still give the offset measurements, and the servo subtracts the filtered link delay from
them instead of the mean path delay.

``lh_ptp_pdelay`` sits inside the engine. It holds the requester (``lh_ptp_pdelay_req``) and the responder
(``lh_ptp_pdelay_resp``), routes the peer delay descriptors from the parser to them, and keeps the counters. The
frames themselves are built by the transmitter, whose section gives their layouts.

Delay mechanism
---------------

``DELAY_MECH`` selects end-to-end (0, the reset value) or peer-to-peer (1). A written value takes effect only at
the next PTP restart, so no exchange, filter or servo state ever mixes the two mechanisms. The mode in force is
read in ``DELAY_MECH_CUR`` and reaches the servo as ``o_p2p``. A hard reset returns both the register and the mode
in force to end-to-end. For example, software that wants peer-to-peer writes 1 to ``DELAY_MECH`` and then the
``RESTART`` command of the engine's ``CTRL`` register, and ``DELAY_MECH_CUR`` reads 1 from the cycle after the
restart on.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - message
     - end-to-end
     - peer-to-peer
   * - Sync, Follow_Up
     - measurements, as in the engine's section
     - measurements, with ``sm_fresh`` = 0
   * - Delay_Resp
     - as in the engine's section
     - counted in ``CNT_P2P_DELAY_RESP`` and discarded, before any other check and in no engine counter
   * - Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
     - counted in ``CNT_E2E_IGNORED`` and ignored
     - taken by the responder and the requester, below
   * - frames sent
     - Delay_Req only
     - Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up only

Only the restart pulse loads the mode. ``enable`` low clears the engine and the peer delay unit as a restart does,
but the mode in force stays. A descriptor that reaches the engine in the restart cycle is dropped uncounted, as in
the engine's section. ``CNT_E2E_IGNORED`` and ``CNT_P2P_DELAY_RESP`` move two cycles after their descriptor
reaches the engine.

Our domain is the engine's ``DOMAIN`` register, and our port identity is the transmitter's ``CLOCK_ID`` and
``PORT_NUMBER`` (``i_own_port``).

Requester
---------

**Timer.** In peer-to-peer mode a request is due in the first cycle after the restart that put the mode in force,
or after the last cycle with ``enable`` at 0 if that is later, and then every 2^k cycles, with k = 28 + L limited
to 0..32, where L is ``PDELAY_INTERVAL`` as it is when the timer reloads. 2^28 cycles are 0.805 s, the largest
power of two of cycles that does not exceed 1 s, as for the Delay_Req scheduler. L = -16 gives 4,096 cycles
(12.3 us), the interval used in simulation. The Pdelay_Req frame carries L as its logMessageInterval.

**Request.** At a due time an outstanding request first closes (below). Then a Pdelay_Req is asked of the
transmitter, unless the previous one is still waiting to be taken, in which case nothing more happens. When the
transmitter takes the request, it becomes outstanding, its age starts at 0 and counts cycles, and our port identity
in that cycle is stored with it. Later writes of ``CLOCK_ID`` or ``PORT_NUMBER`` do not change what the request's
answers are compared with. Its sequenceId is the one the transmitter reports in the next cycle, from a counter of
its own apart from the Delay_Req counter. An answer that reaches the engine before that report (in the take cycle or
the report's own cycle) finds no sequenceId and is stale.

**Egress time.** The transmitter's report for the outstanding request gives t1, its egress time with its step
epoch, and counts ``CNT_REQ_SENT``. A report of abandonment (no transmit sideband) counts ``CNT_REQ_ABANDONED`` and
closes the request at once with no other count. A report that matches no outstanding request is ignored.

**Pdelay_Resp.** The first check that matches decides:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - check
     - outcome
   * - domainNumber is not ours
     - ``CNT_DOMAIN``, discarded
   * - no request is outstanding, or the sequenceId is not its
     - ``CNT_STALE``, discarded
   * - requestingPortIdentity is not the identity stored with the request
     - ``CNT_REQ_PORT``, discarded
   * - the SOF time is marked invalid
     - ``CNT_SOF_BAD``, discarded
   * - a response from the same sourcePortIdentity was already taken for this request
     - ``CNT_DUPLICATE``, discarded
   * - a response from another sourcePortIdentity was already taken
     - discarded, and the request is marked as answered by more than one responder
   * - otherwise
     - taken, ``CNT_RESP``

A taken response gives t4 (its SOF time and epoch), t2 (its requestReceiptTimestamp, subns 0), c1 (its
correctionField) and the responder (its sourcePortIdentity), and its twoStepFlag says whether a Follow_Up follows.

**Pdelay_Resp_Follow_Up.** The first check that matches decides:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - check
     - outcome
   * - domainNumber is not ours
     - ``CNT_DOMAIN``, discarded
   * - no request is outstanding, or the sequenceId is not its
     - ``CNT_STALE``, discarded
   * - requestingPortIdentity is not the identity stored with the request
     - ``CNT_REQ_PORT``, discarded
   * - no response was taken for this request, or it came from another sourcePortIdentity, or it was one-step
     - ``CNT_FUP_NO_RESP``, discarded
   * - a Follow_Up was already taken for this request
     - ``CNT_DUPLICATE``, discarded
   * - otherwise
     - taken, ``CNT_FUP``

A taken Follow_Up gives t3 (its responseOriginTimestamp, subns 0) and c2 (its correctionField).

**Close.** A request closes at the next due time, when ``PDELAY_TIMEOUT`` is not 0 and the age reaches it (a
request taken in cycle q closes in cycle q + T with the timeout T held constant), or at its abandonment. A
descriptor that reaches the engine in the cycle of the close or later finds the request closed and is stale, and so
does a transmitter report in that cycle, which is then ignored. A descriptor that reached the engine before the
close is still decided for the request, although its decision comes up to two cycles after the close. The timeout is
compared in every cycle with the register as it is then, so lowering it below the age of the outstanding request
closes the request at once. Each close has exactly one outcome:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - state of the exchange at the close
     - outcome
   * - more than one responder answered
     - ``CNT_MULTI``, no sample
   * - complete (t1 known, a response taken, and a Follow_Up taken or the response one-step), with t1 and t4 in
       different step epochs, or the seconds of t4 and t1, or of t3 and t2, more than one apart
     - ``CNT_EPOCH``, no sample
   * - complete otherwise
     - ``CNT_SAMPLE``, the sample is released
   * - not complete
     - ``CNT_LOST``, no sample

So every request the transmitter takes ends in exactly one of ``CNT_SAMPLE``, ``CNT_MULTI``, ``CNT_EPOCH``,
``CNT_LOST`` and ``CNT_REQ_ABANDONED``, unless a restart, ``enable`` low or a hard reset ends it first, uncounted.
Each of them drops the outcome when it comes at least two cycles before the outcome's counter would move (see
Timing), for example in cycle c + 2 for a close in cycle c whose ``CNT_LOST`` would move in cycle c + 4. A restart
or ``enable`` low one cycle before the counter moves comes too late, and the outcome is counted. The sample is held
until the close because a second peer on the same segment can answer well after a fast first peer has finished its
exchange, and a link with two peers is not point to point.

**Link delay.** The sample is

   ((t4 - t1) - (t3 - t2) - c1 - c2) >> 1

in the interval format (signed 64-bit count of 2^-16 ns), with the sum formed exactly, the shift arithmetic (it
rounds toward minus infinity) and the result saturated to 64 bits. For a one-step response t3 - t2 and c2 are
taken as 0, because a one-step peer puts its turnaround into c1. For example, t1 = 10.000000000 s, t2 =
20.000000100 s, t3 = 20.000002100 s, t4 = 10.000002300 s, c1 = 0 and c2 = 0.25 ns give (2,300 - 2,000 - 0.25) / 2
= 149.875 ns. A released sample goes to the servo with the request's sequenceId, and the exchange's t1 to t4, c1 +
c2, sample, sequenceId and responder are shown in the ``PDELAY_*`` registers, all updated in the same cycle. For a
one-step response ``PDELAY_T3`` shows t2 and ``PDELAY_CORR`` shows c1. ``PDELAY_CORR`` is c1 + c2 modulo 2^64.

**Timing.** The outcome of a request waits two cycles after its close, so that every descriptor that reached the
engine before the close is decided first. A clean exchange then spends six cycles in the link delay arithmetic, and
the next request is asked only after its sample is out. With a due time or timeout closing the request in cycle c,
and the transmitter taking each request as soon as it is asked:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - event
     - cycle
   * - ``o_preq_valid`` rises for a due time in cycle d with nothing held (the first due time after a restart in
       cycle r is r + 1)
     - d + 2
   * - ``CNT_MULTI``, ``CNT_LOST`` or ``CNT_EPOCH`` moves, and ``o_preq_valid`` rises if the request is due
     - c + 4
   * - ``o_link_valid`` pulses and the ``PDELAY_*`` exchange registers change
     - c + 9
   * - ``CNT_SAMPLE`` moves, and ``o_preq_valid`` rises if the request is due
     - c + 10
   * - ``CNT_REQ_ABANDONED`` moves for an abandonment reported in cycle a
     - a + 4
   * - a Pdelay_Resp or Follow_Up that reaches the engine in cycle m is decided
     - m + 2
   * - the counter of that descriptor moves
     - m + 4
   * - ``CNT_REQ_SENT`` moves for a t1 report in cycle m
     - m + 2

The request outstanding bit of ``o_pd_sts`` is set from the cycle after the take to the close cycle. For example,
with L = -16 and a restart in cycle 100, the first request is asked in cycle 103 and taken there, the due time in
cycle 4,197 closes it, and a complete exchange gives its sample in cycle 4,206 and asks the next request in cycle
4,207.

We do not measure the neighbour rate ratio. The turnaround t3 - t2 is timed by the peer's clock, so a rate
difference r between the peer and us puts r x (t3 - t2) / 2 into the sample, 0.5 ns for a 10 us turnaround and
100 ppm.

Responder
---------

In peer-to-peer mode the responder answers the Pdelay_Req of a neighbour. The first check that matches decides:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - check
     - outcome
   * - domainNumber is not ours
     - ``CNT_DOMAIN``, discarded
   * - sourcePortIdentity is our own
     - ``CNT_RQ_LOOP``, ignored
   * - the SOF time is marked invalid
     - ``CNT_RQ_SOF_BAD``, not answered
   * - two requests are already waiting
     - ``CNT_RQ_FULL``, discarded
   * - otherwise
     - taken, ``CNT_RQ_ANSWER``

A taken request keeps its sequenceId, sourcePortIdentity, correctionField and t2, its SOF time with subns and step
epoch. The oldest waiting request is answered first with a Pdelay_Resp, whose requestReceiptTimestamp is t2's
seconds and ns, whose requestingPortIdentity is the request's sourcePortIdentity, whose twoStepFlag is set and
whose correctionField is 0. When the transmitter reports the Pdelay_Resp's egress time t3, ``CNT_RESP_SENT`` counts,
and a Pdelay_Resp_Follow_Up is asked for with the same sequenceId and requestingPortIdentity, the
responseOriginTimestamp t3's seconds and ns, and the correctionField

   request's correctionField + t3 subns - t2 subns

in 64-bit two's complement. With a Pdelay_Resp correction of 0, a peer that adds both corrections (1588) and one
that takes the Follow_Up's less the Pdelay_Resp's (802.1AS) see the same exact turnaround.

A Pdelay_Resp that the transmitter abandons, or whose t3 is in another step epoch than t2, gets no Follow_Up and
counts ``CNT_NO_FUP``, so the peer times out rather than taking a wrong turnaround. The Follow_Up's report counts
``CNT_FUP_SENT``, or ``CNT_FUP_ABANDONED`` when it was abandoned. Either ends the request, and only then is the next
waiting request answered. A request therefore waits from the cycle it is taken until its answer ends, and at most two
wait.

The responder keeps the waiting requests in two slots and works on one answer at a time. A request counts in
``o_waiting`` from the cycle after its descriptor through the cycle of the report that ends its answer. The full
check uses the count of the descriptor's own cycle, so a request whose answer ends in that cycle does not make room
for it. The Pdelay_Resp is asked for two cycles after its request is taken, or two cycles after the report that
ended the answer before it, whichever is later. The Follow_Up is asked for three cycles after the report of t3,
because the correction is added in two 32-bit halves. For example, a Pdelay_Req in cycle 0 with nothing waiting
raises ``o_resp_valid`` in cycle 2, and an ok report of t3 in cycle 40 raises ``o_fup_valid`` in cycle 43. Each
pulse on ``o_cnt_pulse`` comes in the cycle after its event, and the counter moves in the cycle after that. So the
responder's counters (``CNT_RQ_*``, and ``CNT_DOMAIN`` for a Pdelay_Req) of a descriptor that reaches the engine in
cycle m move in cycle m + 2.

The responder recognises a report by its kind alone, because the transmitter holds one frame at a time. A report of
kind ``TX_PDELAY_RESP`` is taken only while a Pdelay_Resp of ours is out, and one of kind ``TX_PDELAY_FUP`` only
while a Follow_Up of ours is out. Every other report is ignored, which includes those of our own Pdelay_Req.

A clear (``i_clear``) empties both slots at the end of its cycle, and a descriptor, a take or a report in that cycle
is ignored. A frame that the transmitter takes in the clear cycle therefore counts as taken before the clear, so its
report is ignored and it never gets a Follow_Up. A pending ``o_resp_valid`` or ``o_fup_valid`` falls in the cycle
after a clear even though it was not taken, which is the only case in which a valid falls without its ready. The
pulse of an event in the cycle before a clear still comes, in the clear cycle. A hard reset empties the slots in
the same way. A valid can still be high in the first cycle of a reset, and the transmitter, held in reset too, does
not take it.

Transmitter order
-----------------

The transmitter sends one frame at a time and takes the next request only after it has reported the frame it holds.
Waiting requests are taken in this order: the Pdelay_Resp_Follow_Up, then our own Pdelay_Req, then the
Pdelay_Resp. Our own request comes at most once per interval, so it cannot starve the answers, while a flood of
Pdelay_Req from the link can never starve our own request. A Follow_Up carries the identity, addresses, VLAN tag and
domain that the transmitter copied for its Pdelay_Resp, so a register write between the two frames changes neither.

Servo
-----

In peer-to-peer mode each released link delay sample enters the servo's delay filter on its own, and each Sync
measurement gives offset = ms - filtered link delay. Until the first sample the servo waits in its delay state. The
servo's section gives the filter and the counters.

Where two events meet
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - events
     - outcome
   * - a Pdelay_Req arrives while two requests wait
     - ``CNT_RQ_FULL``, not answered
   * - a Pdelay_Resp or Follow_Up reaches the engine in the cycle its request times out or is next due
     - the request closes first, and the descriptor is stale
   * - a Pdelay_Resp for our request arrives before the transmitter has reported t1
     - it is taken, and the sample is formed once t1 is known
   * - a PTP restart in mid-exchange, on either side
     - the outstanding request and the waiting requests are forgotten uncounted, the timer starts over, and a frame
       the transmitter already holds is still sent, with its report ignored. A descriptor in the cycle after the
       restart is handled in the new mode.
   * - a hard reset in mid-exchange
     - as a restart, and the register and the mode in force return to end-to-end
   * - a phase step or set between t1 and t4
     - ``CNT_EPOCH`` at the close, no sample
   * - a phase step or set between t2 and t3 of an answer
     - ``CNT_NO_FUP``, no Follow_Up
   * - a ``DELAY_MECH`` write while exchanges are outstanding
     - no effect until the next restart
   * - a ``CLOCK_ID`` or ``PORT_NUMBER`` write between our request and its response
     - the response is compared with the identity stored at the request
   * - a ``CLOCK_ID`` or ``PORT_NUMBER`` write between a Pdelay_Resp and its Follow_Up
     - the Follow_Up carries the Pdelay_Resp's identity

Counters and events
-------------------

Every counter is 32 bits and wraps. The requester's and the responder's counts are added, so ``CNT_DOMAIN`` can
move by two in one cycle. The discard interrupt (``IRQ_STATUS`` bit 16) is set when ``CNT_DOMAIN``, ``CNT_STALE``,
``CNT_DUPLICATE``, ``CNT_MULTI``, ``CNT_REQ_PORT``, ``CNT_FUP_NO_RESP``, ``CNT_EPOCH``, ``CNT_SOF_BAD``,
``CNT_LOST``, ``CNT_REQ_ABANDONED``, ``CNT_RQ_FULL``, ``CNT_RQ_SOF_BAD``, ``CNT_RQ_LOOP``, ``CNT_NO_FUP``,
``CNT_FUP_ABANDONED``, ``CNT_E2E_IGNORED`` or ``CNT_P2P_DELAY_RESP`` moves, and the sample interrupt (bit 17) with
``CNT_SAMPLE``.

Ports
-----

The engine gains these ports. The Delay_Req ports stay as they are, and ``i_dreq_busy`` is high while the
transmitter holds a frame of any kind.

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - port
     - direction
     - meaning
   * - ``i_pd_cfg``
     - in
     - ``pdelay_cfg_t``: ``DELAY_MECH``, ``PDELAY_INTERVAL`` and ``PDELAY_TIMEOUT``
   * - ``o_pd_sts``
     - out
     - ``pdelay_sts_t``: mode in force, request outstanding, sample seen, requests waiting, last exchange,
       counters and event pulses
   * - ``o_p2p``
     - out
     - the mode in force, registered
   * - ``o_link_valid``, ``o_link``
     - out
     - one-cycle pulse per released sample (``link_sample_t``: the sample and its sequenceId)
   * - ``o_preq_valid``, ``i_preq_ready``
     - out, in
     - our own Pdelay_Req, valid held until ready, ready a one-cycle pulse in the cycle the request is taken
   * - ``o_resp_valid``, ``o_resp``, ``i_resp_ready``
     - out, out, in
     - a Pdelay_Resp (``tx_answer_t``: sequenceId, requestingPortIdentity, body time, correction), same handshake
   * - ``o_fup_valid``, ``o_fup``, ``i_fup_ready``
     - out, out, in
     - a Pdelay_Resp_Follow_Up, same handshake
   * - ``i_pd_sent_valid``, ``i_pd_sent_kind``, ``i_pd_sent_seq``
     - in
     - pulse in the cycle after a peer delay request is taken, with its kind (``tx_kind_e``) and sequenceId
   * - ``i_pd_done_valid``, ``i_pd_done``
     - in
     - pulse with a peer delay frame's outcome (``tx_done_t``: kind, sequenceId, egress time and epoch, ok)

Inside the engine the responder has this interface, which the wrapper drives.

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - port
     - direction
     - meaning
   * - ``i_clear``
     - in
     - a restart, or end-to-end mode in force: empties the waiting requests
   * - ``i_domain``, ``i_own_port``
     - in
     - our domain and port identity
   * - ``i_req_valid``, ``i_req``
     - in
     - one Pdelay_Req descriptor (``ptp_msg_t``) per pulse, at least four cycles apart, in peer-to-peer mode only
   * - ``o_resp_valid``, ``o_resp``, ``i_resp_ready``, ``o_fup_valid``, ``o_fup``, ``i_fup_ready``
     - out, in
     - the answers, as at the engine's ports. Both valids are registered and never high together.
   * - ``i_done_valid``, ``i_done``
     - in
     - every peer delay outcome. The responder takes only those of the frame it has had taken.
   * - ``o_waiting``
     - out
     - requests waiting, 0 to 2
   * - ``o_cnt_pulse``
     - out
     - one-cycle increments of its own counters: ``CNT_DOMAIN`` for a Pdelay_Req, the ``CNT_RQ_*`` counters,
       ``CNT_RESP_SENT``, ``CNT_FUP_SENT``, ``CNT_NO_FUP`` and ``CNT_FUP_ABANDONED``

Registers
---------

The peer delay group sits at 0xC00 to 0xCFF in the register block, and offsets not listed read as zero and ignore
writes. The three settings reach the engine on ``pdelay_cfg_t`` (``mech``, ``log_interval``, ``timeout``) in the
cycle in which the write's ``BVALID`` rises, with the timing of the register block's section, and the engine acts on
them as described above. Every other word is read only, and its value is the unit status in the read's decode cycle.
The counters are 32 bits wide and wrap.

The engine changes every word of one exchange in the same cycle, but software reads them one at a time, so they are
read through a latch. A read of ``PDELAY_LAST_SEQ`` returns the live sequenceId and, in the same cycle, copies the
whole exchange: the link delay, t1 to t4, the correction and the responder. The words marked latched below return
that copy until the next read of ``PDELAY_LAST_SEQ``, however many samples are released in between, so they always
belong to the exchange whose sequenceId was read. For example, software that wants only the link delay reads
``PDELAY_LAST_SEQ``, ``PDELAY_LINK_LO`` and ``PDELAY_LINK_HI`` in that order, and it learns from the sequenceId
whether the sample is new. A latched word read before any ``PDELAY_LAST_SEQ`` read since reset returns 0.

Two interrupt bits of the global group belong to the mechanism. ``IRQ_STATUS`` bit 16 (``PDELAY_DISCARD``) is set
by ``pdelay_sts.evt_discard`` and bit 17 (``PDELAY_SAMPLE``) by ``pdelay_sts.evt_sample``, with enables in the same
bits of ``IRQ_ENABLE``. The map version (``VERSION``) is 0x00010100 from this group on.

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 8 48

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0xC00
     - ``DELAY_MECH``
     - RW
     - 0
     - bit 0: 0 end-to-end, 1 peer-to-peer, in force from the next PTP restart
   * - 0xC04
     - ``DELAY_MECH_CUR``
     - RO
     - 0
     - bit 0: the mechanism in force (``pdelay_sts.mech_cur``)
   * - 0xC08
     - ``PDELAY_INTERVAL``
     - RW
     - 0
     - bits 7:0, L as a signed byte: a request every 2^(28+L) cycles, k = 28 + L limited to
       0..32. Bits 31:8 read as zero, so L = -16 reads 0xF0
   * - 0xC0C
     - ``PDELAY_TIMEOUT``
     - RW
     - 0
     - cycles from the take of a request to its close, 0 for none
   * - 0xC10
     - ``PDELAY_STATUS``
     - RO
     - 0
     - bit 0 request outstanding, bit 1 a sample released since the last restart or ``ENABLE`` low, bits 5:4
       requests waiting in the responder
   * - 0xC14
     - ``PDELAY_LAST_SEQ``
     - RO
     - 0
     - bits 15:0, sequenceId of the last released exchange, read live. The read latches every
       exchange word below
   * - 0xC18, 0xC1C
     - ``PDELAY_LINK_LO``, ``_HI``
     - RO
     - 0
     - the last released sample, interval bits 31:0 and 63:32 (latched)
   * - 0xC20 to 0xC2C
     - ``PDELAY_T1_NS``, ``_SEC_LO``, ``_SEC_HI``, ``_SUBNS``
     - RO
     - 0
     - t1 of the last released exchange: ns, seconds 31:0, seconds 47:32 in bits 15:0, subns in
       bits 15:0 (latched)
   * - 0xC30, 0xC40, 0xC50
     - ``PDELAY_T2_*``, ``PDELAY_T3_*``, ``PDELAY_T4_*``
     - RO
     - 0
     - t2, t3 and t4, four words each in the same order (latched)
   * - 0xC60, 0xC64
     - ``PDELAY_CORR_LO``, ``_HI``
     - RO
     - 0
     - c1 + c2 of the last released exchange, interval (latched)
   * - 0xC68, 0xC6C, 0xC70
     - ``PDELAY_RESP_CLOCK_LO``, ``_HI``, ``PDELAY_RESP_PORT``
     - RO
     - 0
     - the responder's clockIdentity bits 31:0 and 63:32, and portNumber in bits 15:0
       (latched)
   * - 0xC80 + 4 i
     - counters
     - RO
     - 0
     - i = 0 ``CNT_REQ_SENT``, 1 ``CNT_REQ_ABANDONED``, 2 ``CNT_RESP``, 3 ``CNT_FUP``, 4 ``CNT_SAMPLE``, 5
       ``CNT_LOST``, 6 ``CNT_STALE``, 7 ``CNT_DUPLICATE``, 8 ``CNT_MULTI``, 9 ``CNT_REQ_PORT``, 10
       ``CNT_DOMAIN``, 11 ``CNT_FUP_NO_RESP``, 12 ``CNT_EPOCH``, 13 ``CNT_SOF_BAD``, 14 ``CNT_RQ_ANSWER``, 15
       ``CNT_RQ_FULL``, 16 ``CNT_RQ_SOF_BAD``, 17 ``CNT_RQ_LOOP``, 18 ``CNT_RESP_SENT``, 19 ``CNT_FUP_SENT``, 20
       ``CNT_NO_FUP``, 21 ``CNT_FUP_ABANDONED``, 22 ``CNT_E2E_IGNORED``, 23 ``CNT_P2P_DELAY_RESP``
   * - 0xCE0 to 0xCEC
     - ``TSTX_CNT_PD_REQ_FRAMES``, ``_RESP_FRAMES``, ``_FUP_FRAMES``, ``TSTX_CNT_PD_ABANDONED``
     - RO
     - 0
     - the transmitter's Pdelay_Req, Pdelay_Resp and Follow_Up frames sent, and peer delay frames abandoned
   * - 0xCF0
     - ``TSTX_NEXT_PD_SEQ``
     - RO
     - 0
     - bits 15:0, the sequenceId of our next Pdelay_Req
   * - 0xCF4, 0xCF8
     - ``SERVO_CNT_LINK``, ``SERVO_CNT_LINK_DROP``
     - RO
     - 0
     - link delay samples the servo took into its filter, and samples it did not take

In the C header every name of the group carries the prefix ``LH_PDELAY_``, and the names that begin with
``PDELAY_`` drop it: ``LH_PDELAY_DELAY_MECH``, ``LH_PDELAY_INTERVAL``, ``LH_PDELAY_T1_NS``,
``LH_PDELAY_CNT_REQ_SENT``, ``LH_PDELAY_TSTX_CNT_PD_REQ_FRAMES``. ``LH_PDELAY_CNT(i)`` gives the offset of counter
i.
