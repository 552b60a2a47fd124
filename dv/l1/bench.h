#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "l1_config.h"
#include "rng.h"

class Vbxw_l1_top;
class VerilatedContext;
class Bench;

constexpr uint64_t kNever = ~uint64_t{0};

// slice memory: one order of versions per sector
struct Version {
  Sector image{};
  uint64_t performed = 0;
  uint64_t visible = 0;
  int op = -2;
  int waits = 0;
};

struct SectorRecord {
  std::vector<Version> versions;
  bool slice_valid = true;
  uint64_t error_read = 0;
  bool error_seen = false;
};

struct LineRecord {
  bool sharer = false;
  std::set<uint64_t> live_jobs;
  bool stored = false;
  uint64_t store_epoch = 0;
};

struct Job {
  uint64_t line = 0;
  int port = 0;
  int index = -1;
  bool sent = false;
  bool acked = false;
  uint64_t arrival = 0;
  uint64_t acked_at = 0;
  int buffered_at_arrival = 0;
  int arrivals_since = 0;
  std::vector<std::pair<uint64_t, int>> dependents;
};

enum Delivery : int { kDeliverMixed = 0, kDeliverTracked = 1, kDeliverUntracked = 2, kDeliverHinted = 3 };

struct SliceSettings {
  double req_ready = 0.8;
  double rsp_rate = 0.8;
  int perform_max = 6;
  int latency_min = 2;
  int latency_max = 24;
  bool fixed_latency = false;
  int fixed = 400;
  double read_error = 0.0;
  double write_error = 0.0;
  double atomic_error = 0.0;
  int delivery = kDeliverMixed;
  double slice_drop = 0.5;
  double foreign_write = 0.0;
  double evict = 0.0;
  double random_inv = 0.0;
  double meet_rate = 0.0;
  double inv_pace = 1.0;
  int epoch_cycles = 4096;
};

struct Pending {
  Request req;
  uint64_t accepted = 0;
  uint64_t perform_at = 0;
  bool performed = false;
  bool fail = false;
  int op = -1;
};

struct Held {
  Response rsp;
  uint64_t ready_at = 0;
  std::vector<uint64_t> waits;
  int kind = 0;
  uint64_t sector = 0;
  int op = -1;
};

struct Token {
  bool alive = false;
  uint64_t epoch = 0;
  Sector image{};
  uint64_t delivered = 0;
  uint64_t killed = 0;
};

class SliceMemory {
 public:
  explicit SliceMemory(uint64_t seed) : seed_(seed) {}
  SectorRecord& sector(uint64_t sector);
  LineRecord& line(uint64_t line) { return lines_[line]; }
  int current(uint64_t sector) { return static_cast<int>(this->sector(sector).versions.size()) - 1; }
  int performed_by(uint64_t sector, uint64_t cycle);
  int write(uint64_t sector, uint32_t mask, const Sector& data, uint64_t cycle, int op);
  uint64_t new_job(uint64_t line, int port);
  Job& job(uint64_t serial) { return jobs_[serial]; }
  bool jobs_done(const std::vector<uint64_t>& serials);
  void job_acked(uint64_t serial, uint64_t cycle);
  void reset(uint64_t cycle);
  std::unordered_map<uint64_t, SectorRecord>& sectors() { return sectors_; }

 private:
  uint64_t seed_;
  uint64_t next_job_ = 1;
  std::unordered_map<uint64_t, SectorRecord> sectors_;
  std::unordered_map<uint64_t, LineRecord> lines_;
  std::map<uint64_t, Job> jobs_;
};

class SlicePort {
 public:
  SlicePort(Bench& bench, int index) : bench_(bench), index_(index) {}
  void drive();
  void sample();
  void after_edge();
  void reset();
  bool idle() const;
  void describe() const;

  // invalidation of a line by the slice, with the reason in the log
  uint64_t invalidate(uint64_t line);
  void foreign_write(uint64_t line, int sector_index);
  void evict(uint64_t line);

  uint64_t epoch = 0;
  uint64_t next_epoch_at = 0;
  bool hold_ready = false;
  bool force_ready = false;
  int delivery = -1;
  // a request held from an earlier cycle, not yet taken
  bool waiting() const { return last_valid_ && !last_taken_; }
  // responses with these tags wait until a test releases them
  std::set<int> held_tags;

  // counters
  uint64_t reads = 0, writes = 0, atomics = 0, fills = 0, fills_kept = 0;
  uint64_t arrivals = 0, credits = 0, acks = 0;
  // requests in their first cycle on req_valid_o, and those of them that met req_ready_i low
  uint64_t presented = 0, stalled_on_arrival = 0;
  uint64_t reads_in_flight = 0, max_reads_in_flight = 0;
  uint64_t inv_meets_read = 0, inv_near_fill = 0, late_hints = 0;
  int max_ack_latency = 0;
  int max_credit_hold = 0;
  uint64_t last_ack = 0;
  std::deque<uint64_t> arrival_cycles;
  std::map<int, uint64_t> sent_jobs;
  int link_credits = 0;
  std::deque<uint64_t> inv_queue;

 private:
  void accept(const Request& request);
  void perform(Pending& pending);
  void respond(Pending& pending, Response response, std::vector<uint64_t> waits, int kind);
  void check_fill(const Request& request);

  Bench& bench_;
  int index_;
  bool ready_now_ = false;
  bool last_valid_ = false;
  bool last_taken_ = false;
  Bits last_req_{};
  std::deque<Pending> pending_;
  std::vector<Held> held_;
  bool presenting_ = false;
  Held presented_;
  std::deque<int> arrival_order_;
  std::deque<uint64_t> credit_due_;
  bool requested_ = false;
  bool inv_now_ = false;
  uint64_t inv_serial_ = 0;
  int free_jobs_ = 0;
  std::vector<bool> job_busy_;
};

struct SmSettings {
  double rate = 0.7;
  double rsp_ready = 0.8;
  int max_outstanding = 48;
  // weights
  int load_cta = 20, load_gpu = 20, load_system = 6;
  int store = 18, atomic = 8;
  int acquire = 3, release = 2, acq_rel = 1;
  int reserved = 1;
  int bad_atomic = 1;
  double zero_mask = 0.02;
  int only_sector = -1;
};

struct SmOp {
  SmRequest req;
  int seq = 0;
  uint64_t accepted = 0;
  uint64_t responded = 0;
  bool done = false;
  bool expect_bad = false;
  bool must_skip = false;
  bool sent = false;
  int port = -1;
  int slice_tag = -1;
  int fate = -1;
  bool slice_answered = false;
  int slice_status = 0;
  int version = -1;
  uint64_t old_value = 0;
  int status = -1;
  int era = 0;
  bool wrote = false;
  uint64_t floor_cycle = 0;
  uint64_t first_valid = 0;
  int fence_seq = 0;
  Sector data{};
  std::function<void(const SmOp&, const SmResponse&)> on_done;
};

struct LoadRecord {
  uint64_t responded;
  int low;
  int high;
  int era;
};

class SmSide {
 public:
  explicit SmSide(Bench& bench) : bench_(bench) {}
  SmSettings settings;
  std::vector<uint64_t> lines;
  bool traffic = false;
  std::deque<SmRequest> queue;
  std::vector<SmOp> ops;
  uint64_t acquire_floor_cycle = 0;
  int open_fence = -1;
  int era = 0;
  bool hold_rsp = false;

  void drive();
  void sample();
  void reset();
  bool idle() const { return outstanding_.empty() && !presenting_ && queue.empty(); }
  int outstanding() const { return static_cast<int>(outstanding_.size()); }
  bool presenting() const { return presenting_; }
  int issue(const SmRequest& request, std::function<void(const SmOp&, const SmResponse&)> done = nullptr);
  void enqueue(int id) {
    queue.push_back(ops[id].req);
    queued_ids_.push_back(id);
  }
  SmRequest random_request();
  int free_tag();

  // slice side of the sm's own operations
  int match_write(int port, const Request& request);
  void check_read_request(int port, const Request& request);
  void performed(int op, int version, uint64_t old_value);
  void slice_answered(int op, int status);
  bool load_outstanding(uint64_t sector, int scope) const;

  uint64_t responses = 0, loads_checked = 0, stores_checked = 0, atomics_checked = 0, fences_checked = 0;
  uint64_t behind_waiting_fence = 0;
  uint64_t last_response_cycle = 0;
  uint64_t load_errors_seen = 0;
  uint64_t accepted_count = 0;
  uint64_t last_accept_cycle = 0;

 private:
  void accepted(int op);
  void answer(const SmResponse& response);
  void check_load(SmOp& op, const SmResponse& response);
  void check_fence(SmOp& op);
  bool fence_waits(const SmRequest& request) const;
  bool fence_pending(const SmOp& op) const;

  Bench& bench_;
  bool presenting_ = false;
  int presented_op_ = -1;
  std::deque<int> queued_ids_;
  int next_seq_ = 1;
  int waiting_fence_seq_ = 0;
  std::set<int> open_accesses_;
  bool last_rsp_taken_ = false;
  uint64_t first_valid_ = 0;
  SmRequest presented_{};
  bool rsp_ready_now_ = false;
  bool last_rsp_valid_ = false;
  Bits last_rsp_{};
  std::map<int, int> outstanding_;
  std::vector<bool> tag_busy_ = std::vector<bool>(kMaxTags, false);
  std::unordered_map<uint64_t, std::vector<int>> own_writes_;
  std::unordered_map<uint64_t, std::vector<LoadRecord>> gpu_loads_;
  // outstanding loads by sector and scope, as operation ids
  std::unordered_map<uint64_t, std::set<int>> loads_out_;
  std::unordered_map<uint64_t, int> last_sent_write_;
  std::map<uint64_t, std::deque<int>> expected_writes_;
  std::map<int, std::deque<int>> slice_tag_ops_;
};

struct Measurement {
  std::string name;
  double value;
  std::string relation;
  double target;
  bool has_target;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv);
  ~Bench();

  Rng rng;
  SliceMemory memory;
  SliceSettings slice;
  SmSide sm;
  std::vector<std::unique_ptr<SlicePort>> ports;
  std::unordered_map<uint64_t, std::vector<Token>> tokens;
  bool strict_fills = false;
  uint64_t late_fills = 0;
  std::set<uint64_t> buffered_jobs;
  std::set<int> slice_tags;
  // last slice read of each sector: accepted, and its response transferred
  std::unordered_map<uint64_t, uint64_t> read_accepted, read_answered;
  std::unordered_map<uint64_t, uint64_t> fills_of;
  std::unordered_map<uint64_t, int> last_tag;
  uint64_t reads_in_flight = 0, max_reads_in_flight = 0;
  uint64_t inv_meets_read = 0, inv_near_fill = 0, late_hints = 0;
  void kill_tokens(uint64_t sector);
  void kill_all_tokens();
  uint64_t cycle = 0;
  int sm_id = 0;
  Vbxw_l1_top* top = nullptr;
  std::vector<std::function<void()>> hooks;
  // told of every slice request at its handshake
  std::vector<std::function<void(int, const Request&)>> request_watchers;
  std::multimap<uint64_t, std::function<void()>> events;
  std::vector<Measurement> measurements;

  void step();
  void run(uint64_t cycles);
  // checks in every cycle that the ready and valid outputs ignore the inputs the specification names
  bool probe_handshakes = false;
  uint64_t probes = 0;
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  void at(uint64_t when, std::function<void()> action) { events.emplace(when, std::move(action)); }

  void assert_reset();
  void release_reset();
  void reset(int low_cycles = 6);
  bool wait_ready(uint64_t limit = 200);
  bool in_reset() const { return !rst_n_; }
  bool out_of_reset() const { return powered_ && rst_n_ && ready_seen_; }
  uint64_t release_cycle() const { return release_cycle_; }
  uint64_t ready_cycle() const { return ready_cycle_; }

  bool drain(uint64_t timeout = 40000);
  void final_check();
  void check_assertions();
  VerilatedContext* context() { return context_; }

  void measure(const std::string& name, double value, const std::string& relation, double target);
  void report(const std::string& name, double value);
  void print_measurements() const;
  int missed_targets() const { return missed_targets_; }

  // addresses of this build
  uint64_t line_at(uint64_t high, int set, int port = -1);
  std::vector<uint64_t> line_pool(int sets, int per_set, int first_set = 0);

  // invalidation bound of the specification
  // the specification's bounds are 8 for one invalidation and 4 + n + n/8 after the last of n arrived; an
  // invalidation with n buffered at or after its arrival is held to the larger of the two
  static int ack_bound(int buffered) { return 7 + buffered + buffered / 8; }

 private:
  void check_reset_outputs();
  void probe();

  VerilatedContext* context_ = nullptr;
  bool rst_n_ = true;
  bool powered_ = false;
  bool ready_seen_ = false;
  uint64_t release_cycle_ = 0;
  uint64_t ready_cycle_ = 0;
  int missed_targets_ = 0;
  bool assertion_reported_ = false;
  int reset_grace_ = 0;
  uint64_t next_high_ = 0x2345;
};
