module mshr_targets_check
  import bxw_pkg::*;
  import bxw_formal_pkg::*;
#(
    localparam cfg_t Cfg = CfgFormal,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned TargetIdWidth = $clog2(Cfg.Targets),
    localparam int unsigned TargetCountWidth = $clog2(Cfg.Targets + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic write_valid_i,
    input logic [MshrIdWidth-1:0] write_index_i,
    input target_t write_target_i,
    input logic [LineAddrWidth-1:0] write_line_i,
    input logic close_valid_i,
    input logic [MshrIdWidth-1:0] close_index_i,
    input logic error_i,
    input logic filldone_valid_i,
    input logic [MshrIdWidth-1:0] filldone_index_i,
    input logic free_valid_i,
    input logic [MshrIdWidth-1:0] free_index_i,
    input logic [Sectors-1:0] info_fill_sectors_i,
    input logic inject_ready_i,
    input logic target_hold_ok_i,
    input logic cmd_busy_i
);

  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned Targets = Cfg.Targets;
  localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries);
  localparam int unsigned LineBits = 2;
  localparam int unsigned LabelWidth = MshrIdWidth + TargetIdWidth;

  typedef enum logic [2:0] {
    EntryFree,
    EntryOpen,
    EntryClosed,
    EntryPassed,
    EntryDone,
    EntryTargets,
    EntryLast
  } entry_e;

  // reference entries
  entry_e state_q[Mshrs];
  logic [TargetCountWidth-1:0] count_q[Mshrs];
  logic [Targets-1:0] update_q[Mshrs];
  logic [Targets-1:0] store_q[Mshrs];
  logic error_q[Mshrs];
  logic [LineBits-1:0] line_q[Mshrs];
  logic [TargetCountWidth-1:0] next_q[Mshrs];

  logic pool_ok;
  logic [PoolIdWidth-1:0] pool_index;
  logic pool_freed;
  logic [MshrIdWidth-1:0] info_index;
  logic [LineAddrWidth-1:0] info_line;
  logic info_error;
  logic [TargetCountWidth-1:0] info_count;
  logic inject_valid;
  op_t inject_op;
  logic [TargetIdWidth-1:0] write_lane;
  logic write_store_data;
  logic [SectorBits-1:0] write_data;
  logic write_update;
  logic [LabelWidth-1:0] write_label;

  always_comb begin
    info_line  = '0;
    info_error = 1'b0;
    info_count = '0;
    write_lane = '0;
    for (int unsigned entry = 0; entry < Mshrs; entry++) begin
      if (info_index == MshrIdWidth'(entry)) begin
        info_line  = LineAddrWidth'(line_q[entry]);
        info_error = error_q[entry];
        info_count = count_q[entry];
      end
      if (write_index_i == MshrIdWidth'(entry)) begin
        write_lane = TargetIdWidth'(count_q[entry]);
      end
    end
  end

  // stores and atomics carry their data in a pool entry; the data and the tag label
  // the target with its entry and lane
  assign write_update     = write_target_i.kind == ReqWrite || write_target_i.kind == ReqAtomic;
  assign write_store_data = write_update;
  assign write_label      = {write_index_i, write_lane};
  assign write_data       = SectorBits'(write_label);

  bxw_mshr_targets #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_valid_i      (write_valid_i),
      .write_index_i      (write_index_i),
      .write_lane_i       (write_lane),
      .write_store_data_i (write_store_data),
      .pool_take_i        (write_valid_i && write_store_data),
      .write_target_i     (write_target_i),
      .write_data_i       (write_data),
      .pool_ok_o          (pool_ok),
      .pool_index_o       (pool_index),
      .pool_freed_o       (pool_freed),
      .close_valid_i      (close_valid_i),
      .close_index_i      (close_index_i),
      .filldone_valid_i   (filldone_valid_i),
      .filldone_index_i   (filldone_index_i),
      .free_valid_i       (free_valid_i),
      .free_index_i       (free_index_i),
      .info_index_o       (info_index),
      .info_line_i        (info_line),
      .info_fill_sectors_i(info_fill_sectors_i),
      .info_error_i       (info_error),
      .info_count_i       (info_count),
      .inject_valid_o     (inject_valid),
      .inject_op_o        (inject_op),
      .inject_ready_i     (inject_ready_i),
      .target_hold_ok_i   (target_hold_ok_i),
      .cmd_busy_i         (cmd_busy_i)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge clk_i) rst_ni == started_q);

  // the injected operation and what the reference expects of it
  logic inject;
  logic inject_pass;
  logic inject_target;
  logic [MshrIdWidth-1:0] op_entry;
  logic [FillTargetWidth-1:0] descriptor_bits[Targets];
  logic pass_ok;
  logic target_ok;
  entry_e op_state;
  logic [TargetCountWidth-1:0] op_count;
  logic [Targets-1:0] op_update;
  logic [Targets-1:0] op_store;
  logic op_error;
  logic [TargetCountWidth-1:0] op_next;
  logic [TargetCountWidth-1:0] op_first_update;
  logic op_remaining;

  assign inject        = inject_valid && inject_ready_i;
  assign inject_pass   = inject && inject_op.op_type == OpFillDone;
  assign inject_target = inject && inject_op.op_type == OpTarget;
  assign op_entry      = inject_op.mshr[MshrIdWidth-1:0];

  always_comb begin
    op_state  = EntryFree;
    op_count  = '0;
    op_update = '0;
    op_store  = '0;
    op_error  = 1'b0;
    op_next   = '0;
    for (int unsigned entry = 0; entry < Mshrs; entry++) begin
      if (op_entry == MshrIdWidth'(entry)) begin
        op_state  = state_q[entry];
        op_count  = count_q[entry];
        op_update = update_q[entry];
        op_store  = store_q[entry];
        op_error  = error_q[entry];
        op_next   = next_q[entry];
      end
    end
    op_first_update = op_count;
    for (int lane = Targets - 1; lane >= 0; lane--) begin
      if (op_update[lane] && TargetCountWidth'(lane) < op_count) begin
        op_first_update = TargetCountWidth'(lane);
      end
    end
    op_remaining = !op_error && op_first_update != op_count;
  end

  // A fill-done pass serves, in lane order, every target before the first store or
  // atomic, or every target after a failed fill, and is last when that is all of them.
  // Only the low bits of lines and data are compared, which tells the labels apart and
  // keeps the wide fields out of the proof.
  always_comb begin
    pass_ok = op_state == EntryClosed && inject_op.line[LineBits-1:0] == line_q[op_entry] &&
        inject_op.last == !op_remaining && inject_op.error == op_error &&
        (inject_op.mshr >> MshrIdWidth) == '0;
    for (int unsigned lane = 0; lane < Targets; lane++) begin
      fill_target_t descriptor;
      logic served;
      descriptor_bits[lane] = inject_op.req.data[lane*FillTargetWidth+:FillTargetWidth];
      descriptor = fill_target_t'(descriptor_bits[lane]);
      served = TargetCountWidth'(lane) < op_count && (op_error || TargetCountWidth'(lane) < op_first_update);
      if (descriptor.valid != served ||
          served && descriptor.tag != ReqTagWidth'({op_entry, TargetIdWidth'(lane)})) begin
        pass_ok = 1'b0;
      end
    end
  end

  // the other targets follow one by one in lane order, with their own data, and the
  // last of them carries last
  always_comb begin
    target_ok = op_state == EntryTargets && inject_op.line[LineBits-1:0] == line_q[op_entry] &&
        (inject_op.mshr >> MshrIdWidth) == '0 &&
        inject_op.req.tag == ReqTagWidth'({op_entry, TargetIdWidth'(op_next)}) &&
        inject_op.last == (op_next + 1'b1 == op_count);
    for (int unsigned lane = 0; lane < Targets; lane++) begin
      if (op_next == TargetCountWidth'(lane) && op_store[lane] &&
          inject_op.req.data[LabelWidth-1:0] != {op_entry, TargetIdWidth'(lane)}) begin
        target_ok = 1'b0;
      end
    end
  end

  a_pass_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inject_pass || pass_ok);

  a_target_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inject_target || target_ok);

  a_op_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inject || inject_pass || inject_target);

  // entry life
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < Mshrs; entry++) begin
        state_q[entry] <= EntryFree;
        count_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < Mshrs; entry++) begin
        if (write_valid_i && write_index_i == MshrIdWidth'(entry)) begin
          state_q[entry] <= EntryOpen;
          count_q[entry] <= count_q[entry] + 1'b1;
          update_q[entry][write_lane] <= write_update;
          store_q[entry][write_lane] <= write_store_data;
          if (state_q[entry] == EntryFree) begin
            line_q[entry] <= write_line_i[LineBits-1:0];
          end
        end
        if (close_valid_i && close_index_i == MshrIdWidth'(entry)) begin
          state_q[entry] <= EntryClosed;
          error_q[entry] <= error_i;
        end
        if (inject_pass && op_entry == MshrIdWidth'(entry)) begin
          state_q[entry] <= op_remaining ? EntryPassed : EntryLast;
          next_q[entry]  <= op_first_update;
        end
        if (filldone_valid_i && filldone_index_i == MshrIdWidth'(entry) && state_q[entry] == EntryPassed) begin
          state_q[entry] <= EntryTargets;
        end
        if (inject_target && op_entry == MshrIdWidth'(entry)) begin
          next_q[entry] <= next_q[entry] + 1'b1;
          if (inject_op.last) begin
            state_q[entry] <= EntryLast;
          end
        end
        if (free_valid_i && free_index_i == MshrIdWidth'(entry)) begin
          state_q[entry] <= EntryFree;
          count_q[entry] <= '0;
        end
      end
    end
  end

  // environment of the target list, one command of each kind per cycle as the tag pipeline sends them
  entry_e write_state;
  logic [TargetCountWidth-1:0] write_count;
  entry_e close_state;
  entry_e filldone_state;
  entry_e free_state;

  always_comb begin
    write_state    = EntryFree;
    write_count    = '0;
    close_state    = EntryFree;
    filldone_state = EntryFree;
    free_state     = EntryFree;
    for (int unsigned entry = 0; entry < Mshrs; entry++) begin
      if (write_index_i == MshrIdWidth'(entry)) begin
        write_state = state_q[entry];
        write_count = count_q[entry];
      end
      if (close_index_i == MshrIdWidth'(entry)) begin
        close_state = state_q[entry];
      end
      if (filldone_index_i == MshrIdWidth'(entry)) begin
        filldone_state = state_q[entry];
      end
      if (free_index_i == MshrIdWidth'(entry)) begin
        free_state = state_q[entry];
      end
    end
  end

  // targets are written in arrival order into a free or open entry with room, a store or
  // atomic only on the offered pool entry, and the first target gives the line
  a_write :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !write_valid_i || (write_state == EntryFree || write_state == EntryOpen) &&
      32'(write_count) < Targets && write_target_i.kind != ReqVictimFill &&
      write_target_i.tag == ReqTagWidth'(write_label) &&
      (!write_store_data || pool_ok && write_target_i.pool == MaxPoolIdWidth'(pool_index)) &&
      !(close_valid_i && close_index_i == write_index_i));

  // an entry closes after its last beat, at least one cycle after its allocation
  a_close :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !close_valid_i || close_state == EntryOpen);

  // the fill-done pass of an entry with targets left is reported once it has left T3
  a_filldone :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !filldone_valid_i || filldone_state == EntryPassed);

  // an entry is freed once the operation that carries last has left T3
  a_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !free_valid_i || free_state == EntryLast && !(inject_target && op_entry == free_index_i));

  // Strengthening invariants for an unbounded proof. The target words and
  // the pool keep what was written for every target not yet served, and the unit's
  // per-entry flags follow the reference life of the entry.
  typedef struct packed {
    logic    store_data;
    target_t target;
  } record_t;

  localparam int unsigned RecordWidth = $bits(record_t);

  logic words_follow;
  logic flags_follow;

  always_comb begin
    words_follow = 1'b1;
    flags_follow = 1'b1;
    for (int unsigned entry = 0; entry < Mshrs; entry++) begin
      for (int unsigned lane = 0; lane < Targets; lane++) begin
        record_t record;
        logic [PoolIdWidth-1:0] pool;
        record = u_dut.u_words.gen_array.memory[entry][lane*RecordWidth+:RecordWidth];
        pool   = record.target.pool[PoolIdWidth-1:0];
        if (state_q[entry] != EntryFree && TargetCountWidth'(lane) < count_q[entry]) begin
          if (record.target.tag != ReqTagWidth'({MshrIdWidth'(entry), TargetIdWidth'(lane)}) ||
              record.store_data != store_q[entry][lane] ||
              (record.target.kind == ReqWrite || record.target.kind == ReqAtomic) != update_q[entry][lane]) begin
            words_follow = 1'b0;
          end
          if (record.store_data && (state_q[entry] == EntryOpen || state_q[entry] == EntryClosed ||
              state_q[entry] == EntryPassed) &&
              (!u_dut.pool_owned_q[pool] || u_dut.pool_owner_q[pool] != MshrIdWidth'(entry) ||
               u_dut.u_pool.gen_array.memory[pool][LabelWidth-1:0] !=
               {MshrIdWidth'(entry), TargetIdWidth'(lane)})) begin
            words_follow = 1'b0;
          end
        end
      end
      case (state_q[entry])
        EntryFree, EntryOpen: begin
          if (u_dut.done_sent_q[entry] || u_dut.remaining_q[entry] || u_dut.last_sent_q[entry]) begin
            flags_follow = 1'b0;
          end
        end
        EntryClosed: begin
          if (u_dut.done_sent_q[entry] && u_dut.last_sent_q[entry] == u_dut.remaining_q[entry] ||
              !u_dut.done_sent_q[entry] && (u_dut.remaining_q[entry] || u_dut.last_sent_q[entry])) begin
            flags_follow = 1'b0;
          end
        end
        EntryPassed, EntryTargets: begin
          if (!u_dut.done_sent_q[entry] || !u_dut.remaining_q[entry]) begin
            flags_follow = 1'b0;
          end
        end
        default: begin
          if (!u_dut.done_sent_q[entry] || !u_dut.last_sent_q[entry]) begin
            flags_follow = 1'b0;
          end
        end
      endcase
      if (32'(count_q[entry]) > Targets || state_q[entry] == EntryFree && count_q[entry] != '0 ||
          state_q[entry] != EntryFree && count_q[entry] == '0) begin
        flags_follow = 1'b0;
      end
    end
  end

  a_words_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words_follow);

  a_flags_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_follow);

  // the unit's own counts, which hold in every cycle
  a_unit_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'($countones(u_dut.pool_free_q)) + 32'($countones(u_dut.pool_owned_q)) == Cfg.PoolEntries &&
      (u_dut.pool_free_q & u_dut.pool_owned_q) == '0 &&
      32'(u_dut.pass_credit_q) + 32'(u_dut.pass_count) + 32'(u_dut.filldone_push) == 2 &&
      32'(u_dut.target_credit_q) + 32'(u_dut.target_count) + 32'(u_dut.s2_valid_q) == 4);

endmodule
