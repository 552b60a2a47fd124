module tb_share;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned MonitorWays = Cfg.MonitorWays;
  localparam int unsigned MonitorSets = Cfg.MonitorEntries / MonitorWays;
  localparam int unsigned MonitorSetWidth = $clog2(MonitorSets);
  localparam int unsigned FilterIndexWidth = $clog2(Cfg.FilterBits);
  localparam int unsigned WalkCycles = MonitorSets;
  localparam int unsigned RegionShift = LineAddrWidth - RegionAddrWidth;
  localparam int unsigned OverflowTrialsMin = 8;
  localparam int unsigned OverflowTrialsMax = 40;
  localparam int unsigned FilterLines = 24;

  typedef struct {
    logic [RegionAddrWidth-1:0] region;
    int sm;
    bit update;
    longint epoch;
    bit expect_valid;
    line_mode_e expected;
    bit unknown;
    int probe_slot;
    bit hold_once;
  } lookup_t;

  typedef struct {
    bit [MaxSm-1:0] present;
    int count;
    line_mode_e mode;
    longint epoch;
  } region_state_t;

  typedef struct {
    logic [LineAddrWidth-1:0] line;
    longint performed;
    longint filter_epoch;
  } mark_t;

  logic clk;
  logic rst_n;

  logic lookup_valid;
  logic [LineAddrWidth-1:0] lookup_line;
  logic t2_move;
  logic advance;
  line_mode_e mode;
  logic update_valid;
  logic [SmIdWidth-1:0] update_sm;
  logic init_done;
  logic [1:0] policy;
  logic [5:0] threshold;
  logic [31:0] epoch_length;
  logic forced_enable[ForcedWindows];
  line_mode_e forced_mode[ForcedWindows];
  logic [RegionAddrWidth-1:0] forced_base[ForcedWindows];
  logic [5:0] forced_size[ForcedWindows];
  logic epoch_advance;
  logic [EpochWidth-1:0] epoch;
  logic mark_valid;
  logic [LineAddrWidth-1:0] mark_line;
  logic [LineAddrWidth-1:0] check_line;
  logic [EpochWidth-1:0] check_epoch;
  logic check_drop;

  bxw_share #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (lookup_valid),
      .lookup_line_i  (lookup_line),
      .t2_move_i      (t2_move),
      .advance_i      (advance),
      .mode_o         (mode),
      .update_valid_i (update_valid),
      .update_sm_i    (update_sm),
      .init_done_o    (init_done),
      .policy_i       (policy),
      .threshold_i    (threshold),
      .epoch_length_i (epoch_length),
      .forced_enable_i(forced_enable),
      .forced_mode_i  (forced_mode),
      .forced_base_i  (forced_base),
      .forced_size_i  (forced_size),
      .epoch_advance_i(epoch_advance),
      .epoch_i        (epoch),
      .mark_valid_i   (mark_valid),
      .mark_line_i    (mark_line),
      .check_line_i   (check_line),
      .check_epoch_i  (check_epoch),
      .check_drop_o   (check_drop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // results
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // stage mirror and traffic controls
  lookup_t pending[$];
  bit stage2_valid;
  lookup_t stage2;
  bit stage3_valid;
  lookup_t stage3;
  int freeze_percent = 0;
  int hold_percent = 0;
  int lookup_percent = 100;
  line_mode_e observed[int];

  // monitor reference: every region ever updated, and the regions of each set
  region_state_t regions[logic [RegionAddrWidth-1:0]];
  logic [RegionAddrWidth-1:0] set_members[MonitorSets][$];
  bit allow_overflow = 0;
  bit eviction_unknown[MonitorSets];

  // monitor epochs as the specification counts them
  longint model_epoch;
  longint epoch_start;
  longint epoch_cycles;

  // victim epoch and write filter reference
  bit filter_random = 0;
  longint victim_epoch = 0;
  int advance_countdown = 1;
  mark_t marks[$];
  logic [LineAddrWidth-1:0] filter_lines[FilterLines];
  bit next_mark_valid;
  logic [LineAddrWidth-1:0] next_mark_line;
  logic [LineAddrWidth-1:0] next_check_line;
  logic [EpochWidth-1:0] next_check_epoch;
  bit next_advance;
  bit last_drop;

  // coverage
  int cover_exclusive = 0;
  int cover_inclusive = 0;
  int cover_skipped = 0;
  int cover_became_exclusive = 0;
  int cover_became_inclusive = 0;
  int cover_count_cleared = 0;
  int cover_threshold_zero = 0;
  int cover_same_region_behind = 0;
  int cover_new_epoch_behind = 0;
  int cover_window[ForcedWindows];
  int cover_policy_forced = 0;
  int cover_epoch_length_one = 0;
  int cover_evicted_behind = 0;
  int cover_first_lookup = 0;
  int cover_directed_hold = 0;
  int next_free_set = 20;
  int cover_drop_age = 0;
  int cover_drop_mark = 0;
  int cover_drop_alias = 0;
  int cover_keep = 0;
  int cover_mark_across_advance = 0;

  function automatic logic [MonitorSetWidth-1:0] set_of(logic [RegionAddrWidth-1:0] region);
    logic [MonitorSetWidth-1:0] folded;
    folded = '0;
    for (int chunk = 0; chunk < RegionAddrWidth; chunk += MonitorSetWidth) begin
      folded ^= MonitorSetWidth'(region >> chunk);
    end
    return folded;
  endfunction

  // a region of a chosen set, random otherwise
  function automatic logic [RegionAddrWidth-1:0] region_in_set(int set);
    logic [RegionAddrWidth-1:0] region;
    region = RegionAddrWidth'({$urandom, $urandom}) & ~RegionAddrWidth'((1 << MonitorSetWidth) - 1);
    region |= RegionAddrWidth'(set_of(region) ^ MonitorSetWidth'(set));
    return region;
  endfunction

  function automatic logic [FilterIndexWidth-1:0] filter_hash(logic [LineAddrWidth-1:0] line);
    logic [FilterIndexWidth-1:0] folded;
    folded = '0;
    for (int chunk = 0; chunk < LineAddrWidth; chunk += FilterIndexWidth) begin
      folded ^= FilterIndexWidth'(line >> chunk);
    end
    return folded;
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_of(logic [RegionAddrWidth-1:0] region);
    return {region, RegionShift'($urandom)};
  endfunction

  // reference evaluation, one finished epoch at a time
  function automatic void evaluate(ref region_state_t state, input longint now, input int limit,
                                   input bit count_cover);
    for (longint e = state.epoch; e < now; e++) begin
      int degree;
      line_mode_e prior;
      degree = (e == state.epoch) ? $countones(state.present) : 0;
      prior  = state.mode;
      if (degree >= limit) begin
        state.mode  = ModeInclusive;
        state.count = 0;
        if (count_cover && limit == 0) cover_threshold_zero++;
      end else if (degree <= 1) begin
        state.count = (state.count < 2) ? state.count + 1 : 2;
        if (state.count == 2) state.mode = ModeExclusive;
      end else begin
        state.count = 0;
        if (count_cover) cover_count_cleared++;
      end
      if (count_cover) begin
        if (e > state.epoch) cover_skipped++;
        if (prior == ModeInclusive && state.mode == ModeExclusive) cover_became_exclusive++;
        if (prior == ModeExclusive && state.mode == ModeInclusive) cover_became_inclusive++;
      end
    end
    if (now > state.epoch) begin
      state.present = '0;
      state.epoch   = now;
    end
  endfunction

  function automatic line_mode_e monitor_mode(logic [RegionAddrWidth-1:0] region, longint now);
    region_state_t state;
    if (!regions.exists(region)) return ModeInclusive;
    state = regions[region];
    evaluate(state, now, int'(threshold), 1'b0);
    return state.mode;
  endfunction

  function automatic bit window_contains(int w, logic [RegionAddrWidth-1:0] region);
    logic [AddrWidth-1:0] address;
    logic [AddrWidth-1:0] base;
    address = {region, 12'h000};
    base = {forced_base[w], 12'h000};
    return (address >> forced_size[w]) == (base >> forced_size[w]);
  endfunction

  function automatic int window_of(logic [RegionAddrWidth-1:0] region);
    for (int w = 0; w < ForcedWindows; w++) begin
      if (forced_enable[w] && window_contains(w, region)) return w;
    end
    return -1;
  endfunction

  function automatic line_mode_e expected_mode(lookup_t op);
    int w;
    w = window_of(op.region);
    if (w >= 0) return forced_mode[w];
    if (policy == 2'd1) return ModeInclusive;
    if (policy == 2'd2) return ModeExclusive;
    return monitor_mode(op.region, op.epoch);
  endfunction

  function automatic bit is_candidate(logic [RegionAddrWidth-1:0] region);
    return eviction_unknown[set_of(region)] && regions.exists(region);
  endfunction

  task automatic commit(lookup_t op);
    int set;
    region_state_t state;
    set = set_of(op.region);
    if (!regions.exists(op.region)) begin
      region_state_t fresh;
      if (set_members[set].size() == MonitorWays) begin
        if (!allow_overflow) fail($sformatf("bench overflowed monitor set %0d", set));
        eviction_unknown[set] = 1'b1;
      end
      fresh.present = '0;
      fresh.count = 0;
      fresh.mode = ModeInclusive;
      fresh.epoch = op.epoch;
      regions[op.region] = fresh;
      set_members[set].push_back(op.region);
    end
    state = regions[op.region];
    evaluate(state, op.epoch, int'(threshold), 1'b1);
    state.present[op.sm] = 1'b1;
    regions[op.region]   = state;
  endtask

  task automatic forget(logic [RegionAddrWidth-1:0] region);
    int set;
    set = set_of(region);
    regions.delete(region);
    for (int i = 0; i < set_members[set].size(); i++) begin
      if (set_members[set][i] == region) begin
        set_members[set].delete(i);
        break;
      end
    end
  endtask

  task automatic clear_models();
    regions.delete();
    for (int s = 0; s < MonitorSets; s++) begin
      set_members[s].delete();
      eviction_unknown[s] = 1'b0;
    end
    marks.delete();
    victim_epoch = 0;
    advance_countdown = 1 + $urandom_range(20);
    pending.delete();
    stage2_valid = 1'b0;
    stage3_valid = 1'b0;
    observed.delete();
  endtask

  // filter reference from the record of performed stores
  function automatic bit filter_required_drop(logic [LineAddrWidth-1:0] line, longint fill_epoch);
    if (fill_epoch > victim_epoch || victim_epoch - fill_epoch >= 2) return 1'b1;
    foreach (marks[i]) begin
      if (marks[i].line == line && marks[i].performed >= fill_epoch) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit filter_hashed_drop(logic [LineAddrWidth-1:0] line, longint fill_epoch);
    bit in_current;
    bit in_previous;
    in_current  = 1'b0;
    in_previous = 1'b0;
    foreach (marks[i]) begin
      if (filter_hash(marks[i].line) == filter_hash(line)) begin
        if (marks[i].filter_epoch == victim_epoch) in_current = 1'b1;
        if (marks[i].filter_epoch == victim_epoch - 1) in_previous = 1'b1;
      end
    end
    if (fill_epoch == victim_epoch) return in_current;
    if (victim_epoch > 0 && fill_epoch == victim_epoch - 1) return in_current || in_previous;
    return 1'b1;
  endfunction

  task automatic random_filter_inputs();
    int pick;
    longint fill_epoch;
    next_advance = (advance_countdown == 0);
    next_mark_valid = $urandom_range(99) < 30;
    next_mark_line = filter_lines[$urandom_range(FilterLines-1)];
    next_check_line = filter_lines[$urandom_range(FilterLines-1)];
    pick = $urandom_range(99);
    if (pick < 40) fill_epoch = victim_epoch;
    else if (pick < 75) fill_epoch = victim_epoch - 1;
    else if (pick < 85) fill_epoch = victim_epoch - 2;
    else if (pick < 93) fill_epoch = victim_epoch + 1;
    else fill_epoch = longint'({$urandom, $urandom}) & ((longint'(1) << EpochWidth) - 1);
    if (fill_epoch < 0) fill_epoch = victim_epoch;
    next_check_epoch = EpochWidth'(fill_epoch);
  endtask

  task automatic idle_filter_inputs();
    next_advance = 1'b0;
    next_mark_valid = 1'b0;
    next_mark_line = filter_lines[0];
    next_check_line = filter_lines[0];
    next_check_epoch = EpochWidth'(victim_epoch);
  endtask

  // one clock cycle: drive, check before the edge, then follow the edge
  task automatic step();
    bit take;
    lookup_t entering;
    longint fill_epoch;
    bit required;
    bit hashed;

    if (filter_random) random_filter_inputs();

    advance = 1'b1;
    if (freeze_percent > 0 && $urandom_range(99) < freeze_percent) advance = 1'b0;
    t2_move = advance;
    if (advance && stage2_valid && stage3_valid && hold_percent > 0 && $urandom_range(
            99
        ) < hold_percent) begin
      t2_move = 1'b0;
    end
    if (advance && stage2_valid && stage3_valid && stage2.hold_once) begin
      t2_move = 1'b0;
      stage2.hold_once = 1'b0;
      cover_directed_hold++;
    end
    take = cycle >= WalkCycles && t2_move && pending.size() > 0 &&
        (lookup_percent >= 100 || $urandom_range(99) < lookup_percent);
    if (take) entering = pending.pop_front();
    lookup_valid = take;
    lookup_line = take ? line_of(entering.region) : LineAddrWidth'({$urandom, $urandom});
    update_valid = stage3_valid && advance && stage3.update;
    update_sm = stage3_valid ? SmIdWidth'(stage3.sm) : SmIdWidth'($urandom);
    if (take && cycle == WalkCycles) cover_first_lookup++;

    epoch_advance = next_advance;
    epoch = EpochWidth'(victim_epoch);
    mark_valid = next_mark_valid;
    mark_line = next_mark_line;
    check_line = next_check_line;
    check_epoch = next_check_epoch;

    // monitor epoch of this cycle
    if (cycle == 0) begin
      model_epoch  = 0;
      epoch_start  = 0;
      epoch_cycles = epoch_length;
    end else if (cycle == epoch_start + epoch_cycles) begin
      model_epoch++;
      epoch_start  = cycle;
      epoch_cycles = epoch_length;
    end
    if (epoch_length == 1) cover_epoch_length_one++;

    #4;
    expect_true(init_done === (cycle >= WalkCycles), $sformatf(
                "init done %0b in cycle %0d after reset", init_done, cycle));

    // mode of the op in T3
    if (stage3_valid) begin
      int w;
      w = window_of(stage3.region);
      if (!stage3.unknown) begin
        line_mode_e expected;
        expected = expected_mode(stage3);
        expect_true(mode === expected, $sformatf(
                    "region %h sm %0d epoch %0d: mode %s, expected %s",
                    stage3.region,
                    stage3.sm,
                    stage3.epoch,
                    mode.name(),
                    expected.name()
                    ));
      end
      if (advance && stage3.expect_valid) begin
        expect_true(mode === stage3.expected, $sformatf(
                    "region %h: mode %s, the directed case expects %s",
                    stage3.region,
                    mode.name(),
                    stage3.expected.name()
                    ));
      end
      if (advance) begin
        if (stage3.probe_slot >= 0) observed[stage3.probe_slot] = mode;
        if (w >= 0) cover_window[w]++;
        else if (policy != 2'd0) cover_policy_forced++;
        else if (mode == ModeExclusive) cover_exclusive++;
        else cover_inclusive++;
      end
    end

    // victim write filters
    fill_epoch = longint'(check_epoch);
    required = filter_required_drop(check_line, fill_epoch);
    hashed = filter_hashed_drop(check_line, fill_epoch);
    last_drop = check_drop;
    begin
      expect_true(check_drop === hashed, $sformatf(
                  "check of line %h epoch %0d at epoch %0d: drop %0b, expected %0b",
                  check_line,
                  fill_epoch,
                  victim_epoch,
                  check_drop,
                  hashed
                  ));
      expect_true(!required || check_drop, $sformatf(
                  "line %h with fill epoch %0d kept at epoch %0d after a store",
                  check_line,
                  fill_epoch,
                  victim_epoch
                  ));
      if (filter_random) begin
        if (fill_epoch > victim_epoch || victim_epoch - fill_epoch >= 2) cover_drop_age++;
        else if (required) cover_drop_mark++;
        else if (hashed) cover_drop_alias++;
        else cover_keep++;
      end
    end

    @(posedge clk);

    // follow the edge
    if (update_valid) begin
      if (stage2_valid && t2_move && stage2.region == stage3.region) begin
        cover_same_region_behind++;
        if (model_epoch != stage3.epoch) cover_new_epoch_behind++;
      end
      commit(stage3);
    end
    if (mark_valid) begin
      mark_t mark;
      mark.line = mark_line;
      mark.performed = victim_epoch;
      mark.filter_epoch = epoch_advance ? victim_epoch + 1 : victim_epoch;
      marks.push_back(mark);
    end
    if (epoch_advance) begin
      victim_epoch++;
      advance_countdown = $urandom_range(30);
      while (marks.size() > 0 && marks[0].filter_epoch < victim_epoch - 2) void'(marks.pop_front());
    end else if (advance_countdown > 0) begin
      advance_countdown--;
    end
    if (advance) begin
      stage3_valid = t2_move && stage2_valid;
      if (t2_move) begin
        stage3 = stage2;
        stage3.epoch = model_epoch;
        stage2_valid = take;
        stage2 = entering;
      end
    end
    cycle++;
    #1;
  endtask

  task automatic apply_reset(int low_cycles);
    rst_n = 1'b0;
    repeat (low_cycles) @(posedge clk);
    clear_models();
    cycle = 0;
    #1 rst_n = 1'b1;
  endtask

  task automatic drain();
    while (pending.size() > 0 || stage2_valid || stage3_valid) step();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_epochs(int count);
    longint target;
    target = model_epoch + count;
    while (model_epoch < target) step();
  endtask

  function automatic lookup_t make_op(logic [RegionAddrWidth-1:0] region, int sm, bit update);
    lookup_t op;
    op.region = region;
    op.sm = sm;
    op.update = update;
    op.epoch = 0;
    op.expect_valid = 1'b0;
    op.expected = ModeInclusive;
    op.unknown = 1'b0;
    op.probe_slot = -1;
    op.hold_once = 1'b0;
    return op;
  endfunction

  task automatic touch(logic [RegionAddrWidth-1:0] region, int sm);
    pending.push_back(make_op(region, sm, 1'b1));
  endtask

  task automatic touch_expect(logic [RegionAddrWidth-1:0] region, int sm, line_mode_e expected);
    lookup_t op;
    op = make_op(region, sm, 1'b1);
    op.expect_valid = 1'b1;
    op.expected = expected;
    pending.push_back(op);
  endtask

  task automatic probe_expect(logic [RegionAddrWidth-1:0] region, line_mode_e expected);
    lookup_t op;
    op = make_op(region, 0, 1'b0);
    op.expect_valid = 1'b1;
    op.expected = expected;
    pending.push_back(op);
  endtask

  task automatic default_settings();
    policy = 2'd0;
    threshold = 6'd2;
    epoch_length = 32'd40;
    for (int w = 0; w < ForcedWindows; w++) begin
      forced_enable[w] = 1'b0;
      forced_mode[w]   = ModeInclusive;
      forced_base[w]   = '0;
      forced_size[w]   = 6'd12;
    end
  endtask

  task automatic quiet_traffic();
    freeze_percent = 0;
    hold_percent   = 0;
    lookup_percent = 100;
    filter_random  = 1'b0;
    idle_filter_inputs();
  endtask

  // threshold, the two-epoch rule and skipped epochs
  task automatic directed_monitor_rules();
    logic [RegionAddrWidth-1:0] shared;
    logic [RegionAddrWidth-1:0] single;
    logic [RegionAddrWidth-1:0] skipper;
    logic [RegionAddrWidth-1:0] wide;
    logic [RegionAddrWidth-1:0] loner;
    apply_reset(3);
    default_settings();
    quiet_traffic();
    shared  = region_in_set(1);
    single  = region_in_set(2);
    skipper = region_in_set(3);
    wide    = region_in_set(4);
    loner   = region_in_set(5);
    run(WalkCycles);
    wait_epochs(1);

    // epoch e, every region new
    touch_expect(shared, 0, ModeInclusive);
    touch_expect(shared, 1, ModeInclusive);
    touch_expect(single, 3, ModeInclusive);
    touch_expect(skipper, 2, ModeInclusive);
    touch_expect(wide, 0, ModeInclusive);
    touch_expect(wide, 1, ModeInclusive);
    touch_expect(wide, 2, ModeInclusive);
    touch_expect(loner, 1, ModeInclusive);
    drain();
    wait_epochs(1);

    // e+1: degree 2 meets the threshold, degree 1 counts once
    touch_expect(shared, 0, ModeInclusive);
    touch_expect(single, 3, ModeInclusive);
    touch_expect(single, 3, ModeInclusive);
    drain();
    wait_epochs(1);

    // e+2: a second low epoch, or a low one and a skipped one, makes a region exclusive
    touch_expect(shared, 0, ModeInclusive);
    touch_expect(single, 3, ModeExclusive);
    touch_expect(skipper, 2, ModeExclusive);
    touch_expect(wide, 0, ModeInclusive);
    drain();
    wait_epochs(1);

    // e+3
    touch_expect(shared, 0, ModeExclusive);
    touch_expect(wide, 1, ModeExclusive);
    touch_expect(loner, 1, ModeExclusive);
    touch_expect(single, 3, ModeExclusive);
    drain();
    wait_epochs(1);

    // e+4 and e+5: a degree between one and the threshold clears the count, not the mode
    threshold = 6'd3;
    touch_expect(shared, 4, ModeExclusive);
    touch_expect(shared, 5, ModeExclusive);
    touch_expect(wide, 3, ModeExclusive);
    drain();
    wait_epochs(1);
    touch_expect(shared, 4, ModeExclusive);
    drain();
    wait_epochs(1);

    // e+6: threshold 1 makes degree one inclusive, and skipped epochs still count as low
    threshold = 6'd1;
    touch_expect(shared, 4, ModeInclusive);
    touch_expect(single, 3, ModeExclusive);
    drain();
    wait_epochs(1);

    // e+7: threshold 0 makes every finished epoch inclusive
    threshold = 6'd0;
    touch_expect(skipper, 2, ModeInclusive);
    touch_expect(loner, 1, ModeInclusive);
    drain();
    threshold = 6'd2;

    // a probe sees the evaluation and allocates nothing
    wait_epochs(3);
    probe_expect(skipper, ModeExclusive);
    probe_expect(region_in_set(6), ModeInclusive);
    drain();
    wait_epochs(1);
    touch_expect(skipper, 2, ModeExclusive);
    drain();
  endtask

  // one epoch per cycle, back to back on one region
  task automatic directed_short_epochs();
    logic [RegionAddrWidth-1:0] region;
    apply_reset(2);
    default_settings();
    quiet_traffic();
    epoch_length = 32'd1;
    region = region_in_set(9);
    run(WalkCycles);
    touch_expect(region, 0, ModeInclusive);
    touch_expect(region, 0, ModeInclusive);
    touch_expect(region, 0, ModeExclusive);
    repeat (12) touch(region, 0);
    drain();
    epoch_length = 32'd3;
    repeat (20) touch(region, $urandom_range(1));
    drain();
    epoch_length   = 32'd1;
    freeze_percent = 30;
    hold_percent   = 30;
    repeat (40) touch(region, $urandom_range(2));
    drain();
    quiet_traffic();
  endtask

  // policy and forced windows, the lowest enabled index wins
  task automatic directed_windows();
    logic [RegionAddrWidth-1:0] inner;
    logic [RegionAddrWidth-1:0] outer;
    logic [RegionAddrWidth-1:0] outside;
    apply_reset(2);
    default_settings();
    quiet_traffic();
    inner   = region_in_set(10);
    outer   = inner ^ RegionAddrWidth'(1 << 7);
    outside = inner ^ RegionAddrWidth'(1 << 30);
    run(WalkCycles);

    forced_enable[2] = 1'b1;
    forced_mode[2]   = ModeExclusive;
    forced_base[2]   = inner;
    forced_size[2]   = 6'd24;
    forced_enable[1] = 1'b1;
    forced_mode[1]   = ModeInclusive;
    forced_base[1]   = inner ^ RegionAddrWidth'(1);
    forced_size[1]   = 6'd12;
    forced_enable[0] = 1'b0;
    forced_mode[0]   = ModeExclusive;
    forced_base[0]   = inner;
    forced_size[0]   = 6'd12;
    touch_expect(inner, 0, ModeExclusive);
    touch_expect(inner ^ RegionAddrWidth'(1), 0, ModeInclusive);
    touch_expect(outer, 0, ModeExclusive);
    touch_expect(outside, 0, ModeInclusive);
    drain();

    // window 1 at 13 bits covers both halves of an 8 KiB pair
    forced_size[1] = 6'd13;
    touch_expect(inner, 0, ModeInclusive);
    drain();
    forced_enable[0] = 1'b1;
    touch_expect(inner, 0, ModeExclusive);
    touch_expect(inner ^ RegionAddrWidth'(1), 0, ModeInclusive);
    drain();

    // a 48-bit window holds every address, ahead of the policy
    forced_enable[0] = 1'b0;
    forced_enable[1] = 1'b0;
    forced_enable[2] = 1'b0;
    forced_enable[3] = 1'b1;
    forced_mode[3] = ModeExclusive;
    forced_base[3] = ~inner;
    forced_size[3] = 6'd48;
    policy = 2'd1;
    touch_expect(outside, 1, ModeExclusive);
    drain();
    forced_size[3] = 6'd47;
    touch_expect(outside, 1,
                 (outside[RegionAddrWidth-1] == forced_base[3][RegionAddrWidth-1]) ?
                 ModeExclusive : ModeInclusive);
    drain();
    forced_enable[3] = 1'b0;
    policy = 2'd2;
    touch_expect(outside, 1, ModeExclusive);
    drain();
    policy = 2'd1;
    touch_expect(inner, 1, ModeInclusive);
    drain();

    // the monitor keeps counting under a forced policy
    wait_epochs(3);
    policy = 2'd0;
    touch_expect(outside, 1, ModeExclusive);
    drain();
  endtask

  // two updates of one set with a gap of other sets between them, so that the
  // second one reads the first from T4, from the written word or from the ram
  task automatic forwarding_pattern(int gap, bit hold, bit same_region);
    int set;
    logic [RegionAddrWidth-1:0] first;
    logic [RegionAddrWidth-1:0] second;
    lookup_t op;
    set = next_free_set;
    next_free_set = (next_free_set + gap + 1) % MonitorSets;
    first = region_in_set(set);
    second = same_region ? first : region_in_set(set);
    if (same_region) begin
      touch(first, 0);
      drain();
      wait_epochs(3);
      touch_expect(first, 0, ModeExclusive);
      drain();
    end
    wait_epochs(1);
    touch(first, 5);
    for (int g = 0; g < gap; g++) touch(region_in_set((set + 1 + g) % MonitorSets), 1);
    op = make_op(second, 6, 1'b1);
    op.hold_once = hold;
    pending.push_back(op);
    drain();
    if (same_region) begin
      wait_epochs(1);
      probe_expect(first, ModeInclusive);
    end else begin
      wait_epochs(3);
      probe_expect(first, ModeExclusive);
      probe_expect(second, ModeExclusive);
    end
    drain();
  endtask

  task automatic directed_forwarding();
    apply_reset(2);
    default_settings();
    quiet_traffic();
    run(WalkCycles);
    for (int round = 0; round < 3; round++) begin
      freeze_percent = (round == 2) ? 30 : 0;
      for (int gap = 0; gap <= 4; gap++) begin
        for (int hold = 0; hold <= 1; hold++) begin
          forwarding_pattern(gap, hold[0], 1'b1);
          if (round == 0) begin
            apply_reset(2);
            run(WalkCycles);
          end
          forwarding_pattern(gap, hold[0], 1'b0);
        end
      end
    end
    quiet_traffic();
  endtask

  // a full set evicts one region, found by probes that do not update
  task automatic directed_overflow();
    int set;
    logic [RegionAddrWidth-1:0] residents[$];
    int trial;
    apply_reset(2);
    default_settings();
    quiet_traffic();
    allow_overflow = 1'b1;
    set = 17;
    for (int i = 0; i < MonitorWays; i++) residents.push_back(region_in_set(set));
    run(WalkCycles);
    foreach (residents[i]) touch(residents[i], i);
    drain();
    wait_epochs(3);
    foreach (residents[i]) touch_expect(residents[i], i, ModeExclusive);
    drain();

    trial = 0;
    while (trial < OverflowTrialsMin ||
           (cover_evicted_behind == 0 && trial < OverflowTrialsMax)) begin
      logic [RegionAddrWidth-1:0] newcomer;
      int order[$];
      int inclusive_slots[$];
      newcomer = region_in_set(set);
      for (int i = 0; i < MonitorWays; i++) order.push_back(i);
      order.shuffle();
      touch_expect(newcomer, 0, ModeInclusive);
      foreach (order[i]) begin
        lookup_t probe;
        probe = make_op(residents[order[i]], 0, 1'b0);
        probe.unknown = 1'b1;
        probe.probe_slot = order[i];
        pending.push_back(probe);
      end
      drain();
      for (int i = 0; i < MonitorWays; i++) begin
        expect_true(observed.exists(i), "overflow probe not observed");
        if (observed.exists(i) && observed[i] == ModeInclusive) inclusive_slots.push_back(i);
      end
      expect_true(inclusive_slots.size() == 1, $sformatf(
                  "%0d residents read as missing after one allocation", inclusive_slots.size()));
      if (inclusive_slots.size() == 1) begin
        if (inclusive_slots[0] == order[0]) cover_evicted_behind++;
        forget(residents[inclusive_slots[0]]);
        residents[inclusive_slots[0]] = newcomer;
      end
      eviction_unknown[set] = 1'b0;
      observed.delete();

      // every resident turns exclusive again, the newcomer included
      wait_epochs(3);
      foreach (residents[i]) touch_expect(residents[i], i, ModeExclusive);
      drain();
      trial++;
    end
    allow_overflow = 1'b0;
  endtask

  // filter rules, one case at a time
  task automatic filter_cycle(bit do_advance, bit do_mark, logic [LineAddrWidth-1:0] line_marked,
                              logic [LineAddrWidth-1:0] line_checked, longint fill_epoch);
    next_advance = do_advance;
    next_mark_valid = do_mark;
    next_mark_line = line_marked;
    next_check_line = line_checked;
    next_check_epoch = EpochWidth'(fill_epoch);
    step();
  endtask

  task automatic expect_drop(bit expected, string what);
    expect_true(last_drop == expected, $sformatf(
                "%s: drop %0b, expected %0b", what, last_drop, expected));
  endtask

  task automatic directed_filters();
    logic [LineAddrWidth-1:0] line;
    logic [LineAddrWidth-1:0] alias_line;
    logic [LineAddrWidth-1:0] other;
    apply_reset(2);
    default_settings();
    quiet_traffic();
    line = filter_lines[0];
    alias_line = line ^ LineAddrWidth'(1) ^ (LineAddrWidth'(1) << FilterIndexWidth);
    other = line ^ LineAddrWidth'(1);

    // epoch 0, nothing marked
    filter_cycle(0, 0, line, line, 0);
    expect_drop(0, "fresh fill in its own epoch");
    filter_cycle(0, 0, line, line, 1);
    expect_drop(1, "fill from a later epoch");
    filter_cycle(0, 0, line, line, (longint'(1) << EpochWidth) - 1);
    expect_drop(1, "fill one behind epoch zero");

    // a store is visible from the next cycle
    filter_cycle(0, 1, line, line, 0);
    expect_drop(0, "store in the same cycle");
    filter_cycle(0, 0, line, line, 0);
    expect_drop(1, "store in the fill epoch");
    filter_cycle(0, 0, line, alias_line, 0);
    expect_drop(1, "line with the same hash");
    filter_cycle(0, 0, line, other, 0);
    expect_drop(0, "other line");

    // advance between the store and the check
    filter_cycle(1, 0, line, other, 0);
    filter_cycle(0, 0, line, line, 0);
    expect_drop(1, "store in the fill epoch, one advance later");
    filter_cycle(0, 0, line, line, 1);
    expect_drop(0, "fill read after the store");
    filter_cycle(0, 0, line, other, 0);
    expect_drop(0, "other line one epoch behind");

    // a store in the cycle of an advance lands in the new epoch
    filter_cycle(1, 1, other, other, 1);
    expect_drop(0, "store in the advance cycle, same cycle check");
    filter_cycle(0, 0, line, other, 1);
    expect_drop(1, "store in the advance cycle, fill of that epoch");
    filter_cycle(0, 0, line, other, 2);
    expect_drop(1, "store in the advance cycle, fill of the next epoch");
    cover_mark_across_advance++;

    // two advances retire a store
    filter_cycle(0, 0, line, line, 1);
    expect_drop(0, "store two epochs back, fill one behind");
    filter_cycle(0, 0, line, line, 0);
    expect_drop(1, "fill two epochs old");
    filter_cycle(1, 0, line, line, 2);
    filter_cycle(0, 0, line, other, 2);
    expect_drop(1, "store of the advance cycle still in the previous filter");
    filter_cycle(0, 0, line, other, 3);
    expect_drop(0, "fill after the store");
    filter_cycle(1, 0, line, other, 3);
    filter_cycle(0, 0, line, other, 3);
    expect_drop(0, "store rotated out");

    // reset clears both filters
    filter_cycle(0, 1, line, line, 4);
    filter_cycle(0, 0, line, line, 4);
    expect_drop(1, "store before the reset");
    apply_reset(2);
    idle_filter_inputs();
    filter_cycle(0, 0, line, line, 0);
    expect_drop(0, "filters after a reset");
  endtask

  // random traffic over a pool that never overflows a monitor set
  task automatic random_phase(int cycles, int sets_used, int pool_epoch_length);
    logic [RegionAddrWidth-1:0] pool[$];
    int group_base[$];
    int group_size[$];
    int chosen_sets[$];
    while (chosen_sets.size() < sets_used) begin
      int set;
      bit taken;
      set   = $urandom_range(MonitorSets - 1);
      taken = 1'b0;
      foreach (chosen_sets[i]) if (chosen_sets[i] == set) taken = 1'b1;
      if (!taken) chosen_sets.push_back(set);
    end
    foreach (chosen_sets[i]) begin
      int set;
      set = chosen_sets[i];
      for (int m = 0; m < set_members[set].size(); m++) pool.push_back(set_members[set][m]);
      for (int m = set_members[set].size(); m < MonitorWays; m++)
      pool.push_back(region_in_set(set));
    end
    foreach (pool[i]) begin
      int size;
      case ($urandom_range(
          6
      ))
        0, 1, 2: size = 1;
        3, 4: size = 2;
        5: size = 3;
        default: size = Cfg.NumSm;
      endcase
      group_base.push_back($urandom_range(Cfg.NumSm - 1));
      group_size.push_back(size);
    end

    epoch_length   = 32'(pool_epoch_length);
    filter_random  = 1'b1;
    freeze_percent = $urandom_range(1) ? 0 : 15;
    hold_percent   = $urandom_range(1) ? 0 : 20;
    lookup_percent = $urandom_range(1) ? 100 : 70;
    repeat (cycles) begin
      while (pending.size() < 4) begin
        int pick;
        lookup_t op;
        pick = $urandom_range(pool.size() - 1);
        op = make_op(
            pool[pick],
            (group_base[pick] + $urandom_range(
                group_size[pick] - 1
            )) % Cfg.NumSm,
            $urandom_range(
                99) < 85
        );
        pending.push_back(op);
      end
      if ($urandom_range(999) < 5) begin
        int roll;
        roll = $urandom_range(99);
        if (roll < 60) policy = 2'd0;
        else if (roll < 80) policy = 2'd1;
        else policy = 2'd2;
      end
      if ($urandom_range(999) < 5) begin
        case ($urandom_range(
            7
        ))
          0: threshold = 6'd0;
          1: threshold = 6'd1;
          2, 3: threshold = 6'd2;
          4: threshold = 6'd3;
          5: threshold = 6'(Cfg.NumSm);
          6: threshold = 6'd63;
          default: threshold = 6'd4;
        endcase
      end
      if ($urandom_range(999) < 4) begin
        int w;
        w = $urandom_range(ForcedWindows - 1);
        forced_enable[w] = $urandom_range(2) == 0;
        forced_mode[w] = line_mode_e'($urandom_range(1));
        forced_base[w] = pool[$urandom_range(pool.size()-1)] ^ RegionAddrWidth'($urandom_range(3));
        case ($urandom_range(
            5
        ))
          0: forced_size[w] = 6'd12;
          1: forced_size[w] = 6'd48;
          2: forced_size[w] = 6'd13;
          default: forced_size[w] = 6'(12 + $urandom_range(36));
        endcase
      end
      if ($urandom_range(999) < 3) begin
        case ($urandom_range(
            4
        ))
          0: epoch_length = 32'd1;
          1: epoch_length = 32'd2;
          2: epoch_length = 32'd7;
          3: epoch_length = 32'd60;
          default: epoch_length = 32'd250;
        endcase
      end
      step();
    end
    drain();
  endtask

  task automatic random_phases(int count);
    for (int phase = 0; phase < count; phase++) begin
      int sets_used;
      int length;
      case (phase % 4)
        0: sets_used = 1;
        1: sets_used = 3;
        2: sets_used = 12;
        default: sets_used = 40;
      endcase
      case ($urandom_range(
          5
      ))
        0: length = 1;
        1: length = 3;
        2: length = 11;
        3: length = 40;
        default: length = 150;
      endcase
      random_phase(1500 + $urandom_range(1500), sets_used, length);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    lookup_line = '0;
    t2_move = 1'b0;
    advance = 1'b0;
    update_valid = 1'b0;
    update_sm = '0;
    epoch_advance = 1'b0;
    epoch = '0;
    mark_valid = 1'b0;
    mark_line = '0;
    check_line = '0;
    check_epoch = '0;
    for (int w = 0; w < ForcedWindows; w++) cover_window[w] = 0;
    for (int i = 0; i < FilterLines; i++) filter_lines[i] = LineAddrWidth'({$urandom, $urandom});
    default_settings();
    clear_models();
    idle_filter_inputs();

    directed_monitor_rules();
    directed_short_epochs();
    directed_windows();
    directed_forwarding();
    directed_overflow();
    directed_filters();

    apply_reset(3);
    default_settings();
    random_phases(12);

    // reset in the middle of traffic, then a lookup in the first cycle it is allowed
    fork
      random_phase(600, 12, 5);
      begin
        repeat (300) @(posedge clk);
        #2 rst_n = 1'b0;
      end
    join_any
    disable fork;
    apply_reset(2);
    quiet_traffic();
    begin
      logic [RegionAddrWidth-1:0] region;
      region = region_in_set(3);
      repeat (8) touch(region, 1);
    end
    drain();
    random_phases(4);

    expect_true(cover_exclusive > 0 && cover_inclusive > 0, "monitor modes not both seen");
    expect_true(cover_skipped > 0 && cover_became_exclusive > 0 && cover_became_inclusive > 0,
                "evaluation cases not reached");
    expect_true(cover_count_cleared > 0 && cover_threshold_zero > 0, "threshold cases not reached");
    expect_true(cover_same_region_behind > 0 && cover_new_epoch_behind > 0,
                "back-to-back cases not reached");
    expect_true(cover_policy_forced > 0 && cover_epoch_length_one > 0,
                "policy or short epochs not reached");
    for (int w = 0; w < ForcedWindows; w++) begin
      expect_true(cover_window[w] > 0, $sformatf("window %0d never decided a mode", w));
    end
    expect_true(cover_evicted_behind > 0, "eviction by the op ahead not reached");
    expect_true(cover_first_lookup > 0, "no lookup in the first cycle after the walk");
    expect_true(cover_directed_hold > 0, "no directed hold");
    expect_true(
        cover_drop_age > 0 && cover_drop_mark > 0 && cover_drop_alias > 0 &&
                cover_keep > 0 && cover_mark_across_advance > 0,
        "filter cases not reached");

    $display("tb_share: %0d checks, modes %0d exclusive %0d inclusive, %0d windowed, %0d by policy",
             checks, cover_exclusive, cover_inclusive,
             cover_window[0] + cover_window[1] + cover_window[2] + cover_window[3],
             cover_policy_forced);
    $display("tb_share: %0d skipped epochs, %0d to exclusive, %0d to inclusive, %0d cleared counts",
             cover_skipped, cover_became_exclusive, cover_became_inclusive, cover_count_cleared);
    $display("tb_share: %0d same region behind, %0d evicted by the op ahead",
             cover_same_region_behind, cover_evicted_behind);
    $display("tb_share: filter %0d age drops, %0d store drops, %0d alias drops, %0d kept",
             cover_drop_age, cover_drop_mark, cover_drop_alias, cover_keep);
    if (errors == 0) $display("tb_share: PASS");
    else $display("tb_share: FAIL");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
