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

Invariants
----------

The RTL carries concurrent assertions for the three invariants of the design: every
ECN output holds six distinct symbols in order of reliability (in ``vy_ecn``), a job
reports success only with a zero full syndrome (in ``vy_synd``), and the latency
follows the formula (checked on every packet by the testbench). Handshakes, FIFOs and
the stream order of ``vy_sched`` carry their own assertions.

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*/*.sby`` with SymbiYosys, four at a time, and
prints one line per proof with its mode, depth, result and wall time. It fails when a
proof fails, ends undecided or in error, runs past ten minutes, when a tool is missing
or when no proof is found. A proof that fails on a listed known issue is named in
``FORMAL_KNOWN_FAIL`` in the ``Makefile`` and reported apart.

The properties of the RTL are written with ``VY_PROVE``, so each one is a concurrent
assertion in every Verilator run and a clocked immediate assertion under ``FORMAL``.
Each proof has a small harness in its folder that instantiates the units, holds the
environment assumptions (reset in the first cycle and the input rules of the
specification) and adds the properties that span more than one unit or need a
reference. Those harness properties run only in the proofs.

=================  ============================================  =================  ===========  ==========================================
proof              what it proves                                size               mode         what it leaves out
=================  ============================================  =================  ===========  ==========================================
``sel/sel6of16``   ``vy_sel6of16`` against ``select``: slot k    7 candidates       prove,       16 candidates, because the solver does not
                   holds the best valid candidate left after     (``Cands``),       k-induction  finish the counting argument behind the
                   slots 0 to k-1 with its value, ties to the    6-bit values       depth 4      ranks within ten minutes at full size.
                   lower symbol, for any values and mask.                                        With fewer than six valid candidates only
                   The check is in the harness, because the                                      the filled slots are checked. The enable
                   selector stages are not reset and                                             is tied high, so the hold used by
                   ``vy_vnp_lane`` leaves them unloaded for a                                    ``vy_vnp_lane`` and its 7-bit values are
                   while after reset                                                             not covered.
``pages/pages``    ``vy_ingest`` with ``vy_sched_ctrl``: every   full size          prove, PDR   The page data. The strobe-count memory
                   channel page has exactly one owner (free,                                     and the selectors of ``vy_ingest`` are
                   converting, queued or decoding), free plus                                    black boxes. Job state, aborts, timers,
                   held pages equal two, a conversion takes a                                    the syndrome result and the output
                   free page, and decodes start in the order                                     buffer are free inputs, which covers
                   their pages became ready. Also the seven                                      more than ``vy_rrc`` and ``vy_synd`` can
                   ``VY_PROVE`` lines of both units                                              do.
``synd/synd_out``  ``vy_synd_out`` on ``m_axis``: every           28 payload         prove, PDR   The syndrome and the decisions. The end
                   emitting end decision is taken with no        columns            (unbounded)  decisions come from free inputs under
                   packet pending, gives one packet of all its   (``PayloadCols``,               the rules of ``vy_sched_ctrl``, so the
                   payload beats and then its status beat, a     8-row profiles)                 link from a zero syndrome to SUCCESS is
                   status-only beat never falls inside it,                                       not proved. The payload contents.
                   SUCCESS appears exactly for a successful
                   decision, TUSER marks the status beat, and
                   with ready held high the packet leaves
                   within 58 cycles. Also the four ``VY_PROVE``
                   lines of the unit
=================  ============================================  =================  ===========  ==========================================

The harness of ``pages`` checks the ready order against its own list of ready pages,
from which a dropped page is removed, and the owner count through the state of both
units, because no single module sees both sides.

Not yet proved: the ECN invariant and the link from a zero syndrome accumulator to a
SUCCESS status. For the ECN we tried a harness that holds the selector outputs to the
contract of ``sel``, but neither k-induction nor PDR finished within five minutes,
even with every input LLR below 4. The ECN invariant is therefore checked only in
simulation, by ``a_out_distinct``, ``a_out_ordered`` and ``a_out_first_zero`` in
``vy_ecn``.
