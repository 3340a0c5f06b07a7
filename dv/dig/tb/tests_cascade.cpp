#include <algorithm>
#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

constexpr int64_t kNs = 64;

void expect(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

int local_channels() { return kChannels < 8 ? kChannels : 8; }

uint64_t global(const Bench& bench, dig::GlobalCount count) { return bench.model.global[count]; }

// upstream at about 16 M singles/s with gaps in tvalid, local pulses, and back-pressure
std::string test_cascade_merge(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  bench.start(settings, local_channels(), Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.gap_fraction = 0.3;
  cascade.start(static_cast<int64_t>(bench.now_time()) + cascade.offset);
  bench.random_upstream(rng, static_cast<int64_t>(bench.now_time()), 300, 62 * kNs);
  bench.random_pulses(rng, local_channels(), 150, bench.h.cycle + 20, 30);
  bench.h.sink.set_random(0.9);
  bench.run(5200);
  std::string summary = bench.finish();
  expect(bench.model.upstream.size() > 250, "too few upstream singles passed");
  return summary;
}

// drops on arrival, and beats discarded uncounted while the input is not active
std::string test_cascade_errors(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  bench.start(settings, local_channels());
  CascadeDriver& cascade = bench.h.cascade;
  int64_t now = static_cast<int64_t>(bench.now_time());

  // inactive: taken and discarded
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 20, 40 * kNs);
  bench.run(600);
  expect(cascade.log.size() > 10, "cascade input did not accept beats while inactive");
  cascade.stop();
  bench.run(20);

  // active: a single before the first heartbeat, then errors among good traffic
  bench.set_enable(true, true);
  now = static_cast<int64_t>(bench.now_time());
  cascade.inject(beat::single(static_cast<uint64_t>(now - 500), 600, 100, false));
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 200, 30 * kNs);
  bench.random_pulses(rng, local_channels(), 60, bench.h.cycle + 20, 40);
  cascade.gap_fraction = 0.2;
  bench.h.sink.set_random(0.85);
  for (int round = 0; round < 8; round++) {
    bench.run(250);
    uint64_t last = static_cast<uint64_t>(cascade.last_sent());
    switch (round % 4) {
      case 0:
        cascade.inject((uint64_t{2} << 62) | last);
        break;
      case 1:
        cascade.inject(beat::heartbeat(last - 3000));
        break;
      case 2:
        cascade.inject(beat::single(last - 2000, 700, 50, false));
        break;
      case 3:
        cascade.inject((uint64_t{3} << 62) | 0x123);
        break;
    }
  }
  bench.run(600);
  std::string summary = bench.finish();
  expect(global(bench, dig::kDropReserved) == 4, "reserved drops not reached");
  expect(global(bench, dig::kDropNoReference) == 1, "no-reference drop not reached");
  expect(global(bench, dig::kDropBackward) == 4, "backward drops not reached");
  return summary;
}

// DG3: the upstream stops for longer than CASCADE_SKEW, then sends its backlog, which is late,
// and resumes
std::string test_cascade_stop(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  // the upstream's singles arrive about 700 ns after their time, well inside this
  settings.cascade_skew = 80000;
  bench.start(settings, local_channels(), Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  int64_t now = static_cast<int64_t>(bench.now_time());
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 60, 60 * kNs);
  bench.random_pulses(rng, local_channels(), 200, bench.h.cycle + 20, 40);
  bench.h.sink.set_random(0.9);
  bench.run(1200);

  // silent for 2,000 cycles while its singles pile up
  cascade.stop();
  now = static_cast<int64_t>(bench.now_time());
  bench.random_upstream(rng, now, 30, 200 * kNs);
  bench.run(2000);
  cascade.start(cascade.last_sent());
  bench.run(300);

  // fresh singles after the backlog
  now = static_cast<int64_t>(bench.now_time());
  bench.random_upstream(rng, now, 60, 60 * kNs);
  bench.run(4000);
  std::string summary = bench.finish();
  expect(global(bench, dig::kDropLate) >= 20, "backlog not dropped as late");
  return summary;
}

// DG3: the cascade is enabled and no upstream digitizer ever sends
std::string test_cascade_never(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  settings.cascade_skew = 60000;
  bench.start(settings, local_channels(), Bench::kStartTime, true);
  bench.random_pulses(rng, local_channels(), 100, bench.h.cycle + 20, 40);
  bench.h.sink.set_random(0.9);
  bench.run(4200);
  std::string summary = bench.finish();
  expect(bench.link_heartbeats.size() > 200, "heartbeats did not start");
  return summary;
}

// DG3: the digitizer is disabled, module time moves on by more than 2^37 LSB, and the cascade is
// enabled again. The input must wait for a heartbeat and not extend from the stale time.
std::string test_cascade_reenable(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  bench.start(settings, local_channels(), Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  int64_t now = static_cast<int64_t>(bench.now_time());
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 40, 50 * kNs);
  bench.random_pulses(rng, local_channels(), 30, bench.h.cycle + 20, 40);
  bench.run(1500);

  // CASCADE_ENABLE alone cleared and set again
  cascade.stop();
  bench.set_enable(true, false);
  bench.run(50);
  bench.set_enable(true, true);
  bench.run(5);
  now = static_cast<int64_t>(bench.now_time());
  cascade.inject(beat::single(static_cast<uint64_t>(now - 20000), 800, 10, false));
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 40, 50 * kNs);
  bench.run(1500);

  // a jump of 2^37 + 2^30 LSB while disabled
  bench.settle();
  cascade.stop();
  bench.set_enable(false);
  bench.run(100);
  uint64_t later = (bench.now_time() + (uint64_t{1} << 37) + (uint64_t{1} << 30)) & dig::kTimeMask;
  bench.load_time(later & ~uint64_t{0xFF});
  bench.run(20);
  now = static_cast<int64_t>(bench.now_time());
  // extended from the stale reference, this single would pass 2^37 LSB early
  cascade.inject(beat::single(static_cast<uint64_t>(now - 10000), 801, 20, false));
  bench.set_enable(true, true);
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 60, 50 * kNs);
  bench.random_pulses(rng, local_channels(), 40, bench.h.cycle + 20, 40);
  bench.run(2500);
  std::string summary = bench.finish();
  expect(global(bench, dig::kDropNoReference) == 2, "singles before a heartbeat not dropped");
  return summary;
}

// Long link stalls with the upstream at full rate: the cascade FIFO fills and holds the upstream
// off, its singles fall behind module time, and those that fall below A are dropped as late
std::string test_cascade_stall(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  settings.cascade_skew = 80000;
  bench.start(settings, local_channels(), Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.gap_fraction = 0.1;
  int64_t now = static_cast<int64_t>(bench.now_time());
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now, 500, 60 * kNs);
  bench.random_pulses(rng, local_channels(), 250, bench.h.cycle + 20, 30);
  bench.h.sink.set_random(0.8);
  uint64_t at = bench.h.cycle + 200;
  for (int i = 0; i < 6; i++) {
    uint64_t length = 100 + rng() % 700;
    bench.h.sink.stall(at, at + length);
    at += length + 400 + rng() % 600;
  }
  bench.run(std::max<uint64_t>(at - bench.h.cycle, 7600) + 200);
  CheckOptions options;
  options.queue_losses = true;
  return bench.finish(options);
}

// Identical pulses on every channel give singles of one time, which leave in crystal index order.
// Two channels share a crystal index, and upstream singles of the same time take the lowest index,
// the highest, and that of a local single, where the upstream one goes first.
std::string test_tie_order(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  const int channels = local_channels();
  bench.start(settings, channels, Bench::kStartTime, true);
  dig::ChannelSettings twin;
  twin.enable = true;
  twin.baseline = 200;
  twin.crystal = Bench::crystal_of(channels - 2);
  bench.write_channel(channels - 1, twin);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.start(static_cast<int64_t>(bench.now_time()) + cascade.offset);

  const int bursts = 12;
  uint64_t at = bench.h.cycle + 40;
  for (int burst = 0; burst < bursts; burst++) {
    Pulse pulse = bench.pulse(at + burst * 300, 500 + rng() % 2000, (rng() % 100) / 100.0);
    for (int channel = 0; channel < channels; channel++) bench.pulses.add(channel, pulse);
  }

  // upstream singles are added as soon as the model knows the burst's time
  size_t seen = 0;
  int added = 0;
  while (bench.h.cycle < at + bursts * 300 + 200) {
    bench.run(1);
    for (; seen < bench.model.local.size(); seen++) {
      const dig::Single& local = bench.model.local[seen];
      if (local.channel != 0) continue;
      int64_t time = static_cast<int64_t>(local.time);
      for (unsigned crystal : {0u, Bench::crystal_of(3), 1023u})
        cascade.add(CascadeSingle{time, crystal, 77, false});
      added++;
    }
  }
  std::string summary = bench.finish();
  if (added != bursts) fail("stimulus did not reach every burst");
  return summary;
}

TestRegistration cascade_merge("cascade_merge", test_cascade_merge);
TestRegistration tie_order("tie_order", test_tie_order);
TestRegistration cascade_stall("cascade_stall", test_cascade_stall);
TestRegistration cascade_errors("cascade_errors", test_cascade_errors);
TestRegistration cascade_stop("cascade_stop", test_cascade_stop);
TestRegistration cascade_never("cascade_never", test_cascade_never);
TestRegistration cascade_reenable("cascade_reenable", test_cascade_reenable);

}  // namespace
