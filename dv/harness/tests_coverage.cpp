#include <vector>

#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"
#include "tests.h"

namespace {

uint64_t error_address(Tb& tb) {
  return tb.apb_read(reg::kErrAddrLo) | (uint64_t{tb.apb_read(reg::kErrAddrHi)} << 32);
}

// a dirty line of the set is written back with an error after conflicting reads
void writeback_error(Tb& tb, uint32_t set, uint64_t line) {
  do_store(tb, 0, line * kLineBytes, 0xffffffffu, random_sector(tb.rng));
  tb.mem.fail_write(line);
  tb.ref.exclude_line(line);
  for (int i = 0; i < 2 * kCfg.ways; i++) tb.l1[1 + i % (kCfg.num_sm - 1)]->load(tb.fresh_line(set) * kLineBytes);
  tb.drain();
  if (tb.mem.pending_write_errors()) ERROR("the dirty line %llx was not written back", (unsigned long long)line);
  tb.run(2);
}

}  // namespace

BXW_TEST(coverage_mixed_errors) {
  boot(tb);
  tb.apb_write(reg::kIrqEnable, 3);

  // fill error first
  uint64_t fill_line = tb.fresh_line(57);
  tb.mem.fail_read(fill_line);
  Completion failed = do_load(tb, 2, fill_line * kLineBytes, kScopeGpu, kAllowBusError);
  if (failed.status != kStatusBusError) ERROR("failed fill answered %s", status_name(failed.status));
  uint32_t status = tb.apb_read(reg::kErrStatus);
  if ((status & 3u) != 2u) ERROR("ERR_STATUS %#x after a fill error, expected FILL_ERROR only", status);
  if (error_address(tb) != fill_line * kLineBytes) ERROR("ERR_ADDR does not hold the failed fill");

  // a write-back error while FILL_ERROR is set keeps the address
  uint64_t wb_line = tb.fresh_line(58);
  writeback_error(tb, 58, wb_line);
  status = tb.apb_read(reg::kErrStatus);
  if ((status & 3u) != 3u || (status >> 16) != 1u)
    ERROR("ERR_STATUS %#x, expected both error bits and a write-back count of 1", status);
  if (error_address(tb) != fill_line * kLineBytes)
    ERROR("ERR_ADDR moved to %llx by an error while FILL_ERROR was set", (unsigned long long)error_address(tb));

  // clearing one bit holds the address, clearing both frees it
  tb.apb_write(reg::kErrStatus, 2);
  tb.run(2);
  status = tb.apb_read(reg::kErrStatus);
  if ((status & 3u) != 1u) ERROR("ERR_STATUS %#x after clearing FILL_ERROR", status);
  if (!tb.top->irq_o) ERROR("irq_o low with WB_ERROR and its enable set");
  if (error_address(tb) != fill_line * kLineBytes) ERROR("ERR_ADDR changed while WB_ERROR was still set");
  tb.apb_write(reg::kErrStatus, 1);
  tb.run(2);
  if (tb.apb_read(reg::kErrStatus) != 0) ERROR("ERR_STATUS not zero after clearing both bits");
  if (tb.top->irq_o) ERROR("irq_o high with ERR_STATUS clear");

  // the next error loads the address again
  uint64_t next_line = tb.fresh_line(59);
  tb.mem.fail_read(next_line, 3);
  do_load(tb, 4, next_line * kLineBytes + 64, kScopeGpu, kAllowBusError);
  status = tb.apb_read(reg::kErrStatus);
  if ((status & 3u) != 2u) ERROR("ERR_STATUS %#x after a DECERR fill", status);
  if (error_address(tb) != next_line * kLineBytes)
    ERROR("ERR_ADDR %llx after the status was cleared, expected %llx", (unsigned long long)error_address(tb),
          (unsigned long long)(next_line * kLineBytes));
  tb.apb_write(reg::kErrStatus, 2);
  finish(tb);
}

BXW_TEST(coverage_victim_fill_free_frame) {
  boot(tb);
  const char* name = "victim fill into a free frame";
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  uint32_t set = 200 % kCfg.sets;
  uint64_t line = tb.fresh_line(set);
  uint64_t addr = line * kLineBytes + 64;

  // start after an epoch advance, so that the hint stays fresh for at least one epoch
  uint64_t epoch = tb.top->epoch_o;
  tb.run_until([&] { return tb.top->epoch_o != epoch; }, 3 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "an epoch advance");
  Completion hinted = do_load(tb, 0, addr);
  if (hinted.status == kStatusOk && !hinted.hint) ERROR("%s: exclusive read miss delivered without a hint", name);

  // conflicting reads evict the line, and system-scope atomics then remove lines of the set
  std::vector<uint64_t> others;
  for (int i = 0; i < 2 * kCfg.ways; i++) {
    others.push_back(tb.fresh_line(set));
    tb.l1[1 + i % (kCfg.num_sm - 1)]->load(others.back() * kLineBytes);
  }
  tb.drain();
  for (int i = 1; i <= 3; i++)
    do_atomic(tb, 1, others[others.size() - static_cast<size_t>(i)] * kLineBytes, kAmoAdd, 0, 1, 0, kScopeSystem);

  uint64_t kept = read_counter(tb, 3);
  auto fill = tracker();
  tb.l1[0]->raw_victim_fill(addr, hinted.data, hinted.epoch, handler_of(fill));
  tb.run_until([&] { return fill->done; }, 3000, "the victim fill acknowledge");
  if (fill->done && fill->result.status != kStatusOk)
    ERROR("%s: acknowledged with %s", name, status_name(fill->result.status));
  if (read_counter(tb, 3) != kept + 1) ERROR("%s: not kept although its line was absent and no case held", name);

  // the kept sector is a hit
  uint64_t start = tb.cycle;
  Completion back = do_load(tb, 2, addr);
  if (tb.mem.first_ar(line, start)) ERROR("%s: the kept sector was read from memory again", name);
  if (back.status == kStatusOk && !same_bytes(back.data, hinted.data)) ERROR("%s: read data differs from the fill", name);
  finish(tb);
}
