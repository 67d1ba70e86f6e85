Known issues
============

This page lists the features not built yet, the checks not run, the weaknesses we know of, and every test that is
known to fail. A known failing test also appears in ``dv/known_issues.txt``, so that ``make test`` reports it without
failing.

Features not built
------------------

Every unit of the plan is built, and so is the peer delay mechanism, the first piece of the later work that the
requirements list. The rest of that work (one-step Sync with egress correction, dual timing ports, best-master
selection, 100GbE ports) is not built.

Checks not run
--------------

* ``make pnr`` lays out the block unit by unit (19 layouts), with two units past 40,000 cells at a smaller size
  (the build page). The matcher is laid out whole at full size.
* Port minimum delays are referenced to one flop's clock pin of each unit, so skew inside the unit (8 to 26 ps in
  four units) is not covered. Where an input feeds a macro pin directly, as the matcher's sequence input feeds the
  payload's read address, the sending unit's output check is 21 ps short of the macro's 50 ps hold time. Hold
  uncertainty stays at 20 ps: at 50 ps, ``lh_rec_dma_intake`` added 16,693 hold buffers and still missed hold by
  7.4 ps at BC.
* ``make gls`` simulates the synthesized netlist of the whole block without timing, not a routed one, because the
  block is laid out unit by unit.
* The whole-design synthesis moves a unit's slack by up to about 400 ps between runs in which the unit's own text
  did not change. The PTP parser kept between 34.2 and 438.3 ps in such runs. ``make synth`` therefore warns of a
  unit under the 150 ps margin and does not fail on it.
* The synthesis tool's layout estimate, which ``make synth`` requires to meet the clock, treats the whole design as
  one flat die, while the block is laid out unit by unit. A miss there can fail the target where every unit's own
  layout meets the clock.
* A synthesis of the matcher alone (``make synth SYNTH_TOP=lh_ab_match``, with a file list of the package, the common
  units and the matcher) fails the check with negative slack. Bits 136 and 137 of the record stage's ``first_r`` and
  ``second_r``, on the seconds rebuild from ``req_r``, miss by up to 68.7 ps. In the whole design the same endpoints
  keep at least 344.3 ps, and the matcher's layout on the release commit met the clock. Only the whole design is the
  sign-off of ``make synth``.
* Before placement the reset is one unbuffered net from its port to every flop and to the reset gating of the valid
  outputs, so ``make synth`` leaves the paths from ``i_rst_n`` out (``syn/synth_whole.sdc``, with the reason). The
  routed units keep the reset timed and report it (the build page).
* CI runs ``top`` and ``rec_long`` at seed 1 and ``stress`` at seeds 1 and 2, fewer seeds than ``make test``, and
  leaves ten proof tasks to ``make formal``, to keep its length within its limits. The release commit ran every
  seed and every task.
* CI held to two cores took 50.7 minutes (99.4 core-minutes) on the commit that the README names for the sign-off
  fixes, and 21.6 minutes on six cores beside it (the build page). The same run took 1.44 times as much CPU on
  another machine of the same kind on the release commit, which would make about 73 minutes of the 90 allowed on
  two cores. No eight-core run of that commit was made alone on the machine.
* On a later commit with the same tests, CI took 1.77 times that CPU: 90.6 minutes held to two cores (176.3
  core-minutes), over the 90-minute limit, and 37.5 minutes alone on eight cores (258.6 core-minutes), over the
  30-minute limit (the build page). CI was not shortened for it.
* With cocotb attached, the simulator never leaves its event-driven form, which costs about 0.2 ms a cycle on the
  whole design, while its compiled forms run the same harness without cocotb about 40 times faster. It hands a run
  over to a compiled form only while no library loaded beside the run has made a system call that it cannot
  repeat, and the Python interpreter and cocotb's imports make several such calls at time 0 (``gettid``, ``getpid``,
  ``epoll_create1`` and ``setfsuid``). No option of the simulator that we tried lifts this. The calls could only be
  hidden from the simulator, which would go round its own rule for matching results. The closed-loop suites
  therefore run in Verilator's compiled form in ``make test`` (the README's testing section), where about half of
  their CPU is the bench's Python, and every other suite keeps this cost. The tools page gives the measurements
  (section on the simulator with cocotb).
* The record writer's own logic and the paths between its sub-units are laid out only at the smaller sizes of its
  whole layout (matcher queues of 4, a main FIFO of 16, 8 data bursts in flight). At full size each sub-unit is laid
  out alone, with the block's port budgets rather than those of its neighbours. No test runs the record writer at
  the smaller sizes, where it is only proved equal to its routed netlist.

Weaknesses
----------

Peer delay:

* We do not measure the neighbour rate ratio. A rate difference r between the peer and us puts r times the
  turnaround over two into each link delay sample, 0.5 ns for a 10 us turnaround and 100 ppm (the peer delay
  section). In the closed-loop runs the peer's turnaround is a few microseconds and the rate error falls below
  1 ppm once locked, so the error there is far below a picosecond.
* The transmitter's ready outputs are combinational from the request valids, as the interface defines them. Its own
  synthesis estimate put that port-to-port path 6 ps inside the clock when the unit was synthesized alone. The
  routed transmitter keeps 354.8 ps on its worst path, and the engine's peer delay valids come from flops gated
  with its clear.
* A Delay_Req pulse that meets the take of a Follow_Up is refused and counted (``CNT_REFUSED``), and the engine
  then recovers only at its own expiry. The two can meet only around a change of mechanism, because end-to-end mode
  sends no Follow_Up.
* A Follow_Up request without an ok Pdelay_Resp report before it would wait for ever. The responder never makes
  one, which its proof shows, but the transmitter itself does not drop such a request.
* A burst of Sync measurements less than about 160 cycles apart keeps ending the servo's link sample runs, so a
  sample can wait and be replaced (counted in ``SERVO_CNT_LINK_DROP``). Syncs are at least 5,086 cycles apart in the
  simulation interval and far more at real intervals.
* Most of the mutant rows of the requester are killed by the unit bench's per-cycle counter comparison or by the
  requester's own assertions rather than by a test aimed at their line.
* The requester's unit bench has a model of the rules written by the requester's designer. The top-level suites
  ``pdelay`` and ``sync_p2p`` compare the block with the reference model, which was written from the specification
  by a verifier who did not read the RTL.
* ``make gls`` runs a pairing run and an end-to-end PTP exchange on the synthesized netlist, not a peer delay
  exchange.
* The transmitter's two source files hold 681 and 638 lines, counting declarations and assertions, close to the
  point at which a module is split.

Other units:

* A message event accepted in cycle *a* takes the byte time of cycle *a* - 2 (stamper section), so one accepted in
  the first two cycles after a one-cycle reset, or in the first cycle after a two-cycle reset, takes the byte time
  from before the reset, which at power-up is arbitrary. Such a stamp is always flagged ``sof_bad``, because no SOF
  can have been captured since the reset, but its value differs from that of the same event after a reset of three
  cycles or more, which takes the reset value.
* ``a_addend_in_range`` in the servo checks nothing while ``ADDEND_MIN`` is above ``ADDEND_MAX``. The clamp then
  writes one of the two bounds, which a scratch test saw but no committed test checks.
* The one-cycle power-up tests of the top level and the pulse-per-second unit run first in their suites, so the
  longer power-up resets of the other tests there no longer start from the random state.
* The peer delay rules for ``enable`` low (the timer restarts and the sample-seen bit clears) and for a restart one
  or two cycles before an outcome's counter moves are written from the RTL. No test drives these cases.
* While the record writer's main FIFO holds 16 records or more, both scrubbers pause, also while the ring has no
  free buffer. Pending entries then wait, and their age-out takes effect only when the backlog has drained.
* The matchers age entries on the elapsed count in 1.024 us slots and compare every wait below 4.19 ms exactly. An
  entry whose wait passes 4.19 ms (behind a long scrubber pause, or with the scrubber off and no later message in
  its slot) reads young again and is retired up to 4.19 ms late. The mark-age part of the exactness rule likewise
  holds only while the last step or set is less than 4,096 slots back.
* Two or more steps or sets within one 1.024 us slot mark every table entry installed in that slot not exact, with
  its skew invalid. This is the safe side of the exactness rule. Exactness also judges an entry by its install
  slot, not by the time of its stamp, so a message stamped before 16 steps or sets and installed after the last of
  them (in a later slot, or in that change's slot when it is alone there) would keep an exact stamp in the wrong
  epoch. The lane FIFOs hold a message for far less than 16 steps take.
* The matcher sees a new step or set by a change of the mark. With a rate addend below 1 ns per cycle, two changes
  shown at the same count would be seen as one.
* The elapsed count's carry from its low to its high 32 bits (after about 4.3 s) and its wrap at 2^64 ns are reached
  by no simulation. Only the counter proof's induction covers them.
* In the formal simulation the matcher's scrub visits find a pending entry only a few times a seed and retire none
  by age. The matcher's unit tests check both outcomes.
* The record writer's ring-size register loads from ``RING_LOG2`` during a hard reset instead of a constant, so a
  size held through reset never changes. After a one-cycle reset it holds the size from before the reset (unknown
  at power-up) for one cycle, while the ring is unused and the indices it masks are zero.
* The top-level ring-size tests reach register writes at most every three cycles, as the register bus allows, so
  the section's case of a tail write in the cycle right after a new size arrives is checked only in the record
  writer's unit tests. A ``RING_LOG2`` write in the cycle a ring reset ends is not tested at the top.
* ``RING_HEAD`` moves on in the cycle after the write-back's B handshake, as the record writer's section now gives.
  ``dma:test_lh_rec_dma.test_irq_count_lowered`` checks it to the cycle, and so does the top-level placement monitor
  of ``rec:test_ring_size`` for every head read it sees. Only a read in the cycle of a response or the cycle after
  it can show a head that moves a cycle early or late. Software's polls every 40 cycles give few of those (4 of
  260 reads in ``test_wrap_32`` at seed 1), and ``test_head_read_at_every_response``, which reads the head back to
  back, gives 13 of 761 reads, for 34 write-backs.
* The completion interrupt compares its pending count with ``IRQ_COUNT`` in every cycle, so lowering ``IRQ_COUNT``
  to the pending count or below pulses at once, and the count never passes 254. The record writer's testbench
  checks both (``test_irq_count_lowered``). At the top, ``rec:test_irq.test_irq_count_lowered`` lowers
  ``IRQ_COUNT`` below the pending count, to it and to 0, but no top-level test reaches 255 pending completions.
* After a ring reset the top-level harvester can read completions of leftover descriptors of the old ring. They are
  marked not written back and are not counted, but the harvester's own completion count then runs above
  ``CNT_COMPLETIONS``.
* The record writer's memory-side tests check ``evt_done`` only at an ``IRQ_COUNT`` of 1 with ``IRQ_TIME`` off,
  and they wrap the ring only at sizes up to 16. They check that no data burst or descriptor read is first
  presented later than two cycles after an error response, the latency the record writer's section now gives,
  and ``test_lh_rec_dma.test_error_stop_latency`` checks the state and both channels around one write and one
  read error to the cycle. At the top, the memory model checks the same limit after every error response, in the
  tests that inject errors (``rec:test_dma.test_bresp_error``, ``rec:test_dma.test_rresp_error``, the error case
  of ``rec:test_ring_size`` and the ``stress`` suite). ``rec:test_irq`` checks the interrupt at other settings,
  and ``rec:test_ring_size`` wraps rings of 32 and 64, both with a memory of fixed latency.
* Drops cannot be seen from the ports. The top-level check places each loss record's first and last drop time on
  cycles of the record writer's copy of the time bus, and checks their order, the epoch of the later one and the
  order between the loss records of a source. It does not check that drops happened in those cycles. A loss
  interval may span a step, so after a backward step its first drop time can be later than its last.
* A message stamped from an invalid SOF entry (for example just after a hard reset) has a stamp of its end offset
  alone in the decision epoch, as the stamper's section gives, and the reference model expects exactly that in the
  stamp and in the record. At the top, ``rec:test_match.test_reset_mid_traffic`` makes such records on purpose and
  compares them with the model (two pairs and four one-sided records a feed), and ``top:test_reset.test_reset_mid_traffic``
  compares the two pairs it makes of such copies with the matcher model. Every top-level test compares the stamps
  themselves, and ``top:test_stamp_corners`` checks the latency and flags of its records. Whether a top-level test
  reaches such an entry across a step was not checked.
* After the ring is enabled, the first descriptor read takes the memory's read latency. Matcher records offered
  before it returns fill their queues and are then dropped and counted, as specified. The line-rate test waits three
  read latencies before it starts traffic.
* At the top, the merged-request path of the histogram snapshot is checked by ``top:test_hist_top`` with a dump
  held by a stopped ring, for its merged count, ``CNT_MERGED`` and ``STATUS``. The header of a snapshot that waited
  for a dump is checked to carry a time at or after its request, not an exact time. Merged requests from the period
  timer are checked only in the histogram testbench.
* A bin count saturates at 2^40 - 1 in the built block, so no top-level test reaches the saturation of a bin or of a
  total. The top-level tests check only that both saturation bits of ``STATUS`` and of every dump header stay
  clear. Saturation is tested in the histogram testbench at a ``CNT_W`` of 5 (``test_saturation``), and the
  histogram proof runs at 3-bit counts.
* The top-level tests do not check in which cycle a snapshot cuts a stream of samples, because the cycle in which
  a matcher offers a sample cannot be seen from the ports. ``rec:test_hist`` checks that each dump holds a
  contiguous run of the samples and that none is lost, and ``top:test_hist_top`` requests its snapshots only
  between samples.
* The scrubber's position cannot be seen from the ports. The top-level tests keep lookups away from entries close to
  their age-out, and only the matcher testbench checks the scrubber cycle by cycle.
* The rule for when ``o_evt_ready`` falls (every event in flight holds a lane FIFO entry) is checked cycle by cycle
  at the top only while both matchers take a message in every cycle, as they do from the second cycle after
  reset. The FIFO pops cannot be seen from the ports, so the top-level check predicts them from the lane router's
  round-robin. The stamper's own testbench checks the rule as well.
* The top-level tests do not reach the decision latency's saturation at 2^32 - 1 (16.78 ms) or a stamp whose
  seconds differ from the decision's by two or more, because both need a wait of at least 16.78 ms between a
  frame and its event.
* The step cases of ``system_steps`` compare every record across servo and register steps and a set under
  line-rate traffic. The scrubber's pointer cannot be seen from the ports, so the matcher model places its visits
  by the aged records, and the scrubber round after each step is inferred from the free and paused cycles (about
  22% above what a round needs at seed 1). A seed with fewer free cycles fails that set-up check rather than
  passing.
* The step cases leave the stamp-valid and skew-valid flags open for the few records (11 per servo case and 13 in
  the register case at seed 1, before the slot rule for a lone step) whose install the bench cannot place on one
  side of a slot boundary beside a step's mark, because it knows lookup cycles only to about six cycles. For those
  records the histogram check takes the skew from the record. The ``stress`` suite does not read the elapsed count
  and leaves both flags open for every record whose first message came up to one slot after a step.
* The record bench of the ``rec`` and ``rec_long`` suites follows the counter's mark, but none of its tests that
  were tried depends on it. ``rec:test_match.test_set_while_pending`` still passes on a copy of the tree whose model
  never takes a valid mark, because the epoch alone marks its pending entries not exact. At the top, the records
  judged by the mark are those of the system bench (its step cases and its lock case), and the matcher's testbench
  and the model's own tests check the mark too.
* The step cases run at seed 1 only. The wrap of the 12-bit slot count, the age-out clamp and 16 steps or sets
  while an entry waits are tested in the matcher's testbench and the model's own tests, not at the top.
* Since steps no longer age the table, no top-level case makes both scrubbers retire behind line-rate lookups while
  the memory side is behind. That case (DR-18) is tested only in the matcher's and the record writer's testbenches
  (``match:test_lh_ab_match.test_scrub_pause`` and ``dma:test_lh_rec_dma.test_scrubbers_behind_lookups``).
* In the system lock test, line B can stop up to three frames short when line A stops. Those messages are then
  reported one-sided at the drain, as the model expects.
* Lock gating of the pulse per second while lock is held is checked only in the system test, on one boundary.
* The engine's same-cycle meetings are aimed at by directed tests in its testbench, each checked by a probe that
  counts the meeting. At the top only the random-fault test can hit them.
* The engine has no counter for an unknown message type or a full queue, because the parser passes on neither.
  Two assertions at the engine's input check this in simulation only.
* A Delay_Resp that arrives before the transmitter has reported its request's t3 is counted as unknown, as the
  engine's section specifies. With a real network the response comes microseconds after the sideband.
* At an addend other than nominal the pulse per second can rise one cycle late in fewer than 1 in 190,000 seconds,
  and during a slew or just after an addend change it can move by a cycle, as the pulse-per-second section says.
* The servo keeps its values at 64 bits. They wrap only for settings or inputs outside the ranges the servo section
  gives, which real measurements do not reach.
* To let a bus step in an update's commit cycle win, the servo reads ``stepped`` of the time bus, ``enable`` and
  the restart pulse straight from its ports in that cycle, one cycle before its own registered copies. All three
  come from flops in the counter and the registers, and the path runs on into the enables of the servo's state.
  In the servo's layout on the release commit (``make pnr``) it is the worst setup path, from ``enable`` into a
  counter, with +502.5 ps at WC against +663.9 ps before this change, and every other check is met. In ``make
  synth`` of the whole design the servo's worst path is in its multiplier (+371.4 ps), not on this one.
* The servo models of the closed-loop and system benches now follow the servo section's order of a cycle's
  events: they read ``stepped`` on the bus, the counter's answers to a servo step, the servo's ``enable`` and the
  PTP restart in every cycle, end a step wait at a refusal or at the ``stepped`` cycle after the step was taken,
  end it when ``enable`` goes low, and let a bus step that the servo did not command discard an update up to and
  including its commit cycle. No top-level test exercises these rules. The closed-loop suites have no register
  step, restart or ``enable`` change while the servo runs, and the system suite's register step case leaves the
  servo disabled, so only the servo's own testbench and the model's own tests check them. A measurement that
  arrives within a cycle of the end of a step wait is judged with the wait as the model holds it after that
  cycle's events, which the section's "``step_wait`` as it is in cycle a + 1" may not match. The system bench
  still models no holdover entry.
* Verilator 5.052 never counts an ``if`` or ``case`` arm that holds a ``return``. Those points are left out of the
  coverage figures, as ``dv/coverage/exclusions.txt`` says.
* Two mutants are waived, M07 and M24, for the reasons the mutant page gives.
* The formal proofs cover the counter (with its elapsed count), the stampers, the histograms, the Delay_Req
  scheduler, the PTP parser, the Delay_Req transmitter, the matcher, every unit of the record writer with its
  main FIFO at depths 4 and 8, the AXI4 rules at the record writer's AW and W ports, and the AXI4-Lite register
  port, each on its own with the assumptions the formal page lists. The AR port and the register groups have no
  proof. The AW and W proof assumes that a descriptor the fetch does not mark bad has a 256-byte aligned buffer.
  The AW and W checks and the register port's checker have no concurrent copy in the formal simulation yet, so
  the WLAST count per burst is checked only by the prover. The engine past its
  Delay_Req scheduler, the servo and the pulse per second have no proof. The stamper proof checks when each stamp
  leaves and whose it is, not its time or flags. The histogram proof runs at 8 bins and 3-bit counts and follows
  bin counts, not the header's totals, flags or time. The counter proof checks the slew bound on each cycle's
  increment, not the slew rate register, the addend clamp or the UTC offset.
* The parser proof checks that every frame gives exactly one outcome and one count, not which outcome a frame gets
  (beyond a MAC error), the descriptor's fields or its SOF time. It does not assert that ``CNT_FRAMES`` equals the
  sum of the outcome counters: that follows from the proved counting steps, but as an assertion of its own neither
  solver answered (Bitwuzla was stopped after 10 minutes, Yices after 3). The transmitter proof checks one frame and
  one report per request within the stated bound and that the frame copy holds the registers of the request cycle,
  not the frame's bytes, checksums or t3.
* The engine compares a Delay_Resp with the port identity stored with its request, and the engine model of the
  top-level benches does the same, following every ``CLOCK_ID`` and ``PORT_NUMBER`` write cycle by cycle.
  ``ptp:test_engine.test_identity_write_between_request_and_response`` writes the identity between three requests
  and their responses, each more than a hundred cycles from the request's edges. A write that reaches the
  engine in the cycle of the request pulse or the one after it, as in the section's example, is tested only in
  the engine's testbench (``ptp_engine:test_lh_ptp_engine.test_identity_write_between_request_and_response``).
* The matcher proof covers the age rule, the install slot and the flag for two steps or sets in one slot. The epoch
  and mark-age parts of the exactness rule are checked by the matcher's assertions in simulation only.
* The record writer's completion unit is proved with a 5-entry write log (3 data bursts and 2 write-backs in
  flight) instead of the built 36. Its proof assumes that the burst writer logs its writes in issue order, which
  no proof covers, and it leaves out the interrupt moderation and the counters. Its ring-size assumption (a new
  size only in a clear or reset cycle and until the first buffer is taken after it) rests on the record writer's
  own ring-size rule, which is checked by its assertions in simulation, not proved. The formal simulation holds
  the whole record writer's ``RING_LOG2`` at 3 (eight entries) through resets, so there the assumption is
  exercised with new sizes only by the stand-alone completion unit.
* The record writer's top is proved for its loss counters and the writes outstanding at the AXI ports, with the
  intake, main FIFO, descriptor fetch and completion unit cut. Each assumption it makes on a cut unit is proved by
  that unit's proof, the B decoding under the completion proof's issue-order assumption.
* The record path from the record writer's inputs to W, and ``RING_HEAD`` against the fetch index and the tail, are
  checked only by bounded proofs (11 and 20 cycles from reset) on rings of 2 and 4 with ``RING_LOG2`` fixed and
  the queues at their built depths. A record first reaches W at cycle 8, so the bound covers the first few records
  only. No induction was tried.
* Proof tasks over the two minutes of CPU we allow one in CI (measured under load by the formal page's runs): the
  matcher's ``prove`` (348 s) and ``cover`` (105 s), the burst writer's ``records`` (about 213 s), the matcher queue
  proof's ``d4`` (126 s), the end-to-end ``records`` (151 s), ``ring4`` (147 s), ``cover_ring`` (125 s) and
  ``cover_ring4`` (150 s).
* The mutant equivalence proofs of M40 and M42 take about four minutes of CPU each.
* Eight suites (``sync``, ``sync_var``, ``system``, ``system_steps``, ``stress``, ``stress_short``, ``rec`` and
  ``sync_reset``) are left out of ``make coverage``, because on the release commit they add no line or branch arm
  at seed 1 to the 17 suites that stay, as a coverage run of all 25 showed (the coverage page). A later change to
  the top-level scenarios needs that run and ``dv/scripts/coverage_gain.py`` again before the list can be trusted.
* The top-level harness starts its clock and reset low. Verilator gives every port copy of the clock its own random
  start value, so before this a unit could see a rising edge at time 0, ahead of the reset the test drives. Since
  the change, ``sync_reset`` at seed 2 has run in Verilator once, and CI runs there, at seed 1, every suite that
  ``make coverage`` does not leave out.
* ``ptp:test_dreq_regs`` rewrites the Delay_Req frame registers as fast as the register port takes writes, one
  every three cycles, so a write in every cycle is tested only in the transmitter's testbench. Its grandmaster
  answers no Delay_Req. ``TX_LATENCY`` and ``TIMEOUT`` stay still in that test.
* The top-level suites compare each Delay_Req's header fields and checksums in the tshark decode, but not its
  originTimestamp, flags, correction or VLAN ID. The transmitter's own testbench compares those, through the same
  decode, and so does ``ptp:test_dreq_regs`` at the top, together with the addresses, the tag, DSCP, TTL or hop
  limit and the UDP ports.
* The top-level monitors sleep in cycles that the harness marks idle (``tb_active``, ``tb_tim_tx_active``). A new
  valid that the monitor checks must also be added to ``tb_active``, or the cycles in which only it is high are
  skipped.
* While the timing transmit stream is idle the grandmaster holds its ready at its last value, so with backpressure
  the first beat of a frame sees the ready drawn in the last active cycle.
* The gate-level PTP test sees only the ports and registers, so the parser's descriptors and each measurement are
  not compared there. Synthesis turned 963 register bits that no reset sets into constants, so the start from X
  cannot show them unknown.
* Where the reference of a layout's equivalence check holds an x constant, the routed netlist may take any value
  there. Eight units have such places, listed per run in ``build/pnr/NAME/equiv_dont_care.txt``.
* The shared adder ``lh_ts_add`` builds its seconds plus and minus one as 48-bit ripple chains. They set the worst
  path of the stampers and the timing receive unit, which still keep more than 150 ps by the synthesis report.
* CI uses the simulator, the synthesis tool, Verilator, slang and the formal tools preinstalled on the build machine.
  ``.ci/run`` installs the Python packages and tshark, but the EDA tools are not packages it can install.

* No top-level test reaches the 32-bit wrap of a counter. ``test_csr_timing`` keeps a table of its own for the
  timing path, beside the register table that ``test_csr_map`` uses.
* The multi-word reads of the servo (``OFFSET``, ``DELAY``, ``FREQ``, ``FBASE``, ``FAVG``) and of the engine's
  ``MASTER_USE`` and ``LAST_*`` groups are not read while their values move at the top.
* At the top, no test checks that ``RING_TAIL`` posts the tail on a write with every strobe low, or that the
  engine's ``RESTART`` ignores a write with its byte's strobe low. The other command bits are checked under a
  low strobe.
* The reference model's AXI memory, which the top-level record tests use, does not check ``AxCACHE``, ``AxLOCK``,
  ``AxPROT``, single-beat descriptor reads, the limit of eight reads in flight, ``RREADY`` held high or when
  ``BREADY`` rises. The record writer's unit testbench checks the attributes, the read length and ``RREADY`` with a
  memory model of its own.
* The matcher model rebuilds the seconds of every table stamp on the bus seconds, exact or not, and takes the skew
  against them. The top-level benches know the bus seconds from the time model only to within six cycles of a
  lookup, and to the span in which a retirement can fall. Where that span holds two bus seconds that rebuild a
  stamp differently, the check accepts either value. Near time zero the rebuild window reaches below 0 s, and the
  48-bit seconds wrap. The matcher's section does not say which stamp the skew then takes as the later, so the model
  accepts both saturated values. ``rec:test_match.test_far_set_rebuilds_pending_seconds`` reaches a rebuild that
  differs from the stamp's own seconds at the top. Whether a top-level test reaches a stamp ahead of the bus was
  not checked.
* The matcher model applies the section's mark rule (the 12-bit age against the mark's age held to 4,096 slots)
  wherever the bench gives it the elapsed count of the judging cycle: at every lookup of the record bench and of
  the step bench, and at the step bench's scrubber retirements. The record bench places its retirements by age and
  those of the final drain at no cycle, so there the model compares the install slot with the mark's slot at full
  width, which is the same rule while both ages are below 4,096 slots. The ``stress`` suite gives the model no
  count and no mark at all (see above). No top-level test keeps an entry for 4.19 ms, so the two forms differ only
  in the model's own tests.
* ``ptp:test_engine.test_lowered_timeout_ends_outstanding_request`` finds the cycle in which the request is lost from
  ``o_irq`` (bit 10 of ``IRQ_STATUS``), so it checks the engine's cycle through the register block's interrupt
  latency.
* The top-level full-time check follows a UTC change through the time model's bus history, which keeps 4,000
  cycles. A test that reads ``TIME_NS`` more than 4,000 cycles after a UTC write since the last reset fails with
  an error from the model, so the register tests keep their time reads within that.

Decisions where the plan was open
---------------------------------

* A matcher flush keeps the high-water sequence and a resync clears it, so the two commands differ.
* The counter takes one step or set at a time. A step or set in the six cycles after another is refused and counted.
* The slew applied per cycle is at most the addend divided by 512, so the stamps of back-to-back frames stay in order
  for frames of up to 10,000 bytes.
* The servo takes the next sample after any step as the anchor of its frequency estimate, whatever its size. At a
  1 s interval a 50 ppm error drifts 50 us per interval, beyond any sensible step threshold, and checking the
  threshold there would step forever.
* While the servo is enabled it owns the addend, and a register write of the addend is refused and counted. A
  register step or set that meets a servo step in one cycle is taken and the servo's step refused.
* A register step or set in an update's commit cycle comes before the update, which is then not applied, as for a
  step while the update is computed. An update computed from a measurement taken before a step is never applied
  after it.
* ``enable`` going low ends a servo step wait, as a restart does, because the counter's answers are ignored from
  then on. An answer that arrives afterwards finds no wait, so it can never end a later one.

Known failing tests
-------------------

No test is known to fail.
