module bxw_ingress_replay
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned Depth = Cfg.ReplayDepth,
    parameter int unsigned UnblockWindow = 4,
    parameter bit ReleaseOrderWaits = 1'b0,
    parameter bit CountPoolWakes = 1'b0,
    parameter bit FillWakes = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // operations sent back from t3
    input logic push_i,
    input op_t  push_op_i,

    // release events from the mshr unit
    input logic                             unblock_i,
    input logic [pool_count_width(Cfg)-1:0] pool_release_i,
    input logic                             pool_return_i,

    // end of a fill of a line
    input logic                     fill_end_i,
    input logic                     fill_error_i,
    input logic [LineAddrWidth-1:0] fill_end_line_i,

    // released head
    output logic head_valid_o,
    output op_t  head_op_o,
    input  logic pop_i,

    // same-line order of the op in T2 and of the pushed op
    input  logic [LineAddrWidth-1:0] order_line_i,
    input  logic [     SeqWidth-1:0] order_seq_i,
    input  logic [    SmIdWidth-1:0] order_sm_i,
    output logic                     order_match_o,
    output logic [        Depth-1:0] push_match_o,

    // contents
    output logic                     entry_valid_o  [Depth],
    output logic [LineAddrWidth-1:0] entry_line_o   [Depth],
    output logic [   CountWidth-1:0] count_o,
    output logic                     waiting_o,
    output logic                     evict_waiting_o,
    output logic                     slot_waiting_o,
    output logic                     sm_waiting_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned WindowWidth = $clog2(UnblockWindow + 1);
  localparam int unsigned WakeWidth = pool_count_width(Cfg) + 1;

  typedef struct packed {
    logic mshr;
    logic evict;
    logic slot;
    logic sm;
  } classes_t;

  op_t                         storage         [Depth];
  logic     [       Depth-1:0] valid_q;
  logic     [       Depth-1:0] released_q;
  logic     [PointerWidth-1:0] head_q;
  logic     [PointerWidth-1:0] tail_q;
  logic     [  CountWidth-1:0] count_q;
  logic     [  CountWidth-1:0] count_next;
  logic     [  CountWidth-1:0] count_up;
  logic     [  CountWidth-1:0] count_down;
  classes_t                    kept_classes;
  classes_t                    head_classes;
  classes_t                    tail_classes;
  classes_t                    classes_next;
  logic                        ends_meet;
  logic                        head_stays;
  logic                        tail_stays;
  logic                        waiting_q;
  logic                        evict_waiting_q;
  logic                        slot_waiting_q;
  logic                        sm_waiting_q;
  logic     [ WindowWidth-1:0] window_q;
  logic     [       Depth-1:0] fill_waiting;
  logic                        fill_wake;
  logic                        wake;
  logic     [       Depth-1:0] sm_only;
  logic     [       Depth-1:0] order_hits;
  logic     [       Depth-1:0] push_match;
  logic     [       Depth-1:0] unreleased;
  logic                        order_push;
  logic                        order_released;
  logic                        order_deferred;
  logic                        order_pending_q;
  logic                        order_wake;
  logic                        release_on_push;
  logic     [       Depth-1:0] pool_waiting;
  logic     [       Depth-1:0] pool_woken;
  logic                        push_pool;
  logic                        push_woken;
  logic     [   WakeWidth-1:0] wakes;
  logic     [  CountWidth-1:0] pool_waiters;
  logic                        wakes_any;
  logic                        head_woken;
  logic     [   WakeWidth-1:0] wakes_left;
  logic     [   WakeWidth-1:0] wakes_kept;
  logic     [   WakeWidth-1:0] credit_unused;
  logic     [   WakeWidth-1:0] credit_used;
  logic     [   WakeWidth-1:0] pool_credit_q;
  logic     [ WindowWidth-1:0] pool_window_q;

  function automatic classes_t wait_classes(replay_wait_e reason);
    classes_t classes;
    classes.mshr  = reason inside {WaitMshr, WaitPool};
    classes.evict = reason == WaitEvictJob;
    classes.slot  = reason inside {WaitReadHold, WaitEvictJob};
    classes.sm    = reason == WaitSm;
    return classes;
  endfunction

  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    if (32'(pointer) == Depth - 1) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  // The end of a fill wakes the queue when an entry waits for that fill. A WaitFill entry is
  // written before the fill-done pass of its line leaves T3, so this wake needs no window.
  for (genvar e = 0; e < Depth; e++) begin : gen_fill_waiting
    assign fill_waiting[e] = FillWakes && valid_q[e] && storage[e].replay_wait == WaitFill &&
        storage[e].line == fill_end_line_i;
  end

  assign fill_wake = fill_end_i && fill_waiting != '0;
  assign wake = unblock_i || fill_wake || order_wake;

  // Order across sms is free. An entry that waits for a throttled sm, a credit or a fill, or for
  // order alone, keeps only later requests of its own sm behind it, so that it holds back no
  // other sm. An entry that waits for a shared resource still orders every sm.
  for (genvar e = 0; e < Depth; e++) begin : gen_order
    // The compares are kept as nets, so that synthesis builds the tree of hits behind them and
    // does not fold them into it, which made the order match slower.
    (* keep *)logic older;
    (* keep *)logic line_equal;
    logic candidate;

    assign older = seq_older(storage[e].seq, order_seq_i);
    assign sm_only[e] = storage[e].replay_wait inside {WaitSm, WaitCredit, WaitFill, WaitOrder};
    assign line_equal = storage[e].line == order_line_i;
    assign candidate = valid_q[e] && line_equal && (!sm_only[e] || storage[e].req.sm == order_sm_i);
    assign order_hits[e] = candidate && older;
    assign push_match[e] = valid_q[e] && storage[e].line == push_op_i.line &&
        (!sm_only[e] || storage[e].req.sm == push_op_i.req.sm);
  end

  assign order_match_o = order_hits != '0;
  assign push_match_o  = push_match;

  // recent unblock window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (unblock_i) begin
      window_q <= WindowWidth'(UnblockWindow);
    end else if (window_q != '0) begin
      window_q <= window_q - 1'b1;
    end
  end

  // An entry that waits only for order behind older entries of this queue is written released
  // when no entry ahead of it waits. The pulse that released those entries has passed, and no
  // later pulse is due once they have left.
  assign unreleased = valid_q & ~released_q;
  assign order_push = ReleaseOrderWaits && push_op_i.replay_wait == WaitOrder;
  assign order_released = order_push && unreleased == '0;

  // When the entries that order it are released but some other entry waits, it is written
  // waiting, and the queue is woken once the released entries have left, which a waiting head
  // shows. It would otherwise wait for the wake of an unrelated entry, such as a store of another
  // sm that waits for a whole budget window.
  assign order_deferred = order_push && unreleased != '0 && (push_match & unreleased) == '0;
  assign order_wake = order_pending_q && valid_q[head_q] && !released_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_pending_q <= 1'b0;
    end else begin
      order_pending_q <= (push_i && order_deferred && !release_on_push) ||
          (order_pending_q && !wake);
    end
  end

  // A WaitFill entry written within the window is released like any other, at the cost of one
  // more pass. Written waiting, it would hold the released entries behind it at the head.
  assign release_on_push = wake || (window_q != '0) || order_released;

  // Entries that wait for a store-data pool entry are released only by pool releases, at most one
  // for each entry freed, oldest first. Wakes that find no such entry are kept for the unblock
  // window, for a store that was past the pool check when the entry was freed.
  for (genvar e = 0; e < Depth; e++) begin : gen_pool_waiting
    assign pool_waiting[e] = CountPoolWakes && valid_q[e] && storage[e].replay_wait == WaitPool;
  end

  assign wakes = pool_credit_q + WakeWidth'(pool_release_i) + WakeWidth'(pool_return_i);
  assign push_pool = CountPoolWakes && push_op_i.replay_wait == WaitPool;

  // The waiting entries are counted from the head, which holds only registers. A wake count that
  // comes late then meets one compare for each entry.
  always_comb begin
    logic [CountWidth-1:0] ahead;
    ahead = '0;
    pool_woken = '0;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      logic [PointerWidth:0] index;
      index = (PointerWidth + 1)'(head_q) + (PointerWidth + 1)'(offset);
      if (32'(index) >= Depth) begin
        index = index - (PointerWidth + 1)'(Depth);
      end
      if (pool_waiting[index[PointerWidth-1:0]] && !released_q[index[PointerWidth-1:0]]) begin
        pool_woken[index[PointerWidth-1:0]] = 32'(ahead) < 32'(wakes);
        ahead = ahead + 1'b1;
      end
    end
    pool_waiters = ahead;
  end

  assign wakes_left = (32'(wakes) > 32'(pool_waiters)) ?
      WakeWidth'(32'(wakes) - 32'(pool_waiters)) : '0;

  assign push_woken = push_i && push_pool && wakes_left != '0;

  // the push takes its wake in the last select
  function automatic logic [WakeWidth-1:0] credit_limit(logic [WakeWidth-1:0] credit);
    return (32'(credit) > Cfg.PoolEntries) ? WakeWidth'(Cfg.PoolEntries) : credit;
  endfunction

  assign credit_unused = credit_limit(wakes_left);
  assign credit_used = credit_limit(wakes_left - 1'b1);
  assign wakes_kept = push_woken ? credit_used : credit_unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_window_q <= '0;
      pool_credit_q <= '0;
    end else if (CountPoolWakes) begin
      if (pool_release_i != '0 || pool_return_i) begin
        pool_window_q <= WindowWidth'(UnblockWindow);
      end else if (pool_window_q != '0) begin
        pool_window_q <= pool_window_q - 1'b1;
      end
      if (pool_release_i != '0 || pool_return_i || pool_window_q > WindowWidth'(1)) begin
        pool_credit_q <= wakes_kept;
      end else begin
        pool_credit_q <= '0;
      end
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      released_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
    end else begin
      if (wake) begin
        released_q <= released_q | pool_woken | (valid_q & ~pool_waiting);
      end else if (pool_woken != '0) begin
        released_q <= released_q | pool_woken;
      end
      if (push_i) begin
        valid_q[tail_q]    <= 1'b1;
        released_q[tail_q] <= push_pool ? push_woken : release_on_push;
        tail_q             <= next_pointer(tail_q);
      end
      if (pop_i) begin
        valid_q[head_q]    <= 1'b0;
        released_q[head_q] <= 1'b0;
        head_q             <= next_pointer(head_q);
      end
    end
  end

  // One register per entry, so synthesis keeps the queue as flops. The op at T3 is written into
  // the tail entry whenever that entry is free and only a push makes it valid, so that the wide
  // write enables do not wait for the T3 decision.
  for (genvar e = 0; e < Depth; e++) begin : gen_storage
    always_ff @(posedge clk_i) begin
      if (tail_q == PointerWidth'(e) && !valid_q[e]) begin
        storage[e] <= push_op_i;
      end else if (fill_end_i) begin
        storage[e] <= fill_end_mark(storage[e], 1'b1, fill_error_i, fill_end_line_i);
      end
    end
  end

  // occupancy
  assign count_up   = count_q + 1'b1;
  assign count_down = count_q - 1'b1;

  always_comb begin
    count_next = count_q;
    if (push_i && !pop_i) begin
      count_next = count_up;
    end else if (pop_i && !push_i) begin
      count_next = count_down;
    end
  end

  // The waiting flags are built from the stored entries, apart from the head and the tail, and
  // push and pop are applied only in the last gates. The pushed op comes late from T3 and the
  // pop follows the release of the head.
  always_comb begin
    kept_classes = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (valid_q[e] && head_q != PointerWidth'(e) && tail_q != PointerWidth'(e)) begin
        kept_classes = kept_classes | wait_classes(storage[e].replay_wait);
      end
    end
  end

  assign head_classes = valid_q[head_q] ? wait_classes(storage[head_q].replay_wait) : '0;
  assign tail_classes = valid_q[tail_q] ? wait_classes(storage[tail_q].replay_wait) : '0;
  assign ends_meet = head_q == tail_q;
  assign head_stays = !pop_i && !(push_i && ends_meet);
  assign tail_stays = !push_i && !(pop_i && ends_meet);

  always_comb begin
    classes_next = kept_classes;
    if (head_stays) begin
      classes_next = classes_next | head_classes;
    end
    if (tail_stays) begin
      classes_next = classes_next | tail_classes;
    end
    if (push_i) begin
      classes_next = classes_next | wait_classes(push_op_i.replay_wait);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      waiting_q       <= 1'b0;
      evict_waiting_q <= 1'b0;
      slot_waiting_q  <= 1'b0;
      sm_waiting_q    <= 1'b0;
    end else begin
      count_q         <= count_next;
      waiting_q       <= classes_next.mshr;
      evict_waiting_q <= classes_next.evict;
      slot_waiting_q  <= classes_next.slot;
      sm_waiting_q    <= classes_next.sm;
    end
  end

  // A pool wake offers the head in its own cycle, because the freed pool entry idles until a
  // store takes it. The head is first in the wake order and takes a wake whenever there is one,
  // which spares the pop the count of wakes.
  assign wakes_any       = pool_credit_q != '0 || pool_release_i != '0 || pool_return_i;
  assign head_woken      = pool_waiting[head_q] && !released_q[head_q] && wakes_any;
  assign head_valid_o    = valid_q[head_q] && (released_q[head_q] || head_woken);
  assign head_op_o       = storage[head_q];
  assign count_o         = count_q;
  assign waiting_o       = waiting_q;
  assign evict_waiting_o = evict_waiting_q;
  assign slot_waiting_o  = slot_waiting_q;
  assign sm_waiting_o    = sm_waiting_q;

  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    assign entry_valid_o[e] = valid_q[e];
    assign entry_line_o[e]  = storage[e].line;
  end

`ifndef SYNTHESIS
  logic [Depth-1:0] mshr_entries;
  logic [Depth-1:0] evict_entries;
  logic [Depth-1:0] slot_entries;
  logic [Depth-1:0] sm_entries;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      mshr_entries[e]  = valid_q[e] && storage[e].replay_wait inside {WaitMshr, WaitPool};
      evict_entries[e] = valid_q[e] && storage[e].replay_wait == WaitEvictJob;
      slot_entries[e]  = valid_q[e] && storage[e].replay_wait inside {WaitReadHold, WaitEvictJob};
      sm_entries[e]    = valid_q[e] && storage[e].replay_wait == WaitSm;
    end
  end

  // push order and release rule, kept beside the queue
  int unsigned pushes_q;
  int unsigned pops_q;
  int unsigned push_number_q[Depth];
  int unsigned since_unblock_q;
  logic [Depth-1:0] unblocked_q;
  logic fill_woken;
  logic order_armed_q;
  logic order_woken;
  logic any_woken;
  logic push_unblocked;
  logic order_line_waits;
  logic other_waits;

  always_comb begin
    fill_woken = 1'b0;
    order_line_waits = 1'b0;
    other_waits = 1'b0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (FillWakes && fill_end_i && valid_q[e] && storage[e].replay_wait == WaitFill &&
          storage[e].line == fill_end_line_i) begin
        fill_woken = 1'b1;
      end
      if (valid_q[e] && !unblocked_q[e]) begin
        if (storage[e].line == push_op_i.line &&
            (storage[e].req.sm == push_op_i.req.sm ||
             !(storage[e].replay_wait inside {WaitSm, WaitCredit, WaitFill, WaitOrder}))) begin
          order_line_waits = 1'b1;
        end else begin
          other_waits = 1'b1;
        end
      end
    end
  end

  assign order_woken = order_armed_q && valid_q[head_q] && !unblocked_q[head_q];
  assign any_woken = unblock_i || fill_woken || order_woken;
  assign push_unblocked = any_woken || since_unblock_q <= UnblockWindow || (ReleaseOrderWaits &&
      push_op_i.replay_wait == WaitOrder && !order_line_waits && !other_waits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q        <= 0;
      pops_q          <= 0;
      since_unblock_q <= UnblockWindow + 1;
      unblocked_q     <= '0;
      order_armed_q   <= 1'b0;
    end else begin
      pushes_q        <= pushes_q + 32'(push_i);
      pops_q          <= pops_q + 32'(pop_i);
      since_unblock_q <= unblock_i ? 1 : since_unblock_q + 32'(since_unblock_q <= UnblockWindow);
      for (int unsigned e = 0; e < Depth; e++) begin
        if (push_i && tail_q == PointerWidth'(e)) begin
          unblocked_q[e] <= push_unblocked;
        end else if (any_woken) begin
          unblocked_q[e] <= 1'b1;
        end
      end
      if (ReleaseOrderWaits && push_i && push_op_i.replay_wait == WaitOrder && !push_unblocked &&
          !order_line_waits) begin
        order_armed_q <= 1'b1;
      end else if (any_woken) begin
        order_armed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      push_number_q[tail_q] <= pushes_q;
    end
  end

  pop_in_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> push_number_q[head_q] == pops_q)
  else $error("bxw_ingress: replay entry left out of push order");

  head_release_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pool_waiting[head_q] |-> head_valid_o == (count_q != '0 && unblocked_q[head_q]))
  else $error("bxw_ingress: replay head offered against the unblock rule");

  // entries released for the pool never outnumber the pool entries freed and the wakes handed back
  longint unsigned pool_freed_total_q;
  longint unsigned pool_woken_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_freed_total_q <= 0;
      pool_woken_total_q <= 0;
    end else begin
      pool_freed_total_q <= pool_freed_total_q + 64'(pool_release_i) + 64'(pool_return_i);
      pool_woken_total_q <= pool_woken_total_q + 64'($countones(pool_woken)) + 64'(push_woken);
    end
  end

  pool_wakes_within_releases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_woken_total_q <= pool_freed_total_q)
  else $error("bxw_ingress: more replays released for the pool than pool entries freed");

  // a push comes from T3, which holds the failed fill-done pass, so it needs no mark
  no_push_beside_fill_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_error_i |-> !push_i)
  else $error("bxw_ingress: replay pushed in the cycle of a failed fill");

  // T3 holds the fill-done pass in the cycle of a fill end, so no entry for that fill is written
  if (FillWakes) begin : gen_fill_checks
    no_fill_wait_beside_its_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     push_i && fill_end_i && push_op_i.replay_wait == WaitFill |->
                     push_op_i.line != fill_end_line_i)
    else $error("bxw_ingress: fill waiter pushed in the cycle its fill ended");
  end

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (32'(count_q) < Depth))
  else $error("bxw_ingress: replay queue overflow");

  pop_only_released_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("bxw_ingress: replay entry left before it was released");

  waiting_matches_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   waiting_o == (mshr_entries != '0) && evict_waiting_o == (evict_entries != '0) &&
                   slot_waiting_o == (slot_entries != '0) && sm_waiting_o == (sm_entries != '0))
  else $error("bxw_ingress: replay waiting flags disagree with the queued entries");

  count_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == 32'(count_q))
  else $error("bxw_ingress: replay count disagrees with the valid entries");

  released_entries_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_q & ~valid_q) == '0)
  else $error("bxw_ingress: released flag on an empty replay entry");

  if (ReleaseOrderWaits) begin : gen_order_checks
    order_wait_not_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[head_q] && !released_q[head_q] |-> storage[head_q].replay_wait != WaitOrder)
    else $error("bxw_ingress: entry waiting for order alone heads the hold queue");
  end

  // without pool waits the release flags form a prefix from the head, so only the head is checked
  if (!CountPoolWakes) begin : gen_prefix_checks
    released_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (valid_q[head_q] && !released_q[head_q]) |-> (released_q == '0))
    else $error("bxw_ingress: replay entry released behind a waiting head");
  end
`endif

endmodule
