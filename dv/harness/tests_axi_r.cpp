#include <algorithm>
#include <map>
#include <memory>
#include <vector>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"

namespace {

// first read response after the last R beat of its fill (test plan, order_merged_reads); a slower
// response only leaves cycles out of the measurement
constexpr uint64_t kFillToResponse = 13;

// R beats taken per offered beat while nothing throttles the read path, from the streaming target
constexpr double kStreamingTarget = 0.85;

// eight SMs carry the traffic in both builds, so that few response queues take the fills
constexpr int kActiveSms = kCfg.num_sm < 8 ? kCfg.num_sm : 8;

// twice as many requests outstanding as there are MSHRs, so that the responses that a stretch holds
// back fill the slice and the fill path backs up to the R channel
constexpr int kPerSm = 2 * kCfg.mshrs / kActiveSms;

// a quarter of the MSHRs at most for atomics, whose R beats the memory may hold back
constexpr int kAtomicsPerSm = kCfg.mshrs / (4 * kActiveSms);

// response ports held low in stretches, of every sm or of a random part of them, and wide open in
// between
class HoldSchedule {
 public:
  HoldSchedule(Tb& tb, uint64_t hold_min, uint64_t hold_max, uint64_t open_min, uint64_t open_max)
      : tb_(tb), hold_min_(hold_min), hold_max_(hold_max), open_min_(open_min), open_max_(open_max) {}

  void start() {
    running_ = true;
    next_change_ = tb_.cycle + draw(open_min_, open_max_);
    open_all();
  }

  void stop() {
    if (holding_) holds_.back().second = tb_.cycle;
    running_ = false;
    holding_ = false;
    open_all();
  }

  void tick() {
    if (!running_ || tb_.cycle < next_change_) return;
    if (holding_) {
      holds_.back().second = tb_.cycle;
      next_change_ = tb_.cycle + draw(open_min_, open_max_);
      open_all();
    } else {
      holds_.push_back({tb_.cycle, kNever});
      next_change_ = tb_.cycle + draw(hold_min_, hold_max_);
      bool every = tb_.rng.chance(0.5);
      int first = static_cast<int>(tb_.rng.range(0, kActiveSms - 1));
      for (int sm = 0; sm < kCfg.num_sm; sm++) {
        bool held = every || sm == first || tb_.rng.chance(0.5);
        tb_.l1[sm]->settings.rsp_ready = held ? 0.0 : 1.0;
      }
    }
    holding_ = !holding_;
  }

  bool held(uint64_t cycle) const {
    for (auto& hold : holds_)
      if (cycle >= hold.first && cycle < hold.second) return true;
    return false;
  }

  // cycles of [from, to) outside every stretch
  uint64_t open_cycles(uint64_t from, uint64_t to) const {
    if (to <= from) return 0;
    uint64_t held = 0;
    for (auto& hold : holds_) {
      uint64_t low = std::max(from, hold.first);
      uint64_t high = std::min(to, hold.second);
      if (high > low) held += high - low;
    }
    return to - from - held;
  }

  uint64_t longest() const {
    uint64_t longest = 0;
    for (auto& hold : holds_) longest = std::max(longest, hold.second - hold.first);
    return longest;
  }

  size_t stretches() const { return holds_.size(); }

 private:
  uint64_t draw(uint64_t low, uint64_t high) {
    return static_cast<uint64_t>(tb_.rng.range(static_cast<int64_t>(low), static_cast<int64_t>(high)));
  }

  void open_all() {
    for (auto& cache : tb_.l1) cache->settings.rsp_ready = 1.0;
  }

  Tb& tb_;
  uint64_t hold_min_;
  uint64_t hold_max_;
  uint64_t open_min_;
  uint64_t open_max_;
  bool running_ = false;
  bool holding_ = false;
  uint64_t next_change_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> holds_;
};

struct Answer {
  int sm = 0;
  bool atomic = false;
  uint64_t line = 0;
  uint64_t accept = 0;
  uint64_t first_valid = kNever;
  int status = -1;
};

struct Answers {
  std::vector<Answer> list;

  bool all_answered() const {
    for (const Answer& answer : list)
      if (answer.first_valid == kNever) return false;
    return true;
  }
};

// the handler may run after the test body has returned, so it holds the records it fills
CompletionHandler record(const std::shared_ptr<Answers>& answers, int sm, bool atomic, uint64_t line,
                         std::function<void(const Completion&)> also = nullptr) {
  size_t index = answers->list.size();
  answers->list.push_back({sm, atomic, line});
  return [answers, index, also](const Completion& completion) {
    Answer& answer = answers->list[index];
    answer.accept = completion.accept;
    answer.first_valid = completion.first_valid;
    answer.status = completion.status;
    if (also) also(completion);
  };
}

// the r channel cycle by cycle, with the response ports of the same cycle
struct ChannelCycle {
  bool offered = false;
  bool atomic = false;
  bool taken = false;
  bool ports_ready = false;
};

class ChannelLog {
 public:
  explicit ChannelLog(Tb& tb) : tb_(tb) {}

  void start() {
    first_ = tb_.cycle + 1;
    cycles_.clear();
  }

  void sample(uint64_t cycle, bool valid, int id, bool taken) {
    if (cycle < first_) return;
    ChannelCycle entry;
    entry.offered = valid;
    entry.atomic = valid && id >= 128;
    entry.taken = taken;
    entry.ports_ready = true;
    for (int sm = 0; sm < kCfg.num_sm; sm++)
      if (!tb_.top->rsp_ready_i[sm]) entry.ports_ready = false;
    cycles_.resize(static_cast<size_t>(cycle - first_), ChannelCycle{});
    cycles_.push_back(entry);
  }

  uint64_t first() const { return first_; }
  const std::vector<ChannelCycle>& cycles() const { return cycles_; }

  // the read path has room in a cycle in which every response port is ready and every fill whose
  // last beat was taken more than kFillToResponse cycles before has made its read response valid
  std::vector<bool> room(const Answers& answers) const {
    std::map<uint64_t, std::vector<uint64_t>> last_beats;
    for (const AxiMemory::Event& event : tb_.mem.r_last_log) last_beats[event.line].push_back(event.cycle);
    std::vector<int> change(cycles_.size() + 1, 0);
    for (const Answer& answer : answers.list) {
      if (answer.atomic || answer.first_valid == kNever) continue;
      auto found = last_beats.find(answer.line);
      if (found == last_beats.end()) continue;
      uint64_t last = kNever;
      for (uint64_t when : found->second)
        if (when >= answer.accept) {
          last = when;
          break;
        }
      if (last == kNever || last + kFillToResponse + 1 >= answer.first_valid) continue;
      uint64_t from = std::max(last + kFillToResponse + 1, first_);
      uint64_t to = std::min(answer.first_valid, first_ + cycles_.size());
      if (to <= from) continue;
      change[static_cast<size_t>(from - first_)]++;
      change[static_cast<size_t>(to - first_)]--;
    }
    std::vector<bool> result(cycles_.size(), false);
    int blocked = 0;
    for (size_t i = 0; i < cycles_.size(); i++) {
      blocked += change[i];
      result[i] = cycles_[i].ports_ready && blocked == 0;
    }
    return result;
  }

 private:
  Tb& tb_;
  uint64_t first_ = 0;
  std::vector<ChannelCycle> cycles_;
};

struct Share {
  uint64_t offered = 0;
  uint64_t taken = 0;
  double value() const { return offered ? static_cast<double>(taken) / static_cast<double>(offered) : 0.0; }
};

// beats taken in cycles with a beat offered and room in the read path, all beats and atomic beats
void room_shares(const ChannelLog& log, const std::vector<bool>& room, Share& all, Share& atomic) {
  const std::vector<ChannelCycle>& cycles = log.cycles();
  for (size_t i = 0; i < cycles.size(); i++) {
    if (!cycles[i].offered || !room[i]) continue;
    all.offered++;
    all.taken += cycles[i].taken;
    if (!cycles[i].atomic) continue;
    atomic.offered++;
    atomic.taken += cycles[i].taken;
  }
}

void open_up(Tb& tb, int outstanding) {
  for (auto& cache : tb.l1) {
    cache->settings.caching = false;
    cache->settings.victim_fills = false;
    cache->settings.max_outstanding = outstanding;
  }
}

// reads of new lines spread over every set, and system-scope atomics on lines of their own with one
// request per atomic line at a time
class ReadAtomicMix {
 public:
  ReadAtomicMix(Tb& tb, int outstanding, double atomic_share, double atomic_line_reads)
      : tb_(tb),
        outstanding_(outstanding),
        atomic_share_(atomic_share),
        atomic_line_reads_(atomic_line_reads),
        answers(std::make_shared<Answers>()),
        state_(std::make_shared<State>()) {
    state_->atomics_open.assign(static_cast<size_t>(kActiveSms), 0);
    int lines = atomic_share > 0.0 ? 2 * kAtomicsPerSm * kActiveSms : 0;
    for (int i = 0; i < lines; i++)
      atomic_lines_.push_back(tb.fresh_line(static_cast<uint32_t>((i * 7 + 3) % kCfg.sets)));
    state_->busy.assign(atomic_lines_.size(), false);
  }

  void tick() {
    if (!issuing_) return;
    for (int sm = 0; sm < kActiveSms; sm++) {
      L1& cache = *tb_.l1[sm];
      if (cache.outstanding() >= outstanding_ || !cache.can_issue() || !tb_.rng.chance(0.5)) continue;
      double roll = static_cast<double>(tb_.rng.range(0, 9999)) / 10000.0;
      if (roll < atomic_share_) {
        if (state_->atomics_open[static_cast<size_t>(sm)] < kAtomicsPerSm && atomic(sm)) continue;
      } else if (roll < atomic_share_ + atomic_line_reads_) {
        if (atomic_line_read(sm)) continue;
      }
      read_miss(sm);
    }
  }

  void stop() { issuing_ = false; }
  const std::vector<uint64_t>& atomic_lines() const { return atomic_lines_; }
  int atomics = 0;
  int reads = 0;
  int atomic_line_reads = 0;
  std::shared_ptr<Answers> answers;

 private:
  struct State {
    std::vector<bool> busy;
    std::vector<int> atomics_open;
    std::map<uint64_t, uint64_t> last_value;
  };

  int free_atomic_line() {
    std::vector<int> free;
    for (size_t i = 0; i < state_->busy.size(); i++)
      if (!state_->busy[i]) free.push_back(static_cast<int>(i));
    if (free.empty()) return -1;
    return free[static_cast<size_t>(tb_.rng.range(0, static_cast<int64_t>(free.size()) - 1))];
  }

  bool atomic(int sm) {
    int index = free_atomic_line();
    if (index < 0) return false;
    Rng& rng = tb_.rng;
    uint64_t line = atomic_lines_[static_cast<size_t>(index)];
    int size = rng.chance(0.5) ? 1 : 0;
    uint64_t addr = line * kLineBytes + 8 * static_cast<uint64_t>(rng.range(0, 15));
    if (size == 0 && rng.chance(0.5)) addr += 4;
    int op = static_cast<int>(rng.range(kAmoAdd, kAmoCas));
    uint64_t compare = rng.chance(0.6) ? state_->last_value[addr] : rng.next();
    state_->busy[static_cast<size_t>(index)] = true;
    state_->atomics_open[static_cast<size_t>(sm)]++;
    atomics++;
    auto state = state_;
    CompletionHandler done = record(answers, sm, true, line, [state, index, sm, addr](const Completion& completion) {
      state->busy[static_cast<size_t>(index)] = false;
      state->atomics_open[static_cast<size_t>(sm)]--;
      state->last_value[addr] = completion.value;
    });
    tb_.l1[sm]->atomic(addr, op, size, rng.next() | 1u, compare, kScopeSystem, done);
    return true;
  }

  bool atomic_line_read(int sm) {
    int index = free_atomic_line();
    if (index < 0) return false;
    uint64_t line = atomic_lines_[static_cast<size_t>(index)];
    state_->busy[static_cast<size_t>(index)] = true;
    atomic_line_reads++;
    auto state = state_;
    auto release = [state, index](const Completion&) { state->busy[static_cast<size_t>(index)] = false; };
    CompletionHandler done = record(answers, sm, false, line, release);
    int scope = tb_.rng.chance(0.5) ? kScopeSystem : kScopeGpu;
    tb_.l1[sm]->load(line * kLineBytes + 32 * static_cast<uint64_t>(tb_.rng.range(0, 3)), scope, done);
    return true;
  }

  void read_miss(int sm) {
    Rng& rng = tb_.rng;
    uint64_t line = tb_.fresh_line(static_cast<uint32_t>(next_set_++ % static_cast<uint64_t>(kCfg.sets)));
    int roll = static_cast<int>(rng.range(0, 99));
    int scope = roll < 75 ? kScopeGpu : (roll < 90 ? kScopeSystem : kScopeCta);
    reads++;
    tb_.l1[sm]->load(line * kLineBytes + 32 * static_cast<uint64_t>(rng.range(0, 3)), scope,
                     record(answers, sm, false, line));
  }

  Tb& tb_;
  int outstanding_;
  double atomic_share_;
  double atomic_line_reads_;
  bool issuing_ = true;
  std::vector<uint64_t> atomic_lines_;
  std::shared_ptr<State> state_;
  uint64_t next_set_ = 0;
};

}  // namespace

// system-scope atomics among read misses of many lines, with beats of every id interleaved, atomic
// beats presented behind refused fill beats, response ports held in stretches and gaps on RVALID
BXW_TEST(axi_r_atomic_fill_interleave) {
  constexpr int kOutstanding = kPerSm;
  constexpr int kAtomicHold = 300;
  constexpr uint64_t kTrafficCycles = 15000;
  constexpr uint64_t kMinRefusedFillCycles = 100;
  constexpr uint64_t kMinAtomicsBehindFills = 10;
  constexpr uint64_t kMinRoomAtomicCycles = 50;
  // tag pipe and response (10), fill to response (13), removal of a line with one invalidation
  // (acknowledge within 12 cycles and its credit), and one retry through arbitration (97)
  constexpr uint64_t kPipeline = 150;

  boot(tb);
  open_up(tb, kOutstanding);
  tb.mem.settings.r_idle = 0.15;
  tb.mem.settings.atomic_behind_refusal = kAtomicHold;

  HoldSchedule schedule(tb, 150, 450, 250, 700);
  ReadAtomicMix traffic(tb, kOutstanding, 0.3, 0.06);
  auto log = std::make_shared<ChannelLog>(tb);
  tb.mem.on_r_cycle = [log](uint64_t cycle, bool valid, int id, bool taken) { log->sample(cycle, valid, id, taken); };
  log->start();
  schedule.start();
  tb.hooks.push_back([&] {
    schedule.tick();
    traffic.tick();
  });
  tb.run(kTrafficCycles);
  traffic.stop();
  schedule.stop();
  bool drained = tb.drain();
  tb.hooks.pop_back();
  tb.mem.on_r_cycle = nullptr;
  if (!drained) return;

  const Answers& answers = *traffic.answers;
  if (!answers.all_answered()) ERROR("a request of the traffic has no response after the drain");

  // every request within the bound, counted in cycles outside the stretches
  const double requests = static_cast<double>(kActiveSms * kOutstanding);
  const double beat_rate = kStreamingTarget * (1.0 - tb.mem.settings.r_idle);
  const uint64_t memory =
      static_cast<uint64_t>(tb.mem.settings.max_latency + tb.mem.settings.max_b_latency) + kAtomicHold;
  const uint64_t bound = kPipeline + static_cast<uint64_t>(requests / tb.mem.settings.ar_ready) + memory +
                         static_cast<uint64_t>(requests * kBeatsPerLine / beat_rate) + static_cast<uint64_t>(requests);
  uint64_t worst[2] = {0, 0};
  uint64_t worst_total = 0;
  for (const Answer& answer : answers.list) {
    if (answer.first_valid == kNever) continue;
    if (answer.status != kStatusOk)
      ERROR("sm%d: %s of line %llx answered with status %s", answer.sm, answer.atomic ? "atomic" : "read",
            (unsigned long long)answer.line, status_name(answer.status));
    uint64_t open = schedule.open_cycles(answer.accept, answer.first_valid);
    worst[answer.atomic] = std::max(worst[answer.atomic], open);
    worst_total = std::max(worst_total, answer.first_valid - answer.accept);
    if (open > bound)
      ERROR("sm%d: %s of line %llx accepted @%llu first valid @%llu, %llu cycles outside the stretches, bound %llu",
            answer.sm, answer.atomic ? "atomic" : "read", (unsigned long long)answer.line,
            (unsigned long long)answer.accept, (unsigned long long)answer.first_valid, (unsigned long long)open,
            (unsigned long long)bound);
  }

  // the critical case: fill beats refused, and atomic beats presented right behind them
  const std::vector<ChannelCycle>& cycles = log->cycles();
  uint64_t refused_fill = 0;
  uint64_t atomics_behind = 0;
  uint64_t atomic_wait = 0;
  uint64_t longest_atomic_wait = 0;
  bool previous_fill_waited = false;
  bool waiting = false;
  for (size_t i = 0; i < cycles.size(); i++) {
    const ChannelCycle& now = cycles[i];
    if (!now.offered) continue;
    bool first = !waiting;
    if (!now.atomic && !now.taken) refused_fill++;
    if (now.atomic && first && previous_fill_waited) atomics_behind++;
    if (now.atomic) atomic_wait = first ? 0 : atomic_wait + 1;
    if (now.taken) {
      if (now.atomic) longest_atomic_wait = std::max(longest_atomic_wait, atomic_wait);
      else previous_fill_waited = !first;
      waiting = false;
    } else {
      waiting = true;
    }
  }
  if (refused_fill < kMinRefusedFillCycles)
    ERROR("fill beats were refused in %llu cycles, the stretches did not back the fill path up to the R channel "
          "(at least %llu expected)", (unsigned long long)refused_fill, (unsigned long long)kMinRefusedFillCycles);
  if (atomics_behind < kMinAtomicsBehindFills)
    ERROR("%llu atomic beats were presented right behind a refused fill beat, at least %llu expected",
          (unsigned long long)atomics_behind, (unsigned long long)kMinAtomicsBehindFills);

  Share all;
  Share atomic;
  room_shares(*log, log->room(answers), all, atomic);
  if (atomic.offered < kMinRoomAtomicCycles)
    ERROR("atomic beats were offered in %llu cycles with room in the read path, at least %llu needed to measure",
          (unsigned long long)atomic.offered, (unsigned long long)kMinRoomAtomicCycles);
  if (tb.mem.check_beat_counts() == 0) ERROR("the memory model counted no R beat");

  INFO("room: %llu of %llu beats offered taken, %llu of %llu atomic beats", (unsigned long long)all.taken,
       (unsigned long long)all.offered, (unsigned long long)atomic.taken, (unsigned long long)atomic.offered);
  INFO("%d reads, %d reads of atomic lines, %d atomics, %zu stretches up to %llu cycles, %llu fill beats refused, "
       "%llu atomic beats behind refused fills (%llu picked so), longest atomic beat wait %llu cycles",
       traffic.reads, traffic.atomic_line_reads, traffic.atomics, schedule.stretches(),
       (unsigned long long)schedule.longest(), (unsigned long long)refused_fill, (unsigned long long)atomics_behind,
       (unsigned long long)tb.mem.atomic_behind_refusal_picks, (unsigned long long)longest_atomic_wait);
  tb.report("longest read, cycles outside the stretches", static_cast<double>(worst[0]));
  tb.report("longest atomic, cycles outside the stretches", static_cast<double>(worst[1]));
  tb.report("longest request, acceptance to response (cycles)", static_cast<double>(worst_total));
  tb.report("bound outside the stretches (cycles)", static_cast<double>(bound));
  tb.measure("R beats taken per beat offered with room, atomics among fills", all.value(), ">=", kStreamingTarget);
  tb.measure("atomic R beats taken per beat offered with room", atomic.value(), ">=", kStreamingTarget);
  finish(tb, traffic.atomic_lines());
}

// read misses of new lines against a memory that offers a beat every cycle, throttled only by
// response ports held in stretches
BXW_TEST(axi_r_backpressure_stream) {
  constexpr int kOutstanding = kPerSm;
  constexpr uint64_t kStreamCycles = 15000;
  constexpr uint64_t kMinRefusedCycles = 200;
  constexpr uint64_t kMinRoomCycles = 2000;

  boot(tb);
  open_up(tb, kOutstanding);
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = 100;
  tb.mem.settings.ar_ready = 1.0;
  tb.mem.settings.aw_ready = 1.0;
  tb.mem.settings.w_ready = 1.0;
  tb.mem.settings.r_idle = 0.0;

  HoldSchedule schedule(tb, 200, 600, 400, 900);
  ReadAtomicMix traffic(tb, kOutstanding, 0.0, 0.0);
  auto log = std::make_shared<ChannelLog>(tb);
  tb.mem.on_r_cycle = [log](uint64_t cycle, bool valid, int id, bool taken) { log->sample(cycle, valid, id, taken); };
  log->start();
  schedule.start();
  uint64_t beats_before = tb.mem.r_beats;
  tb.hooks.push_back([&] {
    schedule.tick();
    traffic.tick();
  });
  tb.run(kStreamCycles);
  uint64_t stream_beats = tb.mem.r_beats - beats_before;
  traffic.stop();
  schedule.stop();
  bool drained = tb.drain();
  tb.hooks.pop_back();
  tb.mem.on_r_cycle = nullptr;
  if (!drained) return;

  const Answers& answers = *traffic.answers;
  if (!answers.all_answered()) ERROR("a read of the stream has no response after the drain");
  for (const Answer& answer : answers.list)
    if (answer.status != kStatusOk)
      ERROR("sm%d: read of line %llx answered with status %s", answer.sm, (unsigned long long)answer.line,
            status_name(answer.status));

  const std::vector<ChannelCycle>& cycles = log->cycles();
  uint64_t refused_held = 0;
  uint64_t idle = 0;
  for (size_t i = 0; i < cycles.size() && i < kStreamCycles; i++) {
    if (!cycles[i].offered) idle++;
    if (cycles[i].offered && !cycles[i].taken && schedule.held(log->first() + i)) refused_held++;
  }
  if (refused_held < kMinRefusedCycles)
    ERROR("beats were refused in %llu cycles of the stretches, the fill path did not back up to the R channel "
          "(at least %llu expected)", (unsigned long long)refused_held, (unsigned long long)kMinRefusedCycles);

  Share all;
  Share atomic;
  room_shares(*log, log->room(answers), all, atomic);
  if (all.offered < kMinRoomCycles)
    ERROR("beats were offered in %llu cycles with room in the read path, at least %llu needed to measure",
          (unsigned long long)all.offered, (unsigned long long)kMinRoomCycles);
  if (tb.mem.check_beat_counts() == 0) ERROR("the memory model counted no R beat");

  INFO("%d reads, %zu stretches up to %llu cycles, %llu cycles without a beat offered, %llu beats refused in "
       "stretches, %llu of %llu beats offered with room taken",
       traffic.reads, schedule.stretches(), (unsigned long long)schedule.longest(), (unsigned long long)idle,
       (unsigned long long)refused_held, (unsigned long long)all.taken, (unsigned long long)all.offered);
  tb.report("R beats per cycle with response ports held in stretches",
            static_cast<double>(stream_beats) / static_cast<double>(kStreamCycles));
  tb.measure("R beats taken per beat offered with room, stream held by response ports", all.value(), ">=",
             kStreamingTarget);
  finish(tb);
}
