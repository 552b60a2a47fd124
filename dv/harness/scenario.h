#pragma once

#include <cstdint>
#include <memory>
#include <vector>

#include "tests.h"

// a request whose completion a test waits for without blocking the clock
struct Tracker {
  bool done = false;
  Completion result;
};

using TrackerPtr = std::shared_ptr<Tracker>;
inline TrackerPtr tracker() { return std::make_shared<Tracker>(); }
inline CompletionHandler handler_of(const TrackerPtr& pending) {
  return [pending](const Completion& completion) {
    pending->result = completion;
    pending->done = true;
  };
}

// every MSHR held by a read from an sm at or above first_sm, each fill waiting for its last beat
class MshrWall {
 public:
  explicit MshrWall(Tb& tb) : tb_(tb) {}
  bool build(int first_sm, uint32_t avoid_set);
  uint64_t key() const { return lines_.front(); }
  void release_key() { tb_.mem.release_reads(lines_.front()); }
  void release_all();
  const std::vector<uint64_t>& lines() const { return lines_; }

 private:
  Tb& tb_;
  std::vector<uint64_t> lines_;
};

// sets BUDGET and WINDOW and waits for the start of a window with the new values
uint64_t throttle(Tb& tb, uint32_t budget, uint32_t window);

// waits until the next window boundary is at least cycles away and the last one a few cycles past
void clear_of_boundary(Tb& tb, uint64_t cycles);

// a BUDGET or WINDOW write placed clear of window boundaries, so that its window is known
void write_budget_register(Tb& tb, uint32_t addr, uint32_t value);

// fixed delay from the arrival of an invalidation to its acknowledge
void ack_delay(Tb& tb, int sm, int cycles);

// a read that must be delivered tracked for the scenario to mean anything
bool expect_tracked(const Completion& read, const char* scenario);

// sm spends its only token of the window on an invalidation of a line of its own
bool spend_token(Tb& tb, int sm, int writer, uint32_t set, const char* name);

// true once sm has received an invalidation of line at or after cycle after
bool received_invalidation(Tb& tb, int sm, uint64_t line, uint64_t after = 0);

bool same_bytes(const Sector& a, const Sector& b, uint32_t mask = 0xffffffffu);
