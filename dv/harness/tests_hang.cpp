#include <algorithm>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kWriter = 0;
constexpr int kSharer = 1;
constexpr int kFirstReader = 2;
constexpr int kRounds = 15;
constexpr uint64_t kHeldCycles = 300;
constexpr uint64_t kDrainCycles = 6000;

}  // namespace

// Reads of two lines with live jobs fill the hold queue, so later reads of the second line
// wait for order in the shared queue and move into the hold queue after its last release.
BXW_TEST(replay_pool_release_hang) {
  boot(tb);
  const char* name = "replay pool release hang";
  const int readers = kCfg.num_sm - kFirstReader;
  for (int sm = kFirstReader; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings.caching = false;

  int rounds_run = 0;
  int late_reads = 0;
  int second_total = 0;
  for (int round = 0; round < kRounds; round++) {
    uint64_t first = tb.fresh_line(static_cast<uint32_t>(180 + 2 * round));
    uint64_t second = tb.fresh_line(static_cast<uint32_t>(181 + 2 * round));

    // the sharer tracks both lines and holds its invalidations, so both jobs stay live
    expect_tracked(do_load(tb, kSharer, first * kLineBytes), name);
    expect_tracked(do_load(tb, kSharer, second * kLineBytes), name);
    tb.l1[kSharer]->settings.hold_invalidations = true;
    uint64_t start = tb.cycle;
    std::vector<TrackerPtr> stores;
    for (uint64_t line : {first, second}) {
      stores.push_back(tracker());
      tb.l1[kWriter]->store(line * kLineBytes, 0xffu, random_sector(tb.rng), kScopeGpu, handler_of(stores.back()));
    }
    if (!tb.run_until(
            [&] {
              return received_invalidation(tb, kSharer, first, start) &&
                     received_invalidation(tb, kSharer, second, start);
            },
            2000, "the invalidations of both lines"))
      break;

    // a burst on the first line takes the read slots and nearly fills the hold queue, and the
    // burst on the second line follows once the first line waits there
    int first_count = 13 + round % 5;
    uint64_t gap = 8 + 8 * static_cast<uint64_t>(round / 5);
    int half = readers / 2;
    std::vector<TrackerPtr> reads;
    std::vector<TrackerPtr> second_reads;
    auto issue = [&](int count, int base, int span, uint64_t line, bool late) {
      for (int i = 0; i < count; i++) {
        int sm = kFirstReader + base + i % span;
        uint64_t addr = line * kLineBytes + static_cast<uint64_t>((i / span) % kSectors) * kSectorBytes;
        reads.push_back(tracker());
        if (late) second_reads.push_back(reads.back());
        tb.l1[sm]->load(addr, kScopeGpu, handler_of(reads.back()));
      }
    };
    issue(first_count, 0, half, first, false);
    tb.run(gap);
    issue(std::min(2 * (readers - half), kSectors * (readers - half)), half, readers - half, second, true);
    tb.run(kHeldCycles);
    for (const TrackerPtr& read : reads)
      if (read->done)
        ERROR("%s: round %d, a read of a line with a live job was answered before the job ended", name, round);

    // the jobs end together, and every request must then be answered
    uint64_t release = tb.cycle;
    tb.l1[kSharer]->settings.hold_invalidations = false;
    bool answered = tb.run_until(
        [&] {
          for (const TrackerPtr& read : reads)
            if (!read->done) return false;
          for (const TrackerPtr& store : stores)
            if (!store->done) return false;
          return true;
        },
        kDrainCycles, "every read and store after the jobs ended");
    rounds_run++;
    if (!answered) {
      int waiting = 0;
      for (const TrackerPtr& read : second_reads)
        if (!read->done) waiting++;
      ERROR("%s: round %d (%d reads of the first line, gap %llu), %d reads of the second line never answered", name,
            round, first_count, (unsigned long long)gap, waiting);
      break;
    }
    second_total += static_cast<int>(second_reads.size());
    for (const TrackerPtr& read : second_reads)
      if (read->result.done > release) late_reads++;
    tb.drain();
  }

  // every read of the second line waited for its job, so it was replayed
  INFO("%s: %d rounds, %d of %d reads of the second line answered after the jobs ended", name, rounds_run, late_reads,
       second_total);
  if (late_reads != second_total || second_total == 0)
    ERROR("%s: %d of %d reads of the second line did not wait for its job, so the case was not reached", name,
          second_total - late_reads, second_total);
  finish(tb);
}
