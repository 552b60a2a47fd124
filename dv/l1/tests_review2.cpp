#include <algorithm>
#include <cstring>

#include "log.h"
#include "tests.h"

namespace {

constexpr int kPortQueueDepth = 4;

uint64_t fresh_line(Bench& bench, int port = -1, int set = -1) {
  if (set < 0) set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
  return bench.line_at(0x60000 + static_cast<uint64_t>(bench.rng.range(0, 1 << 22)), set, port);
}

// keeps a request of the stream presented in every cycle until the flag drops
void stream(Bench& bench, const bool& running, std::function<SmRequest()> next) {
  bench.hooks.push_back([&bench, &running, next] {
    if (running && bench.sm.queue.empty()) bench.sm.issue(next());
  });
}

}  // namespace

// a miss answer and a store acknowledge while the sm streams cta-scope hits at full rate
L1_TEST(l1_review2_hits_starve_answers) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  bench.sm.settings.rsp_ready = 1.0;
  std::vector<uint64_t> hits;
  for (int i = 0; i < 4; i++) hits.push_back(fresh_line(bench));
  warm(bench, hits);

  const uint64_t bound = 1000;
  for (int round = 0; round < 3; round++) {
    bool running = true;
    stream(bench, running, [&bench, &hits] {
      uint64_t line = hits[static_cast<size_t>(bench.rng.range(0, 3))];
      return load_of(addr_of(line, static_cast<int>(bench.rng.range(0, 3))), kScopeCta);
    });
    bench.run(30);
    uint64_t accepted_before = bench.sm.accepted_count;
    uint64_t start = bench.cycle;
    uint64_t line = fresh_line(bench);
    int miss = bench.sm.issue(load_of(addr_of(line, round % 4), kScopeCta));
    int store = bench.sm.issue(store_of(addr_of(fresh_line(bench), 1), 0xffu, random_sector(bench), kScopeGpu));
    bench.run_until([&] { return bench.sm.ops[miss].done && bench.sm.ops[store].done; }, bound,
                    "the miss and the store behind a stream of hits");
    double rate = static_cast<double>(bench.sm.accepted_count - accepted_before) /
                  static_cast<double>(std::max<uint64_t>(1, bench.cycle - start));
    INFO("round %d: miss answered after %lld cycles, store after %lld, %.2f requests accepted per cycle", round,
         bench.sm.ops[miss].done ? (long long)(bench.sm.ops[miss].responded - bench.sm.ops[miss].accepted) : -1LL,
         bench.sm.ops[store].done ? (long long)(bench.sm.ops[store].responded - bench.sm.ops[store].accepted) : -1LL,
         rate);
    running = false;
    wait_quiet(bench);
    bench.hooks.clear();
  }
}

// a cta-scope acquire whose unused address bits name a slice port with a full request queue
L1_TEST(l1_review2_fence_address) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  int blocked = 0;
  int other = kL1.slice_ports - 1;
  uint64_t resident_line = fresh_line(bench, other);
  warm(bench, {resident_line});
  for (int round = 0; round < 4; round++) {
    SlicePort& port = *bench.ports[static_cast<size_t>(blocked)];
    port.hold_ready = true;
    for (int i = 0; i < kPortQueueDepth; i++) bench.sm.issue(load_of(addr_of(fresh_line(bench, blocked), i), kScopeCta));
    bench.run_until([&] { return bench.sm.queue.empty() && !bench.sm.presenting(); }, 100, "the loads to be accepted");
    bench.run(10);

    SmRequest acquire = fence_of(round % 2 ? kAcqRel : kAcquire, kScopeCta);
    acquire.addr = addr_of(fresh_line(bench, blocked), round % 4);
    int fence = bench.sm.issue(acquire);
    int hit = bench.sm.issue(load_of(addr_of(resident_line, round % 4), kScopeCta));
    bench.run(40);
    const SmOp& fence_op = bench.sm.ops[fence];
    const SmOp& hit_op = bench.sm.ops[hit];
    if (round % 2 == 0 && !fence_op.done)
      ERROR("round %d: a cta-scope acquire with an address on port %d, whose request queue is full, was not answered "
            "within 40 cycles (%s)",
            round, blocked, fence_op.accepted ? "accepted" : "not accepted");
    if (round % 2 == 0 && !hit_op.done)
      ERROR("round %d: a hit on port %d behind a cta-scope acquire was not answered within 40 cycles", round, other);
    if (round % 2 == 1 && fence_op.done)
      ERROR("round %d: a cta-scope acquire-release was answered before the loads ahead of it", round);
    // the specification does not say whether a bad request of a line on a full port waits, so it is only logged
    int bad = bench.sm.issue(load_of(addr_of(fresh_line(bench, blocked), 0), kScopeRsvd));
    bench.run(30);
    INFO("round %d: a reserved-scope load of a line on the full port was %s within 30 cycles", round,
         bench.sm.ops[bad].done ? "answered" : "not answered");
    port.hold_ready = false;
    wait_quiet(bench);
  }
}

// victim fills and reserved request slots meeting on one slice port held not ready
L1_TEST(l1_review2_victim_fill_slot) {
  boot(bench);
  quiet_slice(bench);
  int held_port = 0;
  int miss_port = kL1.slice_ports - 1;
  bench.ports[static_cast<size_t>(held_port)]->delivery = kDeliverHinted;
  bench.ports[static_cast<size_t>(miss_port)]->delivery = kDeliverTracked;
  SlicePort& held = *bench.ports[static_cast<size_t>(held_port)];
  uint64_t fills_expected = 0, fills_before = held.fills;
  for (int round = 0; round < 4; round++) {
    for (auto& port : bench.ports) port->next_epoch_at = kNever;
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 4; way++) lines.push_back(fresh_line(bench, held_port, set));
    for (uint64_t line : lines)
      for (int sector = 0; sector < 4; sector++) bench.sm.issue(load_of(addr_of(line, sector)));
    wait_quiet(bench);

    held.hold_ready = true;
    bool early = round % 2 == 0;
    std::vector<int> stores;
    auto store_burst = [&](int count) {
      for (int i = 0; i < count; i++)
        stores.push_back(bench.sm.issue(
            store_of(addr_of(fresh_line(bench, held_port), i % 4), 0xf0f0u, random_sector(bench), kScopeGpu)));
    };
    if (!early) {
      // the queue is full of stores before the victim fills look for room
      store_burst(kPortQueueDepth);
      bench.run(12);
    }
    // the miss evicts a line of four hinted sectors on the held port
    run_request(bench, load_of(addr_of(fresh_line(bench, miss_port, set), 0)));
    fills_expected += static_cast<uint64_t>(kL1.victim_entries);
    bench.run(6);
    store_burst(early ? kPortQueueDepth : 2);
    bench.run(20);
    // single cycles of ready, so that the victim fills and the sm compete for each freed slot
    for (int pulse = 0; pulse < 12; pulse++) {
      held.force_ready = true;
      bench.run(1);
      held.force_ready = false;
      bench.run(9);
    }
    held.hold_ready = false;
    wait_quiet(bench);
    for (int id : stores)
      if (!bench.sm.ops[id].done || bench.sm.ops[id].status != kStatusOk)
        ERROR("round %d: store tag %d %s", round, bench.sm.ops[id].req.tag,
              bench.sm.ops[id].done ? status_name(bench.sm.ops[id].status) : "not answered");
  }
  uint64_t fills = held.fills - fills_before;
  INFO("%llu victim fills sent, %llu hinted sectors evicted into an empty buffer", (unsigned long long)fills,
       (unsigned long long)fills_expected);
  if (fills != fills_expected)
    ERROR("%llu victim fills reached the slice after %llu hinted sectors were evicted into an empty buffer",
          (unsigned long long)fills, (unsigned long long)fills_expected);
}

// loads right after the error acknowledge of a store that updated a tracked copy
L1_TEST(l1_review2_error_drop_window) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  bench.sm.settings.rsp_ready = 1.0;
  for (int gap = 0; gap < 6; gap++) {
    uint64_t line = fresh_line(bench);
    int sector = gap % 4;
    uint64_t addr = addr_of(line, sector);
    const SmOp& first = run_request(bench, load_of(addr, kScopeGpu));
    Sector old_data = first.data;
    wait_quiet(bench);

    Sector stored{};
    for (int byte = 0; byte < kSectorBytes; byte++) stored.b[byte] = static_cast<uint8_t>(~old_data.b[byte]);
    bench.slice.write_error = 1.0;
    int store = bench.sm.issue(store_of(addr, ~0u, stored, kScopeGpu));
    int load = -1;
    bench.hooks.push_back([&bench, &load, store, gap, addr] {
      const SmOp& op = bench.sm.ops[store];
      if (load < 0 && op.done && bench.cycle >= op.responded + static_cast<uint64_t>(gap))
        load = bench.sm.issue(load_of(addr, kScopeCta));
    });
    bench.run_until([&] { return load >= 0 && bench.sm.ops[load].done; }, 500, "the load after the error");
    bench.slice.write_error = 0.0;
    bench.hooks.clear();
    if (bench.sm.ops[store].status != kStatusBusError)
      ERROR("gap %d: store answered %s, its slice fill was set to fail", gap, status_name(bench.sm.ops[store].status));
    if (load >= 0 && bench.sm.ops[load].done) {
      const Sector& seen = bench.sm.ops[load].data;
      int matches = 0;
      for (int byte = 0; byte < kSectorBytes; byte++) matches += seen.b[byte] == stored.b[byte];
      if (matches == kSectorBytes)
        ERROR("gap %d: a cta load accepted %llu cycles after the error response of a store returned the store's bytes",
              gap, (unsigned long long)(bench.sm.ops[load].accepted - bench.sm.ops[store].responded));
    }
    wait_quiet(bench);
  }
}

// a hinted response whose fill waits for its bank across two epoch advances
L1_TEST(l1_review2_hint_wait_advance) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.perform_max = 0;
  int hinted_port = 0;
  int tracked_port = kL1.slice_ports - 1;
  bench.ports[static_cast<size_t>(hinted_port)]->delivery = kDeliverHinted;
  bench.ports[static_cast<size_t>(tracked_port)]->delivery = kDeliverTracked;
  SlicePort& port = *bench.ports[static_cast<size_t>(hinted_port)];
  for (int round = 0; round < 6; round++) {
    for (auto& each : bench.ports) each->next_epoch_at = kNever;
    // the last two rounds advance nothing, so their hinted sector must come back as a victim fill
    bool advance = round < 4;
    int sector_index = round % 4;
    uint64_t stored = fresh_line(bench, tracked_port);
    run_request(bench, load_of(addr_of(stored, sector_index), kScopeCta));
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    uint64_t line = fresh_line(bench, hinted_port, set);
    uint64_t sector = sector_of(addr_of(line, sector_index));

    // stores to the same sector index keep its bank busy while the fill waits
    bool running = true;
    stream(bench, running, [&bench, stored, sector_index] {
      return store_of(addr_of(stored, sector_index), static_cast<uint32_t>(bench.rng.next()) | 1u, random_sector(bench),
                      kScopeGpu);
    });
    bench.run(20);
    uint64_t start = bench.cycle;
    bench.sm.issue(load_of(addr_of(line, sector_index), kScopeCta));
    bench.run_until([&] { return bench.read_answered[sector] > start; }, 200, "the hinted response");
    uint64_t handshake = bench.read_answered[sector];
    if (advance) {
      bench.at(handshake + 1 + static_cast<uint64_t>(round % 2), [&port] { port.epoch++; });
      bench.at(handshake + 4 + static_cast<uint64_t>(round % 2), [&port] { port.epoch++; });
    }
    bench.run(60);
    running = false;
    wait_quiet(bench);
    bench.hooks.clear();
    bench.sm.issue(load_of(addr_of(stored, sector_index), kScopeCta));
    wait_quiet(bench);

    // evict the line with misses of other lines of its set on the other port, before any further advance
    uint64_t fills_before = port.fills;
    for (int way = 0; way < 4; way++) run_request(bench, load_of(addr_of(fresh_line(bench, tracked_port, set), 0)));
    wait_quiet(bench);
    uint64_t fills = port.fills - fills_before;
    if (advance && fills != 0)
      ERROR("round %d: %llu victim fills sent for a sector whose hinted response was two epochs old when its fill "
            "could first install",
            round, (unsigned long long)fills);
    if (!advance && fills != 1)
      ERROR("round %d: %llu victim fills sent for the eviction of one sector installed hinted", round,
            (unsigned long long)fills);
  }
}

// a fill held for its bank by a store stream is marked by an invalidation or a store of its line while it starves
L1_TEST(l1_review2_starved_fill_marked) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.perform_max = 0;
  bench.slice.delivery = kDeliverTracked;
  for (int round = 0; round < 40; round++) {
    int sector_index = round % 4;
    int delay = 6 + round % 20;
    bool by_store = round >= 20;
    uint64_t stored = fresh_line(bench);
    run_request(bench, load_of(addr_of(stored, sector_index), kScopeCta));
    uint64_t line = fresh_line(bench);
    uint64_t sector = sector_of(addr_of(line, sector_index));
    SlicePort& port = port_of(bench, line);

    bool running = true;
    stream(bench, running, [&bench, stored, sector_index] {
      return store_of(addr_of(stored, sector_index), static_cast<uint32_t>(bench.rng.next()) | 1u, random_sector(bench),
                      kScopeGpu);
    });
    bench.run(20);
    uint64_t start = bench.cycle;
    int miss = bench.sm.issue(load_of(addr_of(line, sector_index), kScopeCta));
    bench.run_until(
        [&] {
          auto found = bench.read_accepted.find(sector);
          return found != bench.read_accepted.end() && found->second > start;
        },
        200, "the slice to accept the read");
    int tag = bench.last_tag[sector];
    port.held_tags.insert(tag);
    bench.run(static_cast<uint64_t>(8 + round % 3));
    port.held_tags.erase(tag);
    bench.run_until([&] { return bench.read_answered[sector] > start; }, 100, "the response of the miss");
    uint64_t handshake = bench.read_answered[sector];
    if (by_store) {
      // a store to another sector of the line, behind at most one store of the stream
      bench.at(handshake + static_cast<uint64_t>(delay), [&bench, line, sector_index] {
        bench.sm.issue(store_of(addr_of(line, (sector_index + 1) % 4), 0x3u, random_sector(bench), kScopeGpu));
      });
    } else {
      bench.at(handshake + static_cast<uint64_t>(delay), [&port, line] { port.invalidate(line); });
    }
    // the longest gap between accepted requests shows whether the fill held intake
    auto last_accept = std::make_shared<uint64_t>(bench.cycle);
    auto longest_gap = std::make_shared<uint64_t>(0);
    bench.hooks.push_back([&bench, last_accept, longest_gap] {
      if (bench.sm.last_accept_cycle > *last_accept) {
        *longest_gap = std::max(*longest_gap, bench.sm.last_accept_cycle - *last_accept);
        *last_accept = bench.sm.last_accept_cycle;
      }
    });
    bench.run(static_cast<uint64_t>(delay + 40));
    INFO("round %d: mark %d cycles after the response, longest gap between accepted requests %llu", round, delay,
         (unsigned long long)*longest_gap);
    uint64_t accepted = bench.sm.accepted_count;
    bench.run(60);
    if (bench.sm.accepted_count == accepted)
      ERROR("round %d: no sm request accepted in 60 cycles after the fill of %llx was marked %llu cycles after its "
            "response (%s)",
            round, (unsigned long long)line, (unsigned long long)delay, by_store ? "store" : "invalidation");
    running = false;
    wait_done(bench, miss, 2000);
    wait_quiet(bench, 4000);
    bench.hooks.clear();
    // the copy that the stream wrote at p3 and the filled sector are read back and checked
    bench.sm.issue(load_of(addr_of(stored, sector_index), kScopeCta));
    bench.sm.issue(load_of(addr_of(stored, sector_index), kScopeGpu));
    bench.sm.issue(load_of(addr_of(line, sector_index), kScopeCta));
    wait_quiet(bench);
    if (Log::get().errors) break;
  }
}

// an eviction whose victim read-out falls around the advance that makes its hints two epochs old
L1_TEST(l1_review2_readout_at_advance) {
  boot(bench);
  quiet_slice(bench);
  int hinted_port = 0;
  int miss_port = kL1.slice_ports - 1;
  bench.ports[static_cast<size_t>(hinted_port)]->delivery = kDeliverHinted;
  bench.ports[static_cast<size_t>(miss_port)]->delivery = kDeliverTracked;
  SlicePort& port = *bench.ports[static_cast<size_t>(hinted_port)];
  uint64_t sent_early = 0, sent_late = 0;
  for (int round = 0; round < 24; round++) {
    for (auto& each : bench.ports) each->next_epoch_at = kNever;
    int offset = round % 8 - 1;
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    std::vector<uint64_t> lines;
    for (int way = 0; way < 4; way++) lines.push_back(fresh_line(bench, hinted_port, set));
    for (uint64_t line : lines)
      for (int sector = 0; sector < 4; sector++) bench.sm.issue(load_of(addr_of(line, sector)));
    wait_quiet(bench);
    // one advance leaves the hints one epoch old, and the next one lands near the read-out
    port.epoch++;
    bench.run(5);
    uint64_t fills_before = port.fills;
    uint64_t issued = bench.cycle;
    int miss = bench.sm.issue(load_of(addr_of(fresh_line(bench, miss_port, set), 0)));
    bench.at(issued + 1 + static_cast<uint64_t>(offset + 1), [&port] { port.epoch++; });
    wait_done(bench, miss);
    wait_quiet(bench);
    uint64_t fills = port.fills - fills_before;
    INFO("round %d: miss accepted %lld cycles after it was issued, advance %d cycles after, %llu victim fills", round,
         (long long)(bench.sm.ops[miss].accepted - issued), offset + 1, (unsigned long long)fills);
    if (offset < 1) sent_early += fills;
    if (offset > 4) sent_late += fills;
  }
  if (sent_early) ERROR("%llu victim fills sent by evictions after the hints were two epochs old", (unsigned long long)sent_early);
  if (!sent_late) ERROR("no victim fill sent by the evictions that came before the second advance");
}

// evictions that read out four hinted sectors in a row while the fills of the earlier misses look for free banks
L1_TEST(l1_review2_readout_meets_fills) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.latency_min = 2;
  bench.slice.latency_max = 6;
  bench.slice.delivery = kDeliverHinted;
  for (auto& each : bench.ports) each->next_epoch_at = kNever;
  uint64_t fills_before = 0;
  for (auto& each : bench.ports) fills_before += each->fills;
  for (int round = 0; round < 6; round++) {
    std::vector<int> sets;
    for (int i = 0; i < 8; i++) sets.push_back((round * 8 + i) % kL1.sets);
    for (int set : sets)
      for (int way = 0; way < 4; way++) {
        uint64_t line = fresh_line(bench, -1, set);
        for (int sector = 0; sector < 4; sector++) bench.sm.issue(load_of(addr_of(line, sector), kScopeCta));
      }
    wait_quiet(bench);
    // one miss per set evicts four hinted sectors, and the loads of the other sectors of the new lines follow
    for (int pass = 0; pass < 4; pass++)
      for (int set : sets) {
        uint64_t line = fresh_line(bench, -1, set);
        bench.sm.issue(load_of(addr_of(line, pass), kScopeCta));
        bench.sm.issue(load_of(addr_of(line, (pass + 2) % 4), round % 2 ? kScopeGpu : kScopeCta));
      }
    wait_quiet(bench);
    // every installed sector is read back and checked
    run_request(bench, fence_of(kAcquire, kScopeCta));
  }
  uint64_t fills = 0;
  for (auto& each : bench.ports) fills += each->fills;
  INFO("%llu victim fills checked by the slice models", (unsigned long long)(fills - fills_before));
  if (fills == fills_before) ERROR("no victim fill was sent");
}

// a gpu-scope acquire with no earlier request outstanding, accepted while invalidations fill the buffers
L1_TEST(l1_review2_acquire_behind_invalidations) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  // the slice models send invalidations only to an l1 that has sent them a request
  std::vector<uint64_t> held;
  for (int port = 0; port < kL1.slice_ports; port++) held.push_back(fresh_line(bench, port));
  warm(bench, held);
  int worst = 0, quiet_worst = 0;
  for (int round = 0; round < 16; round++) {
    int ports = round % 2 ? kL1.slice_ports : 1;
    int count = 8 * ports;
    for (int port = 0; port < ports; port++)
      for (int i = 0; i < 8; i++) bench.ports[static_cast<size_t>(port)]->invalidate(fresh_line(bench, port));
    // the acquire is presented as the last invalidations arrive
    bench.run(static_cast<uint64_t>(4 + round % 4));
    const SmOp& op = run_request(bench, fence_of(kAcquire, kScopeGpu));
    int latency = static_cast<int>(op.first_valid - op.accepted);
    worst = std::max(worst, latency);
    INFO("round %d: %d invalidations sent on %d ports, acquire answered %d cycles after its handshake", round, count,
         ports, latency);
    wait_invalidations(bench);
    const SmOp& alone = run_request(bench, fence_of(kAcquire, kScopeGpu));
    quiet_worst = std::max(quiet_worst, static_cast<int>(alone.first_valid - alone.accepted));
  }
  bench.measure("gpu_acquire_latency_cycles", quiet_worst, "<=", 8);
  bench.report("gpu_acquire_latency_behind_invalidations_cycles", worst);
  // an sm request takes a slot after every InvBurst invalidations, so the acquire waits for at most eight of them
  if (worst > 8 + 8) ERROR("an acquire waited %d cycles behind buffered invalidations", worst);
}

// a bad request behind a gpu-scope acquire that waits for a slow load
L1_TEST(l1_review2_bad_behind_fence) {
  boot(bench);
  quiet_slice(bench);
  uint64_t line = fresh_line(bench);
  for (int round = 0; round < 4; round++) {
    bench.slice.latency_min = bench.slice.latency_max = 80;
    int slow = bench.sm.issue(load_of(addr_of(line, round % 4), kScopeSystem));
    int fence = bench.sm.issue(fence_of(round % 2 ? kRelease : kAcquire, kScopeGpu));
    SmRequest request = load_of(addr_of(line, 1), kScopeRsvd);
    if (round >= 2) request.kind = 6 + round % 2;
    int bad = bench.sm.issue(request);
    wait_quiet(bench);
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    const auto& ops = bench.sm.ops;
    INFO("round %d: load answered @%llu, fence @%llu, bad request accepted @%llu and answered @%llu", round,
         (unsigned long long)ops[slow].responded, (unsigned long long)ops[fence].responded,
         (unsigned long long)ops[bad].accepted, (unsigned long long)ops[bad].responded);
    if (ops[bad].status != kStatusBadRequest) ERROR("round %d: bad request answered %s", round, status_name(ops[bad].status));
    // a fence blocks every later request until it has taken effect, bad requests included
    if (ops[bad].responded < ops[slow].responded)
      ERROR("round %d: a bad request behind a waiting fence was answered before the load the fence waits for", round);
  }
}

// bad requests answered between a slow load and a fence must not count as the load's response
L1_TEST(l1_review2_fence_after_bad) {
  boot(bench);
  quiet_slice(bench);
  uint64_t line = fresh_line(bench);
  warm(bench, {line});
  for (int round = 0; round < 8; round++) {
    bench.slice.latency_min = bench.slice.latency_max = 60;
    int slow = bench.sm.issue(load_of(addr_of(fresh_line(bench), round % 4), kScopeGpu));
    for (int i = 0; i < 3; i++) {
      SmRequest request;
      switch ((round + i) % 4) {
        case 0: request = load_of(addr_of(line, i), kScopeRsvd); break;
        case 1: request = atomic_of(addr_of(line, i) + 2, kAmoAdd, 0, 1); break;
        case 2: request = fence_of(kAcquire, kScopeRsvd); break;
        default: request = load_of(addr_of(line, i)); request.kind = 6 + i % 2; break;
      }
      bench.sm.issue(request);
    }
    // hits answered meanwhile are counted and answered like any load
    bench.sm.issue(load_of(addr_of(line, round % 4), kScopeCta));
    int fence = bench.sm.issue(fence_of(round % 3 == 0 ? kAcqRel : (round % 3 == 1 ? kRelease : kAcquire), kScopeGpu));
    wait_quiet(bench);
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    const auto& ops = bench.sm.ops;
    if (ops[fence].responded <= ops[slow].responded)
      ERROR("round %d: a %s answered @%llu, before the load ahead of it @%llu", round,
            sm_kind_name(ops[fence].req.kind), (unsigned long long)ops[fence].responded,
            (unsigned long long)ops[slow].responded);
  }
}

// error acknowledges of two stores that updated tracked copies, handed over on two slice ports in one cycle
L1_TEST(l1_review2_two_error_acks) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;
  bench.sm.settings.rsp_ready = 1.0;
  for (int round = 0; round < 8; round++) {
    int ports = std::min(kL1.slice_ports, 2 + round % 3);
    std::vector<uint64_t> addrs;
    std::vector<Sector> stored;
    for (int port = 0; port < ports; port++) {
      uint64_t addr = addr_of(fresh_line(bench, port), round % 2 ? port % 4 : round % 4);
      Sector old_data = run_request(bench, load_of(addr, kScopeGpu)).data;
      Sector data{};
      for (int byte = 0; byte < kSectorBytes; byte++) data.b[byte] = static_cast<uint8_t>(~old_data.b[byte]);
      addrs.push_back(addr);
      stored.push_back(data);
    }
    wait_quiet(bench);

    bench.slice.write_error = 1.0;
    bench.slice.latency_min = bench.slice.latency_max = 30;
    std::vector<int> stores;
    for (int port = 0; port < ports; port++)
      stores.push_back(bench.sm.issue(store_of(addrs[static_cast<size_t>(port)], ~0u, stored[static_cast<size_t>(port)])));
    bench.run_until([&] { return bench.sm.queue.empty() && !bench.sm.presenting(); }, 100, "the stores to be accepted");
    bench.run(12);
    for (int port = 0; port < ports; port++)
      bench.ports[static_cast<size_t>(port)]->held_tags.insert(bench.last_tag[sector_of(addrs[static_cast<size_t>(port)])]);
    bench.run(30);
    for (int port = 0; port < ports; port++) bench.ports[static_cast<size_t>(port)]->held_tags.clear();
    bench.run_until(
        [&] {
          for (int id : stores)
            if (!bench.sm.ops[id].done) return false;
          return true;
        },
        200, "the error responses");
    bench.slice.write_error = 0.0;
    bench.slice.latency_min = 3;
    bench.slice.latency_max = 8;
    std::vector<int> loads;
    for (uint64_t addr : addrs) loads.push_back(bench.sm.issue(load_of(addr, kScopeCta)));
    wait_quiet(bench);
    for (int port = 0; port < ports; port++) {
      const SmOp& store = bench.sm.ops[stores[static_cast<size_t>(port)]];
      const SmOp& load = bench.sm.ops[loads[static_cast<size_t>(port)]];
      if (store.status != kStatusBusError) ERROR("round %d: store on port %d answered %s", round, port, status_name(store.status));
      if (!std::memcmp(load.data.b, stored[static_cast<size_t>(port)].b, kSectorBytes))
        ERROR("round %d: a load after the error response of the store on port %d returned the store's bytes", round, port);
    }
  }
}

// a reset that falls while a starved fill holds intake, and an access in the first cycle after it
L1_TEST(l1_review2_reset_in_hold) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.perform_max = 0;
  bench.slice.delivery = kDeliverTracked;
  for (int round = 0; round < 12; round++) {
    int sector_index = round % 4;
    uint64_t stored = fresh_line(bench);
    run_request(bench, load_of(addr_of(stored, sector_index), kScopeCta));
    uint64_t line = fresh_line(bench);
    uint64_t sector = sector_of(addr_of(line, sector_index));
    bool running = true;
    stream(bench, running, [&bench, stored, sector_index] {
      return store_of(addr_of(stored, sector_index), static_cast<uint32_t>(bench.rng.next()) | 1u, random_sector(bench),
                      kScopeGpu);
    });
    bench.run(20);
    uint64_t start = bench.cycle;
    bench.sm.issue(load_of(addr_of(line, sector_index), kScopeCta));
    bench.run_until([&] { return bench.read_answered[sector] > start; }, 200, "the response of the miss");
    uint64_t handshake = bench.read_answered[sector];
    bench.run_until([&] { return bench.cycle >= handshake + 17 + static_cast<uint64_t>(round % 6); }, 100, "the hold");
    running = false;
    bench.hooks.clear();
    bench.reset(1 + round % 3);

    uint64_t reads = slice_reads(bench);
    int first = bench.sm.issue(load_of(addr_of(stored, sector_index), kScopeCta));
    bench.wait_ready(20);
    bench.run(1);
    if (bench.sm.ops[first].accepted != bench.ready_cycle())
      ERROR("round %d: first request after a reset in a fill hold accepted @%llu, sm_req_ready_o rose @%llu", round,
            (unsigned long long)bench.sm.ops[first].accepted, (unsigned long long)bench.ready_cycle());
    wait_done(bench, first, 2000);
    if (slice_reads(bench) == reads) ERROR("round %d: the first load after reset sent no read", round);
    // intake keeps taking requests after the reset
    uint64_t accepted = bench.sm.accepted_count;
    for (int i = 0; i < 16; i++) bench.sm.issue(load_of(addr_of(stored, sector_index), kScopeCta));
    bench.run(60);
    if (bench.sm.accepted_count - accepted != 16)
      ERROR("round %d: %llu of 16 loads accepted in 60 cycles after the reset", round,
            (unsigned long long)(bench.sm.accepted_count - accepted));
    wait_quiet(bench);
  }
}

namespace {

void one_bank_run(Bench& bench, double rsp_ready, uint64_t cycles) {
  boot(bench);
  bench.sm.settings.only_sector = static_cast<int>(bench.rng.range(0, 3));
  bench.sm.settings.rate = 1.0;
  bench.sm.settings.rsp_ready = rsp_ready;
  bench.sm.settings.store = 40;
  bench.sm.settings.acquire = 2;
  bench.sm.lines = bench.line_pool(3, 7, static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
  bench.sm.traffic = true;
  bench.run(cycles);
  bench.sm.traffic = false;
  bench.drain();
  uint64_t fills = 0, arrivals = 0;
  for (auto& port : bench.ports) {
    fills += port->fills;
    arrivals += port->arrivals;
  }
  INFO("%llu responses, %llu invalidations, %llu victim fills", (unsigned long long)bench.sm.responses,
       (unsigned long long)arrivals, (unsigned long long)fills);
  if (bench.sm.loads_checked < cycles / 12)
    ERROR("only %llu loads checked", (unsigned long long)bench.sm.loads_checked);
}

}  // namespace

// random traffic on one sector index, so that every access, store merge and fill meets in one bank
L1_TEST(l1_review2_random_one_bank) {
  bench.slice.foreign_write = 0.02;
  bench.slice.evict = 0.006;
  bench.slice.random_inv = 0.006;
  bench.slice.meet_rate = 0.1;
  bench.slice.epoch_cycles = 40;
  bench.slice.latency_max = 40;
  bench.slice.read_error = 0.02;
  bench.slice.write_error = 0.02;
  one_bank_run(bench, 0.9, 12000);
}

// the same with hinted deliveries, fast epochs, invalidation storms and a slow sm response port
L1_TEST(l1_review2_random_one_bank_hinted) {
  bench.slice.foreign_write = 0.03;
  bench.slice.evict = 0.01;
  bench.slice.random_inv = 0.02;
  bench.slice.meet_rate = 0.2;
  bench.slice.epoch_cycles = 70;
  bench.slice.latency_max = 60;
  bench.slice.delivery = kDeliverHinted;
  bench.slice.req_ready = 0.6;
  bench.slice.rsp_rate = 0.6;
  one_bank_run(bench, 0.4, 12000);
}
