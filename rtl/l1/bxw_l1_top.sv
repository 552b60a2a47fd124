module bxw_l1_top
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type sm_req_t = bxw_l1_pkg::l1_req_t,
    parameter type sm_rsp_t = bxw_l1_pkg::l1_rsp_t,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter type inv_t = bxw_pkg::inv_t,
    parameter type ack_t = bxw_pkg::ack_t
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [SmIdWidth-1:0] sm_id_i,

    // sm side
    input  logic    sm_req_valid_i,
    output logic    sm_req_ready_o,
    input  sm_req_t sm_req_i,
    output logic    sm_rsp_valid_o,
    input  logic    sm_rsp_ready_i,
    output sm_rsp_t sm_rsp_o,

    // slice ports
    output logic                  req_valid_o [Cfg.SlicePorts],
    input  logic                  req_ready_i [Cfg.SlicePorts],
    output req_t                  req_o       [Cfg.SlicePorts],
    input  logic                  rsp_valid_i [Cfg.SlicePorts],
    output logic                  rsp_ready_o [Cfg.SlicePorts],
    input  rsp_t                  rsp_i       [Cfg.SlicePorts],
    input  logic                  inv_valid_i [Cfg.SlicePorts],
    input  inv_t                  inv_i       [Cfg.SlicePorts],
    output logic                  inv_credit_o[Cfg.SlicePorts],
    output logic                  ack_valid_o [Cfg.SlicePorts],
    output ack_t                  ack_o       [Cfg.SlicePorts],
    input  logic [EpochWidth-1:0] epoch_i     [Cfg.SlicePorts]
);

  logic rst_n;

  // intake and pipe
  logic op_valid;
  l1_op_t op;
  logic op_take;
  logic fence_done;
  l1_return_t reservation_return;
  logic counted_take;
  logic outstanding_zero;
  logic miss_free;
  logic store_free;
  logic rsp_free;
  logic slot_free[Cfg.SlicePorts];
  logic fill_starved;

  // invalidation buffers
  logic inv_head_valid[Cfg.SlicePorts];
  inv_t inv_head[Cfg.SlicePorts];
  logic inv_take[Cfg.SlicePorts];
  logic inv_done[Cfg.SlicePorts];

  // sector state
  logic [MaxL1SetWidth-1:0] state_set;
  frame_state_t state_read[Cfg.Ways];
  sector_drop_t drop;
  frame_alloc_t frame_alloc;
  logic acquire;
  install_t install;
  sector_drop_t error_drop;
  logic advance[Cfg.SlicePorts];
  logic [HintEpochWidth-1:0] advance_epoch[Cfg.SlicePorts];
  logic [EpochWidth-1:0] port_epoch[Cfg.SlicePorts];

  // miss entries
  miss_lookup_t lookup;
  logic merge_found;
  logic [MaxMissIdWidth-1:0] merge_index;
  logic [Cfg.Ways-1:0] locked_ways;
  logic mark_line_valid;
  logic [LineAddrWidth-1:0] mark_line;
  logic mark_all;
  logic miss_alloc_valid;
  miss_alloc_t miss_alloc;
  logic [MaxMissIdWidth-1:0] miss_alloc_index;
  logic miss_merge_valid;
  logic [MaxMissIdWidth-1:0] miss_merge_index;
  logic [ReqTagWidth-1:0] miss_merge_tag;
  logic fill_valid[Cfg.SlicePorts];
  logic read_seen[Cfg.SlicePorts];
  logic [ReqTagWidth-1:0] read_seen_tag[Cfg.SlicePorts];
  rsp_t fill[Cfg.SlicePorts];
  logic fill_ready[Cfg.SlicePorts];
  bank_write_t fill_write;
  logic fill_grant;
  logic answer_valid;
  answer_t answer;
  logic answer_ready;

  // banks and victim fills
  logic bank_read_valid;
  bank_addr_t bank_read;
  logic [SectorBits-1:0] bank_read_data;
  bank_write_t bank_write;
  victim_readout_t victim;
  logic vf_valid[Cfg.SlicePorts];
  req_t vf[Cfg.SlicePorts];
  logic vf_ready[Cfg.SlicePorts];
  logic vf_done[Cfg.SlicePorts];
  logic [ReqTagWidth-1:0] vf_done_tag[Cfg.SlicePorts];

  // slice requests and sm responses
  logic push_valid[Cfg.SlicePorts];
  req_t push;
  logic store_alloc_valid;
  store_entry_t store_alloc;
  logic [MaxStoreIdWidth-1:0] store_alloc_index;
  logic p3_rsp_valid;
  l1_rsp_t p3_rsp;
  logic store_rsp_valid[Cfg.SlicePorts];
  rsp_t store_rsp[Cfg.SlicePorts];
  logic store_rsp_ready[Cfg.SlicePorts];

  bxw_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  bxw_l1_intake #(
      .Cfg     (Cfg),
      .sm_req_t(sm_req_t)
  ) u_intake (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sm_req_valid_i    (sm_req_valid_i),
      .sm_req_ready_o    (sm_req_ready_o),
      .sm_req_i          (sm_req_i),
      .op_valid_o        (op_valid),
      .op_o              (op),
      .op_take_i         (op_take),
      .fence_done_i      (fence_done),
      .return_i          (reservation_return),
      .miss_free_i       (miss_free),
      .store_free_i      (store_free),
      .rsp_free_i        (rsp_free),
      .slot_free_i       (slot_free),
      .fill_starved_i    (fill_starved),
      .counted_take_o    (counted_take),
      .outstanding_zero_i(outstanding_zero)
  );

  bxw_l1_pipe #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .inv_t(inv_t)
  ) u_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .op_valid_i         (op_valid),
      .op_i               (op),
      .op_take_o          (op_take),
      .fence_done_o       (fence_done),
      .return_o           (reservation_return),
      .inv_valid_i        (inv_head_valid),
      .inv_i              (inv_head),
      .inv_take_o         (inv_take),
      .inv_done_o         (inv_done),
      .state_set_o        (state_set),
      .state_i            (state_read),
      .drop_o             (drop),
      .alloc_o            (frame_alloc),
      .acquire_o          (acquire),
      .lookup_o           (lookup),
      .merge_found_i      (merge_found),
      .merge_index_i      (merge_index),
      .locked_ways_i      (locked_ways),
      .mark_line_valid_o  (mark_line_valid),
      .mark_line_o        (mark_line),
      .mark_all_o         (mark_all),
      .miss_alloc_valid_o (miss_alloc_valid),
      .miss_alloc_o       (miss_alloc),
      .miss_alloc_index_i (miss_alloc_index),
      .miss_merge_valid_o (miss_merge_valid),
      .miss_merge_index_o (miss_merge_index),
      .miss_merge_tag_o   (miss_merge_tag),
      .bank_read_valid_o  (bank_read_valid),
      .bank_read_o        (bank_read),
      .bank_read_data_i   (bank_read_data),
      .bank_write_o       (bank_write),
      .victim_o           (victim),
      .push_valid_o       (push_valid),
      .push_o             (push),
      .epoch_i            (port_epoch),
      .store_alloc_valid_o(store_alloc_valid),
      .store_alloc_o      (store_alloc),
      .store_alloc_index_i(store_alloc_index),
      .p3_rsp_valid_o     (p3_rsp_valid),
      .p3_rsp_o           (p3_rsp),
      .sm_id_i            (sm_id_i)
  );

  bxw_l1_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .read_set_i     (state_set),
      .read_o         (state_read),
      .drop_i         (drop),
      .alloc_i        (frame_alloc),
      .acquire_i      (acquire),
      .install_i      (install),
      .error_drop_i   (error_drop),
      .advance_i      (advance),
      .advance_epoch_i(advance_epoch)
  );

  bxw_l1_miss #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_miss (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .lookup_i         (lookup),
      .merge_found_o    (merge_found),
      .merge_index_o    (merge_index),
      .locked_ways_o    (locked_ways),
      .mark_line_valid_i(mark_line_valid),
      .mark_line_i      (mark_line),
      .mark_all_i       (mark_all),
      .alloc_valid_i    (miss_alloc_valid),
      .alloc_i          (miss_alloc),
      .alloc_index_o    (miss_alloc_index),
      .merge_valid_i    (miss_merge_valid),
      .merge_index_i    (miss_merge_index),
      .merge_tag_i      (miss_merge_tag),
      .fill_valid_i     (fill_valid),
      .fill_i           (fill),
      .fill_ready_o     (fill_ready),
      .read_seen_i      (read_seen),
      .read_seen_tag_i  (read_seen_tag),
      .epoch_i          (port_epoch),
      .fill_write_o     (fill_write),
      .fill_grant_i     (fill_grant),
      .install_o        (install),
      .fill_starved_o   (fill_starved),
      .answer_valid_o   (answer_valid),
      .answer_o         (answer),
      .answer_ready_i   (answer_ready),
      .free_o           (miss_free)
  );

  bxw_l1_data #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .read_valid_i (bank_read_valid),
      .read_i       (bank_read),
      .read_data_o  (bank_read_data),
      .write_i      (bank_write),
      .victim_i     (victim),
      .fill_write_i (fill_write),
      .fill_grant_o (fill_grant),
      .vf_valid_o   (vf_valid),
      .vf_o         (vf),
      .vf_ready_i   (vf_ready),
      .vf_done_i    (vf_done),
      .vf_done_tag_i(vf_done_tag),
      .sm_id_i      (sm_id_i)
  );

  for (genvar port = 0; port < Cfg.SlicePorts; port++) begin : gen_port
    bxw_l1_port #(
        .Cfg  (Cfg),
        .req_t(req_t),
        .rsp_t(rsp_t),
        .inv_t(inv_t),
        .ack_t(ack_t)
    ) u_port (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .req_valid_o      (req_valid_o[port]),
        .req_ready_i      (req_ready_i[port]),
        .req_o            (req_o[port]),
        .rsp_valid_i      (rsp_valid_i[port]),
        .rsp_ready_o      (rsp_ready_o[port]),
        .rsp_i            (rsp_i[port]),
        .inv_valid_i      (inv_valid_i[port]),
        .inv_i            (inv_i[port]),
        .inv_credit_o     (inv_credit_o[port]),
        .ack_valid_o      (ack_valid_o[port]),
        .ack_o            (ack_o[port]),
        .epoch_i          (epoch_i[port]),
        .push_valid_i     (push_valid[port]),
        .push_i           (push),
        .slot_free_o      (slot_free[port]),
        .vf_valid_i       (vf_valid[port]),
        .vf_i             (vf[port]),
        .vf_ready_o       (vf_ready[port]),
        .fill_valid_o     (fill_valid[port]),
        .fill_o           (fill[port]),
        .fill_ready_i     (fill_ready[port]),
        .store_rsp_valid_o(store_rsp_valid[port]),
        .store_rsp_o      (store_rsp[port]),
        .store_rsp_ready_i(store_rsp_ready[port]),
        .vf_done_o        (vf_done[port]),
        .vf_done_tag_o    (vf_done_tag[port]),
        .read_seen_o      (read_seen[port]),
        .read_seen_tag_o  (read_seen_tag[port]),
        .inv_head_valid_o (inv_head_valid[port]),
        .inv_head_o       (inv_head[port]),
        .inv_take_i       (inv_take[port]),
        .inv_done_i       (inv_done[port]),
        .epoch_o          (port_epoch[port]),
        .advance_o        (advance[port])
    );

    assign advance_epoch[port] = port_epoch[port][HintEpochWidth-1:0];
  end

  bxw_l1_resp #(
      .Cfg     (Cfg),
      .sm_rsp_t(sm_rsp_t),
      .rsp_t   (rsp_t)
  ) u_resp (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .sm_rsp_valid_o     (sm_rsp_valid_o),
      .sm_rsp_ready_i     (sm_rsp_ready_i),
      .sm_rsp_o           (sm_rsp_o),
      .p3_rsp_valid_i     (p3_rsp_valid),
      .p3_rsp_i           (p3_rsp),
      .rsp_free_o         (rsp_free),
      .answer_valid_i     (answer_valid),
      .answer_i           (answer),
      .answer_ready_o     (answer_ready),
      .store_rsp_valid_i  (store_rsp_valid),
      .store_rsp_i        (store_rsp),
      .store_rsp_ready_o  (store_rsp_ready),
      .store_alloc_valid_i(store_alloc_valid),
      .store_alloc_i      (store_alloc),
      .store_alloc_index_o(store_alloc_index),
      .store_free_o       (store_free),
      .error_drop_o       (error_drop),
      .counted_take_i     (counted_take),
      .outstanding_zero_o (outstanding_zero)
  );

`ifndef SYNTHESIS
  localparam int unsigned CountWidth = 10;

  logic [CountWidth-1:0] queue_count_q[Cfg.SlicePorts];
  logic [CountWidth-1:0] inv_held_q[Cfg.SlicePorts];
  logic [CountWidth-1:0] credit_owed_q[Cfg.SlicePorts];
  logic [CountWidth-1:0] miss_live_q;
  logic [CountWidth-1:0] store_live_q;
  logic [CountWidth-1:0] sm_open_q;

  // shadow counts of entries and slots in use
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      miss_live_q  <= '0;
      store_live_q <= '0;
      sm_open_q    <= '0;
    end else begin
      miss_live_q <= miss_live_q + CountWidth'(miss_alloc_valid) - CountWidth'(miss_free);
      store_live_q <= store_live_q + CountWidth'(store_alloc_valid) - CountWidth'(store_free);
      sm_open_q <= sm_open_q + CountWidth'(sm_req_valid_i && sm_req_ready_o) -
          CountWidth'(sm_rsp_valid_o && sm_rsp_ready_i);
    end
  end

  for (genvar port = 0; port < Cfg.SlicePorts; port++) begin : gen_port_checks
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        queue_count_q[port] <= '0;
        inv_held_q[port]    <= '0;
        credit_owed_q[port] <= '0;
      end else begin
        queue_count_q[port] <= queue_count_q[port] + CountWidth'(push_valid[port]) -
            CountWidth'(slot_free[port]);
        inv_held_q[port] <= inv_held_q[port] + CountWidth'(inv_valid_i[port]) -
            CountWidth'(ack_valid_o[port]);
        credit_owed_q[port] <= credit_owed_q[port] + CountWidth'(inv_valid_i[port]) -
            CountWidth'(inv_credit_o[port]);
      end
    end

    push_into_free_slot :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(queue_count_q[port]) + 32'(push_valid[port]) <= Cfg.PortQueueDepth + 32'(slot_free[port]))
    else $error("bxw_l1_top: push into a full request queue of port %0d", port);

    ack_only_for_held :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      ack_valid_o[port] |-> inv_held_q[port] != '0)
    else $error("bxw_l1_top: acknowledge without an invalidation on port %0d", port);

    inv_within_credits :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(credit_owed_q[port]) <= Cfg.InvEntries)
    else $error("bxw_l1_top: more invalidations held than credits on port %0d", port);

    credit_only_when_owed :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      inv_credit_o[port] |-> credit_owed_q[port] != '0)
    else $error("bxw_l1_top: credit returned beyond invalidations received on port %0d", port);

    // the slice handshake, with the offered request kept in flops
    logic req_stalled_q;
    req_t req_offered_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        req_stalled_q <= 1'b0;
      end else begin
        req_stalled_q <= req_valid_o[port] && !req_ready_i[port];
      end
    end

    always_ff @(posedge clk_i) begin
      req_offered_q <= req_o[port];
    end

    req_held_until_ready :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      req_stalled_q |-> req_valid_o[port] && req_o[port] == req_offered_q)
    else $error("bxw_l1_top: request withdrawn on port %0d", port);

    req_carries_sm_id :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      req_valid_o[port] |-> req_o[port].sm == sm_id_i)
    else $error("bxw_l1_top: request on port %0d carries sm %0d", port, $sampled(req_o[port].sm));
  end

  // the strap holds still once reset is released
  logic                 sm_id_seen_q;
  logic [SmIdWidth-1:0] sm_id_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sm_id_seen_q <= 1'b0;
    end else begin
      sm_id_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    sm_id_q <= sm_id_i;
  end

  sm_id_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n) sm_id_seen_q |-> sm_id_i == sm_id_q)
  else $error("bxw_l1_top: sm_id_i changed out of reset");

  miss_entries_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    32'(miss_live_q) + 32'(miss_alloc_valid) <= Cfg.MissEntries + 32'(miss_free))
  else $error("bxw_l1_top: more miss entries allocated than exist");

  store_entries_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    32'(store_live_q) + 32'(store_alloc_valid) <= Cfg.StoreEntries + 32'(store_free))
  else $error("bxw_l1_top: more store entries allocated than exist");

  // a mark in the cycle of an install wins
  no_install_beside_acquire :
  assert property (@(posedge clk_i) disable iff (!rst_n) install.valid |-> !mark_all)
  else $error("bxw_l1_top: fill installed in the cycle of an acquire");

  no_install_into_dropped_line :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !(install.valid && mark_line_valid && drop.valid && drop.set == install.set &&
      drop.way == install.way))
  else $error("bxw_l1_top: fill of a marked line installed in the cycle of its mark");

  // every response answers an accepted request
  response_for_request :
  assert property (@(posedge clk_i) disable iff (!rst_n) sm_rsp_valid_o |-> sm_open_q != '0)
  else $error("bxw_l1_top: sm response without an open request");

  logic    sm_rsp_stalled_q;
  sm_rsp_t sm_rsp_offered_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sm_rsp_stalled_q <= 1'b0;
    end else begin
      sm_rsp_stalled_q <= sm_rsp_valid_o && !sm_rsp_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sm_rsp_offered_q <= sm_rsp_o;
  end

  sm_rsp_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    sm_rsp_stalled_q |-> sm_rsp_valid_o && sm_rsp_o == sm_rsp_offered_q)
  else $error("bxw_l1_top: sm response withdrawn before it was taken");
`endif

endmodule
