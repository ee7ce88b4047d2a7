Known issues
============

This list holds every failing test, missed target and missing feature of the current build, each with a
line and a reason. A release has all its features and no known data corruption or hang.

Failing tests
-------------

``make test`` reads this section. A test listed here still runs, and its failure is reported as expected
and does not fail the run. A listed test that passes is reported too, so that its entry can be removed.
An entry names a whole test (``qr_basic``) or one case of it (``qr_basic.test_rank_deficient``),
followed by a colon and the reason, as a bullet at the start of a line::

    * ``qr_basic.test_rank_deficient``: the pivot floor is not applied yet

* ``top_parity_two_entries_heavy``: two state parity hits on consecutive entries whose recomputes
  both take 774 engine cycles, with the state buffer full at the throughput point, add 2,369 cycles
  to the time to idle against the specification's 2,000, because the second hit is found only after
  the first redo entry is committed and read again, so the two recomputes run one after the other

Failing on Verilator only
~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` reads this section as well, and ``make test`` does not, so every test listed here must
still pass bit-exact on the main simulator. An entry may be a pattern (``top_*``).

There are no tests that fail on Verilator alone.

Data corruption and hangs
-------------------------

There is no known data corruption or hang. The last ones were fixed in the RTL with their tests:
two from three or more bit errors in one state header word, by checking the name of every state
header against the oldest live channel entry of tdm_ingest and by taking the channel entry and
job of a recompute from sources that no state error can change (design review, rows H-1 to H-4),
a hang when the channel stream skipped a queued job of more than 8 PRBs (H-5), and wrong LLRs
from an erased PRB whose repaired header had lost its erased flag (H-6).

Missed targets and missing features
-----------------------------------

* Clock: static timing before layout misses 600 MHz at the ASAP7 slow corner in every
  ``make synth`` run of the whole design. At commit ``3ac6c31``, whose RTL is that of the current
  head, the worst setup slack is -252.8 ps, in the centre products of a search stage (``sym_q`` to
  ``part_high``). Four of the eight units miss: tdm_search -252.8 ps, tdm_lll -208.9 ps, tdm_llr
  -140.3 ps and tdm_qr -110.9 ps. tdm_ctl (82.8 ps), tdm_ingest (29.4 ps), tdm_state_buf and
  tdm_out meet the clock. The worst paths of the four that miss lie in RTL that did not change
  since ``314c86a``, where the worst slack was -221.2 ps. Synthesis draws its cells anew on every
  change of the RTL text, and the slack of the same search stages moved between -169.1 ps and
  -252.8 ps over the runs at ``84e00f6``, at ``aed348d`` merged onto it and at ``3ac6c31``, so the
  worst figure of one run is not comparable with that of another to within about 80 ps. With
  every cell of 12 or more loads taken as 60 ps, the
  worst path of every unit meets the clock, that of tdm_search with the least to spare (79.5 ps). The
  layout estimate of synthesis meets the clock with 26.1 ps. The implementation document gives the
  per-unit figures and the failing groups.
* Clock of tdm_ingest: its paths are not among the worst of the design, so synthesis does not
  press on them, and their slack moves by up to 100 ps between runs. Its worst path was -1.9 ps
  (input buffer ``u_re_in`` through the RE framing to the enables of the buffer) and -65.4 ps
  (channel input buffer through the channel framing into ``u_chbuf``) in the two runs
  before the one at ``3ac6c31``, where it meets with 29.4 ps. A later change of any RTL can make
  it miss again.
* Clock, units synthesized alone: the later changes of tdm_qr, tdm_llr, tdm_out, tdm_ingest,
  tdm_lll and tdm_search were measured by synthesis of each unit through its testbench top
  (``make synth SYNTH_RUNS=qr``, ``SYNTH_RUNS=llr``, ``SYNTH_RUNS='out ingest'``,
  ``SYNTH_RUNS=lll`` and ``make synth-search-parts``), against the same run at ``8c643d9``, before
  the whole design was synthesized again. tdm_out now meets the clock by static
  timing (325.8 ps at ``656eba0``, -26.7 ps before). tdm_qr misses by -82.2 ps at ``334c36e``
  (-210.4 ps before), on 131 of the 2,000 reported endpoints. None of them is a product register.
  They are carry-propagating adds of 35 to 40 bits between registers (the row adds of the
  carry-save words, the scaling adds and the first levels of the adder trees) and the products
  of ``tdm_rsqrt``, whose RTL did not change. tdm_llr misses by -201.5 ps at ``6497fc9`` (-102.0 ps
  before), on 193 endpoints, and no error-row path is among its 2,000 worst endpoints. Its worst
  paths lie in RTL that did not change (the ``T`` products of ``tdm_llr_map`` and the cross
  product of the squares in ``tdm_llr_sum``) and move by 150 ps or more between runs of the same
  code. tdm_ingest misses by -79.2 ps at ``656eba0`` (-128.8 ps before), only on paths from its
  inputs ``queue_tag`` and ``ctl_abort`` through the channel framing or the channel buffer to the
  enable of ``tdm_elastic`` (84 loads), and between registers on one path of -5.4 ps
  (``u_chbuf.write_valid`` to the parity of the read data). tdm_lll misses by -135.7 ps at
  ``9537bb6`` (-152.2 ps before), from the sign bit of a column operand of the size reduction,
  which drives 29 loads inside a single product. tdm_search misses by -283.4 ps (-299.8 ps
  before), in the centre products of a stage (``sym_q`` to ``part_high``), and no path from the
  enumerator diagonal is among its 2,017 worst endpoints. The implementation document gives the
  tables.
* Layout: ``PNR_UNITS`` holds 30 instances. Every part that holds a multiplier is laid out, by
  one lane or row, or at 2 of 8 lanes, and so are the adder trees of ``tdm_qr_column``
  (``qr_column_tree``), the channel load of tdm_qr (``qr_load``), the slot control of
  ``tdm_search_rotate``, ``tdm_llr_metric``, the sort network of ``tdm_llr_soft``, ``tdm_llr_bank``
  and the sort, merges and result gathering of a search stage. Every one of them meets every
  goal. The lanes are timed alone against the port budgets of the constraints, so the signals
  that drive several lanes (the QR projection, the LLL coefficients, the received vector of the
  front-end rotation) and the logic that follows the unregistered outputs of the LLL lanes
  inside tdm_lll and of ``qr_load`` inside tdm_qr are not covered by a layout. Three instances
  are reduced to stay under 40,000 cells: ``search_rotate`` ties off the received vector and
  leaves out bank 1 of the coefficient bank, ``llr_soft`` keeps 32 of its 64 bit slots, and
  ``llr_metric`` ties off the 7,200 bits of the banks and ``y0``. Still without a layout are the
  tops of tdm_qr, tdm_lll and tdm_llr, ``tdm_qr_list``, ``tdm_lll_core`` around its lanes,
  ``tdm_lll_writer``, the y0 ring of tdm_llr, and in tdm_search the front end around the
  rotation, the loader, the backlog, the y0 FIFO, the stage input buffers of ``tdm_search_pipe``
  and the control of each stage. ``search_rotate_lane`` has 37,339 cells after synthesis and
  43,033 after layout, where buffers and hold cells are added, and ``qr_scale`` (44,657) and
  ``lll_rot`` (40,592) are past 40,000 cells after layout.
* Layout at several commits: the 22 first instances were laid out from the RTL of ``981ae34``
  with ``make pnr-<unit> PNR_CORES=1``, four at a time, and read by ``make pnr-report``. The
  serial target ``make pnr`` itself was not run. Fourteen of them were laid out again after their
  RTL changed, with ``make pnr-<unit> PNR_CORES=2``: ``qr_column_row``, ``qr_noise`` and
  ``qr_scale`` from the RTL of ``334c36e``, ``llr_error`` and ``llr_sum`` from that of
  ``6497fc9``, ``search_expand``, ``search_centre``, ``lll_sr_lane``, ``lll_rot_lane``, ``lll_sr``
  and ``lll_rot`` from that of ``9537bb6``, ``out`` and ``ctl`` at ``78aa59d``, and ``ingest``
  from the RTL of ``aed348d``.
  ``qr_column_tree`` and ``qr_load`` were laid out from the RTL of ``334c36e``, ``llr_metric`` at
  ``7eeb6b7``, and ``search_rotate``, ``llr_soft``, ``llr_bank``, ``search_select`` and
  ``search_gather`` each at the commit that added or changed its instance, and ``search_gather``
  once more from the RTL of ``8d195ea`` with the same figures. The other 8 instances
  stay at ``981ae34``. ``make pnr-gate-out`` and ``make pnr-gate-ctl`` pass on the netlists of
  ``78aa59d`` (9 cases of ``test_out`` and 14 of ``test_ctl``), and ``make pnr-gate-ingest`` on
  that of the RTL of ``aed348d`` (both cases of ``ingest_normal``), each with its reset check.
* Layout of ``search_gather``: it meets hold only with a cap of 100 % on the buffers of hold
  repair (``PNR_HOLD_BUFFERS_search_gather``), which adds 14,856 hold buffers, because its 4,233
  inputs are timed with a minimum input delay of 33 ps against a clock latency of about 180 ps.
  Inside ``tdm_search_stage`` these inputs come from registers on the same clock tree. A lower
  cap (about 60 %) would probably also close, and was not run.
* Gate level: the whole-design netlist of ``3ac6c31`` passes the five cases of the plain
  testbench of ``make gate-top-sv`` (``short``, ``layers``, ``skip``, ``abort`` and ``framing``),
  and every LLR, record, event count and log entry that the cases check matches the model. It
  also passes ``make gate-top-reset``. The error cases reach a queued job skipped on both streams,
  an abort and framing errors through the top's ports alone. No case recomputes a PRB, repairs a
  state header or flushes tdm_lll, so the recompute path and the loader rule for a repaired PRB
  of an erased channel entry are in the netlist but not exercised there, and the error cases run
  no LLL swaps. The netlist runs without timing, and its RAM macros run on the models of the RTL
  build. ``make gate-top``, which runs the short case through cocotb, has not completed on any
  netlist, because the simulator needs 19.6 GB to build the netlist with cocotb access.
  The unit netlists of ``make gate-units`` were synthesized from the RTL before the LLR gain
  lanes, the QR column update and the lane modules, and each ran a subset of its cases. The
  netlist of tdm_llr was synthesized again from the RTL of ``8c643d9`` (``make gate-synth-llr``),
  before the split of its error rows, and passes 8 of its 14 cases in ``make gate-llr``. The
  other 6 were not run. The netlist of the search pipeline was synthesized again from the RTL of
  ``314c86a`` (``make gate-synth-search_pipe``) and passes the 3 cases of its subset in
  ``make gate-search_pipe``.
  The netlists of tdm_qr and tdm_lll are still those of ``0ef57ba``.
* Accuracy: ``make accuracy`` at 48,000 vectors per point (commit ``b4b1241``) misses no point,
  but neither detector erred at any of the six points, so the ratio is not resolved anywhere.
  The model document gives the bounds.
* Formal: the proofs of the whole search pipeline are bounded (depth 16 for order, 24 for
  progress, on 2 levels and ``M`` = 2), and the pipeline progress proof covers only tokens
  that need no search. The stage, context queue and tdm_out proofs are unbounded. The stage
  proofs run with a context queue of 4, and the stage progress proof with ``M_MAX`` 2 only.
  The pipeline harness leaves the job fields free for every token, even for tokens of one
  sequence number in flight, which is wider than the job table allows. The formal document
  gives the details.
* Coverage: Verilator records no count inside the clamp functions or for the case items of
  the package functions, so the saturation in every stage is shown by the tests that count it
  (coverage document, section "Saturation").

Weaknesses found by review or probes
------------------------------------

* The ingest unit bench plays tdm_ctl and spaces two aborts at least 4 cycles apart, as the
  register port does, so aborts closer than that are not tested. The count of held job starts
  that tdm_ctl reads in the cycle after the write relies on the queue taking no push and no pop in
  the cycle in which the write takes effect and the cycle after it, which the control checker
  asserts.
* Whether the abort drops a skipping start-of-job beat before the block has acted on it cannot be
  seen at the ports, so ``top_restart_abort_sweep_skip`` accepts 0 or 1 channel framing events
  when the write takes effect one cycle after the beat was taken.
* A ``WATCHDOG`` report held behind a front-end event takes the stages that stop enumerating in
  the meantime under its own name, so those REs get no log entry of their own.
* Parity is kept per word, so a state data word with an even number of flips is read as good.
  The same holds for the same even flips in a header word and its copy, outside ``job.seq`` and
  ``prb``, whose name is checked against the oldest live channel entry.
* The same even flips of ``flags.rank_def`` or ``flags.capped`` in a header word and its copy are
  used as they read, so they can set those flags on an erased PRB and change the
  ``RANK_DEF_PRBS`` count of its record (``top_header_erased_copy`` expects this).
* The header rules rely on the oldest live channel entry naming the PRB of the entry at the head
  of the state buffer. The ingest checker asserts the order of the channel entries, and no
  assertion ties it to the state buffer, so a break of that order would show in the tests only as
  a PRB erased without cause.
* A repaired header that is recomputed takes 1,866 cycles from the parity event to idle in
  ``top_header_copy_job`` (4 layers, 2 PRBs), because the recompute waits for the REs of the PRB
  before it to leave the front end. The recovery measure of a parity hit, the cycles added to the
  idle time, is 521 to 609. The tests also hold the time from the event to 2,000 cycles, and a
  PRB with many LLL swaps could pass that bound while the added time stays within it.
* The loader's rules for an entry of an ended job act only when its header names the oldest
  live channel entry, which never belongs to an ended job in the block. The front-end unit
  tests, which drive ``ended`` directly, reach the pop of a clean header of an ended job
  (``search_fe.test_ended_job``). No test reaches the request at once for a repaired header of
  an ended job or the pop that follows it, and ``make coverage`` at ``47160f0`` lists those
  lines of the search loader as not covered.
* The synthesis log of ``make synth`` at ``3ac6c31`` reports 78,180 register bits replaced by
  constants (78,167 at ``314c86a`` and ``ea7ae26``, 88,568 at ``81f3333``), each a register that no reset sets and that synthesis took
  to power up with its constant value. The registers were not listed or checked one by one. The
  five netlist cases and the reset check of that netlist pass.
* The ingest bench returns channel entries at once or only after each PRB's REs have left,
  not by the loader's own rule, so a deadlock that needs the loader's timing would show only in
  the top-level tests of a skipped job.
* Of the ingest tests, only ``ingest_abort.test_abort_seq_reused`` and
  ``ingest_oldest.test_oldest_abort_held`` hold channel entries at an abort, so only these would
  show an entry of an ended job given as live. The front-end benches keep an ended job's channel
  entry live until its state entry is popped, which the real buffer never does, because the
  loader's rules for ended jobs act only in those unit tests.
* A capped recompute at its bound of 997 engine cycles would add about 1,920 cycles in the
  ``recompute_full`` bench with the state buffer full, close to the limit. No drawn channel
  comes near it (852 cycles at most in 3,000 draws).
* ``top_parity_full_buffer_late`` relies on a measured delay of 753 cycles from the release of
  the output to the parity event. If that delay changes, the test fails with a message that
  the engine was expected to be still reducing.
* ``top_ports_abort_flags_sweep`` counts on the search starting the third PRB of its job about
  145 REs into the output, inside its range of 136 to 151 REs, and then bisects to that cycle. If
  the start moves out of the range, the test fails with a message that it found no step into a
  new PRB.
* Whether a ``WATCHDOG`` report meets a ``TIGHTENED`` report of tdm_search in the same cycle
  cannot be seen at the ports. ``top_ports_event_collision`` starts 48 tightened PRBs behind PRBs
  that are still being cut. In a trial run that polled the two event counters, a watchdog report
  fell in about one cycle in eight around the start of such a PRB, so a run meets the held report
  about six times, by chance rather than by construction.
* The header tests write to storage inside the state buffer, so they run only on the
  simulation build without the RAM macros.
* On ill-conditioned channels the last row of ``Qh`` still carries the rounding of the column
  update at .14. On the two draws of the directed accuracy case the noise on the last component
  of ``y0`` is about 2.6 times the channel noise, against 1.0 in floating point.
* Verilator 5.052 built some signed products as unsigned when it compiled the whole top, and the
  search enumerator and the LLR lanes were rewritten to avoid the construct (coverage document,
  section "Results"). How synthesis reads such constructs is shown where a netlist was simulated
  or proved against the RTL: the unit netlists of ``make gate-units`` and ``make pnr-gate`` and
  the laid-out instances of ``make pnr``.
* One correction towards one half is not enough for every PRB. A rank-deficient 6-layer
  PRB with diagonals near the pivot floor needs a second one, so its reduced basis is not
  size reduced to one half. tdm_lll flags such a PRB as ``residual``, and the LLL checker
  leaves it out of the one-half rule.
* py3gpp's demodulator covers QPSK and 16QAM only, so the LLR signs of 64QAM and 256QAM are
  checked against the bit-true model alone.
* Behind a kept writer entry, an engine PRB whose reduction ends between the flush and the
  recompute result is still written before the redo entry, and can delay it by up to one entry
  (384 cycles). No test measures this case.
* Two hits on consecutive entries whose recomputes are both long add 2,369 cycles
  (``top_parity_two_entries_heavy``), because the second request waits for the first redo entry
  to be committed and read again. A full fix needs a second recompute in flight: a read of the
  second entry of the state buffer during a recompute, a redo entry written elsewhere than at the
  head, the second PRB's channel entry while the first still holds the oldest one, and flush
  rules in tdm_qr and tdm_lll for a recompute behind a recompute. Two recomputes at the bound of
  997 engine cycles would add roughly 450 cycles more than that case (an estimate, not run).
* ``qr_load`` has two unregistered outputs, ``chan_rd.addr`` (a decrement and select of
  ``issue_index``) and ``idle`` (a compare of ``outstanding``). The logic that follows them inside
  tdm_qr is not covered by a layout, and its delay against the output budget of 333 ps has not
  been measured.
* The tests catch a missing saturation in the LLR error rows but not a wrong bound. Removing
  the upper saturation fails ``llr``, and moving its bound or its value by 1 is not caught,
  because no test reaches those boundaries.
* The hold closure of ``search_gather`` holds for the instance laid out alone with the
  constraints' input delays. Its hold buffers (14,856 against 23,256 cells of synthesis) say
  nothing about the paths inside ``tdm_search_stage``, which are not laid out.
