..
   ==========================================================================
   trk_microarchitecture.rst
   Tracking engine units, memories and internal interfaces
   ==========================================================================

=============================================================
Nylon-LDPC Read-Threshold Tracking Engine Microarchitecture
=============================================================

1. Units
========

``nyl_trk_top`` holds four units and the reset synchronizer. The units are
given in the table below.

================  ==============================================  =========================================
Unit              Owns                                            Talks to
================  ==============================================  =========================================
``nyl_trk_regs``  APB registers, job queue (8), completion        APB, ``nyl_trk_hist`` (offer, abort,
                  queue (8), abort, interrupt, context command    unknown frames), ``nyl_trk_est``
                  registers, with ``nyl_trk_queue``               (reserve, record, abort),
                                                                  ``nyl_trk_ctx`` (context commands)
``nyl_trk_hist``  Frame matching, plane registers, per-level      ``s_axis``, ``nyl_trk_regs``,
                  counts, two page slots                          ``nyl_trk_est`` (page)
``nyl_trk_est``   Page estimate, context update, completion       ``nyl_trk_hist``, ``nyl_trk_ctx``,
                  record                                          ``nyl_trk_regs``
``nyl_trk_ctx``   Context table (256 x 63 bits with parity),      ``nyl_trk_est``, ``nyl_trk_regs``,
                  context valid flags, read-port arbitration,     lookup port
                  held APB writes, lookup pipeline
================  ==============================================  =========================================

``nyl_trk_regs`` decodes APB, runs its phases, and holds the abort, the
error status, the interrupt, the context command registers and the read data.
It holds ``nyl_trk_queue`` (instance ``u_queue``), which owns the staged job
fields, the submit checks, the job queue and the completion queue, and drives
the offer to ``nyl_trk_hist`` and the room to ``nyl_trk_est``. Each module has
its own bound checker.

The job queue holds every outstanding job, from its submit to the push of
its completion record, with three pointers: the next free entry, the offered
job and the oldest job. A job leaves the queue when its record is pushed, so
the queue also gives the outstanding tags for the ``SUBMIT_TAG`` check. The
offer is read from the offered entry through a multiplexer and has no
register of its own, because a submit never writes an entry while it is
offered.
``nyl_trk_est`` takes job fields only from the page that ``nyl_trk_hist``
hands it.

The context valid flags sit in ``nyl_trk_ctx`` beside the table rather than
in the register unit, because the lookup and the estimator read a flag in the
cycle of their table read and a landing APB write sets it.

2. Memories
===========

The context table is one ``nyl_ram_1r1w`` of 256 words of 63 bits with one
parity bit per word, mapped to two ``fakeregfile_128x64`` macros. Its read
port serves the estimator, APB read commands and lookups in that order of
priority. Its write port serves the estimator and APB write commands, the
estimator first. The queues and the staged fields are flops.

3. Internal interfaces
======================

Signals are named source_destination_meaning. Every valid, pulse and ready
below is driven from a flop of its source unless the table says otherwise.

3.1 Offer and abort
-------------------

The offer and abort signals are given in the table below.

==============================  ======  =================  ==================================================
Signal                          Width   Driver             Meaning
==============================  ======  =================  ==================================================
``regs_hist_offer_valid``       1       ``nyl_trk_regs``   A job is offered (the oldest whose frame has not started)
``regs_hist_offer``             struct  ``nyl_trk_regs``   ``nyl_trk_offer_t``: job fields and aborted flag
``hist_regs_offer_take``        1       ``nyl_trk_hist``   The offered job is taken in this cycle
``hist_regs_unknown``           1       ``nyl_trk_hist``   A frame with another tag starts being discarded
``regs_units_abort``            1       ``nyl_trk_regs``   The abort cycle (interface specification, section 6.3),
                                                           gated by ``psel`` and ``penable``
==============================  ======  =================  ==================================================

``hist_regs_offer_take`` may be combinational from ``s_axis`` and is high
only while ``regs_hist_offer_valid`` is high. The offer advances in the cycle
after a take. A job is taken in the cycle its frame's first beat is accepted,
or, when the offered job is aborted, in any cycle in which no frame is in
progress. An abort in the cycle of a take applies to the job taken, so
``nyl_trk_hist`` marks it aborted. ``nyl_trk_regs`` marks every queued job
that has not been taken aborted in the abort cycle.

An ``ABORT`` write with all four strobes set is never refused, so
``nyl_trk_regs`` decodes it in the setup phase into a flop, and
``regs_units_abort`` is that flop gated by ``psel`` and ``penable`` in the
first access cycle, the abort cycle. The gate keeps a setup phase that is
dropped before its access phase from aborting, and it makes
``regs_units_abort`` combinational from those two ports.

3.2 Page handoff
----------------

The page handoff is a valid and ready pair with a release, given in the
table below.

==============================  ======  =================  ==================================================
Signal                          Width   Driver             Meaning
==============================  ======  =================  ==================================================
``hist_est_page_valid``         1       ``nyl_trk_hist``   A page waits
``hist_est_page``               struct  ``nyl_trk_hist``   ``nyl_trk_page_t``: job, flags and counts
``est_hist_page_ready``         1       ``nyl_trk_est``    The estimator takes the page when valid
``est_hist_page_release``       1       ``nyl_trk_est``    The estimator no longer reads the taken page,
                                                           combinational from ``regs_units_abort``
==============================  ======  =================  ==================================================

``hist_est_page`` is page slot 0 of ``nyl_trk_hist`` (section 4.2). The
estimator copies the job fields, the flags and the counts of the hard level
at the take. Its side unit reads the other level counts from
``hist_est_page`` as it issues them, so slot 0 is held, with its job fields
and counts unchanged and not offered, from the take to the release. The
release comes with the last issue (2, 6 and 14 cycles after the take for 1,
2 and 3 planes), or in the cycle of the push decision, the cycle before the
record push, when the page ends first. An abort ends the page in its own
cycle, which makes the release combinational from ``regs_units_abort``. A
release while no page is held has no effect.
``est_hist_page_ready`` must stay high until a page is taken, because
``nyl_trk_hist`` takes a short frame on it while a page waits (section 4.3).
``nyl_trk_hist`` sets the aborted flag of the waiting pages in the abort
cycle. A page taken in the abort cycle is aborted by ``nyl_trk_est``.

3.3 Completion
--------------

The completion signals are given in the table below.

==============================  ======  =================  ==================================================
Signal                          Width   Driver             Meaning
==============================  ======  =================  ==================================================
``regs_est_cpl_room``           1       ``nyl_trk_regs``   An entry can be reserved (records plus reservations below 8)
``est_regs_cpl_reserve``        1       ``nyl_trk_est``    Reserve one entry, only while room is high
``est_regs_cpl_valid``          1       ``nyl_trk_est``    Push a record into the reserved entry
``est_regs_cpl``                struct  ``nyl_trk_est``    ``nyl_trk_cpl_t``
==============================  ======  =================  ==================================================

The estimator holds at most one reservation and pushes exactly one record
per job, into its reservation. A push removes the job from the job queue in
the same cycle.

3.4 Context table
-----------------

The context table signals are given in the table below.

==============================  ======  =================  ==================================================
Signal                          Width   Driver             Meaning
==============================  ======  =================  ==================================================
``est_ctx_rd_valid``            1       ``nyl_trk_est``    Read request, held until granted
``est_ctx_rd_ctx``              8       ``nyl_trk_est``    Context to read
``ctx_est_rd_ready``            1       ``nyl_trk_ctx``    Grant, combinational, low while an APB write to
                                                           that context waits
``ctx_est_rsp_valid``           1       ``nyl_trk_ctx``    Read result, 2 cycles after the grant
``ctx_est_rsp``                 struct  ``nyl_trk_ctx``    ``nyl_trk_ctx_rsp_t``: word, valid flag, parity error
``est_ctx_wr_valid``            1       ``nyl_trk_est``    Write the context, always accepted
``est_ctx_wr_ctx``              8       ``nyl_trk_est``    Context to write
``est_ctx_wr_word``             63      ``nyl_trk_est``    Word to write
``est_ctx_hold``                1       ``nyl_trk_est``    The estimator holds a context, from its read grant
                                                           to its record push
``est_ctx_hold_ctx``            8       ``nyl_trk_est``    The context held
``regs_ctx_cmd_valid``          1       ``nyl_trk_regs``   A context command, one-cycle pulse, one at a time
``regs_ctx_cmd``                struct  ``nyl_trk_regs``   ``nyl_trk_ctx_cmd_t``, held until the next command
``ctx_regs_cmd_done``           1       ``nyl_trk_ctx``    The command has finished (write landed, read data ready)
``ctx_regs_rsp``                struct  ``nyl_trk_ctx``    ``nyl_trk_ctx_rsp_t`` of a read, valid with done
==============================  ======  =================  ==================================================

``nyl_trk_regs`` keeps ``CTX_STATUS.busy`` set from a command until its
``ctx_regs_cmd_done``, so ``nyl_trk_ctx`` holds at most one APB command. A
table read in the same cycle as a write to the same context returns the
written word.

Every requester reads the table in the cycle it is granted the read port, the
lookup with its address taken straight from ``lkp_ctx``. The estimator, which
has the first claim, is granted in the cycle of its request unless an APB
write to the same context waits. ``ctx_regs_cmd_done`` of a read comes the
cycle after its table read, with ``ctx_regs_rsp`` taken from the table output
in that cycle, so ``CTX_RDATA0`` and ``CTX_RDATA1`` hold the context 3 cycles
after the access cycle of the ``CTX_CMD`` write, or 4 when the estimator takes
the read port first.

4. Input unit
=============

4.1 Counts
----------

``nyl_trk_hist`` counts each plane in the cycle its beat is taken and keeps
no copy of a whole column. The decoded beat and planes 0 and 1 of the
current column are held in three 256-bit registers, each loaded on its own
beat. With the plane 2 beat, the plane 1 register is loaded with plane 1 and
not plane 2, which is all that the cycle after plane 2 reads of the two
planes. Four 256-lane popcounts work as two pairs. For a level j, one
popcount of a pair counts the cells decoded 0 that read below the level
(e10[j]) and the other the cells decoded 1 that read at or above it
(e01[j]), both from one mask of the cells that read below the level. The
levels are counted in the cycles given in the table below.

=====================  =====================  =====================
Cycle                  Pair A                 Pair B
=====================  =====================  =====================
Plane 0 beat           n1 (empty mask)        Level 3
Plane 1 beat           Level 1                Level 5
Plane 2 beat           Level 0                Level 6
Cycle after plane 2    Level 2                Level 4
=====================  =====================  =====================

The decoded beat issues no count, so the cycle after plane 2 falls on the
decoded beat of the next column or on a cycle without a beat. One beat is
therefore taken per cycle for every plane count. Levels that a job does not
use are never issued, and n0 is added as 256 minus the n1 count of each
column.

A popcount sums groups of 64 lanes into registers, and its four group sums
are added to the count in the next cycle. Every count has a 16-bit register,
and each popcount has one adder shared by the counts of its four cycles. A
job's page is complete 2 cycles after the end of the job, when its last
count has landed.

4.2 Page slots
--------------

A page waits for the estimator from the end of its job until the estimator
takes it, first in the count registers and then in one of two page slots. Each
slot holds the job fields, the flags and the counts of one page. Slot 0 drives
``hist_est_page``. The estimator holds it from its take to its release
(section 3.2), and at the release slot 1 shifts into it. A page moves from the
count registers in the cycle its counts are complete if a slot is free after a
release in that cycle, and otherwise in the cycle of the next release. It
moves into the first free slot. The move clears the count registers, and a
page reaches the estimator 3 cycles after its TLAST beat at the earliest. Each
of the two ended entries takes the job fields when the job is taken and its
flags when the job ends, and the counting logic keeps only the job's plane and
column counts. The abort cycle sets the aborted flag of both ended entries and
of both page slots, including a page that shifts in that cycle.

The counts of a page cover every plane taken, including those of an
incomplete last column. Such a page ends INPUT_ERROR or ABORTED, and its
completion record carries no counts.

4.3 Input ready
---------------

Between frames, ``s_axis_tready`` is set for an offered job that is not
aborted as given in the table below, from the pages in the unit after the
cycle in which it is decided. Pages waiting are those in the count registers
and the slots that the estimator has not taken, and the held page is counted
only where the table says so. The estimator is idle when its ready is high
and slot 0 is empty. The offer
of a take cycle never raises the ready, because it is the job just taken, so
the ready is low in the cycle after a one-beat frame.

==============  ===============================================================
Pages waiting   Frame taken
==============  ===============================================================
0               Always
1               When the offered job has at least 16 columns, or the estimator
                is idle
2               When the offered job has at least 16 columns and no page is
                held
3 or more       Never
==============  ===============================================================

The pages waiting at the decision are in the page slots already or move
there when their counts are complete, at most 2 cycles after the decision,
while the new job's first count lands 3 cycles after it at the earliest.
The estimator keeps its ready high until it takes a page, so an idle
estimator takes the waiting page within 3 cycles. A job of fewer than 16
columns therefore never has more than one page ahead of its own at the
estimator, which bounds its record latency (section 4.5). An aborted job
taken without a frame has no counts and needs only a free ended entry.

4.4 Frames back to back
-----------------------

The estimator takes at most 12, 36 and 43 cycles per job for 1, 2 and 3
planes (Tracking Engine Algorithm Specification, section 7). A frame of at
least 16 columns lasts at least 32, 48 and 64 beats, at least 12 beats longer
than the estimator's work on its own page. When frames k and k + 1 are sent
back to back and both have at least 16 columns, ``s_axis_tready`` is high in
the cycle after the TLAST beat of frame k exactly when the estimator has
released page k - 2 by then, because pages k - 1 and k are then the only
pages in the unit. A page is released 2, 6 and 14 cycles after its take for
1, 2 and 3 planes (section 3.2).

Let W(k) be the estimator's work ahead of page k, in cycles, when frame k is
taken: the rest of its current page and every page waiting before page k. Let
C(k) be the estimator's cycles on page k and D(k) the beats of frame k. The
estimator reaches page k no earlier than 3 cycles after its TLAST beat and no
later than W(k) cycles after the take. In a run without lost cycles, frame
k + 1 is taken D(k) cycles after frame k, so W(k + 1) = max(W(k) - D(k), 2) +
C(k), which is at most max(W(k) - 12, C(k) + 2).

Page k - 2 is released by the TLAST beat of frame k when W(k - 2) and its own
release time are together at most D(k - 2) + D(k - 1) + D(k) - 1. That sum is
at least 95, and at least 111 when page k - 2 has two or three planes. A run
that starts with no page waiting has W at most 43 at its first frame. A run
that follows shorter frames has W at most 85, because the last shorter frame
was taken with at most 45 cycles of work ahead of it (section 4.5), and a
one-column three-plane frame adds 43 cycles of work in 4 beats. W then falls
by at least 12 with every complete frame of the run, so page k - 2 is always
released in time (85 + 14 = 99 is below 111) and no cycle is lost, for every
mix of plane counts. The page of the last shorter frame is released at most 59
cycles (45 + 14) after its take, and the sum over it and the first two frames
of the run is at least 4 + 32 + 32 - 1 = 67. A frame cut short on its first
beat adds 3 cycles of work in 2 cycles, so a series of them raises W by one
cycle per frame. W stays at or below 85 all the same, because at most two
pages wait at a take and two three-plane pages never wait behind a current
page of 43 cycles. The ``throughput_mix`` test sends every pair and triple of
plane counts at 16 columns and longer frames in every order from an idle
engine, and ``long_after_short`` and ``throughput_short`` send runs of them
after one to five shorter frames. The ``nyl_trk_hist_checker`` assertion that
``s_axis_tready`` follows such a TLAST beat whenever at most one earlier page
is in the unit holds in every test.

Every cycle that the estimator waits for completion queue room or for its
context read grant adds to C. With up to 12 such cycles per job, C(k) stays at
or below D(k) (36 + 12 = 48 for two planes), so W does not grow. From no page
waiting W stays at or below 57, and no cycle is lost either. After shorter
frames W can reach 108, and up to 108 + 2 - 95 = 15 cycles can be lost between
one-plane frames of 16 columns. This case is derived, not run, because no test
lets the completion queue fill while it measures the input timing.

A frame of fewer than 16 columns waits after the TLAST beat before it until
the estimator has taken that page or is idle. Short frames therefore go at
the estimator's pace and lose at most its cycles per job ahead at each
boundary, and one cycle more. That cycle is lost when a frame of one column
and one plane (2 beats) is taken in the cycle after the TLAST beat of a page
that an idle estimator takes 3 cycles after that beat. Two pages then wait
for one cycle, so a short frame behind it waits one cycle longer. A frame of
at least 16 columns is taken with those two pages waiting and loses nothing.

4.5 Record latency
------------------

A record is pushed C cycles after its page is taken and can be read at
``CPL_HEAD0`` from the next cycle. With the estimator idle, the record of a
three-plane page can be read 3 + 43 + 1 = 47 cycles after its TLAST beat.
When a frame is taken, the input rules leave at most 45 cycles of the
estimator's work ahead of its page for a job of fewer than 16 columns (the
current page, or one waiting page for an idle estimator) and at most 85
cycles for a job of at least 16 columns (section 4.4).

With W the work ahead from the first beat, the record can be read at most
max(3, W + 1 - D) + C + 1 cycles after the TLAST beat. A frame cut short
ends INPUT_ERROR and takes the estimator 3 cycles. The worst cases,
without waits for completion queue room or the context read grant, are
given in the table below. All are within the 100 cycles of the Tracking
Engine Interface Specification, section 5.3. They are derived, not run,
because the ``latency`` test sends each frame to an idle estimator. The pages
ahead of every frame at its take are asserted in ``nyl_trk_hist_checker``.

===============================================  ======  ========================
Frame                                            W       Latency at most (cycles)
===============================================  ======  ========================
At least 16 columns, complete, two planes        85      75
At least 16 columns, TLAST on its first beat     85      89
Fewer than 16 columns, one column, three planes  45      86
===============================================  ======  ========================

5. Synthesis
============

``make synth-trk`` synthesizes the whole engine, flattened, at 2,604 ps for
ASAP7. On commit ``de62266`` its summary counts 36,746 cells (36,748 in the
Yosys statistics that its cell check reads), under the 40,000 that a whole
layout may take, with a worst setup slack of +703.0 ps at WC and +1,291.2 ps
at BC before placement. The sources before the changes counted 41,010 cells.
With the register unit split and its queue trimmed as well (commit
``92f77fd``), the check reads 37,281 cells, with +693.5 ps at WC and
+1,289.1 ps at BC. The trim removes 98 flops but adds cells in the flattened
run, because the offer is now read from its queue entry through a
multiplexer. With the page register of the input unit (section 4.2,
commit ``f455b2a``), the check reads 38,174 cells (38,172 in the summary),
with +686.8 ps at WC and +1,281.2 ps at BC under the earlier port
constraints. Under the current constraints (Nylon-LDPC Implementation on
ASAP7, section 2), where every input arrives 0.50 P after the clock edge
instead of 0.30 P, the same sources on commit ``521fe43`` give the same cell
counts, with +166.0 ps at WC and +760.4 ps at BC. In both runs the worst WC
path runs from ``s_axis_tdata`` through the lane masks to a group sum
register of a popcount. With the two page slots of the input unit and the
held slot (sections 3.2 and 4.2, commit ``db0a4aa``), the check reads 39,565
cells (39,563 in the summary), with +153.4 ps at WC and +754.9 ps at BC, and
the worst WC path runs from ``paddr`` into a job queue entry.

The cells and flops of each unit are given in the table below. They come
from the same flow with the hierarchy kept (``SYNTH_HIERARCHICAL=1``), on
commit ``471a5f6`` and on commit ``de62266``. On ``471a5f6`` the input unit
still had its first page register, and ``de62266`` removed it. The current
page slots (section 4.2) came later, so neither column shows the current
sources, which have not been synthesized by unit.
Logic is not optimized across kept modules, so the totals are above the
flattened count. ``nyl_trk_regs`` did not change, and its two figures show
the spread of the mapping between runs.

=====================================  ========  ========  ========  ========
Unit                                   Cells     Flops     Cells     Flops
                                       471a5f6   471a5f6   de62266   de62266
=====================================  ========  ========  ========  ========
``nyl_trk_regs``                         9,707     1,787     9,391     1,787
``nyl_trk_hist`` without its counts      2,639       652     1,061       219
``nyl_trk_hist_count``                  14,578     1,643    13,290     1,140
``nyl_trk_est`` without its parts        3,116       486     3,116       486
``nyl_trk_est_side``                     3,647       291     3,633       291
``nyl_trk_est_fit``                      7,407       354     7,481       354
``nyl_trk_ctx`` without its table        2,266       420     2,266       420
Context table wrapper (2 macros)           377         1       377         1
Top level and reset synchronizer             5         2         5         2
Total                                   43,742     5,636    40,620     4,700
=====================================  ========  ========  ========  ========

Each of the four popcounts of ``nyl_trk_hist_count``, synthesized alone with
Yosys and ABC against the same libraries, takes 1,023 cells with 28 flops,
against 1,227 cells with 89 flops with two register stages and groups of 16
lanes.
