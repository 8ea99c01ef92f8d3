# Nylon-LDPC

Nylon-LDPC is a layered offset min-sum LDPC decoder for quasi-cyclic codes
with 256-bit circulants, written in SystemVerilog for the read path of an
SSD controller. Firmware submits jobs over APB4, the channel controller
streams sense planes in on a 256-bit AXI4-Stream port, and the decoder
streams the corrected information bits out on a second one, with a
completion record per job in an in-order completion queue.

```
             APB4                        s_axis (sense planes, TID = tag)
               |                                  |
        +------v------+   job    +----------------v---+
        |  nyl_jobq   |--------->|    nyl_ingest      |  LLR map, initial
        | regs, queues|          |                    |  syndrome
        +--+-------^--+          +---------+----------+
   code    |       | completion            | token (bank A / B)
   tables  |       |             +---------v----------+
     +-----v-----+ |             |      nyl_core      |
     | code table| |             | nyl_sched nyl_cnu  |<--> posterior banks
     |  A and B  | |             | nyl_shift nyl_term |     sign, magnitude,
     +-----------+ |             +---------+----------+     Q FIFO
                   |                       | token
                   |             +---------v----------+
                   +-------------|      nyl_out       |  CRC-32, pass flag
                                 +---------+----------+
                                           |
                                 m_axis (information bits)     irq
```

## Features

- Codes of up to 20 block rows, 152 block columns and 40 nonzeros per row,
  four codes held at once and loaded at run time. A default code (16 x 144,
  rate 8/9) and a lower-rate code for worn blocks (20 x 148) are supplied.
- 16-entry job queue with tags, in-order 16-entry completion queue, abort by
  tag or of all jobs, tag fences against stale frames.
- Frames matched to jobs by tag, with framing errors reported per job.
  Back-to-back frames load at full rate with no idle cycle.
- Hard input and two- or three-plane soft input through an 8-entry LLR
  table per job.
- Double-buffered posterior banks, so the next codeword loads while the
  current one decodes. A codeword that is clean on arrival skips the core.
- One circulant per cycle, with the read pass of a layer overlapped with the
  write pass of the previous one and a per-column scoreboard.
- Early decision with per-iteration thresholds, release on a failed check
  and write gating of posteriors and check messages.
- Convergence from the hard decisions (a full window of clean layers),
  iteration limit, stall detection and CRC-32 check. The pass flag is set
  only when the syndrome is zero and the CRC matches.
- Parity on every memory word, with the failing memory in the completion
  record. The code table is cleared after reset, so an entry that firmware
  never wrote ends its job with a table error. Memories sit behind wrappers that map them to the ASAP7 register
  file and SRAM macros, and simulation runs the same macro tiles.

## Status

Every feature above is built and tested at the top level, full-size synthesis
meets the 2,604 ps clock under the current constraints, and each of the eight
layout units passes `make pnr-U` under them. `make pnr` has not been run as
one run, and no run assembles the routed units (see the known issues). The
block is not yet released, and the `ID` register keeps its pre-release value
0x4E594C01. The read-threshold tracking engine is built and tested at its own
top level, with its model, proofs, coverage, synthesis, mutants and gate-level
runs. Its test list holds one known failure, `long_after_cut` in both
configurations, and its layout misses setup at the slow corner (see the known
issues).

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, registers, streams, job rules, status codes |
| `doc/algorithm.rst` | The fixed-point algorithm the reference model follows, and the NAND page model |
| `doc/microarchitecture.rst` | Units, memories, pipeline and internal interfaces |
| `doc/design_review.rst` | Faults found in the plan and in later changes, with their fixes |
| `doc/verification.rst` | Testbench, test plan, coverage, formal proofs and mutants |
| `doc/implementation.rst` | Synthesis, layout and gate-level flow on ASAP7 |
| `sw/nyl_regs.h` | Register header for firmware |
| `doc/trk_interface.rst` | Tracking engine ports, registers, job and record formats, ordering, reset |
| `doc/trk_algorithm.rst` | Tracking engine fixed-point estimator and context update |
| `doc/trk_microarchitecture.rst` | Tracking engine units, memories and internal signals |
| `doc/trk_verification.rst` | Tracking engine model, testbench, test plan, coverage and proofs |
| `sw/nyl_trk_regs.h` | Tracking engine register header for firmware |

## Running the checks

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make test`, `make coverage` and `make mutants` in turn, prints
the time of each step and closes with the count of steps passed. On four
cores or more `make formal` starts first, on half the cores, and runs beside
all of them, because its solver runs need little memory. With fewer cores it
runs after `make test`. The four full-size elaborations run at once, each
with a peak of 3.0 GB. Every test runs once per CI run. The top-level,
unit and tracking engine test builds carry the coverage points as well as their assertions, so
`make test` leaves the coverage data and `make coverage` merges and checks it
without running anything again. In `make test` the three top-level builds
start first. Verilator only writes their C++, which make compiles in its own
job slots, and each top-level run takes a job slot as well, so the runs start
as soon as the builds are done and share the cores with the unit and engine
tests. Only the per-cycle code of the decoder's builds is optimized (`-O2`),
and the engine's builds are not optimized (`TRK_OPT`), because its tests are
short and its test tasks compile into one very large function. The
builds of one CI run share an object cache in `build/ccache`, and `make
mutants` builds with the flags of the test builds through it, so the
unchanged copy of each testbench compiles nothing and a mutant recompiles
only the C++ that its fault changes. CI must finish within 30 minutes on
eight cores and within 100 minutes on two.

`.ci/run` passed on a clean clone of commit `1280d7d` with an empty HOME
on eight cores, with no other work on the machine, in 16 min 43 s of wall
time and 7,597 s of CPU time: `make lint` 11 s, `make elab` 74 s, `make
test` 545 s (119 top-level runs of the decoder with no failure, and 84 of
the tracking engine with no failure but the two runs of `long_after_cut`,
which are listed as known) with `make formal` beside it (351 s), `make
coverage` 3 s and `make mutants` 365 s (59 killed, M20 waived). Later
commits change only this README.

On the same commit, held to two cores (`taskset -c 0,1`) on a clean clone
with an empty HOME and no other work on the machine, it passed in 49 min
26 s of wall time and 5,910 s of CPU time: `make lint` 19 s, `make elab`
108 s, `make test` 1,647 s (the same runs and known failures), `make
formal` 202 s after it, `make coverage` 2 s and `make mutants` 988 s (59
killed, M20 waived).

The make targets are listed in the table below.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, and on the macro variant of the memory wrappers in the default and reduced builds, and the same on the tracking engine, whose slang run also reads its bound checkers (`make lint-trk`) |
| `make elab` | Yosys elaboration with latch, loop and driver checks, of every shipped build and of the tracking engine (`make elab-trk`) |
| `make test` | Code table checks, model self-check, the layout report check's cases (`make test-flow-check`), unit tests of `nyl_cnu` and `nyl_sched`, and the top-level tests of `dv/tests/ci.list`, on builds that also record coverage, and the tracking engine's model self-check and the tests of `dv/trk/tests/trk.list` (`make test-trk`), also on builds that record coverage |
| `make formal` | SymbiYosys proofs of job order, bank ownership, scheduler hazards and output framing, with cover runs, and the tracking engine's proofs (`make formal-trk`) |
| `make coverage` | Line, branch and cover-point coverage over the CI tests, with the exclusions of `dv/coverage/exclusions`, from the data of the last `make test` (running only what is missing or stale), reported for the decoder over `rtl/nyl.f` and for the tracking engine over `rtl/nyl_trk.f` (`make coverage-trk`) |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.tsv`, 30 in the decoder and 30 in the tracking engine, each on a copy of the RTL against its test (`make mutants-trk` runs the engine's alone) |
| `make test-long` | The longer top-level list `dv/tests/long.list` (more seeds and codewords), outside CI |
| `make sim-run TEST=<name> SEED=<n> [CFG=<build>]` | One top-level test |
| `make fer` | Soft-read frame error rates of the fixed-point model and a floating-point sum-product decoder, outside CI |
| `make soft-accept` | 200 three-plane codewords through the RTL against the model, outside CI |
| `make ed-measure`, `make ed-fer` | Early-decision write cut and frame error rates on the reference model, outside CI |
| `make synth` | Full-size synthesis and static timing with the OpenROAD flow on ASAP7, outside CI |
| `make pnr` | Layout of every unit in turn from one config and SDC, outside CI |
| `make gls` | The reduced build's synthesized netlist in Icarus from an unknown state (reset, registers and one decode) and under the 24 top-level runs of `dv/gls/gls.list` in Verilator, outside CI |

The shipped builds are `default` (Z = 256 with early decision and soft
input), `no_ed`, `no_soft`, `minimal` (both options removed) and `reduced`
(Z = 32). Lint and elaboration cover all five. The top-level tests run the
`default`, `minimal` and `reduced` builds. The default and reduced builds
simulate the memory macro tiles with the models in `dv/macros`, and the
minimal build the flop arrays.

## Measured results

The decode figures below were measured on the default code (16 x 144 block
columns, Z = 256, 544 circulants) with hard input, LLR table entries of +16
and -16 and offset 1, unless the row says otherwise. Each names the make
target that measured it.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Cycles per codeword at the three-iteration point (raw BER 0.000914, model mean 2.96 iterations), input at full rate, output always ready | 1,554 | at most 2,300 | `make sim-run TEST=throughput SEED=1` |
| Circulant-slot use, same run (`PERF_USEFUL` / `PERF_BUSY`) | 88.2 % | at least 85 % | `make sim-run TEST=throughput SEED=1` |
| Input cycles lost between back-to-back frames, same run | 0 | 0 | `make sim-run TEST=throughput SEED=1` |
| Steady-state iteration length of the default code (lower-rate code) | 584 cycles (604 cycles) | | `make code-check` |
| Fail-fast, LIMIT and STALL jobs at limits 1 to 20 on every code, one at a time with the output always ready, worst share of the bound L x T + 300 cycles from the core taking the codeword to the record read at `CPL_HEAD0`. L is the limit (LIMIT) or the iterations run (STALL). T is the code's steady-state iteration length, which its table fixes through the issue rules of the microarchitecture specification, sections 4.1 and 4.2, and which the timing model in `dv/tools/nyl_codegen.py` (`timing`) computes from any table | 0.994 | at most 1 | `make sim-run TEST=fail_fast SEED=13` |
| Combined posterior and check-message write cut with early decision, thresholds 56, 80, 112, 127 (posterior 53.1 %, sign 17.0 %, magnitude 0 %) | 34.5 % | at least 30 % | `make ed-measure` |
| Frame error rate with early decision over without, raw BER 0.000874 and limit 3 (4,000 codewords) | 0.99 | at most 1.2 | `make ed-fer` |
| Frame error rate with early decision over without, raw BER 0.0075 and limit 20 (3,000 codewords) | 1.05 | at most 1.2 | `make ed-fer` |
| Three-plane soft read, SNR at a frame error rate of 10^-2 (2,000 codewords a point, limit 20): fixed-point model 6.273 dB, floating-point sum-product 6.207 dB | 0.066 dB gap | at most 0.25 dB | `make fer` |
| RTL against the model on three-plane codewords at the model's 10^-2 point (outputs, iterations, unsatisfied checks, status) | 200 of 200 | 200 of 200 | `make soft-accept` |
| RTL line and branch coverage of the decoder over the CI tests, checkers excluded | 99.6 % of lines (547/549), 99.1 % of branches (911/919) | at least 90 % each | `make coverage` |
| Test plan cover points hit, testbench and checkers | 84 of 84 (69 and 15) | all | `make coverage` |
| RTL line and branch coverage of the tracking engine over the tests of `make test-trk`, checkers excluded, commit `1280d7d` | 99.7 % of lines (319/320), 99.6 % of branches (447/449), 38 of 38 cover points of its testbench and checkers | at least 90 % each, every cover point | `make coverage` (`make coverage-trk`) |
| Formal proofs (job order, bank ownership, scheduler hazards and stop bound, output framing) | 11 of 11 targets pass (6 k-induction proofs, one PDR proof, 4 cover runs) | all proven | `make formal` |
| Mutants killed | 29 killed, 1 waived (M20) | all but at most two waived | `make mutants` |

The rows of `make sim-run`, `make coverage`, `make formal` and `make mutants`
give the figures of the CI run on commit `1280d7d`, which runs the same
tests and seeds. The early-decision and frame-error figures come from the
reference model. The RTL matches the model bit for bit, including the three
write counters, in the `early_decision` and `throughput` tests of `make test`.

The implementation figures below are at one clock of 2,604 ps. Synthesis is
timed on the netlist before placement. Each synthesis and layout row names
the constraints it was measured under (see the known issues). The layout runs
take one unit each, because the reduced top (about 94,000 cells) is over the
40,000 cells that one run may take. The implementation specification (Nylon-LDPC
Implementation on ASAP7) gives the details.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Full-size synthesis (default build) on `9142e0f`, current constraints: cells, area | 526,802 cells, 178,673.9 um2 (63,737.9 um2 of cells, 114,935.9 um2 of macros: 315 fakeregfile_128x64, 17 fakeram7_64x256), 1,967 s of flow time of which 1,022 s stopped beside a CI run, 3.06 GiB peak | | `make synth` |
| Worst setup slack at the slow and fast corners, full size, on `9142e0f`, current constraints | +341.8 ps WC (`paddr`, arriving at 0.50 P, to a job queue slot descriptor), +845.8 ps BC; +862.6 ps WC on the same decoder sources under the earlier constraints (`471a5f6`); -22,906.9 ps WC before the code table write stage | at least 0 | `make synth` |
| `nyl_code_table` alone at full size, ports budgeted as for units, earlier constraints: worst setup slack at the slow corner, largest fanout of a net to macro pins (constant tie nets aside) | +1,151.2 ps and 26 pins (-38,342.1 ps and 442 pins before the write stage) | at least 0 | `make synth-nyl_code_table` |
| Worst setup slack at the slow corner, earlier constraints, run with the sliced posterior banks and one code table entry per row | +265.5 ps | at least 0 | `make synth` |
| Worst setup slack at the slow corner inside the block, full size, earlier constraints, run with the column counts | +903.1 ps (check node operation to magnitude memory address); +175.6 ps before the pop was registered | at least 0 | `make synth` |
| Worst hold slack at the fast corner before the clock tree, full size, on `9142e0f`, current constraints | -1.9 ps (flop to Q FIFO macro write data), reported but not judged before the clock tree | none after synthesis, at least 0 after routing | `make synth` |
| Layout of `nyl_term` (Z = 32), current constraints, commit `2cf56a1`: cells, area, setup WC and BC, hold WC and BC, reset assertion to the block outputs at WC, unrouted nets, DRC | 1,538 cells, 195.9 um2, +88.4, +186.7, +81.6, +18.9 ps, no block output, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_term` |
| Layout of `nyl_out` (Z = 32), same | 3,223 cells, 425.8 um2, +60.8, +299.1, +44.3, +26.8 ps, +60.8 ps, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_out` |
| Layout of `nyl_ingest` (Z = 32), same | 11,004 cells, 1,215.4 um2, +49.9, +176.6, +61.6, +27.5 ps, +49.9 ps, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_ingest` |
| Layout of `nyl_jobq` (full size), same | 27,268 cells, 3,541.4 um2, +47.0, +274.2, +79.9, +15.5 ps, +65.8 ps, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_jobq` |
| Layout of `nyl_code_table`, same | 5,419 cells (26 fakeregfile_128x64), 7,768.6 um2, +235.2, +638.8, +80.6, +8.0 ps, no block output, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_code_table` |
| Layout of `nyl_sched`, same | 16,556 cells, 2,086.6 um2, +351.9, +579.1, +78.8, +24.8 ps, no block output, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_sched` |
| `nyl_sched` alone at full size after the column counts, earlier constraints: worst setup slack at the slow corner, cells | +598.7 ps, 13,816 cells | at least 0 | `make synth-nyl_sched` |
| Layout of `nyl_banks` (Z = 32), same, resumed from detailed routing on `6d61e4a`, which differs only in a checker | 9,792 cells (20 fakeregfile_128x64), 6,580.5 um2, +104.4, +405.2, +56.7, +4.7 ps, no block output, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_banks` |
| Layout of `nyl_cnu` (Z = 16), current constraints, commit `cb70e1c`, which adds its wider macro channel | 27,674 cells (2 fakeram7_64x256, 11 fakeregfile_128x64), 9,686.6 um2, +181.0, +511.7, +63.5, +12.7 ps, no block output, 0, 0 | no negative slack, 0, 0 | `make pnr-nyl_cnu` |
| Reduced build netlist (102,443 cells) in Icarus, every flop and memory word unknown at the start: reset, register reads, a bad access, the code table clearing and one hard-read job, every control output known from the end of reset | passes | passes | `make gls` (`gls-reset`, `gls-x-decode`) |
| Same netlist under the top-level testbench in Verilator, the 24 reduced CI runs that read no probe and inject no fault, each with its CI seed, with port checks against the reference model | 24 of 24 pass (725 jobs in 473,024 cycles) | all pass | `make gls` (`gls-decode`) |

## Read-threshold tracking engine

The read-threshold tracking engine (`nyl_trk_top`) is a companion block,
usable without the decoder. It keeps 256 tracking contexts, each the tracked
read offset of one read level of a group of pages. For every decoded page
that firmware submits, it counts the cells that each read level put on the
wrong side, estimates the optimal read level from the error rates on both
sides and moves the context's offset toward it. The channel controller
fetches a tracked offset through the lookup port before each read. It shares
only the memory wrappers, the reset synchronizer, the popcount and the plane
encoding with the decoder, and has its own file list (`rtl/nyl_trk.f`),
registers, header and tests.

```
     APB4                       s_axis (decoded bits and planes, TID = tag)
       |                                  |
+------v-------+   offer   +--------------v--+
| nyl_trk_regs |---------->|  nyl_trk_hist   |  frame matching, per-level
| queues, irq  |           |                 |  counts
+--^-------+---+           +--------+--------+
   | record|  context               | page with its job fields
   |       |  commands     +--------v--------+
   +-------|---------------|   nyl_trk_est   |  logs, inverse Q, common-slope
           |               |                 |  fit, update, record
           |               +--------+--------+
           |                        | read, write, hold
           |               +--------v--------+
           +-------------->|   nyl_trk_ctx   |<---- lookup port
                           | 256 x 63 + par  |
                           +-----------------+
```

- Hard, two-plane and three-plane pages of 1 to 152 block columns, one input
  beat per cycle.
- Page estimates from a common-slope least-squares fit over every used side
  of a soft page, from the context's sigma on a hard page, and one maximum
  step beyond the outer level on a one-sided page. Clean and skewed pages
  make no update.
- 8-entry job queue with tags and an in-order 8-entry completion queue, abort
  of all jobs with a cut-off at the context write, refusals with sticky bits.
- Context table in the one-read one-write wrapper with parity on two
  register-file macros, valid flags cleared by reset, APB context writes held
  while the estimator owns the context.
- Lookups accepted every cycle, answered exactly 3 cycles later, stalled only
  by the estimator's and APB's reads of the table.

The engine's documents are `doc/trk_interface.rst` (ports, registers, job
and record formats, ordering, reset), `doc/trk_algorithm.rst` (the
fixed-point algorithm), `doc/trk_microarchitecture.rst` (units and their
signals) and `doc/trk_verification.rst` (model, testbench, test plan,
coverage and proofs). Firmware uses `sw/nyl_trk_regs.h`. Its lint,
elaboration, tests, coverage and proofs run in `make lint`, `make elab`,
`make test`, `make coverage` and `make formal`, and `make lint-trk`, `make
elab-trk`, `make test-trk`, `make coverage-trk` and `make formal-trk` run
them alone.

The engine's figures are given in the table below. The tracking figures come
from the bit-exact model with the page model of its testbench, drift added
and sigma mapped to 16 DAC steps. The RTL matches the model on every
record and context write of `make test-trk`, which also runs a sample of the
measurement's own pages through the engine (`measure_pages`).

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Hard-read tracking after 12 pages, contexts within 0.1 sigma (200 contexts) | 99.0 % | at least 95 % | `make trk-measure` |
| Hard-read tracking, raw error rate at the tracked level over that at the optimum | 1.006 | at most 1.1 | `make trk-measure` |
| Three-plane tracking after 4 pages, contexts within 0.1 sigma | 99.5 % | at least 95 % | `make trk-measure` |
| Three-plane tracking, error rate ratio | 1.011 | at most 1.1 | `make trk-measure` |
| Pages of all ones and all zeros at the optimum, hard and three-plane reads, contexts within 0.1 sigma on all 12 pages | 100 % | 100 % | `make trk-measure` |
| Pages of 90 % ones at the optimum, three-plane reads | 100 % | 100 % | `make trk-measure` |
| Pages of 90 % ones at the optimum, hard reads | 80 % (worst 0.165 sigma) | 100 % | `make trk-measure` |
| Input cycles lost between back-to-back frames of 16 columns or more, for every mix of plane counts from an idle engine, and in runs that follow one to five complete shorter frames, at the start of the run and after each of its frames (worst of seeds 74, 75 and 201 to 216 of `throughput_short` and seeds 76 and 77 of `long_after_short`) | 0 | at most 2 | `make test-trk` (`throughput_mix`, `throughput`, `long_after_short` and `throughput_short`), and `make sim-run-trk TRK_CFG=default TEST=throughput_short SEED=n` for seeds 201 to 216 |
| Input cycles lost between the complete frames of 16 columns or more of a run that follows shorter frames and a frame of a long job cut short (worst of seeds 86 and 87 of `long_after_cut`, and 20 more seeds of each configuration) | 11 (fails, see the known issues) | at most 2 | `make test-trk` (`long_after_cut`, listed as known) |
| Cycles with `s_axis_tready` low before a frame of fewer than 16 columns, worst of seeds 74, 75 and 201 to 216 of `throughput_short` | 44, with one three-plane job ahead | None set by the requirements. The interface specification, section 5.3, bounds it at the estimator's cycles per job ahead and one cycle more | `make sim-run-trk TRK_CFG=default TEST=throughput_short SEED=n` for each seed (`make test-trk` runs seeds 74 and 75) |
| Record latency from the frame's TLAST beat, with room in the completion queue, `CPL_HEAD0` read every 4 cycles | at most 50 cycles | at most 100 | `make test-trk` (`latency`) |
| Lookup latency, every lookup checked | 3 cycles | at most 3, fixed | `make test-trk` |
| Formal proofs (job order, context atomicity against APB writes, lookup wait and latency) | 3 of 3 proofs and 3 cover runs pass | all proven | `make formal-trk` |
| Mutants killed (30 drawn over the engine's units) | 30 killed (3 of them by tests added for them), 0 waived, 0 equivalent | all but at most two waived | `make mutants MUTANT_JOBS=4` at commit `a5f1337` (1,258 s of wall time and 4,250 s of CPU time for both blocks) |
| Engine share of `make mutants` with 8 jobs, from an empty object cache, beside a layout (commit `4f249ce`) | 402 s of wall time, 873 s of CPU time, 30 of 30 killed | | `make mutants-trk MUTANT_JOBS=8` |
| Synthesis at 2,604 ps under the current constraints, worst setup slack WC and BC (commit `db0a4aa`) | +153.4 ps (`paddr` to a job queue entry), +754.9 ps | at least 0 | `make synth-trk` |
| Cells after synthesis (commit `db0a4aa`) | 39,565 in the cell check (39,563 in the timing summary) | under 40,000 | `make synth-trk` |
| Layout of the whole engine, commit `7dd37eb`, current constraints: cells, area, setup WC and BC, hold WC and BC, reset assertion to the outputs at WC, unrouted nets, DRC | 41,901 cells (2 fakeregfile_128x64), 6,144.8 um2, -94.9, +497.1, +63.2, +21.1 ps, +88.0 ps, 0, 0 | no negative slack, 0, 0 | `make pnr-trk` (fails) |
| Netlist in Icarus from unknown values (reset, registers, a context and one hard-read job), and under the engine's testbench in Verilator, the 40 runs of `dv/trk/gls/gls.list` with port checks against the model (commit `52ec1d8`, netlist of `db0a4aa`) | Icarus passes, 40 of 40 pass (7,022 records, 374,029 lookups, 775,268 cycles) | all pass | `make gls-trk` |

## Known issues

Each line below is a missed target, a feature not yet built, a test that
fails, or a weakness found in review, with its reason.

| Item | Reason |
| --- | --- |
| Hold before the clock tree | `make synth` passes at full size. Its -1.9 ps hold at the Q FIFO write-data pins comes before the clock tree, where only the flow's hold repair can fix it, so the check reports hold after synthesis without judging it. Hold is judged on routed designs only. |
| `make pnr` not run in one go | Each of the eight layout units passes `make pnr-U` under the current constraints (Nylon-LDPC Implementation on ASAP7, section 4): `nyl_term`, `nyl_out`, `nyl_ingest`, `nyl_jobq`, `nyl_code_table` and `nyl_sched` on commit `2cf56a1`, `nyl_banks` on the same sources, resumed from detailed routing on `6d61e4a`, and `nyl_cnu` (Z = 16) on `cb70e1c`, which adds its wider macro channel. `make pnr`, which lays out every unit in one run, has not been run. |
| Gate-level runs cover the port-level tests only | `make gls` runs 24 of the 48 reduced runs of the CI list on the reduced netlist in Verilator, every one that reads no hand-over probe and injects no fault, with checks at the ports only, and one decode in Icarus. The other 24 cannot run on a netlist, because 17 read the probes and 7 inject faults. The runs are zero-delay, routed netlists are not simulated, and the default and minimal builds are not simulated at gate level. Every run passes. The steps of `make gls` took 114 minutes in all on the loaded machine, and the whole target has not been timed on a quiet one, and the Icarus decode runs now wait out the code table clearing, so it is expected to exceed 20 minutes there. |
| Fail-fast margin is thin | The worst job over every code used 0.994 of its bound in the default and minimal builds. The bound runs from the core taking the codeword, which the ports do not show. When every job ahead of it has pushed its record by the time the TLAST beat of its frame is accepted, the core takes the codeword E + 14 cycles after that beat, where E is the number of entries in the code's table, and one cycle later for each column of another frame written meanwhile. With no other frame loading, the bound is then L x T + E + 314 cycles from the TLAST beat. A job whose frame ends while the job ahead of it still decodes reaches the core later, and the bound does not cover that wait. |
| One mutant waived | M20 sets a frozen bit in builds without early decision, where it is never stored. It is not proved equivalent. M18, which moves the first read of a codeword one cycle later and was waived, is now killed by the scheduler unit test. |
| Repeated columns checked on derived tables only | The reference model accepts a row that repeats a column and follows the interface specification, section 4.6, and `repeat_columns` decodes the main code with repeated, tripled and cancelling entries against it in all three test builds, with records, frames and lane write counters equal to the model's. Its tables come from one placement rule per code, and a repeat that changes the parity part is not decoded end to end, because the encoder takes the inverse parity part from the case files. `bad_table` still treats a repeated column as a broken table and checks only that its jobs complete consistently. |
| Writes after a parity error while decoding | A layer visit whose read pass sees a parity error in the posterior, sign or magnitude memory, or in code table copy A, retires its slots but writes no posterior lane, sign word or magnitude record, and a slot whose Q FIFO word fails parity writes nothing, so no core memory is written with a value computed from a word that failed parity. The check bits and flip flag of the poisoned visit are still computed from the bad word and reported, but a pending parity error takes priority, so the job can only end PARITY_ERROR. After a Q FIFO error the other slots of that layer and its magnitude record are still written, so the memories of the failed job no longer agree with one another. The job sends no frame, and the bank is loaded afresh for the next codeword. |
| Magnitude records get no early-decision write saving | A layer's record is written on every visit whatever its lanes' freezes, so the check-message cut comes from the sign memory alone. |
| Slot use is capped by the two-record rule | A layer's read pass may start only after the write pass of the layer two back has popped, which caps steady-state slot use at E / (E + 2.5 R), 93.75 % for a 600-circulant, 16-row code. |
| Performance lane counters lag by three cycles | The lane counts pass a pipelined popcount before they reach the counters. |
| Coverage misses arms that only return | Verilator 5.052 never counts an `if` arm whose only statement is `return`, so a few such lines in `nyl_cnu_read`, `nyl_cnu_write` and `nyl_sched`, and the two saturating arms of `sat_est` in `nyl_trk_est`, stay unhit in the figures. |
| Builds with one option removed are not simulated in CI | `no_ed` and `no_soft` are linted and elaborated. Their 256-lane builds are not simulated, and 32-lane copies were run by hand on `reduced_smoke`, `queues`, `submit_rules`, `code_limits`, `soft` (without early decision) and `early_decision` (without soft input), which passed. |
| Initial syndrome walk waits for the other bank | The walk of a loaded codeword pauses while the other bank is being written, so with one-plane frames sent back to back a job's walk can wait for the whole next frame, up to 152 cycles, before the core may take it. This delays a job's entry into an idle core (at start-up, or after clean codewords), not the steady-state rate that `throughput` measures. |
| The reference model admits smaller codes than the interface | The model decodes codes with degrees from 2 and from 1 block row, where `CODE_CFG` takes 4 to 40 and 4 to 20. Tests only load codes within the interface's ranges, and `code_limits` checks the refusals at the ports. |
| Cross-die XOR parity rebuild engine not built | The second companion block is not part of this repository yet. |
| Tracking engine layout misses setup at WC | The layout of the engine, `make pnr-trk` on commit `7dd37eb`, whose engine logic, constraints and flow are the current ones (later commits change only comments of its sources), routed with no unrouted net or DRC violation but fails its check with -94.9 ps of setup slack at WC (+497.1 ps at BC). The worst path runs from `s_axis_tdata[92]` through 6 hold buffers and an input buffer (about 214 ps at WC) into a popcount flop of the input unit, and paths from `paddr[5]` and `psel` miss by 0.6 ps and 0.5 ps. The repairs after the clock tree timed the ports against the estimate of 150 ps at both corners, while the tree reaches the flops from 254 ps to 287 ps at WC, so input hold at WC looked about 100 ps short and hold repair put 2,263 buffers on 1,089 endpoints, and input setup at WC looked 120 ps better than the routed check finds it. A larger estimate would pad every output for hold at BC instead, which has +21.1 ps at 150 ps. A mend needs a latency of the port clock for each corner in the repair steps, which read one constraint file for both, and it has not been tried. Synthesis counts 39,565 cells (commit `db0a4aa`), under the 40,000 that a whole layout may take. Nylon-LDPC Implementation on ASAP7, section 6.3, gives the figures. |
| Hard-read tracking of pages with 90 % ones misses its target | With 90 % ones at a raw error rate of 1e-3, the 10 side of the hard level expects about 3.3 errors at the optimum, below the minimum count of 4. With the one-sided rule as first written, 6 % of contexts stayed within 0.1 sigma on all 12 pages, because about one page in nine was taken as one-sided on noise. Requiring the missing side to be significant at twice the minimum count (algorithm specification, section 5.4) raised this to 80 % (worst 0.165 sigma), with the other tracking figures unchanged. The rest comes from the pages whose 10 side just reaches the minimum count, which bias the context-sigma estimate. Three-plane reads of the same pages meet the target. |
| Tracking engine gate-level runs cover the port-level tests only | `make gls-trk` passes on commit `52ec1d8`. The Verilator runs take the runs of the engine's list that read no internal signal and inject no fault. The abort and context write sweeps, `meet_sweep`, `abort_traffic`, `one_beat_offer`, `reset` and `parity` cannot run on a netlist, because they read internal signals, judge aborts or inject faults (Nylon-LDPC Read-Threshold Tracking Engine Verification, section 3.6, lists them). Lookups on the netlist are checked against the order of the offsets each context took, not against the cycle a write landed. The runs are zero-delay, on the netlist of `make synth-trk` of commit `db0a4aa` (39,565 cells), whose engine logic is the current one. |
| Tracking engine proofs assume parts of the neighbouring units | The job order proof of `nyl_trk_regs` takes the record's tag and context from the head job, as the decoder's job queue proof does, so the estimator's own part rests on the `a_push_in_order` assertion in simulation. A held APB context write is proven to wait only for the estimator's hold of its context, not to land within a bound, and the lookup wait is proven as a count of reads that took the port. |
| Tracking engine weaknesses found in review | The lookup address reaches the table macros from the port through the read arbitration without a flop (it meets timing with +771.6 ps of setup slack at WC under the current constraints, to the forwarding register of the context unit, after `make synth-trk` on `521fe43`). The page release of the estimator is combinational from the abort cycle, so an `ABORT` write reaches the page slots and `s_axis_tready` of the input unit from `psel` and `penable` in one cycle; in the layout on `7dd37eb` this path from `psel` misses by 0.5 ps at WC, one of the port timing misses above. Of the input unit's checker, the first term of `a_slots_packed` restates the assignment of `hist_est_page_valid`, the term of `a_long_frame_gap` for a release in the TLAST cycle was not reached in the runs of a review probe, no cover point marks a release meeting a close, an abort or a TLAST, and no assertion ties the release to the side unit's last read of the slot (the scoreboard caught an early release in every test a probe ran). |
| Top-level share of the decoder's reset path not timed | Reset assertion is timed inside each unit, from the unit's `rst_n` at 0.25 P to the block's outputs. The part before it, from the block's `rst_n` (0.10 P) through the synchronizer's clear and the top-level distribution to the units' pins, is a budget of 0.15 P, because the decoder's top is not laid out. The engine is laid out whole, and its layout (`make pnr-trk` on `7dd37eb`) meets its whole path, from `rst_n` at 0.10 P through the synchronizer's clear to its 47 output bits, by +88.0 ps at WC and +497.1 ps at BC. |
| Ports timed against an estimate until the routed check | Up to routing, the flow's repairs time the ports of a design against the one estimate of its clock tree's insertion delay in the constraint file, at both corners. The estimate comes from the BC tree of an earlier layout where there was one, and is otherwise scaled from the design's size. In the nine routed designs the measured WC midpoints lie from 13 ps below to 120 ps above their estimates (`nyl_banks` and `nyl_trk_top`), and the BC midpoints from 83 ps below to 13 ps above. Where the WC midpoint lies above the estimate, the repairs see input setup at WC with that much more slack than the routed check gives it and input hold at WC with that much less, so they can put hold buffers on inputs that lengthen their setup paths. Where the BC midpoint lies below the estimate, they see input hold at BC with that much more slack. Input timing is therefore judged only by the routed check after a whole layout. The eight decoder units passed it, and the engine failed it (see above). The tree's minimum comes from the timer's early analysis and its maximum from the late analysis, and the check compares the clock figures of the summary with each other without reading the latency report again. |
| Assembly requirements of the unit budgets not checked | The unit budgets compose only if the block's clock distribution lines up the midpoints of the units' trees at each corner, within the wire allowance of 0.05 P for setup and the 20 ps of input hold allowance at BC, and if the wire between two units fits that allowance. No run assembles the routed units, so neither is checked. |
| Engine input loses cycles behind a frame cut short | A frame cut short (TLAST before the job's last beat, legal input that ends the job INPUT_ERROR) of a job of at least 16 columns, sent after shorter frames and ahead of a run of complete frames of 16 columns or more, misses the target of at most 2 idle cycles between frames of that run: `long_after_cut` measures up to 11 (for example two three-plane frames of one column, a one-plane frame of 17 columns cut at beat 4, then frames of 16 columns of one and two planes, which are 11 idle cycles apart). The page of the cut frame takes a page slot while carrying no counts, so the second long frame finds two pages waiting behind the held three-plane page and waits for its release. Jobs that wait for completion queue room or the context read can add up to 12 cycles each, which would raise the loss to 23 (derived, not run). Complete frames lose nothing. A mend would give such pages an entry of their own without counts, and the engine has 435 cells left under the 40,000 that a whole layout may take, so it has not been made. `long_after_cut` stays in the list as known in both configurations. |
| Engine input timing while jobs wait for room not exercised | Every cycle that the estimator waits for completion queue room or for its context read adds to its work on a page. The interface specification, section 5.3, and the microarchitecture specification, section 4.4, derive that a run of frames of at least 16 columns that starts with no page waiting loses no cycle while each job waits at most 12 such cycles, and that after shorter frames such waits can cost up to 15 cycles between two frames of the run. Both figures are derived, not run, because `throughput_mix`, `throughput`, `long_after_short` and `throughput_short` keep room in the completion queue, and no test lets the queue fill while it measures the input timing. |
| Clear arcs switched on from the flow's step input | `syn/platform.tcl` finds the step from the first argument of the flow's `load_design` in the call frames, and switches the clear arcs on from the placed design. A change of that procedure in the flow scripts would leave them off during repair, which the routed timing still catches. |
| APB front end written twice | The tracking engine's APB register front end (`nyl_trk_regs`), its checker, its proof harness, its testbench APB master and its gate-level testbench repeat the shape of the decoder's (`nyl_jobq` and the decoder's testbench), instead of sharing one APB slave helper and one bus master. The job order checks of the engine's queue checker (`nyl_trk_queue_checker`) also repeat those of the decoder's job queue checker. A shared helper would touch the decoder's job queue and its proofs, so it is left for a later change. |
| Job queue checks with cases no run reaches | The job queue checkers follow every record of a reused tag, but the job order proofs (`make formal`, `make formal-trk`) still follow a record of the tracked tag only when no earlier record of that tag waits. No test clears `LATE_ABORT` in the cycle of a late-abort push, which `a_late_abort_on_push` covers. In the `queue_traffic` run on seed 49 no accepted pop meets a push, and whether another CI run reaches that case was not checked. The engine's queue checker compares its record count with the queue, but has no check of its job counts like the decoder's `a_track_jobs_counted`. |
