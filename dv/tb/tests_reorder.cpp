#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "probe.h"
#include "tests.h"

namespace {

constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;
constexpr uint32_t kAllLinks = 0xFFFFFFFFu;

// a switch token sorts this far ahead of its cut time
constexpr int64_t kTokenLead = 256;

uint32_t local_index(int ring, int offset) { return static_cast<uint32_t>(ring << 4 | offset); }

int64_t difference(uint64_t a, uint64_t b) {
  uint64_t step = (a - b) & kTimeMask;
  return static_cast<int64_t>(step << 16) >> 16;
}

fc::Bank window_bank(unsigned window) {
  fc::Bank bank;
  bank.control = 0x300;
  bank.radial = 256;
  bank.window = window;
  return bank;
}

ScanSingle direct_single(int link, uint32_t local, int64_t raw_time) {
  ScanSingle single;
  single.link = link;
  single.local = local;
  single.raw_time = raw_time;
  single.true_time = raw_time;
  single.energy = 2044;
  return single;
}

uint64_t calibration_word(int time_offset) {
  CalibrationEntry entry;
  entry.time_offset = time_offset;
  return entry.encode();
}

// Singles around one switch time T. Every crystal of a burst has the same time offset, so the
// calibrated order is the raw order and no single can be dropped by the reorder buffer, while
// more than 16 old-epoch singles sort after the token and force releases past its place.
struct Burst {
  int before;
  int after;
  int64_t span;
  int time_offset;
  unsigned window;
  int clusters;
  int links;
  int sparse;
  bool hold_writes;
};

// 16 singles within 0.5 ns form a take-all group of 120 pairs. Clusters just ahead of a burst
// back up the sorter, which then takes one group each time a cluster is done. Sparse singles
// between them and the burst are groups of their own, so that the sorter stops again right after
// the single that lets the token reach the reorder buffer.
constexpr int kClusterSize = 16;
constexpr int64_t kClusterLead = 30 * kNs;
constexpr int64_t kClusterSpacing = 10 * kNs;
constexpr int64_t kSparseSpacing = 100;

std::vector<ScanSingle> burst_singles(const Burst& burst, int index, int64_t time) {
  std::vector<ScanSingle> singles;
  auto link_of = [&](int i) { return (i % burst.links * 32 / burst.links + index) % 32; };
  auto local_of = [&](int i) { return local_index(4 * index + i / 16 % 4, i % 16); };
  for (int i = 0; i < burst.before; i++) {
    int64_t raw = time - burst.span + i * burst.span / burst.before;
    singles.push_back(direct_single(link_of(i), local_of(i), raw));
  }
  for (int i = 0; i < burst.after; i++) {
    int k = burst.before + i;
    singles.push_back(direct_single(link_of(k), local_of(k), time + i * burst.span / burst.after));
  }
  for (int i = 0; i < burst.sparse; i++) {
    int k = burst.before + burst.after + i;
    int64_t raw = time - burst.span - (burst.sparse - i) * kSparseSpacing;
    singles.push_back(direct_single(link_of(k), local_of(k), raw));
  }
  for (int cluster = 0; cluster < burst.clusters; cluster++) {
    int64_t first = time - kClusterLead - cluster * kClusterSpacing;
    for (int i = 0; i < kClusterSize; i++) {
      int k = burst.before + burst.after + burst.sparse + kClusterSize * cluster + i;
      singles.push_back(direct_single(link_of(k), local_of(k), first + 2 * i));
    }
  }
  return singles;
}

struct CutCheck {
  size_t singles = 0;
  size_t tokens = 0;
  size_t behind = 0;
  size_t old_after_token = 0;
};

// The calibrated stream seen by the probe must put every single on its side of the cut. An old
// single may follow the token only when a forced release let the token in late, and then below
// the cut time plus 256 LSB.
CutCheck check_cuts(Bench& bench, const std::vector<int64_t>& times) {
  CutCheck result;
  const ProbeLog& log = probe_log();
  if (log.cal.empty()) fail("probe log is empty, so fc_probe is not bound into fc_cdu");
  const auto& singles = bench.model->singles();

  std::multimap<std::pair<uint32_t, uint64_t>, size_t> by_key;
  for (size_t index : bench.model->merge_order()) {
    by_key.insert({{singles[index].crystal, singles[index].cal_time}, index});
  }
  std::vector<bool> seen(singles.size(), false);
  bool behind = false;
  for (const ProbeCal& item : log.cal) {
    if (item.token) {
      if (result.tokens == times.size()) fail("more tokens than switches");
      uint64_t cut = static_cast<uint64_t>(times[result.tokens]) & kTimeMask;
      if ((item.cal_time & kTimeMask) != cut) {
        fail("token of switch " + std::to_string(result.tokens) + " does not carry T");
      }
      result.behind += behind;
      behind = false;
      result.tokens++;
      continue;
    }
    auto range = by_key.equal_range({item.crystal, item.cal_time & kTimeMask});
    auto found = range.first;
    while (found != range.second && seen[found->second]) ++found;
    if (found == range.second) {
      fail("calibrated single of crystal " + std::to_string(item.crystal) +
           " matches no single of the model");
    }
    const fc::Single& single = singles[found->second];
    seen[found->second] = true;
    result.singles++;

    char text[160];
    if ((item.epoch & 1) != (single.epoch & 1)) {
      std::snprintf(text, sizeof text, "crystal %u raw time 0x%012llx has epoch tag %u, not %u",
                    single.crystal, static_cast<unsigned long long>(single.raw_time), item.epoch,
                    single.epoch & 1);
      fail(text);
    }
    if (single.epoch > result.tokens) {
      std::snprintf(text, sizeof text, "crystal %u of epoch %u left before its token",
                    single.crystal, single.epoch);
      fail(text);
    }
    if (single.epoch < result.tokens) {
      int64_t past = difference(single.cal_time, static_cast<uint64_t>(times[single.epoch]));
      if (past >= kTokenLead) {
        std::snprintf(text, sizeof text,
                      "crystal %u of epoch %u follows the token %lld LSB after the cut",
                      single.crystal, single.epoch, static_cast<long long>(past));
        fail(text);
      }
      result.old_after_token++;
    }
    if (result.tokens < times.size() &&
        difference(single.cal_time, static_cast<uint64_t>(times[result.tokens])) >= -kTokenLead) {
      behind = true;
    }
  }
  for (size_t index : bench.model->merge_order()) {
    if (singles[index].fate == fc::Fate::kKept && !seen[index]) {
      fail("single of crystal " + std::to_string(singles[index].crystal) +
           " never left calibration");
    }
  }
  if (result.tokens != times.size()) {
    fail("probe saw " + std::to_string(result.tokens) + " tokens for " +
         std::to_string(times.size()) + " switches");
  }
  return result;
}

std::string test_reorder_cut(const TestArgs& args) {
  Bench bench(args.seed, 32);
  bench.start();

  const Burst bursts[] = {
      // before, after, span, offset, W, clusters, links, sparse, held writes
      {20, 8, 240, 0, 512, 0, 8, 0, false},   {24, 12, 190, 200, 512, 0, 8, 0, false},
      {20, 10, 240, 100, 64, 1, 4, 0, true},  {18, 10, 240, 0, 256, 3, 8, 0, true},
      {30, 16, 200, -50, 64, 0, 16, 0, false}, {17, 17, 250, 255, 128, 2, 6, 0, true},
      {36, 12, 250, 0, 64, 5, 8, 0, true},    {44, 16, 250, 30, 64, 3, 16, 0, true},
      {16, 8, 240, 30, 64, 12, 8, 1, false},  {16, 8, 240, 30, 64, 12, 8, 2, false},
      {17, 8, 240, 30, 64, 12, 8, 1, false},  {18, 8, 240, 30, 64, 12, 8, 1, false},
      {17, 8, 240, 30, 64, 12, 8, 3, false},  {16, 8, 240, 30, 64, 10, 4, 0, false},
      {18, 8, 240, 30, 64, 14, 8, 2, false},  {20, 8, 240, 30, 64, 12, 16, 1, false},
  };
  const int count = static_cast<int>(sizeof bursts / sizeof bursts[0]);

  ScanConfig config;
  config.rate_mcps = 30;
  config.duration_us = 8.0 * (count + 1);
  config.link_mask = kAllLinks;
  Source source;
  source.x0 = 3;
  source.y0 = -5;
  config.sources = {source};
  auto background = bench.generator.generate(config, 0);

  // bursts on clear stretches of the scan, with the calibration offsets of their own crystals
  std::vector<int64_t> times;
  std::vector<ScanSingle> crafted;
  std::map<uint32_t, uint64_t> entries;
  for (int k = 0; k < count; k++) {
    int64_t time = (k + 1) * 8 * kUs;
    times.push_back(time);
    for (const ScanSingle& single : burst_singles(bursts[k], k, time)) {
      crafted.push_back(single);
      entries[single.crystal()] = calibration_word(bursts[k].time_offset);
    }
  }
  background.erase(std::remove_if(background.begin(), background.end(),
                                  [&](const ScanSingle& single) {
                                    for (int64_t time : times) {
                                      if (std::llabs(single.raw_time - time) < 250 * kNs) {
                                        return true;
                                      }
                                    }
                                    return false;
                                  }),
                   background.end());

  probe_log().clear();
  bench.set_globals(128000, 64, 43);
  bench.write_active_bank(window_bank(bursts[0].window));
  bench.load_table(background);
  bench.apb.load_table(true, {entries.begin(), entries.end()});
  for (const auto& [crystal, entry] : entries) bench.model->set_table(fc::kActive, crystal, entry);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  bench.set_skews(800 * kNs);

  // the tables take several microseconds of APB time, so the scan starts after them
  int64_t start = bench.scan_start(2500);
  for (auto* group : {&background, &crafted}) {
    for (auto& single : *group) {
      single.raw_time += start;
      single.true_time += start;
    }
  }
  for (auto& time : times) time += start;

  bench.set_link_enable(kAllLinks);
  std::vector<ScanSingle> singles = background;
  singles.insert(singles.end(), crafted.begin(), crafted.end());
  std::stable_sort(singles.begin(), singles.end(), [](const ScanSingle& a, const ScanSingle& b) {
    return a.raw_time < b.raw_time;
  });
  bench.queue(singles);

  // The write channel is held while the merge passes a burst with clusters, so that the stall
  // reaches back to the reorder buffer as the token arrives.
  auto& memory = bench.h.memory;
  const double aw_rate = memory.aw_ready_rate, w_rate = memory.w_ready_rate;
  auto step = [&]() {
    bench.run(16);
    int64_t now = bench.h.now_time();
    bool hold = false;
    for (int k = 0; k < count; k++) {
      int64_t reach = times[k] + bench.max_skew();
      hold |= bursts[k].hold_writes && now >= reach - 500 * kNs && now < reach + 1 * kUs;
    }
    memory.aw_ready_rate = hold ? 0 : aw_rate;
    memory.w_ready_rate = hold ? 0 : w_rate;
  };
  bench.h.watchdog_limit = 200000;

  // each switch is armed about 1 us before the first link reaches its T, once the one before is
  // done
  fc::Bank current = bench.active_bank;
  for (int k = 0; k < count; k++) {
    while (bench.h.now_time() < times[k] - 1 * kUs - bench.max_skew()) step();
    if (bench.h.now_time() > times[k] - 150 * kNs) {
      fail("switch " + std::to_string(k) + " armed too late, the one before was still busy");
    }
    fc::Bank next = window_bank(k + 1 < count ? bursts[k + 1].window : 256);

    // the shadow bank holds a copy of the active bank once the previous switch is done
    bench.shadow_bank = current;
    bench.write_shadow_bank(next);
    bench.arm_switch(static_cast<uint64_t>(times[k]) & kTimeMask, regs::kArmGate,
                     0x200 + static_cast<unsigned>(k));
    while (bench.apb.read(regs::kStatus) & regs::kStatusBusy) {
      if (bench.h.now_time() > times[k] + bench.max_skew() + 20 * kUs) {
        fail("switch " + std::to_string(k) + " not done 20 us after every link passed its T");
      }
      step();
    }
    current = next;
  }

  // the held writes and the 120-pair groups delay events on purpose
  CheckOptions options;
  options.latency_target = false;
  bench.drain();
  bench.check(options);
  for (const auto& sw : bench.model->switches()) {
    if (!sw.fired || sw.late) fail("a switch did not fire on time in the model");
  }
  CutCheck cuts = check_cuts(bench, times);
  if (cuts.behind == 0) fail("no token was placed behind a single released past its cut");

  char text[160];
  std::snprintf(text, sizeof text,
                " switches=%d tokens behind a released single=%zu old singles after the "
                "token=%zu checked=%zu",
                count, cuts.behind, cuts.old_after_token, cuts.singles);
  return bench.summary + text;
}

}  // namespace

void add_reorder_tests(std::map<std::string, TestBody>& registry) {
  registry["reorder_cut"] = test_reorder_cut;
}
