#include "monitor.h"

#include <algorithm>
#include <cstdio>

#include "log.h"

namespace {

constexpr uint64_t kOpen = ~uint64_t{0};
constexpr uint32_t kResetBudget = 256;
constexpr uint32_t kResetWindow = 256;

// a write that completes in the last two cycles of a window waits for the boundary after the next
constexpr uint64_t kBoundarySlack = 2;

int key_of(int sm, int tag) { return sm * kMaxTags + tag; }

uint32_t effective(uint32_t value) { return value == 0 ? 1 : value; }

}  // namespace

InvariantMonitor::InvariantMonitor() { received_.assign(kCfg.num_sm, {}); }

InvariantMonitor::LineState& InvariantMonitor::line_state(uint64_t line) {
  LineState& state = lines_[line];
  if (state.sms.empty()) state.sms.resize(kCfg.num_sm);
  return state;
}

bool InvariantMonitor::busy(const LineState& state) const {
  return state.possible > 0 || state.reads >= 2 || state.pending > 0;
}

void InvariantMonitor::before_change(LineState& state, uint64_t cycle) {
  if (!busy(state)) return;
  state.busy_until = cycle;
  state.busy_seen = true;
}

bool InvariantMonitor::possible_sharer(const LineSm& entry) const { return entry.tracked_at > entry.last_ack; }

void InvariantMonitor::set_possible(LineState& state, LineSm& entry, bool was) {
  bool now = possible_sharer(entry);
  if (now != was) state.possible += now ? 1 : -1;
}

bool InvariantMonitor::acked_between(const LineSm& entry, uint64_t after, uint64_t before) const {
  // acknowledges close the intervals in arrival order, so ack cycles rise along the vector
  auto found = std::upper_bound(entry.invs.begin(), entry.invs.end(), after,
                                [](uint64_t value, const Interval& interval) { return value < interval.acked; });
  return found != entry.invs.end() && found->acked != kOpen && found->acked < before;
}

void InvariantMonitor::request_accepted(int sm, const Request& request, uint64_t) {
  Event event{};
  event.sm = sm;
  event.request = request;
  accepts_.push_back(event);
}

void InvariantMonitor::response_valid(int sm, const Request& request, const Response& response, uint64_t) {
  Event event{};
  event.sm = sm;
  event.request = request;
  event.response = response;
  responses_.push_back(event);
}

void InvariantMonitor::invalidation_received(int sm, const Invalidation& inv, uint64_t) {
  Event event{};
  event.sm = sm;
  event.inv = inv;
  receipts_.push_back(event);
}

void InvariantMonitor::acknowledged(int sm, int job, uint64_t line, uint64_t) {
  Event event{};
  event.sm = sm;
  event.job = job;
  event.line = line;
  acks_.push_back(event);
}

void InvariantMonitor::read_address(uint64_t line, uint64_t first_valid, uint64_t) {
  reads_.push_back({line, first_valid});
}

void InvariantMonitor::end_cycle(uint64_t cycle) {
  // checks see the state left by earlier cycles, updates then follow in port order
  for (const ArEvent& event : reads_) check_read_address(event, cycle);
  for (const Event& event : responses_) check_response(event, cycle);
  for (const Event& event : acks_) apply_ack(event, cycle);
  for (const Event& event : receipts_) apply_receipt(event, cycle);
  for (const Event& event : responses_) apply_delivery(event, cycle);
  for (const Event& event : accepts_) apply_accept(event, cycle);
  reads_.clear();
  responses_.clear();
  acks_.clear();
  receipts_.clear();
  accepts_.clear();
}

void InvariantMonitor::check_read_address(const ArEvent& event, uint64_t cycle) {
  auto found = lines_.find(event.line);
  if (found == lines_.end()) return;
  bool earlier = false;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    const LineSm& entry = found->second.sms[sm];
    if (entry.invs.empty() || entry.invs.front().received >= event.first_valid) continue;
    earlier = true;
    auto open = std::lower_bound(entry.invs.begin(), entry.invs.end(), event.first_valid,
                                 [](const Interval& interval, uint64_t value) { return interval.acked < value; });
    if (open != entry.invs.end() && open->received < event.first_valid)
      ERROR("inv: AR for line %llx valid @%llu (handshake @%llu) while sm%d's invalidation of the line received "
            "@%llu was unacknowledged",
            (unsigned long long)event.line, (unsigned long long)event.first_valid, (unsigned long long)cycle, sm,
            (unsigned long long)open->received);
  }
  if (earlier) counts.ar_waits++;
}

void InvariantMonitor::check_response(const Event& event, uint64_t cycle) {
  auto found = open_.find(key_of(event.sm, event.request.tag));
  if (found == open_.end()) return;
  const Open& open = found->second;
  const Request& request = open.request;
  const Response& response = event.response;
  uint64_t line = line_of(request.addr);
  LineState& state = line_state(line);

  bool performed = response.status == kStatusOk ||
                   (request.kind == kReqWrite && request.scope == kScopeSystem && response.status == kStatusBusError);
  if (performed && !open.needs.empty()) {
    if (request.kind == kReqRead)
      counts.read_waits++;
    else
      counts.store_waits++;
    for (const Need& need : open.needs) {
      if (acked_between(state.sms[need.sm], open.accept, cycle)) continue;
      if (request.kind == kReqRead)
        ERROR("inv: sm%d's read of line %llx accepted @%llu got data @%llu before sm%d acknowledged the "
              "invalidation of the line it held @%llu",
              event.sm, (unsigned long long)line, (unsigned long long)open.accept, (unsigned long long)cycle,
              need.sm, (unsigned long long)need.since);
      else
        ERROR("inv: sm%d's %s to line %llx accepted @%llu answered @%llu before sm%d acknowledged an invalidation "
              "of the line (%s @%llu)",
              event.sm, req_kind_name(request.kind), (unsigned long long)line, (unsigned long long)open.accept,
              (unsigned long long)cycle, need.sm,
              need.pending ? "its invalidation was outstanding since" : "it was delivered a tracked copy",
              (unsigned long long)need.since);
    }
  }

  // line mode against the region mode that software forced
  if (request.kind != kReqRead || response.status != kStatusOk || request.scope == kScopeSystem) return;
  if (open.mode == kModeAdaptive || open.mode_serial != mode_serial_) return;
  bool quiet = !(state.busy_seen && state.busy_until >= open.accept) && !busy(state);
  if (open.mode == kModeInclusive) {
    counts.inclusive_reads++;
    if (response.hint)
      ERROR("mode: sm%d's read of line %llx in a forced inclusive region (accepted @%llu) delivered with a hint",
            event.sm, (unsigned long long)line, (unsigned long long)open.accept);
    if (quiet) {
      counts.quiet_tracked++;
      if (!response.tracked)
        ERROR("mode: sm%d's read of line %llx in a forced inclusive region, with no sharer, read or invalidation "
              "of the line in flight since @%llu, delivered untracked",
              event.sm, (unsigned long long)line, (unsigned long long)open.accept);
    }
  } else if (quiet) {
    counts.quiet_hinted++;
    if (response.tracked || !response.hint)
      ERROR("mode: sm%d's read of line %llx in a forced exclusive region, with no sharer, read or invalidation "
            "of the line in flight since @%llu, delivered %s",
            event.sm, (unsigned long long)line, (unsigned long long)open.accept,
            response.tracked ? "tracked" : "without a hint");
  }
}

void InvariantMonitor::apply_ack(const Event& event, uint64_t cycle) {
  auto job = jobs_.find(event.job);
  if (job != jobs_.end() && --job->second.second <= 0) jobs_.erase(job);

  LineState& state = line_state(event.line);
  LineSm& entry = state.sms[event.sm];
  auto open = std::find_if(entry.invs.begin(), entry.invs.end(),
                           [](const Interval& interval) { return interval.acked == kOpen; });
  if (open == entry.invs.end()) {
    ERROR("inv: sm%d acknowledged job %d of line %llx with no invalidation of the line outstanding", event.sm,
          event.job, (unsigned long long)event.line);
    return;
  }
  before_change(state, cycle);
  open->acked = cycle;
  bool was = possible_sharer(entry);
  entry.pending--;
  state.pending--;
  entry.last_ack = cycle;
  entry.known = false;
  set_possible(state, entry, was);
}

void InvariantMonitor::apply_receipt(const Event& event, uint64_t cycle) {
  const Invalidation& inv = event.inv;
  if (inv.job < 0 || inv.job >= kCfg.jobs)
    ERROR("inv: sm%d received job index %d for line %llx, not below Cfg.Jobs = %d", event.sm, inv.job,
          (unsigned long long)inv.line, kCfg.jobs);
  auto& job = jobs_[inv.job];
  if (job.second > 0 && job.first != inv.line)
    ERROR("inv: job %d sent an invalidation of line %llx while invalidations of line %llx under the same index "
          "are unacknowledged",
          inv.job, (unsigned long long)inv.line, (unsigned long long)job.first);
  job.first = inv.line;
  job.second++;

  // only a sharer is invalidated: a tracked copy not yet given up, or a read of the line not yet answered
  LineState& state = line_state(inv.line);
  LineSm& entry = state.sms[event.sm];
  counts.invalidations++;
  if (entry.reads == 0 && !possible_sharer(entry))
    ERROR("inv: sm%d received an invalidation of line %llx (job %d) without a tracked copy or a read of the line "
          "since its last acknowledge",
          event.sm, (unsigned long long)inv.line, inv.job);
  before_change(state, cycle);
  entry.invs.push_back({cycle, kOpen, inv.job});
  entry.pending++;
  state.pending++;
  entry.known = false;
  entry.last_received = cycle;
  entry.received_any = true;
  if (era_open_) received_[event.sm].push_back(cycle);
}

void InvariantMonitor::apply_delivery(const Event& event, uint64_t cycle) {
  auto found = open_.find(key_of(event.sm, event.request.tag));
  if (found == open_.end()) return;
  Open open = found->second;
  open_.erase(found);
  if (open.request.kind != kReqRead) return;
  LineState& state = line_state(line_of(open.request.addr));
  LineSm& entry = state.sms[event.sm];
  if (open.counted_read) {
    before_change(state, cycle);
    entry.reads--;
    state.reads--;
  }
  if (event.response.status != kStatusOk || !event.response.tracked) return;
  before_change(state, cycle);
  bool was = possible_sharer(entry);
  entry.tracked_at = cycle;
  set_possible(state, entry, was);

  // an invalidation that met the read leaves open whether the read came before its job
  if (!entry.received_any || entry.last_received < open.accept) {
    entry.known = true;
    entry.known_since = cycle;
  }
}

void InvariantMonitor::apply_accept(const Event& event, uint64_t cycle) {
  const Request& request = event.request;
  int key = key_of(event.sm, request.tag);
  if (open_.count(key))
    ERROR("inv: sm%d tag %d accepted @%llu while a request with that tag is outstanding", event.sm, request.tag,
          (unsigned long long)cycle);
  Open open;
  open.request = request;
  open.accept = cycle;
  uint64_t line = line_of(request.addr);
  LineState& state = line_state(line);

  if (request.kind == kReqRead) {
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      const LineSm& entry = state.sms[sm];
      if (entry.pending > 0) open.needs.push_back({sm, entry.invs[entry.invs.size() - entry.pending].received, true});
    }
    if (request.scope != kScopeSystem) {
      before_change(state, cycle);
      state.sms[event.sm].reads++;
      state.reads++;
      open.counted_read = true;
    }
    open.mode = cycle > mode_write_cycle_ ? mode_of(request.addr) : kModeAdaptive;
    open.mode_serial = mode_serial_;
  } else if (request.kind == kReqWrite || request.kind == kReqAtomic) {
    // a system-scope atomic also invalidates the copy of its own sm
    bool own = request.kind == kReqAtomic && request.scope == kScopeSystem;
    for (int sm = 0; sm < kCfg.num_sm; sm++) {
      const LineSm& entry = state.sms[sm];
      if (sm == event.sm && !(own && entry.known)) continue;
      if (entry.pending > 0)
        open.needs.push_back({sm, entry.invs[entry.invs.size() - entry.pending].received, true});
      else if (entry.known)
        open.needs.push_back({sm, entry.known_since, false});
    }
  }
  open_[key] = open;
}

void InvariantMonitor::register_write(uint32_t addr, uint32_t data, uint64_t cycle) {
  if (addr == 0x020) {
    if ((data & 3u) != 3u) policy_ = data & 3u;
  } else if (addr >= 0x040 && addr < 0x080) {
    Forced& window = forced_[(addr - 0x040) / 16];
    switch (addr % 16) {
      case 0x0: window.base_lo = data & 0xfffff000u; break;
      case 0x4: window.base_hi = data & 0xffffu; break;
      case 0x8: window.size_log2 = data & 0x3fu; break;
      default: window.ctrl = data & 3u; break;
    }
  } else if (addr == 0x02c || addr == 0x030) {
    budget_writes_.push_back({cycle, addr == 0x030, data & 0xffffu});
    return;
  } else {
    return;
  }
  mode_serial_++;
  mode_write_cycle_ = cycle;
}

RegionMode InvariantMonitor::mode_of(uint64_t addr) const {
  for (const Forced& window : forced_) {
    if (!(window.ctrl & 1u)) continue;
    int bits = static_cast<int>(std::min(48u, std::max(12u, window.size_log2)));
    uint64_t base = (uint64_t{window.base_hi} << 32) | window.base_lo;
    if (bits >= 48 || ((addr ^ base) >> bits) == 0) return (window.ctrl & 2u) ? kModeExclusive : kModeInclusive;
  }
  if (policy_ == 1) return kModeInclusive;
  if (policy_ == 2) return kModeExclusive;
  return kModeAdaptive;
}

void InvariantMonitor::epoch_advanced(uint64_t cycle) {
  if (era_open_ && !first_advance_) first_advance_ = cycle;
}

void InvariantMonitor::reset_asserted(uint64_t cycle) {
  check_budget(cycle);
  lines_.clear();
  open_.clear();
  accepts_.clear();
  responses_.clear();
  receipts_.clear();
  acks_.clear();
  reads_.clear();
  jobs_.clear();
  policy_ = 1;
  for (Forced& window : forced_) window = Forced{};
  mode_serial_++;
  mode_write_cycle_ = cycle;
}

void InvariantMonitor::reset_released(uint64_t cycle) {
  era_open_ = true;
  release_ = cycle;
  first_advance_ = 0;
  budget_writes_.clear();
  for (auto& cycles : received_) cycles.clear();
}

void InvariantMonitor::finish(uint64_t cycle) { check_budget(cycle); }

uint64_t InvariantMonitor::next_window_boundary(uint64_t cycle) const {
  if (!era_open_ || !first_advance_) return 0;
  uint64_t start = first_advance_ - static_cast<uint64_t>(kCfg.epoch_cycles);
  uint32_t window = kResetWindow;
  size_t applied = 0;
  while (start <= cycle) {
    while (applied < budget_writes_.size() && budget_writes_[applied].cycle + kBoundarySlack < start) {
      if (budget_writes_[applied].window) window = budget_writes_[applied].value;
      applied++;
    }
    start += effective(window);
  }
  return start;
}

std::vector<InvariantMonitor::Window> InvariantMonitor::schedule(uint64_t first, uint64_t end) const {
  std::vector<Window> windows;
  uint32_t budget = kResetBudget;
  uint32_t window = kResetWindow;
  size_t applied = 0;
  for (uint64_t start = first; start <= end; start += effective(window)) {
    while (applied < budget_writes_.size() && budget_writes_[applied].cycle + kBoundarySlack < start) {
      if (budget_writes_[applied].window)
        window = budget_writes_[applied].value;
      else
        budget = budget_writes_[applied].value;
      applied++;
    }
    windows.push_back({start, effective(budget)});
  }
  return windows;
}

bool InvariantMonitor::budget_holds(const std::vector<Window>& windows, std::string* detail, uint64_t* full) const {
  *full = 0;
  for (int sm = 0; sm < kCfg.num_sm; sm++) {
    size_t index = 0;
    int64_t current = -1;
    uint32_t count = 0;
    for (uint64_t when : received_[sm]) {
      while (index < windows.size() && windows[index].start <= when) index++;
      int64_t window = static_cast<int64_t>(index) - 1;
      if (window != current) {
        current = window;
        count = 0;
      }
      count++;
      uint32_t budget = window < 0 ? kResetBudget : windows[static_cast<size_t>(window)].budget;
      if (count > budget) {
        long long start = window < 0 ? -1LL : static_cast<long long>(windows[static_cast<size_t>(window)].start);
        char text[200];
        std::snprintf(text, sizeof(text), "sm%d received %u invalidations in the window from @%lld with BUDGET %u", sm,
                      count, start, budget);
        *detail = text;
        return false;
      }
      if (count == budget) (*full)++;
    }
  }
  return true;
}

void InvariantMonitor::check_budget(uint64_t end) {
  if (!era_open_) return;
  era_open_ = false;
  bool any = false;
  for (auto& cycles : received_) any = any || !cycles.empty();
  if (!any) return;
  counts.budget_eras++;

  // the first window starts Cfg.EpochCycles before the first advance of epoch_o, and before that advance the
  // ports do not show when the slice left reset
  std::vector<uint64_t> firsts;
  if (first_advance_) {
    firsts.push_back(first_advance_ - static_cast<uint64_t>(kCfg.epoch_cycles));
  } else {
    for (uint64_t first = release_; first <= release_ + 20; first++) firsts.push_back(first);
  }
  std::string failure;
  for (uint64_t first : firsts) {
    std::string detail;
    uint64_t full = 0;
    if (budget_holds(schedule(first, end), &detail, &full)) {
      counts.budget_windows_full += full;
      return;
    }
    if (failure.empty()) failure = detail;
  }
  ERROR("budget: %s", failure.c_str());
}
