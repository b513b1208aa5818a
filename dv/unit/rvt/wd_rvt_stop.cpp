// ============================================================================
// wd_rvt_stop.cpp  Choice between aborting and finishing on $stop
// ============================================================================

#include "verilated.h"

extern "C" void wd_rvt_stop_fatal(unsigned char fatal) {
  Verilated::threadContextp()->fatalOnError(fatal != 0);
}
