PTP engine (lh_ptp_engine)
==========================

``lh_ptp_engine`` is the slave. It takes the message descriptors of the timing port from the parser,
keeps one master, pairs Sync with Follow_Up and Delay_Req with Delay_Resp, and hands one measurement per Sync to
the servo. It also decides when a Delay_Req is due and asks the transmitter for it. In peer-to-peer mode it sends no
Delay_Req, and its peer delay unit (``lh_ptp_pdelay``) measures the link instead and answers the neighbour's
requests, as the section Peer delay describes.

Inside, a descriptor first goes into a two-entry queue. A decision unit takes one descriptor at a time, compares
it with the engine's state in one cycle (domain, master, sequence history, pending Sync, outstanding request) and
decides its outcome in the next, so it handles one descriptor every two cycles. Descriptors arrive at most once
every four cycles, so the queue holds at most one waiting descriptor and never overflows at line rate. An accepted
descriptor that completes a time starts one operation in an arithmetic pipeline, which adds the corrections, forms
t1 or t4, takes the difference with t2 or t3 and builds the measurement. The pipeline takes an operation in any
cycle, never stalls and keeps its order, so the decision unit never waits for it. A separate scheduler holds the
Delay_Req timer, the pseudo-random delay and the state of the outstanding request. Peer delay descriptors bypass
the queue and go straight to the peer delay unit.

Ports
-----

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
     - time bus (``tod_bus_t``). Only ``epoch`` is used, from a registered copy.
   * - ``i_cfg``
     - in
     - configuration (``engine_cfg_t``). ``restart`` is a one-cycle pulse, the rest are levels.
   * - ``i_own_port``
     - in
     - our port identity (clockIdentity in bits 79:16, portNumber in 15:0), the transmitter's ``CLOCK_ID`` and
       ``PORT_NUMBER`` registers
   * - ``i_pd_cfg``
     - in
     - peer delay configuration (``pdelay_cfg_t``: mechanism, interval and timeout), levels
   * - ``i_msg_valid``, ``i_msg``
     - in
     - one parsed message (``ptp_msg_t``) per pulse, with no ready. Only Sync, Follow_Up, Delay_Resp,
       Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up, and pulses at least four cycles apart, as the parser
       sends them.
   * - ``o_dreq_req``
     - out
     - one-cycle request for a Delay_Req, only in a cycle where ``i_dreq_busy`` is low
   * - ``i_dreq_busy``
     - in
     - the transmitter holds a frame of any kind whose outcome it has not yet reported
   * - ``i_dreq_sent_valid``, ``i_dreq_sent_seq``
     - in
     - sequenceId of the Delay_Req just requested
   * - ``i_dreq_done_valid``, ``i_dreq_done``
     - in
     - outcome of a Delay_Req (``dreq_done_t``): t3 and its epoch, or ``ok`` = 0 when it was abandoned
   * - ``o_meas_valid``, ``o_meas``
     - out
     - one measurement (``ptp_meas_t``) per pulse, registered
   * - ``o_sts``
     - out
     - status, counters, last measurement and event pulses (``engine_sts_t``)
   * - ``o_p2p``
     - out
     - the delay mechanism in force, 1 for peer-to-peer, registered
   * - ``o_preq_valid``, ``i_preq_ready``, ``o_resp_valid``, ``o_resp``, ``i_resp_ready``, ``o_fup_valid``,
       ``o_fup``, ``i_fup_ready``, ``i_pd_sent_valid``, ``i_pd_sent_kind``, ``i_pd_sent_seq``,
       ``i_pd_done_valid``, ``i_pd_done``
     - out, in
     - the peer delay requests to the transmitter and its reports, as the section Peer delay gives them
   * - ``o_link_valid``, ``o_link``
     - out
     - one link delay sample (``link_sample_t``) per pulse, registered
   * - ``o_pd_sts``
     - out
     - peer delay status, counters, last exchange and event pulses (``pdelay_sts_t``)

``o_dreq_req`` and ``o_preq_valid`` are the only outputs that are not registered. ``o_dreq_req`` is the
registered "request due" bit gated by ``i_dreq_busy`` and by the clear described below, and ``o_preq_valid`` is the
requester's registered state gated by the reset and the clear.

Configuration
-------------

.. list-table:: engine_cfg_t
   :header-rows: 1
   :widths: 20 12 68

   * - field
     - width
     - meaning
   * - ``enable``
     - 1
     - while 0 the engine is held cleared (see Restart): it takes no message, requests nothing and ignores the
       transmitter's reports. Counters keep their values.
   * - ``restart``
     - 1
     - PTP restart pulse
   * - ``domain``
     - 8
     - domainNumber that we accept
   * - ``learn``
     - 1
     - 1: the master is learned from the first Sync after a restart. 0: the master is ``master_port``.
   * - ``master_port``
     - 80
     - programmed master port identity
   * - ``dreq_every``
     - 8
     - N, one Delay_Req after every Nth accepted Sync. 0 stops Delay_Reqs.
   * - ``dreq_timeout``
     - 32
     - cycles from a request until it is counted lost. 0 disables the timeout.
   * - ``dreq_seed``
     - 32
     - value loaded into the delay LFSR at a restart (0 loads the reset seed 0x1F2E3D4C)

The master in use is ``master_port`` when ``learn`` is 0, and the learned identity when ``learn`` is 1. The master
is known when ``learn`` is 0, or when ``learn`` is 1 and an identity has been learned since the last restart.

Message handling
----------------

The parser passes on Sync (0), Follow_Up (8), Delay_Resp (9), Pdelay_Req (2), Pdelay_Resp (3) and
Pdelay_Resp_Follow_Up (0xA). The three peer delay types go to the peer delay unit in both modes, which counts them
in ``CNT_E2E_IGNORED`` in end-to-end mode. In peer-to-peer mode a Delay_Resp is counted in ``CNT_P2P_DELAY_RESP``
and goes no further, so it moves no counter of this section. Everything else goes through the queue, and the rules
below apply to it. The engine has no counter for another type or for a descriptor that finds the queue full, since
neither can come from the parser, and assertions at the input check both. For each type the rules below are tried in order, and the first that matches decides the
outcome. "Last accepted" is the sequenceId of the last message of the same type that was accepted since the restart,
and it has a valid bit. With diff = (sequenceId - last accepted) mod 2^16, a message is a duplicate when diff is 0 and
stale when diff is 0x8000 or more. Without a valid last accepted value neither test matches.

.. list-table:: Sync
   :header-rows: 1
   :widths: 6 46 48

   * - step
     - condition
     - outcome
   * - 1
     - domainNumber differs from ``domain``
     - counted in ``DOMAIN``
   * - 2
     - the master is known and sourcePortIdentity differs from it
     - counted in ``MASTER``. When ``learn`` is 1 and nothing is learned yet, the Sync's sourcePortIdentity is
       learned here, and the Sync goes on to step 3.
   * - 3
     - ``sof_ok`` is 0
     - counted in ``SOF_BAD``
   * - 4, 5
     - duplicate, stale
     - counted in ``DUPLICATE``, ``STALE``
   * - 6
     - accepted
     - counted in ``SYNC``. Last accepted Sync becomes this sequenceId. A pending two-step Sync is dropped and
       counted in ``SYNC_NO_FUP``. The Sync counts towards the Delay_Req schedule.

An accepted Sync with twoStepFlag (``flags`` bit 9) set becomes the pending Sync. It keeps its sequenceId,
sourcePortIdentity, correctionField, logMessageInterval, SOF time (t2) and SOF epoch. An accepted one-step Sync
completes t1 at once: t1 = originTimestamp + correctionField.

.. list-table:: Follow_Up
   :header-rows: 1
   :widths: 6 46 48

   * - step
     - condition
     - outcome
   * - 1
     - domainNumber differs from ``domain``
     - counted in ``DOMAIN``
   * - 2
     - the master is not known, or sourcePortIdentity differs from it
     - counted in ``MASTER``
   * - 3, 4
     - duplicate, stale
     - counted in ``DUPLICATE``, ``STALE``
   * - 5
     - no pending Sync, or its sequenceId or sourcePortIdentity differs
     - counted in ``FUP_NO_SYNC``. The pending Sync stays.
   * - 6
     - accepted
     - counted in ``FOLLOW_UP``. Last accepted Follow_Up becomes this sequenceId. The pending Sync is used and
       cleared, and t1 = preciseOriginTimestamp + Sync correctionField + Follow_Up correctionField.

.. list-table:: Delay_Resp
   :header-rows: 1
   :widths: 6 46 48

   * - step
     - condition
     - outcome
   * - 1
     - domainNumber differs from ``domain``
     - counted in ``DOMAIN``
   * - 2
     - the master is not known, or sourcePortIdentity differs from it
     - counted in ``MASTER``
   * - 3
     - requestingPortIdentity differs from the request's port identity (see Delay_Req schedule)
     - counted in ``RESP_PORT``
   * - 4, 5
     - duplicate, stale
     - counted in ``DUPLICATE``, ``STALE``
   * - 6
     - the outstanding request is not in state TIMED (below), or sequenceId differs from the one the
       transmitter reported for it
     - counted in ``RESP_UNKNOWN``. This covers a response to an expired, abandoned or never-made request, and
       one that arrives before the request's t3 was reported.
   * - 7
     - accepted
     - counted in ``DELAY_RESP``. Last accepted Delay_Resp becomes this sequenceId. The request is complete, and
       t4 = receiveTimestamp - correctionField.

When a t1 is complete (at an accepted one-step Sync or Follow_Up), the t2 epoch (the Sync's ``sof_epoch``) is
compared with the bus epoch in that cycle. If they differ, a step happened between the Sync's arrival and now, so
the measurement is discarded and counted in ``EPOCH_SYNC``. The Sync and Follow_Up stay accepted. The bus epoch of
the decision cycle is the engine's registered copy, so a step that first shows on ``i_tod`` in that cycle is seen
from the next one.

Times
-----

Bodies carry 48-bit seconds and 32-bit ns, and subns is taken as 0. Corrections are added as intervals. The
arithmetic pipeline does, in order:

#. the sum of the corrections in use (for t4 the negated Delay_Resp correction), 64 bits in two 32-bit halves.
   A signed overflow of the sum is a range error.
#. t1 = body + sum, or t4 = receiveTimestamp + sum, with ``lh_ts_add``. Its error (a correction of one second or
   more, or a time before zero) is a range error.
#. ms = t2 - t1, or sm = t4 - t3, with the result and error of ``lh_ts_sub``. For ms, an error means the seconds of
   t2 and t1 differ by more than one, and the measurement becomes coarse. For sm it is a range error.

A range error discards the measurement or the delay exchange, counted in ``RANGE``.

The engine does not instantiate ``lh_ts_sub`` for the last step, because the shared module subtracts subns and ns
in one cycle, which synthesis builds as a single 48-bit ripple with almost no slack at 3 ns. The engine selects the
operands and subtracts the subns in one cycle, takes the ns difference with the registered borrow in the next, and
folds in the seconds relation in the third. The coarse difference reuses the same ns difference.

A coarse measurement carries t2 - t1 normalized as ``coarse_sec`` (signed, the seconds difference modulo
2^48), ``coarse_ns`` (0 to 10^9 - 1) and ``coarse_subns``, so the value is ``coarse_sec`` s + ``coarse_ns`` ns +
``coarse_subns`` x 2^-16 ns. For example t2 = 100 s 0 ns and t1 = 50 s 250,000,000 ns 0x8000 give 49 s
749,999,999 ns 0x8000, and t2 = 5 s and t1 = 10 s 1 ns give -6 s 999,999,999 ns 0.

Measurements
------------

Every t1 that completes without a discard gives exactly one pulse on ``o_meas_valid``.

.. list-table:: ptp_meas_t as sent
   :header-rows: 1
   :widths: 20 40 40

   * - field
     - normal
     - coarse
   * - ``coarse``
     - 0
     - 1
   * - ``ms``
     - t2 - t1
     - 0
   * - ``sm``, ``sm_fresh``, ``sm_seq_id``
     - see below
     - 0, 0, 0
   * - ``seq_id``, ``log_interval``
     - the Sync's
     - the Sync's
   * - ``epoch``
     - the t2 epoch
     - the t2 epoch
   * - ``coarse_sec``, ``coarse_ns``, ``coarse_subns``
     - 0
     - t2 - t1 normalized

An accepted Delay_Resp whose sm has no range error becomes the pending exchange, with sm, t3, t4, the t3 epoch and
its trigger sequenceId (the last accepted Sync's sequenceId in the cycle the Delay_Req was requested). A newer
exchange replaces a pending one. At the next normal measurement:

* if the exchange's t3 epoch equals the measurement's t2 epoch, the measurement carries its sm and trigger
  sequenceId with ``sm_fresh`` = 1, and the exchange becomes the current one;
* otherwise the exchange is dropped and counted in ``EPOCH_DELAY``, and the measurement carries the current one
  with ``sm_fresh`` = 0.

In both cases the pending exchange is then gone. A measurement without a pending exchange carries the current
exchange's sm and trigger sequenceId with ``sm_fresh`` = 0, or zeros when there has been none since the restart. A
coarse measurement leaves the pending exchange in place.

Each measurement also updates the last-measurement status in the same cycle as ``o_meas_valid``: t1, t2, the t3
and t4 of the exchange whose sm it carries (zero for coarse or none), ms, sm and the other fields as sent. The
register block reads this group atomically.

Delay_Req schedule
------------------

In peer-to-peer mode the schedule is held as if ``dreq_every`` were 0, so no Delay_Req is ever due. The engine
counts accepted Syncs. At the Nth (``dreq_every``) it starts over and, unless the timer is already
armed, arms it with a delay of ``lfsr & mask`` cycles and steps the LFSR once. The mask is 2^k - 1 with k = 28 + L,
where L is that Sync's logMessageInterval, and k is limited to 0..32. Because 2^28 cycles at 3 ns are 0.805 s, this
is the largest power-of-two number of cycles that does not exceed the Sync interval of 2^L s. For example, L = -4
gives k = 24 and a delay of 0 to 16,777,215 cycles (up to 50.3 ms of the 62.5 ms interval).

The LFSR is 32 bits, Galois form, shifting right: with b = bit 0, the next state is ``(lfsr >> 1) ^ (b ?
0x80200003 : 0)`` (the polynomial x^32 + x^22 + x^2 + x + 1). Reset loads 0x1F2E3D4C. A restart loads
``dreq_seed``, or 0x1F2E3D4C when it is 0. For example, the first two delays at k = 12 after reset are 0xD4C and
0xEA6 (the LFSR state after one step is 0x0F971EA6).

When the timer runs out, the next request is due:

#. if a request is outstanding and is neither completed nor abandoned in that cycle, it is counted lost in
   ``DREQ_LOST`` and ``evt_dreq_lost`` pulses;
#. the due bit is set, and ``o_dreq_req`` pulses in the first cycle after that with ``i_dreq_busy`` low. The due
   bit stays set while the transmitter is busy, for example with the request that just expired.

A request pulse is counted in ``DREQ``. It records the last accepted Sync's sequenceId as the trigger and starts
the request in state ASKED.

The request pulse also stores ``i_own_port`` of its own cycle as the request's port identity. That is the cycle in
which the transmitter copies its frame registers, so the stored identity is the one the Delay_Req carries.
Step 3 of the Delay_Resp rules compares with the stored identity while the request state in the compare cycle is
ASKED, SENT or TIMED, and with ``i_own_port`` of the compare cycle while it is IDLE. A write of ``CLOCK_ID`` or
``PORT_NUMBER`` while a request is outstanding therefore changes nothing for that request. Its response is still
taken, and a response that carries the new identity is counted in ``RESP_PORT``. The new identity is stored with
the next request. A write while no request is outstanding applies to the next compare and the next request. For
example, with a request pulse in cycle q and a new ``PORT_NUMBER`` reaching ``i_own_port`` in cycle q + 1, the
Delay_Req and the stored identity both hold the old portNumber, and only a response to the old one is taken. When
the new value reaches ``i_own_port`` in cycle q itself, both hold the new one.

.. list-table:: Outstanding request
   :header-rows: 1
   :widths: 14 86

   * - state
     - leaves on
   * - IDLE
     - a request pulse, to ASKED
   * - ASKED
     - ``i_dreq_sent_valid``, to SENT with that sequenceId
   * - SENT
     - ``i_dreq_done_valid`` with the same sequenceId: ``ok`` = 1 to TIMED with t3 and its epoch, ``ok`` = 0 to
       IDLE, counted in ``DREQ_ABANDONED`` with ``evt_dreq_lost``
   * - TIMED
     - an accepted Delay_Resp, to IDLE

In every state other than IDLE, the next due time and the timeout both end the request as lost. Transmitter
reports that do not match the outstanding request in its state are ignored.

The timeout works on the age of the request, which is c - q in cycle c for a request pulse in cycle q. The age
stops at 2^32 - 1 instead of wrapping. The request is lost in the first cycle in which ``dreq_timeout`` (as it
reaches ``i_cfg`` in that cycle) is not 0 and the age is equal to it or greater. With T held constant, a request
in cycle q is lost in cycle q + T. When T is lowered to a value at or below the age of the outstanding request, the
request is lost in the first cycle in which the new value reaches ``i_cfg``. For a write of ``DREQ_TIMEOUT`` whose
later handshake is in cycle h, that is cycle h + 2, the cycle in which ``BVALID`` rises, and the ``DREQ_LOST``
counter in ``o_sts`` moves in cycle h + 4. For example, a request made in cycle 100 with T = 0 and a write that
lowers T to 20 reaching ``i_cfg`` in cycle 150 is lost in cycle 150. A new value above the age ends the request
when its age reaches that value.

Where two events meet
---------------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - events in one cycle
     - outcome
   * - Delay_Resp accepted and the next request due (or the timeout)
     - the response completes the request, nothing is lost, and the new request is due
   * - ``i_dreq_done_valid`` with ``ok`` = 0 and the due time or timeout
     - counted once, as abandoned
   * - ``i_dreq_done_valid`` with ``ok`` = 1 and the due time or timeout
     - counted lost, t3 unused
   * - Delay_Resp decided and ``i_dreq_done_valid`` for its request
     - the decision sees state SENT, so the response is counted in ``RESP_UNKNOWN``, and the request goes to
       TIMED and waits for another response or its end
   * - Follow_Up after a newer Sync (Sync n pending, Sync n + 1 accepted, then Follow_Up n)
     - Sync n counted in ``SYNC_NO_FUP`` when n + 1 is accepted. Follow_Up n counted in ``FUP_NO_SYNC``, and Sync
       n + 1 stays pending.
   * - Sync n + 1 while Sync n is pending and the epoch changes in between
     - Sync n counted in ``SYNC_NO_FUP``. Sync n + 1 pends with its own epoch.
   * - Follow_Up accepted in a cycle whose bus epoch differs from the Sync's
     - counted in ``EPOCH_SYNC``, no measurement, both messages accepted
   * - the Nth Sync while the timer is armed, including the cycle in which it runs out
     - the Sync counter starts over, the timer keeps its time, and no LFSR step is taken
   * - due time while the due bit is already set
     - nothing more
   * - due time in the cycle of a request pulse
     - absorbed by that request, so the due bit ends clear
   * - Delay_Resp compared in the cycle of a request pulse
     - compared with ``i_own_port`` of that cycle, the identity that the request stores. The response is decided
       in the next cycle against the new request in state ASKED, so it is not accepted.
   * - restart (or ``enable`` 0) and anything
     - the clear wins, and nothing else of that cycle takes effect except counting by the register block

Restart and enable
------------------

The delay mechanism in force is loaded from ``i_pd_cfg.mech`` by the restart pulse alone, at the end of the restart
cycle, and ``o_p2p`` shows it from the next cycle. Reset sets it to end-to-end. ``enable`` low leaves it as it is.
Because a restart clears the exchanges of both mechanisms in the same cycle, no state of one mechanism carries over
into the other.

A restart pulse in cycle r, or ``enable`` low in cycle r, clears the engine at the end of cycle r: the learned
master, the pending Sync, the sequence history, the Sync count, the timer and due bit, the outstanding request
(not counted as lost), the pending and current exchange, the queue, the descriptor being decided and every
operation in the arithmetic pipeline. The LFSR is loaded from ``dreq_seed``. A descriptor with ``i_msg_valid`` in
cycle r or earlier that was not decided by cycle r - 1 is dropped without a count, and no measurement appears
after cycle r for it. A transmitter report in cycle r or later for a request made before r is ignored. The first
request after a restart waits for ``i_dreq_busy`` to fall. Counters and the last-measurement status keep their
values.

Reset clears the same state and zeroes the counters and the last-measurement status. The peer delay unit follows
the same restart, enable and reset rules, with its own counters and last exchange.

Timing
------

With ``i_msg_valid`` in cycle m and an empty queue, the descriptor is compared in cycle m + 2 and decided in
cycle m + 3, its counter moves in cycle m + 5, and its measurement, if any, is on ``o_meas`` in cycle m + 13. A
delay exchange completes in the arithmetic pipeline in the same number of cycles, so a measurement decided at
least one cycle after the Delay_Resp sees it. A Nth Sync decided in cycle d arms the timer for D cycles, and the request is due in cycle d + 1 + D,
which also is the cycle in which an outstanding request is counted lost. ``o_dreq_req`` can pulse from cycle
d + 2 + D.

Status and events
-----------------

``o_sts`` carries the master in use and whether it is known or learned, whether a Sync is pending, the request
state, the due and armed bits, whether an exchange is pending, the 20 counters (indices ``ECNT_*`` in
``lh_engine_pkg``, in the register order below), the last measurement, and two event pulses. ``evt_discard`` pulses
when any discard counter moves (``DOMAIN`` to ``RANGE`` in the table below), and ``evt_dreq_lost`` when
``DREQ_LOST`` or ``DREQ_ABANDONED`` moves.

Every status field comes from a flop. The master in use and the master-known bit are registered copies, so they
change in the same cycle as the learned identity and show a change of ``learn`` or ``master_port`` one cycle
after it reaches ``i_cfg``. The decisions use the configuration of their own compare cycle. The exchange pending
bit (``STATUS`` bit 9) is set in cycle m + 13 for an accepted Delay_Resp of cycle m (as in Timing) whose sm has no
range error, and cleared in the cycle in which the normal measurement that takes or drops the exchange is on
``o_meas``.

Registers
---------

The group sits at 0x0800. Access types are as in the register reference.

.. list-table::
   :header-rows: 1
   :widths: 10 22 12 12 44

   * - offset
     - name
     - access
     - reset
     - fields and meaning
   * - 0x800
     - ``CTRL``
     - RW, CMD
     - 0x2
     - bit 0 ``ENABLE``, bit 1 ``LEARN``, bit 8 ``RESTART`` (CMD)
   * - 0x804
     - ``DOMAIN``
     - RW
     - 0
     - bits 7:0 domainNumber
   * - 0x808
     - ``MASTER_CLOCK_LO``
     - GRP
     - 0
     - programmed master clockIdentity bits 31:0 (port identity bits 47:16)
   * - 0x80C
     - ``MASTER_CLOCK_HI``
     - GRP
     - 0
     - clockIdentity bits 63:32 (port identity bits 79:48)
   * - 0x810
     - ``MASTER_PORT``
     - GRP commit
     - 0
     - bits 15:0 portNumber
   * - 0x814
     - ``DREQ_EVERY``
     - RW
     - 1
     - bits 7:0 N
   * - 0x818
     - ``DREQ_TIMEOUT``
     - RW
     - 0
     - cycles, 0 = no timeout
   * - 0x81C
     - ``DREQ_SEED``
     - RW
     - 0x1F2E3D4C
     - LFSR seed, loaded at a restart
   * - 0x820
     - ``STATUS``
     - RO
     - 0
     - bit 0 master known, bit 1 master learned, bit 2 Sync pending, bits 5:4 request state (0 IDLE, 1 ASKED,
       2 SENT, 3 TIMED), bit 6 request outstanding, bit 7 request due, bit 8 timer armed, bit 9 exchange pending
   * - 0x824
     - ``MASTER_USE_CLOCK_LO``
     - RO
     - 0
     - master in use, clockIdentity bits 31:0. Reading it latches the next two words.
   * - 0x828
     - ``MASTER_USE_CLOCK_HI``
     - RO
     - 0
     - clockIdentity bits 63:32
   * - 0x82C
     - ``MASTER_USE_PORT``
     - RO
     - 0
     - bits 15:0 portNumber
   * - 0x840 + 4i
     - counters
     - RO
     - 0
     - i = 0 ``SYNC``, 1 ``FOLLOW_UP``, 2 ``DELAY_RESP``, 3 ``MEAS``, 4 ``COARSE``, 5 ``DREQ``, 6 ``DREQ_LOST``,
       7 ``DREQ_ABANDONED``, 8 ``DOMAIN``, 9 ``MASTER``, 10 ``DUPLICATE``, 11 ``STALE``, 12 ``SOF_BAD``,
       13 ``FUP_NO_SYNC``, 14 ``SYNC_NO_FUP``, 15 ``RESP_PORT``, 16 ``RESP_UNKNOWN``, 17 ``EPOCH_SYNC``,
       18 ``EPOCH_DELAY``, 19 ``RANGE``. ``MEAS`` counts every measurement sent, coarse ones included, and
       ``COARSE`` the coarse ones among them.
   * - 0x900
     - ``LAST_T1_NS``
     - RO
     - 0
     - t1 ns. Reading it latches the whole last-measurement group, 0x904 to 0x954.
   * - 0x904, 0x908, 0x90C
     - ``LAST_T1_SEC_LO``, ``_SEC_HI``, ``_SUBNS``
     - RO
     - 0
     - t1 seconds bits 31:0, seconds bits 47:32 in bits 15:0, subns in bits 15:0
   * - 0x910 to 0x91C
     - ``LAST_T2_*``
     - RO
     - 0
     - t2, same layout
   * - 0x920 to 0x92C
     - ``LAST_T3_*``
     - RO
     - 0
     - t3, same layout
   * - 0x930 to 0x93C
     - ``LAST_T4_*``
     - RO
     - 0
     - t4, same layout
   * - 0x940, 0x944
     - ``LAST_MS_LO``, ``_HI``
     - RO
     - 0
     - ms, bits 31:0 and 63:32
   * - 0x948, 0x94C
     - ``LAST_SM_LO``, ``_HI``
     - RO
     - 0
     - sm, bits 31:0 and 63:32
   * - 0x950
     - ``LAST_SEQ``
     - RO
     - 0
     - bits 15:0 seq_id, bits 31:16 sm_seq_id
   * - 0x954
     - ``LAST_INFO``
     - RO
     - 0
     - bit 0 coarse, bit 1 sm_fresh, bits 7:4 epoch, bits 15:8 log_interval

The programmed master identity reads back as committed. ``RESTART`` reads as zero and makes the one-cycle
``restart`` pulse in the cycle after the write.
