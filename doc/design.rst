Boxwood-L2 microarchitecture
============================

The slice is built around a single tag pipeline that serializes every line.
Requests enter through ``bxw_ingress``, pass the four tag pipeline stages in
``bxw_tagpipe``, and leave through ``bxw_data`` and ``bxw_resp``. Misses are
held in ``bxw_mshr``, which also owns the write-back buffer and the write
tracker. ``bxw_mem`` is the AXI master and the APB register file. The shared
types live in ``bxw_pkg``, and every unit takes the configuration struct
``Cfg`` as its first parameter.

This document fixes the interfaces between the units. The behaviour seen at
the ports is specified in the interface specification.

Units and their connections
---------------------------

.. code-block:: text

   SM req --> bxw_ingress --op--> bxw_tagpipe --cmd--> bxw_data --rsp--> bxw_resp --> SM rsp
                 ^   ^               |   ^  |             ^   |
          replay |   | retire,       |   |  | alloc,      |   | victim sectors
          unblock|   | credits       |   |  | append,     |   v
                 +---+---------------+   |  v done        |  bxw_mshr <--R/B-- bxw_mem <--> AXI
                                         +--inject--------+--fill------/  --AR/AW/W-->      APB

Pipeline operations
-------------------

Every operation in the tag pipeline is an ``op_t``. ``src`` tells whether it
came from an SM queue, the replay queue or an MSHR, and ``op_type`` whether it
is a request, a fill-done pass, an MSHR target or a job-done pass. Requests
carry the whole ``req_t`` together with the line address, the hashed set and
the issue sequence number.

``bxw_ingress`` presents one operation per cycle on a valid and ready pair.
``bxw_mshr`` presents its own operations on a second valid and ready pair and
always wins stage T1. Both ready signals are low while the pipeline is frozen
or held.

Stage timing
------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - T1
     - Source select. Tag RAM read (one word per set, every way). MSHR CAM
       address registered.
   * - T2
     - Word forwarded from the T4 register and from the register of the word
       written last cycle. Tag compare, victim candidates. MSHR CAM compare,
       result registered.
   * - T3
     - Word taken from the T4 register when the set matches. CAM result
       corrected for an MSHR allocated by the operation now in T4, and
       confirmed against the live MSHR status. Outcome, victim, new set word,
       and every command to the other units.
   * - T4
     - New set word registered and written to the RAM.

The set compares that choose the forwarded word are made one cycle early,
against the set that T2 will hold in the next cycle, and registered, so the
select of the word starts from flops. When the operation in T3 retags or
invalidates a way of the set that the operation in T2 compares, T1 and T2 hold
for one cycle and T2 compares again.
The whole pipeline freezes while ``bxw_data`` reports its command queue almost
full (a registered flag).

Outcomes at T3
--------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - Live open MSHR for the line, target list not full, pool entry free
       for a store
     - Append a target (``mshr_append_t``). Store data goes to the pool. A
       store or atomic that another SM may share by then waits instead
       (``WaitFill``, see Replay queue).
   * - Live MSHR for the line that is closed or full, no pool entry
     - Replay.
   * - Read or store hit on a valid sector
     - Data command (read, full write or read-modify-write). RRIP value reset.
       Store sets dirty. A store with an empty mask is answered by a
       ``DataRespond`` command and writes nothing.
   * - Read or store miss, no MSHR for the line
     - Allocate an MSHR (``mshr_alloc_t``). Absent line: victim chosen,
       retagged at T4 and marked busy. A dirty victim takes a write-back
       entry and a tracker entry and a readout command is sent to
       ``bxw_data``. A store or atomic that misses a sector of a resident
       line with a sharer other than its SM allocates without a target and
       waits for the fill (``WaitFill``).
   * - Victim fill
     - Kept: ``DataWrite`` of the whole sector, answered ``RspVictimAck``.
       Dropped: acknowledged through a ``DataRespond`` command. See Victim
       fills and exclusive lines.
   * - No free MSHR, write-back entry, tracker entry, or every way busy
     - Replay.
   * - Fill-done pass
     - Filled sectors set valid. One ``DataFillDone`` command serves the read
       targets. ``bxw_mshr`` is told the pass is done and injects the
       remaining targets.
   * - Last MSHR target, or fill-done with no remaining targets
     - Busy cleared, MSHR freed.
   * - Fill-done with error
     - A new frame is released invalid, a resident frame only has busy
       cleared. The ``DataFillDone`` command carries every target with an
       error status, and the MSHR is freed.

Allocation checks use registered flags from ``bxw_mshr``. Each flag is
computed from the count left after the allocation of the current cycle, so it
is true while at least one entry is free for the operation now in T3. Free
entries are kept in free lists, so the index offered for the next allocation
is always a free one.

Replay queue
------------

``bxw_ingress`` holds two replay queues, the shared queue of
``Cfg.ReplayDepth`` entries and the hold queue of ``SmLiveOps`` (4) entries
per SM, 128 in the large build and 32 in the small one. A replayed operation
waits in the hold queue when it waits for a read slot or an eviction job
(``WaitReadHold`` or ``WaitEvictJob``), for the admission of its
invalidations (``WaitSm``), for an issue credit (``WaitCredit``), for a fill
(``WaitFill``), or for order behind a hold queue entry that orders it. Every
other replay waits in the shared queue. An entry of the shared queue waits
until an unblock pulse (an MSHR, pool entry, write-back entry or tracker entry
freed) or was written within four cycles of one. A ``WaitPool`` entry waits
for ``pool_release`` instead, the number of store-data pool entries freed in
the cycle. A release of n entries releases the n oldest ``WaitPool`` entries
that are still waiting. Releases that find fewer such entries are kept for four
cycles and release ``WaitPool`` entries written in that time, because a store
that was between T0 and T3 when the entry was freed saw the pool empty. A store
released this way that leaves T3 replayed for another reason (its victim has
no write-back entry, for example) has left the pool entry free, so
``bxw_ingress`` hands its release on to the next ``WaitPool`` entry. The
in-flight FIFO records which operations were released for the pool.

An entry of the hold queue waits in the same way for a wake, and a wake
releases every waiting entry, each of which decides again at T3. The wakes are:

* ``hold_release`` (``bxw_binv`` released a read slot or freed an eviction
  job), while the hold queue holds a ``WaitReadHold`` or ``WaitEvictJob``
  entry. An entry of these kinds that is written in the cycle of a release that
  found none, or in the four cycles after it, wakes the queue one cycle later,
  because its T3 decision may have missed the release;
* ``sm_unblock`` from ``bxw_binv`` (see Invalidations and budgets);
* a credit return while the issue credit count is zero;
* the fill-done pass of a line that a ``WaitFill`` entry waits for
  (``fill_end`` with the line, compared with every ``WaitFill`` entry). A
  ``WaitFill`` entry is always written before the fill-done pass of its line
  reaches T3, because it met the MSHR open;
* the order wake described below.

An entry written within four cycles of a wake is written released. A
``WaitOrder`` entry is written released when no entry ahead of it waits,
because the queue order alone keeps it behind the older entries of its line.
When only entries that do not order it wait ahead of it, it is written waiting
and the order wake is armed, which releases the queue when the head is a
waiting entry, that is when the released entries ahead have left. Otherwise it
waits for the wake that releases the entry that orders it. Waiting entries
leave in order within each queue and ahead of new requests, the shared head
first. New requests are not issued, and the hold head does not leave, while the
free shared entries do not cover the operations in flight between issue and
T3, so every operation in flight can always be replayed. The hold queue does
not count in this check.

An operation is live from the cycle it leaves the SM's port queue for the
group register until it leaves T3 without being written to either replay
queue. The arbiter skips an SM while ``SmLiveOps`` of its operations are
live, and for no other reason of the hold queue, so an SM with waiting
operations goes on issuing while it has fewer than four live ones. Every
waiting operation is live, so no SM ever has more than ``SmLiveOps`` entries
in the hold queue, and a hold push always finds room (assertion
``hold_push_finds_room``). Waiters never take a shared entry.
``bxw_ingress`` keeps the SM and the source of every operation in flight in a
FIFO of ``Cfg.ReplayDepth`` entries, which pops at ``retire``. Operations
leave T3 in issue order, so its head is the retiring operation.

An operation is live for five cycles when it passes T3 at once (the cycle it
leaves the port queue, the group register, T0, T2 and T3). The arbiter reads a
flag registered from the next value of the count, so a place freed at T3 is
taken again in the following cycle, and one SM alone is issued at most four
operations in any five cycles. With two or more SMs requesting, the limit
costs nothing, because the round-robin turn of each SM is then at least two
cycles.

An operation whose line matches, at T2, an older (sequence number) entry of
either queue that orders it is replayed at T3 too. An entry waiting with
``WaitSm``, ``WaitCredit``, ``WaitFill`` or ``WaitOrder`` orders only the
operations of its own SM, because order across SMs is free and such an entry
must not hold back another SM. Every other entry orders every SM.
``bxw_ingress`` makes this compare on the line, sequence number and SM that
the tag pipeline sends from its T2 register, so the queue contents stay inside
``bxw_ingress``. The result is registered at T3. The arbiter also skips every
SM whose head request matches a line in the shared queue, on the low 16 bits
of the line. Heads are not compared with the hold queue. A head of a line with
a waiting entry of its SM is issued and replayed for order at T3 into the hold
queue.

A replayed operation carries in ``replay_wait`` what it waits for:

.. list-table::
   :header-rows: 1

   * - ``replay_wait``
     - Cause at T3
     - Holds back
   * - ``WaitMshr``
     - No MSHR, target slot, write-back or tracker entry, a busy frame, a
       closed or full MSHR, a system-scope request meeting a live MSHR, or a
       new request held back by another ``WaitMshr`` or ``WaitPool`` entry
     - Every new request that needs an allocation
   * - ``WaitPool``
     - A store or atomic that needs a pool entry while none is offered, when
       it allocates or when the live MSHR of its line would take it as a
       target
     - As ``WaitMshr``
   * - ``WaitVictim``
     - An allocation whose victim needs an eviction job while none is
       offered, in a set that has a valid way without sharers, inv pending or
       busy, unless the operation already came back with ``WaitVictim``
     - Nothing
   * - ``WaitEvictJob``
     - As ``WaitVictim`` in a set without such a way, or on the second
       attempt, or a new request held back by another ``WaitEvictJob`` entry
     - New requests whose allocation needs an eviction job
   * - ``WaitReadHold``
     - A read of a line with a live job and no read slot offered
     - Nothing
   * - ``WaitSm``
     - A store, atomic, line removal or eviction merge whose invalidations
       are not admitted (see Invalidations and budgets)
     - Nothing
   * - ``WaitCredit``
     - An admitted store or atomic that would be held on a job while no issue
       credit is left
     - Nothing
   * - ``WaitFill``
     - A store or atomic (not system scope) that would be queued on a miss
       while another SM may share its line when the target is performed: it
       misses a sector of a resident line with a sharer other than its SM
       (the MSHR is allocated without a target, as for a system-scope store),
       or it meets an open MSHR of a line with such a sharer or with a read
       target of another SM
     - Nothing
   * - ``WaitOrder``
     - An older replay of the same line that orders it
     - Nothing

A ``WaitVictim`` operation chooses its victim again. The tag pipeline pulses
``unblock`` one cycle after it, so it leaves the shared queue at once, and at
T2 the victim choice prefers ways without sharers for it as for a low budget.

``replay_waiting`` and ``evict_waiting`` are registered flags that either
queue holds a ``WaitMshr`` or a ``WaitEvictJob`` entry. A new request is
replayed while the flag of the resource it needs is set, so it cannot take a
resource that a waiting replay needs. Reads waiting for read slots, stores
and atomics waiting for admission, a credit or a fill, and the requests of
their SMs to their lines, do not compete for MSHRs and take only the places of
their own SMs. An SM whose invalidations are throttled therefore delays only
the acknowledges and reads that wait for it and the stores and atomics that
need it, and the requests of other ports go on.

Sequence numbers are given in issue order at the ingress output register
(T0), so only a replayed request can be older than one ahead of it. A replayed
request that has just left the queue sits in T0 while a younger request of
its line can be in T2, and the queue compare no longer sees it. T2 therefore
also compares its line with the request in T0, and the younger request is
replayed when the one in T0 is older. A request replayed for order alone
waits for no resource, so the tag pipeline pulses ``unblock`` one cycle after
a replayed request leaves T3 without being replayed again.

T0 is the ingress output register. T1 is the cycle in which the tag pipeline
accepts the operation of T0 and reads the tag RAM, and it has no register of
its own, so an operation moves from T0 straight into the T2 register. An older
request of the same line behind one in T2 is therefore either still in a replay
queue or in T0. Both compares are made at T2 and registered for T3. The queue
compare uses the entries that are valid in that cycle, which include an entry
that leaves for T0 at its end. A replay entry leaves for T0 only when T0 is
empty or is accepted by T1 in that cycle, and no new request is presented in
that cycle. The only order check made at T3 is against the request ahead in T4
when that request was replayed, because it was written to the replay queue
after the T2 compare. The pipeline model checks this placement (Protocol
models, Tag pipeline model).

MSHR life
---------

1. Allocated at T3 with its frame and first target. The entry also waits for
   a drain of ``bxw_data`` (see below).
2. The AXI read (ARID = MSHR index, full-line INCR burst) is issued once the
   victim readout into the write-back buffer is complete and the write tracker
   holds no write for the line.
3. R beats are written into the frame through the fill port of ``bxw_data``.
   Sectors that were valid at allocation are skipped. A beat is taken from the
   R queue only after the drain of its entry has ended, so a beat that comes
   earlier holds the R channel.
4. After the last beat the entry is closed, so later requests for the line are
   replayed. One cycle later the target word is read and the fill-done
   operation is prepared. Its ``req.data`` field carries one ``fill_target_t``
   for every read target that precedes the first store or atomic (all targets
   when the fill ended in an error), and ``read_sms`` holds their SMs. The
   pass is offered to T1 at once unless ``bxw_data`` reports a backlog
   (``cmd_busy``), in which case it waits until the backlog clears or for 16
   cycles, whichever comes first. A pass that has been offered stays offered.
5. At T3 the fill-done pass sends one ``DataFillDone`` command that carries
   those descriptors on to ``bxw_data``, which expands it into one bank read
   (or one error response) per descriptor, in order with every other command.
   Every remaining target is then injected in arrival order, at most one per
   cycle, as an ``OpTarget`` operation with its pool data. Targets never wait
   for the backlog flag. The operation that ends the MSHR (the last target, or
   the fill-done pass when nothing remains) carries ``last``. The pool entries
   of the MSHR are freed when its last target is read from the target word,
   because every store target has read its data by then. After a failed fill
   they are freed with the MSHR.

A frame taken as a victim can still have reads of its old line queued in
``bxw_data``, since a clean victim needs no readout, and a fill must not
overtake them. ``bxw_mshr`` therefore asks for drains. It raises
``drain_start`` for one cycle when no drain runs and some entry was allocated
since the last start. ``bxw_data`` then loads, for each bank, the number of
commands that were accepted before that cycle and have not yet issued at the
bank, counts them down as the bank issues, and raises ``drain_done`` for one
cycle when all four counts are zero. Banks issue in order, so every command
accepted before the start has reached its bank by then. Every entry allocated
before the start may take beats after ``drain_done``, and an entry allocated
while a drain runs waits for the next one. A drain lasts a few cycles, far
less than any memory latency, which is why the wait is placed on the beats
and not on the read.

``cmd_busy`` is true while two or more commands wait behind the head of the
``bxw_data`` command queue. A fill-done pass keeps the head busy for one
cycle per descriptor, and at most three passes are between T1 and the queue,
so held-back passes keep the queue below the freeze threshold. The tag
pipeline then goes on serving requests while descriptors are expanded, instead
of freezing whole.

The remaining targets of an MSHR begin with its first store or atomic. No job
can exist on the line of an MSHR at its fill-done pass, so only a read target
that follows that store or atomic can meet a live job of the line at T3. Such
a read takes a read slot there without any check, because a target is never
replayed. The target sequencer therefore lets such a read go only while
``target_hold_ok`` is high and at most one read is queued ahead of it between
the sequencer and T1. When ``target_hold_ok`` is low, the MSHR is parked at
that read with its position, and the sequencer goes on with the next MSHR.
Parked MSHRs are resumed in order, ahead of MSHRs not yet started, once
``target_hold_ok`` is high again. Store and atomic targets, the targets of
other MSHRs, fill-done passes and targets already queued for T1 never wait for
read slots. Every MSHR with targets left owns a pool entry through its store
or atomic, so the parked MSHRs never outnumber the pool entries.

A read that passes this check always finds a slot at T3. ``target_hold_ok``
is registered but exact: it is high in a cycle only when at least four of the
``Cfg.ReadHolds`` slots are free at the start of that cycle. Slots are taken
only at T3. From the cycle in which the read leaves the sequencer to the cycle
in which it reaches T3, the targets that can take a slot before it are the one
read queued ahead of it and the two operations then in T2 and T3, so at most
three. A request takes a slot only while ``read_hold_ok`` shows eight free, so
after the last request ahead of the read at least seven slots are free, and at
most three targets come between. In either case at least one slot is left for
the read. At the port this means that such a read is injected in a cycle only
when at most one other such read was injected from the last earlier cycle with
``target_hold_ok`` high up to that cycle, so at most two are injected while
the flag stays low.

Streaming bound
---------------

The four-sectors-per-line stream (each SM reads the four sectors of a fresh
line one after the other, 24 requests outstanding per SM, 400-cycle memory)
costs five tag pipeline passes per line: the allocation by the first sector,
one append for each of the other three, and the fill-done pass, which serves
all four read targets. No target is injected and no request is replayed. The
bound is the smallest of the limits below, in R beats per cycle.

.. list-table::
   :header-rows: 1

   * - Limit
     - Large
     - Small
   * - Tag pipeline, one pass per cycle, five passes per line
     - 4/5 = 0.80
     - 8/5 = 1.60
   * - AXI R channel, one beat per cycle
     - 1.00
     - 1.00
   * - ``bxw_data``, one descriptor and one response per cycle, four per line
     - 4/4 = 1.00
     - 8/4 = 2.00
   * - MSHRs held about 420 cycles from allocation to free
     - 128 x 4 / 420 = 1.22
     - 64 x 8 / 420 = 1.22
   * - Lines the SMs keep outstanding (24 requests each) over the round trip
     - 192 x 4 / 429 = 1.79
     - 48 x 8 / 433 = 0.89
   * - Bound
     - 0.80
     - 0.89
   * - Measured by ``make test`` (``perf_stream``)
     - 0.802
     - 0.846

The round trip is counted from the first request of a line at the SM port to
its fourth response at the port, with no queueing: 5 cycles to T3, 5 from the
allocation to AR, 400 in memory, one cycle per beat, 3 from the last beat to
the close, 5 from the close to the fill-done pass at T3, and 7 from there to
the fourth response. That is 425 cycles plus the beats of the line.

The large build is limited by the tag pipeline and reaches it. The small
build is limited by the stream's own outstanding requests (Little's law), not
by the slice. Its figure stays below that bound because the memory model
interleaves the beats of ready bursts at random, which spreads the eight
beats of a line over about 23 cycles instead of 8 and lengthens the round
trip by about 20 cycles.

The performance test fails when the figure falls below the bound less a
margin of 0.03 where the tag pipeline is the limit (large, 0.77) and 0.07
where the outstanding requests are (small, 0.82). Without merging, when every
further sector is replayed until its line is filled, the figure falls below
0.1 in both builds. Without the hold-back of fill-done passes the large build
falls to 0.75.

With nothing else in the pipeline and the response ports ready, the entry
closes 2 cycles after the last R beat, and the fill-done pass is injected 5
cycles after the beat and reaches T3 2 cycles later. The first read target is
answered 12 cycles after the last R beat. The descriptors are dispatched one
per cycle in arrival order, so read target *k* (counting from 0) is answered at
most 12 + *k* cycles after the last R beat, and one cycle later for every other
response sent meanwhile. A full target list of eight reads is answered within
19 cycles.

The dirty-victim stream (``review_r9_dirty_stream``) sends full-sector stores
from every SM to fresh lines of 16 sets against a 100-cycle memory, so that
every store misses, allocates and evicts a dirty line. A line costs three tag
pipeline passes (the allocation, the fill-done pass and the store target), one
line read and one full-line write-back, whose strobes are cleared on the clean
sectors. The store holds a store-data pool entry from its allocation until its
target is read from the target word, which is the longest hold of any class
on this stream. It takes no issue credit, because its line has no other
sharer.

.. list-table::
   :header-rows: 1

   * - Limit
     - Large
     - Small
   * - Tag pipeline, one pass per cycle, three passes per line
     - 4/3 = 1.33
     - 8/3 = 2.67
   * - AXI R channel, one beat per cycle
     - 1.00
     - 1.00
   * - AXI W channel, one full-line write-back per line read
     - 1.00
     - 1.00
   * - Store-data pool, an entry held 117 cycles plus the beats of a line
     - 32 x 4 / 121 = 1.06
     - 16 x 8 / 125 = 1.02
   * - MSHRs, held about 5 cycles longer than the pool entry
     - 128 x 4 / 126 = 4.06
     - 64 x 8 / 130 = 3.94
   * - Write-back buffer, an entry held from the allocation to its last W
       beat (about 17 and 23 cycles)
     - 16 x 4 / 17 = 3.76
     - 16 x 8 / 23 = 5.57
   * - Bound
     - 1.00
     - 1.00
   * - Measured by ``make test`` (``review_r9_dirty_stream``, R beats)
     - 0.931
     - 0.892

A pool entry is held 5 cycles for the victim readout, 3 from the read pick to
AR, 100 in memory, one cycle per beat, and 9 from the last beat to the read of
the target (close, fill-done pass through T3, target sequencer). That is 117
cycles plus the beats of a line.

The W figures are 0.934 and 0.896. Both builds stay below the bound because
the pool runs nearly full. The R channel is busy in most cycles, and the
memory model interleaves the beats of ready bursts, so a burst ends about 10
(large) and 13 (small) cycles later than on an idle channel, and a pool entry
is held about 131 and 138 cycles. The stores that find the pool empty wait in
the replay queue (``WaitPool``), and a release of n pool entries lets only the
n oldest of them re-enter. A freed entry stays idle until the store that its
release woke reaches T3, on average about 6 (large) and 5 (small) cycles, so
30.5 of 32 and 15.4 of 16 entries are in use. Little's law then gives
30.5 x 4 / 131 = 0.93 and 15.4 x 8 / 138 = 0.89. When every release let every
waiting store re-enter, one of them was often already between T0 and T3, an
entry idled about 4 and 3 cycles, and the stream ran at 0.945 and 0.910, at
the cost of 0.274 and 0.643 replay passes per cycle (0.263 and 0.114 now).

Freeing the pool entries only with the MSHR gives 0.91 and 0.86.

The test fails when either figure falls below the bound less a margin of
0.08 in the large build (0.92) and 0.12 in the small one (0.88). The margin
is the loss to the pool described above (0.07 and 0.11) plus 0.01 for
variation between seeds.

Data banks
----------

``bxw_data`` has four banks, one per sector index, each addressed by frame
(set and way). Commands from the tag pipeline and from ``bxw_mshr`` enter
per-bank queues in order. A fill write has priority at its bank, so a hit and
a fill proceed together on different banks. A read-modify-write marks its
sector in the bank's scoreboard from the bank read to the bank write. An atomic
is performed by ``bxw_atomic`` as a masked write computed from the old sector,
so masked stores and atomics share the bank's write register. A masked store
or atomic to a marked sector takes the merged data from that register instead
of reading the bank, so a stream of them to one sector proceeds one per cycle.
Reads, full writes and readouts of a marked sector wait for the write. The
FP32 adder takes three stages, and its sum is written two cycles after an
integer result would be. A command with ``hold`` set sends its response to
``bxw_binv`` on ``held_*`` instead of the router. Readout commands read the listed sectors of
a frame into the write-back buffer and report the entry done after the last
one. Every read, store and atomic produces exactly one response.

A fill-done command stays in the head register of the command queue for one
cycle per descriptor. The descriptor that dispatches next and its bank are
held in a register, which is loaded from the command as it enters the head
register and advanced to the next valid descriptor at each dispatch. The bank
selects therefore start from flops, and the descriptors still go out one per
cycle in slot order, with no idle cycle between commands.

Memory side
-----------

The write-back buffer has ``Cfg.WbLines`` entries banked by sector. An entry is
freed after its last W beat. The write tracker keeps the line address of every
write from T3 until its B response, and writes use AWID equal to the tracker
index. Writes for one line are issued one at a time in order. The W channel
is fed by a two-entry queue whose head is a register, so ``axi_wdata_o``,
``axi_wstrb_o`` and ``axi_wlast_o`` are driven from flops. A pop loads the
head from the second entry, or from the incoming beat when the second entry is
empty, and the handshake is that of a plain two-entry FIFO.

Read beats reach ``bxw_mshr`` through a two-entry slice. ``axi_rready_o`` is
high while the slice has room. It leaves a register of its own, which is loaded
at every edge with the room that the slice will have in the next cycle (low in
the first cycle after reset), so no input of ``bxw_mem`` reaches the port. A
beat with an RID of 128 or more belongs to an AXI5 atomic. It is taken in the
same cycles as a fill beat but goes around the slice to the atomic table of
``bxw_mem``, which registers it and finds its entry in the next cycle. The
table holds an entry for every atomic in flight and never refuses a beat, so an
atomic beat waits only while the slice is full, and a fill or atomic beat is
taken in every cycle in which the slice has room.

An atomic beat that waits at the port also holds back the beats behind it,
because the memory keeps it until ``RREADY`` is high. This cannot deadlock.
The slice drains into the R queue of ``bxw_mshr``, whose beats wait only for
the drain of their entry and for the fill port of ``bxw_data``, and neither of
these waits for an AXI5 atomic to complete.

The register file registers ``PRDATA`` and ``PSLVERR`` at the end of the setup
phase from the address that the master holds into the access phase, so no APB
output depends on an input in the same cycle. A ``COUNTER_LO`` read arms the
snapshot in its setup phase, and the snapshot is taken at the end of the access
phase, when the carry pending at the setup phase has reached the high half.

Signals between units
---------------------

Each signal is named here as the output of its source unit (suffix ``_o``).
The sink uses the same name with ``_i``. The top connects them by name.

.. list-table::
   :header-rows: 1

   * - Source to sink
     - Signals
     - Meaning
   * - ingress to tagpipe
     - ``issue_valid``, ``issue_op`` (``op_t``), with ``issue_ready`` back
     - One operation per cycle. ``issue_ready`` is low while frozen, held,
       or when ``bxw_mshr`` takes T1.
   * - mshr to tagpipe
     - ``inject_valid``, ``inject_op`` (``op_t``), with ``inject_ready``
       back
     - Fill-done passes and targets. Wins T1 over ``issue_op``. Fill-done
       passes and targets take turns, and an offered operation stays offered
       until it is taken.
   * - tagpipe to ingress
     - ``replay_valid``, ``replay_op`` (``op_t``)
     - An ingress operation that cannot proceed at T3.
   * - tagpipe to ingress
     - ``retire`` (pulse)
     - An ingress operation left T3, performed or replayed.
   * - tagpipe to ingress
     - ``credit_take``, with ``credit_ok`` back
     - ``credit_take`` is high when the operation in T3 takes an issue
       credit. ``credit_ok`` is high while the registered count is not zero.
       T3 is the only taker, so the count is exact there.
   * - tagpipe to ingress
     - ``order_line``, ``order_seq``, ``order_sm``
     - Line, sequence number and SM of the operation in T2, from its
       register.
   * - ingress to tagpipe
     - ``order_match``, ``replay_waiting``, ``evict_waiting``,
       ``hold_sm_waiting``
     - ``order_match`` is high when an entry of either replay queue that
       orders the operation holds the line of ``order_line`` with an older
       sequence number, compared combinationally and registered at T3 by the
       tag pipeline. The flags are registered and tell that the queues hold a
       ``WaitMshr`` or ``WaitPool``, or a ``WaitEvictJob`` entry, and that the
       hold queue holds a ``WaitSm`` entry or one is on its way from it to
       T3.
   * - tagpipe to ingress
     - ``init_done``
     - The tag RAM walk after reset is complete. No request is accepted before.
   * - mshr, tagpipe to ingress
     - ``unblock`` (pulse, ORed in the top)
     - An MSHR, pool, write-back or tracker entry was freed, a replayed
       request left T3 without being replayed again, or a miss was replayed
       with ``WaitVictim``. Releases every shared entry but ``WaitPool`` ones.
   * - mshr to ingress
     - ``pool_release``
     - Number of store-data pool entries freed in the cycle, combinational
       from the free map, so that a freed entry idles no longer than a
       registered unblock pulse left it. Releases as many ``WaitPool``
       entries of the shared queue, oldest first, which are offered in the
       same cycle.
   * - binv to ingress
     - ``hold_release`` (pulse, also ORed into ``unblock``)
     - A read slot was released or an eviction job freed. Opens the hold
       queue while it holds a ``WaitReadHold`` or ``WaitEvictJob`` entry.
   * - binv to ingress
     - ``sm_unblock``
     - A store waiting for admission may now pass (see Invalidations and
       budgets). Opens the hold queue.
   * - tagpipe to mshr
     - ``cam_line`` (T2 line), with ``cam_hit`` and ``cam_index`` back
     - Combinational CAM compare in T2. Only entries not yet freed match.
   * - tagpipe to mshr
     - ``status_index`` (T3), with ``status`` (``mshr_status_t``) back
     - Live state of one entry for the T3 confirmation.
   * - mshr to tagpipe
     - ``alloc_ok``, ``alloc_index``, ``pool_ok``, ``pool_index``,
       ``wb_ok``, ``wb_index``, ``tracker_ok``, ``tracker_index``
     - Registered. ``*_ok`` is true while at least two entries are free, and
       the index is the head of the free list.
   * - tagpipe to mshr
     - ``alloc_valid``, ``alloc`` (``mshr_alloc_t``)
     - Allocation at T3. Takes the offered MSHR index, and the pool,
       write-back and tracker indices named in it.
   * - tagpipe to mshr
     - ``append_valid``, ``append`` (``mshr_append_t``)
     - Target appended at T3.
   * - tagpipe to mshr
     - ``filldone_valid``, ``filldone_index``
     - The fill-done pass left T3.
   * - tagpipe to mshr
     - ``free_valid``, ``free_index``
     - The operation carrying ``last`` left T3. The MSHR no longer matches in
       the CAM from the next cycle.
   * - tagpipe to data
     - ``cmd_valid``, ``cmd`` (``data_cmd_t``)
     - Accepted unconditionally.
   * - data to tagpipe
     - ``cmd_almost_full`` (registered)
     - Freezes the tag pipeline.
   * - mshr to data
     - ``fill_valid``, ``fill`` (``fill_write_t``), with ``fill_ready`` back
     - Fill write. ``lanes`` selects the halves of the sector written (both
       when the AXI beat is a whole sector).
   * - data to mshr
     - ``wb_write_valid``, ``wb_write`` (``wb_write_t``), with
       ``wb_write_ready`` back
     - Victim sector into the write-back buffer.
   * - mshr to data
     - ``drain_start``, with ``drain_done`` back
     - A drain covers every command accepted before its start cycle, and one
       runs at a time. A fill beat of an MSHR is written only after a drain
       that began after the MSHR's allocation has ended.
   * - data to mshr
     - ``cmd_busy`` (registered)
     - Two or more commands wait behind the head. The MSHR holds back
       fill-done passes not yet offered while it is high, for at most 16
       cycles.
   * - data to mshr
     - ``readout_done_valid``, ``readout_done_wb``
     - Every listed sector of the readout is in the write-back buffer.
   * - data to resp
     - ``rsp_valid``, ``rsp_sm``, ``rsp`` (``rsp_t``), with ``rsp_ready``
       back
     - One response per cycle.
   * - mshr to mem
     - ``ar_valid``, ``ar_id``, ``ar_line``, with ``ar_ready`` back
     - Full-line read.
   * - mem to mshr
     - ``r_valid``, ``r_id``, ``r_data``, ``r_resp``, ``r_last``, with
       ``r_ready`` back
     - Read beats.
   * - mshr to mem
     - ``aw_valid``, ``aw_id``, ``aw_line``, with ``aw_ready`` back, and
       ``w_valid``, ``w_data``, ``w_strb``, ``w_last``, with ``w_ready`` back
     - Full-line write-back, WSTRB clear on clean sectors. With
       ``aw_sector`` set, a write-through of sector ``aw_sector_index``
       with the strobes on W.
   * - mem to mshr
     - ``b_valid``, ``b_id``, ``b_resp``
     - Write responses, always accepted.
   * - mshr to mem
     - ``amo_valid``, ``amo_id``, ``amo_addr``, ``amo_op``, ``amo_size``,
       ``amo_operand``, ``amo_compare``, with ``amo_ready`` back
     - AXI5 atomic of a system-scope request (AWID 128 plus ``amo_id``).
       At most eight are in flight.
   * - mem to mshr
     - ``amo_done_valid``, ``amo_done_id``, ``amo_done_data``,
       ``amo_done_error``
     - The R beat and the B response of an atomic have both arrived. There
       is no ready. R beats and B responses of atomics never reach ``r_*``
       and ``b_*``.
   * - tagpipe, mshr to mem
     - ``events`` (``events_t``)
     - One-cycle event pulses, ORed in the top, counted by the registers.

Tracking and back-invalidation
------------------------------

``bxw_binv`` holds ``Cfg.Jobs`` jobs. A job records its line address, its set,
whether it was created by a store or atomic (a store job) or by an eviction,
and two SM vectors: the SMs still to be sent an invalidation and the SMs still
to acknowledge. A job is live while either vector is not zero. A job whose
vectors have both reached zero is dead. It is freed, and its index broadcast
on ``job_done``, on the next edge, whatever T3 does in that cycle. A freed
index is kept out of the free list for four cycles, so an operation that found
it in the T2 lookup is past T3 before it can be reused. T3 also confirms every
index against the live table (live and same line), so a stale index is never
merged into.

The job command of T3 is registered in ``bxw_binv`` and written into the table
one cycle later, so no T3 decision reaches the table, the free list or the
eviction count in the cycle in which it is made. In the cycle in which the
command waits in its register, the unit answers as if it had been written:

* a created job matches both CAM lookups and is reported live by its index.
  Its line is written into the table with the rest of the command, so the
  status port returns the line only from the next cycle. T3 asks for such a job only through the
  correction for the store job in T4, which knows the line and takes the
  liveness alone.
* a merge that adds SMs to a job whose vectors have just emptied keeps the job
  live and out of the free list.
* the offered free index and the eviction-class offer each have a second
  choice that excludes the waiting create, and that choice is offered in the
  cycle after a create.

A merge adds only SMs that are in neither vector and that did not acknowledge
the job in the cycle of the command, which is the vector that T3 saw. The
first invalidation of a new or merged SM leaves one cycle later than it would
from a table written at T3. A reused index becomes visible to the lookups no
earlier than before, so the four-cycle quarantine still holds.

Capacity is reserved in classes. A store or atomic that is held on a job
takes an issue credit (``Cfg.IssueCredits``), which covers one job and one
held response. Eviction jobs, and the removal jobs of system-scope atomics,
are limited to ``Cfg.EvictJobs`` and are checked at T3. Reads that must wait
for a job take one of ``Cfg.ReadHolds`` held slots, also checked at T3. The
table therefore never overflows: ``Cfg.Jobs = Cfg.IssueCredits +
Cfg.EvictJobs`` and ``Cfg.HeldResps = Cfg.IssueCredits + Cfg.ReadHolds``.

The credit is taken at T3, from the registered count in ``bxw_ingress``, by a
store or atomic from the ingress that is performed and held on a job (it
creates a store job or merges into a live one). It is returned when its held
slot is released. No other operation takes one, and MSHR targets never hold
one. A store or atomic that is queued on a miss cannot need a job when its
target is performed, because T3 queues it only when no other SM can share the
line by then: every later request of the line meets the MSHR, so sharers are
added only by read targets of the MSHR, and a store or atomic is not queued
behind a read target of another SM or on a resident line with another sharer
(``WaitFill``). The AR of an MSHR waits for the live job of its line, so no
job is live when its targets are performed. The assertions
``target_never_held``, ``held_write_has_credit``, ``store_job_has_credit``
and ``credit_only_for_held_write`` check these rules.

A store or atomic that would be held on a job needs an invalidation of every
SM in its other sharers. It is admitted only when each of them can take one
more invalidation in the current window (``sm_admit``, see Invalidations and
budgets). ``sm_admit`` is registered and does not see the job command of the
previous cycle, so the tag pipeline keeps the SMs named by the counted command
that it issued in the previous cycle, and for those SMs it reads
``sm_admit2``, which tells that the SM can take two more. A store or atomic
that is not admitted is replayed with ``WaitSm`` and takes no credit and
issues no command, and its missing SMs go to ``bxw_binv`` on ``refused``.
An admitted store or atomic that finds the credit count at zero is replayed
with ``WaitCredit``. Both wait in the hold queue, in the places of their own
SM.

A system-scope atomic that removes a line with sharers, and an allocation
whose victim line has a live store job to which its eviction adds sharers,
are admitted in the same way and replayed with ``WaitSm`` when they are not.
These commands, and the creates and merges of held stores and atomics, are
marked ``counted``. Plain eviction jobs are not counted and are never refused
for the budget.

Stores that were refused go first. The tag pipeline keeps a bit per SM that
is set by a refusal for that SM and cleared when a ``WaitSm`` replay is
admitted for it, and every bit clears while ``hold_sm_waiting`` is low. While
the bit of an SM is set, a store or atomic that needs it and does not come
from the hold queue as a ``WaitSm`` replay is refused too. The waiting stores
leave the hold queue in order and ahead of new requests, so they take the
SM's tokens first, oldest first.

The tag pipeline issues at most one job command (``job_cmd_t``) per operation
at T3:

.. list-table::
   :header-rows: 1

   * - Operation at T3
     - Job command
   * - Store or atomic performed on a line with sharers other than the writer,
       no live job for the line
     - ``create``, ``store``, ``counted``, the other sharers in ``sms``,
       ``hold``. Takes an issue credit.
   * - Store or atomic performed on a line with a live job
     - Merge into the live job with the other sharers (``bxw_binv`` adds only
       SMs in neither vector), ``counted``, ``hold``. Takes an issue credit.
   * - Read performed on a line with a live job
     - Merge with ``sms`` zero, ``hold`` and ``hold_read``. Delivered
       untracked. Replayed (ingress) when no read slot is offered.
   * - Allocation whose victim has sharers, no live job for the victim line
     - ``create`` with the victim's sharers, not ``store``, no hold. Replayed
       when no eviction job is offered.
   * - Allocation whose victim line has a live job
     - Merge with the victim's sharers, ``counted`` (the job is a store job),
       no hold. Replayed with ``WaitSm`` when a victim sharer is not
       admitted.
   * - System-scope atomic removing a line with sharers, no live job
     - ``create`` with the sharers, ``counted``, not ``store``, no hold.
       Takes an eviction job.

Sharer bits leave a way only in the cycle in which the same bits are named in
``sms`` of a job command for that line (an assertion checks this), so every
tracked copy is covered by the sharer vector or by a live job until its
acknowledge.

A held response is answered by ``bxw_data`` as usual, but with ``hold`` set
the response goes to ``bxw_binv`` (``held_write``) instead of the router. The
slot is released to the router once its response has arrived and its job is
dead. Releasing a store or atomic slot returns the issue credit. Releasing a
read slot, and freeing an eviction job, pulse ``unblock``.

An allocation names in ``mshr_alloc_t`` the live job of its victim line
(``wait_victim``) and the live job of its own line (``wait_own``). The AR of
the MSHR waits until ``job_done`` has been seen for both. A ``job_done`` in
the cycle of the allocation clears the wait at once.

When a store job dies, ``bxw_binv`` sends a job-done operation
(``OpJobDone`` with the line and set) into T1, behind MSHR operations and
ahead of the ingress. At T3 it clears inv pending of the line when the line is
resident and has no live job, so a later job of the line keeps the bit.

A line has invalidations outstanding exactly while one of its jobs is live.
T3 finds this with the job lookup: the CAM compare at T2, corrected for a
store job created by the operation in T4, and confirmed live at T3. Tracked
delivery (at a hit and in the fill-done descriptors), the rule that a line
takes its region's mode, and the drop of a victim fill of a resident line all
use this lookup, so they change state in the cycle after the last acknowledge.
Inv pending can outlast the job, because one freed job leaves ``bxw_binv`` per
cycle and its job-done operation then waits for T1. It is kept for the choice
of a frame, where T2 needs a mark on every way before the victim is known: a
way with inv pending is chosen as a victim only like a way with sharers, a
victim fill never takes it, and a failed fill does not release it. Every way
that is not busy and whose line has a live job has the bit set, because only a
store job can be live for such a line. The victim lookup at T3 is exact, so an
allocation that evicts such a way merges into its job and waits for it.

Invalidations and budgets
~~~~~~~~~~~~~~~~~~~~~~~~~

A job is counted when a command with ``counted`` created it or merged into it.
``bxw_binv_send`` keeps per SM the tokens left in the window (t), the link
credits (l) and the number of invalidations that counted jobs still have to
send to it (P), and takes the registered command as Q, one when it adds the SM
to a counted job. An invalidation is chosen per SM and cycle from the jobs
whose send bit for the SM is set. A counted invalidation goes first, round-robin
over the counted jobs, when t and l are at least 1. Otherwise an invalidation
of an uncounted (eviction) job may go, round-robin over those jobs, while the
SM's lock is set and t - (P + Q) and l - (P + Q) are at least 1, so an
eviction never takes the token or the link credit of an admitted
invalidation.

The flags of an SM are registered from the values of the next cycle (t after
this cycle's send and the refill at a window boundary, P after this cycle's
counted send with Q added, l after sends and returns), without the command
that T3 issues in this cycle:

* the lock is set while an uncounted job has an invalidation to send to the
  SM, l - P is at least 1 and t - P is at least 1, or 2 while ``want`` is set;
* ``sm_admit`` is set while t - P and l - P are at least 1, or at least 2
  while the lock is set;
* ``sm_admit2`` is the same with one more.

T3 admits for an SM by ``sm_admit``, or by ``sm_admit2`` for an SM that its
counted command of the previous cycle named (see Capacity), so the tokens
left never fall below P + Q while ``BUDGET`` is not lowered (assertion
``a_counted_covered``, proof ``binv_send``). ``want`` is set by a refusal for
the SM. At a window boundary it stays set only if a store was refused for the
SM in the window that ended and none was admitted for it, so stores and
evictions take turns when both wait and ``BUDGET`` is 1. Each class has its
own round-robin pointer, so counted sends never move the pointer past a
waiting eviction job.

``sm_unblock`` wakes the hold queue when ``sm_admit`` of an SM rises, or at a
window boundary, and a store was refused for that SM since the last wake, and
also when an SM refused in the previous cycle is admitted, because a store
refused only for the command in T4 can see its SM stay admissible without an
edge. Acknowledges and credit returns are taken every cycle. An invalidation
reaches ``inv_valid_o`` in the cycle after it is chosen, so the token windows
run one cycle ahead of the windows at the port. A window takes ``BUDGET`` and
``WINDOW`` from two cycles before it opens at the port, and the first window
from the first cycle after reset.

Region monitor and victim filters
---------------------------------

``bxw_share`` follows the tag pipeline stage by stage. It reads its monitor
RAM at T1 with the line of the accepted operation (``lookup_line``, whose bits
[40:5] are the region), compares at T2, and
presents the mode of the region (forced window, then ``POLICY``, then the
monitor) at T3. A read, write or atomic from the ingress that leaves T3
without a replay updates the entry of its region at T4. The unit keeps its own
forwarding from T4 and from the word written in the previous cycle, and it
moves its stage registers with the same ``t2_move`` and ``advance`` enables as
the tag pipeline. The monitor set is an XOR fold of the 36 region bits into 6
bits, the tag is the upper 30 region bits, and each set replaces its ways in
round-robin order. An entry stores the full 32-bit monitor epoch number, and
the age of an entry is found by equality compares with the current number and
the two before it, so no subtractor is needed.

Each entry also stores its sharing degree, the number of bits set in its
presence bitmap. T3 increments it in the update that sets a new presence bit
and clears it with the bitmap when the entry enters a new epoch, so T2 only
selects the degree of the hit way and no population count sits behind the T2
forwarding. The assertion ``written_degree_matches`` checks the stored degree
against the bitmap on every write.

The two victim write filters are flop vectors of ``Cfg.FilterBits`` bits
indexed by an XOR fold of the line address into 10 bits. A store or atomic performed at T3 sets
its bit in the current filter, and the filters rotate when ``epoch_o``
advances. T3 checks a victim fill combinationally against both filters and
``epoch_o``.

Victim fills and exclusive lines
--------------------------------

A victim fill at T3 is dropped for the reasons in the interface
specification, and also while an older replay of its line waits, so that a
fill never passes a store of its own SM. The MSHR CAM and a write tracker CAM
on the same T2 line give the in-flight cases. Only a store job created by the
operation in T4 needs a correction at T3. An eviction or a dirty victim
readout in T4 retags its set, which holds every operation of that set in T2,
and a victim line is always in that set (the assertion
``retag_ahead_never_same_set`` checks it). A kept fill of a resident line writes its
sector (``DataWrite`` with every mask bit, answered ``RspVictimAck``) and sets
it valid and clean. A fill of an absent line takes an invalid way, or else a
clean way without sharers, inv pending or busy, retags it with the region
mode, and writes the sector. Nothing else is written.

A read hit on an exclusive line without sharers is delivered with ``hint``
and the epoch, and a clean sector is cleared. The fill-done pass and target
replays never clear a sector.

Additional signals
------------------

.. list-table::
   :header-rows: 1

   * - Source to sink
     - Signals
     - Meaning
   * - tagpipe to binv
     - ``job_cam_line``, ``victim_cam_set``, ``victim_cam_tag`` (T2), with
       ``job_cam_hit``, ``job_cam_index``, ``victim_cam_hit``,
       ``victim_cam_index`` back
     - Combinational lookup of live jobs. The job lookup compares the line.
       The victim lookup compares the job's set with the registered T2 set
       and the upper line bits of the job with the tag of the chosen victim
       way. A job is created with the set of its line, so the two compares
       together name exactly one line, and the fold of the tag into a line
       address is kept off the path.
   * - tagpipe to binv
     - ``job_status_index``, ``victim_status_index`` (T3), with
       ``job_status``, ``victim_status`` (``job_status_t``) back
     - Live state of the looked-up jobs from the registered table and the
       registered job command.
   * - binv to tagpipe
     - ``job_ok``, ``job_index``, ``evict_job_ok``, ``held_index``,
       ``read_hold_ok``
     - Registered offers, with ``job_index`` and ``evict_job_ok`` chosen
       between two registers by the registered job command. ``job_index``
       and ``held_index`` are free entries. ``evict_job_ok`` and
       ``read_hold_ok`` are true while at least one eviction job or eight
       read slots remain after the allocation of the current cycle.
   * - tagpipe to binv
     - ``job_valid``, ``job_cmd`` (``job_cmd_t``)
     - One job command at T3, written into the table in the next cycle.
   * - binv to tagpipe
     - ``jobdone_valid``, ``jobdone_op`` (``op_t``), with ``jobdone_ready``
       back
     - Job-done operation into T1.
   * - binv to mshr, tagpipe
     - ``job_done_valid``, ``job_done_index``
     - A job died and was freed.
   * - binv to mshr
     - ``target_hold_ok``
     - At least four read slots are free. A read target that follows a
       store or atomic of its MSHR leaves the target sequencer only while it
       is high (see MSHR life).
   * - data to binv
     - ``held_valid``, ``held_index``, ``held_sm``, ``held_rsp``
     - A response of a held command. Always accepted.
   * - binv to resp
     - ``rsp_valid``, ``rsp_sm``, ``rsp``, with ``rsp_ready`` back
     - Released held responses.
   * - binv to ingress
     - ``credit_return`` (1 bit)
     - A store or atomic slot was released, which returns its issue credit.
       No other unit returns credits.
   * - binv to tagpipe
     - ``low_budget``
     - Registered. Some SM has fewer tokens than ``LOW_MARK``, fewer than
       four jobs are free, or no eviction job is offered.
   * - binv to tagpipe
     - ``sm_admit``, ``sm_admit2`` (one bit per SM)
     - Registered. The SM can take one, or two, more invalidations of
       admitted stores in the current window, without the job command that
       T3 issues in the cycle in which the flags are computed.
   * - tagpipe to binv
     - ``refused`` (one bit per SM)
     - The SMs that a store, atomic, removal or eviction merge refused at T3
       needed and was not admitted for.
   * - mshr to tagpipe
     - ``tracker_cam_hit``
     - A write tracker entry holds the T2 line (``cam_line``).
   * - tagpipe to share
     - ``lookup_valid``, ``lookup_line`` (T1), ``t2_move``, ``advance``,
       ``update_valid``, ``update_sm`` (T3), with ``mode`` (T3) back
     - Region mode for the operation in T3, and the monitor update.
   * - tagpipe to share
     - ``mark_valid``, ``mark_line`` (T3), ``check_line``, ``check_epoch``
       (T3), with ``check_drop`` back
     - Victim write filters.

Invariants
----------

The seven invariants of the slice are checked in every simulation by
concurrent assertions in the units that hold the state. Each invariant is
split into local properties whose conjunction implies it.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Assertions
   * - A copy delivered tracked stays in the sharer vector of a resident line
       until its invalidation is acknowledged
     - ``tracked_read_is_sharer`` and ``tracked_descriptor_is_sharer`` (a
       tracked delivery sets the SM in the new word), ``sharers_leave_only_into_a_job``
       (bits leave a way only into a job command for that line),
       ``a_ack_expected`` and ``a_free_only_dead`` (a job bit is cleared only
       by the acknowledge of that SM, and a job is freed only when empty)
   * - A store or atomic to a tracked line is acknowledged only after every
       other sharer has acknowledged its invalidation
     - ``shared_write_is_held`` (the response is held on the job),
       ``a_release_ready`` (a held slot is released only after its job died),
       ``a_merge_live_same_line``
   * - No frame is refilled until all invalidations for its previous line are
       acknowledged
     - ``shared_victim_waits`` (an allocation whose victim had sharers or a
       live job waits on it), ``a_ar_jobs_clear`` and ``a_ar_head_jobs_clear``
       (the AR of an MSHR leaves only with both waits clear),
       ``a_victim_wait_cleared``
   * - A victim fill never overwrites newer data
     - ``kept_fill_is_safe`` (a kept fill writes only an invalid sector, with
       the filters clear and no MSHR, tracker entry or live job, and takes a
       new frame only from a clean way without sharers or inv pending)
   * - Every request gets exactly one response
     - ``response_has_request`` in the top (per SM and tag), ``targets_complete``
       and ``injected_ops_never_replay``, ``a_gone_once_used`` (a held slot
       answers once). The harness checks at the end of every test that
       nothing is outstanding.
   * - No SM receives more invalidations than its budget in any window
     - ``a_send_needs_credit_and_token``, ``a_window_budget`` (a shadow count
       per SM and window), ``a_token_bound``
   * - Invalidations never wait on the request channel
     - ``a_counted_progress`` (an SM with an admitted invalidation to send
       and a link credit is sent one in the next cycle), ``a_evict_progress``
       (an eviction invalidation with its token and link credit is sent
       within ``Cfg.Jobs`` cycles) and ``invalidation_has_credit`` in the top.
       The invalidation outputs depend only on the job table, credits and
       tokens.
   * - An admitted invalidation has its token in its window
     - ``a_counted_covered`` (tokens left cover the admitted invalidations
       still to send, the registered command's included, except after a
       lower ``BUDGET``), ``a_counted_admitted`` (a counted command names
       only admitted SMs)

System scope
------------

A system-scope store that hits is performed at T3 exactly like a GPU-scope
store, jobs and held responses included, and its sector is left valid and
clean. T3 also takes a write-back buffer entry and a write tracker entry for
the write-through, and the request is replayed when either is missing. The
data command is ``DataRmw`` with ``through`` set whatever the mask, because the
write-through needs the merged sector. ``bxw_data`` writes the bank, copies the
merged sector into the write-back entry instead of answering, and reports the
entry on ``readout_done`` like a readout. T3 gives ``bxw_mshr`` the
write-through record (``through_t``) in the same cycle. Its strobes are every
byte when the sector was dirty before the store and the store mask otherwise.

The write-back buffer drains a write-through entry as one sector with
``aw_sector`` set and the strobes of the record. It leaves in readout order
and waits, like a write-back, until the line has no earlier write awaiting its
B response. The tracker keeps the acknowledge record (SM, tag, hold and held
index) by tracker index. At the B response the entry no longer counts as a
write of its line for the read, atomic and victim-fill lookups, but the index
stays taken until the acknowledge has left, so the record cannot be
overwritten. The acknowledge is ``RspWriteAck`` with ``StatusBusError`` for
SLVERR or DECERR and ``StatusOk`` otherwise. A failed write-through sets
neither ``WB_ERROR`` nor the write-back counter, which counts line write-backs
only. A store held on a job sends its acknowledge to ``bxw_binv`` on the held
port, which the top shares with ``bxw_data`` (the data banks first), and
``bxw_binv`` releases it when the job is dead. Any other acknowledge goes to
the router as its third source.

A system-scope store that misses allocates an MSHR for its line without a
target (``targetless``) and is replayed in the same cycle. It meets the live
MSHR until the fill is done, like every system-scope request, and then hits.
A replayed system-scope request carries ``fill_waited`` once it has fetched or
met an open MSHR, and it is then counted as a miss, not a hit, when it is
performed. ``fill_live`` is set on a replay whose own pass fetched or met an
open MSHR and is cleared otherwise, so it names the fill that the request
waits for now.

A store that waits for a fill in this way is not a target, so the failed
fill-done pass cannot answer it. Instead, the tag pipeline raises
``fill_end`` with the line (``fill_end_line``) in the cycle that every
fill-done pass leaves T3, and ``fill_error`` with it when the fill failed.
Every waiting operation of that line with ``fill_live`` set has it cleared at
the next clock edge, wherever it waits, and a system-scope store among them
is marked with ``fill_failed`` when the fill failed.
``bxw_ingress`` marks its replay queue entries, the operation being loaded
into T0 and the one held there, and the tag pipeline marks the operation
loaded into or held in T2. No such store can be in T3 behind the pass, because
the pass retags and holds an operation of its set in T2. A store with
``fill_failed`` that reaches T3 without an older replay of its line ahead is
answered with a ``DataRespond`` command (``RspWriteAck`` with
``StatusBusError``) and is counted as a miss. It is
neither performed nor written through, and it updates neither the region
monitor nor the write filter. It keeps its place in the replay order like any
other replay, and it is answered even when a new MSHR for the line is live by
then.

A store of the line that had not yet fetched or met the MSHR when the fill
failed is not marked, and it fetches the line again. This includes a store
that the same-line hazard check held in its SM queue while the marked store
waited in the replay queue.

A store whose fill ended without an error has ``fill_live`` clear, so a
later failed fill of the line marks it only when a later pass met that fill.
An older request of the line that still waits can allocate the next MSHR
while the store waits in a replay queue. The store, replayed for order behind
it, normally meets that MSHR at its next pass and then waits for its fill. If
it stays in the queue until that fill has failed, it is not marked, and it
fetches the line itself at its next pass.

A system-scope atomic takes an MSHR (``system_atomic``) and one of eight atomic
slots (``system_ok``), and replays when either is missing. The MSHR is closed
and marked issued from its allocation, so it never reads and every later
request to the line is replayed until it frees. When the line is resident, T3
reads out its dirty sectors into a write-back buffer entry with a tracker
entry (the readout of a victim whose line is the atomic's own), puts every
sharer, the requester included, into an eviction job or merges them into the
live job of the line, and clears the way. The operation in T2 of the same set
holds for one cycle, as behind a retag. The atomic marks the victim write
filter, takes no issue credit, and it is counted neither as a hit
nor as a miss.

The slot checks the tracker for its line one slot per cycle. A write of the
line cannot start while the MSHR is live, so a slot that has once seen no
write stays clear. The atomic is sent on the ``amo`` port when its slot is
clear and its MSHR has the readout done and no job wait. ``amo_done`` gives
the old value, which is answered as ``RspAtomic`` (``StatusBusError`` when the
atomic failed). Once the answer has left, the MSHR is freed in the first cycle
without a free from T3. A system-scope ``AmoFadd`` is a bad request.

.. list-table::
   :header-rows: 1

   * - Source to sink
     - Signals
     - Meaning
   * - tagpipe to mshr
     - ``through_valid``, ``through`` (``through_t``)
     - Write-through at T3, with the write-back and tracker indices offered
       in that cycle.
   * - tagpipe to ingress
     - ``fill_end``, ``fill_error``, ``fill_end_line``
     - A fill-done pass left T3, with ``fill_error`` when the fill failed.
       The ingress clears ``fill_live`` in the waiting operations of the
       line and marks the system-scope stores among them after a failure.
   * - mshr to tagpipe
     - ``system_ok``
     - Registered. An atomic slot is free after the allocation of the current
       cycle.
   * - mshr to mem
     - ``aw_sector``, ``aw_sector_index``
     - The write is a write-through of one sector.
   * - mshr to resp
     - ``rsp_valid``, ``rsp_sm``, ``rsp``, with ``rsp_ready`` back
     - Write-through acknowledges that are not held, and atomic results.
   * - mshr to binv
     - ``held_valid``, ``held_index``, ``held_sm``, ``held_rsp``, with
       ``held_ready`` back
     - Held write-through acknowledges. ``held_ready`` is low while
       ``bxw_data`` presents a held response.
