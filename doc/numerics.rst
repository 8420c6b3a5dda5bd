..
   ===========================================================================
   numerics.rst
   Number formats, rounding and weight arithmetic
   ===========================================================================

##########################################
Ivinghoe-MIMO Numerics Specification
##########################################

1. Overview
===========

The weight engine computes, for every unmuted group, the regularized
zero-forcing downlink weights ``W`` and the MMSE uplink weights ``V`` of the
active own layers in fixed point. Every value is an integer with a block
exponent that is known from the group and the steps below, so a transaction
model that follows this document matches the RTL bit for bit. The ports, the
registers and the apply array arithmetic are specified in the Ivinghoe-MIMO
Interface Specification.

The group is solved in the following order.

1. The own rows ``h`` and the neighbor rows of the group sit in the row file
   of the vector engine (section 3).
2. ``ivm_orth`` forms an orthonormal basis ``Q`` of the neighbor rows and
   drops dependent directions (section 13).
3. ``ivm_proj`` replaces every own row by its projection
   ``H_p = H - (H Q^H) Q`` in place, scaled by a power of two, and flags
   collapsed layers (section 14). From here on ``h`` denotes the projected
   rows and ``E`` their exponent.
4. ``ivm_gram`` forms ``G = h h^H`` and the two regularization terms
   (section 4).
5. ``ivm_chol`` factors ``G + alpha I`` (downlink) and ``G + sigma^2 I``
   (uplink) with the reciprocal square root of section 5 (section 6).
6. ``ivm_solve`` measures the largest lane of every own row, runs the
   forward and backward substitutions on the row file for both sets
   (section 7), normalizes the downlink set (section 8), forms
   the uplink gains (section 9) and writes the weight store (section 10).

Steps 2 and 3 run only for an unmuted group with at least one active layer
and at least one neighbor row. Otherwise the own rows are used as loaded, so
``H_p = H``.

1.1 Conventions
---------------

``K`` is the number of active layers of the group (the set bits of
``own_mask``), and layer ``k`` (0 to ``K - 1``) is the ``k``-th set bit in
ascending order. ``N`` is ``NUM_ANT``. Row ``k`` of the channel matrix ``H``
(``K x N``) is the channel of layer ``k`` over the antennas, after the
projection (``H_p``, equal to ``H`` with an empty nulling set).

The weight sets are defined as follows.

* Downlink: ``W = H_p^H (G + alpha I)^-1`` (``N x K``). User ``k`` receives
  ``r_k = sum_a H[k][a] y[a]`` with ``y = W x``.
* Uplink: the antennas receive ``s[a] = sum_k H[k][a] x_k + n[a]``, and
  ``V = (G + sigma^2 I)^-1 H_p`` (``K x N``). The apply array forms
  ``z_k = sum_a conj(V[k][a]) s[a]``.
* Uplink gain and error: ``mu_k = [V H_p^H]_kk`` and
  ``e_k = 1 - mu_k = sigma^2 [(G + sigma^2 I)^-1]_kk``.

1.2 Integer operators
---------------------

The operators below are used throughout. All arithmetic is on unbounded
integers unless a width is named, and ``>>`` on a signed value is an
arithmetic shift (floor).

.. list-table:: Integer operators
   :header-rows: 1

   * - Operator
     - Definition
   * - ``rnd(x, n)``
     - ``x`` for ``n = 0``, otherwise ``(x + 2^(n-1)) >> n``, which rounds
       half up
   * - ``sat(x, w)``
     - ``x`` clamped to ``[-2^(w-1), 2^(w-1) - 1]``
   * - ``sats(x, w)``
     - ``x`` clamped to ``[-(2^(w-1) - 1), 2^(w-1) - 1]``
   * - ``bitlen(x)``
     - for ``x >= 1`` the smallest ``n`` with ``x < 2^n``, and 0 for
       ``x = 0``
   * - ``even(n)``
     - ``n + (n mod 2)``
   * - ``conj(c)``
     - ``(re, -im)``

``rnd``, ``sat`` and ``sats`` act on the real and imaginary parts of a
complex value separately. A complex product ``c a`` is formed exactly as
``(c.re a.re - c.im a.im, c.re a.im + c.im a.re)`` before any rounding.

2. Channel Rows
===============

The ingest normalizes every group as specified in the Ivinghoe-MIMO
Interface Specification (sections 5.5 and 5.6), so that the own channel in the
units of ``s_chan`` (a sample times ``2^row_exp``) equals ``h x 2^E``. ``h`` is
the normalized integer, with every magnitude below ``2^15``, and ``E`` is
``group_exp``. Each neighbor row is normalized on its own, with its largest
magnitude in ``[2^13, 2^14]``. The neighbor shifts are not passed on. The
basis of section 13 is scaled to a unit norm, its span does not change when a
neighbor row is scaled, and the rank test of section 13.3 compares each row
with its own power, so the scale of a neighbor row shows only in the rounding.

The load phase places each component sign-extended into an 18-bit lane, and
own user ``u`` of the group goes to row ``ROW_OWN0 + u`` or ``ROW_OWN1 + u``,
selected by the copy bit of the job. Rows are sparse by user index. The
working rows of layer ``k`` are ``ROW_DL + k`` and ``ROW_UL + k``, dense by
layer index.

3. Vector Engine Operations
===========================

A row holds ``N`` lanes, and lane ``l`` holds one complex value with an
18-bit signed real and imaginary part. ``a`` is the row named by ``row_a``,
``b`` the row named by ``row_b`` and ``w`` the row named by ``row_w``. The
coefficient ``c`` is
``(coef_re, coef_im)`` and ``s`` is ``shift``. Every operation of a request
acts on all ``N`` lanes, except ``VOP_WRITE`` and ``VOP_READ``, which act on
lanes ``16 quarter`` to ``16 quarter + 15``.

The operations are listed below.

.. list-table:: Vector engine operations
   :header-rows: 1

   * - Operation
     - Reads
     - Writes
     - Result, for every lane ``l``
   * - ``VOP_DOT``
     - ``a``, ``b``
     - none
     - ``dot = sum_l a[l] conj(b[l])``, exact, in ``dot_re`` and ``dot_im``
   * - ``VOP_UPDATE``
     - ``a``, ``b``
     - ``b``
     - ``b[l] = sat(b[l] - rnd(c a[l], s), 18)``
   * - ``VOP_SCALE``
     - ``a``
     - ``b``
     - ``b[l] = sat(rnd(c a[l], s), 18)``
   * - ``VOP_POWER``
     - ``a``
     - accumulators
     - ``acc[l] = |a[l]|^2`` when ``first`` is set, otherwise
       ``acc[l] = acc[l] + |a[l]|^2``
   * - ``VOP_WRITE``
     - none
     - ``b``
     - lanes of the quarter take ``data``
   * - ``VOP_READ``
     - ``a``
     - none
     - lanes of the quarter returned in ``data``
   * - ``VOP_COPY``
     - ``a``
     - ``b``
     - ``b[l] = a[l]``
   * - ``VOP_CMUL``
     - ``a``, ``b``
     - ``w``
     - ``w[l] = sat(rnd(a[l] conj(b[l]), s), 18)``

The rules below complete the table.

* ``rnd`` and ``sat`` follow the exact complex product. ``row_a`` may equal
  ``row_b``, in which case ``VOP_SCALE`` scales in place and ``VOP_UPDATE``
  reads the row before the write.
* ``VOP_DOT`` is exact. Its magnitude is below ``2^(35 + log2 N)``, which
  fits the signed 48-bit ``dot_re`` and ``dot_im``. ``a`` is not conjugated
  and ``b`` is.
* ``|a[l]|^2`` is ``re^2 + im^2``, exact. The accumulators are unsigned and
  ``VEC_POWER_W`` (40) bits wide, one per lane, and are kept between
  requests. The response of a ``VOP_POWER`` request with ``last`` set carries
  ``power_max``, the largest accumulator over the ``N`` lanes after that
  request. Callers keep the sum of one sweep below ``2^40``.
* ``data`` holds 16 lanes. Lane ``i`` of the quarter is ``data[36 i +: 36]``,
  with the real part in bits 17:0 and the imaginary part in bits 35:18.
* ``first`` and ``last`` matter only to ``VOP_POWER``. ``coef_re`` and
  ``coef_im`` matter only to ``VOP_UPDATE`` and ``VOP_SCALE``, and ``shift``
  only to these two and ``VOP_CMUL``.
* ``VOP_CMUL`` is the lane-wise product of ``a`` with the conjugate of ``b``,
  formed exactly as ``(a.re b.re + a.im b.im, a.im b.re - a.re b.im)``, then
  rounded and saturated like ``VOP_SCALE``. The lane multipliers take
  ``a`` and ``b`` as for ``VOP_DOT``, one product per multiplier, and the
  result is written as for ``VOP_SCALE``. ``row_w`` may equal ``row_a`` or
  ``row_b``.
* ``row_w`` names the written row of ``VOP_CMUL`` only. Every other operation
  writes ``b`` and ignores ``row_w``, and its requester sets it to 0.
* The response of ``VOP_UPDATE``, ``VOP_SCALE`` and ``VOP_CMUL`` carries
  ``sat``, set when ``sat`` of the table changed the real or imaginary part
  of any lane. It is zero for every other operation.
* Every accepted request (``valid`` and ``ready`` high in one cycle) gives
  exactly one response with its ``tag`` and ``op``, and responses return in
  request order. A response of an operation that writes a row is given no
  earlier than the write. Response fields that the operation does not define
  are don't care.
* An operation that reads a row waits until every earlier write of that row
  has taken place, and an operation that writes a row waits until every
  earlier read of that row has taken place. The result of any sequence of
  requests is therefore that of executing them one at a time in order.

4. Gram Matrix
==============

``ivm_gram`` sends the upper triangle of ``G = h h^H`` over the active layers
on ``gram_o``, as ``G[k][j] = sum_a h_k[a] conj(h_j[a])`` for
``0 <= k <= j < K``. This is ``VOP_DOT`` with ``row_a`` the own row of layer
``k`` and ``row_b`` that of layer ``j``, so every entry is exact. Entries
come in row-major order, ``(0, 0)``, ``(0, 1)`` and so on to
``(K - 1, K - 1)``, one entry per valid cycle with any gaps. ``first`` marks
``(0, 0)`` and ``last`` marks ``(K - 1, K - 1)``. ``row`` and ``col`` are
``k`` and ``j``. Diagonal entries have ``im = 0``.

Every entry carries the header below. The regularization terms are
programmed in the descriptor at the scale of the channel estimates, that is
in squared ``s_chan`` units, as unsigned numbers with 16 fraction bits
(``dl_reg = 65536`` is 1.0). They follow ``G`` into the normalized units by
twice the group exponent. The fraction bits let a noise term well below one
squared unit be set for estimates near unit scale.

.. list-table:: Gram header
   :header-rows: 1

   * - Field
     - Value
   * - ``num_layer``
     - ``K``
   * - ``dl_reg``
     - ``alpha = scale(dl_reg of the descriptor)``
   * - ``ul_noise``
     - ``sigma^2 = scale(ul_noise of the descriptor)``

``scale(t)`` of an unsigned 32-bit term ``t`` uses ``r = -2E - 16``. For
``r >= 0`` it is ``t 2^r``, and for ``r < 0`` it is ``rnd(t, -r)``. The
result is limited to ``2^47 - 1``. With 18-bit lanes every diagonal entry is
below ``2^42``, so ``G[k][k] + alpha`` and ``G[k][k] + sigma^2`` fit in 48
unsigned bits.

A muted group has no Gram matrix. Its solve job writes only the side entry
and takes no factorization.

5. Reciprocal Square Root
=========================

``ivm_rsqrt`` returns, for an unsigned input ``x`` of up to 48 bits, a
mantissa ``y`` and an exponent ``k`` with ``1 / sqrt(x) ~ y 2^(-16-k)``.
``y`` is unsigned Q1.16 in ``[2^16, 2^17 - 1]``. The steps are exact in
integers.

1. ``k = even(bitlen(x)) / 2``, so that ``x / 4^k`` lies in ``[0.25, 1)``.
2. ``m = x 2^(17-2k)``, truncated when ``2k > 17``. ``m`` lies in
   ``[2^15, 2^17)``.
3. ``y0 = TABLE[m >> 8]``, with the table below.
4. ``u = (m y0) >> 16``.
5. ``p = (u y0) >> 17``.
6. ``t = 3 x 2^16 - p``.
7. ``y = min((y0 t + 2^16) >> 17, 2^17 - 1)``.

Steps 4 to 7 are one Newton step ``y0 (3 - x y0^2) / 2``. The table has 384
entries for indices 128 to 511.

``TABLE[i] = round(2^16 sqrt(512 / (i + 0.5)))``, rounded half up in exact
arithmetic. The table is produced by a script in the repository, and every
entry lies in ``[65568, 130817]``.

For ``x = 0`` the result is ``y = 2^17 - 1`` and ``k = 0``. No step of this
document feeds zero to a result that is used, except where stated.

6. Cholesky Factorization
=========================

``ivm_chol`` factors both matrices of a group with the same steps, each with
its own term ``r`` (``alpha`` for the downlink set, ``sigma^2`` for the uplink
set).

6.1 Block normalization
-----------------------

``A[k][k] = G[k][k] + r`` and ``A[k][j] = G[k][j]`` for ``k < j``. With
``D = max_k A[k][k]``, the block shift of the set is
``sh = 2 ceil((bitlen(D) - 34) / 2)``, an even number that may be negative.
Each stored part is normalized to ``An = A >> sh`` for ``sh >= 0`` (floor) and
``An = A 2^(-sh)`` otherwise, so ``D`` normalizes below ``2^34``. The lower
entries are ``An[i][j] = conj(An[j][i])``, taken after the normalization.

6.2 Columns
-----------

The pivot floor is ``f = max(PIVOT_FLOOR, 1)``, in the units of ``An``. The
columns ``j = 0 .. K - 1`` are computed in order.

1. ``d = An[j][j] - sum_{m<j} |L[j][m]|^2``.
2. When ``d < f``, ``d`` is replaced by ``f`` and the pivot counts as a
   floor hit.
3. ``(y_j, k_j) = rsqrt(d)``.
4. For every ``i > j``,
   ``s = An[i][j] - sum_{m<j} L[i][m] conj(L[j][m])``, exact.
5. ``L[i][j] = sats(rnd(sats(rnd(s, k_j), 18) y_j, 16), 18)``.

``L`` holds 18-bit complex entries below the diagonal and ``1 / L[j][j]`` as
``y_j 2^(-16-k_j)``. The diagonal itself is not kept. Symmetric saturation
keeps ``conj(L)`` inside 18 bits.

The outputs of a set are ``L``, ``y_j``, ``k_j``, ``sh``, the prescale
``pre`` of section 7.1 and the number of floor hits. Layer ``k`` is collapsed when ``G[k][k] = 0``. Its row of ``h``
is zero, so its rows of ``L`` and of both solutions are exactly zero.
``kmin`` is the smallest ``k_j`` over the layers that are not collapsed, and
17 when every layer is collapsed. ``pivot_hits_o`` gives the floor hits of
both sets for each finished group.

7. Triangular Solves
====================

Both sets run the same steps on their own working rows ``R_k``
(``ROW_DL + k`` or ``ROW_UL + k``), with ``L``, ``y``, ``k``, ``sh`` and
``kmin`` of that set: a prescale, the forward substitution, a headroom shift
and the backward substitution. Every step is a ``VOP_SCALE`` or
``VOP_UPDATE`` on whole rows, so each lane (antenna) is solved on its own.
The uplink set raises the prescale of each row according to the largest lane
of its own row, and repeats its forward pass in the rare case that this
clips a lane.

7.1 Prescale
------------

``D`` is the largest diagonal entry of ``A`` of the set (section 6.1), before
the block normalization. The set prescale exponent is
``pre = floor((33 - bitlen(D)) / 2)``. It equals ``-sh/2`` when ``bitlen(D)``
is odd and ``-sh/2 - 1`` when it is even, and it keeps ``2^pre sqrt(D)`` below
``2^16.5``.

Before the uplink set is prescaled, the row peak ``P_k`` of every layer is
taken as ``power_max`` of one ``VOP_POWER`` request on the own row of layer
``k`` alone, with ``first`` and ``last`` both set, in ascending ``k``.
``P_k`` is the largest lane power ``|h_k[a]|^2`` of the row. Its exponent is
``q_k = floor((32 - bitlen(P_k)) / 2)``, the largest ``q`` with
``2^(2q) P_k < 2^32``, and it lies between -2 and 16.

The uplink set gives row ``k`` the gain ``g_k = min(max(q_k - pre, 0), 2)``
when ``P_k > 0`` and ``g_k = 0`` when ``P_k = 0`` (a collapsed layer). The
downlink set gives every row ``g_k = 0``. The row prescale exponent
is ``pre_k = pre + g_k``, which never exceeds 16. ``R_k`` is set to
``h_k 2^pre_k`` by ``VOP_SCALE`` with ``a`` the own row of layer ``k``. The
coefficient is ``c = (2^pre_k, 0)`` with ``s = 0`` for
``pre_k >= 0``, and ``c = (1, 0)`` with ``s = -pre_k`` otherwise. When the
calibration enable of the group is set, the downlink set uses the calibrated
prescale of section 15.2 in place of this ``VOP_SCALE``.

The gain raises the largest lane of a row by up to two bits, towards
``[2^15, 2^16)`` in magnitude, where ``pre`` alone leaves a Rayleigh row near
``2^14``. The forward partial sums are rounded in units of the prescaled row,
so the gain lowers their rounding error by the same factor.

7.2 Substitutions
-----------------

The shifts of a set are listed below.

.. list-table:: Solve shifts
   :header-rows: 1

   * - Shift
     - Value
   * - forward scale of row ``j``
     - ``fs_j = k_j + sh/2 + pre_j``
   * - forward update of row ``i``
     - ``fu_i = 16 - pre_i - sh/2``
   * - headroom
     - ``hs = 4``
   * - backward exponent
     - ``Fb = max(14 + kmin, 16) - sh/2``
   * - backward scale of row ``j``
     - ``bs_j = 28 - sh/2 + k_j - Fb``
   * - backward update
     - ``bu = Fb - 12 + sh/2``

``fs_j`` is never negative, because ``sh/2 + pre`` is 0 or -1, ``g_j`` is not
negative and ``k_j`` is at least 1. ``fu_i`` is at least 14.

Forward substitution solves ``Ln Y = h`` with ``Ln Ln^H = An``. For ``j``
from 0 to ``K - 1``:

1. ``VOP_SCALE`` of ``R_j`` in place with ``c = (y_j, 0)`` and ``s = fs_j``.
2. For every ``i > j``, ``VOP_UPDATE`` with ``a = R_j``, ``b = R_i``,
   ``c = L[i][j]`` and ``s = fu_i``.

``R_k`` then holds ``Y_k 2^(16 - sh/2)``, whatever its gain.

When at least one row of the uplink set has ``g_k > 0`` and the response of
any ``VOP_SCALE`` or ``VOP_UPDATE`` of the prescale or of the forward
substitution of that set carries ``sat``, the prescale and the forward
substitution of that set are run once more from the start, with ``g_k = 0``
for every row. A pass in which every ``g_k`` is already 0 is not repeated,
because the repeat would give the same rows. The clipped pass is issued to its end, and the
repeat is issued only after every response of that pass has returned. The
own rows are never written by the solve, so the repeat starts from the same
``h``. The responses of the repeat do not start another one, so the set is
repeated at most once, and its result is then that of the prescale ``pre``
for every row. The downlink set is never repeated.

Every ``R_k`` is then scaled in place by ``VOP_SCALE`` with ``c = (1, 0)``
and ``s = hs``, so that it holds ``Y_k 2^(12 - sh/2)``.

Backward substitution solves ``Ln^H X = Y``. For ``j`` from ``K - 1`` down to
0:

1. ``VOP_SCALE`` of ``R_j`` in place with ``c = (y_j, 0)`` and ``s = bs_j``.
2. For every ``i < j``, ``VOP_UPDATE`` with ``a = R_j``, ``b = R_i``,
   ``c = conj(L[j][i])`` and ``s = bu``.

``R_k`` then holds ``T_k = X_k 2^Fb``, with ``X = An^-1 h``.

The updates of one step may be issued in any order, because they write
different rows. ``ivm_solve`` interleaves the operations of the two sets and
issues the measurements of sections 8 and 9 as soon as their rows are final.
The headroom shift of the uplink set is issued only after every response of
its forward pass has returned, because the repeat depends on them. The results
equal those of the order given here, because every row sees its own
operations in this order and the sums of a power sweep are exact. The power
accumulators of section 3 are shared, so the downlink sweep of section 8 runs
from its ``first`` to its ``last`` request with no other ``VOP_POWER``
request between them, and each row peak request of section 7.1 and each
uplink request of section 9 stands alone.

7.3 Lane bounds
---------------

The factor represents ``An' = Ln Ln^H``, which is ``An`` plus a non-negative
diagonal from the floor hits. Because ``An' - h h^H 2^-sh`` is positive
semidefinite, the column ``Yh_a = Y_a 2^(-sh/2)`` of one lane ``a`` satisfies
``|Yh_a|^2 = h_a^H An'^-1 h_a 2^-sh <= 1``. The bounds below follow for every
lane, in exact arithmetic on the computed factor.

.. list-table:: Lane bounds of the solve
   :header-rows: 1

   * - Value
     - Bound
     - Limit kept
   * - row peaks ``P_k``
     - ``|h_k[a]|^2`` of 18-bit lanes
     - below ``2^35``, within the 40-bit ``power_max``
   * - prescaled rows ``h_k 2^pre_k``
     - ``|h_k[a]| <= sqrt(G[k][k]) <= sqrt(D)`` for ``g_k = 0``, and
       ``|h_k[a]| 2^pre_k <= sqrt(P_k) 2^q_k`` for ``g_k > 0``
     - below ``2^16.5``, for every channel
   * - forward partial sums of row ``i``
     - the partial sum is ``2^pre_i sum_{m=j..i} Ln[i][m] Y_m[a]``, at most
       ``2^pre_i sqrt(An'[i][i] 2^sh) |Yh_a|``
     - below ``2^(16.7 + g_i)`` for every channel, with a floor of at most
       ``2^30``, so below ``2^17`` for ``g_i = 0`` (every downlink row and
       every row of a repeated pass)
   * - forward rows
     - ``|Yh_k[a]| <= 1``
     - ``2^16`` before and ``2^12`` after the headroom shift, for every
       channel
   * - backward partial sums of row ``i``
     - with ``v`` column ``i`` of ``Ln`` cut to rows ``i`` to ``j - 1``,
       the sum is ``v^H X_a`` and
       ``|v^H X_a|^2 <= v^H An'^-1 v <= 1 + cond(An')``, in units of ``Y``
     - ``2^12 sqrt(1 + cond(An'))``, below ``2^17`` for
       ``cond(An') < 1023``
   * - backward rows
     - ``|T_k[a]| <= 2^15 sqrt(d_min [An'^-1]_kk) |Yh_a|``
     - below ``2^17`` while ``d_min [An'^-1]_kk < 16``

The partial sums after ``j`` forward columns follow from
``h_i = sum_{m<=i} Ln[i][m] Y_m`` and the Cauchy-Schwarz inequality. For the
backward sums, ``Ln^-1 v`` is ``e_i`` followed by ``-Ln22^-1 Ln21 e_i``, where
``Ln22`` is the factor of the Schur complement, whose smallest eigenvalue is
at least that of ``An'``. Without floor hits ``cond(An')`` is at most that of
``G``, because the regularization only lowers it. Every channel of the class
of section 12 (``cond(h) < 30``, so ``cond(G) < 900``) therefore keeps every
lane of the prescale and of the backward partial sums inside 18 bits. The
backward rows can exceed their bound only where the smallest pivot ``d_min``
lies far above the smallest eigenvalue and one antenna carries most of the
weak direction (``|Yh_a|`` near 1).

The forward partial sums of a row with ``g_i > 0`` are not bounded inside 18
bits. They start below ``2^16`` and exceed the largest lane of ``h_i 2^pre_i``
only by the part that the earlier rows take out of that lane, which the
bound allows to reach ``2^(16.7 + g_i)`` where one antenna carries most of a
direction. On the 3,036 groups of the class in ``make accuracy-tail`` no
forward lane clipped, so no uplink pass was repeated. A pass that clips a lane
is repeated with ``g = 0``, so a clipped lane of the first pass never reaches
the weights. The repeat can clip only
where the bound at ``g = 0`` fails as well, which needs ``|Yh_a| > 1`` (see
below).

The margins cover the rounding of the steps, a few units of the last place
per operation. Outside the class the backward bounds do not hold. An
unregularized set that is singular to within the rounding of its factor can
also break ``|Yh_a| <= 1``, because ``An'`` then no longer dominates
``h h^H``.

7.4 Saturation count
--------------------

Every ``VOP_SCALE`` and ``VOP_UPDATE`` response carries ``sat``, set when the
result clipped a lane part of the written row (section 3). The weight engine
reports each solve response with ``sat`` set in its status, and
``CNT_SOLVE_SAT`` counts them (Ivinghoe-MIMO Interface Specification,
section 3). The count of a group includes every clipped operation of both
uplink forward passes when the pass was repeated, and the downlink
normalization and the common factor of section 8, which cannot clip. A group
whose only clipped operations lie in a repeated pass has the weights of the
prescale ``pre``, so a nonzero count does not by itself mean that a weight
depends on a clipped lane.

The responses of ``ivm_orth`` and ``ivm_proj`` with ``sat`` set are reported
in the same way and counted by ``CNT_BASIS_SAT``. With ``RANK_THRESHOLD`` at
its reset value or above, the basis meets the bound of section 13.6, and rows
normalized as in section 2 stay within the bounds of sections 13.1 and 14.
``CNT_BASIS_SAT`` must then read zero. A lower threshold (0, for example) can
keep the rounding residue of a dependent neighbor row as a basis row. The
basis is then not orthonormal, and the projection of section 14 can clip.

7.5 Operation count and schedule
--------------------------------

The solve of an unmuted group with ``K`` active layers issues the requests
listed below to the vector engine. The count does not depend on the number
of neighbor rows, because the basis and the projection run before the solve.

.. list-table:: Solve requests of one group
   :header-rows: 1

   * - Step
     - Section
     - Requests
   * - row peaks
     - 7.1
     - ``K``
   * - prescale, forward, headroom and backward of both sets
     - 7.1, 7.2
     - ``2 K^2 + 6 K``
   * - a repeated uplink forward pass
     - 7.2
     - ``(K^2 + 3 K) / 2``
   * - downlink layer powers, normalization and power sweep
     - 8
     - ``3 K``
   * - common factor, only when ``pmax > PL``
     - 8
     - ``K``
   * - uplink gains and lane peaks
     - 9
     - ``2 K``
   * - weight reads of both sets
     - 10
     - ``K N / 8``

Without a repeat and with a common factor of one, a group therefore issues
``2 K^2 + 12 K + K N / 8`` requests, which is 832 at ``N = 64`` and
``K = 16`` and 88 at ``N = 16`` and ``K = 4``. A muted group issues none.

The issue order of the solve is fixed, so the length of a solve is fixed as
well when the vector engine accepts every request that its hazard rules
allow. The table below gives the cycles from the cycle in which the solve
takes the factorization of its group to ``done_o``, for groups at the preset
maximum of layers with a common factor of one.

.. list-table:: Solve cycles per group
   :header-rows: 1

   * - ``N``
     - ``K``
     - Uplink pass
     - Requests
     - Cycles
   * - 64
     - 16
     - not repeated
     - 832
     - 919
   * - 64
     - 16
     - repeated
     - 984
     - 1,131
   * - 16
     - 4
     - not repeated
     - 88
     - 153

A repeat therefore adds 212 cycles to a group at ``N = 64`` and ``K = 16``,
152 of them for its requests.

``dv/tests/engine/test_solve_schedule.py`` compares the requests and the
cycles of every group with this table on the weight engine of each preset,
with no tolerance. Its repeated groups carry two flat rows, one with an
antenna turned against it, beside Rayleigh rows and 8 neighbor rows. A change of the issue rules of ``ivm_solve`` that moves
either figure must change the table.

8. Downlink Weights
===================

The downlink set ``T_k`` (rows ``ROW_DL + k``) is a scaled ``W^H``. It is
normalized to unit power per layer, then scaled by one common factor for the
antenna power limit. Antennas are never scaled separately, because that would
break the nulls.

1. ``P_k = dot_re`` of ``VOP_DOT`` with ``a = b = R_k``.
2. ``VOP_SCALE`` of ``R_k`` in place with ``c = (yP, 0)`` and ``s = kP``,
   where ``(yP, kP) = rsqrt(P_k)``. For ``P_k = 0`` the coefficient is
   ``(0, 0)`` with ``s = 0``. ``R_k`` then holds ``U_k`` with
   ``sum_a |U_k[a]|^2 ~ 2^32``, so ``2^16`` stands for 1.0.
3. ``pmax`` is ``power_max`` of one ``VOP_POWER`` sweep over ``R_0`` to
   ``R_{K-1}`` (``first`` on ``R_0``, ``last`` on ``R_{K-1}``), the largest
   antenna power in units of ``2^32``.
4. The limit is ``PL = DL_POWER_LIMIT 2^18``. ``DL_POWER_LIMIT`` is unsigned
   Q2.14, so its reset value 0x4000 allows an antenna the power of one
   unit-power layer.
5. The common factor ``cb`` (Q1.16) is ``2^16`` when ``pmax <= PL``.
   Otherwise it is computed as follows, with ``(yl, kl) = rsqrt(DL_POWER_LIMIT)``
   and ``(yp, kp) = rsqrt(pmax)``.

   * ``s2 = (DL_POWER_LIMIT yl) >> (kl + 8)``, which is
     ``sqrt(DL_POWER_LIMIT) 2^8``.
   * ``cb = min(rnd(s2 yp, kp - 1), 2^16)``.

6. ``VOP_SCALE`` of every ``R_k`` in place with ``c = (cb, 0)`` and
   ``s = 16``. ``R_k`` then holds ``Z_k``.
7. With ``Pq = min(pmax, PL)``, the quantization shift is
   ``qd = max(0, ceil((bitlen(Pq) - 22) / 2))`` and the exponent is
   ``dl_exp = qd - 5``.
8. The mantissa of antenna ``a`` and layer ``k`` is
   ``w.re = sat(rnd(Z_k[a].re, qd), 12)`` and
   ``w.im = sat(-rnd(Z_k[a].im, qd), 12)``, the conjugate of the row.

The weights then satisfy ``W[a][k] ~ w 2^(dl_exp - 11)`` with
``sum_a |W[a][k]|^2 = 1`` before the common factor. A collapsed layer has
``P_k = 0`` and zero weights, and it adds nothing to ``pmax``. The downlink
weights do not depend on ``E``. With calibration enabled, ``W[a][k]`` is
the weight of antenna ``a`` multiplied by ``c_a`` (section 15), and steps 1
to 8 run unchanged on the calibrated rows.

9. Uplink Weights
=================

The uplink set ``T_k`` (rows ``ROW_UL + k``) keeps its own scale. The true
weights are ``V[k][a] = T_k[a] 2^(-Fb - sh - E)``. Every layer is quantized
with its own exponent. The rows of ``V`` differ in norm by the spread of the
layer powers, and one exponent per group would leave the weights of the
strong layers with few significant bits.

1. ``g_k = dot_re`` of ``VOP_DOT`` with ``a = R_k`` and ``b`` the own row of
   layer ``k``.
2. ``p_k`` is ``power_max`` of one ``VOP_POWER`` request on ``R_k`` alone,
   with ``first`` and ``last`` both set. It is the largest lane power of the
   row.
3. The quantization shift of the layer is
   ``qu_k = max(0, ceil((bitlen(p_k) - 22) / 2))``, and its exponent is
   ``ul_exp[k] = sat(qu_k - Fb - sh - E + 11, 8)``.
4. The mantissa is ``v.re = sat(rnd(T_k[a].re, qu_k), 12)`` and
   ``v.im = sat(rnd(T_k[a].im, qu_k), 12)``, not conjugated.

The weights then satisfy ``V[k][a] ~ v 2^(ul_exp[k] - 11)``. A collapsed
layer has ``p_k = 0`` and ``qu_k = 0``, and its mantissas are zero.

The gain is ``mu_k = g_k 2^(-Fb - sh)``. With ``gs = Fb + sh - 23``, the
gain field is ``gain = rnd(g_k, gs)`` for ``gs >= 0`` and ``g_k 2^(-gs)``
otherwise, clamped to ``[0, 2^23]``. The error field is
``error = 2^23 - gain``, and zero when the descriptor's ``ul_noise`` is 0,
because ``sigma^2 [(G + sigma^2 I)^-1]_kk`` is then zero. Both are unsigned
Q1.23 (``GAIN_W`` bits, 1.0 is ``2^23``). A collapsed layer has
``gain = error = 0``, so it adds nothing to the SINR sums.

10. Weight Store Writes
=======================

For an unmuted group ``ivm_solve`` writes, in this order, the downlink words
of layers 0 to ``K - 1``, the uplink words of layers 0 to ``K - 1``, and then
the side entry. Each layer takes ``N / 16`` words, quarter 0 first, and each
word holds 16 antennas. The fields of a weight word are listed below.

.. list-table:: Weight word (``ws_wr``)
   :header-rows: 1

   * - Field
     - Value
   * - ``dir``
     - ``DIR_DL`` or ``DIR_UL``
   * - ``layer``
     - active layer index ``k``
   * - ``quarter``
     - antennas ``16 quarter`` to ``16 quarter + 15``
   * - ``data[24 i +: 12]``
     - real mantissa of antenna ``16 quarter + i``
   * - ``data[24 i + 12 +: 12]``
     - imaginary mantissa of antenna ``16 quarter + i``
   * - ``bank``, ``slot``, ``group``
     - from the job

The side entry is written once per group, one or more cycles after the last
weight word. Its fields are listed below.

.. list-table:: Side entry (``side_wr``)
   :header-rows: 1

   * - Field
     - Unmuted group
     - Muted group
   * - ``side.muted``
     - 0
     - 1
   * - ``side.own_mask``, ``side.layer_map``
     - from the job
     - from the job
   * - ``side.dl_exp``
     - section 8
     - 0
   * - ``side.ul_exp[k]``
     - section 9 for ``k < K``, zero above
     - 0
   * - ``side.collapsed``
     - bit ``k`` set for collapsed layer ``k``
     - 0
   * - ``side.rank``
     - basis rows kept (section 13), 0 when steps 2 and 3 of section 1 do
       not run
     - 0
   * - ``side.cal_enable``, ``side.cal_count``
     - ``enable`` and ``count`` of the calibration binding of the task
     - from the job
   * - ``gain[k]``, ``error[k]``
     - section 9 for ``k < K``, zero above
     - 0

A muted group writes no weight words.

11. Engine Interface
====================

``ivm_solve`` contains ``ivm_chol`` and serves the weight engine through the
ports listed in the unit port list of ``ivm_weight_engine``. The rules that a
testbench or the sequencer relies on are listed below.

.. list-table:: Solve handshakes
   :header-rows: 1

   * - Signal
     - Rule
   * - ``factor_ready_o``
     - high when a whole Gram matrix can be taken. Two matrices can wait for
       the factorization, and two factored groups can wait for the solve.
   * - ``gram_i``
     - one matrix at a time, ``first`` to ``last``, only while
       ``factor_ready_o`` was high at its first entry
   * - ``job_i``
     - jobs come in the order of their Gram matrices. A muted job takes no
       matrix. A job is taken while ``job_ready_o`` is high.
   * - ``done_o``
     - a pulse once the last response of the group has been taken and its
       weight word written, or with the side entry of a muted group. The
       vector engine is then free.
   * - ``side_wr_o``
     - one cycle after ``done_o`` for an unmuted group, in the same cycle for
       a muted one
   * - ``pivot_hits_o``
     - the floor hits of both sets, in the cycle of the side entry, zero
       otherwise
   * - ``chol_active_o``
     - high in every cycle at whose end a register or factor RAM of
       ``ivm_chol`` must be clocked: while a matrix is factored, in the cycle
       a factorization starts, and in every cycle of a factor read or release
       by the solve
   * - ``chol_clk_en_i``
     - enable of the clock gate of ``ivm_chol`` (``ivm_clock_gate`` with
       ``test_en`` low). It must be high whenever ``chol_active_o`` is high,
       and it changes no result.
   * - ``cal_ready_i``
     - low while the copy of the calibration row of the group is still being
       issued. A calibrated prescale waits for it (section 15.1). It is
       ignored when ``cal.enable`` of the job is clear.
   * - ``cal_read_done_o``
     - high, one cycle late, while a job runs and has no calibrated
       prescale left to hand to the vector engine

The solve waits for the factorization of its group inside the unit. The
factorization of the next group runs while the current group is solved, so
its latency is hidden when the Gram matrix of the next group arrives before
the current solve ends.

12. Accuracy
============

The weights are compared with float64 weights of the same normalized
channel. The error of the fixed-point path has the sources listed below.

.. list-table:: Error sources
   :header-rows: 1

   * - Source
     - Section
     - Scale
   * - factor entries ``L`` (18 bits)
     - 6.2
     - relative to the largest diagonal entry of ``An``, so the weight error
       grows with the condition number of ``G + r I``
   * - forward partial sums and rows (18-bit lanes)
     - 7
     - partial sums at the scale of ``h_k 2^pre_k``, whose largest lane lies
       near ``2^15`` or above, finished rows ``Y 2^16``
   * - backward partial sums and rows (18-bit lanes)
     - 7
     - partial sums at ``Y 2^12`` with ``sqrt(1 + cond)`` of headroom,
       finished rows set by the smallest pivot through ``Fb``
   * - downlink weights (12 bits)
     - 8
     - one exponent per group, from the largest antenna power
   * - uplink weights (12 bits)
     - 9
     - one exponent per layer, from the largest lane of the layer

The accuracy targets apply to random Rayleigh channels whose condition
number lies below 30. The condition number is that of the own rows of the
group as a matrix, the ratio of its largest to its smallest singular value,
and the neighbor rows do not enter it. Verification covers channels shaped to condition
numbers near 3 (natural draws), 10, 20 and just under 30, with 0 and 8
nulls. The downlink term ``alpha`` covers the regularized zero-forcing values
from 0 to 30 dB SNR. The uplink is checked at 20 dB SNR with layer power
spreads up to 20 dB, the spread being applied to natural draws. Shaped
channels at condition numbers 20 and 29 with a 20 dB spread lie outside the
class, and ``make accuracy`` reports them without asserting. A layer whose
pivot lies close to the floor has few significant bits in its weights. A
bit-accurate model of this document must match the RTL exactly.

The error terms are measured in the transaction model by
``dv/tests/engine/test_error_terms.py`` on the 24 groups with one weak
direction at condition number 29 and no nulls of ``make accuracy``. Each
figure keeps the stages up to the one named in fixed point and the rest in
float64, and gives the worst uplink SINR difference from float64.

.. list-table:: Uplink error by stage, one weak direction
   :header-rows: 1

   * - Fixed point up to
     - SINR difference
   * - block normalization (section 6.1)
     - below 0.001 dB
   * - factor entries, pivots and reciprocal square roots (sections 5, 6.2)
     - 0.067 dB
   * - substitutions (section 7)
     - 0.122 dB
   * - 12-bit weights with their layer exponents (section 9)
     - 0.135 dB

No pivot of these groups reaches the floor, and no forward pass is repeated.
The factor entries add the largest term. The substitutions add the
rounding of the forward partial sums at the scale of ``h_k 2^pre_k`` and of
the backward partial sums at ``Y 2^12``.

13. Neighbor Basis
==================

``ivm_orth`` turns the neighbor rows of a group into an orthonormal basis by
modified Gram-Schmidt in right-looking order, with one re-orthogonalization
pass. It works in place on the row file with the operations of section 3 and
its own instance of the reciprocal square root of section 5.

13.1 Rows and formats
---------------------

``L`` is the number of set bits of ``null_mask``, and neighbor ``j`` (0 to
``L - 1``) is the ``j``-th set bit ``n_j`` in ascending order. Its channel is
normalized on its own (section 2) and loaded sign-extended into row
``ROW_BASIS + n_j``, which is called ``r_j`` below.
The basis row ``q_j`` replaces ``r_j`` in the same row.

Any removal of section 13.2 is part of an orthogonal projection, which can
leave lane ``l`` of a row ``r`` at up to ``(|r[l]| + ||r||) / 2`` in
magnitude. Neighbor rows with parts of at most ``2^14`` have
``||r|| <= 2^17.5`` at ``N = 64``, so the removals of this section stay below
``2^16.7``, up to the rounding of the earlier removals, and do not saturate.
Rows with larger parts can exceed ``2^17`` in a removal, which is then
clipped and counted in ``CNT_BASIS_SAT`` (section 7.4).

The values of this section and section 14 have the formats listed below.

.. list-table:: Basis formats
   :header-rows: 1

   * - Value
     - Format
   * - ``r_j``, ``q_j``, own rows
     - 18-bit signed lanes, as every row of section 3
   * - ``q_j`` after its scale
     - ``sum_l |q_j[l]|^2 ~ 2^32``, so ``2^16`` stands for a unit norm
   * - ``P_j``, ``d_j``, ``P_k``, ``P'_k``
     - ``dot_re`` of ``VOP_DOT`` of a row with itself, unsigned, below
       ``2^42``
   * - ``c``
     - complex ``VOP_DOT`` result, exact
   * - ``cq``
     - coefficient of section 13.2, 18-bit signed parts with
       ``|cq.re|, |cq.im| <= 2^16``
   * - ``RANK_THRESHOLD``, ``COLLAPSE_RATIO``
     - unsigned power ratios with 16 fraction bits (``0x0100`` is
       ``2^-8``)

13.2 Removal of a basis row
---------------------------

``remove(b, q, c)`` takes the component along the basis row ``q`` out of row
``b``, where ``c`` is ``VOP_DOT`` with ``a = b`` and ``b = q`` (the exact
``b q^H``). The coefficient is reduced to 17 significant bits.

1. ``m = max(|c.re|, |c.im|)``.
2. ``e = max(0, bitlen(m) - 16)``.
3. ``cq = rnd(c, e)``, so ``|cq|`` is at most ``2^16`` in each part.
4. ``VOP_UPDATE`` with ``a = q``, ``b = b``, ``c = cq`` and ``s = 32 - e``,
   that is ``b[l] = sat(b[l] - rnd(cq q[l], 32 - e), 18)``.

The shift ``32 - e`` divides by the squared norm ``2^32`` of ``q``.

13.3 First pass
---------------

1. ``P_j = dot_re`` of ``VOP_DOT`` with ``a = b = r_j`` for every ``j``,
   before any row changes. ``P_j`` is the original power of neighbor ``j``.
2. For ``j`` from 0 to ``L - 1``:

   a. ``d_j = dot_re`` of ``VOP_DOT`` with ``a = b = r_j``, taken after the
      removals of the earlier steps (``d_0 = P_0``). ``d_j`` is the square
      of the first-pass diagonal ``r_jj``.
   b. Direction ``j`` is dropped when ``2^16 d_j <= RANK_THRESHOLD P_j``,
      exact in integers. A dropped row is not scaled, is not removed from
      any later row, takes part in neither the second pass nor the
      projection, and is never read again.
   c. Otherwise direction ``j`` is kept. With ``(y_j, k_j) = rsqrt(d_j)``,
      ``VOP_SCALE`` of ``r_j`` in place with ``c = (y_j, 0)`` and
      ``s = k_j`` turns it into ``q_j``.
   d. For a kept direction, ``remove(r_i, q_j, c_ij)`` for every later row
      ``i > j``, dropped or not yet decided, with ``c_ij`` taken by
      ``VOP_DOT`` of ``r_i`` and ``q_j`` just before its removal.

A dropped direction changes no other row, so the rows after it are reduced
only by the kept directions before them. An all-zero neighbor row always has
``d_j = 0`` and is dropped, whatever the threshold.

13.4 Second pass
----------------

The kept rows ``q_j`` are taken in ascending ``j``. For each kept ``j`` in
that order:

1. ``d'_j = dot_re`` of ``VOP_DOT`` with ``a = b = q_j``.
2. With ``(y'_j, k'_j) = rsqrt(d'_j)``, ``VOP_SCALE`` of ``q_j`` in place
   with ``c = (y'_j, 0)`` and ``s = k'_j``.
3. ``remove(q_i, q_j, c)`` for every later kept row ``i``, with ``c`` taken
   by ``VOP_DOT`` of ``q_i`` and ``q_j`` just before its removal.

The second pass has no rank test, so it keeps every row that the first pass
kept.

13.5 Result
-----------

The rank ``R`` of the group is the number of kept directions, and ``L - R``
directions are dropped. The basis ``Q`` has ``R`` rows, the kept ``q_j`` in
ascending ``j``, which stay in rows ``ROW_BASIS + n_j``. ``R`` is written to
``side.rank`` (section 10), and ``L - R`` is reported once per group to
``CNT_RANK_DROP`` when the basis is complete.

``RANK_THRESHOLD`` bounds the square of the first-pass diagonal relative to
the power of the original row. Its reset value ``0x0100`` drops a
direction whose part outside the earlier kept directions carries at most
``2^-8`` of its power, that is at most 1/16 of its amplitude. A value of 0
drops only rows with ``d_j = 0``. A row that is an exact integer sum of
earlier rows usually keeps a small ``d_j`` from the rounding of the removals,
so it is kept unless the threshold is above that residue.

The results above equal those of executing the operations one at a time in
the order given. The RTL interleaves operations on different rows, which
gives the same results under the rules of section 3.

13.6 Basis accuracy
-------------------

With ``Q`` in units of ``2^16``, every entry of ``Q Q^H 2^-32 - I`` has a
magnitude below ``2^-12`` (2.4e-4) at ``N = 64``. The bound follows from the
second pass. The scale of ``q_j`` leaves a lane rounding error of at most 1/2
in each part, a vector of norm at most ``sqrt(2N) / 2 = 5.7``, which is
``2^-13.5`` relative to ``2^16``. The reciprocal square root is accurate to
``2^-15``. The diagonal therefore lies within
``2 (2^-15 + 2^-13.5) < 2^-12`` of 1. An off-diagonal entry collects the
rounding of one removal and of one scale, each at most ``2^-13.5``, and
second-order terms from the first pass, which stay below ``2^-12`` in total.
The bound was checked with the bit-exact steps of this section on Rayleigh
groups of 1 to 8 neighbors and 1 to 16 layers, on neighbor rows that arrive
at an RMS from 4096 down to 8 (and are normalized as in section 2), and on
pairs of neighbors that differ by 1 to 10 percent. The largest entry seen
was 6.8e-5. Neighbor rows built to reach the bounds of this section, with
weak rows beside a full-scale row, gave at most 1.3e-4.

14. Projection
==============

``ivm_proj`` projects the ``K`` own rows ``h_k`` (the own rows of the job's
copy, in layer order) onto the complement of the basis ``Q`` of section 13,
in place. The projection is the order-independent form
``H_p = H - (H Q^H) Q``, so every coefficient is taken from the original own
rows. It runs for every group in which ``ivm_orth`` runs, also when ``R = 0``.
The steps are the following.

1. ``P_k = dot_re`` of ``VOP_DOT`` with ``a = b = h_k``, for every ``k``.
2. ``c_kj = VOP_DOT`` with ``a = h_k`` and ``b = q_j``, for every ``k`` and
   every kept ``j``, all before any own row changes.
3. The guard ``g`` is 0 when ``R = 0``. Otherwise it is the smallest
   ``g >= 0`` with ``max_k P_k < 2^(35 + 2g)``. When ``g > 0``, every own
   row is scaled by ``VOP_SCALE`` in place with ``c = (1, 0)`` and ``s = g``.
4. For every ``k``, ``remove(h_k, q_j, c_kj)`` (section 13.2) for the kept
   ``j`` in ascending order, with the update shift raised to ``32 - e + g``,
   because ``c_kj`` was taken before the guard.
5. ``P'_k = dot_re`` of ``VOP_DOT`` with ``a = b = h_k`` after the removals
   of step 4, and ``A_k`` is ``power_max`` of one ``VOP_POWER`` request on
   ``h_k`` alone, with ``first`` and ``last`` both set.
6. Layer ``k`` is flagged when ``2^(16 + 2g) P'_k <= COLLAPSE_RATIO P_k``,
   exact in integers.
7. With ``A = max_k A_k``, the row shift is
   ``t = min(g, max(-2, floor((32 - bitlen(A)) / 2)))``.
8. A flagged row is written as zero by ``VOP_SCALE`` of ``h_k`` in place with
   ``c = (0, 0)`` and ``s = 0``. When ``t`` is not 0, every other row is
   scaled by ``VOP_SCALE`` in place, with ``c = (2^t, 0)`` and ``s = 0`` for
   ``t > 0`` and with ``c = (1, 0)`` and ``s = -t`` for ``t < 0``.

The rows then hold ``H_p 2^(t - g)`` in the units of the loaded rows, and
their exponent is ``E + g - t``. Gram, Cholesky and solve use that exponent
in place of ``group_exp``. Loaded rows have ``P_k < 2^37`` at ``N = 64``, so
``g`` is at most 1 and the exponent lies between ``E`` and ``E + 3``.

The guard keeps every lane of step 4 inside the 18-bit lanes. Every partial
sum of the removals is an orthogonal projection of ``h_k 2^-g`` up to
rounding, so no lane exceeds ``(|h_k[l]| + ||h_k||) 2^-g / 2`` (section 13.1).
With ``||h_k|| 2^-g < 2^17.5`` that is below ``2^16.7``. Own rows that carry
a full-scale line of sight on every antenna at ``N = 64`` reach
``||h_k|| = 2^18.5`` and take ``g = 1``, and the spike neighbor of the table
below would otherwise drive a lane to ``4.5 |h_k[l]|``. Rayleigh rows
normalized as in section 2 have powers near ``2^33`` and take ``g = 0``.

The table below gives the shifts and the largest lane of step 4 that the
bit-exact steps of this section give on two groups of four own rows at full
scale in line of sight.

.. list-table:: Projection shifts on full-scale line-of-sight rows, ``N = 64``
   :header-rows: 1

   * - Neighbor rows
     - ``g``
     - ``t``
     - Largest lane of step 4
   * - equal to an own row except at one antenna, where it is turned against
       it and raised by ``||h_k||``
     - 1
     - -1
     - 73,729
   * - line of sight within 0.02 to 0.16 rad of an own row
     - 1
     - 1
     - 19,716

The row shift undoes the guard where the lanes allow it, and otherwise
brings the largest lane power below ``2^32``, so that the doubled rows of
section 7 fit the 18-bit lanes. The rows are never scaled above the loaded
rows. A group with ``g = 0`` whose projected lanes stay below ``2^16`` is
therefore left exactly as the removals wrote it.

A flagged layer has ``G[k][k] = 0`` and is therefore collapsed under
sections 6 to 10. It gets zero weights in both sets, adds nothing to the
power normalization, has ``gain = error = 0`` and sets its bit of
``side.collapsed``. ``CNT_LAYER_COLLAPSE`` counts the set bits of
``side.collapsed`` of every written group, so it counts flagged layers
together with layers whose row was zero on arrival. An own row that is zero
on arrival has ``P_k = 0`` and is flagged as well, with no change to the
result.

``COLLAPSE_RATIO`` is the smallest fraction of its power that a layer must
keep. Its reset value ``0x0100`` flags a layer that keeps at most ``2^-8`` of
its power after the projection. Only an own row that lies close to the span
of the neighbor rows is flagged.

After the row shift every lane of the own rows has a power below ``2^32``.
The uplink gain of section 9 is taken against these rows.

``RANK_THRESHOLD`` and ``COLLAPSE_RATIO`` are read when each comparison is
made. They must be changed only while the engine is idle (``STATUS`` bit 14
clear), because a group in progress may otherwise see either value.

15. Reciprocity Calibration
===========================

In TDD the downlink channel of antenna ``a`` is the uplink estimate divided
by a complex coefficient ``c_a``, up to a factor common to every antenna.
The engine therefore multiplies the downlink weight of antenna ``a`` by
``c_a`` before the layer and antenna power normalization of section 8. The
uplink set, the Gram matrix and both factorizations are unchanged. Each
group carries the calibration binding of its task (``cal.take``,
``cal.row``, ``cal.enable`` and ``cal.count``). With ``cal.enable`` clear the
group is solved exactly as in sections 7 to 10.

15.1 Calibration rows
---------------------

The coefficients are held in rows ``ROW_CAL`` and ``ROW_CAL + 1``. Lane
``a`` of a calibration row holds ``c_a`` of ``CAL_COEF(a)`` (Ivinghoe-MIMO
Interface Specification, section 3) multiplied by ``2^k``, where the table
scale ``k`` is the largest value from 0 to 3 for which every coefficient of
the table has ``I_a^2 + Q_a^2 <= 2^(28 - 2k)``. The element format is given
below.

.. list-table:: Calibration row element
   :header-rows: 1

   * - Part
     - Value
   * - real
     - ``2^(2 + k) I_a``, the 16-bit ``I_a`` sign-extended and shifted left
       by ``2 + k``
   * - imaginary
     - ``2^(2 + k) Q_a``, the 16-bit ``Q_a`` sign-extended and shifted left
       by ``2 + k``

At ``k = 0`` the element is signed Q2.16, so 1.0 (``0x4000``) becomes
``2^16``. The rule gives ``|I_a|`` and ``|Q_a|`` at most ``2^(14 - k)``, so
no part exceeds ``2^16`` in magnitude and every element fits the 18-bit lane
exactly. The two fraction bits below ``I_a`` keep the shift of section 15.2
at or above zero for every ``pre``.

The scale is a power of two common to every antenna, and the layer
normalization of section 8 removes it, so only the rounding of the solve
depends on ``k``. It keeps the calibrated rows at the width of the
uncalibrated rows when every coefficient is small. A table of magnitude 0.5
on every antenna has ``k = 1``, and without the scale it would lose one bit
of every downlink row to the rounding of the solve. The results of
``make accuracy-tail`` for the 3,036 groups of the class are listed below.

.. list-table:: Worst downlink EVM of the class with calibration
   :header-rows: 1

   * - Table
     - Worst downlink EVM
     - Groups above -40 dB
   * - none
     - -41.6 dB
     - 0
   * - random, magnitude 0.5 to 1.0 (``k = 0``)
     - -40.7 dB
     - 0
   * - magnitude 0.5 (``k = 1``)
     - -40.9 dB
     - 0

A table with any entry of magnitude above 0.5 has ``k = 0`` and is held as
``4 I_a`` and ``4 Q_a``, so a table of 1.0 still gives the uncalibrated
prescale bit for bit (section 15.2).

The registers find ``k`` as each coefficient is written. Every entry keeps
three headroom bits, set when its ``I^2 + Q^2`` is at most ``2^26``,
``2^24`` and ``2^22``, and ``k`` is the number of bits that are set in every
entry. A reset entry of 1.0 has none. ``k`` is passed to the weight engine
as ``cal_shift`` beside the table. It follows a write one cycle after the
table and is held with the table while ``PENDING`` is set.

For a group whose task carries ``cal.take``, ``ivm_load`` copies the shadow
table into row ``ROW_CAL + cal.row`` with ``N / 16`` ``VOP_WRITE`` requests,
one per quarter, quarter 0 first. The copy is issued only in cycles in which
the phase that owns the vector engine presents no request, so no phase and
no group takes longer. It starts when the load phase takes the job. It
waits only while the group ahead of it in the engine has ``cal.enable``
set, the same ``cal.row`` and another ``cal.count``, and has not yet issued
its last calibrated prescale. ``status_o.cal_loaded`` pulses once the last
write of the copy has been answered. A muted or empty group with
``cal.take`` copies the table in the same way.

The engine checks only the groups it holds. A group bound to an older commit
that reaches the load phase after a later commit has been copied into its
row reads the later table. Jobs must therefore not be dispatched for a
commit two or more commits older than the last one taken.

A calibrated prescale never reads a row before the copy of its
``cal.count`` is written. The solve holds the prescale until then, which
cannot happen with the copy rules above, because the copy is issued in the
idle cycles of the solve ahead of the group at the latest.

15.2 Calibrated prescale
------------------------

When ``cal.enable`` of an unmuted group is set, row ``R_k`` of the downlink
set is formed by ``VOP_CMUL`` (section 3) with ``a`` the own row of layer
``k``, ``b`` the calibration row ``ROW_CAL + cal.row``, ``w = ROW_DL + k``
and ``s = 16 - pre``. The downlink set has ``g_k = 0``, so ``pre_k = pre``,
and ``s`` lies between 0 and 24. For every lane

``R_k[a] = sat(rnd(h_k[a] conj(cq_a), 16 - pre), 18)``

where ``cq_a = 2^(2 + k) (I_a, Q_a)`` is the element of section 15.1. The steps of
section 7.2 and section 8 then run unchanged. The uplink set keeps the
``VOP_SCALE`` prescale of section 7.1.

The working rows hold a scaled ``W^H``, and step 8 of section 8 takes the
conjugate of the row. The own row is therefore multiplied by
``conj(c_a)``, so that the weight ``W[a][k]`` is multiplied by ``c_a``.
Every step of section 7.2 combines rows with coefficients that are the same
for every lane, so in exact arithmetic lane ``a`` of every downlink row
keeps the factor ``conj(c_a)`` up to the end of the backward pass. The rows
then hold ``2^k (C W)^H`` with ``C = diag(c_a)``, and section 8 normalizes
each layer of ``C W`` to unit power, which removes ``2^k``, and applies the
common factor to the calibrated antenna powers.

The product is exact before the rounding, which rounds half up as in every
other operation. A table of 1.0 on every antenna gives the result of
``VOP_SCALE`` bit for bit, because ``rnd(h 2^16, 16 - pre)`` equals
``h 2^pre`` for ``pre >= 0`` and ``rnd(h, -pre)`` otherwise. Any other
coefficient adds at most half a unit per part where the uncalibrated
prescale with ``pre >= 0`` is exact.

15.3 Lane bounds
----------------

The registers refuse a coefficient with ``I^2 + Q^2 > 2^28``, so
``|c_a| <= 1``, and the table scale of section 15.1 keeps
``2^k |c_a| <= 1``. Each part of an element therefore lies between
``-2^16`` and ``2^16``. In exact arithmetic lane ``a`` of every downlink
row, from the prescale to the end of the backward pass, is
``2^k conj(c_a)`` times the lane of the uncalibrated solve. Every bound of
section 7.3 is a bound on the magnitude of one lane, so each one holds with
the factor ``2^k |c_a| <= 1``. The prescale bound becomes
``2^k |h_k[a] c_a| 2^pre <= |h_k[a]| 2^pre``, below ``2^16.5``. The rounding of the prescale adds at most half a unit per part,
which lies inside the margin that section 7.3 keeps for rounding. The layer
normalization of section 8 returns every row to unit power, so the bounds
of section 8 do not depend on the coefficients.

15.4 Schedule
-------------

A calibrated prescale issues one request where ``VOP_SCALE`` issued one, and
it reads and writes the same rows apart from the calibration row, which the
solve never writes. The requests and cycles of section 7.5 therefore hold
with calibration enabled, and
``dv/tests/engine/test_solve_schedule.py`` checks them with calibration
enabled as well as disabled. The copy of section 15.1 uses only idle cycles
of the vector engine and adds no cycle to any group.
