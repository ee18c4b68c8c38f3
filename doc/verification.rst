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
``jobs_*`` cases are built by ``dv/model/gen_jobs.py`` as scripts of register
accesses, pages, responses and resets with exact expected outcomes. Every case runs on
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

=============================================  ===========================================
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
the first failure this test found: two tags whose earlier requests have long been
answered queue new requests while seven older requests wait behind a stalled request
port, and the older ones must leave first. ``make soak`` runs the cases in
``dv/tests/cases/soak`` on further seeds, with more aborts, tighter timers, worn-only
traffic and a second reset epoch.

Invariants
----------

The RTL carries concurrent assertions for the three invariants of the design: every
ECN output holds six distinct symbols in order of reliability (in ``vy_ecn``), a job
reports success only with a zero full syndrome (in ``vy_synd``), and the latency
follows the formula (checked on every packet by the testbench). Handshakes, FIFOs and
the stream order of ``vy_sched`` carry their own assertions.
