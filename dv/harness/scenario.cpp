#include "scenario.h"

#include "log.h"

bool MshrWall::build(int first_sm, uint32_t avoid_set) {
  lines_.clear();
  int count = kCfg.mshrs;
  int users = kCfg.num_sm - first_sm;
  int next_sm = 0;
  uint32_t set = 0;
  tb_.run_until(
      [&] {
        for (int tries = 0; tries < users && static_cast<int>(lines_.size()) < count; tries++) {
          int sm = first_sm + next_sm++ % users;
          if (!tb_.l1[sm]->can_issue()) continue;
          if (set % kCfg.sets == avoid_set) set++;
          uint64_t line = tb_.fresh_line(set++ % kCfg.sets);
          tb_.mem.hold_reads(line);
          lines_.push_back(line);
          tb_.l1[sm]->load(line * kLineBytes);
        }
        return static_cast<int>(lines_.size()) >= count;
      },
      5000, "the misses that occupy every MSHR");
  return tb_.run_until(
      [&] {
        if (tb_.mem.outstanding_reads() != count) return false;
        for (uint64_t line : lines_)
          if (tb_.mem.beats_left(line) != 1) return false;
        return true;
      },
      8000, "every MSHR to hold a fill that waits for its last beat");
}

void MshrWall::release_all() {
  for (uint64_t line : lines_) tb_.mem.release_reads(line);
}

void clear_of_boundary(Tb& tb, uint64_t cycles) {
  for (int wait = 0; wait < 70000; wait++) {
    uint64_t next = tb.monitor.next_window_boundary(tb.cycle);
    bool known = next != 0 && tb.cycle > 0;
    if (known && next > tb.cycle + cycles && tb.monitor.next_window_boundary(tb.cycle - 1) == next) return;
    tb.step();
  }
  ERROR("no cycle clear of a window boundary was found");
}

void write_budget_register(Tb& tb, uint32_t addr, uint32_t value) {
  // the access phase ends two cycles after the start
  clear_of_boundary(tb, 4);
  tb.apb_write(addr, value);
}

uint64_t throttle(Tb& tb, uint32_t budget, uint32_t window) {
  tb.run_until([&] { return tb.first_epoch_advance() != 0; }, 2 * static_cast<uint64_t>(kCfg.epoch_cycles),
               "the first epoch advance, which fixes the window phase");

  // both writes land inside one window, so both take effect at its end
  clear_of_boundary(tb, 10);
  tb.apb_write(reg::kBudget, budget);
  tb.apb_write(reg::kWindow, window);
  uint64_t boundary = tb.monitor.next_window_boundary(tb.apb_access_cycle());
  if (!boundary) {
    ERROR("throttle: the window boundaries are unknown");
    return tb.cycle;
  }
  tb.run(boundary + 2 - tb.cycle);
  return boundary;
}

void ack_delay(Tb& tb, int sm, int cycles) {
  tb.l1[sm]->settings.inv_min_delay = cycles;
  tb.l1[sm]->settings.inv_max_delay = cycles;
}

bool expect_tracked(const Completion& read, const char* scenario) {
  if (read.status == kStatusOk && read.tracked) return true;
  ERROR("%s: the read of %llx was delivered %s, so the case under test was not reached", scenario,
        (unsigned long long)read.addr, read.status == kStatusOk ? "untracked" : status_name(read.status));
  return false;
}

bool spend_token(Tb& tb, int sm, int writer, uint32_t set, const char* name) {
  uint64_t line = tb.fresh_line(set);
  expect_tracked(do_load(tb, sm, line * kLineBytes), name);
  tb.l1[writer]->store(line * kLineBytes, 0x1u, random_sector(tb.rng));
  bool spent = tb.run_until([&] { return received_invalidation(tb, sm, line); }, 600, "the token to be spent");
  tb.drain();
  return spent;
}

bool received_invalidation(Tb& tb, int sm, uint64_t line, uint64_t after) {
  return tb.l1[sm]->receive_cycle(line, after) != 0;
}

bool same_bytes(const Sector& a, const Sector& b, uint32_t mask) {
  for (int byte = 0; byte < kSectorBytes; byte++)
    if (((mask >> byte) & 1u) && a.b[byte] != b.b[byte]) return false;
  return true;
}
