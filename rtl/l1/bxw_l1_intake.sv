module bxw_l1_intake
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type sm_req_t = bxw_l1_pkg::l1_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // sm requests
    input  logic    sm_req_valid_i,
    output logic    sm_req_ready_o,
    input  sm_req_t sm_req_i,

    // operation into p0
    output logic   op_valid_o,
    output l1_op_t op_o,
    input  logic   op_take_i,

    // fence reached p3
    input logic fence_done_i,

    // reservations handed back at p1
    input l1_return_t return_i,

    // entries and slots freed by the units
    input logic miss_free_i,
    input logic store_free_i,
    input logic rsp_free_i,
    input logic slot_free_i [Cfg.SlicePorts],

    // a fill waited FillWaitLimit cycles
    input logic fill_starved_i,

    // counted request taken, and no counted request outstanding
    output logic counted_take_o,
    input  logic outstanding_zero_i
);

  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned MissCountWidth = $clog2(Cfg.MissEntries + 1);
  localparam int unsigned StoreCountWidth = $clog2(Cfg.StoreEntries + 1);
  localparam int unsigned SlotCountWidth = $clog2(Cfg.PortQueueDepth + 1);
  localparam int unsigned RspCountWidth = $clog2(Cfg.RspSlots + 1);

  if (Cfg.SlicePorts == 0 || Cfg.SlicePorts > MaxSlicePorts) begin : gen_parameter_check
    $error("bxw_l1_intake: SlicePorts must be between 1 and %0d", MaxSlicePorts);
  end

  l1_op_t                       incoming;
  logic                         atomic_misaligned;
  logic                         undefined_kind;
  logic                         skid_push;
  logic                         skid_empty;
  logic   [ SkidCountWidth-1:0] skid_count;
  logic   [ SkidCountWidth-1:0] skid_count_next;
  logic                         ready_q;
  // the ready uses the count only
  // verilator lint_off UNUSEDSIGNAL
  logic                         skid_full;
  logic                         skid_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  l1_op_t                       head;
  logic                         head_load;
  logic                         head_store;
  logic                         head_atomic;
  logic                         head_fence;
  logic                         head_counted;
  logic                         need_miss;
  logic                         need_store;
  logic                         need_slot;
  logic                         fence_waits;
  logic                         resources_ok;
  logic                         held;
  logic                         take;

  logic                         fence_pending_q;
  logic                         store_taken_q;
  logic                         starve_hold_q;
  logic                         outstanding_zero_q;

  logic   [ MissCountWidth-1:0] miss_count_q;
  logic   [ MissCountWidth-1:0] miss_count_next;
  logic   [StoreCountWidth-1:0] store_count_q;
  logic   [StoreCountWidth-1:0] store_count_next;
  logic   [  RspCountWidth-1:0] rsp_count_q;
  logic   [  RspCountWidth-1:0] rsp_count_next;
  logic   [ SlotCountWidth-1:0] slot_count_q       [Cfg.SlicePorts];
  logic   [ SlotCountWidth-1:0] slot_count_next    [Cfg.SlicePorts];
  logic                         slot_available;

  // request checks
  always_comb begin
    if (sm_req_i.amo_size == AmoSize64) begin
      atomic_misaligned = (sm_req_i.kind == L1Atomic) && (sm_req_i.addr[2:0] != '0);
    end else begin
      atomic_misaligned = (sm_req_i.kind == L1Atomic) && (sm_req_i.addr[1:0] != '0);
    end
    undefined_kind    = (sm_req_i.kind > L1AcqRel);

    incoming          = '0;
    incoming.kind     = sm_req_i.kind;
    incoming.scope    = sm_req_i.scope;
    incoming.bad      = (sm_req_i.scope == ScopeRsvd) || atomic_misaligned || undefined_kind;
    incoming.tag      = sm_req_i.tag;
    incoming.addr     = sm_req_i.addr;
    incoming.mask     = sm_req_i.mask;
    incoming.data     = sm_req_i.data;
    incoming.amo_op   = sm_req_i.amo_op;
    incoming.amo_size = sm_req_i.amo_size;
    incoming.slice    = slice_of(Cfg, sm_req_i.addr[AddrWidth-1:LineOffsetWidth]);
  end

  // skid buffer
  // The ready is a flop set from the count after this cycle's push and pop,
  // so it stays low in reset and never depends on the request of the same
  // cycle. Two entries keep one request per cycle.
  assign skid_push       = sm_req_valid_i && sm_req_ready_o;
  assign skid_count_next = skid_count + SkidCountWidth'(skid_push) - SkidCountWidth'(take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (32'(skid_count_next) < SkidDepth);
    end
  end

  assign sm_req_ready_o = ready_q;

  bxw_fifo #(
      .T    (l1_op_t),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (skid_push),
      .data_i       (incoming),
      .full_o       (skid_full),
      .pop_i        (take),
      .data_o       (head),
      .empty_o      (skid_empty),
      .count_o      (skid_count),
      .almost_full_o(skid_almost_full)
  );

  // needs of the head
  assign head_load = (head.kind == L1Load);
  assign head_store = (head.kind == L1Store);
  assign head_atomic = (head.kind == L1Atomic);
  assign head_fence   = !head.bad && (head.kind == L1Acquire || head.kind == L1Release ||
                                    head.kind == L1AcqRel);
  assign head_counted = head_load || head_store || head_atomic;
  assign need_miss = !head.bad && head_load;
  assign need_store = !head.bad && (head_store || head_atomic);
  assign need_slot = !head.bad && head_counted;
  // every fence but a cta-scope acquire waits for the earlier responses
  assign fence_waits = head_fence && !(head.kind == L1Acquire && head.scope == ScopeCta);

  always_comb begin
    slot_available = 1'b0;
    for (int unsigned p = 0; p < Cfg.SlicePorts; p++) begin
      if (32'(head.slice) == p) begin
        slot_available = (slot_count_q[p] != '0);
      end
    end
  end

  assign resources_ok = (!need_miss || (miss_count_q != '0)) &&
                        (!need_store || (store_count_q != '0)) &&
                        (!need_slot || slot_available) &&
                        (rsp_count_q != '0);

  // holds
  // A load or store right behind a store would read a bank at p2 in the cycle
  // that the store writes it at p3.
  assign held = fence_pending_q || starve_hold_q ||
                (store_taken_q && (head_load || head_store)) ||
                (fence_waits && !outstanding_zero_q);

  assign op_valid_o = !skid_empty && !held && resources_ok;
  assign op_o = head;
  assign take = op_valid_o && op_take_i;
  assign counted_take_o = take && head_counted;

  // fence sequencing
  // The outstanding count and the starved-fill pulse are used one cycle late,
  // so that op_valid_o comes from flops only. The count only rises with a
  // counted take, which cannot happen while the fence is the head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_pending_q    <= 1'b0;
      store_taken_q      <= 1'b0;
      starve_hold_q      <= 1'b0;
      outstanding_zero_q <= 1'b0;
    end else begin
      if (take && head_fence) begin
        fence_pending_q <= 1'b1;
      end else if (fence_done_i) begin
        fence_pending_q <= 1'b0;
      end
      store_taken_q      <= take && head_store;
      starve_hold_q      <= fill_starved_i;
      outstanding_zero_q <= outstanding_zero_i;
    end
  end

  // reservation counters
  always_comb begin
    miss_count_next = miss_count_q;
    if (take && need_miss) begin
      miss_count_next = miss_count_next - 1'b1;
    end
    if (return_i.miss) begin
      miss_count_next = miss_count_next + 1'b1;
    end
    if (miss_free_i) begin
      miss_count_next = miss_count_next + 1'b1;
    end

    store_count_next = store_count_q;
    if (take && need_store) begin
      store_count_next = store_count_next - 1'b1;
    end
    if (store_free_i) begin
      store_count_next = store_count_next + 1'b1;
    end

    rsp_count_next = rsp_count_q;
    if (take) begin
      rsp_count_next = rsp_count_next - 1'b1;
    end
    if (return_i.rsp) begin
      rsp_count_next = rsp_count_next + 1'b1;
    end
    if (rsp_free_i) begin
      rsp_count_next = rsp_count_next + 1'b1;
    end

    for (int unsigned p = 0; p < Cfg.SlicePorts; p++) begin
      slot_count_next[p] = slot_count_q[p];
      if (take && need_slot && (32'(head.slice) == p)) begin
        slot_count_next[p] = slot_count_next[p] - 1'b1;
      end
      if (return_i.port && (32'(return_i.slice) == p)) begin
        slot_count_next[p] = slot_count_next[p] + 1'b1;
      end
      if (slot_free_i[p]) begin
        slot_count_next[p] = slot_count_next[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_count_q  <= MissCountWidth'(Cfg.MissEntries);
      store_count_q <= StoreCountWidth'(Cfg.StoreEntries);
      rsp_count_q   <= RspCountWidth'(Cfg.RspSlots);
      for (int unsigned p = 0; p < Cfg.SlicePorts; p++) begin
        slot_count_q[p] <= SlotCountWidth'(Cfg.PortQueueDepth);
      end
    end else begin
      miss_count_q  <= miss_count_next;
      store_count_q <= store_count_next;
      rsp_count_q   <= rsp_count_next;
      for (int unsigned p = 0; p < Cfg.SlicePorts; p++) begin
        slot_count_q[p] <= slot_count_next[p];
      end
    end
  end

`ifndef SYNTHESIS
  logic op_stalled;

  skid_never_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sm_req_ready_o |-> !skid_full)
  else $error("bxw_l1_intake: request ready with a full skid buffer");

  assign op_stalled = op_valid_o && !op_take_i;

  take_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_take_i |-> op_valid_o)
  else $error("bxw_l1_intake: operation taken without valid");

  // a starved fill may withdraw the operation for a cycle, never change it
  op_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_stalled |=> op_valid_o || starve_hold_q)
  else $error("bxw_l1_intake: operation withdrawn before it was taken");

  op_stable_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_stalled |=> !skid_empty && op_o == $past(
      op_o
  ))
  else $error("bxw_l1_intake: operation changed before it was taken");

  no_take_behind_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_take_i |-> !fence_pending_q)
  else $error("bxw_l1_intake: operation taken while a fence is in the pipeline");

  fence_done_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_done_i |-> fence_pending_q)
  else $error("bxw_l1_intake: fence done with no fence in the pipeline");

  fence_after_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (take && fence_waits) |-> outstanding_zero_i)
  else $error("bxw_l1_intake: fence taken with loads, stores or atomics outstanding");

  no_bank_reader_behind_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (take && head_store) |=> !(take && (head_load || head_store)))
  else $error("bxw_l1_intake: load or store taken directly behind a store");

  miss_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(miss_count_q) <= Cfg.MissEntries)
  else $error("bxw_l1_intake: %0d free miss entries counted", $sampled(miss_count_q));

  store_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(store_count_q) <= Cfg.StoreEntries)
  else $error("bxw_l1_intake: %0d free store entries counted", $sampled(store_count_q));

  rsp_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rsp_count_q) <= Cfg.RspSlots)
  else $error("bxw_l1_intake: %0d free response slots counted", $sampled(rsp_count_q));

  // returns come at p1, after the take, so a count at its limit never gets one
  miss_return_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (return_i.miss || miss_free_i) |-> 32'(miss_count_q) < Cfg.MissEntries)
  else $error("bxw_l1_intake: miss entry handed back beyond the limit");

  store_return_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_free_i |-> 32'(store_count_q) < Cfg.StoreEntries)
  else $error("bxw_l1_intake: store entry handed back beyond the limit");

  // a store or atomic keeps its entry until the slice answers it
  store_entry_never_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !return_i.store)
  else $error("bxw_l1_intake: store entry returned at p1");

  rsp_return_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (return_i.rsp || rsp_free_i) |-> 32'(rsp_count_q) < Cfg.RspSlots)
  else $error("bxw_l1_intake: response slot handed back beyond the limit");

  return_slice_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   return_i.port |-> 32'(return_i.slice) < Cfg.SlicePorts)
  else $error("bxw_l1_intake: slot returned to slice port %0d", $sampled(return_i.slice));

  for (genvar p = 0; p < Cfg.SlicePorts; p++) begin : gen_slot_checks
    slot_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(slot_count_q[p]) <= Cfg.PortQueueDepth)
    else $error("bxw_l1_intake: %0d free slots counted on port %0d", $sampled(slot_count_q[p]), p);
  end
`endif

endmodule
