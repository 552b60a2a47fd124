#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "isolation.h"
#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kThrottled = 1;
constexpr int kHeldLines = 4;
constexpr int kPlaces = 4;
constexpr uint32_t kHeldWindow = 12000;
constexpr uint64_t kSettle = 100;
constexpr uint64_t kWarmup = 300;
constexpr uint64_t kMeasureCycles = 6000;
constexpr int kHitSets = 16;
constexpr int kHitLines = 4;
constexpr int kMissSets = 16;
constexpr int kStreamOutstanding = 8;
constexpr double kMinRatio = 0.90;

// streaming lines lie above every line that fresh_line hands out, inside one forced exclusive window
constexpr uint64_t kStreamHigh = uint64_t{1} << 24;

int waiting_sm(int index) { return index == 0 ? 0 : index + 1; }
int first_streamer(const HeldLoad& held) { return held.sms + 1; }
int per_sm(const HeldLoad& held) { return held.stores + held.atomics + held.reads; }

int set_bits() {
  int bits = 0;
  while ((1 << bits) < kCfg.sets) bits++;
  return bits;
}

enum class Op { kReadHit, kStoreHit, kReadMiss, kStoreMiss };

struct StreamOp {
  Op op;
  uint64_t addr;
  uint32_t mask;
  Sector data;
};

// the same program in both runs, drawn from its own generator
struct StreamProgram {
  std::vector<std::vector<uint64_t>> hit_lines;
  std::vector<std::vector<StreamOp>> ops;

  StreamProgram(uint64_t seed, const HeldLoad& held) {
    Rng rng(seed);
    uint64_t next_high = kStreamHigh;
    hit_lines.resize(kCfg.num_sm);
    ops.resize(kCfg.num_sm);
    int streamers = kCfg.num_sm - first_streamer(held);
    int per_sm = static_cast<int>(4 * kMeasureCycles) / streamers + 64;
    uint32_t hit_base = 16;
    uint32_t miss_base = hit_base + kHitSets;
    for (int sm = first_streamer(held); sm < kCfg.num_sm; sm++) {
      for (int i = 0; i < kHitLines; i++)
        hit_lines[sm].push_back(
            Tb::line_in_set(next_high++, hit_base + static_cast<uint32_t>(rng.range(0, kHitSets - 1))));
      for (int i = 0; i < per_sm; i++) {
        StreamOp entry;
        int pick = static_cast<int>(rng.range(0, 99));
        entry.op = pick < 60 ? Op::kReadHit : pick < 80 ? Op::kStoreHit : pick < 90 ? Op::kReadMiss : Op::kStoreMiss;
        uint64_t sector = static_cast<uint64_t>(rng.range(0, kSectors - 1));
        uint64_t line;
        if (entry.op == Op::kReadHit || entry.op == Op::kStoreHit)
          line = hit_lines[sm][static_cast<size_t>(rng.range(0, kHitLines - 1))];
        else
          line = Tb::line_in_set(next_high++, miss_base + static_cast<uint32_t>(rng.range(0, kMissSets - 1)));
        entry.addr = line * kLineBytes + sector * kSectorBytes;
        entry.mask = random_mask(rng);
        entry.data = random_sector(rng);
        ops[sm].push_back(entry);
      }
    }
  }
};

struct RunResult {
  double throughput = 0;
  uint64_t responses = 0;
  uint64_t issued = 0;
  int waiting_at_start = 0;
  int waiting_at_end = 0;
  int burst_accepted_min = 1 << 30;
  bool throttled_sm_invalidated = false;
};

RunResult isolation_run(Tb& tb, const StreamProgram& program, const HeldLoad& load, bool throttled) {
  RunResult result;
  const int streamer = first_streamer(load);
  const int sent = load.sms * per_sm(load);
  const char* name = throttled ? "throttled run" : "unthrottled run";
  boot(tb);

  // the streaming lines are exclusive, so their traffic never needs an invalidation
  int window_log2 = 24 + set_bits() + 7;
  set_forced_window(tb, 0, kStreamHigh << (set_bits() + 7), window_log2, true);

  for (int sm = streamer; sm < kCfg.num_sm; sm++) {
    tb.l1[sm]->settings.caching = false;
    tb.l1[sm]->settings.victim_fills = false;
    tb.l1[sm]->settings.max_outstanding = kStreamOutstanding;
    for (uint64_t line : program.hit_lines[sm])
      for (int sector = 0; sector < kSectors; sector++)
        tb.l1[sm]->store(line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes, 0xffffffffu,
                         random_sector(tb.rng));
  }
  for (int i = 0; i < load.sms; i++) tb.l1[waiting_sm(i)]->settings.caching = false;
  tb.drain();

  // both runs write the budget registers on the same cycle, the unthrottled one with the reset values
  uint64_t boundary = throttled ? throttle(tb, 1, kHeldWindow) : throttle(tb, 256, 256);
  spend_token(tb, kThrottled, 3, 1, name);

  // the throttled sm tracks the held lines
  std::vector<uint64_t> held;
  for (int i = 0; i < kHeldLines; i++) {
    held.push_back(tb.fresh_line(static_cast<uint32_t>(2 + i)));
    expect_tracked(do_load(tb, kThrottled, held.back() * kLineBytes), name);
  }

  // each waiting sm stores to some of them, then reads them, so that its reads are ordered behind its own
  // stores and atomics
  std::vector<std::vector<TrackerPtr>> waiting(static_cast<size_t>(load.sms));
  std::vector<uint64_t> accepted_before(static_cast<size_t>(load.sms));
  auto send_held = [&](int index) {
    int sm = waiting_sm(index);
    L1& cache = *tb.l1[sm];
    std::vector<TrackerPtr>& mine = waiting[static_cast<size_t>(index)];
    auto line_of_write = [&](int write) { return held[static_cast<size_t>(index + write) % held.size()]; };
    for (int i = 0; i < load.stores; i++) {
      mine.push_back(tracker());
      cache.store(line_of_write(i) * kLineBytes + kSectorBytes * static_cast<uint64_t>(index % kSectors),
                  random_mask(tb.rng), random_sector(tb.rng), kScopeGpu, handler_of(mine.back()));
    }
    for (int i = 0; i < load.atomics; i++) {
      mine.push_back(tracker());
      uint64_t word = static_cast<uint64_t>(index % 8) * 4;
      cache.atomic(line_of_write(load.stores + i) * kLineBytes + kSectorBytes + word, kAmoAdd, 0,
                   static_cast<uint64_t>(index + 1), 0, kScopeGpu, handler_of(mine.back()));
    }
    for (int i = 0; i < load.reads; i++) {
      mine.push_back(tracker());
      cache.load(line_of_write(i % (load.stores + load.atomics)) * kLineBytes +
                     kSectorBytes * static_cast<uint64_t>((index + i) % kSectors),
                 kScopeGpu, handler_of(mine.back()));
    }
  };
  uint64_t load_start = tb.cycle;
  for (int i = 0; i < load.sms; i++) accepted_before[static_cast<size_t>(i)] = tb.l1[waiting_sm(i)]->accepted;
  if (load.bursts) {
    for (int i = 0; i < load.sms; i++) {
      send_held(i);
      tb.run(static_cast<uint64_t>(load.gap));
      int accepted = static_cast<int>(tb.l1[waiting_sm(i)]->accepted - accepted_before[static_cast<size_t>(i)]);
      result.burst_accepted_min = std::min(result.burst_accepted_min, accepted);
    }
  } else {
    for (int i = 0; i < load.sms; i++) send_held(i);
  }
  tb.run(kSettle);

  // accepted and not answered
  auto count_waiting = [&] {
    int count = 0;
    for (int i = 0; i < load.sms; i++) {
      int answered = 0;
      for (const TrackerPtr& request : waiting[static_cast<size_t>(i)]) answered += request->done;
      count += static_cast<int>(tb.l1[waiting_sm(i)]->accepted - accepted_before[static_cast<size_t>(i)]) - answered;
    }
    return count;
  };
  result.waiting_at_start = count_waiting();
  if (throttled && result.waiting_at_start < sent)
    ERROR("%s: %d of the %d requests to the held lines waited in the slice when the streaming began, so the case "
          "was not reached",
          name, result.waiting_at_start, sent);

  // every other sm streams hits and misses for a fixed window
  uint64_t start = tb.cycle + kWarmup;
  uint64_t end = start + kMeasureCycles;
  std::vector<size_t> next(kCfg.num_sm, 0);
  std::vector<TrackerPtr> answers;
  std::vector<Op> kinds;
  tb.hooks.push_back([&] {
    if (tb.cycle >= end) return;
    for (int sm = streamer; sm < kCfg.num_sm; sm++) {
      L1& cache = *tb.l1[sm];
      if (!cache.can_issue() || next[sm] >= program.ops[sm].size()) continue;
      const StreamOp& entry = program.ops[sm][next[sm]++];
      answers.push_back(tracker());
      kinds.push_back(entry.op);
      if (entry.op == Op::kReadHit || entry.op == Op::kReadMiss)
        cache.load(entry.addr, kScopeGpu, handler_of(answers.back()));
      else
        cache.store(entry.addr, entry.mask, entry.data, kScopeGpu, handler_of(answers.back()));
      result.issued++;
    }
  });
  tb.run(end - tb.cycle);
  tb.hooks.pop_back();

  for (int sm = streamer; sm < kCfg.num_sm; sm++)
    if (next[sm] >= program.ops[sm].size()) ERROR("%s: sm%d ran out of its program inside the window", name, sm);
  result.waiting_at_end = count_waiting();
  for (uint64_t line : held)
    if (received_invalidation(tb, kThrottled, line, load_start)) result.throttled_sm_invalidated = true;

  // the reset values return at the boundary that ends the throttled window, so the flush is not throttled
  if (throttled) {
    if (result.throttled_sm_invalidated || result.waiting_at_end < sent)
      ERROR("%s: the requests to the held lines were answered inside the window (%d of %d still waiting), so the "
            "case was not reached",
            name, result.waiting_at_end, sent);
    write_budget_register(tb, reg::kBudget, 256);
    write_budget_register(tb, reg::kWindow, 256);
  }

  // every request is answered, the held ones after the throttled sm's next window
  tb.run_until(
      [&] {
        for (const TrackerPtr& answer : answers)
          if (!answer->done) return false;
        for (const std::vector<TrackerPtr>& mine : waiting)
          for (const TrackerPtr& request : mine)
            if (!request->done) return false;
        return true;
      },
      2 * kHeldWindow, "the streaming requests and the requests of the held lines");
  uint64_t by_kind[4] = {0, 0, 0, 0};
  for (size_t i = 0; i < answers.size(); i++) {
    const TrackerPtr& answer = answers[i];
    if (!answer->done || answer->result.first_valid < start || answer->result.first_valid >= end) continue;
    result.responses++;
    by_kind[static_cast<int>(kinds[i])]++;
  }
  result.throughput = static_cast<double>(result.responses) / static_cast<double>(kMeasureCycles);
  INFO("%s: %llu streaming requests issued, %llu answered in the window of %llu cycles (%.3f per cycle), %d and %d "
       "of %d requests to the held lines waiting at its start and end, window boundary @%llu",
       name, (unsigned long long)result.issued, (unsigned long long)result.responses,
       (unsigned long long)kMeasureCycles, result.throughput, result.waiting_at_start, result.waiting_at_end, sent,
       (unsigned long long)boundary);
  INFO("%s: answered in the window: %llu read hits, %llu store hits, %llu read misses, %llu store misses", name,
       (unsigned long long)by_kind[0], (unsigned long long)by_kind[1], (unsigned long long)by_kind[2],
       (unsigned long long)by_kind[3]);

  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings = L1Settings();
  finish(tb, held);
  return result;
}

}  // namespace

double isolation_ratio(Tb& tb, const HeldLoad& held, const std::string& label, int* burst_accepted) {
  if (per_sm(held) > kPlaces || held.stores + held.atomics < 1 || first_streamer(held) >= kCfg.num_sm) {
    ERROR("%s: %d requests per sm from %d sms do not fit the places and the streaming sms", label.c_str(),
          per_sm(held), held.sms);
    return 0.0;
  }
  StreamProgram program(tb.rng.next(), held);
  RunResult free_run = isolation_run(tb, program, held, false);
  RunResult held_run = isolation_run(tb, program, held, true);
  tb.report(label + " unthrottled responses per cycle", free_run.throughput);
  tb.report(label + " throttled responses per cycle", held_run.throughput);
  tb.report(label + " requests waiting at the start of the streaming", held_run.waiting_at_start);
  if (burst_accepted != nullptr) *burst_accepted = held_run.burst_accepted_min;
  double ratio = free_run.throughput > 0 ? held_run.throughput / free_run.throughput : 0.0;
  if (free_run.responses == 0) ERROR("the unthrottled run answered no streaming request in its window");
  tb.measure(label + " throttled to unthrottled ratio", ratio, ">=", kMinRatio);
  return ratio;
}

// one sm out of tokens for a long window must not slow the traffic of the others
BXW_TEST(throttled_sm_isolation) {
  HeldLoad held;
  held.sms = kCfg.num_sm >= 16 ? 5 : 3;
  held.stores = 1;
  held.atomics = 1;
  held.reads = 1;
  isolation_ratio(tb, held, "isolation");
}
