Mutation testing
================

We check the testbenches by planting faults in the RTL and counting how many of
them a test catches. Every mutant is a deliberate bug of one line, applied to a copy
of the tree in a build folder. The repository's RTL is never changed, and no mutant
exists as a define or a parameter of the design.

The table
---------

``dv/mutants/mutants.csv`` holds one row per mutant:

==========  ==================================================================
column      meaning
==========  ==================================================================
id          ``m01``, ``m02``, ... in order of the draw
file, line  the mutated line of the RTL
old, new    the line's text before and after the fault, without indentation
operator    the fault operator, from the list below
kind        ``control`` (FSMs, valid and ready, counters, sequencing, flags)
            or ``datapath``
test        the cheapest test expected to catch the mutant: ``cnp:NAME`` is a
            test of ``dv/cnp_tb``, ``top:NAME`` a case of ``dv/tb/run_top.py`` and
            ``commit:NAME`` a test of ``dv/mutants/commit_tb``
waiver      empty, or the written reason why the mutant cannot be caught
==========  ==================================================================

The table is committed before any mutant is run. A row leaves it only if its
mutant does not build or its line is gone from the RTL. Later draws only add rows,
and at most two rows may carry a waiver.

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

.. code-block:: none

   python3 scripts/run_mutants.py --jobs 8 --build /tmp/vy_mutants

For every row the runner copies ``rtl``, ``dv`` and ``syn/models`` into the build
folder, checks that the old text is still on the line and applies the new text.
It then builds the row's testbench and runs its test on vectors that the model
made once for the whole run, with the same plusargs and pass rule as
``dv/tb/run_top.py`` and ``dv/cnp_tb/run_cnp.py``. Mutant builds use Verilator
``-O1`` and compile the C++ at ``-O0``, because each binary runs only one short case.
When ``ccache`` is installed the builds go through it. That saves the Verilator
runtime library on every build, but little else, because a change in one module
renumbers Verilator's temporaries and changes the shared headers, so most generated
files differ from the unchanged build. The result of a row is:

===========  ===============================================================
result       meaning
===========  ===============================================================
killed       the test failed, including by its own cycle watchdog
survived     the test passed
build error  the mutant did not build, and the row must leave the table
line gone    the old text is no longer on that line, and the row must leave
timeout      the build or the test ran out of wall-clock time
===========  ===============================================================

The runner prints one line per row and closes with ``N passed, N failed``. A killed
mutant is a pass. Every other result is a failure, unless the row carries a
waiver. Before the mutants, the runner builds and runs the unchanged tree on every
test named in the table, and stops if any of them fails, because a mutant can only
be judged against a test that passes.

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

One partial run has been made, with ``--jobs 4`` on a machine shared with other
builds. It judged 10 of the 30 rows before it was stopped. Rows m11 to m30 have not
been judged, so the table has no final result yet.

======  ========  ==============================================================
row     result    note
======  ========  ==============================================================
m01     killed
m02     survived  ``smoke`` reads step 0 only, where every page has strobe 0, so
                  both branches agree; ``multistep`` should catch it
m03     survived  ``smoke`` leaves both read timers disabled; ``jobs_timer``
                  should catch it
m04     killed
m05     killed
m06     killed
m07     killed
m08     survived  not yet analysed; the shipped profiles never make row 0 a
                  last touch, so a loaded profile case may be needed
m09     killed
m10     killed
======  ========  ==============================================================

Outside the table, the mutant of row m18 (stall loop) is killed by
``commit:commit_random``. A top-level mutant build takes about 115 s with the C++ at
``-O0`` and about 1.7 GB of memory.
