Numerics
========

Teesdale-MIMO computes every LLR with integer arithmetic whose widths, roundings and
saturations are fixed here. The RTL and the bit-true model both implement this document,
so a result that differs in one bit is a defect in one of them, and this document decides
which. The algebra follows the reference thesis on lattice-reduction-aided MIMO detection
(sections 2.4, 3.5, 4.4, 5.4 and 6.3). The widths named here are the constants of
``tdm_pkg``.

Conventions
-----------

All values are two's complement integers with an implied binary point. A format is
written ``sW.F`` (signed, W bits, F fraction bits) or ``uW.F`` (unsigned). A complex value
holds two such parts.

The following operators are used throughout. Nothing else rounds.

.. list-table::
   :header-rows: 1

   * - operator
     - definition
   * - ``rnd(x, k)``
     - ``floor((x + 2^(k-1)) / 2^k)`` for ``k >= 1``, ``x`` for ``k = 0`` and
       ``x * 2^(-k)`` for ``k < 0``. Ties round up (toward plus infinity).
   * - ``fl(x, k)``
     - ``floor(x / 2^k)``, an arithmetic shift right.
   * - ``sat(x, W)``
     - ``x`` clamped to ``[-2^(W-1), 2^(W-1) - 1]``.
   * - ``usat(x, W)``
     - ``x`` clamped to ``[0, 2^W - 1]``.
   * - ``cmul(a, b)``
     - exact complex product, ``(a.re*b.re - a.im*b.im) + j(a.re*b.im + a.im*b.re)``.
   * - ``cmulc(a, b)``
     - exact product with the first operand conjugated, ``conj(a) * b``.

Sums are exact unless a step names a saturation. A saturation applied to a complex value
applies to each part on its own. An intermediate wider than its stated format never
appears in a result, so the RTL may use any width that gives the same integers.

Formats at the unit boundaries
------------------------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - notes
   * - channel ``H[a][l]``, received ``y[a]``
     - s16.12 per part
     - as received on the streams
   * - noise variance ``nvar``
     - u16
     - ``sigma^2 = nvar * 2^-18``, in the units of ``|y|^2``
   * - scaled matrix ``A`` inside tdm_qr
     - s18.14 per part
     -
   * - ``R``, ``R_red``, ``s``, ``s_red``, ``y0``, ``y_red``
     - s18.12 per part
     - ``VAL_W``, ``VAL_FRAC``
   * - ``Qh`` (``Q1^H``), ``Qh_red``
     - s18.16 per part
     - ``QH_W``, ``QH_FRAC``
   * - ``T`` entries
     - s8 per part
     - Gaussian integers
   * - reduced-domain symbols ``v``
     - s10 per real level
     - ``SYM_W``
   * - path and exact metrics
     - u32.20
     - ``MET_W``, ``MET_FRAC``; exact metrics in tdm_llr are wider and signed
   * - reciprocal (``tdm_rcp_t``)
     - ``mant`` u16, ``shift`` s7
     - value ``mant * 2^-(15 + shift)``
   * - regularization constant ``reg``
     - u16.20
     - one per sorted position
   * - LLR gain (``tdm_gain_t``)
     - ``mant`` u23, ``shift`` u6
     - LLR magnitude ``rnd(diff * mant, shift)``
   * - descriptor ``C``
     - u8.4
     - ``C = c / 16``
   * - descriptor LLR scale
     - u8.4
     - scale 1.0 is 16
   * - LLR
     - s8
     - magnitude at most the LLR clip register (127 after reset)

Modulation constants
--------------------

Layer ``l`` carries ``x_l = c_l * s_l`` with ``s_l`` on the odd-integer grid. The lattice
variable is ``u_l = (s_l - (1+j)) / 2``, whose real and imaginary parts lie in
``[-K/2, K/2 - 1]``.

.. list-table::
   :header-rows: 1

   * - modulation
     - code
     - PAM size K
     - bits per layer
     - ``c`` (u16.16)
     - ``c^2`` (u16.16)
   * - QPSK
     - 0
     - 2
     - 2
     - 46341
     - 32768
   * - 16QAM
     - 1
     - 4
     - 4
     - 20724
     - 6554
   * - 64QAM
     - 2
     - 8
     - 6
     - 10112
     - 1560
   * - 256QAM
     - 3
     - 16
     - 8
     - 5026
     - 386

Bit mapping follows TS 38.211 section 5.1. For a layer with ``Qm`` bits ``b0 .. b(Qm-1)``,
the even bits ``b0, b2, ...`` set the real part and the odd bits ``b1, b3, ...`` the
imaginary part. With ``g(b) = 1 - 2b`` and the bits of one part called ``c0, c1, c2, c3``
in order, the part is:

.. list-table::
   :header-rows: 1

   * - modulation
     - real or imaginary part of ``s``
   * - QPSK
     - ``g(c0)``
   * - 16QAM
     - ``g(c0) * (2 - g(c1))``
   * - 64QAM
     - ``g(c0) * (4 - g(c1) * (2 - g(c2)))``
   * - 256QAM
     - ``g(c0) * (8 - g(c1) * (4 - g(c2) * (2 - g(c3))))``

Reciprocal square root
----------------------

``rsqrt(x)`` takes an unsigned integer ``1 <= x < 2^48`` and returns ``(mant, k)`` with
``x^-1/2`` close to ``mant * 2^-(15 + k)``. The same function serves tdm_qr, tdm_lll and
the gain.

1. Let ``p`` be the bit position of the leading one of ``x`` and ``k = fl(p, 1)``.
2. Normalize: ``xn = fl(x, 2k - 14)`` if ``2k >= 14``, else ``xn = x * 2^(14 - 2k)``.
   ``xn`` is u16.14 in ``[1, 4)``.
3. Look up ``y = ROM[fl(xn, 10) - 16]`` from the table below.
4. Run two Newton steps. Each step computes, in order, ``t = rnd(y*y, 15)``,
   ``w = rnd(xn*t, 14)``, ``d = 3*2^15 - w``, ``y = rnd(y*d, 16)`` and finally clamps
   ``y`` to ``[2^14, 2^15]``.
5. Return ``mant = y`` and ``k``.

The table holds ``floor(2^15 / sqrt((2i + 1) / 32) + 0.5)`` for ``i = 16 .. 63``, which is
the following 48 values in order:

32268, 31332, 30474, 29682, 28949, 28268, 27632, 27038, 26481, 25956, 25462, 24994,
24552, 24132, 23733, 23354, 22992, 22646, 22315, 21999, 21695, 21404, 21124, 20855,
20596, 20346, 20106, 19873, 19649, 19431, 19221, 19018, 18821, 18630, 18444, 18264,
18090, 17920, 17755, 17594, 17438, 17285, 17137, 16992, 16851, 16714, 16579, 16448.

The relative error is below ``1e-4`` over the whole input range. The clamp of step 4
never acts: for every normalized input ``xn`` in ``[2^14, 2^16)`` both Newton steps end
inside ``[2^14, 2^15]``, so ``tdm_rsqrt`` has no clamp logic. ``dv/unit/rsqrt`` checks every
such ``xn``.

QR decomposition (tdm_qr)
-------------------------

tdm_qr works on one PRB with ``L`` layers. Columns are kept in their original layer order,
and ``perm[k]`` records the original layer placed at sorted position ``k``.

Extended matrix
~~~~~~~~~~~~~~~

1. For every antenna row ``a < 8`` and layer ``l < L``:
   ``A[a][l] = sat(rnd(H[a][l] * c_l, 14), 18)`` per part.
2. Noise amplitude: if ``nvar = 0`` then ``sig = 0``. Otherwise ``(m, k) = rsqrt(nvar)``
   and ``sig = rnd(nvar * m, 10 + k)``, which is ``sigma`` in u.14.
3. For ``i < L``: ``A[8+i][i] = sat(rnd(sig * c_i, 16), 18) + j0``, and every other entry
   of rows ``8 .. 8+L-1`` is zero.

Sorted modified Gram-Schmidt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every column ``l`` has a norm ``n_l``, the exact sum over all ``8 + L`` rows of
``re^2 + im^2`` (u40.28). Norms are recomputed from the updated columns before each pick.

For ``k = 0 .. L-1``:

1. Pick the remaining column with the smallest norm. Ties go to the lowest original
   index. Set ``perm[k]`` to it and call it ``p``.
2. Floor the pivot. ``NFLOOR = 2^10`` (a diagonal of ``2^-9``). If ``n_p < NFLOOR`` the
   PRB is flagged rank deficient and ``n = NFLOOR``, otherwise ``n = n_p``. The floor lies
   below the MMSE term of every column at the sweep points, so a well-formed channel with
   a nonzero noise variance is never floored.
3. ``(m, e) = rsqrt(n)`` and ``xn`` is the normalized input of that call.
   The diagonal is ``R[k][k] = sat(rnd(xn * m, 31 - e), 18) + j0`` and its reciprocal is
   ``rcp[k] = {mant = m, shift = e - 14}``.
4. The unit column is ``q[row] = sat(rnd(A[row][p] * m, e - 1), 18)`` per part, s18.16.
5. For every remaining column ``c`` (not yet picked), in any order, let
   ``p = sum over rows of cmulc(q[row], A[row][c])`` (exact, .30). Then
   ``r = sat(rnd(p, 18), 18)`` is stored as ``R[k][pos(c)]``, where ``pos(c)`` is the
   sorted position that ``c`` will get. The update uses the projection with two more
   fraction bits, ``rf = rnd(p, 16)`` (s20.14), and every row is updated as
   ``A[row][c] = sat(A[row][c] - rnd(cmul(q[row], rf), 16), 18)`` per part.
6. ``Qh[k][a] = conj(q[a])`` for ``a < 8``.

Entries of ``R`` below the diagonal, and all rows, columns and entries at or above ``L``,
are zero. Their ``rcp`` is ``{0, 0}``.

Derived constants
~~~~~~~~~~~~~~~~~

1. Shift vector, exact sums then saturated: ``s[k] = sat(sum over k2 >= k of
   (R[k][k2].re - R[k][k2].im), 18) + j sat(sum over k2 >= k of
   (R[k][k2].re + R[k][k2].im), 18)``. This is ``R * (1+j)1``.
2. Regularization: ``reg[k] = rnd(nvar * csq_perm[k], 16)``, where ``csq`` is the
   ``c^2`` column of the modulation table. It is ``sigma^2 c^2 / 4`` in metric units.
3. Gain: ``(m, e) = rsqrt(max(nvar, 1))``, ``gsq = rnd(m*m, 15)``,
   ``gain.mant = gsq * llr_scale`` and ``gain.shift = 19 + 2e``.

A PRB erased on input (channel parity or framing) skips the arithmetic. Its state is all
zero apart from the header, and its flags carry the erasure.

Saturation bounds
~~~~~~~~~~~~~~~~~

Most saturations of the QR rules above can never act, because the inputs are bounded:
``|H| <= 2^15``, ``c <= 46341`` (QPSK) and ``nvar < 2^16``. tdm_qr has no saturation logic
for these values and takes their low 18 bits.

.. list-table::
   :header-rows: 1

   * - value
     - largest magnitude
     - reason
   * - ``A[a][l]`` of the extended matrix
     - 92,682
     - ``2^15 * 46341 / 2^14``
   * - ``A[8+i][i]``
     - 5,793
     - ``sig <= 8192`` for every ``nvar``
   * - column norm ``n_l``
     - below ``1.376e11``
     - 16 parts of 92,682 and one of 5,793. A column update removes a projection, so it
       can raise a norm only by its rounding, a few units per step.
   * - ``q[row]``
     - 65,541
     - ``|A[row][p]| <= sqrt(n)``, so ``|q| < sqrt(xn + 1) * m / 64 + 1/2``, and the
       largest value over every ``xn`` is 65,540.8 plus the rounding
   * - ``R[k][k]``
     - below 92,800
     - about ``sqrt(n) / 4``
   * - ``r`` (step 5)
     - below 92,800
     - ``|q| <= 65,544`` as a vector, so ``|r| <= 65,544 * sqrt(n) / 2^18``
   * - ``rf`` (step 5)
     - below 371,200
     - four times ``r``, against the limit of 524,287 of 20 bits

The limit of 18 bits is 131,071, so every bound has a margin of at least 29 %. Only the
column update of step 5 and the shift vector ``s`` can saturate, and the unit testbench of
tdm_qr drives both into saturation in each direction.

The update of step 5 must not use the stored ``r``. Rounded to .12, ``r`` is off by up
to 2 LSB of ``A`` along the unit column ``q``, and that error stays in the residual of
every later column. On an ill-conditioned channel the last pivot has a residual norm of
only a few hundred LSB (about 180 in the two draws of the directed accuracy case, where
the condition numbers of ``H`` are 135 and 284), so its unit column, and with it the last
row of ``Qh``, picks up a few percent of the earlier columns. The effective noise on the
last component of ``y0`` was then 7 to 9 times the channel noise, and 4 REs of those
draws lost 24 to 28 of their 48 bits. With ``rf`` the excess falls to about 2.6 times
the noise on the same draws, and the detector makes no error there.

Complex LLL (tdm_lll)
---------------------

With LLL disabled in the descriptor, ``R_red = R``, ``Qh_red = Qh``, ``s_red = s``,
``rcp_red = rcp`` and ``T = I``.

With LLL enabled, tdm_lll runs the effective variant of the complex LLL of the reference
thesis (section 3.5, Table 3.3) on ``R``. It applies every column operation to ``R_red``
and ``T`` and every row rotation to ``R_red``, ``Qh_red`` and ``s_red``, so that
``R_red = G R T`` with ``G`` unitary and ``Qh_red = G Qh``, ``s_red = G s``. The steps
and their fixed-point rules are listed in the subsection below.

.. _lll-steps:

LLL steps
~~~~~~~~~

tdm_lll keeps its own working copies of the matrices, wider than their output formats.
Every working result is saturated to its width per part, and nothing is rounded to the
output formats before the last step.

.. list-table::
   :header-rows: 1

   * - working value
     - format
     - start value
   * - ``W[j][k]`` (``R_red``)
     - s24.16 per part
     - ``R[j][k] * 2^4``
   * - ``Q[j][a]`` (``Qh_red``)
     - s24.20 per part
     - ``Qh[j][a] * 2^4``
   * - ``S[j]`` (``s_red``)
     - s24.16 per part
     - ``s[j] * 2^4``
   * - ``T[j][k]``, ``Ti[j][k]`` (``T`` and ``T^-1``)
     - s8 per part
     - 1 for ``j = k < L``, otherwise 0
   * - ``rc[j]`` (``rcp_red``)
     - ``tdm_rcp_t``
     - ``rcp[j]``

Indices run from 0 to ``L - 1``. Entries at or above ``L`` stay zero throughout. The
diagonal of ``W`` is real at every step, because the steps below write its imaginary
parts as zero. ``delta`` is the descriptor value in hundredths and ``cap`` the swap cap.

Size reduction
^^^^^^^^^^^^^^

The step ``SR(q, k)``, with ``q < k``, subtracts a Gaussian-integer multiple of column
``q`` from column ``k``.

1. With ``(m, e) = rc[q]`` (``mant`` and ``shift``), the coefficient is
   ``mu.re = sat(rnd(W[q][k].re * m, 31 + e), 16)`` and
   ``mu.im = sat(rnd(W[q][k].im * m, 31 + e), 16)``. This is ``W[q][k] / W[q][q]``
   rounded per part to the nearest integer, ties up.
2. If ``mu = 0`` the step changes nothing.
3. The new values are, for rows ``i <= q``,
   ``W'[i][k] = sat(W[i][k] - cmul(mu, W[i][q]), 24)``, and for every ``j < L``,
   ``T'[j][k] = T[j][k] - cmul(mu, T[j][q])`` and
   ``Ti'[q][j] = Ti[q][j] + cmul(mu, Ti[k][j])``, both exact.
4. Overflow check: if any part of the new column ``T'[.][k]`` or of the new row
   ``Ti'[q][.]`` lies outside ``[-128, 127]``, the step is discarded. ``W``, ``T`` and
   ``Ti`` keep their values from before the step, the overflow flag is set and the
   reduction stops at once (see the end conditions below). Otherwise the new values
   replace the old ones.

Lovasz test
^^^^^^^^^^^

At index ``p``, with ``a = W[p-1][p]``, ``b = W[p-1][p-1].re`` and ``c = W[p][p].re``,
let ``n2 = a.re^2 + a.im^2 + c^2`` (exact, below ``2^48``). The pair fails the test,
and needs a swap, when ``100 * n2 < delta * b^2``. Both sides are exact integers.

Swap and rotation
^^^^^^^^^^^^^^^^^

A swap at index ``p`` uses ``a``, ``b``, ``c`` and ``n2`` of the test that asked for
it, and ``(mb, eb) = rc[p-1]`` and ``(mc, ec) = rc[p]`` from before the swap.

1. ``(m, k) = rsqrt(n2)`` and ``xn`` is the normalized input of that call.
2. New diagonal ``n = rnd(xn * m, 29 - k)``, the value ``sqrt(|a|^2 + c^2)`` in .16.
3. Rotation coefficients, s18.16: ``ga = sat(rnd(a * m, k - 1), 18)`` per part and
   ``gc = sat(rnd(c * m, k - 1), 18)``, which are ``a / n`` and ``c / n``. The
   saturation never applies, and tdm_lll has no logic for it. Each part of ``a``, and
   ``c``, is at most ``sqrt(n2)`` in magnitude, and ``m * 2^-(15 + k)`` is within
   ``1e-4`` of ``n2^-1/2``, so every coefficient is at most ``2^16 * 1.0001 + 1``, which
   is below 65,544 and far from the limit of ``2^17 - 1``.
4. Exchange columns ``p-1`` and ``p`` of ``W`` and of ``T``, and rows ``p-1`` and ``p``
   of ``Ti``.
5. Rotate rows ``p-1`` and ``p`` by ``(1/n) [[conj(a), c], [c, -a]]``. For every column
   ``j`` of ``W``, with ``x = W[p-1][j]`` and ``y = W[p][j]`` after the exchange:
   ``W[p-1][j] = sat(rnd(cmulc(ga, x) + gc * y, 16), 24)`` and
   ``W[p][j] = sat(rnd(gc * x - cmul(ga, y), 16), 24)``, where ``gc * y`` scales both
   parts of ``y``. Then ``W[p-1][p-1] = n + j0`` and ``W[p][p-1] = 0`` replace the
   rotated values of column ``p-1``. The rotated ``W[p][p]`` is ``rnd(gc * b, 16)``, the
   new diagonal ``b*c/n``, real and positive.
6. Apply the same formula, with the same ``ga`` and ``gc``, to rows ``p-1`` and ``p``
   of ``Q`` for every column ``a < 8``, and to ``S[p-1]`` and ``S[p]``, each result
   saturated to 24 bits. ``Q`` keeps its .20 scaling and ``S`` its .16 scaling.
7. Reciprocals: ``rc[p-1] = {mant = m, shift = k - 16}``, which is ``1/n``. For
   ``rc[p]``, which is ``n * (1/b) * (1/c)``, form ``u = rnd(mb * mc, 14)`` and
   ``v = n * u``. With ``t`` the bit position of the leading one of ``v``,
   ``rc[p] = {mant = rnd(v, t - 14), shift = 31 + eb + ec - t}``. The mantissa can
   round up to ``2^15``, which is kept as it is.

Loop and end conditions
^^^^^^^^^^^^^^^^^^^^^^^

The effective variant of the reference thesis (section 3.5, Table 3.3) reduces only the
``(p-1, p)`` entry inside the loop. A swap counter starts at zero.

1. Set ``p = 1``. While ``p < L``:

   a. Run ``SR(p-1, p)``.
   b. Run the Lovasz test at ``p``. If it passes, set ``p = p + 1``.
   c. If it fails and the counter equals ``cap``, the loop ends and the PRB is capped.
      Otherwise swap at ``p``, add one to the counter and set ``p = max(p - 1, 1)``.

2. Final size reduction: for ``k = 1 .. L-1`` in increasing order and, within each
   ``k``, for ``q = k-1`` down to 0, run ``SR(q, k)`` and then the one-half correction
   of the same pair.

The one-half correction removes what the rounded reciprocal ``rc[q]`` can leave behind,
a part of ``W[q][k]`` just above half the diagonal. With ``d = W[q][q].re``, each part
``x`` of ``W[q][k]`` gives the correction part ``sign(x)`` (+1 or -1) when ``2|x| > d``,
and 0 otherwise. A nonzero correction ``mu_c`` is applied once, by steps 3 and 4 of
``SR(q, k)`` with ``mu = mu_c`` and the same saturation and overflow check. An overflow
of the correction ends everything as an ``SR`` overflow does. The loop never runs the
correction. In a PRB that did not overflow, it leaves every part of ``W[q][k]`` with
``q < k`` at ``2|part| <= W[q][q].re``, unless ``SR(q, k)`` left a part above one and a
half diagonals. That can happen with a large coefficient on a diagonal near the pivot
floor, and the single correction then leaves the part above one half.

On the written values the rule reads ``2 |part| <= R_red[q][q] + 1`` for every part of
``R_red[q][k]`` with ``q < k``. The one LSB allows for the rounding of both values to
s18.12 (for example ``W[q][q] = 87`` and ``W[q][k] = 43`` give 5 and 3). A diagonal
whose written value is saturated is outside the rule.

A cap of 0 allows no swap, and the counter never exceeds 255. The cap ends
only the loop, so a capped PRB still gets the final size reduction. An overflow in any
``SR`` step ends everything at once: the loop and the final size reduction are skipped
from there on, and the output is the basis that the last applied step left, which still
satisfies ``W = G R T`` with ``T`` unimodular. For ``L = 1`` nothing runs.

A PRB recomputed after a state parity error runs the loop with the cap
``min(cap, 16)``. When that cap ends the loop, the PRB is capped exactly as with the
descriptor's cap, and a recomputed PRB that needs no more than 16 swaps comes out as
before.

Output
^^^^^^

The state entry receives the following values. Entries with a row or column at or above
``L`` are zero.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``R_red[j][k]``
     - ``sat(rnd(W[j][k], 4), 18)`` per part
   * - ``Qh_red[j][a]``
     - ``sat(rnd(Q[j][a], 4), 18)`` per part
   * - ``s_red[j]``
     - ``sat(rnd(S[j], 4), 18)`` per part
   * - ``rcp_red[j]``
     - ``rc[j]``
   * - ``T[j][k]``
     - ``T[j][k]``
   * - ``R``, ``Qh``, ``s``, ``reg``, ``gain``, ``perm``
     - unchanged from tdm_qr
   * - header flags
     - from tdm_qr, with ``capped`` set when the cap ended the loop or a step overflowed

``Ti`` is not written. With LLL disabled the same output rule applies to the start
values, which gives ``R_red = R``, ``Qh_red = Qh``, ``s_red = s``, ``rcp_red = rcp`` and
``T = I`` (ones for ``j = k < L``). An erased PRB runs no step, and every word of its
entry except the header is zero. A capped loop raises ``EV_LLL_CAP`` and an overflow
raises ``EV_LLL_OVERFLOW``, so a PRB can raise both.

Front end (tdm_search)
----------------------

For every RE that is not erased, with ``y`` the received vector and ``j < L``:

1. ``P[j] = sum over a < 8 of cmul(Qh[j][a], y[a])`` (exact, .28).
2. ``y0[j] = sat(rnd(P[j] - s[j] * 2^16, 17), 18)`` per part, s18.12.
3. ``Pr[j] = sum over a < 8 of cmul(Qh_red[j][a], y[a])`` and
   ``y_red[j] = sat(rnd(Pr[j] - s_red[j] * 2^16, 17), 18)`` per part.

Real level ``2j`` is the real part of sorted component ``j`` and level ``2j+1`` its
imaginary part. Components at or above ``L`` are zero. Erased REs carry zeros.

The front end also sets the effective expansion constant of every RE, ``c_eff = c`` for
an RE that is not tightened and ``c_eff = fl(c, tight_shift)`` for a tightened one.

Search stage
------------

The stage of real level ``i`` (``0 <= i < 2L``) serves layer position ``j = fl(i, 1)``.
Stages at or above ``2L`` pass tokens unchanged. The search starts at level ``2L - 1``
and ends at level 0.

Erased and marker tokens pass every stage unchanged. A token whose bank was loaded as
erased, a token without state and a token whose job an abort has ended leave the stage
with ``erased`` set and every other field unchanged, and the stages below it pass them on
as erased tokens.

Real row
~~~~~~~~

The real-valued row of level ``i`` has, for every level ``k > i`` with ``j2 = fl(k, 1)``
and ``z = R_red[j][j2]``:

.. list-table::
   :header-rows: 1

   * - level ``i``
     - ``k`` even
     - ``k`` odd
   * - even (real part)
     - ``z.re``
     - ``-z.im``
   * - odd (imaginary part)
     - ``z.im``
     - ``z.re``

The diagonal is ``r = R_red[j][j].re`` and its reciprocal ``rcp_red[j]``. The negation is
exact, so ``-z.im`` never saturates.

Survivors
~~~~~~~~~

Each stage receives up to ``M`` survivors sorted by their key, each with a path metric
``pm`` and the symbols ``x[k]`` of the levels above ``i``. The stage at ``i = 2L-1`` ignores the count, metrics and symbols of
the token it receives and starts from one root survivor with ``pm = 0`` and every symbol
zero.

Centre and children
~~~~~~~~~~~~~~~~~~~

For every survivor ``l``:

1. Interference-cancelled value, exact then saturated:
   ``b = sat(y_red[i] - sum over k > i of row[k] * x[k], 20)``, s20.12.
2. Centre: ``cen = sat(rnd(b * rcp.mant, 19 + rcp.shift), 18)``, s18.8.
3. Nearest integer ``x0 = fl(cen + 2^7, 8)``, ties up. Direction ``dir = +1`` if
   ``cen - x0 * 2^8 >= 0``, else ``-1``.
4. Child rank ``t`` has the symbol ``x0`` for ``t = 0``, ``x0 + dir * (t+1)/2`` for odd
   ``t`` and ``x0 - dir * t/2`` for even ``t > 0``, saturated to s10. This is
   Schnorr-Euchner order. A centre at exactly ``.5`` picks the upper integer first.
5. Partial distance: ``e = sat(b - r * x, 20)``, ``ped = fl(e*e, 4)`` and the child's
   metric is ``usat(pm + ped, 32)``.

Child count
~~~~~~~~~~~

``P = min(8, K_max)``, with ``K_max`` the largest PAM size among the job's ``L`` layers.
The root has ``M`` children. In the stages below the top used level, every survivor
``l``, the best one included, has ``P`` children when adaptive expansion is off. When it
is on, the survivor gets ``P - x`` children, where ``x`` counts
the ``k`` in ``1 .. P-1`` for which ``16 * 2L * pm_l > k * (i + 2) * c_eff * pm_0``, with
``pm_0`` the metric of the best survivor. This is the rule of the reference thesis,
section 4.4.1, with ``a(i) = (i+2) / (2L) * C`` multiplied out so that no divide is left.

Enumeration and selection
~~~~~~~~~~~~~~~~~~~~~~~~~

The candidates of one RE are numbered in this order: for child rank ``t = 0, 1, ...``, for
survivor ``l = 0 .. S-1``, the pair ``(l, t)`` if ``t`` is below the child count of
``l``. The position ``q`` in this sequence is the candidate's enumeration index. The
enumerator evaluates 8 consecutive positions a cycle. The watchdog allows at most
``W = max(1, watchdog_limit)`` such batches an RE. Candidates past position ``8W - 1``
are never evaluated and the RE is flagged (watchdog). Position 0, the best survivor's
first child, is always evaluated.

The stage keeps the ``min(M, evaluated)`` candidates with the smallest key
``{metric, q}``, compared as one unsigned number with the metric in the upper bits. They
leave in ascending key order. Each inherits its parent's symbols and adds ``x`` at level
``i``.

The token that leaves the stage carries ``count = min(M, evaluated)`` and the kept
candidates in entries ``0 .. count-1`` of ``metric`` and ``sym``. Entries at or above
``count`` are zero, and so are the symbols of the levels below ``i``. The ``watchdog``
flag is set when the stage cut the RE and is kept once set. Every other field of the
token, ``yred`` included, leaves unchanged.

tdm_llr
-------

For every RE that is not erased, the final list holds ``S`` candidates ``v`` in key order,
where ``S`` is the token's ``count``. Candidate ``n``'s sorted component ``j`` is
``v[j] = x[2j] + j x[2j+1]``. All indices ``j`` and ``k`` below run over ``0 .. L-1``.

1. Back-mapping: ``u[j] = sum over k < L of cmul(T[j][k], v[k])`` (exact).
2. Clipping: with ``K`` the PAM size of layer ``perm[j]``, each part of ``u[j]`` is
   clamped to ``[-K/2, K/2 - 1]``. Every clamped part adds one to the RE's clip count,
   over all candidates of the list. The RE is flagged clipped when the count is not zero.
3. ``s[j] = 2 u[j] + (1+j)``, from the clipped ``u``. Steps 4 and 6 also use the
   clipped ``u`` and this ``s``.
4. Exact metric: ``e[j] = y0[j] - sum over k >= j of cmul(R[j][k], u[k])``, with both
   parts then saturated to 20 bits. ``d = sum over j < L of (fl(e.re^2, 4) +
   fl(e.im^2, 4)) - sum over j < L of reg[j] * |s[j]|^2`` (exact, signed).
5. The best candidate has the smallest ``{d, n}``.
6. Bits: sorted position ``j`` holds layer ``perm[j]``. Its bits are read from ``s[j]``
   with the mapping of the modulation table.
7. LLR of each bit: ``beta`` is the best candidate's bit. ``d_other`` is the smallest
   ``d`` over the candidates whose bit differs. If there is none, the magnitude is the LLR
   clip. Otherwise ``diff = usat(d_other - d_best, 27)`` and the magnitude is
   ``min(clip, max(1, rnd(diff * gain.mant, gain.shift)))``. The LLR is plus the
   magnitude for ``beta = 0`` and minus it for ``beta = 1``. Step 7 holds for any gain
   shift from 0 to 33, although tdm_qr gives shifts from 19 to 33 only.

The saturation of ``diff`` changes no LLR for a gain that tdm_qr writes. Such a gain has a
mantissa of 0 or of at least ``2^13`` (``gsq >= 2^13`` and a scale of at least 1) and a
shift of at most 33, so ``diff = 2^27 - 1`` already gives a magnitude of at least 128,
which is above every LLR clip. A limit of ``2^26 - 1`` would give 64 at the smallest gain.
For a gain outside that set, such as a mantissa of 1 in a unit test, the saturation is
part of the rule and can lower a magnitude. It keeps the product at 27 by 23 bits, which
tdm_llr forms from nine partial products of 9 by 8 bits.

LLR bytes are ordered by original layer and, within a layer, by bit. Byte ``n`` of the
RE is the ``n``-th LLR in this order, and bytes at or above ``B`` (the sum of the bits per
layer) are zero. An erased RE has the same byte count, every byte zero and a clip count
of zero.
