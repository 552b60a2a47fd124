#include <algorithm>
#include <array>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"

BXW_TEST(model_ce1_writer_own_copy) {
  boot(tb);
  const char* name = "ce1";
  uint32_t set = 210 % kCfg.sets;
  uint64_t x = tb.fresh_line(set);
  uint64_t addr = x * kLineBytes;
  for (auto& cache : tb.l1) cache->settings.caching = true;

  // sm0 and sm1 hold x tracked
  bool tracked = expect_tracked(do_load(tb, 0, addr), name);
  tracked = expect_tracked(do_load(tb, 1, addr), name) && tracked;
  tb.drain();

  // sm0 acknowledges late, sm1 later still, so both jobs are live together
  ack_delay(tb, 0, 1500);
  ack_delay(tb, 1, 3000);
  Sector data = random_sector(tb.rng);
  auto store = tracker();
  tb.l1[1]->store(addr, 0xffffffffu, data, kScopeGpu, handler_of(store));
  tb.run_until([&] { return received_invalidation(tb, 0, x) || store->done; }, 3000,
               "the invalidation of sm0's copy");

  // misses in the set evict x, which invalidates sm1's own copy
  for (int i = 0; i < 3 * kCfg.ways; i++) tb.l1[i % 2 ? 0 : 2 + i % (kCfg.num_sm - 2)]->load(tb.fresh_line(set) * kLineBytes);
  tb.run_until([&] { return received_invalidation(tb, 1, x); }, 3000, "the eviction of x");
  bool evicted = received_invalidation(tb, 1, x);
  uint64_t sm0_ack = tb.l1[0]->ack_cycle(x);
  if (tracked && !evicted) ERROR("%s: x was not evicted by %d misses into its set", name, 3 * kCfg.ways);
  if (evicted && sm0_ack && sm0_ack < tb.l1[1]->receive_cycle(x))
    ERROR("%s: sm0 acknowledged before the eviction reached sm1, so the case was not reached", name);

  tb.run_until([&] { return store->done; }, 8000, "the store acknowledge");
  sm0_ack = tb.l1[0]->ack_cycle(x);
  uint64_t sm1_ack = tb.l1[1]->ack_cycle(x);
  if (store->done && evicted) {
    // the order of the writer's acknowledge and its own invalidation is not specified, so it is reported
    INFO("%s: store acknowledged at %llu, sm0 acknowledged at %llu, sm1 its own eviction at %llu", name,
         (unsigned long long)store->result.first_valid, (unsigned long long)sm0_ack, (unsigned long long)sm1_ack);
    if (!sm0_ack || store->result.first_valid <= sm0_ack)
      ERROR("%s: store acknowledged at %llu before sm0 acknowledged its invalidation at %llu", name,
            (unsigned long long)store->result.first_valid, (unsigned long long)sm0_ack);
  }
  tb.drain(20000);
  ack_delay(tb, 0, 4);
  ack_delay(tb, 1, 4);
  for (int sm = 0; sm < 4; sm++) {
    tb.l1[sm]->acquire();
    Completion seen = do_load(tb, sm, addr);
    if (seen.status == kStatusOk && !same_bytes(seen.data, data))
      ERROR("%s: sm%d loads x without the acknowledged store", name, sm);
  }
  finish(tb);
}

namespace {

// the own store or acquire meets an outstanding read of the line; returns whether a stale copy was installed
bool own_access_meets_read(Tb& tb, int sm, uint32_t set, bool acquire, const char* name) {
  uint64_t line = tb.fresh_line(set);
  uint64_t addr = line * kLineBytes;
  L1& cache = *tb.l1[sm];
  do_load(tb, (sm + 1) % kCfg.num_sm, addr);
  tb.drain();

  // the read is performed first, and its response is held at the port behind the store
  double ready = cache.settings.rsp_ready;
  cache.settings.rsp_ready = 0.0;
  auto read = tracker();
  cache.load(addr, kScopeGpu, handler_of(read));
  tb.run(12);
  Sector data = random_sector(tb.rng);
  uint64_t discarded = cache.discarded_reads;
  if (acquire) {
    // another sm writes, and the reader acquires after that write was acknowledged
    do_store(tb, (sm + 2) % kCfg.num_sm, addr, 0xffffffffu, data);
    cache.acquire();
  } else {
    cache.store(addr, 0xffffffffu, data);
  }
  tb.run(12);
  cache.settings.rsp_ready = ready;
  tb.run_until([&] { return read->done; }, 5000, "the overtaken read");
  tb.drain();
  if (read->done && read->result.status == kStatusOk) {
    if (cache.discarded_reads == discarded)
      ERROR("%s: the read response was not met by the own %s, so the case was not reached", name,
            acquire ? "acquire" : "store");
    if (!acquire && same_bytes(read->result.data, data))
      ERROR("%s: the read performed before its own store returned the stored data", name);
  }
  const L1::Copy* copy = cache.copy(sector_of(addr));
  bool stale = copy && !same_bytes(copy->data, data);

  // after an acquire the sm must load the new value, from its own copy or from the slice
  cache.acquire();
  Completion after = do_load(tb, sm, addr);
  if (!stale && after.status == kStatusOk && !same_bytes(after.data, data))
    ERROR("%s: load after the acquire misses the acknowledged store", name);
  return stale;
}

}  // namespace

BXW_TEST(model_ce2_own_store_meets_read) {
  boot(tb);
  for (int pass = 0; pass < 4; pass++) {
    bool acquire = pass % 2 != 0;
    const char* name = acquire ? "ce2 acquire" : "ce2 store";
    if (own_access_meets_read(tb, 1, static_cast<uint32_t>(220 + pass) % kCfg.sets, acquire, name))
      ERROR("%s: the L1 model installed the data of a read overtaken by its own access", name);
  }
  finish(tb);
}

BXW_TEST(model_ce2_own_atomic_meets_read) {
  boot(tb);
  const char* name = "ce2 atomic";
  int sm = 1;
  L1& cache = *tb.l1[sm];
  for (int pass = 0; pass < 2; pass++) {
    uint64_t addr = tb.fresh_line(static_cast<uint32_t>(226 + pass) % kCfg.sets) * kLineBytes;
    do_load(tb, 0, addr);
    tb.drain();
    cache.settings.rsp_ready = 0.0;
    auto read = tracker();
    cache.load(addr, kScopeGpu, handler_of(read));
    tb.run(12);
    uint64_t discarded = cache.discarded_reads;
    auto atomic = tracker();
    cache.atomic(addr + 8, kAmoAdd, 1, 0x1234567, 0, kScopeGpu, handler_of(atomic));
    tb.run(12);
    cache.settings.rsp_ready = 0.8;
    tb.run_until([&] { return read->done && atomic->done; }, 5000, "the read and the atomic");
    if (read->done && cache.discarded_reads == discarded)
      ERROR("%s: the read response was not met by the own atomic", name);
    const L1::Copy* copy = cache.copy(sector_of(addr));
    if (copy && read->done && same_bytes(copy->data, read->result.data))
      ERROR("%s: the L1 model installed the read overtaken by its own atomic", name);
    cache.acquire();
    do_load(tb, sm, addr + 8);
  }
  finish(tb);
}

BXW_TEST(review_r19_own_store_meets_read) {
  boot(tb);
  const char* name = "r19";
  int tracked_reads = 0;
  for (int pass = 0; pass < 3; pass++) {
    uint64_t before = tb.l1[1]->tracked_reads;
    if (own_access_meets_read(tb, 1, static_cast<uint32_t>(230 + pass) % kCfg.sets, false, name))
      ERROR("%s: a read overtaken by its own store installed stale data", name);
    if (tb.l1[1]->tracked_reads != before) tracked_reads++;
  }
  INFO("%s: %d of 3 overtaken reads were delivered tracked", name, tracked_reads);

  // with rule 4 switched off in the L1 model the same check must see the stale copy
  tb.l1[2]->settings.own_access_poisons = false;
  bool caught = false;
  for (int pass = 0; pass < 2 && !caught; pass++) {
    uint64_t line = tb.fresh_line(static_cast<uint32_t>(236 + pass) % kCfg.sets);
    L1& cache = *tb.l1[2];
    do_load(tb, 0, line * kLineBytes);
    tb.drain();
    cache.settings.rsp_ready = 0.0;
    cache.load(line * kLineBytes);
    tb.run(12);
    Sector data = random_sector(tb.rng);
    // the stale copy is taken out again before a load can see it, so only the check runs
    cache.store(line * kLineBytes, 0xffffffffu, data);
    tb.run(12);
    cache.settings.rsp_ready = 0.8;
    wait_quiet(tb, 2);
    const L1::Copy* copy = cache.copy(sector_of(line * kLineBytes));
    caught = copy && !same_bytes(copy->data, data);
    cache.drop_all();
  }
  tb.l1[2]->settings.own_access_poisons = true;
  if (!caught) ERROR("%s: the stale-copy check did not fire with the L1 rule switched off", name);
  finish(tb);
}

namespace {

struct SweepPoint {
  int64_t delta;
  int64_t read_after_beat;
  int64_t ar_after_beat;
  bool store_before_free;
};

// one store and one read of an absent line from one sm, timed against the fill that frees an MSHR
void replay_sweep(Tb& tb, int store_sm, int read_sm, const char* name) {
  for (int sm : {store_sm, read_sm}) tb.l1[sm]->settings.caching = false;
  MshrWall wall(tb);
  std::vector<SweepPoint> points;
  int runs = 0;

  // each line goes to a set that the wall never uses and that still has a free way, because a victim
  // tracked by the reader needs an eviction job, and its acknowledge delay would move the AR
  auto run_point = [&](int64_t delta) {
    int per_set = std::max(1, kCfg.ways / 2);
    uint32_t set = static_cast<uint32_t>((kCfg.mshrs + 8 + runs++ / per_set) % kCfg.sets);
    if (!wall.build(2, set)) {
      ERROR("%s: the MSHRs could not all be occupied", name);
      return false;
    }
    uint64_t line = tb.fresh_line(set);
    uint64_t addr = line * kLineBytes;
    Sector data = random_sector(tb.rng);
    Sector other = random_sector(tb.rng);
    auto store = tracker();
    auto read = tracker();
    auto own = tracker();
    uint64_t start = tb.cycle + 4;
    uint64_t release = start + 8;
    tb.at(start, [&, addr, data, store] {
      tb.l1[store_sm]->store(addr, 0xffffffffu, data, kScopeGpu, handler_of(store));
    });
    tb.at(release, [&wall] { wall.release_key(); });
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(release) + delta), [&, addr, other, read, own] {
      tb.l1[read_sm]->load(addr, kScopeGpu, handler_of(read));
      if (read_sm != store_sm) {
        tb.l1[read_sm]->store(addr + 32, 0xffffffffu, other);
        tb.l1[read_sm]->load(addr + 32, kScopeGpu, handler_of(own));
      }
    });
    bool done = tb.run_until([&] { return store->done && read->done && (read_sm == store_sm || own->done); },
                             20000, "the store and the read around the freed MSHR");
    uint64_t freed = tb.mem.last_beat(wall.key(), start);
    uint64_t ar = tb.mem.first_ar(line, start);
    if (done && freed && ar) {
      if (ar < freed) ERROR("%s: delta %lld: the line got an MSHR before one was freed", name, (long long)delta);
      points.push_back({delta, static_cast<int64_t>(read->result.accept) - static_cast<int64_t>(freed),
                        static_cast<int64_t>(ar) - static_cast<int64_t>(freed), store->result.accept < freed});
      if (store_sm == read_sm && read->result.status == kStatusOk && !same_bytes(read->result.data, data))
        ERROR("%s: delta %lld: the read overtook its own store (accepted @%llu and @%llu, freed @%llu, AR @%llu)",
              name, (long long)delta, (unsigned long long)store->result.accept,
              (unsigned long long)read->result.accept, (unsigned long long)freed, (unsigned long long)ar);
      if (own->done && own->result.status == kStatusOk && !same_bytes(own->result.data, other))
        ERROR("%s: delta %lld: sm%d misses its own store to the second sector", name, (long long)delta, read_sm);
    } else if (done) {
      ERROR("%s: delta %lld: no fill freed an MSHR or the line was never read", name, (long long)delta);
    }
    wall.release_all();
    return tb.drain(20000);
  };

  // the read is wanted on each of the 12 cycles before the store's AR, which is where the allocation edge falls
  const int64_t wanted = 12;
  auto missing = [&] {
    std::vector<int64_t> gaps;
    for (int64_t before = 1; before <= wanted; before++) {
      bool covered = std::any_of(points.begin(), points.end(), [&](const SweepPoint& point) {
        return point.store_before_free && point.ar_after_beat - point.read_after_beat == before;
      });
      if (!covered) gaps.push_back(before);
    }
    return gaps;
  };
  for (int64_t delta = -6; delta <= 32; delta++)
    if (!run_point(delta)) return;

  // the AR lag still varies by a cycle or two, so further runs are aimed at the gaps from the nearest run
  for (int extra = 0; extra < 48; extra++) {
    std::vector<int64_t> gaps = missing();
    if (gaps.empty() || points.empty()) break;
    int64_t gap = gaps[static_cast<size_t>(extra) % gaps.size()];
    const SweepPoint* nearest = &points.front();
    for (const SweepPoint& point : points) {
      int64_t distance = std::abs(point.ar_after_beat - point.read_after_beat - gap);
      if (point.store_before_free &&
          distance < std::abs(nearest->ar_after_beat - nearest->read_after_beat - gap))
        nearest = &point;
    }
    int64_t offset = nearest->ar_after_beat - nearest->read_after_beat - gap + tb.rng.range(-1, 1);
    if (!run_point(nearest->delta + offset)) return;
  }

  std::string seen;
  for (const SweepPoint& point : points)
    seen += " " + std::to_string(point.read_after_beat) + ":" + std::to_string(point.ar_after_beat);
  INFO("%s: read accepted and AR issued, in cycles after the last beat that frees the MSHR:%s", name, seen.c_str());
  for (int64_t before : missing())
    ERROR("%s: in no run was the read accepted %lld cycles before the store's AR", name, (long long)before);
}

}  // namespace

BXW_TEST(model_ce3_replay_overtake) {
  boot(tb);
  replay_sweep(tb, 1, 1, "ce3");
  finish(tb);
}

BXW_TEST(model_ce4_cross_sm_replay) {
  boot(tb);
  const char* name = "ce4";

  // no MSHR busy: a store and a read of one absent line from two sms presented in every near order
  int pairs[][2] = {{0, 1}, {1, 0}, {2, kCfg.num_sm - 1}, {kCfg.num_sm - 1, 2}};
  for (auto& pair : pairs)
    for (int skew = -2; skew <= 2; skew++) {
      uint64_t addr = tb.fresh_line(static_cast<uint32_t>(240 + skew + 2) % kCfg.sets) * kLineBytes;
      auto store = tracker();
      auto read = tracker();
      uint64_t start = tb.cycle + 4;
      tb.at(start, [&, addr, store, pair] {
        tb.l1[pair[0]]->store(addr, 0x0000ffffu, random_sector(tb.rng), kScopeGpu, handler_of(store));
      });
      tb.at(start + static_cast<uint64_t>(skew + 2), [&, addr, read, pair] {
        tb.l1[pair[1]]->load(addr, kScopeGpu, handler_of(read));
      });
      if (!tb.run_until([&] { return store->done && read->done; }, 5000, "both requests of ce4"))
        ERROR("%s: sm%d store and sm%d read with skew %d did not both complete", name, pair[0], pair[1], skew);
    }
  tb.drain();

  // every MSHR busy: sm0 stores and sm1 reads and stores around the cycle one is freed
  replay_sweep(tb, 0, 1, name);
  finish(tb);
}

namespace {

// sm 1 sends a read and a store of a line whose fill is ending, while other fills end around it
void same_line_pair_at_fill(Tb& tb, bool store_first, const std::vector<int>& gaps, const char* name) {
  const int reader = 1;
  const int filler = 0;
  const int others = std::min(6, kCfg.num_sm - 2);
  tb.l1[reader]->settings.caching = false;
  tb.l1[filler]->settings.caching = false;
  std::map<int64_t, int> offsets;
  std::vector<std::pair<int64_t, int64_t>> placed;

  auto run_pass = [&](int pass, int64_t delta, int gap) {
    uint32_t set = static_cast<uint32_t>(300 + pass) % kCfg.sets;
    uint64_t line = tb.fresh_line(set);
    uint64_t addr = line * kLineBytes;
    std::vector<uint64_t> background;
    tb.mem.hold_reads(line);
    tb.l1[filler]->load(addr);
    for (int k = 0; k < others; k++) {
      uint64_t other = tb.fresh_line((set + 1 + static_cast<uint32_t>(k)) % kCfg.sets);
      tb.mem.hold_reads(other);
      background.push_back(other);
      tb.l1[2 + k]->load(other * kLineBytes);
    }
    bool held = tb.run_until(
        [&] {
          if (tb.mem.beats_left(line) != 1) return false;
          for (uint64_t other : background)
            if (tb.mem.beats_left(other) != 1) return false;
          return true;
        },
        5000, "the fills to wait for their last beats");
    if (!held) {
      ERROR("%s: pass %d: the fills did not reach their last beats", name, pass);
      tb.mem.release_reads(line);
      for (uint64_t other : background) tb.mem.release_reads(other);
      return tb.drain(20000);
    }

    // the read returns the line as filled when it came first, and the store when it came second
    std::array<uint8_t, kLineBytes> image = tb.mem.line_image(line);
    Sector before{};
    std::memcpy(before.b, image.data(), kSectorBytes);
    Sector data = random_sector(tb.rng);
    auto read = tracker();
    auto store = tracker();
    uint64_t start = tb.cycle;
    uint64_t release = tb.cycle + 10;

    // the other fills end every two cycles around the line's own, so that replays find the unblock window open
    for (int k = 0; k < others; k++)
      tb.at(release - 6 + 2 * static_cast<uint64_t>(k), [&tb, other = background[k]] { tb.mem.release_reads(other); });
    tb.at(release, [&tb, line] { tb.mem.release_reads(line); });
    auto issue_read = [&tb, addr, read] { tb.l1[reader]->load(addr, kScopeGpu, handler_of(read)); };
    auto issue_store = [&tb, addr, data, store] {
      tb.l1[reader]->store(addr, 0xffffffffu, data, kScopeGpu, handler_of(store));
    };
    uint64_t first = static_cast<uint64_t>(static_cast<int64_t>(release) + delta);
    tb.at(first, store_first ? std::function<void()>(issue_store) : std::function<void()>(issue_read));
    tb.at(first + static_cast<uint64_t>(gap),
          store_first ? std::function<void()>(issue_read) : std::function<void()>(issue_store));
    bool done = tb.run_until([&] { return read->done && store->done; }, 8000, "the read and the store");
    uint64_t beat = tb.mem.last_beat(line, start);
    if (done && beat) {
      uint64_t older = store_first ? store->result.accept : read->result.accept;
      int64_t offset = static_cast<int64_t>(older) - static_cast<int64_t>(beat);
      offsets[offset]++;
      placed.push_back({delta, offset});
      if (read->result.from_l1) ERROR("%s: pass %d: the read was answered by the L1 and never reached the slice", name, pass);
      const Sector& expected = store_first ? data : before;
      if (read->result.status == kStatusOk && !same_bytes(read->result.data, expected))
        ERROR("%s: pass %d, gap %d: the read accepted at %llu (last beat at %llu) returned %s", name, pass, gap,
              (unsigned long long)read->result.accept, (unsigned long long)beat,
              same_bytes(read->result.data, data)     ? "the store accepted after it"
              : same_bytes(read->result.data, before) ? "the line without the store accepted before it"
                                                      : "neither the fill nor the store");
    } else if (done) {
      ERROR("%s: pass %d: no last beat of the line was seen", name, pass);
    }
    bool drained = tb.drain(20000);

    // and the store itself is seen after an acquire
    tb.l1[reader]->acquire();
    Completion after = do_load(tb, reader, addr);
    if (after.status == kStatusOk && !same_bytes(after.data, data))
      ERROR("%s: pass %d: a load after the acquire misses the acknowledged store", name, pass);
    return drained;
  };

  int pass = 0;
  for (int round = 0; round < 3; round++)
    for (int64_t delta = -8; delta <= 8; delta++, pass++)
      if (!run_pass(pass, delta, gaps[static_cast<size_t>(pass) % gaps.size()])) return;

  // the beat lag varies from pass to pass, so further passes are aimed at the offsets still missing
  for (int extra = 0; extra < 32 && !placed.empty(); extra++, pass++) {
    std::vector<int64_t> missing;
    for (int64_t offset = -4; offset <= 3; offset++)
      if (!offsets.count(offset)) missing.push_back(offset);
    if (missing.empty()) break;
    int64_t want = missing[static_cast<size_t>(extra) % missing.size()];
    auto nearest = std::min_element(placed.begin(), placed.end(), [&](const auto& a, const auto& b) {
      return std::abs(a.second - want) < std::abs(b.second - want);
    });
    int64_t delta = std::clamp<int64_t>(nearest->first + want - nearest->second + tb.rng.range(-1, 1), -9, 20);
    if (!run_pass(pass, delta, gaps[static_cast<size_t>(pass) % gaps.size()])) return;
  }

  // the older request is wanted at T3 while the line's MSHR is closed, which needs these acceptance offsets
  std::string seen;
  for (const auto& [offset, count] : offsets) seen += " " + std::to_string(offset) + "x" + std::to_string(count);
  INFO("%s: older request accepted, in cycles after the line's last beat:%s", name, seen.c_str());
  for (int64_t offset = -4; offset <= 3; offset++)
    if (!offsets.count(offset))
      ERROR("%s: in no pass was the older request accepted %lld cycles after the last beat", name, (long long)offset);
}

}  // namespace

BXW_TEST(model_ce5_younger_at_t3) {
  boot(tb);
  same_line_pair_at_fill(tb, true, {1, 2, 3}, "ce5");
  finish(tb);
}

BXW_TEST(model_ce6_younger_at_t1) {
  boot(tb);
  same_line_pair_at_fill(tb, false, {0, 1, 2, 3}, "ce6");
  finish(tb);
}

namespace {

constexpr uint32_t kOwedWindow = 64;
constexpr uint32_t kOwedBudget = 2;
constexpr uint32_t kOwedSets[] = {130, 131};
constexpr uint32_t kOwedStoreSet = 132;
constexpr int kOwedRounds = 3;
constexpr int kOwedSlotsPerSm = 2;
constexpr uint64_t kOwedWarmup = 3;
constexpr uint64_t kOwedMinWindows = 14;
constexpr uint64_t kOwedSteadyWindows = 10;

// The store is issued once both tokens of its window are gone, and early enough that it reaches the tag
// pipe well before the window ends.
constexpr uint64_t kOwedLatestOffset = 40;

// A miss accepted this long before a boundary has chosen its victim, and one whose victim needs no
// invalidation has sent its AR by then.
constexpr uint64_t kOwedPipe = 24;

// An eviction invalidation received this long before a boundary has been acknowledged, and its miss has
// sent its AR.
constexpr uint64_t kOwedResolve = 40;

// one stream place: another sm misses at system scope, so the new line has no sharer until sm0 reads it
struct OwedSlot {
  int sm = 0;
  uint64_t line = 0;
  TrackerPtr miss;
  TrackerPtr reread;
};

struct OwedMiss {
  uint64_t line;
  TrackerPtr done;
};

struct OwedRound {
  TrackerPtr store = tracker();
  uint64_t issued = 0;
};

}  // namespace

// BUDGET 2 and a 64-cycle window. SM 0 tracks A and every line of two sets, into which other SMs miss without
// pause, so two evictions of SM 0's lines wait at every boundary. SM 1 stores to A after the evictions have
// taken both tokens of a window, and the next window owes it a token.
BXW_TEST(model_ce7_owed_token) {
  const char* name = "ce7";
  const int owner = 0;
  const int writer = 1;
  const int stream_sms = std::min(8, kCfg.num_sm - 2);
  boot(tb);
  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings.caching = false;
  tb.mem.settings.ar_ready = 1.0;

  // sm0 tracks A and both sets whole
  uint64_t a = tb.fresh_line(kOwedStoreSet);
  std::vector<uint64_t> lines{a};
  for (uint32_t set : kOwedSets)
    for (int way = 0; way < kCfg.ways; way++) lines.push_back(tb.fresh_line(set));
  for (uint64_t line : lines) expect_tracked(do_load(tb, owner, line * kLineBytes), name);
  tb.drain();
  ack_delay(tb, owner, 4);
  uint64_t start = throttle(tb, kOwedBudget, kOwedWindow);
  auto window_of = [&](uint64_t cycle) { return (cycle - start) / kOwedWindow; };
  auto window_start = [&](uint64_t window) { return start + window * kOwedWindow; };

  // the miss stream
  std::vector<OwedSlot> slots;
  for (int sm = 0; sm < stream_sms; sm++)
    for (int k = 0; k < kOwedSlotsPerSm; k++) slots.push_back({2 + sm, 0, nullptr, nullptr});
  std::vector<OwedMiss> misses;
  std::vector<TrackerPtr> rereads;
  bool streaming = true;
  size_t next_set = 0;
  tb.hooks.push_back([&] {
    for (OwedSlot& slot : slots) {
      if (slot.miss && !slot.miss->done) continue;
      if (slot.miss && !slot.reread) {
        if (!streaming || !tb.l1[owner]->can_issue()) continue;
        slot.reread = tracker();
        rereads.push_back(slot.reread);
        tb.l1[owner]->load(slot.line * kLineBytes, kScopeGpu, handler_of(slot.reread));
        continue;
      }
      if (slot.reread && !slot.reread->done) continue;
      if (!streaming || !tb.l1[slot.sm]->can_issue()) continue;
      slot.line = tb.fresh_line(kOwedSets[next_set++ % 2]);
      slot.miss = tracker();
      slot.reread = nullptr;
      misses.push_back({slot.line, slot.miss});
      tb.l1[slot.sm]->load(slot.line * kLineBytes, kScopeSystem, handler_of(slot.miss));
    }
  });
  uint64_t stream_start = tb.cycle;
  tb.run(kOwedWarmup * kOwedWindow);

  // sm1 stores to A once sm0's tokens of the window are spent
  auto received_in = [&](uint64_t from, uint64_t to, bool store) {
    int count = 0;
    for (const L1::Event& event : tb.l1[owner]->received)
      if (event.cycle >= from && event.cycle < to && (event.line == a) == store) count++;
    return count;
  };
  std::vector<OwedRound> rounds(kOwedRounds);
  int issued = 0;
  for (OwedRound& round : rounds) {
    if (issued) {
      tb.run(2 * kOwedWindow);
      if (!expect_tracked(do_load(tb, owner, a * kLineBytes), name)) break;
    }
    bool armed = tb.run_until(
        [&] {
          uint64_t from = window_start(window_of(tb.cycle));
          return tb.cycle - from <= kOwedLatestOffset &&
                 received_in(from, tb.cycle + 1, false) + received_in(from, tb.cycle + 1, true) >=
                     static_cast<int>(kOwedBudget);
        },
        10 * kOwedWindow, "the evictions to spend sm0's tokens");
    if (!armed) {
      ERROR("%s: no window had both of sm0's tokens spent early, so the case was not reached", name);
      break;
    }
    round.issued = tb.cycle;
    issued++;
    tb.l1[writer]->store(a * kLineBytes, 0xffffffffu, random_sector(tb.rng), kScopeGpu, handler_of(round.store));
    if (!tb.run_until([&] { return round.store->done; }, 8 * kOwedWindow, "sm1's store to A")) break;
  }
  uint64_t stream_end = std::max(tb.cycle, stream_start + kOwedMinWindows * kOwedWindow);
  tb.run(stream_end - tb.cycle);
  streaming = false;

  // everything is answered once the budget is lifted
  write_budget_register(tb, reg::kBudget, 256);
  write_budget_register(tb, reg::kWindow, 256);
  tb.run_until(
      [&] {
        for (const OwedRound& round : rounds)
          if (round.issued && !round.store->done) return false;
        for (const OwedMiss& miss : misses)
          if (!miss.done->done) return false;
        for (const TrackerPtr& reread : rereads)
          if (!reread->done) return false;
        return true;
      },
      40000, "the stores, misses and reads of the stream");
  tb.hooks.pop_back();

  // sm0's invalidations per window, as evictions/stores
  uint64_t first = window_of(stream_start) + 1;
  uint64_t last = window_of(stream_end) - 1;
  std::string per_window;
  uint64_t eviction_windows = 0;
  for (uint64_t w = first; w <= last; w++) {
    int evictions = received_in(window_start(w), window_start(w + 1), false);
    int stores = received_in(window_start(w), window_start(w + 1), true);
    per_window += " " + std::to_string(evictions) + "/" + std::to_string(stores);
    eviction_windows += evictions > 0;
  }
  INFO("%s: sm0 invalidations per window (evictions/stores), windows %llu to %llu:%s", name,
       (unsigned long long)first, (unsigned long long)last, per_window.c_str());
  if (eviction_windows < kOwedSteadyWindows)
    ERROR("%s: sm0 received eviction invalidations in %llu windows, fewer than %llu", name,
          (unsigned long long)eviction_windows, (unsigned long long)kOwedSteadyWindows);

  // misses answered in every three windows
  std::vector<int> answered(last + 2, 0);
  for (const OwedMiss& miss : misses)
    if (miss.done->done && window_of(miss.done->result.first_valid) <= last)
      answered[window_of(miss.done->result.first_valid)]++;
  for (uint64_t w = first; w + 2 <= last; w++)
    if (!answered[w] && !answered[w + 1] && !answered[w + 2])
      ERROR("%s: no miss of the stream was answered in windows %llu to %llu", name, (unsigned long long)w,
            (unsigned long long)(w + 2));

  // A lower bound on the evictions waiting for sm0 at a boundary, from the ports. Every miss that has waited
  // past the pipe without an AR holds an eviction job or waits for one, and while any waits every eviction
  // job is taken. Jobs whose invalidation was received shortly before are taken off.
  auto waiting_evictions = [&](uint64_t boundary) {
    int waiting = 0;
    for (const OwedMiss& miss : misses) {
      if (!miss.done->done || miss.done->result.accept + kOwedPipe > boundary) continue;
      uint64_t ar = tb.mem.first_ar(miss.line, miss.done->result.accept);
      if (!ar || ar >= boundary) waiting++;
    }
    return std::min(waiting, kCfg.evict_jobs) - received_in(boundary - kOwedResolve, boundary, false);
  };

  int reached = 0;
  for (size_t r = 0; r < rounds.size(); r++) {
    const OwedRound& round = rounds[r];
    if (!round.issued) continue;
    if (!round.store->done) {
      ERROR("%s: round %zu: sm1's store to A issued @%llu was never answered", name, r,
            (unsigned long long)round.issued);
      continue;
    }
    const Completion& result = round.store->result;
    uint64_t refused = window_of(result.accept);
    uint64_t owing = window_start(refused + 1);
    uint64_t deadline = window_start(refused + 3);
    int spent = received_in(window_start(refused), result.accept, false) +
                received_in(window_start(refused), result.accept, true);
    int ready = waiting_evictions(owing);
    uint64_t ack = tb.l1[owner]->ack_cycle(a, result.accept);
    INFO("%s: round %zu: store accepted @%llu (window %llu, %d tokens spent before it), answered @%llu, "
         "sm0 acknowledged A @%llu, at least %d evictions waiting at the owing boundary @%llu, "
         "sm0 invalidations in the owing window %d/%d",
         name, r, (unsigned long long)result.accept, (unsigned long long)refused, spent,
         (unsigned long long)result.first_valid, (unsigned long long)ack, ready, (unsigned long long)owing,
         received_in(owing, owing + kOwedWindow, false), received_in(owing, owing + kOwedWindow, true));
    if (result.status != kStatusOk) ERROR("%s: round %zu: the store got %s", name, r, status_name(result.status));
    if (spent >= static_cast<int>(kOwedBudget) && ready >= 2) reached++;
    if (result.first_valid >= deadline)
      ERROR("%s: round %zu: the store refused in window %llu was answered @%llu, after the end of window %llu "
            "@%llu",
            name, r, (unsigned long long)refused, (unsigned long long)result.first_valid,
            (unsigned long long)(refused + 2), (unsigned long long)deadline);
    if (!ack || ack >= result.first_valid)
      ERROR("%s: round %zu: the store was answered @%llu, sm0's acknowledge of A %s", name, r,
            (unsigned long long)result.first_valid, ack ? ("@" + std::to_string(ack)).c_str() : "never seen");
  }
  tb.report("ce7 rounds refused with two evictions waiting", reached);
  if (!reached)
    ERROR("%s: in no round was the store refused with sm0's tokens spent and two evictions waiting at the owing "
          "boundary",
          name);

  for (int sm = 0; sm < kCfg.num_sm; sm++) tb.l1[sm]->settings = L1Settings();
  finish(tb);
}
