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
``arith.py``                 port formats, table fields, valley fit, offset and level updates
``regs.py``                  register map, reset values, configuration as the updates use it
``sense.py``                 strobe-page reader with the read checks and the valley measurement
``tracker.py``               cycle model: operations, slots, sweep, lookups, register slave
``trace.py``                 trace reader, and a writer for traces built in tests
``replay.py``                replay of a trace and the comparison of every sample
``check.py``                 command line of the trace checker
``aims.py``                  coincidences of events that a case aims at, counted on the model's
                             event log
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
read at b+5. The page-type count is checked on the first page of a read only. A
faulty strobe-0 page that cuts an incomplete read drops two reads in one cycle, and
both are counted. The reader only sees accepted beats, so a read that stalls while
ready is low (disable or sweep) goes on where it stopped. The valley of a 7-strobe
read is the vertex of the parabola fitted to its six counts, and the midpoint of the
run of adjacent gaps that share the winning count where a count is 0, where the
counts do not curve upwards, and for every 3-strobe read. With counts 900, 410, 230,
230, 380, 700 at the default step-2 strobes the fit gives 1, where the run of gaps 2
and 3 alone would give 0. The valley operation then takes the gain from the field's
confidence count as it stands before the operation, so a cold field moves by twice
``GAIN`` (at most 8) on its first three valleys.

The register slave holds one write and one read. AWREADY, WREADY and ARREADY are
high whenever the slave holds no access on that channel, from cycle -1 on, once
``rst_ni`` has risen. The two lowest address bits are dropped before decoding, so
0x007 reads ``CTRL``. A register read returns the value of the cycle in which it
executes, before any event of that cycle, so a read and a write of the same register
in one cycle give the old value. A table read command loads ``TBL_W`` in its cycle
e+4, and a read of the window sees the word when it executes in e+5 or later.

Replaying a trace
-----------------

Run the checker on a trace written by the testbench::

    PYTHONPATH=dv/model python3 -m vy_track_model.check TRACE --blocks 16 --max-errors 20

``--blocks`` must match the ``Blocks`` parameter of the simulation (2,048 by default).
The command prints ``PASS`` with the counts of the run, or the first mismatches as
``sample n: <what> expected <x> seen <y>``, and exits 0 only on a full match. Each
``--aim NAME=COUNT`` names a coincidence that the trace must contain at least COUNT
times, such as ``alarm_dropped_at_pop``. For these the model keeps a log of its
events while it replays (operation entries, alarms and the level they met, pops,
register writes, interrupt clears that meet a set, and reads whose register changes
in the cycle they execute), and the checker counts the aims on it once the trace
matches. A missed aim fails the check with ``aims missed``. The log is off unless an
aim is asked for, and it changes no prediction. From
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

Two rules are not spelled out in the interface, and the model takes these readings:

- A block event with erase low and a block of ``Blocks`` or more is counted in
  ``CNT_BAD``, as for any operation.
- A pop whose head has a page type past the configured count is counted in
  ``CNT_BAD``.

Drifting channel
----------------

``DriftingTlcChannel`` extends the project's ``TlcChannel``. ``program()`` gives the
states and noise samples of a page's cells, and ``voltage()`` places state s at
``s (1 - r D / 7)`` plus the cell's own noise after r retention steps (D = 0.02). We
keep each cell's noise sample across steps, so successive reads of a page see the
same cells drift. Strobes use the channel's own strobe function.

``best_offsets()`` sweeps one page offset from -64 to 64 and returns every offset of
fewest errors. ``errors_per_reference()`` finds the floor with every reference at its
own offset by two rounds of coordinate search.

Quality run
-----------

``track_quality.py`` follows the run of the specification on each TLC page type with
the reset configuration, at SNR 13 dB and 22 dB. At every retention step it looks the
page up at step 2, reads the seven strobes, measures the valley, applies the valley
update, and reads the page once at the tracked offset. Every cell keeps its noise
sample over the run. The script prints the worst figures over pages and steps from
the fourth soft read on, and one ``PASS`` or ``MISS`` line per target, page type and
SNR::

    PYTHONPATH=dv/model python3 dv/model/track_quality.py --jobs 2   # 8 pages, 24 steps
    PYTHONPATH=dv/model python3 dv/model/track_quality.py --short    # 2 pages, 6 steps
    PYTHONPATH=dv/model python3 dv/model/track_quality.py --snr 22   # one noise level
    PYTHONPATH=dv/model python3 dv/model/track_quality.py --strict   # exit 1 on a miss

Each page type and SNR is one task with its own seed, so ``--jobs`` spreads them over
processes without changing a figure. The error-minimizing offset of a read is the
offset of fewest errors nearest the tracked one, and the distance is measured to it.
The excess is the ratio over the reads whose best offset has errors, and the
``clean misses`` column counts the reads with errors where the best offset has none.
The excess target needs both, at most 10 % and no clean miss. The soft reads to
converge are those after which both figures stay within their targets up to the last
step, and ``never`` means they were not held at the end.

Results
~~~~~~~

The full run (8 pages, 24 steps, seed 1, ``--jobs 3``) takes about 40 s and misses 9
of its 18 targets. The figures are the worst over pages and steps from the fourth soft
read on, and the error counts are the means over pages at step 24:

===  ========  ========  ======  ===========  ============  ==========  =======  =====  =======
SNR  page      distance  excess  excess bits  clean misses  soft reads  tracked  best   per ref
===  ========  ========  ======  ===========  ============  ==========  =======  =====  =======
13   lower     4         45.5 %  11           0             never       39.9     37.6   37.6
13   middle    4         18.5 %  15           0             12          174.9    170.8  81.9
13   upper     3         14.7 %  19           0             7           403.2    393.5  166.1
22   lower     0         0 %     0            0             1           0.0      0.0    0.0
22   middle    0         0 %     0            0             1           0.0      0.0    0.0
22   upper     5         200 %   3            8             never       1.9      1.5    0.0
===  ========  ========  ======  ===========  ============  ==========  =======  =====  =======

The distance target is met at 13 dB, and every target at 22 dB on the lower and middle
pages. The excess and soft-read targets are missed at 13 dB, and all three on the 22 dB
upper page:

===  ========  ========  ======  ==========
SNR  page      distance  excess  soft reads
===  ========  ========  ======  ==========
13   lower     PASS      MISS    MISS
13   middle    PASS      MISS    MISS
13   upper     PASS      MISS    MISS
22   lower     PASS      PASS    PASS
22   middle    PASS      PASS    PASS
22   upper     MISS      MISS    MISS
===  ========  ========  ======  ==========

Seeds 2 and 3 miss 7 and 10 targets. On seed 2 the 13 dB upper page meets all three
and the 22 dB upper page meets the distance, while the 13 dB lower page misses its
distance by one unit. On seed 3 the 22 dB upper page meets the distance, and the 22 dB
middle page has three reads with errors where the best offset has none.

At 13 dB the error count of one page is a noisy function of the offset, so the offset
of fewest errors can move by a few units between reads, and the minimum over 129
offsets tends to sit below what a read at the same offset gives on average. Both work
against the distance and excess figures. Every read sees the same cells, so their
counting noise does not average out over reads, and smoothing the valley over reads
only adds lag. At 22 dB the upper page's four references drift by different amounts,
and no single offset keeps all of them clean, which is what the per-reference column
shows.

Tests
-----

``tests/test_track_arith.py`` checks the arithmetic against the specification's
formulas and examples: the valley fit worked by hand, its rounding at exactly half a
unit, its clamp to the strobes and its fallbacks to the run midpoint, the valley runs
with the winning gap inside and at either end of its run, and the gain at every
confidence count. ``tests/track_traces.py`` holds the small bench that drives the
model as the block and writes the trace of the run, which the other test files share.
``tests/test_track_timing.py`` drives it through short scenarios and checks cycle
numbers derived from the interface: the lookup window, slot priorities, the response
FIFO, sweep, alarm queue, read drops, and reads that stall while ready is low.
``tests/test_track_registers.py`` covers the register slave: ignored address bits,
the AXI readies, table commands that make no operation, the table window after a read
command, and ``DEF_OFS`` written during the reset sweep. ``tests/test_track_check.py``
checks one trace written entirely by hand, and traces with a fault put in (a wrong
response, a ready or a response one cycle early, a wrong register value) that must
fail, as must empty and truncated traces and sample indices in hex.
``tests/test_track_aims.py`` places a pop one cycle before, on and one cycle after
the write-back of an alarm at a full queue, and a counter read and an interrupt clear
on their events, and checks both the model's outcome and the aims counted.
``tests/test_track_quality.py`` checks the drift model, the target verdicts on
hand-made reads and the short quality run.
``tests/test_track_blocks.py`` runs the model at 5 blocks: results, events and lookups
for blocks past the table change no word, and a valley operation takes the slot next
to the end of a sweep.
