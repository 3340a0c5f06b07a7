#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "fc_model.h"
#include "harness.h"
#include "ring_reader.h"
#include "scan.h"

struct LatencyStats {
  size_t count = 0;
  double max_ns = 0;
  double mean_ns = 0;
};

struct CheckOptions {
  // the scan must present the full skew bound at the ports and lose no single within it
  bool full_skew = false;
  bool records = true;
  bool hist = true;
  bool counters = true;
  bool latency_target = true;
  bool require_clean_model = true;
  bool status = true;
  // counters the model leaves open, with the value this test expects
  std::vector<std::pair<unsigned, uint32_t>> extra_counters = {{fc::kCntRecordsDrop, 0},
                                                               {fc::kCntRecordsLost, 0},
                                                               {fc::kCntHistLost, 0},
                                                               {fc::kCntAxiError, 0}};
  std::vector<unsigned> skip_counters;
};

class Bench {
 public:
  Bench(uint64_t seed, int links);

  // reset, identity and a fresh model with every link disabled
  void start(unsigned reset_cycles = 8);
  void new_model();

  void set_globals(uint32_t skew, uint32_t flush, uint32_t hist_age);
  void write_active_bank(const fc::Bank& bank);
  void write_shadow_bank(const fc::Bank& bank);
  void load_table(const std::vector<ScanSingle>& singles, bool active = true);
  void setup_ring(uint64_t base, uint32_t size);
  // a newly enabled link discards beats until it runs, so its module starts later
  static constexpr int64_t kEnableCycles = 100;
  void set_link_enable(uint32_t mask, int64_t first_heartbeat_delay = cycles_to_lsb(kEnableCycles));
  void arm_switch(uint64_t time, uint32_t flags, uint32_t number);

  void set_skews(int64_t spread, int64_t lagging_extra = 0, int lagging_link = -1);
  int64_t max_skew() const;
  // common time at which every enabled link has started and sent its first heartbeat
  int64_t scan_start(int64_t margin_ns = 500) const;

  void queue(const std::vector<ScanSingle>& singles);
  void run(uint64_t cycles);
  void run_until_sent();
  void drain();

  void check(const CheckOptions& options = CheckOptions());
  std::vector<uint32_t> snapshot_counters();
  LatencyStats latency() const { return latency_; }
  LatencyStats hist_latency() const { return hist_latency_; }
  std::string summary;

  // skew at the ports: the latest time delivered by an enabled link in an earlier cycle minus
  // the single's time, by beat position, or kNoSkew where it was not measured
  static constexpr int64_t kNoSkew = INT64_MIN;
  std::vector<int64_t> port_skew;
  int64_t max_port_skew() const;
  size_t singles_lost_within_bound() const;

  Harness h;
  ApbDriver apb;
  RingReader reader;
  ScanGenerator generator;
  std::unique_ptr<fc::Model> model;
  fc::Bank active_bank;
  fc::Bank shadow_bank;
  int links;
  uint32_t link_mask = 0;
  uint32_t skew_register = 128000;
  uint32_t build_register = 0;
  uint32_t flush_register = 64;
  uint64_t poll_interval = 256;
  std::vector<uint64_t> beat_cycles;
  std::vector<uint32_t> last_global;
  std::vector<uint32_t> last_link_singles;
  std::vector<uint32_t> last_link_loss;
  std::vector<uint64_t> actual_records;

  void preset_hist(uint64_t addr, uint16_t value);
  void note_hist_regions(const fc::Bank& bank);

  // histogram buffers of the current model, searched for counts the model does not expect
  std::vector<std::pair<uint64_t, uint64_t>> hist_regions;

 private:
  LatencyStats latency_;
  LatencyStats hist_latency_;
  std::map<uint64_t, uint16_t> preset_;
  void note_port_time(const AcceptedBeat& beat);
  bool delivered_valid_ = false;
  int64_t delivered_ = 0;
  uint64_t delivered_cycle_ = 0;
  bool pending_valid_ = false;
  int64_t pending_ = 0;
  uint64_t next_poll_ = 0;
  std::vector<ScanSingle> queued_;
};

// heartbeats of a trial model fed singles in plain time order, at most 64 ns apart as a module
// sends them, so that none is a forward jump
class TrialHeartbeats {
 public:
  explicit TrialHeartbeats(fc::Model& model) : model_(model) {}
  void send(int link, int64_t time);

 private:
  fc::Model& model_;
  std::map<int, int64_t> last_;
};

uint64_t ns_to_lsb(double ns);
uint64_t lsb_to_cycles(int64_t lsb);
