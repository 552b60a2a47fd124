#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "config.h"
#include "rng.h"

class Vbxw_top;

struct AxiSettings {
  bool fixed_latency = false;
  int latency = 400;
  int min_latency = 8;
  int max_latency = 80;
  int min_b_latency = 4;
  int max_b_latency = 60;
  double ar_ready = 0.85;
  double aw_ready = 0.85;
  double w_ready = 0.85;
  double r_idle = 0.05;
  // an exclusive-okay response must be taken as okay
  double exokay = 0.05;
  bool interleave = true;
  // when above zero, a ready atomic beat waits up to this many cycles for a fill beat that RREADY
  // refused and goes right behind it, so that atomic beats meet a backed-up fill path
  int atomic_behind_refusal = 0;
};

class AxiMemory {
 public:
  AxiMemory(Rng& rng, uint64_t pattern_seed);

  AxiSettings settings;

  void reset();
  void drive(Vbxw_top* top, uint64_t cycle);
  void sample(Vbxw_top* top, uint64_t cycle);

  uint8_t read_byte(uint64_t addr) const;
  void write_byte(uint64_t addr, uint8_t value);
  uint8_t pattern_byte(uint64_t addr) const;
  std::array<uint8_t, kLineBytes> line_image(uint64_t line) const;
  bool line_touched(uint64_t line) const { return lines_.count(line) != 0; }

  // error injection, taken by the next transaction to that line
  // an error on one beat fails the whole fill; resp is SLVERR (2) or DECERR (3)
  void fail_read(uint64_t line, int resp = 2) { read_errors_[line].push_back(resp); }
  void fail_write(uint64_t line, int resp = 2) { write_errors_[line].push_back(resp); }
  int pending_read_errors() const;
  int pending_write_errors() const;

  // holds the r beats of reads to one line until released
  void hold_reads(uint64_t line) { held_lines_.insert(line); }
  void release_reads(uint64_t line) { held_lines_.erase(line); }
  int beats_left(uint64_t line) const;

  bool idle() const;
  int outstanding_reads() const { return static_cast<int>(reads_.size()); }

  // statistics
  uint64_t r_beats = 0;
  uint64_t w_beats = 0;
  uint64_t ar_count = 0;
  uint64_t aw_count = 0;
  uint64_t atomic_count = 0;
  uint64_t writeback_bursts = 0;
  uint64_t writethrough_bursts = 0;
  uint64_t read_error_count = 0;
  uint64_t write_error_count = 0;
  uint64_t last_r_beat_cycle = 0;
  std::map<uint64_t, int> reads_per_line;
  std::vector<uint64_t> write_lines;
  int max_reads_in_flight = 0;
  uint64_t atomic_behind_refusal_picks = 0;

  // r beats per id: owed by the address handshakes, presented on the channel and taken
  struct BeatCount {
    uint64_t owed = 0;
    uint64_t offered = 0;
    uint64_t taken = 0;
  };
  std::map<int, BeatCount> beats_by_id;
  // reports every id whose beats were not presented and taken exactly as owed; returns the ids seen
  int check_beat_counts() const;

  // the r channel at every sample: whether a beat is valid, its id, and whether it was taken
  std::function<void(uint64_t cycle, bool valid, int id, bool taken)> on_r_cycle;

  // port history: address handshakes and last beats, by line
  struct Event {
    uint64_t cycle;
    uint64_t line;
  };
  std::vector<Event> ar_log;
  std::vector<Event> r_last_log;
  std::vector<Event> writethrough_b_log;
  uint64_t first_ar(uint64_t line, uint64_t after = 0) const;
  uint64_t last_beat(uint64_t line, uint64_t after = 0) const;

  // a second writer of memory, called at the B handshake of every write-through and atomic
  std::function<void(uint64_t line, uint64_t cycle)> on_writethrough_b;

 private:
  struct Beat {
    int id;
    Bits data;
    int resp;
    bool last;
  };

  struct ReadBurst {
    int id;
    uint64_t addr;
    int beats;
    int sent = 0;
    uint64_t ready_cycle;
    int resp;
    int error_beat = -1;
    bool atomic = false;
    Bits atomic_data;
  };

  struct WriteBurst {
    int id;
    uint64_t addr;
    int len;
    int size;
    int burst;
    int atop;
    int cache;
    int prot;
    uint64_t accept_cycle;
  };

  struct WBeat {
    Bits data;
    uint32_t strb_low;
    uint32_t strb_high;
    bool last;
  };

  struct BResp {
    int id;
    int resp;
    uint64_t ready_cycle;
    uint64_t line;
    bool writeback;
  };

  struct Held {
    bool valid = false;
    Bits payload;
    uint64_t a = 0;
    uint64_t b = 0;
  };

  void check_ar(int id, uint64_t addr, int len, int size, int burst, int cache, int prot);
  void check_aw(const WriteBurst& burst);
  void complete_writes(uint64_t cycle);
  void perform_write(const WriteBurst& burst, const std::vector<WBeat>& beats, uint64_t cycle);
  void perform_atomic(const WriteBurst& burst, const WBeat& beat, uint64_t cycle);
  bool strobe(const WBeat& beat, int lane) const;
  void pick_r_beat(uint64_t cycle);

  Rng& rng_;
  uint64_t pattern_seed_;
  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> lines_;
  std::map<uint64_t, std::vector<int>> read_errors_;
  std::map<uint64_t, std::vector<int>> write_errors_;
  int take_error(std::map<uint64_t, std::vector<int>>& errors, uint64_t line);
  std::set<uint64_t> held_lines_;

  std::map<int, ReadBurst> reads_;
  std::deque<WriteBurst> aw_queue_;
  std::deque<WBeat> w_queue_;
  std::vector<BResp> b_pending_;
  // transactions outstanding per line; an atomic counts once for R and once for B
  std::map<uint64_t, int> line_busy_;
  void line_release(uint64_t line);

  // outputs held until the handshake
  bool r_valid_ = false;
  Beat r_beat_{};
  int r_burst_id_ = -1;
  bool r_waited_ = false;
  bool fill_backed_up_ = false;
  bool b_valid_ = false;
  BResp b_current_{};
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;

  // master stability checks
  Held last_ar_;
  Held last_aw_;
  Held last_w_;
};
