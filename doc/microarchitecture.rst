Microarchitecture
=================

The decode core is one schedule and five fixed pipelines. ``vy_sched`` emits an
issue stream and a retire stream of edge slots. ``vy_mem``, ``vy_vnp``, ``vy_cnp`` and
``vy_synd`` act on those events at fixed offsets and never wait on a handshake during
a decode. Around the core, ``vy_ingest`` turns strobe pages into channel lists,
``vy_rrc`` keeps the 32 jobs and the read requests, and ``vy_regs`` holds the
configuration and the profile tables.

.. code-block:: none

            s_axis                                                m_axis
              |                                                     ^
         +----v-----+  channel lists  +-------+                +----+----+
         | vy_ingest|---------------->| vy_mem|<---------------| vy_synd |
         +----+-----+                 +---+---+   decisions    +----^----+
              | ready queue               | lane order              | retire,
         +----v-----+  issue/retire   +---v---+   V2C   +-------+   | syndrome
         | vy_sched |---------------->| vy_vnp|-------->| vy_cnp|   |
         +----+-----+                 +---^---+<--------+-------+   |
              |          end decision     |      C2V                |
              +-------------------------------------------------- --+
         +----------+  jobs, requests   +---------+
         |  vy_rrc  |<----------------->| vy_regs |<---- s_axil
         +----------+  rd_req / rd_rsp  +---------+

Streams
-------

Both streams carry an ``edge_t`` per cycle with a valid bit. Slot (e, g) of a layer
issued from cycle t_L has its issue event at ``t = t_L + 4e + g`` and its retire event
at ``R = t_L + 8(d - 1) - 4e + g + 21``. The fields are:

================  =============================================================
field             meaning
================  =============================================================
col, win, grp     block column, window start ``(16 grp + shift) mod 64``, group
edge_idx, deg     edge position e in the row and the row degree d
layer, coef       base row and edge coefficient
lpar              layer count of the decode mod 2 (layer 0 of iteration 1 is 0)
first_touch       the row is the column's first touch in layer order
last_touch        the row is the column's last touch in layer order
iter_first        iteration 1 of the decode
iter_last_edge    issue: slot (d-1, 3) of row m-1; retire: slot (0, 3) of row m-1
dpar              decision parity of the iteration
cpage             channel page of the decode
slot              issued-slot counter mod 192, names the V2C hold word
c2v_addr          ``4 (18 layer + e) + grp``, the lane-local C2V word
================  =============================================================

``ret_rows`` comes with every retire event whose ``last_touch`` is set. It lists every
row that holds the column with its shift and coefficient, for the syndrome.

``vy_sched_tables`` reads ``ret_rows`` from its column table, one word per profile
and column (144 words) with an 11-bit field per base row: a valid bit, the shift and
the coefficient. The table is one ``vy_ram_1r1w`` with a write mask, so a retire reads
all eight rows of a column in one access. At a commit, the engine first clears the
profile's 36 words with every field enabled, then writes each entry into its own
row's field and leaves the other rows as they are. For example, the entry of row 2
in column 17 of profile 1 enables bits 22 to 32 of word 53.

Pipeline offsets
----------------

=====================================  ============  ===========================
event                                  cycle         unit
=====================================  ============  ===========================
issue event                            t             vy_sched output register
posterior, channel, C2V read address   t + 1         vy_mem
lane-order read data, ``rd_*``          t + 4         vy_mem output
V2C list at the check node, ``v2c_*``   t + 11        vy_vnp output
retire event, C2V_new, ``c2v_o``         R             vy_sched, vy_cnp outputs
posterior and decisions, ``upd_*``      R + 5         vy_vnp output
posterior and C2V write                R + 7 = W     vy_mem
syndrome result of the iteration       R_last + 11   vy_synd
end decision, squash                   R_last + 12   vy_sched
first output beat                      R_last + 14   vy_synd
=====================================  ============  ===========================

``R_last`` is the retire event with ``iter_last_edge`` set. With these offsets the retire
constant D of the specification is 21 + 5 + 2 = 28. The check node sees slot (e, g)
at ``a = t + 11`` and must present ``C_e`` of group g at R, which is ``a + 10`` for the
last edge and ``a + 8(d - 1 - e) + 10`` in general.

Lane k of a window holds symbol ``(win + k) mod 64``. Memories are banked by
``symbol mod 16``: bank b holds symbol v of column c at word ``4c + floor(v / 16)``,
so a window reads every bank once from one of two adjacent words, and the rotator
turns bank order into lane order. C2V and V2C words are lane-local.

The memories of bank b and lane b form one ``vy_mem_bank``, and ``vy_mem`` has sixteen
of them. A bank holds the posterior RAM, both channel pages and the C2V RAM, with
the page enables and the address select of the single-port channel RAMs. It
registers the page of each read and returns that page's channel word. With the ASAP7
macros a bank has eleven of them: four register files for the posterior, one RAM per
channel page and five register files for C2V.

Besides the banks, ``vy_mem`` holds the two rotators and ``vy_mem_pipe``, which
contains the rest of its logic. ``vy_mem_pipe`` turns each issue event into the bank
words of its window and carries the edge to ``rd_edge``, delays the retire event's
C2V lists by seven cycles to the write, forms the posterior write words from the
update edge and registers the lane-local C2V words read from the banks until the
rotated posterior and channel words are ready. It also drives the enables of both
rotators and the shift of the read rotator. The write rotator takes its shift and
data straight from the ``upd_*`` ports. The coarse stage of a rotator loads in every
cycle and only its output register takes the enable, a cycle later, so the enable,
which comes late behind the squash, drives one flop and not the select of every
coarse bit.

``vy_vnp`` contains its sixteen ``vy_vnp_lane`` instances and ``vy_vnp_seq``, and no
logic of its own. The lanes do all of the arithmetic and hold the V2C vectors.
``vy_vnp_seq`` carries the edge and valid of each read seven cycles to ``v2c_*`` and
those of each retire five cycles to ``upd_*``, and drops both in a squash. Every
input the lanes share (squash, both offsets, the read and retire valids and slots,
and the selects of the channel and C2V lists) leaves the sequencer on one output
per lane, so the fan-out to the lanes is buffered inside its own layout.

Squash
------

At the end decision Y, ``vy_sched`` drops both stream valids and raises ``squash_o``
for one cycle. Every unit then discards every operation in flight that came from an
earlier stream event: nothing it carries is written, counted or forwarded. The next
decode's first stream event is at least 3 cycles later. Posterior, C2V and decision
words written by the speculative iteration before Y are never read again, because
the next decode reads channel lists at first touches and treats C2V as empty in
iteration 1.

Decode settings
---------------

``vy_sched_ctrl`` takes the iteration limit of the read's step and both ``GAMMA``
offsets in the cycle s in which a decode starts, and holds them until the next start.
The offsets reach ``vy_vnp`` as ``gamma_ch`` and ``gamma_c2v`` from these registers,
not from ``vy_regs``. The first read data of a decode arrives at s + 6 at the
earliest (issue event at s + 2), and every stream event of the decode before it
comes before that decode's end decision Y, which is at most s - 1. The last retire
event that counts is ``R_last = Y - 12``, and what the speculative iteration after it
writes is never read again (see Squash). A ``GAMMA`` write during a decode is therefore first used by
the next decode, and a C2V list is expanded with the same offset when it is added to
the posterior and when it is taken out again in the next iteration. In simulation,
``vy_vnp`` checks that every read and retire between two squashes sees the same pair
of offsets.

Check node
----------

Each lane of ``vy_cnp`` has a forward, a backward and a merge ECN of exactly four
stages, so the four groups interleave through the forward and backward
recurrences. V2C lists and forward results are kept per layer parity (``lpar``) in
lane-local buffers of 72 words. Stall rule 3 guarantees that a layer's backward and
merge work starts only after the layer before has finished its own, and that issue of
layer L+2 starts after the last merge of layer L.

The sequencer ``vy_cnp_seq`` forms the buffer write and read controls (enables and
addresses) one cycle before they are used, and every lane registers its own copy, so
that the buffer macros of a lane are driven from local flops. We predict the read of
a token start from the slot before it, which works because a layer is issued in
consecutive cycles. A squash in the cycle of a read cannot stop it, but nothing uses
the data.

The ECN merges by symbol. For output symbol s, each row i of the 6 x 6 sum grid
holds at most one sum with symbol s, at column j where ``B.sym[j] = A.sym[i] xor s``,
so the merged value is the minimum of at most six one-hot selected sums. The shared
``vy_sel6of16`` selector then picks the best six. Its two stages are the compare
matrix and the rank-and-select.

The three ECNs of a lane are ``vy_ecn`` instances, and ``vy_cnp_lane_pipe`` holds the
rest of the lane: the entry multiply, the V2C and last delay lines, the buffer
registers and macros, the stream muxes, the exit divide and the output delay line.
Only the ECN operands and results pass between them, so the lane is laid out as these
two units, and one ``vy_ecn`` layout serves all 48 ECNs of the check node.

``vy_cnp`` itself is ``vy_cnp_seq`` and the sixteen lanes, with no logic of its own.
The sequencer holds the entry slot, the forward, token, output and retire-tag
pipelines, the buffer addresses of the next cycle and the coefficient table with its
inverse. It drives each lane input on one output per lane from the same flop or
gate, so the fan-out to the lanes is buffered inside the sequencer's layout and
no flop is duplicated.

Syndrome and output
-------------------

``vy_synd`` keeps two syndrome accumulator sets and two corrected counts, indexed by
``dpar``, and three decision buffers. The parity runs on across decodes: the next
decode starts on the parity of the squashed iteration. At a last-touch write, the 16
new decisions are multiplied by the coefficient of every row in ``ret_rows``, rotated
by the difference of shifts and XORed into that row's checks. The same decisions go
to the decision buffer of their parity and are compared with the channel hard
decisions for the corrected count. The channel hard decisions are captured from the
first-touch reads of iteration 1.

The products are formed and moved to their check positions in ``vy_synd_prod``, and
``vy_synd_acc`` holds the accumulators and the zero test. Only the stage-2 registers
of ``vy_synd_prod`` pass between the two (valid, last, parity, and 512 bits each of
residues and check masks), so each module can be laid out alone.

Decisions are stored a whole column per word (64 symbols, 256 bits) in two
``vy_ram_1r1w`` RAMs of ``vy_synd_dec``. With the ASAP7 macros each of them is four
128 x 64 register files.

================  =====  ============================================  ================================
RAM               words  contents                                      read
================  =====  ============================================  ================================
``u_ch_ram``      36     channel hard decisions, column c at word c    stage 1 of every last-touch
                                                                       write, for the corrected count
``u_buf_ram``     102    three buffers of the 34 payload columns,      the output packet, once for
                         buffer b and column c at word ``34b + c``     every two payload beats
================  =====  ============================================  ================================

The RAMs have no write mask, but a column never needs one. The four groups of a slot
arrive in consecutive cycles, and their windows cover the column exactly once. A
stage register collects groups 0 to 2, and the write of group 3 takes the stage with
its own window merged in, so every symbol of the word comes from the column being
written. A squash drops the group-3 write and whatever the stage holds is overwritten
by the next column.

Three pointers name the buffers. ``par_buf_q[p]`` is written by the iterations of
parity p and ``out_buf_q`` is read by the output packet. After reset they hold 0, 1
and 2, and they always name three different buffers.

At an emitting end decision of parity p, ``par_buf_q[p]`` and ``out_buf_q`` swap. The
buffer of the final iteration becomes the output buffer without a copy, and the old
output buffer, whose packet has gone out (``obuf_free``), takes parity p. The
speculative iteration was writing the other parity's buffer, so the next decode
starts writing there and reaches the new parity p buffer in its iteration 2. For
example, with pointers (0, 1, 2) and a success at an iteration of parity 1, the
output reads buffer 1 and the next decode writes buffers 0 and 2.

A payload beat is half a column, so ``vy_synd_out`` reads a column and uses the read
data for two beats, since the data holds until the next read. The first read goes
out with the end decision at Y, through ``par_buf_q[dpar]`` because the swap only
takes effect at Y + 1, and the first beat is in the output register at Y + 2. The
next column is read in the cycle that loads the second beat of the current one, so
a beat can be loaded in every cycle while the port is ready.

Status-only beats wait in a two-entry register of ``vy_synd_out``, whose second entry
keeps ``so_ready`` a flop while a beat can still be loaded in every cycle. The head
beat is loaded when the output register is free, no decode packet is pending and no
emitting end decision is taken in the same cycle. ``vy_rrc`` hands a beat over in
E + 3 at the earliest, and later only while the register holds an older beat, so the
register holds a beat in exactly the cycles in which the Interface document calls one
queued, from E + 4 up to its load.

``obuf_free`` is the flop that gates every emitting end decision in ``vy_sched_ctrl``.
It is low while a decode packet is pending, up to and including the cycle H of its
status handshake, and in the run of status-only beats after H. ``window_q`` is set in
H + 1 and after every cycle of the run, and ``run_loads_q`` counts the beats loaded
in it. A cycle with ``window_q`` set is in the run while the register holds a beat
and fewer than 32 were loaded, which covers the at most 31 beats queued in H. An end
decision that meets a low ``obuf_free`` is held (``hold_q``) and taken in the first
cycle in which ``obuf_free`` is high, while its squash is never delayed. For example,
with one beat held in H and no other queued by H + 2, a decision held since before H
waits while the beat is loaded in H + 1 and is taken in H + 2. With the port
ready, the run ends by H + 32, long before the next decode can end, so it delays no
end decision.

A read of the address written in the same cycle would return the old word, and
neither RAM allows that. The channel column is written with group 3 of the
first-touch read and read at the column's last touch, at least 18 cycles later. The
last column of iteration I is written at ``R_last + 7`` and the output reads it at
``Y >= R_last + 12``. Writes only go to the buffers of ``par_buf_q``, so they never
meet an output read.

Input
-----

``vy_ingest`` is two modules and its selectors. ``vy_ingest_strobe`` holds the input
register, the header checks, the read state and the strobe-count memory, and it runs
the conversion of a complete read into a free channel page. ``vy_ingest_llr`` holds
the region table of the read's step and turns each count word into 16 candidate
costs per lane (stages A and B). The sixteen ``vy_sel6of16`` selectors in
``vy_ingest`` keep the best six candidates of every symbol (stages C and D). The
signals between the two modules come from registers or from a compare of them, so
each module can be laid out alone under the unit constraints.

==============  =====  ==============================================================
signal          bits   meaning
==============  =====  ==============================================================
``counts``      384    Strobe counts of 128 bits, the RAM output of a conversion read.
``half``        1      Which 64 of those bits stage A converts, from token A.
``tbl_load``    1      First conversion cycle, in which the region table is sampled.
``step``        2      Step of the read being converted.
``cost``        1,536  Costs of the 16 candidates of every lane, to the selectors.
==============  =====  ==============================================================

``vy_ingest`` puts every beat of ``s_axis`` into an input register before it looks
at it. The header checks, job events and strobe-count writes work on the register's
beat exactly as they would on a port beat, only one cycle later (T_in). TUSER and
TDATA reach nothing but that register, which keeps the header decode and the job
creation in ``vy_rrc`` and ``vy_regs`` out of the port's timing paths.

The block takes the waiting beat unless the input stalls. It stalls while it is
disabled, while the strobe-count memory is full (``mem_full_q``), in the cycle that
ends an incomplete read for a page of another read (``switch_hold``), and in the
cycle in which a loading read is discarded. ``s_axis_tready_o`` is high when the
block is enabled and the register is empty or is being taken, so it depends on the
stall of the current cycle but not on the port's own TVALID or TUSER. ``in_stall_o``
is the stall itself, whether or not a beat waits, and freezes the read timers in
``vy_rrc``. A beat left in the register when the block is disabled is taken after it
is enabled again, and reset clears it.

For example, if the last beat of a read is accepted in cycle E, the block takes it
in E + 1, ends the read there and sets ``mem_full_q``. A beat that is valid in E + 1
is still accepted and waits in the register, and TREADY then stays low until the
conversion has read the whole memory.

Jobs
----

Each job has one holder of its data at a time: ``vy_ingest`` while its read loads and
converts, ``vy_sched`` while the page waits in the ready queue, the core during
decode and ``vy_synd`` from the end decision. ``vy_rrc`` ends a job only when its
holder has released its data, and reports the status-only outcomes to ``vy_synd``.

An ``ABORT`` write reaches ``vy_rrc`` one cycle after it executes and sets the job's
mark at the next edge. The iteration-end decision in ``vy_sched_ctrl`` looks at the
marks together with the abort that arrives in its own cycle (``abort_now``), so a
mark set in the cycle of an iteration end counts there, as it does at the end
decision in ``vy_rrc``.

``vy_rrc`` is five modules. ``vy_rrc`` itself holds the job contexts, and
``vy_rrc_job`` applies the events of a cycle to one job in a fixed order, one
instance per tag. ``vy_rrc_timer`` holds the read and wait timers of every job.
``vy_rrc_queue`` holds the request and status-only queues and the two output
registers. It takes the jobs that end, the requests that are pending and outstanding
after the events of the cycle, the step of the request at the head of its FIFO, and
the context fields that go into a status-only completion. ``vy_rrc_expire`` decides
the timeout event, as described below.

Both timers restart when a job is created and when its decode ends with a retry.
They count while the job waits for its read or loads it, and both stop at their
maximum. The read timer stops in the cycles in which the input stalls or carries a
read of another job, so it measures only the time the job's own read could have
moved. A job expires when its wait timer reaches ``WAIT_LIMIT``, or after step 0
when its read timer reaches ``READ_TIMEOUT``. A limit of zero turns its check off.
``vy_rrc`` compares the timers with the limits and ends at most one expired job per
cycle, the lowest tag first. A job with an abort mark leaves the choice from the cycle
after its mark, and one marked in the cycle of its expiry is neither ended TIMEOUT nor
abandoned, because the input discards its loading read in the next cycle and the job
ends ABORTED there. The compare stays in ``vy_rrc`` because it feeds the
choice of that job and the job events of the same cycle, and synthesis restructures
that path only within one module. With the compare in ``vy_rrc_timer``, the path
from ``cfg_i`` to ``job_release_prof_o`` had about 160 ps less slack in synthesis.
A packet's end frees its tag by the registered job state rather than by the state
after this cycle's end decisions. A packet only ends a job that ended in an earlier
cycle (``a_pkt_done_end``), so the result is the same, and the release port no longer
waits for the timer compare.

The timeout and abandon outputs and the response events sit on the abort chain, which
leaves ``vy_rrc`` 20 % of the period from the wait release and the end decision of
``vy_sched`` (60 %) to ``event_o`` and ``timeout_o``. Each of these outputs depends on
one job only, the job whose timer expires or the job of the read response, so
``vy_rrc`` does not take them from the 32 job contexts. It runs ``vy_rrc_job`` once
more on that one tag, with the tag's registered context picked by the tag, and the
same is done for the request at the head of the FIFO and at the port, whose step and
current flag go to flops. Synthesis assumes that every input arrives at the clock
edge, and in flat logic it placed the late inputs behind the long paths from the
timers and the FIFO heads, about 440 ps of logic on the 470 ps path. The per-tag
instances and the copies for the response and the two requests therefore keep their
hierarchy (``keep_hierarchy`` on the instance), so that a late input passes only the
few levels of its own instance.

``vy_rrc_job`` compares no tags. ``vy_rrc`` decodes the tag of every event once, in
its flat logic, into a one-hot vector over the tags, and each per-tag instance takes
its own bit of each vector (for example ``dec_end_hit[t]`` is the end decision for tag
``t``, and ``abort_hit[t]`` includes an abort of all jobs). Synthesis does not buffer
a net that crosses into a kept instance, so when every instance compared the tags
itself, one gate drove the tag of the end decision into some 40 instances, about 156
fF. The decoders in the flat logic can be buffered like any other gate, and in the
unit synthesized alone a tag bit of the end decision has 3 to 8 loads with at most 5
fF of pins. The single-tag copies take hits that ``vy_rrc`` forms against their own
tag, because a compare of two tags puts fewer levels after a late input than a pick
from the one-hot vectors.

The response copy only gives the loading, read-done and mark bits to the abandon
port and the response events. The first two are formed before the wait release, the
decode start, the abort and the end decision are applied, and the mark depends on the
abort alone, so the other three inputs of that copy are tied off. The mark keeps the
abandon port off a loading read whose abort mark is set, which the discard ends.
Synthesis shares logic inside a kept instance, so with them connected it made a
structural path from ``dec_end_i`` to ``timeout_tag_o`` that no cycle can use.

The expiring tag comes out of the timer compare, which has a long path of its own from
``cfg_i``, so its copies stay in the flat logic and take the job's context from the
one-hot choice of the timers, ahead of the encoded tag. Their event hits are compares
against the encoded tag all the same, because a pick with the one-hot choice put the
page events, which arrive at half the period, behind the 32-way select (21 ps of slack
from ``ingest_ev_i`` to ``event_o`` after floorplan, against about 250 ps). ``vy_rrc``
works out the expiring job's timeout twice, once without a wait release or an end
decision and once with a retry of its decode. ``vy_rrc_expire``, whose hierarchy is
kept as well, compares the tags of the wait release and the end decision with the
expiring tag itself and picks one of the two. It is the one instance that still takes
those tags, because with the two compares in the flat logic synthesis placed them
behind the timer compare, and the path from ``cfg_i`` to ``event_o`` lost about 160
ps. An expiring job waits for or loads its read, so a wait release or an end decision
can touch it only if its read completes, its decode starts and the decode retries, all
in the same cycle. The ports never do that, but the logic covers it because it has to
match the job contexts in every state.

Read requests and status-only completions leave ``vy_rrc_queue`` through two FIFOs of
tags (``vy_rrc_fifo``), each as deep as there are tags. A FIFO takes any set of tags in
one cycle and queues them behind the tags it holds, lowest tag first. Each tag is held
at most once, so the FIFO has no slots. Instead every held tag keeps its distance from
the head (``position_q``). A pop lowers every distance by one, and a pushed tag starts
at the fill left after the pop plus its rank, where the rank of a tag is the number
of lower tags pushed with it. The head is the held tag at distance zero. Each tag
keeps a held bit, which the assertions use to check that no tag is pushed twice.

For example, with tags 7 and 4 held at distances 0 and 1, a cycle that pops and
pushes tags 2 and 9 leaves 4 at distance 0, 2 at 1 and 9 at 2.

We keep distances rather than slots because writing the pushed tags into slots at
``tail + rank`` needs every slot to compare the rank of every tag, 1,024 compares per
FIFO. That match took about 7,500 cells per FIFO in synthesis, against about 2,000
for the distances.

Both FIFOs are fed from a register of the tags queued in the previous cycle, which
keeps the rank logic off the job event logic. A request is queued when it can be
sent, which is checked for every tag after the job events of the cycle. Ending a
job clears the live bit of its request but leaves the tag in the FIFO. At the head,
an entry whose live bit is clear is popped without a load, and a live entry is
loaded into the request output register when that register is free or accepted.
With the request port ready, the FIFO therefore pops one entry every cycle. The
tag's next request waits until the cancelled entry has left, so that every tag has
at most one entry and the FIFO never overflows.

Each job's status-only completion is pushed in the cycle after the job ends and is
never cancelled. Reset empties both FIFOs.

For example, say tags 5 and 2 fail their decodes in consecutive cycles while tag 9
waits for the response to its previous request. The FIFO then holds 5 and 2, in
that order. When the response for tag 9 arrives, 9 joins behind them, and if tag 2
is aborted before it reaches the head, its entry is dropped there in one cycle and
the port sees 5 and then 9.

Registers
---------

``vy_regs`` is two modules. ``vy_regs_axil`` is the AXI4-Lite slave and
``vy_regs_file`` holds the configuration, interrupts, counters, profile shapes and the
profile entry table. The register map and its address decode are in ``vy_regs_pkg``.
The slave decodes an address when it accepts it and keeps the result as a
``reg_req_t`` (register, profile, row and edge). In the cycle after the last handshake
it presents the access to the file on ``wr_valid`` or ``rd_valid``. The file checks a
write and answers with its response in the same cycle, and a register read is muxed
from the request, so BRESP, RDATA and RRESP are registered in the slave.

Profile entries sit in one ``vy_ram_1r1w`` of 576 words, entry (p, r, e) at word
``18 (8p + r) + e``. The commit engine owns the read port whenever ``prof_rd_en_i`` is
high, which is up to 144 cycles in a row during a walk. A ``PROF_ENTRY`` read waits in
the slave until the port is free (``table_free``), and its data is in the R register
two cycles after it goes out. While such a read waits, the slave holds any
``PROF_ENTRY`` write, because a later write would otherwise reach the table first and
the read would return the new entry. The held write is released in the cycle the
read goes out, and the RAM returns the old word when a read and a write meet on one
address. We hold every entry write rather than compare addresses, as the case is rare
and the hold ends with the read.

Each event input is counted in its own cycle. Every counted event source signals at
most one event per cycle, and ``vy_rrc`` ends timed-out jobs one per cycle, so two
timer expiries in one cycle are counted in consecutive cycles.

Flop arrays
-----------

Storage goes through the RAM wrappers of ``rtl/common``, which build every array over
4,096 bits from ASAP7 register-file or RAM macros. The arrays of flops over 1,024 bits
that remain are listed below, per instance. No array inside ``vy_cnp_lane`` or
``vy_vnp_lane`` reaches 1,024 bits in one lane, and the decision copies, channel
decisions and output buffer of ``vy_synd`` are in RAM (see Syndrome and output).

================================  ===============  ======  ==============================================
array                             module           bits    why it is not a RAM
================================  ===============  ======  ==============================================
``c2v_data_q``                    vy_mem_pipe      6,048   C2V write delay line of 7 stages of 16 lists,
                                                           which shifts every cycle.
``acc_q``                         vy_synd_acc      4,096   Two sets of 8 x 64 syndrome checks. The zero
                                                           test reads every check each cycle, and a
                                                           squash clears a set in one cycle.
``coarse_q``, ``data_o``          vy_rotate        2,656   Stage registers of the read rotator, 16 lanes
                                                           of 166 bits each, loaded whole every cycle.
``coarse_q``, ``data_o``          vy_rotate        1,792   The same in the write rotator, 16 lanes of
                                                           112 bits each.
``cost_q``                        vy_ingest_llr    1,536   Stage register of 16 lanes of 16 costs, which
                                                           feeds the sixteen selectors in parallel.
``pos_edge_q``                    vy_sched_commit  1,440   Edge position of every row and column. The
                                                           scan reads all eight rows of a column in the
                                                           cycle after the previous write, and the array
                                                           is under the 4,096 bits at which the wrapper
                                                           would use a macro.
================================  ===============  ======  ==============================================

The timers of ``vy_rrc_timer`` (``read_timer_q`` and ``wait_timer_q``, 32 tags of 32 bits)
are exactly 1,024 bits each. Every tag's timer counts in every cycle, so they stay in
flops.
