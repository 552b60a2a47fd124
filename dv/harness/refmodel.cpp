#include "refmodel.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <unordered_set>

#include "log.h"
#include "rng.h"

namespace {

uint64_t size_mask(int size) { return size == 1 ? ~uint64_t{0} : 0xffffffffULL; }

int size_bytes(int size) { return size == 1 ? 8 : 4; }

int64_t as_signed(uint64_t value, int size) {
  return size == 1 ? static_cast<int64_t>(value) : static_cast<int64_t>(static_cast<int32_t>(value));
}

float as_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof(value));
  return value;
}

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof(bits));
  return bits;
}

}  // namespace

uint64_t RefModel::apply_atomic(int op, int size, uint64_t old_value, uint64_t operand,
                                uint64_t compare) {
  uint64_t mask = size_mask(size);
  old_value &= mask;
  operand &= mask;
  compare &= mask;
  uint64_t result = old_value;
  switch (op) {
    case kAmoAdd: result = old_value + operand; break;
    case kAmoMin: result = as_signed(old_value, size) < as_signed(operand, size) ? old_value : operand; break;
    case kAmoMax: result = as_signed(old_value, size) > as_signed(operand, size) ? old_value : operand; break;
    case kAmoMinU: result = old_value < operand ? old_value : operand; break;
    case kAmoMaxU: result = old_value > operand ? old_value : operand; break;
    case kAmoAnd: result = old_value & operand; break;
    case kAmoOr: result = old_value | operand; break;
    case kAmoXor: result = old_value ^ operand; break;
    case kAmoExch: result = operand; break;
    case kAmoCas: result = old_value == compare ? operand : old_value; break;
    case kAmoFadd: {
      // host sse arithmetic rounds to nearest even
      volatile float sum = as_float(static_cast<uint32_t>(old_value)) + as_float(static_cast<uint32_t>(operand));
      result = float_bits(sum);
      if (sum != sum) result = 0x7fc00000u;
      break;
    }
    default: break;
  }
  return result & mask;
}

int RefModel::begin_write(int sm, uint64_t seq, uint64_t sector, uint32_t mask, const Sector& data) {
  Write write;
  write.sm = sm;
  write.seq = seq;
  write.sector = sector;
  write.mask = mask;
  write.data = data;
  writes_.push_back(write);
  int id = static_cast<int>(writes_.size()) - 1;
  sector_writes_[sector].push_back(id);
  return id;
}

void RefModel::ack_write(int id, uint64_t cycle, bool ok) {
  if (ok)
    writes_[id].ack = cycle;
  else
    writes_[id].failed = true;
}

void RefModel::host_write(uint64_t cycle, uint64_t addr, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) {
    uint64_t byte_addr = addr + i;
    Sector data{};
    data.b[byte_addr & 31] = bytes[i];
    int id = begin_write(-2, 0, sector_of(byte_addr), 1u << (byte_addr & 31), data);
    writes_[id].accept = cycle;
    writes_[id].ack = cycle;
  }
}

int RefModel::begin_atomic(int sm, uint64_t seq, uint64_t addr, int op, int size, uint64_t operand,
                           uint64_t compare) {
  Atomic atomic;
  atomic.sm = sm;
  atomic.seq = seq;
  atomic.addr = addr;
  atomic.op = op;
  atomic.size = size;
  atomic.operand = operand;
  atomic.compare = compare;
  uint32_t mask = 0;
  for (int i = 0; i < size_bytes(size); i++) mask |= 1u << ((addr + i) & 31);
  atomic.write = begin_write(sm, seq, sector_of(addr), mask, Sector{});
  atomics_.push_back(atomic);
  int id = static_cast<int>(atomics_.size()) - 1;
  writes_[atomic.write].atomic = id;
  return id;
}

void RefModel::accept_atomic(int id, uint64_t cycle) {
  atomics_[id].accept = cycle;
  writes_[atomics_[id].write].accept = cycle;
}

void RefModel::complete_atomic(int id, uint64_t cycle, int status, uint64_t old_value, bool unknown) {
  Atomic& atomic = atomics_[id];
  atomic.status = status;
  atomic.unknown = unknown;
  atomic.ack = cycle;
  atomic.observed = old_value & size_mask(atomic.size);
  Write& write = writes_[atomic.write];
  if (status == kStatusOk)
    write.ack = cycle;
  else
    write.failed = true;
}

bool RefModel::value_may_follow(int id, int byte, uint8_t value) const {
  const Write& write = writes_[id];
  if (write.data.b[byte] == value && write.atomic < 0) return true;
  auto found = sector_writes_.find(write.sector);
  if (found == sector_writes_.end()) return false;
  for (int other : found->second) {
    const Write& candidate = writes_[other];
    if (other == id || candidate.failed || !((candidate.mask >> byte) & 1u)) continue;
    if (candidate.ack != kNever && candidate.ack < write.accept) continue;
    if (candidate.atomic >= 0) return true;
    if (candidate.data.b[byte] == value) return true;
  }
  return write.atomic >= 0;
}

bool RefModel::definitely_older(uint64_t sector, int byte, uint8_t older, uint8_t newer,
                                uint64_t now) const {
  if (excluded_lines_.count(sector >> 2)) return false;
  uint8_t base = base_(sector * kSectorBytes + byte);
  bool older_seen = base == older;
  bool newer_seen = base == newer;
  uint64_t older_ack = 0;
  uint64_t newer_accept = base == newer ? 0 : kNever;
  auto found = sector_writes_.find(sector);
  if (found != sector_writes_.end()) {
    for (int id : found->second) {
      const Write& write = writes_[id];
      if (write.failed || !((write.mask >> byte) & 1u)) continue;
      if (write.accept == kNever || write.accept > now) continue;
      if (write.atomic >= 0) return false;
      if (write.data.b[byte] == older) {
        older_seen = true;
        older_ack = std::max(older_ack, write.uncertain ? kNever : write.ack);
      }
      if (write.data.b[byte] == newer) {
        newer_seen = true;
        newer_accept = std::min(newer_accept, write.accept);
      }
    }
  }
  if (!older_seen || !newer_seen) return false;
  return older_ack != kNever && older_ack < newer_accept;
}

std::string RefModel::history(uint64_t sector, int byte) const {
  std::string text;
  auto found = sector_writes_.find(sector);
  if (found == sector_writes_.end()) return text;
  for (int id : found->second) {
    const Write& write = writes_[id];
    if (!((write.mask >> byte) & 1u)) continue;
    char entry[120];
    std::snprintf(entry, sizeof(entry), " [sm%d %02x @%llu-%llu%s%s%s]", write.sm, write.data.b[byte],
                  (unsigned long long)write.accept, (unsigned long long)write.ack, write.atomic >= 0 ? " atomic" : "",
                  write.failed ? " failed" : "", write.uncertain ? " uncertain" : "");
    if (text.size() < 900) text += entry;
  }
  return text;
}

std::set<uint64_t> RefModel::written_lines() const {
  std::set<uint64_t> lines;
  for (auto& write : writes_) lines.insert(write.sector >> 2);
  return lines;
}

void RefModel::new_era(BaseByte base) {
  base_ = std::move(base);
  writes_.clear();
  loads_.clear();
  atomics_.clear();
  sector_writes_.clear();
  unknown_granules_.clear();
}

namespace {

struct Step {
  bool atomic;
  int index;
  int sm;
  uint64_t seq;
  uint64_t accept;
  uint64_t ack;
  int offset;
  int size;
  int op;
  uint64_t operand;
  uint64_t compare;
  uint64_t observed;
  uint8_t byte_mask;
  uint8_t values[8];
  uint64_t key;
};

class Serializer {
 public:
  explicit Serializer(std::vector<Step>& steps)
      : steps_(steps), placed_(steps.size(), 0), previous_(steps.size(), -1) {
    Rng rng(12345);
    for (auto& step : steps_) step.key = rng.next();
    // program order of each sm, as a chain
    std::map<int, std::vector<int>> by_sm;
    for (size_t i = 0; i < steps_.size(); i++) by_sm[steps_[i].sm].push_back(static_cast<int>(i));
    for (auto& entry : by_sm) {
      auto& chain = entry.second;
      if (entry.first < 0) continue;
      std::sort(chain.begin(), chain.end(), [&](int a, int b) { return steps_[a].seq < steps_[b].seq; });
      for (size_t k = 1; k < chain.size(); k++) previous_[chain[k]] = chain[k - 1];
    }
  }

  bool run(uint64_t start) { return search(start, 0, 0); }
  bool exhausted() const { return nodes_ > kNodeLimit; }
  const std::vector<int>& order() const { return order_; }

 private:
  static constexpr uint64_t kNodeLimit = 40000000;

  struct StateHash {
    size_t operator()(const std::pair<uint64_t, uint64_t>& state) const {
      return std::hash<uint64_t>()(state.first * 31 + state.second);
    }
  };

  static uint64_t apply(const Step& step, uint64_t value) {
    if (step.atomic) {
      uint64_t lane_mask = size_mask(step.size);
      uint64_t current = (value >> (8 * step.offset)) & lane_mask;
      uint64_t result = RefModel::apply_atomic(step.op, step.size, current, step.operand, step.compare);
      return (value & ~(lane_mask << (8 * step.offset))) | (result << (8 * step.offset));
    }
    for (int b = 0; b < 8; b++)
      if ((step.byte_mask >> b) & 1u)
        value = (value & ~(uint64_t{0xff} << (8 * b))) | (uint64_t{step.values[b]} << (8 * b));
    return value;
  }

  static uint64_t byte_lanes(uint8_t byte_mask) {
    uint64_t lanes = 0;
    for (int b = 0; b < 8; b++)
      if ((byte_mask >> b) & 1u) lanes |= uint64_t{0xff} << (8 * b);
    return lanes;
  }

  bool ready(size_t i, uint64_t earliest_ack) const {
    if (steps_[i].accept > earliest_ack) return false;
    return previous_[i] < 0 || placed_[previous_[i]];
  }

  bool search(uint64_t value, size_t depth, uint64_t placed_hash) {
    if (depth == steps_.size()) return true;
    if (++nodes_ > kNodeLimit) return false;
    uint64_t earliest_ack = kNever;
    uint64_t live = 0;
    for (size_t j = 0; j < steps_.size(); j++) {
      if (placed_[j]) continue;
      earliest_ack = std::min(earliest_ack, steps_[j].ack);
      if (steps_[j].atomic) live |= size_mask(steps_[j].size) << (8 * steps_[j].offset);
    }

    // bytes that no atomic still to be placed reads cannot change any outcome, so states that differ
    // only there are one state
    if (!seen_.insert({placed_hash, value & live}).second) return false;

    // a ready atomic that leaves the value as it is, or a ready store of bytes that nothing reads any
    // more, can go first in any order that works, so it is not branched on. Any other store must be
    // branched on even when its bytes match, because a later step may change them and need it again.
    for (size_t i = 0; i < steps_.size(); i++) {
      if (placed_[i] || !ready(i, earliest_ack)) continue;
      bool dead_store = !steps_[i].atomic && !(byte_lanes(steps_[i].byte_mask) & live);
      if (!dead_store && (!steps_[i].atomic || apply(steps_[i], value) != value)) continue;
      if (steps_[i].atomic && ((value >> (8 * steps_[i].offset)) & size_mask(steps_[i].size)) != steps_[i].observed)
        continue;
      uint64_t next = apply(steps_[i], value);
      placed_[i] = 1;
      order_.push_back(static_cast<int>(i));
      values_.push_back(next);
      if (search(next, depth + 1, placed_hash ^ steps_[i].key)) return true;
      placed_[i] = 0;
      order_.pop_back();
      values_.pop_back();
      return false;
    }

    // matching atomics before stores
    for (int pass = 0; pass < 2; pass++) {
      for (size_t i = 0; i < steps_.size(); i++) {
        const Step& step = steps_[i];
        if (placed_[i] || step.atomic != (pass == 0) || !ready(i, earliest_ack)) continue;
        if (step.atomic && ((value >> (8 * step.offset)) & size_mask(step.size)) != step.observed) continue;
        uint64_t next = apply(step, value);
        placed_[i] = 1;
        order_.push_back(static_cast<int>(i));
        values_.push_back(next);
        if (search(next, depth + 1, placed_hash ^ step.key)) return true;
        placed_[i] = 0;
        order_.pop_back();
        values_.pop_back();
        if (nodes_ > kNodeLimit) return false;
      }
    }
    return false;
  }

 public:
  std::vector<uint64_t> values_;

 private:
  std::vector<Step>& steps_;
  std::vector<char> placed_;
  std::vector<int> previous_;
  std::vector<int> order_;
  std::unordered_set<std::pair<uint64_t, uint64_t>, StateHash> seen_;
  uint64_t nodes_ = 0;
};

}  // namespace

bool RefModel::serialize_atomics(uint64_t granule, std::vector<int>& ops) {
  std::vector<Step> steps;
  for (int id : ops) {
    const Atomic& atomic = atomics_[id];
    if (atomic.status == -1 || atomic.unknown) {
      unknown_granules_.insert(granule);
      return true;
    }
    if (atomic.status != kStatusOk) continue;
    Step step{};
    step.atomic = true;
    step.index = id;
    step.sm = atomic.sm;
    step.seq = atomic.seq;
    step.accept = atomic.accept;
    step.ack = atomic.ack;
    step.offset = static_cast<int>(atomic.addr & 7);
    step.size = atomic.size;
    step.op = atomic.op;
    step.operand = atomic.operand;
    step.compare = atomic.compare;
    step.observed = atomic.observed;
    steps.push_back(step);
  }
  auto found = sector_writes_.find(granule >> 5);
  if (found != sector_writes_.end()) {
    for (int id : found->second) {
      const Write& write = writes_[id];
      if (write.atomic >= 0 || write.failed) continue;
      uint8_t byte_mask = static_cast<uint8_t>(write.mask >> (granule & 31));
      if (!byte_mask) continue;
      if (write.uncertain || write.ack == kNever) {
        unknown_granules_.insert(granule);
        return true;
      }
      Step step{};
      step.atomic = false;
      step.index = id;
      step.sm = write.sm;
      step.seq = write.seq;
      step.accept = write.accept;
      step.ack = write.ack;
      step.byte_mask = byte_mask;
      for (int b = 0; b < 8; b++) step.values[b] = write.data.b[(granule & 31) + b];
      steps.push_back(step);
    }
  }
  if (steps.empty()) return true;
  std::sort(steps.begin(), steps.end(), [](const Step& a, const Step& b) { return a.accept < b.accept; });
  uint64_t start = 0;
  for (int b = 0; b < 8; b++) start |= uint64_t{base_(granule + b)} << (8 * b);
  Serializer serializer(steps);
  if (!serializer.run(start)) {
    std::string detail;
    for (const Step& step : steps) {
      if (!step.atomic) continue;
      char text[160];
      std::snprintf(text, sizeof(text), " [sm%d %s%s op=%llx old=%llx @%llu-%llu]", step.sm,
                    amo_name(step.op), step.size ? "64" : "32", (unsigned long long)step.operand,
                    (unsigned long long)step.observed, (unsigned long long)step.accept,
                    (unsigned long long)step.ack);
      if (detail.size() < 1200) detail += text;
    }
    ERROR("ref: %s atomics at %llx: no serial order explains the returned values (start %llx):%s",
          serializer.exhausted() ? "undecided," : "", (unsigned long long)granule,
          (unsigned long long)start, detail.c_str());
    unknown_granules_.insert(granule);
    return false;
  }
  const auto& order = serializer.order();
  for (size_t position = 0; position < order.size(); position++) {
    const Step& step = steps[order[position]];
    if (!step.atomic) continue;
    uint64_t value = serializer.values_[position];
    Write& write = writes_[atomics_[step.index].write];
    for (int b = 0; b < size_bytes(step.size); b++)
      write.data.b[(granule & 31) + step.offset + b] = static_cast<uint8_t>(value >> (8 * (step.offset + b)));
  }
  return true;
}

bool RefModel::check_load(const Load& load) {
  if (excluded_lines_.count(load.sector >> 2)) return true;
  auto found = sector_writes_.find(load.sector);
  static const std::vector<int> none;
  const std::vector<int>& ids = found == sector_writes_.end() ? none : found->second;
  uint64_t sector_base = load.sector * kSectorBytes;
  bool ok = true;
  auto resident = [&](const Write& write) {
    return write.uncertain && write.response != kNever && load.end <= write.resident_until;
  };
  auto uncertain = [&](const Write& write) { return write.uncertain && !resident(write); };
  auto ack_of = [&](const Write& write) { return resident(write) ? write.response : write.ack; };
  for (int byte = 0; byte < kSectorBytes; byte++) {
    if (unknown_granules_.count((sector_base + byte) & ~uint64_t{7})) continue;
    // the newest write this load must not see past
    uint64_t threshold = 0;
    bool superseded_base = false;
    for (int id : ids) {
      const Write& write = writes_[id];
      if (write.failed || uncertain(write) || !((write.mask >> byte) & 1u)) continue;
      bool acquired = ack_of(write) != kNever && ack_of(write) < load.acquire;
      bool own_earlier = write.sm == load.sm && write.seq < load.seq;
      if (acquired || own_earlier) {
        superseded_base = true;
        threshold = std::max(threshold, write.accept);
      }
    }
    uint8_t value = load.data.b[byte];
    bool permitted = !superseded_base && base_(sector_base + byte) == value;
    for (size_t k = 0; k < ids.size() && !permitted; k++) {
      const Write& write = writes_[ids[k]];
      if (write.failed || !((write.mask >> byte) & 1u)) continue;
      bool visible = write.sm == load.sm ? write.seq < load.seq : write.accept < load.end;
      if (write.sm == -2) visible = write.accept < load.end;
      if (!visible) continue;
      if (!uncertain(write) && ack_of(write) != kNever && ack_of(write) < threshold) continue;
      if (write.data.b[byte] == value) permitted = true;
    }
    checked_bytes++;
    if (!permitted) {
      ok = false;
      if (reported_++ < 8) {
        std::string history;
        for (int id : ids) {
          const Write& write = writes_[id];
          if (!((write.mask >> byte) & 1u)) continue;
          char text[120];
          std::snprintf(text, sizeof(text), " [sm%d seq%llu %02x @%llu-%llu%s%s]", write.sm,
                        (unsigned long long)write.seq, write.data.b[byte],
                        (unsigned long long)write.accept, (unsigned long long)write.ack,
                        write.failed ? " failed" : "", write.uncertain ? " uncertain" : "");
          if (history.size() < 900) history += text;
        }
        ERROR("ref: sm%d %s load seq%llu of %llx byte %d @%llu-%llu (acquire @%llu) returned %02x, "
              "not permitted; base %02x, writes:%s",
              load.sm, load.from_l1 ? "l1-hit" : "l2", (unsigned long long)load.seq,
              (unsigned long long)(sector_base + byte), byte, (unsigned long long)load.accept,
              (unsigned long long)load.end, (unsigned long long)load.acquire, value,
              base_(sector_base + byte), history.c_str());
      } else {
        Log::get().errors++;
      }
      break;
    }
  }
  checked_loads++;
  return ok;
}

int RefModel::check(const std::function<uint8_t(uint64_t)>* memory) {
  int before = Log::get().errors;

  std::map<uint64_t, std::vector<int>> granules;
  for (size_t i = 0; i < atomics_.size(); i++) granules[atomics_[i].addr & ~uint64_t{7}].push_back(static_cast<int>(i));
  for (auto& entry : granules) serialize_atomics(entry.first, entry.second);

  for (const Load& load : loads_) check_load(load);

  if (memory) {
    int mismatches = 0;
    for (uint64_t line : written_lines()) {
      if (excluded_lines_.count(line)) continue;
      for (int offset = 0; offset < kLineBytes; offset++) {
        uint64_t addr = line * kLineBytes + offset;
        if (unknown_granules_.count(addr & ~uint64_t{7})) continue;
        auto found = sector_writes_.find(sector_of(addr));
        int byte = static_cast<int>(addr & 31);
        uint64_t threshold = 0;
        bool written = false;
        bool pending = false;
        if (found != sector_writes_.end()) {
          for (int id : found->second) {
            const Write& write = writes_[id];
            if (write.failed || write.uncertain || !((write.mask >> byte) & 1u)) continue;
            if (write.ack == kNever) pending = true;
            written = true;
            threshold = std::max(threshold, write.accept);
          }
        }
        if (pending) {
          ERROR("ref: write to %llx still unacknowledged at the final check", (unsigned long long)addr);
          continue;
        }
        uint8_t actual = (*memory)(addr);
        bool permitted = !written && base_(addr) == actual;
        if (found != sector_writes_.end()) {
          for (int id : found->second) {
            const Write& write = writes_[id];
            if (write.failed || !((write.mask >> byte) & 1u)) continue;
            if (!write.uncertain && write.ack < threshold) continue;
            if (write.data.b[byte] == actual) permitted = true;
          }
        }
        if (!permitted && mismatches++ < 8)
          ERROR("ref: final memory at %llx is %02x, not a value of the newest writes (base %02x)",
                (unsigned long long)addr, actual, base_(addr));
        else if (!permitted)
          Log::get().errors++;
      }
    }
  }
  return Log::get().errors - before;
}
