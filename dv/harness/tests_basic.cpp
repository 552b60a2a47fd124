#include <cstring>

#include "log.h"
#include "tests.h"

namespace {

void expect_register(Tb& tb, uint32_t addr, uint32_t expected, const char* name) {
  uint32_t value = tb.apb_read(addr);
  if (value != expected) ERROR("register %s reads %#x, expected %#x", name, value, expected);
}

void expect_counters(Tb& tb, uint64_t hits, uint64_t misses, const char* step) {
  uint64_t hit_count = read_counter(tb, 0);
  uint64_t miss_count = read_counter(tb, 1);
  if (hit_count != hits || miss_count != misses)
    ERROR("%s: counters read %llu hits and %llu misses, expected %llu and %llu", step,
          (unsigned long long)hit_count, (unsigned long long)miss_count, (unsigned long long)hits,
          (unsigned long long)misses);
}

}  // namespace

BXW_TEST(registers) {
  boot(tb);
  uint32_t build = kCfg.num_sm == 32 ? 0x00571020u : 0x00460808u;
  expect_register(tb, reg::kId, 0x42584c32u, "ID");
  expect_register(tb, reg::kBuild, build, "BUILD");
  expect_register(tb, reg::kStatus, 1, "STATUS");
  expect_register(tb, reg::kErrStatus, 0, "ERR_STATUS");
  expect_register(tb, reg::kIrqEnable, 0, "IRQ_ENABLE");
  expect_register(tb, reg::kErrAddrLo, 0, "ERR_ADDR_LO");
  expect_register(tb, reg::kErrAddrHi, 0, "ERR_ADDR_HI");
  expect_register(tb, reg::kPolicy, 1, "POLICY");
  expect_register(tb, reg::kThreshold, 2, "THRESHOLD");
  expect_register(tb, reg::kEpochLength, 65536, "EPOCH_LENGTH");
  expect_register(tb, reg::kBudget, 256, "BUDGET");
  expect_register(tb, reg::kWindow, 256, "WINDOW");
  expect_register(tb, reg::kLowMark, 4, "LOW_MARK");
  for (int w = 0; w < 4; w++) {
    expect_register(tb, reg::forced_base_lo(w), 0, "FORCED_BASE_LO");
    expect_register(tb, reg::forced_base_hi(w), 0, "FORCED_BASE_HI");
    expect_register(tb, reg::forced_size_log2(w), 12, "FORCED_SIZE_LOG2");
    expect_register(tb, reg::forced_ctrl(w), 0, "FORCED_CTRL");
  }
  for (int i = 0; i < 6; i++) expect_register(tb, reg::counter_lo(i), 0, "COUNTER_LO");

  // read-write fields keep what is written, unused bits read as zero
  struct Field {
    uint32_t addr;
    uint32_t mask;
    const char* name;
  } fields[] = {{reg::kIrqEnable, 0x3, "IRQ_ENABLE"},     {reg::kThreshold, 0x3f, "THRESHOLD"},
                {reg::kEpochLength, 0xffffffffu, "EPOCH_LENGTH"}, {reg::kBudget, 0xffff, "BUDGET"},
                {reg::kWindow, 0xffff, "WINDOW"},         {reg::kLowMark, 0xffff, "LOW_MARK"},
                {reg::forced_base_lo(2), 0xfffff000u, "FORCED_BASE_LO"},
                {reg::forced_base_hi(2), 0xffff, "FORCED_BASE_HI"},
                {reg::forced_size_log2(2), 0x3f, "FORCED_SIZE_LOG2"},
                {reg::forced_ctrl(2), 0x3, "FORCED_CTRL"}};
  for (auto& field : fields) {
    uint32_t pattern = static_cast<uint32_t>(tb.rng.next()) | 1u;
    tb.apb_write(field.addr, pattern);
    expect_register(tb, field.addr, pattern & field.mask, field.name);
  }
  tb.apb_write(reg::kPolicy, 2);
  expect_register(tb, reg::kPolicy, 2, "POLICY");
  tb.apb_write(reg::kPolicy, 3);
  expect_register(tb, reg::kPolicy, 2, "POLICY after a write of 3");

  // read-only registers ignore writes without an error
  bool error = true;
  tb.apb_write(reg::kId, 0, &error);
  if (error) ERROR("a write to ID completed with PSLVERR");
  expect_register(tb, reg::kId, 0x42584c32u, "ID after a write");

  // unmapped offsets
  for (uint32_t addr : {0x038u, 0x03cu, 0x080u, 0x0fcu, 0x130u, 0xffcu}) {
    error = false;
    uint32_t value = tb.apb_read(addr, &error);
    if (!error || value != 0) ERROR("read of unmapped offset %#x gave %#x, PSLVERR %d", addr, value, error);
    error = false;
    tb.apb_write(addr, 0xffffffffu, &error);
    if (!error) ERROR("write of unmapped offset %#x completed without PSLVERR", addr);
  }

  // counter snapshot and clear
  uint64_t line = tb.fresh_line(5);
  do_load(tb, 0, line * kLineBytes);
  do_load(tb, 1, line * kLineBytes + 32);
  if (read_counter(tb, 0) + read_counter(tb, 1) != 2) ERROR("two reads are not counted as two hits or misses");
  tb.apb_write(reg::kCtrl, 1);
  expect_register(tb, reg::counter_lo(0), 0, "hits after COUNTER_CLEAR");
  expect_register(tb, reg::counter_lo(1), 0, "misses after COUNTER_CLEAR");
  expect_register(tb, reg::kCtrl, 0, "CTRL");
  tb.drain();
}

BXW_TEST(basic_read_write) {
  boot(tb);
  for (auto& cache : tb.l1) cache->settings.caching = false;
  uint32_t set = static_cast<uint32_t>(tb.rng.range(0, kCfg.sets - 1));
  std::vector<uint64_t> lines;
  for (int i = 0; i < kCfg.ways + 3; i++) lines.push_back(tb.fresh_line(set));
  uint64_t a = lines[0] * kLineBytes;
  uint64_t b = lines[1] * kLineBytes;

  do_load(tb, 0, a + 32 + 5);
  expect_counters(tb, 0, 1, "read miss");
  do_load(tb, 0, a + 64);
  expect_counters(tb, 1, 1, "read hit");

  Sector data = random_sector(tb.rng);
  do_store(tb, 1, a + 32, 0xffffffffu, data);
  Completion own = do_load(tb, 1, a + 32);
  if (std::memcmp(own.data.b, data.b, kSectorBytes))
    ERROR("sm1 does not read back its own full-sector store");
  do_store(tb, 2, a + 96, 0x0f0f00f1u, random_sector(tb.rng));
  do_store(tb, 3, a + 96, 0x80000000u, random_sector(tb.rng));
  expect_counters(tb, 5, 1, "store hits");
  tb.l1[0]->acquire();
  do_load(tb, 0, a + 32);
  do_load(tb, 2, a + 96);

  // store miss, then back-to-back stores and reads from one sm
  do_store(tb, 2, b, 0x00ff00ffu, random_sector(tb.rng));
  expect_counters(tb, 7, 2, "store miss");
  for (int i = 0; i < 6; i++) {
    tb.l1[4 % kCfg.num_sm]->store(b + 32 * (i % 4), random_mask(tb.rng), random_sector(tb.rng));
    tb.l1[4 % kCfg.num_sm]->load(b + 32 * ((i + 1) % 4));
  }
  wait_quiet(tb, 4 % kCfg.num_sm);

  // reserved scope
  do_load(tb, 5 % kCfg.num_sm, a, kScopeRsvd, kAllowBadRequest);
  do_store(tb, 5 % kCfg.num_sm, a, 0xffffffffu, random_sector(tb.rng), kScopeRsvd, kAllowBadRequest);

  // evict both dirty lines through the rest of the set, then read them back
  for (size_t i = 2; i < lines.size(); i++) do_load(tb, static_cast<int>(i) % kCfg.num_sm, lines[i] * kLineBytes);
  tb.drain();
  for (int s = 0; s < 4; s++) {
    do_load(tb, 6 % kCfg.num_sm, a + 32 * s);
    do_load(tb, 7 % kCfg.num_sm, b + 32 * s);
  }
  finish(tb);
}

BXW_TEST(write_zero_mask) {
  boot(tb);
  for (auto& cache : tb.l1) cache->settings.caching = false;
  uint64_t addr = tb.fresh_line(8) * kLineBytes;
  do_load(tb, 0, addr);
  do_store(tb, 1, addr + 32, 0, random_sector(tb.rng));
  do_store(tb, 3, tb.fresh_line(8) * kLineBytes, 0, random_sector(tb.rng));
  for (int s = 0; s < 4; s++) do_load(tb, 4, addr + 32 * static_cast<uint64_t>(s));
  finish(tb, {line_of(addr)});
}

BXW_TEST(random_mixed) {
  boot(tb);
  tb.apb_write(reg::kPolicy, reg::kPolicyAdaptive);
  TrafficMix mix;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 120 : 400;
  RandomTraffic traffic(tb, mix, 6, kCfg.ways + 4, 4);
  set_forced_window(tb, 0, traffic.lines()[0] * kLineBytes, 12, true);
  traffic.start();
  tb.run_until([&] { return traffic.done(); }, 400000, "random traffic to be issued");
  finish(tb, traffic.atomic_lines());
}

static void read_write_traffic(Tb& tb, int ops_large, int ops_small) {
  boot(tb);
  TrafficMix mix;
  mix.atomic = 0;
  mix.system = 0;
  mix.cta = 0.2;
  mix.ops_per_sm = kCfg.num_sm == 32 ? ops_large : ops_small;
  RandomTraffic traffic(tb, mix, 5, kCfg.ways + 3, 0);
  for (auto& cache : tb.l1) cache->settings.rsp_ready = 0.6;
  tb.mem.settings.ar_ready = 0.6;
  tb.mem.settings.aw_ready = 0.6;
  tb.mem.settings.w_ready = 0.6;
  tb.mem.settings.max_latency = 200;
  traffic.start();
  tb.run_until([&] { return traffic.done(); }, 1000000, "random traffic to be issued");
  finish(tb);
}

BXW_TEST(random_read_write) { read_write_traffic(tb, 150, 500); }

BXW_TEST(random_read_write_long) { read_write_traffic(tb, 600, 2000); }

BXW_TEST(random_inclusive) {
  boot(tb);
  TrafficMix mix;
  mix.atomic = 0.05;
  mix.store = 0.35;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 120 : 400;
  mix.issue_rate = 0.7;
  RandomTraffic traffic(tb, mix, 3, kCfg.ways / 2, 2);
  for (auto& cache : tb.l1) cache->settings.rsp_ready = 0.5;
  tb.mem.settings.ar_ready = 0.5;
  tb.mem.settings.w_ready = 0.5;
  traffic.start();
  tb.run_until([&] { return traffic.done(); }, 400000, "random traffic to be issued");
  finish(tb, traffic.atomic_lines());
  uint64_t tracked = 0;
  uint64_t invalidations = 0;
  for (auto& cache : tb.l1) {
    tracked += cache->tracked_reads;
    invalidations += cache->invalidations;
  }
  const auto& counts = tb.monitor.counts;
  if (!tracked || !invalidations || !counts.store_waits || !counts.quiet_tracked)
    ERROR("inclusive traffic gave %llu tracked reads, %llu invalidations, %llu stores that waited for one and %llu "
          "quiet reads",
          (unsigned long long)tracked, (unsigned long long)invalidations, (unsigned long long)counts.store_waits,
          (unsigned long long)counts.quiet_tracked);
}

BXW_TEST(random_exclusive) {
  boot(tb);
  tb.apb_write(reg::kPolicy, reg::kPolicyExclusive);
  TrafficMix mix;
  mix.load = 0.6;
  mix.store = 0.2;
  mix.atomic = 0.04;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 120 : 400;
  RandomTraffic traffic(tb, mix, 4, kCfg.ways + 2, 2);
  for (auto& cache : tb.l1) cache->settings.capacity = 12;
  traffic.start();
  tb.run_until([&] { return traffic.done(); }, 400000, "random traffic to be issued");
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb, traffic.atomic_lines());
  uint64_t hinted = 0;
  uint64_t fills = 0;
  for (auto& cache : tb.l1) {
    hinted += cache->hinted_reads;
    fills += cache->victim_fills;
  }
  if (hinted == 0 || fills == 0 || tb.monitor.counts.quiet_hinted == 0)
    ERROR("forced exclusive traffic gave %llu hinted reads, %llu victim fills and %llu quiet reads",
          (unsigned long long)hinted, (unsigned long long)fills, (unsigned long long)tb.monitor.counts.quiet_hinted);
}
