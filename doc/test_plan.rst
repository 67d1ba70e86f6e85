Test plan
=========

Every test is a cocotb test run by ``make test`` on the simulator at fixed seeds, from a random initial state of the
modules under test, with the assertions in the RTL enabled. A test fails on a wrong value, on a failed assertion and
on its cycle watchdog. Expected values come from the Python model in ``dv/model`` or, in a unit testbench, from that
unit's own model, both written from the specification.

We test at two levels. The hard units (the counter, the matcher, the record writer and the servo) and the smaller
ones each have a testbench of their own under ``dv/unit``, which checks every output cycle by cycle. The top-level
suites under ``dv/tests`` drive the block through its ports only, as the MACs, the feed handler, the memory, the
grandmaster and software would. The grandmaster model builds PTP frames as raw payloads under scapy's layers, and
every Delay_Req the block sends is decoded by tshark's PTP dissector in the suites that see it (``ts_tx``, ``ptp``,
``sync``, ``sync_var``, ``sync_reset``, ``system`` and ``system_steps``).

Invariants
----------

The three invariants of the block are checked in these places.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - Time never goes backward except on a commanded step or set.
     - The counter's own assertion, the counter testbench against its model every cycle, the stamp scoreboard of the
       top suite (per port, within one epoch), successive full-time register reads, and the system test, which
       watches the time bus in every cycle while the servo steers it.
   * - Each message gets exactly one stamp and at most one pairing record.
     - The top-level stamp scoreboard (one stamp per accepted event, 4 cycles later, in order), the matcher
       testbench's per-message record count, the record suite's comparison with the matcher model, and the system
       test.
   * - No record disappears without a counted loss record.
     - Every record-writer test, unit and top level, checks that records produced equal records delivered plus the
       drops reported in delivered loss records plus the lost counters, per source.

Cases
-----

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - a phase step while a Follow_Up is in flight
     - ``ptp:test_engine.test_phase_step_while_follow_up_in_flight``
   * - a negative slew across the nanosecond-to-second rollover
     - ``tod:test_lh_tod.test_negative_slew_across_rollover``, ``top:test_stamp.test_stamp_negative_slew_across_rollover``,
       ``top:test_stamp.test_stamp_phase_step_mid_traffic``
   * - sequence wrap with line B arriving after age-out
     - ``rec:test_match.test_wrap_with_b_after_age_out``, ``match:test_lh_ab_match.test_age_out_across_wrap``
   * - a Delay_Resp addressed to another port identity
     - ``ptp:test_engine.test_delay_resp_to_another_port``,
       ``ptp_engine:test_lh_ptp_engine.test_identity_write_between_request_and_response`` and
       ``ptp:test_engine.test_identity_write_between_request_and_response`` (the identity written between a request
       and its response)
   * - a full record ring in the same cycle as a histogram snapshot
     - ``rec_long:test_ring_snapshot.test_snapshot_around_fill`` (the snapshot request swept from three cycles before to
       three after the cycle in which the ring fills) and ``rec_long:test_ring_snapshot.test_cover_snapshot_in_fill_cycle``
       (the cover point of the exact coincidence), ``dma:test_lh_rec_dma.test_hist_while_stopped``
   * - real line skew: B trails A by 40 us (every message pairs) and by 50 us (late one-sided records, counted)
     - ``rec_long:test_line_skew.test_skew_40us_pairs``, ``rec_long:test_line_skew.test_skew_50us_late``
   * - histogram bins as programmed (edges, widths, underflow and overflow, bases at both ends of the 32-bit
       range) on both feeds, latency and skew samples apart, a dump held by a stopped ring with a waiting and two
       merged requests, ``ENABLE`` low, and the status and counters read while samples are counted
     - ``top:test_hist_top``, see the histograms section below
   * - the snapshot time in histogram dump headers
     - ``rec_long:test_snap_time.test_snapshot_times``, ``hist:test_lh_hist.test_short_reset_snapshot_time``
   * - the PTP parser's formats and discards (L2, IPv4 at IHL 5, 6 and 15, IPv6, 0 to 2 VLAN tags of both TPIDs,
       fragments, truncation at every field boundary, bad version, the MAC error flag, back-to-back minimum frames)
     - ``ptp:test_parse`` at the top, ``ptp_parse:test_lh_ptp_parse`` in the parser's testbench
   * - the PTP engine's exchanges and discards, restart, and a block reset in mid-exchange
     - ``ptp:test_engine``
   * - ``DREQ_TIMEOUT`` lowered below the age of an outstanding Delay_Req: the cycle in which the request is lost
       (by the Delay_Req lost interrupt on ``o_irq``), ``DREQ_LOST`` and ``STATUS`` against the cycles the register
       block samples them, and the next request answered
     - ``ptp:test_engine.test_lowered_timeout_ends_outstanding_request``
   * - the engine's message rules and its t1, ms, coarse and sm arithmetic on random traffic against models written
       from its section, restarts and enable low at random cycles, range errors, and its event pulses checked
       against the counters in every cycle
     - ``ptp_engine:test_lh_ptp_engine.test_random_rules``, ``ptp_engine:test_lh_ptp_engine.test_random_arithmetic``,
       ``ptp_engine:test_lh_ptp_engine.test_random_delay_arithmetic``, ``ptp_engine:test_lh_ptp_engine.test_random_restarts``,
       ``ptp_engine:test_lh_ptp_engine.test_seconds_carry_bounds``, ``ptp_engine:test_lh_ptp_engine.test_range_errors``
   * - the receive units' counters, error pulse and frame tag in every cycle, and events taken in the cycle of
       their frame's table write and the cycle after
     - ``ts:test_lh_ts.test_counter_and_error_timing``, ``ts:test_lh_ts.test_event_meets_table_write``
   * - every Delay_Req decoded by tshark, in every transport, with backpressure and a missing sideband
     - ``ts_tx:test_lh_ts_tx``, ``ptp:test_engine``
   * - a Delay_Req frame register written in every cycle, and in the cycles around a request, with every frame
       compared with the registers of its request cycle and its first beat 9 cycles after the request
     - ``ts_tx:test_lh_ts_tx.test_writes_every_cycle``, ``ts_tx:test_lh_ts_tx.test_register_change``
   * - the transmitter's frame registers written at the register port's full rate (every three cycles) through
       about twenty Delay_Req exchanges, each set of values differing from the one before in every field and in
       every byte of each address, with all four transport values, the tag on and off, and bits above the fields
       set. Every frame is compared byte for byte, field by field and through tshark with the registers in force
       in its request cycle, its first beat must come nine cycles after the request, and every request must give
       its frame, its report and the transmitter's counts
     - ``ptp:test_dreq_regs.test_frame_registers_written_through_exchanges``
   * - ``CLOCK_ID``, ``PORT_NUMBER`` or both written after a Delay_Req and before its response, with the
       grandmaster answering every request. A response addressed to the new identity comes first and must be
       counted in ``RESP_PORT``, the response to the identity the request carried must be taken (the first is a
       microsecond off, so taking it would show in the measurements), the next Delay_Req must carry the new
       identity byte for byte and through tshark, and every counter is compared with the engine model
     - ``ptp:test_engine.test_identity_write_between_request_and_response``
   * - the servo's own cases (a real 1 s interval, a lost Sync, exact subns steps, outlier bursts, holdover, the
       frequency clamp, logSyncInterval from -16 to 3, a coarse start, a register step, restart, a reset while
       locked) against the bit-exact model, and at their bounds the forms of a coarse offset, the sequence window
       of a delay sample, an anchor spacing of 0, 16 and 17, offsets past the 48-bit saturation, a step beyond
       3 s, register steps, restarts and enable going low around an update's commit cycle and the holdover
       entry, a register step in the cycle of a measurement, and the counter's answers to a servo step after a
       restart and while enable is low
     - ``servo:test_lh_servo``, ``servo:test_lh_servo_bounds``
   * - the addend range written at every offset from the cycle of a tracking measurement to the cycle after its
       update's commit (0 to 160), one update per offset, with the minimum moved just above the addend in use or
       the maximum just below it, in one step and with the minimum and maximum moving six cycles apart. Every
       update must clamp with the bounds of its measurement's cycle, as the model does, and write an addend
       inside them
     - ``servo:test_lh_servo_range``
   * - targets 2, 3 and 4 through real PTP frames at a Sync interval of 2^-16 s
     - ``sync:test_target2`` (both signs of 50 ppm, with the target 4 comparison), ``sync_var:test_target3``,
       ``sync_reset:test_reset_locked.test_reset_while_locked``
   * - targets 2, 3 and 4 in peer-to-peer mode at Sync and peer delay intervals of 2^-16 s, through a peer that
       answers our Pdelay_Req (two-step from both signs of 50 ppm, one-step under +-8 ns in each direction) and
       sends its own. Every released link delay sample and every counter of the peer delay group are compared
       with the peer delay model, every answer of the block with the responder model and with its own t2 and t3
       under both readings of the corrections, and every frame the block sends is decoded by tshark
     - ``sync_p2p:test_p2p_plus``, ``sync_p2p_neg:test_p2p_minus``, ``sync_p2p_var:test_p2p_var``
   * - target 2 in peer-to-peer mode from +50 ppm while a neighbour sends a Pdelay_Req every ten cycles from its own
       port identity, from just before the restart that puts the mode in force to the end of the run: our own
       Pdelay_Req taken once in every interval, the requests found with both slots full counted in
       ``CNT_RQ_FULL``, samples taken by the servo, and every sample, answer, counter and frame checked as in the
       other peer-to-peer runs
     - ``sync_p2p_flood:test_p2p_flood``
   * - the peer delay model: the worked link delay example, t2 shown as t3 after a one-step response, every discard
       reason, exactly one outcome per request on random exchanges, the responder's corrections under both
       readings, the servo's peer-to-peer mode, the grandmaster's answers and its check of ours, and tshark on the
       three peer delay kinds
     - ``model:test_pdelay_model``, ``model:test_servo_model`` (its peer-to-peer cases),
       ``model:test_grandmaster_peer``, ``model:test_tshark_check``
   * - the servo's commands meeting register commands on the counter
     - ``tod:test_lh_tod`` (the servo tests of that testbench)
   * - the pulse per second and event capture, and the wrap of the seconds at 2^48
     - ``pps:test_lh_pps``, ``top:test_pps.test_pps_position_gating_steps``, ``top:test_pps.test_event_capture``
   * - every register of the timing path through the header's offsets, and interrupt bits 8 to 15, and byte
       strobes on the writable ones
     - ``top:test_csr_timing``, ``servo_csr:test_lh_csr_servo``, ``csr:test_lh_csr.test_timing_groups_byte_strobes``,
       ``pps:test_lh_pps.test_register_byte_strobes``
   * - every register of the register reference from its table: reset values after a hard reset, access types,
       reserved bits, the holes of the map and copies at address bits 12 to 15, misaligned and strobed writes,
       interrupt bits 0 to 7, 14 and 15 with each enable alone, and the full-time and snapshot words across a
       carry of the seconds
     - ``top:test_csr_map``, see the register table section below
   * - each reset alone, in mid-traffic, and an access in the first cycle after it ends
     - ``top:test_reset`` (hard reset), ``stress_short:test_short_reset`` and the ``test_short_reset*`` tests of the
       receive, register, counter, matcher, histogram and record writer testbenches (hard resets of one and two
       cycles), ``rec:test_match.test_flush_and_resync_mid_traffic`` (matcher flush and resync),
       ``rec:test_dma.test_ring_reset_mid_traffic`` (ring reset), ``ptp:test_engine.test_restart_in_mid_exchange``
       (PTP restart), ``ptp:test_engine.test_block_reset_in_mid_exchange``,
       ``sync_reset:test_reset_locked.test_reset_while_locked``, and the unit testbenches' reset tests
   * - a one-cycle reset at power-up, from the random start state with every assertion on and every other input
       idle: each output at its reset value in every cycle after it, and then every register at its reset value
     - ``top:test_reset.test_reset_one_cycle_power_up`` (3,000 idle cycles, then the register reference and the
       timing-path groups) and ``pps:test_lh_pps_power_up.test_one_cycle_power_up_reset`` (64 cycles against the
       unit model). Only the first test of a simulation run sees the random state, so each of these is the first
       of its suite. ``i_rst_n`` rises just after the reset edge, as the top level's reset is driven.
   * - a one-cycle reset in mid-operation, with a register access in the first cycle after it
     - ``top:test_reset.test_reset_one_cycle_mid_traffic`` (feed frames, events, register traffic and the record
       writer as in the longer reset, plus a Sync on the timing port across the reset with the PTP engine enabled
       and the event pin toggling with capture on. The read and write are taken in the second cycle, and the
       settings made before the reset read their reset values.) ``pps:test_lh_pps.test_one_cycle_reset_mid_operation``
       and ``pps:test_lh_pps.test_one_cycle_reset_mid_operation_at_rising_edge`` (events stored and in flight, the
       pulse high, both read latches loaded, and reads of them from the first cycle after the reset)
   * - every valid output, the event readies and the register port's readies low in each reset cycle
     - the top's assertion ``a_quiet_in_reset`` in every top-level test, and the burst writer's ``axi_reset``
       proof task for AWVALID and WVALID
   * - a new ring size written after the first tail write, while stopped, running, in the error state and during a
       ring reset, and the sizes written before it
     - ``rec:test_ring_size``, see the ring size section below
   * - line rate with 1 us memory latency (target 1)
     - ``rec:test_target1.test_target1_line_rate``
   * - the whole block: the servo locks from 50 ppm while all four feed ports run at line rate with 1 us memory
       latency, with the invariants checked
     - ``system:test_system.test_servo_lock_under_line_rate``
   * - a servo step of about 400 us forward and one backward while all four feed ports run at line rate, with
       the trailing line 40 us behind, both lines running on through the step for the lag, the age-out and a
       scrubber round (see below)
     - ``system_steps:test_system_steps.test_servo_step_forward_keeps_pairs_under_line_rate``,
       ``system_steps:test_system_steps.test_servo_step_backward_keeps_pairs_under_line_rate``
   * - a register step of about 400 us forward, one backward and an absolute set, one after another under the
       same traffic, each followed by the lag, the age-out and a scrubber round
     - ``system_steps:test_system_steps.test_register_steps_and_set_keep_pairs_under_line_rate``
   * - the matcher's age-out on the elapsed count: a step or set in the cycle of a lookup, an install or a scrub
       visit, a flush, resync or reset with entries pending, steps far beyond the age-out of both signs, the
       largest age-out and the wrap of the 12-bit slot count
     - ``match:test_lh_ab_match.test_step_meets_operations``, ``match:test_lh_ab_match.test_clear_meets_pending``,
       ``match:test_lh_ab_match.test_forward_step_keeps_pairs``,
       ``match:test_lh_ab_match.test_age_out_clamp_and_wrap``, ``match:test_lh_ab_match.test_age_out_boundary``
   * - exactness of table stamps across steps: B-first and A-first pairs across a step, sixteen sets while an entry
       waits (in one slot and over sixteen), one set alone in its slot, two changes in one slot
     - ``match:test_lh_ab_match.test_pairs_across_step``, ``match:test_lh_ab_match.test_sixteen_sets``,
       ``match:test_lh_ab_match.test_sixteen_sets_in_sixteen_slots``,
       ``match:test_lh_ab_match.test_one_set_keeps_slot_exact``, ``match:test_lh_ab_match.test_two_changes_in_one_slot``
   * - the seconds of a pending entry rebuilt on the bus after a set to 300.5 s, which differ from the stamp's own
       (256 against 0), and the skew saturated against them
     - ``rec:test_match.test_far_set_rebuilds_pending_seconds``
   * - the elapsed count through addend changes, steps, sets, slews and resets, and its mark
     - ``tod:test_lh_tod.test_elapsed_from_reset``, ``tod:test_lh_tod.test_elapsed_follows_addend``,
       ``tod:test_lh_tod.test_elapsed_step_free``, ``tod:test_lh_tod.test_elapsed_reset``,
       ``tod:test_lh_tod.test_elapsed_random_mix``, and every cycle of the counter's unit tests against its model
   * - the completion interrupt at an ``IRQ_COUNT`` of 4 with ``IRQ_TIME`` at 500 and at 3 with it off, with
       flagged descriptors, a ring reset and W1C clears of ``IRQ_STATUS``
     - ``rec:test_irq``, see the completion interrupt section below
   * - rings of 32 and 64 wrapped three times, a hard reset with a new ring size waiting, and bad descriptors
       mixed with a size change
     - ``rec:test_ring_size.test_wrap_32``, ``rec:test_ring_size.test_wrap_64``,
       ``rec:test_ring_size.test_hard_reset_with_size_waiting``,
       ``rec:test_ring_size.test_bad_descriptors_with_size_change``
   * - the record writer's ring size rule in each ring state, cycle by cycle
     - ``dma:test_lh_rec_dma_axi.test_ring_size_before_use``,
       ``dma:test_lh_rec_dma_axi.test_ring_size_held_after_tail_write``
   * - the completion interrupt with ``IRQ_COUNT`` lowered to the pending count and to 0, and at 255, with
       ``RING_HEAD`` moving in the cycle after each write-back response
     - ``dma:test_lh_rec_dma.test_irq_count_lowered``
   * - the error state two cycles after a write and a read error, and the last new data burst and descriptor read
     - ``dma:test_lh_rec_dma.test_error_stop_latency``
   * - at the top, no data burst or descriptor read first presented later than two cycles after an error
       response, until software starts the ring again (checked by the memory model)
     - ``rec:test_dma.test_bresp_error``, ``rec:test_dma.test_rresp_error``,
       ``rec:test_ring_size.test_size_in_error_and_resetting``, ``stress:test_stress.test_stress``
   * - table stamps just past a second boundary that the bus has not reached and 254 s behind it, rebuilt with
       their own seconds
     - ``match:test_lh_ab_match.test_stamp_ahead_of_bus``
   * - the corners of the stamping path on all four feed ports: events from the cycle of a frame's first beat on,
       SOF times below zero, receive latency and byte time written between frames and their events, back-to-back
       events with ``o_evt_ready`` low, decision latencies and their flags, a step, a set and a slew between a
       first beat and its events, hard resets with frames and events in flight, and the wrap of the frame tag
     - ``top:test_stamp_corners``, see the stamping corners section below
   * - one-sided records of both lines on both feeds and of each kind (late, duplicate, aged by sequence, aged),
       each with its latency-valid flag in bit 2, bit 3 clear and bit 6 set for line B
     - ``rec:test_match.test_one_sided_flags``
   * - records of messages stamped from invalid SOF entries after a hard reset: pairs and one-sided records of both
       lines on both feeds, with their epoch and exactness bits compared with the model
     - ``rec:test_match.test_reset_mid_traffic``, ``top:test_reset.test_reset_mid_traffic`` (its two pairs of
       injected copies, with stamp and skew)
   * - everything at once on the feed path, with the three invariants checked and records compared with the models
     - ``stress:test_stress.test_stress`` (three seeds, with zero, one and two hard resets)
   * - a two-step peer exchange at the top: one sample per request at its close, within a few 2^-16 ns of the
       link's mean delay, and the peer's own Pdelay_Req answered in full
     - ``pdelay:test_pdelay_exchange.test_two_step_exchange``
   * - the worked link delay example put on the wire from a two-step and from a one-step peer (exactly 149.875 ns),
       then a one-step peer on the grandmaster's link
     - ``pdelay:test_pdelay_exchange.test_one_step_peer``
   * - a Pdelay_Resp and Follow_Up for another requestingPortIdentity (portNumber and clockIdentity), a foreign
       domain on each of the three kinds, a duplicate and a stale Pdelay_Resp and Follow_Up, and a Follow_Up
       without its response or after a one-step one
     - ``pdelay:test_pdelay_exchange.test_response_for_another_port``, ``pdelay:test_pdelay_exchange.test_foreign_domain``,
       ``pdelay:test_pdelay_exchange.test_stale_and_duplicate_response``,
       ``pdelay:test_pdelay_exchange.test_follow_up_without_response``
   * - a lost Pdelay_Resp and a lost Follow_Up, closed LOST at the next due time and at ``PDELAY_TIMEOUT`` to the
       cycle, and an answer after the timeout counted stale
     - ``pdelay:test_pdelay_exchange.test_lost_response_and_follow_up``
   * - end-to-end mode with peer delay traffic (counted, nothing answered, no peer delay frame sent), and
       peer-to-peer mode with Delay_Resps (counted, no Delay_Req sent, measurements without a delay exchange)
     - ``pdelay:test_pdelay_exchange.test_end_to_end_mode``, ``pdelay:test_pdelay_exchange.test_peer_to_peer_mode``
   * - a second responder answering after the first peer's exchange is complete and before the close, behind a
       two-step and behind a one-step first peer
     - ``pdelay:test_pdelay_meet.test_second_responder_after_two_step_peer``,
       ``pdelay:test_pdelay_meet.test_second_responder_after_one_step_peer``
   * - a flood of Pdelay_Req every ten cycles from a PTP restart: our own request in every interval, samples into
       the servo, discarded requests counted
     - ``pdelay:test_pdelay_meet.test_request_flood_from_restart``
   * - ``DELAY_MECH`` written, a PTP restart and a hard reset, each with a register access and a descriptor in the
       first cycle after it
     - ``pdelay:test_pdelay_meet.test_mechanism_write_restart_and_reset``
   * - ``CLOCK_ID`` and ``PORT_NUMBER`` written between our Pdelay_Resp and its Follow_Up, and between our
       Pdelay_Req and its answer
     - ``pdelay:test_pdelay_meet.test_identity_write_between_answer_frames``,
       ``pdelay:test_pdelay_meet.test_identity_write_between_request_and_response``
   * - the receive sideband missing on a Pdelay_Resp and on a Pdelay_Req, and the transmit sideband missing on each
       of our three peer delay kinds
     - ``pdelay:test_pdelay_meet.test_missing_receive_sideband``, ``pdelay:test_pdelay_meet.test_missing_transmit_sideband``
   * - the Follow_Up's correction for requests with corrections of both signs and fractions, against the model and
       against t2 and t3 from the wire, under both readings of the corrections
     - ``pdelay:test_pdelay_meet.test_follow_up_correction``
   * - a register phase step between t1 and t4 of our exchange and between t2 and t3 of our answer
     - ``pdelay:test_pdelay_meet.test_phase_step_in_exchange``, ``pdelay:test_pdelay_meet.test_phase_step_in_answer``
   * - a PTP restart in mid-exchange on the requester side and on the responder side (with our Pdelay_Resp held
       in mid-frame), and a hard reset in mid-exchange, each with a register access and a descriptor in the first
       cycle after it
     - ``pdelay:test_pdelay_meet.test_restart_on_requester_side``,
       ``pdelay:test_pdelay_meet.test_restart_on_responder_side``,
       ``pdelay:test_pdelay_meet.test_hard_reset_in_mid_exchange``
   * - the design-review rows
     - the last column of the design review table

Steps under line-rate traffic
-----------------------------

The three step cases of the ``system_steps`` suite drive worst-case frames (32 messages in a 1,024-byte payload) on all
four feed ports at line rate. Line B of feed 0 trails line A by 39.0 to 40.2 us, and line A of feed 1 trails line
B by as much, so that pairs of both orders straddle every step. ``AGE_OUT_NS`` is programmed to 60,000, which
retires an entry only after 59.4 us. Both lines keep running for 46,000 cycles after the bus shows each step, and
then the trailing lines catch up, so every message has a partner. Each case checks the following:

* every record against the matcher model, which ages entries on the elapsed count read from the counter,
* every partnered message is reported by a pair record, and there is no one-sided record and no scrubber
  retirement,
* no record is dropped and no loss record is written,
* a pair across a step that was made by B's lookup has ``RF_STAMP_VALID`` and ``RF_SKEW_VALID`` clear, with A's
  seconds rebuilt on the bus and the skew taken against them, and one made by A's lookup has A's own stamp, full
  seconds included, with ``RF_STAMP_VALID`` set and ``RF_SKEW_VALID`` clear. Pairs of both kinds must occur at
  every step,
* the skew histograms hold exactly the pair records with a valid skew,
* a full scrubber round fitted after the lag and the age-out, counted as the cycles without a lookup less the
  paused cycles that ``CNT_SCRUB_PAUSE`` reports,
* the elapsed count is 0 after reset, goes up by the addend in use and is not moved by steps or sets, and the mark
  becomes valid with the first step or set and holds the count of the cycle in which the bus shows it.

The elapsed count is not visible at the block's ports, so the bench reads ``u_tod.o_elapsed`` in every cycle, the
same way as the time bus. The matcher takes the count a few cycles after the lookup, at a point that the record
bench's router model knows only to about six cycles. A message installed within six cycles of a slot boundary
therefore has two possible install slots. Where that decides whether an entry was installed in the slot of a
step's mark, the test leaves ``RF_STAMP_VALID`` and ``RF_SKEW_VALID`` of its record open, and it does the same
where it decides whether a scrubber visit could have retired the entry. At seed 1 that leaves 11 records open in
each servo case and 13 in the register case. The lock case runs on the same bench, so its first entries, which
are installed in the slot of the servo's first step, are judged by the mark as well. The record bench of the
``rec`` and ``rec_long`` suites takes the count and the mark from the time model instead, to the same six cycles.
The ``stress`` suite does not use the count. It leaves both flags open for every record whose first message came up to one slot (342
cycles) after a step.

Stamping corners
----------------

The tests in ``test_stamp_corners`` of the ``top`` suite drive all four feed ports in the same cycles, mostly with
one-beat frames (runts), whose first and last beat fall in one cycle, and they place events on chosen cycles.
Every stamp is compared with the model, which takes a register level from cycle h + 2 for a write whose last
handshake is in cycle h, a first beat's byte time and receive latency from four cycles before the beat (or
their reset values within four cycles of a reset), and an event's byte time from two cycles before its
acceptance. Beyond that comparison each test checks what the table gives.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_event_meets_sof_write``
     - events accepted 0 to 5 cycles after their runt's beat. Up to 3 cycles after it they find the entry empty
       (``sof_bad``) or the frame 64 tags earlier (``stale``), and from 4 cycles on the runt's own exact stamp.
       Interrupt bit 6 is set by the flagged stamps and stays clear while only exact ones come.
   * - ``test_sof_below_zero``
     - after a set to 32 ns with receive latencies of 200 to 262 ns, a runt is ``sof_bad`` exactly when its SOF
       time is below zero. On port 0 (lane 0, 200 ns) one SOF time is exactly zero and its stamp is exact.
   * - ``test_sideband_early_late_and_mac_error``
     - a sideband pulse one cycle before a frame's first beat, one on its second beat, one between frames, and a
       MAC error on a last beat. The frames of the early and late pulses are ``sof_bad`` with the time taken at
       lane 0, the receive counters count each case, and the MAC error leaves the stamp exact.
   * - ``test_extreme_byte_times_and_latencies``
     - ``BYTE_TIME`` at 0, 1, 2^31, 2^32 - 1 and two other values, runts on all 16 SFD lanes, end offsets from 0
       to 16,383 in patterns that load each of the stamper's partial products, and receive latencies up to
       2^32 - 1
   * - ``test_seconds_carries``
     - runts in every cycle across the seconds rollover at 2^24 s and at 2^32 s, with receive latencies that put
       SOF times back into the earlier second and end offsets that carry stamps into the later one, and the
       decision latencies across the boundary in the records
   * - ``test_rx_latency_and_byte_time_change``
     - a runt in every cycle while ``RX_LATENCY`` of each port and then ``BYTE_TIME`` are written. A first beat
       uses the new values from cycle h + 6, and an event's end offset uses the new byte time from acceptance in
       h + 4.
   * - ``test_back_to_back_events_and_ready``
     - 40 events back to back on lanes 0 and 2 (one per matcher) are taken in 40 cycles. Then all four lanes,
       two per matcher, fill their FIFOs. ``o_evt_ready`` is compared in every cycle with a model in which a lane
       reserves an entry from acceptance until its message is popped, a message is at the head 7 cycles after
       acceptance at the earliest, and each matcher's arbiter pops one head a cycle in round-robin order. The
       records carry each latency from the cycle of acceptance.
   * - ``test_one_matcher_for_all_lanes``
     - 40 events back to back on all four lanes to matcher 0, then 40 more on each lane that alternate between the
       two matchers, so that one arbiter serves up to four lanes and its ranking moves only when it pops.
       ``o_evt_ready`` is compared in every cycle with the same model, and the records with the model.
   * - ``test_line_select_change``
     - ``LINE_SEL`` swaps the lines of both feeds while both copies of each message are accepted in the same
       cycle. Events take the new lines from acceptance in h + 2, as the pair records' A and B halves show.
   * - ``test_decision_latency_and_flags``
     - latencies in the records: a decision before its stamp (0 and valid), exact ones after 5 cycles to 2,500
       cycles, and 0 and not valid for stale, empty and SOF-bad entries and frames without their sideband pulse
   * - ``test_step_set_slew_between_sof_and_event``
     - events accepted in every cycle around a step and around a set, and runts in every cycle around them. The
       epoch crossing flag is set exactly where the entry's epoch (from the bus of the first beat) and the
       decision epoch differ, and then the decision latency is not valid. Under a slew no stamp is flagged.
   * - ``test_hard_reset_with_frames_in_flight``
     - a one-cycle reset with full-rate frames and events in flight, then a two-cycle reset in a runt stream,
       with both registers programmed. Events in the pipeline get no stamp, the rest of a cut frame is
       ``sof_bad`` with SOF time 0 when it resumes in the first cycle after reset, the matchers look up only the
       events accepted after the reset, and runts from the first cycle after reset get tags from 0 and exact
       stamps with the reset values. It found a fault in the lane FIFO's assertion that a waiting head stays
       put, which began an attempt in the cycle the reset was sampled.
   * - ``test_tag_wrap``
     - 65,568 runts on every port, the last 160 with their tags compared across the wrap from 65,535 to 0. Events
       for tags on both sides of the wrap get their own entries, and those 64 tags away from the entry in their
       slot are stale.

When both matchers make a pair record in every cycle, the record writer cannot keep up and drops records at a
full queue, as specified, so the back-to-back test takes two events for each record that ``CNT_DROP0`` and
``CNT_DROP1`` count. The module takes 50 s of CPU at seed 1 and 52 s at seed 2 on a loaded machine (``make
test-top TEST_MODULE=test_stamp_corners``), of which ``test_tag_wrap`` takes 34 s and 38 s, and each of the others
3 s or less. Earlier runs of the same tests under less load took 27 to 30 s for ``test_tag_wrap``.

The record writer's memory side
-------------------------------

The memory model of the record writer's testbench answers every transaction after a fixed latency, with a random
ready on each cycle. The tests in ``test_lh_rec_dma_axi`` of the
``dma`` suite put a harsher memory behind the same harness. It holds AWREADY, WREADY and ARREADY low for random
stretches of up to 300 cycles, each channel on its own, so that write data is taken long before or long after its
address. It delays every response by its own amount, leaves gaps in BVALID and RVALID, and answers chosen
transactions with SLVERR or DECERR. Every transaction uses ID 0, so responses stay in issue order and there is no
out-of-order case to test. Besides the AXI rules of the record writer's section, its monitor checks that

* a valid that is not taken stays high with the same payload, and BREADY is high whenever a response waits,
* WSTRB is all ones on data beats and ``0x00FF0000`` on write-backs,
* at most eight descriptor reads are in flight, and descriptors are read and written back in ring order,
* data bursts fill the fetched buffers in fetch order, each from its start and without gaps, never past the
  buffer's end, never after its write-back and never into a buffer whose descriptor read failed,
* a write-back is issued only once every burst into its buffer has been answered, and its byte count equals the
  bytes answered OKAY before the first write error, with ``ERROR`` wherever a burst failed,
* every record crosses the W channel at most once and in order per source, and where nothing is discarded every
  gap is covered exactly by the loss records before it,
* no data burst or descriptor read starts once the ring has been in the error state for two cycles,
* the head, the completion, burst, record and error counters, the error code and address, and every ``evt_done``
  (at an ``IRQ_COUNT`` of 1) and ``evt_err`` pulse, to the cycle, agree with what the memory saw, and so do the drop
  and loss record counters in the tests without discards.

.. list-table::
   :header-rows: 1

   * - Test
     - Memory behaviour
   * - ``test_ready_stalls``
     - stalls on every channel, a ring of 8 wrapped with noise above the index bits of every tail write, drops
       at the stalls
   * - ``test_burst_limit``
     - back-to-back full bursts against responses held for 2 us (32 data bursts in flight), then short buffers
       with write-back responses held longer (4 write-backs in flight)
   * - ``test_ring_wrap_sizes``
     - the ring wrapped twice at ``RING_LOG2`` 0 (acting as 1), 1, 2 and 4, with the low bits of ``RING_BASE`` set
       in two of them, and the head compared after every completion
   * - ``test_bresp_errors``
     - DECERR then SLVERR on data bursts under stalls, a ring reset, then DECERR on a write-back
   * - ``test_rresp_gaps_and_error``
     - descriptor reads delayed by up to 440 cycles with RVALID gaps, then DECERR on one read in mid-traffic
   * - ``test_error_during_ring_reset``
     - SLVERR on a burst while the ring resets: reported and counted, the ring still ends in ``STOPPED``
   * - ``test_b_and_r_errors_in_one_cycle``
     - a failed burst and a failed descriptor read answered in one cycle, with one ``evt_err`` pulse
   * - ``test_ring_reset_meets_error``, ``test_ring_reset_meets_read_error``
     - a failed burst, and then a failed descriptor read, answered in the cycle of the ring reset pulse, which
       must win
   * - ``test_tail_write_while_resetting``
     - a tail write during a ring reset is lost, and fetching starts at descriptor 0 after the next one

The module takes about 40 s of CPU per seed, the simulator's build included (``make test-dma
TEST_MODULE=test_lh_rec_dma_axi``, 41 s at seed 1 and 39 s at seed 2).

The ring size
-------------

The tests in ``test_ring_size`` of the ``rec`` suite drive the record writer's ring size rule through the block's
ports, at line rate on both feeds with 30 cycles of memory latency unless the table says otherwise. A placement
monitor on the memory model works out the size in use from the register writes alone. The size follows
``RING_LOG2`` until the first tail write after a hard reset or after the end of a ring reset, and from then on it
waits for the end of the next ring reset, which takes the register's value. Against that size the monitor checks
that

* descriptors are read and written back in ring order from index 0 after either reset, and only posted ones,
* data bursts fill the posted buffers in fetch order, each from its start and without gaps, and never after the
  buffer's write-back,
* no other read or write reaches the memory, and the monitor saw every read and write that the memory took,
* ``RING_HEAD`` equals the write-backs seen modulo the size whenever no write is outstanding, and ``RING_LOG2``
  reads back the value written.

Each test then compares the records with the matcher model and checks the accounting identity. Every ring is run
long enough to wrap it the number of times the table gives, and a run that falls short fails the test. The
expected sizes come from the monitor, never from the block.

.. list-table::
   :header-rows: 1

   * - Test
     - Sizes written and rings used
   * - ``test_size_after_tail_larger``
     - 2, the tail, then 4 while still stopped: the ring of 4 wraps twice, and after a ring reset the ring of 16
       wraps once
   * - ``test_size_after_tail_smaller``
     - 3, the tail, then 2 while still stopped: the ring of 8 wraps twice, and after a ring reset the ring of 4
       wraps once
   * - ``test_size_while_running``
     - 3, then 5 after four write-backs: the ring of 8 wraps twice more, and after a ring reset the ring of 32 wraps
       once
   * - ``test_size_in_error_and_resetting``
     - 2, then 4 in the error state after a failed data burst, with responses held for 400 cycles so that
       write-backs are still due. They land on the ring of 4, and after a ring reset the ring of 16 is used. With
       responses held again, 3 is written during the next ring reset (the state is read back as ``RESETTING``),
       and the ring of 8 wraps once.
   * - ``test_size_before_tail``
     - 4 then 0 after a hard reset: the ring of 2 wraps twice. After a ring reset the ring is enabled, 1 and then
       17 are written, and 6 descriptors are posted on a ring of 65,536 at another base, of which at least 3 are
       used.
   * - ``test_size_write_next_to_tail``
     - 5, then 2 and the tail without waiting: the ring of 4 wraps twice. After a ring reset, the tail and then 3
       without waiting: the ring of 4 wraps twice again, and after the next ring reset the ring of 8 wraps once.

The placement monitor also checks every ``RING_HEAD`` read that software makes while a ring is in use. The
value must equal, modulo the size, the write-backs whose B handshake came in or before the cycle in which the read
was accepted, because the head moves on in the cycle after the response. Software's own reads come every 40
cycles and rarely fall next to a response, so ``test_head_read_at_every_response`` reads the head back to back
while a ring of 16 wraps twice, and needs a read in the cycle of a response or the cycle after it for at least
a quarter of the write-backs (13 reads for 34 write-backs at seed 1). A bad descriptor takes its place in the fetch order but no data, so the monitor expects
the bursts of a buffer to continue in the next good one.

The last four tests close most buffers by the buffer timeout after a few pairs (``FLUSH_TIME`` 8,
``BUF_TIMEOUT`` 24), so that large rings wrap in few records. Every fortieth group in the wrap tests holds 64
pairs per feed, which fills a buffer and runs into the next.

.. list-table::
   :header-rows: 1

   * - Test
     - Sizes written and rings used
   * - ``test_wrap_32``
     - 5: the ring of 32 wraps three times, with random bits above the index in every ``RING_TAIL`` write
   * - ``test_wrap_64``
     - 6: the ring of 64 wraps three times, as above, with the low five bits of ``RING_BASE`` set
   * - ``test_hard_reset_with_size_waiting``
     - 3, the tail, then 5 while running: the ring of 8 wraps twice. A one-cycle hard reset returns
       ``RING_LOG2`` to 1, and the ring of 2 wraps twice without a size write. After a ring reset, the tail and
       then 4 while stopped, and an eight-cycle hard reset: ``RING_LOG2`` reads 1 again, 5 is written, and the
       ring of 32 wraps once.
   * - ``test_bad_descriptors_with_size_change``
     - 3, then 5 while running, with five bad descriptors of all four kinds (misaligned address, length below
       4,096, length not a multiple of 256, length 0) on the ring of 8, which wraps twice. After a ring reset the
       ring of 32 wraps once with seven bad descriptors, at index 0 on both laps, at index 8, at index 31 and
       three in a row. Each is written back in its place with ``BAD`` and no bytes, and ``CNT_BAD_DESC`` counts
       them.

The register bus puts two writes three cycles apart at the closest, so the case of a tail write in the cycle
after a new size reaches the record writer is not reached from the ports.

The module takes 181 s of CPU at seed 1, the simulator's build included (``make test-rec
TEST_MODULE=test_ring_size``). The last four tests take 10, 22, 7 and 6 s of it, by the run times that cocotb
gives. Before they were added the module took 146 s at seed 1 and 151 s at seed 2. The ``rec`` suite runs it at
seed 1 only.

The completion interrupt
------------------------

The tests in ``test_irq`` of the ``rec`` suite check the completion interrupt from the block's ports alone. The
memory model notes the cycle of every write-back response and the ``DESC_CTRL_IRQ`` bit of its descriptor. From
those and the ``IRQ_COUNT`` writes, which reach the record writer two cycles after their last handshake, the record
writer model gives each ``evt_done`` pulse by the rule of the record writer's section, and the
register block's timing then gives ``IRQ_STATUS`` bit 0 and ``o_irq`` in every cycle, with only that bit enabled.
A pulse in cycle c sets the bit for cycle c + 1, a W1C write whose later handshake is in cycle h clears it for
cycle h + 2 unless a pulse came in h + 1, and ``o_irq`` follows the bit one cycle later. The test compares
``o_irq`` in every cycle of the run and bit 0 of every ``IRQ_STATUS`` read, taken in its decode cycle. An
interrupt handler reads and clears the bit some cycles after ``o_irq`` rises, so some pulses find the bit
still set.

.. list-table::
   :header-rows: 1

   * - Test
     - Settings and traffic
   * - ``test_irq_count_and_time``
     - ``IRQ_COUNT`` 4, ``IRQ_TIME`` 500. Three lone completions (each pulses 502 cycles after its response),
       two clears aimed at a time pulse (one performed in the pulse's cycle, where the set wins, and one a cycle
       before, where ``o_irq`` drops for one cycle), two write-back responses that the memory holds until the
       cycle in which an earlier completion's timer fires (one pulse covers both) and until that pulse's own
       cycle (the response counts toward the next pulse), runs of completions about 80 cycles apart that pulse by
       count, a partial count flushed by time, and two flagged descriptors
   * - ``test_irq_time_off``
     - ``IRQ_COUNT`` 3, ``IRQ_TIME`` 0. Completions with quiet stretches of 1,500 cycles, one flagged
       descriptor, a ring reset with a completion pending, whose count carries on after it, and a partial count
       left at the end that never pulses
   * - ``test_irq_count_lowered``
     - ``IRQ_COUNT`` 8, ``IRQ_TIME`` 0. With three completions pending and none to come, ``IRQ_COUNT`` is
       lowered to 2, then with two pending to 2, and with one pending to 0, which acts as 1. Each write pulses in
       the third cycle after its last handshake, and ``IRQ_COUNT`` goes back to 8 after each.

Each test fails its set-up check if a kind of pulse it aims at does not occur. The module takes 32 s of CPU at
seed 1, the simulator's build included (``make test-rec TEST_MODULE=test_irq``).

The register table
------------------

``lh_model.regs.reference()`` holds one row per register, with its offset, access type, reset value, implemented
bits and the group it belongs to. The rows up to 0x6FF are copied from the register reference, and those of the
timing path from the Registers part of each unit's section. The receive port, stamp lane, matcher and histogram
blocks are written once and expanded to their copies. The rows do not come from the C header, and the tests check
the header's offsets and reset values against them. Each test of ``test_csr_map`` walks the
table, so a new register needs one row and no new test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_map_access``
     - read-write words with two patterns through their fields, command bits reading zero, staged words unchanged
       until the commit and kept after it, and read-only words (48 of them nonzero after traffic at seed 1)
       unchanged by writes of all ones and zeros and by a second read
   * - ``test_map_hard_reset``
     - every writable word, staged word, counter, the snapshot, the time latch, the interrupt and a slew moved,
       then a hard reset of three cycles: every register reads its reset value, a commit of each high word alone
       shows the staging registers at reset, and ``o_irq`` is low
   * - ``test_map_decode``
     - writes of all ones to the 441 holes below 0xC00 and to the 1,308 copies of the registers at address bits 12
       to 15, which must read zero and leave every register as it was, random ``AWPROT``, ``ARPROT`` and address
       bits 1:0, byte strobes on every read-write word, a staged word and a commit word, and the snapshot,
       flush, resync and write-one-to-clear bits under a low strobe, every access answered OKAY
   * - ``test_map_interrupts``
     - bits 0 and 2 to 7, 14 and 15 set by their sources with every enable off, ``o_irq`` from each enable alone,
       and each bit cleared alone
   * - ``test_map_atomic_reads``
     - full-time reads in both word orders and the six snapshot words while the seconds carry from the low word
       into the high word, once in TAI and once in UTC, and the pulse-per-second unit's ``LAST_SEC`` pair across
       the same carry
   * - ``test_map_record_writer_error``
     - a descriptor read answered SLVERR: interrupt bit 1, the error state, code and address, ``CNT_RRESP_ERR``,
       a ring reset under a low strobe that does nothing, and one that clears them

Histograms at the top
---------------------

The tests in ``test_hist_top`` of the ``top`` suite place every histogram sample on a value of their choice. They
drive one-beat frames on both ports of a feed in the same cycle and give both events the same delay, so the
winner's latency is a fixed floor plus its port's receive latency, and the skew is the difference of the two
receive latencies. The floor is measured once, from a pair with zero receive latencies while both histograms are
disabled. Each pair's sample is checked against the matcher model's record and every record against the one in
memory. Every dump is compared with bin counts that the test works out from the binning rules of the histogram
section. Snapshots are requested only while no sample is in flight, so the contents of each dump are exact. After
each step the test reads ``STATUS`` and the four counters and compares them with the snapshots, merged requests and
samples it has sent.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_bin_edges_both_feeds``
     - an empty dump after the disabled calibration pair. Then three settings per feed, with samples one unit
       either side of bin edges at shifts 0, 1, 3, 4, 10 and 12, in bin 0 below the base and in bin 63 from 64 bins
       up. Latency bases of 2^31 and 0xFFFF_FF00 lie above every latency, and skew bases of 2^31 - 1 and -2^31 are
       used at shifts 0, 26 and 31, where a difference wrapped to 32 bits would land in the wrong end bin. Last come
       pairs without a winner (a skew sample alone), messages on line A alone that age out (a latency sample
       alone) and pairs won by line B.
   * - ``test_held_dump_pending_and_merged``
     - the ring is left stopped, so the first dump cannot leave and its unit stays busy. Samples go on into the
       other bank while ``CNT_LAT_SAMPLES`` is read 30 times, a second request waits and two more merge into it
       (a header merged count and ``CNT_MERGED`` of 2), and feed 0 is disabled for four pairs. Once the ring runs,
       both dumps leave, and two more snapshots show both banks reused from empty. The pair records sent while
       the ring was stopped are counted in ``CNT_LOST``, the histogram records never.

The module takes 18 s of CPU at seed 1 and 16 s at seed 2, the simulator's build included (``make test-top
TEST_MODULE=test_hist_top``). Bin saturation and the exact cycle at which a snapshot cuts a stream of samples are
not checked at the top, as the known issues say.

Peer delay at the top
---------------------

The ``pdelay`` suite runs the peer delay mechanism through the block's ports. The grandmaster model is the link
peer. It answers our Pdelay_Req, with the faults a test asks for, and sends Pdelay_Req of its own, whose answers it
checks against the block's time as the bench forms it. The bench feeds the peer delay model every descriptor, every
take of a frame by the transmitter and every outcome report, in cycle order, with the SOF times from the receive
lane and the egress times from the transmit sideband. The models wait at a taken frame until the whole frame is
known, because the MAC may hold it.

Each test compares every counter of the peer delay group, the last released exchange (``PDELAY_LINK``, t1 to t4,
``PDELAY_CORR`` and the responder, read after ``PDELAY_LAST_SEQ``), the transmitter's peer delay counters,
``SERVO_CNT_LINK`` and ``SERVO_CNT_LINK_DROP``, the mode registers and interrupt bits 16 and 17 with the model at
its end, and the exchange registers again after every close that the test waits for. Every sample on the engine's
link output must be the model's, in order. Every Pdelay_Resp and Follow_Up is compared with the fields the
responder model asks for, our Pdelay_Req with the transmitter's sequence and the bus time of its request cycle, and
a Follow_Up's identity with its Pdelay_Resp's. Our Pdelay_Req must be taken within 120 cycles of its due time, and
the transmitter's order (Follow_Up, our Pdelay_Req, Pdelay_Resp) is checked on the engine's request ports in every
cycle. Every frame the block sends is decoded by tshark. The end-of-test reads are made after our last request's
report, with the peer silent, so that nothing moves while they run. The counts that a test checks on its own only
make sure that it reached its case.

The servo's link counters are worked out by stepping the servo model through the wait and run of each sample
only. That holds because the one test that enables the servo sends no Sync, so no update holds the datapath.

These tests check the review rows of the peer delay mechanism.

.. list-table::
   :header-rows: 1

   * - Row
     - Test
   * - DR-23
     - ``pdelay:test_pdelay_meet.test_second_responder_after_two_step_peer``,
       ``pdelay:test_pdelay_meet.test_second_responder_after_one_step_peer``
   * - DR-24
     - ``pdelay:test_pdelay_meet.test_request_flood_from_restart``, and with the lock target
       ``sync_p2p_flood:test_p2p_flood.test_p2p_target2_flood_plus_50ppm``
   * - DR-25
     - ``pdelay:test_pdelay_meet.test_mechanism_write_restart_and_reset``
   * - DR-26
     - ``pdelay:test_pdelay_meet.test_identity_write_between_answer_frames``,
       ``pdelay:test_pdelay_meet.test_identity_write_between_request_and_response``
   * - DR-27
     - ``pdelay:test_pdelay_meet.test_missing_receive_sideband``
   * - DR-28
     - ``pdelay:test_pdelay_meet.test_follow_up_correction``

The flood test checks that the samples reach the servo, but not that the servo locks. The suite takes about 150 s
of CPU per seed, the simulator's build included (``make test-pdelay``, 160 s at seed 1 and 163 s at seed 2), of
which the flood test takes about 15 s.

``sync_p2p_flood`` checks the lock under a flood. It runs the lock from +50 ppm of ``sync_p2p`` with a neighbour on
the same link that sends a Pdelay_Req every ten cycles from its own port identity, between the grandmaster's
frames, from about 60 cycles before the restart that puts peer-to-peer mode in force to the end of the run. At
seed 1 it gave:

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - largest true offset from Sync interval 64 on (limit 2 ns)
     - 0.018 ns, through 132 intervals
   * - Pdelay_Req of the link, 98,636 of them from the neighbour
     - 98,834 counted: 6 in end-to-end mode (``CNT_E2E_IGNORED``), 76,266 discarded with both slots full
       (``CNT_RQ_FULL``) and 22,562 answered (``CNT_RQ_ANSWER``)
   * - our Pdelay_Req
     - taken once in each of 243 intervals, 244 samples, all taken by the servo (``SERVO_CNT_LINK``)
   * - answers of the block
     - 22,562 Pdelay_Resp and 22,560 Follow_Up (2 ``CNT_NO_FUP``, a phase step between t2 and t3), each checked
       against the model and by the peer
   * - frames decoded by tshark
     - 45,369
   * - CPU (``make test-sync_p2p_flood``, the simulator's build included)
     - 445 s and 461 s in two runs

In the closed-loop peer-to-peer runs the model decides which of the link's requests get an answer: none, a
Pdelay_Resp alone, or both frames. Where the bench gives the peer our time, as in these runs and the ``pdelay``
suite, the answer's timestamps and turnaround are checked exactly against it, and the peer's check of the link
delay that it measures from our answer allows half the difference between our turnaround and its own time over
it, because the servo slews our clock far beyond 100 ppm while it acquires.

Range writes during a servo update
----------------------------------

The tests in ``test_lh_servo_range`` of the ``servo`` suite write the addend range while an update runs. The
testbench's stand-in for the counter shows the new range in ``i_tod_sts`` from the cycle of the write and clamps its
addend in use again one cycle later. The update under test is the second of two tracking updates, of 1 ns and then
3 ns (or -1 ns and -3 ns) at logSyncInterval -8, with a lock window of 0 so that both use the acquire gains. The
addend in use then lies between the inputs of the update's two clamps, about 600 addend LSBs from the first and
3,000 from the second. The bound on the side to which the update moves the addend is placed one LSB past the
addend in use, so the result changes whenever the update uses it. In the staggered form the other bound moves as
well, halfway between the addend in use and the first clamp's input, so every mix of old and new bounds within an
update gives a result of its own.

At the commit the addend write, the update trace and the whole status are compared with the bit-exact model
clamped with the bounds of the measurement's cycle, and the addend must lie inside those bounds. A failed
assertion fails the run through the simulator. The test goes on through every offset and ends by listing the
offsets that failed. After an update that differs from the model, the counters differ for good, so the unit is
reset and brought back to TRACK.

Each test runs 322 updates in about 105,000 cycles, and every update that differs from the model adds about 490
cycles for the reset. With about 200 updates differing in each test, the tests took 10 to 13 s each at seeds 1 and
2, and the module 24 s per seed (``make test-servo TEST_MODULE=test_lh_servo_range``).

Cover points
------------

Line and branch coverage is measured in Verilator by ``make coverage`` (see the coverage page). The cover points of
this plan are the cases above, each of which is a named test, so a passing ``make test`` run hits all of them. The
exact coincidence of a full ring and a snapshot request is a counted cover point inside its test, which fails if it
was not hit.
