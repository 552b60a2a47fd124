#include <string>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kThrottled = 0;
constexpr int kOwner = 4;
constexpr int kWriter = 7;
constexpr int kHeldLines = kCfg.jobs + 4;
constexpr uint32_t kWindow = 20000;
constexpr uint32_t kResetBudget = 256;
constexpr uint64_t kSettle = 300;
constexpr uint64_t kStoreGap = 200;
constexpr uint32_t kOwnSet = 8;
constexpr uint32_t kHeldSet = 16;
constexpr uint32_t kStreamSet = 64;

// The owner's store is a hit that needs no invalidation, and only two sms present requests, so the store and
// the read behind it each need a few cycles of arbitration and the unloaded hit latency of 10. The bound is a
// wide margin over that and a hundredth of the window.
constexpr uint64_t kBound = 200;

constexpr int kOwnLines = 4;
constexpr int kStreamOutstanding = 8;
constexpr uint64_t kStreamWarmup = 100;
constexpr uint64_t kMeasureCycles = 4000;
constexpr double kMinRatio = 0.90;

enum class Pressure { kNone, kBudget, kCredits };

struct HeldStores {
  std::vector<uint64_t> lines;
  std::vector<TrackerPtr> stores;
  uint64_t issued = 0;
};

bool all_done(const std::vector<TrackerPtr>& requests) {
  for (const TrackerPtr& request : requests)
    if (!request->done) return false;
  return true;
}

int count_done(const std::vector<TrackerPtr>& requests) {
  int done = 0;
  for (const TrackerPtr& request : requests) done += request->done;
  return done;
}

// written right after reset, and in effect from the next boundary of the 256-cycle reset window
void start(Tb& tb, Pressure pressure) {
  boot(tb);
  bool budget = pressure == Pressure::kBudget;
  tb.apb_write(reg::kBudget, budget ? 1 : kResetBudget);
  tb.apb_write(reg::kWindow, budget ? kWindow : kResetBudget);
  tb.run(kSettle);
}

void track_held(Tb& tb, HeldStores& held, const char* name) {
  std::vector<TrackerPtr> reads;
  for (int i = 0; i < kHeldLines; i++) {
    held.lines.push_back(tb.fresh_line(kHeldSet + static_cast<uint32_t>(i)));
    reads.push_back(tracker());
    tb.l1[kThrottled]->load(held.lines.back() * kLineBytes, kScopeGpu, handler_of(reads.back()));
  }
  tb.run_until([&] { return all_done(reads); }, 20000, "the throttled sm's reads of the held lines");
  for (const TrackerPtr& read : reads)
    if (read->done) expect_tracked(read->result, name);
}

// every store must invalidate the throttled sm, which can take only one (or a credit's worth) at once
void store_held(Tb& tb, HeldStores& held, Pressure pressure) {
  if (pressure == Pressure::kCredits) {
    tb.l1[kThrottled]->settings.hold_credits = true;
    tb.at(tb.cycle + kWindow, [&tb] { tb.l1[kThrottled]->settings.hold_credits = false; });
  }
  held.issued = tb.cycle;
  for (uint64_t line : held.lines) {
    held.stores.push_back(tracker());
    tb.l1[kWriter]->store(line * kLineBytes + kSectorBytes, 0xffu, random_sector(tb.rng), kScopeGpu,
                          handler_of(held.stores.back()));
  }
  tb.run(kStoreGap);
}

int invalidations_since(Tb& tb, int sm, uint64_t after) {
  int count = 0;
  for (const L1::Event& event : tb.l1[sm]->received) count += event.cycle >= after;
  return count;
}

void expect_held(Tb& tb, const HeldStores& held, Pressure pressure, const char* name) {
  if (pressure == Pressure::kNone) return;
  int allowed = pressure == Pressure::kBudget ? 1 : kCfg.link_credits;
  int received = invalidations_since(tb, kThrottled, held.issued);
  int waiting = kHeldLines - count_done(held.stores);
  if (received != allowed || waiting < kHeldLines - allowed)
    ERROR("%s: sm%d received %d invalidations (%d allowed) and %d of %d stores wait @%llu, so the case was "
          "not reached",
          name, kThrottled, received, allowed, waiting, kHeldLines, (unsigned long long)tb.cycle);
}

// the reset values come back at the boundary that ends the throttled window, and held credits at their
// timed release
void release(Tb& tb, Pressure pressure) {
  if (pressure != Pressure::kBudget) return;
  write_budget_register(tb, reg::kBudget, kResetBudget);
  write_budget_register(tb, reg::kWindow, kResetBudget);
}

void check_held_stores(Tb& tb, const HeldStores& held, const char* name) {
  for (size_t i = 0; i < held.lines.size(); i++) {
    const TrackerPtr& store = held.stores[i];
    if (!store->done || store->result.status != kStatusOk) continue;
    uint64_t ack = tb.l1[kThrottled]->ack_cycle(held.lines[i], held.issued);
    if (!ack || ack >= store->result.first_valid)
      ERROR("%s: sm%d's store to line %llx answered @%llu, sm%d's acknowledge %s", name, kWriter,
            (unsigned long long)held.lines[i], (unsigned long long)store->result.first_valid, kThrottled,
            ack ? ("@" + std::to_string(ack)).c_str() : "never seen");
  }
}

void owner_case(Tb& tb, Pressure pressure, const char* name) {
  start(tb, pressure);
  HeldStores held;
  track_held(tb, held, name);
  uint64_t own = tb.fresh_line(kOwnSet);
  expect_tracked(do_load(tb, kOwner, own * kLineBytes), name);
  store_held(tb, held, pressure);
  expect_held(tb, held, pressure, name);

  // the read must reach the slice, so it queues behind the store on the owner's port
  tb.l1[kOwner]->settings.caching = false;
  TrackerPtr store = tracker();
  TrackerPtr read = tracker();
  tb.l1[kOwner]->store(own * kLineBytes + kSectorBytes, 0xffffu, random_sector(tb.rng), kScopeGpu,
                       handler_of(store));
  tb.l1[kOwner]->load(own * kLineBytes, kScopeGpu, handler_of(read));
  uint64_t issued = tb.cycle;
  for (uint64_t i = 0; i < 2 * kBound && !(store->done && read->done); i++) tb.step();
  expect_held(tb, held, pressure, name);
  if (!store->done || store->result.first_valid - issued > kBound)
    ERROR("%s: sm%d's store to line %llx, which has no other sharer, was not answered within %llu cycles of its "
          "issue",
          name, kOwner, (unsigned long long)own, (unsigned long long)kBound);
  if (!read->done || read->result.first_valid - issued > kBound)
    ERROR("%s: sm%d's read of line %llx behind its store was not answered within %llu cycles of its issue", name,
          kOwner, (unsigned long long)own, (unsigned long long)kBound);

  release(tb, pressure);
  std::vector<TrackerPtr> everything = held.stores;
  everything.push_back(store);
  everything.push_back(read);
  tb.run_until([&] { return all_done(everything); }, 3 * static_cast<uint64_t>(kWindow),
               "the held stores and the owner's store and read");

  uint64_t store_latency = store->done ? store->result.first_valid - issued : 0;
  uint64_t read_latency = read->done ? read->result.first_valid - issued : 0;
  INFO("%s: owner's store answered %llu cycles and its read %llu cycles after issue (bound %llu), %d of %d held "
       "stores answered, the last @%llu",
       name, (unsigned long long)store_latency, (unsigned long long)read_latency, (unsigned long long)kBound,
       count_done(held.stores), kHeldLines, (unsigned long long)tb.cycle);
  tb.report(std::string(name) + " owner store latency (cycles)", static_cast<double>(store_latency));
  tb.report(std::string(name) + " owner read latency (cycles)", static_cast<double>(read_latency));
  if (store->done && store->result.status != kStatusOk)
    ERROR("%s: the owner's store got %s", name, status_name(store->result.status));
  check_held_stores(tb, held, name);

  tb.l1[kOwner]->settings = L1Settings();
  std::vector<uint64_t> lines = held.lines;
  lines.push_back(own);
  finish(tb, lines);
}

bool streams(int sm) { return sm != kThrottled && sm != kWriter; }

struct StreamOp {
  bool store;
  uint64_t addr;
  uint32_t mask;
  Sector data;
};

// lines of each streaming sm and its requests, the same in both runs
struct PrivateStream {
  std::vector<std::vector<uint64_t>> lines;
  std::vector<std::vector<StreamOp>> ops;

  PrivateStream(Tb& tb, uint64_t seed) : lines(kCfg.num_sm), ops(kCfg.num_sm) {
    Rng rng(seed);
    int streamers = kCfg.num_sm - 2;
    int per_sm = static_cast<int>(4 * kMeasureCycles) / streamers + 64;
    // one set per sm keeps the final flush short
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      if (!streams(sm)) continue;
      for (int i = 0; i < kOwnLines; i++)
        lines[sm].push_back(tb.fresh_line(kStreamSet + static_cast<uint32_t>(sm)));
      for (int i = 0; i < per_sm; i++) {
        StreamOp entry;
        entry.store = rng.range(0, 99) < 40;
        uint64_t line = lines[sm][static_cast<size_t>(rng.range(0, kOwnLines - 1))];
        entry.addr = line * kLineBytes + static_cast<uint64_t>(rng.range(0, kSectors - 1)) * kSectorBytes;
        entry.mask = random_mask(rng);
        entry.data = random_sector(rng);
        ops[sm].push_back(entry);
      }
    }
  }
};

double stream_run(Tb& tb, const PrivateStream& program, bool throttled) {
  const char* name = throttled ? "throttled run" : "unthrottled run";
  Pressure pressure = throttled ? Pressure::kBudget : Pressure::kNone;
  start(tb, pressure);

  // each streaming sm tracks every sector of its lines, so its stores invalidate nobody
  std::vector<TrackerPtr> warm;
  for (int sm = 0; sm < kCfg.num_sm; sm++)
    for (uint64_t line : program.lines[sm])
      for (int sector = 0; sector < kSectors; sector++) {
        warm.push_back(tracker());
        tb.l1[sm]->load(line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes, kScopeGpu,
                        handler_of(warm.back()));
      }
  tb.run_until([&] { return all_done(warm); }, 20000, "the streaming sms' reads of their own lines");
  for (const TrackerPtr& read : warm)
    if (read->done && !read->result.from_l1) expect_tracked(read->result, name);
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    if (!streams(sm)) continue;
    tb.l1[sm]->settings.caching = false;
    tb.l1[sm]->settings.max_outstanding = kStreamOutstanding;
  }

  HeldStores held;
  track_held(tb, held, name);
  store_held(tb, held, pressure);
  expect_held(tb, held, pressure, name);

  uint64_t start_cycle = tb.cycle + kStreamWarmup;
  uint64_t end = start_cycle + kMeasureCycles;
  std::vector<size_t> next(kCfg.num_sm, 0);
  std::vector<TrackerPtr> answers;
  uint64_t issued = 0;
  tb.hooks.push_back([&] {
    if (tb.cycle >= end) return;
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      L1& cache = *tb.l1[sm];
      if (!streams(sm) || !cache.can_issue() || next[sm] >= program.ops[sm].size()) continue;
      const StreamOp& entry = program.ops[sm][next[sm]++];
      answers.push_back(tracker());
      if (entry.store)
        cache.store(entry.addr, entry.mask, entry.data, kScopeGpu, handler_of(answers.back()));
      else
        cache.load(entry.addr, kScopeGpu, handler_of(answers.back()));
      issued++;
    }
  });
  tb.run(end - tb.cycle);
  tb.hooks.pop_back();

  for (int sm = 0; sm < kCfg.num_sm; sm++)
    if (streams(sm) && next[sm] >= program.ops[sm].size())
      ERROR("%s: sm%d ran out of its program inside the window", name, sm);
  expect_held(tb, held, pressure, name);
  int held_answered = count_done(held.stores);
  for (int sm = 0; sm < kCfg.num_sm; sm++)
    if (streams(sm) && invalidations_since(tb, sm, held.issued) > 0)
      ERROR("%s: sm%d was invalidated, so its lines were not its own", name, sm);

  release(tb, pressure);
  std::vector<TrackerPtr> everything = held.stores;
  everything.insert(everything.end(), answers.begin(), answers.end());
  tb.run_until([&] { return all_done(everything); }, 3 * static_cast<uint64_t>(kWindow),
               "the held stores and the streaming requests");
  check_held_stores(tb, held, name);

  uint64_t responses = 0;
  for (const TrackerPtr& answer : answers)
    if (answer->done && answer->result.first_valid >= start_cycle && answer->result.first_valid < end) responses++;
  double throughput = static_cast<double>(responses) / static_cast<double>(kMeasureCycles);
  INFO("%s: %llu streaming requests issued, %llu answered in the window of %llu cycles (%.3f per cycle), %d of %d "
       "held stores answered by its end",
       name, (unsigned long long)issued, (unsigned long long)responses, (unsigned long long)kMeasureCycles,
       throughput, held_answered, kHeldLines);

  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings = L1Settings();
  std::vector<uint64_t> lines = held.lines;
  for (const std::vector<uint64_t>& own : program.lines) lines.insert(lines.end(), own.begin(), own.end());
  finish(tb, lines);
  return throughput;
}

}  // namespace

// SM 0 has one token per 20,000-cycle window while SM 7's stores to Cfg.Jobs + 4 of its lines wait for it
BXW_TEST(throttled_sm_store_budget) { owner_case(tb, Pressure::kBudget, "throttled store budget"); }

// the same, with the reset budget and SM 0 keeping inv_credit_i low for 20,000 cycles
BXW_TEST(throttled_sm_store_credit) { owner_case(tb, Pressure::kCredits, "throttled store credit"); }

BXW_TEST(throttled_sm_store_mix) {
  PrivateStream program(tb, tb.rng.next());
  double free_run = stream_run(tb, program, false);
  double held_run = stream_run(tb, program, true);
  tb.report("throttled store mix unthrottled responses per cycle", free_run);
  tb.report("throttled store mix throttled responses per cycle", held_run);
  if (free_run <= 0) ERROR("the unthrottled run answered no streaming request in its window");
  double ratio = free_run > 0 ? held_run / free_run : 0.0;
  tb.measure("throttled store mix throttled to unthrottled ratio", ratio, ">=", kMinRatio);
}
