Formal verification
===================

The block keeps order everywhere: every unit passes its tokens in the order it accepts them, and the
search pipeline, the output unit and the queues between them must never lose, repeat or reorder one.
These are the properties that random simulation misses most easily, so they are also proven with
SymbiYosys on small instances. Each proof is a harness in ``dv/formal`` that instantiates the unit,
drives its inputs freely, constrains them with immediate assumptions and checks immediate assertions
against auxiliary counters in the harness. The same properties are written as concurrent assertions in
bound checkers, so that the simulator checks them at full size in every unit and top-level test.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 24 22 16 38

   * - Proof
     - Unit and size
     - Engine
     - Kind
   * - ``fifo_depth4``, ``fifo_depth3``, ``fifo_depth1``
     - ``tdm_fifo``, head word shown (``FWFT`` 1)
     - abc pdr
     - unbounded
   * - ``fifo_depth4_registered``, ``fifo_depth3_registered``
     - ``tdm_fifo``, registered output (``FWFT`` 0)
     - abc pdr
     - unbounded
   * - ``elastic``
     - ``tdm_elastic``
     - abc pdr
     - unbounded
   * - ``out``
     - ``tdm_out``
     - abc bmc3
     - bounded, depth 12
   * - ``out_reach``
     - ``tdm_out``
     - smtbmc, Yices
     - cover, depth 12
   * - ``search_pipe_order``
     - ``tdm_search_pipe``, ``LEVELS`` 2, ``M_MAX`` 2
     - abc bmc3
     - bounded, depth 16
   * - ``search_pipe_progress``
     - ``tdm_search_pipe``, ``LEVELS`` 2, ``M_MAX`` 2
     - abc bmc3
     - bounded, depth 24
   * - ``search_pipe_reach``
     - ``tdm_search_pipe``, ``LEVELS`` 2, ``M_MAX`` 2
     - smtbmc, Yices
     - cover, depth 16

A bounded proof shows that no trace of up to its depth in cycles, counted from reset, violates an
assertion. An unbounded proof holds for traces of any length. The cover runs show that the traces the
bounded proofs search are not empty: within the same depth, tokens leave the search pipeline (the marked
one among them), an RE leaves ``tdm_out`` with four beats, and a second completion record is taken.

Every harness starts in reset and leaves ``rst_n`` free afterwards, so resets in mid-traffic are part of
every proof. The counters of the harness clear with the reset, like the unit.

Properties
----------

Every word or token is stamped on input by the harness, and the stamp is checked on output.

``tdm_fifo`` and ``tdm_elastic``
   The input word is a counter of accepted words, and an expected counter advances with every output
   transfer. Each word leaves exactly once and in order (the word shown with the transfer equals the
   expected count, or with ``FWFT`` 0 the word shown after it). The number of words held, taken from the
   two counters, never exceeds the depth (two for the elastic buffer). ``count`` equals it, ``in_ready``
   is asserted exactly when fewer than the depth are held and ``out_valid`` exactly when one or more are
   held. For the elastic buffer, ``in_ready`` follows a cycle in which the output was ready, and an
   accepted word is offered in the next cycle. Stamps are 6 bits for the FIFO and 4 bits for the elastic
   buffer, more than the depth, so they are never ambiguous.

``tdm_out``
   Each RE carries its input index in ``prb`` and each job the count of job ends before it in ``tag``.
   The harness works out the beat count of every RE from its layers and modulations itself, as
   ``ceil(2 * sum(bits per symbol) / 16)``, and keeps it with the RE's job and PRB flags until the RE
   leaves. Under any pattern of ``m_axis_llr_tready`` and ``record_o.ready``:

   * every beat belongs to the oldest RE inside (the PRB field of ``tuser`` equals its index), and no
     beat leaves when no RE is inside;
   * an RE leaves exactly its beat count of beats, with the first-beat flag on its first beat only;
   * the first-of-job flag, the last-of-job flag and ``tlast`` are set on the RE's first or last beat
     exactly as its flags ask;
   * a stalled beat stays valid and keeps these fields;
   * every token with ``last_of_job`` gives exactly one completion record, in order (the record's tag
     equals the job count);
   * at most 4 REs and 5 job ends are inside the unit at any time.

   Markers carry no beats, and their job ends are counted like any other.

``tdm_search_pipe``
   One token, chosen freely by the solver, is marked in bit 0 of ``re_idx``, and the harness counts the
   tokens ahead of it. Every token that leaves was inside, the marked token leaves exactly when the count
   ahead of it has run out, and no other token leaves then. Because the choice is free, this covers every
   token: none is lost ahead of another, repeated or reordered. A single mark bit is used instead of a
   full input count, because it keeps the solver's work small and proves as much. At most ``LEVELS * 20`` tokens are inside
   (two in each elastic buffer, 17 in a stage's context queue and its head, one in its output register).
   This bound is asserted too.

   The progress proof holds ``tok_o.ready`` high, keeps ``abort`` low and ``ended`` unchanged, because a
   job is marked ended only by an abort, and offers tokens only while every bank is loaded. It counts the
   cycles in which a token is inside, no token leaves and no bank of any stage is free, and asserts that
   the count stays below ``N = 8`` cycles (4 per stage). With no bank free, the bank of the oldest token
   is loaded, because an older token of the same bank would have to be still inside, so the oldest token
   can always move. The proof is limited to tokens that need no search
   (erased, marker or no state), because a searched token needs more cycles than the depth reaches. A
   bound of 6 cycles fails, so 8 is close to the real latency of two stages.

Constraints and abstractions
----------------------------

Inputs follow the handshake rules: a token that is offered and not taken stays offered and unchanged.
The harnesses assume nothing else about the traffic, apart from these constraints:

* ``tdm_out`` gets jobs of 1 to 8 layers, each layer with any modulation. Its LLR bytes are zero and
  ``ctl.abort`` is low. The other ``ctl`` inputs are free.
* In ``tdm_search_pipe``, the loader sets a bank valid only while ``bank_free`` shows it free, as the
  real loader does. ``abort`` and ``ended`` are free, except in the progress proof. The token fields
  that steer the control are free: layers, modulations, ``M``, the adaptive switch, the survivor count,
  the sequence number and the flags ``erased``, ``no_state``, ``marker``, ``bank`` and ``last_of_prb``.
  The watchdog limit is free in every cycle.

The data path of the search stages is abstracted, while every valid, ready, pointer, slot and queue is
kept as written:

* The metrics, symbols and ``y_red`` of the input token are zero, and the coefficient banks are never
  written (``load_valid`` low), because they only reach data.
* The threshold compare of the adaptive child count (``above`` in ``tdm_search_count``) is cut and left
  free, within the children that the parent may have. This removes the metric products, and every child
  count from one to the full set is possible for every survivor, so the number of batches the
  enumerator issues is free as well.
* The metric, centre and sort logic does not feed the properties and is removed by the tools.

Left out
--------

* Progress of searched tokens is not proven formally. A token that is searched by both stages takes
  longer than the depth that the solver reaches within the time allowed, so a bounded proof would be
  empty. The property is asserted in simulation instead (``a_progress``, below).
* In ``search_pipe_order``, a token that is searched needs more than 16 cycles to cross both stages, so
  only tokens that pass without a search (erased, marker, no state, ended job or erased bank) leave
  within the depth. Every token that leaves is checked against every token ahead of it, searched or not,
  so a token that passes one that is still searched is found. Loss or repetition of a searched token is
  left to simulation, and so is the in-flight bound, which no trace of 16 cycles can reach.
* ``tdm_out`` is proven to depth 12, which holds several REs of up to four beats and two records. Its
  LLR bytes, ``tkeep`` and the record counts are checked in simulation against the model.
* The RAM wrapper, the front end of the search and the other units have no proofs.

Simulation checkers
-------------------

Every property above is also asserted in a bound checker, so that it runs at full size in the
simulator. The checkers of the primitives are in ``rtl/checkers/tdm_common_checkers.f``, the search
pipeline checker is listed in ``rtl/checkers/tdm_search_pipe_checker.f`` and the output checker in
``rtl/checkers/tdm_out_checkers.f``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Assertions
   * - FIFO order, count, full and empty
     - ``tdm_fifo_checker``: ``a_count_max``, ``a_no_push_full``, ``a_no_pop_empty``,
       ``a_ready_count``, ``a_valid_count``, ``a_count_step``, and ``tdm_order_checker``: ``a_order``
   * - Elastic buffer order, ready, throughput
     - ``tdm_elastic_checker``: ``a_spare_behind_out``, ``a_ready_registered``, ``a_throughput``,
       ``a_pass_on``, and ``tdm_order_checker``: ``a_order``
   * - Search pipeline: every token once and in order, bound
     - ``tdm_search_order_sva``: ``a_no_phantom``, ``a_in_order``, ``a_held_max``
   * - Search pipeline: progress
     - ``tdm_search_order_sva``: ``a_progress``
   * - Output: beats, first-beat flag, order, records
     - ``tdm_out_order_sva``: ``a_beat_owner``, ``a_beat_prb``, ``a_beat_count``, ``a_first_once``,
       ``a_job_flags``, ``a_re_held``, ``a_record_owner``, ``a_record_tag``, ``a_jobs_held``

``tdm_search_order_sva`` keeps the sequence number, PRB and RE index of every token inside in a queue and
compares each token that leaves with the head of that queue. ``a_progress`` counts the cycles in which a
token is inside, ``tok_o.ready`` is high, no token leaves and no bank of any stage is free, as the
progress proof does. The count must stay below ``LEVELS * 64`` cycles (1,024 at full size), because
tokens that are searched are included. ``tdm_out_order_sva``
works out the beat count of each RE at the input, in the same way as the harness, and follows the beats
and records of the oldest RE and job end.

Running the proofs
------------------

``make formal`` runs every proof in parallel (``JOBS`` at a time) and prints a line as each one ends,
with its kind and depth. Each proof runs in ``build/formal/<proof>``, which is the SymbiYosys work
folder with its logs and, where the tools can write one, a counterexample trace. The search pipeline
proof finds a failure but cannot replay it into a trace, because its model is reduced bit by bit, so
the run then ends in an error. ``make formal PROOFS='fifo*'`` runs the proofs whose names match.

A proof passes only when SymbiYosys ends with PASS and exit status 0. A failed assertion, an undecided
result, an error or a run longer than 15 minutes fails it, and ``make formal`` then fails.

The tools are Yosys with its built-in slang front end, SymbiYosys, ABC and Yices. Temporary files go
to ``build/formal/tmp``, because ABC can hang when the temporary folder has a long path.

Results
-------

These times were measured with ``make formal JOBS=8`` on a shared machine with 8 cores, while other
jobs kept it about four times oversubscribed. The whole run took about four minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Proof
     - Kind
     - Result
     - Time
   * - ``elastic``
     - unbounded
     - pass
     - 4 s
   * - ``fifo_depth1``
     - unbounded
     - pass
     - 6 s
   * - ``fifo_depth3``
     - unbounded
     - pass
     - 21 s
   * - ``fifo_depth3_registered``
     - unbounded
     - pass
     - 23 s
   * - ``fifo_depth4``
     - unbounded
     - pass
     - 25 s
   * - ``fifo_depth4_registered``
     - unbounded
     - pass
     - 28 s
   * - ``out``
     - bounded, depth 12
     - pass
     - 192 s
   * - ``out_reach``
     - cover, depth 12
     - pass
     - 9 s
   * - ``search_pipe_order``
     - bounded, depth 16
     - pass
     - 154 s
   * - ``search_pipe_progress``
     - bounded, depth 24
     - pass
     - 240 s
   * - ``search_pipe_reach``
     - cover, depth 16
     - pass
     - 151 s

Each harness was also run against a copy of its unit with one fault (a read pointer or beat counter
that steps by two, a spare entry that never fills), and each proof failed.
