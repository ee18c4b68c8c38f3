Tracker model
=============

The tracker model in ``dv/model/vy_track_model`` predicts every output of
``vy_track`` from the Tracker interface and the Tracker specification alone. It
replays a port trace of the block cycle by cycle and reports every sample where the
block differs from it. The same arithmetic drives the tracking-quality run on a
drifting channel. It needs Python 3.11 with NumPy.

===========================  ================================================================
file                         contents
===========================  ================================================================
``arith.py``                 port formats, table fields, valley pick, offset and level updates
``regs.py``                  register map, reset values, configuration as the updates use it
``sense.py``                 strobe-page reader with the read checks and the valley measurement
``tracker.py``               cycle model: operations, slots, sweep, lookups, register slave
``trace.py``                 trace reader, and a writer for traces built in tests
``check.py``                 replay of a trace and the comparison, with its command line
``drift.py``                 TLC channel with retention drift
``../track_quality.py``      tracking figures against the targets of the specification
===========================  ================================================================

What the model predicts
-----------------------

``Tracker`` holds the state of one cycle as the interface defines it. ``outputs()``
gives every ready and valid bit and ``irq_o`` of the current cycle, and ``advance()``
takes the handshakes of that cycle and builds the state of the next one. Nothing in
it mirrors the RTL's pipeline. An operation is kept with its entry cycle e, captures
the configuration in its update cycle e+3 and is applied in full in its write-back
cycle e+4, where its alarm meets the queue as it stands in that cycle. Because
operations enter in order and each one is applied before the next reaches its
update, every operation sees the word left by all earlier ones.

Each cycle the slot goes to the valley operation scheduled for it, else to the next
sweep block, else to a waiting firmware operation, and the event and result
handshakes of the trace add their own operations. A lookup copies its field after
the write-backs of its acceptance cycle, which is exactly the window of operations
entered in a-4 or earlier, and builds its response with the step offsets of cycle
a+2. The response is presented from ``max(a+4, previous acceptance + 1)``.

The strobe-page reader checks each beat in the cycle after its acceptance. It keeps
one of three modes (idle, reading, draining) and the header of the page in progress,
counts the drops and complete reads, and schedules the valley operation of a soft
read at b+5.

The register slave holds one write and one read. AWREADY, WREADY and ARREADY are
high whenever the slave holds no access on that channel, from cycle 0 on. A register
read returns the value of the cycle in which it executes, before any event of that
cycle, so a read and a write of the same register in one cycle give the old value.

Replaying a trace
-----------------

Run the checker on a trace written by the testbench::

    PYTHONPATH=dv/model python3 -m vy_track_model.check TRACE --blocks 16 --max-errors 20

``--blocks`` must match the ``Blocks`` parameter of the simulation (2,048 by default).
The command prints ``PASS`` with the counts of the run, or the first mismatches as
``sample n: <what> expected <x> seen <y>``, and exits 0 only on a full match. From
Python, ``check_trace(path, blocks)`` returns a ``Result`` with ``ok``, ``errors``
and ``counts``.

The model takes its input handshakes from the trace and not from its own readies,
so one wrong ready is reported once and does not throw the rest of the run out of
step. Response and B and R handshakes pop the model's own pending response in the
same way. Every sample is compared as follows:

=======================  =========================================================
what                     compared
=======================  =========================================================
ready and valid bits     all eleven OUT bits, every sample, low in reset
``lk_rsp_o``             while valid (the RSPDATA value) and at each handshake
B and R                  ``bresp``, ``rdata`` and ``rresp`` at each handshake
trace consistency        a handshake line exactly when valid and ready are both high
=======================  =========================================================

A trace that is empty, does not start at sample 0, has a line out of order or
after ``END``, or has no ``END`` fails before any comparison. Sample indices are read
as decimal and every field as hex.

Readings of the interface
~~~~~~~~~~~~~~~~~~~~~~~~~

A few rules are not spelled out in the interface, and the model takes these readings:

- ``TBL_W`` loaded by a read command changes in cycle e+5, like any other event of
  cycle e+4.
- A block event with erase low and a block of ``Blocks`` or more is counted in
  ``CNT_BAD``, as for any operation.
- A strobe-0 page that cuts an incomplete read and is itself faulty drops two reads.
- ``TBL_CMD`` answers SLVERR only for a command of 1 or 2 with the block out of range.
- An address that is not exactly a register's word address is unmapped.
- The reset sweep raises SWEEP_DONE, and a sweep's default word follows ``DEF_OFS``
  as it is in each block's update cycle, also during the reset sweep.
- A pop whose head has a page type past the configured count is counted in
  ``CNT_BAD``.

Drifting channel
----------------

``DriftingTlcChannel`` extends the project's ``TlcChannel``. ``program()`` gives the
states and noise samples of a page's cells, and ``voltage()`` places state s at
``s (1 - r D / 7)`` plus the cell's own noise after r retention steps (D = 0.02). We
keep each cell's noise sample across steps, so successive reads of a page see the
same cells drift. Strobes use the channel's own strobe function.

``best_offsets()`` sweeps one page offset from -64 to 64 and returns the offsets of
fewest errors. ``errors_per_reference()`` finds the floor with every reference at its
own offset by two rounds of coordinate search.

Quality run
-----------

``track_quality.py`` follows the run of the specification on each TLC page type with
the reset configuration. At every retention step it looks the page up at step 2,
reads the seven strobes, measures the valley, applies the valley update, and reads
the page once at the tracked offset. It prints the worst figures over pages and
steps from the fourth soft read on, and one ``PASS`` or ``MISS`` line per target and
page type::

    PYTHONPATH=dv/model python3 dv/model/track_quality.py            # 8 pages, 24 steps
    PYTHONPATH=dv/model python3 dv/model/track_quality.py --short    # 2 pages, 6 steps
    PYTHONPATH=dv/model python3 dv/model/track_quality.py --strict   # exit 1 on a miss

At SNR 22 dB many neighbouring offsets often give the same, usually zero, error
count. The target offset is then the middle of the range of minimizing offsets, and
the ``nearest`` column gives the distance to the closest minimizing offset for
comparison. The soft reads to converge are those after which both figures stay within
their targets up to the last step, so a count past the last step means they were not
held at the end. The full run takes about 5 minutes and ``--short`` about 20 s.

Results
~~~~~~~

The full run (8 pages, 24 steps, seed 1) takes about 310 s on one core and misses
8 of its 9 targets. The figures are the worst over pages and steps from the fourth
soft read on, and the error counts are the means over pages at step 24:

========  ========  =======  ======  ===========  ==========  =======  ====  =======
page      distance  nearest  excess  excess bits  soft reads  tracked  best  per ref
========  ========  =======  ======  ===========  ==========  =======  ====  =======
lower     9.0       0        0 %     0            never       0.0      0.0   0.0
middle    7.5       1        (1)     1            never       0.1      0.0   0.0
upper     6.5       4        (1)     3            never       1.1      0.6   0.0
========  ========  =======  ======  ===========  ==========  =======  ====  =======

(1) The tracked offset had a few errors where the best offset had none, so the excess
is unbounded as a ratio.

Note that at SNR 22 dB a read at the best offset has almost no errors, so the error
figures are a handful of bits and the minimizing range is wide. With every gap count
at 0, the tie rule picks gap 2, whose midpoint lies 4 units below the offset, so the
offset falls by 2 units per soft read while the valley stays empty.

Tests
-----

``tests/test_track_arith.py`` checks the arithmetic against the specification's
formulas and examples. ``tests/test_track_timing.py`` drives the model through short
scenarios and checks cycle numbers derived from the interface: the lookup window,
slot priorities, the response FIFO, sweep, alarm queue and read drops.
``tests/test_track_check.py`` contains a small bench that writes a trace from the
model, one trace written entirely by hand, and traces with a fault put in (a wrong
response, a ready or a response one cycle early, a wrong register value) that must
fail, as must empty and truncated traces. ``tests/test_track_quality.py`` checks the
drift model and runs the short quality run.
