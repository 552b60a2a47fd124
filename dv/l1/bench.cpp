#include "bench.h"

#include <algorithm>
#include <cstdio>

#include "Vbxw_l1_top.h"
#include "log.h"
#include "verilated.h"

Bench::Bench(uint64_t seed, int argc, char** argv)
    : rng(seed * 0x9e3779b97f4a7c15ULL + 11), memory(mix64(seed + 3)), sm(*this) {
  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top = new Vbxw_l1_top(context_);
  for (int port = 0; port < kL1.slice_ports; port++) {
    ports.emplace_back(new SlicePort(*this, port));
    ports.back()->reset();
  }
  sm_id = static_cast<int>(rng.range(0, kCfg.num_sm - 1));
  top->clk_i = 0;
  top->rst_ni = 1;
  top->sm_id_i = static_cast<CData>(sm_id);
  top->eval();
}

Bench::~Bench() {
  top->final();
  delete top;
  delete context_;
}

void Bench::kill_tokens(uint64_t sector) {
  auto found = tokens.find(sector);
  if (found == tokens.end()) return;
  for (auto& token : found->second)
    if (token.alive) {
      token.alive = false;
      token.killed = cycle;
    }
}

void Bench::kill_all_tokens() {
  for (auto& entry : tokens)
    for (auto& token : entry.second)
      if (token.alive) {
        token.alive = false;
        token.killed = cycle;
      }
}

void Bench::step() {
  cycle++;
  Log::get().cycle = cycle;
  while (!events.empty() && events.begin()->first <= cycle) {
    auto action = events.begin()->second;
    events.erase(events.begin());
    action();
  }
  for (size_t i = 0; i < hooks.size(); i++) hooks[i]();

  top->rst_ni = rst_n_;
  top->sm_id_i = static_cast<CData>(sm_id);
  sm.drive();
  for (auto& port : ports) port->drive();
  top->clk_i = 0;
  top->eval();

  if (powered_ && !rst_n_) {
    if (reset_grace_)
      reset_grace_--;
    else
      check_reset_outputs();
  } else if (powered_) {
    if (probe_handshakes) probe();
    if (!ready_seen_ && top->sm_req_ready_o) {
      ready_seen_ = true;
      ready_cycle_ = cycle;
    }
    // ready rises at the latest after the fourth edge that follows the rise of rst_ni
    if (!ready_seen_ && cycle == release_cycle_ + 6)
      ERROR("reset: sm_req_ready_o still low %llu cycles after rst_ni rose", (unsigned long long)(cycle - release_cycle_));
    sm.sample();
    reads_in_flight = 0;
    for (auto& port : ports) {
      port->sample();
      reads_in_flight += port->reads_in_flight;
    }
    max_reads_in_flight = std::max(max_reads_in_flight, reads_in_flight);
  }

  context_->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context_->timeInc(1);
  check_assertions();
  if (powered_ && rst_n_)
    for (auto& port : ports) port->after_edge();
}

void Bench::probe() {
  probes++;
  int ports_count = kL1.slice_ports;
  bool ready = top->sm_req_ready_o;
  bool rsp_valid = top->sm_rsp_valid_o;
  std::vector<bool> req_valid, rsp_ready;
  for (int port = 0; port < ports_count; port++) {
    req_valid.push_back(top->req_valid_o[port]);
    rsp_ready.push_back(top->rsp_ready_o[port]);
  }

  // sm request valid and payload
  auto saved_request = top->sm_req_i;
  top->sm_req_valid_i = !top->sm_req_valid_i;
  for (int word = 0; word < 12; word++) top->sm_req_i[word] ^= static_cast<uint32_t>(rng.next());
  top->eval();
  if (top->sm_req_ready_o != ready) ERROR("sm_req_ready_o follows sm_req_valid_i or sm_req_i in the same cycle");
  top->sm_req_valid_i = !top->sm_req_valid_i;
  top->sm_req_i = saved_request;

  // sm response ready
  top->sm_rsp_ready_i = !top->sm_rsp_ready_i;
  top->eval();
  if (top->sm_rsp_valid_o != rsp_valid) ERROR("sm_rsp_valid_o follows sm_rsp_ready_i in the same cycle");
  top->sm_rsp_ready_i = !top->sm_rsp_ready_i;

  // slice request ready, then every slice output at once
  for (int port = 0; port < ports_count; port++) top->req_ready_i[port] = !top->req_ready_i[port];
  top->eval();
  for (int port = 0; port < ports_count; port++)
    if (top->req_valid_o[port] != req_valid[static_cast<size_t>(port)])
      ERROR("req_valid_o[%d] follows req_ready_i in the same cycle", port);
  for (int port = 0; port < ports_count; port++) top->req_ready_i[port] = !top->req_ready_i[port];
  auto saved_rsp = top->rsp_i;
  auto saved_inv = top->inv_i;
  for (int port = 0; port < ports_count; port++) {
    top->rsp_valid_i[port] = !top->rsp_valid_i[port];
    top->inv_valid_i[port] = !top->inv_valid_i[port];
    for (int word = 0; word < 10; word++) top->rsp_i[port][word] ^= static_cast<uint32_t>(rng.next());
    top->inv_i[port] ^= rng.next() & ((uint64_t{1} << 46) - 1);
  }
  top->eval();
  for (int port = 0; port < ports_count; port++)
    if (top->rsp_ready_o[port] != rsp_ready[static_cast<size_t>(port)])
      ERROR("rsp_ready_o[%d] follows a slice output in the same cycle", port);
  for (int port = 0; port < ports_count; port++) {
    top->rsp_valid_i[port] = !top->rsp_valid_i[port];
    top->inv_valid_i[port] = !top->inv_valid_i[port];
  }
  top->rsp_i = saved_rsp;
  top->inv_i = saved_inv;
  top->eval();
}

void Bench::check_reset_outputs() {
  std::string high;
  if (top->sm_req_ready_o) high += " sm_req_ready_o";
  if (top->sm_rsp_valid_o) high += " sm_rsp_valid_o";
  for (int port = 0; port < kL1.slice_ports; port++) {
    std::string index = "[" + std::to_string(port) + "]";
    if (top->req_valid_o[port]) high += " req_valid_o" + index;
    if (top->rsp_ready_o[port]) high += " rsp_ready_o" + index;
    if (top->ack_valid_o[port]) high += " ack_valid_o" + index;
    if (top->inv_credit_o[port]) high += " inv_credit_o" + index;
  }
  if (!high.empty()) ERROR("reset: high while rst_ni is low:%s", high.c_str());
}

void Bench::check_assertions() {
  if (context_->gotError() && !assertion_reported_) {
    assertion_reported_ = true;
    ERROR("an RTL assertion failed (message above)");
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  for (uint64_t i = 0; i < timeout; i++) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  ERROR("timeout after %llu cycles waiting for %s", (unsigned long long)timeout, what);
  return false;
}

void Bench::assert_reset() {
  // rst_ni falls between two rising edges, so the outputs must clear at once
  bool was_powered = powered_;
  // flops that start with their internal reset already low see no reset event before the first clock edge,
  // which only a simulator shows, so the outputs at power-up are checked from the second cycle on
  reset_grace_ = was_powered ? 0 : 2;
  rst_n_ = false;
  powered_ = true;
  top->rst_ni = 0;
  top->eval();
  if (was_powered) check_reset_outputs();
  sm.reset();
  for (auto& port : ports) port->reset();
  memory.reset(cycle);
  tokens.clear();
  buffered_jobs.clear();
  slice_tags.clear();
  events.clear();
  ready_seen_ = false;
}

void Bench::release_reset() {
  rst_n_ = true;
  release_cycle_ = cycle;
  // the slices leave reset with the l1 and start their epochs a few cycles apart
  for (auto& port : ports) {
    port->epoch = 0;
    port->next_epoch_at = cycle + static_cast<uint64_t>(slice.epoch_cycles) + static_cast<uint64_t>(rng.range(0, 12));
  }
  sm.acquire_floor_cycle = cycle;
}

void Bench::reset(int low_cycles) {
  assert_reset();
  run(static_cast<uint64_t>(low_cycles));
  release_reset();
}

bool Bench::wait_ready(uint64_t limit) {
  return run_until([this] { return ready_seen_; }, limit, "sm_req_ready_o after reset");
}

bool Bench::drain(uint64_t timeout) {
  bool traffic = sm.traffic;
  sm.traffic = false;
  auto quiet = [this] {
    if (!sm.idle()) return false;
    for (auto& port : ports)
      if (!port->idle()) return false;
    return true;
  };
  // invalidations already queued by the slice still go out, but no new ones are made
  SliceSettings saved = slice;
  slice.foreign_write = 0;
  slice.evict = 0;
  slice.random_inv = 0;
  slice.meet_rate = 0;
  double ready = sm.settings.rsp_ready;
  if (!sm.hold_rsp) sm.settings.rsp_ready = std::max(ready, 0.5);
  bool ok = run_until(quiet, timeout, "every request, response, invalidation and credit to complete");
  if (!ok) {
    INFO("sm: %d requests outstanding, %s", sm.outstanding(), sm.presenting() ? "one presented" : "none presented");
    for (auto& port : ports) port->describe();
  }
  slice = saved;
  sm.settings.rsp_ready = ready;
  sm.traffic = traffic;
  return ok;
}

void Bench::final_check() {
  hooks.clear();
  request_watchers.clear();
  events.clear();
  if (powered_ && rst_n_) drain();
  uint64_t arrivals = 0, fills = 0, kept = 0;
  for (auto& port : ports) {
    arrivals += port->arrivals;
    fills += port->fills;
    kept += port->fills_kept;
  }
  INFO("checked %llu loads, %llu stores, %llu atomics, %llu fences; %llu invalidations, %llu victim fills (%llu kept, "
       "%llu after a drop)",
       (unsigned long long)sm.loads_checked, (unsigned long long)sm.stores_checked,
       (unsigned long long)sm.atomics_checked, (unsigned long long)sm.fences_checked, (unsigned long long)arrivals,
       (unsigned long long)fills, (unsigned long long)kept, (unsigned long long)late_fills);
  INFO("%llu requests accepted behind a waiting fence, %llu slice reads at most in flight",
       (unsigned long long)sm.behind_waiting_fence, (unsigned long long)max_reads_in_flight);
  INFO("%llu invalidations met a read of their line, %llu came within four cycles of its fill, %llu hinted responses "
       "arrived two epochs late, %llu cycles probed",
       (unsigned long long)inv_meets_read, (unsigned long long)inv_near_fill, (unsigned long long)late_hints,
       (unsigned long long)probes);
}

void Bench::measure(const std::string& name, double value, const std::string& relation, double target) {
  measurements.push_back({name, value, relation, target, true});
  bool met = relation == ">=" ? value >= target : value <= target;
  if (met) return;
  missed_targets_++;
  ERROR("%s %.3f misses its target %s %.3f", name.c_str(), value, relation.c_str(), target);
}

void Bench::report(const std::string& name, double value) { measurements.push_back({name, value, "", 0, false}); }

void Bench::print_measurements() const {
  for (const Measurement& entry : measurements) {
    if (!entry.has_target) {
      std::printf("MEASURE %s %s %.3f no-target\n", kL1.name, entry.name.c_str(), entry.value);
      continue;
    }
    bool met = entry.relation == ">=" ? entry.value >= entry.target : entry.value <= entry.target;
    std::printf("MEASURE %s %s %.3f target %s %.3f %s\n", kL1.name, entry.name.c_str(), entry.value,
                entry.relation.c_str(), entry.target, met ? "met" : "MISSED");
  }
}

uint64_t Bench::line_at(uint64_t high, int set, int port) {
  int bits = 0;
  while ((1 << bits) < kL1.sets) bits++;
  for (;; high++) {
    uint64_t line = (high << bits) | static_cast<uint64_t>(set);
    if (port < 0 || slice_port_of(line) == port) return line;
  }
}

std::vector<uint64_t> Bench::line_pool(int sets, int per_set, int first_set) {
  std::vector<uint64_t> lines;
  for (int set = 0; set < sets; set++)
    for (int way = 0; way < per_set; way++) {
      uint64_t line = line_at(next_high_ + static_cast<uint64_t>(rng.range(0, 50)), (first_set + set) % kL1.sets);
      next_high_ = line / static_cast<uint64_t>(kL1.sets) + 1;
      lines.push_back(line);
    }
  return lines;
}
