SM L1 test plan
===============

The L1's own testbench drives ``bxw_l1_top`` cycle by cycle from C++. It holds
one model of the slice behind each slice port and an SM-side driver with a
reference model, and it checks every response at the SM port and every L1
obligation at the slice ports. Everything it expects comes from the SM L1
interface specification, from the Boxwood-L2 interface specification and from
its own models, never from the RTL. The sources are in ``dv/l1/`` and reuse the
random generator, the bit helpers, the log and the slice's struct layouts of
the slice's testbench (``dv/harness/``) by include path.

``make test-l1`` builds ``build/l1-verify/large/Vbxw_l1_tb`` and
``build/l1-verify/small/Vbxw_l1_tb`` from ``rtl/bxw_l1_large.f`` and
``rtl/bxw_l1_small.f`` with the simulator, and runs every row of
``dv/l1/tests.txt`` in both builds through ``dv/run_tests.py`` under the
build names ``l1_large`` and ``l1_small``. ``make test`` runs the same list in
the same runner call as the slice's suite. ``make test-l1-verilator`` builds
the same sources with plain Verilator, and the coverage build adds
Verilator's line coverage to them. A row names a test, its seed and its time
limit. A name ``NAME.N`` runs test ``NAME`` on another seed. Known issues are
listed in ``dv/l1/known_issues.txt``, one test and its reason to a line.

Testbench
---------

Driver
~~~~~~

Inputs for a cycle are driven before the falling-edge evaluation, outputs are
sampled before the rising edge, and the models update on the handshakes seen
there. Latencies count edges, so a result in the cycle after its handshake
counts as one. ``rst_ni`` is asserted between two edges. The model is built
with assertions on and runs from a random initial state (the runner passes
``+verilator+rand+reset+2`` and ``+verilator+seed+N``). Any failed RTL
assertion fails the test. At start-up the harness compares the field
positions of ``l1_req_t``, ``l1_rsp_t``, ``req_t``, ``rsp_t``, ``inv_t`` and
``ack_t`` with the bit tables of the two specifications. ``sm_id_i`` is drawn
from the seed and held. Only ``l1_sm_id_first_request`` changes it, and only
while ``rst_ni`` is low, because the specification requires it to be stable out
of reset. Every slice request seen at a handshake is also passed to the test,
which can match it against its own list of expected requests.

While ``rst_ni`` is low, every valid, ready, credit and acknowledge output
must be low, from the second cycle of the first reset and from the first
cycle of every later one (a flop whose internal reset starts low at power-up
sees no reset event before the first edge in simulation). ``sm_req_ready_o``
must rise by the cycle after the fourth rising edge that follows the release.

Slice port models
~~~~~~~~~~~~~~~~~

Each slice port has a model of the slice written from the slice's
specification. The models share one memory of sectors, and every sector keeps
its versions in the single order in which the slice performs stores and
atomics on it, each with the cycle in which it was performed and the cycle in
which its acknowledge could be sent.

* Requests are accepted with a random ``req_ready_i`` (or held not ready by a
  test) and performed after a random delay, in acceptance order per line.
* Responses come back after a random latency, or exactly 400 cycles after
  acceptance in the miss test, in a free order, with valid held and the
  payload stable until ``rsp_ready_o``.
* A read of a line with invalidations outstanding is delivered untracked and
  its response waits for every job of the line that was live when it was
  performed. Otherwise a test chooses the delivery: tracked (the L1 becomes a
  sharer of the line), untracked, hinted with the ``epoch_i`` of the port at
  the instant the read was performed, or a random mix. A line with this L1
  among its sharers is always delivered tracked. System-scope reads are
  untracked.
* Atomics are performed with the slice's semantics for all eleven operations,
  FP32 add by host arithmetic with round to nearest even and the canonical NaN.
  The slice's own bad requests (operation above 10, 64-bit or system-scope
  ``AmoFadd``) are answered with ``StatusBadRequest``. A system-scope atomic
  first invalidates this L1 if it is a sharer.
* Reads, stores and atomics fail with ``StatusBusError`` at chosen rates and
  are then not performed, except that half of the failed system-scope stores
  stay performed, as after a failed write-through.
* Another SM's stores are performed at random on the lines of the test, and
  timed against read responses of their line. A store to a line of which
  this L1 is a sharer sends an invalidation and is acknowledged when it is
  acknowledged. A store to a line with a live job joins that job.
* Invalidations are also sent for evictions and at random, for lines held or
  not, also in the cycle of a read response of their line or one to three
  cycles after it. Each gets a free job index, and the port holds eight link
  credits after reset. A port sends nothing until the L1 has sent it a
  request since reset.
* Victim fills are kept or dropped by the slice's rules: epoch two or more
  behind or ahead, a store or atomic of any SM on the line in the fill's epoch
  or later, a live job on the line, or the sector still valid in the slice.
* ``epoch_i`` advances by one every 4,096 cycles, a few cycles apart on the
  ports, or much more often (every 5 to 300 cycles, or in chosen cycles) in
  the tests that age hints.

SM-side driver
~~~~~~~~~~~~~~

The driver presents one request at a time and holds it until
``sm_req_ready_o``. Random traffic draws loads of each scope, stores with
random masks (the zero mask included) at each scope, atomics of every
operation, size and scope, acquires, releases and acquire-releases of each
scope, requests with the reserved scope or kind, misaligned atomics and the
atomics that only the slice rejects. Addresses come from a pool of lines in a
few sets, so that sets overflow and lines are evicted. Tags are unique among
outstanding requests. ``sm_rsp_ready_i`` is drawn at random each cycle or held
low by a test. Directed tests place a request a chosen number of cycles behind
the acceptance of another.

Reference model
~~~~~~~~~~~~~~~

Every SM response is matched by tag to an outstanding request, and its kind
must follow the request (``L1RspFence`` for the reserved kinds).

* A load answered ``StatusOk`` must return the sector as it stood at a version
  between a lower and an upper bound (Load values). The lower bound is the
  newest version acknowledged before the SM's last GPU- or system-scope
  acquire was accepted, for a system-scope load the newest version performed
  when the load was accepted, for a GPU-scope load answered without a read
  response of its sector after its acceptance (a hit) the newest version of
  another SM acknowledged before the load was accepted, and the version of
  every own atomic and, for a system-scope load, of every own store accepted
  before it. The upper bound is the newest version performed when the load is
  answered, below any own store or atomic accepted after the load. The own
  stores accepted before the load and not yet in the version are laid over it,
  and the bytes of an own store that failed may or may not appear until its
  error response.
* A GPU-scope load never returns a version older than a GPU-scope load of the
  same sector answered before it was accepted.
* A load answered ``StatusBusError`` needs a failed read response of its
  sector at or after its acceptance.
* A store or atomic is answered only after the slice answered its request,
  with the slice's status, and an atomic with the slice's old value in
  ``data[63:0]``.
* Requests with the reserved scope or kind and misaligned atomics are answered
  ``StatusBadRequest`` and never reach a slice. The atomics that only the slice
  rejects must reach it.
* A GPU- or system-scope acquire, every release and every acquire-release is
  answered only after every earlier load, store and atomic. A request behind
  such a fence may be accepted early, but is neither answered nor sent to a
  slice before every access ahead of the fence has been answered.

Port checks
~~~~~~~~~~~

* ``req_valid_o`` is held with ``req_o`` unchanged until its transfer, and so
  is ``sm_rsp_valid_o`` with ``sm_rsp_o``.
* Every slice request goes to the port ``slice_of`` of its line, carries
  ``sm`` equal to ``sm_id_i``, never the reserved scope, and a tag from the
  range of its kind that no outstanding request of the L1 holds on any port.
* Each store or atomic leaves once, on its line's port, in the acceptance
  order of the SM's stores and atomics of that line, with the SM request's
  scope, sector or address, mask, data, operation and operands.
* A read of a sector needs an outstanding load of that sector and scope that
  was accepted after the last write of its line already sent, and that is not
  held behind a fence.
* Every invalidation is acknowledged exactly once, with its job index, in
  arrival order on its port, and within 7 + n + n/8 cycles of its arrival,
  where n counts the invalidations buffered when it arrived and those that
  arrived before its acknowledge. This bound is 8 for a lone invalidation and
  lies above the burst bound of the specification.
* A credit comes in exactly the cycle after each acknowledge, and never more
  credits than invalidations have arrived.
* A victim fill has scope ``ScopeGpu`` and carries data and epoch of a hinted
  response of its sector. Hinted responses that arrive two or more epochs old
  give no fill. A fill whose copy was dropped afterwards (invalidation, own
  store or atomic, acquire, hint expiry or a newer install) is counted, and is
  an error in the directed tests that evict only after the drop. A fill kept
  by the slice's rules must carry the slice's current data.
* A test can probe the handshakes in every cycle: toggling ``sm_req_valid_i``
  and ``sm_req_i`` must leave ``sm_req_ready_o`` unchanged,
  ``sm_rsp_ready_i`` must leave ``sm_rsp_valid_o`` unchanged, ``req_ready_i``
  must leave ``req_valid_o`` unchanged, and every slice output must leave
  ``rsp_ready_o`` unchanged.
* At the end of every test the SM requests, slice requests, invalidations and
  credits must all complete.

Tests
-----

Every test runs in both builds. Random tests draw their traffic from the
seed, and the others are directed. Slice read counts are checked where a test
expects a hit, a miss or a merge.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Drives
     - Covers
   * - ``l1_basic_load``
     - Loads of each scope over tracked, untracked and hinted copies
     - Kinds and scopes (Load)
   * - ``l1_basic_store``
     - Stores of each scope to each copy state, to an absent line and with a
       zero mask
     - Kinds and scopes (Store), Stores and atomics
   * - ``l1_basic_atomic``
     - Every operation, size and scope, a matching CAS, a same-address stream
     - Kinds and scopes (Atomic), slice Atomic operations
   * - ``l1_basic_fence``
     - Acquires over each copy state, every fence kind and scope behind slow
       accesses
     - Fences, slice L1 obligations rule 5
   * - ``l1_bad_request``
     - Reserved scope and kinds, misaligned atomics, slice-only faults, a bad
       fence behind a waiting release
     - Request checks
   * - ``l1_invalidation_basic``
     - Invalidations of held lines, of lines not held and twice of one line
     - Invalidations, slice L1 obligations rules 1 and 2
   * - ``l1_handshake_probe``
     - Random traffic with the handshake probe
     - Handshakes
   * - ``l1_random_mix``, ``l1_random_init``, ``l1_random_tracked``,
       ``l1_random_untracked``, ``l1_random_hinted``, ``l1_random_errors``,
       ``l1_random_invalidations``, ``l1_random_backpressure``,
       ``l1_random_conflict``, ``l1_random_dense``, ``l1_random_slow``,
       ``l1_random_inv_storm``, ``l1_random_long``
     - Random traffic of every kind, each with its own delivery, error rate,
       invalidation rate, back-pressure, epoch length, latency or address pool
     - Load values, Fences, Ordering, Requests that meet
   * - ``l1_random_sweep``
     - Random traffic with every setting drawn from the seed
     - As above
   * - ``l1_reset_traffic``
     - Resets under traffic with invalidations buffered and in flight, then a
       request in the first cycle of ``sm_req_ready_o`` whose port is not ready
       for ``Cfg.Sets`` + 16 cycles
     - Clock and reset
   * - ``l1_sm_id_first_request``
     - Eight resets, each after traffic with requests waiting at a port that
       is not ready. ``sm_id_i`` changes at a random edge while ``rst_ni`` is
       low, or at the last such edge after a decoy value of inverted bits, and
       takes the largest SM number of the build, zero, alternating bits and
       random values. After each reset, loads of each scope, a store and an
       atomic to lines of every port (one kind first in turn, presented in the
       first cycle of ``sm_req_ready_o``), a release, an acquire and a
       system-scope load, with the slice ports always ready, ready at random,
       or holding the first request for up to ``Cfg.Sets`` + 16 cycles. Then
       an eviction of hinted lines and random traffic up to the next reset
     - Clock and reset, Slice requests (``sm`` equal to ``sm_id_i``). Each
       access after the reset reaches its port exactly once with every field
       of its kind and the new SM number, the fences send nothing, and every
       read, write, atomic and victim fill of the period carries that number
   * - ``l1_rsp_hold``
     - Random traffic with ``sm_rsp_ready_i`` low for 3,000 cycles
     - Requests that meet (response port held not ready)
   * - ``l1_race_inv_read``
     - An invalidation from the miss's allocation to past its fill, then a
       load of the sector
     - Invalidation and an outstanding read
   * - ``l1_race_inv_fill``
     - An invalidation from four cycles before to six after a read response
     - Invalidation and a fill waiting to install
   * - ``l1_race_inv_unheld``
     - Up to six invalidations at once, of lines held or not
     - Invalidation of a line not held, two of one line
   * - ``l1_race_acquire_fill``
     - Acquires of each scope up to three cycles behind a miss, and misses up
       to three cycles behind an acquire
     - Acquire and fills
   * - ``l1_race_own_write_read``
     - A store or atomic one to six cycles behind a miss of its line, a load
       behind it
     - Own store or atomic and an outstanding read
   * - ``l1_race_store_copy``
     - Stores to tracked, untracked, hinted and invalid sectors
     - Own store and a copy of its sector
   * - ``l1_race_two_loads``
     - Five to seven loads of one sector on one read, three system-scope loads
     - Two loads of one sector
   * - ``l1_slice_port_backpressure``
     - Every slice port not ready in stretches of 1 to 24 cycles, and with
       chance one half for 1 to 8 cycles from the first cycle of a request:
       600 system-scope loads, stores, atomics, fences and bad requests to two
       lines of each port; eight evictions of a set of lines with one to four
       hinted sectors each, beside system-scope reads of the same port; 8,000
       cycles of random traffic. Then the throughput targets with every port
       always ready
     - Slice port back-pressure, Ordering, Victim fills, Performance targets.
       On each line the slice requests equal the accesses in acceptance order
       (kind, scope, sector or address, mask, data, operation, operands,
       ``sm``), with none lost or repeated. An eviction with the victim-fill
       buffer empty sends exactly the hinted sectors of one evicted line. At
       least a fifth of all requests meet a port that is not ready in their
       first cycle
   * - ``l1_race_merge_after_response``
     - A second load from four cycles before to three after the first read's
       response, failed or not, with other fills, a busy bank or a held
       response port
     - Two loads of one sector, load that merges in the response cycle
   * - ``l1_race_reads_out_of_order``
     - Two reads of one sector answered newest first
     - Two reads whose responses return out of order
   * - ``l1_race_load_behind_miss``
     - Loads one to four cycles behind a miss that evicts or allocates their
       line
     - Load and a miss of the same line just ahead
   * - ``l1_race_full_set``
     - A miss with every way of its set held by outstanding reads
     - Miss with every way held
   * - ``l1_race_hint_expiry``
     - Hints aged by two advances of their port or by three of another port,
       a response two epochs late, an advance in the cycle of the install,
       then evictions
     - Hint expiry, Epochs and hints
   * - ``l1_race_fill_store``
     - Own and other SMs' stores racing buffered victim fills
     - Victim fill racing a store
   * - ``l1_race_fill_inv_load``
     - Buffered fills meeting an invalidation or a load of their line, and
       invalidated lines evicted afterwards
     - Victim fill and an invalidation or a load
   * - ``l1_race_fill_full``
     - Three evictions of lines with four hinted sectors while the buffer
       cannot drain
     - Victim-fill buffer full
   * - ``l1_race_read_error``
     - A failed read with three loads on it
     - Read response with an error status
   * - ``l1_race_port_backpressure``
     - One port not ready while the others serve loads and invalidations
     - Slice port back-pressure
   * - ``l1_model_merge_at_install``
     - A second load whose slot falls two cycles before to four after the
       first read's response handshake, with and without a held response port
     - Pipeline model counterexample (answer after the install)
   * - ``l1_model_marked_fill_write``
     - A marked read answered after a newer read installed the store's bytes
     - Pipeline model counterexample (marked fill writes no bank)
   * - ``l1_fill_starved_by_stores``
     - A miss of bank 0 answered in two phases of a stream of GPU-scope stores
       to a tracked copy in bank 0, then a load of the sector 30 cycles after
       the response
     - Slice responses (fill waits for its bank), a fault of the miss unit's
       own bench
   * - ``l1_review_stale_tag``
     - A load two cycles behind the miss that evicts its line, a load of the
       other sector two cycles behind a miss, a store and an acquire one cycle
       behind a miss
     - Design review SM L1, finding 1
   * - ``l1_review_victim_epoch``
     - A victim fill held across four epoch advances while another SM stores
       to its line
     - Design review SM L1, finding 3
   * - ``l1_review_failed_store``
     - Stores to untracked, hinted and tracked copies whose slice fill fails,
       then loads of every scope
     - Design review SM L1, finding 4
   * - ``l1_review_inv_burst``
     - Eight invalidations on every port at once while the SM streams hits
     - Design review SM L1, finding 5

Finding 2 of the design review (fences that did not wait) is checked here by
the fence rules of the reference model in every test, and by the litmus
programs of the system testbench.

Measurements
------------

Each measurement is printed with its target and fails its test when it misses
it. The figures below are from one ``make test-l1`` run of both builds.

.. list-table::
   :header-rows: 1
   :widths: 26 34 12 14 14

   * - Measurement (test)
     - Definition
     - Target
     - Large
     - Small
   * - ``load_hit_responses_per_cycle`` (``l1_perf_hit_rate``)
     - CTA-scope loads of random resident sectors presented in every cycle,
       responses per cycle over 3,000 cycles
     - >= 0.95
     - 1.000
     - 1.000
   * - ``load_hit_latency_cycles`` (``l1_perf_hit_latency``)
     - Worst of 40 unloaded hits, from the handshake to the first cycle of the
       response
     - <= 5
     - 5
     - 5
   * - ``read_misses_in_flight`` (``l1_perf_miss_flight``)
     - GPU-scope loads of distinct absent sectors, every slice answering 400
       cycles after acceptance, most reads outstanding at once
     - 64 / 32
     - 64
     - 32
   * - ``invalidation_ack_latency_cycles`` (``l1_perf_inv_latency``)
     - Worst of 60 lone invalidations, half under random SM traffic, arrival
       to acknowledge
     - <= 8
     - 6
     - 5
   * - ``invalidations_sunk_per_cycle`` (``l1_perf_inv_sink``)
     - One port sends whenever it holds a credit, SM idle, arrivals per cycle
       over 1,000 invalidations
     - >= 1
     - 1.000
     - 1.000
   * - ``invalidation_credit_hold_cycles`` (``l1_perf_inv_sink``)
     - Longest time from an arrival to its credit in that run
     - <= 8
     - 6
     - 6
   * - ``invalidation_burst_last_ack_cycles`` (``l1_review_inv_burst``)
     - Eight invalidations on every port, from the cycle after the last
       arrival to the last acknowledge, worst of six bursts
     - <= 4 + n + n/8
     - 31 (n = 32)
     - 13 (n = 16)
   * - ``invalidation_burst_sm_requests`` (``l1_review_inv_burst``)
     - SM requests accepted in the same time, fewest of six bursts
     - >= n/8
     - 6
     - 4
   * - ``gpu_acquire_latency_cycles`` (``l1_perf_acquire``)
     - Worst GPU-scope acquire with nothing outstanding, over 8 to 48 lines of
       copies in each state, handshake to response
     - <= 8
     - 5
     - 5

``l1_slice_port_backpressure`` takes the four throughput figures again after
its back-pressured traffic, with every slice port ready in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 12 14 14

   * - Measurement
     - Target
     - Large
     - Small
   * - ``load_hit_responses_per_cycle_after_stalls``
     - >= 0.95
     - 1.000
     - 1.000
   * - ``read_misses_in_flight_after_stalls``
     - 64 / 32
     - 64
     - 32
   * - ``invalidations_sunk_per_cycle_after_stalls``
     - >= 1
     - 1.000
     - 1.000
   * - ``invalidation_credit_hold_cycles_after_stalls``
     - <= 8
     - 6
     - 6

``l1_review_victim_epoch`` also reports the number of victim fills it saw
held across four epoch advances, without a target.

Cover points
------------

``dv/coverage/l1/bxw_l1_cover_points.sv`` is bound into ``bxw_l1_top`` in the
coverage build and watches the signals between the units. ``make coverage``
fails when a point is reached in neither build.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reached when
   * - ``cp_l1_sm_op_behind_invalidation``
     - An SM operation waits while an invalidation is taken
   * - ``cp_l1_sm_op_between_invalidations``
     - An SM operation is taken while invalidations are buffered
   * - ``cp_l1_invalidations_on_every_port``
     - Every port has an invalidation buffered
   * - ``cp_l1_load_merged``
     - A load merges into a miss entry
   * - ``cp_l1_entry_without_install``
     - An entry is allocated that never installs
   * - ``cp_l1_entry_marked_at_allocation``
     - A mark of P1 meets the allocation at P2 of an entry of its line
   * - ``cp_l1_line_mark_beside_fill_write``
     - A line mark meets a fill's bank write request
   * - ``cp_l1_fill_waits_for_bank``
     - A fill's bank write is not granted
   * - ``cp_l1_fill_starved``
     - A fill has waited ``FillWaitLimit`` cycles
   * - ``cp_l1_fill_error``
     - A read response with an error status is taken
   * - ``cp_l1_install_tracked``, ``cp_l1_install_untracked``,
       ``cp_l1_install_hinted``
     - A fill installs its sector in each state
   * - ``cp_l1_store_updates_copy``
     - A store merges into a tracked copy
   * - ``cp_l1_store_error_drop``
     - An error acknowledge drops the sector of its store
   * - ``cp_l1_acquire_clear``
     - An acquire clears the untracked and hinted sectors
   * - ``cp_l1_epoch_advance``
     - A slice port's epoch advances
   * - ``cp_l1_victim_readout``, ``cp_l1_victim_fill_sent``
     - A frame's hinted sectors are read out, and a victim fill leaves
   * - ``cp_l1_sm_response_stalled``
     - A response waits for ``sm_rsp_ready_i``

An acquire that meets a fill still waiting to install, which the pipeline
model reaches, has no point. In the RTL the acquire waits until the
responses of every earlier load have been transferred, and it reaches P1 at
least three cycles after the last of them. By then the banks have been free
for the fill, because only earlier requests can occupy them. The acquire's
mark on live entries is kept all the same.

Limits
------

The harness sees the L1 only at its ports. It cannot see when a hinted sector
is read out into the victim-fill buffer, so in random tests a fill whose copy
was dropped after the last hinted response is only counted, and the rule that
a dropped sector is never handed back is checked exactly in the directed tests
that evict after the drop. Which lines the replacement evicts is not
specified, so the stale-tag tests touch the ways in an order that makes one
line the least recently used and check the data of every line of the set
afterwards, whichever was evicted. The order of reads against stores of one
line is checked through the values that loads return and through the rule
that a read serves a load accepted after the last write sent, not by matching
each read to its load. The specification bounds a fill's wait for its bank (``FillWaitLimit``) but
gives no bound from the response to the install at the ports, so
``l1_fill_starved_by_stores`` allows 30 cycles. Loads that merge and loads that hit are told apart only
by the read responses of their sector, so the GPU-scope promise for hits is
applied only to loads answered without a response of their sector after their
acceptance. The specification gives no rate for slice requests, so a slice
request port that sends less than one request per cycle fails a test only
where it costs one of the targets. The slice models do not model the slice's
capacity, budgets or region monitor, and memory keeps its data across a reset. Performance figures
are taken in the two builds only against these models, not against the
slice's RTL, which the system testbench joins.
