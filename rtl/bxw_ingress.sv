module bxw_ingress
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    localparam int unsigned CreditReturnWidth = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // sm requests
    input  logic req_valid_i[Cfg.NumSm],
    output logic req_ready_o[Cfg.NumSm],
    input  req_t req_i      [Cfg.NumSm],

    // issue to the tag pipeline
    output logic issue_valid_o,
    output op_t  issue_op_o,
    input  logic issue_ready_i,

    // results from t3
    input  logic                         replay_valid_i,
    input  op_t                          replay_op_i,
    input  logic                         retire_i,
    input  logic [CreditReturnWidth-1:0] credit_return_i,
    input  logic                         credit_take_i,
    output logic                         credit_ok_o,
    input  logic                         fill_end_i,
    input  logic                         fill_error_i,
    input  logic [    LineAddrWidth-1:0] fill_end_line_i,

    // replay queue contents
    input  logic [LineAddrWidth-1:0] order_line_i,
    input  logic [     SeqWidth-1:0] order_seq_i,
    input  logic [    SmIdWidth-1:0] order_sm_i,
    output logic                     order_match_o,
    output logic                     replay_waiting_o,
    output logic                     evict_waiting_o,
    output logic                     hold_sm_waiting_o,

    input logic                             init_done_i,
    input logic                             unblock_i,
    input logic [pool_count_width(Cfg)-1:0] pool_release_i,
    input logic                             hold_release_i,
    input logic                             sm_unblock_i
);

  // eight sms share one group register, which splits the 32-way choice into
  // an 8-way stage per group and a group stage in front of the t0 register
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (Cfg.NumSm + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupIndexWidth = (Groups > 1) ? $clog2(Groups) : 1;
  // longer than a full round-robin turn across both stages
  localparam int unsigned AgeEscapeCycles = 64;
  localparam int unsigned HazardLineBits = 16;
  // cycles after a wake in which a pushed entry is written released, for a T3 decision that saw
  // the state before the event
  localparam int unsigned UnblockWindow = 4;
  localparam int unsigned WindowWidth = $clog2(UnblockWindow + 1);
  localparam int unsigned SharedDepth = Cfg.ReplayDepth;
  localparam int unsigned HoldDepth = hold_entries(Cfg);
  localparam int unsigned LiveWidth = $clog2(SmLiveOps + 1);
  localparam int unsigned SmIndexWidth = $clog2(Cfg.NumSm);
  localparam int unsigned ReplayCountWidth = $clog2(SharedDepth + 1);
  localparam int unsigned HoldCountWidth = $clog2(HoldDepth + 1);
  localparam int unsigned PendingWidth = ReplayCountWidth + 1;
  localparam int unsigned CreditWidth = $clog2(Cfg.IssueCredits + 1);
  localparam int unsigned CreditSumWidth = CreditWidth > CreditReturnWidth ? CreditWidth + 1 : CreditReturnWidth + 1;
  localparam int unsigned ReqWidth = $bits(req_t);

  // from_hold is read by the waiter checks only
  typedef struct packed {
    logic                    from_hold;
    logic                    sm_wait;
    logic                    pool_wake;
    logic [SmIndexWidth-1:0] sm;
  } flight_t;

  logic                        intake_enable_q;

  logic [          Groups-1:0] winner_valid;
  logic [          Groups-1:0] winner_ready;
  req_t                        winner_req          [     Groups];
  logic [   MaxSetIdWidth-1:0] winner_set          [     Groups];
  logic [          Groups-1:0] winner_aged;

  logic                        replay_head_valid;
  op_t                         replay_head_op;
  logic [ReplayCountWidth-1:0] replay_count;

  logic                        shared_push;
  logic                        shared_head_valid;
  op_t                         shared_head_op;
  logic                        shared_pop;
  logic                        shared_waiting;
  logic                        shared_evicts;
  logic                        hold_push;
  logic                        pool_return;
  logic                        hold_wait;
  logic [       HoldDepth-1:0] hold_push_match;
  logic                        shared_order_match;
  logic                        hold_order_match;
  logic [       Cfg.NumSm-1:0] sm_full_q;
  logic [       Cfg.NumSm-1:0] sm_pop;
  logic                        hold_head_valid;
  op_t                         hold_head_op;
  logic                        hold_pop;
  logic [  HoldCountWidth-1:0] hold_count;
  logic                        hold_waiting;
  logic                        hold_evicts;
  logic                        hold_slot_waits;
  logic                        hold_sm_waits;
  logic                        hold_wake;
  logic                        shared_valid        [SharedDepth];
  logic [   LineAddrWidth-1:0] shared_line         [SharedDepth];

  logic [ReplayCountWidth-1:0] in_flight_q;
  logic                        new_issue_ok;
  logic [          Groups-1:0] group_candidates;
  logic [          Groups-1:0] group_request;
  logic [          Groups-1:0] group_grant;
  // the one-hot grant drives the selects, the index is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [ GroupIndexWidth-1:0] group_grant_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                        t0_load;
  logic                        take_replay;
  logic                        take_new;
  op_t                         new_op;
  op_t                         reissue_op;
  req_t                        new_req;
  logic [        ReqWidth-1:0] new_req_bits;
  logic [   MaxSetIdWidth-1:0] new_set;

  logic                        issue_valid_q;
  op_t                         issue_op_q;
  logic [        SeqWidth-1:0] seq_q;

  logic [     CreditWidth-1:0] credit_count_q;
  logic                        credit_wake;
  logic                        slot_push;
  logic                        slot_late;
  logic                        slot_late_q;
  logic                        slot_wake;
  logic [     WindowWidth-1:0] slot_window_q;
  logic [ReplayCountWidth-1:0] sm_wait_flight_q;
  logic [ReplayCountWidth-1:0] sm_wait_flight_up;
  logic [ReplayCountWidth-1:0] sm_wait_flight_down;
  logic [ReplayCountWidth-1:0] in_flight_up;
  logic [ReplayCountWidth-1:0] in_flight_down;

  // intake opens one cycle after the tag ram walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_enable_q <= 1'b0;
    end else begin
      intake_enable_q <= init_done_i;
    end
  end

  // sm queues and group arbitration
  for (genvar g = 0; g < Groups; g++) begin : gen_group
    localparam int unsigned FirstSm = g * GroupSize;
    localparam int unsigned Members =
        (Cfg.NumSm - FirstSm < GroupSize) ? Cfg.NumSm - FirstSm : GroupSize;

    logic member_valid[Members];
    logic member_ready[Members];
    req_t member_req  [Members];

    for (genvar m = 0; m < Members; m++) begin : gen_member
      assign member_valid[m]        = req_valid_i[FirstSm+m];
      assign member_req[m]          = req_i[FirstSm+m];
      assign req_ready_o[FirstSm+m] = member_ready[m];
    end

    bxw_ingress_group #(
        .Cfg            (Cfg),
        .req_t          (req_t),
        .Members        (Members),
        .FirstSm        (FirstSm),
        .AgeEscapeCycles(AgeEscapeCycles),
        .HazardLineBits (HazardLineBits),
        .HazardEntries  (SharedDepth)
    ) u_group (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .intake_enable_i     (intake_enable_q),
        .req_valid_i         (member_valid),
        .req_ready_o         (member_ready),
        .req_i               (member_req),
        .sm_full_i           (sm_full_q[FirstSm+:Members]),
        .pop_o               (sm_pop[FirstSm+:Members]),
        .replay_entry_valid_i(shared_valid),
        .replay_entry_line_i (shared_line),
        .winner_valid_o      (winner_valid[g]),
        .winner_ready_i      (winner_ready[g]),
        .winner_req_o        (winner_req[g]),
        .winner_set_o        (winner_set[g]),
        .winner_aged_o       (winner_aged[g])
    );
  end

  // operations in flight, oldest first
  flight_t flight_push;
  flight_t flight_data;
  flight_t flight_head;
  logic flight_empty;
  // occupancy is kept by in_flight_q
  // verilator lint_off UNUSEDSIGNAL
  logic flight_full;
  logic [ReplayCountWidth-1:0] flight_count;
  logic flight_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  // replay queues
  // A request that waits for a read slot, an eviction job, an issue credit, a blocked sm or a
  // fill, or for an older request in the hold queue, goes to the hold queue. Only a released read
  // slot or eviction job, a returned credit, an sm that is no longer blocked or the end of a fill
  // that an entry waits for opens it. Waiting requests stay live, and an sm takes no request from
  // its port while SmLiveOps of its requests are live, so its waiters always fit in its share of
  // the hold queue.
  assign hold_wait =
      replay_op_i.replay_wait inside {WaitReadHold, WaitEvictJob, WaitSm, WaitCredit, WaitFill} ||
      (replay_op_i.replay_wait == WaitOrder && hold_push_match != '0);
  assign hold_push = replay_valid_i && hold_wait;
  assign shared_push = replay_valid_i && !hold_wait;

  // A store woken for a freed pool entry that is sent back for another reason has left the entry
  // free, so its wake goes to the next store that waits for the pool.
  assign pool_return = retire_i && flight_head.pool_wake && replay_valid_i &&
      replay_op_i.replay_wait != WaitPool;

  // Live requests of each sm, taken from its port queue and not yet through T3 for the last time.
  for (genvar sm = 0; sm < Cfg.NumSm; sm++) begin : gen_sm_live
    logic done;
    logic [LiveWidth-1:0] live_q;
    logic [LiveWidth-1:0] live_up;
    logic [LiveWidth-1:0] live_down;
    logic [LiveWidth-1:0] live_next;
    logic full_next;

    assign done = retire_i && !replay_valid_i && flight_head.sm == SmIndexWidth'(sm);
    assign live_up = live_q + 1'b1;
    assign live_down = live_q - 1'b1;

    // both steps and their full flags are ready before the pop and the retire select them
    always_comb begin
      live_next = live_q;
      full_next = 32'(live_q) >= SmLiveOps;
      if (sm_pop[sm] && !done) begin
        live_next = live_up;
        full_next = 32'(live_up) >= SmLiveOps;
      end else if (done && !sm_pop[sm]) begin
        live_next = live_down;
        full_next = 32'(live_down) >= SmLiveOps;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= '0;
        sm_full_q[sm] <= 1'b0;
      end else begin
        live_q <= live_next;
        sm_full_q[sm] <= full_next;
      end
    end
  end

  // operations in flight leave t3 in issue order
  always_comb begin
    flight_push = '0;
    flight_push.from_hold = take_replay && !shared_head_valid;
    flight_push.sm_wait = take_replay && !shared_head_valid && hold_head_op.replay_wait == WaitSm;
    flight_push.pool_wake = take_replay && shared_head_valid &&
        shared_head_op.replay_wait == WaitPool;
    flight_push.sm        = take_replay ? replay_head_op.req.sm[SmIndexWidth-1:0] :
        new_req.sm[SmIndexWidth-1:0];
  end

  bxw_fifo #(
      .T    (flight_t),
      .Depth(SharedDepth)
  ) u_flight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (take_replay || take_new),
      .data_i       (flight_push),
      .full_o       (flight_full),
      .pop_i        (retire_i),
      .data_o       (flight_data),
      .empty_o      (flight_empty),
      .count_o      (flight_count),
      .almost_full_o(flight_almost_full)
  );

  // The record of an empty fifo has never been written. It is masked, so that no count of an sm
  // follows unwritten bits, which synthesis would carry as unknown from power-up.
  assign flight_head = flight_empty ? '0 : flight_data;

  // verilator lint_off PINCONNECTEMPTY
  bxw_ingress_replay #(
      .Cfg           (Cfg),
      .Depth         (SharedDepth),
      .UnblockWindow (UnblockWindow),
      .CountPoolWakes(1'b1)
  ) u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (shared_push),
      .push_op_i      (replay_op_i),
      .unblock_i      (unblock_i),
      .pool_release_i (pool_release_i),
      .pool_return_i  (pool_return),
      .fill_end_i     (fill_end_i),
      .fill_error_i   (fill_error_i),
      .fill_end_line_i(fill_end_line_i),
      .head_valid_o   (shared_head_valid),
      .head_op_o      (shared_head_op),
      .pop_i          (shared_pop),
      .order_line_i   (order_line_i),
      .order_seq_i    (order_seq_i),
      .order_sm_i     (order_sm_i),
      .order_match_o  (shared_order_match),
      .push_match_o   (),
      .entry_valid_o  (shared_valid),
      .entry_line_o   (shared_line),
      .count_o        (replay_count),
      .waiting_o      (shared_waiting),
      .evict_waiting_o(shared_evicts),
      .slot_waiting_o (),
      .sm_waiting_o   ()
  );

  bxw_ingress_replay #(
      .Cfg              (Cfg),
      .Depth            (HoldDepth),
      .UnblockWindow    (UnblockWindow),
      .ReleaseOrderWaits(1'b1),
      .FillWakes        (1'b1)
  ) u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (hold_push),
      .push_op_i      (replay_op_i),
      .unblock_i      (hold_wake),
      .pool_release_i ('0),
      .pool_return_i  (1'b0),
      .fill_end_i     (fill_end_i),
      .fill_error_i   (fill_error_i),
      .fill_end_line_i(fill_end_line_i),
      .head_valid_o   (hold_head_valid),
      .head_op_o      (hold_head_op),
      .pop_i          (hold_pop),
      .order_line_i   (order_line_i),
      .order_seq_i    (order_seq_i),
      .order_sm_i     (order_sm_i),
      .order_match_o  (hold_order_match),
      .push_match_o   (hold_push_match),
      .entry_valid_o  (),
      .entry_line_o   (),
      .count_o        (hold_count),
      .waiting_o      (hold_waiting),
      .evict_waiting_o(hold_evicts),
      .slot_waiting_o (hold_slot_waits),
      .sm_waiting_o   (hold_sm_waits)
  );
  // verilator lint_on PINCONNECTEMPTY

  // older entries of the line of the op in T2, which the tag pipeline sends back for order
  assign order_match_o = shared_order_match || hold_order_match;

  assign replay_waiting_o = shared_waiting || hold_waiting;
  assign evict_waiting_o = shared_evicts || hold_evicts;

  // WaitSm ops on their way from the hold queue to T3 still count as waiting, so that no new
  // store takes the tokens that they wait for while they are out of the queue
  assign sm_wait_flight_up = sm_wait_flight_q + 1'b1;
  assign sm_wait_flight_down = sm_wait_flight_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sm_wait_flight_q <= '0;
    end else if (flight_push.sm_wait && !(retire_i && flight_head.sm_wait)) begin
      sm_wait_flight_q <= sm_wait_flight_up;
    end else if (retire_i && flight_head.sm_wait && !flight_push.sm_wait) begin
      sm_wait_flight_q <= sm_wait_flight_down;
    end
  end

  assign hold_sm_waiting_o = hold_sm_waits || sm_wait_flight_q != '0;

  // the shared head leaves first, and a hold entry leaves only while the shared queue could
  // take it back
  assign replay_head_valid = shared_head_valid || (hold_head_valid && new_issue_ok);
  assign replay_head_op = shared_head_valid ? shared_head_op : hold_head_op;
  assign shared_pop = take_replay && shared_head_valid;
  assign hold_pop = take_replay && !shared_head_valid;

  // a new request enters only while the free replay entries cover every
  // operation between t0 and t3 and itself; a leaving replay moves its own
  // entry into flight and needs no check
  assign new_issue_ok = (PendingWidth'(replay_count) + PendingWidth'(in_flight_q)) <
      PendingWidth'(SharedDepth);

  // group stage, replays first
  assign group_candidates = winner_valid & {Groups{new_issue_ok}};
  assign group_request = ((group_candidates & winner_aged) != '0) ?
      (group_candidates & winner_aged) : group_candidates;

  bxw_rr_arb #(
      .Requesters(Groups)
  ) u_group_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (group_request),
      .grant_o      (group_grant),
      .grant_index_o(group_grant_index),
      .advance_i    (take_new)
  );

  assign t0_load = !issue_valid_q || issue_ready_i;
  assign take_replay = t0_load && replay_head_valid;
  assign take_new = t0_load && !replay_head_valid && (group_request != '0);
  assign winner_ready = group_grant & {Groups{take_new}};

  // one-hot winner select
  always_comb begin
    new_req_bits = '0;
    new_set      = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      new_req_bits = new_req_bits | ({ReqWidth{group_grant[g]}} & ReqWidth'(winner_req[g]));
      new_set      = new_set | ({MaxSetIdWidth{group_grant[g]}} & winner_set[g]);
    end
  end

  always_comb begin
    new_req        = req_t'(new_req_bits);
    new_op         = '0;
    new_op.src     = SrcNew;
    new_op.op_type = OpRequest;
    new_op.req     = new_req;
    new_op.line    = new_req.addr[AddrWidth-1:LineOffsetWidth];
    new_op.set     = new_set;
    new_op.seq     = seq_q;

    reissue_op     = replay_head_op;
    reissue_op.src = SrcReplay;
  end

  // t0 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      seq_q         <= '0;
    end else begin
      if (t0_load) begin
        issue_valid_q <= take_replay || take_new;
      end
      if (take_new) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_replay) begin
      issue_op_q <= fill_end_mark(reissue_op, fill_end_i, fill_error_i, fill_end_line_i);
    end else if (take_new) begin
      issue_op_q <= new_op;
    end else if (fill_end_i) begin
      issue_op_q <= fill_end_mark(issue_op_q, 1'b1, fill_error_i, fill_end_line_i);
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_op_o    = issue_op_q;

  // operations between t0 and t3
  assign in_flight_up   = in_flight_q + 1'b1;
  assign in_flight_down = in_flight_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if ((take_replay || take_new) && !retire_i) begin
      in_flight_q <= in_flight_up;
    end else if (retire_i && !(take_replay || take_new)) begin
      in_flight_q <= in_flight_down;
    end
  end

  // Issue credits are taken at T3 alone, at most one per cycle, so the registered count is
  // exact there. A store sent back for want of a credit saw the count at zero, and the count
  // stays at zero until the next return, which therefore wakes the hold queue.
  assign credit_ok_o = credit_count_q != '0;
  assign credit_wake = credit_count_q == '0 && credit_return_i != '0;

  // A freed read slot or eviction job wakes the hold queue only while an entry waits for one. An
  // entry pushed in the cycle of a release that found none, or in the window after it, may have
  // missed that release at T3, so it wakes the queue in the next cycle.
  assign slot_push = replay_valid_i && replay_op_i.replay_wait inside {WaitReadHold, WaitEvictJob};
  assign slot_late = slot_push && ((hold_release_i && !hold_slot_waits) || slot_window_q != '0);
  assign slot_wake = (hold_release_i && hold_slot_waits) || slot_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_window_q <= '0;
      slot_late_q   <= 1'b0;
    end else begin
      slot_late_q <= slot_late;
      if ((hold_release_i && hold_slot_waits) || slot_late) begin
        slot_window_q <= '0;
      end else if (hold_release_i) begin
        slot_window_q <= WindowWidth'(UnblockWindow);
      end else if (slot_window_q != '0) begin
        slot_window_q <= slot_window_q - 1'b1;
      end
    end
  end

  assign hold_wake = slot_wake || sm_unblock_i || credit_wake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_count_q <= CreditWidth'(Cfg.IssueCredits);
    end else begin
      credit_count_q <= CreditWidth'(CreditSumWidth'(credit_count_q) -
                                     CreditSumWidth'(credit_take_i) +
                                     CreditSumWidth'(credit_return_i));
    end
  end

`ifndef SYNTHESIS
  logic issue_stalled;

  assign issue_stalled = issue_valid_o && !issue_ready_i;

  issue_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_stalled |=> issue_valid_o)
  else $error("bxw_ingress: issued operation withdrawn before it was taken");

  // the end of a fill may mark the waiting operation, and nothing else changes
  op_t issue_op_marked;

  assign issue_op_marked = fill_end_mark(issue_op_o, fill_end_i, fill_error_i, fill_end_line_i);

  issue_stable_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_stalled |=> issue_op_o == $past(
      issue_op_marked
  ))
  else $error("bxw_ingress: issued operation changed before it was taken");

  replays_leave_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_new |-> !replay_head_valid)
  else $error("bxw_ingress: new request issued ahead of a released replay");

  replay_space_covers_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(replay_count) + 32'(in_flight_q)) <= SharedDepth)
  else $error("bxw_ingress: replay entries and operations in flight exceed the queue");

  // every sm keeps at most SmLiveOps requests live, so the hold queue never fills
  hold_push_finds_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_push |-> 32'(hold_count) < HoldDepth)
  else $error("bxw_ingress: hold queue full at a push");

  hold_leaves_with_shared_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_pop |-> new_issue_ok)
  else $error("bxw_ingress: hold entry left without a shared entry to come back to");

  // Waiting requests of each sm, in the hold queue or back in flight from it. Every one of them
  // is live, which is what bounds the hold queue.
  logic hold_owner;

  assign hold_owner = retire_i && flight_head.from_hold;

  for (genvar sm = 0; sm < Cfg.NumSm; sm++) begin : gen_waiter_checks
    logic enter;
    logic leave;
    logic [HoldCountWidth-1:0] waiters_q;

    assign enter = hold_push && !hold_owner &&
        replay_op_i.req.sm[SmIndexWidth-1:0] == SmIndexWidth'(sm);
    assign leave = hold_owner && !hold_push && flight_head.sm == SmIndexWidth'(sm);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiters_q <= '0;
      end else if (enter) begin
        waiters_q <= waiters_q + 1'b1;
      end else if (leave) begin
        waiters_q <= waiters_q - 1'b1;
      end
    end

    waiters_never_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(leave && waiters_q == '0) && !(enter && 32'(waiters_q) == HoldDepth))
    else $error("bxw_ingress: waiting request count of sm %0d wrapped", sm);

    live_within_places :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(gen_sm_live[sm].live_q) <= SmLiveOps &&
                     !(gen_sm_live[sm].done && gen_sm_live[sm].live_q == '0))
    else $error("bxw_ingress: live request count of sm %0d out of range", sm);

    waiters_are_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(waiters_q) <= 32'(gen_sm_live[sm].live_q))
    else $error("bxw_ingress: sm %0d has more waiting than live requests", sm);
  end

  hold_owner_is_replayed_sm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (hold_owner && replay_valid_i) |->
                   replay_op_i.req.sm[SmIndexWidth-1:0] == flight_head.sm)
  else $error("bxw_ingress: retired hold owner is not the replayed operation");

  flight_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(flight_count) == 32'(in_flight_q))
  else $error("bxw_ingress: in-flight record disagrees with the count");

  sm_wait_flight_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sm_wait_flight_q <= in_flight_q &&
                   !(retire_i && flight_head.sm_wait && sm_wait_flight_q == '0))
  else $error("bxw_ingress: count of WaitSm ops in flight out of range");

  // a WaitOrder op goes to the hold queue only behind an entry there that orders its sm
  order_waits_behind_own_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_push && replay_op_i.replay_wait == WaitOrder |-> hold_push_match != '0)
  else $error("bxw_ingress: order wait written to the hold queue with no entry of its line");

  // a read slot or eviction job freed while such an entry waits or is written wakes it
  slot_release_wakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_release_i && slot_push && !hold_wake |=> hold_wake)
  else $error("bxw_ingress: read slot or eviction job freed beside a push without a wake");

  hold_entries_wait_for_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_push |-> hold_wait)
  else $error("bxw_ingress: replay without a job wait written to the hold queue");

  retire_has_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> (in_flight_q != '0))
  else $error("bxw_ingress: retire without an operation in flight");

  replay_needs_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_i |-> retire_i)
  else $error("bxw_ingress: replay without retire");

  credits_never_exceed_reset_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_count_q) <= Cfg.IssueCredits)
  else
    $error(
        "bxw_ingress: %0d issue credits, more than %0d", $sampled(credit_count_q), Cfg.IssueCredits
    );

  credit_taken_from_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take_i |-> credit_count_q != '0)
  else $error("bxw_ingress: issue credit taken with none left");
`endif

endmodule
