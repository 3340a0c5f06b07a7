#include "Vtb_order.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <optional>
#include <random>
#include <string>
#include <tuple>
#include <vector>

namespace {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kLowMask = (uint64_t{1} << 37) - 1;
constexpr int64_t kStep = int64_t{1} << 14;
constexpr uint64_t kCycle = 256;
constexpr int kSortDepth = 32;

int64_t diff48(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kTimeMask;
  return d >> 47 ? static_cast<int64_t>(d) - (int64_t{1} << 48) : static_cast<int64_t>(d);
}

int64_t diff37(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kLowMask;
  return d >> 36 ? static_cast<int64_t>(d) - (int64_t{1} << 37) : static_cast<int64_t>(d);
}

uint64_t wrap(int64_t t) { return static_cast<uint64_t>(t) & kTimeMask; }

struct Single {
  uint64_t time;
  unsigned local;
  unsigned energy;
  uint64_t release;
};

using Key = std::tuple<uint64_t, unsigned, unsigned>;

[[noreturn]] void fail(const std::string& what) {
  std::printf("FAIL order: %s\n", what.c_str());
  std::exit(1);
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    top_.clk_i = 0;
    top_.rst_ni = 0;
    top_.in_valid_i = 0;
    top_.in_wmark_valid_i = 0;
    top_.enable_i = 0;
    top_.cascade_enable_i = 0;
    top_.skew_i = skew_;
    top_.time_offset_i = 0;
    top_.floor_hold_i = 0;
    top_.interval_i = 12;
    top_.casc_tvalid_i = 0;
    top_.link_tready_i = 1;
    time_ = wrap(-static_cast<int64_t>(3000 * kCycle)) + (seed % 4) * (uint64_t{1} << 45);
    top_.time_i = time_;
    for (int i = 0; i < 4; i++) edge();
    top_.rst_ni = 1;
    for (int i = 0; i < 40; i++) edge();
  }

  uint64_t pick(uint64_t n) { return rng_() % n; }
  double unit() { return std::uniform_real_distribution<double>(0, 1)(rng_); }

  // single time, module time plus TIME_OFFSET
  uint64_t now() const { return wrap(static_cast<int64_t>(time_) + offset_); }

  // local singles: a crossing lag of up to 40 cycles and a random delay before the sort sees them
  void add_local(uint64_t lag_cycles, uint64_t delay) {
    add_local_at(wrap(static_cast<int64_t>(now() - lag_cycles * kCycle - pick(kCycle))), delay);
  }

  void add_local_at(uint64_t time, uint64_t delay) {
    Single s;
    s.time = time;
    s.local = static_cast<unsigned>(pick(512));
    s.energy = static_cast<unsigned>(next_tag_++ & 0xFFF);
    s.release = cycle_ + delay;
    local_pending_.push_back(s);
  }

  // upstream beats follow the upstream digitizer's own clock, a fixed lag behind
  void add_upstream_single() {
    uint64_t t = wrap(static_cast<int64_t>(upstream_now() + pick(kCycle)));
    if (upstream_any_ && diff48(t, upstream_last_) < 0) t = upstream_last_;
    add_upstream_at(t);
  }

  void add_upstream_at(uint64_t t) {
    upstream_last_ = t;
    upstream_any_ = true;
    unsigned local = 512 + static_cast<unsigned>(pick(512));
    unsigned energy = static_cast<unsigned>(next_tag_++ & 0xFFF);
    uint64_t beat = (t & kLowMask) | static_cast<uint64_t>(local) << 37 |
                    static_cast<uint64_t>(energy) << 48;
    upstream_queue_.push_back(beat);
    upstream_times_.push_back(t);
  }

  void add_upstream_heartbeat() {
    uint64_t h = upstream_now();
    if (upstream_any_ && diff48(h, upstream_last_) < 0) h = upstream_last_;
    upstream_last_ = h;
    upstream_any_ = true;
    upstream_queue_.push_back(uint64_t{1} << 62 | h);
    upstream_times_.push_back(h);
  }

  uint64_t upstream_now() const {
    return wrap(static_cast<int64_t>(now() - upstream_lag_ * kCycle));
  }

  // lowest time any local single not yet in the sort can have
  uint64_t local_bound() const {
    uint64_t bound = wrap(static_cast<int64_t>(now() - (max_lag_ + 1) * kCycle));
    if (held_) bound = diff48(held_single_.time, bound) < 0 ? held_single_.time : bound;
    for (const Single& s : local_pending_)
      if (diff48(s.time, bound) < 0) bound = s.time;
    return bound;
  }

  void edge() {
    top_.clk_i = 1;
    top_.eval();
    top_.clk_i = 0;
    top_.eval();
  }

  // one cycle: drive inputs, sample the handshakes, clock
  void cycle(double ready_rate) {
    // local input, held until taken
    if (!held_) {
      for (auto it = local_pending_.begin(); it != local_pending_.end(); ++it) {
        if (it->release <= cycle_) {
          held_single_ = *it;
          local_pending_.erase(it);
          held_ = true;
          break;
        }
      }
    }
    top_.in_valid_i = held_;
    if (held_) {
      top_.in_time_i = held_single_.time;
      top_.in_local_i = held_single_.local;
      top_.in_energy_i = held_single_.energy;
    }
    top_.in_wmark_valid_i = 1;
    top_.in_wmark_i = wmark_override_ ? wmark_value_ : local_bound();
    // a watermark still in the old time base covers only the single at the sort input
    if (stale_left_ > 0) {
      uint64_t stale = wrap(static_cast<int64_t>(now() - (max_lag_ + 1) * kCycle) + stale_shift_);
      if (held_ && diff48(held_single_.time, stale) < 0) stale = held_single_.time;
      top_.in_wmark_i = stale;
      stale_left_--;
    }
    top_.floor_hold_i = hold_left_ > 0;
    if (hold_left_ > 0) hold_left_--;

    // upstream beat, held until taken
    top_.casc_tvalid_i = !upstream_queue_.empty();
    if (!upstream_queue_.empty()) top_.casc_tdata_i = upstream_queue_.front();

    if (stall_left_ > 0) {
      stall_left_--;
      top_.link_tready_i = 0;
    } else {
      top_.link_tready_i = unit() < ready_rate;
    }
    top_.time_i = time_;
    top_.time_offset_i = static_cast<uint32_t>(offset_);
    top_.eval();

    bool local_taken = top_.in_valid_i && top_.in_ready_o;
    bool upstream_taken = top_.casc_tvalid_i && top_.casc_tready_o;
    bool beat_taken = top_.link_tvalid_o && top_.link_tready_i;
    uint64_t beat = top_.link_tdata_o;
    if (top_.sort_full_o) full_cycles++;
    if (top_.sort_drop_o) sort_drops++;
    if (top_.heartbeat_sent_o) heartbeats_counted++;
    if (top_.link_tvalid_o && !top_.link_tready_i && held_beat_ && held_data_ != beat)
      fail("link beat changed while held");
    held_beat_ = top_.link_tvalid_o && !top_.link_tready_i;
    held_data_ = beat;

    edge();
    cycle_++;
    time_ = wrap(static_cast<int64_t>(time_ + kCycle));

    // cascade counters arrive registered
    unsigned count = top_.casc_count_o;
    drops_late += (count >> 0) & 1;
    drops_backward += (count >> 1) & 1;
    drops_reference += (count >> 2) & 1;

    if (local_taken) {
      Key key{held_single_.time, held_single_.local, held_single_.energy};
      if (!sent_.emplace(key, 0).second) fail("local tag reused");
      local_accepted++;
      held_ = false;
    }
    if (upstream_taken) {
      uint64_t taken = upstream_queue_.front();
      uint64_t t = upstream_times_.front();
      upstream_queue_.pop_front();
      upstream_times_.pop_front();
      if ((taken >> 62) == 0) {
        Key key{t, static_cast<unsigned>(taken >> 37) & 0x7FF,
                static_cast<unsigned>(taken >> 48) & 0xFFF};
        if (!sent_.emplace(key, 0).second) fail("upstream tag reused");
        if (top_.cascade_enable_i) upstream_accepted++;
      }
    }
    if (beat_taken) {
      if (!first_beat_) first_beat_ = cycle_;
      check_beat(beat);
    }
  }

  void check_beat(uint64_t beat) {
    unsigned kind = beat >> 62;
    if (kind == 1) {
      uint64_t h = beat & kTimeMask;
      if (reference_) {
        int64_t step = diff48(h, last_);
        if (step < 0) fail("heartbeat below the previous beat");
        if (step >= kStep) fail("heartbeat a forward jump");
      }
      reference_ = true;
      last_ = h;
      heartbeats++;
      if (!first_heartbeat_) first_heartbeat_ = diff48(now(), h);
      return;
    }
    if (kind != 0) fail("reserved beat kind");
    if (!reference_) fail("single before the first heartbeat");
    int64_t step = diff37(beat & kLowMask, last_);
    if (step < 0) fail("single below the previous beat");
    if (step >= kStep) fail("single a forward jump");
    last_ = wrap(static_cast<int64_t>(last_ + static_cast<uint64_t>(step)));
    Key key{last_, static_cast<unsigned>(beat >> 37) & 0x7FF,
            static_cast<unsigned>(beat >> 48) & 0xFFF};
    auto it = sent_.find(key);
    if (it == sent_.end()) fail("single on the link that was never sent in");
    if (it->second++) fail("single sent twice");
    sent_log_.push_back(last_);
    if (std::get<1>(key) < 512)
      local_sent++;
    else
      upstream_sent++;
  }

  void run(uint64_t cycles, double local_rate, double upstream_rate, double ready_rate) {
    for (uint64_t i = 0; i < cycles; i++) {
      if (unit() < local_rate) add_local(pick(max_lag_), pick(24));
      if (upstream_on_) {
        if (cycle_ % 10 == 0) add_upstream_heartbeat();
        if (unit() < upstream_rate) add_upstream_single();
      }
      if (unit() < stall_rate_) stall_left_ = 20 + pick(120);
      cycle(ready_rate);
    }
  }

  void drain() {
    wmark_override_ = false;
    for (int i = 0; i < 3000; i++) cycle(1.0);
    if (held_ || !local_pending_.empty()) fail("local singles never entered the sort");
  }

  // every rise of ENABLE starts a new reference on the link
  void set_enable(bool enable) {
    if (enable && !top_.enable_i) reference_ = false;
    top_.enable_i = enable;
  }

  // cycles in which the link stays silent after a new time base, and the first heartbeat after it
  void expect_quiet_restart(const char* phase, uint64_t start) {
    if (!first_beat_ || !first_heartbeat_) fail(std::string(phase) + ": no heartbeat after the enable");
    if (*first_beat_ < start + 32)
      fail(std::string(phase) + ": a beat " + std::to_string(*first_beat_ - start) +
           " cycles after the new time base");
    int64_t below = *first_heartbeat_;
    if (below < 0 || below > static_cast<int64_t>((max_lag_ + 64) * kCycle))
      fail(std::string(phase) + ": first heartbeat " + std::to_string(below) +
           " LSB below single time");
  }

  void watch_restart() {
    first_beat_.reset();
    first_heartbeat_.reset();
  }

  void account(const char* phase) {
    uint64_t upstream_dropped = drops_late + drops_backward + drops_reference;
    if (local_sent + sort_drops != local_accepted) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: %llu local singles in, %llu out, %llu dropped", phase,
                    static_cast<unsigned long long>(local_accepted),
                    static_cast<unsigned long long>(local_sent),
                    static_cast<unsigned long long>(sort_drops));
      fail(text);
    }
    if (upstream_sent + upstream_dropped != upstream_accepted) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: %llu upstream singles in, %llu out, %llu dropped",
                    phase, static_cast<unsigned long long>(upstream_accepted),
                    static_cast<unsigned long long>(upstream_sent),
                    static_cast<unsigned long long>(upstream_dropped));
      fail(text);
    }
    if (heartbeats_counted != heartbeats) fail(std::string(phase) + ": heartbeat count differs");
  }

  Vtb_order top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t time_ = 0;
  uint64_t skew_ = 64 * kCycle;
  uint64_t max_lag_ = 40;
  uint64_t upstream_lag_ = 24;
  bool upstream_on_ = false;
  bool wmark_override_ = false;
  uint64_t wmark_value_ = 0;
  uint64_t stall_left_ = 0;
  double stall_rate_ = 0.002;
  int64_t offset_ = 0;
  uint64_t stale_left_ = 0;
  uint64_t hold_left_ = 0;
  int64_t stale_shift_ = 0;
  std::optional<uint64_t> first_beat_;
  std::optional<int64_t> first_heartbeat_;
  std::vector<uint64_t> sent_log_;
  uint64_t next_tag_ = 1;
  std::deque<Single> local_pending_;
  bool held_ = false;
  Single held_single_{};
  std::deque<uint64_t> upstream_queue_;
  std::deque<uint64_t> upstream_times_;
  uint64_t upstream_last_ = 0;
  bool upstream_any_ = false;
  bool held_beat_ = false;
  uint64_t held_data_ = 0;
  bool reference_ = false;
  uint64_t last_ = 0;
  std::map<Key, int> sent_;
  uint64_t local_accepted = 0, local_sent = 0, upstream_accepted = 0, upstream_sent = 0;
  uint64_t sort_drops = 0, full_cycles = 0, heartbeats = 0, heartbeats_counted = 0;
  uint64_t drops_late = 0, drops_backward = 0, drops_reference = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  Bench bench(seed);

  // local singles only, link back-pressure and stalls
  bench.top_.enable_i = 1;
  bench.run(4000, 0.3, 0.0, 0.9);
  bench.drain();
  bench.account("local");

  // a full buffer held below every single: the latest of 33 is dropped each time
  bench.wmark_override_ = true;
  bench.wmark_value_ = wrap(static_cast<int64_t>(bench.local_bound() - 4 * kCycle));
  uint64_t drops_before = bench.sort_drops;
  for (int i = 0; i < kSortDepth + 3; i++) bench.add_local(0, 0);
  for (int i = 0; i < 200; i++) bench.cycle(1.0);
  if (bench.sort_drops - drops_before != 3) fail("a full sort held below its singles did not drop 3");
  bench.drain();
  bench.account("overflow");

  // the cascade: upstream never starts, then starts, with traffic on both sides
  bench.top_.cascade_enable_i = 1;
  bench.run(200, 0.2, 0.0, 1.0);
  bench.upstream_on_ = true;
  bench.run(6000, 0.25, 0.2, 0.9);
  bench.upstream_on_ = false;
  bench.run(300, 0.2, 0.0, 0.9);
  bench.drain();
  bench.account("cascade");

  // heartbeats falling due behind a long stall with singles buffered
  bench.stall_left_ = 300;
  bench.run(300, 0.5, 0.0, 1.0);
  bench.drain();
  bench.account("stall");

  // a local head above W stays behind an upstream single between them, and a later local single
  // below that upstream single still goes first
  bench.stall_rate_ = 0.0;
  bench.wmark_override_ = true;
  const int64_t floor = static_cast<int64_t>(bench.now() - 20 * kCycle);
  bench.wmark_value_ = wrap(floor);
  size_t logged = bench.sent_log_.size();
  bench.add_local_at(wrap(floor + 100), 0);
  bench.run(3, 0.0, 0.0, 1.0);
  bench.add_upstream_at(wrap(floor + 50));
  bench.run(12, 0.0, 0.0, 1.0);
  if (bench.sent_log_.size() != logged) fail("a single passed an unreleased local head");
  bench.add_local_at(wrap(floor + 20), 0);
  bench.run(4, 0.0, 0.0, 1.0);
  bench.drain();
  bench.account("unreleased head");
  std::vector<uint64_t> merged(bench.sent_log_.begin() + static_cast<long>(logged),
                               bench.sent_log_.end());
  if (merged != std::vector<uint64_t>{wrap(floor + 20), wrap(floor + 50), wrap(floor + 100)})
    fail("singles around an unreleased local head out of order");

  // bridging heartbeats go on while the output drains after ENABLE falls
  bench.top_.cascade_enable_i = 0;
  bench.drain();
  uint64_t heartbeats_before = bench.heartbeats;
  uint64_t sent_before = bench.local_sent;
  bench.stall_left_ = 200;
  bench.run(100, 0.0, 0.0, 1.0);
  bench.add_local(2, 0);
  bench.run(50, 0.0, 0.0, 1.0);
  bench.set_enable(false);
  bench.run(50, 0.0, 0.0, 1.0);
  uint64_t heartbeats_stalled = bench.heartbeats;
  bench.run(300, 0.0, 0.0, 1.0);
  bench.account("drain after disable");
  if (bench.local_sent != sent_before + 1) fail("the single behind the stall was not sent");
  if (heartbeats_stalled != heartbeats_before || bench.heartbeats < heartbeats_before + 2)
    fail("no bridging heartbeat after the disable");

  // A time load backward or forward with ENABLE from 0 to 31 cycles later. The local watermark
  // stays in the old time base for 20 cycles and the floor is held for 32, as the top does. Two
  // singles reach the sort in reverse order while the watermark is stale.
  const uint64_t delays[] = {0, 1, 15, 31};
  for (int step = 0; step < 4; step++) {
    int64_t jump = step % 2 ? int64_t{1} << 40 : -5000000 * static_cast<int64_t>(kCycle);
    bench.drain();
    bench.watch_restart();
    bench.cycle(1.0);
    bench.time_ = wrap(static_cast<int64_t>(bench.time_) + jump);
    bench.stale_shift_ = -jump;
    bench.stale_left_ = 20;
    bench.hold_left_ = 32;
    uint64_t start = bench.cycle_;
    bench.run(delays[step], 0.0, 0.0, 1.0);
    bench.set_enable(true);
    bench.add_local(2, 3);
    bench.add_local(5, 5);
    for (int i = 0; i < 8; i++) bench.add_local(0, 24 + bench.pick(40));
    bench.run(100, 0.0, 0.0, 1.0);
    bench.expect_quiet_restart("time load", start);
    bench.set_enable(false);
  }
  bench.drain();
  bench.account("time load");

  // A lower TIME_OFFSET with a live upstream. Upstream singles wait out the hold, and A follows
  // single time, so no upstream single is late later on.
  bench.top_.cascade_enable_i = 1;
  bench.upstream_any_ = false;
  int64_t offset = -100 * static_cast<int64_t>(kCycle);
  bench.watch_restart();
  bench.offset_ = offset;
  bench.stale_shift_ = -offset;
  bench.stale_left_ = 12;
  bench.hold_left_ = 32;
  uint64_t start = bench.cycle_;
  bench.run(1, 0.0, 0.0, 1.0);
  bench.set_enable(true);
  bench.add_upstream_heartbeat();
  bench.add_upstream_at(bench.upstream_now());
  bench.add_local(30, 14);
  bench.add_local(32, 16);
  bench.upstream_on_ = true;
  bench.run(100, 0.0, 0.5, 1.0);
  bench.expect_quiet_restart("offset", start);
  uint64_t late_before = bench.drops_late;
  uint64_t upstream_before = bench.upstream_sent;
  bench.run(3000, 0.25, 0.2, 1.0);
  bench.upstream_on_ = false;
  bench.drain();
  bench.account("offset");
  if (bench.drops_late != late_before) fail("upstream singles late under a negative TIME_OFFSET");
  if (bench.upstream_sent < upstream_before + 300) fail("too few upstream singles sent");

  if (bench.full_cycles == 0) fail("the sort buffer never filled");
#if VM_COVERAGE
  if (const char* folder = std::getenv("FC_COVERAGE_DIR")) {
    const std::string name = std::string(folder) + "/order_" + std::to_string(seed) + ".dat";
    Verilated::threadContextp()->coveragep()->write(name.c_str());
  }
#endif
  std::printf(
      "PASS order seed %llu: %llu local and %llu upstream singles, %llu heartbeats, %llu sort "
      "drops, %llu full cycles, upstream drops %llu late %llu backward %llu no reference\n",
      static_cast<unsigned long long>(seed), static_cast<unsigned long long>(bench.local_sent),
      static_cast<unsigned long long>(bench.upstream_sent),
      static_cast<unsigned long long>(bench.heartbeats),
      static_cast<unsigned long long>(bench.sort_drops),
      static_cast<unsigned long long>(bench.full_cycles),
      static_cast<unsigned long long>(bench.drops_late),
      static_cast<unsigned long long>(bench.drops_backward),
      static_cast<unsigned long long>(bench.drops_reference));
  return 0;
}
