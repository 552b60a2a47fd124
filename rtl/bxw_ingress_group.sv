module bxw_ingress_group
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter int unsigned Members = 8,
    parameter int unsigned FirstSm = 0,
    parameter int unsigned AgeEscapeCycles = 64,
    parameter int unsigned HazardLineBits = 16,
    parameter int unsigned HazardEntries = Cfg.ReplayDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic intake_enable_i,

    // sm requests of this group
    input  logic req_valid_i[Members],
    output logic req_ready_o[Members],
    input  req_t req_i      [Members],

    // sms with every live place taken
    input  logic [Members-1:0] sm_full_i,
    output logic [Members-1:0] pop_o,

    // shared replay queue lines for the hazard mask
    input logic                     replay_entry_valid_i[HazardEntries],
    input logic [LineAddrWidth-1:0] replay_entry_line_i [HazardEntries],

    // group winner register
    output logic                     winner_valid_o,
    input  logic                     winner_ready_i,
    output req_t                     winner_req_o,
    output logic [MaxSetIdWidth-1:0] winner_set_o,
    output logic                     winner_aged_o
);

  localparam int unsigned AgeWidth = $clog2(AgeEscapeCycles + 2);
  localparam int unsigned ReqWidth = $bits(req_t);
  localparam int unsigned MemberIndexWidth = (Members > 1) ? $clog2(Members) : 1;
  localparam int unsigned QueueCountWidth = $clog2(Cfg.SmQueueDepth + 1);

  req_t                        head           [Members];
  logic [         Members-1:0] head_present;
  logic [         Members-1:0] hazard;
  logic [         Members-1:0] aged;
  logic [         Members-1:0] eligible;
  logic [         Members-1:0] pop;
  logic [         Members-1:0] arbiter_req;
  logic [         Members-1:0] grant;
  // the one-hot grant drives the selects, the index is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [MemberIndexWidth-1:0] grant_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                        load;
  logic [        ReqWidth-1:0] selected_bits;
  req_t                        selected;

  logic                        winner_valid_q;
  req_t                        winner_req_q;
  logic [   MaxSetIdWidth-1:0] winner_set_q;
  logic                        winner_aged_q;

  // per-sm queues and head state
  for (genvar m = 0; m < Members; m++) begin : gen_member
    req_t stamped;
    logic push;
    logic full;
    logic empty;
    logic [AgeWidth-1:0] age_q;
    // verilator lint_off UNUSEDSIGNAL
    // occupancy is not needed, the ready comes from the full flag
    logic [QueueCountWidth-1:0] count;
    logic almost_full;
    // verilator lint_on UNUSEDSIGNAL
    logic [HazardEntries-1:0] line_match;

    // the port index replaces the sm field, which is only checked
    always_comb begin
      stamped    = req_i[m];
      stamped.sm = SmIdWidth'(FirstSm + m);
    end

    assign req_ready_o[m] = intake_enable_i && !full;
    assign push = req_valid_i[m] && req_ready_o[m];

    bxw_fifo #(
        .T    (req_t),
        .Depth(Cfg.SmQueueDepth)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (push),
        .data_i       (stamped),
        .full_o       (full),
        .pop_i        (pop[m]),
        .data_o       (head[m]),
        .empty_o      (empty),
        .count_o      (count),
        .almost_full_o(almost_full)
    );

    assign head_present[m] = !empty;

    // Compare the head with the shared queue only, on a partial line address. A head of a line
    // in the hold queue is issued and sent back for order at T3, where it waits in a live place
    // of its sm.
    for (genvar e = 0; e < HazardEntries; e++) begin : gen_hazard
      assign line_match[e] = replay_entry_valid_i[e] &&
          (head[m].addr[LineOffsetWidth+:HazardLineBits] ==
           replay_entry_line_i[e][HazardLineBits-1:0]);
    end
    assign hazard[m] = (line_match != '0) || sm_full_i[m];

    // head age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (pop[m] || empty) begin
        age_q <= '0;
      end else if (!aged[m]) begin
        age_q <= age_q + 1'b1;
      end
    end
    assign aged[m] = (32'(age_q) > AgeEscapeCycles);
  end

  // arbitration with age escape
  assign eligible = head_present & ~hazard;
  assign arbiter_req = ((eligible & aged) != '0) ? (eligible & aged) : eligible;
  assign load = (eligible != '0) && (!winner_valid_q || winner_ready_i);
  assign pop = grant & {Members{load}};

  bxw_rr_arb #(
      .Requesters(Members)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (arbiter_req),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .advance_i    (load)
  );

  // one-hot request select
  always_comb begin
    selected_bits = '0;
    for (int unsigned m = 0; m < Members; m++) begin
      selected_bits = selected_bits | ({ReqWidth{grant[m]}} & ReqWidth'(head[m]));
    end
  end
  assign selected = req_t'(selected_bits);

  // winner register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_valid_q <= 1'b0;
    end else if (load) begin
      winner_valid_q <= 1'b1;
    end else if (winner_ready_i) begin
      winner_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      winner_req_q  <= selected;
      winner_set_q  <= set_hash(Cfg, selected.addr[AddrWidth-1:LineOffsetWidth]);
      winner_aged_q <= (aged & grant) != '0;
    end
  end

  assign pop_o          = pop;
  assign winner_valid_o = winner_valid_q;
  assign winner_req_o   = winner_req_q;
  assign winner_set_o   = winner_set_q;
  assign winner_aged_o  = winner_aged_q;

`ifndef SYNTHESIS
  for (genvar m = 0; m < Members; m++) begin : gen_port_checks
    sm_field_matches_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid_i[m] |-> (32'(req_i[m].sm) == FirstSm + m))
    else $error("bxw_ingress: sm field %0d on port %0d", $sampled(req_i[m].sm), FirstSm + m);

    logic [ReqWidth-1:0] request_bits;
    logic [ReqWidth-1:0] stalled_bits_q;
    logic stalled;
    logic stalled_q;

    assign request_bits = ReqWidth'(req_i[m]);
    assign stalled = req_valid_i[m] && !req_ready_o[m];

    // Keep the previous cycle in registers of this loop instead of using |=> or $stable. A
    // property in a generate loop gets one hidden past value per module in Verilator 5.052,
    // so every port would be checked against the first port's history.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= stalled;
      end
    end

    always_ff @(posedge clk_i) begin
      stalled_bits_q <= request_bits;
    end

    request_held_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> req_valid_i[m])
    else $error("bxw_ingress: request on port %0d withdrawn before it was accepted", FirstSm + m);

    request_stable_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> request_bits == stalled_bits_q)
    else $error("bxw_ingress: request on port %0d changed before it was accepted", FirstSm + m);
  end

  logic winner_stalled;

  assign winner_stalled = winner_valid_o && !winner_ready_i;

  winner_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) winner_stalled |=> winner_valid_o)
  else $error("bxw_ingress: group winner withdrawn before it was taken");

  winner_stable_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) winner_stalled |=> $stable(winner_req_o))
  else $error("bxw_ingress: group winner changed before it was taken");

  no_take_without_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) winner_ready_i |-> winner_valid_o)
  else $error("bxw_ingress: group winner taken while empty");
`endif

endmodule
