..
   ==========================================================================
   trk_verification.rst
   Tracking engine model, measurement, testbench and test plan
   ==========================================================================

======================================================
Nylon-LDPC Read-Threshold Tracking Engine Verification
======================================================

1. Reference model
==================

The reference model ``nyl_trk_model_pkg`` is a SystemVerilog package that
imports ``nyl_trk_pkg`` and is built with Verilator. It is written from the
interface specification and the algorithm specification only, and it gives
the expected result of every transaction that the testbench can observe. The
classes and functions of the package are given in the table below. The files
sit in ``dv/trk/model``.

==========================  =============================  ====================================================
Name                        File                           Contents
==========================  =============================  ====================================================
``nyl_trk_random``          ``nyl_trk_model_page.svh``     Seeded splitmix64 source or the global ``$urandom``
                                                           stream, uniform and Box-Muller Gaussian draws
``nyl_trk_page_model``      ``nyl_trk_model_page.svh``     Drifting page model (section 2.1)
``nyl_trk_count``           ``nyl_trk_model_page.svh``     Counts of a frame from its beats
``nyl_trk_estimator``       ``nyl_trk_model_est.svh``      Page estimate, context update, completion record
``nyl_trk_engine_model``    ``nyl_trk_model_engine.svh``   Contexts, submit checks, job and completion queues,
                                                           aborts, pops, lookups
``test_trk_model``          ``test_trk_model.sv``          Self-check of the model
==========================  =============================  ====================================================

1.1 Estimator
-------------

``nyl_trk_estimator.run`` takes a page (``nyl_trk_page_t``) and the context
as read (``nyl_trk_ctx_rsp_t``) and returns the completion record, the new
context word and whether the word is written. The status follows the rules of
the interface specification, sections 6.2 and 7, with an aborted page first.
The logarithm, the z values, the common-slope fit, the context-sigma and
one-sided estimates and the update follow the algorithm specification, with
the fit on 64-bit integers and the quotient formed by division. ``LOG_TABLE``
and ``Z_TABLE`` are computed by the model from their definitions, with its own
Gaussian tail (erfc with a fractional error below 1.2e-7) and a bisection for
the inverse, rather than read from the generated table. The z values, the fit
terms and the case taken by the last page are kept in the object for
debugging.

1.2 Engine
----------

``nyl_trk_engine_model`` holds the 256 context words with a valid flag and a
parity-error flag each. A context write stores the word, sets the valid flag
and clears the parity-error flag, and reset clears the valid flags only,
because the table memory is not reset. A submit applies the checks of the
interface specification, section 4.2, in table order and sets the sticky bit
of the first one that fails. The job queue and the completion queue hold 8
entries each. The testbench reports the outcome of the offered job's frame
(counted, with its counts, wrong length or aborted), and ``complete`` then
retires the oldest job through the estimator against the current context
state and pushes its record. Each queued record keeps whether its job wrote
the context and the word written, for the testbench's write check. Jobs
aborted before they were offered are passed over by the offer, as the input
unit takes them without a frame.

Choices that depend on timing are inputs from the testbench, which judges
them from observed behaviour. The model is told when an APB context write has
landed, how many of the oldest outstanding jobs an abort spares because their
context write had been issued, and when a record is pushed or popped. It then
gives the state that is consistent with those choices. A lookup returns the
tracked offset rounded to a DAC step, a half rounded up, saturated to -128 to
127, and an error for a context that is not valid or fails parity.

1.3 Self-check
--------------

``make test-trk-model`` (``dv/trk/model/model.mk``, built in
``build/model/trk``) runs ``test_trk_model``, which stops with an error on the
first run that has a mismatch and lists every failing check. Its expected
values are typed in from the worked examples of the algorithm specification
or worked by hand, and none is produced by the model. The groups of checks
are given in the table below.

================================  ================================================================
Group                             Checks
================================  ================================================================
Gaussian tail                     Q and its inverse at known points, means placed for a drift
Plane encoding                    Planes of a cell in each of the eight bins with one, two and
                                  three planes, and the reading of every level from them
Counts                            Crafted frames with one, two and three planes, unused levels
                                  zero, short and long frames, a full 152-column page
Submit checks                     Every range condition, ascending offsets of the levels used
                                  only, tag before range, full before tag, sticky bits
Rounding                          Half up and saturation at both ends, invalid, parity and reset
Engine                            Statuses without an estimate, head registers, pops of an empty
                                  queue, a full completion queue, aborts with a spared job
Tables                            All 16 ``LOG_TABLE`` entries and the ``Z_TABLE`` check entries
Worked examples                   The three examples of the algorithm specification, with their
                                  z values, fit terms, records and words
Hand-worked pages                 Context sigma at two sigmas, a degenerate fit, clean and
                                  one-sided pages, saturated estimates, status order, page count
Update                            Every gain shift with positive and negative differences and
                                  half-way ties, the step limit, the upper and lower limits
Frame to lookup                   The hard example built as a 128-column frame, counted, retired
                                  through the engine and looked up, and a short frame after it
================================  ================================================================

2. Page model and tracking measurement
======================================

2.1 Page model
--------------

``nyl_trk_page_model`` draws the stored bit of every cell, 1 with a chosen
fraction (0.5 for random data), and its voltage in DAC steps from N(mu0, s^2)
for bit 0 and from N(mu1, s^2) for bit 1, the lower level. It reads the page
at the job's levels, level j at ``read_offset`` plus the offset of level j and
level 3 at ``read_offset``, and returns the frame beats in the order of the
interface specification, section 5.1. A cell below level 3 reads 1 in plane 0,
a cell between levels 1 and 5 reads 1 in plane 1, and a cell between levels 0
and 2 or between levels 4 and 6 reads 1 in plane 2. ``place`` gives mu0 and
mu1 for a spread s, a drift and the raw error rate at the optimum, which lies
at (mu0 + mu1) / 2 = drift. ``error_rate(t)`` is the expected raw error rate
of a read at t with equal numbers of zeros and ones.

2.2 Measurement
---------------

``make trk-measure`` (``dv/trk/measure/measure.mk``, built in
``build/model/measure``, outside CI) runs the model alone with the page model
and fails when any target is missed. Each page is submitted, counted,
estimated and popped through ``nyl_trk_engine_model``, and read at the level
that a lookup of its context returns. The conditions are given in the table
below. The seeds are fixed, and the run takes about 35 s.

======================================  ==================================================
Condition                               Value
======================================  ==================================================
Context                                 sigma 16 DAC steps, gain shift 1, max_step 8 DAC
                                        steps, limits -128 and 127, offset 0
Page model sigma                        Uniform in 0.8 to 1.25 times the context sigma
Drift of both distributions             Uniform in -1 to 1 page model sigma
Raw error rate at the optimum           1e-3
Page                                    128 columns (32,768 cells), random data
Job                                     min_err 4, update set, soft levels at
                                        (k - 3) x 0.4 x 16 DAC steps, rounded
Contexts                                200 per tracking figure, 50 per skewed figure
======================================  ==================================================

The read level is the lookup result after the page count given, the level
that the next page would be read at. It is within tolerance when it lies
within 0.1 page model sigma of (mu0 + mu1) / 2. The error rate ratio is the
mean over contexts of ``error_rate(read level) / error_rate((mu0 + mu1) / 2)``.
Skewed pages start from a context whose offset is the optimum, rounded to a
sixteenth of a DAC step, and must keep the read level within tolerance after
every one of 12 pages in every context. They are run with one and with three
planes.

The figures, their targets and the results of the current sources are given
in the table below.

=======================================================  =======  ======  ======
Figure                                                   Target   Result  Status
=======================================================  =======  ======  ======
Hard read, within tolerance after 12 pages               >= 95 %  99.0 %  Met
Hard read, error rate ratio after 12 pages               <= 1.1   1.006   Met
Three planes, within tolerance after 4 pages             >= 95 %  99.5 %  Met
Three planes, error rate ratio after 4 pages             <= 1.1   1.011   Met
All ones, one plane, within tolerance on every page      100 %    100 %   Met
All zeros, one plane, within tolerance on every page     100 %    100 %   Met
90 % ones, one plane, within tolerance on every page     100 %    6 %     Missed
All ones, three planes, within tolerance on every page   100 %    100 %   Met
All zeros, three planes, within tolerance on every page  100 %    100 %   Met
90 % ones, three planes, within tolerance on every page  100 %    100 %   Met
=======================================================  =======  ======  ======

The miss of the 90 % ones hard read is a known issue of the algorithm. With
n1 about 9 times n0, the 10 side at the optimum expects about 3.3 errors and
often stays below min_err, while the 01 side expects about 29.5. The
one-sided significance test then needs n0 x e01 / n1 >= min_err, which a page
with e01 of 36 or more passes by chance, so about one hard page in nine is
taken as one-sided and moves the offset by half a maximum step (0.25 context
sigma). The worst read level seen is 0.29 page model sigma from the optimum.

3. Testbench
============

The top-level testbench ``nyl_trk_tb`` instantiates ``nyl_trk_top`` as
``u_dut`` with the checkers of ``rtl/nyl_trk_checkers.f`` bound, and drives it
through the ports of the interface specification, section 2. Expected records,
context words, lookup results, submit outcomes and sticky bits come from the
reference model ``nyl_trk_model_pkg`` and its page model. No expected value is
taken from the design. The testbench is written in plain SystemVerilog
classes on virtual interfaces and is built with Verilator 5.052 with
assertions, line and branch coverage and cover points on (section 4.3), and
every run starts from random initial state (``+verilator+rand+reset+2``).

The testbench is built in two configurations, given in the table below.

=============  ==================================================================
Configuration  Context table
=============  ==================================================================
``default``    Macro tiles (``NYL_ASAP7_MACROS``) with the models of ``dv/macros``
``minimal``    Flop array of ``nyl_ram_1r1w``
=============  ==================================================================

3.1 Components
--------------

The components of the testbench are given in the table below.

=====================  ==========================================================================
Component              Function
=====================  ==========================================================================
APB master             Random idle cycles between transfers, or none within a burst.
                       Checks that ``pready`` and ``pslverr`` are low in the setup and
                       first access cycles and that every transfer has exactly one wait
                       state, except across a reset. A transfer can be placed so that its
                       first access cycle falls in a given cycle.
Stream source          Sends the frames of the page model with random ``s_axis_tvalid``
                       gaps, or with none, and can place a frame's first beat in a given
                       cycle. Beats after the first carry a random ``s_axis_tid``.
Lookup driver          Can request a lookup in every cycle with random context numbers from
                       a chosen set, and holds a request until it is accepted.
Lookup checker         Expects a response exactly 3 cycles after every accepted lookup and
                       in no other cycle, and compares it with the model's rounding of the
                       word that had landed by the end of the acceptance cycle. Checks
                       ``lkp_ready`` against the users of the table read port.
Firmware               Job staging and submit, completion pop, abort, context read and write
                       commands with ``CTX_STATUS`` polling, interrupt enables.
Scoreboard             Compares every completion record with the model, in order, and
                       every context write of the estimator with the model's word, which
                       must land in the table in the cycle of the write. At the
                       end of every test, and after each case of the sweeps, it reads every
                       context word through ``CTX_CMD`` and compares the word, the valid flag
                       and the parity result with the model, and compares ``ERR_STATUS``.
Port monitor           Stamps input beats, ``ABORT`` and ``CTX_CMD`` access cycles and checks
                       the reset window and ``pslverr`` outside transfers.
Watchdog               Fails a test with no input beat, record or context read for 50,000
                       cycles, or still running after 4,000,000 cycles.
Cover module           ``nyl_trk_tb_cover``, the cover points of section 4.2.
=====================  ==========================================================================

3.2 Observed internal signals
-----------------------------

Besides the ports, the testbench observes the signals given in the table
below. They time the sweeps and decide between outcomes that the
specification allows. They are never the source of an expected value.

======================================================  =========================================
Signal                                                  Use
======================================================  =========================================
``u_ctx.u_table`` write port (``wr_en``, ``wr_addr``,   Landing cycle and word of every context
``wr_data``)                                            write, for lookups and held writes
``est_regs_cpl_valid``, ``est_regs_cpl``                Push cycle of each record, for aborts and
                                                        the requests that meet a push
``est_ctx_wr_valid``, ``est_ctx_wr_ctx``,               Context write cycle and word, for aborts
``est_ctx_wr_word``                                     and the write check
``hist_regs_unknown``                                   Event cycle of ``UNKNOWN_FRAME``, for a
                                                        clear that meets it
``hist_est_page_valid``, ``est_hist_page_ready``,       Page take and release cycles, for the
``est_hist_page_release``                               pages waiting and the held page in
                                                        ``page_slots`` and ``cut_release``
``est_ctx_rd_valid``, ``ctx_est_rd_ready``,             Users of the table read port, for the
``regs_ctx_cmd_valid``, ``regs_ctx_cmd``,               ``lkp_ready`` rule and the read meets
``ctx_regs_cmd_done``
Unit signals of the microarchitecture specification,    Cover points only
section 3
======================================================  =========================================

The lookup checker keeps a copy of the table taken at the table's write port.
A lookup accepted in a cycle sees the writes of that cycle and of every
cycle before, and no later write. The words of this copy are themselves
checked against the model through the records and the context reads.

Parity faults are injected through ``fault_flip`` of ``nyl_ram_1r1w`` at
``u_dut.u_ctx.u_table``, between clock edges, in both configurations. The
flipped bit is applied to the model's word too, because a context read
returns the stored word.

Verilator starts every word of the minimal build's flop array with one and
the same random value. Before reset ends, the testbench therefore flips each
stored bit of the table at random through ``fault_flip``, seeded from the
run's seed, so that both builds start from mixed random contents.
``no_context`` checks that the words read back before any write differ.

3.3 Sweeps
----------

In the abort and context write sweeps, seven records are left in the
completion queue, so that the job under test takes the last entry and the
jobs behind it wait. The frame of the job under test has no gaps, so its
TLAST cycle is known from its first beat, and the ``ABORT`` or ``CTX_CMD``
write is placed at a given offset from that cycle. A sweep runs from before
the TLAST beat until the job's record has been pushed ahead of the request in
three cases in a row.

After an abort, the record of each job outstanding in the abort cycle
decides between ``ABORTED`` and the job's own status, and the model follows
the record. The testbench then checks that a job kept its own status exactly
when its record was pushed, or its context write issued, no later than the
abort cycle, and that the context agrees.

After a context write, its landing cycle at the table's write port decides
the order. A write that lands before the job's record push landed before the
job's read, because a held context takes no APB write, and the record must
then match the model run on the written word. A write that lands later was
held, and the record must match the model run on the old word. The testbench
also checks that a write issued no later than the TLAST beat was seen and
that a write issued after the record push was not. The job behind on the
same context must see the written word, and the final word must agree with
the model.

3.4 Readings of the specification
---------------------------------

Where the interface specification leaves a choice, the testbench takes the
readings given in the table below.

=================================  ==================================================================
Question                           Reading
=================================  ==================================================================
Abort cycle                        The first access cycle of the ``ABORT`` write (interface
                                   specification, sections 6.3 and 6.5), also where the
                                   microarchitecture specification places ``regs_units_abort`` a
                                   cycle later
Writes after a lookup              A lookup sees no write that lands after its acceptance cycle
Context read time                  ``CTX_STATUS.busy`` is clear in a read set up 4 cycles or more
                                   after the access cycle of a read command
``lkp_ready`` after reset          Low in the first cycle out of reset is accepted, because the
                                   signal is driven from a flop. In every later cycle it is low
                                   exactly when the estimator is granted the read port, or while
                                   an APB read command is in progress
Frame after an aborted offer       A frame sent after the abort cycle of its job, with no job behind,
                                   waits with ``s_axis_tready`` low and is discarded for its tag once
                                   the next job is offered (``abort_resubmit``)
APB write landing                  A write to a context that the estimator does not hold lands a
                                   fixed number of cycles after the access cycle of its ``CTX_CMD``
                                   write, and one cycle later when the estimator writes in that
                                   cycle
Word of a context read             The word as it stands in the cycle of the command's table read,
                                   the cycle before ``ctx_regs_cmd_done``, with an estimator write of
                                   that cycle seen (microarchitecture specification, section 3.4)
Read result during a read          ``invalid`` and ``perr`` are cleared by a read command from its
                                   access cycle, so a ``CTX_STATUS`` read that shows ``busy`` for a
                                   read command shows both clear. A write command leaves them
=================================  ==================================================================

3.5 Running
-----------

``make test-trk`` runs the model self-check, builds both configurations
under ``build/trk`` and runs the list ``dv/trk/tests/trk.list`` with
``dv/tools/run_tests.py``. A run passes on a clean exit whose last result
line is ``TEST PASSED`` and a coverage data file. ``make sim-run-trk
TEST=<name> SEED=<n>`` runs one test, and ``TRK_CFG=minimal`` selects the
flop build. ``+COUNT=<n>`` scales the number of jobs or sweep cases of a
test.

3.6 Netlist build
-----------------

The same testbench is built around the synthesized netlist for the
gate-level runs of the implementation document, under the define
``NYL_NETLIST``. The build leaves out what needs the RTL hierarchy: the
hand-over monitor of section 3.2, the copy of the table taken at its write
port, the ``lkp_ready`` rule, the fault hook and the cover module, and no
checker is bound. The records, the context words read through ``CTX_CMD``,
the submit and pop outcomes, ``ERR_STATUS``, the interrupt, the reset window
and the lookup timing are checked as in the RTL builds.

Because the landing cycle of a write is not seen, lookup results are
checked when the test ends. Every context keeps the list of offsets it
took, in order: not valid out of reset, then the rounded offset of each
``CTX_CMD`` write and of each ``UPDATED`` or ``ONE_SIDED`` record. The
results of the lookups of one context must match entries of this list, in
the same order, with no step back. A lookup can therefore see a write
early or late without failing, as long as it sees a value the context held.

The tests of section 4.1 are split as given in the table below. The
netlist build fails a test that it does not run at the test's start.

===================================================  ===========================================
On the netlist build                                 Tests
===================================================  ===========================================
Run, with the checks above                           ``smoke``, ``random_jobs``,
                                                     ``back_to_back``, ``framing``,
                                                     ``submit_refuse``, ``pop_empty``,
                                                     ``no_context``, ``lookup_updates``,
                                                     ``one_column``, ``throughput``,
                                                     ``throughput_mix``,
                                                     ``throughput_short``, ``long_after_short``,
                                                     ``long_after_cut``,
                                                     ``latency``, ``gain_sweep``,
                                                     ``measure_pages``, ``backpressure``,
                                                     ``offset_limits``, ``extreme_pages``,
                                                     ``extreme_levels``, ``tag_reuse``
Not run, reads the record push and context write     ``abort_sweep``, ``abort_frame``,
                                                     ``abort_traffic``, ``abort_planes``,
                                                     ``abort_resubmit``, ``abort_one_beat``,
                                                     ``abort_queued``, ``one_beat_offer``
Not run, reads the record push                       ``apb_abandon``, ``page_release``
Not run, reads the table's write port                ``write_sweep``, ``reset``,
                                                     ``write_meet``, ``wdata_held``
Not run, reads the frame event and record push       ``meet_sweep``
Not run, reads the context port hand-overs           ``read_meet``
Not run, reads the page takes and releases           ``page_slots``, ``cut_release``
Not run, injects faults                              ``parity``, ``statuses``, ``ctx_status``
===================================================  ===========================================

``long_after_cut`` builds on the netlist but is left out of the netlist runs,
because it is listed as known on the RTL.

4. Test plan
============

4.1 Tests
---------

The tests are given in the table below, with the design review case each
covers where one applies.

====================  ==================================================================  ======
Test                  Checks                                                              Case
====================  ==================================================================  ======
``smoke``             ``ID``, ``CAPABILITY``, jobs of each plane count, ``CPL_READY``
                      interrupt
``random_jobs``       320 jobs over 16 random contexts with random plane counts,          T2
                      lengths, drift, spread, error rate, skew, gain, step and limits,
                      ``update`` on and off, ``min_err`` 1 to 8, context writes between
                      jobs, lookups, random stream gaps
``back_to_back``      Frames of different contexts, plane counts and lengths with no gap  T1, T3
                      between them
``framing``           Wrong tag, short and long frames, each followed by good jobs,
                      ``UNKNOWN_FRAME``
``submit_refuse``     Each ``SUBMIT_RANGE`` case, ``SUBMIT_TAG``, ``SUBMIT_FULL`` with
                      other faults present, bad accesses, sticky bits, ``ERROR``
                      interrupt
``pop_empty``         Pop of an empty queue, head registers reading zero
``no_context``        Lookups and jobs after reset from random memory contents,           T5
                      ``NO_CONTEXT``, context reads with ``invalid`` set and differing
                      words
``parity``            Data and parity bit flips: lookup error, ``PARITY_ERROR``,
                      ``perr`` on read, repair by an APB write
``lookup_updates``    Lookups in every cycle on the contexts that jobs and writes
                      change, ``lkp_ready`` low no more than once per job and context
                      read
``reset``             Reset in mid-traffic, then a frame and a lookup from the first      T5
                      cycle after ``rst_n`` rises and an APB read started there or in
                      progress across the reset
``abort_sweep``       Abort in every cycle around the estimator's job with a full         T6
                      completion queue, with and without the next page waiting, for a
                      three-plane job
``abort_traffic``     Aborts at random points of random traffic, with the abort outcome
                      of every job checked against its push and write cycles
``abort_frame``       Abort in the cycle of a frame's first beat and later in the frame,  T7
                      with no job behind, ``s_axis_tready`` high to TLAST
``write_sweep``       APB context write in every cycle around the estimator's read and    T4
                      write, for an updating job, a job with ``update`` clear, a context
                      never written and a context with a parity error, with a second
                      command that may meet ``CTX_BUSY``
``one_column``        One-column frames back to back, cycles lost per frame against the   T8
                      estimator's cycles per job
``throughput``        Frames of 16 to 48 columns back to back, at most two cycles lost
                      at each boundary
``throughput_mix``    Frames of 16 columns back to back in every ordered pair and         T10
                      triple of plane counts from an idle engine, all triples in one
                      stream at 16 and at 17 to 40 columns, and a random stream of 200
                      frames, after the frames of 1, 3, 1 and 1 planes on one context.
                      Jobs are submitted ahead and records popped, so the completion
                      queue never fills. Every frame is taken at one beat a cycle, no
                      cycle is lost at any boundary (each loss is reported with its
                      two frames), and every record is pushed within 100 cycles of
                      TLAST
``throughput_short``  Two streams, each behind four frames of 16 to 40 columns from an
                      idle engine. In the first, every ordered pair of plane counts is
                      sent in two one-column frames, after a frame of 1 to 3 columns,
                      ahead of three one-plane frames of 16 columns and three of 16 to
                      40 columns with mixed plane counts. The second holds 60 runs of
                      one to five frames of 1 to 15 columns, each followed back to back
                      by 4 to 8 frames of 16 to 40 columns with mixed plane counts,
                      about a third of them starting with three one-plane frames of 16
                      columns. Jobs are submitted ahead and records popped, so the
                      completion queue never fills. No cycle is lost before the first
                      long frame of a run or between its frames. A short frame waits at
                      most the estimator's cycles per job (12, 36 or 43) of the job
                      ahead of the page before it, or of the two jobs ahead when that
                      page is of a long frame, and one cycle more. Every frame is taken
                      at one beat a cycle and every record is pushed within 100 cycles
                      of TLAST
``long_after_short``  Two three-plane frames of 1 column and six one-plane frames of 16
                      columns on one context, all eight jobs submitted before the
                      frames. Then one to three frames of 1 to 4 columns of each plane
                      count, and of mixed ones, ahead of 6 to 9 frames of 16 to 40
                      columns with mixed plane counts, and three-plane frames of 1 to 4
                      columns ahead of six one-plane frames of 16 columns and then mixed
                      ones, each from an idle engine with its first eight jobs submitted
                      before the frames, then 24 such pairs of runs in one stream. Every
                      frame is taken at one beat a cycle, at most two cycles are lost
                      between consecutive frames of 16 columns or more, and every record
                      matches the model and is pushed within 100 cycles of TLAST
``long_after_cut``    One to three frames of one column of each plane count, a frame of
                      a job of 16 to 40 columns of each plane count cut short on its
                      first beat or on beat 1 to 7, so that its job ends
                      ``INPUT_ERROR``, then six complete frames of 16 to 40 columns
                      with random plane counts, each sequence from an idle engine with
                      its first eight jobs submitted before the frames. Then 24 such
                      sequences with short frames of 1 to 4 columns and mixed plane
                      counts, and 12 in one stream. Every frame is taken at one beat a
                      cycle, at most two cycles are lost between consecutive complete
                      frames of 16 columns or more, and every record matches the model
                      and is pushed within 100 cycles of TLAST. The cycles with
                      ``s_axis_tready`` low between the cut-short frame and the first
                      complete frame are reported
``latency``           Record at ``CPL_HEAD0`` at most 100 cycles after TLAST, with a
                      read set up exactly 100 cycles after TLAST when the record is
                      late, lookups in every cycle
``gain_sweep``        Updates at every gain shift with positive and negative              T9
                      differences, steps clipped by ``max_step``
``meet_sweep``        Submit with 8 jobs outstanding, submit of the oldest job's tag and
                      pop of the record ahead, each in every cycle around the oldest
                      job's record push, and an ``ERR_STATUS`` clear in the cycles
                      around a new ``UNKNOWN_FRAME`` event
``apb_abandon``       A setup phase dropped before ``penable`` rises, for each register
                      write with a side effect, bad accesses and reads, with every
                      register unchanged after it and the queued job not aborted
``statuses``          Each of the eight statuses from a page drawn for it, checked        T5, T6
                      besides the record: ``NO_CONTEXT`` on contexts never written,
                      ``PARITY_ERROR`` after an injected bit flip, ``INPUT_ERROR`` from
                      short and long frames, ``ABORTED`` before the frame, and an abort
                      in the cycle of the context write (own status) and in the cycle
                      before it (``ABORTED``), for each plane count
``measure_pages``     The runs of ``make trk-measure`` (hard read, three planes, the six  T2, T3
                      skewed runs, all with drift) replayed with its seeds, two contexts
                      of each tracking run and one of each skewed run, from a first
                      context set by the seed, through the engine, each page read at
                      the level that the context's lookup gives, records and words
                      compared with the model and with the measurement's record
``write_meet``        APB write to another context landing in each cycle around the       T4
                      estimator's write, one cycle later exactly when it meets it, and
                      lookups of that context accepted in its landing cycle
``read_meet``         APB context read in every cycle from before the estimator's read    T4
                      grant to after its write, lookups of that context in every cycle:
                      word as of its table read, ``busy`` clear in a read set up 4
                      cycles after the access cycle, one cycle later with no lookup
                      accepted when the estimator takes the read port first
``abort_planes``      As ``abort_sweep`` with one- and two-plane jobs                     T6
``backpressure``      Random jobs in phases of random pop rate, stream gaps, APB idle
                      cycles and firmware pauses, with the completion queue seen full
                      and input beats held back by ``s_axis_tready``
``abort_resubmit``    Abort in mid-frame and a submit before the discarded frame's
                      TLAST, the new job matched to the next frame, the frame of a job
                      aborted before it waiting and then discarded for its tag, and an
                      ``ABORT`` write with a strobe clear refused without aborting
``wdata_held``        ``CTX_WDATA0`` and ``CTX_WDATA1`` rewritten while a write to the    T4
                      held context waits, the word taken with the command landing after
                      the push, and ``CTX_CMD`` and ``CPL_POP`` writes with a strobe
                      clear refused without effect
``offset_limits``     Lookups in every cycle of words whose offsets round beyond +127
                      and to -128 DAC steps, then two- and three-plane jobs with their
                      outer levels at -128 and +127, pages drifted by 2 or 24 steps
``abort_one_beat``    One-beat frame of the offered job whose beat arrives in the abort
                      cycle, followed by a job whose frame must be matched
``one_beat_offer``    One-beat frame of the only outstanding job, sent after its submit
                      or waiting for it, so that its job ends ``INPUT_ERROR``, or taken
                      in the abort cycle so that its job ends ``ABORTED``. In a fourth
                      case the beat waits behind the pages of two three-plane jobs of
                      one column when the abort comes, so its job is taken without a
                      frame and the beat is discarded with ``UNKNOWN_FRAME``. The next
                      frame follows with no gap, and its job is submitted 40 to 60
                      cycles later. ``s_axis_tready`` is watched in every cycle after
                      the beat (after the abort in the fourth case) and must stay low up
                      to the submit's access cycle. The waiting frame is then taken at
                      one beat a cycle and counted for its job, within two cycles of
                      that access, or in the fourth case in the cycle after the
                      discarded beat, which is taken within two. Each case has jobs of
                      fewer and of at least 16 columns on both sides, except the waiting
                      beat of the fourth case, and the cases together have every pair of
                      plane counts
``extreme_pages``     Pages of all ones, all zeros and all but a few cells of one
                      value at high error rates, with ``min_err`` set to one of the
                      page's own counts in half of the jobs (section 6)
``ctx_status``        ``CTX_STATUS`` read while a read command is in progress, with
                      ``invalid`` and ``perr`` clear, and kept by a write command after
                      a read that set them (section 6)
``extreme_levels``    Context fields over their whole ranges and level offsets out to
                      the ends of the 8-bit range, so that estimates, steps, limits,
                      page counts and lookups saturate (section 6)
``abort_queued``      Abort with up to 8 jobs outstanding, of which only the oldest
                      have their frames, at every position of the job queue, then
                      new jobs (section 6)
``tag_reuse``         One tag submitted again as soon as its record is pushed, with no
                      pop until 8 records wait, alone or with a job of another tag
                      after each use, ``QUEUE_STATUS`` with the records waiting, then
                      every record popped in order
``page_slots``        Frames of 16 to 24 columns back to back while pages wait for the
                      estimator and it holds page slot 0. They are sent behind 8
                      waiting records, where three or four frames are taken before the
                      first pop, and behind one to three three-plane frames of 1 to 3
                      columns, with room for every record or a completion queue that
                      fills. Other runs have a frame of one beat or with an early TLAST
                      as the third or fourth, of a long or a short job, or a pop placed
                      so that a three-plane page is taken within the 14 cycles before
                      the TLAST beat of the fourth frame. The pages waiting and held are
                      counted from the TLAST beats and the estimator's page takes and
                      releases. Every frame is taken under the input ready rule
                      (microarchitecture specification, section 4.3). A frame of at
                      least 16 columns follows a TLAST beat with no lost cycle whenever
                      the rule allows it, and never in the cycle after a one-beat frame.
                      Every page but that of a frame cut short is released 2, 6 or 14
                      cycles after its take, or in the cycle before its record push
                      when that comes first. Pages complete behind a held page with none and with one
                      other waiting, and a frame of at least 16 columns meets two pages
                      waiting behind a held page. Aborts are placed in each cycle around
                      the take of the last frame let in, and every few cycles from the
                      first beat of a three-plane job alone or of two three-plane frames
                      of one column ahead of two long frames, so that they meet a held
                      page, with slot 1 full and with the held job the only one
                      outstanding. Two jobs follow each abort before any pop, and
                      records are popped late and then one at a time
``cut_release``       Frames cut short and whole frames of 1 to 24 columns with every
                      plane count, with room for every record, into a full completion
                      queue or into one that fills behind them. Every page, also that
                      of a frame cut short, is released 2, 6 or 14 cycles after its
                      take, or in the cycle before its record push when that comes
                      first
``page_release``      Two three-plane jobs of one column ahead of a frame cut short and
                      a complete frame of 16 columns, both of jobs of at least 16
                      columns, for every pair of plane counts, with no lookup and the
                      completion queue never full. A cut-short record is pushed at most
                      3 cycles after the record before it, and a complete one within its
                      estimator's cycles per job (12, 36 or 43), whenever its TLAST beat
                      came at least 3 cycles before the push before it
====================  ==================================================================  ======

Every test also checks every lookup response, every context write of the
estimator, the APB timing and the reset window, and ends with the comparison
of every context word, the valid flags and ``ERR_STATUS``.

4.2 Cover points
----------------

The cover points of ``nyl_trk_tb_cover`` are given in the table below. Each
point is also counted, and the counts are printed on a ``COVER`` line at the
end of every run. A point per status and per plane count is written out,
because Verilator merges the instances of a cover property in a generate
loop into one coverage point.

======================  =========================================================================
Cover point             Event
======================  =========================================================================
``status_<status>_c``   A record pushed with the status, one point for each of the eight
``planes_<n>_c``        A page of 1, 2 or 3 planes handed to the estimator
``abort_queued_c``      Abort while a job is offered and its frame has not started
``abort_counting_c``    Abort while a frame is being counted
``abort_waiting_c``     Abort while a page waits for the estimator
``abort_estimating_c``  Abort while the estimator holds a context
``held_write_c``        APB write command to the context the estimator holds
``forwarded_read_c``    Table read and write of the same context in one cycle
``lookup_stall_c``      Lookup request with ``lkp_ready`` low
``apb_back_to_back_c``  APB setup in the cycle after a transfer completes
``pop_push_c``          Pop whose first access cycle is the cycle of a record push
``completion_full_c``   Page waiting while the completion queue has no room
``wrong_tag_c``         Frame discarded for its tag
``short_frame_c``       TLAST before the job's last beat
``long_frame_c``        Job's last beat without TLAST
``abort_one_beat_c``    One-beat frame of the offered job taken in the abort cycle
======================  =========================================================================

The checkers bound into the design carry the cover points given in the table
below. They count in the coverage figures like those of ``nyl_trk_tb_cover``.

============================  ================================  =========================================================
Cover point                   Checker                           Event
============================  ================================  =========================================================
``c_back_to_back``            ``nyl_trk_hist_checker``          Next job taken on its first beat in the cycle after the
                                                                TLAST of a long frame
``c_abort_counting``          ``nyl_trk_hist_checker``          Abort while a frame is counted, outside its TLAST beat
``c_abort_take``              ``nyl_trk_hist_checker``          Frame taken in the abort cycle
``c_frameless_take``          ``nyl_trk_hist_checker``          Aborted job taken without a frame
``c_page_waits``              ``nyl_trk_hist_checker``          Page waiting for a busy estimator while a beat is
                                                                offered between frames
``c_count_behind_page``       ``nyl_trk_hist_checker``          Beat counted while a page waits for a busy estimator
``c_close_waits``             ``nyl_trk_hist_checker``          Page moved to a page slot after waiting for one in the
                                                                count registers
``c_second_slot``             ``nyl_trk_hist_checker``          First beat accepted between frames while a page waits
                                                                in slot 1
``c_long_take_two_waiting``   ``nyl_trk_hist_checker``          Frame taken with two pages waiting ahead of it
``c_one_beat_take``           ``nyl_trk_hist_checker``          One-beat frame taken for the offered job
``c_page_abort``              ``nyl_trk_hist_checker``          Abort while a page waits for the estimator
``c_tail_on_decoded``         ``nyl_trk_hist_count_checker``    Tail cycle after plane 2 meeting the decoded beat of the
                                                                next column
``c_record_behind_same_tag``  ``nyl_trk_queue_checker``         Record of the followed tag pushed while an earlier
                                                                record of that tag waits in the completion queue
============================  ================================  =========================================================

4.3 Coverage
------------

Both test builds are made with Verilator's line and branch points
(``--coverage-line``) and cover points (``--coverage-user``) as well as with
their assertions, so the runs of ``make test-trk`` are also the coverage
runs and no test runs twice. The points of the testbench, the model, the
macro models and the checkers are switched off at build time by
``dv/coverage/nyl_trk_cover.vlt``. Every passing run leaves
``build/trk/test/<run>.dat`` beside its log, and ``build/trk/test/trk.done``
is left when the whole list has passed.

``make coverage`` merges the engine's data apart from the decoder's, because
the two blocks share the memory wrapper, the parity unit and the reset
synchronizer, and ``make coverage-trk`` does this step alone. It runs the
list again only when ``trk.done`` is missing or older than a build. The
counted files are the design files named by ``rtl/nyl_trk.f`` and the cover
points are those of ``dv/trk/tb`` and of the checkers named by
``rtl/nyl_trk_checkers.f``, both lists being read when the report runs. A
point is hit when any instance in either build hit it. The target is at
least 90 % of the line points and 90 % of the branch points, counted as for
the decoder (Nylon-LDPC Top-Level Verification, section 4.1), and every
cover point hit. The step fails below either figure, on an unhit cover
point, when no run is listed or a listed run left no data, when a file of
the list with processes left no points, when a checker or cover module left
fewer points than it has cover properties, and when a cover point merges the
instances of a generate loop.

The files written for the engine are given in the table below.

=======================================  ===================================================
File                                     Contents
=======================================  ===================================================
``build/trk/test/<run>.dat``             Data of one passing run of ``dv/trk/tests/trk.list``
``build/trk/test/trk.done``              Left when the whole list has passed
``build/coverage/trk/merged.dat``        The engine's data files merged
``build/coverage/trk/annotated``         Annotated sources
``build/coverage/trk/report.txt``        Report and check
=======================================  ===================================================

The points left out of the engine's figures are listed with their reasons in
``dv/coverage/exclusions``. A rule on a shared file that only the engine cannot
reach names ``nyl_trk.f`` before the file, so it does not apply to the
decoder's report. The exclusions are given in the table below.

=======================  ======================================  ==================================================
File                     Points                                  Reason
=======================  ======================================  ==================================================
``nyl_ram_1r1w.sv``      Write mask of a packed row's other      The context table holds one word per row
                         slots
``nyl_ram_1r1w.sv``      Granule left out of a flop array        ``nyl_trk_ctx`` ties ``wr_mask`` to one
                         write
``nyl_trk_ctx.sv``       Lookup result below -128 DAC steps      The lowest 12-bit offset, -2048 sixteenths,
                                                                 rounds to -128 itself
``nyl_trk_est_side.sv``  Z table index below zero                A side's error count is a subset of the cells
                                                                 decoded to the other value, and the log is
                                                                 monotonic
``nyl_trk_est_side.sv``  Z table index above 255                 The log of a 16-bit count is at most 4,084 in
                                                                 Q4.8, so the shifted difference is at most 255
=======================  ======================================  ==================================================

The figures of the current sources are given in the table below. They were
measured with ``make test-trk`` and ``make coverage-trk`` on commit
``7dd37eb``, with the two page slots of the input unit. The 38 cover points
are those of section 4.2, 25 of ``nyl_trk_tb_cover`` and 13 of the
checkers.

==============================================  ================  ============
Figure                                          Result            Target
==============================================  ================  ============
Lines of ``rtl/nyl_trk.f``, checkers excluded   99.7 % (319/320)  >= 90 %
Branches                                        99.6 % (447/449)  >= 90 %
Cover points of the testbench and checkers      38 of 38          All
Points excluded                                 9
==============================================  ================  ============

The two points not hit are the saturating arms of ``sat_est`` in
``nyl_trk_est``, because Verilator 5.052 never counts an ``if`` arm whose
only statement is a ``return``. ``offset_limits`` forms the one-sided
estimate from outer levels at -128 and +127 DAC steps with a ``max_step`` of
16 or more. In its data the function's body is counted 6,482 times and
the arm that falls through to the last ``return`` 424 times, so the
other calls saturated. Which of the two arms each took is not recorded.

The instrumentation makes the engine's builds and runs slower. Measured
alone on the shared machine, with two compile jobs and two runs at a time,
the two builds took 455 s of CPU time with coverage and 363 s without, and
the 39 runs of the list 72 s and 54 s, so ``make test-trk`` spends about 110
s more CPU time than with plain builds. ``offset_limits`` and
``abort_one_beat`` run in under a second each. Wall times varied by a factor
of three between repeats on that machine (load average 15 to 28) and are not
given.

5. Formal proofs
================

Two units are proven with SymbiYosys at the engine's own sizes, which are
already small: ``nyl_trk_regs`` with the job and completion queues of 8
entries of its ``nyl_trk_queue``, and ``nyl_trk_ctx`` with the full table of
256 contexts. Each harness in ``dv/trk/formal`` instantiates one unit with
free inputs and constrains its neighbours only by the contract of the
microarchitecture specification, section 3. It follows one tag or one context, chosen by a free input that is
held for the whole trace, so every tag or context is covered. Reset may be
asserted in any cycle after the first. ``formal-trk_ctx_data`` replaces the
table with a stand-in that stores only the tracked context's word and
returns a free word for every other context, with the read timing and parity
of the flop array, so that the invariant can name the stored word. Yosys
reads the harness with ``read_slang``, so the proof properties are immediate
assertions (``p_*``), proven together with induction invariants (``h_*``).
Every property is also a concurrent assertion of the unit's bound checker
and runs in every simulation. ``make formal-trk`` runs every proof and cover
run, and a run that fails, ends undecided or exceeds 600 s fails the target.

The neighbour contracts of the two harnesses are given in the table below.

===================  ===================================================================
Harness              Contract
===================  ===================================================================
``nyl_trk_regs``     The APB4 master holds its request from setup to ``pready`` or
                     drops ``psel`` after the setup phase, which APB4 does not allow,
                     and starts no access without a setup phase. ``nyl_trk_hist``
                     takes only an offered job. The estimator reserves only with room
                     and without a reservation, pushes only into its reservation
                     while a taken job is outstanding, and its record carries the tag
                     and context of the oldest taken job (``a_push_in_order`` in
                     simulation).
``nyl_trk_ctx``      The estimator reads once per job while it holds nothing, keeps a
                     refused read and its context, holds the granted context from the
                     cycle after the grant until its record push (a free input), and
                     writes only the held context in its push cycle. APB commands come
                     one at a time with their fields held until done. Lookups are
                     free.
===================  ===================================================================

5.1 Proofs
----------

The proofs and cover runs are given in the table below. Runtimes are wall
times of one ``make -j2 formal-trk`` run on a shared 8-core machine with a
load average of about 30. The whole target took 96 s of wall time and 48 s
of CPU time.

==============================  ======================  ===================================  ======================  ====================
Target                          Unit                    Property                             Engine and depth        Result
==============================  ======================  ===================================  ======================  ====================
``formal-trk_regs``             ``nyl_trk_regs``, one   Each submit completes once and in    smtbmc, yices,          Proven, 39 s
                                tracked tag             order, records reach ``CPL_HEAD0``   k-induction, depth 4
                                                        in order, records plus reservations
                                                        stay within the queue, nothing acts
                                                        from a setup phase alone
``formal-trk_ctx``              ``nyl_trk_ctx``, one    No APB write lands on a held         smtbmc, yices,          Proven, 5 s
                                tracked context         context, a waiting write lands       k-induction, depth 4
                                                        before the grant, no command is
                                                        lost, lookup wait and latency
``formal-trk_ctx_data``         ``nyl_trk_ctx`` with    As ``formal-trk_ctx``, and every     smtbmc, yices,          Proven, 40 s
                                the stand-in table,     read of the tracked context returns  k-induction, depth 5
                                one tracked context     the last word written
``formal-trk_regs_cover``       ``nyl_trk_regs``        Cover points of section 5.3          smtbmc, yices,          All reached, 52 s
                                                                                             cover, depth 34
``formal-trk_ctx_cover``        ``nyl_trk_ctx``         Cover points of section 5.3          smtbmc, yices,          All reached, 4 s
                                                                                             cover, depth 12
``formal-trk_ctx_data_cover``   ``nyl_trk_ctx`` with    Cover points of section 5.3          smtbmc, yices,          All reached, 3 s
                                the stand-in table                                           cover, depth 12
==============================  ======================  ===================================  ======================  ====================

5.2 Properties
--------------

The properties and the checker assertions that carry them in simulation are
given in the table below. The queue checker follows the tag of the next job
accepted instead of a fixed tag, together with every later job of that tag up
to the pop of its last record. The proof follows a record of its tag only
when no earlier record of the tag waits, so a record pushed behind another of
its tag is followed in simulation only (``tag_reuse``). The context checker
states the held write rules for every context at once.

===========================  =================================  ==========================================================
Property                     Checker assertion                  Rule
===========================  =================================  ==========================================================
``p_complete_in_order``      ``a_track_complete_in_order``      A push is the tracked job's exactly when every job
                                                                submitted before it has been pushed
``p_complete_once``          ``a_track_complete_once``          The tracked tag is pushed only while its job is outstanding
``p_take_in_order``          ``a_track_take_in_order``          Offers are taken in submission order
``p_take_once``              ``a_track_take_once``              The tracked job is taken once
``p_take_offered``           ``a_track_take_offered``           A job not yet taken keeps the offer valid
``p_record_at_head``         ``a_track_record_at_head``         The tracked record is at ``CPL_HEAD0`` once the records
                                                                ahead of it are popped
``p_records_counted``        ``a_track_records_counted``        The record count follows every push and pop, also when
                                                                both fall in one cycle
``p_effects_in_access``      ``a_abort_in_access``,             A submit, a pop or an abort acts only in an access cycle,
                             ``a_submit_in_write``,             never from a setup phase alone
                             ``a_pop_in_write``
``p_reservations_bounded``   ``a_reservations_bounded``         Records plus reservations never exceed 8, with one
                                                                reservation at most
``p_room``                   ``a_room``                         ``regs_est_cpl_room`` is high exactly when records plus
                                                                reservations are below 8
``p_hold_no_land``           ``a_hold_no_land``                 No APB write lands on a context in the cycle of the
                                                                estimator's grant for it or while the estimator holds it
``p_waiting_write_first``    ``a_est_read_no_waiting_write``    The estimator is not granted a context while an APB write
                                                                to it waits
``p_waiting_write_lands``    ``a_waiting_write_lands``          An APB write waiting when the estimator requests its
                                                                context lands in that cycle
``p_land_writes``            ``a_land_writes``                  A landing APB write writes its word to its context
``p_done_once``              ``a_done_once``                    ``ctx_regs_cmd_done`` comes only for an outstanding command
``p_command_kept``           ``a_command_kept``                 An outstanding command waits until its done
``p_write_waits_for_hold``   ``a_write_waits_for_hold``         An APB write waits only for an estimator write or a hold
                                                                of its context
``p_read_done_bound``        ``a_read_done_bound``              An APB read is done at most 2 cycles after its command
``p_lookup_wait``            ``a_lookup_wait``                  The cycles a lookup waits never exceed the estimator and
                                                                APB reads of the table in those cycles
``p_lookup_latency``         ``a_lookup_latency``               ``lkp_rsp_valid`` is high exactly 3 cycles after every
                                                                accepted lookup
``p_lookup_word``            ``a_lookup_word``                  A lookup returns the rounded offset of the last word
                                                                written, or an error when the context is not valid
``p_est_word``               ``a_est_word``                     An estimator read returns the last word written and its
                                                                valid flag
``p_apb_word``               ``a_apb_word``                     An APB read command returns the last word written and its
                                                                valid flag
===========================  =================================  ==========================================================

The lookup wait is counted from the second cycle out of reset, because
``lkp_ready`` is low in the first. The counts
saturate at 7, which keeps the bound sound for longer waits. With free
estimator and APB traffic a lookup can wait without limit, so the bound is
stated per read rather than as a number of cycles. The last word written
includes a write in the cycle of the table read. The checker shadows every
context and compares a word only when no parity error is reported, because
the testbench flips stored bits through the fault hook.

5.3 Cover points
----------------

The cover points are given in the table below with the step at which each
was first reached.

============================  ================================================================  ====
Cover point                   Event                                                             Step
============================  ================================================================  ====
``c_record_popped``           Pop of the tracked record                                         11
``c_complete_behind``         Push of the tracked job with another job outstanding              12
``c_full_reserved``           Seven records in the completion queue and a reservation held      30
``c_push_pop``                Push and pop in one cycle with seven records queued               32
``c_write_first``             Grant of the tracked context after a waiting APB write landed     2
``c_held_write_lands``        APB write issued during a hold of its context, landing after it   3
``c_read_after_est``          APB read done 2 cycles after its command, behind an estimator     3
                              read
``c_lookup_stalled_twice``    Lookup accepted after waiting 2 cycles                            4
``c_lookup_meets_write``      Lookup of the tracked context accepted as an APB write to it      2
                              lands
``c_lookup_word``             Lookup response of the tracked context without error              5
============================  ================================================================  ====

6. Mutants
==========

The engine's mutants are one-line faults in its units. Its 30 rows are kept
in ``dv/mutants/mutants.tsv`` beside the decoder's and run by ``make
mutants``, and ``make mutants-trk`` runs them alone. They are drawn, applied
and judged as the decoder's are (Nylon-LDPC Verification, section 7), each on
a copy of ``rtl/`` and never on the sources.

6.1 Draw
--------

``dv/mutants/draw --block trk`` draws from every ``nyl_trk_`` source file
except the packages, the generated table and the checkers. A file belongs to
the unit named by the word after ``nyl_trk_``, so ``nyl_trk_est_side`` is part
of the estimator, and ``nyl_trk_queue`` is part of the register unit, which
holds it. Candidate lines, classes and operators are those of the decoder's
draw, and the shuffle has its own seed, ``nylon-trk-mutants-1``. The 30 rows
hold 15 control and 15 datapath lines and are split over the units in
proportion to their candidate lines, with at least one row per unit. The
shuffled lines are taken in order within both quotas, and a second pass in
the same order fills any class quota that the unit quotas left open. Engine
rows are numbered ``T01`` and up.

The rows were drawn once, on the sources after the register unit was split
and the input, estimator and context units were trimmed for area, and were
committed before their first run. The candidate lines and the rows of each
unit are given in the table below. ``nyl_trk_hist_pop`` and ``nyl_trk_top``
have no candidate line.

==========  =============================================  =========  ==========  ======
Unit        Files                                          Control    Datapath    Rows
==========  =============================================  =========  ==========  ======
``regs``    ``nyl_trk_regs``, ``nyl_trk_queue``            48         11          6
``hist``    ``nyl_trk_hist``, ``nyl_trk_hist_count``       39         16          5
``est``     ``nyl_trk_est``, ``nyl_trk_est_side``,         98         80          15
            ``nyl_trk_est_fit``, ``nyl_trk_est_div``,
            ``nyl_trk_est_log``
``ctx``     ``nyl_trk_ctx``                                29         5           4
==========  =============================================  =========  ==========  ======

6.2 Tests
---------

An engine row's test is ``trk <config> <test> <seed>``, one run of the engine
testbench built as ``dv/trk/trk.mk`` builds it, from the copy. No engine unit
has a build option, so every row runs on the ``minimal`` build, which has no
macro models and builds faster. Each unit's rows get the test given in the
table below when they are drawn. The test was chosen among those that run in
a few seconds as the one that drives most of the unit's functions against
the model.

==========  ===========================  ===================================================
Unit        Test                         Reason
==========  ===========================  ===================================================
``regs``    ``submit_refuse``, seed 5    Register decode and masks, every submit refusal,
                                         bad accesses, sticky bits, both interrupts, and
                                         the records of the jobs held in the queue
``hist``    ``framing``, seed 26         Wrong tags, short and long frames, and the counts
                                         of good pages of every plane count behind them
``est``     ``random_jobs``, seed 22     320 pages of random size, plane count, drift,
                                         spread, skew and context, with every record and
                                         context word checked
``ctx``     ``write_sweep``, seed 42     Held and waiting writes against the estimator,
                                         parity faults, contexts never written, busy
                                         refusals and lookups in every cycle
==========  ===========================  ===================================================

6.3 Running
-----------

``dv/mutants/run`` builds the engine's rows like the decoder's: the
unchanged copy of the ``minimal`` build first, on every job slot, then each
mutant from its own copy through the object cache, so that a mutant
recompiles only the C++ files its fault changes. The unchanged copy runs
every test that an engine row names and must pass them all. A row is killed
when its run fails, by a model mismatch, an assertion of a bound checker or
the testbench's cycle watchdog. A build error or a wall-clock time-out is no
kill and fails the target, as does a survivor.

6.4 Results
-----------

The results are given in the table below. All 30 rows are killed by their
tests, none is waived and none is proved equivalent. In the first run, ``make
mutants-trk`` with ``MUTANT_JOBS=4`` on the table as drawn (commit
``7df7a51``), 27 rows were killed by their unit's test. The other three
survived it. They are killed by the new tests of
``dv/trk/tb/nyl_trk_tb_tests_mutant.svh``, which their rows now name, each
mutant built once by the functions of ``dv/mutants/run`` and run on its new
test (seeds 51 and 52 of ``abort_queued``, seed 50 of ``ctx_status``).
A run of the whole table with the final tests, ``make mutants`` with
``MUTANT_JOBS=4`` at commit ``a5f1337``, then killed all 30 engine rows, and
29 decoder rows with ``M20`` waived, in 1,258 s of wall time and 4,250 s of
CPU time. The unchanged copy passed every test that a row names, in every
run.

After the input unit gained its second page slot, ``make mutants-trk`` with
``MUTANT_JOBS=2`` at commit ``7dd37eb`` killed all 30 engine rows again with
the tests of the table below, in 1,243 s of wall time and 1,894 s of CPU
time without an object cache. The old text of every engine row is still on
exactly one line of its file, but the rows of ``nyl_trk_hist``,
``nyl_trk_est`` and ``nyl_trk_est_side`` now lie 1 to 11 lines below their
drawn line numbers, and the runner applies each at the nearest match.

=====  ======================  ========  ============  ==================  ==================
Id     File                    Class     Operator      Test                Result
=====  ======================  ========  ============  ==================  ==================
T01    ``nyl_trk_hist``        control   and-or        framing 26          killed
T02    ``nyl_trk_ctx``         control   const-1       write_sweep 42      killed
T03    ``nyl_trk_ctx``         control   and-or        write_sweep 42      killed
T04    ``nyl_trk_est``         datapath  plus-minus    random_jobs 22      killed
T05    ``nyl_trk_est``         control   and-or        abort_queued 51     killed, new test
T06    ``nyl_trk_est_fit``     datapath  plus-minus    random_jobs 22      killed
T07    ``nyl_trk_regs``        control   const-1       submit_refuse 5     killed
T08    ``nyl_trk_est``         datapath  const-1       random_jobs 22      killed
T09    ``nyl_trk_queue``       datapath  plus-minus    abort_queued 51     killed, new test
T10    ``nyl_trk_queue``       control   plus-minus    submit_refuse 5     killed
T11    ``nyl_trk_est_fit``     control   and-or        random_jobs 22      killed
T12    ``nyl_trk_queue``       control   invert        submit_refuse 5     killed
T13    ``nyl_trk_est``         datapath  plus-minus    random_jobs 22      killed
T14    ``nyl_trk_est_fit``     control   invert        random_jobs 22      killed
T15    ``nyl_trk_hist``        control   force-enable  framing 26          killed
T16    ``nyl_trk_ctx``         control   and-or        write_sweep 42      killed
T17    ``nyl_trk_hist_count``  control   and-or        framing 26          killed
T18    ``nyl_trk_regs``        control   eq-ne         submit_refuse 5     killed
T19    ``nyl_trk_ctx``         control   eq-ne         write_sweep 42      killed
T20    ``nyl_trk_est_div``     control   invert        random_jobs 22      killed
T21    ``nyl_trk_est_side``    datapath  and-or        random_jobs 22      killed
T22    ``nyl_trk_hist_count``  datapath  swap-arms     framing 26          killed
T23    ``nyl_trk_est_fit``     datapath  invert        random_jobs 22      killed
T24    ``nyl_trk_est``         datapath  invert        random_jobs 22      killed
T25    ``nyl_trk_regs``        datapath  const-1       ctx_status 50       killed, new test
T26    ``nyl_trk_est``         datapath  const-1       random_jobs 22      killed
T27    ``nyl_trk_est_fit``     datapath  const-1       random_jobs 22      killed
T28    ``nyl_trk_est_fit``     datapath  const-1       random_jobs 22      killed
T29    ``nyl_trk_est_fit``     datapath  plus-minus    random_jobs 22      killed
T30    ``nyl_trk_hist``        datapath  eq-ne         framing 26          killed
=====  ======================  ========  ============  ==================  ==================

The three survivors and the checks added for them are the following.

- ``T05`` makes the estimator's abort an AND of its two terms, and ``T09``
  counts the jobs not yet offered wrongly, so that an abort leaves some of
  them unmarked. Neither unit's test sends an abort. ``abort_queued``
  submits up to 8 jobs, sends the frames of only the oldest few and aborts
  once they are counted, so that the abort finds jobs counted, waiting for
  the estimator and not yet offered, at every position of the job queue.
  Every record must follow the abort rules, and the jobs submitted after it
  must complete as usual. Under ``T05`` the estimator checker's
  ``a_no_write_after_abort`` fails, and under ``T09`` jobs never complete.
- ``T25`` sets ``CTX_STATUS.invalid`` while a read command is in progress.
  The other tests read ``CTX_STATUS`` only once the command is done.
  ``ctx_status`` reads it straight after every read command and expects
  ``invalid`` and ``perr`` clear while ``busy`` is set (section 3.4), and
  checks that a write command keeps the result of the last read.

Two trial draws on the sources before the register unit was split, made to
try the scripts and not kept in the table, left survivors in pages with one
population empty and in estimates, steps and limits at the ends of their
ranges. ``extreme_pages`` and ``extreme_levels`` were added for them.
``extreme_pages`` sends pages of all ones, all zeros and all but a few cells
of one value, with ``min_err`` set to one of the page's own counts in half
of the jobs. ``extreme_levels`` writes context words over the whole range of
every field, lower limits above upper ones and page counts at saturation
included, and spreads the level offsets of its jobs to the ends of the 8-bit
range. Both compare every record and context word with the model and pass.
``extreme_pages`` does not catch the trial fault on the empty population,
which leaves every record unchanged when worked through by hand (it was not
proved equivalent), and ``extreme_levels`` was not run against the trial
faults on saturation.

6.5 Run time
------------

The engine's test and mutant builds compile their C++ without
optimization (``TRK_OPT``), because the tests run for a few seconds while
Verilator inlines every test task into one coroutine of about 100,000 lines.
GCC compiles that function in 46 s at ``-O0`` and takes several minutes at
``-O2``, and the tests run about seven times longer without optimization. ``make mutants-trk MUTANT_JOBS=8``
on commit ``4f249ce`` from an empty object cache, beside a layout on six
threads, took 402 s of wall time and 873 s of CPU time, with every mutant
killed. The unchanged copy with its six tests took 241 s, and the longest
mutant (T03, whose fault changes many generated files) 365 s.
