#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfc_merge.h"
#include "verilated.h"

#ifndef NUM_LINKS
#define NUM_LINKS 4
#endif

namespace {

constexpr int kLinks = NUM_LINKS;
constexpr int kTimeBits = 48;
constexpr uint64_t kTimeMask = (uint64_t{1} << kTimeBits) - 1;
constexpr int kSingleBits = 76;
constexpr int kWmarkBits = 49;
constexpr uint64_t kStallAdvance = 150;
constexpr uint64_t kCycleTime = 150;
constexpr int kJoinCycles = 32;

int log2_links() {
  int levels = 0;
  while ((1 << levels) < kLinks) levels++;
  return levels;
}

// M follows the new P values of input cycle z in cycle z + log2(NumLinks) + 3
const int kLatestLag = log2_links() + 3;

// modulo 2^48 order
bool before(uint64_t a, uint64_t b) { return ((a - b) & kTimeMask) >> (kTimeBits - 1); }
uint64_t later(uint64_t a, uint64_t b) { return before(a, b) ? b : a; }

// bit access on verilated ports, scalar or wide
template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const T bit = T{1} << (lsb + i);
    port = ((value >> i) & 1) ? (port | bit) : (port & ~bit);
  }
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
uint64_t get_bits(const T& port, int lsb, int width) {
  return (static_cast<uint64_t>(port) >> lsb) & ((width == 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1));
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

struct Wmark {
  bool valid = false;
  uint64_t value = 0;
};

// raw_single_t fields carry the link and a sequence number
struct Single {
  uint64_t time = 0;
  int link = 0;
  uint32_t sequence = 0;
};

template <typename T>
void put_single(T& port, int index, const Single& single) {
  const int base = index * kSingleBits;
  put_bits(port, base + 0, 1, (single.sequence >> 22) & 1);
  put_bits(port, base + 1, 12, (single.sequence >> 10) & 0xfff);
  put_bits(port, base + 13, 15, (static_cast<uint64_t>(single.link) << 10) | (single.sequence & 0x3ff));
  put_bits(port, base + 28, 48, single.time);
}

template <typename T>
Single get_single(const T& port) {
  Single single;
  single.time = get_bits(port, 28, 48);
  const uint64_t crystal = get_bits(port, 13, 15);
  single.link = static_cast<int>(crystal >> 10);
  single.sequence = static_cast<uint32_t>((crystal & 0x3ff) | (get_bits(port, 1, 12) << 10) |
                                          (get_bits(port, 0, 1) << 22));
  return single;
}

template <typename T>
void put_wmark(T& port, int index, const Wmark& wmark) {
  put_bits(port, index * kWmarkBits, 48, wmark.value);
  put_bits(port, index * kWmarkBits + 48, 1, wmark.valid ? 1 : 0);
}

template <typename T>
Wmark get_wmark(const T& port) {
  Wmark wmark;
  wmark.value = get_bits(port, 0, 48);
  wmark.valid = get_bits(port, 48, 1) != 0;
  return wmark;
}

enum class LeafState { Off, Join, Run };

// one link as the merge sees it
struct Leaf {
  LeafState state = LeafState::Off;
  int join_count = 0;
  uint64_t skew = 0;
  double rate = 0.0;
  bool silent = false;
  bool toggles = false;
  int capacity = 8;
  bool reference = false;
  uint64_t previous = 0;
  bool delivered = false;
  Wmark floor;
  Wmark offer;
  uint64_t next_time = 0;
  uint32_t next_sequence = 0;
  std::deque<Single> fifo;
  std::deque<Single> handed;
  bool arrival = false;
  bool blocked = false;
  bool backlogged = false;
  int heartbeat_wait = 0;
};

struct Config {
  uint32_t seed = 1;
  uint64_t cycles = 100000;
  uint64_t skew_bound = 20000;
  uint64_t start_time = 0;
  bool saturate = false;
  uint64_t reset_at = 0;
};

class Bench {
 public:
  explicit Bench(const Config& config)
      : config_(config), random_(config.seed), context_(new VerilatedContext), dut_(new Vfc_merge(context_.get())) {
    leaves_.resize(kLinks);
    now_ = config.start_time;
    for (int link = 0; link < kLinks; link++) {
      Leaf& leaf = leaves_[link];
      leaf.skew = uniform(0, config.skew_bound) & ~uint64_t{63};
      leaf.rate = uniform_real(0.05, 1.0) * 0.8 / kLinks;
      leaf.capacity = static_cast<int>(uniform(2, 40));
      // a few links stay out, a few come and go
      const uint64_t role = uniform(0, 9);
      leaf.toggles = role == 0;
      leaf.state = (role == 1 && kLinks > 2) ? LeafState::Off : LeafState::Join;
      // every link joined and busy, and the output always ready
      if (config.saturate) {
        leaf.rate = 2.0 / kLinks;
        leaf.capacity = 128;
        leaf.toggles = false;
        leaf.state = LeafState::Join;
      }
      leaf.next_time = module_time(leaf);
    }
  }

  int run() {
    reset();
    uint64_t cycle = 0;
    for (; cycle < config_.cycles; cycle++) {
      if (config_.reset_at != 0 && cycle == config_.reset_at) reset_in_traffic();
      step(cycle, true);
      if (failures_ > 10) break;
    }
    // drain with heartbeats only
    uint64_t drain = 0;
    while (failures_ <= 10 && outstanding() > 0 && drain < 40000) {
      step(cycle + drain, false);
      drain++;
    }
    if (outstanding() > 0) {
      fail("drain", "%zu singles never left the merge", outstanding());
    }
    if (config_.saturate) {
      std::printf("seed %u links %d: %" PRIu64 " singles out in %" PRIu64 " saturated cycles\n", config_.seed, kLinks,
                  out_measured_, config_.cycles);
    }
    if (config_.saturate && out_measured_ < config_.cycles * 98 / 100) {
      fail("rate", "%" PRIu64 " singles out in %" PRIu64 " saturated cycles", out_measured_, config_.cycles);
    }
    std::printf("seed %u links %d: %" PRIu64 " cycles, %" PRIu64 " singles in, %" PRIu64
                " out, %" PRIu64 " late, %" PRIu64 " flushed, %" PRIu64 " lost to reset, %" PRIu64
                " stall cycles, %d failures\n",
                config_.seed, kLinks, cycle + drain, handed_total_, out_total_, late_total_, flushed_total_,
                reset_lost_, stall_total_, failures_);
    dut_->final();
    return failures_ == 0 ? 0 : 1;
  }

 private:
  uint64_t uniform(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(random_);
  }
  double uniform_real(double low, double high) { return std::uniform_real_distribution<double>(low, high)(random_); }
  bool chance(double probability) { return uniform_real(0.0, 1.0) < probability; }

  uint64_t module_time(const Leaf& leaf) const { return (now_ - leaf.skew) & kTimeMask; }

  size_t outstanding() const {
    size_t count = 0;
    for (const Leaf& leaf : leaves_) count += leaf.handed.size() + leaf.fifo.size();
    return count;
  }

  template <typename... Args>
  void fail(const char* check, const char* format, Args... args) {
    failures_++;
    std::printf("FAIL seed %u cycle %" PRIu64 " %s: ", config_.seed, cycle_, check);
    std::printf(format, args...);
    std::printf("\n");
  }

  void reset() {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    drive(false);
    dut_->eval();
    for (int i = 0; i < 4; i++) {
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
    restart_latest();
  }

  // the pipeline to M holds nothing valid after reset
  void restart_latest() {
    predicted_.assign(static_cast<size_t>(kLatestLag), Wmark{});
    model_latest_ = Wmark{};
    stall_before_ = false;
  }

  // M from the inputs of this cycle, with the stall of the cycle before
  void predict_latest() {
    Wmark peak;
    bool any_arrival = false;
    bool any_blocked = false;
    for (int link = 0; link < kLinks; link++) {
      const Wmark last = get_last_arrival(link);
      if (last.valid && (!peak.valid || before(peak.value, last.value))) peak = last;
      any_arrival |= get_bits(dut_->arrival_i, link, 1) != 0;
      any_blocked |= get_bits(dut_->blocked_i, link, 1) != 0;
    }
    if (!model_latest_.valid) {
      model_latest_ = peak;
    } else {
      if (stall_before_) model_latest_.value = (model_latest_.value + kStallAdvance) & kTimeMask;
      if (peak.valid && before(model_latest_.value, peak.value)) model_latest_.value = peak.value;
    }
    stall_before_ = !any_arrival && any_blocked;
    predicted_.push_back(model_latest_);
  }

  Wmark get_last_arrival(int link) const {
    Wmark wmark;
    wmark.value = get_bits(dut_->last_arrival_i, link * kWmarkBits, 48);
    wmark.valid = get_bits(dut_->last_arrival_i, link * kWmarkBits + 48, 1) != 0;
    return wmark;
  }

  // everything inside the merge is abandoned, and link 0 offers a head in the first cycle after
  void reset_in_traffic() {
    for (Leaf& leaf : leaves_) {
      reset_lost_ += leaf.fifo.size() + leaf.handed.size();
      leaf.fifo.clear();
      leaf.handed.clear();
      leaf.reference = false;
      leaf.delivered = false;
      leaf.floor = Wmark{};
      leaf.offer = Wmark{};
      leaf.silent = false;
      leaf.arrival = false;
      leaf.blocked = false;
      leaf.backlogged = false;
      if (leaf.state != LeafState::Off) leaf.state = LeafState::Run;
    }
    dut_->rst_ni = 0;
    drive(true);
    dut_->eval();
    for (int i = 0; i < 3; i++) {
      dut_->clk_i = 1;
      dut_->eval();
      if (dut_->out_valid_o || get_wmark(dut_->out_wmark_o).valid || get_wmark(dut_->latest_o).valid) {
        fail("reset", "output, watermark or M valid in reset");
      }
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    out_wmark_ = Wmark{};
    last_out_ = Wmark{};
    latest_ = Wmark{};
    restart_latest();
    Leaf& first = leaves_[0];
    first.state = LeafState::Run;
    first.reference = true;
    first.previous = module_time(first);
    first.next_time = first.previous;
    arrive_single(first, 0);
  }

  void drive(bool out_ready) {
    dut_->joined_i = 0;
    dut_->blocked_i = 0;
    dut_->arrival_i = 0;
    dut_->leaf_valid_i = 0;
    for (int link = 0; link < kLinks; link++) {
      const Leaf& leaf = leaves_[link];
      const bool joined = leaf.state != LeafState::Off;
      put_bits(dut_->joined_i, link, 1, joined);
      put_bits(dut_->blocked_i, link, 1, joined && leaf.blocked);
      put_bits(dut_->arrival_i, link, 1, joined && leaf.arrival);
      Wmark last;
      last.valid = joined && leaf.delivered;
      last.value = leaf.previous;
      put_wmark(dut_->last_arrival_i, link, last);
      const bool head = leaf.state == LeafState::Run && !leaf.fifo.empty();
      put_bits(dut_->leaf_valid_i, link, 1, head);
      put_single(dut_->leaf_i, link, head ? leaf.fifo.front() : Single{});
      Wmark bound;
      if (head) {
        bound.valid = true;
        bound.value = leaf.fifo.front().time;
      } else if (joined) {
        bound = leaf.offer;
      }
      put_wmark(dut_->leaf_wmark_i, link, bound);
    }
    dut_->out_ready_i = out_ready;
  }

  bool output_ready() {
    // long back-pressure spells fill every fifo and exercise the stall advance
    if (config_.saturate) return true;
    if (hold_ > 0) {
      hold_--;
      return false;
    }
    if (chance(0.0005)) hold_ = static_cast<int>(uniform(100, 600));
    return chance(0.7);
  }

  void step(uint64_t cycle, bool generate) {
    cycle_ = cycle;
    generating_ = generate;
    drive(generate ? output_ready() : chance(0.8));
    dut_->clk_i = 0;
    dut_->eval();
    check_outputs();
    predict_latest();
    dut_->clk_i = 1;
    dut_->eval();
    now_ = (now_ + kCycleTime) & kTimeMask;
    advance_leaves(generate);
  }

  void check_outputs() {
    const Wmark wmark = get_wmark(dut_->out_wmark_o);
    const Wmark latest = get_wmark(dut_->latest_o);

    // output watermark
    if (out_wmark_.valid && (!wmark.valid || before(wmark.value, out_wmark_.value))) {
      fail("wmark_monotone", "watermark fell from %" PRIx64 " to %" PRIx64, out_wmark_.value, wmark.value);
    }
    if (wmark.valid) out_wmark_ = wmark;

    // merged stream
    if (dut_->out_valid_o && dut_->out_ready_i) {
      const Single single = get_single(dut_->out_o);
      out_total_++;
      if (generating_) out_measured_++;
      if (last_out_.valid && before(single.time, last_out_.value)) {
        fail("order", "%" PRIx64 " after %" PRIx64, single.time, last_out_.value);
      }
      if (out_wmark_.valid && before(single.time, out_wmark_.value)) {
        fail("wmark_bound", "%" PRIx64 " below watermark %" PRIx64, single.time, out_wmark_.value);
      }
      last_out_.valid = true;
      last_out_.value = single.time;
      if (single.link >= kLinks || leaves_[single.link].handed.empty()) {
        fail("duplicate", "unexpected single link %d sequence %u", single.link, single.sequence);
      } else {
        const Single expected = leaves_[single.link].handed.front();
        leaves_[single.link].handed.pop_front();
        if (expected.sequence != single.sequence || expected.time != single.time) {
          fail("lost", "link %d gave sequence %u time %" PRIx64 ", expected %u time %" PRIx64, single.link,
               single.sequence, single.time, expected.sequence, expected.time);
        }
      }
    }

    // latest arrival
    if (latest_.valid && (!latest.valid || before(latest.value, latest_.value))) {
      fail("latest_monotone", "M fell from %" PRIx64 " to %" PRIx64, latest_.value, latest.value);
    }
    const Wmark expected = predicted_.front();
    predicted_.pop_front();
    if (expected.valid != latest.valid || (expected.valid && expected.value != latest.value)) {
      fail("latest", "M %d %" PRIx64 ", expected %d %" PRIx64, latest.valid, latest.value, expected.valid,
           expected.value);
    }
    latest_ = latest;

    // handshakes at the leaves
    for (int link = 0; link < kLinks; link++) {
      Leaf& leaf = leaves_[link];
      const bool ready = get_bits(dut_->leaf_ready_o, link, 1) != 0;
      const bool valid = leaf.state == LeafState::Run && !leaf.fifo.empty();
      if (ready && !valid) {
        fail("ready", "link %d ready without a head", link);
      }
      if (ready && valid) {
        leaf.handed.push_back(leaf.fifo.front());
        leaf.fifo.pop_front();
        handed_total_++;
      }
    }
  }

  void advance_leaves(bool generate) {
    // stall condition as the merge sees it this cycle
    bool any_arrival = false;
    bool any_blocked = false;
    for (const Leaf& leaf : leaves_) {
      if (leaf.state == LeafState::Off) continue;
      any_arrival |= leaf.arrival;
      any_blocked |= leaf.blocked;
    }
    const bool stall = !any_arrival && any_blocked;
    stall_total_ += stall ? 1 : 0;

    for (int link = 0; link < kLinks; link++) {
      Leaf& leaf = leaves_[link];
      leaf.arrival = false;
      leaf.blocked = false;
      leaf.delivered = false;
      const uint64_t now = module_time(leaf);

      // enable and disable
      if (generate && leaf.toggles && chance(0.0008)) {
        if (leaf.state == LeafState::Off) {
          leaf.state = LeafState::Join;
          leaf.join_count = 0;
        } else {
          flushed_total_ += leaf.fifo.size();
          leaf.fifo.clear();
          leaf.state = LeafState::Off;
          leaf.reference = false;
          leaf.floor = Wmark{};
          leaf.offer = Wmark{};
        }
      }
      if (leaf.state == LeafState::Off) {
        leaf.next_time = later(leaf.next_time, now);
        continue;
      }
      if (leaf.state == LeafState::Join) {
        leaf.floor = latest_;
        leaf.offer = latest_;
        leaf.reference = false;
        if (++leaf.join_count >= kJoinCycles) leaf.state = LeafState::Run;
        leaf.next_time = later(leaf.next_time, now);
        continue;
      }

      // floor raised from M - S unless backlogged, offer moved only while nothing is stored
      if (latest_.valid && !leaf.backlogged) {
        const uint64_t back = (latest_.value - config_.skew_bound) & kTimeMask;
        if (!leaf.floor.valid || before(leaf.floor.value, back)) leaf.floor = Wmark{true, back};
      }
      if (leaf.fifo.empty()) {
        Wmark candidate = leaf.floor;
        if (leaf.reference && (!candidate.valid || before(candidate.value, leaf.previous))) {
          candidate = Wmark{true, leaf.previous};
        }
        if (candidate.valid && (!leaf.offer.valid || before(leaf.offer.value, candidate.value))) {
          leaf.offer = candidate;
        }
      }

      // silent spells without any beat
      if (generate && !config_.saturate && chance(leaf.silent ? 0.001 : 0.0001)) leaf.silent = !leaf.silent;
      if (!generate) leaf.silent = false;
      if (leaf.silent) {
        leaf.backlogged = false;
        continue;
      }

      const bool room = static_cast<int>(leaf.fifo.size()) < leaf.capacity;
      const bool due = generate && !before(now, leaf.next_time);
      if (due) {
        if (!room) {
          leaf.blocked = true;
        } else {
          arrive_single(leaf, link);
        }
      } else if (++leaf.heartbeat_wait >= 4 || !leaf.reference) {
        // heartbeat at the module time, never behind a pending single
        leaf.heartbeat_wait = 0;
        if (!room && !leaf.fifo.empty() && generate) {
          leaf.blocked = true;
        } else {
          leaf.arrival = true;
          if (!leaf.reference || !before(now, leaf.previous)) {
            leaf.previous = now;
            leaf.delivered = true;
          }
          leaf.reference = true;
          if (!generate) leaf.next_time = later(leaf.next_time, now);
        }
      }

      // a backlog lasts while tvalid stays high
      const bool tvalid = leaf.blocked || leaf.arrival;
      leaf.backlogged = tvalid && (leaf.blocked || leaf.backlogged);
    }
  }

  void arrive_single(Leaf& leaf, int link) {
    leaf.arrival = true;
    Single single;
    single.time = leaf.next_time;
    single.link = link;
    single.sequence = leaf.next_sequence++ & 0x7fffff;
    // coarse steps give equal times across links
    const uint64_t gap = static_cast<uint64_t>(-std::log(uniform_real(1e-9, 1.0)) / leaf.rate * kCycleTime);
    leaf.next_time = (leaf.next_time + (gap & ~uint64_t{63})) & kTimeMask;
    if (!leaf.reference) return;
    if (before(single.time, leaf.previous)) return;
    leaf.previous = single.time;
    leaf.delivered = true;
    if (leaf.floor.valid && before(single.time, leaf.floor.value)) {
      late_total_++;
      return;
    }
    leaf.fifo.push_back(single);
  }

  Config config_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfc_merge> dut_;
  std::vector<Leaf> leaves_;
  uint64_t now_ = 0;
  uint64_t cycle_ = 0;
  int hold_ = 0;
  int failures_ = 0;
  Wmark out_wmark_;
  Wmark last_out_;
  Wmark latest_;
  std::deque<Wmark> predicted_;
  Wmark model_latest_;
  bool stall_before_ = false;
  uint64_t handed_total_ = 0;
  uint64_t out_total_ = 0;
  uint64_t out_measured_ = 0;
  uint64_t reset_lost_ = 0;
  bool generating_ = false;
  uint64_t late_total_ = 0;
  uint64_t flushed_total_ = 0;
  uint64_t stall_total_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Config config;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) config.seed = static_cast<uint32_t>(std::stoul(arg.substr(7)));
    if (arg.rfind("--cycles=", 0) == 0) config.cycles = std::stoull(arg.substr(9));
    if (arg == "--saturate") config.saturate = true;
    if (arg.rfind("--reset-at=", 0) == 0) config.reset_at = std::stoull(arg.substr(11));
    if (arg.rfind("--start=", 0) == 0) config.start_time = std::stoull(arg.substr(8), nullptr, 0) & kTimeMask;
  }
  Bench bench(config);
  return bench.run();
}
