#pragma once

#include <string>

#include "tb.h"

// requests that wait for the throttled sm: stores and atomics to the lines that it tracks, and the later
// reads of those lines by the same sms
struct HeldLoad {
  // sms that send them, sm 0 and then sm 2 upwards
  int sms = 3;
  // per sm, sent in this order, at most four in all
  int stores = 1;
  int atomics = 1;
  int reads = 1;
  // each sm in turn sends its requests back to back, gap cycles apart, instead of all sms at once
  bool bursts = false;
  int gap = 40;
};

// runs the streaming program without and with the throttled sm, measures the ratio of the two
// throughputs under the name "<label> throttled to unthrottled ratio" and returns it; burst_accepted
// gets the fewest requests of one burst that its sm had accepted within its gap
double isolation_ratio(Tb& tb, const HeldLoad& held, const std::string& label, int* burst_accepted = nullptr);
