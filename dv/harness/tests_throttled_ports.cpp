#include <algorithm>
#include <string>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kThrottled = 0;
constexpr int kWriter = 7;
constexpr uint32_t kResetBudget = 256;

// Both runs of a comparison give every read one fixed memory latency, so that a miss costs the same in each.
constexpr int kMemoryLatency = 40;

// A request of the throttled run may take as long as the same request of the unthrottled run plus the
// arbitration bound of the specification (Requests), because the two runs can differ in the cycles that it
// waits at its port. A longer wait means that the throttled SM held it back.
constexpr uint64_t kArbitration = 97;

// An unloaded hit, or a miss with the fixed memory latency and one line of beats, is answered well inside
// this in the unthrottled run. A slower run gives no bound.
constexpr uint64_t kUnthrottledLimit = 400;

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

uint64_t answer_cycle(const TrackerPtr& request) { return request->done ? request->result.first_valid : 0; }

uint64_t answered_after(const TrackerPtr& request, uint64_t issued) {
  return request->done ? request->result.first_valid - issued : 0;
}

uint64_t sector_addr(uint64_t line, int sector) {
  return line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes;
}

void load_tracked(Tb& tb, int sm, const std::vector<uint64_t>& lines, const char* name) {
  std::vector<TrackerPtr> reads;
  for (uint64_t line : lines) {
    reads.push_back(tracker());
    tb.l1[sm]->load(sector_addr(line, 0), kScopeGpu, handler_of(reads.back()));
  }
  tb.run_until([&] { return all_done(reads); }, 20000, "the tracked reads");
  for (const TrackerPtr& read : reads)
    if (read->done) expect_tracked(read->result, name);
}

int received_since(Tb& tb, int sm, uint64_t after) {
  int count = 0;
  for (const L1::Event& event : tb.l1[sm]->received) count += event.cycle >= after;
  return count;
}

void fixed_memory(Tb& tb) {
  tb.mem.settings.fixed_latency = true;
  tb.mem.settings.latency = kMemoryLatency;
}

void release_budget(Tb& tb) {
  write_budget_register(tb, reg::kBudget, kResetBudget);
  write_budget_register(tb, reg::kWindow, kResetBudget);
}

Sector memory_sector(Tb& tb, uint64_t addr) {
  Sector data{};
  for (int byte = 0; byte < kSectorBytes; byte++) data.b[byte] = tb.mem.read_byte(addr + static_cast<uint64_t>(byte));
  return data;
}

// nobody writes the line, so the read must return what memory holds
void expect_memory_data(Tb& tb, const TrackerPtr& read, const char* name, const char* what) {
  if (!read->done || read->result.status != kStatusOk) return;
  if (!same_bytes(read->result.data, memory_sector(tb, read->result.addr)))
    ERROR("%s: %s of %llx does not return the bytes in memory", name, what, (unsigned long long)read->result.addr);
}

// every store to a line that sm tracked must be answered after its acknowledge of that line
void expect_after_ack(Tb& tb, int sm, const std::vector<uint64_t>& lines, const std::vector<TrackerPtr>& stores,
                      uint64_t after, const char* name) {
  for (size_t i = 0; i < lines.size(); i++) {
    if (!stores[i]->done) continue;
    if (stores[i]->result.status != kStatusOk)
      ERROR("%s: the store to line %llx got %s", name, (unsigned long long)lines[i],
            status_name(stores[i]->result.status));
    uint64_t ack = tb.l1[sm]->ack_cycle(lines[i], after);
    if (!ack || ack >= answer_cycle(stores[i]))
      ERROR("%s: the store to line %llx answered @%llu, sm%d's acknowledge %s", name, (unsigned long long)lines[i],
            (unsigned long long)answer_cycle(stores[i]), sm,
            ack ? ("@" + std::to_string(ack)).c_str() : "never seen");
  }
}

void expect_stored(Tb& tb, int reader, uint64_t addr, const Sector& data, uint32_t mask, const char* name) {
  Completion read = do_load(tb, reader, addr);
  if (read.status == kStatusOk && !same_bytes(read.data, data, mask))
    ERROR("%s: sm%d's read of %llx does not return the stored bytes", name, reader, (unsigned long long)addr);
}

struct PortReadTimes {
  uint64_t own = 0;
  uint64_t absent = 0;
};

constexpr uint32_t kLongWindow = 20000;
constexpr uint64_t kSettle = 300;
constexpr uint64_t kReadDelay = 100;

// SM 0 tracks L0..L3 and SM 7 tracks X. SM 7 stores to L0..L3, and its reads of X and of an absent line Y
// follow.
PortReadTimes port_reads_run(Tb& tb, bool throttled, const PortReadTimes* bound) {
  std::string label = throttled ? "port reads, throttled run" : "port reads, unthrottled run";
  const char* name = label.c_str();
  boot(tb);
  fixed_memory(tb);

  std::vector<uint64_t> held;
  for (uint32_t i = 0; i < 4; i++) held.push_back(tb.fresh_line(16 + i));
  uint64_t own = tb.fresh_line(8);
  uint64_t absent = tb.fresh_line(9);
  load_tracked(tb, kThrottled, held, name);
  load_tracked(tb, kWriter, {own}, name);

  // in effect from the next boundary of the 256-cycle reset window
  tb.apb_write(reg::kBudget, throttled ? 1 : kLongWindow);
  tb.apb_write(reg::kWindow, kLongWindow);
  tb.run(kSettle);

  std::vector<TrackerPtr> stores;
  std::vector<Sector> data;
  uint64_t stores_issued = tb.cycle;
  for (uint64_t line : held) {
    stores.push_back(tracker());
    data.push_back(random_sector(tb.rng));
    tb.l1[kWriter]->store(sector_addr(line, 1), 0xffu, data.back(), kScopeGpu, handler_of(stores.back()));
  }
  tb.run(kReadDelay);

  // sm7 holds X, and its read must still reach the slice
  tb.l1[kWriter]->settings.caching = false;
  TrackerPtr own_read = tracker();
  TrackerPtr absent_read = tracker();
  uint64_t issued = tb.cycle;
  tb.l1[kWriter]->load(sector_addr(own, 0), kScopeGpu, handler_of(own_read));
  tb.l1[kWriter]->load(sector_addr(absent, 2), kScopeGpu, handler_of(absent_read));
  uint64_t limit = bound ? std::max(bound->own, bound->absent) : kUnthrottledLimit;
  while (tb.cycle < issued + limit && !(own_read->done && absent_read->done)) tb.step();

  int received = received_since(tb, kThrottled, stores_issued);
  int waiting = static_cast<int>(stores.size()) - count_done(stores);
  if (throttled && (received != 1 || waiting != 3))
    ERROR("%s: sm0 received %d invalidations (1 expected) and %d of sm7's stores wait (3 expected) @%llu, so the "
          "case was not reached",
          name, received, waiting, (unsigned long long)tb.cycle);

  // the reset values return at the next boundary, and reads still held for sm0 come then
  if (throttled) release_budget(tb);
  tb.run_until([&] { return own_read->done && absent_read->done; }, 2 * static_cast<uint64_t>(kLongWindow),
               "sm7's reads of X and Y");
  PortReadTimes times{answered_after(own_read, issued), answered_after(absent_read, issued)};
  INFO("%s: sm7's read of X answered %llu cycles and its read of Y %llu cycles after issue @%llu (bounds %s), "
       "%d of its stores to sm0's lines waiting then",
       name, (unsigned long long)times.own, (unsigned long long)times.absent, (unsigned long long)issued,
       bound ? (std::to_string(bound->own) + " and " + std::to_string(bound->absent)).c_str() : "none", waiting);

  if (bound) {
    if (!own_read->done || times.own > bound->own)
      ERROR("%s: sm7's read of X, a line that sm0 does not track, was answered %llu cycles after issue, over the "
            "bound of %llu",
            name, (unsigned long long)times.own, (unsigned long long)bound->own);
    if (!absent_read->done || times.absent > bound->absent)
      ERROR("%s: sm7's read of the absent line Y was answered %llu cycles after issue, over the bound of %llu", name,
            (unsigned long long)times.absent, (unsigned long long)bound->absent);
  } else if (times.own > kUnthrottledLimit || times.absent > kUnthrottledLimit || !own_read->done ||
             !absent_read->done) {
    ERROR("%s: sm7's reads took %llu and %llu cycles, over %llu, so the run gives no bound", name,
          (unsigned long long)times.own, (unsigned long long)times.absent, (unsigned long long)kUnthrottledLimit);
  }
  expect_memory_data(tb, own_read, name, "sm7's read of X");
  expect_memory_data(tb, absent_read, name, "sm7's read of Y");

  tb.run_until([&] { return all_done(stores); }, 3 * static_cast<uint64_t>(kLongWindow), "sm7's stores to sm0's lines");
  expect_after_ack(tb, kThrottled, held, stores, stores_issued, name);
  INFO("%s: sm7's stores to sm0's lines answered @%llu, @%llu, @%llu and @%llu", name,
       (unsigned long long)answer_cycle(stores[0]), (unsigned long long)answer_cycle(stores[1]),
       (unsigned long long)answer_cycle(stores[2]), (unsigned long long)answer_cycle(stores[3]));
  for (size_t i = 0; i < held.size(); i++) expect_stored(tb, 3, sector_addr(held[i], 1), data[i], 0xffu, name);

  tb.l1[kWriter]->settings = L1Settings();
  tb.mem.settings = AxiSettings();
  std::vector<uint64_t> lines = held;
  lines.push_back(own);
  lines.push_back(absent);
  finish(tb, lines);
  return times;
}

// lines of the streaming sms lie above every line that fresh_line hands out, inside one forced exclusive
// window, so that their traffic needs no invalidation
constexpr uint64_t kStreamHigh = uint64_t{1} << 24;
constexpr uint32_t kHitSetBase = 64;
constexpr uint32_t kMissSetBase = 80;
constexpr int kStreamSets = 16;
constexpr int kHitLines = 4;
constexpr int kStreamOutstanding = 4;
constexpr double kMinRatio = 0.90;

int set_bits() {
  int bits = 0;
  while ((1 << bits) < kCfg.sets) bits++;
  return bits;
}

bool streams(int sm) { return sm != kThrottled && sm != kWriter; }

enum class StreamKind { kReadHit, kStoreHit, kReadMiss, kStoreMiss };

struct StreamOp {
  StreamKind kind;
  uint64_t addr;
  uint32_t mask;
  Sector data;
};

// the same program in both runs, drawn from its own generator
struct StreamProgram {
  std::vector<std::vector<uint64_t>> hit_lines;
  std::vector<std::vector<StreamOp>> ops;

  StreamProgram(uint64_t seed, int per_sm) : hit_lines(kCfg.num_sm), ops(kCfg.num_sm) {
    Rng rng(seed);
    uint64_t next_high = kStreamHigh;
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      if (!streams(sm)) continue;
      for (int i = 0; i < kHitLines; i++)
        hit_lines[sm].push_back(
            Tb::line_in_set(next_high++, kHitSetBase + static_cast<uint32_t>(rng.range(0, kStreamSets - 1))));
      for (int i = 0; i < per_sm; i++) {
        StreamOp entry;
        int pick = static_cast<int>(rng.range(0, 99));
        entry.kind = pick < 55   ? StreamKind::kReadHit
                     : pick < 80 ? StreamKind::kStoreHit
                     : pick < 90 ? StreamKind::kReadMiss
                                 : StreamKind::kStoreMiss;
        bool hit = entry.kind == StreamKind::kReadHit || entry.kind == StreamKind::kStoreHit;
        uint64_t line = hit ? hit_lines[sm][static_cast<size_t>(rng.range(0, kHitLines - 1))]
                            : Tb::line_in_set(next_high++,
                                              kMissSetBase + static_cast<uint32_t>(rng.range(0, kStreamSets - 1)));
        entry.addr = sector_addr(line, static_cast<int>(rng.range(0, kSectors - 1)));
        entry.mask = random_mask(rng);
        entry.data = random_sector(rng);
        ops[sm].push_back(entry);
      }
    }
  }
};

constexpr uint32_t kStepWindow = 8000;
constexpr int kStepLines = 6;
constexpr int kWaitPlaces = 4;
constexpr int kPortQueue = 2;
constexpr uint64_t kStepCycles = 600;
constexpr uint64_t kFullStepCycles = 1000;
constexpr uint64_t kStepReadDelay = 40;
constexpr uint64_t kStreamWarmup = 200;
constexpr uint64_t kStreamCycles = kStreamWarmup + 4 * kStepCycles + kFullStepCycles;

struct StepFigures {
  // largest latency of sm7's reads while fewer than four of its stores wait
  uint64_t read_latency = 0;
  double stream_latency = 0;
  double stream_rate = 0;
};

// SM 7 stores to L0, which takes SM 0's token, then to L1, L2 and L3 one at a time with reads of X and of an
// absent line after each, and finally to L4 and L5 with the same reads behind them. The other sms stream
// hits, misses and stores to lines of their own all along.
StepFigures four_waiting_run(Tb& tb, const StreamProgram& program, bool throttled, const StepFigures* reference) {
  std::string label = throttled ? "four waiting, throttled run" : "four waiting, unthrottled run";
  const char* name = label.c_str();
  StepFigures figures;
  boot(tb);
  fixed_memory(tb);
  int window_log2 = 24 + set_bits() + 7;
  set_forced_window(tb, 0, kStreamHigh << (set_bits() + 7), window_log2, true);

  // hit lines are made dirty first, because an exclusive read hit drops a clean sector
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    if (!streams(sm)) continue;
    L1Settings& settings = tb.l1[sm]->settings;
    settings.caching = false;
    settings.victim_fills = false;
    settings.max_outstanding = kStreamOutstanding;
    for (uint64_t line : program.hit_lines[sm])
      for (int sector = 0; sector < kSectors; sector++)
        tb.l1[sm]->store(sector_addr(line, sector), 0xffffffffu, random_sector(tb.rng));
  }
  std::vector<uint64_t> held;
  for (uint32_t i = 0; i < kStepLines; i++) held.push_back(tb.fresh_line(16 + i));
  uint64_t own = tb.fresh_line(8);
  load_tracked(tb, kThrottled, held, name);
  load_tracked(tb, kWriter, {own}, name);
  tb.drain();

  uint64_t start = throttle(tb, throttled ? 1 : kStepWindow, kStepWindow);
  uint64_t boundary = start + kStepWindow;

  std::vector<size_t> next(kCfg.num_sm, 0);
  std::vector<TrackerPtr> answers;
  std::vector<bool> measured;
  bool streaming = true;
  uint64_t measure_start = tb.cycle + kStreamWarmup;
  tb.hooks.push_back([&] {
    if (!streaming) return;
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      L1& cache = *tb.l1[sm];
      if (!streams(sm) || !cache.can_issue() || next[sm] >= program.ops[sm].size()) continue;
      const StreamOp& entry = program.ops[sm][next[sm]++];
      answers.push_back(tracker());
      measured.push_back(tb.cycle >= measure_start);
      if (entry.kind == StreamKind::kStoreHit || entry.kind == StreamKind::kStoreMiss)
        cache.store(entry.addr, entry.mask, entry.data, kScopeGpu, handler_of(answers.back()));
      else
        cache.load(entry.addr, kScopeGpu, handler_of(answers.back()));
    }
  });
  tb.run(kStreamWarmup);

  L1& writer = *tb.l1[kWriter];
  writer.settings.caching = false;
  std::vector<TrackerPtr> stores;
  std::vector<Sector> data;
  std::vector<TrackerPtr> reads;
  std::vector<uint64_t> read_addrs;
  std::vector<uint64_t> absent;
  auto store_next = [&] {
    size_t index = stores.size();
    stores.push_back(tracker());
    data.push_back(random_sector(tb.rng));
    writer.store(sector_addr(held[index], 1), 0xffu, data.back(), kScopeGpu, handler_of(stores.back()));
  };
  auto read_pair = [&] {
    absent.push_back(tb.fresh_line(9 + static_cast<uint32_t>(absent.size())));
    read_addrs.push_back(sector_addr(own, 0));
    read_addrs.push_back(sector_addr(absent.back(), 2));
    for (size_t i = read_addrs.size() - 2; i < read_addrs.size(); i++) {
      reads.push_back(tracker());
      writer.load(read_addrs[i], kScopeGpu, handler_of(reads.back()));
    }
  };

  // L0 takes the token of the window
  uint64_t stores_issued = tb.cycle;
  store_next();
  tb.run(kStepCycles);
  if (!stores[0]->done)
    ERROR("%s: sm7's store to L0, which needs sm0's only invalidation of the window, was not answered within %llu "
          "cycles",
          name, (unsigned long long)kStepCycles);

  // one more waiting store in each step, each time fewer than four
  uint64_t bound = reference ? reference->read_latency + kArbitration : kUnthrottledLimit;
  for (int step = 1; step < kWaitPlaces; step++) {
    store_next();
    tb.run(kStepReadDelay);
    uint64_t issued = tb.cycle;
    read_pair();
    tb.run(kStepCycles - kStepReadDelay);
    int waiting = static_cast<int>(stores.size()) - count_done(stores);
    int received = received_since(tb, kThrottled, stores_issued);
    if (throttled && (waiting != step || received != 1))
      ERROR("%s: in step %d, %d of sm7's stores wait (%d expected) and sm0 received %d invalidations (1 expected), "
            "so the case was not reached",
            name, step, waiting, step, received);
    for (size_t i = reads.size() - 2; i < reads.size(); i++) {
      uint64_t latency = answered_after(reads[i], issued);
      figures.read_latency = std::max(figures.read_latency, reads[i]->done ? latency : kStepCycles);
      if (!reads[i]->done || latency > bound)
        ERROR("%s: with %d of sm7's stores waiting, its read of %llx was %s %llu cycles after issue, over the bound "
              "of %llu",
              name, waiting, (unsigned long long)read_addrs[i],
              reads[i]->done ? "answered" : "still unanswered",
              (unsigned long long)(reads[i]->done ? latency : tb.cycle - issued),
              (unsigned long long)bound);
    }
    INFO("%s: step %d, %d stores waiting, sm7's reads answered %llu and %llu cycles after issue (bound %llu)", name,
         step, waiting, (unsigned long long)answered_after(reads[reads.size() - 2], issued),
         (unsigned long long)answered_after(reads.back(), issued), (unsigned long long)bound);
  }

  // the fourth waiting store fills sm7's places, and only its port queue takes requests after it
  uint64_t accepted = writer.accepted;
  store_next();
  store_next();
  tb.run(kStepReadDelay);
  uint64_t full_issued = tb.cycle;
  read_pair();
  tb.run(kFullStepCycles - kStepReadDelay);
  uint64_t taken = writer.accepted - accepted;
  size_t full_reads = reads.size() - 2;
  int later_answered = stores[kWaitPlaces + 1]->done + reads[full_reads]->done + reads[full_reads + 1]->done;
  if (throttled) {
    int waiting = static_cast<int>(stores.size()) - count_done(stores);
    INFO("%s: step %d, %d stores waiting, %llu of sm7's last 4 requests accepted and %d of the 3 behind its fourth "
         "waiting store answered in %llu cycles",
         name, kWaitPlaces, waiting, (unsigned long long)taken, later_answered, (unsigned long long)kFullStepCycles);
    if (count_done(stores) != 1 || taken > 1 + kPortQueue || later_answered > 0)
      ERROR("%s: with four of sm7's stores waiting, %llu of its next 4 requests were accepted (at most %d) and %d "
            "of the 3 behind them answered (none expected)",
            name, (unsigned long long)taken, 1 + kPortQueue, later_answered);
  } else {
    for (size_t i = full_reads; i < reads.size(); i++) {
      uint64_t latency = answered_after(reads[i], full_issued);
      figures.read_latency = std::max(figures.read_latency, latency);
      if (!reads[i]->done || latency > kUnthrottledLimit)
        ERROR("%s: sm7's read of %llx took %llu cycles, over %llu, so the run gives no bound", name,
              (unsigned long long)read_addrs[i], (unsigned long long)latency,
              (unsigned long long)kUnthrottledLimit);
    }
  }
  if (tb.cycle + 10 >= boundary)
    ERROR("%s: the steps ended @%llu, too close to the window boundary @%llu for the case", name,
          (unsigned long long)tb.cycle, (unsigned long long)boundary);

  uint64_t measure_end = tb.cycle;
  streaming = false;
  for (int sm = 0; sm < kCfg.num_sm; sm++)
    if (streams(sm) && next[sm] >= program.ops[sm].size())
      ERROR("%s: sm%d ran out of its program inside the measurement", name, sm);
  for (int sm = 0; sm < kCfg.num_sm; sm++)
    if (streams(sm) && received_since(tb, sm, stores_issued) > 0)
      ERROR("%s: sm%d was invalidated, so its lines were not its own", name, sm);

  if (throttled) release_budget(tb);
  std::vector<TrackerPtr> everything = answers;
  everything.insert(everything.end(), stores.begin(), stores.end());
  everything.insert(everything.end(), reads.begin(), reads.end());
  tb.run_until([&] { return all_done(everything); }, 3 * static_cast<uint64_t>(kStepWindow),
               "sm7's requests and the streaming requests");
  tb.hooks.pop_back();

  // latency of the streaming requests issued in the measurement, and responses per cycle in it
  uint64_t count = 0;
  uint64_t total = 0;
  uint64_t in_window = 0;
  for (size_t i = 0; i < answers.size(); i++) {
    const Completion& result = answers[i]->result;
    if (!answers[i]->done) continue;
    if (measured[i] && result.issue < measure_end) {
      count++;
      total += result.first_valid - result.issue;
    }
    in_window += result.first_valid >= measure_start && result.first_valid < measure_end;
  }
  figures.stream_latency = count ? static_cast<double>(total) / static_cast<double>(count) : 0;
  figures.stream_rate = static_cast<double>(in_window) / static_cast<double>(measure_end - measure_start);
  INFO("%s: %llu streaming requests issued in %llu cycles, mean latency %.1f cycles, %.3f responses per cycle", name,
       (unsigned long long)count, (unsigned long long)(measure_end - measure_start), figures.stream_latency,
       figures.stream_rate);

  expect_after_ack(tb, kThrottled, held, stores, stores_issued, name);
  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings = L1Settings();
  for (size_t i = 0; i < held.size(); i++) expect_stored(tb, 1, sector_addr(held[i], 1), data[i], 0xffu, name);
  for (size_t i = 0; i < reads.size(); i++) expect_memory_data(tb, reads[i], name, "sm7's read");
  tb.apb_write(reg::forced_ctrl(0), 0);
  tb.mem.settings = AxiSettings();

  std::vector<uint64_t> lines = held;
  lines.push_back(own);
  lines.insert(lines.end(), absent.begin(), absent.end());
  for (const std::vector<uint64_t>& hit : program.hit_lines) lines.insert(lines.end(), hit.begin(), hit.end());
  finish(tb, lines);
  return figures;
}

constexpr int kSeveral = 3;
constexpr int kStoresPerWriter = 6;
constexpr uint64_t kStoreSettle = 600;

int late_sm() { return kCfg.num_sm - 1; }
int sharer_sm() { return kCfg.num_sm - 2; }

// SMs 0 to 2 track the lines that every other sm but the last stores to, six stores each, so that more stores
// wait for them than there are issue credits. The last sm then stores to a line that only the one before
// it tracks.
uint64_t several_run(Tb& tb, bool throttled, uint64_t bound) {
  std::string label = throttled ? "several throttled, throttled run" : "several throttled, unthrottled run";
  const char* name = label.c_str();
  boot(tb);
  fixed_memory(tb);

  int writers = kCfg.num_sm - 1;
  std::vector<std::vector<uint64_t>> tracked(kSeveral);
  std::vector<uint64_t> lines;
  std::vector<int> owners;
  uint32_t set = 16;
  for (int sm = 0; sm < writers; sm++)
    for (int j = 0; j < kStoresPerWriter; j++) {
      std::vector<int> others;
      for (int owner = 0; owner < kSeveral; owner++)
        if (owner != sm) others.push_back(owner);
      int owner = others[static_cast<size_t>(sm + j) % others.size()];
      lines.push_back(tb.fresh_line(set++ % static_cast<uint32_t>(kCfg.sets)));
      owners.push_back(owner);
      tracked[static_cast<size_t>(owner)].push_back(lines.back());
    }
  uint64_t shared = tb.fresh_line(8);
  for (int owner = 0; owner < kSeveral; owner++) load_tracked(tb, owner, tracked[static_cast<size_t>(owner)], name);
  load_tracked(tb, sharer_sm(), {shared}, name);

  uint64_t start = throttle(tb, throttled ? 1 : kLongWindow, kLongWindow);
  uint64_t boundary = start + kLongWindow;

  std::vector<TrackerPtr> stores;
  std::vector<uint64_t> accepted(kCfg.num_sm, 0);
  for (int sm = 0; sm < writers; sm++) accepted[sm] = tb.l1[sm]->accepted;
  uint64_t issued = tb.cycle;
  for (size_t i = 0; i < lines.size(); i++) {
    int sm = static_cast<int>(i) / kStoresPerWriter;
    stores.push_back(tracker());
    tb.l1[sm]->store(sector_addr(lines[i], 1), 0xffu, random_sector(tb.rng), kScopeGpu, handler_of(stores.back()));
  }
  tb.run(kStoreSettle);

  // a store can hold a credit only once it has left its port queue of two
  int beyond_queue = 0;
  for (int sm = 0; sm < writers; sm++) {
    int unanswered = static_cast<int>(tb.l1[sm]->accepted - accepted[sm]);
    for (int j = 0; j < kStoresPerWriter; j++)
      unanswered -= stores[static_cast<size_t>(sm * kStoresPerWriter + j)]->done;
    beyond_queue += std::max(0, unanswered - kPortQueue);
  }
  std::vector<int> received(kSeveral);
  for (int owner = 0; owner < kSeveral; owner++) received[owner] = received_since(tb, owner, issued);
  INFO("%s: %d stores wait beyond their port queues (Cfg.IssueCredits %d), sms 0 to 2 received %d, %d and %d "
       "invalidations",
       name, beyond_queue, kCfg.issue_credits, received[0], received[1], received[2]);
  if (throttled && (beyond_queue < kCfg.issue_credits || received[0] != 1 || received[1] != 1 || received[2] != 1))
    ERROR("%s: %d stores wait beyond their port queues (at least %d expected) and sms 0 to 2 received %d, %d and %d "
          "invalidations (1 each expected), so the case was not reached",
          name, beyond_queue, kCfg.issue_credits, received[0], received[1], received[2]);

  TrackerPtr late = tracker();
  uint64_t late_issued = tb.cycle;
  tb.l1[late_sm()]->store(sector_addr(shared, 0), 0xffffffffu, random_sector(tb.rng), kScopeGpu, handler_of(late));
  tb.run_until([&] { return late->done; }, 2 * static_cast<uint64_t>(kLongWindow), "the last sm's store");
  uint64_t latency = answered_after(late, late_issued);
  uint64_t ack = tb.l1[sharer_sm()]->ack_cycle(shared, late_issued);
  INFO("%s: sm%d's store to a line that only sm%d tracks answered %llu cycles after issue @%llu (bound %llu), "
       "sm%d acknowledged @%llu, window boundary @%llu",
       name, late_sm(), sharer_sm(), (unsigned long long)latency, (unsigned long long)late_issued,
       (unsigned long long)bound, sharer_sm(), (unsigned long long)ack, (unsigned long long)boundary);
  if (!late->done || latency > bound)
    ERROR("%s: sm%d's store to a line that only sm%d tracks was answered %llu cycles after issue, over the bound of "
          "%llu",
          name, late_sm(), sharer_sm(), (unsigned long long)latency, (unsigned long long)bound);
  if (late->done && late->result.status != kStatusOk)
    ERROR("%s: sm%d's store got %s", name, late_sm(), status_name(late->result.status));
  if (late->done && (!ack || ack >= answer_cycle(late)))
    ERROR("%s: sm%d's store answered @%llu, sm%d's acknowledge %s", name, late_sm(),
          (unsigned long long)answer_cycle(late), sharer_sm(),
          ack ? ("@" + std::to_string(ack)).c_str() : "never seen");
  if (throttled && late_issued + bound >= boundary)
    ERROR("%s: the store was issued @%llu, too close to the window boundary @%llu for the case", name,
          (unsigned long long)late_issued, (unsigned long long)boundary);

  if (throttled) release_budget(tb);
  tb.run_until([&] { return all_done(stores); }, 3 * static_cast<uint64_t>(kLongWindow), "the stores to sms 0 to 2");
  for (int owner = 0; owner < kSeveral; owner++) {
    std::vector<uint64_t> owned;
    std::vector<TrackerPtr> owned_stores;
    for (size_t i = 0; i < lines.size(); i++)
      if (owners[i] == owner) {
        owned.push_back(lines[i]);
        owned_stores.push_back(stores[i]);
      }
    expect_after_ack(tb, owner, owned, owned_stores, issued, name);
  }

  tb.mem.settings = AxiSettings();
  lines.push_back(shared);
  finish(tb, lines);
  return latency;
}

constexpr uint32_t kTurnWindow = 1000;
constexpr uint32_t kTurnSet = 40;
constexpr uint32_t kTargetSetBase = 48;
constexpr int kTurnWindows = 12;
constexpr int kTurnTargets = 32;
constexpr int kTurnOutstanding = 8;

// With both classes asking, a store and an eviction each take a token at least every other window, and a
// response can fall into the window after its invalidation.
constexpr int kTurnSpan = 3;

// After the last beat of the fill the read is answered from it. The store waits for the fill and, when the
// read was delivered tracked, for SM 1's invalidation: a retry through arbitration (97 cycles), the tag pipe
// and the unloaded hit latency (10), SM 1's acknowledge within the L1 model's 13 cycles, and the response.
constexpr uint64_t kFillBound = 200;
constexpr uint64_t kFillHold = 300;
constexpr int kReader = 1;
constexpr int kStorer = 2;
constexpr int kChecker = 3;

Sector merged(const Sector& old_data, const Sector& data, uint32_t mask) {
  Sector result = old_data;
  for (int byte = 0; byte < kSectorBytes; byte++)
    if ((mask >> byte) & 1u) result.b[byte] = data.b[byte];
  return result;
}

// the read's fill waits for its last beat while the store of another sm arrives
void hold_fill_and_store(Tb& tb, uint64_t line, const TrackerPtr& read, unsigned read_allowed, const TrackerPtr& store,
                         uint32_t mask, const Sector& data, unsigned store_allowed, const char* name) {
  uint64_t start = tb.cycle;
  tb.mem.hold_reads(line);
  tb.l1[kReader]->load(sector_addr(line, 0), kScopeGpu, handler_of(read), read_allowed);
  tb.run_until([&] { return tb.mem.first_ar(line, start) && tb.mem.beats_left(line) == 1; }, 2000,
               "the fill to wait for its last beat");
  L1& storer = *tb.l1[kStorer];
  uint64_t accepted = storer.accepted;
  storer.store(sector_addr(line, 0), mask, data, kScopeGpu, handler_of(store), store_allowed);
  tb.run(kFillHold);
  if (storer.accepted == accepted || read->done || store->done)
    ERROR("%s: while the fill was held, sm2's store was %s and %s, and sm1's read %s, so the case was not reached",
          name, storer.accepted == accepted ? "not accepted" : "accepted", store->done ? "answered" : "unanswered",
          read->done ? "answered" : "unanswered");
  tb.mem.release_reads(line);
  tb.run_until([&] { return read->done && store->done; }, 5000, "the read and the store of the line");
}

}  // namespace

// Fault case 2: SM 7's reads of X and of an absent line wait for SM 0's next window behind its stores to
// SM 0's lines, although neither read needs SM 0.
BXW_TEST(throttled_store_port_reads) {
  PortReadTimes free_run = port_reads_run(tb, false, nullptr);
  PortReadTimes bound{free_run.own + kArbitration, free_run.absent + kArbitration};
  PortReadTimes held_run = port_reads_run(tb, true, &bound);
  tb.report("port reads unthrottled read of X (cycles)", static_cast<double>(free_run.own));
  tb.report("port reads unthrottled read of Y (cycles)", static_cast<double>(free_run.absent));
  tb.report("port reads throttled read of X (cycles)", static_cast<double>(held_run.own));
  tb.report("port reads throttled read of Y (cycles)", static_cast<double>(held_run.absent));
}

BXW_TEST(throttled_store_four_waiting) {
  StreamProgram program(tb.rng.next(), static_cast<int>(kStreamCycles));
  StepFigures free_run = four_waiting_run(tb, program, false, nullptr);
  StepFigures held_run = four_waiting_run(tb, program, true, &free_run);
  tb.report("four waiting unthrottled largest read latency (cycles)", static_cast<double>(free_run.read_latency));
  tb.report("four waiting throttled largest read latency (cycles)", static_cast<double>(held_run.read_latency));
  tb.report("four waiting unthrottled stream latency (cycles)", free_run.stream_latency);
  tb.report("four waiting throttled stream latency (cycles)", held_run.stream_latency);
  if (free_run.stream_rate <= 0 || free_run.stream_latency <= 0 || held_run.stream_latency <= 0) {
    ERROR("four waiting: a run answered no streaming request in its measurement");
    return;
  }
  tb.measure("four waiting stream rate throttled to unthrottled ratio", held_run.stream_rate / free_run.stream_rate,
             ">=", kMinRatio);
  // with a fixed number of requests outstanding, 0.90 of the rate is 1 / 0.90 of the latency
  tb.measure("four waiting stream latency throttled to unthrottled ratio",
             held_run.stream_latency / free_run.stream_latency, "<=", 1.0 / kMinRatio);
}

BXW_TEST(throttled_several_sms) {
  uint64_t free_run = several_run(tb, false, kUnthrottledLimit);
  uint64_t held_run = several_run(tb, true, free_run + kArbitration);
  tb.report("several throttled unthrottled store latency (cycles)", static_cast<double>(free_run));
  tb.report("several throttled throttled store latency (cycles)", static_cast<double>(held_run));
}

// BUDGET 1 with SM 0 missing in a set whose every line it tracks, while three other sms store to lines that
// SM 0 tracks, one store each at a time. Stores and evictions compete for SM 0's token.
BXW_TEST(throttled_store_eviction_turns) {
  const char* name = "eviction turns";
  const int writers[] = {1, 3, 4};
  constexpr size_t kWriters = sizeof(writers) / sizeof(writers[0]);

  boot(tb);
  tb.apb_write(reg::kPolicy, reg::kPolicyInclusive);
  uint64_t start = throttle(tb, 1, kTurnWindow);

  std::vector<uint64_t> ways;
  for (int way = 0; way < kCfg.ways; way++) ways.push_back(tb.fresh_line(kTurnSet));
  std::vector<uint64_t> targets;
  for (uint32_t i = 0; i < kTurnTargets; i++) targets.push_back(tb.fresh_line(kTargetSetBase + i));
  load_tracked(tb, kThrottled, ways, name);
  load_tracked(tb, kThrottled, targets, name);

  std::vector<TrackerPtr> misses;
  std::vector<uint64_t> miss_lines;
  std::vector<TrackerPtr> stores;
  std::vector<uint64_t> store_lines;
  std::vector<TrackerPtr> current(kWriters);
  bool streaming = true;
  bool ran_out = false;
  tb.l1[kThrottled]->settings.max_outstanding = kTurnOutstanding;
  uint64_t stream_start = tb.cycle;
  tb.hooks.push_back([&] {
    if (!streaming) return;
    L1& streamer = *tb.l1[kThrottled];
    if (streamer.can_issue()) {
      misses.push_back(tracker());
      miss_lines.push_back(tb.fresh_line(kTurnSet));
      streamer.load(sector_addr(miss_lines.back(), 0), kScopeGpu, handler_of(misses.back()));
    }
    for (size_t w = 0; w < kWriters; w++) {
      if (current[w] && !current[w]->done) continue;
      if (store_lines.size() >= targets.size()) {
        ran_out = true;
        continue;
      }
      current[w] = tracker();
      stores.push_back(current[w]);
      store_lines.push_back(targets[store_lines.size()]);
      tb.l1[writers[w]]->store(sector_addr(store_lines.back(), 0), 0xffffffffu, random_sector(tb.rng), kScopeGpu,
                               handler_of(current[w]));
    }
  });
  tb.run(static_cast<uint64_t>(kTurnWindows) * kTurnWindow);
  streaming = false;
  uint64_t stream_end = tb.cycle;
  if (ran_out) ERROR("%s: the writers ran out of sm0's lines, so stores did not ask all along", name);

  // answers in each window that the streams covered whole
  auto window_of = [&](uint64_t cycle) { return (cycle - start) / kTurnWindow; };
  uint64_t first = window_of(stream_start) + 1;
  uint64_t last = window_of(stream_end) - 1;
  std::vector<int> store_answers(last + 1, 0);
  std::vector<int> miss_answers(last + 1, 0);
  for (const TrackerPtr& store : stores)
    if (store->done && store->result.first_valid < stream_end) store_answers[window_of(store->result.first_valid)]++;
  for (const TrackerPtr& miss : misses)
    if (miss->done && miss->result.first_valid < stream_end) miss_answers[window_of(miss->result.first_valid)]++;
  std::string per_window;
  int store_total = 0;
  int miss_total = 0;
  for (uint64_t w = first; w <= last; w++) {
    per_window += " " + std::to_string(store_answers[w]) + "/" + std::to_string(miss_answers[w]);
    store_total += store_answers[w];
    miss_total += miss_answers[w];
  }
  INFO("%s: stores/misses answered in windows %llu to %llu:%s", name, (unsigned long long)first,
       (unsigned long long)last, per_window.c_str());
  tb.report("eviction turns stores answered in the full windows", store_total);
  tb.report("eviction turns misses answered in the full windows", miss_total);

  int store_gap = 0;
  int miss_gap = 0;
  for (uint64_t w = first; w + kTurnSpan - 1 <= last; w++) {
    int store_count = 0;
    int miss_count = 0;
    for (uint64_t k = w; k < w + kTurnSpan; k++) {
      store_count += store_answers[k];
      miss_count += miss_answers[k];
    }
    if (!store_count) store_gap++;
    if (!miss_count) miss_gap++;
    if (!store_count || !miss_count)
      ERROR("%s: in windows %llu to %llu, %d stores and %d misses were answered, and each class needs at least one",
            name, (unsigned long long)w, (unsigned long long)(w + kTurnSpan - 1), store_count, miss_count);
  }
  tb.report("eviction turns spans of three windows without a store", store_gap);
  tb.report("eviction turns spans of three windows without a miss", miss_gap);

  release_budget(tb);
  tb.run_until([&] { return all_done(stores) && all_done(misses); }, 60000, "the stores and the misses");
  tb.hooks.pop_back();
  expect_after_ack(tb, kThrottled, store_lines, stores, stream_start, name);
  tb.l1[kThrottled]->settings = L1Settings();
  std::vector<uint64_t> lines = ways;
  lines.insert(lines.end(), targets.begin(), targets.end());
  lines.insert(lines.end(), miss_lines.begin(), miss_lines.end());
  finish(tb, lines);
}

// SM 1's read misses on M and its fill is held. SM 2's store to the same sector arrives meanwhile. Then the
// same with a fill that fails.
BXW_TEST(store_behind_foreign_read_miss) {
  const char* name = "store behind read miss";
  constexpr uint32_t kMask = 0x0ff0ff0fu;
  boot(tb);

  uint64_t line = tb.fresh_line(50);
  Sector old_data = memory_sector(tb, sector_addr(line, 0));
  Sector data = random_sector(tb.rng);
  Sector new_data = merged(old_data, data, kMask);
  TrackerPtr read = tracker();
  TrackerPtr store = tracker();
  uint64_t start = tb.cycle;
  hold_fill_and_store(tb, line, read, kAllowOk, store, kMask, data, kAllowOk, name);
  uint64_t fill_end = tb.mem.last_beat(line, start);
  uint64_t read_latency = read->done && fill_end ? read->result.first_valid - fill_end : 0;
  uint64_t store_latency = store->done && fill_end ? store->result.first_valid - fill_end : 0;
  bool read_old = read->done && same_bytes(read->result.data, old_data);
  bool read_new = read->done && same_bytes(read->result.data, new_data);
  uint64_t ack = tb.l1[kReader]->ack_cycle(line, start);
  INFO("%s: fill ended @%llu, sm1's read answered %llu cycles later (%s data, %s), sm2's store %llu cycles later, "
       "sm1 acknowledged an invalidation of M %s",
       name, (unsigned long long)fill_end, (unsigned long long)read_latency,
       read_old ? "old" : read_new ? "new" : "wrong", read->result.tracked ? "tracked" : "untracked",
       (unsigned long long)store_latency, ack ? ("@" + std::to_string(ack)).c_str() : "never");
  tb.report("store behind read miss read after fill (cycles)", static_cast<double>(read_latency));
  tb.report("store behind read miss store after fill (cycles)", static_cast<double>(store_latency));

  // the order of the two is free, and the read returns the sector from before or after the store
  if (read->done && !read_old && !read_new)
    ERROR("%s: sm1's read returns neither the old sector nor the one sm2's store leaves", name);
  if (read_old && !read_new && read->result.tracked && (!ack || !store->done || ack >= answer_cycle(store)))
    ERROR("%s: sm1's read was performed before sm2's store and delivered tracked, but sm2's store was answered "
          "@%llu and sm1's acknowledge of M is %s",
          name, (unsigned long long)answer_cycle(store), ack ? ("@" + std::to_string(ack)).c_str() : "missing");
  if (!read->done || read_latency > kFillBound)
    ERROR("%s: sm1's read was answered %llu cycles after the last beat of its fill, over the bound of %llu", name,
          (unsigned long long)read_latency, (unsigned long long)kFillBound);
  if (!store->done || store_latency > kFillBound)
    ERROR("%s: sm2's store was answered %llu cycles after the last beat of the fill, over the bound of %llu", name,
          (unsigned long long)store_latency, (unsigned long long)kFillBound);
  expect_stored(tb, kChecker, sector_addr(line, 0), new_data, 0xffffffffu, name);

  // the fill fails: the read is not performed, and the store either shares the failure or fetches again
  uint64_t failing = tb.fresh_line(51);
  Sector failing_old = memory_sector(tb, sector_addr(failing, 0));
  Sector failing_data = random_sector(tb.rng);
  TrackerPtr failed_read = tracker();
  TrackerPtr late_store = tracker();
  tb.mem.fail_read(failing);
  start = tb.cycle;
  hold_fill_and_store(tb, failing, failed_read, kAllowBusError, late_store, kMask, failing_data,
                      kAllowOk | kAllowBusError, name);
  uint64_t failed_end = tb.mem.last_beat(failing, start);
  int fetches = 0;
  for (const AxiMemory::Event& event : tb.mem.ar_log) fetches += event.line == failing && event.cycle >= start;
  bool performed = late_store->done && late_store->result.status == kStatusOk;
  uint64_t last_fill = performed ? tb.mem.last_beat(failing, failed_end + 1) : failed_end;
  uint64_t late_latency = late_store->done && last_fill ? late_store->result.first_valid - last_fill : 0;
  INFO("%s: failed fill ended @%llu, sm1's read got %s, sm2's store got %s %llu cycles after the last fill of the "
       "line, %d reads of the line on AXI",
       name, (unsigned long long)failed_end, status_name(failed_read->result.status),
       status_name(late_store->result.status), (unsigned long long)late_latency, fetches);
  tb.report("store behind failed read miss store after its last fill (cycles)", static_cast<double>(late_latency));
  if (failed_read->done && failed_read->result.status != kStatusBusError)
    ERROR("%s: sm1's read of a failed fill got %s", name, status_name(failed_read->result.status));
  if (performed && fetches < 2)
    ERROR("%s: sm2's store was performed, but the line was read %d times and the failed fill dropped it", name,
          fetches);
  if (!late_store->done || !last_fill || late_latency > kFillBound)
    ERROR("%s: sm2's store was answered %llu cycles after the last fill of its line, over the bound of %llu", name,
          (unsigned long long)late_latency, (unsigned long long)kFillBound);
  Sector expected = performed ? merged(failing_old, failing_data, kMask) : failing_old;
  expect_stored(tb, kChecker, sector_addr(failing, 0), expected, 0xffffffffu, name);
  finish(tb, {line, failing});
}
