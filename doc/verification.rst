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

=======================  ============================================================
case                     purpose
=======================  ============================================================
``smoke``                a few default-profile step-0 codewords at high SNR
``random``               200 step-0 codewords over an SNR range that includes
                         failures, random back-pressure and input gaps
``latency``              ready held high, iteration counts 1 to 10, zero deviation
``back_to_back``         reads with no input gap, convergence at odd and even
                         iteration counts
``special_*``            already valid input, convergence on the last allowed
                         iteration, ``ITER_MAX`` 0, exact LLR ties, an all-erasure
                         region, merged duplicates that saturate
``multistep``            jobs that finish at steps 0, 1 and 2
``soft_steps_*``         failures at step 0 that succeed at step 1 or 2, or fail at
                         step 2, on the default profile, and a step-1 erasure table
``worn``                 the 6-row profile with random back-pressure
``worn_latency``         the 6-row profile with ready held high
``all_tags``             32 jobs on tags 0 to 31, most of them needing step 1
``stall_example``        a loaded profile whose stall algorithm gives S_0 = 24
``short_first_layer``    back-to-back decodes of a profile whose first layer has
                         degree 3 after a layer of 18
``eight_row_column``     m = 8 with a column in all 8 rows
``two_rows``             m = 2, where a row follows itself
``jobs_abort``           abort while waiting for a read, while loading, in decode and
                         after the packet
``jobs_abort_all``       abort-all with jobs queued, and the latency of a job that
                         waits for the page an abort freed
``jobs_read``            error responses before, inside and after a read, an
                         interrupting page, responses with no request
``jobs_timer``           read timeout with tag reuse and late pages, back-pressure
                         that must not time out, ``WAIT_LIMIT`` under load
``jobs_input``           wrong page length, strobe order, header change, a live tag,
                         an invalid profile, stale epochs
``jobs_profile``         SLVERR on a referenced profile, a write clearing valid, a
                         bad commit and its error code
``jobs_reset``           reset in mid-page, mid-decode and mid-packet, outputs low in
                         reset, an access on every port in the first cycle after it,
                         stale-epoch traffic afterwards
``jobs_request_order``   read requests held at the port while tags 12, 20 and 3 fail
                         in that order, so they must leave as 12, 20, 3, and
                         status-only packets of tags 20, 12, 9, 6 and 3 queued behind a
                         held output, which must leave in that order
``race_axil``            a read and a write of the same register in one cycle, for
                         ``READ_TIMEOUT``, a profile entry and a W1C bit of
                         ``IRQ_STATUS``: the read returns the old value
``race_profile``         a table write in the cycle of a job creation naming the
                         profile, and one cycle later: SLVERR, the job decodes with
                         the old table
``race_profile_before``  the same write one cycle before the creation: OKAY, valid
                         cleared, the page ends BAD_PROFILE
``race_abort_finish``    an abort in the cycle of an end decision that succeeds, and
                         of one that fails at the job's last step: the job ends with
                         its own outcome and full packet
``race_abort_request``   an abort in the cycle of a failed end decision below the
                         last step: ABORTED, no request
``race_output``          a status-only and a decode packet both pending when a held
                         output frees, and a waiting job aborted from 3 cycles before
                         to 1 cycle after a decode's end decision: decode packet first,
                         never delayed
``race_timer``           an error response and a good response in the cycle of the
                         read timer's expiry: READ_ERROR, and TIMEOUT with the request
                         closed so that the tag's next request leaves at once
``race_timer_late``      an error response one cycle after the expiry: TIMEOUT
``race_counter``         two jobs ended by ``WAIT_LIMIT`` in the same cycle, and with
                         the second job created one cycle earlier or one or two
                         cycles later: ``CNT_TIMEOUT`` counts both every time
``race_commit_read``     a read of a profile entry that waits while another profile
                         commits, with a write to the same entry in the next cycle:
                         the read returns the old value
=======================  ============================================================

Not yet covered: soft steps on the worn profile (its case generator is too slow
for CI so far), an abort or a timer expiry in the exact cycle of an end decision or
a response, two events on one counter in one cycle, and a job creation in the same
cycle as a write to its profile. ``all_tags`` does not hold all 32 jobs live at once,
because the channel model serves a requested read within a few cycles, but
``flow_grosbeak`` does (see below).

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
- lost reads, answered only after the job has ended, sometimes with their late pages;
- aborts by tag and abort-all, rewrites and commits of slots 2 and 3, phases of
  random output back-pressure and of ready held high;
- a reset under traffic, followed by an access on every port in the first cycle after
  it (the new ``CTRL.epoch`` on AW and W, a read on AR, a stale response and a stale
  page), a reload of the firmware and more traffic.

Every transfer on every port is written to ``trace.txt`` with its cycle. The job-flow
model (``dv/model/vy_model/jobflow.py``, run by ``dv/model/check_flow.py``) replays it.
Because the schedule does not depend on the data, the model knows from the cycles at
the ports when every decode starts and when each of its iteration ends falls, so it
can tell where an abort or a timer expiry lands. Times are kept as intervals of
cycles, which are exact until something the specification leaves open lies behind
them. It checks:

- exactly one packet per job, and none for a job that a reset removed;
- outcome, step, iterations, corrected count and payload bit for bit against the
  model's decode of that job's pages, and SUCCESS only where H times the model's full
  decision is zero;
- zero latency deviation on every decode packet whose end decision the model predicts
  to the cycle, with page and core waits taken from the formula, and whose output ready
  stayed high from the decode start to the status beat (this includes every packet
  whose decode met no wait);
- read requests leave oldest first, where a request is queued in the first cycle in
  which it can be sent (after its decode, and after the response that closes the
  previous request of its tag); no request may pass an older one, whatever its tag. A
  request whose job ended while it was queued may be missing. Behind such a cancelled
  request the queuing cycle of the tag's next request is known only to lie between its
  decode and its departure, so that request is never judged as overtaken;
- request fields, one outstanding request per tag, the epoch of every request;
- no status-only packet starts while a decode packet is pending;
- the counters, ``IRQ_STATUS`` and ``STATUS`` at the end and after the reset,
  ``PROF_TIMING`` after every commit, and a cleared valid bit in ``PROF_STATUS`` after a
  table write;
- every register access gets OKAY, every port takes its transfer in the first cycle
  after reset, and a read of ``CTRL`` in that cycle returns the reset value;
- at least 32 live jobs at once where the case asks for it (``expect_live``).

Where the specification leaves the outcome free, the model accepts exactly the
outcomes it allows and follows the one that the job's packet shows:

=============================================  ====================================
event                                          accepted outcomes
=============================================  ===========================================
abort whose write window covers the decode     ABORTED at the decode's step, or the
start or an iteration end                      decode's own end when that end finishes
                                               the job
abort in the window of the end decision of a   ABORTED at the decode's step or at the next
decode that would request the next step        step
timer expiry within two cycles of the last     TIMEOUT, or the read completes
page
``READ_TIMEOUT`` near its limit                the frozen cycles are counted both with and
                                               without the cycles that carry another
                                               read's page
page in flight when its job is aborted         dropped or not (``CNT_PAGE_DROP`` is checked
                                               as a range)
error response in the cycle of the last page   READ_ERROR, or the read completes
abort of a job whose read waits for the core   its channel page is free again at any cycle
                                               from the abort to the end of the conversion,
                                               and the next conversion may take either page
request queued for a job that then ends        the request may still leave or not
=============================================  ===========================================

The job-flow traffic never sends a malformed page, a step-0 page for a live tag or
one naming an invalid profile, and never writes a profile that a job references, so
INPUT_ERROR, BAD_PROFILE, PROTO_ERR and SLVERR stay with the ``jobs_*`` cases. Aborts
and timers land where the random traffic puts them, so the exact-cycle races of the
simultaneous-request table are hit only by chance. Whether 32 jobs are live at once
depends on the seed, which is why ``flow_grosbeak`` checks it.

``make test`` runs ``flow_finch`` (aborts, reprofiles, back-pressure, ``READ_TIMEOUT``),
``flow_grosbeak`` (32 live jobs and a full request queue, ``WAIT_LIMIT``, failing unless
all 32 jobs were live at once) and ``flow_linnet`` (reset under traffic, both timers),
each in under a minute of simulation, and ``flow_order_reuse``, a directed case from
the first failure this test found, on the RTL that still sent requests lowest tag
first: two tags whose earlier requests have long been answered queue new requests
while seven older requests wait behind a stalled request port, and the older ones must
leave first. ``make soak`` runs the cases in
``dv/tests/cases/soak`` on further seeds, with more aborts, tighter timers, worn-only
traffic and a second reset epoch.
=======
for CI so far) and an abort in the exact cycle of a decode start. ``all_tags`` does
not hold all 32 jobs live at once, because the channel model serves a requested read
within a few cycles.

The ``race_*`` cases hit the rows of the table of simultaneous requests in
``interface.rst`` in their exact cycle. The cycle of an end decision comes from the
decode timing of ``specification.rst`` (``Y = E + T_conv + T_head + I T_iter + T_tail -
2`` on an idle block), and every case checks with a ``CYCLE`` line that the aimed
transfer fell in the intended cycle. We take a register access to happen in the cycle
of its AW and W handshake (AR for a read), and the read timer to expire
``READ_TIMEOUT`` cycles after the end decision that queued the request.
``interface.rst`` fixes neither cycle, so both are assumptions of these cases.

Known failures
--------------

These cases fail on the current RTL and run with ``--known-fail``:

=======================  ============================================================
case                     seen
=======================  ============================================================
``race_commit_read``     the read returns the new value of the entry
``jobs_request_order``   held requests leave lowest tag first (12, 3, 20), and the
                         status-only packet of tag 3 leaves before that of tag 6
``race_abort_request``   the step-1 request is sent and the job ends ABORTED at step 1.
                         An abort stops the request only when its write is accepted
                         two or more cycles before the end decision.
``race_profile_before``  the write gets SLVERR and the job decodes. A write takes
                         effect before a creation only when it is accepted two or
                         more cycles earlier.
``race_timer_late``      the error response still wins (READ_ERROR). It loses from
                         two cycles after the expiry taken above.
=======================  ============================================================

The last three depend on the cycles that ``interface.rst`` leaves open. They will
pass or move once the document fixes when a register write takes effect and when a
read timer expires.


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
