Preprocessing
=============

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
     - entry words, one per transfer
   * - ``ctl``
     - ``tdm_ctl_if``, unit
     - ``ended`` is read, ``event_hit``, ``event_info``, ``busy`` and ``prb_done`` are
       driven

Engine
~~~~~~

The engine keeps the working values of the numerics document in flops: ``W``, ``Q``
and ``S`` at 24 bits per part, ``T`` and ``T^-1`` at 8 bits and the eight reciprocals. A
sequencer runs the steps one after the other, because each step needs the result of the
one before. Every multiply has registered operands and a register stage of its own, and
the long sums that follow the products get a stage of their own as well.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
     - datapath
   * - size reduction ``SR(q, k)``
     - 6, or 3 in the loop and 4 in the final pass when ``mu = 0``
     - operand select, two products for ``mu``, a rounding shift, 8 lanes of ``mu`` times a column of
       ``W``, ``T`` and a row of ``T^-1``, the sums, then the update with its overflow check
   * - Lovasz test
     - 5
     - operand select, four squares, the sum ``n2``, the scaled sides and the compare
   * - swap
     - about 20
     - column exchange, the shared reciprocal square root, the coefficients ``n``,
       ``ga`` and ``gc``, then three rotation passes of 8 lanes (rows of ``W``, of ``Q``
       and of ``S``) and the two new reciprocals

The reciprocal square root (``tdm_rsqrt``) is started on every Lovasz test, before the
outcome is known, so a swap waits only for the rest of its latency. Its tag tells the
result of the current test from that of an earlier one still in the pipeline.

With LLL disabled, and for an erased PRB, the engine skips every step and is done one
cycle after it takes the PRB.

Entry writes
~~~~~~~~~~~~

The writer sends the 384 words of an entry in address order, one word per transfer, and
asserts ``commit`` with the last word (address 383). Words that the state entry layout
does not list are written as zero, and so is every word of an erased PRB except the
header. A PRB with ``info.recompute`` set is written with ``redo`` on every word, so it
replaces the head entry. ``prb_done`` pulses once for every committed entry.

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

The figures below come from the unit testbench on 48 i.i.d. Rayleigh PRBs at 8x8 64QAM,
23 dB and delta 0.99, with ``state_wr.ready`` always high. The testbench reads the
engine cycles of every PRB from the unit (``prb_cycles`` with ``prb_measured``).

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
state buffer absorbs it.

Checks
~~~~~~

The bound checker ``tdm_lll_checker`` looks at every PRB that the engine hands to the
writer. It asserts that ``T`` times ``T^-1`` is the identity, that ``R_red`` is upper
triangular with a real positive diagonal and, unless the PRB is capped, that ``R_red``
is size reduced and meets the Lovasz condition at delta. The last two allow for the
rounding of the reciprocals and of the output. On the written s18.12 values, every part
of an entry above the diagonal must satisfy ``128 |part| <= 65 R[q][q] + 512``, and every
pair must satisfy ``6500 n2 + 51200 (b + c + 8) >= 64 delta b^2`` with ``n2``, ``b`` and
``c`` as in the Lovasz test. It also checks the ``state_wr`` handshake and that ``commit`` comes only with the
last word.

The unit testbench (``dv/unit/lll``) compares every word of every entry with the
bit-true model. Each model result is first checked against the testbench's own
implementation of the numerics. It covers every layer count at delta 0.50 and 0.99,
swap caps of 0, 1 and 2, channels that overflow ``T``, LLL disabled, an erased PRB, a
recompute, a job that ends while its entry is written, and random backpressure on
``state_wr.ready``.
