#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "dig_model.h"
#include "fc_dig_regs.h"
#include "harness.h"
#include "pulse_source.h"

struct Snapshot {
  std::array<uint32_t, dig::kGlobalCounts> global{};
  std::vector<dig::ChannelCounts> channel;
};

struct CheckOptions {
  // records may be lost to full queues or a full sort buffer, which the counters account for
  bool queue_losses = false;
  // a reset cut the run short, so any expected single may be missing
  bool cut = false;
  bool counters = true;
  bool irq = true;
};

// the module time counter and the armed load, as the ports and register writes determine them
struct TimeBase {
  uint64_t counter = 0;
  bool armed = false;
  uint64_t load = 0;
  bool enable = false;
};

class Bench {
 public:
  explicit Bench(uint64_t seed);

  // returns in the first cycle after rst_ni rises, so the next access starts there
  void reset(unsigned cycles_low = 8);

  // register accesses that the model follows
  ApbResult write(uint16_t addr, uint32_t value);
  void write_refused(uint16_t addr, uint32_t value);
  // a write that a test drove on the pins itself, completed in the given cycle
  void note_write(uint64_t cycle, uint16_t addr, uint32_t value) {
    events_.push_back(Event{cycle, addr, value});
  }
  uint32_t read(uint16_t addr) { return apb.read(addr); }

  // whole settings from the model's fields
  void write_settings(const dig::Settings& settings);
  void write_channel(int channel, const dig::ChannelSettings& settings);
  void write_fine(const std::array<int32_t, dig::kFineEntries>& table);
  void set_enable(bool enable, bool cascade = false);
  void load_time(uint64_t time);

  // reset, settings, the first count channels at a fixed baseline, time loaded, enabled
  void start(const dig::Settings& settings, int count, uint64_t time = kStartTime,
             bool cascade = false);
  void setup_channel(int channel, unsigned baseline = 200, unsigned threshold = 64);
  // the map does not follow channel order, so crystal order differs from channel order
  static unsigned crystal_of(int channel) { return (channel * 37 + 5) & 0x3FF; }
  static constexpr uint64_t kStartTime = 0x7FFF'FFF8'0000ull;

  void run(uint64_t cycles);
  // runs long enough for every pulse driven so far to reach the link
  void settle();
  // disables, lets the link go quiet, and checks singles, counters and interrupts
  std::string finish(const CheckOptions& options = CheckOptions());

  // after a finish, starts afresh on the singles so that a later run may go back in time
  void new_segment();

  Snapshot snapshot();
  void check_singles(const CheckOptions& options);
  void check_counters(const CheckOptions& options, const Snapshot& snapshot);
  void check_irq();

  uint64_t now_time() const { return time_.counter; }
  // the upstream digitizer's time base follows module time of the cycle being driven
  int64_t module_time(uint64_t cycle) const;

  Pulse pulse(uint64_t cycle, double amplitude, double phase = 0) const;
  // one pulse in each spacing from a cycle on, on random channels below channels
  void random_pulses(std::mt19937_64& rng, int channels, int count, uint64_t from,
                     uint64_t spacing);
  // upstream singles from a module time on, with exponential gaps
  void random_upstream(std::mt19937_64& rng, int64_t from, int count, int64_t mean_gap,
                       unsigned first_crystal = 512);

  Harness h;
  ApbDriver apb;
  PulseSource pulses;
  dig::Model model;
  std::vector<LinkRecord> link_singles;
  std::vector<LinkRecord> link_heartbeats;
  TimeBase time_;
  // cycle of the write that last set ENABLE
  uint64_t enable_cycle = 0;
  uint64_t lost_records = 0;
  // counters read at the end of the last finish
  Snapshot counts;
  int64_t late_band = 24 * dig::kCycleLsb;
  // clear to set ENABLE as soon as asked, inside the floor hold after a time step
  bool enable_wait = true;

 private:
  struct PendingCycle {
    uint64_t cycle;
    std::vector<uint16_t> samples;
    bool sync;
    std::vector<uint64_t> cascade;
  };
  struct Event {
    uint64_t cycle;
    uint16_t addr;
    uint32_t value;
  };

  void process(const PendingCycle& pending);
  void carry_late_floor();
  void apply(const Event& event, uint64_t raw);

  std::vector<PendingCycle> pending_;
  std::vector<Event> events_;
  size_t next_event_ = 0;
  // ENABLE may rise only 32 cycles after reset release, an applied load or a TIME_OFFSET write
  uint64_t enable_earliest_ = 0;
  // last cycle in which the merge floor is held unknown after reset, a load or an offset change
  uint64_t floor_hold_until_ = 0;
  // heartbeats of the segments before new_segment
  uint64_t earlier_heartbeats_ = 0;
  std::vector<uint64_t> missing_;
  // the last beat taken on the link since ENABLE rose, a lower bound on the late floor
  bool link_time_valid_ = false;
  uint64_t link_time_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> times_;
  uint64_t cascade_start_ = 0;
  // late floor terms carried across a rise of ENABLE, certain up to carry_low_ while the last
  // upstream single written before the rise is unsent, possible up to carry_high_
  bool carry_ = false;
  bool carry_certain_ = false;
  uint64_t carry_low_ = 0;
  uint64_t carry_high_ = 0;
  size_t carry_until_ = 0;
  uint32_t expected_irq_ = 0;
};

