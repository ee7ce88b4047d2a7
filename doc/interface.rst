Interface
=========

This document specifies everything that you can observe at the ports of ``tdm_top``:
the two input streams, the LLR output stream, the register port and the interrupt. The
arithmetic behind the LLR values is given in the numerics document. A testbench that
follows these two documents needs nothing else.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port group
     - width
     - direction
     - purpose
   * - ``clk``
     - 1
     - in
     - single clock, 600 MHz target
   * - ``rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``s_axil_*``
     - 12-bit address, 32-bit data
     - slave
     - AXI4-Lite register port
   * - ``s_axis_ch_*``
     - ``tdata`` 64, ``tuser`` 24, ``tlast``
     - slave
     - channel matrix and noise variance, 33 beats per PRB
   * - ``s_axis_re_*``
     - ``tdata`` 64, ``tuser`` 24, ``tlast``
     - slave
     - received REs, 4 beats per RE, 576 beats per PRB
   * - ``m_axis_llr_*``
     - ``tdata`` 128, ``tkeep`` 16, ``tuser`` 32, ``tlast``
     - master
     - LLR bytes in RE order
   * - ``irq``
     - 1
     - out
     - level interrupt

Every port runs on ``clk`` and the block has a single reset domain. ``awprot`` and
``arprot`` are accepted and ignored.

Reset
-----

While ``rst_n`` is low, every ready output (``s_axis_ch_tready``, ``s_axis_re_tready``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``) is low and every valid output
(``m_axis_llr_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``) is low, so no port accepts
or offers a transfer while the logic behind it is in reset. ``irq`` is low. Reset clears
the job queue, the status ring, the error log, every counter and every piece of work in
flight. Registers return to the reset values of the register map.

In the first cycle after ``rst_n`` rises, every port may take a transfer. The block then
behaves exactly as after power-up. Memory contents are not cleared, and nothing reads a
memory word that has not been written since reset.

Because there is one reset domain, no port can be reset alone. A reset in the middle of
a transfer on any port ends that transfer. The upstream and downstream models must start
over with a new job after a reset.

Jobs
----

Software describes a job with a descriptor, pushes it through the registers and then
sends the job's data on both input streams. A job covers PRBs ``first_prb`` to
``first_prb + prb_count - 1``. Each stream carries those PRBs in increasing order, and the
first beat of the job's first PRB has the start-of-job flag and the job's tag.

The block keeps at most 16 jobs between a push and the read of its completion record.
Jobs are processed strictly in push order. The channel stream starts the oldest queued
job when a start-of-job beat carries its tag. The RE stream follows the channel stream
through a list of up to 8 started jobs, so it may still be in job A while the channel
stream is already in job B.

Every RE of a job leaves the block exactly once, in order, either with its LLRs or
erased. When the last RE of a job has left, a completion record is written to the status
ring.

Channel stream
--------------

A PRB is 33 beats. Beats 0 to 31 hold the 8x8 complex channel, two entries a beat. Beat
``b`` holds antenna ``a = b / 4`` and layer columns ``l0 = 2 * (b % 4)`` and ``l0 + 1``.
Beat 32 holds the noise variance.

.. list-table::
   :header-rows: 1

   * - beats
     - ``tdata[15:0]``
     - ``tdata[31:16]``
     - ``tdata[47:32]``
     - ``tdata[63:48]``
   * - 0 to 31
     - ``Re H[a][l0]``
     - ``Im H[a][l0]``
     - ``Re H[a][l0+1]``
     - ``Im H[a][l0+1]``
   * - 32
     - ``nvar``
     - zero
     - zero
     - zero

Channel entries are s16.12 and ``nvar`` is u16 with ``sigma^2 = nvar * 2^-18`` (see the
numerics document). Columns at or above the job's layer count are carried and ignored.
``tlast`` is high on beat 32 only.

RE stream
---------

An RE is 4 beats and a PRB is 144 REs, so 576 beats. Beat ``b`` of an RE holds antennas
``2b`` and ``2b + 1``.

.. list-table::
   :header-rows: 1

   * - ``tdata[15:0]``
     - ``tdata[31:16]``
     - ``tdata[47:32]``
     - ``tdata[63:48]``
   * - ``Re y[2b]``
     - ``Im y[2b]``
     - ``Re y[2b+1]``
     - ``Im y[2b+1]``

Samples are s16.12. ``tlast`` is high on the last beat of the PRB (beat 3 of RE 143)
only.

Input tuser
-----------

``tuser`` has the same layout on both streams. It is read on the first beat of a PRB.
On every other beat only bit 0 is checked, and it must be low.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``sop``
     - start of PRB, high on the PRB's first beat only
   * - 1
     - ``soj``
     - start of job, high on the first beat of the job's first PRB
   * - 10:2
     - ``prb``
     - PRB number, 0 to 272
   * - 18:11
     - ``tag``
     - job tag, meaningful when ``soj`` is high
   * - 23:19
     - reserved
     - zero

Framing errors
--------------

Each stream is checked on its own. One stream's error never changes what the other
stream accepts. The checks on a PRB are:

* the first beat has ``sop`` high, and no other beat has it;
* ``tlast`` is high on the last beat and on no other beat;
* the PRB number is the next one expected in the job;
* a start-of-job beat arrives only where a job is expected, and carries the tag of the
  oldest job that this stream has not started.

When a check fails, the stream logs a framing event (channel or RE class) and discards
beats up to the next beat with ``sop`` high. The PRB in which the error was found is
erased. The PRB at the ``sop`` beat is then taken by its received number:

* a number within the job's remaining range is accepted, and every expected PRB before
  it is erased as missing;
* a number below the next expected one, or past the job's last PRB, is discarded, and
  the stream waits for the next ``sop`` beat;
* a start-of-job beat ends the current job. Every PRB of that job not yet received is
  erased, and the beat is then checked as the start of the next job.

A start-of-job beat whose tag is not the oldest unstarted job's tag is handled as
follows. If the tag belongs to a later job in the queue, every job ahead of it completes
with all its PRBs erased, and that job starts at this beat. If the tag belongs to no
queued job, the oldest unstarted job starts at this beat anyway, and this PRB is erased.
A ``sop`` beat that arrives when the stream expects a start-of-job beat but has ``soj``
low is a framing error and is discarded. A start-of-job beat that arrives when no job is
queued is discarded without an event.

Erasure of a PRB on the channel stream erases its 144 REs. Erasure on the RE stream
erases the REs of that PRB only. An erased PRB still passes every unit, so PRB order is
never lost. Because the RE stream releases a PRB only after its last beat has passed the
checks, an RE never leaves before a framing error in its own PRB is known.

Output stream
-------------

Each RE leaves as ``ceil(B / 16)`` beats, where ``B`` is the sum of the bits per layer
over the job's layers. Every RE starts on a new beat. Byte ``n`` of the RE is in beat
``n / 16`` at ``tdata[8*(n%16) +: 8]``. Bytes are ordered by layer, and within a layer
by bit index ``b0`` first, as in the numerics document. ``tkeep`` is all ones on every
beat except the RE's last, where it marks the ``B - 16 * (beats - 1)`` valid low bytes.
Bytes that ``tkeep`` does not mark are zero.

An LLR is an 8-bit signed byte. A positive value favours bit value 0. The magnitude is
never 0 for an RE that is not erased, and never exceeds the LLR clip register. An erased
RE has the same beat count and ``tkeep`` as any other RE of its job, and every byte is
zero.

``tlast`` is high on the last beat of the last RE of every PRB. After an abort, a PRB may
be cut short, and ``tlast`` is then high on the last RE that leaves for that PRB.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - field
     - valid on
   * - 0
     - first beat of an RE
     - every beat
   * - 1
     - RE erased
     - every beat of the RE
   * - 2
     - RE tightened (expansion constant reduced by the backlog watermark)
     - every beat of the RE
   * - 3
     - RE watchdog (a stage stopped enumerating)
     - every beat of the RE
   * - 4
     - RE clipped (some candidate component was outside the constellation)
     - every beat of the RE
   * - 5
     - PRB rank deficient
     - every beat of the PRB
   * - 6
     - PRB capped (LLL swap cap or ``T`` overflow)
     - every beat of the PRB
   * - 7
     - PRB recomputed after a state parity error
     - every beat of the PRB
   * - 8
     - PRB erased
     - every beat of the PRB
   * - 9
     - first beat of a PRB
     - every beat
   * - 10
     - first beat of a job
     - every beat
   * - 11
     - last beat of a job
     - every beat
   * - 12
     - job aborted
     - every beat of the RE
   * - 21:13
     - PRB number
     - every beat
   * - 29:22
     - job tag
     - every beat
   * - 31:30
     - reserved, zero
     -

Backpressure on ``m_axis_llr_tready`` is allowed on any beat and for any time. It stalls
the block back to the input streams and never loses or repeats a beat.

Registers
---------

*The register map, descriptor layout, completion record, error log and interrupt are
specified in this section by the control unit's design.*

Abort
-----

*Specified in this section by the control unit's design, together with the rules for
requests that meet on one address or resource.*
