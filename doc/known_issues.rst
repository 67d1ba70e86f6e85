Known issues
============

This page lists the features not built yet, the checks not run, the weaknesses we know of, and every test that is
known to fail. A known failing test also appears in ``dv/known_issues.txt``, so that ``make test`` reports it without
failing.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Consequence
   * - PTP parser, PTP engine, servo and Delay_Req transmitter
     - The counter runs from its registers alone. Targets 2, 3 and 4 are not measured, no Delay_Req is sent, so the
       decode check by tshark's PTP dissector has nothing to decode, and DR-04, DR-11 and DR-17 are rules in the
       specification with no test yet.
   * - pulse-per-second output and external event capture
     - ``o_pps`` is held low and ``i_ext_event`` is ignored.

Checks not run
--------------

* Place and route, equivalence of the routed netlist, the gate-level test and the check that the netlist leaves reset
  with every control output known (``make pnr``) are not written. They belong to a release.
* ``make coverage`` and ``make formal`` run outside CI, because CI adds them once every unit runs at the top level.
* Timing has been checked by synthesis only. The last ``make synth`` run leaves 4 ps in the record writer, 20 ps in
  the matchers and 19 ps by the synthesis tool's own layout estimate, and the figures move by tens of ps from one
  run to the next. These margins may not hold after layout.

Weaknesses
----------

* After the ring is enabled, the first descriptor read takes the memory's read latency. Matcher records offered
  before it returns fill their queues and are then dropped and counted, as specified. The line-rate test waits three
  read latencies before it starts traffic.
* The top-level record suite does not check the snapshot time in histogram headers, nor the merged-request path,
  which only the histogram testbench checks.
* The scrubber's position cannot be seen from the ports. The top-level tests keep lookups away from entries close to
  their age-out, and only the matcher testbench checks the scrubber cycle by cycle.
* Lateness beyond the window is made at the top by a sequence jump, not by 44 us of real skew.
* The case of a full ring in the same cycle as a histogram snapshot requests the snapshot once drops are seen, so the
  two events meet within a few cycles, not in one cycle by construction.
* The timing receive port and frames with the MAC error flag are driven only in the receive unit's testbench, not at
  the top.
* The rule for when ``o_evt_ready`` falls (every event in flight holds a lane FIFO entry) is checked in the stamper's
  testbench, not at the top, because the FIFO pops cannot be seen from the ports.
* Verilator 5.052 never counts an ``if`` or ``case`` arm that holds a ``return``. Those 23 points are left out of the
  coverage figures, as ``dv/coverage/exclusions.txt`` says.
* The matchers, the histogram units and the record writer keep an unreset copy of the time bus, which holds the
  pre-reset time for one cycle after a reset of one cycle. No effect of it was found, because none of them uses the
  time in that cycle, but no test targets it.
* Two mutants are waived, M07 and M24, for the reasons the mutant page gives.
* The formal proofs do not cover the counter, the stampers, the histograms, or the record writer past its intake.
* CI uses the simulator, the synthesis tool, Verilator, slang and the formal tools preinstalled on the build machine.
  ``.ci/run`` installs the Python packages and tshark, but the EDA tools are not packages it can install.

Decisions where the plan was open
---------------------------------

* A matcher flush keeps the high-water sequence and a resync clears it, so the two commands differ.
* The counter takes one step or set at a time. A step or set in the six cycles after another is refused and counted.
* The slew applied per cycle is at most the addend divided by 512, so the stamps of back-to-back frames stay in order
  for frames of up to 10,000 bytes.

Known failing tests
-------------------

None. The short-reset faults that the stress suite found are fixed, and ``test_short_resets`` in the receive,
register and counter testbenches now covers resets of one and two cycles.
