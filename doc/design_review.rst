Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and had
only the requirements and the plan. A second reading of the plan and the requirements
followed, and the changed design (job sequence numbers, the ended-job vector, marker
tokens, the new start-of-job rules) was reviewed once more in the same way. Later changes
to the preprocessing, the state buffer and the search stages were reviewed against the
requirements as well. Every finding below was shown with a concrete failing case. The table gives the fix and the test or run
that covers it. Test names are those of ``make test`` unless a make target is named.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - QPSK and 256QAM layers with equal channel norms: the sorted QR puts the 256QAM
       layer first, so its symbol is clipped and weighted as QPSK and packed as layer 0
     - high
     - the permutation is part of every PRB's state, and tdm_llr clips, weights and
       un-permutes by it
     - ``top_mixed``, ``llr``, ``qr``
   * - DR-02
     - the backlog watermark fired on RE-buffer occupancy, so a saturated throughput run
       was tightened everywhere and the model could not tell which RE tripped
     - high
     - backlog counts REs released by the air-interface schedule minus REs started. The
       testbench takes each RE's tightened flag from the output and a bound checker checks
       the rule
     - ``search_fe``, ``top_settings``, ``make throughput``
   * - DR-03
     - the channel stream runs ahead into job B while the RE stream is in job A, and one
       start-of-job event served both streams
     - medium
     - the channel side starts jobs and fills a list of 8 started jobs, from which the RE
       side takes its job at its own start-of-job beat
     - ``ingest_normal``, ``top_back_to_back``
   * - DR-04
     - 17 one-PRB jobs finish while software reads the ring lazily, and the 17th record has
       no slot
     - medium
     - a push reserves a ring slot and is rejected when queued, running and unread jobs
       fill the ring
     - ``ctl``, ``top_queue_ring``
   * - DR-05
     - a PRB count limited to 0 to 272 rejects the 273-PRB job and accepts an empty one,
       and delta in 1/256 steps cannot encode 0.99
     - medium
     - count 1 to 273 with first plus count at most 273, delta in hundredths with the
       Lovasz test scaled by 100
     - ``ctl``, ``top_descriptors``, ``lll_unit``
   * - DR-06
     - a dropped RE beat early in a PRB is found only at ``tlast``, after about 100 REs
       of that PRB have left unflagged
     - high
     - the RE side releases a PRB only after its last beat has passed the checks
     - ``ingest_framing_re``, ``top_framing_re_dropped_beat``
   * - DR-07
     - a missing ``tlast`` made the drain swallow the next PRB and the next job's start,
       and the block hung
     - high
     - a start-of-PRB flag in ``tuser``, drains that end on it, PRBs taken by their
       received number, missing PRBs erased
     - ``ingest_framing_ch``, ``ingest_framing_re``, ``top_framing_*``
   * - DR-08
     - an abort while a PRB's REs are buffered and its state is not written left REs
       that could not be sized, and stale state of later PRBs reached the next job
     - high
     - job parameters travel with every token, and REs of ended jobs leave erased without
       state
     - ``ingest_errors``, ``search_fe``, ``top_abort_recovery``
   * - DR-09
     - an abort with the streams in different jobs left each stream resynchronizing to a
       different job
     - high
     - an abort ends every job started on either stream, and each stream discards input
       until the start of a job it has not started
     - ``ingest_errors``, ``ctl``, ``top_abort_streams_apart``
   * - DR-10
     - a state parity hit on the last PRB needs more than 2,000 cycles from the event,
       because one PRB's own path is longer than that
     - high
     - for framing and parity events the recovery time is the delay added to the idle
       time, compared with the same stimulus without the event
     - ``top_parity_state``, ``top_framing_*``, ``top_abort_recovery``
   * - DR-11
     - 16 stages of about 36 cycles gave a latency far above a global 500-cycle bank
       switch rule, so every PRB switch stalled
     - medium
     - each consumer releases its own bank, and a valid bit per bank holds tokens until it
       is loaded
     - ``search_pipe``, ``search_fe``, ``top_back_to_back``
   * - DR-12
     - the thesis' near-ML ``C`` implies about 42 candidates a stage, above the 40 that
       the 8-per-cycle enumerator takes in 5 cycles
     - medium
     - ``C`` is chosen with ``M = 8`` by the bit-true model, and the stage load at the
       throughput point is reported, a miss included
     - ``make operating-point``, ``search_pipe``
   * - DR-13
     - 64 data bits plus parity fit no 64-bit macro, and one port could not take stream
       writes and QR reads
     - low
     - each memory lists its macro set with parity, and the channel buffer is banked by
       PRB parity
     - ``common_ram_macros``, ``make lint`` (macro build), ``make synth``

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - the channel stream writes a PRB into the bank that tdm_qr is reading, so the
       one-port RAM gets a read and a write in one cycle and a channel word is lost
     - high
     - each bank arbitrates, stream writes win, and a read waits for a free cycle
     - ``ingest_errors``
   * - SR-2
     - an abort freed banks that in-flight tokens still used, and the next job's state
       was then released by an old token
     - high
     - banks are released only by the last token of their PRB. An abort clears every
       bank at once, and tokens of ended jobs pass without a bank
     - ``search_fe``, ``top_abort_held``
   * - SR-3
     - one start-of-job beat with a wrong tag blocked the job queue for good
     - high
     - a start-of-job beat with a later queued job's tag completes the jobs ahead of it
       as erased, and any other stray start-of-job beat is a framing error
     - ``ingest_framing_ch``, ``top_framing_ch_stray_job_start``
   * - SR-4
     - a PRB erased after a second parity hit left its earlier tokens waiting in the
       stages for a bank that never became valid
     - high
     - the loader marks the remaining banks of such a PRB as erased, and tokens that meet
       the mark leave erased
     - ``search_fe``, ``top_parity_twice``
   * - SR-5
     - rejected pushes wrote status records into slots reserved for accepted jobs
     - medium
     - a rejected push writes only the error log and the push-result register
     - ``ctl``
   * - SR-6
     - an abort in mid-PRB left the output packet open, and the next job joined it
     - medium
     - the last accepted RE of a cut PRB closes it, so the output gives ``tlast``
     - ``out``, ``ingest_errors``, ``top_abort_held``

Review of the changed design
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-01
     - an all-erased PRB's tokens passed a consumer before its bank was loaded, so the
       bank was never released and later PRBs used lagging coefficients
     - high
     - every token whose PRB has a state entry waits for its bank, erased or not. Banks
       carry the sequence number and PRB of their contents, and a checker matches them
     - ``search_fe``, ``search_pipe``, ``bank_tag``
   * - CR-02
     - an abort left banks loaded for a PRB that never had a token, and the next job used
       them
     - high
     - an abort clears every bank, the loader's entry and the state buffer
     - ``search_fe``, ``top_abort_recovery``
   * - CR-03
     - after a flush, software popped the records and pushed a job whose sequence number
       was still held by the draining job
     - high
     - a sequence number is live from the push to its record, and a push that would reuse
       a live one is rejected
     - ``ctl``
   * - CR-04
     - a stray start-of-job beat ended the running job and shifted every later job onto
       the previous job's data
     - high
     - a start-of-job beat ends a job only with the tag of a job the stream may start,
       and any other is a framing error
     - ``ingest_framing_ch``, ``ingest_framing_re``, ``top_framing_job_start_mid_job``
   * - CR-05
     - a recompute request deadlocked behind a full state buffer
     - high
     - tdm_qr and tdm_lll drop every PRB without a committed entry, redo the recompute
       first and replay the dropped PRBs in order
     - ``qr``, ``lll_unit``, ``recompute``
   * - CR-06
     - an abort gave a job whose closing token had already left a second one
     - high
     - tdm_ingest closes every started job exactly once
     - ``ingest_abort``
   * - CR-07
     - a job's record was written while work of its sequence number was still held in
       preprocessing, which later looked live again
     - high
     - an abort flushes all preprocessing and every bank in its own cycle, because all of
       that work belongs to ended jobs
     - ``top_abort_recovery``, ``state_buf``
   * - CR-08
     - a state parity hit on a PRB that needs many LLL swaps adds more than 2,000 cycles
     - medium
     - a flush keeps the entry being written, and the PRB in the LLL engine when the buffer
       has room for it and it is done before the recompute result arrives. The figure is
       measured and listed when missed.
     - ``top_parity_state``, ``top_parity_heavy``, ``recompute``, ``recompute_heavy``
   * - CR-09
     - the idle bit could not show recovery while other jobs were queued
     - medium
     - abort and bad-descriptor recovery are measured with no other job queued
     - ``top_abort_recovery``
   * - CR-10
     - skipped PRB numbers put many PRBs into one channel-buffer bank in a row, so a read
       waited without bound
     - medium
     - a waiting read wins its bank after at most 33 stream writes to it
     - ``ingest_errors``
   * - CR-11
     - which REs of an ended job still carry LLRs depended on internal state
     - low
     - an RE of an ended job leaves erased unless its first beat was already valid when
       the abort write is answered
     - ``out``, ``top_abort_held``
   * - CR-12
     - queued jobs with one tag made start-of-job matching ambiguous
     - low
     - tags are unique among queued and running jobs, and a repeated tag is rejected
     - ``ctl``

Review of the recovery and numerics changes
-------------------------------------------

Later work changed the state header parity, the final size reduction, the recovery of a
PRB that needs many LLL swaps, the bank decision of the search stages and the saturation
logic of tdm_qr and tdm_lll. Rows CH-1 to CH-5 give each change with the failing case of
the design before it. The changed design was then reviewed against the requirements, and
rows RV-1 to RV-5 are the faults that this review and a later one found, each shown with its failing case.
A name such as ``search_fe.test_recompute_cap_late`` is one case of a test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CH-1
     - a parity hit on a state header word built the recompute request from the word read
       with the error, so a flip in the PRB fields recomputed the wrong PRB
     - medium
     - tdm_state_buf keeps a flop copy of the 5 header words with a parity bit per word and
       returns the copy with ``repaired`` high. A header that fails in the RAM and in the
       copy is untrusted, sends no request and erases its PRB
     - ``search_fe_header``, ``state_buf.test_header_copy``,
       ``search_fe.test_header_hit_first``
   * - CH-2
     - the reduced basis was size reduced only to 0.55 of the diagonal rather than one
       half, because the reciprocals of the diagonal carry rounding errors over the swaps
     - low
     - tdm_lll and the model correct each pair of the final size reduction once towards
       one half. The checker asks ``2|part| <= R_red[q][q] + 1``, and a PRB that needs a
       second correction is flagged ``residual`` and left out. One rank-deficient 6-layer
       PRB near the pivot floor is known to need it
     - ``lll_unit``, ``model``, ``top_t_overflow``
   * - CH-3
     - a recompute of a PRB that needs many swaps ran at the descriptor's cap of up to 255
       swaps, about 20 engine cycles each, and could exceed the recovery limit (CR-08)
     - medium
     - a recompute is reduced with the swap cap ``min(swap_cap, 16)``
     - ``top_parity_heavy``, ``lll_unit``, ``recompute``
   * - CH-4
     - a search stage read the ended-job vector when a token started and again when it left,
       and the two reads agreed only because an abort also cleared the stage's counts
     - low
     - a stage decides once per token whether it uses its bank and carries the decision
       (``holds_bank``) to the release
     - ``search_pipe``, ``search_stage_order`` (``make formal``)
   * - CH-5
     - the saturations of values that no input can push past their width (the extended
       matrix, the unit column, the diagonal and the projections in tdm_qr, the rotation
       coefficients of tdm_lll and the clamp of the reciprocal square root) could never be
       reached by a test
     - low
     - removed, with the bounds in the numerics document, sections "Saturation bounds",
       "Swap and rotation" and "Reciprocal square root". The tdm_qr checker asserts the
       bounds on ``R`` and ``Qh``
     - ``qr``, ``common_rsqrt``, ``lll_unit``, ``top_full_scale_1_4``,
       ``top_full_scale_5_8``
   * - RV-1
     - a recompute ended by the cap of 16 while ``swap_cap`` is above 16, with consumers
       already loaded from the first entry, mixed old and new state into LLRs that were not
       erased
     - high
     - tdm_lll sets header bit 159 when the recompute cap ended the loop below
       ``swap_cap``. The loader erases the PRB from the failing consumer on when a consumer
       was loaded before the hit, the recomputed entry has the bit set and the first
       entry had it clear
     - ``search_fe.test_recompute_cap_late``, ``search_fe.test_recompute_cap_first``,
       ``top_scoreboard``, ``top_capped_erase``, ``llr.test_recomputed_banks``
   * - RV-2
     - PRBs dropped and replayed behind a recompute were reduced at the descriptor's cap,
       so the recovery could exceed 2,000 cycles
     - medium
     - replayed PRBs carry the recomputed flag (``tuser`` bit 7), are reduced with the cap
       of 16 and are written as new entries. A hit while the entry of the replayed PRB was
       being written still added 2,257 cycles in ``recompute_heavy`` until the flush rule of
       CR-08 kept finished work. With that rule the test passes, at most 1,441 cycles added
     - ``recompute``, ``recompute_heavy``, ``top_replay_delay``
   * - RV-3
     - a fault in header word 1 or 4 in the RAM and in the copy left the erased context
       without a trusted PRB number, sequence number or channel entry, so the PRB's tokens
       could wait until an abort
     - low
     - a second flop copy of the identity fields (``job.seq``, ``prb``, ``chan_entry``) with
       its own parity. Replaced by the naming from the order of the REs (RL-1)
     - ``search_fe_header.test_header_untrusted_identity``
   * - RV-4
     - the recompute table of the preprocessing document gave 339 cycles for an 8-layer
       PRB in tdm_qr, where ``test_cycle_budget`` measures 356
     - low
     - document corrected
     - ``qr``
   * - RV-5
     - the flush rule that keeps finished work (CR-08) was reviewed once more. No fault was
       found, but two faults planted in a copy, a replay taken while a PRB is held and a
       kept engine PRB without a free entry, lost a PRB or hung without failing a test
     - low
     - directed cases of a second flush while PRBs are kept, a recompute result whose job
       has ended, and a flush with three entries taken, with the writer keeping its entry or
       idle and the engine done or not
     - ``recompute_kept``

Review of the release changes
-----------------------------

The release fixed four faults that held it back and removed state that the search did not need.
Rows RL-1 to RL-6 give each change with the failing case of the design before it. The changed
design was then reviewed once more against the requirements and the documents alone, and rows
R-1 to R-12 are its findings. Figures name the test that measured them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RL-1
     - three errors in one state header word (the RAM word, its flop copy and the identity
       copy) left the PRB without a name. Its REs waited for an abort, a fault in the
       channel-entry bits kept the channel entry, so ``STATUS.IDLE`` stayed 0, and two flips
       in the RAM word alone passed parity and gave wrong LLRs
     - high
     - a header word is untrusted when it fails parity in the RAM and in the copy, or passes
       in both and the two differ. Such a PRB is named from the order of its REs (the first
       RE with state at the head of the front end), erased, logged with that name, and its
       channel entry is released by name. The identity copy is gone, and the state buffer
       refuses the commit of an entry whose writes began before an abort
     - ``search_fe_header``, ``state_buf``, ``ingest_normal.test_free_by_name``,
       ``top_header_one_bit``, ``top_header_two_bits``, ``top_header_three_bits``,
       ``top_header_all_bits``
   * - RL-2
     - a state parity hit on the head entry while the state buffer is full and tdm_lll holds
       a heavy PRB waited for the whole recompute of the head PRB. With a recompute of 852
       engine cycles it added 2,024 cycles (``recompute_full``). An abort during a redo write
       could also send a word marked as a redo write after the abort had freed every entry
     - medium
     - a redo entry is written in three passes: the unreduced words while the engine
       reduces, the rotated words during the final size reduction and the rest after the
       result. A redo entry of an ended job is dropped without a word. The PRBs of the engine
       and the writer are still dropped at the flush, because their replays end before the
       state buffer can take them
     - ``recompute_full`` (at most 1,801 cycles), ``top_parity_full_buffer``,
       ``top_parity_full_buffer_late``, ``top_parity_full_buffer_slow``,
       ``top_abort_recompute``, ``top_parity_twice``
   * - RL-3
     - two ill-conditioned 8x8 64QAM channels at 23 dB (condition numbers 135 and 284) lost
       24 to 28 of the 48 bits of 4 REs, against no error in floating point. The QR column
       update removed the projection rounded to the format of ``R``, which left part of every
       earlier unit column in the last one, and the noise on the last component of ``y0``
       rose to 7 to 9 times the channel noise
     - high
     - the update removes the projection with two more fraction bits (s20.14), and the
       floating-point QR takes the pivot floor of the bit-true one (numerics document,
       section "Sorted modified Gram-Schmidt")
     - ``qr``, ``model``, ``top_accuracy_draws``, ``make accuracy``
   * - RL-4
     - the quarter products of the gain mantissa and the distance in the LLR soft output, 20
       by 12 bits, missed the clock by 200.3 ps before layout and by about 100 ps with their
       nets buffered, because the final add of each product is a carry chain as long as the
       product and the operand registers drove many loads
     - medium
     - the distance is saturated to 27 bits ahead of the gain, which changes no LLR because
       27 bits reach the largest clip at the smallest gain. The product is formed from nine 9
       by 8 bit parts with a carry-save sum, and each operand register drives one product.
       The LLR unit is 3 cycles longer
     - ``llr.test_distance_saturation``, ``model`` (gain tests), layout of ``llr_gain``,
       ``make synth``
   * - RL-5
     - the search held state that the job does not need: a copy of the enumerator's parents
       one cycle late (8,480 registers) and 50 bits of job parameters in every token past the
       front end
     - low
     - the parents register is loaded one cycle after the start, and the search pipeline
       keeps the job fields in one table by sequence number, written as a token enters and
       read when a stage starts a token
     - ``search_pipe``, ``search_pipe_small``, ``bank_tag``, ``make formal``,
       ``make throughput``, ``make synth-search-parts``
   * - RL-6
     - synthesis merged the four per-group copies of the QR projection into one register that
       drove all 16 rows of the column pipeline, and the synthesis of ``tdm_qr_column`` alone
       missed the clock by 142 ps on that net
     - low
     - the copies are kept apart in synthesis. The same run then misses by 90 ps inside the
       dot products of a row, which is listed
     - layout of ``qr_column_row``, synthesis of ``tdm_qr_column`` alone
   * - R-1
     - one flip in a state header word in the RAM and two in its copy (or two and one) pass
       as a repaired or good word. With PRB bits flipped, the context is named for another PRB
       and the REs wait for an abort. With channel-entry bits flipped, the PRB is recomputed
       from another PRB's channel and leaves with wrong LLRs
     - high
     - partly fixed. A word whose copy fails is untrusted. A repaired header is named by its
       first RE and erased when that name differs from the copy, and its recompute is
       requested under that name. A recomputed header must name its context, and every
       channel entry is released by name. Two flips of ``chan_entry`` in the copy still
       recomputed from another channel, which H-2 fixed
     - ``search_fe_header_mixed``, ``top_header_mixed``,
       ``search_fe_header.test_header_renamed_after_recompute``, ``state_buf``
   * - R-2
     - no rule for a header that becomes untrusted on a later read, after the entry's context
       exists
     - low
     - the context keeps its name, and the loader erases the PRB from the consumer whose load
       resumes (search document, section "Parity recovery")
     - ``search_fe_header.test_header_untrusted_after_recompute``
   * - R-3
     - flag 7 of an untrusted PRB was stated three ways
     - low
     - set only when a recompute of that entry was requested (interface and search documents)
     - ``search_fe_header``
   * - R-4
     - an abort before an untrusted PRB is named loses its parity event
     - low
     - documented: the entry is abandoned and no event is reported
     - none, documented only
   * - R-5
     - the loader's rules for an entry of an ended job can never act once the state buffer
       refuses such commits
     - low
     - documented. The rules are kept and exercised by the unit testbench
     - ``search_fe``
   * - R-6
     - no rule for a header word that passes in the RAM and fails in its copy
     - low
     - the RAM word is returned with ``perr`` low (preprocessing document, section "State
       buffer")
     - ``state_buf.test_header_copy``
   * - R-7
     - the known issues, row RV-3 and the architecture's error table still described the
       removed identity copy
     - low
     - documents corrected
     - none, documents only
   * - R-8
     - the architecture still described job parameters in every token, and the job table gave
       no order between its write and a stage's read when a later job reuses a sequence number
     - low
     - documents corrected. The table is written when the pipeline takes a token, which
       reaches stage 15 only through a register, so the write comes first
     - ``search_pipe`` (``a_seq_kept``)
   * - R-9
     - the reuse of a sequence number rests on the job's record being written after its last
       token, and a flushed job gets its record at once
     - low
     - none needed: tdm_ingest takes the job of an RE only from its queue of jobs that the
       channel side has started, so a flushed job has no tokens
     - ``top_abort_held``, ``top_queue_ring_abort``
   * - R-10
     - RV-2 gave ``recompute_heavy`` as failing, against the known issues and the
       preprocessing document
     - low
     - RV-2 corrected
     - ``recompute_heavy``
   * - R-11
     - two repairable parity hits on consecutive entries were estimated at 1,900 to 2,400
       cycles added together, and no rule said how such hits are measured
     - medium
     - measured together. A reduced engine PRB behind a kept entry is dropped and replayed,
       so the first redo entry is no longer written after a whole extra entry, and the last
       pass of a redo entry leaves out the unused words. The two hits add 1,853 cycles (2,060
       before), and 2,369 with two long recomputes, missed and listed in the known issues (T-8)
     - ``top_parity_two_entries``, ``top_parity_two_entries_heavy`` (fails)
   * - R-12
     - the documents gave two bits for the injection of the state buffer
     - low
     - ``INJECT`` bit 2 drives bit 0 of the buffer's own ``ctl.inject`` (preprocessing
       document)
     - ``top_parity_state``

Review of the header names
--------------------------

R-1 left two patterns of three or more bit errors in one state header word that still gave a
hang or wrong LLRs, and working on them showed two more. All four come from a header field that
passes its check but is wrong. The name of every header is now checked against the oldest live
channel entry of tdm_ingest, which no state error can change, and a recompute takes its channel
entry from that entry and its job from the REs of the PRB (search document, section "Oldest live
channel entry"). Rows H-1 to H-4 give each pattern. The changed design was then reviewed again
against the requirements, the documents and the RTL, with a probe bound to the loader in 24
top-level tests, and rows H-5 to H-10 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H-1
     - the same two flips of ``job.seq`` or ``prb`` in a header word and in its copy pass as a
       clean header that names another PRB. The PRB's REs waited for a context of their own
       name until the job was aborted
     - high
     - a clean header that does not name the oldest live channel entry is untrusted, so the
       PRB is named by its first RE, erased, logged and released under that name. The check is
       made before any consumer is loaded
     - ``search_fe_header_oldest``, ``top_header_same_flips``, ``top_header_traffic_behind``
   * - H-2
     - one flip of ``chan_entry`` in the RAM word and two in its copy. The copy repairs the
       word, and the recompute read the channel of another PRB (the open part of R-1)
     - high
     - the request carries the oldest live channel entry, and a recompute is requested only
       when that entry has the PRB's name. Otherwise the PRB is erased
     - ``search_fe_header_mixed``, ``top_header_mixed``, ``top_header_traffic_behind``
   * - H-3
     - one flip of a job field in the RAM word and two in its copy (``layers``, ``mods``, ``c``,
       ``tag``). The recompute ran with the copy's job and gave wrong LLRs flagged only as
       recomputed
     - high
     - the request of a repaired header takes the whole job of the RE that named its context.
       The request is registered when the entry is invalidated, so it holds while it waits
     - ``search_fe_header_oldest``, ``top_header_copy_job``
   * - H-4
     - flips that turn ``job.seq`` into that of an ended job, in a clean or a repaired header.
       The loader popped the entry of a live PRB, whose REs then met the next entry, and every
       later PRB of the job was named one entry late
     - medium
     - the rules for an entry of an ended job act only when the header names the oldest live
       channel entry, which never belongs to an ended job in the block. Such a header is
       untrusted instead
     - ``search_fe_header_oldest``
   * - H-5
     - with no bit error, the channel stream skips a queued job of more than 8 PRBs and starts
       a later one. Each erased record of the skipped job held a channel entry, freed only after
       the job's REs had passed, and the job could not start on the RE side before its last
       record. The block hung, and an abort left entries of the skipped job for the next job's
       PRBs to take
     - high
     - the channel stream starts the skipped job at once, keeps the beat and then erases every
       PRB of the job, so its REs can start and an abort ends it (ingest document, section
       "Framing details")
     - ``top_framing_ch_skipped_job``, ``top_framing_ch_skipped_job_abort``, ``ingest_framing_ch``
   * - H-6
     - a PRB erased on the channel side whose header word holds one flip in the RAM and two in the
       copy, one of them on ``flags.erased``. The request took the copy's flags, tdm_qr read a
       channel entry that the erased record never wrote, and the PRB left with LLRs flagged only
       as recomputed
     - high
     - the channel buffer keeps the erased state of every entry and gives it on ``chan_oldest``.
       A PRB whose entry is erased is loaded erased whatever its clean header says, and a
       repaired header of such a PRB is erased without a recompute. The request of any other
       repaired header carries no flag
     - ``search_fe_header_oldest``, ``top_header_erased_copy``, ``ingest_*`` (``a_oldest_erased``)
   * - H-7
     - the loader's rules for an entry of an ended job act only when its header names the oldest
       live channel entry, which never belongs to an ended job in the block, so they cannot act
       there
     - low
     - kept as a defence. The pop of a clean header of an ended job is exercised by the
       front-end unit tests that drive ``ended`` directly, and the rule for a repaired header of
       an ended job by no test. Listed in the known issues
     - ``search_fe.test_ended_job``
   * - H-8
     - the front-end unit benches did not drive ``chan_oldest``, and an unknown value let the
       channel-entry case of ``search_fe_header_mixed`` pass for the wrong reason
     - low
     - the benches drive it from a model of the channel buffer's order, and the front-end checker
       asserts that it is known after reset
     - ``search_fe*``
   * - H-9
     - the order that the rule relies on was checked only by the tests
     - low
     - the ingest checker asserts the allocation order, name and erased state of ``chan_oldest``,
       and the front-end checker asserts that every recompute request carries the oldest live
       channel entry and names it
     - ``ingest_*``, ``search_fe*``, every top-level test
   * - H-10
     - a repaired header is erased when the copy's ``job.seq`` or ``prb`` differs from the name
       of its REs, although the request no longer takes anything from the copy's name
     - low
     - kept, because such a PRB leaves flagged erased and a name that differs shows a copy
       that cannot be relied on
     - ``search_fe_header_mixed``, ``top_header_mixed``

Review of the timing and layout changes
---------------------------------------

The whole-design synthesis at ``81f3333`` missed the clock in six units. The failing paths of tdm_qr,
tdm_llr, tdm_out, tdm_ingest, tdm_search and tdm_lll were traced to their cause and changed, each unit
was synthesized alone before and after the change, and the parts without a layout were laid out. Rows
T-1 to T-12 give each finding, its fix and what was run. The whole design was then synthesized from the
changed RTL at ``ea7ae26`` (implementation document, section "Run at commit ea7ae26"), where the worst
setup slack rose from -326.4 ps to -221.2 ps and tdm_ingest and tdm_out meet the clock. Row T-13 covers
the gate-level cases of the whole design, and rows T-14 and T-15 two faults that the checks of the
changed design found in the coverage runner and the gate bench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - finding
     - severity
     - fix
     - covered by
   * - T-1
     - the order proofs of the search stage ran on ABC's PDR engine, whose time on
       ``search_stage_order_pairs`` varied from 99 s to over 15 minutes between runs of the same
       model on a loaded machine, so ``make formal`` could fail on its time limit alone
     - medium
     - the stage proofs assert the invariants of the context queue and the mark, and both order
       proofs run by induction at depth 8 (``597b81c``, formal document). ``make formal``
       passes 15 of 15 at ``597b81c`` and at ``bd0c991``
     - ``make formal`` (``search_stage_order``, ``search_stage_order_pairs``, 18 s and 25 s)
   * - T-2
     - synthesis built every product of tdm_qr as an array multiplier whose adds form a chain
       of majority cells. The split products of the rows had 30 to 35 levels, and tdm_qr alone
       missed by -210.4 ps at ``8c643d9``
     - high
     - every product of ``rtl/qr`` is formed as a sum and a carry word by a tree of full adders
       with no carry propagation, and the next stage adds them (``334c36e``). No stage was
       added, and every QR value stays bit-exact. tdm_qr alone still misses by -82.2 ps, on
       wide carry-propagating adds and in ``tdm_rsqrt`` (known issues). In the whole design at
       ``ea7ae26`` tdm_qr misses by -178.3 ps, and meets the clock with its nets buffered
     - ``qr``, ``qr_product_*``, ``qr_compress``, ``make synth SYNTH_RUNS=qr``, ``make throughput``
       (5.785 cycles per vector, 664.8 cycles per PRB)
   * - T-3
     - the list head of tdm_qr reached the factor of its loader (-221.3 ps at ``81f3333``),
       through the start and clear of a load and the job table
     - medium
     - the lookahead of the layer scales reads only the registered modulations, and the end of
       the job of every list entry is looked up before the head selects one. No endpoint of the
       load or the list fails in tdm_qr alone at ``334c36e``
     - ``qr``, ``recompute*``, ``top_parity_*``, ``make synth SYNTH_RUNS=qr``
   * - T-4
     - the error rows of tdm_llr missed by -79.3 ps in the unit alone (``ucr_7`` to ``rp_8``).
       Synthesis had merged the copies of a clipped component into one register that drove
       the products of up to eight rows, and each product and sum ended in one carry chain
       over the whole word (28 levels)
     - high
     - each row keeps its own copy of the clipped components, and each ``R`` entry, product and
       sum is split into a lower and an upper part, with the carries joined before the
       saturation (``6e68804``). The regularization sums are split in the same way
       (``458d396``). Latency is unchanged. No error-row path is among the 2,000 worst
       endpoints of tdm_llr alone. tdm_llr alone still misses by -201.5 ps in RTL that did
       not change (known issues). In the whole design at ``ea7ae26`` tdm_llr misses by
       -86.4 ps, and meets the clock with its nets buffered. ``make gate-units`` was not run on
       this RTL
     - ``llr``, ``top_fixed_*``, ``top_full_scale*``, ``top_py3gpp``, ``top_mixed``,
       ``top_back_to_back``, ``make synth SYNTH_RUNS=llr``, ``make pnr-llr_error``,
       ``make pnr-llr_sum``
   * - T-5
     - the byte layout offsets of tdm_llr were selected from ``issue_layers`` in the cycle
       that used them (-40.4 ps in the unit alone)
     - low
     - the offsets are registered per layer, permuted in the next phase and written to the ring
       in the one after (``6497fc9``)
     - ``llr``, ``top_mixed``, ``make synth SYNTH_RUNS=llr``
   * - T-6
     - the job counts of tdm_out were added behind the job-start and first-beat selects, from
       ``cur_first_of_job`` with 59 loads. tdm_out missed by -84.8 ps in the whole design at
       ``81f3333`` and by -26.7 ps alone at ``8c643d9``
     - medium
     - the counts are cleared when a job's first RE is loaded and take each RE after its last
       beat, and the record adds the current RE from the register (``c48fcab``). tdm_out alone
       meets the clock with 325.8 ps, and ``out`` meets every layout goal at ``656eba0``. In the
       whole design at ``ea7ae26`` tdm_out meets the clock with 294.2 ps
     - ``out``, ``make formal PROOFS=out,out_reach``, ``make synth SYNTH_RUNS='out ingest'``,
       ``make pnr-out``, ``make pnr-gate-out``
   * - T-7
     - tdm_ingest matched later jobs by reads at offsets from ``read_ptr``, which drove 69 to 79
       loads (-128.8 ps alone at ``8c643d9``)
     - medium
     - a registered mask of the entries behind the head replaces the reads, and the head reads
       through a register holding ``read_ptr + 1`` (``656eba0``). The new assertions
       ``a_jobs_live`` and ``a_jobs_behind`` caught a planted fault in a copy. tdm_ingest
       alone still misses by -79.2 ps on paths from its inputs through the channel framing and
       the channel buffer (known issues). In the whole design at ``ea7ae26`` tdm_ingest meets
       the clock with 87.1 ps
     - ``ingest_*``, ``make synth SYNTH_RUNS='out ingest'``, ``make pnr-ingest``,
       ``make pnr-gate-ingest``
   * - T-8
     - two consecutive hits whose recomputes are both long exceed the limit, because the
       second request waits for the first redo entry to be committed and read again
     - medium
     - open. It needs a second recompute in flight (preprocessing document, section "Two hits
       on consecutive entries"). The changed LLL files are in the whole-design synthesis at
       ``ea7ae26``, and the layout instances of tdm_lll do not hold them
     - ``top_parity_two_entries_heavy`` (fails)
   * - T-9
     - the parts of the large units without a multiplier had no layout, so their timing was
       known only from synthesis
     - medium
     - the adder trees and the load of tdm_qr, the slot control of the front-end rotation, the
       LLR metrics, the soft output, the LLR bank and the sort, merges and result gathering of
       a search stage are laid out, some with stand-ins for their lanes and at reduced size
       (implementation document, section "Layout"). The tops of the large units,
       ``tdm_qr_list``, ``tdm_lll_core`` around its lanes, ``tdm_lll_writer``, the y0 ring and
       the front end, loader, backlog, buffers and stage control of tdm_search still have
       none, and the unregistered outputs of ``qr_load`` are not timed with the logic after
       them
     - ``make pnr-<unit>`` and ``make pnr-report`` for each instance, every goal met
   * - T-10
     - ``search_gather`` missed hold by -87.2 ps at WC, because hold repair stopped at its cap of
       20 % of the cells. Its 4,233 inputs are timed with a minimum input delay of 33 ps
       against a clock latency of about 180 ps
     - low
     - the cap is raised to 100 % for that instance alone (``46993a5``), which adds 14,856 hold
       buffers. Inside ``tdm_search_stage`` the inputs come from registers on the same clock
       tree. A lower cap was not run
     - ``make pnr-search_gather`` (hold 75.7 ps at WC and 23.6 ps at BC), ``make pnr-rsqrt``
       with the default cap, which gave its documented figures
   * - T-11
     - synthesis merged the diagonal of the child enumerator of every search stage from 8 copies
       into one register of 18 bits that drove the products of all lanes, and the reciprocal
       mantissa drove the centre products of both lanes. tdm_search missed by -299.8 ps at
       ``8c643d9`` (``rcp`` to ``centre_high`` -250.4 ps, ``diag_1`` to ``rx_low`` -189.0 ps)
     - medium
     - one kept copy of the diagonal and of the mantissa per lane (``138954e``, ``7b8a310``). No
       path of ``diag_1`` is among the 2,017 worst endpoints, and tdm_search misses by -283.4 ps
       in the centre products. Per-lane copies of the centre shift (``a3c626c``) lengthened the
       shift path in the whole unit to -178.7 ps and were taken back (``ad999c1``). In the whole
       design at ``ea7ae26`` tdm_search misses by -221.2 ps, in the same centre products.
       ``search_fe*`` was not run, because no front-end file changed
     - ``search_pipe``, ``search_pipe_small``, ``search_pipe_small_macros``, ``top_fixed_*``,
       ``make synth-search-parts``, ``make pnr-search_expand``, ``make pnr-search_centre``
   * - T-12
     - the coefficients and the column and row operands of the LLL lanes each drove several
       products (tdm_lll -152.2 ps alone at ``8c643d9``, from ``gc`` to ``rp_high`` in the
       rotation lanes)
     - medium
     - two copies of ``mu`` for each of the W, T and T^-1 products and of ``col_w``, ``col_t`` and
       ``row_ti`` in the size-reduction lane (``22280df``), and one copy of ``ga_re``, ``ga_im``
       and ``gc`` per row operand in the rotation lane (``9537bb6``). tdm_lll misses by
       -135.7 ps alone, from a sign bit with 29 loads inside one product, which a copy cannot
       reduce. In the whole design at ``ea7ae26`` tdm_lll misses by -205.7 ps, in the rotation
       lanes
     - ``lll_unit``, ``recompute*``, ``top_lll_*``, ``top_swap_cap``, ``top_t_overflow``,
       ``make synth SYNTH_RUNS=lll``, ``make pnr-lll_sr_lane``, ``make pnr-lll_rot_lane``,
       ``make pnr-lll_sr``, ``make pnr-lll_rot``
   * - T-13
     - the whole-design netlist ran only clean cases, so a skipped job, an abort and framing
       errors were never exercised at gate level
     - medium
     - three error cases (``skip``, ``abort``, ``framing``) written from the model, driven only
       through the ports, each shown to fail on a copy of the RTL with a fault in its path. All
       five cases pass on the netlist of the RTL of ``8c643d9`` and on that of ``ea7ae26``. A
       recompute after a state parity hit, a repaired header, a flush and the loader rule for a
       repaired PRB of an erased channel entry are still not exercised at gate level, and
       ``make gate-top`` was not run
     - ``top_gate_bench``, ``make gate-top-sv`` (``GATE_TOP_CASE`` ``skip``, ``abort``,
       ``framing``, ``layers`` and the default), ``make gate-top-reset``
   * - T-14
     - after the carry-save products of tdm_qr, the coverage build of the models that hold tdm_qr
       has files of about 15 MB of C++ that each take GCC about 7 GB, and ``make coverage`` ran
       the machine out of memory, so the compiler was killed and the check failed
     - high
     - the coverage runner compiles a file of more than 4 MB only in one of the slots that the
       free memory allows (coverage document, section "Running it"). The change detection of the
       product trees, which makes these files large, stays. Keeping each tree level in a variable
       of its own removed it, but gave straight-line code that took GCC over 10 GB a file, so
       that change was not kept
     - ``make coverage``
   * - T-15
     - the gate bench planted its fault of a skipped job in the lines of the channel framing
       that the start of the head job had before its two branches were merged, so the planted
       fault no longer applied and ``top_gate_bench`` failed
     - low
     - the fault is planted in the merged branch, for a later job's tag only
     - ``top_gate_bench`` (``test_rtl_fault_fails[skip]``)

Review of the abort by port transfers
-------------------------------------

An abort now ends every job whose start-of-job beat the channel port took before the cycle in
which the ``CONTROL`` write takes effect (interface document, sections "Jobs" and "Abort"). In that
cycle tdm_ingest counts the queue entries that its held start-of-job beats cover, tdm_ctl removes
that many jobs from the head of its queue with ABORTED records, and both input buffers drop what
they hold. The change was reviewed against the requirements and the interface, architecture and
ingest documents alone. The cases worked through were a held start-of-job beat of the head and of
a later job, two held beats, a skip in progress, a full started-job list, a full queue, a full
status ring, aborts with and without ``FLUSH``, a second abort during the clean-up of the first, an
abort in the cycle of a pop and of a completion record, and the restart of both streams. A push or
a ``REC_POP`` cannot meet an abort, because all three are writes. The budgets hold. At most three
start-of-job beats are held on the channel stream, the count runs from 0 to 16, and at most 16
records are written in the abort cycle, for which the ring reservation always has room. The
removed jobs hold no work, so the recovery time does not change. Rows AP-1 to AP-7 are the faults
shown, each with the fix that was made and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AP-1
     - the units see the abort one cycle after the write takes effect, and the queue is no longer
       closed in the abort cycle. With the queue ``[A, B]`` and the start-of-job beat of A held at
       the start of that cycle, the count is 1, and the channel framing, which does not see the
       abort yet, takes the beat and pops A in the same cycle. If both act, B is removed with an
       ABORTED record although it was not started. If only the removal acts, A is also in the
       started-job list and gets a second record, for which the ring has no slot. At the end of a
       skip (queue ``[B, C, D]``, beat of C kept) the pop of B and a count of 2 remove D. When the
       buffers drop one cycle late, a start-of-job beat taken in the abort cycle is lost, and its
       job does not start
     - high
     - tdm_ingest registers, in the cycle in which the write takes effect, how many queue
       entries the start-of-job beats held on the channel stream cover, and tdm_ctl removes that
       many jobs in the cycle after it. The queue offers no job in either cycle, so the count and
       the removal see one queue. Each input buffer drops, from the cycle after the abort, the
       beats that it held at the end of the cycle in which the write took effect, and keeps a beat
       taken in that cycle
     - ``ingest_abort``, ``ctl``, ``top_restart_taken_start``, ``top_restart_abort_sweep`` and
       ``top_restart_abort_sweep_skip`` (the write from 4 cycles before to 4 cycles after the
       transfer of the start-of-job beat)
   * - AP-2
     - the count takes the beats of both input buffers. With the queue ``[A, B]``, the RE port
       takes the start-of-job beat of A before the channel port has taken that of A, and the RE
       framing waits on it because its list is empty. An abort without ``FLUSH`` removes A with a
       zero-count ABORTED record. Under the interface document A was not started and stays queued,
       so the upstream sends its start-of-job beats, which the block then discards as a tag that
       is not queued
     - high
     - only the beats held on the channel stream are counted. The beats held on the RE stream are
       dropped without being counted
     - ``ingest_abort``, ``top_restart_re_start_resent``
   * - AP-3
     - only the two-entry buffers drop their beats. The RE framing that waits on the start-of-job
       beat of A (AP-2) keeps it through the abort, and A starts on the RE stream with it once the
       channel stream has started A. The upstream sends the beat again, as the interface document
       requires, so the first PRB of A on the RE stream breaks and is erased, and the first job
       after the abort is not bit-exact. The beat of C kept during a skip (A in the started-job
       list, queue ``[B, C]``) is not one that the framing block is stalled on. If it is not
       counted, B and C stay queued, the upstream sends D next, and B and C complete with every
       PRB erased and a framing event instead of zero-count ABORTED records
     - high
     - the framing blocks read their beat from the output register of the input buffer, and the
       kept beat of a skip is that register, so the two entries of each input buffer are every
       place that holds a beat. Both are dropped, and those of the channel stream are counted
     - ``ingest_abort``, ``top_restart_held_skip``, ``top_restart_abort_sweep_skip``
   * - AP-4
     - a start-of-job beat can be taken before its job is pushed. While A runs and the channel
       buffer is full, the channel port takes the start-of-job beat of B, which waits for a free
       channel entry. B is then pushed, and an abort follows while the beat is still held. Under
       the section "Jobs" B was not started, because it was not queued when the port took the
       beat, so it stays queued. Under the restart rule of the section "Abort" the beat was taken
       before the write, so the upstream does not send it again. The plan removes B. A stray beat
       with the tag of a running job behaves in the same way when a new push takes that tag before
       the beat is handled
     - medium
     - the interface document asks you to send a job's start-of-job beat only after the B
       response of its push, and states that a beat taken earlier is judged when the block acts
       on it, which is not defined
     - none, because the outcome is not defined
   * - AP-5
     - the interface document lets the RE stream start only jobs in its list, and after an abort
       only jobs that the channel stream has started since. The ingest document, section "Framing
       details", also takes a job still in the queue as a later job. After an abort with the queue
       ``[B, C]`` the RE port takes the start-of-job beat of C and waits, and the channel stream
       then starts B. The ingest document ends B on the RE stream with its PRBs erased and starts C
       once the channel stream has started it. The interface document discards the beat and the
       data of C, and the RE stream waits for the data of B, which the upstream does not send, so
       the block holds B until the next abort
     - medium
     - the interface document now gives the rule of the ingest document, in normal operation
       and after an abort: the RE stream takes a later job that is still queued and waits until
       the channel stream has started it
     - ``top_restart_later_job``, ``top_restart_re_queued_later``
   * - AP-6
     - a start-of-job beat that skips queued jobs, or that ends a running job before its last PRB,
       raises one framing event. When such a beat is held at the abort (queue ``[A, B, C]``, beat
       of C in the channel buffer), it starts A to C under the section "Jobs" and is discarded
       under the section "Abort", and neither says whether its event is raised. ``EVENT_COUNT[0]``
       and the error log then differ by one between two readings
     - low
     - a beat dropped at the abort raises no event, and the interface document says so. A skip
       that the block had begun before the abort keeps the event that it raised
     - ``top_restart_taken_start``, ``top_restart_abort_sweep_skip``
   * - AP-7
     - the other documents keep the old rules. The ingest document, section "Abort", discards
       beats until the start-of-job beat of the queue head, so after an abort with the queue
       ``[B, C]`` a start-of-job beat of C is discarded, where the interface document starts B,
       erases it and starts C. The same document times the framing blocks by ``abort``, one cycle
       after the write takes effect. The error table of the architecture document gives ABORTED
       records to flushed jobs only. The section "Descriptor and push" of the interface document
       gives ``SEQ_BUSY`` after a flush only, but it also follows an abort without flush that
       removes a started job, whose record you can read and remove while an ended job still waits
       for its record
     - low
     - the ingest document, the error table of the architecture document and the section
       "Descriptor and push" of the interface document now state the rule of the interface
       document
     - ``ingest_abort``, ``top_restart_later_job``
