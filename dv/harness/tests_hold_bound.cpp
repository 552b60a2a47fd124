#include "isolation.h"
#include "log.h"
#include "tests.h"

namespace {

constexpr int kSeveral = 3;

}  // namespace

// Each waiting sm in turn sends two stores, an atomic and a read to the throttled sm's lines back to back,
// so that several of its requests are past its port before the first one waits, and its four places fill.
BXW_TEST(hold_queue_bound) {
  HeldLoad held;
  held.sms = kCfg.num_sm >= 16 ? 11 : 4;
  held.stores = 2;
  held.atomics = 1;
  held.reads = 1;
  held.bursts = true;
  int accepted = 0;
  isolation_ratio(tb, held, "hold bound", &accepted);
  tb.report("hold bound burst requests accepted per sm (fewest)", accepted);
  if (accepted < kSeveral)
    ERROR("an sm had only %d requests of its burst accepted, so the case of several waiting requests of one sm "
          "was not reached",
          accepted);
}
