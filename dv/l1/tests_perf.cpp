#include <algorithm>

#include "log.h"
#include "tests.h"

namespace {

void tracked_slice(Bench& bench) {
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
}

void loads_only(Bench& bench, int scope) {
  SmSettings settings;
  settings.load_cta = scope == kScopeCta ? 1 : 0;
  settings.load_gpu = scope == kScopeGpu ? 1 : 0;
  settings.load_system = settings.store = settings.atomic = 0;
  settings.acquire = settings.release = settings.acq_rel = 0;
  settings.reserved = settings.bad_atomic = 0;
  settings.rate = 1.0;
  settings.rsp_ready = 1.0;
  settings.max_outstanding = 200;
  bench.sm.settings = settings;
}

// two lines in every set, which fit the four ways
std::vector<uint64_t> resident_lines(Bench& bench) {
  std::vector<uint64_t> lines;
  for (int set = 0; set < kL1.sets; set++)
    for (int way = 0; way < 2; way++) lines.push_back(bench.line_at(0x500 + bench.rng.range(0, 1 << 18), set));
  return lines;
}

uint64_t total_reads(Bench& bench) { return slice_reads(bench); }

}  // namespace

L1_TEST(l1_perf_hit_rate) {
  boot(bench);
  tracked_slice(bench);
  std::vector<uint64_t> lines = resident_lines(bench);
  warm(bench, lines);
  loads_only(bench, kScopeCta);
  bench.sm.lines = lines;
  uint64_t reads = total_reads(bench);
  bench.sm.traffic = true;
  bench.run(200);
  uint64_t start_responses = bench.sm.responses;
  uint64_t window = 3000;
  bench.run(window);
  double rate = static_cast<double>(bench.sm.responses - start_responses) / static_cast<double>(window);
  bench.sm.traffic = false;
  wait_quiet(bench);
  if (total_reads(bench) != reads)
    ERROR("%llu slice reads while every load should hit", (unsigned long long)(total_reads(bench) - reads));
  bench.measure("load_hit_responses_per_cycle", rate, ">=", 0.95);
}

L1_TEST(l1_perf_hit_latency) {
  boot(bench);
  tracked_slice(bench);
  std::vector<uint64_t> lines = resident_lines(bench);
  lines.resize(40);
  warm(bench, lines);
  int worst = 0;
  for (int i = 0; i < 40; i++) {
    uint64_t line = lines[static_cast<size_t>(bench.rng.range(0, 39))];
    uint64_t before = total_reads(bench);
    const SmOp& op = run_request(bench, load_of(addr_of(line, static_cast<int>(bench.rng.range(0, 3))), kScopeCta));
    if (total_reads(bench) != before) ERROR("load of a resident sector of %llx missed", (unsigned long long)line);
    worst = std::max(worst, static_cast<int>(op.first_valid - op.accepted));
    bench.run(static_cast<uint64_t>(bench.rng.range(3, 10)));
  }
  bench.measure("load_hit_latency_cycles", worst, "<=", 5);
}

L1_TEST(l1_perf_miss_flight) {
  boot(bench);
  tracked_slice(bench);
  bench.slice.fixed_latency = true;
  bench.slice.fixed = 400;
  int count = 3 * kL1.miss_entries;
  // distinct absent sectors, one line to a set where possible
  for (int i = 0; i < count; i++) {
    uint64_t line = bench.line_at(0x600 + i, i % kL1.sets);
    bench.sm.issue(load_of(addr_of(line, i / kL1.sets % 4), kScopeGpu));
  }
  bench.sm.settings.rsp_ready = 1.0;
  wait_quiet(bench, 10000);
  bench.measure("read_misses_in_flight", static_cast<double>(bench.max_reads_in_flight), ">=", kL1.miss_entries);
}

L1_TEST(l1_perf_inv_latency) {
  boot(bench);
  tracked_slice(bench);
  bench.sm.lines = bench.line_pool(4, 3, 90);
  warm(bench, bench.sm.lines);
  for (int port = 0; port < kL1.slice_ports; port++)
    run_request(bench, load_of(addr_of(bench.line_at(0x700, port, port), 0), kScopeSystem));
  bench.sm.traffic = true;
  for (int i = 0; i < 60; i++) {
    // whatever the sm sends: half the trials under random traffic
    bench.sm.traffic = i % 2 == 1;
    int port = static_cast<int>(bench.rng.range(0, kL1.slice_ports - 1));
    uint64_t line = i % 3 == 0 ? bench.sm.lines[static_cast<size_t>(bench.rng.range(0, 11))]
                               : bench.line_at(0x710 + i, static_cast<int>(bench.rng.range(0, kL1.sets - 1)), port);
    port_of(bench, line).invalidate(line);
    bench.run_until(
        [&] {
          for (auto& each : bench.ports)
            if (!each->inv_queue.empty() || !each->sent_jobs.empty()) return false;
          return true;
        },
        200, "an acknowledge");
    bench.run(static_cast<uint64_t>(bench.rng.range(2, 12)));
  }
  bench.sm.traffic = false;
  wait_quiet(bench);
  int worst = 0;
  for (auto& port : bench.ports) worst = std::max(worst, port->max_ack_latency);
  bench.measure("invalidation_ack_latency_cycles", worst, "<=", 8);
}

L1_TEST(l1_perf_inv_sink) {
  boot(bench);
  tracked_slice(bench);
  int index = static_cast<int>(bench.rng.range(0, kL1.slice_ports - 1));
  SlicePort& port = *bench.ports[static_cast<size_t>(index)];
  run_request(bench, load_of(addr_of(bench.line_at(0x720, 1, index), 0), kScopeCta));
  wait_quiet(bench);
  for (int i = 0; i < 1200; i++)
    port.invalidate(bench.line_at(0x730 + bench.rng.range(0, 1 << 16), static_cast<int>(bench.rng.range(0, kL1.sets - 1)), index));
  bench.run_until([&] { return port.arrivals >= 100; }, 1000, "100 invalidations");
  uint64_t start = bench.cycle, start_arrivals = port.arrivals;
  bench.run_until([&] { return port.arrivals >= 1100; }, 4000, "1100 invalidations");
  double rate = static_cast<double>(port.arrivals - start_arrivals) / static_cast<double>(bench.cycle - start);
  wait_quiet(bench);
  bench.measure("invalidations_sunk_per_cycle", rate, ">=", 1.0);
  bench.measure("invalidation_credit_hold_cycles", port.max_credit_hold, "<=", 8);
}

L1_TEST(l1_perf_acquire) {
  boot(bench);
  tracked_slice(bench);
  std::vector<uint64_t> lines = resident_lines(bench);
  int worst = 0;
  const int deliveries[] = {kDeliverTracked, kDeliverUntracked, kDeliverHinted, kDeliverMixed};
  for (int round = 0; round < 8; round++) {
    bench.slice.delivery = deliveries[round % 4];
    size_t first = static_cast<size_t>(round) * 4, count = round % 2 ? 8 : 48;
    std::vector<uint64_t> some(lines.begin() + static_cast<long>(first),
                               lines.begin() + static_cast<long>(std::min(lines.size(), first + count)));
    warm(bench, some);
    bench.run(5);
    for (int scope : {kScopeGpu, kScopeSystem}) {
      const SmOp& op = run_request(bench, fence_of(round % 3 == 2 ? kAcqRel : kAcquire, scope));
      if (op.req.kind == kAcquire && scope == kScopeGpu) worst = std::max(worst, static_cast<int>(op.first_valid - op.accepted));
      bench.run(3);
    }
  }
  bench.measure("gpu_acquire_latency_cycles", worst, "<=", 8);
}
