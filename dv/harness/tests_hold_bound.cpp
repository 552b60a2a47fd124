#include "isolation.h"
#include "log.h"
#include "tests.h"

namespace {

// held read slots of the job table (ReadHolds)
constexpr int kReadSlots = 16;
constexpr int kBurst = 8;
constexpr int kSeveral = 3;

}  // namespace

// The writer takes the read slots first, then each reader alone sends a burst of reads of the held lines,
// so that several of its reads are past its port before the first one waits. More readers wait
// than the hold queue had places when it had one per sm.
BXW_TEST(hold_queue_bound) {
  HeldReads held;
  held.readers = kCfg.num_sm >= 16 ? 10 : 3;
  held.reads = 0;
  held.writer_reads = kReadSlots;
  held.burst = kBurst;
  int accepted = 0;
  isolation_ratio(tb, held, "hold bound", &accepted);
  tb.report("hold bound burst reads accepted per reader (fewest)", accepted);
  if (accepted < kSeveral)
    ERROR("a reader had only %d reads of its burst accepted, so the case of several waiting reads of one sm "
          "was not reached",
          accepted);
}
