module tb_tagpipe;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned WayWidth = way_width(Cfg);
  localparam int unsigned MshrIdWidth = mshr_id_width(Cfg);
  localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries);
  localparam int unsigned WbIdWidth = $clog2(Cfg.WbLines);
  localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers);
  localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs);
  localparam int unsigned HeldIndexWidth = $clog2(Cfg.HeldResps);
  localparam int unsigned TagWidth = line_tag_width(Cfg);
  localparam int unsigned Descriptors = SectorBits / FillTargetWidth;
  localparam int unsigned TestSets = 3;
  localparam int unsigned LinesPerSet = Cfg.Ways + 4;
  localparam int unsigned StrictOps = 300;
  localparam int unsigned RandomOps = 6000;
  localparam longint StallLimit = 3000;
  localparam int unsigned FilterSlots = 256;
  localparam int unsigned RegionSlots = 8;
  localparam int unsigned TrackerSlots = 64;
  localparam longint EpochPeriod = 700;
  localparam longint FilterPeriod = 1100;
  localparam longint JobQuarantine = 4;

  logic clk;
  logic rst_n;

  logic issue_valid;
  logic issue_ready;
  op_t issue_op;
  logic inject_valid;
  logic inject_ready;
  op_t inject_op;
  logic jobdone_valid;
  logic jobdone_ready;
  op_t jobdone_op;
  logic replay_valid;
  op_t replay_op;
  logic retire;
  logic unblock;
  logic credit_take;
  logic credit_ok;
  logic [Cfg.NumSm-1:0] sm_admit;
  logic [Cfg.NumSm-1:0] sm_admit2;
  logic [Cfg.NumSm-1:0] refused;
  logic fill_end;
  logic fill_error;
  logic [LineAddrWidth-1:0] fill_end_line;
  logic replay_entry_valid[replay_entries(Cfg)];
  logic [LineAddrWidth-1:0] replay_entry_line[replay_entries(Cfg)];
  logic [SeqWidth-1:0] replay_entry_seq[replay_entries(Cfg)];
  logic [SmIdWidth-1:0] replay_entry_sm[replay_entries(Cfg)];
  replay_wait_e replay_entry_wait[replay_entries(Cfg)];
  logic [LineAddrWidth-1:0] order_line;
  logic [SeqWidth-1:0] order_seq;
  logic [SmIdWidth-1:0] order_sm;
  logic order_match;
  logic replay_waiting;
  logic evict_waiting;
  logic hold_sm_waiting;
  logic init_done;
  logic [LineAddrWidth-1:0] cam_line;
  logic cam_hit;
  logic [MshrIdWidth-1:0] cam_index;
  logic tracker_cam_hit;
  logic [MshrIdWidth-1:0] status_index;
  mshr_status_t status;
  logic alloc_ok;
  logic [MshrIdWidth-1:0] alloc_index;
  logic pool_ok;
  logic [PoolIdWidth-1:0] pool_index;
  logic wb_ok;
  logic [WbIdWidth-1:0] wb_index;
  logic tracker_ok;
  logic [TrackerIdWidth-1:0] tracker_index;
  logic alloc_valid;
  mshr_alloc_t alloc;
  logic append_valid;
  mshr_append_t append;
  logic filldone_valid;
  logic [MshrIdWidth-1:0] filldone_index;
  logic free_valid;
  logic [MshrIdWidth-1:0] free_index;
  logic [LineAddrWidth-1:0] job_cam_line;
  logic job_cam_hit;
  logic [JobIndexWidth-1:0] job_cam_index;
  logic [MaxSetIdWidth-1:0] victim_cam_set;
  logic [TagWidth-1:0] victim_cam_tag;
  logic victim_cam_hit;
  logic [JobIndexWidth-1:0] victim_cam_index;
  logic [JobIndexWidth-1:0] job_status_index;
  job_status_t job_status;
  logic [JobIndexWidth-1:0] victim_status_index;
  job_status_t victim_status;
  logic job_ok;
  logic [JobIndexWidth-1:0] job_index;
  logic evict_job_ok;
  logic [HeldIndexWidth-1:0] held_index;
  logic read_hold_ok;
  logic job_valid;
  job_cmd_t job_cmd;
  logic share_lookup_valid;
  logic [LineAddrWidth-1:0] share_lookup_line;
  logic share_t2_move;
  logic share_advance;
  line_mode_e share_mode;
  logic share_update_valid;
  logic [SmIdWidth-1:0] share_update_sm;
  logic mark_valid;
  logic [LineAddrWidth-1:0] mark_line;
  logic [LineAddrWidth-1:0] check_line;
  logic [EpochWidth-1:0] check_epoch;
  logic check_drop;
  logic [EpochWidth-1:0] epoch;
  logic cmd_valid;
  data_cmd_t cmd;
  logic cmd_almost_full;
  logic low_budget;
  events_t events;
  logic system_ok;
  logic through_valid;
  through_t through;

  bxw_tagpipe #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .issue_valid_i        (issue_valid),
      .issue_ready_o        (issue_ready),
      .issue_op_i           (issue_op),
      .inject_valid_i       (inject_valid),
      .inject_ready_o       (inject_ready),
      .inject_op_i          (inject_op),
      .jobdone_valid_i      (jobdone_valid),
      .jobdone_ready_o      (jobdone_ready),
      .jobdone_op_i         (jobdone_op),
      .replay_valid_o       (replay_valid),
      .replay_op_o          (replay_op),
      .retire_o             (retire),
      .unblock_o            (unblock),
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
      .init_done_o          (init_done),
      .cam_line_o           (cam_line),
      .cam_hit_i            (cam_hit),
      .cam_index_i          (cam_index),
      .tracker_cam_hit_i    (tracker_cam_hit),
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
      .job_cam_line_o       (job_cam_line),
      .job_cam_hit_i        (job_cam_hit),
      .job_cam_index_i      (job_cam_index),
      .victim_cam_set_o     (victim_cam_set),
      .victim_cam_tag_o     (victim_cam_tag),
      .victim_cam_hit_i     (victim_cam_hit),
      .victim_cam_index_i   (victim_cam_index),
      .job_status_index_o   (job_status_index),
      .job_status_i         (job_status),
      .victim_status_index_o(victim_status_index),
      .victim_status_i      (victim_status),
      .victim_counted_i     (1'b1),
      .job_ok_i             (job_ok),
      .job_index_i          (job_index),
      .evict_job_ok_i       (evict_job_ok),
      .held_index_i         (held_index),
      .read_hold_ok_i       (read_hold_ok),
      .sm_admit_i           (sm_admit),
      .sm_admit2_i          (sm_admit2),
      .refused_o            (refused),
      .job_valid_o          (job_valid),
      .job_cmd_o            (job_cmd),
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
      .epoch_i              (epoch),
      .cmd_valid_o          (cmd_valid),
      .cmd_o                (cmd),
      .cmd_almost_full_i    (cmd_almost_full),
      .low_budget_i         (low_budget),
      .events_o             (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state of every way
  typedef struct {
    bit                       valid;
    bit                       busy;
    logic [LineAddrWidth-1:0] line;
    logic [Sectors-1:0]       sector_valid;
    logic [Sectors-1:0]       sector_dirty;
    logic [Cfg.NumSm-1:0]     sharers;
    bit                       inv_pending;
    line_mode_e               mode;
    logic [1:0]               rrpv;
    longint                   busy_cleared;
    longint                   busy_marked;
  } model_way_t;

  model_way_t model[Cfg.Sets][Cfg.Ways];

  // mshr stand-in
  bit m_valid[Cfg.Mshrs];
  bit m_closed[Cfg.Mshrs];
  bit m_new[Cfg.Mshrs];
  logic [LineAddrWidth-1:0] m_line[Cfg.Mshrs];
  logic [SetWidth-1:0] m_set[Cfg.Mshrs];
  logic [WayWidth-1:0] m_way[Cfg.Mshrs];
  logic [Sectors-1:0] m_fill[Cfg.Mshrs];
  longint m_fill_time[Cfg.Mshrs];
  int m_count[Cfg.Mshrs];
  bit m_wait_victim[Cfg.Mshrs];
  int m_wait_victim_job[Cfg.Mshrs];
  bit m_wait_own[Cfg.Mshrs];
  int m_wait_own_job[Cfg.Mshrs];
  bit m_atomic[Cfg.Mshrs];
  bit m_read_any[Cfg.Mshrs];
  bit m_read_many[Cfg.Mshrs];
  logic [SmIdWidth-1:0] m_read_sm[Cfg.Mshrs];
  op_t m_targets[Cfg.Mshrs][$];
  op_t m_remaining[Cfg.Mshrs][$];
  bit fills_paused;

  // invalidation job stand-in
  bit j_used[Cfg.Jobs];
  bit j_live[Cfg.Jobs];
  bit j_store[Cfg.Jobs];
  logic [LineAddrWidth-1:0] j_line[Cfg.Jobs];
  logic [SetWidth-1:0] j_set[Cfg.Jobs];
  longint j_done_at[Cfg.Jobs];
  longint j_free_at[Cfg.Jobs];
  int j_holders[Cfg.Jobs];
  bit jobs_auto;
  op_t jobdone_queue[$];

  // write tracker stand-in
  bit t_valid[TrackerSlots];
  logic [LineAddrWidth-1:0] t_line[TrackerSlots];
  longint t_expire[TrackerSlots];

  typedef struct {
    logic [LineAddrWidth-1:0] line;
    longint                   removed;
  } tracker_gone_t;

  tracker_gone_t tracker_gone[$];

  // region monitor and filter stand-ins
  line_mode_e region_mode[RegionSlots];
  bit filter[FilterSlots];
  logic [EpochWidth-1:0] epoch_now;
  bit mirror_t2_valid;
  bit mirror_t3_valid;
  logic [LineAddrWidth-1:0] mirror_t2_line;
  logic [LineAddrWidth-1:0] mirror_t3_line;

  typedef struct {
    op_t    op;
    longint accepted;
  } flight_t;

  typedef struct {
    op_t    op;
    longint ready;
  } replay_t;

  typedef struct {
    logic [LineAddrWidth-1:0] line;
    logic [SeqWidth-1:0]      seq;
    logic [SmIdWidth-1:0]     sm;
    replay_wait_e             replay_wait;
    longint                   removed;
  } gone_t;

  flight_t inflight[$];
  replay_t replays[$];
  gone_t gone[$];
  op_t inject_queue[$];
  op_t directed_queue[$];
  logic [LineAddrWidth-1:0] lines[TestSets][LinesPerSet];
  logic [SetWidth-1:0] test_sets[TestSets];
  logic [LineAddrWidth-1:0] dir_lines[TestSets][LinesPerSet];
  line_mode_e dir_mode[TestSets][LinesPerSet];
  logic [SetWidth-1:0] dir_sets[TestSets];

  longint cycle;
  bit strict;
  bit directed;
  bit burst;
  bit read_hold_knob;
  bit evict_knob;
  bit alloc_knob;
  bit replays_parked;
  logic [Cfg.NumSm-1:0] admit_knob;
  logic [Cfg.NumSm-1:0] admit2_knob;
  bit credit_knob;
  bit freeze_off;
  // sms of the counted job command of the last cycle, and the admission that applies now
  logic [Cfg.NumSm-1:0] counted_last;
  logic [Cfg.NumSm-1:0] admit_now;
  // turn of the waiting stores per sm, as bits known to be set and bits that may be set (a
  // refused victim merge of a waiter can leave the choice of victim open)
  logic [Cfg.NumSm-1:0] turn_known;
  logic [Cfg.NumSm-1:0] turn_maybe;
  // for the op leaving T3: turn bits that refuse it for certain and perhaps, the sms it needs
  // when it reached admission, and the turns it ends as a waiter
  logic [Cfg.NumSm-1:0] turn_block;
  logic [Cfg.NumSm-1:0] turn_block_maybe;
  bit turn_waiter;
  bit turn_decided;
  logic [Cfg.NumSm-1:0] turn_needs;
  logic [Cfg.NumSm-1:0] served_sure;
  logic [Cfg.NumSm-1:0] served_maybe;
  int replay_reasons[9];
  int ops_left;
  int errors;
  int checks;
  int issued;
  int answered;
  int credits_taken;
  int credits_released;
  int replays_seen;
  int allocs_seen;
  int evictions_seen;
  int appends_seen;
  int hits_seen;
  int fill_errors_seen;
  int fill_failed_answered;
  int tracked_seen;
  int hinted_seen;
  int sectors_dropped;
  int held_reads_seen;
  int held_writes_seen;
  int store_jobs_seen;
  int merges_seen;
  int evict_jobs_seen;
  int evict_merges_seen;
  int own_waits_seen;
  int fills_kept;
  int fills_dropped;
  int jobdone_cleared;
  int jobdone_kept;
  int atomics_seen;
  int throughs_seen;
  int fetches_seen;
  int removes_seen;
  int removes_dirty;
  int removes_shared;
  int waited_hits;
  int exposed_fetches;
  int pending_waits;
  int queued_writes;
  int failed_nonsystem;
  int refused_stores;
  int refused_removes;
  int refused_merges;
  int refused_second;
  int turn_refusals;
  int turn_serves;
  int foreign_passes;
  int target_writes;
  int tracked_descriptors;
  int hinted_descriptors;
  logic [SeqWidth-1:0] next_seq;
  logic [ReqTagWidth-1:0] next_tag;
  int last_set_pick;
  int last_line_pick;
  logic [SetWidth-1:0] last_left_set;
  bit last_left_known;

  // outputs and offered inputs of one cycle
  typedef struct {
    logic                      issue_fire;
    logic                      inject_fire;
    logic                      jobdone_fire;
    op_t                       issue_op;
    op_t                       inject_op;
    op_t                       jobdone_op;
    logic                      replay_valid;
    op_t                       replay_op;
    logic                      retire;
    logic                      unblock;
    logic                      credit_take;
    logic                      credit_ok;
    logic [Cfg.NumSm-1:0]      sm_admit;
    logic [Cfg.NumSm-1:0]      sm_admit2;
    logic [Cfg.NumSm-1:0]      refused;
    logic                      hold_sm_waiting;
    logic                      fill_end;
    logic                      fill_error;
    logic [LineAddrWidth-1:0]  fill_end_line;
    logic                      alloc_valid;
    mshr_alloc_t               alloc;
    logic                      append_valid;
    mshr_append_t              append;
    logic                      filldone_valid;
    logic [MshrIdWidth-1:0]    filldone_index;
    logic                      free_valid;
    logic [MshrIdWidth-1:0]    free_index;
    logic                      cmd_valid;
    data_cmd_t                 cmd;
    events_t                   events;
    logic                      job_valid;
    job_cmd_t                  job_cmd;
    logic                      lookup_valid;
    logic [LineAddrWidth-1:0]  lookup_line;
    logic                      t2_move;
    logic                      advance;
    line_mode_e                share_mode;
    logic                      update_valid;
    logic [SmIdWidth-1:0]      update_sm;
    logic                      mark_valid;
    logic [LineAddrWidth-1:0]  mark_line;
    logic [LineAddrWidth-1:0]  check_line;
    logic [EpochWidth-1:0]     check_epoch;
    logic                      check_drop;
    logic [EpochWidth-1:0]     epoch;
    logic                      alloc_ok;
    logic [MshrIdWidth-1:0]    alloc_index;
    logic                      pool_ok;
    logic                      wb_ok;
    logic [WbIdWidth-1:0]      wb_index;
    logic                      tracker_ok;
    logic                      replay_waiting;
    logic                      evict_waiting;
    logic                      job_ok;
    logic [JobIndexWidth-1:0]  job_index;
    logic                      evict_job_ok;
    logic [HeldIndexWidth-1:0] held_index;
    logic                      read_hold_ok;
    logic                      system_ok;
    logic [TrackerIdWidth-1:0] tracker_index;
    logic                      through_valid;
    through_t                  through;
  } sample_t;

  sample_t s;
  sample_t left;
  sample_t last_filldone;
  op_t left_op;
  int left_count;
  bit unblock_expected;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  function automatic logic [MaxFrameWidth-1:0] frame(logic [SetWidth-1:0] set, int way);
    return MaxFrameWidth'({set, WayWidth'(way)});
  endfunction

  function automatic bit older(logic [SeqWidth-1:0] first, logic [SeqWidth-1:0] second);
    logic [SeqWidth-1:0] distance;
    distance = first - second;
    return distance[SeqWidth-1];
  endfunction

  // Order across sms is free: an older op that waits for an sm, a credit, a fill or for order
  // keeps only later ops of its own sm behind it
  function automatic bit orders(replay_wait_e reason, logic [SmIdWidth-1:0] older_sm,
                                logic [SmIdWidth-1:0] sm);
    return !(reason inside {WaitSm, WaitCredit, WaitFill, WaitOrder}) || older_sm == sm;
  endfunction

  // the ingress compare of the op in T2 against the modelled replay queues
  always_comb begin
    order_match = 1'b0;
    for (int i = 0; i < replay_entries(Cfg); i++) begin
      order_match |= replay_entry_valid[i] && replay_entry_line[i] == order_line &&
          older(replay_entry_seq[i], order_seq) &&
          orders(replay_entry_wait[i], replay_entry_sm[i], order_sm);
    end
  end

  function automatic logic [Cfg.NumSm-1:0] sm_bit(logic [SmIdWidth-1:0] sm);
    return Cfg.NumSm'(1) << sm;
  endfunction

  // the refusal of the op leaving T3 for the sms it needs, as seen on the outputs when the model
  // allows it
  function automatic logic [Cfg.NumSm-1:0] refusal_of(logic [Cfg.NumSm-1:0] needs);
    logic [Cfg.NumSm-1:0] sure;
    logic [Cfg.NumSm-1:0] may;
    sure = needs & (~admit_now | turn_block);
    may  = needs & (~admit_now | turn_block_maybe);
    return ((s.refused & ~may) == '0 && (sure & ~s.refused) == '0) ? s.refused : sure;
  endfunction

  function automatic bit refused_as(logic [Cfg.NumSm-1:0] needs);
    return s.refused != '0 && refusal_of(needs) == s.refused;
  endfunction

  function automatic bit sm_waiter_in_flight();
    foreach (inflight[i]) begin
      if (inflight[i].op.op_type == OpRequest && inflight[i].op.src == SrcReplay &&
          inflight[i].op.replay_wait == WaitSm) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The turn bits after the op that left T3, every cycle. A waiter ends the turn of each sm it
  // needs and is admitted for, any other op that reached admission shows the bits of the
  // admitted sms it needs, a refusal sets its bits, and all fall without waiters.
  task automatic turn_update();
    if (turn_decided) begin
      if (turn_waiter) begin
        served_sure  |= turn_needs & admit_now;
        served_maybe |= turn_needs & admit_now;
        if ((turn_needs & admit_now & turn_maybe) != '0) turn_serves++;
      end else begin
        turn_maybe &= ~(turn_needs & admit_now & ~s.refused);
        turn_known |= turn_needs & admit_now & s.refused;
      end
    end
    if (!turn_waiter && (s.refused & admit_now) != '0) turn_refusals++;
    if (s.hold_sm_waiting) begin
      turn_known = (turn_known & ~served_maybe) | s.refused;
      turn_maybe = (turn_maybe & ~served_sure) | s.refused;
    end else begin
      turn_known = s.refused;
      turn_maybe = s.refused;
    end
    expect_true((turn_known & ~turn_maybe) == '0, "turn model: known bits outside the possible ones");
    turn_decided = 1'b0;
    turn_waiter = 1'b0;
    turn_needs = '0;
    turn_block = '0;
    turn_block_maybe = '0;
    served_sure = '0;
    served_maybe = '0;
  endtask

  task automatic turn_reaches(logic [Cfg.NumSm-1:0] needs);
    turn_decided = 1'b1;
    turn_needs   = needs;
  endtask

  // mshr lookups
  always_comb begin
    cam_hit   = 1'b0;
    cam_index = '0;
    for (int i = 0; i < Cfg.Mshrs; i++) begin
      if (m_valid[i] && m_line[i] == cam_line) begin
        cam_hit   = 1'b1;
        cam_index = MshrIdWidth'(i);
      end
    end
  end

  always_comb begin
    status        = '0;
    status.valid  = m_valid[status_index];
    status.closed = m_closed[status_index];
    status.full   = m_count[status_index] >= Cfg.Targets;
    status.line   = m_line[status_index];
    status.read_any = m_read_any[status_index];
    status.read_many = m_read_many[status_index];
    status.read_sm = m_read_sm[status_index];
  end

  always_comb begin
    tracker_cam_hit = 1'b0;
    for (int i = 0; i < TrackerSlots; i++) begin
      if (t_valid[i] && t_line[i] == cam_line) tracker_cam_hit = 1'b1;
    end
  end

  // job lookups, live jobs only, the victim by the line that its set and tag name
  always_comb begin
    logic [LineAddrWidth-1:0] victim_cam_line;
    victim_cam_line = line_from_tag(Cfg, LineAddrWidth'(victim_cam_tag), victim_cam_set);
    job_cam_hit = 1'b0;
    job_cam_index = '0;
    victim_cam_hit = 1'b0;
    victim_cam_index = '0;
    for (int j = 0; j < Cfg.Jobs; j++) begin
      if (j_live[j] && j_line[j] == job_cam_line) begin
        job_cam_hit   = 1'b1;
        job_cam_index = JobIndexWidth'(j);
      end
      if (j_live[j] && j_line[j] == victim_cam_line) begin
        victim_cam_hit   = 1'b1;
        victim_cam_index = JobIndexWidth'(j);
      end
    end
  end

  always_comb begin
    job_status = '0;
    job_status.live = j_live[job_status_index];
    job_status.line = j_line[job_status_index];
    victim_status = '0;
    victim_status.live = j_live[victim_status_index];
    victim_status.line = j_line[victim_status_index];
  end

  // store filter and epoch check
  function automatic int filter_slot(logic [LineAddrWidth-1:0] line);
    return int'(line[7:0] ^ line[15:8]) % FilterSlots;
  endfunction

  function automatic bit epoch_stale(logic [EpochWidth-1:0] fill_epoch,
                                     logic [EpochWidth-1:0] current);
    return fill_epoch > current || current - fill_epoch >= 2;
  endfunction

  always_comb begin
    check_drop = filter[filter_slot(check_line)] || epoch_stale(check_epoch, epoch);
  end

  function automatic line_mode_e mode_of(logic [LineAddrWidth-1:0] line);
    for (int s = 0; s < TestSets; s++) begin
      for (int l = 0; l < LinesPerSet; l++) begin
        if (dir_lines[s][l] == line) return dir_mode[s][l];
      end
    end
    return region_mode[int'(line>>5)%RegionSlots];
  endfunction

  function automatic int find_way(logic [SetWidth-1:0] set, logic [LineAddrWidth-1:0] line);
    for (int w = 0; w < Cfg.Ways; w++) begin
      if (model[set][w].valid && model[set][w].line == line) return w;
    end
    return -1;
  endfunction

  // read targets of an mshr stand-in, of any scope, the allocating one included
  task automatic add_target(int index, op_t op);
    m_targets[index].push_back(op);
    if (op.req.kind == ReqRead) begin
      if (m_read_any[index] && m_read_sm[index] != op.req.sm) m_read_many[index] = 1'b1;
      if (!m_read_any[index]) m_read_sm[index] = op.req.sm;
      m_read_any[index] = 1'b1;
    end
  endtask

  task automatic clear_targets(int index);
    m_targets[index].delete();
    m_read_any[index] = 1'b0;
    m_read_many[index] = 1'b0;
    m_read_sm[index] = '0;
  endtask

  function automatic bit read_of_other(int index, logic [SmIdWidth-1:0] sm);
    return m_read_any[index] && (m_read_many[index] || m_read_sm[index] != sm);
  endfunction

  function automatic int find_mshr(logic [LineAddrWidth-1:0] line);
    for (int i = 0; i < Cfg.Mshrs; i++) begin
      if (m_valid[i] && m_line[i] == line) return i;
    end
    return -1;
  endfunction

  function automatic int live_job(logic [LineAddrWidth-1:0] line);
    for (int j = 0; j < Cfg.Jobs; j++) begin
      if (j_live[j] && j_line[j] == line) return j;
    end
    return -1;
  endfunction

  function automatic int free_job();
    for (int j = 0; j < Cfg.Jobs; j++) begin
      if (!j_used[j]) return j;
    end
    return -1;
  endfunction

  function automatic int eviction_jobs();
    int count;
    count = 0;
    for (int j = 0; j < Cfg.Jobs; j++) if (j_used[j] && !j_store[j]) count++;
    return count;
  endfunction

  function automatic bit jobs_busy();
    for (int j = 0; j < Cfg.Jobs; j++) if (j_used[j]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit tracker_recent(logic [LineAddrWidth-1:0] line, longint since);
    for (int i = 0; i < TrackerSlots; i++) if (t_valid[i] && t_line[i] == line) return 1'b1;
    foreach (tracker_gone[i]) begin
      if (tracker_gone[i].line == line && tracker_gone[i].removed >= since) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int tracker_free();
    int count;
    count = 0;
    for (int i = 0; i < TrackerSlots; i++) if (!t_valid[i]) count++;
    return count;
  endfunction

  task automatic tracker_add(logic [LineAddrWidth-1:0] line, longint lifetime);
    for (int i = 0; i < TrackerSlots; i++) begin
      if (!t_valid[i]) begin
        t_valid[i]  = 1'b1;
        t_line[i]   = line;
        t_expire[i] = cycle + lifetime;
        return;
      end
    end
    fail("tracker stand-in full");
  endtask

  // plain srrip on the reference state, over the ways without sharers when they are preferred
  function automatic int srrip_victim(logic [SetWidth-1:0] set, output int age,
                                      input bit unshared_first = 1'b0);
    int best;
    bit unshared_any;
    age  = 0;
    best = -1;
    unshared_any = 1'b0;
    for (int w = 0; w < Cfg.Ways; w++) begin
      if (!model[set][w].valid && !model[set][w].busy) return w;
    end
    for (int w = 0; w < Cfg.Ways; w++) begin
      unshared_any |= model[set][w].valid && !model[set][w].busy && model[set][w].sharers == '0 &&
          !model[set][w].inv_pending;
    end
    for (int w = 0; w < Cfg.Ways; w++) begin
      if (model[set][w].valid && !model[set][w].busy && !(unshared_first && unshared_any &&
          (model[set][w].sharers != '0 || model[set][w].inv_pending))) begin
        if (best < 0 || model[set][w].rrpv > model[set][best].rrpv) best = w;
      end
    end
    if (best >= 0) age = 3 - model[set][best].rrpv;
    return best;
  endfunction

  function automatic bit line_replayed_since(op_t op, longint accepted);
    if (line_queued(op)) return 1'b1;
    foreach (gone[i]) begin
      if (gone[i].removed >= accepted && gone[i].line == op.line && older(gone[i].seq, op.seq) &&
          orders(gone[i].replay_wait, gone[i].sm, op.req.sm)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit replays_waiting_for(replay_wait_e reason);
    foreach (replays[i]) begin
      if (replays[i].op.replay_wait == reason) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_queued(op_t op);
    foreach (replays[i]) begin
      if (replays[i].op.line == op.line && older(replays[i].op.seq, op.seq) &&
          orders(replays[i].op.replay_wait, replays[i].op.req.sm, op.req.sm)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // an older entry of the line that waits for another sm, which the rule lets the op pass
  function automatic bit line_queued_foreign(op_t op);
    foreach (replays[i]) begin
      if (replays[i].op.line == op.line && older(replays[i].op.seq, op.seq) &&
          !orders(replays[i].op.replay_wait, replays[i].op.req.sm, op.req.sm)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic rsp_kind_e response_kind(req_kind_e kind);
    case (kind)
      ReqRead:   return RspReadData;
      ReqWrite:  return RspWriteAck;
      ReqAtomic: return RspAtomic;
      default:   return RspVictimAck;
    endcase
  endfunction

  // requests refused by the slice, from the request rules
  function automatic bit bad_request(req_t req);
    bit misaligned;
    if (req.scope == ScopeRsvd) return 1'b1;
    if (req.kind != ReqAtomic) return 1'b0;
    if (req.scope == ScopeSystem && req.amo_op == AmoFadd) return 1'b1;
    misaligned = req.amo_size == AmoSize64 ? req.addr[2:0] != 0 : req.addr[1:0] != 0;
    return misaligned || int'(req.amo_op) > 10 ||
        (req.amo_op == AmoFadd && req.amo_size == AmoSize64);
  endfunction

  // the fill-done pass of a line ends the fill that a waiting op met on its last pass
  function automatic bit met_ended_fill(op_t op, logic [LineAddrWidth-1:0] line);
    return op.op_type == OpRequest && op.fill_live && op.line == line;
  endfunction

  // every store or atomic that met the failed fill is answered with an error, except a
  // system-scope atomic, which memory performs
  function automatic op_t end_fill(op_t op, bit error);
    if (error && (op.req.kind == ReqWrite ||
                  (op.req.kind == ReqAtomic && op.req.scope != ScopeSystem))) begin
      op.fill_failed = 1'b1;
    end
    op.fill_live = 1'b0;
    return op;
  endfunction

  function automatic bit is_write(req_kind_e kind);
    return kind == ReqWrite || kind == ReqAtomic;
  endfunction

  function automatic op_t make_request();
    op_t op;
    int  set_pick;
    int  line_pick;
    int  roll;
    op = '0;
    set_pick = strict ? 0 : $urandom_range(TestSets - 1);
    line_pick = $urandom_range(LinesPerSet - 1);
    if (!strict && $urandom_range(2) == 0) begin
      set_pick  = last_set_pick;
      line_pick = last_line_pick;
    end
    last_set_pick = set_pick;
    last_line_pick = line_pick;
    op.src = SrcNew;
    op.op_type = OpRequest;
    op.line = lines[set_pick][line_pick];
    op.set = MaxSetIdWidth'(test_sets[set_pick]);
    op.req.sm = SmIdWidth'($urandom_range(Cfg.NumSm - 1));
    op.req.tag = ReqTagWidth'($urandom);
    op.req.addr = {op.line, SectorIdxWidth'($urandom_range(Sectors - 1)), ByteIdxWidth'(0)};
    op.req.scope = ScopeGpu;
    op.req.data = {8{$urandom}};
    op.req.amo_op = amo_op_e'($urandom_range(10));
    op.req.amo_size = amo_size_e'($urandom_range(1));
    op.req.epoch = epoch_now;
    roll = $urandom_range(99);
    if (strict || roll < 48) begin
      op.req.kind = ReqRead;
      if ($urandom_range(9) == 0) op.req.scope = ScopeCta;
      if (!strict && $urandom_range(9) == 0) op.req.scope = ScopeSystem;
    end else if (roll < 76) begin
      op.req.kind  = ReqWrite;
      op.req.scope = $urandom_range(1) ? ScopeGpu : ScopeCta;
      case ($urandom_range(
          3
      ))
        0: op.req.mask = '1;
        1: op.req.mask = '0;
        default: op.req.mask = SectorBytes'({$urandom});
      endcase
    end else if (roll < 86) begin
      op.req.kind  = ReqVictimFill;
      op.req.scope = scope_e'($urandom_range(2));
      case ($urandom_range(
          7
      ))
        0: op.req.epoch = epoch_now - 1;
        1: op.req.epoch = epoch_now - 2;
        2: op.req.epoch = epoch_now + 1;
        default: ;
      endcase
    end else if (roll < 93) begin
      op.req.kind = ReqAtomic;
      op.req.scope = $urandom_range(9) == 0 ? ScopeSystem : ScopeGpu;
      op.req.addr[ByteIdxWidth-1:0] = op.req.amo_size == AmoSize64 ?
          ByteIdxWidth'($urandom_range(3) * 8) : ByteIdxWidth'($urandom_range(7) * 4);
      if ($urandom_range(9) == 0) op.req.addr[ByteIdxWidth-1:0] = ByteIdxWidth'($urandom);
      if ($urandom_range(14) == 0) op.req.amo_op = amo_op_e'(4'd11 + 4'($urandom_range(4)));
    end else if (roll < 96) begin
      op.req.kind  = ReqWrite;
      op.req.scope = ScopeSystem;
      case ($urandom_range(
          2
      ))
        0: op.req.mask = '1;
        1: op.req.mask = '0;
        default: op.req.mask = SectorBytes'({$urandom});
      endcase
    end else begin
      op.req.kind  = $urandom_range(1) ? ReqRead : ReqWrite;
      op.req.scope = ScopeRsvd;
    end
    return op;
  endfunction

  // directed requests
  function automatic op_t directed_op(req_kind_e kind, int sm, logic [LineAddrWidth-1:0] line,
                                      int sector, logic [SetWidth-1:0] set);
    op_t op;
    op = '0;
    op.src = SrcNew;
    op.op_type = OpRequest;
    op.line = line;
    op.set = MaxSetIdWidth'(set);
    op.req.kind = kind;
    op.req.scope = ScopeGpu;
    op.req.sm = SmIdWidth'(sm);
    op.req.tag = next_tag;
    op.req.addr = {line, SectorIdxWidth'(sector), ByteIdxWidth'(0)};
    op.req.mask = '1;
    op.req.data = {8{$urandom}};
    op.req.epoch = epoch_now;
    next_tag = next_tag + 1'b1;
    return op;
  endfunction

  // fill-done pass: read targets up to the first store or atomic, every target on an error
  task automatic start_fill(int index);
    op_t op;
    int slot;
    bit stop;
    fill_target_t descriptor;
    op = '0;
    op.src = SrcMshr;
    op.op_type = OpFillDone;
    op.line = m_line[index];
    op.set = MaxSetIdWidth'(m_set[index]);
    op.mshr = MaxMshrIdWidth'(index);
    op.fill_sectors = m_fill[index];
    // a fetch for system-scope stores has no targets and fails more often, so that the stores
    // waiting for it are answered in both builds
    op.error = !directed && $urandom_range(m_targets[index].size() == 0 ? 3 : 19) == 0;
    slot = 0;
    stop = 1'b0;
    m_remaining[index].delete();
    for (int t = 0; t < m_targets[index].size(); t++) begin
      if (!op.error && is_write(m_targets[index][t].req.kind)) stop = 1'b1;
      if (stop) begin
        m_remaining[index].push_back(m_targets[index][t]);
      end else begin
        descriptor = '0;
        descriptor.valid = 1'b1;
        descriptor.kind = m_targets[index][t].req.kind;
        descriptor.sm = m_targets[index][t].req.sm;
        descriptor.tag = m_targets[index][t].req.tag;
        descriptor.sector = m_targets[index][t].req.addr[LineOffsetWidth-1:ByteIdxWidth];
        descriptor.system = m_targets[index][t].req.scope == ScopeSystem;
        descriptor.tracked = $urandom_range(1);
        descriptor.hint = $urandom_range(1);
        op.req.data[slot*FillTargetWidth+:FillTargetWidth] = descriptor;
        op.read_sms[m_targets[index][t].req.sm] = 1'b1;
        slot++;
      end
    end
    op.last = m_remaining[index].size() == 0;
    m_closed[index] = 1'b1;
    inject_queue.push_back(op);
  endtask

  task automatic inject_targets(int index);
    op_t op;
    for (int t = 0; t < m_remaining[index].size(); t++) begin
      op = m_remaining[index][t];
      op.src = SrcMshr;
      op.op_type = OpTarget;
      op.mshr = MaxMshrIdWidth'(index);
      op.last = t == m_remaining[index].size() - 1;
      inject_queue.push_back(op);
    end
  endtask

  // job stand-in: created and merged at T3, finished by time or by the directed checks
  task automatic job_create(int index, logic [LineAddrWidth-1:0] line, logic [SetWidth-1:0] set,
                            bit store, int holders, string name);
    expect_true(index >= 0 && index < Cfg.Jobs && !j_used[index], {name, ": job index not free"});
    expect_true(live_job(line) < 0, {name, ": second live job for a line"});
    if (index < 0 || index >= Cfg.Jobs) return;
    j_used[index] = 1'b1;
    j_live[index] = 1'b1;
    j_store[index] = store;
    j_line[index] = line;
    j_set[index] = set;
    j_done_at[index] = cycle + $urandom_range(2, 60);
    j_holders[index] = holders;
  endtask

  task automatic job_finish(int index, bit send_done);
    op_t op;
    j_live[index] = 1'b0;
    j_free_at[index] = cycle + JobQuarantine;
    for (int i = 0; i < Cfg.Mshrs; i++) begin
      if (m_valid[i] && m_wait_victim[i] && m_wait_victim_job[i] == index) m_wait_victim[i] = 1'b0;
      if (m_valid[i] && m_wait_own[i] && m_wait_own_job[i] == index) m_wait_own[i] = 1'b0;
    end
    if (j_store[index] && send_done) begin
      op = '0;
      op.src = op_src_e'($urandom_range(2));
      op.op_type = OpJobDone;
      op.line = j_line[index];
      op.set = MaxSetIdWidth'(j_set[index]);
      op.seq = SeqWidth'($urandom);
      op.req.data = {8{$urandom}};
      jobdone_queue.push_back(op);
    end
  endtask

  task automatic push_jobdone(logic [LineAddrWidth-1:0] line, logic [SetWidth-1:0] set);
    op_t op;
    op = '0;
    op.src = SrcMshr;
    op.op_type = OpJobDone;
    op.line = line;
    op.set = MaxSetIdWidth'(set);
    jobdone_queue.push_back(op);
  endtask

  // held store credits come back once the job index is free again
  task automatic jobs_advance();
    for (int j = 0; j < Cfg.Jobs; j++) begin
      if (j_live[j] && jobs_auto && j_done_at[j] <= cycle) job_finish(j, 1'b1);
      if (j_used[j] && !j_live[j] && j_free_at[j] <= cycle) begin
        j_used[j] = 1'b0;
        credits_released += j_holders[j];
        j_holders[j] = 0;
      end
    end
  endtask

  function automatic int descriptor_count(logic [SectorBits-1:0] data);
    fill_target_t descriptor;
    int count;
    count = 0;
    for (int slot = 0; slot < Descriptors; slot++) begin
      descriptor = data[slot*FillTargetWidth+:FillTargetWidth];
      if (descriptor.valid) count++;
    end
    return count;
  endfunction

  task automatic expect_job(string name, bit create, int index, logic [LineAddrWidth-1:0] line,
                            bit store, bit counted, logic [Cfg.NumSm-1:0] sms, bit hold,
                            bit hold_read);
    expect_true(
        s.job_valid && s.job_cmd.create == create && int'(s.job_cmd.index) == index &&
                    s.job_cmd.line == line && s.job_cmd.set == MaxSetIdWidth'(set_hash(
        Cfg, line
        )) && s.job_cmd.store == store && s.job_cmd.counted == counted &&
            s.job_cmd.sms == MaxSm'(sms) && s.job_cmd.hold == hold &&
            s.job_cmd.hold_read == hold_read &&
            (!hold || s.job_cmd.held == MaxHeldIdWidth'(s.held_index)),
        $sformatf(
        "%s: job command %p, expected create %0d index %0d store %0d counted %0d sms %0h hold %0d/%0d",
        name,
        s.job_cmd,
        create,
        index,
        store,
        counted,
        sms,
        hold,
        hold_read
        ));
    // a counted command names only sms admitted in its cycle, and no sm whose turn waiters have
    if (counted) begin
      expect_true((sms & ~admit_now) == '0, $sformatf(
                  "%s: counted job names sms %0h, admitted %0h", name, sms, admit_now));
      expect_true((sms & turn_block) == '0, $sformatf(
                  "%s: counted job names sms %0h, waiters have the turn of %0h", name, sms, turn_block));
    end
  endtask

  task automatic age_set(logic [SetWidth-1:0] set, int chosen);
    int age;
    age = model[set][chosen].valid ? 3 - model[set][chosen].rrpv : 0;
    for (int w = 0; w < Cfg.Ways; w++) begin
      model[set][w].rrpv = (model[set][w].rrpv + age > 3) ? 2'd3 : 2'(model[set][w].rrpv + age);
    end
  endtask

  // a read, store or atomic performed on a valid sector, from the ingress or as a target
  task automatic check_access(op_t op, int way, string name);
    logic [SetWidth-1:0] set;
    logic [SectorIdxWidth-1:0] sector;
    logic [Cfg.NumSm-1:0] requester;
    logic [Cfg.NumSm-1:0] others;
    bit request;
    bit read;
    bit atomic;
    bit write;
    bit system;
    bit through_store;
    bit open;
    bit held;
    bit held_write;
    bit credit;
    bit tracked;
    bit hint;
    int job;
    line_mode_e mode;
    data_cmd_e kind;
    set = op.set[SetWidth-1:0];
    sector = op.req.addr[LineOffsetWidth-1:ByteIdxWidth];
    requester = sm_bit(op.req.sm);
    request = op.op_type == OpRequest;
    read = op.req.kind == ReqRead;
    atomic = op.req.kind == ReqAtomic;
    write = is_write(op.req.kind);
    system = op.req.scope == ScopeSystem;
    through_store = request && op.req.kind == ReqWrite && system;
    job = live_job(op.line);
    // a line has invalidations outstanding exactly while a job of it is live
    open = model[set][way].sharers == '0 && job < 0;
    mode = request && open ? mode_of(op.line) : model[set][way].mode;
    if (read) kind = DataRead;
    else if (atomic) kind = DataAtomic;
    else if (through_store) kind = DataRmw;
    else if (op.req.mask == '0) kind = DataRespond;
    else if (&op.req.mask) kind = DataWrite;
    else kind = DataRmw;

    expect_true(s.cmd_valid && s.cmd.cmd == kind && s.cmd.frame == frame(set, way
                ) && s.cmd.sector == sector && s.cmd.sm == op.req.sm &&
                    s.cmd.rsp.tag == op.req.tag && s.cmd.rsp.kind == response_kind(
                op.req.kind) && s.cmd.rsp.status == StatusOk, $sformatf(
                "%s: access command %p", name, s.cmd));
    expect_true(read || (s.cmd.mask == op.req.mask && s.cmd.data == op.req.data), {
                name, ": store data"});
    expect_true(
        !atomic || (s.cmd.offset == op.req.addr[ByteIdxWidth-1:0] &&
                                s.cmd.amo_op == op.req.amo_op &&
                                s.cmd.amo_size == op.req.amo_size),
        {name, ": atomic fields"});
    expect_true(!s.alloc_valid && !s.append_valid && !s.replay_valid, {name, ": access only"});

    others = model[set][way].sharers & ~requester;
    held_write = write && (job >= 0 || others != '0);
    if (request && write) turn_reaches(others);
    // a request takes its credit here exactly when it is held on a job, and a store or atomic
    // target never meets another sharer or a live job
    credit = request && held_write;
    expect_true(s.credit_take == credit, {name, ": credit taken"});
    expect_true(request || !held_write, {name, ": store or atomic target held on a job"});
    if (read) begin
      tracked = 1'b0;
      hint = 1'b0;
      if (job >= 0) begin
        expect_job(name, 1'b0, job, op.line, 1'b0, 1'b0, '0, 1'b1, 1'b1);
        held = 1'b1;
        held_reads_seen++;
      end else begin
        expect_true(!s.job_valid, {name, ": job command on a read"});
        held = 1'b0;
        tracked = !system && mode == ModeInclusive;
        hint = !system && mode == ModeExclusive && model[set][way].sharers == '0;
      end
      expect_true(
          s.cmd.rsp.tracked == tracked && s.cmd.rsp.hint == hint &&
                      (!hint || s.cmd.rsp.epoch == s.epoch),
          $sformatf(
          "%s: tracked %0d hint %0d, expected %0d %0d",
          name,
          s.cmd.rsp.tracked,
          s.cmd.rsp.hint,
          tracked,
          hint
          ));
      expect_true(!s.mark_valid, {name, ": read marked the filter"});
    end else begin
      expect_true(!s.cmd.rsp.tracked && !s.cmd.rsp.hint, {name, ": store response flags"});
      if (job >= 0) begin
        expect_job(name, 1'b0, job, op.line, 1'b1, 1'b1, others, 1'b1, 1'b0);
        held = 1'b1;
        j_holders[job] += int'(credit);
        merges_seen++;
      end else if (others != '0) begin
        expect_true(s.job_ok, {name, ": store job without an offer"});
        expect_job(name, 1'b1, int'(s.job_index), op.line, 1'b1, 1'b1, others, 1'b1, 1'b0);
        held = 1'b1;
        job_create(int'(s.job_index), op.line, set, 1'b1, int'(credit), name);
        store_jobs_seen++;
      end else begin
        expect_true(!s.job_valid, {name, ": job command on an unshared store"});
        held = 1'b0;
      end
      expect_true(s.mark_valid && s.mark_line == op.line, {name, ": filter mark"});
      if (held) held_writes_seen++;
      if (!request) target_writes++;
      if (atomic) atomics_seen++;
    end
    expect_true(s.cmd.hold == held && (!held || s.cmd.held == MaxHeldIdWidth'(s.held_index)), {
                name, ": hold"});

    // a system-scope store copies its merged sector out for the write-through, which writes every
    // byte when the sector was dirty and the masked bytes otherwise
    expect_true(s.cmd.through == through_store && s.through_valid == through_store, {
                name, ": write-through flags"});
    if (through_store) begin
      expect_true(
          s.wb_ok && s.tracker_ok && s.through.line == op.line && s.through.sector == sector &&
              s.through.strobe == (model[set][way].sector_dirty[sector] ? '1 : op.req.mask) &&
              s.through.wb == MaxWbIdWidth'(s.wb_index) && s.cmd.wb == MaxWbIdWidth'(s.wb_index) &&
              s.through.tracker == MaxTrackerIdWidth'(s.tracker_index) &&
              s.through.sm == op.req.sm && s.through.tag == op.req.tag &&
              s.through.hold == held &&
              (!held || s.through.held == MaxHeldIdWidth'(s.held_index)),
          $sformatf("%s: write-through %p", name, s.through));
      tracker_add(op.line, longint'($urandom_range(5, 60)));
      throughs_seen++;
    end

    if (tracked) tracked_seen++;
    if (hint) hinted_seen++;
    model[set][way].rrpv = 0;
    if (request && open) model[set][way].mode = mode_of(op.line);
    if (read) begin
      if (tracked) model[set][way].sharers |= requester;
      if (hint && request && !model[set][way].sector_dirty[sector]) begin
        model[set][way].sector_valid[sector] = 1'b0;
        sectors_dropped++;
      end
    end else begin
      if (atomic || op.req.mask != '0) model[set][way].sector_dirty[sector] = 1'b1;
      if (through_store) model[set][way].sector_dirty[sector] = 1'b0;
      model[set][way].sharers &= requester;
      if (held) model[set][way].inv_pending = 1'b1;
    end
  endtask

  // victim fill, kept or dropped
  task automatic check_victim_fill(flight_t flight, string name);
    op_t op;
    logic [SetWidth-1:0] set;
    logic [SectorIdxWidth-1:0] sector;
    int way;
    bit must_drop;
    bit may_drop;
    bit kept;
    bit any_empty;
    bit any_frame;
    op = flight.op;
    set = op.set[SetWidth-1:0];
    sector = op.req.addr[LineOffsetWidth-1:ByteIdxWidth];
    way = find_way(set, op.line);
    expect_true(s.check_line == op.line && s.check_epoch == op.req.epoch, {name, ": filter check"});
    expect_true(s.check_drop == (filter[filter_slot(op.line)] || epoch_stale(op.req.epoch, s.epoch
                )), {name, ": filter result"});

    any_empty = 1'b0;
    any_frame = 1'b0;
    for (int w = 0; w < Cfg.Ways; w++) begin
      if (!model[set][w].valid && !model[set][w].busy) any_empty = 1'b1;
      if (model[set][w].valid && !model[set][w].busy && model[set][w].sharers == '0 &&
          !model[set][w].inv_pending && model[set][w].sector_dirty == '0 &&
          live_job(
              model[set][w].line
          ) < 0) begin
        any_frame = 1'b1;
      end
    end
    must_drop = s.check_drop || find_mshr(op.line) >= 0 || live_job(op.line) >= 0 ||
        tracker_recent(op.line, cycle) || line_queued(op);
    if (way >= 0) begin
      must_drop |= model[set][way].sector_valid[sector] || model[set][way].busy;
    end else begin
      must_drop |= !any_empty && !any_frame;
    end
    may_drop = must_drop || tracker_recent(op.line, flight.accepted) || line_replayed_since(
        op, flight.accepted) || (way < 0 && !any_empty && last_left_known && last_left_set == set);

    kept = s.cmd_valid && s.cmd.cmd == DataWrite;
    expect_true(s.cmd_valid && (kept || s.cmd.cmd == DataRespond), {name, ": fill command"});
    expect_true(
        s.cmd.rsp.kind == RspVictimAck && s.cmd.rsp.status == StatusOk &&
                    s.cmd.rsp.tag == op.req.tag && s.cmd.sm == op.req.sm &&
                    !s.cmd.rsp.tracked && !s.cmd.rsp.hint && !s.cmd.hold,
        {name, ": fill response"});
    expect_true(
        !s.job_valid && !s.mark_valid && !s.update_valid && !s.alloc_valid &&
                    !s.append_valid && !s.replay_valid && !s.credit_take,
        {name, ": fill side effects"});
    expect_true(s.events.victim_kept == kept && s.events.victim_dropped == !kept, {
                name, ": fill events"});
    if (!kept) begin
      expect_true(may_drop, {name, ": victim fill dropped without a cause"});
      fills_dropped++;
      return;
    end

    expect_true(!must_drop, {name, ": victim fill kept against a drop condition"});
    expect_true(s.cmd.mask == '1 && s.cmd.data == op.req.data && s.cmd.sector == sector, {
                name, ": fill write"});
    fills_kept++;
    if (way >= 0) begin
      expect_true(s.cmd.frame == frame(set, way), {name, ": fill frame"});
      if (model[set][way].sharers == '0) begin
        model[set][way].mode = mode_of(op.line);
      end
      model[set][way].sector_valid[sector] = 1'b1;
      model[set][way].sector_dirty[sector] = 1'b0;
    end else begin
      int chosen;
      chosen = int'(s.cmd.frame[WayWidth-1:0]);
      expect_true(s.cmd.frame[MaxFrameWidth-1:WayWidth] == (MaxFrameWidth - WayWidth)'(set), {
                  name, ": fill set"});
      if (any_empty) begin
        expect_true(!model[set][chosen].valid && !model[set][chosen].busy, {
                    name, ": fill took a valid way while one was empty"});
      end else begin
        expect_true(
            model[set][chosen].valid && !model[set][chosen].busy &&
                        model[set][chosen].sharers == '0 && !model[set][chosen].inv_pending &&
                        model[set][chosen].sector_dirty == '0 &&
                        live_job(
            model[set][chosen].line) < 0, {name, ": fill displaced a line it may not"});
      end
      age_set(set, chosen);
      model[set][chosen] = '{
          valid: 1'b1,
          busy: 1'b0,
          line: op.line,
          sector_valid: Sectors'(1) << sector,
          sector_dirty: '0,
          sharers: '0,
          inv_pending: 1'b0,
          mode: mode_of(op.line),
          rrpv: 2'd2,
          busy_cleared: cycle,
          busy_marked: 0
      };
    end
  endtask

  // checks one ingress request that left T3
  task automatic check_request(flight_t flight);
    op_t op;
    logic [SetWidth-1:0] set;
    logic [SectorIdxWidth-1:0] sector;
    int way;
    int index;
    int victim;
    int age;
    int job;
    bit bad;
    bit write;
    bit order_allowed;
    bit frame_allowed;
    bit system;
    bit system_store;
    bit system_atomic;
    bit fetch;
    bit exposable;
    bit exposed_miss;
    bit exposed_pending;
    bit failed_write;
    logic [Cfg.NumSm-1:0] others;
    string name;
    op = flight.op;
    set = op.set[SetWidth-1:0];
    sector = op.req.addr[LineOffsetWidth-1:ByteIdxWidth];
    write = is_write(op.req.kind);
    system = op.req.scope == ScopeSystem;
    system_store = system && op.req.kind == ReqWrite;
    system_atomic = system && op.req.kind == ReqAtomic;
    fetch = s.replay_valid && s.alloc_valid;
    bad = bad_request(op.req);
    way = find_way(set, op.line);
    index = find_mshr(op.line);
    job = live_job(op.line);
    others = way >= 0 ? model[set][way].sharers & ~sm_bit(op.req.sm) : '0;
    // a store or atomic that another sm may share when it is performed is never queued on a miss
    exposable = write && !system;
    exposed_miss = exposable && index < 0 && way >= 0 && !model[set][way].sector_valid[sector] &&
        others != '0;
    exposed_pending = exposable && index >= 0 && !m_closed[index] &&
        (others != '0 || read_of_other(index, op.req.sm));
    failed_write = write && !system_atomic && op.fill_failed;
    // only a WaitSm replay from the hold queue is admitted for an sm whose turn waiters have
    turn_waiter = op.src == SrcReplay && op.replay_wait == WaitSm;
    turn_block = turn_waiter ? '0 : turn_known;
    turn_block_maybe = turn_waiter ? '0 : turn_maybe;
    $sformat(name, "seq %0h line %0h %s", op.seq, op.line, op.req.kind.name());
    expect_true(s.retire, {name, ": no retire"});
    expect_true(s.replay_valid && !fetch || s.refused == '0, {name, ": sms refused"});
    if (!(s.replay_valid && s.replay_op.replay_wait == WaitOrder) && line_queued_foreign(op) &&
        !line_queued(op)) begin
      foreign_passes++;
    end
    expect_true(s.share_mode == mode_of(op.line), {name, ": region mode of another op"});

    if (!bad && op.req.kind == ReqVictimFill) begin
      check_victim_fill(flight, name);
      answered++;
      return;
    end

    if (bad) begin
      expect_true(s.cmd_valid && s.cmd.cmd == DataRespond, {name, ": expected a respond command"});
      expect_true(s.cmd.rsp.status == StatusBadRequest && !s.cmd.hold, {name, ": status"});
      expect_true(s.cmd.rsp.kind == response_kind(op.req.kind
                  ) && s.cmd.rsp.tag == op.req.tag && s.cmd.sm == op.req.sm, {
                  name, ": respond fields"});
      expect_true(
          !s.alloc_valid && !s.append_valid && !s.replay_valid && !s.job_valid && !s.credit_take &&
                      !s.mark_valid && !s.update_valid && !s.events.victim_dropped,
          {name, ": respond only"});
      answered++;
      return;
    end

    // replays the model allows because a flag was sampled earlier in the pipe
    order_allowed = line_replayed_since(op, flight.accepted);
    frame_allowed = 1'b0;
    if (way < 0 && index < 0) begin
      bit busy_any_time;
      busy_any_time = 1'b1;
      for (int w = 0; w < Cfg.Ways; w++) begin
        if (!model[set][w].busy && model[set][w].busy_cleared < flight.accepted)
          busy_any_time = 1'b0;
        // the victim prepared in T2 may have been taken by an allocation just ahead
        if (model[set][w].busy && model[set][w].busy_marked >= flight.accepted)
          frame_allowed = 1'b1;
      end
      frame_allowed |= busy_any_time;
    end

    if (s.replay_valid) begin
      bit needed;
      bit order_cause;
      bit mshr_cause;
      bit pool_cause;
      bit hold_cause;
      bit evict_cause;
      bit merge_refusal;
      logic [Cfg.NumSm-1:0] merge_served_and;
      logic [Cfg.NumSm-1:0] merge_served_or;
      bit remove_blocked;
      bit store_held;
      bit credit_cause;
      logic [Cfg.NumSm-1:0] refusal;
      replay_wait_e reason;
      reason = s.replay_op.replay_wait;
      // a store or atomic held on a job, and a line removed by a system-scope atomic, need the
      // admission of every sm that the job adds
      store_held = write && !system_atomic && index < 0 && way >= 0 &&
          model[set][way].sector_valid[sector] && (job >= 0 || others != '0) &&
          !(system_store && !(s.wb_ok && s.tracker_ok));
      refusal = '0;
      order_cause = line_queued(op) || order_allowed;
      mshr_cause = frame_allowed;
      pool_cause = 1'b0;
      hold_cause = 1'b0;
      evict_cause = 1'b0;
      merge_refusal = 1'b0;
      merge_served_and = '1;
      merge_served_or = '0;
      if (index >= 0) begin
        mshr_cause |= m_closed[index] || m_count[index] >= Cfg.Targets ||
            (write && !s.pool_ok) || op.req.scope == ScopeSystem;
        // a store that the mshr would take waits for the pool alone
        pool_cause = write && !s.pool_ok && !m_closed[index] && m_count[index] < Cfg.Targets &&
            op.req.scope != ScopeSystem;
      end else if (system_atomic) begin
        remove_blocked = (op.src == SrcNew && s.replay_waiting) || !s.alloc_ok || !s.system_ok;
        if (way >= 0) begin
          remove_blocked |= model[set][way].busy ||
              (|model[set][way].sector_dirty && !(s.wb_ok && s.tracker_ok)) ||
              (model[set][way].sharers != '0 && job < 0 &&
               (!s.evict_job_ok || (op.src == SrcNew && s.evict_waiting)));
          if (!remove_blocked) begin
            refusal = refusal_of(model[set][way].sharers);
            if (reason != WaitOrder) turn_reaches(model[set][way].sharers);
          end
        end
        mshr_cause |= remove_blocked;
      end else if (way >= 0 && model[set][way].sector_valid[sector]) begin
        hold_cause = op.req.kind == ReqRead && job >= 0 && !s.read_hold_ok;
        mshr_cause |= system_store && !(s.wb_ok && s.tracker_ok);
        if (store_held) begin
          refusal = refusal_of(others);
          if (reason != WaitOrder) turn_reaches(others);
        end
      end else begin
        mshr_cause |= (op.src == SrcNew && s.replay_waiting) || !s.alloc_ok ||
            (write && !s.pool_ok);
        pool_cause = write && !s.pool_ok;
        if (way >= 0) begin
          mshr_cause |= model[set][way].busy;
        end else begin
          victim = srrip_victim(set, age, op.src == SrcReplay && op.replay_wait == WaitVictim);
          mshr_cause |= victim < 0;
          // outside strict mode any valid way that is not busy may be the victim
          for (int w = 0; w < Cfg.Ways && victim >= 0; w++) begin
            bit candidate;
            bit evicts;
            bit merges;
            if (strict || directed || !model[set][victim].valid) begin
              candidate = w == victim;
            end else begin
              candidate = model[set][w].valid && !model[set][w].busy;
            end
            evicts = model[set][w].valid && model[set][w].sharers != '0 &&
                live_job(model[set][w].line) < 0;
            merges = model[set][w].valid && live_job(model[set][w].line) >= 0;
            if (candidate) begin
              mshr_cause |= !(s.wb_ok && s.tracker_ok) && model[set][w].valid &&
                  |model[set][w].sector_dirty;
              // a new request leaves eviction jobs to the replays that wait for one
              evict_cause |= evicts && (!s.evict_job_ok || (op.src == SrcNew && s.evict_waiting));
              // the live job of a victim is a store job, so its merge is counted
              if (merges && refused_as(model[set][w].sharers)) begin
                merge_refusal = 1'b1;
                merge_served_and &= model[set][w].sharers & admit_now;
                merge_served_or |= model[set][w].sharers & admit_now;
              end
            end
          end
        end
      end
      credit_cause = store_held && refusal == '0 && !s.credit_ok;
      unique case (reason)
        WaitOrder:    needed = order_cause;
        WaitReadHold: needed = hold_cause;
        WaitEvictJob: needed = evict_cause;
        WaitVictim:   needed = evict_cause && !(op.src == SrcReplay && op.replay_wait == WaitVictim);
        WaitPool:     needed = pool_cause;
        WaitSm:       needed = (refusal != '0 && s.refused == refusal) || merge_refusal;
        WaitCredit:   needed = credit_cause;
        WaitFill:     needed = exposed_pending || (fetch && exposed_miss);
        default:      needed = mshr_cause && !pool_cause;
      endcase
      expect_true(needed || fetch, $sformatf(
                  "%s: replay for %s without that cause", name, reason.name()));
      expect_true(reason == WaitSm || s.refused == '0, $sformatf(
                  "%s: sms %0h refused on a replay for %s", name, s.refused, reason.name()));
      expect_true(!line_queued(op) || reason == WaitOrder, {
                  name, ": replay behind an older one of its line not marked as order"});
      expect_true(!exposed_pending || reason inside {WaitOrder, WaitFill}, {
                  name, ": store or atomic that met a shared pending miss did not wait for it"});
      replay_reasons[reason]++;
      if (reason == WaitSm) begin
        if (system_atomic) refused_removes++;
        else if (write && way >= 0) refused_stores++;
        else refused_merges++;
        if ((s.refused & counted_last & s.sm_admit) != '0) refused_second++;
        // a waiter refused as a victim merge ends the turns that every possible victim shares
        if (merge_refusal && refusal == '0 && turn_waiter) begin
          served_sure  |= merge_served_and;
          served_maybe |= merge_served_or;
          if ((merge_served_or & turn_maybe) != '0) turn_serves++;
        end
      end
      if (reason == WaitFill && !fetch) pending_waits++;
      expect_true(
          s.replay_op.seq == op.seq && s.replay_op.line == op.line && s.replay_op.src == SrcReplay,
          {name, ": replay op"});
      // an op that met the open fill of its line is counted as a miss when performed
      expect_true(s.replay_op.fill_live == (fetch || (index >= 0 && !m_closed[index] &&
                                                      (system || reason == WaitFill))),
                  {name, ": replay op live fill"});
      expect_true(s.replay_op.fill_waited == (op.fill_waited || fetch ||
                                               (index >= 0 && !m_closed[index])),
                  {name, ": replay op fill wait"});
      expect_true(s.replay_op.fill_failed == op.fill_failed, {name, ": replay op fill failure"});
      expect_true(!failed_write || reason == WaitOrder, {
                  name, ": store of a failed fill replayed for a resource"});
      replays.push_back('{op: s.replay_op, ready: cycle + $urandom_range(3, 12)});
      replays_seen++;
      if (!fetch) begin
        expect_true(needed, {name, ": replay without a cause"});
        expect_true(
            !s.cmd_valid && !s.alloc_valid && !s.append_valid && !s.credit_take &&
                        !s.events.hit && !s.events.miss && !s.job_valid &&
                        !s.mark_valid && !s.update_valid && !s.through_valid,
            {name, ": replay only"});
        return;
      end

      // a system-scope store that misses fetches its line and is replayed until it hits, and so
      // does a store or atomic that misses a line that another sm shares
      expect_true((system_store || exposed_miss) && index < 0 &&
                  !(way >= 0 && model[set][way].sector_valid[sector]),
                  {name, ": allocation together with a replay"});
      expect_true(reason == (system_store ? WaitMshr : WaitFill), {name, ": wait of a fetch"});
      fetches_seen++;
      if (exposed_miss) exposed_fetches++;
    end

    expect_true(!line_queued(op), {name, ": passed an older replay of its line"});

    // answered with a bus error, performed nowhere
    if (failed_write) begin
      expect_true(s.cmd_valid && s.cmd.cmd == DataRespond && !s.cmd.hold, {
                  name, ": expected a respond command for a failed fill"});
      expect_true(
          s.cmd.rsp.status == StatusBusError && s.cmd.rsp.kind == response_kind(op.req.kind) &&
                      s.cmd.rsp.tag == op.req.tag && s.cmd.sm == op.req.sm,
          {name, ": response to a failed fill"});
      expect_true(
          !s.alloc_valid && !s.append_valid && !s.job_valid && !s.mark_valid && !s.update_valid &&
              !s.through_valid && !s.credit_take && s.events.miss && !s.events.hit,
          {name, ": a store of a failed fill performed"});
      if (!system_store) failed_nonsystem++;
      fill_failed_answered++;
      answered++;
      return;
    end
    expect_true(fetch ? !s.update_valid : s.update_valid && s.update_sm == op.req.sm, {
                name, ": monitor update"});
    expect_true(!s.through_valid || (way >= 0 && system_store), {name, ": write-through"});

    if (index >= 0) begin
      expect_true(!exposed_pending, {name, ": appended to a miss that another sm may share"});
      expect_true(s.append_valid && s.append.mshr == MaxMshrIdWidth'(index), {
                  name, ": expected append"});
      expect_true(
          s.append.store_data == write && (!write || s.append.data == op.req.data) &&
                  s.append.target.tag == op.req.tag && s.append.target.sm == op.req.sm &&
                  s.append.target.sector == sector && s.append.target.kind == op.req.kind,
          {name, ": append fields"});
      expect_true(
          s.events.miss && !s.events.hit && !s.credit_take && !s.cmd_valid &&
                      !s.job_valid && !s.mark_valid,
          {name, ": append events"});
      if (write) queued_writes++;
      if (way >= 0 && model[set][way].sharers == '0 && job < 0) begin
        model[set][way].mode = mode_of(op.line);
      end
      add_target(index, op);
      m_count[index]++;
      appends_seen++;
      return;
    end

    if (system_atomic) begin
      check_remove(op, way, name);
      answered++;
      return;
    end

    if (way >= 0 && model[set][way].sector_valid[sector]) begin
      check_access(op, way, name);
      expect_true(s.events.hit == !op.fill_waited && s.events.miss == op.fill_waited, {
                  name, ": hit events"});
      if (op.fill_waited) waited_hits++;
      answered++;
      hits_seen++;
      return;
    end

    expect_true(s.alloc_valid && alloc_index_matches(), {name, ": expected allocation"});
    if (!s.alloc_valid) return;
    expect_true(fetch || !exposed_miss, {name, ": allocated for a line that another sm shares"});
    expect_true(op.src != SrcNew || !s.replay_waiting, {
                name, ": new request allocated while a replay waits for an mshr"});
    expect_true(
        s.alloc.line == op.line && s.alloc.store_data == (write && !fetch) &&
                (!write || fetch || s.alloc.data == op.req.data) &&
                s.alloc.target.tag == op.req.tag && s.alloc.target.sector == sector &&
                s.alloc.target.kind == op.req.kind &&
                s.alloc.targetless == fetch && !s.alloc.system_atomic,
        {name, ": allocation fields"});
    expect_true(s.events.miss == !fetch && !s.events.hit && !s.credit_take && !s.mark_valid, {
                name, ": miss events"});
    expect_true(s.alloc.wait_own == (job >= 0) && (job < 0 || int'(s.alloc.wait_own_job) == job), {
                name, ": wait for the own line"});
    if (job >= 0) own_waits_seen++;
    index = int'(s.alloc_index);
    if (way >= 0) begin
      expect_true(!s.alloc.new_frame && s.alloc.frame == frame(set, way
                  ) && s.alloc.fill_sectors == ~model[set][way].sector_valid &&
                      !s.alloc.victim_dirty && !s.alloc.wait_victim,
                  {name, ": sector miss fields"});
      expect_true(!s.cmd_valid && !s.job_valid, {name, ": no command on a sector miss"});
      if (model[set][way].sharers == '0 && job < 0) begin
        model[set][way].mode = mode_of(op.line);
      end
      model[set][way].busy = 1'b1;
      model[set][way].busy_marked = cycle;
      model[set][way].rrpv = 0;
      victim = way;
    end else begin
      int chosen;
      int victim_job;
      bit dirty;
      victim = srrip_victim(set, age, op.src == SrcReplay && op.replay_wait == WaitVictim);
      chosen = int'(s.alloc.frame[WayWidth-1:0]);
      expect_true(
          s.alloc.new_frame && s.alloc.fill_sectors == '1 &&
                  s.alloc.frame[MaxFrameWidth-1:WayWidth] == (MaxFrameWidth - WayWidth)'(set),
          {name, ": new frame fields"});
      expect_true(!model[set][chosen].busy, {name, ": busy victim"});
      expect_true(victim >= 0, {name, ": allocation in a set whose ways are all busy"});
      if (victim < 0) return;
      if (strict || directed || !model[set][victim].valid) begin
        expect_true(chosen == victim, {name, ": victim differs from srrip"});
      end else begin
        expect_true(model[set][chosen].valid, {name, ": valid victim while a way is empty"});
      end
      dirty = model[set][chosen].valid && |model[set][chosen].sector_dirty;
      expect_true(s.alloc.victim_dirty == dirty, {name, ": victim dirty"});
      if (dirty) begin
        expect_true(
            s.alloc.victim_line == model[set][chosen].line &&
                    s.alloc.wb == MaxWbIdWidth'(s.wb_index),
            {name, ": victim line"});
        expect_true(s.cmd_valid && s.cmd.cmd == DataReadout && s.cmd.frame == frame(set, chosen
                    ) && s.cmd.readout_sectors == model[set][chosen].sector_dirty &&
                        s.cmd.wb == MaxWbIdWidth'(s.wb_index),
                    $sformatf(
                    "%s: readout command %p, dirty %b", name, s.cmd, model[set][chosen].sector_dirty
                    ));
        tracker_add(model[set][chosen].line, longint'($urandom_range(5, 60)));
        evictions_seen++;
      end else begin
        expect_true(!s.cmd_valid, {name, ": no command on a clean victim"});
      end

      // sharers of the victim go into a job of its line
      victim_job = model[set][chosen].valid ? live_job(model[set][chosen].line) : -1;
      if (victim_job >= 0) begin
        turn_reaches(model[set][chosen].sharers);
        expect_job(name, 1'b0, victim_job, model[set][chosen].line, 1'b0, 1'b1,
                   model[set][chosen].sharers, 1'b0, 1'b0);
        expect_true(s.alloc.wait_victim && int'(s.alloc.wait_victim_job) == victim_job, {
                    name, ": wait for the victim job"});
        evict_merges_seen++;
      end else if (model[set][chosen].valid && model[set][chosen].sharers != '0) begin
        expect_true(s.evict_job_ok, {name, ": eviction job without an offer"});
        expect_true(op.src != SrcNew || !s.evict_waiting, {
                    name, ": new request took an eviction job while a replay waits for one"});
        expect_job(name, 1'b1, int'(s.job_index), model[set][chosen].line, 1'b0, 1'b0,
                   model[set][chosen].sharers, 1'b0, 1'b0);
        expect_true(s.alloc.wait_victim && s.alloc.wait_victim_job == JobIdWidth'(s.job_index), {
                    name, ": wait for the eviction job"});
        job_create(int'(s.job_index), model[set][chosen].line, set, 1'b0, 0, name);
        evict_jobs_seen++;
      end else begin
        expect_true(!s.job_valid && !s.alloc.wait_victim, {name, ": job for an unshared victim"});
      end

      age_set(set, chosen);
      model[set][chosen] = '{
          valid: 1'b1,
          busy: 1'b1,
          line: op.line,
          sector_valid: '0,
          sector_dirty: '0,
          sharers: '0,
          inv_pending: 1'b0,
          mode: mode_of(op.line),
          rrpv: 2'd2,
          busy_cleared: 0,
          busy_marked: cycle
      };
      victim = chosen;
    end
    m_valid[index] = 1'b1;
    m_closed[index] = 1'b0;
    m_new[index] = way < 0;
    m_line[index] = op.line;
    m_set[index] = set;
    m_way[index] = WayWidth'(victim);
    m_fill[index] = s.alloc.fill_sectors;
    m_fill_time[index] = cycle + $urandom_range(4, 40);
    m_wait_victim[index] = s.alloc.wait_victim;
    m_wait_victim_job[index] = int'(s.alloc.wait_victim_job);
    m_wait_own[index] = s.alloc.wait_own;
    m_wait_own_job[index] = int'(s.alloc.wait_own_job);
    m_atomic[index] = 1'b0;
    clear_targets(index);
    if (fetch) begin
      m_count[index] = 0;
    end else begin
      add_target(index, op);
      m_count[index] = 1;
    end
    allocs_seen++;
  endtask

  // a system-scope atomic takes an mshr without a frame and removes its line from the slice
  task automatic check_remove(op_t op, int way, string name);
    logic [SetWidth-1:0] set;
    logic [SectorIdxWidth-1:0] sector;
    logic [Cfg.NumSm-1:0] sharers;
    int index;
    int job;
    int wait_job;
    bit dirty;
    set = op.set[SetWidth-1:0];
    sector = op.req.addr[LineOffsetWidth-1:ByteIdxWidth];
    job = live_job(op.line);
    dirty = way >= 0 && |model[set][way].sector_dirty;
    sharers = way >= 0 ? model[set][way].sharers : '0;
    turn_reaches(sharers);
    expect_true(s.alloc_valid && alloc_index_matches() && s.system_ok, {
                name, ": expected an atomic allocation"});
    if (!s.alloc_valid) return;
    expect_true(
        s.alloc.line == op.line && s.alloc.system_atomic && s.alloc.targetless &&
            !s.alloc.store_data && !s.alloc.new_frame && !s.alloc.wait_victim &&
            s.alloc.data == op.req.data && s.alloc.target.kind == ReqAtomic &&
            s.alloc.target.scope == ScopeSystem && s.alloc.target.sm == op.req.sm &&
            s.alloc.target.tag == op.req.tag && s.alloc.target.sector == sector &&
            s.alloc.target.offset == op.req.addr[ByteIdxWidth-1:0] &&
            s.alloc.target.amo_op == op.req.amo_op && s.alloc.target.amo_size == op.req.amo_size,
        $sformatf("%s: atomic allocation %p", name, s.alloc));
    expect_true(
        !s.append_valid && !s.replay_valid && !s.through_valid && !s.events.hit &&
            !s.events.miss && !s.credit_take && s.mark_valid && s.mark_line == op.line,
        {name, ": atomic side effects"});

    // dirty sectors are read out for a write-back of the line
    expect_true(s.alloc.victim_dirty == dirty, {name, ": atomic readout"});
    if (dirty) begin
      expect_true(
          s.alloc.victim_line == op.line && s.alloc.wb == MaxWbIdWidth'(s.wb_index) &&
              s.cmd_valid && s.cmd.cmd == DataReadout && s.cmd.frame == frame(
          set, way
          ) && s.cmd.readout_sectors == model[set][way].sector_dirty &&
              s.cmd.wb == MaxWbIdWidth'(s.wb_index),
          $sformatf("%s: atomic readout command %p", name, s.cmd));
      tracker_add(op.line, longint'($urandom_range(5, 60)));
      removes_dirty++;
    end else begin
      expect_true(!s.cmd_valid, {name, ": command for a clean atomic line"});
    end

    // every sharer, the requester included, goes into a job of the line
    wait_job = job;
    if (sharers != '0 && job >= 0) begin
      expect_job(name, 1'b0, job, op.line, 1'b0, 1'b1, sharers, 1'b0, 1'b0);
      removes_shared++;
    end else if (sharers != '0) begin
      expect_true(s.evict_job_ok, {name, ": atomic job without an offer"});
      expect_job(name, 1'b1, int'(s.job_index), op.line, 1'b0, 1'b1, sharers, 1'b0, 1'b0);
      job_create(int'(s.job_index), op.line, set, 1'b0, 0, name);
      wait_job = int'(s.job_index);
      removes_shared++;
    end else begin
      expect_true(!s.job_valid, {name, ": job for an unshared atomic line"});
    end
    expect_true(
        s.alloc.wait_own == (wait_job >= 0) &&
                    (wait_job < 0 || int'(s.alloc.wait_own_job) == wait_job),
        {name, ": atomic waits for the job of its line"});

    if (way >= 0) begin
      model[set][way] = '{
          valid: 1'b0,
          busy: 1'b0,
          line: '0,
          sector_valid: '0,
          sector_dirty: '0,
          sharers: '0,
          inv_pending: 1'b0,
          mode: ModeInclusive,
          rrpv: 2'd0,
          busy_cleared: cycle,
          busy_marked: 0
      };
    end
    index = int'(s.alloc_index);
    m_valid[index] = 1'b1;
    m_closed[index] = 1'b1;
    m_atomic[index] = 1'b1;
    m_new[index] = 1'b0;
    m_line[index] = op.line;
    m_set[index] = set;
    m_fill_time[index] = cycle + $urandom_range(4, 40);
    m_wait_victim[index] = 1'b0;
    m_wait_own[index] = s.alloc.wait_own;
    m_wait_own_job[index] = int'(s.alloc.wait_own_job);
    clear_targets(index);
    m_count[index] = 0;
    removes_seen++;
  endtask

  function automatic bit alloc_index_matches();
    return s.alloc_ok && !m_valid[s.alloc_index];
  endfunction

  task automatic check_mshr_op(op_t op);
    int index;
    int way;
    logic [SetWidth-1:0] set;
    string name;
    index = int'(op.mshr);
    set   = m_set[index];
    way   = m_way[index];
    $sformat(name, "mshr %0d op %s", index, op.op_type.name());
    expect_true(
        !s.retire && !s.replay_valid && !s.alloc_valid && !s.append_valid && !s.update_valid, {
        name, ": ingress outputs"});
    expect_true(s.free_valid == op.last && (!op.last || s.free_index == MshrIdWidth'(index)), {
                name, ": free"});
    expect_true(!s.events.hit && !s.events.miss && s.refused == '0 && !s.credit_take, {
                name, ": events, credit and refusal"});
    if (op.op_type == OpFillDone) begin
      logic [SectorBits-1:0] expected;
      logic [Cfg.NumSm-1:0] tracked_sms;
      expected = op.req.data;
      tracked_sms = '0;
      for (int slot = 0; slot < Descriptors; slot++) begin
        fill_target_t descriptor;
        bit served;
        descriptor = op.req.data[slot*FillTargetWidth+:FillTargetWidth];
        served = descriptor.valid && descriptor.kind == ReqRead && !descriptor.system && !op.error;
        descriptor.tracked = served && model[set][way].mode == ModeInclusive &&
            live_job(op.line) < 0;
        descriptor.hint = served && model[set][way].mode == ModeExclusive;
        if (descriptor.tracked) begin
          tracked_sms |= sm_bit(descriptor.sm);
          tracked_descriptors++;
        end
        if (descriptor.hint) hinted_descriptors++;
        expected[slot*FillTargetWidth+:FillTargetWidth] = descriptor;
      end
      expect_true(s.filldone_valid && s.filldone_index == MshrIdWidth'(index), {name, ": fill-done"
                  });
      expect_true(s.cmd_valid && s.cmd.cmd == DataFillDone && s.cmd.frame == frame(set, way
                  ) && s.cmd.rsp.status == (op.error ? StatusBusError : StatusOk) &&
                      s.cmd.rsp.kind == RspReadData && s.cmd.rsp.epoch == s.epoch && !s.cmd.hold,
                  {name, ": fill-done command"});
      expect_true(s.cmd.data == expected, {name, ": fill-done descriptors"});
      expect_true(live_job(op.line) < 0, {name, ": fill-done with a live job"});
      expect_true(!s.job_valid && !s.mark_valid, {name, ": fill-done side effects"});
      expect_true(s.fill_end && s.fill_error == op.error && s.fill_end_line == op.line, {
                  name, ": fill end and its line"});
      answered += descriptor_count(op.req.data);
      if (op.error) begin
        fill_errors_seen++;
        if (model[set][way].sector_valid == '0 && model[set][way].sharers == '0 &&
            !model[set][way].inv_pending) begin
          model[set][way].valid = 1'b0;
          model[set][way].busy_cleared = cycle;
        end
      end else begin
        model[set][way].sector_valid |= op.fill_sectors;
        model[set][way].sharers |= tracked_sms;
      end
    end else begin
      expect_true(!s.filldone_valid, {name, ": fill-done on a target"});
      check_access(op, way, name);
      answered++;
    end
    if (op.last) begin
      model[set][way].busy = 1'b0;
      model[set][way].busy_cleared = cycle;
    end
  endtask

  // a job-done op has no outputs, only its effect on inv pending
  task automatic check_jobdone(op_t op);
    logic [SetWidth-1:0] set;
    int way;
    set = op.set[SetWidth-1:0];
    way = find_way(set, op.line);
    expect_true(
        !s.retire && !s.replay_valid && !s.alloc_valid && !s.append_valid &&
                    !s.cmd_valid && !s.job_valid && !s.filldone_valid && !s.free_valid &&
                    !s.credit_take && s.refused == '0 && !s.mark_valid && !s.update_valid &&
                    s.events == '0,
        $sformatf("job-done op line %0h: outputs", op.line));
    if (way >= 0 && model[set][way].inv_pending) begin
      if (live_job(op.line) < 0) begin
        model[set][way].inv_pending = 1'b0;
        jobdone_cleared++;
      end else begin
        jobdone_kept++;
      end
    end
  endtask

  // one cycle of the testbench, after the edge that the samples describe
  task automatic step();
    bit replay_left;
    replay_left = 1'b0;

    // a replayed op that is not sent back again releases the queue a cycle later
    expect_true(s.unblock == unblock_expected, "unblock pulse");
    admit_now = (counted_last & s.sm_admit2) | (~counted_last & s.sm_admit);

    if (mirror_t3_valid && s.advance) begin
      flight_t flight;
      if (inflight.size() == 0) begin
        fail("an op left T3 that was never accepted");
      end else begin
        flight = inflight.pop_front();
        expect_true(flight.op.line == mirror_t3_line, "stage mirror out of step");
        unique case (flight.op.op_type)
          OpRequest: check_request(flight);
          OpJobDone: check_jobdone(flight.op);
          default:   check_mshr_op(flight.op);
        endcase
        replay_left = flight.op.op_type == OpRequest && flight.op.src == SrcReplay &&
            !s.replay_valid;
        if (flight.op.op_type == OpFillDone) last_filldone = s;
        left = s;
        left_op = flight.op;
        left_count++;
        last_left_set   = flight.op.set[SetWidth-1:0];
        last_left_known = 1'b1;
      end
    end else begin
      expect_true(
          !s.cmd_valid && !s.alloc_valid && !s.append_valid && !s.replay_valid &&
                  !s.free_valid && !s.retire && s.refused == '0 && !s.credit_take && !s.job_valid &&
                  !s.mark_valid && !s.update_valid && s.events == '0 && !s.fill_end,
          "output without an op leaving T3");
    end
    // a miss sent back to choose its victim again releases the replays itself
    unblock_expected = replay_left || (s.replay_valid && s.replay_op.replay_wait == WaitVictim);
    credits_taken += int'(s.credit_take);
    turn_update();
    counted_last = s.job_valid && s.job_cmd.counted ? s.job_cmd.sms[Cfg.NumSm-1:0] : '0;
    if (s.mark_valid) filter[filter_slot(s.mark_line)] = 1'b1;

    // stage mirror for the region monitor stand-in
    expect_true(s.lookup_valid == (s.issue_fire || s.inject_fire || s.jobdone_fire),
                "monitor lookup without an accepted op");
    if (s.advance) begin
      mirror_t3_valid = mirror_t2_valid && s.t2_move;
      if (s.t2_move) mirror_t3_line = mirror_t2_line;
    end
    if (s.t2_move) mirror_t2_valid = s.lookup_valid;
    if (s.lookup_valid) mirror_t2_line = s.lookup_line;

    if (s.filldone_valid) inject_targets(int'(s.filldone_index));
    if (s.free_valid) begin
      m_valid[s.free_index] = 1'b0;
      m_count[s.free_index] = 0;
    end

    if (s.inject_fire) begin
      expect_true(s.lookup_line == s.inject_op.line, "monitor lookup line");
      inflight.push_back('{op: s.inject_op, accepted: cycle});
      void'(inject_queue.pop_front());
    end
    if (s.jobdone_fire) begin
      expect_true(!s.inject_fire && s.lookup_line == s.jobdone_op.line, "job-done op accepted");
      inflight.push_back('{op: s.jobdone_op, accepted: cycle});
      void'(jobdone_queue.pop_front());
    end
    if (s.issue_fire) begin
      expect_true(!s.inject_fire && !s.jobdone_fire && s.lookup_line == s.issue_op.line,
                  "ingress op accepted");
      inflight.push_back('{op: s.issue_op, accepted: cycle});
      if (s.issue_op.src == SrcReplay) begin
        gone.push_back('{line: s.issue_op.line, seq: s.issue_op.seq, sm: s.issue_op.req.sm,
                         replay_wait: s.issue_op.replay_wait, removed: cycle});
        void'(replays.pop_front());
      end else begin
        issued++;
        next_seq++;
        if (directed) void'(directed_queue.pop_front());
        else ops_left--;
      end
    end
    while (gone.size() > 0 && gone[0].removed + StallLimit < cycle) void'(gone.pop_front());

    // a failed fill answers the system-scope stores of its line that met it on their last pass
    if (s.fill_end) begin
      foreach (inflight[i]) begin
        if (met_ended_fill(inflight[i].op, s.fill_end_line)) begin
          inflight[i].op = end_fill(inflight[i].op, s.fill_error);
        end
      end
      foreach (replays[i]) begin
        if (met_ended_fill(replays[i].op, s.fill_end_line)) begin
          replays[i].op = end_fill(replays[i].op, s.fill_error);
        end
      end
    end

    jobs_advance();
    for (int i = 0; i < TrackerSlots; i++) begin
      if (t_valid[i] && t_expire[i] <= cycle) begin
        t_valid[i] = 1'b0;
        tracker_gone.push_back('{line: t_line[i], removed: cycle});
      end
    end
    while (tracker_gone.size() > 0 && tracker_gone[0].removed + StallLimit < cycle) begin
      void'(tracker_gone.pop_front());
    end

    for (int i = 0; i < Cfg.Mshrs; i++) begin
      if (m_valid[i] && !m_closed[i] && m_fill_time[i] <= cycle && !m_wait_victim[i] &&
          !m_wait_own[i] && !fills_paused) begin
        start_fill(i);
      end
    end

    // the mshr frees an atomic entry once memory has answered, with no pass through the pipeline
    for (int i = 0; i < Cfg.Mshrs; i++) begin
      if (m_valid[i] && m_atomic[i] && m_fill_time[i] <= cycle && !m_wait_own[i]) begin
        m_valid[i]  = 1'b0;
        m_atomic[i] = 1'b0;
        m_count[i]  = 0;
      end
    end
  endtask

  // inputs for the next cycle
  task automatic drive();
    bit t0_replay;
    int free_count;
    int ingress_in_flight;
    bit quiet;
    bit calm;
    int first_free;
    int credits_in_use;

    calm = strict || directed;
    free_count = 0;
    first_free = 0;
    for (int i = Cfg.Mshrs - 1; i >= 0; i--) begin
      if (!m_valid[i]) begin
        free_count++;
        first_free = i;
      end
    end
    alloc_index <= MshrIdWidth'(first_free);
    alloc_ok <= free_count >= 2 && (directed ? alloc_knob : calm || $urandom_range(9) != 0);
    pool_ok <= calm || $urandom_range(9) != 0;
    pool_index <= PoolIdWidth'($urandom);
    wb_ok <= calm || $urandom_range(7) != 0;
    wb_index <= WbIdWidth'($urandom);
    tracker_ok <= tracker_free() >= 2 && (calm || $urandom_range(7) != 0);
    tracker_index <= TrackerIdWidth'($urandom);
    system_ok <= calm || $urandom_range(7) != 0;
    cmd_almost_full <= !freeze_off && $urandom_range(7) == 0;
    low_budget <= !calm && $urandom_range(1);
    // only replays that wait for an mshr-side resource hold back new allocations
    replay_waiting <= replays_waiting_for(WaitMshr) || replays_waiting_for(WaitPool);
    evict_waiting <= replays_waiting_for(WaitEvictJob);
    hold_sm_waiting <= replays_waiting_for(WaitSm) || sm_waiter_in_flight();

    // job offers, sized so that a store always finds a free job
    job_ok <= free_job() >= 0;
    job_index <= JobIndexWidth'(free_job() < 0 ? 0 : free_job());
    evict_job_ok <= free_job() >= 0 && eviction_jobs() < int'(Cfg.EvictJobs) &&
        (directed ? evict_knob : strict || $urandom_range(
        7
    ) != 0);
    held_index <= HeldIndexWidth'($urandom);
    read_hold_ok <= directed ? read_hold_knob : strict || $urandom_range(7) != 0;

    // region modes, epoch and filter
    if (!calm) begin
      if (cycle % EpochPeriod == 0) epoch_now++;
      if (cycle % FilterPeriod == 0) begin
        for (int i = 0; i < FilterSlots; i++) filter[i] = 1'b0;
      end
      if ($urandom_range(199) == 0) begin
        region_mode[$urandom_range(RegionSlots-1)] = line_mode_e'($urandom_range(1));
      end
    end
    epoch <= epoch_now;
    share_mode <= mirror_t3_valid ? mode_of(mirror_t3_line) : line_mode_e'($urandom_range(1));

    quiet = calm && inflight.size() > 0 && !burst;
    ingress_in_flight = 0;
    foreach (inflight[i]) if (inflight[i].op.op_type == OpRequest) ingress_in_flight++;
    credits_in_use = credits_taken - credits_released;
    // the count of the ingress, now and then held at zero
    credit_ok <= credits_in_use < int'(Cfg.IssueCredits) &&
        (directed ? credit_knob : calm || $urandom_range(15) != 0);
    // admission for one more and for two more invalidations, now and then refused
    if (calm) begin
      sm_admit  <= directed ? admit_knob : '1;
      sm_admit2 <= directed ? admit2_knob : '1;
    end else if ($urandom_range(15) == 0) begin
      for (int sm = 0; sm < Cfg.NumSm; sm++) begin
        bit one;
        one = $urandom_range(5) != 0;
        sm_admit[sm]  <= one;
        sm_admit2[sm] <= one && $urandom_range(2) != 0;
      end
    end

    if (!(inject_valid && !s.inject_fire)) begin
      if (inject_queue.size() > 0 && !quiet && !(calm && issue_valid && !s.issue_fire)) begin
        inject_valid <= 1'b1;
        inject_op <= inject_queue[0];
      end else begin
        inject_valid <= 1'b0;
      end
    end

    if (!(jobdone_valid && !s.jobdone_fire)) begin
      if (jobdone_queue.size() > 0 && !quiet && !(calm && (inject_queue.size() > 0 ||
                                                           (issue_valid && !s.issue_fire)))) begin
        jobdone_valid <= 1'b1;
        jobdone_op <= jobdone_queue[0];
      end else begin
        jobdone_valid <= 1'b0;
      end
    end

    t0_replay = issue_valid && !s.issue_fire && issue_op.src == SrcReplay;
    if (!(issue_valid && !s.issue_fire)) begin
      issue_valid <= 1'b0;
      if (!quiet && !(calm && (inject_queue.size() > 0 || jobdone_queue.size() > 0))) begin
        if (!replays_parked && replays.size() > 0 && replays[0].ready <= cycle) begin
          issue_valid <= 1'b1;
          issue_op <= replays[0].op;
          t0_replay = 1'b1;
        end else if (directed) begin
          if (directed_queue.size() > 0 && (replays.size() == 0 || replays_parked)) begin
            op_t op;
            op = directed_queue[0];
            op.seq = next_seq;
            issue_valid <= 1'b1;
            issue_op <= op;
          end
        end else if (ops_left > 0 && replays.size() + ingress_in_flight < replay_entries(Cfg) &&
                     $urandom_range(
                3
            ) != 0) begin
          op_t op;
          op = make_request();
          op.seq = next_seq;
          issue_valid <= 1'b1;
          issue_op <= op;
        end
      end
    end else if (s.fill_end && met_ended_fill(issue_op, s.fill_end_line)) begin
      // the ingress marks its waiting operation in place
      issue_op <= end_fill(issue_op, s.fill_error);
    end

    // The ingress takes a replay out of its queue when it loads it into T0, so the queue compare
    // no longer sees it there and the tag pipeline checks the op in T0 itself.
    for (int i = 0; i < replay_entries(Cfg); i++) begin
      int entry;
      entry = i + int'(t0_replay);
      replay_entry_valid[i] <= entry < replays.size();
      replay_entry_line[i]  <= entry < replays.size() ? replays[entry].op.line : '0;
      replay_entry_seq[i]   <= entry < replays.size() ? replays[entry].op.seq : '0;
      replay_entry_sm[i]    <= entry < replays.size() ? replays[entry].op.req.sm : '0;
      replay_entry_wait[i]  <= entry < replays.size() ? replays[entry].op.replay_wait : WaitMshr;
    end
  endtask

  task automatic sample ();
    s.issue_fire = issue_valid && issue_ready;
    s.inject_fire = inject_valid && inject_ready;
    s.jobdone_fire = jobdone_valid && jobdone_ready;
    s.issue_op = issue_op;
    s.inject_op = inject_op;
    s.jobdone_op = jobdone_op;
    s.replay_valid = replay_valid;
    s.replay_op = replay_op;
    s.retire = retire;
    s.unblock = unblock;
    s.credit_take = credit_take;
    s.credit_ok = credit_ok;
    s.sm_admit = sm_admit;
    s.sm_admit2 = sm_admit2;
    s.refused = refused;
    s.hold_sm_waiting = hold_sm_waiting;
    s.fill_end = fill_end;
    s.fill_error = fill_error;
    s.fill_end_line = fill_end_line;
    s.alloc_valid = alloc_valid;
    s.alloc = alloc;
    s.append_valid = append_valid;
    s.append = append;
    s.filldone_valid = filldone_valid;
    s.filldone_index = filldone_index;
    s.free_valid = free_valid;
    s.free_index = free_index;
    s.cmd_valid = cmd_valid;
    s.cmd = cmd;
    s.events = events;
    s.job_valid = job_valid;
    s.job_cmd = job_cmd;
    s.lookup_valid = share_lookup_valid;
    s.lookup_line = share_lookup_line;
    s.t2_move = share_t2_move;
    s.advance = share_advance;
    s.share_mode = share_mode;
    s.update_valid = share_update_valid;
    s.update_sm = share_update_sm;
    s.mark_valid = mark_valid;
    s.mark_line = mark_line;
    s.check_line = check_line;
    s.check_epoch = check_epoch;
    s.check_drop = check_drop;
    s.epoch = epoch;
    s.alloc_ok = alloc_ok;
    s.alloc_index = alloc_index;
    s.pool_ok = pool_ok;
    s.wb_ok = wb_ok;
    s.wb_index = wb_index;
    s.tracker_ok = tracker_ok;
    s.replay_waiting = replay_waiting;
    s.evict_waiting = evict_waiting;
    s.job_ok = job_ok;
    s.job_index = job_index;
    s.evict_job_ok = evict_job_ok;
    s.held_index = held_index;
    s.read_hold_ok = read_hold_ok;
    s.system_ok = system_ok;
    s.tracker_index = tracker_index;
    s.through_valid = through_valid;
    s.through = through;
  endtask

  task automatic cycle_once();
    @(negedge clk);
    sample ();
    @(posedge clk);
    #1;
    cycle++;
    step();
    drive();
  endtask

  function automatic int busy_mshrs();
    int count;
    count = 0;
    for (int i = 0; i < Cfg.Mshrs; i++) if (m_valid[i]) count++;
    return count;
  endfunction

  function automatic bit pipeline_busy();
    return inflight.size() > 0 || replays.size() > 0 || inject_queue.size() > 0 ||
        jobdone_queue.size() > 0 || issue_valid || inject_valid || jobdone_valid ||
        directed_queue.size() > 0;
  endfunction

  task automatic run_phase(bit strict_mode, int count);
    longint last_progress;
    int last_answered;
    strict = strict_mode;
    ops_left = count;
    last_progress = cycle;
    last_answered = answered;
    while (ops_left > 0 || pipeline_busy() || busy_mshrs() > 0 || jobs_busy()) begin
      cycle_once();
      if (answered != last_answered) begin
        last_answered = answered;
        last_progress = cycle;
      end
      if (cycle - last_progress > StallLimit) begin
        fail("no progress");
        break;
      end
    end
  endtask

  // random resident lines with some sectors missing, written straight into the tag ram
  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic                 valid;
    logic                 busy;
    logic                 inv_pending;
    line_mode_e           mode;
    logic [Sectors-1:0]   sector_valid;
    logic [Sectors-1:0]   sector_dirty;
    logic [Cfg.NumSm-1:0] sharers;
    logic [1:0]           rrpv;
  } ram_way_t;

  task automatic write_tag_ram(logic [SetWidth-1:0] set);
    ram_way_t [Cfg.Ways-1:0] word;
    for (int w = 0; w < Cfg.Ways; w++) begin
      word[w] = '0;
      word[w].tag = TagWidth'(line_tag(Cfg, model[set][w].line));
      word[w].valid = model[set][w].valid;
      word[w].busy = model[set][w].busy;
      word[w].inv_pending = model[set][w].inv_pending;
      word[w].mode = model[set][w].mode;
      word[w].sector_valid = model[set][w].sector_valid;
      word[w].sector_dirty = model[set][w].sector_dirty;
      word[w].sharers = model[set][w].sharers;
      word[w].rrpv = model[set][w].rrpv;
    end
    dut.u_tag_ram.gen_array.memory[set] = word;
  endtask

  task automatic preload();
    logic [SetWidth-1:0] set;
    for (int s = 1; s < TestSets; s++) begin
      set = test_sets[s];
      for (int w = 0; w < Cfg.Ways; w++) begin
        model[set][w].valid = w < Cfg.Ways - 2;
        model[set][w].busy = 1'b0;
        model[set][w].line = lines[s][w];
        model[set][w].sector_valid = Sectors'($urandom);
        model[set][w].sector_dirty = Sectors'($urandom) & model[set][w].sector_valid;
        model[set][w].sharers = $urandom_range(1) ? Cfg.NumSm'($urandom) : '0;
        model[set][w].inv_pending = 1'b0;
        model[set][w].mode = model[set][w].sharers == '0 ? mode_of(lines[s][w]) : ModeInclusive;
        model[set][w].rrpv = 2'($urandom);
        if (!model[set][w].valid) begin
          model[set][w].sector_valid = '0;
          model[set][w].sector_dirty = '0;
          model[set][w].sharers = '0;
        end
      end
      write_tag_ram(set);
    end
  endtask

  // directed checks, one op at a time, with jobs finished by hand
  task automatic settle();
    int waited;
    waited = 0;
    while ((pipeline_busy() || busy_mshrs() > 0) && waited < StallLimit) begin
      cycle_once();
      waited++;
    end
    repeat (8) cycle_once();
    expect_true(!pipeline_busy() && busy_mshrs() == 0, "directed: did not settle");
  endtask

  task automatic wait_leave(logic [ReqTagWidth-1:0] tag, output sample_t result);
    int seen;
    int waited;
    seen   = left_count;
    waited = 0;
    while (waited < StallLimit) begin
      cycle_once();
      waited++;
      if (left_count != seen && left_op.op_type == OpRequest && left_op.req.tag == tag) begin
        result = left;
        return;
      end
      seen = left_count;
    end
    fail($sformatf("directed: tag %0h never left T3", tag));
    result = left;
  endtask

  task automatic run_op(op_t op, output sample_t result);
    directed_queue.push_back(op);
    wait_leave(op.req.tag, result);
  endtask

  // two ops issued back to back, so the second is in T3 while the first is in T4
  task automatic run_pair(op_t first, op_t second, output sample_t first_result,
                          output sample_t second_result);
    int seen;
    int waited;
    directed_queue.push_back(first);
    directed_queue.push_back(second);
    burst = 1'b1;
    seen = left_count;
    waited = 0;
    first_result = left;
    second_result = left;
    while (waited < StallLimit) begin
      cycle_once();
      waited++;
      if (directed_queue.size() == 0) burst = 1'b0;
      if (left_count != seen && left_op.op_type == OpRequest) begin
        if (left_op.req.tag == first.req.tag) begin
          first_result = left;
          expect_true(inflight.size() > 0 && inflight[0].op.req.tag == second.req.tag,
                      "directed: pair not back to back");
        end
        if (left_op.req.tag == second.req.tag) begin
          second_result = left;
          burst = 1'b0;
          return;
        end
      end
      seen = left_count;
    end
    burst = 1'b0;
    fail($sformatf("directed: pair %0h %0h never left T3", first.req.tag, second.req.tag));
  endtask

  // ops issued back to back, each result taken the first time it leaves T3
  sample_t burst_results[$];

  task automatic run_burst(op_t ops[$]);
    int seen;
    int waited;
    int done;
    burst_results.delete();
    foreach (ops[i]) begin
      directed_queue.push_back(ops[i]);
      burst_results.push_back(left);
    end
    burst = 1'b1;
    seen = left_count;
    waited = 0;
    done = 0;
    while (waited < StallLimit && done < ops.size()) begin
      cycle_once();
      waited++;
      if (left_count != seen && left_op.op_type == OpRequest) begin
        foreach (ops[i]) begin
          if (left_op.req.tag == ops[i].req.tag) begin
            burst_results[i] = left;
            done++;
            if (i + 1 < ops.size()) begin
              expect_true(inflight.size() > 0 && inflight[0].op.req.tag == ops[i+1].req.tag,
                          "directed: burst not back to back");
            end
          end
        end
      end
      seen = left_count;
    end
    burst = 1'b0;
    if (done < ops.size()) fail("directed: burst never left T3");
  endtask

  task automatic clear_filter();
    for (int i = 0; i < FilterSlots; i++) filter[i] = 1'b0;
  endtask

  task automatic load_way(logic [SetWidth-1:0] set, int way, logic [LineAddrWidth-1:0] line,
                          line_mode_e mode, logic [Sectors-1:0] sector_valid,
                          logic [Sectors-1:0] sector_dirty, logic [Cfg.NumSm-1:0] sharers,
                          logic [1:0] rrpv);
    model[set][way] = '{
        valid: 1'b1,
        busy: 1'b0,
        line: line,
        sector_valid: sector_valid,
        sector_dirty: sector_dirty,
        sharers: sharers,
        inv_pending: 1'b0,
        mode: mode,
        rrpv: rrpv,
        busy_cleared: 0,
        busy_marked: 0
    };
  endtask

  function automatic logic [Cfg.NumSm-1:0] sms(int first, int second = -1);
    logic [Cfg.NumSm-1:0] vector;
    vector = sm_bit(SmIdWidth'(first));
    if (second >= 0) vector |= sm_bit(SmIdWidth'(second));
    return vector;
  endfunction

  task automatic expect_held_store(sample_t r, string name, bit create,
                                   logic [LineAddrWidth-1:0] line, logic [Cfg.NumSm-1:0] others);
    expect_true(
        r.job_valid && r.job_cmd.create == create && r.job_cmd.store &&
                    r.job_cmd.hold && !r.job_cmd.hold_read && r.job_cmd.line == line &&
                    r.job_cmd.counted && r.refused == '0 &&
                    r.job_cmd.sms == MaxSm'(others) && r.cmd_valid && r.cmd.hold &&
                    r.cmd.held == MaxHeldIdWidth'(r.held_index) && r.credit_take &&
                    (!create || r.job_cmd.index == JobIdWidth'(r.job_index)),
        $sformatf("directed %s: job %p", name, r.job_cmd));
  endtask

  task automatic expect_dropped(sample_t r, string name);
    expect_true(
        r.cmd_valid && r.cmd.cmd == DataRespond && r.cmd.rsp.kind == RspVictimAck &&
                    r.events.victim_dropped && !r.events.victim_kept,
        {"directed: victim fill not dropped: ", name});
  endtask

  task automatic expect_kept(sample_t r, string name, logic [SetWidth-1:0] set, int way,
                             int sector);
    expect_true(r.cmd_valid && r.cmd.cmd == DataWrite && r.cmd.mask == '1 && r.cmd.frame == frame(
                set, way
                ) && r.cmd.sector == SectorIdxWidth'(sector) && r.cmd.rsp.kind == RspVictimAck &&
                    r.cmd.rsp.status == StatusOk && r.events.victim_kept &&
                    !r.events.victim_dropped,
                {"directed: victim fill not kept: ", name});
  endtask

  task automatic expect_read(sample_t r, string name, logic [SetWidth-1:0] set, int way,
                             bit tracked, bit hint);
    expect_true(r.cmd_valid && r.cmd.cmd == DataRead && r.cmd.frame == frame(set, way
                ) && r.cmd.rsp.tracked == tracked && r.cmd.rsp.hint == hint &&
                    (!hint || r.cmd.rsp.epoch == epoch_now),
                $sformatf("directed %s: read %p", name, r.cmd));
  endtask

  task automatic directed_phase();
    sample_t r;
    sample_t r2;
    fill_target_t descriptor;
    op_t op;
    logic [SetWidth-1:0] d0;
    logic [SetWidth-1:0] d1;
    logic [SetWidth-1:0] d2;
    logic [LineAddrWidth-1:0] a, b, c, e, f, g, h, m, v, n, p, q;
    int job;
    int job_v;

    directed = 1'b1;
    jobs_auto = 1'b0;
    read_hold_knob = 1'b1;
    evict_knob = 1'b1;
    epoch_now = 48'd10;
    clear_filter();
    d0 = dir_sets[0];
    d1 = dir_sets[1];
    d2 = dir_sets[2];
    a = dir_lines[0][0];
    b = dir_lines[0][1];
    c = dir_lines[0][2];
    e = dir_lines[0][3];
    f = dir_lines[0][4];
    g = dir_lines[0][5];
    h = dir_lines[0][6];
    dir_mode[0][3] = ModeExclusive;
    load_way(d0, 0, a, ModeInclusive, 4'hf, 4'h0, '0, 2'd0);
    load_way(d0, 1, b, ModeInclusive, 4'hf, 4'h0, sms(4, 6), 2'd0);
    load_way(d0, 2, c, ModeInclusive, 4'b0111, 4'h0, sms(1), 2'd0);
    load_way(d0, 3, e, ModeExclusive, 4'b0011, 4'b0010, '0, 2'd0);
    load_way(d0, 4, f, ModeInclusive, 4'b0001, 4'h0, '0, 2'd0);
    load_way(d0, 5, g, ModeInclusive, 4'hf, 4'h0, '0, 2'd0);
    write_tag_ram(d0);
    settle();

    // tracked read adds a sharer, and a store by another sm invalidates it
    run_op(directed_op(ReqRead, 2, a, 0, d0), r);
    expect_read(r, "tracked read", d0, 0, 1'b1, 1'b0);
    expect_true(!r.job_valid, "directed: tracked read made a job command");
    // a read right behind it sees the new job, needs a read slot and is then held
    read_hold_knob = 1'b0;
    op = directed_op(ReqRead, 7, a, 1, d0);
    run_pair(directed_op(ReqWrite, 5, a, 0, d0), op, r, r2);
    expect_held_store(r, "store by another sm", 1'b1, a, sms(2));
    expect_true(r.cmd.cmd == DataWrite && r.mark_valid && r.mark_line == a,
                "directed: store command and filter mark");
    job = int'(r.job_cmd.index);
    expect_true(r2.replay_valid && !r2.cmd_valid && !r2.job_valid,
                "directed: read without a read slot not replayed");
    read_hold_knob = 1'b1;
    wait_leave(op.req.tag, r);
    expect_read(r, "held read", d0, 0, 1'b0, 1'b0);
    expect_true(
        r.job_valid && !r.job_cmd.create && int'(r.job_cmd.index) == job &&
                    r.job_cmd.sms == '0 && r.job_cmd.hold && r.job_cmd.hold_read &&
                    r.cmd.hold,
        "directed: read of a line with a live job not held");
    job_finish(job, 1'b1);
    settle();

    // a store by a sharer keeps itself and drops only the others
    op = directed_op(ReqWrite, 4, b, 2, d0);
    op.req.mask = 32'h0000_ffff;
    run_op(op, r);
    expect_held_store(r, "store by a sharer", 1'b1, b, sms(6));
    expect_true(r.cmd.cmd == DataRmw, "directed: masked store command");
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();
    run_op(directed_op(ReqWrite, 6, b, 2, d0), r);
    expect_held_store(r, "store after the sharer stored", 1'b1, b, sms(4));
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // a job-done op clears inv pending only while the line has no live job
    run_op(directed_op(ReqWrite, 0, c, 0, d0), r);
    expect_held_store(r, "store to c", 1'b1, c, sms(1));
    job = int'(r.job_cmd.index);
    push_jobdone(c, d0);
    settle();

    // the line ends its invalidations with the last acknowledge, before its job-done pass
    dir_mode[0][2] = ModeExclusive;
    run_op(directed_op(ReqRead, 3, c, 0, d0), r);
    expect_read(r, "read while the job is live", d0, 2, 1'b0, 1'b0);
    expect_true(r.job_valid && r.cmd.hold, "directed: read of c with a live job not held");
    job_finish(job, 1'b0);
    settle();
    run_op(directed_op(ReqRead, 3, c, 0, d0), r);
    expect_read(r, "region mode taken after the last acknowledge", d0, 2, 1'b0, 1'b1);
    expect_true(!r.job_valid && !r.cmd.hold, "directed: read after the last acknowledge was held");
    dir_mode[0][2] = ModeInclusive;
    run_op(directed_op(ReqRead, 3, c, 1, d0), r);
    expect_read(r, "read after the last acknowledge", d0, 2, 1'b1, 1'b0);
    run_op(directed_op(ReqRead, 5, c, 3, d0), r);
    expect_true(
        r.alloc_valid && !r.alloc.new_frame && r.alloc.fill_sectors == 4'b1000 && !r.alloc.wait_own,
        "directed: sector miss after the last acknowledge");
    settle();
    descriptor = last_filldone.cmd.data[FillTargetWidth-1:0];
    expect_true(descriptor.valid && descriptor.sm == 5 && descriptor.tracked && !descriptor.hint,
                "directed: fill-done after the last acknowledge delivered untracked");
    push_jobdone(c, d0);
    settle();
    run_op(directed_op(ReqRead, 6, c, 1, d0), r);
    expect_read(r, "read after job-done", d0, 2, 1'b1, 1'b0);

    // an exclusive read drops a clean sector and keeps a dirty one
    run_op(directed_op(ReqRead, 2, e, 0, d0), r);
    expect_read(r, "exclusive clean read", d0, 3, 1'b0, 1'b1);
    run_op(directed_op(ReqRead, 2, e, 0, d0), r);
    expect_true(r.alloc_valid && !r.alloc.new_frame && r.alloc.fill_sectors == 4'b1101,
                "directed: dropped sector did not miss");
    settle();
    run_op(directed_op(ReqRead, 2, e, 1, d0), r);
    expect_read(r, "exclusive dirty read", d0, 3, 1'b0, 1'b1);
    run_op(directed_op(ReqRead, 2, e, 1, d0), r);
    expect_read(r, "dirty sector kept", d0, 3, 1'b0, 1'b1);
    op = directed_op(ReqRead, 2, e, 0, d0);
    op.req.scope = ScopeSystem;
    run_op(op, r);
    expect_read(r, "system-scope read", d0, 3, 1'b0, 1'b0);
    op.req.tag = next_tag;
    next_tag   = next_tag + 1'b1;
    run_op(op, r);
    expect_read(r, "system-scope read keeps its sector", d0, 3, 1'b0, 1'b0);

    // victim fills into a resident line
    run_op(directed_op(ReqVictimFill, 1, f, 1, d0), r);
    expect_kept(r, "invalid sector", d0, 4, 1);
    run_op(directed_op(ReqRead, 1, f, 1, d0), r);
    expect_read(r, "sector written by a victim fill", d0, 4, 1'b1, 1'b0);
    run_op(directed_op(ReqVictimFill, 1, f, 0, d0), r);
    expect_dropped(r, "valid sector");
    op = directed_op(ReqVictimFill, 1, f, 3, d0);
    op.req.epoch = epoch_now - 2;
    run_op(op, r);
    expect_dropped(r, "old epoch");
    run_op(directed_op(ReqWrite, 1, f, 0, d0), r);
    expect_true(!r.job_valid && !r.cmd.hold && !r.credit_take && r.mark_valid,
                "directed: store by the only sharer was held");
    run_op(directed_op(ReqVictimFill, 1, f, 2, d0), r);
    expect_dropped(r, "store in the filter");
    clear_filter();
    run_op(directed_op(ReqRead, 3, f, 0, d0), r);
    run_op(directed_op(ReqWrite, 5, f, 0, d0), r);
    expect_held_store(r, "store to f", 1'b1, f, sms(1, 3));
    job = int'(r.job_cmd.index);
    clear_filter();
    run_op(directed_op(ReqVictimFill, 1, f, 2, d0), r);
    expect_dropped(r, "live job");
    job_finish(job, 1'b0);
    settle();
    run_op(directed_op(ReqVictimFill, 1, f, 2, d0), r);
    expect_kept(r, "after the last acknowledge, before job-done", d0, 4, 2);
    push_jobdone(f, d0);
    settle();
    fills_paused = 1'b1;
    run_op(directed_op(ReqRead, 1, f, 3, d0), r);
    expect_true(r.alloc_valid && r.alloc.fill_sectors == 4'b1000, "directed: sector miss of f");
    run_op(directed_op(ReqVictimFill, 1, f, 3, d0), r);
    expect_dropped(r, "miss in flight");

    // a request appended while the line is untracked retakes the region mode
    dir_mode[0][4] = ModeExclusive;
    run_op(directed_op(ReqRead, 2, f, 3, d0), r);
    expect_true(r.append_valid && !r.cmd_valid, "directed: append to the miss of f");
    fills_paused = 1'b0;
    settle();
    descriptor = last_filldone.cmd.data[FillTargetWidth-1:0];
    expect_true(descriptor.valid && descriptor.sm == 1 && descriptor.hint && !descriptor.tracked,
                "directed: first read of the fill not hinted after the mode change");
    descriptor = last_filldone.cmd.data[2*FillTargetWidth-1:FillTargetWidth];
    expect_true(descriptor.valid && descriptor.sm == 2 && descriptor.hint && !descriptor.tracked,
                "directed: appended read of the fill not hinted after the mode change");

    // victim fills of an absent line
    tracker_add(h, StallLimit);
    run_op(directed_op(ReqVictimFill, 2, h, 0, d0), r);
    expect_dropped(r, "write in flight");
    for (int i = 0; i < TrackerSlots; i++) t_valid[i] = 1'b0;
    // the read right behind the retag is held in T2 and then finds the new line
    run_pair(directed_op(ReqVictimFill, 2, h, 0, d0), directed_op(ReqRead, 2, h, 0, d0), r2, r);
    expect_kept(r2, "absent line", d0, 6, 0);
    expect_read(r, "line placed by a victim fill", d0, 6, 1'b1, 1'b0);

    // eviction of a line with sharers, with an eviction job offered (the misses that find
    // none are checked further down)
    m = dir_lines[1][Cfg.Ways];
    v = dir_lines[1][2];
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0, w == 2 ? sms(2, 5) : '0,
               w == 2 ? 2'd3 : 2'd0);
    end
    write_tag_ram(d1);
    settle();
    op = directed_op(ReqRead, 3, m, 0, d1);
    run_op(op, r);
    expect_true(r.alloc_valid && r.alloc.new_frame && r.alloc.frame == frame(d1, 2
                ) && r.alloc.wait_victim && r.alloc.wait_victim_job == JobIdWidth'(r.job_index) &&
                    !r.alloc.wait_own,
                "directed: eviction allocation");
    expect_true(
        r.job_valid && r.job_cmd.create && !r.job_cmd.store && !r.job_cmd.hold &&
                    !r.job_cmd.counted && r.job_cmd.line == v && r.job_cmd.sms == MaxSm'(sms(
        2, 5)) && r.job_cmd.index == JobIdWidth'(r.job_index), "directed: eviction job");
    job_v = int'(r.job_cmd.index);
    run_op(directed_op(ReqVictimFill, 2, v, 3, d1), r);
    expect_dropped(r, "evicted line still being invalidated");
    run_op(directed_op(ReqRead, 4, v, 1, d1), r);
    expect_true(r.alloc_valid && r.alloc.new_frame && r.alloc.frame == frame(d1, 0
                ) && r.alloc.wait_own && int'(r.alloc.wait_own_job) == job_v &&
                    !r.alloc.wait_victim && !r.job_valid,
                "directed: miss on a line still being invalidated");
    job_finish(job_v, 1'b0);
    settle();

    // a store that dirties the only clean frame just ahead of a victim fill that picked it
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, w == 3 ? 4'h0 : 4'hf, '0, 2'd0);
    end
    write_tag_ram(d1);
    settle();
    run_pair(directed_op(ReqWrite, 2, dir_lines[1][3], 0, d1), directed_op(
             ReqVictimFill, 2, dir_lines[1][Cfg.Ways+1], 0, d1), r2, r);
    expect_true(r2.cmd_valid && r2.cmd.cmd == DataWrite && !r2.job_valid,
                "directed: store to the clean frame");
    expect_dropped(r, "frame dirtied by the op ahead");
    clear_filter();

    // a victim line with a live job merges its sharers into that job
    n = dir_lines[2][Cfg.Ways];
    p = dir_lines[2][0];
    q = dir_lines[2][Cfg.Ways+1];
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d2, w, dir_lines[2][w], ModeInclusive, 4'hf, 4'hf, w == 0 ? sms(1, 3) : '0, 2'd0);
    end
    write_tag_ram(d2);
    settle();
    run_op(directed_op(ReqVictimFill, 2, n, 0, d2), r);
    expect_dropped(r, "no clean frame");
    run_pair(directed_op(ReqWrite, 1, p, 0, d2), directed_op(ReqRead, 2, q, 0, d2), r2, r);
    expect_held_store(r2, "store to p", 1'b1, p, sms(3));
    job = int'(r2.job_cmd.index);
    expect_true(
        r.alloc_valid && r.alloc.new_frame && r.alloc.frame == frame(d2, 0
        ) && r.alloc.wait_victim && int'(r.alloc.wait_victim_job) == job && r.alloc.victim_dirty,
        "directed: victim with a live job");
    expect_true(
        r.job_valid && !r.job_cmd.create && int'(r.job_cmd.index) == job &&
                    r.job_cmd.line == p && r.job_cmd.sms == MaxSm'(sms(
        1)) && !r.job_cmd.store && !r.job_cmd.hold && r.job_cmd.counted,
        "directed: victim sharers merged into the live job");
    job_finish(job, 1'b1);
    settle();

    // atomics
    op = directed_op(ReqAtomic, 2, g, 3, d0);
    op.req.addr[ByteIdxWidth-1:0] = 5'd4;
    op.req.amo_op = AmoAdd;
    op.req.amo_size = AmoSize32;
    run_op(op, r);
    expect_true(
        r.cmd_valid && r.cmd.cmd == DataAtomic && r.cmd.offset == 5'd4 &&
                    r.cmd.amo_op == AmoAdd && r.cmd.amo_size == AmoSize32 &&
                    r.cmd.data == op.req.data && r.cmd.rsp.kind == RspAtomic &&
                    !r.cmd.hold && !r.credit_take && r.mark_valid,
        "directed: atomic on an unshared line");
    op.req.tag = next_tag;
    next_tag = next_tag + 1'b1;
    op.req.amo_size = AmoSize64;
    run_op(op, r);
    expect_true(r.cmd_valid && r.cmd.cmd == DataRespond && r.cmd.rsp.status == StatusBadRequest,
                "directed: misaligned atomic");
    op.req.tag = next_tag;
    next_tag = next_tag + 1'b1;
    op.req.addr[ByteIdxWidth-1:0] = 5'd8;
    op.req.amo_op = AmoFadd;
    run_op(op, r);
    expect_true(r.cmd.rsp.status == StatusBadRequest, "directed: 64-bit float add");
    op.req.tag = next_tag;
    next_tag = next_tag + 1'b1;
    op.req.amo_op = amo_op_e'(4'd11);
    run_op(op, r);
    expect_true(r.cmd.rsp.status == StatusBadRequest, "directed: atomic code 11");
    op.req.tag = next_tag;
    next_tag = next_tag + 1'b1;
    op.req.amo_op = AmoFadd;
    op.req.amo_size = AmoSize32;
    op.req.scope = ScopeSystem;
    run_op(op, r);
    expect_true(r.cmd.rsp.status == StatusBadRequest, "directed: system-scope atomic");
    op.req.tag = next_tag;
    next_tag = next_tag + 1'b1;
    op.req.scope = ScopeCta;
    run_op(op, r);
    expect_true(r.cmd.cmd == DataAtomic && r.cmd.amo_op == AmoFadd, "directed: float add");
    run_op(directed_op(ReqRead, 4, g, 1, d0), r);
    op = directed_op(ReqAtomic, 6, g, 1, d0);
    op.req.amo_op = AmoMax;
    run_op(op, r);
    expect_held_store(r, "atomic on a shared line", 1'b1, g, sms(4));
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    directed_replay_classes();
    directed_exposure();
    directed_admission();
    directed_order_sm();
    directed_turns();

    jobs_auto = 1'b1;
    directed  = 1'b0;
  endtask

  task automatic wait_mshrs_idle();
    int waited;
    waited = 0;
    while (busy_mshrs() > 0 && waited < StallLimit) begin
      cycle_once();
      waited++;
    end
    expect_true(busy_mshrs() == 0, "directed: misses did not end");
  endtask

  // stores and atomics that another sm may share wait for the fill instead of queueing on it
  task automatic directed_exposure();
    sample_t r;
    op_t first;
    op_t second;
    op_t third;
    logic [SetWidth-1:0] d1;
    logic [LineAddrWidth-1:0] x;
    logic [LineAddrWidth-1:0] y;
    logic [LineAddrWidth-1:0] u;
    int job;
    d1 = dir_sets[1];
    x  = dir_lines[1][0];
    y  = dir_lines[1][Cfg.Ways];
    u  = dir_lines[1][Cfg.Ways+1];
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, w < 3 ? 4'b0111 : 4'hf, 4'h0,
               w < 3 ? sms(2) : '0, w inside {3, 4} ? 2'd3 : 2'd0);
    end
    write_tag_ram(d1);
    settle();

    // a miss on a line of another sm fetches it without a target and waits for the fill
    fills_paused = 1'b1;
    replays_parked = 1'b1;
    first = directed_op(ReqWrite, 5, x, 3, d1);
    run_op(first, r);
    expect_true(
        r.alloc_valid && r.alloc.targetless && !r.alloc.store_data && !r.alloc.new_frame &&
            r.alloc.fill_sectors == 4'b1000 && r.replay_valid &&
            r.replay_op.replay_wait == WaitFill && r.replay_op.fill_live && !r.job_valid &&
            !r.cmd_valid && !r.credit_take && !r.events.miss,
        "directed: store missing a shared line did not fetch it and wait");
    fills_paused = 1'b0;
    wait_mshrs_idle();
    replays_parked = 1'b0;
    wait_leave(first.req.tag, r);
    expect_held_store(r, "store after its fetch", 1'b1, x, sms(2));
    expect_true(r.events.miss && !r.events.hit, "directed: fetched store not counted as a miss");
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // the only sharer queues on its miss, and an atomic of another sm waits for that fill
    fills_paused = 1'b1;
    replays_parked = 1'b1;
    run_op(directed_op(ReqWrite, 2, dir_lines[1][1], 3, d1), r);
    expect_true(r.alloc_valid && !r.alloc.targetless && r.alloc.store_data && !r.replay_valid &&
                    !r.credit_take, "directed: store of the only sharer did not queue on its miss");
    second = directed_op(ReqAtomic, 6, dir_lines[1][1], 3, d1);
    second.req.amo_op = AmoAdd;
    second.req.amo_size = AmoSize32;
    run_op(second, r);
    expect_true(
        r.replay_valid && r.replay_op.replay_wait == WaitFill && r.replay_op.fill_live &&
            !r.append_valid && !r.alloc_valid && !r.credit_take && !r.cmd_valid,
        "directed: atomic meeting the miss of a shared line not sent to wait");
    fills_paused = 1'b0;
    wait_mshrs_idle();
    replays_parked = 1'b0;
    wait_leave(second.req.tag, r);
    expect_held_store(r, "atomic after the fill", 1'b1, dir_lines[1][1], sms(2));
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // reads of other sms on a pending miss keep stores and atomics off it
    fills_paused = 1'b1;
    replays_parked = 1'b1;
    run_op(directed_op(ReqRead, 3, y, 0, d1), r);
    expect_true(r.alloc_valid && r.alloc.new_frame && !r.job_valid, "directed: miss of y");
    run_op(directed_op(ReqWrite, 3, y, 1, d1), r);
    expect_true(r.append_valid && r.append.store_data && !r.credit_take && !r.replay_valid,
                "directed: store behind a read of its own sm not appended");
    run_op(directed_op(ReqRead, 6, y, 2, d1), r);
    expect_true(r.append_valid, "directed: second read not appended");
    third = directed_op(ReqWrite, 3, y, 2, d1);
    run_op(third, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitFill && !r.append_valid,
                "directed: store behind reads of two sms not sent to wait");
    run_op(directed_op(ReqRead, 3, u, 0, d1), r);
    expect_true(r.alloc_valid && r.alloc.new_frame && !r.job_valid, "directed: miss of u");
    first = directed_op(ReqWrite, 4, u, 0, d1);
    run_op(first, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitFill && !r.append_valid,
                "directed: store behind a read of another sm not sent to wait");
    fills_paused = 1'b0;
    wait_mshrs_idle();
    replays_parked = 1'b0;
    wait_leave(third.req.tag, r);
    expect_held_store(r, "store after the fill of y", 1'b1, y, sms(6));
    job = int'(r.job_cmd.index);
    wait_leave(first.req.tag, r);
    expect_held_store(r, "store after the fill of u", 1'b1, u, sms(3));
    job_finish(job, 1'b1);
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // after a failed fill a store or atomic is answered with an error and not performed, while
    // a system-scope atomic, which memory performs, is not
    first = directed_op(ReqWrite, 4, dir_lines[1][2], 1, d1);
    first.fill_failed = 1'b1;
    first.fill_waited = 1'b1;
    run_op(first, r);
    expect_true(
        r.cmd_valid && r.cmd.cmd == DataRespond && r.cmd.rsp.status == StatusBusError &&
            r.cmd.rsp.kind == RspWriteAck && !r.job_valid && !r.mark_valid && !r.credit_take,
        "directed: store of a failed fill performed");
    second = directed_op(ReqAtomic, 4, dir_lines[1][2], 3, d1);
    second.req.amo_op = AmoAdd;
    second.req.amo_size = AmoSize32;
    second.fill_failed = 1'b1;
    second.fill_waited = 1'b1;
    run_op(second, r);
    expect_true(
        r.cmd_valid && r.cmd.cmd == DataRespond && r.cmd.rsp.status == StatusBusError &&
            r.cmd.rsp.kind == RspAtomic && !r.job_valid && !r.mark_valid && !r.alloc_valid,
        "directed: atomic of a failed fill performed");
    third = directed_op(ReqAtomic, 4, dir_lines[1][5], 1, d1);
    third.req.scope = ScopeSystem;
    third.req.amo_op = AmoAdd;
    third.req.amo_size = AmoSize32;
    third.fill_failed = 1'b1;
    run_op(third, r);
    expect_true(r.alloc_valid && r.alloc.system_atomic && !(r.cmd_valid && r.cmd.cmd == DataRespond),
                "directed: system-scope atomic answered for a failed fill");
    settle();
  endtask

  // a store, a removal and a merge into the job of a victim are counted and need admission
  task automatic directed_admission();
    sample_t r;
    sample_t r2;
    op_t op;
    logic [SetWidth-1:0] d1;
    logic [SetWidth-1:0] d2;
    logic [LineAddrWidth-1:0] x;
    logic [LineAddrWidth-1:0] z;
    logic [LineAddrWidth-1:0] p;
    int job;
    int job2;
    d1 = dir_sets[1];
    d2 = dir_sets[2];
    x  = dir_lines[1][0];
    z  = dir_lines[1][1];
    p  = dir_lines[2][0];
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0,
               w == 0 ? sms(2) : (w == 1 ? sms(2, 3) : (w == 2 ? sms(1, 3) : '0)), 2'd0);
    end
    write_tag_ram(d1);
    settle();

    // a store whose sharer cannot take an invalidation waits bare
    admit_knob = ~sms(2);
    op = directed_op(ReqWrite, 5, x, 0, d1);
    run_op(op, r);
    expect_true(
        r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(2) &&
            !r.credit_take && !r.job_valid && !r.cmd_valid,
        "directed: store refused for sm 2 did not wait bare");
    admit_knob = '1;
    wait_leave(op.req.tag, r);
    expect_held_store(r, "store admitted for sm 2", 1'b1, x, sms(2));
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // an admitted store without a credit waits for one
    load_way(d1, 0, x, ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
    write_tag_ram(d1);
    settle();
    credit_knob = 1'b0;
    op = directed_op(ReqWrite, 5, x, 0, d1);
    run_op(op, r);
    expect_true(
        r.replay_valid && r.replay_op.replay_wait == WaitCredit && r.refused == '0 &&
            !r.credit_take && !r.job_valid && !r.cmd_valid,
        "directed: admitted store without a credit did not wait for one");
    credit_knob = 1'b1;
    wait_leave(op.req.tag, r);
    expect_held_store(r, "store with its credit", 1'b1, x, sms(2));
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // the store right behind a counted command needs room for two at the sms it names, unless
    // the pipeline froze between them
    load_way(d1, 0, x, ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
    write_tag_ram(d1);
    settle();
    freeze_off = 1'b1;
    admit2_knob = ~sms(2);
    op = directed_op(ReqWrite, 6, z, 0, d1);
    run_pair(directed_op(ReqWrite, 5, x, 0, d1), op, r2, r);
    expect_held_store(r2, "first store of a pair", 1'b1, x, sms(2));
    job = int'(r2.job_cmd.index);
    expect_true(
        r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(2) &&
            !r.job_valid && !r.credit_take,
        "directed: store behind a counted command for the same sm admitted without room for two");
    admit2_knob = '1;
    wait_leave(op.req.tag, r);
    expect_held_store(r, "second store of a pair", 1'b1, z, sms(2, 3));
    job2 = int'(r.job_cmd.index);
    job_finish(job, 1'b1);
    job_finish(job2, 1'b1);
    settle();

    // sms that the command ahead does not name need room for one
    load_way(d1, 0, x, ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
    load_way(d1, 2, dir_lines[1][2], ModeInclusive, 4'hf, 4'h0, sms(1, 3), 2'd0);
    write_tag_ram(d1);
    settle();
    admit2_knob = ~sms(1, 3);
    run_pair(directed_op(ReqWrite, 5, x, 0, d1), directed_op(ReqWrite, 6, dir_lines[1][2], 0, d1),
             r2, r);
    expect_held_store(r2, "store naming sm 2", 1'b1, x, sms(2));
    expect_held_store(r, "store naming sms 1 and 3 behind it", 1'b1, dir_lines[1][2], sms(1, 3));
    admit2_knob = '1;
    freeze_off = 1'b0;
    job_finish(int'(r2.job_cmd.index), 1'b1);
    job_finish(int'(r.job_cmd.index), 1'b1);
    settle();

    // a system-scope atomic needs every sharer of the line it removes
    load_way(d1, 2, dir_lines[1][2], ModeInclusive, 4'hf, 4'h0, sms(1, 3), 2'd0);
    write_tag_ram(d1);
    settle();
    admit_knob = ~sms(3);
    op = directed_op(ReqAtomic, 4, dir_lines[1][2], 0, d1);
    op.req.scope = ScopeSystem;
    op.req.amo_op = AmoAdd;
    op.req.amo_size = AmoSize32;
    run_op(op, r);
    expect_true(
        r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(3) &&
            !r.alloc_valid && !r.job_valid && !r.cmd_valid,
        "directed: removal refused for sm 3 did not wait");
    admit_knob = '1;
    wait_leave(op.req.tag, r);
    expect_true(
        r.alloc_valid && r.alloc.system_atomic && r.job_valid && r.job_cmd.create &&
            r.job_cmd.counted && !r.job_cmd.store && r.job_cmd.sms == MaxSm'(sms(1, 3)),
        "directed: admitted removal without its counted job");
    job_finish(int'(r.job_cmd.index), 1'b0);
    settle();

    // a victim with a live job merges only when its sharers are admitted, and a plain eviction
    // job needs no admission
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d2, w, dir_lines[2][w], ModeInclusive, 4'hf, 4'hf,
               w == 0 ? sms(1, 3) : (w == 1 ? sms(5) : '0), 2'd0);
    end
    write_tag_ram(d2);
    settle();
    run_op(directed_op(ReqWrite, 1, p, 0, d2), r);
    expect_held_store(r, "store to the victim", 1'b1, p, sms(3));
    job = int'(r.job_cmd.index);
    admit_knob = ~sms(1);
    op = directed_op(ReqRead, 2, dir_lines[2][Cfg.Ways], 0, d2);
    run_op(op, r);
    expect_true(
        r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(1) &&
            !r.alloc_valid && !r.job_valid && !r.cmd_valid,
        "directed: merge into the job of a victim refused for sm 1 did not wait in its sm's places");
    admit_knob = '1;
    wait_leave(op.req.tag, r);
    expect_true(
        r.alloc_valid && r.alloc.frame == frame(d2, 0) && r.job_valid && !r.job_cmd.create &&
            r.job_cmd.counted && int'(r.job_cmd.index) == job && r.job_cmd.sms == MaxSm'(sms(1)),
        "directed: admitted merge into the job of a victim");
    admit_knob = '0;
    admit2_knob = '0;
    run_op(directed_op(ReqRead, 2, dir_lines[2][Cfg.Ways+1], 0, d2), r);
    expect_true(
        r.alloc_valid && r.alloc.frame == frame(d2, 1) && r.job_valid && r.job_cmd.create &&
            !r.job_cmd.counted && r.job_cmd.sms == MaxSm'(sms(5)) && r.refused == '0,
        "directed: plain eviction job held back by admission");
    admit_knob = '1;
    admit2_knob = '1;
    job_finish(job, 1'b1);
    job_finish(int'(r.job_cmd.index), 1'b0);
    settle();
  endtask

  // An older op that waits for an sm keeps only its own sm behind it, whether it was just
  // replayed ahead (T4) or comes back right behind (T0). An op that waits for a shared resource
  // still orders every sm.
  task automatic directed_order_sm();
    sample_t r;
    sample_t r2;
    op_t first;
    op_t second;
    op_t waiter;
    logic [SetWidth-1:0] d1;
    logic [SetWidth-1:0] d2;
    logic [LineAddrWidth-1:0] x;
    logic [LineAddrWidth-1:0] y;
    d1 = dir_sets[1];
    d2 = dir_sets[2];
    x  = dir_lines[1][0];
    y  = dir_lines[2][Cfg.Ways];
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0, w == 0 ? sms(2) : '0, 2'd0);
      load_way(d2, w, dir_lines[2][w], ModeInclusive, 4'hf, 4'h0, '0, 2'd0);
    end
    write_tag_ram(d1);
    write_tag_ram(d2);
    settle();

    // a store refused just ahead holds back a read of its own sm only
    replays_parked = 1'b1;
    admit_knob = ~sms(2);
    first = directed_op(ReqWrite, 5, x, 0, d1);
    run_pair(first, directed_op(ReqRead, 6, x, 1, d1), r2, r);
    expect_true(r2.replay_valid && r2.replay_op.replay_wait == WaitSm,
                "directed: store ahead of a foreign read not refused");
    expect_read(r, "read of another sm behind a refused store", d1, 0, 1'b1, 1'b0);
    admit_knob = '1;
    replays_parked = 1'b0;
    settle();
    for (int j = 0; j < Cfg.Jobs; j++) if (j_live[j]) job_finish(j, 1'b1);
    settle();
    load_way(d1, 0, x, ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
    write_tag_ram(d1);
    settle();
    replays_parked = 1'b1;
    admit_knob = ~sms(2);
    second = directed_op(ReqRead, 5, x, 1, d1);
    run_pair(directed_op(ReqWrite, 5, x, 2, d1), second, r2, r);
    expect_true(r2.replay_valid && r2.replay_op.replay_wait == WaitSm && r.replay_valid &&
                    r.replay_op.replay_wait == WaitOrder,
                "directed: read behind a refused store of its own sm not sent back for order");
    admit_knob = '1;
    replays_parked = 1'b0;
    settle();
    for (int j = 0; j < Cfg.Jobs; j++) if (j_live[j]) job_finish(j, 1'b1);
    settle();

    // a miss waiting for an mshr just ahead orders every sm
    replays_parked = 1'b1;
    alloc_knob = 1'b0;
    second = directed_op(ReqRead, 6, y, 1, d2);
    run_pair(directed_op(ReqRead, 5, y, 0, d2), second, r2, r);
    expect_true(r2.replay_valid && r2.replay_op.replay_wait == WaitMshr && r.replay_valid &&
                    r.replay_op.replay_wait == WaitOrder,
                "directed: read of another sm passed a miss waiting for an mshr");
    alloc_knob = 1'b1;
    replays_parked = 1'b0;
    settle();

    // an older replay in T0 right behind a younger one, by the wait it came back with
    for (int variant = 0; variant < 3; variant++) begin
      load_way(d1, 0, x, ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
      write_tag_ram(d1);
      settle();
      waiter = directed_op(ReqWrite, variant == 2 ? 6 : 5, x, 0, d1);
      waiter.src = SrcReplay;
      waiter.replay_wait = variant == 1 ? WaitMshr : WaitSm;
      waiter.seq = next_seq - SeqWidth'(2);
      second = directed_op(ReqRead, 6, x, 1, d1);
      second.src = SrcReplay;
      second.replay_wait = WaitMshr;
      second.seq = next_seq - SeqWidth'(1);
      replays.push_back('{op: second, ready: cycle});
      replays.push_back('{op: waiter, ready: cycle});
      issued += 2;
      burst = 1'b1;
      wait_leave(second.req.tag, r);
      burst = 1'b0;
      if (variant == 0) begin
        expect_read(r, "read ahead of an older store of another sm that waited for an sm", d1, 0,
                    1'b1, 1'b0);
      end else begin
        expect_true(r.replay_valid && r.replay_op.replay_wait == WaitOrder,
                    $sformatf("directed: read ahead of an older %s store of %s sm not sent back",
                              waiter.replay_wait.name(), variant == 2 ? "its own" : "another"));
      end
      settle();
      for (int j = 0; j < Cfg.Jobs; j++) if (j_live[j]) job_finish(j, 1'b1);
      settle();
    end
  endtask

  // Stores that wait for an sm go first: while an sm's turn is with the waiters, only a WaitSm
  // replay is admitted for it.
  task automatic directed_turns();
    sample_t r;
    op_t waiter;
    op_t later;
    op_t other;
    op_t removal;
    op_t burst_ops[$];
    logic [SetWidth-1:0] d1;
    d1 = dir_sets[1];
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0,
               w < 3 ? sms(2) : (w == 3 ? sms(3) : (w == 4 ? sms(2, 3) : '0)), 2'd0);
    end
    write_tag_ram(d1);
    settle();

    // a store refused for sm 2 holds later stores for sm 2, but not for sm 3
    replays_parked = 1'b1;
    admit_knob = ~sms(2);
    waiter = directed_op(ReqWrite, 5, dir_lines[1][0], 0, d1);
    run_op(waiter, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(2),
                "directed: first store for sm 2 not refused");
    admit_knob = '1;
    later = directed_op(ReqWrite, 6, dir_lines[1][1], 0, d1);
    run_op(later, r);
    expect_true(
        r.hold_sm_waiting && r.sm_admit[2] && r.replay_valid &&
            r.replay_op.replay_wait == WaitSm && r.refused == sms(2) && !r.job_valid,
        "directed: later store for sm 2 passed a waiting one");
    removal = directed_op(ReqAtomic, 6, dir_lines[1][2], 0, d1);
    removal.req.scope = ScopeSystem;
    removal.req.amo_op = AmoAdd;
    removal.req.amo_size = AmoSize32;
    run_op(removal, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(2) &&
                    !r.alloc_valid, "directed: removal for sm 2 passed a waiting store");
    other = directed_op(ReqWrite, 7, dir_lines[1][3], 0, d1);
    run_op(other, r);
    expect_held_store(r, "store for sm 3 beside the waiters for sm 2", 1'b1, dir_lines[1][3],
                      sms(3));
    replays_parked = 1'b0;
    wait_leave(waiter.req.tag, r);
    expect_held_store(r, "waiting store on its turn", 1'b1, dir_lines[1][0], sms(2));
    wait_leave(later.req.tag, r);
    expect_held_store(r, "later store after the waiter", 1'b1, dir_lines[1][1], sms(2));
    wait_leave(removal.req.tag, r);
    expect_true(r.alloc_valid && r.alloc.system_atomic && r.job_valid && r.job_cmd.counted &&
                    r.job_cmd.sms == MaxSm'(sms(2)), "directed: removal after the waiters");
    for (int j = 0; j < Cfg.Jobs; j++) if (j_live[j]) job_finish(j, j_store[j]);
    settle();

    // a refusal takes the turn in its own cycle, before the ingress reports a waiter
    for (int w = 0; w < 3; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
    end
    write_tag_ram(d1);
    settle();
    freeze_off = 1'b1;
    replays_parked = 1'b1;
    admit2_knob = ~sms(2);
    burst_ops.delete();
    for (int i = 0; i < 3; i++) burst_ops.push_back(directed_op(ReqWrite, 5 + i, dir_lines[1][i], 0, d1));
    run_burst(burst_ops);
    expect_held_store(burst_results[0], "store ahead of the refusal", 1'b1, dir_lines[1][0], sms(2));
    expect_true(burst_results[1].replay_valid && burst_results[1].refused == sms(2) &&
                    !burst_results[1].hold_sm_waiting,
                "directed: store behind a counted command not refused while no waiter is reported");
    expect_true(burst_results[2].replay_valid && burst_results[2].refused == sms(2) &&
                    burst_results[2].sm_admit[2] && !burst_results[2].job_valid,
                "directed: store right behind a refusal took the turn of the waiter");
    admit2_knob = '1;
    freeze_off = 1'b0;
    replays_parked = 1'b0;
    wait_leave(burst_ops[1].req.tag, r);
    expect_held_store(r, "refused store on its turn", 1'b1, dir_lines[1][1], sms(2));
    wait_leave(burst_ops[2].req.tag, r);
    expect_held_store(r, "store behind it", 1'b1, dir_lines[1][2], sms(2));
    settle();
    for (int j = 0; j < Cfg.Jobs; j++) if (j_live[j]) job_finish(j, 1'b1);
    settle();

    // a waiter admitted for sm 2 but refused for sm 3 ends only the turn of sm 2
    load_way(d1, 0, dir_lines[1][0], ModeInclusive, 4'hf, 4'h0, sms(2), 2'd0);
    load_way(d1, 3, dir_lines[1][3], ModeInclusive, 4'hf, 4'h0, sms(3), 2'd0);
    load_way(d1, 4, dir_lines[1][4], ModeInclusive, 4'hf, 4'h0, sms(2, 3), 2'd0);
    write_tag_ram(d1);
    settle();
    replays_parked = 1'b1;
    admit_knob = ~sms(2, 3);
    waiter = directed_op(ReqWrite, 5, dir_lines[1][4], 0, d1);
    run_op(waiter, r);
    expect_true(r.replay_valid && r.refused == sms(2, 3), "directed: store for sms 2 and 3 not refused");
    admit_knob = ~sms(3);
    replays_parked = 1'b0;
    wait_leave(waiter.req.tag, r);
    replays_parked = 1'b1;
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitSm && r.refused == sms(3),
                "directed: waiter not refused for sm 3 alone");
    admit_knob = '1;
    later = directed_op(ReqWrite, 6, dir_lines[1][0], 0, d1);
    run_op(later, r);
    expect_held_store(r, "store for sm 2 after the waiter was admitted for it", 1'b1,
                      dir_lines[1][0], sms(2));
    other = directed_op(ReqWrite, 6, dir_lines[1][3], 0, d1);
    run_op(other, r);
    expect_true(r.hold_sm_waiting && r.replay_valid && r.replay_op.replay_wait == WaitSm &&
                    r.refused == sms(3) && r.sm_admit[3],
                "directed: store for sm 3 passed the waiter refused for it");
    replays_parked = 1'b0;
    wait_leave(waiter.req.tag, r);
    expect_held_store(r, "waiter on the turn of sm 3", 1'b1, dir_lines[1][4], sms(2, 3));
    wait_leave(other.req.tag, r);
    expect_held_store(r, "store for sm 3 after the waiter", 1'b1, dir_lines[1][3], sms(3));
    settle();
    for (int j = 0; j < Cfg.Jobs; j++) if (j_live[j]) job_finish(j, 1'b1);
    settle();
  endtask

  // only replays that wait for an mshr-side resource hold back new allocations
  task automatic directed_replay_classes();
    sample_t r;
    op_t first;
    op_t second;
    logic [SetWidth-1:0] d1;
    logic [SetWidth-1:0] d2;
    logic [LineAddrWidth-1:0] x;
    int job;
    d1 = dir_sets[1];
    d2 = dir_sets[2];
    x  = dir_lines[1][0];

    // a read waiting for a read slot
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0, w == 0 ? sms(2) : '0,
               w == 1 ? 2'd3 : 2'd0);
    end
    write_tag_ram(d1);
    settle();
    run_op(directed_op(ReqWrite, 5, x, 0, d1), r);
    expect_held_store(r, "store that leaves a job on x", 1'b1, x, sms(2));
    job = int'(r.job_cmd.index);
    read_hold_knob = 1'b0;
    replays_parked = 1'b1;
    first = directed_op(ReqRead, 6, x, 1, d1);
    run_op(first, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitReadHold,
                "directed: read without a read slot not replayed for a read slot");
    run_op(directed_op(ReqRead, 7, dir_lines[1][Cfg.Ways], 0, d1), r);
    expect_true(r.alloc_valid && !r.replay_valid && !r.replay_waiting && !r.job_valid,
                "directed: a read waiting for a read slot held back a new miss");
    read_hold_knob = 1'b1;
    replays_parked = 1'b0;
    wait_leave(first.req.tag, r);
    expect_read(r, "read that waited for a read slot", d1, 0, 1'b0, 1'b0);
    job_finish(job, 1'b1);
    settle();

    // misses waiting for an eviction job
    // a miss in a set with a line without sharers chooses its victim again
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0, w == 0 ? sms(3) : '0,
               w == 0 ? 2'd3 : 2'd0);
    end
    write_tag_ram(d1);
    settle();
    evict_knob = 1'b0;
    replays_parked = 1'b1;
    first = directed_op(ReqRead, 4, dir_lines[1][Cfg.Ways+3], 0, d1);
    run_op(first, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitVictim && !r.job_valid,
                "directed: shared victim without an eviction job not chosen again");
    replays_parked = 1'b0;
    wait_leave(first.req.tag, r);
    expect_true(r.alloc_valid && !r.job_valid && r.alloc.frame[WayWidth-1:0] != '0,
                "directed: a miss chosen again did not take a line without sharers");
    evict_knob = 1'b1;
    settle();

    // misses in a set whose every line has sharers wait for an eviction job
    for (int w = 0; w < Cfg.Ways; w++) begin
      load_way(d1, w, dir_lines[1][w], ModeInclusive, 4'hf, 4'h0, w == 0 ? sms(3) : sms(4),
               w == 0 ? 2'd3 : 2'd0);
      load_way(d2, w, dir_lines[2][w], ModeInclusive, 4'hf, 4'h0, '0, 2'd0);
    end
    write_tag_ram(d1);
    write_tag_ram(d2);
    settle();
    evict_knob = 1'b0;
    replays_parked = 1'b1;
    first = directed_op(ReqRead, 4, dir_lines[1][Cfg.Ways], 0, d1);
    run_op(first, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitEvictJob,
                "directed: miss without an eviction job not replayed for one");
    evict_knob = 1'b1;
    second = directed_op(ReqRead, 5, dir_lines[1][Cfg.Ways+1], 0, d1);
    run_op(second, r);
    expect_true(
        r.evict_job_ok && r.evict_waiting && r.replay_valid &&
                    r.replay_op.replay_wait == WaitEvictJob && !r.job_valid,
        "directed: a new miss took an eviction job from a waiting replay");
    run_op(directed_op(ReqRead, 6, dir_lines[2][Cfg.Ways], 0, d2), r);
    expect_true(r.alloc_valid && !r.replay_valid && !r.job_valid && r.evict_waiting,
                "directed: a replay waiting for an eviction job held back a miss that needs none");
    replays_parked = 1'b0;
    wait_leave(first.req.tag, r);
    expect_true(r.alloc_valid && r.job_valid && r.job_cmd.create && !r.job_cmd.store,
                "directed: replayed miss did not take the eviction job");
    job_finish(int'(r.job_cmd.index), 1'b0);
    wait_leave(second.req.tag, r);
    expect_true(r.alloc_valid && r.job_valid && r.job_cmd.create,
                "directed: second replayed miss did not allocate with an eviction job");
    job_finish(int'(r.job_cmd.index), 1'b0);
    settle();

    // a miss waiting for an mshr
    alloc_knob = 1'b0;
    replays_parked = 1'b1;
    first = directed_op(ReqRead, 4, dir_lines[2][Cfg.Ways+1], 0, d2);
    run_op(first, r);
    expect_true(r.replay_valid && r.replay_op.replay_wait == WaitMshr,
                "directed: miss without an mshr not replayed for one");
    alloc_knob = 1'b1;
    run_op(directed_op(ReqRead, 5, dir_lines[2][Cfg.Ways+2], 0, d2), r);
    expect_true(
        r.alloc_ok && r.replay_waiting && r.replay_valid &&
                    r.replay_op.replay_wait == WaitMshr && !r.alloc_valid,
        "directed: a new miss passed a replay waiting for an mshr");
    run_op(directed_op(ReqRead, 6, dir_lines[2][1], 0, d2), r);
    expect_read(r, "hit while a replay waits for an mshr", d2, 1, 1'b1, 1'b0);
    replays_parked = 1'b0;
    settle();
    expect_true(
        replay_reasons[WaitReadHold] > 0 && replay_reasons[WaitEvictJob] > 0 &&
                    replay_reasons[WaitMshr] > 0,
        "directed: a replay class was not seen");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    issued = 0;
    answered = 0;
    credits_taken = 0;
    credits_released = 0;
    turn_refusals = 0;
    turn_serves = 0;
    foreign_passes = 0;
    left_count = 0;
    next_seq = 16'hfc00;
    next_tag = 8'h80;
    last_set_pick = 0;
    last_line_pick = 0;
    last_left_known = 1'b0;
    unblock_expected = 1'b0;
    strict = 1'b1;
    directed = 1'b0;
    burst = 1'b0;
    jobs_auto = 1'b1;
    fills_paused = 1'b0;
    read_hold_knob = 1'b1;
    evict_knob = 1'b1;
    alloc_knob = 1'b1;
    replays_parked = 1'b0;
    epoch_now = 48'd5;
    ops_left = 0;
    mirror_t2_valid = 1'b0;
    mirror_t3_valid = 1'b0;
    mirror_t2_line = '0;
    mirror_t3_line = '0;
    for (int s = 0; s < Cfg.Sets; s++) begin
      for (int w = 0; w < Cfg.Ways; w++) begin
        model[s][w] = '{
            valid: 0,
            busy: 0,
            line: '0,
            sector_valid: '0,
            sector_dirty: '0,
            sharers: '0,
            inv_pending: 0,
            mode: ModeInclusive,
            rrpv: 0,
            busy_cleared: 0,
            busy_marked: 0
        };
      end
    end
    for (int i = 0; i < Cfg.Mshrs; i++) begin
      m_valid[i] = 1'b0;
      m_closed[i] = 1'b0;
      m_count[i] = 0;
      m_line[i] = '0;
      m_wait_victim[i] = 1'b0;
      m_wait_own[i] = 1'b0;
      m_read_any[i] = 1'b0;
      m_read_many[i] = 1'b0;
      m_read_sm[i] = '0;
    end
    for (int j = 0; j < Cfg.Jobs; j++) begin
      j_used[j] = 1'b0;
      j_live[j] = 1'b0;
      j_store[j] = 1'b0;
      j_line[j] = '0;
      j_set[j] = '0;
      j_holders[j] = 0;
    end
    for (int i = 0; i < TrackerSlots; i++) begin
      t_valid[i] = 1'b0;
      t_line[i]  = '0;
    end
    for (int i = 0; i < RegionSlots; i++) region_mode[i] = ModeInclusive;
    clear_filter();
    test_sets[0] = SetWidth'(5);
    test_sets[1] = SetWidth'(Cfg.Sets / 2 + 3);
    test_sets[2] = SetWidth'(Cfg.Sets - 1);
    dir_sets[0]  = SetWidth'(9);
    dir_sets[1]  = SetWidth'(11);
    dir_sets[2]  = SetWidth'(13);
    for (int s = 0; s < TestSets; s++) begin
      for (int l = 0; l < LinesPerSet; l++) begin
        logic [LineAddrWidth-1:0] tag;
        tag = LineAddrWidth'({$urandom, $urandom}) &
            ((LineAddrWidth'(1) << line_tag_width(Cfg)) - 1);
        lines[s][l] = line_from_tag(Cfg, tag, MaxSetIdWidth'(test_sets[s]));
        if (set_hash(Cfg, lines[s][l]) != MaxSetIdWidth'(test_sets[s])) begin
          fail("test line does not hash to its set");
        end
        tag = LineAddrWidth'({$urandom, $urandom}) &
            ((LineAddrWidth'(1) << line_tag_width(Cfg)) - 1);
        dir_lines[s][l] = line_from_tag(Cfg, tag, MaxSetIdWidth'(dir_sets[s]));
        dir_mode[s][l] = ModeInclusive;
      end
    end

    issue_valid = 1'b0;
    issue_op = '0;
    inject_valid = 1'b0;
    inject_op = '0;
    jobdone_valid = 1'b0;
    jobdone_op = '0;
    alloc_ok = 1'b0;
    alloc_index = '0;
    pool_ok = 1'b0;
    pool_index = '0;
    wb_ok = 1'b0;
    wb_index = '0;
    tracker_ok = 1'b0;
    tracker_index = '0;
    job_ok = 1'b0;
    job_index = '0;
    evict_job_ok = 1'b0;
    held_index = '0;
    read_hold_ok = 1'b0;
    share_mode = ModeInclusive;
    epoch = '0;
    cmd_almost_full = 1'b0;
    low_budget = 1'b0;
    credit_ok = 1'b1;
    sm_admit = '1;
    sm_admit2 = '1;
    admit_knob = '1;
    admit2_knob = '1;
    credit_knob = 1'b1;
    freeze_off = 1'b0;
    counted_last = '0;
    admit_now = '1;
    replay_waiting = 1'b0;
    evict_waiting = 1'b0;
    hold_sm_waiting = 1'b0;
    turn_known = '0;
    turn_maybe = '0;
    turn_block = '0;
    turn_block_maybe = '0;
    turn_waiter = 1'b0;
    turn_decided = 1'b0;
    turn_needs = '0;
    served_sure = '0;
    served_maybe = '0;
    for (int i = 0; i < replay_entries(Cfg); i++) begin
      replay_entry_valid[i] = 1'b0;
      replay_entry_line[i]  = '0;
      replay_entry_seq[i]   = '0;
      replay_entry_sm[i]    = '0;
      replay_entry_wait[i]  = WaitMshr;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    expect_true(!issue_ready && !inject_ready && !jobdone_ready && !init_done,
                "ready during reset");
    repeat (Cfg.Sets - 1) begin
      @(posedge clk);
      #1;
      expect_true(!issue_ready && !jobdone_ready && !init_done, "ready before the tag walk ends");
    end
    @(posedge clk);
    #1;
    expect_true(init_done && issue_ready && jobdone_ready, "tag walk did not end after one pass");

    run_phase(1'b1, StrictOps);
    directed_phase();
    preload();
    for (int i = 0; i < RegionSlots; i++) region_mode[i] = line_mode_e'($urandom_range(1));
    run_phase(1'b0, RandomOps);

    expect_true(issued == answered, $sformatf("%0d requests, %0d answers", issued, answered));
    expect_true(credits_taken == credits_released, $sformatf(
                "credits: %0d taken, %0d released with their jobs", credits_taken, credits_released));
    expect_true(
        allocs_seen > 0 && evictions_seen > 0 && appends_seen > 0 && hits_seen > 0 &&
                replays_seen > 0 && fill_errors_seen > 0,
        "a pipeline case was never reached");
    expect_true(
        tracked_seen > 0 && hinted_seen > 0 && sectors_dropped > 0 && held_reads_seen > 0 &&
                    held_writes_seen > 0 && store_jobs_seen > 0 && merges_seen > 0 &&
                    evict_jobs_seen > 0 && evict_merges_seen > 0 && own_waits_seen > 0,
        "a tracking case was never reached");
    expect_true(
        fills_kept > 0 && fills_dropped > 0 && jobdone_cleared > 0 && jobdone_kept > 0 &&
                    atomics_seen > 0 && tracked_descriptors > 0 && hinted_descriptors > 0,
        "a victim fill, job-done or fill-done case was never reached");
    expect_true(
        throughs_seen > 0 && fetches_seen > 0 && waited_hits > 0 && removes_seen > 0 &&
            removes_dirty > 0 && removes_shared > 0 && fill_failed_answered > 0,
        "a system-scope case was never reached");
    expect_true(replay_reasons[WaitSm] > 0 && replay_reasons[WaitCredit] > 0 &&
                replay_reasons[WaitFill] > 0,
                "a store never waited for admission, a credit or a fill");
    expect_true(
        exposed_fetches > 0 && pending_waits > 0 && queued_writes > 0 && target_writes > 0 &&
            failed_nonsystem > 0 && refused_stores > 0 && refused_removes > 0 &&
            refused_merges > 0 && refused_second > 0,
        "a case of admission or of the fill wait was never reached");
    expect_true(turn_refusals > 0 && turn_serves > 0 && foreign_passes > 0,
                "a turn of the waiters or a pass of another sm's waiter was never reached");
    $display("tagpipe: %0d write-throughs, %0d fetches, %0d hits after a fill wait", throughs_seen,
             fetches_seen, waited_hits);
    $display("tagpipe: %0d stores and atomics answered after a failed fill, %0d of them not system scope",
             fill_failed_answered, failed_nonsystem);
    $display("tagpipe: %0d fetches and %0d pending misses waited for, %0d stores queued, %0d store targets",
             exposed_fetches, pending_waits, queued_writes, target_writes);
    $display("tagpipe: refused %0d stores, %0d removals, %0d victim merges, %0d for room for two",
             refused_stores, refused_removes, refused_merges, refused_second);
    $display("tagpipe: %0d refusals for the turn of waiters, %0d turns ended by waiters, %0d ops past a waiter of another sm",
             turn_refusals, turn_serves, foreign_passes);
    $display("tagpipe: %0d system-scope atomics, %0d with dirty sectors, %0d with sharers",
             removes_seen, removes_dirty, removes_shared);
    $display("tagpipe: %0d requests, %0d hits, %0d allocations, %0d dirty evictions, %0d appends",
             issued, hits_seen, allocs_seen, evictions_seen, appends_seen);
    $display("tagpipe: %0d replays, %0d failed fills, %0d atomics", replays_seen, fill_errors_seen,
             atomics_seen);
    $display(
        "tagpipe: replays waiting for an mshr %0d, a pool entry %0d, a read slot %0d, an eviction job %0d, order %0d, admission %0d, a credit %0d, a fill %0d",
        replay_reasons[WaitMshr], replay_reasons[WaitPool], replay_reasons[WaitReadHold],
        replay_reasons[WaitEvictJob], replay_reasons[WaitOrder], replay_reasons[WaitSm],
        replay_reasons[WaitCredit], replay_reasons[WaitFill]);
    $display("tagpipe: %0d tracked, %0d hinted, %0d sectors dropped, %0d/%0d held reads/writes",
             tracked_seen, hinted_seen, sectors_dropped, held_reads_seen, held_writes_seen);
    $display("tagpipe: %0d store jobs, %0d merges, %0d eviction jobs, %0d eviction merges",
             store_jobs_seen, merges_seen, evict_jobs_seen, evict_merges_seen);
    $display("tagpipe: %0d own-line waits, %0d/%0d victim fills kept/dropped", own_waits_seen,
             fills_kept, fills_dropped);
    $display("tagpipe: %0d/%0d job-done ops cleared/kept, %0d/%0d descriptors tracked/hinted",
             jobdone_cleared, jobdone_kept, tracked_descriptors, hinted_descriptors);
    $display("tagpipe: %0d checks", checks);
    if (errors == 0) $display("tb_tagpipe: 1 passed, 0 failed");
    else $display("tb_tagpipe: 0 passed, 1 failed");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
