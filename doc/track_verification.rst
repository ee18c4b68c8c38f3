Tracker verification
====================

``vy_track`` is checked at its ports only. The testbench in ``dv/track_tb`` drives
every port of the block, records every port at every rising edge in a trace file, and
the tracker model in ``dv/model/vy_track_model`` replays the trace's inputs and
predicts every ready, valid, response, register read and ``irq_o`` from the Tracker
interface and the Tracker specification alone. So the testbench holds no expected
values, and a case passes only when the model's checker matches the whole trace.

Testbench
---------

``tb_track`` is a module-based Verilator testbench (``--binary --timing --assert``)
without UVM. Each run starts from random initial state (``+verilator+rand+reset+2``
with the case seed), and the reset falls just after time 0 so that the asynchronous
reset sees an edge. Inputs are driven just after the falling edge and sampled at the
rising edge.

====================  ===================  ===============================================
instance              module               role
====================  ===================  ===============================================
``u_sense``           ``vy_track_src``     strobe-page source, random gaps between beats
                                           and longer ones between pages
``u_res``, ``u_ev``   ``vy_track_src``     decode result and block event sources with
                                           random valids
``u_lk``              ``vy_track_src``     lookup requester, one lookup a cycle when its
                                           gaps are 0
``u_rsp``             ``vy_track_sink``    response sink with ready held high, held low,
                                           or random with long stalls
``u_axil``            ``vy_axil_master``   the project's AXI4-Lite master (``AddrW`` 12)
``u_trace``           ``vy_track_trace``   writes the trace for the model
``u_cover``           ``vy_track_cover``   counts the port-level cover points
====================  ===================  ===============================================

Sources drive a new random payload in every cycle without valid, and keep valid and
payload until the transfer happens. The sink and the AXI4-Lite master check the
output side of their protocol (valid and data held until accepted, every valid and
ready low in reset), and these are the only checks inside the testbench. A cycle
watchdog set by the stimulus ends a hung run with a failure and without ``END`` in
the trace.

A case that sets ``junk`` drives random junk on every input that the interface leaves
unused. ``tb_track`` then puts a new random value on every payload whose valid is low,
in every cycle and on every stream and AXI4-Lite channel, and random bits in WSTRB, in
the two ignored address bits and in the step field of a result. The junk under a valid
is held until the transfer. The generator adds random bits to every register write
where the register table lists no field. Verilator has no X, and ``--x-assign unique``
gives each explicit X one random value for the whole run, so the testbench draws the
junk itself.

Trace
~~~~~

The trace has one line per event, ``<n> <KIND> <fields>``, where n counts rising
edges from the start of simulation and never resets. Numbers are lower-case hex.

=========  =======================================================================
kind       written
=========  =======================================================================
RST        at n = 0 and whenever the sampled ``rst_ni`` changes
IN         the ten input valids and readies, at n = 0 and on any change
OUT        the eleven output readies, valids and ``irq_o``, at n = 0 and on any change
SENSE      a strobe beat handshake: tuser, tlast, tdata
RES        a result handshake
EV         an event handshake
LKREQ      a lookup handshake
LKRSP      a response handshake
RSPDATA    the response data when valid rises or the data changes under valid
AW, W, B   AXI4-Lite write handshakes (address, data and strobes, response)
AR, R      AXI4-Lite read handshakes (address, data and response)
END        the last sample
=========  =======================================================================

Within one sample the lines are in the order of this table. Payloads that are offered
but not taken are not written, because no ready depends on a payload.

Stimulus
~~~~~~~~

``dv/track_tb/gen_track.py`` turns a case file into a stimulus file. The case file
names a scenario of the generator, a seed and a few settings, and the scenario writes
the threads. A stimulus file holds one or more segments. Each segment starts with a
reset of a few cycles, and its threads (``sense``, ``res``, ``ev``, ``lk``, ``rsp``
and ``axil``) run side by side from the first cycle of that reset, so inputs can be
offered in reset and are taken in the first cycle their ready allows. A segment ends
when its threads are done and the response sink has drained, or at a ``cut``, which
stops every thread at once and starts the next segment with a reset in mid-traffic.

Threads meet at marks. ``mark L`` records the cycle of the thread's last handshake,
and ``wait L d`` lets another thread drive its next input for sample mark(L) + d. For
example, a sense thread that marks the last beat b of a read lets the lookup thread
place a lookup in cycle b + 9, whose response must show the valley operation of cycle
b + 5, and one in cycle b + 8, whose response must not. A thread sees a mark only once
the marking thread has written it, so ``wait`` is exact for d of 2 or more after a
stream mark. The register thread writes its marks after the response of its last
access, so a wait on one of them is exact only from about 4 cycles on (more after a
table command). A case that needs a register access in the cycle right after a stream
event therefore waits on the stream's mark. The register line ``wr A D R k`` starts a
write and, k cycles later, a read, which places a window read k cycles after a table
command.

Strobe pages are built from gap counts. The generator draws strobe page 0 at random
and gets page k+1 by flipping exactly count_k bits of page k at random positions, so
``popcount(page_k XOR page_(k+1))`` is exactly the count chosen. One case reads
drifting TLC pages from the project's channel model (``dv/model/vy_model/channel.py``)
instead, at SNR 22 dB with the drift of the specification.

In ``closed_loop_drift`` the tracker sets the strobes of every read. The pages come
from the drifting channel of the tracking-quality study (``DriftingTlcChannel``),
whose cells keep their noise over the retention steps. At each step, every field gets
a soft-read lookup, a soft read on the offsets it returns, a step-0 lookup, a hard
read on the offset that one returns, and a decode result with the symbols in error of
the hard read. The soft reads are at step 2 (seven strobes) on odd retention steps and
at step 1 (three strobes) on even ones. The generator learns the responses by driving
the tracker model through its ports (``ModelPort`` in ``gen_track.py``), one field at
a time, so it depends only on the model's port behaviour and not on its arithmetic.
The responses are the same in the simulation because the stimulus accepts each lookup
after every operation on its field has entered at least 4 cycles earlier (9 cycles
after the last beat of a soft read, 4 after a result), and before the first beat of
the read it sets. Operations on other fields do not reach a lookup, so their timing
does not matter.

Running
-------

``dv/track_tb/run_track.py`` builds ``tb_track`` once (through ccache when it is
installed, under ``--build``, ``build/track`` by default), then generates,
simulates and checks the cases on ``--jobs`` workers. Each case prints ``PASS name:``
with the model's counts or ``FAIL name:`` with the first mismatches or the error, and
the last line is ``N passed, M failed``. A generator error, a simulation error or
time-out, a missing model or a trace without ``END`` fails the case. A case file may
set ``blocks``, and the runner builds one model for each value of ``Blocks`` that the
chosen cases use (``tb_track`` for 2,048 and ``tb_track_b<N>`` with ``-GBlocks=N``
otherwise). The checker runs as ``python3 -m vy_track_model.check TRACE --blocks N``
with the case's value. A case that sets ``closed_loop`` is then checked for its loop.
The runner pairs every read in the trace with the last lookup of the same block, page
type and step, and fails the case unless that lookup was accepted before the read's
first beat, was answered, and answered with the read's strobe offsets. Each lookup
serves one read.

A case may list ``aims``, each a coincidence of events in one cycle or a fixed number
of cycles apart, with the least number of times it must happen. The checker counts
them with ``--aim NAME=COUNT`` on the event log that the model keeps while it replays
the trace (``vy_track_model/aims.py``), and fails the case when the trace matches but
an aim is missed. So a directed case fails when its events drift off the cycles it was
written for, for example after a change of a ready or of the stimulus timing. The
aims are:

=======================================  ===============================================
aim                                      counted when
=======================================  ===============================================
``alarm_dropped_at_pop``                 an alarm finds the queue full in the entry
                                         cycle of a pop
``alarm_dropped_before_pop``             the same, one cycle before the pop enters
``alarm_enters_after_pop``               an alarm enters at a level of 15 one cycle
                                         after a pop entered
``alarm_enters_at_pop``                  an alarm enters in the entry cycle of a pop
                                         that removes a head
``empty_pop_meets_alarm``                a pop of the empty queue enters in the cycle
                                         an alarm enters it
``pop_clears_newer_alarm``               a pop clears pending while a newer alarm of the
                                         same field waits in the queue
``alarm_after_pop_clear``                an alarm of a field enters one cycle after a
                                         pop cleared that field's pending bit
``table_read_sees_d``, d = 1 to 4        a table read command enters d cycles after an
                                         operation on its block
``table_read_misses_next``               an operation on the block enters one cycle
                                         after a table read command
``table_write_then_op``,                 an operation on the block enters one cycle
``op_then_table_write``                  after, or one cycle before, a table write
                                         command
``firmware_after_valley``                a firmware operation waits one cycle for a
                                         valley operation
``lookup_d_after_K``, d = 3 and 4        a lookup of the block d cycles after the entry
                                         of an operation of kind K (``valley``,
                                         ``result``, ``erase`` or ``firmware``)
``K_then_L``                             an operation of kind L enters on the block one
                                         cycle after one of kind K (``valley``,
                                         ``result`` and ``erase``)
``def_ofs_reaches_sweep_end``,           a ``DEF_OFS`` write executes 2 (reaches) or 3
``def_ofs_misses_sweep_end``             (misses) cycles after the entry of the last
                                         block of a sweep
``def_ofs_splits_sweep``                 a ``DEF_OFS`` write reaches one sweep block and
                                         misses the one before it
``sweep_write_at_last_write_back``,      a ``CTRL.sweep`` write executes in the
``sweep_write_after_last_write_back``    write-back cycle of the last block of a sweep,
                                         or one cycle later
``sweep_start_with_S``                   a ``CTRL.sweep`` write that starts a sweep
                                         executes in the cycle of a handshake on stream
                                         S (``sense``, ``res``, ``ev`` or ``lkreq``)
``irq_clear_meets_B``                    a write of 1 to ``IRQ_STATUS`` bit B executes
                                         in the cycle its event sets it (``input_err``,
                                         ``alarm``, ``alarm_ovf`` or ``sweep_done``)
``write_R_reaches_op``,                  a write of register R executes 2 (reaches) or
``write_R_misses_op``                    3 (misses) cycles after the entry of an
                                         operation
``write_R_reaches_lookup``,              a write of register R executes 1 (reaches) or
``write_R_misses_lookup``                2 (misses) cycles after a lookup
``read_meets_R``                         a read of register R executes in the cycle of
                                         an event that changes it, so it returns the
                                         value before the event
``credit_return_blocked``                a lookup waits with 8 responses owed while the
                                         head response is accepted
=======================================  ===============================================

``--coverage`` builds with Verilator line and user coverage, writes one data file per
case under ``<build>/coverage`` and merges them into ``merged.info``. ``--known-fail NAME``
lets a listed case fail without failing the run (``make test`` passes the names of
``TRACK_KNOWN_FAIL`` in ``dv/run_tests.py``, which is empty), and ``--rtl`` takes another file list of
the design. At the default ``Blocks`` of 2,048 each reset costs a 2,052-cycle sweep
before the streams are taken. The four builds (2,048, 64, 5 and 1 blocks) take 20 to 40 s
each. ``closed_loop_drift`` takes about 19 s of CPU time on one worker, and the other
cases run in under a minute on four.

Cases
-----

All cases are in ``dv/tests/cases/track``, each on a fixed seed.

============================  ==============  ==========================================
case                          scenario        aim
============================  ==============  ==========================================
``page_types_tlc``            page_types      every page type and step at TLC with a
                                              firmware sweep of non-zero ``DEF_OFS``,
                                              page type 3 past the count, QLC switched
                                              on under the stored words at the end
``page_types_qlc``            page_types      the same at QLC, with QLC switched off
``valley_known_gaps``         known_gaps      the smallest count placed on every gap of
                                              3- and 7-strobe reads at gain 8, uneven
                                              spacing, odd midpoints and the byte ends
``valley_known_gaps_gain5``   known_gaps      the same at gain 5, so the rounding of
                                              the step is used
``valley_ties``               ties            equal minimum counts on every pair of
                                              gaps, runs of adjacent equal gaps, all
                                              gaps equal, counts of 0 and 9,216
``offset_clamp``              clamp           raw offsets on, one past and far past
                                              ``OFS_MIN`` and ``OFS_MAX`` with gains 0,
                                              1, 4, 8 and 15, and LIMIT alarms
``lookup_saturation``         saturation      stored offset plus step offset past -128
                                              and 127 for every step and page type
``err_thresholds``            thresholds      ``ERR_HIGH`` and ``ERR_LOW`` crossed one
                                              count at a time, ``ALPHA`` 0, 3, 4 and 7,
                                              failed results and the 4,095 limit
``config_race``               config_race     ``GAIN``, ``ALPHA``, ``DEF_OFS``,
                                              ``CTRL.qlc`` and ``OFS_STEP1`` written so
                                              that each just reaches one operation or
                                              lookup in flight and just misses the one
                                              before it
``erase_adjacent``            erase_adjacent  erase, results and a valley operation on
                                              one block in adjacent cycles, with a
                                              lookup of that block every cycle
``table_traffic``             table_traffic   table window writes and reads, pops and
                                              interrupt clears while the streams update
                                              the same blocks, and window commands that
                                              make no operation
``table_race``                table_race      table commands 1 to 4 cycles after and 1
                                              before an operation of their block, one
                                              waiting for a valley operation, lookups
                                              and window reads around the update, and a
                                              read and a write of one register in one
                                              cycle
``full_load_lookups``         full_load       one lookup a cycle while sense, result,
                                              event and register ports run back to back
``lookup_window``             lookup_window   a lookup every cycle of one block that
                                              valley operations, failed results,
                                              erases, table writes and pops change
``rsp_backpressure``          backpressure    response ready low for up to 500 cycles,
                                              then random, with a lookup offered every
                                              cycle
``alarm_overflow``            alarm_overflow  24 alarms into the 16-entry queue, pops
                                              to empty and past it, pops racing alarms
``alarm_race``                alarm_race      pops, ``IRQ_STATUS`` clears and counter
                                              reads on the write-back cycle of an
                                              alarm, with the queue full, one short of
                                              full, empty, holding one entry, and
                                              holding an older alarm of the popped
                                              field, each followed by lookups and
                                              status reads that show where the alarm
                                              went
``sense_input_errors``        sense_errors    every drop rule of the strobe input, each
                                              followed by a good read, and two drops in
                                              one cycle
``count_race``                count_race      counter reads and an INPUT_ERR clear that
                                              execute in the cycle their value changes,
                                              for a read, a drop, two drops at once, a
                                              lookup and an event
``sense_stalls``              sense_stalls    reads held up in mid-page by a disable and
                                              a sweep, and ``CTRL.qlc`` cleared during a
                                              read of page type 3
``reset_traffic``             reset_traffic   resets cut into traffic, into the reset
                                              sweep, into lookups in flight and between
                                              a valley entry and its write-back, with
                                              every port offered in reset and during a
                                              firmware sweep
``reset_short``               short_resets    resets of one, two and three cycles, each
                                              followed by traffic on every port
``sweep_valley``              sweep_valley    ``CTRL.sweep`` written 0 to 7 cycles after
                                              the last beat of a read, and again while
                                              the sweep runs
``sweep_command``             sweep_command   ``CTRL.sweep`` written in the cycle of a
                                              last beat, a result, an erase and a
                                              lookup, ``DEF_OFS`` written half way
                                              through, ``CTRL.sweep`` and a SWEEP_DONE
                                              clear on and just after the last
                                              write-back
``channel_drift_tlc``         channel_drift   soft reads of drifting TLC pages from the
                                              channel model, every page type
``closed_loop_drift``         closed_loop     36 retention steps of four blocks (0,
                                              713, 1,290 and 2,047) at QLC, every read
                                              on the offsets of its own lookup, soft
                                              reads at step 2 and step 1 in turn, two
                                              blocks at 13 dB and two at 22 dB
``register_map``              registers       every register written and read, unmapped
                                              and misaligned addresses, W1C, and
                                              out-of-range results, events and lookups
``mixed_tlc``, ``mixed_qlc``  mixed           random reads with any offsets and counts,
                                              random register traffic
``junk_mixed_tlc``            mixed           the same, longer, with junk on the unused
                                              inputs
``junk_mixed_b64``            mixed           the same on 64 blocks at QLC, with the
                                              edge blocks below among the random ones
``block_range_b64``,          block_range     every port and the table window on the
``block_range_b5``,                           edge blocks, words planted in the blocks
``block_range_b1``                            that a block number cut to the address
                                              width would reach, then a firmware sweep
                                              with every port waiting for its end
``sweep_edges_b64``,          sweep_edges     one reset for each ``DEF_OFS`` write from
``sweep_edges_b5``,                           a few cycles before the last sweep update
``sweep_edges_b1``                            to just after it, with every port offered
                                              from reset, a table read waiting for the
                                              sweep, and lookups of the last blocks
``sweep_def_ofs_b1``          sweep_def_ofs   ``DEF_OFS`` written before the enable in
                                              cycles -1, 0 and 1 of the one-block reset
                                              sweep
``sweep_end_b5``,             sweep_end       firmware sweeps of the whole table started
``sweep_end_b1``                              from 5 cycles before to 5 after the last
                                              beat of a soft read on the last two
                                              blocks (block 0 alone for one block)
============================  ==============  ==========================================

The cases whose names end in ``_b64``, ``_b5`` and ``_b1`` run with ``Blocks`` of 64, 5
and 1. Five blocks is the smallest table that is not a power of two and has room left
in its 3-bit address, and its sweep is short enough for a valley operation to reach its
last slot. One block is the smallest table, and its address is still one bit wide.
The edge blocks are ``Blocks`` - 1, ``Blocks``, the last value of the address range and
the first past it (63 and 64 for 64 blocks, 7 and 8 for 5), that first value plus
``Blocks`` - 1, 0x8000 and 0xFFFF, which gives 0, 1, 2, 0x8000 and 0xFFFF for one
block. Every one of them from ``Blocks`` on must be dropped, counted in ``CNT_BAD``,
answered with an error or answered SLVERR, and must leave the planted words alone.

In ``sweep_end_b5`` the valley operation enters, relative to the first slot s of the
sweep, in s+4 (the last slot, which pushes block 4 to s+5), in s+3 down to s, and in
s-1 and s-2. With the four earliest sweeps the sweep starts before the last beat, and
the read stalls for it. With 5 blocks a valley operation never enters after the last
slot, because it takes its slot ahead of the sweep.

In ``sweep_end_b1`` the sweep has a single slot s, so a valley operation can also enter
after it. It enters in s-2, s-1 and s (which pushes the sweep to s+1), in s+1 to s+4
while the swept word of its own block is on its way to write-back, and, in the sweeps
that start before the last beat, after the read has stalled for the whole sweep.

In ``sweep_edges_b64`` the ``DEF_OFS`` write executes in cycles 58 to 65, so it reaches
the sweep from block 57 on, then from 58 on, and so on up to none. In the first four
resets the table read is accepted during the sweep and enters in cycle 67, the first
cycle after it, where it holds off the event offered there. In ``sweep_edges_b5`` the
write executes in cycles 3 to 6. In ``sweep_edges_b1`` it executes in cycle 3, one cycle
after the update of the only block, because the enable write holds the register port
until then, and every stream is taken in cycle 4, the first cycle after the sweep.
``sweep_def_ofs_b1`` writes ``DEF_OFS`` first, so it executes in cycles 0, 1 and 2.
The only block enters in cycle -1, so the write reaches its default word in the first
two resets and just misses it in the third, where the lookups of every page type
return the reset default of 0.

Review rows
~~~~~~~~~~~

=====  ===============================================  ==============================
row    question                                         cases
=====  ===============================================  ==============================
T1     Does a soft read with known gap counts move      ``valley_known_gaps``,
       the offset to the valley the specification       ``valley_known_gaps_gain5``,
       gives?                                           ``valley_ties``
T2     Is one lookup a cycle sustained under full       ``full_load_lookups``,
       load, and does each lookup see exactly the       ``lookup_window``,
       operations that entered in cycle a-4 or          ``erase_adjacent``,
       earlier?                                         ``table_race``
T3     Does long response back-pressure stop            ``rsp_backpressure``
       lookups without losing or reordering a
       response?
T5     Do ``ERR_HIGH`` and ``ERR_LOW`` fire and         ``err_thresholds``,
       re-arm exactly at their thresholds?              ``alarm_overflow``
=====  ===============================================  ==============================

Cover points
------------

``vy_track_cover`` counts these points at the ports in every run (``tb_track`` counts
the junk points itself), and the runner prints the sum over the cases and the points
that no case hit. Cycles are those of
the interface, and a valley operation is taken to enter five cycles after the last
beat of the last strobe of a 3- or 7-strobe page.

==============================  ===================================================
point                           hit when
==============================  ===================================================
lookup_run_of_8                 eight lookups are taken in consecutive cycles
lookup_ready_low_rsp_full       lookup ready is low under a stalled response
rsp_stall_100                   a response waits 100 cycles
event_beats_result              an event is taken while a result is offered
lookup_3_after_result           a lookup of the same field 3 cycles after a result
lookup_4_after_result           the same, 4 cycles after
lookup_3_after_event            a lookup of the same block 3 cycles after an event
lookup_4_after_event            the same, 4 cycles after
lookup_3_after_valley           a lookup of the same field 3 cycles after a valley
                                entry
lookup_4_after_valley           the same, 4 cycles after
event_result_adjacent           an event and a result of one block in adjacent cycles
event_next_to_valley            an event one cycle before or after a valley entry of
                                its block
result_next_to_valley           the same for a result of the same field
register_access_cycle_0         an AW or AR handshake in cycle -1, in which
                                ``rst_ni`` rises
sense_taken_as_ready_rises      a beat taken in the cycle its ready rises, and the
                                same for results, events and lookups
reset_in_page                   reset falls inside a strobe page
reset_with_lookups_out          reset falls with responses still owed
sweep_write_near_valley         a ``CTRL.sweep`` write taken 0 to 4 cycles before a
                                valley entry
lookup_error                    a response with error set
lookup_offset_saturated         a response offset of -128 or 127
alarm_overflow_read             ``CNT_ALARM_OVF`` reads non-zero
alarm_queue_full_read           ``ALARM_LEVEL`` reads 16
drop_count_read                 ``CNT_DROPS`` reads non-zero
irq_rise                        ``irq_o`` rises
junk_on_idle_sense              the strobe payload changes under junk while its
                                valid is low, and the same for the result, event,
                                lookup, AWADDR, WDATA and ARADDR payloads
                                (``junk_on_idle_result`` to ``junk_on_idle_araddr``)
junk_on_wstrb                   WSTRB changes under junk
junk_on_result_step             the step field of a result under valid differs from
                                the stimulus
junk_on_address_low_bits        the two low bits of AWADDR or ARADDR under valid
                                differ from the stimulus
==============================  ===================================================

Gate level
----------

``make gate-track`` runs two checks on the netlist that ``make synth SYNTH_TOP=vy_track``
leaves in ``BUILD/synth_vy_track/vy_track/netlist.v`` (``GATE_TRACK_NETLIST`` points
them at another synthesis folder). They use the cell models of the decoder's
gate-level checks, and they fail at once when the netlist or the ASAP7 models are
missing.

=====================================  ==========================  ==============================
check                                  target                      passes when
=====================================  ==========================  ==============================
reset from X in Icarus, through the    ``make gate-track-reset``   ``dv/gate/check_reset.py``
reset sweep and the first accesses                                 finds a ``PASS`` line for both
after it                                                           parts, ``track_sweep`` and
                                                                   ``track_access``
``full_load_lookups`` on the netlist,  ``make gate-track-smoke``   ``PASS full_load_lookups`` and
checked by the model                                               ``1 passed, 0 failed``
=====================================  ==========================  ==============================

The reset check is ``dv/gate/tb_gate_reset_track.v``, in plain Verilog on the flow's TT
cell models and ``syn/models/fakeregfile_128x64.v``. Every flop and macro word starts
at X. Every input but the clock and reset is X for the 16 cycles of reset, and at the
release the valids go low and the three ready inputs high. From then on every payload
is X whenever its valid is low, and WSTRB, the two low address bits and the step
field of a result are X throughout. In part ``track_sweep`` we read ``ID`` and
``STATUS`` (busy) in the first cycles, enable SWEEP_DONE and set ``CTRL.enable`` while
the sweep runs, and read and clear ``IRQ_STATUS`` after it. In part ``track_access``
two lookups (block 5 at step 1, block 2047 at step 2), a decode result, an erase
event and a 72-beat step-0 page go in, the table window reads block 2047, and the
counters are read back. These checks run late in every cycle from the first clock edge:

- every valid and ready output, ``irq_o``, ``s_axil_bresp_o`` and ``s_axil_rresp_o``
  are known, and ``lk_rsp_o`` and ``s_axil_rdata_o`` are known while their valid is
  high;
- every valid and ready output and ``irq_o`` are low in reset;
- the four streaming readies and ``irq_o`` are low in cycles 0 to 2,050 and all high
  in cycle 2,051, the first cycle after the sweep;
- AWREADY, WREADY and ARREADY are high whenever an access starts;
- every register read returns its value with OKAY (``ID`` 0x5654_0100, fields 0 and 3
  of the swept word 0x0400_0000, and ``CNT_READS``, ``CNT_RESULTS``, ``CNT_EVENTS``,
  ``CNT_LOOKUPS`` of 1, 1, 1 and 2, ``CNT_DROPS`` and ``CNT_BAD`` of 0), and every
  write gets OKAY;
- each lookup gets one response with the reset step offsets, confidence 0 and pending
  and error clear (0x0_0000_0000_0C00_F4A5 and 0x0_1810_0800_F8F0_E83C);
- ``irq_o`` is low again after SWEEP_DONE is cleared.

The smoke case runs through ``dv/track_tb/run_track.py --netlist DIR --cell-models
FILE``, which builds ``tb_track_gate`` in Verilator from ``DIR/vy_track/netlist.v``
rewritten by ``dv/gate/inline_cells.py``, the register-file model and the tracker
package, at ``-O0``. ``VY_GATE`` makes ``tb_track`` instantiate ``vy_track`` without its
``Blocks`` parameter, so a case that sets ``blocks`` fails on a netlist build. The
model checks the whole trace as it does on the RTL. ``full_load_lookups`` runs every
port back to back, with ``irq_o`` rising and the response ready going low.

On the current netlist (21,502 cells, 50 macros) the reset check passed in 56 s and
the smoke case in 36 s, of which 29 s went to the build. The 24 cases at 2,048 blocks
all pass on the netlist as well, in 55 s on two jobs. A copy of the netlist with the
reset of the RVALID flop tied off fails ``track_sweep`` with ``s_axil_rvalid_o`` X
from the first cycle of reset, and one with ``lk_rsp_valid_o`` tied to X fails both
parts.

Faults found
------------

``reset_short`` and ``reset_traffic`` first failed: when the first reset of a run
lasted one to three cycles, the assertions ``a_beat_pop_max`` and
``a_valley_per_read`` of ``vy_track_sense`` fired on the first rising edge with
``rst_ni`` high. The first checked a popcount register that has no reset and holds a
value only for a counted beat, and the second used ``$past`` across the reset into
the random state before it. Both checks now look only at reset state, and both cases
pass. No case fails on the current RTL.

Not checked
-----------

The tracking targets of the specification (distance from the error-minimizing offset,
excess bit errors, soft reads to converge) are not measured here.
``closed_loop_drift`` runs the tracking loop through the block, but only checks it
against the model, and the targets are measured on the model alone by
``make track-quality``. Its channel is TLC, so page type 3 reads an upper page of
its own cells. ``Blocks`` is run at 2,048, 64, 5 and 1 only. No case drives Z, and the
junk is two-state, so an X that an RTL path would spread is not seen. The testbench has
no internal probes, so coverage of the RTL's own states comes only from Verilator line
coverage with ``--coverage``. The aims are counted on the model's own event log, so
they show that the stimulus met the cycles of the interface as the model reads it, and
a misreading shared by the model and the RTL would still pass.
