module bxw_cover_points
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs),
    localparam int unsigned CreditWidth = $clog2(Cfg.LinkCredits + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // top-level ports
    input logic                  inv_valid_i [Cfg.NumSm],
    input logic                  inv_credit_i[Cfg.NumSm],
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic                  rvalid_i,
    input logic                  rready_i,
    input logic                  rlast_i,
    input logic [AxiIdWidth-1:0] rid_i,
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [           5:0] awatop_i,
    input logic [           1:0] awburst_i,

    // signals between units
    input logic         job_valid_i,
    input job_cmd_t     job_cmd_i,
    input logic         job_done_valid_i,
    input logic [JobIdWidth-1:0] job_done_index_i,
    input logic         append_valid_i,
    input mshr_append_t append_i,
    input logic         replay_entry_valid_i[Cfg.ReplayDepth],
    input events_t      events_i,
    input logic         error_status_i,
    input logic         held_used_i,
    input logic [3:0]   rmw_forward_i,

    // per sm sends of the back-invalidation unit
    input logic [Cfg.Jobs-1:0] inv_pending_i[Cfg.NumSm],
    input logic [Cfg.NumSm-1:0] inv_send_i,

    // tag pipeline at T3
    input logic           t3_fire_i,
    input op_t            t3_op_i,
    input logic           t3_victim_fill_i,
    input logic           t3_fill_keep_i,
    input logic           t3_line_hit_i,
    input logic           t3_resident_fill_ok_i,
    input logic           t3_victim_valid_i,
    input logic           t3_mshr_live_i,
    input logic           t3_tracker_hit_i,
    input logic           t3_own_job_live_i,
    input logic           t3_older_replay_i,
    input logic           t3_check_drop_i,
    input logic           t3_same_epoch_i,
    input logic           t3_one_behind_i,
    input logic           t3_replay_i,
    input replay_wait_e   t3_replay_wait_i,
    input logic           t3_append_ok_i,
    input line_mode_e     t3_share_mode_i,
    input line_mode_e     t3_line_mode_i,
    input logic [Sectors-1:0] t3_sector_valid_i,
    input logic [Sectors-1:0] t3_sector_dirty_i
);

  localparam logic [5:0] AtopLoadAdd = 6'b100000;
  localparam logic [5:0] AtopLoadClear = 6'b100001;
  localparam logic [5:0] AtopLoadExclusiveOr = 6'b100010;
  localparam logic [5:0] AtopLoadSet = 6'b100011;
  localparam logic [5:0] AtopLoadSignedMax = 6'b100100;
  localparam logic [5:0] AtopLoadSignedMin = 6'b100101;
  localparam logic [5:0] AtopLoadUnsignedMax = 6'b100110;
  localparam logic [5:0] AtopLoadUnsignedMin = 6'b100111;
  localparam logic [5:0] AtopSwap = 6'b110000;
  localparam logic [5:0] AtopCompare = 6'b110001;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // shadow of the job table, from job commands and job-done broadcasts
  logic [LineAddrWidth-1:0] job_line_q[Cfg.Jobs];
  logic [Cfg.Jobs-1:0] job_live_q;
  logic [Cfg.Jobs-1:0] same_line_live;
  logic [JobIndexWidth-1:0] done_index;

  assign done_index = JobIndexWidth'(job_done_index_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_live_q <= '0;
    end else begin
      if (job_done_valid_i) begin
        job_live_q[done_index] <= 1'b0;
      end
      if (job_valid_i && job_cmd_i.create) begin
        job_live_q[JobIndexWidth'(job_cmd_i.index)] <= 1'b1;
        job_line_q[JobIndexWidth'(job_cmd_i.index)] <= job_cmd_i.line;
      end
    end
  end

  always_comb begin
    for (int unsigned job = 0; job < Cfg.Jobs; job++) begin
      same_line_live[job] = job_live_q[job] && job != done_index &&
          job_line_q[job] == job_line_q[done_index];
    end
  end

  // link credits from the port, and sms whose pending invalidations cannot leave
  logic [CreditWidth-1:0] credit_q[Cfg.NumSm];
  logic [Cfg.NumSm-1:0] no_credit;
  logic [Cfg.NumSm-1:0] no_token;

  for (genvar sm = 0; sm < Cfg.NumSm; sm++) begin : gen_sm
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        credit_q[sm] <= CreditWidth'(Cfg.LinkCredits);
      end else begin
        credit_q[sm] <= credit_q[sm] - CreditWidth'(inv_valid_i[sm]) +
            CreditWidth'(inv_credit_i[sm]);
      end
    end
    // the port shows a send one cycle after the choice, so the credits left at the choice are the
    // count at the port less the invalidation now on it
    logic [CreditWidth-1:0] credit_left;
    assign credit_left = credit_q[sm] - CreditWidth'(inv_valid_i[sm]);
    assign no_credit[sm] = inv_pending_i[sm] != '0 && credit_left == '0;
    assign no_token[sm] = inv_pending_i[sm] != '0 && credit_left != '0 && !inv_send_i[sm];
  end

  // axi transfers and held responses in flight, for the reset point
  logic [7:0] reads_open_q;
  logic traffic_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 8'(arvalid_i && arready_i) -
          8'(rvalid_i && rready_i && rlast_i);
    end
  end

  // rst_ni falls between edges, so the first edge in reset still sees the last cycle before it
  always_ff @(posedge clk_i) begin
    traffic_q <= rst_ni && reads_open_q != '0 && job_live_q != '0 && held_used_i;
  end

  // secondary miss one cycle ahead of the last fill beat
  logic append_q;
  logic [MaxMshrIdWidth-1:0] append_mshr_q;

  always_ff @(posedge clk_i) begin
    append_q <= rst_ni && append_valid_i;
    append_mshr_q <= append_i.mshr;
  end

  // operation classes at T3
  logic t3_request;
  logic t3_fill;
  logic t3_fill_drop;
  logic t3_fill_done;
  logic replay_full;
  logic aw_fire;
  logic evict_cmd;

  assign t3_request = t3_fire_i && t3_op_i.op_type == OpRequest;
  assign t3_fill = t3_request && t3_victim_fill_i;
  assign t3_fill_drop = t3_fill && !t3_fill_keep_i;
  assign t3_fill_done = t3_fire_i && t3_op_i.op_type == OpFillDone;
  assign aw_fire = awvalid_i && awready_i;
  assign evict_cmd = job_valid_i && !job_cmd_i.store && !job_cmd_i.hold;

  always_comb begin
    replay_full = 1'b1;
    for (int unsigned entry = 0; entry < Cfg.ReplayDepth; entry++) begin
      replay_full = replay_full && replay_entry_valid_i[entry];
    end
  end

  // tracking and back-invalidation
  cp_read_held_by_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i && job_cmd_i.hold_read);
  cp_store_joins_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && job_cmd_i.store && !job_cmd_i.create);
  cp_job_done_line_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_done_valid_i && same_line_live != '0);
  cp_evict_sm_out_of_credits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    evict_cmd && (job_cmd_i.sms[Cfg.NumSm-1:0] & no_credit) != '0);
  cp_evict_sm_out_of_tokens :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    evict_cmd && (job_cmd_i.sms[Cfg.NumSm-1:0] & no_token) != '0);
  cp_mode_switch_jobs_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_request && t3_line_hit_i && t3_own_job_live_i && t3_share_mode_i != t3_line_mode_i);

  // victim fills
  cp_fill_drop_epoch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill_drop && !t3_same_epoch_i && !t3_one_behind_i);
  cp_fill_drop_store_filter :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill_drop && t3_check_drop_i && (t3_same_epoch_i || t3_one_behind_i));
  cp_fill_drop_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill_drop && (t3_mshr_live_i || t3_tracker_hit_i));
  cp_fill_drop_sector_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill_drop && t3_line_hit_i && !t3_resident_fill_ok_i);
  cp_fill_drop_invalidations :
  cover property (@(posedge clk_i) disable iff (!rst_ni) t3_fill_drop && t3_own_job_live_i);
  cp_fill_keep_free_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill && t3_fill_keep_i && !t3_line_hit_i && !t3_victim_valid_i);
  cp_fill_keep_resident :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill && t3_fill_keep_i && t3_line_hit_i);

  // replays and misses
  cp_replay_older_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_replay_i && t3_replay_wait_i == WaitOrder && t3_older_replay_i);
  cp_replay_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_full);
  cp_append_before_last_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    append_q && rvalid_i && rready_i && rlast_i && rid_i == AxiIdWidth'(append_mshr_q));
  cp_replay_after_fill_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_request && t3_replay_i && t3_mshr_live_i && !t3_append_ok_i && !t3_victim_fill_i);
  cp_rmw_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rmw_forward_i != '0);

  // errors and reset
  cp_fill_error_new_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill_done && t3_op_i.error && t3_sector_valid_i == '0);
  cp_fill_error_resident_dirty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fill_done && t3_op_i.error && t3_sector_dirty_i != '0);
  cp_writeback_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events_i.writeback_error);
  cp_error_while_status_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (events_i.writeback_error || events_i.fill_error) && error_status_i);
  cp_reset_under_traffic :
  cover property (@(posedge clk_i) !rst_ni && traffic_q);

  // axi5 atomics
  cp_awatop_load_add :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && awatop_i == AtopLoadAdd);
  cp_awatop_load_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && awatop_i == AtopLoadClear);
  cp_awatop_load_eor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopLoadExclusiveOr);
  cp_awatop_load_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && awatop_i == AtopLoadSet);
  cp_awatop_load_smax :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopLoadSignedMax);
  cp_awatop_load_smin :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopLoadSignedMin);
  cp_awatop_load_umax :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopLoadUnsignedMax);
  cp_awatop_load_umin :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopLoadUnsignedMin);
  cp_awatop_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && awatop_i == AtopSwap);
  cp_awatop_compare_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopCompare && awburst_i == BurstIncr);
  cp_awatop_compare_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && awatop_i == AtopCompare && awburst_i == BurstWrap);

endmodule
