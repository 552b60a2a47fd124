Boxwood SM L1 design
====================

The SM L1 is built from seven units around a four-stage pipeline (P0 to P3)
that takes one operation per cycle and never stalls. Shared types and the
configuration struct ``l1_cfg_t`` are in ``rtl/l1/bxw_l1_pkg.sv``. The
behaviour at the ports is specified in the SM L1 interface specification
(``doc/l1_interface.rst``).

Units
-----

=================  ==========================================================
Unit               Contents
=================  ==========================================================
``bxw_l1_intake``  SM request port, request checks, fence sequencing,
                   admission by reservation
``bxw_l1_pipe``    P0 to P3, tag RAM (1R1W) with forwarding, hit and miss
                   decision, frame allocation with tree-PLRU, commands to the
                   other units
``bxw_l1_state``   Sector state in flops, acquire clear, hint expiry,
                   invalidation drop, install
``bxw_l1_miss``    Miss entries, merged loads, no-install marks, fill buffer,
                   answers to merged loads
``bxw_l1_data``    Four sector-interleaved single-port banks, store
                   read-modify-write, fill writes, victim read-out and the
                   victim-fill buffer
``bxw_l1_port``    One per slice port: request queue and request register,
                   response skid buffer, invalidation buffer, acknowledges,
                   credits, epoch
``bxw_l1_resp``    SM response arbitration, P3 response queue, output
                   buffer, store and atomic table, outstanding count for
                   fences
=================  ==========================================================

Pipeline
--------

=====  ======================================================================
Stage  Work
=====  ======================================================================
P0     Source select (buffered invalidations round-robin over slice ports,
       then the SM operation, with one SM operation after every
       ``InvBurst`` invalidations in a row). Tag RAM read.
P1     Tag compare with the tag writes of P2 and P3 forwarded. Sector state
       read (flops, current). Miss entry lookup. Decision. Sector drops,
       acquire clear and frame allocation sent to ``bxw_l1_state``. Marks
       sent to ``bxw_l1_miss``. Unused reservations returned to intake.
       Victim way chosen and kept out of the choice of the operation behind.
       PLRU bits written, in flops, so the operation behind reads them
       without forwarding.
P2     Bank read (hit, store read) or victim read-out with the full epoch
       rebuilt. A hinted sector whose epoch bits match neither the current
       epoch nor the one before, because the epoch advanced after P1, is left
       out of the read-out. Miss entry allocation or merge. Slice request
       pushed to its port. Tag RAM write. Store table entry written.
P3     Store merge and bank write. Response into the P3 queue.
       Invalidation acknowledged.
=====  ======================================================================

Reservations
~~~~~~~~~~~~

Intake presents an SM operation only when a miss entry, a store entry, a
slot in the request queue of the operation's slice port and a slot of the P3
response queue are free, and takes one of each when the pipeline takes the
operation. At P1 the pipeline hands back what the operation will not use
(``l1_return_t``). The units report freed entries and slots with one pulse
each. Counts therefore never go negative, and pushes never meet a full queue.

Holds at intake
~~~~~~~~~~~~~~~

An SM operation directly behind a store is held one cycle when it is a load
or a store, because the store writes a bank at P3 in the cycle in which the
operation behind reads one (a hit read, a store read or a victim read-out of
up to four banks) at P2. A fill that has waited ``FillWaitLimit`` cycles for
its bank raises ``fill_starved`` until its write is granted or the fill is
skipped because a mark reached its entry, and intake holds
SM operations, from the cycle after, for as long as it is raised. A one-cycle
hold was not enough, because it could fall on a cycle that intake already held
behind a store, and a stream of stores to the fill's bank then kept the fill
waiting for the whole stream. A fence blocks later operations until it
reaches P3. Invalidations are never held.

Miss entries and marks
~~~~~~~~~~~~~~~~~~~~~~

A miss entry is live from its allocation at P2 until its fill has been
installed or skipped and each of its loads has been answered. It installs only
when it was allocated with ``install`` set (a CTA- or GPU-scope load that
kept or took a frame), is unmarked when its bank write is granted, and no mark
for it arrives in that cycle. An entry is marked by:

* an invalidation of its line (P1),
* a store or atomic of its line (P1),
* an acquire of GPU or system scope (P1, every live entry),
* the allocation of a newer entry for the same sector, so that fills that
  return out of order never install older data over newer.

Marks presented in a cycle apply to the entry allocated at P2 in the same
cycle. A load merges only into a live, unmarked, installing entry of its
sector whose read response has not been taken at its slice port and that has a
free load slot. The port reports each read response in the cycle of its
handshake (``read_seen_o``), so a load that reaches P1 after that cycle sends
a read of its own even while the response waits in the port's skid buffer for
room in the fill buffer. The lookup that the pipeline reads at P1 already
counts the allocation and merge that P2 presents in the same cycle. A frame is
locked while it has a live unmarked installing entry, and the lookup reports
the locked ways of the set.

A fill requests its bank write only for an entry that is unmarked and
installing. The fill of any other entry answers its loads from the fill buffer
and never writes the bank, because by then the sector can hold a newer copy (a
store's merge or the fill of a newer entry). A mark that arrives in the cycle
of the bank write cancels the write and the state install together, and the
fill is skipped.

The first answer of an entry comes at the earliest in the cycle after its fill
entered the fill buffer, and it does not wait for the install or skip. A
merge that lands at P2 in the cycle of an answer is counted by that answer, so
the last answer is never decided without it. The entry frees one cycle after
both its install or skip and its last answer. Because no lookup finds an entry
after the cycle in which its response was taken at the port, the last merge
lands at the latest in the cycle after that handshake, which is no later than
the cycle in which the fill enters the fill buffer. An acquire can meet an
entry whose loads have all been answered and whose fill has not been
installed, and its mark keeps that fill from installing.

Registered outputs
~~~~~~~~~~~~~~~~~~

Every output of ``bxw_l1_top`` is driven from a flop. No input reaches an
output through logic, and a path from a register to an output has only the
clock-to-output delay of its flop to fit into the output budget of the SDC.

Each slice port sends its requests from a request register. The register is
loaded whenever it is empty or the slice takes its request, with a victim fill
or a pipeline request, and the two take turns when both wait. A pipeline
request that finds the request queue empty and the register free is written
into the register in the cycle of its push, so it is offered in the next
cycle, as it would be from the head of the queue. Otherwise it waits in the
queue. A slot is held from the reservation at intake until the slice takes
the request from the register, so the queue and the register together never
hold more than ``PortQueueDepth`` pipeline requests. A victim fill is taken
from its buffer entry when the register is loaded with it, at the earliest
in the cycle after its read-out.

The ``sm`` field of a slice request is taken from ``sm_id_i`` when the
request enters the queue or the register. ``sm_id_i`` is a strap that must
be stable once reset is released, so every request carries its present value,
the first one after a reset included. The top checks both with assertions.

The SM response leaves from the head of a two-entry output buffer in
``bxw_l1_resp``. The head and the spare are registers of their own. A
response is written into the head when the head is empty or taken in that
cycle and into the spare otherwise, and the spare moves to the head when the
head is taken. The buffer accepts a response whenever the spare is free.

Unit ports
----------

Every unit has ``clk_i`` and ``rst_ni`` and the parameter ``l1_cfg_t Cfg``.
Units that carry a struct of the SM or slice channels also take it as a type
parameter, with the package type as default, and the top passes its own.
Arrays indexed by slice port have ``Cfg.SlicePorts`` elements. Set and way
fields are sized for the large build and only their low bits are used in the
small one. Each list below is the unit's port list after the clock and reset.

``bxw_l1_intake``
~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   input  logic sm_req_valid_i, output logic sm_req_ready_o, input l1_req_t sm_req_i,
   // operation into p0; taken in the cycle op_take_i is high
   output logic op_valid_o, output l1_op_t op_o, input logic op_take_i,
   // fence reached p3
   input  logic fence_done_i,
   // reservations handed back at p1
   input  l1_return_t return_i,
   // entries and slots freed by the units
   input  logic miss_free_i, input logic store_free_i, input logic rsp_free_i,
   input  logic slot_free_i [SlicePorts],
   // a fill has waited FillWaitLimit cycles, until its write is granted
   input  logic fill_starved_i,
   // counted request taken, and no counted request outstanding
   output logic counted_take_o, input logic outstanding_zero_i

``bxw_l1_pipe``
~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   input  logic op_valid_i, input l1_op_t op_i, output logic op_take_o,
   output logic fence_done_o, output l1_return_t return_o,
   // invalidation heads of the ports; ack at p3
   input  logic inv_valid_i [SlicePorts], input inv_t inv_i [SlicePorts],
   output logic inv_take_o [SlicePorts], output logic inv_done_o [SlicePorts],
   // sector state
   output logic [MaxL1SetWidth-1:0] state_set_o, input frame_state_t state_i [Ways],
   output sector_drop_t drop_o, output frame_alloc_t alloc_o, output logic acquire_o,
   // miss entries
   output miss_lookup_t lookup_o, input logic merge_found_i,
   input logic [MaxMissIdWidth-1:0] merge_index_i, input logic [Ways-1:0] locked_ways_i,
   output logic mark_line_valid_o, output logic [LineAddrWidth-1:0] mark_line_o,
   output logic mark_all_o,
   output logic miss_alloc_valid_o, output miss_alloc_t miss_alloc_o,
   input logic [MaxMissIdWidth-1:0] miss_alloc_index_i,
   output logic miss_merge_valid_o, output logic [MaxMissIdWidth-1:0] miss_merge_index_o,
   output logic [ReqTagWidth-1:0] miss_merge_tag_o,
   // banks
   output logic bank_read_valid_o, output bank_addr_t bank_read_o,
   input logic [SectorBits-1:0] bank_read_data_i,   // valid at p3
   output bank_write_t bank_write_o,                // p3, merged by the data unit
   output victim_readout_t victim_o,
   // slice requests
   output logic push_valid_o [SlicePorts], output req_t push_o,
   input logic [EpochWidth-1:0] epoch_i [SlicePorts],
   // store table and p3 responses
   output logic store_alloc_valid_o, output store_entry_t store_alloc_o,
   input logic [MaxStoreIdWidth-1:0] store_alloc_index_i,
   output logic p3_rsp_valid_o, output l1_rsp_t p3_rsp_o,
   input  logic [SmIdWidth-1:0] sm_id_i

``bxw_l1_state``
~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   input  logic [MaxL1SetWidth-1:0] read_set_i, output frame_state_t read_o [Ways],
   input  sector_drop_t drop_i, input frame_alloc_t alloc_i, input logic acquire_i,
   input  install_t install_i,
   input  sector_drop_t error_drop_i,
   // epoch advance of each slice port, with the new epoch's low bits
   input  logic advance_i [SlicePorts], input logic [HintEpochWidth-1:0] advance_epoch_i [SlicePorts]

``bxw_l1_miss``
~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   input  miss_lookup_t lookup_i, output logic merge_found_o,
   output logic [MaxMissIdWidth-1:0] merge_index_o, output logic [Ways-1:0] locked_ways_o,
   input  logic mark_line_valid_i, input logic [LineAddrWidth-1:0] mark_line_i,
   input  logic mark_all_i,
   input  logic alloc_valid_i, input miss_alloc_t alloc_i,
   output logic [MaxMissIdWidth-1:0] alloc_index_o,
   input  logic merge_valid_i, input logic [MaxMissIdWidth-1:0] merge_index_i,
   input  logic [ReqTagWidth-1:0] merge_tag_i,
   // read responses from the ports
   input  logic fill_valid_i [SlicePorts], input rsp_t fill_i [SlicePorts],
   output logic fill_ready_o [SlicePorts],
   input  logic read_seen_i [SlicePorts], input logic [ReqTagWidth-1:0] read_seen_tag_i [SlicePorts],
   input  logic [EpochWidth-1:0] epoch_i [SlicePorts],
   // bank write of a fill, granted in the same cycle
   output bank_write_t fill_write_o, input logic fill_grant_i,
   output install_t install_o,
   output logic fill_starved_o,
   // answers to merged loads
   output logic answer_valid_o, output answer_t answer_o, input logic answer_ready_i,
   output logic free_o

``bxw_l1_data``
~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   input  logic read_valid_i, input bank_addr_t read_i, output logic [SectorBits-1:0] read_data_o,
   input  bank_write_t write_i,
   input  victim_readout_t victim_i,
   input  bank_write_t fill_write_i, output logic fill_grant_o,
   // victim fills into the ports, acknowledged by tag
   output logic vf_valid_o [SlicePorts], output req_t vf_o [SlicePorts],
   input  logic vf_ready_i [SlicePorts],
   input  logic vf_done_i [SlicePorts], input logic [ReqTagWidth-1:0] vf_done_tag_i [SlicePorts],
   input  logic [SmIdWidth-1:0] sm_id_i

``bxw_l1_port``
~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   // slice side of one port
   output logic req_valid_o, input logic req_ready_i, output req_t req_o,
   input  logic rsp_valid_i, output logic rsp_ready_o, input rsp_t rsp_i,
   input  logic inv_valid_i, input inv_t inv_i, output logic inv_credit_o,
   output logic ack_valid_o, output ack_t ack_o,
   input  logic [EpochWidth-1:0] epoch_i,
   // request queue
   input  logic push_valid_i, input req_t push_i, output logic slot_free_o,
   input  logic vf_valid_i, input req_t vf_i, output logic vf_ready_o,
   // responses by tag range
   output logic fill_valid_o, output rsp_t fill_o, input logic fill_ready_i,
   output logic store_rsp_valid_o, output rsp_t store_rsp_o, input logic store_rsp_ready_i,
   output logic vf_done_o, output logic [ReqTagWidth-1:0] vf_done_tag_o,
   // read response handshake, for the merge rule of the miss unit
   output logic read_seen_o, output logic [ReqTagWidth-1:0] read_seen_tag_o,
   // invalidation buffer
   output logic inv_head_valid_o, output inv_t inv_head_o, input logic inv_take_i,
   input  logic inv_done_i,
   // epoch
   output logic [EpochWidth-1:0] epoch_o, output logic advance_o

``bxw_l1_resp``
~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   output logic sm_rsp_valid_o, input logic sm_rsp_ready_i, output l1_rsp_t sm_rsp_o,
   input  logic p3_rsp_valid_i, input l1_rsp_t p3_rsp_i, output logic rsp_free_o,
   input  logic answer_valid_i, input answer_t answer_i, output logic answer_ready_o,
   input  logic store_rsp_valid_i [SlicePorts], input rsp_t store_rsp_i [SlicePorts],
   output logic store_rsp_ready_o [SlicePorts],
   input  logic store_alloc_valid_i, input store_entry_t store_alloc_i,
   output logic [MaxStoreIdWidth-1:0] store_alloc_index_o, output logic store_free_o,
   output sector_drop_t error_drop_o,
   input  logic counted_take_i, output logic outstanding_zero_o

``bxw_l1_top``
~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module bxw_l1_top #(
       parameter l1_cfg_t Cfg = L1CfgDefault,
       parameter type sm_req_t = bxw_l1_pkg::l1_req_t,
       parameter type sm_rsp_t = bxw_l1_pkg::l1_rsp_t,
       parameter type req_t = bxw_pkg::req_t,
       parameter type rsp_t = bxw_pkg::rsp_t,
       parameter type inv_t = bxw_pkg::inv_t,
       parameter type ack_t = bxw_pkg::ack_t
   ) (
       input  logic clk_i,
       input  logic rst_ni,
       input  logic [SmIdWidth-1:0] sm_id_i,
       input  logic sm_req_valid_i,
       output logic sm_req_ready_o,
       input  sm_req_t sm_req_i,
       output logic sm_rsp_valid_o,
       input  logic sm_rsp_ready_i,
       output sm_rsp_t sm_rsp_o,
       output logic req_valid_o [Cfg.SlicePorts],
       input  logic req_ready_i [Cfg.SlicePorts],
       output req_t req_o [Cfg.SlicePorts],
       input  logic rsp_valid_i [Cfg.SlicePorts],
       output logic rsp_ready_o [Cfg.SlicePorts],
       input  rsp_t rsp_i [Cfg.SlicePorts],
       input  logic inv_valid_i [Cfg.SlicePorts],
       input  inv_t inv_i [Cfg.SlicePorts],
       output logic inv_credit_o [Cfg.SlicePorts],
       output logic ack_valid_o [Cfg.SlicePorts],
       output ack_t ack_o [Cfg.SlicePorts],
       input  logic [EpochWidth-1:0] epoch_i [Cfg.SlicePorts]
   );

The top holds the reset synchronizer (``bxw_reset_sync``) and the wiring. The
file lists are ``rtl/bxw_l1_large.f`` and ``rtl/bxw_l1_small.f`` (the small
one defines ``BXW_SMALL``). Both include ``rtl/bxw_l1_common.f``, which lists
the shared wrappers and then ``rtl/bxw_l1_units.f``, the L1's own files, so
that a bench holding slices and L1s can take the slice's list and the L1's
units.
