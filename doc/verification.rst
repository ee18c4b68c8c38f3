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
priority so that they do not delay the build. Generators and simulations share a pool
of ``--jobs`` slots (``JOBS`` in the Makefile, the number of cores by default). The
longest cases go first, by the generator and simulation times of the previous run
kept in the build folder. Without them, a generator is ranked by the codewords of its
case file, where a listed job counts ten times because the model searches for its
codeword, and a simulation by the size of its vectors. Each case prints one line when
it ends, with the testbench summary and the times of its generator and simulation. A
case that fails, times out or prints no ``PASS`` line is a failure. Cases given with
``--known-fail`` are reported as known failures and do not fail the run. The
check-node runner ``dv/cnp_tb/run_cnp.py`` generates its vectors while it builds
``tb_ecn`` and ``tb_cnp``, and then runs its tests on the same pool size.

The critical path of ``make test`` is the Verilator build of ``tb_top`` followed by
the simulation of ``random``. Measured on the shared 8-core machine with a load
average of 12 to 42 from other work, ``make lint elab test`` took 15.0 minutes from a
clean build folder: 2.5 minutes for lint and elab, 9.9 for the ``tb_top`` build and
2.7 for the simulations still running after it (``random`` alone took 155 s). The
generators ran beside the build and took 50 to 573 s each under that load. The
command has not been measured on an idle machine.

When ``ccache`` is installed, both runners compile through it with the cache in the
build folder (``CCACHE_DIR``), because CI runs with an empty home folder. A rebuild
then reuses every generated C++ file that a change left the same. The runners work
the same without it, and a clean CI run gains nothing from it.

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
or when a cover point of the test plan was not hit. With ``COVERAGE_FLAGS=--strict``
it also fails on a figure under the target.

The first run of ``make coverage`` gave these figures after the waivers:

=======  ==================  ==================
unit     lines               branches
=======  ==================  ==================
cnp      65/65 100 %         26/26 100 %
common   21/21 100 %         16/16 100 %
ingest   88/90 97.8 %        64/69 92.8 %
mem      52/52 100 %         26/26 100 %
regs     213/217 98.2 %      123/128 96.1 %
rrc      102/102 100 %       71/74 95.9 %
sched    292/292 100 %       143/143 100 %
synd     171/171 100 %       62/62 100 %
top      6/6 100 %           none
vnp      94/94 100 %         36/36 100 %
all      1104/1110 99.5 %    567/580 97.8 %
=======  ==================  ==================

Without the waivers the whole RTL is at 99.2 % of lines and 96.6 % of branches. The
arms still missed are reads of unmapped addresses and of the write-only registers, a
step-1 page that starts with a strobe other than 0, a page of more than 127 beats, an
abort of a job whose read is converting, an abort of a job after its end decision and
before its packet has left, and the end of a job whose read request is held by the
channel controller.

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
========================================  ==========================================  ====================

The last column names the case that hits the point in the current suite, or the test
that should hit it. The job-flow random test and the same-cycle cases are not yet in
the suite, so ``make coverage`` fails on these eight points until they are.

Invariants
----------

The RTL carries concurrent assertions for the three invariants of the design: every
ECN output holds six distinct symbols in order of reliability (in ``vy_ecn``), a job
reports success only with a zero full syndrome (in ``vy_synd``), and the latency
follows the formula (checked on every packet by the testbench). Handshakes, FIFOs and
the stream order of ``vy_sched`` carry their own assertions.
