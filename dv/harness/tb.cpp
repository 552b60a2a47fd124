#include "tb.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vbxw_top.h"
#include "log.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

std::shared_ptr<const std::map<uint64_t, std::array<uint8_t, kLineBytes>>> snapshot_of(
    const AxiMemory& mem, const std::set<uint64_t>& lines) {
  auto image = std::make_shared<std::map<uint64_t, std::array<uint8_t, kLineBytes>>>();
  for (uint64_t line : lines) (*image)[line] = mem.line_image(line);
  return image;
}

uint64_t replay_passes = 0;
uint64_t pool_replay_passes = 0;

}  // namespace

// called by the probe bound into the ingress unit, once for each operation issued from a replay queue
extern "C" void bxw_probe_replay_pass(unsigned char pool) {
  replay_passes++;
  if (pool) pool_replay_passes++;
}

uint64_t probe_replay_passes() { return replay_passes; }
uint64_t probe_pool_replay_passes() { return pool_replay_passes; }

Tb::Tb(uint64_t seed, int argc, char** argv)
    : rng(seed * 0x9e3779b97f4a7c15ULL + 7),
      mem(rng, 0x5eed0000ULL),
      ref([this](uint64_t addr) { return mem.pattern_byte(addr); }) {
  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top = new Vbxw_top(context_);
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    l1.emplace_back(new L1(sm, rng, ref));
    l1.back()->on_write_ack = [this](int writer, int write) { check_tracked_copies(writer, write); };
    l1.back()->on_read_data = [this](int reader, uint64_t sector, const Sector& data) {
      check_read_delivery(reader, sector, data);
    };
    l1.back()->monitor = &monitor;
  }
  // rst_ni falls before the first edge, so the slice never runs from its random state
  top->clk_i = 0;
  top->rst_ni = 1;
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  top->apb_pwrite_i = 0;
  top->apb_paddr_i = 0;
  top->apb_pwdata_i = 0;
  top->apb_pstrb_i = 0xf;
  top->apb_pprot_i = 0;
  top->eval();

  // outputs before the first reset, which differ between seeds when the start state is random
  uint64_t hash = top->epoch_o;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    Bits bits = from_port(top->rsp_o[sm]);
    for (uint32_t word : bits.w) hash = mix64(hash ^ word);
    hash = mix64(hash ^ from_port(top->inv_o[sm]).w[0]);
  }
  initial_state_hash = hash;
  DEBUG("outputs before the first reset hash to %016llx", (unsigned long long)hash);
}

Tb::~Tb() {
  top->final();
  delete top;
  delete context_;
}

void Tb::write_coverage(const std::string& test) {
#if VM_COVERAGE
  const char* folder = std::getenv("BXW_COVERAGE_DIR");
  if (!folder || !*folder) {
    ERROR("coverage build run without BXW_COVERAGE_DIR");
    return;
  }
  // the L1 rules are cover points of the testbench, counted by the L1 models; an insert zeroes its
  // counter, so the counts are added after it
  VL_COVER_INSERT(context_->coveragep(), "l1", &l1_crossings_[0], "page", "v_user/l1", "comment",
                  "cp_l1_invalidation_meets_read");
  VL_COVER_INSERT(context_->coveragep(), "l1", &l1_crossings_[1], "page", "v_user/l1", "comment",
                  "cp_l1_own_access_meets_read");
  for (auto& cache : l1) {
    l1_crossings_[0] += cache->invalidation_crossings;
    l1_crossings_[1] += cache->own_access_crossings;
  }
  std::string path = std::string(folder) + "/" + kCfg.name + "." + test + ".dat";
  context_->coveragep()->write(path);
  if (FILE* file = std::fopen(path.c_str(), "r"))
    std::fclose(file);
  else
    ERROR("cannot write %s", path.c_str());
#else
  (void)test;
#endif
}

void Tb::measure(const std::string& name, double value, const std::string& relation, double target) {
  measurements.push_back({name, value, relation, target, true});
  bool met = relation == ">=" ? value >= target : value <= target;
  if (met) return;
  missed_targets_++;
  ERROR("%s %.3f misses its target %s %.3f", name.c_str(), value, relation.c_str(), target);
}

void Tb::report(const std::string& name, double value) { measurements.push_back({name, value, "", 0, false}); }

void Tb::print_measurements() const {
  for (const Measurement& entry : measurements) {
    if (!entry.has_target) {
      std::printf("MEASURE %s %s %.3f no-target\n", kCfg.name, entry.name.c_str(), entry.value);
      continue;
    }
    bool met = entry.relation == ">=" ? entry.value >= entry.target : entry.value <= entry.target;
    std::printf("MEASURE %s %s %.3f target %s %.3f %s\n", kCfg.name, entry.name.c_str(), entry.value,
                entry.relation.c_str(), entry.target, met ? "met" : "MISSED");
  }
}

void Tb::final_check() {
  // hooks and timed actions of the test body may refer to its locals, which are gone now
  hooks.clear();
  events_.clear();
  if (powered_ && rst_n_) drain();
  monitor.finish(cycle);
  const InvariantMonitor::Counts& counts = monitor.counts;
  INFO("monitor: %llu invalidations, %llu stores and %llu reads waited for one, %llu memory reads after one, "
       "%llu quiet reads checked tracked and %llu hinted, %llu budget eras checked",
       (unsigned long long)counts.invalidations, (unsigned long long)counts.store_waits,
       (unsigned long long)counts.read_waits, (unsigned long long)counts.ar_waits,
       (unsigned long long)counts.quiet_tracked, (unsigned long long)counts.quiet_hinted,
       (unsigned long long)counts.budget_eras);
}

uint64_t Tb::line_in_set(uint64_t high, uint32_t set) {
  int bits = 0;
  while ((1 << bits) < kCfg.sets) bits++;
  uint64_t upper = high << bits;
  return upper | (set ^ set_hash(upper));
}

uint64_t Tb::fresh_line(uint32_t set) { return line_in_set(fresh_high_++, set); }

void Tb::check_reset_outputs() {
  std::string high;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    if (top->req_ready_o[sm]) high += " req_ready_o[" + std::to_string(sm) + "]";
    if (top->rsp_valid_o[sm]) high += " rsp_valid_o[" + std::to_string(sm) + "]";
    if (top->inv_valid_o[sm]) high += " inv_valid_o[" + std::to_string(sm) + "]";
  }
  if (top->axi_awvalid_o) high += " axi_awvalid_o";
  if (top->axi_wvalid_o) high += " axi_wvalid_o";
  if (top->axi_arvalid_o) high += " axi_arvalid_o";
  if (top->axi_rready_o) high += " axi_rready_o";
  if (top->axi_bready_o) high += " axi_bready_o";
  if (top->apb_pready_o) high += " apb_pready_o";
  if (top->irq_o) high += " irq_o";
  if (!high.empty()) ERROR("reset: high while rst_ni is low:%s", high.substr(0, 300).c_str());
  if (top->epoch_o != 0) ERROR("reset: epoch_o is %llu while rst_ni is low", (unsigned long long)top->epoch_o);
}

void Tb::check_tracked_copies(int writer, int write) {
  const RefModel::Write& record = ref.write(write);
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    if (sm == writer) continue;
    const L1::Copy* copy = l1[sm]->copy(record.sector);
    if (!copy || !copy->tracked) continue;
    if (copy->delivered < record.accept) {
      ERROR("sm%d keeps a tracked copy of sector %llx delivered @%llu after sm%d's write accepted "
            "@%llu was acknowledged",
            sm, (unsigned long long)record.sector, (unsigned long long)copy->delivered, writer,
            (unsigned long long)record.accept);
      continue;
    }
    for (int byte = 0; byte < kSectorBytes; byte++) {
      if (!((record.mask >> byte) & 1u) || ((copy->own >> byte) & 1u)) continue;
      if (!ref.value_may_follow(write, byte, copy->data.b[byte])) {
        ERROR("sm%d holds a stale tracked copy of sector %llx (byte %d = %02x) delivered @%llu when sm%d's store "
              "is acknowledged; writes:%s",
              sm, (unsigned long long)record.sector, byte, copy->data.b[byte], (unsigned long long)copy->delivered,
              writer, ref.history(record.sector, byte).c_str());
        break;
      }
    }
  }
}

void Tb::check_read_delivery(int reader, uint64_t sector, const Sector& data) {
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    if (sm == reader) continue;
    const L1::Copy* copy = l1[sm]->copy(sector);
    if (!copy || !copy->tracked) continue;
    for (int byte = 0; byte < kSectorBytes; byte++) {
      if (copy->data.b[byte] == data.b[byte] || ((copy->own >> byte) & 1u)) continue;
      if (ref.definitely_older(sector, byte, copy->data.b[byte], data.b[byte], cycle)) {
        ERROR("sm%d was sent sector %llx newer (byte %d = %02x) than the tracked copy that sm%d "
              "delivered @%llu still holds (%02x); writes:%s",
              reader, (unsigned long long)sector, byte, data.b[byte], sm, (unsigned long long)copy->delivered,
              copy->data.b[byte], ref.history(sector, byte).c_str());
        break;
      }
    }
  }
}

void Tb::step() {
  cycle++;
  Log::get().cycle = cycle;
  while (!events_.empty() && events_.begin()->first <= cycle) {
    auto action = events_.begin()->second;
    events_.erase(events_.begin());
    action();
  }
  for (size_t i = 0; i < hooks.size(); i++) hooks[i]();

  top->rst_ni = rst_n_;
  for (auto& cache : l1) cache->drive(top, cycle);
  mem.drive(top, cycle);
  top->clk_i = 0;
  top->eval();

  if (!powered_) {
    // state before the first reset is arbitrary
  } else if (!rst_n_) {
    if (reset_grace_)
      reset_grace_--;
    else
      check_reset_outputs();
  } else {
    bool ready = top->req_ready_o[0];
    if (ready && !ready_seen_) {
      ready_seen_ = true;
      ready_cycle_ = cycle;
    }
    if (top->apb_pready_o) pready_seen_ = true;
    if (pready_seen_ && !top->apb_pready_o) ERROR("apb: PREADY low after the slice left reset");
    if (pready_seen_ && !top->axi_bready_o) {
      if (bready_low_cycles_++ < 1) ERROR("axi: BREADY low while the slice is out of reset");
    }
    uint64_t epoch = top->epoch_o;
    if (epoch != epoch_) {
      if (epoch != epoch_ + 1)
        ERROR("epoch_o moved from %llu to %llu", (unsigned long long)epoch_, (unsigned long long)epoch);
      uint64_t since = cycle - epoch_change_cycle_;
      if (epoch_started_ && since != static_cast<uint64_t>(kCfg.epoch_cycles))
        ERROR("epoch_o advanced %llu cycles after its previous advance", (unsigned long long)since);
      if (!epoch_started_ && (since < static_cast<uint64_t>(kCfg.epoch_cycles) ||
                              since > static_cast<uint64_t>(kCfg.epoch_cycles) + 16))
        ERROR("first epoch_o advance %llu cycles after rst_ni rose", (unsigned long long)since);
      if (!epoch_started_) {
        first_epoch_advance_ = cycle;
        monitor.epoch_advanced(cycle);
      }
      epoch_started_ = true;
      epoch_change_cycle_ = cycle;
      epoch_ = epoch;
    }
    for (auto& cache : l1) cache->set_epoch(epoch);
  }
  if (powered_ && rst_n_) {
    for (auto& cache : l1) cache->sample(top, cycle);
    mem.sample(top, cycle);
    if (top->axi_arvalid_o) {
      if (!ar_waiting_) ar_first_valid_ = cycle;
      ar_waiting_ = !top->axi_arready_i;
      if (top->axi_arready_i) monitor.read_address(line_of(top->axi_araddr_o), ar_first_valid_, cycle);
    } else {
      ar_waiting_ = false;
    }
    monitor.end_cycle(cycle);
  }

  // the rising edge gets a time slot of its own, so assertions sample the inputs driven above
  context_->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context_->timeInc(1);
  check_assertions();
}

void Tb::check_assertions() {
  if (context_->gotError() && !assertion_reported_) {
    assertion_reported_ = true;
    if (expect_assertion)
      assertion_seen = true;
    else
      ERROR("an RTL assertion failed (message above)");
  }
}

void Tb::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool Tb::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  for (uint64_t i = 0; i < timeout; i++) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  ERROR("timeout after %llu cycles waiting for %s", (unsigned long long)timeout, what);
  return false;
}

void Tb::assert_reset() {
  // asynchronous: rst_ni falls between two rising edges
  // at power-up the internal reset may start low at random, so no edge resets the flops before the
  // first clock edge; a reset in mid-operation must clear the outputs at once
  reset_grace_ = powered_ ? 0 : 2;
  rst_n_ = false;
  powered_ = true;
  top->rst_ni = 0;
  top->eval();
  if (!reset_grace_) check_reset_outputs();

  // every model forgets its traffic together with the slice
  ref.check(nullptr);
  std::set<uint64_t> lines = ref.written_lines();
  for (uint64_t line : mem.write_lines) lines.insert(line);
  auto image = snapshot_of(mem, lines);
  const AxiMemory* memory = &mem;
  ref.new_era([image, memory](uint64_t addr) {
    auto found = image->find(line_of(addr));
    if (found == image->end()) return memory->pattern_byte(addr);
    return found->second[addr & (kLineBytes - 1)];
  });
  mem.reset();
  for (auto& cache : l1) cache->reset();
  ready_seen_ = false;
  pready_seen_ = false;
  bready_low_cycles_ = 0;
  epoch_ = 0;
  epoch_started_ = false;
  first_epoch_advance_ = 0;
  events_.clear();
  monitor.reset_asserted(cycle);
  ar_waiting_ = false;
  mem.writeback_bursts = 0;
  for (auto& cache : l1) cache->invalidations = 0;
}

void Tb::release_reset() {
  monitor.reset_released(cycle);
  rst_n_ = true;
  release_cycle_ = cycle;
  epoch_change_cycle_ = cycle;
}

void Tb::reset(int low_cycles) {
  assert_reset();
  run(static_cast<uint64_t>(low_cycles));
  release_reset();
}

bool Tb::wait_ready(uint64_t limit) {
  // ready_seen_ is taken in the sample phase of a step, so wait for it rather than the port
  return run_until([this] { return ready_seen_; }, limit, "req_ready_o after reset");
}

void Tb::apb_transfer(bool write, uint32_t addr, uint32_t data, uint32_t* read, bool* slverr) {
  top->apb_psel_i = 1;
  top->apb_penable_i = 0;
  top->apb_pwrite_i = write;
  top->apb_paddr_i = addr;
  top->apb_pwdata_i = data;
  top->apb_pstrb_i = 0xf;
  top->apb_pprot_i = 0;
  step();
  top->apb_penable_i = 1;
  for (int wait = 0; wait < 16; wait++) {
    // sample the access phase before its rising edge
    apb_access_cycle_ = cycle + 1;
    top->clk_i = 0;
    top->eval();
    bool ready = top->apb_pready_o;
    uint32_t value = top->apb_prdata_o;
    bool error = top->apb_pslverr_o;
    step();
    if (ready) {
      if (read) *read = value;
      if (slverr) *slverr = error;
      top->apb_psel_i = 0;
      top->apb_penable_i = 0;
      top->apb_pwrite_i = 0;
      if (wait != 0) ERROR("apb: %d wait states on an access to %#x", wait, addr);
      return;
    }
  }
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  ERROR("apb: no PREADY for an access to %#x", addr);
  if (read) *read = 0;
  if (slverr) *slverr = true;
}

uint32_t Tb::apb_read(uint32_t addr, bool* slverr) {
  uint32_t value = 0;
  bool error = false;
  apb_transfer(false, addr, 0, &value, &error);
  if (slverr)
    *slverr = error;
  else if (error)
    ERROR("apb: PSLVERR on a read of %#x", addr);
  return value;
}

void Tb::apb_write(uint32_t addr, uint32_t data, bool* slverr) {
  bool error = false;
  apb_transfer(true, addr, data, nullptr, &error);
  if (!error) monitor.register_write(addr & 0xffcu, data, apb_access_cycle_);
  if (slverr)
    *slverr = error;
  else if (error)
    ERROR("apb: PSLVERR on a write of %#x", addr);
}

bool Tb::all_quiet() const {
  for (auto& cache : l1)
    if (!cache->quiet()) return false;
  return mem.idle();
}

bool Tb::drain(uint64_t timeout) {
  bool ok = run_until([this] { return all_quiet(); }, timeout, "every request and transaction to complete");
  if (!ok) {
    for (auto& cache : l1) cache->check_idle();
    INFO("memory: %d reads outstanding", mem.outstanding_reads());
  }
  return ok;
}

void Tb::flush(const std::set<uint64_t>& lines) {
  std::set<uint32_t> sets;
  for (uint64_t line : lines) sets.insert(set_hash(line));
  auto saved = l1[0]->settings;
  for (auto& cache : l1) cache->settings.caching = false;
  // the replacement policy is not specified, so keep evicting until a round writes nothing back
  for (int round = 0; round < 6; round++) {
    uint64_t writebacks = mem.writeback_bursts;
    std::vector<uint64_t> reads;
    for (uint32_t set : sets)
      for (int way = 0; way < 2 * kCfg.ways; way++) reads.push_back(fresh_line(set));
    size_t next = 0;
    int sm = 0;
    run_until(
        [&] {
          for (int tries = 0; tries < kCfg.num_sm && next < reads.size(); tries++) {
            L1& cache = *l1[sm];
            sm = (sm + 1) % kCfg.num_sm;
            if (!cache.can_issue()) continue;
            cache.load(reads[next++] * kLineBytes);
          }
          return next >= reads.size();
        },
        200000, "flush reads to issue");
    drain();
    if (round >= 1 && mem.writeback_bursts == writebacks) break;
  }
  for (auto& cache : l1) cache->settings = saved;
}

int Tb::check(bool with_memory) {
  checked = true;
  std::function<uint8_t(uint64_t)> memory = [this](uint64_t addr) { return mem.read_byte(addr); };
  return ref.check(with_memory ? &memory : nullptr);
}

void Tb::check_counters() {
  uint64_t hits = apb_read(0x100);
  uint64_t hits_high = apb_read(0x104);
  uint64_t misses = apb_read(0x108);
  apb_read(0x10c);
  uint64_t back_inv = apb_read(0x110);
  apb_read(0x114);
  uint64_t kept = apb_read(0x118);
  apb_read(0x11c);
  uint64_t dropped = apb_read(0x120);
  apb_read(0x124);
  uint64_t writebacks = apb_read(0x128);
  apb_read(0x12c);
  uint64_t invalidations = 0;
  uint64_t requests = 0;
  uint64_t victim_acks = 0;
  for (auto& cache : l1) {
    invalidations += cache->invalidations;
    requests += cache->countable;
    victim_acks += cache->victim_acks;
  }
  hits |= hits_high << 32;
  if (hits + misses != requests)
    ERROR("counters: hits %llu + misses %llu, but %llu reads, writes and gpu atomics were performed",
          (unsigned long long)hits, (unsigned long long)misses, (unsigned long long)requests);
  if (back_inv != (invalidations & 0xffffffffULL))
    ERROR("counters: %llu back-invalidations counted, %llu received by the L1s",
          (unsigned long long)back_inv, (unsigned long long)invalidations);
  if (kept + dropped != victim_acks)
    ERROR("counters: %llu victim fills kept + %llu dropped, %llu acknowledged",
          (unsigned long long)kept, (unsigned long long)dropped, (unsigned long long)victim_acks);
  if (writebacks != (mem.writeback_bursts & 0xffffffffULL))
    ERROR("counters: %llu write-backs counted, %llu write-back bursts on AXI",
          (unsigned long long)writebacks, (unsigned long long)mem.writeback_bursts);
}
