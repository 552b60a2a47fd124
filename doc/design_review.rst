Design review
=============

The architecture was reviewed before any RTL was written by reviewers who
worked concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and the performance budgets. A
second review of the plan added the cases R16 to R21, and a review of the
tracking and back-invalidation design as built added R22 to R27. R28 was
found by a top-level test that hung. A code review of release 1.0 added R29 and
R30. R31 was found in release 1.0.1 by a test at the ports, and a review of
its fix, the issue credit taken at T3 with a wait for a throttled SM, added
R32 to R38. A review of the plan that let stores wait for a throttled SM
without holding shared capacity, and keep their SMs issuing, added R39 to R50,
and the pipeline model of that plan added R51.
Every case below held for the plan or the design in which it was found. The last column names the test or run that
covers it. A case whose fix is not complete keeps its failing test in the
suite, listed as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A read hit adds an SM to a set at T4 while a store to the same line
       reads the set at T1. The RAM returns the old word, so the store sees
       no sharer and drops the reader from the vector.
     - Data corruption
     - T2 also forwards from a register of the word written in the previous
       cycle. The monitor RAM gets the same bypass.
     - ``review_r1_store_behind_read``, and the pipeline model
   * - R2
     - Forwarding from T3 back into T2 puts the victim select, the new word,
       the T2 multiplexer and sixteen tag compares in one cycle (about 4.5 ns).
     - Timing
     - T2 forwards from registered words only, T3 takes its word from the T4
       register, T2 holds one cycle after a retag of its set, and the freeze
       comes from registered almost-full flags.
     - ``make synth`` on the large build: the T2 result registers have no
       T3 decision among their sources. The region monitor keeps a sharing
       degree per entry, so T2 only selects it, and the release run meets
       the clock by 15.1 ps before buffering
   * - R3
     - Two reads and a store wait on one absent sector in an exclusive region.
       The first replayed read drops the clean sector and the others bounce,
       so the MSHR waits for a target that never completes.
     - Hang, lost response
     - The fill-done pass serves every read target ahead of the first store.
       Target replays never drop an exclusive sector or bounce, and system
       scope requests meeting a live MSHR are replayed instead of merged.
     - ``review_r3_exclusive_targets``
   * - R4
     - With every MSHR busy an SM stores to an absent line and then loads it.
       Both are replayed and the load can take the MSHR first.
     - Data corruption, livelock
     - Issue sequence numbers, and a request is replayed only behind older
       entries of its line.
     - ``review_r4_replay_order``, ``model_ce3_replay_overtake``
   * - R5
     - A sector miss on a resident line with a dirty sector gets an AXI error,
       and the frame is released invalid, losing an acknowledged store.
     - Data corruption
     - Only a frame allocated for an absent line is released invalid.
     - ``review_r5_fill_error_resident``; ``axi_fill_error`` covers the absent line
   * - R6
     - A store empties the sharer vector while its invalidation waits for
       tokens, and a miss in the same set refills the frame at once.
     - Invariant broken
     - Per-way inv pending bit, chosen as a victim only like a shared way.
       An MSHR waits for every job on its victim's line.
     - ``review_r6_budget_refill``, ``corner_budget_miss_sharers``
   * - R7
     - The streaming budget assumed one pass per line, but a stream reading
       every sector costs nine tag pipeline passes per line.
     - Performance
     - The fill-done pass serves the read targets. The target is measured on
       a primary-miss stream and the full-line stream is reported beside it.
     - ``perf_stream``, both streams in both builds
   * - R8
     - Two link credits sustain one invalidation per miss only if the credit
       round trip stays under 9.4 cycles.
     - Performance
     - Eight link credits, and budget reset values that do not throttle.
     - ``review_r8_inclusive_stream``
   * - R9
     - Write-back entries held until the B response limit a dirty stream to
       about 16 percent of AXI bandwidth.
     - Performance
     - Data slot freed after the last W beat, line address kept in a write
       tracker until B, buffer banked by sector.
     - ``review_r9_dirty_stream``
   * - R10
     - A hinted sector held across four epoch advances presents a matching
       two-bit epoch after its line was written and evicted.
     - Data corruption
     - The epoch is 48 bits wide in hints and victim fills and is compared in
       full (see R21). The L1 still clears hints two epochs old.
     - ``review_r10_victim_epochs``
   * - R11
     - A store merges into a job whose last acknowledge arrives while the
       store is at T2, after the index was reused for another line.
     - Data corruption, hang
     - A completed job index is not reused until every operation that looked
       it up has left T3, and T3 confirms the line address.
     - ``review_r11_ack_meets_store``
   * - R12
     - Keeping the writer as a sharer sends one SM two invalidations for one
       job when two SMs store to a flag line in turn.
     - Data corruption, performance
     - New sharers are the old ones intersected with the writer, and a merge
       adds only SMs in neither set of the job.
     - ``review_r12_flag_line``
   * - R13
     - A read appended as the MSHR picks its last target is lost.
     - Lost response
     - The MSHR closes before reading its target list and takes no target
       afterwards. Later requests are replayed.
     - ``review_r13_read_at_last_beat``
   * - R14
     - An atomic followed by a read of its sector, two masked stores to one
       sector, or a masked store followed by a readout all read the bank
       before the first write.
     - Data corruption
     - Per-bank scoreboard of sectors with a read-modify-write in flight.
     - ``review_r14_masked_stores``, ``review_r14_atomic_then_read``
   * - R15
     - A 32-way arbiter with age escape, hazard mask, request multiplexer and
       set hash may not fit one cycle.
     - Timing
     - The ingress may take two stages within the hit-latency budget.
     - ``make synth`` on the large build: the two-stage arbitration meets the
       clock
   * - R16
     - SM1 holds X tracked with no tokens left. SM0 stores X, SM2 reads the
       new X untracked, then publishes a flag that SM1 acquires. SM1 still
       loads the old X from its surviving tracked copy.
     - Data corruption
     - Read data for a line with a live invalidation job is held until the
       job completes, like an atomic result.
     - ``review_r16_read_waits_for_job``
   * - R17
     - A line refetched into another frame while its eviction job still waits
       for SM1 gives SM1 a new tracked copy. A later store merges SM1 into the
       old job, whose stale acknowledge completes it.
     - Data corruption
     - The AXI read of an MSHR is issued only when no job for its own line is
       live, and a victim fill of a line with a live job is dropped.
     - ``review_r17_refetch_during_eviction``
   * - R18
     - A late job-done pass clears inv pending while a newer job for the same
       line is live, so the line is delivered tracked again too early.
     - Data corruption
     - Job-done clears inv pending only if no other live job for the line is
       found at T3.
     - ``review_r18_late_job_done``, ``job_done_only_without_job``,
       ``job_done_line_live``
   * - R19
     - A read overtaken in the L1 by its own SM's store installs the old value
       as a tracked copy, which no acquire removes.
     - Data corruption
     - L1 rule: an own store, atomic or acquire that meets an outstanding read
       of the line makes that read's data usable once and not installed.
     - ``review_r19_own_store_meets_read``, ``model_ce2_own_store_meets_read``
   * - R20
     - A system-scope store leaves its sector dirty, and the later write-back
       overwrites a newer value written by the host.
     - Data corruption
     - The sector is left clean after a system-scope store. A dirty sector is
       written through whole.
     - ``review_r20_system_store_clean``
   * - R21
     - A two-bit epoch wraps while a hinted response waits at a port, so a
       stale victim fill is accepted.
     - Data corruption
     - 48-bit epoch in hinted responses, victim fills and the epoch output,
       compared in full.
     - ``review_r21_epoch_wrap``
   * - R22
     - The token bucket refills in the last cycle of a window, but an
       invalidation chosen then appears on the port one cycle later, so a
       window at the port can carry BUDGET + 1 invalidations.
     - Invariant broken
     - The window counter runs one cycle ahead of the port, and the shadow
       count of the budget assertion is taken at the port.
     - ``review_r22_window_phase``, ``budget_throttle``, ``a_window_budget``,
       the boundary sweep in the back-invalidation unit testbench
   * - R23
     - Reads waiting for a read-hold slot sit in the shared replay queue, and
       while it is not empty every new miss is replayed too, so one throttled
       SM stops every port until its next window.
     - Performance
     - Requests that wait for a read slot or an eviction job, and the later
       requests of their lines, wait in a hold queue with one entry per SM
       (four since R29).
       Only a released read slot or a freed eviction job opens it, and it
       does not count against the issue of new requests. An SM with a
       waiting request issued no further request until it had left; since
       R37 it goes on until four of its requests are live. R29 sizes the
       queue for the live requests of an SM. The interface specification
       bounds the other ports at 0.90 of their unthrottled rate.
     - ``review_r23_throttled_readers``, ``throttled_sm_isolation``,
       ``hold_queue_bound``
   * - R24
     - ``target_hold_ok`` stops the targets of every MSHR, so a store miss to
       an unrelated line waits behind read targets held on a throttled job.
     - Performance
     - Only read targets behind their own MSHR's store or atomic target are
       gated.
     - ``review_r24_unrelated_target``, the MSHR unit testbench
   * - R25
     - The low-budget victim preference ignores the eviction job class, so a
       miss keeps choosing a shared victim while no eviction job is offered.
     - Performance
     - The low-budget signal is also raised while no eviction job can be
       offered, so new victim choices avoid shared lines. A miss whose shared
       victim finds no eviction job in a set that has a line without sharers
       is replayed with ``WaitVictim``, leaves the replay queue at once and
       chooses again with that preference. Misses that still wait for an
       eviction job wait in the hold queue (see R23 and R29),
       so misses of sixteen SMs waiting for eight eviction jobs leave the
       shared queue to other requests.
     - ``review_r25_eviction_class``, ``low_budget_prefers_unshared``, the
       tag pipeline and back-invalidation unit testbenches
   * - R26
     - A line keeps its inv pending bit after its last acknowledge until the
       job-done pass, which can come several cycles later, so reads are
       delivered untracked, victim fills dropped and the mode kept longer
       than the specification allows.
     - Specification departure, performance
     - Tracked delivery, the mode rule and the victim-fill drop use the
       live-job lookup. Inv pending only steers victim choice.
     - ``review_r26_tracked_after_ack``, ``read_without_job_is_tracked``,
       the tag pipeline unit testbench
   * - R27
     - A system-scope store keeps ``fill_waited`` after the fill that it
       waited for has succeeded, and a later failed fill of its line marks
       every waiting store with the flag, so the store could be answered
       with ``StatusBusError`` from a fill that it never waited for.
     - Wrong status
     - A replayed operation carries ``fill_live`` only when its last pass
       fetched or met an open MSHR of its line, every fill-done pass of the
       line clears it, and a failed fill marks only stores that carry it.
       A store that stays in a replay queue while an older request of its
       line starts and fails the next fill is therefore not marked.
     - ``system_store_older_fill_error``, ``system_store_later_fill_error``
       and ``system_store_fill_error`` check the status rule, and the tag
       pipeline unit testbench checks ``fill_live`` at T3. No test builds
       the case itself: in ``system_store_older_fill_error`` the store
       fetches the failing fill itself.
   * - R28
     - Reads of a line wait for order in the hold queue behind an older read
       of the line that waits for a read slot. Reads that overflowed into the
       shared queue while the hold queue was full move into it after its last
       ``hold_release``, unreleased. Once the older read has left, no read
       slot or eviction job is freed again, and the reads behind it wait
       for a pulse that never comes. While the port heads were compared with
       the hold queue, every SM whose head request was for the line stopped
       too.
     - Hang
     - A ``WaitOrder`` entry is written to the hold queue released when no
       entry ahead of it waits, and otherwise waits for the pulse that
       releases those entries. An assertion checks that no unreleased head of
       the hold queue waits for order alone.
     - ``replay_pool_release_hang``, ``one_line_hold_order`` (reads beyond
       the read slots of a held line, then a system-scope atomic, a read and
       four stores of the line behind them), ``budget_throttle``, and
       ``hunt_one_line`` over seeds 4001 to 4060 in both builds
   * - R29
     - Several SMs each send a burst of reads of a held line beyond the held
       read slots. Each SM has its first read and the reads already behind it
       in the pipeline written to the hold queue of one entry per SM, which
       fills, and the rest wait in the shared queue. New requests on every
       port then stop, and in the small build the reads that overflowed never
       left the shared queue.
     - Performance, hang
     - The hold queue has ``SmLiveOps`` (4) entries per SM, an SM takes no
       request from its port while four of its requests are live, no replay
       overflows into the shared queue, and an assertion checks that a hold
       push finds room.
     - ``hold_queue_bound``: ratio 0.240 in the large build and a hang in the
       small one before the fix
   * - R30
     - Stores that wait for a store-data pool entry are released with every
       other replay by any freed resource, and every pool release lets all
       of them re-enter, though only one can take the entry. In mixed
       traffic they take issue slots ahead of new requests.
     - Performance
     - A store that lacks a pool entry waits with ``WaitPool``, which only
       ``pool_release`` opens, one entry for each pool entry freed, oldest
       first. A woken store that is sent back for another reason hands its
       wake to the next one. The count leaves the MSHR unit unregistered, so
       a freed entry idles no longer than before. An assertion checks that
       the wakes never outnumber the entries freed.
     - ``review_r9_dirty_stream`` (replay passes per cycle), the tag pipeline
       unit testbench (``WaitPool`` only with its cause)
   * - R31
     - One SM runs out of tokens or link credits while another SM stores to
       ``Cfg.IssueCredits`` lines that it tracks. Every store took an issue
       credit at its port and keeps it while held on its job, so these
       stores hold every credit until the throttled SM's next window. No
       store or atomic of any SM is issued meanwhile, and the store at the
       head of each port holds back the reads behind it.
     - Performance (every port stalled for a window)
     - A store or atomic takes its credit at T3, and only when it can be held
       for invalidations. One whose invalidations would go to a throttled SM
       waits in the hold queue of its SM (``WaitSm``) without a credit, and
       one that finds no credit waits there too (``WaitCredit``).
     - ``throttled_sm_store_budget``, ``throttled_sm_store_credit``,
       ``throttled_sm_store_mix``, the tag pipeline and back-invalidation
       unit testbenches, the pipeline model (``pipeline``,
       ``pipeline-stuck``)
   * - R32
     - Stores that miss on resident lines shared with an SM, or that are
       appended to misses whose read targets the fill-done pass delivers
       tracked, take their credit while that SM is not yet throttled. Their
       targets later need its invalidations and cannot be sent back to
       wait, so they can hold every credit for several windows.
     - Performance
     - A store or atomic that another SM may share when it is performed is
       not queued on the miss. It fetches the missing sector, or waits for
       the pending fill, in the places of its own SM (``WaitFill``), and then
       passes T3 like any other request. Targets never need a job or a
       credit (assertion ``target_never_held``).
     - ``throttled_queued_store_credits``, ``store_behind_foreign_read_miss``,
       the tag pipeline and MSHR unit testbenches
   * - R33
     - The blocked flag that T3 reads is one cycle late, so a few stores pass
       it just before an SM becomes throttled and hold their credits until
       its next window. Several throttled SMs together can hold the whole
       pool this way.
     - Performance
     - Stores are admitted per SM from registered flags that count every
       invalidation admitted before, with a second flag for an SM that the
       command of the previous cycle named. A store that is not admitted
       waits without a credit, so no store holds one while it waits for a
       window, however many SMs are throttled (R40).
     - ``throttled_several_sms``, ``throttled_sm_store_budget``, the
       back-invalidation unit testbench, ``binv_send``
   * - R34
     - A store that waits to join a job of a throttled SM is woken only when
       the SM stops being throttled, which other jobs of that SM can delay by
       windows after its own job has completed.
     - Performance
     - The hold queue was also woken when a job died. Stores now join only
       jobs whose invalidations were admitted and never wait for them, so a
       dying job wakes only waiters for read slots and eviction jobs.
     - ``throttled_store_job_wake``
   * - R35
     - Misses stream into a set in which the throttled SM tracks every way,
       so eviction jobs naming it are always waiting. Counted against its
       tokens, they keep the SM throttled at every window, and a store that
       waits for it never passes.
     - Hang
     - Only the invalidations of admitted (counted) jobs count towards the
       admission of stores. Evictions take the tokens that no admitted store
       needs, and after a window in which a store was refused for an SM and
       none was admitted, one token of the next window is left to stores
       (R41).
     - ``throttled_store_eviction_stream``,
       ``throttled_store_eviction_turns``
   * - R36
     - The hold queue leaves in order, so a store waiting for a window at its
       head would hold back the waiting reads of every other SM.
     - Performance
     - Every wake releases every entry of the hold queue, which decides again
       at T3, as for the read and eviction waits before. Waiters that are
       woken in vain cost a pass each, and R44 limits the wakes to those that
       a queued entry can use.
     - ``hold_queue_bound``, ``throttled_sm_store_mix``
   * - R37
     - An SM whose store waits for a throttled SM has its port held until
       the store leaves, so its reads of other lines wait too, which the
       interface specification did not list.
     - Specification gap
     - An SM with waiting requests keeps issuing while fewer than four of its
       requests are live, and the interface specification states that bound.
     - ``throttled_store_port_reads``, ``throttled_store_four_waiting``
   * - R38
     - The L1s of two SMs delay their acknowledges and hold their link
       credits. Stores of other SMs to lines that these SMs track are sent
       their invalidations while link credits are left, so the SMs never
       count as throttled, and the stores hold every issue credit until the
       acknowledges come. Stores of every other SM that need a credit wait.
     - Performance
     - None. The throttled state counts invalidations still to be sent, not
       those waiting for an acknowledge, and the interface specification
       gives no time for an acknowledge. One slow SM holds a credit for each
       of its ``Cfg.LinkCredits`` invalidations sent, and more when other
       stores join those jobs.
     - None (listed in the known issues)
   * - R39
     - Stores of SM 6 to lines that throttled SM 0 tracks wait. SM 7 reads
       those lines. The order compare matches SM 6's older entries for every
       SM, so SM 7's reads wait for SM 0's window, fill SM 7's four places,
       and its read of an unrelated line waits too.
     - Specification rule broken
     - An entry that waits with ``WaitSm``, ``WaitCredit``, ``WaitFill`` or
       ``WaitOrder`` orders only requests of its own SM, in the queue
       compares, the routing into the hold queue and the checks of the
       operations in T0 and T4. Entries waiting for shared resources still
       order every SM.
     - ``ingress_replay``, the tag pipeline unit testbench (directed T0 and
       T4 cases), ``throttled_store_port_reads``
   * - R40
     - The lock that lets an eviction take an SM's last token is the register
       of the present cycle, while the admission flags are computed for the
       next cycle. In the cycle the lock is set, a store is admitted on the
       same token, and its invalidation waits for the next window with its
       credit.
     - Specification rule broken
     - Lock and admission flags are registered together from the same
       next-cycle values, and an eviction sent under the lock needs a token
       and a link credit beyond every admitted invalidation.
     - ``binv_send`` (tokens cover admitted invalidations), the
       back-invalidation unit testbench
   * - R41
     - BUDGET = 1. At each window boundary a store reaches T3 first and takes
       the token before the lock of the pending eviction is set, and the want
       rule is cleared because a store was admitted. Evictions of the SM's
       lines lose every window, and the misses that need their frames wait
       without bound.
     - Hang (miss not answered)
     - The lock is computed with the refill of the boundary, so a pending
       eviction takes the token unless stores were refused in the window that
       ended and none was admitted. Stores and evictions then take turns.
     - ``throttled_store_eviction_turns``, the back-invalidation unit
       testbench (alternation at BUDGET 1 and 2)
   * - R42
     - A store that misses a sector of a shared resident line fetches it
       without a target and waits. The fetch fails and keeps failing. The
       store carries no mark of the fill, misses again and fetches again
       without end.
     - Hang
     - The fetching pass marks the store as waiting for the fill, and a
       failed fill marks every store or atomic waiting for it (system-scope
       atomics excepted), which is then answered with ``StatusBusError``
       without being performed.
     - ``store_behind_foreign_read_miss`` (failed fill), the tag pipeline
       unit testbench
   * - R43
     - An eviction sent with the last link credit leaves an admitted store's
       invalidation waiting for a credit that the L1 returns later, across a
       window boundary.
     - Performance
     - An eviction needs a link credit beyond the invalidations of admitted
       stores as well as a token.
     - The back-invalidation unit testbench, ``binv_send``
   * - R44
     - Sixteen SMs each have four stores waiting for a throttled SM. Every
       freed eviction job or read slot, and every SM that becomes admissible,
       releases all 64 entries, which keep T3 busy with replays.
     - Performance
     - A freed read slot, a freed eviction job or a dying job wakes the hold
       queue only while it holds a waiter for one. An SM that becomes
       admissible, or a window boundary, wakes it only when a store was
       refused for such an SM since the last wake. A wake still releases
       every entry (listed in the known issues).
     - ``hold_queue_bound``, ``throttled_sm_store_mix``,
       ``throttled_sm_isolation``
   * - R45
     - The removal job of a system-scope atomic is counted but is neither a
       store job nor an eviction job, so the job table bound would need one
       more entry.
     - Minor
     - A removal job takes an eviction-job slot, as before, and is counted
       only for the admission of its invalidations.
     - The back-invalidation unit testbench (``a_index_accounted``)
   * - R46
     - A store refused for an SM is released at a window boundary and needs
       several cycles to reach T3. Newer stores from the ports reach T3 first
       and take the SM's tokens in every window, so the waiting store is
       never answered.
     - Hang (store not answered)
     - A refusal sets a bit for each SM it needed. While the bit is set, only
       a ``WaitSm`` replay from the hold queue is admitted for that SM, and
       the bit clears when such a replay is admitted for it, or when no
       ``WaitSm`` entry waits. Waiters leave the hold queue in order and
       ahead of new requests.
     - The tag pipeline unit testbench, ``throttled_sm_store_credit``
   * - R47
     - With the SM no longer skipped, a read of the same line from the SM of a
       store that is being refused again at T3 is in T2 in the same cycle and
       is not compared with the store, which is in neither queue.
     - Data corruption
     - None needed. The check of the operation replayed in T4 sends the read
       back behind the store, and it now applies the rule of R39.
     - ``same_sm_line_order``, the tag pipeline unit testbench
   * - R48
     - A store is sent back to wait for a fill, or is refused just before a
       window boundary, and the wake comes before its entry is written.
     - Performance
     - A ``WaitFill`` entry is always written before the fill-done pass of
       its line reaches T3, because it met the MSHR open. An entry written
       within four cycles of a wake is written released, and a store refused
       in the cycle before its SM becomes admissible wakes the queue itself.
     - ``ingress_replay``, the back-invalidation unit testbench
   * - R49
     - ``BUDGET`` is lowered at a window boundary below the invalidations that
       admitted stores still have to send. They wait for the window after,
       holding their credits.
     - Minor
     - None. Software lowers the budget, and the stores wait one window at
       most (listed in the known issues).
     - The back-invalidation unit testbench (budget drop)
   * - R50
     - A store refused for want of link credits also asks for the next
       window's token, so at BUDGET = 1 an eviction can wait one window
       longer although the token was not the reason.
     - Minor
     - None. The refusal does not tell the reason, and the eviction waits for
       one more window at most.
     - None
   * - R51
     - ``BUDGET`` = 2. A store was refused in a window in which none was
       admitted, so the next window owes stores a token. Two eviction
       invalidations wait. The first is sent under the lock, and a lock
       computed from the tokens before that send stays set, so the second
       takes the last token. With two evictions in every window the store is
       never admitted.
     - Hang (store not answered)
     - The lock of the next cycle is computed from the tokens after the send
       of the present one, so an eviction sent under the lock always leaves
       the token owed to stores.
     - ``model_ce7_owed_token``, the pipeline model (``SEND_KEEPS_WANT``),
       the back-invalidation unit testbench (alternation at ``BUDGET`` 2)

SM L1
-----

The plan of the SM L1 was reviewed before its pipeline was written by a
reviewer who had no part in it and read the requirements, the plan and the
slice's interface specification. Cases L1 to L5 are that review. L6 and L7 were
found by tests while the L1 was built, and L8 and L9 by the SM L1 pipeline
model, whose rule checks switch each rule off in turn (Protocol models). Each
case held for the plan or the design in which it was found.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A miss retags a way at P2 in the cycle in which a load of the evicted
       line reads the set at P0. The RAM returns the old word and P1 forwarded
       only the operation one ahead, so the load keeps the frame now tagged
       with the new line, and the old line's fill is installed under the new
       tag. A store or acquire at P1 also missed the entry allocated at P2.
     - Data corruption
     - P1 forwards the tag writes of P2 and P3, and the marks of P1 apply to
       the entry allocated at P2 in the same cycle.
     - ``l1_review_stale_tag``, ``l1_race_load_behind_miss``, and the
       ``l1-pipeline`` and ``l1-pipeline-evict`` model runs, which fail with
       either forward or the mark on the allocated entry switched off
   * - L2
     - An SM loads a flag held at a throttled slice, acquires (answered at
       once) and loads the data, while another SM writes the data, releases
       and writes the flag. The flag load returns the new value and the data
       load the old one.
     - Synchronization broken
     - A release, an acquire-release and a GPU- or system-scope acquire wait
       for the responses of every earlier load, store and atomic, and every
       fence blocks later requests until it has taken effect.
     - ``sys_litmus_mp``, ``sys_litmus_lb`` and ``sys_litmus_sb``, each also
       with a slowed slice (``_slow``) and a throttled one (``_throttled``),
       and the fence rule of the L1 testbench's reference model in every L1
       test
   * - L3
     - A victim fill waits in the buffer over four epoch advances. Its epoch,
       rebuilt from two stored bits when it is sent, comes out recent, and the
       slice keeps it over a newer store of another SM.
     - Data corruption
     - The full epoch is rebuilt at read-out, while the hint is at most one
       epoch old, and kept in the buffer.
     - ``l1_review_victim_epoch``, ``sys_victim_fill_held_epochs``
   * - L4
     - A store merges into an untracked copy of a line that the slice no
       longer holds. The slice's fill fails, the store is not performed, and
       later CTA-scope loads hit the merged bytes.
     - Wrong value with ok status
     - A store updates only a tracked copy and drops an untracked or hinted
       one, an error acknowledge drops the sector, and the specification
       allows a load between a store and its error acknowledge to return the
       store's bytes.
     - ``l1_review_failed_store``
   * - L5
     - Thirty-two invalidations buffered over four ports take about 36 cycles
       to be acknowledged through one pipeline slot, and a steady stream from
       two ports stops SM requests.
     - Missed target, SM starved
     - The 8-cycle bound is stated for one port, n invalidations buffered at
       once are acknowledged within 4 + n + n/8 cycles, and one SM request
       takes a slot after every eight invalidations in a row.
     - ``l1_review_inv_burst``, ``l1_perf_inv_latency``,
       ``l1_perf_inv_sink``
   * - L6
     - A load accepted after the response of its sector's read had been taken
       at the slice port, while the fill still waited for the SM response
       port, merged into that read. It took the read's bus error, or, as a
       GPU-scope load, returned data older than a store of another SM
       acknowledged before it was accepted.
     - Data corruption, wrong status
     - The port reports each read response in the cycle of its handshake,
       and an entry takes no merge from the cycle after.
     - ``l1_race_merge_after_response``, ``l1_random_errors``,
       ``l1_random_sweep.7`` and ``l1_random_sweep.8``
   * - L7
     - A miss waits for its bank while the SM streams stores to a tracked copy
       in the same bank. The one-cycle hold of a starved fill fell on a cycle
       that intake already held behind a store, so the fill waited for the
       whole stream.
     - Performance, unbounded wait
     - A starved fill holds SM operations until its write is granted.
     - ``l1_fill_starved_by_stores``
   * - L8
     - An entry frees in the cycle of its last answer while a load merges
       into it at P2 in that cycle. The merged load is never answered.
     - Lost response
     - The answer that would be the last counts a merge of the same cycle,
       and an entry frees only in a cycle after its last answer.
     - ``l1_model_merge_at_install``, ``l1_race_merge_after_response``, and
       the model's rule check
   * - L9
     - A read marked by the L1's own store returns after a newer read of the
       sector installed the store's bytes as tracked, and its fill writes the
       bank. The tracked copy loses the store for good.
     - Data corruption
     - A fill writes its bank only for an unmarked installing entry, and a
       mark in the cycle of the write cancels the write with the install.
     - ``l1_model_marked_fill_write``, ``l1_race_reads_out_of_order``, and
       the model's rule check
