#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "config.h"
#include "l1.h"
#include "monitor.h"
#include "refmodel.h"
#include "rng.h"

class Vbxw_top;
class VerilatedContext;

// operations issued from the replay queues since the start of the run, and those of them woken
// by a freed store-data pool entry
uint64_t probe_replay_passes();
uint64_t probe_pool_replay_passes();

struct Measurement {
  std::string name;
  double value;
  std::string relation;
  double target;
  bool has_target;
};

class Tb {
 public:
  Tb(uint64_t seed, int argc, char** argv);
  ~Tb();

  Rng rng;
  AxiMemory mem;
  RefModel ref;
  InvariantMonitor monitor;
  std::vector<std::unique_ptr<L1>> l1;
  uint64_t cycle = 0;
  std::vector<Measurement> measurements;

  // program hooks run at the start of every cycle
  std::vector<std::function<void()>> hooks;

  void step();
  void at(uint64_t when, std::function<void()> action) { events_.emplace(when, std::move(action)); }
  uint64_t apb_access_cycle() const { return apb_access_cycle_; }
  uint64_t first_epoch_advance() const { return first_epoch_advance_; }
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);

  // asserts rst_ni between clock edges and resets every model with the slice
  void assert_reset();
  void release_reset();
  void reset(int low_cycles = 8);
  bool wait_ready(uint64_t limit);
  bool in_reset() const { return !rst_n_; }
  uint64_t reset_release_cycle() const { return release_cycle_; }

  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  void apb_write(uint32_t addr, uint32_t data, bool* slverr = nullptr);

  bool all_quiet() const;
  bool drain(uint64_t timeout = 60000);
  void flush(const std::set<uint64_t>& lines);
  int check(bool with_memory);
  bool checked = false;
  // set by a test that provokes an RTL assertion on purpose
  bool expect_assertion = false;
  bool assertion_seen = false;
  uint64_t initial_state_hash = 0;
  void check_counters();
  void check_assertions();
  // coverage builds only: the counts of a passing test go to BXW_COVERAGE_DIR
  void write_coverage(const std::string& test);

  // figures are printed at the end, and only by a run whose sole errors are missed targets
  void measure(const std::string& name, double value, const std::string& relation, double target);
  void report(const std::string& name, double value);
  int missed_targets() const { return missed_targets_; }
  void print_measurements() const;

  // end of every test: nothing may stay outstanding, and the last reset era gets its budget check
  void final_check();

  // addresses
  static uint64_t line_in_set(uint64_t high, uint32_t set);
  uint64_t fresh_line(uint32_t set);
  bool ready_seen() const { return ready_seen_; }
  uint64_t ready_cycle() const { return ready_cycle_; }

  Vbxw_top* top = nullptr;

 private:
  void check_reset_outputs();
  void check_tracked_copies(int writer, int write);
  void check_read_delivery(int reader, uint64_t sector, const Sector& data);
  void apb_transfer(bool write, uint32_t addr, uint32_t data, uint32_t* read, bool* slverr);

  VerilatedContext* context_ = nullptr;
  bool rst_n_ = true;
  uint64_t release_cycle_ = 0;
  bool ready_seen_ = false;
  uint64_t ready_cycle_ = 0;
  bool pready_seen_ = false;
  uint64_t epoch_ = 0;
  uint64_t epoch_change_cycle_ = 0;
  bool epoch_started_ = false;
  uint64_t fresh_high_ = 0x40000;
  uint64_t bready_low_cycles_ = 0;
  bool assertion_reported_ = false;
  bool powered_ = false;
  int reset_grace_ = 0;
  uint64_t apb_access_cycle_ = 0;
  uint64_t first_epoch_advance_ = 0;
  std::multimap<uint64_t, std::function<void()>> events_;
  int missed_targets_ = 0;
  bool ar_waiting_ = false;
  uint64_t l1_crossings_[2] = {0, 0};
  uint64_t ar_first_valid_ = 0;
};
