Design review
=============

The plan was reviewed before the RTL was written, by reading concrete cases through
it. Each finding below is fixed in the specification, and each row names the test or
run that shows it. A test marked *planned* is in the test plan but not yet in the
suite, because the part of the design it exercises is not finished.

First review
------------

==  ===========================================================  ========  ==================================================  ===============================
#   failing case                                                 severity  fix                                                 test or run
==  ===========================================================  ========  ==================================================  ===============================
1   Two reads back to back with the core idle. The second        high      The input is held off from a read's last beat       ``back_to_back`` (step 0);
    read's beats overwrite strobe counts that the first read's              until its conversion has read the whole strobe-     step 2 *planned*
    conversion has not read yet.                                            count memory.
2   Abort in the cycle of decode start or decode end. The job    high      One holder per job's data. A job ends only when     ``abort_states`` *planned*
    ends and its page is freed while the core still decodes it,             its holder has released the data, and the end
    so one job gets two packets or a reused tag gets another                decision wins over an abort in the same cycle.
    job's data.
3   A late error response or a timer expiry after the read is    high      A read is complete at its last accepted page, and   ``read_responses`` *planned*
    complete ends the job a second time, and output back-                   the response only closes the request. The timer
    pressure makes a healthy read time out.                                 stops at the last page and is frozen while the
                                                                            input is held off or carries another read.
4   A profile is rewritten while a step-0 page naming it         high      A table write clears the valid bit. Valid, commit   ``profile_rewrite`` *planned*
    arrives, so the job decodes a half-new table with stale                 state and live-job counts sit together in
    derived tables.                                                         vy_regs, and job creation wins over a write in
                                                                            the same cycle.
5   A timed-out read stays queued at the controller and its      high      No per-request epochs. A request stays              ``timeout_reuse`` *planned*
    old pages later match a new job on the same tag once a                  outstanding until its response, the next request
    small epoch wraps.                                                      on the tag waits for it, and pages are accepted
                                                                            only for a sent and expected read.
6   A dv=2 code whose adjacent rows share 9 columns cannot       high      The default profile shares at most 5 columns        ``latency`` measures T_iter;
    reach 352 cycles per iteration with D = 32.                             between adjacent rows, in a fixed position order    model ``test_schedule``
                                                                            that needs no stall.
7   A job waits for a channel page freed by an abort, and the    medium    Conversion starts at max(last beat, page            ``abort_queued`` *planned*
    latency formula misses that wait.                                       release) and decode at max(conversion end,
                                                                            previous decode end).
8   The next decode writes the decision copy and channel         medium    The decision parity runs on across decodes, and     ``back_to_back``
    decisions of the previous one while its output and                      the corrected count is accumulated at last-touch
    corrected count are still being formed.                                 writes together with the syndrome.
9   The speculative iteration's backward and merge work still    medium    vy_sched squashes vy_cnp and vy_vnp at the end      ``short_first_layer`` *planned*;
    runs when the next decode starts on a short first layer.                decision.                                           squash cases in ``test-cnp``
10  The pairwise ECN needs about 26,000 cells, so the design     medium    The ECN merges by symbol and reuses the 6-of-16     ``make synth`` *planned*
    would be 1.6 million cells and one CNP could not be placed              selector.
    alone.
11  One profile-table read port cannot serve issue, reverse-     low       vy_sched keeps derived tables, including a per-     ``eight_row_column`` *planned*
    order retire and the syndrome's row list in 4 cycles.                   column row list.
==  ===========================================================  ========  ==================================================  ===============================

Second review
-------------

==  ===========================================================  ========  ==================================================  ===============================
#   failing case                                                 severity  fix                                                 test or run
==  ===========================================================  ========  ==================================================  ===============================
12  After a reset of the block alone, the controller still       high      Every page, request and response carries the        ``reset_epoch`` *planned*
    holds an old request. A new job on the same tag requests                ``CTRL.epoch`` that firmware writes after reset.
    the same step, and the old pages are decoded as its data.               Pages and responses of another epoch are dropped.
13  Under full load the read timer is frozen almost all the      medium    A second limit, ``WAIT_LIMIT``, covers the same     ``wait_limit_under_load``
    time, so a lost read never times out.                                   interval and is never frozen.                       *planned*
14  A read error after some pages of a step-2 read leaves the    high      An error response while the read is incomplete      ``incomplete_read`` *planned*
    read incomplete, and the next job's step-0 page is taken                ends the job READ_ERROR. A page that interrupts an
    as a header change, so that job never gets a packet.                    incomplete read ends only the old job and is then
                                                                            taken as a page of its own.
15  An abort that meets a failed decode which leads to another   medium    The end decision wins only if it finishes the       ``abort_at_step_end`` *planned*
    read is ignored, and the job goes on to further reads.                  job. Otherwise the abort mark stays and the job
                                                                            ends ABORTED instead of requesting a read.
16  The stall rule has several minimal solutions with            high      The stall algorithm is fixed step by step in the    model ``test_schedule``;
    different iteration times, so firmware and hardware could               specification and used by the commit engine and     ``PROF_TIMING`` check in every
    disagree.                                                               the model. ``PROF_TIMING`` reports T_iter.          top-level case
==  ===========================================================  ========  ==================================================  ===============================
