module bxw_tagpipe
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries),
    localparam int unsigned WbIdWidth = $clog2(Cfg.WbLines),
    localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers),
    localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs),
    localparam int unsigned HeldIndexWidth = $clog2(Cfg.HeldResps),
    localparam int unsigned TagWidth = line_tag_width(Cfg)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // operations from mshr, binv and ingress
    input  logic issue_valid_i,
    output logic issue_ready_o,
    input  op_t  issue_op_i,
    input  logic inject_valid_i,
    output logic inject_ready_o,
    input  op_t  inject_op_i,
    input  logic jobdone_valid_i,
    output logic jobdone_ready_o,
    input  op_t  jobdone_op_i,

    // ingress return paths
    output logic                     replay_valid_o,
    output op_t                      replay_op_o,
    output logic                     retire_o,
    output logic                     unblock_o,
    output logic                     credit_take_o,
    input  logic                     credit_ok_i,
    output logic                     fill_end_o,
    output logic                     fill_error_o,
    output logic [LineAddrWidth-1:0] fill_end_line_o,
    output logic [LineAddrWidth-1:0] order_line_o,
    output logic [     SeqWidth-1:0] order_seq_o,
    output logic [    SmIdWidth-1:0] order_sm_o,
    input  logic                     order_match_i,
    input  logic                     replay_waiting_i,
    input  logic                     evict_waiting_i,
    input  logic                     hold_sm_waiting_i,
    output logic                     init_done_o,

    // mshr and write tracker lookup
    output logic         [LineAddrWidth-1:0] cam_line_o,
    input  logic                             cam_hit_i,
    input  logic         [  MshrIdWidth-1:0] cam_index_i,
    input  logic                             tracker_cam_hit_i,
    output logic         [  MshrIdWidth-1:0] status_index_o,
    input  mshr_status_t                     status_i,

    // mshr resources
    input logic                      alloc_ok_i,
    input logic [   MshrIdWidth-1:0] alloc_index_i,
    input logic                      pool_ok_i,
    input logic [   PoolIdWidth-1:0] pool_index_i,
    input logic                      wb_ok_i,
    input logic [     WbIdWidth-1:0] wb_index_i,
    input logic                      tracker_ok_i,
    input logic [TrackerIdWidth-1:0] tracker_index_i,
    input logic                      system_ok_i,

    // mshr updates
    output logic                           alloc_valid_o,
    output mshr_alloc_t                    alloc_o,
    output logic                           append_valid_o,
    output mshr_append_t                   append_o,
    output logic                           filldone_valid_o,
    output logic         [MshrIdWidth-1:0] filldone_index_o,
    output logic                           free_valid_o,
    output logic         [MshrIdWidth-1:0] free_index_o,
    output logic                           through_valid_o,
    output through_t                       through_o,

    // job lookup
    output logic        [LineAddrWidth-1:0] job_cam_line_o,
    input  logic                            job_cam_hit_i,
    input  logic        [JobIndexWidth-1:0] job_cam_index_i,
    output logic        [MaxSetIdWidth-1:0] victim_cam_set_o,
    output logic        [     TagWidth-1:0] victim_cam_tag_o,
    input  logic                            victim_cam_hit_i,
    input  logic        [JobIndexWidth-1:0] victim_cam_index_i,
    output logic        [JobIndexWidth-1:0] job_status_index_o,
    input  job_status_t                     job_status_i,
    output logic        [JobIndexWidth-1:0] victim_status_index_o,
    input  job_status_t                     victim_status_i,
    // read by an assertion only
    input  logic                            victim_counted_i,

    // job offers and commands
    input  logic                          job_ok_i,
    input  logic     [ JobIndexWidth-1:0] job_index_i,
    input  logic                          evict_job_ok_i,
    input  logic     [HeldIndexWidth-1:0] held_index_i,
    input  logic                          read_hold_ok_i,
    input  logic     [     Cfg.NumSm-1:0] sm_admit_i,
    input  logic     [     Cfg.NumSm-1:0] sm_admit2_i,
    output logic     [     Cfg.NumSm-1:0] refused_o,
    output logic                          job_valid_o,
    output job_cmd_t                      job_cmd_o,

    // region monitor
    output logic                           share_lookup_valid_o,
    output logic       [LineAddrWidth-1:0] share_lookup_line_o,
    output logic                           share_t2_move_o,
    output logic                           share_advance_o,
    input  line_mode_e                     share_mode_i,
    output logic                           share_update_valid_o,
    output logic       [    SmIdWidth-1:0] share_update_sm_o,

    // victim write filters
    output logic                     mark_valid_o,
    output logic [LineAddrWidth-1:0] mark_line_o,
    output logic [LineAddrWidth-1:0] check_line_o,
    output logic [   EpochWidth-1:0] check_epoch_o,
    input  logic                     check_drop_i,
    input  logic [   EpochWidth-1:0] epoch_i,

    // data bank commands
    output logic      cmd_valid_o,
    output data_cmd_t cmd_o,
    input  logic      cmd_almost_full_i,

    input  logic    low_budget_i,
    output events_t events_o
);

  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned WayWidth = way_width(Cfg);
  localparam int unsigned RrpvWidth = 2;

  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic                 valid;
    logic                 busy;
    logic                 inv_pending;
    line_mode_e           mode;
    logic [Sectors-1:0]   sector_valid;
    logic [Sectors-1:0]   sector_dirty;
    logic [Cfg.NumSm-1:0] sharers;
    logic [RrpvWidth-1:0] rrpv;
  } way_t;

  typedef way_t [Cfg.Ways-1:0] set_word_t;

  localparam int unsigned WordWidth = $bits(set_word_t);

  function automatic logic [MaxFrameWidth-1:0] frame_of(logic [SetWidth-1:0] set,
                                                        logic [WayWidth-1:0] way);
    return MaxFrameWidth'({set, way});
  endfunction

  // Order across sms is free. An older op whose wait keeps only its own sm behind it, as the
  // entries of the replay queues do, orders no op of another sm.
  function automatic logic orders_sm(replay_wait_e wait_reason, logic [SmIdWidth-1:0] older_sm,
                                     logic [SmIdWidth-1:0] sm);
    return !(wait_reason inside {WaitSm, WaitCredit, WaitFill, WaitOrder}) || older_sm == sm;
  endfunction

  logic                                          advance;
  logic                                          hold;
  logic                                          t1_open;
  logic                                          accept;
  op_t                                           accept_op;

  logic                                          init_done_q;
  logic      [      SetWidth-1:0]                init_set_q;

  logic                                          ram_re;
  logic      [      SetWidth-1:0]                ram_raddr;
  logic      [     WordWidth-1:0]                ram_rdata;
  logic                                          ram_we;
  logic      [      SetWidth-1:0]                ram_waddr;
  logic      [     WordWidth-1:0]                ram_wdata;

  logic                                          t2_valid_q;
  op_t                                           t2_op_q;
  logic                                          t2_saved_q;
  set_word_t                                     t2_saved_word_q;
  logic                                          t2_move;
  logic      [      SetWidth-1:0]                t2_set;
  logic      [      SetWidth-1:0]                t2_next_set;
  logic                                          t2_from_t4_q;
  logic                                          t2_from_written_q;
  set_word_t                                     t2_base_word;
  set_word_t                                     t2_word;
  logic      [      TagWidth-1:0]                t2_tag;
  logic      [      Cfg.Ways-1:0]                t2_match;
  logic                                          t2_line_hit;
  logic      [      WayWidth-1:0]                t2_hit_way;
  logic                                          t2_request;
  logic                                          t2_atomic;
  logic                                          t2_misaligned;
  logic                                          t2_atomic_bad;
  logic                                          t2_system_atomic;
  logic                                          t2_bad;
  logic                                          t2_victim_fill;
  logic                                          t2_access;
  logic                                          t2_may_retag;
  logic      [      Cfg.Ways-1:0]                t2_valid_ways;
  logic      [      Cfg.Ways-1:0]                t2_busy_ways;
  logic      [      Cfg.Ways-1:0]                t2_shared_ways;
  logic      [      Cfg.Ways-1:0]                t2_dirty_ways;
  logic      [      Cfg.Ways-1:0][RrpvWidth-1:0] t2_rrpv;
  logic                                          t2_victim_found;
  logic                                          t2_prefer_unshared;
  logic                                          t2_unshared_way;
  logic      [      WayWidth-1:0]                t2_victim_way;
  logic      [     RrpvWidth-1:0]                t2_age;
  logic      [      TagWidth-1:0]                t2_victim_tag;
  logic      [      TagWidth-1:0]                t2_ahead_tag;
  logic      [ LineAddrWidth-1:0]                t2_victim_line;
  logic                                          t2_same_set_ahead;
  logic                                          t2_same_line_ahead;
  logic                                          t2_ahead_line_is_victim;
  logic                                          t2_younger_than_ahead;
  logic                                          t2_behind_is_older;
  logic                                          t2_older_behind;

  logic                                          t3_valid_q;
  op_t                                           t3_op_q;
  set_word_t                                     t3_word_q;
  logic                                          t3_line_hit_q;
  logic      [      WayWidth-1:0]                t3_hit_way_q;
  logic                                          t3_bad_q;
  logic                                          t3_victim_fill_q;
  logic                                          t3_access_q;
  logic                                          t3_may_retag_q;
  logic                                          t3_victim_found_q;
  logic                                          t3_unshared_way_q;
  logic      [      WayWidth-1:0]                t3_victim_way_q;
  logic      [     RrpvWidth-1:0]                t3_age_q;
  logic      [ LineAddrWidth-1:0]                t3_victim_line_q;
  logic                                          t3_cam_hit_q;
  logic      [   MshrIdWidth-1:0]                t3_cam_index_q;
  logic                                          t3_tracker_hit_q;
  logic                                          t3_job_cam_hit_q;
  logic      [ JobIndexWidth-1:0]                t3_job_cam_index_q;
  logic                                          t3_victim_cam_hit_q;
  logic      [ JobIndexWidth-1:0]                t3_victim_cam_index_q;
  logic                                          t3_replay_match_q;
  logic                                          t3_same_set_ahead_q;
  logic                                          t3_same_line_ahead_q;
  logic                                          t3_ahead_line_is_victim_q;
  logic                                          t3_younger_than_ahead_q;
  logic                                          t3_older_behind_q;

  logic                                          t3_fire;
  logic                                          t3_ingress;
  logic      [      SetWidth-1:0]                t3_set;
  logic      [SectorIdxWidth-1:0]                t3_sector;
  logic                                          t3_store;
  set_word_t                                     t3_word;
  // verilator lint_off UNUSEDSIGNAL
  // T3 reads only some fields of the request and of the two selected ways
  req_t                                          t3_req;
  way_t                                          hit_state;
  way_t                                          victim_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          cam_from_ahead;
  logic                                          mshr_hit;
  logic                                          mshr_live;
  logic                                          mshr_read_other;
  logic                                          own_job_from_ahead;
  logic                                          own_job_hit;
  logic                                          own_job_live;
  logic                                          victim_job_from_ahead;
  logic                                          victim_job_live;
  logic                                          older_replay;
  logic                                          append_ok;
  logic                                          pool_short;
  logic                                          victim_dirty;
  logic                                          victim_ready;
  logic                                          alloc_ready;
  logic                                          evict_ready;
  logic                                          last_pass;
  logic                                          replay;
  logic                                          word_write;
  set_word_t                                     new_word;
  logic                                          wait_victim;
  logic      [ JobIndexWidth-1:0]                wait_victim_job;
  logic                                          wait_own;
  logic      [ JobIndexWidth-1:0]                wait_own_job;
  target_t                                       target;

  logic                                          t4_we_q;
  logic      [      SetWidth-1:0]                t4_set_q;
  set_word_t                                     t4_word_q;
  logic                                          t4_alloc_q;
  logic      [   MshrIdWidth-1:0]                t4_alloc_index_q;
  logic                                          t4_store_job_q;
  logic      [ JobIndexWidth-1:0]                t4_job_index_q;
  logic                                          t4_replayed_q;
  logic      [     Cfg.NumSm-1:0]                t4_counted_sms_q;
  logic      [     Cfg.NumSm-1:0]                admitted;
  logic      [     Cfg.NumSm-1:0]                sm_admit;

  set_word_t                                     written_word_q;

  // stall control
  assign advance = !cmd_almost_full_i;
  assign hold = t2_valid_q && t2_same_set_ahead && t3_may_retag_q;
  assign t2_move = advance && !hold;
  assign t1_open = init_done_q && t2_move;

  // source select, mshr first, then job-done ops, then the ingress
  assign inject_ready_o = t1_open;
  assign jobdone_ready_o = t1_open && !inject_valid_i;
  assign issue_ready_o = t1_open && !inject_valid_i && !jobdone_valid_i;
  assign accept = t1_open && (inject_valid_i || jobdone_valid_i || issue_valid_i);
  assign init_done_o = init_done_q;

  always_comb begin
    if (inject_valid_i) begin
      accept_op = inject_op_i;
    end else if (jobdone_valid_i) begin
      accept_op = jobdone_op_i;
    end else begin
      accept_op = issue_op_i;
    end
  end

  // region monitor follows the stages
  assign share_lookup_valid_o = accept;
  assign share_lookup_line_o = accept_op.line;
  assign share_t2_move_o = t2_move;
  assign share_advance_o = advance;

  // tag ram walk after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_set_q  <= '0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == SetWidth'(Cfg.Sets - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // tag and state ram
  assign ram_re = accept;
  assign ram_raddr = accept_op.set[SetWidth-1:0];
  assign ram_we = !init_done_q || t4_we_q;
  assign ram_waddr = init_done_q ? t4_set_q : init_set_q;
  assign ram_wdata = init_done_q ? WordWidth'(t4_word_q) : '0;

  bxw_ram_1r1w #(
      .Depth(Cfg.Sets),
      .Width(WordWidth),
      .Lanes(1)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .re_i     (ram_re),
      .raddr_i  (ram_raddr),
      .rdata_o  (ram_rdata),
      .we_i     (ram_we),
      .lane_we_i(1'b1),
      .waddr_i  (ram_waddr),
      .wdata_i  (ram_wdata)
  );

  // stage T2 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t2_saved_q <= 1'b0;
    end else begin
      if (t2_move) begin
        t2_valid_q <= accept;
      end
      t2_saved_q <= t2_valid_q && !t2_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      t2_op_q <= fill_end_mark(accept_op, fill_end_o, fill_error_o, fill_end_line_o);
    end else if (fill_end_o) begin
      t2_op_q <= fill_end_mark(t2_op_q, 1'b1, fill_error_o, fill_end_line_o);
    end
    if (!t2_move) begin
      t2_saved_word_q <= t2_word;
    end
  end

  // T2 forwarding from registered words
  assign t2_set = t2_op_q.set[SetWidth-1:0];
  assign t2_base_word = t2_saved_q ? t2_saved_word_q : set_word_t'(ram_rdata);

  // The set compares of the forwarding are made a cycle early against the set that T2 will
  // hold, because their select drives every bit of the word ahead of the victim lookup.
  assign t2_next_set = accept ? accept_op.set[SetWidth-1:0] : t2_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_from_t4_q      <= 1'b0;
      t2_from_written_q <= 1'b0;
    end else begin
      if (advance) begin
        t2_from_t4_q <= word_write && t3_set == t2_next_set;
      end else begin
        t2_from_t4_q <= t4_we_q && t4_set_q == t2_next_set;
      end
      t2_from_written_q <= t4_we_q && t4_set_q == t2_next_set;
    end
  end

  always_comb begin
    if (t2_from_t4_q) begin
      t2_word = t4_word_q;
    end else if (t2_from_written_q) begin
      t2_word = written_word_q;
    end else begin
      t2_word = t2_base_word;
    end
  end

  // T2 tag compare
  assign t2_tag = TagWidth'(line_tag(Cfg, t2_op_q.line));

  always_comb begin
    t2_hit_way = '0;
    for (int w = 0; w < Cfg.Ways; w++) begin
      t2_match[w] = t2_word[w].valid && t2_word[w].tag == t2_tag;
      if (t2_match[w]) begin
        t2_hit_way |= WayWidth'(w);
      end
    end
  end

  assign t2_line_hit = |t2_match;

  // T2 classification
  assign t2_request = t2_op_q.op_type == OpRequest;
  assign t2_atomic = t2_op_q.req.kind == ReqAtomic;
  assign t2_misaligned = t2_op_q.req.amo_size == AmoSize64 ? t2_op_q.req.addr[2:0] != '0 :
                                                              t2_op_q.req.addr[1:0] != '0;
  assign t2_atomic_bad = t2_op_q.req.amo_op > AmoFadd || t2_misaligned ||
      (t2_op_q.req.amo_op == AmoFadd &&
       (t2_op_q.req.amo_size == AmoSize64 || t2_op_q.req.scope == ScopeSystem));

  assign t2_bad = t2_request && (t2_op_q.req.scope == ScopeRsvd || (t2_atomic && t2_atomic_bad));
  assign t2_victim_fill = t2_request && !t2_bad && t2_op_q.req.kind == ReqVictimFill;
  assign t2_access = t2_request && !t2_bad && !t2_victim_fill;
  assign t2_system_atomic = t2_access && t2_atomic && t2_op_q.req.scope == ScopeSystem;
  assign t2_may_retag = ((t2_access || t2_victim_fill) && !t2_line_hit) ||
                        (t2_op_q.op_type == OpFillDone && t2_op_q.error) || t2_system_atomic;

  // T2 victim candidates
  always_comb begin
    for (int w = 0; w < Cfg.Ways; w++) begin
      t2_valid_ways[w]  = t2_word[w].valid;
      t2_busy_ways[w]   = t2_word[w].busy;
      t2_shared_ways[w] = |t2_word[w].sharers || t2_word[w].inv_pending;
      t2_dirty_ways[w]  = |t2_word[w].sector_dirty;
      t2_rrpv[w]        = t2_word[w].rrpv;
    end
  end

  // a miss that comes back to choose its victim again also avoids shared lines
  assign t2_prefer_unshared = low_budget_i ||
                              (t2_op_q.src == SrcReplay && t2_op_q.replay_wait == WaitVictim);

  // Both choices are made and the late budget flag selects between them, together with the
  // victim tag that the job lookup needs in the same cycle.
  logic [1:0]                t2_found_by_rule;
  logic [1:0]                t2_unshared_by_rule;
  logic [1:0][ WayWidth-1:0] t2_way_by_rule;
  logic [1:0][RrpvWidth-1:0] t2_age_by_rule;
  logic [1:0][ TagWidth-1:0] t2_tag_by_rule;

  for (genvar rule = 0; rule < 2; rule++) begin : gen_victim
    bxw_tagpipe_victim #(
        .Cfg(Cfg)
    ) u_victim (
        .valid_i     (t2_valid_ways),
        .busy_i      (t2_busy_ways),
        .shared_i    (t2_shared_ways),
        .dirty_i     (t2_dirty_ways),
        .rrpv_i      (t2_rrpv),
        .low_budget_i(rule == 1),
        .fill_i      (t2_victim_fill),
        .found_o     (t2_found_by_rule[rule]),
        .unshared_o  (t2_unshared_by_rule[rule]),
        .way_o       (t2_way_by_rule[rule]),
        .age_o       (t2_age_by_rule[rule])
    );

    assign t2_tag_by_rule[rule] = t2_word[t2_way_by_rule[rule]].tag;
  end

  assign t2_victim_found = t2_found_by_rule[t2_prefer_unshared];
  assign t2_unshared_way = t2_unshared_by_rule[t2_prefer_unshared];
  assign t2_victim_way = t2_way_by_rule[t2_prefer_unshared];
  assign t2_age = t2_age_by_rule[t2_prefer_unshared];

  // the victim line is only registered for T3, the lookups below use the tag
  assign t2_victim_tag = t2_tag_by_rule[t2_prefer_unshared];
  assign t2_victim_line = line_from_tag(Cfg, LineAddrWidth'(t2_victim_tag), t2_op_q.set);

  // T2 order checks against the replay queues, which bxw_ingress compares, and the op ahead
  assign order_line_o = t2_op_q.line;
  assign order_seq_o = t2_op_q.seq;
  assign order_sm_o = t2_op_q.req.sm;

  assign t2_same_set_ahead = t3_valid_q && t3_op_q.set == t2_op_q.set;
  assign t2_same_line_ahead = t3_valid_q && t3_op_q.line == t2_op_q.line;
  assign t2_younger_than_ahead = seq_older(t3_op_q.seq, t2_op_q.seq);

  // the op ahead may make a job for the line of the prepared victim
  assign t2_ahead_tag = TagWidth'(line_tag(Cfg, t3_op_q.line));
  assign t2_ahead_line_is_victim = t2_same_set_ahead && t2_ahead_tag == t2_victim_tag;

  // a replayed op can leave the queue just ahead of an older op of its line
  // that was sent back after it, and that op is then in T0
  logic t2_behind_orders;

  assign t2_behind_is_older = seq_older(issue_op_i.seq, t2_op_q.seq);
  assign t2_behind_orders = orders_sm(issue_op_i.replay_wait, issue_op_i.req.sm, t2_op_q.req.sm);
  assign t2_older_behind = issue_valid_i && issue_op_i.src != SrcMshr &&
      issue_op_i.line == t2_op_q.line && t2_behind_is_older && t2_behind_orders;

  // T2 lookups
  assign cam_line_o = t2_op_q.line;
  assign job_cam_line_o = t2_op_q.line;
  assign victim_cam_set_o = t2_op_q.set;
  assign victim_cam_tag_o = t2_victim_tag;

  // stage T3 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
      t3_may_retag_q <= 1'b0;
      t3_same_set_ahead_q <= 1'b0;
      t3_same_line_ahead_q <= 1'b0;
      t3_ahead_line_is_victim_q <= 1'b0;
    end else if (advance) begin
      t3_valid_q <= t2_valid_q && !hold;
      t3_may_retag_q <= t2_valid_q && !hold && t2_may_retag;
      t3_same_set_ahead_q <= t2_same_set_ahead;
      t3_same_line_ahead_q <= t2_same_line_ahead;
      t3_ahead_line_is_victim_q <= t2_ahead_line_is_victim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_move) begin
      t3_op_q <= t2_op_q;
      t3_word_q <= t2_word;
      t3_line_hit_q <= t2_line_hit;
      t3_hit_way_q <= t2_hit_way;
      t3_bad_q <= t2_bad;
      t3_victim_fill_q <= t2_victim_fill;
      t3_access_q <= t2_access;
      t3_victim_found_q <= t2_victim_found;
      t3_unshared_way_q <= t2_unshared_way;
      t3_victim_way_q <= t2_victim_way;
      t3_age_q <= t2_age;
      t3_victim_line_q <= t2_victim_line;
      t3_cam_hit_q <= cam_hit_i;
      t3_cam_index_q <= cam_index_i;
      t3_tracker_hit_q <= tracker_cam_hit_i;
      t3_job_cam_hit_q <= job_cam_hit_i;
      t3_job_cam_index_q <= job_cam_index_i;
      t3_victim_cam_hit_q <= victim_cam_hit_i;
      t3_victim_cam_index_q <= victim_cam_index_i;
      t3_replay_match_q <= order_match_i;
      t3_younger_than_ahead_q <= t2_younger_than_ahead;
      t3_older_behind_q <= t2_older_behind;
    end
  end

  // T3 word, taken from T4 when it holds the same set
  assign t3_fire = t3_valid_q && advance;
  assign t3_ingress = t3_op_q.op_type == OpRequest;
  assign t3_set = t3_op_q.set[SetWidth-1:0];
  assign t3_sector = t3_op_q.req.addr[LineOffsetWidth-1:ByteIdxWidth];
  assign t3_req = t3_op_q.req;
  assign t3_store = t3_req.kind == ReqWrite || t3_req.kind == ReqAtomic;
  assign t3_word = (t3_same_set_ahead_q && t4_we_q) ? t4_word_q : t3_word_q;
  assign hit_state = t3_word[t3_hit_way_q];
  assign victim_state = t3_word[t3_victim_way_q];

  // mshr cam corrected for the allocation in T4, then confirmed live
  assign cam_from_ahead = t3_same_line_ahead_q && t4_alloc_q;
  assign mshr_hit = t3_cam_hit_q || cam_from_ahead;
  assign status_index_o = cam_from_ahead ? t4_alloc_index_q : t3_cam_index_q;
  assign mshr_live = mshr_hit && status_i.valid && status_i.line == t3_op_q.line;
  assign mshr_read_other = status_i.read_any &&
                           (status_i.read_many || status_i.read_sm != t3_req.sm);

  // only a store job made in T4 needs a correction, because an eviction in T4 retagged its
  // set and held every op of that set in T2. The job table writes the line of that job one
  // cycle late, and the line is known to match, so only its liveness is looked up.
  assign own_job_from_ahead = t4_store_job_q && t3_same_line_ahead_q;
  assign own_job_hit = t3_job_cam_hit_q || own_job_from_ahead;
  assign job_status_index_o = own_job_from_ahead ? t4_job_index_q : t3_job_cam_index_q;
  assign own_job_live = own_job_hit && job_status_i.live &&
      (own_job_from_ahead || job_status_i.line == t3_op_q.line);

  assign victim_job_from_ahead = t4_store_job_q && t3_ahead_line_is_victim_q;
  assign victim_status_index_o = victim_job_from_ahead ? t4_job_index_q : t3_victim_cam_index_q;
  assign victim_job_live = (t3_victim_cam_hit_q || victim_job_from_ahead) &&
      victim_status_i.live && (victim_job_from_ahead || victim_status_i.line == t3_victim_line_q);

  // The admission flags leave out the counted command of the op now in T4, which the job unit
  // has only registered, so an sm that it names needs room for two invalidations.
  assign sm_admit = (t4_counted_sms_q & sm_admit2_i) | (~t4_counted_sms_q & sm_admit_i);

  logic                         t3_sm_waiter;
  logic         [Cfg.NumSm-1:0] sm_admit_op;
  logic         [Cfg.NumSm-1:0] needed;
  logic         [Cfg.NumSm-1:0] waiters_first_q;
  logic         [Cfg.NumSm-1:0] waiters_served;
  replay_wait_e                 t4_replay_wait_q;
  logic         [SmIdWidth-1:0] t4_sm_q;
  logic                         t4_orders;

  // Stores that wait for an sm go first. While the bit of an sm is set, only a WaitSm replay
  // from the hold queue is admitted for it, so the waiting stores, which leave the queue ahead
  // of new requests, take its tokens before later stores do.
  assign t3_sm_waiter = t3_op_q.src == SrcReplay && t3_op_q.replay_wait == WaitSm;
  assign sm_admit_op = t3_sm_waiter ? sm_admit : sm_admit & ~waiters_first_q;

  // A waiter ends the turn of each sm that it needs and is admitted for, even when another sm
  // refuses it, so that a store waiting for one sm holds back no stores for the others. A
  // refusal in the same cycle wins, and the bits fall once no WaitSm op is left in the hold queue
  // or on its way from it.
  assign waiters_served = t3_fire && t3_sm_waiter ? needed & sm_admit : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiters_first_q <= '0;
    end else begin
      waiters_first_q <= refused_o | (hold_sm_waiting_i ? waiters_first_q & ~waiters_served : '0);
    end
  end

  // the op in T4 was written to the replay queue after the T2 compare
  assign t4_orders = t4_replayed_q && orders_sm(t4_replay_wait_q, t4_sm_q, t3_req.sm);
  assign older_replay = t3_replay_match_q || t3_older_behind_q ||
                        (t3_same_line_ahead_q && t3_younger_than_ahead_q && t4_orders);

  // resources
  assign append_ok = !status_i.closed && !status_i.full && (!t3_store || pool_ok_i) &&
                     t3_req.scope != ScopeSystem;
  // A store that meets its mshr waits for a pool entry only when the mshr would take it. A
  // store that allocates needs one whatever else it lacks.
  assign pool_short = t3_store && !pool_ok_i &&
      (!mshr_live || (!status_i.closed && !status_i.full && t3_req.scope != ScopeSystem));
  assign victim_dirty = victim_state.valid && |victim_state.sector_dirty;
  // a sector miss in T4 can mark the prepared victim busy without a hold, so it is checked again
  assign victim_ready = t3_victim_found_q && !victim_state.busy &&
      (!victim_dirty || (wb_ok_i && tracker_ok_i));
  assign alloc_ready = alloc_ok_i && (!t3_store || pool_ok_i) &&
                       !(t3_op_q.src == SrcNew && replay_waiting_i) &&
                       (t3_line_hit_q ? !hit_state.busy : victim_ready);
  // a new request leaves a freed eviction job to the replays that wait for one
  assign evict_ready = evict_job_ok_i && !(t3_op_q.src == SrcNew && evict_waiting_i);

  assign last_pass = t3_op_q.last && (t3_op_q.op_type == OpFillDone || t3_op_q.op_type == OpTarget);

  // system scope
  logic system_atomic;
  logic remove_dirty;
  logic remove_ready;
  logic through_ready;
  logic targetless;
  logic fetch;
  logic through_hold;

  // a system-scope atomic takes an mshr and an atomic slot, and a write-back entry and a
  // tracker entry when the line has dirty sectors
  assign system_atomic = t3_access_q && t3_req.kind == ReqAtomic && t3_req.scope == ScopeSystem;
  assign remove_dirty = t3_line_hit_q && |hit_state.sector_dirty;
  assign remove_ready = alloc_ok_i && system_ok_i && !(t3_op_q.src == SrcNew && replay_waiting_i) &&
      !(t3_line_hit_q && hit_state.busy) && (!remove_dirty || (wb_ok_i && tracker_ok_i));
  assign through_ready = wb_ok_i && tracker_ok_i;

  // outcome, new set word and commands
  replay_wait_e replay_wait;

  bxw_tagpipe_decide #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .way_t(way_t)
  ) u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .valid_i             (t3_valid_q),
      .fire_i              (t3_fire),
      .op_i                (t3_op_q),
      .word_i              (t3_word),
      .line_hit_i          (t3_line_hit_q),
      .hit_way_i           (t3_hit_way_q),
      .bad_i               (t3_bad_q),
      .victim_fill_i       (t3_victim_fill_q),
      .access_i            (t3_access_q),
      .last_pass_i         (last_pass),
      .victim_found_i      (t3_victim_found_q),
      .unshared_way_i      (t3_unshared_way_q),
      .victim_way_i        (t3_victim_way_q),
      .age_i               (t3_age_q),
      .victim_line_i       (t3_victim_line_q),
      .older_replay_i      (older_replay),
      .mshr_live_i         (mshr_live),
      .mshr_open_i         (!status_i.closed),
      .mshr_read_other_i   (mshr_read_other),
      .tracker_hit_i       (t3_tracker_hit_q),
      .own_job_hit_i       (own_job_hit),
      .own_job_live_i      (own_job_live),
      .own_job_index_i     (job_status_index_o),
      .victim_job_live_i   (victim_job_live),
      .victim_job_index_i  (victim_status_index_o),
      .append_ok_i         (append_ok),
      .alloc_ready_i       (alloc_ready),
      .pool_short_i        (pool_short),
      .remove_ready_i      (remove_ready),
      .through_ready_i     (through_ready),
      .wb_index_i          (MaxWbIdWidth'(wb_index_i)),
      .job_ok_i            (job_ok_i),
      .job_index_i         (job_index_i),
      .evict_job_ok_i      (evict_ready),
      .held_index_i        (held_index_i),
      .read_hold_ok_i      (read_hold_ok_i),
      .credit_ok_i         (credit_ok_i),
      .sm_admit_i          (sm_admit_op),
      .share_mode_i        (share_mode_i),
      .check_drop_i        (check_drop_i),
      .epoch_i             (epoch_i),
      .replay_o            (replay),
      .replay_wait_o       (replay_wait),
      .append_o            (append_valid_o),
      .allocate_o          (alloc_valid_o),
      .filldone_o          (filldone_valid_o),
      .targetless_o        (targetless),
      .fetch_o             (fetch),
      .through_o           (through_valid_o),
      .through_hold_o      (through_hold),
      .write_o             (word_write),
      .new_word_o          (new_word),
      .wait_victim_o       (wait_victim),
      .wait_victim_job_o   (wait_victim_job),
      .wait_own_o          (wait_own),
      .wait_own_job_o      (wait_own_job),
      .job_valid_o         (job_valid_o),
      .job_cmd_o           (job_cmd_o),
      .cmd_valid_o         (cmd_valid_o),
      .cmd_o               (cmd_o),
      .credit_take_o       (credit_take_o),
      .refused_o           (refused_o),
      .needed_o            (needed),
      .share_update_valid_o(share_update_valid_o),
      .mark_valid_o        (mark_valid_o),
      .events_o            (events_o)
  );

  assign share_update_sm_o = t3_req.sm;
  assign mark_line_o = t3_op_q.line;
  assign check_line_o = t3_op_q.line;
  assign check_epoch_o = t3_req.epoch;

  // stage T4 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_we_q <= 1'b0;
      t4_set_q <= '0;
      t4_alloc_q <= 1'b0;
      t4_alloc_index_q <= '0;
      t4_store_job_q <= 1'b0;
      t4_job_index_q <= '0;
      t4_replayed_q <= 1'b0;
      t4_replay_wait_q <= WaitMshr;
      t4_sm_q <= '0;
    end else if (advance) begin
      t4_we_q <= word_write;
      t4_set_q <= t3_set;
      t4_alloc_q <= alloc_valid_o;
      t4_alloc_index_q <= alloc_index_i;
      t4_store_job_q <= job_valid_o && job_cmd_o.create && job_cmd_o.store;
      t4_job_index_q <= JobIndexWidth'(job_cmd_o.index);
      t4_replayed_q <= replay_valid_o;
      t4_replay_wait_q <= replay_wait;
      t4_sm_q <= t3_req.sm;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      t4_word_q <= new_word;
    end
  end

  // sms of the counted command issued this cycle
  assign admitted = job_valid_o && job_cmd_o.counted ? job_cmd_o.sms[Cfg.NumSm-1:0] : '0;

  // a frozen cycle issues no command, so this register follows every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_counted_sms_q <= '0;
    end else begin
      t4_counted_sms_q <= admitted;
    end
  end

  // word written last cycle, missed by a read on the same edge
  always_ff @(posedge clk_i) begin
    if (t4_we_q) begin
      written_word_q <= t4_word_q;
    end
  end

  // target record
  always_comb begin
    target = '0;
    target.kind = t3_req.kind;
    target.scope = t3_req.scope;
    target.sm = t3_req.sm;
    target.tag = t3_req.tag;
    target.sector = t3_sector;
    target.offset = t3_req.addr[ByteIdxWidth-1:0];
    target.mask = t3_req.mask;
    target.amo_op = t3_req.amo_op;
    target.amo_size = t3_req.amo_size;
    target.pool = MaxPoolIdWidth'(pool_index_i);
  end

  // mshr updates
  always_comb begin
    alloc_o = '0;
    alloc_o.line = t3_op_q.line;
    alloc_o.frame = frame_of(t3_set, t3_line_hit_q ? t3_hit_way_q : t3_victim_way_q);
    alloc_o.new_frame = !t3_line_hit_q;
    alloc_o.fill_sectors = t3_line_hit_q ? ~hit_state.sector_valid : '1;
    alloc_o.victim_dirty = !t3_line_hit_q && victim_dirty;
    alloc_o.wb = MaxWbIdWidth'(wb_index_i);
    alloc_o.victim_line = t3_victim_line_q;
    alloc_o.tracker = MaxTrackerIdWidth'(tracker_index_i);
    alloc_o.target = target;
    alloc_o.store_data = t3_store;
    alloc_o.data = t3_req.data;
    alloc_o.wait_victim = wait_victim;
    alloc_o.wait_victim_job = JobIdWidth'(wait_victim_job);
    alloc_o.wait_own = wait_own;
    alloc_o.wait_own_job = JobIdWidth'(wait_own_job);
    alloc_o.targetless = targetless;
    alloc_o.system_atomic = system_atomic;
    alloc_o.store_data = t3_store && !targetless;
    if (system_atomic) begin
      alloc_o.new_frame = 1'b0;
      alloc_o.victim_dirty = remove_dirty;
      alloc_o.victim_line = t3_op_q.line;
    end
  end

  // write-through record
  always_comb begin
    through_o = '0;
    through_o.line = t3_op_q.line;
    through_o.sector = t3_sector;
    through_o.strobe = hit_state.sector_dirty[t3_sector] ? '1 : t3_req.mask;
    through_o.wb = MaxWbIdWidth'(wb_index_i);
    through_o.tracker = MaxTrackerIdWidth'(tracker_index_i);
    through_o.sm = t3_req.sm;
    through_o.tag = t3_req.tag;
    through_o.hold = through_hold;
    through_o.held = MaxHeldIdWidth'(held_index_i);
  end

  always_comb begin
    append_o = '0;
    append_o.mshr = MaxMshrIdWidth'(status_index_o);
    append_o.target = target;
    append_o.store_data = t3_store;
    append_o.data = t3_req.data;
  end

  assign filldone_index_o = t3_op_q.mshr[MshrIdWidth-1:0];
  assign free_valid_o = t3_fire && last_pass;
  assign free_index_o = t3_op_q.mshr[MshrIdWidth-1:0];

  // ingress return paths
  assign replay_valid_o = replay;

  always_comb begin
    replay_op_o = t3_op_q;
    replay_op_o.src = SrcReplay;
    replay_op_o.replay_wait = replay_wait;
    replay_op_o.fill_live = fetch || (mshr_live && !status_i.closed &&
                                      (t3_req.scope == ScopeSystem || replay_wait == WaitFill));
    // a replay that met the open fill of its line is a secondary miss, whatever it waits for
    replay_op_o.fill_waited = t3_op_q.fill_waited || fetch || (mshr_live && !status_i.closed);
  end

  assign retire_o = t3_fire && t3_ingress;

  // younger ops of a line sent back behind a replayed op wait for an unblock
  // pulse that no freed resource may ever give, so a replayed op that leaves
  // T3 releases them itself. A miss sent back to choose its victim again is
  // released the same way.
  logic unblock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unblock_q <= 1'b0;
    end else begin
      unblock_q <= (retire_o && t3_op_q.src == SrcReplay && !replay) ||
                   (replay && replay_wait == WaitVictim);
    end
  end

  assign unblock_o = unblock_q;

  // fill-done pass, ends the fill that waiting ops of its line met
  assign fill_end_o = t3_fire && t3_op_q.op_type == OpFillDone;
  assign fill_error_o = fill_end_o && t3_op_q.error;
  assign fill_end_line_o = t3_op_q.line;

`ifndef SYNTHESIS
  // A merge without a held response (an eviction merge or a line removal) is counted. An
  // eviction merge goes into the victim's job, which must be counted too. The job unit checks
  // that every merge keeps the class of the job it goes into.
  unheld_merge_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_cmd_o.create && !job_cmd_o.hold && job_cmd_o.sms != '0 |->
      job_cmd_o.counted && (!wait_victim || victim_counted_i))
  else $error("bxw_tagpipe: merge without a held response into a job that is not counted");

  function automatic logic tags_unique(set_word_t word);
    for (int first = 0; first < Cfg.Ways; first++) begin
      for (int second = first + 1; second < Cfg.Ways; second++) begin
        if (word[first].valid && word[second].valid && word[first].tag == word[second].tag) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // one op per stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        inject_valid_i && inject_ready_o,
        jobdone_valid_i && jobdone_ready_o,
        issue_valid_i && issue_ready_o
      }
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !t2_valid_q || t2_move);
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold && advance |=> !t3_valid_q);

  // type of the op on every port
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i && issue_ready_o |-> issue_op_i.op_type == OpRequest &&
      issue_op_i.src != SrcMshr);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inject_valid_i && inject_ready_o |->
      inject_op_i.op_type inside {OpFillDone, OpTarget});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jobdone_valid_i && jobdone_ready_o |-> jobdone_op_i.op_type == OpJobDone);

  // injected ops never bounce
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o |-> t3_ingress);

  // busy frames belong to a live mshr and are never victims
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fire && t3_access_q && !older_replay && t3_line_hit_q && hit_state.busy |-> mshr_live);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && alloc_o.new_frame |-> !victim_state.busy);

  // a retag in T4 held every op of its set in T2, which the cam corrections rely on
  logic t4_retag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_retag_q <= 1'b0;
    end else if (advance) begin
      t4_retag_q <= t3_fire && t3_may_retag_q;
    end
  end

  retag_ahead_never_same_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_valid_q && t4_retag_q |-> !t3_same_set_ahead_q)
  else $error("bxw_tagpipe: op in T3 shares its set with a retag in T4");

  // early forwarding selects match the registered words they select
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t2_from_t4_q == (t4_we_q && t4_set_q == t2_set) &&
      t2_from_written_q == ($past(
      t4_we_q
  ) && $past(
      t4_set_q
  ) == t2_set));

  // no duplicate tags in a set
  assert property (@(posedge clk_i) disable iff (!rst_ni) t4_we_q |-> tags_unique(t4_word_q));

  // freeze only from the registered almost-full flag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_valid_q && !t3_fire |-> cmd_almost_full_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t2_valid_q && !t2_move |-> cmd_almost_full_i || hold);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_o |-> !cmd_almost_full_i);

  // handshakes, where a failed fill may mark the waiting issue op in place
  op_t issue_op_marked;

  assign issue_op_marked = fill_end_mark(issue_op_i, fill_end_o, fill_error_o, fill_end_line_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i && !issue_ready_o |=> issue_valid_i && issue_op_i == $past(
      issue_op_marked
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inject_valid_i && !inject_ready_o |=> inject_valid_i && $stable(
      inject_op_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jobdone_valid_i && !jobdone_ready_o |=> jobdone_valid_i && $stable(
      jobdone_op_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_o |-> !issue_ready_o && !inject_ready_o && !jobdone_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alloc_valid_o && !fetch, append_valid_o, replay_valid_o && !fetch}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch |-> alloc_valid_o && replay_valid_o && targetless);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_valid_o || alloc_valid_o || append_valid_o |-> retire_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o || mark_valid_o || share_update_valid_o |-> t3_fire);

  // The op that left T3 last, kept apart from the T4 registers. It is the op ahead of the op
  // now in T3 when that op entered T3 in the same cycle.
  logic                             ahead_left_q;
  logic                             left_replayed_q;
  replay_wait_e                     left_wait_q;
  logic         [    SmIdWidth-1:0] left_sm_q;
  logic         [LineAddrWidth-1:0] left_line_q;
  logic         [     SeqWidth-1:0] left_seq_q;
  logic                             left_older;
  logic                             left_sm_rule;
  logic                             left_orders;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_left_q <= 1'b0;
      left_replayed_q <= 1'b0;
      left_wait_q <= WaitMshr;
      left_sm_q <= '0;
      left_line_q <= '0;
      left_seq_q <= '0;
    end else begin
      if (advance) begin
        ahead_left_q <= t3_valid_q;
      end
      if (t3_fire) begin
        left_replayed_q <= replay_valid_o;
        left_wait_q <= replay_op_o.replay_wait;
        left_sm_q <= t3_req.sm;
        left_line_q <= t3_op_q.line;
        left_seq_q <= t3_op_q.seq;
      end
    end
  end

  assign left_older = seq_older(left_seq_q, t3_op_q.seq);
  assign left_sm_rule = orders_sm(left_wait_q, left_sm_q, t3_req.sm);
  assign left_orders = ahead_left_q && left_replayed_q && left_line_q == t3_op_q.line &&
                       left_older && left_sm_rule;

  // The older replay that was in T0 while the op now in T3 was in T2, if it was of the same
  // line, with the wait it came back with.
  logic                         behind_same_line_q;
  replay_wait_e                 behind_wait_q;
  logic         [SmIdWidth-1:0] behind_sm_q;
  logic                         behind_sm_rule;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_same_line_q <= 1'b0;
      behind_wait_q <= WaitMshr;
      behind_sm_q <= '0;
    end else if (t2_move) begin
      behind_same_line_q <= issue_valid_i && issue_op_i.src == SrcReplay &&
          issue_op_i.line == t2_op_q.line && t2_behind_is_older;
      behind_wait_q <= issue_op_i.replay_wait;
      behind_sm_q <= issue_op_i.req.sm;
    end
  end

  assign behind_sm_rule = orders_sm(behind_wait_q, behind_sm_q, t3_req.sm);

  // an op just replayed ahead orders an op of its line behind it only under the sm rule
  replayed_ahead_orders :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fire && t3_access_q && left_orders |-> replay_valid_o && replay_op_o.replay_wait == WaitOrder)
  else $error("bxw_tagpipe: op passed an older op of its line replayed just ahead of it");

  older_behind_orders :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fire && t3_access_q && behind_same_line_q && behind_sm_rule |->
      replay_valid_o && replay_op_o.replay_wait == WaitOrder)
  else $error("bxw_tagpipe: op passed an older op of its line that came back right behind it");

  // an op is sent back for order only behind an op of its sm or one that orders every sm
  order_only_under_sm_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fire && t3_access_q && replay_valid_o && replay_op_o.replay_wait == WaitOrder |->
      t3_replay_match_q || left_orders || (behind_same_line_q && behind_sm_rule))
  else $error("bxw_tagpipe: op sent back for order behind a waiter of another sm");

  // the turn bits, one cycle on
  logic [Cfg.NumSm-1:0] refused_last_q;
  logic [Cfg.NumSm-1:0] first_last_q;
  logic [Cfg.NumSm-1:0] served_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_last_q <= '0;
      first_last_q   <= '0;
      served_last_q  <= '0;
    end else begin
      refused_last_q <= refused_o;
      first_last_q   <= waiters_first_q;
      served_last_q  <= t3_fire && t3_sm_waiter ? needed & sm_admit : '0;
    end
  end

  // waiters first: only a WaitSm replay is admitted for an sm whose bit is set
  waiters_go_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admitted != '0 && !t3_sm_waiter |-> (admitted & waiters_first_q) == '0)
  else $error("bxw_tagpipe: store admitted for an sm that waiting stores have the turn of");

  refusals_report_the_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t3_fire && !t3_sm_waiter |-> (needed & sm_admit & waiters_first_q) == (refused_o & sm_admit))
  else $error("bxw_tagpipe: op refused for the turn of waiters without reporting the sm");

  refusal_gives_waiters_the_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (waiters_first_q & refused_last_q) == refused_last_q)
  else $error("bxw_tagpipe: refused sm did not pass the turn to waiting stores");

  turn_taken_only_by_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (waiters_first_q & ~first_last_q & ~refused_last_q) == '0)
  else $error("bxw_tagpipe: waiters took the turn of an sm without a refusal");

  served_waiter_ends_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (waiters_first_q & served_last_q & ~refused_last_q) == '0)
  else $error("bxw_tagpipe: turn kept after the waiter needing the sm was admitted for it");

  turn_ends_without_waiters :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_sm_waiting_i && refused_o == '0 |=> waiters_first_q == '0)
  else $error("bxw_tagpipe: turn kept with no WaitSm op left");

  // only T2 and the ingress are marked, which holds because a failed fill-done pass retags
  fill_error_holds_same_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_error_o && t2_valid_q && t2_op_q.line == fill_end_line_o |-> !t2_move)
  else $error("bxw_tagpipe: op of a failed line left T2 beside its fill-done pass");
`endif

endmodule
