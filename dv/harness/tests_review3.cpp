#include <algorithm>
#include <map>
#include <memory>
#include <set>

#include "log.h"
#include "scenario.h"

namespace {

// the request a test timed and the moment it completed
struct Timed {
  TrackerPtr done = tracker();
  uint64_t line = 0;
  const char* what = "";
};

uint64_t ack_of(Tb& tb, int sm, uint64_t line, uint64_t after) { return tb.l1[sm]->ack_cycle(line, after); }

}  // namespace

BXW_TEST(review_r22_window_phase) {
  boot(tb);
  const char* name = "r22";
  const uint32_t window = 64;
  uint64_t first = throttle(tb, 1, window);
  auto boundary_after = [&](uint64_t cycle) { return first + ((cycle - first) / window + 1) * window; };

  // the first invalidation of each pair is aimed at each of the last eight cycles of a window
  int latency = -1;
  std::set<uint64_t> positions;
  int pairs = 0;
  for (int attempt = 0; attempt < 48 && positions.size() < 8; attempt++) {
    uint64_t a = tb.fresh_line(static_cast<uint32_t>(430 + attempt % 16) % kCfg.sets);
    uint64_t b = tb.fresh_line(static_cast<uint32_t>(431 + attempt % 16) % kCfg.sets);
    if (!expect_tracked(do_load(tb, 1, a * kLineBytes), name)) break;
    if (!expect_tracked(do_load(tb, 1, b * kLineBytes), name)) break;
    tb.drain();

    // the window of the stores opens after everything earlier, so sm1 has its token
    uint64_t issue;
    if (latency < 0) {
      issue = boundary_after(tb.cycle + 4) + window / 2;
    } else {
      uint64_t target = 1;
      while (positions.count(target)) target++;
      uint64_t boundary = boundary_after(tb.cycle + window + static_cast<uint64_t>(latency) + 16);
      issue = boundary - target - static_cast<uint64_t>(latency);
    }
    auto store_a = tracker();
    auto store_b = tracker();
    tb.at(issue, [&, a, b, store_a, store_b] {
      tb.l1[0]->store(a * kLineBytes, 0x1u, random_sector(tb.rng), kScopeGpu, handler_of(store_a));
      tb.l1[2]->store(b * kLineBytes, 0x1u, random_sector(tb.rng), kScopeGpu, handler_of(store_b));
    });
    if (!tb.run_until([&] { return store_a->done && store_b->done; }, 6 * window + 2000, "the two stores")) break;
    uint64_t seen_a = tb.l1[1]->receive_cycle(a, issue);
    uint64_t seen_b = tb.l1[1]->receive_cycle(b, issue);
    if (!seen_a || !seen_b) {
      ERROR("%s: sm1 was not invalidated for both stores", name);
      break;
    }
    uint64_t early = std::min(seen_a, seen_b);
    uint64_t late = std::max(seen_a, seen_b);
    if (latency < 0) latency = static_cast<int>(early - issue);
    pairs++;
    uint64_t position = boundary_after(early) - early;
    if (position <= 8) positions.insert(position);
    if (boundary_after(early) == boundary_after(late))
      ERROR("%s: sm1 received both invalidations @%llu and @%llu in the window that ends @%llu", name,
            (unsigned long long)early, (unsigned long long)late, (unsigned long long)boundary_after(early));
    DEBUG("%s: stores issued @%llu, invalidations @%llu and @%llu, window ends @%llu", name,
          (unsigned long long)issue, (unsigned long long)early, (unsigned long long)late,
          (unsigned long long)boundary_after(early));
  }

  // every invalidation of sm1 counted in its window, at the phase of the first epoch advance
  std::map<uint64_t, int> per_window;
  for (uint64_t when : tb.l1[1]->invalidation_cycles) {
    if (when < first) continue;
    uint64_t start = boundary_after(when) - window;
    if (++per_window[start] == 2)
      ERROR("%s: sm1 received two invalidations in the window from @%llu with BUDGET 1", name,
            (unsigned long long)start);
  }
  if (positions.size() < 8)
    ERROR("%s: after %d pairs the first invalidation was seen in only %zu of the last eight cycles of a window", name,
          pairs, positions.size());
  INFO("%s: %d pairs of stores, invalidation latency %d cycles, %zu windows with an invalidation of sm1", name, pairs,
       latency, per_window.size());
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  finish(tb);
}

BXW_TEST(review_r23_throttled_readers) {
  boot(tb);
  const char* name = "r23";
  const uint64_t window = 8000;
  const uint64_t bound = 1000;
  const int readers = kCfg.num_sm / 2 - 2;
  const int first_traffic = 2 + readers;
  const int evict_sets = kCfg.evict_jobs / 2;
  std::vector<int> writers = {0};
  std::vector<int> evictors;
  for (int i = 0; i < readers; i++) (i < (readers + 1) / 2 ? writers : evictors).push_back(2 + i);
  std::set<uint32_t> reserved;
  uint32_t next_set = 0;
  auto unused_set = [&] {
    do next_set = (next_set + 1) % kCfg.sets;
    while (reserved.count(next_set));
    return next_set;
  };
  auto reserve_set = [&] {
    uint32_t set = unused_set();
    reserved.insert(set);
    return set;
  };

  // lines that the traffic sms will hit, one set each
  std::map<int, std::vector<uint64_t>> hit_lines;
  for (int sm = first_traffic; sm < kCfg.num_sm; sm++) {
    tb.l1[sm]->settings.caching = false;
    for (int i = 0; i < 2; i++) {
      hit_lines[sm].push_back(tb.fresh_line(unused_set()));
      tb.l1[sm]->load(hit_lines[sm].back() * kLineBytes);
    }
  }
  for (int sm : writers) tb.l1[sm]->settings.caching = false;
  for (int sm : evictors) tb.l1[sm]->settings.caching = false;
  tb.drain();

  // sm1 has spent its token and tracks x, y and every line of the eviction sets
  uint64_t boundary = throttle(tb, 1, static_cast<uint32_t>(window));
  spend_token(tb, 1, 3, unused_set(), name);
  uint64_t x = tb.fresh_line(reserve_set());
  uint64_t y = tb.fresh_line(reserve_set());
  std::vector<uint64_t> set_lines;
  std::vector<uint32_t> eviction_sets;
  for (int s = 0; s < evict_sets; s++) {
    eviction_sets.push_back(reserve_set());
    for (int way = 0; way < kCfg.ways; way++) set_lines.push_back(tb.fresh_line(eviction_sets.back()));
  }
  std::vector<TrackerPtr> tracked_reads;
  for (uint64_t line : {x, y}) {
    tracked_reads.push_back(tracker());
    tb.l1[1]->load(line * kLineBytes, kScopeGpu, handler_of(tracked_reads.back()));
  }
  for (uint64_t line : set_lines) {
    tracked_reads.push_back(tracker());
    tb.l1[1]->load(line * kLineBytes, kScopeGpu, handler_of(tracked_reads.back()));
  }
  tb.run_until(
      [&] {
        for (const TrackerPtr& read : tracked_reads)
          if (!read->done) return false;
        return true;
      },
      4000, "sm1's reads of x, y and the eviction sets");
  for (const TrackerPtr& read : tracked_reads)
    if (!read->done || !expect_tracked(read->result, name)) return;

  // each writer stores to x and y, which waits for sm1's next window, and then reads them behind its stores
  uint64_t load_start = tb.cycle;
  std::map<int, uint64_t> accepted_before;
  std::map<int, std::vector<TrackerPtr>> sent;
  for (int sm : writers) accepted_before[sm] = tb.l1[sm]->accepted;
  for (int sm : evictors) accepted_before[sm] = tb.l1[sm]->accepted;
  std::vector<TrackerPtr> stores;
  std::vector<TrackerPtr> ordered_reads;
  for (size_t i = 0; i < writers.size(); i++) {
    int sm = writers[i];
    uint64_t sector = kSectorBytes * static_cast<uint64_t>(i % kSectors);
    for (uint64_t line : {x, y}) {
      stores.push_back(tracker());
      sent[sm].push_back(stores.back());
      tb.l1[sm]->store(line * kLineBytes + sector, 0xffu, random_sector(tb.rng), kScopeGpu,
                       handler_of(stores.back()));
    }
    for (uint64_t line : {x, y}) {
      ordered_reads.push_back(tracker());
      sent[sm].push_back(ordered_reads.back());
      tb.l1[sm]->load(line * kLineBytes + sector, kScopeGpu, handler_of(ordered_reads.back()));
    }
  }

  // a miss into each eviction set must replace a line that sm1 tracks, and that eviction waits for sm1's window
  std::vector<TrackerPtr> misses;
  std::vector<uint64_t> miss_lines;
  for (int s = 0; s < evict_sets; s++) {
    int sm = evictors[static_cast<size_t>(s) % evictors.size()];
    miss_lines.push_back(tb.fresh_line(eviction_sets[static_cast<size_t>(s)]));
    misses.push_back(tracker());
    sent[sm].push_back(misses.back());
    tb.l1[sm]->load(miss_lines.back() * kLineBytes, kScopeGpu, handler_of(misses.back()));
  }
  tb.run(100);

  // reads of every line of those sets: those of the replaced lines wait for their eviction, the others hit
  std::vector<TrackerPtr> set_reads;
  for (size_t i = 0; i < set_lines.size(); i++) {
    int sm = evictors[i % evictors.size()];
    set_reads.push_back(tracker());
    sent[sm].push_back(set_reads.back());
    tb.l1[sm]->load(set_lines[i] * kLineBytes, kScopeGpu, handler_of(set_reads.back()));
  }
  tb.run(60);

  // the waiting requests, counted where the unrelated traffic starts
  auto not_done = [](const std::vector<TrackerPtr>& requests) {
    int count = 0;
    for (const TrackerPtr& request : requests) count += !request->done;
    return count;
  };
  int in_slice = 0;
  for (auto& entry : sent)
    in_slice += static_cast<int>(tb.l1[entry.first]->accepted - accepted_before[entry.first]) -
                (static_cast<int>(entry.second.size()) - not_done(entry.second));
  int needed = static_cast<int>(stores.size() + ordered_reads.size() + misses.size()) + evict_sets;
  int set_reads_waiting = not_done(set_reads);
  INFO("%s: %d requests waiting in the slice when the traffic starts (%d stores, %d reads behind them, %d misses, "
       "%d reads of the eviction sets), at least %d needed",
       name, in_slice, not_done(stores), not_done(ordered_reads), not_done(misses), set_reads_waiting, needed);
  tb.report("r23 requests waiting at the start of the traffic", in_slice);
  if (in_slice < needed || not_done(stores) < static_cast<int>(stores.size()) ||
      not_done(ordered_reads) < static_cast<int>(ordered_reads.size()) ||
      not_done(misses) < static_cast<int>(misses.size()) || set_reads_waiting < evict_sets)
    ERROR("%s: only %d requests waited for sm1 when the traffic started (%d needed, %d of %d reads of the eviction "
          "sets), so the case was not reached",
          name, in_slice, needed, set_reads_waiting, static_cast<int>(set_reads.size()));

  // hits, read misses and store misses of other sms, none to the waiting lines or their sets
  std::vector<Timed> traffic;
  std::map<int, int> issued;
  const int per_sm = 24;
  tb.hooks.push_back([&] {
    for (int sm = first_traffic; sm < kCfg.num_sm; sm++) {
      if (issued[sm] >= per_sm || tb.l1[sm]->outstanding() >= 2) continue;
      int step = issued[sm]++;
      Timed timed;
      if (step % 3 == 0) {
        timed.line = hit_lines[sm][static_cast<size_t>(step / 3 % 2)];
        timed.what = "hit";
        tb.l1[sm]->load(timed.line * kLineBytes + 32 * static_cast<uint64_t>(step % kSectors), kScopeGpu,
                        handler_of(timed.done));
      } else if (step % 3 == 1) {
        timed.line = tb.fresh_line(unused_set());
        timed.what = "read miss";
        tb.l1[sm]->load(timed.line * kLineBytes, kScopeGpu, handler_of(timed.done));
      } else {
        timed.line = tb.fresh_line(unused_set());
        timed.what = "store miss";
        tb.l1[sm]->store(timed.line * kLineBytes, 0xffffu, random_sector(tb.rng), kScopeGpu, handler_of(timed.done));
      }
      traffic.push_back(timed);
    }
  });
  size_t expected = static_cast<size_t>((kCfg.num_sm - first_traffic) * per_sm);
  auto traffic_done = [&] {
    if (traffic.size() < expected) return false;
    for (const Timed& timed : traffic)
      if (!timed.done->done) return false;
    return true;
  };
  uint64_t next_window = boundary + window;
  bool in_time = tb.cycle < next_window &&
                 tb.run_until(traffic_done, next_window - tb.cycle, "the unrelated traffic before sm1's next window");
  uint64_t finished = tb.cycle;
  int sm1_invalidations = 0;
  for (const L1::Event& event : tb.l1[1]->received) sm1_invalidations += event.cycle >= load_start;
  if (in_time && (sm1_invalidations > 0 || not_done(stores) < static_cast<int>(stores.size()) ||
                  not_done(misses) < static_cast<int>(misses.size())))
    ERROR("%s: sm1 took %d invalidations and %d of %zu stores and %d of %zu misses still waited when the unrelated "
          "traffic ended, so the case was not reached",
          name, sm1_invalidations, not_done(stores), stores.size(), not_done(misses), misses.size());
  tb.run_until(traffic_done, window, "the unrelated traffic");
  tb.hooks.pop_back();

  // a request that does not touch the waiting lines waits for nothing that sm1's token holds back
  uint64_t worst = 0;
  for (const Timed& timed : traffic) {
    if (!timed.done->done) continue;
    uint64_t latency = timed.done->result.first_valid - timed.done->result.accept;
    worst = std::max(worst, latency);
    if (latency > bound)
      ERROR("%s: an unrelated %s of line %llx accepted @%llu was answered @%llu, more than %llu cycles later", name,
            timed.what, (unsigned long long)timed.line, (unsigned long long)timed.done->result.accept,
            (unsigned long long)timed.done->result.first_valid, (unsigned long long)bound);
  }
  INFO("%s: %zu unrelated requests answered within %llu cycles each, %s @%llu, sm1's window ends @%llu", name,
       traffic.size(), (unsigned long long)worst, in_time ? "done" : "still waiting", (unsigned long long)finished,
       (unsigned long long)next_window);
  tb.report("r23 worst unrelated latency (cycles)", static_cast<double>(worst));

  // the reset values return at sm1's next window, and everything that waited completes in it
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  tb.run_until(
      [&] {
        for (auto& entry : sent)
          if (not_done(entry.second)) return false;
        return true;
      },
      2 * window, "the requests that waited for sm1");
  for (uint64_t line : {x, y}) {
    uint64_t sm1_ack = ack_of(tb, 1, line, boundary);
    if (!sm1_ack)
      ERROR("%s: sm1 never acknowledged line %llx", name, (unsigned long long)line);
    else if (sm1_ack < next_window)
      ERROR("%s: sm1 acknowledged line %llx @%llu, before its next window @%llu", name, (unsigned long long)line,
            (unsigned long long)sm1_ack, (unsigned long long)next_window);
  }
  std::vector<uint64_t> lines = {x, y};
  lines.insert(lines.end(), set_lines.begin(), set_lines.end());
  lines.insert(lines.end(), miss_lines.begin(), miss_lines.end());
  finish(tb, lines);
}

BXW_TEST(review_r24_unrelated_target) {
  boot(tb);
  const char* name = "r24";
  const uint64_t window = 8000;
  const uint64_t margin = 100;
  uint64_t boundary = throttle(tb, 1, static_cast<uint32_t>(window));
  uint32_t set = 460 % kCfg.sets;
  spend_token(tb, 2, 3, 461 % kCfg.sets, name);

  // the miss on y collects a read, a store that needs sm2's invalidation, and more reads
  uint64_t y = tb.fresh_line(set);
  tb.mem.hold_reads(y);
  auto first_read = tracker();
  auto store = tracker();
  std::vector<TrackerPtr> later_reads;
  tb.l1[2]->load(y * kLineBytes, kScopeGpu, handler_of(first_read));
  tb.run_until([&] { return tb.mem.first_ar(y) != 0; }, 2000, "the read of y to go to memory");
  tb.l1[3]->store(y * kLineBytes + 32, 0xffffffffu, random_sector(tb.rng), kScopeGpu, handler_of(store));
  tb.run(4);
  for (int sm = 4; sm < 7; sm++) {
    later_reads.push_back(tracker());
    tb.l1[sm]->load(y * kLineBytes + 32 * static_cast<uint64_t>(sm % kSectors), kScopeGpu,
                    handler_of(later_reads.back()));
  }
  tb.run_until([&] { return tb.mem.beats_left(y) == 1; }, 3000, "the fill of y to wait for its last beat");
  tb.run(20);
  tb.mem.release_reads(y);
  uint64_t release = tb.cycle;

  // store misses of sm7 to unrelated lines, in other sets and in the set of y
  std::vector<Timed> unrelated;
  for (int offset : {0, 2, 5, 10, 20, 40, 80, 160}) {
    for (uint32_t target : {set, static_cast<uint32_t>(462 + offset) % kCfg.sets}) {
      Timed timed;
      timed.line = tb.fresh_line(target);
      timed.what = target == set ? "store miss in the set of y" : "store miss";
      unrelated.push_back(timed);
      tb.at(release + static_cast<uint64_t>(offset), [&tb, timed] {
        tb.l1[7]->store(timed.line * kLineBytes + 64, 0xffffffffu, random_sector(tb.rng), kScopeGpu,
                        handler_of(timed.done));
      });
    }
  }
  tb.run_until(
      [&] {
        for (const Timed& timed : unrelated)
          if (!timed.done->done) return false;
        return true;
      },
      window / 2, "the unrelated store misses");
  uint64_t unrelated_done = tb.cycle;

  // a store miss waits for its own fill and nothing else
  for (const Timed& timed : unrelated) {
    if (!timed.done->done) continue;
    const Completion& result = timed.done->result;
    uint64_t ar = tb.mem.first_ar(timed.line, result.accept);
    uint64_t last = ar ? tb.mem.last_beat(timed.line, ar) : 0;
    uint64_t memory = ar && last ? last - ar : 0;
    if (result.first_valid > result.accept + memory + margin)
      ERROR("%s: the %s of line %llx accepted @%llu was acknowledged @%llu, later than its memory latency of %llu "
            "cycles plus %llu",
            name, timed.what, (unsigned long long)timed.line, (unsigned long long)result.accept,
            (unsigned long long)result.first_valid, (unsigned long long)memory, (unsigned long long)margin);
  }

  // the case needs sm2 tracked by its read target and the store waiting for sm2's next window
  expect_tracked(first_read->result, name);
  if (received_invalidation(tb, 2, y) || store->done || !first_read->done)
    ERROR("%s: the store target on y no longer waited for sm2's token when the unrelated misses completed @%llu, so "
          "the case was not reached",
          name, (unsigned long long)unrelated_done);
  for (const TrackerPtr& read : later_reads)
    if (read->done && read->result.accept >= tb.mem.last_beat(y))
      ERROR("%s: a later read of y was accepted after the fill, so it was no target of the miss", name);

  tb.run_until(
      [&] {
        for (const TrackerPtr& read : later_reads)
          if (!read->done) return false;
        return store->done;
      },
      2 * window, "the targets of y");
  uint64_t worst = 0;
  for (const Timed& timed : unrelated)
    if (timed.done->done) worst = std::max(worst, timed.done->result.first_valid - timed.done->result.accept);
  INFO("%s: %zu unrelated store misses answered within %llu cycles of acceptance, all by @%llu", name,
       unrelated.size(), (unsigned long long)worst, (unsigned long long)unrelated_done);
  uint64_t sm2_ack = ack_of(tb, 2, y, boundary);
  if (store->done && sm2_ack < boundary + window)
    ERROR("%s: sm2 acknowledged y @%llu, before its next window @%llu", name, (unsigned long long)sm2_ack,
          (unsigned long long)(boundary + window));
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  finish(tb);
}

BXW_TEST(review_r25_eviction_class) {
  boot(tb);
  const char* name = "r25";
  const uint64_t bound = 40;
  const int slow_sms = 4;
  const int shared_sets = kCfg.evict_jobs + 4;
  const int test_sets = 3;
  auto slow_sm = [&](int i) { return 1 + i % slow_sms; };

  // sets whose every line the slow sms track, and sets where half the lines have no sharer
  std::vector<uint32_t> shared;
  std::vector<uint32_t> mixed;
  std::set<uint64_t> mixed_lines;
  int reads = 0;
  for (int s = 0; s < shared_sets; s++) {
    shared.push_back(static_cast<uint32_t>(470 + s) % kCfg.sets);
    for (int way = 0; way < kCfg.ways; way++) tb.l1[slow_sm(reads++)]->load(tb.fresh_line(shared.back()) * kLineBytes);
  }
  for (int s = 0; s < test_sets; s++) {
    mixed.push_back(static_cast<uint32_t>(490 + s) % kCfg.sets);
    for (int way = 0; way < kCfg.ways; way++) {
      uint64_t line = tb.fresh_line(mixed.back());
      mixed_lines.insert(line);
      if (way % 2)
        tb.l1[slow_sm(reads++)]->load(line * kLineBytes);
      else
        tb.l1[5]->load(line * kLineBytes, kScopeSystem);
    }
  }
  tb.drain();
  uint64_t tracked = 0;
  for (int sm = 1; sm <= slow_sms; sm++) tracked += tb.l1[sm]->tracked_reads;
  if (tracked != static_cast<uint64_t>(reads))
    ERROR("%s: %llu of %d reads by the slow sms were delivered tracked", name, (unsigned long long)tracked, reads);

  // misses into the shared sets make eviction jobs that wait for slow acknowledges
  for (int sm = 1; sm <= slow_sms; sm++) ack_delay(tb, sm, 3000);
  uint64_t flood = tb.cycle;
  for (int i = 0; i < 2 * shared_sets; i++)
    tb.l1[6 + i % (kCfg.num_sm - 7)]->load(tb.fresh_line(shared[static_cast<size_t>(i % shared_sets)]) * kLineBytes,
                                           kScopeSystem);
  tb.run(300);
  std::set<std::pair<int, int>> live;
  for (int sm = 1; sm <= slow_sms; sm++)
    for (const L1::Event& event : tb.l1[sm]->received)
      if (event.cycle >= flood && !tb.l1[sm]->ack_cycle(event.line, event.cycle)) live.insert({sm, event.job});
  if (static_cast<int>(live.size()) < kCfg.evict_jobs)
    ERROR("%s: only %zu eviction invalidations were outstanding, so the eviction jobs were not all taken", name,
          live.size());

  // a miss into a set with lines without sharers replaces one of them at once
  tb.mem.settings.ar_ready = 1.0;
  uint64_t phase = tb.cycle;
  int checked = 0;
  for (uint32_t set : mixed) {
    tb.run(40);
    uint64_t line = tb.fresh_line(set);
    Completion miss = do_load(tb, kCfg.num_sm - 1, line * kLineBytes);
    if (miss.status != kStatusOk) continue;
    checked++;
    uint64_t ar = tb.mem.first_ar(line, miss.accept);
    if (!ar || ar > miss.accept + bound)
      ERROR("%s: the miss on line %llx accepted @%llu reached AR @%llu, more than %llu cycles later", name,
            (unsigned long long)line, (unsigned long long)miss.accept, (unsigned long long)ar,
            (unsigned long long)bound);
  }
  for (int sm = 0; sm < kCfg.num_sm; sm++)
    for (const L1::Event& event : tb.l1[sm]->received)
      if (event.cycle >= phase && mixed_lines.count(event.line))
        ERROR("%s: sm%d was invalidated @%llu for line %llx of a set that still had lines without sharers", name, sm,
              (unsigned long long)event.cycle, (unsigned long long)event.line);
  live.clear();
  for (int sm = 1; sm <= slow_sms; sm++)
    for (const L1::Event& event : tb.l1[sm]->received)
      if (event.cycle >= flood && !tb.l1[sm]->ack_cycle(event.line, event.cycle)) live.insert({sm, event.job});
  if (live.empty()) ERROR("%s: the eviction jobs completed before the misses were checked", name);
  INFO("%s: %d misses checked with %zu eviction invalidations still outstanding", name, checked, live.size());

  tb.mem.settings.ar_ready = 0.85;
  for (int sm = 1; sm <= slow_sms; sm++) ack_delay(tb, sm, 4);
  tb.drain(20000);
  finish(tb);
}

BXW_TEST(review_r26_tracked_after_ack) {
  boot(tb);
  const char* name = "r26";
  const int others = 4;
  std::set<int> covered;
  for (int delay = 1; delay <= 20; delay++) {
    uint64_t x = tb.fresh_line(static_cast<uint32_t>(500 + delay) % kCfg.sets);
    std::vector<uint64_t> w;
    for (int i = 0; i < others; i++) w.push_back(tb.fresh_line(static_cast<uint32_t>(480 + i) % kCfg.sets));

    // x shared by sm1 and sm2, and one other line each for sm3 to sm6
    for (int sm : {1, 2}) expect_tracked(do_load(tb, sm, x * kLineBytes), name);
    for (int i = 0; i < others; i++) expect_tracked(do_load(tb, 3 + i, w[static_cast<size_t>(i)] * kLineBytes), name);
    for (int sm = 1; sm <= 2 + others; sm++) tb.l1[sm]->settings.hold_invalidations = true;
    uint64_t start = tb.cycle;
    auto store = tracker();
    tb.l1[0]->store(x * kLineBytes, 0xffu, random_sector(tb.rng), kScopeGpu, handler_of(store));
    for (int i = 0; i < others; i++)
      tb.l1[0]->store(w[static_cast<size_t>(i)] * kLineBytes, 0xffu, random_sector(tb.rng));
    bool sent = tb.run_until(
        [&] {
          for (int sm : {1, 2})
            if (!received_invalidation(tb, sm, x, start)) return false;
          for (int i = 0; i < others; i++)
            if (!received_invalidation(tb, 3 + i, w[static_cast<size_t>(i)], start)) return false;
          return true;
        },
        2000, "the invalidations of x and the other lines");
    if (!sent) break;

    // sm2 acknowledges first, then sm1's last acknowledge of x and the other jobs share one cycle
    tb.run(10);
    tb.l1[2]->settings.hold_invalidations = false;
    tb.run(6);
    uint64_t last = tb.cycle + 1;
    tb.at(last, [&] {
      tb.l1[1]->settings.hold_invalidations = false;
      for (int i = 0; i < others; i++) tb.l1[3 + i]->settings.hold_invalidations = false;
    });
    int reader = delay % 2 ? 7 : 1;
    auto read = tracker();
    tb.at(last + static_cast<uint64_t>(delay),
          [&, x, read, reader] { tb.l1[reader]->load(x * kLineBytes + 32, kScopeGpu, handler_of(read)); });
    tb.run_until([&] { return read->done && store->done; }, 3000, "the read of x after the job");

    uint64_t sm1_ack = ack_of(tb, 1, x, start);
    bool together = sm1_ack == last && ack_of(tb, 2, x, start) < last;
    for (int i = 0; i < others; i++) together = together && ack_of(tb, 3 + i, w[static_cast<size_t>(i)], start) == last;
    if (!together) {
      ERROR("%s: delay %d: the acknowledges did not fall as planned (sm1 @%llu, planned @%llu)", name, delay,
            (unsigned long long)sm1_ack, (unsigned long long)last);
      continue;
    }
    if (!read->done || read->result.status != kStatusOk) continue;
    uint64_t after = read->result.accept - sm1_ack;
    if (read->result.accept <= sm1_ack || after > 20) {
      ERROR("%s: delay %d: the read was accepted @%llu, not 1 to 20 cycles after the last acknowledge @%llu", name,
            delay, (unsigned long long)read->result.accept, (unsigned long long)sm1_ack);
      continue;
    }
    covered.insert(static_cast<int>(after));
    if (!read->result.tracked)
      ERROR("%s: sm%d's read of x accepted %llu cycles after the job's last acknowledge was delivered untracked", name,
            reader, (unsigned long long)after);
    tb.drain();
  }
  if (covered.size() < 20)
    ERROR("%s: reads were accepted at only %zu of the 20 distances from the last acknowledge", name, covered.size());
  finish(tb);
}
