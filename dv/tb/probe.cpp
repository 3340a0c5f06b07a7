#include "probe.h"

ProbeLog& probe_log() {
  static ProbeLog log;
  return log;
}

extern "C" void fc_probe_merged(uint64_t raw_time, uint32_t crystal) {
  probe_log().merged.push_back({raw_time, crystal});
}

extern "C" void fc_probe_cal(uint32_t kind, uint32_t epoch, uint64_t cal_time, uint32_t crystal,
                             uint32_t energy) {
  probe_log().cal.push_back({kind != 0, epoch, cal_time, crystal, energy});
}
