#include <map>
#include <set>
#include <string>
#include <vector>

// the header is generated from the specification; the harness build has no include path for sw/
#include "../../sw/bxw_regs.h"
#include "Vbxw_top.h"
#include "log.h"
#include "scenario.h"

namespace {

struct Register {
  std::string name;
  uint32_t offset;
  unsigned access;
  uint32_t reset;
  uint32_t used;
};

constexpr int kWindows = static_cast<int>(BXW_FORCED_WINDOWS);
constexpr int kCounters = static_cast<int>(BXW_COUNTERS);

uint32_t build_value() { return kCfg.num_sm == 32 ? BXW_BUILD_VALUE_LARGE : BXW_BUILD_VALUE_SMALL; }

std::vector<Register> register_map() {
  std::vector<Register> map = {
      {"ID", BXW_ID_OFFSET, BXW_ID_ACCESS, BXW_ID_VALUE, BXW_ID_USED_MASK},
      {"BUILD", BXW_BUILD_OFFSET, BXW_BUILD_ACCESS, build_value(), BXW_BUILD_USED_MASK},
      {"CTRL", BXW_CTRL_OFFSET, BXW_CTRL_ACCESS, BXW_CTRL_RESET, BXW_CTRL_USED_MASK},
      {"STATUS", BXW_STATUS_OFFSET, BXW_STATUS_ACCESS, BXW_STATUS_RESET, BXW_STATUS_USED_MASK},
      {"ERR_STATUS", BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_ACCESS, BXW_ERR_STATUS_RESET, BXW_ERR_STATUS_USED_MASK},
      {"IRQ_ENABLE", BXW_IRQ_ENABLE_OFFSET, BXW_IRQ_ENABLE_ACCESS, BXW_IRQ_ENABLE_RESET, BXW_IRQ_ENABLE_USED_MASK},
      {"ERR_ADDR_LO", BXW_ERR_ADDR_LO_OFFSET, BXW_ERR_ADDR_LO_ACCESS, BXW_ERR_ADDR_LO_RESET,
       BXW_ERR_ADDR_LO_USED_MASK},
      {"ERR_ADDR_HI", BXW_ERR_ADDR_HI_OFFSET, BXW_ERR_ADDR_HI_ACCESS, BXW_ERR_ADDR_HI_RESET,
       BXW_ERR_ADDR_HI_USED_MASK},
      {"POLICY", BXW_POLICY_OFFSET, BXW_POLICY_ACCESS, BXW_POLICY_RESET, BXW_POLICY_USED_MASK},
      {"THRESHOLD", BXW_THRESHOLD_OFFSET, BXW_THRESHOLD_ACCESS, BXW_THRESHOLD_RESET, BXW_THRESHOLD_USED_MASK},
      {"EPOCH_LENGTH", BXW_EPOCH_LENGTH_OFFSET, BXW_EPOCH_LENGTH_ACCESS, BXW_EPOCH_LENGTH_RESET,
       BXW_EPOCH_LENGTH_USED_MASK},
      {"BUDGET", BXW_BUDGET_OFFSET, BXW_BUDGET_ACCESS, BXW_BUDGET_RESET, BXW_BUDGET_USED_MASK},
      {"WINDOW", BXW_WINDOW_OFFSET, BXW_WINDOW_ACCESS, BXW_WINDOW_RESET, BXW_WINDOW_USED_MASK},
      {"LOW_MARK", BXW_LOW_MARK_OFFSET, BXW_LOW_MARK_ACCESS, BXW_LOW_MARK_RESET, BXW_LOW_MARK_USED_MASK}};
  for (int w = 0; w < kWindows; w++) {
    std::string index = "(" + std::to_string(w) + ")";
    map.push_back({"FORCED_BASE_LO" + index, BXW_FORCED_BASE_LO_OFFSET(w), BXW_FORCED_BASE_LO_ACCESS,
                   BXW_FORCED_BASE_LO_RESET, BXW_FORCED_BASE_LO_USED_MASK});
    map.push_back({"FORCED_BASE_HI" + index, BXW_FORCED_BASE_HI_OFFSET(w), BXW_FORCED_BASE_HI_ACCESS,
                   BXW_FORCED_BASE_HI_RESET, BXW_FORCED_BASE_HI_USED_MASK});
    map.push_back({"FORCED_SIZE_LOG2" + index, BXW_FORCED_SIZE_LOG2_OFFSET(w), BXW_FORCED_SIZE_LOG2_ACCESS,
                   BXW_FORCED_SIZE_LOG2_RESET, BXW_FORCED_SIZE_LOG2_USED_MASK});
    map.push_back({"FORCED_CTRL" + index, BXW_FORCED_CTRL_OFFSET(w), BXW_FORCED_CTRL_ACCESS, BXW_FORCED_CTRL_RESET,
                   BXW_FORCED_CTRL_USED_MASK});
  }
  for (int i = 0; i < kCounters; i++) {
    std::string index = "(" + std::to_string(i) + ")";
    map.push_back({"COUNTER_LO" + index, BXW_COUNTER_LO_OFFSET(i), BXW_COUNTER_LO_ACCESS, BXW_COUNTER_LO_RESET,
                   BXW_COUNTER_LO_USED_MASK});
    map.push_back({"COUNTER_HI" + index, BXW_COUNTER_HI_OFFSET(i), BXW_COUNTER_HI_ACCESS, BXW_COUNTER_HI_RESET,
                   BXW_COUNTER_HI_USED_MASK});
  }
  return map;
}

// an apb transfer with chosen PSTRB and PPROT, which the harness drives as 0xf and 0
uint32_t apb_raw(Tb& tb, bool write, uint32_t addr, uint32_t data, uint32_t strobe, uint32_t prot, bool* slverr) {
  Vbxw_top* top = tb.top;
  top->apb_psel_i = 1;
  top->apb_penable_i = 0;
  top->apb_pwrite_i = write;
  top->apb_paddr_i = addr;
  top->apb_pwdata_i = data;
  top->apb_pstrb_i = strobe;
  top->apb_pprot_i = prot;
  tb.step();
  top->apb_penable_i = 1;
  top->clk_i = 0;
  top->eval();
  bool ready = top->apb_pready_o;
  uint32_t value = top->apb_prdata_o;
  *slverr = top->apb_pslverr_o;
  tb.step();
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  top->apb_pwrite_i = 0;
  top->apb_pstrb_i = 0xf;
  top->apb_pprot_i = 0;
  if (!ready) ERROR("apb: PREADY low in the access phase to %#x", addr);
  return value;
}

void expect_value(Tb& tb, uint32_t offset, uint32_t expected, const std::string& what) {
  uint32_t value = tb.apb_read(offset);
  if (value != expected) ERROR("%s reads %#x, expected %#x", what.c_str(), value, expected);
}

// counter i as LO then HI, so HI returns the snapshot taken by this LO read
uint64_t counter(Tb& tb, int index) {
  uint64_t low = tb.apb_read(BXW_COUNTER_LO_OFFSET(index));
  uint64_t high = tb.apb_read(BXW_COUNTER_HI_OFFSET(index));
  return (high << 32) | low;
}

struct Counts {
  uint64_t value[BXW_COUNTERS] = {};
  uint64_t hits() const { return value[BXW_COUNTER_HITS]; }
  uint64_t misses() const { return value[BXW_COUNTER_MISSES]; }
};

Counts read_counts(Tb& tb) {
  Counts counts;
  for (int i = 0; i < kCounters; i++) counts.value[i] = counter(tb, i);
  return counts;
}

const char* counter_name(int index) {
  static const char* names[] = {"hits", "misses", "back-invalidations", "victim fills kept", "victim fills dropped",
                                "write-backs"};
  return names[index];
}

// expected increments, -1 where a step makes no claim
void expect_delta(const Counts& before, const Counts& after, const std::vector<int64_t>& delta, const char* step) {
  for (int i = 0; i < kCounters; i++) {
    if (delta[i] < 0) continue;
    uint64_t seen = after.value[i] - before.value[i];
    if (seen != static_cast<uint64_t>(delta[i]))
      ERROR("%s: %s counter moved by %llu, expected %lld", step, counter_name(i), (unsigned long long)seen,
            (long long)delta[i]);
  }
}

// what the models saw, for the counters that have an independent count
struct Totals {
  uint64_t countable = 0;
  uint64_t invalidations = 0;
  uint64_t victim_acks = 0;
  uint64_t writebacks = 0;
  uint64_t outstanding = 0;
};

Totals totals(Tb& tb) {
  Totals sum;
  for (auto& cache : tb.l1) {
    sum.countable += cache->countable;
    sum.invalidations += cache->invalidations;
    sum.victim_acks += cache->victim_acks;
    sum.outstanding += static_cast<uint64_t>(cache->outstanding());
  }
  sum.writebacks = tb.mem.writeback_bursts;
  return sum;
}

// finish() of the other tests, with the counters compared from a clear made while the slice was idle
void finish_from_clear(Tb& tb, const Totals& at_clear, const std::vector<uint64_t>& extra_lines = {}) {
  if (!tb.drain()) return;
  std::set<uint64_t> lines = tb.ref.written_lines();
  for (uint64_t line : extra_lines) lines.insert(line);
  tb.flush(lines);
  tb.check(true);
  Counts counts = read_counts(tb);
  Totals now = totals(tb);
  uint64_t performed = now.countable - at_clear.countable;
  if (counts.hits() + counts.misses() != performed)
    ERROR("counters: %llu hits + %llu misses since the clear, %llu requests performed",
          (unsigned long long)counts.hits(), (unsigned long long)counts.misses(), (unsigned long long)performed);
  uint64_t invalidations = now.invalidations - at_clear.invalidations;
  if (counts.value[BXW_COUNTER_BACK_INVALIDATIONS] != invalidations)
    ERROR("counters: %llu back-invalidations since the clear, the L1s received %llu",
          (unsigned long long)counts.value[BXW_COUNTER_BACK_INVALIDATIONS], (unsigned long long)invalidations);
  uint64_t fills = counts.value[BXW_COUNTER_VICTIM_FILLS_KEPT] + counts.value[BXW_COUNTER_VICTIM_FILLS_DROPPED];
  if (fills != now.victim_acks - at_clear.victim_acks)
    ERROR("counters: %llu victim fills kept or dropped since the clear, %llu acknowledged", (unsigned long long)fills,
          (unsigned long long)(now.victim_acks - at_clear.victim_acks));
  if (counts.value[BXW_COUNTER_WRITE_BACKS] != now.writebacks - at_clear.writebacks)
    ERROR("counters: %llu write-backs since the clear, %llu write-back bursts on AXI",
          (unsigned long long)counts.value[BXW_COUNTER_WRITE_BACKS],
          (unsigned long long)(now.writebacks - at_clear.writebacks));
}

Totals clear_counters(Tb& tb) {
  tb.apb_write(BXW_CTRL_OFFSET, BXW_CTRL_COUNTER_CLEAR_MASK);
  return totals(tb);
}

uint64_t error_address(Tb& tb) {
  return tb.apb_read(BXW_ERR_ADDR_LO_OFFSET) | (uint64_t{tb.apb_read(BXW_ERR_ADDR_HI_OFFSET)} << 32);
}

void expect_irq(Tb& tb, bool level, const char* when) {
  if (static_cast<bool>(tb.top->irq_o) != level) ERROR("irq_o is %d %s, expected %d", tb.top->irq_o, when, level);
}

// a dirty line whose write-back gets SLVERR, evicted through its set
uint64_t writeback_error(Tb& tb, uint32_t set) {
  uint64_t line = tb.fresh_line(set);
  do_store(tb, 0, line * kLineBytes + 32, 0xffffffffu, random_sector(tb.rng));
  tb.mem.fail_write(line);
  tb.ref.exclude_line(line);
  for (int i = 0; i < 2 * kCfg.ways; i++) tb.l1[1 + i % (kCfg.num_sm - 1)]->load(tb.fresh_line(set) * kLineBytes);
  tb.drain();
  if (tb.mem.pending_write_errors()) ERROR("the dirty line in set %u was not written back", set);
  tb.run(2);
  return line * kLineBytes;
}

uint64_t fill_error(Tb& tb, uint32_t set) {
  uint64_t line = tb.fresh_line(set);
  tb.mem.fail_read(line);
  Completion failed = do_load(tb, 2, line * kLineBytes, kScopeGpu, kAllowBusError);
  if (failed.status != kStatusBusError) ERROR("a fill with SLVERR answered %s", status_name(failed.status));
  tb.run(2);
  return line * kLineBytes;
}

struct Flags {
  bool ok = false;
  bool tracked = false;
  bool hint = false;
};

Flags read_flags(Tb& tb, int sm, uint64_t addr, int scope = kScopeGpu) {
  Completion read = do_load(tb, sm, addr, scope);
  return {read.status == kStatusOk, read.tracked, read.hint};
}

void expect_mode(Tb& tb, int sm, uint64_t addr, bool exclusive, const char* what) {
  Flags flags = read_flags(tb, sm, addr);
  if (!flags.ok) return;
  if (exclusive && (!flags.hint || flags.tracked))
    ERROR("%s: read of %llx delivered %s, expected hinted (exclusive)", what, (unsigned long long)addr,
          flags.tracked ? "tracked" : "untracked without a hint");
  if (!exclusive && (!flags.tracked || flags.hint))
    ERROR("%s: read of %llx delivered %s, expected tracked (inclusive)", what, (unsigned long long)addr,
          flags.hint ? "hinted" : "untracked");
}

// a line of its own 4 KiB region, far from the lines of fresh_line()
uint64_t region_line(int region, int line_in_region = 0) {
  return ((0x7000000ULL + static_cast<uint64_t>(region)) << 5) + static_cast<uint64_t>(line_in_region);
}

// background traffic on lines of their own, with the foreground sms reading through to the slice
TrafficMix background_mix() {
  TrafficMix mix;
  mix.atomic = 0;
  mix.system = 0;
  mix.issue_rate = 0.3;
  mix.ops_per_sm = 1000000;
  return mix;
}

}  // namespace

BXW_TEST(regs_reset_access) {
  boot(tb);
  std::vector<Register> map = register_map();

  // the generated header against the offsets that the harness typed in
  std::map<std::string, uint32_t> typed = {
      {"ID", reg::kId},         {"BUILD", reg::kBuild},           {"CTRL", reg::kCtrl},
      {"STATUS", reg::kStatus}, {"ERR_STATUS", reg::kErrStatus},  {"IRQ_ENABLE", reg::kIrqEnable},
      {"ERR_ADDR_LO", reg::kErrAddrLo}, {"ERR_ADDR_HI", reg::kErrAddrHi}, {"POLICY", reg::kPolicy},
      {"THRESHOLD", reg::kThreshold},   {"EPOCH_LENGTH", reg::kEpochLength}, {"BUDGET", reg::kBudget},
      {"WINDOW", reg::kWindow},         {"LOW_MARK", reg::kLowMark}};
  for (int w = 0; w < kWindows; w++) {
    std::string index = "(" + std::to_string(w) + ")";
    typed["FORCED_BASE_LO" + index] = reg::forced_base_lo(w);
    typed["FORCED_BASE_HI" + index] = reg::forced_base_hi(w);
    typed["FORCED_SIZE_LOG2" + index] = reg::forced_size_log2(w);
    typed["FORCED_CTRL" + index] = reg::forced_ctrl(w);
  }
  for (int i = 0; i < kCounters; i++) {
    typed["COUNTER_LO(" + std::to_string(i) + ")"] = reg::counter_lo(i);
    typed["COUNTER_HI(" + std::to_string(i) + ")"] = reg::counter_hi(i);
  }
  if (typed.size() != map.size()) ERROR("the header lists %zu registers, the harness %zu", map.size(), typed.size());
  for (auto& entry : map)
    if (!typed.count(entry.name) || typed[entry.name] != entry.offset)
      ERROR("%s at %#x in the header, not where the harness has it", entry.name.c_str(), entry.offset);

  // the mapped words are exactly those that the unmapped list of the specification leaves
  std::set<uint32_t> mapped;
  for (auto& entry : map) mapped.insert(entry.offset);
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    bool listed_unmapped =
        offset == 0x038 || offset == 0x03c || (offset >= 0x080 && offset <= 0x0fc) || offset >= 0x130;
    if (listed_unmapped == static_cast<bool>(mapped.count(offset)))
      ERROR("offset %#x is %s in the header", offset, listed_unmapped ? "mapped" : "missing");
  }

  // build fields
  uint32_t build = tb.apb_read(BXW_BUILD_OFFSET);
  int mshr_log = 0;
  while ((1 << mshr_log) < kCfg.mshrs) mshr_log++;
  int bytes_log = 0;
  while ((1 << bytes_log) < kAxiBytes) bytes_log++;
  if ((build & BXW_BUILD_SMS_MASK) >> BXW_BUILD_SMS_SHIFT != static_cast<uint32_t>(kCfg.num_sm) ||
      (build & BXW_BUILD_WAYS_MASK) >> BXW_BUILD_WAYS_SHIFT != static_cast<uint32_t>(kCfg.ways) ||
      (build & BXW_BUILD_LOG2_MSHRS_MASK) >> BXW_BUILD_LOG2_MSHRS_SHIFT != static_cast<uint32_t>(mshr_log) ||
      (build & BXW_BUILD_LOG2_AXI_BYTES_PER_BEAT_MASK) >> BXW_BUILD_LOG2_AXI_BYTES_PER_BEAT_SHIFT !=
          static_cast<uint32_t>(bytes_log))
    ERROR("BUILD %#x does not describe the %s build", build, kCfg.name);

  // reset values; STATUS has INIT_DONE set once boot() has seen req_ready_o
  auto expected_after_boot = [&](const Register& entry) {
    return entry.offset == BXW_STATUS_OFFSET ? BXW_STATUS_INIT_DONE_MASK : entry.reset;
  };
  for (auto& entry : map) expect_value(tb, entry.offset, expected_after_boot(entry), entry.name + " after reset");

  // access types
  std::map<uint32_t, uint32_t> held;
  for (auto& entry : map) {
    uint32_t pattern = static_cast<uint32_t>(tb.rng.next());
    bool error = false;
    switch (entry.access) {
      case BXW_ACCESS_RO:
        tb.apb_write(entry.offset, ~expected_after_boot(entry), &error);
        if (error) ERROR("write to read-only %s completed with PSLVERR", entry.name.c_str());
        expect_value(tb, entry.offset, expected_after_boot(entry), entry.name + " after a write");
        break;
      case BXW_ACCESS_WO:
        tb.apb_write(entry.offset, pattern & ~BXW_CTRL_COUNTER_CLEAR_MASK, &error);
        if (error) ERROR("write to %s completed with PSLVERR", entry.name.c_str());
        expect_value(tb, entry.offset, 0, "write-only " + entry.name);
        break;
      case BXW_ACCESS_W1C:
        tb.apb_write(entry.offset, 0xffffffffu, &error);
        if (error) ERROR("write to %s completed with PSLVERR", entry.name.c_str());
        expect_value(tb, entry.offset, 0, entry.name + " after writing ones while clear");
        break;
      case BXW_ACCESS_RW: {
        if (entry.offset == BXW_POLICY_OFFSET) break;
        for (uint32_t value : {pattern, ~pattern, 0xffffffffu, 0u}) {
          tb.apb_write(entry.offset, value, &error);
          if (error) ERROR("write to %s completed with PSLVERR", entry.name.c_str());
          expect_value(tb, entry.offset, value & entry.used, entry.name + " after a write");
        }
        uint32_t kept = static_cast<uint32_t>(tb.rng.next()) & entry.used;
        tb.apb_write(entry.offset, kept);
        held[entry.offset] = kept;
        break;
      }
      default:
        ERROR("%s has an access type %u that the test does not know", entry.name.c_str(), entry.access);
    }
  }

  // every read-write register holds its own value
  for (auto& entry : held) expect_value(tb, entry.first, entry.second, "register at " + std::to_string(entry.first));

  // POLICY keeps its value on a write of 3
  for (uint32_t value : {BXW_POLICY_ADAPTIVE, BXW_POLICY_FORCED_EXCLUSIVE, BXW_POLICY_FORCED_INCLUSIVE}) {
    tb.apb_write(BXW_POLICY_OFFSET, value | 0xfffffffcu);
    expect_value(tb, BXW_POLICY_OFFSET, value, "POLICY");
    tb.apb_write(BXW_POLICY_OFFSET, 3);
    expect_value(tb, BXW_POLICY_OFFSET, value, "POLICY after a write of 3");
  }

  // PADDR[1:0], PSTRB and PPROT are ignored
  for (uint32_t base : {BXW_BUDGET_OFFSET, BXW_FORCED_BASE_LO_OFFSET(3), BXW_EPOCH_LENGTH_OFFSET}) {
    bool error = false;
    uint32_t used = base == BXW_BUDGET_OFFSET ? BXW_BUDGET_USED_MASK
                    : base == BXW_EPOCH_LENGTH_OFFSET ? BXW_EPOCH_LENGTH_USED_MASK
                                                      : BXW_FORCED_BASE_LO_USED_MASK;
    for (int trial = 0; trial < 4; trial++) {
      uint32_t value = static_cast<uint32_t>(tb.rng.next());
      uint32_t strobe = trial == 0 ? 0u : static_cast<uint32_t>(tb.rng.range(0, 15));
      apb_raw(tb, true, base + static_cast<uint32_t>(tb.rng.range(0, 3)), value, strobe,
              static_cast<uint32_t>(tb.rng.range(0, 7)), &error);
      if (error) ERROR("write to %#x with PSTRB %#x completed with PSLVERR", base, strobe);
      uint32_t seen = apb_raw(tb, false, base + static_cast<uint32_t>(tb.rng.range(0, 3)), 0, 0, 7, &error);
      if (error || seen != (value & used))
        ERROR("register at %#x reads %#x after a write of %#x with PSTRB %#x, expected %#x", base, seen, value, strobe,
              value & used);
      held[base] = value & used;
    }
  }

  // every unmapped word: PSLVERR, reads 0, changes nothing
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (mapped.count(offset)) continue;
    bool error = false;
    uint32_t address = offset + static_cast<uint32_t>(tb.rng.range(0, 3));
    uint32_t value = tb.apb_read(address, &error);
    if (!error || value != 0) ERROR("read of unmapped %#x gave %#x with PSLVERR %d", address, value, error);
    error = false;
    tb.apb_write(address, static_cast<uint32_t>(tb.rng.next()) | 1u, &error);
    if (!error) ERROR("write to unmapped %#x completed without PSLVERR", address);
  }
  for (auto& entry : held) expect_value(tb, entry.first, entry.second, "register at " + std::to_string(entry.first) +
                                                                           " after the unmapped writes");
  for (auto& entry : map)
    if (entry.access == BXW_ACCESS_RO)
      expect_value(tb, entry.offset, expected_after_boot(entry), entry.name + " after the unmapped writes");

  // a reset returns every register to its reset value, counters and error state included
  for (auto& entry : map)
    if (entry.access == BXW_ACCESS_RW) tb.apb_write(entry.offset, entry.reset);
  tb.apb_write(BXW_IRQ_ENABLE_OFFSET, BXW_IRQ_ENABLE_USED_MASK);
  uint64_t failed = tb.fresh_line(9);
  tb.mem.fail_read(failed);
  do_load(tb, 0, failed * kLineBytes, kScopeGpu, kAllowBusError);
  do_load(tb, 1, tb.fresh_line(9) * kLineBytes);
  tb.run(2);
  if (tb.apb_read(BXW_ERR_STATUS_OFFSET) == 0 || !tb.top->irq_o) ERROR("the fill error before the reset was not seen");
  for (auto& entry : held) tb.apb_write(entry.first, entry.second);
  boot(tb);
  for (auto& entry : map)
    expect_value(tb, entry.offset, expected_after_boot(entry), entry.name + " after a second reset");
  expect_irq(tb, false, "after a reset");

  for (auto& entry : map)
    if (entry.access == BXW_ACCESS_RW) tb.apb_write(entry.offset, entry.reset);
  do_load(tb, 0, tb.fresh_line(9) * kLineBytes);
  finish(tb);
}

BXW_TEST(regs_counters_directed) {
  boot(tb);
  for (auto& cache : tb.l1) cache->settings.caching = false;
  Totals at_clear = clear_counters(tb);
  Counts zero = read_counts(tb);
  expect_delta(Counts{}, zero, {0, 0, 0, 0, 0, 0}, "after reset");
  uint32_t first_set = static_cast<uint32_t>(200 % kCfg.sets);

  // primary miss, then hits by reads and a store
  Counts before = read_counts(tb);
  uint64_t a = tb.fresh_line(first_set) * kLineBytes;
  do_load(tb, 0, a);
  Counts after = read_counts(tb);
  expect_delta(before, after, {0, 1, -1, 0, 0, -1}, "read miss");
  before = after;
  do_load(tb, 1, a);
  do_store(tb, 2, a, 0x00ff00ffu, random_sector(tb.rng));
  do_load(tb, 3, a, kScopeCta);
  do_load(tb, 4, a, kScopeSystem);
  after = read_counts(tb);
  expect_delta(before, after, {4, 0, -1, 0, 0, -1}, "hits");

  // store miss
  before = after;
  uint64_t b = tb.fresh_line(first_set + 1) * kLineBytes;
  do_store(tb, 0, b + 64, 0xffffffffu, random_sector(tb.rng));
  after = read_counts(tb);
  expect_delta(before, after, {0, 1, -1, 0, 0, -1}, "store miss");

  // secondary misses on a line whose fill is held
  before = after;
  uint64_t c_line = tb.fresh_line(first_set + 2);
  uint64_t c = c_line * kLineBytes;
  tb.mem.hold_reads(c_line);
  tb.l1[0]->load(c);
  tb.l1[1]->load(c + 32);
  tb.l1[2]->store(c + 64, 0xf0f0f0f0u, random_sector(tb.rng));
  tb.l1[3]->load(c);
  tb.run_until([&] { return tb.mem.beats_left(c_line) == 1; }, 5000, "the held fill");
  tb.run(100);
  if (tb.l1[0]->quiet() || tb.l1[3]->quiet()) ERROR("secondary misses: a request completed before its fill");
  tb.mem.release_reads(c_line);
  tb.drain();
  after = read_counts(tb);
  expect_delta(before, after, {0, 4, -1, 0, 0, -1}, "primary and secondary misses");

  // a miss replayed while every mshr is busy counts once, and a hit goes on meanwhile
  before = after;
  uint64_t d_line = tb.fresh_line(first_set + 3);
  MshrWall wall(tb);
  if (wall.build(1, set_hash(d_line))) {
    auto replayed = tracker();
    tb.l1[0]->load(d_line * kLineBytes, kScopeGpu, handler_of(replayed));
    tb.run(300);
    do_load(tb, 0, a);
    uint64_t released = tb.cycle;
    wall.release_all();
    tb.run_until([&] { return replayed->done; }, 20000, "the replayed miss");
    tb.drain();
    if (tb.mem.first_ar(d_line) < released)
      ERROR("replayed miss: the read was sent before any MSHR was free, so the case was not reached");
    after = read_counts(tb);
    expect_delta(before, after, {1, kCfg.mshrs + 1, -1, 0, 0, -1}, "replayed miss");
  }

  // a miss whose fill fails still counts
  before = read_counts(tb);
  uint64_t e_line = tb.fresh_line(first_set + 4);
  tb.mem.fail_read(e_line);
  tb.l1[0]->load(e_line * kLineBytes, kScopeGpu, nullptr, kAllowBusError);
  tb.l1[1]->load(e_line * kLineBytes + 96, kScopeGpu, nullptr, kAllowBusError | kAllowOk);
  tb.drain();
  after = read_counts(tb);
  expect_delta(before, after, {0, 2, -1, 0, 0, -1}, "failed fill");

  // bad requests are neither hits nor misses
  before = after;
  do_load(tb, 5, a, kScopeRsvd, kAllowBadRequest);
  do_store(tb, 5, a, 0xffu, random_sector(tb.rng), kScopeRsvd, kAllowBadRequest);
  do_atomic(tb, 5, a + 2, kAmoAdd, 0, 1, 0, kScopeGpu, kAllowBadRequest);
  do_atomic(tb, 5, a, kAmoAdd, 0, 1, 0, kScopeRsvd, kAllowBadRequest);
  after = read_counts(tb);
  expect_delta(before, after, {0, 0, -1, 0, 0, -1}, "bad requests");

  // victim fills of a sector valid in the slice or from a later epoch are dropped
  before = after;
  Completion current = do_load(tb, 6, a);
  before.value[BXW_COUNTER_HITS]++;
  for (uint64_t epoch : {tb.l1[6]->epoch(), tb.l1[6]->epoch() + 3}) {
    auto fill = tracker();
    tb.l1[6]->raw_victim_fill(a, current.data, epoch, handler_of(fill));
    tb.run_until([&] { return fill->done; }, 5000, "a victim fill acknowledge");
  }
  after = read_counts(tb);
  expect_delta(before, after, {0, 0, -1, 0, 2, -1}, "dropped victim fills");

  // write-backs of dirty victims, counted as the bursts seen on AXI
  before = after;
  uint32_t set = set_hash(line_of(b));
  uint64_t bursts = tb.mem.writeback_bursts;
  for (int i = 0; i < 4 * kCfg.ways; i++) tb.l1[1 + i % (kCfg.num_sm - 1)]->load(tb.fresh_line(set) * kLineBytes);
  tb.drain();
  after = read_counts(tb);
  uint64_t new_bursts = tb.mem.writeback_bursts - bursts;
  if (new_bursts == 0) ERROR("write-backs: %d misses into the set of a dirty line wrote nothing back", 4 * kCfg.ways);
  expect_delta(before, after, {0, 4 * kCfg.ways, -1, 0, 0, static_cast<int64_t>(new_bursts)}, "write-backs");

  // COUNTER_CLEAR clears every counter and snapshot
  tb.apb_write(BXW_CTRL_OFFSET, 0xfffffffeu);
  Counts kept = read_counts(tb);
  if (kept.hits() == 0 || kept.misses() == 0) ERROR("a CTRL write without COUNTER_CLEAR cleared counters");
  tb.apb_write(BXW_CTRL_OFFSET, BXW_CTRL_COUNTER_CLEAR_MASK);
  for (int i = 0; i < kCounters; i++) {
    expect_value(tb, BXW_COUNTER_HI_OFFSET(i), 0, std::string("snapshot of the ") + counter_name(i) + " after a clear");
    expect_value(tb, BXW_COUNTER_LO_OFFSET(i), 0, std::string(counter_name(i)) + " after a clear");
  }
  at_clear = totals(tb);
  finish_from_clear(tb, at_clear, {line_of(a), line_of(b), c_line});
}

BXW_TEST(regs_counters_traffic) {
  boot(tb);
  TrafficMix mix;
  mix.atomic = 0;
  mix.system = 0;
  mix.cta = 0.2;
  mix.ops_per_sm = kCfg.num_sm == 32 ? 150 : 500;
  RandomTraffic traffic(tb, mix, 4, kCfg.ways + 3, 0);
  for (auto& cache : tb.l1) cache->settings.rsp_ready = 0.6;
  tb.mem.settings.ar_ready = 0.6;
  tb.mem.settings.w_ready = 0.6;
  traffic.start();

  Counts last;
  bool cleared = false;
  uint64_t responses_at_clear = 0;
  uint64_t outstanding_at_clear = 0;
  int samples = 0;
  uint64_t clear_after = static_cast<uint64_t>(tb.rng.range(1500, 3000));
  uint64_t start = tb.cycle;
  while (!traffic.done()) {
    tb.run(static_cast<uint64_t>(tb.rng.range(100, 400)));
    if (!cleared && tb.cycle - start > clear_after) {
      tb.apb_write(BXW_CTRL_OFFSET, BXW_CTRL_COUNTER_CLEAR_MASK);
      Totals now = totals(tb);
      responses_at_clear = now.countable;
      outstanding_at_clear = now.outstanding;
      cleared = true;
      last = Counts{};
    }

    // LO reads of two counters ahead of both HI reads; each HI returns its own snapshot
    Totals early = totals(tb);
    Counts seen;
    int order = static_cast<int>(tb.rng.range(0, kCounters - 1));
    for (int k = 0; k < kCounters; k += 2) {
      int first = (order + k) % kCounters;
      int second = (order + k + 1) % kCounters;
      uint64_t first_low = tb.apb_read(BXW_COUNTER_LO_OFFSET(first));
      uint64_t second_low = tb.apb_read(BXW_COUNTER_LO_OFFSET(second));
      uint64_t second_high = tb.apb_read(BXW_COUNTER_HI_OFFSET(second));
      uint64_t first_high = tb.apb_read(BXW_COUNTER_HI_OFFSET(first));
      seen.value[first] = (first_high << 32) | first_low;
      seen.value[second] = (second_high << 32) | second_low;
    }
    Totals late = totals(tb);
    samples++;

    // counters only count up, and hits plus misses lie between what has been answered and what is in flight
    for (int i = 0; i < kCounters; i++)
      if (seen.value[i] < last.value[i])
        ERROR("%s counter went back from %llu to %llu", counter_name(i), (unsigned long long)last.value[i],
              (unsigned long long)seen.value[i]);
    uint64_t counted = seen.hits() + seen.misses();
    uint64_t answered = early.countable - responses_at_clear;
    uint64_t lower = answered > outstanding_at_clear ? answered - outstanding_at_clear : 0;
    uint64_t upper = late.countable - responses_at_clear + late.outstanding;
    if (!cleared) lower = answered;
    if (counted < lower || counted > upper)
      ERROR("hits + misses = %llu, outside [%llu, %llu] from the requests answered and in flight%s",
            (unsigned long long)counted, (unsigned long long)lower, (unsigned long long)upper,
            cleared ? " since the clear" : "");
    last = seen;
  }
  if (!cleared) ERROR("the traffic ended before COUNTER_CLEAR was written");
  if (samples < 4) ERROR("only %d counter samples were taken during traffic", samples);

  // a clear while idle gives exact totals for the rest
  tb.drain();
  Totals at_clear = clear_counters(tb);
  finish_from_clear(tb, at_clear);
}

BXW_TEST(regs_counters_atomics) {
  boot(tb);
  for (auto& cache : tb.l1) cache->settings.caching = false;
  Totals at_clear = clear_counters(tb);
  uint64_t word = tb.fresh_line(210 % kCfg.sets) * kLineBytes;

  // gpu- and cta-scope atomics are hits or misses
  Counts before = read_counts(tb);
  do_atomic(tb, 0, word, kAmoAdd, 0, 5);
  Counts after = read_counts(tb);
  expect_delta(before, after, {0, 1, -1, 0, 0, -1}, "atomic miss");
  before = after;
  do_atomic(tb, 1, word, kAmoMaxU, 1, 9, 0, kScopeCta);
  do_atomic(tb, 2, word + 8, kAmoCas, 1, 3, 0);
  after = read_counts(tb);
  expect_delta(before, after, {2, 0, -1, 0, 0, -1}, "atomic hits");

  // system-scope atomics are not counted, and write-throughs are not write-backs
  before = after;
  uint64_t atomics = tb.mem.atomic_count;
  uint64_t throughs = tb.mem.writethrough_bursts;
  uint64_t bursts = tb.mem.writeback_bursts;
  do_atomic(tb, 3, word + 16, kAmoAdd, 1, 7, 0, kScopeSystem);
  do_store(tb, 4, word + 32, 0xffu, random_sector(tb.rng), kScopeSystem);
  tb.drain();
  after = read_counts(tb);
  if (tb.mem.atomic_count != atomics + 1) ERROR("the system-scope atomic did not reach AXI");
  if (tb.mem.writethrough_bursts != throughs + 1) ERROR("the system-scope store gave no write-through");
  expect_delta(before, after, {-1, -1, -1, 0, 0, static_cast<int64_t>(tb.mem.writeback_bursts - bursts)},
               "system scope");
  uint64_t counted = (after.hits() + after.misses()) - (before.hits() + before.misses());
  if (counted != 1) ERROR("system scope: %llu hits and misses for one system-scope store", (unsigned long long)counted);
  finish_from_clear(tb, at_clear, {line_of(word)});
}

BXW_TEST(regs_counters_invalidations) {
  boot(tb);
  for (auto& cache : tb.l1) cache->settings.caching = false;
  Totals at_clear = clear_counters(tb);
  uint64_t line = tb.fresh_line(220 % kCfg.sets);
  uint64_t addr = line * kLineBytes;

  // every sm holds a tracked copy, so one store sends NumSm - 1 invalidations close together
  for (int round = 0; round < 3; round++) {
    for (int sm = 0; sm < kCfg.num_sm; sm++) expect_tracked(do_load(tb, sm, addr), "invalidation count");
    Counts before = read_counts(tb);
    Totals sent = totals(tb);
    do_store(tb, round % kCfg.num_sm, addr, 0xffu, random_sector(tb.rng));
    tb.drain();
    Counts after = read_counts(tb);
    uint64_t received = totals(tb).invalidations - sent.invalidations;
    if (received != static_cast<uint64_t>(kCfg.num_sm - 1))
      ERROR("round %d: the L1s received %llu invalidations for one store to a line that every sm tracked", round,
            (unsigned long long)received);
    expect_delta(before, after, {-1, -1, static_cast<int64_t>(received), -1, -1, -1}, "invalidations");
  }

  // invalidations of evicted tracked lines
  Counts before = read_counts(tb);
  Totals sent = totals(tb);
  uint32_t set = set_hash(line);
  for (int sm = 0; sm < 4; sm++) do_load(tb, sm, addr + 32);
  for (int i = 0; i < 4 * kCfg.ways; i++) tb.l1[4 + i % (kCfg.num_sm - 4)]->load(tb.fresh_line(set) * kLineBytes);
  tb.drain();
  Counts after = read_counts(tb);
  uint64_t received = totals(tb).invalidations - sent.invalidations;
  if (received == 0) ERROR("evicting a tracked line sent no invalidation");
  expect_delta(before, after, {-1, -1, static_cast<int64_t>(received), -1, -1, -1}, "eviction invalidations");
  finish_from_clear(tb, at_clear);
}

BXW_TEST(regs_counters_victim) {
  boot(tb);
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_FORCED_EXCLUSIVE);
  for (auto& cache : tb.l1) cache->settings.caching = false;
  Totals at_clear = clear_counters(tb);
  uint64_t addr = tb.fresh_line(230 % kCfg.sets) * kLineBytes + 32;

  // a hinted hit on a clean sector drops it, so its own fill in the same epoch is kept
  do_load(tb, 1, addr);
  Completion hinted = do_load(tb, 0, addr);
  if (hinted.status == kStatusOk && !hinted.hint) ERROR("exclusive hit on a clean sector not hinted");
  Counts before = read_counts(tb);
  auto fill = tracker();
  tb.l1[0]->raw_victim_fill(addr, hinted.data, hinted.epoch, handler_of(fill));
  tb.run_until([&] { return fill->done; }, 5000, "the victim fill acknowledge");
  Counts after = read_counts(tb);
  expect_delta(before, after, {0, 0, 0, 1, 0, -1}, "kept victim fill");

  // the sector is valid again, so a second fill is dropped
  before = after;
  auto again = tracker();
  tb.l1[0]->raw_victim_fill(addr, hinted.data, hinted.epoch, handler_of(again));
  tb.run_until([&] { return again->done; }, 5000, "the victim fill acknowledge");
  after = read_counts(tb);
  expect_delta(before, after, {0, 0, 0, 0, 1, -1}, "dropped victim fill");

  // the kept data reads back
  Completion back = do_load(tb, 2, addr);
  if (back.status == kStatusOk && !same_bytes(back.data, hinted.data)) ERROR("the kept victim fill did not read back");
  finish_from_clear(tb, at_clear);
}

BXW_TEST(regs_errors_irq) {
  boot(tb);
  uint32_t set = static_cast<uint32_t>(240 % kCfg.sets);

  // a fill error with only the write-back interrupt enabled
  tb.apb_write(BXW_IRQ_ENABLE_OFFSET, BXW_IRQ_ENABLE_WB_ERROR_MASK);
  uint64_t first = fill_error(tb, set);
  expect_value(tb, BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_FILL_ERROR_MASK, "ERR_STATUS after a fill error");
  if (error_address(tb) != first)
    ERROR("ERR_ADDR %llx, expected %llx", (unsigned long long)error_address(tb), (unsigned long long)first);
  for (int i = 0; i < 4; i++, tb.step()) expect_irq(tb, false, "with FILL_ERROR set and only WB_ERROR enabled");

  // irq_o follows IRQ_ENABLE one cycle after the register changes
  tb.apb_write(BXW_IRQ_ENABLE_OFFSET, BXW_IRQ_ENABLE_WB_ERROR_MASK | BXW_IRQ_ENABLE_FILL_ERROR_MASK);
  expect_irq(tb, false, "in the cycle after the IRQ_ENABLE write");
  tb.step();
  expect_irq(tb, true, "two cycles after the IRQ_ENABLE write");
  for (int i = 0; i < 4; i++, tb.step()) expect_irq(tb, true, "while FILL_ERROR and its enable are set");

  // later errors keep the first address
  fill_error(tb, set + 1);
  writeback_error(tb, set + 2);
  uint32_t status = tb.apb_read(BXW_ERR_STATUS_OFFSET);
  uint32_t both = BXW_ERR_STATUS_WB_ERROR_MASK | BXW_ERR_STATUS_FILL_ERROR_MASK;
  if (status != (both | (1u << BXW_ERR_STATUS_WB_ERROR_COUNT_SHIFT)))
    ERROR("ERR_STATUS %#x after fill, fill and write-back errors", status);
  if (error_address(tb) != first)
    ERROR("ERR_ADDR moved to %llx while errors were set", (unsigned long long)error_address(tb));

  // writes of zeros, and of ones outside the status bits, clear nothing
  tb.apb_write(BXW_ERR_STATUS_OFFSET, 0);
  tb.apb_write(BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_WB_ERROR_COUNT_MASK);
  expect_value(tb, BXW_ERR_STATUS_OFFSET, status, "ERR_STATUS after writes without status bits");

  // clearing FILL_ERROR alone leaves WB_ERROR, its count and the address
  tb.apb_write(BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_FILL_ERROR_MASK);
  expect_value(tb, BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_WB_ERROR_MASK | (1u << BXW_ERR_STATUS_WB_ERROR_COUNT_SHIFT),
               "ERR_STATUS after clearing FILL_ERROR");
  expect_irq(tb, true, "with WB_ERROR and its enable set");
  fill_error(tb, set + 3);
  if (error_address(tb) != first)
    ERROR("ERR_ADDR reloaded to %llx while WB_ERROR was still set", (unsigned long long)error_address(tb));

  // irq_o falls one cycle after IRQ_ENABLE is cleared
  tb.apb_write(BXW_IRQ_ENABLE_OFFSET, 0);
  expect_irq(tb, true, "in the cycle after IRQ_ENABLE was cleared");
  tb.step();
  expect_irq(tb, false, "two cycles after IRQ_ENABLE was cleared");

  // clearing both bits clears the count, and the next error loads its own address
  tb.apb_write(BXW_ERR_STATUS_OFFSET, both);
  expect_value(tb, BXW_ERR_STATUS_OFFSET, 0, "ERR_STATUS after clearing both bits");
  tb.apb_write(BXW_IRQ_ENABLE_OFFSET, BXW_IRQ_ENABLE_WB_ERROR_MASK);
  uint64_t second = writeback_error(tb, set + 4);
  if (error_address(tb) != second)
    ERROR("ERR_ADDR %llx after the first error since the clear, expected %llx", (unsigned long long)error_address(tb),
          (unsigned long long)second);
  expect_value(tb, BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_WB_ERROR_MASK | (1u << BXW_ERR_STATUS_WB_ERROR_COUNT_SHIFT),
               "ERR_STATUS after one write-back error");
  expect_irq(tb, true, "with WB_ERROR and its enable set");

  // the count follows every write-back error
  writeback_error(tb, set + 5);
  writeback_error(tb, set + 6);
  expect_value(tb, BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_WB_ERROR_MASK | (3u << BXW_ERR_STATUS_WB_ERROR_COUNT_SHIFT),
               "ERR_STATUS after three write-back errors");
  if (error_address(tb) != second) ERROR("ERR_ADDR moved while WB_ERROR was set");

  // irq_o falls one cycle after the W1C clear
  tb.apb_write(BXW_ERR_STATUS_OFFSET, BXW_ERR_STATUS_WB_ERROR_MASK);
  expect_irq(tb, true, "in the cycle after WB_ERROR was cleared");
  tb.step();
  expect_irq(tb, false, "two cycles after WB_ERROR was cleared");
  expect_value(tb, BXW_ERR_STATUS_OFFSET, 0, "ERR_STATUS after clearing WB_ERROR");
  tb.apb_write(BXW_IRQ_ENABLE_OFFSET, 0);
  finish(tb);
}

BXW_TEST(regs_policy_traffic) {
  boot(tb);
  RandomTraffic traffic(tb, background_mix(), 3, kCfg.ways / 2, 0);
  for (int sm = 0; sm < 4; sm++) tb.l1[sm]->settings.caching = false;
  traffic.start();
  const char* what = "POLICY in traffic";

  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_FORCED_EXCLUSIVE);
  uint64_t first = region_line(0) * kLineBytes;
  expect_mode(tb, 0, first, true, what);

  // a line without sharers takes the new mode at its next request
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_FORCED_INCLUSIVE);
  uint64_t second = region_line(1) * kLineBytes;
  expect_mode(tb, 0, second, false, what);
  expect_mode(tb, 1, first + 64, false, what);

  // a tracked line stays inclusive after the switch, a new line does not
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_FORCED_EXCLUSIVE);
  expect_mode(tb, 1, second + 32, false, what);
  expect_mode(tb, 2, region_line(2) * kLineBytes, true, what);
  Flags system = read_flags(tb, 3, region_line(2, 1) * kLineBytes, kScopeSystem);
  if (system.ok && (system.tracked || system.hint)) ERROR("%s: system-scope read delivered tracked or hinted", what);

  // a write of 3 is ignored
  tb.apb_write(BXW_POLICY_OFFSET, 3);
  expect_mode(tb, 2, region_line(3) * kLineBytes, true, what);

  // adaptive: a region the monitor has not seen starts inclusive
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_ADAPTIVE);
  expect_mode(tb, 3, region_line(4) * kLineBytes, false, what);

  traffic.stop();
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_RESET);
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb);
}

BXW_TEST(regs_forced_windows) {
  boot(tb);
  RandomTraffic traffic(tb, background_mix(), 3, kCfg.ways / 2, 0);
  for (int sm = 0; sm < 4; sm++) tb.l1[sm]->settings.caching = false;
  traffic.start();
  const char* what = "forced windows";
  auto window = [&](int w, uint64_t base, uint32_t size_log2, bool enable, bool exclusive) {
    tb.apb_write(BXW_FORCED_BASE_LO_OFFSET(w), static_cast<uint32_t>(base));
    tb.apb_write(BXW_FORCED_BASE_HI_OFFSET(w), static_cast<uint32_t>(base >> 32));
    tb.apb_write(BXW_FORCED_SIZE_LOG2_OFFSET(w), size_log2);
    uint32_t mode = exclusive ? BXW_FORCED_CTRL_MODE_EXCLUSIVE : BXW_FORCED_CTRL_MODE_INCLUSIVE;
    tb.apb_write(BXW_FORCED_CTRL_OFFSET(w), (enable ? BXW_FORCED_CTRL_ENABLE_MASK : 0u) |
                                                (mode << BXW_FORCED_CTRL_MODE_SHIFT));
  };
  auto line = [&](int region, int index) { return region_line(region, index) * kLineBytes; };

  // a size below 12 acts as 12: one region, base bits below 12 dropped by the register
  window(0, line(10, 0) + 0xabc, 0, true, true);
  expect_mode(tb, 0, line(10, 3), true, what);
  expect_mode(tb, 0, line(11, 3), false, what);

  // a 16 KiB window ignores base bits [13:12]
  uint64_t aligned = (region_line(16) * kLineBytes) & ~0x3fffULL;
  window(1, aligned + 0x3000, 14, true, true);
  expect_mode(tb, 1, aligned + 0x0080, true, what);
  expect_mode(tb, 1, aligned + 0x3f00, true, what);
  expect_mode(tb, 1, aligned + 0x4000, false, what);

  // overlapping windows: the lowest index decides
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_FORCED_EXCLUSIVE);
  uint64_t overlap = (region_line(32) * kLineBytes) & ~0x1fffULL;
  window(3, overlap, 13, true, true);
  window(2, overlap, 13, true, false);
  expect_mode(tb, 2, overlap + 0x1000, false, what);
  expect_mode(tb, 2, overlap + 0x2000, true, what);

  // base bits [47:32] are compared
  window(2, overlap + (1ULL << 40), 13, true, false);
  expect_mode(tb, 3, overlap + 0x1100, true, what);

  // a size above 48 acts as 48 and covers every address, until the window is disabled
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_FORCED_INCLUSIVE);
  window(0, 0, 63, true, true);
  expect_mode(tb, 3, line(40, 0), true, what);
  expect_mode(tb, 3, tb.fresh_line(250 % kCfg.sets) * kLineBytes, true, what);
  window(0, 0, 63, false, true);
  expect_mode(tb, 3, line(41, 0), false, what);

  traffic.stop();
  for (int w = 0; w < kWindows; w++) tb.apb_write(BXW_FORCED_CTRL_OFFSET(w), 0);
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_RESET);
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb);
}

BXW_TEST(regs_budget_window) {
  boot(tb);
  const char* what = "BUDGET and WINDOW in traffic";
  const int target = 1;
  const int writer = 0;
  for (auto& cache : tb.l1) cache->settings.caching = false;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 8; i++) lines.push_back(tb.fresh_line(static_cast<uint32_t>((260 + i) % kCfg.sets)));
  auto share = [&] {
    for (uint64_t line : lines) expect_tracked(do_load(tb, target, line * kLineBytes), what);
  };
  auto store_all = [&] {
    for (uint64_t line : lines) tb.l1[writer]->store(line * kLineBytes, 0xfu, random_sector(tb.rng));
  };

  // window phase from the first epoch advance, windows of 256 cycles until the first change
  tb.run_until([&] { return tb.first_epoch_advance() != 0; }, 2 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "the first epoch advance");
  uint64_t origin = tb.first_epoch_advance() - static_cast<uint64_t>(kCfg.epoch_cycles);
  share();
  uint64_t boundary = origin;
  while (boundary < tb.cycle + 8) boundary += BXW_WINDOW_RESET;

  // a new budget waits for the next boundary, so the rest of this window runs on the old one
  tb.run(boundary + 8 - tb.cycle);
  tb.apb_write(BXW_BUDGET_OFFSET, 1);
  tb.apb_write(BXW_WINDOW_OFFSET, 128);
  uint64_t received = tb.l1[target]->invalidations;
  store_all();
  uint64_t next = boundary + BXW_WINDOW_RESET;
  tb.run(next - 1 - tb.cycle);
  if (tb.l1[target]->invalidations - received != lines.size())
    ERROR("%s: %llu of %zu invalidations arrived before the boundary that loads BUDGET = 1", what,
          (unsigned long long)(tb.l1[target]->invalidations - received), lines.size());
  tb.drain();

  // then at most one per window of 128 cycles
  share();
  uint64_t since = tb.cycle;
  store_all();
  tb.drain(20000);
  std::map<uint64_t, int> per_window;
  for (uint64_t when : tb.l1[target]->invalidation_cycles)
    if (when >= since && ++per_window[(when - next) / 128] > 1)
      ERROR("%s: more than one invalidation in the window at %llu with BUDGET = 1", what,
            (unsigned long long)(next + 128 * ((when - next) / 128)));
  if (per_window.size() < lines.size())
    ERROR("%s: %zu windows carried the %zu invalidations", what, per_window.size(), lines.size());

  // BUDGET and WINDOW of 0 act as 1: one invalidation per cycle is allowed
  tb.apb_write(BXW_BUDGET_OFFSET, 0);
  tb.apb_write(BXW_WINDOW_OFFSET, 0);
  tb.run(300);
  share();
  received = tb.l1[target]->invalidations;
  uint64_t started = tb.cycle;
  store_all();
  tb.run_until([&] { return tb.l1[target]->invalidations - received == lines.size(); }, 2000,
               "invalidations with BUDGET and WINDOW of 0");
  if (tb.cycle - started > 200)
    ERROR("%s: %zu invalidations took %llu cycles with windows of one cycle", what, lines.size(),
          (unsigned long long)(tb.cycle - started));
  tb.drain();

  tb.apb_write(BXW_BUDGET_OFFSET, BXW_BUDGET_RESET);
  tb.apb_write(BXW_WINDOW_OFFSET, BXW_WINDOW_RESET);
  finish(tb);
}

BXW_TEST(regs_monitor_settings) {
  boot(tb);
  const char* what = "THRESHOLD and EPOCH_LENGTH";
  for (auto& cache : tb.l1) cache->settings.caching = false;
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_ADAPTIVE);
  tb.apb_write(BXW_THRESHOLD_OFFSET, 3);
  tb.apb_write(BXW_EPOCH_LENGTH_OFFSET, 500);

  // the reset epoch of 65536 cycles ends before the new length applies
  tb.run(BXW_EPOCH_LENGTH_RESET + 1000);

  // whether the access that evaluates an entry already sees the new mode is not specified, so a
  // first access evaluates and a second one, in the same epoch, is checked

  // one sm for more than two epochs makes its region exclusive
  int lonely = 20;
  for (int epoch = 0; epoch < 4; epoch++) {
    do_load(tb, 0, region_line(lonely, epoch) * kLineBytes);
    tb.run(520);
  }
  do_load(tb, 0, region_line(lonely, 9) * kLineBytes);
  expect_mode(tb, 0, region_line(lonely, 10) * kLineBytes, true, what);

  // three sms in one epoch reach THRESHOLD and make it inclusive again
  for (int sm = 0; sm < 3; sm++) tb.l1[sm]->load(region_line(lonely, 20 + sm) * kLineBytes);
  tb.drain();
  tb.run(520);
  do_load(tb, 3, region_line(lonely, 29) * kLineBytes);
  expect_mode(tb, 3, region_line(lonely, 30) * kLineBytes, false, what);

  // two sms are below THRESHOLD = 3 and above one, which clears the count, so the region stays inclusive
  int pair = 21;
  for (int epoch = 0; epoch < 4; epoch++) {
    tb.l1[0]->load(region_line(pair, 2 * epoch) * kLineBytes);
    tb.l1[1]->load(region_line(pair, 2 * epoch + 1) * kLineBytes);
    tb.drain();
    tb.run(450);
  }
  do_load(tb, 2, region_line(pair, 11) * kLineBytes);
  expect_mode(tb, 2, region_line(pair, 12) * kLineBytes, false, what);

  // an epoch length of 0 acts as 1, so every access ends an epoch of degree one at most
  tb.apb_write(BXW_EPOCH_LENGTH_OFFSET, 0);
  tb.apb_write(BXW_THRESHOLD_OFFSET, 2);
  tb.run(600);
  int busy = 22;
  for (int i = 0; i < 8; i++) do_load(tb, i % kCfg.num_sm, region_line(busy, i) * kLineBytes);
  expect_mode(tb, 0, region_line(busy, 16) * kLineBytes, true, what);

  tb.apb_write(BXW_EPOCH_LENGTH_OFFSET, BXW_EPOCH_LENGTH_RESET);
  tb.apb_write(BXW_THRESHOLD_OFFSET, BXW_THRESHOLD_RESET);
  tb.apb_write(BXW_POLICY_OFFSET, BXW_POLICY_RESET);
  for (auto& cache : tb.l1) cache->drop_all();
  finish(tb);
}
