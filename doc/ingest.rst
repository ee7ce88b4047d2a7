Ingest unit
===========

``tdm_ingest`` takes the channel and RE streams, checks their framing and keeps each PRB's data
in a parity-protected buffer until the next unit needs it. Each stream first passes a two-entry
input buffer, so ``tready`` comes from a flop and both streams take one beat per cycle. A framing
block per stream applies the rules of the interface document (section "Framing errors") and turns
the beats into commands for its buffer: open a PRB, store a word, close a PRB, drop a broken PRB,
or send a range of PRBs erased.

The channel side starts the oldest queued job when a start-of-job beat carries its tag. It pops
the job from ``job_i`` and pushes it into a FIFO of 8 started jobs. The RE side takes its job from
that FIFO at its own start-of-job beat, so the two streams can be in different jobs. The head of the
FIFO is held in a register of its own, updated on every push and pop, so that the framing decisions
of the RE side read no entry by pointer.

Buffer organisation
-------------------

.. list-table::
   :header-rows: 1

   * - buffer
     - contents
     - data macros
     - parity
   * - channel buffer
     - 8 entries of 33 words of 64 bits, in two banks of 4 entries
     - one ``fakeram_256x64`` per bank (132 of 256 words used)
     - 4 bits per word, one per 16-bit field, 528 bits per bank in flops
   * - RE buffer
     - 192 REs of 256 bits, a circular buffer
     - one ``fakeram7_256x256`` (192 of 256 words used)
     - 8 bits per RE, one per antenna sample pair (I and Q), 1,536 bits in flops
   * - started jobs
     - 8 job records, and a copy of the oldest in its own register
     - flops
     - none
   * - release queue
     - 4 PRB entries of the RE side
     - flops
     - none

The parity arrays sit behind the same RAM wrapper as the data and share its address and enables,
so data and parity are read in the same cycle. They stay below 4,096 bits, so the wrapper keeps
them in flops and no parity macro is needed. Parity is even.

Channel entry ``e`` lies in bank ``e[0]``, which is the parity of its PRB number, at word
``33 * e[2:1] + w`` of that bank. A PRB opens in the lowest free entry of its bank. When the bank
has no free entry, the channel stream waits.

Every PRB record on ``prb_o`` holds a channel entry, whether or not it is erased. An erased record
holds an entry that is never written, so the front end can return every record's ``chan_entry``
on ``chan_free_i`` in the same way. An entry is free again only when ``chan_free_i`` returns it.
An index that is not held is ignored. A release with ``by_name`` set names the PRB by its
``{seq, prb}`` instead of its index, and frees the entry of that name that is held and not
waiting for an ended job. The front end releases every entry by name, so a state header
with a wrong ``chan_entry`` can never free another PRB's entry.

The unit keeps the order in which its entries were taken and gives the oldest live entry on
``chan_oldest`` one cycle after any change of its entry table, where live means held and not
waiting for an ended job. A release on ``chan_free_i`` therefore shows two cycles after its
handshake. The search loader checks the name of every state header against it and takes from
it the channel entry of a recompute. It compares the next header at least nine cycles after its
own release, so the delay is never seen.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``valid``
     - at least one entry is live
   * - ``erased``
     - the entry's PRB record is erased (a filled PRB, or one cut by a break)
   * - ``seq``, ``prb``
     - name of the oldest live entry, as its PRB record carried it
   * - ``entry``
     - index of that entry

Channel read port and arbitration
---------------------------------

Each bank is a one-port RAM. Stream writes are registered and always win their bank. A read
request is granted in any cycle in which its bank is not being written.

.. list-table::
   :header-rows: 1

   * - cycle
     - ``chan_rd`` signals
   * - ``t``
     - ``req``, ``entry`` and ``addr`` are held by the requester. ``gnt`` is high in the same cycle
       when bank ``entry[0]`` has no write in this cycle
   * - ``t + 1``
     - the requester may present the next address
   * - ``t + 2``
     - ``rvalid`` is high with ``rdata`` and ``perr`` of the word granted in cycle ``t``

``perr`` is high when any 16-bit field of the word fails its parity. A read request waits at most 33
cycles. The buffer counts the cycles in which a waiting read loses its bank to a stream write, and
after 33 in a row it takes no stream command for one cycle, so the read is granted in the next. The
channel ``tready`` can drop for that cycle. Two PRBs of one bank are normally separated by a cycle
without a write anyway (the fill of a skipped PRB or a job start), and the hold then costs nothing.
Reads and writes in the other bank do not interact.

RE buffer
---------

Four beats of an RE are gathered and written as one 256-bit word, so the RE buffer needs at most
one write every four cycles. Reads take the other cycles, which allows up to three REs out in four
cycles. A PRB is released to ``re_o`` only after its last beat has passed the framing checks. The
RE buffer holds a whole PRB plus 48 REs, so the stream can fill the next PRB while the last one is
sent. When a PRB breaks, its REs are dropped from the buffer and the PRB leaves as 144 erased REs.

The release queue holds, in stream order, complete PRBs and ranges of erased PRBs. A PRB opens
only when the queue has room for its entry. Tokens go through a four-entry output FIFO, and the
sequencer issues a token only when the FIFO has room for it and for the token in its read stage.
The FIFO holds its head token in a register, so the token on ``re_o`` comes straight from flops.

``inject[0]`` flips bit 0 of the parity of the next channel-buffer write, and ``inject[1]`` that of
the next RE-buffer write. A pulse in the cycle of a write applies to the write after it. An RE
read with a parity error leaves erased, with no samples, and raises ``EV_PARITY_RE``.

Framing details
---------------

The interface document leaves some choices to the design. You can rely on the following:

* A start-of-job beat whose tag the stream may not start never starts a job. Inside a job, the
  PRB that the stream expects is erased at once, whatever number the beat carries, and the
  stream drains to the next ``sop`` and stays in the job. Where a job is expected, the stream
  drains in the same way.
* On the RE stream, a start-of-job beat waits while the started-job FIFO is empty and a job is
  queued, because the channel stream will start one. With no job queued at all, it is discarded.
* A later job, for the RE stream, is one in the started-job FIFO behind its head or one still in
  the job queue. Such a beat ends the current job and erases the jobs ahead of it at once, and the
  tagged job then starts as soon as the channel stream has started it. Waiting inside the current
  job instead could block the channel stream, whose buffers are freed only as the RE stream
  moves on.
* On the channel stream, a start-of-job beat with a later job's tag starts the head job at once,
  keeps the beat, and then erases every PRB of that job as for a job that ends early. Each erased
  record holds a channel entry, which is freed only after the job's REs have passed the search,
  so the job must be started, and its REs allowed in, before its records can fill the channel
  buffer. A job is skipped in this way with any number of PRBs.
* The channel stream holds a start-of-job beat while the queue offers no job during an abort, as
  long as the queue is not empty.
* Every failed check raises ``EV_FRAMING_CH`` or ``EV_FRAMING_RE`` once per beat, with
  ``event_info`` set to the job tag and the PRB number. A beat that fails two checks, for
  example a start-of-job beat inside a PRB, raises one event.
* The framing blocks take no beat and pop no job in the cycle of ``abort``.

Abort
-----

A job counts as started on the channel stream in the cycle in which the channel port takes its
start-of-job beat, or the start-of-job beat of a later queued job that skips it, even when the
beat still waits in the input buffer. Every cycle, the unit matches the start-of-job beats in
the channel input buffer against the queue and registers on ``held_starts`` how many queued
jobs, counted from the head, those beats have started. A beat with the tag of queue entry ``i``
covers entries 0 to ``i``, and the largest count over the held beats is given.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``start.held_starts``
     - out, 5 bits
     - queued jobs started by held channel beats, as counted in the cycle before

The abort write takes effect one cycle before ``abort``. In the cycle of ``abort`` the count
therefore names the jobs that the port had started when the write took effect. tdm_ctl removes
them from the queue in that cycle and writes their ABORTED records, unless the abort flushes the
queue anyway. The queue offers no job in either cycle, which keeps the count valid.

``abort`` ends every job held by the unit. Each input buffer drops the beats that it held when the
write took effect, in the two cycles after ``abort``, while the framing blocks see no beat. A beat
taken in the cycle of the write or later is kept. Each stream then discards beats without an event
until a start-of-job beat of a job that it may start. On the channel stream that is the queue head
or a later queued job, and on the RE stream a job in the started-job FIFO or one still queued, as
outside an abort (see "Framing details"). A later job's tag completes the jobs ahead of it with all
their PRBs erased and logs a framing event. The RE side finishes its work in this order:

1. A PRB that is already being sent on ``re_o`` is completed. Its remaining REs are erased.
2. Complete PRBs in the queue leave as 144 erased tokens each, and the REs accepted of the PRB
   being received leave erased, the last one with ``last_of_prb``. Erased PRB ranges that have
   not started are dropped, because they hold no accepted RE.
3. Every ended job gets exactly one token with ``last_of_job``. It is the job's last accepted RE
   when that is still in the buffer, and otherwise a marker. Jobs in the started-job FIFO get a
   marker each, in order.

A closed bit per sequence number keeps the count at one. It is cleared when the channel side
starts the job and set when a token with ``last_of_job`` leaves the sequencer. The abort work
issues a closing token only for a job whose bit is clear, which covers a job that was closed before
the abort but whose record is not written yet, a PRB range erased behind the job's last data, and a
second abort that arrives while the first one is still being cleaned up.

Every such token has ``erased`` and ``no_state`` set. Tokens that had already left the sequencer
(at most five, in the read stage and the output FIFO) are sent unchanged. The RE stream holds a
start-of-job beat until all markers have been sent.

Channel entries of ended jobs are kept until ``ended[seq]`` of their job clears, and are then
freed by the unit itself. This keeps a PRB that tdm_qr may still be reading intact. The front end
must not return entries of ended jobs on ``chan_free_i``. Records of ended jobs are no longer
sent, except the two at most that were already in the output register of ``prb_o``.

Status
------

``busy`` is high while a job is running on either stream, a channel entry is held, a record or
token is waiting, the RE buffer holds an RE, or the abort work is not finished. ``prb_done`` is
not used by this unit and stays low.

Verification
------------

The testbench drives both streams with cocotbext-axi sources and plays tdm_ctl, tdm_qr and the
front end around the unit. Expected records and tokens come from a Python model of the framing
rules in the interface document. As tdm_ctl does, the testbench closes the queue in the cycle of
the abort write and the next, and takes a second abort write no sooner than four cycles after the
first. At every abort it checks ``held_starts`` against the jobs whose start-of-job beats the
channel port had taken, and removes those jobs from its queue.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``ingest_normal``
     - jobs of 1 to 3 PRBs at the ends of the PRB range with random gaps and ready, the channel
       stream running ahead into later jobs (DR-03)
   * - ``ingest_framing_ch``, ``ingest_framing_re``
     - early and missing ``tlast``, a dropped beat, a repeated and a skipped PRB number, an unknown
       tag on a job's first beat, a start of job in mid-job with the next job's tag, with a later
       job's tag, with an unknown tag and with the current job's tag, a later job's tag on a job's
       first beat, a stray ``sop`` and ``tlast`` on the first beat of a PRB on each stream (DR-06,
       DR-07, and a bad start-of-job beat that must not block the queue)
   * - ``ingest_errors``
     - parity injection into both buffers, reads that meet stream writes on their bank, reads that
       wait while every odd PRB is missing and only one bank is written, abort with
       the streams in different jobs (DR-09), reset in mid-traffic with a beat taken in the first
       cycle after reset
   * - ``ingest_abort``
     - two aborts requested 1 to 40 cycles apart, an abort after a job's closing token has left but
       before its record is written, and an abort while a job's erased last PRB waits behind its
       data, each with exactly one ``last_of_job`` token per started job. A restart after the abort
       on the start of a queued job behind the head, an abort with a later job's start-of-job beat
       held behind a full channel buffer, and one with a start-of-job beat held on the RE stream
   * - ``ingest_oldest``
     - channel entries released out of allocation order and an abort with entries held, with
       ``chan_oldest`` and its erased flag compared in every cycle of every ingest test against the
       entries that the PRB records name
   * - ``ingest_skip``
     - a skipped queued job of 24 PRBs, two skipped jobs of 10 and 24 PRBs on one beat, and an
       abort during the fill of the skipped job, which also ends the later job whose beat started
       the skip, with channel entries returned only after each PRB's REs (H-5)
