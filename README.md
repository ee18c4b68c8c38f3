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
- 32-entry job queue with read requests for soft steps in age order, abort, read
  timers and an epoch against stale reads after reset.
- AXI4-Lite registers with a C header in `include/vy_regs.h`.

The documents in `doc/` specify the block: `interface.rst` (ports, formats,
registers), `specification.rst` (arithmetic and schedule), `microarchitecture.rst`,
`verification.rst`, `model.rst` and `design_review.rst`.

## Build and test

The test command is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the design, and `make elab`
elaborates it in Yosys and fails on any latch, loop, undriven or multiply driven net.
`make test` runs the model's own tests, the check-node testbench and the top-level
testbench against the Python model, with the suites and the top-level cases in
parallel on one shared Verilator build. `make coverage` reruns both testbenches on a
coverage build and reports line and branch coverage per unit and the test plan's
cover points. `make formal` runs every SymbiYosys proof in `dv/formal`, and `make
mutants` applies each of the 30 deliberate test mutants of `dv/mutants` to a copy of
the tree and runs the test named for it. `.ci/run` installs the Python packages
(galois, pytest) and ccache and runs the test command. Verilator 5.052, slang, Yosys
0.69, SymbiYosys and Python 3.11 with NumPy are expected on the path.

More targets run outside CI. `make synth` synthesizes the whole design (or one module
named by `SYNTH_TOP`) with the OpenROAD flow's Yosys step on ASAP7, with the RAM
wrappers mapped to the platform's register-file and RAM macros. The whole design is
synthesized as three parts in parallel, `vy_cnp_lane` and `vy_vnp_lane` once each and
the top with the lanes as black boxes, and the linked netlist is timed at 425 MHz at
the slow corner. `make pnr` runs the stock OpenROAD flow to a routed layout for each
unit in `PNR_UNITS` from the one `syn/config.mk` and `syn/constraint.sdc`, and checks
routing, router DRC and setup and hold slack at the WC and BC corners. `make soak`
runs the job-flow test on ten more seeds, and `make accuracy` runs the accuracy study.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency deviation from the formula, every decode packet with ready held high | 0 cycles | 0 cycles on every decode packet of the cases with ready held high | `make test` |
| default-profile iteration time | at most 352 cycles | 288 cycles (no stalls) | `make test` |
| worn-profile iteration time | none | 432 cycles (no stalls) | `make test` |
| back-to-back throughput, default profile at 10 iterations | at least 0.9 Gb/s | 1.17 Gb/s (2,983 cycles per codeword) | `make test` |
| idle latency, default profile | formula | 264 + 288 I cycles | `make test` |
| packets bit-exact against the model | all | all packets of every case | `make test` |
| SNR gap of fixed point against floating-point EMS at FER 1e-2, step 2 | at most 0.2 dB | -0.05 dB (9.96 against 10.02 dB, each within about 0.1 dB) | `make accuracy` |
| cells of one ECN | about 10,000 | 14,567 cells, +1,267 ps setup slack at 425 MHz, slow corner | `make synth SYNTH_TOP=vy_ecn` |

The whole design has not been synthesized yet (see the known issues).

## Known issues

- `make synth` of the whole design has not finished. One hierarchical run was stopped
  after 87 minutes on a shared machine, with 48 ECNs still being mapped one instance
  at a time. The architecture's estimate of about 10,000 cells per ECN is low: one ECN
  maps to 14,567 cells, so the design will be well over the estimated 0.7 to 1 million
  cells.
- Mutation testing has judged 10 of its 30 rows (7 killed, 3 survived, see
  `doc/mutants.rst`), and `make mutants` is not yet part of CI because one run costs
  about 2 minutes and 1.7 GB per top-level mutant build.
- Soft steps on the worn profile are not yet in the suite, because generating that
  case took over 8 minutes.
- `all_tags` uses all 32 tags but never holds 32 jobs live at once, because the
  channel-controller model serves a requested read within a few cycles.
- Not yet exercised: an abort or a timer expiry in the exact cycle of an end decision
  or a response, two events on one counter in one cycle, and a job creation in the
  cycle of a write to its profile.
- An AXI4-Lite read of a profile entry that is stalled behind the commit engine
  returns the new value if a write to the same entry executes in the meantime.
- Stall rule 2 of the specification never binds, because rule 1 for the same row one
  iteration back is always 3 cycles stronger.
- Coverage, formal proofs and place and route have not been run.
