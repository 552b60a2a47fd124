#include <string>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr uint32_t kResetBudget = 256;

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

std::vector<TrackerPtr> load_tracked(Tb& tb, int sm, const std::vector<uint64_t>& lines, int sector,
                                     const char* name) {
  std::vector<TrackerPtr> reads;
  for (uint64_t line : lines) {
    reads.push_back(tracker());
    tb.l1[sm]->load(line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes, kScopeGpu,
                    handler_of(reads.back()));
  }
  tb.run_until([&] { return all_done(reads); }, 20000, "the tracked reads");
  for (const TrackerPtr& read : reads)
    if (read->done) expect_tracked(read->result, name);
  return reads;
}

void release_budget(Tb& tb) {
  write_budget_register(tb, reg::kBudget, kResetBudget);
  write_budget_register(tb, reg::kWindow, kResetBudget);
}

int received_in(Tb& tb, int sm, const std::vector<uint64_t>& lines, uint64_t after) {
  int count = 0;
  for (const L1::Event& event : tb.l1[sm]->received) {
    if (event.cycle < after) continue;
    for (uint64_t line : lines) count += event.line == line;
  }
  return count;
}

// the store was issued after the write it must follow had been performed, so its bytes are the last
void expect_last_writer(Tb& tb, int reader, uint64_t sector_addr, const Sector& data, const char* name) {
  Completion read = do_load(tb, reader, sector_addr);
  if (read.status == kStatusOk && !same_bytes(read.data, data))
    ERROR("%s: sm%d's read of %llx after both stores does not return the later store's bytes", name, reader,
          (unsigned long long)sector_addr);
}

}  // namespace

// Eviction stream against SM 0 with one token per short window. SM 0 tracks every way of set S and line X,
// SM 2 keeps missing in S, and SM 1's store to X must be sent its turn among the eviction jobs.
BXW_TEST(throttled_store_eviction_stream) {
  const char* name = "eviction stream";
  constexpr int kThrottled = 0;
  constexpr int kWriter = 1;
  constexpr int kStreamer = 2;
  constexpr uint32_t kWindow = 1000;
  constexpr uint32_t kSet = 40;
  constexpr uint32_t kOtherSet = 41;

  // One window for the store to be performed once SM 0 has a token again, one turn for each of the
  // Cfg.EvictJobs eviction jobs ahead of its job and its own turn, one window of margin for the
  // acknowledge and the response.
  constexpr uint64_t kBound = static_cast<uint64_t>(kCfg.evict_jobs + 3) * kWindow;

  boot(tb);
  tb.apb_write(reg::kPolicy, reg::kPolicyInclusive);
  uint64_t start = throttle(tb, 1, kWindow);

  std::vector<uint64_t> ways;
  for (int way = 0; way < kCfg.ways; way++) ways.push_back(tb.fresh_line(kSet));
  uint64_t line = tb.fresh_line(kOtherSet);
  load_tracked(tb, kThrottled, ways, 0, name);
  load_tracked(tb, kThrottled, {line}, 0, name);

  uint64_t stream_start = tb.cycle;
  std::vector<TrackerPtr> stream;
  bool streaming = true;
  tb.hooks.push_back([&] {
    L1& cache = *tb.l1[kStreamer];
    if (!streaming || !cache.can_issue()) return;
    stream.push_back(tracker());
    cache.load(tb.fresh_line(kSet) * kLineBytes, kScopeGpu, handler_of(stream.back()));
  });

  // the first eviction takes SM 0's token of this window
  tb.run_until([&] { return received_in(tb, kThrottled, ways, stream_start) > 0; }, 2 * kWindow,
               "the first eviction invalidation of sm0");

  TrackerPtr store = tracker();
  Sector data = random_sector(tb.rng);
  uint64_t issued = tb.cycle;
  tb.l1[kWriter]->store(line * kLineBytes, 0xffffffffu, data, kScopeGpu, handler_of(store));
  tb.run_until([&] { return store->done; }, 2 * kBound, "sm1's store to X");

  // the stream goes on for two more windows to show that eviction jobs were still live
  tb.run(2 * kWindow);
  streaming = false;
  tb.hooks.pop_back();

  uint64_t answered = answer_cycle(store);
  uint64_t latency = answered ? answered - issued : 0;
  uint64_t ack = tb.l1[kThrottled]->ack_cycle(line, issued);
  int evictions_before = received_in(tb, kThrottled, ways, stream_start) - received_in(tb, kThrottled, ways, issued + 1);
  int evictions_after = received_in(tb, kThrottled, ways, issued + 1);
  int evictions_during = 0;
  for (const L1::Event& event : tb.l1[kThrottled]->received)
    for (uint64_t way : ways)
      evictions_during += event.line == way && event.cycle > issued && (!answered || event.cycle < answered);

  INFO("%s: sm1's store answered %llu cycles after issue (%.2f windows, bound %llu), sm0 acknowledged X @%llu, "
       "sm0 received %d eviction invalidations before the store, %d while it waited and %d in all after its "
       "issue, sm2 sent %zu reads",
       name, (unsigned long long)latency, static_cast<double>(latency) / kWindow, (unsigned long long)kBound,
       (unsigned long long)ack, evictions_before, evictions_during, evictions_after, stream.size());
  tb.report("eviction stream store latency (cycles)", static_cast<double>(latency));

  if (!store->done || latency > kBound) {
    ERROR("%s: sm1's store to X was not answered within %llu cycles (Cfg.EvictJobs + 3 windows) of its issue @%llu",
          name, (unsigned long long)kBound, (unsigned long long)issued);
    INFO("%s: sm1's store issued in window %llu after the boundary @%llu", name,
         (unsigned long long)((issued - start) / kWindow), (unsigned long long)start);
    for (const L1::Event& event : tb.l1[kThrottled]->received) {
      if (event.cycle < stream_start) continue;
      int way = -1;
      for (int i = 0; i < kCfg.ways; i++)
        if (ways[static_cast<size_t>(i)] == event.line) way = i;
      std::string target = way < 0 ? "X" : "way " + std::to_string(way);
      INFO("%s: sm0 received job %d @%llu (window %llu) for %s, acknowledged @%llu", name, event.job,
           (unsigned long long)event.cycle, (unsigned long long)((event.cycle - start) / kWindow), target.c_str(),
           (unsigned long long)tb.l1[kThrottled]->ack_cycle(event.line, event.cycle));
    }
  }
  if (store->done && store->result.status != kStatusOk)
    ERROR("%s: sm1's store got %s", name, status_name(store->result.status));
  if (store->done && (!ack || ack >= answered))
    ERROR("%s: sm1's store answered @%llu, sm0's acknowledge of X %s", name, (unsigned long long)answered,
          ack ? ("@" + std::to_string(ack)).c_str() : "never seen");
  if (evictions_after == 0)
    ERROR("%s: sm0 received no eviction invalidation after sm1's store was issued, so no eviction job competed "
          "with its job",
          name);

  release_budget(tb);
  tb.run_until([&] { return all_done(stream); }, 60000, "sm2's streaming reads");
  std::vector<uint64_t> lines = ways;
  lines.push_back(line);
  finish(tb, lines);
}

// SM 0 has one token per long window. SM 3's store to A spends it, SM 5's store to B must wait for the next
// window, and SM 6's later store to A joins A's job, so it must not wait for B's job too.
BXW_TEST(throttled_store_job_wake) {
  const char* name = "job wake";
  constexpr int kThrottled = 0;
  constexpr int kFirst = 3;
  constexpr int kOther = 5;
  constexpr int kJoiner = 6;
  constexpr int kReader = 7;
  constexpr uint32_t kWindow = 20000;
  constexpr int kAckDelay = 2000;

  // SM 6 needs no invalidation of SM 0, whose copy of A is already invalidated, so it is performed
  // when it arrives and answered when A's job completes. Should the slice hold it until that job dies,
  // the death wakes it. Either way it has left its port well before, so the bound is the path from a
  // completed job to the response valid: a retry that arbitrates within 97 cycles, the tag pipe and the
  // response queue, with a wide margin.
  constexpr uint64_t kBound = 300;

  boot(tb);
  uint64_t start = throttle(tb, 1, kWindow);
  uint64_t boundary = start + kWindow;
  ack_delay(tb, kThrottled, kAckDelay);

  uint64_t line_a = tb.fresh_line(24);
  uint64_t line_b = tb.fresh_line(25);
  load_tracked(tb, kThrottled, {line_a, line_b}, 0, name);

  TrackerPtr first = tracker();
  TrackerPtr other = tracker();
  TrackerPtr joiner = tracker();
  Sector first_data = random_sector(tb.rng);
  Sector joiner_data = random_sector(tb.rng);
  uint64_t issued = tb.cycle;
  tb.l1[kFirst]->store(line_a * kLineBytes, 0xffffffffu, first_data, kScopeGpu, handler_of(first));
  tb.l1[kOther]->store(line_b * kLineBytes, 0xffffffffu, random_sector(tb.rng), kScopeGpu, handler_of(other));

  // SM 3's store has been performed once its invalidation reaches SM 0
  tb.run_until([&] { return received_invalidation(tb, kThrottled, line_a, issued); }, 1000,
               "sm0's invalidation of A");
  uint64_t joined = tb.cycle;
  tb.l1[kJoiner]->store(line_a * kLineBytes, 0xffffffffu, joiner_data, kScopeGpu, handler_of(joiner));

  tb.run_until([&] { return first->done && joiner->done; }, 2 * kWindow, "the stores to A");
  uint64_t ack_a = tb.l1[kThrottled]->ack_cycle(line_a, issued);
  uint64_t first_answer = answer_cycle(first);
  uint64_t joiner_answer = answer_cycle(joiner);
  uint64_t after_job = joiner_answer && ack_a ? joiner_answer - ack_a : 0;
  INFO("%s: window @%llu to @%llu, sm0 received A @%llu and acknowledged it @%llu, sm3's store answered @%llu, "
       "sm6's store issued @%llu and answered @%llu (%llu cycles after the acknowledge, bound %llu)",
       name, (unsigned long long)start, (unsigned long long)boundary,
       (unsigned long long)tb.l1[kThrottled]->receive_cycle(line_a, issued), (unsigned long long)ack_a,
       (unsigned long long)first_answer, (unsigned long long)joined, (unsigned long long)joiner_answer,
       (unsigned long long)after_job, (unsigned long long)kBound);
  tb.report("job wake joiner answer after job completion (cycles)", static_cast<double>(after_job));

  if (!ack_a) ERROR("%s: sm0 never acknowledged A", name);
  if (ack_a + kBound >= boundary)
    ERROR("%s: A's job completed @%llu, too close to the window boundary @%llu for the case", name,
          (unsigned long long)ack_a, (unsigned long long)boundary);
  if (first->done && ack_a && first_answer <= ack_a)
    ERROR("%s: sm3's store answered @%llu, before sm0's acknowledge of A @%llu", name,
          (unsigned long long)first_answer, (unsigned long long)ack_a);
  if (!joiner->done || !ack_a || joiner_answer <= ack_a || joiner_answer - ack_a > kBound)
    ERROR("%s: sm6's store to A, which joins A's job, was answered @%llu, not within %llu cycles after sm0's "
          "acknowledge of A @%llu",
          name, (unsigned long long)joiner_answer, (unsigned long long)kBound, (unsigned long long)ack_a);
  if (other->done)
    ERROR("%s: sm5's store to B was answered @%llu, inside the window whose token went to A", name,
          (unsigned long long)answer_cycle(other));
  if (first->done && first->result.status != kStatusOk) ERROR("%s: sm3's store got %s", name, status_name(first->result.status));
  if (joiner->done && joiner->result.status != kStatusOk)
    ERROR("%s: sm6's store got %s", name, status_name(joiner->result.status));

  expect_last_writer(tb, kReader, line_a * kLineBytes, joiner_data, name);

  tb.run_until([&] { return other->done; }, 2 * kWindow, "sm5's store to B");
  uint64_t ack_b = tb.l1[kThrottled]->ack_cycle(line_b, issued);
  uint64_t other_answer = answer_cycle(other);
  INFO("%s: sm0 received B @%llu and acknowledged it @%llu, sm5's store answered @%llu", name,
       (unsigned long long)tb.l1[kThrottled]->receive_cycle(line_b, issued), (unsigned long long)ack_b,
       (unsigned long long)other_answer);
  if (other->done && (other_answer < boundary || !ack_b || other_answer <= ack_b))
    ERROR("%s: sm5's store to B answered @%llu, expected after the boundary @%llu and sm0's acknowledge of B",
          name, (unsigned long long)other_answer, (unsigned long long)boundary);

  release_budget(tb);
  tb.l1[kThrottled]->settings = L1Settings();
  finish(tb, {line_a, line_b});
}

// Cfg.IssueCredits stores of SMs 1 to 6 miss on sector 1, not valid in the slice, of lines that SM 0 tracks
// and are queued on their fills. SM 0 spends its token on the first of them, so the others wait for its next window once their fills
// land. SM 7's store to a line that only SM 6 tracks needs a credit and SM 6's invalidation, neither of
// which depends on SM 0.
BXW_TEST(throttled_queued_store_credits) {
  const char* name = "queued store credits";
  constexpr int kThrottled = 0;
  constexpr int kFirstWriter = 1;
  constexpr int kWriters = 6;
  constexpr int kSharer = 6;
  constexpr int kLate = 7;
  constexpr uint32_t kWindow = 20000;
  constexpr uint64_t kFillMargin = 200;
  constexpr int kDropper = 5;
  constexpr uint64_t kHeldBase = uint64_t{1} << 28;
  constexpr int kHeldSizeLog2 = 16;

  // SM 6 has its token and its link credits, and a credit is free once the waiting stores have given
  // theirs back. That leaves acceptance within the arbitration bound of 97 cycles, the tag pipe, one
  // invalidation acknowledged within the L1 model's 12 cycles and the response, well under 400 cycles.
  constexpr uint64_t kBound = 400;

  boot(tb);
  uint64_t start = throttle(tb, 1, kWindow);
  uint64_t boundary = start + kWindow;

  // Every fill brings the whole line, so sector 1 is made invalid by a hinted read hit while the lines are
  // exclusive. With the forced window off again, SM 0's read finds no sharers and turns each line inclusive.
  std::vector<uint64_t> held;
  for (int i = 0; i < kCfg.issue_credits; i++) held.push_back((kHeldBase >> 7) + static_cast<uint64_t>(i));
  uint64_t own = tb.fresh_line(8);
  set_forced_window(tb, 0, kHeldBase, kHeldSizeLog2, true);
  tb.l1[kDropper]->settings.caching = false;
  tb.l1[kDropper]->settings.victim_fills = false;
  std::vector<TrackerPtr> drops;
  for (int sector = 0; sector < 2; sector++) {
    for (uint64_t line : held) {
      drops.push_back(tracker());
      tb.l1[kDropper]->load(line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes, kScopeGpu,
                            handler_of(drops.back()));
    }
    tb.run_until([&] { return all_done(drops); }, 20000, "the exclusive reads");
  }
  for (const TrackerPtr& read : drops)
    if (read->done && (read->result.tracked || !read->result.hint))
      ERROR("%s: the read of %llx in the exclusive window was not delivered hinted", name,
            (unsigned long long)read->result.addr);
  tb.apb_write(reg::forced_ctrl(0), 0);
  tb.l1[kDropper]->settings = L1Settings();
  load_tracked(tb, kThrottled, held, 0, name);
  load_tracked(tb, kSharer, {own}, 0, name);

  // every store is queued on its fill while SM 0 still has its token, so each takes a credit
  for (uint64_t line : held) tb.mem.hold_reads(line);
  std::vector<TrackerPtr> stores;
  uint64_t issued = tb.cycle;
  auto store_held = [&](int sm, uint64_t line) {
    stores.push_back(tracker());
    tb.l1[sm]->store(line * kLineBytes + kSectorBytes, random_mask(tb.rng), random_sector(tb.rng), kScopeGpu,
                     handler_of(stores.back()));
  };
  for (size_t i = 0; i < held.size(); i++) store_held(kFirstWriter + static_cast<int>(i) % kWriters, held[i]);
  tb.run_until(
      [&] {
        for (uint64_t line : held)
          if (tb.mem.beats_left(line) != 1) return false;
        return true;
      },
      3000, "a held fill of every line");

  // the first store spends the token, and its credit comes back when SM 0 acknowledges
  tb.mem.release_reads(held[0]);
  tb.run_until([&] { return stores[0]->done; }, 3000, "the first store");

  // a second store to line 1 takes that credit back, so every credit is held again
  store_held(kFirstWriter + 1, held[1]);
  tb.run(kFillMargin);
  for (uint64_t line : held) tb.mem.release_reads(line);
  tb.run_until([&] { return tb.mem.outstanding_reads() == 0; }, 5000, "the fills of sector 1");
  tb.run(kFillMargin);

  int waiting = static_cast<int>(stores.size()) - count_done(stores);
  int received = received_in(tb, kThrottled, held, issued);
  if (waiting != kCfg.issue_credits || received != 1)
    ERROR("%s: %d stores wait (%d expected) and sm0 received %d of their invalidations (1 expected) @%llu, so the "
          "case was not reached",
          name, waiting, kCfg.issue_credits, received, (unsigned long long)tb.cycle);

  TrackerPtr late = tracker();
  uint64_t late_issued = tb.cycle;
  tb.l1[kLate]->store(own * kLineBytes + kSectorBytes, 0xffffffffu, random_sector(tb.rng), kScopeGpu,
                      handler_of(late));
  tb.run_until([&] { return late->done; }, 2 * kWindow, "sm7's store");
  uint64_t answered = answer_cycle(late);
  uint64_t latency = answered ? answered - late_issued : 0;
  uint64_t ack = tb.l1[kSharer]->ack_cycle(own, late_issued);
  INFO("%s: %d stores of sms 1 to 6 waiting, sm7's store issued @%llu and answered @%llu (%llu cycles, bound "
       "%llu), sm6 acknowledged @%llu, sm0's window boundary @%llu",
       name, waiting, (unsigned long long)late_issued, (unsigned long long)answered, (unsigned long long)latency,
       (unsigned long long)kBound, (unsigned long long)ack, (unsigned long long)boundary);
  tb.report("queued store credits late store latency (cycles)", static_cast<double>(latency));

  if (late_issued + kBound >= boundary)
    ERROR("%s: sm7's store was issued @%llu, too close to the window boundary @%llu for the case", name,
          (unsigned long long)late_issued, (unsigned long long)boundary);
  if (!late->done || latency > kBound)
    ERROR("%s: sm7's store to a line that only sm6 shares was not answered within %llu cycles of its issue "
          "@%llu while the stores to sm0's lines waited",
          name, (unsigned long long)kBound, (unsigned long long)late_issued);
  if (late->done && late->result.status != kStatusOk) ERROR("%s: sm7's store got %s", name, status_name(late->result.status));
  if (late->done && (!ack || ack >= answered))
    ERROR("%s: sm7's store answered @%llu, sm6's acknowledge %s", name, (unsigned long long)answered,
          ack ? ("@" + std::to_string(ack)).c_str() : "never seen");

  release_budget(tb);
  tb.run_until([&] { return all_done(stores); }, 3 * static_cast<uint64_t>(kWindow), "the stores to sm0's lines");
  for (size_t i = 0; i < held.size(); i++) {
    uint64_t ack_held = tb.l1[kThrottled]->ack_cycle(held[i], issued);
    if (stores[i]->done && (!ack_held || ack_held >= answer_cycle(stores[i])))
      ERROR("%s: the store to line %llx answered @%llu before sm0's acknowledge", name,
            (unsigned long long)held[i], (unsigned long long)answer_cycle(stores[i]));
  }
  std::vector<uint64_t> lines = held;
  lines.push_back(own);
  finish(tb, lines);
}
