# Veery-NBLDPC

Veery-NBLDPC is a GF(16) non-binary LDPC soft-decision decoder and read-recovery
engine for enterprise SSD controllers. It decodes 2,304-symbol quasi-cyclic
codewords (9,216 bits, 1 KiB of payload at rate 8/9) with layered Extended Min-Sum,
six candidates per message and sixteen check-node lanes, on one 425 MHz clock. The
schedule depends only on the profile and the iteration count, so every decode's
latency follows a closed formula.

```
 s_axis strobe pages                                          m_axis payload + status
        |                                                               ^
  +-----v------+  channel lists   +--------+   decisions   +-----------+-+
  | vy_ingest  |----------------->| vy_mem |<--------------|   vy_synd   |
  | counts,    |                  | banks, |               | syndrome,   |
  | LLR tables |                  | rotator|               | output buf  |
  +-----+------+                  +---+----+               +------^------+
        | ready queue                 | lane order                |
  +-----v------+  issue / retire  +---v----+  V2C  +--------+     |
  |  vy_sched  |----------------->| vy_vnp |------>| vy_cnp |     |
  | commit,    |                  | 16     |<------| 16 x 3 |     |
  | stalls     |                  | lanes  |  C2V  | ECNs   |     |
  +-----+------+                  +--------+       +--------+     |
        | end decision, squash -----------------------------------+
  +-----v------+  rd_req / rd_rsp            +----------+
  |   vy_rrc   |<--------------------------->| vy_regs  |<---- s_axil
  | 32 jobs    |                             | AXI4-Lite|----> irq_o
  +------------+                             +----------+
```

## Features

- Layered EMS over GF(16) (x^4 + x + 1) with n_m = 6, forward-backward check nodes
  built from four-stage elementary check nodes that merge by symbol.
- Edge coefficients applied on entry to the check node and removed on exit.
- Up to four profiles loaded at run time (Z = 64, up to 8 base rows, degree up to
  18), committed by an engine that validates them and derives a fixed stall pattern.
  Shipped profiles: 4x36 default (rate 8/9) and 6x36 for worn blocks (rate 5/6).
- Steps of one, three and seven sense strobes per bit with programmable region LLR
  tables, and double-buffered channel pages.
- Early termination on a zero syndrome, a corrected-symbol count and a status word
  per job, on a 128-bit AXI4-Stream.
- 32-entry job queue with read requests for soft steps, abort, read timers and an
  epoch against stale reads after reset.
- AXI4-Lite registers with a C header in `include/vy_regs.h`.

The documents in `doc/` specify the block: `interface.rst` (ports, formats,
registers), `specification.rst` (arithmetic and schedule), `microarchitecture.rst`,
`verification.rst`, `model.rst` and `design_review.rst`.

## Build and test

The test command is

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the design, `make elab` elaborates it
in Yosys and fails on any latch, loop, undriven or multiply driven net, and `make
test` runs the model's own tests, the check-node testbench and the top-level
testbench against the Python model. `.ci/run` installs the Python packages (galois,
pytest) and runs the same command. Verilator 5.052, slang, Yosys 0.69 and Python 3.11
with NumPy are expected on the path.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency deviation from the formula, every decode packet with ready held high | 0 cycles | 0 cycles | `make test` |
| default-profile iteration time | at most 352 cycles | 288 cycles (no stalls) | `make test` |
| back-to-back throughput at 10 iterations | at least 0.9 Gb/s | 1.17 Gb/s (2,983 cycles per codeword) | `make test` |
| idle latency, default profile | formula | 264 + 288 I cycles | `make test` |
| bit-exact packets against the model | all | all packets of every case | `make test` |

## Known issues

- The job-flow cases of the test plan (soft steps with all 32 tags, aborts in every
  state, timers, profile rewrite with jobs queued, reset under traffic, epochs) are
  not yet in the suite. The RTL for them is in place and was only tested on its own.
- The accuracy study (fixed point against floating-point EMS at FER 1e-2) has not been
  run.
- Coverage, formal proofs, mutation testing and place and route have not been run.
- An AXI4-Lite read of a profile entry that is stalled behind the commit engine
  returns the new value if a write to the same entry executes in the meantime.
- The erasure case uses a step-0 table with a zero entry, which is either trivial or
  undecodable. A realistic erasure test needs a step-1 table with zero middle regions.
