Coverage
========

Line and branch coverage is measured with Verilator, because the simulator counts none. Every
registered simulator test is built again as a Verilator model with line, branch and user coverage and
with assertions on, the bound checkers included. Each test runs on its model with the seed, the test
filter and the time-out of its ``tests.toml`` entry. The data of every passing test is then merged with
``verilator_coverage``, and the runner sums the figures of the RTL per unit.

Running it
----------

You run the whole set from the repository root:

.. code-block:: sh

   make coverage                      # every registered simulator test
   make coverage TESTS='qr,ingest_*'  # a subset, with the patterns of make test
   make coverage JOBS=4               # fewer parallel compiles and simulations

The runner is ``dv/coverage.py``. It reads the same ``tests.toml`` files as ``make test``. Tests that
share a top, a file list, parameters and defines share one model, so the top-level tests are
compiled once. The models are compiled through one make job server, so that ``JOBS`` bounds the
compiles of all models together. Each test starts as soon as its model is built, the longest first.

A test passes under the same rules as in ``make test``. A missing results file, an exit status other
than 0 (a failed assertion in a bound checker stops the model), a crash or a time-out is a failure. A
test listed under "Failing tests" or "Failing on Verilator only" in the known-issues document is
reported as an expected failure. Only
passing tests add their data to the merge.

The target fails when any of the following holds:

* the lines or the branches of the RTL, summed over every unit, are below 90%;
* a cover point of the bound cover checkers was never hit;
* a model does not build, or a test fails that is not a known failure.

A unit below 90% is marked in the report, but only the sum decides.

Results are written to ``build/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Contents
   * - ``report.txt``
     - the figures per unit, every line and branch not covered, the cover points with their counts,
       the exclusions and the failed tests
   * - ``merged.dat``
     - the merged Verilator coverage data
   * - ``merged.info``
     - the same in lcov format, for lcov or an editor
   * - ``annotated/``
     - every source file with its counts, uncovered points marked with ``%``
   * - ``models/<top>-<hash>/``
     - the model build and its ``build.log``
   * - ``tests/<name>/``
     - ``sim.log``, ``results.xml`` and ``coverage.dat`` of each test

What is counted
---------------

The models are built with ``--coverage-line`` and ``--coverage-user``. A line counts when a statement
block that holds it ran. A branch is one arm of an ``if``, a ``case`` item or one side of a ``?:``. Only
files below ``rtl/`` count, less the checkers in ``rtl/checkers``. The testbench tops in ``dv/`` do not
count. Lines in functions of the package count where a unit calls them. A unit is the folder of its
file: ``common`` holds the primitives, ``pkg`` the package and ``top`` the top level.

The counts of one line are added over every instance and every model, so a line of ``tdm_fifo`` is
covered when any instance in any test ran it. Code in a generate branch that no model elaborates has no
coverage point and is not counted.

The top model is about 110 MB of C++, because every stage of the search pipeline is unrolled. Its
evaluation code is compiled with ``-O1``, which takes about half the time of Verilator's default. Its
set-up code runs once and is compiled with ``-O0``, because the coverage set-up is one function of about
20,000 lines that GCC takes over 15 minutes to optimize.

The models that hold tdm_qr (``tdm_qr_tb_top``, ``tdm_recompute_tb_top`` and the top) also have three
files of about 15 MB of C++ each, mostly the change detection of the carry-save product trees, and GCC
takes about 7 GB to compile one of them. With eight such compiles at once the machine runs out of
memory, and the compiler is killed. The runner therefore compiles through ``dv/coverage_compile.py``,
which lets a source file of more than 4 MB compile only while it holds one of a number of slots, one per
8 GB of the memory that is available at the start beyond 4 GB (2 slots on a machine of 24 GB). Smaller
files compile under the job server alone. The runner prints the slot count at the start.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.toml``. Each entry names a file and a reason. A
``match`` text must appear on exactly one line of the file and excludes that line, or with a ``through``
text the lines from there to the first line that holds it. An entry with neither excludes the whole file.
The runner turns the entries into a Verilator control file that is read ahead of the sources, so an
excluded line has no coverage point at all. It stops when a ``match`` text is on no line or on more than
one, so that an exclusion cannot drift onto another line when the file is edited. Exclude only code that
cannot be reached by design, never a saturation or error branch that a test could reach.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - ``rtl/common/tdm_fakeram_models.sv``
     - simulation models of the RAM macros, which the layout replaces with the macros themselves
   * - ``block_of`` and ``distance_of`` in ``rtl/search/tdm_search_sort8.sv``
     - constant functions of the network shape, called only in ``localparam`` expressions, so they run
       at elaboration only

Cover points
------------

The cover points of the top-level test plan are cover properties in three checkers, which
``rtl/tdm_sim.f`` binds into the top-level build: ``tdm_cover_ctl`` in ``tdm_ctl``, ``tdm_cover_top`` in
``tdm_top`` and ``tdm_cover_search`` in every ``tdm_search_count``. They run in the simulator too. Verilator adds the counts of a cover property in a
generate loop into one point, so the 32 points of layer count against modulation are written out one
by one.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test plan item
     - Cover points
   * - 1 to 8 layers x 4 modulations
     - ``c_layers_<1..8>_mod_<0..3>``: a job starts with that layer count and every used layer at that
       modulation (0 is QPSK, 3 is 256QAM)
   * - input gaps, output backpressure
     - ``c_ch_gap``, ``c_re_gap`` (``tvalid`` low inside a PRB), ``c_out_backpressure``
   * - 1 to 4 output beats per RE
     - ``c_re_beats_<1..4>``
   * - sorted order differs from layer order
     - ``c_sorted_order``: the permutation from tdm_qr moves a used layer
   * - LLL swaps, swap caps, adaptive child counts
     - ``c_lll_swap``, ``c_swap_cap_<0,1,3,255>``, ``c_adaptive``, ``c_adaptive_fewer_children`` and
       ``c_adaptive_one_child`` (the threshold test cuts the children of the best survivor, down to one)
   * - M = 1, 4 and 8
     - ``c_m_1``, ``c_m_4``, ``c_m_8``
   * - channel stream in a later job than the RE stream
     - ``c_ch_ahead``
   * - ``QUEUE_FULL``, ``RING_FULL``, rejection codes 3 to 9 and 11
     - ``c_reject_<reason>``
   * - reset during output, during input
     - ``c_reset_in_output``, ``c_reset_in_input``
   * - ``RANK_DEF``, ``capped``, ``WATCHDOG``, ``TIGHTENED``, framing and parity events
     - ``c_event_<class>`` on the event lines of every unit, and ``c_prb_rank_def``, ``c_prb_capped``,
       ``c_re_watchdog``, ``c_re_tightened`` on the output ``tuser`` bits
   * - ``c_eff``
     - ``c_c_eff_reduced``: a token reaches tdm_llr with ``c_eff`` below the job's C
   * - erased PRB, erased RE, recomputed PRB, recomputed and erased PRB
     - ``c_prb_erased``, ``c_re_erased``, ``c_prb_recomputed``, ``c_prb_recomputed_erased``
   * - erased REs with the aborted flag, cut PRB
     - ``c_re_aborted``, ``c_prb_cut``
   * - flush record with zero counts, queued job run after an abort
     - ``c_record_flushed``, ``c_record_aborted``, ``c_abort``, ``c_abort_flush``,
       ``c_job_after_abort``, ``c_job_after_flush``

Three items of the plan are not cover points. Saturation in every stage is shown by the tests of the
next section. The recovery figures are cycle counts that the tests log and check against the limit
themselves. A marker-only job and a flushed record ahead of a running one are orders of events that
the scoreboard of the test checks. The flushed record itself is ``c_record_flushed``.

Saturation
----------

Verilator records no line or branch counts inside the clamp functions (``clamp`` in tdm_qr and
tdm_qr_column_row, ``sat_mu`` in tdm_lll_sr, ``sat_work`` in tdm_lll_sr_lane and tdm_lll_rot_lane, ``sat_b`` and
``sat_centre`` in tdm_search_centre), as for the package functions below. Their saturation arms
therefore show as not covered whether a test reaches them or not, and the report cannot show the
test plan's saturation in every stage. The tests show it instead. Each of the following counts, in the
model or the testbench's own reference, the values that its stimulus saturates, and fails unless every
saturation that it targets is met:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Saturations reached
   * - ``qr`` (``test_saturation``)
     - the column update and the shift vector ``s`` of tdm_qr, each in both directions
   * - ``lll_unit`` (``test_saturation``)
     - ``mu``, the updates of ``W``, the rotations and the outputs of tdm_lll, each branch at least
       once
   * - ``search_fe`` (``test_full_scale``)
     - ``y0`` and ``y_red`` of the front end at both bounds, in the real and the imaginary part
   * - ``search_pipe``, ``search_pipe_small``, ``search_pipe_small_macros`` (``test_saturation``)
     - ``b``, the centre shift, the centre, the child symbol, the error and the metric of a stage,
       each way where it has two
   * - ``llr`` (``test_full_scale_metrics``, ``test_clipped_components``)
     - the error past 20 bits in both directions, and every part of ``u`` clipped on both sides
   * - ``top_full_scale_1_4``, ``top_full_scale_5_8``
     - saturations in preprocessing, in the search and in the LLRs of the whole block, each at least
       once over a run of every modulation on 1 to 4 or 5 to 8 layers

Saturations that no input can reach were removed rather than excluded. In tdm_qr these are the
extended matrix, the unit column ``q``, the diagonal and the projection ``r``, and in tdm_lll the
rotation coefficients ``ga`` and ``gc`` (``sat_g``). The clamp of the reciprocal square root went too.
The numerics document gives the bound of each, in the sections "Saturation bounds" (tdm_qr), "Swap and
rotation" (tdm_lll) and "Reciprocal square root". The tdm_qr checker asserts the bounds on ``R`` and
``Qh`` in every test that contains the unit. Only the column update and the shift vector keep a saturation in tdm_qr.

Results
-------

The figures below were measured by ``make coverage JOBS=8`` at commit ``bb00230``, over the 73
registered simulator tests. Every test passed under Verilator and added its data, and every cover
point was hit.

Before that commit the top-level tests failed under Verilator with LLR bytes that differ from the
model, although they passed on the main simulator. Verilator 5.052 built three kinds of signed
products as unsigned when the whole top was compiled, while the same modules compiled alone came out
right: the square of the residual halves in the search enumerator, and products in the LLR lanes
whose operands the assignment widens. The enumerator now squares the magnitude, and every signed
product of the LLR lanes casts both operands to the product width, which the language rules already
imply. Both changes leave the output of the main simulator unchanged.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - common
     - 165 of 165 (100%)
     - 182 of 182 (100%)
   * - ctl
     - 445 of 447 (99.6%)
     - 524 of 526 (99.6%)
   * - ingest
     - 631 of 637 (99.1%)
     - 721 of 727 (99.2%)
   * - lll
     - 668 of 689 (97.0%)
     - 783 of 812 (96.4%)
   * - llr
     - 531 of 531 (100%)
     - 676 of 676 (100%)
   * - out
     - 156 of 156 (100%)
     - 185 of 185 (100%)
   * - pkg
     - 6 of 18 (33.3%)
     - none
   * - qr
     - 558 of 565 (98.8%)
     - 656 of 666 (98.5%)
   * - search
     - 1,084 of 1,095 (99.0%)
     - 1,273 of 1,297 (98.1%)
   * - state_buf
     - 89 of 89 (100%)
     - 108 of 108 (100%)
   * - all RTL
     - 4,333 of 4,392 (98.7%)
     - 5,108 of 5,179 (98.6%)

``make coverage`` at commit ``47160f0``, from a clean clone, over 105 registered simulator tests of which
104 added their data (the listed failing test adds none), gave 4,582 of 4,660 lines (98.3%) and 5,410 of
5,501 branches (98.3%), with every cover point hit. It ran with 2 large compiles at a time and took 42
minutes on a machine of 8 cores with no other load, 21 minutes of which went to the compile of the top model.

``make coverage`` in a run of the continuous-integration script from a clean clone at commit ``314c86a``,
over 120 registered simulator tests of which 119 added their data (the listed failing test adds none),
gave 4,715 of 4,793 lines (98.4%) and 5,574 of 5,665 branches (98.4%), with every cover point hit. Other
runs shared the machine, so the runner allowed 1 large compile at a time, and the simulation took 56
minutes.

``make coverage`` in a run of the continuous-integration script from a clean clone at commit ``8d195ea``,
over 123 registered simulator tests of which 122 added their data (the listed failing test adds none),
gave 4,745 of 4,823 lines (98.4%) and 5,615 of 5,706 branches (98.4%), with every cover point hit. The
runner allowed 2 large compiles at a time, other runs shared the machine, and the simulation took 33
minutes. The whole script took 51 minutes.

``make coverage`` in a run of the continuous-integration script from a clean clone at commit ``7b71808``,
over 124 registered simulator tests of which 123 added their data (the listed failing test adds none),
gave 4,745 of 4,823 lines (98.4%) and 5,616 of 5,706 branches (98.4%), with every cover point hit. The
runner allowed 2 large compiles at a time, and the simulation took 28 minutes. The whole script took 40
minutes.

``make coverage`` in the continuous-integration run at commit ``b8a0f00``, over 100 registered
simulator tests of which 99 added their data (the listed failing test adds none), gave 4,579 of
4,644 lines (98.6%) and 5,392 of 5,469 branches (98.6%), with every cover point hit. Its
``report.txt`` gives the unit table and every line left.

In an earlier run over 62 tests, every one of them passing, every cover point was hit except ``c_swap_cap_3``, because the random jobs of
``top_lll_random`` drew no swap cap of 3 with their seed. ``top_swap_cap`` has since added a job with
a cap of 3.

Most of the lines left in that earlier run were saturation branches that no test reached then: the ``clamp``
functions of tdm_qr, tdm_qr_column and tdm_qr_load, ``sat_work``, ``sat_mu`` and ``sat_g`` of the
LLL engine, the saturation of the centre, rotation, expansion and child symbol in the search, and the
error clip in tdm_llr_metric. Some of these were removed as unreachable and the others are now driven
by the tests of the section "Saturation" above. The rest were a few abort and error cases in the
search loader and the ingest buffers. ``report.txt`` lists each line.

The 12 lines of the package are the case items of ``mod_scale``, ``mod_scale_sq`` and
``mod_half_bits``. Verilator records no count for them, although tdm_qr, tdm_search, tdm_llr and
tdm_out call them for every modulation, which the ``c_layers`` cover points show. They are not
excluded, because the code is reachable, and they cost the sum 0.3%.

On a machine shared with other jobs, at a load of about 25 on 8 cores, a full run took 22 minutes. The
top model took 10 to 17 minutes of that to compile, and the full-size search pipeline model 8 to 14.
The top-level tests take 30 to 190 s each under Verilator, ``top_fixed_7_8`` the longest. A run on an
idle machine will be shorter, because the compiles make up most of the time.

Not run
-------

* The model's own pytest tests (``model``), the offline scoreboard test (``top_scoreboard``) and
  ``bank_tag``, which runs the simulator on a small testbench to show that the bank tag assertions
  fire, touch no RTL coverage and are skipped.
* The throughput run, which takes about 15 minutes of simulation and runs outside CI.
* Toggle, expression and FSM coverage, which the target does not ask for.
