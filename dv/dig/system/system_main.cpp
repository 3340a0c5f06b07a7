#include <verilated.h>

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "Vfc_dig_system.h"
#include "fc_cdu_regs.h"
#include "fc_dig_regs.h"
#include "sipm.h"

double sc_time_stamp() { return 0; }

namespace {

[[noreturn]] void fail(const std::string& reason) { throw std::runtime_error(reason); }

constexpr int kChannels = 8;
constexpr int kLinks = 2;
constexpr int64_t kDigPeriodPs = 4000;
constexpr int64_t kCduPeriodPs = 2353;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kLowMask = (uint64_t{1} << 37) - 1;

constexpr int kApbTimeout = 64;

constexpr uint64_t kLoadTime = uint64_t{1} << 40;
constexpr double kRunNs = 200000;
constexpr unsigned kInspect = (FC_DIG_PULSE_RESET & FC_DIG_PULSE_INSPECT_MASK) >> FC_DIG_PULSE_INSPECT_SHIFT;

constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint32_t kRingSize = 64 * 1024;

std::string location;

void vl_stop_note(const char* filename, int line) {
  if (location.empty()) location = std::string(filename) + ":" + std::to_string(line);
}

int64_t diff48(uint64_t a, uint64_t b) { return static_cast<int64_t>((a - b) << 16) >> 16; }

// time of every beat as a Fuchu-CDU link extends it, with order and format checked
class LinkTimes {
 public:
  explicit LinkTimes(const char* name) : name_(name) {}

  uint64_t take(uint64_t data) {
    unsigned kind = static_cast<unsigned>(data >> 62);
    if (kind >= 2) fail(std::string(name_) + ": reserved beat kind");
    if (kind == 1) {
      uint64_t time = data & kTimeMask;
      if (reference_ && diff48(time, last_) < 0) fail(std::string(name_) + ": heartbeat below the last beat");
      reference_ = true;
      last_ = time;
      heartbeats++;
      return time;
    }
    if (!reference_) fail(std::string(name_) + ": single before the first heartbeat");
    int64_t step = static_cast<int64_t>(((data - last_) & kLowMask) << 27) >> 27;
    if (step < 0) fail(std::string(name_) + ": single below the last beat");
    last_ = (last_ + static_cast<uint64_t>(step)) & kTimeMask;
    singles++;
    return last_;
  }

  uint64_t singles = 0;
  uint64_t heartbeats = 0;

 private:
  const char* name_;
  bool reference_ = false;
  uint64_t last_ = 0;
};

using SingleKey = std::tuple<uint64_t, unsigned, unsigned, bool>;

SingleKey key_of(uint64_t time, uint64_t data) {
  return SingleKey{time, static_cast<unsigned>((data >> 37) & 0x7FF),
                   static_cast<unsigned>((data >> 48) & 0xFFF), ((data >> 61) & 1) != 0};
}

// Beats from the 250 MHz side reach the 425 MHz side two of its cycles later, as through a two-flop
// pointer synchronizer. The lane pauses now and then, so a full queue holds the digitizer back.
class ModuleLink {
 public:
  bool writable() const { return queue_.size() < depth; }
  void push(uint64_t data, int64_t now_ps) {
    queue_.push_back(Entry{data, now_ps + 2 * kCduPeriodPs});
    if (queue_.size() > peak) peak = queue_.size();
  }

  bool offer(int64_t now_ps, std::mt19937_64& rng) {
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    if (pause_ > 0) {
      pause_--;
      return false;
    }
    if (uniform(rng) < pause_rate) {
      pause_ = 8 + static_cast<int>(rng() % 41);
      pauses++;
      return false;
    }
    return !queue_.empty() && queue_.front().visible_ps <= now_ps && uniform(rng) < lane_rate;
  }
  uint64_t head() const { return queue_.front().data; }
  void pop() { queue_.pop_front(); }

  size_t depth = 4;
  double lane_rate = 0.85;
  double pause_rate = 0.01;
  size_t peak = 0;
  uint64_t pauses = 0;

 private:
  struct Entry {
    uint64_t data;
    int64_t visible_ps;
  };
  std::deque<Entry> queue_;
  int pause_ = 0;
};

struct Apb {
  bool sel = false;
  bool enable = false;
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  bool done = false;
  uint32_t rdata = 0;
  bool error = false;
};

void set_samples(VlWide<3>& port, const uint16_t* samples) {
  for (int word = 0; word < 3; word++) port[word] = 0;
  for (int channel = 0; channel < kChannels; channel++) {
    for (int bit = 0; bit < 12; bit++) {
      if ((samples[channel] >> bit) & 1) {
        int position = 12 * channel + bit;
        port[position / 32] |= 1u << (position % 32);
      }
    }
  }
}

class System {
 public:
  explicit System(uint64_t seed)
      : rng_(seed),
        first_(kChannels, seed * 2 + 1, sipm_settings()),
        second_(kChannels, seed * 2 + 2, sipm_settings()),
        chain_("chain"),
        module_("module link") {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->assertOn(false);
    top_ = std::make_unique<Vfc_dig_system>(context_.get(), "top");

    top_->clk_dig_i = 0;
    top_->clk_cdu_i = 0;
    top_->rst_dig_ni = 1;
    top_->rst_cdu_ni = 1;
    top_->eval();
    top_->rst_dig_ni = 0;
    top_->rst_cdu_ni = 0;
    top_->eval();
  }

  ~System() { top_->final(); }

  static sipm::Settings sipm_settings() { return sipm::Settings(); }

  sipm::Model& sipm(int which) { return which ? second_ : first_; }

  // one clock edge, whichever is due first
  void advance() {
    if (next_dig_ps_ <= next_cdu_ps_) {
      now_ps_ = next_dig_ps_;
      dig_edge();
      next_dig_ps_ += kDigPeriodPs;
    } else {
      now_ps_ = next_cdu_ps_;
      cdu_edge();
      next_cdu_ps_ += kCduPeriodPs;
    }
    if (context_->gotError()) fail("RTL assertion or $stop at " + location);
    if (dig_cycle + cdu_cycle == 64) context_->assertOn(true);
  }

  void dig_steps(uint64_t count) {
    uint64_t until = dig_cycle + count;
    while (dig_cycle < until) advance();
  }

  void cdu_steps(uint64_t count) {
    uint64_t until = cdu_cycle + count;
    while (cdu_cycle < until) advance();
  }

  void reset() {
    dig_reset = false;
    cdu_reset = false;
    dig_steps(8);
    cdu_steps(8);
    dig_reset = true;
    cdu_reset = true;
    dig_steps(4);
    cdu_steps(4);
  }

  uint32_t dig_access(int which, bool write, uint16_t addr, uint32_t data, bool refused = false) {
    Apb& port = dig_apb_[which];
    port = Apb{true, false, write, addr, write ? data : 0};
    dig_steps(1);
    port.enable = true;
    int waited = 0;
    do {
      dig_steps(1);
      if (++waited > kApbTimeout) fail("digitizer " + std::to_string(which) + ": no pready");
    } while (!port.done);
    Apb result = port;
    port = Apb{};
    if (result.error != refused) {
      char text[96];
      std::snprintf(text, sizeof text, "digitizer %d: %s of 0x%04x %s", which, write ? "write" : "read", addr,
                    refused ? "was not refused" : "ended with pslverr");
      fail(text);
    }
    return result.rdata;
  }
  void dig_write(int which, uint16_t addr, uint32_t data) { dig_access(which, true, addr, data); }
  uint32_t dig_read(int which, uint16_t addr) { return dig_access(which, false, addr, 0); }

  uint32_t cdu_access(bool write, uint16_t addr, uint32_t data) {
    cdu_apb_ = Apb{true, false, write, addr, write ? data : 0};
    cdu_steps(1);
    cdu_apb_.enable = true;
    int waited = 0;
    do {
      cdu_steps(1);
      if (++waited > kApbTimeout) fail("cdu: no pready");
    } while (!cdu_apb_.done);
    Apb result = cdu_apb_;
    cdu_apb_ = Apb{};
    if (result.error) {
      char text[80];
      std::snprintf(text, sizeof text, "cdu: %s of 0x%04x ended with pslverr", write ? "write" : "read", addr);
      fail(text);
    }
    return result.rdata;
  }
  void cdu_write(uint16_t addr, uint32_t data) { cdu_access(true, addr, data); }
  uint32_t cdu_read(uint16_t addr) { return cdu_access(false, addr, 0); }

  void pulse_sync() { sync_next_ = true; }
  uint32_t memory_writes() const { return top_->memory_writes_o; }

  uint64_t dig_cycle = 0;
  uint64_t cdu_cycle = 0;
  bool dig_reset = true;
  bool cdu_reset = true;

  ModuleLink link;
  std::multiset<SingleKey> upstream;
  std::vector<SingleKey> downstream;
  LinkTimes chain_;
  LinkTimes module_;
  uint64_t module_stall_cycles = 0;
  uint64_t cdu_singles = 0;

  // per digitizer cycle: cycles that may delay a single (link not ready, a beat taken on either
  // link), and the cycle each single left the module link
  std::vector<uint32_t> delays;
  std::vector<uint64_t> departures;
  uint64_t sync_cycle = 0;

 private:
  void dig_edge() {
    uint16_t samples[kChannels];
    first_.fill(dig_cycle, samples, kChannels);
    set_samples(top_->adc_first_i, samples);
    second_.fill(dig_cycle, samples, kChannels);
    set_samples(top_->adc_second_i, samples);

    bool sync = sync_next_;
    sync_next_ = false;
    top_->sync_i = sync;
    if (sync) sync_cycle = dig_cycle;
    top_->dig_psel_i = (dig_apb_[0].sel ? 1 : 0) | (dig_apb_[1].sel ? 2 : 0);
    const Apb& active = dig_apb_[1].sel ? dig_apb_[1] : dig_apb_[0];
    top_->dig_penable_i = active.enable;
    top_->dig_pwrite_i = active.write;
    top_->dig_paddr_i = active.addr;
    top_->dig_pwdata_i = active.wdata;
    top_->dig_pstrb_i = 0xF;
    bool ready = link.writable();
    top_->module_tready_i = ready;
    top_->rst_dig_ni = dig_reset;
    top_->clk_dig_i = 0;
    top_->eval();

    // sample before the edge
    for (int which = 0; which < 2; which++) {
      Apb& port = dig_apb_[which];
      port.done = port.sel && port.enable && ((top_->dig_pready_o >> which) & 1);
      if (port.done) {
        port.rdata = static_cast<uint32_t>(top_->dig_prdata_o >> (32 * which));
        port.error = (top_->dig_pslverr_o >> which) & 1;
      }
    }
    bool chain_beat = top_->chain_tvalid_o && top_->chain_tready_o;
    uint64_t chain_data = top_->chain_tdata_o;
    bool module_beat = top_->module_tvalid_o && ready;
    uint64_t module_data = top_->module_tdata_o;
    if (top_->module_tvalid_o && !ready) module_stall_cycles++;

    top_->clk_dig_i = 1;
    top_->eval();
    uint64_t cycle = dig_cycle++;
    delays.push_back((delays.empty() ? 0 : delays.back()) + !ready + chain_beat + module_beat);

    if (!dig_reset) return;
    if (chain_beat) {
      uint64_t time = chain_.take(chain_data);
      if ((chain_data >> 62) == 0) upstream.insert(key_of(time, chain_data));
    }
    if (module_beat) {
      uint64_t time = module_.take(module_data);
      if ((module_data >> 62) == 0) {
        downstream.push_back(key_of(time, module_data));
        departures.push_back(cycle);
      }
      link.push(module_data, now_ps_);
    }
  }

  void cdu_edge() {
    bool offered = link.offer(now_ps_, rng_);
    top_->link_tvalid_i = offered ? 1 : 0;
    top_->link_tdata_i[0] = 0;
    top_->link_tdata_i[1] = 0;
    top_->link_tdata_i[2] = 0;
    top_->link_tdata_i[3] = 0;
    if (offered) {
      top_->link_tdata_i[0] = static_cast<uint32_t>(link.head());
      top_->link_tdata_i[1] = static_cast<uint32_t>(link.head() >> 32);
    }

    top_->cdu_psel_i = cdu_apb_.sel;
    top_->cdu_penable_i = cdu_apb_.enable;
    top_->cdu_pwrite_i = cdu_apb_.write;
    top_->cdu_paddr_i = cdu_apb_.addr;
    top_->cdu_pwdata_i = cdu_apb_.wdata;
    top_->cdu_pstrb_i = 0xF;
    top_->rst_cdu_ni = cdu_reset;
    top_->clk_cdu_i = 0;
    top_->eval();

    // sample before the edge
    bool accepted = offered && (top_->link_tready_o & 1);
    cdu_apb_.done = cdu_apb_.sel && cdu_apb_.enable && top_->cdu_pready_o;
    if (cdu_apb_.done) {
      cdu_apb_.rdata = top_->cdu_prdata_o;
      cdu_apb_.error = top_->cdu_pslverr_o;
    }
    if (cdu_reset && top_->memory_read_o) fail("histogram read in a build without the histogrammer");

    top_->clk_cdu_i = 1;
    top_->eval();
    cdu_cycle++;

    if (!cdu_reset) return;
    if (accepted) {
      if ((link.head() >> 62) == 0) cdu_singles++;
      link.pop();
    }
  }

  std::mt19937_64 rng_;
  sipm::Model first_;
  sipm::Model second_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfc_dig_system> top_;
  int64_t now_ps_ = 0;
  int64_t next_dig_ps_ = kDigPeriodPs;
  int64_t next_cdu_ps_ = kCduPeriodPs;
  bool sync_next_ = false;
  Apb dig_apb_[2];
  Apb cdu_apb_;
};

}  // namespace

void vl_stop(const char* filename, int linenum, const char* hier) {
  (void)hier;
  Verilated::threadContextp()->gotError(true);
  Verilated::threadContextp()->gotFinish(true);
  vl_stop_note(filename, linenum);
}

namespace {

// every crystal of link 0 that the digitizers use: unit gain, full window, no offset
void load_calibration(System& system) {
  const uint64_t entry = (uint64_t{1} << (FC_CDU_CAL_GAIN_SHIFT + 12)) |
                         (uint64_t{0xFFF} << FC_CDU_CAL_ENERGY_UPPER_SHIFT);
  system.cdu_write(FC_CDU_TABLE_ADDR, FC_CDU_TABLE_ADDR_ACTIVE_MASK);
  for (int crystal = 0; crystal < 32; crystal++) {
    system.cdu_write(FC_CDU_TABLE_DATA_LO, static_cast<uint32_t>(entry));
    system.cdu_write(FC_CDU_TABLE_DATA_HI, static_cast<uint32_t>(entry >> 32));
  }
}

void configure_cdu(System& system) {
  system.cdu_write(FC_CDU_RING_BASE_LO, static_cast<uint32_t>(kRingBase));
  system.cdu_write(FC_CDU_RING_BASE_HI, static_cast<uint32_t>(kRingBase >> 32));
  system.cdu_write(FC_CDU_RING_SIZE, kRingSize);
  load_calibration(system);
  system.cdu_write(FC_CDU_LINK_ENABLE, FC_CDU_LINK_ENABLE_LINK(0));

  // the link runs 65 cycles after the write, and beats before that would be discarded
  system.cdu_steps(80);
}

unsigned crystal_of(int which, int channel) { return static_cast<unsigned>(16 * which + channel); }

// tracked baselines, reset pulse settings, one time load for both on a common sync
void configure_digitizers(System& system) {
  for (int which = 0; which < 2; which++) {
    for (int channel = 0; channel < kChannels; channel++) {
      system.dig_write(which, FC_DIG_BASELINE(channel), static_cast<uint32_t>(system.sipm(which).baseline(channel)));
      system.dig_write(which, FC_DIG_CHANNEL(channel),
                       FC_DIG_CHANNEL_ENABLE_MASK | crystal_of(which, channel) << FC_DIG_CHANNEL_CRYSTAL_SHIFT);
    }
    system.dig_write(which, FC_DIG_ENERGY, FC_DIG_ENERGY_RESET | 4u << FC_DIG_ENERGY_BASELINE_SHIFT_SHIFT);
    system.dig_write(which, FC_DIG_TIME_LOAD_LO, static_cast<uint32_t>(kLoadTime));
    system.dig_write(which, FC_DIG_TIME_LOAD_HI, static_cast<uint32_t>(kLoadTime >> 32));
    system.dig_write(which, FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
  }
  system.pulse_sync();
  system.dig_steps(2);
  for (int which = 0; which < 2; which++) {
    if (system.dig_read(which, FC_DIG_STATUS) & FC_DIG_STATUS_LOAD_ARMED_MASK) {
      fail("digitizer " + std::to_string(which) + " kept its time load armed after sync");
    }
  }
  uint32_t first = system.dig_read(0, FC_DIG_TIME_NOW_LO);
  uint32_t second = system.dig_read(1, FC_DIG_TIME_NOW_LO);
  if (second - first != 2 * FC_DIG_LSB_PER_CYCLE) fail("digitizers do not share one module time");

  // the watermarks need the pipeline's length to carry the loaded time before an enable
  system.dig_steps(32);
  system.dig_write(0, FC_DIG_CONTROL, FC_DIG_CONTROL_ENABLE_MASK);
  system.dig_write(1, FC_DIG_CONTROL, FC_DIG_CONTROL_ENABLE_MASK | FC_DIG_CONTROL_CASCADE_MASK);
}

struct DigCounts {
  std::vector<uint32_t> global;
  uint64_t sent = 0;
  uint64_t queue_losses = 0;
};

uint32_t cascade_drops(const DigCounts& counts) {
  return counts.global[FC_DIG_CNT_DROP_RESERVED] + counts.global[FC_DIG_CNT_DROP_NO_REFERENCE] +
         counts.global[FC_DIG_CNT_DROP_BACKWARD] + counts.global[FC_DIG_CNT_DROP_LATE];
}

DigCounts dig_counts(System& system, int which) {
  system.dig_write(which, FC_DIG_SNAPSHOT, FC_DIG_SNAPSHOT_START);
  int polls = 0;
  while (system.dig_read(which, FC_DIG_SNAPSHOT) & FC_DIG_SNAPSHOT_BUSY) {
    if (++polls > kChannels + 8) fail("digitizer snapshot still busy");
  }
  DigCounts counts;
  for (int i = 0; i < FC_DIG_NUM_COUNTERS; i++) counts.global.push_back(system.dig_read(which, FC_DIG_COUNT(i)));
  for (int channel = 0; channel < kChannels; channel++) {
    counts.sent += system.dig_read(which, FC_DIG_CHAN_COUNT(channel, FC_DIG_CHAN_CNT_SENT));
    counts.queue_losses += system.dig_read(which, FC_DIG_CHAN_COUNT(channel, FC_DIG_CHAN_CNT_QUEUE_LOSS));
  }
  return counts;
}

std::string run(uint64_t seed) {
  System system(seed);
  system.reset();

  configure_cdu(system);
  configure_digitizers(system);

  // correlated hits over each digitizer's channels at 1 M pulses/s per channel
  double start_ns = static_cast<double>(system.dig_cycle + 50) * sipm::kSampleNs;
  for (int which = 0; which < 2; which++) {
    sipm::Source source;
    for (int channel = 0; channel < kChannels; channel++) source.channels.push_back(channel);
    source.pulse_rate_hz = 1.0e6;
    source.start_ns = start_ns;
    source.stop_ns = start_ns + kRunNs;
    system.sipm(which).add_source(source);
  }
  system.dig_steps(static_cast<uint64_t>(kRunNs / sipm::kSampleNs) + 1000);

  system.cdu_write(FC_CDU_SNAPSHOT, 1);
  uint32_t accepted = system.cdu_read(FC_CDU_LINK_SINGLES(0));
  uint32_t lost = system.cdu_read(FC_CDU_LINK_LOSS(0));
  uint32_t merged = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_MERGED));
  uint32_t late = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_LATE));
  uint32_t order = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_OUT_OF_ORDER));
  uint32_t no_reference = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_NO_REFERENCE));
  uint32_t format = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_FORMAT));
  uint32_t bad = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_BAD_CRYSTAL));
  uint32_t discarded = system.cdu_read(FC_CDU_COUNT(FC_CDU_CNT_LINK_DISABLED));

  uint64_t sent = system.downstream.size();
  char text[512];
  std::snprintf(text, sizeof text,
                "sent %" PRIu64 " (upstream %zu), cdu accepted %u merged %u lost %u late %u out-of-order %u "
                "no-reference %u format %u bad-crystal %u discarded %u, module link stalled %" PRIu64
                " cycles, queue peak %zu, pauses %" PRIu64 ", list-mode writes %u",
                sent, system.upstream.size(), accepted, merged, lost, late, order, no_reference, format, bad,
                discarded, system.module_stall_cycles, system.link.peak, system.link.pauses, system.memory_writes());
  std::printf("%s\n", text);

  if (sent < 100) fail("too few singles sent to mean anything");
  if (system.cdu_singles != sent) fail("module link still holds singles at the end");
  if (accepted != sent) fail("cdu accepted count differs from the singles sent");
  if (lost || late || order || no_reference || format || bad || discarded) fail("cdu dropped beats of the link");
  if (merged != accepted) fail("cdu merge released a different count than it accepted");

  DigCounts first = dig_counts(system, 0);
  DigCounts second = dig_counts(system, 1);
  std::printf("first digitizer sent %" PRIu64 ", second sent %" PRIu64 " and took %u upstream singles, queue losses %" PRIu64
              " and %" PRIu64 ", sort drops %u and %u, cascade drops %u\n",
              first.sent, second.sent, second.global[FC_DIG_CNT_CASCADE_SINGLES], first.queue_losses,
              second.queue_losses, first.global[FC_DIG_CNT_SORT_DROP], second.global[FC_DIG_CNT_SORT_DROP],
              cascade_drops(second));
  if (first.sent != system.upstream.size()) fail("first digitizer's counters differ from its singles on the chain");
  if (second.global[FC_DIG_CNT_CASCADE_SINGLES] != system.upstream.size()) {
    fail("second digitizer counted a different number of upstream singles");
  }
  if (cascade_drops(second)) fail("second digitizer dropped upstream beats");
  if (first.sent + second.sent != sent) fail("singles on the module link differ from the singles the digitizers sent");

  std::multiset<SingleKey> remaining = system.upstream;
  for (const SingleKey& key : system.downstream) {
    auto found = remaining.find(key);
    if (found != remaining.end()) remaining.erase(found);
  }
  if (!remaining.empty()) fail(std::to_string(remaining.size()) + " upstream singles missing downstream");

  // every single on the second digitizer's link against the chain bound from its crossing sample,
  // with the identity table and no offset, one cycle added for every cycle that may hold it back
  const uint64_t bound = kInspect + 33 + 16;
  uint64_t worst[2] = {0, 0};
  int64_t worst_margin = INT64_MIN;
  const uint64_t first_cycle_time = (kLoadTime - 256 * (system.sync_cycle + 1)) & kTimeMask;
  for (size_t i = 0; i < system.downstream.size(); i++) {
    uint64_t time = std::get<0>(system.downstream[i]);
    int origin = std::get<1>(system.downstream[i]) < crystal_of(1, 0) ? 0 : 1;
    uint64_t crossing = (((time & ~uint64_t{0xFF}) - first_cycle_time) & kTimeMask) / 256 + 1;
    uint64_t departure = system.departures[i];
    if (departure < crossing) fail("single on the module link before its crossing sample");
    uint64_t latency = departure - crossing;
    uint64_t allowed = bound + system.delays[departure - 1] - system.delays[crossing - 1];
    worst[origin] = std::max(worst[origin], latency);
    worst_margin = std::max(worst_margin, static_cast<int64_t>(latency) - static_cast<int64_t>(allowed));
  }
  std::printf("latency from the crossing sample to the module link: largest %" PRIu64 " cycles for the first "
              "digitizer's singles and %" PRIu64 " for the second's, bound I + 49 = %" PRIu64
              " before held cycles, worst margin %" PRId64 " cycles\n",
              worst[0], worst[1], bound, worst_margin);
  if (worst_margin > 0) fail("a single left the module link later than the chain bound");
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  try {
    run(seed);
    std::printf("PASS system %" PRIu64 "\n", seed);
    return 0;
  } catch (const std::exception& error) {
    std::printf("FAIL system %" PRIu64 ": %s\n", seed, error.what());
    return 1;
  }
}
