#include <cstring>
#include <memory>
#include <vector>

#include "log.h"
#include "scenario.h"

namespace {

void slow_credits(Tb& tb, int inv_max, int credit_max, double long_chance) {
  for (auto& cache : tb.l1) {
    cache->settings.inv_min_delay = 1;
    cache->settings.inv_max_delay = inv_max;
    cache->settings.credit_min_delay = 0;
    cache->settings.credit_max_delay = credit_max;
    cache->settings.credit_long_chance = long_chance;
    cache->settings.credit_long_delay = 300;
  }
}

void reset_budget(Tb& tb) {
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
}

uint64_t pick(Tb& tb, const std::vector<uint64_t>& lines) {
  return lines[static_cast<size_t>(tb.rng.range(0, static_cast<int64_t>(lines.size()) - 1))];
}

uint64_t invalidations(Tb& tb) {
  uint64_t sum = 0;
  for (auto& cache : tb.l1) sum += cache->invalidations;
  return sum;
}

uint64_t victim_fills(Tb& tb) {
  uint64_t sum = 0;
  for (auto& cache : tb.l1) sum += cache->victim_fills;
  return sum;
}

uint64_t hinted_reads(Tb& tb) {
  uint64_t sum = 0;
  for (auto& cache : tb.l1) sum += cache->hinted_reads;
  return sum;
}

// one register write of the kinds that software makes under traffic
void software_step(Tb& tb, const std::vector<uint64_t>& lines, int step) {
  switch (step % 7) {
    case 0: tb.apb_write(reg::kPolicy, static_cast<uint32_t>(tb.rng.range(0, 2))); break;
    case 1: {
      uint64_t line = pick(tb, lines);
      set_forced_window(tb, static_cast<int>(tb.rng.range(0, 3)), line * kLineBytes,
                        static_cast<int>(tb.rng.range(12, 16)), tb.rng.chance(0.5));
      break;
    }
    case 2: write_budget_register(tb, reg::kBudget, static_cast<uint32_t>(tb.rng.range(1, 4))); break;
    case 3: tb.apb_write(reg::forced_ctrl(static_cast<int>(tb.rng.range(0, 3))), 0); break;
    case 4: write_budget_register(tb, reg::kWindow, 8u << tb.rng.range(0, 3)); break;
    case 5: tb.apb_write(reg::kLowMark, static_cast<uint32_t>(tb.rng.range(0, 6))); break;
    default: tb.apb_write(reg::kThreshold, static_cast<uint32_t>(tb.rng.range(1, 3))); break;
  }
}

void wait_first_window(Tb& tb) {
  tb.run_until([&] { return tb.first_epoch_advance() != 0; }, 2 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "the first epoch advance, which fixes the window phase");
}

}  // namespace

// every kind and scope on the lines of one set, with modes, budgets and windows rewritten under it
BXW_TEST(hunt_hot_set) {
  boot(tb);
  const char* name = "hot set";
  tb.apb_write(reg::kEpochLength, 300);
  wait_first_window(tb);
  TrafficMix mix;
  mix.load = 0.40;
  mix.store = 0.25;
  mix.atomic = 0.18;
  mix.acquire = 0.10;
  mix.release = 0.03;
  mix.system = 0.25;
  mix.cta = 0.10;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 140 : 500;
  mix.issue_rate = kCfg.num_sm == 32 ? 0.2 : 0.5;
  RandomTraffic traffic(tb, mix, 1, kCfg.ways + 1, 1);
  for (auto& cache : tb.l1) cache->settings.capacity = 8;
  slow_credits(tb, 24, 30, 0.05);
  traffic.start();

  int step = 0;
  std::vector<uint64_t> lines = traffic.lines();
  while (!traffic.done() && step < 500) {
    tb.run(static_cast<uint64_t>(tb.rng.range(80, 300)));
    software_step(tb, lines, static_cast<int>(tb.rng.range(0, 6)));
    step++;
  }
  if (!traffic.done()) ERROR("%s: the traffic did not finish", name);
  reset_budget(tb);
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb, traffic.atomic_lines());

  INFO("%s: %d register writes, %llu invalidations, %llu hinted reads, %llu victim fills, %llu stores waited", name,
       step, (unsigned long long)invalidations(tb), (unsigned long long)hinted_reads(tb),
       (unsigned long long)victim_fills(tb), (unsigned long long)tb.monitor.counts.store_waits);
  if (!invalidations(tb) || !hinted_reads(tb) || !victim_fills(tb) || !tb.monitor.counts.store_waits)
    ERROR("%s: the traffic missed invalidations, hints, victim fills or a store waiting for one", name);
}

namespace {

struct ErrorLoad {
  int active_sms = 0;
  int sets = 4;
  int lines_per_set = kCfg.ways + 2;
  double system = 0.15;
  double atomic = 0.10;
  int ops_large = 120;
  int ops_small = 450;
  int max_write_faults = 6;
};

// a lost write-back is allowed by the specification, so a line that may lose one leaves the value checks
void error_load(Tb& tb, const ErrorLoad& load, const char* name) {
  boot(tb);
  TrafficMix mix;
  mix.system = load.system;
  mix.atomic = load.atomic;
  mix.active_sms = load.active_sms;
  mix.allowed = kAllowOk | kAllowBusError;
  mix.ops_per_sm = kCfg.num_sm == 32 ? load.ops_large : load.ops_small;
  RandomTraffic traffic(tb, mix, load.sets, load.lines_per_set, 2);
  for (auto& cache : tb.l1) {
    cache->settings.capacity = 12;
    cache->settings.rsp_ready = 0.7;
  }
  tb.mem.settings.ar_ready = 0.7;
  tb.mem.settings.w_ready = 0.7;
  std::vector<uint64_t> lines = traffic.lines();
  std::vector<uint64_t> every_line = lines;
  for (uint64_t line : traffic.atomic_lines()) every_line.push_back(line);
  traffic.start();

  int read_faults = 0;
  int write_faults = 0;
  while (!traffic.done() && tb.cycle < 400000) {
    tb.run(static_cast<uint64_t>(tb.rng.range(40, 160)));
    if (tb.mem.pending_read_errors() < 4) {
      int resp = tb.rng.chance(0.5) ? 2 : 3;
      tb.mem.fail_read(pick(tb, every_line), resp);
      read_faults++;
    }
    if (write_faults < load.max_write_faults && tb.rng.chance(0.1)) {
      uint64_t line = pick(tb, lines);
      tb.ref.exclude_line(line);
      tb.mem.fail_write(line, 2);
      write_faults++;
    }
  }
  if (!traffic.done()) ERROR("%s: the traffic did not finish", name);
  finish(tb, traffic.atomic_lines());

  uint32_t status = tb.apb_read(reg::kErrStatus);
  INFO("%s: %d read and %d write faults planted, %llu read and %llu write errors taken, ERR_STATUS %08x", name,
       read_faults, write_faults, (unsigned long long)tb.mem.read_error_count,
       (unsigned long long)tb.mem.write_error_count, status);
  if (!tb.mem.read_error_count) ERROR("%s: no fill met an error", name);
  if (tb.mem.read_error_count && !(status & 2u)) ERROR("%s: fills failed but ERR_STATUS.FILL_ERROR is clear", name);
}

}  // namespace

// bus errors on fills and writes of lines that every sm is using
BXW_TEST(hunt_axi_errors_load) { error_load(tb, ErrorLoad(), "bus errors under load"); }

// one sm, one set, system-scope reads and stores, and failed fills only
BXW_TEST(hunt_fill_error_system) {
  ErrorLoad load;
  load.active_sms = 1;
  load.sets = 1;
  load.system = 1.0;
  load.atomic = 0;
  load.ops_large = 600;
  load.ops_small = 600;
  load.max_write_faults = 0;
  error_load(tb, load, "failed fills of system-scope requests");
}

// resets while every sm waits for throttled invalidations, atomics and system-scope writes
BXW_TEST(hunt_reset_throttled) {
  boot(tb);
  const char* name = "reset while throttled";
  TrafficMix mix;
  mix.atomic = 0.12;
  mix.system = 0.10;
  mix.ops_per_sm = 1000000;
  mix.issue_rate = kCfg.num_sm == 32 ? 0.15 : 0.4;
  RandomTraffic traffic(tb, mix, 2, kCfg.ways + 2, 2);
  slow_credits(tb, 20, 40, 0.05);
  traffic.start();
  uint64_t limit = static_cast<uint64_t>(kCfg.sets) + 16;
  int waiting_at_reset = 0;
  for (int round = 0; round < 3; round++) {
    throttle(tb, 1, static_cast<uint32_t>(16 << tb.rng.range(0, 3)));
    uint64_t before = invalidations(tb);
    tb.run(static_cast<uint64_t>(tb.rng.range(300, 1200)));
    for (auto& cache : tb.l1)
      if (cache->writes_pending()) waiting_at_reset++;
    if (invalidations(tb) == before) ERROR("%s: round %d sent no invalidation before its reset", name, round);

    tb.assert_reset();
    tb.run(static_cast<uint64_t>(tb.rng.range(1, 5)));
    tb.release_reset();

    // requests waiting from the first cycle after the reset
    uint64_t line = traffic.lines()[static_cast<size_t>(round) % traffic.lines().size()];
    tb.l1[2]->load(line * kLineBytes);
    tb.l1[3]->store(line * kLineBytes, 0xffffffffu, random_sector(tb.rng));
    tb.l1[4]->atomic(traffic.atomic_lines()[0] * kLineBytes, kAmoAdd, 1, 3, 0);
    tb.wait_ready(limit + 100);
    tb.run(4);
    if (tb.l1[2]->first_accept != tb.ready_cycle())
      ERROR("%s: a read waiting since the reset was accepted @%llu, req_ready_o rose @%llu", name,
            (unsigned long long)tb.l1[2]->first_accept, (unsigned long long)tb.ready_cycle());
    traffic.resume(1000000);
  }
  tb.run(2000);
  traffic.stop();
  reset_budget(tb);
  finish(tb, traffic.atomic_lines());
  INFO("%s: %d sms had writes waiting at the resets", name, waiting_at_reset);
  if (!waiting_at_reset) ERROR("%s: no write was outstanding at any reset", name);
}

// a victim fill of stale data racing another sm's store or atomic to its sector, sent 27 cycles before to 12 after
BXW_TEST(hunt_victim_fill_race) {
  boot(tb);
  const char* name = "victim fill race";
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  const int owner = 1;
  const int writer = 2;
  const int reader = 3;
  for (int sm : {owner, writer, reader}) tb.l1[sm]->settings.caching = false;
  int kept_or_dropped = 0;
  int hinted_hits = 0;
  uint64_t kept_before = read_counter(tb, 3);
  uint64_t dropped_before = read_counter(tb, 4);

  for (int round = 0; round < 80; round++) {
    if (round % 8 == 7) tb.apb_write(reg::kPolicy, tb.rng.chance(0.8) ? reg::kPolicyExclusive : reg::kPolicyInclusive);
    int offset = round % 40 - 12;
    int kind = static_cast<int>(tb.rng.range(0, 4));
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1)));
    uint64_t addr = line * kLineBytes + kSectorBytes * static_cast<uint64_t>(tb.rng.range(0, kSectors - 1));

    // the first read fills the line, the second hits the clean sector and takes it up
    do_load(tb, owner, addr);
    Completion held = do_load(tb, owner, addr);
    if (!held.hint) continue;
    hinted_hits++;

    auto fill = tracker();
    auto write = tracker();
    auto send_fill = [&] { tb.l1[owner]->raw_victim_fill(addr, held.data, held.epoch, handler_of(fill)); };
    auto send_write = [&] {
      switch (kind) {
        case 0:
          tb.l1[writer]->store(addr, random_mask(tb.rng), random_sector(tb.rng), kScopeGpu, handler_of(write));
          break;
        case 1:
          tb.l1[writer]->store(addr, random_mask(tb.rng), random_sector(tb.rng), kScopeSystem, handler_of(write));
          break;
        case 2:
          tb.l1[writer]->atomic(addr + 8, kAmoAdd, 1, tb.rng.next() | 1u, 0, kScopeGpu, handler_of(write));
          break;
        case 3:
          tb.l1[writer]->atomic(addr + 8, kAmoExch, 1, tb.rng.next(), 0, kScopeSystem, handler_of(write));
          break;
        default:
          tb.l1[writer]->store(addr, 0xffffffffu, random_sector(tb.rng), kScopeCta, handler_of(write));
          break;
      }
    };
    if (offset <= 0) {
      send_write();
      tb.run(static_cast<uint64_t>(-offset));
      send_fill();
    } else {
      send_fill();
      tb.run(static_cast<uint64_t>(offset));
      send_write();
    }
    tb.run_until([&] { return fill->done && write->done; }, 20000, "the victim fill and the write");
    kept_or_dropped++;

    // the writer and a reader that acquires after the write must both see it
    do_load(tb, writer, addr);
    tb.l1[reader]->acquire();
    do_load(tb, reader, addr);
  }
  uint64_t kept = read_counter(tb, 3) - kept_before;
  uint64_t dropped = read_counter(tb, 4) - dropped_before;
  finish(tb);
  INFO("%s: %d races run, %d second reads came back hinted, %llu fills kept and %llu dropped", name, kept_or_dropped,
       hinted_hits, (unsigned long long)kept, (unsigned long long)dropped);
  if (kept_or_dropped < 24) ERROR("%s: only %d of 80 rounds reached the race", name, kept_or_dropped);
  if (!kept || !dropped) ERROR("%s: the fills were not both kept and dropped", name);
}

// stores to widely shared lines with slow links, few tokens, response ports mostly not ready and a slow bus
BXW_TEST(hunt_backpressure_jobs) {
  boot(tb);
  const char* name = "back-pressure with jobs";
  wait_first_window(tb);
  write_budget_register(tb, reg::kBudget, 2);
  write_budget_register(tb, reg::kWindow, 64);
  TrafficMix mix;
  mix.load = 0.45;
  mix.store = 0.35;
  mix.atomic = 0.08;
  mix.acquire = 0.04;
  mix.release = 0.03;
  mix.system = 0.05;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 120 : 450;
  mix.issue_rate = 0.6;
  RandomTraffic traffic(tb, mix, 3, kCfg.ways + 2, 1);
  slow_credits(tb, 16, 20, 0.0);
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    if (sm % 4 == 1) tb.l1[sm]->settings.credit_long_chance = 0.3;
    if (sm % 3 == 0) tb.l1[sm]->settings.rsp_ready = 0.15;
  }
  tb.mem.settings.ar_ready = 0.4;
  tb.mem.settings.aw_ready = 0.4;
  tb.mem.settings.w_ready = 0.4;
  tb.mem.settings.max_latency = 150;
  traffic.start();
  tb.run_until([&] { return traffic.done(); }, 600000, "the traffic to be issued");
  reset_budget(tb);
  finish(tb, traffic.atomic_lines());
  INFO("%s: %llu invalidations, %llu stores and %llu reads waited for one", name,
       (unsigned long long)invalidations(tb), (unsigned long long)tb.monitor.counts.store_waits,
       (unsigned long long)tb.monitor.counts.read_waits);
  if (!tb.monitor.counts.store_waits) ERROR("%s: no store waited for an invalidation", name);
}

// stores, atomics and reads of every scope from every sm on the granules of one line
BXW_TEST(hunt_one_line) {
  boot(tb);
  const char* name = "one line";
  wait_first_window(tb);
  uint32_t set = static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1));
  uint64_t hot = tb.fresh_line(set);
  std::vector<uint64_t> neighbours;
  for (int i = 0; i < kCfg.ways; i++) neighbours.push_back(tb.fresh_line(set));
  for (auto& cache : tb.l1) cache->settings.capacity = 8;
  slow_credits(tb, 16, 24, 0.03);

  const int ops_per_sm = kCfg.num_sm == 32 ? 40 : 160;
  const double issue_rate = kCfg.num_sm == 32 ? 0.05 : 0.2;
  std::vector<int> left(kCfg.num_sm, ops_per_sm);
  std::vector<bool> releasing(kCfg.num_sm, false);
  std::vector<uint64_t> last_value(16, 0);
  int system_writes = 0;
  int atomics = 0;
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      L1& cache = *tb.l1[sm];
      if (left[sm] <= 0) continue;
      if (releasing[sm]) {
        if (cache.writes_pending()) continue;
        releasing[sm] = false;
      }
      if (!cache.can_issue() || !tb.rng.chance(issue_rate)) continue;
      left[sm]--;
      int roll = static_cast<int>(tb.rng.range(0, 99));
      int scope = tb.rng.chance(0.3) ? kScopeSystem : (tb.rng.chance(0.15) ? kScopeCta : kScopeGpu);
      uint64_t sector = static_cast<uint64_t>(tb.rng.range(0, kSectors - 1));
      uint64_t base = hot * kLineBytes + sector * kSectorBytes;
      if (roll < 33) {
        uint64_t line = tb.rng.chance(0.1) ? pick(tb, neighbours) : hot;
        cache.load(line * kLineBytes + sector * kSectorBytes + static_cast<uint64_t>(tb.rng.range(0, 31)), scope);
      } else if (roll < 58) {
        if (scope == kScopeSystem) system_writes++;
        cache.store(base, random_mask(tb.rng), random_sector(tb.rng), scope);
      } else if (roll < 88) {
        int granule = static_cast<int>(tb.rng.range(0, 3));
        int slot = static_cast<int>(sector) * 4 + granule;
        auto remember = [&last_value, slot](const Completion& completion) { last_value[slot] = completion.value; };
        atomics++;
        if (granule == 3) {
          float operand = random_float(tb.rng);
          uint32_t bits;
          std::memcpy(&bits, &operand, 4);
          cache.atomic(base + 24 + (tb.rng.chance(0.5) ? 4 : 0), kAmoFadd, 0, bits, 0,
                       scope == kScopeSystem ? kScopeGpu : scope, remember);
        } else {
          int op = static_cast<int>(tb.rng.range(kAmoAdd, kAmoCas));
          int size = tb.rng.chance(0.5) ? 1 : 0;
          uint64_t offset = size ? 0 : (tb.rng.chance(0.5) ? 4 : 0);
          uint64_t compare = tb.rng.chance(0.7) ? last_value[slot] : tb.rng.next();
          cache.atomic(base + 8 * static_cast<uint64_t>(granule) + offset, op, size, tb.rng.next() | 1u, compare,
                       scope, remember);
        }
      } else if (roll < 96) {
        cache.acquire();
      } else {
        releasing[sm] = true;
      }
    }
  });

  auto all_issued = [&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (left[sm] > 0) return false;
    return true;
  };
  int step = 0;
  while (!all_issued() && step < 400) {
    tb.run(static_cast<uint64_t>(tb.rng.range(100, 400)));
    software_step(tb, neighbours, static_cast<int>(tb.rng.range(0, 6)));
    step++;
  }
  if (!all_issued()) ERROR("%s: the traffic did not finish", name);
  tb.hooks.pop_back();
  reset_budget(tb);
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb, {hot});
  INFO("%s: %d atomics, %d system-scope stores, %llu invalidations, %llu victim fills, %d register writes", name,
       atomics, system_writes, (unsigned long long)invalidations(tb), (unsigned long long)victim_fills(tb), step);
  if (!atomics || !system_writes || !invalidations(tb))
    ERROR("%s: the traffic missed atomics, system stores or invalidations", name);
}
