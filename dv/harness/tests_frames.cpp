#include <algorithm>
#include <memory>

#include "log.h"
#include "scenario.h"

BXW_TEST(low_budget_prefers_unshared) {
  boot(tb);
  const char* name = "low budget";

  // tokens never exceed BUDGET 256, so every sm is low on budget from here on
  tb.apb_write(reg::kLowMark, 0xffff);

  // a full set of lines that stores brought in, none with a sharer
  uint32_t set = 410 % kCfg.sets;
  std::vector<uint64_t> resident;
  for (int way = 0; way < kCfg.ways; way++) {
    resident.push_back(tb.fresh_line(set));
    do_store(tb, 2, resident.back() * kLineBytes, 0xffffffffu, random_sector(tb.rng));
  }

  // one of them tracked by sm1
  uint64_t shared = resident[static_cast<size_t>(kCfg.ways / 2)];
  if (!expect_tracked(do_load(tb, 1, shared * kLineBytes + 32), name)) return;
  uint64_t start = tb.cycle;

  // store misses stream through the set, at most two waiting for a fill at a time
  const int misses = 4 * kCfg.ways;
  const int in_flight = 2;
  std::vector<uint64_t> stream;
  int issued = 0;
  int answered = 0;
  int waiting = 0;
  int writer = 2;
  tb.hooks.push_back([&] {
    while (issued < misses && waiting < in_flight) {
      uint64_t line = tb.fresh_line(set);
      stream.push_back(line);
      waiting++;
      issued++;
      writer = writer == kCfg.num_sm - 1 ? 2 : writer + 1;
      tb.l1[writer]->store(line * kLineBytes + 32 * static_cast<uint64_t>(issued % kSectors), 0xffffffffu,
                           random_sector(tb.rng), kScopeGpu, [&](const Completion&) {
                             waiting--;
                             answered++;
                           });
    }
  });
  tb.run_until([&] { return answered >= misses; }, 60000, "the store misses into the set");
  tb.hooks.pop_back();
  tb.drain();

  // every miss replaced a line of the full set, and none may have been the shared one
  int fetched = 0;
  for (uint64_t line : stream)
    if (tb.mem.first_ar(line, start)) fetched++;
  if (fetched < misses) ERROR("%s: only %d of %d misses into the full set read memory", name, fetched, misses);
  uint64_t evicted = tb.l1[1]->receive_cycle(shared, start);
  if (evicted)
    ERROR("%s: sm1 was invalidated @%llu for an eviction of its tracked line, while the set held %d lines without "
          "sharers",
          name, (unsigned long long)evicted, kCfg.ways - 1 - in_flight);
  INFO("%s: %d misses replaced lines of set %u, the tracked line %s", name, fetched, set,
       evicted ? "was evicted" : "stayed resident");
  tb.apb_write(reg::kLowMark, 4);
  finish(tb);
}

BXW_TEST(sector_miss_keeps_dirty) {
  boot(tb);
  const char* name = "sector miss";
  for (int sm : {2, 3, 5}) tb.l1[sm]->settings.victim_fills = false;

  // stores before the sector miss, stores and reads during its fill from soon after its AR to its held last
  // beat, and a sector miss whose fill fails
  enum Pass { kBefore, kBeforeOwn, kDuring, kReadDuring, kFailed };
  struct Plan {
    Pass pass;
    int offset;
  };
  std::vector<Plan> plans = {{kBefore, 0},  {kBeforeOwn, 0},  {kDuring, 0},      {kDuring, 5},
                             {kDuring, 20}, {kDuring, 80},    {kDuring, 200},    {kDuring, -1},
                             {kReadDuring, 5}, {kReadDuring, -1}, {kFailed, 0}};
  int early_acks = 0;
  for (size_t index = 0; index < plans.size(); index++) {
    const Plan& plan = plans[index];
    bool held = plan.offset < 0;
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(420 + index) % kCfg.sets);
    uint64_t base = line * kLineBytes;
    set_forced_window(tb, 0, base, 12, true);

    // a clean sector is read twice, and the hit drops it from the slice
    do_load(tb, 2, base);
    Completion hit = do_load(tb, 3, base);
    if (hit.status == kStatusOk && !hit.hint) {
      ERROR("%s: pass %zu: the exclusive hit on a clean sector was not hinted, so it was not dropped", name, index);
      continue;
    }

    // sectors 1 and 2 made dirty with bytes that memory does not hold
    Sector data[kSectors]{};
    const uint32_t masks[kSectors] = {0, 0xffffffffu, 0x0ff00ff0u, 0};
    for (int s = 1; s <= 2; s++) {
      data[s] = random_sector(tb.rng);
      for (int byte = 0; byte < kSectorBytes; byte++)
        if (((masks[s] >> byte) & 1u) && tb.mem.read_byte(base + 32 * s + byte) == data[s].b[byte])
          data[s].b[byte] ^= 0x5a;
    }
    auto first_store = tracker();
    auto second_store = tracker();
    auto store_dirty = [&] {
      tb.l1[4]->store(base + 32, masks[1], data[1], kScopeGpu, handler_of(first_store));
      tb.l1[4]->store(base + 64, masks[2], data[2], kScopeGpu, handler_of(second_store));
    };
    auto stored = [&] { return first_store->done && second_store->done; };
    if (plan.pass != kDuring) {
      store_dirty();
      tb.run_until(stored, 4000, "the stores");
    }

    // the sector miss
    uint64_t before = tb.cycle;
    auto miss = tracker();
    if (plan.pass == kFailed) {
      tb.mem.fail_read(line);
      tb.l1[5]->load(base, kScopeGpu, handler_of(miss), kAllowBusError);
      tb.run_until([&] { return miss->done; }, 4000, "the failed sector miss");
      if (miss->done && miss->result.status != kStatusBusError)
        ERROR("%s: pass %zu: the sector miss with SLVERR was answered %s", name, index,
              status_name(miss->result.status));
    } else if (plan.pass == kBefore || plan.pass == kBeforeOwn) {
      tb.l1[plan.pass == kBefore ? 5 : 4]->load(base, kScopeGpu, handler_of(miss));
      tb.run_until([&] { return miss->done; }, 4000, "the sector miss");
    } else {
      if (held) {
        tb.mem.hold_reads(line);
      } else {
        tb.mem.settings.fixed_latency = true;
        tb.mem.settings.latency = 300;
      }
      tb.l1[5]->load(base, kScopeGpu, handler_of(miss));
      if (held) {
        tb.run_until([&] { return tb.mem.beats_left(line) == 1; }, 4000, "the fill to wait for its last beat");
      } else {
        tb.run_until([&] { return tb.mem.first_ar(line, before) != 0; }, 4000, "the AR of the sector miss");
        tb.run(static_cast<uint64_t>(plan.offset));
      }
      std::vector<TrackerPtr> reads;
      if (plan.pass == kDuring) {
        store_dirty();
      } else {
        tb.l1[6]->acquire();
        for (int sm : {4, 6}) {
          reads.push_back(tracker());
          tb.l1[sm]->load(base + 32, kScopeGpu, handler_of(reads.back()));
        }
      }
      tb.run(30);
      tb.mem.release_reads(line);
      tb.run_until(
          [&] {
            for (const TrackerPtr& read : reads)
              if (!read->done) return false;
            return miss->done && stored();
          },
          4000, "the sector miss and the requests during its fill");
      tb.mem.settings.fixed_latency = false;
      uint64_t last = tb.mem.last_beat(line, before);
      for (const TrackerPtr& read : reads)
        if (read->done && read->result.status == kStatusOk && !same_bytes(read->result.data, data[1]))
          ERROR("%s: pass %zu: a read of the dirty sector during the fill of the sector miss returned other bytes",
                name, index);
      if (plan.pass == kDuring) {
        uint64_t accepted = std::max(first_store->result.accept, second_store->result.accept);
        if (!accepted || !last || accepted >= last)
          ERROR("%s: pass %zu: the stores were not accepted while the fill was in flight (accepted @%llu, last beat "
                "@%llu)",
                name, index, (unsigned long long)accepted, (unsigned long long)last);
        if (first_store->result.first_valid < last) early_acks++;
      }
    }
    if (!tb.mem.first_ar(line, before))
      ERROR("%s: pass %zu: the read of the dropped sector did not go to memory, so no sector miss was reached", name,
            index);

    // the dirty bytes survive the fill, and a failed fill leaves the other sectors valid
    uint64_t after = tb.cycle;
    tb.l1[6]->acquire();
    for (int s = 1; s < kSectors; s++) {
      Completion seen = do_load(tb, 6, base + 32 * static_cast<uint64_t>(s));
      if (seen.status == kStatusOk && !same_bytes(seen.data, data[s], masks[s]))
        ERROR("%s: pass %zu: sector %d lost its stored bytes to the fill of the sector miss", name, index, s);
    }
    if (plan.pass == kFailed && tb.mem.first_ar(line, after))
      ERROR("%s: pass %zu: a read of a sector that was valid before the failed fill went to memory @%llu", name,
            index, (unsigned long long)tb.mem.first_ar(line, after));
    tb.apb_write(reg::forced_ctrl(0), 0);
  }
  INFO("%s: %d stores during a fill were acknowledged before its last beat", name, early_acks);
  finish(tb);
}

BXW_TEST(sector_miss_keeps_clean_newer) {
  boot(tb);
  const char* name = "clean newer";
  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings.victim_fills = false;

  // the clean sector is read after the fill of the sector miss, or during it soon after its AR or at
  // its held last beat, and in the last pass it is stored while the fill waits for its last beat
  enum Pass { kAfter, kEarly, kHeld, kStoreDuring };
  for (Pass pass : {kAfter, kEarly, kHeld, kStoreDuring}) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(440 + pass) % kCfg.sets);
    uint64_t base = line * kLineBytes;
    set_forced_window(tb, 0, base, 12, true);

    // the line comes in whole, and system-scope reads of the other sectors hit without dropping them
    uint64_t start = tb.cycle;
    do_load(tb, 2, base, kScopeSystem);
    uint64_t filled = tb.cycle;
    for (int s = 1; s < kSectors; s++) do_load(tb, 2, base + 32 * static_cast<uint64_t>(s), kScopeSystem);
    if (!tb.mem.first_ar(line, start) || tb.mem.first_ar(line, filled)) {
      ERROR("%s: pass %d: the line was not made resident by one fill with every sector valid", name, pass);
      continue;
    }

    // an exclusive hit drops sector 0
    Completion hit = do_load(tb, 3, base);
    if (hit.status == kStatusOk && !hit.hint) {
      ERROR("%s: pass %d: the exclusive hit on clean sector 0 was not hinted, so it was not dropped", name, pass);
      continue;
    }

    // a system-scope store to sector 1 whose write-through fails
    Sector stored = random_sector(tb.rng);
    for (int byte = 0; byte < kSectorBytes; byte++)
      if (tb.mem.read_byte(base + 32 + byte) == stored.b[byte]) stored.b[byte] ^= 0x5a;
    int write = -1;
    auto store = tracker();
    auto issue_store = [&] {
      tb.mem.fail_write(line);
      write = static_cast<int>(tb.ref.write_count());
      tb.l1[4]->store(base + 32, 0xffffffffu, stored, kScopeSystem, handler_of(store), kAllowBusError);
    };
    auto check_store = [&] {
      if (!store->done) return false;
      if (tb.ref.write(write).sm != 4 || tb.ref.write(write).sector != (base + 32) / kSectorBytes) {
        ERROR("%s: pass %d: the store was not the write the reference model recorded next", name, pass);
        return false;
      }
      if (store->result.status != kStatusBusError)
        ERROR("%s: pass %d: the system-scope store whose write-through got SLVERR was answered %s", name, pass,
              status_name(store->result.status));
      if (tb.mem.pending_write_errors())
        ERROR("%s: pass %d: the store was acknowledged without a write-through taking the SLVERR", name, pass);
      return true;
    };
    if (pass != kStoreDuring) {
      issue_store();
      tb.run_until([&] { return store->done; }, 4000, "the system-scope store");
      if (!check_store()) continue;
    }

    // the sector miss, with reads of sector 1 while its fill is in flight
    uint64_t before = tb.cycle;
    auto miss = tracker();
    std::vector<TrackerPtr> reads;
    if (pass == kHeld || pass == kStoreDuring) {
      tb.mem.hold_reads(line);
    } else if (pass == kEarly) {
      tb.mem.settings.fixed_latency = true;
      tb.mem.settings.latency = 300;
    }
    tb.l1[5]->load(base, kScopeGpu, handler_of(miss));
    if (pass == kHeld || pass == kStoreDuring)
      tb.run_until([&] { return tb.mem.beats_left(line) == 1; }, 4000, "the fill to wait for its last beat");
    else
      tb.run_until([&] { return tb.mem.first_ar(line, before) != 0; }, 4000, "the AR of the sector miss");
    if (pass == kStoreDuring) {
      tb.run(5);
      issue_store();
      tb.run(30);
      tb.mem.release_reads(line);
    } else if (pass != kAfter) {
      tb.run(5);
      for (int sm : {6, 7}) {
        tb.l1[sm]->acquire();
        reads.push_back(tracker());
        tb.l1[sm]->load(base + 32, kScopeGpu, handler_of(reads.back()));
      }
      tb.run(30);
      tb.mem.release_reads(line);
    }
    tb.run_until(
        [&] {
          for (const TrackerPtr& read : reads)
            if (!read->done) return false;
          return miss->done && store->done;
        },
        4000, "the sector miss and the requests during its fill");
    if (pass == kStoreDuring && !check_store()) continue;
    tb.mem.settings.fixed_latency = false;
    if (!tb.mem.first_ar(line, before))
      ERROR("%s: pass %d: the read of the dropped sector 0 did not go to memory, so no sector miss was reached", name,
            pass);
    uint64_t last = tb.mem.last_beat(line, before);
    for (const TrackerPtr& read : reads) {
      if (!read->done || read->result.status != kStatusOk) continue;
      if (!last || read->result.accept >= last)
        ERROR("%s: pass %d: a read of sector 1 was not accepted while the fill was in flight", name, pass);
      if (!same_bytes(read->result.data, stored))
        ERROR("%s: pass %d: a read of sector 1 during the fill returned other bytes than the failed write-through",
              name, pass);
    }

    // sector 1 still holds the stored bytes, which memory never took
    uint64_t after = tb.cycle;
    tb.l1[1]->acquire();
    Completion seen = do_load(tb, 1, base + 32);
    if (tb.mem.first_ar(line, after))
      ERROR("%s: pass %d: the read of sector 1 went to memory @%llu, so the line was not kept resident", name, pass,
            (unsigned long long)tb.mem.first_ar(line, after));
    else if (seen.status == kStatusOk && !same_bytes(seen.data, stored))
      ERROR("%s: pass %d: sector 1 lost the bytes of the failed write-through to the fill of the sector miss", name,
            pass);
    tb.ref.keep_in_slice(write, tb.cycle);
    tb.apb_write(reg::forced_ctrl(0), 0);
  }
  finish(tb);
}

BXW_TEST(system_store_fill_error) {
  boot(tb);
  const char* name = "system store fill error";
  auto reads_of = [&](uint64_t line, uint64_t after) {
    int count = 0;
    for (const AxiMemory::Event& event : tb.mem.ar_log)
      if (event.line == line && event.cycle >= after) count++;
    return count;
  };
  auto memory_is_pattern = [&](uint64_t addr) {
    for (int byte = 0; byte < kSectorBytes; byte++)
      if (tb.mem.read_byte(addr + byte) != tb.mem.pattern_byte(addr + byte)) return false;
    return true;
  };
  auto load_is_pattern = [&](const Completion& load, uint64_t addr, uint32_t mask) {
    for (int byte = 0; byte < kSectorBytes; byte++)
      if (((mask >> byte) & 1u) && load.data.b[byte] != tb.mem.pattern_byte(addr + byte)) return false;
    return true;
  };

  // every fill of the line fails, and the store is answered from the first one
  uint64_t line = tb.fresh_line(131);
  uint64_t addr = line * kLineBytes + 32;
  tb.mem.fail_read(line);
  tb.mem.fail_read(line, 3);
  uint64_t start = tb.cycle;
  uint64_t throughs = tb.mem.writethrough_bursts;
  uint32_t mask = 0x0ff00ff0u;
  Completion failed = do_store(tb, 0, addr, mask, random_sector(tb.rng), kScopeSystem, kAllowBusError);
  if (failed.status != kStatusBusError)
    ERROR("%s: store answered %s, expected a bus error", name, status_name(failed.status));
  if (reads_of(line, start) != 1)
    ERROR("%s: the line was read %d times for one failed store, expected once", name, reads_of(line, start));
  if (tb.mem.writethrough_bursts != throughs) ERROR("%s: the failed store was written through", name);
  if (!memory_is_pattern(addr)) ERROR("%s: memory changed by a store whose fill failed", name);

  // a later read takes the second error, so the slice must not have kept the store either
  Completion second = do_load(tb, 1, addr, kScopeSystem, kAllowBusError);
  if (second.status != kStatusBusError)
    ERROR("%s: read answered %s on the DECERR fill", name, status_name(second.status));
  Completion after = do_load(tb, 2, addr, kScopeSystem);
  if (after.status == kStatusOk && !load_is_pattern(after, addr, 0xffffffffu))
    ERROR("%s: the sector holds bytes of a store that was answered with a bus error", name);

  // a store of another sm during a failing fill is held out by the hazard check while the first
  // waits in the replay queue, so it may also be answered after a fetch of its own
  uint64_t shared = tb.fresh_line(132);
  uint64_t shared_addr = shared * kLineBytes + 64;
  tb.mem.fail_read(shared);
  tb.mem.hold_reads(shared);
  start = tb.cycle;
  Completion first_store;
  Completion second_store;
  Sector second_data = random_sector(tb.rng);
  uint32_t second_mask = 0xff000000u;
  int answered = 0;
  tb.l1[3]->store(shared_addr, 0x000000ffu, random_sector(tb.rng), kScopeSystem,
                  [&](const Completion& c) { first_store = c; answered++; }, kAllowBusError);
  tb.run_until([&] { return tb.mem.first_ar(shared, start) != 0; }, 2000, "the read of the shared line");
  tb.l1[4]->store(shared_addr + 32, second_mask, second_data, kScopeSystem,
                  [&](const Completion& c) { second_store = c; answered++; }, kAllowBusError | kAllowOk);
  tb.run(60);
  tb.mem.release_reads(shared);
  tb.run_until([&] { return answered == 2; }, 20000, "both stores of the failing fill");
  if (first_store.status != kStatusBusError)
    ERROR("%s: the store that fetched the failing fill answered %s", name, status_name(first_store.status));
  if (!memory_is_pattern(shared_addr)) ERROR("%s: memory changed by the store whose fill failed", name);
  bool second_performed = second_store.status == kStatusOk;
  if (reads_of(shared, start) != (second_performed ? 2 : 1))
    ERROR("%s: the shared line was read %d times with the second store answered %s", name, reads_of(shared, start),
          status_name(second_store.status));
  for (int byte = 0; byte < kSectorBytes; byte++) {
    bool written = second_performed && ((second_mask >> byte) & 1u);
    uint8_t expected = written ? second_data.b[byte] : tb.mem.pattern_byte(shared_addr + 32 + byte);
    if (tb.mem.read_byte(shared_addr + 32 + byte) != expected) {
      ERROR("%s: memory byte %d of the second store is %#x, expected %#x", name, byte,
            tb.mem.read_byte(shared_addr + 32 + byte), expected);
      break;
    }
  }
  INFO("%s: the store during the failing fill was %s", name,
       second_performed ? "performed after its own fetch" : "answered by the failed fill");

  // only the first fill fails, and a later store of the line is performed
  uint64_t retry = tb.fresh_line(133);
  uint64_t retry_addr = retry * kLineBytes;
  tb.mem.fail_read(retry);
  Completion lost = do_store(tb, 5, retry_addr, 0x0000ffffu, random_sector(tb.rng), kScopeSystem, kAllowBusError);
  if (lost.status != kStatusBusError) ERROR("%s: first store answered %s", name, status_name(lost.status));
  Sector data = random_sector(tb.rng);
  uint32_t kept_mask = 0x00ffff00u;
  start = tb.cycle;
  do_store(tb, 5, retry_addr, kept_mask, data, kScopeSystem);
  if (reads_of(retry, start) != 1) ERROR("%s: the retried line was not fetched again", name);
  for (int byte = 0; byte < kSectorBytes; byte++) {
    uint8_t expected = ((kept_mask >> byte) & 1u) ? data.b[byte] : tb.mem.pattern_byte(retry_addr + byte);
    if (tb.mem.read_byte(retry_addr + byte) != expected) {
      ERROR("%s: memory byte %d after the performed store is %#x, expected %#x", name, byte,
            tb.mem.read_byte(retry_addr + byte), expected);
      break;
    }
  }
  Completion merged = do_load(tb, 6, retry_addr, kScopeSystem);
  if (merged.status == kStatusOk && !load_is_pattern(merged, retry_addr, ~kept_mask))
    ERROR("%s: bytes of the failed store appear beside the performed one", name);
  if (tb.mem.pending_read_errors() != 0)
    ERROR("%s: %d injected errors were never taken", name, tb.mem.pending_read_errors());
  finish(tb);
}

BXW_TEST(system_store_later_fill_error) {
  boot(tb);
  const char* name = "system store later fill error";
  const int rounds = 8;
  int store_errors = 0;
  int read_errors = 0;
  int failed_fills = 0;
  int overlaps = 0;

  for (int round = 0; round < rounds; round++) {
    uint32_t set = static_cast<uint32_t>(140 + round) % kCfg.sets;
    uint64_t line = tb.fresh_line(set);
    uint64_t start = tb.cycle;
    uint64_t errors_before = tb.mem.read_error_count;

    // a read fetches the line while the system-scope store waits for that fill
    tb.mem.hold_reads(line);
    tb.l1[0]->load(line * kLineBytes, kScopeGpu);
    if (!tb.run_until([&] { return tb.mem.first_ar(line, start) != 0; }, 2000, "the first fetch of the line")) break;
    Completion store;
    bool store_done = false;
    tb.l1[1]->store(line * kLineBytes + 32, 0x00ffff00u, random_sector(tb.rng), kScopeSystem,
                    [&](const Completion& c) {
                      store = c;
                      store_done = true;
                    },
                    kAllowOk | kAllowBusError);
    tb.run(20);

    // the next fetch of the line fails, and the first one completes
    tb.mem.fail_read(line);
    tb.mem.release_reads(line);
    tb.run(static_cast<uint64_t>(round * 3));

    // a system-scope atomic takes the line out of the slice, and a later read fetches it again
    tb.l1[2]->atomic(line * kLineBytes + 64, kAmoAdd, 0, 0, 0, kScopeSystem);
    tb.run(6);
    Completion later;
    bool later_done = false;
    tb.l1[kCfg.num_sm - 1]->load(line * kLineBytes + 96, kScopeGpu,
                                 [&](const Completion& c) {
                                   later = c;
                                   later_done = true;
                                 },
                                 kAllowOk | kAllowBusError);
    if (!tb.run_until([&] { return store_done && later_done; }, 20000, "the store and the later read")) break;
    tb.drain();

    // one fill failed at most, and it answers only the requests that fetched or met it
    int failed = static_cast<int>(tb.mem.read_error_count - errors_before);
    failed_fills += failed;
    bool store_error = store.status == kStatusBusError;
    bool later_error = later.status == kStatusBusError;
    store_errors += store_error;
    uint64_t refetch = tb.mem.first_ar(line, tb.mem.first_ar(line, start) + 1);
    if (failed && refetch && refetch < store.first_valid) overlaps++;
    read_errors += later_error;
    if (store_error && later_error)
      ERROR("%s: round %d, one failed fill answered both the store, whose own fill succeeded, and a later read", name,
            round);
    if (failed > 1) ERROR("%s: round %d, %d fills failed with one error injected", name, round, failed);
    if ((store_error || later_error) && !failed)
      ERROR("%s: round %d, a bus error without a failed fill", name, round);
    DEBUG("%s: round %d, store %s, later read %s, failed fill %d", name, round, status_name(store.status),
          status_name(later.status), failed);
  }
  INFO("%s: %d rounds, %d failed fills (%d fetched before the store was answered), %d stores and %d later reads "
       "answered with a bus error",
       name, rounds, failed_fills, overlaps, store_errors, read_errors);
  if (failed_fills == 0) ERROR("%s: no later fill of the line failed, so the case was not reached", name);
  finish(tb);
}

BXW_TEST(system_store_older_fill_error) {
  boot(tb);
  const char* name = "system store older fill error";
  const int rounds = 12;
  int reached = 0;
  int store_errors = 0;
  int failed_fills = 0;

  for (int round = 0; round < rounds; round++) {
    uint32_t set = static_cast<uint32_t>(160 + round) % kCfg.sets;
    uint64_t line = tb.fresh_line(set);
    uint64_t base = line * kLineBytes;
    uint64_t start = tb.cycle;
    uint64_t errors_before = tb.mem.read_error_count;

    // a read starts the first fill, which is held at the memory
    tb.mem.hold_reads(line);
    tb.l1[0]->load(base, kScopeGpu);
    if (!tb.run_until([&] { return tb.mem.first_ar(line, start) != 0; }, 2000, "the first fetch of the line")) break;

    // an atomic and a read of the line wait ahead of the store, and the store meets the first fill
    tb.l1[2]->atomic(base + 64, kAmoAdd, 0, 1, 0, kScopeSystem);
    tb.run(static_cast<uint64_t>(2 + round % 4));
    Completion older;
    bool older_done = false;
    tb.l1[3]->load(base + 96, kScopeGpu,
                   [&](const Completion& c) {
                     older = c;
                     older_done = true;
                   },
                   kAllowOk | kAllowBusError);
    tb.run(static_cast<uint64_t>(2 + round / 4));
    Sector data = random_sector(tb.rng);
    const uint32_t mask = 0x00ffff00u;
    Completion store;
    bool store_done = false;
    tb.l1[1]->store(base + 32, mask, data, kScopeSystem,
                    [&](const Completion& c) {
                      store = c;
                      store_done = true;
                    },
                    kAllowOk | kAllowBusError);
    tb.run(20);

    // the first fill completes, and the next fetch of the line fails
    tb.mem.fail_read(line);
    tb.mem.release_reads(line);
    if (!tb.run_until([&] { return store_done && older_done; }, 20000, "the store and the older read")) break;
    tb.drain();

    int failed = static_cast<int>(tb.mem.read_error_count - errors_before);
    uint64_t first = tb.mem.first_ar(line, start);
    uint64_t refetch = tb.mem.first_ar(line, first + 1);
    bool store_error = store.status == kStatusBusError;
    failed_fills += failed;
    store_errors += store_error;
    if (failed && refetch > store.accept && refetch < store.first_valid) reached++;

    // a bus error needs a failed fill that started while the store waited
    if (failed > 1) ERROR("%s: round %d, %d fills failed with one error injected", name, round, failed);
    if (store_error && !(failed && refetch > store.accept && refetch < store.first_valid))
      ERROR("%s: round %d, store answered with a bus error without a failed fill during its wait", name, round);

    // an answered store is written through, a failed one leaves memory alone
    for (int byte = 0; byte < kSectorBytes; byte++) {
      uint64_t addr = base + 32 + static_cast<uint64_t>(byte);
      bool written = !store_error && ((mask >> byte) & 1u);
      uint8_t expected = written ? data.b[byte] : tb.mem.pattern_byte(addr);
      if (tb.mem.read_byte(addr) != expected) {
        ERROR("%s: round %d, memory byte %d of the store is %#x, expected %#x with the store answered %s", name,
              round, byte, tb.mem.read_byte(addr), expected, status_name(store.status));
        break;
      }
    }
    DEBUG("%s: round %d, store %s, older read %s, failed fill %d, refetch @%llu", name, round,
          status_name(store.status), status_name(older.status), failed, (unsigned long long)refetch);
  }
  INFO("%s: %d rounds, %d failed fills, %d started while the store waited, %d stores answered with a bus error",
       name, rounds, failed_fills, reached, store_errors);
  if (reached == 0) ERROR("%s: no failed fill started while the store waited, so the case was not reached", name);
  finish(tb);
}
