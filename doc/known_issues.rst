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

* ``search_fe_header_mixed.test_header_mixed_chan_copy``: a recompute still reads the channel buffer
  by the entry number of the repaired state header, so one flip in the RAM word with two flips of
  ``chan_entry`` in its copy recomputes the PRB from another channel entry
* ``top_header_mixed``: the same split flips at the top level give the PRB LLRs that differ from
  the model, flagged only as recomputed
* ``top_parity_two_entries``: two repairable state parity hits on consecutive entries, with the
  state buffer full at the throughput point, add 2,060 cycles to the time to idle, counted
  together, against the specification's 2,000, because the two recomputes run one after the other

Failing on Verilator only
~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` reads this section as well, and ``make test`` does not, so every test listed here must
still pass bit-exact on the main simulator. An entry may be a pattern (``top_*``).

There are no tests that fail on Verilator alone.

Data corruption and hangs
-------------------------

These hold release 1.0 back. Each needs three or more bit errors in one state header word.

* Wrong channel in a recompute: when a state header word fails parity in the RAM and its flop
  copy passes with two flips in ``chan_entry``, the recompute reads the channel of another
  entry, and the PRB leaves with wrong LLRs, flagged only as recomputed. Its job and PRB are
  taken from its first RE and its channel entry is released by name, so no other PRB is
  affected. The remedy is a recompute that reads the channel buffer by job and PRB, which
  needs the name carried from tdm_qr to the channel buffer read.
* Hang under identical flips: an even number of flips that is the same in a header word and in
  its copy passes parity in both. On ``job.seq`` or ``prb`` it names another PRB, and the REs of
  the PRB wait until software aborts the job, because the name of a clean header is not compared
  with the PRB's first RE. By the time that RE reaches the front end, the later consumers have
  already been loaded under the header's name.

Missed targets and missing features
-----------------------------------

* Clock: static timing before layout misses 600 MHz at the ASAP7 slow corner in three
  ``make synth`` runs of the whole design. At commit ``f0ed718``, which holds the new LLR gain
  products, the QR column update and the lane modules, the worst setup slack is -496.9 ps, in
  the reciprocal mantissa of the search centre products (``u_centre.rcp`` to ``centre_high``), and
  the layout estimate of synthesis meets the clock with 12.4 ps to spare. The earlier runs gave
  -307.9 ps and -280.4 ps. The gain products of tdm_llr are no longer among the failing paths.
  The groups of the latest run were not analysed for fan-out, and the implementation document
  gives the per-unit figures. Later changes were not synthesized in the whole design: the kept
  projection copies of the QR column, the three-pass redo write, the state header rules, the
  regularization module of the LLR lane and the job-table checks. Synthesis of
  ``tdm_qr_column`` alone, with the projection copies kept, misses by 90 ps inside the dot
  products of a row, while the row laid out alone meets the clock.
* Layout: every part that holds a multiplier is laid out, by one lane or row, or at 2 of 8
  lanes. The lanes are timed alone against the port budgets of the constraints, so the signals
  that drive several lanes (the QR projection, the LLL coefficients, the received vector of the
  front-end rotation) and the logic that follows the unregistered outputs of the LLL lanes
  inside tdm_lll are not covered by a layout. The adder trees of ``tdm_qr_column``, the slot
  control of ``tdm_search_rotate``, ``tdm_llr_metric``, the sort network of ``tdm_llr_soft`` and
  ``tdm_llr_bank`` hold no multiplier and are not laid out. ``search_rotate_lane`` has 37,339
  cells after synthesis and 43,033 after layout, where buffers and hold cells are added.
* Layout figures of ``tdm_ingest`` and ``tdm_state_buf`` predate the state header rules, and the
  instances were laid out at several commits, which the layout document names. ``make pnr`` has
  not run over every instance at one commit.
* Gate level: ``make gate-top`` has not completed. The simulator builds the whole-design netlist
  with the access that cocotb needs, and the build grew past the memory of the machine before
  the first cycle in three attempts, so the LLRs of the whole-design netlist have not been
  compared with the model. The reset check of the same netlist passes. The unit netlists of
  ``make gate-units`` were synthesized from the RTL before the LLR gain lanes, the QR column
  update and the lane modules, and each ran a subset of its cases.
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

* Parity is kept per word, so a state data word with an even number of flips is read as good.
  The header rules above cover the header words only.
* A capped recompute at its bound of 997 engine cycles would add about 1,950 cycles in the
  ``recompute_full`` bench with the state buffer full, close to the limit. No drawn channel
  comes near it (852 cycles at most in 3,000 draws).
* ``top_parity_full_buffer_late`` relies on a measured delay of 753 cycles from the release of
  the output to the parity event. If that delay changes, the test fails with a message that
  the engine was expected to be still reducing.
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
