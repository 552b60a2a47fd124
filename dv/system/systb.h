#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vbxw_top.h"
#include "axi_mem.h"
#include "crossbar.h"
#include "refmodel.h"
#include "rng.h"
#include "sm.h"
#include "system.h"

class Vbxw_system_tb;
class VerilatedContext;

class SystemTb {
 public:
  SystemTb(uint64_t seed, int argc, char** argv);
  ~SystemTb();

  Rng rng;
  std::vector<std::unique_ptr<AxiMemory>> mem;
  RefModel ref;
  Crossbar xbar;
  std::vector<std::unique_ptr<Sm>> sm;
  uint64_t cycle = 0;
  std::vector<std::function<void()>> hooks;

  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  void at(uint64_t when, std::function<void()> action) { events_.emplace(when, std::move(action)); }

  // every block and model is reset together
  void assert_reset();
  void release_reset();
  void reset(int low_cycles = 8);
  bool wait_ready(uint64_t limit = 2000);
  bool in_reset() const { return !rst_n_; }
  // each sm's first ready after the last reset: within the l1's bound, and taken by the request shown
  void check_first_access();

  uint32_t apb_read(int slice, uint32_t addr);
  void apb_write(int slice, uint32_t addr, uint32_t data);
  uint64_t epoch(int slice) const { return epoch_[slice]; }

  bool quiet() const;
  bool drain(uint64_t timeout = 100000);
  // after a drain: every written line read back through the l1s with system-scope loads, then the
  // reference model's checks of loads, atomics and the image
  void final_check();
  bool checked = false;
  // checker self-test only: one byte of the read-back image is altered
  bool corrupt_image = false;

  // fresh lines, never touched before in the test, on one slice
  uint64_t fresh_line(int slice);
  uint64_t fresh_line_in_set(int slice, int l1_set);
  // memory as it was when the last reset was released
  uint8_t base_byte(uint64_t addr) const;

  void measure(const std::string& name, double value) { figures_.push_back({name, value}); }
  void print_figures() const;
  void check_assertions();
  // coverage builds only: the counts of a passing test go to BXW_COVERAGE_DIR
  void write_coverage(const std::string& test);

  Vbxw_system_tb* top = nullptr;

 private:
  void check_reset_outputs();
  void probe_independence();
  void copy_memory_ports(int slice, bool inputs);

  VerilatedContext* context_ = nullptr;
  std::array<SmSide, kNumL1> sm_side_;
  std::array<LinkSide, kLinks> link_side_;
  std::array<Vbxw_top, kSlices> axi_;
  bool rst_n_ = true;
  bool powered_ = false;
  int reset_grace_ = 0;
  std::array<uint64_t, kSlices> epoch_{};
  std::array<uint64_t, kSlices> epoch_change_{};
  std::array<bool, kSlices> epoch_started_{};
  uint64_t release_cycle_ = 0;
  uint64_t fresh_next_ = 0x100000;
  bool assertion_reported_ = false;
  std::multimap<uint64_t, std::function<void()>> events_;
  std::vector<std::pair<std::string, double>> figures_;
  std::shared_ptr<const std::map<uint64_t, std::array<uint8_t, kLineBytes>>> era_image_;
};
