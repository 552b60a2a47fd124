// replay passes, read by the harness through dpi
module bxw_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic replay_i,
    input logic pool_replay_i
);

  import "DPI-C" function void bxw_probe_replay_pass(input bit pool);

  always_ff @(posedge clk_i) begin
    if (rst_ni && replay_i) begin
      bxw_probe_replay_pass(pool_replay_i);
    end
  end

endmodule

bind bxw_ingress bxw_probe u_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .replay_i     (take_replay),
    .pool_replay_i(flight_push.pool_wake)
);
