..
   ==========================================================================
   trk_algorithm.rst
   Tracking engine fixed-point estimator and context update
   ==========================================================================

===================================================
Nylon-LDPC Read-Threshold Tracking Engine Algorithm
===================================================

1. Estimator
============

For every page the estimator turns the per-level error counts into a page
estimate of the optimal read level and moves the context's tracked offset
toward it. The cell voltages of the cells storing 0 and of the cells storing 1
are taken as Gaussian with a common spread s and means mu0 > mu1, so the
optimal level is (mu0 + mu1) / 2. At a level t the two error probabilities
give two straight lines in the inverse Q function::

    z10(t) = Qinv(e10 / n0) = (mu0 - t) / s
    z01(t) = Qinv(e01 / n1) = (t - mu1) / s

Both lines have the slope 1/s and cross at the optimal level. The estimator
forms each z from a base-2 logarithm and a constant table, without a
divider, and finds the crossing in one of three ways depending on which
counts are large enough to use.

This document defines the result bit for bit. The hardware may order its
operations differently, but every record and context word it produces is
the one computed here. All arithmetic below is on integers of unbounded
width unless a width or a saturation is stated, and the widths given are
large enough that no intermediate result overflows for any page.

2. Number formats
=================

The quantities of the estimator and their formats are given in the table
below. Qm.f is a fixed-point value with f fractional bits.

====================  ==========================  ===========================================
Quantity              Format                      Range
====================  ==========================  ===========================================
Counts n0, n1, e      16-bit unsigned             0 to 65,535
Level offset t_j      8-bit two's complement      -128 to 127 DAC steps
``min_err``           8-bit unsigned              1 to 255
Log L(x)              12-bit unsigned, Q4.8       0 to 4,084
Table index i         8-bit unsigned              0 to 255
z value               12-bit two's complement,    -518 to 1,066
                      Q3.8
``sigma``             10-bit unsigned, Q6.4       context field, DAC steps
``max_step``          8-bit unsigned, Q4.4        context field, DAC steps
Page estimate E       12-bit two's complement,    -2,048 to 2,047
                      Q8.4
Tracked offset        12-bit two's complement,    context field, DAC steps
                      Q8.4
====================  ==========================  ===========================================

``x >> k`` is an arithmetic shift right, which rounds toward minus infinity.
``sat12(x)`` clips x to [-2048, 2047].

3. Levels and sides
===================

The levels a page uses follow from its plane count P: level 3 for P = 1,
levels 1, 3 and 5 for P = 2, and levels 0 to 6 for P = 3. The offset of
level j from the hard level, in DAC steps, is::

    t_3 = 0
    t_j = soft_offset[j]       for j = 0, 1, 2
    t_j = soft_offset[j - 1]   for j = 4, 5, 6

Every used level j has two sides. The 10 side has the count e10[j] over the
population n0, and the 01 side has e01[j] over n1. A side is used when its
count reaches the job's minimum error count::

    used10[j] = (e10[j] >= min_err)
    used01[j] = (e01[j] >= min_err)

Sides of levels that the page does not use are never used. S1 is the set of
levels whose 10 side is used and S2 the set whose 01 side is used. k1 and
k2, each 0 to 7, are the numbers of levels in S1 and S2.

4. Logarithms and z values
==========================

4.1 Base-2 logarithm
--------------------

The logarithm of a count x >= 1 is formed from the position k of its leading
one (0 to 15) and the four bits m below it (zero-filled when k < 4)::

    k    = floor(log2 x)
    m    = ((x << (15 - k)) >> 11) & 15
    L(x) = 256 * k + LOG_TABLE[m]

LOG_TABLE[m] = round(256 * log2(1 + m / 16)), with the values given in the
table below. L(x) is exact to the table's rounding for x < 32, and for
larger counts the bits below m are dropped.

==========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
m           0    1    2    3    4    5    6    7    8    9    10   11   12   13   14   15
LOG_TABLE   0    22   44   63   82   100  118  134  150  165  179  193  207  220  232  244
==========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

L(0) is not defined. Every place that takes a logarithm of a count that can
be zero says what happens instead.

4.2 z of a side
---------------

The z value of a used side is Qinv of its error probability p = e / n, taken
from -log2 p in steps of 1/16::

    x = L(n) - L(e)                     (13-bit two's complement)
    i = min(255, max(0, x >> 4))
    z = Z_TABLE[i]

with n = n0 and e = e10[j] for the 10 side and n = n1 and e = e01[j] for the
01 side. A used side has e >= 1, and e <= n for every page from the input
unit, so x >= 0. Z_TABLE holds Qinv at the middle of each step in Q3.8::

    Z_TABLE[i] = round(256 * Qinv(2 ** (-(2 * i + 1) / 32)))

where Qinv is the inverse of the upper tail of the standard normal
distribution, Qinv(p) = -Phi^-1(p). round() is to nearest, and no entry lies
within 0.005 of a tie. Some entries are given in the table below as a check
of a generated table.

=====  =====  =====  =====  =====  =====  =====  =====  =====
i      0      1      2      3      159    160    254    255
=====  =====  =====  =====  =====  =====  =====  =====  =====
z      -518   -392   -324   -276   791    795    1064   1066
=====  =====  =====  =====  =====  =====  =====  =====  =====

5. Page estimate
================

5.1 Cases
---------

The page estimate E is the optimal level found in the page, in Q8.4 DAC
steps from the hard level. Its case follows from the sets of used sides as
given in the table below.

==============================================  ===================  ======================
Sets of used sides                              Case                 Section
==============================================  ===================  ======================
k1 >= 1, k2 >= 1, and k1 >= 2 or k2 >= 2        Common-slope fit     5.2
k1 = 1 and k2 = 1                               Context sigma        5.3
k1 = 0 and k2 = 0                               Clean                5.5
Exactly one of k1, k2 is 0                      One-sided or clean   5.4
==============================================  ===================  ======================

A page with used sides of both kinds is never one-sided or clean. E is
saturated to 12 bits in every case, and the saturated value is the one the
update uses and the completion record carries.

5.2 Common-slope fit
--------------------

Both lines are fitted by least squares with one common slope, z10 over S1
and z01 over S2. The fit does not use the context. The sums over the used
sides are, with z10_j and z01_j the z values of section 4.2::

    T1 = sum(t_j)           over S1      T2 = sum(t_j)           over S2
    Z1 = sum(z10_j)         over S1      Z2 = sum(z01_j)         over S2
    Q1 = sum(t_j * t_j)     over S1      Q2 = sum(t_j * t_j)     over S2
    P1 = sum(t_j * z10_j)   over S1      P2 = sum(t_j * z01_j)   over S2

From them the estimator forms the scaled slope terms, the numerator N and
the divisor D of the crossing::

    sxx1 = k1 * Q1 - T1 * T1             sxx2 = k2 * Q2 - T2 * T2
    sxz1 = k1 * P1 - T1 * Z1             sxz2 = k2 * P2 - T2 * Z2
    num  = k1 * sxz2 - k2 * sxz1
    den  = k2 * sxx1 + k1 * sxx2
    tsum = k2 * T1 + k1 * T2
    zsum = k2 * Z1 - k1 * Z2
    N    = 8 * (tsum * num + zsum * den)
    D    = k1 * k2 * num

num / den is 256 times the slope times k1 * k2, and N / D is 16 times the
crossing (mean of t over S1 + mean of t over S2) / 2 + (mean of z10 over S1
- mean of z01 over S2) / (2 * slope). The quotient is rounded to nearest,
a half away from zero, and saturated::

    q = floor((2 * |N| + D) / (2 * D))
    E = min(q, 2047)      when N >= 0
    E = -min(q, 2048)     when N < 0

The fit is degenerate when num <= 0 (a slope that is not positive) or
den = 0. A degenerate page takes the context-sigma estimate of section 5.3
with a = the lowest level in S1 and b = the highest level in S2.

The widths needed by the fit are given in the table below. They hold for
any offsets and counts, and the hardware keeps at least these widths.

================  ==============  ================  ==============
Value             Width           Value             Width
================  ==============  ================  ==============
T1, T2            11 signed       sxx1, sxx2        21 signed
Z1, Z2            14 signed       sxz1, sxz2        25 signed
Q1, Q2            17 unsigned     num               29 signed
P1, P2            21 signed       den               24 unsigned
tsum              15 signed       N                 46 signed
zsum              18 signed       D                 34 unsigned
================  ==============  ================  ==============

5.3 Context sigma
-----------------

When each kind has exactly one used side, at level a on the 10 side and
level b on the 01 side, the slope is taken from the context's sigma::

    dz = z10_a - z01_b                              (13-bit two's complement)
    E  = sat12(8 * (t_a + t_b) + ((sigma * dz + 256) >> 9))

The product sigma * dz is 23 bits signed. a and b may be the same level.

5.4 One-sided pages
-------------------

When only 10 sides are used, every used level reads too high, and when only
01 sides are used every used level reads too low. The missing kind counts
as absent only where its absence is significant, that is where the other
population at the used side's rate would have given at least twice the
minimum count. With only 10 sides used, level j in S1 is significant when::

    n1 > 0  and  L(n1) + L(e10[j]) - L(n0) >= L(min_err) + 256

and with only 01 sides used, level j in S2 is significant when::

    n0 > 0  and  L(n0) + L(e01[j]) - L(n1) >= L(min_err) + 256

The margin of one doubling keeps skewed pages at the optimum from being
taken as one-sided on noise. On a hard read of a page with 90% ones at a
raw error rate of 1e-3, the 10 side expects about 3.3 errors at the
optimum. Without the margin, a page whose 01 side happens to count 36 or
more errors (about one page in nine) passed the test and stepped the level
by half a maximum step.

The comparison is on 14-bit two's complement values. The page is one-sided
when at least one used level is significant, and clean otherwise. The page
estimate of a one-sided page is one maximum step beyond the outermost level
of the page in the direction of the optimum::

    only 10 sides:  E = sat12(16 * t_low  - max_step)
    only 01 sides:  E = sat12(16 * t_high + max_step)

t_low is the offset of the lowest level the page uses (level 3, 1 or 0 for
P = 1, 2 or 3) and t_high that of the highest (level 3, 5 or 6).

5.5 Clean pages
---------------

A page with no used side, or with used sides of one kind and no significant
level, is clean. It has no page estimate and makes no update.

6. Context update
=================

A page that is not clean, whose job has ``update`` set and that is not
stopped by an earlier status rule (interface specification, section 6.2),
updates its context. The new tracked offset follows from the estimate
(13-bit), the difference (14-bit) and the step::

    estimate = 16 * read_offset + E
    diff     = estimate - offset
    step     = (diff + half) >> g         half = 2 ** (g - 1) for g >= 1, 0 for g = 0
    step     = min(max(step, -max_step), max_step)
    new      = offset + step
    new      = min(new, 16 * upper)
    new      = max(new, 16 * lower)

offset, g, max_step, lower and upper are the context fields as read. The
upper limit is applied before the lower one, so a context whose lower limit
lies above its upper limit is set to its lower limit. Adding half before the
shift rounds the step to nearest with a half rounded up, so that small
differences move the offset up and down alike.

The context write stores new as the tracked offset. The record's
``estimate`` is E, which for a one-sided page is the one-sided E of
section 5.4, also when the status is NO_UPDATE.

7. Timing
=========

The estimator takes one page at a time. It takes a page in a cycle in which
``hist_est_page_valid`` and its ready are high, reserves a completion entry,
reads the context, and pushes the record in the same cycle as the context
write. The next page can be taken in the push cycle. The cycles from the
page take to the record push are given in the table below. They hold when
the completion queue has room at the take, the context read is granted when
requested, and the context word arrives at most 4 cycles after the grant.
Every cycle spent waiting for room or for the grant adds one cycle.

=====================================  ==========================
Page                                   Cycles from take to push
=====================================  ==========================
P = 1                                  12 at most
P = 2                                  36 at most
P = 3                                  43 at most
INPUT_ERROR or aborted when taken      3 at most
=====================================  ==========================

The cycles per job are these figures, because the next page is taken in the
push cycle of the one before. The logarithms, z values and the fit of a page
do not depend on the context and are computed while the context is read.

A job that is aborted after its take and before its context write pushes an
ABORTED record once it holds its reservation and, when its context read was
requested, once the word of that read has arrived. It writes no context.

8. Worked examples
==================

8.1 Hard read, context sigma
----------------------------

The page of the first example is given in the table below. The context has
sigma = 256 (16 DAC steps), gain 1, max_step = 128, lower = -100,
upper = 100 and offset = -40. The job has read_offset = -3, min_err = 4 and
update set.

======  =====  =====  ======  ======
Level   n0     n1     e10     e01
======  =====  =====  ======  ======
3       16500  16268  9       41
======  =====  =====  ======  ======

The logarithms are L(16500) = 3584, L(16268) = 3572, L(9) = 812 and
L(41) = 1362. The 10 side has x = 2772, i = 173 and z10 = 836, and the 01
side x = 2210, i = 138 and z01 = 719. Both sides are used, one of each kind,
so dz = 117 and E = 0 + ((256 * 117 + 256) >> 9) = 59. The update gives
estimate = -48 + 59 = 11, diff = 51, step = (51 + 1) >> 1 = 26 and
new = -14. The status is UPDATED.

8.2 Three planes, common-slope fit
----------------------------------

The page of the second example has n0 = 16390, n1 = 16378, min_err = 4 and
the level offsets and counts given in the table below, with the z values of
the used sides.

======  =====  =====  =====  =====  =====
Level   t      e10    e01    z10    z01
======  =====  =====  =====  =====  =====
0       -19    2      210    --     571
1       -13    3      95     --     645
2       -6     6      37     864    726
3       0      18     14     785    801
4       6      47     5      709    876
5       13     130    1      621    --
6       19     290    0      540    --
======  =====  =====  =====  =====  =====

S1 is levels 2 to 6 and S2 levels 0 to 4, so k1 = k2 = 5. The sums are
T1 = 32, T2 = -32, Z1 = 3519, Z2 = 3619, Q1 = Q2 = 602, P1 = 17403 and
P2 = -18334, giving sxx1 = sxx2 = 1986, sxz1 = -25593, sxz2 = 24138,
num = 248655, den = 19860, tsum = 0, zsum = -500, N = -79440000 and
D = 6216375. Then q = floor(165096375 / 12432750) = 13 and E = -13 (-0.81
DAC steps). With read_offset = 6, offset = 100, gain 1 and the context of
section 8.1, estimate = 83, diff = -17, step = -8 and new = 92.

8.3 One-sided hard read
-----------------------

The page of the third example is a hard read with n0 = n1 = 16384,
e10[3] = 0, e01[3] = 2100 and min_err = 4. Only the 01 side is used, and
L(16384) + L(2100) - L(16384) = 2816 >= L(4) + 256 = 768, so the page is one-sided
with E = 0 + 128 = 128. With read_offset = 19, offset = 300 and the context
of section 8.1, estimate = 432, diff = 132, step = 66 and new = 366.
