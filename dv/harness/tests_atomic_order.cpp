#include <cstdint>
#include <functional>
#include <vector>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"

namespace {

constexpr uint64_t kWord = 0x4000;

struct Event {
  bool atomic;
  int sm;
  uint64_t seq;
  uint64_t accept;
  uint64_t ack;
  uint64_t addr;
  int op;
  int size;
  uint64_t operand;
  uint64_t observed;
  uint32_t mask;
  std::vector<uint8_t> bytes;
};

Event store_at(int sm, uint64_t seq, uint64_t accept, uint64_t ack, int offset, std::vector<uint8_t> bytes) {
  Event event{false, sm, seq, accept, ack, kWord + offset, 0, 0, 0, 0, 0, std::move(bytes)};
  for (size_t b = 0; b < event.bytes.size(); b++) event.mask |= 1u << ((kWord + offset + b) & 31);
  return event;
}

Event atomic_at(int sm, uint64_t seq, uint64_t accept, uint64_t ack, int offset, int op, int size,
                uint64_t operand, uint64_t observed) {
  return Event{true, sm, seq, accept, ack, kWord + offset, op, size, operand, observed, 0, {}};
}

// replays a history into a model of its own over zeroed memory and counts the errors it reports
int checker_errors(const std::vector<Event>& history) {
  RefModel model([](uint64_t) { return uint8_t{0}; });
  for (const Event& event : history) {
    if (event.atomic) {
      int id = model.begin_atomic(event.sm, event.seq, event.addr, event.op, event.size, event.operand, 0);
      model.accept_atomic(id, event.accept);
      model.complete_atomic(id, event.ack, kStatusOk, event.observed, false);
      continue;
    }
    Sector data{};
    for (size_t b = 0; b < event.bytes.size(); b++) data.b[(event.addr + b) & 31] = event.bytes[b];
    int id = model.begin_write(event.sm, event.seq, sector_of(event.addr), event.mask, data);
    model.accept_write(id, event.accept);
    model.ack_write(id, event.ack, true);
  }
  Log::get().muted = true;
  Log::get().captured = 0;
  model.check(nullptr);
  int seen = Log::get().captured;
  Log::get().muted = false;
  return seen;
}

}  // namespace

// histories on one 8-byte word whose legality follows from the specification alone
BXW_TEST(atomic_order_checker) {
  struct Case {
    const char* what;
    bool legal;
    std::vector<Event> history;
  };

  // sm2 rewrites byte 3 with the value it already holds, and only the order S1 A1 S2 A2 explains A2
  auto rewrite = [](uint64_t last_old, int s2_sm, uint64_t s2_seq, uint64_t s2_accept, uint64_t s2_ack) {
    return std::vector<Event>{
        store_at(0, 1, 10, 20, 3, {0x11}),
        atomic_at(1, 2, 30, 60, 0, kAmoAdd, 0, 0x01000000, 0x11000000),
        store_at(s2_sm, s2_seq, s2_accept, s2_ack, 3, {0x11}),
        atomic_at(3, 1, 80, 90, 0, kAmoAdd, 0, 1, last_old),
    };
  };

  const std::vector<Case> cases = {
      {"partial store rewrites a byte after an overlapping atomic", true,
       rewrite(0x11000000, 2, 1, 35, 70)},
      {"no order gives the last old value", false, rewrite(0x13000000, 2, 1, 35, 70)},
      {"the rewrite is ordered before the atomic by its own sm", false, rewrite(0x11000000, 1, 1, 25, 70)},
      {"the rewrite is acknowledged before the atomic is accepted", false,
       rewrite(0x11000000, 2, 1, 22, 25)},

      // -0 + +0 is +0 under round to nearest even, so an add of zero is not an identity
      {"fadd of zero turns negative zero into positive zero", true,
       {store_at(0, 1, 10, 20, 0, {0x00, 0x00, 0x00, 0x80}),
        atomic_at(1, 1, 30, 40, 0, kAmoFadd, 0, 0, 0x80000000),
        atomic_at(2, 1, 50, 60, 0, kAmoFadd, 0, 1, 0x00000000)}},
      {"fadd of zero kept negative zero", false,
       {store_at(0, 1, 10, 20, 0, {0x00, 0x00, 0x00, 0x80}),
        atomic_at(1, 1, 30, 40, 0, kAmoFadd, 0, 0, 0x80000000),
        atomic_at(2, 1, 50, 60, 0, kAmoFadd, 0, 1, 0x80000000)}},

      {"subnormal sum is kept", true,
       {atomic_at(1, 1, 10, 20, 4, kAmoFadd, 0, 1, 0),
        atomic_at(2, 1, 30, 40, 4, kAmoFadd, 0, 1, 1),
        atomic_at(3, 1, 50, 60, 4, kAmoExch, 0, 0, 2)}},
      {"subnormal sum flushed to zero", false,
       {atomic_at(1, 1, 10, 20, 4, kAmoFadd, 0, 1, 0),
        atomic_at(2, 1, 30, 40, 4, kAmoFadd, 0, 1, 1),
        atomic_at(3, 1, 50, 60, 4, kAmoExch, 0, 0, 0)}},

      {"opposite infinities give the canonical nan", true,
       {store_at(0, 1, 10, 20, 4, {0x00, 0x00, 0x80, 0x7f}),
        atomic_at(1, 1, 30, 40, 4, kAmoFadd, 0, 0xff800000, 0x7f800000),
        atomic_at(2, 1, 50, 60, 4, kAmoExch, 0, 0, 0x7fc00000)}},
      {"opposite infinities give a negative nan", false,
       {store_at(0, 1, 10, 20, 4, {0x00, 0x00, 0x80, 0x7f}),
        atomic_at(1, 1, 30, 40, 4, kAmoFadd, 0, 0xff800000, 0x7f800000),
        atomic_at(2, 1, 50, 60, 4, kAmoExch, 0, 0, 0xffc00000)}},

      // the upper-half add returned zero, so it went before the 64-bit add
      {"32-bit add on the upper half inside a 64-bit add", true,
       {atomic_at(1, 1, 10, 40, 0, kAmoAdd, 1, 0x0000000100000001, 0x0000000500000000),
        atomic_at(2, 1, 20, 30, 4, kAmoAdd, 0, 5, 0),
        atomic_at(3, 1, 50, 60, 0, kAmoExch, 1, 0, 0x0000000600000001)}},
      {"64-bit add lost the upper-half add", false,
       {atomic_at(1, 1, 10, 40, 0, kAmoAdd, 1, 0x0000000100000001, 0x0000000500000000),
        atomic_at(2, 1, 20, 30, 4, kAmoAdd, 0, 5, 0),
        atomic_at(3, 1, 50, 60, 0, kAmoExch, 1, 0, 0x0000000500000001)}},
  };

  for (const Case& check : cases) {
    int seen = checker_errors(check.history);
    DEBUG("atomic order: %s: %d errors reported", check.what, seen);
    if (check.legal && seen)
      ERROR("atomic order: %s: legal history refused with %d errors", check.what, seen);
    if (!check.legal && !seen) ERROR("atomic order: %s: illegal history accepted", check.what);
  }
}

// the histories above driven through the slice, with random gaps so that the lifetimes overlap
BXW_TEST(atomic_order_rewrite_byte) {
  boot(tb);
  const char* name = "atomic order";
  uint64_t line = tb.fresh_line(tb.rng.range(0, kCfg.sets - 1));
  uint64_t addr = line * kLineBytes + 8 * tb.rng.range(0, kLineBytes / 8 - 1);
  const int rounds = 40;
  int overlapped = 0;

  for (int round = 0; round < rounds; round++) {
    std::vector<TrackerPtr> pending;
    auto issue = [&](uint64_t delay, std::function<void(const CompletionHandler&)> send) {
      auto done = tracker();
      pending.push_back(done);
      tb.at(tb.cycle + delay, [send, done] { send(handler_of(done)); });
    };
    auto gap = [&] { return static_cast<uint64_t>(tb.rng.range(1, 24)); };
    Sector rewrite{};
    rewrite.b[(addr + 3) & 31] = static_cast<uint8_t>(tb.rng.range(0, 255));
    uint32_t byte3 = 1u << ((addr + 3) & 31);
    Sector negative_zero{};
    negative_zero.b[(addr + 7) & 31] = 0x80;
    uint32_t upper = 0xfu << ((addr + 4) & 31);
    int rewrite_scope = tb.rng.range(0, 1) ? kScopeSystem : kScopeGpu;
    int add_scope = tb.rng.range(0, 3) ? kScopeGpu : kScopeSystem;

    issue(gap(), [&tb, addr, byte3, rewrite](const CompletionHandler& done) {
      tb.l1[0]->store(addr, byte3, rewrite, kScopeGpu, done);
    });
    issue(gap(), [&tb, addr](const CompletionHandler& done) {
      tb.l1[1 % kCfg.num_sm]->atomic(addr, kAmoAdd, 0, 0x01000000, 0, kScopeGpu, done);
    });
    issue(gap(), [&tb, addr, byte3, rewrite, rewrite_scope](const CompletionHandler& done) {
      tb.l1[2 % kCfg.num_sm]->store(addr, byte3, rewrite, rewrite_scope, done);
    });
    issue(gap(), [&tb, addr, add_scope](const CompletionHandler& done) {
      tb.l1[3 % kCfg.num_sm]->atomic(addr, kAmoAdd, 0, 1, 0, add_scope, done);
    });
    issue(gap(), [&tb, addr](const CompletionHandler& done) {
      tb.l1[4 % kCfg.num_sm]->atomic(addr + 4, kAmoFadd, 0, 0, 0, kScopeGpu, done);
    });
    uint64_t operand = tb.rng.next();
    issue(gap(), [&tb, addr, operand](const CompletionHandler& done) {
      tb.l1[5 % kCfg.num_sm]->atomic(addr, kAmoAdd, 1, operand, 0, kScopeGpu, done);
    });
    issue(gap(), [&tb, addr, upper, negative_zero](const CompletionHandler& done) {
      tb.l1[6 % kCfg.num_sm]->store(addr, upper, negative_zero, kScopeGpu, done);
    });
    issue(gap(), [&tb, addr](const CompletionHandler& done) {
      tb.l1[7 % kCfg.num_sm]->atomic(addr + 4, kAmoCas, 0, 0x80000000, 0, kScopeGpu, done);
    });

    tb.run_until(
        [&] {
          for (auto& done : pending)
            if (!done->done) return false;
          return true;
        },
        20000, "the requests of one round");
    const Completion& add = pending[1]->result;
    const Completion& store = pending[2]->result;
    if (add.accept < store.done && store.accept < add.done) overlapped++;
  }

  INFO("%s: %d of %d rounds had the rewrite overlap the add", name, overlapped, rounds);
  if (overlapped < rounds / 4)
    ERROR("%s: the rewrite overlapped the add in %d of %d rounds, so the case was not reached", name,
          overlapped, rounds);
  finish(tb, {line});
}
