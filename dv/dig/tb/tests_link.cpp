#include <algorithm>
#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

void expect(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

// hits shared by a few neighbouring channels in the same cycle, at random phase
void add_hits(Bench& bench, std::mt19937_64& rng, uint64_t from, int count, uint64_t spacing,
              int most_shared) {
  std::uniform_real_distribution<double> phase(0, 1);
  uint64_t cycle = from;
  for (int i = 0; i < count; i++) {
    cycle += 1 + rng() % (2 * spacing);
    int first = static_cast<int>(rng() % kChannels);
    int shared = 1 + static_cast<int>(rng() % most_shared);
    for (int k = 0; k < shared; k++) {
      bench.pulses.add((first + k) % kChannels,
                       bench.pulse(cycle, 200 + rng() % 2500, phase(rng)));
    }
  }
}

void enable_all(Bench& bench, const dig::Settings& settings) {
  bench.start(settings, kChannels);
}

// DG1: long link stalls with correlated multi-channel hits. The sort fills, the channel queues
// overflow, and the link order must hold beat by beat
std::string test_stall_correlated(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  settings.gate = 16;
  settings.pre = 2;
  settings.inspect = 24;
  enable_all(bench, settings);
  bench.h.sink.set_random(0.7);
  uint64_t at = bench.h.cycle + 100;
  for (int i = 0; i < 6; i++) {
    uint64_t length = 100 + rng() % 1400;
    bench.h.sink.stall(at, at + length);
    at += length + 300 + rng() % 800;
  }
  add_hits(bench, rng, bench.h.cycle + 20, 700, 8, 6);
  bench.run(at - bench.h.cycle + 200);
  CheckOptions options;
  options.queue_losses = true;
  std::string summary = bench.finish(options);
  expect(bench.lost_records > 0, "the stalls never filled a channel queue");
  return summary;
}

// DG2: heartbeats fall due while singles wait in the output buffer behind a stalled link
std::string test_heartbeat_buffered(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  enable_all(bench, settings);
  uint64_t at = bench.h.cycle + 100;
  for (int i = 0; i < 60; i++) {
    uint64_t length = 10 + rng() % 50;
    bench.h.sink.stall(at, at + length);
    at += length + 20 + rng() % 40;
  }
  add_hits(bench, rng, bench.h.cycle + 20, 400, 6, 3);
  bench.run(at - bench.h.cycle + 100);
  CheckOptions options;
  options.queue_losses = true;
  return bench.finish(options);
}

// DG7: heartbeat spacing with the link always ready, ready in 9 of every 10 cycles, and ready at
// random in 90% of cycles
std::string test_heartbeat_spacing(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  enable_all(bench, settings);
  char text[200];

  add_hits(bench, rng, bench.h.cycle + 20, 150, 10, 2);
  bench.run(3000);
  uint64_t ready = bench.h.checker.max_spacing;
  if (ready > settings.heartbeat_interval + 1u)
    fail("heartbeats " + std::to_string(ready) + " cycles apart on a ready link");

  // ENABLE reaches the link in the cycle after its write, where the first heartbeat falls due,
  // and on a ready link every heartbeat leaves in the cycle after it falls due
  const unsigned interval = settings.heartbeat_interval;
  for (const LinkRecord& heartbeat : bench.link_heartbeats) {
    if ((heartbeat.cycle - bench.enable_cycle - 2) % interval != 0)
      fail("heartbeat at cycle " + std::to_string(heartbeat.cycle) + " off the schedule from " +
           std::to_string(bench.enable_cycle));
  }

  // a new interval applies from the next due cycle on
  bench.write(FC_DIG_HEARTBEAT, 5);
  size_t before = bench.link_heartbeats.size();
  bench.run(400);
  for (size_t i = before + 2; i < bench.link_heartbeats.size(); i++) {
    uint64_t gap = bench.link_heartbeats[i].cycle - bench.link_heartbeats[i - 1].cycle;
    if (gap != 5) fail("heartbeats " + std::to_string(gap) + " cycles apart after HEARTBEAT 5");
  }
  bench.write(FC_DIG_HEARTBEAT, interval);

  bench.h.checker.max_spacing = 0;
  bench.h.sink.set_bounded(10);
  add_hits(bench, rng, bench.h.cycle + 20, 150, 10, 2);
  bench.run(3000);
  uint64_t bounded = bench.h.checker.max_spacing;
  if (bounded > 16) fail("heartbeats " + std::to_string(bounded) + " cycles apart at 90% ready");

  bench.h.checker.max_spacing = 0;
  bench.h.checker.late_heartbeats = 0;
  bench.h.sink.set_random(0.9);
  add_hits(bench, rng, bench.h.cycle + 20, 150, 10, 2);
  bench.run(3000);
  std::snprintf(text, sizeof text,
                "gap %llu cycles ready, %llu at 9 in 10, %llu at random 90%% (%llu over 64 ns); ",
                static_cast<unsigned long long>(ready), static_cast<unsigned long long>(bounded),
                static_cast<unsigned long long>(bench.h.checker.max_spacing),
                static_cast<unsigned long long>(bench.h.checker.late_heartbeats));
  return text + bench.finish();
}

TestRegistration stall_correlated("stall_correlated", test_stall_correlated);
TestRegistration heartbeat_buffered("heartbeat_buffered", test_heartbeat_buffered);
TestRegistration heartbeat_spacing("heartbeat_spacing", test_heartbeat_spacing);

}  // namespace
