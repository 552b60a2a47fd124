module bxw_tagpipe_victim
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned WayWidth = way_width(Cfg),
    localparam int unsigned RrpvWidth = 2
) (
    input  logic [ Cfg.Ways-1:0]                valid_i,
    input  logic [ Cfg.Ways-1:0]                busy_i,
    input  logic [ Cfg.Ways-1:0]                shared_i,
    input  logic [ Cfg.Ways-1:0]                dirty_i,
    input  logic [ Cfg.Ways-1:0][RrpvWidth-1:0] rrpv_i,
    input  logic                                low_budget_i,
    input  logic                                fill_i,
    output logic                                found_o,
    output logic                                unshared_o,
    output logic [ WayWidth-1:0]                way_o,
    output logic [RrpvWidth-1:0]                age_o
);

  localparam logic [RrpvWidth-1:0] RrpvDistant = '1;
  localparam int unsigned RrpvLevels = 2 ** RrpvWidth;

  logic [Cfg.Ways-1:0] empty_ways;
  logic [Cfg.Ways-1:0] eligible_ways;
  logic [Cfg.Ways-1:0] unshared_ways;
  logic [Cfg.Ways-1:0] clean_ways;
  logic [Cfg.Ways-1:0] candidate_ways;
  logic [RrpvLevels-1:0][Cfg.Ways-1:0] ways_at_level;
  logic [Cfg.Ways-1:0] chosen_ways;
  logic [RrpvWidth-1:0] chosen_level;

  // candidate pools
  assign empty_ways = ~valid_i & ~busy_i;
  assign eligible_ways = valid_i & ~busy_i;
  assign unshared_ways = eligible_ways & ~shared_i;
  assign clean_ways = unshared_ways & ~dirty_i;

  // any way a retried miss could take without an eviction job
  assign unshared_o = |unshared_ways;

  // a victim fill may only displace a clean line without sharers
  always_comb begin
    if (fill_i) begin
      candidate_ways = clean_ways;
    end else if (low_budget_i && |unshared_ways) begin
      candidate_ways = unshared_ways;
    end else begin
      candidate_ways = eligible_ways;
    end
  end

  // highest rrpv among candidates
  always_comb begin
    for (int level = 0; level < RrpvLevels; level++) begin
      for (int w = 0; w < Cfg.Ways; w++) begin
        ways_at_level[level][w] = candidate_ways[w] && (rrpv_i[w] == RrpvWidth'(level));
      end
    end
    chosen_level = '0;
    chosen_ways  = ways_at_level[0];
    for (int level = 1; level < RrpvLevels; level++) begin
      if (|ways_at_level[level]) begin
        chosen_level = RrpvWidth'(level);
        chosen_ways  = ways_at_level[level];
      end
    end
  end

  // lowest index wins, empty ways first
  always_comb begin
    way_o = '0;
    if (|empty_ways) begin
      for (int w = Cfg.Ways - 1; w >= 0; w--) begin
        if (empty_ways[w]) way_o = WayWidth'(w);
      end
    end else begin
      for (int w = Cfg.Ways - 1; w >= 0; w--) begin
        if (chosen_ways[w]) way_o = WayWidth'(w);
      end
    end
  end

  assign found_o = |empty_ways || |candidate_ways;
  assign age_o   = (|empty_ways) ? '0 : RrpvDistant - chosen_level;

endmodule
