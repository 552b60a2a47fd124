module tb_l1_miss;
  import bxw_pkg::*;
  import bxw_l1_pkg::*;

  localparam l1_cfg_t Cfg = L1CfgDefault;
  localparam int unsigned Entries = Cfg.MissEntries;
  localparam int unsigned Loads = Cfg.MergedLoads;
  localparam int unsigned Ports = Cfg.SlicePorts;
  localparam int unsigned Ways = Cfg.Ways;
  localparam int unsigned WaitLimit = Cfg.FillWaitLimit;
  localparam int unsigned SetWidth = l1_set_width(Cfg);
  localparam int unsigned Tags = 256;
  localparam int unsigned LinePool = 6;
  localparam int unsigned Phases = 4;
  localparam int unsigned PhaseCycles = 12000;
  localparam int unsigned DrainLimit = 4000;
  // an entry that has its fill and is not complete after this long is stuck
  localparam int unsigned StuckLimit = 2500;
  localparam int unsigned DirectedChecks = 19;
  localparam int unsigned PortDepth = 3;

  logic clk;
  logic rst_n;

  miss_lookup_t lookup;
  logic merge_found;
  logic [MaxMissIdWidth-1:0] merge_index_out;
  logic [Ways-1:0] locked_ways;
  logic mark_line_valid;
  logic [LineAddrWidth-1:0] mark_line;
  logic mark_all;
  logic alloc_valid;
  miss_alloc_t alloc;
  logic [MaxMissIdWidth-1:0] alloc_index;
  logic merge_valid;
  logic [MaxMissIdWidth-1:0] merge_index;
  logic [ReqTagWidth-1:0] merge_tag;
  logic fill_valid[Ports];
  rsp_t fill[Ports];
  logic fill_ready[Ports];
  logic [EpochWidth-1:0] epoch[Ports];
  logic rsp_taken[Ports];
  logic [ReqTagWidth-1:0] rsp_taken_tag[Ports];
  bank_write_t fill_write;
  logic fill_grant;
  install_t install;
  logic fill_starved;
  logic answer_valid;
  answer_t answer;
  logic answer_ready;
  logic free;

  bxw_l1_miss #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .lookup_i         (lookup),
      .merge_found_o    (merge_found),
      .merge_index_o    (merge_index_out),
      .locked_ways_o    (locked_ways),
      .mark_line_valid_i(mark_line_valid),
      .mark_line_i      (mark_line),
      .mark_all_i       (mark_all),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc),
      .alloc_index_o    (alloc_index),
      .merge_valid_i    (merge_valid),
      .merge_index_i    (merge_index),
      .merge_tag_i      (merge_tag),
      .fill_valid_i     (fill_valid),
      .fill_i           (fill),
      .fill_ready_o     (fill_ready),
      .epoch_i          (epoch),
      .read_seen_i      (rsp_taken),
      .read_seen_tag_i  (rsp_taken_tag),
      .fill_write_o     (fill_write),
      .fill_grant_i     (fill_grant),
      .install_o        (install),
      .fill_starved_o   (fill_starved),
      .answer_valid_o   (answer_valid),
      .answer_o         (answer),
      .answer_ready_i   (answer_ready),
      .free_o           (free)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference entries, indexed by the entry the unit gave at allocation
  typedef enum int {
    EntryFree,
    EntryLive
  } entry_phase_e;

  entry_phase_e                      phase                  [ Entries];
  logic         [ LineAddrWidth-1:0] line_of                [ Entries];
  logic         [SectorIdxWidth-1:0] sector_of              [ Entries];
  logic         [ MaxL1SetWidth-1:0] set_of                 [ Entries];
  logic         [ MaxL1WayWidth-1:0] way_of                 [ Entries];
  logic         [  SliceIdWidth-1:0] slice_of_entry         [ Entries];
  bit                                install_of             [ Entries];
  bit                                marked                 [ Entries];
  int                                load_count             [ Entries];
  int                                answered               [ Entries];
  bit                                sent                   [ Entries];
  int                                due                    [ Entries];
  bit                                arrived                [ Entries];
  int                                arrive_cycle           [ Entries];
  rsp_t                              response               [ Entries];
  bit                                installed              [ Entries];
  bit                                skipped_late           [ Entries];

  // sm tags of outstanding loads
  bit                                tag_busy               [    Tags];
  int                                tag_entry              [    Tags];

  // pipeline as the unit sees it
  bit                                p1_load;
  logic         [ LineAddrWidth-1:0] p1_line;
  logic         [SectorIdxWidth-1:0] p1_sector;
  logic         [   ReqTagWidth-1:0] p1_tag;
  bit                                p2_load;
  bit                                p2_found;
  int                                p2_index;
  logic         [ LineAddrWidth-1:0] p2_line;
  logic         [SectorIdxWidth-1:0] p2_sector;
  logic         [   ReqTagWidth-1:0] p2_tag;

  logic         [ LineAddrWidth-1:0] pool                   [LinePool];
  int                                credits;
  int                                free_pulses;
  int                                wait_count;
  bit                                answer_held;
  answer_t                           answer_before;
  bit                                traffic_on;
  bit                                directed_on;
  bit                                forced_load;
  bit                                forced_mark;
  bit                                forced_grant;
  bit                                forced_ready;
  bit                                forced_fill_valid;
  logic         [ LineAddrWidth-1:0] forced_line;
  logic         [SectorIdxWidth-1:0] forced_sector;
  logic         [   ReqTagWidth-1:0] forced_tag;
  rsp_t                              forced_fill;
  int                                directed_checks;
  bit                                fill_taken             [   Ports];
  rsp_t                              port_queue             [   Ports] [$];
  int                                port_ready_at          [   Ports] [$];
  bit                                responded              [ Entries];
  int                                respond_cycle          [ Entries];
  int                                lookups_after_response;
  bit                                forced_seen;
  bit                                fill_next;
  int                                grant_percent;
  bit                                long_fills;
  int                                ready_percent;
  int                                stall_left;
  int                                cycle;
  int                                errors;

  // cases reached
  int                                allocs;
  int                                merges;
  int                                answers;
  int                                fills;
  int                                installs;
  int                                installs_tracked;
  int                                installs_hinted;
  int                                installs_stale;
  int                                installs_untracked;
  int                                error_fills;
  int                                starved_waits;
  int                                starved_cycles;
  int                                merges_arrival_cycle;
  int                                merges_after_response;
  int                                lookups_on_alloc;
  int                                lookups_full;
  int                                full_entries;
  int                                marks_on_pending;
  int                                older_marked;
  int                                answers_held;
  int                                fills_held;
  int                                frees;
  int                                resets_under_traffic;
  int                                cycles_all_used;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [MaxL1SetWidth-1:0] set_for(logic [LineAddrWidth-1:0] line);
    return l1_set_of(Cfg, line);
  endfunction

  function automatic logic [SectorBits-1:0] random_sector();
    logic [SectorBits-1:0] value;
    for (int w = 0; w < SectorBits / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // short fills to meet merges and marks, long ones to use up the entries
  function automatic int fill_latency();
    if (long_fills) return $urandom_range(100, 400);
    if ($urandom_range(9) == 0) return $urandom_range(40, 200);
    return $urandom_range(2, 12);
  endfunction

  function automatic bit complete(int e);
    bit may_install;
    may_install = install_of[e] && !marked[e] && response[e].status == StatusOk;
    return arrived[e] && answered[e] == load_count[e] && (installed[e] || !may_install);
  endfunction

  function automatic int complete_count();
    int count;
    count = 0;
    for (int e = 0; e < Entries; e++) if (phase[e] == EntryLive && complete(e)) count++;
    return count;
  endfunction

  function automatic int open_count();
    int count;
    count = 0;
    for (int e = 0; e < Entries; e++) if (phase[e] == EntryLive && !complete(e)) count++;
    return count;
  endfunction

  function automatic int free_tag();
    int start;
    start = $urandom_range(Tags - 1);
    for (int k = 0; k < Tags; k++) if (!tag_busy[(start+k)%Tags]) return (start + k) % Tags;
    return -1;
  endfunction

  task automatic reset_model();
    for (int e = 0; e < Entries; e++) begin
      phase[e]        = EntryFree;
      marked[e]       = 1'b0;
      load_count[e]   = 0;
      answered[e]     = 0;
      sent[e]         = 1'b0;
      responded[e]    = 1'b0;
      arrived[e]      = 1'b0;
      installed[e]    = 1'b0;
      skipped_late[e] = 1'b0;
    end
    for (int t = 0; t < Tags; t++) tag_busy[t] = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      port_queue[p].delete();
      port_ready_at[p].delete();
    end
    p1_load     = 1'b0;
    p2_load     = 1'b0;
    credits     = Entries;
    free_pulses = 0;
    wait_count  = 0;
    answer_held = 1'b0;
    stall_left  = 0;
  endtask

  task automatic idle_inputs();
    lookup          = '0;
    mark_line_valid = 1'b0;
    mark_line       = '0;
    mark_all        = 1'b0;
    alloc_valid     = 1'b0;
    alloc           = '0;
    merge_valid     = 1'b0;
    merge_index     = '0;
    merge_tag       = '0;
    fill_grant      = 1'b0;
    answer_ready    = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      fill_valid[p]    = 1'b0;
      fill_taken[p]    = 1'b0;
      fill[p]          = '0;
      rsp_taken[p]     = 1'b0;
      rsp_taken_tag[p] = '0;
    end
  endtask

  task automatic new_pool();
    for (int k = 0; k < LinePool; k++) begin
      pool[k] = LineAddrWidth'({$urandom(), $urandom()});
    end
    // two lines of one set, so that the set's locks mix lines
    pool[1] = (pool[0] & ~LineAddrWidth'(Cfg.Sets - 1)) ^ (LineAddrWidth'(Cfg.Sets) << 1) |
        (pool[0] & LineAddrWidth'(Cfg.Sets - 1));
  endtask

  // inputs of one cycle, driven after the rising edge
  task automatic drive();
    bit load_now;
    bit mark_now;

    alloc_valid     = 1'b0;
    alloc           = '0;
    merge_valid     = 1'b0;
    mark_line_valid = 1'b0;
    mark_all        = 1'b0;
    fill_grant      = 1'b0;

    // p2: merge where p1 found an entry, else allocate the reserved one
    if (p2_load) begin
      if (p2_found) begin
        merge_valid = 1'b1;
        merge_index = MaxMissIdWidth'(p2_index);
        merge_tag   = p2_tag;
      end else begin
        alloc_valid   = 1'b1;
        alloc.line    = p2_line;
        alloc.sector  = p2_sector;
        alloc.set     = set_for(p2_line);
        alloc.way     = MaxL1WayWidth'($urandom_range(Ways - 1));
        alloc.install = directed_on || $urandom_range(99) < 85;
        alloc.marked  = !directed_on && $urandom_range(99) < 4;
        alloc.slice   = slice_of(Cfg, p2_line);
        alloc.tag     = p2_tag;
      end
    end

    if (directed_on) begin
      drive_directed();
      return;
    end

    // p1: a load with a reservation and a free tag, or a mark
    load_now = 1'b0;
    mark_now = 1'b0;
    if (traffic_on && credits > 0 && $urandom_range(99) < 55) begin
      int tag;
      tag = free_tag();
      if (tag >= 0) begin
        load_now = 1'b1;
        p1_tag = ReqTagWidth'(tag);
        tag_busy[tag] = 1'b1;
        tag_entry[tag] = -1;
        credits--;
      end
    end
    p1_load = load_now;
    if (load_now) begin
      p1_line   = pool[$urandom_range(LinePool - 1)];
      p1_sector = SectorIdxWidth'($urandom_range(1));
      lookup.line   = p1_line;
      lookup.sector = p1_sector;
      lookup.set    = set_for(p1_line);
    end else begin
      lookup.line   = pool[$urandom_range(LinePool - 1)];
      lookup.sector = SectorIdxWidth'($urandom_range(Sectors - 1));
      lookup.set    = set_for(lookup.line);
      if (traffic_on && $urandom_range(99) < 6) begin
        mark_line_valid = 1'b1;
        mark_line       = pool[$urandom_range(LinePool-1)];
      end else if (traffic_on && $urandom_range(999) < 4) begin
        mark_all = 1'b1;
      end
    end

    // epochs advance now and then
    for (int p = 0; p < Ports; p++) begin
      if ($urandom_range(99) < 2) epoch[p] = epoch[p] + 1'b1;
    end

    // slice ports: a response taken from the slice now and then, offered to the
    // unit in order one to four cycles later, and held until the unit takes it
    for (int p = 0; p < Ports; p++) begin
      if (fill_taken[p]) fill_valid[p] = 1'b0;
      fill_taken[p] = 1'b0;
      rsp_taken[p]  = 1'b0;
      if (port_queue[p].size() < PortDepth && $urandom_range(99) < 60) begin
        int start;
        start = $urandom_range(Entries - 1);
        for (int k = 0; k < Entries; k++) begin
          int e;
          e = (start + k) % Entries;
          if (phase[e] == EntryLive && !sent[e] && int'(slice_of_entry[e]) == p && due[e] <= cycle) begin
            rsp_t value;
            value.kind    = RspReadData;
            value.status  = $urandom_range(99) < 8 ? StatusBusError : StatusOk;
            value.tag     = miss_tag(Cfg, e);
            value.data    = random_sector();
            value.tracked = 1'b0;
            value.hint    = 1'b0;
            value.epoch   = '0;
            if (value.status == StatusOk) begin
              if ($urandom_range(99) < 40) begin
                value.tracked = 1'b1;
              end else if ($urandom_range(99) < 60) begin
                value.hint  = 1'b1;
                value.epoch = epoch[p] - EpochWidth'($urandom_range(3));
              end
            end
            port_queue[p].push_back(value);
            port_ready_at[p].push_back(cycle + 1 + $urandom_range(3));
            rsp_taken[p]     = 1'b1;
            rsp_taken_tag[p] = value.tag;
            sent[e]          = 1'b1;
            break;
          end
        end
      end
      if (!fill_valid[p] && port_queue[p].size() != 0 && port_ready_at[p][0] <= cycle) begin
        fill_valid[p] = 1'b1;
        fill[p]       = port_queue[p].pop_front();
        void'(port_ready_at[p].pop_front());
      end
    end

    // answer back-pressure, with long stalls now and then
    if (stall_left > 0) begin
      stall_left--;
      answer_ready = 1'b0;
    end else if ($urandom_range(999) < 5) begin
      stall_left   = $urandom_range(10, 60);
      answer_ready = 1'b0;
    end else begin
      answer_ready = $urandom_range(99) < ready_percent;
    end

    // the data unit grants a fill in a free bank cycle, seen after the outputs settle
    #1;
    fill_grant = fill_write.valid && $urandom_range(99) < grant_percent;
  endtask

  // inputs of a directed check, each load, mark and fill for one cycle
  task automatic drive_directed();
    p1_load         = forced_load;
    lookup.line     = forced_line;
    lookup.sector   = forced_sector;
    lookup.set      = set_for(forced_line);
    mark_line_valid = forced_mark;
    mark_line       = forced_line;
    if (forced_load) begin
      p1_line               = forced_line;
      p1_sector             = forced_sector;
      p1_tag                = forced_tag;
      tag_busy[forced_tag]  = 1'b1;
      tag_entry[forced_tag] = -1;
      credits--;
    end
    for (int p = 0; p < Ports; p++) begin
      if (fill_taken[p]) fill_valid[p] = 1'b0;
      fill_taken[p] = 1'b0;
      rsp_taken[p]  = 1'b0;
    end
    if (fill_next) begin
      fill_valid[slice_of_entry[int'(forced_fill.tag)]] = 1'b1;
      fill[slice_of_entry[int'(forced_fill.tag)]]       = forced_fill;
      fill_next                                         = 1'b0;
    end
    if (forced_seen) begin
      rsp_taken[slice_of_entry[int'(forced_fill.tag)]]     = 1'b1;
      rsp_taken_tag[slice_of_entry[int'(forced_fill.tag)]] = forced_fill.tag;
      sent[int'(forced_fill.tag)]                          = 1'b1;
      fill_next                                            = forced_fill_valid;
    end else if (forced_fill_valid) begin
      fill_valid[slice_of_entry[int'(forced_fill.tag)]] = 1'b1;
      fill[slice_of_entry[int'(forced_fill.tag)]]       = forced_fill;
    end
    forced_seen       = 1'b0;
    forced_load       = 1'b0;
    forced_mark       = 1'b0;
    forced_fill_valid = 1'b0;
    answer_ready      = forced_ready;
    #1;
    fill_grant = fill_write.valid && forced_grant;
  endtask

  // outputs of one cycle against the reference, then the reference steps
  task automatic sample ();
    bit expect_found;
    int expect_index;
    int candidates;
    logic [Ways-1:0] must_lock;
    logic [Ways-1:0] may_lock;
    bit mark_entry[Entries];
    bit alloc_marked;
    int write_entry;
    int alloc_at;

    alloc_at = int'(alloc_index);

    // lookup: the allocation of this cycle first, then unmarked open entries with room
    expect_found = 1'b0;
    expect_index = -1;
    candidates = 0;
    if (alloc_valid && alloc.install && !alloc.marked && alloc.line == lookup.line &&
        alloc.sector == lookup.sector) begin
      expect_found = 1'b1;
      expect_index = alloc_at;
      lookups_on_alloc++;
    end
    for (int e = 0; e < Entries; e++) begin
      int count;
      if (phase[e] != EntryLive || marked[e] || !install_of[e] || arrived[e]) continue;
      if (line_of[e] != lookup.line || sector_of[e] != lookup.sector) continue;
      if (responded[e]) begin
        lookups_after_response++;
        continue;
      end
      if (alloc_valid && alloc.line == line_of[e] && alloc.sector == sector_of[e]) continue;
      count = load_count[e] + ((merge_valid && int'(merge_index) == e) ? 1 : 0);
      if (count >= int'(Loads)) begin
        lookups_full++;
        continue;
      end
      candidates++;
      if (!expect_found) begin
        expect_found = 1'b1;
        expect_index = e;
      end
    end
    if (candidates > 1) fail("reference holds two open entries of one sector");
    if (merge_found !== expect_found) begin
      fail($sformatf("merge_found %0b, expected %0b", merge_found, expect_found));
    end else if (expect_found && int'(merge_index_out) != expect_index) begin
      fail($sformatf("merge_index %0d, expected %0d", merge_index_out, expect_index));
    end

    // locked ways of the set; an entry already complete may or may not have been freed yet
    must_lock = '0;
    may_lock  = '0;
    for (int e = 0; e < Entries; e++) begin
      if (phase[e] != EntryLive || marked[e] || !install_of[e]) continue;
      if (set_of[e][SetWidth-1:0] != lookup.set[SetWidth-1:0]) continue;
      if (complete(e)) may_lock[way_of[e]] = 1'b1;
      else must_lock[way_of[e]] = 1'b1;
    end
    if (alloc_valid && alloc.install && !alloc.marked &&
        alloc.set[SetWidth-1:0] == lookup.set[SetWidth-1:0]) begin
      must_lock[alloc.way] = 1'b1;
    end
    if ((must_lock & ~locked_ways) != '0 || (locked_ways & ~(must_lock | may_lock)) != '0) begin
      fail($sformatf("locked ways %b, must %b, may %b", locked_ways, must_lock, may_lock));
    end

    // the allocated entry is never one still in use
    if (alloc_valid && phase[alloc_at] == EntryLive && !complete(alloc_at)) begin
      fail($sformatf("entry %0d offered while in use", alloc_at));
    end

    // marks of this cycle, the entry being allocated included
    for (int e = 0; e < Entries; e++) begin
      mark_entry[e] = phase[e] == EntryLive && (mark_all || (mark_line_valid && mark_line == line_of[e]) ||
          (alloc_valid && alloc.line == line_of[e] && alloc.sector == sector_of[e]));
    end
    alloc_marked = alloc.marked || mark_all || (mark_line_valid && mark_line == alloc.line);

    // fill write: one arrived fill that may install, matched by frame and data
    write_entry  = -1;
    if (fill_write.valid) begin
      for (int e = 0; e < Entries; e++) begin
        if (phase[e] == EntryLive && arrived[e] && !installed[e] && set_of[e] == fill_write.addr.set &&
            way_of[e] == fill_write.addr.way && sector_of[e] == fill_write.addr.sector &&
            response[e].data == fill_write.data) begin
          write_entry = e;
        end
      end
      if (write_entry < 0) begin
        fail("fill write that matches no arrived fill");
      end else if (!install_of[write_entry] || marked[write_entry] || mark_entry[write_entry] ||
                   response[write_entry].status != StatusOk) begin
        fail($sformatf("fill write of entry %0d, which may not install", write_entry));
      end
      if (!(&fill_write.mask)) fail("fill write without a full mask");
    end
    if (install.valid !== (fill_write.valid && fill_grant)) begin
      fail($sformatf(
           "install %0b for write %0b grant %0b", install.valid, fill_write.valid, fill_grant));
    end
    if (install.valid && write_entry >= 0) begin
      sector_state_e state;
      logic [EpochWidth-1:0] age;
      rsp_t value;
      value = response[write_entry];
      age   = epoch[slice_of_entry[write_entry]] - value.epoch;
      if (value.tracked) state = SectorTracked;
      else if (value.hint && age < 2) state = SectorHinted;
      else state = SectorUntracked;
      if (install.state != state || install.set != set_of[write_entry] || install.way != way_of[write_entry] ||
          install.sector != sector_of[write_entry] ||
          (state == SectorHinted && install.epoch != value.epoch[HintEpochWidth-1:0])) begin
        fail($sformatf(
             "install of entry %0d: state %s epoch %0d, expected %s",
             write_entry,
             install.state.name(),
             install.epoch,
             state.name()
             ));
      end
      installed[write_entry] = 1'b1;
      installs++;
      case (state)
        SectorTracked: installs_tracked++;
        SectorHinted:  installs_hinted++;
        default: begin
          if (value.hint) installs_stale++;
          else installs_untracked++;
        end
      endcase
    end

    // starved from the FillWaitLimit-th cycle without a grant until the grant
    begin
      bit expect_starved;
      expect_starved = fill_write.valid && !fill_grant && wait_count + 1 >= int'(WaitLimit);
      if (fill_starved !== expect_starved) begin
        fail($sformatf("fill_starved %0b, expected %0b", fill_starved, expect_starved));
      end
      if (fill_starved) starved_cycles++;
      if (fill_starved && wait_count + 1 == int'(WaitLimit)) starved_waits++;
      if (!fill_write.valid || fill_grant) wait_count = 0;
      else wait_count++;
    end

    // answers: held stable, matched by tag, after the fill, once per load
    if (answer_held && (!answer_valid || answer !== answer_before))
      fail("answer changed while held");
    if (answer_valid && !answer_ready) answers_held++;
    if (answer_valid && answer_ready) begin
      int tag;
      int e;
      tag = int'(answer.tag);
      e   = tag_busy[tag] ? tag_entry[tag] : -1;
      if (e < 0) begin
        fail($sformatf("answer with tag %0d, which has no open load", tag));
      end else if (!arrived[e] || arrive_cycle[e] >= cycle) begin
        fail($sformatf("answer to tag %0d before its fill", tag));
      end else if (answer.status != response[e].status ||
                   (response[e].status == StatusOk && answer.data != response[e].data)) begin
        fail($sformatf(
             "answer to tag %0d: status %s, expected %s, or wrong data",
             tag,
             answer.status.name(),
             response[e].status.name()
             ));
      end else begin
        tag_busy[tag] = 1'b0;
        answered[e]++;
        answers++;
      end
    end
    answer_held   = answer_valid && !answer_ready;
    answer_before = answer;

    // frees: never more than the complete entries, each taken back at its reallocation
    if (free) begin
      free_pulses++;
      frees++;
      if (free_pulses > complete_count()) fail("free pulse without a complete entry");
    end

    // responses taken at the slice ports
    for (int p = 0; p < Ports; p++) begin
      if (rsp_taken[p]) begin
        int e;
        e = int'(rsp_taken_tag[p]);
        if (phase[e] != EntryLive || responded[e])
          fail($sformatf("bench: second response for entry %0d", e));
        responded[e] = 1'b1;
        respond_cycle[e] = cycle;
      end
    end

    // fills taken from the ports
    for (int p = 0; p < Ports; p++) begin
      if (fill_valid[p] && fill_ready[p]) begin
        int e;
        e               = int'(fill[p].tag);
        arrived[e]      = 1'b1;
        arrive_cycle[e] = cycle;
        response[e]     = fill[p];
        fill_taken[p]   = 1'b1;
        fills++;
        if (fill[p].status != StatusOk) error_fills++;
      end else if (fill_valid[p]) begin
        fills_held++;
      end
    end

    // merge
    if (merge_valid) begin
      int e;
      e = int'(merge_index);
      if (phase[e] != EntryLive || load_count[e] >= int'(Loads)) begin
        fail($sformatf("bench merged into entry %0d, which cannot take it", e));
      end
      if (arrived[e] && arrive_cycle[e] == cycle) merges_arrival_cycle++;
      if (responded[e] && respond_cycle[e] == cycle - 1) merges_after_response++;
      load_count[e]++;
      if (load_count[e] == int'(Loads)) full_entries++;
      tag_entry[merge_tag] = e;
      merges++;
    end

    // marks, then the allocation
    for (int e = 0; e < Entries; e++) begin
      if (mark_entry[e] && !marked[e]) begin
        if (alloc_valid && alloc.line == line_of[e] && alloc.sector == sector_of[e]) older_marked++;
        if (arrived[e] && !installed[e] && install_of[e] && response[e].status == StatusOk) begin
          marks_on_pending++;
          skipped_late[e] = 1'b1;
        end
        marked[e] = 1'b1;
      end
    end
    if (alloc_valid) begin
      if (phase[alloc_at] == EntryLive) begin
        if (free_pulses == 0)
          fail($sformatf("entry %0d reallocated before a free pulse", alloc_at));
        free_pulses--;
      end
      phase[alloc_at]          = EntryLive;
      line_of[alloc_at]        = alloc.line;
      sector_of[alloc_at]      = alloc.sector;
      set_of[alloc_at]         = alloc.set;
      way_of[alloc_at]         = alloc.way;
      slice_of_entry[alloc_at] = alloc.slice;
      install_of[alloc_at]     = alloc.install;
      marked[alloc_at]         = alloc_marked;
      load_count[alloc_at]     = 1;
      answered[alloc_at]       = 0;
      sent[alloc_at]           = 1'b0;
      due[alloc_at]            = cycle + fill_latency();
      arrived[alloc_at]        = 1'b0;
      responded[alloc_at]      = 1'b0;
      installed[alloc_at]      = 1'b0;
      skipped_late[alloc_at]   = 1'b0;
      tag_entry[alloc.tag]     = alloc_at;
      allocs++;
    end

    // the p1 load moves to p2 with its lookup result; a merge hands its reservation back
    p2_load   = p1_load;
    p2_found  = merge_found;
    p2_index  = int'(merge_index_out);
    p2_line   = p1_line;
    p2_sector = p1_sector;
    p2_tag    = p1_tag;
    if (p1_load && merge_found) credits++;
    if (credits == 0) cycles_all_used++;
    if (free) credits++;

    // bounded progress of every fill that arrived
    for (int e = 0; e < Entries; e++) begin
      if (phase[e] == EntryLive && arrived[e] && !complete(
              e
          ) && cycle - arrive_cycle[e] > int'(StuckLimit)) begin
        fail($sformatf("entry %0d not complete %0d cycles after its fill", e, StuckLimit));
        arrive_cycle[e] = cycle;
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    drive();
    @(negedge clk);
    sample ();
  endtask

  task automatic check_quiet(string when);
    if (answer_valid || fill_write.valid || install.valid || fill_starved || free || merge_found ||
        locked_ways != '0) begin
      fail($sformatf("outputs active %s", when));
    end
  endtask

  task automatic apply_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    reset_model();
    #1;
    check_quiet("in reset");
    repeat (2) @(posedge clk);
    #1;
    check_quiet("in reset");
  endtask

  task automatic set_phase(int phase_number);
    case (phase_number % 4)
      0: begin
        grant_percent = 70;
        ready_percent = 80;
        long_fills    = 1'b0;
      end
      1: begin
        grant_percent = 60;
        ready_percent = 50;
        long_fills    = 1'b1;
      end
      2: begin
        grant_percent = 10;
        ready_percent = 60;
        long_fills    = 1'b0;
      end
      default: begin
        grant_percent = 95;
        ready_percent = 95;
        long_fills    = 1'b0;
      end
    endcase
  endtask

  task automatic expect_true(bit condition, string what);
    directed_checks++;
    if (!condition) fail($sformatf("directed: %s", what));
  endtask

  task automatic directed_load(logic [LineAddrWidth-1:0] line, int sector, int tag);
    forced_line   = line;
    forced_sector = SectorIdxWidth'(sector);
    forced_tag    = ReqTagWidth'(tag);
    forced_load   = 1'b1;
  endtask

  task automatic directed_fill(int e, status_e status, bit tracked);
    forced_fill.kind    = RspReadData;
    forced_fill.status  = status;
    forced_fill.tag     = miss_tag(Cfg, e);
    forced_fill.tracked = tracked;
    forced_fill.hint    = 1'b0;
    forced_fill.epoch   = '0;
    forced_fill.data    = random_sector();
    forced_fill_valid   = 1'b1;
    forced_seen         = 1'b1;
  endtask

  // an invalidation in the cycle that the fill's bank write is granted wins
  task automatic directed_mark_meets_write();
    logic [LineAddrWidth-1:0] line;
    int e;
    line = LineAddrWidth'(41'h0_0bad_c0de);
    forced_grant = 1'b0;
    forced_ready = 1'b0;
    directed_load(line, 0, 10);
    repeat (2) step();
    e = tag_entry[10];
    expect_true(e >= 0 && phase[e] == EntryLive, "load 10 allocated an entry");
    directed_fill(e, StatusOk, 1'b1);
    repeat (2) step();
    expect_true(arrived[e], "fill of load 10 taken");
    step();
    expect_true(fill_write.valid && !install.valid, "write requested and not granted");
    forced_grant = 1'b1;
    forced_line  = line;
    forced_mark  = 1'b1;
    step();
    expect_true(!fill_write.valid && !install.valid,
                "no write and no install in the cycle of the mark");
    forced_ready = 1'b1;
    repeat (6) step();
    expect_true(!installed[e] && answered[e] == 1 && !tag_busy[10],
                "load answered, nothing installed");
    expect_true(free_pulses == 1, "entry freed");
  endtask

  // a load looked up in the arrival cycle merges; the next one allocates and stops the older install
  task automatic directed_merge_at_arrival();
    logic [LineAddrWidth-1:0] line;
    int first;
    int second;
    line = LineAddrWidth'(41'h0_0000_7ab1);
    forced_grant = 1'b0;
    forced_ready = 1'b1;
    directed_load(line, 1, 20);
    repeat (2) step();
    first = tag_entry[20];
    directed_fill(first, StatusOk, 1'b0);
    directed_load(line, 1, 21);
    step();
    expect_true(responded[first] && merge_found && int'(merge_index_out) == first,
                "load 21 found the entry in the cycle that the port took the response");
    directed_load(line, 1, 22);
    step();
    expect_true(arrived[first] && !merge_found, "load 22 finds no entry after the response");
    step();
    second = tag_entry[22];
    expect_true(second >= 0 && second != first && marked[first],
                "load 22 allocated and marked the older entry");
    forced_grant = 1'b1;
    repeat (6) step();
    expect_true(!tag_busy[20] && !tag_busy[21] && !installed[first],
                "loads 20 and 21 answered, no install");
    directed_fill(second, StatusOk, 1'b1);
    repeat (8) step();
    expect_true(installed[second] && !tag_busy[22], "newer fill installed and answered");
  endtask

  // a mark in the allocation cycle, and an error response
  task automatic directed_marked_and_error();
    logic [LineAddrWidth-1:0] line;
    int first;
    int second;
    line = LineAddrWidth'(41'h0_0001_5e5e);
    forced_grant = 1'b1;
    forced_ready = 1'b1;
    directed_load(line, 2, 30);
    step();
    forced_line = line;
    forced_mark = 1'b1;
    step();
    first = tag_entry[30];
    expect_true(first >= 0 && marked[first], "entry marked in its allocation cycle");
    directed_fill(first, StatusOk, 1'b1);
    repeat (6) step();
    expect_true(!installed[first] && !tag_busy[30], "marked entry answered without install");
    directed_load(line, 3, 31);
    repeat (2) step();
    second = tag_entry[31];
    directed_fill(second, StatusBusError, 1'b0);
    repeat (6) step();
    expect_true(!installed[second] && !tag_busy[31], "error response answered without install");
  endtask

  // a load looked up after the slice port took the response, before the fill
  // reached the unit, reads the sector again
  task automatic directed_merge_after_response();
    logic [LineAddrWidth-1:0] line;
    int first;
    int second;
    line = LineAddrWidth'(41'h0_0002_4242);
    forced_grant = 1'b1;
    forced_ready = 1'b1;
    directed_load(line, 0, 50);
    repeat (2) step();
    first = tag_entry[50];
    directed_fill(first, StatusOk, 1'b1);
    forced_fill_valid = 1'b0;
    forced_seen = 1'b1;
    step();
    directed_load(line, 0, 51);
    step();
    expect_true(responded[first] && !arrived[first] && !merge_found,
                "load 51 finds no entry once the port took the response");
    step();
    second = tag_entry[51];
    expect_true(second >= 0 && second != first && marked[first],
                "load 51 allocated and marked the older entry");
    forced_fill_valid = 1'b1;
    repeat (6) step();
    expect_true(!installed[first] && !tag_busy[50], "older fill answered without install");
    directed_fill(second, StatusOk, 1'b1);
    repeat (8) step();
    expect_true(installed[second] && !tag_busy[51], "newer fill installed and answered");
  endtask

  task automatic run_directed();
    apply_reset();
    rst_n             = 1'b1;
    directed_on       = 1'b1;
    traffic_on        = 1'b0;
    forced_load       = 1'b0;
    forced_mark       = 1'b0;
    forced_fill_valid = 1'b0;
    forced_seen       = 1'b0;
    fill_next         = 1'b0;
    directed_mark_meets_write();
    directed_merge_at_arrival();
    directed_marked_and_error();
    directed_merge_after_response();
    repeat (4) step();
    expect_true(open_count() == 0 && free_pulses == complete_count(), "every directed entry freed");
    directed_on = 1'b0;
  endtask

  initial begin
    int stall;
    cycle = 0;
    errors = 0;
    directed_on = 1'b0;
    directed_checks = 0;
    for (int p = 0; p < Ports; p++) epoch[p] = EpochWidth'(1000 + 37 * p);
    idle_inputs();
    reset_model();
    new_pool();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check_quiet("in reset");

    for (int run = 0; run < Phases; run++) begin
      rst_n      = 1'b1;
      traffic_on = 1'b1;
      set_phase(run);
      for (int c = 0; c < PhaseCycles; c++) begin
        if (c % 3000 == 0) new_pool();
        step();
      end
      if (run == Phases - 1) begin
        // stop loads and marks, and check that every entry completes and frees
        traffic_on = 1'b0;
        set_phase(0);
        stall = 0;
        while ((open_count() != 0 || free_pulses != complete_count()) && stall < DrainLimit) begin
          step();
          stall++;
        end
        if (stall >= DrainLimit) begin
          fail($sformatf(
               "%0d entries open and %0d of %0d complete entries freed after the drain",
               open_count(),
               free_pulses,
               complete_count()
               ));
        end
        repeat (8) step();
        if (answer_valid || fill_write.valid) fail("unit busy after the drain");
        for (int t = 0; t < Tags; t++)
        if (tag_busy[t]) fail($sformatf("load with tag %0d never answered", t));
      end else begin
        resets_under_traffic++;
        apply_reset();
      end
    end

    run_directed();
    if (directed_checks != DirectedChecks) begin
      fail($sformatf("%0d of %0d directed checks ran", directed_checks, DirectedChecks));
    end

    $display("tb_l1_miss: allocs %0d merges %0d fills %0d answers %0d installs %0d frees %0d",
             allocs, merges, fills, answers, installs, frees);
    $display(
        "tb_l1_miss: installs tracked %0d hinted %0d hint too old %0d untracked %0d error fills %0d",
        installs_tracked, installs_hinted, installs_stale, installs_untracked, error_fills);
    $display(
        "tb_l1_miss: merges in the arrival cycle %0d in the cycle after the response %0d full entries %0d full lookups %0d",
        merges_arrival_cycle, merges_after_response, full_entries, lookups_full);
    $display(
        "tb_l1_miss: lookups on the allocation %0d older entries marked %0d marks on pending installs %0d",
        lookups_on_alloc, older_marked, marks_on_pending);
    $display(
        "tb_l1_miss: starved waits %0d cycles %0d answers held %0d fills held %0d resets under traffic %0d",
        starved_waits, starved_cycles, answers_held, fills_held, resets_under_traffic);
    $display(
        "tb_l1_miss: cycles with every entry reserved %0d lookups refused after the response %0d",
        cycles_all_used, lookups_after_response);
    if (allocs < 2000 || merges < 500 || answers < 2000 || installs < 500 || frees < 1000) begin
      fail("too little traffic reached the checks");
    end
    if (installs_tracked == 0 || installs_hinted == 0 || installs_stale == 0 || installs_untracked == 0 ||
        error_fills == 0) begin
      fail("install states not all reached");
    end
    if (merges_arrival_cycle == 0 || merges_after_response == 0 || full_entries == 0 || lookups_full == 0 ||
        lookups_on_alloc == 0 || older_marked == 0 || marks_on_pending == 0 || starved_waits == 0 ||
        answers_held == 0 || fills_held == 0 || cycles_all_used == 0 || lookups_after_response == 0) begin
      fail("corner cases not reached");
    end
    $display("tb_l1_miss: directed checks %0d errors %0d", directed_checks, errors);
    if (errors != 0) $fatal(1, "tb_l1_miss failed");
    $display("tb_l1_miss passed");
    $finish;
  end

endmodule
