Architecture
============

Teesdale-MIMO detects one 5G NR uplink resource element (RE) at a time from 8 receive
antennas, for 1 to 8 layers with QPSK, 16QAM, 64QAM or 256QAM per layer, and emits 8-bit
max-log LLRs in RE order. For each PRB it receives an 8x8 complex channel and a noise
variance, then 144 REs. The channel is preprocessed once per PRB (MMSE-extended sorted QR,
then complex LLL), and each RE is searched in the reduced lattice by a 16-stage K-best
pipeline. The final list is mapped back to the constellation, scored again on the
original triangular system and turned into LLRs.

The algorithm follows the reference thesis on lattice-reduction-aided MIMO detection:
section 2.4 for QRM-MLD, section 3.5 and Table 3.3 for LLL on R, section 4.4 for the
adaptive tree search, and sections 5.4 and 6.3 for the quantization error and the true
metric. The symbol mapping is the Gray mapping of TS 38.211.

Block diagram
-------------

.. code-block:: text

    s_axis_ch --> tdm_ingest --PRB--> tdm_qr --QR state--> tdm_lll --> tdm_state_buf
    s_axis_re -->  channel buffer        ^                             (4 PRB entries)
                   (8 PRBs, parity)      |  recompute request                |
                   RE buffer             +-----------------------------+     | state words
                   (192 REs, parity)                                   |     v
                        |                                       tdm_search front end
                        +--------RE records-------------------> (loader, y0, y_red,
                                                                 backlog watermark)
                                                                       |  tokens
                                                          16 elastic K-best stages
                                                                       |  final list
                                            y0 side FIFO --------> tdm_llr
                                                                       |  LLRs and flags
                                                                    tdm_out --> m_axis_llr
    s_axil <--> tdm_ctl (registers, job queue, status ring, error log, irq)

tdm_ctl reaches every unit through its own control sideband: settings, abort and the
ended-job vector go out, events, busy and PRB counts come back.

Clock, reset and top level
--------------------------

The block has one clock, ``clk``, with a target of 600 MHz (1.667 ns) at the ASAP7 slow
corner, and one synchronous active-low reset, ``rst_n``. The register port runs on
``clk`` too, so there is a single reset domain. Reset clears all control state and all
valid bits. RAM contents are not cleared, and nothing reads a RAM word that has not been
written since reset.

The top, ``tdm_top``, has flat ports. Units connect through SystemVerilog interfaces with
modports, and all widths and field layouts are placed in ``tdm_pkg``. The interfaces are:

.. list-table::
   :header-rows: 1

   * - interface
     - carries
     - between
   * - ``tdm_stream_if``
     - any packed type, valid and ready
     - every unit-to-unit stream
   * - ``tdm_chan_rd_if``
     - channel-buffer reads with request and grant
     - tdm_qr to tdm_ingest
   * - ``tdm_pre_if``
     - flush for a recompute, and commit reports
     - tdm_qr and tdm_lll
   * - ``tdm_state_wr_if``
     - state words, commit, redo and drop
     - tdm_lll to tdm_state_buf
   * - ``tdm_state_rd_if``
     - state reads, pop and invalidate
     - tdm_search to tdm_state_buf
   * - ``tdm_bank_load_if``
     - coefficient words into one consumer's banks
     - the loader to tdm_llr (and, as a bus, to the stages)
   * - ``tdm_ctl_if``
     - settings, abort, ended jobs, events, busy
     - tdm_ctl to every unit

The name of the oldest live channel entry (``tdm_chan_oldest_t``) passes from tdm_ingest to
tdm_search as a plain registered port, because it needs no handshake.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
     - budget
   * - tdm_ctl
     - register port, descriptor checks, 16-entry job queue, status ring, error log,
       interrupt, performance counters, abort, parity error injection
     - never stalls the datapath
   * - tdm_ingest
     - two stream slaves, framing checks, channel buffer and RE buffer with parity, drain
       and resynchronization, started-job list, channel re-reads for tdm_qr
     - 1 beat per cycle on each stream
   * - tdm_qr
     - column scaling, MMSE extension, sorted modified Gram-Schmidt, pipelined reciprocal
       square root, rank-deficiency detection, gain and regularization constants
     - at most 400 cycles per PRB
   * - tdm_lll
     - complex LLL (effective variant) with Givens re-triangularization, ``T`` and
       ``T^-1``, swap cap, overflow check, state writes
     - at most 800 cycles per PRB on average at the throughput point
   * - tdm_state_buf
     - 4 PRB entries of preprocessed state with parity
     - one entry written and read per PRB
   * - tdm_search
     - front end (loader, ``y0`` and ``y_red``, backlog watermark, ``y0`` side FIFO) and
       16 elastic stages, one real level each
     - one RE every 5 cycles per stage at up to 40 candidates
   * - tdm_llr
     - back-mapping through ``T``, clipping and counting, exact metrics, max-log LLRs
     - one RE every 5 cycles
   * - tdm_out
     - LLR stream packing, erasure, status sideband, completion records
     - up to 4 beats per RE

The numerics document fixes the arithmetic of every unit. Each unit's own document
describes its organization.

Search stage
~~~~~~~~~~~~

A stage receives one RE token: the job's sequence number and the RE's flags, up to ``M``
survivors (path metric and decided symbols) and the reduced received vector. It computes every
survivor's centre from the interference of the decided levels, gives each survivor a
child count (all ``P`` children with fixed expansion, or the adaptive count of the
reference thesis, section 4.4.1, multiplied out so that no divide is left), and
enumerates children in Schnorr-Euchner order, 8 candidates a cycle. A feed-forward
network sorts each batch of 8 and merges sorted batches pairwise while keeping the best
``M``. Sort keys are ``{metric, enumeration index}``, so the result never depends on the
network's shape. Only keys and indices go through the network, and survivors are
gathered from the parent list afterwards.

A stage above ``2L`` passes tokens through. Two-entry elastic buffers sit between stages.
The enumerator's watchdog counts the batches it issues for one RE, which is a
deterministic function of the data. When it reaches the limit, the stage keeps what it
has merged and flags the RE. The best survivor's first child is always in the first
batch, so the best path always continues. The stage chain is parameterized by level count
and ``M``, so that a small instance can be proven formally.

PRB context
~~~~~~~~~~~

Every consumer of PRB state (the front end, each stage and tdm_llr) holds two coefficient
banks with a valid bit each, and every token carries the bank bit of its PRB. The loader
writes a PRB's part of the state into a free bank and sets its valid bit, serving
consumers in pipeline order, and each bank keeps the ``{seq, prb}`` of the PRB loaded into
it. A state-buffer entry is popped once its last consumer is loaded.

A token whose PRB has a state entry (``no_state`` clear) waits at each consumer until its
bank is valid, even when the token is erased, and the PRB's last token releases the bank
when it leaves that consumer. A token with ``no_state`` set, or of a job with
``ctl.ended`` set, neither waits for a bank nor releases one and leaves erased. No token
can read a bank while it is rewritten, and pipeline latency never stalls a PRB switch. A
bound assertion checks that every token that uses a bank matches the bank's
``{seq, prb}``.

An abort flushes all PRB context in its cycle. tdm_state_buf frees every entry, the loader
abandons its entry, every consumer clears both valid bits, and the front end and the
loader restart their bank pointers at 0. Work still in flight belongs to ended jobs and
passes without a bank.

Job parameters (layers, modulations, ``M``, ``C``, delta, cap, LLR scale and the job's
sequence number) travel with every PRB and RE token from tdm_ingest to the search front end,
so units never look up the queue, and an erased RE can be sized without any state. Between
the search stages a token carries the sequence number alone. The stages read the job fields
from a table of the search pipeline that every entering token writes, and the pipeline
restores the fields that tdm_llr and tdm_out read.

Ordering and flow control
-------------------------

Every interface is valid/ready and every unit keeps order, so REs leave in the order in
which they were accepted. An RE is accepted when tdm_ingest writes it to the RE buffer.
The front end starts a PRB's REs only after that PRB's last RE beat has passed the
framing checks, so a framing error is always known before any RE of its PRB leaves. The
RE buffer holds a whole PRB plus 48 REs. Every PRB of a job passes every unit, even an
erased one, so PRB order never needs reconstruction. Backpressure on ``m_axis_llr``
stalls the pipeline back to the input streams. Preprocessing runs ahead of the search by
up to the 4 state-buffer entries, which is how a PRB that needs many LLL swaps borrows
time from its neighbours.

Jobs
----

Software writes a descriptor to staging registers and pushes it. tdm_ctl checks it and
either queues it with the next sequence number or rejects it. A rejected push writes an
error-log entry and the push-result register, and never reaches the datapath or the
status ring. An accepted push reserves a status-ring slot, and a push is rejected when
queued jobs, running jobs and unread records already fill the 16-entry ring, so every
job's record always has a slot and tdm_out never stalls on the ring.

The channel side of tdm_ingest starts the oldest queued job when a start-of-job beat
carries its tag, and pushes the job into a list of 8 started jobs. The RE side takes its
job from that list at its own start-of-job beat, so the two streams may be in different
jobs. tdm_out writes the completion record when the job's last token leaves.

Errors and recovery
-------------------

.. list-table::
   :header-rows: 1

   * - event
     - detected by
     - action
     - output
   * - framing error
     - tdm_ingest
     - logs it and drains the stream to the next start-of-PRB beat, which is taken by its
       received number. Missing and broken PRBs are erased. A start-of-job beat ends the
       current job, and a start-of-job beat with a later job's tag completes the jobs
       ahead of it as erased
     - every expected PRB's 144 REs leave, erased where marked
   * - channel buffer parity
     - tdm_qr on read
     - erases the PRB
     - the PRB's REs leave erased
   * - RE buffer parity
     - tdm_ingest on read
     - erases the RE
     - that RE leaves erased
   * - state buffer parity
     - front end on load
     - requests a recompute from the stored channel, which has priority over new PRBs.
       A second hit on the same PRB erases it, and banks already loaded for it are marked
       erased. A header word that neither the RAM nor its copy holds intact erases the PRB,
       which is named from the order of its REs
     - PRB flagged recomputed, or erased
   * - rank deficiency
     - tdm_qr
     - floors the pivot and flags the PRB
     - REs detected, PRB flagged
   * - LLL swap cap or ``T`` overflow
     - tdm_lll
     - stops with the last valid basis and flags the PRB
     - REs detected, PRB flagged
   * - stage watchdog
     - tdm_search
     - keeps the candidates merged so far
     - RE flagged
   * - backlog watermark
     - front end
     - counts the backlog against the air-interface schedule and, above the watermark,
       shifts ``C`` right for the rest of the PRB
     - REs flagged tightened
   * - bad descriptor
     - tdm_ctl
     - rejects the push
     - none
   * - abort
     - tdm_ctl
     - marks every started or in-flight job as ended, and removes from the queue every job
       whose start-of-job beat was taken (every queued job with FLUSH), with an ABORTED
       record each. Each unit drops the work of ended jobs, each stream drops the beats it
       holds, and then discards input until the start of a job it may start
     - every accepted RE leaves once, erased, then an ABORTED record

An abort marks jobs as ended by their sequence numbers. Each unit checks the sequence
number of the work it holds, so no unit needs to know how far the others have got. A
bank is never freed by the abort itself, because only the last token of the PRB that
owns a bank may release it. The RE side of tdm_ingest ends every ended job with exactly
one token that closes it: the job's last accepted RE when it has not left the RE buffer
yet (it also closes its PRB, so the output packet ends with ``tlast``), or otherwise a
marker token that carries no RE and produces no output beat.

Recovery time is measured with the affected job's input complete and the output not
backpressured, and the target is 2,000 cycles. For an abort or a bad descriptor it runs
from the event to the cycle in which the status register reads idle. A framing error or
a parity hit leaves the job running, so for these it is the delay that the event adds to
the idle time, compared with the same stimulus without the event.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - figure
     - budget
     - reason
   * - clock
     - 1.667 ns at the slow corner
     - a 16x16 multiply takes about 1.5 ns, so it gets a register stage of its own, and a
       32-bit add takes about 1.1 ns, so sorting networks do one compare-and-select per
       stage
   * - cycles per RE
     - 6.0 on average, every RE-path unit sustains 5
     - 5 x 144 = 720 cycles per PRB leaves margin for PRB switches
   * - preprocessing
     - 800 cycles per PRB on average
     - tdm_qr and tdm_lll overlap on different PRBs
   * - latency
     - about 650 cycles from the front end to tdm_llr
     - sizes the ``y0`` side FIFO of 256 REs
