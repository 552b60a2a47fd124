Boxwood-L2 top-level test plan
==============================

The top-level testbench drives ``bxw_top`` cycle by cycle from C++. It holds
one L1 model per SM, an AXI memory model and a transaction-level reference
model of GPU-scope memory, and it reads and writes registers through an APB4
master. Everything it expects comes from the interface specification and from
its own models, never from the RTL. The same sources build with the simulator
(``make test``) and with plain Verilator (``make test-verilator``), and the
coverage build adds Verilator's line coverage and the cover points to the
same sources.

Each test is a named scenario with a fixed seed, listed in
``dv/tests/tests.txt`` together with a time limit, and runs in both builds.
The runner ``dv/run_tests.py`` runs them in parallel, prints every
measurement with its target, and closes with ``N passed, N failed``. It exits
non-zero when a test fails that is not in ``dv/tests/known_issues.txt``, when
a known issue names no test of the list, or when a build fails. A known issue
that passes in every build is reported so that it can be taken off the list.
A test passes only if its binary prints its result line and exits with zero,
so a crash, a time-out or a missing line is a failure.

Testbench
---------

Driver
~~~~~~

The model is built with assertions on (``--assert``) and from a random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2`` and
``+verilator+seed+N``), in both the simulator build and the plain Verilator
build. The test ``assertion_sm_field`` shows that assertions are compiled in,
and with ``--verbose`` every test prints a hash of the outputs before the first
reset, which changes with the seed. Inputs for a cycle are driven before the falling-edge
evaluation, outputs are sampled before the rising edge, and the models update
on the handshakes seen there. ``rst_ni`` is asserted between two edges, so the
reset is asynchronous. Any failed RTL assertion fails the test. Struct fields
are packed from the field order of ``bxw_pkg``, and at start-up the harness
compares every field position with the bit tables of the specification
(Requests, Responses, Invalidations).

L1 model
~~~~~~~~

Each SM has a sector cache with a tracked flag, a hint and its epoch. It
follows every L1 obligation of the specification:

* invalidations are sunk in the cycle they arrive and processed after a random
  delay, dropping every sector of the line, and the acknowledge is sent after
  the drop;
* from its arrival, an invalidation clears the hint of every sector of its line
  and marks every outstanding read of the line, so that no sector of the line
  goes back as a victim fill and no read of it is installed;
* the credit is returned after another random delay, never in the cycle the
  invalidation arrived, and a test can make a share of the credits wait up to
  a few hundred cycles longer;
* an invalidation, an own store, an own atomic or an acquire that meets an
  outstanding read of the line makes that read's data usable once and not
  installed;
* a GPU-scope acquire drops every untracked sector;
* a store updates the own copy and an atomic drops it before it is sent, and a
  store answered with an error drops the copy again;
* at every advance of ``epoch_o`` the hint of every sector two or more epochs
  old is cleared, a hinted response that arrives two or more epochs old is
  installed without its hint, and only hinted sectors dropped by an acquire or
  by capacity are handed back as victim fills;
* tags are unique among outstanding requests, ``sm`` is the port index, and
  ``rsp_ready_i`` is drawn at random each cycle without looking at any output.

A test can also hold invalidations in the buffer of chosen L1s and release
them together, which puts the acknowledges of several SMs on one cycle, and it
can keep ``inv_credit_i`` of an L1 low for a set time, as an L1 whose buffer
frees slowly would. A release waits for the acknowledges of every earlier
store and atomic of the SM. Loads that hit in the L1 are checked like loads
served by the slice. The L1 models and the memory model log the cycle of every
invalidation, acknowledge, AR handshake and last R beat by line, so that a test
can time one event against another and show from the ports that its critical
case was reached. A response is timed from the first cycle in which it is
valid, not from its handshake, because the response port may be held not
ready.

Port monitor
~~~~~~~~~~~~

A monitor sees every request handshake, the first valid cycle of every
response, every invalidation and acknowledge, every AR and every write to the
mode, budget and window registers, and it checks the invariants below in every
test. It keeps, per line and SM, the invalidations received and acknowledged
and whether the SM is a known sharer. An SM is a known sharer from the first
valid cycle of a tracked response whose read was accepted after the last
invalidation of the line that the SM received, until it receives the next
invalidation of the line. A tracked response that crossed an invalidation of
its line leaves open whether the read came before the job, so it does not make
a known sharer.

The windows of the budget check start ``Cfg.EpochCycles`` cycles before the
first advance of ``epoch_o`` after each reset, with the reset values of
``BUDGET`` and ``WINDOW``. A write takes effect at the first boundary at least
three cycles after the cycle of its access phase, so a write in one of the last
two cycles of a window waits one window more. Each invalidation is counted in
the window that contains the cycle in which ``inv_valid_o`` is high, with no
tolerance of a cycle either way. Before the first advance of ``epoch_o`` the
ports do not show when the slice left reset, so a reset era that ends earlier
passes when any first window starting within 20 cycles after ``rst_ni`` rises
keeps every SM within ``BUDGET``.

The mode checks apply to reads accepted after the last write to ``POLICY`` or
a forced window and answered before the next one, in a region whose mode is
forced. A read is quiet when, from its acceptance to its response, no SM was a
possible sharer of its line (delivered a tracked copy and not yet acknowledged
an invalidation of the line), no other GPU- or CTA-scope read of the line was
outstanding, and no invalidation of the line was outstanding.

Memory model
~~~~~~~~~~~~

The memory gives each read a random latency (or a fixed 400 cycles for the
streaming measurement), reorders bursts across IDs, interleaves R beats of
different IDs, holds R and B until accepted, and draws AR, AW and W ready at
random. It answers EXOKAY on some reads, and it injects SLVERR or DECERR on
chosen reads (on one beat or all of them) and on chosen writes. It executes
AtomicLoad, AtomicSwap and AtomicCompare and returns the old value on R.
A test can hold back the last beat of a fill and release it on a chosen
cycle. A second writer can change memory at the B response of a
write-through, as a host would, and the reference model records it as a
write. The model counts, per ID, the R beats that the address handshakes owe,
the beats it presents and the beats taken, and a test can read the R channel
cycle by cycle. On request it holds a ready atomic beat for up to a set number
of cycles until a fill beat has waited for ``RREADY``, and then presents it
right behind that beat, so that atomic beats meet a fill path that is backed
up. With this option off the traffic of every other test is unchanged.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule (interface specification, section)
   * - Every load returns, byte by byte, a value that was the newest
       acknowledged value at the SM's last acquire or was written later, and
       after its own earlier store or atomic to the sector it sees that value
       or a later one
     - Ordering; Reads, stores and atomics
   * - Atomic results: the atomics and stores of each 8-byte word are put in
       one serial order that respects acceptance order per SM and completion
       before acceptance across SMs, and every returned old value must follow
       from it (FP32 add with the host's round to nearest even, canonical NaN).
       The search merges states that differ only in bytes no remaining atomic
       reads, and never skips a store because its bytes match the current
       value. It gives up after 40,000,000 search nodes, and a search that
       gives up counts as a failure
     - Atomic operations; Requests that meet (atomics from many SMs)
   * - Final memory image: after draining, every written line is evicted by
       conflicting reads until a round writes nothing back, and each byte of
       memory must hold the value of one of the newest writes
     - Reads, stores and atomics; Errors
   * - When a store or atomic is acknowledged, no other SM holds a tracked
       copy delivered before the store was accepted, nor one with bytes older
       than the store
     - Ordering; Invalidations
   * - When read data reaches an SM, no other SM holds a tracked copy whose
       bytes are older than that data
     - Ordering; Invalidations (reads of a line with jobs outstanding)
   * - A store or atomic is answered only after every other SM that was a
       known sharer of its line, or had an invalidation of the line
       outstanding, at its acceptance has acknowledged an invalidation of the
       line after that acceptance. A system-scope atomic also waits for its
       own SM when that SM was a known sharer
     - Ordering; Invalidations; System-scope atomics
   * - Read data is sent only after every invalidation of its line that was
       outstanding at the acceptance of the read has been acknowledged
     - Ordering; Invalidations (reads of a line with jobs outstanding)
   * - No AR for a line becomes valid while an invalidation of that line,
       received before, is unacknowledged
     - Invalidations (a miss on the line is not sent to memory)
   * - In a forced inclusive region no read is hinted and a quiet read is
       tracked. In a forced exclusive region a quiet read is untracked and
       hinted
     - Line and region mode; Tracked delivery; Exclusive reads
   * - No SM receives more than ``BUDGET`` invalidations in one window
     - Budget; Writes during traffic
   * - The hint epoch lies between ``epoch_o`` at the acceptance of the read
       and at its response
     - Exclusive reads; Victim epoch
   * - Every accepted request is answered, and at the end of every test the
       L1s, the memory and the invalidation channels drain with nothing
       outstanding
     - Responses; Requests that meet (bounded time)
   * - Exactly one response per accepted request, with its own tag and the
       kind of its request, and the status the test allows
     - Responses
   * - ``tracked`` and ``hint`` never both set, never set on errors or on
       responses other than read data, never set on system-scope reads; hint
       epoch not ahead of ``epoch_o``; 32-bit atomic results zero-extended
     - Responses; Scopes; Exclusive reads
   * - At most ``Cfg.LinkCredits`` invalidations held per SM, at most one
       invalidation per SM for one job, and every job index below
       ``Cfg.Jobs``
     - Link credits; Invalidations
   * - A job index is never used for a second line while an invalidation sent
       under it is unacknowledged
     - Invalidations (job index)
   * - ``epoch_o`` is zero in reset, steps by one, first advances
       ``Cfg.EpochCycles`` cycles after leaving reset (plus the synchronizer)
       and then every ``Cfg.EpochCycles`` cycles
     - Victim epoch
   * - AXI reads are full-line INCR bursts with the bus size, ``ARCACHE`` 3,
       ``ARPROT`` 0 and ARID below ``Cfg.Mshrs``, with one read per ID
     - AXI master, Reads
   * - AXI writes are line write-backs or sector write-throughs with AWID
       below ``Cfg.Trackers``; atomics are single beats with AWID 128 plus an
       MSHR index, the operand size, INCR or WRAP as specified, and only the
       operand strobes set
     - AXI master, Writes and AXI5 atomics
   * - At most one transaction per line outstanding on AXI, counting an atomic
       until both R and B
     - Order on AXI
   * - Valid and payload held until ready on AR, AW and W; ``BREADY`` and
       ``PREADY`` high whenever the slice is out of reset; APB without wait
       states
     - Handshakes; AXI master, Writes; Registers
   * - Every valid and ready output, ``irq_o`` and ``epoch_o`` low while
       ``rst_ni`` is low
     - Clock and reset
   * - Counters: hits plus misses equal the reads, writes and GPU-scope
       atomics performed, back-invalidations equal the invalidations the L1s
       received, kept plus dropped victim fills equal the fill acknowledges,
       and write-backs equal the write-back bursts on AXI
     - Registers, Counters

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Scenario
     - Covers
   * - ``registers``
     - Reset values, read-write fields, a POLICY write of 3, writes to
       read-only registers, unmapped offsets, counter snapshot and clear
     - Registers
   * - ``basic_read_write``
     - Read miss and hit, full and masked stores, store miss, own read after
       store, reserved scope, eviction of dirty lines, exact hit and miss
       counts
     - Reads, stores and atomics; Scopes
   * - ``write_zero_mask``
     - Stores with a zero mask, hit and miss
     - Requests
   * - ``random_read_write``, ``random_read_write_long``
     - Loads, stores, acquires and releases from every SM over conflicting
       lines, with response and AXI back-pressure
     - Ordering; Requests that meet
   * - ``random_mixed``, ``random_inclusive``, ``random_exclusive``
     - The same with atomics, system scope and CTA scope, in adaptive,
       forced inclusive and forced exclusive mode. The inclusive run must
       show tracked reads, invalidations, stores that waited for them and
       quiet reads checked tracked, and the exclusive run hinted reads,
       victim fills and quiet reads checked hinted
     - Adaptive inclusion; Victim fills
   * - ``same_sm_line_order``
     - Stores and loads of every SM to a few sets under replay pressure
     - Ordering
   * - ``reset_traffic``
     - Three asynchronous resets in mid-traffic with AXI bursts in flight,
       requests presented from the first cycle, one accepted in the cycle
       ``req_ready_o`` rises, ready within ``Cfg.Sets`` + 16 cycles
     - Clock and reset
   * - ``reset_init_status``
     - ``STATUS.INIT_DONE`` read back to back after reset, against the cycle
       ``req_ready_o`` rises
     - Clock and reset
   * - ``axi_fill_error``
     - SLVERR and DECERR on primary-miss fills with secondary targets,
       ``FILL_ERROR``, ``ERR_ADDR``, ``irq_o`` with its enable, clear by
       writing ones
     - Errors; Registers
   * - ``review_r5_fill_error_resident``
     - SLVERR on a sector miss of a resident line with a dirty sector and a
       tracked sharer
     - Errors; R5
   * - ``axi_writeback_error``
     - SLVERR and DECERR on write-backs, ``WB_ERROR``, its count, ``ERR_ADDR``
       held until cleared, ``irq_o``
     - Errors
   * - ``system_scope``
     - Write-through of clean and dirty sectors, memory updated at the
       acknowledge, a host write after a write-through surviving eviction,
       every AXI5 atomic, system-scope FP32 add
     - Scopes; System-scope stores and atomics; R20
   * - ``atomics_all_ops``
     - Every operation and size, FP32 corner values, every bad request,
       same-address atomics from every SM across a miss
     - Atomic operations
   * - ``tracking_invalidation``
     - Every SM reads a line tracked, then one store: each other SM gets one
       invalidation, all under one job index, each acknowledged before the
       store is answered, and the writer gets none. A writer that was no
       sharer is not invalidated by a later store. Alternating stores to a
       flag line, then an eviction that invalidates exactly the one sharer
       left
     - Tracking and back-invalidation; R12
   * - ``budget_throttle``
     - ``BUDGET`` 1 per 64-cycle window from a known boundary, slow credit
       return on one SM, stores to lines that every SM reads again, and misses
       into their sets. Each SM's invalidations are also counted by the test
       in the window of their cycle at the port
     - Budget; Link credits
   * - ``replay_pool_release_hang``
     - Fifteen rounds in which a sharer holds its invalidations on two lines
       while stores to both are held, then a burst of reads of the first line
       and, after a gap, of the second. Every read and store must be answered
       within 6,000 cycles of the jobs ending, no read before its job ends,
       and every read of the second line must have waited (review case R28)
     - Budget; Ordering
   * - ``one_line_hold_order``
     - During a held store job, reads of the line outnumber the read slots,
       then a system-scope atomic, a read and four stores of the line queue
       behind them. The test checks that the case was reached before the
       acknowledge, that every request completes within 4,000 cycles of it,
       and the values through the reference model (review case R28)
     - Budget; Ordering
   * - ``rsp_backpressure``
     - One response port held not ready while others store to its tracked
       lines
     - Requests that meet (response port held)
   * - ``mode_switch``
     - Policy, threshold, monitor epoch and forced windows changed during
       traffic
     - Line and region mode; Region monitor
   * - ``victim_fill_race``
     - A hinted sector handed back as a victim fill while another SM stores to
       it, swept from 4 cycles before to 6 after. The acknowledged bytes must
       be read after an acquire, and at least three fills must be accepted
       within two cycles of the store
     - Victim fills; Requests that meet
   * - ``epoch_victim``
     - Hint epochs, and five fills inside one epoch that must be dropped
       (epoch two behind, epoch one ahead, valid sector, line written since
       the hint, fill in flight) carrying data no write produced. The kept
       counter must not move and the dropped counter must rise by five. Hints
       two epochs old are cleared by the L1
     - Victim epoch; Victim fills; Counters; R10, R21
   * - ``review_r1_store_behind_read``
     - A store from another SM swept from 0 to 10 cycles behind a read of the
       same line, then an acquire and a load by the reader
     - R1
   * - ``review_r4_replay_order``
     - Every MSHR busy, one SM stores to an absent line and loads it, twice
     - R4
   * - ``misses_in_flight``
     - Misses to new lines against a slow memory
     - Builds (misses in flight)
   * - ``review_r9_dirty_stream``
     - Full-sector stores streaming through 16 sets so that every miss
       evicts a dirty line
     - R9
   * - ``review_r13_read_at_last_beat``
     - A read and a store swept from 4 cycles before to 6 cycles after the
       last beat of a fill of their line
     - R13
   * - ``review_r14_atomic_then_read``
     - An atomic followed at once by its SM's read of the sector, and two
       atomics in a row
     - R14
   * - ``review_r14_masked_stores``
     - Two masked stores to one sector on consecutive cycles, and a masked
       store followed at once by the eviction of its line
     - R14
   * - ``model_ce1_writer_own_copy``
     - Counterexample 1 of the protocol model: a store job and an eviction job
       of the writer's own copy live together, with late acknowledges
     - Invalidations (writer's own copy)
   * - ``model_ce2_own_store_meets_read``, ``model_ce2_own_atomic_meets_read``
     - Counterexample 2: a read response held at the port while the own store,
       an acquire after another SM's store, or the own atomic is issued
     - L1 obligations (rule 4)
   * - ``model_ce3_replay_overtake``
     - Counterexample 3: every MSHR held, one SM stores and reads an absent
       line, and the read is swept over 39 cycles around the last beat that
       frees an MSHR. Each line is placed in a set with a free way, so that
       no eviction job delays its AR. Because the AR lag still varies by a
       cycle or two, further runs are aimed at the gaps until the port log
       shows the read accepted on each of the 12 cycles before the store's
       AR in some run
     - Ordering; R4
   * - ``model_ce4_cross_sm_replay``
     - Counterexample 4: a store and a read of one absent line from two SMs
       in every near order with no MSHR busy, then the same sweep as case 3
       with the store from SM 0
     - Ordering (progress)
   * - ``model_ce5_younger_at_t3``, ``model_ce6_younger_at_t1``
     - Counterexamples 5 and 6: SM 1 sends a full store and then a read of a
       line 1 to 3 cycles apart (ce5), or a read and then a store 0 to 3
       cycles apart (ce6), while the last beat of the line's fill is held.
       The first request is swept from 8 cycles before to 8 cycles after the
       release of that beat, three times, while six other fills end two
       cycles apart around it. Further passes are aimed at the offsets not
       yet reached until the first request has been accepted at every offset
       from 4 cycles before to 3 cycles after the last beat. The read must
       return the store in ce5 and the line as filled in ce6, and a load
       after an acquire must return the store
     - Ordering
   * - ``model_ce7_owed_token``
     - A case found by a model of the slice: ``BUDGET`` 2 and a 64-cycle
       window. SM 0 tracks A and every line of two sets, into which other
       SMs miss at system scope without pause, and SM 0 reads each new line
       after its fill, so that evictions of SM 0's lines wait at every
       boundary. In three rounds SM 1 stores to A once the evictions have
       spent both tokens of a window. The store must be answered before the
       end of the second window after that one, and after SM 0's
       acknowledge of A. A miss of the stream must be answered in every
       three consecutive windows, and SM 0 must receive eviction
       invalidations in at least 10 windows. In at least one round, at the
       start of the owing window, the misses that have waited without an AR
       must show two or more eviction invalidations still waiting for SM 0
     - Budget (token owed to stores)
   * - ``review_r16_read_waits_for_job``
     - ``BUDGET`` 1 holds SM 0's store to X, which SM 1 tracks, until SM 1's
       next window, while SM 2 reads X. SM 1 acknowledges the invalidation
       1,500 cycles after it arrives, and SM 4 reads X in that time and then
       publishes a flag that SM 1 acquires. SM 4's read must be accepted
       while the invalidation is outstanding and return the new X untracked.
       A read that returns the new X must be answered after SM 1's
       acknowledge, and SM 1 must then load the new X
     - Invalidations; R16
   * - ``review_r17_refetch_during_eviction``
     - X evicted while SM 1 acknowledges slowly, then refetched and stored
     - Invalidations (misses wait for jobs); R17
   * - ``review_r18_late_job_done``
     - A store swept around the last acknowledge of a job, creating a second
       job for the writer-sharer, with reads soon after and 150 cycles later.
       A read accepted while the second job's invalidation is out must be
       answered after its acknowledge, and a reader delivered tracked must be
       invalidated by the next store
     - Invalidations (line state); R18
   * - ``review_r19_own_store_meets_read``
     - Case 2 as the review states it, and the same check with rule 4 switched
       off in one L1 model, where it must see the stale copy
     - L1 obligations (rule 4); R19
   * - ``review_r20_system_store_clean``
     - A system-scope store to a clean and to a dirty sector, a host write at
       the B response, and eviction of the line
     - System-scope stores; R20
   * - ``review_r21_epoch_wrap``
     - A hinted response held at the port across four epoch advances while its
       line is written and evicted, then a victim fill with its epoch, which
       must not be counted as kept nor change the data
     - Victim epoch; L1 obligations (rule 7); R21
   * - ``review_r3_exclusive_targets``
     - Two reads and a store waiting on one absent sector in an exclusive
       window, and a system-scope read meeting the MSHR
     - Exclusive reads; R3
   * - ``review_r6_budget_refill``
     - A store empties the sharers while the invalidation waits for a token,
       system-scope misses (which need no token) flood the set, and another SM
       stores to the line. That store must be answered after the held
       invalidation is acknowledged
     - Budget; R6
   * - ``review_r8_inclusive_stream``
     - Primary misses into 16 sets in inclusive mode, so that tracked lines
       are evicted; R beats per cycle against the streaming target
     - Performance targets; R8
   * - ``review_r10_victim_epochs``
     - A stale victim fill queued behind a blocked response port across four
       epoch advances, after its line was written and evicted. It must not be
       counted as kept nor change the data
     - Victim fills; R10
   * - ``review_r11_ack_meets_store``
     - A store swept from 6 cycles before to 6 after the last acknowledge of
       a job, with new jobs for other lines created around it. The first
       writer, still a sharer, must get exactly one invalidation and
       acknowledge it before the second store is answered
     - Invalidations (job index); R11
   * - ``review_r12_flag_line``
     - Sixteen alternating stores to a flag line with one invalidation each,
       then a same-address atomic stream from every SM with tracked readers
     - Invalidations; R12
   * - ``corner_victim_fill_meets_mshr_store``
     - A victim fill swept from 3 cycles before to 16 after a store that waits
       in an MSHR for a held fill. At least three fills must be accepted 10 or
       more cycles after the store and answered while it still waits, and the
       store's bytes must survive
     - Victim fills; Requests that meet
   * - ``corner_mode_change_in_flight``
     - A forced window turns the region exclusive while a job of its line is
       live. A read during the job is untracked, not hinted and answered after
       the job, and the first two reads after it are hinted
     - Line and region mode
   * - ``corner_budget_miss_sharers``
     - Every way of a set shared by an SM without tokens, and a miss into the
       set. The eviction waits for the next window, the miss is answered after
       its acknowledge, and 20 hits elsewhere complete meanwhile
     - Requests that meet (credits or budget exhausted)
   * - ``corner_atomics_across_miss``
     - Atomics from every SM to one address of a line whose fill is held
     - Atomic operations; Requests that meet
   * - ``corner_reset_invalidations``
     - Reset with invalidations outstanding, requests waiting from the first
       cycle after it, no invalidation from before the reset afterwards, and
       a store after it that invalidates only the one SM that read the line
       since
     - Clock and reset
   * - ``random_modes_budgets``
     - Random traffic of every kind and scope over 2 sets, with ``POLICY``,
       the forced windows, ``THRESHOLD``, ``BUDGET`` (1 to 3) and ``WINDOW``
       (8 to 64) written under it, L1s of 16 sectors, and credits that wait
       up to 440 cycles. It must show tracked and hinted reads, victim fills
       and stores that waited for invalidations
     - Adaptive inclusion; Budget; Victim fills; Writes during traffic
   * - ``random_budget_one``
     - Random GPU- and CTA-scope traffic over one set with ``BUDGET`` 1 and
       ``WINDOW`` changed between 8, 16 and 32 under it, and slow credits on
       every fourth SM. Stores must have waited for invalidations
     - Budget; Requests that meet (credits or budget exhausted)
   * - ``random_victim_epochs``
     - Random GPU- and CTA-scope traffic with frequent acquires, L1s of 8
       sectors, mostly exclusive policy and moving forced windows, over three
       epoch advances. Fills must be both kept and dropped
     - Victim fills; Victim epoch; L1 obligations (rule 7)
   * - ``monitor_checks``
     - The port monitor is fed made-up port events and must report each
       broken invariant (a store answered before or in the cycle of a
       sharer's acknowledge, read data or an AR before an outstanding
       acknowledge, a job index at ``Cfg.Jobs``, each wrong mode flag, two
       invalidations in a window of ``BUDGET`` 1, one of them in its first and
       one in its last cycle, and a ``BUDGET`` write in the second last cycle
       of a window) and nothing for the legal variants, among them
       invalidations in the last cycle of a window and the first of the next
     - The checks above
   * - ``low_budget_prefers_unshared``
     - ``LOW_MARK`` 0xFFFF, so every SM is low on budget. A set is filled by
       store misses, SM 1 reads one of its lines tracked, and 4 x ``Cfg.Ways``
       store misses stream into the set with at most two waiting for a fill.
       SM 1 must never be invalidated for its line
     - Registers (``LOW_MARK``)
   * - ``sector_miss_keeps_dirty``
     - In a forced exclusive window a hit drops a clean sector, two other
       sectors are stored (one whole, one masked) and the dropped sector is
       read again, which must go to memory. The stores come before the sector
       miss, or during its fill at five distances after its AR and at its held
       last beat. Further passes read the dirty sector during the fill, and
       fail the fill. The stored bytes must be read back after an acquire, and
       after the failed fill the other sectors must still hit
     - Exclusive reads; Errors (fill)
   * - ``sector_miss_keeps_clean_newer``
     - In a forced exclusive window a line is filled whole, system-scope
       reads check that every sector hits, and a hit drops sector 0. A
       system-scope store to sector 1 gets SLVERR on its write-through, so
       sector 1 is clean and newer than memory. Sector 0 is then read again,
       which must go to memory. Sector 1 is read by two SMs during the fill
       (soon after its AR and at its held last beat), or stored only while
       the fill waits for its last beat. The store must get
       ``StatusBusError``, and every read of sector 1 must return the stored
       bytes and hit. The reference model holds the failed write-through as
       performed while the test keeps the line resident
     - Errors (write-through); Exclusive reads; Ordering
   * - ``system_store_fill_error``
     - A system-scope store misses on a line whose fill gets SLVERR, and a
       second error (DECERR) waits for the next read of the line. The store
       must get ``StatusBusError`` after exactly one AR, with no
       write-through, memory unchanged, and the next read taking the DECERR.
       A second SM stores to a line while its failing fill is held. The
       store that fetched must get ``StatusBusError``, and the second store
       must either get ``StatusBusError`` after that one AR or be performed
       after an AR of its own, with memory to match. On a third line only
       the first fill fails, and a later system-scope store of the same SM
       must be performed, with memory and a read holding its bytes only
     - Errors (fill); System-scope stores
   * - ``system_store_later_fill_error``
     - Rounds in which a read fetches a line while a system-scope store waits
       for that fill, the first fill completes and the next fetch of the line
       fails. One failed fill may answer only the requests that fetched or
       met it, so the store must not take the bus error of the later fetch
     - Errors (fill); System-scope stores
   * - ``system_store_older_fill_error``
     - Rounds in which an atomic and a read of a line wait ahead of a
       system-scope store that met the first fill of the line, the first fill
       completes and the next fetch fails. A bus error needs a failed fill
       that started while the store waited, and memory must match each
       answer. The rounds reach the store fetching the failing fill itself,
       not the store waiting behind the older requests only
     - Errors (fill); System-scope stores
   * - ``review_r22_window_phase``
     - ``BUDGET`` 1 and ``WINDOW`` 64. Pairs of stores to two lines that SM 1
       holds tracked are timed until the first invalidation of a pair has been
       seen in each of the last eight cycles of a window. SM 1 must receive at
       most one invalidation in each window, counted at the cycle of the port
     - Budget; R22
   * - ``review_r23_throttled_readers``
     - ``BUDGET`` 1 and ``WINDOW`` 8000, with SM 1's token spent. SM 1
       tracks X, Y and every line of ``Cfg.EvictJobs``/2 full sets (4 large,
       2 small). SM 0 and the first half of SM 2 to SM ``Cfg.NumSm``/2 - 1
       (8 SMs large, 2 small) each store to X and Y and then read both, so
       the stores wait for SM 1's next window in their own SMs' places and
       the reads wait behind them. The second half misses once into each
       full set, which must replace a line that SM 1 tracks, and then reads
       every line of those sets, so the reads of the replaced lines wait for
       their eviction. When the traffic starts, every store, read behind a
       store and miss must still wait in the slice, with at least one read
       per full set (at least 40 requests large, 12 small). The other SMs
       issue hits, read misses and store misses to other sets, and each must
       be answered within 1000 cycles of its acceptance, all before SM 1's
       next window, while SM 1 receives no invalidation. The waiting
       requests hold no credit, job or held response, and the sets of the
       traffic have free frames, so no part of its latency may depend on SM
       1's token. The bound covers the arbitration bound of 97 cycles, the
       memory model's latency and queueing behind the other SMs' misses
       several times over, and it is an eighth of the window. SM 1 must
       acknowledge X and Y only in its next window
     - Requests that meet (credits or budget exhausted); Registers
       (``LOW_MARK``); R23
   * - ``review_r24_unrelated_target``
     - ``BUDGET`` 1 with SM 2's token spent. The miss on Y collects SM 2's
       read (delivered tracked), a store of SM 3 whose job waits for SM 2's
       next window, and three more reads. Store misses of SM 7 to other lines,
       in the set of Y and in others, sent 0 to 160 cycles after the fill of Y,
       must each be acknowledged within the latency of its own fill (AR to last
       R beat) plus 100 cycles after its acceptance
     - Requests that meet (credits or budget exhausted); R24
   * - ``review_r25_eviction_class``
     - ``Cfg.EvictJobs`` plus 4 sets whose every line four slow SMs track
       (acknowledges after 3000 cycles), and two misses into each, so that
       eviction jobs run out and further evictions wait. A miss into a full set
       where half the lines have no sharer must reach AR within 40 cycles of
       its acceptance, with no other request in flight to arbitrate against,
       and no line of that set may be invalidated
     - Registers (``LOW_MARK``, eviction jobs); R25
   * - ``review_r26_tracked_after_ack``
     - X shared by SM 1 and SM 2, four other lines by SM 3 to SM 6, and a store
       of SM 0 to each. SM 2 acknowledges first, then SM 1's last acknowledge
       of X and the last acknowledges of the four other jobs fall in one cycle.
       A read of X accepted 1 to 20 cycles later, each distance once, must be
       delivered tracked
     - Tracked delivery; Invalidations; R26
   * - ``throttled_sm_isolation``
     - Two runs from one reset each, with the same seed and the same
       program. In both, SM 1 spends a token and tracks four lines. SM 0 and
       SM 2 to SM 5 (SM 2 and SM 3 in the small build) each send a store and
       an atomic to two of those lines and then a read of the first, which
       its own store orders behind it. Every other SM then streams read and
       store hits (80%) and misses (20%) to lines of its own in a forced
       exclusive window, with up to 8 requests outstanding, for 6,000
       cycles. The throttled run has ``BUDGET`` 1 and ``WINDOW`` 12,000, and
       all 15 requests to SM 1's lines (9 small) must be waiting in the slice
       when the streaming starts and still when it ends. The other run keeps
       the reset values. The streaming SMs' responses per cycle in the
       throttled run must be at least 0.90 of those in the other run, and
       both figures are reported
     - Requests that meet (credits or budget exhausted); Budget
   * - ``hold_queue_bound``
     - The two runs of ``throttled_sm_isolation`` with more waiting SMs.
       SM 0 and SM 2 to SM 11 (SM 2 to SM 4 in the small build) take turns
       40 cycles apart, and each sends two stores, an atomic and a read of
       SM 1's lines back to back. Several requests of one SM are then past
       its port before its first one waits, and its four waiting places
       fill. Every such SM must have had at least three requests of its burst
       accepted within its 40 cycles, all 44 requests (16 small) must be
       waiting when the streaming starts and when it ends, and the ratio
       must be at least 0.90 as in ``throttled_sm_isolation``
     - Requests that meet (credits or budget exhausted); R23
   * - ``throttled_sm_store_budget``
     - ``BUDGET`` 1 and ``WINDOW`` 20,000 are written right after reset and
       are in effect 300 cycles later. SM 0 reads sector 0 of ``Cfg.Jobs``
       plus 4 lines (36 large, 20 small) and SM 4 reads sector 0 of line M,
       all delivered tracked. SM 7 stores to sector 1 of each of SM 0's
       lines, so SM 0 receives one invalidation and the other stores wait for
       its next window. 200 cycles later SM 4 stores to sector 1 of M, which
       has no other sharer, and then reads sector 0 of M. The store and the
       read must each be answered within 200 cycles of their issue, while SM
       0 still has exactly one invalidation. Only two SMs present requests,
       so each needs a few cycles of arbitration and the unloaded hit latency,
       and the bound is a wide margin over that and a hundredth of the
       window. The reset values are then written back, and each store of SM 7
       must be answered after SM 0's acknowledge of its line
     - Requests (ports of other SMs not held back); Budget
   * - ``throttled_sm_store_credit``
     - As ``throttled_sm_store_budget``, with ``BUDGET`` and ``WINDOW`` at
       their reset values and SM 0 keeping ``inv_credit_i`` low for 20,000
       cycles from SM 7's stores on, so SM 0 receives ``Cfg.LinkCredits``
       invalidations and the other stores wait for its credits. The same
       bound of 200 cycles applies
     - Requests (ports of other SMs not held back); Link credits
   * - ``throttled_sm_store_mix``
     - Two runs from one reset each, with the same program. Every SM other
       than SM 0 and SM 7 first reads every sector of four lines of its own,
       so it is their only sharer. SM 0 and SM 7 then set up the waiting
       stores of ``throttled_sm_store_budget``, in the throttled run with
       ``BUDGET`` 1 and ``WINDOW`` 20,000 and in the other with the reset
       values. From 200 cycles after SM 7's stores the other SMs send reads
       (60%) and masked stores (40%) to their own lines, with up to 8
       requests outstanding and no L1 hits, and the responses that become
       valid in the 4,000 cycles from 100 cycles later are counted. No
       streaming SM may receive an invalidation, and SM 0 must still have
       exactly one at the end of the throttled count. The throttled run's
       responses per cycle must be at least 0.90 of the other run's, and both
       figures are reported
     - Requests (ports of other SMs not held back); Budget
   * - ``throttled_store_eviction_stream``
     - ``BUDGET`` 1 and ``WINDOW`` 1,000 with ``POLICY`` forced inclusive.
       SM 0 reads sector 0 of ``Cfg.Ways`` lines of set 40 and of line X in
       set 41, all delivered tracked. SM 2 then sends read misses to new
       lines of set 40 whenever its L1 can issue, so every miss needs the
       frame of a line that SM 0 tracks. Once SM 0 has received its first
       eviction invalidation, SM 1 stores to X. The store must be answered
       after SM 0's acknowledge of X and within ``Cfg.EvictJobs`` + 3
       windows of its issue (11,000 cycles large, 7,000 small). This allows
       one window for the store to be performed once SM 0 has a token again,
       one turn for each of the ``Cfg.EvictJobs`` eviction jobs that can be
       live ahead of its job, its own turn, and one window for the
       acknowledge. SM 0 must receive an eviction invalidation after the
       store was issued, so that eviction jobs competed with it
     - Budget; Invalidations; Requests that meet (credits or budget
       exhausted)
   * - ``throttled_store_job_wake``
     - ``BUDGET`` 1 and ``WINDOW`` 20,000, and SM 0 acknowledges 2,000
       cycles after each invalidation. SM 0 tracks A and B. In one window SM 3
       stores to A, which spends SM 0's token, and SM 5 stores to B, which
       must wait for the next window. Once SM 0 has received the
       invalidation of A, SM 6 stores to the same sector of A. It needs no
       invalidation of SM 0 and joins A's job, so it must be answered after
       SM 0's acknowledge of A and at most 300 cycles later, which covers a
       retry through arbitration (97 cycles), the tag pipe and the response.
       SM 3's store must be answered after that acknowledge, and SM 5's
       only after the next window boundary and SM 0's acknowledge of B. SM
       6's store was issued after SM 3's had been performed, so a read of the
       sector by SM 7 must return SM 6's bytes
     - Budget; Invalidations (joining a job); Ordering
   * - ``throttled_queued_store_credits``
     - ``BUDGET`` 1 and ``WINDOW`` 20,000. ``Cfg.IssueCredits`` lines (24
       large, 12 small) of one forced exclusive window are read by SM 5,
       sector 0 and then sector 1, so that the hinted read hit drops sector
       1 from the slice. With the window disabled, SM 0 reads sector 0 of
       each line and turns it inclusive, and SM 6 tracks line L. With the
       fills held, SMs 1 to 6 store to sector 1 of each line, so each store
       is queued on a miss of a line that SM 0 shares. The first fill is
       released and its store spends SM 0's token, and a second store to
       line 1 takes its credit back. The other fills are then released, and
       ``Cfg.IssueCredits`` stores must wait for SM 0. SM 7's store to L
       needs a credit and SM 6's invalidation only, so it must be answered
       within 400 cycles of its issue, after SM 6's acknowledge. The latency
       is reported
     - Budget; Invalidations; Requests that meet (credits or budget
       exhausted)
   * - ``throttled_store_port_reads``
     - Two runs from reset with a 40-cycle memory, one with ``BUDGET`` 1 and
       ``WINDOW`` 20,000 and one with the reset budget. SM 0 tracks four
       lines L0 to L3 and SM 7 tracks X. SM 7 stores to sector 1 of L0 to L3
       in consecutive cycles, and 100 cycles later reads X and a line Y that
       no SM holds. In the throttled run each read must be answered within
       its latency of the unthrottled run plus 97 cycles (the arbitration
       bound). SM 0 must receive one invalidation in the window and three
       stores must wait, and every store must be answered after the next
       boundary with the right data
     - Requests (waiting places); Requests that meet (credits or budget
       exhausted)
   * - ``throttled_store_four_waiting``
     - As ``throttled_store_port_reads``, with SM 7 adding one waiting store
       to a line of SM 0 per step, each followed by reads of X and of an
       absent line, while other SMs stream hits and misses. While fewer than
       four of SM 7's requests wait, its reads must be answered within the
       largest unthrottled read latency plus 97 cycles. Once four wait, at
       most three more of its requests may be accepted (the fourth store and
       its port queue of two) and none answered before the boundary. The
       streaming SMs must keep at least 0.90 of their unthrottled rate and at
       most 1/0.90 of their latency
     - Requests (waiting places); Requests that meet (credits or budget
       exhausted)
   * - ``throttled_several_sms``
     - SMs 0 to 2 are throttled at once (``BUDGET`` 1), and every other SM
       but the last stores six times to lines that they track. The last SM
       then stores to a line that only a non-throttled SM tracks. Its store
       must be answered within its unthrottled latency plus 97 cycles, and at
       least ``Cfg.IssueCredits`` of the other stores must have left their
       port queues, so that the late store is not held by credits
     - Requests; Budget
   * - ``throttled_store_eviction_turns``
     - ``BUDGET`` 1 with a stream of misses that must evict lines that SM 0
       tracks, and stores of other SMs to SM 0's lines, over 11 windows.
       Every request must be answered, and each class must have an answer in
       every three consecutive windows (one turn each and one window for an
       answer that crosses a boundary)
     - Budget (turns of stores and evictions)
   * - ``store_behind_foreign_read_miss``
     - SM 1 reads sector 0 of an absent line M with memory held, then SM 2
       stores to the same sector. The read must return the old data, the
       store must be performed after it, and SM 1's copy must be invalidated
       before SM 2's acknowledge, each within 200 cycles of the fill's last
       beat. Again with the read's fill failing: both get
       ``StatusBusError``, or the store is performed later with a correct
       result after a second read, and the memory image must agree with the
       statuses
     - Requests (waiting for a fill); Ordering; AXI errors
   * - ``hunt_hot_set``
     - Every kind and scope from every SM on ``Cfg.Ways`` plus 1 lines of
       one set and one atomic line, with 25% system scope, L1s of 8 sectors,
       slow credits and a 300-cycle monitor epoch. Every 80 to 300 cycles
       ``POLICY``, a forced window, ``BUDGET`` (1 to 4), ``WINDOW`` (8 to
       64), ``LOW_MARK`` or ``THRESHOLD`` is written. Invalidations, hinted
       reads, victim fills and stores that waited must all occur
     - Requests that meet; Writes during traffic; Victim fills
   * - ``hunt_one_line``
     - Every SM sends reads, masked stores and atomics of every operation and
       size, 30% of them at system scope, to the four sectors of one line, so
       that stores and atomics meet on each 8-byte word. A tenth of the
       reads go to ``Cfg.Ways`` other lines of its set. Every 100 to 400
       cycles a mode, budget or window register is written as in
       ``hunt_hot_set``
     - Requests that meet (atomics from many SMs, store racing atomics);
       System-scope stores; System-scope atomics
   * - ``atomic_order_checker``
     - The reference model is given made-up histories of one 8-byte word and
       must accept the legal ones and report the others: a partial store that
       rewrites a byte after an overlapping atomic changed it, the same with
       the store ordered first by its own SM or by its acknowledge, an FP32
       add of zero on negative zero, a subnormal sum, the sum of opposite
       infinities, and a 32-bit add on the upper half inside a 64-bit add
     - Atomic operations; Ordering
   * - ``atomic_order_rewrite_byte``
     - For 40 rounds, eight SMs send with random gaps to one 8-byte word a
       store of byte 3, a 32-bit add that changes it, a store of the same
       byte value (at GPU or system scope), a 32-bit add (at GPU or system
       scope), an FP32 add of zero and a CAS on the upper half, a 64-bit add
       and a store of negative zero to the upper half. At least a quarter of
       the rounds must have the add and the second store overlap
     - Atomic operations; Requests that meet (store racing atomics);
       System-scope atomics
   * - ``hunt_axi_errors_load``
     - Random traffic of every kind over 4 sets while the memory fails a
       fill (SLVERR or DECERR) every 40 to 160 cycles and up to 6 writes.
       Requests may get ``StatusBusError``, a line that may lose a write-back
       leaves the value checks, and ``FILL_ERROR`` must be set
     - Errors
   * - ``hunt_fill_error_system``
     - The same with one SM, one set of ``Cfg.Ways`` plus 2 lines, system
       scope only, no atomics and failed fills only
     - Errors; System-scope stores
   * - ``hunt_reset_throttled``
     - Three resets, each 300 to 1,200 cycles after ``BUDGET`` 1 with a
       window of 16 to 128 cycles took effect under random traffic with
       atomics and system scope, with invalidations sent and writes waiting.
       A read, a store and an atomic wait from the first cycle after each
       reset, and the read must be accepted in the cycle ``req_ready_o``
       rises
     - Clock and reset; Budget
   * - ``hunt_victim_fill_race``
     - 80 rounds under forced exclusive ``POLICY`` (forced inclusive now and
       then). SM 1 reads a sector twice, so the second read takes the clean
       sector up with a hint, and sends it back as a victim fill while SM 2
       performs a GPU-, CTA- or system-scope store or atomic on it, the fill
       sent from 27 cycles before to 12 cycles after the write. SM 2 and an
       SM that acquires afterwards must then read the written value. Fills
       must be both kept and dropped
     - Requests that meet (store racing a victim fill); Victim fills
   * - ``hunt_backpressure_jobs``
     - Store-heavy random traffic over 3 sets with ``BUDGET`` 2 and
       ``WINDOW`` 64, credits held up to 300 cycles on every fourth SM,
       response ports ready 15% of the time on every third SM, and AR, AW and
       W ready 40% of the time. Every request must be answered
     - Requests that meet (credits or budget exhausted, response port held
       not ready, AXI back-pressure)
   * - ``random_sys_atomics_late_acks``
     - Eight SMs send reads, masked stores and atomics of every operation
       and size, about half of the atomics at system scope, to four lines in
       different sets, at most four requests outstanding per SM. Each SM holds
       its acknowledges for a random time up to 20, 60, 200, 600, 1,200 or
       2,000 cycles (at least a third of it), and one SM draws a new bound
       every 300 to 1,500 cycles. At least 15 system-scope atomics must be
       accepted while a store to their line is unanswered and an invalidation
       of the line received after that store's acceptance is still
       unacknowledged. The run fails when no response comes for 20,000
       cycles
     - System-scope atomics (line removal meeting a store's job); Link
       credits (late acknowledges)
   * - ``axi_r_atomic_fill_interleave``
     - Eight SMs (all eight in the small build) keep twice ``Cfg.Mshrs``
       requests outstanding: read misses of new lines in every set at GPU,
       system and CTA scope, and system-scope atomics of every operation and
       size, at most ``Cfg.Mshrs``/32 per SM, on lines of their own that
       also take a few GPU- and system-scope reads, one request per such
       line at a time. Memory interleaves beats of every ID, leaves RVALID
       low in 15% of the cycles between beats, and holds each atomic beat up
       to 300 cycles until it can present it right behind a refused fill
       beat. The response ports of every SM, or of a random part of them,
       are held low for stretches of 150 to 450 cycles every 250 to 700
       cycles. Fill beats must be refused in at least 100 cycles and at least
       10 atomic beats presented right behind a refused fill beat. Every
       response, atomic result and the memory image are checked, every
       request must make its response valid within the bound below, every ID
       must have exactly the beats it is owed presented and taken, and the
       shares of offered beats taken while the read path has room are
       measured (Measurements)
     - AXI master, Reads; System-scope atomics; Requests that meet (response
       port held)
   * - ``axi_r_backpressure_stream``
     - Read misses of new lines from eight SMs with twice ``Cfg.Mshrs``
       requests outstanding, against a memory with a fixed latency of 100
       cycles that offers a beat in every cycle and never throttles AR, AW or
       W. Only the response ports throttle the fill path, held low as in
       ``axi_r_atomic_fill_interleave`` for 200 to 600 cycles every 400 to
       900 cycles. Beats must be refused in at least 200 cycles of the
       stretches and offered in at least 2,000 cycles with room. The data of
       every read and the beat counts per ID are checked
     - AXI master, Reads; Performance targets (streaming misses)
   * - ``assertion_sm_field``
     - A request whose ``sm`` differs from its port must fire an RTL assertion
       and still be answered on its port
     - Errors (``sm`` field)
   * - ``regs_reset_access``
     - Reset value and access type of every register from the generated C
       header, every unmapped word, the zero and clamp rules, and a second
       reset
     - Registers
   * - ``regs_counters_directed``, ``regs_counters_traffic``
     - Hits, primary and secondary misses, a replayed miss counted once, a
       failed fill, bad requests, dropped victim fills and write-backs, in
       directed steps and in random traffic with a clear in mid-traffic
     - Counters
   * - ``regs_counters_atomics``, ``regs_counters_invalidations``,
       ``regs_counters_victim``
     - Atomic, back-invalidation and victim-fill counts against the
       reference model's counts
     - Counters
   * - ``regs_errors_irq``
     - ``ERR_STATUS``, ``ERR_ADDR`` and ``irq_o`` with errors injected by the
       memory model, one-cycle interrupt latency, write-one-to-clear bit by
       bit
     - Registers, Errors
   * - ``regs_policy_traffic``, ``regs_forced_windows``,
       ``regs_budget_window``, ``regs_monitor_settings``
     - ``POLICY``, forced windows, ``BUDGET`` and ``WINDOW``, ``THRESHOLD``
       and ``EPOCH_LENGTH`` written in mid-traffic, checked through the
       tracked and hint flags and the invalidations per window
     - Writes during traffic
   * - ``order_age_escape``
     - Every SM saturates with hits while response ports are held not ready
       in bursts, and every SM must have a request accepted at least once
       every 100 cycles
     - Requests (arbitration bound)
   * - ``order_merged_reads``
     - Eight reads of one missing line and one more that is replayed: one
       AXI read, and read *k* answered within 12 + *k* + 1 cycles of the last
       R beat
     - MSHR life (merging bound)
   * - ``order_replay_release``
     - Replays released by the window after an unblock, with data, status and
       one AXI read per line checked
     - Replay queue
   * - ``perf_*``
     - Measurements below
     - Performance targets; R7
   * - ``coverage_mixed_errors``
     - A fill error, then a write-back error while ``FILL_ERROR`` is set,
       clearing one bit and then the other, and a new error after the clear,
       with ``ERR_STATUS``, ``ERR_ADDR`` and ``irq_o`` checked at each step
     - Registers; ``cp_error_while_status_set``
   * - ``coverage_victim_fill_free_frame``
     - A hinted sector whose line was evicted by conflicting reads, handed
       back after system-scope atomics removed lines of its set, must be kept
       (victim fills kept counter) and then hit
     - Victim fills; ``cp_fill_keep_free_frame``
   * - ``job_done_line_live``
     - X shared by SM 0 and SM 1, one other line each for SM 2 and up (at
       most twelve), and a store of SM 0 to each, to X last. The last
       acknowledges of every job fall in one cycle, so that the jobs die
       together and the job of X waits for its free behind the others. SM 2
       stores to X from 8 cycles before to 4 cycles after that cycle, while
       SM 0 holds its invalidations. At least once the store must make a job
       of its own on an index that none of the jobs freed with the first
       had, so it was made within the four-cycle quarantine of their first
       free. A read of X by SM 1 while SM 0 holds its invalidation must wait
       for SM 0's acknowledge, go untracked and return the store. Once both
       jobs are done, a read of X must go tracked and the next store must
       wait for its acknowledge
     - Invalidations (line state); R18; ``cp_job_done_line_live``
   * - ``system_atomic_joins_store_job``
     - SM 0 shares M with SM 1 and L with SM 2, in different sets, and stores
       to M and 5 cycles later to L. SM 1 acknowledges after 150 cycles and
       SM 2 after 1,500. 20 cycles after the store to M is answered, SM 3
       sends a system-scope 32-bit add to sector 2 of L, which must be
       accepted while the job of L waits for SM 2. The removal of L must
       invalidate SM 0 under that job, the AXI atomic must follow SM 0's
       acknowledge and the write-back of the stored sector, and the atomic
       must return the old word after SM 2's acknowledge. SM 0 and SM 2 get
       one invalidation of L each and SM 1 one of M. Later reads of L must
       miss and return the store and the sum
     - System-scope atomics; Invalidations (jobs)
   * - ``removal_meets_eviction_job``
     - SMs 1 and 2 track L, and every other way of L's set waits for a fill
       whose last beat memory holds, so SM 5's miss in the set must evict L.
       SM 1 acknowledges after 1,500 cycles and SM 2 after 150. While SM 1
       holds, SM 6 reads L again, one filler is released to give that read a
       frame, and 20 cycles later SM 3 sends a system-scope add to L. Both
       must be accepted before SM 1's acknowledge. SMs 1 and 2 get one
       invalidation of L each under one job. Neither line is fetched, and
       neither the read nor the atomic answered, before that job's last
       acknowledge. The read returns memory, the atomic the old word, and a
       later read the sum
     - Invalidations (jobs); System-scope atomics
   * - ``removal_eviction_race``
     - The pinned set above with SM 0 as a third sharer, and SM 5's evicting
       miss and SM 3's system-scope add to L presented from 4 cycles apart in
       one order to 6 in the other. Each order must be accepted first at
       least once. In every round SMs 0, 1 and 2 get one invalidation of L
       each under one job, and the atomic returns the old word and leaves the
       sum. A miss accepted first is fetched after L's last acknowledge, and
       an atomic accepted first goes to AXI after it
     - Invalidations (jobs); System-scope atomics
   * - ``eviction_meets_removal_job``
     - SM 0 writes V, SMs 1, 2 and 0 then track it in a pinned set. SM 3's
       system-scope add removes V, and 20 cycles after SM 1's invalidation
       SM 5 misses in the set, which must be accepted before SM 1's
       acknowledge after 1,500 cycles. The miss can only take V's frame, so
       its last R beat and its answer must follow V's last acknowledge. The
       AXI atomic is sent only after that acknowledge and the write-back of
       the stored sector. SMs 0, 1 and 2 get one invalidation of V each under
       one job
     - Invalidations (jobs); System-scope atomics
   * - ``store_meets_eviction_job``
     - SMs 1, 2 and 0 track L in a pinned set, and SM 0 stores to L from 4
       cycles before to 6 cycles after SM 5's evicting miss, and in a last
       round 100 cycles after it, when the store misses and a released filler
       gives it a frame. Every sharer gets one invalidation of L. The store
       is answered, and L and the miss fetched, only after SMs 1 and 2 have
       acknowledged, and a later read returns the store
     - Invalidations (jobs); Requests that meet
   * - ``removal_among_merged_stores``
     - SMs 1, 2 and 0 track L, SM 1 acknowledges after 1,500 cycles. SM 0
       stores to sector 0 and SMs 4 and 7 to sectors 1 and 2, then SM 3 sends
       a system-scope add to sector 3. In a second round the add follows SM
       0's store at once and the two other stores arrive 20 cycles later. The
       atomic must be accepted before SM 1's acknowledge. SMs 0, 1 and 2 get
       one invalidation of L each under one job, every store is answered after
       SM 1's acknowledge, the AXI atomic follows L's last acknowledge, and
       the atomic returns the old word. Every sector then holds its store and
       sector 3 the sum
     - Invalidations (jobs); System-scope atomics
   * - ``merge_waits_for_budget``
     - ``BUDGET`` 1 and ``WINDOW`` 3,000. In each of three rounds SM 0 spends
       its token, SMs 1, 2 and 0 track L in a pinned set, and SM 0 stores to
       L, which leaves it a sharer. Then SM 5's evicting miss, SM 3's
       system-scope add, or the add and 20 cycles later the miss, need SM 0's
       invalidation and must be accepted in the same window. SM 0 must be
       invalidated only in the next window, under the job of the store, and
       SMs 1 and 2 once each under it. The store is answered after SMs 1
       and 2, the miss of the first round is fetched and the AXI atomic sent
       after L's last acknowledge, and L then holds the store and the sum
     - Budget; Invalidations (jobs); System-scope atomics
   * - ``removal_store_race``
     - SMs 1, 2 and 0 track L. SM 7's store to sector 1 and SM 3's
       system-scope add to sector 3 are presented from 4 cycles apart in one
       order to 6 in the other, first with no job on L and then while SM 0's
       store to sector 0 holds L's job on SM 1. Each order must be accepted
       first at least once, and both requests before SM 1's acknowledge. In
       every round SMs 0, 1 and 2 get one invalidation of L each under one
       job, every store is answered after SM 1's acknowledge, the AXI atomic
       follows L's last acknowledge, and the atomic returns the old word.
       Every sector then holds its store and sector 3 the sum
     - Invalidations (jobs); System-scope atomics
   * - ``replay_queues_full``
     - SM 0 tracks eight job lines and two lines of every other SM, every
       MSHR waits for a fill that memory holds back, and SM 0 keeps its
       invalidations after SM 1's stores to the job lines. Every SM but the
       last two then sends seven stores, atomics and reads that must wait,
       for SM 0's admission or for a read slot, and the last two send two.
       Once these wait, the last two SMs fill the store-data pool with
       stores queued on their own held fills, which must all be accepted
       within two windows (512 cycles at the reset value of ``WINDOW``),
       because each waiting request tries again at most once per window
       while nothing can unblock it. Each of them then sends a store that
       waits for the pool, a miss that waits for an MSHR and three more
       requests. Every SM must have at least six counted requests accepted
       and unanswered at one instant, four in the slice and two in its port
       queue, and none of them may be answered before its release. Half the
       fills are then released, SM 0 holds its invalidations in 150-cycle
       spells with 40-cycle gaps, and the other fills are released, 500
       cycles apart, while random traffic arrives. Every request must be
       answered within 20,000 cycles of the last release, and the memory
       image is checked
     - Requests (waiting places); Budget; Link credits

Measurements
------------

Each figure is printed with its target by ``make test``, in both builds, and a
missed target fails its test. A figure is printed only by a run that has no
error other than a missed target, so a figure from a broken run is never
reported.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Figure
     - Target
   * - ``perf_read_hits``
     - Sector responses per cycle over 2,000 cycles, every SM reading random
       sectors of 256 resident lines, response ports always ready
     - at least 0.9
   * - ``perf_stream``
     - R beats per cycle over 4,000 cycles against a fixed 400-cycle memory,
       every request a primary miss; the stream reading all four sectors of
       each line is reported beside it
     - at least 0.85
   * - ``perf_atomic_stream``
     - Atomic responses per cycle for 32-bit adds to one resident address
     - at least 0.95
   * - ``perf_hit_latency``
     - Worst of 24 isolated hits, from the request handshake to the first
       cycle the response is valid
     - at most 10
   * - ``misses_in_flight``
     - Largest number of AXI reads outstanding
     - ``Cfg.Mshrs``
   * - ``review_r9_dirty_stream``
     - R and W beats per cycle with dirty victims, and replay passes per
       cycle, all and those woken by a freed pool entry (counted by a probe
       bound into ``bxw_ingress``)
     - reported. Fails when R or W falls below 0.92 (large) or 0.88 (small),
       the bound of the design document (Streaming bound) less its margin,
       or when the passes woken by the pool exceed 1.1 times the lines
       written back per cycle plus 0.01, since every line frees one pool
       entry and each freed entry wakes at most one store
   * - ``review_r8_inclusive_stream``
     - R beats per cycle over 4,000 cycles of primary misses into 16 sets in
       inclusive mode, so that every miss evicts a tracked line, and
       invalidations per cycle
     - at least 0.85
   * - ``axi_r_atomic_fill_interleave``
     - R beats taken per beat offered in cycles with room in the read path,
       all beats and atomic beats alone; the longest read and atomic in
       cycles outside the stretches and the bound B are reported
     - at least 0.85 each
   * - ``axi_r_backpressure_stream``
     - R beats taken per beat offered in cycles with room in the read path;
       R beats per cycle over the run are reported
     - at least 0.85

Read channel under back-pressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification lets ``RREADY`` be low at any time, so the two ``axi_r_``
tests judge the read channel only in cycles in which the read path has room.
Seen at the ports, that is a cycle in which every response port is ready and
every fill whose last beat was taken more than 13 cycles earlier has made the
response of its read valid (13 cycles is the first response of
``order_merged_reads``). A fill that takes longer only removes cycles from the
count. The streaming target asks for 0.85 R beats accepted per cycle from a
memory that never throttles, with every response port ready. In a cycle with
room the slice is in that situation, so it must take at least 0.85 of the
beats offered in such cycles. An atomic beat needs no room in the fill path,
so the same share applies to atomic beats alone.

In ``axi_r_atomic_fill_interleave`` each request must make its response valid
within B cycles after its acceptance, not counting the cycles of the
stretches, with R = 2 x ``Cfg.Mshrs`` requests outstanding at most and *b*
beats per line::

  B = 150 + R / 0.85 + (80 + 60 + 300) + R x b / (0.85 x 0.85) + R

The terms are the pipeline (the unloaded hit latency of 10, the first response
13 cycles after the last beat, the removal of an atomic's line with one
invalidation of its own SM, and one retry through arbitration of 97 cycles,
150 in all), the address handshakes of every request ahead of it with
``ARREADY`` and ``AWREADY`` drawn high in 85% of the cycles, the memory's
longest read latency, the R and B latency of an atomic and the time that
memory may hold an atomic beat, every beat that can be ahead of it on the
channel at 0.85 beats taken per beat offered with RVALID high in 85% of the
cycles, and the responses queued at the end of a stretch, one per cycle. This
gives 2,564 cycles in the large build and 2,285 in the small one.

Unit testbenches
----------------

``make test`` also runs the unit testbenches listed in ``dv/unit/units.txt``
on the simulator, in both builds where the unit is parametric, and counts
them in the same summary line. Each checks its unit against a behavioural
model written in the bench.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bench
     - What it checks
   * - ``unit_tagpipe``
     - Outcomes at T3, forwarding, replays, tracking, jobs, holds, victim
       fills and exclusive reads against stand-ins of the other units. Every
       replay must carry a cause that the bench's model finds, and
       ``WaitPool`` exactly when a store lacks only the pool or allocates
       without it. The stand-in of the ingress compares the operation in T2
       with its replay queues, and it marks its waiting system-scope stores
       at a failed fill, each of which must then be answered with
       ``StatusBusError``
   * - ``unit_mshr``
     - Allocation, appends, fill sequencing, job waits, the tracker lookup,
       target gating, drains and write-backs
   * - ``unit_data``
     - Every ordered pair of read, write, masked store, atomic, FP32 add and
       readout on one sector, forwarding, held responses and fill-done
       descriptors
   * - ``unit_mem``
     - The AXI master, write-throughs, every AXI5 atomic with INCR and WRAP,
       errors on R and B, W order, and the register file
   * - ``unit_atomic``
     - Every integer operation, size and lane, and FP32 adds against the
       host's IEEE addition with every NaN made canonical
   * - ``unit_binv``
     - Jobs, merges, quarantine, held responses, credits and token windows
       against a model, with the boundary races of the review and the
       lookups and offers in the cycle after a command, before the table is
       written
   * - ``unit_share``
     - Region modes epoch by epoch, forced windows, forwarding with holds
       and freezes, and the victim write filters
   * - ``unit_regs``
     - 64-bit counters across the carry of the low half, the snapshot rule
       and the error address

Gate-level checks
-----------------

Two checks run on the netlist that synthesis makes of the small build with
the script of the large build's timing run. The netlist keeps the ASAP7 RAM
macros, which are simulated with the behavioural models in ``dv/gate``. A
model drives an unknown read word after a write or an idle cycle, so the RAM
wrappers must hold the last word they read. The netlist is wrapped in a shell
with the ports of ``bxw_top``, so that the top-level testbench drives it
unchanged.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - What it checks
   * - ``make gate-test``
     - ``basic_read_write`` of the top-level suite (seed 12, from a random
       register state), with the reference model, the L1 models and the port
       monitor checking as they do at RTL
   * - ``make gate-xcheck``
     - The netlist starts from unknown values in a four-state simulation with
       the cell models' timing paths off. Reset is asserted for eight cycles
       with every valid and ready input low and every payload input unknown.
       For 64 cycles after reset every ready, valid, interrupt and APB
       response output of every port must be known

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in ``formal/proofs.txt``,
at most four at a time (``FORMAL_JOBS``), and prints one line per proof with
its result and run time. Each proof instantiates one unit at a small size,
``CfgFormal`` of ``formal/bxw_formal_pkg.sv``, and checks it at its ports
against a reference kept in the proof harness (``formal/*_check.sv``). The
sizes are two SMs, four jobs with one eviction job and three issue credits,
eleven held slots with eight read buffers, two link credits, four replay
entries, and two MSHRs of four targets with two pool entries. The target
fails when sby, Yosys or a solver is missing, and when a proof fails, ends
undecided, runs past its time limit or leaves no status file. A proof listed
in ``formal/known_issues.txt`` with its reason is reported as a known failure
and does not fail the target.

Yosys reads the harnesses through read_slang, which takes clocked assertions
of one expression only. Each property is therefore written in that form, with
shadow registers in the harness where it needs history, and the same property
is a concurrent assertion at the end of the unit, which runs in every
simulation.

.. list-table::
   :header-rows: 1
   :widths: 14 12 16 34 24

   * - Proof
     - Unit
     - Engine and depth
     - Properties
     - Concurrent assertion
   * - ``binv_send``
     - ``bxw_binv_send``
     - abc pdr, unbounded
     - No SM holds more invalidations than ``Cfg.LinkCredits``. No SM
       receives more than ``BUDGET`` invalidations in one window, with each
       window taking the settings of two cycles before it opens. With the
       commands admitted as T3 admits them (the first flag, or the second
       for an SM named by the previous counted command), the tokens and the
       link credits left cover the counted invalidations still to send and
       the registered command, except after a lower ``BUDGET``. The lock and
       admission flags follow an independent model of the equations, and
       the choice of the send follows the class rule. A counted invalidation
       with a token and a link credit is sent in the next cycle, and an
       eviction under its lock waits only behind counted sends. No SM is
       admissible while a store refused for it has had no wake, and the wake
       follows the filtered rule. An invalidation names a job that had its
       send bit, with that job's line.
     - ``a_credit_bound``, ``a_window_budget``, ``a_flags``,
       ``a_send_rule``, ``a_token_cover``, ``a_link_cover``,
       ``a_counted_sent``, ``a_evict_wait``, ``a_unblock``,
       ``a_wake_after_refusal``, ``a_sent_pending``, ``a_inv_matches_grant``
   * - ``binv_jobs``
     - ``bxw_binv``
     - abc pdr, unbounded
     - The line lookup finds exactly the live jobs, and no line has two live
       jobs. The offered index is never allocated, a free returns an
       allocated index, and an index freed five or more cycles ago is offered
       again, so none is lost or duplicated. The eviction class is never
       offered past ``Cfg.EvictJobs``. Each SM gets at most one invalidation
       per job, with the job's line, and a job is freed only after every SM
       it covers has acknowledged.
     - ``a_one_live_job_per_line``, ``a_index_accounted``,
       ``a_create_free_index``, ``a_eviction_bound``, ``a_inv_once_per_job``,
       ``a_ack_expected``, ``a_free_only_dead``
   * - ``binv_held``
     - ``bxw_binv``
     - abc bmc3, bounded, 15 cycles from reset
     - A hold takes a free slot. Every held response leaves once, after it
       arrived and its job was freed, and the response of one slot picked by
       the solver goes to its own SM. The issue credit of a store slot returns
       in the cycle after its response leaves.
     - ``a_hold_offered``, ``a_release_ready``, ``a_gone_once_used``,
       ``a_credit_per_store_release``, ``a_picked_in_pipeline``,
       ``a_pipeline_slots``
   * - ``ingress_replay``
     - ``bxw_ingress_replay``
     - abc pdr, unbounded
     - In the configuration of the hold queue, entries leave in push order
       with the line and tag they came with, and the count is the number
       pushed and not popped, so the queue loses and duplicates nothing and
       keeps same-line order. The head is offered exactly when the release
       rule of a reference queue says so: a wake, a push within four cycles
       of one, an order wait written released, the end of a fill that a
       ``WaitFill`` entry waits for, and the order wake. The order compare
       and the routing compare match exactly the older entries that order
       the operation (only those of its own SM for ``WaitSm``,
       ``WaitCredit``, ``WaitFill`` and ``WaitOrder`` entries), and the class
       flags match the entries.
     - ``a_pop_order``, ``a_count``, ``a_head_released``, ``a_order_match``,
       ``a_push_match``, ``a_class_flags``
   * - ``mshr_targets``
     - ``bxw_mshr_targets``
     - abc bmc3, bounded, 15 cycles from reset
     - A fill-done pass serves, in lane order, every target ahead of the
       first store or atomic (all of them after a failed fill) and carries
       ``last`` when nothing remains. The other targets follow one per
       operation in lane order with their own store data, the last of them
       carrying ``last``. Together no target is lost, duplicated or served
       out of order.
     - ``a_pass_serves_in_order``, ``a_target_in_order``,
       ``a_free_after_last``, ``a_entry_flags``, ``a_pool_conserved``,
       ``a_done_out_credit``, ``a_target_out_credit``

The harnesses assume only what the rest of the slice guarantees to the unit,
each with its reason in a comment: reset in the first cycle, an L1 that
acknowledges only invalidations it received and returns only credits it used,
commands from T3 on the offered job index, held slot and pool entry, a merge
that names only SMs the job does not cover, data-bank answers once per held
slot, and MSHR commands in the order of the MSHR life. Besides these, the
proofs narrow some data to keep the solver fast: ``BUDGET`` and ``WINDOW``
are at most 7, lines differ only in their two low bits, and the tags, data and
sequence numbers of requests carry labels that the harness gives them.

A failing proof of ``bxw_binv`` ends with the status ERROR, not FAIL, because
sby stops while it writes the trace of the counterexample. The target fails
either way, and the trace can be had from the same harness with the smtbmc
engine in bmc mode.

The proof ``ingress_replay`` checks the queue as the hold queue uses it. The
shared queue releases ``WaitPool`` entries by count (``CountPoolWakes``),
which the proof does not cover. Simulation checks it with
``pool_wakes_within_releases``, ``head_release_rule`` for the other entries,
and the replay passes of ``review_r9_dirty_stream``.

The proof ``binv_jobs`` depends on one latency of ``bxw_binv``. A freed job
index returns to the offer five cycles after its free, which is the
quarantine of four cycles and the offer register, so the proof must follow a
change of the quarantine.

The bounded proofs cover every behaviour of the first 15 cycles after reset.
That is enough for a store job to be created, invalidate, collect its
acknowledge, return to the free list and release its held response, and for
an MSHR to take its targets, close, pass its fill-done operation and inject
its remaining targets. Both harnesses also hold strengthening invariants,
which relate the state of the unit to the reference: in ``binv_held`` the
used, read, arrived and gone flags and the job of every slot, the tag and SM
in its slot word, the slots in the release pipeline and the issue credits, and
in ``mshr_targets`` the tag, kind and pool entry of every target word, the
pool data of stores not yet served, the pass and last flags of every entry,
and the pool and queue counts of the unit. With them abc pdr ran 11 minutes
on each proof without a decision.

The release bound of held responses (a response whose job has been freed
leaves within ``Cfg.HeldResps`` + 7 cycles in which ``rsp_ready`` is high) is
checked in simulation only, by ``a_release_bound``. A proof of it with abc pdr
was not decided within 15 minutes at these sizes, and a bounded proof would
need more than 30 cycles to reach the bound.

Cover points
------------

The coverage build binds ``bxw_cover_points`` (``dv/coverage/``) into
``bxw_top``. Each point is a cover property on the ports, on the signals
between units or on the T3 decision, and counts the cycles in which its event
holds. The two L1 points are counted by the L1 models of the testbench. A point
that no test reaches in either build fails ``make coverage``, unless the known
issues of the README name it with a reason.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Event
   * - ``cp_read_held_by_job``
     - A read performed while its line has invalidations outstanding, so it is
       delivered untracked and held until the job completes
   * - ``cp_store_joins_job``
     - A store or atomic merged into a live job of its line
   * - ``cp_job_done_line_live``
     - A job freed while another job of the same line is live
   * - ``cp_l1_invalidation_meets_read``
     - An invalidation reaching an L1 with a read of its line outstanding
       (L1 rule 3)
   * - ``cp_l1_own_access_meets_read``
     - An own store, atomic or acquire meeting an outstanding read (L1 rule 4)
   * - ``cp_evict_sm_out_of_credits``, ``cp_evict_sm_out_of_tokens``
     - An allocation that creates an eviction job for a victim shared by an SM
       whose pending invalidations wait for a link credit, or for a token
   * - ``cp_mode_switch_jobs_live``
     - A request on a resident line whose region mode differs from the line
       mode while the line has invalidations outstanding
   * - ``cp_fill_drop_epoch``, ``cp_fill_drop_store_filter``,
       ``cp_fill_drop_in_flight``, ``cp_fill_drop_sector_valid``,
       ``cp_fill_drop_invalidations``
     - A victim fill dropped for each reason of the interface specification
       (Victim fills)
   * - ``cp_fill_keep_free_frame``, ``cp_fill_keep_resident``
     - A victim fill kept into an invalid way, and into a resident line
   * - ``cp_replay_older_entry``
     - A request replayed because its line matches an older replay entry
   * - ``cp_replay_queue_full``
     - Every replay queue entry in use
   * - ``cp_append_before_last_beat``
     - A secondary miss appended in the cycle before the last R beat of its
       MSHR
   * - ``cp_replay_after_fill_done``
     - A request replayed because the live MSHR of its line cannot take it
       (closed, full or no store-data pool entry)
   * - ``cp_rmw_forward``
     - A read-modify-write of a sector that takes its data forwarded from the
       write of the previous one
   * - ``cp_fill_error_new_frame``, ``cp_fill_error_resident_dirty``
     - A fill-done pass with an error into a new frame, and into a resident
       line with dirty sectors
   * - ``cp_writeback_error``
     - A write-back answered with an error
   * - ``cp_error_while_status_set``
     - An error while ``ERR_STATUS`` already has a bit set
   * - ``cp_reset_under_traffic``
     - ``rst_ni`` asserted with AXI reads, live jobs and held responses
       outstanding
   * - ``cp_awatop_*``
     - Every ``AWATOP`` code of the interface specification, and
       AtomicCompare with an INCR (``cp_awatop_compare_low``) and a WRAP
       (``cp_awatop_compare_high``) burst

Coverage
--------

``make coverage`` builds the top-level testbench with Verilator's line
coverage and the cover points, runs every test of ``dv/tests/tests.txt`` in
both builds, and merges the data of the tests that passed per build. The unit
testbenches are not part of the run, because the top-level suite reaches the
target without them. Line and
branch figures are taken over ``rtl/*.sv`` and ``rtl/common/*.sv``, one row
per file, with every instance of a module merged. Branches are the arms of
every ``if``, ``case`` and conditional operator. The target is 90% of lines and
90% of branches in each build. The target fails on a figure below it, on a
test without data that is not a known issue, on data that cannot be parsed,
and on a point excluded as unreachable that a test reaches.

Every exclusion is a row of ``dv/coverage/exclusions.txt`` with its kind and
reason. Rows match source text, never line numbers:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Excluded
   * - ``assertion``
     - Code between ``ifndef SYNTHESIS`` and its ``endif``, which holds the
       assertions and the registers and functions only they read
   * - ``elaboration``
     - Functions that only parameter and width expressions call, so they run
       during elaboration and never in simulation. A hit fails the target
   * - ``tool``
     - Points that Verilator 5.052 never counts, namely an ``if`` or ``case``
       arm whose statement is a ``return``. A hit fails the target, because
       it shows that the fault is gone
   * - ``unreachable``
     - A default arm or a branch that the named construct cannot take. A hit
       on such a point fails the target
   * - ``parameter``
     - An arm that the configuration of one build cannot take

The figures below come from one ``make coverage`` run of both builds, in which
every test passed except the known issues, whose runs give no data. The same
run measures the SM L1, whose figures are in its own test plan (Cover points)
and the README.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Large
     - Small
   * - Lines
     - at least 90%
     - 99.9% (1,440 of 1,442)
     - 99.9% (1,440 of 1,442)
   * - Branches
     - at least 90%
     - 99.3% (1,253 of 1,262)
     - 99.5% (1,258 of 1,264)
   * - Cover points reached
     - every point, or listed
     - 35 of 36
     - 36 of 36

The two missed lines, in both builds, are the arms for the offsets 0 and 1 of
the function ``at_least`` in ``bxw_binv_send``, which the report counts
apart from its calls. The missed branches are those two arms and one or two
arms each in ``bxw_data``, ``bxw_ingress_replay`` (the pointer wrap, which
the hold queue of 32 and 128 entries never reaches), ``bxw_mem_atomic``,
``bxw_mshr_system``, ``bxw_mshr_targets``, ``bxw_fifo``, and in the large
build ``bxw_mshr_wb_buffer`` and ``bxw_tagpipe_decide`` (the wait for an
issue credit, which 24 credits never run out of in its tests, and a
system-scope store without a write-through entry). The report lists them
with ``DV_COVER_ARGS=--missed N``.
``cp_evict_sm_out_of_credits`` is reached in the small build only.
``cp_job_done_line_live`` is reached three times in the large build and four
times in the small one. Over both builds, 538 points of assertion code, 80 of
elaboration-only functions and 16 of a Verilator fault are excluded.

Limits
------

The port monitor only knows a sharer from its tracked response, so an SM
whose tracked response crossed an invalidation of the line is not required to
be invalidated again, and the mode checks leave out every read that met a
sharer, another read or an invalidation of its line, and every read in an
adaptive region. The reference model checks values, not causality across lines, so a flag
published by one SM and acquired by another is checked only through the rule
that no SM observes a store while another holds an older tracked copy. A
write-through that fails on AXI and a system-scope atomic that fails are
treated as possibly performed, because the line may be evicted afterwards. A
test that keeps such a line resident tells the reference model so, and loads
up to that point must then see the failed write-through. After a write-back
error the lost line is left out of the value checks. The final image is taken after evicting by
conflicting reads, so it depends on the replacement policy evicting every
line within six rounds of twice the associativity.
