module bxw_share
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned ThresholdWidth = 6,
    localparam int unsigned EpochLengthWidth = 32,
    localparam int unsigned WindowSizeWidth = 6
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // lookups in step with the tag pipeline
    input  logic                           lookup_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the tag pipeline passes its line address, and only the region bits select an entry
    input  logic       [LineAddrWidth-1:0] lookup_line_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           t2_move_i,
    input  logic                           advance_i,
    output line_mode_e                     mode_o,
    input  logic                           update_valid_i,
    input  logic       [    SmIdWidth-1:0] update_sm_i,
    output logic                           init_done_o,

    // settings
    input logic       [                 1:0] policy_i,
    input logic       [  ThresholdWidth-1:0] threshold_i,
    input logic       [EpochLengthWidth-1:0] epoch_length_i,
    input logic                              forced_enable_i[ForcedWindows],
    input line_mode_e                        forced_mode_i  [ForcedWindows],
    input logic       [ RegionAddrWidth-1:0] forced_base_i  [ForcedWindows],
    input logic       [ WindowSizeWidth-1:0] forced_size_i  [ForcedWindows],

    // victim write filters
    input  logic                     epoch_advance_i,
    input  logic [   EpochWidth-1:0] epoch_i,
    input  logic                     mark_valid_i,
    input  logic [LineAddrWidth-1:0] mark_line_i,
    input  logic [LineAddrWidth-1:0] check_line_i,
    input  logic [   EpochWidth-1:0] check_epoch_i,
    output logic                     check_drop_o
);

  localparam int unsigned Ways = Cfg.MonitorWays;
  localparam int unsigned Sets = Cfg.MonitorEntries / Cfg.MonitorWays;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned RegionTagWidth = RegionAddrWidth - SetWidth;
  localparam int unsigned RegionShift = LineAddrWidth - RegionAddrWidth;
  localparam int unsigned MonitorEpochWidth = 32;
  localparam int unsigned CountWidth = 2;
  localparam int unsigned DegreeWidth = $clog2(Cfg.NumSm + 1);
  localparam int unsigned MinWindowLog = $clog2(RegionBytes);
  localparam int unsigned MaxWindowLog = AddrWidth;
  localparam logic [CountWidth-1:0] CountExclusive = 2'd2;

  typedef enum logic [1:0] {
    PolicyAdaptive  = 2'd0,
    PolicyInclusive = 2'd1,
    PolicyExclusive = 2'd2
  } policy_e;

  // monitor epochs since the entry was last written, older ones saturate
  typedef enum logic [1:0] {
    AgeCurrent = 2'd0,
    AgeOne     = 2'd1,
    AgeTwo     = 2'd2,
    AgeOlder   = 2'd3
  } age_e;

  typedef struct packed {
    logic                         valid;
    logic [RegionTagWidth-1:0]    tag;
    logic [Cfg.NumSm-1:0]         present;
    logic [DegreeWidth-1:0]       degree;
    logic [CountWidth-1:0]        low_count;
    line_mode_e                   mode;
    logic [MonitorEpochWidth-1:0] epoch;
  } entry_t;

  typedef struct packed {
    logic [WayWidth-1:0] next_victim;
    entry_t [Ways-1:0]   ways;
  } set_word_t;

  localparam int unsigned WordWidth = $bits(set_word_t);

  function automatic logic [SetWidth-1:0] set_of(logic [RegionAddrWidth-1:0] region);
    logic [SetWidth-1:0] folded;
    folded = '0;
    for (int unsigned bit_index = 0; bit_index < RegionAddrWidth; bit_index++) begin
      folded[bit_index%SetWidth] ^= region[bit_index];
    end
    return folded;
  endfunction

  function automatic age_e age_of(
      logic [MonitorEpochWidth-1:0] written, logic [MonitorEpochWidth-1:0] now,
      logic [MonitorEpochWidth-1:0] one_before, logic [MonitorEpochWidth-1:0] two_before);
    if (written == now) return AgeCurrent;
    if (written == one_before) return AgeOne;
    if (written == two_before) return AgeTwo;
    return AgeOlder;
  endfunction

  // the finished epoch has the entry's degree, every skipped one degree zero
  function automatic entry_t evaluate(entry_t entry, age_e age,
                                      logic [ThresholdWidth-1:0] threshold);
    entry_t result;
    logic [CountWidth-1:0] count;
    line_mode_e mode;
    result = entry;
    count  = entry.low_count;
    mode   = entry.mode;
    if (age != AgeCurrent) begin
      if (ThresholdWidth'(entry.degree) >= threshold) begin
        mode  = ModeInclusive;
        count = '0;
      end else if (entry.degree <= DegreeWidth'(1)) begin
        count = (count >= CountExclusive) ? CountExclusive : count + 1'b1;
      end else begin
        count = '0;
      end
      // skipped epochs
      if (age != AgeOne) begin
        if (threshold == '0) begin
          mode  = ModeInclusive;
          count = '0;
        end else if (age == AgeTwo && count == '0) begin
          count = CountWidth'(1);
        end else begin
          count = CountExclusive;
        end
      end
      if (count == CountExclusive) begin
        mode = ModeExclusive;
      end
      result.present = '0;
      result.degree  = '0;
    end
    result.low_count = count;
    result.mode = mode;
    return result;
  endfunction

  logic                               init_done_q;
  logic       [         SetWidth-1:0] init_set_q;

  logic                               epoch_first_q;
  logic       [ EpochLengthWidth-1:0] epoch_elapsed_q;
  logic       [ EpochLengthWidth-1:0] epoch_length_q;
  logic       [ EpochLengthWidth-1:0] epoch_active_length;
  logic                               epoch_ends;
  logic       [MonitorEpochWidth-1:0] epoch_q;
  logic       [MonitorEpochWidth-1:0] epoch_one_before_q;
  logic       [MonitorEpochWidth-1:0] epoch_two_before_q;

  logic       [  RegionAddrWidth-1:0] lookup_region;
  logic       [         SetWidth-1:0] lookup_set;
  logic                               ram_we;
  logic       [         SetWidth-1:0] ram_waddr;
  logic       [        WordWidth-1:0] ram_wdata;
  logic       [        WordWidth-1:0] ram_rdata;

  logic                               t2_valid_q;
  logic       [  RegionAddrWidth-1:0] t2_region_q;
  logic                               t2_saved_q;
  set_word_t                          t2_saved_word_q;
  logic       [         SetWidth-1:0] t2_set;
  logic       [   RegionTagWidth-1:0] t2_tag;
  set_word_t                          t2_base_word;
  set_word_t                          t2_word;
  logic       [             Ways-1:0] t2_match;
  age_e                               t2_age                 [         Ways];
  logic                               t2_hit;
  logic       [         WayWidth-1:0] t2_hit_way;
  logic                               t2_same_set_ahead;
  logic                               t2_same_region_ahead;
  age_e                               t2_ahead_age;

  logic                               t3_valid_q;
  logic       [  RegionAddrWidth-1:0] t3_region_q;
  logic       [         SetWidth-1:0] t3_set_q;
  logic       [MonitorEpochWidth-1:0] t3_epoch_q;
  set_word_t                          t3_word_q;
  logic                               t3_hit_q;
  logic       [         WayWidth-1:0] t3_hit_way_q;
  entry_t                             t3_hit_entry_q;
  age_e                               t3_hit_age_q;
  logic                               t3_same_set_ahead_q;
  logic                               t3_same_region_ahead_q;
  age_e                               t3_ahead_age_q;

  logic                               ahead_written;
  logic                               from_ahead;
  logic                               evicted_by_ahead;
  logic                               t3_hit;
  set_word_t                          t3_base_word;
  entry_t                             t3_old_entry;
  age_e                               t3_age;
  entry_t                             t3_evaluated;
  line_mode_e                         monitor_mode;
  logic       [         WayWidth-1:0] t3_victim_way;
  logic       [         WayWidth-1:0] t3_way;
  entry_t                             t3_new_entry;
  set_word_t                          t3_new_word;

  logic       [  RegionAddrWidth-1:0] window_compared        [ForcedWindows];
  logic       [    ForcedWindows-1:0] window_hit;
  logic       [        Cfg.NumSm-1:0] update_bit;
  line_mode_e                         window_mode;

  logic                               t4_we_q;
  logic       [         SetWidth-1:0] t4_set_q;
  logic       [         WayWidth-1:0] t4_way_q;
  entry_t                             t4_entry_q;
  set_word_t                          t4_word_q;

  logic                               written_valid_q;
  logic       [         SetWidth-1:0] written_set_q;
  set_word_t                          written_word_q;

  // monitor ram walk after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_set_q  <= '0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == SetWidth'(Sets - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // monitor epoch counter, each epoch takes its length in its first cycle
  assign epoch_active_length = epoch_first_q ? epoch_length_i : epoch_length_q;
  assign epoch_ends = epoch_elapsed_q == epoch_active_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_first_q <= 1'b1;
      epoch_elapsed_q <= EpochLengthWidth'(1);
      epoch_length_q <= EpochLengthWidth'(1);
      epoch_q <= '0;
      epoch_one_before_q <= '1;
      epoch_two_before_q <= {{(MonitorEpochWidth - 1) {1'b1}}, 1'b0};
    end else begin
      epoch_first_q <= epoch_ends;
      if (epoch_first_q) begin
        epoch_length_q <= epoch_length_i;
      end
      if (epoch_ends) begin
        epoch_elapsed_q <= EpochLengthWidth'(1);
        epoch_q <= epoch_q + 1'b1;
        epoch_one_before_q <= epoch_q;
        epoch_two_before_q <= epoch_one_before_q;
      end else begin
        epoch_elapsed_q <= epoch_elapsed_q + 1'b1;
      end
    end
  end

  // monitor ram, read at T1 and written at T4
  assign lookup_region = lookup_line_i[LineAddrWidth-1:RegionShift];
  assign lookup_set = set_of(lookup_region);
  assign ram_we = !init_done_q || t4_we_q;
  assign ram_waddr = init_done_q ? t4_set_q : init_set_q;
  assign ram_wdata = init_done_q ? WordWidth'(t4_word_q) : '0;

  bxw_ram_1r1w #(
      .Depth(Sets),
      .Width(WordWidth),
      .Lanes(1)
  ) u_monitor_ram (
      .clk_i    (clk_i),
      .re_i     (lookup_valid_i),
      .raddr_i  (lookup_set),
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
      if (t2_move_i) begin
        t2_valid_q <= lookup_valid_i;
      end
      t2_saved_q <= t2_valid_q && !t2_move_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      t2_region_q <= lookup_region;
    end
    if (!t2_move_i) begin
      t2_saved_word_q <= t2_word;
    end
  end

  // T2 forwarding from registered words
  assign t2_set = set_of(t2_region_q);
  assign t2_tag = t2_region_q[RegionAddrWidth-1:SetWidth];
  assign t2_base_word = t2_saved_q ? t2_saved_word_q : set_word_t'(ram_rdata);

  always_comb begin
    if (t4_we_q && t4_set_q == t2_set) begin
      t2_word = t4_word_q;
    end else if (written_valid_q && written_set_q == t2_set) begin
      t2_word = written_word_q;
    end else begin
      t2_word = t2_base_word;
    end
  end

  // T2 compare and age of every way
  always_comb begin
    t2_hit_way = '0;
    for (int w = 0; w < Ways; w++) begin
      t2_match[w] = t2_word.ways[w].valid && t2_word.ways[w].tag == t2_tag;
      t2_age[w]   = age_of(t2_word.ways[w].epoch, epoch_q, epoch_one_before_q, epoch_two_before_q);
      if (t2_match[w]) begin
        t2_hit_way |= WayWidth'(w);
      end
    end
  end

  assign t2_hit = |t2_match;

  // the op now in T3 writes its set while this op is in T3
  assign t2_same_set_ahead = t3_valid_q && t3_set_q == t2_set;
  assign t2_same_region_ahead = t3_valid_q && t3_region_q == t2_region_q;
  assign t2_ahead_age = age_of(t3_epoch_q, epoch_q, epoch_one_before_q, epoch_two_before_q);

  // stage T3 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
    end else if (advance_i) begin
      t3_valid_q <= t2_valid_q && t2_move_i;
    end
  end

  // the region selects mode_o through the windows, so it is reset to keep the
  // output known from power-up even while T3 is empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_region_q <= '0;
    end else if (t2_move_i && t2_valid_q) begin
      t3_region_q <= t2_region_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_move_i) begin
      t3_set_q <= t2_set;
      t3_epoch_q <= epoch_q;
      t3_word_q <= t2_word;
      t3_hit_q <= t2_hit;
      t3_hit_way_q <= t2_hit_way;
      t3_hit_entry_q <= t2_word.ways[t2_hit_way];
      t3_hit_age_q <= t2_age[t2_hit_way];
      t3_same_set_ahead_q <= t2_same_set_ahead;
      t3_same_region_ahead_q <= t2_same_region_ahead;
      t3_ahead_age_q <= t2_ahead_age;
    end
  end

  // T3 correction for the op now in T4, which wrote the set after the T2 compare
  assign ahead_written = t3_same_set_ahead_q && t4_we_q;
  assign from_ahead = ahead_written && t3_same_region_ahead_q;
  assign evicted_by_ahead = ahead_written && !t3_same_region_ahead_q && t3_hit_q &&
                            t4_way_q == t3_hit_way_q;
  assign t3_hit = from_ahead || (t3_hit_q && !evicted_by_ahead);
  assign t3_base_word = ahead_written ? t4_word_q : t3_word_q;
  assign t3_old_entry = from_ahead ? t4_entry_q : t3_hit_entry_q;
  assign t3_age = from_ahead ? t3_ahead_age_q : t3_hit_age_q;
  assign t3_evaluated = evaluate(t3_old_entry, t3_age, threshold_i);
  assign monitor_mode = t3_hit ? t3_evaluated.mode : ModeInclusive;

  // forced windows, lowest index first
  for (genvar w = 0; w < ForcedWindows; w++) begin : gen_window
    assign window_compared[w] = {RegionAddrWidth{1'b1}} <<
        (forced_size_i[w] - WindowSizeWidth'(MinWindowLog));
    assign window_hit[w] = forced_enable_i[w] &&
        ((t3_region_q ^ forced_base_i[w]) & window_compared[w]) == '0;
  end

  always_comb begin
    window_mode = ModeInclusive;
    for (int w = ForcedWindows - 1; w >= 0; w--) begin
      if (window_hit[w]) window_mode = forced_mode_i[w];
    end
  end

  always_comb begin
    if (|window_hit) begin
      mode_o = window_mode;
    end else begin
      unique case (policy_i)
        PolicyInclusive: mode_o = ModeInclusive;
        PolicyExclusive: mode_o = ModeExclusive;
        default: mode_o = monitor_mode;
      endcase
    end
  end

  // T3 update, a miss takes the round-robin way of its set. Entries are never
  // invalidated after the walk, so the pointer fills the invalid ways first.
  assign t3_victim_way = t3_base_word.next_victim;

  assign update_bit = Cfg.NumSm'(1) << update_sm_i;
  assign t3_way = t3_hit ? (from_ahead ? t4_way_q : t3_hit_way_q) : t3_victim_way;

  // the degree counts a presence bit in the cycle that sets it, so T2 never counts the bitmap
  always_comb begin
    if (t3_hit) begin
      t3_new_entry = t3_evaluated;
    end else begin
      t3_new_entry = '0;
      t3_new_entry.mode = ModeInclusive;
    end
    t3_new_entry.valid = 1'b1;
    t3_new_entry.tag   = t3_region_q[RegionAddrWidth-1:SetWidth];
    if (!(|(t3_new_entry.present & update_bit))) begin
      t3_new_entry.degree = t3_new_entry.degree + 1'b1;
    end
    t3_new_entry.present = t3_new_entry.present | update_bit;
    t3_new_entry.epoch = t3_epoch_q;

    t3_new_word = t3_base_word;
    t3_new_word.ways[t3_way] = t3_new_entry;
    if (!t3_hit) begin
      t3_new_word.next_victim = t3_victim_way + 1'b1;
    end
  end

  // stage T4 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_we_q  <= 1'b0;
      t4_set_q <= '0;
      t4_way_q <= '0;
    end else if (advance_i) begin
      t4_we_q  <= update_valid_i;
      t4_set_q <= t3_set_q;
      t4_way_q <= t3_way;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      t4_entry_q <= t3_new_entry;
      t4_word_q  <= t3_new_word;
    end
  end

  // word written last cycle, missed by a read on the same edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
      written_set_q   <= '0;
    end else begin
      written_valid_q <= t4_we_q;
      written_set_q   <= t4_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t4_we_q) begin
      written_word_q <= t4_word_q;
    end
  end

  bxw_share_filter #(
      .Cfg(Cfg)
  ) u_filter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_advance_i(epoch_advance_i),
      .epoch_i        (epoch_i),
      .mark_valid_i   (mark_valid_i),
      .mark_line_i    (mark_line_i),
      .check_line_i   (check_line_i),
      .check_epoch_i  (check_epoch_i),
      .check_drop_o   (check_drop_o)
  );

`ifndef SYNTHESIS
  function automatic logic [DegreeWidth-1:0] degree_of(logic [Cfg.NumSm-1:0] present);
    logic [DegreeWidth-1:0] degree;
    degree = '0;
    for (int unsigned sm = 0; sm < Cfg.NumSm; sm++) begin
      degree += DegreeWidth'(present[sm]);
    end
    return degree;
  endfunction

  function automatic logic tags_unique(entry_t [Ways-1:0] ways);
    for (int first = 0; first < Ways; first++) begin
      for (int second = first + 1; second < Ways; second++) begin
        if (ways[first].valid && ways[second].valid && ways[first].tag == ways[second].tag) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // stage timing of the tag pipeline
  no_lookup_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> init_done_o)
  else $error("bxw_share: lookup before the monitor walk ended");

  lookup_only_on_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> t2_move_i)
  else $error("bxw_share: lookup while T2 does not move");

  move_only_on_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_move_i |-> advance_i)
  else $error("bxw_share: T2 moves while the pipeline is frozen");

  update_only_from_t3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_i |-> t3_valid_q && advance_i)
  else $error("bxw_share: update without an op leaving T3");

  update_sm_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_i |-> 32'(update_sm_i) < Cfg.NumSm)
  else $error("bxw_share: update from SM %0d", $sampled(update_sm_i));

  mode_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t3_valid_q |-> !$isunknown(mode_o))
  else $error("bxw_share: mode unknown for the op in T3");

  init_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o)
  else $error("bxw_share: walk restarted without a reset");

  // settings as the register file delivers them
  policy_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) policy_i != 2'd3)
  else $error("bxw_share: policy 3 is not defined");

  epoch_length_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_length_i != '0)
  else $error("bxw_share: epoch length zero reached the monitor");

  for (genvar w = 0; w < ForcedWindows; w++) begin : gen_window_checks
    window_size_clamped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      forced_size_i[w] >= WindowSizeWidth'(MinWindowLog) &&
      forced_size_i[w] <= WindowSizeWidth'(MaxWindowLog))
    else $error("bxw_share: window %0d size %0d not clamped", w, $sampled(forced_size_i[w]));
  end

  // written entries
  low_count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t4_we_q |-> t4_entry_q.low_count <= CountExclusive)
  else $error("bxw_share: low-sharing count above two");

  full_count_is_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t4_we_q && t4_entry_q.low_count == CountExclusive |-> t4_entry_q.mode == ModeExclusive)
  else $error("bxw_share: count of two on an inclusive region");

  written_degree_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t4_we_q |-> t4_entry_q.degree == degree_of(
      t4_entry_q.present
  ))
  else $error("bxw_share: stored degree differs from the bitmap");

  written_entry_in_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t4_we_q |-> t4_word_q.ways[t4_way_q] == t4_entry_q)
  else $error("bxw_share: T4 entry and word disagree");

  regions_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t4_we_q |-> tags_unique(t4_word_q.ways))
  else $error("bxw_share: region held twice in set %0d", $sampled(t4_set_q));

  epoch_steps_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_q != $past(
      epoch_q
  ) |-> epoch_q == $past(
      epoch_q
  ) + 1'b1)
  else $error("bxw_share: monitor epoch skipped");

  initial begin
    assert (Sets == (1 << SetWidth) && Ways == (1 << WayWidth))
    else $error("bxw_share: monitor sets and ways must be powers of two");
    assert (Cfg.NumSm <= MaxSm)
    else $error("bxw_share: more SMs than the update port can name");
  end
`endif

endmodule
