#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <unordered_map>
#include <vector>

#include "config.h"
#include "monitor.h"
#include "refmodel.h"
#include "rng.h"

class Vbxw_top;

struct L1Settings {
  int capacity = 48;
  bool caching = true;
  bool victim_fills = true;
  double rsp_ready = 0.8;
  int inv_min_delay = 1;
  int inv_max_delay = 12;
  int credit_min_delay = 0;
  int credit_max_delay = 8;
  // now and then a credit is held much longer, as an L1 with a busy buffer would
  double credit_long_chance = 0.0;
  int credit_long_delay = 400;
  int max_outstanding = 24;
  // rule 4 of the L1 obligations; switched off only to show that a check catches its absence
  bool own_access_poisons = true;
  // drives the sm field with another value, which only the assertion test does
  int sm_field = -1;
  // invalidations wait in the buffer while set, so that a test can put acknowledges of several sms on one cycle
  bool hold_invalidations = false;
  // inv_credit_i stays low while set, as an L1 that returns its credits slowly would keep it
  bool hold_credits = false;
};

struct Completion {
  int kind = 0;
  uint64_t addr = 0;
  int status = 0;
  bool tracked = false;
  bool hint = false;
  bool from_l1 = false;
  Sector data{};
  uint64_t value = 0;
  uint64_t epoch = 0;
  uint64_t issue = 0;
  uint64_t accept = 0;
  uint64_t first_valid = 0;
  uint64_t done = 0;
};

using CompletionHandler = std::function<void(const Completion&)>;

// status codes a test allows for one request
constexpr unsigned kAllowOk = 1u << kStatusOk;
constexpr unsigned kAllowBusError = 1u << kStatusBusError;
constexpr unsigned kAllowBadRequest = 1u << kStatusBadRequest;

class L1 {
 public:
  struct Copy {
    Sector data{};
    bool tracked = false;
    bool hint = false;
    uint64_t epoch = 0;
    uint64_t delivered = 0;
    // bytes the own stores wrote since delivery, which other sms' writes need not order against
    uint32_t own = 0;
  };

  L1(int sm, Rng& rng, RefModel& ref);

  L1Settings settings;
  InvariantMonitor* monitor = nullptr;
  std::function<void(int sm, int write)> on_write_ack;
  std::function<void(int sm, uint64_t sector, const Sector& data)> on_read_data;

  // program side
  bool can_issue() const;
  void load(uint64_t addr, int scope = kScopeGpu, CompletionHandler done = nullptr,
            unsigned allowed = kAllowOk);
  void store(uint64_t addr, uint32_t mask, const Sector& data, int scope = kScopeGpu,
             CompletionHandler done = nullptr, unsigned allowed = kAllowOk);
  void atomic(uint64_t addr, int op, int size, uint64_t operand, uint64_t compare,
              int scope = kScopeGpu, CompletionHandler done = nullptr, unsigned allowed = kAllowOk);
  void acquire();
  // a victim fill with data and epoch of the test's choosing
  void raw_victim_fill(uint64_t addr, const Sector& data, uint64_t epoch, CompletionHandler done = nullptr);
  uint64_t epoch() const { return epoch_; }
  std::vector<uint64_t> invalidation_cycles;

  // port history for tests that time one event against another
  struct Event {
    uint64_t cycle;
    uint64_t line;
    int job;
  };
  std::vector<Event> received;
  std::vector<Event> acknowledged;
  std::function<void(const Invalidation& inv, uint64_t cycle)> on_invalidation;
  uint64_t stale_hints_cleared = 0;
  uint64_t expired_hints = 0;
  uint64_t discarded_reads = 0;
  // outstanding reads met by an invalidation (rule 3) and by an own store, atomic or acquire (rule 4)
  uint64_t invalidation_crossings = 0;
  uint64_t own_access_crossings = 0;
  bool holds_tracked(uint64_t line) const;
  uint64_t ack_cycle(uint64_t line, uint64_t after = 0) const;
  uint64_t receive_cycle(uint64_t line, uint64_t after = 0) const;
  void drop_all();
  bool writes_pending() const { return writes_outstanding_ > 0; }
  bool quiet() const;
  int outstanding() const { return static_cast<int>(outstanding_.size() + send_queue_.size()); }
  const Copy* copy(uint64_t sector) const;
  void set_epoch(uint64_t epoch);

  // port side
  void drive(Vbxw_top* top, uint64_t cycle);
  void sample(Vbxw_top* top, uint64_t cycle);
  void reset();
  void check_idle() const;

  // statistics
  uint64_t loads = 0;
  uint64_t l1_hits = 0;
  uint64_t stores = 0;
  uint64_t atomics = 0;
  uint64_t victim_fills = 0;
  uint64_t invalidations = 0;
  uint64_t tracked_reads = 0;
  uint64_t hinted_reads = 0;
  uint64_t read_responses = 0;
  uint64_t responses = 0;
  uint64_t countable = 0;
  uint64_t victim_acks = 0;
  uint64_t accepted = 0;
  uint64_t first_accept = 0;
  uint64_t last_response = 0;

 private:
  struct Pending {
    Request request;
    uint64_t seq = 0;
    uint64_t issue = 0;
    uint64_t accept = 0;
    uint64_t accept_epoch = 0;
    uint64_t first_valid = 0;
    uint64_t acquire = 0;
    int write = -1;
    int atomic = -1;
    bool poisoned = false;
    unsigned allowed = kAllowOk;
    CompletionHandler done;
  };

  struct InvEntry {
    Invalidation inv;
    uint64_t process_cycle;
  };

  int allocate_tag();
  void enqueue(Pending pending);
  void install(uint64_t sector, const Copy& copy);
  void drop(uint64_t sector, bool send_victim);
  int poison_line(uint64_t line);
  void note_response(const Response& response, uint64_t cycle);
  void handle_response(const Response& response, uint64_t cycle);
  void process_invalidations(uint64_t cycle);

  int sm_;
  Rng& rng_;
  RefModel& ref_;
  uint64_t now_ = 0;
  uint64_t seq_ = 0;
  uint64_t acquire_time_ = 0;
  uint64_t epoch_ = 0;
  bool epoch_known_ = false;
  std::vector<int> free_tags_;
  std::deque<Pending> send_queue_;
  std::map<int, Pending> outstanding_;
  int writes_outstanding_ = 0;
  std::unordered_map<uint64_t, Copy> copies_;
  std::vector<uint64_t> copy_keys_;
  std::deque<InvEntry> inv_buffer_;
  std::deque<std::pair<int, uint64_t>> ack_queue_;
  std::deque<uint64_t> credit_queue_;
  std::map<int, int> jobs_unacked_;
  int credits_ = 0;
  bool rsp_ready_ = false;
  bool request_waiting_ = false;
  Bits waiting_bits_;
  bool response_waiting_ = false;
  Bits waiting_response_;
  bool ack_valid_ = false;
  bool credit_valid_ = false;
};
