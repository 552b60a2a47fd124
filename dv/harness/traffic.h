#pragma once

#include <cstdint>
#include <vector>

#include "tb.h"

struct TrafficMix {
  double load = 0.45;
  double store = 0.30;
  double atomic = 0.10;
  double acquire = 0.06;
  double release = 0.03;
  double system = 0.05;
  double cta = 0.05;
  double issue_rate = 0.5;
  int ops_per_sm = 200;
  int active_sms = 0;
  // statuses every request may get, for traffic that meets injected bus errors
  unsigned allowed = kAllowOk;
};

// random program per sm over a pool of conflicting lines and atomic words
class RandomTraffic {
 public:
  RandomTraffic(Tb& tb, const TrafficMix& mix, int sets, int lines_per_set, int atomic_lines);

  void start();
  bool done() const;
  void stop() { stopped_ = true; }
  void resume(int ops_per_sm);
  const std::vector<uint64_t>& lines() const { return lines_; }
  const std::vector<uint64_t>& atomic_lines() const { return atomic_lines_; }
  uint64_t issued = 0;

 private:
  void tick();
  void issue(int sm);

  Tb& tb_;
  TrafficMix mix_;
  std::vector<uint64_t> lines_;
  std::vector<uint64_t> atomic_lines_;
  std::vector<int> remaining_;
  std::vector<bool> releasing_;
  std::vector<uint64_t> last_value_;
  bool stopped_ = false;
};

Sector random_sector(Rng& rng);
uint32_t random_mask(Rng& rng);
float random_float(Rng& rng);
