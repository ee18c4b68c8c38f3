Interface
=========

``vy_nbldpc`` has one clock, one active-low asynchronous reset and five ports: the
strobe-page input stream, the decoded output stream, the read request and response
ports to the channel controller, and an AXI4-Lite register slave. This document
gives everything that is visible at those ports. The arithmetic and the schedule are
in the Decoder specification.

Ports
-----

=====================  ====  ======  ==============================================
signal                 dir   width   meaning
=====================  ====  ======  ==============================================
``clk_i``              in    1       the only clock, 425 MHz
``rst_ni``             in    1       asynchronous reset, active low
``s_axis_tvalid_i``    in    1       input beat valid
``s_axis_tready_o``    out   1       input beat accepted
``s_axis_tdata_i``     in    128     128 codeword bits of one strobe page
``s_axis_tlast_i``     in    1       last beat of a page
``s_axis_tuser_i``     in    18      page header, constant over a page
``m_axis_tvalid_o``    out   1       output beat valid
``m_axis_tready_i``    in    1       output beat accepted
``m_axis_tdata_o``     out   128     payload or status word
``m_axis_tlast_o``     out   1       last beat of a packet (the status beat)
``m_axis_tuser_o``     out   1       set on the status beat
``rd_req_valid_o``     out   1       read request valid
``rd_req_ready_i``     in    1       read request accepted
``rd_req_o``           out   67      read request
``rd_rsp_valid_i``     in    1       read response valid
``rd_rsp_ready_o``     out   1       read response accepted
``rd_rsp_i``           in    10      read response
``s_axil_*``           --    --      AXI4-Lite slave, 16-bit address, 32-bit data
``irq_o``              out   1       level interrupt
=====================  ====  ======  ==============================================

All streams follow the valid/ready rules of AXI4-Stream: a transfer happens in a
cycle where valid and ready are both high, and a valid output keeps its value until
it is accepted. The AXI4-Lite slave has the AW, W, B, AR and R channels without
PROT. WSTRB is ignored and every write updates the whole register.

Strobe pages
------------

A page carries one sense strobe of a whole codeword: 9,216 bits in 72 beats, with
TLAST on beat 72. Beat n (0 to 71) carries codeword bits 128n to 128n+127, with bit
128n+k in TDATA bit k. TUSER is the page header:

=======  ===========  ===========================================================
bits     field        meaning
=======  ===========  ===========================================================
4:0      tag          job tag, 0 to 31
6:5      step         read step, 0 to 2
9:7      strobe       strobe index within the read, 0 to 6
11:10    profile      profile slot, used on step-0 pages
13:12    last_step    last step the job may use, used on step-0 pages
17:14    epoch        must equal ``CTRL.epoch``
=======  ===========  ===========================================================

A read is one page at step 0, three at step 1 and seven at step 2, sent back to back
in strobe order 0, 1, ... A bit's region index is the number of the read's strobes
in which it is 1.

A step-0 page whose tag has no live job creates the job, from its first beat, with
the page's profile and last step. Pages of step 1 and 2 are accepted only for a job
whose read of that step has been requested and not yet received. A read counts as
requested from the cycle after its request's handshake on ``rd_req``, so a page whose
first beat the block takes in that handshake cycle or earlier is dropped. A page whose
epoch differs from ``CTRL.epoch`` in the cycle in which the block takes its first beat
is dropped and counted. Dropped pages are drained, that is, every beat is accepted and
discarded.

Every accepted beat goes into an input register, and the block takes it from there
in the next cycle at the earliest. Everything this document says of a beat (job
creation, drops, errors, the end of a read) happens in the cycle in which the block
takes it, one cycle after the port accepted it when the input does not stall.

The input stalls, and leaves its beat in the input register, in the cycles below.
They are stalls whether or not a beat waits, which matters for the read timers.

- Every cycle in which the block is disabled (``CTRL.enable`` low).
- From the cycle after a read is complete up to and including the cycle in which its
  conversion has read the whole strobe-count memory, which is C + 143 for the
  conversion start C of the Decoder specification (Conversion timing). This covers the
  cycles in which the read waits for a free channel page. When the read is discarded
  before that (see Abort), the stall ends with the cycle of the discard.
- The cycle in which a loading read is discarded, and the cycle before it when a
  complete read is discarded first (see Abort).
- The first cycle in which the first beat of a page of another read waits in the input
  register while a read is incomplete and the block is enabled. The incomplete read's
  job ends INPUT_ERROR in that cycle, and the block takes the beat in the next cycle.

``s_axis_tready_o`` is high while the block is enabled and the input register is
empty or its beat is taken in the same cycle. So the port accepts one more beat after
a stall has begun, and then holds ``s_axis_tready_o`` low until the stall ends. In
reset, and while the block is disabled, ``s_axis_tready_o`` is low.

``CTRL.enable`` reaches the input in the cycle in which the register takes the
written value, which is the cycle in which the write's BVALID is raised (see
Configuration writes). From the cycle D in which a cleared enable arrives,
``s_axis_tready_o`` is low and the block takes no beat from the input register. A beat
that the port accepted in D - 1 or earlier and that the block has not taken by D waits
in the input register. From the cycle N in which a set enable arrives, the rule above
holds again: a waiting beat is taken in N unless another stall holds, and
``s_axis_tready_o`` is high in N when the input register is empty or its beat is taken
in N. Only the input stops while the block is disabled. Conversions, decodes,
requests, responses and packets go on.

Output packets
--------------

Every job produces exactly one packet. A job that ends after a decode (success, or
failure at its last allowed step) gets 2K payload beats, followed by the status beat.
Every other job gets the status beat alone. K is 36 minus the number of rows of the
job's profile (64 beats for the default profile). Payload beat n carries decided
symbols 32n to 32n+31, with symbol 32n+k in TDATA bits 4k+3 to 4k. The status beat
has TUSER and TLAST set:

=======  ==============  ========================================================
bits     field           meaning
=======  ==============  ========================================================
4:0      tag             job tag
10:8     outcome         0 SUCCESS, 1 FAIL, 2 ABORTED, 3 TIMEOUT, 4 READ_ERROR,
                         5 INPUT_ERROR, 6 BAD_PROFILE
13:12    step            the job's step when it ends, see below
21:16    iterations      iterations of the final decode, 0 without payload
43:32    corrected       symbols of the final decision that differ from the channel
                         hard decision, 0 without payload
49:48    profile         the job's profile
others   --              zero
=======  ==============  ========================================================

A job is at step 0 from its creation, and its step goes up by one in the cycle after
the end decision of each decode that fails below its last allowed step. The status
beat reports the step of the cycle in which the job ends. A job that ends while it
waits for a read therefore reports the step of that read, even when the request was
cancelled or never queued (see Request order and Request timing). For example, when a
step-0 decode fails below the job's last allowed step, an abort mark set at its end
decision ends the job ABORTED at step 0, and one set in the cycle after ends it
ABORTED at step 1.

Packets are never interleaved. The tag of a job is free again once its status beat
has been accepted.

Status-only packets
~~~~~~~~~~~~~~~~~~~

Every beat on ``m_axis`` is loaded into the output register in one cycle and
presented from the next. A decode packet is pending from its end decision Y (after
any wait for the output buffer, Decoder specification) up to and including the cycle
in which its status beat is accepted, and its first payload beat leaves in Y + 2.

Status-only packets leave in the order in which their jobs ended. Jobs that end in
the same cycle, for example all jobs waiting for a read when every job is aborted,
go in order of tag, lowest first. The status beat of a job that ends in cycle E is
loaded in the first cycle L that meets all of these conditions, and it is presented
from L + 1:

- L is E + 4 or later.
- The status-only packet before it in that order was loaded before L.
- The output register is free in L, that is, ``m_axis_tvalid_o`` is low or the beat
  it presents is accepted in L.
- No decode packet is pending in L.

With ``m_axis_tready_i`` held high and no decode packet pending, a status-only beat
is therefore presented in E + 5, and the beats of jobs that end in the same cycle
follow in consecutive cycles. A status-only beat that waits behind another
status-only beat is presented in the cycle after that beat's handshake.

Let H be the cycle in which the status beat of a decode packet is accepted. The
output buffer is free from H + 1, so two decode packets are never pending in the same
cycle. The status-only beats that are queued in H then go out ahead of the next decode
packet. A status-only beat is queued from E + 4 up to and including the cycle in which
it is loaded, and the queued beats are loaded in order under the conditions above,
the first in H + 1. The run after H is the longest series of cycles from H + 1 on in
each of which a status-only beat is queued and fewer than 32 were loaded in the
earlier cycles of the series. No end decision that produces a decode packet is taken
in the run. Such an end decision waits for the output buffer (Decoder specification)
and is taken in the first cycle after the run. At most 31 beats are queued in H, one
for each live job, so the run covers all of them. For
example, with one status-only beat queued in H and no other queued by H + 2, a
decision held since before H is taken in H + 2, and with none queued in H + 1 it is
taken in H + 1. A beat whose job ended in H - 3 is first queued in H + 1, so it
starts a run there although none was queued in H.

Outside such a run, a decode packet whose end decision falls in a cycle in which a
status-only beat could otherwise be loaded goes first. A status-only beat loaded
before Y goes ahead of the decode packet. It is presented in Y at the latest, and when
it is accepted by Y + 1 the first payload beat still leaves in Y + 2.

A status-only beat therefore waits behind at most one decode packet, and a decode
packet's end decision waits for at most 32 status-only beats, whatever the
back-pressure. With ready held high these rules change no end decision, so a
status-only packet never delays a decode packet. The run then loads one beat a cycle
and ends by H + 32, while a decode lasts at least 182 cycles (every column is in some
row, so T_iter is at least 144, and T_tail is at least 38) and a decode packet at most
70, so the next end decision falls in H + 113 or later.

The cycle E in which a job ends is tied to a port event as follows:

===========================  ========================================================
outcome                      E
===========================  ========================================================
ABORTED, job waiting for     the cycle in which the mark is set, which is the cycle in
a read                       which BVALID of the ``ABORT`` write is raised
ABORTED, job whose read      the cycle in which its data is discarded (see Abort),
loads or converts, or whose  normally the cycle after the mark is set
page waits for the core
ABORTED, job in decode       the iteration end Y_i at which the decode stops
TIMEOUT                      the cycle of the timer expiry (Event cycles)
READ_ERROR                   the cycle of the error response's handshake on ``rd_rsp``
INPUT_ERROR                  the cycle in which the block takes the beat that shows
                             the error, or, for a page that starts while another read
                             is incomplete, the first cycle in which that page's first
                             beat waits in the input register
BAD_PROFILE                  the job creation, in which the block takes the page's
                             first beat
===========================  ========================================================

For example, firmware aborts every job while tags 3 and 9 wait for their reads, and
the output is idle with ready held high. The ``ABORT`` write is accepted in cycle 100
and raises BVALID in 102, where both jobs end. The status beat of tag 3 is loaded in
106 and presented in 107, and that of tag 9 is presented in 108. If a decode packet
is pending from 104 instead and its status beat is accepted in 240, the beat of tag 3
is loaded in 241 and presented in 242, and that of tag 9 is presented in 243. If
another decode end decision waited for the output buffer, it is taken in 243, the
cycle after the beat of tag 9 is loaded, and its first payload beat leaves in 245.

Read requests and responses
---------------------------

When a decode fails below the job's last allowed step, a request for the next step
is queued. A request carries the tag, the step, the epoch and that step's abstract
strobe offset indices from ``OFS_STEP1`` or ``OFS_STEP2``:

=======  ===========  ======================================================
bits     field        meaning
=======  ===========  ======================================================
4:0      tag          job tag
6:5      step         requested step, 1 or 2
10:7     epoch        ``CTRL.epoch`` in the cycle before the request is first
                      presented
66:11    offset       strobe offset k in bits 11+8k to 18+8k, unused ones zero
=======  ===========  ======================================================

The controller answers each request with the pages of the read on the input stream
and then one response:

=======  ===========  ======================================================
bits     field        meaning
=======  ===========  ======================================================
4:0      tag          job tag
5        error        1 for a read error
9:6      epoch        epoch of the request
=======  ===========  ======================================================

A read is complete when the block takes the last beat of its last page from the
input register (see "Event cycles"), and the response only closes the request. An
error response in the cycle in which the read completes counts as one after the
read is complete. A request stays outstanding until its response arrives, even when its job
has ended, and the next request for the same tag is held back until then. Responses
for a tag with no outstanding request, or with an epoch other than that of the
tag's outstanding request, are dropped and counted. A request is outstanding from the
cycle after its handshake on ``rd_req``, so a response in the handshake cycle itself is
dropped. ``rd_rsp_ready_o`` is high whenever the block is out of reset.

Epoch change without a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request keeps the epoch it was presented with, and the block never compares that
epoch with ``CTRL.epoch`` again. Only a response carrying the request's own epoch closes
it, even after firmware has written a new ``CTRL.epoch``. A response with the new epoch
is dropped and counted in ``CNT_RSP_DROP``, and the request stays outstanding. Pages
are checked against ``CTRL.epoch`` alone, whatever epoch the request carried. The
pages of the old epoch that answer the request are therefore dropped and counted,
and the job keeps waiting for its read. Pages of the new epoch are taken as that read.

For example, tag 5 has a step-1 request of epoch 6 outstanding when firmware writes
epoch 7. Step-1 pages with epoch 6 are dropped, and the job ends when its timer
expires unless pages with epoch 7 arrive first and complete the read. Either way, a
response with epoch 6 closes the request and lets the next request of tag 5 be
queued, while a response with epoch 7 is dropped.

Request order
~~~~~~~~~~~~~

Requests are presented in the order in which they were queued, oldest first. A
request is queued in the first cycle in which it can be sent: its decode has
failed, no earlier request of its tag is outstanding or still presented, and no
cancelled request of its tag is still in the queue. A request that waits for the
response to its tag's previous request is therefore not queued yet, and it holds
back no other tag. Requests queued in the same cycle are presented lowest tag first.
The queue holds at most one request per tag.

When a job ends while its request is queued (abort, timeout or any other end), the
request is cancelled and never presented. It keeps its place until it reaches the
head of the queue, where it is dropped in one cycle, and only then can a new job on
the same tag queue a request. A request that is already presented is not withdrawn,
and neither is one whose job ends in the cycle before it is presented. Such a
request is sent, stays outstanding until its response, and the pages of its read
are dropped and counted. Reset clears the queue.

Request timing
~~~~~~~~~~~~~~

The cycle Q in which a request is queued is the latest of three cycles: the end
decision of the failed decode, the handshake of the response that closes the tag's
previous request, and the cycle in which a cancelled request of the tag leaves the
queue. A request whose job ends in Q, for example by an abort mark set in the cycle
of the closing response, is not queued. The request enters the queue in Q + 2, behind
every request queued before Q and behind the lower tags queued in Q. It reaches the
head in Q + 2, or in the cycle after the request ahead of it leaves the queue if that
is later.

A request at the head leaves the queue in one of two ways. In any cycle at the head
in which its job has already ended (in an earlier cycle), it is dropped and leaves in
that cycle without being presented. Otherwise it leaves in the first cycle L at the
head in which ``rd_req_valid_o`` is low or the presented request is accepted
(``rd_req_ready_i`` high), and it is presented from L + 1. A request waiting at the
head is dropped in the cycle after its job ends, whether or not the port is ready.

With ``rd_req_ready_i`` held high every request spends exactly one cycle at the head,
whether it is presented or dropped. A request is then presented in Q + 3, or two
cycles after the request ahead of it leaves the queue if that is later. The latest is
Q + 34, with the 31 other tags ahead of it.

For example, tags 6, 8 and 10 fail their decodes in cycle 410 with an empty queue
and ready held high, and the job of tag 8 is aborted and ends in 412. Tag 6 is at
the head in 412 and presented in 413. Tag 8 reaches the head in 413, is dropped
there, and tag 10 reaches the head in 414 and is presented in 415. Had ready been
low from 410 until 430, tag 6 would be presented in 413 and accepted in 430, tag 8
dropped in 413, and tag 10 would wait at the head from 414, leave in 430 and be
presented in 431.

Job outcomes
------------

==================================================  =============================
case                                                outcome
==================================================  =============================
decode with a zero syndrome                         SUCCESS with payload
decode fails at the job's last allowed step          FAIL with payload
step-0 page naming a profile that is not valid       BAD_PROFILE, page drained
step-0 page for a tag that is live                   page drained, counted in
                                                     ``CNT_PROTO_ERR`` and not in
                                                     ``CNT_PAGE_DROP``, interrupt
                                                     PROTO_ERR, live job unaffected
page of other than 72 beats, a strobe out of        INPUT_ERROR, read abandoned,
order, or a header change inside a page              page drained
page that starts while another read is               the old job ends INPUT_ERROR
incomplete, with another tag or step                 and the new page is taken as
                                                     a page of its own
error response while the read is incomplete          READ_ERROR, partial read
                                                     abandoned
error response after the read is complete           counted, the job goes on
read timer expires                                  TIMEOUT, partial read
                                                     abandoned
abort of a job                                      ABORTED, see below
==================================================  =============================

A page that starts while another read is still incomplete ends that read's job with
INPUT_ERROR, and is then treated as the first page of a read of its own. A wrong
page length ends the job at the TLAST that shows it.

Abort. Writing ``ABORT`` marks the job of the given tag, or every job. The mark
reaches each such job that is live in the cycle in which the mark is set, including a
job created in that cycle. A job that ends in its creation cycle (BAD_PROFILE or
INPUT_ERROR), or that has ended before the mark and waits for its status beat to be
accepted, keeps its outcome and its packet. A job that waits for a read ends at once.
A job whose read is loading or converting, or whose page waits for the core, ends once
its data is discarded, which happens in the cycle after the mark is set. A channel
page that such a job holds is free again in that cycle, so a read that waits for a
page can start its conversion there. The input discards one read a cycle, the complete
one first. A read is complete from the cycle after its last page is taken until its
lists are ready in R, whether it waits for a channel page or converts. So when an
abort of every job reaches a complete and a loading read, the loading one is discarded
a cycle later. A read is loading from the cycle in which the block takes the first
beat of its first page, unless that beat shows an input error, so a job whose first
page starts with a strobe out of order still waits for its read in that cycle. A job
marked while its read loads ends ABORTED at the discard even when an error response
of the job falls in the mark cycle or in a later cycle up to the discard, or its timer
expires in the mark cycle, the last cycle in which it can (Event cycles). An input
error of the read in the mark cycle drops the read in that cycle, which is then its
discard, so the job ends ABORTED there. Such an error response closes the request and
is counted in neither ``CNT_RSP_LATE`` nor ``CNT_RSP_DROP``, such an expiry is not
counted in ``CNT_TIMEOUT``, and the rest of the page is drained without a count. For
example, with the mark set in cycle 500 while a step-1 read loads, an error response
in 500 or 501 ends the job ABORTED in 501, one in 499 ends it READ_ERROR in 499, and a
short page whose TLAST is taken in 500 ends it ABORTED in 500. A page that waits for
the core is never discarded in the cycle of an end decision, so a discard that falls
on one moves to the next cycle. Only one page
can wait for the core, because a running decode holds the other channel page until the
cycle after its end decision. A job whose decode starts in the cycle of the mark or
earlier is in decode, and it stops at the next iteration end. The decode's end
decision wins over an abort in the same cycle or later only if it finishes the job
(success, or failure at the last allowed step). A failed decode that would request
another read keeps the abort mark and ends ABORTED instead of queuing the request.

Timers. ``READ_TIMEOUT`` limits each read of step 1 or 2 from the end decision of the
failed decode that requests it until its last page is taken. A request queued later
than that end decision (Q in Request timing), because it waits for the response to its
tag's previous request or for a cancelled request to leave the queue, does not move
the start. This timer is frozen in every cycle in which the input stalls (see Strobe
pages) and in every cycle in which the input loads a page of another job.
``WAIT_LIMIT`` limits the same interval, and for step 0 the interval from job creation
to the last page, and it is never frozen. Either expiry ends the job TIMEOUT. A
response arriving in the cycle of the expiry wins, and so does a read that completes
in that cycle or an abort mark (see Simultaneous requests). A value of 0 disables a
timer.

A page is loaded when the block writes it into the strobe-count memory as a page of a
read. It freezes the read timers of the other jobs from the cycle after the block
takes its first beat up to and including the cycle in which the load ends: the cycle
in which the block takes the page's TLAST beat or a beat with a changed header, or
the cycle in which the read is abandoned or discarded. The cycle in which the block
takes the first beat is frozen as well when the page is the first page of its read
(strobe 0), but not for a later page of the same read. Gaps between the beats of a
loaded page are frozen, and the cycles between two pages of a read are not. A page
that is drained freezes nothing: a dropped page, a step-0 page with a live tag, the
page of a job that ends in its creation cycle, a page whose first beat is an error,
and the rest of a page after its read is abandoned.

For example, a step-1 read of tag 2 is loaded with its three pages back to back in
cycles f to f + 215 while tag 7 waits for its read. The timer of tag 7 is frozen in
cycles f to f + 71, counts in f + 72 and f + 144, and is frozen in f + 73 to f + 143
and f + 145 to f + 215.

Pages of an ended job. A page belongs to its read when the block takes its first beat
no later than the cycle in which the job ends (for an abort, the cycle in which the
mark is set). If the job ends while such a page is in flight, the rest of the page is
drained and the page is not counted as dropped. Every page of the read whose first
beat is taken later is dropped and counted in ``CNT_PAGE_DROP``.

Reset
-----

``rst_ni`` is asserted asynchronously and released in step with ``clk_i``, from the
integrator's reset synchronizer. While ``rst_ni`` is low, every ready and valid output
is low. Reset clears all jobs, all outstanding requests, counters, interrupt state,
the profile valid bits and the register file to the reset values below. The RAM
contents, including the profile tables, are not cleared and nothing relies on them.

A reset ends a packet on ``m_axis`` without its TLAST and drops an AXI4-Lite access in
progress without its response, so the output sink and the register interconnect are
reset with the block. The channel controller is not reset with the block, and
firmware therefore writes a new ``CTRL.epoch`` after each reset and before it sets
``CTRL.enable``, and pages or responses of the old epoch are dropped. Every port
accepts a transfer in the first cycle after reset ends, subject to the rules above
(the input stream only once ``CTRL.enable`` is set).

Registers
---------

Every register is 32 bits at a word address. The two lowest address bits are
ignored. Reads of unmapped addresses return 0 with DECERR, and writes to them are
ignored with DECERR. Writes to read-only registers and reads of write-only registers
get OKAY. Such a write changes nothing, and such a read returns 0. Fields not listed
read 0.

============  ==================  ====  =============================================
address       name                type  fields
============  ==================  ====  =============================================
0x000         ID                  RO    [31:16] product code 0x5659 ("VY" in ASCII),
                                        [15:8] major version, [7:0] minor version
0x004         CTRL                RW    [0] enable, [11:8] epoch
0x008         STATUS              RO    [0] decode busy, [13:8] live jobs
0x00C         IRQ_STATUS          W1C   [0] PACKET, [1] PROTO_ERR, [2] COMMIT_DONE,
                                        [3] COMMIT_ERR
0x010         IRQ_ENABLE          RW    same bits
0x014         GAMMA               RW    [5:0] gamma_ch, [13:8] gamma_c2v
0x018         ITER_MAX            RW    [5:0] step 0, [13:8] step 1, [21:16] step 2
0x01C         READ_TIMEOUT        RW    cycles, 0 disables
0x020         WAIT_LIMIT          RW    cycles, 0 disables
0x024         ABORT               WO    [4:0] tag, [8] all jobs
0x028         OFS_STEP1           RW    offsets 0 to 2 in bytes 0 to 2
0x02C         OFS_STEP2_LO        RW    offsets 0 to 3 in bytes 0 to 3
0x030         OFS_STEP2_HI        RW    offsets 4 to 6 in bytes 0 to 2
0x040         LLR_STEP0           RW    regions 0 and 1 in bits [5:0] and [13:8]
0x044         LLR_STEP1           RW    regions 0 to 3, region k in bits 8k+5 to 8k
0x048         LLR_STEP2_LO        RW    regions 0 to 3, as LLR_STEP1
0x04C         LLR_STEP2_HI        RW    regions 4 to 7, as LLR_STEP1
0x060         CNT_PAGE_DROP       RO    pages dropped
0x064         CNT_RSP_DROP        RO    responses dropped
0x068         CNT_RSP_LATE        RO    error responses after a complete read
0x06C         CNT_DECODE          RO    decodes started
0x070         CNT_PROTO_ERR       RO    step-0 pages with a live tag
0x074         CNT_TIMEOUT         RO    jobs ended by a timer
0x100+0x20p   PROF_ROWS(p)        RW    [3:0] rows m
0x104+0x20p   PROF_COMMIT(p)      WO    [0] commit
0x108+0x20p   PROF_STATUS(p)      RO    [0] valid, [1] committing, [7:4] error,
                                        [13:8] live jobs
0x10C+0x20p   PROF_TIMING(p)      RO    [15:0] T_iter, [31:16] T_in+T_conv+T_head+T_tail
0x1000+...    PROF_ENTRY(p,r,e)   RW    at 0x1000 + 0x400p + 0x80r + 4e (e < 18):
                                        [5:0] column, [11:6] shift, [15:12] coef
0x107C+...    PROF_DEG(p,r)       RW    at 0x107C + 0x400p + 0x80r: [4:0] degree
============  ==================  ====  =============================================

In version 1.0, ``ID`` reads 0x5659_0100 (major version 1, minor version 0).

Reset values: CTRL 0, GAMMA gamma_ch = 8 and gamma_c2v = 8, ITER_MAX 10 for every
step, timers 0, offsets 0, LLR_STEP0 (+16, -16), LLR_STEP1 (+24, +8, -8, -24),
LLR_STEP2 (+28, +20, +12, +4, -4, -12, -20, -28), IRQ_ENABLE 0, counters 0. Counters
saturate at 2^32 - 1 and are cleared by reset only. ``irq_o`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``.

Profiles
~~~~~~~~

Firmware writes ``PROF_ROWS``, the degrees and the entries of a profile, then writes
``PROF_COMMIT``. Any accepted write to ``PROF_ROWS``, ``PROF_DEG`` or ``PROF_ENTRY``
of profile p clears its valid bit. A commit clears the valid bit when it executes. A
write of ``PROF_COMMIT`` with bit 0 clear starts no commit, and gets SLVERR wherever a
commit would. A write of ``PROF_ROWS``, ``PROF_DEG`` or ``PROF_ENTRY``, or a commit,
to a profile that a live job references, or that is committing, gets SLVERR and
changes nothing. A commit while another profile is committing gets SLVERR. A profile
is committing up to and including the cycle in which its commit ends (see Counters and
status), so a write of its ``PROF_ROWS``, ``PROF_DEG`` or ``PROF_ENTRY`` or any commit
executed in that cycle gets SLVERR, and a job created in that cycle that names it ends
BAD_PROFILE. A job references its profile from its creation up to and including the
cycle in which its status beat is accepted. The check is made when the write executes
(see Access order below), and a job created in that cycle already references its
profile, so the creation is taken first and the write gets SLVERR.

The commit checks the profile and computes its stall pattern and T_iter. It takes at
most 20,000 cycles. On success the profile becomes valid, ``PROF_TIMING`` is updated
and COMMIT_DONE is raised. On failure the profile stays invalid, the error code is
kept in ``PROF_STATUS`` and COMMIT_ERR is raised:

====  ===================================================
code  meaning
====  ===================================================
1     rows outside 2 to 8
2     a degree outside 2 to 18
3     a column above 35
4     a column twice in one row
5     a column used by no row
6     a zero coefficient
====  ===================================================

When several checks fail, the lowest code is kept.

Access order
~~~~~~~~~~~~

The slave holds one write and one read at a time, and answers every accepted write
with exactly one B and every accepted read with exactly one R. A write is accepted in
the cycle of its last handshake on AW and W (they can come in either order), and a
read in the cycle of its AR handshake. After its handshake, each of AWREADY, WREADY
and ARREADY stays low up to and including the cycle in which the response of that
access is accepted.

An access executes in the cycle after its acceptance. BVALID is raised in the cycle
after a write executes, and RVALID in the cycle after a read of a register executes
or two cycles after a read of ``PROF_ENTRY`` executes. Reads of ``PROF_ENTRY`` share the
table's read port with the commit engine, which has priority. Such a read waits while
a commit walks its profile (up to 144 cycles in a row) and executes in the first cycle
the port is free. A write to ``PROF_ENTRY`` accepted from the cycle of such a read's
acceptance up to the cycle before the read executes is held, and executes in the same
cycle as the read. Every other access executes in the cycle after its acceptance.

A read returns the value at its acceptance. It sees every write accepted in an earlier
cycle and answered OKAY, and no write accepted in the same or a later cycle, even when
that write's B comes before the read's R. For two accesses to one address:

=====================================  ==============================================
accepted                               the read returns
=====================================  ==============================================
read, then write in a later cycle      the old value
write, then read in a later cycle      the written value, or the old value if the
                                       write got SLVERR or DECERR or the register
                                       is read-only
read and write in the same cycle       the old value
=====================================  ==============================================

For example, firmware reads ``PROF_ENTRY(1, 0, 0)`` while profile 0 commits and writes
the same entry in the next cycle. The read waits for the table port and the write
waits behind it. When the commit leaves the port free, both execute in the same
cycle, the write's B follows one cycle later, and the read's R one cycle after the B,
with the entry as it was before the write.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

A register takes the value of a write in the cycle after the write executes, which is
the cycle in which BVALID is raised. For a write that does not wait for a table read
this is two cycles after its acceptance. The block takes each setting in the cycle
given below, so a job uses a written value when the write executes before that cycle,
and the old value when the write executes in that cycle or later.

==================================  ===============================================
setting                             taken in
==================================  ===============================================
``CTRL.enable``                     every cycle, by the input (see Strobe pages)
``CTRL.epoch``, for a page          the cycle in which the block takes the page's
                                    first beat from the input register
``CTRL.epoch`` and ``OFS_STEP1``    the cycle before the request is first presented
or ``OFS_STEP2_*``, for a request
``LLR_STEP*`` of the read's step    the cycle after the read's conversion starts,
                                    C + 1, which is R - 159
``ITER_MAX`` of the read's step     the cycle s in which the decode starts
and ``GAMMA``, for a decode
``READ_TIMEOUT``, ``WAIT_LIMIT``    every cycle, by the timer comparison
``IRQ_ENABLE``                      every cycle, for ``irq_o``
==================================  ===============================================

C, R and s are the conversion start, the cycle in which the channel lists are ready
and the decode start of the Decoder specification (Conversion timing). A decode keeps
its iteration limit and both offsets through all of its iterations, a conversion keeps
its region table, and a request keeps its epoch and offsets while it waits at the
port. Each read of a job is converted and decoded anew, so the step-1 read of a job
can use other values than its step-0 read. ``CTRL`` has no field besides enable and
epoch.

For example, an ``ITER_MAX`` write accepted in cycle s - 3 executes in s - 2 and is
used by the decode that starts in s. Accepted in s - 2, it executes in s - 1 and is
still used. Accepted in s - 1, it executes in s and the decode keeps the old limit.

The timers count whatever their limit, and every cycle compares the count with the
limit the register holds in that cycle. A write of a limit at or below a job's count
therefore expires the job in the cycle in which the register takes the value (one job
per cycle, as below), and a write of 0 stops any expiry from that cycle.

Counters and status
~~~~~~~~~~~~~~~~~~~

Every counter, the live-job counts and the interrupt status take an event in the
cycle after it happens. A read returns the value at its acceptance, so a read whose
AR handshake is in cycle A sees every event of cycle A or earlier and none of a later
cycle. The event cycles are:

===========================  ======================================================
register or field            event and its cycle
===========================  ======================================================
``CNT_PAGE_DROP``            a dropped page, in the cycle in which the block takes
                             its first beat from the input register
``CNT_RSP_DROP``             a dropped response, in the cycle of its handshake on
                             ``rd_rsp``
``CNT_RSP_LATE``             an error response after its read is complete, in the
                             cycle of its handshake
``CNT_DECODE``               a decode start, in cycle s (Decoder specification)
``CNT_PROTO_ERR``,           a step-0 page with a live tag, in the cycle in which
IRQ_STATUS PROTO_ERR         the block takes its first beat
``CNT_TIMEOUT``              a timer expiry, in the cycle in which the job ends
                             TIMEOUT (Event cycles)
IRQ_STATUS PACKET            the handshake of a status beat on ``m_axis``
IRQ_STATUS COMMIT_DONE,      the end of a commit, which reaches ``PROF_STATUS``
COMMIT_ERR                   and ``PROF_TIMING`` in the same cycle
``STATUS`` live jobs,        up by one in the cycle of a job creation, down by one
``PROF_STATUS`` live jobs    in the cycle of the handshake of the job's status beat
===========================  ======================================================

``STATUS.busy`` is the exception. It shows the cycle after the read's acceptance, so
a read accepted in cycle A returns 1 when a decode runs in A + 1, that is, when
``s <= A + 1 <= Y`` for a decode that starts in s and whose end decision is Y (after
any wait for the output buffer).

A write of 1 to an ``IRQ_STATUS`` bit clears the events of the cycles before its
execution. An event in the execution cycle sets the bit again, so it is kept.
``irq_o`` follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` as they are in each cycle, so it
rises in the cycle after an enabled event and falls in the cycle in which the clear
or the new ``IRQ_ENABLE`` is taken (the cycle in which its BVALID is raised).

For example, a page dropped with its first beat accepted by the port in cycle a and
taken in a + 1 is seen by a ``CNT_PAGE_DROP`` read accepted in a + 1 or later, and
not by one accepted in a.

Event cycles
~~~~~~~~~~~~

The rules that compare events in one cycle, or before and after each other, count
the cycles below. Y_i is the cycle in which the syndrome result of iteration i of a
decode is taken, ``Y_i = s + T_head + i T_iter + T_tail - 2`` in the terms of
the Decoder specification (Decode timing). The end decision of a decode is the Y_i at which it ends.

=======================================  =============================================
event                                    cycle
=======================================  =============================================
job creation                             the cycle in which the block takes the
                                         first beat of its step-0 page from the input
                                         register
read complete                            the cycle in which the block takes its last
                                         beat from the input register
register write executed                  the cycle after its acceptance, as above,
                                         or with the read it waits for (a profile
                                         write is refused or takes effect then)
abort mark set                           the cycle after the ``ABORT`` write is executed
written register value in use            the cycle after the write is executed, in
                                         which BVALID is raised
read timer start                         the cycle after the end decision of the
                                         failed decode, whatever the request's Q, and
                                         for the ``WAIT_LIMIT`` of a step-0 read the
                                         cycle after job creation
read timer expiry                        the first cycle in which the timer has counted
                                         ``READ_TIMEOUT`` unfrozen cycles, which is
                                         ``Y + READ_TIMEOUT + 1`` when nothing freezes it
                                         (``WAIT_LIMIT`` likewise, never frozen). When
                                         several jobs reach their limit together, they
                                         expire one per cycle, lowest tag first, and
                                         none in a cycle in which an error response
                                         closes a request. A job keeps its place in
                                         that order up to and including the cycle in
                                         which it ends otherwise or its read
                                         completes, and a turn of its own in that
                                         cycle passes without an expiry. A job marked
                                         while its read loads keeps its place only up
                                         to the mark cycle, not up to the discard
=======================================  =============================================

For example, an ``ABORT`` whose later handshake falls at Y - 2 sets the mark at Y,
in the same cycle as the end decision. With ``WAIT_LIMIT`` at 70, a step-0 page whose
72 beats are taken in consecutive cycles completes in the cycle in which the wait limit
expires, so the read wins, and with 69 the job ends TIMEOUT. A profile write whose
later handshake falls in the cycle in which the port accepts the first beat of a step-0
page naming that profile is executed in the cycle of the job creation when the input
does not stall, so the creation is taken first and the write gets SLVERR.

At every Y_i of a decode whose job carries an abort mark, the decode stops. If Y_i is
also the end decision that finishes the job (a zero syndrome, or the iteration limit
at the job's last allowed step), the job ends with its own outcome and its full
packet. Otherwise the job ends ABORTED with a status-only packet and no request.

Simultaneous requests
~~~~~~~~~~~~~~~~~~~~~

=======================================================  ===========================
requests                                                 outcome
=======================================================  ===========================
AXI4-Lite read and write to the same register in the     the read returns the old
same cycle                                               value
write to a profile and a job creation naming it in       creation first, SLVERR
the write's execution cycle
configuration write executed in the cycle in which a     the old value is taken
job takes the setting (Configuration writes)
abort and the decode's end decision in the same cycle    end decision first when it
                                                         finishes the job
abort mark and the start of the job's decode in the      decode first, stopped at its
same cycle                                               first iteration end
abort mark and the creation of a job on its tag in the   creation first, the job ends
same cycle                                               ABORTED in the next cycle
abort mark and a timer expiry, an error response or an   ABORTED, at the discard for
input error of the job in the same cycle, or an error    a loading read, in the
response or an input error while the job waits for its   cycle of an input error
discard                                                  (Abort)
input error of a read and an error response or a timer   INPUT_ERROR
expiry of its job in the same cycle
step-0 page taken in the cycle of the status handshake   the tag is still live
of its tag's job                                         (PROTO_ERR)
read timer expiry and the read's response                response first
read timer expiry and the read's completion              completion first
error response and the read's completion                 completion first, response
                                                         counted as late
status-only and decode packet ready together             decode packet first, except
                                                         in the run of status-only
                                                         beats after a decode packet
                                                         (Status-only packets)
two read requests queued in the same cycle               lower tag presented first
two jobs with status-only packets ending in the same     lower tag first
cycle
end of a job in the cycle before its request is          request sent, pages of its
presented                                                read dropped
two events on one counter in the same cycle (timer       both counted, timer expiries
expiries of two jobs)                                    in consecutive cycles
=======================================================  ===========================
