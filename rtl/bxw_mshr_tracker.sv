module bxw_mshr_tracker
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Trackers = Cfg.Trackers,
    localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers),
    localparam int unsigned CountWidth = $clog2(Cfg.Trackers + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation at t3
    input logic                      alloc_valid_i,
    input logic [TrackerIdWidth-1:0] alloc_index_i,
    input logic [ LineAddrWidth-1:0] alloc_line_i,
    input logic                      through_i,

    // write address sent by the drain
    input logic                      issue_valid_i,
    input logic [TrackerIdWidth-1:0] issue_index_i,

    // write responses
    input logic                  b_valid_i,
    input logic [AxiIdWidth-1:0] b_id_i,
    input logic [           1:0] b_resp_i,

    // line held by any entry, for the read issue check
    input  logic [LineAddrWidth-1:0] read_line_i,
    output logic                     read_match_o,

    // line held by any entry, for the victim fill check at t2
    input  logic [LineAddrWidth-1:0] cam_line_i,
    output logic                     cam_hit_o,

    // line held by any entry, for the atomic issue check
    input  logic [LineAddrWidth-1:0] atomic_line_i,
    output logic                     atomic_hit_o,

    // write-throughs keep their entry from the b response until the acknowledge is sent
    output logic                      settled_o,
    input  logic                      free_i,
    input  logic [TrackerIdWidth-1:0] free_index_i,
    output logic                      free_ok_o,

    // line written by another entry awaiting its response, for the drain
    input  logic [ LineAddrWidth-1:0] write_line_i,
    input  logic [TrackerIdWidth-1:0] write_index_i,
    output logic                      write_match_o,

    output logic                      ok_o,
    output logic [TrackerIdWidth-1:0] index_o,
    output logic                      offered_o,
    output logic                      freed_o,
    output logic                      error_o,
    output logic [ LineAddrWidth-1:0] error_line_o
);

  logic [      Trackers-1:0] valid_q;
  logic [      Trackers-1:0] in_flight_q;
  logic [      Trackers-1:0] through_q;
  logic [      Trackers-1:0] settled_q;
  logic [      Trackers-1:0] atomic_hit;
  logic                      b_through;
  logic                      b_release;
  logic                      release_valid;
  logic [TrackerIdWidth-1:0] release_index;
  logic [ LineAddrWidth-1:0] line_q        [Trackers];
  logic [    CountWidth-1:0] free_count;

  logic [TrackerIdWidth-1:0] b_index;
  logic [      Trackers-1:0] read_hit;
  logic [      Trackers-1:0] cam_hit;
  logic [      Trackers-1:0] write_hit;

  assign b_index = b_id_i[TrackerIdWidth-1:0];

  // a plain write frees its entry at b, a write-through when its acknowledge has been sent
  assign b_through = through_q[b_index];
  assign b_release = b_valid_i && !b_through;
  assign free_ok_o = !b_release;
  assign release_valid = b_release || free_i;
  assign release_index = b_release ? b_index : free_index_i;
  assign settled_o = b_valid_i && b_through;

  // entries
  for (genvar i = 0; i < Trackers; i++) begin : gen_entry
    logic alloc_here;
    logic issue_here;
    logic b_here;
    logic release_here;

    assign alloc_here   = alloc_valid_i && alloc_index_i == TrackerIdWidth'(i);
    assign issue_here   = issue_valid_i && issue_index_i == TrackerIdWidth'(i);
    assign b_here       = b_valid_i && b_index == TrackerIdWidth'(i);
    assign release_here = release_valid && release_index == TrackerIdWidth'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]     <= 1'b0;
        in_flight_q[i] <= 1'b0;
      end else if (alloc_here) begin
        valid_q[i]     <= 1'b1;
        in_flight_q[i] <= 1'b0;
      end else if (b_here) begin
        valid_q[i]     <= b_through;
        in_flight_q[i] <= 1'b0;
      end else if (issue_here) begin
        in_flight_q[i] <= 1'b1;
      end else if (release_here) begin
        valid_q[i] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        through_q[i] <= 1'b0;
        settled_q[i] <= 1'b0;
      end else if (alloc_here) begin
        through_q[i] <= through_i;
        settled_q[i] <= 1'b0;
      end else if (b_here) begin
        settled_q[i] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[i] <= alloc_line_i;
      end
    end

    assign read_hit[i] = valid_q[i] && !settled_q[i] && line_q[i] == read_line_i;
    assign cam_hit[i] = valid_q[i] && !settled_q[i] && line_q[i] == cam_line_i;
    assign atomic_hit[i] = valid_q[i] && !settled_q[i] && line_q[i] == atomic_line_i;
    assign write_hit[i] = in_flight_q[i] && line_q[i] == write_line_i &&
        write_index_i != TrackerIdWidth'(i);
  end

  assign read_match_o  = |read_hit;
  assign cam_hit_o     = |cam_hit;
  assign atomic_hit_o  = |atomic_hit;
  assign write_match_o = |write_hit;

  bxw_mshr_free_list #(
      .Cfg    (Cfg),
      .Entries(Trackers)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (alloc_valid_i),
      .release_i      (release_valid),
      .release_index_i(release_index),
      .ok_o           (ok_o),
      .index_o        (index_o),
      .offered_o      (offered_o),
      .count_o        (free_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_o <= 1'b0;
      error_o <= 1'b0;
    end else begin
      freed_o <= release_valid;
      error_o <= b_release && b_resp_i >= 2'b10;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      error_line_o <= line_q[b_index];
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !valid_q[alloc_index_i]);
  a_alloc_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> offered_o && alloc_index_i == index_o);
  a_issue_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> valid_q[issue_index_i] && !in_flight_q[issue_index_i]);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i |-> AxiIdWidth'(b_index) == b_id_i && valid_q[b_index] && in_flight_q[b_index]);
  a_release_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_i |-> free_ok_o && valid_q[free_index_i] && through_q[free_index_i] &&
      settled_q[free_index_i]);
  a_b_not_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i && alloc_valid_i |-> b_index != alloc_index_i);
  a_count_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      valid_q
  ) + int'(free_count) == Trackers);
`endif

endmodule
