#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace dig {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kLowMask = (uint64_t{1} << 37) - 1;
constexpr int64_t kCycleLsb = 256;
constexpr int kMaxChannels = 64;
constexpr int kFineEntries = 256;

inline int64_t time_diff(uint64_t a, uint64_t b) {
  return static_cast<int64_t>((a - b) << 16) >> 16;
}
inline bool time_before(uint64_t a, uint64_t b) { return time_diff(a, b) < 0; }

// reset values of the registers
struct Settings {
  bool enable = false;
  bool cascade_enable = false;
  int64_t time_offset = 0;
  unsigned heartbeat_interval = 12;
  uint32_t cascade_skew = 128000;

  unsigned cfd_delay = 2;
  unsigned cfd_fraction = 8;
  unsigned pileup_delay = 1;
  unsigned hysteresis = 16;
  unsigned rearm_hold = 0;
  unsigned pileup_threshold = 64;
  bool pileup_reject = false;
  unsigned gate = 32;
  unsigned pre = 2;
  unsigned inspect = 64;
  unsigned energy_shift = 4;
  unsigned baseline_shift = 0;
  unsigned shape_ratio = 0;
  unsigned shape_margin = 0;
};

struct ChannelSettings {
  bool enable = false;
  unsigned threshold = 64;
  unsigned baseline = 0;
  unsigned crystal = 0;
};

// what a channel passes on, the time being the raw counter of sample m - 1
struct Record {
  int channel = 0;
  uint64_t sample_time = 0;
  int32_t cfd_before = 0;
  int32_t cfd_after = 0;
  int32_t energy_sum = 0;
  unsigned energy_shift = 0;
  bool pileup = false;
  uint64_t trigger_time = 0;
};

struct Single {
  uint64_t time = 0;
  unsigned local = 0;
  unsigned energy = 0;
  bool pileup = false;
  // -1 for an upstream single
  int channel = -1;
  // an upstream single that may or may not be dropped as late, depending on cycle timing
  bool optional = false;

  uint64_t beat() const {
    return (uint64_t{pileup} << 61) | (uint64_t{energy & 0xFFFu} << 48) |
           (uint64_t{local & 0x7FFu} << 37) | (time & kLowMask);
  }
};

enum ChannelCount {
  kTriggers = 0,
  kSent,
  kFlagged,
  kPileupLoss,
  kQueueLoss,
  kNoCrossing,
  kSaturated,
  kChannelCounts
};

enum GlobalCount {
  kCascadeSingle = 0,
  kCascadeHeartbeat,
  kCascadeReserved,
  kDropReserved,
  kDropNoReference,
  kDropBackward,
  kDropLate,
  kHeartbeatSent,
  kSortDrop,
  kGlobalCounts
};

using ChannelCounts = std::array<uint64_t, kChannelCounts>;

unsigned cfd_fraction(int32_t before, int32_t after);
unsigned scale_energy(int32_t sum, unsigned shift);
std::string describe(const Single& single);

class Channel {
 public:
  explicit Channel(int index) : index_(index) {}
  void reset();
  // one sample with the raw time of its cycle; active is ENABLE and the channel enable
  void step(unsigned sample, uint64_t time, bool active, const Settings& settings,
            const ChannelSettings& channel, std::vector<Record>& records);

  ChannelCounts counts{};
  unsigned baseline() const { return baseline_; }
  bool armed() const { return armed_; }
  bool busy() const { return busy_; }

 private:
  static constexpr uint64_t kHistory = 256;
  // samples past INSPECT before a pulse completes, and the limit of the count below the re-arm level
  static constexpr uint64_t kInspectExtra = 3;
  static constexpr int kBelowLimit = 4;

  struct Pulse {
    uint64_t trigger = 0;
    uint64_t gate_end = 0;
    bool flagged = false;
    unsigned energy_shift = 0;
    bool reject = false;
  };

  int32_t signal(uint64_t index) const { return index < first_ ? 0 : signal_[index % kHistory]; }
  int32_t cfd(uint64_t index) const { return index < first_ ? 0 : cfd_[index % kHistory]; }
  void start(uint64_t index, bool flagged, const Settings& settings);
  void complete(std::vector<Record>& records);

  int index_;
  uint64_t next_ = 0;
  uint64_t first_ = 0;
  std::array<int32_t, kHistory> signal_{};
  std::array<int32_t, kHistory> cfd_{};
  std::array<uint16_t, kHistory> raw_{};
  std::array<uint64_t, kHistory> time_{};
  uint32_t accumulator_ = 0;
  unsigned baseline_ = 0;
  bool armed_ = true;
  int below_ = 0;
  // pile-up detector: phase, reference level and the previous p
  bool rising_ = false;
  int32_t level_ = 0;
  int32_t previous_p_ = 0;
  bool busy_ = false;
  Pulse pulse_;
  const Settings* settings_ = nullptr;
};

// cascade input rules on every beat taken
class Cascade {
 public:
  void reset() {
    reference_ = false;
    last_ = 0;
  }
  // returns true with the single filled in when an upstream single passes the arrival checks
  bool beat(uint64_t data, Single& single, std::array<uint64_t, kGlobalCounts>& counts);
  bool reference() const { return reference_; }
  uint64_t last() const { return last_; }

 private:
  bool reference_ = false;
  uint64_t last_ = 0;
};

class Model {
 public:
  explicit Model(int channels);

  void reset();
  // samples of one cycle and the raw module time of that cycle
  void cycle(uint64_t raw_time, const std::vector<uint16_t>& samples);
  // A cascade beat taken in a cycle. The late floor is known from the ports only within a range:
  // a single below low is late, one below high may be late.
  void cascade_beat(uint64_t data, bool floor_valid, uint64_t low, uint64_t high);
  bool cascade_active() const { return settings.enable && settings.cascade_enable; }
  // called on every change of ENABLE or CASCADE_ENABLE
  void update_cascade(bool was_active);

  // expected link singles, local and upstream, in link order
  std::vector<Single> expected() const;
  Single interpolate(const Record& record) const;

  int channels;
  Settings settings;
  std::vector<ChannelSettings> channel_settings;
  std::array<int32_t, kFineEntries> fine{};
  std::vector<Channel> units;
  std::vector<Record> records;
  std::vector<Single> local;
  std::vector<Single> upstream;
  std::array<uint64_t, kGlobalCounts> global{};
  Cascade cascade;
};

}  // namespace dig
