module bxw_mshr_system
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_t = bxw_pkg::rsp_t,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers)
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // system-scope atomics allocated at t3
    input  logic                          alloc_valid_i,
    input  logic        [MshrIdWidth-1:0] alloc_index_i,
    // only the atomic fields of the allocation are kept
    // verilator lint_off UNUSEDSIGNAL
    input  mshr_alloc_t                   alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          system_ok_o,

    // waits of the mshr entries
    input  logic [    Cfg.Mshrs-1:0] entry_ready_i,
    output logic [LineAddrWidth-1:0] check_line_o,
    input  logic                     check_hit_i,

    // axi5 atomics
    output logic                            amo_valid_o,
    input  logic                            amo_ready_i,
    output logic      [    MshrIdWidth-1:0] amo_id_o,
    output logic      [      AddrWidth-1:0] amo_addr_o,
    output amo_op_e                         amo_op_o,
    output amo_size_e                       amo_size_o,
    output logic      [AmoOperandWidth-1:0] amo_operand_o,
    output logic      [AmoOperandWidth-1:0] amo_compare_o,
    input  logic                            amo_done_valid_i,
    input  logic      [    MshrIdWidth-1:0] amo_done_id_i,
    input  logic      [AmoOperandWidth-1:0] amo_done_data_i,
    input  logic                            amo_done_error_i,

    // mshr of an answered atomic
    output logic                   free_valid_o,
    output logic [MshrIdWidth-1:0] free_index_o,
    input  logic                   free_ok_i,

    // write-throughs, answered at their b response
    input  logic                          through_valid_i,
    // the write-back buffer takes the data fields of the record
    // verilator lint_off UNUSEDSIGNAL
    input  through_t                      through_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          through_b_valid_i,
    input  logic     [TrackerIdWidth-1:0] through_b_index_i,
    input  logic                          through_b_error_i,
    output logic                          release_valid_o,
    output logic     [TrackerIdWidth-1:0] release_index_o,
    input  logic                          release_ok_i,

    // responses to the router, and to the invalidation unit when held on a job
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output logic [     SmIdWidth-1:0] rsp_sm_o,
    output rsp_t                      rsp_o,
    output logic                      held_valid_o,
    input  logic                      held_ready_i,
    output logic [MaxHeldIdWidth-1:0] held_index_o,
    output logic [     SmIdWidth-1:0] held_sm_o,
    output rsp_t                      held_rsp_o
);

  // the atomic port of the axi master holds eight atomics
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotIdWidth = $clog2(Slots);
  localparam int unsigned Trackers = Cfg.Trackers;

  function automatic logic [SlotIdWidth-1:0] first_slot(logic [Slots-1:0] vector);
    logic [SlotIdWidth-1:0] index;
    index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = SlotIdWidth'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [TrackerIdWidth-1:0] first_tracker(logic [Trackers-1:0] vector);
    logic [TrackerIdWidth-1:0] index;
    index = '0;
    for (int i = Trackers - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = TrackerIdWidth'(i);
      end
    end
    return index;
  endfunction

  // atomic slots
  logic      [          Slots-1:0] slot_valid_q;
  logic      [          Slots-1:0] slot_clear_q;
  logic      [          Slots-1:0] slot_sent_q;
  logic      [          Slots-1:0] slot_done_q;
  logic      [          Slots-1:0] slot_error_q;
  logic      [          Slots-1:0] slot_answered_q;
  logic      [    MshrIdWidth-1:0] slot_mshr_q        [   Slots];
  logic      [      AddrWidth-1:0] slot_addr_q        [   Slots];
  amo_op_e                         slot_op_q          [   Slots];
  amo_size_e                       slot_size_q        [   Slots];
  logic      [AmoOperandWidth-1:0] slot_operand_q     [   Slots];
  logic      [AmoOperandWidth-1:0] slot_compare_q     [   Slots];
  logic      [      SmIdWidth-1:0] slot_sm_q          [   Slots];
  logic      [    ReqTagWidth-1:0] slot_tag_q         [   Slots];
  logic      [AmoOperandWidth-1:0] slot_data_q        [   Slots];

  logic                            slot_take;
  logic      [    SlotIdWidth-1:0] slot_offer;
  logic                            slot_offered;
  logic                            slot_release;
  logic      [    SlotIdWidth-1:0] slot_release_index;
  // verilator lint_off UNUSEDSIGNAL
  // the count is only read by the assertions
  logic      [      SlotIdWidth:0] slot_free_count;
  // verilator lint_on UNUSEDSIGNAL

  // tracker check, one slot per cycle
  logic      [    SlotIdWidth-1:0] check_slot_q;

  // sends
  logic      [          Slots-1:0] send_ready;
  logic                            send_take;
  logic      [    SlotIdWidth-1:0] send_slot;
  logic                            amo_valid_q;

  // completions
  logic      [          Slots-1:0] done_match;

  // acknowledge records of write-throughs, by tracker index
  logic      [      SmIdWidth-1:0] ack_sm_q           [Trackers];
  logic      [    ReqTagWidth-1:0] ack_tag_q          [Trackers];
  logic      [       Trackers-1:0] ack_hold_q;
  logic      [ MaxHeldIdWidth-1:0] ack_held_q         [Trackers];
  logic      [       Trackers-1:0] ack_error_q;
  logic      [       Trackers-1:0] ack_pending_q;
  logic      [       Trackers-1:0] ack_release_q;

  // output register
  logic                            out_valid_q;
  logic                            out_atomic_q;
  logic      [    SlotIdWidth-1:0] out_slot_q;
  logic      [ TrackerIdWidth-1:0] out_tracker_q;
  logic                            out_held_q;
  logic      [ MaxHeldIdWidth-1:0] out_held_index_q;
  logic      [      SmIdWidth-1:0] out_sm_q;
  rsp_t                            out_rsp_q;
  logic                            out_accept;
  logic                            out_load;
  logic      [          Slots-1:0] answer_ready;
  logic                            answer_atomic;
  logic                            prefer_ack_q;
  logic                            pick_atomic;
  logic                            pick_ack;
  logic      [    SlotIdWidth-1:0] answer_slot;
  logic      [ TrackerIdWidth-1:0] answer_tracker;

  // frees
  logic      [    SlotIdWidth-1:0] free_slot;

  // slot offers
  assign slot_take = alloc_valid_i && alloc_i.system_atomic;

  bxw_mshr_free_list #(
      .Cfg    (Cfg),
      .Entries(Slots)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (slot_take),
      .release_i      (slot_release),
      .release_index_i(slot_release_index),
      .ok_o           (system_ok_o),
      .index_o        (slot_offer),
      .offered_o      (slot_offered),
      .count_o        (slot_free_count)
  );

  // A write of the line can no longer start once the atomic holds its mshr, so the tracker
  // only has to be seen clear once. The check starts one cycle after the allocation, when the
  // readout of the line has its own tracker entry.
  assign check_line_o = slot_addr_q[check_slot_q][AddrWidth-1:LineOffsetWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_slot_q <= '0;
    end else begin
      check_slot_q <= check_slot_q + 1'b1;
    end
  end

  // sends wait for the readout, the jobs and the earlier writes of the line
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      send_ready[s] = slot_valid_q[s] && slot_clear_q[s] && !slot_sent_q[s] &&
          entry_ready_i[slot_mshr_q[s]];
    end
  end

  assign send_slot = first_slot(send_ready);
  assign send_take = send_ready != '0 && (!amo_valid_q || amo_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_valid_q <= 1'b0;
    end else if (!amo_valid_q || amo_ready_i) begin
      amo_valid_q <= send_ready != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_take) begin
      amo_id_o      <= slot_mshr_q[send_slot];
      amo_addr_o    <= slot_addr_q[send_slot];
      amo_op_o      <= slot_op_q[send_slot];
      amo_size_o    <= slot_size_q[send_slot];
      amo_operand_o <= slot_operand_q[send_slot];
      amo_compare_o <= slot_compare_q[send_slot];
    end
  end

  assign amo_valid_o = amo_valid_q;

  // completions by mshr index
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      done_match[s] = amo_done_valid_i && slot_valid_q[s] && slot_sent_q[s] && !slot_done_q[s] &&
          slot_mshr_q[s] == amo_done_id_i;
    end
  end

  // answers, atomics and write-through acknowledges taking turns
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      answer_ready[s] = slot_done_q[s] && !slot_answered_q[s] &&
          !(out_valid_q && out_atomic_q && out_slot_q == SlotIdWidth'(s));
    end
  end

  assign answer_atomic = answer_ready != '0;
  assign answer_slot = first_slot(answer_ready);
  assign answer_tracker = first_tracker(ack_pending_q);
  assign out_accept = out_valid_q && (out_held_q ? held_ready_i : rsp_ready_i);
  assign out_load = !out_valid_q || out_accept;
  assign pick_atomic = out_load && answer_atomic && (!prefer_ack_q || ack_pending_q == '0);
  assign pick_ack = out_load && ack_pending_q != '0 && !pick_atomic;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      prefer_ack_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= pick_atomic || pick_ack;
      end
      if (pick_atomic) begin
        prefer_ack_q <= 1'b1;
      end else if (pick_ack) begin
        prefer_ack_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_atomic) begin
      out_atomic_q     <= 1'b1;
      out_slot_q       <= answer_slot;
      out_held_q       <= 1'b0;
      out_held_index_q <= '0;
      out_sm_q         <= slot_sm_q[answer_slot];
      out_rsp_q        <= '0;
      out_rsp_q.kind   <= RspAtomic;
      out_rsp_q.status <= slot_error_q[answer_slot] ? StatusBusError : StatusOk;
      out_rsp_q.tag    <= slot_tag_q[answer_slot];
      out_rsp_q.data   <= SectorBits'(slot_data_q[answer_slot]);
    end else if (pick_ack) begin
      out_atomic_q     <= 1'b0;
      out_tracker_q    <= answer_tracker;
      out_held_q       <= ack_hold_q[answer_tracker];
      out_held_index_q <= ack_held_q[answer_tracker];
      out_sm_q         <= ack_sm_q[answer_tracker];
      out_rsp_q        <= '0;
      out_rsp_q.kind   <= RspWriteAck;
      out_rsp_q.status <= ack_error_q[answer_tracker] ? StatusBusError : StatusOk;
      out_rsp_q.tag    <= ack_tag_q[answer_tracker];
    end
  end

  assign rsp_valid_o        = out_valid_q && !out_held_q;
  assign rsp_sm_o           = out_sm_q;
  assign rsp_o              = out_rsp_q;
  assign held_valid_o       = out_valid_q && out_held_q;
  assign held_index_o       = out_held_index_q;
  assign held_sm_o          = out_sm_q;
  assign held_rsp_o         = out_rsp_q;

  // an answered atomic frees its mshr in a cycle without a free from t3
  assign free_slot          = first_slot(slot_answered_q);
  assign free_valid_o       = slot_answered_q != '0 && free_ok_i;
  assign free_index_o       = slot_mshr_q[free_slot];
  assign slot_release       = free_valid_o;
  assign slot_release_index = free_slot;

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= '0;
      slot_clear_q    <= '0;
      slot_sent_q     <= '0;
      slot_done_q     <= '0;
      slot_error_q    <= '0;
      slot_answered_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (slot_take && slot_offer == SlotIdWidth'(s)) begin
          slot_valid_q[s]    <= 1'b1;
          slot_clear_q[s]    <= 1'b0;
          slot_sent_q[s]     <= 1'b0;
          slot_done_q[s]     <= 1'b0;
          slot_error_q[s]    <= 1'b0;
          slot_answered_q[s] <= 1'b0;
        end else begin
          if (slot_valid_q[s] && check_slot_q == SlotIdWidth'(s) && !check_hit_i) begin
            slot_clear_q[s] <= 1'b1;
          end
          if (send_take && send_slot == SlotIdWidth'(s)) begin
            slot_sent_q[s] <= 1'b1;
          end
          if (done_match[s]) begin
            slot_done_q[s]  <= 1'b1;
            slot_error_q[s] <= amo_done_error_i;
          end
          if (out_accept && out_atomic_q && out_slot_q == SlotIdWidth'(s)) begin
            slot_answered_q[s] <= 1'b1;
          end
          if (free_valid_o && free_slot == SlotIdWidth'(s)) begin
            slot_valid_q[s]    <= 1'b0;
            slot_answered_q[s] <= 1'b0;
            slot_done_q[s]     <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (slot_take && slot_offer == SlotIdWidth'(s)) begin
        slot_mshr_q[s]    <= alloc_index_i;
        slot_addr_q[s]    <= {alloc_i.line, alloc_i.target.sector, alloc_i.target.offset};
        slot_op_q[s]      <= alloc_i.target.amo_op;
        slot_size_q[s]    <= alloc_i.target.amo_size;
        slot_operand_q[s] <= alloc_i.data[AmoOperandWidth-1:0];
        slot_compare_q[s] <= alloc_i.data[2*AmoOperandWidth-1:AmoOperandWidth];
        slot_sm_q[s]      <= alloc_i.target.sm;
        slot_tag_q[s]     <= alloc_i.target.tag;
      end
      if (done_match[s]) begin
        slot_data_q[s] <= amo_done_data_i;
      end
    end
  end

  // write-through acknowledges
  always_ff @(posedge clk_i) begin
    if (through_valid_i) begin
      ack_sm_q[through_i.tracker[TrackerIdWidth-1:0]]   <= through_i.sm;
      ack_tag_q[through_i.tracker[TrackerIdWidth-1:0]]  <= through_i.tag;
      ack_held_q[through_i.tracker[TrackerIdWidth-1:0]] <= through_i.held;
    end
  end

  assign release_index_o = first_tracker(ack_release_q);
  assign release_valid_o = ack_release_q != '0 && release_ok_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_hold_q    <= '0;
      ack_error_q   <= '0;
      ack_pending_q <= '0;
      ack_release_q <= '0;
    end else begin
      if (through_valid_i) begin
        ack_hold_q[through_i.tracker[TrackerIdWidth-1:0]] <= through_i.hold;
      end
      if (through_b_valid_i) begin
        ack_pending_q[through_b_index_i] <= 1'b1;
        ack_error_q[through_b_index_i]   <= through_b_error_i;
      end
      if (pick_ack) begin
        ack_pending_q[answer_tracker] <= 1'b0;
      end
      if (out_accept && !out_atomic_q) begin
        ack_release_q[out_tracker_q] <= 1'b1;
      end
      if (release_valid_o) begin
        ack_release_q[release_index_o] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // allocations take the offered slot
  a_slot_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_take |-> slot_offered && !slot_valid_q[slot_offer]);

  // one atomic per mshr index, and one completion for each atomic sent
  a_done_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_done_valid_i |-> $onehot(done_match));
  a_send_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      amo_valid_o && !amo_ready_i |=> amo_valid_o && $stable(
      amo_id_o
  ) && $stable(
      amo_addr_o
  ));

  // the slot count and the valid slots agree
  a_slot_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      slot_valid_q
  ) + int'(slot_free_count) == Slots);

  // a write-through is answered once, after its b response
  a_ack_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      through_b_valid_i |-> !ack_pending_q[through_b_index_i] && !ack_release_q[through_b_index_i]);
  a_ack_record_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      through_valid_i |-> !ack_pending_q[through_i.tracker[TrackerIdWidth-1:0]] &&
      !ack_release_q[through_i.tracker[TrackerIdWidth-1:0]]);

  // outputs hold until taken
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ) && $stable(
      rsp_sm_o
  ));
  a_held_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_o && !held_ready_i |=> held_valid_o && $stable(
      held_rsp_o
  ) && $stable(
      held_index_o
  ));
`endif

endmodule
