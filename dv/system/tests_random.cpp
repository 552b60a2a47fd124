#include <algorithm>

#include "log.h"
#include "tests.h"

void boot(SystemTb& tb) {
  tb.reset(8);
  tb.wait_ready();
}

void force_window(SystemTb& tb, int window, uint64_t base, int size_log2, bool exclusive) {
  for (int j = 0; j < kSlices; j++) {
    tb.apb_write(j, reg::forced_base_lo(window), static_cast<uint32_t>(base & 0xfffff000u));
    tb.apb_write(j, reg::forced_base_hi(window), static_cast<uint32_t>(base >> 32) & 0xffffu);
    tb.apb_write(j, reg::forced_size_log2(window), static_cast<uint32_t>(size_log2));
    tb.apb_write(j, reg::forced_ctrl(window), 1u | (exclusive ? 2u : 0u));
  }
}

std::vector<uint64_t> mixed_lines(SystemTb& tb, int count, int l1_sets) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; i++) lines.push_back(tb.fresh_line_in_set(i % kSlices, (i / kSlices) % l1_sets));
  return lines;
}

// lines that share one set of one slice, more of them than it has ways
static std::vector<uint64_t> slice_set_lines(SystemTb& tb, int slice, int count) {
  std::vector<uint64_t> lines;
  uint32_t set = ~0u;
  while (static_cast<int>(lines.size()) < count) {
    uint64_t line = tb.fresh_line(slice);
    if (set == ~0u) set = set_hash(line);
    if (set_hash(line) == set) lines.push_back(line);
  }
  return lines;
}

static double unit_roll(Rng& rng) { return static_cast<double>(rng.range(0, 999999)) / 1e6; }

static int pick_scope(Rng& rng, const MixSettings& settings) {
  double roll = unit_roll(rng);
  if (roll < settings.system_scope) return kScopeSystem;
  if (roll < settings.system_scope + settings.cta_scope) return kScopeCta;
  return kScopeGpu;
}

void push_random_mix(SystemTb& tb, int l1, const MixSettings& settings) {
  Rng& rng = tb.rng;
  Sm& unit = *tb.sm[l1];
  for (int i = 0; i < settings.ops; i++) {
    SmOp op;
    double roll = unit_roll(rng);
    uint64_t line = settings.lines[rng.range(0, static_cast<int64_t>(settings.lines.size()) - 1)];
    uint64_t addr = line * kLineBytes + static_cast<uint64_t>(rng.range(0, 31)) * 4;
    bool atomics = !settings.atomic_granules.empty();
    if (roll < settings.load) {
      if (atomics && rng.chance(0.1))
        addr = settings.atomic_granules[rng.range(0, static_cast<int64_t>(settings.atomic_granules.size()) - 1)];
      op = load_op(addr, pick_scope(rng, settings));
    } else if (roll < settings.load + settings.store) {
      Sector data{};
      for (auto& byte : data.b) byte = static_cast<uint8_t>(rng.next());
      uint32_t mask;
      int shape = static_cast<int>(rng.range(0, 3));
      if (shape == 0)
        mask = 0xffffffffu;
      else if (shape == 1)
        mask = 0xfu << (addr & 28);
      else
        mask = static_cast<uint32_t>(rng.next());
      op = store_op(addr & ~uint64_t{31}, mask, data, pick_scope(rng, settings));
    } else if (atomics && roll < settings.load + settings.store + settings.atomic) {
      size_t index = static_cast<size_t>(rng.range(0, static_cast<int64_t>(settings.atomic_granules.size()) - 1));
      uint64_t granule = settings.atomic_granules[index];
      // the granule's index fixes its width and offset, so atomics of one granule always overlap fully
      int size = index % 2 == 0 ? 1 : 0;
      uint64_t target = granule + (size == 0 && index % 4 == 3 ? 4 : 0);
      int scope = rng.chance(0.1) ? kScopeSystem : rng.chance(0.1) ? kScopeCta : kScopeGpu;
      int amo = rng.chance(0.5) ? kAmoAdd : static_cast<int>(rng.range(0, 9));
      if (size == 0 && scope != kScopeSystem && rng.chance(0.05)) amo = kAmoFadd;
      uint64_t operand = amo == kAmoAdd ? static_cast<uint64_t>(rng.range(1, 1000)) : rng.next();
      if (amo == kAmoFadd) operand = 0x3f800000u + static_cast<uint64_t>(rng.range(0, 0x7fffff));
      uint64_t compare = rng.chance(0.5) ? static_cast<uint64_t>(rng.range(0, 3)) : rng.next();
      op = atomic_op(target, amo, size, operand, compare, scope);
    } else {
      int kinds[] = {kL1Acquire, kL1Release, kL1AcqRel};
      int scope = rng.chance(0.15) ? kScopeCta : rng.chance(0.15) ? kScopeSystem : kScopeGpu;
      op = fence_op(kinds[rng.range(0, 2)], scope);
    }
    op.gap = rng.chance(0.5) ? 0 : static_cast<int>(rng.range(0, settings.max_gap));
    if (op.kind <= kL1Atomic) op.allowed = settings.allowed;
    unit.push(op);
  }
}

static MixSettings default_mix(SystemTb& tb) {
  MixSettings settings;
  settings.lines = mixed_lines(tb, 24, 6);
  for (int j = 0; j < kSlices; j++)
    for (uint64_t line : slice_set_lines(tb, j, 12)) settings.lines.push_back(line);
  for (int j = 0; j < kSlices; j++) {
    uint64_t line = tb.fresh_line(j);
    settings.atomic_granules.push_back(line * kLineBytes);
    settings.atomic_granules.push_back(line * kLineBytes + 40);
  }
  return settings;
}

static bool run_programs(SystemTb& tb, uint64_t timeout) {
  return tb.run_until(
      [&tb] {
        for (auto& unit : tb.sm)
          if (!unit->idle()) return false;
        return true;
      },
      timeout, "the programs to finish");
}

SYSTEM_TEST(sys_random_mix) {
  boot(tb);
  MixSettings settings = default_mix(tb);
  settings.ops = 220;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  run_programs(tb, 400000);
}

// few lines in two l1 sets, more of them than the ways, at full rate: evictions, invalidations and
// own stores keep meeting outstanding reads
SYSTEM_TEST(sys_random_mix_hot) {
  boot(tb);
  for (int j = 0; j < kSlices; j++) tb.xbar.delay[j] = {1, 2};
  for (auto& unit : tb.sm) unit->rsp_ready = 1.0;
  MixSettings settings = default_mix(tb);
  settings.lines = mixed_lines(tb, 12, 2);
  settings.ops = 300;
  settings.max_gap = 2;
  settings.store = 0.3;
  settings.load = 0.5;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  run_programs(tb, 400000);
}

SYSTEM_TEST(sys_random_mix_slow_slice) {
  boot(tb);
  int slow = static_cast<int>(tb.rng.range(0, kSlices - 1));
  tb.xbar.delay[slow] = {20, 80};
  // some sms also take their responses slowly
  for (int k = 0; k < kNumL1; k += 3) tb.sm[k]->rsp_ready = 0.3;
  MixSettings settings = default_mix(tb);
  settings.ops = 200;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  run_programs(tb, 400000);
}

SYSTEM_TEST(sys_random_mix_throttled) {
  boot(tb);
  int slow = static_cast<int>(tb.rng.range(0, kSlices - 1));
  tb.apb_write(slow, reg::kBudget, 1);
  tb.apb_write(slow, reg::kWindow, 1024);
  MixSettings settings = default_mix(tb);
  settings.ops = 60;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  run_programs(tb, 600000);
}

// every sm adds to the same words; beside the serial order of the reference model, the final sums
// are computed here from the operands alone
SYSTEM_TEST(sys_same_address_atomics) {
  boot(tb);
  uint64_t words[kSlices];
  uint64_t expected[kSlices] = {};
  int completed[kSlices] = {};
  for (int j = 0; j < kSlices; j++) words[j] = tb.fresh_line(j) * kLineBytes + 8;
  for (int k = 0; k < kNumL1; k++) {
    for (int i = 0; i < 60; i++) {
      int j = static_cast<int>(tb.rng.range(0, kSlices - 1));
      uint64_t operand = static_cast<uint64_t>(tb.rng.range(1, 1 << 20));
      expected[j] += operand;
      SmOp op = atomic_op(words[j], kAmoAdd, 1, operand, 0, tb.rng.chance(0.1) ? kScopeSystem : kScopeGpu);
      op.gap = tb.rng.chance(0.7) ? 0 : static_cast<int>(tb.rng.range(0, 20));
      op.done = [&completed, j](const SmResult& result) {
        if (result.status == kStatusOk) completed[j]++;
      };
      tb.sm[k]->push(op);
    }
  }
  run_programs(tb, 200000);
  for (int j = 0; j < kSlices; j++) {
    uint64_t start = 0;
    for (int b = 0; b < 8; b++) start |= uint64_t{tb.base_byte(words[j] + b)} << (8 * b);
    uint64_t final_value = 0;
    bool read = false;
    SmOp op = load_op(words[j], kScopeSystem);
    op.done = [&final_value, &read, &words, j](const SmResult& result) {
      for (int b = 0; b < 8; b++) final_value |= uint64_t{result.data.b[(words[j] & 31) + b]} << (8 * b);
      read = true;
    };
    tb.sm[0]->push(op);
    run_programs(tb, 20000);
    if (!read || final_value != start + expected[j])
      ERROR("same-address adds on slice %d: final %llx, expected %llx + %llx after %d adds", j,
            (unsigned long long)final_value, (unsigned long long)start, (unsigned long long)expected[j],
            completed[j]);
  }
}

constexpr uint32_t kFlagMark = 0xf1a90000u;

// one producer rewrites a buffer and then a flag with the round number; every consumer that reads
// round r from the flag after its acquire must read round r or later from each buffer word
SYSTEM_TEST(sys_producer_consumer) {
  boot(tb);
  std::vector<uint64_t> buffer;
  for (int i = 0; i < 8; i++) buffer.push_back(tb.fresh_line(i % kSlices) * kLineBytes + 4 * (i % 8));
  uint64_t flag = tb.fresh_line(static_cast<int>(tb.rng.range(0, kSlices - 1))) * kLineBytes + 16;
  const int rounds = 40;
  for (int round = 1; round <= rounds; round++) {
    for (size_t i = 0; i < buffer.size(); i++) {
      SmOp op = store_word(buffer[i], static_cast<uint32_t>(round << 8 | static_cast<int>(i)),
                           tb.rng.chance(0.2) ? kScopeSystem : kScopeGpu);
      op.gap = static_cast<int>(tb.rng.range(0, 30));
      tb.sm[0]->push(op);
    }
    tb.sm[0]->push(fence_op(tb.rng.chance(0.5) ? kL1Release : kL1AcqRel, kScopeGpu));
    tb.sm[0]->push(store_word(flag, kFlagMark | static_cast<uint32_t>(round)));
  }
  int synchronized = 0;
  auto consumer = std::make_shared<std::function<void(int, int)>>();
  *consumer = [&tb, &buffer, flag, &synchronized, consumer](int k, int left) {
    if (left == 0) return;
    auto seen = std::make_shared<uint32_t>(0);
    SmOp read_flag = load_op(flag, tb.rng.chance(0.5) ? kScopeGpu : kScopeCta);
    read_flag.gap = static_cast<int>(tb.rng.range(0, 60));
    read_flag.done = [seen](const SmResult& result) {
      if ((result.value & 0xffff0000u) == kFlagMark) *seen = static_cast<uint32_t>(result.value & 0xffff);
    };
    tb.sm[k]->push(read_flag);
    tb.sm[k]->push(fence_op(kL1Acquire, tb.rng.chance(0.8) ? kScopeGpu : kScopeSystem));
    for (size_t i = 0; i < buffer.size(); i++) {
      SmOp read = load_op(buffer[i], tb.rng.chance(0.5) ? kScopeGpu : kScopeCta);
      bool last = i + 1 == buffer.size();
      read.done = [&tb, &synchronized, seen, i, k, left, last, consumer](const SmResult& result) {
        uint32_t round = result.value >> 8;
        if (*seen && (round < *seen || (result.value & 0xff) != i))
          ERROR("sm%d: read flag round %u, then buffer word %zu = %08x after its acquire", k, *seen, i,
                static_cast<unsigned>(result.value));
        if (last) {
          if (*seen) synchronized++;
          (*consumer)(k, left - 1);
        }
      };
      tb.sm[k]->push(read);
    }
  };
  for (int k = 1; k < kNumL1; k++) (*consumer)(k, 30);
  run_programs(tb, 600000);
  tb.final_check();
  *consumer = nullptr;
  INFO("producer_consumer: %d consumer rounds saw a written flag", synchronized);
  if (synchronized < 20) ERROR("only %d consumer rounds saw a written flag, too few to test the order", synchronized);
}

// the policy flips between forced inclusive and forced exclusive under traffic, so lines with sharers
// and hinted copies of one region meet, and lines change mode with invalidations in flight
SYSTEM_TEST(sys_random_mix_mode_switch) {
  boot(tb);
  MixSettings settings = default_mix(tb);
  settings.ops = 250;
  settings.max_gap = 8;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  bool exclusive = false;
  for (int round = 0; round < 200; round++) {
    bool done = true;
    for (auto& unit : tb.sm) done = done && unit->idle();
    if (done) break;
    tb.run(static_cast<uint64_t>(tb.rng.range(200, 900)));
    exclusive = !exclusive;
    for (int j = 0; j < kSlices; j++)
      tb.apb_write(j, reg::kPolicy, exclusive ? reg::kPolicyExclusive : reg::kPolicyInclusive);
  }
  run_programs(tb, 400000);
  uint64_t tracked = tb.xbar.tracked_reads[0] + tb.xbar.tracked_reads[1];
  uint64_t hinted = tb.xbar.hinted_reads[0] + tb.xbar.hinted_reads[1];
  INFO("random_mix_mode_switch: %llu tracked and %llu hinted reads", (unsigned long long)tracked,
       (unsigned long long)hinted);
  if (!tracked || !hinted) ERROR("the lines did not take both modes");
}

// reads of an exclusive region come back hinted; a pool larger than the l1's ways in a few sets
// makes the l1s evict hinted sectors and hand them back, while other sms store to the same lines
SYSTEM_TEST(sys_exclusive_victims) {
  boot(tb);
  uint64_t base = uint64_t{0x40} << 24;
  force_window(tb, 0, base, 20, true);
  MixSettings settings;
  uint64_t first = base / kLineBytes;
  for (uint64_t line = first; settings.lines.size() < 40; line++)
    if (l1_set_of(line) < 3) settings.lines.push_back(line);
  settings.ops = 200;
  settings.max_gap = 30;
  settings.load = 0.7;
  settings.store = 0.15;
  settings.atomic = 0.0;
  settings.cta_scope = 0.6;
  settings.system_scope = 0.05;
  // traffic goes on across three epoch advances, so that hints expire and fills wait across advances
  while (!Log::get().errors) {
    for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
    run_programs(tb, 400000);
    if (tb.epoch(0) >= 3) break;
    settings.ops = 60;
  }
  uint64_t hinted = tb.xbar.hinted_reads[0] + tb.xbar.hinted_reads[1];
  INFO("exclusive_victims: %llu hinted reads, %llu victim fills", (unsigned long long)hinted,
       (unsigned long long)tb.xbar.victim_fills);
  if (!hinted) ERROR("no read of the exclusive region was delivered hinted");
  if (!tb.xbar.victim_fills) ERROR("no l1 sent a victim fill");

}

// everything is reset together in mid-traffic, twice; the request presented when each l1 first
// accepts after the reset is taken in that cycle and answered correctly
SYSTEM_TEST(sys_reset_traffic) {
  boot(tb);
  MixSettings settings = default_mix(tb);
  settings.ops = 1000;
  for (int round = 0; round < 2; round++) {
    for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
    tb.run(static_cast<uint64_t>(tb.rng.range(1000, 3000)));
    uint64_t invalidations = tb.xbar.invalidations;
    tb.assert_reset();
    INFO("reset in mid-traffic, %llu invalidations so far", (unsigned long long)invalidations);
    tb.run(static_cast<uint64_t>(tb.rng.range(2, 12)));
    for (int k = 0; k < kNumL1; k++) {
      uint64_t line = settings.lines[tb.rng.range(0, static_cast<int64_t>(settings.lines.size()) - 1)];
      if (k % 2)
        tb.sm[k]->push(load_op(line * kLineBytes + 4 * (k % 8), kScopeGpu));
      else
        tb.sm[k]->push(store_word(line * kLineBytes + 4 * (k % 8), 0xc0de0000u + static_cast<uint32_t>(k)));
    }
    tb.release_reset();
    run_programs(tb, 20000);
    tb.check_first_access();
  }
  settings.ops = 150;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  run_programs(tb, 400000);
}

// every kind of request presented from the first cycle after each reset
SYSTEM_TEST(sys_reset_first_access) {
  for (int round = 0; round < 3; round++) {
    tb.assert_reset();
    tb.run(static_cast<uint64_t>(tb.rng.range(2, 10)));
    for (int k = 0; k < kNumL1; k++) {
      uint64_t line = tb.fresh_line(k % kSlices);
      uint64_t addr = line * kLineBytes + 8;
      switch ((k + round) % 4) {
        case 0: tb.sm[k]->push(load_op(addr, kScopeGpu)); break;
        case 1: tb.sm[k]->push(store_word(addr, 0x5a000000u + static_cast<uint32_t>(k))); break;
        case 2: tb.sm[k]->push(atomic_op(addr, kAmoAdd, 0, 3)); break;
        default: tb.sm[k]->push(fence_op(kL1AcqRel, kScopeGpu)); break;
      }
      tb.sm[k]->push(load_op(addr, kScopeCta));
    }
    tb.release_reset();
    run_programs(tb, 20000);
    tb.check_first_access();
    if (round < 2) {
      tb.final_check();
      tb.checked = false;
    }
  }
}

// an sm response port held not ready, then one slice response port held by the crossbar, each for a
// long stretch under traffic; invalidations must keep being acknowledged meanwhile
SYSTEM_TEST(sys_rsp_hold) {
  boot(tb);
  MixSettings settings = default_mix(tb);
  std::vector<uint64_t> held(settings.lines.begin(), settings.lines.begin() + 16);
  for (uint64_t line : held) tb.sm[2]->push(load_op(line * kLineBytes, kScopeGpu));
  run_programs(tb, 20000);

  tb.sm[2]->hold_rsp = true;
  for (int i = 0; i < 40; i++) tb.sm[2]->push(load_op(held[i % held.size()] * kLineBytes + 32 * (i % 4)));
  settings.ops = 80;
  for (int k = 0; k < kNumL1; k++) {
    if (k == 2) continue;
    for (uint64_t line : held) tb.sm[k]->push(store_word(line * kLineBytes + 4 * k, 0xab000000u + static_cast<uint32_t>(k)));
    push_random_mix(tb, k, settings);
  }
  tb.run(2500);
  tb.sm[2]->hold_rsp = false;
  run_programs(tb, 200000);

  tb.xbar.hold_slice_rsp[link_of(5, 0)] = true;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  tb.run(2000);
  tb.xbar.hold_slice_rsp[link_of(5, 0)] = false;
  run_programs(tb, 200000);

  // and the responses of one slice port held back from its l1
  tb.xbar.hold_l1_rsp[link_of(3, 1)] = true;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  tb.run(1500);
  tb.xbar.hold_l1_rsp[link_of(3, 1)] = false;
  run_programs(tb, 200000);
}

// requests that the l1 or the slice answer with a bad-request status, among ordinary traffic
SYSTEM_TEST(sys_bad_requests) {
  boot(tb);
  MixSettings settings = default_mix(tb);
  settings.ops = 40;
  for (int round = 0; round < 4; round++) {
    for (int k = 0; k < kNumL1; k++) {
      push_random_mix(tb, k, settings);
      uint64_t line = settings.lines[tb.rng.range(0, static_cast<int64_t>(settings.lines.size()) - 1)];
      uint64_t addr = line * kLineBytes + 8;
      SmOp op;
      switch (tb.rng.range(0, 8)) {
        case 0: op = load_op(addr, kScopeRsvd); break;
        case 1: op = store_word(addr, 0xbad0bad0u, kScopeRsvd); break;
        case 2: op = fence_op(kL1Acquire, kScopeRsvd); break;
        case 3: op = fence_op(static_cast<int>(tb.rng.range(6, 7)), kScopeGpu); break;
        case 4: op = atomic_op(addr + 2, kAmoAdd, 0, 1); break;
        case 5: op = atomic_op(addr + 4, kAmoAdd, 1, 1); break;
        case 6: op = atomic_op(addr, kAmoFadd, 1, 1); break;
        case 7: op = atomic_op(addr, static_cast<int>(tb.rng.range(11, 15)), 1, 1); break;
        default: op = atomic_op(addr, kAmoFadd, 0, 0x3f800000u, 0, kScopeSystem); break;
      }
      tb.sm[k]->push(op);
    }
  }
  run_programs(tb, 400000);
}

// the checks themselves: an altered load value, atomic result and final image must each be reported
SYSTEM_TEST(sys_checker_selftest) {
  const char* names[] = {"load value", "atomic result", "final image"};
  for (int fault = 0; fault < 3; fault++) {
    boot(tb);
    MixSettings settings = default_mix(tb);
    settings.ops = 40;
    for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
    tb.run(300);
    if (fault == 0) tb.sm[1]->corrupt_load = true;
    if (fault == 1) tb.sm[2]->corrupt_atomic = true;
    tb.corrupt_image = fault == 2;
    run_programs(tb, 100000);
    Log::get().muted = true;
    Log::get().captured = 0;
    tb.final_check();
    tb.checked = false;
    tb.corrupt_image = false;
    int captured = Log::get().captured;
    Log::get().muted = false;
    if (!captured) ERROR("checker self-test: an altered %s was not reported", names[fault]);
    INFO("checker self-test: altered %s reported %d times", names[fault], captured);
    Log::get().muted = true;
    tb.assert_reset();
    Log::get().muted = false;
  }
  boot(tb);
}

// hinted sectors evicted into the victim-fill buffer wait there across four epoch advances, while
// another sm rewrites their lines and the slice evicts them; the fills must leave with their old
// epoch, so that the slice drops them and the rewritten data stays
SYSTEM_TEST(sys_victim_fill_held_epochs) {
  boot(tb);
  int slice = static_cast<int>(tb.rng.range(0, kSlices - 1));
  uint64_t base = uint64_t{0x50} << 24;
  force_window(tb, 0, base, 30, true);

  // lines of one l1 set, one slice and one slice set, in the exclusive window
  std::vector<uint64_t> lines;
  int l1_set = static_cast<int>(tb.rng.range(0, kL1Sets - 1));
  uint32_t slice_set = ~0u;
  for (uint64_t line = base / kLineBytes + static_cast<uint64_t>(l1_set); lines.size() < 17; line += kL1Sets) {
    if (slice_of(line) != slice) continue;
    if (slice_set == ~0u) slice_set = set_hash(line);
    if (set_hash(line) == slice_set) lines.push_back(line);
  }
  std::vector<uint64_t> held(lines.begin(), lines.begin() + 4);
  uint64_t evicting = lines[4];
  std::vector<uint64_t> others(lines.begin() + 5, lines.end());

  for (uint64_t line : held)
    for (int s = 0; s < kSectors; s++) tb.sm[0]->push(load_op(line * kLineBytes + 32 * s, kScopeCta));
  run_programs(tb, 20000);
  uint64_t start = tb.epoch(slice);

  // the miss that evicts one of them, with the port to the slice held
  tb.xbar.hold_l1_req[link_of(0, slice)] = true;
  tb.sm[0]->push(load_op(evicting * kLineBytes, kScopeCta));
  tb.run(50);

  // rewrites in the next three epochs, then the slice evicts the lines
  for (uint64_t round = 1; round <= 3; round++) {
    tb.run_until([&] { return tb.epoch(slice) >= start + round; }, 3 * kCfg.epoch_cycles, "an epoch advance");
    for (uint64_t line : held)
      for (int s = 0; s < kSectors; s++)
        tb.sm[1]->push(store_word(line * kLineBytes + 32 * s + 4 * round, 0x7e000000u + static_cast<uint32_t>(round)));
    tb.run_until([&] { return tb.sm[1]->idle(); }, 20000, "the rewrites");
  }
  for (uint64_t line : others) tb.sm[3]->push(load_op(line * kLineBytes, kScopeGpu));
  tb.run_until([&] { return tb.sm[3]->idle(); }, 20000, "the slice evictions");
  tb.run_until([&] { return tb.epoch(slice) >= start + 4; }, 3 * kCfg.epoch_cycles, "the fourth epoch advance");
  tb.run(20);
  tb.xbar.hold_l1_req[link_of(0, slice)] = false;
  run_programs(tb, 20000);
  tb.run(200);

  // an acquire, then every sector of the lines
  tb.sm[2]->push(fence_op(kL1Acquire, kScopeGpu));
  for (uint64_t line : held)
    for (int s = 0; s < kSectors; s++) tb.sm[2]->push(load_op(line * kLineBytes + 32 * s, kScopeGpu));
  run_programs(tb, 20000);
  INFO("victim_fill_held_epochs: %llu victim fills, %llu of them two or more epochs old",
       (unsigned long long)tb.xbar.victim_fills, (unsigned long long)tb.xbar.old_victim_fills);
  if (!tb.xbar.old_victim_fills) ERROR("no victim fill waited across the epoch advances");
}

// memory fails some fills under traffic, so loads, stores and atomics waiting for them get a bus
// error and are not performed. Write errors are not injected, because a failed write-back or
// write-through may lose acknowledged data, as the slice's specification allows.
SYSTEM_TEST(sys_bus_errors) {
  boot(tb);
  MixSettings settings = default_mix(tb);
  settings.ops = 250;
  settings.system_scope = 0.2;
  settings.allowed = kAllowOk | kAllowBusError;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  uint64_t injected = 0;
  tb.hooks.push_back([&tb, &settings, &injected] {
    if (tb.cycle % 150) return;
    uint64_t line = settings.lines[tb.rng.range(0, static_cast<int64_t>(settings.lines.size()) - 1)];
    tb.mem[slice_of(line)]->fail_read(line);
    injected++;
  });
  run_programs(tb, 400000);
  tb.hooks.clear();

  uint64_t failed = 0;
  uint64_t answered = 0;
  for (auto& memory : tb.mem) failed += memory->read_error_count;
  for (auto& unit : tb.sm) answered += unit->bus_errors;
  INFO("sys_bus_errors: %llu errors injected, %llu taken by fills, %llu sm responses with a bus error",
       (unsigned long long)injected, (unsigned long long)failed, (unsigned long long)answered);
  if (!answered) ERROR("no sm request was answered with a bus error");
  tb.final_check();
}

// seven sms hold tracked copies of 16 lines, and one sm rewrites them all at once, so every l1 gets
// bursts of invalidations on both ports while it streams hits of lines of its own
SYSTEM_TEST(sys_invalidation_storm) {
  boot(tb);
  std::vector<uint64_t> shared = mixed_lines(tb, 16, 8);
  std::vector<std::vector<uint64_t>> own(kNumL1);
  for (int k = 1; k < kNumL1; k++) {
    for (int i = 0; i < 4; i++) own[k].push_back(tb.fresh_line_in_set(i % kSlices, 16 + i));
    for (uint64_t line : shared)
      for (int s = 0; s < kSectors; s++) tb.sm[k]->push(load_op(line * kLineBytes + 32 * s, kScopeGpu));
    for (uint64_t line : own[k]) tb.sm[k]->push(load_op(line * kLineBytes, kScopeCta));
  }
  run_programs(tb, 50000);

  for (int round = 0; round < 3; round++) {
    uint64_t before = 0;
    for (int k = 1; k < kNumL1; k++) {
      before += tb.sm[k]->responses;
      for (int i = 0; i < 60; i++) tb.sm[k]->push(load_op(own[k][i % 4] * kLineBytes, kScopeCta));
    }
    for (uint64_t line : shared)
      tb.sm[0]->push(store_word(line * kLineBytes + 4 * round, 0x57000000u + static_cast<uint32_t>(round)));
    uint64_t invalidations = tb.xbar.invalidations;
    run_programs(tb, 50000);
    uint64_t served = 0;
    for (int k = 1; k < kNumL1; k++) served += tb.sm[k]->responses;
    INFO("sys_invalidation_storm: round %d, %llu invalidations, %llu sm responses", round,
         (unsigned long long)(tb.xbar.invalidations - invalidations), (unsigned long long)(served - before));
    if (tb.xbar.invalidations - invalidations < 16 * (kNumL1 - 1))
      ERROR("round %d sent only %llu invalidations", round, (unsigned long long)(tb.xbar.invalidations - invalidations));
    // and the copies again for the next round
    for (int k = 1; k < kNumL1; k++)
      for (uint64_t line : shared) tb.sm[k]->push(load_op(line * kLineBytes, kScopeGpu));
    run_programs(tb, 50000);
  }
}

// hinted reads whose responses the crossbar holds back across two epoch advances arrive too old to
// keep their hint, so the l1 installs them untracked and must never hand them back when it evicts them
SYSTEM_TEST(sys_late_hinted_reads) {
  boot(tb);
  int slice = static_cast<int>(tb.rng.range(0, kSlices - 1));
  uint64_t base = uint64_t{0x60} << 24;
  force_window(tb, 0, base, 30, true);
  int l1_set = static_cast<int>(tb.rng.range(0, kL1Sets - 1));
  std::vector<uint64_t> lines;
  for (uint64_t line = base / kLineBytes + static_cast<uint64_t>(l1_set); lines.size() < 8; line += kL1Sets)
    if (slice_of(line) == slice) lines.push_back(line);

  tb.xbar.hold_l1_rsp[link_of(0, slice)] = true;
  for (int i = 0; i < 4; i++)
    for (int s = 0; s < kSectors; s++) tb.sm[0]->push(load_op(lines[i] * kLineBytes + 32 * s, kScopeCta));
  uint64_t start = tb.epoch(slice);
  tb.run_until([&] { return tb.epoch(slice) >= start + 2; }, 3 * kCfg.epoch_cycles, "two epoch advances");
  tb.run(50);
  tb.xbar.hold_l1_rsp[link_of(0, slice)] = false;
  run_programs(tb, 20000);

  // evictions of those frames by the other four lines, then hits on what is left
  for (int i = 4; i < 8; i++)
    for (int s = 0; s < kSectors; s++) tb.sm[0]->push(load_op(lines[i] * kLineBytes + 32 * s, kScopeCta));
  for (int i = 0; i < 8; i++) tb.sm[0]->push(load_op(lines[i] * kLineBytes, kScopeCta));
  run_programs(tb, 20000);
  INFO("sys_late_hinted_reads: %llu late hinted responses, %llu victim fills", (unsigned long long)tb.xbar.late_hinted,
       (unsigned long long)tb.xbar.victim_fills);
  if (tb.xbar.late_hinted < 8) ERROR("only %llu hinted responses arrived late", (unsigned long long)tb.xbar.late_hinted);
}

// everything at once: few lines in few l1 sets, one slice slowed and the other throttled, the policy
// flipping, fills failing and sm response ports held now and then
SYSTEM_TEST(sys_random_mix_combined) {
  boot(tb);
  int slow = static_cast<int>(tb.rng.range(0, kSlices - 1));
  tb.xbar.delay[slow] = {10, 40};
  tb.apb_write(1 - slow, reg::kBudget, 2);
  tb.apb_write(1 - slow, reg::kWindow, 512);
  MixSettings settings = default_mix(tb);
  settings.lines = mixed_lines(tb, 16, 3);
  settings.ops = 180;
  settings.max_gap = 6;
  settings.system_scope = 0.15;
  settings.allowed = kAllowOk | kAllowBusError;
  for (int k = 0; k < kNumL1; k++) push_random_mix(tb, k, settings);
  tb.hooks.push_back([&tb, &settings] {
    if (tb.cycle % 211 == 0) {
      uint64_t line = settings.lines[tb.rng.range(0, static_cast<int64_t>(settings.lines.size()) - 1)];
      tb.mem[slice_of(line)]->fail_read(line);
    }
    if (tb.cycle % 97 == 0) {
      int k = static_cast<int>(tb.rng.range(0, kNumL1 - 1));
      tb.sm[k]->hold_rsp = !tb.sm[k]->hold_rsp && tb.rng.chance(0.5);
    }
  });
  bool exclusive = false;
  for (int round = 0; round < 400; round++) {
    bool done = true;
    for (auto& unit : tb.sm) done = done && unit->program_empty();
    if (done) break;
    tb.run(static_cast<uint64_t>(tb.rng.range(150, 600)));
    exclusive = !exclusive;
    for (int j = 0; j < kSlices; j++)
      tb.apb_write(j, reg::kPolicy, exclusive ? reg::kPolicyExclusive : reg::kPolicyInclusive);
  }
  tb.hooks.clear();
  for (auto& unit : tb.sm) unit->hold_rsp = false;
  run_programs(tb, 400000);

  tb.final_check();
}
