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
    input logic pop_i
);

  localparam int unsigned UnblockWindow = 4;
  localparam int unsigned IdWidth = $clog2(2 * Depth);
  localparam int unsigned Ids = 2 * Depth;
  localparam int unsigned LineBits = 2;

  logic head_valid;
  op_t head_op;
  logic entry_valid[Depth];
  logic [LineAddrWidth-1:0] entry_line[Depth];
  logic [SeqWidth-1:0] entry_seq[Depth];
  logic [CountWidth-1:0] count;
  logic waiting;
  logic evict_waiting;

  bxw_ingress_replay #(
      .Cfg      (Cfg),
      .FillWakes(1'b1)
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
      .entry_valid_o    (entry_valid),
      .entry_line_o     (entry_line),
      .entry_seq_o      (entry_seq),
      .count_o          (count),
      .waiting_o        (waiting),
      .evict_waiting_o  (evict_waiting)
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
  logic [Ids-1:0] fill_wait_q;
  logic [Ids-1:0] held_ids;
  logic fill_wake;
  logic [$clog2(UnblockWindow + 1)-1:0] window_q;
  logic push_released;
  logic [LineBits-1:0] expected_line;
  logic [ReqTagWidth-1:0] expected_tag;
  logic expected_released;

  // ids still in the queue, and a fill end that one of them waits for
  always_comb begin
    fill_wake = 1'b0;
    for (int unsigned id = 0; id < Ids; id++) begin
      held_ids[id] = 32'(IdWidth'(IdWidth'(id) - pop_id_q)) < 32'(held_q);
      if (held_ids[id] && fill_wait_q[id] && fill_end_i &&
          fill_end_line_i == LineAddrWidth'(line_q[id])) begin
        fill_wake = 1'b1;
      end
    end
  end

  assign push_released = unblock_i || fill_wake || window_q != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_id_q  <= '0;
      pop_id_q   <= '0;
      held_q     <= '0;
      released_q <= '0;
      window_q   <= '0;
    end else begin
      push_id_q <= push_id_q + IdWidth'(push_i);
      pop_id_q  <= pop_id_q + IdWidth'(pop_i);
      held_q    <= held_q + CountWidth'(push_i) - CountWidth'(pop_i);
      window_q  <= unblock_i ? UnblockWindow : window_q - (window_q != '0);
      for (int unsigned id = 0; id < Ids; id++) begin
        if (push_i && push_id_q == IdWidth'(id)) begin
          released_q[id] <= push_released;
        end else if (unblock_i || fill_wake) begin
          released_q[id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      line_q[push_id_q]      <= push_op_i.line[LineBits-1:0];
      tag_q[push_id_q]       <= push_op_i.req.tag;
      fill_wait_q[push_id_q] <= push_op_i.replay_wait == WaitFill;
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

  // the sequence number labels the push; two bits of the line keep the model small
  // and still tell the line of a fill end from the others
  a_push_label :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      push_op_i.seq == SeqWidth'(push_id_q) && push_op_i.line >> LineBits == '0);

  // entries leave in push order with the line and tag they came with
  a_pop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop_i || head_op.seq == SeqWidth'(pop_id_q) && head_op.line == LineAddrWidth'(expected_line) &&
      head_op.req.tag == expected_tag);

  // the count is the number pushed and not popped, so nothing is lost or duplicated
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == held_q);

  // the head is offered exactly when it was pushed within four cycles after an
  // unblock or has seen an unblock, or the end of a fill that an entry waited for, since
  a_head_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid == (held_q != '0 && expected_released));

endmodule
