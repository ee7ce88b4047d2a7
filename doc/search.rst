Search and LLR units
====================

Front end
---------

The front end of ``tdm_search`` turns every RE record from ``tdm_ingest`` into a root token
for the 16 stages and a ``y0`` word for ``tdm_llr``, and it loads the PRB state of every
consumer from ``tdm_state_buf``. The arithmetic is the front end section of the numerics
document. ``tdm_search`` contains the front end (``tdm_search_fe``) and the stage pipeline
(``tdm_search_pipe``).

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``tdm_search_fe``
     - token intake, PRB contexts, issue stage, output to the stages and the side FIFO
   * - ``tdm_search_loader``
     - state reads, bank loads of every consumer, parity recovery, channel entry release
   * - ``tdm_search_fe_bank``
     - the two banks of ``Qh``, ``s``, ``Qh_red`` and ``s_red``, in flops
   * - ``tdm_search_rotate``
     - 32 complex multipliers, four rows of ``Q1^H`` or ``Qh_red`` against the 8 antennas
       each cycle
   * - ``tdm_search_backlog``
     - air-interface schedule and watermark
   * - ``tdm_search_y0_fifo``
     - 256-entry side FIFO through the RAM wrapper

Datapath
~~~~~~~~

An RE that is not erased occupies the issue stage for 4 cycles, one group of four rows a
cycle (rows 0 to 7 give ``y0``, rows 8 to 15 give ``y_red``). The coefficients and the
shift vector of the group are first selected from the bank into registers, so every
multiplier takes its operands straight from registers. Each 18 by 16 product is computed
as four partial products of 9 coefficient bits by 8 bits of ``y``, one per weight class,
and each class is summed over the antennas in a tree of its own. The classes are joined
in three stages after the trees, which keeps every adder narrow, and the result is the
same bit for bit. The operand registers are kept in two copies, one for each half of the
other operand, to halve their fan-out. The results appear 11 cycles after the last group.
The front end therefore takes one RE every 4 cycles, which is faster than the stages. An erased RE and a
marker use one issue cycle and carry zeros.

The front end sends every token to the stages together with its ``y0`` word to the side
FIFO, so the two streams hold the same tokens in the same order. ``tdm_llr`` pairs them one
to one. The ``y0`` word carries nothing else. The FIFO is a one-port RAM in which writes have priority, and a two-entry buffer
after the RAM feeds ``y0_o``. The stage output ``tok_o`` is valid only while the FIFO has
room, and nothing else writes the FIFO, so a token that is offered always stays offered.

Root tokens carry ``count = 1``, a zero metric and zero symbols. The stage of the top used
level ignores them and starts from its own root, as the numerics document says.

Token fields
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``job``, ``prb``, ``re_idx``
     - from the RE record. Of ``job`` only ``seq`` crosses the stages (section "Job table")
   * - ``flags.no_state``
     - the RE record's ``no_state``, or the job has ``ctl.ended`` set
   * - ``flags.erased``
     - the RE record's ``erased``, a marker, ``no_state``, or a PRB whose front end bank
       was loaded as erased
   * - ``flags.last_of_prb``, ``first_of_job``, ``last_of_job``, ``marker``
     - from the RE record
   * - ``flags.tightened``
     - the backlog rule, never on an erased RE
   * - ``flags.bank``
     - bank of the PRB's context, zero for a token without state
   * - ``prb_flags``
     - the state header's flags, with ``recomputed`` after a parity hit and ``erased`` after
       a second one, or ``erased`` alone when the header cannot be read. A token without state
       takes the flags of the PRB in progress (see "Abort"), or zero
   * - ``c_eff``
     - ``c`` or ``fl(c, tight_shift)`` for a tightened RE
   * - ``yred``
     - ``y_red`` by real level, zero for an erased RE

Loader protocol and order
~~~~~~~~~~~~~~~~~~~~~~~~~

The loader handles one state entry at a time, in buffer order. It reads the header words
(``SA_HDR`` to ``SA_HDR + 4``) first. An entry whose job has ``ended`` set, and whose header
names the oldest live channel entry, is popped at once, without any load and without
releasing its channel entry. Every other entry gets a context,
which is one of the front end's two banks, taken in turn. The loader then serves the
consumers in pipeline order: the front end, the stages from level 15 down to level 0, and
``tdm_llr``. For each consumer it waits until the bank is free, writes the words below, one
per cycle as they return from the buffer, and sets the bank valid in a separate cycle after
the last word.

.. list-table::
   :header-rows: 1

   * - consumer
     - words
   * - front end
     - ``SA_HDR`` to ``SA_HDR + 4``, then ``SA_QH`` to ``SA_R - 1`` (``Qh``, ``s``,
       ``Qh_red``, ``s_red``)
   * - stage of level ``i``, ``j = fl(i, 1)``
     - ``SA_RRED + 8j`` to ``SA_RRED + 8j + 7``, then ``SA_RCP_RED + j``
   * - ``tdm_llr``
     - ``SA_HDR`` to ``SA_HDR + 4``, ``SA_R`` to ``SA_R + 63``, ``SA_T`` to ``SA_T + 63``,
       ``SA_REG`` to ``SA_REG + 7``

When every consumer holds its part, the loader pops the entry and sends its ``chan_entry``
on ``chan_free_o``, or the PRB's ``{seq, prb}`` with ``by_name`` set when the header could
not be read (see "Parity recovery"). A PRB whose header has ``flags.erased`` set gets its
banks set valid with ``set_erase`` and no words. With every ``set_valid`` the loader gives
the PRB's ``{seq, prb}`` on ``set_tag`` (``load_tag`` for the stages), and the consumer keeps
it with the bank. The load of ``tdm_llr`` also carries ``set_recomputed``, which is high when
the loader has requested a recompute of the entry, and ``tdm_llr`` keeps it with the bank in
the same way. A PRB whose header cannot be read on the first pass therefore gets no
``recomputed`` flag, even when it was replayed behind the recompute of another PRB.

Bank rules
~~~~~~~~~~

A token needs a bank when its PRB has a state entry, whether the token is erased or not.
Such a token has ``no_state`` clear and its job does not have ``ctl.ended`` set. Each
consumer (the front end, every stage and ``tdm_llr``) applies the same rules.

* A token that needs a bank waits until the bank named by ``flags.bank`` is valid. The front
  end also waits until its head context is the token's ``{seq, prb}``.
* The token with ``last_of_prb`` releases the bank when it leaves the consumer. The stages
  and ``tdm_llr`` drop the valid bit for new tokens as soon as that token enters and report
  the bank free once it has left.
* A token with ``no_state`` set, or whose job has ``ctl.ended`` set, neither waits for a
  bank nor releases one, and it leaves erased. A consumer checks ``ctl.ended`` itself, so a
  token that was sent with state before an abort is treated the same way.

The last token of a PRB may leave the front end before the loader has reached the later
consumers. It then waits at the first consumer whose bank is not loaded yet, so no consumer
ever sees the release of a bank before its ``set_valid``. This also covers an all-erased PRB
whose REs arrive before its state entry.

A bound assertion in every consumer checks that each token that uses a bank carries the
``{seq, prb}`` of the PRB loaded into it.

Abort
~~~~~

At the abort every token and every state entry inside the block belongs to an ended job,
because a job is started on the channel stream before any of its work arrives. The abort
therefore flushes all PRB context in the cycle in which ``ctl.abort`` is high:

* ``tdm_state_buf`` frees every entry.
* The loader abandons its entry, discards the reads still in flight and resets its bank
  pointer to 0. A recompute request that is already offered stays offered until it is
  taken.
* The front end drops both contexts and resets its token bank pointer to 0.
* Every stage and ``tdm_llr`` clears both bank valid bits.

Tokens already in flight, and tokens of ended jobs that arrive later, then pass as tokens
without state. A state entry of an ended job that reaches the loader after the abort is
popped without any load and releases no channel entry, because ``tdm_ingest`` returns the
channel entries of ended jobs itself.

A stage that has started issuing the survivor pairs of an RE finishes that RE even when an
abort ends its job in the middle, because the RE must leave in order. Its result is
discarded downstream.

The PRB flags must be the same on every RE of a PRB that leaves, including the REs that an abort
erases. The front end therefore keeps the ``{seq, prb}`` and ``prb_flags`` of the last token that
it sent with state, and the abort does not clear them. A token without state with the same
``{seq, prb}`` gets those flags. The front end holds each token that it takes in a register for one
cycle and compares and updates the kept name from there, so the RE stream of ``tdm_ingest`` does
not reach the compare. The token's fields enter the tag ring from the same register, long before
the rotation has finished with the token, and ``c_eff`` of a tightened token is formed there from
``c`` and the ``tight_shift`` taken with the token. The kept PRB ends when a token with ``last_of_prb`` or
``last_of_job``, a marker or a token of another PRB is taken, so a token without state of any
other PRB, and every marker, carries zero flags. Note that a sequence number is given to a new job
only after the last token of the old one, so the kept name cannot match a later job.

No token needs a separate closing mark. A token without state keeps the ``last_of_prb`` of
its record, so the output can still end the PRB's packet, and the abort frees every
context that never got a token. The ``y0`` word therefore has no close bit, and the front
end never sends markers of its own. A marker from ``tdm_ingest`` is a token without state
like any other.

Parity recovery
~~~~~~~~~~~~~~~

A word read with ``perr`` is not written. The loader raises ``EV_PARITY_STATE``, waits for
its reads to return, invalidates the entry and sends the header's ``tdm_prb_info_t`` with
``recompute = 1`` on ``recompute_o``. The event is raised once for each pass over the entry,
so a second hit on a recomputed entry raises a second event. A hit on a header word is
reported when the front end names the PRB (see below), with that name, and a hit on a later
word is reported at once, with the name that the entry was given when its context was
allocated. When the entry is available again it reads the header again and
resumes with the consumer that failed. Consumers loaded before the hit keep their banks,
because a recompute gives the same words unless the recompute cap ended its reduction. A
second hit on the same entry erases the PRB from the failing consumer on. That consumer and
every later one get banks loaded as erased, so the PRB's tokens leave erased even when the
front end has already computed them. If the job has ended while the loader waits for the
recompute, the entry is popped.

tdm_lll sets the header bit just above ``tdm_state_hdr_t`` (bit 159, bit 15 of header
word 4) when the recompute cap of 16 swaps ended the loop and the descriptor's
``swap_cap`` is above 16. Such an entry differs from the one that the consumers loaded
before the hit hold. The loader therefore erases the PRB from the failing consumer on,
exactly as on a second hit, when all of these hold:

* at least one consumer (the front end included) was loaded before the hit,
* the recomputed entry has the bit set,
* the entry read before the hit had it clear.

When no consumer was loaded before the hit (a hit on a header word or on the front end's
words), the recomputed entry is loaded from the start and the PRB is not erased.

The request must name the PRB that was hit, so its identity never comes from a header word
that failed anywhere. ``tdm_state_buf`` keeps a copy of the header words of every entry in
flops, written by the same writes as the RAM and with its own parity bit per word. A header
word is clean only when the RAM word and its copy both pass and are equal. When the RAM word
fails and its copy passes, the buffer returns the copy with ``perr`` and ``repaired`` high.
The loader reads the whole header even after a hit and keeps the header words read with
``perr``, which are then the copy.

The copy can hold an even number of flips, so a repaired header is named from the order of
the work as well (see below). The loader allocates its context as unnamed but not erased and
waits for the front end to name it. When the name matches ``job.seq`` and ``prb`` of the
repaired header and the oldest live channel entry (see below) has the same name, the loader
invalidates the entry and sends the request. The request takes its whole ``job`` from the RE
that named the context, its ``prb`` from the name and its ``chan_entry`` from the oldest live
channel entry, so no field of the copy that tdm_qr reads can carry a flip into the
recompute. The recomputed header is read again and must name the same PRB, and the front end
takes the PRB flags from it. When either name differs, no request is sent and the PRB is
erased as for an untrusted header. The recompute of a repaired header therefore starts only
once the REs of the PRB before it have left the front end.

Every request carries the oldest live channel entry as its ``chan_entry``. A hit on a later
word of an entry with a clean header requests a recompute only when the oldest live channel
entry names the PRB of the context, and erases the PRB as on a second hit otherwise.

The header cannot be trusted when a header word fails in the RAM and in the copy, passes in
the RAM and fails in the copy, or passes in both and differs, which is how an even number of
flips in one of them shows. The buffer then returns ``perr`` with ``repaired`` low. The
loader sends no request and erases the PRB as on a second hit, from the consumer being
loaded on. An entry whose job has ended is popped instead, provided that header word 4, which
holds ``job.seq``, was read intact and the header names the oldest live channel entry. A
repaired header of an ended job that names it is not named by the front end and gets its
request at once, so that the entry can be popped once the request is taken.

No field of such a header is used to name the PRB, because the errors could have changed
any of them. The PRB is named from the order of the work instead. Entries reach the loader in PRB order, and
the REs of every PRB that has state reach the front end in the same order, so the first RE
with state that meets the erased context at the head of the front end belongs to it. The
loader allocates the context as unnamed and erased, with the ``erased`` PRB flag alone, and
waits. The front end copies ``job.seq`` and ``prb`` of that RE into the context, and the
loader takes them with ``job.tag`` for the banks of the later consumers, for
``EV_PARITY_STATE`` and for the release of the channel entry. Every RE of the PRB then
leaves once, erased, and the next entry is loaded as usual.
When the job is aborted before the PRB is named, the entry is abandoned and no event is
reported for it.

A header can also become untrusted on a later read of an entry that already has its context,
after a recompute requested for a hit on a data word. The context then keeps the name that it
was given, and the loader erases the PRB from the consumer whose load resumes, as on a second
hit. A clean header read again that names another PRB than its context is erased in the
same way. The tokens that have already passed the front end keep the flags of the first
header. A parity error in the header words that ``tdm_llr`` loads is handled as a hit on a
data word.

Every channel entry is released by name. The release carries the ``{seq, prb}`` of the
entry's context with ``by_name`` set, and ``tdm_ingest`` frees the live channel entry of that
name, so the ``chan_entry`` field of a header never picks the entry that is released.

The rule relies on every entry in the buffer belonging to a live PRB. An abort frees every
entry, and ``tdm_state_buf`` refuses the commit of an entry whose writes began before the
abort, so no entry of an ended job can reach the loader afterwards. The loader's rules for an
entry of an ended job therefore never act in the block. They are kept, and the unit
testbench exercises them by driving ``ended`` directly.

Oldest live channel entry
~~~~~~~~~~~~~~~~~~~~~~~~~

Parity is kept per word, so an even number of flips that is the same in a header word and in
its copy passes as clean. The name of every header is therefore checked against a source that
no error in the state buffer can change. ``tdm_ingest`` gives the ``{seq, prb}`` and the index
of its oldest live channel entry on ``chan_oldest`` (``tdm_chan_oldest_t``, registered), where
live means held and not waiting for an ended job. Channel entries are taken in the order of
the PRB records, state entries are written in the same order, and the loader releases the
channel entry of every entry before it reads the next header. The oldest live channel entry
therefore names the PRB of the entry whose header the loader reads.

A clean header whose ``job.seq`` or ``prb`` differs from ``chan_oldest``, or that arrives
while ``valid`` is low, is untrusted. Its PRB is named by the front end, erased, logged with
that name on ``EV_PARITY_STATE`` and its channel entry released by name, exactly as for a
header that fails in the RAM and in the copy. The check is made before the first consumer is
loaded, so no bank is loaded under a wrong name. The rules for an entry of an ended job act
only when its header names the oldest live channel entry, so a header whose ``job.seq`` was
changed to that of an ended job is untrusted as well and never pops the entry of a live PRB.

A PRB whose oldest live channel entry has ``erased`` set is loaded erased, whatever its
header's ``flags.erased`` says, because the same flips in both stores can clear that flag. A
repaired header of such a PRB gets no recompute, because its channel was never written, and the
PRB is erased as for an untrusted header, with flag 7 clear. The request of any other repaired
header carries no flag, and tdm_qr and tdm_lll set the flags again.

Other fields of a clean header are used as they read. Such flips are the same class as an even
number of flips in a data word, which parity cannot detect.

Backlog watermark
~~~~~~~~~~~~~~~~~

The watermark is decided when an RE starts, which is the cycle in which the front end
takes its record from ``re_i`` (``valid`` and ``ready`` high). Markers do not start. All
counts are 16 bits and belong to the running job.

.. list-table::
   :header-rows: 1

   * - count
     - value at the start of an RE in cycle ``t``
   * - ``released``
     - ``min(1 + fl((t - t0) * 256 / I), 65535)``, where ``t0`` is the start of the job's
       first RE and ``I = max(re_interval, 256)``
   * - ``accepted``
     - 144 for every PRB of the job whose first RE has started, this RE's PRB included
   * - ``started``
     - REs of the job that started before cycle ``t``
   * - backlog
     - ``min(released, accepted) - started``

Every PRB that ``tdm_ingest`` releases has passed its framing check, so all its REs are
accepted by then. The front end cannot see REs that are accepted but not yet released, so
``accepted`` is this lower bound. An RE is tightened when the backlog exceeds
``watermark``, or when an earlier RE of the same PRB was. The comparison is made for
erased REs too, but only REs that are not erased carry ``tightened`` and use
``c_eff = fl(c, tight_shift)``. ``EV_TIGHTENED`` pulses on the first tightened RE of a PRB,
with ``event_info = {tag, prb}``.

Events and status
~~~~~~~~~~~~~~~~~

``ctl.busy`` of ``tdm_search`` is high while the front end holds a token, a context or a
state entry, any token is inside the stages, or a report is on its way to ``ctl.event_hit``. ``ctl.prb_done`` pulses when a token with
``last_of_prb`` leaves the stages.

``EV_WATCHDOG`` comes from the stages, and ``event_info`` names the job tag and PRB of the RE
whose enumeration was cut. Each stage keeps the ``{seq, prb}`` of every RE in its slot table and
registers it with its cut, one cycle after the enumeration starts. ``tdm_search_pipe`` picks the
cut nearest the output in a registered stage, so a cycle in which several stages cut gives one
report, which names the RE in the lowest of those levels (the oldest RE). The tag is read from
the job table, whose entry holds because the RE is still inside. The unit writes one log entry a cycle, with one name. A watchdog report in a cycle in which the
front end reports ``EV_PARITY_STATE`` or ``EV_TIGHTENED`` is therefore held until the first cycle
without a front-end event, and cuts in the meantime join the held report and keep its name.

The unit registers the reports of the front end and of the pipeline and makes this decision on
the registered reports, so no path runs from the RE stream through the front end into
``tdm_ctl``. Every report therefore reaches ``ctl.event_hit`` one cycle after the front end or the
pipeline raises it, and a watchdog report three cycles after the enumeration starts.

Stages
------

``tdm_search_pipe`` chains 16 stages, one per real level, from level 15 at the input to
level 0 at the output, with a two-entry elastic buffer ahead of each. A stage takes the
token at its input, expands the token's survivors by one level and writes the token with its
new list to the output register. The arithmetic is the search section of the numerics
document.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``tdm_search_stage``
     - coefficient banks, token start and survivor pairs, slot table, enumerator start
   * - ``tdm_search_centre``
     - interference products and adder tree, ``b``, the centre product and shift, rounding,
       ``x0`` and the direction, two survivors a cycle
   * - ``tdm_search_count``
     - adaptive child counts, first position of every rank, watchdog cut
   * - ``tdm_search_expand``
     - eight children a cycle, partial distances and path metrics
   * - ``tdm_search_select``
     - best ``M`` of the batches of an RE, through ``tdm_search_sort8`` and
       ``tdm_search_merge``
   * - ``tdm_search_gather``
     - result and parent queues, their head register, survivor gather and output register
   * - ``tdm_search_ctx``
     - context queue, a one-port RAM behind the wrapper

Token flow
~~~~~~~~~~

A token has work when it uses a bank that was not loaded as erased, is neither erased nor a
marker, and its level is below ``2L``. A token starts when its bank is valid (if it needs
one), the context queue has room and, for a token with work, the next of the four slots is
free. The start writes the token to the context queue and the metrics to the child count.
A token with work then sends its survivors to the centre unit two at a time, one pair a
cycle, and the input takes the next token after the last pair.

The enumerator takes the slots in order once both the centre and the count of a slot have
landed, and it issues one batch of eight candidates a cycle. It takes the batch count and row
bases of a slot at the start, and the parents (centres, directions, metrics and the diagonal)
one cycle later. By then the last batch of the previous RE has read its parents, so the
enumerator holds a single copy of them. The slot is not written again before that cycle,
because a new RE takes it no earlier and its results arrive much later.

The selection network reduces the batches of an RE to one list, which enters the result
queue. The parents of the RE (centres, directions, evaluated count, cut flag and ``M``)
entered the parent queue when its enumeration started. Both queues hold 8 entries, and an
enumeration starts only with a free parent entry, so a final list always finds room. The heads
of both queues move together into a head register, and the output register is loaded from
that register and the head of the context queue. A token without work leaves from the
context queue alone, with its metrics zero.

.. list-table::
   :header-rows: 1

   * - part
     - latency in cycles
   * - ``tdm_search_count``, start to counts
     - 9
   * - ``tdm_search_centre``, pair to centres
     - 13
   * - ``tdm_search_expand``, batch to candidates
     - 9

Products
~~~~~~~~

Every product takes both operands from registers and ends in a register. The wide products
are split into partial products in one stage and their sum in the next, which keeps every
result bit-exact.

.. list-table::
   :header-rows: 1

   * - product
     - split
   * - ``row[k] * x[k]`` of the interference
     - symbol at bit 5
   * - ``b * rcp.mant`` of the centre
     - mantissa at bit 8
   * - ``r * x`` of the partial distance
     - symbol at bit 5
   * - ``|e| * |e|`` of the partial distance
     - error magnitude at bit 10, three unsigned partial products
   * - ``L * pm_l`` of the threshold test
     - layer count at bit 2
   * - ``(i + 2) * c_eff * pm_0`` of the threshold test
     - factor at bit 7

The residual stage keeps the magnitude of the saturated error, so every partial product of its
square is unsigned. Both differences ``b - r x`` and ``r x - b`` are formed side by side and the
select picks one, which adds no carry chain to the stage. Verilator built the signed 10-bit
partial products of the earlier split as unsigned products in the full pipeline, and the
coverage run then gave wrong metrics.

The shift amount of the centre, ``19 + rcp.shift`` clamped to 18 places left and 37 right, is
formed from the reciprocal in the stage of the centre sum and registered. Note that synthesis
merges registers with equal inputs, so the copy of the layer count that each survivor
multiplies is cleared past the survivor count to keep the copies apart.

Bank use and abort
~~~~~~~~~~~~~~~~~~

A stage decides at the start of a token whether the token uses its bank. It does when
``no_state`` is clear and its job does not have ``ctl.ended`` set. The decision travels with
the token through the context queue (``holds_bank``) to the output register, and a last
token that used its bank at its start releases the bank when it leaves, whatever
``ctl.ended`` says by then. The ended-job vector is therefore read once per token.

An abort clears the valid bits of both banks. It leaves the count of last tokens inside,
because each of those tokens releases its bank when it leaves. A bank is reported free only
once the count is zero, so after an abort the loader can refill a bank as soon as its last
token has left the stage.

Job table
~~~~~~~~~

Between the stages a token names its job by its sequence number alone. ``tdm_search_pipe``
holds one entry per sequence number with the job fields that a later part reads:

.. list-table::
   :header-rows: 1

   * - field
     - read by
   * - ``layers``, ``mods``, ``m``, ``adaptive_en``
     - every stage, at the start of a token
   * - ``layers``, ``mods``
     - ``tdm_llr`` and ``tdm_out``
   * - ``tag``
     - ``tdm_out`` and the watchdog event of ``tdm_search``

Every token writes its job's entry when ``tok_i`` takes it, and the output restores the
fields from the entry, so ``tdm_llr`` receives the same token as before. The token reaches
stage 15 through the register of its elastic buffer, so the entry is written at least one
cycle before any stage reads it for that token, and no bypass is needed. When a later job
reuses a sequence number, its first token overwrites the entry as it enters, and by then no
token of the earlier job is inside (see below). The other job fields (``first_prb``,
``prb_count``, ``delta``, ``c``, ``lll_en``, ``swap_cap`` and ``llr_scale``) are not kept
and leave the pipeline as zero. The token carries ``c_eff`` instead of ``c``.

An entry holds while any token of its job is inside. A sequence number is given to a new job
only after the completion record of the old one has been written (interface document, section
"Descriptor and push"), and ``tdm_out`` writes that record with the job's last token. The tokens
of a job ended by an abort also leave ahead of its record, so the rule holds after an abort as
well. A job removed by a flush gets its record from ``tdm_ctl`` at once, but it has no token,
because ``tdm_ingest`` takes the job of an RE only from the jobs that the channel side has
started, and a started job has left the queue (see the ingest document). The pipeline
checker asserts that a sequence number keeps its job while any of its tokens is inside
(``a_seq_kept``) and that every token leaves with the job fields that it entered with.

Context queue
~~~~~~~~~~~~~

The context queue holds every token from its start until it leaves. Metrics are not kept,
because a token with work leaves with a new list and a token without work leaves with zero
metrics. The symbols of the stage's own level and below are not kept either, because every
token enters with them zero. The targets ``yred`` of the stage's own level and above are
dropped as well, because no later stage reads them, so every token leaves level 0 with all
targets zero (``tdm_llr`` does not read them). Of the job the queue keeps the sequence number
and the token's root decision, which the gather needs. A queue at level ``i`` is therefore
``50 + 18 * max(1, i) + 80 * max(1, 15 - i)`` bits wide. With 64 by 256 macros this takes 5
macros at levels 0 to 3 and 2 at levels 12 to 15, 56 for the 16 stages against 128 for full
tokens.

The queue is a one-port RAM whose read register is the head. An empty head is refilled
first. A head that is taken is refilled in the same cycle, unless a token is being written,
in which case the refill follows one cycle later. To avoid holding back a token that arrives
as another leaves, the write goes first.

Queue depths
~~~~~~~~~~~~

The context queue of every stage holds 16 tokens (``CTX_DEPTH``) and the y0 side FIFO 256
words (``Y0_FIFO_DEPTH``). Both must cover the tokens in flight, which grow with the stage
latency, and a depth pair is kept only if the 273-PRB 8x8 64QAM 23 dB job stays at or below
5.9 cycles per vector, a margin of 0.1 on the target, with no tightened RE and bit-exact
LLRs. The table lists the pairs that were run with ``make throughput``, each on a copy of the
tree with the depth changed.

.. list-table::
   :header-rows: 1

   * - context queue
     - y0 FIFO
     - cycles per vector
     - preprocessing cycles per PRB
     - tightened REs
   * - 16
     - 256
     - 5.781
     - 662.4
     - 0
   * - 8
     - 256
     - 5.784
     - 662.4
     - 0
   * - 16
     - 128
     - 6.219
     - 683.4
     - 0

The y0 FIFO stays at 256 words, because at 128 the front end stalls on the full FIFO and the
job misses the target. The context queue stays at 16 tokens. At 8 the job still meets the
target, but a stage then runs the adaptive 23 dB load of ``search_pipe`` at 5.48 cycles per
RE, above the 5.05 that the test allows. Note that a shallower queue would save no macro,
because both RAMs already use a single row of macros (64 words for the context queue, 256
for the y0 FIFO).

LLR unit
--------

``tdm_llr`` pairs every token from the stages with the next ``y0`` word and computes the LLRs
of the tdm_llr section of the numerics document. The bank rules above apply. A token that
meets a bank loaded as erased leaves erased, with ``prb_flags.erased`` set.

Each RE takes 4 cycles, two candidates a cycle. Each candidate has its own 22-stage metric
datapath (``tdm_llr_lane``):

.. list-table::
   :header-rows: 1

   * - stages
     - work
   * - 1
     - the symbols of the candidate and ``T`` are placed in registers, with two copies of
       ``T`` and of every symbol for each row of ``T``
   * - 2 and 3
     - the four real products of every ``T`` entry, then their complex sums
   * - 4 to 6
     - ``u = T v``, one pair of columns a stage
   * - 7
     - clipping and the clip count, with a copy of ``R`` from the bank and of every clipped
       component for each row of ``R``
   * - 8 and 9
     - the four real products of the lower and of the upper part of every ``R`` entry with the
       bits alongside, then their complex sums, the symbol energy and the regularization
       constant of the bank
   * - 10 to 12
     - ``R u`` over four columns at a time, then ``y0`` less ``R u``, then the carries of the
       lower part taken into the upper part, and the regularization term as two partial
       products and their sum
   * - 13
     - the error vector with its saturation
   * - 14
     - the error parts and the regularization terms are registered
   * - 15
     - the squares of the error as partial products: the upper 10 bits squared, the upper
       times the lower 10 bits, and the lower 10 bits squared and floored by 16
   * - 16 to 19
     - each kind of partial product and the regularization terms summed over the RE, pairs a
       stage, the regularization terms as a lower 14-bit and an upper part that join at stage 19
   * - 20 to 22
     - every term below bit 16 of ``d`` summed, then the upper squares added to bits 16 and up

The lane holds the clipping, the bits and the clip count itself, and the rest in modules of
their own:

.. list-table::
   :header-rows: 1

   * - module
     - stages
     - work
   * - ``tdm_llr_map``, one per row of ``T``
     - 1 to 6
     - the row of ``u = T v``
   * - ``tdm_llr_error``, one per row of ``R``
     - 7 to 13
     - the row of ``R u`` and its error, with its own register of the ``y0`` row
   * - ``tdm_llr_energy``
     - 8 to 13
     - the symbol energy and the regularization term of every row
   * - ``tdm_llr_sum``
     - 14 to 22
     - the error parts and the regularization terms registered, then the squares and sums

Outside the error rows, every add in the metric has two inputs and at most 32 bits, because a
wider or three-input add does not fit the clock. The error rows split every ``R`` entry into its
lower 9 bits, taken as unsigned, and its upper 9 bits, and carry ``R u`` as a lower part and an
upper part of weight 512 up to stage 11. No carry chain there is longer than 20 bits, so an add
of four columns, or of ``y0`` and two groups, fits a stage. The lower part of the error is never
negative, so its saturation tests the upper part alone.

Every operand register of a ``T`` product drives that product alone, and an operand register of
an ``R`` product drives the products of one entry. Each copy is zeroed under its own condition,
for a row at or above ``L`` or a lane without a candidate, so that synthesis keeps the copies
apart. The copies of a clipped component are equal in every row that reads it, so they carry a
``keep`` attribute, without which synthesis joined them into one register that drove the
products of every row.

The list of 8 is then sorted by ``{d, n}`` in a 6-layer network with one compare and
select per layer, and every bit takes its counter-hypothesis from the first candidate in
sorted order whose bit differs.

The gain lanes handle 16 bits a cycle. Each lane is a module of its own (``tdm_llr_gain``):

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - the lane registers its counter-hypothesis metric of the phase, the best metric and the
       gain
   * - 1
     - the best metric is subtracted, as a lower 20-bit and an upper 20-bit half
   * - 2
     - the borrow is taken and the distance is saturated to 27 bits
   * - 3
     - nine partial products, each 9-bit part of the distance by each 8-bit part of the
       mantissa
   * - 4
     - the partial products are compressed to a sum and a carry word in four levels of
       three-to-two adders
   * - 5 to 7
     - the two words are added in 17-bit chunks, one chunk a stage, and the shift is decoded
   * - 8
     - rounding, and a saturation past 255
   * - 9
     - the floor of one, the clip and the sign

Every carry chain in the lane is at most 20 bits long. Each part of the distance has its own
copy of the mantissa, zeroed where the part is zero, and each part of the mantissa its own copy
of the distance, zeroed in the same way, so that every operand register drives a single product.

A lane whose bit has no counter-hypothesis takes a zero mantissa, for the same reason as the
zeroed copies of the metric. A two-entry buffer holds the output words, and the pipeline
advances while the buffer has a free entry or its last stage is empty, so ``llr_o.ready``
drives no pipeline register. The whole unit stalls as one pipeline.

An RE is taken 51 cycles before its word is valid on ``llr_o`` when the output is ready. The
tag ring holds 16 REs and the ``y0`` ring holds 8. The ``y0`` word is read into a register at
stage 10, at most 13 cycles after the RE was taken, and its entry is written again no earlier
than 34 cycles after that. The bound checker counts the REs inside, the output buffer included, and fails
when a seventeenth would be taken.

The output word holds the LLR bytes in output order, byte ``n`` in ``llr[n]``, so
``tdm_out`` copies them without reordering. Flags are those of the token, with ``erased``
also set for markers, tokens without state and erased banks. ``prb_flags`` also holds the
flags of the bank's own header, so a PRB recomputed after its first tokens passed the front
end is still flagged. A bank loaded as erased holds no header words, so ``prb_flags`` also
gets ``recomputed`` on every token that meets a bank loaded with ``set_recomputed``.

The abort clears the banks, so a token of an ended job reads no bank. To keep the PRB flags the
same on every RE of a PRB, ``tdm_llr`` keeps the ``{seq, prb}`` and output ``prb_flags`` of the
last token that it took, and the abort does not clear them. A token of an ended job with the same
``{seq, prb}`` gets those flags added to its own. As in the front end, the kept PRB ends when a
token with ``last_of_prb`` or ``last_of_job`` or a marker is taken, and markers never get the kept
flags.

Every token produces one output word. ``ctl.prb_done`` pulses when a PRB's bank is released. The
release happens when the closing token leaves ``llr_o``, and it is skipped when the job has
ended since, because the abort has already cleared the bank.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - checker
     - properties
   * - ``tdm_llr_checker``
     - output handshake, a token uses only a valid bank that is not closing and whose tag
       is the token's ``{seq, prb}``, no write or ``set_valid`` into a valid bank, every
       release hits a valid bank, at most 16 REs inside, erased words carry no LLR and no
       clips, consecutive words of one PRB carry the same ``prb_flags``
   * - ``tdm_llr_sign_checker``
     - every LLR byte has the sign of the best candidate's bit and a magnitude from 1 to the
       clip, or is zero when the clip is zero. The clip is the one that the gain lanes applied
       to the byte's phase, kept by RE tag, so a write of ``LLR_CLIP`` during a job is checked
       correctly
   * - ``tdm_search_fe_checker``
     - output handshakes, token and ``y0`` word leave together, a token with state only
       with its context loaded and tagged with its ``{seq, prb}``, markers without state,
       ``tightened`` only on REs that are not erased
   * - ``tdm_search_stage_checker``
     - a token that needs a bank starts only on a valid bank tagged with its
       ``{seq, prb}``, work only with a bank, one final list per RE, every bank release
       matches a last token counted at its start
   * - ``tdm_search_pipe_checker``
     - handshakes, tokens leave in order, survivor counts and sorted lists, loads only into
       free banks, a sequence number keeps its job while any of its tokens is inside

Testbenches
-----------

``dv/unit/llr`` runs ``tdm_llr`` against the model's ``llr`` function on search results of
random channels for every layer count, on lists with far-off candidates, duplicates and
ties, with a small clip, a zero gain and ``M = 1``, with erased REs, banks loaded as erased,
tokens without state and markers, and with symbols mapped by py3gpp on a noise-free
identity channel. It also holds erased REs of a PRB whose bank is loaded late, and it aborts
with REs inside and a bank loaded for a PRB that has no RE, after which the next job must
match the model. Its ``test_abort_prb_flags`` aborts inside a PRB whose bank alone carries its
PRB flags (an erased bank after a recompute, a capped and rank-deficient header after a recompute,
and a capped header), then sends the rest of the PRB and the next PRB as an ended job. Every RE
of the aborted PRB must carry the flags of its bank, and every RE of the next PRB those of its
own tokens. Its ``test_clip_write_during_job`` lowers ``llr_clip`` to half the clip plus one
while REs of 8-layer PRBs are inside. Every byte must then equal the model's byte under the old or
the new clip, and the sign checker must not fire.

``dv/unit/fe`` runs the front end alone against the model's front end, with a model of the
state buffer, the stage banks and the LLR banks. It covers back-to-back jobs and PRB
switches with bank reloads and random stalls, erased REs and PRBs, the backlog rule with a
slow output, one and two parity hits, a second hit after the front end and the first
stages were loaded, a hit on the stage 7 row of an 8x8 PRB that needs more than 16 swaps at
``swap_cap`` 255 after stages 15 to 8 were loaded (the PRB must leave erased), a header hit
on such a PRB before any load (every load must come from the recomputed entry), an all-erased PRB whose REs arrive before its state entry, an abort
while every bank holds a PRB without REs, and an abort in the middle of a PRB. Two more aborts
fall in the middle of a capped and of a rank-deficient PRB. In every abort test, each token
without state must carry the PRB flags of the tokens of its PRB that passed before it, or zero
when none did. Full-scale
coefficients and received vectors drive ``y0`` and ``y_red`` into both saturation bounds in
the real and the imaginary part. Every bank load is checked against its tag.

The ``search_fe_header`` test runs the front end on the real ``tdm_state_buf``. It flips
each of the 37 bits of each of the 5 header words in the RAM, one PRB per flip, and checks
that every recompute request equals the stored ``tdm_prb_info_t`` of the PRB that was hit
and that every token, ``y0`` word and bank load of every PRB matches the model. Four further
PRBs fail in the RAM and in the copy of words 0, 2 and 3, and must leave erased with no
request. Six more PRBs fail in both places in an identity bit of word 1 (channel entry, PRB
number) or word 4 (job sequence number), and must leave erased, release their own channel
entry and let the next PRB pass without an abort. An entry of an ended job whose header
fails in both places must be popped with no request and no context. Four PRBs fail in a word
of ``Qh``, ``s``, ``Qh_red`` or ``s_red`` and must be recomputed. Every flip must raise
exactly one ``EV_PARITY_STATE`` event, which must name the job tag and the PRB that the
testbench flipped. The front end tests with the model of the buffer check the same for every
hit they inject, header and data words alike. The first PRB of each of five jobs fails in a
different header word, so that every event must name the new job while the loader still
holds the previous entry's header.

``dv/unit/stages`` runs the stage pipeline against the model's search, including erased REs
that wait for late banks and an abort with REs in the stages. Every PRB has a job of its
own, and the source gives a sequence number to a new job only after the tokens of its last
job have left, as the job queue does. Each output token must carry the job fields of its
input token, with the fields that the pipeline does not keep at zero. The saturation test
loads banks with a tiny diagonal, diagonals far above their reciprocals and reciprocal
exponents past both shift limits. It counts in the model every saturation and clamp of the
stages (``b``, the shift, the centre, the child symbol, the error and the metric, each way
where it has two) and fails unless each one is met before it checks the lists. The
``bank_tag`` test runs a small pipeline and ``tdm_llr`` with a token of the loaded PRB,
which must pass, and with a token of another PRB, which must fire the tag assertions of the
stages and of ``tdm_llr``.

``dv/unit/search`` runs the whole ``tdm_search`` with a model of the state buffer, the channel
buffer and the LLR banks, at a watchdog limit of 1. The ``watchdog`` flag of every token must
equal the model's search. Sixteen jobs of one PRB, with 1 to 8 QPSK layers, ``M = 8`` and
different tags and PRB numbers, run one at a time. Every ``EV_WATCHDOG`` report must name the
running job and PRB, and every job with a cut RE must be named. A second run sends six jobs of
three PRBs back to back with a watermark of 0, so that ``EV_TIGHTENED`` reports meet the cuts.
Every ``EV_TIGHTENED`` report must name its PRB, and every ``EV_WATCHDOG`` report must name a PRB
that the model cuts and that is inside the unit at the time.
