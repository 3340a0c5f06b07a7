#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

// A short pulse window keeps the sweep short. A high fraction lets the CFD find a crossing for a
// pulse that sits on the tail of another.
dig::Settings pair_settings() {
  dig::Settings settings;
  settings.gate = 20;
  settings.pre = 3;
  settings.inspect = 48;
  settings.cfd_delay = 2;
  settings.cfd_fraction = 12;
  return settings;
}

uint64_t total(const Bench& bench, dig::ChannelCount count) {
  uint64_t sum = 0;
  for (const auto& unit : bench.model.units) sum += unit.counts[count];
  return sum;
}

void require(bool condition, const std::string& what) {
  if (!condition) fail("stimulus did not reach " + what);
}

// Pairs on every channel in turn, the second pulse sep samples after the first, for every
// sep from 0 to twice INSPECT. Each pair starts well after the previous one has settled.
std::string run_pair_sweep(const TestArgs& args, bool reject) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  std::uniform_real_distribution<double> amplitude(300, 1800);
  dig::Settings settings = pair_settings();
  settings.pileup_reject = reject;
  // the seed picks the CFD and differentiator delays, the re-arm hold and the shape check
  settings.cfd_delay = 1 + args.seed % 8;
  settings.pileup_delay = 1 + (args.seed / 8) % 2;
  settings.rearm_hold = (args.seed / 16) % 4;
  if ((args.seed / 64) % 2) {
    // about the ratio of an isolated pulse of this shape, so that the check goes both ways
    settings.shape_ratio = 150;
    settings.shape_margin = 0;
  }
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);

  const unsigned last = 2 * settings.inspect;
  const uint64_t period = last + 160;
  uint64_t origin = bench.h.cycle + 40;
  for (unsigned sep = 0; sep <= last; sep++) {
    int channel = static_cast<int>(sep % channels);
    uint64_t first = origin + (sep / channels) * period;
    bench.pulses.add(channel, bench.pulse(first, amplitude(rng), phase(rng)));
    bench.pulses.add(channel, bench.pulse(first + sep, amplitude(rng), phase(rng)));
  }
  bench.h.sink.set_random(0.9);
  bench.run(((last + channels) / channels) * period + 50);
  std::string summary = bench.finish();

  require(total(bench, dig::kPileupLoss) > 0, "a second edge inside the gate");
  require(total(bench, dig::kFlagged) > 0, "a flagged pulse");
  return summary;
}

std::string test_pileup_pairs(const TestArgs& args) { return run_pair_sweep(args, false); }
std::string test_pileup_pairs_reject(const TestArgs& args) { return run_pair_sweep(args, true); }

// One pair per row of the pile-up table, each on its own channel, with the second edge placed
// from the first trigger: t + 2 (ignored), t + 6 (inside the gate), t + 30 (after the gate,
// trigger still disarmed by the tail), t + 60 (after INSPECT, sitting on a tail), and t + 120
// (clear). A last channel has a pulse that starts on a raised baseline below threshold.
std::string test_pileup_rows(const TestArgs& args) {
  Bench bench(args.seed);
  dig::Settings settings = pair_settings();
  bench.start(settings, std::min(kChannels, 8));
  const uint64_t seps[] = {2, 6, 30, 60, 120};
  uint64_t origin = bench.h.cycle + 40;

  for (int round = 0; round < 4; round++) {
    uint64_t base = origin + round * 400;
    double phase = 0.25 * round;
    for (int row = 0; row < 5; row++) {
      // A slow decay keeps the first pulse's tail above the re-arm level for a while. It also
      // keeps the recovery of p after each peak below PILEUP, which would otherwise be an edge.
      Pulse first = bench.pulse(base, 1500, phase);
      first.decay = 30;
      Pulse second = bench.pulse(base + seps[row], 900, 1 - phase);
      second.decay = 30;
      bench.pulses.add(row, first);
      bench.pulses.add(row, second);
    }
    // a step below threshold, then a pulse on it
    Pulse step = bench.pulse(base, 50, 0);
    step.rise = 1;
    step.decay = 1e9;
    step.length = 40;
    if (kChannels > 5) {
      bench.pulses.add(5, step);
      bench.pulses.add(5, bench.pulse(base + 20, 700, phase));
    }
  }
  bench.run(4 * 400 + 100);
  std::string summary = bench.finish();

  const auto& units = bench.model.units;
  require(units[1].counts[dig::kPileupLoss] == 4, "a pile-up loss in every round");
  require(units[2].counts[dig::kTriggers] == 8 && units[2].counts[dig::kFlagged] == 8,
          "a split pair after the gate");
  require(units[4].counts[dig::kFlagged] == 0, "a clean pair");
  if (kChannels > 5) require(units[5].counts[dig::kFlagged] == 4, "a pulse on a raised baseline");
  return summary;
}

// samples placed so that c = 16 s[n - D] - F s[n] is exactly zero, on its own and before the rise
void place(Bench& bench, int channel, uint64_t cycle, const std::vector<int>& signal) {
  std::vector<uint16_t> values;
  for (int s : signal) values.push_back(static_cast<uint16_t>(200 + s));
  bench.pulses.set_samples(channel, cycle, values);
}

std::string test_cfd_zero(const TestArgs& args) {
  Bench bench(args.seed);
  dig::Settings settings;
  // steps of the placed rise would otherwise count as second edges
  settings.pileup_threshold = 1000;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);

  // D = 2, F = 8: zero where s[n] = 2 s[n - 2]
  uint64_t at = bench.h.cycle + 40;
  const std::vector<std::vector<int>> two = {
      {100, 150, 200, 300, 400, 350, 300, 200, 100, 50},
      {100, 200, 200, 400, 450, 500, 400, 300, 200, 100},
      {64, 64, 128, 128, 256, 300, 200, 100, 50},
  };
  for (int round = 0; round < 3; round++) {
    for (int channel = 0; channel < channels; channel++) {
      place(bench, channel, at + round * 150 + channel * 3, two[(channel + round) % two.size()]);
    }
  }
  bench.run(3 * 150 + 80);

  // D = 3, F = 12: zero where 3 s[n] = 4 s[n - 3]
  bench.settle();
  bench.set_enable(false);
  bench.run(20);
  settings.cfd_delay = 3;
  settings.cfd_fraction = 12;
  bench.write_settings(settings);
  bench.set_enable(true);
  at = bench.h.cycle + 40;
  for (int channel = 0; channel < channels; channel++) {
    place(bench, channel, at + channel * 7, {150, 200, 240, 200, 150, 100, 50});
    place(bench, channel, at + 150 + channel * 7, {90, 120, 180, 120, 160, 240, 200, 100});
  }
  bench.run(400);
  std::string summary = bench.finish();

  size_t zero = std::count_if(bench.model.records.begin(), bench.model.records.end(),
                              [](const dig::Record& r) { return r.cfd_before == 0; });
  require(zero >= static_cast<size_t>(channels), "a crossing from exactly zero");
  return summary;
}

// error rows of the channel: a trigger without a crossing, saturation, and second edges that
// cannot become records
std::string test_channel_errors(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);

  uint64_t at = bench.h.cycle + 40;
  for (int channel = 0; channel < channels; channel++) {
    bench.pulses.add(channel, bench.pulse(at + channel * 5, 5000, 0.1 * channel));
    bench.pulses.add(channel, bench.pulse(at + 200 + channel * 5, 900, 0.3));
    bench.pulses.add(channel, bench.pulse(at + 205 + channel * 5, 900, 0.6));
  }
  bench.run(400);

  // a gate that ends at the trigger holds no crossing
  bench.settle();
  bench.set_enable(false);
  bench.run(20);
  settings.gate = 3;
  settings.pre = 2;
  settings.inspect = 10;
  bench.write_settings(settings);
  bench.set_enable(true);
  at = bench.h.cycle + 40;
  for (int channel = 0; channel < channels; channel++)
    bench.pulses.add(channel, bench.pulse(at + channel * 9, 800, 0.5));
  bench.run(200);
  std::string summary = bench.finish();

  require(total(bench, dig::kSaturated) == static_cast<uint64_t>(channels), "saturation");
  require(total(bench, dig::kNoCrossing) >= static_cast<uint64_t>(channels), "no crossing");
  require(total(bench, dig::kPileupLoss) >= static_cast<uint64_t>(channels), "a pile-up loss");
  return summary;
}

// A window that ends before any crossing, so that no pulse makes a record. An isolated pulse is a
// trigger without a crossing, and a pulse flagged by a second edge is a pile-up loss.
std::string test_pileup_no_crossing(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings;
  settings.gate = 8;
  settings.pre = 2;
  settings.inspect = 16;
  settings.cfd_delay = 6;
  settings.rearm_hold = args.seed % 4;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);

  // a one-sample rise leaves the first pulse falling when the second one lands in its gate
  const int rounds = 6;
  uint64_t origin = bench.h.cycle + 40;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++) {
      uint64_t at = origin + round * 150 + channel * 5;
      double shift = phase(rng);
      Pulse first = bench.pulse(at, 800, shift);
      first.rise = 1;
      bench.pulses.add(channel, first);
      if (round % 2 == 0) continue;
      Pulse second = bench.pulse(at + 3, 900, shift);
      second.rise = 1;
      bench.pulses.add(channel, second);
    }
  }
  bench.run(rounds * 150 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    const dig::ChannelCounts& counts = bench.model.units[channel].counts;
    std::string name = "channel " + std::to_string(channel) + " ";
    if (counts[dig::kSent] != 0) fail(name + "sent a record from a window without a crossing");
    if (counts[dig::kNoCrossing] != rounds / 2) fail(name + "did not count each isolated pulse without a crossing");
    if (counts[dig::kPileupLoss] < rounds) fail(name + "did not count each piled-up pulse without a crossing as a loss");
  }
  return summary;
}

// the widest and the narrowest pulse settings, with tracked baselines and a raised input level
std::string test_channel_extremes(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  const int channels = std::min(kChannels, 8);
  dig::Settings wide;
  wide.gate = 63;
  wide.pre = 7;
  wide.inspect = 127;
  wide.cfd_delay = 8;
  wide.cfd_fraction = 15;
  wide.pileup_delay = 2;
  wide.energy_shift = 0;
  wide.baseline_shift = 7;
  wide.hysteresis = 4095;
  bench.start(wide, channels);
  for (int channel = 0; channel < channels; channel++) bench.pulses.baseline[channel] = 203;
  bench.random_pulses(rng, channels, 60, bench.h.cycle + 100, 60);
  bench.run(60 * 60 + 200);
  bench.settle();
  bench.set_enable(false);
  bench.run(50);

  dig::Settings narrow;
  narrow.gate = 1;
  narrow.pre = 0;
  narrow.inspect = 1;
  narrow.cfd_delay = 1;
  narrow.cfd_fraction = 1;
  narrow.pileup_delay = 1;
  narrow.energy_shift = 15;
  narrow.baseline_shift = 1;
  narrow.hysteresis = 0;
  narrow.pileup_threshold = 4095;
  bench.write_settings(narrow);
  bench.set_enable(true);
  bench.random_pulses(rng, channels, 60, bench.h.cycle + 20, 30);
  bench.run(60 * 30 + 100);
  std::string summary = bench.finish();
  require(total(bench, dig::kTriggers) > 100, "triggers under both settings");
  return summary;
}

// The first pulse re-arms on its tail, which ends from about 60 so that the differentiator leaves
// a deep valley. The second pulse's first sample of 56 then makes a pile-up edge below the
// threshold, which starts a pulse at t by rule 4, and its trigger follows at t + k for k of 1, 2
// and 3. Only the trigger at t + 3 starts a third pulse. No window of one sample holds a
// crossing, so every pulse ends as a pile-up loss.
std::string test_pileup_edge_trigger(const TestArgs& args) {
  Bench bench(args.seed);
  dig::Settings settings;
  settings.cfd_delay = 8;
  settings.cfd_fraction = 11;
  settings.pileup_delay = 2;
  settings.gate = 1;
  settings.pre = 0;
  settings.inspect = 127;
  settings.hysteresis = 55;
  settings.rearm_hold = 2;
  settings.pileup_threshold = 84;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);

  const int rounds = 6;
  const uint64_t origin = bench.h.cycle + 40;
  std::vector<uint64_t> pulses(channels, 0);
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++) {
      const unsigned late = 1 + static_cast<unsigned>(round + channel) % 3;
      const double first = 800 + 300 * static_cast<double>((round + channel + args.seed) % 5);
      const double second = 600 + 400 * static_cast<double>((round + 2 * channel + args.seed) % 4);

      std::vector<int> signal;
      for (double part : {0.3, 0.7}) signal.push_back(static_cast<int>(part * first));
      for (int j = 0; std::lround(first * std::exp(-j / 10.0)) > 57; j++)
        signal.push_back(static_cast<int>(std::lround(first * std::exp(-j / 10.0))));
      signal.insert(signal.end(), 3, 0);
      const std::vector<int> start = {56, 60, 63};
      signal.insert(signal.end(), start.begin(), start.begin() + late);
      for (double part : {0.4, 0.8}) signal.push_back(static_cast<int>(part * second));
      for (int j = 0; std::lround(second * std::exp(-j / 10.0)) > 0; j++)
        signal.push_back(static_cast<int>(std::lround(second * std::exp(-j / 10.0))));
      place(bench, channel, origin + round * 300 + channel * 5, signal);
      pulses[channel] += late < 3 ? 2 : 3;
    }
  }
  bench.run(rounds * 300 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    const dig::ChannelCounts& counts = bench.counts.channel[channel];
    if (counts[dig::kTriggers] != pulses[channel] || counts[dig::kPileupLoss] != pulses[channel])
      fail("channel " + std::to_string(channel) + " counted " +
           std::to_string(counts[dig::kTriggers]) + " triggers and " +
           std::to_string(counts[dig::kPileupLoss]) + " pile-up losses, " +
           std::to_string(pulses[channel]) + " of each are due");
  }
  return summary;
}

TestRegistration pileup_pairs("pileup_pairs", test_pileup_pairs);
TestRegistration channel_extremes("channel_extremes", test_channel_extremes);
TestRegistration pileup_pairs_reject("pileup_pairs_reject", test_pileup_pairs_reject);
TestRegistration pileup_rows("pileup_rows", test_pileup_rows);
TestRegistration cfd_zero("cfd_zero", test_cfd_zero);
TestRegistration channel_errors("channel_errors", test_channel_errors);
TestRegistration pileup_no_crossing("pileup_no_crossing", test_pileup_no_crossing);
TestRegistration pileup_edge_trigger("pileup_edge_trigger", test_pileup_edge_trigger);

}  // namespace
