module bxw_l1_pipe_plru
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    localparam int unsigned SetWidth = l1_set_width(Cfg),
    localparam int unsigned WayWidth = l1_way_width(Cfg),
    localparam int unsigned TreeBits = Cfg.Ways - 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // victim choice for one set
    input  logic [SetWidth-1:0] set_i,
    input  logic [Cfg.Ways-1:0] valid_i,
    input  logic [Cfg.Ways-1:0] locked_i,
    output logic                found_o,
    output logic [WayWidth-1:0] way_o,

    // access of one way of the same set
    input logic                touch_i,
    input logic [WayWidth-1:0] touch_way_i
);

  localparam int unsigned Nodes = 2 * Cfg.Ways - 1;

  // a node bit set to one points the victim into its upper half
  logic [TreeBits-1:0] tree_q       [Cfg.Sets];
  logic [TreeBits-1:0] tree;
  logic [TreeBits-1:0] tree_touched;
  logic [   Nodes-1:0] available;
  logic [Cfg.Ways-1:0] free_ways;
  logic [Cfg.Ways-1:0] empty_ways;
  logic                empty_found;
  logic [WayWidth-1:0] empty_way;
  logic [WayWidth-1:0] tree_way;

  if (Cfg.Ways < 2 || Cfg.Ways != 2 ** WayWidth) begin : gen_ways_check
    $error("bxw_l1_pipe_plru: Ways must be a power of two of at least two");
  end

  assign tree = tree_q[set_i];
  assign free_ways = ~locked_i;
  assign empty_ways = free_ways & ~valid_i;

  // unallocated frames first
  always_comb begin
    empty_found = 1'b0;
    empty_way   = '0;
    for (int way = Cfg.Ways - 1; way >= 0; way--) begin
      if (empty_ways[way]) begin
        empty_found = 1'b1;
        empty_way   = WayWidth'(way);
      end
    end
  end

  // free ways under each node, leaves last
  always_comb begin
    available = '0;
    for (int way = 0; way < Cfg.Ways; way++) begin
      available[TreeBits+way] = free_ways[way];
    end
    for (int node = TreeBits - 1; node >= 0; node--) begin
      available[node] = available[2*node+1] | available[2*node+2];
    end
  end

  // walk the tree, turning away from a half with no free way
  always_comb begin
    int   node;
    logic upper;
    node = 0;
    tree_way = '0;
    for (int level = 0; level < WayWidth; level++) begin
      upper = tree[node];
      if (upper && !available[2*node+2]) begin
        upper = 1'b0;
      end else if (!upper && !available[2*node+1]) begin
        upper = 1'b1;
      end
      tree_way[WayWidth-1-level] = upper;
      node = 2 * node + 1 + int'(upper);
    end
  end

  assign found_o = available[0];
  assign way_o   = empty_found ? empty_way : tree_way;

  // point every node on the touched path away from it
  always_comb begin
    int node;
    tree_touched = tree;
    node = 0;
    for (int level = 0; level < WayWidth; level++) begin
      tree_touched[node] = !touch_way_i[WayWidth-1-level];
      node = 2 * node + 1 + int'(touch_way_i[WayWidth-1-level]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < Cfg.Sets; set++) begin
        tree_q[set] <= '0;
      end
    end else if (touch_i) begin
      tree_q[set_i] <= tree_touched;
    end
  end

`ifndef SYNTHESIS
  victim_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) found_o |-> free_ways[way_o])
  else $error("bxw_l1_pipe_plru: victim way is locked");

  victim_found_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) found_o == (free_ways != '0))
  else $error("bxw_l1_pipe_plru: free way not found");
`endif

endmodule
