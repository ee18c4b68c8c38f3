Reference model
===============

The reference model in ``dv/model`` is a Python description of the decoder at the
level of whole transactions: a set of strobe pages goes in, a packet comes out. It is
written from the Decoder specification and the Interface document alone, and every expected
value of the top-level and unit testbenches comes from it. It needs Python 3.11 with
NumPy and galois.

===============================  ================================================================
file                             contents
===============================  ================================================================
``vy_model/gf.py``               GF(16) on x^4 + x + 1, with lookup tables taken from galois
``vy_model/profiles.py``         profile class, the shipped profiles, the commit check
``vy_model/schedule.py``         stall algorithm, T_iter, decode timeline
``vy_model/ems.py``              fixed-point and floating-point layered EMS decoder
``vy_model/channel.py``          Gaussian TLC channel, strobe pages, LLR tables
``vy_model/encoder.py``          systematic encoder over GF(16)
``vy_model/jobflow.py``          job-flow model that judges a port trace of the block
``vy_model/profile_slots.py``    profile writes and commits of a job-flow trace
``vy_model/regmap.py``           register map, read from ``include/vy_regs.h``
``make_profiles.py``             regenerates ``dv/tests/cases/profiles.json``
``make_case_profiles.py``        regenerates the profiles written out in case files
``gen_vectors.py``               writes the test vectors of one case file
``check_latency.py``             checks first-beat cycles of a simulation against the timeline
``gen_jobs.py``                  writes the directed script of a ``jobs_*`` or ``race_*``
                                 case, ``flow_kestrel`` or ``flow_dipper``
``gen_flow.py``                  writes the plan, pages and decodes of a job-flow case
``vy_model/jobflow.py``          job-flow model, judges the port trace of a job-flow case
``check_flow.py``                runs the job-flow model on a trace
``accuracy.py``                  frame error rate of the fixed-point and floating-point decoders
``tests/``                       pytest suite, run by ``make test-model``
===============================  ================================================================

Decoder
-------

``ems.LayeredDecoder`` runs the arithmetic of the specification on a batch of
codewords at once. Its posteriors and decisions are indexed by codeword symbol first
(64 col + v) and codeword last, so the 18 edges of a layer gather their posteriors
for all 64 checks and every codeword in one step and scatter the new ones back in
one step. Because a column appears at most once in a row, the scatter never writes a
symbol twice. ``ems.decode`` also splits a large batch over worker processes. The
input is the table value t of every codeword bit, that is, the LLR table entry of the
bit's region, and the result holds the outcome, the iteration count, the
corrected-symbol count and the final decisions.

The posterior array starts out as the expanded channel list of every symbol, which is
exactly what the first touch of a column reads in iteration 1. The check node then
runs on a whole layer. Step k of the forward recursion and step d - 1 - k of the
backward recursion go into one ECN call, so a check of degree d costs d - 2 calls in
sequence, and all d - 2 merges follow as a single call. The ECN merges by symbol
directly. Row i of the 6 x 6 sums holds 6 distinct symbols (a_i xor b_j), so it is
gathered from, compared with and scattered into a 16-entry vector in one round, six
rounds in all, and ``select`` of that vector gives the result, ties included.
Symbols that no sum reaches stay absent. They can never be selected, because two
lists of distinct symbols always give at least six distinct sums.

A generator started on its own spends 4 to 6 s of CPU time at start-up while galois
compiles its kernels, which is more than the model work of most cases. The test
runners therefore fork every generator from one process that has done this once
(``dv/model_pool.py``), and 75 of the 115 top-level cases then take under a second
of CPU time. The searched cases cost the most, because every candidate is decoded.
``latency`` takes about 20 s of CPU time, and ``worn_latency``, which decodes about
2,900 candidates (some 6,200 codeword iterations), about 90 s.

The unit testbenches use the scalar functions, which take and return plain lists:

====================================  ===================================================
function                              result
====================================  ===================================================
``select(vec16)``                     6 symbols and values, ``None`` marks an absent symbol
``ecn(a_sym, a_llr, b_sym, b_llr)``   ``(sym[6], llr[6])`` of ECN(A, B)
``check_node(lists, coefs)``          C2V lists of one check, both sides in the variable
                                      domain
``expand``, ``norm``, ``trunc``       the vector operations of the specification
====================================  ===================================================

With ``fixed=False`` the decoder runs the same steps on real LLRs without any
saturation, with n_m = 6 and gamma values in nats. It reads float LLRs per bit (positive
for bit 0), which ``TlcChannel.region_llr`` provides. We use it to see how much the
fixed-point format loses, and it is never compared with the RTL.

Channel
-------

A TLC cell stores three bits in eight states. State s carries the Gray value
``s ^ (s >> 1)``, of which bit 2 is the lower page, bit 1 the middle page and bit 0 the
upper page. State s sits at voltage s, so neighbouring states are one unit apart, and
every cell gets Gaussian noise of standard deviation sigma. We define the SNR of the
cell voltage as

``SNR = 20 log10(1 / sigma)`` dB,

the level spacing over the noise deviation. At 12 dB, for example, sigma is 0.25 and
the raw bit error rate of the lower page is about 0.6 %.

A page is read against its read references, placed halfway between states (3.5 for the
lower page, 1.5 and 5.5 for the middle page, 0.5, 2.5, 4.5 and 6.5 for the upper page).
A strobe moves every reference of the page by its offset, and the offset index k of the
``OFS_STEP*`` registers is taken as a signed byte in units of 1/64 of the level spacing.
A codeword is written into one page type while the other two pages of the word line hold
random data. A read gives 1, 3 or 7 strobe pages, and the region index of a bit is the
number of strobes that read 1.

``region_llr`` integrates the Gaussian densities over the voltage intervals of each
region and returns ``ln P(bit 0) / P(bit 1)``. ``llr_table`` scales that by
``llr_scale`` table units per nat (4 unless the case says otherwise), rounds and clips
it to -31 to 31. The default strobe offsets are 0 for step 0, -12, 0, 12 for step 1 and
-24 to 24 in steps of 8 for step 2.

Profiles
--------

``dv/tests/cases/profiles.json`` holds the two shipped profiles as data, and
``profiles.load(name)`` reads them. The file is regenerated, deterministically, by::

    python3 dv/model/make_profiles.py            # rewrite the file
    python3 dv/model/make_profiles.py --check    # compare with the committed file

The default profile follows the position rules of the specification directly. Its
payload columns are assigned to row pairs by a seeded permutation, parity column 32 + r
is shared by rows r and r + 1, and shifts and coefficients are drawn until there is no
4-cycle and the 256 x 256 parity part has full rank. It has no stall and
T_iter = 288.

For the worn profile the script draws eight random incidences with every column in
three rows, puts the rows of each in the layer order with the least sharing between
consecutive layers, and runs a fixed-length local search over the entry order of every
row. The incidence with the smallest T_iter is kept. The shipped worn profile has no
stall either, so T_iter = 6 * 72 = 432.

A case can also carry its own profile, written out as rows of ``[column, shift,
coefficient]`` entries together with the ``t_iter`` and stalls that the model computes
for it. The generator runs ``profiles.validate`` on the rows, refuses a profile that
fails it, and stops when the model's timing differs from the stated one, so an edited
profile cannot pass unnoticed. These profiles are built by ``make_case_profiles.py``,
which rewrites the ``profile`` entry of every case file that names one of its profiles
and leaves the other keys alone (``--check`` compares instead). The builders draw
shifts and coefficients with the same routine as the shipped profiles, so they too
have no 4-cycle and an invertible parity part:

======================  ===  ===========================  ======================  ======
profile                 m    degrees                      stalls                  T_iter
======================  ===  ===========================  ======================  ======
``stall_example``       6    18 each                      24, 0, 0, 0, 0, 0       456
``short_first_layer``   5    3, 18, 17, 18, 18            92, 36, 60, 32, 72      588
``eight_row_column``    8    9, 8, 10, 9, 7, 11, 9, 9     52, 32, 32, 52, 48,     640
                                                          36, 56, 44
``two_rows``            2    18, 18                       24, 0                   168
======================  ===  ===========================  ======================  ======

In ``stall_example`` rows 0, 2 and 4 hold the even columns and rows 1, 3 and 5 the odd
ones, in ascending order except rows 2 and 3, which are descending. Its only stall
comes from the posterior rule between rows 4 and 0. Because a layer retires in reverse
edge order, the column at position 0 of row 4 is written last, and row 0 reads it
first two layers later. ``short_first_layer`` puts a layer of degree 3
after a layer of degree 18 that shares one of its columns, and ``eight_row_column``
has column 0 in all eight rows at changing positions. The last two profiles use a
dual-diagonal parity part (row r holds parity columns r and r - 1). In ``two_rows``
every column sits in one row, so the only hazards are those of a row with itself one
iteration later. Note that for such a pair the posterior rule at position 0 gives
``8 d + D - 4``, three cycles above the C2V rule, so the C2V rule never decides a stall.
These profiles are test vehicles. Apart from ``stall_example`` they have columns in a
single row, and their codes need 1 to 4 dB more SNR than the shipped ones.

``profiles.validate(rows, degrees, entries)`` applies the commit checks of
the Interface document and returns the ``PROF_STATUS`` error code. When a profile breaks
several rules, it returns the lowest code.

Test vectors
------------

A case file in ``dv/tests/cases`` describes one run of the top-level testbench, and the
generator turns it into vector files::

    python3 dv/model/gen_vectors.py --case dv/tests/cases/smoke.json --out build/vectors/smoke

The output folder is a build folder and is never committed. The case file is JSON:

======================  ====================================================================
key                     meaning
======================  ====================================================================
``name``, ``seed``      case name and a seed word, hashed into the random seed
``profile``             ``default``, ``worn`` or a written profile (see above), loaded into
                        ``profile_slot`` (default 0)
``codewords``           number of random jobs, when ``jobs`` is absent
``snr_db``              SNRs cycled over the random jobs
``page``                page type the codewords are written in (default ``lower``)
``jobs``                optional list of jobs, each with a ``kind`` and optional ``count``
``search_snr_db``       SNRs cycled over the candidates of searched jobs
``steps``               ``{"max_step": n}``, the last step of every job (0 to 2)
``iter_max``            ``ITER_MAX`` of steps 0, 1 and 2
``gamma``               gamma_ch and gamma_c2v
``llr_tables``          optional fixed tables per step, otherwise derived from the channel
                        at ``table_snr_db`` (default the median of ``snr_db``)
``payload_density``     fraction of payload symbols drawn at random, the rest are
                        ``payload_fill`` (defaults 1.0 and 0)
``out_ready``           ``high`` or ``random`` back-pressure on the output stream
``in_gap``              ``none`` or ``random`` idle cycles before each read
``epoch``               optional ``CTRL.epoch``, otherwise derived from the seed
======================  ====================================================================

A job of kind ``random`` is one codeword at its SNR. The other kinds are searched:
the generator draws candidates from one deterministic stream, decodes them in batches
and gives each searched job the first candidate that fits it. Kind ``valid`` wants a
read whose hard decisions already form the sent codeword, ``iterations`` a success after
exactly ``iterations`` iterations (``"last"`` for the step-0 limit) and ``fail`` a
failure, all at step 0. Kind ``step`` wants a job that ends at step ``step`` with
``success`` (default true), reading the later steps as below, for example
``{"kind": "step", "step": 2, "success": false}`` for a FAIL packet at step 2. The search
gives up with an error after 4,096 candidates.

When ``max_step`` is above 0, a job that fails below its last step reads the same
cells again with the strobes of the next step, and is decoded with that step's table
and ``ITER_MAX``. Its packet reports the step and the decode of its last read.

The generator writes four files for the testbench:

``setup.txt``
  Register accesses in order, one per line. ``W addr data`` is a write that must get
  OKAY, ``R addr data mask`` a read that must give ``(rdata & mask) == data`` and
  ``P addr data mask`` a poll until that holds, failing after 100,000 cycles. The
  file checks ``ID``, loads the profile, commits it, polls ``PROF_STATUS``, checks
  ``PROF_TIMING`` and COMMIT_DONE, then writes ``GAMMA``, ``ITER_MAX``, the offsets,
  the LLR tables, ``CTRL.epoch`` and last ``CTRL.enable``.

``timing.txt``
  ``PROFILE slot t_iter t_head t_tail t_in t_conv k_cols`` for every loaded profile.

``reads.txt``
  One block per read, in the order the controller sends them. The block starts with
  ``READ tag step profile last_step epoch npages gap`` and holds 72 beats per page, one
  line of 32 hex digits each, most significant digit first. Step-0 reads are sent
  unprompted, after ``gap`` idle cycles. Step-1 and step-2 reads are held until the
  block requests that tag and step.

``expect.txt``
  One block per output packet in the expected order. ``PKT tag outcome step iterations
  corrected profile nbeats`` is followed by the ``nbeats`` payload beats, and the status
  beat is built from the header line.

Tags go round robin over 0 to 31, so tag n mod 32 belongs to job n, and the testbench
waits for a tag's packet before it sends the next step-0 read with that tag. Packets
are listed in job order. With step-0 reads only, that is also the order in which they
leave the block. With later steps a job can finish after jobs that were created after
it, so the testbench then matches packets by tag. All numbers on
``READ``, ``PKT`` and ``PROFILE`` lines are decimal. ``summary.json`` is written next to
the vector files for people and is not read by the testbench.

Latency check
-------------

``schedule.timeline`` turns the cycle E in which the port accepts the last beat of
every read into R, s, Y and the first-beat cycle of its packet, with two channel pages,
conversion into the page freed first and the output always ready. R is counted from
E + T_in, the cycle in which the block takes that beat from its input register.
``check_latency.py`` applies the timeline to a simulation log that has a line
``LAT E <tag> <cycle>`` for the last accepted beat of every read and
``LAT F <tag> <cycle>`` for the first beat of every packet::

    python3 dv/model/check_latency.py --vectors build/vectors/latency --log build/latency.log

It closes with ``N passed, N failed`` and returns 1 on any mismatch. It covers cases
with one read per job, such as ``latency`` and ``back_to_back``.

Job flow
--------

``jobflow.FlowModel`` judges a whole constrained-random run from its port trace. It
rebuilds the jobs from the pages the block took, replays the decode timeline of the
specification with both channel pages and the core, and compares every packet with
the outcome, step and decode that the interface allows for that job. Because the
schedule does not depend on the data, every decode start, iteration end and end
decision is an exact cycle, and so are the events that race with them:

- an abort mark, two cycles after the later handshake of the ``ABORT`` write, and the
  discard of the aborted read or page that follows it;
- a timer expiry, counted from the cycle after the failed end decision even when the
  request is queued later, or for a step-0 ``WAIT_LIMIT`` from the cycle after job
  creation;
- an error response, and the completion of a read in the cycle in which the block
  takes its last beat;
- the drop of every page whose first beat is taken after its job has ended.

In one cycle an abort goes first, then an input error, then an error response, then a
timer, and a read that completes in the cycle of any of them wins. Timers that reach
their limit in the same cycle expire one per cycle, lowest tag first, and none in a
cycle with an error response. For example, with ``WAIT_LIMIT`` at 3,000 and an end
decision at cycle 10,000, the job ends TIMEOUT at 13,001 unless the last beat of its
read is taken by then.

A job whose read is loading ends only at the discard after its abort mark, and the
mark holds off every other end from the mark on. A timer expiry or an error response
in the mark cycle or in any later cycle up to the discard therefore leaves the job
ABORTED at the discard, and neither ``CNT_TIMEOUT`` nor ``CNT_RSP_LATE`` counts it. An
input error in the mark cycle drops the read there, which is its discard, so the job
ends ABORTED in that cycle. The job takes its turn among the expiries in the mark
cycle, and none after it. In the example above, a mark set at 13,001 while the read
loads ends the job ABORTED at the discard in 13,002. A read loads from the cycle in
which the block takes its first beat, unless that beat shows an input error. A job
whose first page starts with a strobe out of order therefore still waits for its read
in that cycle, and a mark there ends it ABORTED at once.

The model also places every status-only beat, every end decision of a decode packet
and every read request to the cycle, by the rules of the Interface document
(Status-only packets, Request timing). A status-only beat is loaded in the first cycle
from E + 4 that follows the load of the beat ahead of it, in which the output register
is free and no decode packet is pending, and it is presented in the next cycle. The
beat is queued from E + 4 up to its load. An end decision that produces a decode
packet is taken at its own Y, unless the previous decode packet is still pending then
or status-only beats have been queued in every cycle since that packet's status beat
was accepted in H. It is then taken in the first cycle after H in which no beat is
queued, or after the 32nd beat loaded since H, and a beat that joins the queue while
the others go out extends the wait up to that limit. The
first payload beat is loaded in the first cycle from Y + 1 in which the output
register is free. Beats and decisions move each other, so the model places them
together from the handshakes of the trace, and the next replay of the timeline takes
the decisions of the previous one. Every status-only beat must also be accepted
behind at most one decode packet, counted by the handshakes of their status beats from
E + 4 on, and a case can name the tags whose status-only packets it needs for that
check (``status_only_tags``). The model counts the runs that end at the 32nd load
with a beat still queued and the next end decision held, and a case can ask for a
number of them (``expect_limited_runs``).

A page with an input error ends its job INPUT_ERROR in the cycle in which the block
takes the first beat that shows the error. That is the first beat of a page whose
strobe is out of order, the first beat whose header differs from the beat before it
(the testbench traces that beat as ``IH``), or TLAST of a page of other than 72 beats,
including a page that runs past beat 72. So a step-0 page of a single beat ends its job
at its creation, and a page of 73 beats ends it with its 73rd beat, not the 72nd. The page loads up to that cycle and the rest is drained, and a page
whose first beat shows the error loads nothing. An abort mark set in or before that
cycle, or a timer that expires before it, ends the job first. An error response or a
timer expiry in the cycle of the input error leaves the job INPUT_ERROR, as the
Interface document has it. A read of step 1 or 2 that stops after some of its pages
ends INPUT_ERROR in the first cycle, with the block enabled, in which the first beat
of a later page waits in the input register, and that cycle is an input stall for the
read timers, also when an abort mark holds the error off. A case can name groups of jobs that must end in one cycle
(``same_end``), which ``check_flow.py`` checks on the model's ends. A request reaches
the head of the queue in Q + 2, or in the cycle after the one ahead of it leaves, and
it leaves when the request port is free, or is dropped there when its job has ended in
an earlier cycle. The model takes E from its own replay, Q from the end decision, the response
that closes the tag's previous request and the departure of a cancelled request of
the tag, and the free cycles of both ports from the trace. A request whose job ends in
Q or earlier is never queued, holds no other request back and must not be presented.
A request is outstanding from the cycle after its handshake, so the model takes a
response in the handshake cycle first. That response finds no request to close, is
counted as dropped, and leaves the job waiting.

For example, with the decode packet of another job pending from 104 to the handshake
of its status beat in 240, a job aborted while it waits for its read in 102 must have
its status beat presented in 242. If a second decode packet has waited for the buffer
since 200, that beat is loaded in 241 and the decision is taken in 242, and a second
beat of the same end cycle moves the decision to 243.

Profile slots are followed through the trace by ``profile_slots.ProfileSlots``. The
slots that the setup commits start valid with the case's profiles, and every other slot
starts invalid with an unknown table. Each write to a profile register executes in the
cycle after its acceptance, or later when a ``PROF_ENTRY`` read holds it (below), and
there the model decides its response. It must be SLVERR when a job of that slot is
live in that cycle (created in it or earlier, with its status beat not yet accepted,
which includes a job that ended BAD_PROFILE), when the slot is committing, or, for a
commit, when another slot is committing. Otherwise it must be OKAY. An accepted table
write changes the model's copy of the table and clears the valid bit, and an accepted
commit clears it and starts a commit of the copy. A refused write changes nothing.
Reset clears every valid bit, ends a commit and makes the tables unknown again, because
nothing relies on the RAM after a reset.

The Interface document bounds a commit only by 20,000 cycles, and it ties the end to no
port event, so the model takes the end from the trace. A ``PROF_STATUS`` read accepted
in A that shows the slot busy puts the end after A, and the first one that shows it done
puts the end at A or before. The commit checks the copy with ``profiles.validate`` and,
on success, the slot is valid with that profile from the cycle after the done read. A
job created up to the last busy read finds the slot invalid and ends BAD_PROFILE at its
creation, a job created after the done read decodes with the committed profile (its
timing and its ``K``), and a job created between the two may do either, so its packet
picks the side and the checker prints a note. For example, the commit of slot 2 is
accepted in cycle 5,000, a status read accepted in 5,020 shows it busy and the next, in
5,300, shows it valid. A step-0 page on slot 2 taken in 5,020 ends BAD_PROFILE, one
taken in 5,301 decodes, and one taken in 5,100 may do either. A write to slot 2 executed
in 5,010 is refused, and one executed in 5,100 may be answered either way.

A failed commit leaves the slot invalid. From the end of a commit the error field of
``PROF_STATUS`` must show the code of ``validate``, which is 0 for a good table, and it
keeps that code until the next commit of the slot ends. The field is not judged while
a commit may still run. ``COMMIT_DONE`` and ``COMMIT_ERR`` of ``IRQ_STATUS`` take the
end of a good and of a failed commit. A W1C write clears the ends before the cycle in
which it executes, one cycle after its acceptance, and a read accepted in A sees the
ends up to A. A bit is therefore judged only where the end window of every commit that
sets it lies wholly on one side of the read and of the last clear. In the example
above, a clear of ``COMMIT_DONE`` accepted in 5,400 executes in 5,401, so a read
accepted in 5,400 still sees the bit and one accepted in 5,401 does not. A clear
accepted in 5,100 leaves the bit unjudged until the next clear.

The decodes of a case are computed with one profile per job (the slot's own, or a
``profile`` given to the job in ``overrides``), so the model fails a job that finds
another profile in its slot. It also checks ``PROF_TIMING`` against the last commit
done, the valid and busy bits of every ``PROF_STATUS`` read, and its live jobs
against the jobs of the slot live in the read's acceptance cycle. A job holds its slot
up to and including the cycle in which its status beat is accepted, so a table write
executed in that cycle must get SLVERR. A write of ``PROF_COMMIT`` with bit 0 clear
must get the response a commit would, and a write of ``PROF_STATUS`` or
``PROF_TIMING`` must get OKAY, whatever holds the slot.

A ``PROF_ENTRY`` read shares the table's read port with the commit engine and waits
while a commit walks the table. The model takes its execution cycle x from the trace,
two cycles before its RVALID (``RV``), and a ``PROF_ENTRY`` write accepted from the
read's acceptance up to x - 1 is held and executes in x, where its response and its
effect on the slot are decided. Every other access executes in the cycle after its
acceptance. BVALID must rise one cycle after a write executes, and RVALID one cycle
after a read executes, or two for ``PROF_ENTRY`` (``BV`` and ``RV`` in the trace). A
``PROF_ENTRY`` read may wait only while a commit may still run, and for at most 144
cycles. The Interface document does not say in which cycles of its run a commit walks
the table, so the model cannot place the wait more exactly. A read of ``PROF_ROWS``,
``PROF_DEG`` or ``PROF_ENTRY`` must return the last word written there before its
acceptance and answered OKAY, where the setup or the trace shows it. For example, an
entry read accepted in 1,020 while slot 2 commits raises RVALID in 1,073, so it executes
in 1,071. A write of another entry accepted in 1,021 executes there too, must raise
BVALID in 1,072, and the read returns the entry as it was before that write. Addresses
that hold no register must answer DECERR and read 0.

Every other register read is judged too. A read of a read-write register (``CTRL``,
``IRQ_ENABLE``, ``GAMMA``, ``ITER_MAX``, both timer limits, the offsets and the LLR
tables) must return the word of the last write accepted in an earlier cycle, with 0 in
every bit outside the register's fields. A write accepted in the read's own cycle or
later is not seen, whatever the order of the B and R responses. Before the first write
of the trace the register holds the word that the case's setup left, which the generator
works out from its setup writes and passes as ``registers`` in ``model.json``, and after
a reset it holds its reset value from ``vy_regs.h``. The Interface document gives
``READ_TIMEOUT`` and ``WAIT_LIMIT`` no field, so all 32 bits are read back. ``ID`` must
read ``0x5659_0100``, and ``ABORT`` and ``PROF_COMMIT`` must read 0. For example, with
``GAMMA`` at ``0x0605`` after setup, a write of ``0x0304`` accepted in cycle 100 is seen
by a read accepted in 101 and not by one accepted in 100, even when that read's R comes
30 cycles after the write's B. A reset drops a register access in progress without its
response, so the model forgets the handshakes of an access still open at the reset.

A case plans its profile writes in ``profile_plan``, a list of ``[cycle, action]``.
``LOAD slot name`` writes the table of a shipped profile, ``ROWS slot name`` and
``ENTRY slot name`` one register of it, ``COMMIT slot`` starts a commit, ``STATUS
slot`` reads ``PROF_STATUS`` and ``POLL slot`` polls it until the slot is valid and
reads ``PROF_TIMING``. The testbench runs the actions in order, each from its cycle
on, and three of its own actions place them between jobs: ``WAITJOB n`` waits until
the step-0 page of job n has been sent, ``WAITPKT n`` until the status beat of job n
has been accepted, and ``ARRIVALS hold`` or ``ARRIVALS go`` stops or resumes the
arrival of new jobs (``ARRIVALS go n`` up to job n - 1 only). A case names in ``aims`` the least count of each profile event it
must see, and ``check_flow.py`` prints the counts and fails below them:

==========================  ===========================================================
event                       counted for
==========================  ===========================================================
``bad_before_commit``       a job that ends BAD_PROFILE on a slot that a commit of the
                            trace makes valid later
``decode_after_commit``     a job that decodes with a profile committed in the trace
``refused_live``            a write answered SLVERR because a job references its slot
``refused_by_bad_profile``  such a write whose slot is held only by jobs that ended
                            BAD_PROFILE and wait for their status beats
``accepted_after_status``   the first write answered OKAY on a slot after a
                            ``refused_live`` refusal there
``refused_committing``      a write answered SLVERR because its slot or, for a commit,
                            another slot is committing
``profile_change``          two jobs in a row on one slot that decode with different
                            profiles
==========================  ===========================================================

A directed case can aim abort marks at a read timer, in ``mark_aims``. Each aim
names a job of the plan, a step and the number of cycles from the timer expiry of
that read to the job's first abort mark. ``check_flow.py`` prints the mark, the expiry
and the cycles in which the read loads, and it fails the case unless the mark falls
that many cycles from the expiry while the read loads. For a job marked before its
limit, which takes no turn, the expiry is the cycle in which it reaches the limit. The expiry depends on every
freeze of the timer, which no port shows, so the script alone could not tell a case
that drifted off its race.

A directed case can aim one event of a read at another, in ``event_aims``. Each aim
names a job of the plan, a step, the event, the base event and the cycles between them.
The events are the job's first abort mark, its first error response at that step, the
beat that shows an input error of the read and the read timer's expiry. An aim can also
name whether the read loads in the cycle of the event and the cycle of the job's end
counted from the base. ``check_flow.py`` prints every aim that is met and fails the
case on any other.

A directed case can also aim single profile writes, in ``write_aims``. Each aim names
a write by its address and its place among the writes to that address in the trace,
the response and the event it is aimed at: the status handshake H of a job of the plan,
with the write executed a given number of cycles after H, a live job of its slot, a commit of its slot, a
commit of another slot, or no commit and no live job. ``check_flow.py`` prints a line
for every aim that is met. It fails the case when a write misses its event, for example
when it executes one cycle off H, while another job of the slot is live or after the
last read that shows the commit busy, and when the model allows the write any other
response than the named one. So a write that drifts to a cycle where the rules allow
either answer cannot pass unnoticed.

A written register value counts from the cycle of the write's BVALID, two cycles after
its acceptance, and the model keeps the enable, both timer limits, the offsets and the
decode settings of every cycle. A request must carry the epoch and offsets of the cycle
before it is first presented. The decodes of a case are computed with its own
``GAMMA``, ``ITER_MAX`` and region tables, so the model fails a decode that finds
other values in the cycle it takes them (the decode start, and the cycle after the
conversion start for the table).

``READ_TIMEOUT`` counts the cycles in which the input neither stalls nor loads a page
of another job. The stalls are the cycles with ``CTRL.enable`` clear, the cycles from
the one after a read completes to C + 143 of its conversion (or to its discard), the
cycle in which a loading read is discarded and the cycle in which a short read ends
INPUT_ERROR. A page loads from the cycle after the
block takes its first beat (that cycle too for strobe 0) to the cycle of its last
beat, or of the end of its job. None of this shows at the ports while the input
register is empty, but all of it follows from the replay, whose conversion starts in
turn depend on the timers. Discards take turns as well: the input discards one read a
cycle, the converting one first, and the queue of the core one page a cycle, never in
an end decision. The model therefore replays the whole timeline again with the expiry
cycles, conversion starts, page loads and discard cycles of the previous replay, until
they no longer move. Each replay fixes the earliest event that moved, so a trace with
many timeouts takes longer. Most traces settle within five replays, and
``flow_dunlin``, where a ``READ_TIMEOUT`` of 650 ends 14 jobs, takes 45 (3 s). Random
traffic rarely puts an event within a cycle of an expiry, so moving the end of the
conversion stall by one cycle changes no outcome of ``flow_dunlin``, ``flow_grosbeak``
or ``flow_jackdaw``, while leaving out the stall or the page loads fails
``flow_dunlin`` and ``flow_jackdaw``. The cycle
itself is pinned by the directed case ``race_timer_freeze``.

Every counter read is judged against an exact count. A read accepted in cycle A sees
the events of cycle A and earlier: a dropped page or a step-0 page with a live tag in
the cycle in which the block takes its first beat, a dropped or late response in its
handshake, a decode at its start and a timeout in the cycle the job ends. The one
event the model cannot place is the step-0 page with a live tag in ``CNT_PAGE_DROP``,
which the interface calls dropped without saying whether that counter takes it, and
which the job-flow traffic never sends. ``STATUS`` and the ``PACKET`` bit of
``IRQ_STATUS`` are judged the same way at every read.

Replaying the trace of a soak case takes well under a second, and most of the run
time of ``check_flow.py`` is the start-up of galois. The model needs no simulator, so
a changed rule can be tried on the traces of an earlier run with ``check_flow.py
--vectors``.

Cases
-----

The cycle counts are the model's estimate of the traffic phase, from the first input
beat to the last output beat with the output always ready. Setup adds about 100
register accesses and the profile commit, which come to roughly 3,700 cycles.

=======================  ==========================================================  =======
case                     contents                                                    cycles
=======================  ==========================================================  =======
``smoke``                4 codewords at 14 dB                                        3,300
``random``               200 codewords from 11.6 to 14 dB, 34 of them fail,          323,000
                         random gaps and back-pressure
``latency``              40 codewords, 1 to 8 iterations and failures at 10,         62,000
                         no gaps
``back_to_back``         16 codewords with 1 to 7 iterations, odd and even           15,500
``special_stop``         input words that are already valid, success on the last     7,300
                         of 5 iterations, a failure at the limit
``special_itermax0``     ``ITER_MAX`` 0, which runs one iteration                    1,900
``special_ties``         tables of +10 and -10 with both gammas 0, so many values    7,500
                         tie
``special_erasure``      table (0, -16), so every bit that reads 0 is an erasure,    4,200
                         and payload symbols of 15
``special_saturate``     table (31, -32) with gamma_ch 40, so sums reach 63          7,800
``worn``                 8 worn-profile codewords in slot 1, random traffic          8,900
``multistep``            8 codewords with last step 2, finishing at steps 0 to 2     19,300
``stall_example``        8 codewords on the written 6-row profile with a stall of    11,100
                         24 cycles, in slot 2
``short_first_layer``    14 back-to-back codewords, 1 to 5 iterations and a          21,700
                         failure, on a profile whose first layer has degree 3
``eight_row_column``     8 codewords on an 8-row profile with column 0 in every      16,800
                         row, in slot 1
``two_rows``             8 codewords on a 2-row profile, ``ITER_MAX`` 3, three of    3,500
                         them failing, so the same-row hazard is crossed twice
``soft_steps_default``   9 jobs with last step 2, ending at step 0, successes at     32,000
                         steps 1 and 2, FAIL packets at step 2
``soft_steps_worn``      the same on the worn profile in slot 1, searched from 7.8   43,600
                         to 12.8 dB with tables taken at 9.6 dB
``soft_steps_erasure``   last step 1 with step-1 table (24, 0, 0, -24), so both      12,400
                         middle regions are erasures, successes and failures
``worn_latency``         16 worn-profile codewords, 1 to 7 iterations and            28,300
                         failures, no gaps
``all_tags``             32 jobs on tags 0 to 31, ``ITER_MAX`` 2 at step 0, so 31    52,000
                         of them go on to step 1 and 4 to step 2
``back_to_back_held``    24 codewords from 11.0 to 13.4 dB at ``ITER_MAX`` 10, 10    52,000
                         of them fail, no gaps, random back-pressure
``strobes_saturate``     14 codewords with last step 2, tables (31, -32), (31, 10,   46,100
                         -10, -32) and (31, 26, 16, 5, -5, -16, -26, -32), gamma_ch
                         40, random gaps and back-pressure
``strobes_erasure``      the same with tables (0, -16), (24, 0, 0, -24) and (28,     46,700
                         20, 12, 0, 0, -12, -20, -28)
``special_stop_worn``    the worn profile with valid input, success on the last of   6,300
                         4 iterations and a failure at the limit, random traffic
``itermax0_steps``       ``ITER_MAX`` 0 at every step on the worn profile in slot    7,000
                         1, 6 codewords with last step 2 ending at steps 0, 1 and 2
                         after one iteration
``gamma_max``            8 codewords with last step 2 and both gammas 63, so every   31,100
                         symbol missing from a list sits at 63 and all of them fail
                         at step 2
``limit_default``        ``ITER_MAX`` 63 at every step, a codeword at 8 dB that      55,800
                         fails all three steps and one at 12.4 dB
``limit_worn``           the worn profile at ``ITER_MAX`` 63 for steps 0 and 1, a    56,200
                         codeword at 7 dB that fails both and one at 12 dB
=======================  ==========================================================  =======

Every case in this table holds output ready high and has no input gap, so the
testbench checks the first beat of every packet against the timeline, except
``random``, ``worn``, ``back_to_back_held``, the two ``strobes_*`` cases,
``special_stop_worn`` and ``limit_default``. The estimates of multi-step cases leave
out the transfer of the later reads. Note that ``all_tags`` uses every tag but cannot
hold 32 jobs live at once with the current channel model, which sends a requested read
within 16 cycles of the request. The block then keeps only a few jobs in flight.

Tests
-----

``make test-model`` runs the pytest suite in about a minute. It compares the GF
tables of ``rtl/pkg/vy_gf_pkg.sv`` with galois, checks both profiles (column counts,
position rules, no 4-cycle, invertible parity part, encoder output), runs the stall
algorithm on the shipped profiles and on a profile whose even and odd columns are split
over alternate rows, and checks the batched decoder against ``tests/scalar_ref.py``, a
plain Python version written separately. The ECN and check-node comparisons run on
batches of random lists with values in three ranges: 0 to 3 (so many sums tie), 0 to
63, and 30 to 63 (so most sums saturate at 63), with degrees 2 to 18. The scalar
decoder must agree bit for bit on noisy codewords of both profiles, with tied tables
and gammas of 0, with a saturating table (31, -32) and gamma_ch 40, and on a step-1
read. Two more tests check that a codeword decodes the same alone or in a batch with
others that stop at other iterations, and that the batched syndrome agrees with H
times c computed by galois. The schedule tests pin the idle latency and a read whose
last beat meets the end decision that frees its channel page, and the job-flow tests
replay short port traces in which a beat waits in the input register, a read timer is
frozen by a conversion, a page of another job or a cleared enable, a limit written
below the count expires at once, an abort mark falls next to the decode start or the
end decision, a step-0 wait limit expires in the cycle in which the read completes or
one cycle earlier, discards take their turns, a counter read and a ``STATUS`` read
meet their events in the cycle of their acceptance, a ``STATUS`` read, the
``IRQ_STATUS`` PACKET bit and a W1C clear meet the handshake of a status beat, a
step-0 page taken in that cycle still meets a live tag, a ``GAMMA`` or offsets write meets
the cycle in which it is taken, and a request presented before its job was aborted
leaves after a new job has taken the tag. Pages of 2, 71 and 73 beats, a header change
and a strobe out of order end their jobs at the beat that shows the error, which a
status beat one cycle early or late must fail, and the error is also put against an
abort and a step-0 wait limit around that cycle. Another test expects an abort accepted in
cycle a to reach a job created in a + 1 or in a + 2, the cycle of its mark, and not
one created in a + 3. The tests of ``test_abort_load.py`` set an abort mark one cycle
before, in and one cycle after the timer expiry of a loading read, for a step-1 read
timer, a step-0 wait limit and a step-0 page one beat short, and once with the discard
moved a cycle later by a complete read that is discarded first. They put an error
response a cycle before the mark, in it and in the discard cycle, and in the cycle
between a mark and a discard that waits behind a complete read. They put a short page,
a header change and a strobe out of order a cycle before, in and after the mark cycle
of a loading step-1 read, a strobe out of order on the first page, which leaves the
job waiting, next to the mark, and the first beat of another read's page waiting in the
mark cycle, which stays an input stall. They check the outcome, its cycle and the counters, that
the other outcome fails, and that an event aim fails a mark one cycle off. Another puts
a loading job and a waiting job of a higher tag at the same wait limit, with the
loading job marked one cycle before it is reached or in that cycle. The waiting job
must expire in the turn the marked job gives up, or one cycle later, and a
``CNT_TIMEOUT`` read in that cycle that sees the other count fails. One more aborts a
job while its complete step-1 read converts and sends the error response after the
job has ended, which ``CNT_RSP_LATE`` must count. The tests of
``test_flow_timing.py`` work through the examples of
the Interface document for both rules and move E and Q, the port's ready, the number of
jobs that end together, a decode packet that meets a status-only beat and a cancelled
request ahead in the queue, and each one checks that a beat or request one cycle early or
late is reported. They also pin an end decision held behind one and behind two beats
queued at H, a beat that joins the queue while the others go out and one that comes a
cycle after the queue has emptied, which waits for the decode packet, a decision at its
own Y with no packet before it, which still goes first, and 32 beats behind a packet
with ready held high, which leave the next decision at its own Y, and 40 beats
behind a packet, of which the run takes 32 before the decision.

The tests of ``test_meeting_events.py`` put events in one cycle where the Interface
document gives the outcome. A tag's job that ends in the cycle of the response that
would queue its request queues nothing, so another tag's request failed in that cycle
is presented in Q + 3, and in Q + 4 when the job ends one cycle later. An error
response in the handshake cycle of its request is counted as dropped and leaves the
job waiting, and one a cycle later ends it READ_ERROR. A good response in the
handshake cycle leaves the request outstanding, so the tag's next request is never
queued. An error response in the cycle of a strobe out of order, of TLAST on a short
page, or of the first beat of another read's page behind an incomplete read leaves the
job INPUT_ERROR, and one a cycle earlier ends it READ_ERROR. Most of the tests also
check that the other outcome, or a status beat or request one cycle off, fails.

The tests of ``test_register_access.py`` run traces of register accesses alone. They
pin a W1C clear of ``COMMIT_DONE`` accepted in the cycle of a read, one cycle before it
and two cycles before it, check ``COMMIT_ERR`` and the error code of a broken table, a
good commit that follows it, a table read in the cycle of a write and one cycle after,
an entry read that waits behind a commit and holds a write, the bound of that wait,
the response cycles of plain registers, a held write that meets a job creation, and
DECERR on unmapped addresses.

The tests of ``test_register_values.py`` put a ``GAMMA`` read one cycle before a write,
in its cycle and one and two cycles after it, with the B and R responses in either
order, and check the setup's words before any write, the reset values after a reset,
the bits outside the fields of every read-write register, ``ID``, ``ABORT`` and
``PROF_COMMIT``, a read that the case gives no setup word for, and a write and a read
cut off by a reset. Each also checks that the other value fails.

The tests of ``test_profile_slots.py`` put a profile write one cycle before a job's
creation, in it, inside the job's life, at its status handshake and one cycle after,
and check that a job of another slot refuses nothing and that a job that ended
BAD_PROFILE holds its slot until its beat is accepted. They place a commit's end
between the status reads around it, refuse a table write and a commit of another slot
while it runs, keep a slot invalid after the commit of a broken table and give
``PROF_TIMING`` both profiles while a second commit may be ending. On whole traces of
one job they check that a job created before the commit's busy read ends BAD_PROFILE,
one created after its done read decodes, one in between may do either, and one that
finds another profile than the case decodes it with fails, together with the live jobs
of ``PROF_STATUS`` around the creation and a case that aims at an event the trace lacks.
The tests of ``test_write_aims.py`` meet aims at H and H + 1, at a live job, inside a
commit of the same and of another slot and with no commit, and fail a write one cycle
off H, one whose slot has another live job at H, one after the last busy read, one
aimed at no commit that falls inside one and an aim at a write the trace lacks.

Accuracy
--------

``accuracy.py`` measures how much the fixed-point format loses against floating-point
EMS with the same n_m = 6. Both decoders see the same step-2 reads of the default
profile on the lower page (seven strobes at the default offsets, ``ITER_MAX`` 10). The
fixed-point decoder uses the channel's step-2 table at 4 units per nat with both gammas
at 8, the reset values. The floating-point decoder uses the exact region LLRs and
offsets of its own, chosen by a sweep. A frame error is a decode whose payload differs
from the sent one.

The sweep runs the floating-point decoder at 10.0 dB, the SNR point nearest FER 1e-2,
on 1,000 codewords of one fixed seed, so every pair of offsets decodes the same reads.
A coarse grid of 0.5, 1, 2 and 3 nats for each gamma is followed by a fine grid in
steps of 0.25 nats around the best coarse pair. The pair with the fewest frame errors
wins, and ties go to the smaller offsets. The curves then use 2,000 codewords per
point from another seed. The SNR at a frame error rate of 1e-2 is interpolated
linearly in log FER between neighbouring points, and the target is a gap of at most
0.2 dB. ``make accuracy`` runs the whole study on ``ACCURACY_CORES`` worker processes
(4 by default) and writes the results to ``build/accuracy/accuracy.json``. It is not
part of CI. The run below took 35 minutes on 4 workers on a loaded machine.

Frame errors of the sweep, out of 1,000 codewords at 10.0 dB (gamma_ch down,
gamma_c2v across, in nats):

========  ====  ====  ====  ====
coarse    0.5   1     2     3
========  ====  ====  ====  ====
0.5       13    11    16    113
1         12    10    16    112
2         11    8     13    80
3         10    9     12    93
========  ====  ====  ====  ====

========  ====  ====  ====
fine      0.75  1     1.25
========  ====  ====  ====
1.75      10    11    10
2         12    8     8
2.25      10    9     10
========  ====  ====  ====

The best pair is gamma_ch = 2 and gamma_c2v = 1 nats. Only gamma_c2v = 3 is clearly
worse. The other pairs lie within a few frame errors of each other, which is about the
statistical spread of a count near 10, so the sweep finds a good pair rather than
proving an optimum.

========  ================================  =========  =========
SNR (dB)  step-2 table                      FER fixed  FER float
========  ================================  =========  =========
9.6       27, 11, 7, 2, -2, -7, -11, -27    0.0825     0.0370
9.8       28, 12, 7, 2, -2, -7, -12, -28    0.0355     0.0250
10.0      29, 12, 7, 2, -2, -7, -12, -29    0.0130     0.0105
10.2      29, 13, 8, 3, -3, -8, -13, -29    0.0055     0.0040
10.4      30, 14, 8, 3, -3, -8, -14, -30    0.0065     0.0075
========  ================================  =========  =========

FER 1e-2 is reached at 10.06 dB by the fixed-point decoder and at 10.01 dB by the
floating-point one at its best offsets, a gap of 0.05 dB, within the 0.2 dB target.
With 20 to 30 frame errors per point near 1e-2 the spread of each crossing is roughly
0.1 dB. Further from the target the gap is larger. At 9.6 dB the fixed-point decoder
fails more than twice as often, and its curve reaches 3.5e-2 about 0.2 dB later than
the floating-point one. Below 1e-2 both curves flatten near 5e-3, which 2,000
codewords cannot separate from an error floor.
