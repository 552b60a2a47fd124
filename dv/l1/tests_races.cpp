#include <algorithm>

#include "log.h"
#include "tests.h"

namespace {

uint64_t fresh_line(Bench& bench, int port = -1) {
  return bench.line_at(0x40000 + static_cast<uint64_t>(bench.rng.range(0, 1 << 22)),
                       static_cast<int>(bench.rng.range(0, kL1.sets - 1)), port);
}

// runs an action a number of cycles after the slice accepted a read of the sector
std::shared_ptr<bool> after_read(Bench& bench, uint64_t sector, int delay, std::function<void()> action) {
  auto done = std::make_shared<bool>(false);
  uint64_t since = bench.cycle;
  bench.hooks.push_back([&bench, sector, delay, action, done, since] {
    if (*done) return;
    auto found = bench.read_accepted.find(sector);
    if (found == bench.read_accepted.end() || found->second <= since) return;
    if (bench.cycle < found->second + static_cast<uint64_t>(delay)) return;
    *done = true;
    action();
  });
  return done;
}

uint64_t fills(Bench& bench) {
  uint64_t total = 0;
  for (auto& port : bench.ports) total += port->fills;
  return total;
}

void finish_round(Bench& bench) {
  wait_quiet(bench);
  bench.hooks.clear();
}

}  // namespace

L1_TEST(l1_race_inv_read) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  for (int offset = -2; offset <= 14; offset++) {
    bench.slice.latency_min = bench.slice.latency_max = 10;
    uint64_t line = fresh_line(bench);
    int sector = static_cast<int>(bench.rng.range(0, 3));
    uint64_t sector_address = sector_of(addr_of(line, sector));
    int load = bench.sm.issue(load_of(addr_of(line, sector), offset % 2 ? kScopeGpu : kScopeCta));
    // the invalidation meets the miss from its allocation to its fill, and a second load follows it
    auto queued = std::make_shared<uint64_t>(0);
    auto second = std::make_shared<int>(-1);
    bench.hooks.push_back([&bench, load, offset, line, sector, queued, second] {
      const SmOp& op = bench.sm.ops[load];
      if (!op.accepted) return;
      if (!*queued && bench.cycle >= op.accepted + static_cast<uint64_t>(offset + 2)) {
        *queued = bench.cycle;
        port_of(bench, line).invalidate(line);
      } else if (*queued && *second < 0 && bench.cycle >= *queued + 5) {
        *second = bench.sm.issue(load_of(addr_of(line, sector), kScopeCta));
      }
    });
    uint64_t before = slice_reads(bench);
    bench.run_until([&] { return *second >= 0; }, 200, "the second load");
    finish_round(bench);
    uint64_t reads = slice_reads(bench) - before;
    // a read still outstanding when the invalidation arrived takes no later load
    bool met = offset >= 3 && bench.read_answered[sector_address] > *queued + 1 &&
               bench.sm.ops[static_cast<size_t>(*second)].accepted < bench.read_answered[sector_address];
    if (met && reads != 2)
      ERROR("offset %d: load of %llx behind an invalidation of its line merged into the read the invalidation met "
            "(%llu slice reads)",
            offset, (unsigned long long)addr_of(line, sector), (unsigned long long)reads);
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    expect_reads(bench, load_of(addr_of(line, sector), kScopeCta), 0, "cta load after the second read installed");
  }
}

L1_TEST(l1_race_inv_fill) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  bench.slice.fixed_latency = true;
  bench.slice.fixed = 12;
  for (int delta = -4; delta <= 6; delta++)
    for (int repeat = 0; repeat < 2; repeat++) {
      uint64_t line = fresh_line(bench);
      int sector = static_cast<int>(bench.rng.range(0, 3));
      bench.sm.issue(load_of(addr_of(line, sector), repeat ? kScopeGpu : kScopeCta));
      // the response leaves the slice 12 cycles after its read was accepted
      auto fired = after_read(bench, sector_of(addr_of(line, sector)), 12 + delta - 1,
                              [&bench, line] { port_of(bench, line).invalidate(line); });
      bench.run_until([&] { return *fired; }, 200, "the invalidation");
      finish_round(bench);
      bench.slice.fixed_latency = false;
      expect_reads(bench, load_of(addr_of(line, sector), kScopeCta), 1,
                   "cta load after an invalidation met the fill of its line");
      bench.slice.fixed_latency = true;
    }
}

L1_TEST(l1_race_inv_unheld) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  std::vector<uint64_t> lines;
  for (int port = 0; port < kL1.slice_ports; port++) {
    lines.push_back(fresh_line(bench, port));
    expect_reads(bench, load_of(addr_of(lines.back(), 0)), 1, "load");
  }
  for (int round = 0; round < 20; round++) {
    uint64_t line = lines[static_cast<size_t>(bench.rng.range(0, kL1.slice_ports - 1))];
    SlicePort& port = port_of(bench, line);
    int count = static_cast<int>(bench.rng.range(1, 6));
    for (int i = 0; i < count; i++) port.invalidate(i % 2 ? line : fresh_line(bench, slice_port_of(line)));
    if (round % 3 == 0) bench.sm.issue(load_of(addr_of(line, static_cast<int>(bench.rng.range(0, 3)))));
    wait_invalidations(bench);
    wait_quiet(bench);
  }
}

L1_TEST(l1_race_acquire_fill) {
  boot(bench);
  quiet_slice(bench);
  for (int gap = 0; gap <= 3; gap++)
    for (int scope : {kScopeCta, kScopeGpu, kScopeSystem}) {
      bench.slice.delivery = kDeliverUntracked;
      // a miss ahead of the acquire: its untracked copy goes unless the acquire is cta-scope
      uint64_t line = fresh_line(bench);
      int miss = bench.sm.issue(load_of(addr_of(line, 1)));
      int acquire = issue_behind(bench, miss, gap, fence_of(gap == 3 ? kAcqRel : kAcquire, scope));
      wait_done(bench, acquire);
      finish_round(bench);
      bool kept = resident(bench, addr_of(line, 1));
      if (kept != (scope == kScopeCta))
        ERROR("gap %d: untracked copy of a miss ahead of a %s acquire %s", gap, scope_name(scope),
              kept ? "survived" : "was dropped");

      // a miss behind the acquire installs normally
      uint64_t other = fresh_line(bench);
      acquire = bench.sm.issue(fence_of(kAcquire, scope));
      int behind = issue_behind(bench, acquire, gap, load_of(addr_of(other, 2)));
      wait_done(bench, behind);
      finish_round(bench);
      if (!resident(bench, addr_of(other, 2)))
        ERROR("gap %d: a miss behind a %s acquire did not install", gap, scope_name(scope));
    }
}

L1_TEST(l1_race_own_write_read) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  for (int round = 0; round < 24; round++) {
    bench.slice.latency_min = bench.slice.latency_max = 20;
    uint64_t line = fresh_line(bench);
    int sector = static_cast<int>(bench.rng.range(0, 3));
    int target = round % 2 ? sector : (sector + 1) % 4;
    int gap = 1 + round % 6;
    bool atomic = round % 4 >= 2;
    int load = bench.sm.issue(load_of(addr_of(line, sector), round % 3 == 0 ? kScopeGpu : kScopeCta));
    SmRequest write = atomic ? atomic_of(addr_of(line, target) + 8, kAmoAdd, 1, 0x10001)
                             : store_of(addr_of(line, target), static_cast<uint32_t>(bench.rng.next()), random_sector(bench));
    int own = issue_behind(bench, load, gap, write);
    // a load after the write does not merge into the read it met
    int after = issue_behind(bench, own, 1, load_of(addr_of(line, sector), kScopeCta));
    wait_done(bench, after, 2000);
    finish_round(bench);
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    // the first read met the write and never installs, and the read of the load behind the write does
    expect_reads(bench, load_of(addr_of(line, sector), kScopeCta), 0, "cta load after the read behind an own write");
    expect_reads(bench, load_of(addr_of(line, target), kScopeCta), target == sector ? 0 : 1,
                 "cta load of the written sector");
  }
}

L1_TEST(l1_race_store_copy) {
  boot(bench);
  quiet_slice(bench);
  for (int delivery : {kDeliverTracked, kDeliverUntracked, kDeliverHinted}) {
    bench.slice.delivery = delivery;
    uint64_t line = fresh_line(bench);
    expect_reads(bench, load_of(addr_of(line, 0)), 1, "load");
    expect_reads(bench, load_of(addr_of(line, 1)), 1, "load");
    // a store to an invalid sector of a present line changes nothing
    expect_reads(bench, store_of(addr_of(line, 2), ~0u, random_sector(bench)), 0, "store to an invalid sector");
    expect_reads(bench, load_of(addr_of(line, 1)), 0, "load of another sector after a store to an invalid one");
    expect_reads(bench, load_of(addr_of(line, 2)), 1, "load of the sector after a store to it while invalid");
    expect_reads(bench, store_of(addr_of(line, 0), static_cast<uint32_t>(bench.rng.next()), random_sector(bench)), 0, "store");
    expect_reads(bench, load_of(addr_of(line, 0)), delivery == kDeliverTracked ? 0 : 1, "load after a store to a copy");
    expect_reads(bench, load_of(addr_of(line, 1)), 0, "load of a sector the store did not touch");
  }
}

L1_TEST(l1_race_two_loads) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  for (int round = 0; round < 6; round++) {
    bench.slice.latency_min = bench.slice.latency_max = 30;
    uint64_t line = fresh_line(bench);
    uint64_t before = slice_reads(bench);
    int count = 5 + round % 3;
    for (int i = 0; i < count; i++) bench.sm.issue(load_of(addr_of(line, 3), i % 2 ? kScopeGpu : kScopeCta));
    finish_round(bench);
    uint64_t reads = slice_reads(bench) - before;
    uint64_t expected = static_cast<uint64_t>((count + kL1.merged_loads - 1) / kL1.merged_loads);
    if (reads != expected)
      ERROR("%d loads of one sector while its read was outstanding caused %llu slice reads, expected %llu", count,
            (unsigned long long)reads, (unsigned long long)expected);
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    expect_reads(bench, load_of(addr_of(line, 3), kScopeCta), 0, "load after merged loads");
    before = slice_reads(bench);
    bench.slice.latency_min = bench.slice.latency_max = 30;
    for (int i = 0; i < 3; i++) bench.sm.issue(load_of(addr_of(line, 2), kScopeSystem));
    finish_round(bench);
    if (slice_reads(bench) - before != 3) ERROR("three system-scope loads of one sector caused %llu slice reads",
                                                (unsigned long long)(slice_reads(bench) - before));
  }
}

L1_TEST(l1_race_load_behind_miss) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  for (int gap = 1; gap <= 4; gap++)
    for (int variant = 0; variant < 2; variant++) {
      int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
      std::vector<uint64_t> lines;
      for (int way = 0; way < 4; way++) lines.push_back(bench.line_at(0x1000 + bench.rng.range(0, 1 << 20), set));
      for (uint64_t line : lines) bench.sm.issue(load_of(addr_of(line, 0)));
      finish_round(bench);
      uint64_t line = bench.line_at(0x2000000 + bench.rng.range(0, 1 << 20), set);
      int miss = bench.sm.issue(load_of(addr_of(line, 0)));
      int behind = -1;
      if (variant == 0) {
        // a load of every resident line behind the miss: one of them was just evicted
        behind = issue_behind(bench, miss, gap, load_of(addr_of(lines[0], 1)));
        for (int i = 1; i < 4; i++) issue_behind(bench, behind, 1, load_of(addr_of(lines[static_cast<size_t>(i)], 1)));
      } else {
        behind = issue_behind(bench, miss, gap, load_of(addr_of(line, 1)));
      }
      wait_done(bench, behind);
      finish_round(bench);
      if (variant == 1) {
        // both sectors of the new line share one frame, and an invalidation leaves neither behind
        if (!resident(bench, addr_of(line, 0)) || !resident(bench, addr_of(line, 1)))
          ERROR("gap %d: the two sectors of a line loaded one behind the other are not both resident", gap);
        port_of(bench, line).invalidate(line);
        wait_invalidations(bench);
        if (resident(bench, addr_of(line, 0)) || resident(bench, addr_of(line, 1)))
          ERROR("gap %d: a copy of line %llx survived its invalidation", gap, (unsigned long long)line);
      }
      lines.push_back(line);
      for (uint64_t each : lines)
        for (int sector = 0; sector < 4; sector++) port_of(bench, each).foreign_write(each, sector);
      wait_quiet(bench);
      run_request(bench, fence_of(kAcquire, kScopeGpu));
      for (uint64_t each : lines)
        for (int sector = 0; sector < 2; sector++) bench.sm.issue(load_of(addr_of(each, sector), kScopeCta));
      finish_round(bench);
    }
}

L1_TEST(l1_race_full_set) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  for (int round = 0; round < 4; round++) {
    bench.slice.latency_min = bench.slice.latency_max = 60;
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 5; way++) lines.push_back(bench.line_at(0x3000 + bench.rng.range(0, 1 << 20), set));
    for (uint64_t line : lines) bench.sm.issue(load_of(addr_of(line, round % 4), round % 2 ? kScopeGpu : kScopeCta));
    finish_round(bench);
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    for (int way = 0; way < 4; way++)
      expect_reads(bench, load_of(addr_of(lines[static_cast<size_t>(way)], round % 4)), 0, "load of a line that held a way");
    expect_reads(bench, load_of(addr_of(lines[4], round % 4)), 1, "load of the line that found every way held");
  }
}

L1_TEST(l1_race_hint_expiry) {
  boot(bench);
  quiet_slice(bench);
  bench.strict_fills = true;
  for (auto& port : bench.ports) port->delivery = kDeliverHinted;
  uint64_t control_fills = 0;
  auto advance = [&bench](SlicePort& port, int count) {
    for (int i = 0; i < count; i++) {
      port.epoch++;
      bench.run(1);
    }
  };
  for (int round = 0; round < 15; round++) {
    for (auto& port : bench.ports) port->next_epoch_at = kNever;
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    uint64_t line = bench.line_at(0x4000 + bench.rng.range(0, 1 << 20), set);
    uint64_t sector = sector_of(addr_of(line, 0));
    SlicePort& port = port_of(bench, line);
    int variant = round % 5;
    if (variant == 2) {
      // the response arrives two epochs after its read was performed
      bench.slice.latency_min = bench.slice.latency_max = 30;
      bench.sm.issue(load_of(addr_of(line, 0)));
      auto fired = after_read(bench, sector, 2, [&bench, &port] {
        port.epoch++;
        bench.at(bench.cycle + 2, [&port] { port.epoch++; });
      });
      bench.run_until([&] { return *fired; }, 200, "the first advance");
      bench.run(4);
      finish_round(bench);
    } else if (variant == 3) {
      // the second advance lands within two cycles of the install
      bench.slice.fixed_latency = true;
      bench.slice.fixed = 20;
      int delta = static_cast<int>(bench.rng.range(-2, 2));
      bench.sm.issue(load_of(addr_of(line, 0)));
      auto fired = after_read(bench, sector, 2, [&bench, &port, delta] {
        port.epoch++;
        bench.at(bench.cycle + static_cast<uint64_t>(18 + delta), [&port] { port.epoch++; });
      });
      bench.run_until([&] { return *fired; }, 200, "the first advance");
      bench.run(24);
      finish_round(bench);
      bench.slice.fixed_latency = false;
    } else {
      expect_reads(bench, load_of(addr_of(line, 0)), 1, "load");
      if (variant == 1) advance(port, 2);
      // the advances of another slice port leave the hint alone
      if (variant == 4) advance(*bench.ports[static_cast<size_t>((slice_port_of(line) + 1) % kL1.slice_ports)], 3);
    }
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    bool expired = variant != 0 && variant != 4;
    expect_reads(bench, load_of(addr_of(line, 0), kScopeCta), 0, "cta load of a hinted or expired copy");
    // four new lines of the set evict the old one
    uint64_t before = bench.fills_of[sector];
    for (int way = 0; way < 4; way++)
      bench.sm.issue(load_of(addr_of(bench.line_at(0x5000 + bench.rng.range(0, 1 << 20), set), 1)));
    finish_round(bench);
    uint64_t sent = bench.fills_of[sector] - before;
    if (!expired) control_fills += sent;
    if (variant == 4 && !sent)
      ERROR("round %d: no victim fill of %llx after three advances of another port's epoch", round,
            (unsigned long long)sector);
    if (expired && sent) ERROR("round %d: a victim fill of %llx after its hint expired", round, (unsigned long long)sector);
    if (variant == 1) {
      run_request(bench, fence_of(kAcquire, kScopeGpu));
      expect_reads(bench, load_of(addr_of(line, 0), kScopeCta), 1, "cta load after an acquire dropped an expired hint");
    }
  }
  if (!control_fills) ERROR("no victim fill for a hinted sector evicted before its hint expired");
}

L1_TEST(l1_race_fill_store) {
  boot(bench);
  quiet_slice(bench);
  int held_port = 0;
  int miss_port = kL1.slice_ports - 1;
  for (int round = 0; round < 8; round++) {
    bench.ports[static_cast<size_t>(held_port)]->delivery = kDeliverHinted;
    bench.ports[static_cast<size_t>(miss_port)]->delivery = kDeliverTracked;
    SlicePort& held = *bench.ports[static_cast<size_t>(held_port)];
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 4; way++) lines.push_back(bench.line_at(0x6000 + bench.rng.range(0, 1 << 20), set, held_port));
    for (uint64_t line : lines) bench.sm.issue(load_of(addr_of(line, round % 4)));
    finish_round(bench);
    held.hold_ready = round % 2 == 0;
    run_request(bench, load_of(addr_of(bench.line_at(0x7000 + bench.rng.range(0, 1 << 20), set, miss_port), 0)));
    // stores to every hinted sector, from this sm and from another, racing the fill
    for (uint64_t line : lines) {
      if (round % 4 < 2)
        bench.sm.issue(store_of(addr_of(line, round % 4), static_cast<uint32_t>(bench.rng.next()), random_sector(bench)));
      else
        held.foreign_write(line, round % 4);
    }
    bench.run(static_cast<uint64_t>(bench.rng.range(0, 6)));
    held.hold_ready = false;
    finish_round(bench);
    run_request(bench, fence_of(kAcquire, kScopeGpu));
    for (uint64_t line : lines) bench.sm.issue(load_of(addr_of(line, round % 4), kScopeCta));
    finish_round(bench);
  }
}

L1_TEST(l1_race_fill_inv_load) {
  boot(bench);
  quiet_slice(bench);
  int held_port = 0;
  int miss_port = kL1.slice_ports - 1;
  bench.ports[static_cast<size_t>(held_port)]->delivery = kDeliverHinted;
  bench.ports[static_cast<size_t>(miss_port)]->delivery = kDeliverTracked;
  SlicePort& held = *bench.ports[static_cast<size_t>(held_port)];
  for (int round = 0; round < 9; round++) {
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 4; way++) lines.push_back(bench.line_at(0x8000 + bench.rng.range(0, 1 << 20), set, held_port));
    for (uint64_t line : lines) bench.sm.issue(load_of(addr_of(line, 2)));
    finish_round(bench);
    int variant = round % 3;
    auto line_fills = [&] {
      uint64_t total = 0;
      for (uint64_t line : lines) total += bench.fills_of[sector_of(addr_of(line, 2))];
      return total;
    };
    uint64_t before = line_fills();
    if (variant == 2) {
      // invalidated first: a sector dropped by an invalidation is never handed back
      bench.strict_fills = true;
      for (uint64_t line : lines) held.invalidate(line);
      wait_invalidations(bench);
      for (int way = 0; way < 4; way++)
        bench.sm.issue(load_of(addr_of(bench.line_at(0x9000 + bench.rng.range(0, 1 << 20), set, miss_port), 0)));
      finish_round(bench);
      if (line_fills() != before)
        ERROR("%llu victim fills of sectors dropped by an invalidation", (unsigned long long)(line_fills() - before));
      bench.strict_fills = false;
      continue;
    }
    // a fill in the buffer, then an invalidation or a load of its line
    held.hold_ready = true;
    run_request(bench, load_of(addr_of(bench.line_at(0x9000 + bench.rng.range(0, 1 << 20), set, miss_port), 0)));
    for (uint64_t line : lines) {
      if (variant == 0)
        held.invalidate(line);
      else
        bench.sm.issue(load_of(addr_of(line, 2), kScopeGpu));
    }
    bench.run(12);
    held.hold_ready = false;
    finish_round(bench);
    if (line_fills() == before) ERROR("a victim fill in the buffer was not sent after %s of its line",
                                      variant == 0 ? "an invalidation" : "a load");
  }
}

L1_TEST(l1_race_fill_full) {
  boot(bench);
  quiet_slice(bench);
  int held_port = 0;
  int miss_port = kL1.slice_ports - 1;
  bench.ports[static_cast<size_t>(held_port)]->delivery = kDeliverHinted;
  bench.ports[static_cast<size_t>(miss_port)]->delivery = kDeliverTracked;
  SlicePort& held = *bench.ports[static_cast<size_t>(held_port)];
  for (int round = 0; round < 3; round++) {
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 4; way++) lines.push_back(bench.line_at(0xa000 + bench.rng.range(0, 1 << 20), set, held_port));
    for (uint64_t line : lines) warm(bench, {line});
    uint64_t before = fills(bench);
    held.hold_ready = true;
    // three evictions of lines with four hinted sectors each, while the buffer cannot drain
    for (int miss = 0; miss < 3; miss++)
      run_request(bench, load_of(addr_of(bench.line_at(0xb000 + bench.rng.range(0, 1 << 20), set, miss_port), miss)));
    bench.run(20);
    held.hold_ready = false;
    finish_round(bench);
    uint64_t sent = fills(bench) - before;
    if (sent == 0 || sent > static_cast<uint64_t>(kL1.victim_entries))
      ERROR("%llu victim fills from evictions of 12 hinted sectors while the buffer of %d could not drain",
            (unsigned long long)sent, kL1.victim_entries);
  }
}

L1_TEST(l1_race_read_error) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  for (int round = 0; round < 6; round++) {
    uint64_t line = fresh_line(bench);
    bench.slice.read_error = 1.0;
    bench.slice.latency_min = bench.slice.latency_max = 20;
    std::vector<int> loads;
    for (int i = 0; i < 3; i++) loads.push_back(bench.sm.issue(load_of(addr_of(line, round % 4), i == 1 ? kScopeGpu : kScopeCta)));
    finish_round(bench);
    for (int id : loads)
      if (bench.sm.ops[id].status != kStatusBusError)
        ERROR("load tag %d of a failed read answered %s", bench.sm.ops[id].req.tag, status_name(bench.sm.ops[id].status));
    bench.slice.read_error = 0.0;
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    expect_reads(bench, load_of(addr_of(line, round % 4)), 1, "load after a failed read, which installs nothing");
  }
}

L1_TEST(l1_race_port_backpressure) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  int held_index = static_cast<int>(bench.rng.range(0, kL1.slice_ports - 1));
  int other_index = (held_index + 1) % kL1.slice_ports;
  SlicePort& held = *bench.ports[static_cast<size_t>(held_index)];
  std::vector<uint64_t> others;
  for (int i = 0; i < 8; i++) others.push_back(fresh_line(bench, other_index));
  uint64_t held_line = fresh_line(bench, held_index);
  expect_reads(bench, load_of(addr_of(held_line, 0)), 1, "load");
  for (int round = 0; round < 3; round++) {
    held.hold_ready = true;
    uint64_t responses = bench.sm.responses, acks = held.acks;
    for (int i = 0; i < 40; i++) bench.sm.issue(load_of(addr_of(others[static_cast<size_t>(i % 8)], i % 4)));
    for (int i = 0; i < 6; i++) held.invalidate(fresh_line(bench, held_index));
    bench.run(200);
    if (bench.sm.responses - responses < 40)
      ERROR("only %llu of 40 loads of another port answered while one port was not ready",
            (unsigned long long)(bench.sm.responses - responses));
    if (held.acks - acks < 6) ERROR("invalidations of a port without ready not acknowledged");
    // a miss of the held port waits, with the requests behind it
    int stuck = bench.sm.issue(load_of(addr_of(fresh_line(bench, held_index), 1)));
    bench.sm.issue(load_of(addr_of(others[0], 0)));
    bench.run(100);
    if (bench.sm.ops[stuck].done) ERROR("a miss was answered while its slice port was not ready");
    held.hold_ready = false;
    finish_round(bench);
  }
}

L1_TEST(l1_race_merge_after_response) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  std::vector<uint64_t> resident_lines;
  for (int i = 0; i < 32; i++) resident_lines.push_back(fresh_line(bench));
  warm(bench, resident_lines);
  bench.slice.fixed_latency = true;
  bench.slice.fixed = 12;
  for (int variant = 0; variant < 5; variant++)
    for (int after = -3; after <= 4; after++)
      for (int fail = 0; fail < 2; fail++) {
        uint64_t line = fresh_line(bench, 0);
        uint64_t sector = sector_of(addr_of(line, 1));
        bench.slice.read_error = fail ? 1.0 : 0.0;
        bench.slice.delivery = variant == 4 ? kDeliverUntracked : kDeliverTracked;
        bench.sm.issue(load_of(addr_of(line, 1), variant == 4 ? kScopeCta : kScopeGpu));
        // other fills arrive with the first, or the sm holds its responses around it
        if (variant == 1)
          for (int port = 1; port < kL1.slice_ports; port++) bench.sm.issue(load_of(addr_of(fresh_line(bench, port), 0)));
        auto second = std::make_shared<int>(-1);
        int scope = variant == 4 ? kScopeGpu : kScopeCta;
        after_read(bench, sector, 11 + after, [&bench, line, second, scope] {
          bench.slice.read_error = 0.0;
          *second = bench.sm.issue(load_of(addr_of(line, 1), scope));
        });
        // a gpu-scope load behind a cta-scope load whose untracked answer waits at a held response port
        if (variant == 4) {
          after_read(bench, sector, 8, [&bench, line] {
            bench.sm.hold_rsp = true;
            port_of(bench, line).foreign_write(line, 1);
          });
          after_read(bench, sector, 40, [&bench] { bench.sm.hold_rsp = false; });
        }
        if (variant == 2) {
          after_read(bench, sector, 9, [&bench] { bench.sm.hold_rsp = true; });
          after_read(bench, sector, 18, [&bench] { bench.sm.hold_rsp = false; });
        }
        // hits to the bank of the sector, so that fills ahead of the response wait for it
        if (variant == 3) {
          bench.sm.issue(load_of(addr_of(fresh_line(bench, 0), 1)));
          bench.sm.lines = resident_lines;
          bench.sm.settings = SmSettings();
          bench.sm.settings.load_gpu = bench.sm.settings.load_system = bench.sm.settings.store = 0;
          bench.sm.settings.atomic = bench.sm.settings.acquire = bench.sm.settings.release = 0;
          bench.sm.settings.acq_rel = bench.sm.settings.reserved = bench.sm.settings.bad_atomic = 0;
          bench.sm.settings.rate = 1.0;
          bench.sm.settings.rsp_ready = 1.0;
          bench.sm.settings.only_sector = 1;
          bench.sm.traffic = true;
        }
        bench.run_until([&] { return *second >= 0; }, 200, "the second load");
        bench.run(40);
        bench.sm.traffic = false;
        finish_round(bench);
        bench.sm.hold_rsp = false;
        bench.slice.read_error = 0.0;
      }
}

L1_TEST(l1_race_reads_out_of_order) {
  boot(bench);
  quiet_slice(bench);
  for (int round = 0; round < 6; round++) {
    uint64_t line = fresh_line(bench);
    int sector_index = round % 4;
    uint64_t sector = sector_of(addr_of(line, sector_index));
    bench.slice.delivery = kDeliverUntracked;
    bench.slice.latency_min = bench.slice.latency_max = 40 + round;
    // four loads share the first read, the fifth sends a newer read that returns first
    for (int i = 0; i < kL1.merged_loads; i++) bench.sm.issue(load_of(addr_of(line, sector_index), kScopeGpu));
    auto fired = after_read(bench, sector, 1, [&bench, line, sector_index] {
      port_of(bench, line).foreign_write(line, sector_index);
      bench.slice.delivery = kDeliverTracked;
      bench.slice.latency_min = bench.slice.latency_max = 5;
      bench.sm.issue(load_of(addr_of(line, sector_index), kScopeGpu));
    });
    bench.run_until([&] { return *fired; }, 200, "the first read");
    finish_round(bench);
    // the newer read's tracked copy stays, whatever the older response brought afterwards
    expect_reads(bench, load_of(addr_of(line, sector_index), kScopeGpu), 0, "gpu load after reads answered out of order");
  }
}
