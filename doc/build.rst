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
       not a known issue.
   * - ``make test-NAME``
     - one suite, for example ``make test-common``
   * - ``make elab``
     - the synthesis tool's lint of the whole design, which refuses latches, combinational loops, and
       undriven or multiply driven nets. The register file macros stay black boxes.
   * - ``make mutants``
     - every row of the mutant table, see below
   * - ``make mutants-ci``
     - the rows whose unit is listed in ``dv/mutants/joined.txt``
   * - ``make synth``
     - the whole design at 333 MHz on the ASAP7 slow corner with the macros' Liberty views, then the
       worst setup slack of each unit in ``build/synth/lh_tsu/units.txt``. ``SYNTH_TOP`` and
       ``SYNTH_FILES`` take one unit and its file list instead.
   * - ``make coverage``
     - every suite in Verilator with line coverage at one seed, merged and summarized by unit, see the coverage page
   * - ``make formal``
     - the SymbiYosys proofs and a simulation of the same properties, see the formal page
   * - ``make tool-versions``
     - prints the versions of the four tools in ``tools/``

CI runs ``.ci/run``, which installs its packages, then runs ``make lint`` and ``make elab``, and then ``make test``,
``make mutants-ci``, ``make formal`` and ``make coverage`` side by side, each into its own log under ``build/ci``.
It prints the end of each log and fails if any of them fails. ``make synth`` runs outside CI.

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
``line``, ``old``, ``new``, ``unit``, ``suite`` and ``status``.

``dv/mutants/draw.sh`` draws the lines once. It lists the candidate lines of ``rtl/**/*.sv`` outside the
packages, the assertion blocks and the reset tests (a fault there only holds the unit in reset), splits them into control lines (conditions, handshakes, state,
counters and comparisons) and datapath lines, draws half of the rows from each with ``shuf`` fed by a
fixed random stream, and picks each line's fault from a fixed list: ``==`` and ``!=`` swapped, ``<`` to
``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped, ``&&`` and ``||`` swapped, an inverted ``if``
condition, ``1'b0`` and ``1'b1`` swapped, a dropped ``!``, and a dropped term of an ``&&``. Rows already in
the table are kept, so later draws only add rows.

``dv/mutants/run.sh`` first runs each named suite on an unchanged copy and stops with an error if that
fails. It then applies each row to its own copy and runs the row's suite at all of its seeds. A failed
test, a failed assertion or ``$error`` during a test, and the cycle watchdog count as a kill. A build
error, a wall-clock time-out, a crash with no failed test, and a line that no longer matches its ``old``
text do not, and they fail the target as a survivor does. Rows with the status ``waived`` are reported
and not run. The outcome of each row is written to ``build/mutants/results.tsv``.
