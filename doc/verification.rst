Verification
============

Every expected value comes from the transaction-level model in ``dv/model``, which is
written from ``specification.rst`` and ``interface.rst`` without reference to the RTL.
The model has a bit-exact fixed-point mode, which the RTL must match on every output
bit, and a floating-point EMS mode for the accuracy study. It also computes the
schedule (stalls, T_iter) and the latency of every packet.

Suites
------

===========  =========================  ===================================================
make target  suite                      what it checks
===========  =========================  ===================================================
test-model   ``dv/model/tests``          GF(16) tables against galois, encoder (H c = 0),
                                        profile properties, stall algorithm, ECN invariants,
                                        noiseless decodes
test-cnp     ``dv/cnp_tb``               ``vy_ecn`` and ``vy_cnp`` bit for bit against the
                                        model's ECN and check-node functions, with exact
                                        output cycles, degree changes and squash
test-top     ``dv/tb``                   the whole block against the model: every packet bit
                                        for bit, one packet per job, latency with zero
                                        deviation while output ready is high
===========  =========================  ===================================================

``make test`` runs all three and prints one combined count. The top-level testbench
is module based: an AXI4-Lite master, a channel-controller model that serves strobe
pages from vector files with random delays, and an output sink with random
back-pressure or ready held high. Every run starts from random initial state
(``+verilator+rand+reset+2``) with assertions on.

Test plan
---------

The cases live in ``dv/tests/cases`` as JSON files with readable seed names. Cases
marked *planned* need parts of the job flow that are not finished yet.

=========================  ==========================================================  ==========
case                       purpose                                                     status
=========================  ==========================================================  ==========
``smoke``                  a few default-profile step-0 codewords at high SNR          in suite
``random_step0``           200 step-0 codewords over an SNR range that includes        in suite
                           failures, random back-pressure and input gaps
``latency``                ready held high, mixed iteration counts, zero deviation     in suite
``back_to_back``           reads with no input gap, convergence at odd and even        in suite
                           iteration counts (review findings 1 and 8)
``special``                already valid input, convergence on the last allowed        in suite
                           iteration, exact LLR ties, an all-erasure region, merged
                           duplicates that saturate
``soft_steps``             failures at step 0 that succeed at step 1 and 2, and one    planned
                           that fails at step 2
``all_tags``               32 live jobs                                                planned
``abort_states``           abort in every job state, including the cycles of decode    planned
                           start and end
``read_responses``         early and late error responses, long back-pressure with a   planned
                           short read timeout
``profile_rewrite``        profile rewrite and commit with jobs queued, creation       planned
                           racing a table write
``timeout_reuse``          timeout, tag reuse and late pages of the old read           planned
``abort_queued``           abort with jobs queued, latency of the following jobs       planned
``short_first_layer``      back-to-back decodes of a loaded profile whose first layer  planned
                           has a small degree
``eight_row_column``       a loaded profile with a column in all 8 rows                planned
``reset_epoch``            reset in mid-page, mid-decode and mid-packet, an access on  planned
                           every port in the first cycle after reset, old-epoch pages
``wait_limit_under_load``  a lost read under full load ends TIMEOUT                    planned
``incomplete_read``        error response inside a step-2 read, interrupting page      planned
``abort_at_step_end``      abort meeting a failed decode that would request a read     planned
``worn_profile``           the 6-row profile at steps 0 to 2                           planned
=========================  ==========================================================  ==========

Invariants
----------

The RTL carries concurrent assertions for the three invariants of the design: every
ECN output holds six distinct symbols in order of reliability (in ``vy_ecn``), a job
reports success only with a zero full syndrome (in ``vy_synd``), and the latency
follows the formula (checked on every packet by the testbench). Handshakes, FIFOs and
the stream order of ``vy_sched`` carry their own assertions.
