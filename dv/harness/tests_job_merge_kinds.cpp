#include <algorithm>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kWriter = 0;
constexpr int kSlow = 1;
constexpr int kQuick = 2;
constexpr int kRequester = 3;
constexpr int kFiller = 4;
constexpr int kMisser = 5;
constexpr int kReader = 6;
constexpr int kOther = 7;
constexpr int kLongHold = 1500;
constexpr int kShortHold = 150;
constexpr int kRaceHold = 300;
constexpr uint64_t kGap = 20;
constexpr uint32_t kFullMask = 0xffffffffu;
constexpr int kAtomicSector = 3;

// the atomic's word sits in a sector that no store of these tests writes
uint64_t atomic_word(uint64_t line) { return line * kLineBytes + kAtomicSector * kSectorBytes + 8; }

uint64_t sector_addr(uint64_t line, int sector) {
  return line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes;
}

uint64_t memory_word(const AxiMemory& mem, uint64_t addr) {
  uint64_t value = 0;
  for (int i = 3; i >= 0; i--) value = (value << 8) | mem.read_byte(addr + static_cast<uint64_t>(i));
  return value;
}

Sector memory_sector(const AxiMemory& mem, uint64_t addr) {
  Sector sector{};
  for (int i = 0; i < kSectorBytes; i++) sector.b[i] = mem.read_byte(addr + static_cast<uint64_t>(i));
  return sector;
}

uint64_t sector_word(const Sector& sector, uint64_t addr) {
  uint64_t value = 0;
  for (int i = 3; i >= 0; i--) value = (value << 8) | sector.b[(addr % kSectorBytes) + static_cast<uint64_t>(i)];
  return value;
}

bool all_done(const std::vector<TrackerPtr>& requests) {
  for (const TrackerPtr& request : requests)
    if (!request->done) return false;
  return true;
}

std::vector<L1::Event> invalidations_of(const L1& cache, uint64_t line, uint64_t after) {
  std::vector<L1::Event> events;
  for (const L1::Event& event : cache.received)
    if (event.line == line && event.cycle >= after) events.push_back(event);
  return events;
}

std::string at_cycle(uint64_t cycle) { return cycle ? "@" + std::to_string(cycle) : std::string("never"); }

// first AXI atomic after the watch starts
struct AtomicWatch {
  uint64_t count_before = 0;
  uint64_t cycle = 0;
};

std::shared_ptr<AtomicWatch> watch_atomic(Tb& tb) {
  auto watch = std::make_shared<AtomicWatch>();
  watch->count_before = tb.mem.atomic_count;
  tb.hooks.push_back([&tb, watch] {
    if (!watch->cycle && tb.mem.atomic_count != watch->count_before) watch->cycle = tb.cycle - 1;
  });
  return watch;
}

// A set whose only way open to a victim holds the target line: the target is read tracked by the
// sharers, and every other way waits for a fill whose last beat memory holds back. The fillers read at
// system scope, so that a released filler leaves a frame without sharers.
struct PinnedSet {
  uint32_t set = 0;
  uint64_t target = 0;
  std::vector<uint64_t> fillers;
  std::vector<TrackerPtr> filler_reads;
};

bool pin_target(Tb& tb, PinnedSet& pin, uint32_t set, uint64_t target, const std::vector<int>& sharers,
                const char* name) {
  pin.set = set;
  pin.target = target;
  for (int sm : sharers)
    if (!expect_tracked(do_load(tb, sm, pin.target * kLineBytes), name)) return false;

  for (int way = 1; way < kCfg.ways; way++) {
    uint64_t line = tb.fresh_line(set);
    tb.mem.hold_reads(line);
    pin.fillers.push_back(line);
    pin.filler_reads.push_back(tracker());
    tb.l1[kFiller]->load(line * kLineBytes, kScopeSystem, handler_of(pin.filler_reads.back()));
  }
  bool held = tb.run_until(
      [&] {
        for (uint64_t line : pin.fillers)
          if (tb.mem.beats_left(line) != 1) return false;
        return true;
      },
      4000, "every other way of the set to wait for its fill");
  if (!held) return false;
  for (int sm : sharers)
    if (received_invalidation(tb, sm, pin.target)) {
      ERROR("%s: sm %d was invalidated of the target while the set filled, so the case was not reached", name, sm);
      return false;
    }
  return true;
}

void release_fillers(Tb& tb, PinnedSet& pin) {
  for (uint64_t line : pin.fillers) tb.mem.release_reads(line);
  tb.run_until([&] { return all_done(pin.filler_reads); }, 4000, "the fillers");
}

// each sm of the list received exactly one invalidation of the line since start, all under one job
int expect_one_job(Tb& tb, const std::vector<int>& sms, uint64_t line, uint64_t start, const char* name) {
  int job = -1;
  for (int sm : sms) {
    std::vector<L1::Event> events = invalidations_of(*tb.l1[sm], line, start);
    if (events.size() != 1) {
      ERROR("%s: sm %d received %zu invalidations of line %llx, expected one", name, sm, events.size(),
            (unsigned long long)line);
      continue;
    }
    if (job < 0) job = events.front().job;
    if (events.front().job != job)
      ERROR("%s: sm %d was invalidated under job %d, the other sms under job %d", name, sm, events.front().job, job);
  }
  return job;
}

void expect_none(Tb& tb, const std::vector<int>& sms, uint64_t line, uint64_t start, const char* name) {
  for (int sm : sms)
    if (!invalidations_of(*tb.l1[sm], line, start).empty())
      ERROR("%s: sm %d received an invalidation of line %llx, which it never held tracked", name, sm,
            (unsigned long long)line);
}

uint64_t last_ack(Tb& tb, const std::vector<int>& sms, uint64_t line, uint64_t start) {
  uint64_t last = 0;
  for (int sm : sms) last = std::max(last, tb.l1[sm]->ack_cycle(line, start));
  return last;
}

void expect_ok(const TrackerPtr& request, const char* name, const char* what) {
  if (!request->done)
    ERROR("%s: %s was never answered", name, what);
  else if (request->result.status != kStatusOk)
    ERROR("%s: %s got %s", name, what, status_name(request->result.status));
}

// the atomic's old value, from memory before the test, with only the named stores performed before it
void expect_old_word(const TrackerPtr& atomic, uint64_t expected, const char* name) {
  if (!atomic->done || atomic->result.status != kStatusOk) return;
  if (atomic->result.value != expected)
    ERROR("%s: the atomic returned %llx, the word held %llx", name, (unsigned long long)atomic->result.value,
          (unsigned long long)expected);
}

// a read of the word after everything has drained sees the atomic
void expect_atomic_applied(Tb& tb, uint64_t word, uint64_t old_word, uint64_t operand, const char* name) {
  Completion read = do_load(tb, kOther, word);
  uint64_t expected = RefModel::apply_atomic(kAmoAdd, 0, old_word, operand, 0);
  if (read.status == kStatusOk && sector_word(read.data, word) != expected)
    ERROR("%s: the word of the atomic reads %llx, expected %llx", name,
          (unsigned long long)sector_word(read.data, word), (unsigned long long)expected);
}

}  // namespace

// SMs 1 and 2 track L, and every other way of L's set waits for a fill, so SM 5's miss in the set evicts L.
// While SM 1 holds its acknowledge, SM 6 reads L again and one filler is released to give that read a
// frame, then SM 3 sends a system-scope atomic add to L.
BXW_TEST(removal_meets_eviction_job) {
  const char* name = "removal_meets_eviction_job";
  boot(tb);
  PinnedSet pin;
  if (!pin_target(tb, pin, 70, tb.fresh_line(70), {kSlow, kQuick}, name)) return;
  uint64_t l = pin.target;
  uint64_t word = atomic_word(l);
  uint64_t old_word = memory_word(tb.mem, word);
  Sector old_sector = memory_sector(tb.mem, l * kLineBytes);
  uint64_t operand = tb.rng.next() & 0xffffffffu;
  ack_delay(tb, kSlow, kLongHold);
  ack_delay(tb, kQuick, kShortHold);
  auto watch = watch_atomic(tb);

  // the miss that evicts l
  uint64_t start = tb.cycle;
  uint64_t n = tb.fresh_line(pin.set);
  auto miss = tracker();
  tb.l1[kMisser]->load(n * kLineBytes, kScopeGpu, handler_of(miss));
  if (!tb.run_until([&] { return received_invalidation(tb, kSlow, l, start); }, 1000, "the eviction of l")) return;

  // l read again, given a frame, then removed
  auto reread = tracker();
  tb.l1[kReader]->load(l * kLineBytes, kScopeGpu, handler_of(reread));
  tb.mem.release_reads(pin.fillers.front());
  tb.run(kGap);
  auto atomic = tracker();
  tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
  tb.run_until([&] { return miss->done && reread->done && atomic->done; }, 4 * kLongHold, "the three requests");
  release_fillers(tb, pin);

  uint64_t slow_receive = tb.l1[kSlow]->receive_cycle(l, start);
  uint64_t slow_ack = tb.l1[kSlow]->ack_cycle(l, start);
  uint64_t evicted = last_ack(tb, {kSlow, kQuick}, l, start);
  uint64_t l_fetch = tb.mem.first_ar(l, start);
  uint64_t n_fetch = tb.mem.first_ar(n, start);
  INFO("%s: sm %d invalidated @%llu and acknowledged @%llu, last acknowledge of the eviction @%llu, reread "
       "accepted @%llu and answered @%llu (%s), atomic accepted @%llu, AXI atomic %s, atomic answered @%llu, AR of "
       "l %s, AR of n %s",
       name, kSlow, (unsigned long long)slow_receive, (unsigned long long)slow_ack, (unsigned long long)evicted,
       (unsigned long long)reread->result.accept, (unsigned long long)reread->result.first_valid,
       reread->result.tracked ? "tracked" : "untracked", (unsigned long long)atomic->result.accept,
       at_cycle(watch->cycle).c_str(), (unsigned long long)atomic->result.first_valid, at_cycle(l_fetch).c_str(),
       at_cycle(n_fetch).c_str());
  expect_ok(miss, name, "the miss that evicts l");
  expect_ok(reread, name, "the second read of l");
  expect_ok(atomic, name, "the atomic");
  if (!miss->done || !reread->done || !atomic->done) return;

  // the case was reached: reread and atomic arrived while the eviction of l waited for sm 1
  if (reread->result.accept >= slow_ack || atomic->result.accept >= slow_ack)
    ERROR("%s: the reread @%llu or the atomic @%llu was accepted after sm %d acknowledged the eviction @%llu, so "
          "the case under test was not reached",
          name, (unsigned long long)reread->result.accept, (unsigned long long)atomic->result.accept, kSlow,
          (unsigned long long)slow_ack);
  if (slow_ack < slow_receive + kLongHold)
    ERROR("%s: sm %d acknowledged @%llu, before its hold of %d cycles", name, kSlow, (unsigned long long)slow_ack,
          kLongHold);

  // one eviction job for the two sharers, and the frame and the line waited for it
  expect_one_job(tb, {kSlow, kQuick}, l, start, name);
  expect_none(tb, {kWriter, kRequester, kFiller, kMisser, kOther}, l, start, name);
  if (!n_fetch || n_fetch <= evicted)
    ERROR("%s: n, which took l's frame, was fetched %s, before the eviction's last acknowledge @%llu", name,
          at_cycle(n_fetch).c_str(), (unsigned long long)evicted);
  if (l_fetch && l_fetch <= evicted)
    ERROR("%s: l was fetched @%llu, before the eviction's last acknowledge @%llu", name, (unsigned long long)l_fetch,
          (unsigned long long)evicted);
  if (reread->result.first_valid <= evicted)
    ERROR("%s: the reread of l was answered @%llu, before the eviction's last acknowledge @%llu", name,
          (unsigned long long)reread->result.first_valid, (unsigned long long)evicted);

  // the atomic went to memory once, and the reread saw l from before or after it
  if (tb.mem.atomic_count != watch->count_before + 1)
    ERROR("%s: %llu AXI atomics, expected one", name, (unsigned long long)(tb.mem.atomic_count - watch->count_before));
  if (atomic->result.first_valid <= evicted)
    ERROR("%s: the atomic was answered @%llu, before the eviction's last acknowledge @%llu", name,
          (unsigned long long)atomic->result.first_valid, (unsigned long long)evicted);
  if (!same_bytes(reread->result.data, old_sector))
    ERROR("%s: the reread of sector 0 of l does not return the bytes in memory", name);
  std::vector<L1::Event> reader_events = invalidations_of(*tb.l1[kReader], l, start);
  if (reader_events.size() > 1 || (!reread->result.tracked && !reader_events.empty()))
    ERROR("%s: sm %d received %zu invalidations of l after a %s read", name, kReader, reader_events.size(),
          reread->result.tracked ? "tracked" : "untracked");
  expect_old_word(atomic, old_word, name);
  tb.hooks.pop_back();

  tb.drain();
  expect_atomic_applied(tb, word, old_word, operand, name);
  std::vector<uint64_t> lines = pin.fillers;
  lines.push_back(l);
  lines.push_back(n);
  finish(tb, lines);
}

// The same pinned set, with SM 5's evicting miss and SM 3's system-scope atomic to L presented at offsets of
// -4 to +6 cycles from each other, so that the removal and the eviction meet in the tag pipeline in both
// orders.
BXW_TEST(removal_eviction_race) {
  const char* name = "removal_eviction_race";
  boot(tb);
  ack_delay(tb, kSlow, kRaceHold);
  ack_delay(tb, kQuick, kShortHold);
  std::vector<uint64_t> lines;
  int evictions_first = 0;
  int removals_first = 0;
  int together = 0;
  for (int offset = -4; offset <= 6; offset++) {
    PinnedSet pin;
    uint32_t set = 80 + static_cast<uint32_t>(offset + 4);
    if (!pin_target(tb, pin, set, tb.fresh_line(set), {kSlow, kQuick, kWriter}, name)) return;
    uint64_t l = pin.target;
    uint64_t n = tb.fresh_line(pin.set);
    uint64_t word = atomic_word(l);
    uint64_t old_word = memory_word(tb.mem, word);
    uint64_t operand = tb.rng.next() & 0xffffffffu;
    auto watch = watch_atomic(tb);

    uint64_t start = tb.cycle;
    uint64_t base = tb.cycle + 4;
    auto miss = tracker();
    auto atomic = tracker();
    tb.at(base + static_cast<uint64_t>(offset < 0 ? -offset : 0),
          [&tb, n, miss] { tb.l1[kMisser]->load(n * kLineBytes, kScopeGpu, handler_of(miss)); });
    tb.at(base + static_cast<uint64_t>(offset > 0 ? offset : 0), [&tb, word, operand, atomic] {
      tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
    });
    tb.run_until([&] { return miss->done && atomic->done; }, 8 * kRaceHold, "the miss and the atomic");
    std::string round = std::string(name) + " offset " + std::to_string(offset);
    expect_ok(miss, round.c_str(), "the miss");
    expect_ok(atomic, round.c_str(), "the atomic");
    if (!miss->done || !atomic->done) {
      release_fillers(tb, pin);
      return;
    }

    // both sharers and the writer lose l once, in one job, whichever request removed it
    uint64_t released = last_ack(tb, {kSlow, kQuick, kWriter}, l, start);
    uint64_t slow_receive = tb.l1[kSlow]->receive_cycle(l, start);
    uint64_t slow_ack = tb.l1[kSlow]->ack_cycle(l, start);
    uint64_t n_fetch = tb.mem.first_ar(n, start);
    bool removal_first = atomic->result.accept < miss->result.accept;
    if (removal_first)
      removals_first++;
    else if (miss->result.accept < atomic->result.accept)
      evictions_first++;
    else
      together++;
    INFO("%s: miss accepted @%llu, atomic @%llu, sm %d invalidated @%llu and acknowledged @%llu, AXI atomic %s, "
         "answered @%llu, AR of n %s",
         round.c_str(), (unsigned long long)miss->result.accept, (unsigned long long)atomic->result.accept, kSlow,
         (unsigned long long)slow_receive, (unsigned long long)slow_ack, at_cycle(watch->cycle).c_str(),
         (unsigned long long)atomic->result.first_valid, at_cycle(n_fetch).c_str());
    expect_one_job(tb, {kSlow, kQuick, kWriter}, l, start, round.c_str());
    expect_none(tb, {kRequester, kFiller, kMisser, kReader, kOther}, l, start, round.c_str());
    if (!slow_receive || slow_receive > std::max(miss->result.accept, atomic->result.accept) + 100)
      ERROR("%s: sm %d was invalidated %s, not soon after both requests, so the case was not reached", round.c_str(),
            kSlow, at_cycle(slow_receive).c_str());

    // An eviction that went first keeps l's frame for n until l's last acknowledge. After a removal that went
    // first, n's frame is checked by eviction_meets_removal_job. A removal that went first holds the AXI atomic
    // until its own acknowledges, which are l's.
    if (!removal_first && (!n_fetch || n_fetch <= released))
      ERROR("%s: n was fetched %s, before l's last acknowledge @%llu", round.c_str(), at_cycle(n_fetch).c_str(),
            (unsigned long long)released);
    if (removal_first && (!watch->cycle || watch->cycle <= released))
      ERROR("%s: the AXI atomic was sent %s, before the removal's last acknowledge @%llu", round.c_str(),
            at_cycle(watch->cycle).c_str(), (unsigned long long)released);
    if (tb.mem.atomic_count != watch->count_before + 1)
      ERROR("%s: %llu AXI atomics, expected one", round.c_str(),
            (unsigned long long)(tb.mem.atomic_count - watch->count_before));
    expect_old_word(atomic, old_word, round.c_str());
    tb.hooks.pop_back();

    release_fillers(tb, pin);
    tb.drain();
    expect_atomic_applied(tb, word, old_word, operand, round.c_str());
    lines.insert(lines.end(), pin.fillers.begin(), pin.fillers.end());
    lines.push_back(l);
    lines.push_back(n);
  }
  INFO("%s: the eviction went first in %d rounds, the removal in %d, and both were accepted together in %d", name,
       evictions_first, removals_first, together);
  if (!evictions_first || !removals_first)
    ERROR("%s: the offsets never put the %s first, so one order was not reached", name,
          evictions_first ? "removal" : "eviction");
  finish(tb, lines);
}

// SM 0 writes V, SMs 1, 2 and 0 read it tracked, and every other way of V's set waits for a fill. SM 3's
// system-scope atomic removes V while SM 1 holds its acknowledge, and SM 5's miss in the set then has only
// V's frame to take.
BXW_TEST(eviction_meets_removal_job) {
  const char* name = "eviction_meets_removal_job";
  boot(tb);
  constexpr uint32_t kSet = 90;
  Sector stored = random_sector(tb.rng);
  PinnedSet pin;

  // v is dirty before the sharers read it, so the removal writes it back
  uint64_t v = tb.fresh_line(kSet);
  Completion store = do_store(tb, kWriter, v * kLineBytes, kFullMask, stored);
  if (store.status != kStatusOk) ERROR("%s: the store to v got %s", name, status_name(store.status));
  if (!pin_target(tb, pin, kSet, v, {kSlow, kQuick, kWriter}, name)) return;

  uint64_t word = atomic_word(v);
  uint64_t old_word = memory_word(tb.mem, word);
  uint64_t operand = tb.rng.next() & 0xffffffffu;
  ack_delay(tb, kSlow, kLongHold);
  ack_delay(tb, kQuick, kShortHold);
  auto watch = watch_atomic(tb);

  // the removal, then the miss while sm 1 holds its acknowledge
  uint64_t start = tb.cycle;
  auto atomic = tracker();
  tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
  if (!tb.run_until([&] { return received_invalidation(tb, kSlow, v, start); }, 1000, "the removal of v")) return;
  tb.run(kGap);
  uint64_t n = tb.fresh_line(pin.set);
  auto miss = tracker();
  tb.l1[kMisser]->load(n * kLineBytes, kScopeGpu, handler_of(miss));
  tb.run_until([&] { return miss->done && atomic->done; }, 4 * kLongHold, "the atomic and the miss");
  release_fillers(tb, pin);

  uint64_t slow_ack = tb.l1[kSlow]->ack_cycle(v, start);
  uint64_t released = last_ack(tb, {kSlow, kQuick, kWriter}, v, start);
  uint64_t n_fetch = tb.mem.first_ar(n, start);
  INFO("%s: atomic accepted @%llu, miss accepted @%llu, sm %d acknowledged @%llu, last acknowledge of v @%llu, AXI "
       "atomic %s, atomic answered @%llu, AR of n %s, miss answered @%llu",
       name, (unsigned long long)atomic->result.accept, (unsigned long long)miss->result.accept, kSlow,
       (unsigned long long)slow_ack, (unsigned long long)released, at_cycle(watch->cycle).c_str(),
       (unsigned long long)atomic->result.first_valid, at_cycle(n_fetch).c_str(),
       (unsigned long long)miss->result.first_valid);
  expect_ok(atomic, name, "the atomic");
  expect_ok(miss, name, "the miss");
  if (!miss->done || !atomic->done) return;

  // the case was reached: the miss arrived while the removal waited for sm 1
  if (!slow_ack || miss->result.accept >= slow_ack)
    ERROR("%s: the miss was accepted @%llu, after sm %d acknowledged the removal %s, so the case under test was not "
          "reached",
          name, (unsigned long long)miss->result.accept, kSlow, at_cycle(slow_ack).c_str());
  expect_one_job(tb, {kSlow, kQuick, kWriter}, v, start, name);
  expect_none(tb, {kRequester, kFiller, kMisser, kReader, kOther}, v, start, name);

  // Every other way waits for its fill, so n can only take v's frame. The invariant that no frame is refilled
  // until every invalidation of its previous line is acknowledged (design document, Invariants) then holds n's
  // fill until v's last acknowledge.
  uint64_t n_refill = tb.mem.last_beat(n, start);
  if (!n_refill || n_refill <= released || miss->result.first_valid <= released)
    ERROR("%s: n was fetched %s, refilled v's frame %s and answered @%llu, before v's last acknowledge @%llu", name,
          at_cycle(n_fetch).c_str(), at_cycle(n_refill).c_str(), (unsigned long long)miss->result.first_valid,
          (unsigned long long)released);
  if (!watch->cycle || watch->cycle <= released)
    ERROR("%s: the AXI atomic was sent %s, before v's last acknowledge @%llu", name, at_cycle(watch->cycle).c_str(),
          (unsigned long long)released);
  if (atomic->result.first_valid <= released)
    ERROR("%s: the atomic was answered @%llu, before v's last acknowledge @%llu", name,
          (unsigned long long)atomic->result.first_valid, (unsigned long long)released);
  if (tb.mem.atomic_count != watch->count_before + 1)
    ERROR("%s: %llu AXI atomics, expected one", name, (unsigned long long)(tb.mem.atomic_count - watch->count_before));
  if (!same_bytes(memory_sector(tb.mem, v * kLineBytes), stored))
    ERROR("%s: sector 0 of v was not written back", name);
  expect_old_word(atomic, old_word, name);
  Completion refetched = do_load(tb, kOther, n * kLineBytes);
  if (refetched.status == kStatusOk && !same_bytes(refetched.data, memory_sector(tb.mem, n * kLineBytes)))
    ERROR("%s: n does not read the bytes in memory", name);
  tb.hooks.pop_back();

  tb.drain();
  expect_atomic_applied(tb, word, old_word, operand, name);
  std::vector<uint64_t> lines = pin.fillers;
  lines.push_back(v);
  lines.push_back(n);
  finish(tb, lines);
}

// SMs 1, 2 and 0 track L in a pinned set. SM 0 stores to L at offsets of -4 to +6 cycles from SM 5's miss that
// evicts it, and in a last round long after the eviction, when the store misses and one filler is released
// to give it a frame.
BXW_TEST(store_meets_eviction_job) {
  const char* name = "store_meets_eviction_job";
  boot(tb);
  ack_delay(tb, kSlow, kRaceHold);
  ack_delay(tb, kQuick, kShortHold);
  std::vector<uint64_t> lines;
  constexpr int kLate = 100;
  std::vector<int> offsets;
  for (int offset = -4; offset <= 6; offset++) offsets.push_back(offset);
  offsets.push_back(kLate);
  for (int offset : offsets) {
    PinnedSet pin;
    uint32_t set = 100 + static_cast<uint32_t>(offsets.size()) + static_cast<uint32_t>(offset + 4);
    if (!pin_target(tb, pin, set, tb.fresh_line(set), {kSlow, kQuick, kWriter}, name)) return;
    uint64_t l = pin.target;
    uint64_t n = tb.fresh_line(pin.set);
    Sector data = random_sector(tb.rng);

    uint64_t start = tb.cycle;
    uint64_t base = tb.cycle + 4;
    auto miss = tracker();
    auto store = tracker();
    tb.at(base + static_cast<uint64_t>(offset < 0 ? -offset : 0),
          [&tb, n, miss] { tb.l1[kMisser]->load(n * kLineBytes, kScopeGpu, handler_of(miss)); });
    tb.at(base + static_cast<uint64_t>(offset > 0 ? offset : 0), [&tb, l, data, store] {
      tb.l1[kWriter]->store(l * kLineBytes, kFullMask, data, kScopeGpu, handler_of(store));
    });
    if (offset == kLate) {
      tb.run(static_cast<uint64_t>(offset) + 10);
      tb.mem.release_reads(pin.fillers.front());
    }
    tb.run_until([&] { return miss->done && store->done; }, 8 * kRaceHold, "the miss and the store");
    std::string round = std::string(name) + " offset " + std::to_string(offset);
    expect_ok(miss, round.c_str(), "the miss");
    expect_ok(store, round.c_str(), "the store");
    if (!miss->done || !store->done) {
      release_fillers(tb, pin);
      return;
    }

    uint64_t released = last_ack(tb, {kSlow, kQuick}, l, start);
    uint64_t slow_ack = tb.l1[kSlow]->ack_cycle(l, start);
    uint64_t n_fetch = tb.mem.first_ar(n, start);
    uint64_t l_fetch = tb.mem.first_ar(l, start);
    INFO("%s: miss accepted @%llu, store accepted @%llu and answered @%llu, sm %d acknowledged @%llu, AR of l %s, "
         "AR of n %s",
         round.c_str(), (unsigned long long)miss->result.accept, (unsigned long long)store->result.accept,
         (unsigned long long)store->result.first_valid, kSlow, (unsigned long long)slow_ack,
         at_cycle(l_fetch).c_str(), at_cycle(n_fetch).c_str());

    // every sharer loses l once, the writer included, whichever request went first
    expect_one_job(tb, {kSlow, kQuick}, l, start, round.c_str());
    if (invalidations_of(*tb.l1[kWriter], l, start).size() != 1)
      ERROR("%s: sm %d received %zu invalidations of l, expected one", round.c_str(), kWriter,
            invalidations_of(*tb.l1[kWriter], l, start).size());
    expect_none(tb, {kRequester, kFiller, kMisser, kReader, kOther}, l, start, round.c_str());
    if (!slow_ack || store->result.accept >= slow_ack)
      ERROR("%s: the store was accepted @%llu, after sm %d acknowledged %s, so the case was not reached",
            round.c_str(), (unsigned long long)store->result.accept, kSlow, at_cycle(slow_ack).c_str());

    // the store waits for the other sharers; n and any refetch of l wait for the eviction
    if (store->result.first_valid <= released)
      ERROR("%s: the store was answered @%llu, before l's last acknowledge @%llu", round.c_str(),
            (unsigned long long)store->result.first_valid, (unsigned long long)released);
    if (!n_fetch || n_fetch <= released)
      ERROR("%s: n was fetched %s, before l's last acknowledge @%llu", round.c_str(), at_cycle(n_fetch).c_str(),
            (unsigned long long)released);
    if (l_fetch && l_fetch <= released)
      ERROR("%s: l was fetched @%llu, before its last acknowledge @%llu", round.c_str(), (unsigned long long)l_fetch,
            (unsigned long long)released);

    release_fillers(tb, pin);
    tb.drain();
    Completion read = do_load(tb, kOther, l * kLineBytes);
    if (read.status == kStatusOk && !same_bytes(read.data, data))
      ERROR("%s: sector 0 of l does not hold the store", round.c_str());
    lines.insert(lines.end(), pin.fillers.begin(), pin.fillers.end());
    lines.push_back(l);
    lines.push_back(n);
  }
  finish(tb, lines);
}

// SMs 1, 2 and 0 track L. SM 0's store opens L's job, which waits for SM 1, and the stores of SMs 4 and 7 to
// other sectors of L merge into it. SM 3's system-scope atomic then removes L. In the second round SM 3's
// atomic follows SM 0's store at once, so that its removal adds SM 0 to the job, and the stores of SMs 4 and 7
// arrive while it waits.
BXW_TEST(removal_among_merged_stores) {
  const char* name = "removal_among_merged_stores";
  boot(tb);
  ack_delay(tb, kSlow, kLongHold);
  ack_delay(tb, kQuick, kShortHold);
  std::vector<uint64_t> lines;
  for (int round_index = 0; round_index < 2; round_index++) {
    bool removal_early = round_index == 1;
    std::string round = std::string(name) + (removal_early ? " early removal" : " late removal");
    uint64_t l = tb.fresh_line(120 + static_cast<uint32_t>(round_index));
    for (int sm : {kSlow, kQuick, kWriter})
      if (!expect_tracked(do_load(tb, sm, l * kLineBytes), round.c_str())) return;
    uint64_t word = atomic_word(l);
    uint64_t old_word = memory_word(tb.mem, word);
    uint64_t operand = tb.rng.next() & 0xffffffffu;
    Sector data[3] = {random_sector(tb.rng), random_sector(tb.rng), random_sector(tb.rng)};
    const int writers[3] = {kWriter, kFiller, kOther};
    auto watch = watch_atomic(tb);

    uint64_t start = tb.cycle;
    std::vector<TrackerPtr> stores;
    for (int i = 0; i < 3; i++) stores.push_back(tracker());
    auto atomic = tracker();
    auto send_store = [&](int i) {
      tb.l1[writers[i]]->store(sector_addr(l, i), kFullMask, data[i], kScopeGpu, handler_of(stores[i]));
    };
    auto send_atomic = [&] {
      tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
    };
    send_store(0);
    if (!tb.run_until([&] { return received_invalidation(tb, kSlow, l, start); }, 1000, "the store job of l"))
      return;
    if (removal_early) {
      send_atomic();
      tb.run(kGap);
      send_store(1);
      send_store(2);
    } else {
      send_store(1);
      tb.run(5);
      send_store(2);
      tb.run(kGap);
      send_atomic();
    }
    std::vector<TrackerPtr> all = stores;
    all.push_back(atomic);
    tb.run_until([&] { return all_done(all); }, 4 * kLongHold, "the stores and the atomic");

    uint64_t slow_ack = tb.l1[kSlow]->ack_cycle(l, start);
    uint64_t released = last_ack(tb, {kSlow, kQuick, kWriter}, l, start);
    std::string answers;
    for (const TrackerPtr& store : stores)
      answers += " @" + std::to_string(store->result.accept) + "/@" + std::to_string(store->result.first_valid);
    INFO("%s: stores accepted/answered%s, atomic accepted @%llu, AXI atomic %s, answered @%llu, sm %d acknowledged "
         "@%llu, last acknowledge of l @%llu",
         round.c_str(), answers.c_str(), (unsigned long long)atomic->result.accept, at_cycle(watch->cycle).c_str(),
         (unsigned long long)atomic->result.first_valid, kSlow, (unsigned long long)slow_ack,
         (unsigned long long)released);
    for (int i = 0; i < 3; i++) expect_ok(stores[i], round.c_str(), ("the store of sm " + std::to_string(writers[i])).c_str());
    expect_ok(atomic, round.c_str(), "the atomic");
    if (!all_done(all)) return;

    // the case was reached: the atomic arrived while the store job waited for sm 1
    if (!slow_ack || atomic->result.accept >= slow_ack)
      ERROR("%s: the atomic was accepted @%llu, after sm %d acknowledged %s, so the case was not reached",
            round.c_str(), (unsigned long long)atomic->result.accept, kSlow, at_cycle(slow_ack).c_str());
    if (!removal_early && (stores[1]->result.accept >= slow_ack || stores[2]->result.accept >= slow_ack))
      ERROR("%s: a later store was accepted after sm %d acknowledged, so it did not meet the live job", round.c_str(),
            kSlow);

    // one job for every sharer, and nothing answered before its acknowledges
    expect_one_job(tb, {kSlow, kQuick, kWriter}, l, start, round.c_str());
    expect_none(tb, {kRequester, kMisser, kReader}, l, start, round.c_str());
    for (int i = 0; i < 3; i++)
      if (stores[i]->result.first_valid <= slow_ack)
        ERROR("%s: the store of sm %d was answered @%llu, before sm %d acknowledged @%llu", round.c_str(), writers[i],
              (unsigned long long)stores[i]->result.first_valid, kSlow, (unsigned long long)slow_ack);
    if (atomic->result.first_valid <= released || !watch->cycle || watch->cycle <= released)
      ERROR("%s: the atomic went to memory %s and was answered @%llu, before l's last acknowledge @%llu",
            round.c_str(), at_cycle(watch->cycle).c_str(), (unsigned long long)atomic->result.first_valid,
            (unsigned long long)released);
    if (tb.mem.atomic_count != watch->count_before + 1)
      ERROR("%s: %llu AXI atomics, expected one", round.c_str(),
            (unsigned long long)(tb.mem.atomic_count - watch->count_before));
    expect_old_word(atomic, old_word, round.c_str());
    tb.hooks.pop_back();

    // the sectors keep the stores whichever order they took against the removal
    tb.drain();
    for (int i = 0; i < 3; i++) {
      Completion read = do_load(tb, kMisser, sector_addr(l, i));
      if (read.status == kStatusOk && !same_bytes(read.data, data[i]))
        ERROR("%s: sector %d of l does not hold the store of sm %d", round.c_str(), i, writers[i]);
    }
    expect_atomic_applied(tb, word, old_word, operand, round.c_str());
    lines.push_back(l);
  }
  finish(tb, lines);
}

// BUDGET 1. SMs 1, 2 and 0 track L in a pinned set, and SM 0 spends its token before it stores to L, so that
// it stays a sharer of L beside the job of its store. SM 5's evicting miss, SM 3's system-scope atomic, or the
// atomic and 20 cycles later the miss, then need SM 0's invalidation, which must wait for the next window.
BXW_TEST(merge_waits_for_budget) {
  const char* name = "merge_waits_for_budget";
  constexpr uint32_t kWindow = 3000;
  constexpr uint32_t kResetBudget = 256;
  enum Round { kEviction, kRemoval, kBoth };
  boot(tb);
  ack_delay(tb, kSlow, kRaceHold);
  ack_delay(tb, kQuick, kShortHold);
  std::vector<uint64_t> lines;
  for (Round kind : {kEviction, kRemoval, kBoth}) {
    std::string round = std::string(name) + (kind == kEviction ? " eviction" : kind == kRemoval ? " removal" : " both");

    // sm 0 out of tokens, with a pinned set to follow that the drain of spend_token cannot wait for
    uint64_t window_start = throttle(tb, 1, kWindow);
    if (!spend_token(tb, kWriter, kOther, 150 + static_cast<uint32_t>(kind), round.c_str())) return;
    uint64_t next_window = window_start + kWindow;
    PinnedSet pin;
    uint32_t set = 140 + static_cast<uint32_t>(kind);
    if (!pin_target(tb, pin, set, tb.fresh_line(set), {kSlow, kQuick, kWriter}, round.c_str())) return;
    uint64_t l = pin.target;
    uint64_t n = tb.fresh_line(set);
    uint64_t word = atomic_word(l);
    uint64_t old_word = memory_word(tb.mem, word);
    uint64_t operand = tb.rng.next() & 0xffffffffu;
    Sector data = random_sector(tb.rng);
    bool with_miss = kind != kRemoval;
    bool with_atomic = kind != kEviction;

    // sm 0's store opens l's job and leaves it a sharer
    auto watch = watch_atomic(tb);
    uint64_t start = tb.cycle;
    auto store = tracker();
    tb.l1[kWriter]->store(l * kLineBytes, kFullMask, data, kScopeGpu, handler_of(store));
    if (!tb.run_until([&] { return received_invalidation(tb, kSlow, l, start); }, 1000, "the store job of l")) return;
    tb.run(kGap);
    auto atomic = tracker();
    auto miss = tracker();
    if (with_atomic) tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
    if (kind == kBoth) tb.run(kGap);
    if (with_miss) tb.l1[kMisser]->load(n * kLineBytes, kScopeGpu, handler_of(miss));
    std::vector<TrackerPtr> all = {store};
    if (with_atomic) all.push_back(atomic);
    if (with_miss) all.push_back(miss);
    tb.run_until([&] { return all_done(all); }, 3 * kWindow, "the store, the atomic and the miss");

    uint64_t writer_receive = tb.l1[kWriter]->receive_cycle(l, start);
    uint64_t released = last_ack(tb, {kSlow, kQuick, kWriter}, l, start);
    uint64_t quick_ack = last_ack(tb, {kSlow, kQuick}, l, start);
    uint64_t n_fetch = with_miss ? tb.mem.first_ar(n, start) : 0;
    INFO("%s: next window @%llu, store answered @%llu, atomic accepted @%llu and sent %s, miss accepted @%llu and "
         "fetched %s, sm %d invalidated %s, last acknowledge of l @%llu",
         round.c_str(), (unsigned long long)next_window, (unsigned long long)store->result.first_valid,
         (unsigned long long)atomic->result.accept, at_cycle(watch->cycle).c_str(),
         (unsigned long long)miss->result.accept, at_cycle(n_fetch).c_str(), kWriter,
         at_cycle(writer_receive).c_str(), (unsigned long long)released);
    expect_ok(store, round.c_str(), "the store");
    if (with_atomic) expect_ok(atomic, round.c_str(), "the atomic");
    if (with_miss) expect_ok(miss, round.c_str(), "the miss");
    if (!all_done(all)) return;

    // the case was reached: sm 0 was needed while out of tokens, and was sent its invalidation in the next window
    uint64_t last_request = std::max(with_atomic ? atomic->result.accept : 0, with_miss ? miss->result.accept : 0);
    if (last_request >= next_window)
      ERROR("%s: the requests that need sm %d were accepted up to @%llu, not before the next window @%llu, so the "
            "case was not reached",
            round.c_str(), kWriter, (unsigned long long)last_request, (unsigned long long)next_window);
    if (!writer_receive || writer_receive < next_window)
      ERROR("%s: sm %d, out of tokens, was invalidated %s, before the next window @%llu", round.c_str(), kWriter,
            at_cycle(writer_receive).c_str(), (unsigned long long)next_window);
    expect_one_job(tb, {kSlow, kQuick, kWriter}, l, start, round.c_str());
    expect_none(tb, {kRequester, kFiller, kMisser, kReader}, l, start, round.c_str());

    // answers and fetches after the acknowledges they wait for
    if (store->result.first_valid <= quick_ack)
      ERROR("%s: the store was answered @%llu, before sms %d and %d acknowledged @%llu", round.c_str(),
            (unsigned long long)store->result.first_valid, kSlow, kQuick, (unsigned long long)quick_ack);
    // with the atomic ahead of it, the miss may take the frame that the removal cleared, which
    // eviction_meets_removal_job checks
    if (kind == kEviction && (!n_fetch || n_fetch <= released))
      ERROR("%s: n was fetched %s, before l's last acknowledge @%llu", round.c_str(), at_cycle(n_fetch).c_str(),
            (unsigned long long)released);
    if (with_atomic) {
      if (!watch->cycle || watch->cycle <= released || atomic->result.first_valid <= released)
        ERROR("%s: the atomic went to memory %s and was answered @%llu, before l's last acknowledge @%llu",
              round.c_str(), at_cycle(watch->cycle).c_str(), (unsigned long long)atomic->result.first_valid,
              (unsigned long long)released);
      expect_old_word(atomic, old_word, round.c_str());
    }
    tb.hooks.pop_back();

    release_fillers(tb, pin);
    tb.drain();
    Completion read = do_load(tb, kReader, l * kLineBytes);
    if (read.status == kStatusOk && !same_bytes(read.data, data))
      ERROR("%s: sector 0 of l does not hold the store", round.c_str());
    if (with_atomic) expect_atomic_applied(tb, word, old_word, operand, round.c_str());
    lines.insert(lines.end(), pin.fillers.begin(), pin.fillers.end());
    lines.push_back(l);
    lines.push_back(n);
  }
  write_budget_register(tb, reg::kBudget, kResetBudget);
  write_budget_register(tb, reg::kWindow, kResetBudget);
  finish(tb, lines);
}

// SMs 1, 2 and 0 track L. SM 7's store to sector 1 and SM 3's system-scope atomic on sector 3 are presented
// from 4 cycles apart in one order to 6 in the other, first on a line without a job and then while SM 0's
// store to sector 0 holds L's job on SM 1, so that the removal meets a store create or a store merge in the
// tag pipeline.
BXW_TEST(removal_store_race) {
  const char* name = "removal_store_race";
  boot(tb);
  ack_delay(tb, kSlow, kRaceHold);
  ack_delay(tb, kQuick, kShortHold);
  std::vector<uint64_t> lines;
  uint32_t set = 160;
  int removals_first = 0;
  int stores_first = 0;
  for (bool with_job : {false, true}) {
    for (int offset = -4; offset <= 6; offset++) {
      std::string round = std::string(name) + (with_job ? " job" : " no job") + " offset " + std::to_string(offset);
      uint64_t l = tb.fresh_line(set++);
      for (int sm : {kSlow, kQuick, kWriter})
        if (!expect_tracked(do_load(tb, sm, l * kLineBytes), round.c_str())) return;
      uint64_t word = atomic_word(l);
      uint64_t old_word = memory_word(tb.mem, word);
      uint64_t operand = tb.rng.next() & 0xffffffffu;
      Sector first_data = random_sector(tb.rng);
      Sector data = random_sector(tb.rng);
      auto watch = watch_atomic(tb);

      uint64_t start = tb.cycle;
      auto first_store = tracker();
      if (with_job) {
        tb.l1[kWriter]->store(l * kLineBytes, kFullMask, first_data, kScopeGpu, handler_of(first_store));
        if (!tb.run_until([&] { return received_invalidation(tb, kSlow, l, start); }, 1000, "the store job of l"))
          return;
      }
      uint64_t base = tb.cycle + 4;
      auto store = tracker();
      auto atomic = tracker();
      tb.at(base + static_cast<uint64_t>(offset < 0 ? -offset : 0), [&tb, l, data, store] {
        tb.l1[kOther]->store(sector_addr(l, 1), kFullMask, data, kScopeGpu, handler_of(store));
      });
      tb.at(base + static_cast<uint64_t>(offset > 0 ? offset : 0), [&tb, word, operand, atomic] {
        tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
      });
      std::vector<TrackerPtr> all = {store, atomic};
      if (with_job) all.push_back(first_store);
      tb.run_until([&] { return all_done(all); }, 8 * kRaceHold, "the stores and the atomic");
      for (const TrackerPtr& request : all) expect_ok(request, round.c_str(), "a request of the round");
      if (!all_done(all)) return;

      uint64_t released = last_ack(tb, {kSlow, kQuick, kWriter}, l, start);
      uint64_t slow_ack = tb.l1[kSlow]->ack_cycle(l, start);
      bool removal_first = atomic->result.accept < store->result.accept;
      removals_first += removal_first;
      stores_first += store->result.accept < atomic->result.accept;
      INFO("%s: store accepted @%llu and answered @%llu, atomic accepted @%llu, sent %s and answered @%llu, sm %d "
           "acknowledged @%llu, last acknowledge of l @%llu",
           round.c_str(), (unsigned long long)store->result.accept, (unsigned long long)store->result.first_valid,
           (unsigned long long)atomic->result.accept, at_cycle(watch->cycle).c_str(),
           (unsigned long long)atomic->result.first_valid, kSlow, (unsigned long long)slow_ack,
           (unsigned long long)released);

      // one job for the three sharers whatever the order, and every answer after the acknowledges it needs
      expect_one_job(tb, {kSlow, kQuick, kWriter}, l, start, round.c_str());
      expect_none(tb, {kRequester, kFiller, kMisser, kReader, kOther}, l, start, round.c_str());
      if (!slow_ack || std::max(store->result.accept, atomic->result.accept) >= slow_ack)
        ERROR("%s: a request was accepted after sm %d acknowledged %s, so the case was not reached", round.c_str(),
              kSlow, at_cycle(slow_ack).c_str());
      if (store->result.first_valid <= slow_ack || (with_job && first_store->result.first_valid <= slow_ack))
        ERROR("%s: a store was answered before sm %d acknowledged @%llu", round.c_str(), kSlow,
              (unsigned long long)slow_ack);
      if (!watch->cycle || watch->cycle <= released || atomic->result.first_valid <= released)
        ERROR("%s: the atomic went to memory %s and was answered @%llu, before l's last acknowledge @%llu",
              round.c_str(), at_cycle(watch->cycle).c_str(), (unsigned long long)atomic->result.first_valid,
              (unsigned long long)released);
      if (tb.mem.atomic_count != watch->count_before + 1)
        ERROR("%s: %llu AXI atomics, expected one", round.c_str(),
              (unsigned long long)(tb.mem.atomic_count - watch->count_before));
      expect_old_word(atomic, old_word, round.c_str());
      tb.hooks.pop_back();

      tb.drain();
      Completion read = do_load(tb, kMisser, sector_addr(l, 1));
      if (read.status == kStatusOk && !same_bytes(read.data, data))
        ERROR("%s: sector 1 of l does not hold sm %d's store", round.c_str(), kOther);
      if (with_job) {
        Completion first = do_load(tb, kMisser, l * kLineBytes);
        if (first.status == kStatusOk && !same_bytes(first.data, first_data))
          ERROR("%s: sector 0 of l does not hold sm %d's store", round.c_str(), kWriter);
      }
      expect_atomic_applied(tb, word, old_word, operand, round.c_str());
      lines.push_back(l);
    }
  }
  INFO("%s: the removal was accepted first in %d rounds and the store in %d", name, removals_first, stores_first);
  if (!removals_first || !stores_first)
    ERROR("%s: the offsets never put the %s first, so one order was not reached", name,
          removals_first ? "store" : "removal");
  finish(tb, lines);
}
