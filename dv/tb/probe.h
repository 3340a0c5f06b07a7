#pragma once

#include <cstdint>
#include <vector>

// singles seen inside fc_cdu, in handshake order
struct ProbeMerged {
  uint64_t raw_time;
  uint32_t crystal;
};

struct ProbeCal {
  bool token;
  unsigned epoch;
  uint64_t cal_time;
  uint32_t crystal;
  uint32_t energy;
};

struct ProbeLog {
  std::vector<ProbeMerged> merged;
  std::vector<ProbeCal> cal;
  void clear() {
    merged.clear();
    cal.clear();
  }
};

ProbeLog& probe_log();
