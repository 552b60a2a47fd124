#include "sm.h"

#include <algorithm>

#include "log.h"
#include "spec.h"

SmOp load_op(uint64_t addr, int scope) {
  SmOp op;
  op.kind = kL1Load;
  op.scope = scope;
  op.addr = addr;
  return op;
}

SmOp store_op(uint64_t addr, uint32_t mask, const Sector& data, int scope) {
  SmOp op;
  op.kind = kL1Store;
  op.scope = scope;
  op.addr = addr;
  op.mask = mask;
  op.data = data;
  return op;
}

SmOp store_word(uint64_t addr, uint32_t value, int scope) {
  Sector data{};
  int offset = static_cast<int>(addr & 28);
  for (int i = 0; i < 4; i++) data.b[offset + i] = static_cast<uint8_t>(value >> (8 * i));
  return store_op(addr & ~uint64_t{31}, 0xfu << offset, data, scope);
}

SmOp atomic_op(uint64_t addr, int op, int size, uint64_t operand, uint64_t compare, int scope) {
  SmOp result;
  result.kind = kL1Atomic;
  result.scope = scope;
  result.addr = addr;
  result.amo_op = op;
  result.amo_size = size;
  result.operand = operand;
  result.compare = compare;
  return result;
}

SmOp fence_op(int kind, int scope) {
  SmOp op;
  op.kind = kind;
  op.scope = scope;
  return op;
}

uint32_t word_of(const Sector& data, uint64_t addr) {
  int offset = static_cast<int>(addr & 28);
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= uint32_t{data.b[offset + i]} << (8 * i);
  return value;
}

Sm::Sm(int index, Rng& rng, RefModel& ref) : index_(index), rng_(rng), ref_(ref) { reset(0); }

void Sm::reset(uint64_t cycle) {
  program_.clear();
  presenting_ = false;
  outstanding_.clear();
  free_tags_.clear();
  for (int tag = 0; tag < kL1Tags; tag++) free_tags_.push_back(tag);
  ready_at_ = 0;
  head_scheduled_ = false;
  acquire_time_ = cycle;
  rsp_ready_ = false;
  rsp_waiting_ = false;
  ready_seen_ = false;
  first_ready = 0;
  first_accept = 0;
  first_ready_presented = false;
  gpu_loads_.clear();
  pairs_.clear();
}

int Sm::expected_kind(int kind) const {
  switch (kind) {
    case kL1Load: return kL1RspLoad;
    case kL1Store: return kL1RspStore;
    case kL1Atomic: return kL1RspAtomic;
    default: return kL1RspFence;
  }
}

void Sm::present(uint64_t cycle) {
  int slot = static_cast<int>(rng_.range(0, static_cast<int64_t>(free_tags_.size()) - 1));
  Pending pending;
  pending.op = std::move(program_.front());
  program_.pop_front();
  pending.tag = free_tags_[slot];
  free_tags_[slot] = free_tags_.back();
  free_tags_.pop_back();
  pending.seq = ++seq_;
  pending.present = cycle;
  pending.acquire = acquire_time_;

  SmRequest request;
  request.kind = pending.op.kind;
  request.scope = pending.op.scope;
  request.tag = pending.tag;
  request.addr = pending.op.addr;
  request.mask = pending.op.mask;
  request.data = pending.op.data;
  request.amo_op = pending.op.amo_op;
  request.amo_size = pending.op.amo_size;
  const SmOp& op = pending.op;
  if (op.kind == kL1Atomic) {
    Request slice_form;
    slice_form.amo_op = op.amo_op;
    slice_form.amo_size = op.amo_size;
    place_atomic_operands(slice_form, op.operand, op.compare);
    request.data = slice_form.data;
    if (atomic_bad_request(op.addr, op.amo_op, op.amo_size, op.scope))
      pending.op.allowed = kAllowBadRequest;
    else if (op.record)
      pending.atomic = ref_.begin_atomic(index_, pending.seq, op.addr, op.amo_op, op.amo_size, op.operand,
                                         op.compare);
  } else if (op.kind == kL1Store) {
    if (op.scope == kScopeRsvd)
      pending.op.allowed = kAllowBadRequest;
    else if (op.record)
      pending.write = ref_.begin_write(index_, pending.seq, sector_of(op.addr), op.mask, op.data);
  } else if (op.scope == kScopeRsvd || op.kind > kL1AcqRel) {
    pending.op.allowed = kAllowBadRequest;
  }
  current_ = std::move(pending);
  current_bits_ = encode_sm_request(request);
  presenting_ = true;
  head_scheduled_ = false;
}

void Sm::drive(SmSide& side, uint64_t cycle) {
  if (!presenting_ && !program_.empty() && !head_scheduled_) {
    ready_at_ = std::max(ready_at_, cycle) + static_cast<uint64_t>(program_.front().gap);
    head_scheduled_ = true;
  }
  if (!presenting_ && !program_.empty() && cycle >= ready_at_ &&
      static_cast<int>(outstanding_.size()) < max_outstanding && !free_tags_.empty())
    present(cycle);
  side.req_valid = presenting_;
  side.req = presenting_ ? current_bits_ : Bits{};
  rsp_ready_ = !hold_rsp && rng_.chance(rsp_ready);
  side.rsp_ready = rsp_ready_;
}

void Sm::sample(SmSide& side, uint64_t cycle) {
  if (side.req_ready && !ready_seen_) {
    ready_seen_ = true;
    first_ready = cycle;
    first_ready_presented = presenting_;
  }

  // request handshake
  if (presenting_ && side.req_ready) {
    current_.accept = cycle;
    accepted++;
    DEBUG("sm%d: %s tag %d of %llx scope %d accepted", index_, l1_kind_name(current_.op.kind), current_.tag,
          (unsigned long long)current_.op.addr, current_.op.scope);
    if (!first_accept) first_accept = cycle;
    if (current_.write >= 0) ref_.accept_write(current_.write, cycle);
    if (current_.atomic >= 0) ref_.accept_atomic(current_.atomic, cycle);
    bool gpu_acquire = (current_.op.kind == kL1Acquire || current_.op.kind == kL1AcqRel) &&
                       (current_.op.scope == kScopeGpu || current_.op.scope == kScopeSystem);
    if (gpu_acquire && current_.op.allowed == kAllowOk) acquire_time_ = cycle;
    presenting_ = false;
    ready_at_ = cycle + 1;
    head_scheduled_ = false;
    outstanding_[current_.tag] = std::move(current_);
  }

  // response handshake
  if (rsp_waiting_ && (!side.rsp_valid || side.rsp.w != rsp_waiting_bits_.w))
    ERROR("sm%d: sm response withdrawn or changed before sm_rsp_ready_i", index_);
  rsp_waiting_ = side.rsp_valid && !rsp_ready_;
  rsp_waiting_bits_ = side.rsp;
  if (!side.rsp_valid || !rsp_ready_) return;
  SmResponse response = decode_sm_response(side.rsp);
  auto found = outstanding_.find(response.tag);
  if (found == outstanding_.end()) {
    ERROR("sm%d: response kind %d with tag %d, which no outstanding request carries", index_, response.kind,
          response.tag);
    return;
  }
  Pending pending = std::move(found->second);
  outstanding_.erase(found);
  free_tags_.push_back(pending.tag);
  responses++;
  last_response = cycle;
  DEBUG("sm%d: response kind %d status %d tag %d", index_, response.kind, response.status, response.tag);
  complete(pending, response, cycle);
}

void Sm::complete(Pending& pending, const SmResponse& response, uint64_t cycle) {
  const SmOp& op = pending.op;
  if (response.kind != expected_kind(op.kind))
    ERROR("sm%d: %s tag %d to %llx answered with response kind %d", index_, l1_kind_name(op.kind), pending.tag,
          (unsigned long long)op.addr, response.kind);
  bool ok = response.status == kStatusOk;
  if (response.status == kStatusBusError) bus_errors++;
  if (!((op.allowed >> response.status) & 1u))
    ERROR("sm%d: %s tag %d to %llx (scope %d) got status %s", index_, l1_kind_name(op.kind), pending.tag,
          (unsigned long long)op.addr, op.scope, status_name(response.status));

  SmResponse altered = response;
  if (ok && op.record && ((op.kind == kL1Load && corrupt_load) || (op.kind == kL1Atomic && corrupt_atomic))) {
    altered.data.b[op.kind == kL1Atomic ? 0 : (op.addr & 24)] ^= 0x5a;
    corrupt_load = corrupt_atomic = false;
  }
  complete_checked(pending, altered, cycle);
}

void Sm::complete_checked(Pending& pending, const SmResponse& response, uint64_t cycle) {
  const SmOp& op = pending.op;
  bool ok = response.status == kStatusOk;
  SmResult result;
  result.kind = response.kind;
  result.status = response.status;
  result.data = response.data;
  result.accept = pending.accept;
  result.end = cycle;
  if (op.kind == kL1Load) {
    loads++;
    result.value = word_of(response.data, op.addr);
    if (ok && op.record) {
      RefModel::Load load;
      load.sm = index_;
      load.seq = pending.seq;
      load.accept = pending.accept;
      load.end = cycle;
      load.acquire = op.scope == kScopeSystem ? std::max(pending.acquire, pending.accept) : pending.acquire;
      load.sector = sector_of(op.addr);
      load.data = response.data;
      ref_.record_load(load);
      if (op.scope == kScopeGpu) {
        auto& seen = gpu_loads_[load.sector];
        int compared = 0;
        for (auto entry = seen.rbegin(); entry != seen.rend() && compared < 4; ++entry) {
          if (entry->end >= pending.accept) continue;
          if (std::equal(entry->data.b, entry->data.b + kSectorBytes, response.data.b)) break;
          pairs_.push_back({load.sector, entry->data, response.data, entry->end, pending.accept});
          compared++;
        }
        seen.push_back({pending.accept, cycle, response.data});
        if (seen.size() > 8) seen.pop_front();
      }
    }
  } else if (op.kind == kL1Store) {
    // a store that failed in its fill was not performed, but one that failed in its write-through
    // was, so either outcome stays possible for later loads and the image
    if (pending.write >= 0) {
      if (ok)
        ref_.ack_write(pending.write, cycle, true);
      else
        ref_.mark_uncertain(pending.write, cycle);
    }
  } else if (op.kind == kL1Atomic) {
    uint64_t value = 0;
    for (int i = 0; i < 8; i++) value |= uint64_t{response.data.b[i]} << (8 * i);
    if (op.amo_size == 0) value &= 0xffffffffULL;
    result.value = value;
    if (pending.atomic >= 0) ref_.complete_atomic(pending.atomic, cycle, response.status, value, false);
  }
  if (op.done) op.done(result);
}

int Sm::check_load_order(uint64_t now) const {
  int failures = 0;
  for (const LoadPair& pair : pairs_) {
    for (int byte = 0; byte < kSectorBytes; byte++) {
      if (pair.earlier.b[byte] == pair.later.b[byte]) continue;
      if (!ref_.definitely_older(pair.sector, byte, pair.later.b[byte], pair.earlier.b[byte], now)) continue;
      if (failures++ < 4)
        ERROR("sm%d: gpu-scope load of sector %llx accepted @%llu returned byte %d = %02x, older than %02x "
              "returned by its gpu-scope load that ended @%llu; writes:%s",
              index_, (unsigned long long)pair.sector, (unsigned long long)pair.later_accept, byte,
              pair.later.b[byte], pair.earlier.b[byte], (unsigned long long)pair.earlier_end,
              ref_.history(pair.sector, byte).c_str());
      else
        Log::get().errors++;
      break;
    }
  }
  return failures;
}

void Sm::check_idle() const {
  for (auto& entry : outstanding_)
    ERROR("sm%d: %s tag %d to %llx accepted @%llu never got a response", index_,
          l1_kind_name(entry.second.op.kind), entry.first, (unsigned long long)entry.second.op.addr,
          (unsigned long long)entry.second.accept);
  if (presenting_)
    ERROR("sm%d: %s to %llx presented @%llu never accepted", index_, l1_kind_name(current_.op.kind),
          (unsigned long long)current_.op.addr, (unsigned long long)current_.present);
  else if (!program_.empty())
    ERROR("sm%d: %zu requests of its program never presented", index_, program_.size());
}
