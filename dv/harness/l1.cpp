#include "l1.h"

#include <algorithm>

#include "Vbxw_top.h"
#include "log.h"
#include "spec.h"

L1::L1(int sm, Rng& rng, RefModel& ref) : sm_(sm), rng_(rng), ref_(ref) { reset(); }

void L1::reset() {
  free_tags_.clear();
  for (int tag = 0; tag < kMaxTags; tag++) free_tags_.push_back(tag);
  send_queue_.clear();
  outstanding_.clear();
  writes_outstanding_ = 0;
  copies_.clear();
  copy_keys_.clear();
  inv_buffer_.clear();
  ack_queue_.clear();
  credit_queue_.clear();
  jobs_unacked_.clear();
  credits_ = kCfg.link_credits;
  countable = 0;
  victim_acks = 0;
  first_accept = 0;
  invalidation_cycles.clear();
  received.clear();
  acknowledged.clear();
  acquire_time_ = now_;
  epoch_known_ = false;
  rsp_ready_ = false;
  request_waiting_ = false;
  response_waiting_ = false;
  ack_valid_ = false;
  credit_valid_ = false;
}

bool L1::can_issue() const {
  return outstanding() < settings.max_outstanding && static_cast<int>(free_tags_.size()) > 8;
}

bool L1::quiet() const {
  return send_queue_.empty() && outstanding_.empty() && inv_buffer_.empty() && ack_queue_.empty() &&
         credit_queue_.empty();
}

void L1::check_idle() const {
  for (auto& entry : outstanding_)
    ERROR("sm%d: %s tag %d to %llx accepted @%llu never got a response", sm_,
          req_kind_name(entry.second.request.kind), entry.first,
          (unsigned long long)entry.second.request.addr, (unsigned long long)entry.second.accept);
  if (!send_queue_.empty())
    ERROR("sm%d: %zu requests never accepted (head %s to %llx)", sm_, send_queue_.size(),
          req_kind_name(send_queue_.front().request.kind),
          (unsigned long long)send_queue_.front().request.addr);
  if (!inv_buffer_.empty() || !ack_queue_.empty() || !credit_queue_.empty())
    ERROR("sm%d: invalidation work left over", sm_);
}

bool L1::holds_tracked(uint64_t line) const {
  for (int s = 0; s < kSectors; s++) {
    const Copy* found = copy((line << 2) + static_cast<uint64_t>(s));
    if (found && found->tracked) return true;
  }
  return false;
}

uint64_t L1::ack_cycle(uint64_t line, uint64_t after) const {
  for (const Event& event : acknowledged)
    if (event.line == line && event.cycle >= after) return event.cycle;
  return 0;
}

uint64_t L1::receive_cycle(uint64_t line, uint64_t after) const {
  for (const Event& event : received)
    if (event.line == line && event.cycle >= after) return event.cycle;
  return 0;
}

const L1::Copy* L1::copy(uint64_t sector) const {
  auto found = copies_.find(sector);
  return found == copies_.end() ? nullptr : &found->second;
}

int L1::allocate_tag() {
  int index = static_cast<int>(rng_.range(0, static_cast<int64_t>(free_tags_.size()) - 1));
  int tag = free_tags_[index];
  free_tags_[index] = free_tags_.back();
  free_tags_.pop_back();
  return tag;
}

void L1::enqueue(Pending pending) {
  pending.request.sm = settings.sm_field >= 0 ? settings.sm_field : sm_;
  pending.request.tag = allocate_tag();
  pending.issue = now_;
  pending.acquire = acquire_time_;
  send_queue_.push_back(std::move(pending));
}

void L1::load(uint64_t addr, int scope, CompletionHandler done, unsigned allowed) {
  loads++;
  uint64_t sector = sector_of(addr);
  uint64_t seq = ++seq_;
  auto found = copies_.find(sector);
  if (settings.caching && found != copies_.end()) {
    l1_hits++;
    RefModel::Load record;
    record.sm = sm_;
    record.seq = seq;
    record.accept = now_;
    record.end = now_;
    record.acquire = acquire_time_;
    record.sector = sector;
    record.data = found->second.data;
    record.from_l1 = true;
    ref_.record_load(record);
    if (done) {
      Completion completion;
      completion.kind = kRspReadData;
      completion.addr = addr;
      completion.from_l1 = true;
      completion.tracked = found->second.tracked;
      completion.data = found->second.data;
      completion.issue = completion.accept = completion.first_valid = completion.done = now_;
      done(completion);
    }
    return;
  }
  Pending pending;
  pending.request.kind = kReqRead;
  pending.request.scope = scope;
  pending.request.addr = addr;
  pending.seq = seq;
  pending.allowed = allowed;
  pending.done = std::move(done);
  enqueue(std::move(pending));
}

void L1::store(uint64_t addr, uint32_t mask, const Sector& data, int scope, CompletionHandler done,
               unsigned allowed) {
  stores++;
  uint64_t sector = sector_of(addr);
  Pending pending;
  pending.request.kind = kReqWrite;
  pending.request.scope = scope;
  pending.request.addr = addr;
  pending.request.mask = mask;
  pending.request.data = data;
  pending.seq = ++seq_;
  pending.allowed = allowed;
  pending.done = std::move(done);
  pending.write = ref_.begin_write(sm_, pending.seq, sector, mask, data);
  auto found = copies_.find(sector);
  if (found != copies_.end()) {
    for (int byte = 0; byte < kSectorBytes; byte++)
      if ((mask >> byte) & 1u) found->second.data.b[byte] = data.b[byte];
    found->second.own |= mask;
  }
  if (settings.own_access_poisons) own_access_crossings += poison_line(line_of(addr));
  writes_outstanding_++;
  enqueue(std::move(pending));
}

void L1::atomic(uint64_t addr, int op, int size, uint64_t operand, uint64_t compare, int scope,
                CompletionHandler done, unsigned allowed) {
  atomics++;
  drop(sector_of(addr), false);
  if (settings.own_access_poisons) own_access_crossings += poison_line(line_of(addr));
  Pending pending;
  pending.request.kind = kReqAtomic;
  pending.request.scope = scope;
  pending.request.addr = addr;
  pending.request.amo_op = op;
  pending.request.amo_size = size;
  place_atomic_operands(pending.request, operand, compare);
  pending.seq = ++seq_;
  pending.allowed = allowed;
  pending.done = std::move(done);
  if (atomic_bad_request(addr, op, size, scope))
    pending.allowed = kAllowBadRequest;
  else
    pending.atomic = ref_.begin_atomic(sm_, pending.seq, addr, op, size, operand, compare);
  writes_outstanding_++;
  enqueue(std::move(pending));
}

void L1::acquire() {
  acquire_time_ = now_;
  std::vector<uint64_t> untracked;
  for (auto& entry : copies_)
    if (!entry.second.tracked) untracked.push_back(entry.first);
  std::sort(untracked.begin(), untracked.end());
  for (uint64_t sector : untracked) drop(sector, true);
  if (!settings.own_access_poisons) return;
  for (auto& entry : outstanding_)
    if (entry.second.request.kind == kReqRead) {
      own_access_crossings += !entry.second.poisoned;
      entry.second.poisoned = true;
    }
  for (auto& pending : send_queue_)
    if (pending.request.kind == kReqRead) pending.poisoned = true;
}

void L1::raw_victim_fill(uint64_t addr, const Sector& data, uint64_t epoch, CompletionHandler done) {
  victim_fills++;
  Pending pending;
  pending.request.kind = kReqVictimFill;
  pending.request.scope = kScopeGpu;
  pending.request.addr = addr;
  pending.request.mask = 0xffffffffu;
  pending.request.data = data;
  pending.request.epoch = epoch;
  pending.seq = seq_;
  pending.done = std::move(done);
  enqueue(std::move(pending));
}

void L1::drop_all() {
  std::vector<uint64_t> sectors(copy_keys_);
  for (uint64_t sector : sectors) drop(sector, true);
}

int L1::poison_line(uint64_t line) {
  int crossed = 0;
  for (auto& entry : outstanding_)
    if (entry.second.request.kind == kReqRead && line_of(entry.second.request.addr) == line) {
      crossed += !entry.second.poisoned;
      entry.second.poisoned = true;
    }
  for (auto& pending : send_queue_)
    if (pending.request.kind == kReqRead && line_of(pending.request.addr) == line)
      pending.poisoned = true;
  return crossed;
}

void L1::install(uint64_t sector, const Copy& copy) {
  auto found = copies_.find(sector);
  if (found != copies_.end()) {
    found->second = copy;
    return;
  }
  while (static_cast<int>(copies_.size()) >= settings.capacity && !copy_keys_.empty())
    drop(copy_keys_[rng_.range(0, static_cast<int64_t>(copy_keys_.size()) - 1)], true);
  copies_[sector] = copy;
  copy_keys_.push_back(sector);
}

void L1::drop(uint64_t sector, bool send_victim) {
  auto found = copies_.find(sector);
  if (found == copies_.end()) return;
  Copy copy = found->second;
  copies_.erase(found);
  auto key = std::find(copy_keys_.begin(), copy_keys_.end(), sector);
  if (key != copy_keys_.end()) {
    *key = copy_keys_.back();
    copy_keys_.pop_back();
  }
  if (send_victim && copy.hint && settings.victim_fills) {
    victim_fills++;
    Pending pending;
    pending.request.kind = kReqVictimFill;
    pending.request.scope = kScopeGpu;
    pending.request.addr = sector * kSectorBytes;
    pending.request.mask = 0xffffffffu;
    pending.request.data = copy.data;
    pending.request.epoch = copy.epoch;
    pending.seq = seq_;
    enqueue(std::move(pending));
  }
}

void L1::set_epoch(uint64_t epoch) {
  if (epoch_known_ && epoch != epoch_) {
    if (epoch < epoch_) ERROR("sm%d: epoch output went back from %llu to %llu", sm_,
                              (unsigned long long)epoch_, (unsigned long long)epoch);
    for (auto& entry : copies_)
      if (entry.second.hint && entry.second.epoch + 2 <= epoch) {
        entry.second.hint = false;
        expired_hints++;
      }
  }
  epoch_ = epoch;
  epoch_known_ = true;
}

void L1::drive(Vbxw_top* top, uint64_t cycle) {
  now_ = cycle;
  top->req_valid_i[sm_] = !send_queue_.empty();
  Bits bits = send_queue_.empty() ? Bits{} : encode_request(send_queue_.front().request);
  if (request_waiting_ && (send_queue_.empty() || bits.w != waiting_bits_.w))
    ERROR("sm%d: the L1 model changed a request that was waiting for req_ready_o", sm_);
  waiting_bits_ = bits;
  to_port(bits, top->req_i[sm_]);
  rsp_ready_ = rng_.chance(settings.rsp_ready);
  top->rsp_ready_i[sm_] = rsp_ready_;

  process_invalidations(cycle);
  ack_valid_ = !ack_queue_.empty();
  top->ack_valid_i[sm_] = ack_valid_;
  to_port(encode_ack(ack_valid_ ? ack_queue_.front().first : 0), top->ack_i[sm_]);
  credit_valid_ = !settings.hold_credits && !credit_queue_.empty() && credit_queue_.front() <= cycle;
  top->inv_credit_i[sm_] = credit_valid_;
}

void L1::process_invalidations(uint64_t cycle) {
  if (settings.hold_invalidations) return;
  while (!inv_buffer_.empty() && inv_buffer_.front().process_cycle <= cycle) {
    InvEntry entry = inv_buffer_.front();
    inv_buffer_.pop_front();
    uint64_t first = entry.inv.line << 2;
    for (int s = 0; s < kSectors; s++) drop(first + s, false);
    poison_line(entry.inv.line);
    ack_queue_.push_back({entry.inv.job, entry.inv.line});
    int64_t delay = rng_.range(settings.credit_min_delay, settings.credit_max_delay);
    if (rng_.chance(settings.credit_long_chance)) delay += rng_.range(0, settings.credit_long_delay);
    uint64_t credit = cycle + static_cast<uint64_t>(delay);
    credit_queue_.push_back(credit);
  }
}

void L1::sample(Vbxw_top* top, uint64_t cycle) {
  now_ = cycle;

  // request handshake
  request_waiting_ = !send_queue_.empty() && !top->req_ready_o[sm_];
  if (!send_queue_.empty() && top->req_ready_o[sm_]) {
    Pending pending = std::move(send_queue_.front());
    send_queue_.pop_front();
    pending.accept = cycle;
    DEBUG("sm%d: %s tag %d to %llx accepted", sm_, req_kind_name(pending.request.kind), pending.request.tag,
          (unsigned long long)pending.request.addr);
    accepted++;
    if (!first_accept) first_accept = cycle;
    pending.accept_epoch = epoch_;
    if (monitor) monitor->request_accepted(sm_, pending.request, cycle);
    if (pending.write >= 0) ref_.accept_write(pending.write, cycle);
    if (pending.atomic >= 0) ref_.accept_atomic(pending.atomic, cycle);
    outstanding_[pending.request.tag] = std::move(pending);
  }

  // response, held by the slice until taken
  bool rsp_valid = top->rsp_valid_o[sm_];
  Bits rsp_bits = rsp_valid ? from_port(top->rsp_o[sm_]) : Bits{};
  if (response_waiting_ && (!rsp_valid || rsp_bits.w != waiting_response_.w))
    ERROR("sm%d: the slice %s a response before rsp_ready_i took it", sm_, rsp_valid ? "changed" : "withdrew");
  if (rsp_valid && !response_waiting_) note_response(decode_response(rsp_bits), cycle);
  if (rsp_valid && rsp_ready_)
    DEBUG("sm%d: %s tag %d%s%s", sm_, rsp_kind_name(decode_response(rsp_bits).kind), decode_response(rsp_bits).tag,
          decode_response(rsp_bits).tracked ? " tracked" : "", decode_response(rsp_bits).hint ? " hinted" : "");
  response_waiting_ = rsp_valid && !rsp_ready_;
  waiting_response_ = rsp_bits;
  if (rsp_valid && rsp_ready_) handle_response(decode_response(rsp_bits), cycle);

  // invalidations are sunk every cycle
  if (top->inv_valid_o[sm_]) {
    Invalidation inv = decode_invalidation(from_port(top->inv_o[sm_]));
    DEBUG("sm%d: invalidation of line %llx job %d", sm_, (unsigned long long)inv.line, inv.job);
    invalidations++;
    invalidation_cycles.push_back(cycle);
    received.push_back({cycle, inv.line, inv.job});
    if (monitor) monitor->invalidation_received(sm_, inv, cycle);
    if (on_invalidation) on_invalidation(inv, cycle);

    // rule 3 and rule 7 apply from arrival: reads of the line in flight are used once, and no sector of the
    // line may go back as a victim fill while the invalidation waits in the buffer
    invalidation_crossings += poison_line(inv.line);
    for (int s = 0; s < kSectors; s++) {
      auto found = copies_.find((inv.line << 2) + static_cast<uint64_t>(s));
      if (found != copies_.end()) found->second.hint = false;
    }
    if (--credits_ < 0) ERROR("sm%d: invalidation of line %llx arrived without a link credit", sm_,
                              (unsigned long long)inv.line);
    if (jobs_unacked_[inv.job]++ > 0)
      ERROR("sm%d: second invalidation for job %d (line %llx) before the first was acknowledged", sm_,
            inv.job, (unsigned long long)inv.line);
    inv_buffer_.push_back({inv, cycle + 1 + rng_.range(settings.inv_min_delay, settings.inv_max_delay)});
  }
  if (ack_valid_) {
    int job = ack_queue_.front().first;
    DEBUG("sm%d: acknowledge of line %llx job %d", sm_, (unsigned long long)ack_queue_.front().second, job);
    acknowledged.push_back({cycle, ack_queue_.front().second, job});
    if (monitor) monitor->acknowledged(sm_, job, ack_queue_.front().second, cycle);
    ack_queue_.pop_front();
    if (--jobs_unacked_[job] == 0) jobs_unacked_.erase(job);
  }
  if (credit_valid_) {
    credit_queue_.pop_front();
    credits_++;
  }
}

void L1::note_response(const Response& response, uint64_t cycle) {
  auto found = outstanding_.find(response.tag);
  if (found == outstanding_.end()) return;
  Pending& pending = found->second;
  pending.first_valid = cycle;
  if (monitor) monitor->response_valid(sm_, pending.request, response, cycle);

  // the hint carries epoch_o of the instant the read was performed
  if (response.kind == kRspReadData && response.status == kStatusOk && response.hint && epoch_known_ &&
      (response.epoch < pending.accept_epoch || response.epoch > epoch_))
    ERROR("sm%d: read of %llx accepted in epoch %llu and answered in epoch %llu carries hint epoch %llu", sm_,
          (unsigned long long)pending.request.addr, (unsigned long long)pending.accept_epoch,
          (unsigned long long)epoch_, (unsigned long long)response.epoch);
}

void L1::handle_response(const Response& response, uint64_t cycle) {
  responses++;
  last_response = cycle;
  auto found = outstanding_.find(response.tag);
  if (found == outstanding_.end()) {
    ERROR("sm%d: %s response with tag %d that no outstanding request carries", sm_,
          rsp_kind_name(response.kind), response.tag);
    return;
  }
  Pending pending = std::move(found->second);
  outstanding_.erase(found);
  free_tags_.push_back(response.tag);
  const Request& request = pending.request;
  static const int expected_kind[] = {kRspReadData, kRspWriteAck, kRspAtomic, kRspVictimAck};
  if (response.kind != expected_kind[request.kind])
    ERROR("sm%d: %s to %llx tag %d answered with %s", sm_, req_kind_name(request.kind),
          (unsigned long long)request.addr, request.tag, rsp_kind_name(response.kind));
  if (!((pending.allowed >> response.status) & 1u))
    ERROR("sm%d: %s to %llx tag %d got status %s", sm_, req_kind_name(request.kind),
          (unsigned long long)request.addr, request.tag, status_name(response.status));
  bool ok = response.status == kStatusOk;
  bool counted_kind = request.kind == kReqRead || request.kind == kReqWrite ||
                      (request.kind == kReqAtomic && request.scope != kScopeSystem);
  if (counted_kind && response.status != kStatusBadRequest) countable++;
  if (request.kind == kReqVictimFill) victim_acks++;
  if ((!ok || request.kind != kReqRead) && (response.tracked || response.hint))
    ERROR("sm%d: %s %s response to %llx flagged tracked or hinted", sm_, status_name(response.status),
          rsp_kind_name(response.kind), (unsigned long long)request.addr);

  Completion completion;
  completion.kind = response.kind;
  completion.addr = request.addr;
  completion.status = response.status;
  completion.tracked = response.tracked;
  completion.hint = response.hint;
  completion.epoch = response.epoch;
  completion.data = response.data;
  completion.issue = pending.issue;
  completion.accept = pending.accept;
  completion.first_valid = pending.first_valid ? pending.first_valid : cycle;
  completion.done = cycle;

  switch (request.kind) {
    case kReqRead: {
      read_responses++;
      if (response.tracked && response.hint)
        ERROR("sm%d: read of %llx delivered both tracked and hinted", sm_, (unsigned long long)request.addr);
      if (request.scope == kScopeSystem && (response.tracked || response.hint))
        ERROR("sm%d: system-scope read of %llx delivered %s", sm_, (unsigned long long)request.addr,
              response.tracked ? "tracked" : "with a victim-fill hint");
      if (!ok) break;
      if (response.tracked) tracked_reads++;
      if (response.hint) hinted_reads++;
      RefModel::Load record;
      record.sm = sm_;
      record.seq = pending.seq;
      record.accept = pending.accept;
      record.end = cycle;
      record.acquire = pending.acquire;
      record.sector = sector_of(request.addr);
      record.data = response.data;
      ref_.record_load(record);
      if (on_read_data) on_read_data(sm_, record.sector, response.data);
      if (pending.poisoned) discarded_reads++;
      if (settings.caching && !pending.poisoned) {
        Copy copy;
        copy.data = response.data;
        copy.tracked = response.tracked;
        copy.hint = response.hint;
        copy.epoch = response.epoch;
        // rule 7: a hinted response two or more epochs old is installed without its hint
        if (copy.hint && epoch_known_ && response.epoch + 2 <= epoch_) {
          copy.hint = false;
          stale_hints_cleared++;
        }
        copy.delivered = cycle;
        install(sector_of(request.addr), copy);
      }
      break;
    }
    case kReqWrite: {
      writes_outstanding_--;
      if (ok) {
        ref_.ack_write(pending.write, cycle, true);
        if (on_write_ack) on_write_ack(sm_, pending.write);
      } else if (request.scope == kScopeSystem && response.status == kStatusBusError) {
        // performed in the slice, but memory may keep the old bytes
        ref_.mark_uncertain(pending.write, cycle);
      } else {
        // the own copy took the bytes at issue, but the store was not performed
        ref_.ack_write(pending.write, cycle, false);
        drop(sector_of(request.addr), false);
      }
      break;
    }
    case kReqAtomic: {
      writes_outstanding_--;
      completion.value = atomic_result(response, request.addr, request.amo_size);
      if (ok && !request.amo_size && (completion.value >> 32) != 0)
        ERROR("sm%d: 32-bit atomic result %llx is not zero-extended", sm_,
              (unsigned long long)completion.value);
      if (pending.atomic >= 0) {
        // a system-scope atomic that failed on AXI may or may not have reached memory
        bool unknown = !ok && request.scope == kScopeSystem;
        ref_.complete_atomic(pending.atomic, cycle, response.status, completion.value, unknown);
        if (ok && on_write_ack) on_write_ack(sm_, ref_.atomic_write(pending.atomic));
      }
      break;
    }
    default:
      break;
  }
  if (pending.done) pending.done(completion);
}
