Tracker microarchitecture
=========================

``vy_track`` is five units around one table. The sense unit turns the strobe pages of
a soft read into one valley operation, the pipe applies every operation to the main
table and mirrors each write into the lookup copy, the lookup unit serves one lookup a
cycle from that copy, the alarm unit queues alarms for firmware, and the register
unit holds the configuration, the counters and the table window. Every unit runs on
``clk_i`` and every timing rule of the Tracker interface follows from the fixed stages
below, so nothing in the block waits on data.

========================  ===================================================  ========
unit                      storage                                              macros
========================  ===================================================  ========
``vy_track_sense``        previous-strobe buffer, 72 x 128 bits                2
``vy_track_pipe``         main table, ``Blocks`` x 112 bits                    32
``vy_track_lookup``       lookup copy, ``Blocks`` x 44 bits                    16
``vy_track_alarm``        alarm queue, 16 x 20 bits in flops                   0
``vy_track_regs``         registers, counters and the table window in flops    0
========================  ===================================================  ========

The macro counts are those of ``vy_ram_1r1w`` at 2,048 blocks, which tiles every
array over 4,096 bits from 128 x 64 register files.

Sense unit
----------

``vy_track_sense`` takes the strobe pages, checks them against the read in progress
and measures the valley of every 3- and 7-strobe read. It keeps the previous strobe's
page in a one-page buffer, so each beat is compared with the same beat of the strobe
before it as it arrives, and no page is ever stored twice. The input never stalls:
``s_axis_tready_o`` is ``stream_en_i`` and nothing else.

=====================  =====  =======================================================
output                 width  meaning
=====================  =====  =======================================================
``valley_valid_o``     1      flop output, high in the valley operation's entry
                              cycle b+5
``valley_o``           18     block and page type of that operation
``valley_offset_o``    8      flop output, the measured valley, loaded for the
                              operation's update cycle b+8 and held until the
                              next read's fit replaces it
``read_done_o``        1      pulse in b+1 for a read that ended without a fault
``read_drop_o``        2      reads dropped by the beat of the previous cycle (0, 1
                              or 2)
=====================  =====  =======================================================

Stages
~~~~~~

A beat accepted in cycle c moves through five registered stages. For the last beat of
a read, c is the cycle b of the interface, and the valley fit adds three more stages
behind the last one.

=========  ====================================================================
cycle      work
=========  ====================================================================
c          beat, header, TLAST and beat index registered, buffer read of the
           same beat index issued
c+1        checks, ``read_drop_o`` and ``read_done_o``, buffer write of the
           beat, XOR with the buffer word and popcount of eight 16-bit groups
c+2        sum of the eight group counts (0 to 128)
c+3        beat count added to the gap count, or loaded on a page's first
           beat, and weighted into the fit sums P and Q
c+4        a finished gap joins or starts a run, and the run is compared
           with the best run of the read. On the last gap the fit's numerator
           and divisor multiples are formed
c+5        ``valley_valid_o`` high for one cycle (a flop output), quotient bits
           8 to 6
c+6        quotient bits 5 to 3
c+7        quotient bits 2 to 0, clamp and the valley selected, loaded into
           ``valley_offset_o``
=========  ====================================================================

We split the 128-bit popcount over c+1 and c+2 because c+1 already carries the
buffer's read data, and a full tree behind the RAM output would not close at 425 MHz.
The gap count is 14 bits and never exceeds 9,216.

The beat index is counted at acceptance from TLAST alone, because the buffer read must
be issued in cycle c, before the checks have seen the beat. It stops at 72, so the
beats of an overlong page never address past the buffer.

Buffer
~~~~~~

The buffer is a ``vy_ram_1r1w`` of 72 words of 128 bits. Every accepted beat with an
index below 72 is written in c+1 at its beat index, whether its page is live or
drained. Beat n of strobe k is read in the cycle that beat n of strobe k+1 is
accepted. Every page of a live read is exactly 72 beats long, so that read comes at
least 71 cycles after the write, well clear of the RAM's same-cycle hazard. A
drained or short page can overwrite part of the buffer, but the next live page after
it always has strobe 0 and does not use the buffer's contents.

Checks
~~~~~~

The checks run in c+1 on the registered beat, with the page-type count of c+1
(``qlc_i``). The unit holds the header of the page's first beat, whether the page is
still live, and one of three read states:

==========  ===================================================================
state       meaning
==========  ===================================================================
Idle        no read in progress
Active      a read is in progress, with its block, page type, step, next strobe
            index and the offset of its last page
Drain       a read was dropped, and pages with a strobe index other than 0 are
            drained
==========  ===================================================================

The first beat of a page decides what the page is. A strobe-0 page always starts a
new read and is checked for a step of 3, a block of ``Blocks`` or more and page type
3 without QLC. If it finds the read Active, that read is dropped first. A page with
another strobe index continues an Active read if its strobe index, block, page type
and step match and its offset is above the previous page's. It is drained silently in
Drain, and in Idle it is dropped. Every later beat of a live page must repeat the
first beat's header, and TLAST must come on beat 72 and nowhere before it.

A fault drops the read, counts it on ``read_drop_o`` in c+1 and moves the state to
Drain, and the rest of the page is drained. Pages are delimited by TLAST only, so a
page without TLAST on beat 72 is drained up to its next TLAST. A live page whose
72nd beat passes ends the read when its strobe index is the last of its step (0, 2
or 6), and ``read_done_o`` pulses in c+1.

Note that a strobe-0 page which abandons an Active read and is itself faulty on its
first beat drops two reads in the same cycle, and ``read_drop_o`` is 2 then. The
page's own fault can be a bad first header (step 3, block out of range, page type 3
without QLC) or TLAST on beat 1. A fault later in that page is a second drop in a
later cycle.

Valley pick
~~~~~~~~~~~

A 7-strobe read places its valley at the vertex of the parabola fitted to its six
counts (see the valley fit below). The run midpoint is kept for every 3-strobe read
and as the fallback of a 7-strobe read with an empty gap or with Q <= 0.

The winner is the gap with the smallest count, ties going by a fixed rank, and the
run midpoint is the midpoint of the run of adjacent gaps that share the winner's
count. We never store the six counts. The gaps of a read finish one after the other,
at least 72 cycles apart, so we follow runs as they form and keep two of them: the
current run and the best run. A run has a count, the offset of its lowest strobe and a
rank, which is the lowest rank among its gaps:

=========  ==========================================
strobes    rank of gaps 0 to 5 (0 wins a tie)
=========  ==========================================
3          0, 1
7          4, 2, 0, 1, 3, 5
=========  ==========================================

When a gap's last beat reaches c+4, the gap extends the current run if its count is
the run's count, and otherwise starts a new run at its own lower strobe. Gap 0 always
starts a new run. The run, as it now stands, becomes the best run if the gap is gap 0,
if its count is below the best count, or if the counts are equal and its rank is lower
or equal. Every gap has its own rank, so an equal rank at an equal count means the
best run is the current run, and the best run then takes the extended upper end. At
the end of the read the best run has the smallest count, and of the runs with that
count it holds the gap of lowest rank, which is the winner.

The midpoint of a run from gap lo to gap hi is floor((o_lo + o_(hi+1)) / 2), the 9-bit
sum of the two offsets shifted right by one, which is the floor for negative sums too.
Two midpoints are added in parallel with the compares, one for the gap alone and one
for the current run with the gap appended, so only a 2:1 select sits behind the count
compare before the flops. The best run keeps its count, rank and midpoint.

For example, with strobes at -24 to 24 in steps of 8:

==============================  ===============================  ========  ======
counts of gaps 0 to 5           best run at the end              midpoint  valley
==============================  ===============================  ========  ======
900, 410, 230, 230, 380, 700    gaps 2 to 3, gap 3 extends it    0         1
900, 410, 230, 231, 380, 700    gap 2 alone                      -4        1
0, 0, 0, 0, 0, 0                gaps 0 to 5                      0         0
50, 50, 60, 50, 70, 50          gap 3 alone, rank 1 beats the    4         4
                                run 0 to 1 with rank 2
60, 50, 50, 60, 50, 50          gaps 1 to 2, the later run 4 to  -8        24
                                5 has rank 3
==============================  ===============================  ========  ======

The valley column is what the read measures. The fourth read has Q = -60 and keeps
its midpoint, and the fifth has Q = 10, so its flat parabola puts the vertex past the
highest strobe and the clamp gives 24.

On the last gap of a read the best midpoint is registered for the fit, the block and
page type held from the read's last beat are loaded into ``valley_o``, and
``valley_valid_o`` rises in c+5. A step-0 read has no gap and makes no valley. A read
dropped partway leaves both runs and the fit sums as they are, and the next read's
gap 0 loads them afresh.

Valley fit
~~~~~~~~~~

The fit sums are accumulated per beat beside the gap count, in c+3. Each beat count
is multiplied by the weight of its gap in P (-5, -3, -1, 1, 3, 5) and in Q (5, -1,
-4, -4, -1, 5) and added to 18-bit signed sums, which the first beat of gap 0 loads.
Both sums are complete in c+4 of the read's last beat, in the same cycle as the last
gap count. A flag records whether any gap count was 0.

The strobe offsets the fit needs (o_0, o_3 and o_6) and the span S = o_6 - o_0 are
registered when the read's last beat passes its checks in c+1, because the next read
may start in the following cycle and overwrite the offsets of the read in progress.

We then compute u = floor(N / D) with N = 4 S \|P\| + 15 Q (27 bits) and D = 30 Q
(22 bits) by restoring division, three quotient bits a cycle:

=====  ==================================================================
cycle  work
=====  ==================================================================
c+4    N as one multiply-add, with a negative P inverted and S added back
       instead of a negation ahead of the multiply. D, 3 D, 5 D and 7 D as
       constant multiples of Q. The direction (P > 0 moves down), the limit
       (o_3 - o_0 or o_6 - o_3), the end strobe and the fallback flag
c+5    N compared with 64 k D for k = 1 to 4. N >= 256 D saturates u,
       otherwise bits 7 and 6 and the remainder are registered
c+6    the remainder compared with 8 k D for k = 1 to 7, bits 5 to 3
c+7    the remainder compared with k D for k = 1 to 7, bits 2 to 0
=====  ==================================================================

The other multiples of D are shifts of these four. In c+7 the eight valleys that the
last three bits can give are formed while the compares run. Each is o_3 minus or plus
the shift, or the end strobe when the shift reaches the limit or u saturated, so only
an 8:1 select by the last digit follows the compares. ``valley_offset_o`` then takes
the fitted valley, or the run midpoint when the read has three strobes, a gap count
of 0 or Q <= 0. P = 0 is sent downwards, which changes nothing because u is 0 then.

For example, counts 620, 310, 180, 210, 400, 830 at the step-2 strobes give P =
1,350, Q = 4,980, N = 333,900 and D = 149,400. N is below 64 D and the remainder
below 8 D, so bits 8 to 3 are 0, and 2 D <= N < 3 D gives u = 2. P > 0 and the
limit is 24, so the valley is 0 - 2 = -2. Counts 100, 110, 120, 130, 140, 151 give
N = 68,235 and D = 150, so N >= 256 D and the valley is o_0 = -24.

``valley_offset_o`` is loaded in c+7 and read by the pipe in the update cycle e+3 of
the valley operation (e = c+5), which is the first cycle the offset is needed, so the
entry cycle b+5 of the interface is kept. The next read ends at least 216 cycles
later, so the offset is stable long after that update, and the fit registers are
loaded once per read and never meet the next read. Every fit path has more than
900 ps of slack at the slow corner.

Assertions
~~~~~~~~~~

=======================  ======================================================
assertion                checks
=======================  ======================================================
``a_sense_in_hold``      a beat offered while ready is low is held unchanged
``a_valley_per_read``    ``valley_valid_o`` is high exactly 4 cycles after
                         ``read_done_o`` of a 3- or 7-strobe read
``a_done_or_drop``       a beat never both ends a read and drops one
``a_gap_count_max``      the gap count never exceeds 9,216
``a_beat_pop_max``       a beat's count never exceeds 128
``a_over_page_drained``  a beat past the 72nd is never live
``a_live_page_in_read``  a live page always belongs to an Active read
``a_next_strobe``        an Active read never expects a strobe past its last
``a_gap_ascends``        a finished gap's lower offset is below its upper one
``a_run_ascends``        an extended run starts below the gap that extends it
``a_mid_in_run``         a run's midpoint lies in [o_lo, o_(hi+1))
``a_rank_tie_extends``   an equal count and rank with the best run only occurs
                         when the current run is extended
``a_fit_before_update``  the fit's three stages after the entry cycle end
                         before the update cycle
``a_fit_apart``          a read never ends while the previous fit is running
``a_fit_remainder1``     the remainder after bits 8 to 6 is below 64 D
``a_fit_remainder2``     the remainder after bits 5 to 3 is below 8 D
=======================  ======================================================

Update pipeline
---------------

``vy_track_pipe`` owns the main table and applies every operation to it. The table is
one ``vy_ram_1r1w`` of ``Blocks`` words of 112 bits, tiled from 128 x 64 register-file
macros (32 macros at 2,048 blocks). The pipeline takes one operation a cycle and never
stalls. An operation reads its block's word, changes one field or the whole word, and
writes it back four cycles after it entered, to the main table and to the lookup copy
in the same cycle.

Stages
~~~~~~

==========  ===========  ==========================================================
cycle       stage        work
==========  ===========  ==========================================================
e           entry        the arbiter picks the source and registers the operation
e+1         read         table read of the block, forwarding selects for e+2
e+2         select       base word from the table or from a word still in flight
e+3         update       start word, configuration sampled, new word and alarm
e+4         write-back   main table and lookup copy written, ``alarm_raise_o``,
                         ``op_bad_o``, ``fw_done_o`` and ``sweep_done_o`` pulse
==========  ===========  ==========================================================

Every operation in range goes through the read, also those that overwrite the whole
word, so all of them carry a valid word down the pipe.

Forwarding
~~~~~~~~~~

The table read in e+1 sees only the writes of cycle e and earlier, which are the
operations that entered in e-4 or before. The three operations in between are still in
flight, and their words are taken from the pipe instead:

========================  ======================================================
earlier operation         where its word is picked up
========================  ======================================================
entered e-1               write-back register, at the start of the update (e+3)
entered e-2               write-back register, into the base register (e+2)
entered e-3               register of the word written one cycle ago (e+2)
entered e-4 or before     table read
========================  ======================================================

The newest match wins. For example, a valley operation on block 7 that enters in cycle
100 is followed by a decode result on block 7 in cycle 101. The result's update in
cycle 104 starts from the valley's new word, which sits in the write-back register in
that cycle, and the table is written with the valley's word in 104 and the result's in
105.

An operation that changes nothing (a firmware read, an event without erase, a page type
past the count) still passes its start word down unchanged, so it is a valid source.
An operation with a block of ``Blocks`` or more is never a source. The block
comparisons are made one stage ahead and registered, so the data path sees only 2:1
multiplexers driven by flops.

Arbiter
~~~~~~~

One slot a cycle goes to the valley operation, then the sweep, a firmware operation,
a block event and a decode result, in that order. The grant and the readies are:

- ``fw_grant_o`` = ``fw_valid_i && !valley_valid_i && !busy_o``
- ``ev_ready_o`` = ``cfg.enable && !busy_o && !valley_valid_i && !fw_grant_o``
- ``res_ready_o`` = ``ev_ready_o && !ev_valid_i``

A pop takes the head's block and page type in its entry cycle, and ``alarm_pop_o``
pulses then only when the head is valid. A pop of an empty queue becomes an operation
that changes nothing.

Sweep
~~~~~

The sweep counter takes every slot that no valley operation holds, block 0 first. The
reset leaves ``busy_o`` set and the counter running at block 0, so the arbiter already
picks block 0 in cycle -1, the last cycle of reset, in which ``rst_ni`` rises. The
reset sweep enters blocks 0 to ``Blocks``-1 in cycles -1 to ``Blocks``-2. A
``sweep_start_i`` in cycle x while idle sets ``busy_o`` from x+1 and starts the counter
at block 0 in x+1. A valley operation that arrives mid-sweep takes its slot and the
counter waits, so with a valley operation in x+3 the third block enters in x+4.
``sweep_done_o`` pulses in the write-back cycle of the last block and ``busy_o`` falls
in the next cycle. While ``busy_o`` is high, firmware operations, events and results
wait.

Update datapath
~~~~~~~~~~~~~~~

The update cycle reads the configuration as it is in e+3. A sweep or erase writes the
default word from ``DEF_OFS``, a firmware write writes ``tbl_wdata_i`` and a firmware
read returns the start word on ``tbl_rdata_o``. A valley, result or pop operation
changes the field of its page type only.

We reshape both formulas of the specification so the start word meets as little logic
as possible. The offset move is computed as

    raw = (K x + G v + r) >>> 3,   K = 8 - G,   r = 4 if v >= x else 3

which equals x + sign(q) floor((\|q\| + 4) / 8) for q = (v - x) G. The valley v
comes from ``valley_offset_i``, which the sense unit loads for this cycle. G is
``GAIN`` for a field with confidence count 3 and the cold gain max(``GAIN``,
min(2 ``GAIN``, 8)) below it. Both gains, both K and both products G v are formed from
the configuration and v alone, and the start word's confidence count only selects
one of each. So the start word still feeds a 5 x 8-bit multiply-add, the clamp and
the LIMIT compare, behind a 2:1 select of K and of G v. With the default ``GAIN`` of
4 a cold field uses G = 8 and takes the valley in full. The error level is computed as

    L' = ((2^A - 1) L + t + b) >> A,   b = 2^A - 1 if t >= L else 0

which rounds the step away from zero. The ``ERR_HIGH`` and ``ERR_LOW`` thresholds are
shifted left by 4 + A and compared with the sum before its shift. An alarm sets the
pending bit of its field when ``alarm_room_i`` is high in e+3, and it is raised in
e+4. An operation out of range keeps the start word, writes nothing, raises no alarm
and pulses ``op_bad_o``.

For timing we ran Yosys ``synth`` and ``abc`` on the unit with the table RAM replaced
by a registered stand-in. The longest path is 71 levels, from the operation's page
type or from the start word through the field multiplexer and the level arithmetic to
the new word. The dependent path from the previous operation's result (the write-back
register) through the start-word multiplexer has the same 71 levels. A 32-bit
registered adder gives 62 levels in the same flow, so the update is about 1.15 times
that adder, near 1.3 ns at the slow corner against the 2.353 ns period. With the
cold-gain select, ``make synth`` of ``vy_track`` leaves 708 ps of slack at the slow
corner on the worst path, from the write-back register through the start-word
multiplexer back into it.

Lookup port
-----------

``vy_track_lookup`` serves one lookup a cycle from its own copy of the offsets, so
lookups never compete with the update pipeline for the main table. The copy is a
``vy_ram_1r1w`` of ``Blocks`` words of 44 bits, one ``lookup_field_t`` (offset,
confidence and pending) per page type. ``vy_track_pipe`` writes it in the same cycle
as the main table, through ``copy_we``, ``copy_waddr`` and ``copy_wdata``.

Stages
~~~~~~

==========  ==========  ===========================================================
cycle       stage       work
==========  ==========  ===========================================================
a           accept      handshake, the request is registered
a+1         read        copy read of the block, skipped for a block of ``Blocks``
                        or more
a+2         offsets     page-type field selected, step offsets added and clamped,
                        range checks, all on the configuration of this cycle
a+3         push        response register, written into the FIFO at the end of
                        the cycle
a+4         present     earliest cycle the response can be at the FIFO head
==========  ==========  ===========================================================

The read in a+1 returns the word as written up to cycle a, because the RAM returns
the old word when a read meets a write. An operation writes back four cycles after it
enters, so the lookup sees exactly the operations that entered in a-4 or before, and
needs no forwarding.

Each offset is added as a 9-bit sum and clamped to -128 or 127 when the two top bits
differ. Strobes past the step's count (1, 3 or 7) are left at 0. An error response
keeps only its id and sets ``error``, so the adders' results are simply dropped. For
example, a stored offset of 120 with the default step-1 offsets (-12, 0, 12) returns
108, 120 and 127, and strobes 3 to 6 read 0.

Credits
~~~~~~~

``credits_q`` counts the lookups accepted and not yet answered. It rises on a request
handshake and falls on a response handshake, and ``lk_req_ready_o`` is
``stream_en_i`` and a count below 8. Every lookup in the three stages or in the FIFO
holds one credit, so the 8-entry FIFO always has room for whatever is in flight, and
no response is ever dropped or needs a stall inside the pipe. With ready held high
four lookups are in flight, so one lookup a cycle is sustained. The FIFO lives in flops
with 3-bit pointers, and its head drives ``lk_rsp_o`` directly.

=================  ==================================================================
assertion          checks
=================  ==================================================================
``a_credits``      credits equal the valid stages plus the FIFO entries
``a_fifo_room``    a push never finds the FIFO full
``a_fifo_ptrs``    the pointer difference equals the FIFO count
``a_rsp_hold``     a response waiting for ready keeps its value
=================  ==================================================================

Alarm queue
-----------

``vy_track_alarm`` is a FIFO of 16 ``alarm_t`` entries in flops. The pipeline pushes
with ``raise_i`` in an operation's write-back cycle, and a firmware pop removes the
head in its entry cycle. We decide a push on the count of the current cycle alone, so
a pop in the same cycle never makes room for an alarm. ``pushed_o`` and ``dropped_o``
report the outcome in that cycle for the counters and the interrupt.

The pipeline must know one cycle ahead whether its alarm will get in, because the
pending bit is set in the update cycle. ``room_o`` therefore looks at the count of the
next cycle, after this cycle's push and pop. For example, with 15 entries, an alarm
raised in cycle t and none popped, ``room_o`` is low in t, so an operation in its
update cycle t leaves pending clear and its alarm is dropped in t+1.

The entries are reset as well as the pointers. That costs 320 flops with a reset, and
in return the head never carries an unknown value into the pipeline or the registers.

Register slave
--------------

``vy_track_regs`` is the AXI4-Lite slave and holds every register of the map, the
eight event counters and the interrupt. It is one module of under 600 lines, so the
slave is not split from the register file as in the decoder. Addresses are stored with
their two low bits cleared and decoded when the access executes.

Access timing
~~~~~~~~~~~~~

The slave keeps one write (AW and W in either order) and one read. A flag per channel
is set on its handshake and holds that channel's ready low, and the B or R valid keeps
it low through the cycle of the response handshake.

==========================  ============  =========================================
access                      executes      response valid
==========================  ============  =========================================
read                        acc+1         acc+2
ordinary write              acc+1         acc+2
``TBL_CMD`` read or write   e (grant)     e+5, after ``fw_done_i`` in e+4
``ALARM_POP``               e (grant)     e+1
==========================  ============  =========================================

A write becomes a firmware operation when it is accepted, so ``fw_valid_o`` comes
straight from a flop from acc+1 on. The decision uses ``TBL_BLOCK`` of the acceptance
cycle, which equals that of acc+1 because no other write can execute in between.
``fw_valid_o`` falls after the cycle of ``fw_grant_i``. A pop is answered at once. A
table command waits in ``fw_wait_q`` for ``fw_done_i``, which also loads ``TBL_W``
from ``tbl_rdata_i`` for a read command. A ``TBL_CMD`` whose command is neither 1 nor 2
is an ordinary write answered OKAY, and a command of 1 or 2 with a block of ``Blocks``
or more is answered SLVERR in acc+2.

For example, a ``TBL_CMD`` read accepted in cycle 40 raises ``fw_valid_o`` in 41. If a
sweep holds the slot until 60, the grant comes in 60, ``TBL_W`` takes the word at the end
of 64, and BVALID is high from 65.

Registers and events
~~~~~~~~~~~~~~~~~~~~

``cfg_o`` is wired from the register flops, so a write that executes in cycle x is
seen by the units from x+1. ``OFS_STEP0`` fills ``ofs_step[0][0]`` and the unused
step-0 and step-1 strobes are tied to 0. ``ALPHA`` stores its 3-bit field clamped to 4.
``STATUS``, ``ALARM_HEAD`` and ``ALARM_LEVEL`` read their inputs in the execution
cycle, and ``ALARM_HEAD`` reads 0 when the queue is empty. ``sweep_start_o`` pulses in
the cycle a ``CTRL`` write with bit 8 executes, and the pipeline ignores it during a
sweep.

================  =========================================================
register          set or counted by
================  =========================================================
INPUT_ERR         ``read_drop_i`` or ``op_bad_i``
ALARM             ``alarm_pushed_i``
ALARM_OVF         ``alarm_dropped_i``
SWEEP_DONE        ``sweep_done_i``
``CNT_*``         one event input each, 32 bits, saturating
================  =========================================================

A set wins over a W1C clear in the same cycle. Each counter adds its input's count of
the cycle, which is one at most except for ``read_drop_i``. That input is a 2-bit
count, because a faulty first page that ends an incomplete read drops two reads in
one cycle. So every counter is a 32-bit add of a 2-bit step, clamped on the carry.
``irq_o`` is the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE`` and is not registered.
