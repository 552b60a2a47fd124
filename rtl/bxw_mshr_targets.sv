module bxw_mshr_targets
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned TargetIdWidth = $clog2(Cfg.Targets),
    localparam int unsigned TargetCountWidth = $clog2(Cfg.Targets + 1),
    localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // target record written at t3
    input logic                        write_valid_i,
    input logic    [  MshrIdWidth-1:0] write_index_i,
    input logic    [TargetIdWidth-1:0] write_lane_i,
    input logic                        write_store_data_i,
    input target_t                     write_target_i,
    input logic    [   SectorBits-1:0] write_data_i,
    // the same as a write with store data, for the pool registers
    input logic                        pool_take_i,

    // store-data pool
    output logic                   pool_ok_o,
    output logic [PoolIdWidth-1:0] pool_index_o,
    output logic                   pool_freed_o,
    output logic [pool_count_width(Cfg)-1:0] pool_released_o,

    // entry life
    input logic                   close_valid_i,
    input logic [MshrIdWidth-1:0] close_index_i,
    input logic                   filldone_valid_i,
    input logic [MshrIdWidth-1:0] filldone_index_i,
    input logic                   free_valid_i,
    input logic [MshrIdWidth-1:0] free_index_i,

    // entry state looked up for the fill-done pass
    output logic [     MshrIdWidth-1:0] info_index_o,
    input  logic [   LineAddrWidth-1:0] info_line_i,
    input  logic [         Sectors-1:0] info_fill_sectors_i,
    input  logic                        info_error_i,
    input  logic [TargetCountWidth-1:0] info_count_i,

    // operations into t1
    output logic inject_valid_o,
    output op_t  inject_op_o,
    input  logic inject_ready_i,
    input  logic target_hold_ok_i,
    input  logic cmd_busy_i
);

  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned Targets = Cfg.Targets;
  localparam int unsigned PoolEntries = Cfg.PoolEntries;
  localparam int unsigned QueueCountWidth = $clog2(Cfg.Mshrs + 1);
  localparam int unsigned PassDepth = 2;
  localparam int unsigned PassCountWidth = $clog2(PassDepth + 1);
  localparam int unsigned TargetQueueDepth = 4;
  localparam int unsigned TargetQueueCountWidth = $clog2(TargetQueueDepth + 1);
  localparam int unsigned PassPatience = 16;
  localparam int unsigned PassWaitWidth = $clog2(PassPatience + 1);
  // an entry with targets left owns a pool entry through its first store or atomic
  localparam int unsigned ParkDepth = Cfg.PoolEntries;
  localparam int unsigned ParkCountWidth = $clog2(ParkDepth + 1);
  // target_hold_ok is high while four read slots are free. A read leaves the sequencer with at
  // most one read queued ahead of it and two operations in T2 and T3, so at most three slots are
  // taken before it reaches T3. Requests take a slot only while eight are free.
  localparam int unsigned ReadsAhead = 1;

  typedef struct packed {
    logic    store_data;
    target_t target;
  } record_t;

  typedef struct packed {
    logic [MshrIdWidth-1:0]   index;
    logic [TargetIdWidth-1:0] next;
  } park_t;

  localparam int unsigned RecordWidth = $bits(record_t);
  localparam int unsigned WordWidth = Targets * RecordWidth;

  // rams
  logic    [              WordWidth-1:0] word_rdata;
  logic    [             SectorBits-1:0] pool_rdata;
  record_t                               write_record;
  logic    [                Targets-1:0] write_lanes;

  // pool free map
  logic    [            PoolEntries-1:0] pool_free_q;
  logic    [            PoolEntries-1:0] pool_owned_q;
  logic    [            MshrIdWidth-1:0] pool_owner_q       [PoolEntries];
  logic    [            PoolEntries-1:0] pool_take;
  logic    [            PoolEntries-1:0] pool_release;
  logic    [            PoolEntries-1:0] pool_free_next;
  logic    [            PoolEntries-1:0] pool_spare;
  logic                                  pool_spare_ok;
  logic    [            PoolIdWidth-1:0] pool_spare_first;
  logic                                  pool_taken;
  logic                                  pool_ok_q;
  logic    [            PoolIdWidth-1:0] pool_index_q;
  logic                                  pool_second_ok_q;
  logic    [            PoolIdWidth-1:0] pool_second_q;
  logic                                  pool_freed_q;
  logic    [ pool_count_width(Cfg)-1:0] pool_released;

  // queues
  logic                                  done_empty;
  logic                                  done_full;
  logic                                  done_almost_full;
  logic    [            MshrIdWidth-1:0] done_head;
  logic    [        QueueCountWidth-1:0] done_count;
  logic                                  replay_push;
  logic                                  replay_empty;
  logic                                  replay_full;
  logic                                  replay_almost_full;
  logic    [            MshrIdWidth-1:0] replay_head;
  logic    [        QueueCountWidth-1:0] replay_count;
  logic                                  park_push;
  park_t                                 park_entry;
  park_t                                 park_head;
  logic                                  park_empty;
  logic                                  park_full;
  logic                                  park_almost_full;
  logic    [         ParkCountWidth-1:0] park_count;

  // per-entry injection state
  logic    [                  Mshrs-1:0] remaining_q;
  logic    [                  Mshrs-1:0] done_sent_q;
  logic    [                  Mshrs-1:0] last_sent_q;

  // word read
  logic                                  start_fresh;
  logic                                  start_resume;
  logic                                  start_targets;
  logic                                  start_filldone;
  logic    [            MshrIdWidth-1:0] start_index;
  logic                                  s1_valid_q;
  logic                                  s1_targets_q;
  logic                                  s1_resume_q;
  logic    [          TargetIdWidth-1:0] s1_next_q;
  logic    [            MshrIdWidth-1:0] s1_index_q;

  // word decode
  record_t                               record             [    Targets];
  logic    [                Targets-1:0] in_list;
  logic    [                Targets-1:0] update;
  logic    [                Targets-1:0] served;
  logic    [          TargetIdWidth-1:0] first_update;
  logic                                  any_update;
  logic    [Targets*FillTargetWidth-1:0] descriptors;
  logic    [                  MaxSm-1:0] read_sms;
  logic                                  remaining;
  logic                                  filldone_push;
  op_t                                   filldone_op;
  req_t                                  filldone_req;

  // target sequencer
  logic                                  seq_active_q;
  logic    [              WordWidth-1:0] seq_word_q;
  logic    [          TargetIdWidth-1:0] seq_next_q;
  logic    [          TargetIdWidth-1:0] seq_end_q;
  logic    [            MshrIdWidth-1:0] seq_index_q;
  logic    [          LineAddrWidth-1:0] seq_line_q;
  record_t                               seq_record;
  logic                                  seq_read;
  logic                                  seq_read_ok;
  logic                                  seq_park;
  logic                                  seq_emit;
  logic                                  seq_emit_last;
  logic                                  seq_free_next;
  logic    [  TargetQueueCountWidth-1:0] reads_queued_q;

  // target build
  logic                                  s2_valid_q;
  record_t                               s2_record_q;
  logic                                  s2_last_q;
  logic    [            MshrIdWidth-1:0] s2_index_q;
  logic    [          LineAddrWidth-1:0] s2_line_q;
  op_t                                   target_op;
  req_t                                  target_req;

  // output queues
  logic    [         PassCountWidth-1:0] pass_credit_q;
  logic                                  pass_pop;
  logic                                  pass_full;
  logic                                  pass_empty;
  logic                                  pass_almost_full;
  logic    [         PassCountWidth-1:0] pass_count;
  op_t                                   pass_head;
  logic    [  TargetQueueCountWidth-1:0] target_credit_q;
  logic                                  target_pop;
  logic                                  target_full;
  logic                                  target_empty;
  logic                                  target_almost_full;
  logic    [  TargetQueueCountWidth-1:0] target_count;
  op_t                                   target_head;
  logic                                  target_head_read;

  // injection choice
  logic                                  pass_offer;
  logic                                  pass_due;
  logic                                  pass_stalled_q;
  logic    [          PassWaitWidth-1:0] pass_wait_q;
  logic                                  target_offer;
  logic                                  target_first;
  logic                                  choose_target;
  logic                                  inject_taken;
  logic                                  stalled_q;
  logic                                  stalled_target_q;
  logic                                  target_turn_q;

  // target ram, one lane per target
  assign write_record.store_data = write_store_data_i;
  assign write_record.target     = write_target_i;
  assign write_lanes             = Targets'(1) << write_lane_i;

  bxw_ram_1r1w #(
      .Depth(Mshrs),
      .Width(WordWidth),
      .Lanes(Targets)
  ) u_words (
      .clk_i    (clk_i),
      .re_i     (start_targets || start_filldone),
      .raddr_i  (start_index),
      .rdata_o  (word_rdata),
      .we_i     (write_valid_i),
      .lane_we_i(write_lanes),
      .waddr_i  (write_index_i),
      .wdata_i  ({Targets{write_record}})
  );

  // store-data pool
  bxw_ram_1r1w #(
      .Depth(PoolEntries),
      .Width(SectorBits),
      .Lanes(1)
  ) u_pool (
      .clk_i    (clk_i),
      .re_i     (seq_emit && seq_record.store_data),
      .raddr_i  (seq_record.target.pool[PoolIdWidth-1:0]),
      .rdata_o  (pool_rdata),
      .we_i     (pool_taken),
      .lane_we_i(1'b1),
      .waddr_i  (write_target_i.pool[PoolIdWidth-1:0]),
      .wdata_i  (write_data_i)
  );

  // Pool entries of an mshr return together, so the pool keeps a free map, not a fifo. They return
  // when the last target is read out of the word, since the data of every store target has then
  // been read, or when a failed fill frees the entry without targets.
  for (genvar p = 0; p < PoolEntries; p++) begin : gen_pool
    assign pool_take[p] = pool_take_i && write_target_i.pool[PoolIdWidth-1:0] == PoolIdWidth'(p);
    assign pool_release[p] = pool_owned_q[p] &&
        ((free_valid_i && pool_owner_q[p] == free_index_i) ||
         (seq_emit_last && pool_owner_q[p] == seq_index_q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pool_owned_q[p] <= 1'b0;
        pool_owner_q[p] <= '0;
      end else if (pool_take[p]) begin
        pool_owned_q[p] <= 1'b1;
        pool_owner_q[p] <= write_index_i;
      end else if (pool_release[p]) begin
        pool_owned_q[p] <= 1'b0;
      end
    end
  end

  assign pool_free_next = (pool_free_q & ~pool_take) | pool_release;

  always_comb begin
    pool_released = '0;
    for (int unsigned p = 0; p < PoolEntries; p++) begin
      pool_released = pool_released + pool_count_width(Cfg)'(pool_release[p]);
    end
  end

  // Two offers are kept in registers and refilled from the registered map, so
  // the take from t3 only chooses between them. A released entry can be offered
  // one cycle after it returns to the map. The registers follow the take input, which
  // equals pool_taken without the load of the macro pins.
  assign pool_taken = write_valid_i && write_store_data_i;

  always_comb begin
    pool_spare = pool_free_q;
    if (pool_ok_q) begin
      pool_spare[pool_index_q] = 1'b0;
    end
    if (pool_second_ok_q) begin
      pool_spare[pool_second_q] = 1'b0;
    end
  end

  assign pool_spare_ok = |pool_spare;

  always_comb begin
    pool_spare_first = '0;
    for (int p = PoolEntries - 1; p >= 0; p--) begin
      if (pool_spare[p]) begin
        pool_spare_first = PoolIdWidth'(p);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_free_q      <= '1;
      pool_ok_q        <= 1'b0;
      pool_index_q     <= '0;
      pool_second_ok_q <= 1'b0;
      pool_second_q    <= '0;
      pool_freed_q     <= 1'b0;
    end else begin
      pool_free_q  <= pool_free_next;
      pool_freed_q <= |pool_release;
      if (pool_take_i) begin
        pool_ok_q        <= pool_second_ok_q || pool_spare_ok;
        pool_index_q     <= pool_second_ok_q ? pool_second_q : pool_spare_first;
        pool_second_ok_q <= pool_second_ok_q && pool_spare_ok;
        pool_second_q    <= pool_spare_first;
      end else if (pool_ok_q) begin
        if (!pool_second_ok_q) begin
          pool_second_ok_q <= pool_spare_ok;
          pool_second_q    <= pool_spare_first;
        end
      end else begin
        pool_ok_q    <= pool_spare_ok;
        pool_index_q <= pool_spare_first;
      end
    end
  end

  assign pool_ok_o    = pool_ok_q;
  assign pool_index_o = pool_index_q;
  assign pool_freed_o = pool_freed_q;
  // the count leaves unregistered, because a freed entry idles until the store it wakes reaches T3
  assign pool_released_o = pool_released;

  // closed entries waiting for their fill-done pass
  bxw_fifo #(
      .T         (logic [MshrIdWidth-1:0]),
      .Depth     (Mshrs),
      .AlmostFull(Mshrs)
  ) u_done_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (close_valid_i),
      .data_i       (close_index_i),
      .full_o       (done_full),
      .pop_i        (start_filldone),
      .data_o       (done_head),
      .empty_o      (done_empty),
      .count_o      (done_count),
      .almost_full_o(done_almost_full)
  );

  // entries whose fill-done pass left t3 with targets still to replay
  assign replay_push = filldone_valid_i && remaining_q[filldone_index_i];

  bxw_fifo #(
      .T         (logic [MshrIdWidth-1:0]),
      .Depth     (Mshrs),
      .AlmostFull(Mshrs)
  ) u_replay_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (replay_push),
      .data_i       (filldone_index_i),
      .full_o       (replay_full),
      .pop_i        (start_fresh),
      .data_o       (replay_head),
      .empty_o      (replay_empty),
      .count_o      (replay_count),
      .almost_full_o(replay_almost_full)
  );

  // entries parked at a read target while the read slots are short
  assign park_entry.index = seq_index_q;
  assign park_entry.next  = seq_next_q;

  bxw_fifo #(
      .T         (park_t),
      .Depth     (ParkDepth),
      .AlmostFull(ParkDepth)
  ) u_park_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (park_push),
      .data_i       (park_entry),
      .full_o       (park_full),
      .pop_i        (start_resume),
      .data_o       (park_head),
      .empty_o      (park_empty),
      .count_o      (park_count),
      .almost_full_o(park_almost_full)
  );

  // word read, parked entries first while read slots are offered, then targets, which free entries
  assign seq_free_next = !seq_active_q || seq_emit_last || seq_park;
  assign start_resume   = !park_empty && target_hold_ok_i && seq_free_next &&
      !(s1_valid_q && s1_targets_q);
  assign start_fresh    = !start_resume && !replay_empty && seq_free_next &&
      !(s1_valid_q && s1_targets_q);
  assign start_targets = start_resume || start_fresh;
  assign start_filldone = !start_targets && !done_empty && pass_credit_q != '0;

  always_comb begin
    start_index = done_head;
    if (start_resume) begin
      start_index = park_head.index;
    end else if (start_fresh) begin
      start_index = replay_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_targets_q <= 1'b0;
      s1_resume_q  <= 1'b0;
      s1_next_q    <= '0;
      s1_index_q   <= '0;
    end else begin
      s1_valid_q   <= start_targets || start_filldone;
      s1_targets_q <= start_targets;
      s1_resume_q  <= start_resume;
      s1_next_q    <= park_head.next;
      s1_index_q   <= start_index;
    end
  end

  assign info_index_o = s1_index_q;

  // word decode
  always_comb begin
    logic         seen;
    fill_target_t descriptor;
    seen         = 1'b0;
    first_update = '0;
    read_sms     = '0;
    for (int j = 0; j < Targets; j++) begin
      record[j] = word_rdata[j*RecordWidth+:RecordWidth];
      in_list[j] = TargetCountWidth'(j) < info_count_i;
      update[j]  = in_list[j] &&
          (record[j].target.kind == ReqWrite || record[j].target.kind == ReqAtomic);
      served[j] = in_list[j] && (info_error_i || (!seen && !update[j]));
      if (update[j] && !seen) begin
        first_update = TargetIdWidth'(j);
      end
      seen                                            = seen || update[j];
      descriptor                                      = '0;
      descriptor.valid                                = served[j];
      descriptor.kind                                 = record[j].target.kind;
      descriptor.tracked                              = 1'b0;
      descriptor.sm                                   = record[j].target.sm;
      descriptor.tag                                  = record[j].target.tag;
      descriptor.sector                               = record[j].target.sector;
      descriptor.system                               = record[j].target.scope == ScopeSystem;
      descriptors[j*FillTargetWidth+:FillTargetWidth] = descriptor;
      if (served[j]) begin
        read_sms[record[j].target.sm] = 1'b1;
      end
    end
    any_update = seen;
  end

  assign remaining = !info_error_i && any_update;

  // fill-done operation
  always_comb begin
    filldone_req             = '0;
    filldone_req.kind        = ReqRead;
    filldone_req.addr        = {info_line_i, LineOffsetWidth'(0)};
    filldone_req.data        = SectorBits'(descriptors);

    filldone_op              = '0;
    filldone_op.src          = SrcMshr;
    filldone_op.op_type      = OpFillDone;
    filldone_op.req          = filldone_req;
    filldone_op.line         = info_line_i;
    filldone_op.set          = set_hash(Cfg, info_line_i);
    filldone_op.mshr         = MaxMshrIdWidth'(s1_index_q);
    filldone_op.last         = !remaining;
    filldone_op.error        = info_error_i;
    filldone_op.fill_sectors = info_fill_sectors_i;
    filldone_op.read_sms     = read_sms;
  end

  assign filldone_push = s1_valid_q && !s1_targets_q;

  // Target sequencer, one target per cycle in arrival order. It starts at the first store or
  // atomic, and no job can exist on the line before that target, so only the reads it meets can
  // need a read slot. The entry is parked at such a read while target_hold_ok is low, so other
  // entries go on.
  // The lane is chosen by a compare per lane. A part-select at seq_next_q*RecordWidth maps to a
  // shifter whose out-of-range bits are undefined, and the proof flow rejects those.
  always_comb begin
    seq_record = '0;
    for (int unsigned j = 0; j < Targets; j++) begin
      if (seq_next_q == TargetIdWidth'(j)) begin
        seq_record = seq_word_q[j*RecordWidth+:RecordWidth];
      end
    end
  end

  assign seq_read      = seq_record.target.kind == ReqRead;
  assign seq_read_ok   = target_hold_ok_i && reads_queued_q <= TargetQueueCountWidth'(ReadsAhead);
  assign seq_park      = seq_active_q && seq_read && !target_hold_ok_i;
  assign seq_emit      = seq_active_q && target_credit_q != '0 && (!seq_read || seq_read_ok);
  assign seq_emit_last = seq_emit && seq_next_q == seq_end_q;
  assign park_push     = seq_park;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q <= 1'b0;
      seq_next_q   <= '0;
      seq_end_q    <= '0;
      seq_index_q  <= '0;
    end else if (s1_valid_q && s1_targets_q) begin
      seq_active_q <= 1'b1;
      seq_next_q   <= s1_resume_q ? s1_next_q : first_update;
      seq_end_q    <= TargetIdWidth'(info_count_i - 1'b1);
      seq_index_q  <= s1_index_q;
    end else if (seq_emit_last || seq_park) begin
      seq_active_q <= 1'b0;
    end else if (seq_emit) begin
      seq_next_q <= seq_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_targets_q) begin
      seq_word_q <= word_rdata;
      seq_line_q <= info_line_i;
    end
  end

  // target operation, with the pool data read in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_index_q <= '0;
    end else begin
      s2_valid_q <= seq_emit;
      s2_last_q  <= seq_emit_last;
      s2_index_q <= seq_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_emit) begin
      s2_record_q <= seq_record;
      s2_line_q   <= seq_line_q;
    end
  end

  always_comb begin
    target_req          = '0;
    target_req.kind     = s2_record_q.target.kind;
    target_req.scope    = s2_record_q.target.scope;
    target_req.sm       = s2_record_q.target.sm;
    target_req.tag      = s2_record_q.target.tag;
    target_req.addr     = {s2_line_q, s2_record_q.target.sector, s2_record_q.target.offset};
    target_req.mask     = s2_record_q.target.mask;
    target_req.data     = s2_record_q.store_data ? pool_rdata : '0;
    target_req.amo_op   = s2_record_q.target.amo_op;
    target_req.amo_size = s2_record_q.target.amo_size;

    target_op           = '0;
    target_op.src       = SrcMshr;
    target_op.op_type   = OpTarget;
    target_op.req       = target_req;
    target_op.line      = s2_line_q;
    target_op.set       = set_hash(Cfg, s2_line_q);
    target_op.mshr      = MaxMshrIdWidth'(s2_index_q);
    target_op.last      = s2_last_q;
  end

  // output queues; credits count the operations already launched toward them
  assign target_head_read = target_head.req.kind == ReqRead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_credit_q   <= PassCountWidth'(PassDepth);
      target_credit_q <= TargetQueueCountWidth'(TargetQueueDepth);
      reads_queued_q  <= '0;
    end else begin
      pass_credit_q <= pass_credit_q - PassCountWidth'(start_filldone) + PassCountWidth'(pass_pop);
      target_credit_q <= target_credit_q - TargetQueueCountWidth'(seq_emit) +
          TargetQueueCountWidth'(target_pop);
      reads_queued_q <= reads_queued_q + TargetQueueCountWidth'(seq_emit && seq_read) -
          TargetQueueCountWidth'(target_pop && target_head_read);
    end
  end

  bxw_fifo #(
      .T         (op_t),
      .Depth     (PassDepth),
      .AlmostFull(PassDepth)
  ) u_pass_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (filldone_push),
      .data_i       (filldone_op),
      .full_o       (pass_full),
      .pop_i        (pass_pop),
      .data_o       (pass_head),
      .empty_o      (pass_empty),
      .count_o      (pass_count),
      .almost_full_o(pass_almost_full)
  );

  bxw_fifo #(
      .T         (op_t),
      .Depth     (TargetQueueDepth),
      .AlmostFull(TargetQueueDepth)
  ) u_target_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (s2_valid_q),
      .data_i       (target_op),
      .full_o       (target_full),
      .pop_i        (target_pop),
      .data_o       (target_head),
      .empty_o      (target_empty),
      .count_o      (target_count),
      .almost_full_o(target_almost_full)
  );

  // A fill-done pass is held back while the data unit has a backlog, because its read descriptors
  // would fill the command queue and freeze the whole tag pipeline. Requests keep moving meanwhile.
  // An offered pass stays offered, and one that has waited PassPatience cycles goes regardless.
  assign pass_due = pass_wait_q == PassWaitWidth'(PassPatience);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_stalled_q <= 1'b0;
      pass_wait_q    <= '0;
    end else begin
      pass_stalled_q <= pass_offer && !pass_pop;
      if (pass_empty || pass_pop) begin
        pass_wait_q <= '0;
      end else if (!pass_due) begin
        pass_wait_q <= pass_wait_q + 1'b1;
      end
    end
  end

  // fill-done passes and targets take turns
  assign pass_offer     = !pass_empty && (!cmd_busy_i || pass_stalled_q || pass_due);
  assign target_offer   = !target_empty;
  assign target_first   = stalled_q ? stalled_target_q : target_turn_q;
  assign choose_target  = target_offer && (!pass_offer || target_first);
  assign inject_valid_o = pass_offer || target_offer;
  assign inject_op_o    = choose_target ? target_head : pass_head;
  assign inject_taken   = inject_valid_o && inject_ready_i;
  assign pass_pop       = inject_taken && !choose_target;
  assign target_pop     = inject_taken && choose_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q        <= 1'b0;
      stalled_target_q <= 1'b0;
      target_turn_q    <= 1'b0;
    end else begin
      stalled_q        <= inject_valid_o && !inject_ready_i;
      stalled_target_q <= choose_target;
      if (inject_taken) begin
        target_turn_q <= !choose_target;
      end
    end
  end

  // per-entry injection state
  for (genvar i = 0; i < Mshrs; i++) begin : gen_entry
    logic filldone_here;
    logic target_last_here;
    logic free_here;

    assign filldone_here    = filldone_push && s1_index_q == MshrIdWidth'(i);
    assign target_last_here = s2_valid_q && s2_last_q && s2_index_q == MshrIdWidth'(i);
    assign free_here        = free_valid_i && free_index_i == MshrIdWidth'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        remaining_q[i] <= 1'b0;
        done_sent_q[i] <= 1'b0;
        last_sent_q[i] <= 1'b0;
      end else if (free_here) begin
        remaining_q[i] <= 1'b0;
        done_sent_q[i] <= 1'b0;
        last_sent_q[i] <= 1'b0;
      end else if (filldone_here) begin
        remaining_q[i] <= remaining;
        done_sent_q[i] <= 1'b1;
        last_sent_q[i] <= !remaining;
      end else if (target_last_here) begin
        last_sent_q[i] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  pool_take_matches_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_take_i == pool_taken)
  else $error("bxw_mshr: pool take differs from a write with store data");

  // targets as written, and the lane each entry serves next
  logic [ReqTagWidth-1:0] written_tag_q[Mshrs][Targets];
  logic [Targets-1:0] written_update_q[Mshrs];
  logic [TargetCountWidth-1:0] served_next_q[Mshrs];
  logic [TargetCountWidth-1:0] served_count_q[Mshrs];
  logic served_error_q[Mshrs];
  logic [TargetCountWidth-1:0] info_first_update;
  logic [TargetCountWidth-1:0] pass_first_update;
  logic [MshrIdWidth-1:0] pass_entry;
  logic [MshrIdWidth-1:0] target_entry;
  logic pass_descriptors_ok;

  function automatic logic [TargetCountWidth-1:0] first_update_lane(
      logic [Targets-1:0] updates, logic [TargetCountWidth-1:0] count);
    logic [TargetCountWidth-1:0] lane;
    lane = count;
    for (int j = Targets - 1; j >= 0; j--) begin
      if (updates[j] && TargetCountWidth'(j) < count) begin
        lane = TargetCountWidth'(j);
      end
    end
    return lane;
  endfunction

  assign info_first_update = first_update_lane(written_update_q[s1_index_q], info_count_i);
  assign pass_entry = pass_head.mshr[MshrIdWidth-1:0];
  assign target_entry = target_head.mshr[MshrIdWidth-1:0];
  assign pass_first_update = first_update_lane(
      written_update_q[pass_entry], served_count_q[pass_entry]
  );

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      written_tag_q[write_index_i][write_lane_i] <= write_target_i.tag;
      written_update_q[write_index_i][write_lane_i] <=
          write_target_i.kind == ReqWrite || write_target_i.kind == ReqAtomic;
    end
    if (target_pop) begin
      served_next_q[target_entry] <= served_next_q[target_entry] + 1'b1;
    end
    if (filldone_push) begin
      served_next_q[s1_index_q]  <= info_error_i ? info_count_i : info_first_update;
      served_count_q[s1_index_q] <= info_count_i;
      served_error_q[s1_index_q] <= info_error_i;
    end
  end

  always_comb begin
    pass_descriptors_ok = 1'b1;
    for (int j = 0; j < Targets; j++) begin
      // only the valid bit and the tag of a descriptor are checked here
      // verilator lint_off UNUSEDSIGNAL
      fill_target_t descriptor;
      // verilator lint_on UNUSEDSIGNAL
      logic expected;
      descriptor = pass_head.req.data[j*FillTargetWidth+:FillTargetWidth];
      expected = TargetCountWidth'(j) < served_count_q[pass_entry] &&
          (served_error_q[pass_entry] || TargetCountWidth'(j) < pass_first_update);
      if (descriptor.valid != expected || expected && descriptor.tag != written_tag_q[pass_entry][j]) begin
        pass_descriptors_ok = 1'b0;
      end
    end
  end

  // the fill-done pass serves the targets ahead of the first store or atomic, in lane order
  a_pass_serves_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_pop |-> pass_descriptors_ok &&
      pass_head.last == (served_error_q[pass_entry] || pass_first_update == served_count_q[pass_entry]))
  else
    $error("bxw_mshr: fill-done pass of entry %0d serves the wrong targets", $sampled(pass_entry));

  // then each other target once, in lane order, the last one marked
  a_target_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_pop |-> served_next_q[target_entry] < served_count_q[target_entry] &&
      target_head.req.tag == written_tag_q[target_entry][served_next_q[target_entry][TargetIdWidth-1:0]] &&
      target_head.last == (served_next_q[target_entry] + 1'b1 == served_count_q[target_entry]))
  else $error("bxw_mshr: target of entry %0d out of order", $sampled(target_entry));

  a_pool_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && write_store_data_i |-> pool_free_q[write_target_i.pool[PoolIdWidth-1:0]] &&
      MaxPoolIdWidth'(write_target_i.pool[PoolIdWidth-1:0]) == write_target_i.pool);
  a_pool_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_taken |-> pool_ok_q && write_target_i.pool[PoolIdWidth-1:0] == pool_index_q);
  a_pool_offers_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!pool_ok_q || pool_free_q[pool_index_q]) && (!pool_second_ok_q || pool_ok_q &&
      pool_free_q[pool_second_q] && pool_second_q != pool_index_q));
  a_pool_offer_refilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_free_q != '0 && !pool_ok_q |=> pool_ok_q);
  a_pool_take_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pool_take & pool_release) == '0);
  a_pool_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      pool_free_q
  ) + $countones(
      pool_owned_q
  ) == PoolEntries);
  a_pool_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pool_free_q & pool_owned_q) == '0);
  a_done_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_i |-> !done_full && !done_almost_full);
  a_done_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(done_count) <= Mshrs);
  a_replay_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_push |-> !replay_full && !replay_almost_full);
  a_replay_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(replay_count) <= Mshrs);
  a_filldone_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) filldone_push |-> !done_sent_q[s1_index_q]);
  a_filldone_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filldone_valid_i |-> done_sent_q[filldone_index_i] && !(filldone_push && s1_index_q == filldone_index_i));
  a_replay_has_targets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q && s1_targets_q |-> remaining && !seq_active_q);

  // parked entries
  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_push |-> !park_full && !park_almost_full);
  a_targets_left_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(park_count) + int'(replay_count) + int'(seq_active_q) + int'(s1_valid_q && s1_targets_q) <=
      $countones(
      pool_owned_q
  ));
  a_resume_after_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_resume_q |-> s1_targets_q && s1_next_q > first_update &&
      TargetCountWidth'(s1_next_q) < info_count_i);
  a_resume_at_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_resume_q |=> seq_active_q && seq_read);
  a_done_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filldone_push |-> !pass_full && !pass_almost_full);
  a_done_out_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(pass_credit_q) + int'(pass_count) + int'(filldone_push) == PassDepth);
  a_target_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> !target_full && !target_almost_full);
  a_target_out_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(target_credit_q) + int'(target_count) + int'(s2_valid_q) == TargetQueueDepth);

  // every target of an entry is injected before the tag pipeline frees it
  a_free_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> last_sent_q[free_index_i] &&
      !(seq_active_q && seq_index_q == free_index_i) &&
      !(s1_valid_q && s1_index_q == free_index_i) &&
      !(s2_valid_q && s2_index_q == free_index_i));
  a_no_inject_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> !last_sent_q[s2_index_q]);
  a_entry_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((remaining_q | last_sent_q) & ~done_sent_q) == '0 && (done_sent_q & ~remaining_q & ~last_sent_q) == '0);

  // reads only while the read slots last, and neither passes nor queued targets wait for them
  a_read_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_emit && seq_read |-> target_hold_ok_i && reads_queued_q <= TargetQueueCountWidth'(ReadsAhead));
  a_reads_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(reads_queued_q) <= ReadsAhead + 1 &&
      int'(reads_queued_q) <= TargetQueueDepth - int'(target_credit_q));
  a_filldone_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pass_empty && (!cmd_busy_i || pass_due) |-> inject_valid_o);
  a_target_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !target_empty |-> inject_valid_o);
  a_queue_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pass_empty || pass_head.op_type == OpFillDone) &&
      (target_empty || target_head.op_type == OpTarget));
  a_inject_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_valid_o && !inject_ready_i |=> inject_valid_o && $stable(
      inject_op_o
  ));
`endif

endmodule
