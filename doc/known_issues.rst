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

* ``search_fe_header_mixed``: three flips split between a state header word and its flop copy
  (one and two, or two and one) pass as a repaired or good word, so the PRB is named or its
  channel entry taken from the corrupted word
* ``top_header_mixed``: the same split flips at the top level hold the PRB's REs until an abort,
  or recompute the PRB from another PRB's channel
* ``top_parity_two_entries``: two repairable state parity hits on consecutive entries, with the
  state buffer full at the throughput point, add more than the specification's 2,000 cycles to
  the time to idle, counted together

Failing on Verilator only
~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` reads this section as well, and ``make test`` does not, so every test listed here must
still pass bit-exact on the main simulator. An entry may be a pattern (``top_*``).

There are no tests that fail on Verilator alone.

Missed targets and missing features
-----------------------------------

* Clock: static timing before layout still misses 600 MHz at the ASAP7 slow corner after two
  ``make synth`` runs of the pipelined design. The worst setup slack is -307.9 ps at commit
  ``a386e0f`` (-280.4 ps in the first run), in the size-reduction products of tdm_lll. The
  layout estimate of synthesis meets the clock in both runs (2.3 ps and 2.1 ps to spare). Every
  worst path of tdm_ctl, tdm_qr, tdm_lll and the search fails only because of unbuffered
  high fan-out nets ahead of the partial products, and would pass with them buffered. The
  quarter products of the gain in tdm_llr (``u_soft.mant_1`` to ``u_soft.quarter_2``, -200.3 ps)
  miss by about 100 ps even with their nets buffered. The implementation document, section
  "Failing paths", lists every group with its figure and cause. The later changes of the
  enumerator's square, the LLR lane products and the flush rule of tdm_lll were not
  synthesized in the whole design again. The enumerator alone was laid out after its change
  (``search_expand``, 94.4 ps of setup slack at the slow corner).
* Layout: the parts of the large units that are past 40,000 cells are not laid out
  (``tdm_qr_column``, ``tdm_lll_sr``, ``tdm_lll_rot``, ``tdm_search_rotate``, and every part of
  ``tdm_llr``), because no parameter of theirs brings them under the limit without narrowing
  the multipliers that decide the clock. The instances that ``make pnr`` lays out all meet
  their goals, but a sub-unit laid out alone times its ports against the port budgets of
  the constraints, so paths that cross its boundary inside the unit are not covered.
* Accuracy: ``make accuracy`` at 48,000 vectors per point (commit ``8999a51``) misses the
  target at 8x8 64QAM 23 dB, with 103 bit errors of the model against none of floating-point
  QRM-MLD in 2,304,000 bits. The errors fall in 4 REs of 2 ill-conditioned channel draws and
  come from the fixed-point arithmetic. At the other five points neither detector erred, so
  the ratio is not resolved there, and the model document gives the resulting bounds.
* Recovery after a state-buffer parity hit on a PRB that needs many LLL swaps is measured
  only in the cases of ``top_parity_state``, ``top_parity_heavy``, ``top_replay_delay``,
  ``recompute`` and ``recompute_heavy`` (design review CR-08), where it stays within 2,000
  cycles. A hit while the state buffer has fewer free entries than tdm_lll needs drops the
  PRB in the LLL engine however close it is to done, and no test measures that case.
* Formal: the proofs of the whole search pipeline are bounded (depth 16 for order, 24 for
  progress, on 2 levels and ``M`` = 2), and the pipeline progress proof covers only tokens
  that need no search. The stage, context queue and tdm_out proofs are unbounded. The stage
  proofs run with a context queue of 4, and the stage progress proof with ``M_MAX`` 2 only.
  The formal document gives the details.
* Coverage: Verilator records no count inside the clamp functions or for the case items of
  the package functions, so the saturation in every stage is shown by the tests that count it
  (coverage document, section "Saturation").

Weaknesses found by review or probes
------------------------------------

* Hang under three errors in one state header word: when a header word fails its parity
  check in the RAM, in its flop copy and in the flop copy of its identity fields, the front
  end cannot name the PRB, and the REs of that PRB wait for a context until software aborts
  the job. Any two errors in one header word are survived (design review RV-3). Because of
  this hang, release 1.0 is not marked.
* Verilator 5.052 built some signed products as unsigned when it compiled the whole top, so
  every top-level test failed under ``make coverage`` until the search enumerator and the LLR
  lanes were rewritten to avoid the construct (coverage document, section "Results"). The
  main simulator matched the model throughout. How synthesis reads the same constructs is
  shown only where a netlist was simulated or proved against the RTL: the unit netlists of
  ``make pnr-gate`` and the laid-out instances of ``make pnr``. No netlist of tdm_qr,
  tdm_lll, the search rotation or tdm_llr has been simulated.
* One correction towards one half is not enough for every PRB. A rank-deficient 6-layer
  PRB with diagonals near the pivot floor needs a second one, so its reduced basis is not
  size reduced to one half. tdm_lll flags such a PRB as ``residual``, and the LLL checker
  leaves it out of the one-half rule.
* py3gpp's demodulator covers QPSK and 16QAM only, so the LLR signs of 64QAM and 256QAM are
  checked against the bit-true model alone.
* The search unit still holds state that its job does not need. The enumerator keeps a copy
  of its parents one cycle late (8,480 registers over the 16 stages), and every token carries
  50 bits of job parameters that nothing after the front end reads, which cost 2 context-queue
  macros and 2,400 registers in the stage outputs and input buffers. The implementation
  document, section "Size of the search", gives the area of each part.
