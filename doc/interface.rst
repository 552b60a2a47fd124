Boxwood-L2 interface specification
==================================

Boxwood-L2 is one slice of a GPU L2 cache and the point of coherence at GPU
scope for the addresses it serves. It holds 128-byte lines of four 32-byte
sectors and serves every SM of its build through four ports: a
request port, a response port, an invalidation port and an acknowledge port.
It reaches memory through one AXI4 master, which also carries AXI5 atomics,
and software configures it through an APB4 slave. The L1s above it are
write-through and hold clean sectors only.

Every resident line is either inclusive or exclusive. For an inclusive line the
slice records the SMs that may hold a copy (the sharers) and invalidates those
copies when another SM writes the line or when the line is evicted. For an
exclusive line a read moves a clean sector up to the L1, which may later hand
it back as a victim fill. The mode is chosen per 4 KiB region, by software or
adaptively from the sharing observed in the region.

A model of the L1, of memory and of the slice can be written from this
specification alone.

Builds
------

Both builds come from the configuration struct ``cfg_t`` in ``bxw_pkg``. The
large build uses ``CfgLarge``, and the small build, selected by the define
``BXW_SMALL``, uses ``CfgSmall``.

=========================================  ======================  ========  ========
Constant                                   Name                    Large     Small
=========================================  ======================  ========  ========
SMs (ports per per-SM channel)             ``Cfg.NumSm``           32        8
Capacity                                                           1 MiB     256 KiB
Ways                                       ``Cfg.Ways``            16        8
Sets                                       ``Cfg.Sets``            512       256
Misses in flight (MSHRs)                   ``Cfg.Mshrs``           128       64
Writes in flight (write tracker)           ``Cfg.Trackers``        128       64
Invalidation jobs                          ``Cfg.Jobs``            32        16
Jobs open to evictions                     ``Cfg.EvictJobs``       8         4
Held responses                             ``Cfg.HeldResps``       40        28
Held reads                                 ``Cfg.ReadHolds``       16        16
Issue credits                              ``Cfg.IssueCredits``    24        12
Link credits per SM after reset            ``Cfg.LinkCredits``     8         8
AXI data width in bits                     ``Cfg.AxiDataWidth``    256       128
AXI beats per line                                                 4         8
AXI beats per sector                                               1         2
Victim epoch length in cycles              ``Cfg.EpochCycles``     4,096     4,096
Region monitor entries (64 sets, 4 ways)   ``Cfg.MonitorEntries``  256       256
=========================================  ======================  ========  ========

Both builds share a 48-bit byte address, 8-bit request tags, 5-bit job
indices, 8-bit AXI IDs and a 12-bit APB address. Struct fields are sized for
the large build in both builds, so in the small build ``sm`` only takes values
below 8 and ``inv_o.job`` only values below 16.

Addresses and data
------------------

Byte address bits [4:0] select a byte in a sector, bits [6:5] select the sector
in its line, and bits [47:7] form the line address. Bits [47:12] form the
region address. Byte *i* of a sector is carried in bits ``[8*i +: 8]`` of every
256-bit data field, and ``mask[i]`` selects byte *i* of a store. Memory and
every data field are little-endian.

The set of a line is the XOR of its 41-bit line address cut into
log2(``Cfg.Sets``)-bit pieces, lowest bit first (line address bit *b* goes
into set bit *b* mod log2(``Cfg.Sets``)).

Clock and reset
---------------

The slice has one clock, ``clk_i``, for the core and for every port, and one
active-low asynchronous reset, ``rst_ni``. Every port is sampled on the rising
edge of ``clk_i``. The release of ``rst_ni`` is synchronized inside the slice,
so the slice leaves reset a few cycles after ``rst_ni`` rises.

While the slice is in reset, every valid and ready output is low
(``req_ready_o``, ``rsp_valid_o``, ``inv_valid_o``, ``axi_awvalid_o``,
``axi_wvalid_o``, ``axi_arvalid_o``, ``axi_rready_o``, ``axi_bready_o``,
``apb_pready_o``), ``irq_o`` is low, ``epoch_o`` is zero, and every input is
ignored. No port accepts a transfer while the logic behind it is in reset.

After reset the slice clears its tag and region monitor RAMs one set per cycle,
and every ``req_ready_o`` stays low until this is complete. ``req_ready_o``
rises at most ``Cfg.Sets`` + 16 cycles after ``rst_ni`` rises, and
``STATUS.INIT_DONE`` is set in the same cycle. A request presented in the first
cycle in which ``req_ready_o`` is high is accepted normally. The credit and
acknowledge inputs work as soon as the slice has left reset and the APB slave
from the next cycle, both before the RAMs are cleared.

There is one clock domain, so any reset resets the whole slice. Outstanding AXI
transactions, invalidations, credits and held responses are discarded, dirty
data is lost, and accepted requests still unanswered get no response. The
memory and every L1 must therefore be reset together with the slice. An R or B
beat for a transaction issued before the reset, or a credit or acknowledge for
an invalidation sent before it, is a protocol error.

Ports
-----

Per-SM ports are unpacked arrays of ``Cfg.NumSm`` elements, and element *s*
belongs to SM *s*. The four struct types are type parameters of ``bxw_top``
that default to the ``bxw_pkg`` types. Bit counts are given in parentheses.

=====================  ===  =====================================================
Port                   Dir  Function
=====================  ===  =====================================================
``clk_i``              in   Clock
``rst_ni``             in   Asynchronous reset, active low
``req_valid_i[s]``     in   Request valid
``req_ready_o[s]``     out  Request ready
``req_i[s]``           in   Request, ``req_t`` (406)
``rsp_valid_o[s]``     out  Response valid
``rsp_ready_i[s]``     in   Response ready
``rsp_o[s]``           out  Response, ``rsp_t`` (318)
``inv_valid_o[s]``     out  Invalidation valid (there is no ready)
``inv_o[s]``           out  Invalidation, ``inv_t`` (46)
``inv_credit_i[s]``    in   One link credit returned in each cycle it is high
``ack_valid_i[s]``     in   Acknowledge valid (there is no ready)
``ack_i[s]``           in   Acknowledge, ``ack_t`` (5)
``epoch_o``            out  Current victim epoch (48)
``axi_aw*``            out  Write address: ``awvalid``, ``awready`` (in), ``awid`` (8),
                            ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3),
                            ``awburst`` (2), ``awcache`` (4), ``awprot`` (3),
                            ``awatop`` (6)
``axi_w*``             out  Write data: ``wvalid``, ``wready`` (in), ``wdata``
                            (``Cfg.AxiDataWidth``), ``wstrb`` (``Cfg.AxiDataWidth``/8),
                            ``wlast``
``axi_b*``             in   Write response: ``bvalid``, ``bready`` (out), ``bid`` (8),
                            ``bresp`` (2)
``axi_ar*``            out  Read address: ``arvalid``, ``arready`` (in), ``arid`` (8),
                            ``araddr`` (48), ``arlen`` (8), ``arsize`` (3),
                            ``arburst`` (2), ``arcache`` (4), ``arprot`` (3)
``axi_r*``             in   Read data: ``rvalid``, ``rready`` (out), ``rid`` (8),
                            ``rdata`` (``Cfg.AxiDataWidth``), ``rresp`` (2), ``rlast``
``apb_*``              in   APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12),
                            ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3), and the
                            outputs ``prdata`` (32), ``pready``, ``pslverr``
``irq_o``              out  Error interrupt, active high, level
=====================  ===  =====================================================

Every AXI and APB port name carries its suffix ``_i`` or ``_o`` (for example
``axi_arvalid_o`` and ``axi_arready_i``).

Handshakes
~~~~~~~~~~

The request, response and AXI channels use valid and ready, and a transfer
takes place on a rising edge at which both are high. A sender that has raised
valid must hold it, with the payload stable, until the transfer. The slice
follows this rule on every channel it drives, and the L1s and the memory must
follow it on theirs.

``req_ready_o`` does not depend on ``req_valid_i`` in the same cycle, and
``rsp_valid_o`` does not depend on ``rsp_ready_i``. The L1 must not make
``rsp_ready_i`` depend on any output of the slice, to avoid a combinational
loop and a deadlock through another port.

The invalidation and acknowledge channels have no ready. A beat is transferred
in every cycle in which its valid is high, and each port carries at most one
beat per cycle.

Requests
--------

===============  ===========  ==============  ======================================
Field            Bits         Type            Meaning
===============  ===========  ==============  ======================================
``kind``         [405:404]    ``req_kind_e``  ``ReqRead`` (0), ``ReqWrite`` (1),
                                              ``ReqAtomic`` (2), ``ReqVictimFill`` (3)
``scope``        [403:402]    ``scope_e``     ``ScopeCta`` (0), ``ScopeGpu`` (1),
                                              ``ScopeSystem`` (2), ``ScopeRsvd`` (3)
``sm``           [401:397]    5 bits          Issuing SM, equal to the port index
``tag``          [396:389]    8 bits          Returned in the response
``addr``         [388:341]    48 bits         Byte address
``mask``         [340:309]    32 bits         Byte mask of a write
``data``         [308:53]     256 bits        Sector of a write or victim fill, or
                                              the operands of an atomic
``amo_op``       [52:49]      ``amo_op_e``    Atomic operation
``amo_size``     [48]         ``amo_size_e``  ``AmoSize32`` (0) or ``AmoSize64`` (1)
``epoch``        [47:0]       48 bits         Victim epoch of a victim fill
===============  ===========  ==============  ======================================

Fields that a kind does not use are ignored.

===============  ============================================================
Kind             Fields used
===============  ============================================================
Read             ``scope``, ``tag``, ``addr[47:5]``
Write            ``scope``, ``tag``, ``addr[47:5]``, ``mask``, ``data``
Atomic           ``scope``, ``tag``, ``addr``, ``amo_op``, ``amo_size``, the
                 operand in ``data[63:0]`` and the compare value of a CAS in
                 ``data[127:64]`` (``data[31:0]`` and ``data[95:64]`` for 32
                 bits)
Victim fill      ``scope`` (reserved value only), ``tag``, ``addr[47:5]``,
                 ``data``, ``epoch``
===============  ============================================================

A read, write or victim fill names a sector, and its ``addr[4:0]`` is ignored.
A write with a zero mask is legal and changes no byte. At GPU or CTA scope it
leaves its sector clean or dirty as it was. It is otherwise performed like any
other write, invalidations included. An atomic acts on the 4 or 8 bytes that
start at ``addr[4:0]``, and its address must be aligned to its size.

The ``sm`` field is checked against the port by an assertion, and the port
index is always used. The tag of a request must differ from the tags of every
other outstanding request (accepted and not yet answered) of its SM. The slice
does not check it.

Each SM port has a queue of two requests. The SMs are served round-robin, eight
SMs to a group and the groups in turn, and a request that has waited 65 cycles
at the head of its SM's queue goes ahead of every head that has waited less. A
request at the head of its SM's queue is therefore accepted into the slice
within 97 cycles in which the slice takes a new request, 65 cycles to the age
escape and then at most eight turns of its group, each within four such cycles
(73 cycles in the small build, which has one group). Seen at the ports, while
every SM presents reads that hit and every response port is ready, each SM has
a request accepted at least once in every 100 cycles. After a stall of the
request ports, for example while a response port is held not ready, the count
starts at the first acceptance on any port.

At most four requests of one SM are taken from its queue and not yet performed,
queued on a miss or given a held slot, so one SM alone has at most four
requests taken from its queue in any five cycles. A request that cannot be
performed yet waits inside the slice. Requests that wait have waiting places
of their own, four for each SM (128 in the large build, 32 in the small one).
A waiting request counts among the four of its SM, so every waiting request
finds a place and at most four requests of one SM wait. An SM with waiting
requests still has requests taken from its queue while fewer than four of its
requests are taken and not yet performed. Apart from misses that wait for an
eviction job, which keep later misses from taking the next free one, the
waiting requests of one SM never hold back the requests of another SM to
other lines. Requests wait when they are:

* reads of a line with invalidations outstanding while fewer than eight of the
  ``Cfg.ReadHolds`` read slots are free;
* misses whose victim needs an eviction job while none is free;
* stores and atomics whose invalidations cannot all be sent in the current
  window (see Budget), or that need an issue credit while none of the
  ``Cfg.IssueCredits`` credits is free;
* stores and atomics that miss on a resident line that another SM shares, or
  that meet a pending miss of their line on which a read of another SM is
  queued; the slice fetches the missing sector when no miss of the line is
  pending, and the store or atomic waits for the fill to end instead of being
  queued on the miss;
* the later requests of the same lines: from any SM behind a waiting read or
  miss, and from the same SM behind a waiting store or atomic.

A store or atomic needs an issue credit only when it is performed and held for
invalidations, that is when its line has sharers other than the writer or
invalidations outstanding. It takes the credit when it is performed and gives
it back when its held response is released. A store or atomic queued on a miss
needs no credit, because when it is performed no other SM shares its line. A
waiting store or atomic holds no credit, invalidation job, held response or
miss, and tries again when an SM that it waits for can take an invalidation
again, when a credit comes back while none was free, and when the fill that it
waits for ends.

While ``LOW_MARK`` is at least 1 and the set of every miss holds a line
without sharers or invalidations outstanding that is not waiting for a fill,
requests of other SMs to lines that a throttled SM does not track are
accepted and served as if no SM were throttled, whatever the number of
throttled SMs. With one SM's budget exhausted for a whole window while every
other SM streams hits and misses to other lines, the sector responses per
cycle of those SMs must stay at or above 0.90 of the same run without
throttling. The bound also holds when several SMs each sent several waiting
requests before their first one began to wait. A miss whose set holds no such
line may wait for the throttled SM's window, and the later requests of its
line wait behind it.

Scopes
~~~~~~

CTA scope is handled exactly as GPU scope, and GPU-scope requests are performed
in the slice. System scope differs as follows:

* A system-scope read is performed like a GPU-scope read, but it is always
  delivered untracked without a hint and never drops a sector.
* A system-scope store is also written through to memory.
* A system-scope atomic is performed by memory as an AXI5 atomic.
* A victim fill ignores its scope, apart from the reserved value below.

A request of any kind with ``ScopeRsvd`` gets a ``StatusBadRequest`` response
and is not performed.

Responses
---------

===============  ===========  ==============  ======================================
Field            Bits         Type            Meaning
===============  ===========  ==============  ======================================
``kind``         [317:316]    ``rsp_kind_e``  ``RspReadData`` (0), ``RspWriteAck`` (1),
                                              ``RspAtomic`` (2), ``RspVictimAck`` (3)
``status``       [315:314]    ``status_e``    ``StatusOk`` (0), ``StatusBusError`` (1),
                                              ``StatusBadRequest`` (2)
``tag``          [313:306]    8 bits          Tag of the request
``tracked``      [305]        1 bit           Read delivered tracked
``hint``         [304]        1 bit           Read may come back as a victim fill
``epoch``        [303:256]    48 bits         Victim epoch of a hinted read
``data``         [255:0]      256 bits        Sector of a read, old value of an
                                              atomic
===============  ===========  ==============  ======================================

Every accepted request gets exactly one response, on the response port of its
own SM. A read gets ``RspReadData``, a write ``RspWriteAck``, an atomic
``RspAtomic`` and a victim fill ``RspVictimAck``, also when the status is an
error. ``StatusRsvd`` is never sent. Responses may return in any order, and the
L1 matches them by tag.

===================  ========================================================
Response (ok)        Contents
===================  ========================================================
``RspReadData``      ``data`` is the sector. ``tracked`` and ``hint`` are never
                     both 1, and ``epoch`` is defined only when ``hint`` is 1.
``RspWriteAck``      The store has been performed.
``RspAtomic``        ``data[63:0]`` holds the value before the operation,
                     zero-extended for a 32-bit atomic.
``RspVictimAck``     The victim fill was kept or dropped. The response does not
                     say which.
===================  ========================================================

``tracked`` and ``hint`` are 0 in every response other than an ok
``RspReadData``. Every field not named for a response is undefined and must be
ignored.

Ordering
--------

Each accepted request is performed at one instant between its acceptance and
its response, except a request answered with ``StatusBadRequest`` and a request
whose fill failed, which are not performed. The requests performed on one
sector form a single order, and a read returns the sector as left by every
store and atomic performed before it.

Requests from one SM to one line are performed in the order in which they were
accepted on its port, whatever their kind and scope. A store followed by a read
of the same sector from one SM therefore returns the stored bytes, even when
the read is accepted before the store is acknowledged. Requests from different
SMs, and requests from one SM to different lines, are performed in a free
order. An L1 that needs order across lines, at a release for example, must wait
for the acknowledges of its earlier stores and atomics.

A store or atomic is acknowledged only after it has been performed and after
every invalidation that it caused has been acknowledged. The data of a read is
sent only after every invalidation outstanding for its line at the moment the
read was performed has been acknowledged. No SM can therefore observe a store
while another SM still holds a tracked copy from before it.

Reads, stores and atomics
-------------------------

A read returns the whole sector. A store writes the bytes selected by its mask
and leaves the rest of the sector unchanged. A GPU- or CTA-scope store or
atomic leaves the sector dirty in the slice. The slice is the only writer of
memory for the addresses it serves, and memory may be older than the slice
until the line is written back.

Atomic operations
~~~~~~~~~~~~~~~~~

An atomic reads the old value, writes the new value and returns the old value
as one indivisible step.

============  =====  ==========================================================
``amo_op``    Value  New value
============  =====  ==========================================================
``AmoAdd``    0      old + operand, modulo 2\ :sup:`32` or 2\ :sup:`64`
``AmoMin``    1      Signed minimum of old and operand
``AmoMax``    2      Signed maximum
``AmoMinU``   3      Unsigned minimum
``AmoMaxU``   4      Unsigned maximum
``AmoAnd``    5      old AND operand
``AmoOr``     6      old OR operand
``AmoXor``    7      old XOR operand
``AmoExch``   8      operand
``AmoCas``    9      operand when old equals the compare value, otherwise
                     nothing is written
``AmoFadd``   10     IEEE 754 binary32 sum of old and operand (32 bits only)
============  =====  ==========================================================

``AmoFadd`` rounds to nearest even and keeps subnormal inputs and results (no
flush to zero). Every NaN result, the sum of two infinities of opposite sign
included, is the canonical quiet NaN ``0x7FC00000``. No exception flags are
kept.

An atomic with a misaligned address, an ``amo_op`` above 10, ``AmoFadd`` with
``AmoSize64``, or a system-scope ``AmoFadd`` gets ``StatusBadRequest`` and
changes nothing.

System-scope stores
~~~~~~~~~~~~~~~~~~~

A system-scope store is performed in the slice exactly like a GPU-scope store,
invalidations included, and then written through to memory. When the sector
was dirty before the store, the whole merged sector is written with every
strobe set. Otherwise only the masked bytes are written (a zero mask gives a
write with every strobe clear). The sector is left valid and clean. The store
is acknowledged after the B response and after its invalidations. A
system-scope store that misses fetches the line first, like any other store.

System-scope atomics
~~~~~~~~~~~~~~~~~~~~

A system-scope atomic is performed by memory. The slice first removes the
line: its dirty sectors are written back, every sharer (the requester
included) is invalidated, and the line is dropped. It then sends the atomic on
AXI and answers with the old value from the R channel once both R and B have
arrived. The atomic does not allocate the line, and requests to the line that
arrive in the meantime wait until it has completed.

Tracking and back-invalidation
------------------------------

Tracked delivery
~~~~~~~~~~~~~~~~

A GPU- or CTA-scope read of an inclusive line is delivered tracked, and its SM
is added to the sharers of the line. A read performed while the line has
invalidations outstanding is the exception and is delivered untracked. A read
of an exclusive line is delivered untracked with a hint (see Exclusive reads).

A tracked copy survives GPU-scope acquires, because the slice invalidates it
before any other SM can observe a newer value. An untracked copy is dropped by
its L1 at the next GPU-scope acquire.

An SM that was delivered a tracked copy stays a sharer of the line until it has
acknowledged an invalidation of that line. The sharers may include SMs that no
longer hold a copy.

Invalidations
~~~~~~~~~~~~~

A store or atomic performed on a line with sharers other than the writer sends
an invalidation to each of them and removes them from the sharers. The writer
remains a sharer only if it already was one. The store is acknowledged, or the
atomic result returned, after every invalidated SM has acknowledged. Only the
invalidations of other SMs' copies are needed for this. Whether the
acknowledge also waits for an invalidation of the writer's own copy (sent by an
eviction of the line, for example) is not specified.

Evicting a line with sharers sends an invalidation to each sharer. The frame
that held the line is not filled with another line until all of them have been
acknowledged.

The invalidations caused by one store, atomic or eviction form a job, whose
index is carried in ``inv_o.job`` and returned in the acknowledge. A job sends
at most one invalidation to each SM. A store or atomic to a line that already
has a job joins it, sends invalidations only to SMs that the job does not cover
yet, and is acknowledged when the whole job has completed. A line has
invalidations outstanding from the creation of its first job until every job
of that line has received its last acknowledge. The completion of one job does
not end this state while another job of the same line is live.

While a line has invalidations outstanding:

* a read of the line is delivered untracked, and its data is sent only after
  every job of the line has completed;
* a miss on the line is not sent to memory until every job of the line has
  completed;
* a victim fill of the line is dropped.

===============  ===========  =================================================
Field            Bits         Meaning
===============  ===========  =================================================
``inv_t.line``   [45:5]       Line address (byte address bits [47:7])
``inv_t.job``    [4:0]        Job index, below ``Cfg.Jobs``
``ack_t.job``    [4:0]        Job index of the invalidation acknowledged
===============  ===========  =================================================

Link credits
~~~~~~~~~~~~

The slice holds ``Cfg.LinkCredits`` credits per SM after reset. It spends one
for each invalidation sent and gets one back in each cycle in which
``inv_credit_i`` is high, so an L1 never holds more than ``Cfg.LinkCredits``
invalidations in its buffer. The L1 returns the credit of an invalidation when
its buffer slot frees, at the earliest in the cycle after the invalidation
arrived, and never returns more credits than it has received invalidations.
Acknowledges may come in any order, and the credit of an invalidation may come
before or after its acknowledge.

Budget
~~~~~~

Each SM also has a token bucket. Time is divided into windows, and at the start
of each window every bucket is refilled to ``BUDGET`` and the window length is
loaded from ``WINDOW``. A write to either register therefore takes effect at
the next window boundary, or at the one after it when the write completes in
one of the last two cycles of a window. An invalidation is sent only with a token, so no SM
receives more than ``BUDGET`` invalidations in one window. The reset values
(``BUDGET`` equal to ``WINDOW``) never throttle.

The first window and the first victim epoch start in the same cycle, which is
``Cfg.EpochCycles`` cycles before the first advance of ``epoch_o``. While
``WINDOW`` keeps its value, the window boundaries fall at multiples of
``WINDOW`` cycles from that cycle.

A store or atomic is held on a job only when every SM that it has to
invalidate can take the invalidation in the current window: the SM's tokens
left and its link credits must each exceed the invalidations that stores and
atomics already admitted still have to send to it. Otherwise the SM is
throttled for it, and the store or atomic waits as described under Requests.
While stores or atomics wait for an SM, later ones that need the same SM wait
behind them, so the waiting ones are admitted first, oldest first.
A system-scope atomic that removes a line with sharers, and an eviction that
adds sharers to the job of a store, are admitted in the same way.

Invalidations of admitted stores and atomics go first, so each has its token
in the window in which it was admitted, unless ``BUDGET`` is lowered at the
window boundary. Evictions use only the tokens and link credits that admitted
invalidations do not need. While an eviction's invalidation waits for an SM,
it keeps one token and one link credit of that SM for itself, and stores and
atomics are admitted for the SM only while more are left. When a store or
atomic was refused for an SM in a window in which none was admitted for it,
the evictions leave one token of the next window to stores and atomics, so
with ``BUDGET`` equal to 1 the two take turns. The invalidations of one class
(admitted, or of evictions) waiting for one SM are chosen round-robin over the
job indices, so a job waits for at most ``Cfg.Jobs`` - 1 invalidations of
other jobs of its class to that SM.

Invalidations never wait for the request or response channels. An invalidation
held back by credits or tokens delays only the acknowledges, reads and misses
of its own line, the reuse of its frame, and the stores and atomics that would
send an invalidation to the same SM, which wait as described under Requests.

Adaptive inclusion
------------------

Line and region mode
~~~~~~~~~~~~~~~~~~~~

A line takes the mode of its region when it is allocated, and again at each
request to it while it has no sharers and no invalidations outstanding. A line
with sharers keeps its mode until it is written or evicted, so lines that are
already tracked stay tracked after their region changes mode.

The mode of a region is chosen in this order:

1. The enabled forced window with the lowest index that contains the address
   gives its mode.
2. ``POLICY`` set to forced inclusive or forced exclusive gives that mode.
3. With ``POLICY`` set to adaptive, the region monitor gives the mode.

Region monitor
~~~~~~~~~~~~~~

The monitor holds 256 regions in 64 sets of 4 ways. Every read, write and
atomic updates it, whatever the policy, so a switch to adaptive uses the
history already gathered. Victim fills do not update it. Each entry holds a
bitmap of the SMs that accessed the region in the current monitor epoch, a
two-bit saturating count of low-sharing epochs, and the mode. The monitor
epoch is ``EPOCH_LENGTH`` cycles long and independent of the victim epoch. The
first monitor epoch starts when the slice leaves reset, and each monitor epoch
lasts the value that ``EPOCH_LENGTH`` holds in its first cycle. Monitor epochs
are numbered modulo 2\ :sup:`32`, so an entry left untouched for 2\ :sup:`32`
epochs or a little longer can be evaluated wrongly. This affects the mode
only.

An entry is evaluated when it is next touched after its monitor epoch has
ended. The degree of the finished epoch is the number of bits set in the
bitmap, and every monitor epoch skipped without an access counts as degree
zero. Each epoch is applied in turn:

* a degree at or above ``THRESHOLD`` makes the region inclusive and clears the
  count;
* otherwise a degree of at most one increments the count, and the region
  becomes exclusive when the count reaches two;
* any other degree clears the count.

The bitmap is then cleared, and the access sets its own bit and takes the mode
that the evaluation gives. A region not found in the monitor starts inclusive
and replaces an entry of its set, chosen in a way that is not specified.

Exclusive reads
~~~~~~~~~~~~~~~

A GPU- or CTA-scope read of an exclusive line is delivered untracked with
``hint`` set and with ``epoch`` equal to the value of ``epoch_o`` when the read
was performed. When the read hits a clean sector, the slice drops the sector. A
dirty sector, and a sector read as part of a miss, stays in the slice.

Victim epoch
~~~~~~~~~~~~

``epoch_o`` is a 48-bit counter. It is zero in reset and for the first
``Cfg.EpochCycles`` cycles after the slice leaves reset, and it increments by
one every ``Cfg.EpochCycles`` cycles after that. Hints and victim fills carry
and compare all 48 bits, so the epoch does not wrap in practice.

Victim fills
~~~~~~~~~~~~

An L1 may hand back a hinted sector that it drops as a victim fill, carrying
the sector and the epoch from the read response. The slice drops a victim fill
in each of these cases:

* ``epoch_o`` is two or more ahead of the fill's epoch, or behind it;
* a store or atomic of any scope was performed on its line in the fill's epoch
  or later;
* a miss, write-back or write-through of its line is in flight in the slice;
* its sector is valid in the slice;
* its line has invalidations outstanding.

The check for stores and atomics works on a hash of the line address, so a
victim fill may be dropped when none of the cases holds, but it is never kept
when one does. Otherwise the sector is written, valid and clean, into the
resident line, or into a free frame or a clean frame without sharers when the
line is absent. A line allocated by a victim fill takes the mode of its
region. The fill is dropped when no such frame exists. A victim fill
never causes a write-back or an invalidation and never changes the sharers,
and it is acknowledged with ``StatusOk`` whether it was kept or dropped.

L1 obligations
--------------

The slice relies on every L1 to follow these rules:

1. Sink every invalidation in the cycle it arrives, drop every sector of the
   line, acknowledge with the job index after dropping, and return the credit
   when the buffer slot frees. Acknowledges and credits never wait for the
   request or response channels.
2. Acknowledge an invalidation of a line that it does not hold.
3. When an invalidation meets an outstanding read to the same line, use the
   data of that read once and do not install it.
4. When its own store or atomic meets an outstanding read to the same line,
   or an acquire meets any outstanding read, use the data of that read once
   and do not install it.
5. At a GPU-scope acquire, drop every untracked sector and keep the tracked
   ones.
6. On a store, update its own copy of the sector. On an atomic, drop its own
   copy of the sector before sending the atomic.
7. At every advance of ``epoch_o``, clear the hint of every sector whose hint
   epoch is two or more below ``epoch_o``, and install a hinted response that
   arrives with an epoch two or more below ``epoch_o`` without its hint. Send a victim fill only for a
   hinted sector, and never for a sector dropped by an invalidation.
8. Keep tags unique among its outstanding requests, drive ``sm`` with its port
   index, and never make ``rsp_ready_i`` depend on a slice output.

AXI master
----------

Reads
~~~~~

Every read is a full-line burst for one miss.

============  =================================================================
Signal        Value
============  =================================================================
``ARID``      MSHR index, below ``Cfg.Mshrs``
``ARADDR``    Line address with bits [6:0] zero
``ARLEN``     Beats per line minus one (3 large, 7 small)
``ARSIZE``    Bus width (5 large, 4 small)
``ARBURST``   INCR
``ARCACHE``   ``4'b0011``
``ARPROT``    ``3'b000``
============  =================================================================

At most one read per ID is in flight. Beats of different IDs may interleave.
``RREADY`` may be low, and the memory must then hold the beat. An ``RRESP`` of
SLVERR or DECERR on any beat marks the whole fill as failed, and EXOKAY is
treated as OKAY.

Writes
~~~~~~

============  ==================================  =============================
Signal        Write-back                          Write-through
============  ==================================  =============================
``AWID``      Tracker index, below                Tracker index
              ``Cfg.Trackers``
``AWADDR``    Line address, bits [6:0] zero       Sector address, bits [4:0]
                                                  zero
``AWLEN``     Beats per line minus one            Beats per sector minus one
                                                  (0 large, 1 small)
``AWSIZE``    Bus width                           Bus width
``AWBURST``   INCR                                INCR
``AWCACHE``   ``4'b0011``                         ``4'b0011``
``AWPROT``    ``3'b000``                          ``3'b000``
``AWATOP``    0                                   0
``WSTRB``     Set on dirty sectors, clear on      See System-scope stores
              clean sectors
============  ==================================  =============================

A write-back writes a dirty line in one burst when the line is evicted or when
a system-scope atomic removes it. ``BREADY`` is high whenever the slice is out
of reset.

AXI5 atomics
~~~~~~~~~~~~

A system-scope atomic is one single-beat write transaction with ``AWATOP`` set.
The memory returns the old value on R with ``RID`` equal to ``AWID`` and
completes the transaction on B with ``BID`` equal to ``AWID``.

============  ===================================  ============
``amo_op``    Transaction                          ``AWATOP``
============  ===================================  ============
``AmoAdd``    AtomicLoad ADD                       ``6'b100000``
``AmoAnd``    AtomicLoad CLR of the inverted       ``6'b100001``
              operand
``AmoXor``    AtomicLoad EOR                       ``6'b100010``
``AmoOr``     AtomicLoad SET                       ``6'b100011``
``AmoMax``    AtomicLoad SMAX                      ``6'b100100``
``AmoMin``    AtomicLoad SMIN                      ``6'b100101``
``AmoMaxU``   AtomicLoad UMAX                      ``6'b100110``
``AmoMinU``   AtomicLoad UMIN                      ``6'b100111``
``AmoExch``   AtomicSwap                           ``6'b110000``
``AmoCas``    AtomicCompare                        ``6'b110001``
============  ===================================  ============

Every atomic is little-endian. ``AWID`` is 128 plus the MSHR index, so an
atomic never shares an ID with a read or a plain write. ``AWADDR`` is the
address of the request, ``AWLEN`` is 0, ``AWCACHE`` is ``4'b0011`` and
``AWPROT`` is ``3'b000``.

For AtomicLoad and AtomicSwap, ``AWSIZE`` is the operand size (2 or 3),
``AWBURST`` is INCR, and the operand sits in the byte lanes of the address with
only those strobes set. For AtomicCompare, ``AWSIZE`` is twice the operand size
(3 or 4). The compare value sits in the lanes of the address and the swap value
in the other half of the double-size container, and ``AWBURST`` is INCR when
the address is aligned to the double size and WRAP otherwise. The memory
returns the old value in one R beat, in the lanes of the address.

Order on AXI
~~~~~~~~~~~~

At most one transaction per line is outstanding at any time. A transaction is
outstanding from its address handshake until its last R beat or its B response
(both, for an atomic). Writes of one line are therefore issued one at a time,
in the order in which they were created, and no read or atomic of a line is
issued while a write of it is outstanding. Transactions to different lines
are independent, and the memory may complete them in any order.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - SLVERR or DECERR on a fill
     - Every request waiting for the fill gets ``StatusBusError`` and none is
       performed. A line allocated for the miss is dropped. A line that was
       already resident keeps its other sectors, dirty data and sharers.
       ``FILL_ERROR`` is set.
   * - SLVERR or DECERR on a write-back
     - The data of the line is lost. ``WB_ERROR`` is set, its count is
       incremented and the line address is recorded. No request gets an
       error.
   * - SLVERR or DECERR on a write-through
     - The store gets ``StatusBusError``. It stays performed in the slice and
       the sector stays clean, so memory may keep the old bytes once the line
       is evicted. No ``ERR_STATUS`` bit is set and ``ERR_ADDR`` is not
       loaded.
   * - SLVERR or DECERR on the R beat or the B response of an atomic
     - The atomic gets ``StatusBusError`` and undefined data. No
       ``ERR_STATUS`` bit is set and ``ERR_ADDR`` is not loaded.
   * - Reserved scope, or an atomic listed under Atomic operations as a bad
       request
     - ``StatusBadRequest``. Nothing is performed and no state changes.
   * - ``sm`` different from the port index
     - Assertion failure in simulation. The port index is used.

A failed read is never tracked or hinted and does not add its SM to the
sharers.

A system-scope store that misses waits for the fill that its miss starts, or
for a fill of its line that it finds in progress. It gets ``StatusBusError``
from a failed fill only when it waits for that fill at the time the fill
fails. Once a fill that it waited for has completed without error, a later
fill of the line sets its status only when the store misses again or finds
that fill in progress. Otherwise it is performed and written through like any
other.

Registers
---------

The APB4 slave has no wait states. ``PREADY`` rises in the cycle after the
slice leaves reset and is then high while the slice is out of reset. Registers
are 32 bits wide and word aligned. ``PADDR[1:0]``, ``PSTRB`` and ``PPROT`` are
ignored, so every write writes the whole word. An access to an offset that is
not listed completes with ``PSLVERR``, reads 0 and changes nothing. Writes to
read-only registers are ignored without an error, and unused bits read as 0.
A read returns the register as it was at the end of the setup phase, or at the
end of the wait state when the access phase begins in the first cycle after
reset.

=========  ====================  ======  =======  ==================================
Offset     Name                  Access  Reset    Fields
=========  ====================  ======  =======  ==================================
0x000      ID                    RO      (1)      [31:0] ``0x42584C32``
0x004      BUILD                 RO      (1)      [7:0] SMs, [15:8] ways, [19:16]
                                                  log2 of MSHRs, [23:20] log2 of AXI
                                                  bytes per beat (``0x00571020``
                                                  large, ``0x00460808`` small)
0x008      CTRL                  WO      0        [0] COUNTER_CLEAR: 1 clears every
                                                  counter and snapshot (reads as 0)
0x00C      STATUS                RO      0        [0] INIT_DONE
0x010      ERR_STATUS            W1C     0        [0] WB_ERROR, [1] FILL_ERROR,
                                                  [31:16] WB_ERROR_COUNT (saturates,
                                                  cleared when bit 0 is cleared)
0x014      IRQ_ENABLE            RW      0        [0] WB_ERROR, [1] FILL_ERROR
0x018      ERR_ADDR_LO           RO      0        [31:0] byte address bits [31:0]
0x01C      ERR_ADDR_HI           RO      0        [15:0] byte address bits [47:32]
0x020      POLICY                RW      1        [1:0] 0 adaptive, 1 forced
                                                  inclusive, 2 forced exclusive (a
                                                  write of 3 is ignored)
0x024      THRESHOLD             RW      2        [5:0] sharing degree
0x028      EPOCH_LENGTH          RW      65536    [31:0] monitor epoch in cycles
0x02C      BUDGET                RW      256      [15:0] invalidations per SM per
                                                  window
0x030      WINDOW                RW      256      [15:0] window length in cycles
0x034      LOW_MARK              RW      4        [15:0] token count
0x040+16w  FORCED_BASE_LO(w)     RW      0        [31:12] base bits [31:12]
0x044+16w  FORCED_BASE_HI(w)     RW      0        [15:0] base bits [47:32]
0x048+16w  FORCED_SIZE_LOG2(w)   RW      12       [5:0] log2 of the size in bytes
0x04C+16w  FORCED_CTRL(w)        RW      0        [0] ENABLE, [1] MODE (0 inclusive,
                                                  1 exclusive)
0x100+8i   COUNTER_LO(i)         RO      0        [31:0] counter bits [31:0]
0x104+8i   COUNTER_HI(i)         RO      0        [31:0] snapshot of counter bits
                                                  [63:32]
=========  ====================  ======  =======  ==================================

(1) Constant, given in the Fields column.

The forced windows are *w* = 0 to 3 and the counters *i* = 0 to 5, so the
unmapped offsets are 0x038, 0x03C, 0x080 to 0x0FC and 0x130 upwards.

``EPOCH_LENGTH``, ``BUDGET`` and ``WINDOW`` act as 1 when written with 0 and
read back 0.
``FORCED_SIZE_LOG2`` acts as 12 below 12 and as 48 above 48. A window of size
2\ :sup:`n` contains an address when bits [47:*n*] of the address equal bits
[47:*n*] of the base, so base bits below *n* are ignored. An SM counts as low
on budget while its tokens are below ``LOW_MARK``, and victim selection then
prefers lines without sharers. It does the same while the slice has no room
for another eviction job, and a miss whose chosen victim needed an eviction
job when none was free chooses again with that preference. While any SM is low on budget, a miss that replaces
a line never chooses one with sharers or with invalidations outstanding when
its set holds a line without either that is not waiting for a fill.
``LOW_MARK`` affects performance only.

``ERR_ADDR`` holds the byte address of the line of the first error, with bits
[6:0] zero. It is loaded by an error that occurs while ``ERR_STATUS[1:0]`` is
zero. It holds until both bits have been cleared, and then keeps its value
until the next error loads it. A write-back error occurs two cycles after its
B response, and a fill error after the last R beat of the failed fill and
before the first ``StatusBusError`` response that it causes. An error in the
cycle of the write that clears the last set bit counts as occurring while both
bits are zero, so it loads ``ERR_ADDR``. ``irq_o`` is high while
an ``ERR_STATUS`` bit and its ``IRQ_ENABLE`` bit are both set. It is
registered, so it follows a change of either register one cycle later.

Counters
~~~~~~~~

Each counter is 64 bits wide, counts up from zero after reset or a clear, and
wraps. A read of ``COUNTER_LO(i)`` returns bits [31:0] and copies bits [63:32]
into the snapshot of counter *i*, which ``COUNTER_HI(i)`` returns.

===  =====================  ====================================================
i    Counter                Counts one for each
===  =====================  ====================================================
0    Hits                   Read, write or GPU- or CTA-scope atomic performed
                            without a miss
1    Misses                 Read, write or GPU- or CTA-scope atomic that found
                            its sector invalid or its line being filled and
                            waited for a fill (primary and secondary misses)
2    Back-invalidations     Invalidation sent on any ``inv_o`` port
3    Victim fills kept      Victim fill written into the slice
4    Victim fills dropped   Victim fill acknowledged without being written
5    Write-backs            Write-back burst issued (write-throughs and atomics
                            are not counted)
===  =====================  ====================================================

A request that is replayed inside the slice is counted once. A miss whose fill
fails is still counted. Requests answered with ``StatusBadRequest``,
system-scope atomics and victim fills count as neither hits nor misses.

Writes during traffic
~~~~~~~~~~~~~~~~~~~~~

``POLICY``, ``THRESHOLD`` and the forced windows apply to every line whose mode
is decided after the write. ``EPOCH_LENGTH`` takes effect at the next monitor
epoch boundary, and ``BUDGET`` and ``WINDOW`` at the next window boundary.
``LOW_MARK`` and ``IRQ_ENABLE`` take effect at once.

Requests that meet
------------------

Where requests meet on one address or resource, the outcome follows from the
rules above or the order is free. The table lists the cases that the models and
tests must expect.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Two SMs store to one sector
     - Free order. Each byte ends with the value of the last performed store
       that selects it. After its own acknowledge, each SM reads its own value
       or a later one.
   * - Store and read of one sector from different SMs
     - Free order. The read returns the sector from before or after the
       store. A read performed after the store gets its data only after the
       invalidations of the store have completed.
   * - Store or atomic followed by a read of its line from the same SM
     - Performed in acceptance order, so the read sees the write.
   * - Atomics from many SMs to one address
     - Performed one at a time, in a free order across SMs and in acceptance
       order within an SM. Each old value is the value left by the store or
       atomic performed just before it.
   * - Store racing a victim fill of its sector
     - When the store is performed first, in the epoch of the fill or later,
       the fill is dropped, so the stored value is never overwritten. A fill
       performed before the store may be kept and is then overwritten by the
       store.
   * - Read during the eviction of its line
     - The read misses. Its fill is issued after the B response of the
       write-back and after every invalidation of the evicted line, so it
       returns the written-back data.
   * - Invalidation crossing a read response of the same line
     - The read may have been delivered tracked before the invalidation was
       sent. The L1 applies rule 3.
   * - Acquire, store or atomic crossing an own read of the same line
     - The L1 applies rule 4.
   * - Region changing mode while invalidations of its lines are in flight
     - Those lines keep their mode until their jobs have completed and they
       have no sharers.
   * - Credits or budget of an SM exhausted
     - Invalidations to that SM wait, and with them the acknowledges, atomic
       results and reads of the lines concerned. A miss that needs the frame
       of a line with sharers waits for its invalidations. Stores and atomics
       that would send that SM an invalidation wait in the waiting places of
       their own SMs, holding no issue credit, job or held response, and
       their SMs' requests to other lines go on. Stores and atomics that need
       no invalidation of that SM, and the other requests of other SMs, go
       on.
   * - Response port held not ready
     - Responses to that SM queue up. When its queue is full the slice may
       stop accepting requests on every port. Invalidations, credits and
       acknowledges keep flowing.
   * - Full request queue
     - ``req_ready_o`` of that SM is low. No request is ever dropped.
   * - AXI back-pressure on AR, AW or W
     - Misses and write-backs wait. Hits continue until the waiting misses
       fill the slice.

Every accepted request is answered in bounded time, provided that the memory
completes every transaction and every L1 accepts its responses, returns its
credits and acknowledges its invalidations.

Performance targets
-------------------

Each target applies to both builds and is counted in cycles of ``clk_i``.

========================  =======  ============================================
Measurement               Target   Definition
========================  =======  ============================================
Read-hit throughput       >= 0.9   Every SM reads random resident sectors with
                                   its response port always ready. Sector
                                   responses per cycle over all SMs in the
                                   steady state.
Streaming misses          >= 0.85  Memory with a fixed latency of 400 cycles
                                   and no back-pressure, every request a
                                   primary miss to a new line. R beats accepted
                                   per cycle over the measurement window. The
                                   figure for a stream that reads all four
                                   sectors of each line is reported beside it
                                   without a target.
Same-address atomics      >= 0.95  Stream of 32-bit GPU-scope ``AmoAdd`` to one
                                   resident address from every SM. Atomic
                                   responses per cycle.
Unloaded hit latency      <= 10    Cycles from the edge of the request
                                   handshake to the first edge at which the
                                   response is valid, with no other traffic.
========================  =======  ============================================
