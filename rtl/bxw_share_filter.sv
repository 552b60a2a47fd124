module bxw_share_filter
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned IndexWidth = $clog2(Cfg.FilterBits)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                  epoch_advance_i,
    input logic [EpochWidth-1:0] epoch_i,

    input logic                     mark_valid_i,
    input logic [LineAddrWidth-1:0] mark_line_i,

    input  logic [LineAddrWidth-1:0] check_line_i,
    input  logic [   EpochWidth-1:0] check_epoch_i,
    output logic                     check_drop_o
);

  function automatic logic [IndexWidth-1:0] filter_index(logic [LineAddrWidth-1:0] line);
    logic [IndexWidth-1:0] folded;
    folded = '0;
    for (int unsigned bit_index = 0; bit_index < LineAddrWidth; bit_index++) begin
      folded[bit_index%IndexWidth] ^= line[bit_index];
    end
    return folded;
  endfunction

  logic [Cfg.FilterBits-1:0] current_q;
  logic [Cfg.FilterBits-1:0] previous_q;
  logic [Cfg.FilterBits-1:0] next_current;
  logic [EpochWidth-1:0] epoch_before_q;
  logic [IndexWidth-1:0] mark_index;
  logic [IndexWidth-1:0] check_index;
  logic same_epoch;
  logic one_behind;
  logic current_hit;
  logic previous_hit;

  assign mark_index  = filter_index(mark_line_i);
  assign check_index = filter_index(check_line_i);

  // a mark in the cycle of an advance lands in the new current filter
  always_comb begin
    next_current = epoch_advance_i ? '0 : current_q;
    if (mark_valid_i) begin
      next_current[mark_index] = 1'b1;
    end
  end

  // rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      previous_q <= '0;
      epoch_before_q <= '0;
    end else begin
      current_q <= next_current;
      if (epoch_advance_i) begin
        previous_q <= current_q;
        epoch_before_q <= epoch_i;
      end
    end
  end

  // the previous epoch number is kept in a register, so the check needs
  // equality compares only and no 48-bit subtract. Before the first advance it
  // equals the epoch and the previous filter is empty, so no valid flag is needed.
  assign same_epoch = check_epoch_i == epoch_i;
  assign one_behind = check_epoch_i == epoch_before_q;
  assign current_hit = current_q[check_index];
  assign previous_hit = previous_q[check_index];

  assign check_drop_o = !((same_epoch && !current_hit) ||
                          (one_behind && !current_hit && !previous_hit));

`ifndef SYNTHESIS
  // filters rotate only on an advance
  filter_rotates_on_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !epoch_advance_i |=> previous_q == $past(
      previous_q
  ))
  else $error("bxw_share_filter: previous filter changed without an epoch advance");

  filter_rotation_moves_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_advance_i |=> previous_q == $past(
      current_q
  ))
  else $error("bxw_share_filter: previous filter is not the old current filter");

  filter_mark_visible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_i |=> current_q[$past(
      mark_index
  )])
  else $error("bxw_share_filter: mark not visible in the next cycle");

  filter_marks_only_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !epoch_advance_i |=> (current_q & $past(
      current_q
  )) == $past(
      current_q
  ))
  else $error("bxw_share_filter: current filter lost a bit without an epoch advance");

  // the epoch source steps by one at each advance and holds otherwise
  epoch_steps_on_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_advance_i |=> epoch_i == $past(
      epoch_i
  ) + 1'b1)
  else $error("bxw_share_filter: epoch did not step at an advance");

  epoch_holds_between_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !epoch_advance_i |=> $stable(epoch_i))
  else $error("bxw_share_filter: epoch changed without an advance");

  check_drop_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {check_line_i, check_epoch_i}
  ) |-> !$isunknown(
      check_drop_o
  ))
  else $error("bxw_share_filter: check result unknown");

  initial
    assert (Cfg.FilterBits == (1 << IndexWidth))
    else $error("bxw_share_filter: filter size must be a power of two");
`endif

endmodule
