module bxw_l1_port
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter type inv_t = bxw_pkg::inv_t,
    parameter type ack_t = bxw_pkg::ack_t
) (
    input logic clk_i,
    input logic rst_ni,

    // slice side of one port
    output logic                  req_valid_o,
    input  logic                  req_ready_i,
    output req_t                  req_o,
    input  logic                  rsp_valid_i,
    output logic                  rsp_ready_o,
    input  rsp_t                  rsp_i,
    input  logic                  inv_valid_i,
    input  inv_t                  inv_i,
    output logic                  inv_credit_o,
    output logic                  ack_valid_o,
    output ack_t                  ack_o,
    input  logic [EpochWidth-1:0] epoch_i,

    // request queue
    input  logic push_valid_i,
    input  req_t push_i,
    output logic slot_free_o,
    input  logic vf_valid_i,
    input  req_t vf_i,
    output logic vf_ready_o,

    // responses by tag range
    output logic                   fill_valid_o,
    output rsp_t                   fill_o,
    input  logic                   fill_ready_i,
    output logic                   store_rsp_valid_o,
    output rsp_t                   store_rsp_o,
    input  logic                   store_rsp_ready_i,
    output logic                   vf_done_o,
    output logic [ReqTagWidth-1:0] vf_done_tag_o,
    output logic                   read_seen_o,
    output logic [ReqTagWidth-1:0] read_seen_tag_o,

    // invalidation buffer
    output logic inv_head_valid_o,
    output inv_t inv_head_o,
    input  logic inv_take_i,
    input  logic inv_done_i,

    // epoch
    output logic [EpochWidth-1:0] epoch_o,
    output logic                  advance_o
);

  localparam int unsigned QueueCountWidth = $clog2(Cfg.PortQueueDepth + 1);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned InvPointerWidth = (Cfg.InvEntries > 1) ? $clog2(Cfg.InvEntries) : 1;
  localparam int unsigned InvCountWidth = $clog2(Cfg.InvEntries + 1);
  localparam int unsigned JobWidth = JobIdWidth;

  if (Cfg.PortQueueDepth == 0 || Cfg.InvEntries == 0) begin : gen_parameter_check
    $error("bxw_l1_port: PortQueueDepth and InvEntries must be at least 1");
  end

  typedef struct packed {
    tag_class_e tag_class;
    rsp_t       rsp;
  } held_rsp_t;

  logic                            queue_full;
  logic                            queue_empty;
  logic                            queue_pop;
  req_t                            queue_head;
  // occupancy is reserved at intake
  // verilator lint_off UNUSEDSIGNAL
  logic      [QueueCountWidth-1:0] queue_count;
  logic                            queue_almost_full;
  // verilator lint_on UNUSEDSIGNAL
  logic                            queue_push;
  logic                            pipe_valid;
  logic                            out_free;
  logic                            take_victim;
  logic                            take_pipe;
  logic                            bypass;
  logic                            victim_turn_q;
  logic                            out_valid_q;
  logic                            out_victim_q;
  req_t                            out_q;
  logic                            req_accept;

  held_rsp_t                       rsp_incoming;
  held_rsp_t                       rsp_head;
  logic                            rsp_empty;
  logic                            rsp_push;
  logic                            rsp_pop;
  logic      [ SkidCountWidth-1:0] rsp_count;
  logic      [ SkidCountWidth-1:0] rsp_count_next;
  logic                            rsp_ready_q;
  // the ready uses the count only
  // verilator lint_off UNUSEDSIGNAL
  logic                            rsp_full;
  logic                            rsp_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  inv_t                            inv_entries_q     [Cfg.InvEntries];
  logic      [InvPointerWidth-1:0] inv_write_q;
  logic      [InvPointerWidth-1:0] inv_take_q;
  logic      [InvPointerWidth-1:0] inv_done_q;
  logic      [  InvCountWidth-1:0] inv_stored_q;
  logic      [  InvCountWidth-1:0] inv_waiting_q;
  logic                            inv_write;
  logic      [InvPointerWidth-1:0] inv_write_next;
  logic      [InvPointerWidth-1:0] inv_take_next;
  logic      [InvPointerWidth-1:0] inv_done_next;
  logic                            ack_valid_q;
  logic      [       JobWidth-1:0] ack_job_q;
  logic      [       JobWidth-1:0] done_job;
  logic                            credit_q;

  logic      [     EpochWidth-1:0] epoch_q;
  logic                            advance_q;

  // request queue
  bxw_fifo #(
      .T    (req_t),
      .Depth(Cfg.PortQueueDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (queue_push),
      .data_i       (push_i),
      .full_o       (queue_full),
      .pop_i        (queue_pop),
      .data_o       (queue_head),
      .empty_o      (queue_empty),
      .count_o      (queue_count),
      .almost_full_o(queue_almost_full)
  );

  // slice request port
  // The request port is driven from a register to keep the slice request off
  // the paths through the queue head and victim choice. A pipeline request
  // that finds the queue empty and the register free is written straight into
  // the register, so it leaves in the cycle after its push, as from the queue.
  assign pipe_valid = !queue_empty || push_valid_i;
  assign out_free = !out_valid_q || req_ready_i;
  assign take_victim = out_free && vf_valid_i && (!pipe_valid || victim_turn_q);
  assign take_pipe = out_free && pipe_valid && !take_victim;
  assign bypass = take_pipe && queue_empty;
  assign queue_push = push_valid_i && !bypass;
  assign queue_pop = take_pipe && !queue_empty;
  assign vf_ready_o = take_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_victim_q  <= 1'b0;
      victim_turn_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= take_victim || take_pipe;
      out_victim_q <= take_victim;
      if (take_victim || take_pipe) begin
        victim_turn_q <= !take_victim;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_victim) begin
      out_q <= vf_i;
    end else if (queue_pop) begin
      out_q <= queue_head;
    end else if (bypass) begin
      out_q <= push_i;
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_o       = out_q;
  assign req_accept  = req_valid_o && req_ready_i;

  // a queue slot counts until its request is taken by the slice
  assign slot_free_o = req_accept && !out_victim_q;

  // response skid buffer
  // The ready is a flop set from the count after this cycle's push and pop,
  // so it stays low in reset and never depends on a slice output.
  always_comb begin
    rsp_incoming.tag_class = tag_class(Cfg, rsp_i.tag);
    rsp_incoming.rsp       = rsp_i;
  end

  assign rsp_push       = rsp_valid_i && rsp_ready_o;
  assign rsp_count_next = rsp_count + SkidCountWidth'(rsp_push) - SkidCountWidth'(rsp_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
    end else begin
      rsp_ready_q <= (32'(rsp_count_next) < SkidDepth);
    end
  end

  assign rsp_ready_o = rsp_ready_q;

  bxw_fifo #(
      .T    (held_rsp_t),
      .Depth(SkidDepth)
  ) u_rsp_skid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (rsp_push),
      .data_i       (rsp_incoming),
      .full_o       (rsp_full),
      .pop_i        (rsp_pop),
      .data_o       (rsp_head),
      .empty_o      (rsp_empty),
      .count_o      (rsp_count),
      .almost_full_o(rsp_almost_full)
  );

  // routing by tag range
  assign fill_valid_o = !rsp_empty && (rsp_head.tag_class == TagMiss);
  assign fill_o = rsp_head.rsp;
  assign store_rsp_valid_o = !rsp_empty && (rsp_head.tag_class == TagStore);
  assign store_rsp_o = rsp_head.rsp;
  assign vf_done_o = !rsp_empty && (rsp_head.tag_class == TagVictim);
  assign vf_done_tag_o = rsp_head.rsp.tag;

  // A read response is reported as it enters the skid buffer, because the
  // miss unit may take it many cycles later and no load may merge into a read
  // that has had its response.
  assign read_seen_o = rsp_push && (rsp_incoming.tag_class == TagMiss);
  assign read_seen_tag_o = rsp_i.tag;

  // a tag outside every range is dropped to keep the port moving
  assign rsp_pop = (fill_valid_o && fill_ready_i) ||
                   (store_rsp_valid_o && store_rsp_ready_i) ||
                   vf_done_o ||
                   (!rsp_empty && (rsp_head.tag_class == TagNone));

  // invalidation buffer
  assign inv_write_next = (32'(inv_write_q) == Cfg.InvEntries - 1) ? '0 : inv_write_q + 1'b1;
  assign inv_take_next = (32'(inv_take_q) == Cfg.InvEntries - 1) ? '0 : inv_take_q + 1'b1;
  assign inv_done_next = (32'(inv_done_q) == Cfg.InvEntries - 1) ? '0 : inv_done_q + 1'b1;
  assign inv_write = inv_valid_i && (32'(inv_stored_q) < Cfg.InvEntries);
  assign inv_head_valid_o = (inv_waiting_q != '0);
  assign inv_head_o = inv_entries_q[inv_take_q];
  assign done_job = JobWidth'(inv_entries_q[inv_done_q].job);

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Cfg.InvEntries; entry++) begin
      if (inv_write && (32'(inv_write_q) == entry)) begin
        inv_entries_q[entry] <= inv_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_write_q   <= '0;
      inv_take_q    <= '0;
      inv_done_q    <= '0;
      inv_stored_q  <= '0;
      inv_waiting_q <= '0;
    end else begin
      if (inv_write) begin
        inv_write_q <= inv_write_next;
      end
      if (inv_take_i) begin
        inv_take_q <= inv_take_next;
      end
      if (inv_done_i) begin
        inv_done_q <= inv_done_next;
      end
      inv_stored_q  <= inv_stored_q + InvCountWidth'(inv_write) - InvCountWidth'(inv_done_i);
      inv_waiting_q <= inv_waiting_q + InvCountWidth'(inv_write) - InvCountWidth'(inv_take_i);
    end
  end

  // acknowledge and credit
  // The slot frees with the acknowledge, and its credit follows one cycle
  // later, so the slice can never send into a slot still in use.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_job_q   <= '0;
      credit_q    <= 1'b0;
    end else begin
      ack_valid_q <= inv_done_i;
      if (inv_done_i) begin
        ack_job_q <= done_job;
      end
      credit_q <= ack_valid_q;
    end
  end

  always_comb begin
    ack_o     = '0;
    ack_o.job = ack_job_q;
  end

  assign ack_valid_o  = ack_valid_q;
  assign inv_credit_o = credit_q;

  // epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= '0;
      advance_q <= 1'b0;
    end else begin
      epoch_q   <= epoch_i;
      advance_q <= (epoch_i != epoch_q);
    end
  end

  assign epoch_o   = epoch_q;
  assign advance_o = advance_q;

`ifndef SYNTHESIS
  localparam int unsigned ReqWidth = $bits(req_t);
  localparam int unsigned RspWidth = $bits(rsp_t);
  localparam int unsigned InvWidth = $bits(inv_t);

  logic                     req_stalled_q;
  logic [     ReqWidth-1:0] req_stalled_bits_q;
  logic                     victim_stalled_q;
  logic [     ReqWidth-1:0] victim_stalled_bits_q;
  logic                     fill_stalled_q;
  logic                     store_stalled_q;
  logic [     RspWidth-1:0] rsp_stalled_bits_q;
  logic                     head_stalled_q;
  logic [     InvWidth-1:0] head_stalled_bits_q;
  logic [InvCountWidth-1:0] inv_taken;
  logic [InvCountWidth+1:0] credits_owed_q;

  assign inv_taken = inv_stored_q - inv_waiting_q;

  // Previous cycles are kept in registers rather than $past, because a bench
  // holds one port per slice and Verilator 5.052 shares hidden past values
  // between instances of a property in a generate loop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_stalled_q    <= 1'b0;
      victim_stalled_q <= 1'b0;
      fill_stalled_q   <= 1'b0;
      store_stalled_q  <= 1'b0;
      head_stalled_q   <= 1'b0;
      credits_owed_q   <= '0;
    end else begin
      req_stalled_q <= req_valid_o && !req_ready_i;
      victim_stalled_q <= vf_valid_i && !vf_ready_o;
      fill_stalled_q <= fill_valid_o && !fill_ready_i;
      store_stalled_q <= store_rsp_valid_o && !store_rsp_ready_i;
      head_stalled_q <= inv_head_valid_o && !inv_take_i;
      credits_owed_q   <= credits_owed_q + (InvCountWidth + 2)'(inv_valid_i) -
          (InvCountWidth + 2)'(inv_credit_o);
    end
  end

  always_ff @(posedge clk_i) begin
    req_stalled_bits_q    <= ReqWidth'(req_o);
    victim_stalled_bits_q <= ReqWidth'(vf_i);
    rsp_stalled_bits_q    <= RspWidth'(rsp_head.rsp);
    head_stalled_bits_q   <= InvWidth'(inv_head_o);
  end

  response_skid_never_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ready_o |-> !rsp_full)
  else $error("bxw_l1_port: response ready with a full skid buffer");

  // request queue
  queue_never_full_at_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> !queue_full)
  else $error("bxw_l1_port: push into a full request queue");

  request_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_stalled_q |-> req_valid_o && (ReqWidth'(req_o) == req_stalled_bits_q))
  else $error("bxw_l1_port: slice request withdrawn or changed before it was taken");

  victim_fill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   victim_stalled_q |-> vf_valid_i && (ReqWidth'(vf_i) == victim_stalled_bits_q))
  else $error("bxw_l1_port: victim fill withdrawn or changed before it was taken");

  victim_fill_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vf_valid_i |-> vf_i.kind == ReqVictimFill)
  else $error("bxw_l1_port: victim fill input of another kind");

  // responses
  fill_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_stalled_q |-> fill_valid_o && (RspWidth'(fill_o) == rsp_stalled_bits_q))
  else $error("bxw_l1_port: read response withdrawn or changed before it was taken");

  store_rsp_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_stalled_q |->
                   store_rsp_valid_o && (RspWidth'(store_rsp_o) == rsp_stalled_bits_q))
  else $error("bxw_l1_port: store response withdrawn or changed before it was taken");

  response_tag_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_push |-> rsp_incoming.tag_class != TagNone)
  else $error("bxw_l1_port: response tag %0d outside every range", $sampled(rsp_i.tag));

  response_kind_matches_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |->
                   ((rsp_incoming.tag_class == TagMiss) == (rsp_i.kind == RspReadData)) &&
                   ((rsp_incoming.tag_class == TagVictim) == (rsp_i.kind == RspVictimAck)))
  else
    $error("bxw_l1_port: response kind %0d for tag %0d", $sampled(rsp_i.kind), $sampled(rsp_i.tag));

  // invalidations
  invalidation_buffer_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inv_valid_i |-> 32'(inv_stored_q) < Cfg.InvEntries)
  else $error("bxw_l1_port: invalidation arrived at a full buffer");

  take_only_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_take_i |-> inv_head_valid_o)
  else $error("bxw_l1_port: invalidation taken from an empty buffer");

  inv_head_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_stalled_q |->
                   inv_head_valid_o && (InvWidth'(inv_head_o) == head_stalled_bits_q))
  else $error("bxw_l1_port: buffered invalidation withdrawn or changed before it was taken");

  done_only_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_done_i |-> inv_taken != '0)
  else $error("bxw_l1_port: invalidation done with none in the pipeline");

  invalidation_counts_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (inv_waiting_q <= inv_stored_q) && (32'(inv_stored_q) <= Cfg.InvEntries))
  else $error("bxw_l1_port: invalidation buffer counts out of range");

  credits_within_received :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_credit_o |-> credits_owed_q != '0)
  else $error("bxw_l1_port: credit returned beyond the invalidations received");

  credits_owed_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_owed_q) <= Cfg.InvEntries)
  else $error("bxw_l1_port: %0d credits owed", $sampled(credits_owed_q));

  // every buffered invalidation is still owed its credit
  buffer_within_credits_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inv_stored_q) <= 32'(credits_owed_q))
  else $error("bxw_l1_port: buffer holds more invalidations than credits owed");
`endif

endmodule
