const
  SMS : 2;
  LINES : 2;
  WAYS : 1;
  REQUESTS : 2;
  TOTAL_REQUESTS : SMS * REQUESTS;
  REPLAYS : 2;
  LIVE_OPS : REQUESTS;
  HOLDS : SMS * LIVE_OPS;
  TARGETS : 2;
  UNBLOCK_WINDOW : 4;
  ISSUE_CREDITS : 1;
  EVICT_JOBS : 1;
  READ_HOLDS : 2;
  JOBS : ISSUE_CREDITS + EVICT_JOBS;
  HELD : ISSUE_CREDITS + READ_HOLDS;
  JOB_QUARANTINE : 4;

  -- free read slots a request needs, and a read target at injection
  REQUEST_HOLD_FREE : 2;
  TARGET_HOLD_FREE : 1;

  -- tokens per window and link credits of every SM
  BUDGET : 1;
  LINK_CREDITS : 1;

  -- eviction jobs of other sets, which spend the same tokens
  FOREIGN_EVICTIONS : 0;

  -- lines resident at the start (line w in way w) and tracked by one SM, and whether line 0 then
  -- lacks the sector that stores write
  START_LINES : 0;
  START_PARTIAL : false;

  -- tokens of the tracking SM that may already be spent at the start
  START_SPENT : 0;

  -- an SM whose tokens are not refilled once they have run out
  STUCK : false;

  -- design rules, switched off only to show what each one prevents
  RULE_T2_ORDER : true;
  RULE_T4_ORDER : true;
  RULE_ORDER_UNBLOCK : true;
  RULE_CREDIT_RELEASE : true;
  RULE_UNBLOCKED_RELEASE : true;
  RULE_T4_ADMIT : true;
  RULE_EVICT_LOCK : true;
  RULE_STORE_WANT : true;
  RULE_FILL_END_WAKE : true;
  RULE_BOUNDARY_WAKE : true;
  RULE_JOB_DONE_WAKE : true;
  RULE_PORT_LIVE : true;

  -- the eviction send keeps the token of refused stores, as the lock does
  SEND_KEEPS_WANT : false;

type
  sm_t : scalarset(SMS);
  line_t : 0..LINES-1;
  job_line_t : 0..LINES;
  way_t : 0..WAYS-1;
  index_t : 0..REQUESTS-1;
  issued_t : 0..REQUESTS;
  seq_t : 0..SMS*REQUESTS-1;
  seq_count_t : 0..SMS*REQUESTS;
  version_t : 0..SMS*REQUESTS;
  replay_t : 0..REPLAYS-1;
  replay_count_t : 0..REPLAYS;
  hold_t : 0..HOLDS-1;
  hold_count_t : 0..HOLDS;
  target_t : 0..TARGETS-1;
  target_count_t : 0..TARGETS;
  window_t : 0..UNBLOCK_WINDOW;
  job_t : 0..JOBS-1;
  job_count_t : 0..JOBS;
  quarantine_t : 0..JOB_QUARANTINE;
  held_t : 0..HELD-1;
  held_count_t : 0..HELD;
  credit_t : 0..ISSUE_CREDITS;
  token_t : 0..BUDGET;
  foreign_t : 0..FOREIGN_EVICTIONS;

  kind_e : enum { KindRead, KindStore };
  op_e : enum { OpNone, OpRequest, OpFillDone, OpTarget, OpJobDone };
  mshr_e : enum { MshrFree, MshrOpen, MshrFilled, MshrClosed, MshrServe };
  wait_e : enum { WaitMshr, WaitReadHold, WaitEvictJob, WaitOrder, WaitCredit, WaitSm, WaitFill };
  record_e : enum { WindowQuiet, WindowRefused, WindowAdmitted };

  way_state_t : record
    valid : boolean;
    line : line_t;
    busy : boolean;
    full : boolean;
    inv_pending : boolean;
    sharers : array [sm_t] of boolean;
  end;

  word_t : array [way_t] of way_state_t;

  op_t : record
    op : op_e;
    sm : sm_t;
    index : index_t;
    line : line_t;
    kind : kind_e;
    seq : seq_t;
    from_replay : boolean;
    from_hold : boolean;
    wait : wait_e;
  end;

  target_rec_t : record
    sm : sm_t;
    index : index_t;
  end;

  -- line LINES stands for a line of another set
  job_rec_t : record
    valid : boolean;
    line : job_line_t;
    store : boolean;
    counted : boolean;
    to_send : array [sm_t] of boolean;
    to_ack : array [sm_t] of boolean;
    quarantine : quarantine_t;
  end;

  held_rec_t : record
    valid : boolean;
    read : boolean;
    sm : sm_t;
    index : index_t;
    line : line_t;
    version : version_t;
    job : job_t;
    done : boolean;
  end;

  copy_t : record
    valid : boolean;
    version : version_t;
    frame : way_t;
  end;

  -- per SM state of the invalidation sender
  budget_t : record
    tokens : token_t;
    lock : boolean;
    want : boolean;
    owed : boolean;
    window : record_e;
    blocked : boolean;
    named : boolean;
    stuck : boolean;
  end;

var
  ram : word_t;
  last_valid : boolean;
  last_word : word_t;

  t0 : op_t;
  t2 : op_t;
  t2_data : word_t;
  t3 : op_t;
  t3_word : word_t;
  t3_hit : boolean;
  t3_way : way_t;
  t3_cam : boolean;
  t3_job_hit : boolean;
  t3_job : job_t;
  t3_order : boolean;
  t4_valid : boolean;
  t4_word : word_t;
  t4_alloc : boolean;
  t4_alloc_line : line_t;
  t4_store_job : boolean;
  t4_store_job_line : line_t;
  t4_store_job_index : job_t;
  t4_replay : boolean;
  t4_replay_line : line_t;
  t4_replay_seq : seq_t;

  mshr_state : mshr_e;
  mshr_line : line_t;
  mshr_way : way_t;
  mshr_targets : array [target_t] of target_rec_t;
  mshr_count : target_count_t;
  mshr_injected : target_count_t;
  mshr_wait_victim : boolean;
  mshr_victim_job : job_t;
  mshr_wait_own : boolean;
  mshr_own_job : job_t;

  jobs : array [job_t] of job_rec_t;
  jobdone_wait : array [line_t] of boolean;
  held : array [held_t] of held_rec_t;
  release_unblock : boolean;
  order_unblock : boolean;
  credit_returns : credit_t;
  budgets : array [sm_t] of budget_t;
  foreign : foreign_t;

  replay : array [replay_t] of op_t;
  replay_ready : array [replay_t] of boolean;
  replay_count : replay_count_t;
  replay_waiting : boolean;
  evict_waiting : boolean;
  window : window_t;

  hold_queue : array [hold_t] of op_t;
  hold_ready : array [hold_t] of boolean;
  hold_count : hold_count_t;

  heads : array [sm_t] of op_t;
  issued : array [sm_t] of issued_t;
  next_seq : seq_count_t;
  credits : credit_t;

  -- reference state
  arch : word_t;
  request_line : array [sm_t] of array [index_t] of line_t;
  request_kind : array [sm_t] of array [index_t] of kind_e;
  performed : array [sm_t] of array [index_t] of boolean;
  answered : array [sm_t] of array [index_t] of boolean;
  version : array [line_t] of version_t;
  observed : array [line_t] of version_t;
  copies : array [sm_t] of array [line_t] of copy_t;
  has_credit : array [sm_t] of array [index_t] of boolean;

procedure clear_op(var o : op_t);
begin
  o.op := OpNone;
  undefine o.sm;
  undefine o.index;
  undefine o.line;
  undefine o.kind;
  undefine o.seq;
  undefine o.from_replay;
  undefine o.from_hold;
  undefine o.wait;
end;

procedure clear_way(var w : way_state_t);
begin
  w.valid := false;
  undefine w.line;
  w.busy := false;
  w.full := false;
  w.inv_pending := false;
  for s : sm_t do
    w.sharers[s] := false;
  end;
end;

procedure clear_held(var h : held_rec_t);
begin
  h.valid := false;
  undefine h.read;
  undefine h.sm;
  undefine h.index;
  undefine h.line;
  undefine h.version;
  undefine h.job;
  undefine h.done;
end;

procedure clear_job(var j : job_rec_t);
begin
  j.valid := false;
  undefine j.line;
  undefine j.counted;
  for s : sm_t do
    j.to_send[s] := false;
    j.to_ack[s] := false;
  end;
end;

function words_equal(a : word_t; b : word_t) : boolean;
begin
  for w : way_t do
    if a[w].valid != b[w].valid then
      return false;
    end;
    if a[w].valid then
      if a[w].line != b[w].line | a[w].busy != b[w].busy |
         a[w].full != b[w].full |
         a[w].inv_pending != b[w].inv_pending then
        return false;
      end;
      for s : sm_t do
        if a[w].sharers[s] != b[w].sharers[s] then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function word_hit(w : word_t; l : line_t) : boolean;
begin
  return exists v : way_t do w[v].valid & w[v].line = l end;
end;

function word_way(w : word_t; l : line_t) : way_t;
begin
  for v : way_t do
    if w[v].valid & w[v].line = l then
      return v;
    end;
  end;
  return 0;
end;

function next_request() : 0..SMS*REQUESTS;
var
  count : 0..SMS*REQUESTS;
begin
  count := 0;
  for s : sm_t do
    count := count + issued[s];
  end;
  return count;
end;

function is_request(o : op_t) : boolean;
begin
  return o.op = OpRequest;
end;

function job_live(j : job_t) : boolean;
begin
  return jobs[j].valid & exists s : sm_t do jobs[j].to_send[s] | jobs[j].to_ack[s] end;
end;

function line_has_job(l : line_t) : boolean;
begin
  return exists j : job_t do job_live(j) & jobs[j].line = l end;
end;

function line_job(l : line_t) : job_t;
begin
  for j : job_t do
    if job_live(j) & jobs[j].line = l then
      return j;
    end;
  end;
  return 0;
end;

function free_job_exists() : boolean;
begin
  return exists j : job_t do !jobs[j].valid & jobs[j].quarantine = 0 end;
end;

function free_job() : job_t;
begin
  for j : job_t do
    if !jobs[j].valid & jobs[j].quarantine = 0 then
      return j;
    end;
  end;
  return 0;
end;

function evict_job_ok() : boolean;
var
  count : 0..JOBS;
begin
  count := 0;
  for j : job_t do
    if (jobs[j].valid | jobs[j].quarantine > 0) & !jobs[j].store then
      count := count + 1;
    end;
  end;
  return count < EVICT_JOBS;
end;

function read_holds_free() : 0..READ_HOLDS;
var
  count : 0..READ_HOLDS;
begin
  count := READ_HOLDS;
  for h : held_t do
    if held[h].valid & held[h].read then
      count := count - 1;
    end;
  end;
  return count;
end;

-- one scan of the job table: unsent invalidations of counted jobs, unsent ones of eviction
-- jobs, and link credits left (the L1 returns a credit with its acknowledge)
procedure count_sends(var unsent : array [sm_t] of job_count_t;
                      var evicting : array [sm_t] of boolean;
                      var links : array [sm_t] of 0..LINK_CREDITS);
begin
  for k : sm_t do
    unsent[k] := 0;
    evicting[k] := false;
    links[k] := LINK_CREDITS;
  end;
  for j : job_t do
    if jobs[j].valid then
      for k : sm_t do
        if jobs[j].to_send[k] then
          if jobs[j].counted then
            unsent[k] := unsent[k] + 1;
          else
            evicting[k] := true;
          end;
        end;
        if jobs[j].to_ack[k] then
          links[k] := links[k] - 1;
        end;
      end;
    end;
  end;
end;

-- the flag as registered for T3, which leaves out the job command then in T4
function admit_flag(k : sm_t; need : 1..2; unsent : job_count_t; links : 0..LINK_CREDITS) : boolean;
var
  excluded : 0..1;
begin
  excluded := 0;
  if budgets[k].named then
    excluded := 1;
  end;
  return !budgets[k].lock &
         budgets[k].tokens + excluded >= unsent + need &
         links + excluded >= unsent + need;
end;

-- requests of an SM taken from its port and not yet performed or queued on a miss, and those of
-- them that came from the hold queue
procedure count_live(var live : array [sm_t] of 0..SMS*REQUESTS;
                     var waiting : array [sm_t] of 0..SMS*REQUESTS);
begin
  for s : sm_t do
    live[s] := 0;
    waiting[s] := 0;
  end;
  for r : hold_t do
    if r < hold_count then
      live[hold_queue[r].sm] := live[hold_queue[r].sm] + 1;
      waiting[hold_queue[r].sm] := waiting[hold_queue[r].sm] + 1;
    end;
  end;
  for r : replay_t do
    if r < replay_count then
      live[replay[r].sm] := live[replay[r].sm] + 1;
    end;
  end;
  if is_request(t0) then
    live[t0.sm] := live[t0.sm] + 1;
    if t0.from_hold then
      waiting[t0.sm] := waiting[t0.sm] + 1;
    end;
  end;
  if is_request(t2) then
    live[t2.sm] := live[t2.sm] + 1;
    if t2.from_hold then
      waiting[t2.sm] := waiting[t2.sm] + 1;
    end;
  end;
  if is_request(t3) then
    live[t3.sm] := live[t3.sm] + 1;
    if t3.from_hold then
      waiting[t3.sm] := waiting[t3.sm] + 1;
    end;
  end;
end;

function masked(s : sm_t) : boolean;
begin
  return exists r : replay_t do
    r < replay_count & replay[r].line = heads[s].line
  end;
end;

-- reference view of whether a store at T3 would create or merge into a job
function store_needs_job(s : sm_t; l : line_t) : boolean;
begin
  return line_has_job(l) |
         (word_hit(arch, l) & exists u : sm_t do u != s & arch[word_way(arch, l)].sharers[u] end);
end;

-- reference view of a store that is queued on no miss because its line may gain another sharer
function store_exposed(s : sm_t; l : line_t) : boolean;
begin
  if !word_hit(arch, l) then
    return false;
  end;
  if exists u : sm_t do u != s & arch[word_way(arch, l)].sharers[u] end then
    return true;
  end;
  return mshr_state != MshrFree & mshr_line = l &
         exists t : target_t do
           t < mshr_count & mshr_targets[t].sm != s &
           request_kind[mshr_targets[t].sm][mshr_targets[t].index] = KindRead
         end;
end;

function hold_line_waits(l : line_t) : boolean;
begin
  return exists r : hold_t do r < hold_count & hold_queue[r].line = l end;
end;

function hold_fill_waits(l : line_t) : boolean;
begin
  return exists r : hold_t do
    r < hold_count & hold_queue[r].line = l & hold_queue[r].wait = WaitFill
  end;
end;

-- a job whose invalidation to b can never be sent while b gets no tokens
function job_needs_sm(b : sm_t; j : job_t) : boolean;
begin
  return jobs[j].valid & jobs[j].to_send[b];
end;

-- requests that cannot finish while SM b stays without tokens
function line_needs_sm(b : sm_t; s : sm_t; k : kind_e; l : line_t) : boolean;
begin
  if exists j : job_t do job_needs_sm(b, j) & jobs[j].line = l end then
    return true;
  end;
  if k = KindStore & s != b & word_hit(arch, l) then
    if arch[word_way(arch, l)].sharers[b] then
      return true;
    end;
  end;
  return false;
end;

function needs_sm(b : sm_t; s : sm_t; i : index_t) : boolean;
var
  l : line_t;
begin
  l := request_line[s][i];
  if line_needs_sm(b, s, request_kind[s][i], l) then
    return true;
  end;

  -- every later request of the line is kept behind a store that waits for b
  return exists r : hold_t do
    r < hold_count & hold_queue[r].line = l &
    line_needs_sm(b, hold_queue[r].sm, hold_queue[r].kind, l)
  end;
end;

-- every miss waits when the MSHR waits for b, or when the only frames to take need b's admission
function misses_need_sm(b : sm_t) : boolean;
begin
  if mshr_state != MshrFree then
    if mshr_wait_victim then
      if job_needs_sm(b, mshr_victim_job) then
        return true;
      end;
    end;
    if mshr_wait_own then
      if job_needs_sm(b, mshr_own_job) then
        return true;
      end;
    end;
  end;
  return forall v : way_t do
    arch[v].valid & !arch[v].busy & arch[v].sharers[b] & line_has_job(arch[v].line)
  end;
end;

-- an unperformed request of its SM to the same line ahead of it needs SM b
function behind_sm(b : sm_t; s : sm_t; i : index_t) : boolean;
begin
  return exists j : index_t do
    j < i & !performed[s][j] & needs_sm(b, s, j) & request_line[s][j] = request_line[s][i]
  end;
end;

function credits_held() : 0..SMS*REQUESTS;
var
  count : 0..SMS*REQUESTS;
begin
  count := 0;
  for s : sm_t do
    for i : index_t do
      if has_credit[s][i] then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

procedure observe(l : line_t; v : version_t);
begin
  if v > observed[l] then
    observed[l] := v;
  end;
end;

-- same-line requests of one SM are performed in acceptance order, once
procedure perform(s : sm_t; i : index_t; l : line_t);
begin
  assert !performed[s][i] "request performed twice";
  for j : index_t do
    if j < i & request_line[s][j] = l then
      assert performed[s][j] "same-line requests of one SM performed out of order";
    end;
  end;
  assert request_line[s][i] = l "request performed on another line";
  performed[s][i] := true;
end;

procedure answer(s : sm_t; i : index_t);
begin
  assert performed[s][i] "answer before perform";
  assert !answered[s][i] "request answered twice";
  answered[s][i] := true;
end;

procedure hold_response(read : boolean; s : sm_t; i : index_t; l : line_t; v : version_t; j : job_t);
var
  found : boolean;
begin
  found := false;
  for h : held_t do
    if !found & !held[h].valid then
      found := true;
      held[h].valid := true;
      held[h].read := read;
      held[h].sm := s;
      held[h].index := i;
      held[h].line := l;
      held[h].version := v;
      held[h].job := j;
      held[h].done := false;
    end;
  end;
  assert found "held response table overflow";
end;

-- a read delivered tracked installs a copy at the L1
procedure deliver_tracked(var w : word_t; v : way_t; s : sm_t; i : index_t; l : line_t);
begin
  w[v].sharers[s] := true;
  copies[s][l].valid := true;
  copies[s][l].version := version[l];
  copies[s][l].frame := v;
  observe(l, version[l]);
  answer(s, i);
end;

procedure deliver_untracked(s : sm_t; l : line_t; v : version_t);
begin
  copies[s][l].valid := false;
  undefine copies[s][l].version;
  undefine copies[s][l].frame;
  observe(l, v);
end;

-- an empty set, or its first lines tracked by one SM
ruleset first : sm_t; spent : 0..START_SPENT do
  startstate
  begin
    for w : way_t do
      clear_way(ram[w]);
    end;
    for s : sm_t do
      for l : line_t do
        copies[s][l].valid := false;
        undefine copies[s][l].version;
        undefine copies[s][l].frame;
      end;
    end;
    for w : way_t do
      if w < START_LINES then
        ram[w].valid := true;
        ram[w].line := w;
        ram[w].full := !(START_PARTIAL & w = 0);
        for s : sm_t do
          if s = first then
            ram[w].sharers[s] := true;
            copies[s][w].valid := true;
            copies[s][w].version := 0;
            copies[s][w].frame := w;
          end;
        end;
      end;
    end;
    arch := ram;
    last_valid := false;
    undefine last_word;
    clear_op(t0);
    clear_op(t2);
    undefine t2_data;
    clear_op(t3);
    undefine t3_word;
    undefine t3_hit;
    undefine t3_way;
    undefine t3_cam;
    undefine t3_job_hit;
    undefine t3_job;
    undefine t3_order;
    t4_valid := false;
    undefine t4_word;
    t4_alloc := false;
    undefine t4_alloc_line;
    t4_store_job := false;
    undefine t4_store_job_line;
    undefine t4_store_job_index;
    t4_replay := false;
    undefine t4_replay_line;
    undefine t4_replay_seq;
    mshr_state := MshrFree;
    undefine mshr_line;
    undefine mshr_way;
    undefine mshr_targets;
    mshr_count := 0;
    mshr_injected := 0;
    mshr_wait_victim := false;
    undefine mshr_victim_job;
    mshr_wait_own := false;
    undefine mshr_own_job;
    for j : job_t do
      clear_job(jobs[j]);
      undefine jobs[j].store;
      jobs[j].quarantine := 0;
    end;
    for l : line_t do
      jobdone_wait[l] := false;
      version[l] := 0;
      observed[l] := 0;
    end;
    for h : held_t do
      clear_held(held[h]);
    end;
    release_unblock := false;
    order_unblock := false;
    for r : replay_t do
      clear_op(replay[r]);
      replay_ready[r] := false;
    end;
    replay_count := 0;
    replay_waiting := false;
    evict_waiting := false;
    window := 0;
    for r : hold_t do
      clear_op(hold_queue[r]);
      hold_ready[r] := false;
    end;
    hold_count := 0;
    credit_returns := 0;
    foreign := 0;
    for s : sm_t do
      clear_op(heads[s]);
      issued[s] := 0;
      budgets[s].tokens := BUDGET;
      if s = first & START_LINES > 0 then
        budgets[s].tokens := BUDGET - spent;
      end;
      budgets[s].lock := false;
      budgets[s].want := false;
      budgets[s].owed := false;
      budgets[s].window := WindowQuiet;
      budgets[s].blocked := false;
      budgets[s].named := false;
      budgets[s].stuck := false;
      for i : index_t do
        undefine request_line[s][i];
        undefine request_kind[s][i];
        performed[s][i] := false;
        answered[s][i] := false;
        has_credit[s][i] := false;
      end;
    end;
    next_seq := 0;
    credits := ISSUE_CREDITS;
  end;
end;

-- SM queues

ruleset s : sm_t; k : kind_e; l : line_t do
  rule "request"
    heads[s].op = OpNone & issued[s] < REQUESTS & next_request() < TOTAL_REQUESTS
  ==>
  begin
    heads[s].op := OpRequest;
    heads[s].sm := s;
    heads[s].index := issued[s];
    heads[s].line := l;
    heads[s].kind := k;
    heads[s].from_replay := false;
    heads[s].from_hold := false;
    request_line[s][issued[s]] := l;
    request_kind[s][issued[s]] := k;
    issued[s] := issued[s] + 1;
  end;
end;

-- an L1 drops its copy and acknowledges, returning the link credit

ruleset j : job_t; s : sm_t do
  rule "invalidation taken"
    jobs[j].valid & jobs[j].to_ack[s]
  ==>
  begin
    if jobs[j].line < LINES then
      copies[s][jobs[j].line].valid := false;
      undefine copies[s][jobs[j].line].version;
      undefine copies[s][jobs[j].line].frame;
    end;
    jobs[j].to_ack[s] := false;
  end;
end;

-- a store of another SM waits in the hold queue for s
function store_refused(s : sm_t) : boolean;
begin
  return exists r : hold_t do
    r < hold_count & hold_queue[r].wait = WaitSm & hold_queue[r].sm != s &
    word_hit(arch, hold_queue[r].line) & arch[word_way(arch, hold_queue[r].line)].sharers[s]
  end;
end;

-- an eviction job of another set, which competes for the tokens only while a refused store waits
ruleset s : sm_t do
  rule "eviction in another set"
    foreign < FOREIGN_EVICTIONS & evict_job_ok() & free_job_exists() & store_refused(s)
  ==>
  var
    j : job_t;
  begin
    j := free_job();
    jobs[j].valid := true;
    jobs[j].line := LINES;
    jobs[j].store := false;
    jobs[j].counted := false;
    jobs[j].to_send[s] := true;
    foreign := foreign + 1;
  end;

  -- the SM's window lasts past every other event from here on
  rule "tokens no longer refilled"
    STUCK & budgets[s].tokens = 0 & !exists u : sm_t do budgets[u].stuck end
  ==>
  begin
    budgets[s].stuck := true;
  end;
end;

-- held response released after its job died

ruleset h : held_t do
  rule "release held response"
    held[h].valid & held[h].done
  ==>
  begin
    if held[h].read then
      deliver_untracked(held[h].sm, held[h].line, held[h].version);
      release_unblock := true;
    else
      assert has_credit[held[h].sm][held[h].index] "held store without its credit";
      observe(held[h].line, held[h].version);
      has_credit[held[h].sm][held[h].index] := false;
      credit_returns := credit_returns + 1;
    end;
    answer(held[h].sm, held[h].index);
    clear_held(held[h]);
  end;
end;

-- memory read, issued only when no job of the victim line or own line is live

rule "fill data"
  mshr_state = MshrOpen & !mshr_wait_victim & !mshr_wait_own
==>
begin
  assert !line_has_job(mshr_line) "miss sent to memory while its line has a live job";
  for s : sm_t do
    for l : line_t do
      assert !(copies[s][l].valid & copies[s][l].frame = mshr_way &
               !(l = mshr_line & arch[mshr_way].sharers[s]))
        "frame refilled while a copy of its previous line is not invalidated";
    end;
  end;
  mshr_state := MshrFilled;
end;

-- a window boundary is taken only where it changes a token or a window record, because a
-- boundary that changes nothing would only wake the hold queue and hide a missing wake
function boundary_changes() : boolean;
begin
  return exists k : sm_t do
    (budgets[k].tokens < BUDGET & !budgets[k].stuck) | budgets[k].window != WindowQuiet |
    budgets[k].want | budgets[k].owed
  end;
end;

-- the arbiter's choice matters only when both ports hold a request, and the first SM stands in
-- for both otherwise
function pick_matters(pick : sm_t) : boolean;
begin
  if forall u : sm_t do heads[u].op = OpRequest end then
    return true;
  end;
  for u : sm_t do
    return u = pick;
  end;
end;

-- one clock edge

ruleset pick : sm_t; victim : way_t; boundary : boolean do
  rule "clock"
    pick_matters(pick) & (!boundary | boundary_changes())
  ==>
  var
    word : word_t;
    next_word : word_t;
    forwarded : word_t;
    cam_t2 : boolean;
    job_hit_t2 : boolean;
    job_t2 : job_t;
    order_t2 : boolean;
    retag : boolean;
    to_replay : boolean;
    write_word : boolean;
    wait : wait_e;
    alloc : boolean;
    mshr_unblock : boolean;
    unblock : boolean;
    hold : boolean;
    cam : boolean;
    job_hit : boolean;
    job_index : job_t;
    older : boolean;
    chosen : way_t;
    found : boolean;
    kept : target_count_t;
    stop : boolean;
    others : boolean;
    exposed : boolean;
    seen : boolean;
    locked : boolean;
    inflight : 0..4;
    old_t0 : op_t;
    old_t2 : op_t;
    old_t3 : op_t;
    old_ram : word_t;
    mshr_waits_q : boolean;
    evict_waits_q : boolean;
    s : sm_t;
    l : line_t;
    vl : line_t;
    picked : boolean;
    store_job : boolean;
    store_job_index : job_t;
    retired_evict : boolean;
    freed_job : boolean;
    t0_moves : boolean;
    needs_evict : boolean;
    victim_live : boolean;
    victim_job : job_t;
    j : job_t;
    replayed_left : boolean;
    to_hold : boolean;
    hold_release : boolean;
    fell : boolean;
    fill_end : boolean;
    fill_line : line_t;
    admit : array [sm_t] of boolean;
    lock_next : array [sm_t] of boolean;
    refused : array [sm_t] of boolean;
    named : array [sm_t] of boolean;
    added : array [sm_t] of boolean;
    refused_any : boolean;
    unsent : array [sm_t] of job_count_t;
    evicting : array [sm_t] of boolean;
    links : array [sm_t] of 0..LINK_CREDITS;
    sm_admit : array [sm_t] of boolean;
    sent : boolean;
    spare : 1..2;
    admit_next : boolean;
    live : array [sm_t] of 0..SMS*REQUESTS;
    waiting : array [sm_t] of 0..SMS*REQUESTS;
    port_ok : array [sm_t] of boolean;
  begin
    -- the port is held only while its SM has LIVE_OPS requests live
    count_live(live, waiting);
    for u : sm_t do
      port_ok[u] := heads[u].op = OpRequest & !masked(u) & live[u] < LIVE_OPS;
      if !RULE_PORT_LIVE then
        port_ok[u] := port_ok[u] & waiting[u] = 0;
      end;
      assert port_ok[u] | heads[u].op != OpRequest | masked(u) | live[u] >= LIVE_OPS
        "SM skipped at the port below its live limit";
    end;

    old_t0 := t0;
    old_t2 := t2;
    old_t3 := t3;
    old_ram := ram;
    mshr_waits_q := exists r : replay_t do r < replay_count & replay[r].wait = WaitMshr end;
    evict_waits_q := (exists r : replay_t do r < replay_count & replay[r].wait = WaitEvictJob end) |
                     (exists r : hold_t do r < hold_count & hold_queue[r].wait = WaitEvictJob end);

    -- invalidation sender: flags seen by T3 this cycle, the lock for the next one, and the sends
    -- of this edge, all from the values before the edge
    count_sends(unsent, evicting, links);
    for k : sm_t do
      sm_admit[k] := admit_flag(k, 1, unsent[k], links[k]);
      if RULE_T4_ADMIT & budgets[k].named then
        admit[k] := admit_flag(k, 2, unsent[k], links[k]);
      else
        admit[k] := sm_admit[k];
      end;
      refused[k] := false;
      named[k] := false;
      lock_next[k] := RULE_EVICT_LOCK & evicting[k] & links[k] >= 1;
      if RULE_STORE_WANT & budgets[k].want then
        lock_next[k] := lock_next[k] & budgets[k].tokens >= unsent[k] + 2;
      else
        lock_next[k] := lock_next[k] & budgets[k].tokens >= unsent[k] + 1;
      end;

      sent := false;
      spare := 1;
      if SEND_KEEPS_WANT & budgets[k].want then
        spare := 2;
      end;
      if unsent[k] > 0 then
        if budgets[k].tokens >= 1 & links[k] >= 1 then
          for i : job_t do
            if !sent & jobs[i].valid & jobs[i].counted & jobs[i].to_send[k] then
              sent := true;
              jobs[i].to_send[k] := false;
              jobs[i].to_ack[k] := true;
            end;
          end;
        end;
      elsif evicting[k] & (budgets[k].lock | !RULE_EVICT_LOCK) & links[k] >= 1 & budgets[k].tokens >= spare then
        -- a window that follows one in which a store was refused and none admitted keeps a token
        -- for stores
        assert !budgets[k].owed | budgets[k].tokens >= 2 "eviction takes the token left to refused stores";
        cover budgets[k].lock "eviction invalidation sent under the lock";
        for i : job_t do
          if !sent & jobs[i].valid & !jobs[i].counted & jobs[i].to_send[k] then
            sent := true;
            jobs[i].to_send[k] := false;
            jobs[i].to_ack[k] := true;
          end;
        end;
      end;
      if sent then
        budgets[k].tokens := budgets[k].tokens - 1;
      end;
    end;

    -- T2 compare on a word forwarded from registered sources only
    if t2.op != OpNone then
      if t4_valid then
        forwarded := t4_word;
      elsif last_valid then
        forwarded := last_word;
      else
        forwarded := t2_data;
      end;
      if t2.op = OpRequest then
        cam_t2 := mshr_state != MshrFree & mshr_line = t2.line;
        job_hit_t2 := line_has_job(t2.line);
        if job_hit_t2 then
          job_t2 := line_job(t2.line);
        end;

        -- an entry that leaves for T0 at this edge is still compared here
        order_t2 := (RULE_T2_ORDER & is_request(t0) & t0.line = t2.line & t0.seq < t2.seq) |
                    (exists r : replay_t do
                       r < replay_count & replay[r].line = t2.line & replay[r].seq < t2.seq
                     end) |
                    (exists r : hold_t do
                       r < hold_count & hold_queue[r].line = t2.line & hold_queue[r].seq < t2.seq
                     end);
      end;
    end;

    retag := false;
    to_replay := false;
    write_word := false;
    alloc := false;
    mshr_unblock := false;
    store_job := false;
    replayed_left := false;
    fill_end := false;
    refused_any := false;

    -- T3 takes the word from the T4 register when it holds one
    if t3.op != OpNone then
      if t4_valid then
        word := t4_word;
      else
        word := t3_word;
      end;
      assert words_equal(word, arch) "T3 works on a stale set word";
      next_word := word;
      l := t3.line;

      -- job lookup corrected for a store job created by the operation in T4 and confirmed live
      if t3.op = OpRequest then
        if t4_store_job & t4_store_job_line = l then
          job_hit := true;
          job_index := t4_store_job_index;
        else
          job_hit := t3_job_hit;
          if job_hit then
            job_index := t3_job;
          end;
        end;
        if job_hit then
          job_hit := job_live(job_index) & jobs[job_index].line = l;
        end;
        assert job_hit = line_has_job(l) "job lookup result is stale";
      else
        job_hit := line_has_job(l);
        if job_hit then
          job_index := line_job(l);
        end;
      end;

      switch t3.op
        case OpRequest:
          s := t3.sm;
          assert t3_hit = word_hit(arch, l) "T2 tag compare is stale";
          if t3_hit then
            assert t3_way = word_way(arch, l) "T2 way is stale";
          end;

          -- CAM result corrected for the allocation in T4 and confirmed live
          cam := (t3_cam | (t4_alloc & t4_alloc_line = l)) &
                 mshr_state != MshrFree & mshr_line = l;
          assert cam = (mshr_state != MshrFree & mshr_line = l) "MSHR CAM result is stale";

          -- the request ahead, replayed after the T2 compare was registered
          older := t3_order |
                   (RULE_T4_ORDER & t4_replay & t4_replay_line = l & t4_replay_seq < t3.seq);

          if older then
            to_replay := true;
            wait := WaitOrder;
            cover t3_order "younger request replayed by the T2 compare";
            cover !t3_order "younger request replayed behind the request in T4";
          elsif cam then
            if (mshr_state = MshrOpen | mshr_state = MshrFilled) & mshr_count < TARGETS then
              -- a store is not queued where a read of another SM may make it need a job
              others := exists u : sm_t do u != s & next_word[mshr_way].sharers[u] end;
              exposed := false;
              if t3.kind = KindStore then
                exposed := others |
                           exists t : target_t do
                             t < mshr_count & mshr_targets[t].sm != s &
                             request_kind[mshr_targets[t].sm][mshr_targets[t].index] = KindRead
                           end;
              end;
              if exposed then
                to_replay := true;
                wait := WaitFill;
                assert store_exposed(s, l) "store waits for a fill it need not wait for";
                cover !others "store meets a pending read of another SM and waits for the fill";
                cover others "store meets the miss of a resident line that another SM shares";
              else
                mshr_targets[mshr_count].sm := s;
                mshr_targets[mshr_count].index := t3.index;
                mshr_count := mshr_count + 1;
                cover t3.kind = KindStore "store appended as a target";
              end;
            else
              to_replay := true;
              wait := WaitMshr;
            end;
          elsif t3_hit & (t3.kind = KindRead | next_word[t3_way].full) then
            assert !next_word[t3_way].busy "busy frame without a live MSHR";
            if t3.kind = KindRead then
              if job_hit then
                if read_holds_free() >= REQUEST_HOLD_FREE then
                  perform(s, t3.index, l);
                  hold_response(true, s, t3.index, l, version[l], job_index);
                  cover true "read held at a hit";
                else
                  to_replay := true;
                  wait := WaitReadHold;
                  cover true "read replayed for a read slot";
                end;
              else
                perform(s, t3.index, l);
                deliver_tracked(next_word, t3_way, s, t3.index, l);
              end;
            else
              -- every other sharer must be admitted before the store takes a credit
              others := exists u : sm_t do u != s & next_word[t3_way].sharers[u] end;
              if job_hit | others then
                for u : sm_t do
                  if u != s & next_word[t3_way].sharers[u] & !admit[u] then
                    refused[u] := true;
                    refused_any := true;
                  end;
                end;
                if refused_any then
                  to_replay := true;
                  wait := WaitSm;
                  assert store_needs_job(s, l) "store that needs no job waits for an SM";
                  seen := exists u : sm_t do refused[u] & sm_admit[u] end;
                  locked := exists u : sm_t do refused[u] & budgets[u].lock end;
                  cover true "store refused for an SM";
                  cover seen "store refused for the command in T4 alone";
                  cover locked "store refused during an eviction's turn";
                elsif credits = 0 then
                  to_replay := true;
                  wait := WaitCredit;
                  assert store_needs_job(s, l) "store that needs no job waits for a credit";
                  cover true "store waits for a credit";
                end;
              end;
              if !to_replay then
                perform(s, t3.index, l);
                version[l] := version[l] + 1;
                if copies[s][l].valid then
                  copies[s][l].version := version[l];
                end;
                if job_hit | others then
                  credits := credits - 1;
                  has_credit[s][t3.index] := true;
                  seen := exists u : sm_t do u != s & next_word[t3_way].sharers[u] & budgets[u].named end;
                  cover seen "store admitted for an SM named by the command in T4";
                end;
                if job_hit then
                  assert jobs[job_index].counted "store merges into an uncounted job";
                  for u : sm_t do
                    if u != s & next_word[t3_way].sharers[u] then
                      assert !jobs[job_index].to_send[u] & !jobs[job_index].to_ack[u]
                        "sharer already waited for by the job";
                      jobs[job_index].to_send[u] := true;
                      named[u] := true;
                    end;
                  end;
                  hold_response(false, s, t3.index, l, version[l], job_index);
                  cover true "store merged into a live job";
                  next_word[t3_way].inv_pending := true;
                elsif others then
                  assert free_job_exists() "job table overflow at a store job";
                  j := free_job();
                  jobs[j].valid := true;
                  jobs[j].line := l;
                  jobs[j].store := true;
                  jobs[j].counted := true;
                  for u : sm_t do
                    jobs[j].to_send[u] := u != s & next_word[t3_way].sharers[u];
                    named[u] := jobs[j].to_send[u];
                  end;
                  store_job := true;
                  store_job_index := j;
                  hold_response(false, s, t3.index, l, version[l], j);
                  cover true "store job created at a hit";
                  seen := exists k : job_t do jobs[k].quarantine > 0 end;
                  cover seen "store job created beside a quarantined index";
                  next_word[t3_way].inv_pending := true;
                else
                  observe(l, version[l]);
                  answer(s, t3.index);
                end;
                for u : sm_t do
                  if u != s then
                    next_word[t3_way].sharers[u] := false;
                  end;
                end;
              end;
            end;
            write_word := !to_replay;
          elsif t3_hit then
            -- a store that misses the store sector of a resident line
            assert !next_word[t3_way].busy "busy frame without a live MSHR";
            if mshr_state != MshrFree | (!t3.from_replay & replay_waiting) then
              to_replay := true;
              wait := WaitMshr;
            else
              exposed := exists u : sm_t do u != s & next_word[t3_way].sharers[u] end;
              next_word[t3_way].busy := true;
              alloc := true;
              write_word := true;
              mshr_state := MshrOpen;
              mshr_line := l;
              mshr_way := t3_way;
              mshr_wait_victim := false;
              undefine mshr_victim_job;
              mshr_wait_own := job_hit;
              if job_hit then
                mshr_own_job := job_index;
              else
                undefine mshr_own_job;
              end;
              mshr_injected := 0;
              if exposed then
                -- fetch without a target, and wait for the fill
                to_replay := true;
                wait := WaitFill;
                mshr_count := 0;
                undefine mshr_targets;
                assert store_exposed(s, l) "store waits for a fill it need not wait for";
                cover true "store misses a resident line that another SM shares";
              else
                mshr_targets[0].sm := s;
                mshr_targets[0].index := t3.index;
                mshr_count := 1;
                cover true "store allocates on a resident line";
              end;
            end;
          elsif mshr_state != MshrFree | (!t3.from_replay & replay_waiting) then
            to_replay := true;
            wait := WaitMshr;
          else
            found := false;
            if !next_word[victim].busy then
              chosen := victim;
              found := true;
            else
              for v : way_t do
                if !found & !next_word[v].busy then
                  chosen := v;
                  found := true;
                end;
              end;
            end;
            if !found then
              to_replay := true;
              wait := WaitMshr;
            else
              -- victim lookup is exact, and a merge into its counted job needs the same admission
              victim_live := false;
              needs_evict := false;
              if next_word[chosen].valid then
                vl := next_word[chosen].line;
                victim_live := line_has_job(vl);
                if victim_live then
                  victim_job := line_job(vl);
                  for u : sm_t do
                    if next_word[chosen].sharers[u] & !admit[u] then
                      refused[u] := true;
                      refused_any := true;
                    end;
                  end;
                end;
                needs_evict := !victim_live &
                               exists u : sm_t do next_word[chosen].sharers[u] end;
              end;
              if refused_any then
                to_replay := true;
                wait := WaitEvictJob;
              elsif needs_evict & (!evict_job_ok() | (!t3.from_replay & evict_waiting)) then
                to_replay := true;
                wait := WaitEvictJob;
              else
                assert !arch[chosen].busy "busy frame chosen as victim";
                mshr_wait_victim := false;
                undefine mshr_victim_job;
                if victim_live then
                  assert jobs[victim_job].counted "eviction merges into an uncounted job";
                  for u : sm_t do
                    if next_word[chosen].sharers[u] then
                      assert !jobs[victim_job].to_send[u] & !jobs[victim_job].to_ack[u]
                        "sharer already waited for by the job";
                      jobs[victim_job].to_send[u] := true;
                      named[u] := true;
                    end;
                  end;
                  mshr_wait_victim := true;
                  mshr_victim_job := victim_job;
                  cover true "eviction merged into a live job";
                elsif needs_evict then
                  assert free_job_exists() "job table overflow at an eviction job";
                  j := free_job();
                  jobs[j].valid := true;
                  jobs[j].line := vl;
                  jobs[j].store := false;
                  jobs[j].counted := false;
                  for u : sm_t do
                    jobs[j].to_send[u] := next_word[chosen].sharers[u];
                  end;
                  mshr_wait_victim := true;
                  mshr_victim_job := j;
                  cover true "eviction job created";
                end;
                mshr_wait_own := job_hit;
                if job_hit then
                  mshr_own_job := job_index;
                else
                  undefine mshr_own_job;
                end;
                clear_way(next_word[chosen]);
                next_word[chosen].valid := true;
                next_word[chosen].line := l;
                next_word[chosen].busy := true;
                retag := true;
                alloc := true;
                write_word := true;
                mshr_state := MshrOpen;
                mshr_line := l;
                mshr_way := chosen;
                mshr_targets[0].sm := s;
                mshr_targets[0].index := t3.index;
                mshr_count := 1;
                mshr_injected := 0;
              end;
            end;
          end;

          if !to_replay then
            write_word := true;
          end;
          if !to_replay & t3.from_replay then
            replayed_left := true;
            cover t3.wait = WaitOrder "request replayed for order performed";
            cover t3.wait = WaitFill "store performed after waiting for a fill";
            cover t3.wait = WaitSm "refused store performed";
          end;

        case OpFillDone:
          assert mshr_state = MshrClosed "fill-done without a closed MSHR";
          assert !job_hit "fill-done pass meets a live job of its line";
          next_word[mshr_way].full := true;
          fill_end := true;
          fill_line := l;
          write_word := true;

          -- read targets ahead of the first store
          kept := 0;
          stop := false;
          for i : target_t do
            if i < mshr_count then
              if !stop & request_kind[mshr_targets[i].sm][mshr_targets[i].index] = KindRead then
                perform(mshr_targets[i].sm, mshr_targets[i].index, l);
                deliver_tracked(next_word, mshr_way, mshr_targets[i].sm, mshr_targets[i].index, l);
              else
                stop := true;
                mshr_targets[kept] := mshr_targets[i];
                kept := kept + 1;
              end;
            end;
          end;
          for i : target_t do
            if i >= kept then
              undefine mshr_targets[i];
            end;
          end;
          mshr_count := kept;
          if kept = 0 then
            next_word[mshr_way].busy := false;
            mshr_unblock := true;
          else
            mshr_state := MshrServe;
          end;

        case OpTarget:
          assert mshr_state = MshrServe "target without a serving MSHR";
          s := t3.sm;
          write_word := true;
          perform(s, t3.index, l);
          if request_kind[s][t3.index] = KindRead then
            assert !job_hit "read target meets a live job";
            deliver_tracked(next_word, mshr_way, s, t3.index, l);
          else
            version[l] := version[l] + 1;
            if copies[s][l].valid then
              copies[s][l].version := version[l];
            end;
            others := exists u : sm_t do u != s & next_word[mshr_way].sharers[u] end;
            assert !job_hit & !others "store target would be held on a job";
            observe(l, version[l]);
            answer(s, t3.index);
            cover true "store performed as a target";
          end;
          if t3.index = mshr_targets[mshr_count - 1].index &
             t3.sm = mshr_targets[mshr_count - 1].sm then
            next_word[mshr_way].busy := false;
            mshr_unblock := true;
          end;

        case OpJobDone:
          write_word := true;
          if word_hit(next_word, l) & !job_hit then
            next_word[word_way(next_word, l)].inv_pending := false;
            cover true "job-done pass clears inv pending";
          end;
      end;

      if write_word then
        arch := next_word;
      end;
    end;

    -- the operation that ends the MSHR frees it, visible from the next cycle
    if mshr_unblock then
      mshr_state := MshrFree;
      undefine mshr_line;
      undefine mshr_way;
      undefine mshr_targets;
      mshr_count := 0;
      mshr_injected := 0;
      mshr_wait_victim := false;
      undefine mshr_victim_job;
      mshr_wait_own := false;
      undefine mshr_own_job;
    end;

    -- dead jobs are freed and broadcast on job_done
    -- store slots and the eviction count follow a job to the end of its quarantine, so a
    -- returned credit or eviction offer always finds a free index
    retired_evict := false;
    freed_job := false;
    for k : job_t do
      if jobs[k].quarantine > 0 then
        jobs[k].quarantine := jobs[k].quarantine - 1;
        if jobs[k].quarantine = 0 then
          if !jobs[k].store then
            retired_evict := true;
          end;
          for h : held_t do
            if held[h].valid & !held[h].read & held[h].job = k then
              held[h].done := true;
            end;
          end;
          undefine jobs[k].store;
        end;
      end;
    end;
    for k : job_t do
      if jobs[k].valid & !job_live(k) then
        freed_job := true;
        if mshr_wait_victim & mshr_victim_job = k then
          mshr_wait_victim := false;
          undefine mshr_victim_job;
        end;
        if mshr_wait_own & mshr_own_job = k then
          mshr_wait_own := false;
          undefine mshr_own_job;
        end;
        for h : held_t do
          if held[h].valid & held[h].read & held[h].job = k then
            held[h].done := true;
          end;
        end;
        if jobs[k].store then
          jobdone_wait[jobs[k].line] := true;
        end;
        clear_job(jobs[k]);
        jobs[k].quarantine := JOB_QUARANTINE;
      end;
    end;

    unblock := mshr_unblock | retired_evict | release_unblock | order_unblock;

    -- window records, then the boundary, which ends the window of this cycle's decision
    for k : sm_t do
      if refused[k] then
        budgets[k].want := true;
        if budgets[k].window = WindowQuiet then
          budgets[k].window := WindowRefused;
        end;
      end;
      if named[k] then
        budgets[k].window := WindowAdmitted;
      end;
    end;
    if boundary then
      for k : sm_t do
        if !budgets[k].stuck then
          budgets[k].tokens := BUDGET;
        end;
        budgets[k].want := budgets[k].window = WindowRefused;
        budgets[k].owed := budgets[k].want;
        budgets[k].window := WindowQuiet;
      end;
    end;

    -- registered lock and T4 names, and the blocked flag that the next cycle's T3 sees
    count_sends(unsent, evicting, links);
    fell := false;
    for k : sm_t do
      assert budgets[k].tokens >= unsent[k] "counted invalidation without its token";
      budgets[k].lock := lock_next[k];
      budgets[k].named := named[k];
      admit_next := admit_flag(k, 1, unsent[k], links[k]);
      if budgets[k].blocked & admit_next then
        fell := true;
      end;
      budgets[k].blocked := !admit_next;
    end;

    -- the count seen at T3 is the registered one
    hold_release := release_unblock | retired_evict | (RULE_JOB_DONE_WAKE & freed_job) |
                    (RULE_CREDIT_RELEASE & credit_returns > 0 & credits = 0) |
                    (RULE_UNBLOCKED_RELEASE & fell) |
                    (RULE_BOUNDARY_WAKE & boundary);
    if fill_end then
      hold_release := hold_release | (RULE_FILL_END_WAKE & hold_fill_waits(fill_line));
    end;
    credits := credits + credit_returns;
    credit_returns := 0;
    release_unblock := false;
    order_unblock := RULE_ORDER_UNBLOCK & replayed_left;

    -- T2 holds and T1 accepts nothing for one cycle while T3 retags a way of their set
    hold := retag & old_t2.op != OpNone;

    -- the RAM write at this edge is not seen by the read on the same edge
    if t4_valid then
      last_valid := true;
      last_word := t4_word;
      ram := t4_word;
    else
      last_valid := false;
      undefine last_word;
    end;

    if old_t3.op != OpNone & write_word then
      t4_valid := true;
      t4_word := next_word;
      t4_alloc := alloc;
      if alloc then
        t4_alloc_line := old_t3.line;
      else
        undefine t4_alloc_line;
      end;
    else
      t4_valid := false;
      undefine t4_word;
      t4_alloc := false;
      undefine t4_alloc_line;
    end;
    t4_store_job := store_job;
    if store_job then
      t4_store_job_line := old_t3.line;
      t4_store_job_index := store_job_index;
    else
      undefine t4_store_job_line;
      undefine t4_store_job_index;
    end;
    t4_replay := to_replay;
    if to_replay then
      t4_replay_line := old_t3.line;
      t4_replay_seq := old_t3.seq;
    else
      undefine t4_replay_line;
      undefine t4_replay_seq;
    end;

    if hold | old_t2.op = OpNone then
      clear_op(t3);
      undefine t3_word;
      undefine t3_hit;
      undefine t3_way;
      undefine t3_cam;
      undefine t3_job_hit;
      undefine t3_job;
      undefine t3_order;
    else
      t3 := old_t2;
      t3_word := forwarded;
      if old_t2.op = OpRequest then
        t3_hit := word_hit(forwarded, old_t2.line);
        if t3_hit then
          t3_way := word_way(forwarded, old_t2.line);
        else
          undefine t3_way;
        end;
        t3_cam := cam_t2;
        t3_job_hit := job_hit_t2;
        if job_hit_t2 then
          t3_job := job_t2;
        else
          undefine t3_job;
        end;
        t3_order := order_t2;
      else
        undefine t3_hit;
        undefine t3_way;
        undefine t3_cam;
        undefine t3_job_hit;
        undefine t3_job;
        undefine t3_order;
      end;
    end;

    -- T1 accepts one operation into T2 with the tag RAM read of this cycle,
    -- MSHR operations first, then job-done passes, then T0
    t0_moves := false;
    if !hold then
      clear_op(t2);
      if mshr_state = MshrFilled then
        t2.op := OpFillDone;
        t2.line := mshr_line;
        mshr_state := MshrClosed;
      elsif mshr_state = MshrServe & mshr_injected < mshr_count &
            (request_kind[mshr_targets[mshr_injected].sm][mshr_targets[mshr_injected].index] = KindStore |
             read_holds_free() >= TARGET_HOLD_FREE) then
        t2.op := OpTarget;
        t2.sm := mshr_targets[mshr_injected].sm;
        t2.index := mshr_targets[mshr_injected].index;
        t2.line := mshr_line;
        mshr_injected := mshr_injected + 1;
      elsif exists k : line_t do jobdone_wait[k] end then
        found := false;
        for k : line_t do
          if !found & jobdone_wait[k] then
            found := true;
            t2.op := OpJobDone;
            t2.line := k;
            jobdone_wait[k] := false;
          end;
        end;
      elsif old_t0.op != OpNone then
        t2 := old_t0;
        t0_moves := true;
      end;
      if t2.op != OpNone then
        t2_data := old_ram;
      else
        undefine t2_data;
      end;
    end;

    -- waits for jobs, credits, SMs and fills go to the hold queue, and so does an order wait
    -- behind one of its line
    to_hold := false;
    if to_replay then
      to_hold := wait = WaitReadHold | wait = WaitEvictJob | wait = WaitCredit | wait = WaitSm |
                 wait = WaitFill | (wait = WaitOrder & hold_line_waits(old_t3.line));
    end;

    -- T0 is loaded only while empty or accepted by T1, replays ahead of new requests
    if old_t0.op = OpNone | t0_moves then
      clear_op(t0);
      if replay_count > 0 & replay_ready[0] then
        t0 := replay[0];
        for r : replay_t do
          if r + 1 < replay_count then
            replay[r] := replay[r + 1];
            replay_ready[r] := replay_ready[r + 1];
          end;
        end;
        replay_count := replay_count - 1;
        clear_op(replay[replay_count]);
        replay_ready[replay_count] := false;
      else
        -- issue only while free replay entries cover every request in flight
        inflight := 1;
        if is_request(t2) then
          inflight := inflight + 1;
        end;
        if is_request(t3) then
          inflight := inflight + 1;
        end;
        if to_replay & !to_hold then
          inflight := inflight + 1;
        end;
        if REPLAYS - replay_count >= inflight & hold_count > 0 & hold_ready[0] then
          t0 := hold_queue[0];
          for r : hold_t do
            if r + 1 < hold_count then
              hold_queue[r] := hold_queue[r + 1];
              hold_ready[r] := hold_ready[r + 1];
            end;
          end;
          hold_count := hold_count - 1;
          clear_op(hold_queue[hold_count]);
          hold_ready[hold_count] := false;
        elsif REPLAYS - replay_count >= inflight then
          picked := false;
          if port_ok[pick] then
            s := pick;
            picked := true;
          else
            for u : sm_t do
              if !picked & port_ok[u] then
                s := u;
                picked := true;
              end;
            end;
          end;
          if picked then
            t0 := heads[s];
            t0.seq := next_seq;
            next_seq := next_seq + 1;
            clear_op(heads[s]);
            cover waiting[s] > 0 "request issued beside a waiting request of its SM";
          end;
        end;
      end;
    end;

    -- replay queue write, flags registered from the queue of this cycle
    replay_waiting := mshr_waits_q;
    evict_waiting := evict_waits_q;
    if window > 0 then
      window := window - 1;
    end;
    if unblock then
      window := UNBLOCK_WINDOW;
      for r : replay_t do
        if r < replay_count then
          replay_ready[r] := true;
        end;
      end;
    end;
    if to_replay & !to_hold then
      assert replay_count < REPLAYS "replay queue overflow";
      replay[replay_count] := old_t3;
      replay[replay_count].from_replay := true;
      replay[replay_count].from_hold := false;
      replay[replay_count].wait := wait;
      replay_ready[replay_count] := window > 0 | unblock;
      replay_count := replay_count + 1;
    end;

    -- hold queue write, with no window after a release, because each release comes on the
    -- edge on which a T3 decision that missed it is written
    if hold_release then
      for r : hold_t do
        if r < hold_count then
          hold_ready[r] := true;
        end;
      end;
    end;
    if to_hold then
      assert hold_count < HOLDS "hold queue overflow";
      hold_queue[hold_count] := old_t3;
      hold_queue[hold_count].from_replay := true;
      hold_queue[hold_count].from_hold := true;
      hold_queue[hold_count].wait := wait;
      hold_ready[hold_count] := hold_release |
                                (wait = WaitOrder & forall r : hold_t do r < hold_count -> hold_ready[r] end);
      hold_count := hold_count + 1;
    end;
  end;
end;

-- properties
invariant "one way per line"
  forall v : way_t do
    forall w : way_t do
      v != w & arch[v].valid & arch[w].valid -> arch[v].line != arch[w].line
    end
  end;

invariant "MSHR owns a busy frame"
  forall v : way_t do
    arch[v].busy -> (mshr_state != MshrFree & mshr_way = v)
  end;

invariant "tracked copy is covered"
  forall s : sm_t do
    forall l : line_t do
      copies[s][l].valid ->
        ((arch[copies[s][l].frame].valid & arch[copies[s][l].frame].line = l &
          arch[copies[s][l].frame].sharers[s]) |
         exists j : job_t do
           jobs[j].valid & jobs[j].line = l & (jobs[j].to_send[s] | jobs[j].to_ack[s])
         end)
    end
  end;

invariant "tracked copy is not older than an observed value"
  forall s : sm_t do
    forall l : line_t do
      copies[s][l].valid -> copies[s][l].version >= observed[l]
    end
  end;

invariant "sharer is not also waited for by a job of its line"
  forall v : way_t do
    forall s : sm_t do
      arch[v].valid & arch[v].sharers[s] ->
        !exists j : job_t do
          jobs[j].valid & jobs[j].line = arch[v].line & (jobs[j].to_send[s] | jobs[j].to_ack[s])
        end
    end
  end;

invariant "live job of a resident line sets inv pending"
  forall v : way_t do
    arch[v].valid & !arch[v].busy & line_has_job(arch[v].line) -> arch[v].inv_pending
  end;

invariant "waiting request holds no credit and is not performed"
  (forall r : replay_t do
     r < replay_count ->
       (!has_credit[replay[r].sm][replay[r].index] & !performed[replay[r].sm][replay[r].index])
   end) &
  (forall r : hold_t do
     r < hold_count ->
       (!has_credit[hold_queue[r].sm][hold_queue[r].index] & !performed[hold_queue[r].sm][hold_queue[r].index])
   end);

invariant "credit held only by a held store"
  forall s : sm_t do
    forall i : index_t do
      has_credit[s][i] ->
        exists h : held_t do
          held[h].valid & !held[h].read & held[h].sm = s & held[h].index = i
        end
    end
  end;

invariant "held store has its credit"
  forall h : held_t do
    held[h].valid & !held[h].read -> has_credit[held[h].sm][held[h].index]
  end;

invariant "credits are conserved"
  credits + credit_returns + credits_held() = ISSUE_CREDITS;

-- checked from every state, so it covers the requests issued later as well
liveness "every request answered and the slice drained"
  (exists b : sm_t do budgets[b].stuck end) |
  ((forall s : sm_t do
      forall i : index_t do i < issued[s] -> answered[s][i] end
    end) &
   mshr_state = MshrFree & (forall j : job_t do !jobs[j].valid end) &
   (forall h : held_t do !held[h].valid end));

liveness "progress while an SM gets no tokens"
  forall b : sm_t do
    budgets[b].stuck ->
      (misses_need_sm(b) |
       forall s : sm_t do
         forall i : index_t do
           i < issued[s] -> (answered[s][i] | needs_sm(b, s, i) | behind_sm(b, s, i))
         end
       end)
  end;
