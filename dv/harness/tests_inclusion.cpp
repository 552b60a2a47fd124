#include <algorithm>
#include <cstring>
#include <memory>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

// the invalidations of one line that sm received at or after a cycle
std::vector<L1::Event> invalidations_of(Tb& tb, int sm, uint64_t line, uint64_t after) {
  std::vector<L1::Event> found;
  for (const L1::Event& event : tb.l1[sm]->received)
    if (event.line == line && event.cycle >= after) found.push_back(event);
  return found;
}

}  // namespace

BXW_TEST(tracking_invalidation) {
  boot(tb);
  uint64_t addr = tb.fresh_line(60) * kLineBytes;
  uint64_t line = line_of(addr);

  // every reader gets a tracked copy
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    Completion read = do_load(tb, sm, addr + 32);
    if (read.status == kStatusOk && !read.tracked) ERROR("sm%d: read of an inclusive line not tracked", sm);
  }

  // a store invalidates every sharer but the writer, under one job, before it is acknowledged
  uint64_t start = tb.cycle;
  Completion store = do_store(tb, 0, addr + 32, 0x1u, random_sector(tb.rng));
  std::set<int> jobs;
  for (int sm = 1; sm < kCfg.num_sm; sm++) {
    auto seen = invalidations_of(tb, sm, line, start);
    if (seen.size() != 1) {
      ERROR("sm%d got %zu invalidations of the line before the store to its tracked copy was acknowledged", sm,
            seen.size());
      continue;
    }
    jobs.insert(seen.front().job);
    if (seen.front().job >= kCfg.jobs) ERROR("sm%d's invalidation carries job %d", sm, seen.front().job);
    uint64_t ack = tb.l1[sm]->ack_cycle(line, start);
    if (!ack || ack >= store.first_valid)
      ERROR("the store was acknowledged @%llu, sm%d acknowledged its invalidation @%llu",
            (unsigned long long)store.first_valid, sm, (unsigned long long)ack);
  }
  if (jobs.size() > 1) ERROR("one store sent its invalidations under %zu job indices", jobs.size());
  if (!invalidations_of(tb, 0, line, start).empty()) ERROR("the writer invalidated itself");

  // a writer that was not a sharer does not become one
  uint64_t other = tb.fresh_line(61);
  expect_tracked(do_load(tb, 1, other * kLineBytes), "tracking");
  start = tb.cycle;
  do_store(tb, 2, other * kLineBytes, 0xffu, random_sector(tb.rng));
  if (invalidations_of(tb, 1, other, start).size() != 1) ERROR("the tracked reader was not invalidated once");
  start = tb.cycle;
  do_store(tb, 3, other * kLineBytes, 0xff00u, random_sector(tb.rng));
  for (int sm : {1, 2})
    if (!invalidations_of(tb, sm, other, start).empty())
      ERROR("sm%d, which is no longer a sharer, was invalidated by a later store", sm);

  // two sms storing in turn to a flag line that both read
  uint64_t flag = tb.fresh_line(62) * kLineBytes;
  for (int round = 0; round < 12; round++) {
    int sm = round % 2;
    tb.l1[sm]->load(flag);
    tb.l1[sm]->store(flag, 0xfu, random_sector(tb.rng));
    tb.l1[1 - sm]->load(flag);
  }
  tb.drain();

  // eviction of a tracked line invalidates its sharers; sm0 wrote it as a sharer, so it is the one left
  uint32_t set = set_hash(line);
  start = tb.cycle;
  for (int i = 0; i < 4 * kCfg.ways; i++)
    tb.l1[1 + i % (kCfg.num_sm - 1)]->load(tb.fresh_line(set) * kLineBytes);
  tb.drain();
  if (invalidations_of(tb, 0, line, start).size() != 1)
    ERROR("%d misses into the set of a line that sm0 shares sent sm0 %zu invalidations of it", 4 * kCfg.ways,
          invalidations_of(tb, 0, line, start).size());
  for (int sm = 1; sm < kCfg.num_sm; sm++)
    if (!invalidations_of(tb, sm, line, start).empty())
      ERROR("the eviction invalidated sm%d, which was no longer a sharer", sm);
  if (tb.monitor.counts.store_waits == 0) ERROR("no store had to wait for an invalidation");
  finish(tb);
}

BXW_TEST(budget_throttle) {
  boot(tb);
  const uint32_t budget = 1;
  const uint32_t window = 64;
  uint64_t first = throttle(tb, budget, window);
  int slow = kCfg.num_sm - 1;
  tb.l1[slow]->settings.credit_min_delay = 100;
  tb.l1[slow]->settings.credit_max_delay = 300;

  std::vector<uint64_t> lines;
  for (int i = 0; i < 4; i++) lines.push_back(tb.fresh_line(static_cast<uint32_t>(70 + (i % 2))));
  int writer = 0;
  tb.hooks.push_back([&] {
    for (int sm = 1; sm < kCfg.num_sm; sm++)
      if (tb.l1[sm]->outstanding() < 2 && tb.rng.chance(0.1))
        tb.l1[sm]->load(lines[tb.rng.range(0, 3)] * kLineBytes + 32 * static_cast<uint64_t>(tb.rng.range(0, 3)));
    if (tb.l1[writer]->outstanding() < 4 && tb.rng.chance(0.2))
      tb.l1[writer]->store(lines[tb.rng.range(0, 3)] * kLineBytes, 0xffu, random_sector(tb.rng));
  });

  // misses into the same sets need frames whose lines have sharers
  for (int burst = 0; burst < 6; burst++) {
    tb.run(900);
    for (int i = 0; i < kCfg.ways; i++)
      tb.l1[1 + i % (kCfg.num_sm - 1)]->load(tb.fresh_line(static_cast<uint32_t>(70 + burst % 2)) * kLineBytes);
  }
  tb.hooks.pop_back();
  tb.drain(100000);

  // 64-cycle windows from the first boundary with the new values, each invalidation at its cycle at the port
  uint64_t total = 0;
  uint64_t busiest = 0;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    L1& cache = *tb.l1[sm];
    total += cache.invalidations;
    uint64_t after = 0;
    std::map<uint64_t, uint32_t> per_window;
    for (uint64_t when : cache.invalidation_cycles) {
      if (when < first) continue;
      after++;
      uint64_t index = (when - first) / window;
      if (++per_window[index] == budget + 1)
        ERROR("budget: sm%d received %u invalidations in the window from @%llu", sm, budget + 1,
              (unsigned long long)(first + index * window));
    }
    busiest = std::max(busiest, after);
  }
  if (total == 0) ERROR("budget test sent no invalidation");
  if (tb.l1[slow]->invalidations == 0) ERROR("the SM with slow credits received no invalidation");
  uint64_t windows = (tb.cycle - first) / window;
  INFO("budget: the busiest SM received %llu invalidations in %llu windows of BUDGET %u", (unsigned long long)busiest,
       (unsigned long long)windows, budget);
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  finish(tb);
}

BXW_TEST(rsp_backpressure) {
  boot(tb);
  int blocked = 1;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 6; i++) lines.push_back(tb.fresh_line(static_cast<uint32_t>(140 + i)));
  for (uint64_t line : lines) do_load(tb, blocked, line * kLineBytes);
  tb.l1[blocked]->settings.rsp_ready = 0.0;
  for (int i = 0; i < 16; i++) tb.l1[blocked]->load(lines[i % 6] * kLineBytes + 32);
  TrafficMix mix;
  mix.ops_per_sm = 80;
  mix.atomic = 0;
  mix.system = 0;
  RandomTraffic traffic(tb, mix, 3, kCfg.ways, 0);
  traffic.start();
  uint64_t inv_before = tb.l1[blocked]->invalidations;
  for (int round = 0; round < 40; round++) {
    tb.run(40);
    int sm = 2 + round % (kCfg.num_sm - 2);
    tb.l1[sm]->store(lines[round % 6] * kLineBytes, 0xf0u, random_sector(tb.rng));
  }
  uint64_t during = tb.l1[blocked]->invalidations - inv_before;
  tb.report("invalidations sunk by a blocked SM", static_cast<double>(during));
  tb.l1[blocked]->settings.rsp_ready = 0.8;
  tb.run_until([&] { return traffic.done(); }, 200000, "traffic after the port is released");
  finish(tb, traffic.atomic_lines());
}

BXW_TEST(mode_switch) {
  boot(tb);
  tb.apb_write(reg::kEpochLength, 300);
  tb.apb_write(reg::kThreshold, 3);
  TrafficMix mix;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 150 : 500;
  RandomTraffic traffic(tb, mix, 4, kCfg.ways + 2, 2);
  traffic.start();
  int step = 0;
  while (!traffic.done() && step < 400) {
    tb.run(150);
    switch (step++ % 5) {
      case 0: tb.apb_write(reg::kPolicy, reg::kPolicyExclusive); break;
      case 1: tb.apb_write(reg::kPolicy, reg::kPolicyAdaptive); break;
      case 2: set_forced_window(tb, 1, traffic.lines()[0] * kLineBytes, 13, step % 2); break;
      case 3: tb.apb_write(reg::kPolicy, reg::kPolicyInclusive); break;
      default: tb.apb_write(reg::forced_ctrl(1), 0); break;
    }
  }
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb, traffic.atomic_lines());
}

BXW_TEST(victim_fill_race) {
  boot(tb);
  const char* name = "victim fill race";
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  tb.l1[0]->settings.victim_fills = false;
  int close = 0;
  for (int delay = -4; delay <= 6; delay++) {
    uint64_t addr = tb.fresh_line(static_cast<uint32_t>(180 + delay + 4)) * kLineBytes;
    do_load(tb, 1, addr);
    Completion hinted = do_load(tb, 0, addr);
    if (hinted.status == kStatusOk && !hinted.hint) ERROR("%s: exclusive hit on a clean sector not hinted", name);
    tb.l1[0]->acquire();

    // the hinted sector goes back as a fill while another sm stores to it
    Sector data = random_sector(tb.rng);
    auto fill = tracker();
    auto store = tracker();
    uint64_t start = tb.cycle + 4;
    tb.at(start, [&, addr, hinted, fill] {
      tb.l1[0]->raw_victim_fill(addr, hinted.data, hinted.epoch, handler_of(fill));
    });
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(start) + delay), [&, addr, data, store] {
      tb.l1[2]->store(addr, 0x00ffff00u, data, kScopeGpu, handler_of(store));
    });
    tb.run_until([&] { return fill->done && store->done; }, 4000, "the fill and the store");
    if (fill->done && store->done &&
        std::abs(static_cast<int64_t>(fill->result.accept) - static_cast<int64_t>(store->result.accept)) <= 2)
      close++;

    // the store was acknowledged before this acquire, so its bytes must be seen
    tb.l1[3]->acquire();
    Completion seen = do_load(tb, 3, addr);
    if (seen.status == kStatusOk && !same_bytes(seen.data, data, 0x00ffff00u))
      ERROR("%s: delay %d: the victim fill overwrote the acknowledged store", name, delay);
  }
  if (close < 3) ERROR("%s: only %d fills were accepted within 2 cycles of the store", name, close);
  finish(tb);
}

BXW_TEST(epoch_victim) {
  boot(tb);
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  struct Dropped {
    uint64_t addr;
    uint64_t epoch;
  };
  auto dropped_sector = [&](uint32_t set, int sm) {
    uint64_t addr = tb.fresh_line(set) * kLineBytes;
    do_load(tb, (sm + 1) % kCfg.num_sm, addr + 32);
    Completion hinted = do_load(tb, sm, addr + 32);
    if (hinted.status == kStatusOk && !hinted.hint) ERROR("exclusive hit on a clean sector not hinted");
    return Dropped{addr + 32, hinted.epoch};
  };
  auto garbage_fill = [&](int sm, uint64_t addr, uint64_t epoch) {
    auto done = std::make_shared<bool>(false);
    tb.l1[sm]->raw_victim_fill(addr, random_sector(tb.rng), epoch, [done](const Completion&) { *done = true; });
    tb.run_until([&] { return *done; }, 5000, "a victim fill acknowledge");
  };

  // a real fill may be kept and must then read back unchanged
  Dropped kept = dropped_sector(400 % kCfg.sets, 0);
  tb.l1[0]->acquire();
  tb.drain();
  do_load(tb, 5, kept.addr);

  // the garbage fills below are sent well inside one epoch, so none meets an advance
  tb.run_until([&] { return tb.l1[0]->epoch() >= 2; }, 3 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "two epoch advances");
  tb.run(200);
  uint64_t epoch = tb.l1[0]->epoch();
  uint64_t kept_before = read_counter(tb, 3);
  uint64_t dropped_before = read_counter(tb, 4);

  // fills that must be dropped carry data that no write produced
  Dropped old_epoch = dropped_sector(401 % kCfg.sets, 1);
  garbage_fill(1, old_epoch.addr, tb.l1[1]->epoch() - 2);
  Dropped ahead = dropped_sector(402 % kCfg.sets, 2);
  garbage_fill(2, ahead.addr, tb.l1[2]->epoch() + 1);
  uint64_t valid = tb.fresh_line(403 % kCfg.sets) * kLineBytes;
  do_load(tb, 3, valid);
  garbage_fill(3, valid, tb.l1[3]->epoch());
  Dropped written = dropped_sector(404 % kCfg.sets, 4);
  do_store(tb, 5, written.addr - 32, 0x1u, random_sector(tb.rng));
  garbage_fill(4, written.addr, written.epoch);
  uint64_t missing = tb.fresh_line(405 % kCfg.sets);
  tb.mem.hold_reads(missing);
  tb.l1[6]->load(missing * kLineBytes);
  tb.run_until([&] { return tb.mem.beats_left(missing) == 1; }, 5000, "a fill in flight");
  garbage_fill(6, missing * kLineBytes + 64, tb.l1[6]->epoch());
  tb.mem.release_reads(missing);
  tb.drain();
  if (tb.l1[0]->epoch() != epoch) ERROR("an epoch advance fell among the garbage fills, so their cases are unsure");
  uint64_t kept_after = read_counter(tb, 3);
  uint64_t dropped_after = read_counter(tb, 4);
  if (kept_after != kept_before || dropped_after != dropped_before + 5)
    ERROR("five fills that must be dropped moved the kept counter by %llu and the dropped counter by %llu",
          (unsigned long long)(kept_after - kept_before), (unsigned long long)(dropped_after - dropped_before));
  for (uint64_t addr : {old_epoch.addr, ahead.addr, valid, written.addr, missing * kLineBytes + 64}) {
    tb.l1[7]->acquire();
    do_load(tb, 7, addr);
  }

  // the l1 clears hints two epochs old and sends no fill for them
  Dropped stale = dropped_sector(406 % kCfg.sets, 1);
  uint64_t fills = tb.l1[1]->victim_fills;
  tb.run_until([&] { return tb.l1[1]->epoch() >= stale.epoch + 2; }, 3 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "two more epoch advances");
  tb.l1[1]->acquire();
  if (tb.l1[1]->victim_fills != fills) ERROR("L1 model sent a fill for a hint two epochs old");
  do_load(tb, 2, stale.addr);
  finish(tb);
}
