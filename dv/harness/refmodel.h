#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "config.h"

constexpr uint64_t kNever = ~uint64_t{0};

// gpu-scope memory as a history of writes, checked after the fact
class RefModel {
 public:
  using BaseByte = std::function<uint8_t(uint64_t addr)>;

  explicit RefModel(BaseByte base) : base_(std::move(base)) {}

  struct Write {
    int sm = -1;
    uint64_t seq = 0;
    uint64_t accept = kNever;
    uint64_t ack = kNever;
    uint64_t sector = 0;
    uint32_t mask = 0;
    Sector data{};
    bool uncertain = false;
    bool failed = false;
    int atomic = -1;
    // response of a failed write-through, and the cycle up to which a test keeps its line resident
    uint64_t response = kNever;
    uint64_t resident_until = 0;
  };

  struct Load {
    int sm = 0;
    uint64_t seq = 0;
    uint64_t accept = 0;
    uint64_t end = 0;
    uint64_t acquire = 0;
    uint64_t sector = 0;
    Sector data{};
    bool from_l1 = false;
  };

  struct Atomic {
    int sm = 0;
    uint64_t seq = 0;
    uint64_t addr = 0;
    int op = 0;
    int size = 0;
    uint64_t operand = 0;
    uint64_t compare = 0;
    uint64_t accept = kNever;
    uint64_t ack = kNever;
    int status = -1;
    bool unknown = false;
    uint64_t observed = 0;
    int write = -1;
  };

  int begin_write(int sm, uint64_t seq, uint64_t sector, uint32_t mask, const Sector& data);
  void accept_write(int id, uint64_t cycle) { writes_[id].accept = cycle; }
  void ack_write(int id, uint64_t cycle, bool ok);
  void mark_uncertain(int id, uint64_t cycle) {
    writes_[id].uncertain = true;
    writes_[id].failed = false;
    writes_[id].response = cycle;
  }

  // a failed write-through stays performed in the slice until its line is evicted, so loads that end
  // while a test keeps the line resident must see it as acknowledged at its response
  void keep_in_slice(int id, uint64_t until) { writes_[id].resident_until = until; }
  void host_write(uint64_t cycle, uint64_t addr, const uint8_t* bytes, int count);

  int begin_atomic(int sm, uint64_t seq, uint64_t addr, int op, int size, uint64_t operand,
                   uint64_t compare);
  void accept_atomic(int id, uint64_t cycle);
  void complete_atomic(int id, uint64_t cycle, int status, uint64_t old_value, bool unknown);

  void record_load(const Load& load) { loads_.push_back(load); }
  const Write& write(int id) const { return writes_[id]; }
  int atomic_write(int id) const { return atomics_[id].write; }

  // lines whose data the specification allows to be lost
  void exclude_line(uint64_t line) { excluded_lines_.insert(line); }

  // can this byte of another sm's tracked copy still be current once write id is acknowledged
  bool value_may_follow(int id, int byte, uint8_t value) const;

  // the writes of one byte, for error messages
  std::string history(uint64_t sector, int byte) const;

  // every write that could have left older is acknowledged before any that could have left newer
  bool definitely_older(uint64_t sector, int byte, uint8_t older, uint8_t newer, uint64_t now) const;

  // checks every load and atomic so far and the memory image if one is given
  int check(const std::function<uint8_t(uint64_t)>* memory);

  // forgets the history after a reset of the slice; memory becomes the new base
  void new_era(BaseByte base);

  std::set<uint64_t> written_lines() const;
  uint64_t load_count() const { return loads_.size(); }
  uint64_t write_count() const { return writes_.size(); }
  uint64_t atomic_count() const { return atomics_.size(); }
  uint64_t checked_loads = 0;
  uint64_t checked_bytes = 0;

  static uint64_t apply_atomic(int op, int size, uint64_t old_value, uint64_t operand,
                               uint64_t compare);

 private:
  bool serialize_atomics(uint64_t granule, std::vector<int>& ops);
  bool check_load(const Load& load);
  uint8_t write_byte(const Write& write, int byte) const { return write.data.b[byte]; }

  BaseByte base_;
  std::vector<Write> writes_;
  std::vector<Load> loads_;
  std::vector<Atomic> atomics_;
  std::unordered_map<uint64_t, std::vector<int>> sector_writes_;
  std::set<uint64_t> excluded_lines_;
  std::set<uint64_t> unknown_granules_;
  int reported_ = 0;
};
