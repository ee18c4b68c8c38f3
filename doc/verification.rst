Verification
============

Every expected value comes from the transaction-level model in ``dv/model``, which is
written from ``specification.rst`` and ``interface.rst`` without reference to the RTL.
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
back-pressure or ready held high. Every run starts from random initial state
(``+verilator+rand+reset+2``) with assertions on.

Test plan
---------

The cases live in ``dv/tests/cases`` as JSON files with readable seed names. Cases
built by ``dv/model/gen_vectors.py`` stream codewords through the block, and the
``jobs_*`` and ``race_*`` cases are built by ``dv/model/gen_jobs.py`` as scripts of
register accesses, pages, responses and resets with exact expected outcomes. Every case runs on
the same testbench binary.

========================  ============================================================
case                      purpose
========================  ============================================================
``smoke``                 a few default-profile step-0 codewords at high SNR
``random``                200 step-0 codewords over an SNR range that includes
                          failures, random back-pressure and input gaps
``latency``               ready held high, iteration counts 1 to 10, zero deviation
``back_to_back``          reads with no input gap, convergence at odd and even
                          iteration counts
``special_*``             already valid input, convergence on the last allowed
                          iteration, ``ITER_MAX`` 0, exact LLR ties, an all-erasure
                          region, merged duplicates that saturate
``multistep``             jobs that finish at steps 0, 1 and 2
``soft_steps_*``          failures at step 0 that succeed at step 1 or 2, or fail at
                          step 2, on the default profile, and a step-1 erasure table
``worn``                  the 6-row profile with random back-pressure
``worn_latency``          the 6-row profile with ready held high
``all_tags``              32 jobs on tags 0 to 31, most of them needing step 1
``stall_example``         a loaded profile whose stall algorithm gives S_0 = 24
``short_first_layer``     back-to-back decodes of a profile whose first layer has
                          degree 3 after a layer of 18
``eight_row_column``      m = 8 with a column in all 8 rows
``two_rows``              m = 2, where a row follows itself
``jobs_abort``            abort while waiting for a read, while loading, in decode and
                          after the packet
``jobs_abort_all``        abort-all with jobs queued, and the latency of a job that
                          waits for the page an abort freed
``jobs_read``             error responses before, inside and after a read, an
                          interrupting page, responses with no request
``jobs_timer``            read timeout with tag reuse and late pages, back-pressure
                          that must not time out, ``WAIT_LIMIT`` under load
``jobs_input``            wrong page length, strobe order, header change, a live tag,
                          an invalid profile, stale epochs
``jobs_profile``          SLVERR on a referenced profile, a write clearing valid, a
                          bad commit and its error code
``jobs_reset``            reset in mid-page, mid-decode and mid-packet, outputs low in
                          reset, an access on every port in the first cycle after it,
                          stale-epoch traffic afterwards
``jobs_request_order``    read requests held at the port while tags 12, 20 and 3 fail
                          in that order, so they must leave as 12, 20, 3, and
                          status-only packets of tags 20, 12, 9, 6 and 3 queued behind a
                          held output, which must leave in that order
``jobs_request_age``      read requests held at the port while tag 3 and then tag 1
                          fail: tag 3 leaves first (age order, not tag order)
``race_axil``             a read and a write of the same register accepted in the same
                          cycle, the read one cycle after the write and one cycle before
                          it, for ``READ_TIMEOUT``, a profile entry and a W1C bit of
                          ``IRQ_STATUS``: only the read accepted after the write sees it
``race_profile``          a table write executed in the cycle of a job creation naming
                          the profile, and one accepted in that cycle: SLVERR, the job
                          decodes with the old table
``race_profile_before``   the same write executed one cycle before the creation: OKAY,
                          valid cleared, the page ends BAD_PROFILE
``race_abort_finish``     an abort mark set at the end decision of a success, and of a
                          failure at the job's last step: the job ends with its own
                          outcome and full packet
``race_abort_iteration``  an abort mark set one cycle before and at Y_1 of a decode
                          that may run two iterations: ABORTED, status only. One cycle
                          after Y_1 the decode runs on and fails with its full packet
``race_abort_request``    an abort mark set at, or one cycle before, a failed end
                          decision below the last step: ABORTED at step 0, no request.
                          One cycle after, with the request queued behind a held one:
                          ABORTED at step 1 and the request never presented
``race_output``           a status-only and a decode packet both pending when a held
                          output frees, and a waiting job whose abort mark falls from 3
                          cycles before to 1 cycle after a decode's end decision: decode
                          packet first, never delayed
``race_timer``            an error response and a good response in the cycle of the
                          read timer's expiry: READ_ERROR, and TIMEOUT with the request
                          closed so that the tag's next request leaves at once
``race_timer_late``       an error response one cycle after the expiry: TIMEOUT
``race_timer_together``   read timers of tags 9 and 2 reaching their limit in the same
                          cycle, with an error response for tag 9 in the next cycle:
                          tag 2 ends TIMEOUT and tag 9 READ_ERROR, in that order
``race_counter``          two read timers reaching their limit together, and two jobs
                          ended by ``WAIT_LIMIT`` with the second job created from one
                          cycle before to two cycles after the first one's end decision:
                          ``CNT_TIMEOUT`` counts both every time, and the read timers
                          end lowest tag first
``race_commit_read``      a read of a profile entry that waits while another profile
                          commits, with a write to the same entry in the same cycle or
                          the next: the read returns the old value, and in the same
                          cycle its R follows the write's B by one cycle. With the write
                          one cycle ahead, the read returns the new value
========================  ============================================================

Not yet covered: soft steps on the worn profile (its case generator is too slow
for CI so far) and an abort in the exact cycle of a decode start. ``all_tags`` does
not hold all 32 jobs live at once, because the channel model serves a requested read
within a few cycles.

The ``race_*`` cases hit the rows of the table of simultaneous requests in
``interface.rst`` in their exact cycle, counted as in its table of event cycles. A
register write executes in the cycle after its acceptance (the later of its AW and W
handshakes), so a profile write that meets a job creation is accepted one cycle before
the first beat of the page, and an ``ABORT`` write whose mark meets an end decision Y is
accepted at Y - 2. A read timer expires at Y + ``READ_TIMEOUT`` + 1 when nothing freezes
it. Y comes from the decode timing of ``specification.rst`` (``Y = E + T_conv + T_head +
I T_iter + T_tail - 2`` on an idle block). Every case checks with a ``CYCLE`` line that the
aimed transfer fell in the intended cycle, and where the document gives the cycles on
either side of a rule another outcome, the case runs those cycles too.

Two read timers of jobs whose end decisions are one decode apart only reach their limit
together when the older one is frozen for the whole gap. ``race_timer_together`` and
``race_counter`` therefore disable the input (``CTRL.enable`` low) from before the first
end decision until after the second. Both timers then count from the cycle in which
``s_axis_tready_o`` rises again, which the testbench takes from the port. The event
table gives no start cycle for the ``WAIT_LIMIT`` interval of a step-0 job, so the
``WAIT_LIMIT`` part of ``race_counter`` moves the job creation over four cycles and
checks the count only.

Known failures
--------------

This case fails on the current RTL and runs with ``--known-fail``:

========================  ===========================================================
case                      seen
========================  ===========================================================
``race_abort_iteration``  with the abort mark set at Y_1 (the ``ABORT`` write accepted
                          at Y_1 - 2), the decode runs on to Y_2 and the job ends with
                          a 64-beat payload packet instead of ABORTED. A mark set one
                          cycle earlier stops it at Y_1. At the final end decision the
                          same mark cycle is taken, as ``race_abort_request`` shows.
========================  ===========================================================

The earlier failures of ``race_abort_request``, ``race_profile_before`` and
``race_timer_late`` came from cycles that the cases had assumed before ``interface.rst``
defined them, and those cases pass now that they are aimed at the document's cycles.
``race_commit_read`` and ``jobs_request_order`` pass since the ``PROF_ENTRY`` read
ordering and the age-ordered request queue are in the RTL.


Formal proofs
-------------

``make formal`` runs every ``dv/formal/*/*.sby`` with SymbiYosys. A proof reads the
RTL through ``read_slang`` with ``-DFORMAL``, so every ``VY_PROVE`` line becomes an
immediate assertion for the solver, and the same line is a concurrent assertion in
every Verilator run of the testbenches. Each proof has a small harness that
instantiates the unit at a reduced size and holds its neighbours to their contract.
Properties that need a history keep it in a shadow register or counter next to the
assertion. An undecided or timed-out proof counts as a failure.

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
                                           both outputs held until accepted
========  ========  =====================  ==============================================

The ``vy_rrc`` harness lets the neighbours act only on jobs in the state their
events need, as ``vy_rrc`` asserts in simulation: a page starts a read only of a free
tag or of a sent request, the data moves from the input to the ready queue, the core
and the output buffer one holder at a time, and a packet leaves only once the output
holds it. Its cover run reaches two requests queued in one cycle, three requests
in the request FIFO, a full status-only FIFO, every job ending in one cycle, a tag reused while its old request is still
outstanding, and a cancelled request dropped at the head while its tag already
waits with a new one. Both tasks of ``dv/formal/rrc/vy_rrc.sby`` pass: the proof
closes by induction in about a minute, and every cover is reached by step 19.

Formal proofs
-------------

The proofs run under SymbiYosys, which reads the RTL through ``read_slang`` with
``FORMAL`` defined. Each property is a ``VY_PROVE`` in the RTL or in the harness, so the
ones in the RTL also run as concurrent assertions in every Verilator test. A harness
holds the environment assumptions and the reference state, such as a shadow of one
address.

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
``dv/formal/*/*.sby``.

Invariants
----------

The RTL carries concurrent assertions for the three invariants of the design: every
ECN output holds six distinct symbols in order of reliability (in ``vy_ecn``), a job
reports success only with a zero full syndrome (in ``vy_synd``), and the latency
follows the formula (checked on every packet by the testbench). Handshakes, FIFOs and
the stream order of ``vy_sched`` carry their own assertions.
