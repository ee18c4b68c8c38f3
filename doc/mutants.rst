Mutation testing
================

We check the testbenches by planting faults in the RTL and counting how many of
them a test catches. Every mutant is a deliberate test bug of one line, applied to a
copy of the tree in a build folder. The repository's RTL is never changed, and no
mutant exists as a define or a parameter of the design.

The table
---------

``dv/mutants/mutants.csv`` holds one row per mutant:

==========  ==================================================================
column      meaning
==========  ==================================================================
id          ``m01``, ``m02``, ... in order of the draw (``t01``, ... in the
            tracker's table)
file, line  the mutated line of the RTL, updated when its code moves
old, new    the line's text before and after the fault, without indentation
operator    the fault operator, from the list below
kind        ``control`` (FSMs, valid and ready, counters, sequencing, flags)
            or ``datapath``
test        the cheapest test expected to catch the mutant: ``cnp:NAME`` is a
            test of ``dv/cnp_tb``, ``top:NAME`` a case of ``dv/tb/run_top.py``,
            ``commit:NAME`` a test of ``dv/mutants/commit_tb``,
            ``track:NAME`` a case of ``dv/track_tb/run_track.py`` and
            ``formal:DIR/NAME`` the proof ``dv/formal/DIR/NAME.sby``
waiver      empty, or the written reason why the mutant cannot be caught
==========  ==================================================================

The table is committed before any mutant is run. A row leaves it only if its
mutant does not build or its line is gone from the RTL. Later draws only add rows,
and at most two rows may carry a waiver.

When a module is split, a row follows its line into the new file, and the fault
stays the same. The old and new text change only where the split renamed a signal
on the line, as in ``m11``, whose ``step_d[req_tag]`` of ``vy_rrc`` became the input
``req_step_i`` of ``vy_rrc_queue``.

The test of a row is chosen from the mutated line, not from the results. It is the
cheapest test that reaches the line and checks it most directly. The ECN and
commit-engine testbenches build in less than a minute, the check-node testbench in
about two thirds of the time of a top-level build, and a short case stops sooner
than a long one when a mutant survives:

- A line of ``vy_cnp``, ``vy_cnp_lane``, ``vy_cnp_lane_pipe``, ``vy_ecn`` or
  ``vy_sel6of16`` is judged by the check-node testbench, which checks every C2V list
  of the check node against the model at random degrees (``cnp_random_degrees``), or
  every output list of one ECN (``ecn_random``).
- A line of the commit engine is judged by the commit-engine testbench, because the
  shipped profiles need no stalls and every top-level case commits them without
  error.
- A line that only a soft-step read reaches (the first page of a step-1 read, a read
  request, a response counter) is judged by ``jobs_read``, the shortest job-script case
  that makes such a read. A line of the read timers needs a read that times out
  (``jobs_timer``), and the decision-parity pipeline of ``vy_synd_dec`` a decode
  that ends on parity 1 with a nonzero corrected count (``multistep``).
- Every other line is on the path of a step-0 decode or of a register read, and is
  judged by ``smoke`` (four codewords at step 0 with a setup script of register
  accesses).

The tracker's table
-------------------

The read-reference tracker has a table of its own, ``dv/mutants/track_mutants.csv``,
with the same columns and ids ``t01`` to ``t30``. ``scripts/draw_mutants.py --block
track`` draws it in the same way from the five units of ``rtl/track`` (each file is a
unit, with at most 7 lines per unit) and fills in one default case per unit:
``mixed_tlc`` for the sense unit and the pipe, ``full_load_lookups`` for the lookup
unit, ``alarm_overflow`` for the alarm queue and ``register_map`` for the registers.
A tracker row is judged by ``dv/track_tb/run_track.py`` on the mutated file list,
which builds the tracker testbench and checks the case's trace with the tracker
model of the unchanged tree. A failed assertion, a mismatch of the trace or the
testbench's cycle watchdog kills the mutant. The runner compiles these builds at
``-O0`` (``--quick-build``), because each runs one short case. Rows t01 to t06 with
their unchanged builds took 97 s of CPU time that way against 154 s at Verilator's
default ``-Os``, on two cores of the shared machine, with the same results.

A first run of the table with the default cases left four mutants alive: ``t13`` and
``t28`` (a page type out of range at a lookup), which ``full_load_lookups`` never
sends, ``t14`` (``OFS_MAX`` forced to -1), which ``register_map`` never reaches with a
valley, and ``t18`` (every block taken as in range in the pipe), whose stray writes
``mixed_tlc`` never reads back. We ran each of the four on every tracker case and
named in its row a case that kills it: ``page_types_tlc`` for ``t13`` and ``t28``,
``offset_clamp`` for ``t14`` and ``register_map`` for ``t18``. So those four test
names come from results, and the other 26 are the defaults.

How the lines are drawn
-----------------------

``scripts/draw_mutants.py`` lists the eligible lines of ``rtl/regs``,
``rtl/ingest``, ``rtl/rrc``, ``rtl/sched``, ``rtl/mem``, ``rtl/vnp``, ``rtl/cnp``,
``rtl/synd`` and ``rtl/common``. A line is eligible when it is an executable
statement or expression to which at least one operator applies. Declarations,
comments, blank lines, module and instance port lists, loop headers, reset
conditions, assertions and everything that only the assertions read are left out,
and so are the lint sinks for unused inputs and the macro branch of the RAM
wrappers, because the testbenches never simulate them.

The list is shuffled once with ``shuf --random-source=dv/mutants/random_source.bin``.
The random source is 64 KiB of SHA-256 output in counter mode over the string
``veery-nbldpc mutants``, and it is committed with the script. Walking the shuffled
list, the script first takes one line of every unit and then fills up to 15
control and 15 datapath lines, with at most 5 lines per unit. The kind of a line
comes from the names of the signals it assigns or tests. A second shuffle of all
(line, operator) pairs gives each line its operator, and a third shuffle picks the
site of that operator on the line.

The operators are:

===========  ===========================================================
operator     fault
===========  ===========================================================
invert       ``if (c)`` becomes ``if (!(c))``
eq           ``==`` and ``!=`` are swapped
rel          ``<`` and ``<=`` or ``>`` and ``>=`` are swapped
const        a constant or a one-signal index is off by one (``[i]``
             becomes ``[i + 1'b1]``)
logic        ``&&`` and ``||`` are swapped
stuck        a signal that is read is replaced by ``'0`` or ``'1``
drop         one term of a sum or an XOR is removed
ternary      the branches of ``?:`` are swapped
===========  ===========================================================

The script fills in a default test, and the test column is reviewed by hand
before the table is committed. When rows have left, running the script again adds
rows from the same shuffle, skipping the lines already in the table, until 30 rows
are there.

Running
-------

``make mutants`` runs the whole table and then the checker probes (see below).
Single rows and a lock around every build can be given through ``MUTANT_FLAGS``, and
``--no-probes`` leaves the probes out:

.. code-block:: none

   make mutants MUTANT_FLAGS="--only m02 m13"
   make mutants MUTANT_FLAGS="--only p01 p02 p03 p04 p05 p06 p07"
   python3 scripts/run_mutants.py --build /tmp/vy_mutants --build-prefix "flock /tmp/lock"

The runner first finds every row's line by its old text. It looks near the
recorded line of the recorded file, then in the rest of that file, and then in the
other files of the same unit folder, so that a row still applies after its module
has been edited or split. A text on several lines is taken only when one of them is
clearly the nearest to the recorded line, otherwise the row is not applied. Every row
that was found somewhere else is printed, and ``--locate`` stops after that report,
which shows the rows whose ``file`` or ``line`` must be updated.

The model then makes the vectors of every named test once, with the same generators
and plusargs as ``dv/tb/run_top.py`` and ``dv/cnp_tb/run_cnp.py``. The unchanged tree
is built for every testbench the table names and must pass every named test,
because a mutant can only be judged against a test that passes.

Every mutant is then copied into its own folder, applied, built and run on its test.
Mutant builds use Verilator ``-O1`` and compile the generated C++ at ``-O0``,
because each binary runs one short case. A test is stopped
at its first failed check, since that check decides the row and a broken design often
leaves the testbench waiting out its long bounds.

Mutant builds keep loops as loops (``--unroll-count 1``) and compile every
generated file in a compiler call of its own. The unchanged build runs first on every
core and fills the compiler cache, without the precompiled header, whose file differs
from tree to tree. For each mutant the runner has Verilator write the C++ and compares
the generated headers with those of the unchanged build. When they all match, make
runs without the precompiled header and recompiles only the few generated files that
the line changes. One top-level mutant build (m25) took 34 s of CPU after the
unchanged build, against 236 s for a whole build in eight groups with loops unrolled,
with 35 of its 39 compiler calls served from the cache. A mutant that adds a
register, or lets Verilator drop one as constant, changes the root header, which
every generated file includes, so every call misses. Such a build uses the
precompiled header, which halves its compile time. The Verification document gives
the measurements.

Several mutants are in flight at once (``--jobs``, the number of cores by default),
and the builds among them are limited to ``--build-jobs``. Verilator runs on one
thread for about a third of a build, so by default two builds per three cores run at
once, or one per 1.5 GB of free memory if that is fewer, each with two compile jobs or
its share of the cores. On the 8-core machine that is five builds with two compile
jobs each. A simulation needs less than 20 MB.

The result of a row is:

===========  ===============================================================
result       meaning
===========  ===============================================================
killed       the test failed a check: a scoreboard or script check, the
             cycle watchdog, or an assertion of the design or the testbench
survived     the test passed
missed       a checker probe whose test failed, but not on the check that
             its row names
waived       the test passed and the row carries a waiver
no build     Verilator rejected the mutant, and the row must leave the table
not applied  the old text was not found, and the row must be updated
error        the build or the test crashed, or ran out of wall-clock time,
             for a reason other than a failed check, or the unchanged tree
             did not build or failed the row's test
===========  ===============================================================

The runner prints one line per row as rows finish and a table of id, test, result,
time and detail at the end, followed by ``N passed, N failed``. A row that survived
without a waiver, was missed, did not build, was not applied or ended in an error is a failure, and any failure
makes the target fail. A build error or a time-out is never taken as a kill.

Commit-engine testbench
-----------------------

The shipped profiles need no stalls, so the top-level cases cannot tell a correct
stall computation from one that always returns zero. ``dv/mutants/commit_tb`` tests
``vy_sched_commit`` on its own against the model. ``gen_commit_vectors.py`` writes
random valid profiles of 2 to 8 rows and degrees 2 to 18, among them profiles whose
degrees alternate between 18 and 2 so that stall rule 3 binds, together with the
two shipped profiles and profiles that break exactly one commit rule. The expected
error code comes from ``profiles.validate`` and the stalls and T_iter from
``schedule.stalls`` of the model. The testbench commits each profile into a random
slot, with random contents in the other slots and in the unused places of the
table, and checks the error code, T_iter and the fixed latency part, the row-table
write with its stalls and degrees, and the first and last touch flag of every entry
write. A commit must finish within 20,000 cycles.

===================  ==============================================================
test                 profiles
===================  ==============================================================
``commit_random``    the two shipped profiles, two fixed shapes and 40 random ones
``commit_errors``    four of each error code, each followed by a valid profile
===================  ==============================================================

Results
-------

All 30 rows have been judged, and every one of them is killed. No row carries a
waiver, so no equivalence proof was needed. The table below comes from ``make
mutants`` in the CI run on the final RTL, from a clean clone with an empty compiler
cache and an empty home folder, with five builds at once. The build and test columns
are wall-clock seconds on a shared machine, so they show the spread rather than the
cost of a row.

The last column says which check failed first. Thirteen rows are caught first by an
assertion, which the testbenches run with ``--assert``. Eleven of these are
assertions of the design and two (m09 and m27) belong to the proof checkers that the
testbenches bind. For m17 and m19 the assertion is the only witness. m17 makes the
syndrome unit report one spurious result four cycles after reset, ``vy_sched_ctrl``
drops it because no decode is running, and no port can see the difference. The write
enable that m19 changes is computed a cycle ahead and registered in every lane, and
only the assertion that compares it with the registered copy (``a_v2c_we_early`` of
``vy_cnp``) reads the early value.

======  ==========================  =====  ====  =========================================
row     test                        build  test  first failed check
======  ==========================  =====  ====  =========================================
m01     ``top:smoke``               105    1     ID register read in the setup script
m02     ``top:jobs_read``           108    11    payload of the step-1 decode
m03     ``top:jobs_timer``          126    14    the READ_TIMEOUT packet never comes
m04     ``top:smoke``               84     6     assertion ``a_ch_port_free`` of
                                                 ``vy_mem``
m05     ``top:smoke``               89     14    payload of the first packet
m06     ``top:smoke``               160    4     payload of the first packet
m07     ``cnp:cnp_random_degrees``  84     0     assertion ``a_b_distinct`` of ``vy_ecn``
m08     ``top:multistep``           113    22    status word
m09     ``cnp:ecn_random``          6      0     assertion ``a_beats_order`` of
                                                 ``vy_sel6of16_ranks``
m10     ``cnp:cnp_random_degrees``  79     0     C2V list
m11     ``top:jobs_read``           94     4     strobe offsets of the step-1 read
                                                 request
m12     ``top:jobs_read``           150    18    response-drop counter
m13     ``top:jobs_read``           81     5     payload of the step-1 decode missing
m14     ``top:jobs_read``           143    3     assertion ``a_req_queue`` of ``vy_rrc``
m15     ``cnp:cnp_random_degrees``  73     0     C2V list
m16     ``top:smoke``               97     5     assertion ``a_ch_port_free`` of
                                                 ``vy_mem``
m17     ``top:smoke``               77     0     assertion ``a_syn_running`` of
                                                 ``vy_sched_ctrl``
m18     ``commit:commit_random``    5      0     assertion ``a_base_fits`` of
                                                 ``vy_sched_commit``
m19     ``cnp:cnp_random_degrees``  69     0     assertion ``a_v2c_we_early`` of
                                                 ``vy_cnp``
m20     ``commit:commit_random``    8      0     last-touch flag of an entry write
m21     ``top:smoke``               74     0     assertion ``a_ar_open`` of
                                                 ``vy_regs_axil``
m22     ``commit:commit_random``    7      0     error code of a valid profile
m23     ``cnp:cnp_random_degrees``  59     0     assertion ``a_fwd_result_ready`` of
                                                 ``vy_cnp_lane_pipe``
m24     ``top:smoke``               130    3     payload of the first packet
m25     ``top:smoke``               76     10    status word
m26     ``top:smoke``               87     2     assertion ``a_v2c_head_zero`` of
                                                 ``vy_vnp_lane``
m27     ``top:smoke``               65     5     assertion ``a_syn_zero_acc`` of
                                                 ``vy_synd_acc_check``
m28     ``top:smoke``               118    10    payload of the first packet
m29     ``top:smoke``               108    2     assertion ``a_ch_distinct`` of
                                                 ``vy_vnp_lane``
m30     ``top:smoke``               65     10    status word
======  ==========================  =====  ====  =========================================

That is 30 of 30 killed: 15 of 15 control rows and 15 of 15 datapath rows. Before
the test column was reviewed, m02, m03, m08 and m13 survived ``smoke``. Each of them
needs something a step-0 case at 14 dB never does: a page of strobe 1 or later
(m02, m13), a read that times out (m03), or a decode that ends on decision parity 1
with a nonzero corrected count (m08).

Run time
--------

On the release RTL, ``.ci/run`` from a clean clone killed all 30 rows and all 7
probes in 945 s (15.8 minutes) with five builds at once and a peak of 7.9 GiB. The
run on the RTL before the input probes were added killed the 30 rows in 588 s (9.8
minutes) with a peak of 7.2 GiB, while a gate-level Verilator build ran beside it
at low priority.

An earlier run on the RTL before the input register of ``vy_ingest`` and the
registered buffer controls of ``vy_cnp`` ran three builds at once (``--build-jobs
3``), on a machine shared with synthesis and place-and-route runs that kept the load
at about 16 on its 8 cores. It took 42.5 minutes (2,549 s) and 4,648 s of CPU time
(4,322 s user and 326 s system, from ``/usr/bin/time -v``), and the whole run peaked
at 4.8 GiB. The unchanged builds took 321 s for ``tb_top``, 193 s for ``tb_cnp``,
46 s for ``tb_ecn`` and 14 s for ``tb_commit``, and their tests ran beside the mutant
builds (``multistep`` was the longest at 190 s). Every ``tb_top`` or ``tb_cnp`` build
costs several minutes of CPU time (about four for ``tb_top``), and the 22 builds of
``tb_top`` and 6 of ``tb_cnp`` are nearly all of the run. A run before that, one build
at a time and with a warm cache, took 34 minutes.

Checker probes
--------------

A drawn mutant is caught by whichever check fails first, so the table above cannot
show that one particular check of the testbench works. For that we keep a second
table, ``dv/mutants/probes.csv``, of faults placed by hand. These are deliberate test
bugs that check the checkers of the testbenches and the assertions of the proofs. They
are not drawn, they do not count towards the 30 rows above, and the drawn table is not
redrawn or extended by them.

A probe row has ``id`` (``p01``, ``p02``, ...), ``file``, ``line``, ``old`` and ``new``
as in the drawn table, ``fault`` (the fault in words), ``test``, and ``check``, a
regular expression for the message of the check that must catch the fault. The
runner applies and builds a probe of a testbench exactly like a drawn mutant, with two
differences:

- The probe is killed only when a line of its test's output matches ``check``. A run
  that fails on other checks only is ``missed``, which fails the target like a
  survivor.
- Failed assertions of the design do not end the run
  (``+verilator+error+limit+100000``), because the assertions of ``vy_ingest`` at the
  input port would otherwise stop the simulation before the testbench has looked.

A probe can never carry a waiver. As for the drawn rows, a build error, a crash or a
run out of wall-clock time is an error and never a kill. Note that ``tb_top`` prints
only its first 20 failures, so a probe must make its own check fail before others
flood the log. This is why p01 keeps input ready low in reset: a ready that is high
in reset fails the channel model's reset check in every cycle of reset.

Probes p01 to p07 plant faults at the input port. The first four check the input
ready rule of ``tb_top``, and the last three check ``jobs_disable``, the case written to
leave a beat in the input register while the block is disabled:

====  ==========================================  ================  ======================================
id    fault                                       test              check that must fail
====  ==========================================  ================  ======================================
p01   input ready ignores ``CTRL.enable``         ``smoke``         ready not low while ``CTRL.enable`` is
      outside reset                                                 low
p02   input ready rises one cycle late after an   ``smoke``         ready not high while the block is
      enable                                                        enabled and the register is empty
p03   the ready rule applied one cycle late       ``smoke``         either ready check
      (ready from a register)
p04   input ready low in a stall with an empty    ``smoke``         ready not high while the block is
      input register                                                enabled and the register is empty
p05   the input register reloads from the port    ``jobs_disable``  a packet differs from the model
      while the block is disabled
p06   a waiting beat is dropped when the block    ``jobs_disable``  a packet differs from the model
      is disabled
p07   a waiting beat is taken while the block is  ``jobs_disable``  the read of ``STATUS`` that expects no
      disabled                                                      job created while disabled
====  ==========================================  ================  ======================================

Two more probes check the job-flow checker on the run of status-only beats in
``vy_synd_out`` (Status-only packets in the Interface document). They use
``status_only_run_limit_short``, whose output ready is held high through two runs that
reach the 32-load limit:

====  ==========================================  ====================  ==================================
id    fault                                       test                  check that must fail
====  ==========================================  ====================  ==================================
p08   the first load of a run counts twice, so    ``status_only_run_``  a status-only beat presented in
      the run ends after 31 loads                 ``limit_short``       another cycle than the rule gives,
                                                                        or too few runs ended by the limit
p09   the run ends after 33 loads                 ``status_only_run_``  the same
                                                  ``limit_short``
====  ==========================================  ====================  ==================================

A case with a checker leaves a port trace, which the runner writes to the mutant's own
log folder and judges with the checker of the unchanged tree after a passing
simulation, as ``run_top.py`` does. A run of 31 loads cannot be planted by lowering
``RunLoads``, because the static check ``a_run_covers_tags`` of ``vy_synd_out`` then
fails at elaboration, so p08 miscounts instead.

Every case enables the block in its setup script with an empty input register, and
the RTL raises input ready two cycles after the enable write is accepted, the latest
cycle the testbench allows. That is why ``smoke`` catches p02 and p03. The testbench
would not catch a ready that rises one cycle earlier than the RTL's, because
the Interface document allows both cycles.

The probes were run with ``make mutants MUTANT_FLAGS="--only p01 p02 p03 p04 p05 p06
p07"`` on the current RTL and testbench, two builds at once, and all seven are
killed by the check they name. p01 was run again on its own after it was changed to
keep ready low in reset, because in its first form it was missed for the reason
above. The build and test columns are wall-clock seconds on the shared machine.

====  ================  =====  ====  ===============================================
id    test              build  test  first line that matched ``check``
====  ================  =====  ====  ===============================================
p01   ``smoke``         93     0     cycle 32, ready not low while ``CTRL.enable`` is
                                     low
p02   ``smoke``         198    10    cycle 728, ready not high while the block is
                                     enabled and the register is empty
p03   ``smoke``         202    4     the same, cycle 728
p04   ``smoke``         187    7     the same, cycle 2144
p05   ``jobs_disable``  146    12    status beat of packet 1 (tag 2)
p06   ``jobs_disable``  124    6     status beat of packet 0 (tag 1)
p07   ``jobs_disable``  208    8     ``STATUS`` reads one live job, expected none
====  ================  =====  ====  ===============================================

p08 and p09 were run with ``make mutants MUTANT_FLAGS="--only p08 p09"``, two builds at
once. Both are killed by the checker: p08 presents the beat of tag 8 (INPUT_ERROR, job
ended at 1772) in cycle 1865, where the rule gives 1798, and p09 presents the beat of
tag 9 in 1799, where the rule gives 1867. Before the runner ran the checker, p09
passed the simulation, with only the design's own assertion ``a_held_end_taken``
failing.

p05 passes the mid-page part of ``jobs_disable``, because the reload leaves the
waiting beat's data in place. It is caught where the register is empty while a page
is offered, where a beat that the port never accepted is taken ahead of the page.
p06 loses the waiting beat in mid-page. Both leave a page of the wrong length, and
the job ends with a status-only packet instead of its decode. p07 creates the job of
the waiting first beat while the block is disabled. The whole run took 714 s, with 5.4 GiB at its peak. ``make mutants`` with
both tables has not been run yet, so its time in ``.ci/run`` with the probes is not
known.

The first four probes were also run against the ready check that ``tb_top`` had
before, which gave a ``CTRL`` write three cycles to take effect and only checked that
ready fell in the cycle after an accepted beat. It caught p01 and p04, passed p02, and
missed p03, which failed ``smoke`` only on its payloads and on the assertion
``a_waiting_beat_blocks_port`` of ``vy_ingest``. Neither of the old rules asked for
ready to be high, which is what the current check adds.

Probes on a proof
~~~~~~~~~~~~~~~~~

A row whose test is ``formal:DIR/NAME`` is judged by a proof instead of a simulation.
The runner copies the tree, applies the fault and runs ``dv/formal/DIR/NAME.sby`` on
the copy with SymbiYosys, only its ``prove`` task when the file has tasks, since a
cover says nothing about a fault. The unchanged tree must pass the same proof first.
A proof that fails kills a drawn row, and a probe only when one of its failed
assertions matches ``check``, otherwise the probe is ``missed``. A proof that passes
survives, and a source that the frontend rejects does not build. A proof gets ten
times the time of the unchanged one, at least 600 s, and then ends in an error.

Probes p10 to p17 check the proof ``synd/held_end`` (Formal proofs in the
Verification document), which joins the end decision of ``vy_sched_ctrl`` to the
run of status-only beats of ``vy_synd_out``. PDR stops at the first assertion it
refutes, so a fault that breaks several names the one that PDR reports, and p16
accepts either of the two it can break first.

====  ==============================================  ========================
id    fault                                           assertion that must fail
====  ==============================================  ========================
p10   the buffer is freed while the last beat of the  ``a_end_after_run``
      run still waits, so a held decision is taken
      one cycle early
p11   the run does not hold the buffer, so a held     ``a_end_after_run``
      decision goes ahead of the waiting beats
p12   a held decision is taken one cycle after the    ``a_held_end_taken``
      buffer is free
p13   a beat queued outside a run holds the buffer,   ``a_own_end_taken``
      so a decision at its own Y waits behind it
p14   a status-only beat is loaded in the cycle of    ``a_end_not_on_load``
      an end decision
p15   the run ends after 31 loads (the fault of p08)  ``a_end_after_run``
p16   the run ends after 33 loads (the fault of p09)  ``a_held_end_taken`` or
                                                      ``a_held_bound``
p17   a held decision does not wait for the buffer    ``a_end_after_packet``
====  ==============================================  ========================

They were run with ``make mutants MUTANT_FLAGS="--build-jobs 2 --only p10 p11 p12 p13
p14 p15 p16 p17" JOBS=2``, and all eight are killed by the assertion they name. The
unchanged proof passed in 16 s and the whole run took 54 s. The test column gives
the wall time of each proof on the shared machine.

====  ======================  ====
id    failed assertion        test
====  ======================  ====
p10   ``a_end_after_run``     6 s
p11   ``a_end_after_run``     6 s
p12   ``a_held_end_taken``    6 s
p13   ``a_own_end_taken``     1 s
p14   ``a_end_not_on_load``   1 s
p15   ``a_end_after_run``     29 s
p16   ``a_held_bound``        12 s
p17   ``a_end_after_packet``  2 s
====  ======================  ====
