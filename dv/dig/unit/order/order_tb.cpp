#include "Vtb_order.h"
#include "verilated.h"

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <tuple>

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

  // local singles: a crossing lag of up to 40 cycles and a random delay before the sort sees them
  void add_local(uint64_t lag_cycles, uint64_t delay) {
    Single s;
    s.time = wrap(static_cast<int64_t>(time_ - lag_cycles * kCycle - pick(kCycle)));
    s.local = static_cast<unsigned>(pick(512));
    s.energy = static_cast<unsigned>(next_tag_++ & 0xFFF);
    s.release = cycle_ + delay;
    local_pending_.push_back(s);
  }

  // upstream beats follow the upstream digitizer's own clock, a fixed lag behind
  void add_upstream_single() {
    uint64_t now = upstream_now();
    uint64_t t = wrap(static_cast<int64_t>(now + pick(kCycle)));
    if (upstream_any_ && diff48(t, upstream_last_) < 0) t = upstream_last_;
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
    return wrap(static_cast<int64_t>(time_ - upstream_lag_ * kCycle));
  }

  // lowest time any local single not yet in the sort can have
  uint64_t local_bound() const {
    uint64_t bound = wrap(static_cast<int64_t>(time_ - (max_lag_ + 1) * kCycle));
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
    if (beat_taken) check_beat(beat);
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
      if (unit() < 0.002) stall_left_ = 20 + pick(120);
      cycle(ready_rate);
    }
  }

  void drain() {
    wmark_override_ = false;
    for (int i = 0; i < 3000; i++) cycle(1.0);
    if (held_ || !local_pending_.empty()) fail("local singles never entered the sort");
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

  if (bench.full_cycles == 0) fail("the sort buffer never filled");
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
