module tb_mshr;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned MshrIdWidth = mshr_id_width(Cfg);
  localparam int unsigned PoolIdWidth = $clog2(Cfg.PoolEntries);
  localparam int unsigned WbIdWidth = $clog2(Cfg.WbLines);
  localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers);
  localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned Beats = beats_per_line(Cfg);
  localparam int unsigned BeatsPerSector = beats_per_sector(Cfg);
  localparam int unsigned LineSpace = 96;
  localparam int unsigned Phases = 2;
  localparam int unsigned PhaseCycles = 12000;
  localparam int unsigned DrainLimit = 6000;
  localparam int unsigned Jobs = Cfg.Jobs;
  localparam int unsigned JobLife = 150;
  localparam int unsigned JobReuseDelay = 5;
  // generous bound on the read issue once the last wait of an entry is gone
  localparam int unsigned ReadBound = 16;
  localparam int unsigned WaitCycles = 30;
  localparam int unsigned EventBound = 400;
  localparam int unsigned DirectedChecks = 49;
  // a read after the store or atomic of its entry is injected only with at most this many such
  // reads injected since the last cycle in which target_hold_ok was high
  localparam int unsigned ReadsAhead = 1;
  // cycles a fill-done pass waits behind a data backlog before it goes regardless
  localparam int unsigned PassPatience = 16;
  // the last beat to the fill-done pass with no backlog is a handful of cycles
  localparam int unsigned PassSlack = 10;

  logic clk;
  logic rst_n;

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
  logic job_done_valid;
  logic [JobIdWidth-1:0] job_done_index;
  logic target_hold_ok;
  logic inject_valid;
  op_t inject_op;
  logic inject_ready;
  logic unblock;
  logic fill_valid;
  fill_write_t fill;
  logic fill_ready;
  logic wb_write_valid;
  wb_write_t wb_write;
  logic wb_write_ready;
  logic readout_done_valid;
  logic [MaxWbIdWidth-1:0] readout_done_wb;
  logic drain_start;
  logic drain_done;
  logic cmd_busy;
  logic ar_valid;
  logic ar_ready;
  logic [AxiIdWidth-1:0] ar_id;
  logic [LineAddrWidth-1:0] ar_line;
  logic r_valid;
  logic r_ready;
  logic [AxiIdWidth-1:0] r_id;
  logic [AxiDataWidth-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic aw_valid;
  logic aw_ready;
  logic [AxiIdWidth-1:0] aw_id;
  logic [LineAddrWidth-1:0] aw_line;
  logic w_valid;
  logic w_ready;
  logic [AxiDataWidth-1:0] w_data;
  logic [AxiStrbWidth-1:0] w_strb;
  logic w_last;
  logic b_valid;
  logic [AxiIdWidth-1:0] b_id;
  logic [1:0] b_resp;
  logic [LineAddrWidth-1:0] error_line;
  events_t events;
  logic system_ok;
  logic through_valid;
  through_t through;
  logic aw_sector;
  logic [SectorIdxWidth-1:0] aw_sector_index;
  logic amo_valid;
  logic amo_ready;
  logic [MshrIdWidth-1:0] amo_id;
  logic [AddrWidth-1:0] amo_addr;
  amo_op_e amo_op;
  amo_size_e amo_size;
  logic [AmoOperandWidth-1:0] amo_operand;
  logic [AmoOperandWidth-1:0] amo_compare;
  logic amo_done_valid;
  logic [MshrIdWidth-1:0] amo_done_id;
  logic [AmoOperandWidth-1:0] amo_done_data;
  logic amo_done_error;
  logic rsp_valid;
  logic rsp_ready;
  logic [SmIdWidth-1:0] rsp_sm;
  rsp_t rsp;
  logic held_valid;
  logic held_ready;
  logic [MaxHeldIdWidth-1:0] held_index;
  logic [SmIdWidth-1:0] held_sm;
  rsp_t held_rsp;

  bxw_mshr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cam_line_i          (cam_line),
      .cam_hit_o           (cam_hit),
      .cam_index_o         (cam_index),
      .tracker_cam_hit_o   (tracker_cam_hit),
      .status_index_i      (status_index),
      .status_o            (status),
      .alloc_ok_o          (alloc_ok),
      .alloc_index_o       (alloc_index),
      .pool_ok_o           (pool_ok),
      .pool_index_o        (pool_index),
      .wb_ok_o             (wb_ok),
      .wb_index_o          (wb_index),
      .tracker_ok_o        (tracker_ok),
      .tracker_index_o     (tracker_index),
      .system_ok_o         (system_ok),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .append_valid_i      (append_valid),
      .append_i            (append),
      .filldone_valid_i    (filldone_valid),
      .filldone_index_i    (filldone_index),
      .free_valid_i        (free_valid),
      .free_index_i        (free_index),
      .through_valid_i     (through_valid),
      .through_i           (through),
      .job_done_valid_i    (job_done_valid),
      .job_done_index_i    (job_done_index),
      .target_hold_ok_i    (target_hold_ok),
      .inject_valid_o      (inject_valid),
      .inject_op_o         (inject_op),
      .inject_ready_i      (inject_ready),
      .unblock_o           (unblock),
      .fill_valid_o        (fill_valid),
      .fill_o              (fill),
      .fill_ready_i        (fill_ready),
      .wb_write_valid_i    (wb_write_valid),
      .wb_write_i          (wb_write),
      .wb_write_ready_o    (wb_write_ready),
      .readout_done_valid_i(readout_done_valid),
      .readout_done_wb_i   (readout_done_wb),
      .drain_start_o       (drain_start),
      .drain_done_i        (drain_done),
      .cmd_busy_i          (cmd_busy),
      .ar_valid_o          (ar_valid),
      .ar_ready_i          (ar_ready),
      .ar_id_o             (ar_id),
      .ar_line_o           (ar_line),
      .r_valid_i           (r_valid),
      .r_ready_o           (r_ready),
      .r_id_i              (r_id),
      .r_data_i            (r_data),
      .r_resp_i            (r_resp),
      .r_last_i            (r_last),
      .aw_valid_o          (aw_valid),
      .aw_ready_i          (aw_ready),
      .aw_id_o             (aw_id),
      .aw_line_o           (aw_line),
      .aw_sector_o         (aw_sector),
      .aw_sector_index_o   (aw_sector_index),
      .w_valid_o           (w_valid),
      .w_ready_i           (w_ready),
      .w_data_o            (w_data),
      .w_strb_o            (w_strb),
      .w_last_o            (w_last),
      .b_valid_i           (b_valid),
      .b_id_i              (b_id),
      .b_resp_i            (b_resp),
      .amo_valid_o         (amo_valid),
      .amo_ready_i         (amo_ready),
      .amo_id_o            (amo_id),
      .amo_addr_o          (amo_addr),
      .amo_op_o            (amo_op),
      .amo_size_o          (amo_size),
      .amo_operand_o       (amo_operand),
      .amo_compare_o       (amo_compare),
      .amo_done_valid_i    (amo_done_valid),
      .amo_done_id_i       (amo_done_id),
      .amo_done_data_i     (amo_done_data),
      .amo_done_error_i    (amo_done_error),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready),
      .rsp_sm_o            (rsp_sm),
      .rsp_o               (rsp),
      .held_valid_o        (held_valid),
      .held_ready_i        (held_ready),
      .held_index_o        (held_index),
      .held_sm_o           (held_sm),
      .held_rsp_o          (held_rsp),
      .error_line_o        (error_line),
      .events_o            (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state of the entries, kept from the commands the testbench sends
  typedef enum int {
    EntryFree,
    EntryWaiting,
    EntryReading,
    EntryClosed,
    EntryReplaying,
    EntryEnding,
    EntryAtomic
  } entry_phase_e;

  entry_phase_e                     phase           [          Mshrs];
  logic         [LineAddrWidth-1:0] line            [          Mshrs];
  logic         [MaxFrameWidth-1:0] frame           [          Mshrs];
  logic         [      Sectors-1:0] fill_sectors    [          Mshrs];
  bit                               victim_dirty    [          Mshrs];
  bit                               readout_sent    [          Mshrs];
  bit                               fill_error      [          Mshrs];
  int                               beats_sent      [          Mshrs];
  target_t                          targets         [          Mshrs] [      $];
  bit                               has_data        [          Mshrs] [      $];
  logic         [   SectorBits-1:0] store_data      [          Mshrs] [      $];
  int                               next_target     [          Mshrs];
  int                               first_store     [          Mshrs];
  int                               replay_rank     [          Mshrs];
  int                               alloc_cycle     [          Mshrs];
  int                               fills_of        [          Mshrs];

  // data unit drains: one at a time, the start cycle of the last one done
  bit                               drain_active;
  int                               drain_left;
  int                               drain_began;
  int                               drain_last_done;

  // job waits of the entries and the jobs the testbench keeps live
  bit                               victim_wait     [          Mshrs];
  int                               victim_job      [          Mshrs];
  bit                               own_wait        [          Mshrs];
  int                               own_job         [          Mshrs];
  bit                               had_wait        [          Mshrs];
  bit                               job_live        [           Jobs];
  int                               job_death       [           Jobs];
  int                               job_reusable    [           Jobs];
  int                               done_now;

  // write-back entries and trackers
  bit                               wb_used         [    Cfg.WbLines];
  int                               wb_tracker      [    Cfg.WbLines];
  logic         [LineAddrWidth-1:0] wb_line         [    Cfg.WbLines];
  logic         [      Sectors-1:0] wb_dirty        [    Cfg.WbLines];
  logic         [   SectorBits-1:0] wb_data         [    Cfg.WbLines] [Sectors];
  logic         [      Sectors-1:0] wb_written      [    Cfg.WbLines];
  int                               wb_owner        [    Cfg.WbLines];
  bit                               tracker_live    [   Cfg.Trackers];
  bit                               tracker_seen    [   Cfg.Trackers];
  logic         [LineAddrWidth-1:0] tracker_line    [   Cfg.Trackers];
  int                               pool_owner      [Cfg.PoolEntries];
  logic         [LineAddrWidth-1:0] error_lines     [              $];

  // queues of expected traffic
  typedef struct {
    int index;
    int beat;
    logic [AxiDataWidth-1:0] data;
  } fill_expect_t;
  fill_expect_t fill_expect[$];
  int           drain_order[$];
  int           w_order    [$];
  int           w_beat;
  typedef struct {
    int time_due;
    int index;
  } event_t;
  event_t filldone_due              [    $];
  event_t free_due                  [    $];
  event_t b_due                     [    $];
  int     reads_open                [    $];
  int     read_due                  [Mshrs];
  int     readout_queue             [    $];
  int     readout_sector            [    $];

  bit     r_taken;
  bit     wb_write_taken;
  int     readout_pending           [    $];

  int     cycle;
  int     errors;
  int     allocs;
  int     appends;
  int     fills_checked;
  int     filldones_checked;
  int     targets_checked;
  int     writebacks_checked;
  int     w_beats_checked;
  int     fill_errors_expected;
  int     fill_error_events;
  int     writeback_events;
  int     writeback_errors_expected;
  int     writeback_error_events;
  int     frees;
  int     unblocks;
  int     writebacks_run;
  int     reads_behind_writes;
  int     appends_after_last_beat;
  int     pool_reused_early;
  int     waits_set;
  int     waits_cleared_at_alloc;
  int     reads_after_waits;
  int     tracker_hits;
  int     tracker_misses;
  int     held_target_cycles;
  int     passes_while_held;
  int     replay_count;
  bit     hold_seen;
  int     gated_since_hold;
  int     gated_reads;
  int     stores_while_held;
  int     reads_overtaken;
  int     directed_checks;
  int     throughs_checked;
  int     through_beats_checked;
  int     acks_checked;
  int     held_acks_checked;
  int     ack_errors_checked;
  int     atomics_sent;
  int     atomics_answered;
  int     atomic_errors_checked;
  int     targetless_allocs;
  int     last_write_index;
  int     last_write_cycle;
  int     status_after_write;
  int     status_no_read;
  int     status_one_reader;
  int     status_many_readers;
  int     drains_run;
  int     beats_before_drain;
  int     passes_while_busy;
  int     passes_not_busy;
  bit     traffic_on;

  // directed stimulus, taken by drive in place of the random one
  typedef struct {
    bit                       valid;
    logic [LineAddrWidth-1:0] line;
    bit                       targetless;
    bit                       system_atomic;
    bit                       dirty;
    logic [LineAddrWidth-1:0] victim;
    req_kind_e                kind;
    bit                       wait_victim;
    int                       victim_job;
    bit                       wait_own;
    int                       own_job;
    int                       done_job;
    int                       sm;
  } alloc_request_t;

  bit                                 directed_on;
  alloc_request_t                     forced_alloc;
  int                                 forced_alloc_index;
  bit                                 forced_append;
  int                                 forced_append_index;
  req_kind_e                          forced_append_kind;
  int                                 forced_append_sm;
  int                                 forced_done;
  bit                                 forced_cam;
  logic           [LineAddrWidth-1:0] forced_cam_line;
  bit                                 forced_hold;
  bit                                 forced_inject_ready;
  bit                                 forced_busy;

  // system scope: write-throughs and their acknowledges, and atomics sent on the amo port
  typedef struct {
    rsp_kind_e                  kind;
    status_e                    status;
    logic [SmIdWidth-1:0]       sm;
    logic [ReqTagWidth-1:0]     tag;
    bit                         hold;
    logic [MaxHeldIdWidth-1:0]  held;
    logic [AmoOperandWidth-1:0] data;
    int                         index;
  } answer_t;

  typedef struct {
    bit                       valid;
    logic [LineAddrWidth-1:0] line;
    int                       sector;
    logic [SectorBytes-1:0]   strobe;
    bit                       hold;
  } through_request_t;

  bit                                 wb_through            [ Cfg.WbLines];
  int                                 wb_sector             [ Cfg.WbLines];
  logic             [SectorBytes-1:0] wb_strobe             [ Cfg.WbLines];
  bit                                 tracker_through       [Cfg.Trackers];
  bit                                 tracker_issued        [Cfg.Trackers];
  answer_t                            ack_of                [Cfg.Trackers];
  answer_t                            answers               [           $];
  bit                                 atomic_sent           [       Mshrs];
  logic             [  AddrWidth-1:0] atomic_addr           [       Mshrs];
  target_t                            atomic_target         [       Mshrs];
  logic             [ SectorBits-1:0] atomic_data           [       Mshrs];
  event_t                             amo_due               [           $];
  int                                 atomics_open;
  int                                 atomic_answered;
  int                                 atomic_answered_cycle;
  through_request_t                   forced_through;
  bit                                 system_traffic;
  bit                                 drain_hold;
  bit                                 drain_release_one;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // a live job, or the one dying in this cycle, which t3 still saw live
  function automatic int pick_job(int exclude);
    int start;
    if (done_now >= 0 && done_now != exclude && $urandom_range(3) == 0) return done_now;
    start = $urandom_range(Jobs - 1);
    for (int k = 0; k < Jobs; k++) begin
      int j;
      j = (start + k) % Jobs;
      if (job_live[j] && j != exclude) return j;
    end
    return -1;
  endfunction

  function automatic void clear_waits(int job);
    for (int i = 0; i < Mshrs; i++) begin
      if (victim_wait[i] && victim_job[i] == job) victim_wait[i] = 1'b0;
      if (own_wait[i] && own_job[i] == job) own_wait[i] = 1'b0;
    end
  endfunction

  function automatic logic [AxiDataWidth-1:0] beat_pattern(logic [LineAddrWidth-1:0] address,
                                                           int beat);
    logic [AxiDataWidth-1:0] value;
    for (int w = 0; w < AxiDataWidth / 32; w++) begin
      value[w*32+:32] = 32'(address) * 32'h9e37_79b9 + 32'(beat) * 32'h0101_0001 + 32'(w);
    end
    return value;
  endfunction

  function automatic logic [SectorBits-1:0] random_sector();
    logic [SectorBits-1:0] value;
    for (int w = 0; w < SectorBits / 32; w++) begin
      value[w*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic bit line_in_mshr(logic [LineAddrWidth-1:0] address);
    for (int i = 0; i < Mshrs; i++) begin
      if (phase[i] != EntryFree && line[i] == address) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_in_tracker(logic [LineAddrWidth-1:0] address);
    for (int t = 0; t < Cfg.Trackers; t++) begin
      if (tracker_live[t] && tracker_line[t] == address) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [LineAddrWidth-1:0] pick_line();
    return LineAddrWidth'(41'h1_0000_0000 + 41'($urandom_range(LineSpace - 1)) * 41'h0000_0123);
  endfunction

  function automatic target_t random_target(bit reads_only, bit pool_free, output bit with_data);
    target_t target;
    int kind_draw;
    target = '0;
    kind_draw = $urandom_range(9);
    if (reads_only || !pool_free || kind_draw < 6) begin
      target.kind = ReqRead;
    end else if (kind_draw < 8) begin
      target.kind = ReqWrite;
    end else begin
      target.kind = ReqAtomic;
    end
    target.scope    = scope_e'($urandom_range(2));
    target.sm       = SmIdWidth'($urandom_range(Cfg.NumSm - 1));
    target.tag      = ReqTagWidth'($urandom());
    target.sector   = SectorIdxWidth'($urandom());
    target.offset   = ByteIdxWidth'($urandom());
    target.mask     = SectorBytes'({$urandom(), $urandom()});
    target.amo_op   = amo_op_e'($urandom_range(9));
    target.amo_size = amo_size_e'($urandom_range(1));
    with_data       = target.kind != ReqRead;
    return target;
  endfunction

  // expected fill-done operation, computed from the targets the testbench sent
  function automatic void check_filldone(int index, op_t op);
    fill_target_t descriptor;
    logic [MaxSm-1:0] sms;
    int first_update;
    bit remaining;
    first_update = targets[index].size();
    for (int j = targets[index].size() - 1; j >= 0; j--) begin
      if (targets[index][j].kind != ReqRead) first_update = j;
    end
    remaining = !fill_error[index] && first_update < targets[index].size();
    sms = '0;
    if (op.src != SrcMshr || op.line != line[index] || op.set != set_hash(
            Cfg, line[index]
        ) || op.error != fill_error[index] || op.fill_sectors != fill_sectors[index] ||
            op.last != !remaining) begin
      fail($sformatf("fill-done header of entry %0d", index));
    end
    for (int j = 0; j < Cfg.Targets; j++) begin
      descriptor = op.req.data[j*FillTargetWidth+:FillTargetWidth];
      if (j < targets[index].size() && (fill_error[index] || j < first_update)) begin
        sms[targets[index][j].sm] = 1'b1;
        if (!descriptor.valid || descriptor.kind != targets[index][j].kind || descriptor.tracked ||
            descriptor.hint || descriptor.system != (targets[index][j].scope == ScopeSystem) ||
            descriptor.sm != targets[index][j].sm || descriptor.tag != targets[index][j].tag ||
            descriptor.sector != targets[index][j].sector) begin
          fail($sformatf("fill-done descriptor %0d of entry %0d", j, index));
        end
      end else if (descriptor.valid) begin
        fail($sformatf("fill-done descriptor %0d of entry %0d should be empty", j, index));
      end
    end
    if (op.read_sms != sms) fail($sformatf("fill-done read_sms of entry %0d", index));
    next_target[index] = remaining ? first_update : targets[index].size();
    first_store[index] = first_update;
    phase[index] = remaining ? EntryReplaying : EntryEnding;
    filldone_due.push_back('{time_due: cycle + $urandom_range(3, 8), index: index});
    filldones_checked++;
  endfunction

  function automatic void check_target(int index, op_t op);
    int j;
    target_t target;
    req_t expected;
    bit mismatch;
    j = next_target[index];
    if (phase[index] != EntryReplaying || j >= targets[index].size()) begin
      fail($sformatf("unexpected target operation for entry %0d", index));
      return;
    end
    target = targets[index][j];
    expected = '0;
    expected.kind = target.kind;
    expected.scope = target.scope;
    expected.sm = target.sm;
    expected.tag = target.tag;
    expected.addr = {line[index], target.sector, target.offset};
    expected.mask = target.mask;
    expected.data = has_data[index][j] ? store_data[index][j] : op.req.data;
    expected.amo_op = target.amo_op;
    expected.amo_size = target.amo_size;
    mismatch = op.req != expected;
    mismatch |= op.src != SrcMshr || op.line != line[index] || op.error;
    mismatch |= op.set != set_hash(Cfg, line[index]);
    mismatch |= op.last != (j == targets[index].size() - 1);
    if (mismatch) begin
      fail($sformatf("target %0d of entry %0d", j, index));
    end
    next_target[index] = j + 1;
    if (op.last) begin
      phase[index] = EntryEnding;
      free_due.push_back('{time_due: cycle + $urandom_range(3, 8), index: index});
    end
    targets_checked++;
  endfunction

  // drive phase: set inputs for this cycle
  task automatic drive();
    int index;
    bit acted;

    alloc_valid        = 1'b0;
    append_valid       = 1'b0;
    filldone_valid     = 1'b0;
    free_valid         = 1'b0;
    readout_done_valid = 1'b0;
    b_valid            = 1'b0;
    alloc              = '0;
    append             = '0;
    through_valid      = 1'b0;
    through            = '0;
    amo_done_valid     = 1'b0;
    if (r_taken) r_valid = 1'b0;
    if (wb_write_taken) wb_write_valid = 1'b0;
    r_taken        = 1'b0;
    wb_write_taken = 1'b0;

    // victim readout into the write-back buffer, never in the cycle of its allocation
    if (readout_pending.size() != 0) begin
      readout_done_valid = 1'b1;
      readout_done_wb    = MaxWbIdWidth'(readout_pending.pop_front());
    end
    if (!wb_write_valid && readout_queue.size() != 0) begin
      index           = readout_queue[0];
      wb_write_valid  = 1'b1;
      wb_write.wb     = MaxWbIdWidth'(index);
      wb_write.sector = SectorIdxWidth'(readout_sector[0]);
      wb_write.data   = wb_data[index][readout_sector[0]];
    end

    if (directed_on) begin
      inject_ready = forced_inject_ready;
      fill_ready   = 1'b1;
      ar_ready     = 1'b1;
      aw_ready     = 1'b1;
      w_ready      = 1'b1;
      amo_ready    = 1'b1;
      rsp_ready    = 1'b1;
      held_ready   = 1'b1;
    end else begin
      amo_ready    = $urandom_range(9) < 7;
      rsp_ready    = $urandom_range(9) < 7;
      held_ready   = $urandom_range(9) < 8;
      inject_ready = $urandom_range(9) < 8;
      fill_ready   = $urandom_range(9) < 8;
      ar_ready     = $urandom_range(9) < 7;
      aw_ready     = $urandom_range(9) < 7;
      w_ready      = $urandom_range(9) < 8;
    end
    cam_line   = (directed_on && forced_cam) ? forced_cam_line : pick_line();

    // the data unit ends a drain after a countdown, and a directed check can hold it
    drain_done = 1'b0;
    if (drain_active && (drain_release_one || (!drain_hold && drain_left == 0))) begin
      drain_done = 1'b1;
      drain_release_one = 1'b0;
    end else if (drain_active && drain_left != 0) begin
      drain_left--;
    end

    // data unit backlog, high in short runs
    if (directed_on) begin
      cmd_busy = forced_busy;
    end else if (cmd_busy ? $urandom_range(7) == 0 : $urandom_range(11) == 0) begin
      cmd_busy = !cmd_busy;
    end

    // read slots for targets, low in short runs
    if (directed_on) begin
      target_hold_ok = forced_hold;
    end else if (target_hold_ok ? $urandom_range(49) == 0 : $urandom_range(9) == 0) begin
      target_hold_ok = !target_hold_ok;
    end

    // job deaths, at most one broadcast per cycle, and new jobs while traffic runs
    done_now       = -1;
    job_done_valid = 1'b0;
    if (directed_on) begin
      done_now    = forced_done;
      forced_done = -1;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        if (done_now < 0 && job_live[j] && job_death[j] <= cycle) done_now = j;
      end
      if (traffic_on && $urandom_range(3) == 0) begin
        int start;
        start = $urandom_range(Jobs - 1);
        for (int k = 0; k < Jobs; k++) begin
          int j;
          j = (start + k) % Jobs;
          if (!job_live[j] && j != done_now && job_reusable[j] <= cycle) begin
            job_live[j]  = 1'b1;
            job_death[j] = cycle + $urandom_range(1, JobLife);
            break;
          end
        end
      end
    end

    // t3: one command per cycle, fill-done and free first
    acted = 1'b0;
    if (filldone_due.size() != 0 && filldone_due[0].time_due <= cycle) begin
      index = filldone_due[0].index;
      void'(filldone_due.pop_front());
      filldone_valid = 1'b1;
      filldone_index = MshrIdWidth'(index);
      if (phase[index] == EntryReplaying) replay_rank[index] = replay_count++;
      if (phase[index] == EntryEnding) begin
        free_valid = 1'b1;
        free_index = MshrIdWidth'(index);
        release_entry(index);
      end
      acted = 1'b1;
    end else if (free_due.size() != 0 && free_due[0].time_due <= cycle) begin
      index = free_due[0].index;
      void'(free_due.pop_front());
      free_valid = 1'b1;
      free_index = MshrIdWidth'(index);
      release_entry(index);
      acted = 1'b1;
    end
    if (!acted && forced_alloc.valid) begin
      forced_alloc_index = directed_alloc_step(forced_alloc);
      if (forced_alloc_index >= 0) begin
        forced_alloc.valid = 1'b0;
        if (forced_alloc.done_job >= 0) done_now = forced_alloc.done_job;
      end
    end else if (!acted && forced_append) begin
      if (directed_append_step(forced_append_index, forced_append_kind, forced_append_sm))
        forced_append = 1'b0;
    end else if (!acted && forced_through.valid) begin
      if (wb_ok && tracker_ok) begin
        through_step(forced_through);
        forced_through.valid = 1'b0;
      end
    end else if (!acted && traffic_on && system_traffic && $urandom_range(11) == 0) begin
      try_through();
    end else if (!acted && traffic_on && $urandom_range(2) == 0) begin
      try_alloc();
    end else if (!acted && traffic_on) begin
      try_append();
    end

    // the broadcast also clears a wait named by the allocation of this cycle
    if (done_now >= 0) begin
      job_done_valid = 1'b1;
      job_done_index = JobIdWidth'(done_now);
      if (done_now < Jobs) begin
        job_live[done_now]     = 1'b0;
        job_reusable[done_now] = cycle + JobReuseDelay;
      end
      clear_waits(done_now);
    end

    // write responses; a write-through is answered instead of raising a write-back error
    if (b_due.size() != 0 && b_due[0].time_due <= cycle) begin
      b_valid = 1'b1;
      b_id    = AxiIdWidth'(b_due[0].index);
      b_resp  = ($urandom_range(9) == 0) ? 2'b10 : 2'b00;
      if (tracker_through[b_due[0].index]) begin
        answer_t ack;
        ack = ack_of[b_due[0].index];
        ack.status = b_resp[1] ? StatusBusError : StatusOk;
        answers.push_back(ack);
      end else if (b_resp[1]) begin
        writeback_errors_expected++;
        error_lines.push_back(tracker_line[b_due[0].index]);
      end
      tracker_live[b_due[0].index]   = 1'b0;
      tracker_issued[b_due[0].index] = 1'b0;
      void'(b_due.pop_front());
    end

    // atomic completions from the axi master, one per cycle
    if (amo_due.size() != 0 && amo_due[0].time_due <= cycle) begin
      answer_t result;
      index = amo_due[0].index;
      void'(amo_due.pop_front());
      amo_done_valid = 1'b1;
      amo_done_id = MshrIdWidth'(index);
      amo_done_data = {$urandom(), $urandom()};
      amo_done_error = $urandom_range(7) == 0;
      result = '{
          kind: RspAtomic,
          status: amo_done_error ? StatusBusError : StatusOk,
          sm: atomic_target[index].sm,
          tag: atomic_target[index].tag,
          hold: 1'b0,
          held: '0,
          data: amo_done_data,
          index: index
      };
      answers.push_back(result);
    end

    // read beats, interleaved between open reads
    if (!r_valid && reads_open.size() != 0 && $urandom_range(3) != 0) begin
      int pick;
      pick  = $urandom_range(reads_open.size() - 1);
      index = reads_open[pick];
      if (read_due[index] <= cycle) begin
        r_valid = 1'b1;
        r_id    = AxiIdWidth'(index);
        r_data  = beat_pattern(line[index], beats_sent[index]);
        r_resp  = (!directed_on && $urandom_range(39) == 0) ? 2'b10 : 2'b00;
        r_last  = beats_sent[index] == Beats - 1;
      end
    end
  endtask

  task automatic release_entry(int index);
    for (int p = 0; p < Cfg.PoolEntries; p++) begin
      if (pool_owner[p] == index) pool_owner[p] = -1;
    end
    phase[index] = EntryFree;
    frees++;
  endtask

  // The pool entries of an entry may be offered again once its fill-done pass has gone and its
  // targets are being read out. Data taken too early shows up in the target data check.
  function automatic void take_pool(int index);
    int owner;
    owner = pool_owner[pool_index];
    if (owner >= 0 && phase[owner] != EntryReplaying && phase[owner] != EntryEnding)
      fail($sformatf("offered pool entry %0d is in use", pool_index));
    if (owner >= 0) pool_reused_early++;
    pool_owner[pool_index] = index;
  endfunction

  // one allocation with the victim and waits of the request
  function automatic int start_alloc(alloc_request_t request, target_t target, bit with_data);
    int index;
    index = int'(alloc_index);
    if (phase[index] != EntryFree) begin
      fail($sformatf("offered entry %0d is live", index));
      return -1;
    end
    // a system-scope store miss or atomic carries no target and takes no pool entry
    if (request.targetless || request.system_atomic) with_data = 1'b0;
    if (with_data) begin
      take_pool(index);
      target.pool = MaxPoolIdWidth'(pool_index);
    end

    alloc_valid           = 1'b1;
    alloc.line            = request.line;
    alloc.frame           = MaxFrameWidth'($urandom());
    alloc.new_frame       = 1'($urandom());
    alloc.fill_sectors    = Sectors'($urandom_range(1, (1 << Sectors) - 1));
    alloc.victim_dirty    = request.dirty;
    alloc.target          = target;
    alloc.store_data      = with_data;
    alloc.data            = random_sector();
    alloc.wait_victim     = request.wait_victim;
    alloc.wait_victim_job = JobIdWidth'(request.victim_job);
    alloc.wait_own        = request.wait_own;
    alloc.wait_own_job    = JobIdWidth'(request.own_job);
    alloc.targetless      = request.targetless || request.system_atomic;
    alloc.system_atomic   = request.system_atomic;

    if (line_in_tracker(request.line)) reads_behind_writes++;
    phase[index]        = EntryWaiting;
    alloc_cycle[index]  = cycle;
    last_write_index    = index;
    last_write_cycle    = cycle;
    fills_of[index]     = 0;
    line[index]         = request.line;
    frame[index]        = alloc.frame;
    fill_sectors[index] = alloc.fill_sectors;
    victim_dirty[index] = request.dirty;
    readout_sent[index] = 1'b0;
    fill_error[index]   = 1'b0;
    beats_sent[index]   = 0;
    targets[index]      = {target};
    has_data[index]     = {with_data};
    store_data[index]   = {alloc.data};
    victim_wait[index]  = request.wait_victim;
    victim_job[index]   = request.victim_job;
    own_wait[index]     = request.wait_own;
    own_job[index]      = request.own_job;
    had_wait[index]     = request.wait_victim || request.wait_own;
    if (alloc.targetless) begin
      targets[index].delete();
      has_data[index].delete();
      store_data[index].delete();
      targetless_allocs++;
    end
    if (request.system_atomic) begin
      phase[index]         = EntryAtomic;
      atomic_sent[index]   = 1'b0;
      atomic_target[index] = target;
      atomic_data[index]   = alloc.data;
      atomic_addr[index]   = {request.line, target.sector, target.offset};
      atomics_open++;
    end
    if (request.wait_victim) waits_set++;
    if (request.wait_own) waits_set++;
    if (request.wait_victim && request.victim_job == done_now) waits_cleared_at_alloc++;
    if (request.wait_own && request.own_job == done_now) waits_cleared_at_alloc++;
    allocs++;

    if (request.dirty) begin
      int wb;
      int tracker;
      wb = int'(wb_index);
      tracker = int'(tracker_index);
      if (wb_used[wb]) fail($sformatf("offered write-back entry %0d is in use", wb));
      if (tracker_live[tracker]) fail($sformatf("offered tracker %0d is live", tracker));
      alloc.wb              = MaxWbIdWidth'(wb);
      alloc.tracker         = MaxTrackerIdWidth'(tracker);
      alloc.victim_line     = request.victim;
      wb_used[wb]           = 1'b1;
      wb_tracker[wb]        = tracker;
      wb_line[wb]           = request.victim;
      wb_dirty[wb]          = Sectors'($urandom_range(1, (1 << Sectors) - 1));
      wb_written[wb]        = '0;
      wb_owner[wb]          = index;
      tracker_live[tracker] = 1'b1;
      tracker_line[tracker] = request.victim;
      for (int s = 0; s < Sectors; s++) begin
        wb_data[wb][s] = random_sector();
        if (wb_dirty[wb][s]) begin
          readout_queue.push_back(wb);
          readout_sector.push_back(s);
        end
      end
      wb_through[wb] = 1'b0;
      tracker_through[tracker] = 1'b0;
    end
    return index;
  endfunction

  task automatic try_alloc();
    alloc_request_t request;
    target_t target;
    bit with_data;
    if (!alloc_ok) return;
    request      = read_request(0);
    request.line = pick_line();
    if (line_in_mshr(request.line)) return;
    request.dirty  = wb_ok && tracker_ok && $urandom_range(2) == 0;
    request.victim = pick_line();
    if (request.dirty && (line_in_mshr(
            request.victim
        ) || line_in_tracker(
            request.victim
        ) || request.victim == request.line))
      request.dirty = 1'b0;
    if ($urandom_range(2) == 0) begin
      request.victim_job  = pick_job(-1);
      request.wait_victim = request.victim_job >= 0;
    end
    if ($urandom_range(2) == 0) begin
      request.own_job  = pick_job(request.wait_victim ? request.victim_job : -1);
      request.wait_own = request.own_job >= 0;
    end
    target = random_target(1'b0, pool_ok, with_data);
    if (system_traffic && $urandom_range(9) == 0) request.targetless = 1'b1;
    if (system_traffic && system_ok && atomics_open == 0 && $urandom_range(7) == 0) begin
      request.system_atomic = 1'b1;
      request.wait_victim   = 1'b0;
      request.victim        = request.line;
      request.dirty         = wb_ok && tracker_ok && $urandom_range(1) == 0;
      target                = atomic_request_target();
    end
    void'(start_alloc(request, target, with_data));
  endtask

  // a system-scope atomic: aligned, an operation with an axi5 form
  function automatic target_t atomic_request_target();
    target_t target;
    bit with_data;
    target = random_target(1'b0, 1'b1, with_data);
    target.kind = ReqAtomic;
    target.scope = ScopeSystem;
    target.amo_op = amo_op_e'($urandom_range(9));
    target.offset = target.amo_size == AmoSize64 ? ByteIdxWidth'($urandom_range(3) * 8) :
        ByteIdxWidth'($urandom_range(7) * 4);
    return target;
  endfunction

  // write-through of one sector, taking a write-back entry and a tracker as t3 does
  function automatic void through_step(through_request_t request);
    int wb;
    int tracker;
    answer_t ack;
    wb = int'(wb_index);
    tracker = int'(tracker_index);
    if (wb_used[wb]) fail($sformatf("offered write-back entry %0d is in use", wb));
    if (tracker_live[tracker]) fail($sformatf("offered tracker %0d is live", tracker));
    through_valid               = 1'b1;
    through                     = '0;
    through.line                = request.line;
    through.sector              = SectorIdxWidth'(request.sector);
    through.strobe              = request.strobe;
    through.wb                  = MaxWbIdWidth'(wb);
    through.tracker             = MaxTrackerIdWidth'(tracker);
    through.sm                  = SmIdWidth'($urandom_range(Cfg.NumSm - 1));
    through.tag                 = ReqTagWidth'($urandom());
    through.hold                = request.hold;
    through.held                = MaxHeldIdWidth'($urandom_range(Cfg.HeldResps - 1));
    wb_used[wb]                 = 1'b1;
    wb_tracker[wb]              = tracker;
    wb_line[wb]                 = request.line;
    wb_dirty[wb]                = Sectors'(1) << request.sector;
    wb_written[wb]              = '0;
    wb_owner[wb]                = -1;
    wb_through[wb]              = 1'b1;
    wb_sector[wb]               = request.sector;
    wb_strobe[wb]               = request.strobe;
    wb_data[wb][request.sector] = random_sector();
    readout_queue.push_back(wb);
    readout_sector.push_back(request.sector);
    tracker_live[tracker] = 1'b1;
    tracker_line[tracker] = request.line;
    tracker_through[tracker] = 1'b1;
    ack = '{
        kind: RspWriteAck,
        status: StatusOk,
        sm: through.sm,
        tag: through.tag,
        hold: request.hold,
        held: through.held,
        data: '0,
        index: tracker
    };
    ack_of[tracker] = ack;
  endfunction

  task automatic try_through();
    through_request_t request;
    if (!wb_ok || !tracker_ok) return;
    request.valid = 1'b1;
    request.line  = pick_line();
    if (line_in_mshr(request.line)) return;
    request.sector = $urandom_range(Sectors - 1);
    case ($urandom_range(
        2
    ))
      0: request.strobe = '1;
      1: request.strobe = '0;
      default: request.strobe = SectorBytes'({$urandom()});
    endcase
    request.hold = $urandom_range(1);
    through_step(request);
  endtask

  // a response of the system unit, matched to the expected one with its sm and tag
  function automatic void match_answer(bit on_held, logic [SmIdWidth-1:0] sm, rsp_t response,
                                       logic [MaxHeldIdWidth-1:0] held);
    for (int k = 0; k < answers.size(); k++) begin
      answer_t expected;
      expected = answers[k];
      if (expected.sm != sm || expected.tag != response.tag || expected.kind != response.kind)
        continue;
      if (response.status != expected.status || on_held != expected.hold ||
          (on_held && held != expected.held))
        fail($sformatf(
             "answer to sm %0d tag %0h: status %0d held %0b",
             sm,
             response.tag,
             response.status,
             on_held
             ));
      if (expected.kind == RspAtomic && expected.status == StatusOk &&
          response.data != SectorBits'(expected.data))
        fail($sformatf("atomic result to sm %0d tag %0h", sm, response.tag));
      if (response.tracked || response.hint) fail("system answer tracked or hinted");
      if (expected.kind == RspAtomic) begin
        atomics_answered++;
        if (expected.status != StatusOk) atomic_errors_checked++;
        atomic_answered = expected.index;
        atomic_answered_cycle = cycle;
      end else begin
        acks_checked++;
        if (on_held) held_acks_checked++;
        if (expected.status != StatusOk) ack_errors_checked++;
      end
      answers.delete(k);
      return;
    end
    fail($sformatf("unexpected answer to sm %0d tag %0h kind %0d", sm, response.tag, response.kind
         ));
  endfunction

  function automatic int directed_alloc_step(alloc_request_t request);
    target_t target;
    bit with_data;
    if (!alloc_ok || (request.kind != ReqRead && !pool_ok) || (request.dirty && !(wb_ok && tracker_ok)))
      return -1;
    if (request.system_atomic && !system_ok) return -1;
    target      = random_target(1'b0, 1'b1, with_data);
    target.kind = request.kind;
    if (request.sm >= 0) target.sm = SmIdWidth'(request.sm);
    with_data = request.kind != ReqRead;
    if (request.system_atomic) target = atomic_request_target();
    return start_alloc(request, target, with_data);
  endfunction

  // read targets of an entry as the testbench wrote them, the allocating one included
  function automatic void expected_reads(int index, output bit any, output bit many,
                                         output logic [SmIdWidth-1:0] first);
    any   = 1'b0;
    many  = 1'b0;
    first = '0;
    for (int j = 0; j < targets[index].size(); j++) begin
      if (targets[index][j].kind != ReqRead) continue;
      if (!any) first = targets[index][j].sm;
      else if (targets[index][j].sm != first) many = 1'b1;
      any = 1'b1;
    end
  endfunction

  // Half of the appends look at the entry written in the cycle before, as T3 does for the op
  // behind an allocation or append of its line.
  task automatic try_append();
    int index;
    target_t target;
    bit with_data;
    bit read_any;
    bit read_many;
    logic [SmIdWidth-1:0] read_sm;
    index = $urandom_range(Mshrs - 1);
    if (last_write_cycle == cycle - 1 && $urandom_range(1) == 0) index = last_write_index;
    status_index = MshrIdWidth'(index);
    #1;
    if (status.valid != (phase[index] != EntryFree)) begin
      fail($sformatf("status valid of entry %0d", index));
    end
    if (phase[index] == EntryFree) return;
    if (status.line != line[index]) fail($sformatf("status line of entry %0d", index));
    if (status.full != (targets[index].size() == Cfg.Targets))
      fail($sformatf("status full of entry %0d", index));
    if (phase[index] >= EntryReplaying && !status.closed)
      fail($sformatf("entry %0d not closed", index));
    if (phase[index] == EntryWaiting && status.closed)
      fail($sformatf("entry %0d closed early", index));
    expected_reads(index, read_any, read_many, read_sm);
    if (status.read_any != read_any || status.read_many != read_many ||
        (read_any && status.read_sm != read_sm))
      fail($sformatf(
           "read targets of entry %0d: any %0b many %0b sm %0d",
           index,
           status.read_any,
           status.read_many,
           status.read_sm
           ));
    if (last_write_cycle == cycle - 1 && last_write_index == index) status_after_write++;
    if (!read_any) status_no_read++;
    else if (read_many) status_many_readers++;
    else status_one_reader++;
    if (status.closed || status.full) return;
    target = random_target(1'b0, pool_ok, with_data);
    // a read of the first reader now and then, so that entries with one reader stay common
    if (read_any && target.kind == ReqRead && $urandom_range(1) == 0) target.sm = read_sm;
    if (phase[index] == EntryClosed) appends_after_last_beat++;
    add_target(index, target, with_data);
  endtask

  function automatic void add_target(int index, target_t target, bit with_data);
    if (with_data) begin
      take_pool(index);
      target.pool = MaxPoolIdWidth'(pool_index);
    end
    append_valid      = 1'b1;
    append.mshr       = MaxMshrIdWidth'(index);
    append.target     = target;
    append.store_data = with_data;
    append.data       = random_sector();
    targets[index].push_back(target);
    has_data[index].push_back(with_data);
    store_data[index].push_back(append.data);
    last_write_index = index;
    last_write_cycle = cycle;
    appends++;
  endfunction

  // only while the read of the entry has delivered no beat, so the entry is surely open
  function automatic bit directed_append_step(int index, req_kind_e kind, int sm);
    target_t target;
    bit with_data;
    if (!(phase[index] inside {EntryWaiting, EntryReading}) || beats_sent[index] != 0 ||
        targets[index].size() == Cfg.Targets) begin
      fail($sformatf("directed append to entry %0d that may be closed", index));
      return 1'b1;
    end
    if (kind != ReqRead && !pool_ok) return 1'b0;
    target      = random_target(1'b0, 1'b1, with_data);
    target.kind = kind;
    if (sm >= 0) target.sm = SmIdWidth'(sm);
    with_data = kind != ReqRead;
    add_target(index, target, with_data);
    return 1'b1;
  endfunction

  // sample phase: every valid and ready pair seen here completes at the coming edge
  task automatic sample ();
    int index;

    // drains: a done ends the current one, a start begins the next
    if (drain_done) begin
      drain_active    = 1'b0;
      drain_last_done = drain_began;
      drains_run++;
    end
    if (drain_start) begin
      if (drain_active) fail("drain started while one runs");
      drain_active = 1'b1;
      drain_began  = cycle;
      if (directed_on) drain_left = 0;
      else drain_left = ($urandom_range(9) == 0) ? $urandom_range(8, 60) : $urandom_range(3);
    end

    // line lookup against the reference entries
    begin
      bit expected_hit;
      int expected_index;
      expected_hit   = 1'b0;
      expected_index = 0;
      for (int i = 0; i < Mshrs; i++) begin
        if ((phase[i] != EntryFree || (free_valid && free_index == MshrIdWidth'(i))) && line[i] == cam_line) begin
          expected_hit   = 1'b1;
          expected_index = i;
        end
      end
      if (alloc_valid && alloc.line == cam_line) begin
        expected_hit = 1'b0;
        for (int i = 0; i < Mshrs; i++) begin
          if ((phase[i] != EntryFree || (free_valid && free_index == MshrIdWidth'(i))) && line[i] == cam_line &&
              i != int'(alloc_index)) begin
            expected_hit = 1'b1;
          end
        end
      end
      if (cam_hit != expected_hit || (cam_hit && int'(cam_index) != expected_index)) begin
        fail("cam result");
      end
    end

    // write tracker lookup, against the trackers live before this cycle's commands
    begin
      bit expected_hit;
      expected_hit = 1'b0;
      for (int t = 0; t < Cfg.Trackers; t++) begin
        if (tracker_seen[t] && tracker_line[t] == cam_line) expected_hit = 1'b1;
      end
      if (tracker_cam_hit !== expected_hit) fail("tracker cam result");
      if (expected_hit) tracker_hits++;
      else tracker_misses++;
    end

    if (ar_valid && ar_ready) begin
      index = int'(ar_id);
      if (phase[index] != EntryWaiting || ar_line != line[index]) begin
        fail($sformatf("read for entry %0d", index));
      end
      if (victim_dirty[index] && !readout_sent[index])
        fail($sformatf("read of entry %0d before its readout", index));
      if (line_in_tracker(line[index]))
        fail($sformatf("read of entry %0d while its line is written", index));
      if (victim_wait[index] || own_wait[index])
        fail($sformatf("read of entry %0d before its jobs completed", index));
      if (had_wait[index]) reads_after_waits++;
      phase[index] = EntryReading;
      read_due[index] = cycle + $urandom_range(4, 40);
      reads_open.push_back(index);
    end

    if (r_valid && r_ready) begin
      index = int'(r_id);
      if (drain_last_done <= alloc_cycle[index]) beats_before_drain++;
      if (r_resp[1]) fill_error[index] = 1'b1;
      if (fill_sectors[index][beats_sent[index]/BeatsPerSector]) begin
        fill_expect.push_back('{index: index, beat: beats_sent[index], data: r_data});
      end
      beats_sent[index]++;
      if (beats_sent[index] == Beats) begin
        phase[index] = EntryClosed;
        foreach (reads_open[k]) begin
          if (reads_open[k] == index) begin
            reads_open.delete(k);
            break;
          end
        end
        if (fill_error[index]) fill_errors_expected++;
      end
      r_taken = 1'b1;
    end

    if (fill_valid && fill_ready) begin
      if (fill_expect.size() == 0) begin
        fail("fill write with none expected");
      end else begin
        fill_expect_t expected;
        int half;
        expected = fill_expect.pop_front();
        half = expected.beat % BeatsPerSector;
        // a drain that began after the allocation must be over, or the frame may still have reads
        if (drain_last_done <= alloc_cycle[expected.index])
          fail($sformatf(
               "fill write of entry %0d before a drain after its allocation", expected.index));
        if (fill.frame != frame[expected.index] ||
            fill.sector != SectorIdxWidth'(expected.beat / BeatsPerSector) ||
            fill.lanes != ((BeatsPerSector == 1) ? 2'b11 : (half == 0 ? 2'b01 : 2'b10)) ||
            fill.data[half*AxiDataWidth+:AxiDataWidth] != expected.data) begin
          fail($sformatf("fill write of entry %0d beat %0d", expected.index, expected.beat));
        end
        fills_checked++;
        fills_of[expected.index]++;
      end
    end

    if (!target_hold_ok) begin
      for (int i = 0; i < Mshrs; i++) begin
        if (phase[i] == EntryReplaying) begin
          held_target_cycles++;
          break;
        end
      end
    end

    // a read behind its entry's store or atomic may need a read slot, and goes only within the
    // margin of the last cycle with target_hold_ok high, while stores and other entries go on
    begin
      bit gated;
      gated = 1'b0;
      if (inject_valid && inject_ready && inject_op.op_type == OpTarget) begin
        int j;
        index = int'(inject_op.mshr);
        j = next_target[index];
        if (phase[index] == EntryReplaying && j < targets[index].size()) begin
          gated = j > first_store[index] && targets[index][j].kind == ReqRead;
          if (!gated && !target_hold_ok && targets[index][j].kind != ReqRead) stores_while_held++;
        end
        if (gated && (!hold_seen || gated_since_hold > ReadsAhead)) begin
          fail($sformatf(
               "read target of entry %0d injected %0d reads after the read slots were last offered",
               index,
               gated_since_hold
               ));
        end
        if (gated) gated_reads++;
        for (int i = 0; i < Mshrs; i++) begin
          int k;
          k = next_target[i];
          if (i != index && phase[i] == EntryReplaying && replay_rank[i] < replay_rank[index] &&
              k > first_store[i] && k < targets[i].size() && targets[i][k].kind == ReqRead) begin
            reads_overtaken++;
            break;
          end
        end
      end
      if (target_hold_ok) gated_since_hold = int'(gated);
      else gated_since_hold += int'(gated);
      hold_seen |= target_hold_ok;
    end

    if (inject_valid && inject_ready) begin
      index = int'(inject_op.mshr);
      if (inject_op.op_type == OpFillDone && !target_hold_ok) passes_while_held++;
      if (inject_op.op_type == OpFillDone && cmd_busy) passes_while_busy++;
      if (inject_op.op_type == OpFillDone && !cmd_busy) passes_not_busy++;
      if (inject_op.op_type == OpFillDone) begin
        if (phase[index] != EntryClosed)
          fail($sformatf("fill-done for entry %0d before its last beat", index));
        else check_filldone(index, inject_op);
      end else if (inject_op.op_type == OpTarget) begin
        check_target(index, inject_op);
      end else begin
        fail("unexpected operation type");
      end
    end

    if (wb_write_valid && wb_write_ready) begin
      index = int'(wb_write.wb);
      wb_written[index][wb_write.sector] = 1'b1;
      void'(readout_queue.pop_front());
      void'(readout_sector.pop_front());
      if (wb_written[index] == wb_dirty[index]) begin
        readout_pending.push_back(index);
        if (wb_owner[index] >= 0) readout_sent[wb_owner[index]] = 1'b1;
        drain_order.push_back(index);
        w_order.push_back(index);
      end
      wb_write_taken = 1'b1;
    end

    if (aw_valid && aw_ready) begin
      if (drain_order.size() == 0) begin
        fail("write address with no drain expected");
      end else begin
        index = drain_order.pop_front();
        if (int'(aw_id) != wb_tracker[index] || aw_line != wb_line[index] ||
            aw_sector != wb_through[index] ||
            (wb_through[index] && int'(aw_sector_index) != wb_sector[index]))
          fail($sformatf("write address of entry %0d", index));
        // one write per line on axi, in the order the writes were made
        for (int t = 0; t < Cfg.Trackers; t++) begin
          if (tracker_issued[t] && tracker_line[t] == aw_line)
            fail($sformatf("write of entry %0d while tracker %0d of its line awaits b", index, t));
        end
        tracker_issued[wb_tracker[index]] = 1'b1;
        b_due.push_back('{time_due: cycle + $urandom_range(5, 60), index: wb_tracker[index]});
        if (wb_through[index]) begin
          throughs_checked++;
        end else begin
          writebacks_checked++;
          writebacks_run++;
        end
      end
    end

    if (w_valid && w_ready) begin
      if (w_order.size() == 0) begin
        fail("write data with no drain expected");
      end else begin
        int sector;
        int half;
        index  = w_order[0];
        sector = w_beat / BeatsPerSector;
        half   = w_beat % BeatsPerSector;
        if (wb_through[index]) begin
          // a write-through carries its one sector with the strobes of the store
          sector = wb_sector[index];
          if (w_strb != wb_strobe[index][half*AxiStrbWidth+:AxiStrbWidth] ||
              w_data != wb_data[index][sector][half*AxiDataWidth+:AxiDataWidth] ||
              w_last != (w_beat == BeatsPerSector - 1)) begin
            fail($sformatf("write-through beat %0d of entry %0d", w_beat, index));
          end
          through_beats_checked++;
        end else if (w_strb != {AxiStrbWidth{wb_dirty[index][sector]}} ||
            (wb_dirty[index][sector] && w_data != wb_data[index][sector][half*AxiDataWidth+:AxiDataWidth]) ||
            w_last != (w_beat == Beats - 1)) begin
          fail($sformatf("write beat %0d of entry %0d", w_beat, index));
        end
        w_beats_checked++;
        w_beat++;
        if (w_beat == (wb_through[index] ? BeatsPerSector : Beats)) begin
          w_beat = 0;
          void'(w_order.pop_front());
          wb_used[index] = 1'b0;
        end
      end
    end

    // atomics leave once the readout, the jobs and every write of the line are done
    if (amo_valid && amo_ready) begin
      index = int'(amo_id);
      if (phase[index] != EntryAtomic || atomic_sent[index]) begin
        fail($sformatf("atomic of entry %0d", index));
      end else begin
        target_t target;
        target = atomic_target[index];
        if (victim_dirty[index] && !readout_sent[index])
          fail($sformatf("atomic of entry %0d before its readout", index));
        if (line_in_tracker(line[index]))
          fail($sformatf("atomic of entry %0d while its line is written", index));
        if (victim_wait[index] || own_wait[index])
          fail($sformatf("atomic of entry %0d before its jobs completed", index));
        if (amo_addr != atomic_addr[index] || amo_op != target.amo_op ||
            amo_size != target.amo_size ||
            amo_operand != atomic_data[index][AmoOperandWidth-1:0] ||
            amo_compare != atomic_data[index][2*AmoOperandWidth-1:AmoOperandWidth])
          fail($sformatf("atomic request of entry %0d", index));
        atomic_sent[index] = 1'b1;
        atomics_sent++;
        amo_due.push_back('{time_due: cycle + $urandom_range(2, 30), index: index});
      end
    end
    if (ar_valid && phase[int'(ar_id)] == EntryAtomic) fail("read address of an atomic entry");

    if (rsp_valid && rsp_ready) match_answer(1'b0, rsp_sm, rsp, '0);
    if (held_valid && held_ready) match_answer(1'b1, held_sm, held_rsp, held_index);

    // an answered atomic frees its entry in a later cycle without a free from t3
    if (atomic_answered >= 0 && cycle > atomic_answered_cycle && !free_valid) begin
      release_entry(atomic_answered);
      atomics_open--;
      atomic_answered = -1;
    end

    if (events.fill_error) fill_error_events++;
    if (events.writeback) writeback_events++;
    if (events.writeback_error) begin
      writeback_error_events++;
      if (error_lines.size() == 0 || error_line != error_lines[0])
        fail("error line of a failed write-back");
      if (error_lines.size() != 0) void'(error_lines.pop_front());
    end
    if (unblock) unblocks++;
    tracker_seen = tracker_live;
  endtask

  task automatic reset_model();
    for (int i = 0; i < Mshrs; i++) begin
      phase[i] = EntryFree;
      targets[i].delete();
      has_data[i].delete();
      store_data[i].delete();
    end
    for (int w = 0; w < Cfg.WbLines; w++) wb_used[w] = 1'b0;
    for (int t = 0; t < Cfg.Trackers; t++) begin
      tracker_live[t] = 1'b0;
      tracker_seen[t] = 1'b0;
    end
    for (int p = 0; p < Cfg.PoolEntries; p++) pool_owner[p] = -1;
    for (int i = 0; i < Mshrs; i++) begin
      victim_wait[i] = 1'b0;
      own_wait[i]    = 1'b0;
      had_wait[i]    = 1'b0;
    end
    for (int j = 0; j < Jobs; j++) begin
      job_live[j]     = 1'b0;
      job_reusable[j] = 0;
    end
    done_now            = -1;
    last_write_index    = 0;
    last_write_cycle    = -2;
    forced_alloc.valid  = 1'b0;
    forced_append       = 1'b0;
    forced_append_sm    = -1;
    forced_done         = -1;
    forced_cam          = 1'b0;
    forced_hold         = 1'b1;
    forced_inject_ready = 1'b1;
    forced_busy         = 1'b0;
    drain_hold          = 1'b0;
    drain_release_one   = 1'b0;
    drain_active        = 1'b0;
    drain_left          = 0;
    drain_began         = -1;
    drain_last_done     = -1;
    fill_expect.delete();
    forced_through.valid = 1'b0;
    atomics_open = 0;
    atomic_answered = -1;
    for (int t = 0; t < Cfg.Trackers; t++) begin
      tracker_through[t] = 1'b0;
      tracker_issued[t]  = 1'b0;
    end
    answers.delete();
    amo_due.delete();
    drain_order.delete();
    w_order.delete();
    filldone_due.delete();
    free_due.delete();
    b_due.delete();
    reads_open.delete();
    readout_queue.delete();
    readout_sector.delete();
    readout_pending.delete();
    error_lines.delete();
    w_beat = 0;
    hold_seen = 1'b0;
    replay_count = 0;
    gated_since_hold = 0;
    r_valid = 1'b0;
    wb_write_valid = 1'b0;
    r_taken = 1'b0;
    wb_write_taken = 1'b0;
    fill_errors_expected = 0;
    fill_error_events = 0;
    writeback_events = 0;
    writebacks_run = 0;
    writeback_errors_expected = 0;
    writeback_error_events = 0;
  endtask

  task automatic idle_inputs();
    alloc_valid        = 1'b0;
    append_valid       = 1'b0;
    filldone_valid     = 1'b0;
    free_valid         = 1'b0;
    readout_done_valid = 1'b0;
    b_valid            = 1'b0;
    r_valid            = 1'b0;
    wb_write_valid     = 1'b0;
    inject_ready       = 1'b0;
    fill_ready         = 1'b0;
    ar_ready           = 1'b0;
    aw_ready           = 1'b0;
    w_ready            = 1'b0;
    alloc              = '0;
    append             = '0;
    cam_line           = '0;
    status_index       = '0;
    filldone_index     = '0;
    free_index         = '0;
    readout_done_wb    = '0;
    r_id               = '0;
    r_data             = '0;
    r_resp             = '0;
    r_last             = 1'b0;
    b_id               = '0;
    b_resp             = '0;
    wb_write           = '0;
    job_done_valid     = 1'b0;
    job_done_index     = '0;
    target_hold_ok     = 1'b1;
    drain_done         = 1'b0;
    cmd_busy           = 1'b0;
    through_valid      = 1'b0;
    through            = '0;
    amo_ready          = 1'b0;
    amo_done_valid     = 1'b0;
    amo_done_id        = '0;
    amo_done_data      = '0;
    amo_done_error     = 1'b0;
    rsp_ready          = 1'b0;
    held_ready         = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    drive();
    @(negedge clk);
    sample ();
  endtask

  function automatic int live_entries();
    int count;
    count = 0;
    for (int i = 0; i < Mshrs; i++) if (phase[i] != EntryFree) count++;
    return count;
  endfunction

  task automatic check_quiet(string when);
    if (inject_valid || fill_valid || ar_valid || aw_valid || w_valid || r_ready || wb_write_ready ||
        alloc_ok || pool_ok || wb_ok || tracker_ok || tracker_cam_hit || unblock || drain_start ||
        system_ok || amo_valid || rsp_valid || held_valid || events != '0) begin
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

  // directed checks start from reset with every ready high and no random command
  function automatic logic [LineAddrWidth-1:0] directed_line(int number);
    return LineAddrWidth'(41'h2_0000_0000 + 41'(number) * 41'h0000_0457);
  endfunction

  function automatic alloc_request_t read_request(int number);
    alloc_request_t request;
    request.valid       = 1'b0;
    request.line        = directed_line(number);
    request.dirty       = 1'b0;
    request.victim      = '0;
    request.kind        = ReqRead;
    request.wait_victim = 1'b0;
    request.victim_job  = -1;
    request.wait_own    = 1'b0;
    request.own_job     = -1;
    request.done_job    = -1;
    request.sm          = -1;
    return request;
  endfunction

  task automatic directed_alloc(alloc_request_t request, output int index);
    request.valid = 1'b1;
    forced_alloc  = request;
    for (int c = 0; c < EventBound && forced_alloc.valid; c++) step();
    if (forced_alloc.valid) $fatal(1, "cycle %0d: directed allocation never taken", cycle);
    index = forced_alloc_index;
  endtask

  task automatic directed_append(int index, req_kind_e kind, int sm);
    forced_append       = 1'b1;
    forced_append_index = index;
    forced_append_kind  = kind;
    forced_append_sm    = sm;
    for (int c = 0; c < EventBound && forced_append; c++) step();
    if (forced_append) $fatal(1, "cycle %0d: directed append never taken", cycle);
  endtask

  task automatic directed_done(int job);
    forced_done = job;
    step();
  endtask

  task automatic expect_no_read(int index, int cycles, string what);
    repeat (cycles) step();
    if (phase[index] != EntryWaiting) fail($sformatf("%s: entry %0d read too early", what, index));
    else directed_checks++;
  endtask

  task automatic expect_read(int index, string what);
    for (int c = 0; c < ReadBound && phase[index] == EntryWaiting; c++) step();
    if (phase[index] == EntryWaiting) fail($sformatf("%s: entry %0d not read", what, index));
    else directed_checks++;
  endtask

  function automatic bit traffic_left();
    return live_entries() != 0 || drain_order.size() != 0 || w_order.size() != 0 || b_due.size() != 0 ||
        answers.size() != 0 || amo_due.size() != 0;
  endfunction

  task automatic settle(string what);
    int c;
    for (c = 0; c < EventBound && traffic_left(); c++) step();
    if (c == EventBound) $fatal(1, "cycle %0d: %s did not complete", cycle, what);
  endtask

  task automatic directed_job_waits();
    alloc_request_t request;
    int first;
    int second;
    directed_on         = 1'b1;

    // both waits, an unrelated done first
    request             = read_request(1);
    request.wait_victim = 1'b1;
    request.victim_job  = 3;
    request.wait_own    = 1'b1;
    request.own_job     = 7;
    directed_alloc(request, first);
    expect_no_read(first, WaitCycles, "two waits");
    directed_done(5);
    expect_no_read(first, WaitCycles, "unrelated done");
    directed_done(3);
    expect_no_read(first, WaitCycles, "own job still live");
    directed_done(7);
    expect_read(first, "both jobs done");

    // done in the allocation cycle
    request             = read_request(2);
    request.wait_victim = 1'b1;
    request.victim_job  = 9;
    request.done_job    = 9;
    directed_alloc(request, first);
    expect_read(first, "done in the allocation cycle");

    // done in the allocation cycle for one of two waits
    request             = read_request(3);
    request.wait_victim = 1'b1;
    request.victim_job  = 10;
    request.wait_own    = 1'b1;
    request.own_job     = 11;
    request.done_job    = 11;
    directed_alloc(request, first);
    expect_no_read(first, WaitCycles, "victim job still live");
    directed_done(10);
    expect_read(first, "victim job done");

    // two entries, each released by its own job only
    request          = read_request(4);
    request.wait_own = 1'b1;
    request.own_job  = 12;
    directed_alloc(request, first);
    request          = read_request(5);
    request.wait_own = 1'b1;
    request.own_job  = 13;
    directed_alloc(request, second);
    directed_done(13);
    expect_read(second, "second entry's job done");
    expect_no_read(first, WaitCycles, "first entry's job still live");
    directed_done(12);
    expect_read(first, "first entry's job done");

    // dirty victim read out while the victim's job is live
    request             = read_request(6);
    request.dirty       = 1'b1;
    request.victim      = directed_line(7);
    request.wait_victim = 1'b1;
    request.victim_job  = 14;
    directed_alloc(request, first);
    expect_no_read(first, 2 * WaitCycles, "readout done, victim job live");
    if (!readout_sent[first]) fail("victim readout did not complete while the job was live");
    else directed_checks++;
    directed_done(14);
    expect_read(first, "victim job done after the readout");

    settle("job wait entries");
    directed_on = 1'b0;
  endtask

  task automatic directed_tracker_lookup();
    alloc_request_t request;
    int first;
    int c;
    directed_on     = 1'b1;
    request         = read_request(20);
    request.dirty   = 1'b1;
    request.victim  = directed_line(21);
    forced_cam      = 1'b1;
    forced_cam_line = request.victim;

    // not seen in the cycle of the allocation, seen from the next one
    directed_alloc(request, first);
    if (tracker_cam_hit !== 1'b0) fail("tracker lookup hit in the allocation cycle");
    else directed_checks++;
    step();
    if (tracker_cam_hit !== 1'b1) fail("tracker lookup missed a live write");
    else directed_checks++;
    forced_cam_line = directed_line(22);
    step();
    if (tracker_cam_hit !== 1'b0) fail("tracker lookup hit another line");
    else directed_checks++;

    // seen until the write response, gone after it
    forced_cam_line = request.victim;
    for (c = 0; c < EventBound && line_in_tracker(request.victim); c++) begin
      step();
      if (line_in_tracker(request.victim) && tracker_cam_hit !== 1'b1)
        fail("tracker lookup lost a write");
    end
    if (c == EventBound) $fatal(1, "cycle %0d: write-back never answered", cycle);
    step();
    if (tracker_cam_hit !== 1'b0) fail("tracker lookup hit after the write response");
    else directed_checks++;

    forced_cam = 1'b0;
    settle("tracker lookup entry");
    directed_on = 1'b0;
  endtask

  // until the entry has injected the given number of targets, counting those of its fill-done pass
  task automatic wait_targets(int index, int count);
    for (int c = 0; c < EventBound; c++) begin
      if (phase[index] == EntryReplaying && next_target[index] >= count) break;
      step();
    end
  endtask

  task automatic directed_target_hold();
    alloc_request_t request;
    int parked;
    int second;
    int store_miss;
    int reads;
    int c;
    directed_on      = 1'b1;
    forced_hold      = 1'b0;

    // a read from sm 1, a store from sm 0, then reads from sm 2 to 6, all appended before the read
    request          = read_request(30);
    request.sm       = 1;
    request.wait_own = 1'b1;
    request.own_job  = 1;
    directed_alloc(request, parked);
    directed_append(parked, ReqWrite, 0);
    for (int sm = 2; sm <= 6; sm++) directed_append(parked, ReqRead, sm);
    directed_done(1);

    // the pass and the store go without read slots, the reads behind the store wait
    wait_targets(parked, 2);
    if (phase[parked] != EntryReplaying || next_target[parked] != 2)
      fail("store target held for the read slots");
    else directed_checks++;
    repeat (WaitCycles) step();
    if (next_target[parked] != 2)
      fail("read behind a store injected while the read slots were short");
    else directed_checks++;

    // a store miss from sm 7 to another line completes past the waiting reads
    request      = read_request(31);
    request.kind = ReqWrite;
    request.sm   = 7;
    directed_alloc(request, store_miss);
    for (c = 0; c < EventBound && phase[store_miss] != EntryFree; c++) step();
    if (phase[store_miss] != EntryFree) fail("store miss waited behind reads held for read slots");
    else directed_checks++;

    // a second entry stops at the read behind its atomic
    request          = read_request(32);
    request.kind     = ReqAtomic;
    request.wait_own = 1'b1;
    request.own_job  = 2;
    directed_alloc(request, second);
    directed_append(second, ReqRead, -1);
    directed_append(second, ReqWrite, -1);
    directed_done(2);
    wait_targets(second, 1);
    repeat (WaitCycles) step();
    if (next_target[second] != 1 || next_target[parked] != 2)
      fail("read behind an atomic injected while the read slots were short");
    else directed_checks++;

    // with t1 stalled, reads leave the sequencer while slots are offered
    forced_inject_ready = 1'b0;
    forced_hold = 1'b1;
    repeat (WaitCycles) step();
    if (!(inject_valid && inject_op.op_type == OpTarget && inject_op.req.kind == ReqRead))
      fail("read not offered once the read slots returned");
    else directed_checks++;

    // an offered read stays offered when the slots run short
    forced_hold = 1'b0;
    step();
    if (!(inject_valid && inject_op.op_type == OpTarget && inject_op.req.kind == ReqRead))
      fail("offered read withdrawn when the read slots ran short");
    else directed_checks++;

    // only the reads already past the gate follow
    forced_inject_ready = 1'b1;
    reads = gated_reads;
    repeat (WaitCycles) step();
    reads = gated_reads - reads;
    if (reads == 0 || reads > ReadsAhead + 1)
      fail($sformatf("%0d reads injected after the read slots ran short", reads));
    else directed_checks++;

    // every target completes in order once the slots are back
    forced_hold = 1'b1;
    for (c = 0; c < EventBound && (phase[parked] != EntryFree || phase[second] != EntryFree); c++)
      step();
    if (phase[parked] != EntryFree || phase[second] != EntryFree) fail("held reads did not resume");
    else directed_checks++;

    settle("target hold entries");
    directed_on = 1'b0;
  endtask

  // cycles from the last beat of an entry to its fill-done pass
  task automatic pass_latency(int index, output int latency);
    int c;
    for (c = 0; c < EventBound && phase[index] != EntryClosed; c++) step();
    if (phase[index] != EntryClosed) $fatal(1, "cycle %0d: entry %0d never filled", cycle, index);
    latency = 0;
    while (phase[index] == EntryClosed && latency < EventBound) begin
      step();
      latency++;
    end
  endtask

  task automatic directed_data_backlog();
    alloc_request_t request;
    int first;
    int latency;
    int c;
    directed_on = 1'b1;

    // no backlog, the pass goes at once
    forced_busy = 1'b0;
    request = read_request(40);
    directed_alloc(request, first);
    pass_latency(first, latency);
    if (latency >= PassSlack)
      fail($sformatf("fill-done pass %0d cycles after the last beat", latency));
    else directed_checks++;

    // a steady backlog holds it for the patience, then it goes anyway
    forced_busy = 1'b1;
    request = read_request(41);
    directed_alloc(request, first);
    pass_latency(first, latency);
    if (latency < PassPatience)
      fail($sformatf("fill-done pass went %0d cycles into a backlog", latency));
    else directed_checks++;
    if (latency >= PassPatience + PassSlack)
      fail($sformatf("fill-done pass held %0d cycles", latency));
    else directed_checks++;

    // a pass already offered to a stalled t1 stays offered when the backlog starts
    forced_busy = 1'b0;
    forced_inject_ready = 1'b0;
    request = read_request(42);
    directed_alloc(request, first);
    for (c = 0; c < EventBound && !(inject_valid && inject_op.op_type == OpFillDone); c++) step();
    forced_busy = 1'b1;
    repeat (4) begin
      step();
      if (!(inject_valid && inject_op.op_type == OpFillDone && int'(inject_op.mshr) == first))
        fail("offered fill-done pass withdrawn when the backlog started");
    end
    directed_checks++;
    forced_inject_ready = 1'b1;
    step();
    if (phase[first] == EntryClosed) fail("offered fill-done pass not taken");
    else directed_checks++;

    forced_busy = 1'b0;
    settle("data backlog entries");
    directed_on = 1'b0;
  endtask

  task automatic directed_drain();
    alloc_request_t request;
    int first;
    int second;
    int fills;
    int c;
    directed_on = 1'b1;
    for (c = 0; c < EventBound && drain_active; c++) step();
    drain_hold = 1'b1;

    // the first entry starts a drain, the second arrives while it runs
    request = read_request(50);
    directed_alloc(request, first);
    repeat (2) step();
    request = read_request(51);
    directed_alloc(request, second);
    fills = fills_checked;
    for (c = 0; c < EventBound && (beats_sent[first] == 0 || beats_sent[second] == 0); c++) step();
    repeat (WaitCycles) step();
    if (fills_checked != fills || fill_valid) fail("fill written while the drain was held");
    else directed_checks++;

    // the second entry waits for the drain that starts after the first ends
    drain_release_one = 1'b1;
    repeat (WaitCycles) step();
    if (!drain_active || fills_of[second] != 0) fail("second entry filled before its own drain");
    else directed_checks++;

    // and both complete once that drain ends
    drain_hold = 1'b0;
    for (c = 0; c < EventBound && (phase[first] != EntryFree || phase[second] != EntryFree); c++)
      step();
    if (phase[first] != EntryFree || phase[second] != EntryFree)
      fail("entries not filled after their drains");
    else directed_checks++;

    settle("drain entries");
    directed_on = 1'b0;
  endtask

  // read targets as t3 sees them in the cycle after the allocation or append
  task automatic expect_reads(int index, bit any, bit many, int sm, string what);
    status_index = MshrIdWidth'(index);
    #1;
    if (status.read_any != any || status.read_many != many || (any && int'(status.read_sm) != sm))
      fail($sformatf(
           "%s: read targets of entry %0d any %0b many %0b sm %0d",
           what,
           index,
           status.read_any,
           status.read_many,
           status.read_sm
           ));
    else directed_checks++;
  endtask

  // a live job keeps each read from being issued, so every append finds its entry open
  task automatic directed_read_status();
    alloc_request_t request;
    int first;
    int second;
    directed_on      = 1'b1;

    request          = read_request(50);
    request.sm       = 2;
    request.wait_own = 1'b1;
    request.own_job  = 11;
    directed_alloc(request, first);
    step();
    expect_reads(first, 1'b1, 1'b0, 2, "read allocation");
    directed_append(first, ReqWrite, 5);
    step();
    expect_reads(first, 1'b1, 1'b0, 2, "store appended");
    directed_append(first, ReqRead, 2);
    step();
    expect_reads(first, 1'b1, 1'b0, 2, "read of the same sm appended");
    directed_append(first, ReqRead, 6);
    step();
    expect_reads(first, 1'b1, 1'b1, 2, "read of another sm appended");

    request            = read_request(51);
    request.targetless = 1'b1;
    request.wait_own   = 1'b1;
    request.own_job    = 11;
    directed_alloc(request, second);
    step();
    expect_reads(second, 1'b0, 1'b0, 0, "targetless allocation");
    directed_append(second, ReqAtomic, 4);
    step();
    expect_reads(second, 1'b0, 1'b0, 0, "atomic appended");
    directed_append(second, ReqRead, 4);
    step();
    expect_reads(second, 1'b1, 1'b0, 4, "first read appended");

    directed_done(11);
    settle("read status entries");
    directed_on = 1'b0;
  endtask

  // system scope: write-throughs answered at b in line order, and an atomic behind its line
  task automatic directed_system();
    through_request_t write;
    alloc_request_t request;
    int first;
    int acks_before;
    int c;
    directed_on     = 1'b1;

    // a write-through is seen by the tracker lookup until its b response
    write.valid     = 1'b1;
    write.line      = directed_line(40);
    write.sector    = 2;
    write.strobe    = 32'h00ff_0f0f;
    write.hold      = 1'b0;
    forced_cam      = 1'b1;
    forced_cam_line = write.line;
    acks_before     = acks_checked;
    forced_through  = write;
    for (c = 0; c < EventBound && forced_through.valid; c++) step();
    step();
    if (tracker_cam_hit !== 1'b1) fail("tracker lookup missed a write-through");
    else directed_checks++;

    // a second one of the line is held on a job and leaves only after the first b
    write.sector   = 1;
    write.strobe   = '1;
    write.hold     = 1'b1;
    forced_through = write;
    for (c = 0; c < EventBound && forced_through.valid; c++) step();
    settle("write-throughs");
    if (acks_checked != acks_before + 2) fail("write-throughs not both acknowledged");
    else directed_checks++;
    step();
    if (tracker_cam_hit !== 1'b0) fail("tracker lookup hit after the acknowledges");
    else directed_checks++;
    forced_cam            = 1'b0;

    // an atomic with a dirty line and a live job waits for both, and is closed from the start
    request               = read_request(41);
    request.system_atomic = 1'b1;
    request.dirty         = 1'b1;
    request.victim        = request.line;
    request.wait_own      = 1'b1;
    request.own_job       = 9;
    directed_alloc(request, first);
    step();
    status_index = MshrIdWidth'(first);
    #1;
    if (!status.valid || !status.closed || status.line != request.line)
      fail("atomic entry not closed at its allocation");
    else directed_checks++;
    for (c = 0; c < EventBound && (!readout_sent[first] || line_in_tracker(request.line)); c++)
      step();
    repeat (WaitCycles) step();
    if (atomic_sent[first]) fail("atomic sent while the job of its line was live");
    else directed_checks++;
    if (!readout_sent[first] || line_in_tracker(request.line))
      fail("readout or write-back of the atomic line not done while the job was live");
    else directed_checks++;
    directed_done(9);
    for (c = 0; c < ReadBound && !atomic_sent[first]; c++) step();
    if (!atomic_sent[first]) fail("atomic not sent once its line was clear");
    else directed_checks++;
    settle("system-scope atomic");
    if (phase[first] != EntryFree) fail("atomic entry not freed");
    else directed_checks++;
    forced_cam      = 1'b1;
    forced_cam_line = request.line;
    step();
    if (cam_hit !== 1'b0) fail("freed atomic entry still in the lookup");
    else directed_checks++;
    forced_cam  = 1'b0;
    directed_on = 1'b0;
  endtask

  initial begin
    int stall;
    cycle  = 0;
    errors = 0;
    idle_inputs();
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check_quiet("in reset");

    for (int run = 0; run < Phases; run++) begin
      rst_n = 1'b1;
      traffic_on = 1'b1;
      system_traffic = 1'b1;
      for (int c = 0; c < PhaseCycles; c++) step();

      if (run == Phases - 1) begin
        // let everything drain and check that every entry comes back
        traffic_on = 1'b0;
        stall = 0;
        while (traffic_left() && stall < DrainLimit) begin
          step();
          stall++;
        end
        if (stall >= DrainLimit) fail($sformatf("%0d entries never completed", live_entries()));
        repeat (8) step();
        if (!alloc_ok || !pool_ok || !wb_ok || !tracker_ok || !system_ok)
          fail("free lists not refilled after drain");
      end else begin
        // reset in mid-traffic, then traffic again from the first cycle
        apply_reset();
      end
    end

    if (fill_errors_expected != fill_error_events) fail("fill error event count");
    if (writeback_errors_expected != writeback_error_events) fail("write-back error event count");
    if (writeback_events != writebacks_run) fail("write-back event count");
    if (filldones_checked < 200 || targets_checked < 200 || writebacks_checked < 50 || fills_checked < 500) begin
      fail("too little traffic reached the checks");
    end
    if (unblocks == 0) fail("no unblock pulse");
    if (reads_behind_writes == 0 || appends_after_last_beat == 0 || pool_reused_early == 0)
      fail("corner cases not reached");
    if (waits_set == 0 || waits_cleared_at_alloc == 0 || reads_after_waits == 0 || tracker_hits == 0 ||
        tracker_misses == 0 || held_target_cycles == 0 || passes_while_held == 0 ||
        gated_reads == 0 || stores_while_held == 0 || reads_overtaken == 0) begin
      fail("job, tracker or read-slot cases not reached");
    end
    if (drains_run == 0 || beats_before_drain == 0 || passes_while_busy == 0 || passes_not_busy == 0)
      fail("drain or backlog cases not reached");
    if (throughs_checked < 20 || through_beats_checked < 20 || acks_checked < 20 || held_acks_checked == 0 ||
        ack_errors_checked == 0 || atomics_sent < 5 || atomics_answered < 5 ||
        atomic_errors_checked == 0 || targetless_allocs < 20)
      fail("system-scope cases not reached");
    if (status_after_write < 100 || status_no_read < 20 || status_one_reader < 20 ||
        status_many_readers < 20)
      fail("read target status cases not reached");
    $display(
        "tb_mshr: write-throughs %0d acknowledged %0d held %0d failed %0d atomics %0d failed %0d targetless %0d",
        throughs_checked, acks_checked, held_acks_checked, ack_errors_checked, atomics_answered,
        atomic_errors_checked, targetless_allocs);
    $display(
        "tb_mshr: status checks after a write %0d without reads %0d one reader %0d several %0d",
        status_after_write, status_no_read, status_one_reader, status_many_readers);
    $display(
        "tb_mshr: waits %0d cleared at allocation %0d reads after waits %0d tracker hits %0d misses %0d",
        waits_set, waits_cleared_at_alloc, reads_after_waits, tracker_hits, tracker_misses);
    $display("tb_mshr: cycles with targets held %0d fill-done passes while held %0d",
             held_target_cycles, passes_while_held);
    $display(
        "tb_mshr: reads behind a store %0d stores while held %0d entries passing held reads %0d",
        gated_reads, stores_while_held, reads_overtaken);
    $display("tb_mshr: drains %0d beats before their drain %0d passes in a backlog %0d without %0d",
             drains_run, beats_before_drain, passes_while_busy, passes_not_busy);

    apply_reset();
    rst_n = 1'b1;
    directed_job_waits();
    directed_tracker_lookup();
    directed_target_hold();
    directed_data_backlog();
    directed_drain();
    directed_system();
    directed_read_status();
    if (directed_checks != DirectedChecks) begin
      fail($sformatf("%0d of %0d directed checks ran", directed_checks, DirectedChecks));
    end

    $display(
        "tb_mshr: allocs %0d appends %0d fills %0d fill-done %0d targets %0d write-backs %0d w beats %0d frees %0d",
        allocs, appends, fills_checked, filldones_checked, targets_checked, writebacks_checked,
        w_beats_checked, frees);
    $display(
        "tb_mshr: reads behind writes %0d appends after the last beat %0d pool entries reused before the free %0d",
        reads_behind_writes, appends_after_last_beat, pool_reused_early);
    $display("tb_mshr: directed checks %0d errors %0d", directed_checks, errors);
    if (errors != 0) $fatal(1, "tb_mshr failed");
    $display("tb_mshr passed");
    $finish;
  end

endmodule
