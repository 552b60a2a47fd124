#include <algorithm>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kHolder = 0;
constexpr int kWriter = 1;
constexpr int kJobLines = 8;
constexpr int kOwnLines = 2;
constexpr int kPerSm = 7;
constexpr int kMissSms = 2;
constexpr int kMissSmHolds = 2;
constexpr int kLive = 4;
// four taken into the slice and two more in the port queue
constexpr int kLoaded = kLive + kCfg.sm_queue_depth;
constexpr int kTargetsPerWallLine = 6;
constexpr uint64_t kSettle = 600;
constexpr uint64_t kBurstGap = 500;
constexpr uint64_t kHoldOn = 150;
constexpr uint64_t kHoldOff = 40;
// far above any wait that the progress rules allow once nothing is held back on purpose
constexpr uint64_t kWatchdog = 20000;

struct Sent {
  TrackerPtr done;
  bool counted;
  const char* what;
  uint64_t addr;
};

struct Loader {
  Tb& tb;
  std::vector<std::vector<Sent>> sent;
  std::vector<uint64_t> base;

  explicit Loader(Tb& bench) : tb(bench), sent(kCfg.num_sm), base(kCfg.num_sm) {
    for (int sm = 0; sm < kCfg.num_sm; sm++) base[sm] = tb.l1[sm]->accepted;
  }

  TrackerPtr add(int sm, bool counted, const char* what, uint64_t addr) {
    sent[sm].push_back({tracker(), counted, what, addr});
    return sent[sm].back().done;
  }

  void load(int sm, uint64_t addr, bool counted) {
    tb.l1[sm]->load(addr, kScopeGpu, handler_of(add(sm, counted, "read", addr)));
  }

  void store(int sm, uint64_t addr, bool counted) {
    tb.l1[sm]->store(addr, random_mask(tb.rng), random_sector(tb.rng), kScopeGpu,
                     handler_of(add(sm, counted, "store", addr)));
  }

  void atomic(int sm, uint64_t addr, bool counted) {
    int size = tb.rng.chance(0.5) ? 1 : 0;
    tb.l1[sm]->atomic(addr, kAmoAdd, size, tb.rng.next() | 1, 0, kScopeGpu,
                      handler_of(add(sm, counted, "atomic", addr)));
  }

  // counted requests of the sm accepted at its port and not answered
  int inside(int sm) const {
    uint64_t accepted = tb.l1[sm]->accepted - base[sm];
    int count = 0;
    for (size_t i = 0; i < sent[sm].size() && i < accepted; i++)
      if (sent[sm][i].counted && !sent[sm][i].done->done) count++;
    return count;
  }

  int answered_counted() const {
    int count = 0;
    for (const auto& list : sent)
      for (const Sent& entry : list)
        if (entry.counted && entry.done->done) count++;
    return count;
  }

  bool all_answered() const {
    for (const auto& list : sent)
      for (const Sent& entry : list)
        if (!entry.done->done) return false;
    return true;
  }
};

uint64_t sector_addr(Tb& tb, uint64_t line) {
  return line * kLineBytes + static_cast<uint64_t>(tb.rng.range(0, kSectors - 1)) * kSectorBytes;
}

}  // namespace

// Every SM gets four requests that wait inside the slice at once, in both replay queues, and two more in its
// port queue. Most wait in the hold queue for the admission of invalidations to an SM that holds its
// invalidations and so its link credits, or for a read slot on a line with a live job. Two SMs also wait in
// the shared queue for a store-data pool entry and for an MSHR, while every MSHR waits for its fill. The
// holds are then released in bursts while random traffic keeps arriving.
BXW_TEST(replay_queues_full) {
  boot(tb);
  const char* name = "replay queues full";
  const int sms = kCfg.num_sm;
  tb.apb_write(reg::kPolicy, reg::kPolicyInclusive);
  for (int sm = 0; sm < sms; sm++) {
    tb.l1[sm]->settings.caching = false;
    tb.l1[sm]->settings.victim_fills = false;
    tb.l1[sm]->settings.max_outstanding = 64;
  }

  // lines tracked by the holder: the job lines first, then two lines of every other sm
  std::vector<uint64_t> job_lines;
  std::vector<std::vector<uint64_t>> own_lines(sms);
  std::vector<uint64_t> tracked;
  uint32_t set = 3;
  for (int i = 0; i < kJobLines; i++) job_lines.push_back(tb.fresh_line(set++ % kCfg.sets));
  for (int sm = 0; sm < sms; sm++) {
    if (sm == kHolder) continue;
    for (int i = 0; i < kOwnLines; i++) own_lines[sm].push_back(tb.fresh_line(set++ % kCfg.sets));
  }
  tracked = job_lines;
  for (const auto& lines : own_lines) tracked.insert(tracked.end(), lines.begin(), lines.end());
  std::vector<TrackerPtr> setup;
  size_t next = 0;
  tb.run_until(
      [&] {
        while (next < tracked.size() && tb.l1[kHolder]->can_issue()) {
          setup.push_back(tracker());
          tb.l1[kHolder]->load(tracked[next++] * kLineBytes, kScopeGpu, handler_of(setup.back()));
        }
        if (next < tracked.size()) return false;
        for (const TrackerPtr& read : setup)
          if (!read->done) return false;
        return true;
      },
      20000, "the reads that make the holder a sharer");
  for (const TrackerPtr& read : setup)
    if (read->done && !expect_tracked(read->result, name)) break;

  // every MSHR waits for a fill that memory holds back, each opened by a read of a known sm
  std::vector<uint64_t> wall;
  std::vector<std::vector<uint64_t>> wall_of(sms);
  std::vector<TrackerPtr> wall_reads;
  for (int i = 0; i < kCfg.mshrs; i++) {
    int sm = i % sms;
    uint64_t line = tb.fresh_line(static_cast<uint32_t>((set + 7 * static_cast<uint32_t>(i)) % kCfg.sets));
    tb.mem.hold_reads(line);
    wall.push_back(line);
    wall_of[sm].push_back(line);
    wall_reads.push_back(tracker());
    tb.l1[sm]->load(line * kLineBytes, kScopeGpu, handler_of(wall_reads.back()));
  }
  if (!tb.run_until([&] { return tb.mem.outstanding_reads() == kCfg.mshrs; }, 10000,
                    "every MSHR to hold a fill that memory holds back")) {
    finish(tb);
    return;
  }

  // the holder keeps every invalidation, so it takes no more than its link credits
  tb.l1[kHolder]->settings.hold_invalidations = true;
  std::vector<TrackerPtr> admitted;
  uint64_t start = tb.cycle;
  for (uint64_t line : job_lines) {
    admitted.push_back(tracker());
    tb.l1[kWriter]->store(sector_addr(tb, line), random_mask(tb.rng), random_sector(tb.rng), kScopeGpu,
                          handler_of(admitted.back()));
  }
  tb.run_until(
      [&] {
        for (uint64_t line : job_lines)
          if (!received_invalidation(tb, kHolder, line, start)) return false;
        return true;
      },
      3000, "the invalidations of the job lines");

  Loader loader(tb);
  int fewest_seen = 0;
  uint64_t full_cycle = 0;
  std::vector<int> most(sms, 0);
  bool sampling = true;
  tb.hooks.push_back([&] {
    if (!sampling) return;
    int fewest = kPerSm;
    for (int sm = 0; sm < sms; sm++) {
      int count = loader.inside(sm);
      most[sm] = std::max(most[sm], count);
      fewest = std::min(fewest, count);
    }
    fewest_seen = std::max(fewest_seen, fewest);
    if (fewest >= kLoaded && !full_cycle) full_cycle = tb.cycle;
  });

  // hold queue load: reads of lines with live jobs, and stores and atomics that need the holder
  auto hold_request = [&](int sm) {
    int pick = sm == kHolder ? 2 : static_cast<int>(tb.rng.range(0, 2));
    if (pick == 2) {
      loader.load(sm, sector_addr(tb, job_lines[tb.rng.range(0, kJobLines - 1)]), true);
      return;
    }
    uint64_t line = own_lines[sm][tb.rng.range(0, kOwnLines - 1)];
    if (pick == 0)
      loader.store(sm, sector_addr(tb, line), true);
    else
      loader.atomic(sm, line * kLineBytes + 8 * static_cast<uint64_t>(tb.rng.range(0, 3)), true);
  };
  const int first_miss_sm = sms - kMissSms;
  for (int sm = 0; sm < sms; sm++)
    for (int i = 0; i < (sm < first_miss_sm ? kPerSm : kMissSmHolds); i++) hold_request(sm);
  tb.run_until(
      [&] {
        for (int sm = 0; sm < sms; sm++)
          if (loader.inside(sm) < (sm < first_miss_sm ? kLoaded : kMissSmHolds)) return false;
        return true;
      },
      kWatchdog, "the hold queue load");
  uint64_t passes = probe_replay_passes();
  tb.run(kSettle);
  tb.report("replay queues full replay passes per cycle while nothing can unblock",
            static_cast<double>(probe_replay_passes() - passes) / kSettle);

  // The last sms, with two waiting requests each and so two free places, send stores to their own held
  // fills, which no other sm uses, so the waiting requests must not hold them back. Each waiting request
  // tries again at most once per window boundary while nothing else can unblock it, which leaves at least
  // half of the issue cycles of every window to new requests, so two windows are ample for them.
  const uint64_t window = tb.apb_read(reg::kWindow);
  int pool_stores = 0;
  uint64_t presented = tb.cycle;
  for (int sm = first_miss_sm; sm < sms; sm++) {
    int share = kCfg.pool_entries / kMissSms;
    for (int i = 0; i < share; i++) {
      uint64_t line = wall_of[sm][static_cast<size_t>(i / kTargetsPerWallLine) % wall_of[sm].size()];
      loader.store(sm, sector_addr(tb, line), false);
      pool_stores++;
    }
  }
  tb.run_until(
      [&] {
        for (int sm = first_miss_sm; sm < sms; sm++)
          if (tb.l1[sm]->accepted - loader.base[sm] < loader.sent[sm].size()) return false;
        return true;
      },
      kWatchdog, "the stores queued on the held fills");
  uint64_t taken = tb.cycle - presented;
  tb.report("replay queues full cycles to accept the stores to held fills", taken);
  if (taken > 2 * window)
    ERROR("%s: the %d stores of sm%d to sm%d to lines that no other sm uses took %llu cycles to be accepted, more "
          "than two windows (%llu), while no waiting request could be unblocked",
          name, pool_stores, first_miss_sm, sms - 1, (unsigned long long)taken, (unsigned long long)(2 * window));

  // then one store waits for a pool entry and one miss for an MSHR in each of them
  for (int sm = first_miss_sm; sm < sms; sm++) {
    loader.store(sm, sector_addr(tb, wall_of[sm].back()), true);
    loader.load(sm, sector_addr(tb, tb.fresh_line(static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1)))), true);
    for (int i = 0; i < kPerSm - kMissSmHolds - 2; i++) hold_request(sm);
  }
  tb.run_until([&] { return full_cycle != 0; }, kWatchdog, "every sm to hold its requests in the slice");
  tb.run(kSettle);
  sampling = false;

  INFO("%s: %d pool stores, fewest counted requests inside an sm at one instant %d (all at %d or more at cycle %llu)",
       name, pool_stores, fewest_seen, kLoaded, (unsigned long long)full_cycle);
  for (int sm = 0; sm < sms; sm++)
    if (most[sm] < kLoaded)
      INFO("%s: sm%d had at most %d counted requests unanswered, %zu of %zu sent accepted", name, sm, most[sm],
           static_cast<size_t>(tb.l1[sm]->accepted - loader.base[sm]), loader.sent[sm].size());
  tb.report("replay queues full fewest requests inside one sm at once", fewest_seen);
  if (!full_cycle)
    ERROR("%s: the sms never had %d accepted requests each unanswered at once (at most %d), so the queues "
          "were not loaded",
          name, kLoaded, fewest_seen);

  // nothing that waits on the holder or a held fill may be answered yet
  if (loader.answered_counted())
    for (int sm = 0; sm < sms; sm++)
      for (const Sent& entry : loader.sent[sm])
        if (entry.counted && entry.done->done)
          ERROR("%s: sm%d %s of %llx answered at cycle %llu while its line still waited on held invalidations or a "
                "held fill",
                name, sm, entry.what, (unsigned long long)entry.addr, (unsigned long long)entry.done->result.done);
  for (const TrackerPtr& store : admitted)
    if (store->done) ERROR("%s: a store acknowledged before the holder acknowledged its invalidation", name);

  // bursts: half the fills, then the holder in spells, then the other fills, with traffic throughout
  TrafficMix mix;
  mix.issue_rate = 0.05;
  mix.ops_per_sm = 30;
  RandomTraffic traffic(tb, mix, 6, 3, 2);
  traffic.start();
  for (size_t i = 0; i < wall.size(); i += 2) tb.mem.release_reads(wall[i]);
  tb.run(kBurstGap);

  uint64_t spell_start = tb.cycle;
  bool holding = true;
  tb.hooks.push_back([&] {
    if (!holding) return;
    uint64_t phase = (tb.cycle - spell_start) % (kHoldOn + kHoldOff);
    tb.l1[kHolder]->settings.hold_invalidations = phase >= kHoldOff;
  });
  tb.run(kBurstGap);
  for (size_t i = 1; i < wall.size(); i += 2) tb.mem.release_reads(wall[i]);
  tb.run(kBurstGap);
  holding = false;
  tb.l1[kHolder]->settings.hold_invalidations = false;
  uint64_t last_release = tb.cycle;

  bool answered = tb.run_until(
      [&] {
        if (!loader.all_answered()) return false;
        for (const TrackerPtr& request : admitted)
          if (!request->done) return false;
        for (const TrackerPtr& request : wall_reads)
          if (!request->done) return false;
        return true;
      },
      kWatchdog, "every loaded request after the last release");
  if (!answered) {
    int waiting = 0;
    for (int sm = 0; sm < sms; sm++)
      for (const Sent& entry : loader.sent[sm])
        if (!entry.done->done) {
          if (++waiting <= 8)
            ERROR("%s: sm%d %s of %llx unanswered %llu cycles after the last release", name, sm, entry.what,
                  (unsigned long long)entry.addr, (unsigned long long)kWatchdog);
        }
    ERROR("%s: %d loaded requests unanswered", name, waiting);
  }
  uint64_t latest = 0;
  for (const auto& list : loader.sent)
    for (const Sent& entry : list)
      if (entry.done->done) latest = std::max(latest, entry.done->result.done);
  if (latest > last_release) tb.report("replay queues full cycles from last release to last answer", latest - last_release);

  tb.run_until([&] { return traffic.done(); }, kWatchdog, "the random traffic");
  traffic.stop();
  finish(tb, wall);
}
