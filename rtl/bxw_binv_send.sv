module bxw_binv_send
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type inv_t = bxw_pkg::inv_t,
    localparam int unsigned BudgetWidth = 16,
    localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs)
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // jobs with a send bit, one vector per sm, and the sms that the registered command adds
    input  logic [     Cfg.Jobs-1:0] pending_i     [Cfg.NumSm],
    input  logic [     Cfg.Jobs-1:0] counted_i,
    input  logic [    Cfg.NumSm-1:0] queued_i,
    input  logic [    Cfg.NumSm-1:0] queued_evict_i,
    input  logic [LineAddrWidth-1:0] job_line_i    [ Cfg.Jobs],
    output logic [     Cfg.Jobs-1:0] sent_o        [Cfg.NumSm],

    // admission of counted commands at t3
    output logic [Cfg.NumSm-1:0] admit_o,
    output logic [Cfg.NumSm-1:0] admit2_o,
    input  logic [Cfg.NumSm-1:0] admitted_i,
    input  logic [Cfg.NumSm-1:0] refused_i,
    output logic                 unblock_o,

    // sm links
    output logic inv_valid_o [Cfg.NumSm],
    output inv_t inv_o       [Cfg.NumSm],
    input  logic inv_credit_i[Cfg.NumSm],

    // budget
    input  logic [BudgetWidth-1:0] budget_i,
    input  logic [BudgetWidth-1:0] window_i,
    input  logic [BudgetWidth-1:0] low_mark_i,
    output logic                   token_low_o,
    output logic [    SmIdWidth:0] sent_count_o
);

  localparam int unsigned Jobs = Cfg.Jobs;
  localparam int unsigned NumSm = Cfg.NumSm;
  localparam int unsigned CreditWidth = $clog2(Cfg.LinkCredits + 1);
  localparam int unsigned CountWidth = $clog2(Cfg.Jobs + 1);
  localparam int unsigned SpareWidth = BudgetWidth + 2;

  // base >= need + offset. Each compare takes base alone, and the late offset only selects.
  function automatic logic at_least(logic signed [SpareWidth-1:0] base, int need,
                                    logic [1:0] offset);
    case (offset)
      2'd0: return 32'(base) >= need;
      2'd1: return 32'(base) >= need + 1;
      default: return 32'(base) >= need + 2;
    endcase
  endfunction

  logic                   started_q;
  logic [BudgetWidth-1:0] window_left_q;
  logic [BudgetWidth-1:0] window_left;
  logic [BudgetWidth-1:0] first_left;
  logic                   boundary;
  logic                   boundary_q;
  logic                   boundary_ahead_q;
  logic                   refill;
  logic [      NumSm-1:0] send;
  logic [      NumSm-1:0] low;
  logic [      NumSm-1:0] admit_q;
  logic [      NumSm-1:0] admit2_q;
  logic [      NumSm-1:0] admit_last_q;
  logic [      NumSm-1:0] refused_q;
  logic [      NumSm-1:0] wake_pending_q;
  logic [      NumSm-1:0] wake_pending;
  logic                   unblock;
  logic [    SmIdWidth:0] sent_count_q;

  // An invalidation chosen in one cycle is on the port in the next, so the windows of the
  // choice run one cycle ahead of the windows at the port, and the first of them, which opened
  // in reset, has one cycle less out of it. The boundary is also registered a cycle ahead, so
  // that WINDOW reaches the refill of the tokens only through the counter. The first cycle
  // refills whatever the boundary.
  assign first_left  = (window_i > BudgetWidth'(1)) ? window_i - BudgetWidth'(2) : '0;
  assign window_left = started_q ? window_left_q : first_left;
  assign boundary    = started_q ? boundary_ahead_q : window_i <= BudgetWidth'(2);
  assign refill      = !started_q || boundary_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q        <= 1'b0;
      window_left_q    <= '0;
      boundary_q       <= 1'b0;
      boundary_ahead_q <= 1'b0;
    end else begin
      started_q        <= 1'b1;
      window_left_q    <= boundary ? window_i - 1'b1 : window_left - 1'b1;
      boundary_q       <= boundary;
      boundary_ahead_q <= boundary ? window_i == BudgetWidth'(1) : window_left == BudgetWidth'(1);
    end
  end

`ifndef SYNTHESIS
  // budget of the window of the choice, for the checks below
  logic [BudgetWidth-1:0] window_budget_q;
  logic [BudgetWidth-1:0] window_budget;

  assign window_budget = started_q ? window_budget_q : budget_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_budget_q <= '0;
    end else begin
      window_budget_q <= boundary ? budget_i : window_budget;
    end
  end

  // port windows, counted on their own from the first cycle out of reset;
  // each takes the settings of two cycles before it opens, as the choice does
  logic [BudgetWidth-1:0] window_late_q;
  logic [BudgetWidth-1:0] budget_late_q;
  logic [BudgetWidth-1:0] port_left_q;
  logic [BudgetWidth-1:0] port_budget_q;
  logic [BudgetWidth-1:0] port_left;
  logic [BudgetWidth-1:0] port_budget;
  logic                   port_last;

  assign port_left   = started_q ? port_left_q : window_i - 1'b1;
  assign port_budget = started_q ? port_budget_q : budget_i;
  assign port_last   = port_left == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_late_q <= '0;
      budget_late_q <= '0;
      port_left_q   <= '0;
      port_budget_q <= '0;
    end else begin
      window_late_q <= window_i;
      budget_late_q <= budget_i;
      if (port_last) begin
        port_left_q   <= (started_q ? window_late_q : window_i) - 1'b1;
        port_budget_q <= started_q ? budget_late_q : budget_i;
      end else begin
        port_left_q   <= port_left - 1'b1;
        port_budget_q <= port_budget;
      end
    end
  end
`endif

  // per sm link state, tokens and pick
  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_sm
    logic        [         Jobs-1:0] counted_pending;
    logic        [         Jobs-1:0] evict_pending;
    logic                            counted_any;
    logic                            evict_any;
    logic        [         Jobs-1:0] counted_grant;
    logic        [JobIndexWidth-1:0] counted_index;
    logic        [         Jobs-1:0] evict_grant;
    logic        [JobIndexWidth-1:0] evict_index;
    logic        [         Jobs-1:0] grant;
    logic        [JobIndexWidth-1:0] grant_index;
    logic        [  CreditWidth-1:0] credit_q;
    logic        [  BudgetWidth-1:0] token_q;
    logic        [  BudgetWidth-1:0] token;
    logic        [   CountWidth-1:0] count_q;
    logic                            evict_many;
    logic signed [   SpareWidth-1:0] token_base;
    logic signed [   SpareWidth-1:0] refill_base;
    logic signed [   SpareWidth-1:0] credit_base;
    logic        [              1:0] token_offset;
    logic        [              1:0] refill_offset;
    logic                            send_counted;
    logic                            send_evict;
    logic                            lock_q;
    logic                            want_q;
    logic                            refused_window_q;
    logic                            admitted_window_q;
    logic        [  BudgetWidth-1:0] token_flip;
    logic        [  BudgetWidth-1:0] token_next;
    logic        [  CreditWidth-1:0] credit_next;
    logic        [   CountWidth-1:0] count_next;
    logic                            evict_next;
    logic        [              3:1] tokens_free;
    logic        [              3:1] links_free;
    logic                            want_next;
    logic                            lock_next;
    logic                            admit_next;
    logic                            admit2_next;
    logic        [LineAddrWidth-1:0] line;
    logic                            inv_valid_q;
    logic        [LineAddrWidth-1:0] inv_line_q;
    logic        [JobIndexWidth-1:0] inv_job_q;

    // Counted jobs hold invalidations that were admitted at T3 against this sm's tokens, so
    // they go first. count_q follows their unsent invalidations in the table. The registered
    // command reaches the table in the next cycle and is counted with them.
    assign counted_pending = pending_i[sm] & counted_i;
    assign evict_pending   = pending_i[sm] & ~counted_i;
    assign counted_any     = counted_pending != '0;
    assign evict_any       = evict_pending != '0;

    // Each class keeps its own round-robin pointer. With one pointer, counted grants could move
    // it past a waiting eviction job again and again.
    bxw_rr_arb #(
        .Requesters(Jobs)
    ) u_pick_counted (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (counted_pending),
        .grant_o      (counted_grant),
        .grant_index_o(counted_index),
        .advance_i    (send_counted)
    );

    bxw_rr_arb #(
        .Requesters(Jobs)
    ) u_pick_evict (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (evict_pending),
        .grant_o      (evict_grant),
        .grant_index_o(evict_index),
        .advance_i    (send_evict)
    );

    assign grant = counted_any ? counted_grant : evict_grant;
    assign grant_index = counted_any ? counted_index : evict_index;

    // An eviction goes only under lock, with a token and a link credit that no counted
    // invalidation needs. It waits for an empty table of counted ones, so the registered command
    // is all that it has to leave room for. The table is empty in the first cycle out of reset,
    // so the sends take token_q, whose reset value is never used, and BUDGET stays off their path.
    assign token = started_q ? token_q : budget_i;
    assign token_base = SpareWidth'(token_q) - SpareWidth'(count_q);
    assign send_counted = counted_any && credit_q != '0 && token_q != '0;
    assign send_evict = !counted_any && evict_any && lock_q && at_least(
        SpareWidth'(token_q), 1, 2'(queued_i[sm])
    ) && at_least(
        SpareWidth'(credit_q), 1, 2'(queued_i[sm])
    );
    assign send[sm] = send_counted || send_evict;
    assign sent_o[sm] = send[sm] ? grant : '0;
    assign low[sm] = token < low_mark_i;

    always_comb begin
      line = '0;
      for (int unsigned job = 0; job < Jobs; job++) begin
        line = line | ({LineAddrWidth{grant[job]}} & job_line_i[job]);
      end
    end

    // The bits that a decrement flips come from token_q alone, and a send only enables them,
    // because synthesis otherwise puts a ripple decrement behind the send.
    always_comb begin
      logic borrow;
      borrow = 1'b1;
      for (int unsigned bit_index = 0; bit_index < BudgetWidth; bit_index++) begin
        token_flip[bit_index] = borrow;
        borrow = borrow && !token_q[bit_index];
      end
    end

    // state of the next cycle, without the command that T3 issues in this one
    assign token_next = refill ? budget_i : token_q ^ (token_flip & {BudgetWidth{send[sm]}});
    assign credit_next = credit_q - CreditWidth'(send[sm]) + CreditWidth'(inv_credit_i[sm]);
    assign count_next = count_q - CountWidth'(send_counted) + CountWidth'(queued_i[sm]);

    // The flags of the next cycle compare its tokens and link credits with count_next. Against
    // count_q, the registered command and an eviction send each take one more, and after a
    // refill a counted send leaves one less. The offsets count them against need, or against
    // need - 1 after a refill.
    assign evict_many = (evict_pending & (evict_pending - 1'b1)) != '0;
    assign refill_base = SpareWidth'(budget_i) - SpareWidth'(count_q);
    assign credit_base = SpareWidth'(credit_q) + SpareWidth'(inv_credit_i[sm]) - SpareWidth'(count_q);
    assign token_offset = 2'(queued_i[sm]) + 2'(send_evict);
    assign refill_offset = 2'(queued_i[sm]) + 2'(!send_counted);
    assign evict_next = (send_evict ? evict_many : evict_any) || queued_evict_i[sm];

    // A refused store asks for one token of the next windows. At a boundary the request
    // stays only when stores were refused and none was admitted in the window that ended.
    always_comb begin
      if (boundary) begin
        want_next = (refused_window_q || refused_i[sm]) && !(admitted_window_q || admitted_i[sm]);
      end else begin
        want_next = want_q || refused_i[sm];
      end
    end

    // next tokens and link credits, less the counted invalidations, against one to three
    for (genvar need = 1; need <= 3; need++) begin : gen_free
      assign tokens_free[need] = refill ? at_least(
          refill_base, need - 1, refill_offset
      ) : at_least(
          token_base, need, token_offset
      );
      assign links_free[need] = at_least(credit_base, need, token_offset);
    end

    // The lock keeps one token and one link credit for the eviction, and stores take only those
    // beyond it. Both flags are taken for the locked and the open case and the lock selects.
    assign lock_next = evict_next && links_free[1] && (want_next ? tokens_free[2] : tokens_free[1]);
    assign admit_next = lock_next ? tokens_free[2] && links_free[2] : tokens_free[1] && links_free[1];
    assign admit2_next = lock_next ? tokens_free[3] && links_free[3] :
        tokens_free[2] && links_free[2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q          <= CreditWidth'(Cfg.LinkCredits);
        token_q           <= '0;
        count_q           <= '0;
        inv_valid_q       <= 1'b0;
        lock_q            <= 1'b0;
        want_q            <= 1'b0;
        refused_window_q  <= 1'b0;
        admitted_window_q <= 1'b0;
        admit_q[sm]       <= 1'b0;
        admit2_q[sm]      <= 1'b0;
      end else begin
        credit_q <= credit_next;
        token_q <= token_next;
        count_q <= count_next;
        inv_valid_q <= send[sm];
        lock_q <= lock_next;
        want_q <= want_next;
        refused_window_q <= !boundary && (refused_window_q || refused_i[sm]);
        admitted_window_q <= !boundary && (admitted_window_q || admitted_i[sm]);
        admit_q[sm] <= admit_next;
        admit2_q[sm] <= admit2_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (send[sm]) begin
        inv_line_q <= line;
        inv_job_q  <= grant_index;
      end
    end

    always_comb begin
      inv_o[sm]      = '0;
      inv_o[sm].line = inv_line_q;
      inv_o[sm].job  = JobIdWidth'(inv_job_q);
    end

    assign inv_valid_o[sm] = inv_valid_q;

`ifndef SYNTHESIS
    // invalidations chosen in the window of the choice, and seen in the port window
    logic [BudgetWidth-1:0] window_sent_q;
    logic [BudgetWidth-1:0] window_sent;
    logic [BudgetWidth-1:0] port_sent_q;
    logic [BudgetWidth-1:0] port_sent;

    assign window_sent = started_q ? window_sent_q : '0;
    assign port_sent   = started_q ? port_sent_q : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_sent_q <= '0;
        port_sent_q   <= '0;
      end else begin
        window_sent_q <= boundary ? '0 : window_sent + BudgetWidth'(send[sm]);
        port_sent_q   <= port_last ? '0 : port_sent + BudgetWidth'(inv_valid_o[sm]);
      end
    end

    // counted invalidations of the table and of the registered command
    logic [CountWidth:0] claimed;

    assign claimed = (CountWidth + 1)'(count_q) + (CountWidth + 1)'(queued_i[sm]);

    // A lower BUDGET can leave fewer tokens than the counted invalidations admitted before the
    // boundary. Only a shortfall that starts in the first cycle of such a window and lasts
    // without a break is excused.
    logic shortfall;
    logic excused_q;
    logic excused;

    assign shortfall = 32'(token) < 32'(claimed);
    assign excused   = started_q && excused_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        excused_q <= 1'b0;
      end else begin
        excused_q <= (boundary && budget_i < window_budget) || (excused && shortfall);
      end
    end

    // an eviction under lock that waits, and whether it waited in the last cycle of this window
    logic evict_wait;
    logic evict_waited_q;

    assign evict_wait = lock_q && evict_any && !send_evict;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        evict_waited_q <= 1'b0;
      end else begin
        evict_waited_q <= evict_wait && !boundary;
      end
    end

    a_empty_out_of_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !started_q |-> pending_i[sm] == '0 && !queued_i[sm] && !queued_evict_i[sm])
    else $error("bxw_binv_send: sm %0d has invalidations in the first cycle out of reset", sm);

    a_send_needs_credit_and_token :
    assert property (@(posedge clk_i) disable iff (!rst_ni) send[sm] |-> credit_q != '0 && token != '0)
    else $error("bxw_binv_send: sm %0d sent without a credit or token", sm);

    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(credit_q) + 32'(inv_credit_i[sm]) <= Cfg.LinkCredits + 32'(send[sm]))
    else $error("bxw_binv_send: sm %0d returned more credits than invalidations", sm);

    a_token_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) token <= window_budget)
    else $error("bxw_binv_send: sm %0d holds more tokens than its budget", sm);

    a_tokens_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(token) + 32'(window_sent) == 32'(window_budget))
    else $error("bxw_binv_send: sm %0d tokens and sends disagree with the budget", sm);

    a_window_budget :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inv_valid_o[sm] |-> port_sent < port_budget)
    else
      $error("bxw_binv_send: sm %0d received more invalidations than its budget in one window", sm);

    a_counted_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == $countones(
        counted_pending
    ))
    else
      $error(
          "bxw_binv_send: sm %0d counts %0d counted invalidations, the table holds %0d",
          sm,
          $sampled(
              count_q
          ),
          $countones(
              $sampled(counted_pending)
          )
      );

    a_counted_covered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) excused || !shortfall)
    else
      $error(
          "bxw_binv_send: sm %0d has %0d tokens for %0d counted invalidations",
          sm,
          $sampled(
              token
          ),
          $sampled(
              claimed
          )
      );

    a_flags_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q |-> lock_q == (evict_any && 32'(credit_q) >= 32'(count_q) + 32'd1 &&
                                 32'(token) >= 32'(count_q) + 32'd1 + 32'(want_q)) &&
        admit_q[sm] == (32'(token) >= 32'(count_q) + 32'd1 + 32'(lock_q) &&
                        32'(credit_q) >= 32'(count_q) + 32'd1 + 32'(lock_q)) &&
        admit2_q[sm] == (32'(token) >= 32'(count_q) + 32'd2 + 32'(lock_q) &&
                         32'(credit_q) >= 32'(count_q) + 32'd2 + 32'(lock_q)))
    else $error("bxw_binv_send: sm %0d lock or admit flags disagree with its state", sm);

    a_evict_send_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_evict |-> lock_q && !counted_any && 32'(token) >= 32'(claimed) + 32'd1 &&
        32'(credit_q) >= 32'(claimed) + 32'd1)
    else $error("bxw_binv_send: sm %0d sent an eviction invalidation outside its lock", sm);

    // Admissions and eviction sends leave a link credit for every counted invalidation, and no
    // change of the budget touches link credits, so this cover has no exception.
    a_links_covered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) >= 32'(claimed))
    else
      $error(
          "bxw_binv_send: sm %0d has %0d link credits for %0d counted invalidations",
          sm,
          $sampled(
              credit_q
          ),
          $sampled(
              claimed
          )
      );

    // a counted invalidation is on the port in the next cycle
    logic counted_due_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counted_due_q <= 1'b0;
      end else begin
        counted_due_q <= counted_any && !excused;
      end
    end

    a_counted_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) counted_due_q |-> inv_valid_o[sm])
    else $error("bxw_binv_send: sm %0d kept a counted invalidation", sm);

    // An eviction under lock waits behind counted invalidations as they go out, which the
    // tokens of a window bound, and only in the first cycle of such a wait behind the registered
    // command instead.
    a_evict_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evict_wait |-> send_counted || queued_i[sm] && !evict_waited_q)
    else $error("bxw_binv_send: sm %0d kept an eviction invalidation that its lock allows", sm);

    a_grant_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_o[sm] & ~pending_i[sm]) == '0)
    else $error("bxw_binv_send: sm %0d sent for a job without its send bit", sm);
`endif
  end

  // reported budget state and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_count_q <= '0;
    end else begin
      sent_count_q <= (SmIdWidth + 1)'($countones(send));
    end
  end

  // Waiting stores are woken only for sms that refused a store since the last wake: when the
  // flag of such an sm rises, and at a refill. A store refused only for the command in T4, or
  // while its flag was up, can find its sm admitted again without an edge, so a refusal followed
  // by an admitting flag wakes them too. A refusal in the cycle of a wake stays for the next one.
  assign wake_pending = wake_pending_q | refused_i;
  assign unblock = (admit_q & ~admit_last_q & wake_pending) != '0 ||
      (boundary_q && wake_pending != '0) || (refused_q & admit_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_last_q   <= '0;
      refused_q      <= '0;
      wake_pending_q <= '0;
    end else begin
      admit_last_q   <= admit_q;
      refused_q      <= refused_i;
      wake_pending_q <= unblock ? refused_i : wake_pending;
    end
  end

  assign admit_o = admit_q;
  assign admit2_o = admit2_q;
  assign unblock_o = unblock;
  assign token_low_o = low != '0;
  assign sent_count_o = sent_count_q;

`ifndef SYNTHESIS
  a_boundary_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> boundary_ahead_q == (window_left_q == '0))
  else $error("bxw_binv_send: registered window boundary disagrees with the window counter");

  a_settings_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) budget_i != '0 && window_i != '0)
  else $error("bxw_binv_send: budget or window is zero");
`endif

endmodule
