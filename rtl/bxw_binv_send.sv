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

    // jobs with a send bit, one vector per sm
    input  logic [     Cfg.Jobs-1:0] pending_i [Cfg.NumSm],
    input  logic [    Cfg.NumSm-1:0] queued_i,
    input  logic [     Cfg.Jobs-1:0] counted_i,
    input  logic [LineAddrWidth-1:0] job_line_i[ Cfg.Jobs],
    output logic [     Cfg.Jobs-1:0] sent_o    [Cfg.NumSm],
    output logic [    Cfg.NumSm-1:0] blocked_o,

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
  localparam int unsigned WaitingWidth = $clog2(Cfg.Jobs + 2);

  logic                   started_q;
  logic [BudgetWidth-1:0] window_left_q;
  logic [BudgetWidth-1:0] window_left;
  logic [BudgetWidth-1:0] first_left;
  logic                   boundary;
  logic [      NumSm-1:0] send;
  logic [      NumSm-1:0] low;
  logic [      NumSm-1:0] blocked_q;
  logic [    SmIdWidth:0] sent_count_q;

  // an invalidation chosen in one cycle is on the port in the next, so the
  // windows of the choice run one cycle ahead of the windows at the port, and
  // the first of them, which opened in reset, has one cycle less out of it
  assign first_left  = (window_i > BudgetWidth'(1)) ? window_i - BudgetWidth'(2) : '0;
  assign window_left = started_q ? window_left_q : first_left;
  assign boundary    = window_left == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      window_left_q <= '0;
    end else begin
      started_q     <= 1'b1;
      window_left_q <= boundary ? window_i - 1'b1 : window_left - 1'b1;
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

  // per sm link state and pick
  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_sm
    logic [         Jobs-1:0] grant;
    logic [JobIndexWidth-1:0] grant_index;
    logic [  CreditWidth-1:0] credit_q;
    logic [  BudgetWidth-1:0] token_q;
    logic [  BudgetWidth-1:0] token;
    logic [LineAddrWidth-1:0] line;
    logic                     inv_valid_q;
    logic [LineAddrWidth-1:0] inv_line_q;
    logic [JobIndexWidth-1:0] inv_job_q;
    logic [ WaitingWidth-1:0] waiting;

    bxw_rr_arb #(
        .Requesters(Jobs)
    ) u_pick (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (pending_i[sm]),
        .grant_o      (grant),
        .grant_index_o(grant_index),
        .advance_i    (send[sm])
    );

    assign token = started_q ? token_q : budget_i;
    assign send[sm] = (pending_i[sm] != '0) && (credit_q != '0) && (token != '0);
    assign sent_o[sm] = send[sm] ? grant : '0;
    assign low[sm] = token < low_mark_i;

    always_comb begin
      line = '0;
      for (int unsigned job = 0; job < Jobs; job++) begin
        line = line | ({LineAddrWidth{grant[job]}} & job_line_i[job]);
      end
    end

    // An sm is blocked while the invalidations of credit-holding jobs waiting for it, the
    // registered command's included, use up its tokens or its link credits. One such job may
    // wait even with none left, because eviction jobs may spend every token at the window
    // boundary and a store has to take its turn among them.
    assign waiting = WaitingWidth'($countones(pending_i[sm] & counted_i)) +
        WaitingWidth'(queued_i[sm]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q      <= CreditWidth'(Cfg.LinkCredits);
        token_q       <= '0;
        inv_valid_q   <= 1'b0;
        blocked_q[sm] <= 1'b0;
      end else begin
        credit_q      <= credit_q - CreditWidth'(send[sm]) + CreditWidth'(inv_credit_i[sm]);
        token_q       <= boundary ? budget_i : token - BudgetWidth'(send[sm]);
        inv_valid_q   <= send[sm];
        blocked_q[sm] <= waiting != '0 && (32'(waiting) >= 32'(token) || 32'(waiting) >= 32'(credit_q));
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

    a_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_i[sm] != '0 && credit_q != '0 && token != '0 |=> inv_valid_o[sm])
    else $error("bxw_binv_send: sm %0d could send but did not", sm);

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

  assign token_low_o  = low != '0;
  assign sent_count_o = sent_count_q;
  assign blocked_o    = blocked_q;

`ifndef SYNTHESIS
  a_settings_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) budget_i != '0 && window_i != '0)
  else $error("bxw_binv_send: budget or window is zero");
`endif

endmodule
