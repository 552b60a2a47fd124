#include "log.h"
#include "tests.h"

namespace {

uint64_t fresh_line(Bench& bench) {
  return bench.line_at(0x60000 + static_cast<uint64_t>(bench.rng.range(0, 1 << 22)),
                       static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
}

void wait_read(Bench& bench, uint64_t sector, uint64_t since) {
  bench.run_until(
      [&] {
        auto found = bench.read_accepted.find(sector);
        return found != bench.read_accepted.end() && found->second > since;
      },
      200, "the slice to accept a read");
}

}  // namespace

// a second load whose pipeline slot falls around the response of the first load's read
L1_TEST(l1_model_merge_at_install) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.perform_max = 0;
  bench.slice.delivery = kDeliverTracked;
  for (int pressure = 0; pressure < 2; pressure++)
    for (int offset = -2; offset <= 4; offset++)
      for (int repeat = 0; repeat < 2; repeat++) {
        uint64_t line = fresh_line(bench);
        int index = static_cast<int>(bench.rng.range(0, 3));
        uint64_t sector = sector_of(addr_of(line, index));
        uint64_t start = bench.cycle;
        uint64_t reads = slice_reads(bench);
        // the second run delivers the read untracked and sends a gpu-scope load behind it, which cannot hit
        bench.slice.delivery = repeat ? kDeliverUntracked : kDeliverTracked;
        int second_scope = repeat ? kScopeGpu : kScopeCta;
        int first = bench.sm.issue(load_of(addr_of(line, index), kScopeCta));
        wait_read(bench, sector, start);
        SlicePort& port = port_of(bench, line);
        int tag = bench.last_tag[sector];
        port.held_tags.insert(tag);
        bench.run(6);
        // the response handshake falls in the cycle after its release, and a load reaches its slot two cycles
        // after its acceptance, so the second load is presented to put its slot at the offset from the handshake
        int second = -1;
        uint64_t release = bench.cycle + 3;
        bench.at(release + static_cast<uint64_t>(offset - 2), [&bench, &second, line, index, second_scope] {
          second = bench.sm.issue(load_of(addr_of(line, index), second_scope));
        });
        bench.at(release, [&port, tag] { port.held_tags.erase(tag); });
        if (pressure) {
          bench.at(release - 1, [&bench] { bench.sm.hold_rsp = true; });
          bench.at(release + 6, [&bench] { bench.sm.hold_rsp = false; });
        }
        bench.run_until([&] { return second >= 0; }, 100, "the second load");
        wait_quiet(bench);
        bench.sm.hold_rsp = false;
        const SmOp& one = bench.sm.ops[static_cast<size_t>(first)];
        const SmOp& two = bench.sm.ops[static_cast<size_t>(second)];
        if (!one.done || !two.done) ERROR("offset %d: a load of the pair was not answered", offset);
        uint64_t sent = slice_reads(bench) - reads;
        if (sent == 1 && std::memcmp(one.data.b, two.data.b, kSectorBytes))
          ERROR("offset %d: two loads answered from one read returned different data", offset);
        if (sent != 1 && sent != 2) ERROR("offset %d: %llu reads for two loads", offset, (unsigned long long)sent);
        // a load accepted after the handshake takes its slot at least two cycles after it
        uint64_t handshake = bench.read_answered[sector];
        if (repeat && sent == 1 && two.accepted > handshake)
          ERROR("offset %d: a load accepted %llu cycles after the response of its sector's read merged into it", offset,
                (unsigned long long)(two.accepted - handshake));
        INFO("offset %d%s: %s load %s", offset, pressure ? " under response back-pressure" : "", scope_name(second_scope),
             sent == 1 ? (repeat ? "merged" : "merged or hit") : "sent its own read");
      }
}

// a marked entry's fill returns after a newer read of its sector installed the store's bytes
L1_TEST(l1_model_marked_fill_write) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.perform_max = 0;
  bench.slice.delivery = kDeliverTracked;
  for (int gap = 0; gap <= 5; gap++) {
    uint64_t line = fresh_line(bench);
    int index = gap % 4;
    uint64_t sector = sector_of(addr_of(line, index));
    SlicePort& port = port_of(bench, line);

    // load, store and load again, with the first read and the store's acknowledge held at the slice
    uint64_t start = bench.cycle;
    int first = bench.sm.issue(load_of(addr_of(line, index), kScopeCta));
    wait_read(bench, sector, start);
    int first_tag = bench.last_tag[sector];
    port.held_tags.insert(first_tag);
    int store = bench.sm.issue(store_of(addr_of(line, index), static_cast<uint32_t>(bench.rng.next()) | 1u,
                                        random_sector(bench), kScopeGpu));
    bench.run_until([&] { return bench.sm.ops[static_cast<size_t>(store)].sent; }, 200, "the store to reach the slice");
    int store_tag = bench.sm.ops[static_cast<size_t>(store)].slice_tag;
    port.held_tags.insert(store_tag);
    start = bench.cycle;
    int second = bench.sm.issue(load_of(addr_of(line, index), kScopeCta));
    wait_read(bench, sector, start);
    uint64_t second_read = bench.read_accepted[sector];
    bench.run_until([&] { return bench.read_answered[sector] > second_read; }, 200, "the second read's response");
    bench.run(static_cast<uint64_t>(gap));
    port.held_tags.erase(first_tag);
    wait_done(bench, first);
    wait_done(bench, second);
    bench.run(4);

    // the copy that the second read installed holds the store, before and after its acknowledge
    uint64_t reads = slice_reads(bench);
    run_request(bench, load_of(addr_of(line, index), kScopeGpu));
    if (bench.sm.ops[static_cast<size_t>(store)].done) ERROR("gap %d: the store was answered while held", gap);
    port.held_tags.erase(store_tag);
    wait_done(bench, store);
    run_request(bench, load_of(addr_of(line, index), kScopeGpu));
    wait_quiet(bench);
    if (slice_reads(bench) != reads)
      ERROR("gap %d: gpu loads after the second read installed missed (%llu reads)", gap,
            (unsigned long long)(slice_reads(bench) - reads));
  }
}

// a fill of bank 0 against a stream of stores that read and write bank 0 in alternate cycles
L1_TEST(l1_fill_starved_by_stores) {
  boot(bench);
  quiet_slice(bench);
  bench.slice.perform_max = 0;
  bench.slice.delivery = kDeliverTracked;
  const uint64_t install_bound = 30;
  for (int phase = 0; phase < 4; phase++) {
    uint64_t stored = fresh_line(bench);
    run_request(bench, load_of(addr_of(stored, 0), kScopeCta));
    uint64_t line = fresh_line(bench);
    uint64_t sector = sector_of(addr_of(line, 0));
    SlicePort& port = port_of(bench, line);

    // the store stream keeps the sm request valid in every cycle
    bool streaming = true;
    bench.hooks.push_back([&bench, &streaming, stored] {
      if (streaming && bench.sm.queue.empty())
        bench.sm.issue(store_of(addr_of(stored, 0), static_cast<uint32_t>(bench.rng.next()) | 1u,
                                random_sector(bench), kScopeGpu));
    });
    bench.run(20);
    uint64_t start = bench.cycle;
    int miss = bench.sm.issue(load_of(addr_of(line, 0), kScopeCta));
    wait_read(bench, sector, start);
    int tag = bench.last_tag[sector];
    port.held_tags.insert(tag);
    bench.run(static_cast<uint64_t>(10 + phase));
    port.held_tags.erase(tag);
    bench.run_until([&] { return bench.read_answered[sector] > start; }, 100, "the response of the miss");
    uint64_t response = bench.read_answered[sector];
    wait_done(bench, miss, 200);
    bench.run_until([&] { return bench.cycle >= response + install_bound; }, 100, "the install bound");

    // a load of the sector behind the bound hits while the stream goes on
    uint64_t reads = slice_reads(bench);
    int hit = bench.sm.issue(load_of(addr_of(line, 0), kScopeCta));
    wait_done(bench, hit, 200);
    if (slice_reads(bench) != reads)
      ERROR("phase %d: a load issued %llu cycles after the response of its sector still missed during a store "
            "stream to the same bank",
            phase, (unsigned long long)install_bound);
    streaming = false;
    bench.hooks.clear();
    wait_quiet(bench);
  }
}
