#include <algorithm>
#include <cstring>
#include <memory>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"

BXW_TEST(review_r16_read_waits_for_job) {
  boot(tb);
  const char* name = "r16";
  uint64_t window_start = throttle(tb, 1, 4000);
  uint64_t x = tb.fresh_line(250 % kCfg.sets);
  uint64_t flag = tb.fresh_line(251 % kCfg.sets);
  spend_token(tb, 1, 3, 252 % kCfg.sets, name);

  // sm1 keeps its tracked copy of x for long after the invalidation arrives, so the job stays live
  expect_tracked(do_load(tb, 1, x * kLineBytes), name);
  ack_delay(tb, 1, 1500);
  Sector data = random_sector(tb.rng);
  auto store = tracker();
  tb.l1[0]->store(x * kLineBytes, 0xffffffffu, data, kScopeGpu, handler_of(store));
  tb.run(30);
  if (received_invalidation(tb, 1, x)) ERROR("%s: sm1 received the invalidation of x without a token", name);

  // sm2 reads x while the store waits for sm1's next window
  auto early = tracker();
  tb.l1[2]->load(x * kLineBytes, kScopeGpu, handler_of(early));
  tb.run_until([&] { return early->done; }, 9000, "sm2's read of x");
  tb.run_until([&] { return received_invalidation(tb, 1, x); }, 9000, "sm1's invalidation of x");
  uint64_t sent = tb.l1[1]->receive_cycle(x);

  // sm4 reads x while sm1's invalidation is unacknowledged
  auto read = tracker();
  tb.l1[4]->load(x * kLineBytes, kScopeGpu, handler_of(read));
  tb.run_until([&] { return read->done; }, 9000, "sm4's read of x");
  uint64_t sm1_ack = tb.l1[1]->ack_cycle(x);
  if (early->done && early->result.status == kStatusOk) {
    // the order of this read and the store is free, but a read that returns the new x came after the store
    if (same_bytes(early->result.data, data) && (!sm1_ack || early->result.first_valid <= sm1_ack))
      ERROR("%s: sm2 got the new x at %llu before sm1 acknowledged its invalidation (at %llu)", name,
            (unsigned long long)early->result.first_valid, (unsigned long long)sm1_ack);
    if (!same_bytes(early->result.data, data))
      INFO("%s: sm2's read was performed before the store and returned the old x", name);
  }
  if (read->done && read->result.status == kStatusOk) {
    if (!sent || read->result.accept < sent || (sm1_ack && read->result.accept >= sm1_ack))
      ERROR("%s: sm4's read was not accepted while sm1's invalidation was outstanding, so the case was not reached",
            name);

    // the store was performed before its job sent the invalidation, so this read comes after it
    if (!same_bytes(read->result.data, data)) ERROR("%s: sm4's read returned the old x during the job", name);
    if (!sm1_ack || read->result.first_valid <= sm1_ack)
      ERROR("%s: sm4 got x at %llu before sm1 acknowledged its invalidation (at %llu)", name,
            (unsigned long long)read->result.first_valid, (unsigned long long)sm1_ack);
    if (read->result.tracked) ERROR("%s: sm4's read was delivered tracked while x had a live job", name);
  }
  INFO("%s: window from %llu, sm1's invalidation @%llu, sm4's read accepted @%llu, sm1 acknowledged @%llu", name,
       (unsigned long long)window_start, (unsigned long long)sent, (unsigned long long)read->result.accept,
       (unsigned long long)sm1_ack);

  // sm4 publishes a flag, sm1 acquires it and loads x
  do_store(tb, 4, flag * kLineBytes, 0x1u, random_sector(tb.rng));
  tb.run_until([&] { return store->done; }, 9000, "the store to x");
  tb.l1[1]->acquire();
  do_load(tb, 1, flag * kLineBytes);
  Completion seen = do_load(tb, 1, x * kLineBytes);
  if (seen.status == kStatusOk && !same_bytes(seen.data, data))
    ERROR("%s: sm1 loads the old x after acquiring the flag published by sm4", name);
  ack_delay(tb, 1, 4);
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  finish(tb);
}

BXW_TEST(review_r17_refetch_during_eviction) {
  boot(tb);
  const char* name = "r17";
  uint32_t set = 260 % kCfg.sets;
  uint64_t x = tb.fresh_line(set);
  do_store(tb, 2, x * kLineBytes + 32, 0xffffffffu, random_sector(tb.rng));
  expect_tracked(do_load(tb, 1, x * kLineBytes), name);
  ack_delay(tb, 1, 1500);

  // evict x while sm1's invalidation is slow
  for (int i = 0; i < 3 * kCfg.ways; i++) tb.l1[3 + i % (kCfg.num_sm - 3)]->load(tb.fresh_line(set) * kLineBytes);
  tb.run_until([&] { return received_invalidation(tb, 1, x); }, 4000, "the eviction invalidation of x");
  uint64_t evicted = tb.l1[1]->receive_cycle(x);

  // x is fetched again by sm2 and read by sm1 while the eviction job is live
  auto refetch = tracker();
  tb.l1[2]->load(x * kLineBytes + 64, kScopeGpu, handler_of(refetch));
  tb.run_until([&] { return refetch->done; }, 6000, "the refetch of x");
  uint64_t sm1_ack = tb.l1[1]->ack_cycle(x);
  uint64_t ar = evicted ? tb.mem.first_ar(x, evicted) : 0;
  if (evicted && refetch->done) {
    if (refetch->result.accept >= sm1_ack && sm1_ack)
      ERROR("%s: the refetch was accepted after sm1 acknowledged, so the case was not reached", name);
    if (!ar || !sm1_ack || ar <= sm1_ack)
      ERROR("%s: x was read from memory @%llu while sm1's eviction invalidation was unacknowledged until @%llu",
            name, (unsigned long long)ar, (unsigned long long)sm1_ack);
  }
  ack_delay(tb, 1, 4);
  tb.drain();
  Completion again = do_load(tb, 1, x * kLineBytes);
  uint64_t received_before = tb.l1[1]->received.size();
  Sector data = random_sector(tb.rng);
  do_store(tb, 0, x * kLineBytes, 0xffffffffu, data);
  if (again.tracked && tb.l1[1]->received.size() == received_before)
    ERROR("%s: sm1's new tracked copy got no invalidation from the store", name);
  tb.l1[1]->acquire();
  Completion seen = do_load(tb, 1, x * kLineBytes);
  if (seen.status == kStatusOk && !same_bytes(seen.data, data)) ERROR("%s: sm1 misses the store after the refetch", name);
  finish(tb);
}

BXW_TEST(review_r18_late_job_done) {
  boot(tb);
  const char* name = "r18";
  int reached = 0;
  int during = 0;
  for (int offset = -5; offset <= 5; offset++) {
    uint64_t x = tb.fresh_line(static_cast<uint32_t>(270 + offset + 5) % kCfg.sets);
    uint64_t addr = x * kLineBytes;
    for (int sm = 0; sm < 3; sm++) expect_tracked(do_load(tb, sm, addr), name);
    ack_delay(tb, 0, 1200);
    ack_delay(tb, 1, 20);
    ack_delay(tb, 2, 40);

    // sm0 stays a sharer, sm3's store is timed to the last acknowledge of the first job
    uint64_t start = tb.cycle;
    tb.l1[0]->store(addr, 0xffu, random_sector(tb.rng));
    if (!tb.run_until([&] { return received_invalidation(tb, 2, x, start); }, 2000, "the first job")) break;
    uint64_t last_ack = tb.l1[2]->receive_cycle(x, start) + 1 + 40;
    auto second = tracker();
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(last_ack) + offset), [&, addr, second] {
      tb.l1[3]->store(addr, 0xff00u, random_sector(tb.rng), kScopeGpu, handler_of(second));
    });
    tb.run(static_cast<uint64_t>(static_cast<int64_t>(last_ack) + offset + 12) - tb.cycle);

    // reads soon after and long after the second store, while sm0's invalidation is unacknowledged
    auto soon = tracker();
    auto later = tracker();
    tb.l1[4]->load(addr + 32, kScopeGpu, handler_of(soon));
    tb.at(tb.cycle + 150, [&, addr, later] { tb.l1[5]->load(addr + 32, kScopeGpu, handler_of(later)); });
    tb.run_until([&] { return soon->done && later->done && second->done; }, 6000, "the reads during the second job");
    uint64_t sm0_ack = tb.l1[0]->ack_cycle(x, start);
    uint64_t sm0_received = tb.l1[0]->receive_cycle(x, start);
    std::vector<std::pair<int, uint64_t>> tracked_readers;
    if (!sm0_received) {
      ERROR("%s: offset %d: sm0 was never invalidated, so no second job existed", name, offset);
    } else {
      if (second->done && std::abs(static_cast<int64_t>(second->result.accept) - static_cast<int64_t>(last_ack)) <= 6)
        reached++;
      int reader = 4;
      for (auto* read : {soon.get(), later.get()}) {
        int sm = reader++;
        if (!read->done || read->result.status != kStatusOk) continue;

        // a read accepted while sm0's invalidation is out is performed during the job or after it
        if (sm0_received <= read->result.accept && (!sm0_ack || sm0_ack > read->result.accept)) {
          during++;
          if (!sm0_ack || read->result.first_valid <= sm0_ack)
            ERROR("%s: offset %d: read data sent @%llu before the job completed @%llu", name, offset,
                  (unsigned long long)read->result.first_valid, (unsigned long long)sm0_ack);
        }
        if (read->result.tracked) tracked_readers.push_back({sm, read->result.first_valid});
      }
    }
    for (int sm = 0; sm < 3; sm++) ack_delay(tb, sm, 4);
    tb.drain();

    // a reader delivered tracked, even late, is a sharer that the next store must invalidate
    Completion follow = do_store(tb, 6, addr + 64, 0xf0u, random_sector(tb.rng));
    for (auto& entry : tracked_readers) {
      uint64_t ack = tb.l1[entry.first]->ack_cycle(x, entry.second);
      if (!ack || ack >= follow.first_valid)
        ERROR("%s: offset %d: sm%d was delivered x tracked @%llu, but the next store was answered @%llu without "
              "its acknowledge",
              name, offset, entry.first, (unsigned long long)entry.second, (unsigned long long)follow.first_valid);
    }
  }
  if (!during) ERROR("%s: no read was accepted while the second job was live", name);
  if (!reached) ERROR("%s: no second store was accepted within 6 cycles of the first job's last acknowledge", name);
  finish(tb);
}

BXW_TEST(review_r20_system_store_clean) {
  boot(tb);
  const char* name = "r20";
  uint32_t set = 280 % kCfg.sets;
  std::vector<uint64_t> lines;
  for (int pass = 0; pass < 2; pass++) {
    uint64_t line = tb.fresh_line(set);
    uint64_t addr = line * kLineBytes;
    lines.push_back(line);
    do_load(tb, 0, addr);
    if (pass == 1) do_store(tb, 1, addr, 0xffff0000u, random_sector(tb.rng));

    // the host writes the sector once the write-through has its B response
    uint8_t host[kSectorBytes];
    for (auto& byte : host) byte = static_cast<uint8_t>(tb.rng.next());
    bool written = false;
    tb.mem.on_writethrough_b = [&, addr, line](uint64_t b_line, uint64_t cycle) {
      if (written || b_line != line) return;
      written = true;
      for (int i = 0; i < kSectorBytes; i++) tb.mem.write_byte(addr + i, host[i]);
      tb.ref.host_write(cycle, addr, host, kSectorBytes);
    };
    do_store(tb, 2, addr, 0x0000ffffu, random_sector(tb.rng), kScopeSystem);
    tb.mem.on_writethrough_b = nullptr;
    if (!written) ERROR("%s: pass %d: the system-scope store gave no write-through", name, pass);

    // evicting the line must not write the sector back over the host's bytes
    for (int i = 0; i < 3 * kCfg.ways; i++) tb.l1[3 + i % (kCfg.num_sm - 3)]->load(tb.fresh_line(set) * kLineBytes);
    tb.drain();
    for (int i = 0; i < kSectorBytes; i++)
      if (tb.mem.read_byte(addr + i) != host[i]) {
        ERROR("%s: pass %d: memory byte %d lost the host's value after the eviction", name, pass, i);
        break;
      }
  }
  finish(tb, lines);
}

BXW_TEST(review_r21_epoch_wrap) {
  boot(tb);
  const char* name = "r21";
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  uint32_t set = 290 % kCfg.sets;
  uint64_t x = tb.fresh_line(set);
  uint64_t addr = x * kLineBytes;
  do_load(tb, 1, addr);

  // the hinted response waits at sm0's port across four epoch advances
  L1& cache = *tb.l1[0];
  cache.settings.rsp_ready = 0.0;
  auto hinted = tracker();
  cache.load(addr, kScopeGpu, handler_of(hinted));
  tb.run(40);
  uint64_t epoch = cache.epoch();

  // meanwhile the line is written and evicted
  Sector data = random_sector(tb.rng);
  do_store(tb, 2, addr, 0xffffffffu, data);
  for (int i = 0; i < 3 * kCfg.ways; i++) tb.l1[3 + i % (kCfg.num_sm - 3)]->load(tb.fresh_line(set) * kLineBytes);
  tb.run_until([&] { return cache.epoch() >= epoch + 4; }, 5 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "four epoch advances");
  uint64_t cleared = cache.stale_hints_cleared;
  cache.settings.rsp_ready = 1.0;
  tb.run_until([&] { return hinted->done; }, 200, "the held response");
  cache.settings.rsp_ready = 0.8;
  if (hinted->done) {
    if (!hinted->result.hint) ERROR("%s: exclusive read delivered without a hint", name);
    if (hinted->result.hint && cache.stale_hints_cleared == cleared)
      ERROR("%s: the L1 model kept the hint of a response four epochs old", name);
  }

  // a victim fill with the old epoch and the old data must be dropped
  uint64_t fills = cache.victim_fills;
  cache.drop_all();
  if (cache.victim_fills != fills) ERROR("%s: the L1 model sent a victim fill for a stale hint", name);
  uint64_t kept_before = read_counter(tb, 3);
  auto fill = tracker();
  cache.raw_victim_fill(addr, hinted->result.data, hinted->result.epoch, handler_of(fill));
  tb.run_until([&] { return fill->done; }, 3000, "the victim fill acknowledge");
  if (read_counter(tb, 3) != kept_before) ERROR("%s: the victim fill four epochs old was counted as kept", name);
  tb.l1[3]->acquire();
  Completion seen = do_load(tb, 3, addr);
  if (seen.status == kStatusOk && !same_bytes(seen.data, data))
    ERROR("%s: a victim fill four epochs old overwrote the store", name);
  finish(tb);
}

BXW_TEST(review_r3_exclusive_targets) {
  boot(tb);
  const char* name = "r3";
  for (int pass = 0; pass < 3; pass++) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(300 + pass) % kCfg.sets);
    uint64_t addr = line * kLineBytes + 32;
    set_forced_window(tb, 0, line * kLineBytes, 12, true);
    tb.mem.hold_reads(line);
    auto first = tracker();
    auto second = tracker();
    auto store = tracker();
    tb.l1[1]->load(addr, kScopeGpu, handler_of(first));
    tb.l1[2]->load(addr, kScopeGpu, handler_of(second));
    Sector data = random_sector(tb.rng);
    tb.l1[3]->store(addr, 0x00ffff00u, data, kScopeGpu, handler_of(store));
    if (pass == 2) tb.l1[4]->load(addr, kScopeSystem);
    tb.run_until([&] { return tb.mem.beats_left(line) == 1; }, 3000, "the fill to reach its last beat");
    tb.run(20);
    tb.mem.release_reads(line);
    if (!tb.run_until([&] { return first->done && second->done && store->done; }, 4000, "the three targets"))
      ERROR("%s: pass %d: a target of the exclusive miss never completed", name, pass);
    for (auto* read : {first.get(), second.get()})
      if (read->done && read->result.status == kStatusOk && !read->result.hint)
        ERROR("%s: pass %d: read target of an exclusive line delivered without a hint", name, pass);
    tb.l1[5]->acquire();
    Completion after = do_load(tb, 5, addr);
    if (after.status == kStatusOk && !same_bytes(after.data, data, 0x00ffff00u))
      ERROR("%s: pass %d: the store target is missing", name, pass);
    tb.apb_write(reg::forced_ctrl(0), 0);
  }
  finish(tb);
}

BXW_TEST(review_r6_budget_refill) {
  boot(tb);
  const char* name = "r6";
  throttle(tb, 1, 4000);
  uint32_t set = 310 % kCfg.sets;
  spend_token(tb, 1, 3, 311 % kCfg.sets, name);
  uint64_t x = tb.fresh_line(set);
  expect_tracked(do_load(tb, 1, x * kLineBytes), name);

  // a non-sharer's store empties the sharers while sm1's invalidation waits for a token
  tb.l1[0]->store(x * kLineBytes, 0x1u, random_sector(tb.rng));
  tb.run(30);
  uint64_t flood = tb.cycle;
  // system-scope reads are never tracked, so evicting them needs no token
  for (int i = 0; i < 3 * kCfg.ways; i++)
    tb.l1[4 + i % (kCfg.num_sm - 4)]->load(tb.fresh_line(set) * kLineBytes, kScopeSystem);
  tb.run(400);
  Sector data = random_sector(tb.rng);
  auto store = tracker();
  tb.l1[2]->store(x * kLineBytes, 0xffffffffu, data, kScopeGpu, handler_of(store));
  tb.run_until([&] { return store->done; }, 9000, "sm2's store to x");
  uint64_t sm1_ack = tb.l1[1]->ack_cycle(x);
  if (tb.l1[1]->receive_cycle(x) < flood + 400 && tb.l1[1]->receive_cycle(x))
    ERROR("%s: sm1's invalidation was sent before the misses, so the budget did not hold it", name);
  if (store->done && (!sm1_ack || store->result.first_valid <= sm1_ack))
    ERROR("%s: sm2's store acknowledged @%llu while sm1's invalidation of x was unacknowledged until @%llu", name,
          (unsigned long long)store->result.first_valid, (unsigned long long)sm1_ack);
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  finish(tb);
}

BXW_TEST(review_r8_inclusive_stream) {
  boot(tb);
  for (auto& cache : tb.l1) {
    cache->settings.caching = false;
    cache->settings.rsp_ready = 1.0;
    cache->settings.max_outstanding = 24;
  }
  tb.mem.settings.ar_ready = 1.0;
  tb.mem.settings.aw_ready = 1.0;
  tb.mem.settings.w_ready = 1.0;
  tb.mem.settings.r_idle = 0.0;
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 400;

  // primary misses into 16 sets, so tracked lines are evicted once the sets are full
  const int sets = 16;
  uint64_t next = 0;
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (tb.l1[sm]->can_issue())
        tb.l1[sm]->load(tb.fresh_line(static_cast<uint32_t>((next++ % sets) * 31 % kCfg.sets)) * kLineBytes);
  });
  tb.run(static_cast<uint64_t>(sets * kCfg.ways * kBeatsPerLine) + 1500);
  uint64_t start = tb.mem.r_beats;
  uint64_t invalidations = 0;
  for (auto& cache : tb.l1) invalidations += cache->invalidations;
  const uint64_t window = 4000;
  tb.run(window);
  tb.hooks.pop_back();
  uint64_t during = 0;
  for (auto& cache : tb.l1) during += cache->invalidations;
  during -= invalidations;
  tb.report("inclusive stream invalidations per cycle", static_cast<double>(during) / window);
  tb.measure("inclusive stream with tracked victims (R beats per cycle)",
             static_cast<double>(tb.mem.r_beats - start) / window, ">=", 0.85);
  if (during == 0) ERROR("r8: the inclusive stream evicted no tracked line");
  tb.drain(30000);
  tb.mem.settings.fixed_latency = false;
  tb.check(false);
}

BXW_TEST(review_r10_victim_epochs) {
  boot(tb);
  const char* name = "r10";
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  uint32_t set = 320 % kCfg.sets;
  uint64_t x = tb.fresh_line(set);
  uint64_t addr = x * kLineBytes + 64;
  do_load(tb, 1, addr);
  Completion hinted = do_load(tb, 0, addr);
  if (hinted.status == kStatusOk && !hinted.hint) ERROR("%s: exclusive hit on a clean sector not hinted", name);
  tb.l1[0]->settings.victim_fills = false;
  tb.l1[0]->drop_all();

  Sector data = random_sector(tb.rng);
  do_store(tb, 2, addr, 0xffffffffu, data);
  for (int i = 0; i < 3 * kCfg.ways; i++) tb.l1[3 + i % (kCfg.num_sm - 3)]->load(tb.fresh_line(set) * kLineBytes);
  tb.drain();

  // the fill waits at a port blocked by a full response queue while the epoch advances
  uint64_t epoch = tb.l1[0]->epoch();
  L1& cache = *tb.l1[0];
  cache.settings.rsp_ready = 0.0;
  for (int i = 0; i < 8; i++) cache.load(tb.fresh_line(static_cast<uint32_t>(321 + i) % kCfg.sets) * kLineBytes);
  uint64_t kept_before = read_counter(tb, 3);
  auto fill = tracker();
  cache.raw_victim_fill(addr, hinted.data, hinted.epoch, handler_of(fill));
  tb.run_until([&] { return cache.epoch() >= epoch + 4; }, 5 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "four epoch advances");
  cache.settings.rsp_ready = 0.8;
  tb.run_until([&] { return fill->done; }, 3000, "the victim fill acknowledge");
  tb.drain();
  if (read_counter(tb, 3) != kept_before) ERROR("%s: the stale victim fill was counted as kept", name);
  if (fill->done && fill->result.accept < tb.first_epoch_advance() + (hinted.epoch + 1) * kCfg.epoch_cycles)
    INFO("%s: the fill was accepted before epoch_o reached %llu, so only the store rule was needed to drop it", name,
         (unsigned long long)(hinted.epoch + 2));
  INFO("%s: fill accepted @%llu, acknowledged @%llu, hint epoch %llu", name, (unsigned long long)fill->result.accept,
       (unsigned long long)fill->result.done, (unsigned long long)hinted.epoch);
  for (int sm = 4; sm < 6; sm++) {
    tb.l1[sm]->acquire();
    Completion seen = do_load(tb, sm, addr);
    if (seen.status == kStatusOk && !same_bytes(seen.data, data))
      ERROR("%s: a victim fill held across epoch advances overwrote the store", name);
  }
  finish(tb);
}

BXW_TEST(review_r11_ack_meets_store) {
  boot(tb);
  const char* name = "r11";
  int reached = 0;
  std::vector<uint64_t> others;
  for (int i = 0; i < 6; i++) others.push_back(tb.fresh_line(static_cast<uint32_t>(330 + i) % kCfg.sets));
  for (int offset = -6; offset <= 6; offset++) {
    uint64_t x = tb.fresh_line(static_cast<uint32_t>(340 + offset + 6) % kCfg.sets);
    uint64_t addr = x * kLineBytes;
    expect_tracked(do_load(tb, 0, addr), name);
    expect_tracked(do_load(tb, 1, addr), name);
    for (uint64_t other : others) do_load(tb, 6, other * kLineBytes);
    ack_delay(tb, 1, 30);
    ack_delay(tb, 6, 300);

    // sm0 stays a sharer, so a store merging after the job completed would invalidate it under a stale index
    uint64_t start = tb.cycle;
    tb.l1[0]->store(addr, 0xfu, random_sector(tb.rng));
    if (!tb.run_until([&] { return received_invalidation(tb, 1, x, start); }, 2000, "the first job")) break;
    uint64_t ack = tb.l1[1]->receive_cycle(x, start) + 1 + 30;
    auto second = tracker();
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(ack) + offset), [&, addr, second] {
      tb.l1[2]->store(addr, 0xf0u, random_sector(tb.rng), kScopeGpu, handler_of(second));
    });
    // new jobs for other lines are created around the acknowledge to take freed indices
    for (int i = 0; i < static_cast<int>(others.size()); i++)
      tb.at(ack - 3 + static_cast<uint64_t>(i), [&, i] {
        tb.l1[7]->store(others[static_cast<size_t>(i)] * kLineBytes, 0x1u, random_sector(tb.rng));
      });
    tb.run_until([&] { return second->done; }, 4000, "the store that meets the acknowledge");
    if (second->done && std::abs(static_cast<int64_t>(second->result.accept) - static_cast<int64_t>(ack)) <= 4)
      reached++;

    // sm0 stayed a sharer after its own store, so sm2's store must invalidate it once and wait for it
    uint64_t sm0_ack = tb.l1[0]->ack_cycle(x, start);
    if (second->done && (!sm0_ack || sm0_ack >= second->result.first_valid))
      ERROR("%s: offset %d: sm2's store answered @%llu, sm0 acknowledged its invalidation @%llu", name, offset,
            (unsigned long long)second->result.first_valid, (unsigned long long)sm0_ack);
    int sm0_invalidations = 0;
    for (const L1::Event& event : tb.l1[0]->received)
      if (event.line == x && event.cycle >= start) sm0_invalidations++;
    if (sm0_invalidations != 1)
      ERROR("%s: offset %d: sm0 got %d invalidations of x for the two stores", name, offset, sm0_invalidations);
    ack_delay(tb, 1, 4);
    ack_delay(tb, 6, 4);
    tb.drain();
    for (uint64_t other : others) do_load(tb, 6, other * kLineBytes);
  }
  if (!reached) ERROR("%s: no store was accepted within 4 cycles of the acknowledge", name);
  finish(tb);
}

BXW_TEST(review_r12_flag_line) {
  boot(tb);
  const char* name = "r12";
  uint64_t flag = tb.fresh_line(350 % kCfg.sets) * kLineBytes;
  for (auto& cache : tb.l1) cache->settings.caching = false;
  for (int round = 0; round < 16; round++) {
    int writer = round % 2;
    int other = 1 - writer;
    expect_tracked(do_load(tb, other, flag), name);
    tb.drain();
    uint64_t writer_before = tb.l1[writer]->invalidations;
    uint64_t other_before = tb.l1[other]->invalidations;
    do_store(tb, writer, flag, 0xffu << (8 * (round % 4)), random_sector(tb.rng));
    tb.drain();
    if (tb.l1[other]->invalidations != other_before + 1)
      ERROR("%s: round %d: sm%d got %llu invalidations for one store to its tracked flag line", name, round, other,
            (unsigned long long)(tb.l1[other]->invalidations - other_before));
    if (tb.l1[writer]->invalidations != writer_before)
      ERROR("%s: round %d: the writer sm%d was invalidated by its own store", name, round, writer);
  }

  // a multi-sm same-address atomic stream with tracked readers of the line
  uint64_t word = tb.fresh_line(351 % kCfg.sets) * kLineBytes + 16;
  do_load(tb, 0, word);
  int issued = 0;
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm && issued < 40 * kCfg.num_sm; sm++) {
      if (!tb.l1[sm]->can_issue() || !tb.rng.chance(0.5)) continue;
      if (tb.rng.chance(0.2))
        tb.l1[sm]->load(word - 16);
      else
        tb.l1[sm]->atomic(word, kAmoAdd, 0, tb.rng.next() | 1, 0);
      issued++;
    }
  });
  tb.run_until([&] { return issued >= 40 * kCfg.num_sm; }, 60000, "the atomic stream to be issued");
  tb.hooks.pop_back();
  if (!tb.drain(30000)) ERROR("%s: the multi-SM atomic stream did not drain", name);
  finish(tb, {line_of(word)});
}
