#include <algorithm>
#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

// Cases that the model checker of the ordering protocol found, played at the ports.

namespace {

void require(bool condition, const std::string& what) {
  if (!condition) fail("stimulus did not reach " + what);
}

// A burst fills the sort buffer with singles that are not before the watermark while the
// record that holds the watermark down is still at its input or in the collect tree. The earliest
// crossing is on the channel the round robin serves last, so it arrives behind the others.
std::string test_model_sort_overflow(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  bench.start(settings, kChannels);
  const int burst = std::min(kChannels, 40);
  uint64_t at = bench.h.cycle + 40;
  for (int round = 0; round < 20; round++) {
    double phase = (rng() % 50) / 100.0;
    for (int k = 0; k < burst; k++) {
      int channel = kChannels - burst + k;
      Pulse pulse = bench.pulse(at + round * 400, 2000, phase);
      pulse.rise = 6.0 - 4.0 * k / burst;
      pulse.decay = 30;
      bench.pulses.add(channel, pulse);
    }
  }
  bench.run(20 * 400 + 100);
  CheckOptions options;
  options.queue_losses = true;
  std::string summary = bench.finish(options);
  if (kChannels >= 64) require(bench.counts.global[dig::kSortDrop] > 0, "a sort drop");
  return summary;
}

// The merge releases a local single against the upstream term A while an upstream single
// between A and that single arrives. It must not follow the local single onto the link.
std::string test_model_late_same_cycle(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  settings.cascade_skew = 2560;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels, Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.offset = 0;
  cascade.latency = 0;
  cascade.heartbeat_period = 32 * beat::kLsbPerNs;

  for (int round = 0; round < 6; round++) {
    cascade.start(static_cast<int64_t>(bench.now_time()));
    bench.run(100);
    cascade.stop();
    for (int i = 0; i < 12; i++)
      bench.pulses.add(static_cast<int>(rng() % channels),
                       bench.pulse(bench.h.cycle + 8 * i, 400 + rng() % 1500, (rng() % 100) / 100.0));
    bench.run(40 + round * 3);

    // a heartbeat and singles just above A, among the local singles being released
    int64_t now = static_cast<int64_t>(bench.now_time());
    cascade.inject(beat::heartbeat(static_cast<uint64_t>(now - 1800)));
    for (int64_t t = now - 1700; t <= now - 1000; t += 100)
      cascade.inject(beat::single(static_cast<uint64_t>(t), 900 + round, 100, false));
    cascade.start(now);
    bench.run(300);
  }
  return bench.finish();
}

// After CASCADE_ENABLE rises the upstream term is unknown and A does not count yet, so only
// the heartbeat term of the late floor keeps an upstream single below the last heartbeat off the link
std::string test_model_heartbeat_floor(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);
  CascadeDriver& cascade = bench.h.cascade;
  bench.random_pulses(rng, channels, 12, bench.h.cycle + 20, 40);
  bench.run(500);

  bench.set_enable(true, true);
  bench.run(5);
  int64_t last = static_cast<int64_t>(bench.link_heartbeats.back().time);
  cascade.offset = 0;
  cascade.latency = 0;
  cascade.inject(beat::heartbeat(static_cast<uint64_t>(last - 3000)));
  for (int64_t t = last - 2900; t < last + 3000; t += 250)
    cascade.inject(beat::single(static_cast<uint64_t>(t), 700, 200, false));
  cascade.start(static_cast<int64_t>(bench.now_time()));
  bench.random_pulses(rng, channels, 12, bench.h.cycle + 20, 40);
  bench.run(800);
  std::string summary = bench.finish();
  require(bench.model.global[dig::kDropLate] > 0, "a late drop below the last heartbeat");
  return summary;
}

TestRegistration model_1("model_sort_overflow", test_model_sort_overflow);
TestRegistration model_2("model_late_same_cycle", test_model_late_same_cycle);
TestRegistration model_3("model_heartbeat_floor", test_model_heartbeat_floor);

}  // namespace
