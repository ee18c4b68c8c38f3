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
because the channel model serves a requested read within a few cycles.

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
