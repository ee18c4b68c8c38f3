Verification
============

Every expected value comes from the transaction-level model in ``dv/model``, which is
written from the Decoder specification and the Interface document without reference to the RTL.
The model has a bit-exact fixed-point mode, which the RTL must match on every output
bit, and a floating-point EMS mode for the accuracy study. It also computes the
schedule (stalls, T_iter) and the latency of every packet.

Suites
------

===========  ====================  ====================================================
make target  suite                 what it checks
===========  ====================  ====================================================
test-model   ``dv/model/tests``    GF(16) tables against galois, encoder (H c = 0),
                                   profile properties, stall algorithm, ECN invariants,
                                   noiseless decodes
test-cnp     ``dv/cnp_tb``         ``vy_ecn`` and ``vy_cnp`` bit for bit against the
                                   model's ECN and check-node functions, with exact
                                   output cycles, degree changes and squash
test-top     ``dv/tb``             the whole block against the model: every packet bit
                                   for bit, one packet per job, latency with zero
                                   deviation while output ready is high
===========  ====================  ====================================================

``make test`` runs all three and prints one combined count. The top-level testbench
is module based: an AXI4-Lite master, a channel-controller model that serves strobe
pages from vector files with random delays, and an output sink with random
back-pressure, ready held high, or ready held low for every beat or for status beats
only. Every run starts from random initial state (``+verilator+rand+reset+2``) with
assertions on.

Running the suites
------------------

``dv/run_tests.py`` starts the three suites at the same time and prints the output of
each one whole when it ends, followed by its count and wall time. The model and
check-node suites run at a lower priority (``nice`` 5), because the top-level suite
takes longest. The last line is the combined count, and the exit code is non-zero
when any test failed. A suite that times out, crashes or prints no count line is
counted as a failure.

The top-level runner ``dv/tb/run_top.py`` builds ``tb_top`` once with Verilator and
runs every case on that binary. The build runs beside the case generators, so the
model writes the vectors while the C++ compiles, and the generators run at a lower
priority so that they do not delay the build. The generators and the job-flow checker
are not started as new Python processes. They are forked from one process
(``dv/model_pool.py``) that has imported the model and had galois compile its GF(16)
kernels once, because that start-up takes about 6 s of CPU time, more than the model
work of most cases. Each child runs its script as ``python3`` would, with its own log,
time-out and exit code, and a server that cannot start or dies fails every case that
waits on it. ``make mutants`` makes its top-level vectors and runs the checker the
same way. Generators and simulations share a pool
of ``--jobs`` slots (see below for its size). The
longest cases go first, by the generator and simulation times of the previous run
kept in the build folder. Without them, a generator is ranked by the codewords of its
case file, where a listed job counts ten times because the model searches for its
codeword, and a simulation by the size of its vectors. Each case prints one line when
it ends, with the testbench summary and the times of its generator and simulation. A
case that fails, times out or prints no ``PASS`` line is a failure. Cases given with
``--known-fail`` are reported as known failures and do not fail the run. A name given
as ``NAME=REGEX`` counts as a known failure only when the output of its simulation,
followed by that of its checker, matches the regular expression, and otherwise it
fails, so a known failure cannot hide a new fault. The checker of such a case runs
even after its simulation has failed. The
check-node runner ``dv/cnp_tb/run_cnp.py`` generates its vectors while it builds
``tb_ecn`` and ``tb_cnp``, and then runs its tests on the same pool size.

The critical path of ``make test`` is the Verilator build of ``tb_top`` followed by
the simulation of ``random``.

Every runner sizes its pool to the machine. It takes one job per core (``nproc``), or
fewer when ``MemAvailable`` in ``/proc/meminfo`` gives less than 1 GiB per job, and
``JOBS=N`` on the make command line sets the pool instead. ``make formal`` counts 2 GiB
per job and runs up to four proofs at once, sharing the jobs among the tasks of each
(``sby -j``), and ``make mutants`` counts 1.5 GiB per build. Every runner also compiles
through ``ccache`` when it is installed, with the cache in ``CCACHE_DIR`` (the runner's
build folder unless it is set). A rebuild then reuses every generated C++ file that a
change left the same. The mutant builds are laid out for the cache (see below), so a
mutant recompiles only the few generated files that its change touches.

Continuous integration
----------------------

``.ci/run`` installs what the machine image lacks, which is ``ccache`` and clang 19
from Debian and galois and pytest from PyPI, and sets ``CCACHE_DIR`` to
``build/ccache`` because CI runs with an empty home folder. It then runs ``make lint
elab test coverage formal mutants COVERAGE=1`` and prints its wall and CPU time. With ``COVERAGE=1`` the suites run once, on coverage
builds, and ``make coverage`` reports on their data. ``make mutants`` comes last and
builds the top-level testbench once per top-level row and probe (the Mutation testing
document describes it). The run has to end within the 120 minutes that CI allows on
a 2-core machine, so its CPU time must stay well under 240 minutes.

The Verilator builds compile their C++ with clang when it is installed, and with GCC
otherwise. The testbenches of ``make test`` use ``-O1``, and the mutant builds, which
run one short case each, use ``-O0``. Code that runs once (constructors and initial
values) is always compiled at ``-O0``. We chose the levels by building the coverage
build of ``tb_top`` each way and running cases on the binaries, with ``/usr/bin/time
-v`` on the shared 8-core machine. The load of other work there was 15 to 40, which
inflates CPU time by up to 2.5 times, so the simulations below were run side by side
at the same moment and the builds two at a time with four compile jobs each.

===================================  ==============  ====================================
C++ compiler and level               build, CPU      ``flow_linnet`` simulation, CPU
===================================  ==============  ====================================
GCC ``-Os`` (Verilator's default)    2,044 s         106 s
GCC ``-O1``                          935 s           108 s
GCC ``-O0``                          486 s           about 8 times ``-Os``
clang ``-O1``                        676 s           95 s
===================================  ==============  ====================================

Verilator itself takes about 110 s of each build. GCC at ``-O0`` ran ``smoke``,
``latency`` and ``flow_linnet`` 7.8 to 8.1 times slower than at ``-Os``, and
``random`` alone takes about 540 s at ``-Os``, so ``-O0`` would cost the top-level
suite far more than it saves in the build. One group of 38 generated files compiled
in 56 s with GCC at ``-O0`` and in 20 s with clang at ``-O0``, 96 s at ``-O1`` and
123 s at ``-O2``, and clang needed half the memory (0.47 against 1.0 GB).

The check-node suite alone on its coverage builds with clang at ``-O1``
(``dv/cnp_tb/run_cnp.py --coverage``) passed its 18 tests in 103 s of wall time and
456 s of CPU time on 8 cores at a load of about 5, nearly all of it in the builds of
``tb_ecn`` and ``tb_cnp``. Its tests run for seconds, so its builds now compile at
``-O0``. Run minutes apart with ``--jobs 2`` at a load of 20 to 30, the suite took
263 s of CPU time at ``-O0`` and 400 s at ``-O1``, and both runs passed the 18 tests
with the same counts at all 4,529 coverage points.

On the same machine at a load of 20 to 40, ``make formal`` took 563 s of wall time
and 1,212 s of CPU time (1,188 s user and 24 s system) for its 7 proofs. The proof of
``vy_rrc`` took 562 s of that, close to what was then the 600 s limit of a proof, so
the limit is now 1,200 s. Most of that time went into writing its cover traces from
the solver, and with them replayed by Yosys, ``make formal JOBS=2`` now passes all 11
proofs in 313 s of wall time and 550 s of CPU time at a load of about 20.

For ``make mutants`` we ran row m01 alone once with each compiler, side by side
(``MUTANT_FLAGS="--only m01 --build-jobs 2"``, which builds ``tb_top`` twice and runs
``smoke``). It took 728 s of CPU time with GCC and 517 s with clang, both at ``-O0``.
A mutant build of ``tb_top`` then took about 236 s of CPU time, 90 s of it in
Verilator, and the 29 builds of ``tb_top`` made ``make mutants`` the largest part of a
CI run. The compiler cache could not help, because the generated files were compiled
in eight groups through a precompiled header and a mutant changed every group.

The mutant builds now keep loops as loops (``--unroll-count 1``), which shrinks the
generated C++ of ``tb_top`` from 84 MB to 16 MB and Verilator's own time to about
10 s. They compile every generated file on its own (``--output-groups 0``) and without
the precompiled header, whose file differs from tree to tree, and each mutant build
waits until the unchanged build of its testbench has filled the cache. The table gives
the CPU time of one build of ``tb_top`` with clang at ``-O0``, measured with
``/usr/bin/time -v`` on the shared machine.

=======================================================  ===========
build of ``tb_top``                                      CPU time
=======================================================  ===========
eight groups, loops unrolled (the old mutant build)      236 s
eight groups, ``--unroll-count 4``                       146 s
``--unroll-count 1``, grouped by Verilator               104 s
``--unroll-count 1``, one file per call, empty cache     245 s
the same for m25, after the unchanged build              34 s
hierarchical, lanes and ``vy_sel6of16`` as blocks        444 s
hierarchical, with ``--unroll-count 4``                  178 s
=======================================================  ===========

The m25 build took 35 of its 39 compiler calls from the cache, because only two of the
37 generated files changed. A mutant that adds a register, such as the probe p02,
or whose register Verilator drops as constant, such as m06, changes the root header
and misses on every file. The runner therefore compiles such a build with the
precompiled header, which it leaves out only where the headers match the unchanged
build. The generated C++ of m06 compiled in 149 s of CPU time without it and in 70 s
with it, and rows m06, m25 and p05 with the unchanged ``tb_top`` and its two base
tests took 390 s of CPU time against 434 s, on two cores (``taskset -c 2,3``) of the
shared machine at a load of about 20, with the same kills. The cases ``smoke``, ``jobs_read``,
``jobs_disable``, ``jobs_timer``, ``multistep`` and ``latency`` printed the same
``PASS`` lines (packets, latency, throughput and cycles) on the build with loops kept
as on the unrolled one, in the same CPU time within 4 %. At ``-O1`` the same build
compiles its design files in 88 s instead of 58 s and runs ``smoke`` in 8 s instead
of 34 s, but a killed mutant stops at its first failed check, so ``-O0`` stays.

The rows m02, m25 and p02 of ``tb_top``, m07 of ``tb_cnp`` and m18 of ``tb_commit``
(``MUTANT_FLAGS="--only m02 m25 p02 m07 m18"``), with the unchanged builds of the three
testbenches and their base tests, took 909 s of CPU time (850.6 s user, 58.6 s system)
and 13.9 minutes of wall time at a load of 25 to 30, and all five were killed. The
unchanged ``tb_top`` built in 472 s of wall time with two compile jobs in that run, so
the runner now gives it every core.

Hierarchical blocks did not pay. The lanes and ``vy_sel6of16`` make up only about
4 MB of the 84 MB, and most of the rest comes from ``vy_rrc`` and ``vy_rrc_fifo``,
which cannot be blocks because the testbench and ``vy_rrc`` reach into them
(``u_rrc.expired``, ``u_req_fifo.position``). A hierarchical build also runs Verilator
once for every block and parameter set, and compiles each block's files apart.

The wall and CPU time of the last ``.ci/run``, from a clean clone with an empty home
folder and an empty compiler cache, are given once, in the measured results of the
README.

Test plan
---------

The cases live in ``dv/tests/cases`` as JSON files with readable seed names. Cases
built by ``dv/model/gen_vectors.py`` stream codewords through the block, and the
``jobs_*`` and ``race_*`` cases, the two ``same_end_abort_*`` cases, ``flow_kestrel``
and ``flow_dipper`` are built by ``dv/model/gen_jobs.py`` as scripts of register
accesses, pages, responses and resets with exact expected outcomes. Every case runs on
the same testbench binary.

==========================  ============================================================
case                        purpose
==========================  ============================================================
``smoke``                   a few default-profile step-0 codewords at high SNR
``random``                  200 step-0 codewords over an SNR range that includes
                            failures, random back-pressure and input gaps
``latency``                 ready held high, iteration counts 1 to 10, zero deviation
``back_to_back``            reads with no input gap, convergence at odd and even
                            iteration counts
``back_to_back_held``       24 reads with no input gap and decodes of up to 10
                            iterations under random back-pressure, so both channel pages
                            and the ready queue stay full and end decisions wait for the
                            output buffer
``special_*``               already valid input, convergence on the last allowed
                            iteration, ``ITER_MAX`` 0, exact LLR ties, an all-erasure
                            region, merged duplicates that saturate
``multistep``               jobs that finish at steps 0, 1 and 2
``soft_steps_*``            failures at step 0 that succeed at step 1 or 2, or fail at
                            step 2, on the default profile, and a step-1 erasure table
``strobes_saturate``        reads of one, three and seven strobes with tables that reach
                            +31 and -32 at every step and gamma_ch 40, ending at steps
                            0, 1 and 2, with random back-pressure and input gaps
``strobes_erasure``         the same traffic with a region of LLR 0 in the table of
                            every step
``special_stop_worn``       the 6-row profile with valid input, convergence on the last
                            of 4 iterations and a failure at the limit
``gamma_max``               both gammas 63 at steps 0, 1 and 2, so every symbol missing
                            from a list saturates and every decode ends in FAIL with
                            about 1,900 corrected symbols, still bit for bit
``itermax0_steps``          ``ITER_MAX`` 0 at every step on the 6-row profile, so reads
                            of one, three and seven strobes each decode one iteration
``limit_default``           ``ITER_MAX`` 63 at every step: a job that fails steps 0, 1
                            and 2 after 63 iterations each (iterations field 63), with
                            random back-pressure
``limit_worn``              ``ITER_MAX`` 63 on the 6-row profile, a job that fails steps
                            0 and 1 with ready held high
``worn``                    the 6-row profile with random back-pressure
``worn_latency``            the 6-row profile with ready held high
``all_tags``                32 jobs on tags 0 to 31, most of them needing step 1
``stall_example``           a loaded profile whose stall algorithm gives S_0 = 24
``short_first_layer``       back-to-back decodes of a profile whose first layer has
                            degree 3 after a layer of 18
``eight_row_column``        m = 8 with a column in all 8 rows
``two_rows``                m = 2, where a row follows itself
``jobs_abort``              abort while waiting for a read, while loading, in decode and
                            after the packet
``jobs_abort_all``          abort-all with jobs queued, and the latency of a job that
                            waits for the page an abort freed
``jobs_read``               error responses before, inside and after a read, an
                            interrupting page, responses with no request
``jobs_timer``              read timeout with tag reuse and late pages, back-pressure
                            that must not time out, ``WAIT_LIMIT`` under load
``jobs_input``              wrong page length, strobe order, header change, a live tag,
                            an invalid profile, stale epochs
``jobs_profile``            SLVERR on a referenced profile, a write clearing valid, a
                            bad commit and its error code
``jobs_epoch``              ``CTRL.epoch`` changed without a reset while a step-1
                            request is outstanding: the old-epoch pages are dropped,
                            the job ends TIMEOUT, an old-epoch step-0 page is dropped,
                            and the next job on the tag requests and decodes step 1.
                            After a second change, new-epoch pages complete a read
                            requested under the old epoch, a response with the new
                            epoch is dropped, and the next request of the tag waits
                            for the old-epoch response
``jobs_irq``                ``irq_o`` for PACKET after a decode packet and a status-only
                            packet, COMMIT_DONE and COMMIT_ERR: high while the bit is set
                            and enabled, low when it is masked or cleared, and a W1C
                            write of other bits or of 0 clears nothing
``jobs_unmapped``           reads and writes of 19 unmapped addresses (gaps in the
                            register map, profile entries 18 and 30, beyond the profiles
                            and the top of the space): 0 with DECERR, nothing changes and
                            no interrupt is raised
``jobs_reset``              reset in mid-page, mid-decode and mid-packet, outputs low in
                            reset, an access on every port in the first cycle after it,
                            stale-epoch traffic afterwards
``jobs_reset_read``         reset after three of the seven pages of a step-2 read (the
                            rest and its response come with the old epoch and are
                            dropped), with a request held at the port (never presented
                            again), and during a commit (the slot comes back invalid and
                            commits again)
``jobs_disable_busy``       ``CTRL.enable`` cleared in mid-page (the beat in the input
                            register is taken after the enable), during a decode (the
                            packet still leaves), and in a step-1 read for 1,500 cycles
                            against a ``READ_TIMEOUT`` of 600 (the frozen timer does not
                            expire). During a decode of 10 iterations, the decode
                            settings, offsets, timers and ``IRQ_ENABLE`` are written with
                            their own values and an unused slot commits, and the decode
                            must not change
``jobs_request_order``      read requests held at the port while tags 12, 20 and 3 fail
                            in that order, so they must leave as 12, 20, 3, and
                            status-only packets of tags 20, 12, 9, 6 and 3 queued behind a
                            held output, which must leave in that order
``jobs_request_age``        read requests held at the port while tag 3 and then tag 1
                            fail: tag 3 leaves first (age order, not tag order)
``jobs_disable``            the block disabled through ``CTRL`` for at least 300 cycles
                            with the next beat offered: in mid-page, while the first beat
                            of a read waits out the conversion of the read before it, with
                            the disable accepted two cycles before, one cycle before and
                            in the cycle of the last beat of a read, and with an empty
                            input register while a page is offered. The waiting beat is
                            taken once, in the cycle the set enable arrives, no job is
                            created while the block is disabled, input ready rises two
                            cycles after the enable is accepted, a last beat that waited
                            is taken then and its wait counts in the packet's latency,
                            and every packet is bit-exact
``race_axil``               a read and a write of the same register accepted in the same
                            cycle, the read one cycle after the write and one cycle before
                            it, for ``READ_TIMEOUT``, a profile entry and a W1C bit of
                            ``IRQ_STATUS``: only the read accepted after the write sees it
``race_profile``            a table write executed in the cycle of a job creation naming
                            the profile, and one accepted in that cycle: SLVERR, the job
                            decodes with the old table
``race_profile_before``     the same write executed one cycle before the creation: OKAY,
                            valid cleared, the page ends BAD_PROFILE
``race_abort_finish``       an abort mark set at the end decision of a success, and of a
                            failure at the job's last step: the job ends with its own
                            outcome and full packet
``race_abort_start_sweep``  abort marks in mid-conversion and from two cycles before to
                            two cycles after the start of a decode on an idle block:
                            ABORTED at step 0, status only, no request, and the next job
                            on the tag decodes. Then an abort of a job whose page waits
                            for the core, which ends it at once and leaves the decode in
                            progress alone
``race_abort_iteration``    an abort mark set one cycle before and at Y_1 of a decode
                            that may run two iterations: ABORTED, status only. One cycle
                            after Y_1 the decode runs on and fails with its full packet
``race_abort_request``      an abort mark set at, or one cycle before, a failed end
                            decision below the last step: ABORTED at step 0, no request.
                            One cycle after, with the request queued behind a held one:
                            ABORTED at step 1 and the request never presented
``race_output``             a status-only and a decode packet both pending when a held
                            output frees, and a waiting job whose abort mark falls from 3
                            cycles before to 1 cycle after a decode's end decision: decode
                            packet first, never delayed
``race_timer``              an error response and a good response in the cycle of the
                            read timer's expiry: READ_ERROR, and TIMEOUT with the request
                            closed so that the tag's next request leaves at once
``race_timer_late``         an error response one cycle after the expiry: TIMEOUT
``race_timer_complete``     the last beat of a step-1 read taken in the cycle of the read
                            timer's expiry: the read wins and the job decodes
``race_timer_page``         the last beat of a step-1 read accepted by the port in the
                            cycle of the read timer's expiry: TIMEOUT, because the read
                            is complete only a cycle later. Accepted two cycles earlier,
                            the read completes before the expiry and the job decodes
``race_read_error``         an error response in the cycle in which the port accepts the
                            last beat of a step-1 read, before the read is complete:
                            READ_ERROR. One cycle after the read is complete it is
                            counted in ``CNT_RSP_LATE`` and the job decodes
``race_error_complete``     an error response in the cycle in which the read completes:
                            counted in ``CNT_RSP_LATE``, and the job decodes
``race_late_abort``         an abort mark in M = T + 5 for the cycle T in which the block
                            takes the last beat of a step-1 read, and an error response
                            in M, M + 1, M + 2 or M + 3: the complete read is discarded
                            and the job ends ABORTED in M + 1, and ``CNT_RSP_LATE``
                            counts every response, because the request stays
                            outstanding after its job has ended
``race_late_decode``        an error response 20 cycles after the status handshake of a
                            job that its step-1 decode ended FAIL, the first response of
                            the request: counted in ``CNT_RSP_LATE`` and not in
                            ``CNT_RSP_DROP``
``race_wait_create``        ``WAIT_LIMIT`` of 70 and 69 on a step-0 page taken in 72
                            consecutive cycles: the first read wins in the cycle of the
                            expiry, the second ends TIMEOUT and its last beat is drained
                            without a dropped page
``race_abort_page``         an abort mark one cycle before, and in, the cycle in which the
                            block takes the first beat of the second page of a step-1
                            read: two pages dropped, then one
``race_abort_queued``       a job waiting for the core aborted while the next read waits
                            for a channel page: that read converts from the cycle after
                            the mark, and the aborted job gets no decode
``race_abort_start``        an abort mark one cycle before, and in, the cycle of a decode
                            start: no decode, then a decode stopped at Y_1
``race_abort_create``       abort marks one cycle before a job's creation, in its
                            creation cycle (by tag and by abort-all) and one cycle
                            after: a decode for the first, ABORTED at step 0 for the
                            other three
``race_timer_together``     read timers of tags 9 and 2 reaching their limit in the same
                            cycle, with an error response for tag 9 in the next cycle:
                            tag 2 ends TIMEOUT and tag 9 READ_ERROR, in that order
``race_counter``            two read timers reaching their limit together, and two jobs
                            ended by ``WAIT_LIMIT`` with the second job created from one
                            cycle before to two cycles after the first one's end decision:
                            ``CNT_TIMEOUT`` counts both every time, and the read timers
                            end lowest tag first
``race_timer_freeze``       a read timer counting while another job's step-1 read is
                            loaded with its pages back to back and converted: frozen for
                            the three pages except the first-beat cycles of the second
                            and third, and up to C + 143, so an error response in the
                            predicted expiry cycle ends the job READ_ERROR and one cycle
                            later finds it ended TIMEOUT
``race_cfg_itermax``        an ``ITER_MAX`` write that the register holds from the cycle
                            of a decode start, one cycle later and from inside the first
                            iteration: only the first decode runs under the new limit
``race_cfg_gamma``          the same for ``GAMMA``, the last write inside the second
                            iteration: only the first decode uses the new offsets
``race_cfg_llr``            ``LLR_STEP0`` and ``LLR_STEP1`` writes that the register holds
                            from the cycle after a conversion start, or one cycle later:
                            only the first read of each pair converts with the new table
``race_cfg_ofs``            ``OFS_STEP1`` and ``OFS_STEP2_LO`` writes that the register
                            holds from one cycle before the cycle in which a request of
                            that step is sampled (Q + 2 on an idle queue), from that
                            cycle and from one cycle after it, with the request
                            presented in Q + 3: only the last run of each step sends
                            the old offsets
``race_cfg_ctrl``           a ``CTRL.epoch`` write that the register holds from the cycle
                            in which the block takes the first beat of a step-0 page of
                            the new epoch, or one cycle later: the page creates its job,
                            then it is dropped and counted
``race_commit_read``        a read of a profile entry that waits while another profile
                            commits, with a write to the same entry in the same cycle or
                            the next: the read returns the old value, and in the same
                            cycle its R follows the write's B by one cycle. With the write
                            one cycle ahead, the read returns the new value
``race_counter_read``       reads of ``CNT_PAGE_DROP``, ``CNT_RSP_DROP``, ``CNT_DECODE``,
                            ``CNT_PROTO_ERR``, ``CNT_TIMEOUT``, the PROTO_ERR bit of
                            ``IRQ_STATUS`` and the live jobs of ``STATUS`` (at a job
                            creation) accepted one cycle before their event, in its
                            cycle and one cycle after: only the first misses the event.
                            ``STATUS.busy`` is read from s - 2 to s and from Y - 1 to
                            Y + 1, and reads 1 from s - 1 to Y - 1
``race_counter_wait``       the ``WAIT_LIMIT`` sweep of ``race_counter`` with one
                            ``CNT_TIMEOUT`` read per run, aimed at every cycle from the
                            one before the first expiry to the second expiry, and the
                            two status packets in the order of their expiries
``race_abort_discard``      an abort of every job that meets a converting read and a
                            loading one, with the mark in the creation cycle of the
                            loading job or five cycles later: the complete read ends in
                            M + 1 and the loading one in M + 2, an input stall. Then an
                            abort that meets a decode, a page waiting for the core and a
                            complete read waiting for a channel page: both end in M + 1,
                            the beat waiting behind them is taken in M + 2, and its job
                            converts into the freed page before the decode stops
``race_abort_expiry``       an abort mark in the cycle of the read timer's expiry
                            X = Y + 301 of a job whose step-1 read is loading (the last
                            page starts in X - 30): ABORTED at the discard in X + 1, and
                            ``CNT_TIMEOUT`` unchanged
``race_abort_expiry_near``  the same with the mark in X - 1, where the discard falls in
                            X, the job takes no turn of the timers and ends ABORTED,
                            and in X + 1, where the job has ended TIMEOUT in X and
                            ``CNT_TIMEOUT`` counts it
``race_abort_core``         an abort of every job that meets a decode and a page waiting
                            for the core, with the mark two cycles before Y_1, one cycle
                            before it and at Y_1: the decode stops at Y_1, ``STATUS.busy``
                            shows no decode after it, and the page is discarded in M + 1,
                            or in Y_1 + 1 when M + 1 is Y_1. Two pages cannot wait for
                            the core together, because a decode holds the other channel
                            page up to its end decision
``race_irq_packet``         the PACKET bit of ``IRQ_STATUS`` read one cycle before, in
                            and one cycle after the handshake of a held status beat,
                            after a decode packet's payload (accepted in Y + 2 + 2K)
                            and alone (accepted in E + 5, with ``m_axis_tvalid_o`` low
                            in E + 4 and the next beat presented in E + 6), with
                            ``irq_o`` rising in the cycle after it. Then a W1C clear of
                            PACKET
                            accepted in cycle a meets a second status beat accepted in
                            a - 1 to a + 2: the bit is kept from a + 1 on, so ``irq_o``
                            is low in a + 2 except for a handshake in a + 1
``race_live_release``       four waiting jobs on profiles 0 and 1 aborted together and
                            their status beats let through one at a time, the first
                            in E + 5 and each one presented in the cycle after the
                            handshake of the one ahead of it: the live jobs
                            of ``STATUS`` and ``PROF_STATUS`` read in the cycle before
                            each handshake and in it, and only the second read misses
                            the job. A step-0 page for a released tag taken in the
                            handshake cycle meets a live tag (``CNT_PROTO_ERR``), and
                            one taken a cycle later creates a job that decodes
``race_queue_end``          tag 4 waits for the response that closes its tag's previous
                            request, and that response and tag 4's abort mark fall in
                            the end decision Y of a failed decode of tag 6: tag 4
                            queues nothing and tag 6 is presented in Y + 3. With the
                            mark one cycle later, tag 8's request is queued and dropped
                            at the head in Y + 2, and tag 10 is presented in Y + 4
``race_rsp_handshake``      an error response of tag 4 in the handshake cycle of its
                            request: dropped and counted in ``CNT_RSP_DROP``, the job
                            waits until an abort ends it, and the tag's next request is
                            held back until a good response comes, then presented three
                            cycles later. One cycle after the handshake, an error
                            response of tag 5 ends its job READ_ERROR
``race_input_error``        an error response in the cycle in which the block takes
                            TLAST of a 40-beat step-1 page, and in the first cycle in
                            which the first beat of another tag's page waits behind an
                            incomplete step-1 read: INPUT_ERROR, and one cycle earlier
                            READ_ERROR. TLAST of the short page taken in the cycle of
                            the read timer's expiry: INPUT_ERROR, and one cycle later
                            TIMEOUT
``race_input_error_kinds``  strobe 2 in the place of strobe 1 and a header change at
                            beat 40 of a step-1 read, each in the cycle of an error
                            response and in that of the read timer's expiry:
                            INPUT_ERROR
``race_abort_input_error``  an abort mark in the cycle in which the block takes the beat
                            that shows an input error of a loading step-1 read (TLAST
                            of a 40-beat page, a header change at beat 40, strobe 2 in
                            the place of strobe 1): ABORTED in M, where the error
                            drops the read. Strobe 1 in the place of strobe 0 leaves
                            the job waiting, and the mark ends it ABORTED in M. A mark one cycle after a
                            header change or a first page out of order finds the job
                            ended INPUT_ERROR
``race_mark_read_error``    an error response in the mark cycle M of a job whose step-1
                            read loads, and in M + 1: ABORTED at the discard in M + 1,
                            and one cycle before the mark READ_ERROR. Then an abort of
                            every job that meets that read and a complete step-0 read,
                            with the error response in M + 1: the complete read ends in
                            M + 1 and the loading one ABORTED in M + 2
``race_page_request``       a step-1 page whose first beat the block takes in the
                            handshake cycle of its request: dropped and counted, and
                            the job is aborted while it waits. Taken one cycle later,
                            the page starts the read, which decodes
``race_queue_timer``        ``race_queue_end`` with ``WAIT_LIMIT`` in place of the
                            abort: tag 4 reaches the limit in the end decision Y of
                            tag 6, in which the response that closes its tag's
                            previous request comes, so it queues nothing and tag 6 is
                            presented in Y + 3. Tag 8 reaches it in Y + 1, its
                            request is dropped at the head in Y + 2 and tag 10 is
                            presented in Y + 4. Tags 12 and 14 repeat the first run
                            with ``READ_TIMEOUT``, which the page and conversion of
                            tag 14 freeze for 215 cycles. The status beat of the
                            expired job is checked in E + 5
``race_queue_cancel``       Q set by a cancelled request. With the request port held,
                            tag 3's first job is aborted while its request waits
                            behind tag 2, and the port is ready again in Y - 1 for
                            the end decision Y of tag 5, so the cancelled request
                            leaves the head in Y, the Q of tag 3's next job. With
                            that job's mark in Y it queues nothing and tag 5 is
                            presented in Y + 3, and with the mark in Y + 1 (tags 13
                            and 15) in Y + 4
``race_rsp_good``           a good response of tag 4 in the handshake cycle of its
                            request: dropped and counted, the read still arrives and
                            decodes, and the tag's next request waits for a second
                            response and is presented three cycles after it. One
                            cycle after the handshake, the response of tag 5 closes
                            its request, and the tag's next request leaves in Y + 3
``race_page_early``         the first beat of a step-1 page taken two cycles and one
                            cycle before the handshake of its request: dropped and
                            counted, and the whole read sent after the handshake,
                            strobe 0 again first, decodes
``race_abort_turn``         an abort of every job that meets a converting read and a
                            loading one that reaches ``WAIT_LIMIT`` in the mark cycle
                            M, in M + 1 and in M + 2: the complete read is discarded
                            in M + 1 and the loading one in M + 2, where its job ends
                            ABORTED, and ``CNT_TIMEOUT`` is unchanged. Then a loading
                            job (tag 1) and a waiting job (tag 9) that both reach
                            ``WAIT_LIMIT`` in X, with tag 1 marked in X - 1: tag 1
                            takes no turn, so tag 9 expires in X, the cycle of tag
                            1's discard, and a ``CNT_TIMEOUT`` read accepted in X sees
                            it. With the mark in X, tag 1 takes the turn and tag 9
                            expires in X + 1, again with tag 1's discard
``race_late_incomplete``    error responses after a job has ended with its step-1 read
                            incomplete: 1, 10 and 60 cycles after a ``READ_TIMEOUT``
                            expiry while the last page loads, 1 and 10 cycles after a
                            ``WAIT_LIMIT`` expiry while the job waits, after the whole
                            read has come late and been dropped, and 1, 2 and 10
                            cycles after TLAST of a 40-beat page ended the job
                            INPUT_ERROR, 2 cycles after a page of another tag did.
                            Neither ``CNT_RSP_LATE`` nor ``CNT_RSP_DROP`` moves, and a
                            new job on five of the tags has its request presented in
                            Y + 3
``race_late_unread``        the same after an abort: 1, 2 and 10 cycles after the
                            discard of a loading step-1 read marked at beat 40 of its
                            first page, later with strobes 1 and 2 dropped before the
                            response, and 1, 2 and 10 cycles after the mark of a job
                            that waits for its read. Neither counter moves, and the
                            tag's next request is presented in Y + 3
``same_end_abort_decode``   a decode of tag 12 stopped at Y_1 by an abort, an error
                            response of the waiting tag 3 in Y_1 and TLAST of a
                            40-beat step-0 page of tag 25 taken in Y_1: ABORTED,
                            READ_ERROR and INPUT_ERROR in one cycle. Then the same
                            stop with a ``WAIT_LIMIT`` expiry of a waiting job and a
                            step-0 page naming the empty slot 3: ABORTED, TIMEOUT and
                            BAD_PROFILE
``same_end_abort_queued``   the page of tag 13 that waits for the core, marked 30
                            cycles before the end decision of the decode ahead of it
                            and discarded in M + 1, where the waiting tag 2 reaches
                            ``WAIT_LIMIT`` and a step-0 page of tag 29 naming the
                            empty slot 3 is taken: ABORTED, TIMEOUT and BAD_PROFILE
                            in one cycle. Then the same discard with an error
                            response and TLAST of a 40-beat step-0 page: ABORTED,
                            READ_ERROR and INPUT_ERROR
``flow_kestrel``            profile writes of slot 1 aimed at the status handshake H of
                            a job on slot 1 and at a commit of slot 1: ``PROF_ROWS`` and
                            ``PROF_ENTRY`` executed in H get SLVERR and in H + 1 get
                            OKAY, ``PROF_COMMIT`` with bit 0 clear gets SLVERR while a
                            job references the slot, while the slot commits and, for
                            slot 2, while slot 1 commits, and OKAY with no commit, and
                            ``PROF_STATUS`` and ``PROF_TIMING`` writes get OKAY while
                            the slot is referenced or commits and change nothing
``flow_dipper``             table writes aimed at the status handshake H of status-only
                            beats: ``PROF_DEG`` of slot 1 at H of an aborted job on slot
                            1 gets SLVERR and at H + 1 OKAY, and on slot 2, at the
                            beats of jobs that ended BAD_PROFILE, ``PROF_DEG`` at H gets
                            SLVERR and ``PROF_ENTRY`` at H + 1 OKAY
==========================  ============================================================

With six cases at a time on the shared 8-core machine, at a load of about 17, the
vector cases ``back_to_back_held``, ``gamma_max``, ``limit_*`` and ``strobes_*``
simulated in 26 to 43 s. The directed cases ``jobs_disable_busy``, ``jobs_epoch``,
``jobs_irq``, ``jobs_reset_read``, ``jobs_unmapped`` and ``race_abort_start_sweep``
and the vector cases ``itermax0_steps`` and ``special_stop_worn`` took 2 to 11 s, and
the generators of all of them 21 to 44 s. These times were taken before the cases were
merged with ``jobs_disable`` and ``race_abort_start``.

The seven cases from ``race_queue_timer`` to ``same_end_abort_queued`` in the table
took 76 s of CPU together, measured one at a time with ``/usr/bin/time`` at a load of
about 15: 5.0 to 6.9 s to generate, 1.3 to 2.8 s to simulate and 3.0 to 4.2 s to check
each. Each of them fails when its aimed stimulus is moved by one cycle. The ``CYCLE``
lines of the script catch the moved response, page, timer limit or request port of
the first four, ``race_abort_turn`` fails on its ``CNT_TIMEOUT`` read and in the
checker's ``mark_aims`` and ``same_end``, and the two ``same_end_abort_*`` cases fail
in the checker's ``same_end`` and on the order of their status beats.

An error response that ends its job READ_ERROR is counted in neither ``CNT_RSP_LATE``
nor ``CNT_RSP_DROP``, which ``jobs_read`` reads back for a job without a page and for
a loading step-2 read. ``race_late_incomplete`` and ``race_late_unread`` cover the
responses that come after the job has ended.

``all_tags`` does not hold all 32 jobs live at once, because the channel model serves
a requested read within a few cycles, but ``flow_grosbeak`` does (see below).

Job-flow test
-------------

The ``flow_*`` cases run constrained-random traffic through the whole block and judge
it afterwards from a trace of the ports. ``dv/model/gen_flow.py`` draws the jobs of a
case from its named seed: step-0 arrivals on all 32 tags, on the default profile in
slot 0 and the worn profile in slot 1, with codewords from the model's encoder and
channel and pages for steps 0, 1 and 2. It also runs the model's fixed-point decode of
every read a job can reach, so the expected payloads never come from the design.
Slots 2 and 3 hold copies of the shipped profiles.

The testbench answers the block as a channel controller would, from seeded choices:

- request-accept delays, with short stalls and long ones (``HOLDREQ``) that let all
  32 jobs go live and fill the request queue;
- page and response delays, idle cycles inside pages, and reads served in random order;
- error responses before the last page of a read (after 0 to n-1 pages) and after it;
- lost reads, answered only after the job has ended, sometimes with their late pages.
  A request held at the port belongs to the job that was live when it was first
  presented, so a lost read whose job has already ended is answered without waiting
  for the tag's next job to end;
- aborts by tag and abort-all, rewrites and commits of slots 2 and 3, phases of
  random output back-pressure, of ready held high and of ready held low;
- where a case asks for it, step-0 pages that name the empty slot 3 or are cut to a
  single beat, set for every job of a tag with ``tag_overrides`` (for example
  ``{"5": {"first_beats": 1}}``);
- where a case asks for it, one fate for every read of a tag in place of the draw
  (``fate_tag12`` set to 1 for an error before the last page, 3 for a lost read or 4
  for a short read that stops after ``short_pages`` pages and is answered without an
  error), the pages sent before such an error (``err_before_pages``), a delay of an
  error that follows no page (``err_before_delay``, during which other pages go on),
  and an ``ABORT`` of one tag at a given cycle (``abort_at``);
- a reset under traffic, followed by an access on every port in the first cycle after
  it (the new ``CTRL.epoch`` on AW and W, a read on AR, a stale response and a stale
  page), a reload of the firmware and more traffic.

Every transfer on every port is written to ``trace.txt`` with its cycle. The job-flow
model (``dv/model/vy_model/jobflow.py``, run by ``dv/model/check_flow.py``) replays it.
Because the schedule does not depend on the data, the model knows from the cycles at
the ports when every decode starts and when each of its iteration ends falls, so it
can tell where an abort or a timer expiry lands. Every time is an exact cycle. It
checks:

- exactly one packet per job, and none for a job that a reset removed;
- outcome, step, iterations, corrected count and payload bit for bit against the
  model's decode of that job's pages, and SUCCESS only where H times the model's full
  decision is zero;
- zero latency deviation on every decode packet whose end decision the model predicts
  to the cycle, with page and core waits taken from the formula, and whose output ready
  stayed high from the decode start to the status beat (this includes every packet
  whose decode met no wait);
- the first cycle in which every read request is presented, from the queue rule of
  the Interface document (Request timing). Q is the latest of the failed decode's end
  decision, the handshake of the response that closes the tag's previous request and
  the cycle in which a cancelled request of the tag leaves the queue. The request is at
  the head from Q + 2, or from the cycle after the request ahead of it leaves, and it
  leaves in the first cycle there in which ``rd_req_valid_o`` is low or the presented
  request is accepted, to be presented in the next cycle. A request whose job ended in
  an earlier cycle is dropped at the head instead and must never be presented. The
  free cycles of the port come from the trace, so ready held low is covered. The
  checker also keeps the older check that no request passes an older one;
- request fields, one outstanding request per tag, and the epoch and offsets of every
  request against the registers in the cycle before its first presentation. A
  request belongs to the job of its tag that was live when it was first presented,
  because a presented request is sent even after its job has ended. When a job is
  aborted while its request is held at the port and a new job takes the tag, the old
  request and the pages that answer it are not the new job's. Those pages, and any
  page that reaches a job before its own request has been sent, must be dropped and
  counted in ``CNT_PAGE_DROP`` (``flow_merlin``);
- the first cycle in which every status-only beat is presented, from the rule of the
  Interface document (Status-only packets). The beat of a job that ends in E is loaded
  in the first cycle L from E + 4 that comes after the load of the status-only beat
  ahead of it, in which the output register is free (``m_axis_tvalid_o`` low or its
  beat accepted) and no decode packet is pending, and it must be presented in L + 1.
  E is the model's own end cycle of the job (the abort mark or discard, the stopping
  iteration end, the timer expiry or the error response). A decode packet is pending
  from its end decision to the handshake of its status beat. Status-only packets also
  leave in the order their jobs ended, lowest tag first within a cycle, and each one
  behind at most one decode packet;
- the end decision of every decode packet, seen in the cycle after the load of its
  first payload beat, which is the first cycle from Y + 1 with the output register
  free. Y is the decode's own end decision unless the previous decode packet is still
  pending or status-only beats have been queued since its status handshake H. Then Y
  is the first cycle after H in which no status-only beat is queued, or the cycle
  after the 32nd load since H if that comes first;
- BAD_PROFILE for every job whose slot is not valid in its creation cycle, and for
  every other job a decode with the profile that its slot holds then, which must be the
  one the case decoded it with. The setup's commits, and the table writes and commits of
  the trace, give the slot's state (Profile slots in ``doc/model.rst``);
- an INPUT_ERROR job for every page of a wrong length, with a strobe out of order or
  with a header change, ending in the cycle in which the block takes the beat that
  shows the error (the creation cycle for a step-0 page of one beat), and for every
  read of step 1 or 2 that stops short, ending in the first enabled cycle in which the
  first beat of a later page waits in the input register;
- every counter, ``STATUS`` and the ``PACKET`` and ``PROTO_ERR`` bits of
  ``IRQ_STATUS`` exactly, at the end and after the reset, ``PROF_TIMING`` after every
  commit, and the valid bit, the busy bit and the live jobs of every ``PROF_STATUS``
  read;
- every read of a read-write register, which must return the word of the last write
  accepted in an earlier cycle (or the setup's word, or the reset value after a
  reset) with 0 outside the register's fields, and every read of ``ID``, ``ABORT``
  and ``PROF_COMMIT``;
- the decode settings and region tables that every decode finds in the registers
  when it takes them, which must be those the case decoded with;
- every register access gets OKAY, except a write to a profile register, which must get
  SLVERR while a job of its slot is live or a commit runs as the Interface document
  says, and an access to an unmapped address, which must get DECERR and read 0. Every
  port takes its transfer in the first cycle after reset, and a read of ``CTRL`` in
  that cycle returns the reset value;
- the cycle in which BVALID and RVALID rise for every access (``BV`` and ``RV`` in the
  trace), one cycle after the access executes, or two for a ``PROF_ENTRY`` read. The
  execution of a ``PROF_ENTRY`` read follows from its RVALID. It may come later than the
  cycle after its acceptance only while a commit may still run, and by at most one walk
  of the table (144 cycles). A ``PROF_ENTRY`` write accepted from the read's acceptance
  up to the cycle before it executes is held and executes with it. The write's
  response and its effect on the slot are decided in that cycle, and its BVALID rises
  in the next;
- every value read from a profile table, which must be the last one written before
  the read's acceptance and answered OKAY, where the trace or the setup shows it;
- ``COMMIT_DONE`` after a good commit and ``COMMIT_ERR`` after a failed one, the error
  code of ``PROF_STATUS`` from ``profiles.validate`` of the written table, and W1C
  clears of both bits from the cycle in which the write executes;
- at least 32 live jobs at once where the case asks for it (``expect_live``), a
  status-only packet of each tag and outcome that the case names
  (``status_only_tags``), and as many runs of status-only beats ended by the 32-load
  limit as the case asks for (``expect_limited_runs``). A run counts only when a beat
  is still queued after its 32nd load and the next end decision has been held by it.
- for every group of jobs that a case names in ``same_end``, the named outcome of
  each and one end cycle for all of them in the model's replay (a job given with a
  third field must end that many cycles after the others).
- for every event that a case aims in ``event_aims``, its cycle counted from another
  event of the same read in the model's replay. The events are the job's first abort
  mark, its first error response at that step, the beat that shows an input error and
  the read timer's expiry. An aim can also say whether the read loads in the cycle of
  the event and in which cycle the job ends, so a case whose meeting drifts by a cycle,
  for example behind an input stall that no ``CYCLE`` line sees, fails.

Both timing rules were shown to catch a one-cycle move of the RTL, on copies with the
RTL assertions compiled out so that only the port checks could see it. A status-only
completion that joins the queue of ``vy_rrc_queue`` one cycle late fails
``flow_finch``, ``flow_fulmar``, ``race_irq_packet`` and ``race_live_release``, and a
request that waits one cycle at the head of the queue before it is loaded fails
``flow_finch``, ``flow_fulmar`` and ``race_cfg_ofs``.

The model applies the event cycles of the Interface document directly. An abort mark falls
two cycles after the later handshake of the ``ABORT`` write (M below), and a timer
expiry that meets another event is resolved as the table of simultaneous requests
says:

=============================================  ===========================================
event                                          predicted outcome
=============================================  ===========================================
M before the cycle of the decode start         ABORTED at the decode's step, no decode
                                               counted, and a channel page the job holds
                                               free again from M + 1
M at or after the decode start, up to its      the decode stops at the first Y_i at or
end decision                                   after M and ends ABORTED, unless that Y_i
                                               finishes the job
M while the job waits for its read             ABORTED at the step of that read, also
                                               when its request was never sent, and at
                                               the discard of the loading read if a page
                                               of it has been taken
``WAIT_LIMIT``                                 expiry at Y + ``WAIT_LIMIT`` + 1 for the
                                               failed end decision Y, whatever the
                                               request's Q, and at step 0 at creation +
                                               ``WAIT_LIMIT`` + 1. Timers that meet
                                               expire one per cycle, lowest tag first,
                                               and none with an error response. A job
                                               marked while its read loads takes no turn
                                               after M
``READ_TIMEOUT``                               expiry once it has counted its limit in
                                               cycles from Y + 1 without an input stall
                                               or a page load of another job
error response                                 READ_ERROR before the read completes, a
                                               late response from the completion cycle on,
                                               dropped in its request's handshake cycle
job end in the queuing cycle Q of its request  the request is never queued and holds no
                                               other request back
page in flight when its job ends               drained and not counted. Pages whose first
                                               beat is taken after the end (after M for an
                                               abort) are dropped
=============================================  ===========================================

In one cycle an abort goes first, then an input error, then an error response, then a
timer, and a read that completes in that cycle goes before all of them.

The model keeps ``CTRL.enable``, both timer limits and the other settings as the
registers hold them in every cycle, from two cycles after each write's acceptance.
``READ_TIMEOUT`` is frozen while the block is disabled, from the cycle after a read
completes to C + 143 of its conversion, in the cycle of a loading read's discard and
while the input loads a page of another job. None of these shows at the ports while
the input register is empty, so the model takes them from its own replay, and it
replays the trace until the expiries, conversion starts and discard turns no longer
move. A counter
read sees every event up to the cycle of its acceptance, each in the cycle the
Interface document gives it.

The random job-flow traffic never sends a malformed page or a step-0 page for a live
tag. Only the paced ``status_only_*`` cases send step-0 pages of a single beat, and
only the ``same_end_*`` cases send short reads, so PROTO_ERR and the other forms of
INPUT_ERROR stay with the ``jobs_*`` cases. Pages that name an invalid slot and
profile writes that a live job or a commit refuses come only in the ``status_only_*``
and ``same_end_*`` cases, ``flow_shrike``, ``flow_wryneck``, ``flow_kestrel`` and
``flow_dipper``, whose writes and pages are placed rather than drawn, and the
reprofiles of the other cases write slots 2 and 3, which no job of theirs names. In
the random mixes aborts and timers land where the traffic puts them, so the
exact-cycle races of the simultaneous-request table are hit only by chance. The
``same_end_*`` cases below aim at one of them, jobs that end in the same cycle.
Whether 32 jobs are live at once depends on the seed, which is why ``flow_grosbeak``
checks it.

``make test`` runs ``flow_finch`` (aborts, reprofiles, back-pressure, ``READ_TIMEOUT``),
``flow_grosbeak`` (32 live jobs and a full request queue, ``WAIT_LIMIT``, failing unless
all 32 jobs were live at once) and ``flow_linnet`` (reset under traffic, both timers),
each in under a minute of simulation, and ``flow_order_reuse``, a directed case from
the first failure this test found, on the RTL that still sent requests lowest tag
first: two tags whose earlier requests have long been answered queue new requests
while seven older requests wait behind a stalled request port, and the older ones must
leave first. ``make soak`` runs the cases in
``dv/tests/cases/soak`` on further seeds, with more aborts, tighter timers, worn-only
traffic and a second reset epoch. ``flow_soak_bittern`` aborts jobs while the request
port is held for 25,000 cycles, so requests of ended jobs leave after the tag has a
new job.

``make test`` also runs these mixes, each on a seed of its own:

==============================  ==========================================================
case                            traffic
==============================  ==========================================================
``flow_goshawk``                random back-pressure from start to end, 20 aborts and
                                three abort-alls, four reprofiles, ``READ_TIMEOUT`` 4,000,
                                15 % error responses before and after the last page, 15 %
                                lost reads, a request port ready 40 % of the time, and a
                                two-cycle reset to epoch 0
``flow_harrier``                a one-cycle reset at cycle 4,000, while the first reads
                                load, then both timers and two reprofiles
``flow_hobby``                  decodes of up to 6, 10 and 12 iterations at 9.8 to
                                11.4 dB, most jobs allowed step 2, 12 aborts and random
                                back-pressure
``flow_jackdaw``                48 jobs on tags 0 to 3 only, 30 % lost reads, late pages
                                and responses up to 600 cycles late, so every tag is
                                reused while its earlier request is still outstanding
``flow_plover``                 the ``flow_jackdaw`` mix on another seed, in which a
                                request held at the port outlives its job's read timer and
                                leaves after a new job has taken the tag
``flow_merlin``                 the request port held for 30,000 cycles with 31 jobs live,
                                two abort-alls and random back-pressure
``flow_peregrine``              the ``flow_merlin`` mix on another seed with
                                ``WAIT_LIMIT`` 40,000, which reached 32 jobs live and 32
                                requests queued
``flow_dunlin``                 ``READ_TIMEOUT`` 650, so step-2 reads and slow step-1
                                reads time out while their pages arrive, and the rest of
                                such a read is dropped
``flow_sanderling``             60 aborts and five abort-alls in 45,000 cycles, so marks
                                land in every phase of a job, with an output hold of 2,000
                                cycles
``flow_stint``                  a reset of seven cycles at cycle 22,000, while a packet
                                has been held at the output for 4,000 cycles, with the
                                hold going on after the reset
``flow_fulmar``                 an abort-all accepted in the cycle before the first job is
                                created, 20 aborts and three abort-alls under a request
                                port held for 15,000 cycles, an output hold and a reset
``flow_bullfinch``              output ready held low from cycle 6,000 to 12,000, 24,000
                                to 31,000 and 40,000 to 42,000, so finished and aborted
                                jobs queue behind a held packet, with 10 aborts and both
                                timers
``status_only_backpressure``    output ready high in each cycle with a chance of 4 %, with
                                a decode of the default profile always waiting for the
                                buffer, and at cycle 1,500 of the traffic a step-0 page
                                naming the empty slot 3: the BAD_PROFILE status beat must
                                leave behind at most one decode packet and in the cycle
                                the model gives (``status_only_backpressure_timeout`` does
                                the same with a job that times out under ``WAIT_LIMIT``
                                300)
``status_only_run_limit``       decodes of the default profile on tags 0 and 1 in turn,
                                output ready high in each cycle with a chance of 2.5 %,
                                and step-0 pages naming the empty slot 3 on tags 2 to 31
                                in between: three runs of status-only beats must end at
                                the limit of 32 loads with a decision held
                                (``status_only_run_limit_short`` does the same twice with
                                one-beat step-0 pages that end INPUT_ERROR and output
                                ready held high through each run)
``flow_shrike``                 slot 2 committed during traffic and rewritten. Jobs 1 and
                                3 name it before its first commit and end BAD_PROFILE,
                                and a table write of slot 2 and a commit of slot 3 are
                                refused while slot 2 commits. Job 5 decodes with the
                                default profile there, a write of ``PROF_ROWS`` and a
                                commit are refused while job 5 is live, and after its
                                status beat the worn profile is written and committed,
                                so jobs 8 and 10 decode with it. The checker fails
                                unless each of these events is seen
``flow_wryneck``                the output held while job 4 names the empty slot 3, so
                                a commit and a write of slot 3 are refused while its
                                BAD_PROFILE beat waits, then the worn profile committed
                                there for jobs 7, 9 and 10, and slot 2 written and
                                committed while jobs of the other slots are live
==============================  ==========================================================

In the same run each of these mixes simulated in 37 to 74 s (``flow_peregrine`` the
longest) and generated in 21 to 50 s. ``flow_shrike`` and ``flow_wryneck`` were run
alone with ``dv/tb/run_top.py --jobs 2``, outside that run, and simulated in 4 to 7 s
and 5 s, with 16,941 and 21,156 cycles.

The two ``status_only_backpressure`` cases pace their traffic instead of drawing it.
Tags 0 to 3 arrive back to back, tag 20 follows 1,500 cycles after the start, and from
then on a page of the next tag of 4 to 19 is sent whenever fewer than two of those
tags wait for their packets, up to cycle 16,000 of the traffic. Every decode runs one
iteration, and the output ready comes from a stream of its own, seeded by a name in the
case file. So whenever a decode packet's status beat is accepted, the next decode
packet is already waiting and would overtake a queued status-only beat. On the RTL
that still let it, the beat of tag 20 left behind 11 decode packets (9 in the timeout
case), and both cases fail there.
They simulate in about 10 s and generate in under 40 s.

The two ``status_only_run_limit`` cases drive the run of status-only beats after a
decode packet's status handshake H to its limit. In ``status_only_run_limit`` the
decodes on tags 0 and 1 take turns, and each tag from 2 to 31 carries one
BAD_PROFILE job between two decodes. While a decode packet goes out at the slow
output rate, the next decode's end decision waits and the BAD_PROFILE beats queue
behind the packet. After H the run loads about one beat every 40 cycles, and every
accepted beat frees a tag for a new job, whose beat joins the queue before it
empties. So the 32nd load ends the run with beats still queued, and the decision is
taken in the next cycle. In the RTL run the three runs started with 27, 25 and 23 beats
queued at H, and 7 to 15 beats were still queued when they ended.
``status_only_run_limit_short`` holds output ready low from the start of the traffic
until cycle 1,700 and again from 2,200 to 2,900, so a decode packet, the next end
decision and 28 one-beat jobs on tags 4 to 31 wait together. With ready high the run
loads one beat a cycle from H + 1 to H + 32, new one-beat jobs join it almost every
cycle, and the held decision falls in H + 33, twice in the case. Both cases fail
unless the model counts that many runs ended by the limit, and both fail against their
RTL traces when the model's limit is set to 31, to 33 or removed. At 31 the 32nd beat
of the first run is presented while the decode packet is pending, and at 33 or without
a limit the 33rd beat is expected ahead of the decode packet. ``status_only_run_limit``
simulated in 5 to 10 s and ``status_only_run_limit_short`` in 2 to 3 s on the shared
machine, and each generated in under 25 s.

Jobs that end in the same cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Status-only packets of jobs that end in one cycle leave lowest tag first, whatever
ended each job. The ``same_end_*`` cases end two or three jobs in one cycle E by
different causes and let the job-flow model check every status-only beat, request and
decode packet around it. They pace their traffic like the ``status_only_backpressure``
cases. Every decode runs one iteration. The jobs ahead of the timed one arrive back to
back, and all but one fail their step-0 decode and request step 1, each read with the
fate that the case gives its tag. The remaining one decodes and gives the decode packet
near E. The step-0 page of the timed job starts at a set cycle of the traffic. The
causes are placed as follows:

- BAD_PROFILE, by the timed job's page naming the empty slot 3, created in E;
- TIMEOUT, by ``READ_TIMEOUT`` or ``WAIT_LIMIT`` on a lost read;
- READ_ERROR, by an error response with no page before it, held back by
  ``err_before_delay`` and in two cases by a request port held low (``hold_requests``);
- INPUT_ERROR, by a short read whose job ends when the timed job's page starts, its
  first beat waiting in the input register in E;
- ABORTED, by an ``ABORT`` of a tag whose job waits for its lost read (``abort_at``).

A timer never expires in a cycle in which an error response closes a request, and
BAD_PROFILE and INPUT_ERROR both need the input in E, so TIMEOUT with READ_ERROR and
BAD_PROFILE with INPUT_ERROR cannot end in one cycle. ``same_end_error_timer`` runs the
first pair anyway, with the ``READ_TIMEOUT`` that expires in E in ``same_end_three``,
and checks that the timer expires one cycle after the error.

Each case names its jobs in ``same_end``, and the checker fails it unless the model
ends them in one cycle with the named outcomes. A stimulus one cycle off fails it, as
the cases showed while their cycles were chosen, and so does a later change of the
model that moves one of the ends. Every pair of causes that can meet does so in some
case, and each pair but INPUT_ERROR with READ_ERROR meets once with either cause on the
lower tag. The cycles below are those of the RTL run:

===================================  ===========================================  ============================================
case                                 jobs that end in E (tag, outcome)            output around E
===================================  ===========================================  ============================================
``same_end_profile_timeout``         4 BAD_PROFILE, 12 TIMEOUT (E = 1,780)        ready high, a decode packet pending from
                                                                                  1,753 to its status handshake H = 1,819,
                                                                                  beats of tags 4 and 12 in H + 2 and H + 3
``same_end_error_profile``           2 READ_ERROR, 21 BAD_PROFILE (E = 1,745)     ready low from 1,700 to 1,800, the beat of
                                                                                  tag 2 loaded in E + 4 and the next decode's
                                                                                  end decision in E + 8 going ahead of the
                                                                                  beat of tag 21
``same_end_three``                   9 ABORTED, 16 BAD_PROFILE, 30 TIMEOUT        ready low from 2,100 to 2,300, the three
                                     (E = 2,150)                                  beats in tag order behind a decode packet
                                                                                  decided in E - 6
``same_end_three_reversed``          2 TIMEOUT, 13 BAD_PROFILE, 29 ABORTED        ready high, beats of tags 2 and 13 loaded in
                                     (E = 2,138)                                  E + 4 and E + 5, the end decision in E + 6
                                                                                  going ahead of the beat of tag 29
``same_end_error_timer``             9 READ_ERROR, 16 BAD_PROFILE (E = 2,150),    as ``same_end_three``
                                     30 TIMEOUT in E + 1
``same_end_input_timeout``           3 TIMEOUT, 26 INPUT_ERROR (E = 2,200)        ready high with a chance of 30 %, a decode
                                                                                  packet pending from 2,144 to 2,308
``same_end_input_abort``             4 INPUT_ERROR, 15 TIMEOUT under              ready high with a chance of 50 %, a decode
                                     ``WAIT_LIMIT``, 27 ABORTED (E = 2,560)       packet pending from 2,535 to 2,653
``same_end_profile_abort_error``     1 BAD_PROFILE, 10 ABORTED, 22 READ_ERROR     ready low from 2,140 to 2,250, the three
                                     (E = 2,150)                                  beats behind a decode packet decided in
                                                                                  E - 6
``same_end_error_abort_input``       3 READ_ERROR, 12 ABORTED, 25 INPUT_ERROR     ready high, a decode packet pending from
                                     (E = 2,560)                                  2,535 to H = 2,601, the three beats in
                                                                                  H + 2 to H + 4
===================================  ===========================================  ============================================

The RTL passes all nine. Each simulated in 1 to 3 s and generated in 6 to 43 s on the
shared machine. The cycles are set for the setup of the current firmware and the
testbench's choices on the named seeds, so a change to either can move an end, and
the case then fails rather than passing without its coincidence. The checker's report
gives the model's end of every named job, from which the cycles can be set again.

The nine cases end ABORTED only on jobs that wait for their reads. Two directed scripts
of ``gen_jobs.py`` aim at the other ends of an abort, and name their jobs in
``same_end`` in the same way. ``same_end_abort_decode`` stops a decode by an abort at
Y_1, and ``same_end_abort_queued`` discards a page that waits for the core in the
cycle after its mark while the decode ahead of it runs on to its full packet. In the
first run of each, the end meets a ``WAIT_LIMIT`` expiry of a waiting job and a job
created on the empty slot 3 (BAD_PROFILE), and in the second an error response of a
waiting job and TLAST of a 40-beat step-0 page (INPUT_ERROR). The last two runs of
``race_abort_turn`` end a discarded loading read together with a ``WAIT_LIMIT``
expiry. The cycle in which the input discards a read is an input stall, so no input
error or job creation can meet such a discard, and no case discards a converting
read in the cycle of another job's end.

In ``flow_merlin`` tag 0 has a request held at the port when an abort-all ends its
job, and the tag takes a new job before the old request leaves and is answered. The
block drops the pages of that answer and holds the new job's request until the old one
is answered, as the Interface document requires. The job-flow model and the channel model
of the testbench therefore give a request to the job that held the tag when the
request was first presented, so a lost read of an ended job is answered at once
(``flow_plover`` depends on this). Note that ``flow_merlin`` runs with both timers off,
so a lost read would wait forever and only its aborts end its lost reads. A case with
lost reads needs a timer.

In ``flow_fulmar`` the abort-all is accepted in cycle 3,227, at the end of the
firmware load, and the first job is created in cycle 3,228. The mark is set two cycles
after the acceptance, so the block aborts that job even though it was created after
the write. The Interface document lets a mark reach a job created in the mark cycle,
and ``race_abort_create`` aims marks at the cycle before a creation, at it and after
it.

The ``race_*`` cases hit the rows of the table of simultaneous requests in
the Interface document in their exact cycle, counted as in its table of event cycles. A
register write executes in the cycle after its acceptance (the later of its AW and W
handshakes), and the block creates a job T_in = 1 cycle after the port accepts the
first beat of its page. So a profile write that meets a job creation is accepted in
the same cycle as that first beat, and an ``ABORT`` write whose mark meets an end
decision Y is accepted at Y - 2. A read timer expires at Y + ``READ_TIMEOUT`` + 1 when
nothing freezes it. Y comes from the decode timing of the Decoder specification
(``Y = E + T_in + T_conv + T_head + I T_iter + T_tail - 2`` on an idle block, with E
the cycle in which the port accepts the last beat of the read). Every case checks with
a ``CYCLE`` line that the aimed transfer fell in the intended cycle, and where the
document gives the cycles on either side of a rule another outcome, the case runs
those cycles too.

The cases that aim at the handshake of a status beat hold it at the output. The
script's ``OUT`` action sets output ready from the cycle in which it runs, and ``OUT
last`` holds only beats with TLAST, so that a decode packet leaves its payload and
keeps its status beat. ``race_irq_packet`` and ``race_live_release`` raise ready for
one cycle, in the first cycle in which the Interface document has the beat presented,
and the ``status`` label of ``CYCLE`` checks that the handshake fell in that cycle. The
``VALID`` action checks the level of ``m_axis_tvalid_o`` in the cycle in which it runs,
so that a beat presented one cycle early or a beat missing in the cycle after the
handshake ahead of it fails as well. The ``ABORT`` write of these cases is aimed, so
that E, the cycle of its BVALID, is known to the cycle. The
reads around a handshake are aimed as in ``race_counter_read``, one per handshake, and
the runs take turns with the offsets.

Two read timers of jobs whose end decisions are one decode apart only reach their limit
together when the older one is frozen for the whole gap. ``race_timer_together`` and
``race_counter`` therefore disable the input (``CTRL.enable`` low) from before the first
end decision until after the second. Both timers then count from the cycle in which
``s_axis_tready_o`` rises again, which the testbench takes from the port. The input
register is empty at that point, so the stall and the low ready end in the same cycle.
The ``WAIT_LIMIT`` of a step-0 read counts from the cycle after job creation, so both
expiries of the ``WAIT_LIMIT`` part of ``race_counter``, which moves the job creation
over four cycles around the other job's end decision, are known to the cycle. With a
limit L, tag 2 reaches it in Y + L + 1 and tag 3 in Y + L + 1 + d for a creation in
Y + d. For d = 0 both reach it together and tag 3 expires one cycle after tag 2.
``race_counter`` checks the count only, and ``race_counter_wait`` repeats the sweep
with a ``CNT_TIMEOUT`` read aimed at each of those cycles and the one before, one read
per run because a read takes three cycles, and checks the order of the status packets.

Directed scripts in the job-flow checker
----------------------------------------

The ``CYCLE`` lines of a script check the cycles it aims at, and the job-flow checker
checks the rest. A ``jobs_*`` or ``race_*`` case whose case file names the
``check_flow`` checker leaves the same port trace as the ``flow_*`` cases, from the
end of setup to the end of the drain, and goes through the job-flow model as well as
through its own script checks. So every status-only beat and every read request of
the case is checked at its exact cycle, not only the ones the script aims at,
together with the end decision of every decode packet, the counters, ``STATUS`` and
``IRQ_STATUS`` wherever the script reads them.

``gen_jobs.py`` writes the model's plan for it in ``model.json``. Every step-0 page of
the script starts a job of the plan and every later read belongs to the latest job of
its tag. The plan holds the model's decode of every read a job can reach, with the
``ITER_MAX``, ``GAMMA`` and LLR words it was decoded with, which are those the script
has written by then. The ``race_cfg_*`` cases give the decode they aim at instead.
The testbench names each page by its script label and the cycle of its first beat
(``PL`` in the trace), and ``dv/model/vy_model/scriptflow.py`` turns that into the job
of the plan. Scripts change the decode settings between their jobs, so the settings
words of each decode must be in the registers where the decode takes them, as for the
flow cases but per decode rather than per case. Profile writes and commits of a script
are judged by the rules of the job-flow model, and every job of the plan decodes on
the default profile. Scripts also clear ``PROTO_ERR``, ``COMMIT_DONE`` and
``COMMIT_ERR`` with W1C writes, so ``IRQ_STATUS`` is judged with the clears of every
bit.

Two events of the scripts never happen in the random traffic, and the script model
follows them as the Interface document gives them:

- a request presented and still held at the port when a reset comes is never
  accepted, so its trace has a presentation cycle (``QV``) but no epoch or offsets.
  Its presentation cycle is checked like any other, and its fields are not
  (``jobs_reset_read``);
- a step-0 page whose TLAST never comes creates a job whose read never completes.
  The job ends TIMEOUT when its ``WAIT_LIMIT`` expires, in turn with the other
  expiries, and its page freezes the read timers of other jobs up to that cycle. A
  reset before the expiry removes it, and an abort of such a job fails the check
  because the model does not follow it (``race_counter``, ``race_counter_wait``).

All 71 script cases are checked this way, ``flow_kestrel``, ``flow_dipper`` and every
``jobs_*``, ``race_*`` and ``same_end_abort_*`` case. ``race_axil`` and
``race_commit_read`` have no job and no page, so there the checker judges the register
accesses alone: the response cycles, the held entry writes, the register and table
values read back and the commit bits of ``IRQ_STATUS``.

The cases with the most beats and requests are ``race_counter_wait`` (26 status-only
beats and 13 requests), ``race_live_release`` (16 and 16), ``race_counter`` (10 and
6), ``race_cfg_ofs`` (6 and 9) and ``race_irq_packet`` (8 and 8). ``jobs_disable``,
``jobs_reset``, ``race_abort_finish``, ``race_cfg_ctrl``, ``race_cfg_gamma`` and
``race_cfg_itermax`` have neither, and there the checker times the decode packets and
the register accesses only. The checker fails the trace of ``race_output`` when one of
its status-only beats or one of its requests is moved by a cycle in the trace, and
that of ``race_counter`` when the TIMEOUT beat of its job without TLAST is. It fails
``race_axil`` when the W1C clear of ``COMMIT_DONE`` is accepted one cycle later, in
the cycle of the read, because the read then sees the bit, and when the
``READ_TIMEOUT`` read that meets a write in one cycle is accepted a cycle later, or
the read that follows a write by a cycle is accepted in the write's cycle, because the
read then returns the other word. It fails ``race_commit_read`` when the RVALID of a read that waited
for the commit moves by a cycle, because the write it held then raises BVALID in the
cycle of the read's execution, and ``jobs_profile`` when one error code of
``PROF_STATUS`` is changed.

The trace costs no simulation time that we could measure. ``race_counter_wait``, with
the longest trace, took 7.0 to 9.3 s of CPU with it and 6.3 to 9.5 s without it, in
three runs each on the shared machine. Those times were taken on its trace without the
``BV`` and ``RV`` lines (5,873 lines), and with them it has 8,077. The plan adds
under a second to a generator, and the checker takes 2.4 to 3.9 s a case, 138 s for
the 48 of them run one after another. All script cases pass through
``dv/tb/run_top.py`` on the current RTL, and so do the ``flow_*``, ``same_end_*`` and
``status_only_*`` cases with the same checks of the register accesses.

In ``jobs_input`` the port accepts TLAST of the 73-beat page one cycle after beat 72,
and the status beat is presented five cycles after the block takes TLAST, as the
Interface document has it ("at the TLAST that shows it"). The checker fails a status
beat moved by one cycle either way, for that page, for the 71-beat page, for the page
with strobe 2 in the place of strobe 1 and for the page whose header changes at beat
40.

``flow_kestrel`` aims profile writes at the cycles that the Profiles section of the
Interface document fixes. Four jobs on slot 1 decode one after another with status
beats held at the output (``OUT last``), and a one-cycle pulse of ready accepts each
status beat in the first cycle it is presented, Y + 2 + 2K, which is H. A
``PROF_ROWS`` write of slot 1 is aimed to execute in H of the first job and in H + 1 of
the second, and a ``PROF_ENTRY`` write in H of the third and H + 1 of the fourth, each
accepted one cycle before its execution. Both writes executed in H must get SLVERR,
because the job references its profile up to and including H, and both in H + 1 must
get OKAY and clear the valid bit, after which slot 1 commits again. While the first job
decodes, ``PROF_COMMIT`` of slot 1 with bit 0 clear must get SLVERR and ``PROF_STATUS``
and ``PROF_TIMING`` writes OKAY. Right after the commit that follows the second job,
``PROF_COMMIT`` of slots 1 and 2 with bit 0 clear must get SLVERR and the two
read-only writes OKAY, and a ``PROF_STATUS`` read after them must show the commit busy.
At the end, with no commit and no live job, ``PROF_COMMIT`` with bit 0 clear gets OKAY
for slots 2 and 1, and slot 1 stays valid. The script checks every response and the
cycles of each aimed write and handshake (``CYCLE``), and the case file of the
job-flow checker names the 13 writes in ``write_aims``, so the checker fails the case
unless each write meets its event and the model allows it the one response named
(Profile slots in ``doc/model.rst``).

On the RTL the four handshakes fell in cycles 2,051, 2,746, 3,686 and 4,382 of the
traffic, and the aimed writes executed there and in the cycle after, as planned. The
commit of slot 1 executed in 2,757, the four writes aimed at it in 2,760 to 2,769 and
the busy read was accepted in 2,771, and slot 1 read valid again from 2,975. The RTL
gave every response the model wants. On copies of the trace, each of the 13 responses
flipped between OKAY and SLVERR fails the checker, and so does the first ``PROF_ROWS``
write moved one cycle earlier, where SLVERR is still right but the aim is missed, and
the removal of the status reads that show the commit busy.

``flow_dipper`` aims the first of those responses at status-only beats. Two jobs on
slot 1 fail their step-0 decodes and wait for step-1 reads while status beats are held
at the output, and an ``ABORT`` of each ends it in the cycle E of its mark. A one-cycle
pulse of ready accepts its status beat in the first cycle it is presented, E + 5,
which is H. A ``PROF_DEG`` write of slot 1 executed in H of the first job must get
SLVERR and leave the degree as it was, and one executed in H + 1 of the second must
get OKAY and clear the valid bit, after which slot 1 commits again. Then two step-0
pages name slot 2, which holds no valid profile, so each job ends BAD_PROFILE in the
cycle in which the block takes its first beat, and its beat is accepted five cycles
later in the same way. A ``PROF_DEG`` write of slot 2 executed in H must get SLVERR,
because a job that ended BAD_PROFILE still references its slot, and a ``PROF_ENTRY``
write executed in H + 1 must get OKAY. The script checks the responses, the values read
back and the cycles of the aimed writes, the first beats and the handshakes, and the
case file names the four writes in ``write_aims``.

On the RTL the four handshakes fell in cycles 2,006, 2,660, 2,952 and 3,055 of the
traffic, and the aimed writes executed there and in the cycle after, as planned, with
the responses the model wants. On copies of the trace, the first ``PROF_DEG`` write
moved one cycle earlier and the ``PROF_ENTRY`` write moved one cycle later each fail
the checker on their aim, and the first ``PROF_DEG`` write answered OKAY fails it on
the response, the degree read back and the job after it. The case costs about 13 s of
CPU time, 7 s to generate, 2 s to simulate and 4 s to check.

Known failures
--------------

No case fails on the current RTL, so ``KNOWN_FAIL`` of ``dv/run_tests.py`` is empty.
A case that fails is listed there with the pattern of its failure, which also requires
every aim of the case to be met.

``race_abort_input_error`` and ``race_mark_read_error`` failed until ``vy_rrc`` gave an
abort mark precedence over an input error and an error response of a loading read. The
RTL had ended the job INPUT_ERROR or READ_ERROR in the cycle of the error, for a short
page, a header change and a strobe out of order meeting the mark, for a first page out
of order in the mark cycle, for an error response in the mark cycle and for one in
M + 1 while the discard waited behind that of a complete read. An error response of a
marked loading job now neither ends it nor abandons its read, and an input error in the
mark cycle ends the job ABORTED there.

``race_abort_expiry`` failed until ``vy_rrc`` stopped ending a loading job TIMEOUT when
its abort mark is set in the cycle of its timer expiry. The Interface document ends
such a job ABORTED at the discard (Simultaneous requests), and the RTL had ended it
TIMEOUT in that cycle and counted it in ``CNT_TIMEOUT``. On the current RTL the mark
falls in cycle 1,657 of the traffic, the read loads from 1,361 and the job ends ABORTED
at the discard in 1,658.

``jobs_epoch`` failed until the Interface document said that a response closes its
request only with the request's own epoch and the channel model of the script cases
followed it. ``race_cfg_gamma`` failed on its first run, because the offsets of
``GAMMA`` were read live during a decode, so a write in the decode-start cycle or
during the decode changed its result. The offsets are now taken at the decode start
in ``vy_sched_ctrl``, and the case passes.

The earlier failures of ``race_abort_request``,
``race_profile_before`` and ``race_timer_late`` came from cycles that the cases had
assumed before the Interface document defined them. ``race_commit_read`` and
``jobs_request_order`` pass since the ``PROF_ENTRY`` read ordering and the
age-ordered request queue are in the RTL, and ``race_abort_iteration`` since a decode
takes an abort mark set in the cycle of an iteration end.

Coverage
--------

``make coverage`` builds the same ``tb_top`` with ``--coverage-line`` and
``--coverage-user``, and with assertions on, and builds ``tb_ecn`` and ``tb_cnp`` the
same way. It runs the whole top-level suite and every check-node test on these
builds, in parallel and with the seeds of ``make test``, and merges the data with
``verilator_coverage``. ``scripts/coverage.py`` then reports line and branch coverage
of every unit (``rtl/<unit>/``) and of the whole RTL. The coverage build is slower to
compile and to run than the test build, so it is built once in
``BUILD/coverage`` and reused while the sources are unchanged.

The target is 90 % of the lines and 90 % of the branches of the RTL. A line counts
when it carries a Verilator line point, and it is covered when one of its points was
hit in any instance. The branches are the arms of ``if``, ``else`` and ``case``
statements on which Verilator places points. The arms of ``?:`` are left out, and so
is the macro branch of the RAM wrappers, which is not elaborated in simulation and
carries no points. Points are merged over instances, so an arm is covered when any
instance of its module took it.

Exclusions are listed in ``dv/coverage_waivers.txt``, one range of lines of one file
with its reason per line. Every figure is printed with and without them, and a figure
under the target after the exclusions is marked ``BELOW TARGET``. The report also
lists the largest runs of uncovered lines and the uncovered branch arms of each unit.
``make coverage`` fails when the report cannot be produced, when a unit or a section
is missing, when a waiver matches no point, when a suite fails on the coverage build,
when a cover point of the test plan was not hit, or when a unit, either block or the
whole RTL is under 90 % of its lines or branches after the exclusions.

The CI run on the final RTL, over the whole suite with the job-flow and race cases,
gave these figures in ``make coverage`` (without and with the waivers):

=========  ==================  ==================  ==================  ==================
unit       lines               lines, waived out   branches            branches, waived
=========  ==================  ==================  ==================  ==================
cnp        85/85 100 %         68/68 100 %         38/40 95.0 %        36/36 100 %
common     24/24 100 %         24/24 100 %         20/20 100 %         20/20 100 %
ingest     94/99 94.9 %        94/96 97.9 %        74/78 94.9 %        74/75 98.7 %
mem        55/55 100 %         55/55 100 %         26/26 100 %         26/26 100 %
regs       173/175 98.9 %      173/175 98.9 %      97/99 98.0 %        97/99 98.0 %
rrc        250/250 100 %       250/250 100 %       142/143 99.3 %      141/141 100 %
sched      299/299 100 %       299/299 100 %       146/147 99.3 %      145/145 100 %
synd       176/176 100 %       176/176 100 %       70/70 100 %         70/70 100 %
top        11/11 100 %         11/11 100 %         8/8 100 %           8/8 100 %
vnp        102/102 100 %       102/102 100 %       40/40 100 %         40/40 100 %
vy_nbldpc  1269/1276 99.5 %    1252/1256 99.7 %    661/671 98.5 %      657/660 99.5 %
=========  ==================  ==================  ==================  ==================

The arms still missed in the decoder are reads of the write-only registers ``ABORT``
and ``PROF_COMMIT``, a step-0 page that starts with a strobe other than 0, and a page
of more than 127 beats.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
``dv/tb/vy_cover.sv``, which observes the ports of ``vy_nbldpc`` and some of its
internal signals, and in ``dv/tb/vy_cover_ecn.sv``, which is bound into every ECN.
``make coverage`` requires every one to be hit at least once over the suite. The test
build leaves them out, because Verilator compiles cover statements only with
``--coverage-user``.

========================================  ==========================================  ====================
cover point                               hit when                                    hit by
========================================  ==========================================  ====================
``c_out_success``                         a status beat with outcome SUCCESS          most cases
``c_out_fail``                            a status beat with outcome FAIL             ``random``
``c_out_aborted``                         a status beat with outcome ABORTED          ``jobs_abort``
``c_out_timeout``                         a status beat with outcome TIMEOUT          ``jobs_timer``
``c_out_read_error``                      a status beat with outcome READ_ERROR       ``jobs_read``
``c_out_input_error``                     a status beat with outcome INPUT_ERROR      ``jobs_input``
``c_out_bad_profile``                     a status beat with outcome BAD_PROFILE      ``jobs_profile``
``c_ecn_tie_at_cut``                      the sixth and seventh best merged values    every case
                                          of an ECN are equal
``c_ecn_merged_saturate``                 two or more sums of one symbol in an ECN,   every case
                                          all of them 63
``c_all_erasure_symbol``                  a channel list with all LLRs 0              ``special_erasure``
``c_valid_on_input``                      SUCCESS with 1 iteration and 0 corrected    ``special_stop``
``c_converge_last_iteration``             success at the iteration limit of the step  ``special_stop``
``c_profile_change_jobs_live``            an accepted profile write or commit while   job-flow random test
                                          jobs are live
``c_abort_jobs_queued``                   an abort while two or more jobs are live    ``jobs_abort_all``
``c_reset_in_page``                       reset while a page is half accepted         ``jobs_reset``
``c_reset_in_packet``                     reset while an output packet is presented   ``jobs_reset``
``c_reset_in_decode``                     reset during a decode                       ``jobs_reset``
``c_jobs_32_live``                        32 jobs live at once                        job-flow random test
``c_pages_busy_read_waiting``             both channel pages taken and a complete     most cases
                                          read waiting for one
``c_request_queue_full``                  a read request held by the controller       job-flow random test
                                          with another request waiting behind it
``c_commit_bad_rows`` to                  a commit ending with error 1 to 6           ``jobs_profile``
``c_commit_zero_coef``
``c_profile_nonzero_stall``               a commit whose stall pattern is not zero    ``stall_example``
``c_same_cycle_read_write``               a read and a write of one register          ``jobs_reset``
                                          execute in one cycle
``c_same_cycle_profile_write_create``     a profile write or commit executes in the   same-cycle cases
                                          cycle of a job creation naming it
``c_same_cycle_abort_end``                an abort of a job in the cycle of its end   same-cycle cases
                                          decision
``c_same_cycle_expiry_response``          a response closes a read in the cycle its   same-cycle cases
                                          timer expires
``c_same_cycle_status_decode``            a status-only packet waits in the cycle a   same-cycle cases
                                          decode packet becomes pending
``c_same_cycle_counter_events``           two read timers expire in one cycle, the    same-cycle cases
                                          two events of ``CNT_TIMEOUT``
``c_beat_held_disabled``                  a beat waits in the input register while    ``jobs_disable``
                                          the block is disabled and the next beat is
                                          offered, both followed from the ports
========================================  ==========================================  ====================

The last column names the case that hits the point. With the job-flow and race cases
in the suite, every point was hit in the last full run of ``make coverage`` (33 of 33),
before ``c_beat_held_disabled`` was added. That point has been run only with
``jobs_disable`` on the coverage build, where it was hit in 1,193 cycles.

Invariants
----------

The RTL and the testbenches carry concurrent assertions for the three invariants of
the design. Every ECN output holds six distinct symbols in order of reliability
(``a_out_distinct``, ``a_out_ordered`` and ``a_out_first_zero`` in ``vy_ecn``). A job
reports success only with a zero syndrome accumulator (``a_syn_zero_acc`` and
``a_success_zero``, which ``tb_top`` binds into ``vy_synd_acc`` and ``vy_sched_ctrl``),
and the model checks H times the decision of every packet. The latency follows the
formula, which the testbench checks on every decode packet whose output ready stayed
high (cases with random back-pressure skip it). Handshakes, FIFOs and the stream
order of ``vy_sched`` carry their own assertions.

The testbench checks the input ready rule in every case. A beat stays in the input
register from its acceptance to the next cycle with ready high, so the testbench knows
from the port whether the register is empty. It follows ``CTRL.enable`` from the
writes on the bus, and a written enable reaches the input two cycles after the later
of the write's AW and W handshakes, in the cycle of its BVALID. From that cycle on
ready must be low while the enable is clear, and high while it is set and the register
is empty. The older check of ``tb_top`` still allows either value in the cycle before,
and the exact one in ``tb_flow.svh`` subsumes it. The checks are shown to fail on
planted faults by the checker probes of the Mutation testing document. A stall with a
beat in the register cannot be seen at the port, so neither can catch a ready that
stays high one cycle into such a stall. The beat accepted in that cycle overwrites the
waiting one, and only the packet checks can see the result.

The same record of register writes gives the epoch and offsets that each read request
must carry, those of the cycle before the request is first presented, and the channel
model checks every request against them. The channel model also notes the cycle in
which the block takes every accepted beat. A decode line of a script case can name the
cycle in which the last beat of its read must be taken, for a beat that waited in the
input register while the block was disabled, and the latency timeline then starts
from that cycle.

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*/*.sby`` with SymbiYosys, four at a time, and
prints one line per proof with its mode, depth, result and wall time. It fails when a
proof fails, ends undecided or in error, runs past ten minutes, when a tool is missing
or when no proof is found. A proof that fails or does not finish on a listed known
issue is named in ``FORMAL_KNOWN_FAIL`` in the ``Makefile`` and left out of the run.
``scripts/run_formal.py --run-known`` runs it as well and reports its result apart.

The properties of the RTL are written with ``VY_PROVE``, so each one is a concurrent
assertion in every Verilator run and a clocked immediate assertion under ``FORMAL``.
Each proof has a small harness in its folder that instantiates the units, holds the
environment assumptions (reset in the first cycle and the input rules of the
specification) and adds the properties that span more than one unit or need a
reference. In ``pages``, ``synd_out``, ``held_end``, ``rrc`` and ``regs`` those harness
properties run only in the proofs.

The ECN, selector and syndrome proofs keep their properties in checker modules next
to the harness instead, also written with ``VY_PROVE``: ``vy_ecn_invariants``,
``vy_sel6of16_contract``, ``vy_sel6of16_ranks``, ``vy_synd_acc_check`` and
``vy_sched_ctrl_check``. The harness connects a checker to the internal signals of
its unit by hierarchical reference, and the testbenches bind the same checker into
the same unit, so every line is both proved and checked in simulation. ``tb_ecn``
binds all three ECN and selector checkers, ``tb_cnp`` binds the ECN invariants and
the selector contract into each of its 48 ECNs (the rank steps cost 4,096 terms per
selector), and ``tb_top`` binds the two syndrome checkers. The bindings are part of
every build except the gate-level one, so in the CI run on the final RTL the whole
check-node suite (18 tests) and all 47 top-level cases ran with the checkers and pass.

A proof can assume what another one proves. ``chformal -assert2assume`` turns the
assertions of a checker into assumptions, and the ECN proof replaces the selector by
free outputs (``cutpoint``) that follow ``vy_sel6of16_contract``. Note that a clocked
check samples its signals one step late, so a bounded run must go one step past the
last cycle it is meant to check. The ``cover`` tasks show that the checked outputs
are reached within the depth.

======================  ============================================  =================  ===========  ==========================================
proof                   what it proves                                size               mode         what it leaves out
======================  ============================================  =================  ===========  ==========================================
``sel/sel6of16``        ``vy_sel6of16`` against ``select``            7 candidates       BMC depth 5  16 candidates, see below. With fewer than
                        (``a_select``): slot k holds the best valid   (``Cands``),       (complete)   six valid candidates only the filled slots
                        candidate left after slots 0 to k-1 with its  6-bit values                    are checked. The 7-bit values of
                        value, ties to the lower symbol, for any                                      ``vy_vnp_lane``.
                        enable, values and mask. Also the slot form
                        that ``ecn`` assumes (every filled slot
                        holds a valid candidate with its value and
                        ranks ahead of the next, and with six or
                        more valid candidates none left out ranks
                        ahead of slot 5) and the rank steps of
                        ``vy_sel6of16_ranks``
``sel/sel6of16_full``   The same at 16 candidates, with the rank      16 candidates,     BMC depth    Does not finish, so it is listed in
                        steps assumed in the contract task            6-bit values       5, known     ``FORMAL_KNOWN_FAIL`` and left out of
                                                                                         failure      ``make formal``.
``ecn/ecn``             ``vy_ecn`` for any two input lists with       full size          BMC depth 7  The selector, which follows its contract
                        distinct symbols and nondecreasing LLRs:                         (complete),  as proved at 7 candidates. That every LLR
                        every output holds six distinct symbols in                       cover        is the best sum of its symbol, which
                        order of reliability, ties to the lower                                       ``tb_ecn`` checks against the model.
                        symbol, and its first LLR is 0. Task
                        ``rows`` proves that the six sums a0 + b_j
                        reach six different present symbols,
                        ``count`` that six or more symbols are then
                        present, and ``output`` the invariants
``pages/pages``         ``vy_ingest`` with ``vy_sched_ctrl``: every   full size          prove, PDR   The page data. The strobe-count memory and
                        channel page has exactly one owner (free,                                     the selectors of ``vy_ingest`` are black
                        converting, queued or decoding), free plus                                    boxes. Job state, aborts, timers, the
                        held pages equal two, a conversion takes a                                    syndrome result and the output buffer are
                        free page, and decodes start in the order                                     free inputs, which covers more than
                        their pages became ready. Also the seven                                      ``vy_rrc`` and ``vy_synd`` can do.
                        ``VY_PROVE`` lines of both units
``synd/synd_acc``       ``vy_synd_acc`` with ``vy_sched_ctrl``: a     full size          prove,       That the accumulator equals H times the
                        syndrome result comes exactly three cycles                       k-induction  decisions, and that the tested parity is
                        after its zero test and is zero only when                        depth 8,     the one whose decisions are sent
                        the accumulator of the tested parity holds                       cover        (``dec_end.dpar``). The model checks both
                        all zeros, and an end decision with success,                                  on every packet. The retire and update
                        or a held one, follows a zero result of the                                   streams are free, with iteration ends at
                        running decode. With ``synd_out`` this gives                                  least three cycles apart and results only
                        SUCCESS only with a zero accumulator                                          while a decode runs and no end decision
                                                                                                      waits.
``synd/synd_out``       ``vy_synd_out`` on ``m_axis``: every          28 payload         prove, PDR   The decisions and the payload contents.
                        emitting end decision is taken with no        columns            (unbounded)  The end decisions come from free inputs
                        packet pending, gives one packet of all its   (``PayloadCols``,               under the rules of ``vy_sched_ctrl``, and
                        payload beats and then its status beat, a     8-row profiles)                 ``synd_acc`` proves their success flag.
                        status-only beat never falls inside it,                                       The first cycle after reset, in which
                        SUCCESS appears exactly for a successful                                      ``obuf_free`` is still low. That
                        decision, TUSER marks the status beat, and                                    ``vy_sched_ctrl`` takes a held decision
                        with ready held high the packet leaves                                        when ``obuf_free`` rises, which
                        within 58 cycles. The run of status-only                                      ``held_end`` proves.
                        beats after a status handshake H, followed
                        by the harness at the ports: ``obuf_free``
                        is low in every cycle of the run
                        (``a_run_holds_free``) and high in every
                        other cycle with no decode packet pending
                        (``a_idle_free``), the run ends after at
                        most 32 loads and frees the buffer in the
                        next cycle (``a_run_end_free``), every run
                        cycle with a free output register loads a
                        beat (``a_run_load_every``), and with ready
                        held high from H the run is over by H + 32
                        (``a_run_bound``). Also the twelve
                        ``VY_PROVE`` lines of the unit
``synd/held_end``       ``vy_sched_ctrl`` with ``vy_synd_out``,       28 payload         prove, PDR   Whether a decode ends with a packet. The
                        joined by ``obuf_free`` as in the top level.  columns (8-row     (unbounded)  harness reads that from ``hold_q``,
                        No emitting end decision is taken while a     profiles)          and cover,   ``end_now`` and ``emit_now`` of
                        decode packet is pending                                         depth 100    ``vy_sched_ctrl``. The ready queue,
                        (``a_end_after_packet``) or in the run of                                     syndrome results and aborts are free, and
                        status-only beats after its status handshake                                  the assertions of both units are left to
                        H (``a_end_after_run``). A held decision is                                   ``pages`` and ``synd_out``.
                        taken in the first cycle after the run,
                        which is H + 1 when no beat is queued there
                        (``a_held_end_taken``), and a decision at
                        its own Y is taken there whenever that cycle
                        is outside both (``a_own_end_taken``). No
                        status-only beat is loaded in the cycle of
                        an end decision (``a_end_not_on_load``), and
                        with ready held high from H a held decision
                        is taken by H + 33 (``a_held_bound``)
======================  ============================================  =================  ===========  ==========================================

The harness of ``pages`` checks the ready order against its own list of ready pages,
from which a dropped page is removed, and the owner count through the state of both
units, because no single module sees both sides.

The harness of ``synd_out`` follows the run of status-only beats (Status-only
packets in the Interface document) at the ports of the unit with the counts of
``vy_status_only_run``, which ``held_end`` shares, and never looks at ``window_q`` or
``run_loads_q``. A status-only beat is queued from the
cycle after its handshake on ``so`` until it is loaded. A load shows in the next
cycle as a new status-only beat in the output register, so the counts lag by a cycle
and add the load seen in the current one. The status handshake H of a decode packet
is an accepted last beat with SUCCESS or FAIL, and a decode packet is pending from the
cycle after its end decision up to H. The first cycle after reset is left out, because
``obuf_free`` leaves reset low.

We applied faults to scratch copies of ``vy_synd_out.sv`` to show that these
properties can fail, and ran each with ``sby -f synd_out.sby`` on the 8-core machine
shared with other runs. PDR stops at the first property it refutes, so the fault
that never opens the run was also run with ``a_run_load_every`` taken out:

==============================================  ======================  ====  ======
RTL                                             result                  step  time
==============================================  ======================  ====  ======
unchanged                                       pass                    --    37 s
the run never opens (``window_d = run``)        ``a_run_load_every``    84    5 s
                                                fails
the same, without ``a_run_load_every``          ``a_run_holds_free``    62    4 s
                                                fails
the 32-load limit ignored (``obuf_free`` low    ``a_idle_free`` and     101   20 s
while the window is open and a beat is held)    ``a_run_end_free``
                                                fail
probe p08, the run ends after 31 loads          ``a_run_holds_free``    102   29 s
                                                fails
probe p09, the run ends after 33 loads          ``a_idle_free`` and     96    36 s
                                                ``a_run_end_free``
                                                fail
==============================================  ======================  ====  ======

The proof has no cover task. In a scratch BMC cover run of depth 100 on the unchanged
RTL (smtbmc with yices, 6 minutes), the harness reached a run that the 32-load limit
ended with a beat still queued and ready held high since H (step 94), and a run of
two loads that ended with no beat queued (step 64).

The proof ``held_end`` joins both ends of ``obuf_free``, so it checks the rule of the
Interface document for the end decision itself rather than for the flop between the
units. Its environment is that of the neighbours: reset in the first cycle, syndrome
results only while a decode runs and no decision is held (as ``vy_sched_ctrl``
asserts in simulation), and status-only completions that are never SUCCESS or FAIL
and hold until taken. Iteration limits, ready entries, aborts, buffer words and
``m_axis_tready_i`` are free. The harness reads whether an emitting end decision is
due from ``vy_sched_ctrl`` (``hold_q``, or ``end_now`` with ``emit_now`` at its own
Y), because which decodes end with a packet is checked by ``synd_acc`` and the model,
and this proof is about the cycle in which the decision is taken.

PDR closes the proof without a depth, so the bound of the rule is the property
``a_held_bound`` and not a depth. The cover task runs BMC to depth 100, which is
enough for the longest case. The first status handshake that a held decision waits
for falls at step 63 at the earliest, and the limit case adds 33 cycles. The task
reaches these cases:

============================================================================  ====
case                                                                          step
============================================================================  ====
a decision at its own Y taken ahead of a queued status-only beat              5
a held decision taken in H + 1, no beat queued there                          64
a held decision taken in H + 2, after the one beat queued in H                65
a held decision taken in H + 33, after 32 loads with ready held high since H  96
============================================================================  ====

The last case shows that the bound of H + 33 is exact. On one core the prove task
took 18 s and the cover task 29 s. The checker probes p10 to p17 (Mutation testing
document) plant faults in copies of ``vy_synd_out`` and ``vy_sched_ctrl``, and each
one fails the assertion of this proof that its row names.

The ECN proof assumes the slot form of the selector contract rather than ``select``
itself. An earlier harness that held the selector outputs to ``select`` did not
finish within ten minutes, because the solver then has to derive the order of the
six picks, which the slot form states directly. Both forms are proved together at 7
candidates, and in simulation both are checked in every selector of ``tb_ecn`` and
``tb_cnp``.

At 16 candidates no run of the selector finished within ten minutes, on the 8-core
machine shared with synthesis and layout runs (load about 20). The following were
tried, each as a complete BMC:

=============================================  ===========================================
run                                            result
=============================================  ===========================================
``a_select`` alone, 6-bit values               past 11 minutes with yices, boolector,
                                               bitwuzla, abc bmc3 and abc pdr
``a_select`` alone, values of 1, 2 and 3 bits  past 7 minutes with yices
rank steps, 6-bit values                       comparison order in 1 minute, monotone
                                               step past 5 minutes, successor step past
                                               8 minutes, an added transitivity step past
                                               5 minutes
slot form with the rank steps assumed          fill and order past 8 minutes, the
                                               best-candidate check 4.5 minutes for its
                                               first step
``a_select`` with the rank steps assumed       past 6 minutes
slot form alone, 2-bit values                  past 9 minutes
=============================================  ===========================================

The hard part is the counting behind the ranks. A solver shows quickly that a
superset has at least as many bits set, but not that the OR of six different
one-hot vectors has at most six bits set.

The last run of ``scripts/run_formal.py --jobs 4`` with ``sel/sel6of16_full`` left
out, on the same shared machine, passed all seven proofs in 4.4 minutes. Tasks of one
proof run side by side, so a proof takes as long as its slowest task. ``make formal``
in the CI run on the final RTL passed all seven again, the longest being
``rrc/vy_rrc`` at 195 s.

====================  ==============================================  ===========
proof                 tasks                                           wall time
====================  ==============================================  ===========
``ecn/ecn``           rows 23 s, count 42 s, output 43 s, cover 25 s  44 s
``pages/pages``       one                                             45 s
``regs/vy_regs``      prove 84 s, progress 93 s                       94 s
``rrc/vy_rrc``        prove 79 s, cover 260 s                         261 s
``sel/sel6of16``      ranks 40 s, contract 104 s                      105 s
``synd/synd_acc``     prove 56 s, cover 66 s                          67 s
``synd/synd_out``     one                                             18 s
====================  ==============================================  ===========

The ``synd_out`` time above is from before its harness followed the run of
status-only beats. With those properties the proof passed alone in 37 s (see the
table of faults above) and in 17.7 s in the ``make formal`` of the last CI run, where
``rrc/vy_rrc`` took 155 s.

The proofs of ``vy_rrc`` and ``vy_regs`` have their own tables, because they list more properties.

========  ========  =====================  ==============================================
unit      size      run                    properties
========  ========  =====================  ==============================================
vy_rrc    4 tags    k-induction, depth 12  at most one outstanding request per tag,
                    (full proof), and      requests and status-only completions leave
                    cover to depth 30      in the order they were queued, a request
                                           queued as soon as it can be sent, one end and
                                           one status-only completion or decode packet
                                           per job, a tag free only once its status
                                           beat is accepted, one holder of a job's data,
                                           a queued request presented within 6 cycles
                                           (tags + 2) while the request port is ready,
                                           both outputs held until accepted, the jobs
                                           picked for the abort chain and the request
                                           port equal to their job contexts, the dropped
                                           and late response events as the ports define
                                           them
========  ========  =====================  ==============================================

The ``vy_rrc`` harness lets the neighbours act only on jobs in the state their
events need, as ``vy_rrc`` asserts in simulation: a page starts a read only of a free
tag or of a sent request, the data moves from the input to the ready queue, the core
and the output buffer one holder at a time, and a packet leaves only once the output
holds it. Its cover run reaches two requests queued in one cycle, three requests
in the request FIFO, a full status-only FIFO, every job ending in one cycle, a tag reused while its old request is still
outstanding, a cancelled request dropped at the head while its tag already
waits with a new one, and a late error response after its job has ended, both
before and after the tag is reused.

The harness keeps its own record of the outstanding requests from ``rd_req`` and
``rd_rsp``. A read that starts without a job creation answers the tag's outstanding
request, and it stays complete from the cycle in which the block takes its last beat
until the tag's next request is accepted. An error response that closes a request is
late exactly when that read is complete, or completes in the response's cycle, and
the job's state plays no part. A few lemmas tie this record to the job contexts, so
that the induction closes.

Both tasks of ``dv/formal/rrc/vy_rrc.sby`` pass: the proof
closes by induction in about a minute, and every cover is reached by step 19. The
cover task writes its traces with ``vcd_sim on``, which has Yosys replay each witness
into the VCD file. Dumping the traces from the solver took 302 of the 350 s of the
task in a CI run, because Bitwuzla is asked for every signal at every step.

=========  ===========================  ============================================  ===================
unit       proof                        properties                                    result
=========  ===========================  ============================================  ===================
vy_regs    ``dv/formal/regs/            one B per accepted write and one R per        full proof by
           vy_regs.sby``, tasks         accepted read, in acceptance order, none      k-induction (depth
           ``prove`` and ``progress``   without a request; valid and payload held     8) in both tasks
                                        until ready on B and R; a read of any
                                        read-write register or profile entry
                                        returns the value at its acceptance, and
                                        the reset value after reset (shadow
                                        address chosen by the solver); unlisted
                                        bits read 0; every counter event counted; a
                                        profile write never applied in the cycle
                                        of a job creation naming it; in
                                        ``progress``, BVALID within 2 and RVALID
                                        within 3 cycles of acceptance plus the
                                        cycles the commit engine keeps the table
                                        port (runs of at most 3 cycles)
=========  ===========================  ============================================  ===================

The vy_regs proof leaves the commit engine, the job events and the AXI4-Lite ready
inputs free, and takes reset at any cycle. Registers that change on their own
(status, counters, ``IRQ_STATUS``) are not shadowed. The assertions in ``vy_regs_axil``
and ``vy_regs_file`` also run in every top-level test. The harness properties run in
Verilator on ``dv/formal/regs/vy_regs_fv_tb.sv``, which drives 200,000 cycles of random
AXI4-Lite traffic, table-port use and resets through the harness. Its seed picks the
shadow address, and seeds 1 to 5 cover every choice:

.. code-block:: none

   verilator --binary --timing --assert --timescale 1ns/1ps -F rtl/vy_nbldpc.f \
     dv/formal/regs/vy_regs_fv.sv dv/formal/regs/vy_regs_fv_tb.sv \
     --top-module vy_regs_fv_tb -Mdir build/fv_regs -o vy_regs_fv_tb
   build/fv_regs/vy_regs_fv_tb +seed=1

The proof was run with ``sby -f dv/formal/regs/vy_regs.sby`` from the repository root,
and the random run with seeds 1 to 5, all passing. ``make formal`` runs every
``dv/formal/*/*.sby``, but no make target runs the random harness test.

Equivalence of vy_rrc with an earlier revision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/rrc_equiv/run.sh REV`` proves that the current ``vy_rrc`` behaves at its
ports exactly as the ``vy_rrc`` of revision ``REV`` (``c6769a0`` by default), at the
full size of 32 tags. We use it when a change of ``vy_rrc`` is meant to restructure
the logic only. The script takes the old package and ``rtl/rrc`` with ``git show`` into
a temporary folder, renames their modules, and builds a flat miter of both copies
(``vy_rrc_equiv.sv``). ``share_state.py`` then lets both copies read the registers of
the current copy, matching the registers of the two by name and bit, and adds an
assertion that the old copy's next state equals the current one from the second
cycle on. SymbiYosys proves the miter with ``smtbmc bitwuzla`` at depth 2.

Because the first cycle starts from any register state, the proof shows that for
every state of the registers and every input, both copies give the same outputs and
the same next state. From any pair of matching states, which includes every reset
state, the ports of the two therefore agree in every later cycle. A register that
exists in only one revision is left to its own copy and named in the output, and the
proof then fails unless that register never reaches a port, so the check suits
changes that keep the registers.

Against ``c6769a0`` the proof passes in about 30 s. It fails, as it must, on copies
of the current RTL with one deliberate change each: the read-done update of
``out_done_d`` (caught by the next-state assertion at step 1), the emit term of the
retry choice in ``vy_rrc_expire`` (caught at the ports) and the abort step of
``vy_rrc_job``. The script prints ``PASS`` or ``FAIL`` and exits non-zero on a
difference, on a missing tool, or when the proof does not finish, and it keeps its
folder after a failure for the trace. CI does not run it, and ``make formal`` does
not find it because the folder holds no ``.sby`` file.

Gate-level checks
-----------------

``make gate`` checks the netlist that ``make synth`` leaves in
``BUILD/synth_vy_nbldpc/<part>/netlist.v``, where the parts are ``vy_cnp_lane``,
``vy_vnp_lane`` and ``vy_nbldpc`` (the top with the lanes as black boxes).
``GATE_NETLIST`` points it at another synthesis folder. It fails at once when a part's
netlist, the ASAP7 cell models or the ASAP7 Liberty files are missing. It runs two
checks, ``make gate-reset`` and then ``make gate-smoke``.

The two checks use different cell models. The reset check runs in Icarus on the flow's
TT cell models from ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` (the five
``asap7sc7p5t_*_RVT_TT_*.v`` files), because it depends on how X passes through the
cells. The smoke case runs in Verilator on plain models that we generate from the
Liberty files, because the whole netlist could not be verilated with the TT models.
Both read the macro models in ``syn/models``. The netlists use two flops,
``DFFHQx4`` without reset and ``DFFASRHQNx1`` with the asynchronous reset. The clock
reaches every flop and macro without a buffer, so a zero-delay simulation has no race
between flops, and the testbenches drive the inputs at the falling edge.

TT cell models
~~~~~~~~~~~~~~

The TT models are functional, but every flop is built from UDP tables, and its data
and clock reach the UDP through the delayed nets of a ``$setuphold`` check in the
cell's specify block. Icarus connects the delayed nets to the cell pins when it runs
without ``-gspecify``, and prints a ``sorry`` line for each edge-sensitive ``ifnone``
path, which is harmless. The flow's own ``dff.v`` and ``empty.v`` are not used,
because ``dff.v`` defines the ``DFFHQN`` cells a second time.

Generated cell models
~~~~~~~~~~~~~~~~~~~~~

``make gate-models`` writes the models of the smoke case into ``BUILD/gate/models``,
and nothing of it is committed. ``dv/gate/cell_models.py`` reads the five RVT TT
Liberty files of ``$FLOW_HOME/platforms/asap7/lib/NLDM`` (``AO``, ``INVBUF``, ``OA``,
``SEQ`` and ``SIMPLE``) and writes a model of every cell the three netlists use. A
combinational cell becomes one ``assign`` of its ``function`` attribute, and a flop an
``always`` block on the rising clock edge and the falling edge of each clear and
preset pin, as its ``ff`` group gives them. For example, ``AO21x1_ASAP7_75t_R`` becomes
``assign Y = (A1 & A2) | (B);``. The script fails on a cell it cannot read, such as
a latch or a function with an operator it does not know.

``dv/gate/inline_cells.py`` then rewrites every cell instance of the three netlists as
the statements of its model on the instance's nets: an ``assign`` for each
combinational cell, and a ``reg``, an ``always`` block and an ``assign`` for each flop
(named ``flop_state_<n>``). Only the macros remain instances. Every cell keeps its own
statements, and no cell is merged or dropped. We do this because Verilator's inlining
step walks the whole instance list of a module once for each instance, so its time
grows with the square of the instance count. With the 79,752 ``DFFHQx4`` instances of
the top it did not finish. The TT-model builds of the whole netlist, with a module instance
for every cell, probably stalled in the same step.

The ``DFFASRHQNx1`` model reacts only to the falling edge of ``SETN`` and ``RESETN``,
so it would keep the wrong state if one of them were released while the other is still
low. Every instance in the netlists ties one of the two to a ``TIEHI`` cell (``SETN``
for a flop that resets to 0, ``RESETN`` for one that resets to 1), and
``cell_models.py`` fails on an instance that does not.

When they were first written, the generated models were compared with the TT models
in Icarus, cell by cell for every input combination and on each lane netlist for
2,000 random cycles, and matched. That comparison served the localization below and
is no longer part of the repository. The smoke and soft cases that now pass on the
whole netlist exercise every cell the netlists use.

Reset from X
~~~~~~~~~~~~

``make gate-reset`` runs three plain-Verilog testbenches in Icarus, because Icarus
cannot read the SystemVerilog testbench. ``dv/gate/tb_gate_reset.v`` runs on the top
netlist, and ``tb_gate_reset_cnp.v`` and ``tb_gate_reset_vnp.v`` on one lane netlist
each. ``make gate-reset-top``, ``gate-reset-cnp`` and ``gate-reset-vnp`` run one of
them. In all three, every flop and macro output starts at X and every input is
held at a known idle value. Reset falls a quarter cycle before the first clock edge
and stays low for 16 cycles, and the checks run a quarter cycle before each rising
edge from the first edge on. Each testbench prints one ``PASS gate reset <part>`` or
``FAIL gate reset <part>`` line per part, and ``dv/gate/check_reset.py`` fails the
target on a missing line or on a ``FAIL`` line of a part that is not listed in
``GATE_RESET_KNOWN_FAIL``. That list is empty.

Reset from X of the top
~~~~~~~~~~~~~~~~~~~~~~~

The top runs with the 16 + 16 lanes replaced by stand-ins (see below). Its idle inputs
are valids low, output and response ready high and data 0. In part ``top`` the block
idles for 200 cycles after reset, reads ``ID`` and writes ``IRQ_ENABLE`` with its reset
value.

Part ``top_x_data`` follows in the same run and drives X on every data input whose
valid is low: ``s_axis_tdata_i``, ``s_axis_tlast_i``, ``s_axis_tuser_i``, ``rd_rsp_i``,
AWADDR, WDATA and ARADDR. Each of them is known only while its valid is high and goes
back to X after the handshake. WSTRB is X throughout, because the block ignores it. The
part writes ``CTRL`` with ``enable`` set and epoch 1, so that the input register
samples the stream with ``s_axis_tready_o`` high, idles for 64 cycles, and then reads
``ID`` and writes ``IRQ_ENABLE`` again. Note that the Interface document does not list
these inputs as ignored. It says that the streams follow the AXI4-Stream valid/ready
rules, under which a payload means nothing while its valid is low, and we take the
same rule for the AXI4-Lite channels. X on the valid and ready inputs is not tried.

========================================  ========================================  ==============
check                                     signals                                   parts
========================================  ========================================  ==============
known (neither X nor Z)                   every valid and ready output,             both
                                          ``m_axis_tlast_o``, ``irq_o``,
                                          ``s_axil_bresp_o``, ``s_axil_rresp_o``
low while ``rst_ni`` is low               every valid and ready output              ``top``
low                                       ``irq_o``                                 both
high in every cycle after reset           ``rd_rsp_ready_o``                        both
``0x5659_0100`` with OKAY                 the read of ``ID``                        both
OKAY                                      the write of ``IRQ_ENABLE``               both
OKAY                                      the write of ``CTRL``                     ``top_x_data``
high at the end, with the block enabled   ``s_axis_tready_o``                       ``top_x_data``
========================================  ========================================  ==============

The expected levels are those of the reset section of the Interface document. An error line
names the output and prints every control output of that cycle.

The lanes are not simulated in the top run. ``dv/gate/x_lanes.py`` writes a stand-in
for each lane netlist with the same ports and X on every output. Icarus needs about
11 KB per cell to compile a netlist (measured on the two lane netlists), so the whole
design would need about 17 GB, against about 6 GB without the lanes. A lane output
that is X is never more known than the real lane's output, and the gate primitives and
flop tables of the cell models never make an output less known when an input becomes
known. A pass with the stand-ins therefore also holds for the whole netlist, and it
shows that no control output of the top depends on lane data while the block idles
and takes register accesses. A failure that comes from a stand-in would have to be
run again on the whole netlist.

Reset from X of the lanes
~~~~~~~~~~~~~~~~~~~~~~~~~

A lane has no control output. Every valid, select and buffer control of the check
node comes from the sequencer of ``vy_cnp``, and the valids of the V2C lists and
updates come from the pipelines of ``vy_vnp``, which are all in the top netlist. The
lane outputs are data and may stay X until the first operation writes them:

================  ==============================  =========================================
lane              data output                     written by
================  ==============================  =========================================
``vy_cnp_lane``   ``c2v_o``                       an exit (``out_valid_i``), 9 cycles later
``vy_vnp_lane``   ``v2c_o``                       a read (``rd_valid_i``), 7 cycles later
``vy_vnp_lane``   ``upd_post_o``, ``upd_dec_o``   a retire (``ret_valid_i``), 5 cycles later
================  ==============================  =========================================

What must be known after reset is the control that a lane keeps for itself. The lane
testbenches reach it through the instance and port names of the netlist:

===============  ================================================  ========================
lane             signals                                           check
===============  ================================================  ========================
``vy_cnp_lane``  ``we_i`` and ``re_i`` of ``u_pipe.u_v2c_buf``      known, low while idle
                 and ``u_pipe.u_fwd_buf``, ``wen_in`` and
                 ``ren_in`` of their four macros, ``valid_o`` of
                 ``u_fwd_ecn``, ``u_bwd_ecn`` and ``u_merge_ecn``
``vy_cnp_lane``  ``waddr_i`` and ``raddr_i`` of both buffers       known, 0 in reset
``vy_vnp_lane``  ``we_i`` and ``re_i`` of ``u_hold``,              known, low while idle
                 ``wen_in`` and ``ren_in`` of its four macros,
                 ``en_i`` of ``u_sel``
both             the data outputs above                            known from the cycle the
                                                                   operation reaches them
===============  ================================================  ========================

The enables are checked at the macro pins as well as at the wrapper, because the macro
model skips a write whose enable is X, so such an X would show nowhere later. They are
also checked once in reset before the first clock edge. The valid pipelines shift in
the idle valid, so a flop that had lost its asynchronous reset would be cleared by the
first edge in reset and pass every later check.

The inputs idle with every valid, enable and select low, data 0 and both gamma inputs
at their register reset value of 8. After 32 idle cycles each testbench runs one
operation on known data. The check-node lane takes one V2C list with coefficient 1
into its V2C buffer, sends it as F_0 through the forward ECN into the forward buffer
and out through the exit, reads both buffer words back and runs the backward and
merge ECNs once. The variable-node lane reads one edge of the first iteration into
hold slot 37 and retires it. After 12 cycles to drain and 32 more idle cycles the
enables must be low again. The data inputs of the lanes stay at 0 while idle, so X on
them is not tried.

We checked that the checks can fail by running them on copies in the build folder. A
``vy_vnp_lane`` netlist with the reset of ``read_valid_q[4]`` tied off fails on
``u_hold.we_i`` and ``u_sel.en_i`` before the first edge, a ``vy_cnp_lane`` netlist
with the reset of ``v2c_waddr_q[3]`` tied off fails on the buffer address, and lane
testbenches with X operation data fail on ``c2v_o``, ``v2c_o`` and ``upd_*_o``. A top
testbench with X on ``s_axis_tvalid_i`` in part ``top_x_data`` fails on
``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``m_axis_tlast_o``.

Smoke case on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-smoke`` runs the ``smoke`` case through ``dv/tb/run_top.py --netlist``.
The runner builds ``tb_top`` from ``dv/tb/tb_gate.f``, which holds ``vy_pkg`` for the
port types and every testbench file except ``vy_cover.sv`` and ``vy_cover_ecn.sv``,
with ``VY_GATE`` defined, and adds the cell models, the macro models and the three
netlists. The cover points watch signals inside the design that a netlist no longer
has, so ``tb_top`` leaves ``vy_cover`` and the proof checkers out under ``VY_GATE``
and says so in the build log (``gate-level build: vy_cover, vy_cover_ecn and the proof
checkers are left out``). The netlist carries none of the RTL's assertions. Every
check of the testbench itself runs as in ``make test``: the scoreboard against the
model, the latency check, the watchdog and the handshake checks of the bus models.
``make gate-smoke`` requires a ``PASS`` line with every expected packet received and a
latency check of at least one packet with zero cycles of deviation, because the
testbench skips the latency check under back-pressure.

The gate build and its case times are kept apart from those of ``make test`` (in
``BUILD/gate``). The runner builds it in three steps, one after the other, so the peak
memory is that of the largest step:

1. ``vy_cnp_lane`` as a Verilator library (``--lib-create``) from its rewritten netlist.
2. ``vy_vnp_lane`` in the same way.
3. ``tb_top`` on the rewritten top netlist, with the two libraries in place of the lane
   netlists, so each lane is verilated and compiled once for its 16 instances.

The wrapper that ``--lib-create`` writes lets every output of a library follow every
input through its combinational update. The two lanes feed each other (``c2v_o`` into
``c2v_new_i``, ``v2c_o`` into ``v2c_i``), so Verilator sees a loop, and when it breaks
the loop on the wrapper's call counter the start of the simulation never settles.
Every lane output leaves a flop, so the runner builds ``tb_top`` on a copy of each
wrapper whose outputs come from the clocked update alone, and the copy stops the run
with an error if a combinational update ever moves an output between clock edges.

``dv/gate/netlist.vlt`` keeps every synthesized submodule of the top a module of its
own (``no_inline``), so no module grows to the 540,000 cells of the whole top. DFG
optimizations are off (``-fno-dfg``) and the generated C++ is compiled at ``-O0``,
because ``-Os`` compiles about ten times slower. ``GATE_BUILD_TIMEOUT`` (three hours by
default) limits the three steps together. On the shared machine we run the target
under a memory limit (``prlimit --as=10000000000 make gate-smoke``).

Results
~~~~~~~

The netlist below is of the RTL of this repository as it stands. ``make gate`` ran the reset checks, the smoke case and the two soft
cases (``make gate-soft``, cases ``gate/gate_soft_default`` and ``gate/gate_soft_worn``
in ``dv/tests/cases/gate``) one after the other, the three cases on one build with
three jobs, beside a layout and other runs on the shared machine.

==================  =====================================================  ======================
run                 result                                                 make target
==================  =====================================================  ======================
build               670 s (``vy_cnp_lane`` 91 s, ``vy_vnp_lane`` 35 s,     ``make gate-smoke``
                    ``tb_top`` 544 s)
smoke               PASS, 4 of 4 packets bit-exact, latency checked on 4    ``make gate-smoke``
                    packets with 0 cycles off, simulated in 135 s
step 2, default     PASS, 2 of 2 packets bit-exact, latency checked on 2    ``make gate-soft``
profile             packets with 0 cycles off, simulated in 333 s
soft steps, worn    PASS, 2 of 2 packets bit-exact, latency checked on 2    ``make gate-soft``
profile             packets with 0 cycles off, simulated in 333 s
reset, top          PASS, 227 and 79 cycles checked (``top``,              ``make gate-reset-top``
                    ``top_x_data``)
reset, lanes        PASS, 107 and 105 cycles checked                       ``make gate-reset-cnp``,
                                                                           ``make gate-reset-vnp``
==================  =====================================================  ======================

The whole ``make gate`` took 24 min 25 s of wall time, at a peak of 3.4 GiB.

The rotator fault
~~~~~~~~~~~~~~~~~

On the netlist of the RTL before the fix, the smoke case built and ran but no packet
matched: every decode ran to 10 iterations. Putting submodules of the top back in RTL
(a module swap in the netlist, a cosimulation of one synthesized module beside its
RTL, and a check that no lane output depends on a lane input in the same cycle)
traced it to the two rotators of ``vy_mem``, whose outputs had 8 of 16 lanes zero in
every cycle. The lane index of both rotator stages was a size cast of signed ``int``
arithmetic, for example ``data_i[ShiftW'(k-j*CoarseStep)]``. A size cast keeps the
signedness of its operand, so synthesis read the patterns 8 to 15 as -8 to -1,
outside ``[Lanes-1:0]``, while Verilator indexed with the bit pattern, so every RTL
simulation passed. The loop indices are now ``int unsigned``, every loop of the RTL
was audited for the same pattern (row 24 of the Design review), and the smoke and
soft cases above pass with both rotators synthesized. The localization targets and
scripts were removed once the fault was found.
