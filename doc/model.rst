Reference model
===============

The reference model is a Python package, ``tdm_model`` in ``dv/model``, built on NumPy. It
holds a bit-true version of the detector that implements the numerics document literally,
a floating-point version of the same detector, a floating-point QRM-MLD that serves as the
near-ML baseline, and a job-level transaction model of the ports. It was written from the
numerics and interface documents and the reference thesis on lattice-reduction-aided MIMO
detection, without the RTL. Where the model and the RTL disagree, those documents decide
which one is fixed.

Every testbench takes its expected values from this package. Put ``dv/model`` on
``PYTHONPATH`` and import from ``tdm_model``.

Package contents
----------------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fixed``
     - the operators ``rnd``, ``fl``, ``sat``, ``usat``, ``cmul``, ``cmulc`` and
       ``rsqrt(x) -> (mant, k)`` with its ROM (``rsqrt_full`` also returns ``xn``)
   * - ``constellation``
     - modulation codes, PAM sizes, ``c`` and ``c^2`` in u16.16, TS 38.211 mapping
       (``map_bits``, ``demap_symbols``, ``modulate``)
   * - ``job``
     - ``Job`` (the descriptor fields of ``tdm_job_t``) and ``Config`` (the global
       settings of ``tdm_cfg_t`` with their reset values)
   * - ``bittrue``
     - the unit functions and the per-RE chain
   * - ``reduction``
     - the fixed-point LLL of the numerics document, used by ``bittrue.lll``
   * - ``floating``
     - the floating-point detector and QRM-MLD
   * - ``stimulus``
     - channels, symbols, noise and their quantization to the input formats
   * - ``stream``
     - input and output beats, ``tuser`` fields, beat packing and parsing
   * - ``framing``
     - the framing checks of one input stream applied to a beat sequence
   * - ``transaction``
     - expected output REs and completion records of a job
   * - ``sweep``
     - the sweep points, the operating ``C`` table and the runs behind the two scripts
   * - ``cases``
     - reading and writing the directed channel cases of ``dv/tests/cases``

Data conventions
----------------

Python ints are used wherever a product can exceed 63 bits (QR, LLL, reciprocals). The
search, the front end and tdm_llr work on int64 NumPy arrays, whose bounds are checked
against the formats of the numerics document, and they process many REs of one PRB at
once.

* A complex integer is a pair ``(re, im)``. Arrays of them are int64 with a last axis of
  2, for example ``R`` is ``(8, 8, 2)`` with ``R[j, k] = (re, im)``. Entries at or above
  the layer count are zero.
* A channel is ``H[a, l]`` of shape ``(8, 8, 2)`` in s16.12, and a received vector is
  ``y[a]`` of shape ``(8, 2)``. Functions that take them also accept complex arrays of
  integer values.
* ``y_red`` and the symbols of a candidate are given per real level, shape ``(16,)``, with
  level ``2j`` the real part and level ``2j+1`` the imaginary part of sorted component
  ``j``. ``y0`` is given per component, shape ``(8, 2)``.
* A survivor list is a list of ``(metric, symbols)`` in key order, where ``symbols`` is a
  tuple of 16 ints.
* Reciprocals and the gain are ``(mant, shift)`` tuples. Flags are ints 0 or 1.

Unit functions
--------------

These names and signatures are stable, so unit testbenches can import them.

.. list-table::
   :header-rows: 1

   * - function
     - returns
   * - ``qr(H, nvar, job, erased=False)``
     - ``QrState`` with ``perm`` (8 entries, 0 past the layer count), ``R``, ``rcp``,
       ``Qh`` (``(8, 8, 2)``, row ``j`` is ``Q1^H`` row ``j``), ``s``, ``reg`` (8 ints),
       ``gain``, ``rank_def`` and ``erased``. An erased PRB is all zero, ``perm`` and
       ``gain`` included
   * - ``lll(qr_state, job, recomputed=False)``
     - ``PrbState``, the ``QrState`` fields plus ``R_red``, ``Qh_red``, ``s_red``, ``T``,
       ``T_inv``, ``rcp_red``, ``swaps``, ``capped`` (the cap ended the loop),
       ``overflow``, ``recomputed`` and ``W_work`` (the working ``W`` at the end).
       ``prb_capped`` is the header flag, the OR of ``capped`` and ``overflow``. With
       ``recomputed`` set the loop runs with the cap ``min(swap_cap, RECOMPUTE_CAP)``.
       With ``lll_en = 0`` or one layer the reduced fields equal the QR ones and ``T = I``
   * - ``prepare(H, nvar, job, erased=False, recomputed=False)``
     - ``lll(qr(...), job, recomputed)``
   * - ``zero_state(layers)``
     - the state of an erased PRB
   * - ``frontend(state, y)``
     - ``(y0, y_red)``
   * - ``stage(level, survivors, y_red, state, job, c_eff, watchdog_limit)``
     - ``(survivors_out, watchdog_fired)``. Levels at or above ``2L`` pass the list
       unchanged, and level ``2L-1`` starts from the root
   * - ``search(state, y_red, job, c_eff, watchdog_limit)``
     - ``SearchResult`` with ``count``, ``metrics``, ``symbols`` (key order),
       ``watchdog`` and ``loads`` (candidates enumerated at each level before the
       watchdog cut, indexed by level)
   * - ``llr(state, y0, final_list, job, llr_clip)``
     - ``LlrResult`` with ``llr`` (64 signed ints in output order, zero past the byte
       count), ``byte_count``, ``clip_count``, ``clipped`` and ``best`` (list index of
       the best candidate)
   * - ``detect_re(state, y, job, cfg=None, tightened=False, erased=False)``
     - ``ReResult`` with ``llr``, ``byte_count``, ``erased``, ``tightened``,
       ``watchdog``, ``clipped`` and ``clip_count``

The batch forms ``frontend_batch``, ``stage_batch``, ``search_batch``, ``llr_batch`` and
``detect_batch`` take a leading RE axis and run the same arithmetic. The test suite checks
them against literal scalar forms of the numerics document.

Transaction model
-----------------

``transaction.run_job(job, prbs, cfg, tightened, aborted_from, accepted, recomputed)`` gives the
expected ``OutRe`` list of a job in output order and its completion ``Record``. Each PRB
is a ``PrbInput`` with the channel, ``nvar`` and 144 received vectors, and with the
errors to inject: ``ch_erased`` (channel framing or channel-buffer parity), ``re_erased``
(RE framing), ``re_parity`` (RE indices read with an RE-buffer parity error) and
``state_parity`` (one hit recomputes the PRB, a second erases it). Whether an RE is
tightened depends on timing, so you pass the flags read from the output in
``tightened``. In the same way, ``recomputed`` takes the per-PRB recomputed flags read
from the output, which select the recompute swap cap. Without it the flags follow
``state_parity``. For an abort, REs from index ``aborted_from`` on leave erased with the
aborted flag, and the job ends after ``accepted`` REs.

``JobResult.beats()`` packs the REs into output beats with ``tdata``, ``tkeep``,
``tuser`` and ``tlast``, and ``stream.parse_out`` turns captured beats back into
``OutRe`` objects. ``Record.words()`` gives ``REC0`` to ``REC4``. ``input_beats(job,
prbs)`` builds both input streams of a job, and ``framing.FramingModel`` applies the
framing rules to a beat sequence of one stream, which ``framing.combine`` turns into
``PrbInput`` objects.

The model fixes the PRB flags of an aborted RE at zero, because the front end sends such
an RE without loading its PRB state. A PRB erased by a second state parity hit carries
both the recomputed and the erased flag.

Floating-point models
---------------------

``floating.detect(H, nvar, y, job)`` runs the detector in floating point: column scaling
and MMSE extension, sorted MGS, the complex LLL with the descriptor's ``delta`` and swap
cap (the same loop order as the bit-true LLL), the K-best search with Schnorr-Euchner
order and adaptive child counts, back-mapping with clipping, the exact metric and
max-log LLRs. ``floating.complex_lll`` is also used to check the swap decisions of the
bit-true LLL. The sorted MGS floors a pivot norm at 2^-18 (a diagonal of 2^-9), the same
floor as the bit-true QR.

``floating.qrm_mld(H, y, job, m)`` is the baseline. It decomposes the channel into real
and imaginary columns, runs a sorted real QR of the unextended channel and keeps the
``m`` best paths at every real level, expanding each into every PAM value. The values of
``m`` come from the reference thesis (section 2.5) and are in ``floating.QRM_M``.

.. list-table::
   :header-rows: 1

   * - system
     - QPSK
     - 16QAM
     - 64QAM
   * - 4x4
     - 8
     - 16
     - 64
   * - 8x8
     - 16
     - 64
     - 128

Stimulus
--------

``stimulus.rayleigh_channel`` draws i.i.d. complex Gaussian entries with
``E|h|^2 = 1/2``, so that an 8-layer received vector keeps about 5.6 standard deviations
of headroom in s16.12. Symbols have unit average energy (TS 38.211 normalization).
Eb/N0 follows the reference thesis (section 2.2), which defines it per transmit layer, so
the complex noise variance per receive antenna is
``N0 = E|h|^2 / (bits per layer * Eb/N0)``. With mixed modulations the mean bits per
layer is used.

Channel and received values are rounded to s16.12 and saturated to 16 bits. ``nvar``
is ``sigma^2 * 2^18`` rounded and saturated to u16. The floating-point detectors get the
unquantized values, and the bit-true model gets the quantized ones.

Directed cases
--------------

A channel draw of an accuracy sweep can be kept as a directed case. ``write_case.py``
replays the chosen draws of a sweep point (``sweep.draw_case``) and writes them to a JSON
file in ``dv/tests/cases``, one key a line. The file names the point and seed and holds the
job of the point at its operating ``C``, and for each draw the float and quantized channel,
noise variance and received vectors, the sent symbols and bits, and the condition number
of ``H``. ``cases.load_cases(path)`` returns the ``Job``, one ``stimulus.Case`` per draw and
the file's contents. The file is generated, so you regenerate it rather than edit it.

.. list-table::
   :header-rows: 1

   * - file
     - draws
     - command
   * - ``accuracy_8x8_64qam_23db.json``
     - 2615 and 2627 of 8x8 64QAM 23 dB, seed 1, condition numbers 135 and 284
     - ``python3 dv/model/write_case.py``

Running the tests
-----------------

The model's own tests are registered in ``dv/model/tests.toml`` and run with the rest of
the regression (``make test``, or ``make test TESTS=model`` alone). You can also run
``python3 -m pytest -q dv/model/tests``. They compare the batch arithmetic with literal
forms of the numerics document, check the QR and LLL invariants, agreement of the
bit-true and floating-point LLL, the mapping against py3gpp ``nrSymbolModulate``, LLR
signs against py3gpp ``nrSymbolDemodulate`` on an identity channel (QPSK and 16QAM, the
modulations it supports), the beats, the framing rules and the job model, and they run
both scripts below in their quick mode. ``test_cases.py`` replays the draws of the
directed accuracy case from the sweep and checks that the hard decisions of the bit-true
model equal those of the floating-point detector on every RE.

The size-reduction invariant is checked on the working ``W`` of every PRB that did not
overflow, exactly (``2|part| <= W[q][q].re``). On the
written ``R_red`` the same check allows one LSB, ``2|part| <= R_red[q][q].re + 1``,
because both sides are rounded to .12. A rank-deficient 6-layer PRB with diagonals near
the pivot floor (about 2^-9) was found that needs a second correction, so the invariant
does not hold for every PRB (see the known issues). The tests draw no such PRB.

Sweep points
------------

The accuracy target names 16, 21 and 26 dB at 4x4 and 13, 18 and 23 dB at 8x8 for QPSK,
16QAM and 64QAM. The reference thesis uses these values per modulation (section 5.5.1),
QPSK at the lowest and 64QAM at the highest, so the model runs six points. Every point
uses M = 8, adaptive expansion, LLL with delta 0.75 and 16 REs per channel draw.

Operating point
---------------

``dv/model/operating_point.py`` picks the expansion constant ``C`` at every sweep point.
It runs the bit-true model over the ``C`` values 0.5, 1, 1.5, 2, 3, 4, 6 and 8 (u8.4 codes
8 to 128) and over fixed expansion, all on the same channels and noise. It picks the
smallest ``C`` whose hard decisions equal those of fixed expansion on every bit and whose
LLR bytes differ from them on at most 0.5 % of the REs. Adaptive expansion then costs no
bit error against fixed expansion in the run. The picked values are kept in
``sweep.OPERATING_C``, and the script reports any point where its pick differs from that
table. It then prints the candidate histogram of every stage at 8x8 64QAM 23 dB and
compares the mean stage load with the budget of 40 candidates.

Run ``python3 dv/model/operating_point.py --full`` for the full study (3,000 channel draws
or 48,000 vectors per point, which took 30 minutes on a shared 8-core machine) or leave
out ``--full`` for a quick check. ``--channels``, ``--seed`` and ``--workers`` override
the run size, the seed (1) and the number of worker processes (8).

The results below were measured with ``python3 dv/model/operating_point.py --full``
(seed 1, 48,000 vectors per point). The load is the count of candidates that a stage
enumerates for one RE, averaged over the REs. The mean is taken over the stages below the
top used level, because the top level always expands the root into M = 8 children.

.. list-table::
   :header-rows: 1

   * - point
     - picked ``C`` (code)
     - bit errors at ``C``
     - bit errors, fixed expansion
     - mean stage load
     - busiest stage
   * - 4x4 QPSK 16 dB
     - 0.5 (8)
     - 0
     - 0
     - 8.00
     - 8.03
   * - 4x4 16QAM 21 dB
     - 0.5 (8)
     - 0
     - 0
     - 8.58
     - 10.06
   * - 4x4 64QAM 26 dB
     - 0.5 (8)
     - 0
     - 0
     - 11.74
     - 14.13
   * - 8x8 QPSK 13 dB
     - 0.5 (8)
     - 0
     - 0
     - 8.00
     - 8.02
   * - 8x8 16QAM 18 dB
     - 0.5 (8)
     - 0
     - 0
     - 8.47
     - 10.04
   * - 8x8 64QAM 23 dB
     - 4.0 (64)
     - 112
     - 112
     - 15.31
     - 15.86

At 8x8 QPSK 13 dB and 8x8 16QAM 18 dB the LLR bytes of ``C`` = 0.5 differ from those of
fixed expansion on 0.33 % and 0.03 % of the REs, with the same hard decisions. At
8x8 64QAM 23 dB every ``C`` below 4.0 changes hard decisions (14 bits at 1.5 to 3.0).

Candidate loads per stage at 8x8 64QAM 23 dB with ``C`` = 4.0 (48,000 REs) follow. Level
15 is the root expansion. The p99 column is the load that 99 % of the REs stay at or
below.

.. list-table::
   :header-rows: 1

   * - level
     - mean
     - p99
     - max
   * - 15
     - 8.00
     - 8
     - 8
   * - 14
     - 15.09
     - 18
     - 34
   * - 13
     - 15.37
     - 28
     - 60
   * - 12
     - 15.62
     - 41
     - 64
   * - 11
     - 15.81
     - 46
     - 64
   * - 10
     - 15.83
     - 47
     - 64
   * - 9
     - 15.86
     - 47
     - 64
   * - 8
     - 15.75
     - 45
     - 64
   * - 7
     - 15.67
     - 44
     - 64
   * - 6
     - 15.53
     - 39
     - 64
   * - 5
     - 15.43
     - 34
     - 64
   * - 4
     - 15.31
     - 25
     - 63
   * - 3
     - 15.22
     - 18
     - 61
   * - 2
     - 15.14
     - 15
     - 57
   * - 1
     - 14.07
     - 14
     - 56
   * - 0
     - 14.02
     - 14
     - 49

The mean load over all 16 stages is 14.86 candidates and the busiest stage averages
15.86, so the budget of 40 candidates per stage is met with a wide margin. In every
stage at least 95 % of the REs need 16 candidates or fewer, which is two batches of 8.
The full histograms are printed by the script.

Accuracy
--------

``dv/model/accuracy.py`` measures the hard-decision BER of the bit-true model at the
operating ``C`` and of QRM-MLD with the thesis' M on the same bits. A positive LLR
decides bit 0. The ratio is the model's error count over the baseline's. A point is met
when the baseline errs and the model makes at most the limit (1.5 at 4x4, 4 at 8x8) times
its errors. A point where the model errs and the baseline does not is a miss. Where
neither detector errs, the ratio is not resolved, and the script reports the point as
unresolved with an upper bound on the BER instead. Every point with fewer than 100 errors
from either detector is named, and misses are printed on a list. The exit status is 1
when there is a miss.

You run the full measurement with ``make accuracy``, which calls
``python3 dv/model/accuracy.py --full`` (3,000 channel draws or 48,000 vectors per point,
the size of the operating-point study). ``python3 dv/model/accuracy.py --quick`` is the
quick mode of a few seconds that the test suite runs. ``--channels``, ``--seed`` and
``--workers`` are also accepted, and ``--point`` (for example ``--point "8x8 64QAM 23 dB"``)
runs the named points only. The bound of an unresolved point is the rule-of-three
bound, the BER below which both detectors lie with 95 % confidence (3 over the bit count).

The results below were measured with ``make accuracy`` at commit ``b4b1241`` (seed 1,
48,000 vectors per point, run as ``accuracy.py --full --workers 3``, 11 minutes on a
shared 8-core machine). The channel draws are those of the operating-point study. The
bit-true model includes the one-half correction of the final size reduction and the QR
column update with the finer projection (numerics document, section "Sorted modified
Gram-Schmidt"). Later commits changed no part of the model that these runs use.

.. list-table::
   :header-rows: 1

   * - point
     - ``C``
     - QRM-MLD M
     - bits
     - model errors
     - QRM-MLD errors
     - ratio
     - limit
     - result
   * - 4x4 QPSK 16 dB
     - 0.5
     - 8
     - 384,000
     - 0
     - 0
     - BER of both below 7.8e-6
     - 1.5
     - unresolved
   * - 4x4 16QAM 21 dB
     - 0.5
     - 16
     - 768,000
     - 0
     - 0
     - BER of both below 3.9e-6
     - 1.5
     - unresolved
   * - 4x4 64QAM 26 dB
     - 0.5
     - 64
     - 1,152,000
     - 0
     - 0
     - BER of both below 2.6e-6
     - 1.5
     - unresolved
   * - 8x8 QPSK 13 dB
     - 0.5
     - 16
     - 768,000
     - 0
     - 0
     - BER of both below 3.9e-6
     - 4
     - unresolved
   * - 8x8 16QAM 18 dB
     - 0.5
     - 64
     - 1,536,000
     - 0
     - 0
     - BER of both below 2.0e-6
     - 4
     - unresolved
   * - 8x8 64QAM 23 dB
     - 4.0
     - 128
     - 2,304,000
     - 0
     - 0
     - BER of both below 1.3e-6
     - 4
     - unresolved

No point is missed, and at every point neither detector erred, so no ratio is resolved.
The table gives the bound instead, and more vectors are needed before a point can be
called met.

The run before the fix (commit ``8999a51``) missed at 8x8 64QAM 23 dB with 103 model
errors and none from QRM-MLD. They fell in 4 REs of draws 2615 and 2627, whose channels
have condition numbers of 135 and 284, and each of those REs lost 24 to 28 of its 48 bits.
The floating-point detector with the same ``M``, ``C`` and LLL made no error on those
draws. Traced unit by unit, the bit-true and floating-point values agreed to rounding up
to the last row of ``Qh``, which was off by 2,100 and 3,400 LSB (a few percent of a unit
vector). The QR column update removed the projection rounded to the .12 format of ``R``,
and that rounding left a part of every earlier unit column in the residual of the last
pivot, whose norm was only about 180 LSB of ``A``. The effective noise on the last
component of ``y0`` was 7 to 9 times the channel noise. With the update using two more
fraction bits, the excess falls to about 2.6 times the noise on the same draws and both
draws decide every bit as the floating-point detector does. The draws are kept as the
directed case ``accuracy_8x8_64qam_23db.json``.

The 8x8 64QAM 23 dB point was also run with seeds 2 and 3 (``accuracy.py --full --workers 2
--point "8x8 64QAM 23 dB" --seed 2``, and the same with ``--seed 3``), 2,304,000 bits each.
With the fix neither detector erred in either run. The model as it was before the fix
(commit ``0ef57ba``) made 199 and 283 errors on the same draws, against none from QRM-MLD,
so these runs do not count towards the target and show only that the fault was not
confined to the two draws of seed 1.

An earlier run, with the QR pivot floor at a diagonal of 2^-5, missed at 8x8 64QAM 23 dB
with 62 model errors and none from QRM-MLD. The errors came from two channel draws that
were flagged rank deficient, because the residual norm of their last pivot fell below that
floor once the columns carried the 64QAM scale, and about 1 % of the PRBs at this point
were floored. The floor now lies below the MMSE term of every column at the sweep points,
and the same channel draws give no error.
