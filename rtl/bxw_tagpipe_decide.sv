module bxw_tagpipe_decide
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter type way_t = logic,
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned WayWidth = way_width(Cfg),
    localparam int unsigned TagWidth = line_tag_width(Cfg),
    localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs),
    localparam int unsigned HeldIndexWidth = $clog2(Cfg.HeldResps),
    localparam int unsigned RrpvWidth = 2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset only disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // op in T3 and its set word
    input logic                     valid_i,
    input logic                     fire_i,
    // verilator lint_off UNUSEDSIGNAL
    // the sequence number, source and some request fields are not needed here
    input op_t                      op_i,
    // verilator lint_on UNUSEDSIGNAL
    input way_t [     Cfg.Ways-1:0] word_i,
    input logic                     line_hit_i,
    input logic [     WayWidth-1:0] hit_way_i,
    input logic                     bad_i,
    input logic                     victim_fill_i,
    input logic                     access_i,
    input logic                     last_pass_i,
    input logic                     victim_found_i,
    input logic                     unshared_way_i,
    input logic [     WayWidth-1:0] victim_way_i,
    input logic [    RrpvWidth-1:0] age_i,
    input logic [LineAddrWidth-1:0] victim_line_i,

    // lookups, corrected and confirmed
    input logic                     older_replay_i,
    input logic                     mshr_live_i,
    input logic                     mshr_open_i,
    input logic                     mshr_read_other_i,
    input logic                     tracker_hit_i,
    input logic                     own_job_hit_i,
    input logic                     own_job_live_i,
    input logic [JobIndexWidth-1:0] own_job_index_i,
    input logic                     victim_job_live_i,
    input logic [JobIndexWidth-1:0] victim_job_index_i,

    // resources
    input logic                      append_ok_i,
    input logic                      alloc_ready_i,
    input logic                      pool_short_i,
    input logic                      remove_ready_i,
    input logic                      through_ready_i,
    input logic [  MaxWbIdWidth-1:0] wb_index_i,
    input logic                      job_ok_i,
    input logic [ JobIndexWidth-1:0] job_index_i,
    input logic                      evict_job_ok_i,
    input logic [HeldIndexWidth-1:0] held_index_i,
    input logic                      read_hold_ok_i,
    input logic                      credit_ok_i,
    input logic [     Cfg.NumSm-1:0] sm_admit_i,

    // region mode, filters and epoch
    input line_mode_e                  share_mode_i,
    input logic                        check_drop_i,
    input logic       [EpochWidth-1:0] epoch_i,

    // outcome
    output logic                             replay_o,
    output replay_wait_e                     replay_wait_o,
    output logic                             append_o,
    output logic                             allocate_o,
    output logic                             filldone_o,
    output logic                             targetless_o,
    output logic                             fetch_o,
    output logic                             through_o,
    output logic                             through_hold_o,
    output logic                             write_o,
    output way_t         [     Cfg.Ways-1:0] new_word_o,
    output logic                             wait_victim_o,
    output logic         [JobIndexWidth-1:0] wait_victim_job_o,
    output logic                             wait_own_o,
    output logic         [JobIndexWidth-1:0] wait_own_job_o,
    output logic                             job_valid_o,
    output job_cmd_t                         job_cmd_o,
    output logic                             cmd_valid_o,
    output data_cmd_t                        cmd_o,
    output logic                             credit_take_o,
    output logic         [    Cfg.NumSm-1:0] refused_o,
    output logic         [    Cfg.NumSm-1:0] needed_o,
    output logic                             share_update_valid_o,
    output logic                             mark_valid_o,
    output events_t                          events_o
);

  localparam logic [RrpvWidth-1:0] RrpvHit = 2'd0;
  localparam logic [RrpvWidth-1:0] RrpvInsert = 2'd2;
  localparam logic [RrpvWidth-1:0] RrpvDistant = 2'd3;
  localparam int unsigned Descriptors = SectorBits / FillTargetWidth;

  typedef enum logic [3:0] {
    OutcomeIdle,
    OutcomeReplay,
    OutcomeAppend,
    OutcomeAccess,
    OutcomeAllocate,
    OutcomeRespond,
    OutcomeKeep,
    OutcomeFillDone,
    OutcomeJobDone,
    OutcomeFetch,
    OutcomeRemove
  } outcome_e;

  function automatic rsp_kind_e rsp_kind_of(req_kind_e kind);
    unique case (kind)
      ReqRead:   return RspReadData;
      ReqWrite:  return RspWriteAck;
      ReqAtomic: return RspAtomic;
      default:   return RspVictimAck;
    endcase
  endfunction

  function automatic logic [MaxFrameWidth-1:0] frame_of(logic [SetWidth-1:0] set,
                                                        logic [WayWidth-1:0] way);
    return MaxFrameWidth'({set, way});
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // only some fields of the request and of the two selected ways are read
  req_t                              req;
  way_t                              hit_state;
  way_t                              victim_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                              request;
  logic                              read;
  logic                              write;
  logic                              atomic;
  logic                              system;
  logic         [SectorIdxWidth-1:0] sector;
  logic         [     Cfg.NumSm-1:0] requester;
  logic         [      TagWidth-1:0] tag;
  logic                              sector_hit;
  logic                              mode_open;
  line_mode_e                        line_mode;
  logic                              read_plain;
  logic                              read_tracked;
  logic                              read_hint;
  logic                              read_drop;
  logic         [     Cfg.NumSm-1:0] other_sharers;
  logic                              write_create;
  logic                              write_held;
  logic                              held;
  logic                              exposable;
  logic                              exposed_miss;
  logic                              exposed_pending;
  logic                              new_frame;
  logic                              victim_dirty;
  logic                              evict_merge;
  logic                              evict_create;
  logic                              resident_fill_ok;
  logic                              frame_fill_ok;
  logic                              fill_keep;
  outcome_e                          outcome;
  outcome_e                          outcome_found;
  replay_wait_e                      wait_found;
  logic                              counted_path;
  logic                              store_counted;
  logic                              remove_counted;
  logic                              evict_counted;
  logic         [     Cfg.NumSm-1:0] counted_sms;
  logic         [     Cfg.NumSm-1:0] refused;
  logic                              sharer_refused;
  logic                              store_blocked;
  logic                              remove_blocked;
  logic                              evict_blocked;
  logic                              access_go;
  logic                              remove_go;
  logic                              allocate_go;
  logic                              fetch_go;
  logic                              refuse_any;
  logic                              blocked;
  logic                              credit_need;
  way_t         [      Cfg.Ways-1:0] new_word;
  logic                              word_update;
  logic         [    SectorBits-1:0] fill_data;
  logic         [     Cfg.NumSm-1:0] tracked_sms;
  logic                              job_valid;
  rsp_t                              response;
  logic                              system_store;
  logic                              system_atomic;
  logic                              remove_create;
  logic                              remove_job;
  logic                              remove_dirty;
  logic                              fill_failed;

  // op classes
  assign req = op_i.req;
  assign request = op_i.op_type == OpRequest;
  assign read = req.kind == ReqRead;
  assign atomic = req.kind == ReqAtomic;
  assign write = req.kind == ReqWrite || atomic;
  assign system = req.scope == ScopeSystem;
  assign sector = req.addr[LineOffsetWidth-1:ByteIdxWidth];
  assign requester = Cfg.NumSm'(1) << req.sm;
  assign tag = TagWidth'(line_tag(Cfg, op_i.line));
  assign hit_state = word_i[hit_way_i];
  assign victim_state = word_i[victim_way_i];
  assign sector_hit = line_hit_i && hit_state.sector_valid[sector];

  // Delivery, the mode rule and the fill drop follow the live-job lookup, which ends with the
  // last acknowledge. Inv pending lasts until the job-done pass, so it only steers frame reuse.
  assign mode_open = hit_state.sharers == '0 && !own_job_live_i;
  assign line_mode = request && mode_open ? share_mode_i : hit_state.mode;

  // reads
  assign read_plain = !system && !own_job_live_i;
  assign read_tracked = read_plain && line_mode == ModeInclusive;
  assign read_hint = read_plain && line_mode == ModeExclusive && hit_state.sharers == '0;
  assign read_drop = read_hint && request && !hit_state.sector_dirty[sector];

  // stores and atomics
  assign other_sharers = hit_state.sharers & ~requester;
  assign write_create = !own_job_live_i && |other_sharers;
  assign write_held = own_job_live_i || write_create;
  assign held = read ? own_job_live_i : write_held;

  // A store or atomic that another sm could share by the time it is performed would be held as
  // a target, which can wait neither for admission nor for a credit. It fetches the line, or
  // waits for the pending fill, in its own sm's places instead of queueing on the miss.
  assign exposable = request && write && !system;
  assign exposed_miss = exposable && line_hit_i && !sector_hit && |other_sharers;
  assign exposed_pending = exposable && mshr_open_i &&
                           ((line_hit_i && |other_sharers) || mshr_read_other_i);

  // allocations
  assign new_frame = !line_hit_i;
  assign victim_dirty = new_frame && victim_state.valid && |victim_state.sector_dirty;
  assign evict_merge = new_frame && victim_state.valid && victim_job_live_i;
  assign evict_create = new_frame && victim_state.valid && !victim_job_live_i &&
                        |victim_state.sharers;

  // system scope
  assign system_store = request && req.kind == ReqWrite && system;
  assign system_atomic = request && atomic && system;
  assign remove_create = line_hit_i && |hit_state.sharers && !own_job_live_i;
  assign remove_job = line_hit_i && |hit_state.sharers;
  assign remove_dirty = line_hit_i && |hit_state.sector_dirty;
  // a system-scope atomic is performed by memory and never needed the fill
  assign fill_failed = request && write && !system_atomic && op_i.fill_failed;

  // victim fills
  assign resident_fill_ok = !hit_state.sector_valid[sector];
  assign frame_fill_ok = victim_found_i && !victim_state.busy &&
      (!victim_state.valid || (victim_state.sector_dirty == '0 && victim_state.sharers == '0 &&
                               !victim_state.inv_pending && !victim_job_live_i));
  // a fill behind an older replay of its line is dropped, so it never passes a store of its SM
  assign fill_keep = !check_drop_i && !mshr_live_i && !tracker_hit_i && !own_job_live_i &&
                     !older_replay_i && (line_hit_i ? resident_fill_ok : frame_fill_ok);

  // outcome from the line and the resources
  always_comb begin
    outcome_found = OutcomeIdle;
    wait_found = WaitMshr;
    if (valid_i) begin
      unique case (op_i.op_type)
        OpFillDone: outcome_found = OutcomeFillDone;
        OpTarget:   outcome_found = OutcomeAccess;
        OpJobDone:  outcome_found = OutcomeJobDone;
        default: begin
          if (victim_fill_i) begin
            outcome_found = fill_keep ? OutcomeKeep : OutcomeRespond;
          end else if (!access_i) begin
            outcome_found = OutcomeRespond;
          end else if (older_replay_i) begin
            outcome_found = OutcomeReplay;
            wait_found = WaitOrder;
          end else if (fill_failed) begin
            outcome_found = OutcomeRespond;
          end else if (mshr_live_i) begin
            if (exposed_pending) begin
              outcome_found = OutcomeReplay;
              wait_found = WaitFill;
            end else begin
              outcome_found = append_ok_i ? OutcomeAppend : OutcomeReplay;
              wait_found = pool_short_i ? WaitPool : WaitMshr;
            end
          end else if (system_atomic) begin
            outcome_found = remove_ready_i && (!remove_create || evict_job_ok_i) ? OutcomeRemove :
                                                                            OutcomeReplay;
          end else if (sector_hit) begin
            outcome_found = read && own_job_live_i && !read_hold_ok_i ? OutcomeReplay :
                                                                         OutcomeAccess;
            wait_found = WaitReadHold;
            if (system_store && !through_ready_i) begin
              outcome_found = OutcomeReplay;
              wait_found = WaitMshr;
            end
          end else if (alloc_ready_i && (!evict_create || evict_job_ok_i)) begin
            outcome_found = system_store || exposed_miss ? OutcomeFetch : OutcomeAllocate;
            wait_found = exposed_miss ? WaitFill : WaitMshr;
          end else begin
            // a shared victim without an eviction job is chosen again once, with the
            // preference for lines without sharers, before the miss waits for a job
            outcome_found = OutcomeReplay;
            if (!alloc_ready_i) begin
              wait_found = pool_short_i ? WaitPool : WaitMshr;
            end else if (unshared_way_i && op_i.replay_wait != WaitVictim) begin
              wait_found = WaitVictim;
            end else begin
              wait_found = WaitEvictJob;
            end
          end
        end
      endcase
    end
  end

  // Counted job commands name only sms admitted for this window: a held store or atomic, the
  // job of a removed line, and a merge into the live job of a victim. A victim is resident and
  // not busy, so its live job can only be a store job, which is counted. The kinds repeat the
  // branches of the outcome, so that the refusal need not wait for it.
  assign counted_path = valid_i && request && !victim_fill_i && access_i && !older_replay_i &&
                        !fill_failed && !mshr_live_i;
  assign store_counted = counted_path && !system_atomic && sector_hit && write && write_held &&
                         !(system_store && !through_ready_i);
  assign remove_counted = counted_path && system_atomic && remove_ready_i &&
                          (!remove_create || evict_job_ok_i) && remove_job;
  // a merge never creates a job, so it needs no eviction job offer
  assign evict_counted = counted_path && !system_atomic && !sector_hit && alloc_ready_i &&
                         evict_merge;

  assign counted_sms = (store_counted ? other_sharers : '0) |
                       (remove_counted ? hit_state.sharers : '0) |
                       (evict_counted ? victim_state.sharers : '0);
  assign refused = counted_sms & ~sm_admit_i;
  assign needed_o = counted_sms;

  // the same refusals from the line alone, for the outcome to select
  assign sharer_refused = |(other_sharers & ~sm_admit_i);
  assign store_blocked = request && write && write_held && (sharer_refused || !credit_ok_i);
  assign remove_blocked = request && remove_job && |(hit_state.sharers & ~sm_admit_i);
  assign evict_blocked = request && evict_merge && |(victim_state.sharers & ~sm_admit_i);

  assign access_go = outcome_found == OutcomeAccess && !store_blocked;
  assign remove_go = outcome_found == OutcomeRemove && !remove_blocked;
  assign allocate_go = outcome_found == OutcomeAllocate && !evict_blocked;
  assign fetch_go = outcome_found == OutcomeFetch && !evict_blocked;

  // only a held store or atomic from the ingress takes an issue credit, once admitted
  assign credit_need = store_counted;
  assign refuse_any = (store_counted && sharer_refused) || (remove_counted && remove_blocked) ||
                      (evict_counted && evict_blocked);
  assign blocked = refuse_any || (store_counted && !credit_ok_i);

  // an eviction merge waits in its own sm's places too, so it holds back no other sm's miss
  assign outcome = blocked ? OutcomeReplay : outcome_found;
  assign replay_wait_o = refuse_any ? WaitSm : blocked ? WaitCredit : wait_found;

  // fill-done descriptors
  always_comb begin
    fill_data   = op_i.req.data;
    tracked_sms = '0;
    for (int unsigned slot = 0; slot < Descriptors; slot++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      fill_target_t descriptor;
      /* verilator lint_on UNUSEDSIGNAL */
      logic         served;
      descriptor = op_i.req.data[slot*FillTargetWidth+:FillTargetWidth];
      served = descriptor.valid && descriptor.kind == ReqRead && !descriptor.system && !op_i.error;
      descriptor.tracked = served && hit_state.mode == ModeInclusive && !own_job_live_i;
      descriptor.hint = served && hit_state.mode == ModeExclusive;
      if (descriptor.tracked) begin
        tracked_sms = tracked_sms | (Cfg.NumSm'(1) << descriptor.sm);
      end
      fill_data[slot*FillTargetWidth+:FillTargetWidth] = descriptor;
    end
  end

  // new set word
  always_comb begin
    new_word = word_i;
    word_update = 1'b0;
    unique case (outcome)
      OutcomeAccess: begin
        word_update = 1'b1;
        new_word[hit_way_i].rrpv = RrpvHit;
        if (request && mode_open) begin
          new_word[hit_way_i].mode = share_mode_i;
        end
        if (read) begin
          if (read_tracked) begin
            new_word[hit_way_i].sharers = hit_state.sharers | requester;
          end
          if (read_drop) begin
            new_word[hit_way_i].sector_valid[sector] = 1'b0;
          end
        end else begin
          if (atomic || |req.mask) begin
            new_word[hit_way_i].sector_dirty[sector] = 1'b1;
          end
          if (system_store) begin
            new_word[hit_way_i].sector_dirty[sector] = 1'b0;
          end
          new_word[hit_way_i].sharers = hit_state.sharers & requester;
          if (write_held) begin
            new_word[hit_way_i].inv_pending = 1'b1;
          end
        end
        if (last_pass_i) begin
          new_word[hit_way_i].busy = 1'b0;
        end
      end
      OutcomeAppend: begin
        if (line_hit_i && mode_open) begin
          word_update = 1'b1;
          new_word[hit_way_i].mode = share_mode_i;
        end
      end
      OutcomeAllocate, OutcomeFetch, OutcomeKeep: begin
        word_update = 1'b1;
        if (line_hit_i) begin
          if (mode_open) begin
            new_word[hit_way_i].mode = share_mode_i;
          end
          if (outcome != OutcomeKeep) begin
            new_word[hit_way_i].busy = 1'b1;
            new_word[hit_way_i].rrpv = RrpvHit;
          end else begin
            new_word[hit_way_i].sector_valid[sector] = 1'b1;
            new_word[hit_way_i].sector_dirty[sector] = 1'b0;
          end
        end else begin
          for (int w = 0; w < Cfg.Ways; w++) begin
            if ({1'b0, word_i[w].rrpv} + {1'b0, age_i} > {1'b0, RrpvDistant}) begin
              new_word[w].rrpv = RrpvDistant;
            end else begin
              new_word[w].rrpv = word_i[w].rrpv + age_i;
            end
          end
          new_word[victim_way_i] = '{
              tag: tag,
              valid: 1'b1,
              busy: outcome != OutcomeKeep,
              inv_pending: 1'b0,
              mode: share_mode_i,
              sector_valid: outcome == OutcomeKeep ? Sectors'(1) << sector : '0,
              sector_dirty: '0,
              sharers: '0,
              rrpv: RrpvInsert
          };
        end
      end
      OutcomeFillDone: begin
        word_update = 1'b1;
        if (!op_i.error) begin
          new_word[hit_way_i].sector_valid = hit_state.sector_valid | op_i.fill_sectors;
        end
        new_word[hit_way_i].sharers = hit_state.sharers | tracked_sms;
        if (last_pass_i) begin
          new_word[hit_way_i].busy = 1'b0;
        end
        if (op_i.error && hit_state.sector_valid == '0 && hit_state.sharers == '0 &&
            !hit_state.inv_pending) begin
          new_word[hit_way_i] = '0;
        end
      end
      OutcomeJobDone: begin
        word_update = line_hit_i && !own_job_live_i;
        new_word[hit_way_i].inv_pending = 1'b0;
      end
      OutcomeRemove: begin
        word_update = line_hit_i;
        new_word[hit_way_i] = '0;
      end
      default: ;
    endcase
  end

  assign write_o = fire_i && word_update;
  assign new_word_o = new_word;
  assign replay_o = fire_i && (outcome_found == OutcomeReplay || outcome_found == OutcomeFetch ||
                               blocked);
  assign append_o = fire_i && outcome_found == OutcomeAppend;
  assign allocate_o = fire_i && (allocate_go || fetch_go || remove_go);
  assign filldone_o = fire_i && outcome_found == OutcomeFillDone;
  assign targetless_o = fetch_go || remove_go;
  assign fetch_o = fire_i && fetch_go;
  assign through_o = fire_i && access_go && system_store;
  assign through_hold_o = write_held;

  // waits of an allocation; a system-scope atomic has no victim and waits on the job of its
  // own line
  assign wait_victim_o = (evict_merge || evict_create) && !system_atomic;
  assign wait_victim_job_o = evict_create ? job_index_i : victim_job_index_i;
  assign wait_own_o = own_job_live_i || (system_atomic && remove_create);
  assign wait_own_job_o = system_atomic && remove_create ? job_index_i : own_job_index_i;

  // job command, where a blocked op sends none
  always_comb begin
    job_valid = 1'b0;
    job_cmd_o = '0;
    job_cmd_o.line = op_i.line;
    job_cmd_o.set = op_i.set;
    job_cmd_o.held = MaxHeldIdWidth'(held_index_i);
    unique case (outcome_found)
      OutcomeAccess: begin
        if (read && own_job_live_i) begin
          job_valid = 1'b1;
          job_cmd_o.index = JobIdWidth'(own_job_index_i);
          job_cmd_o.hold = 1'b1;
          job_cmd_o.hold_read = 1'b1;
        end else if (write && write_held && !store_blocked) begin
          job_valid = 1'b1;
          job_cmd_o.create = write_create;
          job_cmd_o.index = JobIdWidth'(write_create ? job_index_i : own_job_index_i);
          job_cmd_o.store = 1'b1;
          job_cmd_o.counted = 1'b1;
          job_cmd_o.sms = MaxSm'(other_sharers);
          job_cmd_o.hold = 1'b1;
        end
      end
      OutcomeAllocate, OutcomeFetch: begin
        if ((evict_merge && !evict_blocked) || evict_create) begin
          job_valid = 1'b1;
          job_cmd_o.create = evict_create;
          job_cmd_o.counted = evict_merge;
          job_cmd_o.index = JobIdWidth'(wait_victim_job_o);
          job_cmd_o.line = victim_line_i;
          job_cmd_o.sms = MaxSm'(victim_state.sharers);
        end
      end
      OutcomeRemove: begin
        if (remove_job && !remove_blocked) begin
          job_valid = 1'b1;
          job_cmd_o.create = remove_create;
          job_cmd_o.counted = 1'b1;
          job_cmd_o.index = JobIdWidth'(wait_own_job_o);
          job_cmd_o.sms = MaxSm'(hit_state.sharers);
        end
      end
      default: ;
    endcase
  end

  assign job_valid_o = fire_i && job_valid;

  // response carried by the data command
  always_comb begin
    response = '0;
    response.kind = rsp_kind_of(req.kind);
    response.status = StatusOk;
    response.tag = req.tag;
    unique case (outcome_found)
      OutcomeRespond: begin
        if (bad_i) begin
          response.status = StatusBadRequest;
        end else if (fill_failed) begin
          response.status = StatusBusError;
        end
      end
      OutcomeAccess: begin
        if (read) begin
          response.tracked = read_tracked;
          response.hint = read_hint;
          response.epoch = read_hint ? epoch_i : '0;
        end
      end
      OutcomeFillDone: begin
        response.kind   = RspReadData;
        response.status = op_i.error ? StatusBusError : StatusOk;
        response.epoch  = epoch_i;
      end
      default: ;
    endcase
  end

  // data bank command
  assign cmd_valid_o = fire_i && (access_go || outcome_found == OutcomeRespond ||
                                  outcome_found == OutcomeKeep ||
                                  outcome_found == OutcomeFillDone ||
                                  ((allocate_go || fetch_go) && victim_dirty) ||
                                  (remove_go && remove_dirty));

  always_comb begin
    cmd_o = '0;
    cmd_o.frame = frame_of(op_i.set[SetWidth-1:0], hit_way_i);
    cmd_o.sector = sector;
    cmd_o.offset = req.addr[ByteIdxWidth-1:0];
    cmd_o.mask = req.mask;
    cmd_o.data = req.data;
    cmd_o.amo_op = req.amo_op;
    cmd_o.amo_size = req.amo_size;
    cmd_o.sm = req.sm;
    cmd_o.rsp = response;
    cmd_o.held = MaxHeldIdWidth'(held_index_i);
    cmd_o.wb = wb_index_i;
    unique case (outcome_found)
      OutcomeAccess: begin
        cmd_o.hold = held;
        if (store_blocked) begin
          cmd_o.hold = 1'b0;
          cmd_o.cmd  = DataRespond;
        end else if (read) begin
          cmd_o.cmd = DataRead;
        end else if (atomic) begin
          cmd_o.cmd = DataAtomic;
        end else if (req.mask == '0) begin
          cmd_o.cmd = DataRespond;
        end else if (&req.mask) begin
          cmd_o.cmd = DataWrite;
        end else begin
          cmd_o.cmd = DataRmw;
        end
        // the merged sector is copied to the write-back buffer for the write-through, so
        // every mask takes the read-modify-write path
        if (system_store && !store_blocked) begin
          cmd_o.cmd = DataRmw;
          cmd_o.through = 1'b1;
        end
      end
      OutcomeKeep: begin
        cmd_o.cmd  = DataWrite;
        cmd_o.mask = '1;
        if (new_frame) begin
          cmd_o.frame = frame_of(op_i.set[SetWidth-1:0], victim_way_i);
        end
      end
      OutcomeAllocate, OutcomeFetch: begin
        cmd_o.cmd = DataRespond;
        if (!evict_blocked) begin
          cmd_o.cmd = DataReadout;
          cmd_o.frame = frame_of(op_i.set[SetWidth-1:0], victim_way_i);
          cmd_o.readout_sectors = victim_state.sector_dirty;
        end
      end
      OutcomeRemove: begin
        cmd_o.cmd = DataRespond;
        if (!remove_blocked) begin
          cmd_o.cmd = DataReadout;
          cmd_o.readout_sectors = hit_state.sector_dirty;
        end
      end
      OutcomeFillDone: begin
        cmd_o.cmd  = DataFillDone;
        cmd_o.data = fill_data;
      end
      default: cmd_o.cmd = DataRespond;
    endcase
  end

  assign credit_take_o = fire_i && access_go && request && write && write_held;
  assign refused_o = fire_i ? refused : '0;

  // monitor update and store filter
  assign share_update_valid_o = fire_i && access_i && !blocked &&
                                !(outcome_found inside {OutcomeReplay, OutcomeFetch, OutcomeRespond});
  assign mark_valid_o = fire_i && ((access_go && write) || remove_go);

  // events
  always_comb begin
    events_o = '0;
    events_o.hit = fire_i && request && access_go && !op_i.fill_waited;
    events_o.miss = fire_i && request && (allocate_go || outcome_found == OutcomeAppend ||
                                          (access_go && op_i.fill_waited) ||
                                          (outcome_found == OutcomeRespond && fill_failed));
    events_o.victim_kept = fire_i && outcome_found == OutcomeKeep;
    events_o.victim_dropped = fire_i && victim_fill_i && outcome_found == OutcomeRespond;
  end

`ifndef SYNTHESIS
  // the assertions pass every signal they read, so the functions see sampled values
  // verilator lint_off UNUSEDSIGNAL
  // the checks read only some fields of the ways and the job command
  function automatic logic sharers_covered(
      way_t [Cfg.Ways-1:0] previous, way_t [Cfg.Ways-1:0] updated, logic command, job_cmd_t job);
    for (int w = 0; w < Cfg.Ways; w++) begin
      logic [Cfg.NumSm-1:0] kept;
      logic [Cfg.NumSm-1:0] lost;
      kept = updated[w].valid && updated[w].tag == previous[w].tag ? updated[w].sharers : '0;
      lost = previous[w].valid ? previous[w].sharers & ~kept : '0;
      if (lost != '0) begin
        if (!command) return 1'b0;
        if (TagWidth'(line_tag(Cfg, job.line)) != previous[w].tag) return 1'b0;
        if ((MaxSm'(lost) & ~job.sms) != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic descriptors_covered(logic [SectorBits-1:0] data, way_t updated);
    for (int unsigned slot = 0; slot < Descriptors; slot++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      fill_target_t descriptor;
      /* verilator lint_on UNUSEDSIGNAL */
      descriptor = data[slot*FillTargetWidth+:FillTargetWidth];
      if (descriptor.tracked &&
          !(updated.valid && |(updated.sharers & (Cfg.NumSm'(1) << descriptor.sm)))) begin
        return 1'b0;
      end
      if (descriptor.tracked && descriptor.hint) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic pending_kept(way_t [Cfg.Ways-1:0] previous, way_t [Cfg.Ways-1:0] updated,
                                        logic job_done);
    for (int w = 0; w < Cfg.Ways; w++) begin
      if (previous[w].valid && previous[w].inv_pending && updated[w].valid &&
          updated[w].tag == previous[w].tag && !updated[w].inv_pending && !job_done) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  tracked_read_is_sharer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && cmd_o.cmd == DataRead && cmd_o.rsp.tracked |->
      word_update && line_hit_i && new_word[hit_way_i].valid &&
      new_word[hit_way_i].tag == tag && |(new_word[hit_way_i].sharers & requester))
  else $error("bxw_tagpipe: tracked read of sm %0d not recorded as a sharer", $sampled(req.sm));

  tracked_descriptor_is_sharer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filldone_o |-> word_update && line_hit_i && descriptors_covered(
      cmd_o.data, new_word[hit_way_i]
  ))
  else $error("bxw_tagpipe: tracked fill-done descriptor not recorded as a sharer");

  sharers_leave_only_into_a_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_o |-> sharers_covered(
      word_i, new_word, job_valid, job_cmd_o
  ))
  else $error("bxw_tagpipe: sharer bits left a way without a job command for its line");

  tracked_and_hint_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o |-> !(cmd_o.rsp.tracked && cmd_o.rsp.hint))
  else $error("bxw_tagpipe: response both tracked and hinted");

  shared_write_is_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && outcome == OutcomeAccess && write && (|other_sharers || own_job_live_i) |->
      cmd_valid_o && cmd_o.hold && job_valid_o && job_cmd_o.store)
  else $error("bxw_tagpipe: store or atomic on a shared line not held");

  read_with_job_is_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && outcome == OutcomeAccess && read && own_job_live_i |->
      cmd_o.hold && !cmd_o.rsp.tracked && job_valid_o && job_cmd_o.hold_read &&
      !job_cmd_o.create && job_cmd_o.sms == '0)
  else $error("bxw_tagpipe: read of a line with a live job not held");

  read_without_job_is_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && outcome == OutcomeAccess && read && !system && !own_job_live_i &&
      new_word[hit_way_i].mode == ModeInclusive |-> cmd_o.rsp.tracked)
  else $error("bxw_tagpipe: read of an inclusive line without a live job delivered untracked");

  mode_kept_while_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_o && line_hit_i && new_word[hit_way_i].valid && new_word[hit_way_i].tag == tag &&
      new_word[hit_way_i].mode != hit_state.mode |-> hit_state.sharers == '0 && !own_job_live_i)
  else $error("bxw_tagpipe: line mode changed while the line has sharers or a live job");

  ingress_read_hold_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && job_cmd_o.hold_read && request |-> read_hold_ok_i)
  else $error("bxw_tagpipe: read held without a read slot");

  store_job_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && job_cmd_o.create && job_cmd_o.store |-> credit_take_o && job_ok_i)
  else $error("bxw_tagpipe: store job created without its credit or a free job");

  held_write_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && outcome == OutcomeAccess && write && write_held |-> request && credit_take_o)
  else $error("bxw_tagpipe: store or atomic held on a job without its credit");

  credit_only_for_held_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_take_o |-> credit_ok_i && request && write && outcome == OutcomeAccess && write_held &&
      job_valid_o && job_cmd_o.hold)
  else $error("bxw_tagpipe: issue credit taken by an op that is not held on a job");

  target_never_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && op_i.op_type == OpTarget && write |-> !write_held)
  else $error("bxw_tagpipe: store or atomic target met another sharer or a live job");

  queued_write_not_exposed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request && write && !system && (append_o || (allocate_o && !targetless_o)) |->
      !(line_hit_i && |other_sharers) && !(append_o && mshr_read_other_i))
  else $error("bxw_tagpipe: store or atomic queued on a miss that another sm may share");

  counted_job_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && job_cmd_o.counted |->
      job_cmd_o.sms == MaxSm'(counted_sms) && (counted_sms & ~sm_admit_i) == '0)
  else $error("bxw_tagpipe: counted job command names an sm that was not admitted");

  store_job_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && job_cmd_o.store |-> job_cmd_o.counted)
  else $error("bxw_tagpipe: store job command not counted");

  refused_op_waits_bare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refused_o != '0 |-> replay_o && replay_wait_o == WaitSm &&
      !credit_take_o && !job_valid_o && !cmd_valid_o && !allocate_o && !append_o)
  else $error("bxw_tagpipe: refused op took a credit or sent a command");

  waiting_write_holds_no_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_o && replay_wait_o inside {WaitSm, WaitCredit} |->
      (replay_wait_o == WaitSm ? refused_o != '0 : credit_need) && !credit_take_o &&
      !job_valid_o && !cmd_valid_o)
  else $error("bxw_tagpipe: store or atomic sent back to wait took a credit or a command");

  eviction_job_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && job_cmd_o.create && !job_cmd_o.store |-> evict_job_ok_i)
  else $error("bxw_tagpipe: eviction job created without an offer");

  shared_victim_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    allocate_o && !system_atomic && new_frame && victim_state.valid &&
      (|victim_state.sharers || victim_job_live_i) |-> wait_victim_o)
  else $error("bxw_tagpipe: allocation evicts a shared line without waiting for its job");

  kept_fill_is_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && outcome == OutcomeKeep |->
      !check_drop_i && !mshr_live_i && !tracker_hit_i && !own_job_live_i &&
      (line_hit_i ? !hit_state.sector_valid[sector] :
                    !victim_state.busy && (!victim_state.valid || (victim_state.sharers == '0 &&
                    victim_state.sector_dirty == '0 && !victim_state.inv_pending))))
  else $error("bxw_tagpipe: victim fill kept against a drop condition");

  job_done_only_without_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_o |-> pending_kept(
      word_i, new_word, outcome == OutcomeJobDone && !own_job_live_i
  ))
  else $error("bxw_tagpipe: inv pending cleared while a job of the line is live");

  fill_done_without_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) filldone_o |-> !own_job_hit_i)
  else $error("bxw_tagpipe: fill-done pass while a job of its line is live");

  injected_ops_never_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_o |-> request)
  else $error("bxw_tagpipe: injected op replayed");

  targets_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && op_i.op_type == OpTarget |-> sector_hit)
  else $error("bxw_tagpipe: target found its sector invalid");

  fill_done_on_busy_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filldone_o |-> line_hit_i && hit_state.busy)
  else $error("bxw_tagpipe: fill-done pass without its busy frame");

  failed_fill_is_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) filldone_o && op_i.error |-> op_i.last)
  else $error("bxw_tagpipe: failed fill-done pass leaves targets behind");
`endif

endmodule
