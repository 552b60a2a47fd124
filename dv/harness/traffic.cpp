#include "traffic.h"

#include <cstring>

Sector random_sector(Rng& rng) {
  Sector sector;
  for (int i = 0; i < kSectorBytes; i += 8) {
    uint64_t value = rng.next();
    std::memcpy(&sector.b[i], &value, 8);
  }
  return sector;
}

uint32_t random_mask(Rng& rng) {
  switch (rng.range(0, 5)) {
    case 0: return 0xffffffffu;
    case 1: return 1u << rng.range(0, 31);
    case 2: return 0xffu << (8 * rng.range(0, 3));
    default: return static_cast<uint32_t>(rng.next());
  }
}

float random_float(Rng& rng) {
  switch (rng.range(0, 9)) {
    case 0: return 0.0f;
    case 1: return -1.5f;
    case 2: return 1e-40f;
    case 3: return 3.0e38f;
    default: return static_cast<float>(rng.range(-100000, 100000)) / 64.0f;
  }
}

RandomTraffic::RandomTraffic(Tb& tb, const TrafficMix& mix, int sets, int lines_per_set, int atomic_lines)
    : tb_(tb), mix_(mix) {
  uint32_t first_set = static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1));
  for (int s = 0; s < sets; s++) {
    uint32_t set = (first_set + static_cast<uint32_t>(s) * 37) % kCfg.sets;
    for (int i = 0; i < lines_per_set; i++) lines_.push_back(tb.fresh_line(set));
  }
  for (int i = 0; i < atomic_lines; i++)
    atomic_lines_.push_back(tb.fresh_line(static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1))));
  if (mix_.active_sms <= 0 || mix_.active_sms > kCfg.num_sm) mix_.active_sms = kCfg.num_sm;
  remaining_.assign(kCfg.num_sm, 0);
  releasing_.assign(kCfg.num_sm, false);
  last_value_.assign(64, 0);
}

void RandomTraffic::start() {
  for (int sm = 0; sm < mix_.active_sms; sm++) remaining_[sm] = mix_.ops_per_sm;
  tb_.hooks.push_back([this] { tick(); });
}

void RandomTraffic::resume(int ops_per_sm) {
  stopped_ = false;
  for (int sm = 0; sm < mix_.active_sms; sm++) {
    remaining_[sm] = ops_per_sm;
    releasing_[sm] = false;
  }
}

bool RandomTraffic::done() const {
  for (int sm = 0; sm < kCfg.num_sm; sm++)
    if (remaining_[sm] > 0 && !stopped_) return false;
  return true;
}

void RandomTraffic::tick() {
  if (stopped_ || tb_.in_reset()) return;
  for (int sm = 0; sm < mix_.active_sms; sm++) {
    if (remaining_[sm] <= 0) continue;
    L1& cache = *tb_.l1[sm];
    if (releasing_[sm]) {
      if (cache.writes_pending()) continue;
      releasing_[sm] = false;
    }
    if (!cache.can_issue() || !tb_.rng.chance(mix_.issue_rate)) continue;
    issue(sm);
    remaining_[sm]--;
    issued++;
  }
}

void RandomTraffic::issue(int sm) {
  Rng& rng = tb_.rng;
  L1& cache = *tb_.l1[sm];
  double pick = static_cast<double>(rng.range(0, 9999)) / 10000.0;
  int scope = kScopeGpu;
  double scope_pick = static_cast<double>(rng.range(0, 9999)) / 10000.0;
  if (scope_pick < mix_.system)
    scope = kScopeSystem;
  else if (scope_pick < mix_.system + mix_.cta)
    scope = kScopeCta;

  uint64_t line = lines_[rng.range(0, static_cast<int64_t>(lines_.size()) - 1)];
  uint64_t addr = line * kLineBytes + static_cast<uint64_t>(rng.range(0, 3)) * kSectorBytes;

  if (pick < mix_.load) {
    // atomic words are read as well, so their results are checked by loads too
    if (!atomic_lines_.empty() && rng.chance(0.15))
      addr = atomic_lines_[rng.range(0, static_cast<int64_t>(atomic_lines_.size()) - 1)] * kLineBytes;
    cache.load(addr + static_cast<uint64_t>(rng.range(0, 31)), scope, nullptr, mix_.allowed);
    return;
  }
  pick -= mix_.load;
  if (pick < mix_.store) {
    cache.store(addr, random_mask(rng), random_sector(rng), scope, nullptr, mix_.allowed);
    return;
  }
  pick -= mix_.store;
  if (pick < mix_.atomic && !atomic_lines_.empty()) {
    // atomics use sector 0 of their own lines: four granules, the last one for fp32 adds
    int granule = static_cast<int>(rng.range(0, 3));
    uint64_t line_index = static_cast<uint64_t>(rng.range(0, static_cast<int64_t>(atomic_lines_.size()) - 1));
    uint64_t base = atomic_lines_[line_index] * kLineBytes + static_cast<uint64_t>(granule) * 8;
    int slot = static_cast<int>((line_index * 4 + static_cast<uint64_t>(granule)) % last_value_.size());
    if (scope == kScopeCta && rng.chance(0.5)) scope = kScopeGpu;
    auto remember = [this, slot](const Completion& completion) { last_value_[slot] = completion.value; };
    if (granule == 3) {
      float operand = random_float(rng);
      uint32_t bits;
      std::memcpy(&bits, &operand, 4);
      int op_scope = scope == kScopeSystem ? kScopeGpu : scope;
      cache.atomic(base + (rng.chance(0.5) ? 4 : 0), kAmoFadd, 0, bits, 0, op_scope, remember, mix_.allowed);
      return;
    }
    int op = static_cast<int>(rng.range(kAmoAdd, kAmoCas));
    int size = rng.chance(0.5) ? 1 : 0;
    uint64_t offset = size ? 0 : (rng.chance(0.5) ? 4 : 0);
    uint64_t operand = rng.next();
    if (op == kAmoAdd) operand |= 1;
    uint64_t compare = rng.chance(0.7) ? last_value_[slot] : rng.next();
    cache.atomic(base + offset, op, size, operand, compare, scope, remember, mix_.allowed);
    return;
  }
  pick -= mix_.atomic;
  if (pick < mix_.acquire) {
    cache.acquire();
    return;
  }
  releasing_[sm] = true;
}
