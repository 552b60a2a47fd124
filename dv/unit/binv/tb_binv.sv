module tb_binv;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int Jobs = Cfg.Jobs;
  localparam int NumSm = Cfg.NumSm;
  localparam int Slots = Cfg.HeldResps;
  localparam int LineCount = Cfg.Jobs + 16;
  localparam int TagCount = 1 << ReqTagWidth;
  localparam int LineTagWidth = line_tag_width(Cfg);
  localparam int SetWidth = set_width(Cfg);

  // rules of the unit that the model follows
  localparam int Quarantine = 4;
  localparam int ReadMargin = 8;
  localparam int TargetMargin = 4;
  localparam int LowJobs = 4;

  // bounds of the liveness checks
  localparam int FreeLimit = 4 * Cfg.Jobs;
  localparam int ReleaseLimit = Cfg.HeldResps + 8;
  localparam int DrainLimit = 20000;

  logic                             clk;
  logic                             rst_n;
  logic        [ LineAddrWidth-1:0] job_cam_line;
  logic                             job_cam_hit;
  logic        [    JobIdWidth-1:0] job_cam_index;
  logic        [ LineAddrWidth-1:0] victim_cam_line;
  logic        [ MaxSetIdWidth-1:0] victim_cam_set;
  logic        [  LineTagWidth-1:0] victim_cam_tag;
  logic                             victim_cam_hit;
  logic        [    JobIdWidth-1:0] victim_cam_index;
  logic        [    JobIdWidth-1:0] job_status_index;
  job_status_t                      job_status;
  logic        [    JobIdWidth-1:0] victim_status_index;
  job_status_t                      victim_status;
  logic                             job_ok;
  logic        [    JobIdWidth-1:0] job_index;
  logic                             evict_job_ok;
  logic        [MaxHeldIdWidth-1:0] held_index;
  logic                             read_hold_ok;
  logic                             target_hold_ok;
  logic                             job_valid;
  job_cmd_t                         job_cmd;
  logic                             job_done_valid;
  logic        [    JobIdWidth-1:0] job_done_index;
  logic                             jobdone_valid;
  op_t                              jobdone_op;
  logic                             jobdone_ready;
  logic                             held_valid;
  logic        [MaxHeldIdWidth-1:0] held_slot;
  logic        [     SmIdWidth-1:0] held_sm;
  rsp_t                             held_rsp;
  logic                             rsp_valid;
  logic        [     SmIdWidth-1:0] rsp_sm;
  rsp_t                             rsp;
  logic                             rsp_ready;
  logic                             credit_return;
  logic                             unblock;
  logic        [         NumSm-1:0] sm_admit;
  logic        [         NumSm-1:0] sm_admit2;
  logic        [         NumSm-1:0] refused;
  logic                             sm_unblock;
  logic                             victim_counted;
  logic                             inv_valid           [NumSm];
  inv_t                             inv                 [NumSm];
  logic                             inv_credit          [NumSm];
  logic                             ack_valid           [NumSm];
  ack_t                             ack                 [NumSm];
  logic        [              15:0] budget;
  logic        [              15:0] window;
  logic        [              15:0] low_mark;
  logic                             low_budget;
  logic        [       SmIdWidth:0] back_inv_count;

  bxw_binv #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .job_cam_line_i       (job_cam_line),
      .job_cam_hit_o        (job_cam_hit),
      .job_cam_index_o      (job_cam_index),
      .victim_cam_set_i     (victim_cam_set),
      .victim_cam_tag_i     (victim_cam_tag),
      .victim_cam_hit_o     (victim_cam_hit),
      .victim_cam_index_o   (victim_cam_index),
      .job_status_index_i   (job_status_index),
      .job_status_o         (job_status),
      .victim_status_index_i(victim_status_index),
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
      .held_index_i         (held_slot),
      .held_sm_i            (held_sm),
      .held_rsp_i           (held_rsp),
      .rsp_valid_o          (rsp_valid),
      .rsp_sm_o             (rsp_sm),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready),
      .credit_return_o      (credit_return),
      .unblock_o            (unblock),
      .sm_admit_o           (sm_admit),
      .sm_admit2_o          (sm_admit2),
      .refused_i            (refused),
      .sm_unblock_o         (sm_unblock),
      .inv_valid_o          (inv_valid),
      .inv_o                (inv),
      .inv_credit_i         (inv_credit),
      .ack_valid_i          (ack_valid),
      .ack_i                (ack),
      .budget_i             (budget),
      .window_i             (window),
      .low_mark_i           (low_mark),
      .low_budget_o         (low_budget),
      .back_inv_count_o     (back_inv_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model of the jobs, kept from the commands, acknowledges and
  // the invalidations seen on the links
  bit                       job_live_valid    [ Jobs];
  bit                       job_store         [ Jobs];
  bit                       job_counted       [ Jobs];
  logic [LineAddrWidth-1:0] job_line          [ Jobs];
  logic [MaxSetIdWidth-1:0] job_set           [ Jobs];
  logic [        NumSm-1:0] job_send          [ Jobs];
  logic [        NumSm-1:0] job_ack           [ Jobs];
  logic [        NumSm-1:0] job_fresh         [ Jobs];
  int                       job_serial        [ Jobs];
  int                       job_dead_from     [ Jobs];
  int                       job_stuck         [ Jobs];
  int                       index_free_from   [ Jobs];
  bit                       index_evict       [ Jobs];
  int                       send_wait         [ Jobs] [   NumSm];
  int                       serial_dead       [int];
  int                       serial_freed      [int];
  int                       next_serial;

  // held slots
  bit                       slot_used         [Slots];
  bit                       slot_read         [Slots];
  int                       slot_serial       [Slots];
  bit                       slot_sent         [Slots];
  bit                       slot_arrived      [Slots];
  int                       slot_arrived_from [Slots];
  int                       slot_due          [Slots];
  bit                       slot_out          [Slots];
  int                       slot_wait         [Slots];
  logic [    SmIdWidth-1:0] slot_sm           [Slots];
  rsp_t                     slot_rsp          [Slots];
  bit                       tag_busy          [NumSm] [TagCount];
  int                       read_used;
  int                       store_outstanding;

  // links and budget, with windows as seen at the port
  int                       credit            [NumSm];
  int                       window_sent       [NumSm];
  int                       window_start;
  int                       window_length;
  int                       window_budget;
  int                       window_earlier;
  int                       budget_earlier;
  bit                       settings_fresh;
  bit                       low_expected;
  int                       window_serial;
  int                       watch_sm;
  int                       watch_cycles      [    $];
  int                       watch_counted     [int];
  int                       watch_evict       [int];

  // send rules per sm: the turn that refused stores ask for, and a shortfall of tokens that
  // a lower budget excuses
  bit                       want              [NumSm];
  bit                       refused_window    [NumSm];
  bit                       admitted_window   [NumSm];
  bit                       excused           [NumSm];
  logic [        NumSm-1:0] admit_seen;
  logic [        NumSm-1:0] admit2_seen;
  logic [        NumSm-1:0] named_last;
  logic [        NumSm-1:0] refused_last;
  logic [        NumSm-1:0] asked_since_wake;
  logic [        NumSm-1:0] owed_wake;
  bit                       boundary_seen;
  bit                       flags_known;

  // l1 of every sm
  typedef struct {
    int job;
    int due;
  } l1_inv_t;
  typedef struct {
    int arrived;
    int due;
  } l1_credit_t;
  l1_inv_t    l1_invs       [NumSm] [$];
  l1_credit_t l1_credits    [NumSm] [$];
  int         l1_buffer     [NumSm];
  bit         l1_ack_on     [NumSm];
  bit         l1_credit_on  [NumSm];
  bit         forced_ack    [NumSm];
  int         forced_ack_job[NumSm];
  bit         forced_credit [NumSm];

  // expected outputs still to come
  typedef struct {
    logic [LineAddrWidth-1:0] line;
    logic [MaxSetIdWidth-1:0] set;
  } jobdone_t;
  jobdone_t                     jobdone_expected      [        $];
  int                           unblock_due           [        $];
  int                           credit_due            [        $];

  // what the last cycle showed
  bit                           done_seen;
  int                           done_index;
  bit                           rsp_taken;
  int                           rsp_slot;
  bit                           rsp_stalled;
  rsp_t                         rsp_last;
  logic     [    SmIdWidth-1:0] rsp_sm_last;

  // stimulus settings
  int                           command_percent;
  int                           ack_delay_max;
  int                           credit_delay_max;
  int                           held_delay_max;
  int                           late_held_percent;
  int                           rsp_ready_percent;
  int                           jobdone_ready_percent;
  int                           settings_churn;
  int                           weight_store_create;
  int                           weight_evict_create;
  int                           weight_store_merge;
  int                           weight_read;
  int                           weight_evict_merge;
  bit                           traffic_on;
  bit                           arrivals_on;
  logic     [LineAddrWidth-1:0] lines                 [LineCount];

  typedef struct {
    bit                       valid;
    bit                       once;
    bit                       create;
    bit                       store;
    logic [LineAddrWidth-1:0] line;
    logic [NumSm-1:0]         sms;
    bit                       hold;
    bit                       hold_read;
    int                       job;
  } plan_t;
  plan_t plan;
  // what became of the last planned command: issued, or refused for the sms it names
  bit    plan_issued;
  bit    plan_refused;

  int    cycle;
  int    errors;
  bit    in_reset;
  int    reset_left;
  bit    reset_busy;
  bit    release_create;
  event  cycle_done;

  // events that the run must reach
  int    commands;
  int    creates;
  int    merges;
  int    sends;
  int    acks;
  int    releases;
  int    jobdones;
  int    cov_merge_keeps_alive;
  int    cov_merge_into_death;
  int    cov_create_with_death;
  int    cov_create_on_dead_line;
  int    cov_held_before_death;
  int    cov_held_after_free;
  int    cov_many_acks;
  int    cov_credit_with_send;
  int    cov_index_reused_early;
  int    cov_out_of_tokens;
  int    cov_refused;
  int    cov_refused_second;
  int    cov_refused_wake;
  int    cov_unblocked;
  int    cov_admit_second;
  int    cov_lock;
  int    cov_want;
  int    cov_evict_sent;
  int    cov_counted_sent;
  int    cov_excused;
  int    cov_victim_counted;
  int    cov_admit_under_lock;
  int    cov_evict_admit_first;
  int    cov_evict_admit_second;
  int    cov_boundary_admit;
  int    cov_wake_filtered;
  int    cov_boundary_quiet;
  int    cov_beside_eviction;
  int    cov_out_of_credits;
  int    cov_jobdone_full;
  int    cov_read_hold_refused;
  int    cov_evict_refused;
  int    cov_low_budget;
  int    cov_low_evictions;
  int    cov_rsp_stall;
  int    cov_window_one;
  int    cov_reset_busy;
  int    cov_create_first_cycle;
  int    cov_table_full;
  int    cov_waiter_served;
  int    cov_victim_hit;
  int    cov_victim_near_miss;
  int    cov_lookup_new_job;
  int    cov_status_new_job;
  int    new_job;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "tb_binv: FAIL, stopped after %0d errors", errors);
  endfunction

  function automatic bit job_is_live(int j);
    return job_live_valid[j] && (job_send[j] | job_ack[j]) != '0;
  endfunction

  function automatic bit line_live(logic [LineAddrWidth-1:0] line);
    for (int j = 0; j < Jobs; j++) begin
      if (job_is_live(j) && job_line[j] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit index_available(int j);
    return !job_live_valid[j] && index_free_from[j] <= cycle;
  endfunction

  function automatic int available_jobs();
    int count;
    count = 0;
    for (int j = 0; j < Jobs; j++) if (index_available(j)) count++;
    return count;
  endfunction

  function automatic int evictions_in_use_at(int when);
    int count;
    count = 0;
    for (int j = 0; j < Jobs; j++) begin
      if (job_live_valid[j] && !job_store[j]) count++;
      else if (!job_live_valid[j] && index_evict[j] && index_free_from[j] > when) count++;
    end
    return count;
  endfunction

  function automatic int evictions_in_use();
    return evictions_in_use_at(cycle);
  endfunction

  // tokens left for an invalidation that reaches the port in this cycle
  function automatic int tokens_left(int s);
    return window_budget - window_sent[s];
  endfunction

  function automatic int free_slots();
    int count;
    count = 0;
    for (int h = 0; h < Slots; h++) if (!slot_used[h]) count++;
    return count;
  endfunction

  function automatic bit sm_owed(int s);
    for (int j = 0; j < Jobs; j++) if (job_live_valid[j] && job_send[j][s]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int random_live_job();
    int candidates[$];
    for (int j = 0; j < Jobs; j++) if (job_is_live(j)) candidates.push_back(j);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int random_counted_job();
    int candidates[$];
    for (int j = 0; j < Jobs; j++) if (job_is_live(j) && job_counted[j]) candidates.push_back(j);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // sms of a counted command that T3 cannot admit in this cycle: an sm named by the counted
  // command of the last cycle needs the second flag
  function automatic logic [NumSm-1:0] not_admitted(logic [NumSm-1:0] sms);
    return sms & ~((named_last & sm_admit2) | (~named_last & sm_admit));
  endfunction

  function automatic logic [NumSm-1:0] job_cover(int j);
    return job_send[j] | job_ack[j];
  endfunction

  function automatic int pick_free_line();
    for (int attempt = 0; attempt < 8; attempt++) begin
      int k;
      k = $urandom_range(LineCount - 1);
      if (!line_live(lines[k])) return k;
    end
    return -1;
  endfunction

  function automatic logic [NumSm-1:0] random_sms(bit nonzero);
    logic [NumSm-1:0] sms;
    int style;
    style = $urandom_range(3);
    sms   = '0;
    if (style == 0) begin
      sms[$urandom_range(NumSm-1)] = 1'b1;
    end else if (style == 1) begin
      for (int s = 0; s < NumSm; s++) sms[s] = $urandom_range(7) == 0;
    end else if (style == 2) begin
      for (int s = 0; s < NumSm; s++) sms[s] = 1'($urandom_range(1));
    end else begin
      for (int k = 0; k < 3; k++) sms[$urandom_range(NumSm-1)] = 1'b1;
    end
    if (nonzero && sms == '0) sms[$urandom_range(NumSm-1)] = 1'b1;
    return sms;
  endfunction

  function automatic logic [SectorBits-1:0] random_sector();
    logic [SectorBits-1:0] value;
    for (int w = 0; w < SectorBits / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // job model: the state of one cycle from that of the last one
  task automatic advance_model();
    int prev;
    int j;
    bit opened;
    bit choice_end;
    int budget_before;
    bit send_counted[NumSm];
    bit send_evict[NumSm];
    int ack_count[Jobs];
    logic [NumSm-1:0] earlier[Jobs];
    logic [NumSm-1:0] acked[Jobs];
    prev = cycle - 1;

    // port window of this cycle, which takes the settings of two cycles
    // before it opens, and the first one those of the first cycle out of reset
    if (settings_fresh) begin
      window_length  = int'(window);
      window_budget  = int'(budget);
      window_earlier = int'(window);
      budget_earlier = int'(budget);
      settings_fresh = 1'b0;
    end
    opened = 1'b0;
    budget_before = window_budget;
    if (cycle == window_start + window_length) begin
      window_start  = cycle;
      window_length = window_earlier;
      window_budget = budget_earlier;
      for (int s = 0; s < NumSm; s++) window_sent[s] = 0;
      opened = 1'b1;
      window_serial++;
    end
    window_earlier = int'(window);
    budget_earlier = int'(budget);

    // Send rules of the last cycle, from the state that the unit held in it: tokens of the
    // window of its choice (the port window of this cycle), link credits, counted and eviction
    // invalidations in the table, and the counted ones of the registered command (fresh).
    // The choice window of the last cycle ended there when the port window ends in this one.
    choice_end = cycle == window_start + window_length - 1;
    for (int s = 0; s < NumSm; s++) begin
      int tokens;
      int links;
      int counted;
      int queued;
      bit evicting;
      bit lock;
      bit drop;
      bit excuse;
      bit refused_now;
      bit admitted_now;
      tokens   = tokens_left(s);
      links    = credit[s];
      counted  = 0;
      queued   = 0;
      evicting = 1'b0;
      for (j = 0; j < Jobs; j++) begin
        if (job_live_valid[j] && job_send[j][s]) begin
          if (job_fresh[j][s]) queued += int'(job_counted[j]);
          else if (job_counted[j]) counted++;
          else evicting = 1'b1;
        end
      end
      lock = evicting && links - counted >= 1 && tokens - counted >= 1 + int'(want[s]);
      if (lock) cov_lock++;
      if (want[s]) cov_want++;
      if (flags_known) begin
        if (admit_seen[s] != (tokens - counted >= 1 + int'(lock) && links - counted >= 1 + int'(lock)))
          fail($sformatf(
               "sm %0d admit flag %0d with %0d tokens, %0d link credits, %0d counted, lock %0d",
               s,
               admit_seen[s],
               tokens,
               links,
               counted,
               lock
               ));
        if (admit2_seen[s] != (tokens - counted >= 2 + int'(lock) && links - counted >= 2 + int'(lock)))
          fail($sformatf(
               "sm %0d second admit flag %0d with %0d tokens, %0d link credits, %0d counted, lock %0d",
               s,
               admit2_seen[s],
               tokens,
               links,
               counted,
               lock
               ));
      end
      send_counted[s] = counted > 0 && tokens >= 1 && links >= 1;
      send_evict[s] = counted == 0 && evicting && lock && tokens - queued >= 1 && links - queued >= 1;
      admitted_now = job_valid && job_cmd.counted && job_cmd.sms[s];
      if (lock && admitted_now) cov_admit_under_lock++;
      if (send_evict[s] && admitted_now) begin
        if (queued == 0) cov_evict_admit_first++;
        else cov_evict_admit_second++;
      end
      if (choice_end && admitted_now && counted + queued > 0) cov_boundary_admit++;

      // counted invalidations never outnumber the tokens, unless a lower budget opened the
      // window and the shortfall has lasted since
      drop = opened && window_budget < budget_before;
      excuse = drop || excused[s];
      if (tokens < counted + queued) begin
        if (excuse) cov_excused++;
        else
          fail($sformatf(
               "sm %0d has %0d tokens for %0d counted invalidations", s, tokens, counted + queued));
      end
      excused[s]   = excuse && tokens < counted + queued;

      // link credits cover the counted invalidations without exception
      if (links < counted + queued)
        fail($sformatf(
             "sm %0d has %0d link credits for %0d counted invalidations", s, links, counted + queued));

      // the turn of the stores
      refused_now  = refused[s];
      if (choice_end) begin
        want[s] = (refused_window[s] || refused_now) && !(admitted_window[s] || admitted_now);
        refused_window[s] = 1'b0;
        admitted_window[s] = 1'b0;
      end else begin
        want[s] = want[s] || refused_now;
        refused_window[s] = refused_window[s] || refused_now;
        admitted_window[s] = admitted_window[s] || admitted_now;
      end
    end
    flags_known   = 1'b1;
    boundary_seen = choice_end;

    // low budget of the last cycle, whose choice lands in this port window
    begin
      bit tokens_low;
      bit jobs_low;
      bit evictions_full;
      tokens_low = 1'b0;
      for (int s = 0; s < NumSm; s++) if (tokens_left(s) < int'(low_mark)) tokens_low = 1'b1;
      jobs_low = available_jobs_at(prev) < LowJobs;
      evictions_full = evictions_in_use_at(prev) >= Cfg.EvictJobs;
      low_expected = tokens_low || jobs_low || evictions_full;
      if (evictions_full && !tokens_low && !jobs_low) cov_low_evictions++;
    end

    for (j = 0; j < Jobs; j++) begin
      earlier[j] = job_send[j] | job_ack[j];
      acked[j] = '0;
      ack_count[j] = 0;
    end

    // invalidations chosen in the last cycle
    for (int s = 0; s < NumSm; s++) begin
      if (!inv_valid[s]) begin
        if (send_counted[s]) fail($sformatf("sm %0d kept a counted invalidation it could send", s));
        if (send_evict[s])
          fail($sformatf("sm %0d kept an eviction invalidation under its lock", s));
        for (j = 0; j < Jobs; j++) begin
          if (job_live_valid[j] && job_send[j][s] && !job_fresh[j][s]) begin
            if (credit[s] > 0 && tokens_left(s) == 0) cov_out_of_tokens++;
            if (credit[s] == 0 && tokens_left(s) > 0) cov_out_of_credits++;
            break;
          end
        end
        continue;
      end
      j = int'(inv[s].job);
      if (j >= Jobs || !job_live_valid[j] || !job_send[j][s]) begin
        fail($sformatf("invalidation of job %0d to sm %0d, which it does not owe", j, s));
        continue;
      end
      if (job_counted[j]) begin
        cov_counted_sent++;
        if (!send_counted[s])
          fail($sformatf("sm %0d sent a counted invalidation without a token or link credit", s));
      end else begin
        cov_evict_sent++;
        if (!send_evict[s])
          fail($sformatf(
               "sm %0d sent an eviction invalidation outside its lock or ahead of counted ones", s
               ));
      end
      if (job_fresh[j][s])
        fail($sformatf("invalidation of job %0d to sm %0d in the cycle of its command", j, s));
      if (inv[s].line != job_line[j])
        fail($sformatf("invalidation of job %0d carries the wrong line", j));
      if (credit[s] == 0) fail($sformatf("sm %0d sent without a credit", s));
      if (credit[s] == 1 && inv_credit[s]) cov_credit_with_send++;
      job_send[j][s] = 1'b0;
      job_ack[j][s]  = 1'b1;
      credit[s]--;
      window_sent[s]++;
      sends++;
      if (s == watch_sm) begin
        watch_cycles.push_back(cycle);
        if (job_counted[j]) watch_counted[window_serial]++;
        else watch_evict[window_serial]++;
      end
      if (window_sent[s] > window_budget)
        fail($sformatf(
             "sm %0d received %0d invalidations in the window opened at cycle %0d, budget %0d",
             s,
             window_sent[s],
             window_start,
             window_budget
             ));
      if (window_length == 1) cov_window_one++;
      send_wait[j][s] = 0;
      for (int k = 0; k < Jobs; k++) begin
        if (job_live_valid[k] && job_send[k][s] && job_counted[k] == job_counted[j]) begin
          send_wait[k][s]++;
          if (send_wait[k][s] > Jobs) fail($sformatf("job %0d waits too long for sm %0d", k, s));
        end
      end
      l1_invs[s].push_back('{job: j, due: cycle + $urandom_range(1, ack_delay_max)});
      l1_credits[s].push_back('{arrived: cycle, due: cycle + $urandom_range(1, credit_delay_max)
                              });
      l1_buffer[s]++;
      if (l1_buffer[s] > Cfg.LinkCredits)
        fail($sformatf("l1 of sm %0d holds too many invalidations", s));
    end

    // acknowledges and credits of the last cycle
    for (int s = 0; s < NumSm; s++) begin
      if (ack_valid[s]) begin
        j = int'(ack[s].job);
        if (!job_live_valid[j] || !job_ack[j][s])
          fail($sformatf("testbench acknowledged job %0d from sm %0d twice", j, s));
        job_ack[j][s] = 1'b0;
        acked[j][s]   = 1'b1;
        ack_count[j]++;
        acks++;
      end
      if (inv_credit[s]) begin
        credit[s]++;
        if (credit[s] > Cfg.LinkCredits)
          fail($sformatf("testbench returned too many credits to sm %0d", s));
      end
    end
    for (j = 0; j < Jobs; j++) if (ack_count[j] >= 4) cov_many_acks++;
    for (j = 0; j < Jobs; j++) job_fresh[j] = '0;

    // command of the last cycle
    new_job = -1;
    if (job_valid) begin
      int slot;
      j = int'(job_cmd.index);
      commands++;
      if (job_cmd.create) begin
        for (int k = 0; k < Jobs; k++) begin
          if (job_live_valid[k] && job_dead_from[k] >= 0 && job_dead_from[k] < cycle && earlier[k] == '0 &&
              k != j) begin
            if (job_line[k] == job_cmd.line) cov_create_on_dead_line++;
          end
          if (job_live_valid[k] && earlier[k] != '0 && (earlier[k] & ~acked[k]) == '0)
            cov_create_with_death++;
        end
        if (index_free_from[j] == prev) cov_index_reused_early++;
        job_live_valid[j] = 1'b1;
        job_store[j]      = job_cmd.store;
        job_counted[j]    = job_cmd.counted;
        job_line[j]       = job_cmd.line;
        job_set[j]        = job_cmd.set;
        job_send[j]       = job_cmd.sms[NumSm-1:0];
        job_fresh[j]      = job_cmd.sms[NumSm-1:0];
        job_ack[j]        = '0;
        job_serial[j]     = next_serial++;
        new_job           = j;
        job_dead_from[j]  = -1;
        job_stuck[j]      = 0;
        for (int s = 0; s < NumSm; s++) send_wait[j][s] = 0;
        creates++;
      end else begin
        logic [NumSm-1:0] added;
        added = job_cmd.sms[NumSm-1:0] & ~earlier[j];
        job_send[j] |= added;
        job_fresh[j] = added;
        if (job_cmd.counted) job_counted[j] = 1'b1;
        if ((earlier[j] & ~acked[j]) == '0 && acked[j] != '0) begin
          if (added != '0) cov_merge_keeps_alive++;
          else if (job_cmd.hold) cov_merge_into_death++;
        end
        merges++;
      end
      if (job_cmd.hold) begin
        slot = int'(job_cmd.held);
        slot_used[slot] = 1'b1;
        slot_read[slot] = job_cmd.hold_read;
        slot_serial[slot] = job_serial[j];
        slot_sent[slot] = 1'b0;
        slot_arrived[slot] = 1'b0;
        slot_out[slot] = 1'b0;
        slot_wait[slot] = 0;
        slot_due[slot] = ($urandom_range(99) < late_held_percent) ?
            cycle + 60 + $urandom_range(200) : cycle + $urandom_range(held_delay_max);
        if (job_cmd.hold_read) read_used++;
      end
    end

    // job freed in the last cycle
    if (done_seen) begin
      j = done_index;
      job_live_valid[j] = 1'b0;
      index_free_from[j] = prev + 1 + Quarantine;
      index_evict[j] = !job_store[j];
      serial_freed[job_serial[j]] = prev;
      if (job_store[j]) begin
        jobdone_expected.push_back('{line: job_line[j], set: job_set[j]});
      end else begin
        // an eviction job counts against its limit until its index is free again
        unblock_due.push_back(prev + 1 + Quarantine);
      end
    end

    // response from the data banks in the last cycle
    if (held_valid) begin
      int slot;
      slot = int'(held_slot);
      slot_arrived[slot] = 1'b1;
      slot_arrived_from[slot] = cycle;
      slot_sm[slot] = held_sm;
      slot_rsp[slot] = held_rsp;
      if (serial_dead.exists(slot_serial[slot]))
        cov_held_after_free += serial_freed.exists(slot_serial[slot]);
      else cov_held_before_death++;
    end

    // response taken in the last cycle
    if (rsp_taken) begin
      slot_used[rsp_slot] = 1'b0;
      tag_busy[int'(slot_sm[rsp_slot])][slot_rsp[rsp_slot].tag] = 1'b0;
      releases++;
      if (slot_read[rsp_slot]) begin
        read_used--;
        unblock_due.push_back(cycle);
      end else begin
        credit_due.push_back(prev + 2);
      end
    end

    // jobs that died
    for (j = 0; j < Jobs; j++) begin
      if (job_live_valid[j] && (job_send[j] | job_ack[j]) == '0 && job_dead_from[j] < 0) begin
        job_dead_from[j] = cycle;
        serial_dead[job_serial[j]] = cycle;
      end
    end

    // the testbench must never make two live jobs of one line
    for (j = 0; j < Jobs; j++) begin
      for (int k = j + 1; k < Jobs; k++) begin
        if (job_is_live(j) && job_is_live(k) && job_line[j] == job_line[k])
          fail($sformatf("testbench made jobs %0d and %0d live on one line", j, k));
      end
    end
  endtask

  function automatic int available_jobs_at(int when);
    int count;
    count = 0;
    for (int j = 0; j < Jobs; j++) if (!job_live_valid[j] && index_free_from[j] <= when) count++;
    return count;
  endfunction

  // outputs that depend on the state alone, checked at the start of each cycle
  task automatic check_state_outputs();
    int count;

    if (job_ok != (available_jobs() > 0))
      fail($sformatf("job offer %0d with %0d free jobs", job_ok, available_jobs()));
    if (job_ok && (int'(job_index) >= Jobs || !index_available(int'(job_index))))
      fail($sformatf("offered job %0d is not free", job_index));
    if (evict_job_ok != (evictions_in_use() < Cfg.EvictJobs))
      fail($sformatf(
           "eviction offer %0d with %0d evictions in use", evict_job_ok, evictions_in_use()));
    if (read_hold_ok != (Cfg.ReadHolds - read_used >= ReadMargin))
      fail($sformatf("read hold offer %0d with %0d read slots in use", read_hold_ok, read_used));
    if (target_hold_ok != (Cfg.ReadHolds - read_used >= TargetMargin))
      fail($sformatf("target hold offer %0d with %0d read slots in use", target_hold_ok, read_used
           ));
    if (free_slots() > 0 && (int'(held_index) >= Slots || slot_used[int'(held_index)]))
      fail($sformatf("offered held slot %0d is not free", held_index));
    if (low_budget != low_expected)
      fail($sformatf("low budget %0d, expected %0d", low_budget, low_expected));
    if (!read_hold_ok && target_hold_ok) cov_read_hold_refused++;
    if (!evict_job_ok) cov_evict_refused++;
    if (available_jobs() == 0) cov_table_full++;
    if (low_budget) cov_low_budget++;

    count = 0;
    for (int s = 0; s < NumSm; s++) count += int'(inv_valid[s]);
    if (int'(back_inv_count) != count)
      fail($sformatf("invalidation count %0d for %0d sent", back_inv_count, count));

    // credit returns and unblock pulses
    if (credit_return) begin
      if (credit_due.size() == 0) fail("credit returned with no store slot released");
      else void'(credit_due.pop_front());
      store_outstanding--;
    end
    if (credit_due.size() != 0 && credit_due[0] < cycle) begin
      fail("store slot released without a credit return");
      void'(credit_due.pop_front());
    end
    begin
      bit expected;
      expected = 1'b0;
      for (int k = unblock_due.size() - 1; k >= 0; k--) begin
        if (unblock_due[k] <= cycle) begin
          expected = 1'b1;
          unblock_due.delete(k);
        end
      end
      if (unblock != expected) fail($sformatf("unblock %0d, expected %0d", unblock, expected));
    end

    // job freed this cycle
    if (job_done_valid) begin
      int j;
      j = int'(job_done_index);
      if (j >= Jobs || !job_live_valid[j] || job_is_live(j))
        fail($sformatf("job %0d freed while not dead", j));
    end
    for (int j = 0; j < Jobs; j++) begin
      if (job_live_valid[j] && !job_is_live(
              j
          ) && !(job_done_valid && int'(job_done_index) == j)) begin
        if (!job_store[j] || jobdone_expected.size() < Jobs) job_stuck[j]++;
        else cov_jobdone_full++;
        if (job_stuck[j] > FreeLimit) begin
          fail($sformatf("dead job %0d never freed", j));
          job_stuck[j] = 0;
        end
      end
    end

    // job-done operations
    if (jobdone_valid != (jobdone_expected.size() != 0))
      fail($sformatf("job-done valid %0d with %0d expected", jobdone_valid, jobdone_expected.size()
           ));
    if (jobdone_valid && jobdone_expected.size() != 0) begin
      op_t expected;
      expected = '0;
      expected.src = SrcMshr;
      expected.op_type = OpJobDone;
      expected.line = jobdone_expected[0].line;
      expected.set = jobdone_expected[0].set;
      if (jobdone_op != expected) fail("job-done operation differs from the store job that died");
    end

    // released responses
    if (rsp_stalled) begin
      if (!rsp_valid || rsp != rsp_last || rsp_sm != rsp_sm_last)
        fail("released response changed while not taken");
    end else if (rsp_valid) begin
      int found;
      found = -1;
      for (int h = 0; h < Slots; h++) begin
        if (slot_used[h] && slot_arrived[h] && !slot_out[h] && slot_sm[h] == rsp_sm &&
            slot_rsp[h].tag == rsp.tag && slot_rsp[h].kind == rsp.kind) begin
          found = h;
        end
      end
      if (found < 0) begin
        fail($sformatf("released response sm %0d tag %0d matches no held response", rsp_sm, rsp.tag
             ));
      end else begin
        int dead;
        dead = serial_dead.exists(slot_serial[found]) ? serial_dead[slot_serial[found]] : cycle;
        if (dead >= cycle || slot_arrived_from[found] >= cycle)
          fail($sformatf("slot %0d released before its response and its job were done", found));
        if (rsp.status != slot_rsp[found].status || rsp.tracked != slot_rsp[found].tracked ||
            rsp.hint != slot_rsp[found].hint)
          fail($sformatf("released response of slot %0d differs in its flags", found));
        if (rsp.kind == RspReadData && (rsp.data != slot_rsp[found].data ||
            (rsp.hint && rsp.epoch != slot_rsp[found].epoch)))
          fail($sformatf("released read of slot %0d differs in its data", found));
        if (rsp.kind == RspAtomic && rsp.data[63:0] != slot_rsp[found].data[63:0])
          fail($sformatf("released atomic result of slot %0d differs", found));
        slot_out[found] = 1'b1;
        rsp_slot = found;
      end
    end

    // slots that should be on their way out
    for (int h = 0; h < Slots; h++) begin
      if (slot_used[h] && slot_arrived[h] && !slot_out[h] && serial_freed.exists(
              slot_serial[h]
          ) && cycle > serial_freed[slot_serial[h]] + Quarantine + 1) begin
        if (slot_wait[h] > ReleaseLimit) begin
          fail($sformatf("slot %0d never released", h));
          slot_wait[h] = 0;
        end
      end
    end
  endtask

  // testbench side of a command, after its checks
  task automatic issue(job_cmd_t command);
    job_valid = 1'b1;
    job_cmd   = command;
    if (command.hold && !command.hold_read) store_outstanding++;
  endtask

  function automatic job_cmd_t new_command(bit create, int j, logic [LineAddrWidth-1:0] line);
    job_cmd_t command;
    command        = '0;
    command.create = create;
    command.index  = JobIdWidth'(j);
    command.line   = line;
    command.set    = set_hash(Cfg, line);
    return command;
  endfunction

  // a store or atomic that T3 cannot admit is replayed and reported
  task automatic refuse(logic [NumSm-1:0] missing);
    refused = refused | missing;
    cov_refused++;
    if ((missing & named_last & sm_admit) != '0) cov_refused_second++;
  endtask

  task automatic random_command();
    int draw;
    int k;
    int j;
    logic [NumSm-1:0] sms;
    logic [NumSm-1:0] missing;
    job_cmd_t command;
    draw = $urandom_range(weight_store_create + weight_evict_create + weight_store_merge + weight_read - 1 +
                          weight_evict_merge);

    if (draw < weight_store_create) begin
      // store creating a job
      k = pick_free_line();
      if (k < 0) return;
      sms = random_sms(1'b1);
      missing = not_admitted(sms);
      if (missing != '0) begin
        refuse(missing);
        return;
      end
      if (store_outstanding >= Cfg.IssueCredits) return;
      if (!job_ok) begin
        fail("no job offered for a store that holds an issue credit");
        return;
      end
      if (free_slots() == 0) fail("no held slot left for a store that holds an issue credit");
      if ((sms & named_last) != '0) cov_admit_second++;
      command         = new_command(1'b1, int'(job_index), lines[k]);
      command.store   = 1'b1;
      command.counted = 1'b1;
      command.sms     = MaxSm'(sms);
      command.hold    = 1'b1;
      command.held    = held_index;
      issue(command);
    end else if (draw < weight_store_create + weight_evict_create) begin
      // eviction creating a job
      if (!evict_job_ok) return;
      k = pick_free_line();
      if (k < 0) return;
      if (!job_ok) begin
        fail("no job offered for an offered eviction");
        return;
      end
      command     = new_command(1'b1, int'(job_index), lines[k]);
      command.sms = MaxSm'(random_sms(1'b1));
      issue(command);
    end else if (draw < weight_store_create + weight_evict_create + weight_store_merge) begin
      // store joining a job, which is always a counted one, naming the sharers it does not cover
      j = random_counted_job();
      if (j < 0) return;
      sms = ($urandom_range(2) == 0) ? '0 : random_sms(1'b0) & ~job_cover(j);
      missing = not_admitted(sms);
      if (missing != '0) begin
        refuse(missing);
        return;
      end
      if (store_outstanding >= Cfg.IssueCredits) return;
      command         = new_command(1'b0, j, job_line[j]);
      command.store   = 1'b1;
      command.counted = 1'b1;
      command.sms     = MaxSm'(sms);
      command.hold    = 1'b1;
      command.held    = held_index;
      issue(command);
    end else if (draw < weight_store_create + weight_evict_create + weight_store_merge + weight_read) begin
      // read waiting for a job, from the ingress or as an mshr target
      bit target;
      target = $urandom_range(3) == 0;
      if (target ? !target_hold_ok : !read_hold_ok) return;
      if (read_used >= Cfg.ReadHolds) begin
        fail("read hold offered with every read slot in use");
        return;
      end
      j = random_live_job();
      if (j < 0) return;
      command           = new_command(1'b0, j, job_line[j]);
      command.hold      = 1'b1;
      command.hold_read = 1'b1;
      command.held      = held_index;
      issue(command);
    end else begin
      // eviction of a line with a job; it joins a counted job only when admitted
      j = random_live_job();
      if (j < 0) return;
      command = new_command(1'b0, j, job_line[j]);
      if (job_counted[j]) begin
        sms = random_sms(1'b0) & ~job_cover(j);
        missing = not_admitted(sms);
        if (missing != '0) begin
          refuse(missing);
          return;
        end
        command.counted = 1'b1;
        command.sms     = MaxSm'(sms);
      end else begin
        command.sms = MaxSm'(random_sms(1'b0));
      end
      issue(command);
    end
  endtask

  task automatic planned_command();
    job_cmd_t command;
    if (plan.create && !plan.store && !evict_job_ok) begin
      if (plan.once) plan.valid = 1'b0;
      return;
    end
    if (plan.create) begin
      if (!job_ok) begin
        fail("directed create found no job offered");
        return;
      end
      // the create issued in the last cycle may have taken the planned line
      if (line_live(plan.line)) begin
        int k;
        k = pick_free_line();
        if (k < 0) begin
          plan.valid = 1'b0;
          return;
        end
        plan.line = lines[k];
      end
      command = new_command(1'b1, int'(job_index), plan.line);
    end else begin
      command = new_command(1'b0, plan.job, job_line[plan.job]);
    end
    command.store = plan.store;
    command.counted   = plan.create ? plan.store : plan.hold ? !plan.hold_read : job_counted[plan.job];
    command.sms = MaxSm'(plan.sms);
    command.hold = plan.hold;
    command.hold_read = plan.hold_read;
    command.held = held_index;
    if (command.counted) begin
      logic [NumSm-1:0] missing;
      missing = not_admitted(plan.sms);
      if (missing != '0) begin
        refuse(missing);
        plan_refused = 1'b1;
        if (plan.once) plan.valid = 1'b0;
        return;
      end
      if (command.hold && store_outstanding >= Cfg.IssueCredits) begin
        if (plan.once) plan.valid = 1'b0;
        return;
      end
    end
    issue(command);
    plan_issued = 1'b1;
    plan.valid  = 1'b0;
  endtask

  function automatic rsp_t random_response(bit read);
    rsp_t response;
    response        = '0;
    response.status = ($urandom_range(19) == 0) ? StatusBusError : StatusOk;
    response.data   = random_sector();
    if (read) begin
      response.kind    = RspReadData;
      response.hint    = $urandom_range(3) == 0;
      response.tracked = 1'b0;
      response.epoch   = EpochWidth'({$urandom(), $urandom()});
    end else begin
      response.kind = ($urandom_range(1) == 1) ? RspAtomic : RspWriteAck;
    end
    return response;
  endfunction

  task automatic drive();
    int candidates[$];

    named_last = (job_valid && job_cmd.counted) ? job_cmd.sms[NumSm-1:0] : '0;
    refused_last = refused;
    job_valid = 1'b0;
    job_cmd = '0;
    refused = '0;
    plan_issued = 1'b0;
    plan_refused = 1'b0;
    held_valid = 1'b0;

    // l1 acknowledges and credit returns
    for (int s = 0; s < NumSm; s++) begin
      ack_valid[s]  = 1'b0;
      ack[s]        = '0;
      inv_credit[s] = 1'b0;
      if (forced_ack[s]) begin
        ack_valid[s] = 1'b1;
        ack[s].job   = JobIdWidth'(forced_ack_job[s]);
        for (int k = 0; k < l1_invs[s].size(); k++) begin
          if (l1_invs[s][k].job == forced_ack_job[s]) begin
            l1_invs[s].delete(k);
            break;
          end
        end
        forced_ack[s] = 1'b0;
      end else if (l1_ack_on[s]) begin
        int due[$];
        for (int k = 0; k < l1_invs[s].size(); k++)
        if (l1_invs[s][k].due <= cycle) due.push_back(k);
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1)];
          ack_valid[s] = 1'b1;
          ack[s].job = JobIdWidth'(l1_invs[s][pick].job);
          l1_invs[s].delete(pick);
        end
      end
      if (l1_credits[s].size() != 0 && l1_credits[s][0].arrived < cycle &&
          (forced_credit[s] || (l1_credit_on[s] && l1_credits[s][0].due <= cycle))) begin
        inv_credit[s] = 1'b1;
        void'(l1_credits[s].pop_front());
        l1_buffer[s]--;
      end
      forced_credit[s] = 1'b0;
    end

    // responses of held commands from the data banks
    if (arrivals_on) begin
      for (int h = 0; h < Slots; h++) begin
        if (slot_used[h] && !slot_sent[h] && slot_due[h] <= cycle) candidates.push_back(h);
      end
    end
    if (candidates.size() != 0) begin
      int h;
      int tag;
      h = candidates[$urandom_range(candidates.size()-1)];
      held_valid = 1'b1;
      held_slot = MaxHeldIdWidth'(h);
      held_sm = SmIdWidth'($urandom_range(NumSm - 1));
      held_rsp = random_response(slot_read[h]);
      tag = $urandom_range(TagCount - 1);
      while (tag_busy[int'(held_sm)][tag]) tag = (tag + 1) % TagCount;
      tag_busy[int'(held_sm)][tag] = 1'b1;
      held_rsp.tag = ReqTagWidth'(tag);
      slot_sent[h] = 1'b1;
    end

    rsp_ready = $urandom_range(99) < rsp_ready_percent;
    jobdone_ready = $urandom_range(99) < jobdone_ready_percent;

    // lookups, mostly of lines that have jobs
    job_cam_line = lines[$urandom_range(LineCount-1)];
    victim_cam_line = ($urandom_range(3) == 0) ? LineAddrWidth'({$urandom(), $urandom()}) :
        lines[$urandom_range(LineCount-1)];
    victim_cam_set = set_hash(Cfg, victim_cam_line);
    victim_cam_tag = LineTagWidth'(victim_cam_line >> SetWidth);
    // near misses: the tag of a job line in another set, or its set with another tag
    case ($urandom_range(
        5
    ))
      0: victim_cam_set = MaxSetIdWidth'($urandom_range(Cfg.Sets - 1));
      1: victim_cam_tag = victim_cam_tag ^ (LineTagWidth'(1) << $urandom_range(LineTagWidth - 1));
      default: ;
    endcase
    victim_cam_line = line_from_tag(Cfg, LineAddrWidth'(victim_cam_tag), victim_cam_set);
    job_status_index = JobIdWidth'($urandom());
    victim_status_index = JobIdWidth'($urandom_range(Jobs - 1));

    // budget settings
    if (settings_churn != 0 && $urandom_range(settings_churn - 1) == 0) begin
      budget   = 16'($urandom_range(1, 6));
      window   = 16'($urandom_range(1, 12));
      low_mark = 16'($urandom_range(0, 4));
    end

    if (plan.valid) planned_command();
    else if (traffic_on && $urandom_range(99) < command_percent) random_command();
  endtask

  // combinational outputs and handshakes, checked before the edge
  task automatic sample ();
    bit expected_hit;
    int expected_index;

    expected_hit   = 1'b0;
    expected_index = 0;
    for (int j = 0; j < Jobs; j++) begin
      if (job_is_live(j) && job_line[j] == job_cam_line) begin
        expected_hit   = 1'b1;
        expected_index = j;
      end
    end
    if (job_cam_hit != expected_hit || (expected_hit && int'(job_cam_index) != expected_index))
      fail("job lookup result");
    if (expected_hit && expected_index == new_job) cov_lookup_new_job++;

    expected_hit   = 1'b0;
    expected_index = 0;
    for (int j = 0; j < Jobs; j++) begin
      if (job_is_live(j) && job_line[j] == victim_cam_line) begin
        expected_hit   = 1'b1;
        expected_index = j;
      end
    end
    if (victim_cam_hit != expected_hit || (expected_hit && int'(victim_cam_index) != expected_index))
      fail("victim lookup result");
    if (expected_hit && expected_index == new_job) cov_lookup_new_job++;
    if (expected_hit) begin
      cov_victim_hit++;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        if (job_is_live(
                j
            ) && (job_set[j] == victim_cam_set ||
                  LineTagWidth'(job_line[j] >> SetWidth) == victim_cam_tag)) begin
          cov_victim_near_miss++;
          break;
        end
      end
    end

    // a job created by the command of the last cycle is live before its line is written
    if (int'(job_status_index) == new_job || int'(victim_status_index) == new_job)
      cov_status_new_job++;
    if (int'(job_status_index) < Jobs) begin
      if (job_status.live != job_is_live(
              int'(job_status_index)
          ) || (job_status.live && int'(job_status_index) != new_job &&
                job_status.line != job_line[int'(job_status_index)]))
        fail($sformatf("status of job %0d", job_status_index));
    end else if (job_status.live) begin
      fail($sformatf("job %0d beyond the table reported live", job_status_index));
    end
    if (victim_status.live != job_is_live(
            int'(victim_status_index)
        ) || (victim_status.live && int'(victim_status_index) != new_job &&
              victim_status.line != job_line[int'(victim_status_index)]))
      fail($sformatf("status of victim job %0d", victim_status_index));
    if (victim_counted != (job_is_live(
            int'(victim_status_index)
        ) && job_counted[int'(victim_status_index)]))
      fail($sformatf("class of victim job %0d", victim_status_index));
    if (victim_counted) cov_victim_counted++;

    // Wakes of stores go only to sms that refused a store since the last wake, this cycle's
    // refusal included: when the flag of such an sm rises, and in the first cycle of a choice
    // window. A refusal in the last cycle of an sm that the flag admits now also wakes them.
    begin
      logic [NumSm-1:0] asked;
      logic [NumSm-1:0] rising;
      bit expected;
      asked = asked_since_wake | refused;
      rising = sm_admit & ~admit_seen;
      expected = (rising & asked) != '0 || (boundary_seen && asked != '0) ||
          (refused_last & sm_admit) != '0;
      if (sm_unblock != expected)
        fail($sformatf("sm unblock %0d, expected %0d", sm_unblock, expected));
      if (sm_unblock) cov_unblocked++;
      if (sm_unblock && (rising & asked) == '0 && !(boundary_seen && asked != '0)) cov_refused_wake++;
      if (rising != '0 && (rising & asked) == '0) cov_wake_filtered++;
      if (boundary_seen && asked == '0) cov_boundary_quiet++;
      asked_since_wake = sm_unblock ? refused : asked;

      // a store refused for an sm must be woken by the time the sm admits again
      if ((owed_wake & sm_admit) != '0 && !sm_unblock)
        fail($sformatf("sms %0h admit with a refused store still unwoken", owed_wake & sm_admit));
      owed_wake = sm_unblock ? '0 : owed_wake | refused;
    end

    admit_seen = sm_admit;
    admit2_seen = sm_admit2;

    done_seen = job_done_valid;
    done_index = int'(job_done_index);
    rsp_taken = rsp_valid && rsp_ready;
    rsp_stalled = rsp_valid && !rsp_ready;
    rsp_last = rsp;
    rsp_sm_last = rsp_sm;
    if (rsp_stalled) cov_rsp_stall++;
    if (jobdone_valid && jobdone_ready && jobdone_expected.size() != 0) begin
      void'(jobdone_expected.pop_front());
      jobdones++;
    end

    for (int h = 0; h < Slots; h++) begin
      if (slot_used[h] && slot_arrived[h] && !slot_out[h] && serial_freed.exists(
              slot_serial[h]
          ) && cycle > serial_freed[slot_serial[h]] + Quarantine + 1 && rsp_ready) begin
        slot_wait[h]++;
      end
    end
  endtask

  task automatic check_quiet(string when);
    bit any_inv;
    any_inv = 1'b0;
    for (int s = 0; s < NumSm; s++) any_inv |= inv_valid[s];
    if (any_inv || rsp_valid || jobdone_valid || job_done_valid || credit_return || unblock ||
        back_inv_count != '0 || sm_admit != '0 || sm_admit2 != '0 || sm_unblock)
      fail($sformatf("outputs active %s", when));
  endtask

  task automatic reset_model();
    for (int j = 0; j < Jobs; j++) begin
      job_live_valid[j]  = 1'b0;
      job_send[j]        = '0;
      job_ack[j]         = '0;
      job_fresh[j]       = '0;
      job_dead_from[j]   = -1;
      job_stuck[j]       = 0;
      index_free_from[j] = 0;
      index_evict[j]     = 1'b0;
      for (int s = 0; s < NumSm; s++) send_wait[j][s] = 0;
    end
    for (int h = 0; h < Slots; h++) begin
      slot_used[h] = 1'b0;
      slot_out[h]  = 1'b0;
    end
    admit_seen = '0;
    admit2_seen = '0;
    named_last = '0;
    refused_last = '0;
    asked_since_wake = '0;
    owed_wake = '0;
    boundary_seen = 1'b0;
    flags_known = 1'b0;
    for (int s = 0; s < NumSm; s++) begin
      for (int t = 0; t < TagCount; t++) tag_busy[s][t] = 1'b0;
      credit[s]          = Cfg.LinkCredits;
      want[s]            = 1'b0;
      refused_window[s]  = 1'b0;
      admitted_window[s] = 1'b0;
      excused[s]         = 1'b0;
      window_sent[s]     = 0;
      l1_invs[s].delete();
      l1_credits[s].delete();
      l1_buffer[s]     = 0;
      forced_ack[s]    = 1'b0;
      forced_credit[s] = 1'b0;
    end
    serial_dead.delete();
    serial_freed.delete();
    jobdone_expected.delete();
    unblock_due.delete();
    credit_due.delete();
    read_used = 0;
    store_outstanding = 0;
    new_job = -1;
    window_start = cycle;
    window_length = int'(window);
    window_budget = int'(budget);
    settings_fresh = 1'b1;
    low_expected = 1'b0;
    done_seen = 1'b0;
    rsp_taken = 1'b0;
    rsp_stalled = 1'b0;
    plan.valid = 1'b0;
  endtask

  task automatic idle_inputs();
    job_valid           = 1'b0;
    job_cmd             = '0;
    refused             = '0;
    held_valid          = 1'b0;
    held_slot           = '0;
    held_sm             = '0;
    held_rsp            = '0;
    rsp_ready           = 1'b0;
    jobdone_ready       = 1'b0;
    job_cam_line        = '0;
    victim_cam_line     = '0;
    victim_cam_set      = '0;
    victim_cam_tag      = '0;
    job_status_index    = '0;
    victim_status_index = '0;
    for (int s = 0; s < NumSm; s++) begin
      inv_credit[s] = 1'b0;
      ack_valid[s]  = 1'b0;
      ack[s]        = '0;
    end
  endtask

  // one process runs the model every cycle, so its code exists once
  initial begin : cycle_loop
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      if (reset_left > 0) begin
        if (!in_reset) begin
          for (int j = 0; j < Jobs; j++) if (job_live_valid[j]) reset_busy = 1'b1;
          rst_n = 1'b0;
          in_reset = 1'b1;
          idle_inputs();
          #1;
        end
        check_quiet("in reset");
        reset_left--;
      end else if (in_reset) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
        reset_model();
        check_state_outputs();
        if (release_create) begin
          if (!job_ok || !evict_job_ok) fail("no job offered in the first cycle after reset");
          plan = '{
              valid: 1'b1,
              once: 1'b0,
              create: 1'b1,
              store: 1'b0,
              line: lines[$urandom_range(LineCount-1)],
              sms: random_sms(1'b1),
              hold: 1'b0,
              hold_read: 1'b0,
              job: 0
          };
        end
        drive();
        if (release_create && job_valid && job_cmd.create) cov_create_first_cycle++;
      end else begin
        advance_model();
        check_state_outputs();
        drive();
      end
      @(negedge clk);
      if (!in_reset) sample ();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  // reset in the middle of whatever is running, then a create in the first cycle out of it
  task automatic reset_now(int cycles, bit create_at_release);
    reset_busy = 1'b0;
    reset_left = cycles + 1;
    release_create = create_at_release;
    step();
    while (in_reset) step();
    if (reset_busy) cov_reset_busy++;
  endtask

  task automatic settle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic bit model_empty();
    for (int j = 0; j < Jobs; j++) if (job_live_valid[j]) return 1'b0;
    for (int h = 0; h < Slots; h++) if (slot_used[h]) return 1'b0;
    for (int s = 0; s < NumSm; s++) if (credit[s] != Cfg.LinkCredits) return 1'b0;
    return jobdone_expected.size() == 0 && credit_due.size() == 0 && store_outstanding == 0;
  endfunction

  task automatic all_links_on();
    for (int s = 0; s < NumSm; s++) begin
      l1_ack_on[s] = 1'b1;
      l1_credit_on[s] = 1'b1;
    end
  endtask

  task automatic drain(string when);
    int waited;
    traffic_on  = 1'b0;
    arrivals_on = 1'b1;
    all_links_on();
    rsp_ready_percent = 100;
    jobdone_ready_percent = 100;
    late_held_percent = 0;
    waited = 0;
    while (!model_empty() && waited < DrainLimit) begin
      step();
      waited++;
    end
    if (!model_empty()) fail($sformatf("jobs or slots left after draining %s", when));
    settle(Quarantine + 4);
    if (!job_ok || !evict_job_ok || !read_hold_ok || !target_hold_ok)
      fail($sformatf("offers not back after %s", when));
  endtask

  function automatic void standard_settings();
    command_percent       = 70;
    ack_delay_max         = 12;
    credit_delay_max      = 6;
    held_delay_max        = 10;
    late_held_percent     = 10;
    rsp_ready_percent     = 70;
    jobdone_ready_percent = 60;
    settings_churn        = 0;
    weight_store_create   = 30;
    weight_evict_create   = 12;
    weight_store_merge    = 20;
    weight_read           = 28;
    weight_evict_merge    = 10;
  endfunction

  task automatic random_phase(string name, int cycles);
    traffic_on  = 1'b1;
    arrivals_on = 1'b1;
    all_links_on();
    settle(cycles);
    traffic_on = 1'b0;
    $display("tb_binv: phase %s done at cycle %0d, %0d commands, %0d sends, %0d releases", name,
             cycle, commands, sends, releases);
  endtask

  // wait until the model shows a condition, with a bound
  task automatic wait_for_send(int j, int s);
    int waited;
    waited = 0;
    while (!(job_live_valid[j] && job_ack[j][s]) && waited < 200) begin
      step();
      waited++;
    end
    if (!(job_live_valid[j] && job_ack[j][s]))
      fail($sformatf("job %0d never sent to sm %0d", j, s));
  endtask

  // a planned command that must go out in this cycle
  task automatic step_issued(string what);
    step();
    if (!plan_issued) begin
      fail($sformatf("%s was not issued in its cycle", what));
      plan.valid = 1'b0;
    end
  endtask

  // a create, which a store makes once T3 admits its sms
  task automatic create_job(logic [LineAddrWidth-1:0] line, logic [NumSm-1:0] sms, bit store,
                            output int j);
    int waited;
    plan = '{
        valid: 1'b1,
        once: 1'b0,
        create: 1'b1,
        store: store,
        line: line,
        sms: sms,
        hold: store,
        hold_read: 1'b0,
        job: 0
    };
    waited = 0;
    do begin
      step();
      waited++;
    end while (!plan_issued && waited < 400);
    if (!plan_issued) begin
      fail("directed create never issued");
      plan.valid = 1'b0;
    end
    j = int'(job_cmd.index);
    step();
  endtask

  // a merge meets the last acknowledge of its job
  task automatic directed_merge_meets_last_ack(bit adds, bit read);
    int j;
    int a;
    int b;
    a = $urandom_range(NumSm - 1);
    b = (a + 1) % NumSm;
    l1_ack_on[a] = 1'b0;
    create_job(lines[0], NumSm'(1) << a, 1'b1, j);
    wait_for_send(j, a);
    step();
    forced_ack[a] = 1'b1;
    forced_ack_job[a] = j;
    plan = '{
        valid: 1'b1,
        once: 1'b0,
        create: 1'b0,
        store: !read,
        line: lines[0],
        sms: read ? '0 : adds ? (NumSm'(1) << b) : (NumSm'(1) << a),
        hold: 1'b1,
        hold_read: read,
        job: j
    };
    step_issued("merge meeting the last acknowledge");
    l1_ack_on[a] = 1'b1;
    settle(60);
  endtask

  // a create in the cycle that another job dies, then a create on the dead job's line
  task automatic directed_create_meets_death();
    int j;
    int a;
    a = $urandom_range(NumSm - 1);
    l1_ack_on[a] = 1'b0;
    create_job(lines[1], NumSm'(1) << a, 1'b0, j);
    wait_for_send(j, a);
    step();
    forced_ack[a] = 1'b1;
    forced_ack_job[a] = j;
    plan = '{
        valid: 1'b1,
        once: 1'b0,
        create: 1'b1,
        store: 1'b1,
        line: lines[2],
        sms: NumSm'(1) << ((a + 3) % NumSm),
        hold: 1'b1,
        hold_read: 1'b0,
        job: 0
    };
    step_issued("create in the cycle of a death");
    plan = '{
        valid: 1'b1,
        once: 1'b0,
        create: 1'b1,
        store: 1'b1,
        line: lines[1],
        sms: NumSm'(1) << ((a + 5) % NumSm),
        hold: 1'b1,
        hold_read: 1'b0,
        job: 0
    };
    step_issued("create on the line of a dead job");
    l1_ack_on[a] = 1'b1;
    settle(60);
  endtask

  // held responses that arrive before the death and after the free of their job
  task automatic directed_held_timing();
    int j;
    int a;
    a = $urandom_range(NumSm - 1);
    l1_ack_on[a] = 1'b0;
    late_held_percent = 100;
    create_job(lines[3], NumSm'(1) << a, 1'b1, j);
    late_held_percent = 0;
    plan = '{
        valid: 1'b1,
        once: 1'b0,
        create: 1'b0,
        store: 1'b0,
        line: lines[3],
        sms: '0,
        hold: 1'b1,
        hold_read: 1'b1,
        job: j
    };
    step_issued("read held on a job");
    wait_for_send(j, a);
    settle(20);
    l1_ack_on[a] = 1'b1;
    settle(300);
  endtask

  // every sm acknowledges one job in the same cycle
  task automatic directed_all_acks();
    int j;
    int waited;
    for (int s = 0; s < NumSm; s++) l1_ack_on[s] = 1'b0;
    create_job(lines[4], '1, 1'b1, j);
    waited = 0;
    while (job_send[j] != '0 && waited < 400) begin
      step();
      waited++;
    end
    settle(2);
    for (int s = 0; s < NumSm; s++) begin
      if (job_ack[j][s]) begin
        forced_ack[s] = 1'b1;
        forced_ack_job[s] = j;
      end
    end
    step();
    all_links_on();
    settle(60);
  endtask

  // a credit comes back in the cycle that the last credit is spent
  task automatic directed_credit_with_send();
    int a;
    int job;
    int waited;
    a = $urandom_range(NumSm - 1);
    l1_credit_on[a] = 1'b0;
    for (int k = 0; k < Cfg.LinkCredits; k++) begin
      create_job(lines[5+k], NumSm'(1) << a, 1'b1, job);
    end
    for (int k = 0; k < 3; k++) begin
      create_job(lines[5+Cfg.LinkCredits+k], NumSm'(1) << a, 1'b0, job);
    end
    waited = 0;
    while (credit[a] != 0 && waited < 200) begin
      step();
      waited++;
    end
    for (int k = 0; k < 4; k++) begin
      forced_credit[a] = 1'b1;
      step();
    end
    l1_credit_on[a] = 1'b1;
    settle(80);
  endtask

  // store jobs die while the job-done queue is never taken
  task automatic directed_jobdone_full();
    jobdone_ready_percent = 0;
    command_percent = 90;
    traffic_on = 1'b1;
    settle(Jobs * 40);
    traffic_on = 1'b0;
    settle(100);
    jobdone_ready_percent = 60;
    settle(200);
  endtask

  // One link credit left, a store admitted for it, and a second store in the next cycle refused
  // by the second flag. A credit returns in that cycle, so the first flag stays up without an
  // edge, and only the refusal can wake the second store.
  task automatic directed_refused_wake();
    int a;
    int job;
    int waited;
    a = $urandom_range(NumSm - 1);
    l1_credit_on[a] = 1'b0;
    for (int k = 0; k < Cfg.LinkCredits - 1; k++) begin
      create_job(lines[k], NumSm'(1) << a, 1'b1, job);
    end
    waited = 0;
    while ((credit[a] != 1 || sm_owed(
        a
    )) && waited < 200) begin
      step();
      waited++;
    end
    settle(4);
    if (credit[a] != 1 || !sm_admit[a] || sm_admit2[a])
      fail($sformatf(
           "refused wake: sm %0d has %0d link credits and flags %0d %0d",
           a,
           credit[a],
           sm_admit[a],
           sm_admit2[a]
           ));
    for (int pair = 0; pair < 2; pair++) begin
      int k;
      k = pick_free_line();
      plan = '{
          valid: 1'b1,
          once: 1'b1,
          create: 1'b1,
          store: 1'b1,
          line: lines[k],
          sms: NumSm'(1) << a,
          hold: 1'b1,
          hold_read: 1'b0,
          job: 0
      };
      if (pair == 1) forced_credit[a] = 1'b1;
      step();
      if (pair == 0 && !plan_issued) fail("refused wake: first store not admitted");
      if (pair == 1 && !(plan_refused && inv_credit[a]))
        fail("refused wake: second store not refused with a credit returning");
    end
    step();
    if (!sm_unblock) fail("refused wake: no wake for the store refused by the second flag");
    l1_credit_on[a] = 1'b1;
    settle(60);
  endtask

  // Two stores admitted for one sm in the last two cycles of a choice window, and BUDGET
  // lowered to one for the next window. The second counted invalidation has no token there and
  // goes out in the window after.
  task automatic directed_budget_drop();
    localparam int DropWindow = 32;
    int a;
    int last_choice;
    int excused_before;
    int job;
    a = $urandom_range(NumSm - 1);
    budget = 16'd4;
    window = 16'(DropWindow);
    settle(3 * DropWindow);
    while (cycle != window_start) step();
    budget = 16'd1;
    last_choice = window_start + window_length - 2;
    excused_before = cov_excused;
    while (cycle < last_choice - 2) step();
    for (int pair = 0; pair < 2; pair++) begin
      int k;
      k = pick_free_line();
      plan = '{
          valid: 1'b1,
          once: 1'b1,
          create: 1'b1,
          store: 1'b1,
          line: lines[k],
          sms: NumSm'(1) << a,
          hold: 1'b1,
          hold_read: 1'b0,
          job: 0
      };
      step_issued("store at the end of the window");
      if (pair == 1) job = int'(job_cmd.index);
    end
    wait_for_send(job, a);
    if (cov_excused == excused_before)
      fail("budget drop: no shortfall seen after the lower budget");
    if (cycle != last_choice + 2 + DropWindow)
      fail($sformatf(
           "budget drop: second invalidation on the port in cycle %0d, expected %0d",
           cycle,
           last_choice + 2 + DropWindow
           ));
    standard_settings();
    budget = 16'd256;
    window = 16'd256;
  endtask

  // eviction jobs of low index keep coming back for one throttled sm while a job of
  // higher index waits for it
  task automatic directed_no_starvation();
    int a;
    int j;
    int waiter;
    int waiter_serial;
    int served_at;
    int others;
    others = Cfg.EvictJobs - 2;
    a = $urandom_range(NumSm - 1);
    budget = 16'd1;
    window = 16'd4;
    ack_delay_max = 2;
    settle(300);
    for (int k = 0; k <= others; k++) create_job(lines[k], NumSm'(1) << a, 1'b0, waiter);
    waiter_serial = job_serial[waiter];
    served_at = -1;
    for (int c = 0; c < 600; c++) begin
      int live_for_a;
      live_for_a = 0;
      for (j = 0; j < Jobs; j++)
      if (j != waiter && job_is_live(j) && (job_send[j] | job_ack[j]) == (NumSm'(1) << a))
        live_for_a++;
      if (live_for_a < others && evict_job_ok) begin
        int k;
        k = pick_free_line();
        if (k >= 0)
          plan = '{
              valid: 1'b1,
              once: 1'b1,
              create: 1'b1,
              store: 1'b0,
              line: lines[k],
              sms: NumSm'(1) << a,
              hold: 1'b0,
              hold_read: 1'b0,
              job: 0
          };
      end
      step();
      if (served_at < 0 && (job_serial[waiter] != waiter_serial || !job_live_valid[waiter] || job_ack[waiter][a])) begin
        served_at = c;
        cov_waiter_served++;
      end
    end
    if (served_at < 0) fail($sformatf("job %0d starved on sm %0d", waiter, a));
    $display("tb_binv: throttled sm %0d served job %0d after %0d cycles", a, waiter, served_at);
    standard_settings();
    budget = 16'd256;
    window = 16'd256;
  endtask

  // A small budget with evictions and stores that keep asking for one sm. A refused store
  // waits for a wake of the hold queue and comes back a few cycles later. Stores refused in
  // one window get a token in the next, so neither kind goes two windows without a turn.
  task automatic directed_alternation(int budget_value, int window_value);
    localparam int Windows = 24;
    localparam int Settle = 2;
    int a;
    int first_window;
    int store_ready;
    bit store_waiting;
    int stores;
    int evictions;
    int store_last;
    int evict_last;

    a = $urandom_range(NumSm - 1);
    budget = 16'(budget_value);
    window = 16'(window_value);
    ack_delay_max = 3;
    credit_delay_max = 3;
    held_delay_max = 3;
    late_held_percent = 0;
    rsp_ready_percent = 100;
    jobdone_ready_percent = 100;
    settle(3 * window_value);
    watch_sm = a;
    watch_cycles.delete();
    watch_counted.delete();
    watch_evict.delete();
    first_window  = window_serial + 1;
    store_waiting = 1'b0;
    store_ready   = cycle;

    while (window_serial < first_window + Windows) begin
      bit store_turn;
      int evict_owed;
      int k;
      evict_owed = 0;
      for (int j = 0; j < Jobs; j++)
      if (job_live_valid[j] && !job_counted[j] && job_send[j][a]) evict_owed++;
      store_turn = !store_waiting && cycle >= store_ready && store_outstanding < Cfg.IssueCredits;
      k = pick_free_line();
      if (k >= 0 && (store_turn || evict_owed < 2)) begin
        plan = '{
            valid: 1'b1,
            once: 1'b1,
            create: 1'b1,
            store: store_turn,
            line: lines[k],
            sms: NumSm'(1) << a,
            hold: store_turn,
            hold_read: 1'b0,
            job: 0
        };
      end
      step();
      if (store_turn && plan_refused) begin
        store_waiting = 1'b1;
      end else if (store_turn && plan_issued) begin
        store_ready = cycle + $urandom_range(1, 4);
      end else if (store_waiting && (sm_unblock || job_done_valid)) begin
        store_waiting = 1'b0;
        store_ready   = cycle + $urandom_range(3, 6);
      end
      plan.valid = 1'b0;
    end

    stores = 0;
    evictions = 0;
    store_last = 1;
    evict_last = 1;
    for (int w = first_window + Settle; w < first_window + Windows; w++) begin
      int store_count;
      int evict_count;
      store_count = watch_counted.exists(w) ? watch_counted[w] : 0;
      evict_count = watch_evict.exists(w) ? watch_evict[w] : 0;
      if (store_count + store_last == 0)
        fail($sformatf(
             "budget %0d: no store invalidation to sm %0d in windows %0d and %0d",
             budget_value,
             a,
             w - 1,
             w
             ));
      if (evict_count + evict_last == 0)
        fail($sformatf(
             "budget %0d: no eviction invalidation to sm %0d in windows %0d and %0d",
             budget_value,
             a,
             w - 1,
             w
             ));
      stores += store_count;
      evictions += evict_count;
      store_last = store_count;
      evict_last = evict_count;
    end
    $display(
        "tb_binv: budget %0d window %0d on sm %0d, %0d store and %0d eviction invalidations in %0d windows",
        budget_value, window_value, a, stores, evictions, Windows - Settle);
    watch_sm = -1;
    standard_settings();
    budget = 16'd256;
    window = 16'd256;
  endtask

  // At a large budget an eviction invalidation and a store for the same sm share a cycle: the
  // lock keeps its token, and the store is admitted beside it, by the first flag or, after a
  // store in the cycle before, by the second.
  task automatic directed_store_beside_eviction();
    for (int variant = 0; variant < 2; variant++) begin
      int a;
      int j;
      int k;
      int waited;
      a = $urandom_range(NumSm - 1);
      waited = 0;
      while (sm_owed(a) && waited < 200) begin
        step();
        waited++;
      end
      k = pick_free_line();
      plan = '{
          valid: 1'b1,
          once: 1'b0,
          create: 1'b1,
          store: 1'b0,
          line: lines[k],
          sms: NumSm'(1) << a,
          hold: 1'b0,
          hold_read: 1'b0,
          job: 0
      };
      step_issued("eviction beside a store");
      j = int'(job_cmd.index);
      for (int offset = 1; offset <= 2; offset++) begin
        if (offset == 2 || variant == 1) begin
          k = pick_free_line();
          plan = '{
              valid: 1'b1,
              once: 1'b1,
              create: 1'b1,
              store: 1'b1,
              line: lines[k],
              sms: NumSm'(1) << a,
              hold: 1'b1,
              hold_read: 1'b0,
              job: 0
          };
          step_issued($sformatf("store %0d cycles after an eviction of its sm", offset));
        end else begin
          step();
        end
      end
      if (!(job_live_valid[j] && job_send[j][a] && !job_fresh[j][a]))
        fail($sformatf("beside eviction: job %0d not waiting in the table for sm %0d", j, a));
      step();
      if (!(inv_valid[a] && int'(inv[a].job) == j))
        fail($sformatf(
             "beside eviction: job %0d not sent to sm %0d in the cycle of the store", j, a));
      else cov_beside_eviction++;
      settle(40);
    end
  endtask

  // two invalidations for one sm with BUDGET 1, the first chosen in each of the
  // last eight cycles of a window in turn, and the windows counted at the port
  // from the first cycle out of reset
  task automatic directed_window_sweep();
    localparam int SweepWindow = 64;
    localparam int SweepCycles = 8;
    int a;
    int start;
    int window_index;
    int issue_at;
    int first_port;
    int second_port;
    int waited;
    int per_window[int];
    int boundary_pairs;

    a = $urandom_range(NumSm - 1);
    budget = 16'd1;
    window = 16'(SweepWindow);
    ack_delay_max = 2;
    credit_delay_max = 2;
    reset_now(2, 1'b0);
    start = cycle;
    watch_sm = a;
    watch_cycles.delete();
    window_index   = 1;
    boundary_pairs = 0;

    for (int offset = SweepWindow - SweepCycles; offset < SweepWindow; offset++) begin
      // a window that has seen no invalidation yet, far enough ahead to plan for
      while (start + window_index * SweepWindow <= cycle + 3 ||
             (watch_cycles.size() != 0 && start + window_index * SweepWindow <= watch_cycles[$])) begin
        window_index++;
      end

      // a create in one cycle is applied in the next, chosen in the one after
      // and on the port one later
      issue_at = start + window_index * SweepWindow + offset - 2;
      while (cycle < issue_at - 1) step();
      if (!evict_job_ok || sm_owed(a))
        fail("window sweep found the eviction class full or sm busy");
      for (int pair = 0; pair < 2; pair++) begin
        int k;
        k = pick_free_line();
        if (k < 0) begin
          fail("window sweep found no free line");
          break;
        end
        plan = '{
            valid: 1'b1,
            once: 1'b0,
            create: 1'b1,
            store: 1'b0,
            line: lines[k],
            sms: NumSm'(1) << a,
            hold: 1'b0,
            hold_read: 1'b0,
            job: 0
        };
        step();
        if (!(job_valid && job_cmd.create) || cycle != issue_at + pair)
          fail($sformatf("window sweep create %0d not issued in cycle %0d", pair, issue_at + pair));
      end

      waited = 0;
      while (sm_owed(
          a
      ) && waited < 3 * SweepWindow) begin
        step();
        waited++;
      end
      step();
      if (watch_cycles.size() < 2) begin
        fail("window sweep saw fewer than two invalidations");
        break;
      end
      first_port  = watch_cycles[$-1];
      second_port = watch_cycles[$];

      // the first is on the port in the swept cycle, the second in the first
      // cycle of the window after it
      if (first_port != issue_at + 3)
        fail($sformatf(
             "window sweep: first invalidation in cycle %0d, expected %0d", first_port, issue_at + 3
             ));
      if (second_port != start + ((first_port - start) / SweepWindow + 1) * SweepWindow)
        fail($sformatf(
             "window sweep: second invalidation in cycle %0d after the first in cycle %0d",
             second_port,
             first_port
             ));
      if ((first_port - start) % SweepWindow == 0) boundary_pairs++;
    end

    foreach (watch_cycles[i]) begin
      int w;
      w = (watch_cycles[i] - start) / SweepWindow;
      if (per_window.exists(w)) per_window[w]++;
      else per_window[w] = 1;
      if (per_window[w] > 1)
        fail($sformatf(
             "window sweep: sm %0d received two invalidations in window %0d (cycle %0d)",
             a,
             w,
             watch_cycles[i]
             ));
    end
    if (watch_cycles.size() != 2 * SweepCycles || boundary_pairs != 1)
      fail($sformatf(
           "window sweep: %0d invalidations, %0d on a window's first cycle",
           watch_cycles.size(),
           boundary_pairs
           ));
    $display("tb_binv: window sweep on sm %0d, %0d invalidations at the port", a,
             watch_cycles.size());
    watch_sm = -1;
    standard_settings();
    budget = 16'd256;
    window = 16'd256;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    watch_sm = -1;
    next_serial = 0;
    plan.valid = 1'b0;
    standard_settings();
    budget   = 16'd256;
    window   = 16'd256;
    low_mark = 16'd4;
    for (int k = 0; k < LineCount; k++) lines[k] = LineAddrWidth'({$urandom(), $urandom()});
    for (int k = 0; k < LineCount; k++) begin
      for (int m = 0; m < k; m++) if (lines[m] == lines[k]) lines[k] = lines[k] + 1'b1;
    end
    all_links_on();
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_left = 0;
    traffic_on = 1'b0;
    arrivals_on = 1'b1;
    idle_inputs();
    #1;
    check_quiet("in reset");
    reset_now(2, 1'b1);

    // random traffic under changing budgets and back-pressure
    random_phase("standard", 6000);
    budget = 16'd1;
    window = 16'd4;
    random_phase("budget one in four", 3000);
    budget = 16'd1;
    window = 16'd1;
    random_phase("budget one window one", 2000);
    budget = 16'd2;
    window = 16'd7;
    low_mark = 16'd3;
    ack_delay_max = 40;
    credit_delay_max = 30;
    random_phase("slow l1", 4000);
    standard_settings();
    budget = 16'd256;
    window = 16'd256;
    low_mark = 16'd4;
    rsp_ready_percent = 15;
    jobdone_ready_percent = 10;
    random_phase("back-pressure", 4000);
    standard_settings();
    settings_churn = 40;
    random_phase("changing settings", 4000);
    standard_settings();
    settings_churn = 0;
    budget = 16'd256;
    window = 16'd256;
    low_mark = 16'd4;
    command_percent = 95;
    weight_store_create = 50;
    weight_evict_create = 30;
    weight_store_merge = 0;
    weight_read = 10;
    weight_evict_merge = 0;
    ack_delay_max = 60;
    held_delay_max = 2;
    late_held_percent = 0;
    rsp_ready_percent = 100;
    jobdone_ready_percent = 100;
    random_phase("full table", 4000);
    standard_settings();
    settings_churn = 0;
    budget = 16'd256;
    window = 16'd256;
    low_mark = 16'd4;

    // reset under traffic, then traffic from the first cycle
    traffic_on = 1'b1;
    reset_now(2, 1'b1);
    random_phase("after reset", 4000);
    drain("random traffic");

    // directed races
    directed_merge_meets_last_ack(1'b1, 1'b0);
    directed_merge_meets_last_ack(1'b0, 1'b1);
    directed_merge_meets_last_ack(1'b0, 1'b0);
    directed_create_meets_death();
    directed_held_timing();
    directed_all_acks();
    directed_credit_with_send();
    drain("directed races");
    directed_refused_wake();
    drain("the refused wake");
    directed_budget_drop();
    drain("the budget drop");
    directed_no_starvation();
    drain("the throttled sm");
    directed_alternation(1, 32);
    drain("stores and evictions at budget one");
    directed_alternation(2, 32);
    drain("stores and evictions at budget two");
    directed_store_beside_eviction();
    drain("stores beside evictions");
    directed_window_sweep();
    drain("the window sweep");
    directed_jobdone_full();
    drain("job-done back-pressure");
    standard_settings();
    budget   = 16'd3;
    window   = 16'd5;
    low_mark = 16'd2;
    random_phase("closing", 3000);
    budget = 16'd256;
    window = 16'd256;
    drain("the closing phase");

    if (creates < 1000 || merges < 1000 || sends < 5000 || acks < 5000 || releases < 1000 || jobdones < 200)
      fail("too little traffic reached the checks");
    if (cov_merge_keeps_alive == 0 || cov_merge_into_death == 0 || cov_create_with_death == 0 ||
        cov_create_on_dead_line == 0 || cov_held_before_death == 0 || cov_held_after_free == 0 ||
        cov_many_acks == 0 || cov_credit_with_send == 0 || cov_index_reused_early == 0 ||
        cov_out_of_tokens == 0 || cov_out_of_credits == 0 || cov_jobdone_full == 0 ||
        cov_read_hold_refused == 0 || cov_evict_refused == 0 || cov_low_budget == 0 ||
        cov_low_evictions == 0 || cov_rsp_stall == 0 ||
        cov_window_one == 0 || cov_reset_busy == 0 || cov_create_first_cycle < 2 || cov_table_full == 0 ||
        cov_waiter_served == 0 || cov_victim_hit == 0 || cov_victim_near_miss == 0 ||
        cov_lookup_new_job == 0 || cov_status_new_job == 0 || cov_unblocked == 0 ||
        cov_refused == 0 || cov_refused_second == 0 || cov_refused_wake == 0 || cov_admit_second == 0 ||
        cov_lock == 0 || cov_want == 0 || cov_evict_sent == 0 || cov_counted_sent == 0 ||
        cov_excused == 0 || cov_victim_counted == 0 || cov_admit_under_lock == 0 ||
        cov_evict_admit_first == 0 || cov_evict_admit_second == 0 || cov_boundary_admit == 0 ||
        cov_wake_filtered == 0 || cov_boundary_quiet == 0 || cov_beside_eviction != 2)
      fail("a corner case was not reached");

    $display(
        "tb_binv: commands %0d creates %0d merges %0d sends %0d acks %0d releases %0d job-done %0d",
        commands, creates, merges, sends, acks, releases, jobdones);
    $display(
        "tb_binv: merge keeps alive %0d merge into death %0d create with death %0d create on dead line %0d",
        cov_merge_keeps_alive, cov_merge_into_death, cov_create_with_death,
        cov_create_on_dead_line);
    $display(
        "tb_binv: held before death %0d after free %0d many acks %0d credit with send %0d early reuse %0d",
        cov_held_before_death, cov_held_after_free, cov_many_acks, cov_credit_with_send,
        cov_index_reused_early);
    $display(
        "tb_binv: out of tokens %0d out of credits %0d job-done full %0d read refused %0d eviction refused %0d",
        cov_out_of_tokens, cov_out_of_credits, cov_jobdone_full, cov_read_hold_refused,
        cov_evict_refused);
    $display(
        "tb_binv: low budget %0d response stalls %0d window of one %0d reset busy %0d table full %0d",
        cov_low_budget, cov_rsp_stall, cov_window_one, cov_reset_busy, cov_table_full);
    $display("tb_binv: lookups of a new job %0d status of a new job %0d", cov_lookup_new_job,
             cov_status_new_job);
    $display(
        "tb_binv: refused %0d by the second flag %0d admitted by it %0d unblocked %0d by a refusal %0d",
        cov_refused, cov_refused_second, cov_admit_second, cov_unblocked, cov_refused_wake);
    $display(
        "tb_binv: lock %0d want %0d counted sent %0d eviction sent %0d excused %0d victim counted %0d",
        cov_lock, cov_want, cov_counted_sent, cov_evict_sent, cov_excused, cov_victim_counted);
    $display(
        "tb_binv: admitted under lock %0d beside an eviction send by flag one %0d flag two %0d at a boundary %0d",
        cov_admit_under_lock, cov_evict_admit_first, cov_evict_admit_second, cov_boundary_admit);
    $display(
        "tb_binv: rises without a wake %0d quiet boundaries %0d directed beside an eviction %0d",
        cov_wake_filtered, cov_boundary_quiet, cov_beside_eviction);
    $display("tb_binv: waiter served %0d low on evictions alone %0d", cov_waiter_served,
             cov_low_evictions);
    $display("tb_binv: victim lookup hits %0d near misses %0d errors %0d", cov_victim_hit,
             cov_victim_near_miss, errors);
    if (errors != 0) begin
      $display("tb_binv: FAIL");
      $fatal(1, "tb_binv failed with %0d errors", errors);
    end
    $display("tb_binv: PASS");
    $finish;
  end

endmodule
