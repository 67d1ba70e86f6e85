Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate one-line test bugs in the RTL. Each one is applied to
a copy of the tree under ``build/``, never to the product files, and the copy is run against the unit suite that
the row names. A mutant is killed when a test fails, an assertion fails or the testbench's cycle watchdog fires. A
build error or a wall-clock time-out is not a kill. The table measures the tests, so a mutant that survives means a
test is missing, unless the change cannot be seen at any port.

On the release commit named in the README, ``make -j2 mutants`` killed 34 of the 41 rows, each with its named test,
proved the 5 equivalent rows again, kept the 2 waivers and left no row alive, in 12.1 minutes of wall time.
The twelve rows of the third draw came after that release. On the current tree they were run on their own as
``make mutants`` runs them, with ``dv/mutants/run.sh --table dv/mutants/mutants.tsv --ids 'M45 M46 M47 M48 M49 M50
M51 M52 M53 M54 M55 M56' --jobs 2``, which killed 11 rows with their named tests and proved M47 equivalent again in
59 seconds of wall time.

How the table was drawn
-----------------------

``dv/mutants/draw.sh`` drew the first 30 lines once, before any run, over the units built then (seed 1982). When the
timing-path units were built, a second draw added 14 rows on their folders alone (``--under rtl/ptp --under
rtl/servo --under rtl/pps``, seed 2026), M31 to M44, committed before any of them ran. A third draw added 12 rows on
the peer delay unit's files (``--count 12 --seed 2027`` with one ``--under`` for each ``rtl/ptp/lh_ptp_pdelay*.sv``),
M45 to M56, again committed before any run. ``mutate.py`` now numbers new rows after the highest id in the table,
because the rows that left it would otherwise have had their ids given out again. Rows are not edited afterwards
except for their ``status`` and ``test`` columns and, where the RTL moved, their place. The script lists every candidate line of ``rtl/**/*.sv`` outside the packages, the
assertion blocks and the reset tests, splits the lines into control lines (conditions, handshakes, state,
counters and comparisons) and datapath lines, and draws 15 from each with ``shuf`` fed by a fixed random
stream. Each line then gets the first fault from a fixed operator list that applies to it (``==`` and ``!=``
swapped, ``<`` to ``<=``, ``+`` and ``-`` swapped, ``&&`` and ``||`` swapped, an inverted ``if``, ``1'b0`` and
``1'b1`` swapped, a dropped ``!`` or a dropped ``&&`` term). The build page describes the scripts.

The first run of ``make mutants-ci`` killed 22 rows and left 8 alive. For each survivor we either added a
directed test that the mutant fails, or showed with eqy (Yosys's equivalence checker) that no port of the unit
can see the change. A proof has one ``.eqy`` file per row in ``dv/mutants/equiv``, and
``dv/mutants/equiv/run.sh`` builds the unchanged RTL and a mutated copy side by side and runs eqy on them::

   dv/mutants/equiv/run.sh --table dv/mutants/mutants.tsv --ids 'M05 M21 M26 M40 M42 M47' --out build/equiv

Yosys reads both copies through its slang front end with ``SYNTHESIS`` defined, so the units' own assertions
are left out, and the register file macros are black boxes compared at their pins. eqy cuts the two designs at
every pair of signals with the same name and proves each piece on its own with SymbiYosys's PDR engine. Where the mutated register itself differs in states that no port can see, the
``.eqy`` file keeps that register and the signals that qualify it out of the matching, so the piece that
contains it is proved over time. As a check that such a proof can fail, the M21 setup run against a mutant of
the neighbouring ``chk_valid_r`` reset value reported two pieces not equivalent.

A proof reads its top with the hierarchy kept and turns every unit that the mutant leaves unchanged into a
black box, so only the mutated module and the units above it are compared as logic. The boxes are the same
in both copies and eqy compares them at their pins, so this is no weaker than comparing them inside. A proof
that needed their behaviour would fail rather than pass. This keeps the number of pieces small, which sets the
run time, because each piece is a SymbiYosys run of its own of about a second. Before this, the ``M05``
proof on the whole record writer had 750 pieces and ``M40`` ran for over 15 minutes. The ``M05`` setup
with its boxes, run against a visible mutant of the line that registers the error flag, reported the error
count, code, flag and event pieces not equivalent. The ``M47`` setup, run against ``slot_signed <= 1``, which moves an
interval exponent of 1 to 0, reported the ``slot`` piece not equivalent.

Outcomes
--------

Each drawn row now runs against one test at seed 1, the one its ``test`` column names, instead of its whole
suite at both seeds. The column holds the shortest test that killed the row when the row ran against its whole
suite at seed 1 (``run.sh --find``), measured by that test's time in the unchanged run, and ``make mutants``
confirms on every run that this test alone still kills it. A row whose column holds ``-`` runs its whole suite at
every seed as before. The build page gives the commands.

"Killed" below names the first test that failed in the run of ``make mutants-ci`` with whole suites. Rows M20 and M28 are killed
by tests added after the first run of the first draw, as M22 was before its line went, and M39 by a test added after
the first run of the second. For M45 to M56 it names the first test that failed when ``run.sh --find`` ran each row
against its whole suite at seed 1. The existing tests killed eleven of them there, and the one survivor (M47) was
proved equivalent, so no test was added for the third draw.

.. list-table::
   :header-rows: 1
   :widths: 6 30 20 44

   * - Row
     - Fault
     - Outcome
     - Evidence
   * - M01
     - ``lh_tsu``: timing transmit valid tied high
     - left the table
     - killed while the transmit stream was tied off; the line went when the transmitter was wired in
   * - M02
     - ``lh_tod_step``: a step alone counted as refused
     - left the table
     - killed by ``test_lh_tod.test_step_and_set_at_rollover``; the line went when servo steps joined the refusal
       count
   * - M03
     - ``lh_csr_axil``: a held write address never released
     - killed
     - ``test_lh_csr.test_register_access``
   * - M04
     - ``lh_rec_dma_fetch``: descriptor reads issued only at the tail
     - killed
     - ``test_lh_rec_dma.test_quiet_feed``
   * - M05
     - ``lh_rec_dma_fetch``: error address and response loaded on every response and on a non-OKAY RRESP
       while RVALID is low
     - proved equivalent
     - ``M05.eqy`` on ``lh_rec_dma``. The loaded address and response are only read in the cycle after an
       error response, and both versions load them on that response.
   * - M06
     - ``lh_match_table``: write enable inverted
     - killed
     - table assertion in ``lh_match_table``
   * - M07
     - ``lh_hist_array``: forward flagged without a valid bin stage
     - waived
     - See the waivers below. ``M07.eqy`` on ``lh_hist`` proved 2,219 of its 2,223 pieces and left 4 undecided.
   * - M08
     - ``lh_ab_match``: late test inverted
     - killed
     - ``test_lh_ab_match.test_gap_sweep``
   * - M09
     - ``lh_rec_dma_cpl``: tracker FIFO pushed when idle
     - killed
     - tracker assertion in ``lh_rec_dma_cpl``
   * - M10
     - ``lh_ab_match``: aged-by-sequence count decremented
     - killed
     - ``test_lh_ab_match.test_gap_sweep``
   * - M11
     - ``lh_tod``: UTC offset write inverted
     - killed
     - ``test_lh_tod.test_reset_and_count``
   * - M12
     - ``lh_hist_array``: overflow bin test inverted
     - killed
     - ``test_lh_hist.test_random_traffic``
   * - M13
     - ``lh_lane_route``: output register loads only when empty and ready
     - killed
     - ``test_lh_lane_route.test_round_robin_order``
   * - M14
     - ``lh_rec_dma``: B and descriptor errors swapped in the error record
     - killed
     - ``test_lh_rec_dma.test_bresp_error_ring_order``
   * - M15
     - ``lh_fifo``: storage enable inverted (the line that held the push before the late-push style was merged in)
     - killed
     - ``test_lh_common.test_fifo_reset_first_cycle``
   * - M16
     - ``lh_rec_dma_burst``: data bursts in flight counted down on issue
     - killed
     - burst assertion in ``lh_rec_dma_burst``
   * - M17
     - ``lh_msg_stamp``: the multiple for six byte times off by one LSB
     - killed
     - ``test_lh_ts.test_random_traffic``
   * - M18
     - ``lh_tod``: slew step added instead of taken off
     - killed
     - ``test_lh_tod.test_negative_slew_across_rollover``
   * - M19
     - ``lh_tod_counter``: ``pub_ns_carry_r`` reset high
     - killed
     - ``test_lh_tod.test_reset_and_count``
   * - M20
     - ``lh_rec_dma``: ARLOCK high (exclusive reads)
     - killed
     - ``test_lh_rec_dma.test_quiet_feed``. The memory model now checks ID, burst, lock, cache and protection
       on every AR and AW handshake against the record writer's specification, with normal access required.
   * - M21
     - ``lh_tod_step``: ``chk_set_r`` reset high
     - proved equivalent
     - ``M21.eqy`` on ``lh_tod_step``. Every read of ``chk_set_r`` is qualified by ``chk_valid_r``, which is
       only set in the cycle after ``chk_set_r`` is loaded.
   * - M22
     - ``lh_ab_match``: an entry stamped exactly at the age-out cutoff counted as aged
     - left the table
     - killed by ``test_lh_ab_match.test_age_out_boundary``; the line went when age-out moved from the bus time
       to the elapsed count, which has no cutoff compare
   * - M23
     - ``lh_ts_sub``: second added the wrong way
     - killed
     - ``test_lh_common.test_ts_sub``
   * - M24
     - ``lh_rec_dma``: loss loop runs one pass past ``N_FEEDS``
     - waived
     - See the waivers below. ``M24.eqy`` on ``lh_rec_dma`` passes.
   * - M25
     - ``lh_ts_add``: interval ns subtracted
     - killed
     - ``test_lh_common.test_ts_add``
   * - M26
     - ``lh_rec_dma_cpl``: credit loop runs one pass past ``N_REC_SRC``
     - proved equivalent
     - ``M26.eqy`` on ``lh_rec_dma_cpl``. The extra pass writes an element past the end of the credit weights,
       and such a write is ignored.
   * - M27
     - ``lh_rec_dma_cpl``: done event reset high
     - killed
     - ``test_lh_rec_dma.test_quiet_feed``
   * - M28
     - ``lh_ab_match``: window base one ahead of H instead of one behind, for a scrub right after H moves
     - killed
     - ``test_lh_ab_match.test_scrub_after_high_moves``, which runs a scrub visit in the cycle behind the lookup
       that moves H, to an entry in the window on either side of H's low bits and one just outside it
   * - M29
     - ``lh_ab_match``: lookup and scrub swapped in the read stage
     - killed
     - ``test_lh_ab_match.test_gap_sweep``
   * - M30
     - ``lh_ts_rx``: missing-sideband flag reset high
     - killed
     - ``test_lh_ts.test_random_traffic``
   * - M31
     - ``lh_servo_seq``: an update run ends only on an initialization and an abandon together
     - killed
     - ``test_lh_servo.test_restart_and_enable``
   * - M32
     - ``lh_servo``: a step command sent whenever the servo is enabled
     - killed
     - ``test_lh_servo.test_dr17_one_second``
   * - M33
     - ``lh_pps``: the seconds-are-zero flag inverted
     - killed
     - the unit's own assertion, in ``test_lh_pps``
   * - M34
     - ``lh_ptp_engine_arith``: stage 2 valid reset high
     - killed
     - ``test_lh_ptp_engine.test_one_step``
   * - M35
     - ``lh_servo_seq``: a multiply step ends without waiting for the product
     - killed
     - the multiplier's assertion, in ``test_lh_servo``
   * - M36
     - ``lh_servo_core``: lock taken whenever the servo is not locked
     - killed
     - ``test_lh_servo.test_dr17_one_second``
   * - M37
     - ``lh_ptp_engine_rx``: Delay_Req delay slot test inverted
     - killed
     - ``test_lh_ptp_engine.test_request_delay``
   * - M38
     - ``lh_ptp_engine_arith``: correction sum carries a one into bit 32
     - killed
     - ``test_lh_ptp_engine.test_one_step``
   * - M39
     - ``lh_servo_operands``: outlier floor compare off by one LSB
     - killed
     - ``test_lh_servo_bounds.test_outlier_floor``, added for it, which sends offsets one LSB inside, at and one LSB beyond every compare's boundary
   * - M40
     - ``lh_servo_seq``: ``hold_run_r`` reset high
     - equivalent
     - ``M40.eqy`` on ``lh_servo``. Every read of ``hold_run_r`` is qualified by ``running_r``, which resets low and is set only in the cycle that loads ``hold_run_r``.
   * - M41
     - ``lh_ts_tx``: the sideband window armed in reset
     - killed
     - the unit's own assertion, in ``test_lh_ts_tx``
   * - M42
     - ``lh_pps``: ``lock_gate_r`` reset high
     - equivalent
     - ``M42.eqy`` on ``lh_pps``. The gate is read only together with ``enable_r``, which resets low and loads from the settings in the same cycle.
   * - M43
     - ``lh_pps``: the pulse register reset high
     - killed
     - ``test_lh_pps.test_pulse_position_nominal``
   * - M44
     - ``lh_ptp_parse``: the frame age counter stuck
     - killed
     - ``test_lh_ptp_parse.test_format_matrix``
   * - M45
     - ``lh_ptp_pdelay_resp``: Follow_Up correction loaded in every cycle but the one of its high-half sum
     - killed
     - ``test_lh_ptp_pdelay_resp.test_answer_fields``
   * - M46
     - ``lh_ptp_pdelay_req``: the port identity of a request loaded only while one is held
     - killed
     - ``test_lh_ptp_pdelay_req.test_identity_change``
   * - M47
     - ``lh_ptp_pdelay_req``: an interval exponent 28 + L of exactly 0 taken as below the range
     - proved equivalent
     - ``M47.eqy`` on ``lh_ptp_pdelay``. Both branches give ``slot`` the value 0 when 28 + L is 0, so the timer
       reload is the same for every ``PDELAY_INTERVAL``.
   * - M48
     - ``lh_ptp_pdelay_req_calc``: stage 5 valid reset high
     - killed
     - ``test_lh_ptp_pdelay_req.test_two_step_exchange``
   * - M49
     - ``lh_ptp_pdelay_req``: the idle state asks for a request whenever none is due
     - killed
     - ``test_lh_ptp_pdelay_req.test_two_step_exchange``
   * - M50
     - ``lh_ptp_pdelay_req``: the test for a second responder inverted at the outcome
     - killed
     - ``test_lh_ptp_pdelay_req.test_two_step_exchange``
   * - M51
     - ``lh_ptp_pdelay_req``: ``CNT_MULTI`` never counted
     - killed
     - the requester's ``a_eval_onehot`` assertion, in ``test_lh_ptp_pdelay_req.test_two_responders``
   * - M52
     - ``lh_ptp_pdelay_req``: a repeated Follow_Up not counted as a duplicate
     - killed
     - the requester's ``a_msg_counted`` assertion, in ``test_lh_ptp_pdelay_req.test_duplicate_and_stale``
   * - M53
     - ``lh_ptp_pdelay_req``: the due bit reset high
     - killed
     - ``test_lh_ptp_pdelay_req.test_two_step_exchange``
   * - M54
     - ``lh_ptp_pdelay_req``: t1 taken as known at reset, at a restart and at every take
     - killed
     - ``test_lh_ptp_pdelay_req.test_two_step_exchange``
   * - M55
     - ``lh_ptp_pdelay_req``: a response with an invalid SOF time not counted
     - killed
     - the requester's ``a_msg_counted`` assertion, in ``test_lh_ptp_pdelay_req.test_epoch_and_sof``
   * - M56
     - ``lh_ptp_pdelay_req``: every decided answer taken as a new Follow_Up
     - killed
     - ``test_lh_ptp_pdelay_req.test_two_step_exchange``

Waivers
-------

**M24.** The extra pass of the loop sets the lost-record input of source 2 (the first histogram source) from
bit 2 of the two-bit matcher loss flags, a read past the end of the vector. The language gives that read the
value 0 in two-state simulation and X in four-state simulation. Yosys took the X as 0 when it read the mutant, and eqy
proved the unit equal under that reading (``M24.eqy``, every piece proved). In a four-state simulation, however,
``cnt_lost`` of source 2 would turn unknown one cycle after reset, so the change is not invisible at every port
in every semantics. No unit suite can see it, because every suite runs the unit in two-state with a random
start. We waive the row rather than call it equivalent.

**M07.** Without the ``bin_valid_r`` term, ``read_fwd_r`` can be set in a cycle after the bin stage was
empty, when the stale bin registers happen to equal the bin being read. In the cycle where that forward is
used, ``read_valid_r`` is low, because it follows the empty bin stage, so no count, total or saturation flag
is written. The wrong ``last_count_r`` it leaves is overwritten in the next cycle, in which no forward can be
flagged. So we expect no port to see the change. eqy proved every count word and total of both histograms
equal, with the write stage kept out of the matching and SymbiYosys's PDR engine on the pieces that temporal
induction could not close. The four pieces of the saturation flags (``sat_r`` of both banks in both
histograms) were still undecided after 38 minutes of PDR and were stopped. Plain k-induction cannot close them,
because a run of forwards to one bin whose writes are masked by a dump clear keeps an unreachable difference in
``last_count_r`` alive for any length. Since the proof is incomplete, the row is waived.

Rows proved equivalent have the status ``equivalent`` in the table, and waived rows the status ``waived``.
``dv/mutants/run.sh`` skips waived rows and proves the equivalent rows again with eqy on the current tree instead
of simulating them, so a change to the RTL that makes one of them visible fails ``make mutants``. ``make
mutants-ci`` passes ``--no-reprove``, because the five earlier proofs take about 13 minutes of CPU together, M47
about a minute more, and CI has to fit two cores. CI then reports them as equivalent by an earlier proof, and a change to the RTL of those units is caught
only by the next ``make mutants``. The lines of
M17 and M30 moved when the receive unit and the stamper were reworked for short resets, and many rows moved again
when units were pipelined for timing margin. ``mutate.py relocate`` moves a row to the one line of its file, or of
its folder when a module was split, that still holds its old text. Three rows follow a line whose operands were
renamed by that work, with the same operator fault on the renamed text: M18 (``step_amount`` became
``step_amount_r``), M35 (``mul_done`` became the port ``i_mul_done`` when the servo's sequencer was split out) and
M39 (``alu_cin`` became the port ``o_alu_cin`` of the operand module). M29 moved when the matcher took its
elapsed count, and M31, M32, M35, M36 and M40 when the servo began to hold an update back for a bus step in its
commit cycle. M01, M02 and M22 left the table because their lines are gone, so the table holds 53 rows, 27 from the
first draw, 14 from the second and 12 from the third.

The equivalence proofs use SymbiYosys's PDR engine alone. The ``.eqy`` files first also had a ``sat`` strategy,
which eqy runs as a temporal induction whose base cases, with the options it passes on this machine's Yosys, are
never checked: it reported a visible reset-value fault of the pulse-per-second unit as equivalent, where the
SymbiYosys strategy found the difference. That strategy was removed from every file, each proof now joins the bits
of a signal into one piece, and M05, M21, M26, M40 and M42 were proved again without it.
