Line and branch coverage
========================

We measure line and branch coverage with Verilator, because the simulator that runs ``make test`` counts
neither. ``make coverage`` builds every registered cocotb suite (unit and top level) a second time in Verilator,
once for each distinct harness and file list, runs each suite at seed 1, merges the counts of all suites and prints a table by RTL unit folder. The same test modules
run unchanged. CI runs the target beside the tests.

What is counted
---------------

Verilator 5.052 has no branch coverage option of its own. Its ``--coverage-line`` places a counter on every
straight-line block of statements and on every arm of a decision, and we build with that option alone for the
figures. The arms are the two arms of each ``if`` (an ``if`` without ``else`` gets a counter for the arm not
written), each ``else if``, each ``case`` item including ``default``, and both arms of each ``?:``. From these
counters we report two figures:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - figure
     - definition
   * - lines
     - Source lines that belong to some counter. A line is hit when any counter that contains it counted at least
       once.
   * - branch arms
     - The decision arms listed above. An arm is hit when it was taken at least once.

Counts are merged over every instance, every parameter set and every suite, so an arm is hit when any test of any
suite took it in any instance. A continuous assignment has no line counter, only the arms of a ``?:`` inside it,
so a file made only of plain ``assign`` statements and instances (``lh_tsu.sv``) or of types
(``lh_match_pkg.sv``) has no figure. Toggle, expression and FSM coverage are
not measured. The build also has ``--coverage-user``, which counts SVA ``cover`` statements, but the RTL holds none
yet.

Only files under ``rtl/`` are counted. Harnesses, the register file models and the cocotb code are left out.

How a suite runs
----------------

``dv/scripts/coverage_suite.sh build`` makes one model with the installed cocotb's Verilator main and VPI library,
with ``--timing`` for the clock generators, ``--assert`` so that every concurrent assertion is checked, and
``--x-assign unique --x-initial unique``. The model then starts with every variable randomized from the run's seed
(``+verilator+rand+reset+2``). Note that this randomizes the harness as well as the design, where the simulator
randomizes only the modules under test. The build defines ``LH_EXTERNAL_CLOCK``, which a harness can use to leave
its clock to the test. Verilator shows cocotb the values after the edge of a clock made inside the model, so a
driver that samples ``ready`` at the rising edge sees each handshake one cycle late.

Suites whose harness and file list are the same share that model, and ``coverage_suite.sh run`` runs each of them
from it into a folder of its own. The three top-level suites still in the run (``ptp``, ``rec_long`` and ``top``)
thus share one build of the whole design, where each used to build its own. The C++ compile of a build takes its
jobs from the make that runs the target, so ``make -j2 coverage`` never runs more than two compilers and simulations
together.

A failed assertion stops a Verilator run. The tests not yet run are then reported as failed, and the counts up to
that point are still written.

``dv/scripts/coverage_report.py`` merges the counts with ``verilator_coverage`` and applies the exclusions. It
fails the target when a suite cannot be built or run, when a test fails that is not in the known-issues list, when
an exclusion rule drops nothing, or when lines or branch arms fall below the requirement's 90%. A suite that cannot
run in Verilator at all, or that adds nothing to the merge, may be listed in ``dv/coverage/unsupported.txt``
with its reason, and the summary prints it as not run.

``dv/scripts/coverage_gain.py`` tells what each suite adds. It reads the counts that the suites left under
``build/coverage``, applies the exclusions and prints, for each suite, the lines and branch arms that it hits and
no other suite in the list does::

   dv/scripts/coverage_gain.py --out build/coverage --suites 'sync sync_var sync_reset system' \
     --exclusions dv/coverage/exclusions.txt

We ran nine of the ten top-level suites once each at seed 1 (all but ``rec_long``). Together they hit 4,545
lines and 1,821 branch arms of the whole design, and ``sync_reset``, ``ptp``, ``top``, ``stress_short``, ``rec``
and ``stress`` alone hit exactly the same ones. So ``sync``, ``sync_var`` and ``system`` leave the coverage run
and save 1,800 s of CPU, nearly two thirds of the 2,807 s that the nine runs took. A later run of ``rec_long`` (246 s)
brought the merge of all ten to 4,547 lines and 1,822 arms, again the same with or without those three.

.. list-table:: What each top-level suite adds to the other eight, seed 1
   :header-rows: 1

   * - suite
     - lines hit
     - branch arms hit
     - lines only it hits
     - arms only it hits
     - run CPU
   * - ``sync``
     - 3,753
     - 1,240
     - 0
     - 0
     - 616 s
   * - ``sync_var``
     - 3,732
     - 1,219
     - 0
     - 0
     - 560 s
   * - ``sync_reset``
     - 3,767
     - 1,254
     - 0
     - 0
     - 319 s
   * - ``system``
     - 4,028
     - 1,430
     - 0
     - 0
     - 624 s
   * - ``ptp``
     - 3,537
     - 1,144
     - 74
     - 34
     - 189 s
   * - ``top``
     - 4,260
     - 1,659
     - 188
     - 168
     - 141 s
   * - ``stress_short``
     - 3,194
     - 918
     - 0
     - 0
     - 11 s
   * - ``rec``
     - 3,483
     - 1,120
     - 6
     - 3
     - 227 s
   * - ``stress``
     - 3,550
     - 1,170
     - 4
     - 2
     - 120 s

Without ``sync``, ``sync_var`` and ``system``, ``sync_reset`` alone hits 59 lines and 35 arms among the top-level
suites. A later full coverage run compared every suite, unit suites included. Without ``stress``, ``stress_short``,
``rec`` and ``sync_reset`` the other 17 suites (every unit suite, ``ptp``, ``top`` and ``rec_long``) hit 4,603 lines
and 1,868 arms, the same as all 21, so those four left the coverage run too and save about 630 s of CPU. A suite
that adds nothing to a subset of the suites adds nothing to all of them, so the merged figures below do not change.
``system_steps``, which holds the step cases moved out of ``system`` after these measurements, is left out with it
and was first measured on its own in the release run below. The eight suites still run in ``make test``. Note that this holds for the
tests as they are at seed 1, so a change to the top-level scenarios should be measured again before the list is
trusted. It was measured again on the release commit, with all eight, as the results below give.

.. list-table:: Outputs in ``build/coverage/``
   :header-rows: 1
   :widths: 25 75

   * - file
     - content
   * - ``summary.txt``
     - the table, test counts, build and run times, exclusions and failures, as printed
   * - ``uncovered.txt``
     - each RTL file's lines and branch arms that were not hit
   * - ``excluded.txt``
     - every counter that an exclusion rule dropped, with its count
   * - ``coverage.dat``, ``coverage.info``
     - merged counts in Verilator's format and in lcov format, before exclusions
   * - ``annotated/``
     - sources annotated with their counts by ``verilator_coverage``
   * - ``build/<suite>/``
     - one Verilator build, shared by every suite with the same harness and files and named after the first of
       them (``build/ptp`` holds the whole-design harness of the three top-level suites in the run)
   * - ``<suite>/``
     - ``sim.log``, ``results.xml``, ``time.txt`` and the suite's own counts

Exclusions
----------

``dv/coverage/exclusions.txt`` holds the rules, each with its reason. Every dropped counter is listed in
``excluded.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rule
     - reason
   * - ```ifndef SYNTHESIS`` blocks in every RTL file
     - The concurrent assertions and the logic that only feeds them. Verilator places counters in multi-line
       property bodies that never count, whether the property holds or not.
   * - ``tiled_area`` and ``pick_kind`` in ``lh_ram_1r1w.sv``
     - Constant functions that size a localparam. They run during elaboration only.
   * - ``if``, ``else`` and ``case`` arms that contain ``return``
     - Verilator 5.052 never counts such an arm, even when it runs. We saw this on a small probe design with
       ``return`` arms taken every few cycles. These arms are not measured at all, so they are listed below and
       need a directed check of their own. The arms of a ``?:`` inside a ``return`` are counted as usual.

The arms that the ``return`` rule drops are the saturation arms of ``ival_to_rival`` and ``ival_to_rlat`` in the
package, the same-second arm of ``stamp_older`` in ``lh_ab_match.sv`` and the eight digit arms of
``byte_time_multiple`` in ``lh_msg_stamp.sv``.

Results
-------

Measured by ``make coverage`` at seed 1 in ``.ci/run`` on eight cores on the release commit named in the README,
with the exclusions above and without the eight suites in ``dv/coverage/unsupported.txt``. 325 tests passed in
Verilator and none failed. The Verilator builds took 596 s and the runs 770 s of CPU, summed over the suites. The
two-core run of the same commit gave the same figures.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - lines
     - branch arms hit
     - branch arms
   * - common
     - 132 / 132
     - 100.0%
     - 64 / 64
     - 100.0%
   * - csr
     - 887 / 887
     - 100.0%
     - 514 / 514
     - 100.0%
   * - dma
     - 564 / 565
     - 99.8%
     - 245 / 248
     - 98.8%
   * - hist
     - 241 / 241
     - 100.0%
     - 84 / 86
     - 97.7%
   * - match
     - 430 / 430
     - 100.0%
     - 119 / 119
     - 100.0%
   * - pkg
     - 19 / 19
     - 100.0%
     - 4 / 4
     - 100.0%
   * - pps
     - 135 / 135
     - 100.0%
     - 39 / 39
     - 100.0%
   * - ptp
     - 1,000 / 1,010
     - 99.0%
     - 334 / 336
     - 99.4%
   * - servo
     - 669 / 670
     - 99.9%
     - 302 / 303
     - 99.7%
   * - tod
     - 391 / 391
     - 100.0%
     - 111 / 111
     - 100.0%
   * - ts
     - 192 / 192
     - 100.0%
     - 81 / 81
     - 100.0%
   * - total
     - 4,660 / 4,672
     - 99.7%
     - 1,897 / 1,905
     - 99.6%

The total meets the 90% target.

Which suites are left out
~~~~~~~~~~~~~~~~~~~~~~~~~

On the same commit, ``make coverage`` was also run with an empty list of left-out suites, so that every one of the
25 suites ran in Verilator at seed 1 (13.4 minutes of wall time at ``-j6``, 3,351 s of CPU in the runs). Then
``coverage_gain.py`` compared the merges. The 17 suites that ``make coverage`` keeps hit 4,660 lines and 1,897
branch arms, exactly the lines and arms that all 25 hit, so the eight left out (``sync``, ``sync_var``, ``system``,
``system_steps``, ``stress``, ``stress_short``, ``rec`` and ``sync_reset``) add nothing at seed 1. They took 2,594 s
of the 3,351 s of run CPU. Among the top-level suites alone, ``stress``, ``system``, ``rec`` and ``sync_reset`` do hit
lines that no other of the eight reaches, and the suites that stay reach those lines too.

Not yet hit
-----------

The run above left these lines and arms. The lines were read from its annotated sources. The arms were listed on
the earlier release commit and not read again, except that the servo's sample dropped for its epoch and discarded in
the same cycle (which adds 2 to ``CNT_DROP_EPOCH``) is now reached by
``servo:test_lh_servo_bounds.test_step_in_measurement_cycle``.


- record writer: the saturation of the open-buffer and flush timers in the burst unit, and an interrupt count of 0
  in the completion unit;
- histograms: the saturation of a merged count and of the 40-bit total;
- PTP parser: the beat index at its maximum (a frame longer than the index counts), and the lines of
  ``used_bytes``, a constant function that runs at elaboration only;
- the ``default`` arms of the state machines of the record writer, the Delay_Req transmitter and the servo core.

The ``default`` arm of the record writer's state machine has no way in from reset, because its four states fill
the two state bits.
