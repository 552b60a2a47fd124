module bxw_l1_resp
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type sm_rsp_t = bxw_l1_pkg::l1_rsp_t,
    parameter type rsp_t = bxw_pkg::rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // sm response port
    output logic    sm_rsp_valid_o,
    input  logic    sm_rsp_ready_i,
    output sm_rsp_t sm_rsp_o,

    // p3 responses, each in a slot reserved at intake
    input  logic    p3_rsp_valid_i,
    input  sm_rsp_t p3_rsp_i,
    output logic    rsp_free_o,

    // answers to merged loads
    input  logic    answer_valid_i,
    input  answer_t answer_i,
    output logic    answer_ready_o,

    // store and atomic acknowledges from the ports
    input  logic store_rsp_valid_i[Cfg.SlicePorts],
    input  rsp_t store_rsp_i      [Cfg.SlicePorts],
    output logic store_rsp_ready_o[Cfg.SlicePorts],

    // store table
    input  logic                               store_alloc_valid_i,
    input  store_entry_t                       store_alloc_i,
    output logic         [MaxStoreIdWidth-1:0] store_alloc_index_o,
    output logic                               store_free_o,
    output sector_drop_t                       error_drop_o,

    // outstanding loads, stores and atomics
    input  logic counted_take_i,
    output logic outstanding_zero_o
);

  localparam int unsigned Sources = 3;
  localparam int unsigned SourceP3 = 0;
  localparam int unsigned SourceAnswer = 1;
  localparam int unsigned SourceStore = 2;
  localparam int unsigned SourceIndexWidth = $clog2(Sources);
  localparam int unsigned PortIndexWidth = (Cfg.SlicePorts > 1) ? $clog2(Cfg.SlicePorts) : 1;
  localparam int unsigned OutputDepth = 2;
  localparam int unsigned QueueCountWidth = $clog2(Cfg.RspSlots + 1);
  localparam int unsigned StoreIdWidth = $clog2(Cfg.StoreEntries);
  // four pipeline stages and the output buffer hold operations outside the
  // units counted here
  localparam int unsigned OutstandingLimit =
      Cfg.MissEntries * Cfg.MergedLoads + Cfg.StoreEntries + Cfg.RspSlots + 4 + OutputDepth;
  localparam int unsigned OutstandingWidth = $clog2(OutstandingLimit + 1);
  localparam int unsigned AmoDataBits = 64;

  if (Cfg.StoreEntries < 2 || Cfg.StoreEntries > (1 << MaxStoreIdWidth)) begin : gen_parameter_check
    $error("bxw_l1_resp: StoreEntries must be between 2 and %0d", 1 << MaxStoreIdWidth);
  end

  logic                                queue_push;
  logic                                queue_pop;
  logic                                queue_full;
  logic                                queue_empty;
  sm_rsp_t                             queue_head;
  // the slots are reserved at intake
  // verilator lint_off UNUSEDSIGNAL
  logic         [ QueueCountWidth-1:0] queue_count;
  logic                                queue_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  logic         [         Sources-1:0] source_valid;
  logic         [         Sources-1:0] source_grant;
  // the one-hot grants drive the selects
  // verilator lint_off UNUSEDSIGNAL
  logic         [SourceIndexWidth-1:0] source_grant_index;
  // verilator lint_on UNUSEDSIGNAL
  sm_rsp_t                             p3_rsp;
  sm_rsp_t                             answer_rsp;
  sm_rsp_t                             store_rsp;
  sm_rsp_t                             chosen_rsp;
  logic                                output_accept;
  logic                                output_push;
  logic                                output_pop;
  logic                                output_to_head;
  logic                                output_head_valid_q;
  logic                                output_spare_valid_q;
  sm_rsp_t                             output_head_q;
  sm_rsp_t                             output_spare_q;

  logic         [  Cfg.SlicePorts-1:0] port_valid;
  logic         [  Cfg.SlicePorts-1:0] port_grant;
  logic         [  PortIndexWidth-1:0] port_grant_index;
  // an acknowledge carries no read fields
  // verilator lint_off UNUSEDSIGNAL
  rsp_t                                port_rsp;
  // verilator lint_on UNUSEDSIGNAL
  logic         [    StoreIdWidth-1:0] ack_index;
  store_entry_t                        ack_entry;
  logic                                store_taken;
  logic                                store_error;

  store_entry_t                        table_q              [Cfg.StoreEntries];
  logic         [Cfg.StoreEntries-1:0] table_live_q;
  logic         [    StoreIdWidth-1:0] free_index;
  logic         [Cfg.StoreEntries-1:0] alloc_onehot;
  logic         [Cfg.StoreEntries-1:0] free_onehot;

  sector_drop_t                        error_drop_q;

  logic         [OutstandingWidth-1:0] outstanding_q;
  logic                                counted_delivery;

  // p3 response queue
  // A response that meets an empty queue and wins the output goes straight
  // through, which keeps the load-hit latency at five cycles.
  assign p3_rsp     = queue_empty ? p3_rsp_i : queue_head;
  assign queue_push = p3_rsp_valid_i && !(queue_empty && source_grant[SourceP3] && output_accept);
  assign queue_pop  = !queue_empty && source_grant[SourceP3] && output_accept;
  assign rsp_free_o = source_grant[SourceP3] && output_accept;

  bxw_fifo #(
      .T    (sm_rsp_t),
      .Depth(Cfg.RspSlots)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (queue_push),
      .data_i       (p3_rsp_i),
      .full_o       (queue_full),
      .pop_i        (queue_pop),
      .data_o       (queue_head),
      .empty_o      (queue_empty),
      .count_o      (queue_count),
      .almost_full_o(queue_almost_full)
  );

  // answers from the miss unit
  always_comb begin
    answer_rsp        = '0;
    answer_rsp.kind   = L1RspLoad;
    answer_rsp.status = answer_i.status;
    answer_rsp.tag    = answer_i.tag;
    answer_rsp.data   = answer_i.data;
  end

  // store and atomic acknowledges, round-robin over the ports
  for (genvar p = 0; p < Cfg.SlicePorts; p++) begin : gen_port
    assign port_valid[p] = store_rsp_valid_i[p];
    assign store_rsp_ready_o[p] = port_grant[p] && source_grant[SourceStore] && output_accept;
  end

  bxw_rr_arb #(
      .Requesters(Cfg.SlicePorts)
  ) u_port_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (port_valid),
      .grant_o      (port_grant),
      .grant_index_o(port_grant_index),
      .advance_i    (store_taken)
  );

  always_comb begin
    port_rsp = store_rsp_i[0];
    for (int unsigned p = 0; p < Cfg.SlicePorts; p++) begin
      if (32'(port_grant_index) == p) begin
        port_rsp = store_rsp_i[p];
      end
    end
  end

  // store table lookup by slice-side tag
  assign ack_index = StoreIdWidth'(port_rsp.tag - store_tag(Cfg, 0));

  always_comb begin
    ack_entry = table_q[0];
    for (int unsigned entry = 0; entry < Cfg.StoreEntries; entry++) begin
      if (32'(ack_index) == entry) begin
        ack_entry = table_q[entry];
      end
    end
  end

  always_comb begin
    store_rsp        = '0;
    store_rsp.status = port_rsp.status;
    store_rsp.tag    = ack_entry.tag;
    if (port_rsp.kind == RspAtomic) begin
      store_rsp.kind                  = L1RspAtomic;
      store_rsp.data[AmoDataBits-1:0] = port_rsp.data[AmoDataBits-1:0];
    end else begin
      store_rsp.kind = L1RspStore;
    end
  end

  assign store_taken = (port_valid != '0) && source_grant[SourceStore] && output_accept;
  assign store_error = store_taken && (port_rsp.status != StatusOk) && ack_entry.updated;

  // one response per cycle, round-robin over the three sources
  assign source_valid[SourceP3] = p3_rsp_valid_i || !queue_empty;
  assign source_valid[SourceAnswer] = answer_valid_i;
  assign source_valid[SourceStore] = (port_valid != '0);

  bxw_rr_arb #(
      .Requesters(Sources)
  ) u_source_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (source_valid),
      .grant_o      (source_grant),
      .grant_index_o(source_grant_index),
      .advance_i    (output_accept)
  );

  assign answer_ready_o = source_grant[SourceAnswer] && output_accept;

  always_comb begin
    chosen_rsp = p3_rsp;
    if (source_grant[SourceAnswer]) begin
      chosen_rsp = answer_rsp;
    end
    if (source_grant[SourceStore]) begin
      chosen_rsp = store_rsp;
    end
  end

  // output buffer
  // Two entries, a head and a spare. The head is a register of its own, so
  // sm_rsp_o comes straight from flops, and the valid never depends on the
  // ready.
  assign output_accept  = !output_spare_valid_q;
  assign output_push    = (source_valid != '0) && output_accept;
  assign output_pop     = sm_rsp_valid_o && sm_rsp_ready_i;
  assign output_to_head = output_push && (!output_head_valid_q || output_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_head_valid_q  <= 1'b0;
      output_spare_valid_q <= 1'b0;
    end else begin
      output_head_valid_q <= output_push || output_spare_valid_q ||
          (output_head_valid_q && !output_pop);
      output_spare_valid_q <= (output_spare_valid_q && !output_pop) ||
          (output_push && !output_to_head);
    end
  end

  always_ff @(posedge clk_i) begin
    if (output_pop && output_spare_valid_q) begin
      output_head_q <= output_spare_q;
    end else if (output_to_head) begin
      output_head_q <= chosen_rsp;
    end
    if (output_push && !output_to_head) begin
      output_spare_q <= chosen_rsp;
    end
  end

  assign sm_rsp_valid_o = output_head_valid_q;
  assign sm_rsp_o = output_head_q;

  // store table
  always_comb begin
    free_index = '0;
    for (int entry = Cfg.StoreEntries - 1; entry >= 0; entry--) begin
      if (!table_live_q[entry]) begin
        free_index = StoreIdWidth'(entry);
      end
    end
  end

  assign store_alloc_index_o = MaxStoreIdWidth'(free_index);

  always_comb begin
    alloc_onehot = '0;
    free_onehot  = '0;
    if (store_alloc_valid_i) begin
      alloc_onehot[free_index] = 1'b1;
    end
    if (store_taken) begin
      free_onehot[ack_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Cfg.StoreEntries; entry++) begin
      if (alloc_onehot[entry]) begin
        table_q[entry] <= store_alloc_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_live_q <= '0;
    end else begin
      table_live_q <= (table_live_q | alloc_onehot) & ~free_onehot;
    end
  end

  assign store_free_o = store_taken;

  // error drop of an updated copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_drop_q <= '0;
    end else begin
      error_drop_q.valid   <= store_error;
      error_drop_q.set     <= ack_entry.frame.set;
      error_drop_q.way     <= ack_entry.frame.way;
      error_drop_q.sectors <= Sectors'(1) << ack_entry.frame.sector;
    end
  end

  assign error_drop_o = error_drop_q;

  // outstanding loads, stores and atomics
  assign counted_delivery = sm_rsp_valid_o && sm_rsp_ready_i && (sm_rsp_o.kind != L1RspFence);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(counted_take_i) -
          OutstandingWidth'(counted_delivery);
    end
  end

  assign outstanding_zero_o = (outstanding_q == '0) && !counted_take_i;

`ifndef SYNTHESIS
  localparam int unsigned SmRspWidth = $bits(sm_rsp_t);
  localparam int unsigned AnswerWidth = $bits(answer_t);
  localparam int unsigned RspWidth = $bits(rsp_t);

  logic                   output_stalled_q;
  logic [ SmRspWidth-1:0] output_stalled_bits_q;
  logic                   answer_stalled_q;
  logic [AnswerWidth-1:0] answer_stalled_bits_q;
  logic [    Sources-1:0] accepted;

  assign accepted = source_grant & source_valid & {Sources{output_accept}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_stalled_q <= 1'b0;
      answer_stalled_q <= 1'b0;
    end else begin
      output_stalled_q <= sm_rsp_valid_o && !sm_rsp_ready_i;
      answer_stalled_q <= answer_valid_i && !answer_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    output_stalled_bits_q <= SmRspWidth'(sm_rsp_o);
    answer_stalled_bits_q <= AnswerWidth'(answer_i);
  end

  // sm port
  response_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) output_stalled_q |->
                   sm_rsp_valid_o && (SmRspWidth'(sm_rsp_o) == output_stalled_bits_q))
  else $error("bxw_l1_resp: sm response withdrawn or changed before it was taken");

  one_source_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      accepted
  ) && (output_push == (accepted != '0)))
  else $error("bxw_l1_resp: more than one response taken in a cycle");

  spare_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   output_spare_valid_q |-> output_head_valid_q)
  else $error("bxw_l1_resp: output spare held without a head");

  no_reserved_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sm_rsp_valid_o |-> sm_rsp_o.status != StatusRsvd)
  else $error("bxw_l1_resp: reserved status sent to the sm");

  // sources
  queue_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> !queue_full)
  else $error("bxw_l1_resp: p3 response without a free slot");

  answer_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_stalled_q |->
                   answer_valid_i && (AnswerWidth'(answer_i) == answer_stalled_bits_q))
  else $error("bxw_l1_resp: answer withdrawn or changed before it was taken");

  // store table
  alloc_into_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   store_alloc_valid_i |-> !table_live_q[free_index])
  else $error("bxw_l1_resp: store entry allocated with none free");

  one_response_per_store_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_taken |-> table_live_q[ack_index])
  else
    $error("bxw_l1_resp: acknowledge for store entry %0d, which is not live", $sampled(ack_index));

  store_tag_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_taken |-> tag_class(
      Cfg, port_rsp.tag
  ) == TagStore)
  else $error("bxw_l1_resp: store acknowledge with tag %0d", $sampled(port_rsp.tag));

  store_kind_matches_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_taken |->
                   (port_rsp.kind == RspAtomic && ack_entry.atomic) ||
                   (port_rsp.kind == RspWriteAck && !ack_entry.atomic))
  else
    $error(
        "bxw_l1_resp: acknowledge kind %0d for store entry %0d",
        $sampled(
            port_rsp.kind
        ),
        $sampled(
            ack_index
        )
    );

  // outstanding count
  outstanding_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counted_delivery |-> outstanding_q != '0)
  else $error("bxw_l1_resp: load, store or atomic answered with none outstanding");

  outstanding_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= OutstandingLimit)
  else $error("bxw_l1_resp: %0d requests outstanding", $sampled(outstanding_q));

  for (genvar p = 0; p < Cfg.SlicePorts; p++) begin : gen_port_checks
    logic stalled_q;
    logic [RspWidth-1:0] stalled_bits_q;

    // previous cycle kept per loop iteration rather than with $past
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= store_rsp_valid_i[p] && !store_rsp_ready_o[p];
      end
    end

    always_ff @(posedge clk_i) begin
      stalled_bits_q <= RspWidth'(store_rsp_i[p]);
    end

    store_rsp_held_until_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |->
                     store_rsp_valid_i[p] && (RspWidth'(store_rsp_i[p]) == stalled_bits_q))
    else $error("bxw_l1_resp: store acknowledge of port %0d withdrawn or changed", p);
  end
`endif

endmodule
