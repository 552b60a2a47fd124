Boxwood SM L1 interface specification
=====================================

The SM L1 sits between the load-store unit of one SM and the Boxwood-L2
slices. It is a write-through sector cache of clean data with 128-byte lines
of four 32-byte sectors. It keeps copies that the slices deliver tracked
across acquires, drops untracked copies at GPU- and system-scope acquires,
sinks every invalidation that a slice sends, and hands hinted sectors back to
their slice as victim fills. Toward the SM it has one request port and one
response port. Toward the slices it has one group of ports per slice port
(request, response, invalidation, acknowledge, credit and epoch), which a
crossbar outside the block connects to the slice that serves each line.

Every rule that the slice's interface specification (Boxwood-L2 interface
specification, section L1 obligations) places on an L1 is kept by this block.
Where this document and the slice's specification could be read to disagree,
the slice's specification decides. A reference model of the L1, models of the
slice ports and the tests can be written from this document and the slice's
specification alone.

Builds
------

Both builds come from the configuration struct ``l1_cfg_t`` in
``bxw_l1_pkg``. The large build uses ``L1CfgLarge``, and the small build,
selected by the define ``BXW_SMALL``, uses ``L1CfgSmall``. The same define
selects the slice's small build, and each L1 build is meant to be joined to
slices of the same build: a large L1 to four large slices, a small L1 to two
small slices.

=====================  =======  =======  ===============================================
Field                  Large    Small    Meaning
=====================  =======  =======  ===============================================
``Ways``               4        4        Ways per set
``Sets``               128      32       Sets (capacity 64 KiB large, 16 KiB small)
``SlicePorts``         4        2        Slice ports
``MissEntries``        64       32       Miss entries, one sector each
``MergedLoads``        4        4        Loads answered by one miss entry
``StoreEntries``       64       32       Stores and atomics outstanding at the slices
``VictimEntries``      4        4        Victim-fill buffer, one sector each
``InvEntries``         8        8        Invalidation buffer of each slice port
``PortQueueDepth``     4        4        Request queue of each slice port
``RspSlots``           8        8        SM response queue behind the pipeline
``FillEntries``        4        4        Read responses waiting to install
``InvBurst``           8        8        Invalidations in a row before one SM request
``FillWaitLimit``      16       16       Cycles a fill waits for its bank before the
                                         SM requests are held until it is written
=====================  =======  =======  ===============================================

``InvEntries`` equals the slice's ``Cfg.LinkCredits``. The slice-side
structs (``req_t``, ``rsp_t``, ``inv_t``, ``ack_t``) are the slice's own and
have the same widths in both builds. The SM-side structs ``l1_req_t`` and
``l1_rsp_t`` are also the same in both builds.

Addresses
---------

Addresses are the slice's 48-bit byte addresses. Bits [4:0] select a byte in
a sector, bits [6:5] the sector in its line, and bits [47:7] form the line
address *L* (41 bits, *L*\ [0] is address bit 7). Byte *i* of a sector is
carried in bits ``[8*i +: 8]`` of every 256-bit data field, and ``mask[i]``
selects byte *i*.

The L1 set of a line is *L*\ [6:0] in the large build and *L*\ [4:0] in the
small build (``l1_set_of``). The slice port of a line is given by
``slice_of`` in ``bxw_l1_pkg``, which every crossbar must follow:

* bit 0 is the XOR of the even-numbered line address bits *L*\ [0],
  *L*\ [2], ... *L*\ [40];
* bit 1 is the XOR of the odd-numbered bits *L*\ [1], *L*\ [3], ...
  *L*\ [39];
* the large build uses both bits (slice ports 0 to 3), the small build only
  bit 0 (slice ports 0 and 1).

For example, line 0x1 goes to port 1, line 0x2 to port 2 in the large build
and to port 0 in the small build, and line 0x3 to port 3 in the large build
and to port 1 in the small build.

Clock and reset
---------------

The L1 has one clock, ``clk_i``, which is the slices' clock, and one
active-low asynchronous reset, ``rst_ni``. Every port is sampled on the rising
edge of ``clk_i``. The release of ``rst_ni`` is synchronized inside the L1,
which leaves reset on the second rising edge after ``rst_ni`` rises.

The L1 shares its clock domain with the slices and must be reset together
with them and with its SM. A reset discards every outstanding request,
buffered invalidation, credit, victim fill and copy. Accepted requests still
unanswered get no response, and the L1 holds no copy after reset. A response
from a slice for a request sent before the reset, or an invalidation sent
before it, is a protocol error.

While the L1 is in reset, every valid, ready, credit and acknowledge output is
low (``sm_req_ready_o``, ``sm_rsp_valid_o``, ``req_valid_o``,
``rsp_ready_o``, ``inv_credit_o``, ``ack_valid_o``), and every input is
ignored. No port accepts a transfer while the logic behind it is in reset. The
slice sends no invalidation to an L1 that has sent it no request, so the
invalidation port needs no ready.

``sm_req_ready_o`` rises at the latest after the fourth rising edge of
``clk_i`` following the rise of ``rst_ni``. No RAM is cleared, because the
valid state of every frame is held in flops. A request presented in the first
cycle in which ``sm_req_ready_o`` is high is accepted normally. Its slice
request waits in the port's request queue until the slice raises
``req_ready_i``, which can take up to the slice's ``Cfg.Sets`` + 16 cycles.

Ports
-----

Per-slice ports are unpacked arrays of ``Cfg.SlicePorts`` elements, and
element *p* connects to the slice that serves the lines with ``slice_of`` equal
to *p*. The struct types are type parameters of ``bxw_l1_top`` that default to
the package types. Bit counts are given in parentheses.

=====================  ===  =====================================================
Port                   Dir  Function
=====================  ===  =====================================================
``clk_i``              in   Clock
``rst_ni``             in   Asynchronous reset, active low
``sm_id_i``            in   SM number at the slices (5), stable out of reset
``sm_req_valid_i``     in   SM request valid
``sm_req_ready_o``     out  SM request ready
``sm_req_i``           in   SM request, ``l1_req_t`` (354)
``sm_rsp_valid_o``     out  SM response valid
``sm_rsp_ready_i``     in   SM response ready
``sm_rsp_o``           out  SM response, ``l1_rsp_t`` (268)
``req_valid_o[p]``     out  Slice request valid
``req_ready_i[p]``     in   Slice request ready
``req_o[p]``           out  Slice request, ``req_t`` (406)
``rsp_valid_i[p]``     in   Slice response valid
``rsp_ready_o[p]``     out  Slice response ready
``rsp_i[p]``           in   Slice response, ``rsp_t`` (318)
``inv_valid_i[p]``     in   Invalidation valid (there is no ready)
``inv_i[p]``           in   Invalidation, ``inv_t`` (46)
``inv_credit_o[p]``    out  One link credit returned in each cycle it is high
``ack_valid_o[p]``     out  Acknowledge valid (there is no ready)
``ack_o[p]``           out  Acknowledge, ``ack_t`` (5)
``epoch_i[p]``         in   Victim epoch of the slice, its ``epoch_o`` (48)
=====================  ===  =====================================================

The slice-side ports keep the meaning and bit layout given for them in the
slice's specification (sections Requests, Responses and Tracking and
back-invalidation).

Handshakes
~~~~~~~~~~

The SM request and response ports and the slice request and response ports use
valid and ready, and a transfer takes place on a rising edge at which both are
high. A sender that has raised valid holds it, with the payload stable, until
the transfer. The L1 follows this rule on every channel it drives, and the SM
must follow it on ``sm_req``.

``sm_req_ready_o`` depends neither on ``sm_req_valid_i`` nor on ``sm_req_i``
in the same cycle. ``sm_rsp_valid_o`` does not depend on ``sm_rsp_ready_i``,
and the SM may hold ``sm_rsp_ready_i`` low for any number of cycles.

Toward the slices, ``req_valid_o`` does not depend on ``req_ready_i``.
``rsp_ready_o`` is driven from a flop and depends on no slice output, as the
slice requires (L1 obligations, rule 8).

The invalidation and acknowledge channels have no ready. A beat is
transferred in every cycle in which its valid is high, and each port carries at
most one beat per cycle. ``inv_credit_o`` returns one credit in each cycle in
which it is high.

SM requests
-----------

===============  ===========  ==============  ==========================================
Field            Bits         Type            Meaning
===============  ===========  ==============  ==========================================
``kind``         [353:351]    ``l1_kind_e``   ``L1Load`` (0), ``L1Store`` (1),
                                              ``L1Atomic`` (2), ``L1Acquire`` (3),
                                              ``L1Release`` (4), ``L1AcqRel`` (5)
``scope``        [350:349]    ``scope_e``     ``ScopeCta`` (0), ``ScopeGpu`` (1),
                                              ``ScopeSystem`` (2), ``ScopeRsvd`` (3)
``tag``          [348:341]    8 bits          Returned in the response
``addr``         [340:293]    48 bits         Byte address
``mask``         [292:261]    32 bits         Byte mask of a store
``data``         [260:5]      256 bits        Sector of a store, or the operands of
                                              an atomic
``amo_op``       [4:1]        ``amo_op_e``    Atomic operation
``amo_size``     [0]          ``amo_size_e``  ``AmoSize32`` (0) or ``AmoSize64`` (1)
===============  ===========  ==============  ==========================================

Fields that a kind does not use are ignored. A load and a store name a sector,
and their ``addr[4:0]`` is ignored. A fence uses only ``kind``, ``scope`` and
``tag``. An atomic uses ``addr``, ``amo_op``, ``amo_size`` and the operands in
``data`` laid out as in the slice's Requests section (the operand in
``data[63:0]``, the compare value of a CAS in ``data[127:64]``).

The tag of a request must differ from the tag of every other outstanding
request of the SM (accepted and not yet answered). The L1 does not check it.

Kinds and scopes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Action
   * - Load
     - A CTA-scope load hits any valid copy of its sector (untracked,
       tracked or hinted). A GPU-scope load hits only a tracked copy. A
       system-scope load never hits. A load that does not hit reads the
       sector from the slice (Slice requests) and is answered with the data
       of that read. A CTA- or GPU-scope read installs its sector when it
       returns, as the response says (tracked, untracked or hinted), unless
       something below prevents it. A system-scope read never installs.
   * - Store
     - Updates the bytes selected by ``mask`` in a tracked copy of its
       sector, drops an untracked or hinted copy, and is written through to
       the slice with its scope. A store never allocates a line. It is
       answered with the slice's acknowledge and its status.
   * - Atomic
     - Drops the copy of its sector, whatever its state, and is sent to the
       slice with its scope. It is answered with the slice's result and
       status. An atomic never allocates a line.
   * - Acquire
     - At GPU and system scope: waits for every earlier load, store and
       atomic (Fences), then drops every untracked and hinted copy and keeps
       the tracked ones. At CTA scope it does nothing and does not wait.
   * - Release
     - At every scope: waits for every earlier load, store and atomic.
   * - AcqRel
     - A release followed by an acquire of the same scope, with one
       response.

Scopes are the slice's: CTA (0), GPU (1) and system (2). A load, store or
atomic keeps its scope in its slice request, and the slice handles CTA scope as
GPU scope. A CTA-scope release waits like the others because threads of one
CTA that share this L1 can still read a store's line from the slice, where the
stores of one SM to different lines are performed in a free order.

Request checks
~~~~~~~~~~~~~~

The L1 answers these requests itself with ``StatusBadRequest`` and sends
nothing to the slices. They change no state and do not block later ones. They
are taken in order, so one behind a request that waits for a slice port waits
with it, but they never wait for the response of an earlier request. A fence
ahead of one still blocks it like any other request. Whether a fence waits for
the response of an earlier request that is answered with ``StatusBadRequest``
is free.

* Any request with ``ScopeRsvd``.
* A ``kind`` of 6 or 7. It is answered with the kind ``L1RspFence``.
* An atomic whose address is not aligned to its size (``addr[1:0]`` not zero
  for ``AmoSize32``, ``addr[2:0]`` not zero for ``AmoSize64``).

The other faults of an atomic are found by the slice (an ``amo_op`` above 10,
``AmoFadd`` with ``AmoSize64``, a system-scope ``AmoFadd``). The L1 handles
such an atomic like any other, so it drops its copy of the sector and sends it,
and the SM receives the slice's ``StatusBadRequest``.

SM responses
------------

===============  ===========  =================  ======================================
Field            Bits         Type               Meaning
===============  ===========  =================  ======================================
``kind``         [267:266]    ``l1_rsp_kind_e``  ``L1RspLoad`` (0), ``L1RspStore`` (1),
                                                 ``L1RspAtomic`` (2), ``L1RspFence`` (3)
``status``       [265:264]    ``status_e``       ``StatusOk`` (0), ``StatusBusError``
                                                 (1), ``StatusBadRequest`` (2)
``tag``          [263:256]    8 bits             Tag of the request
``data``         [255:0]      256 bits           Sector of a load, old value of an
                                                 atomic
===============  ===========  =================  ======================================

Every accepted request gets exactly one response. A load gets
``L1RspLoad``, a store ``L1RspStore``, an atomic ``L1RspAtomic``, and an
acquire, release or acquire-release ``L1RspFence``, also when the status is an
error. ``StatusRsvd`` is never sent.

===============  ===============================================================
Response (ok)    Contents
===============  ===============================================================
``L1RspLoad``    ``data`` is the whole sector.
``L1RspStore``   The slice has performed the store.
``L1RspAtomic``  ``data[63:0]`` holds the value before the operation,
                 zero-extended for a 32-bit atomic, as returned by the slice.
``L1RspFence``   The fence has taken effect (Fences).
===============  ===============================================================

A load answered with ``StatusBusError`` (a failed fill in the slice) and every
merged load of the same read get that status. A store or atomic gets the
status of the slice's response. Every field not named for a response is
undefined, and ``data`` is undefined in every response with an error status.

Responses may be given in any order, and the SM matches them by tag. The
exceptions are the fences: a GPU- or system-scope acquire, every release and
every acquire-release is answered only after the responses of every earlier
load, store and atomic have been transferred on ``sm_rsp``.

Slice requests
--------------

======================  ===================  ==========================================
SM request              Slice request        Fields
======================  ===================  ==========================================
Load that does not hit  ``ReqRead``          scope of the load, ``addr[47:5]``
Store                   ``ReqWrite``         scope, ``addr[47:5]``, ``mask``, ``data``
Atomic                  ``ReqAtomic``        scope, ``addr``, ``amo_op``, ``amo_size``,
                                             ``data``
Victim fill             ``ReqVictimFill``    ``ScopeGpu``, ``addr[47:5]`` of the
                                             sector, ``data``, ``epoch``
======================  ===================  ==========================================

A load that hits, a load merged into an outstanding read, a fence and a request
answered with ``StatusBadRequest`` send nothing. Every slice request carries
``sm`` equal to ``sm_id_i``. Fields not named are undefined, and so is
``addr[4:0]`` of a read, write or victim fill. A request goes to the slice port
``slice_of`` of its line.

Tags
~~~~

Each outstanding slice request holds one entry of the L1, and its tag names
the entry. Tags are therefore unique among all outstanding requests of the L1,
on every slice port.

=================================  ======================  ====================
Request and entry                  Large                   Small
=================================  ======================  ====================
Read, miss entry *i*               *i*, 0 to 63            *i*, 0 to 31
Write or atomic, store entry *j*   64 + *j*, 64 to 127     32 + *j*, 32 to 63
Victim fill, buffer entry *k*      128 + *k*, 128 to 131   64 + *k*, 64 to 67
=================================  ======================  ====================

An entry takes a new request only after the slice's response to the previous
one. A slice response must be of the kind that its tag range expects
(``RspReadData``, ``RspWriteAck`` or ``RspAtomic``, ``RspVictimAck``). A
response with any other tag, or for an entry without an outstanding request,
is a protocol error.

Slice responses
~~~~~~~~~~~~~~~

A read response is matched to its miss entry, waits in the fill buffer for a
free cycle of its bank, and installs its sector as the response says
(``tracked``, ``hint``, neither) if nothing in Requests that meet prevents it.
Its loads are then answered, one per cycle. A write acknowledge or atomic
result answers its store or atomic. A victim acknowledge frees its victim-fill
entry and is not passed to the SM. The L1 accepts a slice response once it has
room for it, and holding ``sm_rsp_ready_i`` low can therefore back-pressure the
slice response ports.

Victim fills
~~~~~~~~~~~~

When a miss takes a frame that holds another line, the hinted sectors of that
line are read out into the victim-fill buffer. Each entry holds one sector,
its data and the full 48-bit epoch of the hinted read response that installed
it, rebuilt at read-out from the two epoch bits kept with the sector and the
``epoch_i`` of the line's slice port. A hinted sector finds a free entry or is
dropped without a request. When fewer entries are free than sectors are read
out, which sectors are kept is not specified. A buffered victim fill is sent
when the request queue of its slice port has room, and its entry frees at the
victim acknowledge.

Only an eviction by a miss reads out victim fills. A sector dropped by an
invalidation, an acquire, a store, an atomic or a hint expiry is never handed
back. A victim fill carries exactly the epoch of the read response that
installed its sector, however long it waits, and the L1 never drops a buffered
fill on account of its age or of later traffic to its line. The slice drops a
fill that has become stale (slice's specification, Victim fills).

Invalidations
~~~~~~~~~~~~~

An invalidation is written into the buffer of its slice port in the cycle in
which ``inv_valid_i`` is high. The buffer holds ``InvEntries`` (8)
invalidations, and the slice's credits keep it from overflowing. An
invalidation that arrives while the buffer is full is a protocol error.

Each buffered invalidation passes once through the pipeline, drops every
sector of its line in every state, and keeps every outstanding read of its line
from installing (Requests that meet). It is then acknowledged on
``ack_valid_o`` of its port with ``ack_o.job`` equal to ``inv_i.job``, also
when the L1 holds nothing of the line. Its buffer slot frees in the cycle of
the acknowledge, and ``inv_credit_o`` is high for one cycle in the next cycle.
The invalidations of one port are acknowledged in the order in which they
arrived. Across ports the order is free. Every invalidation is acknowledged
exactly once, and every credit is returned exactly once, never before the
cycle after its invalidation arrived.

Invalidations go ahead of SM requests and are taken round-robin over the
slice ports. After ``InvBurst`` (8) invalidations in a row, one SM request
that is ready takes the next pipeline slot. Invalidations never wait for the
SM or slice request and response channels, so the acknowledge bounds under
Performance targets hold whatever the other ports do.

Epochs and hints
~~~~~~~~~~~~~~~~

``epoch_i[p]`` is the ``epoch_o`` of the slice on port *p*. It must change
only by an increment of one, and it must reach the L1 no later than any
response that the slice sends after the increment, so a hinted response never
carries an epoch above the ``epoch_i`` of its port. A hinted sector keeps the
two low bits of its hint epoch.

At every advance of ``epoch_i[p]``, every hinted sector of a line of port *p*
whose hint epoch is two or more below the new epoch becomes untracked. It stays
valid, CTA-scope loads can hit it, and the next GPU-scope acquire drops it. A
hinted read response whose epoch is two or more below ``epoch_i`` when it
installs is installed untracked. The epoch that an install or a read-out
compares with is the one in force after an advance in the same cycle. A hinted
sector therefore never has a hint epoch more than one below ``epoch_i`` of its
port, from the cycle after each advance on.

Ordering
--------

Requests of one line all go to one slice port. The reads, writes and atomics
that the SM requests of one line produce leave on that port in the order in
which those SM requests were accepted, so the slice performs them in that
order. Victim fills are not ordered with anything. Requests to different
lines, and so to different slice ports, leave in a free order.

Load values
~~~~~~~~~~~

The slices perform the stores and atomics of one sector in a single order. A
load returns the sector as it stood at some point *P* of that order, with the
bytes of this SM's stores to the sector that were accepted before the load and
come after *P* written over it in acceptance order. *P* is never later than the
last store or atomic that the slice has performed on the sector when the load
is answered. *P* is never earlier than:

* every atomic of this SM to the sector accepted before the load;
* for a system-scope load, every store and atomic of any SM whose
  acknowledge or result the slice sent before the load was accepted;
* for a GPU-scope load, the point returned by every GPU-scope load of this SM
  to the sector whose response was transferred before this load was accepted;
* for a CTA- or GPU-scope load, every store and atomic of any SM whose
  acknowledge or result the slice sent before this SM's last GPU- or
  system-scope acquire or acquire-release was accepted.

A GPU-scope load that hits reads a tracked copy, which is never older than a
store or atomic acknowledged before the load was accepted. A GPU-scope load
that merges into an outstanding read gets no such promise, because that read
may have been performed and delivered untracked before the store. A
system-scope load is always read from the slice after it was accepted. A
load whose read failed returns no value. Loads that are outstanding at the same
time are not ordered with each other, so a load may return an older point than
a load accepted before it that was still outstanding.

A load between a store and the store's error response may return the store's
bytes, from a tracked copy that the store updated, although the slice never
performed them. After the error response the store's bytes are not returned
again, because the error drops the copy. Loads that returned such bytes are
outside the rules above.

Fences
~~~~~~

A GPU- or system-scope acquire, every release and every acquire-release wait
in the L1 until the responses of every load, store and atomic accepted before
them have been transferred on ``sm_rsp``. Victim fills are not waited for.

An acquire of GPU or system scope (alone or in an acquire-release) then drops
every untracked and hinted copy and keeps every tracked one, without victim
fills, and keeps every outstanding read from installing. Because the acquire
waits for every earlier load, only reads whose loads have all been answered can
still be outstanding at that point.

A fence blocks every later request until it has taken effect. The requests
behind it can be accepted before its response has been transferred, because
the response may wait in the SM response queue. A CTA-scope acquire takes
effect at once and only blocks the requests behind it until then.

Stores and atomics
~~~~~~~~~~~~~~~~~~

A store updates only a tracked copy, because the slice holds a line that it
tracks for this SM and performs the store on it. An untracked or hinted copy is
dropped, because a store to a line that the slice no longer holds can fail.
A store answered with an error status that had updated a tracked copy drops
that sector of its frame, whatever the frame holds by then. An atomic drops the
copy before it is sent. A store or an atomic keeps every outstanding read of
its line from installing. Responses with an error status install nothing and
change no copy apart from the drop above.

Requests that meet
------------------

The table lists every case in which operations meet on one sector or line, and
the outcome that models and tests must expect. A miss entry is "live" from the
pipeline slot of its first load until its fill has installed or been skipped
and its loads have been answered. "Does not install" means that the read's data
answers the loads of that read, once, and is not kept.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Invalidation and an outstanding read of its line
     - The read does not install. This holds for every miss entry of the line
       that is live when the invalidation takes its pipeline slot, including
       one allocated by the operation directly ahead of it. A load that takes
       its slot after the invalidation's never merges into such a read, so it
       reads the sector again.
   * - Invalidation and a fill waiting to install
     - A fill not installed when the invalidation takes its slot never
       installs, including one whose bank write falls in that very cycle. A
       fill installed before it is dropped by the invalidation. After the
       acknowledge, no copy of the line from before the invalidation remains.
   * - Invalidation of a line not held, or two invalidations of one line
     - Each is acknowledged with its own job index, in arrival order on its
       port.
   * - Acquire and fills
     - A GPU- or system-scope acquire keeps every live read from installing.
       Reads allocated after the acquire install normally. A CTA-scope
       acquire changes nothing.
   * - Own store or atomic and an outstanding read of the line
     - No read of the line that is live when the store or atomic takes its
       slot installs, whatever its sector. A load accepted before the store or
       atomic returns the sector from before it. A load accepted after it does
       not merge into such a read and returns the store's or atomic's result
       or a later one.
   * - Own store and a copy of its sector
     - A tracked copy is updated. An untracked or hinted copy is dropped. A
       store to an absent line or an invalid sector changes nothing in the L1.
   * - Two loads of one sector
     - A CTA- or GPU-scope load that does not hit merges into the newest live
       read of its sector when that read is installing, has no mark, has not
       had its response yet and answers fewer than ``MergedLoads`` (4) loads.
       Both loads then return the same data and status. Otherwise a new read
       is sent, and the older reads of the sector no longer install. The
       responses are given in a free order. System-scope loads never merge,
       and the read of a system-scope load also keeps the older reads of its
       sector from installing.
   * - Load that merges into a read whose response arrives in the same cycle
     - The load is answered once, with the data of that read.
   * - Two reads of one sector whose responses return out of order
     - Only the newest read can install. The data of an older read answers
       its own loads and never replaces the copy, even when the newer read
       has already installed it.
   * - Load and a miss of the same line just ahead of it
     - A load behind a miss that evicts its line finds the line absent, and a
       load behind a miss that allocates its line finds the frame allocated.
       Neither reads or installs into the wrong frame.
   * - Miss with every way of its set held by outstanding reads
     - The load is read from the slice and answered, and its data is not
       installed.
   * - Hint expiry at an epoch advance
     - As in Epochs and hints. A hinted sector installed in the cycle of an
       advance is compared with the new epoch. A sector read out in that
       cycle is either handed back with its own epoch or dropped, and the
       slice drops such a fill in either case.
   * - Victim fill racing a store to its sector
     - Order free, whether the store is this SM's or another SM's. The slice
       drops the fill when the store is performed first, and otherwise the
       store overwrites the kept fill.
   * - Victim fill held across epoch advances
     - The fill is sent with the epoch of its hinted read, however many
       advances it has waited. The slice drops it when the epoch has advanced
       twice or more.
   * - Victim fill and an invalidation or a load of its line
     - A fill already in the buffer is still sent, and the slice's checks
       decide. A sector dropped by an invalidation is never read out. A load
       of the line is read from the slice in a free order with the fill.
   * - Victim-fill buffer full
     - The sector is dropped without a request.
   * - Store and its error response
     - Loads in between may return the store's bytes. The error drops the
       copy.
   * - Read response with an error status
     - Every load of the read gets the error, and nothing is installed.
   * - Reset with requests outstanding
     - Everything outstanding is discarded, as in Clock and reset.
   * - Response port held not ready
     - Responses queue up. Once the L1's queues are full it accepts no
       further SM requests, and then no further slice responses.
       Invalidations, acknowledges and credits keep flowing.
   * - Slice port back-pressure
     - Requests wait in the port's request queue. When it is full, the next
       load, store or atomic of a line on that port waits in the L1, hit or
       not, and the SM requests behind it wait too. Fences and requests
       answered with ``StatusBadRequest`` need no slot of their own.
       Invalidations, acknowledges, credits and the other ports keep flowing.

Every accepted request is answered in bounded time, provided that the slices
answer every request and the SM accepts its responses. The specification gives
no figure for that bound, nor for the time from a read response to the install
of its sector.

Performance targets
-------------------

Each target applies to both builds and is counted in cycles of ``clk_i``. A
latency runs from the cycle of the handshake or arrival that starts it to the
first cycle in which its result is valid, so a result in the next cycle counts
as one.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Measurement
     - Target
     - Definition
   * - Load-hit throughput
     - >= 0.95
     - The SM presents a CTA-scope load of a random resident sector in every
       cycle, with ``sm_rsp_ready_i`` always high and no slice traffic.
       Responses per cycle in the steady state.
   * - Unloaded load-hit latency
     - <= 5
     - From the handshake of a CTA-scope load that hits to its response,
       with no other traffic.
   * - Read misses in flight
     - 64 large, 32 small
     - Every slice port answers each read 400 cycles after accepting it, with
       no back-pressure. The SM presents GPU-scope loads of distinct absent
       sectors in every cycle. The most reads outstanding at the slices at
       once.
   * - Invalidation acknowledge latency
     - <= 8
     - From the arrival of an invalidation (``inv_valid_i``) to its
       acknowledge (``ack_valid_o``), with no other invalidation buffered on
       any port, whatever the SM sends.
   * - Sustained invalidation sinking
     - 1 per cycle
     - One slice port sends an invalidation in every cycle in which it holds
       a credit, the SM is idle. Invalidations accepted per cycle in the
       steady state, with every credit returned within 8 cycles of its
       invalidation's arrival.
   * - Invalidations buffered on several ports
     - 4 + n + floor(n/8)
     - n invalidations are held in the buffers of several ports at once,
       while the SM presents loads that hit in every cycle. From the cycle
       after the last of them arrived to the acknowledge of the last one.
       In the same time at least floor(n/8) SM requests are accepted.
   * - GPU-scope acquire latency
     - <= 8
     - From the handshake of a GPU-scope acquire with no earlier request
       outstanding and no invalidation buffered on any port to its
       response, whatever the number of copies held. Buffered invalidations
       go ahead of the acquire, up to ``InvBurst`` of them.
