Building and testing
====================

The Makefile at the repository root runs every check. Run make from the root, because the file lists hold
paths relative to it. ``tools/README.rst`` lists the tool versions and the tool behind each step.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it does
   * - ``make lint``
     - Lints every top that exists with Verilator (``-Wall``) and slang, in three builds: shipped, with the
       bound checkers, and with the RAM macros mapped. Any warning fails.
   * - ``make elab``
     - Reads the shipped and the macro-mapped build of every top into synthesis under the chip rules. A
       latch, a combinational loop, an undriven or multiply driven net, or any warning fails.
   * - ``make test``
     - Runs every registered test in parallel with assertions on and prints a summary line.
   * - ``make mutants``
     - Applies every row of the mutant table (``dv/mutants/mutants.tsv``, deliberate test bugs) to a
       copy of the tree and runs the row's tests (see "Mutant table" below).
   * - ``make mutants-draw``
     - Draws further rows into the mutant table. Rows are only ever added.
   * - ``make formal``
     - Runs the formal proofs of ``dv/formal/`` (see the formal document).
   * - ``make coverage``
     - Runs every simulator test on Verilator and reports line, branch and cover point coverage (see
       the coverage document).
   * - ``make ci``
     - Runs lint, elab, test, mutants, formal and coverage. Each runs even when another fails, and
       the target fails if any did. Continuous integration runs ``.ci/run``, which installs the
       Python packages and calls this target.
   * - ``make synth``
     - Synthesizes the design (see the implementation document). Not part of ``make ci``.
   * - ``make synth-search-parts``
     - Synthesizes ``tdm_search`` alone with each part kept and prints its size by part (see the
       implementation document). Not part of ``make ci``.
   * - ``make pnr``
     - Lays out every unit of ``PNR_UNITS`` in turn, proves each routed netlist equal to its RTL and
       prints the figures of each layout (see the layout section of the implementation document). The
       target fails when a unit misses a goal. Not part of ``make ci``.
   * - ``make pnr-<unit>``
     - Lays out one unit, for example ``make pnr-ctl``.
   * - ``make pnr-report``
     - Prints the figures of the layouts in ``build/pnr/``.
   * - ``make pnr-gate``
     - Runs the unit test and a reset from unknown register values on the synthesized netlists of
       ``tdm_out``, ``tdm_ctl``, ``tdm_ingest`` and ``tdm_state_buf``, which ``make pnr`` writes. Not part
       of ``make ci``.
   * - ``make gate-units``
     - Synthesizes ``tdm_qr``, ``tdm_lll``, ``tdm_llr`` and the search pipeline on their own and runs a
       subset of each unit test on the netlist (``GATE_UNITS``, ``GATE_FILTER_<unit>``). Not part of
       ``make ci``.
   * - ``make gate-top-sv``, ``make gate-top``, ``make gate-top-reset``
     - Run one top-level case (``GATE_TOP_CASE``) through a plain testbench, the short case through
       cocotb, and the reset from unknown values on the netlist of the whole design that ``make synth``
       writes (``GATE_TOP_NETLIST``). Not part of ``make ci``.
   * - ``make gate-top-case``, ``make gate-top-sv-rtl``
     - Write the files of the plain testbench's case with the model (``GATE_TOP_CASE``), and run that
       testbench on the RTL build.
   * - ``make throughput``
     - Runs the throughput target job through ``tdm_top``. Not part of ``make ci``.
   * - ``make accuracy``
     - Measures the accuracy target with the model alone. Not part of ``make ci``.
   * - ``make operating-point``
     - Chooses the expansion constant and reports the stage load with the model. Not part of
       ``make ci``.
   * - ``make test-list``
     - Lists the registered tests.
   * - ``make tools``
     - Prints the version of every tool.
   * - ``make clean``
     - Removes the lint, elab and test results.

These variables change a run:

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Variable
     - Default
     - Meaning
   * - ``JOBS``
     - the core count
     - parallel lint, elab, test and mutant jobs
   * - ``COUNT``
     - ``30``
     - rows that ``make mutants-draw`` adds
   * - ``MUTANT_CONTROL``
     - half of ``COUNT``
     - control rows among the rows that ``make mutants-draw`` adds
   * - ``TESTS``
     - ``*``
     - comma-separated name patterns of the tests to run, for example ``make test TESTS='qr_*'``
   * - ``PNR_UNITS``
     - every instance of the layout section of the implementation document
     - the units and sub-units that ``make pnr`` lays out
   * - ``PNR_CORES``
     - ``4``
     - cores of each layout
   * - ``REQUIRE_ALL``
     - ``1``
     - with ``1``, a unit or top that does not exist yet fails lint and elab instead of being skipped
   * - ``GATE_TOP_CASE``
     - ``short``
     - the case of the plain top-level testbench (see "Gate-level cases" below)

File lists
----------

``rtl/tdm_top.f`` is the shipped build. It names the package and the interfaces, then includes
``rtl/common/common.f``, one list per unit (``rtl/<unit>/tdm_<unit>.f``) and finally the top.
``rtl/tdm_sim.f`` adds the checkers, which are bound with ``bind``: ``rtl/checkers/tdm_common_checkers.f``
for the primitives and one list per unit (``rtl/checkers/tdm_<unit>_checkers.f``). Each list holds one
path or ``-f`` line per line, in compile order.

A unit is linted and elaborated on its own as soon as its list names a source. It is compiled from the
package, the interfaces, the primitives and its own list, and checked through its testbench top
``dv/unit/<unit>/tdm_<unit>_tb_top.sv``, because only there do its interface ports get their types. A
unit without a testbench top is checked as ``tdm_<unit>``, where every interface keeps its default
parameters. ``tdm_top`` is checked once every unit exists. Until then the missing tops are reported as
skipped. The testbench top must pass lint and elab too, so keep it to plain wiring.

The macro-mapped build defines ``TDM_RAM_MACROS`` and adds the macro models in
``rtl/common/tdm_fakeram_models.sv``. In this build, every ``tdm_ram_sp`` of more than 4,096 bits is
tiled from the macro given by its ``MACRO_DEPTH`` and ``MACRO_WIDTH`` parameters.

Lint waivers are kept in ``rtl/lint/tdm_waivers.vlt`` for Verilator and ``rtl/lint/tdm_slang.f`` for
slang. ``rtl/lint/tdm_unit_waivers.vlt`` applies only when a unit is checked alone. Every waiver has a
comment that gives its reason.

Registering a test
------------------

Tests are listed in files named ``tests.toml`` anywhere below ``dv/``. Each unit keeps its own, for example
``dv/unit/qr/tests.toml``, and a test is registered by adding a block to it:

.. code-block:: toml

   [[test]]
   name = "qr_basic"
   unit = "qr"
   toplevel = "tdm_qr_tb_top"
   sources = ["dv/unit/qr/tdm_qr_tb_top.sv"]
   module = "test_tdm_qr"
   pythonpath = ["dv/unit/qr", "dv/model"]
   timeout = 300

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Key
     - Meaning
   * - ``name``
     - Unique test name, which is also its build folder ``build/test/<name>``. Start it with the unit name.
   * - ``toplevel``
     - The simulation top.
   * - ``pytest``
     - Instead of ``toplevel``, a list of pytest paths, such as ``["dv/model/tests"]`` for the model's own
       tests. Each test function counts as one test case.
   * - ``unit``
     - Compiles the package, the interfaces, the primitives with their checkers, and the unit's own RTL and
       checker lists, ahead of ``files`` and ``sources``.
   * - ``files``
     - Further simulator file arguments, such as ``["-f", "rtl/tdm_sim.f"]`` for a top-level test.
   * - ``sources``
     - Testbench sources, compiled last.
   * - ``module``
     - The cocotb test module. Without it, the top is run as a plain SystemVerilog testbench, which passes
       when the simulator exits with 0.
   * - ``pythonpath``
     - Folders with the test module and its imports.
   * - ``parameters``
     - Parameters of the top, for example ``{ DEPTH = 4 }``.
   * - ``defines``
     - Macros to define, for example ``["TDM_RAM_MACROS"]``.
   * - ``filter``
     - A regular expression that selects test functions of the module, to split a long module into
       several tests that run in parallel.
   * - ``seed``
     - The random seed of cocotb and the simulator (1 by default).
   * - ``timeout``
     - Seconds until the run is stopped and counted as failed (300 by default).

Paths are relative to the repository root. The test can find its build folder in the ``TDM_BUILD_DIR``
environment variable. Tests that write files must write them there.

Results
-------

Each test runs in ``build/test/<name>``, which holds ``sim.log`` with the command line at its top and the
cocotb ``results.xml``. The runner counts every test function in the results files, prints a line as each
test finishes, and ends with a line such as ``15 passed, 0 failed``. A run that leaves no results file,
exits with an error (a failed assertion in a bound checker does this), crashes or runs out of time counts
as a failure.

A test that is known to fail is listed in ``doc/known_issues.rst`` under "Failing tests". It still runs,
and it is reported as an expected failure that does not fail ``make test``. A listed test that passes is
reported, so that its entry can be removed.

Gate-level cases
----------------

The plain testbench of ``make gate-top-sv`` reads a case that ``dv/top/write_gate_case.py`` writes with
the model: the register steps, the beats of both input streams, the expected LLR beats and the pause
patterns. It drives the top through its ports alone, checks every LLR beat and every register read
against the model, and passes only with the line ``gate top: PASS``. The error cases run without
pauses, and each ends with a clean job that must leave bit-exact.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Case
     - Jobs and checks
   * - ``short``
     - 3 PRBs of 7 layers of mixed modulations with LLL and adaptive expansion, with gaps and
       backpressure
   * - ``layers``
     - jobs of 2, 5 and 8 layers, one PRB each, with gaps and backpressure
   * - ``skip``
     - two jobs queued, and both streams start the second one (1 PRB), so the first (10 PRBs) is skipped.
       Its 1,440 REs must leave erased with the PRB erased flag, then the second job with its LLRs.
       Both records and the counts of channel and RE framing events (1 each) and of erased PRBs (10)
       are checked
   * - ``abort``
     - the output is held from the start, the job (1 PRB) is sent whole, and ``CONTROL.ABORT`` is
       written once every beat is taken and the first RE waits on the output. That RE must keep its
       LLRs and the other 143 leave erased with the aborted flag. The ABORTED record, the ``ABORT``
       count and the log entry of tdm_ctl are checked, then a clean job runs
   * - ``framing``
     - a job of 3 PRBs whose second channel PRB has no ``tlast`` and whose third RE PRB has a beat
       dropped, then a clean job. The second PRB must leave erased with the PRB erased flag and the
       REs of the third erased. The record, the framing counts and the first log entry (tdm_ingest,
       with the PRB and tag of the channel fault) are checked

``top_gate_bench`` runs every case on the RTL build. It also checks that the testbench fails on a
flipped expected LLR bit, an unparsed line, a missing file and a short cycle watchdog, and that each
error case fails on a copy of the RTL with a fault planted in the path that it reaches.

Mutant table
------------

The mutant table holds 30 one-line faults of the RTL, half in control logic and half in the data
path, drawn with ``shuf`` across the units. Each row gives the file and line, the old and the new
text, the tests that must catch it and the operator that made it. The table is committed before
it is run.

``make mutants`` first runs every test named in the table on an unchanged copy of the tree and
stops if one of them fails, because a test that already fails can kill nothing. A test listed as
failing in the known issues is not counted there, so it cannot kill a row either. Each row is then
applied to its own copy in ``build/mutants/<row>``, the copy is linted for errors, and the row's
tests run one after another. The row is killed when one of them fails, and a testbench cycle
watchdog or a bound checker counts as a failure. A copy that does not build, a run without a
result and a wall-clock time-out fail the row instead. A row that survives passes only when its
equivalence proof in ``dv/mutants/proofs/`` passes or when it is listed in
``dv/mutants/waivers.tsv``, which may hold at most two rows, each with its reason. Use
``JOBS=2`` on a shared machine, because each job simulates on its own.

A row leaves the table only if it does not build or its line is gone. It then moves to
``dv/mutants/retired.tsv`` with its reason. A row whose old text has moved to another line or
file is kept and given the new place. New rows are drawn with ``make mutants-draw``, numbered after
the largest row ever drawn, retired rows included. To replace retired rows of one class, set
``MUTANT_CONTROL`` to the number of control rows, for example
``MUTANT_CONTROL=1 make mutants-draw COUNT=6``.

Current result
~~~~~~~~~~~~~~

``make mutants JOBS=2`` at commit 97c8c22 gave this result:

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Rows
     - Killed
     - Proved equivalent
     - Waived
     - Survived
     - Retired
   * - 30
     - 29
     - 1
     - 0
     - 0
     - 6

M33 survives its tests and is proved equivalent, because its group offset of 20 differs from the
original by 40, a multiple of 8, and only 3 bits of the sum select the R column. Both earlier
waivers are gone. M03 is now caught by the QR unit test ``test_commit_behind_ended_head``, which
builds the commit report behind an ended list head, and M29 was retired with its line.

The pipelining for timing removed the lines of six rows, which were retired:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Why its line is gone
   * - M09
     - A search stage now decides at a token's entry whether it needs its bank, so the exit-side
       line in ``tdm_search_stage`` no longer exists.
   * - M18
     - The QR loader takes its last-word flag from a further register stage.
   * - M19
     - The size reduction moved from ``tdm_lll_core`` to ``tdm_lll_sr``, which rounds a split
       product. The proof of this row was removed with it.
   * - M28
     - The size-reduction product left ``tdm_lll_core`` for the split product of ``tdm_lll_sr``.
   * - M29
     - A register stage added to ``tdm_llr_soft`` renamed the partial sum and its operand.
   * - M30
     - The noise scaling of ``tdm_qr_noise`` is computed from registered part products.

M31 to M36 replaced them, one control row and five data path rows, which keeps the table at 15 rows
of each class.
