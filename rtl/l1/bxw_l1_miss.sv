module bxw_l1_miss
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type rsp_t = bxw_pkg::rsp_t,
    localparam int unsigned Entries = Cfg.MissEntries,
    localparam int unsigned SlicePorts = Cfg.SlicePorts,
    localparam int unsigned Ways = Cfg.Ways
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // lookup at p1
    input  miss_lookup_t                      lookup_i,
    output logic                              merge_found_o,
    output logic         [MaxMissIdWidth-1:0] merge_index_o,
    output logic         [          Ways-1:0] locked_ways_o,

    // marks at p1
    input logic                     mark_line_valid_i,
    input logic [LineAddrWidth-1:0] mark_line_i,
    input logic                     mark_all_i,

    // allocation and merge at p2
    input  logic                             alloc_valid_i,
    input  miss_alloc_t                      alloc_i,
    output logic        [MaxMissIdWidth-1:0] alloc_index_o,
    input  logic                             merge_valid_i,
    input  logic        [MaxMissIdWidth-1:0] merge_index_i,
    input  logic        [   ReqTagWidth-1:0] merge_tag_i,

    // read responses from the ports
    input  logic                  fill_valid_i[SlicePorts],
    input  rsp_t                  fill_i      [SlicePorts],
    output logic                  fill_ready_o[SlicePorts],
    input  logic [EpochWidth-1:0] epoch_i     [SlicePorts],

    // read responses as the slice ports take them from the slices
    input logic                   read_seen_i    [SlicePorts],
    input logic [ReqTagWidth-1:0] read_seen_tag_i[SlicePorts],

    // bank write of a fill, granted in the same cycle
    output bank_write_t fill_write_o,
    input  logic        fill_grant_i,
    output install_t    install_o,
    output logic        fill_starved_o,

    // answers to merged loads
    output logic    answer_valid_o,
    output answer_t answer_o,
    input  logic    answer_ready_i,
    output logic    free_o
);

  localparam int unsigned MissIdWidth = $clog2(Entries);
  localparam int unsigned SetWidth = l1_set_width(Cfg);
  localparam int unsigned WayWidth = l1_way_width(Cfg);
  localparam int unsigned Loads = Cfg.MergedLoads;
  localparam int unsigned LoadIdWidth = $clog2(Loads);
  localparam int unsigned LoadCountWidth = $clog2(Loads + 1);
  localparam int unsigned Slots = Cfg.FillEntries;
  localparam int unsigned SlotIdWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned PortIdWidth = (SlicePorts > 1) ? $clog2(SlicePorts) : 1;
  localparam int unsigned WaitWidth = $clog2(Cfg.FillWaitLimit + 1);

  function automatic logic [SlotIdWidth-1:0] next_slot(logic [SlotIdWidth-1:0] slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  // entry state
  logic    [       Entries-1:0] live_q;
  logic    [       Entries-1:0] marked_q;
  logic    [       Entries-1:0] install_q;
  logic    [       Entries-1:0] arrived_q;
  logic    [       Entries-1:0] responded_q;
  logic    [LoadCountWidth-1:0] count_q          [Entries];
  logic    [ LineAddrWidth-1:0] line_q           [Entries];
  logic    [SectorIdxWidth-1:0] sector_q         [Entries];
  logic    [      SetWidth-1:0] set_q            [Entries];
  logic    [      WayWidth-1:0] way_q            [Entries];
  logic    [  SliceIdWidth-1:0] slice_q          [Entries];
  logic    [   ReqTagWidth-1:0] load_tag_q       [Entries] [Loads];

  // per-entry events
  logic    [       Entries-1:0] alloc_here;
  logic    [       Entries-1:0] merge_here;
  logic    [       Entries-1:0] arrive_here;
  logic    [       Entries-1:0] respond_here;
  logic    [       Entries-1:0] free_here;
  logic    [       Entries-1:0] mark_here;
  logic    [       Entries-1:0] older_here;
  logic    [       Entries-1:0] mergeable;
  logic    [       Entries-1:0] locks_set;

  logic    [   MissIdWidth-1:0] alloc_index;
  logic                         alloc_free;
  logic                         alloc_marked;
  logic                         alloc_mergeable;
  logic    [   MissIdWidth-1:0] merge_index;
  logic    [   MissIdWidth-1:0] found_index;

  // fill buffer slots
  logic    [         Slots-1:0] slot_valid_q;
  logic    [         Slots-1:0] slot_installed_q;
  logic    [         Slots-1:0] slot_answered_q;
  logic    [   MissIdWidth-1:0] slot_entry_q     [  Slots];
  rsp_t                         slot_rsp_q       [  Slots];
  logic    [   PortIdWidth-1:0] slot_port_q      [  Slots];
  logic    [    EpochWidth-1:0] slot_epoch_next_q[  Slots];
  logic    [         Slots-1:0] slot_fresh;
  logic    [   SlotIdWidth-1:0] tail_q;
  logic    [   SlotIdWidth-1:0] head_q;
  logic    [   SlotIdWidth-1:0] install_ptr_q;
  logic    [   SlotIdWidth-1:0] answer_ptr_q;

  // arrival
  logic    [    SlicePorts-1:0] fill_request;
  logic    [    SlicePorts-1:0] fill_grant;
  logic    [   PortIdWidth-1:0] fill_port;
  logic                         fill_room;
  logic                         fill_take;
  rsp_t                         fill_taken;
  logic    [   MissIdWidth-1:0] fill_entry;

  // install
  logic                         install_pending;
  logic    [   MissIdWidth-1:0] install_entry;
  status_e                      install_status;
  logic    [ LineAddrWidth-1:0] install_line;
  logic                         install_wanted;
  logic                         install_mark_now;
  logic                         install_write;
  logic                         install_granted;
  logic                         install_done;
  logic                         hint_fresh;
  logic    [     WaitWidth-1:0] wait_q;

  // answers
  logic                         answer_pending;
  logic    [   MissIdWidth-1:0] answer_entry;
  logic    [   LoadIdWidth-1:0] answer_load_q;
  logic    [LoadCountWidth-1:0] answer_total;
  logic                         answer_take;
  logic                         answer_last;

  // frees
  logic                         head_done;
  logic    [   MissIdWidth-1:0] head_entry;

  // free entry for the next allocation, lowest index first
  always_comb begin
    alloc_index = '0;
    alloc_free  = 1'b0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!live_q[i]) begin
        alloc_index = MissIdWidth'(i);
        alloc_free  = 1'b1;
      end
    end
  end

  assign alloc_index_o = MaxMissIdWidth'(alloc_index);
  assign merge_index = merge_index_i[MissIdWidth-1:0];
  assign alloc_marked  = alloc_i.marked || mark_all_i || (mark_line_valid_i && mark_line_i == alloc_i.line);

  // A read counts as answered by the slice from the cycle that its port takes
  // the response, which can be well before the fill buffer has room for it,
  // and no load accepted after that may merge into it.
  logic [Entries-1:0][SlicePorts-1:0] responses_of;

  for (genvar port = 0; port < SlicePorts; port++) begin : gen_taken
    for (genvar i = 0; i < Entries; i++) begin : gen_entry
      assign responses_of[i][port] = read_seen_i[port] && tag_class(
          Cfg, read_seen_tag_i[port]
      ) == TagMiss && read_seen_tag_i[port][MissIdWidth-1:0] == MissIdWidth'(i);
    end
  end

  // entries
  for (genvar i = 0; i < Entries; i++) begin : gen_entry
    logic line_match;
    logic lookup_match;
    logic room;

    assign alloc_here[i] = alloc_valid_i && alloc_index == MissIdWidth'(i);
    assign merge_here[i] = merge_valid_i && merge_index == MissIdWidth'(i);
    assign arrive_here[i] = fill_take && fill_entry == MissIdWidth'(i);
    assign respond_here[i] = |responses_of[i];
    assign free_here[i] = head_done && head_entry == MissIdWidth'(i);

    // a newer allocation of the same sector keeps an older fill from installing over it
    assign older_here[i] = alloc_valid_i && alloc_i.line == line_q[i] &&
        alloc_i.sector == sector_q[i];
    assign line_match = mark_line_valid_i && mark_line_i == line_q[i];
    assign mark_here[i] = live_q[i] && (mark_all_i || line_match || older_here[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[i]    <= 1'b0;
        marked_q[i]  <= 1'b0;
        install_q[i] <= 1'b0;
        arrived_q[i] <= 1'b0;
        responded_q[i] <= 1'b0;
        count_q[i]   <= '0;
      end else if (alloc_here[i]) begin
        live_q[i]    <= 1'b1;
        marked_q[i]  <= alloc_marked;
        install_q[i] <= alloc_i.install;
        arrived_q[i] <= 1'b0;
        responded_q[i] <= 1'b0;
        count_q[i]   <= LoadCountWidth'(1);
      end else begin
        if (free_here[i]) begin
          live_q[i] <= 1'b0;
        end
        if (mark_here[i]) begin
          marked_q[i] <= 1'b1;
        end
        if (arrive_here[i]) begin
          arrived_q[i] <= 1'b1;
        end
        if (respond_here[i]) begin
          responded_q[i] <= 1'b1;
        end
        if (merge_here[i]) begin
          count_q[i] <= count_q[i] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here[i]) begin
        line_q[i]        <= alloc_i.line;
        sector_q[i]      <= alloc_i.sector;
        set_q[i]         <= alloc_i.set[SetWidth-1:0];
        way_q[i]         <= alloc_i.way[WayWidth-1:0];
        slice_q[i]       <= alloc_i.slice;
        load_tag_q[i][0] <= alloc_i.tag;
      end
      if (merge_here[i]) begin
        load_tag_q[i][count_q[i][LoadIdWidth-1:0]] <= merge_tag_i;
      end
    end

    // the merge of this cycle takes a load slot as well
    assign room = merge_here[i] ? count_q[i] < LoadCountWidth'(Loads - 1) :
        count_q[i] < LoadCountWidth'(Loads);
    assign lookup_match = line_q[i] == lookup_i.line && sector_q[i] == lookup_i.sector;
    assign mergeable[i] = live_q[i] && !marked_q[i] && install_q[i] && !arrived_q[i] && !responded_q[i] &&
        !older_here[i] && lookup_match && room;
    assign locks_set[i] = live_q[i] && !marked_q[i] && install_q[i] &&
        set_q[i] == lookup_i.set[SetWidth-1:0];
  end

  // lookup: the entry allocated in this cycle is the newest of its sector
  assign alloc_mergeable = alloc_valid_i && alloc_i.install && !alloc_i.marked &&
      alloc_i.line == lookup_i.line && alloc_i.sector == lookup_i.sector;

  // at most one unmarked installing entry per sector, so the match is one-hot
  always_comb begin
    found_index = '0;
    for (int i = 0; i < Entries; i++) begin
      found_index |= mergeable[i] ? MissIdWidth'(i) : '0;
    end
  end

  assign merge_found_o = alloc_mergeable || |mergeable;
  assign merge_index_o = MaxMissIdWidth'(alloc_mergeable ? alloc_index : found_index);

  always_comb begin
    locked_ways_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (locks_set[i]) begin
        locked_ways_o[way_q[i]] = 1'b1;
      end
    end
    if (alloc_valid_i && alloc_i.install && !alloc_i.marked &&
        alloc_i.set[SetWidth-1:0] == lookup_i.set[SetWidth-1:0]) begin
      locked_ways_o[alloc_i.way[WayWidth-1:0]] = 1'b1;
    end
  end

  // arrival: one response per cycle, round-robin over the ports
  for (genvar port = 0; port < SlicePorts; port++) begin : gen_port
    assign fill_request[port] = fill_valid_i[port];
    assign fill_ready_o[port] = fill_room && fill_grant[port];
  end

  bxw_rr_arb #(
      .Requesters(SlicePorts)
  ) u_fill_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (fill_request),
      .grant_o      (fill_grant),
      .grant_index_o(fill_port),
      .advance_i    (fill_take)
  );

  assign fill_room  = !slot_valid_q[tail_q];
  assign fill_take  = fill_room && |fill_request;
  assign fill_taken = fill_i[fill_port];
  assign fill_entry = fill_taken.tag[MissIdWidth-1:0];

  // The buffer is a ring. The install pointer and the answer pointer walk it
  // in arrival order on their own, and a slot frees at the head once both
  // have passed it. A fill that arrives while the loads of an earlier one are
  // still being answered may write its bank first, but its own answers start
  // only after the last answer of the earlier fill has been taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q     <= '0;
      slot_installed_q <= '0;
      slot_answered_q  <= '0;
      tail_q           <= '0;
      head_q           <= '0;
      install_ptr_q    <= '0;
      answer_ptr_q     <= '0;
      answer_load_q    <= '0;
    end else begin
      if (fill_take) begin
        slot_valid_q[tail_q]     <= 1'b1;
        slot_installed_q[tail_q] <= 1'b0;
        slot_answered_q[tail_q]  <= 1'b0;
        tail_q                   <= next_slot(tail_q);
      end
      if (install_done) begin
        slot_installed_q[install_ptr_q] <= 1'b1;
        install_ptr_q                   <= next_slot(install_ptr_q);
      end
      if (answer_take) begin
        if (answer_last) begin
          slot_answered_q[answer_ptr_q] <= 1'b1;
          answer_ptr_q                  <= next_slot(answer_ptr_q);
          answer_load_q                 <= '0;
        end else begin
          answer_load_q <= answer_load_q + 1'b1;
        end
      end
      if (head_done) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= next_slot(head_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_take) begin
      slot_entry_q[tail_q]      <= fill_entry;
      slot_rsp_q[tail_q]        <= fill_taken;
      slot_port_q[tail_q]       <= fill_port;
      slot_epoch_next_q[tail_q] <= fill_taken.epoch + 1'b1;
    end
  end

  // install, in arrival order
  assign install_pending = slot_valid_q[install_ptr_q] && !slot_installed_q[install_ptr_q];
  assign install_entry = slot_entry_q[install_ptr_q];
  assign install_status = slot_rsp_q[install_ptr_q].status;
  assign install_line = line_q[install_entry];
  assign install_wanted = install_q[install_entry] && !marked_q[install_entry] &&
      install_status == StatusOk;

  // a mark in this cycle wins over the install, so it also gates the bank write
  assign install_mark_now = mark_all_i || (mark_line_valid_i && mark_line_i == install_line) ||
      older_here[install_entry];
  assign install_write = install_pending && install_wanted && !install_mark_now;
  assign install_granted = install_write && fill_grant_i;
  assign install_done = install_pending && (!install_write || fill_grant_i);

  assign fill_write_o.valid = install_write;
  assign fill_write_o.addr.set = MaxL1SetWidth'(set_q[install_entry]);
  assign fill_write_o.addr.way = MaxL1WayWidth'(way_q[install_entry]);
  assign fill_write_o.addr.sector = sector_q[install_entry];
  assign fill_write_o.mask = '1;
  assign fill_write_o.data = slot_rsp_q[install_ptr_q].data;

  // a hint older than the epoch before the current one installs untracked
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_fresh
    logic [EpochWidth-1:0] current;

    assign current = epoch_i[slot_port_q[slot]];
    assign slot_fresh[slot] = current == slot_rsp_q[slot].epoch || current == slot_epoch_next_q[slot];
  end

  assign hint_fresh = slot_fresh[install_ptr_q];

  assign install_o.valid = install_granted;
  assign install_o.set = MaxL1SetWidth'(set_q[install_entry]);
  assign install_o.way = MaxL1WayWidth'(way_q[install_entry]);
  assign install_o.sector = sector_q[install_entry];
  assign install_o.epoch = slot_rsp_q[install_ptr_q].epoch[HintEpochWidth-1:0];

  always_comb begin
    if (slot_rsp_q[install_ptr_q].tracked) begin
      install_o.state = SectorTracked;
    end else if (slot_rsp_q[install_ptr_q].hint && hint_fresh) begin
      install_o.state = SectorHinted;
    end else begin
      install_o.state = SectorUntracked;
    end
  end

  // The starved flag stays high from the FillWaitLimit-th cycle without a
  // grant until the grant. A single cycle of hold can fall on the cycle in
  // which intake already holds the operation behind a store, and a stream of
  // stores to the fill's bank then keeps the bank busy for as long as it lasts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!install_write || fill_grant_i) begin
      wait_q <= '0;
    end else if (!fill_starved_o) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign fill_starved_o = install_write && !fill_grant_i &&
      wait_q == WaitWidth'(Cfg.FillWaitLimit - 1);

  // answers, one load per cycle, in arrival order
  assign answer_pending = slot_valid_q[answer_ptr_q] && !slot_answered_q[answer_ptr_q];
  assign answer_entry = slot_entry_q[answer_ptr_q];
  assign answer_total = count_q[answer_entry] + LoadCountWidth'(merge_here[answer_entry]);
  assign answer_last = LoadCountWidth'(answer_load_q) + 1'b1 == answer_total;
  assign answer_take = answer_valid_o && answer_ready_i;

  assign answer_valid_o = answer_pending;
  assign answer_o.tag = load_tag_q[answer_entry][answer_load_q];
  assign answer_o.status = slot_rsp_q[answer_ptr_q].status;
  assign answer_o.data = slot_rsp_q[answer_ptr_q].data;

  // entry free once its slot is installed and answered
  assign head_done = slot_valid_q[head_q] && slot_installed_q[head_q] && slot_answered_q[head_q];
  assign head_entry = slot_entry_q[head_q];
  assign free_o = head_done;

`ifndef SYNTHESIS
  logic [MissIdWidth:0] live_count_q;
  logic [  Entries-1:0] arrived_past_q;
  logic [  Entries-1:0] responded_past_q;

  // a load may still merge in the cycle after its fill arrived, never later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_past_q   <= '0;
      responded_past_q <= '0;
    end else begin
      arrived_past_q   <= arrived_q & ~alloc_here;
      responded_past_q <= responded_q & ~alloc_here;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= '0;
    end else begin
      live_count_q <= live_count_q + (MissIdWidth + 1)'(alloc_valid_i) - (MissIdWidth + 1)'(free_o);
    end
  end

  // allocation and merge
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_free);
  a_merge_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_i |-> live_q[merge_index] && count_q[merge_index] < LoadCountWidth'(Loads) &&
      MaxMissIdWidth'(merge_index) == merge_index_i);
  a_merge_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_i |-> !arrived_past_q[merge_index] && !responded_past_q[merge_index]);
  a_response_before_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take |-> responded_q[fill_entry]);
  a_merge_not_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_i |-> !(head_done && head_entry == merge_index));
  a_found_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mergeable));
  a_live_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(live_q) == int'(live_count_q));

  // fill buffer
  a_fill_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take |-> !slot_valid_q[tail_q]);
  a_fill_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take |-> tag_class(
      Cfg, fill_taken.tag
  ) == TagMiss && live_q[fill_entry] && !arrived_q[fill_entry] && fill_taken.kind == RspReadData &&
      32'(slice_q[fill_entry]) == 32'(fill_port));

  // install
  a_install_unmarked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_o.valid |-> live_q[install_entry] && install_q[install_entry] &&
      !marked_q[install_entry] && !mark_all_i && !older_here[install_entry] &&
      !(mark_line_valid_i && mark_line_i == line_q[install_entry]));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_grant_i |-> fill_write_o.valid);
  a_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) < Cfg.FillWaitLimit);

  // answers
  a_answer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_o && !answer_ready_i |=> answer_valid_o && $stable(
      answer_o
  ));
  a_answer_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_o |-> LoadCountWidth'(answer_load_q) < answer_total);
  a_answer_arrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_o |-> live_q[answer_entry] && arrived_q[answer_entry]);
  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_o |-> live_q[head_entry] && arrived_q[head_entry] && !alloc_here[head_entry]);
`endif

endmodule
