#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "config.h"

enum RegionMode : int { kModeInclusive = 0, kModeExclusive = 1, kModeAdaptive = 2 };

// invariants seen at the ports of every sm, checked in every test
class InvariantMonitor {
 public:
  InvariantMonitor();

  // port events of one cycle, applied together by end_cycle
  void request_accepted(int sm, const Request& request, uint64_t cycle);
  void response_valid(int sm, const Request& request, const Response& response, uint64_t cycle);
  void invalidation_received(int sm, const Invalidation& inv, uint64_t cycle);
  void acknowledged(int sm, int job, uint64_t line, uint64_t cycle);
  void read_address(uint64_t line, uint64_t first_valid, uint64_t cycle);
  void end_cycle(uint64_t cycle);

  // configuration and time base
  void register_write(uint32_t addr, uint32_t data, uint64_t cycle);
  void epoch_advanced(uint64_t cycle);
  void reset_asserted(uint64_t cycle);
  void reset_released(uint64_t cycle);
  void finish(uint64_t cycle);

  RegionMode mode_of(uint64_t addr) const;
  uint64_t last_mode_write() const { return mode_write_cycle_; }

  // first window boundary after cycle, 0 while the window phase is unknown
  uint64_t next_window_boundary(uint64_t cycle) const;

  // how often each check had something to check
  struct Counts {
    uint64_t invalidations = 0;
    uint64_t store_waits = 0;
    uint64_t read_waits = 0;
    uint64_t ar_waits = 0;
    uint64_t quiet_tracked = 0;
    uint64_t quiet_hinted = 0;
    uint64_t inclusive_reads = 0;
    uint64_t budget_windows_full = 0;
    uint64_t budget_eras = 0;
  };
  Counts counts;

 private:
  struct Interval {
    uint64_t received;
    uint64_t acked;
    int job;
  };

  struct LineSm {
    std::vector<Interval> invs;
    int pending = 0;
    bool known = false;
    uint64_t known_since = 0;
    uint64_t tracked_at = 0;
    uint64_t last_received = 0;
    bool received_any = false;
    uint64_t last_ack = 0;
    int reads = 0;
  };

  struct LineState {
    std::vector<LineSm> sms;
    int reads = 0;
    int possible = 0;
    int pending = 0;
    uint64_t busy_until = 0;
    bool busy_seen = false;
  };

  struct Need {
    int sm;
    uint64_t since;
    bool pending;
  };

  struct Open {
    Request request;
    uint64_t accept = 0;
    std::vector<Need> needs;
    RegionMode mode = kModeAdaptive;
    uint64_t mode_serial = 0;
    bool counted_read = false;
  };

  struct Event {
    int sm;
    Request request;
    Response response;
    Invalidation inv;
    int job;
    uint64_t line;
  };

  struct ArEvent {
    uint64_t line;
    uint64_t first_valid;
  };

  LineState& line_state(uint64_t line);
  bool busy(const LineState& state) const;
  void before_change(LineState& state, uint64_t cycle);
  bool possible_sharer(const LineSm& entry) const;
  void set_possible(LineState& state, LineSm& entry, bool was);
  bool acked_between(const LineSm& entry, uint64_t after, uint64_t before) const;

  void check_response(const Event& event, uint64_t cycle);
  void apply_receipt(const Event& event, uint64_t cycle);
  void apply_ack(const Event& event, uint64_t cycle);
  void apply_delivery(const Event& event, uint64_t cycle);
  void apply_accept(const Event& event, uint64_t cycle);
  void check_read_address(const ArEvent& event, uint64_t cycle);

  // budget windows of one reset era
  struct BudgetWrite {
    uint64_t cycle;
    bool window;
    uint32_t value;
  };
  struct Window {
    uint64_t start;
    uint32_t budget;
  };
  void check_budget(uint64_t end);
  std::vector<Window> schedule(uint64_t first, uint64_t end) const;
  bool budget_holds(const std::vector<Window>& windows, std::string* detail, uint64_t* full) const;

  std::unordered_map<uint64_t, LineState> lines_;
  std::map<int, Open> open_;
  std::vector<Event> accepts_;
  std::vector<Event> responses_;
  std::vector<Event> receipts_;
  std::vector<Event> acks_;
  std::vector<ArEvent> reads_;
  std::map<int, std::pair<uint64_t, int>> jobs_;

  uint32_t policy_ = 1;
  struct Forced {
    uint32_t base_lo = 0;
    uint32_t base_hi = 0;
    uint32_t size_log2 = 12;
    uint32_t ctrl = 0;
  };
  Forced forced_[4];
  uint64_t mode_serial_ = 0;
  uint64_t mode_write_cycle_ = 0;

  bool era_open_ = false;
  uint64_t release_ = 0;
  uint64_t first_advance_ = 0;
  std::vector<BudgetWrite> budget_writes_;
  std::vector<std::vector<uint64_t>> received_;
};
