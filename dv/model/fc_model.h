#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace fc {

constexpr int kMaxLinks = 32;
constexpr int kCrystals = kMaxLinks * 1024;
constexpr int kSpanEntries = 127;
constexpr int kNumCounters = 26;
constexpr uint64_t kTimeMask = (uint64_t(1) << 48) - 1;
constexpr uint64_t kAddrMask = (uint64_t(1) << 40) - 1;

// without port cycles, lateness closer than this to the boundary depends on cycle timing
constexpr int64_t kAmbiguousBand = 200 * 64;

// link timing at the ports
constexpr uint64_t kStartCycles = 65;
constexpr uint64_t kRestartCycles = 194;
constexpr int64_t kStallAdvance = 150;
constexpr unsigned kForwardJumpLimit = 16;

enum Counter {
  kCntFormat = 0,
  kCntNoReference = 1,
  kCntBadCrystal = 2,
  kCntLate = 3,
  kCntOutOfOrder = 4,
  kCntMerged = 5,
  kCntEnergyWindow = 6,
  kCntDead = 7,
  kCntPileup = 8,
  kCntReorderDrop = 9,
  kCntPromptOver = 10,
  kCntDelayedOver = 11,
  kCntHistoryLost = 12,
  kCntFovReject = 13,
  kCntRadialReject = 14,
  kCntSpanReject = 15,
  kCntPrompts = 16,
  kCntDelayeds = 17,
  kCntRecords = 18,
  kCntRecordsDrop = 19,
  kCntRecordsLost = 20,
  kCntHistIncr = 21,
  kCntHistSat = 22,
  kCntHistLost = 23,
  kCntAxiError = 24,
  kCntLinkDisabled = 25
};

enum Policy { kTakeAll = 0, kKillAll = 1, kHighestEnergy = 2 };

// one per-epoch bank, raw register values at their bank offsets
struct Bank {
  uint32_t window = 256;
  uint32_t delay = 6400;
  uint32_t control = 0x300;
  uint32_t radial = 128;
  uint32_t tof_half = 0;
  uint32_t tof_recip = 0;
  uint32_t tof_bins = 1;
  uint64_t hist_prompt_base = 0;   // HI[7:0] above LO
  uint64_t hist_delayed_base = 0;
  uint32_t stride_plane = 0;
  uint32_t stride_view = 0;
  uint32_t stride_radial = 0;
  std::array<uint32_t, kMaxLinks> fov;
  std::array<uint32_t, kSpanEntries> span;

  Bank();

  unsigned window_lsb() const { return window & 0x3FF; }
  unsigned delay_lsb() const { return delay & 0x1FFFF; }
  unsigned policy() const { return control & 0x3; }
  bool pileup_reject() const { return (control >> 4) & 1; }
  bool list_prompt() const { return (control >> 8) & 1; }
  bool list_delayed() const { return (control >> 9) & 1; }
  bool hist_prompt() const { return (control >> 10) & 1; }
  bool hist_delayed() const { return (control >> 11) & 1; }
  unsigned radial_half() const { return radial & 0x1FF; }
  unsigned tof_half_lsb() const { return tof_half & 0xFFF; }
  unsigned tof_recip_value() const { return tof_recip & 0xFFFF; }
  unsigned tof_bin_count() const;
  bool fov_accepts(unsigned module_a, unsigned module_b) const;
};

// helper for SPAN[k]
uint32_t span_entry(bool valid, unsigned segment, int plane_base);

struct CalEntry {
  int time_offset = 0;       // signed 9 bits, LSB
  unsigned gain = 4096;      // 14 bits, 12 fraction bits
  int energy_offset = 0;     // signed 10 bits
  unsigned energy_lower = 0;
  unsigned energy_upper = 4095;
  bool dead = false;
  unsigned reserved = 0;

  static CalEntry from_u64(uint64_t word);
  uint64_t to_u64() const;
};

// build options follow HistEn and DelayedEn of the block under test. A bench passes them here at
// construction, or hands the BUILD register value to Model::set_build before the first beat.
struct Global {
  int num_links = 32;
  bool hist_en = true;
  bool delayed_en = true;
  uint32_t link_enable = 0;
  uint32_t skew = 128000;

  // BUILD fields 7:0 NumLinks, 8 HistEn, 9 DelayedEn
  static Global from_build(uint32_t build_register);
};

// selectors as seen by software: 0x1000 and TABLE_ADDR[15] = 0, or 0x2000 and TABLE_ADDR[15] = 1
enum BankSelect { kShadow = 0, kActive = 1 };

enum class Fate {
  kKept,            // reached the sorter
  kNoReference,
  kOutOfOrder,
  kForwardJump,
  kBadCrystal,
  kLate,
  kDisabled,        // beat on a disabled link
  kDead,
  kPileup,
  kEnergyWindow
};

const char* fate_name(Fate fate);

struct Single {
  uint64_t seq = 0;          // position in the beat order
  int link = 0;
  uint64_t low_time = 0;     // beat bits 36:0
  uint64_t raw_time = 0;     // extended, valid once the order check passed
  unsigned crystal = 0;      // global index (link * 1024 + local bits 9:0)
  unsigned local = 0;        // beat bits 47:37
  unsigned energy = 0;
  bool pileup = false;
  Fate fate = Fate::kKept;

  // port cycle in which the beat was handled (its position in the beat order without cycles)
  uint64_t cycle = 0;

  // lateness: raw_time minus the floor, and without port cycles whether it is inside the band
  int64_t late_margin = 0;
  bool late_ambiguous = false;

  // the latest time delivered before its cycle minus its own time
  bool skew_valid = false;
  int64_t skew = 0;

  // calibration, valid for singles that left the merge
  unsigned epoch = 0;        // epoch number, the tag is epoch & 1
  bool epoch_ambiguous = false;
  uint64_t cal_time = 0;
  unsigned cal_energy = 0;
  long stream_index = -1;    // position in calibrated order, -1 when dropped before
};

enum class Reject { kNone, kFov, kRadial, kSpan };

struct Event {
  bool delayed = false;
  unsigned epoch = 0;
  size_t opener = 0;         // index into singles()
  size_t single_a = 0;       // oriented crystal A
  size_t single_b = 0;
  unsigned crystal_a = 0;
  unsigned crystal_b = 0;
  int64_t dt = 0;            // B minus A after orientation
  uint64_t open_time = 0;    // calibrated time of the opener
  Reject reject = Reject::kNone;
  unsigned view = 0;
  unsigned radial = 0;
  unsigned plane = 0;
  unsigned segment = 0;
  unsigned tof = 0;
  bool to_list = false;
  bool to_hist = false;
  uint64_t hist_addr = 0;
};

enum RecordKind { kRecPrompt = 0, kRecDelayed = 1, kRecFrame = 2, kRecGate = 3 };

struct Record {
  uint64_t word = 0;         // encoded with lap 0
  RecordKind kind = kRecPrompt;
  long event = -1;           // index into events() for event records
  long switch_index = -1;    // index into switches() for markers
};

struct DecodedRecord {
  RecordKind kind = kRecPrompt;
  bool lap = false;
  unsigned tof = 0;
  unsigned crystal_a = 0;
  unsigned crystal_b = 0;
  uint32_t time_ns = 0;
  bool late = false;
  unsigned number = 0;
  uint64_t cut_time = 0;
};

uint64_t encode_event(RecordKind kind, unsigned tof, unsigned crystal_a, unsigned crystal_b,
                      uint64_t open_time, bool lap = false);
uint64_t encode_marker(RecordKind kind, bool late, unsigned number, uint64_t cut_time,
                       bool lap = false);
DecodedRecord decode_record(uint64_t word);
std::string record_string(uint64_t word);

struct Switch {
  uint64_t seq = 0;          // beat position at arming
  uint64_t time = 0;         // T
  bool table_swap = false;
  bool new_frame = false;
  bool gate = false;
  unsigned number = 0;
  bool late = false;         // late arm
  bool late_ambiguous = false;
  bool fired = false;        // the merge reached the cut before the beats ended
  bool cut_given = false;    // cut set through set_late_cut
  uint64_t cut_time = 0;     // effective cut time
};

struct Counters {
  std::array<uint64_t, kNumCounters> global{};
  std::array<uint64_t, kMaxLinks> link_singles{};
  std::array<uint64_t, kMaxLinks> link_loss{};
  // counters that depend on ring space or memory errors are left out
  std::array<bool, kNumCounters> known{};
};

// conditions under which the design may rightly differ from the model
struct Warnings {
  size_t late_ambiguous = 0;
  size_t epoch_ambiguous = 0;
  bool reorder_overflow_possible = false;
  bool history_near_limit = false;
  bool reference_loss_ambiguous = false;
  bool late_arm_ambiguous = false;
  bool enable_change_mid_run = false;
  size_t unwritten_table_entries = 0;
  // delayed windows whose start lies 432 to 528 singles before the opener
  size_t history_ambiguous = 0;
  std::vector<std::string> notes;
  bool clean() const;
};

class Model {
 public:
  explicit Model(const Global& global = Global());

  // build options from the BUILD register, before the first beat and before set_link_enable.
  // Links at or above NumLinks are disabled, and reset keeps the build.
  void set_build(uint32_t build_register);
  const Global& build() const { return global_; }

  // configuration, called at its place in the beat order. A single sees the table and bank
  // contents as of its own beat or the arming of its epoch, whichever came later, because a
  // single can sit in a link FIFO while software loads the next epoch.
  void set_bank(int select, const Bank& bank);
  void set_table(int select, unsigned crystal, uint64_t entry);
  void set_link_enable(uint32_t mask);
  void set_skew(uint32_t skew);
  void set_hist_initial(uint64_t addr, uint16_t value);
  void arm_switch(uint64_t time, bool table_swap, bool new_frame, bool gate, unsigned number);

  // a late arm cuts at a watermark that depends on cycle timing, so the testbench may pass
  // the CUT_TIME it read. Otherwise the model assumes max(M - S, slowest link time).
  void set_late_cut(size_t switch_index, uint64_t cut_time);

  // block reset: everything but the table contents returns to its reset value
  void reset();

  // port facts of one cycle out of reset, given before the beats accepted in that cycle. Once a
  // model is given cycles, configuration calls take effect as APB writes completed in the last
  // cycle given. Without cycles every beat is handled in a cycle of its own.
  void cycle(uint64_t cycle, uint32_t tvalid, uint32_t tready);

  // beats in the global acceptance order, ties in one cycle in link order
  void beat(int link, uint64_t tdata);

  // the links must have been driven with heartbeats past the last single by S plus the
  // longest window, as the design needs that to close every window and epoch
  void finish();

  // results, valid after finish()
  const std::vector<Single>& singles() const { return singles_; }
  const std::vector<size_t>& merge_order() const { return merge_order_; }
  const std::vector<size_t>& stream() const { return stream_; }
  const std::vector<Event>& events() const { return events_; }
  const std::vector<size_t>& event_order() const { return event_order_; }
  const std::vector<Record>& records() const { return records_; }
  const std::vector<Switch>& switches() const { return switches_; }
  const std::map<uint64_t, uint16_t>& hist() const { return hist_; }
  const Counters& counters() const { return counters_; }
  const Warnings& warnings() const { return warnings_; }

  // IRQ_RAW bits 0 to 2 and 7, and STATUS once every fired switch is done
  static constexpr uint32_t kIrqKnown = 0x87;
  uint32_t irq_raw() const;
  uint32_t status() const;

  // state while beats are fed
  unsigned epochs() const { return static_cast<unsigned>(epoch_banks_.size()); }
  int active_table_bank() const;
  bool m_valid() const { return m_valid_; }
  uint64_t m_time() const { return m_ & kTimeMask; }
  uint64_t beats_seen() const { return seq_; }
  bool timed() const { return timed_; }
  uint64_t current_cycle() const { return cycle_; }
  unsigned lag() const { return lag_; }
  bool link_running(int link) const { return links_[link].running; }
  bool link_reference(int link) const { return links_[link].reference; }
  bool link_p_valid(int link) const { return links_[link].p_valid; }
  bool link_backlogged(int link) const { return links_[link].backlogged; }
  bool floor_valid(int link) const { return links_[link].floor_valid; }
  uint64_t floor_time(int link) const { return uint64_t(links_[link].floor) & kTimeMask; }
  uint64_t stall_cycles() const { return stall_cycles_; }

 private:
  struct Version {
    uint64_t seq;
    Bank bank;
  };
  struct TableWrite {
    uint64_t seq;
    uint64_t entry;
  };
  struct LinkState {
    bool enabled = false;    // LINK_ENABLE bit
    bool running = false;
    uint64_t start_cycle = 0;
    bool stopped = false;
    uint64_t stop_cycle = 0;
    bool reference = false;
    bool p_valid = false;
    int64_t p = 0;           // unwrapped time of the last beat that passed the order check
    unsigned forward_jumps = 0;
    bool floor_valid = false;
    int64_t floor = 0;
    bool backlogged = false;
    bool backlog_ended = false;
    unsigned idle_cycles = 0;
  };
  struct MSample {
    uint64_t cycle;
    bool valid;
    int64_t time;
  };

  void apply_build();
  int64_t unwrap(uint64_t time48) const;
  void open_cycle(uint32_t tvalid, uint32_t tready);
  void close_cycle();
  bool m_at(uint64_t cycle, int64_t* time) const;
  void deliver(LinkState& state, int64_t time);
  void forward_jump(LinkState& state, int link);
  const Bank& bank_for(unsigned epoch, uint64_t seq) const;
  uint64_t table_for(int physical, unsigned crystal, uint64_t limit, bool* written) const;

  void calibrate();
  void sort_stream();
  void pair();
  void build_records();
  void build_hist();

  bool prompt_events(const std::vector<size_t>& group, const Bank& bank, unsigned epoch);
  void delayed_events(const std::vector<size_t>& group, const Bank& bank, unsigned epoch);
  void candidate(bool delayed, size_t a, size_t b, int64_t dt, size_t opener, unsigned epoch,
                 const Bank& bank);

  Global global_;
  uint64_t seq_ = 0;
  bool finished_ = false;

  std::array<LinkState, kMaxLinks> links_{};

  // M of the current cycle so far, and of the closed cycles Lag back
  bool timed_ = false;
  bool opened_ = false;
  uint64_t cycle_ = 0;
  unsigned lag_ = 1;
  uint32_t skew_ = 0;
  bool skew_pending_ = false;
  uint32_t skew_next_ = 0;
  uint64_t skew_from_ = 0;
  bool lagged_valid_ = false;
  int64_t lagged_ = 0;
  bool stall_ = false;
  uint64_t stall_cycles_ = 0;
  bool m_valid_ = false;
  int64_t m_ = 0;
  std::deque<MSample> m_history_;
  bool delivered_valid_ = false;
  int64_t delivered_ = 0;        // latest time delivered before the current cycle
  bool cycle_delivered_valid_ = false;
  int64_t cycle_delivered_ = 0;
  bool ref_valid_ = false;
  int64_t ref_unwrapped_ = 0;

  Bank shadow_;
  std::vector<std::vector<Version>> epoch_banks_;
  std::vector<int> epoch_table_;
  std::array<std::vector<std::vector<TableWrite>>, 2> tables_;

  std::map<uint64_t, uint16_t> hist_initial_;

  std::vector<Single> singles_;
  std::vector<int64_t> raw_unwrapped_;
  std::vector<int64_t> cal_unwrapped_;
  std::vector<size_t> merge_order_;
  std::vector<size_t> stream_;
  std::vector<int64_t> stream_time_;
  std::vector<Event> events_;
  std::vector<size_t> event_order_;
  std::vector<Record> records_;
  std::vector<Switch> switches_;
  std::vector<int64_t> cut_unwrapped_;
  std::map<uint64_t, uint16_t> hist_;
  Counters counters_;
  Warnings warnings_;
};

// list mode allows prompts and delayeds of one epoch to interleave, and the lap bit is ignored
std::string compare_records(const std::vector<Record>& expected, const std::vector<uint64_t>& actual);

// reads every expected address through the reader (16-bit counter at a byte address)
std::string compare_hist(const std::map<uint64_t, uint16_t>& expected,
                         const std::function<uint16_t(uint64_t)>& read);

// actual values as read from COUNT[i], LINK_SINGLES[n] and LINK_LOSS[n], compared modulo 2^32
std::string compare_counters(const Counters& expected, const std::vector<uint32_t>& global,
                             const std::vector<uint32_t>& link_singles,
                             const std::vector<uint32_t>& link_loss);

}  // namespace fc
