# Veery-NBLDPC

Veery-NBLDPC is a GF(16) non-binary LDPC soft-decision decoder and read-recovery
engine for enterprise SSD controllers. It decodes 2,304-symbol quasi-cyclic
codewords (9,216 bits, 1 KiB of payload at rate 8/9) with layered Extended Min-Sum,
six candidates per message and sixteen check-node lanes, on one 425 MHz clock. The
schedule depends only on the profile and the iteration count, so every decode's
latency follows a closed formula.

This is version 1.0 of the block, and its `ID` register reads `0x5659_0100`.
The repository also holds the decoder's first companion, the read-reference tracker
`vy_track`, which is usable alone (see Read-reference tracker below).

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
`verification.rst`, `model.rst`, `mutants.rst` and `design_review.rst`.

## Build and test

The test command is

```
make lint elab budget-check test coverage formal mutants COVERAGE=1
```

`make lint` runs Verilator `-Wall` and slang on both blocks of the repository, the
decoder and the read-reference tracker, and `make elab` elaborates each in Yosys and
fails on any latch, loop, undriven or multiply driven net. `make test` runs the
models' own tests, the check-node testbench, the top-level testbench against the
Python model and the tracker's testbench against the tracker model, with the suites
and the cases of each in parallel on one shared Verilator build per testbench. `make coverage` reports line and branch coverage per unit and the
test plan's cover points, and fails on a unit, a block or the whole RTL under 90 % of
its lines or branches after the listed exclusions, or on a cover point not hit. With `COVERAGE=1`, `make test` runs both testbenches on
coverage builds and `make coverage` reports on that run, and without it `make
coverage` runs the testbenches itself. `make formal` runs every SymbiYosys proof in `dv/formal`.
`dv/formal/rrc_equiv/run.sh REV` proves `vy_rrc` equal at its ports to its RTL at revision
`REV` and is run by hand only (see `doc/verification.rst`).
`make mutants` applies each deliberate test mutant of `dv/mutants` to a copy of the
tree, builds it and runs the test named for it, and fails on any mutant that survives
without a waiver or cannot be run. Each block has a table of 30 (`mutants.csv` for
the decoder, `track_mutants.csv` for the tracker), and every table other than
`probes.csv` is run. It then runs the checker probes of
`dv/mutants/probes.csv` the same way. These are faults placed by hand, and each must
fail the testbench check or the proof assertion that its row names.

`.ci/run` installs what the machine image lacks: `ccache` and clang 19 from Debian
(with `apt-get`, through `sudo` when it does not run as root) and galois and pytest
from PyPI. It keeps the compiler cache in `build/ccache`, because CI runs with an
empty home folder, and runs the test command, printing its wall and CPU time. Verilator 5.052, slang, Yosys 0.69, SymbiYosys with
Yices, Bitwuzla and ABC, and Python 3.11 with NumPy are expected on the path. The
Verilator builds compile their C++ with clang when it is installed, which takes about
a third of the CPU time of GCC. Every runner takes one job per core (`nproc`), or fewer
when the free memory (`MemAvailable`) is short, and `JOBS=N` on the make command line
overrides that.

More targets run outside CI. `make synth` synthesizes both blocks, the decoder and
then the tracker, with the OpenROAD flow's Yosys step on ASAP7, with the RAM wrappers
mapped to the platform's register-file and RAM macros, and leaves each in
`build/synth_<top>`. The blocks run one after the other (`SYNTH_BLOCKS`), never side
by side, to keep the memory to that of the decoder's run. `make synth
SYNTH_TOP=vy_nbldpc` or `SYNTH_TOP=vy_track` synthesizes that block alone, and
`SYNTH_TOP` can name any other module too. The whole decoder is synthesized as three
parts in parallel, `vy_cnp_lane` and `vy_vnp_lane` once each and the top with the
lanes as black boxes. Each block's linked netlist is timed at 425 MHz, setup at the
slow corner and hold at the fast corner, and the target fails on negative slack of
either in any block. `make pnr` runs the stock OpenROAD flow to a routed layout for
each unit in `PNR_UNITS` from the one `syn/config.mk` and `syn/constraint.sdc`: the
decoder, which is past 40,000 cells, by the 19 units listed under the results, and the
tracker whole. It
checks routing, router DRC, setup and hold slack and the recovery and removal of
`rst_ni` at the WC and BC corners. It fails as well when the layout was timed under
other constraints than these: a clock other than `clk` at 2,353 ps on `clk_i` (and,
in a unit, the virtual `clk_ports` at the same period), a port other than `clk_i`
without both a minimum and a maximum delay, an endpoint that `check_setup` finds
unconstrained, or a loaded net without parasitics from the routed SPEF. The ports of
`vy_nbldpc` and `vy_track`, and the ports of a unit that are ports of the block, meet
the board with 30 % of the period each way. Every other
unit port has a budget in `syn/constraint.sdc`, timed against a virtual clock that
arrives with the design's clock tree, and the two sides of each net between units add
up to the period: 50 % each, or a share of the period for each unit along a chain of
combinational paths through several units (checked by `make budget-check`, below).
The units of `vy_mem` feed thousands of macro or flop pins straight from their ports,
and every output of `vy_cnp_lane_pipe` and `vy_ingest_strobe` needs a hold buffer or
two, so their hold repairs may insert more buffers than the flow's stock limit
(`syn/hold_buffers.tcl`). It also prints each
layout's cells, die area, the hold buffers the flow inserted, the clock tree latency
from the CTS report, flow run time and the peak memory of its largest step, the
worst path of any check that misses and the router's violations by type and layer.
`python3 syn/check_pnr.py --drc REPORT UNIT` sums up a DRC report of a layout still
routing. `vy_rotate` takes 19.7 GiB and `vy_track` 18.4 GiB, so the units run one at a
time, and `vy_rotate` on at most 6 threads. `make gate`
runs the smoke case on the decoder's netlist, which `make synth` leaves in
`build/synth_vy_nbldpc`, then a step-2 read on the default profile and soft steps on
the worn profile (`make gate-soft`), and checks in Icarus Verilog 13 that the top
netlist and each lane netlist leave reset from X with their control known. `make
gate-track` does the same for the tracker's netlist, which `make synth` leaves in
`build/synth_vy_track`: it checks reset from X through the reset sweep and the first
accesses after it (`make gate-track-reset`) and runs `full_load_lookups` against the
tracker model (`make gate-track-smoke`). `make soak` runs the job-flow test on eleven more seeds, `make
accuracy` runs the accuracy study, and `make track-quality` runs the tracker's
tracking-quality study.

`make budget-check` checks the unit port budgets of `syn/constraint.sdc` against the
RTL. It elaborates every unit of `PNR_UNITS` alone with Yosys and slang as its layout
reads it (`SYNTHESIS`, `VY_ASAP7_MACROS` and the parameters of `syn/config.mk`) and
finds, for every output bit, the input bits that reach it through logic only. Flops,
latches, clocked memory reads and the RAM macros end a path. The units are then joined
along the nets of `vy_nbldpc`, read with the units as black boxes, into chains of such
paths. The delays come from `syn/constraint.sdc` itself, evaluated for each unit with
the timing commands modelled in `syn/sdc_budgets.tcl`. The target fails when a net
between two units does not add up to the period, when a unit port on a board port does
not keep the board's 30 % (50 % for `rst_ni`), when a path through a unit is left no
time, or when it cannot read something. With every net adding up, a chain of paths
through several units fits in one period whatever the split. The target also lists
every chain through a combinational path with the equal share of each unit on it, and
every path that gets less than the equal share of the tightest chain through it (the
board's share comes off the top). Those do not fail it, because they only make a
unit's own layout harder. It needs the whole list of units and takes about 30 s of CPU
time. It sees structure and not function, so a path that the logic never enables still
counts, and it checks neither the minimum delays nor whether the logic behind a share
fits in it.

## Measured results

The figures of `make lint`, `elab`, `test`, `coverage`, `formal` and `mutants` below
come from one `.ci/run` on the RTL and testbenches of this release, and only the
documents changed after it. `make synth` ran on the same RTL. `make gate` ran on the
decoder's netlist of an earlier run of the same decoder RTL, and `make gate-track` on
the tracker's netlist of this RTL.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| clock | one clock at 425 MHz on ASAP7 | one clock (`clk_i`, 2,353 ps), met after synthesis (see the slack row) and not timed after place and route of the whole design | `make synth` |
| latency deviation from the formula, every decode packet with ready held high | 0 cycles | 0 cycles on every decode packet of the cases with ready held high | `make test` |
| idle latency, default profile | formula | 265 + 288 I cycles | `make test` |
| default-profile iteration time | at most 352 cycles | 288 cycles (no stalls) | `make test` |
| worn-profile iteration time | none | 432 cycles (no stalls) | `make test` |
| back-to-back throughput, default profile at 10 iterations | at least 0.9 Gb/s | 1.17 Gb/s (2,983 cycles per codeword, case `latency`) | `make test` |
| packets bit-exact against the model | all | all packets of every case | `make test` |
| jobs live at once | 32 | 32 (`flow_grosbeak`) | `make test` |
| profiles loaded at run time | up to 4 | 4, in the job-flow cases | `make test` |
| SNR gap of fixed point against floating-point EMS at its best offsets (gamma_ch 2, gamma_c2v 1 nats), FER 1e-2, step 2, 2,000 codewords per point | at most 0.2 dB | +0.05 dB (10.06 against 10.01 dB, each within about 0.1 dB) | `make accuracy` |
| self-checking tests, with back-pressure, errors and reset under traffic, from random initial state with assertions on | all pass | 701 of 701: 513 model tests (367 of the decoder's model, 146 of the tracker's), 18 check-node tests, 130 top-level cases and 40 tracker cases, with no known failure | `make test` |
| reset in mid-traffic, and an access on every port in the first cycle after it | pass | pass (`jobs_reset`, `flow_linnet`) | `make test` |
| Verilator `-Wall` and slang on both blocks | clean, every waiver with a reason | clean, with one waiver in the `Makefile` (`UNUSEDPARAM`), 24 `lint_off` lines in the decoder's RTL and 8 in the tracker's, each with its reason | `make lint` |
| unintended latch, combinational loop, undriven or multiply driven net | none | none in either block | `make elab` |
| line and branch coverage of the RTL | 90 % each, every exclusion with a reason | lines 98.6 % (98.8 % with the listed waivers, each with its reason), branches 97.0 % (97.8 %), both blocks together; the decoder 99.5 % of lines and 98.5 % of branches, its units 94.9 to 100 % of lines and 94.9 to 100 % of branches, the tracker 95.9 % and 93.0 %. `make coverage` fails under 90 % in any unit or block | `make coverage` |
| test-plan cover points hit | all | 34 of 34 of the decoder and 37 of 37 of the tracker | `make coverage` |
| formal proofs, bounded ones with their depth | pass | 11 of 11 pass: 8 of the decoder (`vy_rrc`, `vy_regs`, channel pages and ready queue, `vy_synd_out` with the run of status-only beats, the held end decision of `vy_sched_ctrl` against that run, syndrome result to end decision, ECN invariants at full size against the selector contract, `vy_sel6of16` at 7 candidates) and 3 of the tracker, the longest (`vy_sel6of16` at 7 candidates) in 92.4 s and `vy_rrc` in 54.6 s. The selector at 16 candidates does not finish and is listed in `FORMAL_KNOWN_FAIL` (see the known issues) | `make formal` |
| deliberate test mutants killed | 30 per block, half in control logic, at most 2 waived | 30 of 30 of the decoder (15 control, 15 datapath) and 30 of 30 of the tracker (15 control, 15 datapath), none waived | `make mutants` |
| checker probes caught by the check they name | all | 17 of 17: 7 at the input port, p08 and p09 on the run of status-only beats, caught by the job-flow checker, and p10 to p17 on the held end decision, each caught by the assertion of `synd/held_end` that it names | `make mutants` |
| `make mutants` from an empty compiler cache | none of its own (part of `.ci/run`) | 7.5 minutes (450 s) for the 60 drawn mutants and the 17 probes, all 77 killed, with five builds at once and a peak of 2.8 GiB, within the `.ci/run` below. Parts of it measured on two cores at a load of about 20 (`JOBS=2`, `MUTANT_FLAGS="--only ..."`): rows t01 to t06 took 97 s of CPU time with the tracker builds at `-O0`, against 154 s at `-Os`, and rows m06, m25 and p05 took 390 s with the precompiled header for m06, against 434 s without, with the same kills | `make mutants` |
| CPU time of the coverage build of `tb_top` | none | 676 s with clang at `-O1`, against 2,044 s with GCC at `-Os` (Verilator's default) and the same simulation speed, on 8 cores of the shared machine at a load of 15 to 40 | `make test` |
| CPU time of one top-level mutant build | none | 34 s for m25 after the unchanged build filled the compiler cache (35 of its 39 compiler calls served from the cache), against 236 s for a whole build in eight groups with loops unrolled, on the shared machine. The generated C++ of m06, whose root header changes, compiles in 70 s with the precompiled header and 149 s without | `make mutants` |
| `make formal` with `JOBS=2` | none | 5.2 minutes (313 s) wall and 550 s of CPU time (537 s user, 13 s system) for the 11 proofs, with `nice -n 10` on the shared 8-core machine at a load of about 20. Both tasks of the `vy_rrc` proof took 63 s of CPU time with the cover traces replayed by Yosys, against 367 s when the solver wrote them, run side by side with `sby -j 1` | `make formal` |
| `.ci/run` from a clean clone with an empty HOME | about half an hour on 8 cores, and under about 150 minutes of CPU time so that 2 cores finish within 120 minutes | 19.6 minutes (1,174 s) of wall time and 122.5 minutes of CPU time (115.8 user, 6.7 system) on 8 cores with nothing else running. The run before it took 165.3 minutes of CPU time on a slower day of the same machine. No 2-core run has been tried | `.ci/run` |
| lint, elab and test alone | about ten minutes | lint and elab not measured alone. The four test suites ran side by side on coverage builds in the `.ci/run` above, the longest, the top-level cases, in 437 s. `make test COVERAGE=1 JOBS=2` from an empty compiler cache took 18.1 minutes and 2,718 s of CPU time (2,663 s user, 54 s system) with the model scripts forked from one warm process, at a load of 5 to 13, against 38.0 minutes and 3,812 s (3,720 s user, 92 s system) with one process per script, at a load of about 20, both with 623 of 623 passing and the same coverage. Run back to back at the same load, the 115 generators and 87 job-flow checks took 253 s of CPU time forked and 1,036 s as processes of their own, with the same vector files and verdicts | `make test` |
| size of the RTL | 7,000 to 9,500 lines, a guide only | 9,904 lines of SystemVerilog in `rtl/` outside `rtl/track`, above the guide, mostly because the six instances of `vy_rrc_job` in `vy_rrc` each list their 25 ports, and 2,544 in the tracker's `rtl/track` | none |
| cells of one ECN, with its selector | about 10,000 | 14,127 to 14,613 in the lanes (8,409 to 8,853 without the selector), and 14,567 for `vy_ecn` synthesized alone as its layout unit | `make synth` |
| cells of the whole design | 0.7 to 1 million | 1,337,861 cells, 280,560 um2 of cells and macros, above the target (1,570,664 before the storage of `vy_synd` and `vy_sched_tables` moved to RAM). Plain `make synth` took 21 minutes for both blocks and 5.3 GiB, beside two layouts | `make synth` |
| macros | about 280 register files and 32 RAMs | 305 `fakeregfile_128x64` (177 in the top, 4 in each lane) and 32 `fakeram_256x64` | `make synth` |
| slack of the synthesized design at 425 MHz before placement, setup at the slow corner and hold at the fast corner | at least 0 | met: setup +265.3 ps (TNS 0) and hold +1.4 ps (TNS 0) | `make synth` |
| synthesized netlist leaves reset from X with every control output known (Icarus, lanes as X stand-ins) | pass | pass | `make gate-reset-top` |
| the same with X on every data input while its valid is low | pass | pass | `make gate-reset-top` |
| each lane netlist alone leaves reset from X with its macro enables, buffer addresses and valids known | pass | pass for `vy_cnp_lane` and `vy_vnp_lane` | `make gate-reset-cnp`, `make gate-reset-vnp` |
| smoke case on the synthesized netlist, bit-exact with zero latency deviation | pass | pass, 4 of 4 packets bit-exact with 0 cycles of deviation (simulated in 82 s) | `make gate-smoke` |
| a step-2 read on the default profile and a soft step on the worn profile on the same netlist, bit-exact | pass | pass, 2 of 2 packets each, 0 cycles of deviation, simulated in 173 s and 177 s beside a layout | `make gate-soft` |
| `vy_rotate` as synthesis reads it, against the RTL | equal | equal on the whole netlist: the smoke and soft cases above pass with both rotators synthesized | `make gate-smoke` |
| `vy_vnp_lane` placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass: 18,989 cells and 4 macros on 7,087 um2, 0 unrouted nets, 0 router DRC violations, 1,102 hold buffers, setup +71.5 ps (WC) and +213.4 ps (BC), hold +69.7 ps (WC) and +13.5 ps (BC), recovery of `rst_ni` +1,165.2 and +1,111.2 ps, removal +72.8 and +155.6 ps, clock tree 239.2 to 364.3 ps at WC, 37 minutes, 6.2 GiB | `make pnr PNR_UNITS=vy_vnp_lane` |
| `vy_regs` placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the second attempt, with a hold margin of 40 ps: 9,751 cells and 5 macros on a 4,603 um2 die at 56 % utilization, 0 unrouted nets, 0 router DRC violations, 417 hold buffers, setup +37.3 ps (WC) and +204.8 ps (BC), hold +57.2 ps (WC) and +19.6 ps (BC), recovery of `rst_ni` +688.1 and +847.9 ps, removal +117.4 and +184.0 ps, clock tree 146.3 to 178.8 ps at WC, 17 minutes, 4.3 GiB. The first attempt, with the margin of 20 ps, missed hold at BC by 0.4 ps at a macro pin of the register table | `make pnr PNR_UNITS=vy_regs` |
| `vy_sel6of16` (the lane selector of `vy_ingest`, `W` = 6) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass: 6,430 cells on 1,702 um2, 0 unrouted nets, 0 router DRC violations, 86 hold buffers, setup +564.7 ps (WC) and +779.5 ps (BC), hold +76.4 ps (WC) and +8.0 ps (BC), clock tree 143.2 to 167.4 ps at WC, 10 minutes, 2.8 GiB. It has no flop with an asynchronous clear, so no recovery or removal check | `make pnr PNR_UNITS=vy_sel6of16` |
| `vy_ingest_llr` (the LLR conversion of `vy_ingest`) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the second attempt, with a hold margin of 40 ps: 27,865 cells on a 6,193 um2 die at 56 % utilization, 0 unrouted nets, 0 router DRC violations, 1,198 hold buffers, setup +484.6 ps (WC) and +763.0 ps (BC), hold +79.9 ps (WC) and +12.3 ps (BC), clock tree 202.1 to 241.2 ps at WC, 48 minutes, 7.0 GiB. It has no flop with an asynchronous clear, so no recovery or removal check. The first attempt, with the margin of 20 ps, missed hold at BC by 2.3 ps between two flops of the conversion | `make pnr PNR_UNITS=vy_ingest_llr` |
| `vy_ingest_strobe` (strobe collection, strobe-count memory and conversion control of `vy_ingest`) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass, with a hold margin of 40 ps and the hold-buffer limit of the `vy_mem` units: 6,693 cells and 6 macros on 7,667 um2 at 33 % utilization, 0 unrouted nets, 0 router DRC violations, 852 hold buffers, setup +18.8 ps (WC) and +246.4 ps (BC), hold +86.6 ps (WC) and +12.0 ps (BC), recovery of `rst_ni` +1,003.8 and +1,019.6 ps, removal +119.4 and +183.5 ps, clock tree 177.1 to 227.2 ps at WC, 25 minutes on 2 threads beside another layout, 3.5 GiB. The worst setup path runs from `job_expect_i` to `ev_o`, through the unit. The two earlier attempts, with the stock repair and with a margin of 20 ps, missed hold at BC by 3.1 ps at the output `chw_valid_o`, launched straight from a flop on a BC tree of 95 ps against the 155 ps of the port clock | `make pnr PNR_UNITS=vy_ingest_strobe` |
| `vy_rrc` placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the first layout of its current RTL: 34,523 cells on a 10,761 um2 die at 43 % utilization, 0 unrouted nets, 0 router DRC violations, 330 hold buffers, setup +28.3 ps (WC) and +210.3 ps (BC), hold +77.6 ps (WC) and +20.1 ps (BC), recovery of `rst_ni` +842.9 and +947.0 ps, removal +121.2 and +166.6 ps, clock tree 272.4 to 311.8 ps at WC, 80 minutes (59 of detailed routing on 4 threads), 10.5 GiB. The worst setup path runs from `cfg_i` to `event_o[6]`, the ended-job event | `make pnr PNR_UNITS=vy_rrc` |
| `vy_ecn` (one ECN of the check-node lane, with its selector) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the second attempt: 14,967 cells on a 3,946 um2 die at 50 % utilization, 0 unrouted nets, 0 router DRC violations, 118 hold buffers, setup +286.7 ps (WC) and +484.9 ps (BC), hold +46.3 ps (WC) and +2.1 ps (BC), recovery of `rst_ni` +1,158.8 and +1,100.3 ps, removal +108.8 and +172.9 ps, clock tree 155.7 to 193.7 ps at WC, 35 minutes, 7.3 GiB, with AO221 and AO32 left out. The first attempt, with the stock hold repair, routed clean as well and missed hold at BC by 18.2 ps | `make pnr PNR_UNITS=vy_ecn` |
| `vy_cnp_lane_pipe` (the lane's own logic: entry multiply, delay lines, buffer controls and macros, exit divide) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass, with a hold margin of 40 ps and the hold-buffer limit of the `vy_mem` units: 5,894 cells and 4 macros on 5,095 um2, 0 unrouted nets, 0 router DRC violations, 185 hold buffers, setup +148.9 ps (WC) and +214.6 ps (BC), hold +57.8 ps (WC) and +17.3 ps (BC), recovery of `rst_ni` +1,010.2 and +1,033.5 ps, removal +135.9 and +194.0 ps, clock tree 147.1 to 193.4 ps at WC, 24 minutes on 2 threads beside another layout, 3.2 GiB. Its outputs leave flops on a short tree and are held against the fixed 155 ps of the port clock. The routed tree at BC reaches those flops about 25 ps earlier than the placement estimate the repair after CTS worked on (83.9 against 109.1 ps at `fwd_ecn_b_o[13]`), so the two earlier attempts, with the stock repair and with a margin of 20 ps, missed hold at BC at that output by 21.2 and 3.9 ps. A run at a margin of 40 ps with the stock limit stopped at CTS when the repair reached that limit with 909 buffers | `make pnr PNR_UNITS=vy_cnp_lane_pipe` |
| `vy_mem_bank` (the memories of one bank of `vy_mem`) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the second attempt: 4,673 cells and 11 macros on an 11,893 um2 die at 37 % utilization, 0 unrouted nets, 0 router DRC violations, 1,084 hold buffers, setup +157.3 ps (WC) and +240.2 ps (BC), hold +48.9 ps (WC) and +47.5 ps (BC), clock tree 200.7 to 207.7 ps at WC, 17 minutes, 4.3 GiB. It has no flop with an asynchronous clear, so no recovery or removal check. The macro data pins fed straight from the inputs need chains of hold buffers, so its repairs may insert more than the stock fifth of the instances (`syn/hold_buffers.tcl`). The first attempt stopped at clock tree synthesis, where the repair reached that limit with 720 buffers and -99.8 ps left | `make pnr PNR_UNITS=vy_mem_bank` |
| `vy_sched` placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass: 22,016 cells and 14 macros on a 16,758 um2 die at 42 % utilization, 0 unrouted nets, 0 router DRC violations, 714 hold buffers, setup +98.2 ps (WC) and +261.9 ps (BC), hold +63.3 ps (WC) and +20.3 ps (BC), recovery of `rst_ni` +1,050.1 and +1,056.1 ps, removal +108.4 and +158.3 ps, clock tree 286.4 to 353.1 ps at WC, 31 minutes, 8.7 GiB | `make pnr PNR_UNITS=vy_sched` |
| `vy_mem_pipe` (the addressing and delay lines of `vy_mem`) on a 130 um square die | routed, no DRC, no negative slack at WC and BC | pass: 43,754 cells on 16,900 um2 at 41 % utilization, 0 unrouted nets, 0 router DRC violations, 12,190 hold buffers at the flops fed from its ports, setup +126.7 ps (WC) and +265.8 ps (BC), hold +72.8 ps (WC) and +29.5 ps (BC), recovery of `rst_ni` +1,089.4 and +1,082.8 ps, removal +121.7 and +157.4 ps, clock tree 321.3 to 369.3 ps at WC, 73 minutes of flow steps and 13.7 GiB. Its detailed routing was killed once at 13.8 GiB, when the machine ran out of memory beside another layout, and the run went on from its global routing. The 49 minutes of the killed routing are not in that time. Two earlier runs were stopped in detailed routing | `make pnr PNR_UNITS=vy_mem_pipe` |
| `vy_rotate_write` (`vy_rotate` at `Width` 112, `Reverse` 1, the write rotator) on a 120 um square die | routed, no DRC, no negative slack at WC and BC | pass on the second attempt, after the coarse stage stopped taking the enable: 34,397 cells on 14,400 um2 at 33 % utilization, 0 unrouted nets, 0 router DRC violations, 10,478 hold buffers, setup +245.7 ps (WC) and +269.5 ps (BC), hold +71.0 ps (WC) and +26.3 ps (BC), recovery of `rst_ni` +1,172.6 and +1,115.1 ps, removal +95.2 and +159.5 ps, clock tree 283.8 to 323.3 ps at WC, 95 minutes of flow steps, 11.0 GiB. Its detailed routing was killed once after 83 minutes, when the machine ran out of memory beside another layout, and the run went on from its global routing; those 83 minutes are not in that time. The first attempt missed setup at WC by 15.1 ps from `en_i`, the last of six units behind the abort request, to the select of every coarse-stage flop | `make pnr PNR_UNITS=vy_rotate_write` |
| `vy_rotate` (the read rotator, `Width` 166) on a 160 um square die | routed, no DRC, no negative slack at WC and BC | pass on its first layout: 62,970 cells on 25,600 um2 at 30 % utilization, 0 unrouted nets, 0 router DRC violations, 27,134 hold buffers at the flops fed from its ports, setup +340.9 ps (WC) and +623.6 ps (BC), hold +95.5 ps (WC) and +52.6 ps (BC), recovery of `rst_ni` +1,165.8 and +1,113.7 ps, removal +102.5 and +161.0 ps, clock tree 353.3 to 401.4 ps at WC, 117 minutes of flow steps (52 of detailed routing on 6 threads), 19.7 GiB, so it must be laid out with nothing else beside it on this machine | `make pnr PNR_UNITS=vy_rotate` |
| `vy_synd_out` placed and routed alone on a 32 um square die | routed, no DRC, no negative slack at WC and BC | pass on the second attempt: 1,794 cells on 1,024 um2, 0 unrouted nets, 0 router DRC violations, 44 hold buffers, setup +212.9 ps (WC) and +328.4 ps (BC), hold +58.5 ps (WC) and +8.4 ps (BC), recovery of `rst_ni` +1,081.9 and +1,059.2 ps, removal +168.8 and +214.7 ps, clock tree 118.7 to 129.9 ps at WC, 4 minutes, 1.7 GiB. The first attempt, with the stock hold repair, missed hold at BC by 8.0 ps at `pkt_done_o` | `make pnr PNR_UNITS=vy_synd_out` |
| `vy_synd_dec` placed and routed alone at 35 % utilization | routed, no DRC, no negative slack at WC and BC | pass: 9,148 cells and 8 macros on 9,355 um2, 0 unrouted nets, 0 router DRC violations, 508 hold buffers, setup +85.4 ps (WC) and +206.9 ps (BC), hold +42.1 ps (WC) and +11.9 ps (BC), recovery of `rst_ni` +1,020.7 and +1,044.8 ps, removal +107.5 and +166.7 ps, clock tree 165.1 to 256.9 ps at WC, 18 minutes, 5.0 GiB, with `end_valid_i` at the 60 % of the rest of the end decision | `make pnr PNR_UNITS=vy_synd_dec` |
| `vy_synd_acc` placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass: 24,640 cells on a 6,625 um2 die at 56 % utilization, 0 unrouted nets, 0 router DRC violations, 9 hold buffers, setup +606.1 ps (WC) and +785.7 ps (BC), hold +69.7 ps (WC) and +6.9 ps (BC), recovery of `rst_ni` +764.3 and +888.2 ps, removal +157.5 and +189.6 ps, clock tree 209.4 to 243.2 ps at WC, 42 minutes, 7.4 GiB | `make pnr PNR_UNITS=vy_synd_acc` |
| `vy_synd_prod` placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the second attempt, with a hold margin of 40 ps: 23,593 cells on a 5,285 um2 die at 56 % utilization, 0 unrouted nets, 0 router DRC violations, 2,939 hold buffers, setup +293.0 ps (WC) and +463.9 ps (BC), hold +76.8 ps (WC) and +13.5 ps (BC), recovery of `rst_ni` +1,174.5 and +1,107.8 ps, removal +97.2 and +168.6 ps, clock tree 185.4 to 212.8 ps at WC, 48 minutes, 6.6 GiB. The first attempt, with the margin of 20 ps, missed hold at BC by 2.1 ps between two flops of its hold register | `make pnr PNR_UNITS=vy_synd_prod` |
| `vy_vnp_seq` (the delay lines of `vy_vnp` and its lane controls) placed and routed alone | routed, no DRC, no negative slack at WC and BC | pass on the second attempt: 3,481 cells on a 1,006 um2 die, 0 unrouted nets, 0 router DRC violations, 192 hold buffers, setup +135.2 ps (WC) and +189.3 ps (BC), hold +40.6 ps (WC) and +10.8 ps (BC), recovery of `rst_ni` +1,113.6 and +1,072.3 ps, removal +144.1 and +207.7 ps, clock tree 130.5 to 146.9 ps at WC, 5 minutes, 2.0 GiB. The first attempt, with the stock hold repair, missed hold at BC by 11.5 ps at a flop output | `make pnr PNR_UNITS=vy_vnp_seq` |
| `vy_cnp_seq` (the sequencer of `vy_cnp` and its lane controls) placed and routed alone on a 32 um square die | routed, no DRC, no negative slack at WC and BC | pass on the second attempt: 2,656 cells on 1,024 um2, 0 unrouted nets, 0 router DRC violations, 71 hold buffers, setup +37.9 ps (WC) and +308.6 ps (BC), hold +57.1 ps (WC) and +5.5 ps (BC), recovery of `rst_ni` +925.9 and +983.1 ps, removal +168.8 and +212.1 ps, clock tree 118.4 to 130.8 ps at WC, 5 minutes, 1.9 GiB. The first attempt missed setup at WC by 73.5 ps from `v2c_valid_i` to the exit coefficient, with the net split 67/33, and hold at BC by 16.0 ps. The split is now 60/40 | `make pnr PNR_UNITS=vy_cnp_seq` |
| every unit of `PNR_UNITS` placed and routed, the decoder by its 19 units and the tracker whole | routed, no DRC, no negative slack at WC and BC | all 20 pass, run one at a time: the 19 units of the decoder (rows above) and `vy_track`. `vy_cnp_lane_pipe`, `vy_ingest_strobe` and `vy_track` were laid out on the final RTL, settings and checks. The other 17 were laid out on the same RTL and settings before the check of clocks, port delays, unconstrained endpoints and parasitics joined `syn/pnr_sta.tcl`, and were not laid out again. Plain `make pnr` was not run from end to end, and its steps add up to about 14 hours | `make pnr` |

The design is larger than planned. The whole design was synthesized on its final
RTL, and on that netlist the smoke case, a step-2 read on the default profile and soft
steps on the worn profile pass bit-exact with zero latency deviation, and the reset
checks pass. Every layout unit of `make pnr` passes, 17 of them from layouts made
before its last check was added (see the last row and the known issues). The
selector proof at 16 candidates does not finish.

## Read-reference tracker

`vy_track` is the decoder's first companion block, built and tested in this
repository but usable alone. It keeps a read-reference offset for every page type of
every NAND block, moves it towards the valley between the cell-voltage distributions
that the strobe pages of each soft read show, watches each page's error level from
the decode results, and serves the strobe offsets of the next read to the channel
controller, one lookup a cycle. Its top is `vy_track`, its file list
`rtl/vy_track.f` and its register header `include/vy_track_regs.h`. It shares
`rtl/common` with the decoder and nothing else, and its `ID` register reads
`0x5654_0100`.

```
 s_axis_sense strobe pages      res_* decode results   ev_* erase events
        |                              |                     |
  +-----v---------+  valley op   +-----v---------------------v--+  alarms   +--------------+
  | vy_track_sense|------------->|        vy_track_pipe         |---------->|vy_track_alarm|
  | prev-strobe   |              | slot arbiter, sweep, 4-stage |           | 16 entries   |
  | buffer, gaps, |              | read-modify-write, forwarding|<--pop-----+------+-------+
  | valley fit    |              | main table 2,048 x 112 bits  |                  |
  +---------------+              +--------------+---------------+                  |
                                                | copy writes                      |
  lk_req_* ---->+-----------------+             |               +------------------v--+
                | vy_track_lookup |<------------+               |   vy_track_regs     |<--- s_axil
  lk_rsp_* <----| copy 2,048 x 44,|                             | config, counters,   |---> irq_o
                | FIFO of 8       |                             | table window        |
                +-----------------+                             +---------------------+
```

- Strobe pages on a 128-bit AXI4-Stream with a header per beat: the popcount of each
  beat's XOR with the previous strobe gives the cells in every gap. A 7-strobe read
  places the valley at the vertex of a parabola fitted to its six gap counts, and a
  3-strobe read, or one with an empty gap, at the middle of the emptiest run of gaps.
  Every fault of a read drops it, counts it and raises the error interrupt.
- One operation a cycle on one word per block (valley, decode result, erase, firmware
  table access, alarm pop, sweep), in fixed slots, so every write-back cycle follows
  from the acceptance cycle and nothing waits inside the block.
- Damped, rounded and clamped offset moves with twice the gain for the first three
  reads of a cold field, a confidence count, an error level with 4 fraction bits and
  ERR_HIGH/ERR_LOW hysteresis, LIMIT, TRACK and FAIL alarms.
- Lookups at one a cycle with a fixed latency of 4 cycles, a response FIFO with
  credits, and a rule in port cycles for which operations a lookup sees.
- AXI4-Lite registers with an indirect table window for save and restore, counters and
  interrupts. A sweep writes the default word into every block after reset and on
  command.

The documents are `doc/track_interface.rst`, `track_specification.rst`,
`track_microarchitecture.rst`, `track_verification.rst` and `track_model.rst`.

### Measured results of the tracker

The test, coverage, formal and mutant figures come from the same `.ci/run` as the
decoder's. The tracker's cases are in `dv/tests/cases/track`.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| clock | one clock at 425 MHz on ASAP7 | one clock (`clk_i`), met after synthesis, before placement: setup +740.5 ps (TNS 0) at the slow corner and hold +14.5 ps (TNS 0) at the fast corner. The write data of the previous-strobe buffer pass through a gate with their valid, because straight from the beat flops they changed 48.6 ps after the edge, inside the 50 ps hold of the macro's data pins | `make synth SYNTH_TOP=vy_track` |
| cells without the macros | about 20,000 to 40,000 | 28,710 on 17,400 um2 with the macros, 9,255 of them in `vy_track_sense`, whose valley fit added about 6,200 | `make synth SYNTH_TOP=vy_track` |
| tables | about 320 kbit in 1R1W macros | 50 `fakeregfile_128x64`: 32 for the main table (2,048 x 112 bits), 16 for the lookup copy (2,048 x 44) and 2 for the previous-strobe buffer (72 x 128) | `make synth SYNTH_TOP=vy_track` |
| lookups | one a cycle, fixed latency of at most 8 | one a cycle with every other port loaded (`full_load_lookups`), latency 4 cycles with ready high, every response checked to the cycle | `make test` |
| strobe pages | one beat a cycle | one beat a cycle, the input never stalls while enabled | `make test` |
| self-checking cases against the tracker model, from random initial state with assertions on | all pass | 40 of 40 cases at 2,048, 64, 5 and 1 blocks, 37 of 37 port-level cover points, and every cycle coincidence that a case lists as an aim | `make test` |
| closed tracking loop in RTL | every read on the offsets of its own lookup | `closed_loop_drift`: 1,152 soft and hard reads of four blocks over 36 retention steps of the drifting channel, the soft reads at step 2 and step 1 in turn, each on the strobes of a lookup answered by the RTL and checked against the model, offsets moved from 0 to between -13 and -29 | `make test` |
| tracker model's own tests | all pass | 146, in the model suite | `make test` |
| reset in mid-traffic, a short first reset, and an access on every port in the first cycle after reset and after the sweep | pass | pass (`reset_traffic`, `reset_short`, `sweep_valley`) | `make test` |
| line and branch coverage of `rtl/track` | 90 % each | lines 95.8 %, branches 92.8 % (95.9 % and 93.0 % with the shared units it uses) | `make coverage` |
| formal proofs | pass | no lost update through the forwarding of `vy_track_pipe` (4 blocks, k-induction at depth 10), lookup responses in order with none lost or duplicated under any back-pressure, alarm queue without loss or duplicate short of its overflow | `make formal` |
| deliberate test mutants of the tracker killed | 30, half in control logic | 30 of 30 (15 control, 15 datapath) | `make mutants` |
| distance of the tracked offset from the error-minimizing offset, from the fourth soft read on, SNR 13 dB and 22 dB | at most 4 units | 13 dB: 4 (lower), 4 (middle), 3 (upper); 22 dB: 0, 0, 5 | `make track-quality` |
| excess bit errors of a read at the tracked offset | at most 10 %, none over a clean optimum | 13 dB: 45.5 %, 18.5 %, 14.7 %; 22 dB: 0 %, 0 %, and the upper page has errors in 8 reads where the optimum has none | `make track-quality` |
| soft reads to meet both from a cold start | at most 3 | 13 dB: never (lower), 12 (middle), 7 (upper); 22 dB: 1, 1, never | `make track-quality` |
| bit errors at step 24, tracked / error-minimizing / an offset per reference, 13 dB | reported | 39.9 / 37.6 / 37.6 (lower), 174.9 / 170.8 / 81.9 (middle), 403.2 / 393.5 / 166.1 (upper) | `make track-quality` |
| tracking-quality run | none | 9 of 18 targets missed, 62.8 s on 3 jobs | `make track-quality` |
| netlist leaves reset from X with every control output known, through the reset sweep and the first access on every port | pass | pass, 2,089 cycles through the sweep and 137 cycles of accesses after it, 0 errors | `make gate-track-reset` |
| a tracker case on the synthesized netlist | pass | `full_load_lookups` passes against the model, 6,300 cycles | `make gate-track-smoke` |
| `vy_track` placed and routed whole, with the board-facing port constraints | routed, no DRC, no negative slack at WC and BC | pass on the final RTL, at 40 % utilization with macro halos of 3 um: 58,741 cells and 50 macros on a 44,964 um2 die, 0 unrouted nets, 0 router DRC violations, 6,431 hold buffers, setup +251.1 ps (WC) and +641.7 ps (BC), hold +57.0 ps (WC) and +22.7 ps (BC), recovery of `rst_ni` +728.5 and +1,243.9 ps, removal +168.4 and +89.5 ps, clock tree 317.6 to 508.1 ps at WC, 105 minutes of flow steps on 4 threads (82 of detailed routing), 18.4 GiB. The worst setup path runs from `rst_ni` to `s_axil_awready_o`. Two runs at 30 % utilization with halos of 4 um, on a 245 um die with 980 mm of global wiring, passed global routing (setup +17.8 ps, hold +20.1 ps) but ran out of the machine's 24 GiB in the first pass of detailed routing: on 4 threads the router was killed at 24.3 GB, and on 2 threads it reached the same size and stalled, and was stopped after 85 minutes. Earlier runs at 30 % with halos of 2 um were stopped in the hold repair after global routing | `make pnr PNR_UNITS=vy_track` |

The tracker meets its budgets of clock, cells, tables and lookup rate, every case
passes, its netlist passes both gate-level checks, and its layout passes. Its tracking
quality misses 9
of the 18 targets of the Tracker specification, after the run-midpoint estimator and
the fitted valley that replaced it (see the known issues).

## Known issues

- The design is 1,337,861 cells in `make synth` against the planned 0.7 to 1 million.
  The 16 `vy_cnp_lane` instances take 745,040 (about 43,600 in their three ECNs with
  their selectors and 2,981 in the lane's own logic and buffer wrappers each), the 16
  `vy_vnp_lane` 270,672 and the rest of the top 322,149, of which about 95,000 are the
  sixteen lane selectors of `vy_ingest`. Before the storage of `vy_synd` and `vy_sched_tables` moved
  to RAM the design was 1,570,664 cells.
- The write mask of `fakeregfile_128x64` is driven active high, as the simulation
  model reads it. Neither the LEF nor the Liberty file of the platform states its
  polarity.
- The decoder is laid out by its units, because it is past 40,000 cells:
  `vy_cnp` by `vy_ecn`, `vy_cnp_lane_pipe` and its sequencer `vy_cnp_seq`, `vy_vnp` by
  its lane and its sequencer `vy_vnp_seq`, `vy_ingest` by its lane selector and its two
  submodules, `vy_mem` by one bank, `vy_mem_pipe` and its two rotators, and `vy_synd`
  by its four submodules, so every cell of the design belongs to some layout unit.
  Every unit and the tracker pass, but 17 of the decoder's units were not laid out
  again after the check of clocks, port delays, unconstrained endpoints and parasitics
  joined `syn/pnr_sta.tcl`. The constraint part of that check passes on the floorplan
  of each of them, and their RTL and settings have not changed since their layouts.
  They ran on 2 to 6 threads where plain `make pnr` takes one per core. A rerun of
  `vy_cnp_lane_pipe` on its old settings on 2 threads gave the same hold miss, to the
  0.1 ps and on the same output, as a run on 8, but no other unit was compared across
  thread counts. `vy_rotate` and
  `vy_track` take 19.7 and 18.4 GiB, so on this machine each must run alone.
- The SDC sets no driving cell on the inputs and no load on the outputs, so every port
  of every layout is timed with an ideal input slew and no output load. WC and BC are
  timed on one extraction of the routed wires, and the router's DRC count is read
  before the fill steps, which add no wires.
- The port budgets of the layout units in `syn/constraint.sdc` rest on things that
  only a layout of the whole decoder would check, and none has been run. They leave
  nothing for the wires between units at the top. The ports of a unit that are ports
  of the block are timed against the unit's own clock port, so the clock tree from the
  block's port to the unit counts as zero there. The reset distribution at the top
  must reach every unit no later than 20 % of the period after the clock tree does,
  and no run builds or times it, so the release of `rst_ni` is timed only from each
  laid-out unit's own port to its flops, and not at all in a unit that has not been
  laid out under these budgets.
  The virtual clock of the unit ports has one source latency, 155 ps, between the
  trees of the units at WC and at BC, so a unit whose own tree is shorter launches its
  outputs before the edge its neighbours assume and must hold them with its own hold
  buffers (`vy_cnp_lane_pipe` and `vy_ingest_strobe`), and with a
  minimum input delay of 0 an input that feeds a macro directly must be held by the
  unit's own repair, with chains of hold buffers (1,084 in `vy_mem_bank`). The chains of
  combinational paths through several units were traced by hand and are checked
  against the RTL by `make budget-check`. The longest, an abort request from `vy_regs`
  through `vy_rrc`, `vy_sched`, `vy_vnp_seq` and `vy_cnp_seq` to `vy_cnp_lane_pipe`,
  leaves about a sixth of the period to each unit, and only a register in the RTL
  would shorten it.
- `make budget-check` lists 25 paths that get less than the equal share of their
  chain, because a budget covers a whole bus or a port on several chains. `dec_end_o`
  of `vy_sched` has one budget of 40 % for the whole bus, which suits the bits that
  pass on the abort. Its other bits leave `vy_rrc`, `vy_synd_dec` and `vy_synd_out`
  20 % on their paths to the next unit where a chain of three allows 33 %, and 40 % at
  their flops where 50 % is due, and `corrected_i` of `vy_synd_out` at 80 % leaves 20 %
  on that chain as well. `ev_o` of `vy_ingest_strobe` keeps the default 50 %, which
  leaves its paths from the configuration and job state 25 % where 33 % is due.
  `event_i[3]` of `vy_regs` at 80 % leaves 20 % where 35 % is due, and `event_i[4]`,
  the late response, which depends on the response and the input side only, 20 %
  where 25 % is due. `pkt_done_o` of
  `vy_synd_out` leaves the path from `m_axis_tready_i` 20 % where 23 % is due, and
  `v2c_valid_o` of `vy_vnp_seq` at 40 % leaves the squash 10 % where the six units of
  the abort chain allow 17 %, as the comment in the SDC intends. `cfg_o` of `vy_regs`
  launches its other bits with 25 % where 33 or 50 % is due, and `rd_edge_o` of
  `vy_mem_pipe`, `ret_o` of `vy_sched` and `v2c_edge_o` of `vy_vnp_seq` with 33 % where
  50 % is due. The layouts of the units are checked against these shares as they are.
- `.ci/run` took 122.5 minutes of CPU time in its last run, but 165.3 minutes in the
  run before it on the same machine, whose speed varies by a third from day to day.
  Above 150 minutes a 2-core machine may not finish it within 120 minutes, and no
  2-core run has been tried. No part of the run has been cut to fit.
- `.ci/run` installs the newest `galois`, `pytest` and NumPy, so a later release can
  change what the model sees. The model reads only the field's tables and its
  polynomial's coefficients from `galois`.
- `vy_rrc` meets setup at WC by only 28.3 ps, from `cfg_i` to the ended-job event
  `event_o[6]`. The event is a segment of the abort chain, which runs from `vy_regs`
  through `vy_rrc`, `vy_sched` and `vy_rrc` again to `vy_regs` or `vy_ingest_strobe`
  in one cycle, so each of its five segments gets 20 % of the period and the wires
  between the units get nothing (see above).
- The check-node lane (46,565 cells) is laid out by its parts, `vy_ecn` and
  `vy_cnp_lane_pipe`, because four runs of the whole lane never finished. Each part's
  layout covers every instance of it, but no layout joins the three ECNs and the pipe
  of one lane, so the wires between them are timed only in `make synth`.
- `vy_sched` and `vy_ecn` leave AO221 and AO32 out of their netlists through
  `DONT_USE_CELLS`, because those cells' five input pins on adjacent M1 tracks carried
  most of the M2 end-of-line keep-out of `vy_sched` (42 % and 15 % of the markers after
  two router passes, on 15 % and 5 % of their instances, against about 1 % of other
  cells, 68 % of them in the band between the two macro rows and only 6 at macro
  edges). The same list is not applied to the whole design in `make synth`, so the
  synthesized netlist and these two layouts use slightly different cells. The list
  repeats the platform's own entries and must follow them if the platform changes.
- The selector proof (`sel/sel6of16_full`) does not finish at 16 candidates within ten
  minutes with any solver or value width tried, so it is listed in `FORMAL_KNOWN_FAIL`
  and left out of `make formal`. The selector contract is proved at 7 candidates, and
  the ECN invariants are proved at full size with the selector replaced by that
  contract. At 16 candidates the contract is checked in every check-node simulation.
- The model is too slow for every generator to run in seconds. `worn_latency` takes
  about two minutes (134 s in the CI run), because it decodes about 2,900 candidate
  codewords to find its failing one.
- Mutants m17 (the reset value of `s2_last_q` in `vy_synd_acc`) and m19 (`v2c_we` in
  `vy_cnp`) are killed only by an assertion. No port shows m17's difference, and the
  line of m19 feeds only the assertion that compares the early buffer controls of
  `vy_cnp` with the registered ones. The rows stay, because rows are never redrawn.
- Random job-flow traffic does not pin the read timers to the cycle. Moving the
  conversion stall by one cycle changes no outcome in `flow_dunlin`, `flow_grosbeak` or
  `flow_jackdaw`, so only `race_timer_freeze` checks the freeze of a timer by another
  job's page loads and conversion at its exact expiry cycle.
- Jobs that end in the same cycle by different causes are aimed at by the nine
  `same_end_*` flow cases, in pairs and threes of BAD_PROFILE, TIMEOUT, READ_ERROR,
  INPUT_ERROR and ABORTED, and by an abort of every job. Their cycles are set for the
  current setup and testbench choices, so a change to either fails them until the
  cycles are set again. They aim INPUT_ERROR only as the end of a short step-1 read
  and ABORTED only on a job that waits for its read. The directed scripts
  `same_end_abort_decode` and `same_end_abort_queued` end a decode stopped by an
  abort, and a page discarded while it waits for the core, each once together with
  TIMEOUT and BAD_PROFILE and once with READ_ERROR and INPUT_ERROR, and
  `race_abort_turn` ends a discarded loading read together with TIMEOUT. A converting
  read is discarded together with another cause only by chance.
- A loading job whose abort mark is set in the cycle of its timer expiry ends ABORTED
  at the discard (`race_abort_expiry`), and from the cycle after its mark it takes no
  turn of the timers. `race_abort_turn` moves the discard to two cycles after the
  mark, behind a complete read, with the limit reached in the mark cycle and in the
  two cycles after it, and has a waiting job of a higher tag expire in the cycle after
  a loading job's mark, a turn the marked job would otherwise have taken. The port
  shows that turn only to a `CNT_TIMEOUT` read aimed at the cycle, because the status
  beat of the waiting job follows the marked job's beat in the same cycle either way.
  No case gives a marked job's turn to another job while a complete read holds back
  the discard, because that needs an abort of every job, which ends the waiting job
  too.
- No case puts an input error between an abort mark and the discard. Only the first
  beat of another read's page can show one there, because the input stalls in the
  discard cycle, and the job-flow model then ends the job ABORTED at the discard and
  keeps the input stall of the cycle in which that beat waits. No case aims a mark at
  a step-1 page of a single beat either, whose TLAST shows a wrong length on its first
  beat and leaves the job waiting, like a first page out of order.
- `race_input_error` and `race_input_error_kinds` make an input error meet an error
  response and a timer expiry of its job in one cycle, for TLAST of a short page, the
  first beat of another read's page, a strobe out of order and a header change. Only
  the first two are also run with the response one cycle earlier and the expiry one
  cycle later.
- The rules where a request or a page meets a request handshake or the queuing cycle
  Q are aimed at by directed cases only, and the random flow cases make these events
  meet only by chance. A job ends in Q, set by the closing response, by an abort mark
  (`race_queue_end`) or by a `WAIT_LIMIT` or `READ_TIMEOUT` expiry
  (`race_queue_timer`), and in Q set by a cancelled request that leaves the head by an
  abort mark (`race_queue_cancel`). An error response (`race_rsp_handshake`) and a
  good one (`race_rsp_good`) come in the handshake cycle, and the first beat of a
  step-1 page is taken from two cycles before the handshake to one cycle after it
  (`race_page_early`, `race_page_request`).
- The Interface document says that a profile is committing up to and including the
  cycle in which its commit ends. The job-flow model (`profile_slots`) knows that cycle
  only as the window between two `PROF_STATUS` reads (see below), so it accepts either
  response or outcome for a write, commit or job creation there.
- The run of status-only beats that holds a decode's end decision is checked through
  the port: a decision one cycle off shows only in its first payload beat, which the
  output register may hold back, and in the status-only beats placed around it. The
  top-level assertions `a_status_only_first` and `a_held_end_taken` check the run
  itself in every case. The bound of one decode packet ahead of a status-only beat is
  checked in the flow cases and the two `status_only_backpressure` cases. The 32-load
  limit of the run is reached at the top level only in the two paced
  `status_only_run_limit` cases, with BAD_PROFILE jobs under ready high 2.5 % of the
  time and with one-beat INPUT_ERROR jobs under ready held high, and each fails unless
  the model counts its runs ended by the limit. No random flow case reaches the limit,
  and no run at the limit is made of TIMEOUT, READ_ERROR or ABORTED beats.
  `status_only_run_limit_short` switches output ready at fixed cycles, so a change of
  the decode timing can make it fail on that count and need new cycles. The proof
  `synd/synd_out` checks `obuf_free` against the run at the ports of `vy_synd_out`,
  low in the run, high after it and whenever no decode packet is pending, and the end
  of the run by H + 32 with ready held high. The proof `synd/held_end` joins
  `vy_sched_ctrl` to `vy_synd_out` and shows that a held decision is taken in the
  first cycle after the run, and by H + 33 with ready held high. Both proofs take a
  beat as queued from its handshake into `vy_synd_out`, which equals the queued time
  of the Interface document (from E + 4) only because `vy_rrc` hands a beat over in
  E + 3 at the earliest. No proof covers that hand-over time, which the top-level
  assertion `a_status_only_cycle` checks in simulation, and `held_end` reads from
  `vy_sched_ctrl` whether an end decision emits a packet.
- Profiles written during traffic are covered in the flow cases only by `flow_shrike`,
  `flow_wryneck`, `flow_kestrel` and `flow_dipper`, whose writes are placed between
  chosen jobs or aimed at chosen cycles. The other flow cases rewrite slots 2 and 3,
  which none of their jobs names, so their writes are never refused. The job-flow
  model takes the end of a commit from the trace, between the last `PROF_STATUS` read
  that shows it busy and the first that shows it done, because the Interface document
  bounds a commit only by 20,000 cycles. A job created between those reads may end
  BAD_PROFILE or decode, and its packet decides. The three responses that the
  Interface document fixes in Profiles (a table write executed in the cycle in which
  the status beat of a job of its slot is accepted, SLVERR; a write of `PROF_COMMIT`
  with bit 0 clear, the response of a commit; a write of `PROF_STATUS` or
  `PROF_TIMING`, OKAY) are all aimed at only by `flow_kestrel`, on slot 1 of the
  default profile and at the status beats of decode packets. `flow_dipper` aims the
  first of them at status-only beats as well, with `PROF_DEG` writes at the handshakes
  of two aborted jobs on slot 1 and with a `PROF_DEG` and a `PROF_ENTRY` write at those
  of two jobs on slot 2 that ended BAD_PROFILE. No case aims a table write at the status beat of a job that ended
  TIMEOUT, READ_ERROR or INPUT_ERROR, and no `PROF_ENTRY` write held by a waiting read
  executes in a status handshake.
- The end of a commit is known only between two `PROF_STATUS` reads, so the job-flow
  model judges `COMMIT_DONE` and `COMMIT_ERR` only at reads that see that window whole,
  and a W1C clear that executes inside it leaves the bit unjudged. The Interface
  document ties the end of a commit to no port event. It says only that the end reaches
  `IRQ_STATUS`, `PROF_STATUS` and `PROF_TIMING` in the same cycle, so an `IRQ_STATUS`
  read inside the window that shows the bit could narrow the window, but the model
  takes it from the `PROF_STATUS` reads alone. The Interface document gives the error
  field of `PROF_STATUS` only after a failed commit. The model expects 0 after a good
  commit, as `VY_COMMIT_OK` of the register header says, keeps a code until the next
  commit ends and does not judge the field while a commit may run. A `PROF_ENTRY` read
  that waits for the commit engine is placed by its RVALID, and the model checks only
  that it waits while a commit may still run and for at most one walk of 144 cycles,
  because the Interface document does not say in which cycles the commit holds the
  table's read port. Only `race_commit_read` makes such a read wait and hold a write.
- The job-flow model judges the value of every register read. A read-write register
  must return the last word written in an earlier cycle, the setup's word or its reset
  value. The flow cases read these registers only after a reset (`CTRL` in the first
  cycle after it), and only `race_axil` makes a read meet a write in one cycle, for
  `READ_TIMEOUT`. `READ_TIMEOUT` and `WAIT_LIMIT` are read back in all 32 bits,
  because the Interface document gives them no narrower field, but no case writes
  either above 16 bits.
- The exact cycles of status-only beats and read requests are checked on every beat
  and request of the `flow_*` cases and of all 65 `jobs_*`, `race_*` and
  `same_end_abort_*` cases, which
  leave a port trace for the job-flow checker. `race_axil` and `race_commit_read` have
  no job, so there the checker judges the register accesses alone.
  `doc/verification.rst` lists them.
- The channel page of a job aborted during its conversion is free again in the cycle
  after the mark, as the Interface document says, but no port shows that cycle, because the
  next read can only complete after the conversion has read the strobe-count memory.
  Only the case of a page that waits for the core is checked (`race_abort_queued`).
- `.ci/run` takes 121.6 minutes of CPU time, 19 % under the limit that lets 2 cores
  finish in 120 minutes, but no 2-core run has been tried. The model scripts of the
  top-level runner and the mutant runner fork from one warm Python process, which
  holds the thread pools of NumPy and its compiled kernels at the fork; no run has
  hung, but nothing proves it cannot. Building the lanes and `vy_sel6of16` as separate
  Verilator blocks was measured and rejected, because it made a build of `tb_top` cost
  444 s of CPU against 236 s. A mutant probe that adds a register still misses the
  compiler cache on most files. The suite time-outs (900 s for a check-node build,
  1,200 s for the model suite) were reached on this machine under a load of 20 to 40
  from other runs.
- The reset check of the top netlist replaces the 16 + 16 lane netlists by stand-ins
  that drive X on every output, because the whole netlist would need about 17 GB in
  Icarus. A pass holds for the full netlist, because a stand-in is never more known
  than the real lane. Each lane netlist is checked alone from X, with its macro
  enables, buffer addresses and ECN valids known after reset and its data outputs
  known once one operation has written them. The lanes have no control output, so
  nothing is checked at a lane's ports before that operation. The top is also run with
  X on every data input while its valid is low and on WSTRB, and passes. X on the
  valid and ready inputs and on the data inputs of a lane is not tried, and no decode
  runs on the netlist, so the lanes' data reaching the top's control during a decode
  is checked only by `make test` on the RTL.
- The tracker misses 9 of the 18 tracking-quality targets of the Tracker
  specification (see its results table), after two estimators. It takes the valley
  from a parabola fitted to the six gap counts of a soft read. At 13 dB this meets the
  distance target (4, 4 and 3 units on the lower, middle and upper page), but a read
  at the tracked offset is still 45.5, 18.5 and 14.7 % over the errors at the
  error-minimizing offset, so the excess and soft-read targets are missed. At 22 dB
  the upper page lands 5 units off and has errors in 8 reads where the best offset has
  none. Seeds 2 and 3 of the channel miss 7 and 10 targets. Most of these misses are
  beyond any estimator that sees only the strobe pages. With the seven strobes centred
  on the error-minimizing offset itself and a parabola fitted to the true bit errors
  at those offsets, which only the corrected page could give, the distance or excess
  target is still missed in 114 of 504 reads (3 seeds, 8 pages, 21 reads) on the
  13 dB lower page, 10 on the middle page and 48 on the 22 dB upper page, and reading
  the 13 dB lower page at its noise-free optimum misses in 62 of 168 reads. Every read
  sees the same cells, so smoothing over reads only adds lag, and `GAIN` 4, `GAIN` 8
  and the doubled gain of a cold field give the same misses. The 13 dB upper page is
  the one miss that a better estimator might close, since the same oracle misses
  there in only 2 of 504 reads. These oracle runs were made with scratch scripts on
  the model and are not part of the repository.
- The cold-start gain rule costs nothing measured, but no run shows a case where it
  helps.
- Near either end of the offset range a lookup saturates two strobes of a soft read
  to the same offset, and the sense input drops every such read, so a field stored at
  -112 or below (or 111 or above) at step 2 is never moved again. The Tracker
  interface leaves it to firmware to keep its limits and table writes inside that
  range, and the lookup is unchanged.
- The tracker's layout needs 18.4 GiB, almost all of it in detailed routing, and at
  30 % utilization it did not fit in the 24 GiB of this machine. Its clock tree reaches
  the 50 macros up to 190 ps later than the flops that write them, so the repair after
  CTS inserts about 6,400 hold buffers.
- No tracker input is driven to X, because Verilator gives an explicit X one value for
  the whole run, so the cases drive a fresh random value on every idle payload and
  unused bit instead, and X spreading through the RTL is checked only on the netlist
  by `make gate-track-reset`. The tracker's cover points are counted at the ports.
- `closed_loop_drift` is only as right as the model: a misreading of the specification
  shared by the model and the RTL would pass it. Its page type 3 reads a second upper
  page, because the channel is TLC. The tracking targets are measured on the model
  alone.
- The aims of the tracker cases (the cycle coincidences each directed case must hit)
  are counted on the model's own event log, so they hold the stimulus to the cycles
  of the interface as the model reads it. A wait on a mark of the register thread is
  exact only from about 4 cycles after its access, so the cases place register
  accesses next to stream events by waiting on the stream's mark.
- The gate-level tracker case runs at the default `Blocks` of 2,048 only, because the
  netlist is synthesized at that size, and the gate-level checks use zero-delay
  models.
- The tracker's proofs name internal registers of the units (`count_q`, `credits_q`,
  the stage registers of the pipe) to close their induction, so renaming one breaks its
  proof.
- The runners reuse a Verilator build when its stamp matches the command, the make
  variables and the digest of every file Verilator read in the last build. The
  compiler version is not in the stamp, and a new file that shadows one already read
  on an include path is not noticed.
- Stall rule 2 of the specification never binds, because rule 1 for the same row one
  iteration back is always 3 cycles stronger, so its line in the commit engine is
  waived from coverage.
