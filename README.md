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
| cycles per vector, 273 PRBs of 8x8 64QAM at 23 dB | 5.782 | at most 6.0 | `make throughput` | `928f602` |
| preprocessing cycles per PRB, same run | 664.3 | at most 800 | `make throughput` | `928f602` |
| tightened REs, same run | 0 | 0 | `make throughput` | `928f602` |
| RTL LLRs against the bit-true model | bit-exact on every test | bit-exact | `make test` | `bb00230` |
| hard-decision BER against QRM-MLD, 48,000 vectors per point | missed at 8x8 64QAM 23 dB (103 model errors, none from QRM-MLD, in 2,304,000 bits); not resolved at the other five points, where neither detector erred | 1.5x at 4x4, 4x at 8x8 | `make accuracy` | `8999a51` |
| recovery after an abort | at most 1,223 cycles | 2,000 | `make test` | `bb00230` |
| recovery after a bad descriptor | 26 cycles | 2,000 | `make test` | `bb00230` |
| recovery after a framing error or a buffer parity hit | at most 1,569 cycles added (state-buffer hit on a PRB that needs 67 swaps) | 2,000 | `make test` | `bb00230` |
| line and branch coverage of the RTL | 98.7 % and 98.6 %, every test passing under Verilator | 90 % | `make coverage` | `bb00230` |
| mutants killed, proved equivalent or waived | 30 of 30 (29 killed, 1 proved, none waived) | 30, at most 2 waived | `make mutants` | `928f602` |
| formal proofs | 15 of 15 pass: 11 unbounded proofs, 2 bounded proofs and 2 cover runs | every proof passes | `make formal` | `928f602` |
| clock at the ASAP7 slow corner, whole design before layout | missed: worst setup slack -307.9 ps by static timing, met with 2.3 ps to spare by the layout estimate of synthesis | 1.667 ns | `make synth` | `a386e0f` |
| layout of the 11 unit and sub-unit instances at 600 MHz, WC and BC corners | every instance routed with 0 DRC violations and 0 unrouted nets, worst setup slack 40.3 ps, worst hold slack 15.0 ps, every routed netlist proved equal to its RTL | no negative slack, 0, 0, proved | `make pnr` | `37b9503`, `f0545ce` (ingest), `c7bd343` (enumerator) |
| synthesized unit netlists: unit test, and reset from unknown values | both pass on `tdm_out`, `tdm_ctl`, `tdm_ingest` and `tdm_state_buf` | pass | `make pnr-gate` | `37b9503`, `f0545ce` (ingest) |

The design is laid out unit by unit, because at 2.8 million cells it is far past the 40,000
cells up to which a block is laid out whole. Each instance runs at the default parameters of
its top. The layout section of the implementation document gives the figures and the goals.

| unit | instance laid out | why |
|---|---|---|
| `tdm_ctl`, `tdm_ingest`, `tdm_out`, `tdm_state_buf` | the whole unit, through its testbench top | each is under 40,000 cells |
| `tdm_qr` | `tdm_qr_scale`, `tdm_qr_noise` and `tdm_rsqrt` | its column pipeline (`tdm_qr_column`, 128 multipliers) is past the limit |
| `tdm_lll` | `tdm_lll_lovasz` (`WORK_W` of 24) and `tdm_rsqrt` | its size reduction and rotation are past the limit |
| `tdm_search` | `tdm_search_expand` (`M_MAX` of 8), `tdm_search_centre` and `tdm_search_count` (`LEVEL` of 0) | the multipliers of one search stage, at level 0, whose interference tree is the largest; the front-end rotation (`tdm_search_rotate`) is past the limit |
| `tdm_llr` | none | every part that holds a multiplier is past the limit, and its bank holds none |

Release 1.0 is not marked. Every feature is built and tested at the top level, but the
known-issues list still holds one hang: when a state header word fails its parity check in
the RAM, in its flop copy and in the copy of its identity fields, the REs of that PRB wait
until software aborts the job. The clock is also missed by static timing before layout, and
the accuracy target is missed at one sweep point. Misses and open items are listed in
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
