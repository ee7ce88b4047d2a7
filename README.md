# Teesdale-MIMO

Teesdale-MIMO is a lattice-reduction-aided soft-output MIMO detector for the 5G NR uplink.
It takes 8 receive antennas, detects 1 to 8 spatial layers with QPSK, 16QAM, 64QAM or
256QAM chosen per layer, and emits 8-bit max-log LLRs. It is sized for a 100 MHz carrier at
30 kHz subcarrier spacing (273 PRBs) with one clock of 600 MHz on ASAP7. In the baseband
SoC it sits between the DMRS channel estimator and the LDPC decoder.

## Block diagram

```
 s_axis_ch --> tdm_ingest --> tdm_qr --> tdm_lll --> tdm_state_buf
 s_axis_re -->  (channel and             (MMSE sorted QR,   (4 PRB entries)
                 RE buffers)              complex LLL)           |
                    |                                             v
                    +------ REs ------> tdm_search: front end, 16 K-best stages
                                                  |
                                               tdm_llr --> tdm_out --> m_axis_llr
 s_axil <--> tdm_ctl (registers, job queue, status ring, error log, irq)
```

## Features

- Real-valued decomposition of the MMSE-extended channel, sorted QR by modified
  Gram-Schmidt with a pipelined reciprocal square root, and rank-deficiency detection.
- Complex LLL with a descriptor delta of 0.50 to 0.99, Givens re-triangularization that
  keeps the diagonal real, `T` and `T^-1`, a swap cap and an overflow check.
- A 16-stage elastic K-best search in the reduced lattice with Schnorr-Euchner
  enumeration of 8 candidates a cycle, adaptive path expansion under a path-metric-ratio
  threshold `C`, `M` up to 8, and a per-stage watchdog.
- Back-mapping with clipping and a count of out-of-constellation components, exact
  metrics on the original triangular system, and max-log LLRs in TS 38.211 bit order.
- A 16-entry job queue with descriptor checks, a status ring with a slot reserved per job,
  an error log with per-class counters, an interrupt, performance counters and abort.
- Framing checks with resynchronization on both input streams, parity on every buffer, a
  recompute from the stored channel after a state parity error, a backlog watermark that
  tightens `C`, and erasure of every flagged RE, which still leaves the block exactly once.

## Measured results

Each figure names the make target that measured it and the commit it was measured at. The
known-issues list gives every miss with its reason.

| target | figure | limit | measured by | commit |
|---|---|---|---|---|
| cycles per vector, 273 PRBs of 8x8 64QAM at 23 dB with delta 0.75, swap cap 255, `M` 8, `C` 4.0, LLL and adaptive expansion on, channels and noise as in the model document's section "Stimulus", both input streams sending without pauses (the channel stream free to run ahead of the RE stream as far as the buffers allow) and the output never stalled. The figure holds under these conditions only, because a delta up to 0.99 takes more cycles and an upstream that sends each PRB's channel only after the REs of the PRB before it gets a lower rate | 5.785, all 39,312 REs bit-exact | at most 6.0 | `make throughput` | `8d195ea` |
| preprocessing cycles per PRB, same run | 664.8 | at most 800 | `make throughput` | `8d195ea` |
| tightened REs, same run | 0 | 0 | `make throughput` | `8d195ea` |
| RTL LLRs against the bit-true model | bit-exact on every test | bit-exact | `make test` | `7b71808` |
| hard-decision BER against QRM-MLD, 48,000 vectors per point | no point missed. Neither detector erred at any of the six points, so no ratio is resolved (BER of both below 7.8e-6 to 1.3e-6) | 1.5x at 4x4, 4x at 8x8 | `make accuracy` | `b4b1241` |
| the two ill-conditioned 8x8 64QAM draws that missed before | bit-exact, and every hard decision equal to the floating-point detector | equal | `make test` (`top_accuracy_draws`) | `b8a0f00` |
| recovery after an abort | at most 1,478 cycles (`top_ports_abort_flags_sweep`, an abort inside a 4-PRB job of 8 layers) | 2,000 | `make test` | `7b71808` |
| recovery after an abort that ends jobs whose start-of-job beats the block still held | idle 201 to 308 cycles after the abort write, with the write from 4 cycles before to 4 cycles after the transfer of the start-of-job beat | 2,000 | `make test` (`top_restart_*`) | `7b71808` |
| recovery after a bad descriptor | 26 cycles | 2,000 | `make test` | `7b71808` |
| recovery after a framing error or a buffer parity hit | at most 1,687 cycles added (state-buffer hit with the state buffer full and a 63-swap PRB in tdm_lll, `top_parity_full_buffer_slow`) | 2,000 | `make test` | `7b71808` |
| recovery after an unreadable or renamed state header | idle 1,029 to 1,032 cycles after the parity event, with fewer cycles than a clean job, and 1,665 for a repaired header of an erased PRB (the parity event reaches the log one cycle later than at `314c86a`, where the same idle cycle gave 1,671), and 143 cycles from an abort written while the REs of a PRB whose header failed are held back (`top_header_res_held`) | 2,000 | `make test` (`top_header_*`) | `7b71808` |
| recovery after a repaired state header, recomputed | idle 1,866 cycles after the parity event, 521 to 609 cycles added | 2,000 | `make test` (`top_header_mixed`, `top_header_copy_job`, `top_header_traffic_behind`) | `7b71808` |
| recovery after the channel stream skips a queued job of 8 to 24 PRBs | fewer cycles than the same jobs sent whole (2,484 to 6,978 fewer), and 713 cycles from an abort during the skip to idle | 2,000 | `make test` (`top_framing_ch_skipped_job*`, `top_framing_skipped_job_both`) | `7b71808` |
| recovery after parity hits on two consecutive state entries, counted together | 1,853 cycles added, and 2,369 with two long recomputes, missed | 2,000 | `make test` (`top_parity_two_entries`, `top_parity_two_entries_heavy`) | `7b71808` |
| line and branch coverage of the RTL | 98.4 % and 98.4 %, every cover point hit, every test but the listed one passing under Verilator (28 minutes of simulation with 2 large compiles at a time) | 90 % | `make coverage` | `7b71808` |
| mutants killed, proved equivalent or waived | 30 of 30 (29 killed, 1 proved equivalent, none waived) | 30, at most 2 waived | `make mutants` | `7b71808` |
| formal proofs | 18 of 18 pass: 14 unbounded proofs, 2 bounded proofs and 2 cover runs. The two order proofs of the search stage run by induction since `597b81c` | every proof passes | `make formal` | `7b71808` |
| clock at the ASAP7 slow corner, whole design before layout | missed: worst setup slack -252.8 ps by static timing (tdm_search, tdm_lll, tdm_llr and tdm_qr miss, tdm_ctl and tdm_ingest meet), met with 26.1 ps by the layout estimate of synthesis | 1.667 ns | `make synth` | `3ac6c31` |
| layout of the 30 unit, sub-unit, lane, row and part instances at 600 MHz, WC and BC corners | every instance routed with 0 DRC violations and 0 unrouted nets, worst setup slack 22.2 ps and worst hold slack 11.8 ps (both `qr_column_tree`), every routed netlist proved equal to its RTL. 8 instances at `981ae34` (layout script of `9de89fd`). `qr_column_row`, `qr_column_tree`, `qr_load`, `qr_noise` and `qr_scale` from the RTL of `334c36e`, `llr_error` and `llr_sum` from that of `6497fc9`, `llr_metric` at `7eeb6b7`, `out` and `ctl` at `78aa59d`, `ingest` from the RTL of `aed348d`, `search_expand`, `search_centre`, `lll_sr_lane`, `lll_rot_lane`, `lll_sr` and `lll_rot` from that of `9537bb6`, `search_rotate` at `3eaca7a`, `llr_soft` at `79e3546`, `llr_bank` at `c6c9b87`, `search_select` at `16589d1` and `search_gather` at `46993a5` and again from the RTL of `8d195ea` with the same figures | no negative slack, 0, 0, proved | `make pnr-<unit>` for each instance, then `make pnr-report` | as listed |
| synthesized unit netlists of `tdm_out`, `tdm_ctl`, `tdm_ingest`, `tdm_state_buf`: unit test, and reset from unknown values | pass: 9, 14, 2 and 5 cases, every control output known after reset | pass | `make pnr-gate-out`, `make pnr-gate-ctl`, `make pnr-gate-ingest`, and `make pnr-gate` for `tdm_state_buf` | `78aa59d`, the RTL of `aed348d` for `tdm_ingest`, and `981ae34` for `tdm_state_buf` |
| synthesized unit netlists of `tdm_qr`, `tdm_lll`, `tdm_llr` and the search pipeline: a subset of each unit test | pass. The `tdm_llr` netlist of the RTL of `8c643d9`, before the split of its error rows, passes 8 of its 14 cases, and the other 6 were not run (`make gate-synth-llr`, `make gate-llr`). The search pipeline netlist of the RTL of `314c86a` passes the 3 cases of its subset (`make gate-synth-search_pipe`, `make gate-search_pipe`, at `6328e36`) | pass | `make gate-units` | `e5ede73` (RTL of `0ef57ba`) |
| whole-design netlist: reset from unknown values | every control output known, `ID` and `STATUS` read correctly | pass | `make gate-top-reset` | `3ac6c31` |
| whole-design netlist: short top-level test against the model, plain testbench | pass: 4,562 cycles, all 1,296 LLR beats, the completion record and the idle status equal to the model, 116 s (12 s build) at 43.9 cycles a second, 6.1 GB, beside other runs. The case of 2, 5 and 8 layers passes too (6,706 cycles, 864 beats, 319 s, 6.2 GB) | pass within 2 hours | `make gate-top-sv` (default and `GATE_TOP_CASE=layers`) | `3ac6c31` |
| whole-design netlist: a queued job of 10 PRBs skipped on both streams, an abort through `CONTROL`, framing errors on both streams, each followed by a clean job | pass: every LLR beat, record, event count and log entry checked equals the model. 6,942, 3,879 and 5,074 cycles, 1,728, 432 and 720 beats, 239, 88 and 104 s, at most 6.2 GB | pass | `make gate-top-sv GATE_TOP_CASE=skip`, `abort`, `framing` | `3ac6c31` |
| whole-design netlist: the same test through cocotb | not completed: the simulator needs 19.6 GB to build the netlist with cocotb access | pass within 2 hours | `make gate-top` | `f0ed718` |

The design is laid out unit by unit, because at 3 million cells it is far past the 40,000 cells
up to which a block is laid out whole. The four small units are laid out whole. Every part of a
large unit that holds a multiplier is laid out by one of its identical lanes or rows at its full
operand widths, or at a reduced lane count, from the same configuration and constraints. Several
parts without a multiplier are laid out with stand-ins in place of their lanes. The tops of the
large units, the list of tdm_qr, the LLL engine around its lanes and its writer, the y0 ring of
tdm_llr, and the front end, loader, backlog, buffers and stage control of tdm_search have no layout
yet. The layout section of the implementation document gives the figures of every instance, the
commit it was laid out from and the logic that follows each unregistered output.

| unit | instances laid out | why |
|---|---|---|
| `tdm_ctl`, `tdm_ingest`, `tdm_out`, `tdm_state_buf` | the whole unit, through its testbench top | each is under 40,000 cells |
| `tdm_qr` | `tdm_qr_scale`, `tdm_qr_noise`, `tdm_qr_load`, `tdm_rsqrt`, one row of the column pipeline (`tdm_qr_column_row`) and its adder trees (`tdm_qr_column_tree`) | the column pipeline (138,464 cells) is 16 identical rows and adder trees |
| `tdm_lll` | `tdm_lll_lovasz`, `tdm_rsqrt`, one lane of the size reduction (`tdm_lll_sr_lane`) and of the rotation (`tdm_lll_rot_lane`), and `tdm_lll_sr` and `tdm_lll_rot` at 2 of their 8 lanes | the size reduction and the rotation are 8 lanes each, with shared products |
| `tdm_search` | `tdm_search_expand`, `tdm_search_centre`, `tdm_search_count` (the multipliers of one stage, at level 0), the sort and merges (`tdm_search_select`) and result gathering (`tdm_search_gather`) of one stage, one lane of the front-end rotation (`tdm_search_rotate_lane`), and the rotation with stand-ins for its lanes and one coefficient bank | 16 stages, and a rotation of 4 identical lanes (149,284 cells) |
| `tdm_llr` | `tdm_llr_map`, `tdm_llr_error`, `tdm_llr_sum`, `tdm_llr_energy` (the rows and sums of an LLR lane), `tdm_llr_gain` (a gain lane of the soft output), `tdm_llr_metric` and `tdm_llr_soft` with stand-ins for their rows and lanes (the soft output at 32 of its 64 bit slots), and `tdm_llr_bank` | two LLR lanes of about 170,000 cells each, and the soft output |

Release 1.0 is not marked. Every feature is built and tested at the top level, no data
corruption or hang is known, and the whole-design netlist passes a top-level test and three error
cases against the model. The release is held back by the clock, because static timing of the whole
design before layout still fails paths in tdm_search, tdm_lll, tdm_llr and tdm_qr at `3ac6c31`
(the laid-out instances meet it). It is also held back by the recovery from parity hits on two
consecutive state entries, which adds 2,369 cycles against 2,000 when both PRBs need long
recomputes (1,853 in `top_parity_two_entries`). Misses and open items are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Building and testing

The test command is:

```
make ci
```

It runs lint (Verilator and slang), elab (the synthesis lint of the whole design), test
(cocotb unit and top-level tests on the simulator), mutants, formal (SymbiYosys) and
coverage (Verilator). `.ci/run` installs the Python packages and calls it. Every package
named by the customer is served by the registry and used as named. The tools behind each
step, their versions and their commands are in [tools/README.rst](tools/README.rst).
[doc/building.rst](doc/building.rst) lists every target and variable.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists (`rtl/tdm_top.f` is the shipped build, `rtl/tdm_sim.f` adds the bound checkers) |
| `include/` | `tdm_regs.h`, the register map as software sees it |
| `dv/` | reference model (`dv/model`), unit and top-level tests, formal harnesses, mutant table, coverage runner |
| `doc/` | specification and user guide in reStructuredText |
| `syn/` | timing constraints and the synthesis report readers |
| `scripts/` | the mutant draw and run scripts and the generator of the reciprocal square root table |
| `tools/` | everything that names the team's own tools |

## Documents

- [doc/architecture.rst](doc/architecture.rst): the design as built.
- [doc/interface.rst](doc/interface.rst): ports, streams, registers, records and abort.
- [doc/numerics.rst](doc/numerics.rst): every width, rounding and saturation.
- [doc/ingest.rst](doc/ingest.rst), [doc/preprocessing.rst](doc/preprocessing.rst),
  [doc/search.rst](doc/search.rst), [doc/primitives.rst](doc/primitives.rst): unit
  organization, memories and their macro sets.
- [doc/model.rst](doc/model.rst): the reference model, the operating point and accuracy.
- [doc/testplan.rst](doc/testplan.rst), [doc/coverage.rst](doc/coverage.rst),
  [doc/formal.rst](doc/formal.rst): verification.
- [doc/implementation.rst](doc/implementation.rst): synthesis and timing.
- [doc/design_review.rst](doc/design_review.rst): the review findings and their tests.
- [doc/known_issues.rst](doc/known_issues.rst): failing tests, missed targets and missing
  features.

The algorithm follows the reference thesis on lattice-reduction-aided MIMO detection, and
the symbol mapping follows TS 38.211.
