#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "beat.h"

struct LinkRecord {
  uint64_t cycle;
  uint64_t data;
  bool heartbeat;
  // time extended from the previous beat, as a Fuchu-CDU link does it
  uint64_t time;
};

// Fuchu-CDU link rules applied to every accepted beat
class LinkChecker {
 public:
  void restart();
  // A rise of ENABLE starts a new reference. A beat presented before it and still held by a low
  // tready cannot be withdrawn, so it may still be taken first under the old reference.
  void new_reference();
  void cycle(uint64_t cycle, bool valid, bool ready, uint64_t data);
  bool holding() const { return holding_; }
  uint64_t held_data() const { return held_data_; }
  void finish(uint64_t cycle);

  // cycles between heartbeats that the digitizer schedules
  unsigned heartbeat_interval = 12;
  bool check_spacing = true;

  uint64_t beats = 0;
  uint64_t singles = 0;
  uint64_t heartbeats = 0;
  // largest gap between heartbeats taken, in cycles and in the times they carry
  uint64_t max_spacing = 0;
  int64_t max_heartbeat_step = 0;
  uint64_t max_spacing_ready = 0;
  uint64_t late_heartbeats = 0;
  std::vector<LinkRecord> log;

 private:
  void check_beat(uint64_t cycle, uint64_t data);
  [[noreturn]] void violation(uint64_t cycle, uint64_t data, const std::string& what);

  bool reference_ = false;
  uint64_t last_time_ = 0;
  uint64_t last_heartbeat_time_ = 0;
  bool seen_heartbeat_ = false;
  uint64_t cycles_since_ = 0;
  uint64_t not_ready_since_ = 0;
  bool holding_ = false;
  uint64_t held_data_ = 0;
  bool held_across_rise_ = false;
};

// ready patterns of the receiving side
class LinkSink {
 public:
  enum class Mode { kAlways, kRandom, kBounded };

  void set_random(double ready_fraction) {
    mode = Mode::kRandom;
    fraction = ready_fraction;
  }
  // one low cycle in every period, so that every window of period cycles is ready in
  // period - 1 of them
  void set_bounded(unsigned period_cycles) {
    mode = Mode::kBounded;
    period = period_cycles;
  }
  void stall(uint64_t from_cycle, uint64_t until_cycle) { stalls.push_back({from_cycle, until_cycle}); }

  bool ready(uint64_t cycle, std::mt19937_64& rng);

  Mode mode = Mode::kAlways;
  double fraction = 1.0;
  unsigned period = 10;
  std::vector<std::pair<uint64_t, uint64_t>> stalls;
  uint64_t ready_cycles = 0;
  uint64_t cycles = 0;

 private:
  unsigned phase_ = 0;
  unsigned low_slot_ = 0;
};
