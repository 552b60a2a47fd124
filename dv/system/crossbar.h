#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "rng.h"
#include "system.h"

class Vbxw_system_tb;

struct LinkDelay {
  int min = 1;
  int max = 4;
};

// registered delay stages between the l1s and the slices, in order on every channel
class Crossbar {
 public:
  explicit Crossbar(Rng& rng);

  // delay of every channel to and from one slice
  std::array<LinkDelay, kSlices> delay;
  int depth = 4;
  // the crossbar stops taking responses from a slice port, or stops handing them to an l1 port
  std::array<bool, kLinks> hold_slice_rsp{};
  std::array<bool, kLinks> hold_l1_rsp{};
  // the crossbar takes no request from an l1 port
  std::array<bool, kLinks> hold_l1_req{};
  // epoch of each slice, kept up to date by the testbench
  std::array<uint64_t, kSlices> epoch{};

  void reset();
  void drive(std::array<LinkSide, kLinks>& l1, Vbxw_system_tb* top, uint64_t cycle);
  void sample(std::array<LinkSide, kLinks>& l1, Vbxw_system_tb* top, uint64_t cycle);
  bool quiet() const;
  // an invalidation left unacknowledged this long breaks the acknowledge bounds of the l1
  uint64_t ack_limit = 40;
  void report_busy() const;
  void check_drained() const;

  // statistics
  uint64_t requests = 0;
  uint64_t victim_fills = 0;
  // victim fills whose epoch is two or more behind their slice's when they leave the l1
  uint64_t old_victim_fills = 0;
  // hinted responses handed to an l1 two or more epochs after their own, which it must install
  // without the hint and never hand back
  uint64_t late_hinted = 0;
  uint64_t invalidations = 0;
  uint64_t acks = 0;
  uint64_t credits = 0;
  std::array<uint64_t, kSlices> tracked_reads{};
  std::array<uint64_t, kSlices> hinted_reads{};

 private:
  struct Timed {
    Bits bits;
    uint64_t ready;
  };

  struct Pipe {
    std::deque<Timed> items;
    uint64_t last_ready = 0;
    void push(const Bits& bits, uint64_t ready) {
      if (ready < last_ready) ready = last_ready;
      items.push_back({bits, ready});
      last_ready = ready;
    }
    bool head_ready(uint64_t cycle) const { return !items.empty() && items.front().ready <= cycle; }
    void clear() {
      items.clear();
      last_ready = 0;
    }
  };

  struct Link {
    Pipe req;
    Pipe rsp;
    Pipe inv;
    Pipe credit;
    Pipe ack;
    // l1 side
    bool req_ready = false;
    bool rsp_valid = false;
    bool req_waiting = false;
    Bits req_waiting_bits;
    std::map<int, std::pair<uint64_t, Request>> tags;
    std::map<int, int> jobs;
    // invalidations delivered and not yet acknowledged, in arrival order, and the cycles owed a credit
    std::deque<std::pair<int, uint64_t>> unacked;
    std::deque<uint64_t> credit_due;
    uint64_t delivered = 0;
    uint64_t returned = 0;
    uint64_t acked = 0;
    // slice side
    bool slice_req_valid = false;
    bool slice_rsp_ready = false;
  };

  uint64_t ready_time(int slice, uint64_t cycle);
  void check_victim_fill(int l1, const Request& request);

  struct Hinted {
    uint64_t epoch;
    Sector data;
  };
  // hinted sectors delivered to each l1, which alone it may hand back
  std::array<std::map<uint64_t, std::deque<Hinted>>, kNumL1> hinted_;

  Rng& rng_;
  std::array<Link, kLinks> links_;
};
