=====================
Ostrich-CAL numerics
=====================

This document fixes every width, shift and rounding step between the histograms and the table
entries, so that a model can reproduce each entry bit for bit. Production sizes are used (4,096 codes,
12.4 entries). Divisions written ``floor(a / b)`` are exact integer divisions of non-negative values.
``clamp(x, lo, hi)`` limits x to the closed range.

Histogram statistics
====================

Let h_t(k) and h_r(k), k = 0 to 4095, be the target and reference bins, and N the accepted count
(33 bits). The cumulative counts are C_t(k) = h_t(0) + ... + h_t(k), with C_t(-1) = 0, and likewise
C_r. They need 33 bits.

The statistics pass reads every bin of both histograms once and computes:

=================== ==========================================================================
Quantity            Definition
=================== ==========================================================================
first_t, last_t     Lowest and highest k with h_t(k) > 0
first_r, last_r     Lowest and highest k with h_r(k) > 0
width_r             last_r - first_r + 1, or 0 if the reference is empty
k_lo, k_hi          The target's span. With the tail count t = max(1, floor(N * LIM_TAIL /
                    2^16)), k_lo is the lowest k with C_t(k-1) >= t and k_hi the highest k with
                    N - C_t(k) >= t. The tails are left out because the signal covers them
                    sparsely, so empty bins there say nothing about missing codes. With t = 1
                    the span is first_t + 1 to last_t - 1.
dist                The largest absolute value of C_t(k) - C_r(k) over k
zero_in_span        Some h_t(k) = 0 with k_lo <= k <= k_hi
low_in_span         Some h_t(k) < LIM_MIN_BIN with k_lo <= k <= k_hi
=================== ==========================================================================

The checks of the statistics pass, in order, with O the overrange count:

* CLIPPING if O * 2^16 > LIM_CLIP * N.
* AMPLITUDE_LOW if width_r < LIM_MIN_SPAN, or the target is empty, or k_lo > k_hi (also when no
  k meets either bound).
* TONE_LOCKED if dist * 2^16 > LIM_DIST * N.
* MISSING_CODE if zero_in_span.
* LOW_BIN_COUNT if low_in_span.

The products are exact (49 bits). Note that t needs the same product with LIM_TAIL. A calibration refused here never claims the spare.

Relative mode
=============

Both histograms hold raw codes: the target sub-ADC's, and those of the LFSR-chosen reference sub-ADCs.
The reference histogram therefore describes the ensemble of all sub-ADCs on a scale that no commit
can move, so every calibration of a round is matched to the same reference and repeated rounds do not
drift. The common curve then carries the ensemble's raw scale onto the corrected one.

Matching
--------

For each target code k from k_lo to k_hi, its doubled cumulative centre is::

    D(k) = 2 * C_t(k-1) + h_t(k)                       (34 bits)

Its reference bin j is the smallest j with 2 * C_r(j) > D(k). Such a j always exists inside the span
and has h_r(j) > 0. The fraction of bin j below the centre is::

    num = D(k) - 2 * C_r(j-1)                          (34 bits, num < 2 * h_r(j))
    f   = floor(num * 2^19 / h_r(j))                   (20 bits)

The divisor h_r(j) fits 32 bits and num < 2 h_r(j), so f < 2^20 and the division is exact with no
shift of its operands. The matched position on the reference scale is j - 1/2 + f / 2^20.
The search for j never passes bin 4095, so histograms whose sums disagree cannot stall it. If
2 C_r(4095) <= D(k), which only such histograms give, f = 2^20 - 1.

Common curve
------------

The common curve holds T(j), j = 0 to 4095, the lower transition level of reference code j on the
corrected scale. Each T(j) is a signed 18-bit value in units of 1/32 LSB. While ``STATUS.CURVE_VALID``
is 0 the curve is the identity, T(j) = 32j - 16. The upper level of code j is T(j+1), and for
j = 4095 it is T(4095) + 32. The entry for code k is::

    W    = clamp(T_upper(j) - T(j), 0, 2^17 - 1)
    v    = T(j) + floor(f * W / 2^20)                  (signed, 1/32 LSB)
    e    = floor((v + 1) / 2)                          (signed, 1/16 LSB)
    n(k) = clamp(e, 0, 65535)

With the identity curve this gives n(k) = floor((32j - 16 + floor(f / 2^15) + 1) / 2).

Carried-over entries
--------------------

Let o(k) be the entry of the target sub-ADC's current table, read during the build. Codes outside the
span keep their current entries, shifted by the change at the nearest span edge, so that the table
stays continuous at both seams::

    a(k) = clamp(o(k) + n(k_lo) - o(k_lo), 0, 65535)    for k < k_lo
    a(k) = n(k)                                          for k_lo <= k <= k_hi
    a(k) = clamp(o(k) + n(k_hi) - o(k_hi), 0, 65535)    for k > k_hi

The sums are signed and 18 bits wide.

Monotonic clamp and final checks
================================

The build walks k from 0 to 4095 and produces the final entries b(k)::

    b(0) = a(0)
    b(k) = a(k)        if a(k) >= b(k-1)
    b(k) = b(k-1)      if b(k-1) - a(k) <= LIM_CLAMP
    otherwise          NON_MONOTONIC

After a refused step the walk goes on with b(k) = a(k), unclamped, so that every word is still
written. Then INL_LIMIT applies if the absolute value of b(k) - 16k exceeds LIM_INL for some k in the span. NON_MONOTONIC takes
precedence over INL_LIMIT whatever the codes at which they occur. The build writes every word
m = 0 to 2047 as {b(2m+1), b(2m)} into the spare before it decides.

Absolute mode
=============

Absolute mode measures the target sub-ADC with the calibration sine, which slightly overdrives full
scale, and takes its transition levels from the cumulative histogram by the sine code-density
method. Gain and offset are removed at the endpoints of the ensemble: the reference histogram's
level 1 lands on 0.5 LSB and its level 4095 on 4094.5 LSB, and the target's levels are placed on
the same scale. Every sub-ADC of a round is then corrected onto one scale, so their offsets and
gains match, and the common curve, which the same arithmetic gives from the reference histogram,
shares that scale with the absolute tables.

The statistics pass and its checks are those of relative mode, with two additions:

* CLIPPING also applies when N > 0 and the reference's end levels are a unit or less apart,
  D <= 2^20 below. About a third of the record or more then sits in each end code, which only hard
  clipping gives, and the gain would overflow.
* AMPLITUDE_LOW also applies when an end bin of either histogram is short,
  h(e) * 2^16 < LIM_END * N for e = 0 or 4095 of the target or the reference. A sine that falls
  short of full scale puts only noise into the end bins and leaves the endpoints undefined.

Phase quotient
--------------

For a histogram h with cumulative counts C and the accepted count N, and k = 1 to 4095::

    q(k) = floor(C(k-1) * 2^20 / N)                     (21 bits, 0 <= q(k) <= 2^20)

N has 33 bits. When N = 2^32 the division is exact as q(k) = floor(C(k-1) / 2^12). q(k) = 2^20
exactly when C(k-1) = N, and q(k) = 2^20 is also taken when C(k-1) > N, which only histograms whose
sums disagree can give.

Cosine
------

The cosine table holds Q(i) = round(2^20 * cos(pi * i / 2048)) for i = 0 to 1023, 21-bit unsigned
values with Q(0) = 2^20, rounded half up. Q(1024) = 0 is not stored. The level on the unit circle is
u(k) = -cos(pi * q(k) / 2^20), signed with 20 fractional bits (22 bits)::

    if q < 2^19:  p = q,         s = -1
    else:         p = 2^20 - q,  s = +1                  (0 <= p <= 2^19)
    i = floor(p / 2^9),  r = p mod 2^9                    (0 <= i <= 1024)
    d = Q(i) - Q(i+1)                                     (i < 1024, 11 bits)
    c = Q(i) - floor(d * r / 2^9)                         (c = 0 when i = 1024)
    u = s * c

Endpoint gain and offset
------------------------

A prepass after the statistics pass computes the endpoints of the reference histogram::

    u1 = u_r(1),  u2 = u_r(4095),  D = u2 - u1           (D <= 2^21)

and, unless CLIPPING applies, the gain::

    g = floor(2^40 / D)                                   (20 bits, 2^19 <= g < 2^20)

which the divider forms with a dividend of 2^21 and the divisor D. For the target histogram
(u = u_t) in the table pass, and for the reference (u = u_r) in the curve pass, the level of
transition k relative to the lower endpoint, in units of 2^-10 LSB, is::

    v(k)  = u(k) - u1                                     (signed, |v(k)| <= 2^21, 23 bits)
    Lf(k) = floor(2047 * v(k) * g / 2^29)                 (signed, |Lf(k)| < 2^23, 24 bits)

with floor toward minus infinity, so that transition level k sits at 0.5 + Lf(k) / 1024 LSB. The
factor 2047 is 2^(CODE_W-1) - 1, the ideal distance of the endpoints over two, so a smaller instance
keeps the same endpoint scale. For the
reference, Lf(1) = 0 and Lf(4095) <= 4094 * 1024. The product v * g has 43 bits and the product with
2047 has 54, and both are exact.

Table entries
-------------

Code centres are the mean of their two levels, rounded to nearest at 12.4. The two end codes have
no outer level, so they are given one of nominal width, Lf(0) = Lf(1) - 1024 and
Lf(4096) = Lf(4095) + 1024. For k = 0 to 4095::

    n(k) = clamp(floor((Lf(k) + Lf(k+1) + 1088) / 128), 0, 65535)

For a target with the ensemble's endpoints, n(0) = 0 and n(4095) is near 65520. The entries are
a(k) = n(k) for every code, with no carried-over entries, and then pass the monotonic clamp and the
final checks above, with INL_LIMIT applied over the span k_lo to k_hi of the statistics pass. The
levels never decrease with k, so an absolute result is never NON_MONOTONIC.

Common curve
------------

An absolute calibration whose entries pass every check runs the curve pass before its commit is
armed. The pass computes Lf(j) of the reference histogram and writes::

    T(0) = -16
    T(j) = floor((Lf(j) + 16) / 32) + 16                 (j = 1 to 4095)

T(j) then is transition level j in units of 1/32 LSB, rounded to nearest, and T(0) = T(1) - 32
because Lf(1) = 0. ``STATUS.CURVE_VALID`` falls in the second cycle of the pass and rises in its
last, while ``SEQ_STATE`` shows CURVE. A curve pass that has started always runs to its end, a
calibration reset included, so the curve is never left half written.

Accuracy
--------

Only rounded centres leave the block, so the floating-point model is compared on centres. Rounding
to nearest at 12.4 costs at most 1/32 LSB. The arithmetic costs at most about 0.021 LSB at full
scale: 0.006 for the quotient's 20 bits, 0.003 for the cosine table and its interpolation, 0.008
for the gain's 20 bits and 0.004 for the endpoints. The entries therefore agree with the exact
method within about 0.052 LSB, under the 1/16 LSB allowed.
