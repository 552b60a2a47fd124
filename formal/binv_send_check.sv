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
    input logic [NumSm-1:0] queued_i,
    input logic [Jobs-1:0] counted_i,
    input logic [LineAddrWidth-1:0] job_line_i[Jobs],
    input logic inv_credit_i[NumSm],
    input logic [BudgetWidth-1:0] budget_i,
    input logic [BudgetWidth-1:0] window_i,
    input logic [BudgetWidth-1:0] low_mark_i
);

  localparam int unsigned JobIndexWidth = $clog2(Jobs);
  localparam int unsigned CreditWidth = $clog2(Cfg.LinkCredits + 1) + 1;

  logic [Jobs-1:0] sent[NumSm];
  logic [NumSm-1:0] blocked;
  logic inv_valid[NumSm];
  inv_t inv[NumSm];
  logic token_low;
  logic [SmIdWidth:0] sent_count;

  bxw_binv_send #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pending_i   (pending_i),
      .queued_i    (queued_i),
      .counted_i   (counted_i),
      .job_line_i  (job_line_i),
      .sent_o      (sent),
      .blocked_o   (blocked),
      .inv_valid_o (inv_valid),
      .inv_o       (inv),
      .inv_credit_i(inv_credit_i),
      .budget_i    (budget_i),
      .window_i    (window_i),
      .low_mark_i  (low_mark_i),
      .token_low_o (token_low),
      .sent_count_o(sent_count)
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

  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_sm
    logic [CreditWidth-1:0] held_q;
    logic [CreditWidth-1:0] held;
    logic [BudgetWidth-1:0] received_q;
    logic [BudgetWidth-1:0] received;
    logic expect_q;
    logic [JobIndexWidth-1:0] grant_index;
    logic grant_valid;
    logic [LineAddrWidth-1:0] grant_line_q;
    logic [JobIndexWidth-1:0] grant_index_q;
    logic slice_credit;
    logic slice_token;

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

    // a job with its send bit, a credit and a token is on the port in the next cycle,
    // where the token is one of the window that holds that cycle
    assign slice_credit = 32'(held) < Cfg.LinkCredits;
    assign slice_token  = last || 32'(received) + 32'(inv_valid[sm]) < 32'(window_budget);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        expect_q <= 1'b0;
      end else begin
        expect_q <= pending_i[sm] != '0 && slice_credit && slice_token;
      end
    end

    a_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !expect_q || inv_valid[sm]);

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

endmodule
