#include <algorithm>
#include <cstring>
#include <map>
#include <vector>

#include "log.h"
#include "scenario.h"

namespace {

constexpr int kActiveSms = 8;
constexpr int kLines = 4;
constexpr int kOutstanding = 4;
constexpr int kMinMeetings = 15;
constexpr uint64_t kIssueTimeout = 200000;
constexpr uint64_t kStallLimit = 20000;

// acknowledge holds, redrawn for one sm at a time
constexpr int kHoldLadder[] = {20, 60, 200, 600, 1200, 2000};
constexpr int64_t kRedrawMin = 300;
constexpr int64_t kRedrawMax = 1500;

struct Port {
  uint64_t line = 0;
  uint64_t accept = 0;
  uint64_t answered = kNever;
  int status = -1;
};

struct Interval {
  uint64_t received;
  uint64_t acked;
};

class SysAtomicTraffic {
 public:
  SysAtomicTraffic(Tb& tb, int ops_per_sm) : tb_(tb), left_(kCfg.num_sm, 0), releasing_(kCfg.num_sm, false) {
    uint32_t first_set = static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1));
    for (int i = 0; i < kLines; i++)
      lines_.push_back(tb.fresh_line((first_set + static_cast<uint32_t>(i) * 37) % kCfg.sets));
    last_value_.assign(kLines * kSectors * 4, 0);
    for (int sm = 0; sm < active(); sm++) left_[sm] = ops_per_sm;
  }

  static int active() { return std::min(kActiveSms, kCfg.num_sm); }
  const std::vector<uint64_t>& lines() const { return lines_; }

  bool all_issued() const {
    for (int left : left_)
      if (left > 0) return false;
    return true;
  }

  void tick() {
    for (int sm = 0; sm < active(); sm++) {
      L1& cache = *tb_.l1[sm];
      if (left_[sm] <= 0) continue;
      if (releasing_[sm]) {
        if (cache.writes_pending()) continue;
        releasing_[sm] = false;
      }
      if (cache.outstanding() >= kOutstanding || !cache.can_issue() || !tb_.rng.chance(0.25)) continue;
      left_[sm]--;
      issue(sm);
    }
  }

  // port records, filled by the completion handlers
  std::vector<Port> stores;
  std::vector<Port> system_atomics;
  std::vector<Port> gpu_atomics;
  int issued_atomics[3] = {0, 0, 0};
  int answered_atomics[3] = {0, 0, 0};
  int issued_stores = 0;
  int answered_stores = 0;

 private:
  CompletionHandler record(std::vector<Port>& list, uint64_t line, int* answered) {
    size_t index = list.size();
    list.push_back({line, 0, kNever});
    return [&list, index, answered](const Completion& completion) {
      list[index].accept = completion.accept;
      list[index].answered = completion.first_valid;
      list[index].status = completion.status;
      (*answered)++;
    };
  }

  void issue(int sm) {
    Rng& rng = tb_.rng;
    L1& cache = *tb_.l1[sm];
    int line_index = static_cast<int>(rng.range(0, kLines - 1));
    uint64_t line = lines_[static_cast<size_t>(line_index)];
    uint64_t sector = static_cast<uint64_t>(rng.range(0, kSectors - 1));
    uint64_t base = line * kLineBytes + sector * kSectorBytes;
    int roll = static_cast<int>(rng.range(0, 99));

    if (roll < 38) {
      int scope = rng.chance(0.08) ? kScopeSystem : kScopeGpu;
      cache.load(base + static_cast<uint64_t>(rng.range(0, 31)), scope);
    } else if (roll < 60) {
      int scope = rng.chance(0.1) ? kScopeCta : (rng.chance(0.05) ? kScopeSystem : kScopeGpu);
      issued_stores++;
      cache.store(base, random_mask(rng), random_sector(rng), scope, record(stores, line, &answered_stores));
    } else if (roll < 92) {
      int scope = roll < 78 ? kScopeSystem : (rng.chance(0.2) ? kScopeCta : kScopeGpu);
      atomic(sm, line_index, sector, scope);
    } else if (roll < 97) {
      cache.acquire();
    } else {
      releasing_[sm] = true;
    }
  }

  // granule 3 of each sector takes the fp32 adds, which memory does not perform at system scope
  void atomic(int sm, int line_index, uint64_t sector, int scope) {
    Rng& rng = tb_.rng;
    L1& cache = *tb_.l1[sm];
    uint64_t line = lines_[static_cast<size_t>(line_index)];
    int granule = static_cast<int>(rng.range(0, 3));
    uint64_t word = line * kLineBytes + sector * kSectorBytes + 8 * static_cast<uint64_t>(granule);
    size_t slot = static_cast<size_t>((line_index * kSectors + static_cast<int>(sector)) * 4 + granule);
    if (granule == 3 && scope == kScopeSystem && !rng.chance(0.1)) scope = kScopeGpu;

    issued_atomics[scope]++;
    CompletionHandler port = record(scope == kScopeSystem ? system_atomics : gpu_atomics, line,
                                    &answered_atomics[scope]);
    CompletionHandler done = [this, slot, port](const Completion& completion) {
      last_value_[slot] = completion.value;
      port(completion);
    };

    // a system-scope fp32 add is a bad request, which the L1 model expects
    if (granule == 3) {
      float operand = random_float(rng);
      uint32_t bits;
      std::memcpy(&bits, &operand, 4);
      cache.atomic(word + (rng.chance(0.5) ? 4 : 0), kAmoFadd, 0, bits, 0, scope, done);
      return;
    }
    int op = static_cast<int>(rng.range(kAmoAdd, kAmoCas));
    int size = rng.chance(0.5) ? 1 : 0;
    uint64_t offset = size ? 0 : (rng.chance(0.5) ? 4 : 0);
    uint64_t compare = rng.chance(0.7) ? last_value_[slot] : rng.next();
    cache.atomic(word + offset, op, size, rng.next() | 1u, compare, scope, done);
  }

  Tb& tb_;
  std::vector<uint64_t> lines_;
  std::vector<int> left_;
  std::vector<bool> releasing_;
  std::vector<uint64_t> last_value_;
};

// acknowledge holds of every active sm, one of them redrawn every few hundred cycles
class Holds {
 public:
  explicit Holds(Tb& tb) : tb_(tb) {}

  void start() {
    for (int sm = 0; sm < SysAtomicTraffic::active(); sm++) draw(sm);
    schedule();
  }

  void stop() {
    running_ = false;
    for (auto& cache : tb_.l1) {
      cache->settings.inv_min_delay = L1Settings().inv_min_delay;
      cache->settings.inv_max_delay = L1Settings().inv_max_delay;
    }
  }

  int redraws = 0;

 private:
  void draw(int sm) {
    int top = kHoldLadder[tb_.rng.range(0, static_cast<int64_t>(sizeof(kHoldLadder) / sizeof(kHoldLadder[0])) - 1)];
    tb_.l1[sm]->settings.inv_max_delay = top;
    tb_.l1[sm]->settings.inv_min_delay = top / 3;
  }

  void schedule() {
    tb_.at(tb_.cycle + static_cast<uint64_t>(tb_.rng.range(kRedrawMin, kRedrawMax)), [this] {
      if (!running_) return;
      draw(static_cast<int>(tb_.rng.range(0, SysAtomicTraffic::active() - 1)));
      redraws++;
      schedule();
    });
  }

  Tb& tb_;
  bool running_ = true;
};

// invalidation intervals per line from the port history of every sm; an sm never has two invalidations of one
// job outstanding, so an acknowledge closes the oldest open interval of its line and job
std::map<uint64_t, std::vector<Interval>> intervals_of(Tb& tb) {
  std::map<uint64_t, std::vector<Interval>> intervals;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    const L1& cache = *tb.l1[sm];
    std::map<std::pair<uint64_t, int>, std::vector<size_t>> open;
    std::vector<Interval> own;
    std::vector<uint64_t> lines;
    size_t ack = 0;
    auto close = [&](const L1::Event& event) {
      auto& waiting = open[{event.line, event.job}];
      if (waiting.empty()) {
        ERROR("sm%d acknowledged job %d of line %llx @%llu without its invalidation", sm, event.job,
              (unsigned long long)event.line, (unsigned long long)event.cycle);
        return;
      }
      own[waiting.front()].acked = event.cycle;
      waiting.erase(waiting.begin());
    };
    for (const L1::Event& event : cache.received) {
      while (ack < cache.acknowledged.size() && cache.acknowledged[ack].cycle < event.cycle)
        close(cache.acknowledged[ack++]);
      open[{event.line, event.job}].push_back(own.size());
      own.push_back({event.cycle, kNever});
      lines.push_back(event.line);
    }
    while (ack < cache.acknowledged.size()) close(cache.acknowledged[ack++]);
    for (size_t i = 0; i < own.size(); i++) intervals[lines[i]].push_back(own[i]);
  }
  return intervals;
}

// a system-scope atomic accepted while a store to its line waited, with an invalidation of the line received
// after the store was accepted and not yet acknowledged
int count_meetings(Tb& tb, const SysAtomicTraffic& traffic) {
  std::map<uint64_t, std::vector<Interval>> intervals = intervals_of(tb);
  int meetings = 0;
  for (const Port& atomic : traffic.system_atomics) {
    if (atomic.status != kStatusOk) continue;
    bool met = false;
    for (const Port& store : traffic.stores) {
      if (met) break;
      if (store.line != atomic.line || store.accept >= atomic.accept || store.answered <= atomic.accept) continue;
      for (const Interval& held : intervals[atomic.line])
        if (held.received >= store.accept && held.received <= atomic.accept && held.acked > atomic.accept) {
          met = true;
          break;
        }
    }
    meetings += met;
  }
  return meetings;
}

}  // namespace

// system- and gpu-scope atomics, stores and tracked reads from several sms on a few lines, while the L1s hold
// their acknowledges for tens to thousands of cycles
BXW_TEST(random_sys_atomics_late_acks) {
  boot(tb);
  const char* name = "system atomics, late acknowledges";
  int ops_per_sm = kCfg.num_sm == 32 ? 120 : 250;
  SysAtomicTraffic traffic(tb, ops_per_sm);
  for (int sm = 0; sm < SysAtomicTraffic::active(); sm++) tb.l1[sm]->settings.capacity = 16;
  Holds holds(tb);
  holds.start();
  tb.hooks.push_back([&] { traffic.tick(); });

  // a hang is reported after kStallLimit cycles without any response, well past the longest hold
  uint64_t progress = tb.cycle;
  uint64_t responses = 0;
  bool stalled = false;
  tb.run_until(
      [&] {
        uint64_t now = 0;
        for (auto& cache : tb.l1) now += cache->responses;
        if (now != responses) progress = tb.cycle;
        responses = now;
        stalled = tb.cycle - progress > kStallLimit;
        return traffic.all_issued() || stalled;
      },
      kIssueTimeout, "the traffic to be issued");
  if (stalled)
    ERROR("%s: no response for %llu cycles @%llu", name, (unsigned long long)kStallLimit, (unsigned long long)tb.cycle);
  tb.hooks.pop_back();

  // the last requests drain under long holds, and the flush runs with short ones
  tb.drain();
  holds.stop();
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb, traffic.lines());

  int meetings = count_meetings(tb, traffic);
  int gpu_atomics = traffic.issued_atomics[kScopeGpu] + traffic.issued_atomics[kScopeCta];
  INFO("%s: %d stores, %d system-scope and %d gpu- or cta-scope atomics, %d hold changes, %d system-scope atomics "
       "accepted while a store of the line waited for an acknowledge",
       name, traffic.issued_stores, traffic.issued_atomics[kScopeSystem], gpu_atomics, holds.redraws, meetings);
  for (int scope = kScopeCta; scope <= kScopeSystem; scope++)
    if (traffic.answered_atomics[scope] != traffic.issued_atomics[scope])
      ERROR("%s: %d of %d %s-scope atomics answered", name, traffic.answered_atomics[scope],
            traffic.issued_atomics[scope], scope == kScopeSystem ? "system" : scope == kScopeGpu ? "gpu" : "cta");
  if (traffic.answered_stores != traffic.issued_stores)
    ERROR("%s: %d of %d stores answered", name, traffic.answered_stores, traffic.issued_stores);
  if (meetings < kMinMeetings)
    ERROR("%s: only %d system-scope atomics met a store waiting for an acknowledge, at least %d needed", name,
          meetings, kMinMeetings);
  tb.report("system-scope atomics accepted behind a waiting store", meetings);
}
