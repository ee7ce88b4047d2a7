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

There are no failing tests.

Missed targets and missing features
-----------------------------------

* Clock: 600 MHz is missed at the ASAP7 slow corner. The better of two ``make synth`` runs
  of the whole design gives a worst setup slack of -422.4 ps before layout (-28.6 ps by the
  layout estimate of synthesis). The failing paths are the multiplies whose operands are
  selected in the same cycle in tdm_qr, tdm_lll, the search front end, the stages and
  tdm_llr, and the variable rounding shift of the LLL size reduction. Every failing path is
  listed in the implementation document, section "Failing paths". None has been pipelined
  yet.
* Layout: the parts of the large units that are past 40,000 cells are not laid out
  (``tdm_qr_column``, ``tdm_lll_sr``, ``tdm_lll_rot``, ``tdm_search_rotate``, and every part of
  ``tdm_llr``), because no parameter of theirs brings them under the limit without narrowing
  the multipliers that decide the clock. The instances that ``make pnr`` lays out all meet
  their goals.
* Gate-level reset: the reset check of ``make pnr-gate`` fails on the ``tdm_ingest`` netlist.
  The channel read parity flag ``chan_perr`` stays unknown after a reset from unknown values
  until the first channel read, because ``tdm_ingest_chbuf`` registers it without a reset.
  The flag is read only with ``chan_rvalid``, which is known, but the check requires every
  control output to be known.
* Accuracy: the ratio against QRM-MLD is not resolved at any of the six sweep points,
  because neither detector made an error in the 256,000 to 1,536,000 bits per point that
  ``make accuracy`` runs. About 10^8 bits per point would be needed for 100 errors, which
  the bit-true model cannot run in reasonable time.
* Recovery after a state-buffer parity hit on a PRB that needs many LLL swaps can exceed
  2,000 cycles (design review CR-08). The figure is measured only for the PRB of
  ``top_parity_state``.
* Formal: the search pipeline proofs are bounded (depth 16 for order, 24 for progress) on
  an instance with 2 levels and ``M`` = 2 and an abstracted data path, progress of a token
  that is searched is not proven, and tdm_out is proven to depth 12 only. The formal
  document gives the details.
* Coverage: no test reaches the saturation branches of tdm_qr, tdm_lll, the search and
  tdm_llr, so the test plan's saturation in every stage is not shown. Verilator records no
  count for the case items of the package functions.

Weaknesses found by review or probes
------------------------------------

* A parity hit on a state header word builds the recompute request from the header word
  that was read with the error. A real bit flip in the PRB fields of the header would
  recompute the wrong PRB.
* The size-reduction condition of the reduced basis holds to 0.55 of the diagonal rather
  than 0.5, because the reciprocals of the diagonal carry rounding errors over the swaps.
  The LLL checker allows for this.
* A search stage reads the ended-job vector at a token's entry and again at its exit. The
  two agree only because the vector changes with an abort, which also clears the stage's
  counts, as a formal run with a freely changing vector showed.
* py3gpp's demodulator covers QPSK and 16QAM only, so the LLR signs of 64QAM and 256QAM are
  checked against the bit-true model alone.
* The search token queues take 8 RAM macros per stage, 128 in all, and the area of the
  search (1.86 million cells) has not been reviewed.
* Not built as tests yet: an abort during a recompute, queue and ring full together with
  an abort, ``T`` overflow at the top level (it is tested in ``lll_unit``), and a reset in
  mid-traffic in the tdm_lll unit test.
