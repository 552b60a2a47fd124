#include <algorithm>
#include <memory>

#include "Vbxw_top.h"
#include "log.h"
#include "tests.h"

namespace {

// bounds of the interface specification and the design description
constexpr uint64_t kAcceptGap = 100;
constexpr uint64_t kFirstTargetAfterBeat = 12;

void answer_at_once(Tb& tb, int outstanding) {
  for (auto& cache : tb.l1) {
    cache->settings.caching = false;
    cache->settings.rsp_ready = 1.0;
    cache->settings.max_outstanding = outstanding;
  }
}

std::vector<uint64_t> resident_lines(Tb& tb, int count) {
  std::vector<uint64_t> lines;
  for (int set = 0; set < count; set++) lines.push_back(tb.fresh_line(static_cast<uint32_t>(set % kCfg.sets)));
  size_t next = 0;
  tb.run_until(
      [&] {
        for (int sm = 0; sm < kCfg.num_sm && next < lines.size(); sm++)
          if (tb.l1[sm]->can_issue()) tb.l1[sm]->load(lines[next++] * kLineBytes);
        return next >= lines.size();
      },
      20000, "the warm-up reads");
  tb.drain();
  return lines;
}

bool all_done(const std::vector<std::shared_ptr<Completion>>& results) {
  for (const auto& result : results)
    if (!result->done) return false;
  return true;
}

struct Stall {
  uint64_t start;
  uint64_t end;
};

// the gap before an acceptance, not counting time spent in a stall of the response ports
uint64_t open_gap(uint64_t from, uint64_t to, const std::vector<Stall>& stalls) {
  for (const Stall& stall : stalls)
    if (stall.start < to && stall.end > from) from = std::max(from, stall.end);
  return to > from ? to - from : 0;
}

}  // namespace

// every sm keeps its request port busy with hits, and stalls of all response ports
// freeze the slice long enough for every queue head to reach the age escape
BXW_TEST(order_age_escape) {
  boot(tb);
  std::vector<uint64_t> lines = resident_lines(tb, 64);
  answer_at_once(tb, 12);

  std::vector<std::vector<uint64_t>> accepted(static_cast<size_t>(kCfg.num_sm));
  auto record = [&accepted](int sm) {
    std::vector<uint64_t>* times = &accepted[static_cast<size_t>(sm)];
    return [times](const Completion& completion) { times->push_back(completion.accept); };
  };
  bool checking = false;
  uint64_t idle_ports = 0;
  tb.hooks.push_back([&] {
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      if (checking && !tb.top->req_valid_i[sm]) idle_ports++;
      while (tb.l1[sm]->can_issue()) {
        uint64_t line = lines[static_cast<size_t>(tb.rng.range(0, static_cast<int64_t>(lines.size()) - 1))];
        uint64_t sector = static_cast<uint64_t>(tb.rng.range(0, 3));
        tb.l1[sm]->load(line * kLineBytes + 32 * sector, kScopeGpu, record(sm));
      }
    }
  });
  tb.run(200);

  checking = true;
  uint64_t window_start = tb.cycle;
  std::vector<Stall> stalls;
  for (int round = 0; round < 4; round++) {
    tb.run(400);
    uint64_t length = 150 + 50 * static_cast<uint64_t>(round);
    for (auto& cache : tb.l1) cache->settings.rsp_ready = 0.0;
    stalls.push_back({tb.cycle, tb.cycle + length});
    tb.run(length);
    for (auto& cache : tb.l1) cache->settings.rsp_ready = 1.0;
  }
  tb.run(1200);
  uint64_t window_end = tb.cycle;
  checking = false;
  tb.hooks.pop_back();
  // acceptance times arrive with the responses
  tb.drain();

  // seen at the ports, a stall ends with the first acceptance after the response ports are ready again
  for (Stall& stall : stalls) {
    uint64_t first = window_end;
    for (const auto& times : accepted)
      for (uint64_t when : times)
        if (when >= stall.end) first = std::min(first, when);
    stall.end = first;
  }
  if (idle_ports)
    ERROR("request ports were idle for %llu port-cycles, the SMs did not saturate", (unsigned long long)idle_ports);
  uint64_t worst = 0;
  int worst_sm = -1;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    std::vector<uint64_t> times;
    for (uint64_t when : accepted[static_cast<size_t>(sm)])
      if (when >= window_start && when < window_end) times.push_back(when);
    std::sort(times.begin(), times.end());
    times.insert(times.begin(), window_start);
    times.push_back(window_end);
    for (size_t i = 1; i < times.size(); i++) {
      uint64_t gap = open_gap(times[i - 1], times[i], stalls);
      if (gap > worst) {
        worst = gap;
        worst_sm = sm;
      }
    }
  }
  tb.report("longest wait between acceptances outside stalls (cycles)", static_cast<double>(worst));
  if (worst > kAcceptGap)
    ERROR("sm%d waited %llu cycles for an acceptance while every response port was ready, bound %llu", worst_sm,
          (unsigned long long)worst, (unsigned long long)kAcceptGap);
  tb.check(false);
}

// a full target list of reads from many sms to one missing line, and one read more that is replayed
BXW_TEST(order_merged_reads) {
  boot(tb);
  answer_at_once(tb, 4);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 300;
  tb.mem.settings.ar_ready = 1.0;
  tb.mem.settings.r_idle = 0.0;

  uint64_t worst = 0;
  for (int round = 0; round < 4; round++) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>((40 + 7 * round) % kCfg.sets));
    int merged = kCfg.targets;
    std::vector<std::shared_ptr<Completion>> results;
    for (int i = 0; i <= merged; i++) {
      auto result = std::make_shared<Completion>();
      int sm = (round + i) % kCfg.num_sm;
      uint64_t sector = static_cast<uint64_t>((i + round) % kSectors);
      // one new read per cycle, so every read reaches the tag pipeline in arrival order
      tb.at(tb.cycle + 1 + static_cast<uint64_t>(i), [&tb, sm, line, sector, result] {
        tb.l1[sm]->load(line * kLineBytes + 32 * sector, kScopeGpu,
                        [result](const Completion& completion) { *result = completion; });
      });
      results.push_back(result);
    }
    tb.run_until([&] { return all_done(results); }, 5000, "the reads of the missing line");

    int reads = tb.mem.reads_per_line.count(line) ? tb.mem.reads_per_line[line] : 0;
    if (reads != 1)
      ERROR("round %d: %d AXI reads for line %llx, one expected", round, reads, (unsigned long long)line);
    uint64_t last = tb.mem.last_beat(line);
    if (!last) {
      ERROR("round %d: no last R beat seen for line %llx", round, (unsigned long long)line);
      continue;
    }
    // the replayed read past the list may take one response cycle from the merged ones
    for (int i = 0; i < merged; i++) {
      const Completion& result = *results[static_cast<size_t>(i)];
      if (result.done <= last) {
        ERROR("round %d: read %d answered before the last R beat", round, i);
        continue;
      }
      uint64_t bound = kFirstTargetAfterBeat + static_cast<uint64_t>(i) + 1;
      worst = std::max(worst, result.done - last);
      if (result.done - last > bound)
        ERROR("round %d: merged read %d answered %llu cycles after the last R beat, bound %llu", round, i,
              (unsigned long long)(result.done - last), (unsigned long long)bound);
    }
    tb.drain();
  }
  tb.report("latest merged read after the last R beat (cycles)", static_cast<double>(worst));
  tb.mem.settings.fixed_latency = false;
  tb.check(false);
}

// more misses than free mshrs, so released replays find no mshr and go back inside the release window
BXW_TEST(order_replay_release) {
  boot(tb);
  answer_at_once(tb, 16);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 600;

  int blockers = kCfg.mshrs - 2;
  int issued = 0;
  tb.run_until(
      [&] {
        for (int sm = 1; sm < kCfg.num_sm && issued < blockers; sm++)
          if (tb.l1[sm]->can_issue()) {
            tb.l1[sm]->load(tb.fresh_line(static_cast<uint32_t>(issued % kCfg.sets)) * kLineBytes);
            issued++;
          }
        return issued >= blockers;
      },
      5000, "the misses that hold the MSHRs");
  tb.run(60);
  tb.mem.settings.latency = 40;

  // two free MSHRs for six misses of SM 0
  std::vector<uint64_t> lines;
  std::vector<std::shared_ptr<Completion>> results;
  for (int i = 0; i < 6; i++) {
    lines.push_back(tb.fresh_line(static_cast<uint32_t>((200 + 3 * i) % kCfg.sets)));
    auto result = std::make_shared<Completion>();
    tb.l1[0]->load(lines.back() * kLineBytes + 32 * static_cast<uint64_t>(i % kSectors), kScopeGpu,
                   [result](const Completion& completion) { *result = completion; });
    results.push_back(result);
  }
  tb.run_until([&] { return all_done(results); }, 20000, "the replayed misses");
  for (size_t i = 0; i < lines.size(); i++) {
    int reads = tb.mem.reads_per_line.count(lines[i]) ? tb.mem.reads_per_line[lines[i]] : 0;
    if (reads != 1) ERROR("miss %zu: %d AXI reads for its line, one expected", i, reads);
    if (results[i]->status != kStatusOk) ERROR("miss %zu: status %s", i, status_name(results[i]->status));
  }
  tb.mem.settings.fixed_latency = false;
  finish(tb);
}
