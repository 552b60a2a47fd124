#include <algorithm>
#include <array>
#include <map>
#include <memory>
#include <string>

#include "log.h"
#include "tests.h"

namespace {

enum class Shape { kMessagePassing, kLoadBuffering, kStoreBuffering };
enum class Stress { kNone, kSlow, kThrottled };

const char* shape_name(Shape shape) {
  switch (shape) {
    case Shape::kMessagePassing: return "mp";
    case Shape::kLoadBuffering: return "lb";
    default: return "sb";
  }
}

struct Word {
  uint64_t addr;
  uint32_t old_value;
  uint32_t new_value;
};

// one observed value: 0 old, 1 new, -1 neither (already reported)
struct Observed {
  int value = -2;
  uint64_t accept = 0;
  uint64_t end = 0;
};

uint32_t base_word(SystemTb& tb, uint64_t addr) {
  uint32_t value = 0;
  for (int b = 0; b < 4; b++) value |= uint32_t{tb.base_byte(addr + b)} << (8 * b);
  return value;
}

Word make_word(SystemTb& tb, uint64_t line, int sector) {
  Word word;
  word.addr = line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes + 4 * static_cast<uint64_t>(tb.rng.range(0, 7));
  word.old_value = base_word(tb, word.addr);
  word.new_value = ~word.old_value;
  return word;
}

SmOp observe(const Word& word, int scope, std::shared_ptr<Observed> seen, const char* what) {
  SmOp op = load_op(word.addr, scope);
  Word copy = word;
  op.done = [copy, seen, what](const SmResult& result) {
    if (result.status != kStatusOk) {
      seen->value = -1;
      return;
    }
    uint32_t value = static_cast<uint32_t>(result.value);
    seen->accept = result.accept;
    seen->end = result.end;
    if (value == copy.old_value)
      seen->value = 0;
    else if (value == copy.new_value)
      seen->value = 1;
    else {
      seen->value = -1;
      ERROR("litmus: %s at %llx read %08x, neither the old %08x nor the new %08x", what,
            (unsigned long long)copy.addr, value, copy.old_value, copy.new_value);
    }
  };
  return op;
}

int load_scope(SystemTb& tb) { return tb.rng.chance(0.5) ? kScopeGpu : kScopeCta; }
int store_scope(SystemTb& tb) { return tb.rng.chance(0.15) ? kScopeSystem : tb.rng.chance(0.2) ? kScopeCta : kScopeGpu; }
int fence_scope(SystemTb& tb) { return tb.rng.chance(0.8) ? kScopeGpu : kScopeSystem; }

// a store to another sector of a litmus line, so that the line has invalidations in flight
SmOp disturb(SystemTb& tb, uint64_t line, int avoid_sector) {
  int sector = (avoid_sector + static_cast<int>(tb.rng.range(1, 3))) % kSectors;
  SmOp op = store_word(line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes + 4 * static_cast<uint64_t>(tb.rng.range(0, 7)),
                       static_cast<uint32_t>(tb.rng.next()), kScopeGpu);
  op.gap = static_cast<int>(tb.rng.range(0, 60));
  return op;
}

bool wait_all(SystemTb& tb, uint64_t timeout) {
  return tb.run_until(
      [&tb] {
        for (auto& unit : tb.sm)
          if (!unit->idle()) return false;
        return true;
      },
      timeout, "the litmus programs to finish");
}

struct Run {
  std::map<std::string, int> outcomes[2];
  int forbidden = 0;
  int synchronized[2] = {};
  // first reads that waited long at the slice, as a read of a line with invalidations waiting does
  int held[2] = {};
};

// groups of four sms race on fresh words x and y: group 0 with both on one slice, group 1 with y on
// the other slice; x is always on the stressed slice
void run_litmus(SystemTb& tb, Shape shape, Stress stress, int iterations) {
  boot(tb);
  int stressed = static_cast<int>(tb.rng.range(0, kSlices - 1));
  if (stress == Stress::kSlow) tb.xbar.delay[stressed] = {20, 80};
  if (stress == Stress::kThrottled) {
    tb.apb_write(stressed, reg::kBudget, 1);
    tb.apb_write(stressed, reg::kWindow, 1024);
  }

  Run run;
  const int groups = kNumL1 / 4;
  for (int iteration = 0; iteration < iterations && !Log::get().errors; iteration++) {
    std::vector<std::function<void()>> judges;
    std::vector<std::shared_ptr<std::function<void(int)>>> polls;
    // start gaps reach past the store latency, which a slowed or throttled slice lengthens
    int spread = std::array<int, 3>{4, 40, 250}[tb.rng.range(0, 2)] * (stress == Stress::kNone ? 1 : 4);

    // warm copies first, then the race
    std::vector<std::array<int, 4>> roles;
    std::vector<std::array<Word, 2>> words;
    for (int group = 0; group < groups; group++) {
      std::array<int, 4> role = {4 * group, 4 * group + 1, 4 * group + 2, 4 * group + 3};
      for (int i = 3; i > 0; i--) std::swap(role[i], role[tb.rng.range(0, i)]);
      int slice_x = stressed;
      int slice_y = group == 0 ? slice_x : 1 - slice_x;
      Word x = make_word(tb, tb.fresh_line(slice_x), static_cast<int>(tb.rng.range(0, 3)));
      Word y = make_word(tb, tb.fresh_line(slice_y), static_cast<int>(tb.rng.range(0, 3)));
      roles.push_back(role);
      words.push_back({x, y});
      for (int member = 0; member < 4; member++) {
        Sm& unit = *tb.sm[role[member]];
        if (tb.rng.chance(0.8)) unit.push(load_op(x.addr, load_scope(tb)));
        if (tb.rng.chance(0.8)) unit.push(load_op(y.addr, load_scope(tb)));
      }
    }
    wait_all(tb, 100000);

    for (int group = 0; group < groups; group++) {
      Sm& p = *tb.sm[roles[group][0]];
      Sm& q = *tb.sm[roles[group][1]];
      Sm& h1 = *tb.sm[roles[group][2]];
      Sm& h2 = *tb.sm[roles[group][3]];
      const Word& x = words[group][0];
      const Word& y = words[group][1];
      int sector_x = static_cast<int>((x.addr >> 5) & 3);
      int sector_y = static_cast<int>((y.addr >> 5) & 3);
      auto r1 = std::make_shared<Observed>();
      auto r2 = std::make_shared<Observed>();
      int gap_p = static_cast<int>(tb.rng.range(0, spread));
      int gap_q = static_cast<int>(tb.rng.range(0, spread));
      auto first = [](SmOp op, int gap) {
        op.gap = gap;
        return op;
      };

      if (shape == Shape::kMessagePassing) {
        // x is the flag, y the data; the consumer may poll the flag before its acquire
        p.push(first(store_word(y.addr, y.new_value, store_scope(tb)), gap_p));
        p.push(fence_op(tb.rng.chance(0.7) ? kL1Release : kL1AcqRel, fence_scope(tb)));
        p.push(store_word(x.addr, x.new_value, store_scope(tb)));
        auto poll = std::make_shared<std::function<void(int)>>();
        polls.push_back(poll);
        auto issued = std::make_shared<int>(0);
        Sm* consumer = &q;
        SystemTb* bench = &tb;
        std::weak_ptr<std::function<void(int)>> again = poll;
        *poll = [bench, consumer, x, y, r1, r2, again, issued, gap_q](int tries) {
          SystemTb& tb = *bench;
          SmOp read = observe(x, load_scope(tb), r1, "flag");
          read.gap = (*issued)++ == 0 ? gap_q : static_cast<int>(tb.rng.range(0, 12));
          auto judge = read.done;
          read.done = [bench, consumer, judge, again, tries, r1, r2, y](const SmResult& result) {
            judge(result);
            SystemTb& tb = *bench;
            auto next = again.lock();
            if (r1->value == 0 && tries > 0 && next) {
              (*next)(tries - 1);
              return;
            }
            consumer->push(fence_op(tb.rng.chance(0.7) ? kL1Acquire : kL1AcqRel, fence_scope(tb)));
            consumer->push(observe(y, load_scope(tb), r2, "data"));
          };
          consumer->push(read);
        };
        (*poll)(tb.rng.chance(0.6) ? (stress == Stress::kThrottled ? 150 : 40) : 0);
      } else if (shape == Shape::kLoadBuffering) {
        p.push(first(observe(x, load_scope(tb), r1, "x"), gap_p));
        p.push(fence_op(tb.rng.chance(0.7) ? kL1Release : kL1AcqRel, fence_scope(tb)));
        p.push(store_word(y.addr, y.new_value, store_scope(tb)));
        q.push(first(observe(y, load_scope(tb), r2, "y"), gap_q));
        q.push(fence_op(tb.rng.chance(0.7) ? kL1Release : kL1AcqRel, fence_scope(tb)));
        q.push(store_word(x.addr, x.new_value, store_scope(tb)));
      } else {
        p.push(first(store_word(x.addr, x.new_value, store_scope(tb)), gap_p));
        p.push(fence_op(kL1AcqRel, fence_scope(tb)));
        p.push(observe(y, load_scope(tb), r1, "y"));
        q.push(first(store_word(y.addr, y.new_value, store_scope(tb)), gap_q));
        q.push(fence_op(kL1AcqRel, fence_scope(tb)));
        q.push(observe(x, load_scope(tb), r2, "x"));
      }
      h1.push(disturb(tb, x.addr / kLineBytes, sector_x));
      if (tb.rng.chance(0.5)) h1.push(load_op(x.addr, load_scope(tb)));
      h2.push(disturb(tb, y.addr / kLineBytes, sector_y));
      if (tb.rng.chance(0.5)) h2.push(load_op(y.addr, load_scope(tb)));

      judges.push_back([shape, r1, r2, &run, iteration, group, x, y]() {
        if (r1->value < 0 || r2->value < 0) return;
        static const char* names[] = {"old", "new"};
        std::string label = std::string(shape == Shape::kMessagePassing ? "flag=" : "r1=") + names[r1->value] +
                            (shape == Shape::kMessagePassing ? " data=" : " r2=") + names[r2->value];
        run.outcomes[group][label]++;
        DEBUG("litmus %s iteration %d group %d: %s, r1 @%llu-%llu, r2 @%llu-%llu", shape_name(shape), iteration, group,
              label.c_str(), (unsigned long long)r1->accept, (unsigned long long)r1->end,
              (unsigned long long)r2->accept, (unsigned long long)r2->end);
        bool forbidden = false;
        if (shape == Shape::kMessagePassing) forbidden = r1->value == 1 && r2->value == 0;
        if (shape == Shape::kLoadBuffering) forbidden = r1->value == 1 && r2->value == 1;
        if (shape == Shape::kStoreBuffering) forbidden = r1->value == 0 && r2->value == 0;
        if (shape == Shape::kMessagePassing && r1->value == 1) run.synchronized[group]++;
        if (r1->end - r1->accept > 100 || r2->end - r2->accept > 100) run.held[group]++;
        if (forbidden) {
          run.forbidden++;
          ERROR("litmus %s iteration %d: forbidden outcome %s (x %llx, y %llx)", shape_name(shape), iteration,
                label.c_str(), (unsigned long long)x.addr, (unsigned long long)y.addr);
        }
      });
    }
    wait_all(tb, 200000);
    for (auto& judge : judges) judge();
    for (auto& poll : polls) *poll = nullptr;
  }

  tb.final_check();
  const char* stress_name = stress == Stress::kNone ? "plain" : stress == Stress::kSlow ? "slow" : "throttled";
  for (int group = 0; group < groups; group++) {
    std::string text;
    for (auto& entry : run.outcomes[group]) text += " [" + entry.first + "] " + std::to_string(entry.second);
    INFO("LITMUS %s %s-slice %s:%s, %d iterations with a read held over 100 cycles", shape_name(shape),
         group == 0 ? "same" : "cross", stress_name, text.c_str(), run.held[group]);
    if (Log::get().errors) continue;
    if (run.outcomes[group].size() < 2)
      ERROR("litmus %s %s-slice: one outcome over %d iterations, so the programs never raced", shape_name(shape),
            group == 0 ? "same" : "cross", iterations);
    if (shape == Shape::kMessagePassing && run.synchronized[group] == 0)
      ERROR("litmus mp %s-slice: the consumer never read the new flag", group == 0 ? "same" : "cross");
  }
  INFO("LITMUS %s %s: forbidden outcomes %d", shape_name(shape), stress_name, run.forbidden);
}

}  // namespace

constexpr int kIterations = 30;
constexpr int kSlowIterations = 14;
// a throttled slice holds stores for up to a window each, so these runs are shorter
constexpr int kThrottledIterations = 8;

SYSTEM_TEST(sys_litmus_mp) { run_litmus(tb, Shape::kMessagePassing, Stress::kNone, kIterations); }
SYSTEM_TEST(sys_litmus_mp_slow) { run_litmus(tb, Shape::kMessagePassing, Stress::kSlow, kSlowIterations); }
SYSTEM_TEST(sys_litmus_mp_throttled) { run_litmus(tb, Shape::kMessagePassing, Stress::kThrottled, kThrottledIterations); }
SYSTEM_TEST(sys_litmus_lb) { run_litmus(tb, Shape::kLoadBuffering, Stress::kNone, kIterations); }
SYSTEM_TEST(sys_litmus_lb_slow) { run_litmus(tb, Shape::kLoadBuffering, Stress::kSlow, kSlowIterations); }
SYSTEM_TEST(sys_litmus_lb_throttled) { run_litmus(tb, Shape::kLoadBuffering, Stress::kThrottled, kThrottledIterations); }
SYSTEM_TEST(sys_litmus_sb) { run_litmus(tb, Shape::kStoreBuffering, Stress::kNone, kIterations); }
SYSTEM_TEST(sys_litmus_sb_slow) { run_litmus(tb, Shape::kStoreBuffering, Stress::kSlow, kSlowIterations); }
SYSTEM_TEST(sys_litmus_sb_throttled) { run_litmus(tb, Shape::kStoreBuffering, Stress::kThrottled, kThrottledIterations); }
