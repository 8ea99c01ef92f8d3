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
  four codes held at once and loaded at run time.
- 16-entry job queue with tags, in-order 16-entry completion queue, abort by
  tag or of all jobs, tag fences against stale frames.
- Frames matched to jobs by tag, with framing errors reported per job.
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
  record.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, registers, streams, job rules, status codes |
| `doc/algorithm.rst` | The fixed-point algorithm the reference model follows |
| `doc/microarchitecture.rst` | Units, memories, pipeline and internal interfaces |
| `doc/design_review.rst` | Faults found in the plan and their fixes |
| `doc/verification.rst` | Testbench and test plan |
| `sw/nyl_regs.h` | Register header for firmware |

## Running the checks

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab` and `make test`. On eight cores a run on a clean clone took
589 s.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, and on the macro variant of the memory wrappers in the default and reduced builds |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make test` | Model self-check, unit tests of `nyl_cnu` and `nyl_sched`, and the top-level tests of `dv/tests/ci.list` |
| `make test-long` | The longer top-level list `dv/tests/long.list` (more seeds and codewords), outside CI |
| `make sim-run TEST=<name> SEED=<n> [CFG=<build>]` | One top-level test |
| `make ed-measure`, `make ed-fer` | Early-decision write cut and frame error rates on the reference model, outside CI |
| `make synth` | Full-size synthesis and static timing with the OpenROAD flow on ASAP7, outside CI |
| `make pnr` | Layout of the reduced build with the same config and SDC, outside CI |

The shipped builds are `default` (Z = 256 with early decision and soft
input), `no_ed`, `no_soft`, `minimal` (both options removed) and `reduced`
(Z = 32). Lint and elaboration cover all five. The top-level tests run the
`default`, `minimal` and `reduced` builds.

## Measured results

The figures below were measured on the default code (16 x 144 block
columns, Z = 256, 544 circulants) with hard input, LLR table entries of +16
and -16 and offset 1. Each names the make target that measured it.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Cycles per codeword at the three-iteration point (raw BER 0.000914, model mean 2.96 iterations), input at full rate, output always ready | 1,552 | at most 2,300 | `make sim-run TEST=throughput SEED=1` |
| Circulant-slot use, same run (`PERF_USEFUL` / `PERF_BUSY`) | 88.2 % | at least 85 % | `make sim-run TEST=throughput SEED=1` |
| Steady-state iteration length of the default code | 584 cycles | | `make test-unit-sched` |
| Combined posterior and check-message write cut with early decision, thresholds 56, 80, 112, 127 (posterior 53.1 %, sign 17.0 %, magnitude 0 %) | 34.5 % | at least 30 % | `make ed-measure` |
| Frame error rate with early decision over without, raw BER 0.000874 and limit 3 (4,000 codewords) | 0.99 | at most 1.2 | `make ed-fer` |
| Frame error rate with early decision over without, raw BER 0.0075 and limit 20 (3,000 codewords) | 1.05 | at most 1.2 | `make ed-fer` |

The early-decision figures come from the reference model. The RTL matches the
model bit for bit, including the three write counters, in the
`early_decision` and `throughput` tests of `make test`.

The synthesis figures below are for the full-size default build at one clock
of 2,604 ps, timed on the synthesized netlist before placement.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Full-size synthesis (default build, ASAP7, OpenROAD flow): cells, area | 512,636 cells, 183,457 um2 (61,780 um2 of cells, 121,677 um2 of macros: 339 fakeregfile_128x64, 17 fakeram7_64x256) | | `make synth` |
| Worst setup slack at the slow corner | -521.7 ps (posterior bank address mux to 80 macro pins) | at least 0 | `make synth` |
| Worst logic-to-logic setup slack at the slow corner | +223.5 ps | at least 0 | `make synth` |
| Worst hold slack at the fast corner before the clock tree | -1.9 ps (flop to macro write data) | at least 0 | `make synth` |

## Known issues

Each line below is a missed target, a feature not yet built, a test that
fails, or a weakness found in review, with its reason.

| Item | Reason |
| --- | --- |
| Soft-read acceptance not yet run | The lower-rate code, the floating-point sum-product decoder and the 0.25 dB comparison over 2,000 codewords are not written yet. Two- and three-plane input is built and checked against the model by the `soft` test. |
| Fail-fast bound checked on the default code only | The lower-rate code does not exist yet. The `fail_fast` test measures from the last input beat and its worst job used 0.991 of its bound, so the margin is thin. |
| Coverage, formal and mutant targets not in CI | `make coverage`, `make formal` and `make mutants` are not written yet. |
| `make synth` fails its slack check | The posterior bank address and enable, selected by the bank owner state, drive 80 macro pins through one unbuffered cell (-521.7 ps at the slow corner). Gate resizing alone on the netlist gives +372.7 ps worst, so the path needs buffering or a registered, duplicated select per bank. The -1.9 ps hold at the macro write pins comes before clock-tree hold repair. |
| Layout not run to completion | `make pnr` on the reduced build stopped in clock-tree synthesis after 64 minutes. The reduced build is about 88,000 cells, because the job queue, scheduler and ingest logic do not shrink with Z, so layout must move to a smaller configuration or to unit-by-unit runs. |
| `pslverr` misses timing after placement | On the reduced build the `paddr` to `pslverr` path misses by 29.5 ps at the slow corner with 30 % port budgets. It is combinational through the submit checks and should be registered. |
| Each input frame starts two cycles late | `nyl_ingest` registers TID and then looks it up, so a 144-beat frame takes 146 cycles. Loading still hides behind decoding. |
| Magnitude records get no early-decision write saving | A layer's record is written on every visit whatever its lanes' freezes, so the check-message cut comes from the sign memory alone. |
| Slot use is capped by the two-record rule | A layer's read pass may start only after the write pass of the layer two back has popped, which caps steady-state slot use at E / (E + 2.5 R), 93.75 % for a 600-circulant, 16-row code. |
| Performance lane counters lag by three cycles | The lane counts pass a pipelined popcount before they reach the counters. |
