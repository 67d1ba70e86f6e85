Test plan
=========

Every test is a cocotb test run by ``make test`` on the simulator at fixed seeds, from a random initial state of the
modules under test, with the assertions in the RTL enabled. A test fails on a wrong value, on a failed assertion and
on its cycle watchdog. Expected values come from the Python model in ``dv/model`` or, in a unit testbench, from that
unit's own model, both written from the specification.

We test at two levels. The hard units (the counter, the matcher and the record writer) and the smaller ones each have
a testbench of their own under ``dv/unit``, which checks every output cycle by cycle. The top-level suites under
``dv/tests`` drive the block through its ports only, as the MACs, the feed handler, the memory and software would.

Invariants
----------

The three invariants of the block are checked wherever a test can see them.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - Time never goes backward except on a commanded step or set.
     - The counter's own assertion, the counter testbench against its model every cycle, the stamp scoreboard of the
       top suite (per port, within one epoch), and successive full-time register reads.
   * - Each message gets exactly one stamp and at most one pairing record.
     - The top-level stamp scoreboard (one stamp per accepted event, 4 cycles later, in order), the matcher
       testbench's per-message record count, and the record suite's comparison with the matcher model.
   * - No record disappears without a counted loss record.
     - Every record-writer test, unit and top level, checks that records produced equal records delivered plus the
       drops reported in delivered loss records plus the lost counters, per source.

Cases
-----

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - phase step and negative slew across the second rollover
     - ``tod:test_lh_tod.test_negative_slew_across_rollover``, ``top:test_stamp.test_stamp_negative_slew_across_rollover``,
       ``top:test_stamp.test_stamp_phase_step_mid_traffic``
   * - sequence wrap with line B arriving after age-out
     - ``rec:test_match.test_wrap_with_b_after_age_out``, ``match:test_lh_ab_match.test_age_out_across_wrap``
   * - a full record ring in the same cycle as a histogram snapshot
     - ``rec:test_dma.test_full_ring_with_snapshot`` (the snapshot is requested once drops are seen, so the cycle is
       not exact), ``dma:test_lh_rec_dma.test_hist_while_stopped``
   * - each reset alone, in mid-traffic, and an access in the first cycle after it ends
     - ``top:test_reset`` (hard reset), ``stress_short:test_short_reset`` and the ``test_short_resets`` tests of the
       receive, register and counter testbenches (hard resets of one and two cycles), ``rec:test_match.test_flush_and_resync_mid_traffic`` (matcher flush and
       resync), ``rec:test_dma.test_ring_reset_mid_traffic`` (ring reset), and the unit testbenches' reset tests
   * - line rate with 1 us memory latency (target 1)
     - ``rec:test_target1.test_target1_line_rate``
   * - everything at once, with the three invariants checked and records compared with the models
     - ``stress:test_stress.test_stress`` (three seeds, with zero, one and two hard resets)
   * - the design-review rows
     - the last column of the design review table

Cases for the units not built yet
---------------------------------

These are written down now so that the timing-path units land with them.

* A phase step while a Follow_Up is in flight: the measurement is discarded and counted, and the next one is used.
* A Delay_Resp addressed to another port identity: discarded and counted, and the outstanding Delay_Req still
  completes or expires.
* One lost Delay_Resp and one missing transmit sideband: the next measurement completes (DR-04).
* A lost Sync during acquisition: the frequency estimate still meets the lock target (DR-11).
* A 1 s Sync interval, 50 ppm error and a Delay_Req half an interval after its Sync, run in the servo model and in a
  servo unit test with the real interval: the offset is within 2 ns after 64 intervals (DR-17).
* Every Delay_Req the block sends decodes in tshark's PTP dissector.
* Targets 2, 3 and 4 (lock from 50 ppm, RMS offset under +-8 ns delay variation, tracking the floating-point servo).

Cover points
------------

Line and branch coverage is measured in Verilator by ``make coverage`` (see the coverage page). The cover points of
this plan are the cases above, each of which is a named test, so a passing ``make test`` run hits all of them.
