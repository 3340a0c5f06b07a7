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

// cycle of a time in the base of the run, counted back from the last cycle driven
uint64_t cycle_of(const Bench& bench, uint64_t time) {
  int64_t back = dig::time_diff(bench.now_time(), time) / dig::kCycleLsb;
  return bench.h.cycle - 1 - static_cast<uint64_t>(back);
}

// beats accepted in the cycles from first up to, not including, last
uint64_t beats_between(const Bench& bench, uint64_t first, uint64_t last) {
  const std::vector<LinkRecord>& log = bench.h.checker.log;
  return static_cast<uint64_t>(std::count_if(log.begin(), log.end(), [&](const LinkRecord& r) {
    return r.cycle >= first && r.cycle < last;
  }));
}

// HEARTBEAT 1 is refused while enabled and the schedule keeps its interval. At the shortest
// interval of 2, isolated pulses on four channels and a ready link, every single leaves while
// ENABLE is still set and within the latency bound.
std::string test_heartbeat_shortest(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  std::uniform_real_distribution<double> amplitude(300, 2000);
  dig::Settings settings;
  const int channels = std::min(kChannels, 4);
  bench.start(settings, channels);
  bench.run(40);

  bench.write_refused(FC_DIG_HEARTBEAT, 1);
  expect(bench.read(FC_DIG_HEARTBEAT) == settings.heartbeat_interval,
         "refused HEARTBEAT 1 took effect");
  size_t before = bench.link_heartbeats.size();
  bench.run(200);
  for (size_t i = before + 1; i < bench.link_heartbeats.size(); i++) {
    uint64_t gap = bench.link_heartbeats[i].cycle - bench.link_heartbeats[i - 1].cycle;
    if (gap != settings.heartbeat_interval)
      fail("heartbeats " + std::to_string(gap) + " cycles apart after a refused HEARTBEAT 1");
  }

  const unsigned interval = 2;
  bench.write(FC_DIG_HEARTBEAT, interval);
  bench.run(20);
  bench.h.checker.max_spacing = 0;

  const int rounds = 5;
  const uint64_t spacing = 300;
  const uint64_t origin = bench.h.cycle + 20;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++) {
      uint64_t at = origin + round * spacing + channel * spacing / channels;
      bench.pulses.add(channel, bench.pulse(at, amplitude(rng), phase(rng)));
    }
  }
  bench.run(origin + rounds * spacing + 200 - bench.h.cycle);

  const size_t pulses = static_cast<size_t>(rounds * channels);
  if (bench.link_singles.size() != pulses)
    fail(std::to_string(bench.link_singles.size()) + " of " + std::to_string(pulses) +
         " singles left while ENABLE was set, with " + std::to_string(bench.link_heartbeats.size()) +
         " heartbeats");
  uint64_t spacing_seen = bench.h.checker.max_spacing;
  if (spacing_seen > interval + 1u)
    fail("heartbeats " + std::to_string(spacing_seen) +
         " cycles apart at HEARTBEAT 2 on a ready link");

  // the identity table and a zero offset leave T(m - 1) in the upper bits of a single's time
  const uint64_t bound = settings.inspect + 36;
  uint64_t worst = 0;
  uint64_t worst_ahead = 0;
  for (const LinkRecord& single : bench.link_singles) {
    uint64_t crossing = cycle_of(bench, single.time & ~uint64_t{0xFF}) + 1;
    if (single.cycle < crossing)
      fail("single at cycle " + std::to_string(single.cycle) + " before its crossing");
    uint64_t latency = single.cycle - crossing;
    uint64_t ahead = beats_between(bench, crossing, single.cycle);
    if (latency > bound + ahead)
      fail("single at cycle " + std::to_string(single.cycle) + " " + std::to_string(latency) +
           " cycles after its crossing, against " + std::to_string(bound) + " and " +
           std::to_string(ahead) + " beats sent ahead of it");
    if (latency > worst) {
      worst = latency;
      worst_ahead = ahead;
    }
  }
  char text[160];
  std::snprintf(text, sizeof text,
                "latency up to %llu cycles with %llu beats ahead, bound I + 36 = %llu; ",
                static_cast<unsigned long long>(worst), static_cast<unsigned long long>(worst_ahead),
                static_cast<unsigned long long>(bound));
  return text + bench.finish();
}

// Singles gather behind a stalled link, ENABLE is cleared, and the link is ready again 60 cycles
// later. While the old singles leave one per cycle, a CONTROL write that sets ENABLE completes in
// cycle w, 0 to 7 cycles after that. No single may be first presented in cycle w + 1 or later before
// the heartbeat of the new reference. A last round holds the link across the rise while it
// presents a single, which must then go first.
std::string test_enable_while_draining(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings;
  settings.gate = 16;
  settings.pre = 2;
  settings.inspect = 24;
  const int channels = std::min(kChannels, 8);
  bench.start(settings, channels);
  const std::vector<LinkRecord>& log = bench.h.checker.log;
  std::vector<std::pair<uint64_t, uint64_t>>& stalls = bench.h.sink.stalls;
  constexpr uint64_t kOpen = ~uint64_t{0};
  constexpr int kRounds = 24;
  uint64_t after_rise = 0;

  for (int round = 0; round <= kRounds; round++) {
    const bool held = round == kRounds;
    const unsigned offset = static_cast<unsigned>(round % 8);
    std::string name = held ? "round held across the rise"
                            : "round " + std::to_string(round) + ", ENABLE " + std::to_string(offset) +
                                  " cycles after the link is ready";
    try {
      const uint64_t origin = bench.h.cycle + 20;
      bench.h.sink.stall(origin, kOpen);
      for (int channel = 0; channel < channels; channel++) {
        for (int wave = 0; wave < 2; wave++)
          bench.pulses.add(channel,
                           bench.pulse(origin + 10 + 40 * wave + 3 * channel, 900, phase(rng)));
      }
      bench.run(origin + 150 - bench.h.cycle);
      const uint64_t disabled = bench.write(FC_DIG_CONTROL, 0).cycle;
      const uint64_t ready = disabled + 60;
      stalls.back().second = ready;

      uint64_t held_data = 0;
      if (held) {
        // hold the link in a cycle in which it presents a single
        bench.run(ready + 2 - bench.h.cycle);
        bool holding = false;
        for (int attempt = 0; attempt < 16 && !holding; attempt++) {
          bench.h.sink.stall(bench.h.cycle, kOpen);
          bench.run(1);
          holding = bench.h.checker.holding() &&
                    beat::kind(bench.h.checker.held_data()) == beat::kSingle;
          if (!holding) {
            stalls.back().second = bench.h.cycle;
            bench.run(1);
          }
        }
        if (!holding) fail("the link never presented a single to hold");
        held_data = bench.h.checker.held_data();
        stalls.back().second = bench.h.cycle + 5;
      } else {
        bench.run(ready + offset - 1 - bench.h.cycle);
      }

      const uint64_t w = bench.write(FC_DIG_CONTROL, FC_DIG_CONTROL_ENABLE_MASK).cycle;
      if (!held) expect(w == ready + offset, "ENABLE write landed in the wrong cycle");
      bench.run(150);

      auto first =
          std::find_if(log.begin(), log.end(), [&](const LinkRecord& r) { return r.cycle > w; });
      expect(first != log.end(), "no beat after the rise");
      auto heartbeat = first;
      if (held) {
        expect(!first->heartbeat && first->data == held_data && first->cycle == w + 4,
               "the single held across the rise did not go first");
        heartbeat = first + 1;
      }
      expect(heartbeat != log.end(), "no heartbeat after the rise");
      if (!heartbeat->heartbeat)
        fail("single at cycle " + std::to_string(heartbeat->cycle) +
             " after the ENABLE write in cycle " + std::to_string(w) +
             " and before the heartbeat of the new reference");
      if (std::any_of(heartbeat, log.end(), [](const LinkRecord& r) { return !r.heartbeat; }))
        after_rise++;
    } catch (const TestFailure& failure) {
      fail(name + ": " + failure.what());
    }
  }
  if (after_rise != kRounds + 1)
    fail("stimulus left old singles after the rise in only " + std::to_string(after_rise) + " rounds");
  return bench.finish();
}

TestRegistration stall_correlated("stall_correlated", test_stall_correlated);
TestRegistration heartbeat_buffered("heartbeat_buffered", test_heartbeat_buffered);
TestRegistration heartbeat_spacing("heartbeat_spacing", test_heartbeat_spacing);
TestRegistration heartbeat_shortest("heartbeat_shortest", test_heartbeat_shortest);
TestRegistration enable_while_draining("enable_while_draining", test_enable_while_draining);

}  // namespace
