#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "probe.h"
#include "tests.h"

namespace {

constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;
constexpr uint64_t kRingBase = 0x0050000000ull;
constexpr uint32_t kRingSize = 64 * 1024;

uint32_t local_index(int ring, int offset) { return static_cast<uint32_t>(ring << 4 | offset); }

uint32_t spread_mask(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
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

void configure(Bench& bench, const fc::Bank& bank, const std::vector<ScanSingle>& singles) {
  bench.set_globals(static_cast<uint32_t>(kSkewBound), 64, 43);
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
}

void start_scan(Bench& bench, std::vector<ScanSingle>& singles, uint32_t mask) {
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  bench.queue(singles);
}

size_t model_records(const Bench& bench, fc::RecordKind kind) {
  size_t count = 0;
  for (const auto& record : bench.model->records()) count += record.kind == kind;
  return count;
}

// window range ends

// Each case holds prompt pairs 0, 1, W - 1, W and W + 1 apart, and for D above W four singles
// at t0 - D - 1, t0 - D, t0 - D + W - 1 and t0 - D + W before an opener at t0. With D equal to W
// the pair exactly W apart is a delayed event instead, so only the pairs are sent.
struct WindowCase {
  uint32_t window;
  uint32_t delay;
};

std::string test_window_range(const TestArgs& args) {
  const WindowCase cases[] = {{64, 64}, {64, 6400}, {512, 512}, {512, 64000}};
  std::string summary;
  for (const WindowCase& c : cases) {
    Bench bench(args.seed, 4);
    bench.generator.realistic_calibration = false;
    bench.start();
    const bool delayed_built = (bench.build_register >> 9) & 1;
    auto& generator = bench.generator;
    const int64_t window = c.window;
    const int64_t delay = c.delay;

    std::vector<ScanSingle> singles;
    int64_t t = 0;
    const int64_t steps[] = {0, 1, window - 1, window, window + 1};
    for (int64_t step : steps) {
      t += 3 * kUs;
      singles.push_back(generator.make_single(0, local_index(20, 4), t, 511));
      singles.push_back(generator.make_single(2, local_index(22, 9), t + step, 511));
    }
    if (delay > window) {
      const int64_t offsets[] = {-1, 0, window - 1, window};
      for (int64_t offset : offsets) {
        t += 3 * kUs;
        singles.push_back(generator.make_single(2, local_index(41, 2), t - delay + offset, 505));
        singles.push_back(generator.make_single(0, local_index(43, 12), t, 515));
      }
    }
    sort_by_raw(singles);

    fc::Bank bank;
    bank.control = 0x300 | fc::kTakeAll;
    bank.radial = 256;
    bank.window = c.window;
    bank.delay = c.delay;
    configure(bench, bank, singles);
    bench.set_skews(300 * kNs);
    start_scan(bench, singles, 0xF);
    bench.drain();
    bench.check();

    const size_t prompts = model_records(bench, fc::kRecPrompt);
    const size_t delayeds = model_records(bench, fc::kRecDelayed);
    const size_t expected_delayeds = !delayed_built ? 0 : delay > window ? 2 : 1;
    if (prompts != 3 || delayeds != expected_delayeds) {
      fail("model gives " + std::to_string(prompts) + " prompts and " + std::to_string(delayeds) +
           " delayeds at W=" + std::to_string(c.window) + " D=" + std::to_string(c.delay));
    }
    summary += "W=" + std::to_string(c.window) + " D=" + std::to_string(c.delay) + ": " +
               bench.summary + "; ";
  }
  return summary;
}

// rated sort rate

std::vector<Source> phantom() {
  Source point;
  point.x0 = 3;
  point.y0 = 7;
  point.z0 = -1;
  point.weight = 2;
  Source line;
  line.line = true;
  line.x0 = -14;
  line.y0 = 4;
  line.z0 = -6;
  line.x1 = 10;
  line.y1 = -9;
  line.z1 = 5;
  return {point, line};
}

// 380 Mcps with the full skew bound, list mode only, where nothing may be lost and every record
// must meet the latency target
std::string test_rate_380(const TestArgs& args) {
  const int links = args.links ? args.links : 32;
  const uint32_t mask = spread_mask(links);
  constexpr double kRateMcps = 380;
  constexpr double kDurationUs = 30;
  Bench bench(args.seed, links);
  bench.start();

  ScanConfig config;
  config.rate_mcps = kRateMcps;
  config.duration_us = kDurationUs;
  config.sources = phantom();
  config.link_mask = mask;
  auto singles = bench.generator.generate(config, 0);

  fc::Bank bank;
  bank.control = 0x300 | fc::kTakeAll;
  bank.radial = 256;
  bank.tof_bins = 16;
  bank.tof_half = 200;
  bank.tof_recip = 65536 / 25;
  configure(bench, bank, singles);
  bench.set_skews(kSkewBound);
  bench.h.time_base = 0x00003C3C3C3C0000LL - cycles_to_lsb(static_cast<int64_t>(bench.h.cycle));
  start_scan(bench, singles, mask);

  // merge and calibration output per 1,000-cycle window
  constexpr uint64_t kRateWindow = 1000;
  probe_log().clear();
  size_t merged_peak = 0, calibrated_peak = 0;
  size_t merged_start = 0, calibrated_start = 0;
  uint64_t window_end = bench.h.cycle + kRateWindow;
  auto model_cycle = bench.h.on_cycle;
  bench.h.on_cycle = [&](uint64_t cycle, uint32_t tvalid, uint32_t tready) {
    model_cycle(cycle, tvalid, tready);
    if (cycle < window_end) return;
    merged_peak = std::max(merged_peak, probe_log().merged.size() - merged_start);
    calibrated_peak = std::max(calibrated_peak, probe_log().cal.size() - calibrated_start);
    merged_start = probe_log().merged.size();
    calibrated_start = probe_log().cal.size();
    window_end = cycle + kRateWindow;
  };

  CheckOptions options;
  options.full_skew = true;
  options.latency_target = false;
  bench.drain();
  bench.h.on_cycle = model_cycle;
  bench.check(options);

  for (const fc::Single& single : bench.model->singles()) {
    if (single.fate == fc::Fate::kLate || single.fate == fc::Fate::kNoReference) {
      fail("the model drops a single as late or unreferenced");
    }
  }
  const auto& counters = bench.last_global;
  for (unsigned index : {regs::kCntLate, regs::kCntReorderDrop, regs::kCntHistoryLost,
                         regs::kCntRecordsDropped, regs::kCntRecordsLost}) {
    if (counters[index]) fail("loss counter " + std::to_string(index) + " is not zero");
  }

  // list-mode records written per 1,000-cycle window
  std::map<uint64_t, size_t> written;
  for (const auto& write : bench.h.memory.list_writes) {
    written[write.cycle / kRateWindow] += static_cast<size_t>(__builtin_popcount(write.strb)) / 8;
  }
  size_t written_peak = 0;
  for (const auto& [window, records] : written) written_peak = std::max(written_peak, records);

  char text[200];
  std::snprintf(text, sizeof text,
                " rate %.0f Mcps, peak merge %.3f and calibration %.3f singles a cycle, list mode "
                "%.3f records a cycle",
                singles.size() / kDurationUs, static_cast<double>(merged_peak) / kRateWindow,
                static_cast<double>(calibrated_peak) / kRateWindow,
                static_cast<double>(written_peak) / kRateWindow);
  if (bench.latency().max_ns > 2500.0) {
    char latency[64];
    std::snprintf(latency, sizeof latency, "latency %.0f ns over the 2500 ns target, no loss,",
                  bench.latency().max_ns);
    fail(latency + std::string(text));
  }
  return bench.summary + text;
}

}  // namespace

void add_release_tests(std::map<std::string, TestBody>& registry) {
  registry["window_range"] = test_window_range;
  registry["rate_380"] = test_rate_380;
}
