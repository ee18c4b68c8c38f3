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
make lint elab test coverage formal mutants COVERAGE=1
```

`make lint` runs Verilator `-Wall` and slang on the design, and `make elab`
elaborates it in Yosys and fails on any latch, loop, undriven or multiply driven net.
`make test` runs the model's own tests, the check-node testbench and the top-level
testbench against the Python model, with the suites and the top-level cases in
parallel on one shared Verilator build. `make coverage` reports line and branch coverage per unit and the
test plan's cover points. With `COVERAGE=1`, `make test` runs both testbenches on
coverage builds and `make coverage` reports on that run, and without it `make
coverage` runs the testbenches itself. `make formal` runs every SymbiYosys proof in `dv/formal`.
`make mutants` applies each of the 30 deliberate test mutants of `dv/mutants` to a copy
of the tree, builds it and runs the test named for it, and fails on any mutant that
survives without a waiver or cannot be run. `.ci/run`
installs the Python packages (galois, pytest) and runs the test command. Verilator 5.052, slang, Yosys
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
| `.ci/run` from a clean clone with an empty HOME | about half an hour | 14.9 minutes for lint, elab, test on coverage builds, coverage and formal, measured before `mutants` joined the command | `.ci/run` |
| latency deviation from the formula, every decode packet with ready held high | 0 cycles | 0 cycles on every decode packet of the cases with ready held high | `make test` |
| default-profile iteration time | at most 352 cycles | 288 cycles (no stalls) | `make test` |
| worn-profile iteration time | none | 432 cycles (no stalls) | `make test` |
| back-to-back throughput, default profile at 10 iterations | at least 0.9 Gb/s | 1.17 Gb/s (2,983 cycles per codeword) | `make test` |
| idle latency, default profile | formula | 265 + 288 I cycles | `make test` |
| packets bit-exact against the model | all | all packets of every case | `make test` |
| SNR gap of fixed point against floating-point EMS at its best offsets (gamma_ch 2, gamma_c2v 1 nats), FER 1e-2, step 2 | at most 0.2 dB | +0.05 dB (10.06 against 10.01 dB, each within about 0.1 dB) | `make accuracy` |
| line and branch coverage of the RTL | 90 % each | lines 99.4 % (99.7 % with the four listed waivers), branches 97.8 % (98.9 %) | `make coverage` |
| test-plan cover points hit | all | 33 of 33 | `make coverage` |
| formal proofs | pass | 5 of 5 pass (`vy_rrc`, `vy_regs`, channel pages and ready queue, `vy_synd_out`, `vy_sel6of16` at 7 candidates) | `make formal` |
| deliberate test mutants killed | 30, at most 2 waived | 30 of 30 killed, none waived, in a full run before the input register of `vy_ingest` and the registered buffer controls of `vy_cnp` (m19 and m23 re-run after the second, m02, m13 and m24 after both) | `make mutants` |
| `make mutants` from an empty compiler cache | none of its own (part of `.ci/run`) | 42.5 minutes with three builds at once on the loaded shared machine, 4,648 s of CPU time (9.7 minutes of 8 cores) and a peak of 4.8 GiB, not timed on an idle machine | `make mutants` |
| cells of one ECN, with its selector | about 10,000 | 8,409 to 8,853 | `make synth` |
| cells of the whole design | 0.7 to 1 million | 1,558,806 cells, 308,560 um2 of cells and macros | `make synth` |
| macros | about 280 register files and 32 RAMs | 293 `fakeregfile_128x64` and 32 `fakeram_256x64` | `make synth` |
| setup slack of the synthesized design at 425 MHz, slow corner, before placement | at least 0 | -322.6 ps (TNS -9,892 ps), hold +54.7 ps | `make synth` |
| `vy_vnp_lane` placed and routed alone | routed, no DRC, no negative slack at WC and BC | 0 unrouted nets, 0 router DRC violations, setup +1,250.6 ps (WC) and +1,440.1 ps (BC), hold +43.0 ps (WC) and +2.3 ps (BC) | `make pnr PNR_UNITS=vy_vnp_lane` |

Place and route ran for `vy_vnp_lane` only (see the known issues). The gate-level
checks of the release have not been run.

## Known issues

- The synthesized design misses 425 MHz by 322.6 ps before placement. All 119
  failing endpoints are in `vy_rrc`, `vy_regs` and `vy_ingest`, because the input
  stream header (`s_axis_tuser_i`) reaches job creation in `vy_rrc` and the profile
  and counter updates in `vy_regs` through `vy_ingest` in one cycle. The fix is a
  register stage on the input in `vy_ingest`, which moves T_conv and the cycle of
  every event counted from a first beat by one, so the specification, the model and
  the race cases move with it.
- The design is 1.54 million cells against the architecture's 0.7 to 1 million. The
  16 `vy_cnp_lane` instances take 743,000 (26,000 in their three ECNs and 20,000 in
  the lane's delay lines and coefficient logic each), the decision copies and output
  buffer of `vy_synd_dec` 128,000 as flops, and the per-column row lists of
  `vy_sched_tables` 72,000 as flops.
- Place and route has run for `vy_vnp_lane` only. The first layout of `vy_ingest`
  (26,600 cells) was stopped by the out-of-memory killer in detailed routing at 16 GB,
  with a CI run on the same 24 GB machine. The other units are in `PNR_UNITS` but not
  yet run. `vy_synd` (209,000 cells), `vy_sched` (about 90,000) and
  `vy_cnp_lane` (46,000) are past the 40,000 cells a layout takes here and need
  reduced sizes. With 30 % input and output delays on every port, the unit-level
  timing of `vy_rrc` alone fails by 155.7 ps on combinational port-to-port paths
  (`cfg_i` to `event_o`), so internal unit boundaries need their own budgets.
- The gate-level checks (the smoke case on the synthesized netlist, and reset from X
  in Icarus) have not been run.
- The ECN invariant (six distinct symbols in order of reliability) has no formal proof.
  It did not finish within five minutes at any size tried, and it is checked by
  assertions in every simulation. The selector proof runs at 7 of its 16 candidates.
  The rule that SUCCESS needs a zero syndrome accumulator is not proved, because
  `vy_synd_acc` is in no proof harness.
- The job-flow model accepts a window of outcomes around some boundaries that
  `interface.rst` now fixes to the cycle (a timer expiry next to the last page, an
  error response in the cycle of the last page, an abort next to an iteration end).
  The race cases check those boundaries exactly.
- `interface.rst` does not give the start cycle of the step-0 `WAIT_LIMIT` interval,
  when the channel page of a job aborted during conversion is free again, or whether a
  page in flight when its job is aborted counts as dropped.
- The model is 1.2 to 2 times faster than before, not fast enough for every generator
  to run in seconds. `worn_latency` takes about 90 s, because it decodes about 2,900
  candidate codewords to find its failing one.
- `make mutants` has not been timed on an idle machine, so the time of the whole CI
  command with it is not known. Each of its 28 builds of `tb_top` or `tb_cnp` costs
  several minutes of CPU time, and the compiler cache cannot share their objects.
- Mutant m17 (the reset value of `s2_last_q` in `vy_synd_acc`) is killed only by an
  assertion. No port shows the difference.
- Stall rule 2 of the specification never binds, because rule 1 for the same row one
  iteration back is always 3 cycles stronger.
