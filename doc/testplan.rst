Top-level test plan
===================

The top-level testbench drives ``tdm_top`` through its flat ports and checks every output
beat against the bit-true reference model. It is a cocotb testbench in ``dv/top`` and runs on
the simulator with the bound checkers of ``rtl/tdm_sim.f``.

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
that left.

Running the tests
-----------------

The tests are registered in ``dv/top/tests.toml``. You run them with
``make test TESTS='top_*'``. Each one takes under two minutes, and the whole set runs in a few
minutes on 8 cores. Every test uses a fixed seed and logs each job, each record and its
figures as it runs.

The throughput target runs outside CI, because a full carrier takes 20 to 40 minutes of
simulation:

.. code-block:: sh

   python3 dv/top/throughput.py            # full 273-PRB job
   python3 dv/top/throughput.py --prbs 6   # short check of the script

It prints the cycles per vector, the busy cycles per PRB of tdm_qr and tdm_lll from the
performance counters, and the count of tightened REs, and fails when a target is missed.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 45 25 10

   * - test
     - what it covers
     - cover points
     - findings
   * - ``top_fixed_1_2`` to ``top_fixed_7_8``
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
     - random jobs with LLL and adaptive expansion, heavy gaps and backpressure
     - swap caps 1, 3 and 255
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
     - channel and samples at full scale with noise variance 0 and 1
     - saturation in every stage
     -
   * - ``top_full_scale_1_4``, ``top_full_scale_5_8``
     - full-scale channels and samples, half of the REs matched in sign to a channel column,
       every modulation on 1 to 8 layers, noise variance 0 (1 for 256QAM), ``llr_scale``
       255, LLL and adaptive expansion alternating. The model counts the values that it
       saturates, and the test fails unless preprocessing, search and LLRs each saturate
     - saturation in tdm_qr, the search stages and the LLR clip
     -
   * - ``top_swap_cap``
     - 8x8 64QAM with delta 0.99 and swap caps 0, 1 and 2
     - ``capped`` flag and ``LLL_CAP`` count
     -
   * - ``top_t_overflow``
     - 3 layers whose second column is 300 times the first. PRB 0 overflows ``T`` in a
       size reduction and PRB 1 in the one-half correction, then a clean job
     - ``capped`` flag from an overflow, ``LLL_OVERFLOW`` count, correction overflow
     -
   * - ``top_abort_held``
     - abort with and without flush while the output is held, then the next job
     - erased REs with the aborted flag, cut PRB, flushed record ahead of the running one
     - DR-08
   * - ``top_settings``
     - watchdog limit 1, LLR clip 40, and a backlog watermark of 0 that tightens every RE
     - ``WATCHDOG`` and ``TIGHTENED`` events, ``c_eff``
     - DR-02
   * - ``top_framing_ch_*``, ``top_framing_re_*``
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
     -
   * - ``top_replay_delay``
     - the same two PRBs in reverse order, with a state-buffer hit on the header of PRB 0
       while tdm_lll reduces the 67-swap PRB 1. Both PRBs must carry the recomputed flag,
       PRB 1 reduced with the recompute cap, and the error log must name PRB 0. The added
       idle time against a clean run is the recovery figure. Then a job with pauses and
       backpressure
     - replay behind a recompute, recomputed flag of a replayed PRB, recovery figure
     -
   * - ``top_capped_erase``
     - the 67-swap PRB as PRB 0, with the state buffer armed 100 and 180 cycles before its
       entry commits in a clean run, so that a word read after the front end load is hit.
       The PRB must leave erased in at least one of the two runs, then the same data clean
       and a further job
     - recomputed, capped and erased PRB, recovery figure
     -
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
   * - throughput run
     - the full 273-PRB 8x8 64QAM job at 23 dB with the operating C, no pauses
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

``make throughput`` (273 PRBs of 8x8 64QAM at 23 dB, ``C`` = 4.0, ``M`` = 8, LLL and
adaptive expansion on) checked all 39,312 REs bit-exact and gave the following figures.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - cycles per vector
     - 5.777
     - at most 6.0 (met)
   * - tdm_qr busy cycles per PRB
     - 339.0
     -
   * - tdm_lll busy cycles per PRB
     - 662.4
     -
   * - preprocessing cycles per PRB
     - 662.4
     - at most 800 (met)
   * - tightened REs
     - 0
     - 0 (met)

The busy counters count only the cycles in which a unit computes or writes its result, as
the interface document defines them. An earlier count that included the cycles in which a
finished PRB waited for a full state buffer gave 825 cycles per PRB, which was the pace of
the search rather than that of the preprocessing.

The recovery figures below come from ``make test`` (the tests ``top_abort_recovery``,
``top_abort_recompute``, ``top_queue_ring_abort``, ``top_descriptors``,
``top_framing_*``, ``top_parity_*``), each with the output not backpressured until the
figure is taken.

.. list-table::
   :header-rows: 1

   * - event
     - cycles (limit 2,000)
     - measured as
   * - abort, no other job queued
     - 1,220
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
     - below 0 (at most -399)
     - added to the idle time, because the erased PRB skips the search
   * - channel buffer parity hit
     - -564
     - added to the idle time
   * - state buffer parity hit
     - 573
     - added to the idle time
   * - abort during a recompute
     - 905
     - from the abort write to ``STATUS.IDLE``
   * - abort with the queue and ring full
     - 665
     - from the abort write to ``STATUS.IDLE``

The accuracy sweep runs on the model alone (see the model document). ``top_random_init``
runs the fixed-expansion test of one and two layers from random register and memory values,
through the simulator's two-state mode, and the coverage document describes the Verilator
runs of every test.
