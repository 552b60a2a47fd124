#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "refmodel.h"
#include "rng.h"
#include "system.h"

struct SmResult {
  int kind = 0;
  int status = 0;
  Sector data{};
  uint64_t value = 0;
  uint64_t accept = 0;
  uint64_t end = 0;
};

constexpr unsigned kAllowOk = 1u << kStatusOk;
constexpr unsigned kAllowBusError = 1u << kStatusBusError;
constexpr unsigned kAllowBadRequest = 1u << kStatusBadRequest;

struct SmOp {
  int kind = kL1Load;
  int scope = kScopeGpu;
  uint64_t addr = 0;
  uint32_t mask = 0;
  Sector data{};
  int amo_op = kAmoAdd;
  int amo_size = 0;
  uint64_t operand = 0;
  uint64_t compare = 0;
  // idle cycles between the acceptance of the previous request and this one's valid
  int gap = 0;
  unsigned allowed = kAllowOk;
  // read-back loads of the final image are not checked as loads
  bool record = true;
  std::function<void(const SmResult&)> done;
};

SmOp load_op(uint64_t addr, int scope = kScopeGpu);
SmOp store_op(uint64_t addr, uint32_t mask, const Sector& data, int scope = kScopeGpu);
SmOp store_word(uint64_t addr, uint32_t value, int scope = kScopeGpu);
SmOp atomic_op(uint64_t addr, int op, int size, uint64_t operand, uint64_t compare = 0, int scope = kScopeGpu);
SmOp fence_op(int kind, int scope = kScopeGpu);
uint32_t word_of(const Sector& data, uint64_t addr);

// the program side of one sm: presents its requests in order and checks every response
class Sm {
 public:
  Sm(int index, Rng& rng, RefModel& ref);

  double rsp_ready = 0.85;
  // checker self-test only: the next load or atomic result is altered before it is checked
  bool corrupt_load = false;
  bool corrupt_atomic = false;
  bool hold_rsp = false;
  int max_outstanding = 64;

  void push(SmOp op) { program_.push_back(std::move(op)); }
  bool idle() const { return program_.empty() && !presenting_ && outstanding_.empty(); }
  bool program_empty() const { return program_.empty() && !presenting_; }
  int outstanding() const { return static_cast<int>(outstanding_.size()); }

  void drive(SmSide& side, uint64_t cycle);
  void sample(SmSide& side, uint64_t cycle);
  void reset(uint64_t cycle);
  void check_idle() const;
  // gpu-scope loads of one sector in order: the later never returns a value older than the earlier
  int check_load_order(uint64_t now) const;

  // statistics
  uint64_t accepted = 0;
  uint64_t responses = 0;
  uint64_t loads = 0;
  uint64_t bus_errors = 0;
  uint64_t first_ready = 0;
  uint64_t first_accept = 0;
  bool first_ready_presented = false;
  uint64_t last_response = 0;

 private:
  struct Pending {
    SmOp op;
    int tag = -1;
    uint64_t seq = 0;
    uint64_t present = 0;
    uint64_t accept = 0;
    uint64_t acquire = 0;
    int write = -1;
    int atomic = -1;
  };

  struct LoadSeen {
    uint64_t accept;
    uint64_t end;
    Sector data;
  };

  struct LoadPair {
    uint64_t sector;
    Sector earlier;
    Sector later;
    uint64_t earlier_end;
    uint64_t later_accept;
  };

  void present(uint64_t cycle);
  void complete(Pending& pending, const SmResponse& response, uint64_t cycle);
  void complete_checked(Pending& pending, const SmResponse& response, uint64_t cycle);
  int expected_kind(int kind) const;

  int index_;
  Rng& rng_;
  RefModel& ref_;
  std::deque<SmOp> program_;
  bool presenting_ = false;
  Pending current_;
  Bits current_bits_;
  uint64_t ready_at_ = 0;
  bool head_scheduled_ = false;
  std::vector<int> free_tags_;
  std::map<int, Pending> outstanding_;
  uint64_t seq_ = 0;
  uint64_t acquire_time_ = 0;
  bool rsp_ready_ = false;
  bool rsp_waiting_ = false;
  Bits rsp_waiting_bits_;
  bool ready_seen_ = false;
  std::map<uint64_t, std::deque<LoadSeen>> gpu_loads_;
  std::vector<LoadPair> pairs_;
};
