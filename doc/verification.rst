..
   ==========================================================================
   verification.rst
   Top-level testbench, test plan and cover points
   ==========================================================================

=====================================
Nylon-LDPC Top-Level Verification
=====================================

1. Testbench
============

The top-level testbench ``nyl_tb`` instantiates ``nyl_top`` and drives it
only through the ports of the interface specification, section 2. Expected
results come from the bit-exact reference model ``nyl_model_pkg``, which holds
the decoder of the algorithm specification, the encoder and the NAND page
model. Besides the ports, the testbench observes only the token and
completion hand-overs and the bank claim and release of the microarchitecture
specification, section 3.2, to time the fail-fast bound and to tell the state
of a job when it is aborted. No expected value is taken from the design. The
testbench is written in plain SystemVerilog classes on virtual interfaces and
is built with Verilator, with assertions on and from random initial state.

For a block row that repeats a column, the model follows the algorithm
specification, section 4, and the interface specification, section 4.6.
Every edge of the layer reads before any edge writes, and the writes follow
table order, so a bit reached by several edges keeps the last write. Each
write of the early-decision rules is decided on the frozen bit as its edge
read it, which is the bit the Q FIFO lane carries in the microarchitecture
specification, section 4.5. The model self-check
works a short layer sequence with a repeated column by hand and decodes the
small code with repeated columns.

The files of the testbench are given in the table below. They sit in
``dv/tb``.

==============================  ===============================================================
File                            Contents
==============================  ===============================================================
``nyl_tb.sv``                   Top module, clock, reset window checks, stream assertions,
                                cover points, watchdog, fault hooks, hand-over probes
``nyl_tb_if.sv``                APB, stream, reset and hand-over probe interfaces
``nyl_tb_pkg.sv``               APB master, stream source and sink, scoreboard, completion
                                poller, test environment
``nyl_tb_tests_decode.svh``     Decode, acceptance, throughput and fail-fast tests
``nyl_tb_tests_control.svh``    Framing, abort, code write and queue tests
``nyl_tb_tests_reset.svh``      Reset in mid-traffic, during aborts, full queues and code writes
``nyl_tb_tests_faults.svh``     Parity fault injection
``nyl_tb_tests_release.svh``    Table limits, interrupts, full queues, submit rules, broken
                                tables and APB transfers across reset
``nyl_tb_tests_boundary.svh``   Payload header rule, abort boundaries at the output and the
                                completion queue
``nyl_tb_tests_table.svh``      Bad and unwritten code table entries, rows that repeat a
                                column
``nyl_tb_tests_meet.svh``       Requests that meet on a sticky bit or a tag fence
``nyl_tb_tests_init.svh``       Code table clearing after reset, copy A shift range
``nyl_tb_tests_meet2.svh``      Aborts that meet a posterior parity error in output
``nyl_tb.f``                    File list of the testbench and the model
``nyl_tb.vlt``                  Lint waivers for testbench and model sources
==============================  ===============================================================

1.1 Components
--------------

The components of the testbench are given in the table below.

=====================  ========================================================================
Component              Behaviour
=====================  ========================================================================
APB master             One transfer at a time, shared by all threads. ``pprot`` is random,
                       and so are the write data of a read and the ignored bits of
                       ``SUBMIT``, ``CPL_POP`` and an abort-all.
Stream source          Sends frames with their TID on the first beat. Valid is held high
                       (full rate) or dropped before a beat with a programmed probability.
                       A frame can pause before a chosen beat. TID can be random after the
                       first beat and TUSER is always random.
Stream sink            Ready is always high, random with a programmed probability, held low,
                       high for an exact number of beats, or low once a chosen beat of a
                       frame is reached. It records each frame, the beat shown in every
                       cycle, the cycle of each TLAST and, per tag, the beats presented and
                       the cycles of the first beat and of the full-length TLAST beat shown.
Hand-over monitor      Records per tag the cycles in which the core takes the token, ``nyl_out``
                       takes it and the completion record is pushed, counts banks in use from
                       claims and releases, and keeps the job and completion queue occupancy
                       from the APB accesses and pushes.
Completion poller      Reads ``CPL_HEAD0``, and when the valid bit is set reads ``CPL_HEAD1``
                       and pops. It idles a random number of cycles after an empty read, or
                       polls without a pause when a test measures completion times.
Scoreboard             Holds the expected outcome of every accepted submit in submission
                       order and checks each completion record and output frame against it.
Environment            Loads codes through APB, builds jobs, submits them (writing only the
                       staged registers that change), and tracks fences, sticky errors and
                       the interrupt enables.
=====================  ========================================================================

1.2 Stimulus
------------

A job carries a random payload from a generator seeded by the test seed. The
encoder appends the CRC-32 and computes the parity as p = A^-1 B m from the
code's ``.ainv`` table. The NAND page model then reads the codeword into one
to three sense planes at a programmed raw bit error rate. Directed cases use
exact bit flips instead. Hard-read jobs use the LLR table +16 and -16, offset
1 and an iteration limit of 20 unless a test says otherwise. The model
decodes every frame before it is sent, so its result is the expected result.

Codes are loaded through APB from ``dv/tests/cases`` with the header,
``CODE_DEG``, ``CT_ADDR`` and ``CT_DATA`` writes of the interface
specification, section 4.6. The raw error rates used by the tests are given
in the table below. They are the rates where the model averages about two,
four and eight iterations with limit 20, and about three for the
three-iteration point.

=================  ========  ========  ========  ========
Code               Low       Mid       High      Three
=================  ========  ========  ========  ========
``default``        0.0002    0.002     0.0065    0.001
``hazard``         0.0005    0.006     0.016     0.004
``small``          0.005     0.02      0.03      0.012
``small_hazard``   0.005     0.02      0.03      0.012
=================  ========  ========  ========  ========

The ``throughput`` test does not use the table. It searches for its own
three-iteration rate with the model.

1.3 Configurations
------------------

The testbench is built in the three configurations of the table below. The
codes are chosen by the circulant size, so every test runs in every
configuration.

=========  =====  ==============  ==========  =====================================  ============
Config     Lanes  Early decision  Soft input  Codes                                  Memories
=========  =====  ==============  ==========  =====================================  ============
default    256    built           built       ``default``, ``hazard``, ``low_rate``  macro models
minimal    256    removed         removed     ``default``, ``hazard``                flop arrays
reduced    32     built           built       ``small``, ``small_hazard``            macro models
=========  =====  ==============  ==========  =====================================  ============

The default and reduced builds define ``NYL_ASAP7_MACROS``, so their large
arrays are the macro tiles that synthesis uses, simulated with the models in
``dv/macros``. The models were written from the pin lists and timing arcs of
the platform's Liberty and LEF views. They start with random contents, make
the read data random on the first clock edge without a read, and return random
data for a read of the word written in the same cycle, so a design that reads
an unwritten word, relies on held read data or reads during a write fails.
The minimal build keeps the flop arrays, so both wrapper variants run in
``make test``. The unit test of ``nyl_cnu`` uses the macro models and the core
test of the ``nyl_sched`` unit test uses the flop arrays.

The ``nyl_cnu`` unit test checks every pop, retire, report and write against
a sequential model of the algorithm. Every seventh job takes the next fault
kind in turn: a posterior, sign, magnitude or Q FIFO parity error, or a run of
void operations. A layer visit hit in its read pass, or holding a void
operation, must retire every slot with no bank, sign or magnitude record
write, the lane counters must match the writes made, and when that visit
decided the stop the bank must equal the model after the visit before it.
The test fails if a run of 60 jobs poisons no layer visit through one of the
read-pass memories or void operations.

The ``nyl_sched`` unit test checks the issue cycle and stall count of every
operation against an issue model of the rules of the microarchitecture
specification, section 4.2, on the codes of ``dv/tests/cases`` and on random
tables. Four random tables follow the code rules, six repeat a column in
every row, often closing a row on a repeated column that opens the next, and
two of the six also hold one column outside the code, which must stop the job
as a copy A parity error at its first read. A monitor holds every issued
read until its write slot retires and fails a read of a column that a
write of another layer visit still holds, also when that write retires in
the same cycle. The test fails if no write of a repeated column retires
before the last one. The scoreboard that cleared a column at its first
retire fails it.

The scheduler limit test (``dv/unit/sched_limit``, section 7.4) includes the
clock, error count, scheduler port signals and scheduler instance of this
testbench from ``dv/unit/sched``, and plays the code table, the check node
timing and the verdict itself.

2. Checks on every run
======================

The checks in the table below run in every test. A check that fails prints an
``ERROR`` line, and the run ends with ``TEST FAILED``. The reset window is not
checked at the first clock edge of a run. From random initial state the
output of the reset synchronizer can start low, so it has no falling edge and
the block is reset only by that first edge.

=====================  =======================================================================
Check                  Rule
=====================  =======================================================================
Order                  Each completion record carries the tag of the oldest outstanding
                       submit. No record arrives with no job outstanding. At the end no job
                       is outstanding and ``QUEUE_STATUS`` reads zero jobs and zero records.
Record                 Status, iterations, unsatisfied-check count and memory code equal the
                       model's. Aborted and INPUT_ERROR jobs carry zero counts. PARITY_ERROR
                       is reported only for a job hit by an injected fault, with zero counts
                       and the memory code of the flipped memory.
Frame                  A frame is streamed for SUCCESS, CRC_FAIL, LIMIT and STALL and for no
                       other status unless it closed early. It has ``cols - rows`` beats, the
                       model's data on every beat, the job tag on every beat, TUSER clear
                       before TLAST and the model's pass flag on TLAST.
Frame before record    The TLAST beat of a frame is taken before its record is visible.
Pass flag              Set exactly when the status is SUCCESS.
Success                On SUCCESS the testbench recomputes the CRC-32 over the streamed
                       bytes, the model's decoded word has zero syndrome by the model's
                       syndrome function and its information part equals the stream, and
                       the stream equals the payload that was written.
Early close            The real beats equal the start of the model's frame, and the closing
                       TLAST beat has zero data and the pass flag clear.
Abort outcome          Where a test records the first access cycle A of the abort that hit a
                       job, the job keeps its decode status and full frame exactly when its
                       TLAST beat was first shown in cycle A + 1 or earlier. Otherwise it
                       completes ABORTED, and its early close carries exactly the beats first
                       shown up to cycle A + 1, or no frame is sent when there are none.
                       Every ``ABORT`` write completes without ``pslverr``.
Held beat              An output beat shown while TREADY is low stays unchanged until taken.
Reset window           While ``rst_n`` is low and up to the second rising edge after it
                       rises, ``s_axis_tready``, ``m_axis_tvalid`` and ``irq`` are low and
                       ``pready`` is low in an access phase.
Interrupt              ``irq`` equals the OR of ``IRQ_STATUS & IRQ_ENABLE`` whenever two reads
                       of ``IRQ_STATUS`` agree, at the checkpoints of a test and at its end.
Sticky errors          ``ERR_STATUS`` holds exactly the bits a test expects at each checkpoint
                       and at the end.
Queue occupancy        A submit completed with 16 jobs outstanding is refused. A pop is
                       refused exactly when the completion queue is empty at the start of
                       its cycle, so a record pushed in that cycle is kept. A job stops
                       being outstanding in the cycle its record is pushed.
Watchdog               The run fails after 200,000 cycles without an input beat, an output
                       beat or a completion, or after 20 million cycles in all.
Design assertions      The bound checkers of the RTL are compiled in and stop the run on
                       their first failure.
=====================  =======================================================================

3. Tests
========

The tests are given in the table below. A test is selected with ``+TEST`` and
its seed with ``+SEED``. The configurations column lists where CI runs it.

.. list-table::
   :header-rows: 1
   :widths: 14 46 24 16

   * - Test
     - What it checks
     - Covers
     - Configurations
   * - ``smoke``
     - ``ID``, ``CAPABILITY`` and ``LIMITS``, a code load and four codewords
       of the main code at the low rate with mild backpressure.
     - Path from APB job to payload out
     - default, minimal
   * - ``accept_low``, ``accept_mid``, ``accept_high``
     - 140 codewords each at the low, mid and high rates, 420 in all, with
       random input gaps and output backpressure that change every 20 jobs.
       Every output, iteration count and final count matches the model. Every
       fiftieth job is the crafted miscorrection (a valid codeword whose CRC
       field was corrupted before encoding, plus one to four bit errors),
       which must end CRC_FAIL with the pass flag clear.
     - Use case 1; design review case 4
     - default
   * - ``corners``
     - All-zero LLR table (converged at zero iterations, CRC_FAIL), a
       codeword clean on arrival with limits 20 and 0 (SUCCESS, zero
       iterations), posteriors saturated by an LLR table of +127 and -128,
       limit zero (LIMIT, zero iterations, initial count), a clean codeword
       behind a slow one and behind a limit-zero one, every offset, limits 1
       to 3, unused LLR entries set, a single bit error. The model's result
       for the first four is also checked against the algorithm
       specification, section 5.
     - Corner cases of the requirements
     - default, minimal, reduced
   * - ``stop_positions``
     - Back-to-back jobs on one code in both banks, chosen with the model to
       converge at every layer position the model reaches, then limits 1 to
       3, limit zero and aborts at random times. The same again on the
       ``hazard`` code. The small codes get four rounds. Every result matches
       the model.
     - Design review case 1
     - default, minimal, reduced
   * - ``throughput``
     - Finds the rate where the model averages three iterations, then runs
       100 codewords there at full input rate with the output always ready.
       Prints cycles per codeword (first input beat to last completion,
       divided by the count), the steady-state interval between frames and
       slot use (``PERF_USEFUL`` over ``PERF_BUSY``) as ``METRIC`` lines, and
       fails when cycles per codeword exceed 2,300 or slot use is under 85%.
       When an input TLAST beat is taken while a bank is free, the next
       frame's first beat must be taken in the next cycle, and at least one
       such frame must occur. ``PERF_USEFUL``, ``PERF_POST_WR``,
       ``PERF_SIGN_WR``, ``PERF_MAG_WR`` and ``PERF_JOBS`` must equal the
       model's counts.
     - Use case 2; design review case 7
     - default
   * - ``reduced_smoke``
     - ``CAPABILITY`` and codewords of ``small`` and ``small_hazard`` at the
       three rates, the crafted miscorrection and limit zero, with
       backpressure.
     - The reduced build
     - reduced
   * - ``early_decision``
     - 24 codewords, each decoded with early decision at one of four
       threshold tables and again without it, right after reset and mixed
       with other codewords, then early-decision jobs stopped by limits 0 to
       3. The lowest table forces freezes and releases. ``PERF_POST_WR`` and
       ``PERF_SIGN_WR`` must equal the model's counts, and the write cut is
       printed.
     - Use case 4; design review cases 1 (frozen lanes), 3 and 11
     - default, reduced
   * - ``soft``
     - 30 pages read hard with limit 10, then sensed again with two or three
       planes, soft levels at three spacings and an LLR table from the NAND
       model, compared with the model.
     - Use case 3 (RTL against model)
     - default, reduced
   * - ``soft_recovery``
     - Six pages, each chosen with the model so that its hard read fails and
       its three-plane read decodes. The hard read runs with limit 20 and
       stall window 3. When its completion record shows a failure, the same
       page (the same cell voltages) is sensed again with three planes and
       the LLR table of the algorithm specification, section 7.2, and
       resubmitted. The soft read must end SUCCESS, and both match the model.
     - Use case 3 (the recovery flow)
     - default, reduced
   * - ``low_rate``
     - The ``default`` code in slot 0 and ``low_rate`` in slot 1, 24 jobs
       mixed between them (hard reads at three rates, two- and three-plane
       reads), then ``low_rate`` written into slot 2 while slot 1 decodes,
       and jobs on slots 2 and 0. Every result matches the model.
     - The lower-rate code
     - default
   * - ``soft_accept``
     - 20 three-plane codewords of the ``default`` code per seed at an SNR of
       6.27 dB, the model's 10^-2 crossing in ``make fer``, with the LLR
       table of the algorithm specification, section 7.2, and limit 20. Every
       output, iteration count, final count and status matches the model.
     - Use case 3 (200 codewords with ``make soft-accept``)
     - default
   * - ``fail_fast``
     - On every code of ``dv/tests/cases`` whose circulant size the build
       has, one job at a time runs to LIMIT at limits 1, 2, 3, 5 and 20, then
       to STALL at windows 1 to 4, on codewords the model stops that way.
       The input runs at full rate, the output is always ready and
       ``CPL_HEAD0`` is read without a pause. From the cycle the core takes
       the token to the read that shows the record, at most L x T + 300
       cycles may pass, where L is the limit (LIMIT) or the iterations run
       (STALL) and T is the steady-state iteration length in the code's
       report. A missing report figure, or one that differs from the code
       file, fails the test.
     - Use case 5; design review case 9
     - default, minimal, reduced
   * - ``framing``
     - A missing frame (INPUT_ERROR in order, tag fenced), the fenced
       resubmit refused until the stale frame is discarded, three missing
       frames, ``TAG_RELEASE``, stale frames while a job waits, the frame of
       a job aborted while QUEUED, an unknown tag with and without a job
       waiting, two frames for one tag, frames of 1, n - 5, n - 1, n + 1 and
       n + 40 beats, and random TID after the first beat. Good jobs follow
       each case and must decode.
     - Design review cases 2 and 10; interface specification, section 6.2
     - default, minimal, reduced
   * - ``abort``
     - Abort while QUEUED, LOADING, READY and DECODING, during output with
       the shown beat held (early close after a known number of beats), on
       the TLAST beat shown under backpressure (decode status kept,
       ``LATE_ABORT``), after TLAST with the record held by a full completion
       queue (``LATE_ABORT`` still clear 20 cycles after the abort and set
       once the record is pushed), abort-all across DECODING, LOADING and QUEUED, abort with
       nothing outstanding, of an unknown tag, of a completed job, and twice
       on one job. New jobs decode afterwards.
     - Design review cases 5 and 6 (abort part); use case 5
     - default, minimal, reduced
   * - ``queues``
     - 16 outstanding and a refused seventeenth submit (also with a duplicate
       tag, where ``SUBMIT_FULL`` wins), duplicate tag, invalid slot ahead of
       a feature fault, zero planes, two and three planes and early decision
       (decoded, or refused in the minimal build), a full completion queue
       with jobs held behind it and nothing lost, pop of an empty queue,
       code writes to a slot in use and to a valid slot, header ranges, entry
       index 800, the ``CT_ADDR`` increment, codes loaded into other slots
       while a code decodes, unmapped and read-only accesses, partial
       strobes, register readback, the interrupt against each enable and a
       single W1C clear.
     - Interface specification, sections 4 and 6.5
     - default, minimal, reduced
   * - ``reset``
     - Reset asserted during a frame load, during decode and during output,
       then an APB read and an input frame started between two cycles
       before and three cycles after ``rst_n`` rises, so that they meet the
       reset window and the first cycles after it. Queues are empty, codes invalid, fences and
       registers cleared, the held beat is not taken until a job waits, and
       the block decodes again after the code is reloaded.
     - Reset requirements; interface specification, section 3
     - default, minimal, reduced
   * - ``abort_traffic``
     - Up to 16 jobs outstanding in a stream with random gaps and
       backpressure, a quarter of them running to limit 8. Aborts by tag are
       aimed at a job in each state (QUEUED, LOADING with its frame paused
       halfway, READY, DECODING, a beat held by backpressure, the TLAST beat
       held, and the TLAST beat taken with the record held by a full
       completion queue), plus random aborts and two abort-alls. The status
       and the early close of every aborted job are judged by the Abort
       outcome check of section 2. The state of every job is also taken
       before the ``ABORT`` write and one edge after it, and ``LATE_ABORT``
       and ``ABORT_MISS`` must be set where the state was certain. Each state
       must be hit with certainty at least once. The tags fenced by the
       aborts are submitted again once their frames are discarded, and new
       jobs decode.
     - Use case 5; interface specification, section 6.4
     - default, minimal, reduced
   * - ``code_writes``
     - Slots 1 to 3 are rewritten while slot 0 decodes, with the decode seen
       in progress. Every write to slot 0 while a job uses it (header with
       and without the valid bit, degrees, six table entries) is refused
       with ``CODE_LOCKED``, and ``CT_ADDR``, the header and the degrees read
       back unchanged. Jobs on all four slots then match the model. Header
       writes to slot 1 are issued back to back while its only job
       completes: each is refused while the job is outstanding and accepted
       from two cycles after its record is pushed.
     - Interface specification, sections 4.6 and 6.5
     - default, minimal, reduced
   * - ``queue_traffic``
     - Submits back to back against a stream until 40 jobs (80 in the
       reduced build) are accepted. Each refused submit must have found 16
       jobs outstanding, and at least one must. The poller then stops until
       the completion queue is full, and for eight iteration lengths no
       record is pushed and at most one frame runs ahead of the records.
       Last, pops are issued back to back while eight jobs complete. A
       refused pop sets ``POP_EMPTY``, an accepted pop removes the oldest
       record, and the frame of each job is checked against the model.
     - Interface specification, sections 4.2, 4.3 and 6.5
     - default, minimal, reduced
   * - ``reset_control``
     - Reset asserted after an abort of a decoding job and an abort-all,
       with 16 jobs outstanding and a seventeenth refused, with the
       completion queue full and jobs held behind it, and while a code is
       written into a free slot during a decode. Each case then makes the
       checks of the ``reset`` test.
     - Reset requirements; interface specification, section 3
     - default, minimal, reduced
   * - ``parity``
     - Single-bit flips in every memory through its fault hook. The sign
       memory, magnitude memory, Q FIFO and code table copy A are hit in the
       second or third iteration of a job that runs to its limit, in every
       word the code uses. The posterior banks are hit at the same point in
       every column, in eight rounds up to a layer apart. Copy B is hit in
       every entry of the code while the job's frame is held halfway. The
       posterior bank is hit again during output, in every information
       column after a beat held by backpressure. Each job must complete
       PARITY_ERROR with the memory code of the interface specification,
       section 7, zero counts and no frame. The output case must instead
       close early after the held beat and before the last column, with the
       model's data on the real beats. The code is written again after a
       code table fault, and two good jobs must decode after every case.
     - Interface specification, section 6.6; design review cases 6 and 12;
       use case 5
     - default, minimal, reduced
   * - ``abort_output``
     - For every delay from 0 to 19 cycles, a frame holds its TLAST beat
       while the next job decodes, the sink is then made always ready and
       the next job is aborted after the delay. The aborts meet the job with
       its decoded token waiting, in OUTPUT before its first beat and while
       its beats are taken. The outcome is judged by the Abort outcome
       check of section 2. A job that keeps its decode status must set
       ``LATE_ABORT`` when its record was pushed after the access cycle and
       ``ABORT_MISS`` otherwise, and the frame ahead matches the model.
     - Interface specification, section 6.4; ``abort_cg`` output bins
     - reduced
   * - ``slot0_write``
     - A job of slot 1 that the model runs to limit 100 decodes while code
       slot 0 is written again (header, degrees and entries), with the job
       seen in the core before and after the writes. The job and later jobs
       on slot 0 match the model.
     - Interface specification, section 6.5; ``code_write_cg`` slot 0
     - minimal, reduced
   * - ``parity_load``
     - A frame is held halfway and a posterior bit of a loaded column is
       flipped in both banks, first a data bit and then a parity bit. Each
       job must complete PARITY_ERROR with the posterior bank's memory code
       and no frame. Then a parity bit of every magnitude word is flipped in
       the second or third iteration of a job that runs to its limit, which
       must complete PARITY_ERROR with the magnitude memory's code. Two good
       jobs must decode after every case.
     - Interface specification, section 6.6; ``parity_cg`` load bins
     - minimal, reduced
   * - ``limit_max``
     - Iteration limit 255 with stall window 0 on a codeword the model runs
       to LIMIT at 255 iterations, at full input rate. Status, iteration
       count, final count and frame match the model.
     - Interface specification, section 4.2 (limit field range)
     - reduced
   * - ``table_entries``
     - A code table entry written with the column count as its column, one
       with column 255 and, in the reduced build, one with shift Z. Each job
       must complete PARITY_ERROR with the copy B memory code and no frame.
       Then a copy A entry is given a column outside the code by flipping
       its top column bit and a shift bit, which keeps its parity, and the
       job must complete PARITY_ERROR with the copy A code. Last, one entry
       of each of slots 1 to 3 is left unwritten since reset. The poller is
       stopped and the test takes the record itself. PARITY_ERROR must name
       a code table copy, and SUCCESS, CRC_FAIL, LIMIT and STALL must stream
       a full frame whose pass flag is set only for SUCCESS, with a matching
       CRC. With the clearing after reset these jobs end PARITY_ERROR on
       copy B, which ``table_clear`` requires. The code is written again
       and two good jobs must decode after every case.
     - Interface specification, section 4.6; design review case 21
     - default, minimal, reduced
   * - ``abort_offered``
     - An ABORT of the offered job meets its first beat. In nine rounds the
       beat is released from four cycles before to four cycles after the
       access cycle with ``s_axis_tready`` high. In nine more the beat waits
       with ``s_axis_tready`` low while the two jobs ahead hold both banks
       and the sink holds the first job's output. A round without an abort
       measures the edges from the release of the sink to ``s_axis_tready``
       high, and the sink is then released so that ``s_axis_tready`` would
       rise from four cycles before to four cycles after the access cycle.
       A beat taken after the access cycle must leave the job ABORTED and its
       frame discarded with ``UNKNOWN_FRAME``. A beat taken in or before it
       must load the job, which ends ABORTED in LOADING. The tag must be
       accepted again. The beat must be taken in the access cycle, one cycle
       after it and two cycles after it at least once.
     - Design review case 16; interface specification, sections 5.3 and 6.5
     - minimal, reduced
   * - ``probe_tid``
     - Two decoded jobs hold both banks while the first waits on the output,
       so a third waits for its frame with ``s_axis_tready`` low. In each of
       four rounds a frame of an unknown tag, whose later beats carry the
       waiting tag and a fenced tag, must be discarded. The waiting job's
       first beat follows at once with the fenced tag last on the bus, after
       idle cycles that leave that TID on the bus, or right behind a frame of
       the fenced tag, of one beat or of three beats whose later beats carry
       the waiting tag, which must be discarded and clear the fence. The
       waiting beat must stay untaken for 40 cycles, the job must decode from
       its own frame, and the fence must stay unless a frame with the fenced
       tag on its first beat was discarded. With ``s_axis_tready`` high, an
       unknown frame whose later beats carry a waiting tag must be discarded
       ahead of that job's frame.
     - Design review case 17; interface specification, sections 5.1 and 5.3
     - default, minimal, reduced
   * - ``apb_reset``
     - A write of ``JOB_CFG``, a ``SUBMIT`` with a valid code and descriptor
       staged and a read of ``ERR_STATUS`` with a bit set are each cut by
       ``rst_n`` in their setup, first access and second access cycles, with
       the staged registers, the interrupt enables, ``CT_ADDR`` and the
       interrupt away from their reset values. When the master keeps the
       transfer up, it must complete on the fifth edge after ``rst_n`` rises
       (one setup cycle and one wait state once the logic is out of reset),
       the write must take effect on the reset state, the submit must be
       refused with ``SUBMIT_CODE`` and the read must return zero. When the
       master drops the transfer, nothing of it may remain. In both cases
       the next read of ``ID`` completes with one wait state and every
       register reads its reset value. Jobs decode afterwards.
     - Design review case 20; interface specification, sections 3 and 4
     - default, minimal, reduced
   * - ``code_limits``
     - A code at every table limit (20 block rows, 152 block columns, 40
       nonzeros in every row, 800 in all, with an identity parity part)
       in slot 3 beside the main code in slot 0. Clean, one, four and
       sixteen bit errors, noisy reads, limits 0 and 1, the crafted
       miscorrection, two- and three-plane reads and early decision where
       built, mixed with main-code jobs and then at full rate. Every result
       matches the model.
     - Codeword size and code limits of the interface specification,
       section 1
     - minimal, reduced
   * - ``irq_causes``
     - ``IRQ_STATUS`` against its causes and ``irq`` against every
       enable, with no record, one and two records waiting, with one and
       two sticky bits set and after each is cleared. ``irq`` must rise
       when a record is pushed or a set cause is enabled and fall when the
       last record is popped or the last error bit is cleared. A W1C write
       of zero clears nothing and a write to ``IRQ_STATUS`` is refused.
     - Interface specification, section 4.5
     - minimal, reduced
   * - ``full_queues``
     - 16 records waiting and 16 jobs outstanding at once, with a beat of
       the next frame held by the sink. No record is pushed,
       ``QUEUE_STATUS`` shows both queues full, the head is the oldest
       record, a further submit is refused with ``SUBMIT_FULL`` and
       ``CPL_READY`` is set. The block then drains, and in a second round
       ``ABORT`` with bit 8 set is written in that state and every job is
       judged as in ``abort_traffic``. A resubmit of a fenced tag is
       refused, half of the fences are released with ``TAG_RELEASE`` and
       half cleared by stale frames, and jobs on all of those tags decode.
     - Interface specification, sections 4.2 to 4.4 and 6.4; use case 5
     - minimal, reduced
   * - ``submit_rules``
     - Refused submits that meet several conditions set only the bit of
       the first in table order (tag before slot, fence and feature, slot
       before feature and fence, feature before fence, the features the
       build lacks included). ``TAG_RELEASE`` while the aborted job is
       still outstanding frees the tag. The staged fields keep their values
       after a submit. Reads of the WO and WA registers return zero without
       an error and pop, submit or abort nothing. A ``PERF_CTRL`` write
       with bit 0 clear clears nothing, and with bit 0 set clears all seven
       counters. Last, in six rounds with different start phases, a submit
       of a tag is issued back to back while its job completes. It must be
       refused in every access cycle before the cycle of the push and
       accepted from that cycle on. The access and push cycles are sampled
       at the falling clock edge.
     - Interface specification, sections 4.2, 4.4, 4.7 and 6.5
     - minimal, reduced
   * - ``bad_table``
     - Slot 1 holds the main code with three entries broken by one rule at
       a time: a column at or above ``cols``, a shift at or above Z (32-lane
       builds only), a column beyond the 152 block columns of the banks and,
       last, a column repeated in a block row. Slot 2 holds the main code
       with three entries inside the degree sum never written. Jobs on the
       broken slot
       alternate with jobs on slot 0. Every job completes once and in
       order with SUCCESS, CRC_FAIL, LIMIT, STALL or PARITY_ERROR and a
       record and frame that agree (pass flag exactly on SUCCESS with a
       matching CRC). The jobs on slot 0 match the model, and slot 1
       decodes as the model says once it is written correctly. Before the
       scheduler counted the reads of a repeated column and checked the
       column range, checker assertions of ``nyl_cnu`` and of the
       macro-mapped banks stopped this test in the reduced build.
     - Interface specification, section 4.6 (a broken table never hangs
       the block)
     - minimal, reduced
   * - ``repeat_columns``
     - Slot 0 holds the main code with repeated columns in every row, made
       by ``nyl_repeat_columns`` of the model. Layer 0 closes on a second
       entry of an information column that layer 1 opens and closes on,
       layer 1 holds one of its parity entries three times (so the parity
       part and its inverse are unchanged), layer 2 holds a cancelling pair
       of an information column it lacks, and the last layer repeats an
       information column in adjacent entries. Slot 1 holds the plain main
       code. Clean codewords with a good and a corrupted CRC, hard reads at
       the three rates with early decision on every other job where built,
       two- and three-plane reads where built, a corrected codeword with a
       corrupted CRC, short limits, stall windows and limit 0 are decoded in
       random order among plain-code jobs. Every record and frame and the
       ``PERF_USEFUL``, ``PERF_POST_WR``, ``PERF_SIGN_WR``, ``PERF_MAG_WR``
       and ``PERF_JOBS`` counts must equal the model's. The test fails when
       the model gives no SUCCESS, CRC_FAIL, LIMIT or STALL after
       iterations, or no clean or limit-zero outcome, on the repeated code.
       Two copies of the model changed by hand, one letting the first
       write of a bit win and one deciding each write on the frozen bit
       as it stands at the write, failed this test on seeds 1, 2 and 97
       of the reduced build.
     - Interface specification, section 4.6 (rows that repeat a column)
     - default, minimal, reduced
   * - ``reset_apb``
     - A ``JOB_LLR0`` write is started from three edges before ``rst_n``
       rises to three edges after it, so that its setup and access phases
       meet the reset window and the first cycles out of reset. Reset is
       then asserted in the first and in the second access cycle of a
       ``JOB_LLR1`` write and of a submit. ``pready`` must rise exactly at
       one setup cycle and one wait state after the later of the first
       cycle out of reset and the setup phase, the writes must take
       effect, and the submit must be completed again on the reset state
       (refused with ``SUBMIT_CODE``, no job queued).
     - Interface specification, sections 3 and 4; reset requirements
     - minimal, reduced
   * - ``sticky_meet``
     - With only ``ERROR`` enabled, ``irq`` follows ``ERR_STATUS``. A W1C
       clear of a set bit gives the cycles from an access cycle to the fall
       of ``irq``. A fenced one-beat frame is discarded with the bits clear,
       and the rise of ``irq`` less that latency gives the cycle of its
       ``UNKNOWN_FRAME``, counted from the beat's handshake. In seven rounds
       ``UNKNOWN_FRAME`` is set by such a discard, the tag is fenced again,
       and a clear of the bit is aimed from three cycles before to three
       after the next discard's event, with the event taken from the
       handshake in each round. ``irq`` must fall and rise again for a
       clear before the event, stay high for a clear in its cycle and fall
       for good after it, and ``ERR_STATUS`` must read the bit set in the
       first two cases. At least one clear must fall in the cycle of the
       event.
     - Interface specification, sections 4.5 and 6.5
     - default, reduced
   * - ``unfence_meet``
     - The latencies of ``sticky_meet`` are measured, and in seven rounds a
       submit of a fenced tag is aimed from three cycles before to three
       after the discard of a one-beat frame with that tag, whose cycle is
       that of its ``UNKNOWN_FRAME``. The submit must be refused with
       ``SUBMIT_FENCED`` in and before that cycle and accepted after it, and
       ``irq`` must rise once, with the first of the two sticky bits. An
       accepted job is aborted while QUEUED. At least one submit must fall
       in the cycle of the discard.
     - Interface specification, sections 6.3 and 6.5
     - default, reduced
   * - ``fence_meet``
     - A first beat of the second job, held while the first job waits,
       flushes the first job with INPUT_ERROR and fences its tag. The flush
       cycle is found at the ports with an ``ABORT`` of the first job swept
       from one cycle before to seven after the beat's handshake: the job
       ends ABORTED before the flush cycle and INPUT_ERROR in it and after
       it, and the test fails unless the sweep shows both in one step. A
       ``TAG_RELEASE`` of the tag is then aimed from two cycles before to
       two after the flush cycle. A submit of the tag after the flushed job
       completes must be refused with ``SUBMIT_FENCED`` when the release
       came in the cycle after the flush, when the fence is set, or
       earlier, and accepted after it. At least one release must fall in
       the cycle the fence is set. The second job decodes in every round.
     - Interface specification, sections 6.3 and 6.5
     - default, reduced
   * - ``code_payload``
     - Headers of 4, 11 and 20 block rows with one and two information
       columns are written with the valid bit clear and then set on a free
       slot. A header whose (cols - rows) x Z is 32 or less must be refused
       with ``pslverr`` and ``CODE_HEADER``, leave the slot as it was and
       refuse a submit to it with ``SUBMIT_CODE``. Every other header must
       be accepted. In 32-lane builds the refused header is also written to
       a valid slot, whose header and degrees must read back unchanged. Jobs
       then decode on a code of two information columns and, where Z is
       above 32, on one of a single information column: a clean word, two
       bit errors and the all-zero word, which must end CRC_FAIL with the
       pass flag clear. These codes are built by the test, with identity
       circulants in an invertible parity part.
     - Interface specification, section 4.6
     - default, minimal, reduced
   * - ``abort_boundary``
     - The sink holds the first output beat of a code with two information
       columns, and lets it be taken in exactly one cycle placed from two
       cycles before to two cycles after the first access cycle of an
       ``ABORT``. The test confirms at the ports that the beat was taken at
       the intended distance. Taken in or before the access cycle, the TLAST
       beat must follow in the next cycle, the job must keep the model's
       status, pass flag and full frame and ``ERR_STATUS`` must hold
       ``LATE_ABORT`` alone. Taken after it, the next beat must be the
       closing beat, the job must end ABORTED with one real beat and
       ``ERR_STATUS`` must be clear. The same is done with three columns
       from one cycle before to one after, where the second data beat must
       be shown when the first was taken in or before the access cycle.
       Last, the TLAST beat is held and released so that its record is
       pushed from two cycles before to two cycles after the access cycle,
       after the push latency is measured in a round without an abort. The
       status and frame are kept in every round, ``ABORT_MISS`` must be set
       when the push is in or before the access cycle and ``LATE_ABORT``
       otherwise, and the push must fall one cycle before, in and one cycle
       after the access cycle at least once each. The APB model, the sink
       and the port watch of the test must number cycles alike.
     - Interface specification, sections 6.4 and 6.5
     - default, minimal, reduced
   * - ``abort_held``
     - Sixteen records fill the completion queue, and the next job streams
       its frame and waits with its record, which ``QUEUE_STATUS`` must
       show. An ``ABORT`` of it must leave ``ERR_STATUS`` clear and
       ``irq`` low (only the error cause enabled) for 40 cycles, and after
       a pop ``LATE_ABORT`` must be set with ``irq`` rising after the push
       cycle. In a second round a pop and the ``ABORT`` follow back to
       back, and ``ABORT_MISS`` or ``LATE_ABORT`` must be set as the push
       cycle falls against the access cycle. Aborts with nothing
       outstanding, of an unknown tag, of a queued job and of a completed
       job follow. Every ``ABORT`` write must complete without
       ``pslverr``.
     - Interface specification, sections 4.4, 4.5 and 6.4
     - default, minimal, reduced
   * - ``parity_close_abort``
     - A job clean on arrival waits for the output while the sink holds the
       TLAST beat of the job ahead, and one lane of its column 1 is flipped
       in both banks. Its beat 0 is shown and held, so the parity error
       waits at the head of the output buffer. The sink then takes beat 0
       in exactly one cycle, placed from two cycles before to two cycles
       after the first access cycle of an ``ABORT``, which the test
       confirms at the ports. The close beat must be shown in the next
       cycle in every round. When beat 0 is taken after the access cycle,
       the job must end ABORTED with memory 0 and ``ERR_STATUS`` must stay
       clear. When it is taken in or before the access cycle, the job must
       end PARITY_ERROR with memory 1, and ``LATE_ABORT`` must be clear
       while the close beat is held and set with ``irq`` rising after the
       push cycle. Both frames carry beat 0 and the close beat, the queues
       must be empty after every round, and four jobs decode afterwards.
     - Interface specification, sections 6.4 and 6.5
     - default, minimal, reduced
   * - ``parity_drop_abort``
     - As in ``parity_close_abort``, but column 0 is flipped, so the frame
       is dropped before any beat is shown. A round without an abort gives
       the cycles from the TLAST take of the job ahead to the push of the
       PARITY_ERROR record, and the drop is taken as the cycle before the
       push. An ``ABORT`` is then aimed from three cycles before the drop
       to one after it. An access cycle before the drop must end the job
       ABORTED with memory 0, and one in the drop cycle PARITY_ERROR with
       memory 1, both with ``ERR_STATUS`` clear, and one in the push cycle
       finds the job DONE and sets ``ABORT_MISS``. Access cycles must fall
       in the cycle before the drop and in it. No beat of the job may be
       shown in any round. Last, fifteen records and the record of the job
       ahead fill the completion queue, so the dropped job's record waits.
       An ``ABORT`` of it, and in a second round an abort of all jobs,
       must leave ``ERR_STATUS`` clear and ``QUEUE_STATUS`` unchanged, and
       the record must read PARITY_ERROR with memory 1 once the queue has
       room. Four jobs decode afterwards.
     - Interface specification, sections 6.4 and 6.5
     - default, minimal, reduced

   * - ``table_clear``
     - From the power-up contents of the memories (random in simulation),
       one entry of a code is left unwritten in each of the four slots, with
       the header and the other entries written, and each job must end
       PARITY_ERROR with the copy B code and no frame. Then in three rounds
       the whole code is loaded and decoded, the block is reset, and the
       code is loaded again without its first, its last or a random entry,
       so the table held a good copy of the missing entry before reset. The
       job must again end PARITY_ERROR on copy B, never SUCCESS, and good
       jobs must decode after each round.
     - Interface specification, sections 3.1 and 4.6; design review case 21
     - default, reduced
   * - ``clear_timing``
     - A read of ``QUEUE_STATUS``, a ``SUBMIT`` and a ``CT_DATA`` write are
       each held through reset, so that the first cycle out of reset is
       their setup cycle. The read must show ``CT_CLEARING`` and the writes
       must be refused with ``CT_CLEARING`` alone. While the table clears,
       ``JOB_LLR0``, ``CT_ADDR``, ``CODE_DEG``, ``CODE_CFG``, ``PERF_CTRL``
       and ``ID`` must work, and a refused ``CT_DATA`` write must leave
       ``CT_ADDR`` unchanged. After one reset each, the three accesses are
       placed so that they are decided in cycle 3,200 and in cycle 3,201.
       In cycle 3,200 the read shows ``CT_CLEARING`` and both writes are
       refused. In cycle 3,201 the read shows it clear, the ``CT_DATA``
       write steps ``CT_ADDR``, and the submit is accepted on a code whose
       header was written during the clearing, so its job must end
       PARITY_ERROR on copy B. The completion poller is parked around each
       placed access.
     - Interface specification, sections 3.1, 4.2 and 6.5
     - minimal, reduced
   * - ``copy_a_shift``
     - In three rounds a copy A entry of the loaded code gets Z added to its
       shift through the fault hooks, with its parity bit flipped as well,
       so that only the scheduler's range check can catch it. Copy B keeps
       the good entry. A job that needs decoding must end PARITY_ERROR with
       the copy A code and no frame, and good jobs must decode after the
       code is written again. The test fails in a build with Z = 256, where
       no 8-bit shift reaches Z.
     - Interface specification, section 4.6; design review case 21
     - reduced
   * - ``abort_repeat``
     - The main code is loaded in slot 0 and a code of four block rows with
       the fewest information columns the build takes (one, or two at
       Z = 32) in slot 1. Each of 160 rounds sends an early-decision
       hard-read job of the main code at full rate, with limit 10 and low
       thresholds (6, 8, 10, 12 and 12, 20, 28, 36 in turn) that freeze
       bits from the first iteration, and stops it. Once its record is in,
       a job of the four-row code with up to two bit errors is decoded. In
       three rounds of four the first job is one the model runs to its
       limit, and it is aborted while it decodes. The access cycle of the
       ``ABORT`` steps by 23 cycles through two iteration lengths, starting
       one iteration length after the TLAST beat, and must fall after the
       core takes the job and before it hands the job on. The job must end
       ABORTED with no frame. In the other rounds the first job ends by
       convergence, at a layer that moves from round to round, or by its
       limit. Every stop flushes a layer that the core had begun to read,
       and every record and frame matches the model. Before the check node
       checker cleared its read counts at the flush, ``a_reads_balanced``
       stopped this test in round 94 (seed 126) and round 87 (seed 127) of
       the reduced build and in round 90 of the default build (seed 128).
     - Stops of every kind repeated on one code with frozen lanes;
       interface specification, section 6.4;
       ``c_frozen_checked_after_flush``
     - reduced
   * - ``abort_repeat_fixed``
     - As ``abort_repeat``, but for 64 rounds in which the first job is
       always aborted at the same point. The access cycle of each ``ABORT``
       falls exactly 900 cycles after the TLAST beat. On the default code
       that is 342 cycles after the core takes the job, in its first
       iteration, so every abort drops reads of the same columns. The job
       must end ABORTED with no frame, and every record and frame of the
       four-row code must match the model. Either test aborts every round
       at another point with ``+ABORT_DELAY``. Before the check node
       checker cleared its read counts at the flush, ``a_reads_balanced``
       stopped this test in round 63 on the default build (seed 128). It
       stopped ``abort_repeat`` with ``+COUNT=128`` and ``+ABORT_DELAY`` at
       600, 900 or 1,100 in round 63 as well (default build, seed 129).
     - Aborts repeated at one point of the decode; interface
       specification, section 6.4
     - default
   * - ``tag_reuse``
     - With the completion poller parked, one tag is submitted again as
       soon as its record is pushed, so its records wait in the completion
       queue one behind another. In two of the four rounds a job of another
       tag follows each use of the tag, in the other two the tag is used
       alone. Every round ends with 16 records waiting, which
       ``QUEUE_STATUS`` must show, and the records are then popped and
       checked in order. Each round starts with both queues empty, so the
       job queue checker follows the tag from its first use.
     - Interface specification, sections 4.3 and 6.5;
       ``c_record_behind_same_tag``
     - minimal, reduced

3.1 Fault hooks
---------------

Every memory wrapper has the simulation function ``fault_flip(addr,
bit_index)``, described in the microarchitecture specification, section 2.
The test queues flips in ``fault_requests`` of ``nyl_tb_pkg``, and ``nyl_tb``
applies them on the falling clock edge, so no read or write of the same cycle
races a flip. A data bit lies below eight times the lane count in the
posterior banks, below the lane count in the other lane memories and below
bit 16 in the code tables. The ``parity_load`` test also flips parity bits,
which follow the data of every lane (one per lane in the posterior banks, one
per eight lanes in the magnitude memory). The instances reached from
``nyl_tb`` are given in the table below. On a macro-mapped array the wrapper
passes the flip to the tile and row that hold the bit, and the tile applies it
in the same time step.

=====================  ========================================  ===========================
Memory                 Instance                                  Word address
=====================  ========================================  ===========================
Posterior bank 0       ``dut.u_banks.gen_bank[0].u_ram``         Block column
Posterior bank 1       ``dut.u_banks.gen_bank[1].u_ram``         Block column
Sign memory            ``dut.u_core.u_cnu.u_sign_mem``           Code table entry
Magnitude memory       ``dut.u_core.u_cnu.u_mag_mem``            Layer
Q FIFO                 ``dut.u_core.u_cnu.u_q_fifo``             FIFO slot, 0 to 79
Code table copy A      ``dut.u_code_table.u_copy_a``             Slot * 800 + entry
Code table copy B      ``dut.u_code_table.u_copy_b``             Slot * 800 + entry
=====================  ========================================  ===========================

3.2 Requirement traceability
----------------------------

The table below maps every use case, invariant, corner case and interface
item of the requirements to the top-level tests that check its outcome at
the ports against the model or the interface specification. Tests are run
by ``make test`` unless the row names a target that runs outside CI. The
checks of section 2 run in every test and are named by their check name.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Requirement item
     - Tests
     - What is checked
   * - Use case 1, 400 codewords at three rates match the model
     - ``accept_low``, ``accept_mid``, ``accept_high`` (default);
       ``reduced_smoke``; more seeds in ``make test-long``
     - 420 hard-read codewords: payload, status, iteration count and
       final unsatisfied-check count equal the model's
   * - Use case 1, no success with a wrong payload
     - Success check of every run
     - On SUCCESS the streamed bytes carry a matching CRC-32, the decoded
       word has zero syndrome and the stream equals the payload written
   * - Use case 1, crafted miscorrection reported as CRC failure
     - ``accept_*``, ``reduced_smoke``, ``code_limits``
     - A valid codeword with a corrupted CRC field ends CRC_FAIL with the
       pass flag clear
   * - Use case 2, at most 2,300 cycles per codeword and 85 % slot use
     - ``throughput`` (default)
     - Fails above 2,300 cycles per codeword or below 85 % slot use at the
       model's three-iteration rate, full-rate input and ready output
   * - Use case 3, fixed-point model within 0.25 dB of sum-product at
       10^-2 over 2,000 codewords per point
     - ``make fer``, outside CI
     - Fails on a gap above 0.25 dB or a curve that does not bracket 10^-2
   * - Use case 3, RTL matches the model on 200 soft codewords
     - ``make soft-accept``, outside CI; ``soft_accept`` (20 codewords),
       ``soft``, ``soft_recovery`` in CI
     - Every output, status and count of three-plane reads equals the
       model's. ``soft_recovery`` resubmits failed pages with three planes
       and a new LLR table and needs SUCCESS
   * - Use case 4, write cut of at least 30 % at three iterations
     - ``make ed-measure``, outside CI (model); ``early_decision`` in CI
     - The target is measured on the model only. In CI the RTL's
       ``PERF_POST_WR`` and ``PERF_SIGN_WR`` must equal the model's
       counts, and the cut of its mixed stimulus is printed, not judged
   * - Use case 4, frame error rate within 1.2 times the build without
     - ``make ed-fer``, outside CI (model)
     - Fails on a ratio above 1.2. In CI every early-decision job matches
       the model
   * - Use case 5, stalled or limited job completes within L x T + 300
     - ``fail_fast`` (all builds)
     - Cycles from the core taking the codeword to the record at
       ``CPL_HEAD0``
   * - Use case 5, parity error mid-iteration returns its status
     - ``parity``, ``parity_load``, ``walk_parity``
     - PARITY_ERROR with the memory code of every memory, zero counts,
       no frame or an early-closed one
   * - Use case 5, abort under traffic leaves both queues consistent
     - ``abort_traffic``, ``full_queues``, ``abort``, ``abort_output``
     - Outcome of each abort by job state, order of all completions,
       ``QUEUE_STATUS`` and fences afterwards, new jobs decode
   * - Invariant, success implies zero syndrome and a matching CRC
     - Success and Pass flag checks of every run; ``bad_table``
     - As for use case 1. ``bad_table`` also checks the CRC of every frame
       passed on a broken table
   * - Invariant, a frozen bit's decision never changes while frozen
     - Every run of an early-decision build (``early_decision``,
       ``soft``, ``code_limits``, ``abort_repeat``)
     - Checked inside the design by the checker assertion
       ``a_frozen_decision_kept`` of ``nyl_cnu``, which the testbench
       compiles in, and indirectly by outputs and write counts equal to
       the model's. No port shows a frozen bit. The checker counts the
       reads of each column not yet retired and checks a write to a column
       with exactly one against the word that read returned. A column read
       twice before its write, which only a row that repeats it gives, is
       not checked. The flush at the end of every decode drops the reads
       of a partly read layer and clears the counts, and
       ``a_reads_balanced`` fails a retire of a column with no read counted
   * - Invariant, every job completes exactly once and in order
     - Order check of every run; ``full_queues``, ``abort_traffic``
     - Each record carries the oldest outstanding tag, and none is left
       or added at the end
   * - Corner case, all-zero LLR input
     - ``corners`` (all builds)
     - CRC_FAIL at zero iterations, as the model and the algorithm
       specification give
   * - Corner case, codeword clean on arrival
     - ``corners``, ``code_limits``
     - SUCCESS at zero iterations, also at limit 0 and behind slow jobs
   * - Corner case, saturated posteriors from confidently wrong input
     - ``corners``
     - LLR tables of +127 and -128 at three rates match the model
   * - Corner case, code-table write while another code decodes
     - ``code_writes``, ``slot0_write``, ``low_rate``, ``queues``
     - Writes to free slots take effect during a decode, the decode and
       later jobs on every slot match the model, writes to a slot in use
       are refused and change nothing
   * - Corner case, abort during output backpressure
     - ``abort``, ``abort_traffic``, ``abort_output``, ``full_queues``,
       ``abort_boundary``
     - Early close after the beats shown up to the cycle after the access
       cycle, or the decode status and ``LATE_ABORT`` once the output has
       taken the TLAST beat
   * - Code without payload bits beyond the CRC
     - ``code_payload`` (reduced refuses, default and minimal accept)
     - A valid bit set on a header with (cols - rows) x Z of 32 or less is
       refused with ``CODE_HEADER`` and changes nothing. cols = rows + 1 is
       accepted and decodes at Z = 256, and the all-zero word fails the CRC
   * - Abort too late from the cycle the output takes the TLAST beat
     - ``abort_boundary``; Abort outcome check in ``abort_traffic``,
       ``abort_output`` and ``stop_positions``
     - An abort in the cycle the beat before TLAST is taken keeps the
       decode status, one a cycle earlier closes the frame and ends
       ABORTED. Frame shape, pass flag, record and ``ERR_STATUS`` are
       checked exactly
   * - ``LATE_ABORT`` set when the record is pushed
     - ``abort_held``, ``abort_boundary``, ``abort``; job queue checker
       in every run
     - Clear while the record waits behind a full completion queue, set
       after the pop lets it in, and ``ABORT_MISS`` instead when the push
       is in or before the access cycle. ``a_late_abort_on_push`` checks
       in every cycle that each push with the late-abort flag sets the bit,
       also against a clear in its cycle, that nothing else sets it and
       that only a write of one clears it
   * - ``ABORT`` writes never refused
     - ``abort_held``; Abort outcome check of every run
     - No ``pslverr`` on any ``ABORT`` write, also one that sets
       ``ABORT_MISS`` or finds the job too late
   * - Four codes held and loaded at run time
     - ``code_writes``, ``low_rate``
     - Jobs on all four slots match the model after slots were written
       during decodes
   * - Code limits and codewords of 38,912 bits
     - ``code_limits``
     - 20 block rows, 152 block columns, 40 nonzeros per row and 800 in
       all decode as the model says
   * - Rows that repeat a block column
     - ``repeat_columns``; model self-check in ``make test``
     - Records, frames and write counts of a code with repeated, tripled
       and cancelling entries equal the model's, on hard and soft reads and
       with early decision
   * - Table that breaks the firmware rules
     - ``bad_table``
     - Every job completes once, in order, with a consistent record and
       frame, and the block decodes afterwards
   * - Job queue of 16 entries, completion queue of 16 records
     - ``queues``, ``queue_traffic``, ``full_queues``
     - Refusal exactly at 16 outstanding, nothing pushed into a full
       completion queue and nothing lost, both full at once
   * - Submit refusals and their order
     - ``queues``, ``submit_rules``, ``framing``
     - Each condition and the bit of the first one in table order
   * - Status codes and their reasons
     - ``corners``, ``fail_fast``, ``abort``, ``parity``, ``framing``
     - Each of the seven codes with its counts and memory code
       (``status_cg`` covers all of them)
   * - Identification, capability and limits registers
     - ``smoke``, ``reduced_smoke``
     - ``ID``, ``CAPABILITY`` (lanes and build options) and ``LIMITS``
   * - Interrupt causes, enables and clears
     - ``irq_causes``, ``queues``
     - ``IRQ_STATUS`` equals its causes, ``irq`` follows every enable and
       every clear
   * - Abort of one job, of all jobs, and tag fences
     - ``abort``, ``abort_traffic``, ``full_queues``, ``framing``,
       ``abort_flush``, ``abort_offered``, ``submit_rules``
     - Outcome in every job state, ``ABORT_MISS``, ``LATE_ABORT``, fences
       cleared by discard and by ``TAG_RELEASE``
   * - Register access rules and counters
     - ``queues``, ``submit_rules``, ``throughput``
     - Refused accesses, readback, WO and WA reads, counters against the
       model and their clear
   * - Input frames and their timing
     - ``framing``, ``partial_walk``, ``bank_turn``, ``throughput``
     - Matching by tag, wrong lengths, unknown and stale frames,
       back-to-back frames with no idle cycle
   * - Output frames under backpressure
     - Frame and Held beat checks of every run
     - Beats, tag, pass flag on TLAST, no change before a beat is taken
   * - One to three sense planes through the LLR table
     - ``soft``, ``queues``, ``code_limits``, ``soft_recovery``
     - Two- and three-plane reads match the model
   * - Early decision
     - ``early_decision`` (default, reduced)
     - Outputs and write counts match the model, freeze and release
       covered
   * - Stall detection and iteration limit
     - ``fail_fast``, ``corners``, ``limit_max``
     - STALL and LIMIT with the model's counts, limits 0 to 255
   * - Parity on every memory word
     - ``parity``, ``parity_load``, ``walk_parity``
     - Every memory and memory code
   * - Builds without early decision or soft input
     - ``queues``, ``submit_rules``, ``smoke`` (minimal)
     - The minimal build, with both removed, refuses two and three planes
       and early decision with ``SUBMIT_FEATURE`` and reports both absent
       in ``CAPABILITY``. The builds with only one of them removed are
       linted and elaborated in CI but not simulated there. They were
       built once by hand at 32 lanes with the macro models, where
       ``reduced_smoke``, ``queues``, ``submit_rules`` and
       ``code_limits`` passed on both, ``soft`` on the build without early
       decision and ``early_decision`` on the build without soft input.
       ``bad_table`` stopped at a design checker on both before the
       scheduler counted repeated columns and checked the column range,
       and was not run on them again
   * - Reset of the block in mid-traffic, and an access right after it
     - ``reset``, ``reset_control`` (all builds), ``reset_apb``
     - Reset state of every register, no port transfer in reset, APB
       transfers across the reset window with exact ``pready`` timing,
       decoding afterwards
   * - Random initial state
     - Every run
     - Started with ``+verilator+rand+reset+2``, and the macro models
       start with random contents
   * - Requests that meet
     - ``queue_traffic``, ``code_writes``, ``submit_rules``,
       ``abort_flush``, ``abort_offered``, ``abort_output``,
       ``sticky_meet``, ``unfence_meet``, ``fence_meet``,
       ``parity_close_abort``, ``parity_drop_abort``
     - The outcomes of the interface specification, section 6.5
   * - Requests that meet, ``ERR_STATUS`` clear in the cycle its bit is
       set again
     - ``sticky_meet`` (default, reduced)
     - The bit stays set and ``irq`` stays high. The cycle of the event is
       taken from ``irq`` and the beat handshake, and the test fails when
       no clear meets it
   * - Requests that meet, submit in the cycle a frame clears the tag's
       fence
     - ``unfence_meet`` (default, reduced)
     - Refused with ``SUBMIT_FENCED`` up to and including the cycle of the
       discard, accepted after it. The discard is timed by its
       ``UNKNOWN_FRAME``, and the test fails when no submit meets it
   * - Requests that meet, fence set and cleared for one tag in one cycle
     - ``fence_meet`` (default, reduced)
     - A ``TAG_RELEASE`` in the cycle a flush fences the tag, the cycle
       after the flush, leaves it fenced. The flush cycle is located by the
       ABORT outcome at the ports, and the test fails when no release meets
       the fence
   * - Requests that meet, abort against a parity close beat
     - ``parity_close_abort`` (default, minimal, reduced)
     - ABORTED with memory 0 when the access cycle is before the cycle the
       close beat is taken, PARITY_ERROR with memory 1 and ``LATE_ABORT``
       from that cycle, with the parity error waiting behind backpressure
   * - Requests that meet, abort of a job whose frame a parity error
       dropped
     - ``parity_drop_abort`` (default, minimal, reduced)
     - ABORTED with memory 0 when the access cycle is before the drop,
       PARITY_ERROR with memory 1 and no error bit from the drop cycle and
       while the record waits for queue space

4. Cover points
===============

The cover properties of ``nyl_tb`` are given in the table below. On a macro-mapped array the wrapper
passes the flip to the tile and row that hold the bit, and the tile applies it
in the same time step. They are
counted by Verilator with ``--coverage-user``.

===========================  =========================================================
Cover point                  Event
===========================  =========================================================
``input_full_rate_c``        16 input beats taken on consecutive cycles
``input_gap_c``              Valid dropped inside an input frame
``input_held_c``             Input beat shown while ``s_axis_tready`` is low
``output_held_c``            Output beat shown while ``m_axis_tready`` is low
``output_last_held_c``       Output TLAST beat shown while ``m_axis_tready`` is low
``output_pass_c``            Frame taken with the pass flag set
``output_fail_c``            Frame taken with the pass flag clear
``output_back_to_back_c``    First beat of a frame taken after a TLAST beat taken
                             while the next job waited decoded, with
                             ``m_axis_tready`` high in every cycle between
``apb_error_c``              Transfer completed with ``pslverr``
``apb_wait_c``               Access phase with ``pready`` low
``irq_rise_c``               ``irq`` rises
===========================  =========================================================

Each test also prints ``COVER`` lines with the number of completions of each
status and of early-closed frames. The scenarios of section 3 are reached by
construction, because each test waits for the state it needs (a beat shown,
a frame held, a queue full) and fails on the watchdog when it is not reached.

4.1 Code coverage
-----------------

Code coverage of the RTL is measured with Verilator's line and branch points
(``--coverage-line``), and the cover points of the testbench and the checkers
are counted with ``--coverage-user``. The three top-level configurations and
the ``nyl_cnu`` and ``nyl_sched`` unit testbenches are always built with this
instrumentation as well as with their assertions, so the runs of ``make
test`` are also the coverage runs. Every run of ``dv/tests/ci.list`` leaves a
data file beside its log, and the unit tests leave one per seed. ``make
coverage`` merges these files with ``verilator_coverage`` and reports the
figures per RTL file. The rules are kept in ``dv/coverage``.

Every file in ``rtl`` is counted except the bound checkers
(``*_checker.sv``). The line and branch points of the checkers, the
testbenches and the model are switched off at build time by
``dv/coverage/nyl_cover.vlt``, which leaves their cover points. A point is
named by its file, line, column and kind, and it is hit when any instance in
any build or run hit it, so a branch that depends on a build option is
covered by the build that has the option.

Verilator reports each point with a type and a comment. The figures they count
in are given in the table below. Verilator reports the arms of case
statements and of else-if chains as line points, and such an arm is both a
block of statements and a decision outcome, so it counts in both figures.

==============  ======================================  ===============
Verilator type  Comment                                 Counted as
==============  ======================================  ===============
``line``        ``block``                               Line
``line``        ``case``, ``if``, ``elsif``, ``else``   Line and branch
``branch``      ``if``, ``else``                        Branch
``branch``      ``cond_then``, ``cond_else``            Branch
==============  ======================================  ===============

Verilator 5.052 never counts an ``if`` arm whose only statement is a
``return``. Such arms in ``nyl_cnu_read``, ``nyl_cnu_write`` and
``nyl_sched`` are taken, as the counts of their enclosing blocks and of
their ``else`` arms show, but they stay in the figures as not hit.

The target is at least 90 % of the line points and 90 % of the branch points
of all counted files together. ``make coverage`` fails below either figure,
when a run or unit test fails or leaves no data file, when a data line cannot
be parsed, when a file with processes has no points, when an exclusion does
not name exactly one source line, when a cover point of the testbench or of
a checker is not hit, and when a checker leaves fewer points than it has
cover properties. A run listed as known in ``dv/tests/ci.list`` is left out,
because the data of a failing run is not counted, and the report names it.

4.2 Exclusions
--------------

Every point left out of the figures is listed with its reason in
``dv/coverage/exclusions``. A line names the file, the kind (``line``,
``branch``, ``both`` or ``function``), a text that occurs on exactly one line
of the file, and the reason. A function exclusion covers every point from
that line to its ``endfunction``. A point is excluded only when no stimulus
can reach it in the simulated builds, never because it is hard to reach. The
file also holds the tracking engine's exclusions, and a rule on a shared file
that applies to one block alone names that block's file list first
(``nyl_trk.f:nyl_ram_1r1w.sv``). The decoder's exclusions are given in the
table below.

====================  ======================================  ==================================================
File                  Points                                  Reason
====================  ======================================  ==================================================
``nyl_crc32.sv``      Functions ``step``, ``powers`` and      They set localparams only, and Verilator evaluates
                      ``data_power``                          them while it elaborates
``nyl_ingest.sv``     Default arm of the job state            Every encoding of the two-bit state has its own arm
``nyl_out.sv``        Default arm of the output phase         Every encoding of the two-bit state has its own arm
``nyl_popcount.sv``   Zero leaf of the final adder tree       The tree has no padding leaf for a power-of-two
                                                              ``Lanes``
``nyl_ram_1p.sv``     Granule write enable                    The only one-port instance, the magnitude memory,
                                                              writes whole words
``nyl_sched.sv``      Degree of a layer at or above 20        ``CODE_CFG`` refuses more than 20 rows, and the
                                                              next layer is fetched only below the last one
====================  ======================================  ==================================================

4.3 Test plan cover points
--------------------------

The cover points of the test plan are in ``nyl_tb_cover``
(``dv/tb/nyl_tb_cover.sv``), which ``nyl_tb`` instantiates. It observes the
ports of ``nyl_top`` and the unit interfaces of the microarchitecture
specification, sections 3.2 and 4.4, and never drives them. Its counts are
read from the coverage data files, because ``get_coverage()`` returns zero
under Verilator. Every point must be hit, together with the cover properties
of the table above. The points are given in the table below.

=========================  ====================================================  =================================================
Cover point                Bins                                                  Event
=========================  ====================================================  =================================================
``status_cg``              Each status code of section 7 of the interface        Completion handshake
                           specification
``stop_cg``                Convergence, abort and parity stop at the first, a    Stop verdict of ``nyl_term``, with the layer
                           middle and the last layer of an iteration. Limit and  taken from the check report of the same visit
                           stall at the last layer only, because they are
                           decided at the end of an iteration
``abort_cg``               QUEUED, LOADING, READY, DECODING, OUTPUT before its   Abort flag rising, judged by the job's state at
                           first beat, OUTPUT streaming, OUTPUT with a beat      the abort write. DONE is an abort of a tag that
                           held by backpressure, TLAST beat held, TLAST taken    completed and was not submitted again
                           with the record held by a full completion queue,
                           DONE
``parity_cg``              Posterior bank and copy B while loading. Posterior    Token or record that first carries
                           bank, sign, magnitude, Q FIFO and copy A while        PARITY_ERROR, at the unit that set it
                           decoding. Posterior bank during output
``code_write_cg``          Code slots 0 to 3                                     Code table write to a slot while the core
                                                                                 decodes a job of another slot
``job_queue_full_c``       16 jobs outstanding                                   Submits accepted less completions pushed
``submit_refused_full_c``  Submit refused with 16 jobs outstanding               ``SUBMIT`` write completed with ``pslverr``
``cpl_queue_full_c``       16 records waiting                                    Completions pushed less pops accepted
``cpl_held_c``             A completion held by a full completion queue          Completion handshake valid and not ready
``input_cg``               One, two and three planes, clean on arrival,          Loaded token taken by the core
                           all-zero LLR table
``saturated_load_c``       A posterior loaded at +127 or -127                    Bank write of ``nyl_ingest``
``saturated_decode_c``     A posterior written back at +127 or -127 on a job     Bank write of the core
                           whose LLR table holds +127 or -128
``ct_clear_refused_c``     A ``SUBMIT`` or ``CT_DATA`` write refused during      Transfer completion, judged by
                           the code table clearing                               ``ct_jobq_clear_busy`` in its first access cycle
``ct_clear_last_cycle_c``  A ``SUBMIT`` or ``CT_DATA`` write decided in the      Transfer completion
                           last cycle of the clearing
``ct_clear_first_free_c``  A ``SUBMIT`` or ``CT_DATA`` write accepted in the     Transfer completion
                           first cycle after the clearing
``copy_a_shift_c``         A copy A entry with good parity and a shift of Z or   Copy A read data of the scheduler (builds with Z
                           more                                                  below 256)
``freeze_c``,              A bit frozen, a frozen bit released, and a released   Bank writes of the core, against a copy of the
``release_c``,             bit frozen again in the same codeword                 frozen bits of the codeword (early-decision
``refreeze_c``                                                                   builds)
=========================  ====================================================  =================================================

The checkers of ``rtl/nyl_checkers.f`` carry the cover points given in the
table below. They are counted like those of ``nyl_tb_cover``, from the
top-level runs and the unit tests together, and every one must be hit. The
last column names a test of ``dv/tests/ci.list`` that hits the point.

================================  ==========================  ====================================================  ======================
Cover point                       Checker                     Event                                                 Test
================================  ==========================  ====================================================  ======================
``c_both_busy``                   ``nyl_banks_checker``       Bank 0 DECODING while bank 1 is LOADING or READY      ``reduced_smoke``
``c_token_passthrough``           ``nyl_banks_checker``       Token taken by the core while a bank is LOADING       ``reduced_smoke``
``c_clear_ends``                  ``nyl_code_table_checker``  End of the code table clearing after reset            ``reduced_smoke``
``c_freeze``                      ``nyl_edec_checker``        A lane frozen in the write pass                       ``early_decision``
``c_release``                     ``nyl_edec_checker``        A frozen lane released by a failed check              ``early_decision``
``c_held_sign_skipped``           ``nyl_edec_checker``        A sign write left out for a held lane                 ``early_decision``
``c_back_to_back``                ``nyl_ingest_checker``      First beat of a frame taken in the cycle after a      ``queues``
                                                              TLAST beat, taking its job
``c_load_during_walk``            ``nyl_ingest_checker``      Bank write of a loading frame while the syndrome      ``reduced_smoke``
                                                              walk runs
``c_close_beat``                  ``nyl_out_checker``         Closing beat of an early-closed frame                 ``abort_output``
``c_stream_stall``                ``nyl_out_checker``         Output beat held by ``m_axis_tready`` low             ``reduced_smoke``
``c_cpl_stall``                   ``nyl_out_checker``         Completion record held by the job queue               ``queues``
``c_late_abort``                  ``nyl_out_checker``         Record pushed with its late-abort flag                ``abort_boundary``
``c_pass``                        ``nyl_out_checker``         Output beat with the pass flag                        ``reduced_smoke``
``c_frozen_checked_after_flush``  ``nyl_cnu_checker``         Write checked by ``a_frozen_decision_kept`` whose     ``abort_repeat``
                                                              mask holds a lane that was frozen when read, to a
                                                              column whose count a flush cleared (early-decision
                                                              builds)
``c_record_behind_same_tag``      ``nyl_jobq_checker``        Record of the followed tag pushed while an earlier    ``tag_reuse``
                                                              record of that tag waits in the completion queue
================================  ==========================  ====================================================  ======================

4.4 Running coverage
--------------------

``make coverage`` runs nothing that the last ``make test`` has run. The
top-level list leaves ``build/test/ci.done`` when every run has passed, and
the unit tests leave ``build/unit/cnu/coverage.dat`` and
``build/unit/sched/coverage.dat``. A run that fails keeps no data. ``make
coverage`` runs the list again only when ``ci.done`` is missing or older
than a build, and a unit test only when its data is missing or older than
the sources, so it also works on its own. ``make test`` runs everything on
every call. Another makefile adds its own data files to ``COV_DATA``, and
``make coverage`` merges them with the rest.

The files written by the coverage steps are given in the table below.

====================================  ==========================================================
File                                  Contents
====================================  ==========================================================
``build/test/<run>.dat``              Data of one passing run of the CI list
``build/test/ci.done``                Left when the whole list has passed
``build/unit/<unit>/coverage.dat``    Merged data of the unit tests of ``nyl_cnu`` or ``nyl_sched``
``build/coverage/merged.dat``         All data files merged
``build/coverage/annotated``          Annotated sources
``build/coverage/report.txt``         Report and check
====================================  ==========================================================

The report lists the line and branch figures of every counted file, every
point not hit with its source line, and the count of every cover point.

The instrumentation makes the top-level builds and runs slower than
uninstrumented ones, but a CI run executes every run once instead of twice.

4.5 Coverage results
--------------------

The figures below were measured with ``make coverage`` in a run of ``.ci/run``
on a clean clone of commit ``9266380``, over the runs of ``dv/tests/ci.list``
and the unit tests. Only the files of the decoder's file list
(``rtl/nyl.f``) are counted. Both figures are above the 90 % target, and all
84 cover points were hit, 69 of the testbench and 15 of the checkers. The
points not hit are the saturation arms of the ``nyl_cnu_read`` and
``nyl_cnu_write`` adders and the ``return`` arms of ``nyl_sched`` described
in 4.1. ``c_frozen_checked_after_flush`` was hit 28,792 times in that run.
On the reduced build, each run alone with ``make sim-run``, it was hit 5,938
times by ``abort_repeat`` (seed 126), 139 times by ``code_limits`` and 273
times by ``repeat_columns``, and not by ``early_decision``.

======================  ==========  =======  ==========  =======  ========
File                    Lines       %        Branches    %        Excluded
======================  ==========  =======  ==========  =======  ========
``nyl_banks.sv``        44/44       100.0    39/39       100.0    0
``nyl_cnu.sv``          38/38       100.0    91/91       100.0    0
``nyl_cnu_read.sv``     15/16       93.8     32/34       94.1     0
``nyl_cnu_write.sv``    13/14       92.9     19/21       90.5     0
``nyl_code_table.sv``   3/3         100.0    7/7         100.0    0
``nyl_core.sv``         1/1         100.0    0/0         100.0    0
``nyl_crc32.sv``        14/14       100.0    9/9         100.0    9
``nyl_edec.sv``         4/4         100.0    5/5         100.0    0
``nyl_ingest.sv``       69/69       100.0    144/144     100.0    1
``nyl_ingest_walk.sv``  35/35       100.0    73/73       100.0    0
``nyl_jobq.sv``         82/82       100.0    111/111     100.0    0
``nyl_jobq_queue.sv``   18/18       100.0    45/45       100.0    0
``nyl_out.sv``          53/53       100.0    98/98       100.0    1
``nyl_popcount.sv``     18/18       100.0    10/10       100.0    2
``nyl_ram_1p.sv``       12/12       100.0    10/10       100.0    2
``nyl_ram_1r1w.sv``     29/29       100.0    42/42       100.0    0
``nyl_ram_parity.sv``   2/2         100.0    0/0         100.0    0
``nyl_rst_sync.sv``     1/1         100.0    2/2         100.0    0
``nyl_sched.sv``        49/49       100.0    93/97       95.9     2
``nyl_shift.sv``        7/7         100.0    11/11       100.0    0
``nyl_term.sv``         40/40       100.0    70/70       100.0    0
Total                   547/549     99.6     911/919     99.1     17
======================  ==========  =======  ==========  =======  ========

5. Running
==========

The make targets of the top-level tests are given in the table below. They
are defined in ``dv/sim.mk`` and build into ``build/sim/<config>``.

===============================================  ==================================================
Target                                           Action
===============================================  ==================================================
``make sim-build``                               Build the three configurations
``make test``                                    Build, then run ``dv/tests/ci.list``
``make test-long``                               Build, then run ``dv/tests/long.list``
``make sim-run CFG=<config> TEST=<t> SEED=<n>``  One run, logged to ``build/test``
===============================================  ==================================================

A list line is ``<config> <test> <seed>``, optionally followed by
``known: <reason>`` for a test that fails today. The runner
``dv/tools/run_tests.py`` starts the simulator with ``+TEST``, ``+SEED``,
``+verilator+rand+reset+2`` and ``+verilator+seed+<seed>``, applies a time-out
to each run and logs it to ``build/test/<config>_<test>_<seed>.log``. A run
passes only when the simulator exits cleanly and its last result line is
``TEST PASSED``. A crash, a time-out, an assertion stop or a log with no
result line is a failure. The runner prints a results table and the
``METRIC`` lines, and exits nonzero when a test that is not listed as known
fails. A known test that passes is reported as such.

The optional plusargs are given in the table below.

======================  ============================================================
Plusarg                 Meaning
======================  ============================================================
``+COUNT=<n>``          Codewords per group in the tests that take a count
``+CASES=<dir>``        Folder of the code files (``dv/tests/cases`` by default)
``+STALL_LIMIT=<n>``    Watchdog cycles without progress (200,000 by default)
``+CYCLE_LIMIT=<n>``    Watchdog cycles per test (20 million by default)
``+ABORT_DELAY=<n>``    Cycles from TLAST to every abort of ``abort_repeat``
======================  ============================================================

The long list repeats the acceptance, soft-input and early-decision tests on
more seeds, so it decodes over 1,000 hard codewords and 200 soft pages. It
also runs the control tests under traffic and ``fail_fast`` on further seeds
and builds.
Measured figures are reported in the README.

The build ``gls``, which ``make gls`` compiles around the reduced build's
synthesized netlist, runs the 24 reduced tests of the CI list that read no
hand-over probe and inject no fault, with the same seeds
(``dv/gls/gls.list``). Only the checks at the ports apply there. The build
refuses every other test. The runs and their results are given in Nylon-LDPC
Implementation on ASAP7, section 5.

5.1 Codes and measurements
--------------------------

The code files in ``dv/tests/cases`` are generated by the code design tool
``dv/tools/nyl_codegen.py``, which is committed with them and named in their
banners. Each code has a report (``<code>.txt``) with its girth, column
weights, iteration length and slot use. The ``low_rate`` code for worn blocks
has 20 block rows and 148 block columns (128 information) with 553 circulants.
``make code-check`` reloads every code file and fails unless the code stays
within the table limits (4 to 20 block rows, at most 152 block columns, row
degrees 4 to 40, at most 800 circulants), has no 4-cycle (girth at least 6),
has an invertible parity part with A * A^-1 = I, encodes random messages to
zero syndrome, and has the iteration length of the scheduler timing model.

The targets in the table below check the codes and measure the soft-read
and early-decision figures of the requirements. They run outside CI. Each
prints its figures as ``METRIC`` lines and exits nonzero when a figure misses
its target, when a run cannot complete, or when a curve does not reach its
operating point.

=====================  ==========================================================  ====================================
Target                 Measurement                                                 Fails when
=====================  ==========================================================  ====================================
``make fer``           10^-2 frame error rate crossings of the fixed-point model   Gap above 0.25 dB, or a curve that
                       and of a floating-point sum-product decoder, three-plane    does not bracket 10^-2
                       reads of the ``default`` code
``make soft-accept``   ``dv/tests/soft_accept.list``, ten seeds of                 Any run fails
                       ``soft_accept``, 200 codewords against the model
``make ed-measure``    Early-decision write cut at the three-iteration point       Combined cut below 30 %
``make ed-fer``        Frame error rate with early decision over without, at       Ratio above 1.2, or no frame error
                       two operating points                                        without early decision
``make code-check``    Code files against the code design rules                    Any rule broken
=====================  ==========================================================  ====================================

``make fer`` runs two decoders on the page model of the algorithm
specification, section 7, at the same SNR, with the same read levels and the
same eight bins. The fixed-point model (``dv/measure/nyl_measure_soft.sv``,
built with Verilator) takes the LLR table of section 7.2 with S = 4 and
offset 2. The sum-product decoder (``dv/measure/nyl_spa.py``, NumPy, in
double precision) takes the exact bin LLRs. It updates the layers in the
model's order with the tanh rule, vectorized over the edges of a layer, the
lanes and a batch of 100 codewords, and stops a codeword at zero syndrome.
Both have an iteration limit of 20, the limit of the hard-read tests, which
lets either decoder converge on nearly every frame it can decode, so the gap
measures quantization and the min-sum approximation rather than speed of
convergence. A frame fails unless it ends SUCCESS (model) or at zero syndrome
(sum-product) with the codeword that was sent.

Every point decodes 2,000 random codewords with a seed fixed by the decoder
and the SNR. A curve starts at 6.30 dB (model) or 6.10 dB (sum-product) and
steps by 0.05 dB toward 10^-2 until one point has a frame error rate of at
least 10^-2 and the next point up has a nonzero rate below it. A point up
with no frame error is split in half, and a curve that needs more than eight
points fails. The crossing is interpolated linearly in log10 of the frame
error rate over dB between those two points, and the gap is the model's
crossing minus the sum-product crossing. The two curves run in parallel, so
the target uses two cores.

``make soft-accept`` runs the ten seeds with ``SIM_JOBS`` parallel runs
(``SIM_JOBS=2`` on a shared machine). CI runs one seed of ``soft_accept``
(20 codewords), ``soft_recovery`` and ``low_rate``.

6. Formal proofs
================

Four units are proven with SymbiYosys at small sizes, for the rules that
simulation reaches least easily. Each harness in ``dv/formal`` instantiates
one unit with free inputs, constrains its neighbours only by the contract
that their checkers assert in simulation, and tracks one arbitrary job, bank
word, column or frame with shadow logic that reads the unit's ports. Yosys
reads the harness with ``read_slang``, so the proof properties are immediate
assertions. Every property is also a concurrent assertion of the unit's
bound checker, and so runs in every simulation. Most are written on the same
shadow logic in a section at the end of the checker (``a_track_*``), which
reads unit internals by upward names. There the job checker follows the tag
of the next job accepted instead of a fixed tag, together with every later job
of that tag up to the pop of its last record, and the scheduler checker
follows every column. Three output rules were already asserted by the
checker. A proof that fails, ends undecided or cannot run fails ``make
formal``.

6.1 Proofs
----------

The proofs are given in the table below. Runtimes are wall times of one
``make -j2 formal`` run, with two proofs running alongside each other on a
shared 8-core machine whose load average was about 10. The three scheduler
proofs were run again one at a time after the scoreboard began to count
repeated reads, at a load average of 30 to 47, and their figures come from
that run. ``formal-sched`` has its own time-out of 1,500 s.

========================  ==============================  =============  ======================  =========
Target                    Unit and size                   Engine         Result                  Runtime
========================  ==============================  =============  ======================  =========
``formal-jobq``           ``nyl_jobq``, 16 slots, one     smtbmc, yices  k-induction, depth 4    116 s
                          tracked tag
``formal-banks``          ``nyl_banks``, one lane, one    smtbmc, yices  k-induction, depth 2    2 s
                          tracked column
``formal-banks_slices``   ``nyl_banks``, 64 lanes in two  smtbmc, yices  k-induction, depth 2    593 s
                          slices per bank, one tracked
                          column
``formal-sched``          ``nyl_sched`` with a timing     smtbmc, yices  k-induction, depth 6    547 s
                          model of ``nyl_cnu``, up to 4
                          layers of up to 4 entries over
                          4 columns, one tracked column
``formal-sched_small``    As above, up to 2 layers of up  smtbmc, yices  k-induction, depth 6    101 s
                          to 2 entries over 2 columns
``formal-sched_stop``     Stop bound at the size of       smtbmc, yices  k-induction, depth 18   276 s
                          ``formal-sched_small``
``formal-out``            ``nyl_out``, 32 lanes, codes    abc pdr        Proven (PDR)            34 s
                          of up to 3 information columns
========================  ==============================  =============  ======================  =========

Each harness also holds cover statements (``c_*``), run by a cover target
of the same name with the suffix ``_cover``, so that a proof whose
assumptions exclude the behaviour of interest fails. They reach a tracked
completion with a job ahead of it and the pop of its record (step 8), an
output read of a written word after two hand-overs (step 5), a scoreboard
stall with the tracked column outstanding, one with two reads of it
outstanding from a row that repeats it, and a stop that reaches the
hand-over (steps 7, 8 and 20 at the small scheduler size), and a close beat,
a TLAST beat with the pass flag and a SUCCESS record (steps 6 to 9). The
cover targets took 18 s (jobq), 1 s (banks), 13 s (sched) and 5 s (out)
in the same run, and the scheduler cover 26 s in the later run.

The unit sizes are fixed by the package where the unit allows no other.
``nyl_jobq`` keeps its 16 slots and 256 tags, and ``nyl_banks`` its 152
words per bank.

A bank of ``nyl_banks`` is built from slices of 32 lanes (64 without early
decision), each with its own RAM wrapper and its own registered copy of the
bank owner, which selects the slice's enables and addresses. A one-lane build
has one slice per bank, so ``formal-banks_slices`` repeats the proof at 64
lanes, the smallest size with two slices per bank. Every routing property is
proven for each slice of each bank, and the data properties for every lane,
so a slice that routed by a stale or another slice's owner copy would fail.
The 64-lane proof takes several minutes and has its own time-out of 1,500 s
in ``dv/formal/formal.mk``. Its assumptions are those of ``formal-banks``,
which its cover run reaches at one lane, so it has no cover target.

The scheduler proof reads free columns and shifts on every table read, so it
covers every code table of that shape inside the code's columns, including
rows that repeat a column. A repeated column leaves several reads of it
outstanding, and the proof tracks their count against the scheduler's count
for the column.

6.2 Properties
--------------

The properties and the checker assertions that carry them in simulation are
given in the table below.

=========================  ==============================  ============================================================
Property                   Checker assertion               Rule
=========================  ==============================  ============================================================
``p_complete_in_order``    ``a_track_complete_in_order``   A completion is the tracked job's exactly when every job
                                                           submitted before it has completed
``p_complete_once``        ``a_track_complete_once``       The tracked tag completes only while its job is outstanding
``p_take_in_order``        ``a_track_take_in_order``       Jobs go to ``nyl_ingest`` in submission order
``p_take_once``            ``a_track_take_once``           The tracked job is handed on once
``p_take_offered``         ``a_track_take_offered``        A job not yet handed on keeps the job port valid
``p_record_at_head``       ``a_track_record_at_head``      The tracked record is at ``CPL_HEAD0`` once the records
                                                           ahead of it are popped
``p_one_owner``            ``a_track_one_owner``           Each bank has at most one owner, the one named by the
                                                           hand-over events
``p_slice_owner``          ``a_slice_owner``               Every slice's copy of the owner equals the bank owner
``p_write_owner``          ``a_track_write_owner``         Every slice of a bank is written exactly when its owner
                                                           writes the bank
``p_write_*_port``         ``a_track_write_port``          The write carries the owner's address, mask and data
``p_read_owner``,          ``a_track_read_owner``,         Every slice of a bank is read exactly when its owner
``p_read_port``            ``a_track_read_port``           reads the bank, at the owner's address
``p_*_return``,            ``a_track_*_data``              A read returns the word its owners last wrote, also when
``p_*_data``                                               the bank is handed on in the cycle of the read
``p_raw``                  ``a_track_raw``                 No read issues while a write of another layer visit to its
                                                           column has not retired, counting a write that retires in
                                                           the same cycle
``p_credit``               ``a_track_credit``              Fewer than ``QFifoDepth`` operations are issued and not
                                                           popped when one issues
``p_open_layers``          ``a_track_open_layers``         At most two layers are issued and not fully popped
``p_stop_bound``           ``a_track_stop_bound``          The token is offered to ``nyl_out`` within the stop bound
                                                           of a stop verdict
``p_handover_drained``     ``a_track_handover_drained``    At the hand-over every read has retired and no operation
                                                           is left in the pipeline
``p_open_holds``           ``a_track_open_holds``          A started frame is not followed by its record or a new
                                                           token before its TLAST beat is taken
``p_one_last``             ``a_track_one_last``            No beat follows the TLAST beat until the next token
``p_frame_ends``           ``a_track_frame_ends``          A streamed frame ends within its beats plus five ready
                                                           cycles of its token
``p_beat_held``            ``a_stream_stable``             A beat shown while TREADY is low stays until taken
``p_pass_on_last``         ``a_user_on_last``              The pass flag is set only on the TLAST beat
``p_pass_success``         ``a_success_passed``            The record is SUCCESS exactly when the frame ended with the
                                                           pass flag set
=========================  ==============================  ============================================================

The job checker also compares the job queue's outstanding and untaken jobs
and the completion FIFO's records with the counts it keeps from the unit
ports (``a_track_jobs_counted``, ``a_track_records_counted``). The job proof
holds these relations among its induction invariants (``h_counts``,
``h_taken`` and ``h_cpl_counts``).

``p_model_fifo`` checks that the Q FIFO of the timing model holds at most
two layers and has no simulation form. The scheduler harness holds further
invariants (``h_*``) that make the induction go through. They relate the scoreboard, the own bits, the prefetch
queue and the walk counters to the timing model and are proven with the
properties. The stop-bound proof assumes all of them, together with the
other scheduler properties, so it is sound only with ``formal-sched_small``
passing at the same size. Its bound is ``MaxDegree`` + 14 cycles from the
stop verdict to the token offer (16 cycles at the proof's size). The same
proof at the size of ``formal-sched``, with depth 24 and an 18-cycle bound,
also passes but takes about 8 minutes, so it is not part of ``make formal``.
The simulation form applies ``MaxDeg`` + 14 cycles to every code.

6.3 Contracts and limits
------------------------

The assumptions of each harness are given in the table below. Each is
asserted in simulation by the checker of the unit on the other side.

=========  ===============================================================================
Proof      Assumption
=========  ===============================================================================
jobq       ``nyl_out`` offers a completion only for the head slot after its job was taken,
           with that job's tag
banks      A bank is claimed only when free, its token comes from ``nyl_ingest`` only while
           it loads, from the core only while it decodes, and it is released only from
           output
sched      Tokens are held until taken. The code has 1 to 4 layers of 1 to 4 entries, with
           columns inside the code. The timing model pops a finished layer one entry per
           cycle from the cycle after its last read stage, commits five cycles after a pop
           and reports the flip of a layer's last entry two cycles before its verdict. A
           parity error in copy A forces the next verdict to stop.
out        Tokens are held until taken, carry no CRC_FAIL, carry an error status when not
           loaded, and name a code of 1 to 3 information columns
=========  ===============================================================================

The following are not covered by the proofs:

* ``nyl_jobq`` completions are safety properties. A job completes only when
  ``nyl_out`` offers its record, so completion itself rests on the
  ``nyl_out`` and scheduler proofs and on simulation.
* The scheduler proof excludes parity errors in code table copy A and their
  void operations, which the ``parity`` test covers in simulation with the
  same checker assertions. The stop bound is proven for the timing model of
  ``nyl_cnu`` with degrees of at most 2, and is checked against the real
  unit in simulation.
* Columns outside the code, like copy A parity errors, make void
  operations, so the proof leaves them to simulation. The scheduler unit
  test puts one into random tables that repeat columns and checks every
  issue cycle against its model.
* The frame bound is proven for codes of up to 3 information columns and is
  checked in simulation for every code at the frame's beats plus five ready
  cycles.
* The simulation form of the bank data rule compares lane 0 and the
  posterior only. The proofs cover every lane and the frozen bit of the
  one-lane and 64-lane builds. The routing assertions of the checker are
  checked for every slice.
* Two banks can be loading at once, and the bank proof leaves the bank that
  ``nyl_ingest`` writes free. The rule that its writes go to the newer claim
  (``a_one_loading``) is asserted in simulation only.
* The job proof follows a record of the tracked tag only when no earlier
  record of that tag waits in the completion queue. A record pushed behind
  another of its tag is followed to ``CPL_HEAD0`` in simulation only, by
  ``a_track_record_at_head``, which ``tag_reuse`` exercises.

6.4 Running
-----------

``make formal`` runs every proof, and ``make formal-<proof>`` runs one (for
example ``make formal-sched``). Each proof runs in
``build/formal/<proof>`` and logs to ``build/formal/<proof>.log``. A proof
passes only when ``sby`` exits cleanly and reports PASS. ``make -j2 formal``
took 595 s of wall time on the shared machine, cover targets included, with
the scheduler proofs as they stood before repeated columns were admitted.
The whole target has not been timed since. The 64-lane bank proof is listed
first, so it starts at once and sets the wall time.

7. Mutants
==========

A mutant is a deliberate one-line fault in the RTL of a unit, used to show
that the unit's tests notice a wrong design. Mutants are applied only to a
copy of ``rtl/`` under ``build/mutants`` and never to the sources. The
decoder's 30 mutants are kept in ``dv/mutants/mutants.tsv``, which was
committed before the first mutant run, and ``make mutants`` runs all of them
in CI. The same table holds the 30 mutants of the tracking engine, whose
draw, tests and results are given in the Tracking Engine Verification,
section 6.

7.1 Draw
--------

The script ``dv/mutants/draw`` lists the candidate lines of the units
``nyl_jobq``, ``nyl_jobq_queue``, ``nyl_ingest``, ``nyl_ingest_walk``,
``nyl_sched``, ``nyl_term``, ``nyl_shift``, ``nyl_cnu``, ``nyl_cnu_read``,
``nyl_cnu_write``, ``nyl_edec`` and ``nyl_out``. Checker files, comments,
declarations, reset branches, generate conditions and lines that no operator
applies to are skipped. The list is shuffled once by ``shuf`` with the fixed
random source written in the script, and the first 15 control lines and the
first 15 datapath lines are taken. A line is control when the meaning word of
what it drives (the last word of the name or field, stage suffix removed) or
any word of the condition it tests names state, a handshake, a counter, an
enable or a flow decision, from the word list in the script. Every other
line is datapath.

Each line gets one fault, chosen by a second seeded ``shuf`` among the
operators of the table below that apply to it. The assignment operator of a
statement, cast widths and ranged part-selects are never changed.

================  ==============================================================
Operator          Fault
================  ==============================================================
``invert``        Negate an ``if`` condition, or remove a ``!``
``eq-ne``         Swap ``==`` and ``!=``
``lt-le``         Swap ``<`` and ``<=``, or ``>`` and ``>=``
``and-or``        Swap ``&&`` and ``||``, or binary ``&`` and ``|``
``plus-minus``    Swap binary ``+`` and ``-``
``const-1``       Move a numeric constant by one (down when up would overflow)
``drop-term``     Remove the last term of an AND or OR
``force-enable``  Replace an ``if`` condition by ``1'b1``
``swap-arms``     Swap the two arms of a ``?:``
================  ==============================================================

7.2 Table
---------

The columns of ``mutants.tsv`` are given in the table below. A row leaves
the table (state ``removed``, with the reason in its note) only when its old
text is gone from the file or the mutant does not build. A replacement is
drawn with ``dv/mutants/draw --add 1 --add-class <class> --round <n>``, which
shuffles again with a new round number and appends rows without touching
the others.

==========  ======================================================================
Column      Contents
==========  ======================================================================
id          ``M01`` and up, in draw order
file        Source file under ``rtl/``
line        Line number at the draw
class       ``control`` or ``datapath``
operator    Operator of section 6.1
test        Test that must catch the mutant, see below
old, new    Line text before and after, without indentation
state       ``active``, ``removed``, ``equivalent`` or ``waived``
note        Draw seed, or the reason for a removed, equivalent or waived row
==========  ======================================================================

A test is one of the following:

- ``top <config> <test> <seed>``, one top-level run of ``dv/tests/ci.list``
  built as ``dv/sim.mk`` builds it, from the copy.
- ``unit cnu <lanes>_<ed>``, one configuration of the check node unit
  testbench (``make -C dv/unit/cnu run-<lanes>_<ed>``, four seeds).
- ``unit sched``, the scheduler and termination testbench
  (``make -C dv/unit/sched test``, four seeds).
- ``unit sched_limit``, the directed scheduler test of section 6.4
  (``make -C dv/unit/sched_limit test``).
- ``trk <config> <test> <seed>``, one run of the tracking engine's testbench,
  for the engine's rows.

The fastest test that exercises the line was chosen for every row before
its first run. Two rows in ``nyl_cnu_read`` and ``nyl_cnu_write`` sit in
code that only the builds without early decision use, so they run the
``32_0`` configuration. The CRC length of the last output beat of ``M19``
is the same with and without the fault when Z is 32, so that row runs a
256-lane test, on the ``minimal`` build, which is the smaller of the two. A survivor keeps its row, its note records the test it
survived, and its test column names the new test written for it.

7.3 Running
-----------

``make mutants`` calls ``dv/mutants/run``. For every row it copies ``rtl/``
to ``build/mutants/<id>/rtl``, replaces the line holding the old text
nearest the recorded line number (so that edits elsewhere in the file do not
move it), builds the row's test against the copy in its own folder and runs
it. The mutants run in parallel, ``MUTANT_JOBS`` at a time (``nproc`` by
default), each build single-threaded. Mutant builds compile the C++ without
optimization, because a test runs for seconds while an optimized build takes
minutes, and they do not stop on lint warnings, because a fault that leaves
a signal unused is still a fault the test must catch. Lint itself is checked
by ``make lint`` on the sources. The builds leave out the coverage points,
as no data of a mutant is kept.

The C++ compiles go through ccache, which ``.ci/run`` installs when it is
missing, with the cache in ``build/mutants/ccache``. Each generated C++ file
is then compiled on its own (``--output-groups 0``), and the builds name the
RTL files relative to the copy, so the C++ of a mutant differs from that of
the unchanged copy only where the fault does. The unchanged copy of each
build is therefore built first, on all ``MUTANT_JOBS`` slots, and the
mutants of that build start once it is done and recompile only the files
their fault changes. Without ccache the script prints a note and compiles
every mutant in full, as one file per build.

A mutant is killed when its test fails: a ``TEST FAILED`` line or no
``TEST PASSED`` line at the end of a top-level run, a unit testbench that
does not print its pass line, an assertion, a ``$fatal`` or a cycle
watchdog. Every test is also run on an unchanged copy built the same way,
and must pass there. The target fails on any of the following:

- an active mutant that survives,
- a mutant that does not build, or whose old text is not found,
- a wall-clock time-out (``MUTANT_TIMEOUT``, 900 s per run),
- an unchanged copy that fails its test,
- an ``equivalent`` row whose eqy proof does not pass,
- more than two waived rows, or other than 15 control and 15 datapath
  mutants in the table, for either block.

The results are written to ``build/mutants/results.tsv`` and the log of
every run to ``build/mutants/<id>.log``.

7.4 Results
-----------

The results are given in the table below. Every test also passed on an
unchanged copy. M02, M07 and M14 left the table when the input path was
reworked for back-to-back frames and their lines were gone, and a second
draw added the control rows M31 to M33 in their place. Of the 30 rows in
force, 29 are killed by their test and one is waived, and none is proved
equivalent. The figures are from a run of ``make mutants`` with
``MUTANT_JOBS=3`` on a clean clone of the final sources (929 s).

=====  ====================  ========  ============  ===============================  ========
Id     File                  Class     Operator      Test                             Result
=====  ====================  ========  ============  ===============================  ========
M01    ``nyl_term``          control   const-1       unit sched                       killed
M02    ``nyl_ingest``        control   and-or        top reduced framing 35           removed
M03    ``nyl_sched``         control   drop-term     unit sched                       killed
M04    ``nyl_sched``         control   plus-minus    unit sched                       killed
M05    ``nyl_jobq``          control   invert        top reduced queues 36            killed
M06    ``nyl_jobq``          control   invert        top reduced queues 36            killed
M07    ``nyl_ingest_walk``   control   invert        top reduced reduced_smoke 31     removed
M08    ``nyl_sched``         control   force-enable  unit sched_limit                 killed
M09    ``nyl_sched``         control   drop-term     unit sched                       killed
M10    ``nyl_jobq_queue``    control   plus-minus    top reduced queues 36            killed
M11    ``nyl_jobq_queue``    control   and-or        top reduced framing 35           killed
M12    ``nyl_ingest_walk``   datapath  and-or        top reduced reduced_smoke 31     killed
M13    ``nyl_cnu``           control   and-or        unit cnu 32_1                    killed
M14    ``nyl_ingest``        control   and-or        top reduced framing 35           removed
M15    ``nyl_jobq``          control   drop-term     top reduced queues 36            killed
M16    ``nyl_sched``         control   invert        unit sched                       killed
M17    ``nyl_out``           datapath  swap-arms     top reduced abort 33             killed
M18    ``nyl_sched``         datapath  swap-arms     unit sched                       killed
M19    ``nyl_out``           datapath  plus-minus    top minimal framing 25           killed
M20    ``nyl_cnu_write``     datapath  const-1       unit cnu 32_0                    waived
M21    ``nyl_sched``         datapath  invert        unit sched                       killed
M22    ``nyl_edec``          datapath  drop-term     unit cnu 32_1                    killed
M23    ``nyl_jobq``          datapath  plus-minus    top reduced queues 36            killed
M24    ``nyl_cnu_read``      datapath  const-1       unit cnu 32_0                    killed
M25    ``nyl_cnu_write``     datapath  and-or        unit cnu 32_1                    killed
M26    ``nyl_sched``         datapath  swap-arms     unit sched                       killed
M27    ``nyl_cnu``           datapath  swap-arms     unit cnu 32_1                    killed
M28    ``nyl_out``           datapath  swap-arms     top reduced stop_positions 32    killed
M29    ``nyl_term``          datapath  plus-minus    unit sched                       killed
M30    ``nyl_jobq``          datapath  swap-arms     top reduced queues 36            killed
M31    ``nyl_sched``         control   eq-ne         unit sched                       killed
M32    ``nyl_cnu``           control   drop-term     unit cnu 32_1                    killed
M33    ``nyl_jobq``          control   invert        top reduced queues 36            killed
=====  ====================  ========  ============  ===============================  ========

Three mutants survived their first test. ``M08`` forces the saturation of
the scheduler's iteration count, which the jobs of the scheduler testbench
never reach, because they stop by iteration 4. The new test
``dv/unit/sched_limit`` drives one job of limit 255 through ``nyl_sched``,
with the code table and the check node timing played by the testbench. The
walk runs three visits past the last iteration before the limit verdict is
given, and every operation must keep the walk order and carry iteration
``min(visit, 255)``. Under the fault the 256th visit carries iteration 0,
and the test fails. ``M18`` moves the first read of a codeword one cycle
later. It was waived while the scheduler testbench saw no difference inside
its start bound, and is killed since that testbench feeds tables with
columns outside the code, where the delay changes whether a job meets an
abort or a table parity stop first. ``M20`` is waived with the reason in its
note: it sets a bit that the posterior banks of the builds concerned never
store. An eqy proof of ``M20`` was attempted and did not finish, so it is
not claimed.

7.5 Run time
------------

Most of a mutant's time is its build, and most of a build is the C++
compile (123 s of 140 s for a reduced build on one core). With the object
cache a mutant of the reduced build hit the cache for 259 of its 260 C++
files and took 24 s of CPU time to build instead of 132 s. Each unchanged
copy costs more than before, because its files are compiled one by one
(358 s of CPU time for the reduced build), but this is paid once per build,
not once per mutant. The figures were measured on a machine shared with a
layout run and other builds.

``M19`` runs on the ``minimal`` build, which has no macro models and neither
option, instead of the ``default`` build, and so does its unchanged copy.
Every other top-level row already ran on the ``reduced`` build.
