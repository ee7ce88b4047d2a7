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
   :widths: 24 30 16 30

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
   * - ``fifo_depth4_head``, ``fifo_depth3_head``, ``fifo_depth1_head``
     - ``tdm_fifo``, head word in a register (``FWFT`` 1, ``HEAD_REGISTER`` 1)
     - abc pdr
     - unbounded
   * - ``elastic``
     - ``tdm_elastic``
     - abc pdr
     - unbounded
   * - ``search_ctx``
     - ``tdm_search_ctx``, ``DEPTH`` 16 as in the stage
     - smtbmc, Yices
     - unbounded, induction depth 2
   * - ``search_stage_order``
     - ``tdm_search_stage``, ``LEVEL`` 1 of ``LEVELS`` 4, ``M_MAX`` 2, context queue of 4
     - smtbmc, Yices
     - unbounded, induction depth 8
   * - ``search_stage_order_pairs``
     - ``tdm_search_stage``, ``LEVEL`` 1 of ``LEVELS`` 4, ``M_MAX`` 4, context queue of 4
     - smtbmc, Yices
     - unbounded, induction depth 8
   * - ``search_stage_progress``
     - ``tdm_search_stage``, ``LEVEL`` 1 of ``LEVELS`` 4, ``M_MAX`` 2, context queue of 4
     - smtbmc, Yices
     - unbounded, induction depth 35
   * - ``out``
     - ``tdm_out``
     - smtbmc, Yices
     - unbounded, induction depth 4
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
assertion. An unbounded proof holds for traces of any length. An induction proof adds invariants to the
harness as assertions, so that every state that satisfies them for the induction depth also satisfies
them one cycle later. The invariants are then proven as well, not assumed. The cover runs show that the
harnesses do not exclude the traffic they are meant to check. Within 16 cycles, tokens leave the search
pipeline (the marked one among them), which is the depth of ``search_pipe_order``. Within 12 cycles, a
marked RE leaves ``tdm_out`` with four beats, and the record of a marked job end is taken while another
job end is inside.

Every harness starts in reset and leaves ``rst_n`` free afterwards, so resets in mid-traffic are part of
every proof. The counters of the harness clear with the reset, like the unit.

The stage proof works at a size the solver can close. The stage names its context queue depth as a
local constant, so the harness sets it to 4 with a ``defparam`` on ``u_stage.u_ctx``. The queue itself
is proven at its real depth of 16 in ``search_ctx``, and nothing else in the stage depends on the depth.
``LEVEL`` 1 of ``LEVELS`` 4 covers the three cases of a stage: unused (a job of no layers), root (one
layer) and inner (two or more layers).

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

   With ``HEAD_REGISTER`` 1 the harness also runs a FIFO with the default head select on the same
   inputs. ``in_ready``, ``out_valid`` and ``count`` of the two must be equal in every cycle. ``out_data``
   must be equal in every cycle after the first push since reset, once the slot that is read has been
   written outside reset. Storage is not reset, so the two FIFOs start with different contents, and a
   slot holds the same word in both only after such a write.

``tdm_out``
   One RE, chosen freely, is marked in bit 0 of its PRB field, and one token with ``last_of_job`` is
   marked in bit 0 of its tag. The harness works out the beat count of the marked RE from its layers and
   modulations itself, as ``ceil(2 * sum(bits per symbol) / 16)``, and keeps it with the RE's job and PRB
   flags. It counts the REs whose first beat has not left and the job ends whose record has not been
   taken. Under any pattern of ``m_axis_llr_tready`` and ``record_o.ready``:

   * a beat carries the mark exactly when it belongs to the marked RE, whose first beat comes when the
     first beats of the REs ahead of it have run out;
   * the marked RE leaves exactly its beat count of beats, with the first-beat flag on its first beat
     only, and the beat after its last one is the first beat of another RE;
   * no first beat leaves when no RE is waiting for one;
   * the first-of-job flag, the last-of-job flag and ``tlast`` are set on the marked RE's first or last
     beat exactly as its flags ask;
   * a stalled beat stays valid and keeps these fields;
   * a record carries the mark exactly when the job ends ahead of the marked one have run out, and no
     record is taken when no job end is inside;
   * at most 4 REs wait for their first beat and 5 job ends are inside at any time.

   Because the marks are chosen freely, these checks cover every RE and every record. Markers carry no
   beats, and their job ends are counted like any other. The induction invariants tie the counters of
   the harness to the input buffer, the current RE, the output register and the record register, say
   where the marked RE and job end are, and give the byte count that the input buffer keeps with each RE.

``tdm_search_ctx``
   One word, chosen freely, is marked, and the harness counts the words ahead of it, as for the search
   pipeline below. Every word that leaves was inside, the marked word leaves exactly when the count ahead
   of it has run out, at most ``DEPTH + 1`` words are inside, and a word waiting in the RAM reaches the
   head register in the next cycle. The invariants give the write pointer from the read pointer and the
   count, and the mark of every word held.

``tdm_search_stage`` and ``tdm_search_pipe``
   One token, chosen freely by the solver, is marked in bit 0 of ``re_idx``, and the harness counts the
   tokens ahead of it. Every token that leaves was inside, the marked token leaves exactly when the count
   ahead of it has run out, and no other token leaves then. Because the choice is free, this covers every
   token, searched or not: none is lost ahead of another, repeated or reordered. A single mark bit is
   used instead of a full input count, because it keeps the solver's work small and proves as much. At
   most ``CTX_DEPTH + 2`` tokens are inside a stage (the context queue, its head register and the output
   register), 6 in the stage proof. A token counts as inside from the cycle its last survivor pair is
   accepted.

   The stage proofs also assert the invariants that make the order check inductive, so that the solver
   does not have to find them: the context queue's count and pointers, the tokens inside as the queue
   count, its head and the output register less a started token whose later pair is still to come, and
   the mark of every token held, from its place in that order. The started token is the youngest in the
   queue, its pair count is at most the last pair of its RE, and its mark is the one that the input held
   when it started. With these invariants the order is 1-inductive, and both order proofs run by
   induction at depth 8, so that the base case also reaches the faults listed below. They used ABC's
   PDR engine before, whose time on ``search_stage_order_pairs`` varied from 99 s to over 15 minutes
   between runs of the same model file on a loaded machine, so a run could fail on its time limit alone.

   For the pipeline, the same checks run with ``LEVELS * 20`` tokens as the bound (two in each elastic
   buffer and 18 in each stage). The pipeline progress proof holds ``tok_o.ready`` high, keeps ``abort``
   low and ``ended`` unchanged, because a job is marked ended only by an abort, and offers tokens only
   while every bank is loaded. It counts the cycles in which a token is inside, no token leaves and no
   bank of any stage is free, and asserts that the count stays below ``N = 8`` cycles (4 per stage). It
   is limited to tokens that need no search (erased, marker or no state).

Order of the whole pipeline
   The pipeline is a chain: the input feeds an elastic buffer, which feeds stage ``LEVELS - 1``, whose
   output feeds the next elastic buffer, and so on down to stage 0, whose output is ``tok_o``. The
   proofs above show for each link that the sequence it has put out is always a prefix of the sequence
   it has taken in, with nothing added, dropped, repeated or swapped. The elastic buffer proof and the
   stage proof hold for every input sequence and every pattern of ready at their outputs, so they hold
   for whatever their neighbours do. A prefix of a prefix is a prefix, so the chain delivers every token
   exactly once and in order, and the bound on tokens inside is the sum over its links. The inputs that
   the stages share (loads, ``abort``, ``ended`` and the watchdog limit) are free in the stage proof, so
   sharing them adds no case. ``search_pipe_order`` checks the chain as built, to its depth.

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
* The stage proof leaves every load, ``abort`` and ``ended`` free in every cycle, without the loader's
  rule, and drives the stage's own input and output handshakes directly.

The data path of the search stages is abstracted, while every valid, ready, pointer, slot and queue is
kept as written:

* The metrics, symbols and ``y_red`` of the input token are zero, and the coefficient banks are never
  written (``load_valid`` low), because they only reach data.
* The threshold compare of the adaptive child count (``above`` in ``tdm_search_count``) is cut and left
  free, within the children that the parent may have. This removes the metric products, and every child
  count from one to the full set is possible for every survivor, so the number of batches the
  enumerator issues is free as well.
* The metric, centre and sort logic does not feed the properties and is removed by the tools.

Progress of a stage
-------------------

A token inside a stage must leave within ``N`` cycles while the stage output is ready, with

``N = (clog2(LEVELS) + 9) + M_MAX + 9 + 6 + clog2(M_MAX) * (clog2(M_MAX) + 1) + 4``

which is 34 at ``LEVELS`` 4 and ``M_MAX`` 2, and 52 at full size. The terms follow a searched token from
the cycle its last survivor pair is accepted: the centre pipeline, at most ``M_MAX`` batches, the 9
stages of the enumerator, the bitonic sort of a batch, the merge tree, and four cycles for the slot
mark, the result queue, the gather head register and the output register. The child counts land before
the centres, and the token's bank is no longer read once it is inside. An RE has at most ``M_MAX * 8``
candidates and a batch holds 8, so it never needs more than ``M_MAX`` batches, and the watchdog limit
can only lower that number. Older tokens have finished their batches before the oldest token's own
enumeration starts, so it sees no other delay, and a token that needs no search leaves sooner.

``search_stage_progress`` proves the bound at the proof size. The harness holds the output ready,
counts the cycles in which a token is inside and none leaves, and asserts that the count stays below
``N``. The bank checks at the input (``bank_ok``, ``needs_bank`` and ``erase_now``) are cut and left
free, because they only decide when a token is accepted and whether it is searched, so
the proof holds for every pattern of acceptance and search. The induction needs these invariants, which
are asserted and proven with the bound:

* the context queue count is at most its depth, and its write pointer is the read pointer plus the count;
* the tokens inside are the queue count, its head and the output register;
* the busy slots run from the enumerator pointer to the allocation pointer;
* the searched tokens in the queue and its head equal the busy slots, plus the entries of the parent
  queue, plus the gather head register when it holds an RE;
* the parent entries equal the final lists in the result queue plus the REs still in the enumerator, sort
  and merge pipelines, counted by the last batch of each RE;
* a busy slot that has no centre or child count yet has one in flight in its pipeline;
* the batch count of a busy slot, of the enumerator and of the child count leaving its pipeline is 1 to
  ``M_MAX``, and the enumerator's batch index is below its batch count;
* a batch that is not the last of its RE is followed by the last one in the next cycle, and the merge
  stage holds a first list only while the last list of that RE arrives.

The induction depth of 35 is the bound plus one cycle. Every fixed pipeline of the stage is shorter, so
the data registers of a pipeline stage in the induction window always come from inputs inside it. With
``N = 33`` the base case fails at step 35, so the bound is reached and cannot be lowered. Only a
searched token takes that long, so the failure also shows that searched tokens pass through the stage
in the proof.

``N`` is also checked in simulation at every size (``a_stage_progress``). With ``N - 1`` in the checker,
the assertion fires in ``search_pipe_small`` (33 cycles) and in ``search_pipe`` (51 cycles).

Progress of the whole pipeline
   The oldest token in the pipeline has nothing downstream of it, so the ready at its output is high.
   Inside a stage it leaves within ``N`` cycles. In an elastic buffer it is offered to the next stage
   one cycle after it enters. The next stage is then empty, so its context queue and every slot are free,
   and its last token of the bank has left. With no bank free, as ``a_progress`` requires, the token's
   bank is therefore loaded, and the stage accepts it within ``M_MAX / 2`` cycles, one per survivor
   pair. Every level thus adds at most ``N + M_MAX / 2 + 1`` cycles, 57 at full size, which stays below
   the 64 per level of ``a_progress``.

Left out
--------

* The stage proofs run with a context queue of 4 entries and ``LEVELS`` 4. The order proof also runs
  with ``M_MAX`` 4 (``search_stage_order_pairs``), where an RE is accepted over two survivor pairs. The
  progress proof runs with ``M_MAX`` 2 only, and its invariants are written for a merge tree of one
  level. Progress with several survivor pairs and merge levels is checked in simulation at full size.
* The progress proof of the pipeline (``search_pipe_progress``) is bounded and covers only tokens that
  need no search. Searched tokens are covered by the stage proof and the argument above.
* In ``search_pipe_order``, a token that is searched needs more than 16 cycles to cross both stages, so
  only tokens that pass without a search leave within the depth. The unbounded stage and elastic buffer
  proofs cover searched tokens, and the pipeline proof is kept as a check of the chain as built.
* The LLR bytes, ``tkeep`` and the record counts of ``tdm_out`` are checked in simulation against the
  model.
* The RAM wrapper, the front end of the search and the other units have no proofs.

Simulation checkers
-------------------

Every property above is also asserted in a bound checker, so that it runs at full size in the
simulator. The checkers of the primitives are in ``rtl/checkers/tdm_common_checkers.f``, the search
pipeline and stage checkers are listed in ``rtl/checkers/tdm_search_pipe_checker.f`` and the output checker in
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
   * - Search stage: every token once and in order, bound, progress
     - ``tdm_search_stage_order_sva``: ``a_stage_no_phantom``, ``a_stage_in_order``,
       ``a_stage_held_max``, ``a_stage_progress``
   * - Output: beats, first-beat flag, order, records
     - ``tdm_out_order_sva``: ``a_beat_owner``, ``a_beat_prb``, ``a_beat_count``, ``a_first_once``,
       ``a_job_flags``, ``a_re_held``, ``a_record_owner``, ``a_record_tag``, ``a_jobs_held``

``tdm_search_order_sva`` keeps the sequence number, PRB and RE index of every token inside in a queue and
compares each token that leaves with the head of that queue. ``a_progress`` counts the cycles in which a
token is inside, ``tok_o.ready`` is high, no token leaves and no bank of any stage is free, as the
progress proof does. The count must stay below ``LEVELS * 64`` cycles (1,024 at full size), because
tokens that are searched are included. ``tdm_search_stage_order_sva`` is bound into every stage and
checks the same order and bound at the stage, and ``a_stage_progress`` counts the cycles in which a
token is inside, the stage output is ready and no token leaves, against ``N`` above. ``tdm_out_order_sva``
works out the beat count of each RE at the input, in the same way as the harness, and follows the beats
and records of the oldest RE and job end.

Running the proofs
------------------

``make formal`` runs every proof in parallel (``JOBS`` at a time) and prints a line as each one ends,
with its kind and depth. Each proof runs in ``build/formal/<proof>``, which is the SymbiYosys work
folder with its logs and, where the tools can write one, a counterexample trace. The search pipeline
proof finds a failure but cannot replay it into a trace, because its model is reduced bit by bit, so
the run then ends in an error. When the induction step of an induction proof fails, the proof ends
undecided and the trace of the step is ``engine_0/trace_induct.vcd``. It starts in a state that need
not be reachable, and it usually shows an invariant that is missing from the harness.
``make formal PROOFS='fifo*'`` runs the proofs whose names match.

A proof passes only when SymbiYosys ends with PASS and exit status 0. A failed assertion, an undecided
result, an error or a run longer than 15 minutes fails it, and ``make formal`` then fails.

The tools are Yosys with its built-in slang front end, SymbiYosys, ABC and Yices. Temporary files go
to ``build/formal/tmp``, because ABC can hang when the temporary folder has a long path.

Results
-------

These times were measured with ``make formal JOBS=4`` on a shared machine with 8 cores, while other
jobs kept its load near 18. The three ``_head`` proofs were timed later with
``make formal PROOFS='fifo_*' JOBS=2`` on the same kind of machine.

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
     - 3 s
   * - ``fifo_depth1``
     - unbounded
     - pass
     - 3 s
   * - ``fifo_depth3``
     - unbounded
     - pass
     - 12 s
   * - ``fifo_depth3_registered``
     - unbounded
     - pass
     - 14 s
   * - ``fifo_depth4``
     - unbounded
     - pass
     - 18 s
   * - ``fifo_depth4_registered``
     - unbounded
     - pass
     - 17 s
   * - ``fifo_depth1_head``
     - unbounded
     - pass
     - 1 s
   * - ``fifo_depth3_head``
     - unbounded
     - pass
     - 7 s
   * - ``fifo_depth4_head``
     - unbounded
     - pass
     - 9 s
   * - ``search_ctx``
     - unbounded, induction depth 2
     - pass
     - 8 s
   * - ``search_stage_order``
     - unbounded, induction depth 8
     - pass
     - 18 s
   * - ``search_stage_order_pairs``
     - unbounded, induction depth 8
     - pass
     - 25 s
   * - ``search_stage_progress``
     - unbounded, induction depth 35
     - pass
     - 335 s
   * - ``out``
     - unbounded, induction depth 4
     - pass
     - 37 s
   * - ``out_reach``
     - cover, depth 12
     - pass
     - 6 s
   * - ``search_pipe_order``
     - bounded, depth 16
     - pass
     - 120 s
   * - ``search_pipe_progress``
     - bounded, depth 24
     - pass
     - 165 s
   * - ``search_pipe_reach``
     - cover, depth 16
     - pass
     - 117 s

Each harness was also run against a copy of its unit with one fault, and each proof failed:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Fault in the copy
   * - ``fifo_*``, ``elastic``
     - a read pointer that steps by two, a spare entry that never fills
   * - ``fifo_*_head``
     - a head register that ignores a push into an empty FIFO (all three fail), and one that takes the
       pushed word on a pop when two words are held instead of one (depths 3 and 4 fail, while depth 1
       never pushes and pops in one cycle)
   * - ``search_ctx``
     - a read pointer that steps by two
   * - ``search_stage_order``, ``search_stage_order_pairs``
     - a context entry that stays after its erased token has left (a repeat), an output register that
       drops a stalled token (a loss)
   * - ``search_stage_progress``
     - an enumerator that starts an RE one cycle after its slot is ready
   * - ``out``
     - a beat counter that steps by two

An induction proof of a faulty copy can end undecided rather than failed, when the fault needs more
cycles than the base case covers. The flow counts that as a failure as well.
