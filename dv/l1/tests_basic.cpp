#include "log.h"
#include "tests.h"

L1_TEST(l1_basic_load) {
  boot(bench);
  quiet_slice(bench);
  const int deliveries[] = {kDeliverTracked, kDeliverUntracked, kDeliverHinted};
  std::vector<uint64_t> lines = bench.line_pool(3, 1, 5);
  for (int i = 0; i < 3; i++) {
    bench.slice.delivery = deliveries[i];
    uint64_t line = lines[i];
    expect_reads(bench, load_of(addr_of(line, 0), kScopeCta), 1, "cta load of an absent sector");
    expect_reads(bench, load_of(addr_of(line, 0), kScopeCta), 0, "cta load of a valid copy");
    expect_reads(bench, load_of(addr_of(line, 0), kScopeGpu), deliveries[i] == kDeliverTracked ? 0 : 1,
                 "gpu load, hits only a tracked copy");
    expect_reads(bench, load_of(addr_of(line, 0), kScopeSystem), 1, "system load");
    expect_reads(bench, load_of(addr_of(line, 1), kScopeSystem), 1, "system load of an absent sector");
    expect_reads(bench, load_of(addr_of(line, 1), kScopeCta), 1, "cta load after a system load, which never installs");
    expect_reads(bench, load_of(addr_of(line, 2), kScopeGpu), 1, "gpu load of an absent sector");
    expect_reads(bench, load_of(addr_of(line, 2) + 7, kScopeCta), 0, "cta load with a byte offset");
  }
}

L1_TEST(l1_basic_store) {
  boot(bench);
  quiet_slice(bench);
  std::vector<uint64_t> lines = bench.line_pool(6, 1, 9);
  int scope = 0;
  for (int delivery : {kDeliverTracked, kDeliverUntracked, kDeliverHinted}) {
    bench.slice.delivery = delivery;
    uint64_t line = lines[static_cast<size_t>(delivery)];
    for (int sector = 0; sector < 3; sector++) {
      expect_reads(bench, load_of(addr_of(line, sector)), 1, "first load");
      uint32_t mask = sector == 2 ? 0u : static_cast<uint32_t>(bench.rng.next());
      expect_reads(bench, store_of(addr_of(line, sector), mask, random_sector(bench), scope), 0, "store");
      scope = (scope + 1) % 3;
      expect_reads(bench, load_of(addr_of(line, sector)), delivery == kDeliverTracked ? 0 : 1,
                   "cta load after a store, which updates a tracked copy and drops any other");
    }
  }
  bench.slice.delivery = kDeliverTracked;
  expect_reads(bench, store_of(addr_of(lines[4], 0), ~0u, random_sector(bench), kScopeGpu), 0, "store to an absent line");
  expect_reads(bench, load_of(addr_of(lines[4], 0)), 1, "load after a store that allocated nothing");
  for (int round = 0; round < 8; round++) {
    int sector = static_cast<int>(bench.rng.range(0, 3));
    bench.sm.issue(store_of(addr_of(lines[5], sector), static_cast<uint32_t>(bench.rng.next()), random_sector(bench),
                            static_cast<int>(bench.rng.range(0, 2))));
    bench.sm.issue(load_of(addr_of(lines[5], sector), static_cast<int>(bench.rng.range(0, 2))));
  }
  wait_quiet(bench);
}

L1_TEST(l1_basic_atomic) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  std::vector<uint64_t> lines = bench.line_pool(4, 2, 17);
  int index = 0;
  for (int op = kAmoAdd; op <= kAmoFadd; op++)
    for (int size = 0; size < 2; size++)
      for (int scope = 0; scope < 3; scope++) {
        if (op == kAmoFadd && (size == 1 || scope == kScopeSystem)) continue;
        uint64_t line = lines[static_cast<size_t>(index++ % lines.size())];
        int bytes = size ? 8 : 4;
        uint64_t addr = addr_of(line, index % 4) + static_cast<uint64_t>(bench.rng.range(0, 32 / bytes - 1) * bytes);
        uint64_t operand = bench.rng.next();
        if (bench.rng.chance(0.3)) operand = ~uint64_t{0} - (operand & 0xff);
        if (op == kAmoFadd) operand = bench.rng.chance(0.5) ? 0x3fc00000u : 0x80000001u;
        uint64_t compare = bench.rng.next();
        bool check_drop = index % 3 == 0;
        if (check_drop) run_request(bench, load_of(addr & ~uint64_t{31}));
        if (op == kAmoCas && index % 2) {
          // a cas that matches the value now in the slice
          const Sector& image = bench.memory.sector(sector_of(addr)).versions.back().image;
          compare = sector_word(image, static_cast<int>(addr & 31), bytes);
        }
        expect_reads(bench, atomic_of(addr, op, size, operand, compare, scope), 0, "atomic");
        if (check_drop) expect_reads(bench, load_of(addr & ~uint64_t{31}), 1, "load after an atomic, which drops the copy");
      }
  // a same-address stream, as the slice performs it in order
  uint64_t addr = addr_of(lines[0], 1);
  for (int i = 0; i < 24; i++) bench.sm.issue(atomic_of(addr, i % 3 == 0 ? kAmoFadd : kAmoAdd, 0, 0x3f800000u + i));
  wait_quiet(bench);
}

L1_TEST(l1_basic_fence) {
  boot(bench);
  quiet_slice(bench);
  std::vector<uint64_t> lines = bench.line_pool(4, 1, 21);
  auto& port_a = port_of(bench, lines[0]);

  // an untracked copy survives a cta acquire and goes at a gpu acquire
  bench.slice.delivery = kDeliverUntracked;
  expect_reads(bench, load_of(addr_of(lines[0], 0)), 1, "load");
  port_a.foreign_write(lines[0], 0);
  expect_reads(bench, load_of(addr_of(lines[0], 0)), 0, "cta load of an untracked copy");
  expect_reads(bench, fence_of(kAcquire, kScopeCta), 0, "cta acquire");
  expect_reads(bench, load_of(addr_of(lines[0], 0)), 0, "cta load after a cta acquire");
  expect_reads(bench, fence_of(kAcquire, kScopeGpu), 0, "gpu acquire");
  expect_reads(bench, load_of(addr_of(lines[0], 0)), 1, "cta load after a gpu acquire dropped the untracked copy");

  // a tracked copy survives, a hinted one does not
  bench.slice.delivery = kDeliverTracked;
  expect_reads(bench, load_of(addr_of(lines[1], 0)), 1, "load");
  expect_reads(bench, fence_of(kAcquire, kScopeSystem), 0, "system acquire");
  expect_reads(bench, load_of(addr_of(lines[1], 0)), 0, "cta load of a tracked copy after an acquire");
  bench.slice.delivery = kDeliverHinted;
  expect_reads(bench, load_of(addr_of(lines[2], 0)), 1, "load");
  expect_reads(bench, fence_of(kAcqRel, kScopeGpu), 0, "gpu acquire-release");
  expect_reads(bench, load_of(addr_of(lines[2], 0)), 1, "cta load after an acquire dropped the hinted copy");

  // every fence kind and scope, behind slow accesses that it must wait for
  bench.slice.latency_min = 30;
  bench.slice.latency_max = 60;
  bench.slice.delivery = kDeliverMixed;
  for (int kind : {kAcquire, kRelease, kAcqRel})
    for (int scope = 0; scope < 3; scope++) {
      bench.sm.issue(load_of(addr_of(lines[3], static_cast<int>(bench.rng.range(0, 3))), kScopeSystem));
      bench.sm.issue(store_of(addr_of(lines[3], 1), 0xffu, random_sector(bench), kScopeGpu));
      bench.sm.issue(atomic_of(addr_of(lines[3], 2), kAmoAdd, 0, 1));
      bench.sm.issue(fence_of(kind, scope));
      bench.sm.issue(load_of(addr_of(lines[3], 0), kScopeGpu));
    }
  wait_quiet(bench);
}

L1_TEST(l1_bad_request) {
  boot(bench);
  quiet_slice(bench);
  std::vector<uint64_t> lines = bench.line_pool(2, 1, 3);
  uint64_t base = addr_of(lines[0], 1);
  expect_reads(bench, load_of(base, kScopeCta), 1, "load");
  std::vector<SmRequest> requests;
  requests.push_back(load_of(base, kScopeRsvd));
  requests.push_back(store_of(base, ~0u, random_sector(bench), kScopeRsvd));
  requests.push_back(atomic_of(base, kAmoAdd, 0, 1, 0, kScopeRsvd));
  for (int kind : {kAcquire, kRelease, kAcqRel}) requests.push_back(fence_of(kind, kScopeRsvd));
  for (int kind : {6, 7}) {
    SmRequest request = load_of(base);
    request.kind = kind;
    requests.push_back(request);
  }
  requests.push_back(atomic_of(base + 2, kAmoAdd, 0, 1));
  requests.push_back(atomic_of(base + 4, kAmoAdd, 1, 1));
  requests.push_back(atomic_of(base + 9, kAmoCas, 1, 1));
  for (auto& request : requests) expect_reads(bench, request, 0, "bad request");
  // a bad request changes no state, so the copy is still hit
  expect_reads(bench, load_of(base, kScopeCta), 0, "load after bad requests");
  // faults that only the slice finds are sent, and the copy is dropped
  expect_reads(bench, atomic_of(base, 12, 0, 1), 0, "atomic with a reserved operation");
  expect_reads(bench, load_of(base, kScopeCta), 1, "load after an atomic with a reserved operation");
  expect_reads(bench, atomic_of(base + 8, kAmoFadd, 1, 1), 0, "64-bit fadd");
  expect_reads(bench, atomic_of(base + 4, kAmoFadd, 0, 1, 0, kScopeSystem), 0, "system-scope fadd");
  // bad requests neither wait for nor block the requests around them
  expect_reads(bench, load_of(addr_of(lines[1], 2), kScopeCta), 1, "load");
  bench.slice.latency_min = bench.slice.latency_max = 80;
  int slow = bench.sm.issue(load_of(addr_of(lines[1], 0), kScopeSystem));
  int bad = bench.sm.issue(fence_of(kRelease, kScopeRsvd));
  int hit = bench.sm.issue(load_of(addr_of(lines[1], 2), kScopeCta));
  wait_quiet(bench);
  const auto& ops = bench.sm.ops;
  if (ops[bad].responded > ops[slow].responded)
    ERROR("a bad release was answered @%llu, after the load ahead of it @%llu", (unsigned long long)ops[bad].responded,
          (unsigned long long)ops[slow].responded);
  if (ops[hit].accepted > ops[slow].responded)
    ERROR("a load behind a bad release was accepted @%llu, after the load ahead of both was answered @%llu",
          (unsigned long long)ops[hit].accepted, (unsigned long long)ops[slow].responded);
}

L1_TEST(l1_invalidation_basic) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  std::vector<uint64_t> lines = bench.line_pool(3, 1, 40);
  for (int sector = 0; sector < 4; sector++) expect_reads(bench, load_of(addr_of(lines[0], sector), kScopeGpu), 1, "load");
  expect_reads(bench, load_of(addr_of(lines[0], 2), kScopeGpu), 0, "gpu load of a tracked copy");
  port_of(bench, lines[0]).invalidate(lines[0]);
  wait_invalidations(bench);
  for (int sector = 0; sector < 4; sector++)
    expect_reads(bench, load_of(addr_of(lines[0], sector), kScopeCta), 1, "load after an invalidation of the line");

  // lines not held, and two invalidations of one line
  expect_reads(bench, load_of(addr_of(lines[1], 0), kScopeSystem), 1, "load");
  SlicePort& port = port_of(bench, lines[1]);
  port.invalidate(bench.line_at(0x7777, 3, slice_port_of(lines[1])));
  port.invalidate(lines[1]);
  port.invalidate(lines[1]);
  wait_invalidations(bench);
  expect_reads(bench, load_of(addr_of(lines[2], 3), kScopeCta), 1, "load");
  port_of(bench, lines[2]).invalidate(lines[2]);
  wait_invalidations(bench);
  expect_reads(bench, load_of(addr_of(lines[2], 3), kScopeCta), 1, "load after the invalidation of an untracked copy");
  uint64_t acks = 0;
  for (auto& each : bench.ports) acks += each->acks;
  if (acks != 5) ERROR("%llu acknowledges for 5 invalidations", (unsigned long long)acks);
}
