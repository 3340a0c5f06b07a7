#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "beat.h"

struct CascadeSingle {
  int64_t time;
  unsigned local;
  unsigned energy;
  bool pileup;
};

struct CascadeRecord {
  uint64_t cycle;
  uint64_t data;
};

// An upstream digitizer as seen on the cascade input. Its module time is the local module time
// plus offset, it sends a heartbeat at start and then every heartbeat_period, and a single
// becomes due latency after its own time.
class CascadeDriver {
 public:
  void start(int64_t upstream_time);
  void stop() { running_ = false; }
  bool running() const { return running_; }

  void add(const CascadeSingle& single) { queue_.push_back(single); }
  // raw beats sent ahead of the next regular one, for error cases
  void inject(uint64_t data) { injected_.push_back(data); }

  // called once per cycle before the edge, returns tvalid
  bool drive(int64_t local_time, std::mt19937_64& rng);
  uint64_t data() const { return data_; }
  void accepted(uint64_t cycle);

  int64_t offset = -400 * beat::kLsbPerNs;
  int64_t latency = 300 * beat::kLsbPerNs;
  int64_t heartbeat_period = 48 * beat::kLsbPerNs;
  double gap_fraction = 0.0;

  std::vector<CascadeRecord> log;
  uint64_t sent_singles = 0;
  uint64_t sent_heartbeats = 0;
  size_t pending() const { return queue_.size() + injected_.size(); }
  int64_t last_sent() const { return last_sent_; }

 private:
  bool running_ = false;
  bool presenting_ = false;
  bool need_first_ = false;
  bool first_done_ = false;
  uint64_t data_ = 0;
  bool presented_heartbeat_ = false;
  bool presented_injected_ = false;
  int64_t presented_time_ = 0;
  int64_t last_sent_ = 0;
  int64_t next_heartbeat_ = 0;
  std::deque<CascadeSingle> queue_;
  std::deque<uint64_t> injected_;
};
