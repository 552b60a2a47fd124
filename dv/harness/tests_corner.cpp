#include <algorithm>
#include <cstring>
#include <memory>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"

BXW_TEST(corner_victim_fill_meets_mshr_store) {
  boot(tb);
  const char* name = "victim fill against a store in an MSHR";
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  int held = 0;
  for (int delay = -3; delay <= 16; delay++) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(360 + delay + 3) % kCfg.sets);
    uint64_t addr = line * kLineBytes + 32;
    do_load(tb, 1, addr);
    Completion hinted = do_load(tb, 0, addr);
    if (hinted.status == kStatusOk && !hinted.hint) ERROR("%s: exclusive hit on a clean sector not hinted", name);

    // the store misses on the dropped sector and waits in an MSHR for a held fill
    tb.mem.hold_reads(line);
    Sector data = random_sector(tb.rng);
    auto store = tracker();
    auto fill = tracker();
    uint64_t start = tb.cycle + 2;
    tb.at(start, [&, addr, data, store] { tb.l1[2]->store(addr, 0xff00ff00u, data, kScopeGpu, handler_of(store)); });
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(start) + delay), [&, addr, hinted, fill] {
      tb.l1[0]->raw_victim_fill(addr, hinted.data, hinted.epoch, handler_of(fill));
    });
    // a fill accepted a hit latency after the store and answered while the store still waits meets it in its MSHR
    tb.run_until([&] { return fill->done; }, 3000, "the victim fill acknowledge");
    bool waiting = fill->done && !store->done;
    tb.mem.release_reads(line);
    tb.run_until([&] { return store->done; }, 3000, "the store");
    uint64_t ar = tb.mem.first_ar(line, start);
    if (waiting && store->done && ar && fill->result.accept >= store->result.accept + 10) held++;
    tb.l1[3]->acquire();
    Completion seen = do_load(tb, 3, addr);
    if (seen.status == kStatusOk && !same_bytes(seen.data, data, 0xff00ff00u))
      ERROR("%s: delay %d: the victim fill overwrote the store", name, delay);
  }
  if (held < 3) ERROR("%s: only %d victim fills were accepted while the store waited for its fill", name, held);
  finish(tb);
}

BXW_TEST(corner_mode_change_in_flight) {
  boot(tb);
  const char* name = "mode change with invalidations in flight";
  uint64_t x = tb.fresh_line(370 % kCfg.sets);
  uint64_t addr = x * kLineBytes;
  expect_tracked(do_load(tb, 1, addr), name);
  expect_tracked(do_load(tb, 2, addr), name);
  ack_delay(tb, 1, 800);

  // the region turns exclusive while sm1's invalidation is outstanding
  auto store = tracker();
  tb.l1[0]->store(addr, 0xffu, random_sector(tb.rng), kScopeGpu, handler_of(store));
  tb.run_until([&] { return received_invalidation(tb, 1, x); }, 2000, "the invalidation of sm1");
  set_forced_window(tb, 0, addr, 12, true);
  auto during = tracker();
  tb.l1[3]->load(addr + 32, kScopeGpu, handler_of(during));
  tb.run_until([&] { return during->done && store->done; }, 4000, "the read during the job");
  uint64_t ack = tb.l1[1]->ack_cycle(x);
  if (during->done && during->result.accept < ack) {
    // performed during the job the line is still inclusive, performed after it the line has no sharers left
    if (during->result.tracked) ERROR("%s: read accepted during the job delivered tracked", name);
    if (during->result.first_valid <= ack)
      ERROR("%s: read during the job got its data @%llu before the job completed @%llu", name,
            (unsigned long long)during->result.first_valid, (unsigned long long)ack);
  } else if (during->done) {
    ERROR("%s: the read was accepted after the job completed, so the case was not reached", name);
  }

  // sm0 was no sharer, so once the job is done the line has none and takes the exclusive mode
  ack_delay(tb, 1, 4);
  tb.drain();
  Completion first = do_load(tb, 4, addr + 64);
  Completion after = do_load(tb, 5, addr + 64);
  for (const Completion* read : {&first, &after})
    if (read->status == kStatusOk && (!read->hint || read->tracked))
      ERROR("%s: read of the line without sharers after the job delivered %s", name,
            read->tracked ? "tracked" : "without a hint");
  tb.apb_write(reg::forced_ctrl(0), 0);
  finish(tb);
}

BXW_TEST(corner_budget_miss_sharers) {
  boot(tb);
  const char* name = "budget exhausted with a miss on a shared frame";
  const uint32_t window = 4000;
  uint64_t boundary = throttle(tb, 1, window);
  uint32_t set = 380 % kCfg.sets;
  uint64_t token = tb.fresh_line(381 % kCfg.sets);
  expect_tracked(do_load(tb, 1, token * kLineBytes), name);
  do_store(tb, 2, token * kLineBytes, 0x1u, random_sector(tb.rng));
  if (!received_invalidation(tb, 1, token)) ERROR("%s: sm1 did not spend its token", name);

  // every way of the set holds a line that sm1 shares
  std::vector<uint64_t> shared;
  for (int way = 0; way < kCfg.ways; way++) {
    shared.push_back(tb.fresh_line(set));
    expect_tracked(do_load(tb, 1, shared.back() * kLineBytes), name);
  }
  uint64_t miss_line = tb.fresh_line(set);
  auto miss = tracker();
  uint64_t start = tb.cycle;
  tb.l1[3]->load(miss_line * kLineBytes, kScopeGpu, handler_of(miss));

  // other traffic continues while the miss waits for sm1's token
  int hits = 0;
  uint64_t other = tb.fresh_line(382 % kCfg.sets);
  do_load(tb, 4, other * kLineBytes);
  for (int i = 0; i < 20; i++) {
    Completion hit = do_load(tb, 5, other * kLineBytes + 32 * static_cast<uint64_t>(i % 4), kScopeGpu);
    if (hit.status == kStatusOk && !miss->done) hits++;
  }
  tb.run_until([&] { return miss->done; }, 9000, "the miss on a shared frame");

  // the eviction waits for the next window, and the miss for the eviction
  uint64_t received = 0;
  uint64_t acked = 0;
  for (uint64_t line : shared) {
    received = std::max(received, tb.l1[1]->receive_cycle(line, start));
    acked = std::max(acked, tb.l1[1]->ack_cycle(line, start));
  }
  if (!received) {
    ERROR("%s: no line of the set was evicted with an invalidation to sm1", name);
  } else {
    if (received < boundary + window)
      ERROR("%s: sm1 received the eviction @%llu, before its next window @%llu", name, (unsigned long long)received,
            (unsigned long long)(boundary + window));
    if (miss->done && (!acked || miss->result.first_valid <= acked))
      ERROR("%s: the miss was answered @%llu before sm1 acknowledged the eviction @%llu", name,
            (unsigned long long)miss->result.first_valid, (unsigned long long)acked);
    INFO("%s: eviction received @%llu and acknowledged @%llu, AR of the miss @%llu, miss answered @%llu", name,
         (unsigned long long)received, (unsigned long long)acked,
         (unsigned long long)tb.mem.first_ar(miss_line, start), (unsigned long long)miss->result.first_valid);
  }
  if (hits < 20) ERROR("%s: only %d of 20 hits of other traffic completed while the miss waited", name, hits);
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  finish(tb);
}

BXW_TEST(corner_atomics_across_miss) {
  boot(tb);
  const char* name = "same-address atomics across a miss";
  for (int pass = 0; pass < 3; pass++) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(390 + pass) % kCfg.sets);
    uint64_t word = line * kLineBytes + 8 * static_cast<uint64_t>(pass);
    tb.mem.hold_reads(line);
    int issued = 0;
    for (int round = 0; round < 2; round++)
      for (int sm = 0; sm < kCfg.num_sm; sm++) {
        int op = pass == 2 ? kAmoCas : (round ? kAmoAdd : kAmoMaxU);
        tb.l1[sm]->atomic(word, op, pass == 1 ? 1 : 0, tb.rng.next() | 1, static_cast<uint64_t>(sm));
        issued++;
      }
    tb.run_until([&] { return tb.mem.beats_left(line) == 1; }, 3000, "the fill to reach its last beat");
    tb.run(30);
    tb.mem.release_reads(line);
    if (!tb.drain(20000)) ERROR("%s: pass %d: %d atomics across the miss did not all complete", name, pass, issued);
    do_load(tb, 0, word);
  }
  finish(tb);
}

BXW_TEST(corner_reset_invalidations) {
  boot(tb);
  const char* name = "reset with invalidations outstanding";
  uint64_t limit = static_cast<uint64_t>(kCfg.sets) + 16;
  for (int round = 0; round < 2; round++) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < 8; i++) lines.push_back(tb.fresh_line(static_cast<uint32_t>(400 + i) % kCfg.sets));
    for (int sm = 1; sm < kCfg.num_sm; sm++) {
      ack_delay(tb, sm, 400);
      for (uint64_t line : lines) tb.l1[sm]->load(line * kLineBytes);
    }
    tb.drain();
    for (uint64_t line : lines) tb.l1[0]->store(line * kLineBytes, 0xfu, random_sector(tb.rng));
    tb.run(100);

    int pending = 0;
    for (auto& cache : tb.l1) pending += static_cast<int>(cache->received.size() - cache->acknowledged.size());
    if (pending == 0) ERROR("%s: round %d: no invalidation outstanding at the reset", name, round);
    tb.assert_reset();
    tb.run(static_cast<uint64_t>(tb.rng.range(1, 5)));
    tb.release_reset();
    for (int sm = 1; sm < kCfg.num_sm; sm++) ack_delay(tb, sm, 4);

    // requests wait from the first cycle after reset
    uint64_t probe = tb.fresh_line(410 % kCfg.sets);
    Sector data = random_sector(tb.rng);
    tb.l1[0]->store(probe * kLineBytes, 0xffffffffu, data);
    auto first = tracker();
    tb.l1[1]->load(tb.fresh_line(411 % kCfg.sets) * kLineBytes, kScopeGpu, handler_of(first));
    tb.wait_ready(limit + 100);
    tb.run(4);
    if (tb.l1[1]->first_accept != tb.ready_cycle())
      ERROR("%s: request waiting since reset accepted at %llu, req_ready_o rose at %llu", name,
            (unsigned long long)tb.l1[1]->first_accept, (unsigned long long)tb.ready_cycle());
    tb.drain();
    for (auto& cache : tb.l1)
      if (!cache->received.empty())
        ERROR("%s: an invalidation reached an L1 after the reset with no request to cause it", name);
    Completion back = do_load(tb, 2, probe * kLineBytes);
    if (back.status == kStatusOk && !same_bytes(back.data, data)) ERROR("%s: store after the reset lost", name);

    // the sharers from before the reset are gone, so a store invalidates only the new reader
    expect_tracked(do_load(tb, 1, lines[0] * kLineBytes), name);
    do_store(tb, 0, lines[0] * kLineBytes, 0xfu, random_sector(tb.rng));
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (static_cast<int>(tb.l1[sm]->received.size()) != (sm == 1 ? 1 : 0))
        ERROR("%s: round %d: sm%d got %zu invalidations from a store after the reset", name, round, sm,
              tb.l1[sm]->received.size());
  }
  finish(tb);
}

BXW_TEST(assertion_sm_field) {
  boot(tb);

  // the specification makes a wrong sm field an assertion failure, so this shows assertions are compiled in
  tb.expect_assertion = true;
  tb.l1[3]->settings.sm_field = 5;
  Completion read = do_load(tb, 3, tb.fresh_line(420 % kCfg.sets) * kLineBytes);
  tb.l1[3]->settings.sm_field = -1;
  tb.run(4);
  if (!tb.assertion_seen) ERROR("a request with sm 5 on port 3 fired no RTL assertion");
  if (read.status != kStatusOk) ERROR("the request with a wrong sm field was answered %s", status_name(read.status));
  finish(tb);
}
