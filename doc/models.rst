Protocol models
===============

The slice's coherence protocol and tag pipeline, and the SM L1 pipeline, are
checked by three Murphi models in ``model/``, which rumur turns into C
verifiers. ``make model`` generates,
compiles (``-O2 -mcx16``) and runs every configuration below. A run fails when
the verifier reports an error, exits with any other status, or has not
finished after five minutes. The target is not part of CI.

Message protocol model
----------------------

``model/protocol.m`` follows the messages between two L1s and the slice for
two lines. Each L1 holds a copy per line (invalid, untracked, tracked, or
hinted with the age of its victim-fill epoch), at most one outstanding read
and one outstanding store or atomic, and the victim fill it has in flight.
The slice side holds the frames (tag, valid, sector valid, dirty, data
version, sharers, inv pending, mode, busy), one MSHR per frame with its
victim line and target list, the job table (line, SMs to send, SMs to
acknowledge, held store acknowledges), the link credits, the write filters
of the current and previous epoch, and a pending write-back per line.
Invalidations, credit returns, acknowledges, read responses, store
acknowledges and victim fills travel on their own channels and may overtake
one another.

Data are modelled as a version per line that each store or atomic
increments. Every SM keeps a floor per line, raised to the newest
acknowledged store at each acquire and to the SM's own store when that store
is acknowledged. A load must return a version at or above the floor.

A message that the receiving state does not expect stops the run: a read
response for a read that is not waiting, a second invalidation of one SM for
one job, an acknowledge for an SM that the job does not wait for, a credit
above the link depth, and a store acknowledge for a store that is not
waiting.

The model contains the rules that were settled when the architecture was
reviewed:

* A read of a line with a live invalidation job is answered only after the
  job completes, and while inv pending is set it is delivered untracked.
* A miss whose own line has a live job does not read memory until the job
  completes, and a victim fill of such a line is dropped.
* A job-done pass clears inv pending only if no other job for the line is
  live.
* An L1's own store or atomic that meets its outstanding read of the same
  line, or an acquire that meets any outstanding read, makes that read's data
  usable once and not installed.
* A merge adds only SMs that are in neither set of the job.
* The writer stays a sharer only if it already was one.

Each of these rules has a constant (``RULE_*``) so that it can be switched
off to see which check depends on it. The shipped runs keep all of them on.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - A tracked copy, or a tracked read response that will be installed, is
       in the sharer vector of a resident frame holding its line or in the
       to-send or to-acknowledge set of a live job for the line
     - Invariant
   * - A tracked copy is never older than the newest acknowledged store
     - Invariant
   * - Every L1 copy is at or above the SM's floor, so a load hit returns a
       permitted value after any acquire
     - Invariant
   * - A read response that is installed or used is at or above the floor
     - Assertion at the L1
   * - A store acknowledge is released only when no other SM has an
       unacknowledged invalidation of the line
     - Assertion at release
   * - A store or atomic is performed on the newest version (no lost update)
     - Assertion
   * - No frame is refilled while a job for its previous line has an
       unacknowledged invalidation
     - Assertion at the fill
   * - An accepted victim fill carries the newest version
     - Assertion
   * - A valid sector holds the newest version, a clean one equals memory,
       and memory holds the newest version of a line that the slice does not
       hold
     - Invariants
   * - No two frames hold one line, and credits are conserved
     - Invariants
   * - From every state, a state is reachable in which every read and store
       has completed, and one in which the job table and the MSHRs are empty
     - Liveness

Configurations
~~~~~~~~~~~~~~

Every configuration has 2 SMs, 2 lines, 2 job entries, 1 link credit and at
most 2 stores per line. ``REQUESTS`` bounds the number of reads, stores and
atomics issued by both SMs together in one run, which is what keeps the
state count finite enough to finish. Acquires, silent drops, victim fills,
epoch advances and mode changes are not bounded.

.. list-table::
   :header-rows: 1

   * - Run
     - Frames
     - Requests
     - Victim fills and epochs
     - Atomics
   * - ``protocol-tracking``
     - 1
     - 4
     - no
     - yes
   * - ``protocol-victim``
     - 1
     - 3
     - yes
     - no
   * - ``protocol-frames``
     - 2
     - 3
     - no
     - yes
   * - ``protocol-frames-victim``
     - 2
     - 3
     - yes
     - no

With one frame a line that has just been evicted can only come back into the
same frame, so a refetch into another frame while the eviction job is still
live is reached only by the two-frame runs. Victim fills and atomics are not
combined in one run, and four requests with victim fills did not finish
within five minutes.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* A line is a single sector, and a store writes all of it.
* Each SM has one request in the request channel, one outstanding read and
  one outstanding store or atomic. Histories longer than the request bound
  are not covered.
* Token buckets and budgets appear only as an arbitrary delay before an
  invalidation is sent. The low-budget victim preference is covered by the
  free choice of victim.
* The region monitor is replaced by a free choice of mode whenever the
  frame has no sharers and no inv pending.
* Epochs are represented by the number of advances seen (0, 1, or 2 and
  more), so the wrap of the two-bit epoch is not modelled. A hinted read
  response ages in flight like a hinted copy, which holds while the response
  reaches its L1 within three epoch advances.
* The memory read and the fill-done pass are one step, and the write-back
  buffer and write tracker are a pending write per line.
* Atomics are stores that drop the L1's own copy first. Their result values,
  system scope, CTA scope, AXI errors, fill errors and reset are not
  modelled.
* The need for the rule that a read waits for a live job on its line cannot
  be shown with two SMs, because the case it prevents needs a third SM that
  observes the value before the store is acknowledged. The rule is kept in
  the model and the checks pass with it.
* Liveness is checked as reachability of completion from every state, not
  under a fairness assumption.

Tag pipeline model
------------------

``model/pipeline.m`` steps the tag pipeline one clock edge at a time for one
set. Two SMs send two requests each (read or store) to two lines, and the set
has one frame, so every miss on the other line evicts. The model contains:

* the ingress output register T0, where a new request gets its sequence
  number in issue order, the cycle T1 in which the tag pipeline accepts one
  operation (from the MSHR, a job-done pass or T0) and reads the tag RAM
  without a register of its own, and the registers T2 to T4, with the tag RAM
  written from T4 and a same-edge read that returns the old word;
* the T2 compare on a word forwarded from the T4 register, then from the
  register of the word written in the previous cycle, then from the RAM, and
  T3 taking the word from the T4 register whenever it holds one;
* the one-cycle hold of T2 when T3 retags a way of its set, during which T1
  accepts nothing;
* the MSHR CAM compared in T2, corrected at T3 for the allocation now in T4
  and confirmed against the live entry;
* MSHR allocation, either with the victim retagged and marked busy or, for a
  store that misses the store sector of a resident line, on that frame with
  its sharers kept. Targets are appended while the entry is open, the memory
  read waits until the live jobs of the victim line and of the own line have
  been freed, the fill-done pass makes the line whole and serves the read
  targets ahead of the first store, and the remaining targets are injected
  one per cycle;
* exposed stores. A store that misses the store sector of a resident line
  that another SM tracks makes an allocation without a target and waits with
  ``WaitFill``. A store that meets the open MSHR of its line while the line
  is resident with another sharer, or while the MSHR holds a read target of
  another SM, waits with ``WaitFill`` and is not appended. Other stores are
  appended or allocate as before;
* the job table of the back-invalidation unit: line, store or eviction job,
  whether the job is counted, the SMs still to be sent an invalidation and
  the SMs still to acknowledge one. Jobs are created and merged at T3 as the
  microarchitecture lists, a merge adds only SMs that are in neither set, a
  dead job is freed on the next edge and broadcast on ``job_done``, and a
  freed index stays out of use for four cycles. An eviction job counts
  against its class until its index is back in use, and that retirement is
  the unblock of a freed eviction job;
* the job lookup in T2, corrected at T3 for a store job created by the
  operation in T4 and confirmed live, and the exact victim lookup at T3;
* inv pending, set by a store job and cleared by the job-done pass when the
  line has no live job;
* held responses, with store slots covered by the issue credits and read
  slots taken at T3. A read slot is released after its job was freed, and a
  store slot after the job's index is back in use, which returns its credit;
* the issue credits, taken at T3 from the registered count only by a store
  that is performed and held on a job. Targets carry none. An admitted store
  that finds no credit waits with ``WaitCredit``;
* the invalidation sender of each SM: its tokens, its link credits, and the
  unsent invalidations of counted jobs. A store that would be held on a job
  needs the admission of every other sharer of its line, from the registered
  flag, or from the flag that asks for two tokens and two link credits when
  the counted command of the previous cycle named that SM. A refused store
  waits with ``WaitSm`` and sets the SM's ``want``. An eviction merge into a
  counted job needs the same admission and waits with ``WaitEvictJob``. One
  invalidation is sent per SM and edge, from a counted job when one has an
  unsent invalidation, otherwise from an eviction job while the registered
  lock is set and a token beyond the counted invalidations is left. The lock
  is set for the next cycle when an eviction job has an unsent invalidation
  to the SM, a link credit is left, and the tokens exceed the counted
  invalidations by one more than ``want``. T3 admits no store for an SM
  whose lock is set. At a window boundary the tokens are refilled to
  ``BUDGET``, and ``want`` becomes true only when a store was refused for
  the SM in the window that ended and none was admitted;
* the shared replay queue with the replay reasons, the registered
  ``replay_waiting`` and ``evict_waiting`` flags, the arbiter mask for SMs
  whose head request matches a queued line, the issue limit that keeps free
  shared entries for every request between T0 and T3, and the unblock pulse
  with its four-cycle window. Unblock comes from the freed MSHR, a released
  read slot, a retired eviction job, and one cycle after a replayed request
  leaves T3 without being replayed again;
* the hold queue, which takes ``WaitReadHold``, ``WaitEvictJob``,
  ``WaitCredit``, ``WaitSm`` and ``WaitFill``, and ``WaitOrder`` behind an
  entry of its line. Its entries are released together by a released read
  slot, a retired eviction job, a freed job, a credit returned while the
  count is zero, a blocked flag that falls, a window boundary, and the
  fill-done pass of a line that a ``WaitFill`` entry waits for. The head
  leaves after the shared head and only while the issue limit holds. An SM is
  not issued while ``LIVE_OPS`` of its requests are live;
* the order compares of the microarchitecture (Replay queue): at T2 against
  the entries of both queues valid in that cycle and against T0, registered
  for T3, and at T3 against the request in T4 when that request was
  replayed. A queue entry leaves for T0 only when T0 is empty or accepted by
  T1.

Each L1 is reduced to the tracked copy of each line, with its data version
and the frame that delivered it. The L1 takes an invalidation at any time
after it was sent, drops its copy, and acknowledges it and returns the link
credit in the same step. Every store increments the version of its line and
updates the copy of its writer. A response leaves the slice at T3, or when
its held slot is released.

.. list-table::
   :header-rows: 1

   * - Run
     - Ways, lines
     - Requests
     - Issue credits, targets
     - Replay entries
     - Budget, link credits
     - Start
     - Environment
   * - ``pipeline``
     - 1, 2
     - 2 per SM
     - 1, 2
     - 2
     - 1, 1
     - Empty set
     - None
   * - ``pipeline-stuck``
     - 1, 2
     - 2 per SM
     - 1, 2
     - 2
     - 1, 1
     - Empty set
     - One SM's tokens stop being refilled
   * - ``pipeline-targets``
     - 1, 2
     - 2 per SM
     - 2, 3
     - 2
     - 1, 1
     - Empty set
     - None
   * - ``pipeline-replays``
     - 1, 2
     - 2 per SM
     - 1, 2
     - 3
     - 1, 1
     - Empty set
     - None
   * - ``pipeline-partial``
     - 1, 2
     - 3 in all
     - 1, 2
     - 2
     - 1, 1
     - Line 0 tracked by one SM, without its store sector
     - None
   * - ``pipeline-ways``
     - 2, 2
     - 3 in all
     - 2, 2
     - 2
     - 2, 2
     - Both lines tracked by one SM, which may have spent a token
     - None
   * - ``pipeline-evictions``
     - 1, 2
     - 3 in all
     - 1, 2
     - 2
     - 1, 1
     - Line 0 tracked by one SM
     - One eviction job of another set

Every run has 2 SMs, 1 MSHR, 1 eviction job, 2 read slots, 4 hold queue
entries and ``LIVE_OPS`` of 2. The job table holds the issue credits and the
eviction jobs, and the held responses the issue credits and the read slots.
The SMs are a scalarset, so the verifier keeps one state of each pair that
differs only by swapping the two SMs. The read-slot offers are scaled down
with the table. A request takes a read slot only while both are free (the
design asks for eight of sixteen), and a read target leaves the MSHR only
while one is free (four of sixteen). The issue limit keeps as many requests
between T0 and T3 as there are free shared entries, so only
``pipeline-replays`` has three requests in flight at once.

``LIVE_OPS`` and the hold queue are scaled as the requests are: the design's
``SmLiveOps`` of four per SM becomes the two requests of an SM. An SM is
therefore never held at its port by the limit, and the check that an SM with
a waiting request still issues its other requests is made by the assertion
at the arbiter and the progress check of ``pipeline-stuck``.

A window boundary can come at any edge at which it changes a token count, a
window record, ``want`` or the mark that the window owes stores a token. A
boundary that changes none of them would only release the hold queue, and a
release at any time would hide every missing wake. The three runs with
three requests start with tracked lines, which stand for reads made earlier,
so that the requests are left for the stores that meet them. In
``pipeline-evictions`` the eviction job of another set can start only while
a store of the other SM waits in the hold queue, refused for the tracking
SM, which is when it competes with that store for the tokens. An eviction
that could start at any time made the run too large to finish.

In ``pipeline-stuck`` the tokens of one SM are no longer refilled once that
SM has spent them, so the SM stays throttled for the rest of the run. The
liveness check is replaced by the progress check below.

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - The word used at T3 equals the reference word (no lost update), and
       the hit and way found in T2 equal a compare on the reference word
     - Assertions at T3
   * - The corrected and confirmed CAM result equals the live MSHR table, and
       the corrected and confirmed job lookup equals the live job table
     - Assertions at T3
   * - Each SM's requests to one line are performed in acceptance order, no
       request is performed twice, and every request is answered exactly once
       after it was performed
     - Assertions at every perform and answer
   * - A tracked copy is in the sharer vector of the frame that delivered it
       while that frame holds its line, or is waited for by a job of the line
     - Invariant
   * - A tracked copy is never older than a value that a read has returned
       or that an acknowledged store has written
     - Invariant
   * - No SM is both a sharer of a line and waited for by a job of that line
     - Invariant
   * - A resident line that is not busy and has a live job has inv pending
     - Invariant
   * - No memory read is issued for a line with a live job, and no frame is
       refilled while it has delivered a copy that is still valid and not
       tracked in it
     - Assertions at the memory read
   * - A fill-done pass and a read target meet no live job of their line,
       and a store target is never held on a job
     - Assertions at T3
   * - The job table, the held responses and both queues never overflow
     - Assertions
   * - A store holds a credit only in a held slot, every held store has its
       credit, and the free, returning and held credits add up to the issue
       credits
     - Invariants and an assertion at release
   * - A request in either queue holds no credit and has not been performed,
       so no store or atomic that waits (``WaitSm``, ``WaitCredit``,
       ``WaitFill``) holds a credit, a job or a held response
     - Invariant
   * - A store waits with ``WaitCredit`` or ``WaitSm`` only when, on the
       reference word and job table, it would create or merge into a job, and
       with ``WaitFill`` only when it is exposed. Stores and eviction merges
       merge only into counted jobs
     - Assertions at T3
   * - Every SM has at least as many tokens as unsent invalidations of
       counted jobs
     - Assertion after every edge
   * - In a window that follows one in which a store was refused for an SM and
       none was admitted, an eviction invalidation to that SM leaves it a
       token
     - Assertion at every eviction send
   * - An SM with a request at its port that is not masked and fewer than
       ``LIVE_OPS`` requests live is offered to the arbiter
     - Assertion at every edge
   * - A busy frame is never chosen as victim, no two ways hold one line, and
       a busy frame is owned by the MSHR
     - Assertion and invariants
   * - From every state, a state is reachable in which every request issued
       so far has been answered and the MSHR, the job table and the held
       responses are empty
     - Liveness
   * - While SM b gets no tokens, from every state a state is reachable in
       which every issued request has been answered, except those that need
       b (next paragraph)
     - Liveness in ``pipeline-stuck``

The liveness goal names only the requests issued so far, which is as strong
as naming all of them, because it is checked from every state, including
those after the last request was issued. It keeps the paths to the goal
short, and the check fast.

A request needs the throttled SM b when a job of its line still has to send
b an invalidation, when it is a store of another SM to a line that b tracks,
or when a hold queue entry of its line needs b. A request also needs b when
an earlier request of its SM to the same line needs b and has not been
performed. Every request is excused when the MSHR waits for a job that still
has to send b an invalidation, or when every frame that is not busy holds a
line that b tracks and that has a live job, because a miss then needs b's
admission to merge its eviction. A request is not excused because an earlier
request of its SM to another line waits.

Cover points make sure that the runs reach the new paths and the old ones:
a read held or replayed for a read slot, store jobs created at a hit, stores
merged into a live job, eviction jobs created and merged, a store job
created while a freed index waits out its four cycles, order replays by the
T2 compares and by the T3 compare with T4, performed order replays, a
job-done pass that clears inv pending, a store that waits for a credit, a
store appended as a target and one performed as a target, a store that
allocates on a resident line, each of the three kinds of exposed store and
an exposed store performed later, a store refused for an SM and a refused
store performed later, a store refused for the command in T4 alone, a store
admitted for an SM named by the command in T4, a store refused during an
eviction's turn, an eviction invalidation sent under the lock, and a request
issued while another request of its SM waits. A cover that is never hit
fails the run, and the verifier then skips the liveness check, so each run
drops the covers that it cannot reach (``model/model.mk``), and a run with a
rule switched off drops the covers that the rule makes unreachable.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* With one MSHR and one frame, the memory read of an MSHR waits for the job
  of its victim, so at most one eviction job of the set is live and the
  eviction class runs out only while a freed eviction job waits out its four
  cycles. The renewed victim choice after a ``WaitEvictJob`` replay and a
  miss that waits for a live job of its own line need two MSHRs.
* With one frame, two lines are never tracked at once, so two stores in a
  row that name the same SM, and a store that meets an eviction of the same
  SM's other line, need ``pipeline-ways`` or the eviction of another set in
  ``pipeline-evictions``. ``pipeline-ways`` has two frames and two lines,
  both resident, so nothing misses in it.
* An eviction merge refused for budget needs the writer of a live store job
  to be throttled itself, which takes five requests, and no run reaches it.
* The registered offers (``alloc_ok``, ``job_ok``, ``evict_job_ok``,
  ``read_hold_ok``, ``target_hold_ok``) are replaced by the live counts with
  the thresholds above. The issue limit counts the requests in T2 and T3,
  the one replayed on that edge and the one entering T0.
* The release of ``WaitPool`` entries by count is not modelled.
* The MSHR status that an exposed store is tested against (``read_any``,
  ``read_sm``, ``read_many``) is taken from the MSHR as it stands, so the
  registered status and its correction for the append of the previous
  cycle are not modelled.
* An unblock or a hold release makes the waiting entries ready at the edge
  of the event that causes it. The hold queue has no window after a
  release, because every release of the model comes on the edge on which a
  T3 decision that missed it is written.
* An L1 returns its link credit with its acknowledge, and the invalidation
  of a command can be sent one cycle earlier than in the design, which
  changes neither the difference of tokens and counted invalidations nor
  that of link credits and counted invalidations. Two job-done passes of one
  line that wait for T1 together are one pass.
* Window lengths are not modelled, and ``BUDGET`` does not change at a
  boundary. A boundary on the edge of a send refills the tokens after it.
* There is at most one eviction of another set in a run, only in
  ``pipeline-evictions``, and only while a refused store waits. A store
  that meets such an eviction on its first pass through T3 is not reached,
  but the store that comes back after its refusal meets the same race.
* Write-back buffer, write tracker, data banks, the pipeline freeze, victim
  fills, modes, epochs, masks, atomics, fill errors (and with them the
  failed-fill mark of a ``WaitFill`` store) and system scope are not
  modelled. A line has two sectors, the one that reads use and the one that
  stores write, and a fill makes both valid.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``protocol-tracking``
     - 949,045
     - 5,943,838
     - 70 s
     - No error
   * - ``protocol-victim``
     - 317,336
     - 2,140,799
     - 22 s
     - No error
   * - ``protocol-frames``
     - 203,904
     - 1,140,278
     - 15 s
     - No error
   * - ``protocol-frames-victim``
     - 1,254,758
     - 8,833,388
     - 86 s
     - No error
   * - ``pipeline``
     - 1,692,571
     - 3,374,755
     - 173 s
     - No error, every cover hit, liveness proved
   * - ``pipeline-stuck``
     - 2,627,835
     - 5,811,485
     - 135 s
     - No error, every cover hit, progress proved
   * - ``pipeline-targets``
     - 1,704,793
     - 3,400,693
     - 195 s
     - No error, every cover hit, liveness proved
   * - ``pipeline-replays``
     - 1,827,281
     - 3,590,857
     - 188 s
     - No error, every cover hit, liveness proved
   * - ``pipeline-partial``
     - 626,163
     - 1,332,727
     - 66 s
     - No error, every cover hit, liveness proved
   * - ``pipeline-ways``
     - 237,044
     - 956,830
     - 38 s
     - No error, every cover hit, liveness proved
   * - ``pipeline-evictions``
     - 598,846
     - 1,295,108
     - 58 s
     - No error, every cover hit, liveness proved

The times of the protocol runs are those of one ``make model`` run with three
verifier threads (``--threads 3`` added to ``MODEL_RUMUR_FLAGS``) on an
8-core machine that other jobs shared. The protocol model has not changed
since, and those runs were not repeated. The pipeline runs were made after
the change of the issue credits, the admission and the port, one at a time
with two verifier threads (``--threads 2``) at lowered priority on the same
kind of machine, whose load from other jobs was between 6 and 18, and each
took another 40 to 50 s to generate and compile. In the larger runs the
liveness proof after the search takes most of the time. A first form of
``pipeline-evictions``, in which the eviction of another set could start
while a store of the other SM to a tracked line was not yet performed, found
no error with 2,638,680 states but took 299 s, so the run was cut down to
the form above.

Each rule was also switched off in turn, in the configuration where it can
be reached. The pipeline runs with a rule switched off drop every cover, so
that only a property can fail them.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Run
     - Result
   * - Own store, atomic or acquire makes the outstanding read usable once
     - ``protocol-tracking``
     - Fails: a stale tracked copy (case 2 below)
   * - Read waits for a live job on its line
     - ``protocol-tracking``
     - No error at this size (see above)
   * - Miss waits for a live job on its own line
     - ``protocol-tracking``, ``protocol-frames``
     - No error. With one frame the state count does not change
   * - Job-done checks for another live job
     - ``protocol-tracking``, ``protocol-frames``
     - No error. With two frames the state count does not change
   * - Writer stays a sharer only if it already was one
     - ``protocol-tracking``
     - No error, with 2.6 times the states
   * - T2 compare with T0 (``RULE_T2_ORDER``)
     - ``pipeline``
     - Fails after 40,623 states: a request is performed ahead of an older
       request of its SM to the same line. The first version of the model
       failed in the timing of case 5 below
   * - T3 compare with a replayed request in T4 (``RULE_T4_ORDER``)
     - ``pipeline-replays``
     - Fails after 161,406 states, as above. The first version of the model
       failed as follows: SM 0 reads line A twice, one cycle apart. The first
       read is replayed at T3 only because ``replay_waiting`` is set, while
       the ``WaitMshr`` entry that set it has just left the queue. The flag
       is clear in the next cycle, so the second read, compared at T2 before
       the first was queued, allocates the free MSHR and is performed first
   * - Unblock after a replayed request leaves T3 (``RULE_ORDER_UNBLOCK``)
     - ``pipeline-replays``
     - Reports, after the search of 1,301,373 states, a state from which not
       every request can be answered
   * - A credit returned while the count is zero releases the hold queue
       (``RULE_CREDIT_RELEASE``)
     - ``pipeline-replays``
     - Reports, after the search of 1,826,843 states, a state from which not
       every request can be answered
   * - A falling blocked flag releases the hold queue
       (``RULE_UNBLOCKED_RELEASE``)
     - ``pipeline``
     - No error, with 1,692,571 states, and none in ``pipeline-ways``. With
       one token per window an SM that was sent an invalidation is admitted
       again only after a boundary, whose wake releases the store, and in
       ``pipeline-ways`` the job-done wake comes as well. With the boundary
       wake also switched off, ``pipeline`` reports after the search of
       1,664,193 states a state from which not every request can be answered
   * - A job that dies releases the hold queue (``RULE_JOB_DONE_WAKE``)
     - ``pipeline``
     - No error, with 1,695,065 states. With one token and one link credit the
       falling blocked flag, the boundary and the other wakes release every
       store that a dying job would
   * - The flag that asks for two tokens and two link credits for an SM
       named by the counted command in T4 (``RULE_T4_ADMIT``)
     - ``pipeline-ways``
     - Fails after 10,194 states on the token check: SM 0 tracks both lines
       and has one token left, SM 1 stores to both in consecutive cycles, and
       the second store is admitted on the token that the first one counts
       on
   * - Evictions send only under the registered lock (``RULE_EVICT_LOCK``)
     - ``pipeline-evictions``
     - Fails after 44,396 states on the assertion at the eviction send,
       because without the lock the token kept for refused stores goes too.
       With that assertion removed, it fails after 47,133 states on the
       token check: SM 1's store to line B, refused for SM 0, is released at
       a window boundary and admitted in the cycle in which an eviction of
       another set is sent to SM 0 with the same token
   * - ``want`` leaves a token to refused stores (``RULE_STORE_WANT``)
     - ``pipeline-evictions``
     - Fails after 46,291 states on the assertion at the eviction send: SM
       0's store to line B is refused for SM 1 in the last cycle of a
       window, and in the next window an eviction of another set takes SM
       1's only token
   * - The fill-done pass of its line releases a ``WaitFill`` entry
       (``RULE_FILL_END_WAKE``)
     - ``pipeline``
     - Reports, after the search of 1,720,725 states, a state from which
       not every request can be answered: SM 1's store to line B meets the
       miss of SM 0's read of B and waits for the fill, and no other wake
       comes after the fill
   * - A window boundary releases the hold queue (``RULE_BOUNDARY_WAKE``)
     - ``pipeline-ways``
     - No error, with 236,216 states. A store refused for the command in T4
       alone, in the cycle of a boundary that refills its SM, sees no
       falling edge of the blocked flag, but the job of that command dies
       later and its ``job_done`` releases the store. With the job-done wake
       also switched off, the run reports after the search of 238,180 states
       a state from which not every request can be answered. With one token
       and one link credit, as in the other runs, such a store always sees
       the flag of its SM fall later
   * - An SM with a waiting request is still issued (``RULE_PORT_LIVE``
       switched off skips such an SM, as before the change)
     - ``pipeline-stuck``
     - Fails after 29,893 states on the assertion at the arbiter. With that
       assertion removed, the progress check reports, after the search of
       2,610,975 states, a state from which SM 0's read of line B is never
       answered: SM 0's store to line A meets SM 1's read miss of A and waits
       for the fill, after which it waits for SM 1, whose tokens are no
       longer refilled, and the read waits at the port behind it

The liveness checks of the model before the change of the issue credits were
also shown to fail. With the unblock of a freed MSHR removed, ``pipeline``
reported a state from which not every request can be answered. That was not
repeated.

Case 7 below was found by a one-off form of ``pipeline-evictions`` with
``BUDGET`` = 2, two link credits, two eviction jobs, up to three evictions of
other sets, one request and a start in which the tracking SM may have spent
its tokens. It fails after 360 states on the assertion at the eviction send.
With ``SEND_KEEPS_WANT`` set, the same run finds no error and proves
liveness, with 25,622 states. A form with two requests, in which the
evictions could start while a store was not yet performed, did not finish
within 300 s, so the changed send is checked only with one request. The
model computes the lock from the tokens before the send of the cycle, where
the RTL computes it from the tokens after that send, so in the RTL an
eviction sent under the lock always leaves the token owed to stores, as
``SEND_KEEPS_WANT`` does (see Relation to the RTL).

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - What the specification or design says now
   * - 1. SMs 0 and 1 hold line X tracked. SM 1 stores to X, which creates a
       job for SM 0 and holds the acknowledge. SM 0 misses on line Y, which
       evicts X from its frame and starts an eviction job for SM 1, the
       remaining sharer. SM 0 then acknowledges the first job.
     - The store acknowledge is released while SM 1's own copy of X is still
       being invalidated by the eviction job. The check had required every
       invalidation of the line to be acknowledged.
     - A store or atomic acknowledge waits only for the invalidations of the
       other SMs' copies. An invalidation of the writer's own copy, which
       holds the writer's data, does not hold it back.
   * - 2. With the own-read rule switched off: SM 1 reads X, which is
       delivered tracked and adds SM 1 as a sharer. Before the response
       arrives, SM 1 stores to X. It has no other sharer and is acknowledged
       at once. The older read response then arrives.
     - The L1 installs the old data as a tracked copy, which survives every
       later acquire.
     - The L1 rule stands: an own store or atomic that meets an outstanding
       read of the same line, or an acquire that meets any outstanding read,
       makes that read's data usable once and not installed.
   * - 3. Pipeline. The MSHR holds line B. SM 1 stores to absent line A and
       is replayed because no MSHR is free. SM 1's read of A is issued while
       the store is still between T1 and T3, so the arbiter mask does not
       see it. The MSHR is freed, and on that edge the store leaves the
       replay queue for T1 while the read reaches T3.
     - The read finds no older entry for A in the replay queue, allocates
       the MSHR and is performed before the store.
     - The queue compare is made at T2 against the entries valid in that
       cycle, including one that leaves at its end, and is registered for T3.
       A request replayed at T3 after that compare is caught by the T3
       compare with T4 (Replay queue).
   * - 4. Pipeline, first form of the fix for case 3, comparing the requests
       in T1 and T2 of any SM. No MSHR is busy. SM 1's read of absent line A
       reaches T3 while SM 0's store to A, which entered its SM queue first
       but was arbitrated later, is in T1 or T2. The read is replayed behind
       the older store, and the store is replayed as a new request that
       needs an allocation while the queue is not empty. The unblock window
       has closed.
     - No MSHR is busy, so no unblock pulse ever comes and both requests
       wait forever (liveness failure).
     - Sequence numbers are given in issue order at T0, so an older request
       is behind a younger one only after a replay, and the compare covers
       every SM. An unblock pulse follows one cycle after a replayed request
       leaves T3 without being replayed again.
   * - 5. Pipeline, with an earlier register placement: a T1 register
       between T0 and T2, the queue compared at T3 and T2 compared with T0.
       SM 0 stores to line A and then reads it. The store reaches T3
       while the MSHR of A is closed, with the fill-done pass of A in T1, and
       is replayed. The read enters T0 on that edge and follows the
       fill-done pass, which frees the MSHR on the edge on which the read
       enters T2. The store is ready from that edge, and it leaves the queue
       for T0 on the next one, on which the read moves to T3.
     - The read finds no older entry in the queue, and its T2 compare was
       made while T0 was empty. It is performed before the store and does
       not return the stored value.
     - The design compares the queue at T2, so the read is replayed because
       the store is still queued in the cycle the read spends in T2. Without
       the T1 register the read reaches T2 one cycle earlier, while the store
       enters T0, and the T2 compare with T0 replays it. The model finds this
       timing when that compare is switched off.
   * - 6. Pipeline, with the register placement of case 5 and a T3 compare
       with T0 added. SM 0 reads line A twice. The first read is replayed at
       a closed MSHR on the edge on which the second enters T0, and it is
       ready at once because an unblock came within the last four cycles. On
       the next edge the first read leaves the queue for T0 while the second
       moves to T1.
     - The two reads then travel one stage apart, and neither the T2 compare
       with T0 nor the T3 compare with T0 sees them. The second read is
       performed first.
     - Without a T1 register a replay entry enters T0 only on an edge on
       which T1 accepts the request in T0. The second read is then in T2 with
       the first in T0, and the T2 compare with T0 replays it. Two requests
       cannot travel one stage apart between T0 and T2.
   * - 7. Pipeline, in a one-off run of ``pipeline-evictions`` with
       ``BUDGET`` = 2, two link credits, two eviction jobs, up to three
       evictions of other sets and one request, from a start in which SM 0
       has spent both its tokens. SM 1 stores to line A, which SM 0 tracks,
       and is refused in the last cycle of the window, so the next window
       owes stores a token of SM 0. In it two evictions of other sets wait to
       invalidate SM 0. The first takes the lock with two tokens and is sent.
       The lock for the next cycle was computed from the tokens before that
       send, so it stays set, and the second eviction is sent with the last
       token.
     - Evictions spend every token of a window that owes stores one, and the
       store is refused again. While two eviction invalidations to the SM
       come in every window, stores to its lines are never admitted.
     - The RTL computes the lock of the next cycle after the send of the
       present one, so the second eviction finds no lock. The model's form
       with ``SEND_KEEPS_WANT`` passes, with liveness, and
       ``model_ce7_owed_token`` checks the case at the ports.

Decisions made in the models
----------------------------

These choices were made where the architecture was silent. They must be
stated in the interface specification or the microarchitecture document.

* An accepted victim fill leaves the sector clean. Memory already holds the
  same value, because a dirty line is written back before its fill is
  accepted.
* A victim fill into a free frame or a clean victim takes the mode of its
  region. The model starts it exclusive and lets the mode change freely.
* A read served by the fill-done pass or by a target replay in an exclusive
  line carries the victim-fill hint, but the sector stays valid in the L2,
  so that no target bounces.
* A read target that meets a live job on its line waits for the job like a
  read at T3, and is delivered untracked while inv pending is set. In the
  pipeline model no target meets a live job, because no store that could
  need one is queued on a miss (assertions at T3).
* A held store slot is released, and its credit returned, when its job's
  index is back in use, and an eviction job counts against its class until
  then, as in the RTL. Otherwise a credit taken at T3 in the cycle after its
  return could find no free job index, because the freed one still waits
  out its four cycles.
* A replay queue entry written while the unblock window is open may leave
  the queue on the next edge.
* ``replay_waiting`` and ``evict_waiting`` show the queue as it was in the
  previous cycle.
* A store takes its issue credit at T3 only when it is performed and held on
  a job, and returns it when its held slot is released.
* A store that waits for an SM or for a fill holds back every later request
  to its line from every SM, through the order compare, so reads of the line
  wait as they would for the job the store would have made.
* A store that T3 sends to wait for an SM whose blocked flag falls in the
  same cycle is released on that edge and decides again.
* T3 reports on ``refused_o`` the SMs that a refused eviction merge could
  not get, as for a store, so such a refusal also sets ``want``. An admitted
  eviction merge counts as a store admitted for the SMs that it names.
* On the edge of a window boundary, the tokens are refilled after the send
  of that edge, and the T3 decision of that edge belongs to the window that
  ends.
* The invalidations of counted jobs to one SM are sent from the lowest job
  index first.
* The L1 compares a hinted response's epoch with the current one when the
  response arrives, and installs it untracked when it is two or more
  advances old.

Tests from the models
---------------------

Each case above becomes a top-level test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - Store acknowledge with own copy under eviction
       (``model_ce1_writer_own_copy``)
     - Case 1, with SM 0's acknowledge delayed until the eviction
       invalidation of SM 1 has been sent and not acknowledged
     - SM 1's store acknowledge arrives after SM 0's acknowledge, and every
       later load of X returns the stored value. Whether it also waits for
       SM 1's own acknowledge is left open by the interface specification,
       so the test reports that order without checking it
   * - Own store meets outstanding read (``model_ce2_own_store_meets_read``,
       ``model_ce2_own_atomic_meets_read``)
     - Case 2, with the read response delayed behind the store acknowledge,
       then an acquire and a load of X on SM 1
     - The load after the acquire returns the stored value. The same with an
       atomic and with an acquire in place of the store
   * - Replayed store behind its own read (``model_ce3_replay_overtake``)
     - Case 3 at the top level: every MSHR busy, SM 1 stores and then reads
       an absent line, with the read issued before the store is replayed and
       an MSHR freed as the store re-enters
     - The read returns the stored value
   * - Same-line requests of two SMs arbitrated out of arrival order
       (``model_ce4_cross_sm_replay``)
     - Case 4: SM 0 and then SM 1 queue a store and a read of one absent
       line, SM 1 is arbitrated first, and no MSHR is busy
     - Both requests complete
   * - Replay that leaves the queue as a younger request of its SM reaches
       T3 (``model_ce5_younger_at_t3``), or leaves T0
       (``model_ce6_younger_at_t1``)
     - Cases 5 and 6 at the top level. SM 0 misses on line A and its last
       beat is held, as are the last beats of six other lines missed by
       other SMs. The other fills end two cycles apart around the end of
       A's, so that unblocks come often. SM 1 sends a full store and then a
       read of A one to three cycles later (case 5), or a read and then a
       full store zero to three cycles later (case 6). The first request is
       placed from 8 cycles before to 8 cycles after the release of A's last
       beat, three times over, and further passes are aimed at the offsets
       not yet reached. In case 6 a
       store takes the place of the model's second read, because the order
       of two reads cannot be seen at the ports
     - The read returns the store in case 5 and A as filled in case 6, and a
       load after an acquire returns the store. The first request must have
       been accepted at every offset from 4 cycles before to 3 cycles after
       the last beat. Whether it was replayed cannot be seen at the ports
   * - Evictions of two sets against a refused store
       (``model_ce7_owed_token``)
     - Case 7 at the top level: ``BUDGET`` = 2 and a short window. SM 0
       tracks line A, and SM 1 stores to A while misses in two other sets
       evict lines that SM 0 tracks, two in each window, their invalidations
       sent in consecutive cycles
     - SM 1's store is admitted in the window after its first refusal

Relation to the RTL
-------------------

The pipeline model follows the RTL as the microarchitecture describes it.
Sequence numbers are given in issue order at T0 and compared across SMs, a
read is delivered untracked while the job lookup finds a live job of its
line, and every replay carries its reason. T1 has no register, and the order
compares are placed as in the RTL (Replay queue). With them the model finds
no counterexample, and it needs no compare that the microarchitecture does
not state. Like the RTL, it has a shared queue and a hold queue, and it takes
the issue credit at T3. The model follows the microarchitecture with the
change of the issue credits to stores held on a job, the exposed stores, the
admission of every SM that a store must invalidate, the lock and ``want`` of
eviction sends, and a port that is held back only by the live count. It
wakes the hold queue on every wake that the design lists, a job that dies
included. Its sender keeps an earlier form of the lock than the RTL: the lock
is computed from the tokens before the send of the cycle, and while it is set
no store is admitted for the SM. The RTL computes the lock after that send and
admits stores beyond the one token and link credit that the lock keeps (see
the design document, Invalidations and budgets). The model does not check
that form, nor the registered timing of the read fields of the MSHR status,
fill errors, or a window of a given length.

SM L1 pipeline model
--------------------

``model/l1_pipeline.m`` steps the SM L1 pipeline (SM L1 design, Pipeline) one
clock edge at a time for one set with one way. Line 0 has two sectors, and the
second run adds line 1, which maps to the same set, so that a miss on either
line evicts the other. The model contains:

* the intake register, which takes an SM request when it is empty or its
  operation enters P0, blocks behind a fence until the fence reaches P3, holds
  a GPU-scope acquire until every earlier load, store and atomic has been
  answered, holds a load or store directly behind a store for one cycle, and
  presents an operation only while a miss entry, the store entry and a slot of
  the request queue are free, counting the reservations of the operations at
  P1 and P2;
* P0, which takes the buffered invalidation ahead of the SM operation and reads
  the tag RAM, and a tag RAM that returns the old word when it is read and
  written on the same edge;
* P1, with the tag compare on the word forwarded from P2, then from P3, then
  from the RAM, the sector state read from flops, the hit decision by scope,
  the merge lookup that counts the allocation made at P2 in the same cycle,
  frame allocation with the way locked by a live unmarked installing entry or
  by the allocation at P2, and the marks and drops of invalidations, stores,
  atomics and acquires;
* P2, with the bank read, the allocation of a miss entry or the merge into
  one, the mark that a new entry puts on the older entries of its sector, the
  push into the in-order request queue and the tag RAM write, and P3, with the
  store's bank write, the hit responses, the acknowledge and the completion of
  the fence;
* miss entries with line, sector, install, mark, merged loads, fill phase and
  answers, one answer per cycle from the fill buffer without waiting for the
  install, and the entry freed a cycle after both its install or skip and its
  last answer;
* the fill path, in which a read response waits for a cycle in which P2 and P3
  leave its bank free and may wait any number of cycles longer, writes the
  bank only for an unmarked installing entry, and loses its install to a mark
  that arrives in the cycle of the write (the model keeps that bank write,
  which the design cancels as well);
* an invalidation buffer of one entry and one link credit, acknowledged at P3,
  with the credit returned in the next cycle.

The slices are an environment that follows the slice's specification for this
L1. It holds a version per sector of line 0 in the slice's order, whether the
L1 is a sharer, and one invalidation job. A read is performed when it leaves
the request queue and returns the current version. It is delivered untracked
at system scope, untracked and held until the job completes while the job is
live, tracked while the L1 is a sharer, and tracked or untracked otherwise, and
in the first run it may fail. A write by another SM makes the job live when the
L1 is a sharer and is then acknowledged when the job completes, and it is
acknowledged at once otherwise. The L1's own stores and atomics are performed
in queue order and acknowledged after the job when one is live. Responses reach
the L1 in any order and after any delay. Line 1 is never written.

A copy holds its line, its version and the newest own store whose bytes it
holds on top of that version. When the slice performs that store, the copy
takes the store's version.

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - A tracked copy of line 0 holds the current version, or an invalidation
       of the line is still to be applied (not sent or buffered), or a store
       merge of the sector is at P2 or P3
     - Invariant
   * - A tracked copy is never older than an acknowledged write (and so than
       the newest write whose invalidation the L1 has acknowledged)
     - Invariant
   * - A valid sector holds data of its frame's line, the tag compare at P1
       agrees with the frame, and a fill installs only into a frame of its
       line
     - Invariant and assertions
   * - Every load returns data of its line. A CTA- or GPU-scope load is not
       older than the writes acknowledged when its SM's last acquire was
       accepted, a system-scope load not older than the writes acknowledged
       when it was accepted, and a GPU-scope load not older than any GPU-scope
       load of the sector answered before it was accepted. Every load sees
       the SM's earlier stores and atomics to its sector
     - Assertions at every hit and answer
   * - Every invalidation is applied once and acknowledged once, and the one
       credit is held by the slice, the buffer or the return
     - Assertions and invariants
   * - Every request is answered once, no load merges into a freed or full
       entry, and no entry, store table or request queue overflows
     - Assertions
   * - From every state, a state is reachable in which every request has been
       answered, the invalidation has been acknowledged and every miss entry
       is free
     - Liveness

Cover points show that the runs reach the races: tag words forwarded from P2
and from P3, a merge into the entry allocated in the same cycle, an
outstanding read marked, an entry marked in the cycle of its allocation, a
newer read marking an older one, a marked tracked fill not installed, an
install lost to a mark in the same cycle, an acquire marking a fill that waits
to install, a fill waiting for its bank, a store
updating a tracked copy, an acquire dropping an untracked copy, a CTA-scope
load hitting an untracked copy and, with two lines, a miss whose only way is
locked. A cover that is never hit fails the run.

.. list-table::
   :header-rows: 1

   * - Size
     - ``l1-pipeline``
     - ``l1-pipeline-evict``
   * - Lines, sectors, ways
     - 1, 2, 1
     - 2, 2, 1
   * - SM requests in a run
     - 3
     - 3
   * - Request kinds
     - Loads of every scope, stores, atomics, GPU-scope acquires
     - CTA- and GPU-scope loads, stores, GPU-scope acquires
   * - Writes by other SMs, failed reads
     - 1, yes
     - 1, no
   * - Miss entries, loads per entry, store entries, request queue
     - 2, 2, 1, 2
     - 2, 2, 1, 2
   * - Invalidation buffer, link credits
     - 1, 1
     - 1, 1

The sectors are a scalarset, so the verifier keeps one state of each pair that
differs only by swapping the two sectors. Line 1 takes only loads.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* One set of one way, so tree-PLRU and the choice among unlocked ways are not
  exercised. A line is either in the way or absent.
* Hinted sectors, epochs, hint expiry and the victim read-out. A hinted
  sector behaves as an untracked one for every load, store, atomic and
  acquire, which is all that the checks here depend on.
* Store and atomic errors and the error drop of a store's sector, releases,
  CTA-scope acquires, acquire-releases and requests answered with
  ``StatusBadRequest``.
* One slice port. The round robin over ports, the SM request after every
  ``InvBurst`` invalidations and the intake hold of a starved fill are not
  modelled. The free delay of a fill stands for the bank arbitration.
* The SM response queue. A response counts as transferred when it is given.
* Each run has one write by another SM, so at most one invalidation is live
  and a second write never joins a live job. A one-off run with two writes and
  without atomics, system-scope loads and failed reads covers that (Results).
* The rule that an acquire or release waits for earlier responses protects
  the view of other SMs, which the model does not have. The system harness's
  litmus programs cover it.

Decisions made in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These choices were made where the design was silent, and the first two are now
rules of the SM L1 design (Miss entries and marks).

* A miss entry answers its loads from the fill buffer without waiting for the
  install or skip, from the cycle in which its response arrives (one cycle
  earlier than the design), and frees a cycle after both its install or skip
  and its last answer, so that a load that P1 matched to the entry before its
  fill arrived is still answered (case 1 below).
* A fill writes the bank only for an unmarked installing entry. A mark that
  arrives in the cycle of a granted write cancels the state install only, and
  that write is harmless (case 2 below).
* The sector state read at P1 does not see an install made on the same edge,
  and P1 takes effect at the end of its cycle, so the operation behind sees it.
* A fill whose entry is marked, or was allocated without install, is skipped
  at the end of the cycle in which its response arrives. Fills whose banks are
  free are granted in entry order.
* The tag RAM is not reset. It starts with line 0's tag under an invalid frame.
* The floors of a load are taken on the edge of its acceptance, before the
  answers and acknowledges of that edge.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``l1-pipeline``
     - 2,438,156
     - 9,620,056
     - 210 s
     - No error, every cover hit, liveness proved
   * - ``l1-pipeline-evict``
     - 2,017,498
     - 7,598,720
     - 174 s
     - No error, every cover hit, liveness proved

The times are those of ``make model-l1-pipeline`` and
``make model-l1-pipeline-evict`` with ``--threads 2`` added to
``MODEL_RUMUR_FLAGS``, on an 8-core machine that other jobs kept busy. Most of
each run is the liveness proof that follows the search.

A configuration of ``l1-pipeline`` with two writes by other SMs, so that a
second invalidation can follow the first and a second write can join a live
job, and without atomics, system-scope loads and failed reads, was run once
in the same way. It found no error, hit every cover and proved liveness, with
3,601,352 states and 13,531,343 rules fired in 235 s. It is not one of the
``make model`` runs, which keep two configurations of this model.

Each rule that the model names was also switched off in turn, in the run where
it can be reached. A switched-off rule that leaves a cover unreachable makes the
run fail on that cover and skip the liveness proof, so the result below names
the first error reported.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Run
     - Result
   * - P1 forwards the tag write of P2 (``RULE_FORWARD_P2``)
     - ``l1-pipeline-evict``
     - Fails after 1,592 states: a load of line 0 directly behind a miss that
       allocates the way for line 1 compares with the old tag
   * - P1 forwards the tag write of P3 (``RULE_FORWARD_P3``)
     - ``l1-pipeline-evict``
     - Fails after 5,533 states: the same with the load two cycles behind the
       miss (finding 1 of the design review)
   * - Marks apply to the entry allocated at P2 in the same cycle
       (``RULE_MARK_P2_ALLOC``)
     - ``l1-pipeline``
     - Fails after 115,111 states: a store one cycle behind the miss of its
       sector leaves the miss entry unmarked, the read returns tracked from
       before the store and installs, and the tracked copy is older than the
       store
   * - A mark wins over an install in the same cycle (``RULE_MARK_WINS``)
     - ``l1-pipeline``
     - Fails after 185,682 states: the same store reaches P1 in the cycle in
       which the fill installs
   * - The allocation at P2 locks its way for the operation behind
       (``RULE_LOCK_P2_ALLOC``)
     - ``l1-pipeline-evict``
     - Fails after 40,081 states: a miss of line 1 directly behind a miss of
       line 0 takes the way, and line 0's fill installs into line 1's frame
   * - A load or store directly behind a store is held one cycle
       (``RULE_STORE_HOLD``)
     - ``l1-pipeline``
     - Fails after 528,880 states: a load directly behind a store to a
       tracked copy reads the bank in the cycle of the store's write and
       misses the store
   * - A new entry marks the older entries of its sector
       (``RULE_NEWER_MARKS_OLDER``)
     - ``l1-pipeline``
     - No error (only the rule's own cover fails), with 2,365,041 states. An
       older read that returns after a newer one can only be untracked here,
       because a write between the two reads invalidates a tracked one, and
       the acquire drops it
   * - A store updates only a tracked copy (``RULE_STORE_TRACKED_ONLY``)
     - ``l1-pipeline``
     - No error, with 2,446,850 states. The rule is needed for failed
       stores, which the model does not have
   * - An acquire waits for earlier responses (``RULE_ACQUIRE_WAITS``)
     - ``l1-pipeline``
     - No error, with 2,629,162 states. The rule protects the order seen by
       other SMs
   * - The entry frees a cycle after its last answer
       (``RULE_FREE_AFTER_ANSWER``)
     - ``l1-pipeline``
     - Fails after 44,713 states (case 1)
   * - Only an unmarked installing fill writes the bank
       (``RULE_MARKED_FILL_NO_WRITE``)
     - ``l1-pipeline``
     - Fails after 1,405,420 states (case 2)

Counterexamples
~~~~~~~~~~~~~~~

The design text left the timing of the two cases below open. Both are now
rules of the SM L1 design (Miss entries and marks), and the interface
specification states their outcome (Requests that meet).

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - What the specification or design says now
   * - 1. A load of an absent sector allocates a miss entry. A second load
       of the sector reaches P1 in the cycle in which the read response is
       taken from the slice port, sees no fill, and merges at P2 in the
       next cycle. In that cycle the fill installs and the entry answers its
       first load.
     - When the entry frees in the cycle of that answer, decided with one
       load counted, the second load merges into a freed entry and is never
       answered.
     - An answer counts a merge of the same cycle, and the entry frees a
       cycle after both its install or skip and its last answer. A load that
       merges as the read's response arrives gets that read's data.
   * - 2. A load misses and allocates entry E0, whose read returns tracked. A
       second load of the sector reads the sector state in the cycle of
       E0's install, misses and allocates E1. A store directly behind it
       marks E1 and merges its bytes into the copy that E0 installed. The
       slice performs E1's read before the store.
     - E1 is marked and does not install, but its fill writes the bank, so
       the tracked copy loses the store's bytes for good.
     - A fill writes the bank only for an unmarked installing entry. The
       data of an older read answers its own loads and never replaces the
       copy.

Tests from the model
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - 1
     - A load of an absent sector, then a second load of the sector whose P1
       falls from two cycles before to two cycles after the response
       handshake of the first load's read
     - Both loads are answered once, with the same data
   * - 2
     - A load of an absent sector whose read the slice port model holds, a
       store to the sector, and a second load of the sector. The port model
       returns the second read tracked first and then the first read. Then
       GPU-scope loads of the sector
     - The GPU-scope loads return the store's bytes, before and after the
       store's acknowledge
