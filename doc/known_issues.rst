Known issues
============

This page lists the features not built yet, the checks not run, the weaknesses we know of, and every test that is
known to fail. A known failing test also appears in ``dv/known_issues.txt``, so that ``make test`` reports it without
failing.

Features not built
------------------

Every unit of the plan is built. The later work that the requirements list (peer-to-peer delay, one-step Sync with
egress correction, dual timing ports, best-master selection, 100GbE ports) is outside this block.

Checks not run
--------------

* Place and route, equivalence of the routed netlist, the gate-level test and the check that the netlist leaves reset
  with every control output known (``make pnr``) are not written. They belong to a release.
* Timing has been checked by synthesis only. The last ``make synth`` run leaves at least 255 ps in every unit, but
  the synthesis tool's own layout estimate leaves 3 ps, on a path from the reset input to an AXI4-Lite ready
  output, and the figures of a unit move by up to about 170 ps between runs in which its own text did not change.
  Whether the margins hold after layout is not known until ``make pnr`` exists and runs.

* CI aims at half an hour. Its last full run (``bash .ci/run``) took 36 minutes on this machine, with the tests,
  mutants, formal proofs and coverage running side by side. The closed-loop target runs and the system test set the
  length.

Weaknesses
----------

* After the ring is enabled, the first descriptor read takes the memory's read latency. Matcher records offered
  before it returns fill their queues and are then dropped and counted, as specified. The line-rate test waits three
  read latencies before it starts traffic.
* The merged-request path of the histogram snapshot is checked only in the histogram testbench. At the top, the
  header of a snapshot that waited for a dump is checked to carry a time at or after its request, not an exact time.
* The scrubber's position cannot be seen from the ports. The top-level tests keep lookups away from entries close to
  their age-out, and only the matcher testbench checks the scrubber cycle by cycle.
* The rule for when ``o_evt_ready`` falls (every event in flight holds a lane FIFO entry) is checked in the stamper's
  testbench, not at the top, because the FIFO pops cannot be seen from the ports.
* The system test starts the feed traffic just after the servo's first step. The top-level record model does not
  follow the scrubber's retirement order when a step ages every pending entry at once, so records around a servo
  step under traffic are not compared. Frequency acquisition and lock do run under line-rate traffic.
* Lock gating of the pulse per second while lock is held is checked only in the system test, on one boundary.
* Same-cycle meetings inside the PTP engine (a restart against a decision, a Delay_Resp against the due time, a
  transmitter report against the due time) are modelled as the specification orders them but not aimed at by a
  directed test. Only the random-fault test can hit them. The engine's ``OVERFLOW`` and ``OTHER`` counters cannot be
  reached through the parser and are checked only as staying zero.
* A Delay_Resp that arrives before the transmitter has reported its request's t3 is counted as unknown, as the
  engine's section specifies. With a real network the response comes microseconds after the sideband.
* The engine's Delay_Req timeout fires on an exact count, so lowering ``DREQ_TIMEOUT`` below the age of an
  outstanding request means that request expires only when the next one is due.
* At an addend other than nominal the pulse per second can rise one cycle late in fewer than 1 in 190,000 seconds,
  and during a slew or just after an addend change it can move by a cycle, as the pulse-per-second section says.
* The servo keeps its values at 64 bits. They wrap only for settings or inputs outside the ranges the servo section
  gives, which real measurements do not reach.
* Verilator 5.052 never counts an ``if`` or ``case`` arm that holds a ``return``. Those points are left out of the
  coverage figures, as ``dv/coverage/exclusions.txt`` says.
* Two mutants are waived, M07 and M24, for the reasons the mutant page gives.
* The formal proofs do not cover the counter, the stampers, the histograms, the record writer past its intake, or
  any unit of the timing path.
* The shared adder ``lh_ts_add`` builds its seconds plus and minus one as 48-bit ripple chains. They set the worst
  path of the stampers and the timing receive unit, which still keep more than 150 ps by the synthesis report.
* CI uses the simulator, the synthesis tool, Verilator, slang and the formal tools preinstalled on the build machine.
  ``.ci/run`` installs the Python packages and tshark, but the EDA tools are not packages it can install.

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

Known failing tests
-------------------

None. The short-reset faults that the stress suite found are fixed, and ``test_short_resets`` in the receive,
register and counter testbenches now covers resets of one and two cycles.
