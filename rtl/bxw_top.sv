module bxw_top
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter type inv_t = bxw_pkg::inv_t,
    parameter type ack_t = bxw_pkg::ack_t,
    localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth,
    localparam int unsigned AxiStrbWidth = Cfg.AxiDataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // sm requests
    input  logic req_valid_i[Cfg.NumSm],
    output logic req_ready_o[Cfg.NumSm],
    input  req_t req_i      [Cfg.NumSm],

    // sm responses
    output logic rsp_valid_o[Cfg.NumSm],
    input  logic rsp_ready_i[Cfg.NumSm],
    output rsp_t rsp_o      [Cfg.NumSm],

    // invalidations and acknowledges
    output logic                  inv_valid_o [Cfg.NumSm],
    output inv_t                  inv_o       [Cfg.NumSm],
    input  logic                  inv_credit_i[Cfg.NumSm],
    input  logic                  ack_valid_i [Cfg.NumSm],
    input  ack_t                  ack_i       [Cfg.NumSm],
    output logic [EpochWidth-1:0] epoch_o,

    // axi write address
    output logic                  axi_awvalid_o,
    input  logic                  axi_awready_i,
    output logic [AxiIdWidth-1:0] axi_awid_o,
    output logic [ AddrWidth-1:0] axi_awaddr_o,
    output logic [           7:0] axi_awlen_o,
    output logic [           2:0] axi_awsize_o,
    output logic [           1:0] axi_awburst_o,
    output logic [           3:0] axi_awcache_o,
    output logic [           2:0] axi_awprot_o,
    output logic [           5:0] axi_awatop_o,

    // axi write data
    output logic                    axi_wvalid_o,
    input  logic                    axi_wready_i,
    output logic [AxiDataWidth-1:0] axi_wdata_o,
    output logic [AxiStrbWidth-1:0] axi_wstrb_o,
    output logic                    axi_wlast_o,

    // axi write response
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o,
    input  logic [AxiIdWidth-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i,

    // axi read address
    output logic                  axi_arvalid_o,
    input  logic                  axi_arready_i,
    output logic [AxiIdWidth-1:0] axi_arid_o,
    output logic [ AddrWidth-1:0] axi_araddr_o,
    output logic [           7:0] axi_arlen_o,
    output logic [           2:0] axi_arsize_o,
    output logic [           1:0] axi_arburst_o,
    output logic [           3:0] axi_arcache_o,
    output logic [           2:0] axi_arprot_o,

    // axi read data
    input  logic                    axi_rvalid_i,
    output logic                    axi_rready_o,
    input  logic [  AxiIdWidth-1:0] axi_rid_i,
    input  logic [AxiDataWidth-1:0] axi_rdata_i,
    input  logic [             1:0] axi_rresp_i,
    input  logic                    axi_rlast_i,

    // apb4 configuration
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [            31:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [            31:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  localparam int unsigned MshrIdWidth = mshr_id_width(Cfg);
  localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries);
  localparam int unsigned WbIdWidth = $clog2(Cfg.WbLines);
  localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers);
  localparam int unsigned CreditReturnWidth = 6;
  localparam int unsigned RspSources = 3;
  localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs);
  localparam int unsigned HeldIndexWidth = $clog2(Cfg.HeldResps);
  localparam int unsigned LineTagWidth = line_tag_width(Cfg);

  logic                                     rst_n;

  // ingress to tag pipeline
  logic                                     issue_valid;
  logic                                     issue_ready;
  op_t                                      issue_op;
  logic                                     replay_valid;
  op_t                                      replay_op;
  logic                                     retire;
  logic         [    CreditReturnWidth-1:0] credit_return;
  logic                                     credit_take;
  logic                                     credit_ok;
  logic         [        LineAddrWidth-1:0] order_line;
  logic         [             SeqWidth-1:0] order_seq;
  logic         [            SmIdWidth-1:0] order_sm;
  logic                                     order_match;
  logic                                     replay_waiting;
  logic                                     evict_waiting;
  logic                                     hold_sm_waiting;
  logic                                     init_done;

  // tag pipeline and mshr
  logic                                     inject_valid;
  logic                                     inject_ready;
  op_t                                      inject_op;
  logic                                     unblock;
  logic                                     tagpipe_unblock;
  logic                                     fill_end;
  logic                                     fill_error;
  logic         [        LineAddrWidth-1:0] fill_end_line;
  logic                                     mshr_unblock;
  logic         [pool_count_width(Cfg)-1:0] pool_released;
  logic         [        LineAddrWidth-1:0] cam_line;
  logic                                     cam_hit;
  logic         [          MshrIdWidth-1:0] cam_index;
  logic         [          MshrIdWidth-1:0] status_index;
  mshr_status_t                             status;
  logic                                     alloc_ok;
  logic         [          MshrIdWidth-1:0] alloc_index;
  logic                                     pool_ok;
  logic         [          PoolIdWidth-1:0] pool_index;
  logic                                     wb_ok;
  logic         [            WbIdWidth-1:0] wb_index;
  logic                                     tracker_ok;
  logic         [       TrackerIdWidth-1:0] tracker_index;
  logic                                     alloc_valid;
  mshr_alloc_t                              alloc;
  logic                                     append_valid;
  mshr_append_t                             append;
  logic                                     filldone_valid;
  logic         [          MshrIdWidth-1:0] filldone_index;
  logic                                     free_valid;
  logic         [          MshrIdWidth-1:0] free_index;
  logic                                     tracker_cam_hit;
  logic                                     tagpipe_init_done;
  logic                                     share_init_done;

  // back-invalidation
  logic         [        LineAddrWidth-1:0] job_cam_line;
  logic                                     job_cam_hit;
  // the back-invalidation unit offers indices at the package width
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           JobIdWidth-1:0] job_cam_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        MaxSetIdWidth-1:0] victim_cam_set;
  logic         [         LineTagWidth-1:0] victim_cam_tag;
  logic                                     victim_cam_hit;
  // the back-invalidation unit offers indices at the package width
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           JobIdWidth-1:0] victim_cam_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        JobIndexWidth-1:0] job_status_index;
  job_status_t                              job_status;
  logic         [        JobIndexWidth-1:0] victim_status_index;
  job_status_t                              victim_status;
  logic                                     victim_counted;
  logic                                     job_ok;
  // the back-invalidation unit offers indices at the package width
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           JobIdWidth-1:0] job_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     evict_job_ok;
  // the back-invalidation unit offers indices at the package width
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       MaxHeldIdWidth-1:0] held_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     read_hold_ok;
  logic                                     target_hold_ok;
  logic                                     job_valid;
  job_cmd_t                                 job_cmd;
  logic                                     jobdone_valid;
  op_t                                      jobdone_op;
  logic                                     jobdone_ready;
  logic                                     job_done_valid;
  logic         [           JobIdWidth-1:0] job_done_index;
  logic                                     held_valid;
  logic         [       MaxHeldIdWidth-1:0] held_write_index;
  logic         [            SmIdWidth-1:0] held_sm;
  rsp_t                                     held_rsp;
  logic                                     binv_credit_return;
  logic                                     binv_unblock;
  logic         [            Cfg.NumSm-1:0] sm_admit;
  logic         [            Cfg.NumSm-1:0] sm_admit2;
  logic         [            Cfg.NumSm-1:0] refused;
  logic                                     sm_unblock;
  logic                                     sm_wake;
  logic                                     low_budget;
  logic         [              SmIdWidth:0] back_inv_count;

  // region monitor and victim filters
  logic                                     share_lookup_valid;
  logic         [        LineAddrWidth-1:0] share_lookup_line;
  logic                                     share_t2_move;
  logic                                     share_advance;
  line_mode_e                               share_mode;
  logic                                     share_update_valid;
  logic         [            SmIdWidth-1:0] share_update_sm;
  logic                                     mark_valid;
  logic         [        LineAddrWidth-1:0] mark_line;
  logic         [        LineAddrWidth-1:0] check_line;
  logic         [           EpochWidth-1:0] check_epoch;
  logic                                     check_drop;

  // data banks
  logic                                     cmd_valid;
  data_cmd_t                                cmd;
  logic                                     cmd_almost_full;
  logic                                     fill_valid;
  fill_write_t                              fill;
  logic                                     fill_ready;
  logic                                     wb_write_valid;
  wb_write_t                                wb_write;
  logic                                     wb_write_ready;
  logic                                     readout_done_valid;
  logic                                     cmd_busy;
  logic                                     drain_start;
  logic                                     drain_done;
  logic         [         MaxWbIdWidth-1:0] readout_done_wb;

  // responses
  logic                                     rsp_source_valid    [   RspSources];
  logic                                     rsp_source_ready    [   RspSources];
  logic         [            SmIdWidth-1:0] rsp_source_sm       [   RspSources];
  rsp_t                                     rsp_source          [   RspSources];

  // memory side
  logic                                     ar_valid;
  logic                                     ar_ready;
  logic         [           AxiIdWidth-1:0] ar_id;
  logic         [        LineAddrWidth-1:0] ar_line;
  logic                                     r_valid;
  logic                                     r_ready;
  logic         [           AxiIdWidth-1:0] r_id;
  logic         [         AxiDataWidth-1:0] r_data;
  logic         [                      1:0] r_resp;
  logic                                     r_last;
  logic                                     aw_valid;
  logic                                     aw_ready;
  logic         [           AxiIdWidth-1:0] aw_id;
  logic         [        LineAddrWidth-1:0] aw_line;
  logic                                     w_valid;
  logic                                     w_ready;
  logic         [         AxiDataWidth-1:0] w_data;
  logic         [         AxiStrbWidth-1:0] w_strb;
  logic                                     w_last;
  logic                                     b_valid;
  logic         [           AxiIdWidth-1:0] b_id;
  logic         [                      1:0] b_resp;

  // events and settings
  events_t                                  tagpipe_events;
  events_t                                  mshr_events;
  events_t                                  binv_events;
  events_t                                  events;
  logic         [        LineAddrWidth-1:0] error_line;

  // system scope
  logic                                     system_ok;
  logic                                     through_valid;
  through_t                                 through;
  logic                                     aw_sector;
  logic         [       SectorIdxWidth-1:0] aw_sector_index;
  logic                                     amo_valid;
  logic                                     amo_ready;
  logic         [          MshrIdWidth-1:0] amo_id;
  logic         [            AddrWidth-1:0] amo_addr;
  amo_op_e                                  amo_op;
  amo_size_e                                amo_size;
  logic         [      AmoOperandWidth-1:0] amo_operand;
  logic         [      AmoOperandWidth-1:0] amo_compare;
  logic                                     amo_done_valid;
  logic         [          MshrIdWidth-1:0] amo_done_id;
  logic         [      AmoOperandWidth-1:0] amo_done_data;
  logic                                     amo_done_error;
  logic                                     data_held_valid;
  logic         [       MaxHeldIdWidth-1:0] data_held_index;
  logic         [            SmIdWidth-1:0] data_held_sm;
  rsp_t                                     data_held_rsp;
  logic                                     mshr_held_valid;
  logic                                     mshr_held_ready;
  logic         [       MaxHeldIdWidth-1:0] mshr_held_index;
  logic         [            SmIdWidth-1:0] mshr_held_sm;
  rsp_t                                     mshr_held_rsp;

  logic         [                      1:0] policy;
  logic         [                      5:0] threshold;
  logic         [                     31:0] epoch_length;
  logic         [                     15:0] budget;
  logic         [                     15:0] window;
  logic         [                     15:0] low_mark;
  logic                                     forced_enable       [ForcedWindows];
  line_mode_e                               forced_mode         [ForcedWindows];
  logic         [      RegionAddrWidth-1:0] forced_base         [ForcedWindows];
  logic         [                      5:0] forced_size         [ForcedWindows];
  logic                                     epoch_advance;

  // reset release
  bxw_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // request intake
  bxw_ingress #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .issue_valid_o    (issue_valid),
      .issue_op_o       (issue_op),
      .issue_ready_i    (issue_ready),
      .replay_valid_i   (replay_valid),
      .replay_op_i      (replay_op),
      .retire_i         (retire),
      .credit_return_i  (credit_return),
      .credit_take_i    (credit_take),
      .credit_ok_o      (credit_ok),
      .fill_end_i       (fill_end),
      .fill_error_i     (fill_error),
      .fill_end_line_i  (fill_end_line),
      .order_line_i     (order_line),
      .order_seq_i      (order_seq),
      .order_sm_i       (order_sm),
      .order_match_o    (order_match),
      .replay_waiting_o (replay_waiting),
      .evict_waiting_o  (evict_waiting),
      .hold_sm_waiting_o(hold_sm_waiting),
      .init_done_i      (init_done),
      .unblock_i        (unblock),
      .pool_release_i   (pool_released),
      .hold_release_i   (binv_unblock || job_done_valid),
      .sm_unblock_i     (sm_wake)
  );

  // tag pipeline
  bxw_tagpipe #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_tagpipe (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .issue_valid_i        (issue_valid),
      .issue_ready_o        (issue_ready),
      .issue_op_i           (issue_op),
      .inject_valid_i       (inject_valid),
      .inject_ready_o       (inject_ready),
      .inject_op_i          (inject_op),
      .replay_valid_o       (replay_valid),
      .replay_op_o          (replay_op),
      .retire_o             (retire),
      .unblock_o            (tagpipe_unblock),
      .credit_take_o        (credit_take),
      .credit_ok_i          (credit_ok),
      .fill_end_o           (fill_end),
      .fill_error_o         (fill_error),
      .fill_end_line_o      (fill_end_line),
      .order_line_o         (order_line),
      .order_seq_o          (order_seq),
      .order_sm_o           (order_sm),
      .order_match_i        (order_match),
      .replay_waiting_i     (replay_waiting),
      .evict_waiting_i      (evict_waiting),
      .hold_sm_waiting_i    (hold_sm_waiting),
      .init_done_o          (tagpipe_init_done),
      .cam_line_o           (cam_line),
      .cam_hit_i            (cam_hit),
      .cam_index_i          (cam_index),
      .status_index_o       (status_index),
      .status_i             (status),
      .alloc_ok_i           (alloc_ok),
      .alloc_index_i        (alloc_index),
      .pool_ok_i            (pool_ok),
      .pool_index_i         (pool_index),
      .wb_ok_i              (wb_ok),
      .wb_index_i           (wb_index),
      .tracker_ok_i         (tracker_ok),
      .tracker_index_i      (tracker_index),
      .system_ok_i          (system_ok),
      .alloc_valid_o        (alloc_valid),
      .alloc_o              (alloc),
      .append_valid_o       (append_valid),
      .append_o             (append),
      .filldone_valid_o     (filldone_valid),
      .filldone_index_o     (filldone_index),
      .free_valid_o         (free_valid),
      .free_index_o         (free_index),
      .through_valid_o      (through_valid),
      .through_o            (through),
      .cmd_valid_o          (cmd_valid),
      .cmd_o                (cmd),
      .cmd_almost_full_i    (cmd_almost_full),
      .tracker_cam_hit_i    (tracker_cam_hit),
      .job_cam_line_o       (job_cam_line),
      .job_cam_hit_i        (job_cam_hit),
      .job_cam_index_i      (job_cam_index[JobIndexWidth-1:0]),
      .victim_cam_set_o     (victim_cam_set),
      .victim_cam_tag_o     (victim_cam_tag),
      .victim_cam_hit_i     (victim_cam_hit),
      .victim_cam_index_i   (victim_cam_index[JobIndexWidth-1:0]),
      .job_status_index_o   (job_status_index),
      .job_status_i         (job_status),
      .victim_status_index_o(victim_status_index),
      .victim_status_i      (victim_status),
      .victim_counted_i     (victim_counted),
      .job_ok_i             (job_ok),
      .job_index_i          (job_index[JobIndexWidth-1:0]),
      .evict_job_ok_i       (evict_job_ok),
      .held_index_i         (held_index[HeldIndexWidth-1:0]),
      .read_hold_ok_i       (read_hold_ok),
      .sm_admit_i           (sm_admit),
      .sm_admit2_i          (sm_admit2),
      .refused_o            (refused),
      .job_valid_o          (job_valid),
      .job_cmd_o            (job_cmd),
      .jobdone_valid_i      (jobdone_valid),
      .jobdone_op_i         (jobdone_op),
      .jobdone_ready_o      (jobdone_ready),
      .share_lookup_valid_o (share_lookup_valid),
      .share_lookup_line_o  (share_lookup_line),
      .share_t2_move_o      (share_t2_move),
      .share_advance_o      (share_advance),
      .share_mode_i         (share_mode),
      .share_update_valid_o (share_update_valid),
      .share_update_sm_o    (share_update_sm),
      .mark_valid_o         (mark_valid),
      .mark_line_o          (mark_line),
      .check_line_o         (check_line),
      .check_epoch_o        (check_epoch),
      .check_drop_i         (check_drop),
      .epoch_i              (epoch_o),
      .low_budget_i         (low_budget),
      .events_o             (tagpipe_events)
  );

  // the monitor walk is shorter than the tag walk, so both are done together
  assign init_done = tagpipe_init_done && share_init_done;

  // replays wait for a freed resource or for an older replay of their line
  assign unblock = mshr_unblock || tagpipe_unblock || binv_unblock;

  // hold queue wakes and credit returns
  assign sm_wake = sm_unblock;
  assign credit_return = CreditReturnWidth'(binv_credit_return);

  // invalidation jobs, credits, budgets and held responses
  bxw_binv #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t),
      .inv_t(inv_t),
      .ack_t(ack_t)
  ) u_binv (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .job_cam_line_i       (job_cam_line),
      .job_cam_hit_o        (job_cam_hit),
      .job_cam_index_o      (job_cam_index),
      .victim_cam_set_i     (victim_cam_set),
      .victim_cam_tag_i     (victim_cam_tag),
      .victim_cam_hit_o     (victim_cam_hit),
      .victim_cam_index_o   (victim_cam_index),
      .job_status_index_i   (JobIdWidth'(job_status_index)),
      .job_status_o         (job_status),
      .victim_status_index_i(JobIdWidth'(victim_status_index)),
      .victim_status_o      (victim_status),
      .victim_counted_o     (victim_counted),
      .job_ok_o             (job_ok),
      .job_index_o          (job_index),
      .evict_job_ok_o       (evict_job_ok),
      .held_index_o         (held_index),
      .read_hold_ok_o       (read_hold_ok),
      .target_hold_ok_o     (target_hold_ok),
      .job_valid_i          (job_valid),
      .job_cmd_i            (job_cmd),
      .job_done_valid_o     (job_done_valid),
      .job_done_index_o     (job_done_index),
      .jobdone_valid_o      (jobdone_valid),
      .jobdone_op_o         (jobdone_op),
      .jobdone_ready_i      (jobdone_ready),
      .held_valid_i         (held_valid),
      .held_index_i         (held_write_index),
      .held_sm_i            (held_sm),
      .held_rsp_i           (held_rsp),
      .rsp_valid_o          (rsp_source_valid[1]),
      .rsp_sm_o             (rsp_source_sm[1]),
      .rsp_o                (rsp_source[1]),
      .rsp_ready_i          (rsp_source_ready[1]),
      .credit_return_o      (binv_credit_return),
      .unblock_o            (binv_unblock),
      .sm_admit_o           (sm_admit),
      .sm_admit2_o          (sm_admit2),
      .refused_i            (refused),
      .sm_unblock_o         (sm_unblock),
      .inv_valid_o          (inv_valid_o),
      .inv_o                (inv_o),
      .inv_credit_i         (inv_credit_i),
      .ack_valid_i          (ack_valid_i),
      .ack_i                (ack_i),
      .budget_i             (budget),
      .window_i             (window),
      .low_mark_i           (low_mark),
      .low_budget_o         (low_budget),
      .back_inv_count_o     (back_inv_count)
  );

  // region monitor and victim write filters
  bxw_share #(
      .Cfg(Cfg)
  ) u_share (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .lookup_valid_i (share_lookup_valid),
      .lookup_line_i  (share_lookup_line),
      .t2_move_i      (share_t2_move),
      .advance_i      (share_advance),
      .mode_o         (share_mode),
      .update_valid_i (share_update_valid),
      .update_sm_i    (share_update_sm),
      .policy_i       (policy),
      .threshold_i    (threshold),
      .epoch_length_i (epoch_length),
      .forced_enable_i(forced_enable),
      .forced_mode_i  (forced_mode),
      .forced_base_i  (forced_base),
      .forced_size_i  (forced_size),
      .init_done_o    (share_init_done),
      .epoch_advance_i(epoch_advance),
      .epoch_i        (epoch_o),
      .mark_valid_i   (mark_valid),
      .mark_line_i    (mark_line),
      .check_line_i   (check_line),
      .check_epoch_i  (check_epoch),
      .check_drop_o   (check_drop)
  );

  // misses, write-back buffer and write tracker
  bxw_mshr #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_mshr (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cam_line_i          (cam_line),
      .cam_hit_o           (cam_hit),
      .cam_index_o         (cam_index),
      .status_index_i      (status_index),
      .status_o            (status),
      .alloc_ok_o          (alloc_ok),
      .alloc_index_o       (alloc_index),
      .pool_ok_o           (pool_ok),
      .pool_index_o        (pool_index),
      .wb_ok_o             (wb_ok),
      .wb_index_o          (wb_index),
      .tracker_ok_o        (tracker_ok),
      .tracker_index_o     (tracker_index),
      .system_ok_o         (system_ok),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .append_valid_i      (append_valid),
      .append_i            (append),
      .filldone_valid_i    (filldone_valid),
      .filldone_index_i    (filldone_index),
      .free_valid_i        (free_valid),
      .free_index_i        (free_index),
      .through_valid_i     (through_valid),
      .through_i           (through),
      .inject_valid_o      (inject_valid),
      .inject_op_o         (inject_op),
      .inject_ready_i      (inject_ready),
      .unblock_o           (mshr_unblock),
      .pool_released_o     (pool_released),
      .fill_valid_o        (fill_valid),
      .fill_o              (fill),
      .fill_ready_i        (fill_ready),
      .wb_write_valid_i    (wb_write_valid),
      .wb_write_i          (wb_write),
      .wb_write_ready_o    (wb_write_ready),
      .readout_done_valid_i(readout_done_valid),
      .readout_done_wb_i   (readout_done_wb),
      .drain_start_o       (drain_start),
      .drain_done_i        (drain_done),
      .cmd_busy_i          (cmd_busy),
      .ar_valid_o          (ar_valid),
      .ar_ready_i          (ar_ready),
      .ar_id_o             (ar_id),
      .ar_line_o           (ar_line),
      .r_valid_i           (r_valid),
      .r_ready_o           (r_ready),
      .r_id_i              (r_id),
      .r_data_i            (r_data),
      .r_resp_i            (r_resp),
      .r_last_i            (r_last),
      .aw_valid_o          (aw_valid),
      .aw_ready_i          (aw_ready),
      .aw_id_o             (aw_id),
      .aw_line_o           (aw_line),
      .aw_sector_o         (aw_sector),
      .aw_sector_index_o   (aw_sector_index),
      .w_valid_o           (w_valid),
      .w_ready_i           (w_ready),
      .w_data_o            (w_data),
      .w_strb_o            (w_strb),
      .w_last_o            (w_last),
      .b_valid_i           (b_valid),
      .b_id_i              (b_id),
      .b_resp_i            (b_resp),
      .amo_valid_o         (amo_valid),
      .amo_ready_i         (amo_ready),
      .amo_id_o            (amo_id),
      .amo_addr_o          (amo_addr),
      .amo_op_o            (amo_op),
      .amo_size_o          (amo_size),
      .amo_operand_o       (amo_operand),
      .amo_compare_o       (amo_compare),
      .amo_done_valid_i    (amo_done_valid),
      .amo_done_id_i       (amo_done_id),
      .amo_done_data_i     (amo_done_data),
      .amo_done_error_i    (amo_done_error),
      .rsp_valid_o         (rsp_source_valid[2]),
      .rsp_ready_i         (rsp_source_ready[2]),
      .rsp_sm_o            (rsp_source_sm[2]),
      .rsp_o               (rsp_source[2]),
      .held_valid_o        (mshr_held_valid),
      .held_ready_i        (mshr_held_ready),
      .held_index_o        (mshr_held_index),
      .held_sm_o           (mshr_held_sm),
      .held_rsp_o          (mshr_held_rsp),
      .error_line_o        (error_line),
      .tracker_cam_hit_o   (tracker_cam_hit),
      .job_done_valid_i    (job_done_valid),
      .job_done_index_i    (job_done_index),
      .target_hold_ok_i    (target_hold_ok),
      .events_o            (mshr_events)
  );

  // data banks
  bxw_data #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_data (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cmd_valid_i         (cmd_valid),
      .cmd_i               (cmd),
      .cmd_almost_full_o   (cmd_almost_full),
      .cmd_busy_o          (cmd_busy),
      .fill_valid_i        (fill_valid),
      .fill_i              (fill),
      .fill_ready_o        (fill_ready),
      .wb_write_valid_o    (wb_write_valid),
      .wb_write_o          (wb_write),
      .wb_write_ready_i    (wb_write_ready),
      .readout_done_valid_o(readout_done_valid),
      .readout_done_wb_o   (readout_done_wb),
      .drain_start_i       (drain_start),
      .drain_done_o        (drain_done),
      .rsp_valid_o         (rsp_source_valid[0]),
      .rsp_sm_o            (rsp_source_sm[0]),
      .rsp_o               (rsp_source[0]),
      .rsp_ready_i         (rsp_source_ready[0]),
      .held_valid_o        (data_held_valid),
      .held_index_o        (data_held_index),
      .held_sm_o           (data_held_sm),
      .held_rsp_o          (data_held_rsp)
  );

  // held responses, the data banks first and write-through acknowledges in the other cycles
  assign mshr_held_ready = !data_held_valid;
  assign held_valid = data_held_valid || mshr_held_valid;
  assign held_write_index = data_held_valid ? data_held_index : mshr_held_index;
  assign held_sm = data_held_valid ? data_held_sm : mshr_held_sm;
  assign held_rsp = data_held_valid ? data_held_rsp : mshr_held_rsp;

  // response router
  bxw_resp #(
      .Cfg    (Cfg),
      .rsp_t  (rsp_t),
      .Sources(RspSources)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rsp_valid_i(rsp_source_valid),
      .rsp_ready_o(rsp_source_ready),
      .rsp_sm_i   (rsp_source_sm),
      .rsp_i      (rsp_source),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o      (rsp_o)
  );

  always_comb begin
    binv_events = '0;
    binv_events.back_inv = back_inv_count;
  end

  assign events = tagpipe_events | mshr_events | binv_events;

  // victim epoch
  bxw_epoch #(
      .Cfg(Cfg)
  ) u_epoch (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .advance_o(epoch_advance),
      .epoch_o  (epoch_o)
  );

  // axi master and registers
  bxw_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ar_valid_i       (ar_valid),
      .ar_id_i          (ar_id),
      .ar_line_i        (ar_line),
      .ar_ready_o       (ar_ready),
      .r_valid_o        (r_valid),
      .r_id_o           (r_id),
      .r_data_o         (r_data),
      .r_resp_o         (r_resp),
      .r_last_o         (r_last),
      .r_ready_i        (r_ready),
      .aw_valid_i       (aw_valid),
      .aw_id_i          (aw_id),
      .aw_line_i        (aw_line),
      .aw_ready_o       (aw_ready),
      .w_valid_i        (w_valid),
      .w_data_i         (w_data),
      .w_strb_i         (w_strb),
      .w_last_i         (w_last),
      .w_ready_o        (w_ready),
      .b_valid_o        (b_valid),
      .b_id_o           (b_id),
      .b_resp_o         (b_resp),
      .aw_sector_i      (aw_sector),
      .aw_sector_index_i(aw_sector_index),
      .amo_valid_i      (amo_valid),
      .amo_ready_o      (amo_ready),
      .amo_id_i         (amo_id),
      .amo_addr_i       (amo_addr),
      .amo_op_i         (amo_op),
      .amo_size_i       (amo_size),
      .amo_operand_i    (amo_operand),
      .amo_compare_i    (amo_compare),
      .amo_done_valid_o (amo_done_valid),
      .amo_done_id_o    (amo_done_id),
      .amo_done_data_o  (amo_done_data),
      .amo_done_error_o (amo_done_error),
      .events_i         (events),
      .error_line_i     (error_line),
      .init_done_i      (init_done),
      .policy_o         (policy),
      .threshold_o      (threshold),
      .epoch_length_o   (epoch_length),
      .budget_o         (budget),
      .window_o         (window),
      .low_mark_o       (low_mark),
      .forced_enable_o  (forced_enable),
      .forced_mode_o    (forced_mode),
      .forced_base_o    (forced_base),
      .forced_size_o    (forced_size),
      .axi_awvalid_o    (axi_awvalid_o),
      .axi_awready_i    (axi_awready_i),
      .axi_awid_o       (axi_awid_o),
      .axi_awaddr_o     (axi_awaddr_o),
      .axi_awlen_o      (axi_awlen_o),
      .axi_awsize_o     (axi_awsize_o),
      .axi_awburst_o    (axi_awburst_o),
      .axi_awcache_o    (axi_awcache_o),
      .axi_awprot_o     (axi_awprot_o),
      .axi_awatop_o     (axi_awatop_o),
      .axi_wvalid_o     (axi_wvalid_o),
      .axi_wready_i     (axi_wready_i),
      .axi_wdata_o      (axi_wdata_o),
      .axi_wstrb_o      (axi_wstrb_o),
      .axi_wlast_o      (axi_wlast_o),
      .axi_bvalid_i     (axi_bvalid_i),
      .axi_bready_o     (axi_bready_o),
      .axi_bid_i        (axi_bid_i),
      .axi_bresp_i      (axi_bresp_i),
      .axi_arvalid_o    (axi_arvalid_o),
      .axi_arready_i    (axi_arready_i),
      .axi_arid_o       (axi_arid_o),
      .axi_araddr_o     (axi_araddr_o),
      .axi_arlen_o      (axi_arlen_o),
      .axi_arsize_o     (axi_arsize_o),
      .axi_arburst_o    (axi_arburst_o),
      .axi_arcache_o    (axi_arcache_o),
      .axi_arprot_o     (axi_arprot_o),
      .axi_rvalid_i     (axi_rvalid_i),
      .axi_rready_o     (axi_rready_o),
      .axi_rid_i        (axi_rid_i),
      .axi_rdata_i      (axi_rdata_i),
      .axi_rresp_i      (axi_rresp_i),
      .axi_rlast_i      (axi_rlast_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pready_o     (apb_pready_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .irq_o            (irq_o)
  );

`ifndef SYNTHESIS
  localparam int unsigned Tags = 1 << ReqTagWidth;
  localparam int unsigned LinkCreditWidth = $clog2(Cfg.LinkCredits + 1);

  // one response for every accepted request
  logic [Tags-1:0] outstanding_q[Cfg.NumSm];
  logic [LinkCreditWidth-1:0] link_credit_q[Cfg.NumSm];

  for (genvar sm = 0; sm < Cfg.NumSm; sm++) begin : gen_port_checks
    logic accepted;
    logic answered;

    assign accepted = req_valid_i[sm] && req_ready_o[sm];
    assign answered = rsp_valid_o[sm] && rsp_ready_i[sm];

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[sm] <= '0;
        link_credit_q[sm] <= LinkCreditWidth'(Cfg.LinkCredits);
      end else begin
        for (int unsigned tag = 0; tag < Tags; tag++) begin
          if (answered && rsp_o[sm].tag == ReqTagWidth'(tag)) begin
            outstanding_q[sm][tag] <= 1'b0;
          end
          if (accepted && req_i[sm].tag == ReqTagWidth'(tag)) begin
            outstanding_q[sm][tag] <= 1'b1;
          end
        end
        link_credit_q[sm] <= link_credit_q[sm] - LinkCreditWidth'(inv_valid_o[sm]) +
            LinkCreditWidth'(inv_credit_i[sm]);
      end
    end

    response_has_request :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      answered |-> outstanding_q[sm][rsp_o[sm].tag])
    else
      $error(
          "bxw_top: response to sm %0d with tag %0d that is not outstanding",
          sm,
          $sampled(
              rsp_o[sm].tag
          )
      );

    invalidation_has_credit :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      inv_valid_o[sm] |-> link_credit_q[sm] != '0)
    else $error("bxw_top: invalidation to sm %0d without a link credit", sm);
  end

  init_walks_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n) tagpipe_init_done |-> share_init_done);
`endif

endmodule
