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

Absolute mode is not built yet. The plan, which the build of that mode will settle to the bit, is
below.

Transition level k (k = 1 to 4095) of a histogram is u(k) = -cos(pi * C(k-1) / N), with C/N from the
divider at 20 fractional bits, the cosine from a 1,024-entry quarter-wave table with 18 fractional
bits and linear interpolation, and the endpoint gain (19 bits) and offset mapping u(1) and u(4095)
onto the ideal levels 0.5 and 4094.5. The curve pass writes T(0) = T(1) - 32. Code centres are the mean of their two levels, rounded to
nearest at 12.4. An accepted absolute calibration then runs the curve pass, which computes the levels
of the reference histogram the same way and writes them into the common curve.
