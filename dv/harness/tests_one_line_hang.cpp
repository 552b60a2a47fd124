#include <memory>
#include <vector>

#include "log.h"
#include "scenario.h"

// Reads of one line outnumber the read slots while a store job of the line waits for an acknowledge, so the
// last read waits for the job, and a system-scope atomic, a read and four stores of the line queue behind it.
// When the job ends, the atomic takes the line away, the read behind it waits for the atomic's MSHR, and the
// stores wait for order behind that read. Every request must still be answered.
BXW_TEST(one_line_hold_order) {
  boot(tb);
  const char* name = "one line hold order";
  const int writer = 0;
  const int holder = 1;
  const int readers[] = {2, 3};
  const int atomic_sm = 4;
  const int late_reader = 5;
  const int late_writers[] = {6, 7, writer, holder};
  const int reads_each = 5;
  const uint64_t answer_bound = 4000;

  tb.apb_write(reg::kPolicy, reg::kPolicyInclusive);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 300;
  for (auto& cache : tb.l1) cache->settings.caching = false;
  uint64_t x = tb.fresh_line(static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1)));
  uint64_t base = x * kLineBytes;

  // the holder keeps its invalidation, so the writer's store job stays live
  if (!expect_tracked(do_load(tb, holder, base), name)) return;
  tb.l1[holder]->settings.hold_invalidations = true;
  auto store = tracker();
  tb.l1[writer]->store(base, 0xffffffffu, random_sector(tb.rng), kScopeGpu, handler_of(store));
  tb.run(40);

  std::vector<TrackerPtr> waiting;
  auto add = [&] {
    waiting.push_back(tracker());
    return handler_of(waiting.back());
  };
  for (int i = 0; i < reads_each; i++)
    for (int sm : readers)
      tb.l1[sm]->load(base + kSectorBytes * static_cast<uint64_t>(i % kSectors), kScopeGpu, add());
  tb.run(80);

  // these queue behind the reads that wait for the job
  size_t first_behind = waiting.size();
  tb.l1[atomic_sm]->atomic(base + 8, kAmoAdd, 1, 5, 0, kScopeSystem, add());
  tb.run(20);
  tb.l1[late_reader]->load(base + 2 * kSectorBytes, kScopeGpu, add());
  tb.run(20);
  for (int sm : late_writers) {
    tb.l1[sm]->store(base + 3 * kSectorBytes, 0x0000ffffu, random_sector(tb.rng), kScopeGpu, add());
    tb.run(10);
  }
  tb.run(100);

  int answered = 0;
  for (size_t i = first_behind; i < waiting.size(); i++)
    if (waiting[i]->done) answered++;
  if (!received_invalidation(tb, holder, x) || store->done || answered)
    ERROR("%s: the job on the line ended early (%d of %zu requests behind it answered), so the case was not reached",
          name, answered, waiting.size() - first_behind);

  // the acknowledge ends the job, and every request behind it must complete
  uint64_t release = tb.cycle;
  tb.l1[holder]->settings.hold_invalidations = false;
  bool done = tb.run_until(
      [&] {
        for (const TrackerPtr& request : waiting)
          if (!request->done) return false;
        return store->done;
      },
      answer_bound, "every request of the line after the acknowledge");
  if (!done) {
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (tb.l1[sm]->outstanding())
        ERROR("%s: sm%d still has %d requests outstanding", name, sm, tb.l1[sm]->outstanding());
  }
  INFO("%s: %zu requests queued behind the job, all answered %llu cycles after the acknowledge was allowed", name,
       waiting.size() + 1, (unsigned long long)(tb.cycle - release));
  tb.mem.settings.fixed_latency = false;
  finish(tb, {x});
}
