#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <algorithm>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_links.h"
#include "verilated.h"

#ifndef NUM_LINKS
#define NUM_LINKS 4
#endif

namespace {

constexpr int kLinks = NUM_LINKS;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kCycleTime = 150;
constexpr uint64_t kStallAdvance = 150;
constexpr uint64_t kStepLimit = uint64_t{1} << 14;
constexpr uint64_t kRecoverLimit = uint64_t{1} << 40;
constexpr uint64_t kLagLimit = uint64_t{1} << 36;
constexpr int kJumpLimit = 16;
constexpr int kIdleLimit = 16;
constexpr uint64_t kHeartbeatSpacing = 4096;
constexpr int64_t kRunAfterRise = 64;
constexpr int64_t kRunAfterStop = 193;
constexpr int kStatDelay = 3;

// outcome bits of link_stat_t
enum Stat : uint32_t {
  kDisabled = 1u << 0,
  kFlushed = 1u << 1,
  kOutOfOrder = 1u << 2,
  kLate = 1u << 3,
  kBadCrystal = 1u << 4,
  kNoReference = 1u << 5,
  kFormat = 1u << 6,
  kAccepted = 1u << 7,
};

int log2_links() {
  int levels = 0;
  while ((1 << levels) < kLinks) levels++;
  return levels;
}

const int kLag = log2_links() + 6;
const int kLatestDelay = log2_links() + 5;

bool before(uint64_t a, uint64_t b) { return ((a - b) & kTimeMask) >> 47; }

struct Time {
  bool valid = false;
  uint64_t value = 0;
};

Time later(const Time& a, const Time& b) {
  if (!a.valid) return b;
  if (!b.valid) return a;
  return before(a.value, b.value) ? b : a;
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int pos = lsb + i;
    const uint32_t bit = uint32_t{1} << (pos % 32);
    uint32_t& word = port[pos / 32];
    word = ((value >> i) & 1) ? (word | bit) : (word & ~bit);
  }
}

template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const T bit = T{1} << (lsb + i);
    port = ((value >> i) & 1) ? (port | bit) : (port & ~bit);
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int pos = lsb + i;
    value |= static_cast<uint64_t>((port[pos / 32] >> (pos % 32)) & 1) << i;
  }
  return value;
}

template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  return (static_cast<uint64_t>(port) >> lsb) & ((uint64_t{1} << width) - 1);
}

uint64_t single_beat(uint64_t time, unsigned local) {
  return (uint64_t{local & 0x7ff} << 37) | (uint64_t{0x1ff} << 48) | (time & ((uint64_t{1} << 37) - 1));
}

uint64_t heartbeat_beat(uint64_t time) { return (uint64_t{1} << 62) | (time & kTimeMask); }

// the module behind one link
struct Module {
  uint64_t skew = 0;
  uint64_t last = 0;
  bool started = false;
  bool pending = false;
  uint64_t beat = 0;
  uint64_t last_heartbeat = 0;
  double rate = 0.5;
  bool enabled = false;
  int toggle_wait = 0;

  // directed runs: beats queue up in the module while tready is low
  bool queued = false;
  bool clean = false;
  bool filler = false;
  bool silent = false;
  bool bubble = false;
  bool heartbeat_only = false;
  uint64_t next_heartbeat = 0;
  uint64_t heartbeats_sent = 0;
  std::deque<uint64_t> queue;
};

enum class Scenario { kRandom, kHoldBubble, kFiller, kStoredJump, kSilentWrap, kHeartbeatGap };

// the rules of the interface, per link
struct Link {
  int64_t rise = 0;
  int64_t stop = -1000;
  bool enabled = false;
  bool was_running = false;
  bool p_valid = false;
  bool reference = false;
  uint64_t p = 0;
  int jumps = 0;
  Time floor;
  bool backlogged = false;
  bool backlog_end = false;
};

struct Config {
  uint32_t seed = 1;
  uint64_t cycles = 100000;
  uint64_t skew = 20000;
  bool giant = false;
  Scenario scenario = Scenario::kRandom;
  std::string coverage;
};

class Bench {
 public:
  explicit Bench(const Config& config)
      : config_(config), random_(config.seed), context_(new VerilatedContext), dut_(new Vtb_links(context_.get())) {
    modules_.resize(kLinks);
    links_.resize(kLinks);
    idle_.resize(kLinks, 0);
    accepted_times_.resize(kLinks);
    for (Module& module : modules_) {
      module.skew = uniform(0, config.skew * 6 / 5);
      module.rate = uniform_real(0.1, 2.4) / kLinks;
      module.enabled = chance(0.8);
    }
    if (config.giant) modules_[0].enabled = true;
    if (directed()) setup_directed();
  }

  int run() {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->skew_i = static_cast<uint32_t>(config_.skew);
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    dut_->rst_ni = 1;
    dut_->eval();
    for (cycle_ = 0; cycle_ < config_.cycles && failures_ < 10; cycle_++) step();
    if (directed()) check_directed();
    std::printf("seed %u links %d: %" PRIu64 " cycles, %" PRIu64 " accepted, %" PRIu64 " late, %" PRIu64
                " out of order, %" PRIu64 " no reference, %" PRIu64 " lost by lag, %" PRIu64 " stall cycles, %" PRIu64
                " backlogged cycles, %d failures\n",
                config_.seed, kLinks, cycle_, counts_[0], counts_[1], counts_[2], counts_[3], counts_[4], counts_[5],
                counts_[6], failures_);
    dut_->final();
#if VM_COVERAGE
    if (!config_.coverage.empty()) context_->coveragep()->write(config_.coverage.c_str());
#endif
    return failures_ == 0 ? 0 : 1;
  }

 private:
  uint64_t uniform(uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(random_); }
  double uniform_real(double low, double high) { return std::uniform_real_distribution<double>(low, high)(random_); }
  bool chance(double probability) { return uniform_real(0.0, 1.0) < probability; }

  template <typename... Args>
  void fail(const char* check, const char* format, Args... args) {
    failures_++;
    std::printf("FAIL seed %u cycle %" PRIu64 " %s: ", config_.seed, cycle_, check);
    std::printf(format, args...);
    std::printf("\n");
  }

  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }

  uint64_t module_time(const Module& module) const {
    return (uint64_t{0x7fff00000000} + cycle_ * kCycleTime - module.skew) & kTimeMask;
  }

  // a new beat, mostly in order, sometimes broken
  // a heartbeat at least every 3000 LSB of module time, inside the 64 ns contract
  bool heartbeat_due(const Module& module) const {
    return !module.started || ((module_time(module) - module.last_heartbeat) & kTimeMask) >= 3000;
  }

  uint64_t next_beat(Module& module) {
    const uint64_t now = later(Time{true, module.last}, Time{true, module_time(module)}).value;
    if (heartbeat_due(module)) {
      module.started = true;
      module.last_heartbeat = now;
      if (module.clean) {
        module.last = now;
        return heartbeat_beat(now);
      }
      if (chance(0.01)) return heartbeat_beat(now + kStepLimit + uniform(0, uint64_t{1} << 30));
      if (chance(0.005)) return heartbeat_beat(now - uniform(1, 4000));
      module.last = now;
      return heartbeat_beat(now);
    }
    const double draw = module.clean ? 1.0 : uniform_real(0.0, 1.0);
    const uint64_t time = (now - uniform(0, 200)) & kTimeMask;
    const uint64_t in_order = before(time, module.last) ? module.last : time;
    if (draw < 0.005) return (uint64_t{2 + uniform(0, 1)} << 62) | in_order;
    if (draw < 0.010) return single_beat(module.last - uniform(1, 2000), 5);
    if (draw < 0.015) return single_beat(in_order + kStepLimit + uniform(0, 1 << 20), 6);
    module.last = in_order;
    return single_beat(in_order, draw < 0.02 ? 0x400 | 7 : static_cast<unsigned>(uniform(0, 1023)));
  }

  void drive() {
    if (directed()) {
      drive_directed();
      return;
    }
    for (int link = 0; link < kLinks; link++) {
      Module& module = modules_[link];

      // enable toggles, and module time jumps
      if (module.toggle_wait > 0) {
        module.toggle_wait--;
      } else if (chance(module.enabled ? 0.00005 : 0.01) && !(config_.giant && link == 0)) {
        module.enabled = !module.enabled;
        module.toggle_wait = static_cast<int>(uniform(1, 400));
        if (!module.enabled) {
          module.started = false;
          module.pending = false;
        }
      }
      if (chance(0.000002)) module.skew -= uniform(kStepLimit, kStepLimit + config_.skew * 2);
      // a jump past 2^36 that the 37-bit singles see as a forward jump
      if (config_.giant && cycle_ == config_.cycles / 2 && link == 0) {
        module.skew -= 2 * kLagLimit + (uint64_t{1} << 30);
      }

      // hold a beat until it is taken
      if (!module.pending && (heartbeat_due(module) || chance(module.rate))) {
        module.beat = next_beat(module);
        module.pending = true;
      }
      put_bits(dut_->tvalid_i, link, 1, module.pending ? 1 : 0);
      put_bits(dut_->tdata_i, link * 64, 64, module.beat);
      put_bits(dut_->enable_i, link, 1, module.enabled ? 1 : 0);
    }

    // long output holds back every link
    if (hold_ > 0) {
      hold_--;
      dut_->out_ready_i = 0;
    } else {
      if (chance(0.001)) hold_ = static_cast<int>(uniform(50, 600));
      dut_->out_ready_i = chance(0.9);
    }
  }

  bool directed() const { return config_.scenario != Scenario::kRandom; }

  // directed runs, all links enabled from the start with clean queued traffic at 42.5 Mcps
  void setup_directed() {
    for (Module& module : modules_) {
      module = Module{};
      module.enabled = true;
      module.queued = true;
      module.clean = true;
      module.rate = 0.1;
    }
    switch (config_.scenario) {
      case Scenario::kHoldBubble:
        modules_[0].skew = 121600;
        break;
      case Scenario::kFiller:
        modules_[0].filler = true;
        modules_[0].skew = 64000;
        break;
      case Scenario::kStoredJump:
        modules_[0].rate = 0.12;
        for (int link = 1; link < kLinks; link++) modules_[link].skew = 121600;
        break;
      case Scenario::kSilentWrap:
        modules_[1].filler = true;
        modules_[1].rate = 0.05;
        for (int link = 2; link < kLinks; link++) modules_[link].enabled = false;
        break;
      case Scenario::kHeartbeatGap:
        modules_[0].heartbeat_only = true;
        break;
      default:
        break;
    }
  }

  void drive_directed() {
    const uint64_t hold_start = 5000;
    const uint64_t hold_cycles = 1700;
    const uint64_t release = hold_start + hold_cycles;
    dut_->out_ready_i = 1;

    switch (config_.scenario) {
      case Scenario::kHoldBubble:
        // the output held for 4 us, then one-cycle bubbles on link 1, whose fifo filled first, while
        // it still delivers singles queued behind M - S
        if (cycle_ >= hold_start && cycle_ < release) dut_->out_ready_i = 0;
        modules_[1].bubble = cycle_ == release + 10 || cycle_ == release + 25 || cycle_ == release + 40;
        if (modules_[1].bubble) bubble_backlogged_ += links_[1].backlogged;
        break;
      case Scenario::kFiller:
        // one hold to start a backlog, then the module slows until it lags 3 us
        if (cycle_ >= hold_start && cycle_ < release) dut_->out_ready_i = 0;
        if (cycle_ >= 12000 && modules_[0].skew < 192000) modules_[0].skew += 50;
        break;
      case Scenario::kStoredJump:
        // a real jump of 2^41 + 2^35 while link 0 holds singles behind the lagging links
        if (!jumped_ && cycle_ > 3000 && accepted_times_[0].size() >= 70) {
          modules_[0].skew -= (uint64_t{1} << 41) + (uint64_t{1} << 35);
          jumped_ = true;
          stored_at_jump_ = accepted_times_[0].size();
        }
        break;
      case Scenario::kSilentWrap:
        // link 0 goes silent while link 1 moves on by real jumps past 2^47 + 2^40
        if (cycle_ == 3000) modules_[0].silent = true;
        if (cycle_ >= 4000 && (cycle_ - 4000) % 60 == 0 && jumps_done_ < 130) {
          for (int link = 0; link < 2; link++) modules_[link].skew -= kRecoverLimit - (uint64_t{1} << 30);
          jumps_done_++;
        }
        if (jumps_done_ == 130 && modules_[0].silent && cycle_ % 60 == 30) {
          modules_[0].silent = false;
          modules_[0].started = false;
          modules_[0].last = module_time(modules_[0]);
          resumed_at_ = cycle_;
          silent_sets_ = heartbeat_sets_[0];
        }
        break;
      default:
        break;
    }

    for (int link = 0; link < kLinks; link++) {
      Module& module = modules_[link];
      if (module.heartbeat_only) {
        // heartbeats exactly 64 ns apart, the 50th replaced by a beat of a reserved kind
        if (!module.started) {
          module.started = true;
          module.next_heartbeat = module_time(module);
        }
        if (!before(module_time(module), module.next_heartbeat)) {
          const uint64_t beat = heartbeat_beat(module.next_heartbeat);
          module.queue.push_back(module.heartbeats_sent == 50 ? (beat | (uint64_t{2} << 62)) : beat);
          module.heartbeats_sent++;
          module.next_heartbeat = (module.next_heartbeat + kHeartbeatSpacing) & kTimeMask;
        }
      } else if (!module.silent) {
        if (heartbeat_due(module) || chance(module.rate)) module.queue.push_back(next_beat(module));
        if (module.filler && module.queue.empty()) {
          module.started = true;
          module.last = later(Time{true, module.last}, Time{true, module_time(module)}).value;
          module.last_heartbeat = module.last;
          module.queue.push_back(heartbeat_beat(module.last));
        }
      }
      const bool valid = !module.queue.empty() && !module.bubble;
      put_bits(dut_->tvalid_i, link, 1, valid ? 1 : 0);
      put_bits(dut_->tdata_i, link * 64, 64, valid ? module.queue.front() : 0);
      put_bits(dut_->enable_i, link, 1, module.enabled ? 1 : 0);
    }
  }

  void check_output() {
    const uint64_t time = get_bits(dut_->out_o, 28, 48);
    const int link = static_cast<int>(get_bits(dut_->out_o, 23, 5));
    if (config_.scenario == Scenario::kFiller && cycle_ >= 12000) {
      const uint64_t latest = get_bits(dut_->latest_o, 0, 48);
      max_wait_ = std::max(max_wait_, (latest - time) & kTimeMask);
    }
    if (!directed()) return;
    if (link >= kLinks || accepted_times_[link].empty()) {
      fail("output", "link %d single %" PRIx64 " was never accepted", link, time);
      return;
    }
    const uint64_t expected = accepted_times_[link].front();
    accepted_times_[link].pop_front();
    if (time != expected) fail("output", "link %d single %" PRIx64 ", expected %" PRIx64, link, time, expected);
  }

  void check_directed() {
    switch (config_.scenario) {
      case Scenario::kHoldBubble:
        if (bubble_backlogged_ == 0) fail("scenario", "no bubble met a backlog");
        for (int link = 0; link < kLinks; link++) {
          if (late_[link] != 0) fail("late", "link %d dropped %" PRIu64 " singles as late", link, late_[link]);
        }
        break;
      case Scenario::kFiller:
        std::printf("longest merge wait %" PRIu64 " LSB, link 0 late %" PRIu64 "\n", max_wait_, late_[0]);
        if (late_[0] == 0) fail("late", "link 0 lagging 3 us dropped nothing as late");
        if (max_wait_ > config_.skew + kStepLimit) fail("wait", "merge waited %" PRIu64 " LSB", max_wait_);
        break;
      case Scenario::kStoredJump:
        std::printf("%" PRIu64 " singles stored at the jump\n", stored_at_jump_);
        if (stored_at_jump_ < 60) fail("scenario", "no jump with 60 singles stored");
        if (!accepted_times_[0].empty()) fail("drain", "%zu stored singles never left", accepted_times_[0].size());
        break;
      case Scenario::kSilentWrap:
        if (resumed_at_ == 0) fail("scenario", "link 0 never resumed");
        if (heartbeat_sets_[0] == silent_sets_) fail("silent", "no heartbeat set P after the silence");
        break;
      case Scenario::kHeartbeatGap:
        std::printf("link 0 dropped %" PRIu64 " beats\n", drops_[0]);
        if (drops_[0] != 1) fail("gap", "link 0 dropped %" PRIu64 " beats, expected 1", drops_[0]);
        break;
      default:
        break;
    }
    for (int link = 0; link < kLinks; link++) {
      if (config_.scenario != Scenario::kSilentWrap && config_.scenario != Scenario::kFiller &&
          accepted_times_[link].size() > 600) {
        fail("drain", "link %d still holds %zu singles", link, accepted_times_[link].size());
      }
    }
  }

  Time latest_at(int64_t cycle) const {
    if (cycle < 0 || cycle >= static_cast<int64_t>(latest_.size())) return Time{};
    return latest_[static_cast<size_t>(cycle)];
  }

  void step() {
    drive();
    dut_->eval();

    // outcomes of three cycles earlier, and M
    for (int link = 0; link < kLinks; link++) {
      const uint32_t stat = static_cast<uint32_t>(get_bits(dut_->stat_o, link * 8, 8)) & ~uint32_t{kFlushed};
      uint32_t expected = 0;
      if (cycle_ >= static_cast<uint64_t>(kStatDelay)) expected = expected_[cycle_ - kStatDelay][link];
      if (stat != expected) fail("outcome", "link %d stat 0x%02x, expected 0x%02x", link, stat, expected);
    }
    const Time latest{get_bits(dut_->latest_o, 48, 1) != 0, get_bits(dut_->latest_o, 0, 48)};
    const Time predicted = latest_at(static_cast<int64_t>(cycle_) - kLatestDelay);
    if (latest.valid != predicted.valid || (latest.valid && latest.value != predicted.value)) {
      fail("latest", "M %d %" PRIx64 ", expected %d %" PRIx64, latest.valid, latest.value, predicted.valid,
           predicted.value);
    }

    apply_rules();

    // singles leaving the merge keep their own times
    if (dut_->out_valid_o && dut_->out_ready_i) check_output();

    // beats taken at the clock edge leave the modules
    for (int link = 0; link < kLinks; link++) {
      Module& module = modules_[link];
      const bool ready = get_bits(dut_->tready_o, link, 1) != 0;
      const bool valid = get_bits(dut_->tvalid_i, link, 1) != 0;
      if (module.pending && ready) module.pending = false;
      if (module.queued && valid && ready) module.queue.pop_front();
    }
    tick();
  }

  // the interface rules for the beats of this cycle
  void apply_rules() {
    const Time reference_latest = latest_at(static_cast<int64_t>(cycle_) - kLag);
    std::vector<uint32_t> outcome(kLinks, 0);
    std::vector<bool> runs(kLinks), tvalid(kLinks), tready(kLinks);
    bool any_accept = false;
    bool any_blocked = false;
    for (int link = 0; link < kLinks; link++) {
      Link& state = links_[link];
      const bool enable = get_bits(dut_->enable_i, link, 1) != 0;
      const int64_t cycle = static_cast<int64_t>(cycle_);
      if (enable && !state.enabled) state.rise = cycle;
      if (!enable && state.was_running) state.stop = cycle;
      state.enabled = enable;
      runs[link] = enable && cycle >= std::max(state.rise + kRunAfterRise, state.stop + kRunAfterStop);
      tvalid[link] = get_bits(dut_->tvalid_i, link, 1) != 0;
      tready[link] = get_bits(dut_->tready_o, link, 1) != 0;
      if (runs[link] && tvalid[link] && tready[link]) any_accept = true;
      if (runs[link] && tvalid[link] && !tready[link]) any_blocked = true;
    }
    const bool stall = !any_accept && any_blocked;
    counts_[5] += stall;

    Time delivered;
    for (int link = 0; link < kLinks; link++) {
      Link& state = links_[link];
      idle_[link] = tvalid[link] ? 0 : std::min(idle_[link] + 1, kIdleLimit);
      if (!runs[link]) {
        state = Link{state.rise, state.stop, state.enabled};
        if (tvalid[link] && tready[link]) outcome[link] = kDisabled;
        if (directed()) accepted_times_[link].clear();
        continue;
      }

      // backlog and floor
      state.backlogged = (tvalid[link] && !tready[link]) || (state.backlogged && !state.backlog_end);
      counts_[6] += state.backlogged;
      if (!state.was_running) state.floor = reference_latest;
      state.was_running = true;
      if (!state.backlogged && reference_latest.valid) {
        state.floor = later(state.floor, Time{true, (reference_latest.value - config_.skew) & kTimeMask});
      }
      state.backlog_end = idle_[link] >= kIdleLimit;

      // lag check in every running cycle
      if (state.p_valid && reference_latest.valid &&
          before(state.p, (reference_latest.value - kLagLimit) & kTimeMask)) {
        state.p_valid = false;
        state.reference = false;
        counts_[4]++;
      }
      if (!(tvalid[link] && tready[link])) continue;

      // one beat
      const uint64_t beat = get_bits(dut_->tdata_i, link * 64, 64);
      const unsigned kind = static_cast<unsigned>(beat >> 62);
      bool jump = false;
      bool sets = false;
      uint64_t time = 0;
      if (kind >= 2) {
        outcome[link] = kFormat;
      } else if (kind == 1) {
        time = beat & kTimeMask;
        const uint64_t step = (time - state.p) & kTimeMask;
        if (state.p_valid && before(time, state.p)) {
          outcome[link] = kOutOfOrder;
        } else if (state.p_valid && step >= (state.reference ? kStepLimit : kRecoverLimit)) {
          jump = true;
        } else {
          sets = true;
        }
      } else if (!state.reference) {
        outcome[link] = kNoReference;
      } else {
        const uint64_t low = beat & ((uint64_t{1} << 37) - 1);
        const uint64_t step = (low - state.p) & ((uint64_t{1} << 37) - 1);
        if (step >> 36) {
          outcome[link] = kOutOfOrder;
        } else if (step >= kStepLimit) {
          jump = true;
        } else {
          sets = true;
          time = (state.p + step) & kTimeMask;
          if ((beat >> 47) & 1) {
            outcome[link] = kBadCrystal;
          } else if (state.floor.valid && before(time, state.floor.value)) {
            outcome[link] = kLate;
          } else {
            outcome[link] = kAccepted;
          }
        }
      }
      if (jump) {
        outcome[link] = kOutOfOrder;
        if (state.jumps < kJumpLimit && ++state.jumps == kJumpLimit) state.reference = false;
      }
      if (sets) {
        state.p = time;
        state.p_valid = true;
        state.reference = true;
        state.jumps = 0;
        delivered = later(delivered, Time{true, time});
        if (!reference_latest.valid || !before(time, (reference_latest.value - config_.skew) & kTimeMask)) {
          state.backlog_end = true;
        }
        if (kind == 1) heartbeat_sets_[link]++;
      }
      if (outcome[link] == kAccepted && directed()) accepted_times_[link].push_back(time);
      if (outcome[link] == kLate) late_[link]++;
      if (outcome[link] != 0 && outcome[link] != kAccepted) drops_[link]++;
      counts_[0] += outcome[link] == kAccepted;
      counts_[1] += outcome[link] == kLate;
      counts_[2] += outcome[link] == kOutOfOrder;
      counts_[3] += outcome[link] == kNoReference;
    }
    expected_.push_back(outcome);

    // M of this cycle
    Time latest = latest_.empty() ? Time{} : latest_.back();
    if (latest.valid && stall) latest.value = (latest.value + kStallAdvance) & kTimeMask;
    latest_.push_back(latest.valid ? later(latest, delivered) : delivered);
  }

  Config config_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_links> dut_;
  std::vector<Module> modules_;
  std::vector<Link> links_;
  std::vector<Time> latest_;
  std::vector<std::vector<uint32_t>> expected_;
  uint64_t cycle_ = 0;
  uint64_t counts_[7] = {};
  int hold_ = 0;
  std::vector<int> idle_;
  std::vector<std::deque<uint64_t>> accepted_times_;
  uint64_t heartbeat_sets_[kLinks] = {};
  uint64_t late_[kLinks] = {};
  uint64_t drops_[kLinks] = {};
  uint64_t bubble_backlogged_ = 0;
  uint64_t max_wait_ = 0;
  uint64_t stored_at_jump_ = 0;
  uint64_t resumed_at_ = 0;
  uint64_t silent_sets_ = 0;
  int jumps_done_ = 0;
  bool jumped_ = false;
  int failures_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Config config;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) config.seed = static_cast<uint32_t>(std::stoul(arg.substr(7)));
    if (arg.rfind("--cycles=", 0) == 0) config.cycles = std::stoull(arg.substr(9));
    if (arg.rfind("--skew=", 0) == 0) config.skew = std::stoull(arg.substr(7));
    if (arg == "--giant") config.giant = true;
    if (arg == "--hold-bubble") config.scenario = Scenario::kHoldBubble;
    if (arg == "--filler") config.scenario = Scenario::kFiller;
    if (arg == "--stored-jump") config.scenario = Scenario::kStoredJump;
    if (arg == "--silent-wrap") config.scenario = Scenario::kSilentWrap;
    if (arg == "--heartbeat-gap") config.scenario = Scenario::kHeartbeatGap;
    if (arg.rfind("--coverage=", 0) == 0) config.coverage = arg.substr(11);
  }
  Bench bench(config);
  return bench.run();
}
