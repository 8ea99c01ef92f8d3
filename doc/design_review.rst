..
   ==========================================================================
   design_review.rst
   Faults found in the plan and their fixes
   ==========================================================================

================================
Nylon-LDPC Design Review
================================

1. Method
=========

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it (operations that meet on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. Each fault below was
shown with a failing case, and the plan was fixed before the RTL was written.
A later reading of the plan and the requirements added the cases of section
3.

2. Findings on the plan
=======================

The findings are given in the table below. Tests are top-level tests of
``make test`` unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A job converges at layer 15. The reads of the next layers have already
       set their scoreboard bits and are squashed, so the bits stay set and
       the next codeword hangs on its first read of such a column. The same
       holds after LIMIT, abort and parity stops, and for a write with every
       lane masked.
     - high
     - A scoreboard bit clears when its write slot retires, whether written,
       masked or squashed. After a stop the core drains and flushes the
       scoreboard, Q FIFO and records in one cycle before the hand-over, and
       no write of layer l + 1 commits before the verdict of layer l.
     - ``stop_positions`` (default and ``hazard`` codes, both banks);
       scoreboard-empty assertion in ``nyl_core_checker``
   * - 2
     - Frames matched to jobs by position. Job 3's frame never comes, so job 3
       takes frame 4, job 4 takes frame 5 and the last job waits forever.
     - high
     - Frames are matched by tag. A frame for a later job completes the jobs
       ahead of it with INPUT_ERROR. A frame that matches no waiting job is
       discarded. An aborted QUEUED job completes without a frame.
       ``s_axis_tready`` is low while no job waits.
     - ``framing``
   * - 3
     - Early decision gates sign writes per lane, but a layer's messages count
       as valid once the layer is written. A lane frozen before a layer's
       first visit is never written in this codeword and is later read from
       reset (false parity error) or from an earlier codeword.
     - high
     - On the first visit of each layer in a codeword every sign lane is
       written. Gating applies after that.
     - ``early_decision`` (codewords after reset and after other
       codewords, compared with the model); no parity error without an
       injected fault (testbench check on every run); ``nyl_cnu`` unit test
   * - 4
     - Convergence tested on the parity of Q signs, with no old posterior
       sign in the write pass. With P = +3 and Rold = +10, Q = -7: the Q
       parity is zero but the hard-decision check fails, the bit flips, and
       R clean layers end the job with a nonzero syndrome.
     - high
     - A separate check parity from the signs of P as read. The Q FIFO lane
       carries the sign of P as read, and a flip compares it with the sign of
       Pnew.
     - Success invariant on every job (independent syndrome and CRC of the
       output); ``accept_*``
   * - 5
     - An abort arrives after the TLAST beat of a job is presented but not
       accepted. The beat cannot change, so the block either sends an extra
       frame or completes ABORTED after streaming a pass flag.
     - medium
     - From the cycle ``nyl_out`` takes the TLAST beat, the cycle before it
       is presented, the abort is too late. The job completes with its
       decode status and ``LATE_ABORT`` is set.
     - ``abort`` (abort on a presented TLAST beat under backpressure, and
       with a full completion queue)
   * - 6
     - ``nyl_out`` finds a parity error in word 60 after beats 0 to 59 were
       accepted, and has no way to close the frame.
     - medium
     - Parity is checked before a beat is presented. The corrupted beat goes
       out as the TLAST beat with zero data and the pass flag clear. The same
       early close serves an abort in OUTPUT.
     - ``abort`` (abort during output backpressure); ``parity`` (fault in
       the bank during output)
   * - 7
     - Slot-use budget spent twice. 1,650 useful slots at 85% is 1,941
       cycles, and fill, drain and squashed lookahead push measured use to 81
       to 83%.
     - medium
     - Slot use is useful circulants over the cycles the core holds a
       codeword. The default code is ordered for at least 90% in steady
       state.
     - ``throughput``
   * - 8
     - The Q FIFO and code table copy A, each read and written in one cycle,
       fell on one-port memories, halving the issue rate or stalling APB.
     - medium
     - Every memory read and written in the same cycle uses the 1R1W wrapper
       (fakeregfile macros). Only the magnitude memory is one-port.
     - RAM wrapper port assertions; macro list of ``make synth``
   * - 9
     - Fail-fast bound. The measured iteration time includes read-after-write
       stalls, and timing from the last input beat adds the syndrome walk.
       Both exceed the 300-cycle margin.
     - medium
     - Each code has a fixed iteration length (E plus its static stalls),
       reported by the code design tool. The bound runs from the cycle the
       core takes the codeword to the visible completion record.
     - ``fail_fast`` (LIMIT and STALL at several limits, bound from the
       code's iteration length); iteration length checked cycle by cycle by
       the scheduler unit test

The reviewers also checked and found sound: a clean codeword behind a slow
one neither deadlocks nor reorders, bank turnaround (about 816 cycles) stays
under the decode time at two or more iterations, the Q FIFO peak occupancy
(about 50 of 80 entries), and the CI and layout budgets.

3. Later cases
==============

The cases below came from a second reading of the plan and the
requirements. They are handled in the same way.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 10
     - A QUEUED job with tag 5 is aborted, so tag 5 is free and is reused for
       another page. The first page's frame then arrives, matches the new job
       by tag and decodes cleanly, so the new job reports SUCCESS with the
       wrong page. The same happens after a frame-missing INPUT_ERROR.
     - high
     - A tag whose job ended before its frame began is fenced. A submit of a
       fenced tag is refused until a frame with that tag is discarded or
       firmware writes ``TAG_RELEASE``. A frame with a fenced tag is accepted
       and discarded even when no job waits.
     - ``framing`` (stale frame after abort and after frame-missing, refused
       resubmit, release)
   * - 11
     - A bit frozen wrongly is released at a layer whose message was stored
       but never added to its posterior. The next visit subtracts that
       message, and on frozen visits an old sign is combined with a new
       magnitude, so the posterior drifts for good.
     - high
     - An applied bit per edge and lane beside the sign. A visit that does
       not update the posterior clears it, and a cleared bit makes the old
       message zero until a message is next added.
     - ``early_decision`` (bit-exact against the model, which keeps the
       applied bits, with freezes and releases); ``nyl_cnu`` unit test
   * - 12
     - A parity upset in code table copy A turns an entry of a layer into a
       column the same layer already read. The read waits on its own
       scoreboard bit, the layer boundary is never reached, and neither the
       parity stop nor an abort can end the job.
     - high
     - A read never waits on a scoreboard bit set by its own layer. After a
       copy A parity error the rest of the layer issues as void operations
       that neither wait nor set the scoreboard, so the boundary is reached.
       A read of a later layer waits until every read of the column in the
       row has retired, which the scoreboard tracks with a count per column.
     - Scheduler unit test (random tables that repeat a column in a row,
       checked read after write and cycle by cycle, and copy A parity stops
       at every layer position); top-level copy A fault injection in
       ``parity``; ``formal-sched`` with repeated columns

4. Review of the input, APB, bank and code table changes
========================================================

The cases below came from a reading of the specification after the
back-to-back input path, the registered APB response, the sliced posterior
banks and the packed code tables were added. Cases 13 to 23 were worked
through the RTL, and those with a test in the last column are shown by a
directed top-level test. No case is open.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - A held first beat names a later job, so the job ahead is flushed with
       INPUT_ERROR, and an ABORT of that job has its access cycle in the same
       cycle. The specification treated this abort as one in LOADING, so the
       tag would not be fenced and its late frame could match a resubmitted
       job with another page.
     - high
     - None in the RTL, which fences the tag of a flushed job whatever the
       abort does. The specification now gives the outcome: INPUT_ERROR when
       the access cycle is in or after the flush cycle, ABORTED before it,
       and the tag fenced in both cases.
     - ``abort_flush`` (abort swept from four cycles before to four after
       the held beat, fenced resubmit, late frame discarded)
   * - 14
     - The specification raised ``s_axis_tready`` in ``Load`` and
       ``Discard`` with no exception for the cycle the TLAST beat is
       accepted, so the next first beat could be taken into a bank that is
       not FREE.
     - high
     - None in the RTL, which sets the next value from the next frame state.
       The text now says so, and the checker asserts that only a FREE bank
       is claimed.
     - ``bank_turn`` (three back-to-back frames behind a job decoding to a
       high limit, directly and behind an unknown frame)
   * - 15
     - The specification failed "the job being loaded" on a copy B parity
       error, but copy B is read by the initial syndrome walk of the job
       whose frame has just ended.
     - high
     - None in the RTL, which fails the walk job. The text now names that
       job.
     - ``walk_parity``
   * - 16
     - An ABORT of the offered job lands in the cycle before its first beat,
       while ``s_axis_tready`` is already high, so the beat might load an
       aborted and fenced job.
     - medium
     - None in the RTL, because the match requires the offered job's abort
       flag clear. A beat accepted after the access cycle is held and its
       frame discarded with ``UNKNOWN_FRAME``, and one accepted in that cycle
       loads the job, which then ends ABORTED in LOADING.
     - ``abort_offered`` (the first beat released around the access cycle
       with ``s_axis_tready`` high, and waiting behind two held banks while
       ``s_axis_tready`` is made to rise around it, so the beat is taken
       before, in, one cycle after and two cycles after the access cycle)
   * - 17
     - A probe of a waiting first beat could act on a TID register that
       follows non-first beats or idle cycles.
     - medium
     - None in the RTL. The probe acts only when the same beat waited in the
       previous cycle, and the TID register loads only between frames. The
       input must keep a shown beat until it is accepted, so a first beat
       withdrawn with another TID behind it is outside the interface.
     - ``probe_tid`` (a waiting first beat right after a discarded frame
       whose later beats carry the waiting and a fenced tag, after idle
       cycles and right after a discarded frame of the fenced tag)
   * - 18
     - The job in the walk context is aborted while the next frame loads.
     - medium
     - None in the RTL. The abort acts on the token of the walk job and
       never on the load context.
     - ``abort_walk``
   * - 19
     - A walk over a partly written bank reads words that were never written
       and, because the macro models start random, raises PARITY_ERROR.
     - medium
     - None in the RTL, which starts the walk only for a job whose full
       frame loaded. The specification now says so.
     - ``partial_walk``
   * - 20
     - An APB transfer whose setup phase falls in the last reset cycles, or
       that reset interrupts, had no stated outcome.
     - medium
     - The register map section states that the block starts a transfer in
       the first cycle out of reset in which ``psel`` is high and no
       transfer is in progress. The RTL was read and follows it.
     - ``reset`` (the first APB read and the first input frame start from
       two cycles before to three cycles after ``rst_n`` rises) and
       ``apb_reset`` (a write, a submit and a read cut by reset in each
       cycle of the transfer, kept up or dropped by the master)
   * - 21
     - Code table entries inside the degree sum that were never written hold
       random data, and a column at or above the code's column count might
       hang the scoreboard or address outside a bank. In the RTL nothing
       could hang, because the scheduler leaves a column of 152 or more out
       of its scoreboard and the walk skipped any column past the code. But
       the core read and wrote a column between ``cols`` and 151, a bank
       word of no column of the job, and passed a column of 152 or more to
       the bank address unchecked. A shift of Z or more was taken modulo Z.
       Random data with good parity and an in-range column decodes another
       code, and the two copies can differ.
     - medium
     - The walk checks the column and the shift of every copy B entry, and
       the scheduler the column and the shift of every copy A entry against
       Z. A bad entry is handled as a parity error of that copy. The job
       ends PARITY_ERROR with the copy's memory code, the entry's bank word
       is never accessed, and the scheduler turns the rest of the layer
       into void operations. After reset the code table clears both copies
       to column 255 and shift 255 in 3,200 cycles, and ``SUBMIT`` and
       ``CT_DATA`` writes are refused with ``CT_CLEARING`` until it ends,
       so an entry that firmware has not written since reset always fails
       the walk.
     - ``table_clear`` (an unwritten entry from the power-up contents and
       after a reset that left a good copy of it, default and reduced
       builds); ``clear_timing`` (accesses held through reset and decided
       in the last cycle of the clearing and the cycle after it);
       ``copy_a_shift`` (a copy A shift raised by Z with its parity kept);
       ``table_entries`` (column at ``cols``, column 255, shift at Z in the
       reduced build, a copy A column made out of range by a two-bit flip,
       an unwritten entry in each of three slots, good jobs after each);
       scheduler unit test (a column outside the code in random tables);
       ``a_column_in_code`` of the scheduler checker and the clearing
       assertions of the code table and job queue checkers on every run
   * - 22
     - Frame matching said the beats of a started frame are always accepted,
       which conflicts with ``s_axis_tready`` low during ``Hold``.
     - low
     - Text only. Beats are accepted without wait states once the first beat
       has been matched or its discard has started.
     - None needed
   * - 23
     - The syndrome walk pauses in a cycle that writes a bank column and kept
       the code table entry at the memory output meanwhile. The macro's read
       data is valid only in the cycle after the read, so the entry read back
       as random data and good jobs ended PARITY_ERROR on copy B. The flop
       arrays hold their read data, which hid the case until the default and
       reduced builds simulated the macro models.
     - high
     - The walk captures the table entry in the cycle after the read and
       takes it from the capture when a pause delays the next stage.
     - Every default and reduced top-level run (``reduced_smoke``,
       ``framing``, ``parity``, ``slot0_write`` and ``parity_load`` failed
       before the fix)
   * - 24
     - In the reduced build (Z = 32) a code with one more column than rows
       has 32 information bits, all of them CRC, so its payload is empty.
       The CRC of no bit is zero, and the all-zero codeword came back
       SUCCESS with the pass flag set.
     - high
     - A ``CODE_CFG`` write that sets the valid bit is refused with
       ``CODE_HEADER`` when (cols - rows) x Z is 32 or less, so every
       accepted code carries at least one payload bit ahead of the CRC.
     - ``code_payload`` (headers of 4, 11 and 20 rows with one and two
       information columns in every build, the all-zero word on the
       narrowest accepted codes); ``a_valid_header_in_range`` of the job
       queue checker
   * - 25
     - A parity error in the posterior, sign or magnitude read of a layer's
       read pass left the layer's write pass free to commit lanes, sign
       words and a record computed from the bad word before the job
       stopped.
     - medium
     - A read-pass parity error or a void operation poisons the layer
       visit, which retires its slots without any posterior, sign or
       magnitude write. The job still ends PARITY_ERROR.
     - ``nyl_cnu`` unit test (posterior, sign, magnitude, Q FIFO and void
       faults in turn); ``a_poisoned_no_post_write``,
       ``a_poisoned_no_sign_write`` and ``a_poisoned_no_mag_write`` of the
       check node unit checker; ``parity`` and ``parity_load``
   * - 26
     - The output decides an abort on a registered flag, so an abort in the
       cycle the TLAST beat is taken, one cycle before it is shown, was too
       late, while the specification named only aborts after the beat was
       shown. The abort tests accepted either outcome in that cycle.
     - low
     - Text and tests. The specification makes an abort too late from the
       cycle the TLAST beat is taken, and the tests judge every abort whose
       access cycle they know exactly.
     - ``abort_boundary``, ``abort_held``, ``abort_output``,
       ``abort_traffic``, ``stop_positions``; ``a_beat_shown_after_take``
       and ``a_late_abort_after_last`` of the output checker
   * - 27
     - The fence of a flushed job is set in the cycle after the flush, so a
       ``TAG_RELEASE`` in that cycle met the fence request and left the tag
       fenced, which the specification did not state.
     - low
     - Text only. The specification fences the tag from the cycle after the
       flush. Firmware learns of the flush from the INPUT_ERROR record,
       which is pushed later.
     - ``fence_meet``

5. Review of the tracking engine plan
=====================================

The plan of the read-threshold tracking engine was reviewed in the same way
before its design work, by reviewers hunting in ordinary operation, at
limits and errors, and against the budgets. The plan was fixed as given in
the table below. Tests are top-level tests of the engine in ``make test``
unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The head job went to both the input unit and the estimator, which
       work on different jobs. Job A (context 5) is in the estimator when
       the frame of job B (context 9, three planes) arrives, so either B is
       framed with A's tag and length, or A's counts update context 9 with
       B's read offset.
     - high
     - The register unit offers the input unit the oldest job whose frame
       has not started. The counts travel with their job's fields, and the
       estimator takes job fields from nothing else.
     - ``back_to_back`` (frames of different contexts, plane counts and
       lengths), ``random_jobs``; every record and context word compared
       with the model
   * - T2
     - The one-sided rule compared error counts across levels. A healthy
       three-plane page at a raw error rate of 1e-4 had no level with both
       counts at the minimum and dithered by half a sigma from page to page,
       and an all-ones page at the optimum stepped the level up on every
       page.
     - high
     - A page is one-sided only when every used side is of one kind, and a
       missing side counts as absent only where the other side's rate would
       have given the minimum count, doubled (algorithm specification,
       section 5.4). Otherwise the page is clean. The minimum count is at
       least 1.
     - ``make trk-measure`` (pages of all ones, all zeros and 90% ones at
       the optimum over 12 pages); ``measure_pages`` (the measurement's own
       pages of every run through the engine against the model);
       ``random_jobs`` (skewed and healthy soft pages against the model);
       model self-check
   * - T3
     - Pairing e10 and e01 of one level on a three-plane page threw most of
       the information away, so a level 0.4 sigma off had about 4 counts on
       its weak side and the three-plane target was out of reach. The
       context's sigma also scaled the step.
     - high
     - A three-plane page fits both lines with one slope by least squares
       over every used side and takes the crossing, with two serial divides
       per page and without the context's sigma.
     - ``make trk-measure`` (three-plane tracking); ``measure_pages``
       (the measurement's three-plane pages through the engine against the
       model); ``random_jobs`` (three-plane pages against the model);
       estimator unit test (``dv/trk/unit/est``, run by its own makefile
       and not by ``make test``)
   * - T4
     - An APB context write held until the estimator's write landed hung APB
       when the job wrote nothing, and with a full completion queue a held
       write could stall the pop. An APB write in the cycle of the
       estimator's read was lost.
     - high
     - The estimator reserves its completion entry before it reads the
       context. Context commands are posted with a busy bit, a write not
       landed at the estimator's read is held until that job's record is
       pushed and lands before the next estimator read of that context, and
       the outcome of a read in the cycle of a write is specified.
     - ``write_sweep`` (a context write in every cycle around a job's read
       and write, with a full completion queue), ``meet_sweep``,
       ``read_meet`` (a context read in every cycle around a job's read and
       write), ``write_meet`` (a write to another context meeting the
       estimator's write), ``wdata_held`` (the staged word rewritten under a
       held write)
   * - T5
     - The valid flag of a context lived in SRAM, which reset does not
       clear, so from power-up contents about one context in four looked
       written and a lookup returned a random offset without an error.
     - high
     - 256 valid flops beside the table, cleared by reset and set by a
       landing APB write. A lookup of an invalid context flags an error and
       a job on it ends NO_CONTEXT without an update.
     - ``no_context`` and ``reset`` (lookups and jobs after reset from
       random memory contents, whose words must differ), ``parity``,
       ``statuses`` (``NO_CONTEXT`` and ``PARITY_ERROR`` records)
   * - T6
     - Abort had no cut-off at the context write. With a full completion
       queue, a job that had updated its context and waited with its
       UPDATED record was reported ABORTED, and a retry applied the page
       twice.
     - medium
     - A job whose context write was issued in or before the abort cycle
       completes with its own status. Every other job writes nothing.
     - ``abort_sweep`` and ``abort_planes`` (an abort in every cycle of the
       estimator's job of three, one and two planes, with a full completion
       queue); ``statuses`` (an abort in the cycle of the context write and
       in the cycle before it)
   * - T7
     - An abort that left no job waiting set TREADY low, so the rest of the
       frame being discarded stuck on the bus until the next submit.
     - low
     - TREADY is high while a frame is counted or discarded.
     - ``abort_frame`` (abort mid-frame with no job behind it)
   * - T8
     - One-column frames arrive every 4 to 6 cycles, faster than the
       estimator's read, compute and write loop, so the input target could
       not hold.
     - medium
     - The input target applies to frames of at least 16 columns. For
       shorter frames TREADY may drop, and the algorithm specification gives
       the estimator's cycles per job.
     - ``one_column`` (back-to-back one-column frames, TREADY-low cycles
       counted against the estimator's cycles per job), ``throughput``
   * - T9
     - An arithmetic shift by the gain rounded toward minus infinity, so
       with g = 7 an error of almost half a sigma upward never moved the
       level while a tiny one downward did.
     - low
     - Half is added before the shift.
     - ``gain_sweep`` (updates at every gain shift with positive and
       negative differences); model self-check

The reviewers also checked and found sound: the sign conventions of e10, e01
and the estimate, convergence of the hard-read update at gain shift 1 and its
noise, 16-bit counts, the plane decoding of every level, 1/16-step logarithm
tables, the lookup stall bounds, the record latency of full pages, the cell
estimate and the two-macro context table.

6. Review of stops, engine input timing, port budgets and reset
===============================================================

The cases below came from a reading of the checkers, the engine's input
timing and the implementation constraints against the requirements, after
the units had been laid out. Each was shown with a failing case. The fixes
are in the checkers, the engine's input unit, the constraint file and the
layout check, and the rule on reset is in both interface specifications.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 28
     - Jobs of an early-decision code are aborted in DECODING again and
       again. Every stop ends in the scheduler's flush, which drops the
       reads of a partly read layer without a retire, and the checker's
       per-column read counts kept them. A count wrapped after 64 such
       leaks and ``a_reads_balanced`` fired on legal input, and long before
       that ``a_frozen_decision_kept``, which checks a column counted
       exactly once, skipped every column with a count left behind.
     - medium
     - The checker clears its counts on the flush, which comes only when
       the pipeline is quiet. The other checkers' state was read for the
       same leak and already cleared on the flush or at the next job's
       start. A cover point shows the frozen check on a write to a column
       whose count a flush cleared.
     - ``abort_repeat`` (160 rounds of aborts, convergence and limit in
       mid-layer, failing at round 87 to 94 before the fix);
       ``abort_repeat_fixed`` (64 aborts at one point on the default
       build, failing at round 63 before the fix);
       ``c_frozen_checked_after_flush`` in ``make coverage``
   * - 29
     - Every unit port took 30 % of the period for the far side, so a unit
       could spend 1,822.8 ps from a flop to an output and its neighbour
       another 1,822.8 ps from that input to a flop, and paths that pass
       combinationally through ``nyl_jobq``, ``nyl_ingest``, ``nyl_out``,
       ``nyl_cnu`` and ``nyl_sched`` were counted twice. Each unit's ports
       were timed against a clock latency of its own, from 60 ps to 260 ps,
       with no rule relating it to the unit's tree or to its neighbours'.
     - high
     - One arrival budget per net, taken by both ends (output maximum
       P - a, input maximum a + W), a table for the nets that pass through
       a unit, outputs that hold for 40 ps against inputs assumed to
       hold for 20 ps, and ports timed after routing against the midpoint
       of the design's own tree at each corner (Nylon-LDPC Implementation
       on ASAP7, section 2).
     - Range and port checks of the constraint file in every flow run;
       ``make pnr-U`` with its clock section
   * - 30
     - ``rst_n`` falls a fraction into a cycle, and the synchronizer's
       clear takes ``pready``, ``s_axis_tready``, ``m_axis_tvalid`` and
       ``irq`` (and the engine's lookup outputs) low at that moment. A
       peer's flop near its edge can go metastable. ``rst_n`` was a false
       path, so nothing bounded it.
     - medium
     - While peers run, ``rst_n`` is asserted from a flop on ``clk`` within
       0.10 P of the edge. The path to the block's outputs is timed through
       the clear arcs, and repaired by the flow, from the placed design on.
       The engine is timed whole. In the decoder each unit is timed from its
       reset input at 0.25 P, and the synchronizer's clear and the top-level
       distribution before it are a budget of 0.15 P.
     - Reset section of the layout check in ``make pnr-U``, passed by
       ``nyl_out``, ``nyl_ingest`` and ``nyl_jobq``, and in ``make
       pnr-trk``, whose layout meets it
   * - 31
     - A block row repeats a column. An earlier edge freezes a bit, and a
       later edge of the same layer, which read it unfrozen, writes it with
       a failed check. The algorithm's pseudo-code kept the bit frozen while
       the design releases it, so the model and the pseudo-code gave
       different iteration counts.
     - low
     - Text only. A bit reached by several edges keeps the posterior and
       frozen bit of its last write, as the design and the model do.
     - ``repeat_columns``
   * - T10
     - Four 16-column frames of 1, 3, 1 and 1 planes are sent back to back.
       The estimator works 43 cycles on the three-plane page, and the input
       unit held one ended page in its count registers, so the fourth frame
       waited 14 cycles after the TLAST beat of the third.
     - medium
     - Page slots hold the ended pages, so the next frame of 16 columns or
       more is counted while pages wait for the estimator (see T12).
     - ``throughput_mix`` (every pair and triple of plane counts, 17 to 40
       columns and a random sequence, back to back)
   * - T11
     - Job A's frame is one beat with TLAST, and the frame of job B, not yet
       submitted, follows in the next cycle. The ready was loaded from the
       offer in the cycle that took A, so it rose for A again, B's first
       beat was taken with no job offered and discarded as an unknown
       frame, and job B never completed.
     - high
     - The offer of a take cycle never raises the ready, for counted and
       aborted one-beat frames alike.
     - ``one_beat_offer`` (four cases, the ready watched every cycle up to
       the submit, the waiting frame counted for its job)
   * - T12
     - Two three-plane frames of one column, then six hard frames of 16
       columns, back to back. With one page register, two three-plane pages
       were still ahead of the estimator when the long run started, and the
       first long frames waited 10 and 11 idle cycles.
     - medium
     - Two page slots, of which the estimator holds slot 0 from its take
       to its release, and a ready rule that takes a frame of 16 columns or
       more while at most two pages are in the unit. The bound is derived
       in the engine's microarchitecture specification, section 4.4.
     - ``long_after_short`` (one to three shorter frames ahead of six long
       ones); ``throughput_short``; ``a_long_frame_gap`` in every test
