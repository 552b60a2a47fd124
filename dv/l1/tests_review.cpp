#include <algorithm>

#include "log.h"
#include "tests.h"

namespace {

// four lines of one set, touched so that the first of the rotation is the least recent
std::vector<uint64_t> fill_set(Bench& bench, int set, int rotation, int port = -1) {
  std::vector<uint64_t> lines;
  for (int way = 0; way < 4; way++) lines.push_back(bench.line_at(0x100 + bench.rng.range(0, 1 << 20), set, port));
  for (uint64_t line : lines) bench.sm.issue(load_of(addr_of(line, 0)));
  wait_quiet(bench);
  for (int i = 0; i < 4; i++) bench.sm.issue(load_of(addr_of(lines[static_cast<size_t>((rotation + i) % 4)], 0)));
  wait_quiet(bench);
  return lines;
}

// other writers make every copy of the lines stale, so the checks after an acquire see any copy that stayed
void make_stale_and_check(Bench& bench, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines)
    for (int sector = 0; sector < 4; sector++) port_of(bench, line).foreign_write(line, sector);
  wait_quiet(bench);
  run_request(bench, fence_of(kAcquire, kScopeGpu));
  for (uint64_t line : lines)
    for (int sector = 0; sector < 4; sector++) {
      bench.sm.issue(load_of(addr_of(line, sector), kScopeCta));
      bench.sm.issue(load_of(addr_of(line, sector), kScopeGpu));
    }
  wait_quiet(bench);
}

}  // namespace

L1_TEST(l1_review_stale_tag) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  int evicted_as_predicted = 0;
  for (int rotation = 0; rotation < 8; rotation++) {
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines = fill_set(bench, set, rotation % 4);
    uint64_t victim = lines[static_cast<size_t>(rotation % 4)];
    uint64_t line = bench.line_at(0x900000 + bench.rng.range(0, 1 << 20), set);

    // a load of the evicted line two cycles behind the miss that evicts it
    int miss = bench.sm.issue(load_of(addr_of(line, 0)));
    int behind = issue_behind(bench, miss, 2, load_of(addr_of(victim, 1 + rotation % 3)));
    wait_done(bench, behind);
    wait_quiet(bench);
    bench.hooks.clear();
    int gap = static_cast<int>(bench.sm.ops[behind].accepted - bench.sm.ops[miss].accepted);
    if (gap != 2) INFO("load of the victim accepted %d cycles behind the miss", gap);
    if (!resident(bench, addr_of(victim, 0))) evicted_as_predicted++;
    make_stale_and_check(bench, {line, victim});
  }
  INFO("%d of 8 rotations evicted the least recently used line", evicted_as_predicted);

  // a load of the other sector of a line two cycles behind the miss that allocates it
  for (int round = 0; round < 6; round++) {
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines = fill_set(bench, set, round % 4);
    uint64_t line = bench.line_at(0xa00000 + bench.rng.range(0, 1 << 20), set);
    int miss = bench.sm.issue(load_of(addr_of(line, round % 4)));
    int behind = issue_behind(bench, miss, 2, load_of(addr_of(line, (round + 1) % 4), round % 2 ? kScopeGpu : kScopeCta));
    wait_done(bench, behind);
    wait_quiet(bench);
    bench.hooks.clear();
    lines.push_back(line);
    make_stale_and_check(bench, lines);
  }

  // a store and an acquire one cycle behind a miss of their line
  for (int round = 0; round < 6; round++) {
    bench.slice.delivery = round % 2 ? kDeliverUntracked : kDeliverTracked;
    uint64_t line = bench.line_at(0xb00000 + bench.rng.range(0, 1 << 20), static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
    int miss = bench.sm.issue(load_of(addr_of(line, round % 4)));
    int store = issue_behind(bench, miss, 1,
                             store_of(addr_of(line, (round + round / 2) % 4), static_cast<uint32_t>(bench.rng.next()),
                                      random_sector(bench), kScopeGpu));
    wait_done(bench, store);
    wait_quiet(bench);
    bench.hooks.clear();
    for (int sector = 0; sector < 4; sector++) {
      bench.sm.issue(load_of(addr_of(line, sector), kScopeCta));
      bench.sm.issue(load_of(addr_of(line, sector), kScopeGpu));
    }
    wait_quiet(bench);

    uint64_t other = bench.line_at(0xc00000 + bench.rng.range(0, 1 << 20), static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
    miss = bench.sm.issue(load_of(addr_of(other, 0)));
    int acquire = issue_behind(bench, miss, 1, fence_of(kAcquire, kScopeGpu));
    wait_done(bench, acquire);
    wait_quiet(bench);
    bench.hooks.clear();
    bool kept = resident(bench, addr_of(other, 0));
    if (kept && bench.slice.delivery == kDeliverUntracked)
      ERROR("an untracked copy of %llx installed by a miss one cycle ahead of a gpu acquire survived it",
            (unsigned long long)other);
    if (!kept && bench.slice.delivery == kDeliverTracked)
      ERROR("a tracked copy of %llx did not survive a gpu acquire one cycle behind its miss", (unsigned long long)other);
  }
}

L1_TEST(l1_review_victim_epoch) {
  boot(bench);
  quiet_slice(bench);
  int held_port = 0;
  int miss_port = kL1.slice_ports - 1;
  bench.ports[static_cast<size_t>(held_port)]->delivery = kDeliverHinted;
  bench.ports[static_cast<size_t>(miss_port)]->delivery = kDeliverTracked;
  uint64_t fills_checked = 0;
  for (int round = 0; round < 3; round++) {
    SlicePort& held = *bench.ports[static_cast<size_t>(held_port)];
    for (auto& port : bench.ports) port->next_epoch_at = kNever;
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 4; way++) lines.push_back(bench.line_at(0x200 + bench.rng.range(0, 1 << 20), set, held_port));
    for (uint64_t line : lines)
      for (int sector = 0; sector < 4; sector++) bench.sm.issue(load_of(addr_of(line, sector)));
    wait_quiet(bench);
    uint64_t epoch = held.epoch;

    // the miss evicts a hinted line whose fills cannot leave
    held.hold_ready = true;
    uint64_t fills_before = held.fills;
    uint64_t line = bench.line_at(0xd00000 + bench.rng.range(0, 1 << 20), set, miss_port);
    run_request(bench, load_of(addr_of(line, 0)));
    bench.run(20);

    // four epoch advances, with another sm storing to every sector of the lines after the first
    bench.slice.epoch_cycles = 25;
    held.next_epoch_at = bench.cycle + 1;
    bench.run(10);
    for (uint64_t victim : lines)
      for (int sector = 0; sector < 4; sector++) held.foreign_write(victim, sector);
    bench.run_until([&] { return held.epoch >= epoch + 4; }, 400, "four epoch advances");
    uint64_t kept_before = held.fills_kept;
    held.hold_ready = false;
    wait_quiet(bench);
    uint64_t fills = held.fills - fills_before;
    fills_checked += fills;
    INFO("round %d: %llu victim fills sent after %llu epoch advances", round, (unsigned long long)fills,
         (unsigned long long)(held.epoch - epoch));
    // the evicted line held four hinted sectors and the buffer was empty, so all four are kept and sent
    if (fills != static_cast<uint64_t>(kL1.victim_entries))
      ERROR("%llu victim fills left the buffer after the eviction of a line with four hinted sectors",
            (unsigned long long)fills);
    if (held.fills_kept != kept_before) ERROR("the slice kept a victim fill that waited four epoch advances");
    bench.slice.epoch_cycles = 4096;

    // every sector reads the other sm's data after an acquire
    run_request(bench, fence_of(kAcquire, kScopeGpu));
    for (uint64_t victim : lines)
      for (int sector = 0; sector < 4; sector++) bench.sm.issue(load_of(addr_of(victim, sector), kScopeCta));
    wait_quiet(bench);
  }
  bench.report("victim_fills_held_across_four_epochs", static_cast<double>(fills_checked));
}

L1_TEST(l1_review_failed_store) {
  boot(bench);
  quiet_slice(bench);
  for (int round = 0; round < 6; round++) {
    int delivery = round % 3 == 0 ? kDeliverUntracked : (round % 3 == 1 ? kDeliverHinted : kDeliverTracked);
    bench.slice.delivery = delivery;
    uint64_t line = bench.line_at(0x300 + bench.rng.range(0, 1 << 20), static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
    int sector = round % 4;
    run_request(bench, load_of(addr_of(line, sector)));
    wait_quiet(bench);

    // the store's slice fill fails, so the store is not performed
    bench.slice.write_error = 1.0;
    int store = bench.sm.issue(store_of(addr_of(line, sector), ~0u, random_sector(bench), round % 2 ? kScopeGpu : kScopeCta));
    bench.sm.issue(load_of(addr_of(line, sector), kScopeCta));
    wait_done(bench, store);
    bench.slice.write_error = 0.0;
    if (bench.sm.ops[store].status != kStatusBusError)
      ERROR("store whose slice fill failed answered %s", status_name(bench.sm.ops[store].status));
    wait_quiet(bench);
    for (int scope : {kScopeCta, kScopeGpu, kScopeSystem, kScopeCta}) bench.sm.issue(load_of(addr_of(line, sector), scope));
    wait_quiet(bench);
  }
}

L1_TEST(l1_review_inv_burst) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  // resident lines on every port for the sm's hits, and other lines for the invalidations
  std::vector<uint64_t> hits;
  for (int port = 0; port < kL1.slice_ports; port++)
    for (int i = 0; i < 4; i++) hits.push_back(bench.line_at(0x400 + bench.rng.range(0, 1 << 16), (port * 4 + i) % kL1.sets, port));
  warm(bench, hits);
  int n = 8 * kL1.slice_ports;
  int worst = 0, worst_margin = -1000;
  uint64_t fewest_requests = ~uint64_t{0};
  bench.sm.lines = hits;
  bench.sm.settings = SmSettings();
  bench.sm.settings.load_gpu = bench.sm.settings.load_system = bench.sm.settings.store = bench.sm.settings.atomic = 0;
  bench.sm.settings.acquire = bench.sm.settings.release = bench.sm.settings.acq_rel = 0;
  bench.sm.settings.reserved = bench.sm.settings.bad_atomic = 0;
  bench.sm.settings.rate = 1.0;
  bench.sm.settings.rsp_ready = 1.0;
  bench.sm.traffic = true;
  bench.run(50);
  for (int burst = 0; burst < 6; burst++) {
    for (int port = 0; port < kL1.slice_ports; port++)
      for (int i = 0; i < 8; i++)
        bench.ports[static_cast<size_t>(port)]->invalidate(
            bench.line_at(0x800000 + bench.rng.range(0, 1 << 20), static_cast<int>(bench.rng.range(0, kL1.sets - 1)), port));
    uint64_t accepted_before = 0, last_arrival = 0, last_ack = 0;
    bench.run_until(
        [&] {
          for (auto& port : bench.ports)
            if (!port->inv_queue.empty()) return false;
          return true;
        },
        100, "the burst to arrive");
    for (auto& port : bench.ports) last_arrival = std::max(last_arrival, port->arrival_cycles.empty() ? 0 : port->arrival_cycles.back());
    accepted_before = bench.sm.accepted_count;
    uint64_t accepted_at_arrival = 0;
    bench.run_until(
        [&] {
          for (auto& port : bench.ports)
            if (!port->sent_jobs.empty()) return false;
          return true;
        },
        200, "the burst to be acknowledged");
    for (auto& port : bench.ports) last_ack = std::max(last_ack, port->last_ack);
    accepted_at_arrival = bench.sm.accepted_count - accepted_before;
    int latency = static_cast<int>(last_ack - (last_arrival + 1));
    worst = std::max(worst, latency);
    worst_margin = std::max(worst_margin, latency - (4 + n + n / 8));
    fewest_requests = std::min(fewest_requests, accepted_at_arrival);
    bench.run(static_cast<uint64_t>(bench.rng.range(20, 60)));
  }
  bench.sm.traffic = false;
  uint64_t reads = slice_reads(bench);
  wait_quiet(bench);
  bench.measure("invalidation_burst_last_ack_cycles", worst, "<=", 4 + n + n / 8);
  bench.measure("invalidation_burst_sm_requests", static_cast<double>(fewest_requests), ">=", n / 8);
  if (slice_reads(bench) != reads) INFO("hits stream caused %llu reads", (unsigned long long)(slice_reads(bench) - reads));
}
