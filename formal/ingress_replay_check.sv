module ingress_replay_check
  import bxw_pkg::*;
  import bxw_formal_pkg::*;
#(
    localparam cfg_t Cfg = CfgFormal,
    localparam int unsigned Depth = Cfg.ReplayDepth,
    localparam int unsigned CountWidth = $clog2(Cfg.ReplayDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input op_t push_op_i,
    input logic unblock_i,
    input logic fill_end_i,
    input logic fill_error_i,
    input logic [LineAddrWidth-1:0] fill_end_line_i,
    input logic pop_i,
    input logic [LineAddrWidth-1:0] order_line_i,
    input logic [SeqWidth-1:0] order_seq_i,
    input logic [SmIdWidth-1:0] order_sm_i
);

  localparam int unsigned UnblockWindow = 4;
  localparam int unsigned IdWidth = $clog2(2 * Depth);
  localparam int unsigned Ids = 2 * Depth;
  localparam int unsigned LineBits = 2;

  logic head_valid;
  op_t head_op;
  logic order_match;
  logic [Depth-1:0] push_match;
  logic entry_valid[Depth];
  logic [LineAddrWidth-1:0] entry_line[Depth];
  logic [CountWidth-1:0] count;
  logic waiting;
  logic evict_waiting;
  logic slot_waiting;
  logic sm_waiting;

  // the hold queue of the ingress
  bxw_ingress_replay #(
      .Cfg              (Cfg),
      .UnblockWindow    (UnblockWindow),
      .ReleaseOrderWaits(1'b1),
      .FillWakes        (1'b1)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_i),
      .push_op_i        (push_op_i),
      .unblock_i        (unblock_i),
      .fill_end_i       (fill_end_i),
      .fill_error_i     (fill_error_i),
      .fill_end_line_i  (fill_end_line_i),
      .head_valid_o     (head_valid),
      .head_op_o        (head_op),
      .pop_i            (pop_i),
      .order_line_i     (order_line_i),
      .order_seq_i      (order_seq_i),
      .order_sm_i       (order_sm_i),
      .order_match_o    (order_match),
      .push_match_o     (push_match),
      .entry_valid_o    (entry_valid),
      .entry_line_o     (entry_line),
      .count_o          (count),
      .waiting_o        (waiting),
      .evict_waiting_o  (evict_waiting),
      .slot_waiting_o   (slot_waiting),
      .sm_waiting_o     (sm_waiting)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge clk_i) rst_ni == started_q);

  // reference queue, with the push order as sequence number
  logic [IdWidth-1:0] push_id_q;
  logic [IdWidth-1:0] pop_id_q;
  logic [CountWidth-1:0] held_q;
  logic [Ids-1:0] released_q;
  logic [LineBits-1:0] line_q[Ids];
  logic [ReqTagWidth-1:0] tag_q[Ids];
  replay_wait_e wait_q[Ids];
  logic sm_q[Ids];
  logic [Ids-1:0] held_ids;
  logic [Ids-1:0] push_orders;
  logic fill_wake;
  logic order_wake;
  logic wake;
  logic order_pending_q;
  logic [$clog2(UnblockWindow + 1)-1:0] window_q;
  logic push_released;
  logic push_deferred;
  logic [LineBits-1:0] expected_line;
  logic [ReqTagWidth-1:0] expected_tag;
  logic expected_released;
  logic expected_order_match;
  logic expected_waiting;
  logic expected_evict_waiting;
  logic expected_slot_waiting;
  logic expected_sm_waiting;

  // a store that waits for an sm, a credit or a fill, and an order wait, order only their own sm
  function automatic logic orders_sm(replay_wait_e reason, logic owner, logic [SmIdWidth-1:0] sm);
    return !(reason == WaitSm || reason == WaitCredit || reason == WaitFill || reason == WaitOrder) ||
        SmIdWidth'(owner) == sm;
  endfunction

  // ids still in the queue, and what they wait for
  always_comb begin
    fill_wake              = 1'b0;
    expected_order_match   = 1'b0;
    expected_waiting       = 1'b0;
    expected_evict_waiting = 1'b0;
    expected_slot_waiting  = 1'b0;
    expected_sm_waiting    = 1'b0;
    for (int unsigned id = 0; id < Ids; id++) begin
      held_ids[id] = 32'(IdWidth'(IdWidth'(id) - pop_id_q)) < 32'(held_q);
      push_orders[id] = held_ids[id] && push_op_i.line == LineAddrWidth'(line_q[id]) &&
          orders_sm(wait_q[id], sm_q[id], push_op_i.req.sm);
      if (held_ids[id]) begin
        if (wait_q[id] == WaitFill && fill_end_i &&
            fill_end_line_i == LineAddrWidth'(line_q[id])) begin
          fill_wake = 1'b1;
        end
        if (order_line_i == LineAddrWidth'(line_q[id]) && seq_older(SeqWidth'(id), order_seq_i) &&
            orders_sm(wait_q[id], sm_q[id], order_sm_i)) begin
          expected_order_match = 1'b1;
        end
        expected_waiting = expected_waiting || wait_q[id] == WaitMshr || wait_q[id] == WaitPool;
        expected_evict_waiting = expected_evict_waiting || wait_q[id] == WaitEvictJob;
        expected_slot_waiting = expected_slot_waiting || wait_q[id] == WaitEvictJob ||
            wait_q[id] == WaitReadHold;
        expected_sm_waiting = expected_sm_waiting || wait_q[id] == WaitSm;
      end
    end
  end

  // An op that waits for order alone is released at its push when nothing in the queue waits.
  // When only entries that do not order it wait, the queue wakes as soon as the oldest entry
  // waits, which is after the released entries that order it have left.
  assign order_wake = order_pending_q && held_q != '0 && !released_q[pop_id_q];
  assign wake = unblock_i || fill_wake || order_wake;
  assign push_released = wake || window_q != '0 ||
      (push_op_i.replay_wait == WaitOrder && (held_ids & ~released_q) == '0);
  assign push_deferred = push_op_i.replay_wait == WaitOrder && !push_released &&
      (push_orders & ~released_q) == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_id_q       <= '0;
      pop_id_q        <= '0;
      held_q          <= '0;
      released_q      <= '0;
      window_q        <= '0;
      order_pending_q <= 1'b0;
    end else begin
      push_id_q <= push_id_q + IdWidth'(push_i);
      pop_id_q  <= pop_id_q + IdWidth'(pop_i);
      held_q    <= held_q + CountWidth'(push_i) - CountWidth'(pop_i);
      window_q  <= unblock_i ? UnblockWindow : window_q - (window_q != '0);
      for (int unsigned id = 0; id < Ids; id++) begin
        if (push_i && push_id_q == IdWidth'(id)) begin
          released_q[id] <= push_released;
        end else if (wake) begin
          released_q[id] <= 1'b1;
        end
      end
      if (push_i && push_deferred) begin
        order_pending_q <= 1'b1;
      end else if (wake) begin
        order_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      line_q[push_id_q] <= push_op_i.line[LineBits-1:0];
      tag_q[push_id_q]  <= push_op_i.req.tag;
      wait_q[push_id_q] <= push_op_i.replay_wait;
      sm_q[push_id_q]   <= push_op_i.req.sm[0];
    end
  end

  always_comb begin
    expected_line     = '0;
    expected_tag      = '0;
    expected_released = 1'b0;
    for (int unsigned id = 0; id < Ids; id++) begin
      if (pop_id_q == IdWidth'(id)) begin
        expected_line     = line_q[id];
        expected_tag      = tag_q[id];
        expected_released = released_q[id];
      end
    end
  end

  // T3 pushes only with a free entry, so the queue never overflows
  a_push_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !push_i || 32'(held_q) < Depth);

  // the ingress arbiter takes only a released head
  a_pop_released :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || head_valid);

  // T3 holds the failed fill-done pass, so it pushes nothing in that cycle
  // the tag pipeline flags an error only on the pass that ends the fill
  a_error_with_end :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !fill_error_i || fill_end_i);

  a_fill_error_alone :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && fill_error_i));

  // an op that waits for a fill is sent back before the fill-done pass of its line reaches T3
  a_fill_wait_before_end :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(push_i && fill_end_i && push_op_i.replay_wait == WaitFill &&
        push_op_i.line == fill_end_line_i));

  // the sequence number labels the push; two bits of the line and one of the sm keep the
  // model small and still tell lines and sms apart
  a_push_label :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      push_op_i.seq == SeqWidth'(push_id_q) && push_op_i.line >> LineBits == '0 &&
      push_op_i.req.sm >> 1 == '0);

  // the waits that send an op to the hold queue
  a_hold_waits :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      push_op_i.replay_wait == WaitReadHold || push_op_i.replay_wait == WaitEvictJob ||
      push_op_i.replay_wait == WaitOrder || push_op_i.replay_wait == WaitSm ||
      push_op_i.replay_wait == WaitCredit || push_op_i.replay_wait == WaitFill);

  // entries leave in push order with the line and tag they came with
  a_pop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop_i || head_op.seq == SeqWidth'(pop_id_q) && head_op.line == LineAddrWidth'(expected_line) &&
      head_op.req.tag == expected_tag);

  // the count is the number pushed and not popped, so nothing is lost or duplicated
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == held_q);

  // the head is offered exactly when it was released at its push or by a wake since
  a_head_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid == (held_q != '0 && expected_released));

  // older entries of a line that order the sm of the op in T2
  a_order_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_match == expected_order_match);

  // entries that order the pushed op, one flag for each
  logic push_match_lines;

  always_comb begin
    push_match_lines = 1'b1;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (push_match[e] && !(entry_valid[e] && entry_line[e] == push_op_i.line)) begin
        push_match_lines = 1'b0;
      end
    end
  end

  a_push_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(push_match) == $countones(push_orders) && push_match_lines);

  a_class_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting == expected_waiting && evict_waiting == expected_evict_waiting &&
      slot_waiting == expected_slot_waiting && sm_waiting == expected_sm_waiting);

endmodule
