Building and testing
====================

Everything is driven from the ``Makefile`` at the top of the repository, and every command runs from
there. The commands that name the simulator and the synthesis, layout and equivalence tools live in
``tools/``, whose ``README.rst`` gives their versions and which tool runs each step. Outputs go under
``build/``, which is never committed.

Set-up
------

The tests need Python 3 with cocotb 2.1.0, cocotbext-axi, cocotbext-eth, scapy and numpy. The Makefile
uses the virtual environment in ``build/venv`` when it exists, and the Python on ``PATH`` otherwise. The CI
script ``.ci/run`` creates that environment and installs the packages, so running it once on a new
machine is the quickest way to a working set-up.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make lint``
     - Verilator ``-Wall --lint-only`` and slang ``-Wextra -Werror`` on ``rtl/lh_tsu.f`` with the top
       ``lh_tsu``. Waivers are in ``lint/verilator_waivers.vlt`` and ``lint/slang_waivers.f``, each with its
       reason.
   * - ``make test``
     - every registered test suite at each of its seeds, in parallel with ``-j``. It ends with the line
       ``N passed, N failed`` (and ``, N skipped`` when there are any) and fails on any failure that is
       not a known issue. The closed-loop suites run in Verilator, every other suite on the simulator (see Test
       suites).
   * - ``make test-NAME``
     - one suite, for example ``make test-common``. ``TEST=module.test`` runs one test of it through cocotb's
       test filter and ``SEEDS=1`` chooses the seeds, for example
       ``make test-csr TEST=test_lh_csr.test_register_access SEEDS=1``.
   * - ``make test-verilator-suites``
     - the suites that run in Verilator's compiled form (the closed-loop suites), longest first, see Test suites.
       With ``SIM_VERILATOR=no`` they and every other suite run on the simulator, as a release runs them.
   * - ``make elab``
     - the synthesis tool's lint of the whole design, which refuses latches, combinational loops, and
       undriven or multiply driven nets. The register file macros stay black boxes. Any other warning fails
       the target too, unless ``tools/elab_waivers.txt`` waives it with a reason.
   * - ``make mutants``
     - every row of the mutant table, see below
   * - ``make mutants-ci``
     - the rows whose unit is listed in ``dv/mutants/joined.txt``
   * - ``make synth``
     - the whole design at 333 MHz on the ASAP7 slow corner with the macros' Liberty views, then the
       worst setup slack of each unit in ``build/synth/lh_tsu/units.txt``. The target fails on any negative
       setup slack, on a layout estimate of the synthesis tool that misses the clock, and on a log whose
       summary, estimate or endpoint list is missing, cut short or unreadable (``tools/README.rst`` gives the
       lines it reads). A unit that keeps less than the 150 ps margin (``SYNTH_MARGIN`` in the Makefile) is
       marked in the table and warned of.
       ``SYNTH_TOP`` and ``SYNTH_FILES`` take one unit and its file list instead.
   * - ``make coverage``
     - every suite in Verilator with line coverage at one seed, merged and summarized by unit, see the coverage
       page. Suites with the same harness and files share one build.
   * - ``make formal``
     - the SymbiYosys proofs and a simulation of the same properties, see the formal page
   * - ``make formal-ci``
     - ``make formal`` less the tasks in ``FORMAL_CI_SKIP``, which its summary lists as ``SKIPPED``. These are the
       cover tasks of the record writer's end-to-end proof, the Delay_Req transmitter, the matcher, the burst
       writer and the PTP parser, whose proof tasks still run, and the larger sizes of three proofs that still run
       at a smaller size (the pairing table's 64 rows of 64x64 tiles in ``lh_ram_1r1w``, the four-entry ring of
       the end-to-end proof and the main FIFO at depth 8). ``make formal`` runs every task.
   * - ``make formal-planted``
     - the deliberate test bugs of ``dv/formal/planted.tsv`` against the newer proofs, each on its own copy of the
       RTL (outside CI)
   * - ``make pnr``
     - place and route of each unit on ASAP7 at the slow and the fast corner, the equivalence check of each
       routed netlist, the table of results and then ``make gls``, see below
   * - ``make gls``
     - the synthesized netlist of the whole block on the ASAP7 cell models, started from X, through a reset
       check, a pairing run and a two-step PTP exchange. ``GLS_NETLIST`` names another netlist.
   * - ``make tool-versions``
     - prints the versions of the four tools in ``tools/``

CI runs ``.ci/run``, which installs its packages, then runs ``make lint`` and ``make elab``, and then ``make test``,
``make coverage``, ``make mutants-ci`` and ``make formal-ci`` side by side, each into its own log under ``build/ci``.
It prints the end of each log and fails if any of them fails. In CI, ``make test`` runs ``top`` and ``rec_long``
at seed 1 and ``stress`` at seeds 1 and 2 (``test_ARGS`` in ``.ci/steps.mk``), fewer seeds than ``make test``
alone. ``make synth``, ``make pnr`` and ``make gls`` run outside CI.

The four side-by-side steps run under one make (``.ci/steps.mk``) with ``-j`` set to the number of cores, and
every simulation, Verilator compile, mutant row and proof below them takes a job slot from that make. So on two
cores at most two of them run at any time, whichever steps they belong to. Within a step the longest runs start
first: the suites with a wall-clock limit of their own (the closed-loop runs), then the other suites of the
whole design, then the unit suites. ``.ci/run`` prints the wall and CPU time of every step and, at the end, the
wall time and the CPU time of the whole run, package installs included. Every simulation run leaves its own
times in ``time.txt``, and ``make test`` lists them, longest first, above its closing line.

Parallel runs outside CI work the same way. ``make -j2 test coverage`` shares two slots between both targets,
and ``make mutants`` or ``make formal`` without ``-j`` runs one job at a time.

A missing file in a file list fails lint, elab and synth. A suite that produces no results, a simulator
that stops with an error, a failed assertion and a wall-clock time-out are all failures of ``make test``.

Test suites
-----------

A suite is a folder ``dv/unit/NAME`` or ``dv/tests/NAME`` with a SystemVerilog harness, the cocotb test
modules and a ``suite.mk`` that registers it:

.. code-block:: make

   SUITES += tod
   tod_DIR     := dv/unit/tod
   tod_TOP     := tb_lh_tod
   tod_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/tod/tod.f dv/unit/tod/tb_lh_tod.sv
   tod_MODULES := test_lh_tod
   tod_DUT     := lh_tod
   tod_SEEDS   := 1 2

Paths are relative to the repository root, and ``.f`` entries are passed as file lists. The macro models
in ``dv/models/models.f`` are added to every suite. The modules named in ``_DUT`` (one or more) and
everything below them start from a random two-state value drawn from the seed, so that no test relies on
initial values. The harness generates the clock, ``always #1.5`` at 1 ns / 1 ps, and holds a cycle
watchdog that stops the run with a message starting ``WATCHDOG``. The seed also seeds Python's
``random`` module. Each run leaves ``results.xml``, ``sim.log`` and the simulator's exit code in
``build/test/NAME/seedN``.

Python on the path of a test is the suite folder, ``dv/model`` and ``dv``.

Which simulator runs a suite
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A suite runs on the simulator unless its ``suite.mk`` says otherwise with one line:

.. code-block:: make

   sync_SIM := verilator

Such a suite runs in ``make test`` and ``make test-NAME`` in Verilator's compiled form, with the same cocotb tests.
Today these are the closed-loop suites ``sync``, ``sync_var``, ``sync_reset``, ``system`` and ``system_steps``, the
longest runs of ``make test``. Under cocotb the simulator stays in its event-driven form (``tools/README.rst``),
where these suites spend most of their CPU. ``dv/scripts/verilator_suite.sh build`` makes one model of a harness and
its files, shared by every such suite with the same top and files in one make run (``build/test/verilator/NAME``,
named after the first of them). The model has assertions on (``--assert``), no coverage counters, and
``--x-assign unique --x-initial unique``, and ``verilator_suite.sh run`` starts it with
``+verilator+seed+N +verilator+rand+reset+2``, so every variable of the design and of the harness starts from a
random value drawn from the seed (the simulator randomizes only the modules in ``_DUT``). The model lets cocotb
write the nets of the harness and read every other net. The build defines ``LH_EXTERNAL_CLOCK``, under which the
top-level harness leaves its clock to the test, because Verilator shows cocotb the values after the edge of a clock
made inside the model. No concurrent assertion of the RTL uses the sequence operators ``or``, ``within`` or
``[->N]``, which Verilator was seen to accept without checking. A run leaves the same files as on the simulator, and
the summary reads a Verilator error line (``%Error``) as it reads the simulator's. A build that fails fails every
run that needs it.

A release runs these suites on the simulator as well, with the same seeds::

   make -j2 test-verilator-suites SIM_VERILATOR=no

``SIM_VERILATOR=no`` makes every suite run on the simulator, in ``make test`` and ``make test-NAME`` too, and
``make test-verilator-suites`` alone runs the switched suites in Verilator.

Known issues
------------

``dv/known_issues.txt`` lists tests whose failure is expected, one a line as ``suite:module.test``
followed by the reason. Such a failure is printed as ``KNOWN FAIL`` and still counted as failed in the
closing line, but it does not fail the target. A known issue that passes is printed too, so that it can be
taken off the list.

Mutants
-------

Mutants are deliberate one-line test bugs, applied to copies of the tree under ``build/mutants`` and never
to the product files. ``dv/mutants/mutants.tsv`` holds one row each, with the columns ``id``, ``file``,
``line``, ``old``, ``new``, ``unit``, ``suite``, ``status`` and ``test``.

``dv/mutants/draw.sh`` draws the lines once. It lists the candidate lines of ``rtl/**/*.sv`` outside the
packages, the assertion blocks and the reset tests (a fault there only holds the unit in reset), splits them into control lines (conditions, handshakes, state,
counters and comparisons) and datapath lines, draws half of the rows from each with ``shuf`` fed by a
fixed random stream, and picks each line's fault from a fixed list: ``==`` and ``!=`` swapped, ``<`` to
``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped, ``&&`` and ``||`` swapped, an inverted ``if``
condition, ``1'b0`` and ``1'b1`` swapped, a dropped ``!``, and a dropped term of an ``&&``. Rows already in
the table are kept, so later draws only add rows.

``dv/mutants/run.sh`` runs each row against the one test that its ``test`` column names (``module.test``), at
seed 1, through cocotb's test filter. A row whose column holds ``-`` runs its whole suite at every seed. Before
the rows, the unchanged tree runs each test that a row names, once, and a row whose baseline fails is not run and
fails the target. A failed test, a failed assertion or ``$error`` during a test, and the cycle watchdog count as
a kill. A build error, a wall-clock time-out, a crash with no failed test, and a line that no longer matches its
``old`` text do not, and they fail the target as a survivor does. Rows with the status ``waived`` are reported and
not run, and rows with the status ``equivalent`` are proved again with eqy. The outcome of each row is written to
``build/mutants/results.tsv``. The baselines and rows are jobs of one generated makefile, so they take their slots
from the ``-j`` of the make that runs ``make mutants`` (or from ``--jobs`` when the script is run by hand).

The test of a row is the shortest test that kills it. To find it, ``run.sh --find`` runs every row against its
whole suite at seed 1, and ``dv/mutants/pick_tests.py --write`` then takes, for each killed row, the failing test
that took least time in the unchanged run and writes it into the table. A later ``make mutants`` confirms that
each row is still killed by that test alone::

   dv/mutants/run.sh --table dv/mutants/mutants.tsv --find --jobs 2 --out build/mutants-find
   dv/mutants/pick_tests.py --table dv/mutants/mutants.tsv --out build/mutants-find --write
   make -j2 mutants

Run time
--------

CI must finish in at most 90 minutes on 2 cores and at most 30 minutes on 8. The same ``.ci/run`` has taken up to
about 1.4 times as much CPU on one machine as on another of the same kind, so the two-core run here must leave that
margin. The two-core limit was 75 minutes for a while before the release, and 90 minutes when the runs in the table
below were made. A full ``bash .ci/run`` took 72
minutes and about 550 core-minutes on the 8-core build machine before the changes below. Most of that went to the
closed-loop runs at two seeds, to a Verilator build of the whole design for every top-level suite, to the coverage
runs of the closed-loop suites, and to mutant rows that ran whole suites at both seeds.

What changed, each measured as CPU time (user plus system) of the runs it removes or shortens:

* The top-level monitors sleep in idle cycles (``tb_active`` in the harness). ``sync_reset`` at seed 1 went from
  817 s to 334 s.
* Suites with the same top and files share one Verilator build (saving nine builds of about 300 s), and ccache
  shares the Verilator runtime between the other builds (a unit build went from 94 s to 58 s).
* Each mutant row runs the one test that kills it, at seed 1 (35 rows in 182 s, against about 3,000 s for whole
  suites at both seeds). CI no longer proves the five equivalent rows again (about 790 s), ``make mutants`` does.
* ``sync``, ``sync_var``, ``sync_reset``, ``system`` and ``rec`` run at one seed, and seven top-level suites are
  left out of the coverage run, on the measurements the coverage page gives.
* All four steps share one job slot per core, and within a step the longest runs start first.
* The top-level monitors read nets as bit strings and write the feed and event valids only when they change, and
  the system suite's time-bus check compares integers. Run test by test, the system suite at seed 1 took 1,081 s
  against 1,365 s in the last two-core CI run, and ``make test-top`` at seeds 1 and 2 went from 358 s to 314 s.
* After the release commit's two-core run took 92.1 minutes, CI runs ``top`` and ``rec_long`` at seed 1 and
  ``stress`` at seeds 1 and 2, and leaves six more proof tasks to ``make formal``. In that run these took about
  670 s (the seeds) and 540 s (the proof tasks) of CPU.
* The lock case of the system suite and the step cases (``system_steps``) start first in ``make test``
  (``FIRST_SUITES`` in the Makefile). The lock case is the longest single run (1,081 s of CPU), and before the
  change it came fourth among the closed-loop runs, so on eight cores it could wait for a slot while the other
  steps took theirs.
* The record and PTP benches and the AXI memory model read nets as bit strings, as the top-level monitors do,
  and the system suite writes its study file with the C encoder of the JSON module. A forward step case of
  ``system_steps`` at seed 1 took 83.3 s against 86.3 s, both runs side by side.
* The simulator runs the random start in its fast two-state form. Side by side with the plain form,
  ``sync_reset`` took 199.8 s against 220.4 s and ``make test-top SEEDS=1`` 134.3 s against 139.4 s, with the
  same logs. ``tools/README.rst`` gives the figures and the options that were measured and left out.
* The closed-loop suites run in Verilator's compiled form (Test suites above), and ``sync_var``, ``sync``,
  ``system_steps`` and ``system`` start first, in that order (``FIRST_SUITES``), after the one Verilator build they
  share. The last subsection gives the figures.

.. list-table:: Full ``.ci/run`` in a clean clone, each pinned to its cores with taskset
   :header-rows: 1

   * - commit
     - cores
     - wall
     - CPU
     - steps (wall, CPU)
   * - before the coverage run and the mutant step were cut, with a record writer change later taken back
     - 6
     - 2,085 s (34.8 min)
     - 11,548 s (192.5 core-min)
     - test 2,055 s, 6,747 s; coverage 1,692 s, 2,442 s; mutants-ci 998 s, 986 s; formal 1,177 s, 1,343 s
   * - after those cuts, before ``sync_reset`` and ``rec`` went to one seed
     - 6
     - 1,779 s (29.7 min)
     - 9,905 s (165.1 core-min)
     - test 1,746 s, 6,489 s; coverage 1,381 s, 1,774 s; mutants-ci 272 s, 226 s; formal 1,034 s, 1,383 s
   * - the last commit that changed what CI runs (``sync_reset`` and ``rec`` at one seed)
     - 2
     - 4,891 s (81.5 min)
     - 9,669 s (161.2 core-min)
     - test 4,857 s, 6,295 s; coverage 1,824 s, 1,810 s; mutants-ci 205 s, 203 s; formal 1,345 s, 1,326 s
   * - with the record writer's completion and top proofs, its memory-side tests and the faster monitors
     - 8
     - 1,501 s (25.0 min)
     - 10,262 s (171.0 core-min)
     - test 1,464 s, 6,488 s; coverage 1,305 s, 1,966 s; mutants-ci 247 s, 207 s; formal 1,247 s, 1,566 s
   * - the same work, with the mutant rows moved (the current commit of what CI runs)
     - 2
     - 4,425 s (73.8 min)
     - 8,729 s (145.5 core-min)
     - test 4,392 s, 5,597 s; coverage 1,753 s, 1,726 s; mutants-ci 177 s, 176 s; formal 1,201 s, 1,200 s
   * - with the elapsed count, the matchers' new age-out and its step cases, the ring-size rule and tests, and the
       new proofs, ``formal-ci`` in place of ``formal``, both runs side by side on disjoint cores
     - 6
     - 1,974 s (32.9 min)
     - 10,482 s (174.7 core-min)
     - test 1,941 s, 6,540 s; coverage 1,381 s, 1,714 s; mutants-ci 220 s, 209 s; formal-ci 1,511 s, 1,987 s
   * - the same commit
     - 2
     - 4,970 s (82.8 min)
     - 9,824 s (163.7 core-min)
     - test 4,937 s, 6,102 s; coverage 1,757 s, 1,738 s; mutants-ci 143 s, 142 s; formal-ci 1,828 s, 1,812 s
   * - the release commit, with the new top-level and unit tests, the AXI port proofs and the reset gating of the
       valid outputs, beside the release's layout, formal, mutant and coverage runs on the other six cores
     - 2
     - 5,526 s (92.1 min)
     - 10,965 s (182.7 core-min)
     - test 5,502 s, 7,007 s; coverage 1,780 s, 1,766 s; mutants-ci 167 s, 166 s; formal-ci 2,008 s, 2,003 s
   * - the same commit, on the other six cores, beside the end of that two-core run
     - 6
     - 2,042 s (34.0 min)
     - 11,967 s (199.5 core-min)
     - test 2,011 s, 7,513 s; coverage 1,603 s, 1,990 s; mutants-ci 204 s, 202 s; formal-ci 1,755 s, 2,232 s
   * - with fewer seeds for three suites and ten proof tasks left to ``make formal`` in CI (commit ``ce6404b``,
       whose CI is the current one), alone on the machine
     - 2
     - 5,307 s (88.5 min)
     - 10,510 s (175.2 core-min)
     - test 5,272 s, 6,837 s; coverage 1,838 s, 1,833 s; mutants-ci 227 s, 222 s; formal-ci 1,594 s, 1,584 s
   * - the release commit named in the README, with the fast random start, the bench reads, the longest suites first
       and the counter and histogram proofs on Yices, alone on the machine
     - 8
     - 1,232 s (20.5 min)
     - 8,674 s (144.6 core-min)
     - test 1,210 s, 5,977 s; coverage 1,112 s, 1,379 s; mutants-ci 138 s, 137 s; formal-ci 1,047 s, 1,160 s
   * - the same commit, beside the release's layouts, proofs, mutant runs, extra seeds and coverage run on the other
       six cores
     - 2
     - 4,387 s (73.1 min)
     - 8,639 s (144.0 core-min)
     - test 4,362 s, 5,925 s; coverage 1,479 s, 1,437 s; mutants-ci 149 s, 148 s; formal-ci 1,112 s, 1,104 s

The first of those runs failed on the stress suite, which the record writer change had broken. The second and
third passed. The eight-core run failed only in ``make mutants-ci``, on three mutant rows whose lines a proof-size
parameter of the completion unit had shifted. The rows were moved to their new lines, the two that CI runs were
killed again, and the equivalent one was proved again. Every other step of that run passed.
The two-core run then passed every step (802 tests passed and none failed) in 73.8 minutes, under the
90-minute limit, and the eight-core run took 25.0 minutes, under the 30-minute one. The same work took less CPU
on two cores than on eight.

The two rows before the release commit's ran at once, one pinned to two cores and the other to the remaining six,
so no eight-core run of that commit was made. Both failed only on
``system:test_system.test_register_steps_and_set_keep_pairs_under_line_rate`` (852 passed, 1 failed, the test now in
``system_steps``), at its final comparison, on a sort in the matcher model that the mark's new slot flag had broken.
The model was mended, and that test then passed alone (374 s of CPU at seed 1). The two-core run took 82.8 minutes,
under the 90-minute limit. The six-core run took 32.9 minutes, above the 30 minutes we allow on eight cores, because
one job, the ``system`` suite with the lock case and the three step cases in one simulation (1,646 s of wall time),
set its length. The step cases were then moved into a suite of their own, ``system_steps``, so that the two halves
run side by side. Run alone after the move, ``system_steps`` took 832 s of wall time at seed 1 and the lock case
about 813 s in the runs above, so neither sets a floor near 30 minutes. The CI run that landed the commit after that
move took 1,443 s (24.1 minutes) in all on the eight-core build machine. Its step times were not kept.

The release commit's two-core run passed every step (984 tests passed, and the 4 that failed are the servo
testbench's two known failing tests at both seeds) in 92.1 minutes, over the 90-minute limit. It ran while the
release's layouts, proofs, mutant runs and the coverage run of all suites kept the other six cores busy, and then
beside the six-core run, and its simulations took up to about half again as much CPU as alone: the top suite took
269 s at seed 1 there, against 176 s when it ran by itself on the commit before the last tests joined it (three
tests fewer, about 20 s of CPU). After the cuts the two-core run passed every step (926 tests passed, the same 4 known failures, and
50 proof tasks with 10 left to ``make formal``) in 88.5 minutes, under the 90-minute limit by 1.5 minutes. It ran
alone, but the same simulations took up to 14% more CPU than in the release commit's run (``system_steps`` 963 s
against 850 s), so the margin depends on the machine's speed on the day. No eight-core run of these commits was
made.

Measured for the 75-minute limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The last two-core run spent 10,510 s of CPU in 5,307 s, so both cores were busy for 99% of it and the jobs
already pack onto two cores. That run can only get shorter if its jobs take less CPU. The measurements below were
made with subsets of the suites on the shared eight-core machine, at most two jobs at a time. The same run took up
to twice as much CPU when the other workers loaded the machine (the forward step case took from 83 s to 191 s), so
only runs made side by side are compared. No ``.ci/run``, whole ``make test`` or whole ``make coverage`` was run.

.. list-table::
   :header-rows: 1

   * - what was measured
     - runs
     - CPU (s)
     - kept
   * - fast two-state form of the random start
     - ``sync_reset``, ``top`` at seed 1, a step case, each against the plain form
     - 199.8, 134.3, 185.7 against 220.4, 139.4, 181.9
     - yes
   * - bit-string reads in the benches
     - forward step case of ``system_steps`` against the previous commit
     - 83.3 against 86.3
     - yes
   * - both of the above together
     - lock case of the system suite at seed 1 against the commit before either
     - 795.2 against 841.8
     - yes
   * - one simulation and one build thread
     - ``top`` at seed 1, a step case, ``tod`` on two cores, each against the default
     - 97.4, 173.0, 71.5 and 74.7 against 102.4, 190.0, 62.6 and 68.7
     - no, within the spread
   * - the simulator's cache folder
     - the top-level harness and a one-line module, run twice
     - the folder stayed empty
     - no
   * - Verilator ``-O0`` instead of ``-Os`` for the generated code
     - build of the top-level harness, then the ``top`` coverage run at seed 1
     - build 69.8 against 130.2, run 400.5 against 129.7
     - no
   * - Verilator ``-O1``
     - build of the top-level harness
     - 120.9 against 130.2
     - no
   * - ccache between builds, with its folder in ``build/ccache``
     - ``pps`` build after the top-level build, against an empty cache
     - 5.8 against 22.9
     - as before
   * - Bitwuzla for the matcher's ``prove`` (Yices today)
     - ``lh_ab_match`` ``prove``
     - 344.8 against 216.0
     - no
   * - Yices for the matcher queue's ``d4`` (Bitwuzla today)
     - ``lh_rec_dma_srcq`` ``d4``
     - stopped by hand at 226 s of wall time without an answer, against 66.8
     - no
   * - Yices for the counter proof (Bitwuzla before)
     - ``lh_tod`` ``prove`` and ``cover``
     - 19.6 and 4.9 against 36.3 and 15.3
     - yes
   * - Yices for the histogram proof (Bitwuzla before)
     - ``lh_hist`` ``prove`` and ``cover``
     - 4.5 and 5.1 against 6.4 and 15.3
     - yes
   * - Yices for four more Bitwuzla tasks
     - ``lh_rec_dma_e2e`` ``records`` and ``ring``, ``lh_rec_dma_cpl`` ``prove``, ``lh_rec_dma_srcq`` ``d16``
     - stopped by hand without an answer after 240, 181, 198 and 129 s of wall time, against 101.9, 71.5, 83.4
       and 50.8
     - no

The builds count the Verilator step and the C++ compile, with an empty cache. ccache shares the runtime between the
unit builds, but not with the top-level build, because Verilator compiles that harness without timing support and
so with other defines. Under cProfile the forward step case spent 38% of its Python time in the top-level monitor's
cycle loop, which already reads nets as bit strings and sleeps in idle cycles, 18% in the stream sources of
cocotbext-axi, which write their nets in every cycle, and 12% in the net reads of the record and PTP benches and
the memory model, which the change above makes cheaper. In ``sync_reset``, 99% of the samples that perf took fell
in the simulator and 1% in Python, so the closed-loop suites gain nothing from faster bench code. The simulator
itself is slow there because cocotb is attached. A test that only waits on a timer runs the top-level harness at
about 0.22 ms of CPU per cycle (30,000 cycles in 6.6 s), while the same harness without cocotb, out of reset and
with the same random start, runs a million cycles in 5.6 s. None of the simulator's options that we tried changed
that figure (``tools/README.rst``).

The estimate below applies these figures to the step times of the last two-core run (test 6,837 s, coverage 1,833
s, mutants-ci 222 s, formal-ci 1,584 s, and 34 s for the installs, lint and elab). The fast form saved nothing
measurable on the step case, 3.7% on ``top`` and 9.3% on ``sync_reset``, and the bench reads save about 3.5% of the
Python-bound top-level runs, which we take as half of the step, so the test step comes to between 6,100 and 6,500
s. Coverage runs in Verilator and keeps its 1,833 s, less about 30 s in the benches. The formal step saves about 39
s on the counter and histogram proofs and comes to about 1,545 s. Mutants-ci comes to about 210 s. That is 9,690 to
10,090 s of CPU, or 81 to 84 minutes on two cores, still over the 75-minute limit. On eight cores the lock case of
the system suite now starts at once and sets the floor. It took 1,081 s of CPU alone in an earlier run, and a
loaded machine can add up to half as much again, less the 5.5% that the side-by-side pair above saved. The whole
run's CPU spread over eight cores is about 21 minutes, so we estimate 22 to 28 minutes, under the 30-minute limit.
Both figures were estimates, made before the release runs below.

Both lengths were then measured on the release commit, in clean clones with an empty home folder (the table
above). On eight cores, alone on the machine, ``.ci/run`` took 20.5 minutes, with the system suite's lock case
starting first. Held to two cores with taskset, beside the release's layouts, proofs, mutant runs, extra seeds and
coverage run on the other six cores, it took 73.1 minutes, 1.9 minutes under the limit. Both runs spent about 144
core-minutes, against 175 in the last two-core run before these changes, so the estimate above was pessimistic: the
new tests and rules of the release add little, and the CPU of the same runs changes by up to about 14% between
days.

The closed-loop suites in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each suite ran at its CI seed, two runs at a time on the shared eight-core machine: in Verilator with
``make -j2 test-verilator-suites``, on the simulator with
``make -j2 test-system test-system_steps test-sync_var test-sync_reset SIM_VERILATOR=no`` and ``make test-sync``
(before the switch, beside the first Verilator build). Both forms gave the same results: the same tests passed at
the same simulated times, with the same figures in the logs (target 2's largest offset of 0.287 ns from +50 ppm and
0.285 ns from -50 ppm, target 3's RMS offset of 1.042 ns, the lock after 51 intervals, the decoded Delay_Reqs and
the stamps checked), although Verilator starts every variable of the harness as well as of the design from a random
value. The Verilator runs use one thread, so their wall time is their CPU time.

.. list-table:: CPU time (s) of each run at its CI seed
   :header-rows: 1

   * - suite
     - simulator
     - Verilator
   * - ``sync``
     - 448
     - 267
   * - ``sync_var``
     - 456
     - 269
   * - ``sync_reset``
     - 253
     - 126
   * - ``system``
     - 324
     - 203
   * - ``system_steps``
     - 315
     - 217
   * - all five
     - 1,796
     - 1,082, and 107 for the build with an empty compiler cache

Verilator gains less than its compiled form would suggest, because there about half of the CPU goes to Python. perf
of the +50 ppm test of ``sync`` put 38% of the samples in the model and 55% in Python: the bench's per-cycle monitor
and servo models, and cocotb's clock, which the test starts in Python under ``LH_EXTERNAL_CLOCK``. Three other forms
were measured and are not used:

* Every net writable from cocotb, as in the coverage build: that test took 230 s against 127 s.
* cocotb's clock in C (``impl="gpi"`` on the ``Clock`` that the top-level environment starts): the five suites took
  848 s against 1,082 s in ``make -j2 test-verilator-suites``, with the same logs. It was taken up afterwards, with
  the peer-to-peer suites: the eight suites then passed with ``make -j3 test-verilator-suites`` in 1,248 s of CPU, the
  flood run (added later) in 236 s more. Target 3's RMS offset there was 1.044 ns, against 1.042 ns on the simulator,
  because the random start of the harness differs.
* The coverage build with only the harness writable: the ``top`` coverage run took 65 s against 101 s, but the build
  211 s against 133 s, and ``top``, ``ptp`` and ``rec_long`` share one build.

The other top-level suites would gain as much, but only the closed-loop suites are switched. At CI's seeds
(``test_ARGS`` in ``.ci/steps.mk``),
``make -j2 test-top test-rec_long test-stress test-ptp test-rec test-stress_short`` took 692 s of CPU on the
simulator and 411 s in Verilator (with ``NAME_SIM=verilator`` of each on the command line, and the same results),
and ``make -j2`` of every unit suite's ``test-NAME`` and ``test-model`` took 521 s on the simulator.

So the runs of ``make test`` at CI's seeds took 3,009 s of CPU on the simulator and take 2,402 s in the new form,
build included, 20% less. The effect on ``.ci/run`` is an estimate, because it was not run: the release commit's
two-core run spent 5,925 s in ``make test``, about twice these figures (that run kept both cores busy with all four
steps), and 20% less is about 4,730 s. The whole run would then take about 7,440 s (124 core-minutes) against
8,639 s (144.0).

After the peer delay mechanism
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the peer delay suites added and every closed-loop suite in Verilator (commit ``c655f63``), two clean clones ran
``bash .ci/run`` side by side, one held to two cores and one to the other six, both with an empty home folder. Both
passed every step, with 1,205 tests passed and none failed.

.. list-table::
   :header-rows: 1

   * - cores
     - wall
     - CPU
     - steps (wall, CPU)
   * - 2
     - 3,226 s (53.8 min)
     - 6,261 s (104.4 core-min)
     - test 3,211 s, 3,287 s; coverage 2,251 s, 2,232 s; mutants-ci 103 s, 102 s; formal-ci 626 s, 626 s
   * - 6
     - 1,366 s (22.8 min)
     - 6,215 s (103.6 core-min)
     - test 1,353 s, 3,242 s; coverage 925 s, 2,235 s; mutants-ci 145 s, 110 s; formal-ci 502 s, 614 s

If another machine of the same kind took 1.44 times as much CPU, as one did on the release commit, the two-core run
would take about 78 minutes, under the 90-minute limit. No eight-core run of this commit was made. The six-core run
spread 103.6 core-minutes over 22.8 minutes, so eight cores would not take longer.

With the sign-off fixes (commit ``90f516c``, whose RTL and tests are those of ``48e3a76``), the same pair of runs
passed every step, with 1,217 tests passed and none failed.

.. list-table::
   :header-rows: 1

   * - cores
     - wall
     - CPU
     - steps (wall, CPU)
   * - 2
     - 3,041 s (50.7 min)
     - 5,963 s (99.4 core-min)
     - test 3,022 s, 3,213 s; coverage 2,035 s, 2,026 s; mutants-ci 93 s, 92 s; formal-ci 613 s, 613 s
   * - 6
     - 1,297 s (21.6 min)
     - 6,827 s (113.8 core-min)
     - test 1,284 s, 3,442 s; coverage 895 s, 2,429 s; mutants-ci 130 s, 130 s; formal-ci 669 s, 814 s

At 1.44 times the CPU the two-core run would take about 73 minutes. An eight-core run of commit ``48e3a76`` beside
the synthesis, two layouts and the gate-level run took 1,247 s and 129.0 core-minutes, which the load beside it
inflates.

Commit ``389fb26``, which changes only the known issues and a comment of the top-level model, runs the same tests.
It was run alone on the machine in two clean clones, first on all eight cores and then held to two. Both passed
every step, with 1,217 tests passed and none failed.

.. list-table::
   :header-rows: 1

   * - cores
     - wall
     - CPU
     - steps (wall, CPU)
   * - 8
     - 2,251 s (37.5 min)
     - 15,517 s (258.6 core-min)
     - test 2,219 s, 8,457 s; coverage 1,679 s, 5,186 s; mutants-ci 271 s, 273 s; formal-ci 1,009 s, 1,570 s
   * - 2
     - 5,433 s (90.6 min)
     - 10,576 s (176.3 core-min)
     - test 5,412 s, 5,929 s; coverage 3,598 s, 3,590 s; mutants-ci 160 s, 159 s; formal-ci 878 s, 877 s

The two-core run took 1.77 times the CPU of the sign-off run above for the same tests, more than the 1.44 times
seen on the release commit. It was over the 90-minute limit by 33 s, and the eight-core run was over the 30-minute
limit by 7.5 minutes. ``make test-top SEEDS=1`` run alone after the eight-core run took 188 s of CPU, against
318 s for the same run inside it, so on eight cores the runs slow one another as well.

Layout
------

The whole block synthesizes to about 435,000 cells, too many for one run of the layout flow on this machine, so
``make pnr`` lays it out unit by unit. Each unit is synthesized on its own from the RTL, placed and routed by the
stock OpenROAD-flow-scripts on ASAP7 from ``syn/config.mk`` and ``syn/constraints.sdc``, and its routed netlist is
then proved equal to the RTL at the same parameters. The register file macros behind ``lh_ram_1r1w`` are placed as
macros from the platform's fakeregfile LEF and Liberty views. The simulation models in ``dv/models`` are not used
here.

The clock is 3.0 ns at both corners, with 50 ps of setup and 20 ps of hold uncertainty. Every input and output
has a maximum delay of 1200 ps against the clock. The event input is the only false path, because it is
asynchronous and enters through the synchronizer. A unit passes when every net is routed, the router leaves no DRC
violation, no setup or hold slack is negative at the slow (WC) or the fast (BC) corner, and the equivalence proof
succeeds. A proof that times out or ends undecided is a failure.

The minimum delays describe the neighbour that each port has in the chip, a flop on the same clock tree as the unit.
An input can change no earlier than the clock's arrival at that flop plus its clock-to-Q, and an output must hold
until the clock has reached the capturing flop and its hold time has passed. We give both against the clock at a
register clock pin of the unit itself (``set_input_delay -reference_pin``, at the first flop the timer lists), so
they carry the insertion delay of the unit's own tree at each corner: 32 ps of clock-to-Q after it for an input,
and 29 ps of hold time for an output (an output delay of -29 ps). A single figure would not do, because the
insertion delay grows with the unit and nearly doubles from BC to WC. The small and the large unit below, and the
two units that set the constraint's figures, show it:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - insertion WC (ps)
     - insertion BC (ps)
     - clock-to-Q WC, BC (ps)
     - hold time WC, BC (ps)
   * - ``lh_lane_route``
     - 2,935
     - 71.8 to 83.4
     - 38.9 to 46.6
     - 74.1, 34.4
     - 25.5, 13.7
   * - ``lh_rec_dma_intake``
     - 36,895
     - 161.0 to 186.9
     - 95.4 to 115.7
     - 72.6, 34.2
     - 25.8, 13.9
   * - ``lh_ts_tx``
     - 16,448
     - 139.9 to 158.1
     - 79.7 to 93.3
     - 71.2, 33.0
     - 27.9, 13.7
   * - ``lh_servo``
     - 17,587
     - 131.5 to 151.2
     - 75.3 to 88.1
     - 72.9, 34.2
     - 28.8, 13.9

These figures are the clock section of ``build/pnr/NAME/reports/asap7/NAME/base/unit_figures.rpt``, written by
``syn/unit_report.tcl`` from the routed layouts of ``make pnr`` under the constraints described here. Insertion is
the earliest and latest arrival of the rising edge at a register clock pin, macros included
(``report_clock_latency``). Clock-to-Q is the smallest clock-to-output arc and hold time the largest hold check of
any flop, each at one corner. The constraint takes the smallest clock-to-Q (33.0 ps, ``lh_ts_tx`` at BC) and the
largest hold time (28.8 ps, ``lh_servo`` at WC) of the 17 units that route, rounded outwards. The figures were
first read from ``lh_lane_route`` and ``lh_rec_dma_intake`` under the earlier 50 ps minimum delays, which gave
34 ps and 26 ps. Eight units laid out with those showed a clock-to-Q down to 32.9 ps and hold times up to 28.9 ps,
so the figures were widened to the present ones and every unit was laid out again.

The reference is one flop, so its own skew against the other registers is not covered. In the four trees above the
registers span 8 to 26 ps, about the hold uncertainty. The matcher's tree is far wider. In its layout on 64x64
macros the clock reaches the macros at 239 ps (WC) and 142 ps (BC) and the latest flops at 609 ps and 362 ps, so its
ports are checked against a neighbour clocked somewhere in that span (in an earlier attempt on 128x64 macros the
reference flop lay at 449 ps at WC, near the late flops). The output delay also assumes that the neighbour captures
in a flop. Where an input drives a macro pin directly, as the matcher's message sequence number drives the payload's
read address, the macro's hold time is 50 ps, so the sending unit's output check is 21 ps short of it.

Hold uncertainty stays at 20 ps. With the first figures (34 and 26 ps), ``lh_rec_dma_intake`` laid out at 50 ps
took 16,693 hold buffers (52,996 cells instead of 36,730) and still ended 7.4 ps short at BC, so repair does not fit
there.

Each layout has its own folder ``build/pnr/NAME``. Two layouts run side by side (``PNR_JOBS``) with one core each
(``PNR_CORES``), the likely hard ones first, and a layout is redone when an RTL file or a layout setting changes.
``syn/unit_report.tcl`` runs after the flow's final report and writes the figures of the unit, and
``syn/pnr_table.py`` collects them into ``build/pnr/table.txt``. The table script fails on a missing report, a
missing section or a line it cannot parse, and ``make pnr`` fails if any unit misses.

Three units are past 40,000 cells at full size. Two are laid out at a smaller size, and the matcher whole at full
size. Every other unit is laid out whole at full size.

.. list-table::
   :header-rows: 1

   * - unit
     - cells at full size
     - laid out as
   * - ``lh_rec_dma``
     - 65,930
     - the whole unit with smaller queues (36,779 cells), and each of its five sub-units alone at full size, see
       the next table
   * - ``lh_hist``
     - 47,544
     - the whole unit at ``CNT_W = 20`` instead of 40 (25,164 cells), with ``FEED = 0``
   * - ``lh_ab_match``
     - 53,214
     - the whole unit at full size, with ``FEED = 0`` and its 128 payload macros placed by
       ``syn/lh_ab_match_macros.tcl`` (see The matcher below)

The feed and timing receive units are ``lh_ts_rx`` at ``FEED = 1`` and ``FEED = 0``. The cell counts above are
from the synthesis step of ``make pnr``, the matcher's from its own layout run on 64x64 macros.

The record writer has six layouts. The whole unit holds the logic of ``lh_rec_dma.sv`` itself (the ring state
machine, the ring base and mask, the copy of the time bus, the status counters, the first-error capture and the
event flops) and its paths to and from every sub-unit, which no sub-unit layout contains. It is laid out with three
sizes made smaller through the parameters of ``lh_rec_dma``, whose defaults give the full design. The five sub-unit
layouts are the full-size check of the sub-units, each with the port delays above at its own ports.

.. list-table::
   :header-rows: 1

   * - layout
     - contains
     - sizes
   * - ``lh_rec_dma``
     - the writer's own logic and all five sub-units
     - matcher queues of 4 records instead of 16 (``MATCH_QUEUE_DEPTH = 4``), a main FIFO of 16 entries instead
       of 64 on six macros (``MAIN_FIFO_DEPTH = 16``), and 8 data bursts in flight instead of 32 with a write log
       of 12 writes instead of 36 (``DATA_BURSTS = 8``)
   * - ``lh_rec_dma_intake``
     - both matcher queues with their loss intervals, both arbiters and the stage into the main FIFO
     - full
   * - ``lh_rec_dma_cpl``
     - the completion table, the write log and the B channel
     - full
   * - ``lh_rec_dma_burst``
     - the open buffer, the burst cutting and the AW and W channels
     - full
   * - ``lh_rec_dma_fetch``
     - the descriptor cache and the AR and R channels
     - full
   * - ``lh_rec_dma_ramq``
     - the main FIFO, 259 bits by 64 on twelve macros, and its prefetch buffer
     - full

Where the reference of the equivalence check holds an x, the routed netlist may hold any value there. The RTL
writes no x of its own and no unit reads past the end of an array. A fresh synthesis of every unit's reference
finds x constants in ``lh_ab_match``, ``lh_csr``, ``lh_pps``, ``lh_ptp_engine``, ``lh_rec_dma_burst``,
``lh_rec_dma_intake``, ``lh_servo``, ``lh_tod`` and ``lh_ts_tx``, and the whole ``lh_rec_dma`` holds those of its
intake and burst units. Each such run lists them in ``build/pnr/NAME/equiv_dont_care.txt``.

Results
~~~~~~~

The figures below come from ``make pnr`` on the release commit named in the README, in a clean clone, every unit
laid out again, two at a time with two cores each (``PNR_JOBS=2 PNR_CORES=2``), beside the two-core CI run and the
release's proofs and mutant runs. All 18 layouts meet every check. Cells and area count every cell of the routed
layout except fill and tap cells, so they include the clock tree, the buffers and the hold buffers that the flow
adds. ``lh_ptp_parse`` has 1,759 hold buffers added at clock tree synthesis, which has not been looked into.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area (um2)
     - utilization (%)
     - setup WC (ps)
     - hold BC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - unrouted
     - DRC
     - equivalent
     - result
   * - ``lh_ab_match``
     - 74,329
     - 128
     - 38,693
     - 37.3
     - 414.0
     - 15.1
     - 486.2
     - 23.3
     - 0
     - 0
     - yes
     - met
   * - ``lh_rec_dma_intake``
     - 36,895
     - 0
     - 5,266
     - 43.1
     - 275.9
     - 18.3
     - 414.1
     - 35.8
     - 0
     - 0
     - yes
     - met
   * - ``lh_servo``
     - 17,289
     - 0
     - 2,261
     - 47.5
     - 502.5
     - 16.7
     - 1141.7
     - 33.0
     - 0
     - 0
     - yes
     - met
   * - ``lh_ptp_engine``
     - 29,492
     - 0
     - 4,030
     - 49.8
     - 408.3
     - 16.8
     - 481.5
     - 40.4
     - 0
     - 0
     - yes
     - met
   * - ``lh_csr``
     - 32,303
     - 0
     - 3,772
     - 28.5
     - 370.0
     - 16.5
     - 451.8
     - 31.9
     - 0
     - 0
     - yes
     - met
   * - ``lh_rec_dma_cpl``
     - 22,612
     - 0
     - 3,172
     - 43.7
     - 95.2
     - 19.7
     - 330.1
     - 32.8
     - 0
     - 0
     - yes
     - met
   * - ``lh_hist``
     - 28,535
     - 0
     - 4,004
     - 43.7
     - 446.0
     - 15.9
     - 1131.6
     - 19.4
     - 0
     - 0
     - yes
     - met
   * - ``lh_msg_stamp``
     - 18,534
     - 0
     - 2,653
     - 45.0
     - 380.9
     - 17.2
     - 469.9
     - 36.9
     - 0
     - 0
     - yes
     - met
   * - ``lh_ts_tx``
     - 15,879
     - 0
     - 2,292
     - 47.8
     - 441.8
     - 15.5
     - 497.4
     - 24.8
     - 0
     - 0
     - yes
     - met
   * - ``lh_tod``
     - 11,999
     - 0
     - 1,561
     - 49.2
     - 925.0
     - 16.1
     - 1360.0
     - 38.6
     - 0
     - 0
     - yes
     - met
   * - ``lh_ts_rx_feed``
     - 8,952
     - 2
     - 1,749
     - 44.0
     - 438.9
     - 19.1
     - 498.6
     - 34.9
     - 0
     - 0
     - yes
     - met
   * - ``lh_ts_rx_timing``
     - 8,724
     - 0
     - 1,250
     - 45.8
     - 892.6
     - 18.0
     - 1343.6
     - 42.4
     - 0
     - 0
     - yes
     - met
   * - ``lh_ptp_parse``
     - 10,294
     - 0
     - 1,258
     - 51.8
     - 1238.3
     - 16.8
     - 1523.3
     - 41.5
     - 0
     - 0
     - yes
     - met
   * - ``lh_rec_dma_burst``
     - 7,230
     - 0
     - 885
     - 50.3
     - 112.9
     - 19.7
     - 331.9
     - 36.4
     - 0
     - 0
     - yes
     - met
   * - ``lh_rec_dma_fetch``
     - 4,520
     - 0
     - 606
     - 46.1
     - 441.6
     - 20.1
     - 498.4
     - 29.8
     - 0
     - 0
     - yes
     - met
   * - ``lh_rec_dma_ramq``
     - 4,710
     - 12
     - 1,797
     - 43.1
     - 1097.9
     - 21.0
     - 1416.2
     - 51.9
     - 0
     - 0
     - yes
     - met
   * - ``lh_lane_route``
     - 2,935
     - 0
     - 346
     - 61.9
     - 198.4
     - 19.7
     - 382.9
     - 36.9
     - 0
     - 0
     - yes
     - met
   * - ``lh_pps``
     - 11,197
     - 0
     - 1,569
     - 44.0
     - 744.6
     - 18.3
     - 1290.5
     - 38.1
     - 0
     - 0
     - yes
     - met

The path from ``i_rst_n`` to the AXI4-Lite ready outputs of ``lh_csr`` (``o_csr_awready``, ``o_csr_wready`` and
``o_csr_arready`` are gated by the reset) keeps 370.0 ps at the slow corner in the routed layout. The valid outputs
of the record writer's burst and fetch units, the receive units, the stampers and the Delay_Req transmitter are
gated by the reset as well, so that they are low in every reset cycle. That path is the worst setup path at the
slow corner of ``lh_rec_dma_fetch`` (441.6 ps, to ``o_axi_arvalid``), ``lh_ts_tx`` (449.1 ps, to ``o_tx_tvalid``)
and ``lh_ts_rx_feed`` (438.9 ps, to ``o_tag_valid``). Before the gating these three units kept 766.0, 902.8 and
955.2 ps at that corner, so the gating cost them 324 to 516 ps, and each still keeps over 400 ps.
Before placement the reset is one unbuffered net that reaches every unit, so the whole-design synthesis
(``make synth``) leaves the paths from ``i_rst_n`` out, through ``syn/synth_whole.sdc``. Before that constraint its
layout estimate missed the clock by 18 ps on such a path (``i_rst_n`` to ``o_axi_wvalid``).

Layouts after the peer delay mechanism
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The peer delay mechanism changed five units, and those five were laid out again by the same per-unit rule, two at a
time with one core each::

   make -k -j2 PNR_JOBS=2 build/pnr/{lh_ts_tx,lh_servo,lh_ptp_engine,lh_ptp_parse,lh_csr}/unit.done

followed by ``syn/pnr_table.py`` over the five. The engine was laid out again once more after the responder's
correction add was split, and the table gives that run. The servo has changed since (Sign-off of the current RTL
below). All five meet every check, and every routed netlist was proved equal to its RTL. The other 13 layouts of the
release were not run again, because their RTL did not change.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - utilization (%)
     - setup WC (ps)
     - hold BC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - unrouted
     - DRC
     - equivalent
   * - ``lh_ptp_engine``
     - 47,828
     - 6,377
     - 48.6
     - 418.3
     - 16.8
     - 486.3
     - 35.6
     - 0
     - 0
     - yes
   * - ``lh_ts_tx``
     - 21,833
     - 3,050
     - 48.3
     - 354.8
     - 12.9
     - 447.2
     - 26.7
     - 0
     - 0
     - yes
   * - ``lh_servo``
     - 19,193
     - 2,462
     - 48.0
     - 553.9
     - 15.4
     - 1,172.2
     - 37.4
     - 0
     - 0
     - yes
   * - ``lh_csr``
     - 37,212
     - 4,336
     - 28.2
     - 430.1
     - 15.8
     - 485.8
     - 27.7
     - 0
     - 0
     - yes
   * - ``lh_ptp_parse``
     - 10,241
     - 1,246
     - 51.9
     - 1,213.3
     - 16.2
     - 1,507.4
     - 28.4
     - 0
     - 0
     - yes

The engine has 33,759 cells at the layout's synthesis step, under the 40,000 at which a unit is laid out at a
smaller size, and 47,828 once routed, of which about 9,300 are hold buffers. Its worst setup path at the slow corner
runs from ``i_dreq_busy`` to ``o_dreq_req``, a port-to-port path of the Delay_Req scheduler. The transmitter's runs from ``i_rst_n`` to
``o_preq_ready``, and the servo's from ``i_restart`` to a counter. In the routed layouts the smallest clock-to-Q is
33.20 ps and the largest hold time 28.35 ps, still within the 32 ps and 29 ps that the constraint file's minimum
delays assume.

With the peer delay mechanism the whole design synthesized to 460,983 cells (117,820 registers, 128,733 um2) with
no negative slack, and the synthesis tool's layout estimate met the clock by 120 ps (``make synth`` with
``SYNTH_THREADS=2``). Every unit kept at least 249.3 ps, the PTP engine 325.2 ps. Before the responder's correction add was split, the engine kept
only 137.5 ps, on the upper half of that add, under the 150 ps early warning.

The record writer whole
~~~~~~~~~~~~~~~~~~~~~~~

The whole record writer, at the sizes given above, was laid out on its own with four cores by the rule that
``make pnr`` uses for it, and its table line was made by ``syn/pnr_table.py``::

   make build/pnr/lh_rec_dma/unit.done PNR_CORES=4
   python3 syn/pnr_table.py --out build/pnr lh_rec_dma:lh_rec_dma

The first attempt met every check, with no setting of its own in ``syn/config.mk``, and the routed netlist was
proved equal to the RTL at the same parameters with the six macros compared at their pins.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area (um2)
     - utilization (%)
     - setup WC (ps)
     - hold BC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - unrouted
     - DRC
     - equivalent
     - wall time
   * - ``lh_rec_dma``
     - 43,634
     - 6
     - 6,593
     - 44.0
     - 410.0
     - 14.5
     - 480.7
     - 26.3
     - 0
     - 0
     - yes
     - 101 s

Synthesis gave 36,779 cells, 10,173 of them registers, and the routed count adds the clock tree, the buffers and
the hold buffers. The wall time covers synthesis and the reference (6 s), the layout (88 s) and the equivalence
check (7 s). The worst setup path at WC is the intake's histogram grant, from ``i_hrec_valid[1]`` to
``o_hrec_ready[0]``, a port-to-port path under both port budgets. The worst path between registers at WC runs from
the completion unit's lost-record valid into the writer's own lost-record counter (``cnt_lost_r``) and keeps
803.9 ps. So the counters' events, which reach the sub-unit layouts' ports against the 1,200 ps budget, keep a wide
margin on their routed wires here. The worst hold path at BC runs from the intake's stage into a main FIFO macro.
The clock reaches the registers at 132.5 to 214.3 ps (WC) and 81.7 to 126.1 ps (BC), and the smallest clock-to-Q
(33.3 ps, BC) and the largest hold time (25.7 ps, WC) lie within the 32 ps and 29 ps that the constraint file's
minimum delays assume.

Sign-off of the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the figures above, the servo gained a register that holds its clamp range through an update, the record
writer gained size parameters, and the concurrent assertions of every unit changed. Synthesis reads no assertion,
and the record writer's parameters give the same netlist at their defaults (``lh_rec_dma``, ``lh_rec_dma_intake``,
``lh_rec_dma_cpl`` and ``lh_rec_dma_burst`` synthesized by the layout's synthesis step at full size before and
after gave the same netlists), so of the unit layouts only the servo's netlist changed. On commit ``48e3a76`` the
servo and the whole record writer were laid out again, two at a time with two cores each, and ``make synth`` and
``make gls`` were run:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - utilization (%)
     - setup WC (ps)
     - hold BC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - unrouted
     - DRC
     - equivalent
   * - ``lh_servo``
     - 19,281
     - 2,499
     - 48.0
     - 498.0
     - 18.0
     - 1,147.1
     - 35.6
     - 0
     - 0
     - yes
   * - ``lh_rec_dma``
     - 43,634
     - 6,593
     - 44.0
     - 410.0
     - 14.5
     - 480.7
     - 26.3
     - 0
     - 0
     - yes

The whole record writer gave the same figures as in its section above. The servo's worst setup path at WC still
runs from ``i_restart`` to a counter, and its clock-to-Q (33.8 ps at BC) and hold time (27.5 ps at WC) lie within
the constraint file's 32 ps and 29 ps. The other 17 layouts were not run again.

The whole design synthesizes to 462,033 cells (117,900 registers, 128,846 um2) with no negative slack, and the
synthesis tool's layout estimate meets the clock by 54 ps (``make synth`` with ``SYNTH_THREADS=4``). The PTP
parser keeps 98.5 ps, on the window byte enables from ``held_data_r``, which is under the 150 ps early warning, so
the target warns of it. Every other unit keeps at least 218.4 ps (the PTP engine). The parser's logic has not changed
since its layout, which keeps 1,213.3 ps at WC. ``make gls`` passed its three tests on the synthesized netlist from
X in 461 s of CPU.

The matcher
~~~~~~~~~~~

``lh_ab_match`` holds its 4,096 x 128 payload in 128 macros of the 64x64 register file, 64 rows of two. Every
signal pin of a macro sits on one 28 um edge, so ``syn/lh_ab_match_macros.tcl`` stands them in 16 stacks of eight,
two stacks back to back, with the pins of every stack facing a channel of standard cells (20 um at the die's
edges, 30 um between pairs of stacks). Payload column 0 takes the left half of the core and column 1 the right
half. The script locks the macros, so that the macro placer leaves them where they are, and the core is drawn to
fit them (a 396 by 269 um die in ``syn/config.mk``). The layout was run on its own, with three cores, by the rule
that ``make pnr`` uses for the unit, and its table line by ``syn/pnr_table.py``::

   make build/pnr/lh_ab_match/unit.done PNR_CORES=3
   python3 syn/pnr_table.py --out build/pnr lh_ab_match:lh_ab_match

The first attempt on 64x64 macros, on commit ``80c862d``, met every check, and the ``make pnr`` run of the release
commit gave the figures in the results table above (74,329 cells, +414.0 ps setup at WC, +15.1 ps hold at BC). The
first attempt's figures:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - die (um)
     - utilization (%)
     - setup WC (ps)
     - hold BC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - unrouted
     - DRC
     - equivalent
     - wall time
   * - ``lh_ab_match``
     - 73,534
     - 128
     - 396 x 269
     - 37.2
     - 408.9
     - 14.7
     - 483.9
     - 24.4
     - 0
     - 0
     - yes
     - 253 s

Synthesis gave 53,214 cells. Clock tree synthesis added 4,046 hold buffers, and the rest of the growth is mostly tie
cells, one for each of the 8,192 write-mask pins that the wrapper holds high. Detailed routing took its 7,032
violations after the first pass down to none after the seventh, and the equivalence check proved the routed netlist
equal to the RTL with the 128 macros compared at their pins. The wall time covers synthesis, the reference, the
layout (about three minutes) and the equivalence check (about one minute).

In the matcher's own synthesis (``make synth SYNTH_TOP=lh_ab_match`` with a file list of the package, the common
units and the matcher), the registers that the payload read feeds keep at least 830.6 ps (``s2_aged_tbl_r``, whose
worst path starts at the forwarding compare) and the 128 bits of ``s2_entry_r`` at least 1,529.4 ps, well over the
150 ps margin. So the 64-to-1 row select needs no stage of its own, and the matcher's timing at its ports is
unchanged. A path report from the macros' read clock pins, run beside the synthesis script and not part of any make
target, gives the read path itself: it arrives at 1,353 ps through the row select (about 330 ps), the forwarding and
the age compare, and keeps 1,566.6 ps. The worst unit of that synthesis is the record stage, at 103.1 ps, on the
seconds rebuild from ``req_r`` to ``u_record.first_r``. That misses the 150 ps margin, although the record stage did
not change. The same run on the commit before, with the 128x64 payload, gave it 296.5 ps, so the figure moves with
the rest of the netlist, as the known issues describe for the whole-design run. The routed layout keeps 408.9 ps at
WC.

Before this, the payload sat in 64 macros of the 128x64 register file, and the matcher did not route. Two attempts
were made, one with the macro placer's own packing and one with the macros stood in eight stacks of eight on a 215
by 294 um die, under the first figures of the new minimum delays (34 and 26 ps). Both reached global routing with
about +420 ps of setup and +20 ps of hold slack, and detailed routing ended with 13,461 and 16,972 violations, so
extraction, timing and equivalence never ran. The ``make pnr`` run of the release commit, with the macro placer's
packing, ended with 8,150. Nearly all the violations lay within 0.2 um of a macro pin edge, mostly M4 spacing and
end-of-line faults, half of them against the macro's own M4 supply bars. The 128x64 LEF view starts those bars 0.024
um past the end of the 24 nm signal pins, less than the 0.04 um end-to-end spacing of M4, while the 64x64 and 32x46
views leave 0.072 um. Laid out alone on a die at 10% utilization, ``lh_ram_1r1w`` with two 128x64 macros
(``WIDTH = 128``, ``DEPTH = 128``) ended with 407 violations at one pin edge and with two 64x64 macros
(``DEPTH = 64``) with none. So the wrapper no longer uses the 128x64 macro, and the layout no longer reads its
views. The 64x64 payload takes 29,353 um2 of macro area against 17,612 um2 before.
