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
or offers a transfer while the logic behind it is in reset. ``irq`` and
``m_axis_llr_tlast`` are low in every cycle in which ``rst_n`` is low, including a cycle
in which ``rst_n`` falls between two clock edges. Reset clears the job queue, the status
ring, the error log, every counter and every piece of work in flight. Registers return to
the reset values of the register map.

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
first beat of the job's first PRB has the start-of-job flag and the job's tag. Send a job's
start-of-job beat only after the B response of its push. A start-of-job beat taken earlier
is judged against the queue when the block acts on it, which is not defined.

The block keeps at most 16 jobs between a push and the read of its completion record. Jobs
are processed strictly in push order. The channel stream starts the oldest queued job when
a start-of-job beat carries its tag. The job counts as started in the cycle in which the
channel port takes (``tvalid`` and ``tready`` high) that beat, or the start-of-job beat of
a later queued job that skips it (see "Framing errors"). The RE stream follows the channel
stream through a list of up to 8 started jobs, so it may still be in job A while the
channel stream is already in job B.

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
* a start-of-job beat carries the tag of a job that this stream may start (see below).

When a check fails, the stream logs a framing event (channel or RE class) and discards
beats up to the next beat with ``sop`` high. The PRB in which the error was found is
erased. A beat without ``sop`` where the first beat of a PRB is expected is discarded
with the beats after it up to the next ``sop`` beat. It raises one event, and no PRB is
erased for it. A ``sop`` beat inside a PRB ends the open PRB, which is erased, and is
then checked as the first beat of the next PRB, with one event for the beat. When the
failing check is the PRB number of a ``sop`` beat, that beat itself is the next ``sop``
beat. The PRB at the ``sop`` beat is then taken by its received number:

* a number within the job's remaining range is accepted, and every expected PRB before
  it is erased as missing;
* a number below the next expected one, or past the job's last PRB, is discarded, and
  the stream waits for the next ``sop`` beat.

The channel stream may start the oldest queued job (the head) or a later queued job. The
RE stream may start the oldest job in its list of started jobs or a later job, in that list
or still queued. For a job still queued it waits until the channel stream has started that
job. A start-of-job beat is handled as follows:

* with the tag of the job that the stream may start next, it ends the current job, if
  one is open, and every PRB of that job not yet received is erased. The tagged job
  starts at this beat;
* with the tag of a later job that the stream may start, it ends the current job in the
  same way, every job ahead of the tagged one completes with all its PRBs erased, and the
  tagged job starts at this beat. On the channel stream each job ahead is started before
  its PRBs are erased, so it runs, its REs can leave and an abort ends it;
* with any other tag (a tag that is not queued, or the tag of a job that this stream has
  already started), it is a framing error. Inside a job, the stream drains to the next
  ``sop`` beat and stays in the current job. Where a job is expected, the beat is
  discarded;
* when no job is queued, it is discarded without an event. The RE stream waits instead
  while its list is empty and a job is queued. Outside the discarding that follows an
  abort, the beats after it are checked as usual, so the rest of its PRB raises one
  framing event and is drained.

A start-of-job beat that ends an open job before its last PRB, or that skips jobs ahead
of the tagged one, raises one framing event on its stream.

A ``sop`` beat with ``soj`` low where the stream expects a start-of-job beat is a framing
error and is discarded. Tags must be unique among the jobs that are queued or running,
and a push that repeats such a tag is rejected.

Erasure of a PRB on the channel stream erases its 144 REs. Erasure on the RE stream
erases the REs of that PRB only. They carry ``tuser`` bit 1 without bit 8, and the PRB
counts neither in ``ERASED_PRBS`` nor as a ``PRB_ERASED`` event. An erased PRB still
passes every unit, so PRB order is never lost. Because the RE stream releases a PRB only
after its last beat has passed the checks, an RE never leaves before a framing error in
its own PRB is known.

Output stream
-------------

Each RE leaves as ``ceil(B / 16)`` beats, where ``B`` is the sum of the bits per layer
over the job's layers. Every RE starts on a new beat. Byte ``n`` of the RE is in beat
``n / 16`` at ``tdata[8*(n%16) +: 8]``. Bytes are ordered by layer, and within a layer
by bit index ``b0`` first, as in the numerics document. ``tkeep`` is all ones on every
beat except the RE's last, where it marks the ``B - 16 * (beats - 1)`` valid low bytes.
Bytes that ``tkeep`` does not mark are zero.

An LLR is an 8-bit signed byte. A positive value favours bit value 0. The magnitude never
exceeds ``LLR_CLIP``, and it is never 0 for an RE that is not erased, unless ``LLR_CLIP``
is 0, when every byte is 0. An erased RE has the same beat count and ``tkeep`` as any
other RE of its job, and every byte is zero.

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
     - PRB recomputed after a state parity error, or replayed behind such a recompute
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

Software controls the block through 32-bit registers on the AXI4-Lite port. Addresses in
this section are byte addresses. Address bits 1:0 and ``wstrb`` are ignored, so every
write writes a whole register. The C header ``include/tdm_regs.h`` holds the same
addresses, fields and codes.

Register port
~~~~~~~~~~~~~

The port handles one write and one read at a time, and the two are independent of each
other.

* A write needs an AW and a W transfer. They can arrive in either order or in the same
  cycle. Each one is held until the other has arrived, the write takes effect in the
  next cycle, and B is offered in the cycle after that. An abort write (``CONTROL`` with
  ``ABORT`` set) is the exception. Its B is offered one cycle later, see "Abort".
  ``awready`` and ``wready`` stay low from the transfer of their channel until B has
  been accepted, so back-to-back writes take effect in the order of their B responses.
* A read returns the register contents of the cycle in which AR is accepted. R is
  offered in the next cycle, and ``arready`` stays low until R has been accepted.
* An address that is not in the register map gets SLVERR. A read of it returns zero, and
  a write to it has no effect.
* A write to a read-only register has no effect and gets OKAY. A read of a write-only
  register returns zero.
* Bits that a register does not list read as zero and are ignored on write. The
  descriptor registers are the exception: they store every bit, and a reserved bit that
  is set makes the push fail.

The access types are:

.. list-table::
   :header-rows: 1

   * - type
     - behaviour
   * - RO
     - read only
   * - RW
     - read and write
   * - WO
     - a write starts the action of the register, a read returns zero
   * - W1C
     - writing 1 to a bit clears it
   * - WC
     - any write clears the register

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x54444D01
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0x00000001
     - idle bit and job counts
   * - 0x008
     - ``CONTROL``
     - WO
     - 0
     - abort and flush
   * - 0x00C
     - ``INJECT``
     - WO
     - 0
     - parity error injection
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enables, same bits as ``IRQ_STATUS``
   * - 0x020
     - ``WATCHDOG``
     - RW
     - 8
     - bits 3:0, batches of 8 candidates a stage may evaluate for one RE
   * - 0x024
     - ``RE_INTERVAL``
     - RW
     - 1953
     - bits 15:0, cycles per RE of the backlog schedule, u8.8 (1953 is 7.63)
   * - 0x028
     - ``WATERMARK``
     - RW
     - 192
     - bits 15:0, backlog in REs above which an RE is tightened
   * - 0x02C
     - ``TIGHT_SHIFT``
     - RW
     - 1
     - bits 2:0, right shift of ``C`` for a tightened RE
   * - 0x030
     - ``LLR_CLIP``
     - RW
     - 127
     - bits 6:0, largest LLR magnitude
   * - 0x040
     - ``DESC0``
     - RW
     - 0
     - descriptor word 0
   * - 0x044
     - ``DESC1``
     - RW
     - 0
     - descriptor word 1
   * - 0x048
     - ``DESC2``
     - RW
     - 0
     - descriptor word 2
   * - 0x04C
     - ``DESC3``
     - RW
     - 0
     - descriptor word 3
   * - 0x050
     - ``PUSH``
     - WO
     - 0
     - any write pushes the staged descriptor
   * - 0x054
     - ``PUSH_RESULT``
     - RO
     - 0
     - outcome of the last push
   * - 0x060
     - ``REC0``
     - RO
     - 0
     - oldest completion record, word 0
   * - 0x064
     - ``REC1``
     - RO
     - 0
     - oldest completion record, word 1
   * - 0x068
     - ``REC2``
     - RO
     - 0
     - oldest completion record, word 2
   * - 0x06C
     - ``REC3``
     - RO
     - 0
     - oldest completion record, word 3
   * - 0x070
     - ``REC4``
     - RO
     - 0
     - oldest completion record, word 4
   * - 0x074
     - ``REC_POP``
     - WO
     - 0
     - any write removes the oldest completion record
   * - 0x080
     - ``LOG_STATUS``
     - RO, W1C
     - 0
     - error-log fill level and overflow
   * - 0x084
     - ``LOG0``
     - RO
     - 0
     - oldest error-log entry, word 0
   * - 0x088
     - ``LOG1``
     - RO
     - 0
     - oldest error-log entry, word 1
   * - 0x08C
     - ``LOG_POP``
     - WO
     - 0
     - any write removes the oldest error-log entry
   * - 0x0C0 + 4k
     - ``EVENT_COUNT[k]``
     - WC
     - 0
     - bits 15:0, events of class ``k`` (k = 0 to 13)
   * - 0x100
     - ``PERF_CYCLES``
     - RO
     - 0
     - clock cycles
   * - 0x104
     - ``PERF_RES_OUT``
     - RO
     - 0
     - REs that left the output stream
   * - 0x108
     - ``PERF_QR_BUSY``
     - RO
     - 0
     - cycles in which tdm_qr holds work
   * - 0x10C
     - ``PERF_QR_PRBS``
     - RO
     - 0
     - PRBs finished by tdm_qr
   * - 0x110
     - ``PERF_LLL_BUSY``
     - RO
     - 0
     - cycles in which tdm_lll holds work
   * - 0x114
     - ``PERF_LLL_PRBS``
     - RO
     - 0
     - PRBs finished by tdm_lll
   * - 0x118
     - ``PERF_CLEAR``
     - WO
     - 0
     - any write clears the six performance counters

``STATUS`` fields:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``IDLE``
     - no job is queued or running, and no unit holds work
   * - 8:4
     - ``QUEUED``
     - jobs pushed and not yet taken from the queue by tdm_ingest, 0 to 16
   * - 16:12
     - ``RUNNING``
     - jobs taken from the queue whose completion record is not yet written, 0 to 16
   * - 24:20
     - ``RECORDS``
     - unread completion records in the status ring, 0 to 16

Unread records do not keep the block from being idle.

Settings
~~~~~~~~

``WATCHDOG``, ``RE_INTERVAL``, ``WATERMARK``, ``TIGHT_SHIFT`` and ``LLR_CLIP`` reach every
unit two cycles after the write. The units read them while they work on a job, so you
should change them only while ``STATUS.IDLE`` is 1. A change during a job takes effect at
a point in the job that is not defined, and an RE in flight at that point can use the old
value in some of its steps and LLRs and the new value in the others. The numerics
document gives their arithmetic.

Descriptor and push
~~~~~~~~~~~~~~~~~~~

You stage a job in ``DESC0`` to ``DESC3`` and then write ``PUSH``. The staging registers
keep their contents after a push, so a series of similar jobs needs only the fields that
change.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - range
   * - ``DESC0``
     - 7:0
     - ``tag``, job tag carried by the start-of-job beats
     - any tag that no queued or running job has
   * - ``DESC0``
     - 11:8
     - ``layers``
     - 1 to 8
   * - ``DESC0``
     - 15:12
     - ``m``, survivors per stage
     - 1 to 8
   * - ``DESC0``
     - 22:16
     - ``delta``, LLL delta in hundredths
     - 50 to 99
   * - ``DESC0``
     - 24
     - ``adaptive_en``, adaptive expansion
     - any
   * - ``DESC0``
     - 25
     - ``lll_en``, lattice reduction
     - any
   * - ``DESC1``
     - 8:0
     - ``first_prb``
     - 0 to 272
   * - ``DESC1``
     - 24:16
     - ``prb_count``
     - 1 to 273, and ``first_prb + prb_count`` at most 273
   * - ``DESC2``
     - 15:0
     - ``mods``, modulation code of layer ``l`` in bits ``2l+1:2l``
     - any
   * - ``DESC2``
     - 23:16
     - ``c``, expansion constant ``C``, u8.4
     - any
   * - ``DESC2``
     - 31:24
     - ``swap_cap``, LLL swap cap
     - any
   * - ``DESC3``
     - 7:0
     - ``llr_scale``, u8.4
     - any

Bits 23 and 31:26 of ``DESC0``, bits 15:9 and 31:25 of ``DESC1`` and bits 31:8 of
``DESC3`` are reserved and must be zero. Modulation codes of layers at or above
``layers`` are carried and ignored.

A PRB that is recomputed after a state-buffer parity error is reduced with at most 16
swaps, even when ``swap_cap`` is larger, so that the recompute fits the recovery time.
The same cap applies to the later PRBs of the block that had no state entry yet when the
recompute started, because those PRBs are dropped and computed again behind it. Two of
them may be kept instead, with their first result. The PRB whose state entry was being
written is kept. The PRB in the reduction engine is kept too when the state buffer has
room for it and its reduction ends before the recompute needs the engine, whether or not an
entry was being written. The recomputed and
replayed PRBs are flagged recomputed (flag 7), and a kept PRB is not. When the 16 swaps
end the loop, the PRB is flagged capped and ``EV_LLL_CAP`` is raised as for
``swap_cap``.

A push is accepted when the queue has room, a status-ring slot is free and every field is
in range. A push that is accepted adds the job to the queue and reserves a slot in the
status ring for its completion record. The slot stays reserved until you remove the
record with ``REC_POP``, so at most 16 jobs are queued, running or waiting to be read,
and the ring can never overflow. A rejected push changes nothing but ``PUSH_RESULT``, the
error log and the counters, and it never writes a status-ring record.

The checks and their codes follow. When several fail, the lowest code is reported.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - the push is rejected when
   * - 0
     - ``NONE``
     - (accepted)
   * - 1
     - ``QUEUE_FULL``
     - 16 jobs are queued
   * - 2
     - ``RING_FULL``
     - queued jobs, running jobs and unread records add up to 16
   * - 3
     - ``FIRST_PRB``
     - ``first_prb`` is above 272
   * - 4
     - ``PRB_COUNT``
     - ``prb_count`` is 0 or above 273
   * - 5
     - ``PRB_RANGE``
     - ``first_prb + prb_count`` is above 273
   * - 6
     - ``LAYERS``
     - ``layers`` is 0 or above 8
   * - 7
     - ``DELTA``
     - ``delta`` is below 50 or above 99
   * - 8
     - ``M``
     - ``m`` is 0 or above 8
   * - 9
     - ``RESERVED``
     - a reserved bit is set
   * - 10
     - ``SEQ_BUSY``
     - the job's sequence number still belongs to a job whose completion record is not
       written
   * - 11
     - ``DUP_TAG``
     - a queued or running job has the same tag

The counts, and the sequence numbers and tags of queued and running jobs, are those of the
cycle in which the push takes effect. A job that tdm_ingest takes from the queue in that
cycle still counts as queued, and a completion record written in that cycle does not yet
free its job's tag or sequence number.

Every accepted push gets a 4-bit sequence number, the count of accepted pushes since reset
modulo 16. It travels with the job through the block. A sequence number stays in use from
the push until the job's completion record is written. Normally the ring reservation keeps
it free by the time it comes round again. After an abort that removes queued jobs, however,
you can read and remove the records of the removed jobs while an ended job still waits for
its record,
and the next push may then meet that job's number. Such a push is rejected with
``SEQ_BUSY`` and can be repeated once the record is written. ``PUSH_RESULT`` is updated by
every push and is valid once the B response of the ``PUSH`` write has been received.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - ``REASON``
     - code from the table above, 0 for an accepted push
   * - 7:4
     - ``SEQ``
     - sequence number given to the job, zero for a rejected push
   * - 15:8
     - ``TAG``
     - tag of the pushed descriptor
   * - 23:16
     - ``COUNT``
     - pushes since reset, accepted or not, modulo 256

Status ring
~~~~~~~~~~~

The status ring holds up to 16 completion records in the order in which they were
written. ``REC0`` to ``REC4`` show the oldest one, and a write to ``REC_POP`` removes it.
While the ring is empty the five words read as zero and ``REC_POP`` has no effect.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
   * - ``REC0``
     - 7:0
     - ``TAG``
   * - ``REC0``
     - 9:8
     - ``STATUS``: 0 OK, 1 FLAGGED, 2 ABORTED
   * - ``REC0``
     - 31
     - ``VALID``, the ring holds a record
   * - ``REC1``
     - 15:0
     - ``RE_COUNT``, REs of the job that left the output stream
   * - ``REC1``
     - 31:16
     - ``ERASED_COUNT``, those of them that left erased
   * - ``REC2``
     - 23:0
     - ``CLIP_COUNT``, clipped components summed over the REs that are not erased
   * - ``REC3``
     - 8:0
     - ``CAPPED_PRBS``
   * - ``REC3``
     - 24:16
     - ``RECOMPUTED_PRBS``
   * - ``REC4``
     - 8:0
     - ``RANK_DEF_PRBS``
   * - ``REC4``
     - 24:16
     - ``ERASED_PRBS``

A PRB is counted in a PRB field when the first RE of the PRB that leaves carries the flag.
tdm_out writes the record one cycle after the last beat of the job's last RE has been
taken from the output stream. The status is:

* ABORTED when an abort ended the job and at least one of its REs was erased by the abort
  rule (see "Abort") or was never sent;
* FLAGGED when any RE of the job was erased, tightened or stopped by the watchdog, or any
  PRB was rank deficient, capped, recomputed or erased;
* OK otherwise.

Clipping alone does not flag a job. A job that an abort removes from the queue gets an
ABORTED record with every count zero.

Error log and event counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit reports events by class. Each class has a sticky counter, and the error log
keeps the details of the first 16 unread reports.

.. list-table::
   :header-rows: 1

   * - class
     - name
     - reported when
   * - 0
     - ``FRAMING_CH``
     - a channel-stream framing check fails
   * - 1
     - ``FRAMING_RE``
     - an RE-stream framing check fails
   * - 2
     - ``PARITY_CH``
     - a channel-buffer word is read with a parity error
   * - 3
     - ``PARITY_RE``
     - an RE-buffer word is read with a parity error
   * - 4
     - ``PARITY_STATE``
     - a state-buffer word is read with a parity error
   * - 5
     - ``RANK_DEF``
     - a PRB is flagged rank deficient
   * - 6
     - ``LLL_CAP``
     - tdm_lll reaches the swap cap
   * - 7
     - ``LLL_OVERFLOW``
     - an entry of ``T`` leaves s8
   * - 8
     - ``WATCHDOG``
     - a stage stops enumerating an RE
   * - 9
     - ``TIGHTENED``
     - the backlog watermark tightens a PRB
   * - 10
     - ``PRB_ERASED``
     - the first RE of a PRB flagged erased leaves the output stream (source tdm_out)
   * - 11
     - ``DESC_REJECT``
     - a push is rejected
   * - 12
     - ``ABORT``
     - an abort is written
   * - 13
     - ``RING_LOST``
     - a completion record finds no running job or no ring slot, and is dropped

``RING_LOST`` cannot happen while the units keep the job rules. It is there to make such
a fault visible.

tdm_search reports ``WATCHDOG`` at most once a cycle, however many stages stop enumerating
an RE in that cycle, so ``EVENT_COUNT[8]`` can be lower than the number of REs flagged
watchdog. Its log entry names the job tag and PRB of the RE whose stage stopped
enumerating it. When several stages stop in the same cycle, the entry names the RE
nearest the output, which is the oldest of them. A ``WATCHDOG`` report that meets a
``PARITY_STATE`` or ``TIGHTENED`` report of tdm_search in the same cycle is held until the
first cycle without one, and stages that stop in the meantime are counted with it under its
name.

In every cycle, each source that reports events writes one log entry, which holds every
class that the source reported in that cycle. Entries of one cycle are written in source
order. When the log is full, further entries are dropped and ``LOG_STATUS.OVERFLOW`` is
set, while the counters keep counting. ``LOG0`` and ``LOG1`` show the oldest entry, and a
write to ``LOG_POP`` removes it. While the log is empty both words read as zero and
``LOG_POP`` has no effect.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
   * - ``LOG_STATUS``
     - 4:0
     - ``COUNT``, entries in the log, 0 to 16 (RO)
   * - ``LOG_STATUS``
     - 8
     - ``OVERFLOW``, an entry was dropped (W1C)
   * - ``LOG0``
     - 13:0
     - ``EVENTS``, one bit per class
   * - ``LOG0``
     - 18:16
     - ``SOURCE``, from the table below
   * - ``LOG0``
     - 23:20
     - ``REASON``, the rejection code for ``DESC_REJECT``, 1 for an abort with flush,
       otherwise zero
   * - ``LOG0``
     - 31
     - ``VALID``, the log holds an entry
   * - ``LOG1``
     - 8:0
     - ``PRB``, the PRB concerned (``first_prb`` for a rejected push)
   * - ``LOG1``
     - 23:16
     - ``TAG``, the tag of the job concerned

.. list-table::
   :header-rows: 1

   * - source
     - unit
   * - 0
     - tdm_ctl (rejected pushes and aborts)
   * - 1
     - tdm_ingest
   * - 2
     - tdm_qr
   * - 3
     - tdm_lll
   * - 4
     - tdm_state_buf
   * - 5
     - tdm_search
   * - 6
     - tdm_llr
   * - 7
     - tdm_out (lost completion records)

``EVENT_COUNT[k]`` adds every report of class ``k`` from every source, so a cycle in which
three units report class ``k`` adds 3. The counters saturate at 65535 and a write clears
one of them. Events reach the log and the counters two cycles after the unit reports
them.

Interrupt
~~~~~~~~~

``irq`` is a level output. It is high while ``IRQ_STATUS`` and ``IRQ_ENABLE`` have a bit
in common, and it follows a change of either register one cycle later.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ``RECORD``
     - a completion record is written to the status ring
   * - 1
     - ``REJECT``
     - a push is rejected
   * - 2
     - ``EVENT``
     - any event is reported, whether or not it finds room in the error log
   * - 3
     - ``IDLE``
     - ``STATUS.IDLE`` changes from 0 to 1

Performance counters
~~~~~~~~~~~~~~~~~~~~

The six performance counters are 32 bits wide, wrap around and are cleared together by a
write to ``PERF_CLEAR``. A cleared counter starts counting in the cycle after the write.
``PERF_CYCLES`` counts every clock cycle. ``PERF_RES_OUT`` counts REs whose last beat has
been taken from the output stream, erased REs included. The busy counters count cycles in
which the unit computes or writes its result. A unit that holds a finished PRB only
because the next unit cannot take it is not counted, because the next unit is then the
one at work. The PRB counters count PRBs that the unit has finished. The preprocessing figure of a run is the larger of ``PERF_QR_BUSY /
PERF_QR_PRBS`` and ``PERF_LLL_BUSY / PERF_LLL_PRBS``.

Parity error injection
~~~~~~~~~~~~~~~~~~~~~~

A write to ``INJECT`` with bit 0 set arms the channel buffer, bit 1 the RE buffer and bit 2
the state buffer. An armed buffer inverts the parity of the next word written to it and is
then disarmed, so the error shows when that word is read. Arming a buffer that is already
armed has no further effect. This lets you exercise the recovery paths in silicon. A
state-buffer error is recovered by a recompute of the PRB. The buffer keeps a copy of the
entry header in flops, and a header word that fails in the RAM is read from the copy when
the copy passes. The job and PRB of the request are then taken from the first RE of the PRB
that reaches the search, and the PRB is erased instead when they differ from the copy's, or
when its channel was erased, because such a PRB has no channel to recompute it from.
The log entry of the hit names the job tag and PRB of the entry whose word failed.

When a header word fails its check in the copy, or passes in the RAM and in the copy but
the two differ, the header cannot be trusted, and the PRB is erased instead. Its REs carry flag
8 with flags 5 and 6 clear, and with flag 7 only when a recompute of the PRB itself had
already been requested, so never for a PRB replayed behind another PRB's recompute. Each of
them leaves once. The job and PRB of such a PRB are taken from the order in which PRBs reach
the search, never from the entry, so an unreadable header cannot hold up its REs. Its log
entry is written when the first RE of the PRB reaches the search, and none is written when
the job is aborted before that. Every channel entry is returned to tdm_ingest by the
PRB's job and number, never by the entry number held in the header.

Parity is kept per word, so an even number of flips that is the same in the RAM word and in
its copy passes both checks. The job and PRB of every header are therefore compared with those
of the oldest channel entry that tdm_ingest still holds for a running job, which belongs to the
same PRB, and a header that names another PRB is erased as above. A PRB whose channel was
erased (a skipped or cut PRB) is erased whatever its header says. The recompute of a repaired
header reads that channel entry, with the job of the PRB's REs, so no field of the copy reaches
it. Flips that are the same in both stores and leave the name intact are used as they read,
like an even number of flips in a data word.

A PRB is also erased after a recompute (flags 7 and 8) when the cap of 16 swaps ended its
loop below ``swap_cap`` and part of the search had already been loaded with the first
result. The two results differ, and the REs of the PRB would otherwise mix them.

Abort
-----

A write to ``CONTROL`` with bit 0 (``ABORT``) set ends every job that was started on the
channel stream (see "Jobs") before the cycle in which the write takes effect and whose
completion record is not yet written. With bit 1 (``FLUSH``) set as well, every job that
is still queued is removed too. A write with ``ABORT`` low has no effect.

.. list-table::
   :header-rows: 1

   * - bit
     - field
     - meaning
   * - 0
     - ``ABORT``
     - end every started job
   * - 1
     - ``FLUSH``
     - with ``ABORT``, also remove every queued job

The units see the abort one cycle after the ``CONTROL`` write takes effect, and the B
response of that write is offered one cycle after that, which is one cycle later than for
other writes. The output then follows one rule:

* an RE of an ended job leaves erased, with ``tuser`` bit 12 set, unless its first beat
  was already valid on ``m_axis_llr`` in the first cycle in which ``s_axil_bvalid`` is
  high for the abort write. An RE whose first beat was valid in that cycle leaves with
  its LLRs, however long ``m_axis_llr_tready`` stays low.

The abort adds only bits 1 and 12 to ``tuser``. Bits 5 to 8 are the same on every RE of a
PRB that leaves, including the REs that the abort erases.

Every beat that either stream took before the cycle in which the write takes effect, and
that the block had not yet acted on, is discarded at the abort. No beat taken before that
cycle starts a job or feeds a PRB after the abort, and a beat discarded so raises no event.
A beat taken in that cycle or later is handled by the rules below. A job that was started
before that cycle, but that the block had not yet taken from its queue, is removed from the
queue in the cycle after it, and ``STATUS`` can count it as queued until then.

After the abort:

* each input stream discards beats until a start-of-job beat that carries the tag of a
  job that it may start. On the channel stream this is the queue head or a later
  queued job. On the RE stream it is a job that the channel stream has started after the
  abort, or a later job, in its list or still queued, and the RE stream waits while its
  list is empty and a job is queued. A later job's tag is handled by the later-job rule of "Framing
  errors", so every job ahead of it completes with all its PRBs erased, with one framing
  event on that stream;
* every RE of an ended job that was already accepted leaves the output stream once;
* a PRB cut by the abort leaves short, with ``tlast`` on its last RE;
* each ended job gets one completion record, with status ABORTED unless every one of its
  REs kept its LLRs under the rule above;
* each job removed from the queue gets an ABORTED record with zero counts at once, in
  queue order. The jobs that ``FLUSH`` removes get theirs in the cycle in which the write
  takes effect, and a started job removed from the queue gets its record in the cycle after
  it, so every such record is written before the B response. Such a record can be written
  before the records of jobs that started earlier, so the order of the ABORTED records
  of ended jobs is not defined, and a testbench must match them by tag;
* without ``FLUSH``, the jobs that were not started stay queued and start normally on
  their start-of-job beats.

An abort also logs an ``ABORT`` event from source 0, with ``REASON`` 1 when it flushes.
``STATUS.IDLE`` returns to 1 once the REs of the ended jobs have left, their records are
written and no job is queued.

After the abort, you must restart each input stream with the start-of-job beat of a job
that is still queued. This is a job whose start-of-job beat the channel port had not taken
before the write took effect, and that no start-of-job beat of a later job taken before
then had skipped. Every RE-stream beat taken before the write took effect is discarded,
including a start-of-job beat of a job that is still queued, so you must send that beat
again. A job pushed after the abort is processed normally.

The recovery time of the specification, from an abort write or a rejected push to
``STATUS.IDLE``, is measured with no other job queued. A queued job keeps
``STATUS.IDLE`` at 0 until it has run, so with jobs queued the time to idle includes
their processing and is not a recovery time.

Requests that meet
~~~~~~~~~~~~~~~~~~

The table gives the outcome wherever two requests meet on one register or resource.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - AW and W of one write
     - free order, or the same cycle. The write takes effect once both have arrived
   * - two writes
     - the second is taken after the B of the first, and they take effect in that order
   * - a read and a write of one register in the same cycle
     - the read returns the value from before the write
   * - a push while tdm_ingest takes a job from the queue
     - the push is checked against the counts from before, so the job taken does not make
       room for it
   * - a push while a completion record arrives
     - the push is checked against the jobs from before the record, so the record does not
       free a tag or a sequence number for it
   * - an abort and a push
     - both are writes, so they never meet. A push written before an abort with flush is
       removed by it. A push written after the abort is a normal push
   * - an abort while a completion record arrives
     - the record is written, and its job is not ended
   * - an abort that removes queued jobs while a completion record arrives
     - the arriving record is written first, then the ABORTED records of the removed jobs
   * - a W1C write and an event that sets the same bit
     - the bit stays set
   * - a read of ``REC0`` to ``REC4`` while a record is written
     - the read shows the ring from before the write
   * - ``REC_POP`` while a record is written
     - the oldest record is removed and the new one is added. On an empty ring the pop
       has no effect and the new record stays
   * - a read of ``LOG0`` or ``LOG1``, or ``LOG_POP``, while an entry is written
     - as for the status ring
   * - a read of a counter in a cycle in which it counts
     - the read returns the value from before that cycle's count
   * - a write to ``EVENT_COUNT[k]`` in a cycle in which class ``k`` is reported
     - the counter restarts from that cycle's reports, so none is lost
   * - a write to ``PERF_CLEAR`` in a cycle in which a counter counts
     - the counter reads zero after the write, and that cycle's count is not kept
   * - a write to ``LOG_STATUS.OVERFLOW`` while an entry is dropped
     - the bit stays set
   * - a start of a job on the channel stream while an abort takes effect
     - a job whose start-of-job beat the channel port took before the cycle in which the
       ``CONTROL`` write takes effect was started, and the abort ends it. A start-of-job
       beat taken in that cycle or later is handled by the rules after the abort
