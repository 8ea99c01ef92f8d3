..
   ==========================================================================
   algorithm.rst
   Fixed-point decoding algorithm
   ==========================================================================

==================================
Nylon-LDPC Decoding Algorithm
==================================

1. Decoder
==========

Nylon-LDPC runs layered offset min-sum in fixed point. The result of a job is
defined by a plain sequential layered decoder, given in this document, that
processes the layers of the code in table order and the edges of each layer
in table order. The hardware overlaps layers but produces exactly the same
posteriors, decisions, iteration count, unsatisfied-check count and status.
The sum-product algorithm and its min-sum message domain are those of A. Blad,
"Efficient Decoding Algorithms for Low-Density Parity-Check Codes", chapter 3
(Decoding). The early-decision rules of section 6 follow chapter 4 of the same
thesis (Decoder approximations), with its dynamic threshold and soft
thresholds fixed to the form given here.

2. Notation and number formats
==============================

The code has R block rows (layers), N block columns, K = (N - R) * Z
information bits and E nonzero circulants. Edge j of layer l has block column
``c(l, j)`` and shift ``s(l, j)``. Check i of layer l (lane i, 0 <= i < Z) is
connected through edge j to codeword bit ``b(l, j, i) = c(l, j) * Z + ((i +
s(l, j)) mod Z)``.

The number formats are given in the table below.

==================  =========  ====================================================
Quantity            Format     Range
==================  =========  ====================================================
Posterior P         8-bit      two's complement, saturated to [-127, 127]
LLR table entry     8-bit      two's complement, -128 is read as -127
Message R           6-bit      sign and magnitude, magnitude 0 to 31
Q                   8-bit      two's complement, saturated to [-127, 127]
Offset              3-bit      0 to 7
Threshold           7-bit      0 to 127
==================  =========  ====================================================

``sat(x)`` clips x to [-127, 127]. ``sgn(x)`` is 1 when x < 0 and 0
otherwise, so zero counts as positive and decides bit 0. The hard decision of
a bit is ``sgn(P)``.

3. Initialization
=================

For every bit, the LLR table index is ``{plane2, plane1, plane0}`` with absent
planes taken as zero, and the initial posterior is the table entry at that
index. Every bit starts unfrozen. Every layer starts unvisited.

The initial syndrome is computed from the initial hard decisions. Check i of
layer l is unsatisfied when the XOR of ``sgn(P[b(l, j, i)])`` over the edges
of layer l is 1. The initial unsatisfied-check count U0 is the number of
unsatisfied checks over all layers. A codeword with U0 = 0 is clean.

4. Layer update
===============

One layer visit processes layer l with the current posteriors. For the
edges j of the layer, in order, and every lane i, with ``b = b(l, j, i)``:

Read pass::

    if the layer is unvisited in this codeword:  Rold = 0
    else if applied(l, j, i) = 0:                Rold = 0
    else:                                        Rold = decode(record(l, i), sign(l, j, i), j)

    if frozen(b):  Q = P[b]
    else:          Q = sat(P[b] - Rold)

    mag(j) = 31 if frozen(b), else min(|Q|, 31)
    read_sign(j) = sgn(P[b])

Check record, per lane::

    min1  = smallest mag(j) over the layer
    index = the first j (lowest position) with mag(j) = min1
    min2  = smallest mag(j) over j != index
    parity = XOR of sgn(Q(j)) over the layer
    check  = XOR of read_sign(j) over the layer     (1: check unsatisfied)

Message decode, for edge j of a record::

    m = min2 if j = index, else min1
    |R| = max(m - offset, 0)
    decode(record, sign, j) = -|R| if sign = 1, else +|R|

New message of edge j: ``Rnew = decode(new record, parity XOR sgn(Q(j)), j)``.

Write pass, for edges in order::

    if not frozen(b):
        Pnew = sat(Q + Rnew)
        P[b] = Pnew
        sign(l, j, i) = parity XOR sgn(Q(j)), applied(l, j, i) = 1
        frozen(b) = 1 if early decision is on and check = 0
                         and |Pnew| >= threshold(iteration), else 0
        flip(j) = (sgn(Pnew) != read_sign(j))
    else if check = 1:
        frozen(b) = 0                      (release, P[b] unchanged)
        applied(l, j, i) = 0
        flip(j) = 0
    else:
        applied(l, j, i) = 0               (P[b] unchanged)
        flip(j) = 0

After the write pass, ``record(l, i)`` holds the new min1, min2 and index,
and the layer is visited. Every edge of the layer reads before any edge
writes, and ``frozen(b)`` in the write pass is the frozen bit as the edge
read it. Where the bits of a layer are distinct, the order of the edges
within the layer does not change any result. A block row that repeats a
column reaches some bits through several edges, and the writes then follow
table order. A bit reached by several edges keeps the posterior and frozen
bit of its last write, and counts as frozen from the end of the layer's
write pass (interface specification, section 4.6).

The new record is stored for every lane, frozen or not. A message that was
not added to the posterior is marked not applied, so it is never subtracted
later. Messages added before a bit froze stay in its posterior.

Without early decision no bit is ever frozen, every message is applied, and
the rules reduce to plain layered offset min-sum.

5. Termination and counts
=========================

A job runs iterations 1, 2 and so on, each visiting layers 0 to R - 1 in
order. Its outcome is decided as follows.

1. A clean codeword (U0 = 0) is not decoded. It ends converged with zero
   iterations and an unsatisfied-check count of zero.
2. A job with an iteration limit of zero that is not clean ends LIMIT with
   zero iterations and count U0.
3. A layer visit is clean when its check bit is zero in every lane and no
   lane of any edge flipped. A counter of consecutive clean layers starts at
   zero, counts up on a clean visit and returns to zero on any other. When it
   reaches R, the job ends converged, with the current iteration as its
   iteration count and an unsatisfied-check count of zero. The counter runs
   across iteration boundaries.
4. At the end of iteration t (after layer R - 1), the iteration's
   unsatisfied-check count U(t) is the number of checks whose check bit was 1,
   summed over the iteration's layer visits.
5. If t equals the limit, the job ends LIMIT with t iterations and count U(t).
6. Otherwise the stall rule is applied. The best count starts at U0. If U(t)
   is below the best count, the best count becomes U(t) and the stall counter
   returns to zero, else the stall counter counts up. When the stall window is
   not zero and the stall counter reaches it, the job ends STALL with t
   iterations and count U(t).

Convergence is tested at every layer and takes precedence over the rules at
the end of the iteration.

A converged job streams its information bits and ends SUCCESS when the CRC
matches, CRC_FAIL otherwise. A LIMIT or STALL job streams its information bits
with the pass flag clear. The hard decisions streamed are those after the
last layer visit whose writes were committed.

6. Early decision
=================

Early decision is enabled per job by ``ed_enable`` and applies only in builds
that include it. Iterations are numbered from 1. The threshold of iteration t
is ``threshold[min(t, 4) - 1]`` from the job's four-entry table, so entry k
serves iteration k + 1 and the last entry holds for every later iteration. A bit freezes in the write pass of a layer when its new posterior
magnitude reaches the threshold and the layer's check is satisfied in its
lane. It is released in the write pass of any layer whose check fails in its
lane. While frozen, the bit enters every min search with magnitude 31 and its
sign enters both parities, and neither its posterior nor its decision
changes.

The hardware writes a frozen lane's posterior only to release it. It writes
a frozen lane's sign entry only where its applied bit is still set, or on the
first visit of the layer in the codeword, so every sign lane of a layer is
written before it is used. These gates change the number of writes, never
the result defined in section 4.

7. Soft reads and the LLR table
===============================

The LLR table of a job belongs to firmware. This section gives the NAND page
model of the testbench and the rule by which the tests and measurements build
a table from it.

7.1 Page model
--------------

A cell storing bit 0 has its voltage drawn from a Gaussian of mean +1, and a
cell storing bit 1 (the lower, erased level) from a Gaussian of mean -1. Both
have standard deviation sigma. The cell-voltage signal-to-noise ratio is
``SNR = 10 log10(1 / sigma^2)`` dB, half the distance between the two means
over sigma, and it is the dB axis of every soft-read figure. A hard read at
voltage 0 then has the raw bit error rate ``Q(1 / sigma)``.

A page is read at seven ascending levels ``t0`` to ``t6``. Level ``t3`` is the
hard level, and the others are placed on either side of it. The soft-read
measurements and acceptance tests use ``t(k) = (k - 3) * 0.4 * sigma``. A
plane reads 1 as follows:

- plane 0 when ``v < t3``;
- plane 1 when ``t1 <= v < t5``;
- plane 2 when ``t0 <= v < t2`` or ``t4 <= v < t6``.

The seven levels cut the voltage axis into eight bins, and the three planes
give each bin its own table index, in a Gray code. The bins are given in the
table below, with ``t-1`` taken as minus infinity and ``t7`` as plus
infinity.

=====  ==================  =======  =======  =======  ===========
Bin    Voltage             Plane 2  Plane 1  Plane 0  Table index
=====  ==================  =======  =======  =======  ===========
0      ``v < t0``          0        0        1        1
1      ``t0 <= v < t1``    1        0        1        5
2      ``t1 <= v < t2``    1        1        1        7
3      ``t2 <= v < t3``    0        1        1        3
4      ``t3 <= v < t4``    0        1        0        2
5      ``t4 <= v < t5``    1        1        0        6
6      ``t5 <= v < t6``    1        0        0        4
7      ``t6 <= v``         0        0        0        0
=====  ==================  =======  =======  =======  ===========

A two-plane read uses planes 0 and 1, so it has the four indices 0 to 3 with
soft levels ``t1`` and ``t5``, and a hard read has indices 0 and 1.

7.2 LLR table
-------------

The channel LLR of table index x is ``L(x) = ln(P(x | 0) / P(x | 1))``, where
``P(x | b)`` is the probability under the distribution of bit b that the
cell reads as x, summed over every bin that reads as x with the job's planes.
The table entry is ``round(S * L(x))``, rounded half away from zero and
clipped to [-127, 127], where S is the table scale in steps per nat. An
index that no bin reads as gets +1 when its plane 0 is 0 and -1 otherwise.
The soft-read measurements and acceptance tests use S = 4 and a min-sum
offset of 2 (half a nat). The floating-point sum-product decoder of the
measurements takes ``L(x)`` itself as its channel LLR.
