#include <algorithm>

#include "Vbxw_l1_top.h"
#include "bench.h"
#include "log.h"

SectorRecord& SliceMemory::sector(uint64_t sector) {
  auto found = sectors_.find(sector);
  if (found != sectors_.end()) return found->second;
  SectorRecord& record = sectors_[sector];
  Version initial;
  for (int word = 0; word < kSectorBytes / 8; word++)
    put_sector_word(initial.image, 8 * word, 8, mix64(seed_ ^ (sector * 4 + word) ^ 0x51ce));
  record.versions.push_back(initial);
  return record;
}

int SliceMemory::performed_by(uint64_t sector, uint64_t cycle) {
  auto& versions = this->sector(sector).versions;
  for (int index = static_cast<int>(versions.size()) - 1; index > 0; index--)
    if (versions[index].performed <= cycle) return index;
  return 0;
}

int SliceMemory::write(uint64_t sector, uint32_t mask, const Sector& data, uint64_t cycle, int op) {
  auto& versions = this->sector(sector).versions;
  Version next;
  next.image = versions.back().image;
  for (int byte = 0; byte < kSectorBytes; byte++)
    if ((mask >> byte) & 1u) next.image.b[byte] = data.b[byte];
  next.performed = cycle;
  next.visible = cycle;
  next.op = op;
  versions.push_back(next);
  return static_cast<int>(versions.size()) - 1;
}

uint64_t SliceMemory::new_job(uint64_t line, int port) {
  uint64_t serial = next_job_++;
  Job& job = jobs_[serial];
  job.line = line;
  job.port = port;
  lines_[line].live_jobs.insert(serial);
  return serial;
}

bool SliceMemory::jobs_done(const std::vector<uint64_t>& serials) {
  for (uint64_t serial : serials) {
    auto found = jobs_.find(serial);
    if (found != jobs_.end() && !found->second.acked) return false;
  }
  return true;
}

void SliceMemory::job_acked(uint64_t serial, uint64_t cycle) {
  Job& job = jobs_[serial];
  job.acked = true;
  job.acked_at = cycle;
  lines_[job.line].live_jobs.erase(serial);
  for (auto& dependent : job.dependents) {
    Version& version = sector(dependent.first).versions[dependent.second];
    if (--version.waits == 0) version.visible = cycle;
  }
  job.dependents.clear();
}

void SliceMemory::reset(uint64_t cycle) {
  for (auto& entry : jobs_) {
    if (entry.second.acked) continue;
    entry.second.acked = true;
    for (auto& dependent : entry.second.dependents) {
      Version& version = sector(dependent.first).versions[dependent.second];
      version.waits = 0;
      version.visible = cycle;
    }
    entry.second.dependents.clear();
  }
  for (auto& entry : lines_) {
    entry.second.sharer = false;
    entry.second.live_jobs.clear();
  }
}

void SlicePort::reset() {
  pending_.clear();
  held_.clear();
  presenting_ = false;
  arrival_order_.clear();
  credit_due_.clear();
  held_tags.clear();
  requested_ = false;
  inv_queue.clear();
  sent_jobs.clear();
  arrival_cycles.clear();
  job_busy_.assign(kCfg.jobs, false);
  link_credits = kCfg.link_credits;
  arrivals = credits = acks = 0;
  reads_in_flight = 0;
  last_valid_ = false;
  last_taken_ = false;
  inv_now_ = false;
  epoch = 0;
  next_epoch_at = kNever;
}

bool SlicePort::idle() const {
  return pending_.empty() && held_.empty() && !presenting_ && inv_queue.empty() && sent_jobs.empty() &&
         credits == arrivals && !last_valid_;
}

void SlicePort::describe() const {
  INFO("port %d: %zu requests to perform, %zu responses held, %s, %zu invalidations queued, %zu unacknowledged, "
       "%llu credits back of %llu, request valid %d",
       index_, pending_.size(), held_.size(), presenting_ ? "one presented" : "none presented", inv_queue.size(),
       sent_jobs.size(), (unsigned long long)credits, (unsigned long long)arrivals, last_valid_ ? 1 : 0);
}

void SlicePort::drive() {
  Vbxw_l1_top* top = bench_.top;
  const SliceSettings& settings = bench_.slice;
  Rng& rng = bench_.rng;
  top->epoch_i[index_] = epoch & kEpochMask;
  if (bench_.in_reset()) {
    ready_now_ = false;
    inv_now_ = false;
    top->req_ready_i[index_] = 0;
    top->rsp_valid_i[index_] = 0;
    top->inv_valid_i[index_] = 0;
    return;
  }
  ready_now_ = force_ready || (!hold_ready && rng.chance(settings.req_ready));
  top->req_ready_i[index_] = ready_now_;

  if (!presenting_ && (settings.fixed_latency || rng.chance(settings.rsp_rate))) {
    std::vector<size_t> eligible;
    for (size_t i = 0; i < held_.size(); i++)
      if (held_[i].ready_at <= bench_.cycle && bench_.memory.jobs_done(held_[i].waits) &&
          !held_tags.count(held_[i].rsp.tag))
        eligible.push_back(i);
    if (!eligible.empty()) {
      size_t pick = eligible[static_cast<size_t>(rng.range(0, static_cast<int64_t>(eligible.size()) - 1))];
      presented_ = held_[pick];
      held_.erase(held_.begin() + static_cast<long>(pick));
      presenting_ = true;
      // invalidations and other writers timed against the read response
      if (presented_.kind == kReqRead && rng.chance(settings.meet_rate)) {
        uint64_t line = presented_.sector >> 2;
        int sector_index = static_cast<int>(presented_.sector & 3);
        int choice = static_cast<int>(rng.range(0, 3));
        int delay = static_cast<int>(rng.range(1, 3));
        if (choice == 0) invalidate(line);
        if (choice == 1) foreign_write(line, sector_index);
        if (choice == 2) bench_.at(bench_.cycle + delay, [this, line] { invalidate(line); });
        if (choice == 3)
          bench_.at(bench_.cycle + delay, [this, line, sector_index] { foreign_write(line, sector_index); });
      }
    }
  }
  top->rsp_valid_i[index_] = presenting_;
  if (presenting_) to_port(encode_response(presented_.rsp), top->rsp_i[index_]);

  inv_now_ = false;
  if (!inv_queue.empty() && requested_ && link_credits > 0 && rng.chance(settings.inv_pace)) {
    std::vector<int> free;
    for (int job = 0; job < kCfg.jobs; job++)
      if (!job_busy_[job]) free.push_back(job);
    if (!free.empty()) {
      inv_serial_ = inv_queue.front();
      Job& job = bench_.memory.job(inv_serial_);
      job.index = free[static_cast<size_t>(rng.range(0, static_cast<int64_t>(free.size()) - 1))];
      Bits bits;
      bits.set(inv_layout().field("line").lsb, kLineAddrWidth, job.line);
      bits.set(inv_layout().field("job").lsb, kJobIdWidth, static_cast<uint64_t>(job.index));
      to_port(bits, top->inv_i[index_]);
      inv_now_ = true;
    }
  }
  top->inv_valid_i[index_] = inv_now_;
}

void SlicePort::sample() {
  Vbxw_l1_top* top = bench_.top;
  uint64_t cycle = bench_.cycle;

  // request channel
  if (top->req_valid_o[index_]) {
    Bits bits = from_port(top->req_o[index_]);
    if (last_valid_ && !last_taken_ && bits.w != last_req_.w)
      ERROR("port %d: req_o changed while req_valid_o waited for ready", index_);
    if (!waiting()) {
      presented++;
      if (!ready_now_) stalled_on_arrival++;
    }
    if (ready_now_) accept(decode_request(bits));
    last_valid_ = true;
    last_taken_ = ready_now_;
    last_req_ = bits;
  } else {
    if (last_valid_ && !last_taken_) ERROR("port %d: req_valid_o fell before its transfer", index_);
    last_valid_ = false;
  }

  // response channel
  if (presenting_ && top->rsp_ready_o[index_]) {
    presenting_ = false;
    bench_.slice_tags.erase(presented_.rsp.tag);
    const Response& rsp = presented_.rsp;
    DEBUG("port %d: answered %s tag %d %s%s%s", index_, rsp_kind_name(rsp.kind), rsp.tag, status_name(rsp.status),
          rsp.tracked ? " tracked" : "", rsp.hint ? " hinted" : "");
    if (presented_.kind == kReqRead) {
      reads_in_flight--;
      bench_.read_answered[presented_.sector] = cycle;
      SectorRecord& record = bench_.memory.sector(presented_.sector);
      if (rsp.status != kStatusOk) {
        record.error_read = cycle;
        record.error_seen = true;
      } else if (rsp.hint && epoch >= rsp.epoch + 2) {
        bench_.late_hints++;
        bench_.kill_tokens(presented_.sector);
      } else if (rsp.hint) {
        Token token;
        token.alive = true;
        token.epoch = rsp.epoch;
        token.image = rsp.data;
        token.delivered = cycle;
        bench_.tokens[presented_.sector].push_back(token);
      } else {
        bench_.kill_tokens(presented_.sector);
      }
    } else if (presented_.op >= 0) {
      bench_.sm.slice_answered(presented_.op, rsp.status);
    }
  }

  // acknowledges
  if (top->ack_valid_o[index_]) {
    int job_index = static_cast<int>(from_port(top->ack_o[index_]).get(0, kJobIdWidth));
    auto found = sent_jobs.find(job_index);
    if (found == sent_jobs.end()) {
      ERROR("port %d: acknowledge of job %d, which has no invalidation outstanding", index_, job_index);
    } else {
      uint64_t serial = found->second;
      Job& job = bench_.memory.job(serial);
      if (!arrival_order_.empty() && arrival_order_.front() != job_index)
        ERROR("port %d: job %d acknowledged ahead of job %d, which arrived first", index_, job_index,
              arrival_order_.front());
      arrival_order_.erase(std::find(arrival_order_.begin(), arrival_order_.end(), job_index));
      credit_due_.push_back(cycle + 1);
      int latency = static_cast<int>(cycle - job.arrival);
      int buffered = job.buffered_at_arrival + job.arrivals_since;
      max_ack_latency = std::max(max_ack_latency, latency);
      if (latency > Bench::ack_bound(buffered))
        ERROR("port %d: job %d of line %llx acknowledged %d cycles after arrival, bound %d for %d buffered",
              index_, job_index, (unsigned long long)job.line, latency, Bench::ack_bound(buffered), buffered);
      bench_.memory.job_acked(serial, cycle);
      bench_.buffered_jobs.erase(serial);
      sent_jobs.erase(found);
      job_busy_[job_index] = false;
      acks++;
      last_ack = cycle;
    }
  }

  // one credit in the cycle after each acknowledge
  bool credit = top->inv_credit_o[index_];
  if (credit && (credit_due_.empty() || credit_due_.front() != cycle))
    ERROR("port %d: credit returned in a cycle that follows no acknowledge", index_);
  if (!credit && !credit_due_.empty() && credit_due_.front() == cycle)
    ERROR("port %d: no credit in the cycle after an acknowledge", index_);
  while (!credit_due_.empty() && credit_due_.front() <= cycle) credit_due_.pop_front();
  if (credit) {
    if (credits + 1 > arrivals) {
      ERROR("port %d: credit returned with %llu credits back and %llu invalidations received", index_,
            (unsigned long long)credits, (unsigned long long)arrivals);
    } else {
      credits++;
      link_credits++;
      int hold = static_cast<int>(cycle - arrival_cycles.front());
      arrival_cycles.pop_front();
      max_credit_hold = std::max(max_credit_hold, hold);
    }
  }

  // invalidation arrival
  if (inv_now_) {
    uint64_t serial = inv_serial_;
    inv_queue.pop_front();
    Job& job = bench_.memory.job(serial);
    for (uint64_t other : bench_.buffered_jobs) bench_.memory.job(other).arrivals_since++;
    bench_.buffered_jobs.insert(serial);
    job.sent = true;
    job.arrival = cycle;
    job.buffered_at_arrival = static_cast<int>(bench_.buffered_jobs.size());
    job_busy_[job.index] = true;
    sent_jobs[job.index] = serial;
    arrival_order_.push_back(job.index);
    link_credits--;
    arrivals++;
    arrival_cycles.push_back(cycle);
    for (int sector = 0; sector < kSectors; sector++) {
      uint64_t address = job.line * 4 + static_cast<uint64_t>(sector);
      bench_.kill_tokens(address);
      auto answered = bench_.read_answered.find(address);
      if (answered != bench_.read_answered.end() && answered->second + 4 >= cycle) bench_.inv_near_fill++;
    }
    bool meets = presenting_ && presented_.kind == kReqRead && (presented_.sector >> 2) == job.line;
    for (auto& held : held_) meets = meets || (held.kind == kReqRead && (held.sector >> 2) == job.line);
    for (auto& waiting : pending_) meets = meets || (waiting.req.kind == kReqRead && line_of(waiting.req.addr) == job.line);
    if (meets) bench_.inv_meets_read++;
    DEBUG("port %d: invalidation of line %llx job %d", index_, (unsigned long long)job.line, job.index);
  }
}

void SlicePort::accept(const Request& request) {
  uint64_t line = line_of(request.addr);
  for (auto& watcher : bench_.request_watchers) watcher(index_, request);
  if (request.sm != bench_.sm_id)
    ERROR("port %d: request sm field %d, sm_id_i %d", index_, request.sm, bench_.sm_id);
  requested_ = true;
  if (bench_.slice_tags.count(request.tag))
    ERROR("port %d: tag %d reused while outstanding (%s of %llx)", index_, request.tag,
          req_kind_name(request.kind), (unsigned long long)request.addr);
  bench_.slice_tags.insert(request.tag);
  int first = 0, count = kL1.miss_entries;
  if (request.kind == kReqWrite || request.kind == kReqAtomic) {
    first = kL1.miss_entries;
    count = kL1.store_entries;
  } else if (request.kind == kReqVictimFill) {
    first = kL1.miss_entries + kL1.store_entries;
    count = kL1.victim_entries;
  }
  if (request.tag < first || request.tag >= first + count)
    ERROR("port %d: %s with tag %d, outside its range %d to %d", index_, req_kind_name(request.kind), request.tag,
          first, first + count - 1);
  if (request.kind == kReqVictimFill && request.scope != kScopeGpu)
    ERROR("port %d: victim fill of %llx with scope %s", index_, (unsigned long long)request.addr,
          scope_name(request.scope));
  if (slice_port_of(line) != index_)
    ERROR("port %d: %s of line %llx, which belongs to port %d", index_, req_kind_name(request.kind),
          (unsigned long long)line, slice_port_of(line));
  if (request.scope == kScopeRsvd)
    ERROR("port %d: %s of %llx with the reserved scope", index_, req_kind_name(request.kind),
          (unsigned long long)request.addr);

  bench_.last_tag[sector_of(request.addr)] = request.tag;
  Pending pending;
  pending.req = request;
  pending.accepted = bench_.cycle;
  const SliceSettings& settings = bench_.slice;
  Rng& rng = bench_.rng;
  switch (request.kind) {
    case kReqRead:
      reads++;
      reads_in_flight++;
      max_reads_in_flight = std::max(max_reads_in_flight, reads_in_flight);
      bench_.sm.check_read_request(index_, request);
      bench_.read_accepted[sector_of(request.addr)] = bench_.cycle;
      pending.fail = rng.chance(settings.read_error);
      break;
    case kReqWrite:
      writes++;
      pending.op = bench_.sm.match_write(index_, request);
      pending.fail = rng.chance(settings.write_error);
      break;
    case kReqAtomic:
      atomics++;
      pending.op = bench_.sm.match_write(index_, request);
      pending.fail = rng.chance(settings.atomic_error);
      break;
    default:
      fills++;
      bench_.fills_of[sector_of(request.addr)]++;
      check_fill(request);
      break;
  }
  if (pending.op >= 0) bench_.sm.ops[pending.op].fate = pending.fail ? 1 : 0;
  DEBUG("port %d: accepted %s %s tag %d addr %llx%s", index_, scope_name(request.scope), req_kind_name(request.kind),
        request.tag, (unsigned long long)request.addr, pending.fail ? ", to fail" : "");

  // requests of one line are performed in acceptance order
  pending.perform_at = bench_.cycle + static_cast<uint64_t>(rng.range(0, settings.fixed_latency ? 0 : settings.perform_max));
  for (auto& earlier : pending_)
    if (line_of(earlier.req.addr) == line) pending.perform_at = std::max(pending.perform_at, earlier.perform_at);
  pending_.push_back(pending);
}

void SlicePort::check_fill(const Request& request) {
  uint64_t sector = sector_of(request.addr);
  auto& list = bench_.tokens[sector];
  for (auto& token : list) {
    if (token.alive && token.epoch == request.epoch && !std::memcmp(token.image.b, request.data.b, kSectorBytes)) {
      token.alive = false;
      return;
    }
  }
  for (auto& token : list) {
    if (!token.alive && token.killed && token.epoch == request.epoch &&
        !std::memcmp(token.image.b, request.data.b, kSectorBytes)) {
      token.killed = 0;
      bench_.late_fills++;
      if (bench_.strict_fills)
        ERROR("port %d: victim fill of sector %llx after its copy was dropped at @%llu (invalidation, store, "
              "acquire or a newer install)",
              index_, (unsigned long long)sector, (unsigned long long)token.delivered);
      return;
    }
  }
  std::string known;
  for (auto& token : list)
    known += " epoch " + std::to_string(token.epoch) + (token.alive ? " live" : " dropped");
  ERROR("port %d: victim fill of sector %llx epoch %llu data %s matches no hinted delivery (hints:%s)", index_,
        (unsigned long long)sector, (unsigned long long)request.epoch, hex_sector(request.data).c_str(),
        known.empty() ? " none" : known.c_str());
}

void SlicePort::respond(Pending& pending, Response response, std::vector<uint64_t> waits, int kind) {
  const SliceSettings& settings = bench_.slice;
  Held held;
  response.tag = pending.req.tag;
  held.rsp = response;
  held.kind = kind;
  held.sector = sector_of(pending.req.addr);
  held.op = pending.op;
  held.waits = std::move(waits);
  if (settings.fixed_latency)
    held.ready_at = pending.accepted + static_cast<uint64_t>(settings.fixed);
  else
    held.ready_at = bench_.cycle + static_cast<uint64_t>(bench_.rng.range(settings.latency_min, settings.latency_max));
  held_.push_back(held);
}

void SlicePort::perform(Pending& pending) {
  const Request& request = pending.req;
  SliceMemory& memory = bench_.memory;
  const SliceSettings& settings = bench_.slice;
  Rng& rng = bench_.rng;
  uint64_t sector = sector_of(request.addr);
  uint64_t line = line_of(request.addr);
  LineRecord& record = memory.line(line);
  std::vector<uint64_t> live(record.live_jobs.begin(), record.live_jobs.end());
  Response response;

  if (request.kind == kReqRead) {
    response.kind = kRspReadData;
    if (pending.fail) {
      response.status = kStatusBusError;
      respond(pending, response, {}, kReqRead);
      return;
    }
    response.data = memory.sector(sector).versions.back().image;
    int delivery = this->delivery >= 0 ? this->delivery : settings.delivery;
    if (delivery == kDeliverMixed) delivery = static_cast<int>(rng.range(1, 3));
    if (!live.empty() || request.scope == kScopeSystem) {
    } else if (record.sharer || delivery == kDeliverTracked) {
      response.tracked = true;
      record.sharer = true;
    } else if (delivery == kDeliverHinted) {
      response.hint = true;
      response.epoch = epoch;
      if (rng.chance(settings.slice_drop)) memory.sector(sector).slice_valid = false;
    }
    respond(pending, response, live, kReqRead);
    return;
  }

  if (request.kind == kReqWrite) {
    response.kind = kRspWriteAck;
    // a failed fill performs nothing, but a system-scope store whose write-through fails stays performed
    bool written_through = pending.fail && request.scope == kScopeSystem && rng.chance(0.5);
    if (pending.fail && !written_through) {
      response.status = kStatusBusError;
      respond(pending, response, {}, kReqWrite);
      return;
    }
    if (pending.fail) response.status = kStatusBusError;
    int version = memory.write(sector, request.mask, request.data, bench_.cycle, pending.op);
    record.stored = true;
    record.store_epoch = epoch;
    memory.sector(sector).slice_valid = true;
    if (pending.op >= 0) bench_.sm.performed(pending.op, version, 0);
    respond(pending, response, live, kReqWrite);
    return;
  }

  if (request.kind == kReqAtomic) {
    response.kind = kRspAtomic;
    if (atomic_is_bad(request.amo_op, request.amo_size, request.scope, request.addr)) {
      response.status = kStatusBadRequest;
      respond(pending, response, {}, kReqAtomic);
      return;
    }
    if (pending.fail) {
      response.status = kStatusBusError;
      respond(pending, response, {}, kReqAtomic);
      return;
    }
    int bytes = request.amo_size ? 8 : 4;
    int offset = static_cast<int>(request.addr & 31);
    const Sector& image = memory.sector(sector).versions.back().image;
    uint64_t old_value = sector_word(image, offset, bytes);
    uint64_t operand = sector_word(request.data, 0, bytes);
    uint64_t compare = sector_word(request.data, 8, bytes);
    uint64_t result = atomic_result(request.amo_op, request.amo_size, old_value, operand, compare);
    // a system-scope atomic first invalidates every sharer, the requester included
    if (request.scope == kScopeSystem && record.sharer) live.push_back(invalidate(line));
    int version = memory.current(sector);
    bool wrote = !(request.amo_op == kAmoCas && old_value != compare);
    if (wrote) {
      Sector data{};
      put_sector_word(data, offset, bytes, result);
      uint32_t mask = (bytes == 8 ? 0xffu : 0xfu) << offset;
      version = memory.write(sector, mask, data, bench_.cycle, pending.op);
    }
    record.stored = true;
    record.store_epoch = epoch;
    memory.sector(sector).slice_valid = true;
    if (pending.op >= 0) {
      bench_.sm.ops[pending.op].wrote = wrote;
      bench_.sm.performed(pending.op, version, old_value);
    }
    put_sector_word(response.data, 0, 8, old_value);
    respond(pending, response, live, kReqAtomic);
    return;
  }

  // victim fill, kept or dropped by the slice's rules
  response.kind = kRspVictimAck;
  SectorRecord& target = memory.sector(sector);
  bool keep = epoch < request.epoch + 2 && epoch >= request.epoch;
  if (record.stored && record.store_epoch >= request.epoch) keep = false;
  if (!live.empty()) keep = false;
  if (target.slice_valid) keep = false;
  DEBUG("port %d: victim fill of sector %llx epoch %llu at epoch %llu %s", index_, (unsigned long long)sector,
        (unsigned long long)request.epoch, (unsigned long long)epoch, keep ? "kept" : "dropped");
  if (keep) {
    if (std::memcmp(target.versions.back().image.b, request.data.b, kSectorBytes))
      ERROR("port %d: victim fill of sector %llx epoch %llu passes the slice's checks but carries %s, the slice "
            "holds %s",
            index_, (unsigned long long)sector, (unsigned long long)request.epoch, hex_sector(request.data).c_str(),
            hex_sector(target.versions.back().image).c_str());
    target.slice_valid = true;
    fills_kept++;
  }
  respond(pending, response, {}, kReqVictimFill);
}

void SlicePort::after_edge() {
  const SliceSettings& settings = bench_.slice;
  Rng& rng = bench_.rng;
  uint64_t cycle = bench_.cycle;
  if (cycle >= next_epoch_at) {
    epoch++;
    next_epoch_at = cycle + static_cast<uint64_t>(settings.epoch_cycles);
    for (auto& entry : bench_.tokens) {
      if (slice_port_of(entry.first >> 2) != index_) continue;
      for (auto& token : entry.second)
        if (token.alive && token.epoch + 2 <= epoch) {
          token.alive = false;
          token.killed = cycle;
        }
    }
  }

  std::set<uint64_t> blocked;
  for (auto& pending : pending_) {
    uint64_t line = line_of(pending.req.addr);
    if (!blocked.count(line) && pending.perform_at <= cycle) {
      perform(pending);
      pending.performed = true;
    } else {
      blocked.insert(line);
    }
  }
  pending_.erase(std::remove_if(pending_.begin(), pending_.end(), [](const Pending& p) { return p.performed; }),
                 pending_.end());

  // other writers and the slice's own evictions
  if (settings.foreign_write <= 0 && settings.evict <= 0 && settings.random_inv <= 0) return;
  std::vector<uint64_t> mine;
  for (uint64_t line : bench_.sm.lines)
    if (slice_port_of(line) == index_) mine.push_back(line);
  if (mine.empty()) return;
  auto pick = [&] { return mine[static_cast<size_t>(rng.range(0, static_cast<int64_t>(mine.size()) - 1))]; };
  if (rng.chance(settings.foreign_write)) foreign_write(pick(), static_cast<int>(rng.range(0, 3)));
  if (rng.chance(settings.evict)) evict(pick());
  if (rng.chance(settings.random_inv)) invalidate(pick());
}

uint64_t SlicePort::invalidate(uint64_t line) {
  if (bench_.in_reset()) return 0;
  uint64_t serial = bench_.memory.new_job(line, index_);
  bench_.memory.line(line).sharer = false;
  inv_queue.push_back(serial);
  return serial;
}

void SlicePort::foreign_write(uint64_t line, int sector_index) {
  if (bench_.in_reset()) return;
  Rng& rng = bench_.rng;
  SliceMemory& memory = bench_.memory;
  uint64_t sector = line * 4 + static_cast<uint64_t>(sector_index);
  Sector data{};
  for (int word = 0; word < 4; word++) put_sector_word(data, 8 * word, 8, rng.next());
  uint32_t mask = static_cast<uint32_t>(rng.next());
  if (rng.chance(0.3)) mask = ~0u;
  if (!mask) mask = 1;
  int version = memory.write(sector, mask, data, bench_.cycle, -1);
  LineRecord& record = memory.line(line);
  record.stored = true;
  record.store_epoch = epoch;
  memory.sector(sector).slice_valid = true;
  std::vector<uint64_t> waits(record.live_jobs.begin(), record.live_jobs.end());
  if (waits.empty() && record.sharer) waits.push_back(invalidate(line));
  Version& written = memory.sector(sector).versions[version];
  written.waits = static_cast<int>(waits.size());
  if (!waits.empty()) written.visible = kNever;
  for (uint64_t serial : waits) memory.job(serial).dependents.push_back({sector, version});
  DEBUG("port %d: other sm writes sector %llx, version %d, %zu jobs", index_, (unsigned long long)sector, version,
        waits.size());
}

void SlicePort::evict(uint64_t line) {
  if (bench_.in_reset()) return;
  if (bench_.memory.line(line).sharer) invalidate(line);
  for (int sector = 0; sector < kSectors; sector++) bench_.memory.sector(line * 4 + sector).slice_valid = false;
}
