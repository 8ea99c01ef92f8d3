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

The top-level testbench ``nyl_tb`` instantiates ``nyl_top`` and reaches it
only through the ports of the interface specification, section 2. Expected
results come from the bit-exact reference model ``nyl_model_pkg``, which holds
the decoder of the algorithm specification, the encoder and the NAND page
model. Neither the model nor the testbench reads the design. The testbench is
written in plain SystemVerilog classes on virtual interfaces and is built with
Verilator, with assertions on and from random initial state.

The files of the testbench are given in the table below. They sit in
``dv/tb``.

============================  ===============================================================
File                          Contents
============================  ===============================================================
``nyl_tb.sv``                 Top module, clock, reset window checks, stream assertions,
                              cover points, watchdog, fault hooks
``nyl_tb_if.sv``              APB, stream and reset interfaces
``nyl_tb_pkg.sv``             APB master, stream source and sink, scoreboard, completion
                              poller, test environment
``nyl_tb_tests_decode.svh``   Decode, acceptance, throughput and fail-fast tests
``nyl_tb_tests_control.svh``  Framing, abort and queue tests
``nyl_tb_tests_reset.svh``    Reset in mid-traffic
``nyl_tb_tests_faults.svh``   Parity fault injection
``nyl_tb.f``                  File list of the testbench and the model
``nyl_tb.vlt``                Lint waivers for testbench and model sources
============================  ===============================================================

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
                       or high for an exact number of beats. It records each frame, the beat
                       shown in every cycle and the cycle of each TLAST.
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

=========  =====  ==============  ==========  ====================================
Config     Lanes  Early decision  Soft input  Codes
=========  =====  ==============  ==========  ====================================
default    256    built           built       ``default``, ``hazard``
minimal    256    removed         removed     ``default``, ``hazard``
reduced    32     built           built       ``small``, ``small_hazard``
=========  =====  ==============  ==========  ====================================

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
Held beat              An output beat shown while TREADY is low stays unchanged until taken.
Reset window           While ``rst_n`` is low and up to the second rising edge after it
                       rises, ``s_axis_tready``, ``m_axis_tvalid`` and ``irq`` are low and
                       ``pready`` is low in an access phase.
Interrupt              ``irq`` equals the OR of ``IRQ_STATUS & IRQ_ENABLE`` whenever two reads
                       of ``IRQ_STATUS`` agree, at the checkpoints of a test and at its end.
Sticky errors          ``ERR_STATUS`` holds exactly the bits a test expects at each checkpoint
                       and at the end.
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
     - default, minimal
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
       slot use (``PERF_USEFUL`` over ``PERF_BUSY``) as ``METRIC`` lines. A
       miss of the 2,300-cycle or 85% target is reported and does not fail
       the test. ``PERF_USEFUL``, ``PERF_POST_WR``, ``PERF_SIGN_WR``,
       ``PERF_MAG_WR`` and ``PERF_JOBS`` must equal the model's counts.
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
     - default
   * - ``soft``
     - 30 pages read hard with limit 10, then sensed again with two or three
       planes, soft levels at three spacings and an LLR table from the NAND
       model, compared with the model.
     - Use case 3 (RTL against model)
     - default, reduced
   * - ``fail_fast``
     - One job at a time running to LIMIT at limits 1, 3, 6 and 9, then to
       STALL at windows 1 to 4. The completion must be visible within the
       code's iteration length times (iterations + 1) plus 300 cycles of the
       last input beat, the extra iteration covering the initial syndrome
       walk.
     - Use case 5; design review case 9
     - default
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
       queue, abort-all across DECODING, LOADING and QUEUED, abort with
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
       then an APB read and an input beat in the first cycle after
       ``rst_n`` rises. Queues are empty, codes invalid, fences and
       registers cleared, the held beat is not taken until a job waits, and
       the block decodes again after the code is reloaded.
     - Reset requirements; interface specification, section 3
     - default, reduced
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

3.1 Fault hooks
---------------

Every memory wrapper has the simulation function ``fault_flip(addr,
bit_index)``, described in the microarchitecture specification, section 2.
The test queues flips in ``fault_requests`` of ``nyl_tb_pkg``, and ``nyl_tb``
applies them on the falling clock edge, so no read or write of the same cycle
races a flip. Every flipped bit is a data bit. It lies below eight times the
lane count in the posterior banks, below the lane count in the other lane
memories and below bit 16 in the code tables. The instances reached from
``nyl_tb`` are given in the table below.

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

4. Cover points
===============

The cover properties of ``nyl_tb`` are given in the table below. They are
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
``output_back_to_back_c``    A frame starts in the cycle after the previous TLAST
``apb_error_c``              Transfer completed with ``pslverr``
``apb_wait_c``               Access phase with ``pready`` low
``irq_rise_c``               ``irq`` rises
===========================  =========================================================

Each test also prints ``COVER`` lines with the number of completions of each
status and of early-closed frames. The scenarios of section 3 are reached by
construction, because each test waits for the state it needs (a beat shown,
a frame held, a queue full) and fails on the watchdog when it is not reached.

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
======================  ============================================================

The long list repeats the acceptance, soft-input and early-decision tests on
more seeds, so it decodes over 1,000 hard codewords and 200 soft pages.
Measured figures are reported in the README.

6. Mutants
==========

A mutant is a deliberate one-line fault in the RTL of a unit, used to show
that the unit's tests notice a wrong design. Mutants are applied only to a
copy of ``rtl/`` under ``build/mutants`` and never to the sources. The
30 mutants are kept in ``dv/mutants/mutants.tsv``, which was committed before
the first mutant run, and ``make mutants`` runs all of them in CI.

6.1 Draw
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

6.2 Table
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

The fastest test that exercises the line was chosen for every row before
its first run. Two rows in ``nyl_cnu_read`` and ``nyl_cnu_write`` sit in
code that only the builds without early decision use, so they run the
``32_0`` configuration. The CRC length of the last output beat of ``M19``
is the same with and without the fault when Z is 32, so that row runs a
``default`` test. A survivor keeps its row, its note records the test it
survived, and its test column names the new test written for it.

6.3 Running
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
by ``make lint`` on the sources.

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
  mutants in the table.

The results are written to ``build/mutants/results.tsv`` and the log of
every run to ``build/mutants/<id>.log``.

6.4 Results
-----------

The results of the 30 mutants are given in the table below. Every test
also passed on an unchanged copy. Of the 30, 28 are killed by their test
and two are waived, and none is proved equivalent.

=====  ====================  ========  ============  ===============================  ========
Id     File                  Class     Operator      Test                             Result
=====  ====================  ========  ============  ===============================  ========
M01    ``nyl_term``          control   const-1       unit sched                       killed
M02    ``nyl_ingest``        control   and-or        top reduced framing 35           killed
M03    ``nyl_sched``         control   drop-term     unit sched                       killed
M04    ``nyl_sched``         control   plus-minus    unit sched                       killed
M05    ``nyl_jobq``          control   invert        top reduced queues 36            killed
M06    ``nyl_jobq``          control   invert        top reduced queues 36            killed
M07    ``nyl_ingest_walk``   control   invert        top reduced reduced_smoke 31     killed
M08    ``nyl_sched``         control   force-enable  unit sched_limit                 killed
M09    ``nyl_sched``         control   drop-term     unit sched                       killed
M10    ``nyl_jobq_queue``    control   plus-minus    top reduced queues 36            killed
M11    ``nyl_jobq_queue``    control   and-or        top reduced framing 35           killed
M12    ``nyl_ingest_walk``   datapath  and-or        top reduced reduced_smoke 31     killed
M13    ``nyl_cnu``           control   and-or        unit cnu 32_1                    killed
M14    ``nyl_ingest``        control   and-or        top reduced framing 35           killed
M15    ``nyl_jobq``          control   drop-term     top reduced queues 36            killed
M16    ``nyl_sched``         control   invert        unit sched                       killed
M17    ``nyl_out``           datapath  swap-arms     top reduced abort 33             killed
M18    ``nyl_sched``         datapath  swap-arms     unit sched                       waived
M19    ``nyl_out``           datapath  plus-minus    top default framing 11           killed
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
=====  ====================  ========  ============  ===============================  ========

Three mutants survived their first test. ``M08`` forces the saturation of
the scheduler's iteration count, which the jobs of the scheduler testbench
never reach, because they stop by iteration 4. The new test
``dv/unit/sched_limit`` drives one job of limit 255 through ``nyl_sched``,
with the code table and the check node timing played by the testbench. The
walk runs three visits past the last iteration before the limit verdict is
given, and every operation must keep the walk order and carry iteration
``min(visit, 255)``. Under the fault the 256th visit carries iteration 0,
and the test fails. ``M18`` and ``M20`` are waived with the reasons in their
notes: ``M18`` moves the first read of a codeword one cycle later and
changes nothing else, and ``M20`` sets a bit that the posterior banks of
the builds concerned never store. An eqy proof of ``M20`` was attempted
and did not finish, so it is not claimed.

6.5 Run time
------------

CI must finish ``make mutants`` in about ten minutes on eight cores. One run
with ``MUTANT_JOBS=8`` was measured on a machine shared with other work (load
average about 40 on 8 cores, so no core was free). It took 33 minutes 14
seconds of wall time and 3,833 CPU seconds, about 8 minutes of CPU per core
on eight cores. In that run the unchanged copy of the ``default`` build hit
the 900-second limit in ``framing`` after its build, so the run failed,
while all 30 mutants gave the results of section 6.4. The ten-minute figure
on an unloaded machine has not been measured.

