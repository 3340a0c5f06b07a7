#include <algorithm>
#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

constexpr int64_t kNs = 64;

dig::Settings random_settings(std::mt19937_64& rng) {
  dig::Settings settings;
  settings.cfd_delay = 1 + rng() % 8;
  settings.cfd_fraction = 3 + rng() % 12;
  settings.pileup_delay = 1 + rng() % 2;
  settings.pre = rng() % 5;
  settings.gate = settings.pre + 8 + rng() % 24;
  settings.inspect = settings.gate + rng() % 40;
  settings.hysteresis = 8 + rng() % 32;
  settings.pileup_threshold = 60 + rng() % 100;
  settings.pileup_reject = rng() % 4 == 0;
  settings.energy_shift = rng() % 6;
  settings.baseline_shift = rng() % 3 == 0 ? 0 : 1 + rng() % 5;
  settings.heartbeat_interval = 2 + rng() % 11;
  settings.time_offset = static_cast<int32_t>(rng() % 40000) - 20000;
  return settings;
}

// Poisson pulses on every channel, some shared between neighbours, with baseline offsets
void add_traffic(Bench& bench, std::mt19937_64& rng, uint64_t from, uint64_t cycles,
                 double rate_per_cycle) {
  std::exponential_distribution<double> gap(rate_per_cycle);
  std::uniform_real_distribution<double> phase(0, 1);
  std::uniform_real_distribution<double> amplitude(120, 3000);
  double cycle = static_cast<double>(from);
  while (cycle < static_cast<double>(from + cycles)) {
    cycle += gap(rng);
    int channel = static_cast<int>(rng() % kChannels);
    int shared = rng() % 6 == 0 ? 2 + static_cast<int>(rng() % 3) : 1;
    for (int k = 0; k < shared; k++) {
      bench.pulses.add((channel + k) % kChannels,
                       bench.pulse(static_cast<uint64_t>(cycle), amplitude(rng), phase(rng)));
    }
  }
}

void run_segment(Bench& bench, std::mt19937_64& rng, uint64_t cycles, bool cascade) {
  const dig::Settings settings = random_settings(rng);
  uint64_t time = (rng() & dig::kTimeMask) & ~uint64_t{0xFF};
  bench.start(settings, kChannels, time, cascade);

  // a fine-time table off the identity on some seeds, written while enabled as software may
  if (rng() % 2) {
    std::array<int32_t, dig::kFineEntries> table;
    for (int f = 0; f < dig::kFineEntries; f++)
      table[f] = std::clamp(f + static_cast<int32_t>(rng() % 161) - 80, -512, 511);
    bench.write_fine(table);
  }
  for (int channel = 0; channel < kChannels; channel++) {
    unsigned offset = static_cast<unsigned>(rng() % 9);
    bench.pulses.baseline[channel] = static_cast<uint16_t>(196 + offset);
  }
  bench.h.sink.set_random(0.75 + 0.25 * (rng() % 100) / 100.0);
  for (uint64_t at = bench.h.cycle + rng() % 2000; at < bench.h.cycle + cycles; at += 1000 + rng() % 3000)
    bench.h.sink.stall(at, at + 20 + rng() % 400);
  if (cascade) {
    CascadeDriver& driver = bench.h.cascade;
    driver.gap_fraction = 0.2;
    driver.heartbeat_period = (16 + rng() % 40) * kNs;
    int64_t now = static_cast<int64_t>(bench.now_time());
    driver.start(now + driver.offset);
    bench.random_upstream(rng, now, static_cast<int>(cycles * 256 / (70 * kNs)), 70 * kNs, 0);
    if (rng() % 2) driver.inject((uint64_t{2} << 62) | (rng() & dig::kTimeMask));
  }
  double rate = 0.04 + 0.08 * (rng() % 100) / 100.0;
  add_traffic(bench, rng, bench.h.cycle + 20, cycles, rate);
}

// random settings, traffic, cascade and back-pressure, with a reset in the middle of it all
std::string test_random_mix(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed * 7919 + 1);
  const uint64_t cycles = kChannels >= 64 ? 8000 : 20000;

  run_segment(bench, rng, cycles, true);
  bench.run(cycles / 3 + rng() % (cycles / 3));
  bench.h.assert_reset();
  bench.h.steps(2 + rng() % 5);
  bench.pulses.clear();

  bench.h.cascade = CascadeDriver();
  run_segment(bench, rng, cycles, rng() % 2 == 0);

  // snapshots in traffic never run backward, and the final counts still match the model
  Snapshot previous = bench.snapshot();
  for (uint64_t done = 0; done < cycles; done += cycles / 4) {
    bench.run(cycles / 4);
    Snapshot next = bench.snapshot();
    for (int i = 0; i < dig::kGlobalCounts; i++) {
      if (next.global[i] < previous.global[i]) fail("global counter " + std::to_string(i) + " fell");
    }
    for (int n = 0; n < kChannels; n++) {
      for (int j = 0; j < dig::kChannelCounts; j++) {
        if (next.channel[n][j] < previous.channel[n][j])
          fail("channel " + std::to_string(n) + " counter " + std::to_string(j) + " fell");
      }
    }
    previous = next;
  }
  CheckOptions options;
  options.queue_losses = true;
  return bench.finish(options);
}

TestRegistration random_mix("random_mix", test_random_mix);

}  // namespace
