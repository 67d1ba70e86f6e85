Design review
=============

The plan was reviewed before design work from the requirements and the plan alone. Concrete cases were worked
through it, and each fault that a case could show became a row. A second reading of the plan added DR-15 to DR-18.
A later change moved the matchers' age-out from the disciplined time to a step-free elapsed count, and a review of
that change against the requirements and the plan added DR-19 to DR-22. The peer delay mechanism got the same
review before it was built, which added DR-23 to DR-28.
Each row gives the failing case, its severity, the fix, and the test that covers it. Test names are
``suite:module.test`` as ``make test`` reports them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - After reset or resync the high-water sequence was 0, so a feed running at 0x9000_0000 looked late for up to
       2^31 messages and nothing paired.
     - serious
     - The high-water sequence has a valid bit, and the first lookup after reset, flush or resync loads it.
     - ``rec:test_match.test_high_start_after_reset_and_resync``, ``match:test_lh_ab_match.test_start_after_reset_and_resync``
   * - DR-02
     - Round robin over four record inputs let two histogram dumps cut each matcher below its record rate.
     - serious
     - Matcher inputs have strict priority over histogram inputs.
     - ``rec:test_target1.test_target1_line_rate`` (periodic snapshots on, zero loss)
   * - DR-03
     - A partly filled buffer was never completed, and a ring reset or an AXI error erased written records uncounted.
     - serious
     - The buffer timeout and the ring reset complete the open buffer, and an error counts the failed and later
       bursts as lost.
     - ``rec:test_dma.test_quiet_feed``, ``rec:test_dma.test_ring_reset_mid_traffic``, ``rec:test_dma.test_bresp_error``, ``rec:test_dma.test_rresp_error``, ``dma:test_lh_rec_dma.test_quiet_feed``
   * - DR-04
     - One lost Delay_Resp left its Delay_Req outstanding for good, and the servo stayed in holdover.
     - serious
     - The outstanding Delay_Req expires at the next due time or a timeout, counted. The transmitter reports every
       request it abandons for want of a transmit sideband.
     - ``ptp:test_engine.test_unanswered_delay_req_expires`` (a Delay_Resp dropped, the next request sent and
       answered), ``ptp:test_engine.test_missing_transmit_sideband`` (a sideband withheld, the request abandoned and
       the next one completing), ``ptp:test_engine.test_lowered_timeout_ends_outstanding_request`` (a timeout
       lowered under an outstanding request, checked to the cycle)
   * - DR-05
     - A flush swept the table for 4,096 cycles with events held, so held events found their SOF entries overwritten.
     - serious
     - Slot state is in reset flops and clears in one cycle with no backpressure, and the frame tag is 16 bits.
     - ``rec:test_match.test_flush_and_resync_mid_traffic``, ``match:test_lh_ab_match.test_flush_and_resync_in_traffic``, ``top:test_stamp.test_stamp_stale_tags``, ``ts:test_lh_ts.test_stale_tags``,
       and for the tag width ``top:test_stamp.test_stamp_stale_tag_bits`` and ``ts:test_lh_ts.test_stale_tag_bits``
       (a tag that differs in any one of bits 6 to 15 is stale)
   * - DR-06
     - Pairing and SOF tables in RAM hold garbage after reset, which became bogus records.
     - serious
     - Slot states and SOF valid bits are reset flops.
     - ``top:test_reset.test_reset_mid_traffic``, ``rec:test_match.test_reset_mid_traffic``, ``match:test_lh_ab_match.test_reset_in_traffic``, ``ts:test_lh_ts.test_reset_mid_traffic``; every suite starts from a random initial state
   * - DR-07
     - Forwarding covered only back-to-back accesses, so A(s), another lookup, then B(s) lost A.
     - serious
     - Every write in the pipeline is forwarded at every distance, scrubber writes included.
     - ``match:test_lh_ab_match.test_gap_sweep``
   * - DR-08
     - Write-backs shared the 32 outstanding slots and unaligned buffers split bursts, so the bus fell short.
     - serious
     - Buffers are 256-byte aligned and at least 4 KB, and write-backs have 4 slots of their own.
     - ``rec:test_target1.test_target1_line_rate``, ``rec:test_dma.test_bad_descriptors``, ``dma:test_lh_rec_dma.test_line_rate_latency``
   * - DR-09
     - A third copy of a paired sequence installed and later aged out as a second record.
     - minor
     - The paired state is kept until the slot is reused.
     - ``match:test_lh_ab_match.test_late_and_duplicates``, ``rec:test_match.test_pairing_skew_gaps_duplicates``
   * - DR-10
     - A ring error or reset during a dump dropped dump records whose bins were already cleared.
     - minor
     - Histogram inputs are not granted while the ring is stopped, and discarded records are counted by source.
     - ``rec:test_dma.test_full_ring_with_snapshot``, ``rec:test_dma.test_ring_reset_in_dump``,
       ``dma:test_lh_rec_dma.test_hist_while_stopped``, ``dma:test_lh_rec_dma.test_ring_reset_mid_traffic``
   * - DR-11
     - The frequency estimate assumed one Sync interval even when a Sync was lost.
     - minor
     - The estimate scales by the spacing taken from the sequenceIds, through a table of reciprocals for spacings
       of 1 to 16.
     - ``servo:test_lh_servo.test_dr11_lost_sync``
   * - DR-12
     - A pending entry's 8-bit seconds could not be rebuilt across a large step.
     - minor
     - Across epochs the stamp is marked invalid.
     - ``rec:test_match.test_set_while_pending``, ``rec:test_match.test_far_set_rebuilds_pending_seconds``,
       ``match:test_lh_ab_match.test_step_while_pending``
   * - DR-13
     - A step in whole ns rounds by up to 0.5 ns, above the servo tracking target.
     - minor
     - Steps carry 16 bits of subns.
     - the counter side by ``tod:test_lh_tod.test_random_mix`` (steps with subns), the servo's steps by
       ``servo:test_lh_servo.test_dr13_step_subns``, and tracking of the floating-point servo through the lock from a
       step by the target 4 figures of ``sync:test_target2.test_target2_plus_50ppm`` and
       ``sync:test_target2.test_target2_minus_50ppm``
   * - DR-14
     - 40-bit bins updated every cycle wrap after 55 minutes.
     - minor
     - Counts saturate with a sticky flag.
     - ``hist:test_lh_hist.test_saturation``
   * - DR-15
     - After a write error on a burst of a full buffer, with the next buffer open, the full buffer later completed as
       done with 4,096 bytes it never received.
     - serious
     - After an error, unfinished buffers complete in ring order with the error flag, the failed one with the bytes
       before the failed burst and later ones with zero bytes.
     - ``dma:test_lh_rec_dma.test_bresp_error_ring_order``, ``rec:test_dma.test_bresp_error``
   * - DR-16
     - A queued loss record discarded by a ring reset or a failed write counted as one lost record, so the drops it
       reported vanished.
     - serious
     - A discarded loss record adds the count it carries to its source's loss count.
     - ``dma:test_lh_rec_dma.test_ring_reset_mid_traffic``, ``rec:test_dma.test_ring_reset_mid_traffic``
   * - DR-17
     - With a 1 s Sync interval and 50 ppm error, a Delay_Req half an interval after its Sync makes the first path
       delay 12.5 us wrong, and the delay average still holds 260 ns of it after 60 samples. A shortened Sync interval
       hides this.
     - serious
     - The servo takes its first frequency estimate from differences of the master-to-slave offset alone and starts
       the delay average with the first measurement made entirely after that correction.
     - ``servo:test_lh_servo.test_dr17_one_second``
   * - DR-18
     - A feed that lost line B made its scrubber retire aged entries at 0.94 per cycle while the other feed ran at
       line rate, overflowing the 16-entry record FIFO although the entries could have waited.
     - serious
     - The scrubber retires a pending entry only while the record FIFO plus the matcher's own records in flight is
       below half full, and pauses otherwise. A servo step under line-rate traffic later showed that this is not
       enough when the memory side falls behind, so the record writer also reports every matcher queue as full
       while its main FIFO holds 16 records or more.
     - ``match:test_lh_ab_match.test_scrub_pause``, ``dma:test_lh_rec_dma.test_scrubbers_behind_lookups``. Since
       steps no longer age the table, no top-level case reaches the second part.
   * - DR-19
     - A forward step larger than the age-out retired every pending entry at once. Their partners then installed as
       new entries and aged out later, so each message in the skew window gave two one-sided records instead of a
       pair, and at line rate the record rate doubled past the AXI budget. A backward step held age-out back.
     - serious
     - Entries keep their install time on a step-free elapsed count from the counter, and age-out compares that
       count, never the disciplined time.
     - ``system_steps:test_system_steps.test_servo_step_forward_keeps_pairs_under_line_rate``,
       ``system_steps:test_system_steps.test_servo_step_backward_keeps_pairs_under_line_rate``,
       ``system_steps:test_system_steps.test_register_steps_and_set_keep_pairs_under_line_rate``,
       ``match:test_lh_ab_match.test_forward_step_keeps_pairs``, ``tod:test_lh_tod.test_elapsed_step_free``
   * - DR-20
     - An install count at full resolution needed 37 bits to cover the largest age-out plus a scrubber round, which
       widened the payload into a third macro column in both matchers.
     - minor
     - The install time is kept in 12 bits at 1.024 us resolution, the age-out time is clamped to 2,097,151 ns, and
       the stamp's ns field is kept in 30 bits, so the payload stays at 128 bits in two macro columns and every
       wait below 4.19 ms compares exactly.
     - ``match:test_lh_ab_match.test_age_out_clamp_and_wrap``, ``match:test_lh_ab_match.test_age_out_boundary``
   * - DR-21
     - With entries outliving steps, 16 sets in a row bring the 4-bit epoch back to a pending entry's value, so its
       seconds were rebuilt from a bus that had moved by decades and the record claimed an exact stamp.
     - minor
     - The counter gives the elapsed count at the last step or set, and an entry installed before that 1.024 us
       slot is treated as from an older epoch, as is one installed in it when the step or set before the last one
       fell in the same slot.
     - ``match:test_lh_ab_match.test_sixteen_sets``, ``match:test_lh_ab_match.test_sixteen_sets_in_sixteen_slots``,
       ``match:test_lh_ab_match.test_two_changes_in_one_slot``, ``tod:test_lh_tod.test_elapsed_step_free``
   * - DR-22
     - A B-first pair across a step could have lost A's correct stamp if the cross-epoch rule had marked the whole
       record's stamp invalid.
     - minor
     - Only a stamp that comes from the table and crosses an epoch is marked not exact. An incoming message keeps
       its own stamp, and the skew is invalid across epochs.
     - ``match:test_lh_ab_match.test_pairs_across_step``, and the flag checks of the three tests of the
       ``system_steps`` suite under DR-19
   * - DR-23
     - A fast peer finished its exchange in 2 us and its sample entered the delay filter, and a second peer on the
       same segment answered the same Pdelay_Req 200 us later. A rule that only caught a second answer inside the
       first exchange let the servo keep the first peer's delay and bias every offset by the difference.
     - serious
     - A link delay sample is held until its request closes, at the next due time or the timeout, and is released
       only if exactly one responder answered.
     - ``pdelay:test_pdelay_meet.test_second_responder_after_two_step_peer``,
       ``pdelay:test_pdelay_meet.test_second_responder_after_one_step_peer``,
       ``pdelay_req:test_lh_ptp_pdelay_req.test_two_responders``
   * - DR-24
     - A flood of Pdelay_Req kept the responder's two slots full, and with our own Pdelay_Req last in the transmit
       order every one of our requests expired, so after a restart the servo waited for a first link delay for
       ever.
     - serious
     - The transmitter takes the Follow_Up first, then our own request, then the Pdelay_Resp.
     - ``pdelay:test_pdelay_meet.test_request_flood_from_restart`` (our request in every interval, samples into
       the servo, the discards counted), ``ts_tx:test_lh_ts_tx.test_request_order``, and
       ``sync_p2p_flood:test_p2p_flood.test_p2p_target2_flood_plus_50ppm`` (the same flood through a lock from
       +50 ppm, with the 2 ns target).
   * - DR-25
     - "Takes effect at a hard reset" could never select peer-to-peer, because a hard reset clears the register to
       end-to-end.
     - minor
     - The mechanism changes at a PTP restart, a hard reset returns the register and the mode in force to
       end-to-end, and both are readable.
     - ``pdelay:test_pdelay_meet.test_mechanism_write_restart_and_reset``,
       ``pdelay_req:test_lh_ptp_pdelay_req.test_mode_at_restart``
   * - DR-26
     - A portNumber write between a Pdelay_Resp and its Follow_Up gave the two frames different
       sourcePortIdentities, and the peer dropped the exchange. The requester compared responses with the register
       of the moment, and multi-word identity writes could be taken half done.
     - minor
     - The Follow_Up reuses its Pdelay_Resp's frame fields, the requester compares with the identity stored at its
       request, and the multi-word identity and address registers commit on their last word.
     - ``pdelay:test_pdelay_meet.test_identity_write_between_answer_frames``,
       ``pdelay:test_pdelay_meet.test_identity_write_between_request_and_response``,
       ``ts_tx:test_lh_ts_tx.test_follow_up_copy``, ``ts_tx:test_lh_ts_tx.test_multiword_commit``
   * - DR-27
     - A Pdelay_Resp or Pdelay_Req whose SOF time was marked invalid gave a t4 or t2 up to 4.8 ns wrong.
     - minor
     - Such a response is discarded and such a request is not answered, each counted.
     - ``pdelay:test_pdelay_meet.test_missing_receive_sideband``,
       ``pdelay_req:test_lh_ptp_pdelay_req.test_epoch_and_sof``, ``pdelay_resp:test_lh_ptp_pdelay_resp.test_refusals``
   * - DR-28
     - With minus t2's subns in the Pdelay_Resp correction, an 802.1AS requester (the Follow_Up's correction less
       the Pdelay_Resp's) saw the turnaround too long by twice t2's subns.
     - minor
     - The Pdelay_Resp correction is 0 and the Follow_Up carries the request's correction plus t3's subns minus
       t2's subns, which is exact under both readings.
     - ``pdelay:test_pdelay_meet.test_follow_up_correction``,
       ``model:dv.model.tests.test_pdelay_model.test_corrections_under_both_conventions``,
       ``pdelay_resp:test_lh_ptp_pdelay_resp.test_answer_fields``
