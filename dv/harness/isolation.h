#pragma once

#include <string>

#include "tb.h"

// reads of the lines whose jobs wait for the throttled sm
struct HeldReads {
  // sms that read the held lines
  int readers = 2;
  // reads sent at once, spread over the readers
  int reads = 12;
  // reads sent at once by the writer of the held lines
  int writer_reads = 0;
  // then each reader in turn sends this many reads alone, gap cycles apart
  int burst = 0;
  int gap = 40;
};

// runs the streaming program without and with the throttled sm, measures the ratio of the two
// throughputs under the name "<label> throttled to unthrottled ratio" and returns it; burst_accepted
// gets the fewest burst reads that one reader had accepted within its gap
double isolation_ratio(Tb& tb, const HeldReads& held, const std::string& label, int* burst_accepted = nullptr);
