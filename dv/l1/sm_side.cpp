#include <algorithm>

#include "Vbxw_l1_top.h"
#include "bench.h"
#include "log.h"

void SmSide::reset() {
  era++;
  presenting_ = false;
  presented_op_ = -1;
  queue.clear();
  queued_ids_.clear();
  open_accesses_.clear();
  own_writes_.clear();
  waiting_fence_seq_ = 0;
  outstanding_.clear();
  tag_busy_.assign(kMaxTags, false);
  loads_out_.clear();
  last_sent_write_.clear();
  expected_writes_.clear();
  gpu_loads_.clear();
  open_fence = -1;
  last_rsp_valid_ = false;
}

int SmSide::free_tag() {
  int start = static_cast<int>(bench_.rng.range(0, kMaxTags - 1));
  for (int i = 0; i < kMaxTags; i++) {
    int tag = (start + i) % kMaxTags;
    if (!tag_busy_[tag]) return tag;
  }
  return -1;
}

int SmSide::issue(const SmRequest& request, std::function<void(const SmOp&, const SmResponse&)> done) {
  SmOp op;
  op.req = request;
  op.on_done = std::move(done);
  op.era = era;
  ops.push_back(op);
  int id = static_cast<int>(ops.size()) - 1;
  enqueue(id);
  return id;
}

SmRequest SmSide::random_request() {
  Rng& rng = bench_.rng;
  const SmSettings& s = settings;
  SmRequest request;
  uint64_t line = lines[static_cast<size_t>(rng.range(0, static_cast<int64_t>(lines.size()) - 1))];
  int sector = s.only_sector >= 0 ? s.only_sector : static_cast<int>(rng.range(0, 3));
  request.addr = line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes;
  int total = s.load_cta + s.load_gpu + s.load_system + s.store + s.atomic + s.acquire + s.release + s.acq_rel;
  int pick = static_cast<int>(rng.range(0, total - 1));
  auto take = [&](int weight) {
    bool hit = pick < weight;
    pick -= weight;
    return hit;
  };
  if (take(s.load_cta)) {
    request.kind = kLoad;
    request.scope = kScopeCta;
  } else if (take(s.load_gpu)) {
    request.kind = kLoad;
    request.scope = kScopeGpu;
  } else if (take(s.load_system)) {
    request.kind = kLoad;
    request.scope = kScopeSystem;
  } else if (take(s.store)) {
    request.kind = kStore;
    request.scope = static_cast<int>(rng.range(0, 2));
    for (int word = 0; word < 4; word++) put_sector_word(request.data, 8 * word, 8, rng.next());
    request.mask = static_cast<uint32_t>(rng.next());
    if (rng.chance(0.25)) request.mask = ~0u;
    if (rng.chance(s.zero_mask)) request.mask = 0;
  } else if (take(s.atomic)) {
    request.kind = kAtomic;
    request.scope = static_cast<int>(rng.range(0, 2));
    request.amo_size = static_cast<int>(rng.range(0, 1));
    request.amo_op = static_cast<int>(rng.range(0, kAmoFadd));
    if (request.amo_op == kAmoFadd) {
      request.amo_size = 0;
      if (request.scope == kScopeSystem) request.scope = kScopeGpu;
    }
    int bytes = request.amo_size ? 8 : 4;
    request.addr += static_cast<uint64_t>(rng.range(0, kSectorBytes / bytes - 1) * bytes);
    uint64_t operand = rng.next();
    if (rng.chance(0.3)) operand &= 0xff;
    if (request.amo_op == kAmoFadd) operand = 0x3f800000u + static_cast<uint32_t>(rng.range(0, 0x7fffff));
    put_sector_word(request.data, 0, 8, operand);
    put_sector_word(request.data, 8, 8, rng.chance(0.5) ? rng.next() : 0);
  } else {
    int kind = take(s.acquire) ? kAcquire : (take(s.release) ? kRelease : kAcqRel);
    request.kind = kind;
    request.scope = static_cast<int>(rng.range(0, 2));
  }
  if (rng.range(0, 99) < s.reserved) request.scope = kScopeRsvd;
  if (rng.range(0, 199) < s.reserved) request.kind = static_cast<int>(rng.range(6, 7));
  if (request.kind == kAtomic && rng.range(0, 99) < s.bad_atomic) {
    switch (rng.range(0, 3)) {
      case 0: request.addr |= 2; break;
      case 1: request.amo_op = static_cast<int>(rng.range(11, 15)); break;
      case 2: request.amo_op = kAmoFadd; request.amo_size = 1; request.addr &= ~uint64_t{7}; break;
      default: request.amo_op = kAmoFadd; request.amo_size = 0; request.scope = kScopeSystem; break;
    }
  }
  return request;
}

void SmSide::drive() {
  Vbxw_l1_top* top = bench_.top;
  if (bench_.in_reset()) {
    top->sm_req_valid_i = 0;
    top->sm_rsp_ready_i = 0;
    rsp_ready_now_ = false;
    return;
  }
  if (!presenting_) {
    int tag = free_tag();
    if (tag >= 0 && !queue.empty()) {
      presented_ = queue.front();
      presented_op_ = queued_ids_.front();
      queue.pop_front();
      queued_ids_.pop_front();
      presenting_ = true;
    } else if (tag >= 0 && traffic && !lines.empty() && outstanding() < settings.max_outstanding &&
               bench_.rng.chance(settings.rate)) {
      presented_ = random_request();
      SmOp op;
      op.req = presented_;
      op.era = era;
      ops.push_back(op);
      presented_op_ = static_cast<int>(ops.size()) - 1;
      presenting_ = true;
    }
    if (presenting_) {
      presented_.tag = tag;
      ops[presented_op_].req.tag = tag;
      tag_busy_[tag] = true;
    }
  }
  top->sm_req_valid_i = presenting_;
  if (presenting_) to_port(encode_sm_request(presented_), top->sm_req_i);
  rsp_ready_now_ = hold_rsp ? false : bench_.rng.chance(settings.rsp_ready);
  top->sm_rsp_ready_i = rsp_ready_now_;
}

void SmSide::sample() {
  Vbxw_l1_top* top = bench_.top;
  // a response and a request can transfer on one edge, and the response counts first
  if (top->sm_rsp_valid_o) {
    Bits bits = from_port(top->sm_rsp_o);
    if (last_rsp_valid_ && !last_rsp_taken_ && bits.w != last_rsp_.w)
      ERROR("sm: sm_rsp_o changed while sm_rsp_valid_o waited for ready");
    if (!first_valid_) first_valid_ = bench_.cycle;
    if (rsp_ready_now_) {
      answer(decode_sm_response(bits));
      first_valid_ = 0;
    }
    last_rsp_valid_ = true;
    last_rsp_taken_ = rsp_ready_now_;
    last_rsp_ = bits;
  } else {
    if (last_rsp_valid_ && !last_rsp_taken_) ERROR("sm: sm_rsp_valid_o fell before its transfer");
    last_rsp_valid_ = false;
    first_valid_ = 0;
  }
  if (presenting_ && top->sm_req_ready_o) {
    presenting_ = false;
    accepted(presented_op_);
  }
}

void SmSide::accepted(int id) {
  SmOp& op = ops[id];
  uint64_t cycle = bench_.cycle;
  op.accepted = cycle;
  op.seq = next_seq_++;
  op.era = era;
  op.floor_cycle = acquire_floor_cycle;
  accepted_count++;
  last_accept_cycle = cycle;
  outstanding_[op.req.tag] = id;
  const SmRequest& request = op.req;
  uint64_t sector = sector_of(request.addr);
  uint64_t line = line_of(request.addr);
  bool bad = request.scope == kScopeRsvd || is_reserved_kind(request.kind);
  if (request.kind == kAtomic && request.addr % (request.amo_size ? 8 : 4) != 0) bad = true;

  // requests behind a waiting fence may be accepted, but neither answered nor sent before it takes effect
  if (!bad) {
    op.fence_seq = waiting_fence_seq_;
    if (fence_pending(op)) behind_waiting_fence++;
  }

  op.expect_bad = bad;
  op.must_skip = bad;
  if (bad) {
    DEBUG("sm: accepted bad request tag %d", request.tag);
    return;
  }
  switch (request.kind) {
    case kLoad:
      loads_out_[sector * 4 + static_cast<uint64_t>(request.scope)].insert(id);
      open_accesses_.insert(op.seq);
      break;
    case kStore:
      own_writes_[sector].push_back(id);
      expected_writes_[line].push_back(id);
      open_accesses_.insert(op.seq);
      bench_.kill_tokens(sector);
      break;
    case kAtomic:
      // the slice finds the other faults of an atomic, so those are sent as well
      op.expect_bad = atomic_is_bad(request.amo_op, request.amo_size, request.scope, request.addr);
      expected_writes_[line].push_back(id);
      if (!op.expect_bad) own_writes_[sector].push_back(id);
      open_accesses_.insert(op.seq);
      bench_.kill_tokens(sector);
      break;
    default:
      open_fence = id;
      if (fence_waits(request)) waiting_fence_seq_ = op.seq;
      if ((request.kind == kAcquire || request.kind == kAcqRel) && request.scope != kScopeCta)
        acquire_floor_cycle = cycle;
      break;
  }
  DEBUG("sm: accepted %s %s tag %d addr %llx", sm_kind_name(request.kind), scope_name(request.scope), request.tag,
        (unsigned long long)request.addr);
}

bool SmSide::load_outstanding(uint64_t sector, int scope) const {
  auto found = loads_out_.find(sector * 4 + static_cast<uint64_t>(scope));
  return found != loads_out_.end() && !found->second.empty();
}

void SmSide::check_read_request(int port, const Request& request) {
  uint64_t sector = sector_of(request.addr);
  if (request.scope > kScopeSystem) return;
  if (!load_outstanding(sector, request.scope)) {
    ERROR("port %d: %s read of sector %llx with no %s load of it outstanding", port, scope_name(request.scope),
          (unsigned long long)sector, scope_name(request.scope));
    return;
  }
  // requests of a line leave in acceptance order, so a read behind a write serves a load accepted after it, and a
  // load behind a waiting fence sends nothing until the fence takes effect
  auto written = last_sent_write_.find(line_of(request.addr));
  int after = written == last_sent_write_.end() ? 0 : written->second;
  bool owner = false, blocked = false;
  for (int id : loads_out_[sector * 4 + static_cast<uint64_t>(request.scope)]) {
    if (ops[id].seq <= after) continue;
    if (fence_pending(ops[id]))
      blocked = true;
    else
      owner = true;
  }
  if (!owner)
    ERROR("port %d: %s read of sector %llx %s", port, scope_name(request.scope), (unsigned long long)sector,
          blocked ? "sent for a load behind a fence that has not taken effect"
                  : "sent after a write of its line that the sm issued after every load of the sector outstanding");
}

int SmSide::match_write(int port, const Request& request) {
  uint64_t line = line_of(request.addr);
  auto& list = expected_writes_[line];
  auto mismatch = [&](const SmOp& op) -> std::string {
    const SmRequest& want = op.req;
    int want_kind = want.kind == kStore ? kReqWrite : kReqAtomic;
    if (request.kind != want_kind) return "kind";
    if (request.scope != want.scope) return "scope";
    if (request.kind == kReqWrite) {
      if (sector_of(request.addr) != sector_of(want.addr)) return "sector";
      if (request.mask != want.mask) return "mask";
      for (int byte = 0; byte < kSectorBytes; byte++)
        if (((want.mask >> byte) & 1u) && request.data.b[byte] != want.data.b[byte]) return "data";
      return "";
    }
    if (request.addr != want.addr) return "address";
    if (request.amo_op != want.amo_op) return "operation";
    if (request.amo_size != want.amo_size) return "size";
    int bytes = want.amo_size ? 8 : 4;
    if (sector_word(request.data, 0, bytes) != sector_word(want.data, 0, bytes)) return "operand";
    if (want.amo_op == kAmoCas && sector_word(request.data, 8, bytes) != sector_word(want.data, 8, bytes))
      return "compare value";
    return "";
  };
  while (!list.empty()) {
    int id = list.front();
    SmOp& op = ops[id];
    std::string wrong = mismatch(op);
    if (wrong.empty()) {
      list.pop_front();
      if (fence_pending(op))
        ERROR("port %d: %s tag %d sent to the slice before the fence ahead of it took effect", port,
              sm_kind_name(op.req.kind), op.req.tag);
      last_sent_write_[line] = std::max(last_sent_write_[line], op.seq);
      op.sent = true;
      op.port = port;
      op.slice_tag = request.tag;
      return id;
    }
    // resynchronize on a later match, so one fault is reported once
    for (auto it = list.begin(); it != list.end(); ++it) {
      if (mismatch(ops[*it]).empty()) {
        ERROR("port %d: %s of %llx sent ahead of the %s of tag %d to its line, which the sm issued first", port,
              req_kind_name(request.kind), (unsigned long long)request.addr, sm_kind_name(op.req.kind), op.req.tag);
        int found = *it;
        list.erase(it);
        ops[found].sent = true;
        ops[found].port = port;
        ops[found].slice_tag = request.tag;
        return found;
      }
    }
    ERROR("port %d: %s of %llx differs from the next sm %s of its line (tag %d) in its %s", port,
          req_kind_name(request.kind), (unsigned long long)request.addr, sm_kind_name(op.req.kind), op.req.tag,
          wrong.c_str());
    return -1;
  }
  ERROR("port %d: %s of %llx with no sm store or atomic of its line waiting to be sent", port,
        req_kind_name(request.kind), (unsigned long long)request.addr);
  return -1;
}

void SmSide::performed(int id, int version, uint64_t old_value) {
  SmOp& op = ops[id];
  op.version = version;
  op.old_value = old_value;
  if (op.req.kind == kStore) op.wrote = true;
}

void SmSide::slice_answered(int id, int status) {
  SmOp& op = ops[id];
  op.slice_answered = true;
  op.slice_status = status;
}

void SmSide::answer(const SmResponse& response) {
  uint64_t cycle = bench_.cycle;
  auto found = outstanding_.find(response.tag);
  if (found == outstanding_.end()) {
    ERROR("sm: %d response with tag %d, which has no request outstanding", response.kind, response.tag);
    return;
  }
  int id = found->second;
  DEBUG("sm: answered tag %d %s", response.tag, status_name(response.status));
  outstanding_.erase(found);
  tag_busy_[response.tag] = false;
  SmOp& op = ops[id];
  op.done = true;
  op.responded = cycle;
  op.status = response.status;
  op.data = response.data;
  op.first_valid = first_valid_ ? first_valid_ : cycle;
  responses++;
  last_response_cycle = cycle;
  const SmRequest& request = op.req;
  uint64_t sector = sector_of(request.addr);
  open_accesses_.erase(op.seq);

  int expected_kind = is_reserved_kind(request.kind) ? kSmRspFence : response_kind(request.kind);
  if (response.kind != expected_kind)
    ERROR("sm: %s tag %d answered with response kind %d", sm_kind_name(request.kind), request.tag, response.kind);

  if (request.kind == kLoad && !op.must_skip) {
    uint64_t key = sector * 4 + static_cast<uint64_t>(request.scope);
    auto found_loads = loads_out_.find(key);
    if (found_loads != loads_out_.end()) {
      found_loads->second.erase(id);
      if (found_loads->second.empty()) loads_out_.erase(found_loads);
    }
  }

  if (!op.must_skip && fence_pending(op))
    ERROR("sm: %s tag %d answered before the fence ahead of it took effect", sm_kind_name(request.kind), request.tag);

  if (op.expect_bad) {
    if (response.status != kStatusBadRequest)
      ERROR("sm: %s %s tag %d addr %llx op %d size %d answered %s, expected bad-request", sm_kind_name(request.kind),
            scope_name(request.scope), request.tag, (unsigned long long)request.addr, request.amo_op,
            request.amo_size, status_name(response.status));
    if (op.must_skip && op.sent) ERROR("sm: bad request tag %d was sent to the slice", request.tag);
    if (request.kind == kAtomic && !op.must_skip && !op.sent)
      ERROR("sm: atomic tag %d with a fault that only the slice finds was answered without a slice request",
            request.tag);
  } else if (request.kind == kLoad) {
    if (response.status == kStatusOk) {
      check_load(op, response);
    } else if (response.status == kStatusBusError) {
      SectorRecord& record = bench_.memory.sector(sector);
      load_errors_seen++;
      if (!record.error_seen || record.error_read < op.accepted)
        ERROR("sm: load tag %d of %llx answered bus-error, but no read of its sector failed since it was accepted",
              request.tag, (unsigned long long)request.addr);
    } else {
      ERROR("sm: load tag %d of %llx answered %s", request.tag, (unsigned long long)request.addr,
            status_name(response.status));
    }
  } else if (request.kind == kStore || request.kind == kAtomic) {
    if (!op.sent) {
      ERROR("sm: %s tag %d of %llx answered without a slice request", sm_kind_name(request.kind), request.tag,
            (unsigned long long)request.addr);
    } else if (!op.slice_answered) {
      ERROR("sm: %s tag %d of %llx answered before the slice answered it", sm_kind_name(request.kind), request.tag,
            (unsigned long long)request.addr);
    } else if (response.status != op.slice_status) {
      ERROR("sm: %s tag %d of %llx answered %s, the slice answered %s", sm_kind_name(request.kind), request.tag,
            (unsigned long long)request.addr, status_name(response.status), status_name(op.slice_status));
    } else if (request.kind == kAtomic && response.status == kStatusOk) {
      atomics_checked++;
      uint64_t value = sector_word(response.data, 0, 8);
      if (value != op.old_value)
        ERROR("sm: atomic %s%d tag %d of %llx returned %llx, the slice's old value is %llx", amo_name(request.amo_op),
              request.amo_size ? 64 : 32, request.tag, (unsigned long long)request.addr, (unsigned long long)value,
              (unsigned long long)op.old_value);
    } else {
      stores_checked++;
    }
  } else {
    check_fence(op);
  }
  if (open_fence == id) open_fence = -1;
  if (op.on_done) op.on_done(op, response);
}

bool SmSide::fence_pending(const SmOp& op) const {
  return op.fence_seq > 0 && !open_accesses_.empty() && *open_accesses_.begin() < op.fence_seq;
}

void SmSide::check_fence(SmOp& op) {
  fences_checked++;
  const SmRequest& request = op.req;
  if (fence_waits(request) && !open_accesses_.empty() && *open_accesses_.begin() < op.seq) {
    int first = *open_accesses_.begin();
    ERROR("sm: %s %s tag %d answered while an earlier access (sequence %d) is unanswered", sm_kind_name(request.kind),
          scope_name(request.scope), request.tag, first);
  }
  bool acquire = request.kind == kAcquire || request.kind == kAcqRel;
  if (acquire && request.scope != kScopeCta) bench_.kill_all_tokens();
}

bool SmSide::fence_waits(const SmRequest& request) const {
  return !(request.kind == kAcquire && request.scope == kScopeCta);
}

void SmSide::check_load(SmOp& op, const SmResponse& response) {
  loads_checked++;
  SliceMemory& memory = bench_.memory;
  const SmRequest& request = op.req;
  uint64_t sector = sector_of(request.addr);
  uint64_t cycle = bench_.cycle;
  auto& versions = memory.sector(sector).versions;
  bool system = request.scope == kScopeSystem;

  int high = memory.performed_by(sector, cycle);
  int low = 0;
  for (int index = static_cast<int>(versions.size()) - 1; index >= 0; index--)
    if (versions[index].visible <= op.floor_cycle) {
      low = index;
      break;
    }
  const char* floor_reason = "last acquire";
  // a gpu-scope load that hit read a tracked copy, which is never older than a store acknowledged before the
  // load. A load that merged was answered from a read response that arrived after it was accepted.
  auto answered = bench_.read_answered.find(sector);
  bool hit = answered == bench_.read_answered.end() || answered->second < op.accepted;
  if (request.scope == kScopeGpu && hit) {
    for (int index = static_cast<int>(versions.size()) - 1; index > low; index--)
      if (versions[index].visible <= op.accepted && versions[index].op < 0) {
        low = index;
        floor_reason = "stores acknowledged before a gpu-scope hit";
        break;
      }
  }
  if (system && memory.performed_by(sector, op.accepted) > low) {
    low = memory.performed_by(sector, op.accepted);
    floor_reason = "slice at acceptance";
  }

  std::vector<int> overlay;
  uint32_t wildcard = 0;
  for (int id : own_writes_[sector]) {
    const SmOp& write = ops[id];
    if (write.era != era || id == -1) continue;
    if (write.seq > op.seq) {
      if (write.version >= 0 && write.wrote && write.fate == 0) high = std::min(high, write.version - 1);
      continue;
    }
    if (write.fate == 1) {
      if (!(write.done && write.responded < op.accepted)) wildcard |= write.req.kind == kStore ? write.req.mask : 0;
      continue;
    }
    if (write.req.kind == kAtomic || system) {
      if (write.version < 0) {
        ERROR("sm: %s load tag %d of %llx answered before the earlier %s tag %d of its sector was performed",
              scope_name(request.scope), request.tag, (unsigned long long)request.addr, sm_kind_name(write.req.kind),
              write.req.tag);
        return;
      }
      if (write.version > low) {
        low = write.version;
        floor_reason = "own earlier write";
      }
      continue;
    }
    overlay.push_back(id);
  }

  // drop the writes of old eras from the list now and then
  auto& own = own_writes_[sector];
  if (own.size() > 64) {
    std::vector<int> kept;
    for (int id : own)
      if (ops[id].era == era && (!ops[id].done || ops[id].responded + 20000 > cycle)) kept.push_back(id);
    own.swap(kept);
  }

  if (low > high) {
    ERROR("sm: %s load tag %d of %llx: no version allowed, oldest %d (%s), newest %d of %zu", scope_name(request.scope),
          request.tag, (unsigned long long)request.addr, low, floor_reason, high, versions.size());
    return;
  }
  int match_low = -1, match_high = -1;
  for (int index = low; index <= high; index++) {
    Sector expected = versions[index].image;
    for (int id : overlay) {
      const SmOp& write = ops[id];
      if (write.version >= 0 && write.version <= index) continue;
      for (int byte = 0; byte < kSectorBytes; byte++)
        if ((write.req.mask >> byte) & 1u) expected.b[byte] = write.req.data.b[byte];
    }
    bool same = true;
    for (int byte = 0; byte < kSectorBytes && same; byte++)
      same = ((wildcard >> byte) & 1u) || expected.b[byte] == response.data.b[byte];
    if (same) {
      if (match_low < 0) match_low = index;
      match_high = index;
    }
  }
  if (match_low < 0) {
    std::string older;
    for (int index = 0; index < low && index < static_cast<int>(versions.size()); index++)
      if (!std::memcmp(versions[index].image.b, response.data.b, kSectorBytes)) older = " (equals older version " + std::to_string(index) + ")";
    ERROR("sm: %s load tag %d of %llx accepted @%llu returned %s%s, allowed versions %d (%s) to %d, newest %s",
          scope_name(request.scope), request.tag, (unsigned long long)request.addr, (unsigned long long)op.accepted,
          hex_sector(response.data).c_str(), older.c_str(), low, floor_reason, high,
          hex_sector(versions[high].image).c_str());
    return;
  }

  // a gpu-scope load is never older than a gpu-scope load of its sector answered before it was accepted
  if (request.scope == kScopeGpu) {
    auto& records = gpu_loads_[sector];
    for (const LoadRecord& record : records) {
      if (record.era != era || record.responded >= op.accepted) continue;
      if (match_high < record.low)
        ERROR("sm: gpu load tag %d of %llx returned version %d, older than version %d of a gpu load answered "
              "@%llu before it was accepted",
              request.tag, (unsigned long long)request.addr, match_high, record.low,
              (unsigned long long)record.responded);
    }
    records.push_back({cycle, match_low, match_high, era});
    if (records.size() > 24) records.erase(records.begin(), records.begin() + 8);
  }
}
