#include <cstdint>
#include <memory>
#include <vector>

#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

constexpr int kWriter = 0;
constexpr int kSharerOfM = 1;
constexpr int kSharerOfL = 2;
constexpr int kRequester = 3;
constexpr uint32_t kSetOfM = 40;
constexpr uint32_t kSetOfL = 41;
constexpr int kShortHold = 150;
constexpr int kLongHold = 1500;
constexpr uint64_t kStoreGap = 5;
constexpr uint64_t kAtomicGap = 20;
constexpr uint32_t kFullMask = 0xffffffffu;

struct AtomicWatch {
  uint64_t count_before = 0;
  uint64_t address_cycle = 0;
  bool sector_written_back = false;
};

uint64_t memory_word(const AxiMemory& mem, uint64_t addr, int bytes) {
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | mem.read_byte(addr + static_cast<uint64_t>(i));
  return value;
}

Sector memory_sector(const AxiMemory& mem, uint64_t addr) {
  Sector sector{};
  for (int i = 0; i < kSectorBytes; i++) sector.b[i] = mem.read_byte(addr + static_cast<uint64_t>(i));
  return sector;
}

int job_of(const L1& cache, uint64_t line, uint64_t after) {
  for (const L1::Event& event : cache.received)
    if (event.line == line && event.cycle >= after) return event.job;
  return -1;
}

}  // namespace

// SM 0 shares M with SM 1 and L with SM 2 and stores to both. Once the job of M has ended, a system-scope
// atomic of SM 3 removes L while the store job of L still waits for SM 2, so the removal adds SM 0 to that
// live job.
BXW_TEST(system_atomic_joins_store_job) {
  boot(tb);
  const char* name = "system_atomic_joins_store_job";
  uint64_t m = tb.fresh_line(kSetOfM);
  uint64_t l = tb.fresh_line(kSetOfL);
  uint64_t m_addr = m * kLineBytes;
  uint64_t l_addr = l * kLineBytes;
  uint64_t word = l_addr + 2 * kSectorBytes;
  uint64_t old_word = memory_word(tb.mem, word, 4);
  uint64_t operand = tb.rng.next() & 0xffffffffu;

  // tracked copies
  bool tracked = expect_tracked(do_load(tb, kSharerOfM, m_addr), name);
  tracked &= expect_tracked(do_load(tb, kSharerOfL, l_addr), name);
  tracked &= expect_tracked(do_load(tb, kWriter, m_addr), name);
  tracked &= expect_tracked(do_load(tb, kWriter, l_addr), name);
  if (!tracked) return;
  ack_delay(tb, kSharerOfM, kShortHold);
  ack_delay(tb, kSharerOfL, kLongHold);

  // the atomic's address handshake, and memory as the slice leaves it then
  auto watch = std::make_shared<AtomicWatch>();
  watch->count_before = tb.mem.atomic_count;
  Sector m_data = random_sector(tb.rng);
  Sector l_data = random_sector(tb.rng);
  tb.hooks.push_back([&tb, watch, l_addr, l_data] {
    if (watch->address_cycle || tb.mem.atomic_count == watch->count_before) return;
    watch->address_cycle = tb.cycle - 1;
    watch->sector_written_back = same_bytes(memory_sector(tb.mem, l_addr), l_data);
  });

  // stores of sm 0 open the jobs of m and l
  uint64_t start = tb.cycle;
  auto store_m = tracker();
  auto store_l = tracker();
  tb.l1[kWriter]->store(m_addr, kFullMask, m_data, kScopeGpu, handler_of(store_m));
  tb.at(tb.cycle + kStoreGap, [&tb, l_addr, l_data, store_l] {
    tb.l1[kWriter]->store(l_addr, kFullMask, l_data, kScopeGpu, handler_of(store_l));
  });
  if (!tb.run_until([&] { return store_m->done; }, 3000, "the store to m")) return;
  uint64_t m_ack = tb.l1[kSharerOfM]->ack_cycle(m, start);
  if (store_m->result.status != kStatusOk) ERROR("%s: the store to m got %s", name, status_name(store_m->result.status));
  if (!m_ack || store_m->result.first_valid <= m_ack)
    ERROR("%s: the store to m was answered @%llu, sm %d acknowledged @%llu", name,
          (unsigned long long)store_m->result.first_valid, kSharerOfM, (unsigned long long)m_ack);

  // system-scope atomic on l while its store job waits for sm 2
  tb.run(kAtomicGap);
  auto atomic = tracker();
  tb.l1[kRequester]->atomic(word, kAmoAdd, 0, operand, 0, kScopeSystem, handler_of(atomic));
  tb.run_until([&] { return atomic->done && store_l->done; }, 3 * kLongHold, "the atomic and the store to l");
  if (!atomic->done || !store_l->done) return;

  uint64_t accept = atomic->result.accept;
  uint64_t sharer_receive = tb.l1[kSharerOfL]->receive_cycle(l, start);
  uint64_t sharer_ack = tb.l1[kSharerOfL]->ack_cycle(l, start);
  uint64_t writer_receive = tb.l1[kWriter]->receive_cycle(l, start);
  uint64_t writer_ack = tb.l1[kWriter]->ack_cycle(l, start);
  INFO("%s: sm %d invalidated @%llu and acknowledged @%llu, atomic accepted @%llu, sm %d invalidated @%llu "
       "and acknowledged @%llu, AXI atomic @%llu, atomic answered @%llu, store to l answered @%llu",
       name, kSharerOfL, (unsigned long long)sharer_receive, (unsigned long long)sharer_ack,
       (unsigned long long)accept, kWriter, (unsigned long long)writer_receive, (unsigned long long)writer_ack,
       (unsigned long long)watch->address_cycle, (unsigned long long)atomic->result.first_valid,
       (unsigned long long)store_l->result.first_valid);

  // the case was reached: the atomic arrived while the job of l waited for sm 2, and the removal joined it
  if (!sharer_receive || !sharer_ack || accept <= sharer_receive || accept >= sharer_ack ||
      store_l->result.first_valid <= accept)
    ERROR("%s: the atomic was accepted @%llu, outside the wait of the job of l for sm %d (@%llu to @%llu), so "
          "the case under test was not reached",
          name, (unsigned long long)accept, kSharerOfL, (unsigned long long)sharer_receive,
          (unsigned long long)sharer_ack);
  if (!writer_receive || writer_receive <= accept || writer_receive >= sharer_ack)
    ERROR("%s: sm %d was invalidated of l @%llu, not between the atomic @%llu and sm %d's acknowledge @%llu", name,
          kWriter, (unsigned long long)writer_receive, (unsigned long long)accept, kSharerOfL,
          (unsigned long long)sharer_ack);
  int sharer_job = job_of(*tb.l1[kSharerOfL], l, start);
  int writer_job = job_of(*tb.l1[kWriter], l, start);
  if (sharer_job != writer_job)
    ERROR("%s: the removal of l invalidated sm %d under job %d, not under the live job %d of l", name, kWriter,
          writer_job, sharer_job);
  if (sharer_ack && sharer_ack < sharer_receive + kLongHold)
    ERROR("%s: sm %d acknowledged l @%llu, before its hold of %d cycles", name, kSharerOfL,
          (unsigned long long)sharer_ack, kLongHold);

  // every invalidation of the test, and no other
  struct Expected {
    int sm;
    uint64_t line;
  };
  const Expected expected[] = {{kWriter, l}, {kSharerOfM, m}, {kSharerOfL, l}};
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    std::vector<uint64_t> lines;
    for (const L1::Event& event : tb.l1[sm]->received)
      if (event.cycle >= start) lines.push_back(event.line);
    std::vector<uint64_t> wanted;
    for (const Expected& entry : expected)
      if (entry.sm == sm) wanted.push_back(entry.line);
    if (lines != wanted)
      ERROR("%s: sm %d received %zu invalidations (first of line %llx), expected %zu", name, sm, lines.size(),
            lines.empty() ? 0ull : (unsigned long long)lines.front(), wanted.size());
  }

  // atomic: old value, and the line removed before it went to memory as an AXI5 atomic
  if (atomic->result.status != kStatusOk) {
    ERROR("%s: the atomic got %s", name, status_name(atomic->result.status));
  } else if (atomic->result.value != old_word) {
    ERROR("%s: the atomic returned %llx, the word held %llx", name, (unsigned long long)atomic->result.value,
          (unsigned long long)old_word);
  }
  if (atomic->result.first_valid <= sharer_ack || atomic->result.first_valid <= writer_ack)
    ERROR("%s: the atomic was answered @%llu, before the last acknowledge of l (sm %d @%llu, sm %d @%llu)", name,
          (unsigned long long)atomic->result.first_valid, kSharerOfL, (unsigned long long)sharer_ack, kWriter,
          (unsigned long long)writer_ack);
  if (tb.mem.atomic_count != watch->count_before + 1)
    ERROR("%s: %llu AXI atomics, expected one", name,
          (unsigned long long)(tb.mem.atomic_count - watch->count_before));
  if (!watch->address_cycle || watch->address_cycle <= writer_ack)
    ERROR("%s: the AXI atomic was sent @%llu, before sm %d acknowledged the removal of l @%llu", name,
          (unsigned long long)watch->address_cycle, kWriter, (unsigned long long)writer_ack);
  if (!watch->sector_written_back) ERROR("%s: sector 0 of l was not written back before the AXI atomic", name);
  uint64_t fetch = tb.mem.first_ar(l, accept);
  if (fetch) ERROR("%s: line l was read from memory @%llu while the atomic was in flight", name, (unsigned long long)fetch);
  bool atomic_b = false;
  for (const AxiMemory::Event& event : tb.mem.writethrough_b_log)
    if (event.line == l && event.cycle >= accept && event.cycle <= atomic->result.first_valid) atomic_b = true;
  if (!atomic_b) ERROR("%s: no B response of line l ahead of the atomic's answer", name);

  // both stores answered, the one to l after sm 2's acknowledge
  if (store_l->result.status != kStatusOk) ERROR("%s: the store to l got %s", name, status_name(store_l->result.status));
  if (store_l->result.first_valid <= sharer_ack)
    ERROR("%s: the store to l was answered @%llu, sm %d acknowledged @%llu", name,
          (unsigned long long)store_l->result.first_valid, kSharerOfL, (unsigned long long)sharer_ack);

  // the line was dropped: reads fetch it again and see the store and the atomic
  tb.drain();
  uint64_t before_reads = tb.cycle;
  Completion stored = do_load(tb, kRequester, l_addr);
  Completion added = do_load(tb, kRequester, word);
  if (!tb.mem.first_ar(l, before_reads)) ERROR("%s: a read of l after the atomic hit, so l was not dropped", name);
  if (stored.status == kStatusOk && !same_bytes(stored.data, l_data))
    ERROR("%s: sector 0 of l lost the store after the atomic", name);
  uint64_t new_word = RefModel::apply_atomic(kAmoAdd, 0, old_word, operand, 0);
  uint64_t read_word = 0;
  for (int i = 3; i >= 0; i--) read_word = (read_word << 8) | added.data.b[(word % kSectorBytes) + static_cast<uint64_t>(i)];
  if (added.status == kStatusOk && read_word != new_word)
    ERROR("%s: the word of the atomic reads %llx, expected %llx", name, (unsigned long long)read_word,
          (unsigned long long)new_word);

  tb.hooks.pop_back();
  finish(tb, {m, l});
}
