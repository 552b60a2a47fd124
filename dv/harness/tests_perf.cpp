#include <algorithm>

#include "log.h"
#include "tests.h"

namespace {

void unthrottle(Tb& tb, int outstanding) {
  for (auto& cache : tb.l1) {
    cache->settings.caching = false;
    cache->settings.rsp_ready = 1.0;
    cache->settings.max_outstanding = outstanding;
  }
  tb.mem.settings.ar_ready = 1.0;
  tb.mem.settings.aw_ready = 1.0;
  tb.mem.settings.w_ready = 1.0;
  tb.mem.settings.r_idle = 0.0;
}

uint64_t responses(Tb& tb) {
  uint64_t total = 0;
  for (auto& cache : tb.l1) total += cache->responses;
  return total;
}

}  // namespace

BXW_TEST(perf_read_hits) {
  boot(tb);
  unthrottle(tb, 8);
  int count = std::min(256, kCfg.sets);
  std::vector<uint64_t> lines;
  for (int set = 0; set < count; set++) lines.push_back(tb.fresh_line(static_cast<uint32_t>(set)));
  size_t next = 0;
  tb.run_until(
      [&] {
        for (int sm = 0; sm < kCfg.num_sm && next < lines.size(); sm++)
          if (tb.l1[sm]->can_issue()) tb.l1[sm]->load(lines[next++] * kLineBytes);
        return next >= lines.size();
      },
      20000, "the warm-up reads");
  tb.drain();

  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (tb.l1[sm]->can_issue()) {
        uint64_t line = lines[tb.rng.range(0, count - 1)];
        tb.l1[sm]->load(line * kLineBytes + 32 * static_cast<uint64_t>(tb.rng.range(0, 3)));
      }
  });
  tb.run(300);
  uint64_t start = responses(tb);
  const uint64_t window = 2000;
  tb.run(window);
  tb.hooks.pop_back();
  tb.measure("read-hit throughput (responses per cycle)", static_cast<double>(responses(tb) - start) / window,
             ">=", 0.9);
  tb.drain();
}

static void stream(Tb& tb, int sectors_per_line, const char* name, bool target) {
  const int outstanding = 24;
  unthrottle(tb, outstanding);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 400;
  uint64_t set = 0;
  std::vector<uint64_t> current(kCfg.num_sm, 0);
  std::vector<int> used(kCfg.num_sm, sectors_per_line);
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      L1& cache = *tb.l1[sm];
      if (!cache.can_issue()) continue;
      if (used[sm] == sectors_per_line) {
        current[sm] = tb.fresh_line(static_cast<uint32_t>(set++ % static_cast<uint64_t>(kCfg.sets)));
        used[sm] = 0;
      }
      cache.load(current[sm] * kLineBytes + 32 * static_cast<uint64_t>(used[sm]++));
    }
  });
  tb.run(1500);
  uint64_t start = tb.mem.r_beats;
  const uint64_t window = 4000;
  tb.run(window);
  tb.hooks.pop_back();
  double rate = static_cast<double>(tb.mem.r_beats - start) / window;
  if (target)
    tb.measure(name, rate, ">=", 0.85);
  else
    tb.report(name, rate);

  // regression guard at the streaming bound of the design document: a line costs one
  // allocation, one append per further sector and the fill-done pass, and the SMs keep
  // `outstanding` requests over a round trip of at least 425 cycles plus the beats of a line
  if (sectors_per_line > 1) {
    double passes = sectors_per_line + 1;
    double pipeline = std::min(1.0, kBeatsPerLine / passes);
    double lines = kCfg.num_sm * outstanding / static_cast<double>(sectors_per_line);
    double round_trip = 425.0 + kBeatsPerLine;
    double bound = std::min(pipeline, lines * kBeatsPerLine / round_trip);
    // the memory interleaves ready bursts at random, which lengthens the round trip
    double margin = bound < pipeline ? 0.07 : 0.03;
    if (rate < bound - margin)
      ERROR("%s %.3f is below the streaming bound %.3f less %.2f", name, rate, bound, margin);
  }
  tb.drain(30000);
  tb.mem.settings.fixed_latency = false;
}

BXW_TEST(perf_stream) {
  boot(tb);
  stream(tb, 1, "streaming primary misses (R beats per cycle)", true);
  stream(tb, 4, "streaming four sectors per line (R beats per cycle)", false);
  tb.check(false);
}

BXW_TEST(perf_atomic_stream) {
  boot(tb);
  unthrottle(tb, 16);
  uint64_t addr = tb.fresh_line(12) * kLineBytes + 36;
  do_load(tb, 0, addr);
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (tb.l1[sm]->can_issue()) tb.l1[sm]->atomic(addr, kAmoAdd, 0, tb.rng.next() | 1, 0);
  });
  tb.run(300);
  uint64_t start = responses(tb);
  const uint64_t window = 2000;
  tb.run(window);
  tb.hooks.pop_back();
  tb.measure("same-address atomic adds (responses per cycle)",
             static_cast<double>(responses(tb) - start) / window, ">=", 0.95);
  tb.drain();
  do_load(tb, 1, addr);
  tb.check(false);
}

BXW_TEST(perf_hit_latency) {
  boot(tb);
  unthrottle(tb, 4);
  uint64_t line = tb.fresh_line(3);
  do_load(tb, 0, line * kLineBytes);
  tb.drain();
  uint64_t worst = 0;
  uint64_t best = ~uint64_t{0};
  for (int i = 0; i < 24; i++) {
    tb.run(30);
    Completion hit = do_load(tb, i % kCfg.num_sm, line * kLineBytes + 32 * static_cast<uint64_t>(i % 4));
    if (hit.status != kStatusOk) continue;
    worst = std::max(worst, hit.done - hit.accept);
    best = std::min(best, hit.done - hit.accept);
  }
  if (best == ~uint64_t{0}) ERROR("no hit completed");
  tb.report("unloaded hit latency, best (cycles)", static_cast<double>(best));
  tb.measure("unloaded hit latency (cycles)", static_cast<double>(worst), "<=", 10);
  tb.check(false);
}
