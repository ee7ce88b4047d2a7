Test plan
=========

The top-level testbench drives ``tdm_top`` through its flat ports and checks every output
beat against the bit-true reference model. It is a cocotb testbench in ``dv/top`` and runs on
the simulator with the bound checkers of ``rtl/tdm_sim.f``. The units that are hardest to
reach from the top level have testbenches of their own, listed in "Unit tests" below, and
the model has its own tests.

Testbench
---------

The environment (``dv/top/tdm_top_env.py``) contains the following parts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - part
     - behaviour
   * - register layer
     - ``dv/top/tdm_regs.py`` reads every address, field and code from ``include/tdm_regs.h``, so
       the header is the only copy of the register map in the testbench.
   * - register port
     - a cocotbext-axi ``AxiLiteMaster``. Every response must be OKAY.
   * - job driver
     - writes ``DESC0`` to ``DESC3`` and ``PUSH``, checks ``PUSH_RESULT`` (reason, sequence
       number, tag and push count), then queues the channel and RE beats of every PRB, built by
       the model's beat builders, on two ``AxiStreamSource`` instances with random pause patterns.
   * - monitor
     - an ``AxiStreamSink`` with random backpressure. Each packet (one PRB, or the part of a PRB
       that an abort left) is split into REs at ``tuser`` bit 0.
   * - scoreboard
     - takes the expected REs of every job in order and checks each RE once: every LLR byte, the
       zero bytes past the LLRs, ``tkeep``, every defined ``tuser`` bit on every beat and
       ``tlast`` on the last RE of every PRB. It then checks every completion record field.
   * - progress watchdog
     - fails the test when no stream moves for 30,000 cycles while work is expected, and then
       reports ``STATUS``, the event counters and the performance counters.
   * - cycle budget
     - ``limit_cycles`` fails a test that runs past a fixed number of cycles, set per test.

The expected LLRs come from ``tdm_model.bittrue``. The tightened flag (``tuser`` bit 2)
depends on timing, so the scoreboard takes it from the output and has the model detect that
RE with the tightened expansion constant. In the same way, it takes the recomputed flag of
each PRB (``tuser`` bit 7) from the output, and the model reduces a recomputed PRB with the
recompute swap cap of 16. The flag must be set on the PRB that the test hit. A recompute
also drops and replays the PRBs that are still in preprocessing, so the flag may be set on
at most 4 PRBs after the hit one, in the same job or in later jobs, and never on any other
PRB. When a recompute of a PRB is ended by the recompute cap while the descriptor's
``swap_cap`` is above 16, the PRB may also leave erased, because only the timing of the
loads decides whether a consumer already holds the old entry. The scoreboard then takes the
erased flag (``tuser`` bit 8) from the PRB's first RE, and every RE of that PRB must leave
erased with the recomputed and erased flags. Both flags must be the same on every RE of a
PRB. Every other flag is checked exactly. Unused channel columns and the modulation codes
of unused layers carry random values, which the block must ignore.

The test ``top_scoreboard`` runs these rules without the simulator. It feeds the
scoreboard with output REs built by the job model, including a PRB that is recomputed,
capped and erased together, and checks that outputs breaking a rule are rejected (an erase
of an uncapped recompute, an erase of part of a PRB, a recomputed flag before the hit PRB or
missing on it, flags that change within a PRB).

An aborted job is checked in the same way, except that an RE may leave erased with the
aborted flag. The REs that leave must be a prefix of the job in order, and the PRB flags and
the last-of-job flag of an aborted RE are not checked. The record must then report the REs
that left. The tests ``top_ports_abort_prb_flags`` and ``top_ports_abort_flags_sweep`` check the
PRB flags of aborted REs.

Running the tests
-----------------

The tests are registered in ``dv/top/tests.toml``. You run them with
``make test TESTS='top_*'``. Most take under two minutes, ``top_ports_abort_flags_sweep`` and
``top_ports_event_collision`` about three and a half, and the whole set runs in a few minutes on
8 cores. Every test uses a fixed seed and logs each job, each record and its
figures as it runs.

The throughput target runs outside CI, because a full carrier takes 20 to 40 minutes of
simulation:

.. code-block:: sh

   python3 dv/top/throughput.py            # full 273-PRB job
   python3 dv/top/throughput.py --prbs 6   # short check of the script

It prints the cycles per vector, the busy cycles per PRB of tdm_qr and tdm_lll from the
performance counters, and the count of tightened REs, and fails when a target is missed.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 45 25 10

   * - test
     - what it covers
     - cover points
     - findings
   * - ``top_fixed_1_2``, ``top_fixed_3_4``, ``top_fixed_5_6``, ``top_fixed_7_8``
     - LLL off and fixed expansion, every layer count with every modulation on all layers, one
       or two PRBs each, random M, C, scale and PRB range
     - 1 to 8 layers x 4 modulations, input gaps, output backpressure, 1 to 4 output beats per RE
     - DR-11
   * - ``top_mixed``
     - QPSK and 256QAM layers with orthonormal columns of one norm, so that sorting swaps them,
       then random mixes on 3, 5 and 8 layers
     - sorted order differs from layer order
     - DR-01
   * - ``top_py3gpp``
     - one layer on antenna 0 at 30 dB, symbols mapped by py3gpp, every LLR sign compared with
       the py3gpp demodulator (QPSK and 16QAM) or with the nearest point of the py3gpp
       constellation (64QAM and 256QAM)
     - 4 modulations, byte order of the bits
     -
   * - ``top_lll_8x8``
     - LLL and adaptive expansion at 8x8 64QAM 23 dB with the model's operating C, M = 8 and
       M = 1
     - LLL swaps, adaptive child counts
     -
   * - ``top_lll_points``
     - 4x4 16QAM 21 dB, 4x4 QPSK 16 dB and 8x8 16QAM 18 dB
     - M = 1, 4 and 8
     -
   * - ``top_lll_random``
     - random jobs with LLL and adaptive expansion, swap caps drawn from 1, 3 and 255,
       heavy gaps and backpressure
     - swap caps 1 and 255
     -
   * - ``top_back_to_back``
     - four jobs with different parameters pushed and streamed at once, RE stream slowed
     - channel stream in a later job than the RE stream
     - DR-03, DR-11
   * - ``top_queue_ring``
     - 16 queued jobs and a rejected 17th push, 16 unread records and a rejected push, then the
       records read and a new job run
     - ``QUEUE_FULL``, ``RING_FULL``
     - DR-04
   * - ``top_descriptors``
     - every descriptor check once, two that fail together, the log entry and counter of every
       rejection, the 273-PRB job accepted, its tag refused for a second push, the job flushed,
       PRB 272 run
     - rejection codes 3 to 9 and 11, flush record with zero counts
     - DR-05
   * - ``top_reset``
     - reset while REs leave and right after a push, read and write in the first cycle after
       reset, ports closed during reset, reset values, the next job bit-exact
     - reset during output, during input
     -
   * - ``top_rank_def``
     - duplicate channel columns (4 layers) and a dead antenna (8 layers) with the smallest
       noise variance
     - ``RANK_DEF`` flag and count
     -
   * - ``top_full_scale``
     - full-scale channels and samples at 8 layers with LLL off and noise variance 0, at
       8 layers with LLL on and noise variance 1, and at 3 layers with LLL on and noise
       variance 0, with ``llr_scale`` 255 and M = 8
     - full-scale inputs through every unit
     -
   * - ``top_full_scale_1_4``, ``top_full_scale_5_8``
     - full-scale channels and samples, half of the REs matched in sign to a channel column,
       every modulation on 1 to 8 layers, noise variance 0 (1 for 256QAM), ``llr_scale``
       255, LLL and adaptive expansion alternating. The model counts the values that it
       saturates, and the test fails unless preprocessing, search and LLRs each saturate
     - saturation in tdm_qr, the search stages and the LLR clip
     -
   * - ``top_swap_cap``
     - 8x8 64QAM with delta 0.99 and swap caps 0 to 3. The ``LLL_CAP`` count must equal
       the PRBs that the model caps
     - ``capped`` flag and ``LLL_CAP`` count, swap caps 0, 1 and 3
     -
   * - ``top_t_overflow``
     - 3 layers whose second column is 300 times the first. PRB 0 overflows ``T`` in a
       size reduction and PRB 1 in the one-half correction, then a clean job
     - ``capped`` flag from an overflow, ``LLL_OVERFLOW`` count, correction overflow
     - CH-2
   * - ``top_abort_held``
     - abort with and without flush while the output is held, then the next job
     - erased REs with the aborted flag, cut PRB, flushed record ahead of the running one
     - DR-08
   * - ``top_settings``
     - watchdog limit 1, LLR clip 40, and a backlog watermark of 0 that tightens every RE
     - ``WATCHDOG`` and ``TIGHTENED`` events, ``c_eff``
     - DR-02
   * - ``top_framing_ch_missing_tlast``, ``top_framing_ch_early_tlast``,
       ``top_framing_ch_dropped_beat``, ``top_framing_ch_skipped_prb``,
       ``top_framing_re_missing_tlast``, ``top_framing_re_early_tlast``,
       ``top_framing_re_dropped_beat``, ``top_framing_re_skipped_prb``
     - missing tlast, early tlast, a dropped beat and a skipped PRB on each stream, each against
       a clean run of the same data
     - erased PRB, framing events, recovery figure
     - DR-06, DR-07, DR-10
   * - ``top_framing_ch_stray_job_start``, ``top_framing_re_stray_job_start``
     - a start-of-job beat with a tag that no job has, on PRB 1 of a job
     - erased PRB, one framing event
     - DR-07
   * - ``top_framing_wrong_prb``
     - PRB 1 labelled as PRB 3 on each stream, followed by PRBs 2 and 3
     - PRBs erased as missing, late PRBs discarded
     - DR-07
   * - ``top_framing_job_start_mid_job``
     - the channel stream of a job cut after PRB 1 by the start of the next job, while the RE
       stream of the first job is complete
     - channel-erased PRBs at the end of a job
     - DR-03, DR-07
   * - ``top_parity_channel``, ``top_parity_re``, ``top_parity_state``
     - one parity hit through ``INJECT`` in each buffer, against a clean run of the same data
     - erased PRB, erased RE, recomputed PRB, recovery figure
     - DR-10
   * - ``top_parity_twice``
     - a second state-buffer hit on the recomputed PRB
     - recomputed and erased PRB
     -
   * - ``top_parity_heavy``
     - a state-buffer hit on the header of an 8x8 64QAM PRB that takes 67 swaps at delta
       0.99 and cap 255, against a clean run of the same data, then a job with pauses and
       backpressure. The hit PRB must not be erased, and ``LLL_CAP`` must count every PRB
       that left capped, the replayed PRB 1 (26 swaps) included
     - recompute swap cap, ``LLL_CAP`` from the recompute, recovery figure
     - CR-08, CH-3
   * - ``top_replay_delay``
     - the same two PRBs in reverse order, with a state-buffer hit on the header of PRB 0
       while tdm_lll reduces the 67-swap PRB 1. Both PRBs must carry the recomputed flag,
       PRB 1 reduced with the recompute cap, and the error log must name PRB 0. The added
       idle time against a clean run is the recovery figure. Then a job with pauses and
       backpressure
     - replay behind a recompute, recomputed flag of a replayed PRB, recovery figure
     - RV-2
   * - ``top_capped_erase``
     - the 67-swap PRB as PRB 0, with the state buffer armed 100 and 180 cycles before its
       entry commits in a clean run, so that a word read after the front end load is hit.
       The PRB must leave erased in at least one of the two runs, then the same data clean
       and a further job
     - recomputed, capped and erased PRB, recovery figure
     - RV-1
   * - ``top_abort_recompute``
     - an abort after tdm_qr has redone the hit PRB and before tdm_lll has finished it,
       then the same data clean and a further job
     - abort during a recompute, recovery figure
     -
   * - ``top_queue_ring_abort``
     - 16 queued jobs (queue and ring full, ``QUEUE_FULL``), the first job started
       (``RING_FULL``), an abort with flush, ``RING_FULL`` with 16 unread records, the
       records read and a new job run
     - queue and ring full with an abort, 15 flushed records ahead of the running one
     -
   * - ``top_abort_recovery``
     - abort before the first RE, in mid-PRB and with the input complete, and a rejected push,
       each timed to ``STATUS.IDLE``
     - recovery figures for abort and bad descriptor
     - DR-08, DR-10
   * - ``top_abort_streams_apart``
     - abort with and without flush while the channel stream is in the second of two started
       jobs and the RE stream in the first, a third job queued behind them
     - marker-only job, flushed record first, queued job run after the abort
     - DR-09
   * - ``top_restart_later_job``
     - jobs A, B and C queued, an abort without flush in A, then only C sent on both streams
       from its start-of-job beat. B must complete with every PRB erased, C must leave
       bit-exact, then a clean job
     - restart on a later queued job after an abort, skip events on both streams
     - AP-5, AP-7
   * - ``top_restart_taken_start``, ``top_restart_taken_start_next``
     - the channel port takes the start-of-job beat of B while the channel buffer is full,
       and an abort without flush follows 122 cycles later. A and B must get ABORTED records
       (B with zero counts), matched by tag, with no framing event, and the block must be idle
       within 2,000 cycles. In the second test C is sent right after the abort and must leave
       bit-exact
     - a started job removed from the queue, held beats dropped without an event
     - AP-1, AP-3, AP-6
   * - ``top_restart_held_skip``
     - A cut after its first PRB by the start-of-job beat of C, which skips B while the channel
       port is held, then an abort without flush. A, B and C must all get ABORTED records and
       the block must be idle within 2,000 cycles
     - the kept beat of a skip counted at the abort
     - AP-3
   * - ``top_restart_abort_sweep``, ``top_restart_abort_sweep_skip``
     - the abort write taking effect at every offset from 4 cycles before to 4 cycles after the
       transfer of the start-of-job beat of B, and of a beat of C that skips B. The model decides
       from the transfer cycles which jobs the abort ends. Records by tag, events, idle within
       2,000 cycles when no job stays queued, and a restart on each job still queued, bit-exact
     - an abort that meets the take of a job from the queue
     - AP-1, AP-3, AP-6
   * - ``top_restart_re_queued_later``
     - after an abort with B and C queued, the RE port takes the start-of-job beat of C before
       the channel stream starts it, then the channel stream sends C, which skips B. B must leave
       with every PRB erased, C bit-exact, with one framing event on each stream
     - RE stream waiting for a later queued job
     - AP-5
   * - ``top_restart_re_start_resent``
     - the RE port takes the start-of-job beat of B before the channel stream has started B,
       then an abort. B stays queued, its RE start-of-job beat is sent again, and B must leave
       bit-exact with no framing event
     - RE-stream beats dropped at the abort and not counted
     - AP-2
   * - ``top_restart_sop_tlast_ch``, ``top_restart_sop_tlast_re``
     - ``tlast`` high on the first beat of the middle PRB of a 3-PRB job, then on the first
       beat of a job, on each stream. One framing event with its log entry, the PRB erased as
       the model erases it, then a clean job
     - tlast check of a first beat
     -
   * - ``top_ports_watchdog_log``
     - 16 single-PRB jobs one at a time over 1 to 8 layers with ``WATCHDOG`` 1 and the log
       drained while each runs. Every ``WATCHDOG`` entry must name the job's tag and PRB, and
       entries must come exactly when REs leave flagged watchdog
     - watchdog log names
     -
   * - ``top_ports_abort_prb_flags``
     - a capped PRB and a rank-deficient PRB, each cut by an abort without flush after 40 REs.
       ``tuser`` bits 5 to 8 must be the same on every RE of each PRB that leaves, the erased
       ones included, and equal the model's flags
     - PRB flags of aborted REs
     -
   * - ``top_ports_abort_flags_sweep``
     - a 4-PRB job of rank-deficient and capped PRBs in turn, with no input gaps and no
       backpressure, aborted without flush once each of 136 to 151 of its REs has left, then in
       every cycle around the first abort that finds the third PRB started in the search, which
       is found by bisection. Bits 5 to 8 must be the same on every RE of each PRB that leaves,
       equal the model's flags on a PRB cut inside, and be the model's flags or zero on a PRB
       that left wholly aborted. After each abort the block must be idle, and a clean job on the
       cut PRB's number must be bit-exact
     - an abort at each RE around the end of a PRB, an abort in the cycles in which the search
       starts a PRB
     -
   * - ``top_ports_event_collision``
     - 12 groups of two jobs sent back to back with ``WATCHDOG`` 1, ``RE_INTERVAL`` 256 and
       ``WATERMARK`` 4, so that every PRB is tightened. PRBs whose last 40 REs are noisy and cut
       alternate with clean PRBs that are never cut, and the log is drained while they run.
       Every ``WATCHDOG`` entry must come from tdm_search and name a PRB with REs flagged
       watchdog, every ``TIGHTENED`` entry a tightened PRB, and no entry may hold both. Each
       tightened PRB must have one ``TIGHTENED`` report and the first PRB with cuts a
       ``WATCHDOG`` entry, and the counters must equal the entries by class when the log did not
       overflow. From the ``IDLE`` interrupt on, the log and the counters must stay still for
       300 cycles, and no later entry may name a job that went idle
     - a watchdog report held behind a tightened report
     -
   * - ``top_ports_llr_clip_change``
     - ``LLR_CLIP`` halved during a job at three points. No bound assertion may fire, REs that
       left before the write must use the old clip, REs that entered after it the new one, and
       each byte of an RE in flight either, then a clean job
     - a setting changed during a job
     -
   * - ``top_ports_reset_between_edges``
     - ``rst_n`` pulled low between two clock edges while ``irq`` is high and the output is
       stalled on a beat with ``tlast``. Every ready and valid output, ``irq`` and ``tlast``
       must be low in that cycle, then the access in the first cycle after reset and a clean
       job
     - reset between edges
     -
   * - ``top_random_init``
     - ``top_fixed_1_2`` started from random register and memory values through the
       simulator's two-state mode
     - reset from an unknown state
     -
   * - ``top_scoreboard``
     - the scoreboard rules for the recomputed and erased flags, run on output REs of the
       job model without the simulator, with outputs that break a rule rejected
     - recomputed, capped and erased PRB
     - RV-1, RV-2
   * - ``top_gate_short``, ``top_gate_layers``
     - the two cases that the whole-design netlist runs, here on the RTL build: 3 PRBs of 7 mixed
       layers with LLL and adaptive expansion, and jobs of 2, 5 and 8 layers, with gaps and
       backpressure, every LLR against the model
     - the netlist's top-level test
     -
   * - ``top_gate_bench``
     - the plain testbench of ``make gate-top-sv`` on the RTL build with all five cases written by
       the model, which must pass, and with a flipped LLR bit, an unparsed line, a missing file and
       a short cycle watchdog, each of which must fail with its own message. Each error case also
       runs on a copy of the RTL with a fault planted in its path (a skipped job erased as 8 PRBs,
       aborted REs that keep their LLRs, a channel PRB closed without ``tlast``), and each must fail
     - the plain testbench of the netlist test and its skip, abort and framing cases
     - T-13
   * - ``top_accuracy_draws``
     - the two ill-conditioned 8x8 64QAM draws of the directed case
       ``dv/tests/cases/accuracy_8x8_64qam_23db.json`` as one 2-PRB job, each draw's 16 REs
       repeated to fill the PRB, with no RE tightened. Every RE is checked bit-exact, and the
       hard decisions of each draw's 16 REs must equal those of the floating-point detector
     - ill-conditioned channels through the QR column update
     - RL-3
   * - ``top_header_one_bit``, ``top_header_two_bits``, ``top_header_three_bits``,
       ``top_header_all_bits``
     - a clean 2-PRB job, then for each header word of PRB 31's state entry alone and for all
       five together, the same job with 1, 2, 3 or every bit flipped in the RAM word and its
       flop copy in the cycle the entry commits, then an 8-layer job. PRB 31 must leave
       erased exactly once, one log entry must name it and its tag, the block must be idle
       within 2,000 cycles of the parity event, and the other PRBs must be bit-exact. A cycle
       watchdog aborts a job that is not idle 10,000 cycles after its data, so a hang fails the
       case rather than the run
     - untrusted header, naming from the order of the REs, release of the channel entry by
       name
     - RL-1
   * - ``top_header_mixed``
     - as the header tests, with one flip in one store and two in the other, on the PRB,
       channel-entry, sequence-number and tag bits. With two flips of ``chan_entry`` in the
       copy, PRB 31 must leave recomputed and bit-exact with no PRB erased. Every other case
       leaves it erased
     - flips split between the RAM word and its copy, recompute from the oldest live channel
       entry
     - R-1, H-2
   * - ``top_header_same_flips``
     - as the header tests, with the same two flips in the RAM word and its copy on
       ``job.seq``, on ``prb``, and on both (four flips), so that the header reads clean.
       PRB 31 must leave erased exactly once with the erased PRB flag, one log entry must name
       it and its tag, the block must be idle within 2,000 cycles of the parity event, and the
       other PRBs must be bit-exact
     - clean header naming another PRB, checked against the oldest live channel entry
     - H-1
   * - ``top_header_copy_job``
     - as the header tests, with one RAM flip and two copy flips of one job field in the same
       header word (``job.layers``, ``job.mods`` of layer 0, ``job.c``, ``job.tag``). PRB 31
       must leave recomputed and bit-exact, flagged recomputed, with no PRB erased. One log
       entry must name it and its true tag, and the block must be idle within 2,000 cycles of
       the parity event
     - repaired header whose copy holds wrong job fields, recompute taking its job from the RE
     - H-3
   * - ``top_header_erased_copy``
     - a 3-PRB job whose channel stream leaves out PRB 31, with that PRB's ``flags.erased``
       cleared by one RAM flip and two copy flips (with ``rank_def``), and by the same two flips
       in the RAM word and the copy. PRB 31 must leave erased exactly once, with one state
       parity event and no recompute in the first case and none in the second, where the
       header's ``rank_def`` is used as it reads. The other PRBs must be bit-exact, and the block
       idle within 2,000 cycles of the parity event (1,671 at commit ``363baa8`` with the rule
       that erases such a PRB without a recompute, 0 cycles added)
     - erased state of the channel entry against flips of the header's erased flag
     - H-6
   * - ``top_framing_ch_skipped_job``, ``top_framing_ch_skipped_job_8``,
       ``top_framing_ch_skipped_job_12``, ``top_framing_skipped_job_both``,
       ``top_framing_ch_skipped_job_held``
     - the channel stream starts job C with job B of 24, 8 or 12 PRBs queued ahead, and the RE
       stream sends B whole (or leaves it out too, or the output is held for 5,000 cycles and
       then backpressured). Every RE of B must leave erased once with its flagged record, with
       one channel framing event and one PRB-erased event per PRB of B, C must be bit-exact and
       the added idle time within 2,000 cycles
     - a skipped queued job longer than the channel buffer
     - H-5
   * - ``top_framing_ch_skipped_job_abort``
     - the 24-PRB skip with an abort with flush written while B's PRBs are erased. The block must
       be idle within 2,000 cycles of the write, the aborted records are matched by tag, and the
       next job must be bit-exact
     - abort during the erasure of a skipped job
     - H-5
   * - ``top_header_traffic_behind``
     - the three cases of ``top_header_same_flips`` and the channel-entry and layer-count
       repaired cases, each on PRB 31 of a 4-PRB job, so that PRBs 32 and 33 follow at once.
       PRB 31 must be erased or recomputed as in those tests, and PRBs 32 and 33 bit-exact
       (they may carry the recomputed flag as replays). The idle time added against a clean
       4-PRB job must stay within 2,000 cycles. The time from the event to idle is logged and
       not held to the limit, because it includes the PRBs behind
     - untrusted and repaired headers with the next PRBs in flight
     - H-1, H-2, H-3
   * - ``top_header_res_held``
     - a 2-PRB job whose RE stream stops after PRB 30, with header word 0 of PRB 31's entry
       flipped in the RAM alone (repaired) or header word 4 flipped in the RAM and in its copy
       (untrusted). Once every RE of PRB 30 has left and the entry is corrupted, the REs of PRB
       31 are held back for 1,500 cycles, and ``EVENT_COUNT`` of ``PARITY_STATE`` must read zero
       throughout, because a header hit is reported only when the front end names the PRB from
       its first RE. Then either the rest of the RE stream is sent, and PRB 31 must leave
       recomputed or erased with exactly one state parity event and one log entry naming it and
       its tag, or an abort is written, and the block must be idle within 2,000 cycles of the
       write with no state parity event and no log entry (143 cycles for both headers at commit
       ``7b71808``). An 8-layer job then runs bit-exact
     - a header hit whose PRB is named long after the loader reads its entry, or never
     - H-1, H-3
   * - ``top_parity_full_buffer``, ``top_parity_full_buffer_late``,
       ``top_parity_full_buffer_slow``
     - an 8-PRB 8x8 64QAM job at delta 0.99 and swap cap 255, with the output held until
       tdm_lll stops, so that four entries fill the state buffer, the writer holds a PRB and
       the engine a 63-swap PRB. A T word of the oldest entry is hit, and the test fails
       unless the event comes with the buffer full. The variants hit after the engine is done,
       395 cycles before it is done, and on the PRB with the slowest capped recompute found.
       The added idle time against a clean run with the same hold is the recovery figure
     - parity hit with no free state entry, replay of the engine's and the writer's PRBs
     - RL-2
   * - ``top_parity_two_entries``
     - the throughput point on 10 PRBs with the state buffer full, and hits on the front-end
       words of two consecutive entries, measured together, 1,853 cycles at ``f96ac01``. The
       test logs the timeline of both recomputes
     - two recomputes one after the other
     - R-11
   * - ``top_parity_two_entries_heavy``
     - the same with PRB 4 given the channel and symbols of PRB 5, so that both recomputes
       take 774 engine cycles. Fails at 2,369 cycles, and is listed in the known issues
     - two long recomputes one after the other
     - R-11, T-8
   * - throughput run
     - the full 273-PRB 8x8 64QAM job at 23 dB under the conditions given in "Measured
       figures"
     - cycles per vector, preprocessing cycles per PRB, no tightened RE
     - DR-02, DR-12

Recovery figures
----------------

Recovery is measured as the architecture defines it, with no input gaps and no output
backpressure. For an abort and a rejected push, it is the time from the write to the first
``STATUS`` read that shows the block idle. For a framing error or a parity hit, it is the
idle time of the faulty job minus that of a clean job with the same data, both counted from
the first queued beat. Each test logs its figure as "recovery figure for ..." and fails
above 2,000 cycles.

Measured figures
----------------

``make throughput`` runs one job of 273 PRBs of 8x8 64QAM at 23 dB with delta 0.75, swap
cap 255, ``M`` = 8, ``C`` = 4.0, LLL and adaptive expansion on, and channels and noise as in
the model document, section "Stimulus". Both input streams send without pauses, the channel
stream is free to run ahead of the RE stream as far as the buffers allow, and the output is
never stalled. The figures hold under these conditions only. The descriptor allows delta up
to 0.99, where the block takes more cycles, and an upstream that sends each PRB's channel
only after the REs of the PRB before it also gets a lower rate.

The run checked all 39,312 REs bit-exact at commit ``a386e0f`` and gave the following
figures.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - cycles per vector
     - 5.782
     - at most 6.0 (met)
   * - tdm_qr busy cycles per PRB
     - 356.0
     -
   * - tdm_lll busy cycles per PRB
     - 664.3
     -
   * - preprocessing cycles per PRB
     - 664.3
     - at most 800 (met)
   * - tightened REs
     - 0
     - 0 (met)

``make throughput`` at commit ``80a6ab0``, after the flush rule that keeps finished work
after a parity hit, and at commit ``928f602``, after the rewrites of the enumerator's square
and of the LLR lane products, gave the same figures, again with all 39,312 REs bit-exact.
At commits ``1e18c34`` and ``31e82b3``, after the QR column update with the finer projection,
the longer LLR unit, the search job table, the three-pass redo write and the state header
rules, it gave 5.785 cycles per vector, 664.8 preprocessing cycles per PRB (tdm_qr 356.0) and
no tightened RE, with all 39,312 REs bit-exact. At commit ``d7785c4``, after the header names
were checked against the oldest live channel entry and a skipped job was started at once, it
gave the same figures, and so it did at commit ``7b4774d``, after the abort was defined by port
transfers and the watchdog reports were named by their stage, and at commit ``8d195ea``, after the
search reports were registered and the RE stream of tdm_ingest was driven from a register.

The busy counters count only the cycles in which a unit computes or writes its result, as
the interface document defines them. An earlier count that included the cycles in which a
finished PRB waited for a full state buffer gave 825 cycles per PRB, which was the pace of
the search rather than that of the preprocessing.

The recovery figures below come from ``make test`` at commit ``c7bd343`` (the tests ``top_abort_recovery``,
``top_abort_recompute``, ``top_queue_ring_abort``, ``top_descriptors``,
``top_framing_*``, ``top_parity_*``, ``top_replay_delay`` and ``top_capped_erase``), each
with the output not backpressured until the figure is taken.

.. list-table::
   :header-rows: 1

   * - event
     - cycles (limit 2,000)
     - measured as
   * - abort, no other job queued
     - 1,223
     - from the abort write to ``STATUS.IDLE``
   * - rejected push
     - 26
     - from the push to ``STATUS.IDLE``
   * - RE framing error of every kind
     - 0
     - added to the idle time
   * - RE buffer parity hit
     - 0
     - added to the idle time
   * - channel framing error of every kind
     - below 0 (at most -402)
     - added to the idle time, because the erased PRB skips the search
   * - channel buffer parity hit
     - -573
     - added to the idle time
   * - state buffer parity hit
     - 417
     - added to the idle time
   * - state buffer parity hit on a PRB that needs 67 swaps
     - 1,569
     - added to the idle time
   * - state buffer parity hit that a capped recompute turns into an erased PRB
     - 873
     - added to the idle time, the larger of the two runs
   * - replay of a 67-swap PRB behind a recompute
     - 51
     - added to the idle time
   * - abort during a recompute
     - 920
     - from the abort write to ``STATUS.IDLE``
   * - abort with the queue and ring full
     - 647
     - from the abort write to ``STATUS.IDLE``

The same tests at commit ``31e82b3``, after the release changes, gave the figures below
where they changed, and the new tests the rest.

.. list-table::
   :header-rows: 1

   * - event
     - cycles (limit 2,000)
     - measured as
   * - abort
     - 1,226
     - from the abort write to ``STATUS.IDLE``, 3 more than before because tdm_llr is longer
   * - state buffer parity hit
     - 420
     - added to the idle time
   * - state buffer parity hit on a PRB that needs 67 swaps
     - 1,290
     - added to the idle time
   * - state buffer parity hit that a capped recompute turns into an erased PRB
     - 645
     - added to the idle time, the larger of the two runs
   * - replay of a 67-swap PRB behind a recompute
     - 102
     - added to the idle time
   * - abort during a recompute
     - 923
     - from the abort write to ``STATUS.IDLE``
   * - abort with the queue and ring full
     - 686
     - from the abort write to ``STATUS.IDLE``
   * - state buffer parity hit with the buffer full (``top_parity_full_buffer*``)
     - 1,651, 1,651 and 1,714
     - added to the idle time
   * - unreadable state header (``top_header_*``)
     - 1,029 to 1,032
     - from the parity event to ``STATUS.IDLE``. The job takes 310 to 316 cycles less than a
       clean one, because the erased PRB skips the search
   * - two state buffer parity hits on consecutive entries (``top_parity_two_entries``)
     - 2,060, missed
     - added to the idle time, both hits together

The same tests at commit ``f96ac01``, after the shorter recovery from hits on two consecutive
entries, gave the figures below where they changed. The other figures of the table above,
those of ``top_parity_state``, ``top_replay_delay``, ``top_abort_recompute``, the abort, the
header tests and the framing tests, did not change.

.. list-table::
   :header-rows: 1

   * - event
     - cycles (limit 2,000)
     - measured as
   * - state buffer parity hit on a PRB that needs 67 swaps
     - 1,266
     - added to the idle time
   * - state buffer parity hit that a capped recompute turns into an erased PRB
     - 621
     - added to the idle time, the larger of the two runs
   * - state buffer parity hit with the buffer full (``top_parity_full_buffer*``)
     - 1,624, 1,624 and 1,687
     - added to the idle time
   * - two state buffer parity hits on consecutive entries (``top_parity_two_entries``)
     - 1,853
     - added to the idle time, both hits together
   * - the same with two recomputes of 774 engine cycles (``top_parity_two_entries_heavy``)
     - 2,369, missed
     - added to the idle time, both hits together

The header tests at commit ``23dd77f``, after the names of the state headers were checked
against the oldest live channel entry, gave the figures below.

.. list-table::
   :header-rows: 1

   * - event
     - cycles (limit 2,000)
     - measured as
   * - untrusted header, including the same flips in the RAM word and its copy
       (``top_header_*``)
     - 1,029 to 1,032
     - from the parity event to ``STATUS.IDLE``, 310 to 316 cycles less than a clean job
   * - repaired header recomputed (``top_header_mixed``, ``top_header_copy_job``)
     - 1,866
     - from the parity event to ``STATUS.IDLE``, 521 to 527 cycles added to the idle time
   * - the same with two PRBs of the job behind (``top_header_traffic_behind``)
     - -495 (erased) and 609 (recomputed)
     - added to the idle time

The tests of a skipped job at commit ``699013e`` gave the figures below.

.. list-table::
   :header-rows: 1

   * - event
     - cycles (limit 2,000)
     - measured as
   * - channel stream skips a queued job of 8, 12 or 24 PRBs (``top_framing_ch_skipped_job*``)
     - -2,484, -3,477 and -6,453 (1,065 to 1,068 from the last input beat to idle)
     - added to the idle time, because the skipped PRBs skip the search
   * - the same 24-PRB job left out of both streams (``top_framing_skipped_job_both``)
     - -6,978 (1,779 from the last input beat)
     - added to the idle time
   * - abort with flush during the erasure of the skipped job
       (``top_framing_ch_skipped_job_abort``)
     - 713
     - from the abort write to ``STATUS.IDLE``

The accuracy sweep runs on the model alone (see the model document), and the coverage
document describes the Verilator runs of every test.

Unit tests
----------

Each unit test is registered in the ``tests.toml`` of its folder below ``dv/unit`` and runs
with ``make test``, with its unit's bound checkers bound in. Expected values come from the
bit-true model, from a Python model of the unit's rules or, for the reciprocal square root,
from an independent implementation.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it checks
   * - ``common_fifo``, ``common_fifo_registered``, ``common_fifo_single``,
       ``common_fifo_head``
     - ``tdm_fifo`` with the head word shown at depth 5, with a registered output at depth
       4 and at depth 1, and with the head word in a register at depth 5: fill to full, a
       push against full, drain to empty, and random valid and ready against a queue model
   * - ``common_elastic``
     - ``tdm_elastic``: random handshakes with every word checked in order, one word per
       cycle when both sides are willing, and two words held under a stalled output
   * - ``common_ram_flops``, ``common_ram_macros``, ``common_ram_wide_macros``
     - ``tdm_ram_sp`` built from flops (64 x 32), from 256 x 64 macros (600 x 70) and from
       256 x 256 macros (192 x 288): each word read back at both ends and in every row of
       macros, and random reads and writes against a dictionary
   * - ``common_rsqrt``
     - ``tdm_rsqrt`` against an independent implementation: every input below ``2^14``,
       every normalized mantissa at several exponents, random inputs up to ``2^48`` with
       bubbles, and a relative error below ``1e-4``
   * - ``ctl``
     - register map, reset values, access types and ``SLVERR``, every descriptor rule
       broken once, queue and ring full, write order and races, abort with and without
       flush, events, log and counters, reset in traffic with an access in the first cycle
       after it, requests in the same cycle, sequence number reuse, repeated tags, the
       timing of the abort response, the removal of held starts with and without flush, and
       ``irq`` low in a cycle in which ``rst_n`` falls between two edges
   * - ``ingest_normal``
     - jobs of several PRB ranges with random gaps and ready, a channel stream that
       finishes several jobs before the RE stream starts, and the release of a channel entry
       by job and PRB
   * - ``ingest_framing_ch``, ``ingest_framing_re``
     - every framing fault on the channel stream and on the RE stream against the framing
       rules of the model, ``tlast`` on the first beat of a PRB included
   * - ``ingest_errors``
     - a parity flip in each buffer, reads that meet stream writes to their bank, reads
       that wait while every odd PRB is missing, an abort with the streams in different
       jobs, aborts under backpressure, with a flush, when idle, in an erased range and
       twice, and a reset in mid-traffic with a beat taken in the first cycle after it
   * - ``ingest_random``
     - random framing faults on both streams at once against the framing rules. Here and in
       ``ingest_framing_*`` the number of framing events must equal the model's count of
       faulty beats
   * - ``ingest_abort``
     - two aborts a few cycles apart, an abort after a job's closing token, an unstarted
       erased range behind another job's data, a job that reuses the sequence number
       of a job closed by a marker, the restart on a later queued job, and start-of-job beats
       held in the input buffers at an abort on each stream. The testbench plays tdm_ctl and
       checks ``held_starts`` against the start-of-job beats that the channel port took
   * - ``ingest_oldest``
     - channel entries released out of allocation order, by name and by index, with freed
       indices taken again by a later job, and an abort with entries held and one PRB open.
       Every ingest test also compares ``chan_oldest``, its erased flag included, in every cycle
       with a model of the channel entries that the PRB records name, and no entry of an ended
       job may be shown
   * - ``ingest_skip``
     - a channel stream that skips a queued job of 24 PRBs while the RE stream sends it, with
       channel entries returned at once and only after each PRB's REs, one beat that skips two
       queued jobs of 10 and 24 PRBs, and an abort while the skipped job's erased PRBs are
       filled. Records, tokens and the single framing event must match the rules model
   * - ``qr``
     - ``tdm_qr`` against the model's QR on every layer count with random grants and
       stalls, corner channels, the cycles per PRB, erased PRBs and channel parity, ended
       jobs, a recompute that interrupts a PRB, a commit report for the second list entry,
       and channels that saturate the column update and the shift vector in each direction,
       each confirmed in the model
   * - ``qr_product_dot``, ``qr_product_update``, ``qr_product_gain``
     - the carry-save product ``tdm_qr_product`` at 18x18 bits into 36, 20x18 into 39 and 17x9
       into 23, on every pair of 7 edge values and 2,000 random pairs. The sum of the two
       output words must equal the integer product modulo ``2^SUM_W``
   * - ``qr_compress``
     - the compressor ``tdm_qr_compress`` at 39 bits on 2,003 sets of four words (all ones,
       all zeros and random), each with the 4 values of ``carry_in``. The sum of the two
       output words must equal that of the inputs and both carry-in bits modulo ``2^39``
   * - ``lll_unit``
     - ``tdm_lll`` against the model on 8x8 64QAM with its cycle figures, every layer count
       at delta 0.50 and 0.99, swap caps, ``T`` overflow in a size reduction and in a
       one-half correction, PRBs that need one-half corrections, crafted states and
       full-scale channels that saturate ``mu``, the updates of ``W``, the rotations and the
       outputs (each branch counted in the reference), LLL off, an erased PRB, an ended
       job, the recompute cap of 16 with descriptor caps of 3 and 255, and a reset while
       the engine reduces and the writer writes, with a PRB offered in the first cycle
       after it
   * - ``state_buf``
     - ``tdm_state_buf`` against a Python model of its entries under random writes,
       commits, reads, pops, invalidations, redo writes, drops and parity flips, with a
       fast, a busy and a slow reader and aborts. Every bit of every header word flipped in
       the RAM must be repaired from the flop copy, a copy that fails its own check must
       repair nothing, a copy that differs from a RAM word that passes must make the word
       untrusted, and an entry whose writes began before an abort must not commit
   * - ``recompute``
     - tdm_qr, tdm_lll and tdm_state_buf on the recompute path against the model: a
       recompute with the buffer full, with a result waiting in tdm_qr, in mid-reduction,
       two in a row, with the job ended during the redo, after a real parity flip, and hits
       at several points of the reduction of a heavy PRB behind the hit one. That PRB is
       either kept or replayed with the recompute cap, and the delay that the hit adds to it
       must stay within 2,000 cycles (at most 1,435 at commit ``f96ac01``)
   * - ``recompute_heavy``
     - the same hit while the entry of the heavy PRB is being written. The entry must be
       kept, with no delay added
   * - ``recompute_full``
     - a parity hit on the oldest entry with the state buffer full, the writer holding a PRB
       and tdm_lll reducing a heavy PRB at swap cap 255, with the engine late in its reduction
       or done, with tdm_qr busy, and with the slowest capped recompute found in 3,000 drawn
       channels (852 engine cycles). The delay that the hit adds to the first cycle in which
       tdm_qr, tdm_lll and the state buffer are idle must stay within 2,000 cycles (at most
       1,777 at commit ``f96ac01``)
   * - ``recompute_kept``
     - flushes while tdm_lll keeps PRBs: a second flush while the entry being written and
       the engine PRB are both kept, a recompute result whose job has ended, and a flush
       with three entries taken, with the writer keeping its entry or idle and the engine
       done or not. Every PRB must be loaded once, in order, and match the model
   * - ``search_fe``
     - the search front end against the model's front end: PRB switches, the backlog
       rule, one and two parity hits, a second hit after the first stages were loaded, a
       capped recompute that erases its PRB from stage 7 on, a header hit on such a PRB
       before any load, the recompute mark of every ``tdm_llr`` load, a hit on the first
       header word, ended jobs, an all-erased PRB that arrives before its state, aborts,
       and full-scale inputs that drive ``y0`` and ``y_red`` into both saturation bounds in
       both parts. An abort inside a capped and inside a rank-deficient PRB, after which the
       tokens of that PRB must keep its flags. Every recompute request must carry the job of the PRB's REs, its PRB and
       its own channel entry. It must carry no flag when the header was repaired from the copy,
       and the stored header's flags otherwise
   * - ``search_fe_header``
     - the front end on the real state buffer, with each bit of each of the 5 header words
       flipped in the RAM, header words that fail in the RAM and in the copy, identity
       bits that fail in both, 1, 2, 3 and all bits of every header word in the RAM, the
       copy or both, a header that fails after a recompute, and an untrusted header of an
       ended job. The PRB must be named from the order of its REs, erased and released by
       name
   * - ``search_fe_header_mixed``
     - the same front end with one flip in the RAM word and two in its copy, and two and
       one, on the PRB, channel-entry, sequence-number and tag bits. Each PRB must leave
       erased or recomputed under the name of its REs. With two flips of ``chan_entry`` in
       the copy the header is repaired, and the request must carry the PRB's own channel
       entry
   * - ``search_fe_header_oldest``
     - the same front end with ``chan_oldest`` driven from a model of the channel buffer's
       order: the same two flips of ``job.seq``, of ``prb`` and of both in the RAM word and
       its copy, and flips that turn ``job.seq`` into that of an ended job, each of which
       must leave the PRB erased, logged and released under its own name without popping
       it. Two flips of ``job.layers`` or ``job.mods`` in the copy of a repaired header, for
       which the request must carry the job of the REs. Erased PRBs with ``flags.erased``
       flipped: in the RAM with ``erased`` and ``rank_def`` in the copy, where no request may
       be sent and the PRB must be erased with the erased flag alone, also with a corruption
       staged for a recomputed entry that must never apply, and both flags flipped alike in the
       RAM and the copy, where every consumer must be loaded erased with no request. A PRB that
       is not erased whose repaired copy sets ``capped``, where the request must carry no
       flag. As bench
       faults, ``chan_oldest`` naming the next PRB or low during a repaired or a clean header,
       for which no request may be sent and the PRB must be erased. The front-end checker
       asserts that ``chan_oldest`` is known and that every recompute request offered carries
       its entry and names it
   * - ``search_pipe``, ``search_pipe_small``, ``search_pipe_small_macros``
     - the stages against the model's search at full size, at ``LEVELS`` 4 and ``M_MAX``
       2, and at that size on the RAM macro models: every layer count and modulation mix,
       PRB switches, watchdog limits, ties and halves, every saturation and shift clamp of
       a stage (counted in the model), erased and marker tokens, erased REs before their
       bank, an abort mid-PRB, a reset in mid-traffic and the cycles per RE
   * - ``search_watchdog``
     - the search unit with the watchdog limit at 1, one job at a time over several layer
       counts, and with tightened REs reported in the same cycles. Every ``WATCHDOG`` report
       must name the job and PRB of a cut RE, the one nearest the output when several stages
       cut together
   * - ``bank_tag``
     - a small pipeline and ``tdm_llr`` run with a token of the loaded PRB, which must
       pass, and with a token of another PRB, which must fire the bank tag assertions
   * - ``llr``
     - ``tdm_llr`` against the model's LLR function: random lists, far-off candidates,
       duplicates and ties, clip and gain settings, erased REs and markers, erased REs
       before their bank, an abort, py3gpp mapping, full-scale metrics, the gain extremes,
       every clipped component, missing counter-hypotheses, a clip of zero, banks loaded
       after a parity hit, erased or not, with tokens sent before and after the hit, and a
       write of the clip during a job, for which the sign checker must check every LLR
       against the clip of its own RE
   * - ``out``
     - ``tdm_out``: random jobs under random backpressure, one beat a cycle for every RE
       size, erased REs and markers, an abort under backpressure, the abort port rule,
       a reset in traffic with traffic from the first cycle after it, and ``tlast`` low in a
       cycle in which ``rst_n`` falls between two edges
   * - ``model``
     - the model's own tests: the primitives and rounding, the QR and LLL invariants and
       the one-half rule, agreement with the floating-point detector and with py3gpp, the
       framing rules, the beats and the job model, and the accuracy and operating-point
       scripts in their quick mode
