#include <algorithm>
#include <cstring>
#include <functional>
#include <map>

#include "log.h"
#include "scenario.h"

namespace {

void slow_links(Tb& tb, int inv_max, int credit_max, double long_chance) {
  for (auto& cache : tb.l1) {
    cache->settings.inv_min_delay = 1;
    cache->settings.inv_max_delay = inv_max;
    cache->settings.credit_min_delay = 0;
    cache->settings.credit_max_delay = credit_max;
    cache->settings.credit_long_chance = long_chance;
    cache->settings.credit_long_delay = 400;
  }
}

struct Totals {
  uint64_t invalidations = 0;
  uint64_t tracked = 0;
  uint64_t hinted = 0;
  uint64_t fills = 0;
  uint64_t stale = 0;
};

Totals totals(Tb& tb) {
  Totals sum;
  for (auto& cache : tb.l1) {
    sum.invalidations += cache->invalidations;
    sum.tracked += cache->tracked_reads;
    sum.hinted += cache->hinted_reads;
    sum.fills += cache->victim_fills;
    sum.stale += cache->stale_hints_cleared + cache->expired_hints;
  }
  return sum;
}

void restore_budget(Tb& tb) {
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
}

// a forced window of 2^size bytes around one line of the traffic
void random_window(Tb& tb, const RandomTraffic& traffic, int window) {
  uint64_t line = traffic.lines()[tb.rng.range(0, static_cast<int64_t>(traffic.lines().size()) - 1)];
  int size = static_cast<int>(tb.rng.range(12, 22));
  set_forced_window(tb, window, line * kLineBytes, size, tb.rng.chance(0.5));
}

}  // namespace

BXW_TEST(random_modes_budgets) {
  boot(tb);
  const char* name = "modes and budgets";
  tb.apb_write(reg::kEpochLength, 400);
  tb.run_until([&] { return tb.first_epoch_advance() != 0; }, 2 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "the first epoch advance, which fixes the window phase");
  TrafficMix mix;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 300 : 1200;
  mix.issue_rate = 0.3;
  RandomTraffic traffic(tb, mix, 2, kCfg.ways + 2, 2);
  for (auto& cache : tb.l1) cache->settings.capacity = 16;
  slow_links(tb, 30, 40, 0.05);
  traffic.start();

  // software changes the modes and the budgets under the traffic
  int step = 0;
  while (!traffic.done() && step < 600) {
    tb.run(static_cast<uint64_t>(tb.rng.range(100, 400)));
    switch (step++ % 6) {
      case 0: tb.apb_write(reg::kPolicy, static_cast<uint32_t>(tb.rng.range(0, 2))); break;
      case 1: random_window(tb, traffic, static_cast<int>(tb.rng.range(0, 3))); break;
      case 2: write_budget_register(tb, reg::kBudget, static_cast<uint32_t>(tb.rng.range(1, 3))); break;
      case 3: tb.apb_write(reg::forced_ctrl(static_cast<int>(tb.rng.range(0, 3))), 0); break;
      case 4: write_budget_register(tb, reg::kWindow, 8u << tb.rng.range(0, 3)); break;
      default: tb.apb_write(reg::kThreshold, static_cast<uint32_t>(tb.rng.range(1, 3))); break;
    }
  }
  if (!traffic.done()) ERROR("%s: the traffic did not finish", name);
  restore_budget(tb);
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb, traffic.atomic_lines());

  Totals sum = totals(tb);
  const auto& counts = tb.monitor.counts;
  INFO("%s: %llu invalidations, %llu tracked and %llu hinted reads, %llu victim fills, %llu stores and %llu reads "
       "waited for invalidations, %llu quiet reads checked tracked and %llu hinted",
       name, (unsigned long long)sum.invalidations, (unsigned long long)sum.tracked, (unsigned long long)sum.hinted,
       (unsigned long long)sum.fills, (unsigned long long)counts.store_waits, (unsigned long long)counts.read_waits,
       (unsigned long long)counts.quiet_tracked, (unsigned long long)counts.quiet_hinted);
  if (!sum.invalidations || !sum.tracked || !sum.hinted || !sum.fills || !counts.store_waits)
    ERROR("%s: the traffic missed tracking, hints, victim fills or a store waiting for an invalidation", name);
}

BXW_TEST(random_budget_one) {
  boot(tb);
  const char* name = "budget one";
  uint64_t first = throttle(tb, 1, 16);
  TrafficMix mix;
  mix.load = 0.55;
  mix.store = 0.30;
  mix.atomic = 0.04;
  mix.system = 0;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 150 : 500;
  mix.issue_rate = 0.4;
  RandomTraffic traffic(tb, mix, 1, kCfg.ways + 3, 1);
  slow_links(tb, 20, 30, 0.1);
  for (int sm = 0; sm < kCfg.num_sm; sm += 4) tb.l1[sm]->settings.credit_max_delay = 200;
  traffic.start();
  int step = 0;
  while (!traffic.done() && step < 400) {
    tb.run(static_cast<uint64_t>(tb.rng.range(300, 900)));
    write_budget_register(tb, reg::kWindow, 8u << tb.rng.range(0, 2));
    step++;
  }
  if (!traffic.done()) ERROR("%s: the traffic did not finish", name);
  restore_budget(tb);
  finish(tb, traffic.atomic_lines());

  Totals sum = totals(tb);
  INFO("%s: %llu invalidations since @%llu, %llu stores waited for invalidations", name,
       (unsigned long long)sum.invalidations, (unsigned long long)first, (unsigned long long)tb.monitor.counts.store_waits);
  if (!sum.invalidations || !tb.monitor.counts.store_waits)
    ERROR("%s: no store waited for an invalidation, so the budget was never in the way", name);
}

BXW_TEST(random_victim_epochs) {
  boot(tb);
  const char* name = "victim fills across epochs";
  TrafficMix mix;
  mix.load = 0.55;
  mix.store = 0.15;
  mix.atomic = 0.04;
  mix.acquire = 0.12;
  mix.system = 0;
  mix.ops_per_sm = 1000000;
  mix.issue_rate = kCfg.num_sm == 32 ? 0.04 : 0.15;
  RandomTraffic traffic(tb, mix, 3, kCfg.ways + 1, 2);
  for (auto& cache : tb.l1) cache->settings.capacity = 8;
  slow_links(tb, 12, 20, 0.02);

  // mostly exclusive, with forced windows of either mode that move now and then
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  traffic.start();
  uint64_t kept_before = read_counter(tb, 3);
  uint64_t dropped_before = read_counter(tb, 4);
  int step = 0;
  while (tb.l1[0]->epoch() < 3 && step < 100) {
    tb.run(static_cast<uint64_t>(tb.rng.range(1000, 3000)));
    if (step++ % 2)
      tb.apb_write(reg::kPolicy, tb.rng.chance(0.7) ? reg::kPolicyExclusive : reg::kPolicyInclusive);
    else
      random_window(tb, traffic, static_cast<int>(tb.rng.range(0, 3)));
  }
  traffic.stop();
  for (auto& cache : tb.l1) cache->drop_all();
  tb.drain();
  uint64_t kept = read_counter(tb, 3) - kept_before;
  uint64_t dropped = read_counter(tb, 4) - dropped_before;
  finish(tb, traffic.atomic_lines());

  Totals sum = totals(tb);
  INFO("%s: %llu hinted reads, %llu victim fills (%llu kept, %llu dropped), %llu hints expired, epoch %llu", name,
       (unsigned long long)sum.hinted, (unsigned long long)sum.fills, (unsigned long long)kept,
       (unsigned long long)dropped, (unsigned long long)sum.stale, (unsigned long long)tb.l1[0]->epoch());
  if (tb.l1[0]->epoch() < 3) ERROR("%s: the traffic ended before three epoch advances", name);
  if (!kept || !dropped) ERROR("%s: no victim fill was %s", name, kept ? "dropped" : "kept");
}

namespace {

// feeds one scenario of port events to a fresh monitor and counts the errors it reports
class MonitorProbe {
 public:
  MonitorProbe() { monitor_.reset_released(0); }

  void read(int sm, int tag, uint64_t line, uint64_t cycle, int scope = kScopeGpu) {
    Request request;
    request.kind = kReqRead;
    request.scope = scope;
    request.sm = sm;
    request.tag = tag;
    request.addr = line * kLineBytes;
    requests_[sm * kMaxTags + tag] = request;
    monitor_.request_accepted(sm, request, cycle);
    monitor_.end_cycle(cycle);
  }
  void store(int sm, int tag, uint64_t line, uint64_t cycle) {
    Request request;
    request.kind = kReqWrite;
    request.sm = sm;
    request.tag = tag;
    request.addr = line * kLineBytes;
    request.mask = 1;
    requests_[sm * kMaxTags + tag] = request;
    monitor_.request_accepted(sm, request, cycle);
    monitor_.end_cycle(cycle);
  }
  void answer(int sm, int tag, uint64_t cycle, bool tracked = false, bool hint = false) {
    const Request& request = requests_[sm * kMaxTags + tag];
    Response response;
    response.kind = request.kind == kReqRead ? kRspReadData : kRspWriteAck;
    response.tag = tag;
    response.tracked = tracked;
    response.hint = hint;
    monitor_.response_valid(sm, request, response, cycle);
    monitor_.end_cycle(cycle);
  }
  void invalidate(int sm, uint64_t line, int job, uint64_t cycle) {
    monitor_.invalidation_received(sm, Invalidation{line, job}, cycle);
    monitor_.end_cycle(cycle);
  }
  void ack(int sm, uint64_t line, int job, uint64_t cycle) {
    monitor_.acknowledged(sm, job, line, cycle);
    monitor_.end_cycle(cycle);
  }
  void memory_read(uint64_t line, uint64_t cycle) {
    monitor_.read_address(line, cycle, cycle);
    monitor_.end_cycle(cycle);
  }
  InvariantMonitor& monitor() { return monitor_; }

 private:
  InvariantMonitor monitor_;
  std::map<int, Request> requests_;
};

}  // namespace

BXW_TEST(monitor_checks) {
  struct Case {
    const char* what;
    int expected;
    std::function<void(MonitorProbe&)> events;
  };
  const uint64_t line = 0x123456;
  const uint64_t epoch = static_cast<uint64_t>(kCfg.epoch_cycles);
  std::vector<Case> cases = {
      {"store answered after the sharer's acknowledge", 0,
       [&](MonitorProbe& probe) {
         probe.read(1, 1, line, 10);
         probe.answer(1, 1, 20, true);
         probe.store(0, 2, line, 30);
         probe.invalidate(1, line, 3, 40);
         probe.ack(1, line, 3, 45);
         probe.answer(0, 2, 50);
       }},
      {"store answered before the sharer's acknowledge", 1,
       [&](MonitorProbe& probe) {
         probe.read(1, 1, line, 10);
         probe.answer(1, 1, 20, true);
         probe.store(0, 2, line, 30);
         probe.invalidate(1, line, 3, 40);
         probe.answer(0, 2, 50);
         probe.ack(1, line, 3, 60);
       }},
      {"store answered in the cycle of the acknowledge", 1,
       [&](MonitorProbe& probe) {
         probe.read(1, 1, line, 10);
         probe.answer(1, 1, 20, true);
         probe.store(0, 2, line, 30);
         probe.invalidate(1, line, 3, 40);
         probe.ack(1, line, 3, 50);
         probe.answer(0, 2, 50);
       }},
      {"tracked response that crossed an invalidation", 0,
       [&](MonitorProbe& probe) {
         probe.read(1, 1, line, 10);
         probe.invalidate(1, line, 3, 15);
         probe.ack(1, line, 3, 18);
         probe.answer(1, 1, 20, true);
         probe.store(0, 2, line, 30);
         probe.answer(0, 2, 50);
       }},
      {"read data before an outstanding invalidation is acknowledged", 1,
       [&](MonitorProbe& probe) {
         probe.read(2, 1, line, 90);
         probe.answer(2, 1, 95, true);
         probe.invalidate(2, line, 4, 100);
         probe.read(3, 1, line, 105, kScopeSystem);
         probe.answer(3, 1, 110);
         probe.ack(2, line, 4, 120);
       }},
      {"memory read of a line with an invalidation outstanding", 1,
       [&](MonitorProbe& probe) {
         probe.read(4, 1, line, 190);
         probe.answer(4, 1, 195, true);
         probe.invalidate(4, line, 5, 200);
         probe.memory_read(line, 210);
         probe.ack(4, line, 5, 220);
         probe.memory_read(line, 230);
       }},
      {"job index at Cfg.Jobs", 2, [&](MonitorProbe& probe) { probe.invalidate(4, line, kCfg.jobs, 200); }},
      {"invalidation of an sm that never read the line", 1,
       [&](MonitorProbe& probe) { probe.invalidate(4, line, 1, 200); }},
      {"invalidation of an sm whose read is not answered yet", 0,
       [&](MonitorProbe& probe) {
         probe.read(4, 1, line, 190);
         probe.invalidate(4, line, 1, 200);
         probe.ack(4, line, 1, 205);
         probe.answer(4, 1, 210, true);
       }},
      {"invalidation of an sm after it acknowledged its last one", 1,
       [&](MonitorProbe& probe) {
         probe.read(4, 1, line, 190);
         probe.answer(4, 1, 195, true);
         probe.invalidate(4, line, 1, 200);
         probe.ack(4, line, 1, 205);
         probe.invalidate(4, line, 2, 220);
       }},
      {"quiet read of a forced inclusive region untracked", 1,
       [&](MonitorProbe& probe) {
         probe.read(5, 1, line, 300);
         probe.answer(5, 1, 310);
       }},
      {"quiet read of a forced inclusive region hinted", 2,
       [&](MonitorProbe& probe) {
         probe.read(5, 1, line, 300);
         probe.answer(5, 1, 310, false, true);
       }},
      {"quiet read of a forced exclusive region tracked", 1,
       [&](MonitorProbe& probe) {
         probe.monitor().register_write(0x020, 2, 290);
         probe.read(5, 1, line, 300);
         probe.answer(5, 1, 310, true);
       }},
      {"read of a shared line in a forced exclusive region tracked", 0,
       [&](MonitorProbe& probe) {
         probe.read(6, 1, line, 280);
         probe.answer(6, 1, 285, true);
         probe.monitor().register_write(0x020, 2, 290);
         probe.read(5, 1, line, 300);
         probe.answer(5, 1, 310, true);
       }},
      {"two invalidations in one window of BUDGET 1", 1,
       [&](MonitorProbe& probe) {
         probe.monitor().epoch_advanced(epoch + 5);
         probe.monitor().register_write(0x02c, 1, 100);
         probe.monitor().register_write(0x030, 64, 103);
         probe.read(6, 1, line, 5 + 256 + 1);
         probe.invalidate(6, line, 1, 5 + 256 + 10);
         probe.ack(6, line, 1, 5 + 256 + 12);
         probe.invalidate(6, line, 2, 5 + 256 + 40);
         probe.answer(6, 1, 5 + 256 + 50);
         probe.monitor().finish(5000);
       }},
      {"one invalidation per window of BUDGET 1", 0,
       [&](MonitorProbe& probe) {
         probe.monitor().epoch_advanced(epoch + 5);
         probe.monitor().register_write(0x02c, 1, 100);
         probe.monitor().register_write(0x030, 64, 103);
         probe.read(6, 1, line, 5 + 256 + 1);
         probe.invalidate(6, line, 1, 5 + 256 + 10);
         probe.ack(6, line, 1, 5 + 256 + 12);
         probe.invalidate(6, line, 2, 5 + 256 + 64 + 10);
         probe.answer(6, 1, 5 + 256 + 64 + 20);
         probe.monitor().finish(5000);
       }},
      {"invalidations in the first and the last cycle of one window of BUDGET 1", 1,
       [&](MonitorProbe& probe) {
         probe.monitor().epoch_advanced(epoch + 5);
         probe.monitor().register_write(0x02c, 1, 100);
         probe.monitor().register_write(0x030, 64, 103);
         probe.read(6, 1, line, 200);
         probe.invalidate(6, line, 1, 5 + 256);
         probe.ack(6, line, 1, 5 + 256 + 2);
         probe.invalidate(6, line, 2, 5 + 256 + 63);
         probe.answer(6, 1, 5 + 256 + 70);
         probe.monitor().finish(5000);
       }},
      {"invalidations in the last cycle of a window and the first of the next", 0,
       [&](MonitorProbe& probe) {
         probe.monitor().epoch_advanced(epoch + 5);
         probe.monitor().register_write(0x02c, 1, 100);
         probe.monitor().register_write(0x030, 64, 103);
         probe.read(6, 1, line, 200);
         probe.invalidate(6, line, 1, 5 + 256 + 63);
         probe.ack(6, line, 1, 5 + 256 + 64);
         probe.invalidate(6, line, 2, 5 + 256 + 64);
         probe.answer(6, 1, 5 + 256 + 70);
         probe.monitor().finish(5000);
       }},
      {"a BUDGET write in the second last cycle of a window waits one more window", 1,
       [&](MonitorProbe& probe) {
         probe.monitor().epoch_advanced(epoch + 5);
         probe.monitor().register_write(0x02c, 1, 100);
         probe.monitor().register_write(0x030, 64, 103);
         probe.monitor().register_write(0x02c, 2, 5 + 256 + 64 - 2);
         probe.read(6, 1, line, 200);
         probe.invalidate(6, line, 1, 5 + 256 + 64 + 1);
         probe.ack(6, line, 1, 5 + 256 + 64 + 3);
         probe.invalidate(6, line, 2, 5 + 256 + 64 + 10);
         probe.answer(6, 1, 5 + 256 + 64 + 20);
         probe.monitor().finish(5000);
       }},
      {"a BUDGET write in the third last cycle of a window takes effect at its end", 0,
       [&](MonitorProbe& probe) {
         probe.monitor().epoch_advanced(epoch + 5);
         probe.monitor().register_write(0x02c, 1, 100);
         probe.monitor().register_write(0x030, 64, 103);
         probe.monitor().register_write(0x02c, 2, 5 + 256 + 64 - 3);
         probe.read(6, 1, line, 200);
         probe.invalidate(6, line, 1, 5 + 256 + 64 + 1);
         probe.ack(6, line, 1, 5 + 256 + 64 + 3);
         probe.invalidate(6, line, 2, 5 + 256 + 64 + 10);
         probe.answer(6, 1, 5 + 256 + 64 + 20);
         probe.monitor().finish(5000);
       }},
  };
  for (const Case& check : cases) {
    Log::get().muted = true;
    Log::get().captured = 0;
    {
      MonitorProbe probe;
      check.events(probe);
      probe.monitor().finish(100000);
    }
    int seen = Log::get().captured;
    Log::get().muted = false;
    DEBUG("monitor: %s: %d errors reported", check.what, seen);
    if (seen != check.expected)
      ERROR("monitor: %s: %d errors reported, %d expected", check.what, seen, check.expected);
  }
}
