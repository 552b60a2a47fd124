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
* MSHR allocation with the victim retagged and marked busy, targets appended
  while the entry is open, the memory read held until the live jobs of the
  victim line and of the own line have been freed, the fill-done pass serving
  the read targets ahead of the first store, and the remaining targets
  injected one per cycle;
* the job table of the back-invalidation unit: line, store or eviction job,
  and the SMs still to be invalidated. Jobs are created and merged at T3 as
  the microarchitecture lists, a merge adds only SMs that the job does not
  hold, a dead job is freed on the next edge and broadcast on ``job_done``,
  and a freed index stays out of use for four cycles. An eviction job counts
  against its class until its index is back in use, and that retirement is
  the unblock of a freed eviction job;
* the job lookup in T2, corrected at T3 for a store job created by the
  operation in T4 and confirmed live, and the exact victim lookup at T3;
* inv pending, set by a store job and cleared by the job-done pass when the
  line has no live job;
* held responses, with store slots covered by the issue credits, read slots
  taken at T3, and a read target behind a store target of its MSHR taking a
  slot without a check. A read slot is released after its job was freed, and
  a store slot after the job's index is back in use, which returns its
  credit;
* the issue credits, taken at T3 from the registered count by a store that
  creates or merges into a job or is appended to the open MSHR, and by no
  other store. A store that needs a credit while none is left waits with
  ``WaitCredit``. A store whose job would name a blocked SM, or would merge
  into a job that still has to invalidate one, takes no credit and waits
  with ``WaitSm``;
* a blocked state per SM, which the environment sets at any time for an SM
  with a copy or an invalidation to take and clears at any time. T3 sees it
  through a register, one cycle late, and no invalidation is sent to a
  blocked SM;
* the shared replay queue with the replay reasons, the registered
  ``replay_waiting`` and ``evict_waiting`` flags, the arbiter mask for SMs
  whose head request matches a queued line, the issue limit that keeps free
  shared entries for every request between T0 and T3, and the unblock pulse
  with its four-cycle window. Unblock comes from the freed MSHR, a released
  read slot, a retired eviction job, and one cycle after a replayed request
  leaves T3 without being replayed again;
* the hold queue, which takes ``WaitReadHold``, ``WaitEvictJob``,
  ``WaitCredit`` and ``WaitSm``, and ``WaitOrder`` behind an entry of its
  line. Its entries are released together by a released read slot, a retired
  eviction job, a returned credit or a blocked bit that falls. The head
  leaves after the shared head and only while the issue limit holds, and an
  SM with an operation in the hold queue or on its way back from it is not
  issued;
* the order compares of the microarchitecture (Replay queue): at T2 against
  the entries of both queues valid in that cycle and against T0, registered
  for T3, and at T3 against the request in T4 when that request was
  replayed. A queue entry leaves for T0 only when T0 is empty or accepted by
  T1.

Each L1 is reduced to the tracked copy of each line, with its data version
and the frame that delivered it. An invalidation drops the copy and is
acknowledged in the same step, at any time after a job names the SM. Every
store increments the version of its line and updates the copy of its writer.
A response leaves the slice at T3, or when its held slot is released.

.. list-table::
   :header-rows: 1

   * - Size
     - ``pipeline``
     - ``pipeline-stuck``
     - ``pipeline-targets``
     - ``pipeline-replays``
   * - SMs, lines, requests per SM
     - 2, 2, 2
     - 2, 2, 2
     - 2, 2, 2
     - 2, 2, 2
   * - Frames of the set, MSHRs
     - 1, 1
     - 1, 1
     - 1, 1
     - 1, 1
   * - Targets per MSHR
     - 2
     - 2
     - 3
     - 2
   * - Issue credits, eviction jobs, jobs
     - 1, 1, 2
     - 1, 1, 2
     - 2, 1, 3
     - 1, 1, 2
   * - Read slots, held responses
     - 2, 3
     - 2, 3
     - 2, 4
     - 2, 3
   * - Shared replay entries, hold queue entries
     - 2, 4
     - 2, 4
     - 2, 4
     - 3, 4
   * - Blocked SM
     - One block, cleared at any time
     - One block, never cleared
     - None
     - None

The SMs are a scalarset, so the verifier keeps one state of each pair that
differs only by swapping the two SMs. The read-slot offers are scaled down
with the table. A request takes a read slot only while both are free (the
design asks for eight of sixteen), and a read target leaves the MSHR only
while one is free (four of sixteen). The issue limit keeps as many requests
between T0 and T3 as there are free shared entries, so only
``pipeline-replays`` has three requests in flight at once.

``pipeline`` and ``pipeline-stuck`` block one SM at most once in a run. The
block is made while a store is still to be performed and the SM has a copy
or an invalidation to take, because a block made earlier only delays
invalidations, which the model does anyway, and changes no decision before
that store reaches T3. In ``pipeline-stuck`` the blocked SM never recovers
and the liveness check is replaced by the progress check below.

The model takes the issue credits at T3 only when a job or a target needs
one, as the microarchitecture does, and it has the blocked state and the two
wait reasons ``WaitCredit`` and ``WaitSm``. Its blocked state is set and
cleared by the environment, where the RTL derives it from the tokens, the link
credits and the invalidations of credit-holding jobs still to be sent. A miss
chooses its victim on every pass through T2.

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
       refilled while a copy that it delivered is still valid
     - Assertions at the memory read
   * - A fill-done pass meets no live job of its line, and a read target that
       meets one finds a free read slot
     - Assertions at T3
   * - The job table, the held responses and both queues never overflow
     - Assertions
   * - A store holds a credit only in a held slot or as an appended target
       not yet performed, so no waiting store holds one. Every held store
       has its credit, and the free, returning and held credits add up to
       the issue credits
     - Invariants and an assertion at release
   * - A store waits with ``WaitCredit`` or ``WaitSm`` only when, on the
       reference word and job table, it would create or merge into a job.
       A store target that needs a job has a credit
     - Assertions at T3
   * - A busy frame is never chosen as victim, no two ways hold one line, and
       a busy frame is owned by the MSHR
     - Assertion and invariants
   * - From every state, a state is reachable in which every request has been
       answered and the MSHR, the job table and the held responses are empty
     - Liveness
   * - While SM b stays blocked, from every state a state is reachable in
       which every issued request has been answered, except those that need
       b (next paragraph)
     - Liveness in ``pipeline-stuck``

A request needs the blocked SM b when a live job of its line still has to
invalidate b, when it is a store of another SM to a line that b shares, when
a store of its line that needs b waits in the hold queue, or when it is a read
of a line with a live job while a read slot is held for a job that needs b. A
request also needs b when an earlier request of its SM that needs b has not
been performed and the two share the line, or the later one waits at the port
because its SM has an operation in the hold queue. When the MSHR waits for a
job that needs b, or for a read slot held for one, every request is excused,
because a miss whose victim has sharers is left as it was.

Cover points make sure that the runs reach the job table: a read held or
replayed for a read slot, store jobs created at a hit and by a target, stores
and store targets merged into a live job, eviction jobs created and merged, a
read target held, a store job created while a freed index waits out its four
cycles, order replays by the T2 compares and by the T3 compare with T4,
performed order replays, a job-done pass that clears inv pending, stores and
store targets that wait for a credit, a store that waits for a blocked SM, a
store that takes a credit in the cycle in which an SM it names is blocked, and
a store target whose job names a blocked SM. A cover that is never hit fails
the run, and the verifier then skips the liveness check, so a run with a rule
switched off must drop the covers that the rule makes unreachable. The four
covers that need a second issue credit or a third target are checked only in
``pipeline-targets``, the three that need a blocked SM only in ``pipeline``
and ``pipeline-stuck``, and the cover of a store target that waits for a
credit is dropped from ``pipeline-targets``, which has two credits and does
not reach it.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* With one MSHR and one frame, the memory read of an MSHR waits for the job
  of its victim, so at most one eviction job is live and the eviction class
  runs out only while a freed eviction job waits out its four cycles. The
  renewed victim choice after a ``WaitEvictJob`` replay and a miss that waits
  for a live job of its own line need two MSHRs.
* With one frame, a store to the second line needs the frame of the first,
  whose eviction waits for any blocked SM that shares it. Credits held by
  jobs that name a blocked SM can therefore stop only stores to the same
  line, which need that SM anyway, and the model cannot show them stopping a
  store to another line whose job names no blocked SM. That needs two
  frames.
* A new frame has no sharers, so an appended or allocating store never
  meets a blocked sharer at T3, and an allocation on a resident frame with
  other sharers, which takes a credit, is not modelled.
* The registered offers (``alloc_ok``, ``job_ok``, ``evict_job_ok``,
  ``read_hold_ok``, ``target_hold_ok``) are replaced by the live counts with
  the thresholds above. The issue limit counts the requests in T2 and T3,
  the one replayed on that edge and the one entering T0.
* The limit of live requests per SM and the release of ``WaitPool`` entries
  by count are not modelled.
* An unblock or a hold release makes the waiting entries ready at the edge
  of the event that causes it. The hold queue has no window after a
  release, because every release of the model comes on the edge on which a
  T3 decision that missed it is written.
* Sending and acknowledging an invalidation are one step, so link credits,
  tokens and the to-send and to-acknowledge sets are not told apart. The
  blocked state stands for tokens or link credits running out and coming
  back, and a job that still has to invalidate a blocked SM has an unsent
  invalidation for it. Two job-done passes of one line that wait for T1
  together are one pass.
* An SM is blocked at most once in a run, and never both SMs at once.
* Write-back buffer, write tracker, data banks, the pipeline freeze, victim
  fills, modes, epochs, sectors and masks, atomics, fill errors and system
  scope are not modelled.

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
     - 2,672,177
     - 7,314,948
     - 186 s
     - No error, every cover hit
   * - ``pipeline-stuck``
     - 1,527,627
     - 4,069,456
     - 52 s
     - No error, every cover hit
   * - ``pipeline-targets``
     - 1,239,811
     - 3,254,268
     - 91 s
     - No error, every cover hit
   * - ``pipeline-replays``
     - 1,325,387
     - 3,443,038
     - 85 s
     - No error, every cover hit

The times of the protocol runs are those of one ``make model`` run with three
verifier threads (``--threads 3`` added to ``MODEL_RUMUR_FLAGS``) on an
8-core machine that other jobs shared. The protocol model has not changed
since, and those runs were not repeated. The pipeline runs were repeated
after the change of the issue credits, one at a time with two verifier
threads on a machine whose two cores other jobs shared, and each took
another 35 to 45 s to generate and compile. In ``pipeline`` the liveness
proof after the search takes most of the time. Each rule was also switched
off in turn, in the configuration where it can be reached.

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
     - Fails after 49,757 states: a request is performed ahead of an older
       request of its SM to the same line. Before the change of the issue
       credits it failed after 97,622 states in the timing of case 5 below
   * - T3 compare with a replayed request in T4 (``RULE_T4_ORDER``)
     - ``pipeline-replays``
     - Fails after 370,971 states, as above. Before the change of the issue
       credits it failed after 150,583 states: SM 0 reads line A twice, one
       cycle apart. The first read is replayed at T3 only because
       ``replay_waiting`` is set, while the ``WaitMshr`` entry that set it has
       just left the queue. The flag is clear in the next cycle, so the
       second read, compared at T2 before the first was queued, allocates the
       free MSHR and is performed first. It did not fail in ``pipeline``
   * - Unblock after a replayed request leaves T3 (``RULE_ORDER_UNBLOCK``)
     - ``pipeline-replays``
     - Reports, after the search of 912,629 states, a state from which not
       every request can be answered. Before the change of the issue credits
       it did not fail in ``pipeline``
   * - A returned credit releases the hold queue (``RULE_CREDIT_RELEASE``)
     - ``pipeline-replays``
     - Reports, after the search of 1,322,719 states, a state from which
       not every request can be answered
   * - A falling blocked bit releases the hold queue
       (``RULE_UNBLOCKED_RELEASE``)
     - ``pipeline``
     - Reports, after the search of 2,583,709 states, a state from which
       not every request can be answered

The liveness checks of the model before the change of the issue credits were
also shown to fail. With the unblock of a freed MSHR removed, ``pipeline``
reported a state from which not every request can be answered. That was not
repeated.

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
  read at T3, and is delivered untracked while inv pending is set.
* A store or atomic target that needs a new job waits until a job entry is
  free. The design reserves that entry with the issue credit, so it never
  waits there.
* A held store slot is released, and its credit returned, when its job's
  index is back in use, and an eviction job counts against its class until
  then, as in the RTL. Otherwise a credit taken at T3 in the cycle after its
  return could find no free job index, because the freed one still waits
  out its four cycles.
* A replay queue entry written while the unblock window is open may leave
  the queue on the next edge.
* ``replay_waiting`` and ``evict_waiting`` show the queue as it was in the
  previous cycle.
* A store takes its issue credit at T3 when it creates or merges into a job
  or is appended to the open MSHR, and returns it when its held slot is
  released or when it is performed as a target without a job. An
  allocating store takes none, because its line has no other sharer.
* A store that waits for a blocked SM holds back every later request to its
  line from every SM, through the order compare, so reads of the line wait
  as they would for the job the store would have made.
* A store that T3 sends to wait for an SM whose blocked bit falls in the
  same cycle is released on that edge and decides again.
* An appended store takes its credit before the fill-done pass can add
  sharers ahead of it, and it is never sent back, so it can hold a credit
  for a job that names a blocked SM. The runs reach this case, which adds
  to the stores that take a credit in the cycle in which an SM is blocked.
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

Relation to the RTL
-------------------

The pipeline model follows the RTL as the microarchitecture describes it.
Sequence numbers are given in issue order at T0 and compared across SMs, a
read is delivered untracked while the job lookup finds a live job of its
line, and every replay carries its reason. T1 has no register, and the order
compares are placed as in the RTL (Replay queue). With them the model finds
no counterexample, and it needs no compare that the microarchitecture does
not state. Like the RTL, it has a shared queue and a hold queue, and it takes
the issue credit at T3. The RTL also wakes the hold queue when a job dies,
which the model leaves out.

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
