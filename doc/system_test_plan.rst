System test plan
================

The system testbench joins eight small SM L1s and two small slices of the RTL
and drives them cycle by cycle from C++. Each L1 is a ``bxw_l1_top`` with
``L1CfgSmall`` and ``sm_id_i`` equal to its index *k*, and each slice is a
``bxw_top`` of the small build. Slice port *j* of L1 *k* reaches SM port *k* of
slice *j* through a crossbar of the testbench's own, every slice has its own
memory model on its AXI port, and the testbench reaches the registers of each
slice through an APB4 master. Everything the testbench expects comes from the
SM L1 interface specification, the slice's interface specification and its own
models, never from the RTL. It uses no L1 or slice model in place of the RTL.

The tests are listed in ``dv/system/tests.txt`` with a seed and a time limit,
and ``make test-system`` builds the testbench with the simulator and runs them
through ``dv/run_tests.py``. ``make test-system-verilator`` builds the same
sources with plain Verilator and line and branch coverage. A test passes only
if its binary prints its result line and exits with zero, and every failed RTL
assertion fails the test. A test that fails because of the RTL stays in the
list and is named in ``dv/system/known_issues.txt`` with its reason.

Testbench
---------

Top level
~~~~~~~~~

``dv/system/bxw_system_tb.sv`` instantiates the slices and the L1s and brings
every SM-side port, every L1 slice port, every slice SM port, the AXI and APB
ports of both slices and ``epoch_o`` out to the C++ harness. Each slice's
``epoch_o`` drives ``epoch_i[j]`` of every L1 directly, so that an epoch
advance reaches the L1s no later than any response sent after it, as the L1
specification requires (Epochs and hints). The model is built with assertions
on and from a random initial state, as the slice's top-level testbench is.

Inputs for a cycle are driven before the falling-edge evaluation from the
registered state of the models only, outputs are sampled before the rising
edge, and the models update on the handshakes seen there. ``rst_ni`` is shared
by every block and asserted between two edges.

Every 61 cycles the harness flips ``sm_req_valid_i``, ``sm_rsp_ready_i``,
``req_ready_i`` and ``rsp_valid_i`` of every L1 between two evaluations of the
low clock phase and then restores them. ``sm_req_ready_o``, the SM response,
the slice requests and ``rsp_ready_o`` must not change, as the L1
specification states under Handshakes.

Crossbar
~~~~~~~~

Each of the 16 links carries the request, response, invalidation, credit and
acknowledge channels of one L1 slice port. Every channel is an in-order queue
of registered delay stages. An item entering a queue leaves it after a random
delay drawn per slice from a range (1 to 4 cycles unless a test slows a slice,
20 to 80 cycles), and never ahead of an earlier item. The request and response
queues hold four items each, and their ready toward the sender is computed from
the queue alone, so it depends on no valid or payload of the same cycle.
Invalidations, credits and acknowledges have no ready and leave one per cycle.
A test can stop the crossbar from taking responses from a slice port, from
handing responses to an L1 port, or from taking requests from an L1 port.

The crossbar checks the L1 obligations that are visible on a link:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Check
     - Rule
   * - Request held stable until ready
     - Handshakes
   * - ``sm`` equal to the L1 index
     - L1 obligations, rule 8 (slice); Slice requests
   * - Line on the port given by ``slice_of``
     - Addresses
   * - Tag not outstanding on any port of the L1, and inside the range of its request kind
     - Tags
   * - Response only for an outstanding tag
     - Tags
   * - Acknowledge only for a delivered job, in arrival order on its port
     - Invalidations
   * - Credit exactly in the cycle after each acknowledge, never more than received
     - Invalidations
   * - Every invalidation acknowledged within 40 cycles of its arrival
     - Invalidations; Performance targets (invalidations buffered on several ports)
   * - Victim fill carrying the data and epoch of a hinted read delivered to that L1 less than two
       epochs after its own epoch
     - Victim fills; Epochs and hints; L1 obligations, rule 7 (slice)

While ``rst_ni`` is low, every valid, ready, credit and acknowledge output of
the L1s and the slices must be low and ``epoch_o`` zero.

Memory and registers
~~~~~~~~~~~~~~~~~~~~

Each slice has the AXI memory model of the slice's testbench, compiled from its
own sources, with random latency, random ready on AR, AW and W, interleaved R
beats and AXI5 atomics. Both memories start from one address pattern, so the
image before the first write is the same wherever a line is served. The APB
master writes ``POLICY``, ``BUDGET``, ``WINDOW`` and the forced windows with
no wait states and fails the test on ``PSLVERR``.

SM drivers
~~~~~~~~~~

Each L1 has a driver that presents its program in order, one request at a
time, with a programmed gap before each, and holds valid and payload until
the handshake. Tags are drawn at random from those not outstanding.
``sm_rsp_ready_i`` is drawn at random each cycle, or held low by a test, and
never looks at an output. Every response must carry an outstanding tag and the
response kind of its request, every status must be one that the test allows,
and a response that waits must stay stable. After a reset the driver records
the first cycle in which ``sm_req_ready_o`` is high, which must come within
five cycles of ``rst_ni`` rising (Clock and reset), and the request presented
then must be taken in that cycle.

Reference model and checks
--------------------------

The transaction-level reference model of the slice's testbench
(``dv/harness/refmodel.cpp``) is reused from its own sources. Every store and
atomic enters it at acceptance on the SM port and leaves it at its response,
and every load is recorded with its acceptance and response cycles and the
cycle of its SM's last GPU- or system-scope acquire or acquire-release. After
each reset era and at the end of every test it checks:

* every byte of every load against the stores and atomics that can be seen
  from the load (Load values): no byte older than a store or atomic answered
  before the SM's last GPU- or system-scope acquire was accepted, or, for a
  system-scope load, before the load itself was accepted, and no byte older
  than the SM's own earlier stores and atomics of that byte;
* every atomic result, by a search for one serial order per 8-byte granule
  that explains every returned old value in each SM's acceptance order;
* the final image, which is read back through the L1s with system-scope loads
  of every sector of every written line once the system has drained (a
  read-back that meets a fill error left by the test is repeated).

A store answered with ``StatusBusError`` counts as possibly performed, because
a write-through error leaves the store performed in the slice while a fill
error does not.

Beside the model, each driver keeps its completed GPU-scope loads per sector.
A GPU-scope load must not return a byte that the model shows to be older than
the byte returned by a GPU-scope load of the same SM and sector whose response
came before the later load was accepted.

Drained means that no request is outstanding at any SM port or link, every
invalidation is acknowledged, every credit returned and the memories idle.

The test ``sys_checker_selftest`` alters one load value, one atomic result and
one byte of the read-back image in turn, and fails unless each is reported.

Litmus programs
---------------

Per-load checks cannot see a fence that completes too early, so the litmus
programs check outcomes of their own. Each iteration takes fresh words *x* and
*y*, and two groups of four SMs run at once. In each group two SMs run the
program and the other two hold copies of both lines and store to other sectors
of them at random times, so that the program's stores need invalidations and
its reads can meet invalidations outstanding. Before the race every SM of the
group loads *x* and *y* at random, and the two programs start after random
gaps of up to 4, 40 or 250 cycles, four times as long on a slowed or
throttled slice. Loads are CTA or GPU scope at random, and
stores CTA, GPU or system scope. Fences are GPU scope, or system scope in one
case of five.

.. list-table::
   :header-rows: 1
   :widths: 18 30 30 22

   * - Program
     - SM P
     - SM Q
     - Forbidden outcome
   * - Message passing (mp)
     - store *y*; release; store *x*
     - load *x*; acquire; load *y*
     - *x* new and *y* old
   * - Load buffering (lb)
     - r1 = load *x*; release; store *y*
     - r2 = load *y*; release; store *x*
     - r1 and r2 both new
   * - Store buffering (sb)
     - store *x*; acquire-release; r1 = load *y*
     - store *y*; acquire-release; r2 = load *x*
     - r1 and r2 both old

A release may be an acquire-release, and an acquire an acquire-release. In
three iterations of five the mp consumer polls *x* until it reads the new value
or runs out of tries (40, or 150 on a throttled slice), and only then acquires
and loads *y*. *x* always lies on the stressed slice. The first group puts *y*
on the same slice and the second on the other one, using ``slice_of``. Each
program runs plain, with the stressed slice slowed by the crossbar, and with it
throttled (``BUDGET`` 1 and ``WINDOW`` 1024), so that reads of a line with
invalidations waiting are held at the slice. Every test prints its outcome
counts per group and the number of iterations with a read held over 100
cycles, and fails on a forbidden outcome, on a value that is neither the old
nor the new one, when a group saw only one outcome, or when the mp consumer
never read the new flag.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 36 22 18

   * - Test
     - Drives
     - Checks beside the reference model
     - Covers
   * - ``sys_random_mix``
     - Every SM: loads, stores, atomics and fences of every scope over 48 lines, some sharing L1 sets and some one slice set, and four atomic granules
     - None
     - Load values, Fences, Stores and atomics
   * - ``sys_random_mix_hot``
     - 12 lines in two L1 sets at full rate with a fast crossbar
     - None
     - Requests that meet; design review, SM L1, finding 1
   * - ``sys_random_mix_slow_slice``
     - One slice slowed by the crossbar, some SM response ports slow
     - None
     - Slice port back-pressure
   * - ``sys_random_mix_throttled``
     - One slice with ``BUDGET`` 1 and ``WINDOW`` 1024
     - None
     - Invalidations
   * - ``sys_random_mix_mode_switch``
     - ``POLICY`` flipped between forced inclusive and forced exclusive every 200 to 900 cycles under traffic
     - Tracked and hinted reads both seen
     - Epochs and hints, Victim fills
   * - ``sys_random_mix_combined``
     - 16 lines in three L1 sets; one slice slowed, the other with ``BUDGET`` 2 and ``WINDOW`` 512;
       ``POLICY`` flipping; fills failing; SM response ports held now and then
     - None
     - Requests that meet, Responses
   * - ``sys_same_address_atomics``
     - Every SM adds to one word on each slice
     - Final sums computed from the operands alone
     - Atomics from many SMs (slice)
   * - ``sys_producer_consumer``
     - One producer rewrites a buffer, releases and writes a round number; seven consumers poll it and acquire
     - Each buffer word read after the acquire is from the flag's round or later
     - Fences
   * - ``sys_exclusive_victims``
     - Exclusive forced window, 40 lines in three L1 sets, traffic across three epoch advances
     - Hinted reads and victim fills seen
     - Victim fills, Epochs and hints
   * - ``sys_victim_fill_held_epochs``
     - Victim fills held in an L1 across four epoch advances while another SM rewrites their lines and the slice evicts them
     - At least one fill left two or more epochs old
     - Victim fills; design review, SM L1, finding 3
   * - ``sys_bad_requests``
     - Reserved scope, kinds 6 and 7, misaligned atomics and atomics that the slice refuses, among traffic
     - ``StatusBadRequest`` for each
     - Request checks
   * - ``sys_bus_errors``
     - Fills failed by memory at random under traffic, a fifth of the requests at system scope
     - Some SM responses with ``StatusBusError``; a failed store counts as possibly performed
     - Responses, Stores and atomics (error drops the copy)
   * - ``sys_reset_traffic``
     - Reset of every block twice in mid-traffic, then a load or store presented from the first cycle
     - First access after each reset
     - Clock and reset
   * - ``sys_reset_first_access``
     - Every request kind presented from the first cycle after three resets
     - First access after each reset
     - Clock and reset
   * - ``sys_rsp_hold``
     - An SM response port held not ready for 2,500 cycles, a slice response port for 2,000 and an L1 response port for 1,500, each under traffic
     - Acknowledge bound while held
     - Response port held not ready
   * - ``sys_invalidation_storm``
     - Seven SMs hold tracked copies of 16 lines and stream hits of lines of their own while one SM
       rewrites the 16 lines, three times
     - Every round sends 112 invalidations; acknowledge bound
     - Invalidations; design review, SM L1, finding 5
   * - ``sys_late_hinted_reads``
     - Hinted read responses held by the crossbar across two epoch advances, then their frames evicted
     - No victim fill of those sectors
     - Epochs and hints
   * - ``sys_checker_selftest``
     - An altered load value, atomic result and read-back byte
     - Each alteration reported
     - The checks
   * - ``sys_litmus_mp``, ``sys_litmus_mp_slow``, ``sys_litmus_mp_throttled``
     - Message passing, plain, slowed and throttled
     - Forbidden outcome
     - Fences; design review, SM L1, finding 2
   * - ``sys_litmus_lb``, ``sys_litmus_lb_slow``, ``sys_litmus_lb_throttled``
     - Load buffering, plain, slowed and throttled
     - Forbidden outcome
     - Fences; design review, SM L1, finding 2
   * - ``sys_litmus_sb``, ``sys_litmus_sb_slow``, ``sys_litmus_sb_throttled``
     - Store buffering, plain, slowed and throttled
     - Forbidden outcome
     - Fences; design review, SM L1, finding 2

Not checked
-----------

* No performance target is measured here; the L1's own testbench measures
  them.
* Only fill errors are injected. A failed write-back or write-through may lose
  acknowledged data, as the slice's specification allows, so write errors are
  left to the slice's and the L1's own testbenches.
* A GPU-scope load that hits a tracked copy cannot be told from one merged into
  an outstanding read at the ports, so the stronger promise for hits (Load
  values) is not checked.
* Which sectors an acquire or an invalidation drops, and that no victim fill
  follows such a drop, are seen only through later load values, not directly.
* The region monitor's own mode changes are not reached, because a write of
  ``EPOCH_LENGTH`` takes effect only after the first monitor epoch of 65,536
  cycles; mode changes come from ``POLICY`` and the forced windows.
* A reset of one block alone is not driven, because the specifications allow
  only a reset of the L1s, the slices and the memory together.
