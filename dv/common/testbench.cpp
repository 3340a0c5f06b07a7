#include "testbench.h"

#include <verilated.h>

void fail(const std::string& reason) { throw TestFailure(reason); }

void miss_target(const std::string& reason) { throw TargetMissed(reason); }

std::string rtl_stop_location;

double sc_time_stamp() { return 0; }

// an RTL $stop or failed assertion becomes a test failure at the next clock edge, so the
// testbench still prints its one result line
void vl_stop(const char* filename, int linenum, const char* hier) {
  (void)hier;
  Verilated::threadContextp()->gotError(true);
  Verilated::threadContextp()->gotFinish(true);
  if (rtl_stop_location.empty())
    rtl_stop_location = std::string(filename) + ":" + std::to_string(linenum);
}
