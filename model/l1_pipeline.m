const
  SECTORS : 2;
  LINES : 1;
  MISS_ENTRIES : 2;
  MERGED : 2;
  STORE_ENTRIES : 1;
  PORT_DEPTH : 2;
  REQUESTS : 3;
  OTHER_WRITES : 1;
  ATOMICS : true;
  ACQUIRES : true;
  SYSTEM_LOADS : true;
  READ_ERRORS : true;

  -- design rules, switched off only to show what each one prevents
  RULE_FORWARD_P2 : true;
  RULE_FORWARD_P3 : true;
  RULE_MARK_WINS : true;
  RULE_MARK_P2_ALLOC : true;
  RULE_NEWER_MARKS_OLDER : true;
  RULE_LOCK_P2_ALLOC : true;
  RULE_STORE_HOLD : true;
  RULE_STORE_TRACKED_ONLY : true;
  RULE_ACQUIRE_WAITS : true;
  RULE_FREE_AFTER_ANSWER : true;
  RULE_MARKED_FILL_NO_WRITE : true;

type
  line_t : 0..LINES-1;
  sector_t : scalarset(SECTORS);
  entry_t : 0..MISS_ENTRIES-1;
  entry_count_t : 0..MISS_ENTRIES;
  slot_t : 0..MERGED-1;
  slot_count_t : 0..MERGED;
  request_t : 0..REQUESTS-1;
  request_count_t : 0..REQUESTS;
  own_t : 0..REQUESTS;
  version_t : 0..OTHER_WRITES+REQUESTS;
  writes_t : 0..OTHER_WRITES;
  queue_t : 0..PORT_DEPTH-1;
  queue_count_t : 0..PORT_DEPTH;

  kind_e : enum { KindLoad, KindStore, KindAtomic, KindAcquire };
  scope_e : enum { ScopeCta, ScopeGpu, ScopeSystem };
  sector_e : enum { SectorInvalid, SectorUntracked, SectorTracked };
  source_e : enum { SourceNone, SourceSm, SourceInv };
  fill_e : enum { FillQueued, FillSlice, FillArrived, FillDone };
  job_e : enum { JobNone, JobToSend, JobBuffered, JobApplied };
  store_e : enum { StoreQueued, StoreWaitJob, StoreAckReady };

  -- own is the request index plus one of the newest own store whose bytes
  -- are merged in or already part of base, 0 for none
  data_t : record
    line : line_t;
    base : version_t;
    own : own_t;
  end;

  op_t : record
    source : source_e;
    request : request_t;
    kind : kind_e;
    scope : scope_e;
    line : line_t;
    sector : sector_t;
    tag : line_t;
    hit : boolean;
    update : boolean;
    allocate : boolean;
    merge : boolean;
    entry : entry_t;
    install : boolean;
    retag : boolean;
    data : data_t;
  end;

  entry_rec_t : record
    valid : boolean;
    line : line_t;
    sector : sector_t;
    install : boolean;
    marked : boolean;
    loads : array [slot_t] of request_t;
    count : slot_count_t;
    answered : slot_count_t;
    fill : fill_e;
    data : data_t;
    tracked : boolean;
    failed : boolean;
    wait_job : boolean;
  end;

  queue_rec_t : record
    kind : kind_e;
    scope : scope_e;
    line : line_t;
    sector : sector_t;
    entry : entry_t;
    request : request_t;
  end;

  store_rec_t : record
    valid : boolean;
    request : request_t;
    phase : store_e;
  end;

  request_rec_t : record
    kind : kind_e;
    scope : scope_e;
    line : line_t;
    sector : sector_t;
    answered : boolean;
    floor : version_t;
    ack_floor : version_t;
    gpu_floor : version_t;
    own_need : own_t;
    performed : boolean;
    version : version_t;
  end;

var
  -- intake
  intake : op_t;
  fence_block : boolean;
  outstanding : request_count_t;
  issued : request_count_t;

  -- pipeline registers of P1 to P3 and the tag RAM of the one way
  p1 : op_t;
  p2 : op_t;
  p3 : op_t;
  ram_tag : line_t;

  -- frame and sector state in flops, data banks
  frame_valid : boolean;
  frame_line : line_t;
  sectors : array [sector_t] of sector_e;
  bank : array [sector_t] of data_t;

  entries : array [entry_t] of entry_rec_t;

  -- slice port: request queue, store table, invalidation buffer
  queue : array [queue_t] of queue_rec_t;
  queue_count : queue_count_t;
  store : store_rec_t;
  inv_valid : boolean;
  inv_taken : boolean;
  credit_out : boolean;

  -- slice as seen by this L1, for line 0 only; line 1 is never written
  version : array [sector_t] of version_t;
  acknowledged : array [sector_t] of version_t;
  sharer : boolean;
  job : job_e;
  credits : 0..1;
  other_writes : writes_t;

  -- reference state
  requests : array [request_t] of request_rec_t;
  acquire_floor : array [sector_t] of version_t;
  gpu_seen : array [sector_t] of version_t;
  last_own : array [sector_t] of own_t;

procedure clear_op(var o : op_t);
begin
  undefine o;
  o.source := SourceNone;
end;

procedure clear_entry(var e : entry_rec_t);
begin
  undefine e;
  e.valid := false;
end;

function is_load(o : op_t) : boolean;
begin
  return o.source = SourceSm & o.kind = KindLoad;
end;

function is_write(o : op_t) : boolean;
begin
  return o.source = SourceSm & (o.kind = KindStore | o.kind = KindAtomic);
end;

function uses_port(o : op_t) : boolean;
begin
  return o.source = SourceSm & o.kind != KindAcquire;
end;

function pushes(o : op_t) : boolean;
begin
  return is_write(o) | (is_load(o) & o.allocate);
end;

function reads_bank(o : op_t) : boolean;
begin
  return (is_load(o) & o.hit) | (o.source = SourceSm & o.kind = KindStore & o.update);
end;

function live_entries() : entry_count_t;
var
  count : entry_count_t;
begin
  count := 0;
  for e : entry_t do
    if entries[e].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

function max_version(a : version_t; b : version_t) : version_t;
begin
  if a > b then
    return a;
  end;
  return b;
end;

-- a store performed by the slice turns a copy that holds its bytes on top of
-- the version just before it into that store's version
procedure settle(var d : data_t; r : request_t; before : version_t);
begin
  if !isundefined(d.line) then
    if d.line = 0 & d.own >= r + 1 & d.base = before then
      d.base := before + 1;
      if d.own = r + 1 then
        d.own := 0;
      end;
    end;
  end;
end;

procedure answer(r : request_t; d : data_t; failed : boolean);
var
  need : own_t;
begin
  assert !requests[r].answered "load answered twice";
  if !failed then
    assert d.line = requests[r].line "load returned the data of another line";
    if requests[r].line = 0 then
      assert d.base >= requests[r].floor "load older than its SM's last acquire permits";
      assert requests[r].scope != ScopeSystem | d.base >= requests[r].ack_floor
             "system-scope load older than a store acknowledged before it";
      if requests[r].scope = ScopeGpu then
        assert d.base >= requests[r].gpu_floor "GPU-scope load older than an earlier one";
        gpu_seen[requests[r].sector] := max_version(gpu_seen[requests[r].sector], d.base);
      end;
      need := requests[r].own_need;
      if need > 0 then
        assert d.own >= need | (requests[need - 1].performed & d.base >= requests[need - 1].version)
               "load misses an earlier own store or atomic";
      end;
    end;
  end;
  requests[r].answered := true;
  undefine requests[r].kind;
  undefine requests[r].scope;
  undefine requests[r].line;
  undefine requests[r].sector;
  undefine requests[r].floor;
  undefine requests[r].ack_floor;
  undefine requests[r].gpu_floor;
  undefine requests[r].own_need;
  outstanding := outstanding - 1;
end;

procedure push(o : op_t);
begin
  assert queue_count < PORT_DEPTH "request queue overflow";
  queue[queue_count].kind := o.kind;
  queue[queue_count].scope := o.scope;
  queue[queue_count].line := o.line;
  queue[queue_count].sector := o.sector;
  if o.kind = KindLoad then
    queue[queue_count].entry := o.entry;
  else
    queue[queue_count].request := o.request;
  end;
  queue_count := queue_count + 1;
end;

procedure pop();
begin
  for q : queue_t do
    if q + 1 < queue_count then
      queue[q] := queue[q + 1];
    end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

-- the acknowledge reaches the slice: the job completes and its held
-- responses go
procedure complete_job();
begin
  job := JobNone;
  for s : sector_t do
    acknowledged[s] := version[s];
  end;
  for e : entry_t do
    if entries[e].valid & entries[e].fill = FillSlice then
      entries[e].wait_job := false;
    end;
  end;
  if store.valid & store.phase = StoreWaitJob then
    store.phase := StoreAckReady;
  end;
end;

-- p0 takes the sm operation when no invalidation waits, no hold applies and
-- its reservations are free
function may_enter() : boolean;
begin
  if intake.source != SourceSm | (inv_valid & !inv_taken) then
    return false;
  end;
  if intake.kind = KindAcquire & RULE_ACQUIRE_WAITS & outstanding > 0 then
    return false;
  end;
  if RULE_STORE_HOLD & p1.source = SourceSm & p1.kind = KindStore &
     (intake.kind = KindLoad | intake.kind = KindStore) then
    return false;
  end;
  if intake.kind = KindLoad &
     live_entries() + (is_load(p1) ? 1 : 0) + ((is_load(p2) & p2.allocate) ? 1 : 0)
     >= MISS_ENTRIES then
    return false;
  end;
  if is_write(intake) &
     (store.valid ? 1 : 0) + (is_write(p1) ? 1 : 0) + (is_write(p2) ? 1 : 0)
     >= STORE_ENTRIES then
    return false;
  end;
  if uses_port(intake) &
     queue_count + (uses_port(p1) ? 1 : 0) + (pushes(p2) ? 1 : 0) >= PORT_DEPTH then
    return false;
  end;
  return true;
end;

function ready() : boolean;
begin
  return !fence_block & (intake.source = SourceNone | may_enter());
end;

procedure finish(r : request_t);
begin
  assert !requests[r].answered "request answered twice";
  requests[r].answered := true;
  undefine requests[r].kind;
  undefine requests[r].scope;
  undefine requests[r].line;
  undefine requests[r].sector;
  outstanding := outstanding - 1;
end;

procedure clock(incoming : op_t; fill_go : boolean);
var
  old1 : op_t;
  old2 : op_t;
  old3 : op_t;
  next1 : op_t;
  next2 : op_t;
  next3 : op_t;
  old_entries : array [entry_t] of entry_rec_t;
  old_acknowledged : array [sector_t] of version_t;
  old_gpu_seen : array [sector_t] of version_t;
  tag : line_t;
  present : boolean;
  hit : boolean;
  found : boolean;
  target : entry_t;
  locked : boolean;
  mark_line_valid : boolean;
  mark_line : line_t;
  mark_all : boolean;
  drop : array [sector_t] of boolean;
  inv_applied : boolean;
  bank_busy : array [sector_t] of boolean;
  grant : boolean;
  granted : entry_t;
  same_cycle_mark : boolean;
  answering : boolean;
  free : boolean;
  answered_entry : entry_t;
  enter : boolean;
  r : request_t;
begin
  assert incoming.source = SourceNone | ready() "request taken while not ready";
  old1 := p1;
  old2 := p2;
  old3 := p3;
  old_entries := entries;
  old_acknowledged := acknowledged;
  old_gpu_seen := gpu_seen;

  -- p1: tag compare with the writes of p2 and p3 forwarded, then decide
  clear_op(next2);
  mark_line_valid := false;
  undefine mark_line;
  mark_all := false;
  inv_applied := false;
  for s : sector_t do
    drop[s] := false;
  end;
  if old1.source != SourceNone then
    next2 := old1;
    next2.hit := false;
    next2.update := false;
    next2.allocate := false;
    next2.merge := false;
    next2.install := false;
    next2.retag := false;
    if RULE_FORWARD_P2 & old2.source != SourceNone & old2.retag then
      tag := old2.line;
      cover true "tag forwarded from P2";
    elsif RULE_FORWARD_P3 & old3.source != SourceNone & old3.retag then
      tag := old3.line;
      cover true "tag forwarded from P3";
    else
      tag := old1.tag;
    end;
    present := frame_valid & tag = old1.line;
    assert !frame_valid | present = (frame_line = old1.line) "tag compare disagrees with the frame";

    if old1.source = SourceInv then
      assert job = JobBuffered "invalidation applied twice";
      inv_applied := true;
      mark_line_valid := true;
      mark_line := old1.line;
      if present then
        for s : sector_t do
          drop[s] := true;
        end;
      end;
    else
      switch old1.kind
      case KindAcquire:
        mark_all := true;
        for s : sector_t do
          if frame_valid & sectors[s] = SectorUntracked then
            drop[s] := true;
            cover true "acquire drops an untracked copy";
          end;
        end;

      case KindLoad:
        hit := false;
        if present then
          switch old1.scope
          case ScopeCta:
            hit := sectors[old1.sector] != SectorInvalid;
          case ScopeGpu:
            hit := sectors[old1.sector] = SectorTracked;
          else
            hit := false;
          end;
        end;
        if hit then
          next2.hit := true;
          next2.allocate := false;
          next2.merge := false;
          if old1.scope = ScopeCta & sectors[old1.sector] = SectorUntracked then
            cover true "CTA-scope load hits an untracked copy";
          end;
        else
          next2.hit := false;
          found := false;
          if old1.scope != ScopeSystem then
            for e : entry_t do
              if entries[e].valid & entries[e].line = old1.line &
                 entries[e].sector = old1.sector & entries[e].install &
                 !entries[e].marked & entries[e].count < MERGED &
                 (entries[e].fill = FillQueued | entries[e].fill = FillSlice) then
                found := true;
                target := e;
              end;
            end;
            -- the lookup counts the allocation that p2 makes in this cycle
            if is_load(old2) & old2.allocate & old2.install & old2.line = old1.line &
               old2.sector = old1.sector then
              found := true;
              target := old2.entry;
              cover true "load merged into the entry allocated in the same cycle";
            end;
          end;
          if found then
            next2.merge := true;
            next2.allocate := false;
            next2.entry := target;
            cover true "load merged into an outstanding read";
          else
            next2.merge := false;
            next2.allocate := true;
            found := false;
            for e : entry_t do
              if !found & !entries[e].valid &
                 !(is_load(old2) & old2.allocate & old2.entry = e) then
                found := true;
                target := e;
              end;
            end;
            assert found "no miss entry left for a reserved load";
            next2.entry := target;
            if old1.scope = ScopeSystem then
              next2.install := false;
            elsif present then
              next2.install := true;
            else
              locked := exists e : entry_t do
                          entries[e].valid & entries[e].install & !entries[e].marked
                        end;
              if RULE_LOCK_P2_ALLOC & is_load(old2) & old2.allocate & old2.install then
                locked := true;
              end;
              if locked then
                next2.install := false;
                cover true "miss with its only way locked";
              else
                next2.install := true;
                next2.retag := true;
              end;
            end;
          end;
        end;

      case KindStore:
        mark_line_valid := true;
        mark_line := old1.line;
        next2.update := false;
        if present & sectors[old1.sector] = SectorTracked then
          next2.update := true;
          cover true "store updates a tracked copy";
        elsif present & sectors[old1.sector] = SectorUntracked then
          if RULE_STORE_TRACKED_ONLY then
            drop[old1.sector] := true;
          else
            next2.update := true;
          end;
        end;

      case KindAtomic:
        mark_line_valid := true;
        mark_line := old1.line;
        if present & sectors[old1.sector] != SectorInvalid then
          drop[old1.sector] := true;
        end;
      end;
    end;
  end;

  -- p2: bank read
  clear_op(next3);
  if old2.source != SourceNone then
    next3 := old2;
    if reads_bank(old2) then
      next3.data := bank[old2.sector];
    end;
  end;

  -- fill: a bank write in a cycle in which p2 and p3 leave the bank free
  for s : sector_t do
    bank_busy[s] := (reads_bank(old2) & old2.sector = s) |
                    (old3.source = SourceSm & old3.kind = KindStore & old3.update & old3.sector = s);
  end;
  grant := false;
  for e : entry_t do
    if !grant & old_entries[e].valid & old_entries[e].fill = FillArrived &
       old_entries[e].install & !old_entries[e].failed &
       (!old_entries[e].marked | !RULE_MARKED_FILL_NO_WRITE) then
      if bank_busy[old_entries[e].sector] then
        cover true "fill waits for its bank";
      elsif fill_go then
        grant := true;
        granted := e;
      end;
    end;
  end;
  same_cycle_mark := false;
  if grant then
    same_cycle_mark := mark_all |
                       (mark_line_valid & mark_line = old_entries[granted].line) |
                       (RULE_NEWER_MARKS_OLDER & is_load(old2) & old2.allocate &
                        old2.line = old_entries[granted].line &
                        old2.sector = old_entries[granted].sector);
  end;

  -- answers of merged loads, one per cycle, from the fill buffer whether or
  -- not the fill has been installed
  answering := false;
  for e : entry_t do
    if !answering & old_entries[e].valid & old_entries[e].answered < old_entries[e].count &
       (old_entries[e].fill = FillArrived | old_entries[e].fill = FillDone) then
      answering := true;
      answered_entry := e;
    end;
  end;

  -- p0: invalidations first, then the sm operation
  clear_op(next1);
  enter := may_enter();
  if inv_valid & !inv_taken then
    next1.source := SourceInv;
    next1.line := 0;
    next1.tag := ram_tag;
    inv_taken := true;
  elsif enter then
    next1 := intake;
    next1.tag := ram_tag;
  end;

  -- the clock edge: credit seen by the slice
  if credit_out then
    credits := credits + 1;
    credit_out := false;
  end;

  -- p3: hit responses, store merge, acknowledge, fence done
  if old3.source = SourceInv then
    assert job = JobApplied "acknowledge of an invalidation that was not applied";
    complete_job();
    inv_valid := false;
    inv_taken := false;
    credit_out := true;
  elsif old3.source = SourceSm then
    switch old3.kind
    case KindLoad:
      if old3.hit then
        answer(old3.request, old3.data, false);
      end;
    case KindStore:
      if old3.update then
        bank[old3.sector] := old3.data;
        r := old3.request;
        if !requests[r].performed then
          bank[old3.sector].own := r + 1;
        elsif old3.data.base + 1 = requests[r].version then
          bank[old3.sector].base := requests[r].version;
          bank[old3.sector].own := 0;
        elsif old3.data.base = requests[r].version then
          bank[old3.sector].own := 0;
        else
          bank[old3.sector].own := r + 1;
        end;
      end;
    case KindAcquire:
      fence_block := false;
    end;
  end;

  -- p1 effects: marks, drops, frame allocation
  for e : entry_t do
    if entries[e].valid & (mark_all | (mark_line_valid & entries[e].line = mark_line)) then
      if !entries[e].marked & entries[e].fill != FillDone then
        cover true "outstanding read marked";
      end;
      if mark_all & !entries[e].marked & entries[e].install & entries[e].fill = FillArrived then
        cover true "acquire marks a fill that waits to install";
      end;
      entries[e].marked := true;
    end;
  end;
  for s : sector_t do
    if drop[s] then
      sectors[s] := SectorInvalid;
    end;
  end;
  if next2.source = SourceSm & next2.kind = KindLoad & next2.allocate & next2.retag then
    frame_valid := true;
    frame_line := next2.line;
    for s : sector_t do
      sectors[s] := SectorInvalid;
    end;
  end;
  if inv_applied then
    job := JobApplied;
  end;

  -- fill install or skip; a mark in the same cycle wins
  for e : entry_t do
    if old_entries[e].valid & old_entries[e].fill = FillArrived then
      if !old_entries[e].install | old_entries[e].marked | old_entries[e].failed then
        if old_entries[e].install & old_entries[e].marked & !old_entries[e].failed &
           old_entries[e].tracked then
          cover true "marked tracked fill not installed";
        end;
        if !(grant & granted = e) then
          entries[e].fill := FillDone;
        end;
      end;
    end;
  end;
  if grant then
    bank[old_entries[granted].sector] := old_entries[granted].data;
    entries[granted].fill := FillDone;
    if same_cycle_mark & RULE_MARK_WINS then
      cover true "install suppressed by a mark in the same cycle";
    elsif !old_entries[granted].marked then
      assert frame_valid & frame_line = old_entries[granted].line
             "fill installed into a frame of another line";
      if old_entries[granted].tracked then
        sectors[old_entries[granted].sector] := SectorTracked;
      else
        sectors[old_entries[granted].sector] := SectorUntracked;
      end;
    end;
  end;

  -- answer; the entry frees a cycle after its install or skip and its last answer
  if answering then
    r := old_entries[answered_entry].loads[old_entries[answered_entry].answered];
    answer(r, old_entries[answered_entry].data, old_entries[answered_entry].failed);
    entries[answered_entry].answered := entries[answered_entry].answered + 1;
  end;
  for e : entry_t do
    if old_entries[e].valid then
      if RULE_FREE_AFTER_ANSWER then
        free := old_entries[e].fill = FillDone & old_entries[e].answered = old_entries[e].count;
      else
        free := entries[e].fill = FillDone & entries[e].answered = old_entries[e].count;
      end;
      if free then
        assert !(is_load(old2) & old2.merge & old2.entry = e)
               "load merged into an entry freed in the same cycle";
        clear_entry(entries[e]);
      end;
    end;
  end;

  -- p2 effects: allocate or merge, push the slice request, write the tag
  if is_load(old2) & old2.allocate then
    assert !entries[old2.entry].valid "allocation of a live entry";
    if RULE_NEWER_MARKS_OLDER then
      for e : entry_t do
        if entries[e].valid & entries[e].line = old2.line & entries[e].sector = old2.sector then
          entries[e].marked := true;
          cover true "newer read marks an older one";
        end;
      end;
    end;
    entries[old2.entry].valid := true;
    entries[old2.entry].line := old2.line;
    entries[old2.entry].sector := old2.sector;
    entries[old2.entry].install := old2.install;
    entries[old2.entry].marked := RULE_MARK_P2_ALLOC &
                                  (mark_all | (mark_line_valid & mark_line = old2.line));
    if entries[old2.entry].marked then
      cover true "entry marked in the cycle of its allocation";
    end;
    entries[old2.entry].loads[0] := old2.request;
    entries[old2.entry].count := 1;
    entries[old2.entry].answered := 0;
    entries[old2.entry].fill := FillQueued;
    entries[old2.entry].wait_job := false;
    push(old2);
  end;
  if is_load(old2) & old2.merge then
    assert entries[old2.entry].valid & entries[old2.entry].count < MERGED
           "merge into a freed or full entry";
    entries[old2.entry].loads[entries[old2.entry].count] := old2.request;
    entries[old2.entry].count := entries[old2.entry].count + 1;
  end;
  if is_write(old2) then
    assert !store.valid "store table overflow";
    store.valid := true;
    store.request := old2.request;
    store.phase := StoreQueued;
    push(old2);
  end;
  if is_load(old2) & old2.allocate & old2.retag then
    ram_tag := old2.line;
  end;

  -- intake: a request is taken when the intake register empties, unless a fence blocks
  if enter then
    clear_op(intake);
  end;
  if incoming.source = SourceSm then
    r := issued;
    issued := issued + 1;
    intake := incoming;
    intake.request := r;
    if incoming.kind != KindAcquire then
      requests[r].kind := incoming.kind;
      requests[r].scope := incoming.scope;
      requests[r].line := incoming.line;
      requests[r].sector := incoming.sector;
      requests[r].answered := false;
      requests[r].performed := false;
      outstanding := outstanding + 1;
    end;
    switch incoming.kind
    case KindLoad:
      if incoming.line = 0 then
        requests[r].floor := acquire_floor[incoming.sector];
        requests[r].ack_floor := old_acknowledged[incoming.sector];
        requests[r].gpu_floor := old_gpu_seen[incoming.sector];
        requests[r].own_need := last_own[incoming.sector];
      end;
    case KindStore, KindAtomic:
      last_own[incoming.sector] := r + 1;
    case KindAcquire:
      fence_block := true;
      for s : sector_t do
        acquire_floor[s] := old_acknowledged[s];
      end;
    end;
  end;

  p1 := next1;
  p2 := next2;
  p3 := next3;
end;

startstate
begin
  clear_op(intake);
  fence_block := false;
  outstanding := 0;
  issued := 0;
  clear_op(p1);
  clear_op(p2);
  clear_op(p3);
  -- the tag RAM is not reset; it starts with line 0's tag and an invalid frame
  ram_tag := 0;
  frame_valid := false;
  undefine frame_line;
  for s : sector_t do
    sectors[s] := SectorInvalid;
    undefine bank[s];
  end;
  for e : entry_t do
    clear_entry(entries[e]);
  end;
  undefine queue;
  queue_count := 0;
  undefine store;
  store.valid := false;
  inv_valid := false;
  inv_taken := false;
  credit_out := false;
  for s : sector_t do
    version[s] := 0;
    acknowledged[s] := 0;
    acquire_floor[s] := 0;
    gpu_seen[s] := 0;
    last_own[s] := 0;
  end;
  sharer := false;
  job := JobNone;
  credits := 1;
  other_writes := 0;
  undefine requests;
end;

-- the clock edge, with or without a new sm request
ruleset fill_go : boolean do
  rule "clock"
    true
  ==>
  var
    incoming : op_t;
  begin
    clear_op(incoming);
    clock(incoming, fill_go);
  end;

  ruleset kind : kind_e; scope : scope_e; line : line_t; sector : sector_t do
    rule "clock with a request"
      issued < REQUESTS & ready() &
      (kind = KindLoad & (line = 0 & (scope != ScopeSystem | SYSTEM_LOADS) |
                          line != 0 & scope != ScopeSystem) |
       kind = KindStore & line = 0 & scope = ScopeGpu |
       kind = KindAtomic & ATOMICS & line = 0 & scope = ScopeGpu |
       kind = KindAcquire & ACQUIRES & line = 0 & scope = ScopeGpu)
    ==>
    var
      incoming : op_t;
    begin
      clear_op(incoming);
      incoming.source := SourceSm;
      incoming.kind := kind;
      incoming.scope := scope;
      incoming.line := line;
      if kind != KindAcquire then
        incoming.sector := sector;
      end;
      clock(incoming, fill_go);
    end;
  end;
end;

-- the slice takes the head of the request queue and performs it
ruleset tracked : boolean; failed : boolean do
  rule "slice performs a request"
    queue_count > 0 &
    (queue[0].kind = KindLoad | (!tracked & !failed)) &
    (!failed | READ_ERRORS)
  ==>
  var
    head : queue_rec_t;
    x : sector_t;
    e : entry_t;
  begin
    head := queue[0];
    x := head.sector;
    switch head.kind
    case KindLoad:
      e := head.entry;
      assert entries[e].valid & entries[e].fill = FillQueued "read of an entry that is not waiting";
      entries[e].fill := FillSlice;
      entries[e].wait_job := false;
      entries[e].failed := failed;
      if failed then
        entries[e].tracked := false;
        entries[e].data.line := head.line;
      elsif head.line != 0 then
        entries[e].data.line := head.line;
        entries[e].data.base := 0;
        entries[e].data.own := 0;
        entries[e].tracked := tracked;
      else
        entries[e].data.line := 0;
        entries[e].data.base := version[x];
        entries[e].data.own := 0;
        if head.scope = ScopeSystem then
          entries[e].tracked := false;
        elsif job != JobNone then
          -- delivered untracked, and only after the job completes
          entries[e].tracked := false;
          entries[e].wait_job := true;
        elsif sharer then
          entries[e].tracked := true;
        else
          entries[e].tracked := tracked;
          sharer := tracked;
        end;
      end;

    case KindStore, KindAtomic:
      assert store.valid & store.request = head.request & store.phase = StoreQueued
             "store that is not waiting";
      version[x] := version[x] + 1;
      requests[head.request].performed := true;
      requests[head.request].version := version[x];
      if head.kind = KindStore then
        settle(bank[x], head.request, version[x] - 1);
        if reads_bank(p3) & p3.sector = x then
          settle(p3.data, head.request, version[x] - 1);
          -- the store's own merge data at p3 becomes its version
          if p3.kind = KindStore & p3.request = head.request & p3.data.base + 1 = version[x] then
            p3.data.base := version[x];
          end;
        end;
      end;
      if job != JobNone then
        store.phase := StoreWaitJob;
      else
        store.phase := StoreAckReady;
        acknowledged[x] := version[x];
      end;
    end;
    pop();
  end;
end;

ruleset e : entry_t do
  rule "read response reaches the L1"
    entries[e].valid & entries[e].fill = FillSlice & !entries[e].wait_job
  ==>
  begin
    entries[e].fill := FillArrived;
  end;
end;

rule "store acknowledge reaches the L1"
  store.valid & store.phase = StoreAckReady
==>
begin
  finish(store.request);
  undefine store;
  store.valid := false;
end;

ruleset x : sector_t do
  rule "another SM writes"
    other_writes < OTHER_WRITES
  ==>
  begin
    version[x] := version[x] + 1;
    other_writes := other_writes + 1;
    if job != JobNone then
      -- joins the live job and is acknowledged when it completes
    elsif sharer then
      sharer := false;
      job := JobToSend;
    else
      acknowledged[x] := version[x];
    end;
  end;
end;

rule "slice sends an invalidation"
  job = JobToSend & credits > 0
==>
begin
  assert !inv_valid "invalidation buffer overflow";
  inv_valid := true;
  inv_taken := false;
  credits := credits - 1;
  job := JobBuffered;
end;

-- properties
function merge_pending(s : sector_t) : boolean;
begin
  return (p2.source = SourceSm & p2.kind = KindStore & p2.update & p2.sector = s) |
         (p3.source = SourceSm & p3.kind = KindStore & p3.update & p3.sector = s);
end;

invariant "tracked copy is current or its invalidation is still to be applied"
  frame_valid & frame_line = 0 ->
    forall s : sector_t do
      sectors[s] = SectorTracked ->
        (bank[s].line = 0 &
         (bank[s].base = version[s] | job = JobToSend | job = JobBuffered | merge_pending(s)))
    end;

invariant "tracked copy is not older than an acknowledged write"
  frame_valid & frame_line = 0 ->
    forall s : sector_t do
      sectors[s] = SectorTracked -> (bank[s].base >= acknowledged[s] | merge_pending(s))
    end;

invariant "valid sector holds data of its frame's line"
  frame_valid ->
    forall s : sector_t do
      sectors[s] != SectorInvalid -> bank[s].line = frame_line
    end;

invariant "one credit, held by the slice, the buffer or the return"
  credits + (inv_valid ? 1 : 0) + (credit_out ? 1 : 0) = 1;

invariant "invalidation buffered exactly while its job waits for it"
  inv_valid = (job = JobBuffered | job = JobApplied);

liveness "every request answered and every invalidation acknowledged"
  issued = REQUESTS & outstanding = 0 & intake.source = SourceNone & !fence_block &
  job = JobNone & !inv_valid &
  forall e : entry_t do !entries[e].valid end;
