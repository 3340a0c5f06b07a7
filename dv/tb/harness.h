#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "testbench.h"

class Vfc_cdu;
class VerilatedContext;

// a reduced build, such as the gate-level netlist, is driven with -DFC_TB_LINKS=n
#ifndef FC_TB_LINKS
#define FC_TB_LINKS 32
#endif
constexpr int kMaxLinks = FC_TB_LINKS;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr int64_t kLsbPerNs = 64;
constexpr int64_t kSkewBound = 128000;

// 2353 ps per cycle in 15.625 ps units, kept exact as a ratio
constexpr int64_t kCycleLsbNum = 150592;
constexpr int64_t kCycleLsbDen = 1000;

inline int64_t cycles_to_lsb(int64_t cycles) { return cycles * kCycleLsbNum / kCycleLsbDen; }

inline double cycles_to_ns(double cycles) { return cycles * 2.353; }

enum class BeatKind { kSingle, kRaw };

// singles are kept with unwrapped times, and only the beat carries the wrapped low bits
struct LinkBeat {
  BeatKind kind = BeatKind::kSingle;
  int64_t time = 0;
  uint64_t data = 0;
  int source = -1;
};

struct AcceptedBeat {
  uint64_t cycle;
  int link;
  uint64_t data;
  int source;
  bool heartbeat;
  // module time of a driver heartbeat or a queued single, which the ports deliver truthfully
  bool timed;
  int64_t time;
};

class LinkDriver {
 public:
  int link = 0;
  int64_t skew = 0;
  bool running = false;
  int64_t start_time = 0;
  int64_t silent_from = 0;
  int64_t silent_until = 0;
  int64_t heartbeat_min = 16 * kLsbPerNs;
  int64_t heartbeat_max = 56 * kLsbPerNs;
  // the module clock jumps ahead by jump once it reaches jump_from
  int64_t jump_from = INT64_MAX;
  int64_t jump = 0;
  // tvalid stays low for one cycle after the first beat accepted after a low tready
  bool bubble_after_hold = false;
  uint64_t bubbles = 0;

  std::deque<LinkBeat> queue;

  void start(int64_t module_time);
  void stop();
  bool drive(int64_t common_time, std::mt19937_64& rng);
  uint64_t data() const { return presented_.data; }
  void accepted(uint64_t cycle, std::vector<AcceptedBeat>& log);
  void refused() { held_ = true; }
  bool idle() const { return queue.empty() && !presenting_; }
  int64_t module_time(int64_t common_time) const {
    int64_t time = common_time - skew;
    return time >= jump_from ? time + jump : time;
  }
  int64_t last_heartbeat() const { return last_heartbeat_; }

 private:
  bool presenting_ = false;
  bool need_first_heartbeat_ = false;
  bool presented_heartbeat_ = false;
  bool jumped_ = false;
  bool held_ = false;
  bool bubble_ = false;
  LinkBeat presented_;
  int64_t last_heartbeat_ = 0;
  int64_t next_heartbeat_ = 0;
};

class Harness {
 public:
  Harness(int num_links, uint64_t seed);
  ~Harness();

  void step();
  void steps(uint64_t count) {
    for (uint64_t i = 0; i < count; i++) step();
  }
  void reset(unsigned cycles_low = 8);
  void assert_reset();
  void release_reset();

  // common detector time at the current cycle, unwrapped
  int64_t now_time() const { return time_base + cycles_to_lsb(static_cast<int64_t>(cycle)); }

  void note_progress() { last_progress = cycle; }

  Vfc_cdu* top() { return top_.get(); }

  int num_links;
  uint64_t cycle = 0;
  int64_t time_base = 0;
  std::mt19937_64 rng;
  std::vector<LinkDriver> links;
  AxiMemory memory;
  std::vector<AcceptedBeat> beat_log;
  std::function<void(const AcceptedBeat&)> on_beat;
  // link handshakes of each cycle out of reset, before the beats of that cycle
  std::function<void(uint64_t cycle, uint32_t tvalid, uint32_t tready)> on_cycle;

  // apb pins, driven by the apb driver
  bool apb_sel = false;
  bool apb_enable = false;
  bool apb_write = false;
  uint16_t apb_addr = 0;
  uint32_t apb_wdata = 0;
  uint8_t apb_strb = 0xF;
  bool apb_done = false;
  uint32_t apb_rdata = 0;
  bool apb_error = false;

  // reset state as the testbench sees it
  bool rst_n = false;
  int cycles_since_release = 0;

  bool irq = false;
  uint64_t last_progress = 0;
  uint64_t watchdog_limit = 50000;
  bool watchdog_armed = true;

  // extra checks at the first cycles after release
  std::vector<uint64_t> first_ready_cycle;
  uint32_t first_cycle_tvalid = 0;
  uint64_t stalled_beats = 0;
  uint64_t stalled_cycles = 0;
  bool first_cycle_responses_ready = false;

 private:
  void check_reset_outputs();
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfc_cdu> top_;
};
