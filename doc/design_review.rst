Design review
=============

The plan was reviewed before the RTL was written, by reading concrete cases through
it. Each finding below is fixed in the specification, and each row names the test or
run that shows it. The tests are described in the Verification document.

First review
------------

===  ============================================  ========  ============================================  ==============================
#    failing case                                  severity  fix                                           test or run
===  ============================================  ========  ============================================  ==============================
1    Two reads back to back with the core idle.    high      The input is held off from a read's last      back_to_back,
     The second read's beats overwrite strobe                beat until its conversion has read the whole  soft_steps_default
     counts that the first read's conversion has             strobe-count memory.
     not read yet.
2    Abort in the cycle of decode start or decode  high      One holder per job's data. A job ends only    jobs_abort, jobs_abort_all,
     end. The job ends and its page is freed                 when its holder has released the data, and    race_abort_finish,
     while the core still decodes it, so one job             the end decision wins over an abort in the    race_abort_request (the
     gets two packets or a reused tag gets                   same cycle.                                   exact start cycle is not
     another job's data.                                                                                   yet hit)
3    A late error response or a timer expiry       high      A read is complete at its last accepted       jobs_read, jobs_timer
     after the read is complete ends the job a               page, and the response only closes the
     second time, and output back-pressure makes             request. The timer stops at the last page
     a healthy read time out.                                and is frozen while the input is held off or
                                                             carries another read.
4    A profile is rewritten while a step-0 page    high      A table write clears the valid bit. Valid,    jobs_profile, race_profile,
     naming it arrives, so the job decodes a                 commit state and live-job counts sit          race_profile_before
     half-new table with stale derived tables.               together in vy_regs, and job creation wins
                                                             over a write in the same cycle.
5    A timed-out read stays queued at the          high      No per-request epochs. A request stays        jobs_timer
     controller and its old pages later match a              outstanding until its response, the next
     new job on the same tag once a small epoch              request on the tag waits for it, and pages
     wraps.                                                  are accepted only for a sent and expected
                                                             read.
6    A dv=2 code whose adjacent rows share 9       high      The default profile shares at most 5 columns  latency measures T_iter = 288;
     columns cannot reach 352 cycles per                     between adjacent rows, in a fixed position    model test_schedule
     iteration with D = 32.                                  order that needs no stall.
7    A job waits for a channel page freed by an    medium    Conversion starts at max(last beat, page      jobs_abort_all
     abort, and the latency formula misses that              release) and decode at max(conversion end,
     wait.                                                   previous decode end).
8    The next decode writes the decision copy and  medium    The decision parity runs on across decodes,   back_to_back
     channel decisions of the previous one while             and the corrected count is accumulated at
     its output and corrected count are still                last-touch writes together with the
     being formed.                                           syndrome.
9    The speculative iteration's backward and      medium    vy_sched squashes vy_cnp and vy_vnp at the    short_first_layer; cnp_squash
     merge work still runs when the next decode              end decision.                                 in test-cnp
     starts on a short first layer.
10   The pairwise ECN needs about 26,000 cells,    medium    The ECN merges by symbol and reuses the       make synth: 8,409 to 8,853
     so the design would be 1.6 million cells and            6-of-16 selector.                             cells per ECN, 1,560,124 in
     one CNP could not be placed alone.                                                                    all
11   One profile-table read port cannot serve      low       vy_sched keeps derived tables, including a    eight_row_column
     issue, reverse-order retire and the                     per-column row list.
     syndrome's row list in 4 cycles.
===  ============================================  ========  ============================================  ==============================

Second review
-------------

===  ============================================  ========  ============================================  ==============================
#    failing case                                  severity  fix                                           test or run
===  ============================================  ========  ============================================  ==============================
12   After a reset of the block alone, the         high      Every page, request and response carries the  jobs_reset, jobs_input
     controller still holds an old request. A new            CTRL.epoch that firmware writes after reset.
     job on the same tag requests the same step,             Pages and responses of another epoch are
     and the old pages are decoded as its data.              dropped.
13   Under full load the read timer is frozen      medium    A second limit, WAIT_LIMIT, covers the same   jobs_timer
     almost all the time, so a lost read never               interval and is never frozen.
     times out.
14   A read error after some pages of a step-2     high      An error response while the read is           jobs_read
     read leaves the read incomplete, and the                incomplete ends the job READ_ERROR. A page
     next job's step-0 page is taken as a header             that interrupts an incomplete read ends only
     change, so that job never gets a packet.                the old job and is then taken as a page of
                                                             its own.
15   An abort that meets a failed decode which     medium    The end decision wins only if it finishes     jobs_abort (abort during the
     leads to another read is ignored, and the               the job. Otherwise the abort mark stays and   decode), race_abort_request
     job goes on to further reads.                           the job ends ABORTED instead of requesting a  (abort in the end-decision
                                                             read.                                         cycle)
16   The stall rule has several minimal solutions  high      The stall algorithm is fixed step by step in  stall_example, two_rows; model
     with different iteration times, so firmware             the specification and used by the commit      test_schedule; PROF_TIMING
     and hardware could disagree.                            engine and the model. PROF_TIMING reports     checked in every case
                                                             T_iter.
===  ============================================  ========  ============================================  ==============================

Third review
------------

The job queue, the register read path and the first whole-design synthesis were
reviewed with the same method. Rows 17 to 20 changed the block.

===  ============================================  ========  ============================================  ==============================
#    failing case                                  severity  fix                                           test or run
===  ============================================  ========  ============================================  ==============================
17   Requests leave lowest tag first. With a slow  high      Requests and status-only completions leave    jobs_request_order,
     controller and low tags failing step 0 again            ``vy_rrc`` through FIFOs of tags in the       flow_order_reuse, flow cases;
     and again, a high tag waits without bound.              order they became sendable, lowest tag first  formal proof of ``vy_rrc`` at
                                                             within one cycle, with no search on the       4 tags
                                                             issue path.
18   A ``PROF_ENTRY`` read waits behind a commit   medium    Entry writes are held while an entry read     race_commit_read; formal proof
     of another profile, a write to the same                 waits, and run in the cycle the read goes     of ``vy_regs``
     entry follows, and the read returns the new             out, so the RAM returns the old word.
     value.
19   The same-cycle rules could not be aimed at,   medium    The Interface document fixes the cycle of     race_* cases, both sides of
     because the document did not say when a                 every compared event (creation, read          each boundary
     register write acts or a timer expires.                 complete, write execution, abort mark, timer
                                                             expiry).
20   The whole-design synthesis misses 425 MHz by  high      An input register in ``vy_ingest`` takes the  make synth (+197.3 ps);
     284 ps. The input stream header feeds job               beat a cycle after the port (T_in = 1 in the  latency, race_* and flow_*
     creation in ``vy_rrc`` and the profile                  latency formula, with the specification,      cases; check-node suite and
     counts in ``vy_regs`` in the same cycle, and            model and race cases moved with it). Every    the early-control assertions
     the ``vy_cnp`` buffer read address drives 32            ``vy_cnp_lane`` registers its own buffer      of ``vy_cnp``
     macros from one unbuffered net.                         controls, computed a cycle ahead.
21   The netlist of ``vy_mem`` rotates only 8 of   high      The loop indices of ``vy_rotate`` are         make gate-smoke and make
     16 lanes. ``vy_rotate`` indexed its lanes               ``int unsigned``, so the index arithmetic is  gate-soft on the netlist of
     with size casts of signed int arithmetic,               unsigned and synthesis reads it as            the fixed RTL
     which synthesis reads as negative for the               simulation does.
     patterns 8 to 15 and Verilator as bit
     patterns, so every decode on the netlist
     failed while the RTL passed.
22   ``vy_synd`` kept its decision copies and the  high      The channel decisions and three decision      top-level suite, bit-exact
     output buffer in flops and copied 8,704 bits            buffers are kept a column per word in two     with 0 latency deviation;
     in one cycle, 175,700 cells in synthesis, so            ``vy_ram_1r1w`` RAMs. An emitting end         formal proof
     ``vy_synd`` could not be laid out.                      decision hands the final iteration's buffer   ``synd/synd_out``
                                                             to the output by pointer, and the packet
                                                             reads one column for every two beats.
23   ``vy_sched_tables`` kept the per-column row   medium    One 144 x 88 ``vy_ram_1r1w`` with a per-row   top-level suite, bit-exact;
     lists in eight flop banks of 144 x 11 bits,             write mask (the wrapper's new ``WriteMask``   Yosys estimate of
     each under the wrapper's 4,096-bit macro                option). A commit clears a profile's words    ``vy_sched_tables``
     threshold, 72,000 cells in synthesis.                   with every field enabled, and each entry
                                                             writes only its row's field.
24   The ``vy_rotate`` fault of row 21 could       high      Every loop index of the RTL is ``int          lint; top-level suite; Yosys
     recur wherever signed ``int`` arithmetic is             unsigned``, loops that counted down count     equivalence of the changed
     cast to a width and used as an index, a                 up with the same first hit, and genvars are   modules against the release;
     shift or a comparison operand.                          cast to unsigned before a size cast.          gate-level smoke and soft
                                                                                                           cases
25   The offsets of ``GAMMA`` were read live by    medium    ``vy_sched_ctrl`` takes both offsets at the   race_cfg_gamma; assertion
     ``vy_vnp``, so a write during a decode mixed            decode start with the iteration limit, and    a_gamma_steady of vy_vnp
     two offsets in one layer and expanded a                 ``vy_vnp`` reads them from there. The
     check-to-variable list with one offset when             Interface document gives the cycle in which
     it was added and another when it was                    each setting is taken.
     subtracted.
26   The request and completion FIFOs of           medium    Each held tag keeps its distance from the     formal proof rrc/vy_rrc;
     ``vy_rrc`` matched the rank of every tag                head, lowered by each pop and set on a push,  job-flow, race and flow cases;
     against every slot, 15,000 cells, and their             which gives the same order in about 4,000     equivalence with the old FIFO
     cells filled the placement bins with the                cells for both FIFOs.                         at 4 tags
     most pins, where the router failed on M2 pin
     access.
27   A status-only beat of a BAD_PROFILE job       high      Status-only beats queued after a decode       status_only_backpressure;
     waits behind thirteen decode packets when               packet go out before the next one: no         formal proofs
     ``m_axis_tready_i`` is high with probability            emitting end decision is taken in their run   ``synd/synd_out`` and
     0.04, because an end decision held for the              from the cycle after the packet's status      ``synd/held_end``; assertions
     output buffer is taken before it every time.            handshake, which ends after 32 loads at       a_status_only_first and
                                                             most. ``vy_synd_out`` keeps ``obuf_free``     a_held_end_taken of vy_nbldpc
                                                             low in that run.
28   In the first form of the fix of row 27 the    high      The run covers only as many loads as there    model tests of the run; proof
     run lasted while any status-only beat was               can be beats queued at the handshake: it      a_run_loads of
     queued. One-beat step-0 pages arriving one a            stops after 32 loads, so a decode packet      ``synd/synd_out``;
     cycle end INPUT_ERROR at once and keep a                waits for at most 32 status-only beats and    status_only_backpressure;
     beat queued in every cycle, so a decode's               with ready held high the run ends by H + 32,  status_only_run_limit and
     end decision waited without bound, even with            well before the next end decision (H + 113).  status_only_run_limit_short
     ready held high.
===  ============================================  ========  ============================================  ==============================

Sign-off changes
----------------

These changes to the way the decoder is laid out and timed came from its layouts and
their review rather than from a reading of the plan. They change no port, cycle or
result of the design.

===  ============================================  ========  ============================================  ==============================
#    failing case                                  severity  fix                                           test or run
===  ============================================  ========  ============================================  ==============================
S1   A unit laid out alone times its ports         medium    The ports of a unit are timed against a       make pnr of the units of
     against the ideal clock, while its flops and            virtual clock whose source latency stands     PNR_UNITS
     macros see a tree 200 to 250 ps late. Every             for the tree, 155 ps, between its insertion
     port that reaches a flop or macro pin                   at WC and at BC. The whole blocks keep the
     directly needs a chain of hold buffers                  real clock. With the WC figure alone (225
     (18,316 in vy_mem_pipe) that the design                 ps) an output of vy_mem_bank launched on the
     would never build, and at the flow's buffer             faster BC tree missed hold by 14.3 ps. The
     limit hold still fails at CTS.                          routed BC tree reaches the output flops of
                                                             vy_cnp_lane_pipe and vy_ingest_strobe about
                                                             25 ps earlier than the estimate the repair
                                                             works on, so those two repair to a margin of
                                                             40 ps. With the minimum input delay of 0 of
                                                             row S3 the macro pins of vy_mem_bank need
                                                             1,084 hold buffers, so the units of vy_mem
                                                             let the repair insert more than its stock
                                                             limit.
S2   vy_cnp_lane (46,636 cells) needs more than    medium    The lane's own logic is the module            make test-cnp, make
     14.9 GB in detailed routing, and four runs              vy_cnp_lane_pipe and its three ECNs are       gate-reset-cnp, make pnr
     of it never finished.                                   vy_ecn, so the lane is laid out as one ECN    PNR_UNITS="vy_ecn
                                                             (14,567 cells, covering all 48) and one       vy_cnp_lane_pipe"
                                                             pipe (2,952 cells and 4 macros). The lane's
                                                             ports and latency are unchanged.
S3   Two units that pass alone join into a path    high      The two sides of every net between units add  make budget-check; make pnr
     of up to 1.6 periods, because each kept only            up to the period, split along the longest     of the units of PNR_UNITS;
     20 % of the period at its ports, and the 5 %            chain of combinational paths through units,   make synth
     minimum input delay left 118 ps between                 with minimum delays of 0 on both sides.
     units whose hold nobody checked. make synth             rst_ni is timed at every flop of a layout
     timed those paths before placement at one               with 50 %. make synth times hold at the fast
     corner and passed at any slack.                         corner and fails on negative slack.
S4   The own logic of vy_cnp and vy_vnp, whose     medium    It is vy_cnp_seq and vy_vnp_seq, each laid    make pnr PNR_UNITS="vy_cnp_seq
     nets reach all 16 lanes, was synthesized but            out alone and driving every lane input on     vy_vnp_seq"; make test-cnp;
     never placed or timed with parasitics.                  one output per lane. The AND of the end       top-level suite
                                                             decision's valid and emit bits moved from
                                                             the vy_synd shell into vy_synd_dec, so no
                                                             cell is outside a layout unit.
S5   The chains of the port budgets were traced    high      make budget-check traces every path between   make budget-check; make pnr
     by hand, and end_valid_i of vy_synd_dec,                two ports of a unit from the RTL, joins them  PNR_UNITS=vy_synd_dec
     added when the AND of the end decision moved            along the top's nets and fails on a net
     into it, kept the default 50 % against the              whose budgets do not add up. end_valid_i now
     40 % of dec_end_valid_o, a path of 1.1                  arrives at 60 % with the rest of the end
     periods that both layouts passed.                       decision, and vy_synd_dec was laid out
                                                             again.
S6   vy_track at 30 % utilization with macro       medium    The tracker is laid out at 40 % with halos    make pnr PNR_UNITS=vy_track
     halos of 4 um had a die 245 um across and               of 3 um. Its global wiring is 580 mm and the
     980 mm of global wiring, and its detailed               layout peaks at 18.4 GiB.
     routing ran out of 24 GiB in its first pass.
S7   The layout check passed a layout timed with   high      syn/pnr_sta.tcl reports the clocks, the       the check on the layouts of
     another clock period, an extra clock, a port            delays of every port, the check_setup lists   vy_synd_out and vy_cnp_lane_pipe
     without a minimum or maximum delay, or                  and the nets without parasitics, and          and on broken copies of their
     placement estimates instead of the routed               syn/check_pnr.py fails on any of them.        SDC and SPEF
     parasitics.
===  ============================================  ========  ============================================  ==============================

Tracker review
--------------

The plan of the read-reference tracker ``vy_track`` was reviewed the same way before
its RTL was written. The cases named here are in ``dv/tests/cases/track`` and are
described in the Tracker verification document.

===  ============================================  ========  ============================================  ==============================
#    failing case                                  severity  fix                                           test or run
===  ============================================  ========  ============================================  ==============================
T1   A step-2 read decodes, and the record needs   high      The valley comes from the strobe pages        valley_known_gaps,
     seven per-strobe error counts, but the                  alone: the cells between adjacent strobes     valley_known_gaps_gain5,
     decoder outputs only the payload and one                are the popcount of their XOR, and the        valley_ties; make
     corrected count, so the offset never moves.             emptiest gap is the valley. The decode        track-quality
                                                             result gives the error level.
T2   Records every cycle and lookups every cycle   high      Lookups read their own copy of the lookup     full_load_lookups,
     share one read port by round robin, so                  fields, update sources take fixed slots, and  lookup_window,
     neither throughput nor what a lookup sees               the lookup-sees rule is stated in port        erase_adjacent
     can be predicted.                                       cycles.
T3   Lookup latency 8, one lookup a cycle and      high      A response FIFO of 8 entries (L + 4), with    rsp_backpressure; formal
     response ready low: a two-entry skid buffer             request ready from a credit count.            proof ``track_lookup``
     fills and lookups are lost.
T4   States that drift more at higher levels       medium    The target is the offset that minimizes the   make track-quality
     drive one offset per page to the mean of its            page's bit errors, swept in the model, with
     valleys, so "within a distance of the true              the tolerance and the excess errors stated
     valley" has no target.                                  in the Tracker specification.
T5   An integer error level with ALPHA = 4 stops   medium    The level keeps 4 fraction bits with steps    err_thresholds,
     at 99 under steady counts of 114 against a              rounded away from zero, and the alarm         alarm_overflow
     threshold of 100, and a re-armed alarm with             re-arms only below ERR_LOW.
     the old level left high fires again and
     again.
T6   Every gap of a wide, empty valley ties, the   medium    The winning gap widens to the run of          valley_ties; make
     tie rule picks gap 2 whose midpoint is 4                adjacent gaps that share its count, and the   track-quality at 22 dB
     units below the centre, and the offset                  valley is the midpoint of that run.
     creeps down by 2 units a read. Found by the
     model's first quality run.
===  ============================================  ========  ============================================  ==============================

Tracker estimator review
------------------------

The fitted valley and the cold-start gain were reviewed the same way before their RTL
was written, with the requirements, the Tracker specification and the Tracker
interface.

===  ============================================  ========  ============================================  ==============================
#    failing case                                  severity  fix                                           test or run
===  ============================================  ========  ============================================  ==============================
E1   A field at offset -112 reads its step-2       medium    The Tracker interface states where the        none, listed in the known
     strobes saturated to -128, -128, -120 and so            saturation makes strobes equal and that       issues
     on. Two strobes are equal, so every soft                firmware must keep the limits, the default
     read of the field is dropped and its offset             and table writes inside that range. The
     never moves again.                                      lookup itself is unchanged.
E2   The shortest chain from the last beat to      medium    The operation still enters at b+5 with its    every tracker case, with the
     the fitted valley takes six cycles, but the             block and page type, and the fitted valley    assertion a_fit_before_update
     valley operation enters at b+5, four cycles             joins it in its update cycle b+8 on a port
     later.                                                  of its own. The divide takes three quotient
                                                             bits a cycle.
E3   With ``GAIN`` 15 a steady valley 4 units      low       The specification states the swing of each    none, a statement of the
     away is never reached: the offset swings                ``GAIN`` from 12 to 15.                       specification
     between +4 and -4 around it.
E4   The saturated quotient 256 does not fit the   low       u is 9 bits before the clamp, and the         the clamp tests of the fit in
     8 bits given for u, so a read with counts               example gives the quotient as 256 before      the tracker model
     100 to 151 would give v = 0 instead of -24.             the clamp.
E5   "A ``GAIN`` of 0 holds the offset" is false   low       The specification says that the limits        none, a statement of the
     for a field outside new limits, which the               still clamp at ``GAIN`` 0 and raise LIMIT.    specification
     clamp still moves.
===  ============================================  ========  ============================================  ==============================
