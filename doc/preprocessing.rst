Preprocessing
=============

QR decomposition
----------------

tdm_qr turns the channel of one PRB into the sorted QR result of the numerics document
(section "QR decomposition"), bit for bit, and hands it to tdm_lll as one
``tdm_qr_state_t``. It works on one PRB at a time. The result waits in an output
register, so the next PRB starts while tdm_lll has not yet taken the last one.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - type
     - use
   * - ``prb_i``
     - ``tdm_stream_if`` of ``tdm_prb_info_t``, destination
     - the next PRB, taken while the unit is idle
   * - ``recompute_i``
     - ``tdm_stream_if`` of ``tdm_prb_info_t``, destination
     - a PRB to redo from the stored channel, taken ahead of ``prb_i``
   * - ``chan_rd``
     - ``tdm_chan_rd_if``, requester
     - the 33 channel words of the PRB's channel buffer entry
   * - ``qr_o``
     - ``tdm_stream_if`` of ``tdm_qr_state_t``, source
     - one result per PRB, from a register
   * - ``pre``
     - ``tdm_pre_if``, ``qr`` side
     - ``flush`` is driven, the commit, keep, hold and requeue reports of tdm_lll are
       read
   * - ``ctl``
     - ``tdm_ctl_if``, unit
     - ``ended`` is read, ``event_hit``, ``event_info``, ``busy`` and ``prb_done`` are
       driven

Datapath
~~~~~~~~

The working matrix is held in flops as 8 columns of 16 rows, split into the antenna rows
and the noise rows of every column. Five blocks act on it.

.. list-table::
   :header-rows: 1

   * - block
     - function
   * - ``tdm_qr_load``
     - requests the channel words, the noise variance (word 32) first and then words 0
       to 31, and scales two entries per word by their layers' ``c``. Any read latency
       and any grant delay is accepted.
   * - ``tdm_rsqrt``
     - the shared reciprocal square root, 14 cycles of latency and one input per cycle.
       It serves ``max(nvar, 1)`` once per PRB and then every pivot.
   * - ``tdm_qr_noise``
     - forms ``sig``, the gain and, one layer per cycle, the noise row entry
       ``A[8+i][i]`` and ``reg`` in original layer order
   * - ``tdm_qr_scale``
     - holds the pivot column and its root, and forms the unit column ``q``, the
       diagonal and its reciprocal
   * - ``tdm_qr_column``
     - a 17-stage pipeline that takes one column per cycle. It forms the projection
       ``r`` on the unit column with 64 multipliers and a 5-level adder tree, subtracts
       ``q`` times the projection, kept with two more fraction bits than ``r``, from all
       16 rows with 64 more, writes the column back, and sums the 32
       squares of the updated column into its norm with a second 5-level tree.

Every multiply takes both operands from registers and ends in a register. Every product
is formed as a sum and a carry word by a tree of full adders, the two products of each
output are compressed to two words before the register, and the next stage adds them with
the rounding constant. Each adder
level of a tree has its own stage. The unit column has one copy for the projection
multipliers and one for the update multipliers, and each copy is loaded in the cycle
before its multipliers read it, so synthesis keeps the two apart. The finer projection
that the update multipliers read and the root of the pivot have one register per group of
four rows. Those copies load
alike, and synthesis joins them unless it is told to keep equal registers.

The norms leave the column pipeline in increasing column order, so a running minimum
with a strict compare finds the pivot of the next step, the lowest column on a tie, one
cycle after the last norm.

One step of the sorted Gram-Schmidt runs as follows:

1. The pivot's floored norm enters ``tdm_rsqrt`` and the pivot column is copied to a
   register.
2. The pivot column is multiplied by the root (32 products in two parts each), and the
   normalized input by the root for the diagonal. The next cycle sums the parts, and the
   cycle after rounds them into ``q``, ``R[k][k]`` and ``rcp[k]``. ``Qh`` takes the
   conjugate of ``q`` one cycle later.
3. Every column not yet picked enters the column pipeline, one per cycle. ``R[k][c]`` is
   kept by original column and the shift vector sum of row ``k`` is accumulated as the
   projections come out.
4. When the pipeline is empty, ``s[k]`` is saturated and the next pivot is known.

Before the first step every column passes the norm part of the pipeline once. At the
end, ``R`` and ``reg`` are permuted into sorted order while the result register is
loaded.

Cycle budget
~~~~~~~~~~~~

The unit testbench measures the cycles per PRB with grants and ``qr_o.ready`` always
high, with PRBs back to back. The time from taking a PRB to offering its result is the
same figure, because the unit works on one PRB at a time.

.. list-table::
   :header-rows: 1

   * - layers
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - cycles per PRB
     - 69
     - 107
     - 146
     - 186
     - 227
     - 269
     - 312
     - 356

The figures were measured by ``make test TESTS=qr`` (``test_cycle_budget``). They follow
``32 + 37 L + L (L - 1) / 2`` for ``L`` layers: a step costs 37 cycles plus one per
remaining column, and the load, the first norm pass and the result take 32. The budget
is 400 cycles for every layer count. Grant delays on ``chan_rd`` add to the load phase
only.

Special cases
~~~~~~~~~~~~~

A PRB that arrives with ``flags.erased`` set is not read. Its result is all zero apart
from ``info``. A word read with ``perr`` high raises ``EV_PARITY_CH`` once for the PRB,
with ``event_info`` holding the job tag and the PRB number, and the PRB leaves erased
in the same way after its last word. A floored pivot sets ``flags.rank_def`` and raises
``EV_RANK_DEF`` when the result is loaded. Positions at or above the layer count have
``perm`` 0 and zero ``R``, ``Qh``, ``s``, ``rcp`` and ``reg``, as in the bit-true model.

When ``ctl.ended`` is set for the job of the PRB in progress, the unit abandons it and
no result is offered. A PRB of an ended job taken from ``prb_i`` is discarded at once. A
result already offered on ``qr_o`` stays offered, as the stream rules require, and
tdm_lll discards it.

A request on ``recompute_i`` is served before any new PRB, and the unit redoes the PRBs
that it drops for it (see "Recompute" below). The recompute result has
``info.recompute`` and ``flags.recomputed`` set, and a redone PRB has ``flags.recomputed``
set only. A PRB abandoned for a recompute or an
ended job first drains. The unit waits for every granted channel read to return and for
the pipelines to empty before it takes the next PRB.

``busy`` is high while a PRB is in progress, a result waits in the output register or
a listed PRB waits to be redone. ``prb_done`` pulses once per result loaded into the
output register, so a redone PRB counts again.

Checks
~~~~~~

The bound checker ``tdm_qr_checker`` checks the three stream handshakes and that a
channel request holds its entry and address until its grant. On every offered result it
asserts that ``R`` is upper triangular with a real positive diagonal, that ``perm`` is a
permutation of the used layers, that ``rcp.mant`` lies in ``[2^14, 2^15]``, and that the
unused positions and the arithmetic of an erased PRB are zero. A result must stay
offered until it is taken, unless a flush withdraws it. The replay list never holds more
than four PRBs, every commit report names a listed PRB or one of an ended job, every PRB
that tdm_lll keeps through a flush is listed, and a requeue comes only with an issued PRB.
The replay list is kept in ``tdm_qr_list``. Every entry of ``R`` must stay below 92,800
and every entry of ``Qh`` within 65,541 in magnitude, the bounds under which the unit
needs no saturation for them (numerics document, section "Saturation bounds").

The unit testbench (``dv/unit/qr``) reports every result taken as committed, and compares every field of every result with the
bit-true model's QR function. It models the channel buffer with random grant delays and
a read latency of 2 cycles, and stalls ``qr_o`` at random. It covers every layer count
with mixed modulations on i.i.d. Rayleigh channels, duplicate columns with and without
noise, a dead antenna, full-scale inputs with ``nvar`` of 1 and 0, the largest ``nvar``,
a zero and a very weak channel, erased PRBs, channel parity errors, a job that ends
while its PRB is in progress, and a recompute that interrupts a PRB. Directed channels
drive the column update and the shift vector into saturation, each in both directions,
and the test confirms with the model that each case saturates. A further test takes one
result without a commit report and reports the commit of the next PRB in the cycle in
which the first PRB's job ends, so that the report names the second list entry. It then
checks that a recompute replays nothing. The reciprocal square root has a testbench of
its own (``dv/unit/rsqrt``) that checks every normalized mantissa at three exponents,
every input below ``2^14`` and random inputs up to ``2^48`` against an independent
implementation of the numerics document, and its latency.

Lattice reduction
-----------------

tdm_lll takes one QR result per PRB from tdm_qr, reduces it with the complex LLL of the
numerics document (section "LLL steps") and writes the complete state entry into
tdm_state_buf. It holds two PRBs at once. The engine reduces one PRB while the writer
sends the entry of the previous one, so the entry writes cost no time as long as a
reduction takes longer than the 384 words of an entry.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - type
     - use
   * - ``qr_i``
     - ``tdm_stream_if`` of ``tdm_qr_state_t``, destination
     - one QR result per PRB. Ready is high while the engine is idle.
   * - ``state_wr``
     - ``tdm_state_wr_if``, writer
     - entry words, one per transfer. ``free`` is read at a flush.
   * - ``pre``
     - ``tdm_pre_if``, ``lll`` side
     - ``flush`` is read, every commit of a new entry and every PRB kept through a flush
       is reported
   * - ``ctl``
     - ``tdm_ctl_if``, unit
     - ``ended`` is read, ``event_hit``, ``event_info``, ``busy`` and ``prb_done`` are
       driven

Engine
~~~~~~

The engine keeps the working values of the numerics document in flops: ``W``, ``Q``
and ``S`` at 24 bits per part, ``T`` and ``T^-1`` at 8 bits and the eight reciprocals. A
sequencer runs the steps one after the other, because each step needs the result of the
one before. It owns the working values and selects the operands of each step by index
into registers of the datapath that uses them.

.. list-table::
   :header-rows: 1

   * - block
     - function
   * - ``tdm_lll_core``
     - sequencer, working values, operand selection, write-back and output rounding
   * - ``tdm_lll_sr``
     - size reduction: the coefficient ``mu``, the new column of ``W``, the new column of
       ``T`` and row of ``T^-1``, the overflow check and the one-half correction
   * - ``tdm_lll_lovasz``
     - the Lovasz test
   * - ``tdm_lll_rot``
     - the rotation coefficients, the new reciprocals and 8 rotation lanes

Every multiply takes both operands from registers and ends in a register. A product
with a 24-bit operand is formed in two halves, split at bit 12 of that operand, and the
halves are summed in the next stage together with the rest of the step's sum. The
products of ``mu`` with ``T`` and ``T^-1`` are split at bit 8 of ``mu`` in the same way.
Registers that feed many multipliers are copied once per lane or per coefficient, and
the copies are kept apart in synthesis. The zero test of ``mu`` compares the rounded
sum with a registered limit, so the variable shift of the rounding is not in front of
the state decision.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
     - datapath
   * - size reduction ``SR(q, k)``
     - 6, or 3 in the loop and 4 in the final pass when ``mu = 0``
     - operand select, the two halves of ``W[q][k]`` times ``rc[q]``, the rounding
       shift of ``mu``, 8 lanes of products with a column of ``W``, a column of ``T``
       and a row of ``T^-1``, the sums, then the update with its overflow check
   * - one-half correction
     - 3 more, only for a pair of the final pass that needs it
     - the compare of ``W[q][k]`` with half of ``W[q][q]`` is made in the update cycle,
       and a correction reuses the products, the sums and the update
   * - Lovasz test
     - 5
     - operand select, the squares in halves, the sum ``n2``, the scaled sides and the
       compare
   * - swap
     - about 20
     - column exchange, the shared reciprocal square root, the coefficients ``n``,
       ``ga`` and ``gc``, then three rotation passes of 8 lanes (rows of ``W``, of ``Q``
       and of ``S``) and the two new reciprocals

The reciprocal square root (``tdm_rsqrt``) is started on every Lovasz test, before the
outcome is known, so a swap waits only for the rest of its latency. Its tag tells the
result of the current test from that of an earlier one still in the pipeline, and the
result is held until the swap takes it. The engine therefore works with any latency of
the primitive, and a longer latency adds only to the swaps.

With LLL disabled, and for an erased PRB, the engine skips every step and is done one
cycle after it takes the PRB.

Entry writes
~~~~~~~~~~~~

The writer sends the 384 words of an entry in address order, one word per transfer, and
asserts ``commit`` with the last word (address 383, or 351 for a redo entry, see below). Words that the state entry layout
does not list are written as zero, and so is every word of an erased PRB except the
header. A PRB with ``info.recompute`` set is written with ``redo`` on every word, so it
replaces the head entry. ``prb_done`` pulses once for every committed entry. The commit
of a new entry is also reported to tdm_qr on ``pre.commit`` in the cycle in which its
last word is taken, with the job sequence number and the PRB number. Commits with
``redo`` are not reported.

A redo entry is written in three passes, because the front end waits for it. Each pass
sends its words in address order.

.. list-table::
   :header-rows: 1

   * - pass
     - starts
     - offsets
   * - early
     - once the engine holds the PRB and the writer is idle
     - 16 to 87 (``Qh`` and ``s``), 160 to 223 (``R``) and 360 to 367 (``reg``), which the
       reduction does not change, then the unused words 368 to 383 and 8 to 15
   * - middle
     - once the engine has begun the final size reduction, or is done
     - 88 to 159 (``Qh_red`` and ``s_red``) and 352 to 359 (``rcp_red``), which only swaps
       change
   * - late
     - when the result is taken
     - 0 to 7 (header) and 224 to 351 (``R_red`` and ``T``), with ``commit`` on address 351

The engine hands over a redo result only to a writer that has finished the middle pass. The
late pass holds only the words that the end of the reduction sets, because it runs after
the reduction and the front end waits for its commit. The unused words are written in the
early pass, so that every word of the entry is still written once. The
first word of a redo entry is word 16, which the front end reads, so a parity flip armed for
the next word written is found.

When the job of a redo entry ends, the writer withdraws any word and drops the entry without
a word, in the same way as for a flush, whichever pass it is in. An abort may have freed the
head entry, and a word with ``redo`` must never reach a buffer without an invalidated head
entry.

The header carries the ``info`` of tdm_qr with ``flags.capped`` also set when the swap
cap ended the loop or an update overflowed ``T``. ``EV_LLL_CAP`` and ``EV_LLL_OVERFLOW``
pulse when the engine hands such a PRB to the writer, with ``event_info`` holding the
job tag and the PRB number.

Ended jobs
~~~~~~~~~~

A PRB whose job has ``ctl.ended`` set is popped from ``qr_i`` and discarded. The engine
abandons a PRB of a job that ends during its reduction. When the job of the entry being
written ends, the writer finishes the word it offers, and then sends one word with
``drop`` (and ``valid``) asserted if any word of the entry has reached the buffer.
Otherwise it stops without a word.

Cycle budget
~~~~~~~~~~~~

The figures below come from the unit testbench (``make test TESTS=lll_unit``) on 48
i.i.d. Rayleigh PRBs at 8x8 64QAM, 23 dB and delta 0.99, with ``state_wr.ready`` always
high. The testbench reads the engine cycles of every PRB from the unit (``prb_cycles``
with ``prb_measured``). None of these PRBs needs a one-half correction.

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - budget
   * - average time per PRB, first input to last commit, writes included
     - 557.3 cycles
     - 800
   * - engine cycles per PRB, mean (min, max)
     - 519.7 (186, 1480)
     - none
   * - swaps per PRB, mean (max)
     - 8.7 (35)
     - none

A PRB that needs many swaps takes longer than the budget on its own, and the four-entry
state buffer absorbs it. Over the whole 273-PRB job of ``make throughput``, tdm_lll is
busy for 662.4 cycles per PRB.

Checks
~~~~~~

The bound checker ``tdm_lll_checker`` looks at every PRB that the engine hands to the
writer. It asserts that ``T`` times ``T^-1`` is the identity and that ``R_red`` is upper
triangular with a real positive diagonal. Unless the PRB overflowed, it asserts that
``R_red`` is size reduced to one half by the rule on the written values in the numerics
document. A PRB in which one correction was not enough is left out of that assertion,
and the engine flags it for the checker (``residual``). Unless the PRB is capped, every
pair must also meet the Lovasz condition at delta, with an allowance for the rounding of
the reciprocals and of the output: ``6500 n2 + 51200 (b + c + 8) >= 64 delta b^2`` with
``n2``, ``b`` and ``c`` as in the Lovasz test. The checker also checks the ``state_wr``
handshake and that ``commit`` comes only with the last word. A word offered on
``state_wr`` must be held until it is taken, unless a flush withdraws it. After a flush
no PRB is held unless the engine keeps it, and an entry being written is dropped in the
next cycle unless the writer keeps it. A kept entry is a new one that has not taken its
last word. Every commit report must match a committed new entry. A writer that waits
between the two passes of a redo entry must have its PRB held, and a redo result must be
taken by such a writer. A redo entry whose job has ended is dropped in the next cycle
without a word. ``Qh_red``, ``s_red`` and ``rcp_red`` of the engine must not change once the
middle pass of a redo entry has begun.

The unit testbench (``dv/unit/lll``) compares every word of every entry with the
bit-true model. Each model result is first checked against the testbench's own
implementation of the numerics, including the working ``W``, and the exact ``W`` of
every PRB that did not overflow must meet ``2 |part| <= W[q][q].re`` for every part
above the diagonal. The testbench covers the following:

* every layer count at delta 0.50 and 0.99, and random backpressure on ``state_wr.ready``
* swap caps of 0, 1 and 2, and the recompute cap of 16 with descriptor caps of 3 and 255
* channels that overflow ``T``, in a size-reduction step and in a one-half correction
* PRBs whose final pass needs one-half corrections
* crafted states that saturate ``mu``, an update of ``W``, a rotation and the output,
  and full-scale channels with ``nvar`` of 0 and 1
* LLL disabled, an erased PRB, a recompute, a job that ends while its entry is written
* a reset while the engine reduces and the writer writes, with the next PRB offered in
  the first cycle after reset

The crafted states use diagonals down to 1 LSB, below the pivot floor of tdm_qr, which
the unit accepts. A saturated ``mu`` always overflows ``T``, because the column ``q`` of
``T`` holds a nonzero Gaussian integer, so it only ends the reduction.

State buffer
------------

tdm_state_buf holds up to four PRB entries between tdm_lll and the front end of
tdm_search. Entries leave in the order in which they were committed.

Memory
~~~~~~

Entry ``e`` occupies words ``512 e`` to ``512 e + 383`` of one single-port RAM behind
the RAM wrapper. Each word holds the 36 data bits and one even parity bit, so the RAM
is 2048 words of 37 bits. The whole RAM, parity included, fits one
``fakeram7_2048x39`` macro, whose two top bits are written as zero and never read. No
separate parity macro is needed.

The header words (offsets 0 to 4) of every entry are also kept in flops, 37 bits each with
their own parity, written by the same writes as the RAM. A header word read from the RAM
with a parity error is replaced by its copy when the copy passes its own check. The copy
always holds the true parity, so an injected flip reaches the RAM word only. A header word
is clean only when the RAM word and the copy both pass and are equal. A header word that
passes in the RAM and fails in the copy, or passes in both and differs, is reported with
``perr`` and is not repaired, because the RAM word may hold an even number of flips.

Write port
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - ``valid``, ``addr``, ``data``
     - one word is written when ``valid`` and ``ready`` are high. ``addr`` is the word
       offset within the entry, below 384.
   * - ``commit``
     - taken in a cycle with ``ready`` high, together with a word or alone. The entry
       being written becomes complete after that cycle's word.
   * - ``redo``
     - words and ``commit`` go to the head entry instead of a new one. You use it only
       while the head entry is invalidated.
   * - ``drop``
     - taken in any cycle. The entry being written is abandoned. Nothing is allocated
       before ``commit``, so a dropped entry leaves no trace.
   * - ``ready``
     - high when the reader does not read in this cycle and, for a new entry, fewer
       than four entries are taken
   * - ``free``
     - the number of entries not taken, 0 to 4. An entry being written is not counted
       as taken before its ``commit``.

A new entry is written to the first free slot. While all four are taken, ``ready`` is
low for new words but stays available for ``redo`` words.

Read port
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - ``avail``
     - high while the head entry is complete
   * - ``rd_en``, ``rd_addr``
     - reads word ``rd_addr`` of the head entry. You may read only while ``avail`` is
       high.
   * - ``rvalid``, ``rdata``, ``perr``
     - the word read, exactly 2 cycles after ``rd_en``. ``perr`` is high when its
       parity does not match.
   * - ``repaired``
     - with ``perr``, a header word whose copy passed its check, and ``rdata`` is that
       copy
   * - ``pop``
     - frees the head entry, which may be complete or invalidated
   * - ``invalidate``
     - marks the head entry incomplete, so ``avail`` drops until a ``redo`` commit
       completes it again

The RAM has one port, so the reader wins whenever ``rd_en`` and a write meet in one
cycle. The writer sees ``ready`` low in that cycle and holds its word, which keeps the
read latency fixed. A read may be issued in the cycle of ``pop`` or ``invalidate`` and
still returns the word of the old head entry.

An abort frees every entry in its own cycle, complete or not, because every entry then
belongs to a job that the abort ended. A word still being read returns as usual and is
ignored by the front end. An entry whose writes began before the abort is not committed
after it, so no entry of an ended job reaches the reader.

Parity injection
~~~~~~~~~~~~~~~~

tdm_ctl drives bit 0 of the buffer's own ``ctl.inject`` from bit 2 of ``INJECT``. A cycle
with that bit high requests a parity flip. The next word written, in
that cycle or later, is stored with inverted parity, and the request is then cleared.
The buffer raises no event itself. The reader sees ``perr`` and raises
``EV_PARITY_STATE``. A flipped header word therefore reads as repaired. ``busy`` is high while an entry is taken or being written.

Checks
~~~~~~

The bound checker ``tdm_state_buf_checker`` asserts the port rules above: at most four
entries, ``avail`` equal to the head entry's state, no write granted in a read cycle,
read data exactly 2 cycles after each read, reads and ``invalidate`` only while
``avail`` is high, ``pop`` only with an entry present, ``redo`` only towards an
invalidated head entry, and ``repaired`` only together with ``perr``. A refused word must be
held unless the writer drops the entry.

The unit testbench (``dv/unit/state_buf``) runs random writes, commits, reads, pops,
invalidations with ``redo`` rewrites, drops and parity injections against a Python
model of the entries, with a fast, a busy and a slow reader, and checks ``ready``,
``avail`` and every word read. Its header test flips 1 and 2 bits of every header word in
the RAM, in the copy and in both, and a further test cuts an entry by an abort.

Recompute
---------

When the front end of tdm_search finds a parity error in the head entry of the state
buffer, it invalidates the entry and sends the entry's ``info`` with ``recompute`` set
to ``recompute_i`` of tdm_qr. The PRB is redone from its stored channel and written
into the head entry with ``redo``. Later PRBs that have no committed entry yet are
dropped and redone after it, in order, apart from at most two that tdm_lll keeps (see
"Kept PRBs" below). Without the drop, a full buffer would deadlock, because the head
entry is invalid, the other three are taken, and tdm_lll holds PRBs that wait for a
slot, so the recompute result could never reach the buffer. The channel
buffer keeps each PRB's channel until its state has loaded without error, so every
dropped PRB can be read again.

Replay list
~~~~~~~~~~~

tdm_qr keeps the ``tdm_prb_info_t`` of every PRB that it takes from ``prb_i`` until
tdm_lll reports the PRB's entry as committed. The list holds four PRBs, which is the
most that can be between ``prb_i`` and the buffer (the PRB in progress, the output
register, and the engine and writer of tdm_lll), so it never holds up the normal path. A
commit report removes the PRB that it names and every older one, because tdm_lll commits
in order and an older PRB was either committed or dropped for an ended job. A listed PRB
whose job has ended is marked dead and leaves the list once it is the oldest. Recompute
results are not listed, because the front end sends its next request only after the
redo entry has been committed or its job has ended.

The two units are linked by ``tdm_pre_if``:

.. list-table::
   :header-rows: 1

   * - signal
     - driven by
     - meaning
   * - ``flush``
     - tdm_qr
     - high in the cycle in which tdm_qr takes a request from ``recompute_i``
   * - ``commit``
     - tdm_lll
     - high in the cycle in which the last word of a new entry is taken (``commit``
       without ``redo``)
   * - ``commit_seq``, ``commit_prb``
     - tdm_lll
     - job sequence number and PRB number of that entry
   * - ``keep``
     - tdm_lll
     - high while a flush in this cycle would leave tdm_lll a PRB to finish. tdm_qr reads
       it with ``flush``.
   * - ``keep_seq``, ``keep_prb``
     - tdm_lll
     - job sequence number and PRB number of the youngest PRB kept
   * - ``hold``
     - tdm_lll
     - high while the engine reduces a kept PRB. tdm_qr takes no replayed or new PRB
       then.
   * - ``requeue``
     - tdm_lll
     - high for one cycle when the engine abandons its kept PRB for the recompute, so
       that tdm_qr replays it

Sequence
~~~~~~~~

1. tdm_qr abandons the PRB in progress and drains, as for an ended job.
2. In the cycle in which it takes the request, tdm_qr asserts ``flush``, withdraws any
   result from ``qr_o`` and marks for replay every listed PRB after the youngest one
   that tdm_lll keeps, or every listed PRB when ``keep`` is low. A result that tdm_lll
   takes in that cycle is discarded.
3. tdm_lll drops the PRB in its engine and the entry in its writer, unless it keeps them
   or the last word of that entry is taken in the flush cycle. The writer asserts
   ``drop`` for one cycle without ``valid``, because a full buffer would never take a
   word. Committed entries stay.
4. tdm_qr computes the recompute PRB. tdm_lll reduces it once the engine is free and
   writes it into the head entry with ``redo`` after any kept entry. The early pass of
   that entry runs during the reduction (section "Entry writes" of tdm_lll).
5. Once ``hold`` is low, tdm_qr takes the PRBs marked for replay, oldest first, discards
   those whose job has ended, and then resumes ``prb_i``. ``tdm_qr_list`` sets
   ``flags.recomputed`` in every PRB that it hands out again, and leaves
   ``info.recompute`` clear, so tdm_lll reduces the PRB with the recompute cap and writes
   it as a new entry, never with ``redo``.

Results therefore leave tdm_qr in the order recompute, replayed PRBs, new PRBs. New
entries commit in PRB order, because the kept PRBs are the oldest ones without an entry
and the writer finishes them before it takes anything else. A request for a PRB whose
job has ended still flushes. tdm_qr discards the request itself, and the front end pops
the invalidated entry.

Note that a flush withdraws words that were offered but not taken on ``qr_o``, and on
``state_wr`` when the entry is not kept, which the stream rules otherwise forbid. A redone PRB raises its events
(channel parity, rank deficiency, swap cap, ``T`` overflow) again.

Kept PRBs
~~~~~~~~~

tdm_lll keeps work through a flush when it can reach the buffer in order without holding
up the recompute. A kept PRB keeps its first result, reduced at the descriptor's swap cap,
and its ``flags.recomputed`` stays clear. A PRB of an ended job or a ``redo`` entry is
never kept.

* The writer keeps a new entry once the buffer has taken a word of it and its last word
  has not been taken yet. The buffer took that word while fewer than four entries were
  taken, and only tdm_lll allocates entries, so the entry is sure to get its slot.
* The engine keeps its PRB, reduced or still being reduced, when the writer is idle and
  ``free`` is at least 1. When the writer keeps its entry and ``free`` is at least 2, the
  engine keeps its PRB only while it is still being reduced.

A PRB that is already reduced at the flush, behind a kept entry, is dropped and replayed.
Its entry would otherwise take the writer for 384 cycles after the kept one, and the early
pass of the redo entry could not start before both were written.

The recompute needs the engine, so a kept PRB that is still being reduced when the
recompute result is offered on ``qr_i`` is abandoned then, and ``requeue`` tells tdm_qr
to replay it. The recompute result comes after at least the QR time of the PRB (section
"Cycle budget" of tdm_qr), so a reduction that ends within that time costs the recovery
nothing. A kept PRB that is done but waits for the writer is never abandoned. Behind an
idle writer it delays the recompute by at most the rest of its own entry. Behind a kept
entry, a PRB that ends its reduction between the flush and the recompute result is written
after that entry, and can delay the redo entry by up to one more entry. tdm_qr takes no
replayed or new PRB while ``hold`` is high, so the requeued PRB is always the last one
issued from the list.

Swap cap of a recompute
~~~~~~~~~~~~~~~~~~~~~~~

tdm_lll reduces a PRB with ``flags.recomputed`` set with the swap cap
``min(swap_cap, RECOMPUTE_SWAP_CAP)``, where ``RECOMPUTE_SWAP_CAP`` is 16 and is a
constant of tdm_lll. This covers the recompute itself and every PRB replayed behind it.
Without it, a recompute of a PRB that needs many swaps could take longer than the
recovery time allows, because one swap costs about 20 engine cycles and the descriptor
allows up to 255 swaps. The replayed PRBs need the cap as well. A heavy PRB that is
still far from done when the recompute result arrives is replayed, and without the cap
it would start again at the full cap behind the recompute, late by the recompute plus
the work it had already done.

When the cap of 16 ends the loop, the PRB is flagged capped and ``EV_LLL_CAP`` is raised
exactly as for the descriptor's cap. When the descriptor's ``swap_cap`` is also above 16,
the writer sets bit 159 of the header (the bit just above ``tdm_state_hdr_t``, bit 15 of
header word 4), because the result then differs from a reduction at ``swap_cap``. The
front end uses it to erase a PRB whose first result was partly loaded. A PRB that needs
at most 16 swaps is recomputed to the same entry as before.

The unit testbench (``make test TESTS=lll_unit``) recomputes the six heaviest of 160
Rayleigh channels at 8x8 64QAM, 23 dB and delta 0.99 with a swap cap of 255. These need
32 to 45 swaps without the cap.

.. list-table::
   :header-rows: 1

   * - figure
     - cycles
   * - engine cycles of a recompute capped at 16 swaps, maximum (mean)
     - 767 (757.7)
   * - engine cycles of the two heaviest channels without the cap
     - 1,850 and 1,531
   * - tdm_qr cycles of an 8-layer PRB (section "Cycle budget" of tdm_qr)
     - 356

Checks
~~~~~~

The testbench ``dv/unit/recompute`` connects tdm_qr, tdm_lll and tdm_state_buf. It
models the channel buffer with random grants, and the front end, which reads every
entry, compares it with the bit-true model word for word and pops it. Recomputes are
requested while the buffer is full with the writer stalled and a result waiting in
tdm_qr, while a result waits in tdm_qr's output register, in the middle of a reduction,
for two PRBs in a row and a third one later, for a PRB whose job ends while it is redone,
and after a parity flip injected into the buffer. Every test has a cycle watchdog. It
checks that the entries load in PRB order, that every new entry commits once and in
order, that the first result after each flush is the recompute, and that all three
units go idle. After every flush, the PRB whose entry had a word taken must not be
replayed, and every PRB without a committed entry apart from it and the one after it
must be replayed.

Two tests measure the recovery on a 4-PRB 8x8 64QAM job whose last PRB needs 50 swaps at
``swap_cap`` 255. The job runs once clean and then once per hit on the second-last PRB,
and the figure is the delay that the hit adds to the commit of the last PRB. Both tests
fail when a hit adds more than 2,000 cycles. The figures below were measured by
``make test TESTS=recompute,recompute_heavy`` at commit ``f96ac01``. At ``b1bea7a`` the hit
380 cycles before the end gave 1,441, and the others the same figures.

.. list-table::
   :header-rows: 1

   * - hit on the second-last PRB
     - last PRB
     - cycles added
   * - at 0.5 and 0.75 of the last PRB's reduction (``test_heavy_replay``)
     - replayed
     - 1,214 and 1,374
   * - 380 cycles before the end of its reduction
     - replayed
     - 1,435
   * - at 0.9 of its reduction and 4 cycles before its end
     - kept
     - 0 and 0
   * - halfway through its entry write and 30 cycles before its commit
       (``test_heavy_replay_writing``)
     - kept
     - 0 and 0

A replayed PRB waits for the QR of the recompute, the reduction of the recompute and its
own reduction at the recompute cap, one after the other, and then for its entry write.
The worst case is therefore a hit just too early for the engine to finish the last PRB
before the recompute result arrives.

Full buffer
~~~~~~~~~~~

When the hit falls on the head entry while all four entries are taken, the writer holds a
PRB that has not written a word, because no slot is free. That PRB can never reach the
buffer ahead of the recompute, so the flush drops it. The engine's PRB is dropped too,
however far its reduction has got, because it must follow the writer's PRB. Both are
replayed at the recompute cap.

The drop costs the recovery nothing. The RAM of the state buffer has one port, and before
the replayed PRBs are needed it must take the redo entry, the second read of the head entry
and the reads of the three entries behind it. By then both replays are done. The recovery
is therefore set by the recompute of the head PRB alone: the drain of tdm_qr, its QR time,
the reduction at the recompute cap and the part of the redo write that follows it. The progress of the
engine's PRB and the descriptor's ``swap_cap`` do not change it. The head PRB is worst when
it needs more than 16 swaps, so that its recompute runs the whole recompute cap.

The testbench stops its front end until the buffer is full, the writer holds a PRB that
needs 54 swaps and the engine reduces the job's last PRB, which needs 65 swaps at
``swap_cap`` 255. The head PRB needs 52 swaps. The front end then reads the head entry and
asks for the recompute at a set point of the engine's reduction. The hit is the cycle of
that request. The figure is the delay that the hit adds to the first cycle in which tdm_qr,
tdm_lll and tdm_state_buf are all idle with every entry loaded, against the same job run
without the hit, in which the front end resumes at the same time. The delay added to the
commit of the job's last PRB is the same. Each test fails when a hit adds more than 2,000
cycles. The figures below were measured by ``make test TESTS=recompute_full`` at commit
``f96ac01``, where the late pass of the redo entry is 24 words shorter than at ``b1bea7a``.

.. list-table::
   :header-rows: 1

   * - hit
     - recompute engine cycles
     - cycles added
   * - at 0.5 and 0.9 of the engine PRB's reduction, 4 cycles before its end, and 40 and
       400 cycles after it (``test_full_buffer_heavy``)
     - 771
     - 1,696, 1,696, 1,696, 1,698 and 1,698 (1,715 to 1,728 at ``b1bea7a``)
   * - at 0.9 of the reduction and 40 cycles after it, with two light PRBs behind the
       engine's (``test_full_buffer_busy_qr``)
     - 743
     - 1,675 and 1,669 (1,699 and 1,692)
   * - the same two points with the head PRB whose recompute takes longest among 3,000
       i.i.d. channels, 22 swaps at ``swap_cap`` 255 (``test_full_buffer_slow_recompute``)
     - 852
     - 1,777 and 1,777 (1,801 and 1,800)

On the design of commit ``5420c17``, before the redo entry was split and before the change
of the tdm_qr column update, the same cases added 1,940 to 1,947 cycles, and the slowest
recompute added 2,024 and 2,026 cycles, above the limit. With the early pass alone (commit
``d13b747``) they added 1,773 to 1,804 cycles, and 1,881 with the slowest recompute.

Of the 1,728 cycles at ``b1bea7a``, about 356 are the QR of the recompute, 771 its
reduction, 160 the late pass of the redo write (136 at ``f96ac01``) and 384 the second read of the head entry by the testbench front end.
The loader of tdm_search reads the entry again only from the consumer that failed. The drain
of tdm_qr adds at most the depth of its pipelines. The engine cycles of the recomputes of
773 and 852 cycles at commit ``5420c17`` match the step table exactly: 6 or 3 for each size
reduction of the loop, 5 for each Lovasz test, 19 for each swap, 6 or 4 for each size
reduction of the final pass, 3 for each one-half correction and 1 more. With 16 swaps there are at most 40 Lovasz tests, so a recompute of
8 layers takes at most 997 cycles. No channel drawn comes near that bound, but a head PRB
that reached it would add about 1,920 cycles in this testbench.

Two hits on consecutive entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end reads the state buffer in order and sends its next request only after the
redo entry of the last one is committed and loaded. When two consecutive entries hold a
parity error, the hit on the second one is found only once the first PRB has been
recomputed, written and read again, so the two recomputes run one after the other. The
second hit costs the whole recompute path again, with only one PRB of search work to hide
it, where the first had the PRBs already loaded into the search.

``top_parity_two_entries`` runs the throughput point on 10 PRBs with the output held until
the state buffer is full, and hits the front-end words of PRBs 4 and 5. The table gives the
cycles of each step from the first request taken by tdm_qr, as the test reports them, and
the figure, which is the delay that both hits add to the idle time, measured by
``make test TESTS=top_parity_two_entries``. The column of
``8c643d9`` was read by the same monitor of the internal signals in a run at that commit.

.. list-table::
   :header-rows: 1

   * - step
     - commit ``8c643d9``
     - commit ``f96ac01``
     - ``top_parity_two_entries_heavy`` at ``f96ac01``
   * - first request taken by tdm_qr
     - 0
     - 0
     - 0
   * - its QR result
     - 355
     - 355
     - 355
   * - its redo entry committed
     - 937
     - 746
     - 1,267
   * - that entry popped by the loader
     - 1,454
     - 1,263
     - 1,784
   * - second request taken by tdm_qr
     - 1,567
     - 1,383
     - 1,895
   * - its QR result
     - 1,922
     - 1,738
     - 2,250
   * - its redo entry committed
     - 2,858
     - 2,651
     - 3,162
   * - that entry popped by the loader
     - 3,375
     - 3,168
     - 3,679
   * - cycles added to the idle time (limit 2,000)
     - 2,060
     - 1,853
     - 2,369, missed

The first recompute needs 195 engine cycles and the second, with 14 swaps, 774. Between
the two requests the loader reads the first redo entry for all its consumers (517 cycles)
and then the header and front-end words of the second entry up to the flipped word (113
cycles).

At ``8c643d9`` the first redo entry waited behind two kept entries. The writer was writing
PRB 6 when the flush came, and the engine held PRB 7, already reduced. The entry of PRB 7
took the writer from cycle 162 to 547, so the redo entry was written from cycle 548, whole,
after its reduction had ended. A reduced engine PRB behind a kept entry is now dropped and
replayed (see "Kept PRBs"), and the redo entry starts at cycle 357, as the recompute enters
the engine. The late pass, which waits for the end of the reduction, no longer writes the
unused words of the entry (section "Entry writes" of tdm_lll), which shortens it by 24
cycles. That brings the second redo entry forward, because its late pass starts when its
reduction ends. The first one is set by its 384 words, because its reduction ends before the
writer is through the early and middle passes.

``top_parity_two_entries_heavy`` gives PRB 4 the channel and symbols of PRB 5, so that both
recomputes take 774 engine cycles, as neighbouring PRBs with similar channels can. The first
redo entry then commits when its late pass ends after its reduction, 521 cycles later than
with the light first PRB, and every later step moves with it. The test adds 2,369 cycles and
fails. Two recomputes at the bound of 997 engine cycles would add about 450 more.

What remains is the two recompute paths themselves: the QR of each PRB (355 cycles), the
reduction, the late pass (136 cycles) and the second read of the first entry. The second
request could come earlier only if the front end checked the entry behind the head during a
recompute and tdm_qr and tdm_lll took a second recompute before the first redo entry has
committed. That needs a read of the second entry of the state buffer, a redo entry written
to an entry other than the head, the channel entry of the second PRB while the first one
still holds the oldest, and flush rules for a recompute behind a recompute.
