#include <algorithm>
#include <cstring>
#include <memory>

#include "Vbxw_top.h"
#include "log.h"
#include "tests.h"

BXW_TEST(review_r1_store_behind_read) {
  boot(tb);
  int reader = 0;
  int writer = kCfg.num_sm - 1;
  for (int delay = 0; delay <= 10; delay++) {
    uint64_t addr = tb.fresh_line(static_cast<uint32_t>(100 + delay)) * kLineBytes;
    do_load(tb, 2, addr + 64);
    tb.drain();
    Sector data = random_sector(tb.rng);
    uint64_t start = tb.cycle + 2;
    tb.at(start, [&, addr] { tb.l1[reader]->load(addr); });
    tb.at(start + static_cast<uint64_t>(delay), [&, addr, data] { tb.l1[writer]->store(addr, 0xffffffffu, data); });
    tb.run(static_cast<uint64_t>(delay) + 4);
    tb.drain();

    // the reader acquires and must see the store, from a surviving copy or from the slice
    tb.l1[reader]->acquire();
    Completion seen = do_load(tb, reader, addr);
    if (seen.status == kStatusOk && std::memcmp(seen.data.b, data.b, kSectorBytes))
      ERROR("delay %d: reader sees old data after the store was acknowledged", delay);
  }
  finish(tb);
}

BXW_TEST(review_r4_replay_order) {
  boot(tb);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 2500;

  // occupy every MSHR with misses to other lines
  int needed = kCfg.mshrs + 16;
  int issued = 0;
  tb.run_until(
      [&] {
        for (int sm = 1; sm < kCfg.num_sm && issued < needed; sm++)
          if (tb.l1[sm]->can_issue()) {
            tb.l1[sm]->load(tb.fresh_line(static_cast<uint32_t>(issued % kCfg.sets)) * kLineBytes);
            issued++;
          }
        return issued >= needed;
      },
      5000, "the misses to be issued");
  // every MSHR the slice will give out is taken once the read count stops growing
  int stable = 0;
  int last = -1;
  tb.run_until(
      [&] {
        int now = tb.mem.outstanding_reads();
        stable = now == last ? stable + 1 : 0;
        last = now;
        return stable > 100;
      },
      2400, "the reads in flight to settle");
  tb.report("misses in flight with every MSHR busy", static_cast<double>(tb.mem.outstanding_reads()));

  uint64_t addr = tb.fresh_line(333 % kCfg.sets) * kLineBytes;
  Sector first = random_sector(tb.rng);
  Sector second = random_sector(tb.rng);
  Completion load_one;
  Completion load_two;
  tb.l1[0]->store(addr, 0x0000ffffu, first);
  tb.l1[0]->load(addr, kScopeGpu, [&](const Completion& c) { load_one = c; });
  tb.l1[0]->store(addr + 32, 0xffffffffu, second);
  tb.l1[0]->load(addr + 32, kScopeGpu, [&](const Completion& c) { load_two = c; });
  tb.drain(20000);
  for (int byte = 0; byte < 16; byte++)
    if (load_one.status == kStatusOk && load_one.data.b[byte] != first.b[byte]) {
      ERROR("load replayed with its own earlier store misses the stored bytes");
      break;
    }
  if (load_two.status == kStatusOk && std::memcmp(load_two.data.b, second.b, kSectorBytes))
    ERROR("second load replayed with its own earlier store misses the stored sector");
  tb.mem.settings.fixed_latency = false;
  finish(tb);
}

BXW_TEST(misses_in_flight) {
  boot(tb);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 3000;
  int issued = 0;
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (tb.l1[sm]->can_issue() && issued < 2 * kCfg.mshrs) {
        tb.l1[sm]->load(tb.fresh_line(static_cast<uint32_t>(issued % kCfg.sets)) * kLineBytes);
        issued++;
      }
  });
  tb.run(2500);
  tb.hooks.pop_back();
  tb.measure("misses in flight (AXI reads outstanding)", static_cast<double>(tb.mem.max_reads_in_flight), ">=",
             kCfg.mshrs);
  tb.mem.settings.fixed_latency = false;
  tb.drain(20000);
}

BXW_TEST(review_r9_dirty_stream) {
  boot(tb);
  for (auto& cache : tb.l1) {
    cache->settings.caching = false;
    cache->settings.rsp_ready = 1.0;
  }
  tb.mem.settings.ar_ready = 1.0;
  tb.mem.settings.aw_ready = 1.0;
  tb.mem.settings.w_ready = 1.0;
  tb.mem.settings.r_idle = 0.0;
  tb.mem.settings.fixed_latency = true;
  const int latency = 100;
  tb.mem.settings.latency = latency;
  const int sets = 16;
  uint64_t next = 0;
  auto issue = [&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      if (!tb.l1[sm]->can_issue()) continue;
      uint64_t line = tb.fresh_line(static_cast<uint32_t>((next++ % sets) * 29 % kCfg.sets));
      tb.l1[sm]->store(line * kLineBytes + 32 * (next % 4), 0xffffffffu, random_sector(tb.rng));
    }
  };
  tb.hooks.push_back(issue);
  tb.run(static_cast<uint64_t>(sets * kCfg.ways * 2 + 1500));
  uint64_t r_start = tb.mem.r_beats;
  uint64_t w_start = tb.mem.w_beats;
  uint64_t replay_start = probe_replay_passes();
  uint64_t pool_replay_start = probe_pool_replay_passes();
  uint64_t bursts_start = tb.mem.writeback_bursts;
  uint64_t window = 3000;
  tb.run(window);
  tb.hooks.pop_back();
  double r_rate = static_cast<double>(tb.mem.r_beats - r_start) / static_cast<double>(window);
  double w_rate = static_cast<double>(tb.mem.w_beats - w_start) / static_cast<double>(window);
  double replay_rate = static_cast<double>(probe_replay_passes() - replay_start) / static_cast<double>(window);
  double pool_replay_rate =
      static_cast<double>(probe_pool_replay_passes() - pool_replay_start) / static_cast<double>(window);
  double line_rate = static_cast<double>(tb.mem.writeback_bursts - bursts_start) / static_cast<double>(window);
  tb.report("dirty stream R beats per cycle", r_rate);
  tb.report("dirty stream W beats per cycle", w_rate);
  tb.report("dirty stream replay passes per cycle", replay_rate);
  tb.report("dirty stream replay passes per cycle woken by the pool", pool_replay_rate);
  INFO("dirty stream: R %.3f, W %.3f beats per cycle, %.3f replay passes per cycle, %.3f of them woken by the pool, "
       "%.3f lines written back per cycle",
       r_rate, w_rate, replay_rate, pool_replay_rate, line_rate);

  // every line frees the one pool entry of its store, and a freed entry wakes at most one waiting store
  if (pool_replay_rate > line_rate * 1.1 + 0.01)
    ERROR("dirty stream: %.3f replay passes per cycle woken by the pool, more than the %.3f lines per cycle that free "
          "an entry",
          pool_replay_rate, line_rate);
  if (tb.mem.writeback_bursts == 0) ERROR("the dirty stream caused no write-back");

  // regression guard at the dirty-stream bound of the design document: one line read and one
  // written back per store, three tag pipeline passes per line, and a store-data pool entry held
  // for the memory latency, the beats and about 17 cycles in the slice
  double pipeline = kBeatsPerLine / 3.0;
  double pool = kCfg.pool_entries * kBeatsPerLine / static_cast<double>(latency + kBeatsPerLine + 17);
  double bound = std::min({1.0, pipeline, pool});
  // the memory spreads the beats of ready bursts and a freed pool entry idles until a replay takes
  // it, which costs more on the narrow bus
  double margin = kBeatsPerLine > 4 ? 0.12 : 0.08;
  if (r_rate < bound - margin)
    ERROR("dirty stream R beats per cycle %.3f is below the bound %.2f less %.2f", r_rate, bound, margin);
  if (w_rate < bound - margin)
    ERROR("dirty stream W beats per cycle %.3f is below the bound %.2f less %.2f", w_rate, bound, margin);
  finish(tb);
}

BXW_TEST(review_r13_read_at_last_beat) {
  boot(tb);
  for (int offset = -4; offset <= 6; offset++) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(200 + offset + 4));
    uint64_t addr = line * kLineBytes;
    tb.mem.hold_reads(line);
    auto responses = std::make_shared<int>(0);
    auto count = [responses](const Completion&) { (*responses)++; };
    tb.l1[0]->load(addr, kScopeGpu, count);
    tb.run_until([&] { return tb.mem.beats_left(line) == 1; }, 5000, "all beats but the last");
    tb.run(3);
    uint64_t release = tb.cycle + 6;
    tb.at(release, [&tb, line] { tb.mem.release_reads(line); });
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(release) + offset), [&tb, addr, count] {
      tb.l1[1]->load(addr + 32, kScopeGpu, count);
      tb.l1[2]->store(addr + 96, 0xf0f0f0f0u, random_sector(tb.rng), kScopeGpu, count);
    });
    tb.run_until([&] { return *responses == 3; }, 5000, "three responses around the last beat");
    tb.drain();
  }
  finish(tb);
}

BXW_TEST(review_r14_atomic_then_read) {
  boot(tb);
  for (int pass = 0; pass < 6; pass++) {
    uint32_t set = static_cast<uint32_t>(300 + pass) % kCfg.sets;
    uint64_t addr = tb.fresh_line(set) * kLineBytes;
    do_load(tb, 3, addr);
    tb.drain();
    tb.l1[0]->atomic(addr + 8, static_cast<int>(tb.rng.range(kAmoAdd, kAmoExch)), 1, tb.rng.next(), 0);
    tb.l1[0]->load(addr);
    tb.l1[0]->atomic(addr + 8, kAmoAdd, 1, 3, 0);
    tb.l1[0]->load(addr + 8);
    tb.l1[1]->atomic(addr + 36, kAmoAdd, 0, 5, 0);
    tb.l1[1]->atomic(addr + 36, kAmoXor, 0, 0xff, 0);
    tb.l1[1]->load(addr + 32);
    tb.drain();
  }
  finish(tb);
}

BXW_TEST(review_r14_masked_stores) {
  boot(tb);
  for (int pass = 0; pass < 6; pass++) {
    uint32_t set = static_cast<uint32_t>(310 + pass) % kCfg.sets;
    uint64_t addr = tb.fresh_line(set) * kLineBytes;
    do_load(tb, 3, addr);
    tb.drain();

    // two masked stores to one sector on consecutive cycles, from one sm and from two
    tb.l1[1]->store(addr + 32, 0x000000ffu, random_sector(tb.rng));
    tb.l1[1]->store(addr + 32, 0x0000ff00u, random_sector(tb.rng));
    tb.l1[1]->load(addr + 32);
    tb.l1[2]->store(addr + 64, 0x00ff0000u, random_sector(tb.rng));
    tb.l1[4]->store(addr + 64, 0xff000000u, random_sector(tb.rng));
    tb.drain();
    tb.l1[5]->acquire();
    do_load(tb, 5, addr + 32);
    do_load(tb, 5, addr + 64);

    // masked store, then the line is evicted at once
    tb.l1[6 % kCfg.num_sm]->store(addr + 96, 0x0f0f0f0fu, random_sector(tb.rng));
    for (int i = 0; i < 3 * kCfg.ways; i++)
      tb.l1[(7 + i) % kCfg.num_sm]->load(tb.fresh_line(set) * kLineBytes);
    tb.drain();
  }
  finish(tb);
}

BXW_TEST(same_sm_line_order) {
  boot(tb);
  tb.mem.settings.max_latency = 300;
  tb.mem.settings.ar_ready = 0.5;
  tb.mem.settings.aw_ready = 0.5;
  tb.mem.settings.w_ready = 0.5;
  for (auto& cache : tb.l1) {
    cache->settings.caching = false;
    cache->settings.rsp_ready = 0.5;
  }
  std::vector<uint64_t> lines;
  for (int i = 0; i < 3 * kCfg.ways; i++) lines.push_back(tb.fresh_line(static_cast<uint32_t>(500 + i % 3) % kCfg.sets));
  int remaining = kCfg.num_sm == 32 ? 3000 : 2000;
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm && remaining > 0; sm++) {
      L1& cache = *tb.l1[sm];
      if (!cache.can_issue() || !tb.rng.chance(0.5)) continue;
      uint64_t addr = lines[tb.rng.range(0, static_cast<int64_t>(lines.size()) - 1)] * kLineBytes +
                      32 * static_cast<uint64_t>(tb.rng.range(0, 3));
      int scope = tb.rng.chance(0.3) ? kScopeCta : kScopeGpu;
      if (tb.rng.chance(0.5))
        cache.store(addr, random_mask(tb.rng), random_sector(tb.rng), scope);
      else
        cache.load(addr, scope);
      remaining--;
    }
  });
  tb.run_until([&] { return remaining <= 0; }, 200000, "the requests to be issued");
  tb.hooks.pop_back();
  finish(tb);
}
