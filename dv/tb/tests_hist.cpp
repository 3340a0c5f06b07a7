#include <algorithm>
#include <cmath>
#include <deque>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vfc_cdu.h"
#include "bench.h"
#include "tests.h"

namespace {

constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;
constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr uint64_t kBufferA = 0x0100000000ull;
constexpr uint64_t kBufferB = 0x0140000000ull;
constexpr uint64_t kDelayedA = 0x0180000000ull;
constexpr uint64_t kDelayedB = 0x01C0000000ull;
constexpr uint64_t kRegion = 0x40000000ull;
constexpr uint64_t kLineMask = ~uint64_t{31};
constexpr uint64_t kAddrMask = (uint64_t{1} << 40) - 1;
constexpr uint8_t kSlverr = 2;
constexpr uint8_t kDecerr = 3;
constexpr uint8_t kHistWriteId = 0x21;
constexpr int64_t kFullSkew = 1900 * kNs;
constexpr uint32_t kControlHist = 0xC00;
constexpr uint32_t kControlList = 0x300;

uint32_t local_index(int ring, int offset) { return static_cast<uint32_t>(ring << 4 | offset); }

uint32_t spread_mask(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
}

std::vector<int> links_of(uint32_t mask) {
  std::vector<int> out;
  for (int i = 0; i < kMaxLinks; i++) {
    if ((mask >> i) & 1) out.push_back(i);
  }
  return out;
}

// 16 TOF bins of 25 LSB, one cache line per (plane, view, radial)
fc::Bank hist_bank(uint64_t prompt_base, uint64_t delayed_base) {
  fc::Bank bank;
  bank.control = kControlList | kControlHist | fc::kTakeAll;
  bank.radial = 256;
  bank.tof_bins = 16;
  bank.tof_half = 200;
  bank.tof_recip = 65536 / 25;
  bank.hist_prompt_base = prompt_base;
  bank.hist_delayed_base = delayed_base;
  bank.stride_radial = 16;
  bank.stride_view = 512 * 16;
  bank.stride_plane = 256 * 512 * 16;
  return bank;
}

// strides and TOF binning drawn at random, with indexes that stay inside one region and bases
// whose bit 0 the block ignores
fc::Bank random_bank(std::mt19937_64& rng, uint64_t prompt_base, uint64_t delayed_base) {
  auto draw = [&rng](uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng);
  };
  fc::Bank bank = hist_bank(prompt_base + draw(0, 400), delayed_base + draw(0, 400));
  bank.tof_bins = draw(1, 32);
  uint32_t width = draw(16, 90);
  bank.tof_recip = 65536 / width;
  bank.tof_half = std::min<uint32_t>(4095, bank.tof_bins * width / 2 + draw(0, 40));
  bank.stride_radial = draw(1, 64);
  bank.stride_view = draw(1, 20000);
  bank.stride_plane = draw(1, 400000);
  return bank;
}

void sort_by_raw(std::vector<ScanSingle>& singles) {
  std::stable_sort(singles.begin(), singles.end(), [](const ScanSingle& a, const ScanSingle& b) {
    return a.raw_time < b.raw_time;
  });
}

void shift_times(std::vector<ScanSingle>& singles, int64_t offset) {
  for (auto& single : singles) {
    single.raw_time += offset;
    single.true_time += offset;
  }
}

void set_time(Bench& bench, int64_t module_time) {
  bench.h.time_base = module_time - cycles_to_lsb(static_cast<int64_t>(bench.h.cycle));
}

void configure(Bench& bench, const fc::Bank& bank, const std::vector<ScanSingle>& singles,
               uint32_t flush = 64) {
  bench.set_globals(128000, flush, 43);
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
}

ScanConfig scan_config(double rate, double duration_us, uint32_t mask) {
  ScanConfig config;
  config.rate_mcps = rate;
  config.duration_us = duration_us;
  config.link_mask = mask;
  Source point;
  point.x0 = 4;
  point.y0 = -6;
  point.z0 = 2;
  point.weight = 2;
  config.sources.push_back(point);
  Source line;
  line.line = true;
  line.x0 = -12;
  line.y0 = -8;
  line.z0 = -5;
  line.x1 = 14;
  line.y1 = 10;
  line.z1 = 5;
  config.sources.push_back(line);
  return config;
}

// one prompt pair with calibrated times t and t + dt
struct CrystalPair {
  int link_a;
  uint32_t local_a;
  int link_b;
  uint32_t local_b;
};

void add_pair(ScanGenerator& generator, std::vector<ScanSingle>& out, const CrystalPair& pair,
              int64_t t, int64_t dt) {
  out.push_back(generator.make_single(pair.link_a, pair.local_a, t, 511));
  out.push_back(generator.make_single(pair.link_b, pair.local_b, t + dt, 505));
}

CrystalPair random_pair(std::mt19937_64& rng, const std::vector<int>& links) {
  std::uniform_int_distribution<size_t> pick(0, links.size() - 1);
  std::uniform_int_distribution<int> ring(0, 63);
  std::uniform_int_distribution<int> offset(0, 15);
  size_t a = pick(rng);
  size_t b = pick(rng);
  while (b == a) b = pick(rng);
  return {links[a], local_index(ring(rng), offset(rng)), links[b],
          local_index(ring(rng), offset(rng))};
}

// pairs of random crystals on a jittered grid, so that no two pairs share a window
std::vector<ScanSingle> random_pairs(ScanGenerator& generator, uint32_t mask, double rate_mhz,
                                     double duration_us) {
  auto& rng = generator.rng();
  std::vector<int> links = links_of(mask);
  const double spacing_ns = 1000.0 / rate_mhz;
  std::uniform_real_distribution<double> jitter(-0.3 * spacing_ns, 0.3 * spacing_ns);
  std::uniform_int_distribution<int64_t> dt(-190, 190);
  std::vector<ScanSingle> singles;
  const int count = static_cast<int>(duration_us * rate_mhz);
  for (int i = 0; i < count; i++) {
    double t_ns = (i + 0.5) * spacing_ns + jitter(rng);
    add_pair(generator, singles, random_pair(rng, links), std::llround(t_ns * kNs), dt(rng));
  }
  sort_by_raw(singles);
  return singles;
}

// a model fed in plain time order, used only to find which counters the stimulus reaches
struct TrialSwitch {
  uint64_t time;
  fc::Bank bank;
};

std::map<uint64_t, uint16_t> trial_hist(Bench& bench, const std::vector<ScanSingle>& singles,
                                        const fc::Bank& bank, uint32_t mask,
                                        const std::vector<TrialSwitch>& switches = {}) {
  fc::Global global;
  global.link_enable = mask;
  fc::Model trial(global);
  trial.set_bank(fc::kActive, bank);
  for (const auto& [crystal, entry] : bench.generator.table_for(singles)) {
    trial.set_table(fc::kActive, crystal, entry);
  }
  TrialHeartbeats heartbeats(trial);
  for (int link = 0; link < kMaxLinks; link++) {
    if ((mask >> link) & 1) heartbeats.send(link, singles.front().raw_time - kUs);
  }
  size_t next_switch = 0;
  for (const auto& single : singles) {
    // the trial arms each switch once the previous one has fired
    bool previous_fired =
        next_switch == 0 ||
        single.raw_time >= static_cast<int64_t>(switches[next_switch - 1].time);
    if (next_switch < switches.size() && previous_fired) {
      trial.set_bank(fc::kShadow, switches[next_switch].bank);
      trial.arm_switch(switches[next_switch].time & kTimeMask, false, true, false, 0);
      next_switch++;
    }
    heartbeats.send(single.link, single.raw_time);
    trial.beat(single.link, encode_single(single));
  }
  for (int link = 0; link < kMaxLinks; link++) {
    if ((mask >> link) & 1) heartbeats.send(link, singles.back().raw_time + 3 * kUs);
  }
  trial.finish();
  return trial.hist();
}

// expected counters of one epoch, each counter starting from its initial value
std::map<uint64_t, uint16_t> epoch_hist(const fc::Model& model, unsigned epoch,
                                        const std::map<uint64_t, uint16_t>& initial = {}) {
  std::map<uint64_t, uint16_t> counts;
  for (size_t index : model.event_order()) {
    const fc::Event& event = model.events()[index];
    if (event.reject != fc::Reject::kNone || !event.to_hist || event.epoch != epoch) continue;
    auto found = counts.find(event.hist_addr);
    if (found == counts.end()) {
      auto start = initial.find(event.hist_addr);
      found = counts.emplace(event.hist_addr, start == initial.end() ? 0 : start->second).first;
    }
    if (found->second != 0xFFFF) found->second++;
  }
  return counts;
}

size_t accepted_events(const fc::Model& model, unsigned epoch, bool delayed) {
  size_t count = 0;
  for (const fc::Event& event : model.events()) {
    count += event.reject == fc::Reject::kNone && event.to_hist && event.epoch == epoch &&
             event.delayed == delayed;
  }
  return count;
}

// counters held in a copy of memory lines. A buffer may wrap at the top of the address space.
using LineImage = std::map<uint64_t, Line>;

bool inside(uint64_t addr, uint64_t base, uint64_t size) {
  return ((addr - base) & kAddrMask) < size;
}

LineImage capture(const AxiMemory& memory, uint64_t base, uint64_t size) {
  LineImage image;
  for (const auto& [addr, line] : memory.lines()) {
    if (inside(addr, base & kLineMask, size + 32)) image[addr] = line;
  }
  return image;
}

uint16_t image_u16(const LineImage& image, uint64_t addr) {
  auto found = image.find(addr & kLineMask);
  if (found == image.end()) return 0;
  size_t offset = addr & 31;
  return static_cast<uint16_t>(found->second[offset] | (found->second[offset + 1] << 8));
}

uint64_t image_sum(const LineImage& image, uint64_t base, uint64_t size) {
  uint64_t sum = 0;
  for (const auto& [addr, line] : image) {
    for (size_t i = 0; i < 32; i += 2) {
      uint64_t counter = addr + i;
      if (inside(counter, base, size)) sum += line[i] | (line[i + 1] << 8);
    }
  }
  return sum;
}

// every counter of the image equals the expected value, or zero where none is expected
std::string compare_image(const LineImage& image, const std::map<uint64_t, uint16_t>& expected,
                          uint64_t base, uint64_t size, const char* what) {
  char text[160];
  for (const auto& [addr, value] : expected) {
    if (!inside(addr, base, size)) continue;
    uint16_t actual = image_u16(image, addr);
    if (actual != value) {
      std::snprintf(text, sizeof text, "%s: counter 0x%llx is %u, expected %u", what,
                    static_cast<unsigned long long>(addr), actual, value);
      return text;
    }
  }
  for (const auto& [addr, line] : image) {
    for (size_t i = 0; i < 32; i += 2) {
      uint64_t counter = addr + i;
      if (!inside(counter, base, size) || expected.count(counter)) continue;
      uint16_t value = static_cast<uint16_t>(line[i] | (line[i + 1] << 8));
      if (value != 0) {
        std::snprintf(text, sizeof text, "%s: counter 0x%llx is %u where none is expected", what,
                      static_cast<unsigned long long>(counter), value);
        return text;
      }
    }
  }
  return "";
}

// every buffer holds the model's counts, the untouched presets and nothing else
void check_buffers(Bench& bench, const std::map<uint64_t, uint16_t>& untouched = {},
                   const std::vector<uint64_t>& bases = {kBufferA, kBufferB, kDelayedA,
                                                         kDelayedB}) {
  std::map<uint64_t, uint16_t> expected = untouched;
  for (const auto& [addr, value] : bench.model->hist()) expected[addr] = value;
  for (uint64_t base : bases) {
    std::string report =
        compare_image(capture(bench.h.memory, base, kRegion), expected, base, kRegion, "histogram");
    if (!report.empty()) fail(report);
  }
}

template <typename... Values>
std::string format(const char* pattern, Values... values) {
  char text[240];
  std::snprintf(text, sizeof text, pattern, values...);
  return text;
}

// bus activity sampled after every clock edge. The AR pins after an edge need not show the
// request taken at it, so fills are told apart by the line data they return. Requests taken are
// counted from the valid of the cycle before and the ready of the memory at the edge.
struct PortWatch {
  uint64_t reads_seen = 0;
  uint64_t writes_seen = 0;
  std::vector<Line> fill_data;
  uint64_t arvalid_cycles = 0;
  uint64_t hist_aw_cycles = 0;

  bool last_arvalid = false;
  bool last_hist_aw = false;
  uint64_t fills_issued = 0;
  uint64_t hist_writes_issued = 0;
  uint64_t hist_writes_answered = 0;
  uint64_t most_fills = 0;
  uint64_t most_hist_writes = 0;

  // responses by channel (0 fill, 1 histogram write, 2 list-mode write) and resp
  uint64_t responses[3][4] = {};

  // histogram writes with the cycle of their response, in response order
  struct HistWrite {
    uint64_t addr;
    Line data;
    uint64_t b_cycle;
    uint8_t resp;
  };
  std::vector<HistWrite> answered;
  std::deque<std::pair<uint8_t, uint64_t>> addresses;
  std::deque<HistWrite> unanswered;
  bool last_awvalid = false;
  bool last_wvalid = false;
  uint8_t last_awid = 0;
  uint64_t last_awaddr = 0;
  Line last_wdata{};

  void sample(Bench& bench) {
    Vfc_cdu* top = bench.h.top();
    const AxiMemory& memory = bench.h.memory;
    const uint64_t cycle = bench.h.cycle - 1;
    if (last_arvalid && memory.out.arready) fills_issued++;
    if (last_hist_aw && memory.out.awready) hist_writes_issued++;
    if (last_awvalid && memory.out.awready) addresses.push_back({last_awid, last_awaddr & kAddrMask});
    if (last_wvalid && memory.out.wready && !addresses.empty()) {
      if (addresses.front().first == kHistWriteId) {
        unanswered.push_back({addresses.front().second, last_wdata, 0, 0});
      }
      addresses.pop_front();
    }
    if (memory.read_count != reads_seen) {
      fill_data.push_back(memory.out.rdata);
      responses[0][memory.out.rresp & 3]++;
      reads_seen = memory.read_count;
    }
    if (memory.write_count != writes_seen) {
      bool hist = memory.out.bid == kHistWriteId;
      responses[hist ? 1 : 2][memory.out.bresp & 3]++;
      hist_writes_answered += hist;
      writes_seen = memory.write_count;
      if (hist && !unanswered.empty()) {
        HistWrite write = unanswered.front();
        unanswered.pop_front();
        write.b_cycle = cycle;
        write.resp = memory.out.bresp;
        answered.push_back(write);
      }
    }
    last_awvalid = top->axi_awvalid_o;
    last_awid = static_cast<uint8_t>(top->axi_awid_o);
    last_awaddr = top->axi_awaddr_o;
    last_wvalid = top->axi_wvalid_o;
    for (int w = 0; w < 8; w++) {
      uint32_t word = top->axi_wdata_o[w];
      for (int b = 0; b < 4; b++) last_wdata[4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
    }
    if (fills_issued >= reads_seen) most_fills = std::max(most_fills, fills_issued - reads_seen);
    if (hist_writes_issued >= hist_writes_answered) {
      most_hist_writes = std::max(most_hist_writes, hist_writes_issued - hist_writes_answered);
    }
    arvalid_cycles += top->axi_arvalid_o;
    hist_aw_cycles += top->axi_awvalid_o && top->axi_awid_o == kHistWriteId;
    last_arvalid = top->axi_arvalid_o;
    last_hist_aw = top->axi_awvalid_o && top->axi_awid_o == kHistWriteId;
  }

  unsigned fills_returning(const Line& data) const {
    return static_cast<unsigned>(std::count(fill_data.begin(), fill_data.end(), data));
  }

  // every request counted was answered, which shows that the counting saw every edge
  void check_balanced() const {
    if (fills_issued != reads_seen || hist_writes_issued != hist_writes_answered) {
      fail(format("port watch counted %llu fills and %llu histogram writes taken, %llu and %llu answered",
                  static_cast<unsigned long long>(fills_issued),
                  static_cast<unsigned long long>(hist_writes_issued),
                  static_cast<unsigned long long>(reads_seen),
                  static_cast<unsigned long long>(hist_writes_answered)));
    }
  }
};

void run_watched(Bench& bench, uint64_t cycles, PortWatch* watch) {
  if (!watch) {
    bench.run(cycles);
    return;
  }
  for (uint64_t i = 0; i < cycles; i++) {
    bench.run(1);
    watch->sample(bench);
  }
}

// as Bench::drain. With a watch, the ring is read only at the end, because the APB accesses of
// a poll run clock cycles that the watch cannot sample.
void drain(Bench& bench, PortWatch* watch = nullptr) {
  auto pending = [&bench]() {
    for (const auto& link : bench.h.links) {
      if (link.running && !link.queue.empty()) return true;
    }
    return false;
  };
  while (pending()) run_watched(bench, 32, watch);
  run_watched(bench, lsb_to_cycles(bench.max_skew() + 3000 * kNs), watch);
  uint64_t quiet = 0;
  size_t seen = bench.reader.records.size();
  while (quiet < 2000) {
    run_watched(bench, 200, watch);
    if (bench.reader.size && !watch) bench.reader.poll();
    quiet = bench.h.memory.idle() && bench.reader.records.size() == seen ? quiet + 200 : 0;
    seen = bench.reader.records.size();
  }
  if (bench.reader.size) bench.reader.poll();
}

// keeps Bench::run from polling the ring, for tests that sample every cycle
void stop_polling(Bench& bench) { bench.poll_interval = uint64_t{1} << 40; }

bool wait_for(Bench& bench, uint64_t limit, const std::function<bool()>& done) {
  for (uint64_t waited = 0; waited < limit; waited += 64) {
    if (done()) return true;
    bench.run(64);
  }
  return done();
}

uint64_t read_error_addr(Bench& bench) {
  return bench.apb.read(regs::kErrorAddrLo) |
         (static_cast<uint64_t>(bench.apb.read(regs::kErrorAddrHi) & 0xFF) << 32);
}

// totals

std::string test_hist_totals(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto& rng = bench.generator.rng();
  auto singles = bench.generator.generate(scan_config(110, 16, mask), 0);

  // the delayed buffer of the second frame wraps past the top of the 40-bit address space
  // near its middle plane
  fc::Bank first = random_bank(rng, kBufferA, kDelayedA);
  fc::Bank second = random_bank(rng, kBufferB, 0);
  uint64_t middle = 2 * (63ull * second.stride_plane + 128ull * second.stride_view);
  const uint64_t top_buffer = (kAddrMask + 1 - middle) & kAddrMask & ~uint64_t{1};
  second.hist_delayed_base = top_buffer | 1;
  configure(bench, first, singles);
  bench.write_shadow_bank(second);
  bench.set_skews(1200 * kNs);
  set_time(bench, 0x00001F0E0D0C0000LL);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.arm_switch(static_cast<uint64_t>(start + 8 * kUs) & kTimeMask, regs::kArmNewFrame, 1);
  bench.queue(singles);
  drain(bench);
  bench.check();
  check_buffers(bench, {}, {kBufferA, kBufferB, kDelayedA});
  uint64_t span = 2 * (126ull * second.stride_plane + 255ull * second.stride_view +
                       511ull * second.stride_radial + 32);
  std::string report = compare_image(capture(bench.h.memory, top_buffer, span), bench.model->hist(),
                                     top_buffer, span, "top buffer");
  if (!report.empty()) fail(report);
  size_t wrapped = 0;
  for (const auto& [addr, value] : bench.model->hist()) wrapped += addr < kRingBase;
  if (!wrapped) fail("no counter of the top buffer wrapped to the bottom of memory");

  // per frame and kind, the buffer holds exactly the accepted coincidences
  const fc::Bank* banks[] = {&first, &second};
  uint64_t memory_total = 0;
  std::string totals;
  for (unsigned frame = 0; frame < 2; frame++) {
    for (bool delayed : {false, true}) {
      const fc::Bank& bank = *banks[frame];
      uint64_t base = (delayed ? bank.hist_delayed_base : bank.hist_prompt_base) & ~uint64_t{1};
      uint64_t size = frame == 1 && delayed ? span : kRegion;
      uint64_t sum = image_sum(capture(bench.h.memory, base, size), base, size);
      size_t expected = accepted_events(*bench.model, frame, delayed);
      if (sum != expected) {
        fail(format("frame %u %s total %llu, expected %zu", frame, delayed ? "delayed" : "prompt",
                    static_cast<unsigned long long>(sum), expected));
      }
      if (!expected) fail("a frame has no histogrammed event of one kind");
      memory_total += sum;
      totals += (totals.empty() ? "" : "/") + std::to_string(sum);
    }
  }
  const auto& counters = bench.last_global;
  if (memory_total != counters[fc::kCntPrompts] + counters[fc::kCntDelayeds]) {
    fail("histogram totals differ from the accepted-event counters");
  }
  if (!(bench.apb.read(regs::kIrqRaw) & (1u << regs::kIrqFrameDone))) fail("frame done not raised");
  return bench.summary + " totals prompt/delayed per frame " + totals +
         " wrapped=" + std::to_string(wrapped);
}

// increments meeting their own line in flight

std::string test_hist_inflight_merge(const TestArgs& args) {
  const uint32_t mask = 1u << 0 | 1u << 16;
  Bench bench(args.seed, 2);
  bench.generator.realistic_calibration = false;
  bench.start();
  bench.h.memory.latency = 600;
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  // eight bursts, each of 24 pairs on one crystal pair within 400 ns, over a few TOF bins
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int> ring(0, 63);
  std::uniform_int_distribution<int> offset(0, 15);
  std::uniform_int_distribution<int64_t> gap(12 * kNs, 17 * kNs);
  const int64_t bin_centres[] = {-187, -112, -112, -112, -87, -12, 13, 13, 188};
  std::uniform_int_distribution<size_t> bin(0, std::size(bin_centres) - 1);
  int64_t t = 0;
  for (int burst = 0; burst < 8; burst++) {
    CrystalPair pair{0, local_index(ring(rng), offset(rng)), 16,
                     local_index(ring(rng), offset(rng))};
    for (int i = 0; i < 24; i++) {
      add_pair(generator, singles, pair, t, bin_centres[bin(rng)]);
      t += gap(rng);
    }
    t += 1200 * kNs;
  }
  std::vector<ScanSingle> bursts = singles;
  sort_by_raw(bursts);

  // then 40 lines hit in turn, three times each, which needs more fills than may be in flight
  std::vector<CrystalPair> wide;
  for (int i = 0; i < 40; i++) {
    wide.push_back(
        {0, local_index(ring(rng), offset(rng)), 16, local_index(ring(rng), offset(rng))});
  }
  for (int round = 0; round < 3; round++) {
    for (const CrystalPair& pair : wide) {
      add_pair(generator, singles, pair, t, bin_centres[bin(rng)]);
      t += gap(rng);
    }
  }
  sort_by_raw(singles);

  fc::Bank bank = hist_bank(kBufferA + 0x40, kDelayedA);
  configure(bench, bank, singles);
  bench.set_skews(0);
  bench.h.links[16].skew = 250 * kNs;
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());

  // counters of every touched line start from known values, so the fill data must be kept
  auto touched = trial_hist(bench, singles, bank, mask);
  for (const auto& [addr, value] : touched) {
    uint64_t line = addr & kLineMask;
    for (uint64_t counter = line; counter < line + 32; counter += 2) {
      if (!touched.count(counter) && rng() % 3) continue;
      bench.preset_hist(counter, static_cast<uint16_t>(1 + rng() % 30000));
    }
  }
  std::set<uint64_t> prompt_lines;
  for (const auto& [addr, value] : trial_hist(bench, bursts, bank, mask)) {
    if (addr < kDelayedA) prompt_lines.insert(addr & kLineMask);
  }
  LineImage before = capture(bench.h.memory, kBufferA, kRegion);
  std::map<uint64_t, uint16_t> presets;
  for (uint64_t base : {kBufferA, kDelayedA}) {
    LineImage image = capture(bench.h.memory, base, kRegion);
    for (const auto& [line, data] : image) {
      for (uint64_t i = 0; i < 32; i += 2) presets[line + i] = image_u16(image, line + i);
    }
  }
  bench.queue(singles);

  PortWatch watch;
  stop_polling(bench);
  drain(bench, &watch);
  CheckOptions options;
  options.latency_target = false;
  bench.check(options);
  check_buffers(bench, presets);

  // a burst ends long before its fill returns, so one fill serves every increment of it
  size_t most_hits = 0;
  std::map<uint64_t, size_t> hits;
  std::map<uint64_t, std::set<uint64_t>> counters;
  for (const fc::Event& event : bench.model->events()) {
    if (event.reject != fc::Reject::kNone || !event.to_hist || event.delayed) continue;
    hits[event.hist_addr & kLineMask]++;
    counters[event.hist_addr & kLineMask].insert(event.hist_addr);
  }
  for (uint64_t line : prompt_lines) {
    if (hits[line] < 16 || counters[line].size() < 3) {
      fail("a burst does not reach one line enough");
    }
    most_hits = std::max(most_hits, hits[line]);
    unsigned fills = watch.fills_returning(before[line]);
    if (fills != 1) {
      fail(format("line 0x%llx of a burst was filled %u times, expected once",
                  static_cast<unsigned long long>(line), fills));
    }
  }
  return bench.summary + " lines=" + std::to_string(prompt_lines.size()) +
         " fills=" + std::to_string(bench.h.memory.read_count) +
         " most increments per line=" + std::to_string(most_hits);
}

// saturation

std::string test_hist_saturation(const TestArgs& args) {
  const uint32_t mask = 1u << 3 | 1u << 19;
  Bench bench(args.seed, 2);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  // six crystal pairs hit in two bursts each, the second long after the first was written
  std::vector<CrystalPair> pairs;
  std::uniform_int_distribution<int> ring(0, 63);
  std::uniform_int_distribution<int> offset(0, 15);
  for (int i = 0; i < 6; i++) {
    pairs.push_back(
        {3, local_index(ring(rng), offset(rng)), 19, local_index(ring(rng), offset(rng))});
  }
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int64_t> gap(12 * kNs, 20 * kNs);
  const int64_t bin_centres[] = {-112, -112, -87, 13, 13, 13, 38};
  std::uniform_int_distribution<size_t> bin(0, std::size(bin_centres) - 1);
  int64_t t = 0;
  for (int round = 0; round < 2; round++) {
    for (int i = 0; i < 60; i++) {
      add_pair(generator, singles, pairs[rng() % pairs.size()], t, bin_centres[bin(rng)]);
      t += gap(rng);
    }
    t += 3 * kUs;
  }
  sort_by_raw(singles);

  fc::Bank bank = hist_bank(kBufferA + 0x26, kDelayedA + 0x8);
  configure(bench, bank, singles);
  bench.set_skews(0);
  bench.h.links[19].skew = 400 * kNs;
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());

  // busy counters start a few increments below the limit, and their neighbours at it
  auto touched = trial_hist(bench, singles, bank, mask);
  std::map<uint64_t, uint16_t> untouched;
  size_t near = 0;
  for (const auto& [addr, value] : touched) {
    uint16_t initial;
    switch (rng() % 4) {
      case 0: initial = 0xFFFF; break;
      case 1: initial = 0xFFFE; break;
      case 2: initial = static_cast<uint16_t>(0xFFFF - value / 2); break;
      default: initial = static_cast<uint16_t>(0xFFFF - value - 1); break;
    }
    bench.preset_hist(addr, initial);
    near++;
    uint64_t line = addr & kLineMask;
    uint64_t neighbour = line + 2 * (rng() % 16);
    if (!touched.count(neighbour) && !untouched.count(neighbour)) {
      untouched[neighbour] = static_cast<uint16_t>(rng() % 2 ? 0xFFFF : 0xFFF0 + rng() % 15);
      bench.preset_hist(neighbour, untouched[neighbour]);
    }
  }
  bench.queue(singles);
  drain(bench);
  bench.check();
  check_buffers(bench, untouched);

  for (const auto& [addr, value] : untouched) {
    if (bench.h.memory.read_u16(addr) != value) fail("a preset counter that no event hits changed");
  }
  uint64_t saturations = bench.model->counters().global[fc::kCntHistSat];
  if (!saturations) fail("stimulus saturates no counter");
  return bench.summary + " preset=" + std::to_string(near) +
         " saturations=" + std::to_string(bench.last_global[fc::kCntHistSat]) +
         " increments=" + std::to_string(bench.last_global[fc::kCntHistIncr]);
}

// error responses on fills or write-backs, on lines that persistently fail

std::string run_error_test(const TestArgs& args, bool fills) {
  const uint32_t mask = spread_mask(8);
  Bench bench(args.seed, 8);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  // a small pool of crystal pairs hit at random over two frames
  std::vector<int> links = links_of(mask);
  std::vector<CrystalPair> pool;
  for (int i = 0; i < 20; i++) pool.push_back(random_pair(rng, links));
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int64_t> gap(15 * kNs, 90 * kNs);
  std::uniform_int_distribution<int64_t> dt(-190, 190);
  for (int64_t t = 0; t < 16 * kUs; t += gap(rng)) {
    add_pair(generator, singles, pool[rng() % pool.size()], t, dt(rng));
  }
  sort_by_raw(singles);

  fc::Bank first = hist_bank(kBufferA, kDelayedA);
  first.tof_bins = 4;
  first.tof_recip = 65536 / 100;
  fc::Bank second = hist_bank(kBufferB, kDelayedB);
  configure(bench, first, singles);
  bench.write_shadow_bank(second);
  bench.set_skews(600 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  uint64_t cut = static_cast<uint64_t>(start + 8 * kUs) & kTimeMask;

  // the busiest lines of both frames fail, alternately with SLVERR and DECERR
  auto touched = trial_hist(bench, singles, first, mask, {{cut, second}});
  std::map<uint64_t, uint64_t> line_hits;
  for (const auto& [addr, value] : touched) line_hits[addr & kLineMask] += value;
  std::vector<std::pair<uint64_t, uint64_t>> busiest;
  for (const auto& [line, count] : line_hits) busiest.push_back({count, line});
  std::sort(busiest.rbegin(), busiest.rend());
  std::set<uint64_t> failing;
  int per_frame[2] = {0, 0};
  for (const auto& [count, line] : busiest) {
    int frame = (line >= kBufferB && line < kDelayedA) || line >= kDelayedB ? 1 : 0;
    if (per_frame[frame] == 3 || count < 3) continue;
    per_frame[frame]++;
    uint8_t resp = failing.size() % 2 ? kDecerr : kSlverr;
    bench.h.memory.error_ranges.push_back({line, line + 32, resp, !fills, fills});
    failing.insert(line);
  }
  if (per_frame[0] == 0 || per_frame[1] == 0) fail("no busy line to fail in one of the frames");

  // failing lines hold known counts that must survive
  std::map<uint64_t, uint16_t> initial;
  for (uint64_t line : failing) {
    for (uint64_t counter = line; counter < line + 32; counter += 2) {
      initial[counter] = static_cast<uint16_t>(100 + rng() % 5000);
      bench.preset_hist(counter, initial[counter]);
    }
  }

  bench.arm_switch(cut, regs::kArmNewFrame, 2);
  bench.queue(singles);
  drain(bench);
  if (bench.apb.read(regs::kStatus) & regs::kStatusBusy) fail("frame switch never completed");

  // every increment to a failing line is lost and its counters keep their values
  bench.model->finish();
  uint64_t lost = 0;
  for (const fc::Event& event : bench.model->events()) {
    lost += event.reject == fc::Reject::kNone && event.to_hist &&
            failing.count(event.hist_addr & kLineMask);
  }
  // failed write-backs never reach memory, so they are left out of the latency figures
  for (uint64_t line : failing) {
    for (uint64_t counter = line; counter < line + 32; counter += 2) {
      bench.h.memory.counter_writes.erase(counter);
    }
  }
  CheckOptions options;
  options.hist = false;
  const auto errors = static_cast<uint32_t>(bench.h.memory.error_responses);
  options.extra_counters = {{fc::kCntRecordsDrop, 0},
                            {fc::kCntRecordsLost, 0},
                            {fc::kCntHistLost, static_cast<uint32_t>(lost)},
                            {fc::kCntAxiError, errors}};
  bench.check(options);
  for (const auto& [addr, value] : initial) {
    if (bench.h.memory.read_u16(addr) != value) {
      fail(format("counter 0x%llx in a failing line changed from %u to %u",
                  static_cast<unsigned long long>(addr), value, bench.h.memory.read_u16(addr)));
    }
  }
  std::map<uint64_t, uint16_t> expected;
  for (const auto& [addr, value] : bench.model->hist()) {
    if (!failing.count(addr & kLineMask)) expected[addr] = value;
  }
  for (const auto& [addr, value] : initial) expected[addr] = value;
  for (uint64_t base : {kBufferA, kBufferB, kDelayedA, kDelayedB}) {
    std::string report =
        compare_image(capture(bench.h.memory, base, kRegion), expected, base, kRegion, "histogram");
    if (!report.empty()) fail(report);
  }

  // the last error is the one the memory returned last
  uint32_t info = bench.apb.read(regs::kErrorInfo);
  const AxiMemory& memory = bench.h.memory;
  if (read_error_addr(bench) != memory.last_error_addr) fail("ERROR_ADDR is not the last error");
  if ((info & 0x3F) != memory.last_error_id || ((info >> 8) & 3) != memory.last_error_resp ||
      ((info >> 12) & 1) != (memory.last_error_read ? 1u : 0u)) {
    fail(format("ERROR_INFO 0x%x does not show the last error", info));
  }
  if (fills ? (info & 0x3F) > 31 : (info & 0x3F) != kHistWriteId) fail("ERROR_INFO ID");
  if (!(bench.apb.read(regs::kIrqRaw) & (1u << regs::kIrqAxiError))) fail("AXI error not raised");
  if (!lost || !memory.error_responses) fail("no increment met a failing line");
  return bench.summary + " failing lines=" + std::to_string(failing.size()) +
         " errors=" + std::to_string(memory.error_responses) + " lost=" + std::to_string(lost);
}

std::string test_hist_fill_error(const TestArgs& args) { return run_error_test(args, true); }

std::string test_hist_writeback_error(const TestArgs& args) { return run_error_test(args, false); }

// 32 new lines at once, then 32 write-backs at once

std::string test_hist_fill_limit(const TestArgs& args) {
  const uint32_t mask = 1u << 0 | 1u << 16;
  Bench bench(args.seed, 2);
  bench.generator.realistic_calibration = false;
  bench.start();
  bench.h.memory.latency = 400;
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  // prompts only, so that every pair adds to one line of its own
  fc::Bank bank = hist_bank(kBufferA, kDelayedA);
  bank.control = 0x100 | 0x400 | fc::kTakeAll;

  // 32 crystal pairs on 32 different lines, found one trial at a time
  std::vector<CrystalPair> pairs;
  std::set<uint64_t> lines;
  for (int tries = 0; pairs.size() < 32 && tries < 400; tries++) {
    CrystalPair pair = random_pair(rng, {0, 16});
    std::vector<ScanSingle> trial;
    add_pair(generator, trial, pair, 0, 0);
    auto touched = trial_hist(bench, trial, bank, mask);
    if (touched.size() != 1 || lines.count(touched.begin()->first & kLineMask)) continue;
    lines.insert(touched.begin()->first & kLineMask);
    pairs.push_back(pair);
  }
  if (pairs.size() < 32) fail("no 32 crystal pairs on distinct lines");

  // each line twice within 520 ns, while its fill is away, then once more 6 us later. Pairs
  // 8 ns apart with |dt| up to 100 LSB never share a window.
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int64_t> dt(-100, 100);
  int64_t t = 0;
  for (int round = 0; round < 3; round++) {
    if (round == 2) t += 6 * kUs;
    for (const CrystalPair& pair : pairs) {
      add_pair(generator, singles, pair, t, dt(rng));
      t += 8 * kNs;
    }
  }
  sort_by_raw(singles);

  configure(bench, bank, singles);
  bench.set_skews(0);
  bench.h.links[16].skew = 150 * kNs;
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  bench.queue(singles);

  PortWatch watch;
  stop_polling(bench);
  drain(bench, &watch);
  CheckOptions options;
  options.latency_target = false;
  bench.check(options);
  check_buffers(bench);
  watch.check_balanced();

  // the fill limit is reached and kept, and the pending-write list fills without overflowing
  if (watch.most_fills != 24) {
    fail(format("at most %llu fills were in flight, expected exactly 24",
                static_cast<unsigned long long>(watch.most_fills)));
  }
  if (watch.most_hist_writes != 32) {
    fail(format("at most %llu histogram writes were outstanding, expected exactly 32",
                static_cast<unsigned long long>(watch.most_hist_writes)));
  }
  if (bench.h.memory.read_count != 32) {
    fail(format("%llu fills for 32 lines that stay resident",
                static_cast<unsigned long long>(bench.h.memory.read_count)));
  }
  return bench.summary + " lines=32 fills in flight max 24, histogram writes outstanding max 32";
}

// SLVERR and DECERR on fills, on histogram write-backs and on list-mode writes in one run

std::string test_hist_error_kinds(const TestArgs& args) {
  const uint32_t mask = spread_mask(8);
  Bench bench(args.seed, 8);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  std::vector<int> links = links_of(mask);
  std::vector<CrystalPair> pool;
  for (int i = 0; i < 24; i++) pool.push_back(random_pair(rng, links));
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int64_t> gap(15 * kNs, 90 * kNs);
  std::uniform_int_distribution<int64_t> dt(-190, 190);
  for (int64_t t = 0; t < 16 * kUs; t += gap(rng)) {
    add_pair(generator, singles, pool[rng() % pool.size()], t, dt(rng));
  }
  sort_by_raw(singles);

  // list mode takes prompts only, so that its records have one order
  fc::Bank first = hist_bank(kBufferA, kDelayedA);
  first.control = 0x100 | kControlHist | fc::kTakeAll;
  first.tof_bins = 4;
  first.tof_recip = 65536 / 100;
  fc::Bank second = hist_bank(kBufferB, kDelayedB);
  second.control = first.control;
  configure(bench, first, singles);
  bench.write_shadow_bank(second);
  bench.set_skews(600 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  uint64_t cut = static_cast<uint64_t>(start + 8 * kUs) & kTimeMask;

  // the eight busiest lines fail, on fills or on writes, with SLVERR or DECERR in turn
  auto touched = trial_hist(bench, singles, first, mask, {{cut, second}});
  std::map<uint64_t, uint64_t> line_hits;
  for (const auto& [addr, value] : touched) line_hits[addr & kLineMask] += value;
  std::vector<std::pair<uint64_t, uint64_t>> busiest;
  for (const auto& [line, count] : line_hits) busiest.push_back({count, line});
  std::sort(busiest.rbegin(), busiest.rend());
  if (busiest.size() < 8 || busiest[7].first < 3) fail("fewer than eight busy lines to fail");
  std::set<uint64_t> failing;
  for (size_t i = 0; i < 8; i++) {
    uint64_t line = busiest[i].second;
    bool on_fill = i % 4 < 2;
    uint8_t resp = i % 2 ? kDecerr : kSlverr;
    bench.h.memory.error_ranges.push_back({line, line + 32, resp, !on_fill, on_fill});
    failing.insert(line);
  }
  std::map<uint64_t, uint16_t> initial;
  for (uint64_t line : failing) {
    for (uint64_t counter = line; counter < line + 32; counter += 2) {
      initial[counter] = static_cast<uint16_t>(100 + rng() % 5000);
      bench.preset_hist(counter, initial[counter]);
    }
  }

  // two ring beats fail, one with each response
  const uint64_t slverr_beat = kRingBase + 32 * 5, decerr_beat = kRingBase + 32 * 21;
  bench.h.memory.error_ranges.push_back({slverr_beat, slverr_beat + 32, kSlverr, true, false});
  bench.h.memory.error_ranges.push_back({decerr_beat, decerr_beat + 32, kDecerr, true, false});

  bench.arm_switch(cut, regs::kArmNewFrame | regs::kArmGate, 3);
  bench.queue(singles);
  PortWatch watch;
  stop_polling(bench);
  drain(bench, &watch);
  watch.check_balanced();
  if (bench.apb.read(regs::kStatus) & regs::kStatusBusy) fail("frame switch never completed");

  // every increment to a failing line is lost, and failed writes are left out of the latency
  bench.model->finish();
  uint64_t lost = 0;
  for (const fc::Event& event : bench.model->events()) {
    lost += event.reject == fc::Reject::kNone && event.to_hist &&
            failing.count(event.hist_addr & kLineMask);
  }
  for (uint64_t line : failing) {
    for (uint64_t counter = line; counter < line + 32; counter += 2) {
      bench.h.memory.counter_writes.erase(counter);
    }
  }

  // records on failed beats are published but not in memory, the others are in order
  const auto& expected = bench.model->records();
  const auto& records = bench.reader.records;
  if (records.size() != expected.size()) {
    fail(format("%zu records published, expected %zu", records.size(), expected.size()));
  }
  uint32_t lost_records = 0;
  bool lost_marker = false;
  for (size_t i = 0; i < records.size(); i++) {
    if (records[i].write_error) {
      if (expected[i].kind >= fc::kRecFrame) {
        lost_marker = true;
      } else {
        lost_records++;
      }
      continue;
    }
    if ((records[i].data & ~(uint64_t{1} << 61)) != expected[i].word) {
      fail("record " + std::to_string(i) + " is " + fc::record_string(records[i].data) +
           ", expected " + fc::record_string(expected[i].word));
    }
  }

  CheckOptions options;
  options.hist = false;
  options.records = false;
  const auto errors = static_cast<uint32_t>(bench.h.memory.error_responses);
  options.extra_counters = {{fc::kCntRecordsDrop, 0},
                            {fc::kCntRecordsLost, lost_records},
                            {fc::kCntHistLost, static_cast<uint32_t>(lost)},
                            {fc::kCntAxiError, errors}};
  bench.check(options);
  std::map<uint64_t, uint16_t> wanted;
  for (const auto& [addr, value] : bench.model->hist()) {
    if (!failing.count(addr & kLineMask)) wanted[addr] = value;
  }
  for (const auto& [addr, value] : initial) wanted[addr] = value;
  for (uint64_t base : {kBufferA, kBufferB, kDelayedA, kDelayedB}) {
    std::string report =
        compare_image(capture(bench.h.memory, base, kRegion), wanted, base, kRegion, "histogram");
    if (!report.empty()) fail(report);
  }

  // each channel saw both error responses, and the interrupts follow them
  const char* channel[] = {"fill", "histogram write", "list-mode write"};
  uint64_t seen = 0;
  for (int c = 0; c < 3; c++) {
    for (int resp : {kSlverr, kDecerr}) {
      if (!watch.responses[c][resp]) {
        fail(format("no %s answered with %s", channel[c], resp == kSlverr ? "SLVERR" : "DECERR"));
      }
      seen += watch.responses[c][resp];
    }
  }
  if (seen != bench.h.memory.error_responses) fail("error responses seen and made differ");
  uint32_t raw = bench.apb.read(regs::kIrqRaw);
  if (!(raw & (1u << regs::kIrqAxiError))) fail("AXI error not raised");
  if (((raw >> regs::kIrqMarkerLost) & 1) != (lost_marker ? 1u : 0u)) {
    fail(lost_marker ? "marker lost not raised" : "marker lost raised with every marker written");
  }
  if (!lost || !lost_records) fail("no increment or record met a failing address");
  return bench.summary +
         format(" errors fill %llu/%llu write-back %llu/%llu list %llu/%llu (SLVERR/DECERR), lost "
                "increments %llu records %u",
                static_cast<unsigned long long>(watch.responses[0][kSlverr]),
                static_cast<unsigned long long>(watch.responses[0][kDecerr]),
                static_cast<unsigned long long>(watch.responses[1][kSlverr]),
                static_cast<unsigned long long>(watch.responses[1][kDecerr]),
                static_cast<unsigned long long>(watch.responses[2][kSlverr]),
                static_cast<unsigned long long>(watch.responses[2][kDecerr]),
                static_cast<unsigned long long>(lost), lost_records);
}

// the k-th increment of a counter is in memory once an OKAY response answers a write that
// carries at least its initial value plus k. Latency runs from the later single's beat.
struct ResponseLatency {
  size_t counted = 0;
  size_t missing = 0;
  double max_ns = 0;
  double mean_ns = 0;
  uint64_t worst_addr = 0;
};

ResponseLatency response_latency(Bench& bench, const PortWatch& watch,
                                 const std::map<uint64_t, uint16_t>& initial = {}) {
  std::map<uint64_t, std::vector<std::pair<uint64_t, uint16_t>>> by_counter;
  for (const auto& write : watch.answered) {
    if (write.resp != 0) continue;
    for (int i = 0; i < 32; i += 2) {
      uint16_t value = static_cast<uint16_t>(write.data[i] | (write.data[i + 1] << 8));
      by_counter[write.addr + i].push_back({write.b_cycle, value});
    }
  }
  ResponseLatency result;
  double total = 0;
  std::map<uint64_t, unsigned> increments;
  const fc::Model& model = *bench.model;
  for (size_t index : model.event_order()) {
    const fc::Event& event = model.events()[index];
    if (event.reject != fc::Reject::kNone || !event.to_hist) continue;
    unsigned k = ++increments[event.hist_addr];
    auto start = initial.find(event.hist_addr);
    unsigned target = (start == initial.end() ? 0u : start->second) + k;
    if (target > 0xFFFF) continue;
    uint64_t seq = std::max(model.singles()[event.single_a].seq, model.singles()[event.single_b].seq);
    uint64_t entered = bench.beat_cycles.at(seq);
    bool found = false;
    for (const auto& [cycle, value] : by_counter[event.hist_addr]) {
      if (value < target || cycle < entered) continue;
      double ns = cycles_to_ns(static_cast<double>(cycle - entered));
      if (ns > result.max_ns) {
        result.max_ns = ns;
        result.worst_addr = event.hist_addr;
      }
      total += ns;
      result.counted++;
      found = true;
      break;
    }
    result.missing += !found;
  }
  if (result.counted) result.mean_ns = total / result.counted;
  return result;
}

// the worst case of the count latency: a full merge wait, 24 fills in flight, a full
// pending-write list, the default age and a memory that answers after exactly 300 ns

std::string test_hist_worst_latency(const TestArgs& args) {
  const std::vector<int> leading = {0, 4, 8, 12};
  const int lagging = 16;
  uint32_t mask = 1u << lagging;
  for (int link : leading) mask |= 1u << link;
  Bench bench(args.seed, 5);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& memory = bench.h.memory;
  memory.latency = 128;
  memory.response_jitter = 0;
  memory.aw_ready_rate = 1.0;
  memory.w_ready_rate = 1.0;
  memory.ar_ready_rate = 1.0;
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  fc::Bank bank = hist_bank(kBufferA, kDelayedA);
  bank.control = 0x100 | 0x400 | fc::kTakeAll;

  // eight lines made resident first, then 24 new ones, each pair on a line of its own
  std::vector<CrystalPair> pairs;
  std::set<uint64_t> lines;
  for (int tries = 0; pairs.size() < 32 && tries < 800; tries++) {
    CrystalPair pair = random_pair(rng, leading);
    std::vector<ScanSingle> trial;
    add_pair(generator, trial, pair, 0, 0);
    auto touched = trial_hist(bench, trial, bank, mask);
    if (touched.size() != 1 || lines.count(touched.begin()->first & kLineMask)) continue;
    lines.insert(touched.begin()->first & kLineMask);
    pairs.push_back(pair);
  }
  if (pairs.size() < 32) fail("no 32 crystal pairs on distinct lines");

  // pairs 5 ns apart with |dt| up to 60 LSB never share a window. The burst misses 24 new
  // lines, which take the 24 invalid lines, hits each of them again while its fill is away, and
  // then hits the eight resident lines, whose write-backs fall due as the fills return, so that
  // 32 writes are outstanding at once.
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int64_t> dt(-60, 60);
  int64_t t = 0;
  for (int i = 0; i < 8; i++, t += 5 * kNs) add_pair(generator, singles, pairs[i], t, dt(rng));
  t += 4 * kUs;
  for (int round = 0; round < 2; round++) {
    for (int i = 8; i < 32; i++, t += 5 * kNs) add_pair(generator, singles, pairs[i], t, dt(rng));
  }
  for (int i = 0; i < 8; i++, t += 5 * kNs) add_pair(generator, singles, pairs[i], t, dt(rng));
  sort_by_raw(singles);

  // the lagging link sends heartbeats only, 64 ns apart, and holds the merge for nearly S
  configure(bench, bank, singles);
  for (auto& link : bench.h.links) link.skew = 0;
  bench.h.links[lagging].skew = 1980 * kNs;
  bench.h.links[lagging].heartbeat_min = 64 * kNs - 1;
  bench.h.links[lagging].heartbeat_max = 64 * kNs - 1;
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  bench.queue(singles);

  PortWatch watch;
  stop_polling(bench);
  drain(bench, &watch);
  CheckOptions options;
  options.latency_target = false;
  bench.check(options);
  check_buffers(bench);
  watch.check_balanced();
  if (watch.most_fills != 24) {
    fail(format("at most %llu fills in flight, the worst case needs 24",
                static_cast<unsigned long long>(watch.most_fills)));
  }
  if (watch.most_hist_writes != 32) {
    fail(format("at most %llu histogram writes outstanding, the worst case needs 32",
                static_cast<unsigned long long>(watch.most_hist_writes)));
  }
  if (memory.read_count != 32) {
    fail(format("%llu fills, expected 32, so a miss took a line it should not",
                static_cast<unsigned long long>(memory.read_count)));
  }

  // every count of the burst timed to its write beat and to its write response
  LatencyStats beat = bench.hist_latency();
  ResponseLatency response = response_latency(bench, watch);
  if (response.missing || beat.count != response.counted) fail("a count was never written");
  std::string figures = format(" counts=%zu, latency to the write beat max %.0f ns mean %.0f ns, "
                               "to the write response max %.0f ns mean %.0f ns",
                               beat.count, beat.max_ns, beat.mean_ns, response.max_ns,
                               response.mean_ns);
  // the bound of the count latency derived for this case is above the target
  if (beat.max_ns > 2808.0) fail("count latency over the derived bound of 2808 ns:" + figures);
  if (beat.max_ns > 2500.0) miss_target("count latency over the 2500 ns target:" + figures);
  return bench.summary + figures;
}

// rate and latency of random increments

struct RateRun {
  std::string summary;
  LatencyStats hist_latency;
  std::vector<double> record_latency;
  uint64_t stalled_cycles = 0;
  double increments_per_us = 0;
  uint64_t fills = 0;
};

RateRun run_rate(const TestArgs& args, double rate_mhz, double duration_us, bool hist, int64_t skew,
                 uint32_t flush) {
  const int links = 8;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.generator.realistic_calibration = false;
  bench.start();
  bench.h.memory.latency = 128;
  auto singles = random_pairs(bench.generator, mask, rate_mhz, duration_us);
  fc::Bank bank = hist_bank(kBufferA, kDelayedA);
  bank.control = 0x100 | (hist ? 0x400 : 0) | fc::kTakeAll;
  bank.tof_bins = 32;
  bank.tof_half = 256;
  bank.tof_recip = 65536 / 16;
  bank.stride_radial = 32;
  bank.stride_view = 256 * 32;
  bank.stride_plane = 256 * 256 * 32;
  configure(bench, bank, singles, flush);
  bench.set_skews(skew);
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  bench.queue(singles);
  drain(bench);
  CheckOptions options;
  bench.check(options);

  RateRun run;
  run.summary = bench.summary;
  run.hist_latency = bench.hist_latency();
  run.stalled_cycles = bench.h.stalled_cycles;
  run.increments_per_us = bench.last_global[fc::kCntHistIncr] / duration_us;
  run.fills = bench.h.memory.read_count;

  // list-mode latency of each record, in record order
  const auto& expected = bench.model->records();
  const auto& records = bench.reader.records;
  if (records.size() != expected.size()) fail("record count differs from the model");
  for (size_t i = 0; i < records.size(); i++) {
    const fc::Event& event = bench.model->events()[expected[i].event];
    uint64_t seq = std::max(bench.model->singles()[event.single_a].seq,
                            bench.model->singles()[event.single_b].seq);
    run.record_latency.push_back(cycles_to_ns(static_cast<double>(records[i].w_cycle) -
                                              static_cast<double>(bench.beat_cycles[seq])));
  }
  return run;
}

std::string test_hist_rate(const TestArgs& args) {
  // the same stimulus with the histogram off gives the list-mode timing without any stall
  // from the histogram, so the rise in each record's latency bounds any back-pressure
  RateRun on = run_rate(args, 40, 30, true, 600 * kNs, 1);
  RateRun off = run_rate(args, 40, 30, false, 600 * kNs, 1);
  if (on.record_latency.size() != off.record_latency.size()) fail("runs differ in records");
  double worst = 0, total = 0;
  for (size_t i = 0; i < on.record_latency.size(); i++) {
    double rise = on.record_latency[i] - off.record_latency[i];
    worst = std::max(worst, rise);
    total += rise;
  }
  double mean = on.record_latency.empty() ? 0 : total / on.record_latency.size();
  if (on.increments_per_us < 39) fail(format("only %.1f M increments/s", on.increments_per_us));
  if (on.stalled_cycles) {
    fail(format("links stalled for %llu cycles",
                static_cast<unsigned long long>(on.stalled_cycles)));
  }
  // a record may wait behind write-backs on the shared write channel, and heartbeat gaps differ
  // between the runs, so 64 cycles are allowed. A stall for want of fills would grow far beyond.
  if (worst > cycles_to_ns(64)) {
    fail(format("list-mode records delayed up to %.0f ns (mean %.1f ns) by the histogram", worst,
                mean));
  }
  return format("%.1f M increments/s, %llu fills, link stall cycles 0, ", on.increments_per_us,
                static_cast<unsigned long long>(on.fills)) +
         format("list-mode latency rise over a histogram-off run max %.0f ns mean %.1f ns, ", worst,
                mean) +
         format("histogram latency max %.0f ns", on.hist_latency.max_ns);
}

std::string test_hist_latency(const TestArgs& args) {
  RateRun slow = run_rate(args, 1, 60, true, kFullSkew, 64);
  RateRun fast = run_rate(args, 40, 25, true, kFullSkew, 64);
  if (slow.hist_latency.count < 40 || fast.hist_latency.count < 800) {
    fail("too few histogram counts were timed");
  }
  // check() has already failed any count over 2 us + 500 ns
  return format("histogram latency at 1 M/s max %.0f ns mean %.0f ns, ", slow.hist_latency.max_ns,
                slow.hist_latency.mean_ns) +
         format("at 40 M/s max %.0f ns mean %.0f ns (target 2500 ns)", fast.hist_latency.max_ns,
                fast.hist_latency.mean_ns);
}

// one buffer reused after software clears it

std::string test_hist_reuse(const TestArgs& args) {
  const uint32_t mask = spread_mask(8);
  Bench bench(args.seed, 8);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  // a few crystal pairs keep every frame on the same lines, well below the cache size
  std::vector<int> links = links_of(mask);
  std::vector<CrystalPair> pool;
  for (int i = 0; i < 6; i++) pool.push_back(random_pair(rng, links));
  std::vector<ScanSingle> singles;
  std::uniform_int_distribution<int64_t> gap(30 * kNs, 120 * kNs);
  std::uniform_int_distribution<int64_t> dt(-150, 150);
  for (int64_t t = 0; t < 24 * kUs; t += gap(rng)) {
    add_pair(generator, singles, pool[rng() % pool.size()], t, dt(rng));
  }
  sort_by_raw(singles);

  // the second frame keeps to a few lines, so that no line of the first needs replacing
  fc::Bank frame_a = hist_bank(kBufferA, kDelayedA);
  fc::Bank frame_b = hist_bank(kBufferB, kDelayedB);
  frame_b.control &= ~uint32_t{0x800};
  configure(bench, frame_a, singles);
  bench.write_shadow_bank(frame_b);
  bench.set_skews(600 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  int64_t first_cut = start + 6 * kUs;
  int64_t second_cut = start + 15 * kUs;
  bench.arm_switch(static_cast<uint64_t>(first_cut) & kTimeMask, regs::kArmNewFrame, 1);
  bench.queue(singles);

  // at frame done the first frame is complete in memory, and software clears buffer A
  auto frame_done = [&bench]() {
    return (bench.apb.read(regs::kIrqRaw) >> regs::kIrqFrameDone) & 1;
  };
  if (!wait_for(bench, lsb_to_cycles(20 * kUs), frame_done)) {
    fail("first frame never finished");
  }
  LineImage first_image = capture(bench.h.memory, kBufferA, kRegion);
  LineImage first_delayed = capture(bench.h.memory, kDelayedA, kRegion);
  for (const LineImage* image : {&first_image, &first_delayed}) {
    for (const auto& [addr, line] : *image) {
      for (uint64_t word = 0; word < 32; word += 8) bench.h.memory.write_u64(addr + word, 0);
    }
  }

  // buffer A returns for the third frame
  auto switch_done = [&bench]() { return !(bench.apb.read(regs::kStatus) & regs::kStatusBusy); };
  if (!wait_for(bench, lsb_to_cycles(4 * kUs), switch_done)) fail("first switch never completed");
  int64_t latest_arrival = 0;
  for (const auto& link : bench.h.links) {
    if (!((mask >> link.link) & 1)) continue;
    latest_arrival = std::max(latest_arrival, link.module_time(bench.h.now_time()));
  }
  if (latest_arrival + kUs > second_cut) fail("second switch would be armed too late");
  bench.write_shadow_bank(frame_a);
  bench.arm_switch(static_cast<uint64_t>(second_cut) & kTimeMask, regs::kArmNewFrame, 2);
  drain(bench);

  // the bench times a count by the value a write-back carries, which the clear breaks for
  // buffer A, so the latency target is left to the latency test
  CheckOptions options;
  options.hist = false;
  options.latency_target = false;
  bench.check(options);
  const fc::Model& model = *bench.model;
  struct Expectation {
    const LineImage* image;
    uint64_t base;
    unsigned epoch;
    const char* what;
  };
  LineImage final_a = capture(bench.h.memory, kBufferA, kRegion);
  LineImage final_delayed_a = capture(bench.h.memory, kDelayedA, kRegion);
  LineImage final_b = capture(bench.h.memory, kBufferB, kRegion);
  LineImage final_delayed_b = capture(bench.h.memory, kDelayedB, kRegion);
  const Expectation expectations[] = {
      {&first_image, kBufferA, 0, "first frame at frame done"},
      {&first_delayed, kDelayedA, 0, "first frame delayeds at frame done"},
      {&final_b, kBufferB, 1, "second frame"},
      {&final_delayed_b, kDelayedB, 1, "second frame delayeds"},
      {&final_a, kBufferA, 2, "third frame in the cleared buffer"},
      {&final_delayed_a, kDelayedA, 2, "third frame delayeds in the cleared buffer"},
  };
  for (const auto& expectation : expectations) {
    std::string report = compare_image(*expectation.image, epoch_hist(model, expectation.epoch),
                                       expectation.base, kRegion, expectation.what);
    if (!report.empty()) fail(report);
  }

  // the reuse only tests something when the third frame meets lines of the first
  std::set<uint64_t> first_lines, shared;
  for (const auto& [addr, value] : epoch_hist(model, 0)) first_lines.insert(addr & kLineMask);
  for (const auto& [addr, value] : epoch_hist(model, 2)) {
    if (first_lines.count(addr & kLineMask)) shared.insert(addr & kLineMask);
  }
  if (shared.size() < 4) fail("third frame shares too few lines with the first");
  uint64_t sums[3];
  for (unsigned epoch = 0; epoch < 3; epoch++) {
    sums[epoch] = accepted_events(model, epoch, false) + accepted_events(model, epoch, true);
  }
  std::string summary = bench.summary.substr(0, bench.summary.find(", histogram max"));
  return summary + format(" frames %.0f/%.0f/%.0f increments, %.0f shared lines",
                                static_cast<double>(sums[0]), static_cast<double>(sums[1]),
                                static_cast<double>(sums[2]), static_cast<double>(shared.size()));
}

// build without the histogrammer

std::string test_hist_off(const TestArgs& args) {
  int links = args.links ? args.links : 16;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.new_model();
  bench.h.reset(8);
  if (bench.apb.read(regs::kId) != regs::kIdValue) fail("ID register");
  uint32_t build = bench.apb.read(regs::kBuild);
  if ((build & 0xFF) != 32 || ((build >> 8) & 1) || !((build >> 9) & 1)) {
    fail("BUILD register does not show the build without histogrammer");
  }
  fc::Global global;
  global.num_links = 32;
  global.hist_en = false;
  global.skew = bench.skew_register;
  bench.model = std::make_unique<fc::Model>(global);

  // banks ask for both histograms, which the build must ignore
  auto singles = bench.generator.generate(scan_config(120, 12, mask), 0);
  fc::Bank first = hist_bank(kBufferA, kDelayedA);
  fc::Bank second = hist_bank(kBufferB, kDelayedB);
  second.window = 320;
  configure(bench, first, singles);
  bench.write_shadow_bank(second);
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.arm_switch(static_cast<uint64_t>(start + 6 * kUs) & kTimeMask,
                   regs::kArmNewFrame | regs::kArmGate, 4);
  bench.queue(singles);
  PortWatch watch;
  stop_polling(bench);
  drain(bench, &watch);
  bench.check();

  if (watch.arvalid_cycles || bench.h.memory.read_count) fail("read channel was used");
  if (watch.hist_aw_cycles || !bench.h.memory.counter_writes.empty()) {
    fail("histogram write issued");
  }
  for (uint64_t base : {kBufferA, kBufferB, kDelayedA, kDelayedB}) {
    if (!capture(bench.h.memory, base, kRegion).empty()) {
      fail("memory written in a histogram buffer");
    }
  }
  if (bench.last_global[fc::kCntHistIncr] || bench.last_global[fc::kCntHistSat]) {
    fail("histogram counters moved");
  }
  if (bench.actual_records.empty()) fail("no list-mode record");
  return bench.summary;
}

}  // namespace

void add_hist_tests(std::map<std::string, TestBody>& registry) {
  registry["hist_totals"] = test_hist_totals;
  registry["hist_inflight_merge"] = test_hist_inflight_merge;
  registry["hist_saturation"] = test_hist_saturation;
  registry["hist_fill_error"] = test_hist_fill_error;
  registry["hist_writeback_error"] = test_hist_writeback_error;
  registry["hist_rate"] = test_hist_rate;
  registry["hist_latency"] = test_hist_latency;
  registry["hist_reuse"] = test_hist_reuse;
  registry["hist_off"] = test_hist_off;
  registry["hist_fill_limit"] = test_hist_fill_limit;
  registry["hist_error_kinds"] = test_hist_error_kinds;
  registry["hist_worst_latency"] = test_hist_worst_latency;
}
