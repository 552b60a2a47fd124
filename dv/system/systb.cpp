#include "systb.h"

#include <cstdio>
#include <cstdlib>

#include "Vbxw_system_tb.h"
#include "log.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

SystemTb::SystemTb(uint64_t seed, int argc, char** argv)
    : rng(seed * 0x9e3779b97f4a7c15ULL + 11),
      ref([this](uint64_t addr) { return base_byte(addr); }),
      xbar(rng) {
  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top = new Vbxw_system_tb(context_);
  // one pattern for both memories, so that the base image does not depend on the slice
  for (int j = 0; j < kSlices; j++) mem.emplace_back(new AxiMemory(rng, 0x5eed0000ULL));
  for (int k = 0; k < kNumL1; k++) sm.emplace_back(new Sm(k, rng, ref));
  top->clk_i = 0;
  top->rst_ni = 1;
  for (int j = 0; j < kSlices; j++) {
    top->apb_psel_i[j] = 0;
    top->apb_penable_i[j] = 0;
    top->apb_pwrite_i[j] = 0;
    top->apb_paddr_i[j] = 0;
    top->apb_pwdata_i[j] = 0;
    top->apb_pstrb_i[j] = 0xf;
    top->apb_pprot_i[j] = 0;
  }
  top->eval();
}

SystemTb::~SystemTb() {
  top->final();
  delete top;
  delete context_;
}

uint8_t SystemTb::base_byte(uint64_t addr) const {
  if (era_image_) {
    auto found = era_image_->find(line_of(addr));
    if (found != era_image_->end()) return found->second[addr & (kLineBytes - 1)];
  }
  return mem[0]->pattern_byte(addr);
}

uint64_t SystemTb::fresh_line(int slice) {
  for (;;) {
    uint64_t line = fresh_next_++;
    if (slice < 0 || slice_of(line) == slice) return line;
  }
}

uint64_t SystemTb::fresh_line_in_set(int slice, int l1_set) {
  for (;;) {
    uint64_t line = (fresh_next_++ << 5) | static_cast<uint64_t>(l1_set);
    if (slice < 0 || slice_of(line) == slice) return line;
  }
}

void SystemTb::copy_memory_ports(int j, bool inputs) {
  Vbxw_top& port = axi_[j];
  if (inputs) {
    top->axi_awready_i[j] = port.axi_awready_i;
    top->axi_wready_i[j] = port.axi_wready_i;
    top->axi_bvalid_i[j] = port.axi_bvalid_i;
    top->axi_bid_i[j] = port.axi_bid_i;
    top->axi_bresp_i[j] = port.axi_bresp_i;
    top->axi_arready_i[j] = port.axi_arready_i;
    top->axi_rvalid_i[j] = port.axi_rvalid_i;
    top->axi_rid_i[j] = port.axi_rid_i;
    top->axi_rdata_i[j] = port.axi_rdata_i;
    top->axi_rresp_i[j] = port.axi_rresp_i;
    top->axi_rlast_i[j] = port.axi_rlast_i;
    return;
  }
  port.axi_awvalid_o = top->axi_awvalid_o[j];
  port.axi_awid_o = top->axi_awid_o[j];
  port.axi_awaddr_o = top->axi_awaddr_o[j];
  port.axi_awlen_o = top->axi_awlen_o[j];
  port.axi_awsize_o = top->axi_awsize_o[j];
  port.axi_awburst_o = top->axi_awburst_o[j];
  port.axi_awcache_o = top->axi_awcache_o[j];
  port.axi_awprot_o = top->axi_awprot_o[j];
  port.axi_awatop_o = top->axi_awatop_o[j];
  port.axi_wvalid_o = top->axi_wvalid_o[j];
  port.axi_wdata_o = top->axi_wdata_o[j];
  port.axi_wstrb_o = top->axi_wstrb_o[j];
  port.axi_wlast_o = top->axi_wlast_o[j];
  port.axi_bready_o = top->axi_bready_o[j];
  port.axi_arvalid_o = top->axi_arvalid_o[j];
  port.axi_arid_o = top->axi_arid_o[j];
  port.axi_araddr_o = top->axi_araddr_o[j];
  port.axi_arlen_o = top->axi_arlen_o[j];
  port.axi_arsize_o = top->axi_arsize_o[j];
  port.axi_arburst_o = top->axi_arburst_o[j];
  port.axi_arcache_o = top->axi_arcache_o[j];
  port.axi_arprot_o = top->axi_arprot_o[j];
  port.axi_rready_o = top->axi_rready_o[j];
}

void SystemTb::check_reset_outputs() {
  std::string high;
  for (int k = 0; k < kNumL1; k++) {
    if (top->sm_req_ready_o[k]) high += " sm_req_ready_o[" + std::to_string(k) + "]";
    if (top->sm_rsp_valid_o[k]) high += " sm_rsp_valid_o[" + std::to_string(k) + "]";
  }
  for (int l = 0; l < kLinks; l++) {
    if (top->l1_req_valid_o[l]) high += " l1 req_valid_o[" + std::to_string(l) + "]";
    if (top->l1_ack_valid_o[l]) high += " l1 ack_valid_o[" + std::to_string(l) + "]";
    if (top->l1_inv_credit_o[l]) high += " l1 inv_credit_o[" + std::to_string(l) + "]";
    if (top->l1_rsp_ready_o[l]) high += " l1 rsp_ready_o[" + std::to_string(l) + "]";
    if (top->slice_req_ready_o[l]) high += " slice req_ready_o[" + std::to_string(l) + "]";
    if (top->slice_rsp_valid_o[l]) high += " slice rsp_valid_o[" + std::to_string(l) + "]";
    if (top->slice_inv_valid_o[l]) high += " slice inv_valid_o[" + std::to_string(l) + "]";
  }
  for (int j = 0; j < kSlices; j++) {
    if (top->axi_arvalid_o[j] || top->axi_awvalid_o[j] || top->axi_wvalid_o[j])
      high += " axi valid of slice " + std::to_string(j);
    if (top->epoch_o[j]) high += " epoch_o[" + std::to_string(j) + "]";
  }
  if (!high.empty()) ERROR("reset: high while rst_ni is low:%s", high.substr(0, 300).c_str());
}

void SystemTb::step() {
  cycle++;
  Log::get().cycle = cycle;
  while (!events_.empty() && events_.begin()->first <= cycle) {
    auto action = events_.begin()->second;
    events_.erase(events_.begin());
    action();
  }
  for (size_t i = 0; i < hooks.size(); i++) hooks[i]();

  // inputs, from registered state of the models only
  top->rst_ni = rst_n_;
  for (int k = 0; k < kNumL1; k++) sm[k]->drive(sm_side_[k], cycle);
  xbar.drive(link_side_, top, cycle);
  for (int k = 0; k < kNumL1; k++) {
    top->sm_req_valid_i[k] = sm_side_[k].req_valid;
    to_port(sm_side_[k].req, top->sm_req_i[k]);
    top->sm_rsp_ready_i[k] = sm_side_[k].rsp_ready;
  }
  for (int l = 0; l < kLinks; l++) {
    const LinkSide& link = link_side_[l];
    top->l1_req_ready_i[l] = link.req_ready;
    top->l1_rsp_valid_i[l] = link.rsp_valid;
    to_port(link.rsp, top->l1_rsp_i[l]);
    top->l1_inv_valid_i[l] = link.inv_valid;
    to_port(link.inv, top->l1_inv_i[l]);
  }
  for (int j = 0; j < kSlices; j++) {
    mem[j]->drive(&axi_[j], cycle);
    copy_memory_ports(j, true);
  }
  top->clk_i = 0;
  top->eval();

  for (int k = 0; k < kNumL1; k++) {
    sm_side_[k].req_ready = top->sm_req_ready_o[k];
    sm_side_[k].rsp_valid = top->sm_rsp_valid_o[k];
    sm_side_[k].rsp = from_port(top->sm_rsp_o[k]);
  }
  for (int l = 0; l < kLinks; l++) {
    LinkSide& link = link_side_[l];
    link.req_valid = top->l1_req_valid_o[l];
    link.req = from_port(top->l1_req_o[l]);
    link.rsp_ready = top->l1_rsp_ready_o[l];
    link.credit = top->l1_inv_credit_o[l];
    link.ack_valid = top->l1_ack_valid_o[l];
    link.ack = from_port(top->l1_ack_o[l]);
  }

  if (powered_ && rst_n_ && cycle % 61 == 0) probe_independence();

  if (!powered_) {
    // state before the first reset is arbitrary
  } else if (!rst_n_) {
    if (reset_grace_)
      reset_grace_--;
    else
      check_reset_outputs();
  } else {
    for (int k = 0; k < kNumL1; k++) sm[k]->sample(sm_side_[k], cycle);
    xbar.sample(link_side_, top, cycle);
    for (int j = 0; j < kSlices; j++) {
      copy_memory_ports(j, false);
      mem[j]->sample(&axi_[j], cycle);
      uint64_t value = top->epoch_o[j];
      if (value != epoch_[j]) {
        if (value != epoch_[j] + 1)
          ERROR("slice %d: epoch_o moved from %llu to %llu", j, (unsigned long long)epoch_[j],
                (unsigned long long)value);
        if (epoch_started_[j] && cycle - epoch_change_[j] != static_cast<uint64_t>(kCfg.epoch_cycles))
          ERROR("slice %d: epoch_o advanced %llu cycles after its previous advance", j,
                (unsigned long long)(cycle - epoch_change_[j]));
        epoch_started_[j] = true;
        epoch_change_[j] = cycle;
        epoch_[j] = value;
        xbar.epoch[j] = value;
      }
    }
  }

  context_->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context_->timeInc(1);
  check_assertions();
}

// the outputs that the specifications declare independent of an input are compared with that input
// flipped, between the two evaluations of one low clock phase, and the inputs are then restored
void SystemTb::probe_independence() {
  std::array<CData, kNumL1> sm_ready, sm_valid;
  std::array<CData, kLinks> req_valid, rsp_ready;
  std::array<Bits, kNumL1> sm_rsp;
  std::array<Bits, kLinks> req;
  for (int k = 0; k < kNumL1; k++) {
    sm_ready[k] = top->sm_req_ready_o[k];
    sm_valid[k] = top->sm_rsp_valid_o[k];
    sm_rsp[k] = from_port(top->sm_rsp_o[k]);
  }
  for (int l = 0; l < kLinks; l++) {
    req_valid[l] = top->l1_req_valid_o[l];
    req[l] = from_port(top->l1_req_o[l]);
    rsp_ready[l] = top->l1_rsp_ready_o[l];
  }

  auto flip = [this] {
    for (int k = 0; k < kNumL1; k++) {
      top->sm_req_valid_i[k] = !top->sm_req_valid_i[k];
      top->sm_rsp_ready_i[k] = !top->sm_rsp_ready_i[k];
    }
    for (int l = 0; l < kLinks; l++) {
      top->l1_req_ready_i[l] = !top->l1_req_ready_i[l];
      top->l1_rsp_valid_i[l] = !top->l1_rsp_valid_i[l];
    }
  };
  flip();
  top->eval();
  for (int k = 0; k < kNumL1; k++) {
    if (top->sm_req_ready_o[k] != sm_ready[k]) ERROR("l1 %d: sm_req_ready_o follows sm_req_valid_i", k);
    if (top->sm_rsp_valid_o[k] != sm_valid[k] || from_port(top->sm_rsp_o[k]).w != sm_rsp[k].w)
      ERROR("l1 %d: the sm response follows sm_rsp_ready_i", k);
  }
  for (int l = 0; l < kLinks; l++) {
    if (top->l1_req_valid_o[l] != req_valid[l] || from_port(top->l1_req_o[l]).w != req[l].w)
      ERROR("l1 %d port %d: the slice request follows req_ready_i", l / kSlices, l % kSlices);
    if (top->l1_rsp_ready_o[l] != rsp_ready[l])
      ERROR("l1 %d port %d: rsp_ready_o follows rsp_valid_i", l / kSlices, l % kSlices);
  }
  flip();
  top->eval();
}

void SystemTb::check_assertions() {
  if (context_->gotError() && !assertion_reported_) {
    assertion_reported_ = true;
    ERROR("an RTL assertion failed (message above)");
  }
}

void SystemTb::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool SystemTb::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  for (uint64_t i = 0; i < timeout; i++) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  ERROR("timeout after %llu cycles waiting for %s", (unsigned long long)timeout, what);
  return false;
}

void SystemTb::assert_reset() {
  reset_grace_ = powered_ ? 0 : 2;
  rst_n_ = false;
  powered_ = true;
  top->rst_ni = 0;
  top->eval();
  if (!reset_grace_) check_reset_outputs();

  // the era before the reset is checked alone; memory is the base of the next one
  for (auto& unit : sm) unit->check_load_order(cycle);
  ref.check(nullptr);
  std::set<uint64_t> lines = ref.written_lines();
  for (auto& memory : mem)
    for (uint64_t line : memory->write_lines) lines.insert(line);
  auto image = std::make_shared<std::map<uint64_t, std::array<uint8_t, kLineBytes>>>();
  for (uint64_t line : lines) (*image)[line] = mem[slice_of(line)]->line_image(line);
  era_image_ = image;
  ref.new_era([this](uint64_t addr) { return base_byte(addr); });
  for (auto& memory : mem) memory->reset();
  for (auto& unit : sm) unit->reset(cycle);
  xbar.reset();
  for (int j = 0; j < kSlices; j++) {
    epoch_[j] = 0;
    epoch_started_[j] = false;
  }
  xbar.epoch.fill(0);
  events_.clear();
}

void SystemTb::release_reset() {
  rst_n_ = true;
  release_cycle_ = cycle;
  for (int j = 0; j < kSlices; j++) epoch_change_[j] = cycle;
}

void SystemTb::reset(int low_cycles) {
  assert_reset();
  run(static_cast<uint64_t>(low_cycles));
  release_reset();
}

bool SystemTb::wait_ready(uint64_t limit) {
  return run_until(
      [this] {
        for (int l = 0; l < kLinks; l++)
          if (!top->slice_req_ready_o[l]) return false;
        return true;
      },
      limit, "the slices to leave their initialization");
}

void SystemTb::check_first_access() {
  for (int k = 0; k < kNumL1; k++) {
    const Sm& unit = *sm[k];
    if (!unit.first_ready || unit.first_ready > release_cycle_ + 5)
      ERROR("sm%d: sm_req_ready_o first high @%llu after rst_ni rose @%llu", k, (unsigned long long)unit.first_ready,
            (unsigned long long)(release_cycle_ + 1));
    else if (!unit.first_ready_presented || unit.first_accept != unit.first_ready)
      ERROR("sm%d: first ready @%llu, but the first request was accepted @%llu", k,
            (unsigned long long)unit.first_ready, (unsigned long long)unit.first_accept);
  }
}

uint32_t SystemTb::apb_read(int slice, uint32_t addr) {
  top->apb_psel_i[slice] = 1;
  top->apb_penable_i[slice] = 0;
  top->apb_pwrite_i[slice] = 0;
  top->apb_paddr_i[slice] = addr;
  step();
  top->apb_penable_i[slice] = 1;
  top->clk_i = 0;
  top->eval();
  bool ready = top->apb_pready_o[slice];
  uint32_t value = top->apb_prdata_o[slice];
  bool error = top->apb_pslverr_o[slice];
  step();
  top->apb_psel_i[slice] = 0;
  top->apb_penable_i[slice] = 0;
  if (!ready) ERROR("apb: slice %d gave no PREADY for a read of %#x", slice, addr);
  if (error) ERROR("apb: slice %d gave PSLVERR for a read of %#x", slice, addr);
  return value;
}

void SystemTb::apb_write(int slice, uint32_t addr, uint32_t data) {
  top->apb_psel_i[slice] = 1;
  top->apb_penable_i[slice] = 0;
  top->apb_pwrite_i[slice] = 1;
  top->apb_paddr_i[slice] = addr;
  top->apb_pwdata_i[slice] = data;
  step();
  top->apb_penable_i[slice] = 1;
  top->clk_i = 0;
  top->eval();
  bool ready = top->apb_pready_o[slice];
  bool error = top->apb_pslverr_o[slice];
  step();
  top->apb_psel_i[slice] = 0;
  top->apb_penable_i[slice] = 0;
  top->apb_pwrite_i[slice] = 0;
  if (!ready) ERROR("apb: slice %d gave no PREADY for a write of %#x", slice, addr);
  if (error) ERROR("apb: slice %d gave PSLVERR for a write of %#x", slice, addr);
}

bool SystemTb::quiet() const {
  for (auto& unit : sm)
    if (!unit->idle()) return false;
  for (auto& memory : mem)
    if (!memory->idle()) return false;
  return xbar.quiet();
}

bool SystemTb::drain(uint64_t timeout) {
  // a victim fill or a credit may still leave an l1 after everything looked quiet
  bool ok = run_until([this] { return quiet(); }, timeout, "every request and transaction to complete");
  if (ok) ok = run_until([this] { return quiet(); }, 200, "quiet after the drain") && (run(64), quiet());
  if (!ok) {
    for (auto& unit : sm) unit->check_idle();
    xbar.report_busy();
    ERROR("system did not drain");
  }
  return ok;
}

void SystemTb::final_check() {
  checked = true;
  hooks.clear();
  events_.clear();
  for (auto& unit : sm) {
    unit->hold_rsp = false;
    unit->rsp_ready = 0.85;
  }
  xbar.hold_l1_rsp.fill(false);
  xbar.hold_l1_req.fill(false);
  xbar.hold_slice_rsp.fill(false);
  if (!drain()) return;
  xbar.check_drained();

  // read back every written line at system scope
  // a fill error that a test injected and no read took yet fails a read-back, which is then repeated
  std::map<uint64_t, Sector> image;
  std::set<uint64_t> lines = ref.written_lines();
  std::function<void(int, uint64_t, int)> read_back = [this, &image, &read_back](int unit, uint64_t sector, int tries) {
    SmOp op = load_op(sector * kSectorBytes, kScopeSystem);
    op.record = false;
    op.allowed = kAllowOk | kAllowBusError;
    op.done = [&image, &read_back, unit, sector, tries](const SmResult& result) {
      if (result.status == kStatusOk)
        image[sector] = result.data;
      else if (tries < 8)
        read_back(unit, sector, tries + 1);
    };
    sm[unit]->push(op);
  };
  int next = 0;
  for (uint64_t line : lines) {
    for (int s = 0; s < kSectors; s++) {
      read_back(next, (line << 2) + static_cast<uint64_t>(s), 0);
      next = (next + 1) % kNumL1;
    }
  }
  if (!drain()) return;
  if (corrupt_image && !image.empty()) image.begin()->second.b[3] ^= 0x5a;
  std::function<uint8_t(uint64_t)> memory = [&image](uint64_t addr) -> uint8_t {
    auto found = image.find(sector_of(addr));
    if (found == image.end()) {
      ERROR("final image: sector %llx was not read back", (unsigned long long)sector_of(addr));
      return 0;
    }
    return found->second.b[addr & 31];
  };
  for (auto& unit : sm) unit->check_load_order(cycle);
  ref.check(&memory);
  INFO("final image: %zu lines read back; %llu loads, %llu writes and %llu atomics in the last era",
       lines.size(), (unsigned long long)ref.load_count(), (unsigned long long)ref.write_count(),
       (unsigned long long)ref.atomic_count());
}

void SystemTb::write_coverage(const std::string& test) {
#if VM_COVERAGE
  const char* folder = std::getenv("BXW_COVERAGE_DIR");
  if (!folder || !*folder) {
    ERROR("coverage build run without BXW_COVERAGE_DIR");
    return;
  }
  std::string path = std::string(folder) + "/system." + test + ".dat";
  context_->coveragep()->write(path);
  if (FILE* file = std::fopen(path.c_str(), "r"))
    std::fclose(file);
  else
    ERROR("cannot write %s", path.c_str());
#else
  (void)test;
#endif
}

void SystemTb::print_figures() const {
  for (auto& figure : figures_) std::printf("MEASURE system %s %.3f no-target\n", figure.first.c_str(), figure.second);
}
