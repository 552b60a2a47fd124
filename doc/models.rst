Protocol models
===============

The coherence protocol and the tag pipeline are checked by two Murphi models
in ``model/``, which rumur turns into C verifiers. ``make model`` generates,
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
set of two ways, two lines, two SMs with two requests each (read or store),
one MSHR with two targets and a replay queue of two entries. It contains:

* stages T1 to T4, with the tag RAM read in T1 and written from T4, and a
  same-edge read that returns the old word;
* the T2 compare on a word forwarded from the T4 register, then from the
  register of the word written in the previous cycle, then from the RAM;
* T3 taking the word from the T4 register whenever it holds one;
* the one-cycle hold of T1 and T2 when T3 retags a way of their set;
* the MSHR CAM compared in T2, corrected at T3 for the allocation now in T4
  and confirmed against the live entry;
* MSHR allocation with the victim retagged and marked busy, targets appended
  while the entry is open, the fill-done pass serving the read targets ahead
  of the first store, the remaining targets injected one per cycle, and the
  last one clearing busy and freeing the entry;
* the replay queue with issue sequence numbers, the same-line check at T3,
  the arbiter mask for SMs whose head request matches a queued line, the
  issue limit that keeps free replay entries for every request in flight,
  replay of a new request that needs an allocation while the queue is not
  empty, and the unblock pulse with its four-cycle window.

A reference copy of the set word is updated at T3 in pipeline order. The
same-line check added for case 3 below has the constant
``RULE_OLDER_IN_FLIGHT``. The checks are listed below.

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - The word used at T3 equals the reference word (no lost update), and
       the hit and way found in T2 equal a compare on the reference word
     - Assertions at T3
   * - The corrected and confirmed CAM result equals the live MSHR table
     - Assertion at T3
   * - Each SM's requests to one line are performed in issue order, and no
       request is performed twice
     - Assertion at every perform
   * - A store finds every SM added by an older read in the sharer vector
     - Assertion at every store
   * - A busy frame is never chosen as victim, no two ways hold one line,
       and a busy frame is owned by the MSHR
     - Assertion and invariants
   * - The replay queue never overflows
     - Assertion
   * - From every state, a state is reachable in which every request has been
       performed
     - Liveness

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The job table is not in this model. A store removes the other sharers at
  once, so inv pending, the job CAM, merges and the reuse of a completed job
  index are covered only by the message model and by simulation.
* There is one set, so every operation meets the set of every other one.
  The region monitor RAM and its bypass are not modelled.
* The allocation check uses the live MSHR table, not the registered flags
  that require two free entries.
* An evicted line with sharers loses them at once. Write-back buffer, write
  tracker, data banks, the pipeline freeze, victim fills, modes, sectors,
  issue credits, fill errors and system scope are not modelled.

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
     - 57 s
     - No error
   * - ``protocol-victim``
     - 317,336
     - 2,140,799
     - 12 s
     - No error
   * - ``protocol-frames``
     - 203,904
     - 1,140,278
     - 10 s
     - No error
   * - ``protocol-frames-victim``
     - 1,254,758
     - 8,833,388
     - 60 s
     - No error
   * - ``pipeline``
     - 4,102,269
     - 18,761,932
     - 168 s
     - No error

The times are those of one ``make model`` run on an 8-core machine, which took about seven minutes in all with compilation. Each review rule was also switched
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
     - At T3 a request is also replayed when an older request (by sequence
       number) of the same SM to the same line is in T1 or T2.
   * - 4. Pipeline, first form of the fix for case 3, comparing the requests
       in T1 and T2 of any SM. No MSHR is busy. SM 1's read of absent line A
       reaches T3 while SM 0's store to A, which entered its SM queue first
       but was arbitrated later, is in T1 or T2. The read is replayed behind
       the older store, and the store is replayed as a new request that
       needs an allocation while the queue is not empty. The unblock window
       has closed.
     - No MSHR is busy, so no unblock pulse ever comes and both requests
       wait forever (liveness failure).
     - The comparison with T1 and T2 is limited to the same SM. A request
       is never replayed for a reason that no unblock event clears.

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
* A request's sequence number is given when it enters its SM queue, so an
  older number can reach the pipeline after a younger one of another SM.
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

Relation to the RTL
-------------------

The pipeline model gives sequence numbers when a request enters its SM queue,
so it needed the same-SM limit of case 4. The RTL gives them in issue order at
the ingress output register, so only a replayed request can be older than a
request ahead of it. The RTL compares the request in T2 with the one in the
ingress output register for every SM, and pulses an unblock one cycle after a
replayed request leaves T3 without being replayed again, so a request replayed
for order alone cannot wait for ever. That variant has not been run in the
model. Both tests of cases 3 and 4 pass on the RTL.

The RTL departs from the models in two further points, neither of which has
been run in a model. A read is delivered untracked while its line has a live
job, found by the job lookup at T3, rather than while inv pending is set,
because a dead job's job-done pass can come several cycles after its last
acknowledge. Inv pending only steers victim choice. And a replayed request
carries the reason it waits, so that entries waiting for a read-hold slot, an
eviction job or an older request of their line do not make new requests that
need an MSHR replay as well. The top-level tests of every counterexample pass
on the RTL with both changes.
