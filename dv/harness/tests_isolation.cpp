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
constexpr int kWriter = 0;
constexpr int kFirstReader = 2;
constexpr int kHeldLines = 2;
constexpr uint32_t kHeldWindow = 12000;
constexpr uint64_t kWarmup = 300;
constexpr uint64_t kMeasureCycles = 6000;
constexpr int kHitSets = 16;
constexpr int kHitLines = 4;
constexpr int kMissSets = 16;
constexpr int kStreamOutstanding = 8;
constexpr double kMinRatio = 0.90;

// streaming lines lie above every line that fresh_line hands out, inside one forced exclusive window
constexpr uint64_t kStreamHigh = uint64_t{1} << 24;

int first_streamer(const HeldReads& held) { return kFirstReader + held.readers; }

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

  StreamProgram(uint64_t seed, const HeldReads& held) {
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
  int held_reads_waiting = 0;
  int burst_accepted_min = 1 << 30;
  bool held_store_waiting = false;
  bool throttled_sm_invalidated = false;
};

RunResult isolation_run(Tb& tb, const StreamProgram& program, const HeldReads& held_reads_setup, bool throttled) {
  RunResult result;
  const int streamer = first_streamer(held_reads_setup);
  const int reads_of_held =
      held_reads_setup.reads + held_reads_setup.writer_reads + held_reads_setup.readers * held_reads_setup.burst;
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
  for (int i = 0; i < held_reads_setup.readers; i++) tb.l1[kFirstReader + i]->settings.caching = false;
  tb.drain();

  // both runs write the budget registers on the same cycle, the unthrottled one with the reset values
  uint64_t boundary = throttled ? throttle(tb, 1, kHeldWindow) : throttle(tb, 256, 256);
  spend_token(tb, kThrottled, 3, 1, name);

  // the throttled sm tracks the held lines, and the writer's stores make jobs that wait for its next window
  std::vector<uint64_t> held;
  std::vector<TrackerPtr> stores;
  for (int i = 0; i < kHeldLines; i++) {
    held.push_back(tb.fresh_line(static_cast<uint32_t>(2 + i)));
    expect_tracked(do_load(tb, kThrottled, held.back() * kLineBytes), name);
  }
  uint64_t jobs_made = tb.cycle;
  for (uint64_t line : held) {
    stores.push_back(tracker());
    tb.l1[kWriter]->store(line * kLineBytes, 0xffu, random_sector(tb.rng), kScopeGpu, handler_of(stores.back()));
  }
  tb.run(30);

  // reads of the held lines by several sms, each waiting for its line's job
  std::vector<TrackerPtr> held_reads;
  auto read_held = [&](int sm, int i) {
    held_reads.push_back(tracker());
    tb.l1[sm]->load(
        held[static_cast<size_t>(i) % held.size()] * kLineBytes + kSectorBytes * static_cast<uint64_t>(i % kSectors),
        kScopeGpu, handler_of(held_reads.back()));
  };
  for (int i = 0; i < held_reads_setup.reads; i++) read_held(kFirstReader + i % held_reads_setup.readers, i);
  for (int i = 0; i < held_reads_setup.writer_reads; i++) read_held(kWriter, i);
  tb.run(100);

  // then each reader alone sends a burst, so that several of its reads are in the pipeline when
  // the first one begins to wait
  for (int reader = 0; reader < held_reads_setup.readers && held_reads_setup.burst > 0; reader++) {
    uint64_t accepted = tb.l1[kFirstReader + reader]->accepted;
    for (int i = 0; i < held_reads_setup.burst; i++) read_held(kFirstReader + reader, i);
    tb.run(static_cast<uint64_t>(held_reads_setup.gap));
    result.burst_accepted_min =
        std::min(result.burst_accepted_min, static_cast<int>(tb.l1[kFirstReader + reader]->accepted - accepted));
  }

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
  for (const TrackerPtr& read : held_reads)
    if (!read->done) result.held_reads_waiting++;
  for (const TrackerPtr& store : stores)
    if (!store->done) result.held_store_waiting = true;
  for (uint64_t line : held)
    if (received_invalidation(tb, kThrottled, line, jobs_made)) result.throttled_sm_invalidated = true;

  // the reset values return at the boundary that ends the throttled window, so the flush is not throttled
  if (throttled) {
    if (result.throttled_sm_invalidated || !result.held_store_waiting || result.held_reads_waiting < reads_of_held)
      ERROR("%s: the jobs of the held lines ended inside the window (%d of %d reads still waiting), so the case "
            "was not reached",
            name, result.held_reads_waiting, reads_of_held);
    write_budget_register(tb, reg::kBudget, 256);
    write_budget_register(tb, reg::kWindow, 256);
  }

  // every request is answered, the held ones after the throttled sm's next window
  tb.run_until(
      [&] {
        for (const TrackerPtr& answer : answers)
          if (!answer->done) return false;
        for (const TrackerPtr& read : held_reads)
          if (!read->done) return false;
        for (const TrackerPtr& store : stores)
          if (!store->done) return false;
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
  INFO("%s: %llu streaming requests issued, %llu answered in the window of %llu cycles (%.3f per cycle), %d of %d "
       "held reads waiting at its end, window boundary @%llu",
       name, (unsigned long long)result.issued, (unsigned long long)result.responses,
       (unsigned long long)kMeasureCycles, result.throughput, result.held_reads_waiting, reads_of_held,
       (unsigned long long)boundary);
  INFO("%s: answered in the window: %llu read hits, %llu store hits, %llu read misses, %llu store misses", name,
       (unsigned long long)by_kind[0], (unsigned long long)by_kind[1], (unsigned long long)by_kind[2],
       (unsigned long long)by_kind[3]);

  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings = L1Settings();
  finish(tb, held);
  return result;
}

}  // namespace

double isolation_ratio(Tb& tb, const HeldReads& held, const std::string& label, int* burst_accepted) {
  StreamProgram program(tb.rng.next(), held);
  RunResult free_run = isolation_run(tb, program, held, false);
  RunResult held_run = isolation_run(tb, program, held, true);
  tb.report(label + " unthrottled responses per cycle", free_run.throughput);
  tb.report(label + " throttled responses per cycle", held_run.throughput);
  if (burst_accepted != nullptr) *burst_accepted = held_run.burst_accepted_min;
  double ratio = free_run.throughput > 0 ? held_run.throughput / free_run.throughput : 0.0;
  if (free_run.responses == 0) ERROR("the unthrottled run answered no streaming request in its window");
  tb.measure(label + " throttled to unthrottled ratio", ratio, ">=", kMinRatio);
  return ratio;
}

// one sm out of tokens for a long window must not slow the traffic of the others
BXW_TEST(throttled_sm_isolation) {
  HeldReads held;
  held.readers = kCfg.num_sm >= 16 ? 4 : 2;
  held.reads = 12;
  isolation_ratio(tb, held, "isolation");
}
