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
- Double-buffered posterior banks, so the next codeword loads while the
  current one decodes. A codeword that is clean on arrival skips the core.
- One circulant per cycle, with the read pass of a layer overlapped with the
  write pass of the previous one and a per-column scoreboard.
- Convergence from the hard decisions (zero syndrome over a full window of
  layers), iteration limit, CRC-32 check. The pass flag is set only when the
  syndrome is zero and the CRC matches.
- Parity on every memory word.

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
