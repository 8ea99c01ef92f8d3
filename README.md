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
`make elab` and `make test`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make test` | Model self-check, unit tests and the top-level tests of `dv/tests/ci.list` |

The shipped builds are `default` (Z = 256, early decision and soft input
parameters set), `no_ed`, `no_soft`, `minimal` (both options removed) and
`reduced` (Z = 32).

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

