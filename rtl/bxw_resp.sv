module bxw_resp
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter int unsigned Sources = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // responses from the units
    input  logic                 rsp_valid_i[Sources],
    output logic                 rsp_ready_o[Sources],
    input  logic [SmIdWidth-1:0] rsp_sm_i   [Sources],
    input  rsp_t                 rsp_i      [Sources],

    // sm response channels
    output logic rsp_valid_o[Cfg.NumSm],
    input  logic rsp_ready_i[Cfg.NumSm],
    output rsp_t rsp_o      [Cfg.NumSm]
);

  localparam int unsigned SmIndexWidth = (Cfg.NumSm > 1) ? $clog2(Cfg.NumSm) : 1;
  localparam int unsigned SourceIndexWidth = (Sources > 1) ? $clog2(Sources) : 1;
  localparam int unsigned RspWidth = $bits(rsp_t);
  localparam int unsigned QueueCountWidth = $clog2(Cfg.RspQueueDepth + 1);

  logic                    active_q;
  logic [     Sources-1:0] accept;
  logic [SmIndexWidth-1:0] target     [  Sources];
  logic [   Cfg.NumSm-1:0] queue_full;
  logic [   Cfg.NumSm-1:0] push;
  logic [    RspWidth-1:0] push_bits  [Cfg.NumSm];
  logic [     Sources-1:0] grant      [Cfg.NumSm];
  logic [     Sources-1:0] granted;

  if (Sources == 0) begin : gen_parameter_check
    $error("bxw_resp: at least one source is needed");
  end

  // sources accepted only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // sources
  for (genvar k = 0; k < Sources; k++) begin : gen_source
    assign target[k] = rsp_sm_i[k][SmIndexWidth-1:0];
    assign rsp_ready_o[k] = active_q && !queue_full[target[k]] && granted[k];
    assign accept[k] = rsp_valid_i[k] && rsp_ready_o[k];
  end

  // a request holds its grant until its queue takes it
  always_comb begin
    granted = '0;
    for (int unsigned s = 0; s < Cfg.NumSm; s++) begin
      granted = granted | grant[s];
    end
  end

  // per-sm output queues
  for (genvar s = 0; s < Cfg.NumSm; s++) begin : gen_sm
    logic [         Sources-1:0] request;
    logic [         Sources-1:0] hit;
    logic                        empty;
    // verilator lint_off UNUSEDSIGNAL
    // the selects use the one-hot grant, and the ready uses the full flag only
    logic [SourceIndexWidth-1:0] grant_index;
    logic [ QueueCountWidth-1:0] count;
    logic                        almost_full;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      for (int unsigned k = 0; k < Sources; k++) begin
        request[k] = rsp_valid_i[k] && (32'(target[k]) == s);
      end
    end

    bxw_rr_arb #(
        .Requesters(Sources)
    ) u_arbiter (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request),
        .grant_o      (grant[s]),
        .grant_index_o(grant_index),
        .advance_i    (push[s])
    );

    always_comb begin
      hit          = '0;
      push_bits[s] = '0;
      for (int unsigned k = 0; k < Sources; k++) begin
        hit[k]       = accept[k] && (32'(target[k]) == s);
        push_bits[s] = push_bits[s] | ({RspWidth{hit[k]}} & RspWidth'(rsp_i[k]));
      end
    end
    assign push[s] = (hit != '0);

    bxw_fifo #(
        .T    (rsp_t),
        .Depth(Cfg.RspQueueDepth)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (push[s]),
        .data_i       (rsp_t'(push_bits[s])),
        .full_o       (queue_full[s]),
        .pop_i        (rsp_valid_o[s] && rsp_ready_i[s]),
        .data_o       (rsp_o[s]),
        .empty_o      (empty),
        .count_o      (count),
        .almost_full_o(almost_full)
    );

    assign rsp_valid_o[s] = !empty;
  end

`ifndef SYNTHESIS
  // each accepted response enters exactly one queue, and no queue is written
  // without an accepted response
  accepted_equals_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(accept) == $countones(push))
  else $error("bxw_resp: accepted and queued response counts differ");

  for (genvar k = 0; k < Sources; k++) begin : gen_source_checks
    logic [RspWidth-1:0] source_bits;
    logic [SmIdWidth+RspWidth-1:0] source_word;
    logic [SmIdWidth+RspWidth-1:0] stalled_word_q;
    logic stalled;
    logic stalled_q;

    assign source_bits = RspWidth'(rsp_i[k]);
    assign source_word = {rsp_sm_i[k], source_bits};
    assign stalled = rsp_valid_i[k] && !rsp_ready_o[k];

    // Keep the previous cycle in registers of this loop instead of using |=> or $stable. A
    // property in a generate loop gets one hidden past value per module in Verilator 5.052,
    // so every source would be checked against the first source's history.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= stalled;
      end
    end

    always_ff @(posedge clk_i) begin
      stalled_word_q <= source_word;
    end

    target_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rsp_valid_i[k] |-> (32'(rsp_sm_i[k]) < Cfg.NumSm))
    else $error("bxw_resp: source %0d targets sm %0d", k, $sampled(rsp_sm_i[k]));

    queued_data_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     accept[k] |-> (push_bits[target[k]] == source_bits))
    else $error("bxw_resp: response from source %0d queued with other data", k);

    source_held_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> rsp_valid_i[k])
    else $error("bxw_resp: source %0d withdrew a response before it was accepted", k);

    source_stable_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> source_word == stalled_word_q)
    else $error("bxw_resp: source %0d changed a response before it was accepted", k);
  end

  for (genvar s = 0; s < Cfg.NumSm; s++) begin : gen_sm_checks
    logic [RspWidth-1:0] output_bits;
    logic [RspWidth-1:0] stalled_bits_q;
    logic stalled;
    logic stalled_q;

    assign output_bits = RspWidth'(rsp_o[s]);
    assign stalled = rsp_valid_o[s] && !rsp_ready_i[s];

    // previous cycle kept per loop iteration, as for the sources
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= stalled;
      end
    end

    always_ff @(posedge clk_i) begin
      stalled_bits_q <= output_bits;
    end

    response_held_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> rsp_valid_o[s])
    else $error("bxw_resp: response to sm %0d withdrawn before it was taken", s);

    response_stable_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> output_bits == stalled_bits_q)
    else $error("bxw_resp: response to sm %0d changed before it was taken", s);
  end
`endif

endmodule
