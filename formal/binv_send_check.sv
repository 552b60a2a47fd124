module binv_send_check
  import bxw_pkg::*;
  import bxw_formal_pkg::*;
#(
    localparam cfg_t Cfg = CfgFormal,
    localparam int unsigned Jobs = Cfg.Jobs,
    localparam int unsigned NumSm = Cfg.NumSm,
    localparam int unsigned BudgetWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Jobs-1:0] pending_i[NumSm],
    input logic [Jobs-1:0] counted_i,
    input logic [NumSm-1:0] queued_i,
    input logic [NumSm-1:0] queued_evict_i,
    input logic [NumSm-1:0] admitted_i,
    input logic [NumSm-1:0] refused_i,
    input logic [LineAddrWidth-1:0] job_line_i[Jobs],
    input logic inv_credit_i[NumSm],
    input logic [BudgetWidth-1:0] budget_i,
    input logic [BudgetWidth-1:0] window_i,
    input logic [BudgetWidth-1:0] low_mark_i
);

  localparam int unsigned JobIndexWidth = $clog2(Jobs);
  localparam int unsigned CreditWidth = $clog2(Cfg.LinkCredits + 1) + 1;
  localparam int unsigned CountWidth = $clog2(Jobs + 1) + 1;

  logic [Jobs-1:0] sent[NumSm];
  logic [NumSm-1:0] admit;
  logic [NumSm-1:0] admit2;
  logic unblock;
  logic inv_valid[NumSm];
  inv_t inv[NumSm];
  logic token_low;
  logic [SmIdWidth:0] sent_count;

  bxw_binv_send #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pending_i     (pending_i),
      .counted_i     (counted_i),
      .queued_i      (queued_i),
      .queued_evict_i(queued_evict_i),
      .job_line_i    (job_line_i),
      .sent_o        (sent),
      .admit_o       (admit),
      .admit2_o      (admit2),
      .admitted_i    (admitted_i),
      .refused_i     (refused_i),
      .unblock_o     (unblock),
      .inv_valid_o   (inv_valid),
      .inv_o         (inv),
      .inv_credit_i  (inv_credit_i),
      .budget_i      (budget_i),
      .window_i      (window_i),
      .low_mark_i    (low_mark_i),
      .token_low_o   (token_low),
      .sent_count_o  (sent_count)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge clk_i) rst_ni == started_q);

  // the register file turns a written zero into one
  a_settings_nonzero :
  assume property (@(posedge clk_i) budget_i != '0 && window_i != '0);

  // windows and budgets of up to seven, to keep the counters small for the solver
  a_settings_small :
  assume property (@(posedge clk_i) budget_i < 16'd8 && window_i < 16'd8);

  // the window opening in a cycle takes the settings of two cycles before it,
  // and the first one, which opens in the first cycle out of reset, those of that cycle
  logic [BudgetWidth-1:0] budget_d1_q;
  logic [BudgetWidth-1:0] window_d1_q;
  logic out_q = 1'b0;
  logic first;

  always_ff @(posedge clk_i) begin
    budget_d1_q <= budget_i;
    window_d1_q <= window_i;
    out_q       <= rst_ni;
  end

  assign first = rst_ni && !out_q;

  // registers are not written in reset
  a_settings_in_reset :
  assume property (@(posedge clk_i) !first || budget_i == budget_d1_q && window_i == window_d1_q);

  // port windows
  logic [BudgetWidth-1:0] left_q;
  logic [BudgetWidth-1:0] budget_q;
  logic [BudgetWidth-1:0] left;
  logic [BudgetWidth-1:0] window_budget;
  logic last;

  assign left = first ? window_i - 1'b1 : left_q;
  assign window_budget = first ? budget_i : budget_q;
  assign last = left == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      left_q   <= '0;
      budget_q <= '0;
    end else if (last) begin
      left_q   <= window_d1_q - 1'b1;
      budget_q <= budget_d1_q;
    end else begin
      left_q   <= left - 1'b1;
      budget_q <= window_budget;
    end
  end

  // An invalidation chosen in a cycle is on the port in the next, so the window of the choice
  // is the port window of the next cycle. It ends in this cycle when the port window ends in
  // the next, and it opens in this cycle with a lower budget when the port window ends now
  // and the next one takes less.
  logic choice_end;
  logic drop;

  assign choice_end = last ? window_d1_q == 16'd1 : left == 16'd1;
  assign drop = last && budget_d1_q < window_budget;

  // The job table as the unit sees it. Send bits stay until they are sent, a job changes class
  // only while it has none, and the only new bits are those of the command registered in the
  // last cycle, one per sm that it adds.
  logic [Jobs-1:0] pending_q[NumSm];
  logic [Jobs-1:0] sent_q[NumSm];
  logic [Jobs-1:0] counted_q;
  logic [NumSm-1:0] queued_q;
  logic [NumSm-1:0] queued_evict_q;
  logic [NumSm-1:0] admit_q;
  logic [NumSm-1:0] admit2_q;
  logic [Jobs-1:0] kept_any;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counted_q      <= '0;
      queued_q       <= '0;
      queued_evict_q <= '0;
      admit_q        <= '0;
      admit2_q       <= '0;
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        pending_q[sm] <= '0;
        sent_q[sm]    <= '0;
      end
    end else begin
      counted_q      <= counted_i;
      queued_q       <= queued_i;
      queued_evict_q <= queued_evict_i;
      admit_q        <= admit;
      admit2_q       <= admit2;
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        pending_q[sm] <= pending_i[sm];
        sent_q[sm]    <= sent[sm];
      end
    end
  end

  always_comb begin
    kept_any = '0;
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      kept_any = kept_any | (pending_q[sm] & ~sent_q[sm]);
    end
  end

  a_class_kept :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ((counted_i ^ counted_q) & kept_any) == '0);

  // T3 names an sm in a counted command only when its flag admits it, the second flag when its
  // counted command of the last cycle named the sm too
  a_admission :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (queued_i & ~((queued_q & admit2_q) | (~queued_q & admit_q))) == '0 &&
      (queued_i & queued_evict_i) == '0);

  // the expected choice of each sm, from the port windows, the l1 buffer and the table
  logic [NumSm-1:0] exempt_q;

  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_sm
    logic [CreditWidth-1:0] held_q;
    logic [CreditWidth-1:0] held;
    logic [BudgetWidth-1:0] received_q;
    logic [BudgetWidth-1:0] received;
    logic [JobIndexWidth-1:0] grant_index;
    logic grant_valid;
    logic [LineAddrWidth-1:0] grant_line_q;
    logic [JobIndexWidth-1:0] grant_index_q;
    logic [Jobs-1:0] kept;
    logic [Jobs-1:0] fresh;
    int tokens;
    int links;
    int counted;
    int claimed;
    logic evicting;
    logic want_q;
    logic refused_window_q;
    logic admitted_window_q;
    logic lock;
    logic send_counted;
    logic send_evict;
    logic shortfall;
    logic exempt;
    logic evict_wait;
    logic evict_waited_q;

    // invalidations in the l1 buffer, counted at the port
    assign held = held_q + CreditWidth'(inv_valid[sm]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else begin
        held_q <= held - CreditWidth'(inv_credit_i[sm]);
      end
    end

    // a credit comes back only for an invalidation that arrived in an earlier cycle
    a_credit_for_used :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !inv_credit_i[sm] || held_q != '0);

    // never more invalidations in flight than credits
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held) <= Cfg.LinkCredits);

    // never more than the budget in one window
    assign received = first ? '0 : received_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        received_q <= '0;
      end else begin
        received_q <= last ? '0 : received + BudgetWidth'(inv_valid[sm]);
      end
    end

    a_window_budget :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !inv_valid[sm] || received < window_budget);

    // table contract for this sm
    assign kept  = pending_q[sm] & ~sent_q[sm];
    assign fresh = pending_i[sm] & ~kept;

    a_bits_kept :
    assume property (@(posedge clk_i) disable iff (!rst_ni) (kept & ~pending_i[sm]) == '0);

    a_bits_added :
    assume property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        fresh & counted_i
    ) == 32'(queued_q[sm]) && $countones(
        fresh & ~counted_i
    ) == 32'(queued_evict_q[sm]));

    // tokens of the window of the choice, link credits, and the counted invalidations of the
    // table and of the registered command
    assign tokens = last ? int'(budget_d1_q) : int'(window_budget) - int'(received) - int'(inv_valid[sm]);
    assign links = Cfg.LinkCredits - int'(held);
    assign counted = $countones(pending_i[sm] & counted_i);
    assign claimed = counted + int'(queued_i[sm]);
    assign evicting = (pending_i[sm] & ~counted_i) != '0;

    // the turn of the stores
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        want_q            <= 1'b0;
        refused_window_q  <= 1'b0;
        admitted_window_q <= 1'b0;
      end else if (choice_end) begin
        want_q <= (refused_window_q || refused_i[sm]) && !(admitted_window_q || admitted_i[sm]);
        refused_window_q <= 1'b0;
        admitted_window_q <= 1'b0;
      end else begin
        want_q            <= want_q || refused_i[sm];
        refused_window_q  <= refused_window_q || refused_i[sm];
        admitted_window_q <= admitted_window_q || admitted_i[sm];
      end
    end

    // the lock keeps a token and a link credit for an eviction, and stores get those beyond it
    assign lock = evicting && links - counted >= 1 && tokens - counted >= 1 + int'(want_q);
    assign send_counted = counted > 0 && tokens >= 1 && links >= 1;
    assign send_evict = counted == 0 && evicting && lock && tokens - claimed >= 1 &&
        links - claimed >= 1;

    // the flags of this cycle, from its state
    a_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first || admit[sm] == (tokens - counted >= 1 + int'(lock) && links - counted >= 1 + int'(lock)) &&
        admit2[sm] == (tokens - counted >= 2 + int'(lock) && links - counted >= 2 + int'(lock)));

    // counted invalidations first, with a token and a link credit; an eviction only under lock,
    // with a token and a link credit that no counted invalidation needs
    a_send_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (sent[sm] & counted_i) == (send_counted ? sent[sm] : '0) &&
        (sent[sm] & ~counted_i) == (send_evict ? sent[sm] : '0) &&
        (sent[sm] != '0) == (send_counted || send_evict));

    // Counted invalidations never outnumber the tokens, except from the first cycle of a
    // window with a lower budget for as long as the shortfall lasts. An sm admitted by the first
    // flag with no registered command, or by the second with one, in the cycle of an eviction
    // send still has a token for each, because the lock kept one more for the eviction, and a
    // refill gives at least the tokens that were left unless BUDGET is lowered. Link credits
    // cover them without exception, so a counted invalidation is sent at once.
    assign shortfall = tokens < claimed;
    assign exempt = drop || exempt_q[sm];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        exempt_q[sm] <= 1'b0;
      end else begin
        exempt_q[sm] <= exempt && shortfall;
      end
    end

    a_token_cover :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !shortfall || exempt);

    a_link_cover :
    assert property (@(posedge clk_i) disable iff (!rst_ni) links >= claimed);

    a_counted_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(counted > 0 && !exempt) || (sent[sm] & counted_i) != '0);

    // An eviction under lock waits only while counted invalidations go out, one token each,
    // and in the first cycle of a wait in a window it may wait for the registered command.
    assign evict_wait = lock && evicting && !send_evict;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        evict_waited_q <= 1'b0;
      end else begin
        evict_waited_q <= evict_wait && !choice_end;
      end
    end

    a_evict_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !evict_wait || send_counted || queued_i[sm] && !evict_waited_q);

    // the invalidation names a job that had its send bit, with that job's line
    always_comb begin
      grant_index = '0;
      grant_valid = 1'b0;
      for (int unsigned job = 0; job < Jobs; job++) begin
        if (sent[sm][job]) begin
          grant_index = JobIndexWidth'(job);
          grant_valid = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant_valid) begin
        grant_index_q <= grant_index;
        grant_line_q  <= job_line_i[grant_index];
      end
    end

    a_sent_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (sent[sm] & (sent[sm] - 1'b1)) == '0 && (sent[sm] & ~pending_i[sm]) == '0);

    a_inv_matches_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !inv_valid[sm] || inv[sm].job == JobIdWidth'(grant_index_q) && inv[sm].line == grant_line_q);
  end

  // Stores are woken for an sm that refused one since the last wake, when its flag rises, at a
  // refill, and after a refusal while its flag is up. A refusal in the cycle of a wake counts
  // for the next one.
  logic [NumSm-1:0] refused_q;
  logic [NumSm-1:0] admit_before_q;
  logic [NumSm-1:0] asked_q;
  logic [NumSm-1:0] asked;
  logic choice_end_q;

  assign asked = asked_q | refused_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refused_q      <= '0;
      admit_before_q <= '0;
      asked_q        <= '0;
      choice_end_q   <= 1'b0;
    end else begin
      refused_q      <= refused_i;
      admit_before_q <= admit;
      asked_q        <= unblock ? refused_i : asked;
      choice_end_q   <= choice_end;
    end
  end

  a_unblock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unblock == ((admit & ~admit_before_q & asked) != '0 || (choice_end_q && asked != '0) ||
                  (refused_q & admit) != '0));

  // A refused store waits in the hold queue from its refusal, and any wake from then on
  // releases it. No sm admits while a store refused for it has had no wake since.
  logic [NumSm-1:0] owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= unblock ? '0 : owed_q | refused_i;
    end
  end

  a_wake_after_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owed_q & admit) == '0 || unblock);

endmodule
