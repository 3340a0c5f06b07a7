#include <algorithm>
#include <cstdio>
#include <map>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

constexpr uint32_t kEnable = FC_DIG_CONTROL_ENABLE_MASK;
constexpr uint32_t kBoth = FC_DIG_CONTROL_ENABLE_MASK | FC_DIG_CONTROL_CASCADE_MASK;

void expect(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

int local_channels() { return std::min(kChannels, 8); }

std::string cycle_text(uint64_t cycle) { return "cycle " + std::to_string(cycle); }

// cycle of a time in the base of the run, counted back from the last cycle driven
uint64_t cycle_of(const Bench& bench, uint64_t time) {
  int64_t back = dig::time_diff(bench.now_time(), time) / dig::kCycleLsb;
  return bench.h.cycle - 1 - static_cast<uint64_t>(back);
}

// An upstream digitizer that sends a heartbeat every 12 cycles. Its singles trail module time by
// only 8 cycles, which keeps them above every heartbeat the link presents while the input is not
// active, so that no single of it can be late.
void start_upstream(Bench& bench) {
  CascadeDriver& cascade = bench.h.cascade;
  cascade.offset = 0;
  cascade.latency = 8 * dig::kCycleLsb;
  cascade.heartbeat_period = 12 * dig::kCycleLsb;
  cascade.start(static_cast<int64_t>(bench.now_time()) - cascade.latency);
}

uint64_t last_upstream_heartbeat(const Bench& bench) {
  const std::vector<CascadeRecord>& log = bench.h.cascade.log;
  for (auto record = log.rbegin(); record != log.rend(); ++record) {
    if (beat::kind(record->data) == beat::kHeartbeat) return record->cycle;
  }
  fail("the upstream digitizer sent no heartbeat");
}

uint64_t last_heartbeat(const Bench& bench) {
  expect(!bench.link_heartbeats.empty(), "no heartbeat on the link");
  return bench.link_heartbeats.back().cycle;
}

// the first cycle from earliest on that lies phase cycles after a multiple of 12 from reference
uint64_t cycle_at_phase(uint64_t earliest, uint64_t reference, unsigned phase) {
  uint64_t cycle = earliest;
  while ((cycle - reference) % 12 != phase) cycle++;
  return cycle;
}

// a write whose access phase completes in exactly the given cycle
uint64_t write_at(Bench& bench, uint64_t cycle, uint16_t addr, uint32_t value) {
  expect(bench.h.cycle + 1 <= cycle, "write planned for a cycle already past");
  bench.run(cycle - 1 - bench.h.cycle);
  uint64_t done = bench.write(addr, value).cycle;
  expect(done == cycle, "write completed in " + cycle_text(done) + ", not " + cycle_text(cycle));
  return done;
}

struct Spacing {
  uint64_t largest = 0;
  uint64_t largest_across = 0;
  uint64_t first_after = 0;
};

// Gaps between consecutive heartbeats taken from cycle from up to cycle until on a ready link. A
// gap that spans one of the writes may reach across, every other one HEARTBEAT + 1.
Spacing check_spacing(const Bench& bench, uint64_t from, uint64_t until,
                      const std::vector<uint64_t>& writes, uint64_t across) {
  const unsigned limit = bench.model.settings.heartbeat_interval + 1;
  Spacing spacing;
  const LinkRecord* previous = nullptr;
  for (const LinkRecord& heartbeat : bench.link_heartbeats) {
    if (heartbeat.cycle < from || heartbeat.cycle > until) continue;
    if (previous) {
      uint64_t gap = heartbeat.cycle - previous->cycle;
      auto write = std::find_if(writes.begin(), writes.end(), [&](uint64_t w) {
        return previous->cycle <= w && w < heartbeat.cycle;
      });
      const std::string pair =
          "heartbeats at " + cycle_text(previous->cycle) + " and " + cycle_text(heartbeat.cycle);
      if (write != writes.end()) {
        if (gap > across)
          fail(pair + " across the write in " + cycle_text(*write) + ", " + std::to_string(gap) +
               " cycles apart against " + std::to_string(across));
        spacing.largest_across = std::max(spacing.largest_across, gap);
        spacing.first_after = std::max(spacing.first_after, heartbeat.cycle - *write);
      } else {
        if (gap > limit)
          fail(pair + ", " + std::to_string(gap) + " cycles apart on a ready link");
        spacing.largest = std::max(spacing.largest, gap);
      }
    }
    previous = &heartbeat;
  }
  return spacing;
}

// the bench lets a single near the late floor go either way, and these upstream singles stay clear
// of it
void expect_no_late(const Bench& bench) {
  expect(bench.counts.global[dig::kDropLate] == 0, "upstream singles dropped as late");
}

// Cycles from a write that makes the cascade input active to its first heartbeat at the latest,
// with a live upstream at HEARTBEAT 12. A beat taken in w is handled under the old state. The next
// upstream heartbeat falls due by w + 12 and may wait one cycle for a beat being presented, then
// needs 3 cycles to the merge and 2 more to the link.
constexpr uint64_t kLiveTerm = 12 + 1 + 3 + 2;
// a heartbeat due in w - 1 still leaves in w, because the floor is unknown only from w + 1
constexpr uint64_t kBefore = 11;

std::string part_both(uint64_t seed) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  dig::Settings settings;
  const int channels = local_channels();
  bench.reset();
  bench.write_settings(settings);
  for (int channel = 0; channel < channels; channel++) bench.setup_channel(channel);
  bench.load_time(Bench::kStartTime);
  start_upstream(bench);
  bench.random_upstream(rng, static_cast<int64_t>(bench.now_time()), 450, 40 * dig::kCycleLsb);
  bench.random_pulses(rng, channels, 230, bench.h.cycle + 20, 40);
  bench.run(20);

  // ENABLE and CASCADE_ENABLE in one write at every phase of the upstream heartbeats
  uint64_t first_worst = 0;
  uint64_t largest = 0;
  for (unsigned round = 0; round < 12; round++) {
    const unsigned phase = (round * 5) % 12;
    try {
      uint64_t target = cycle_at_phase(bench.h.cycle + 40, last_upstream_heartbeat(bench), phase);
      uint64_t w = write_at(bench, target, FC_DIG_CONTROL, kBoth);
      bench.run(500);
      uint64_t cleared = bench.write(FC_DIG_CONTROL, 0).cycle;

      auto first = std::find_if(bench.link_heartbeats.begin(), bench.link_heartbeats.end(),
                                [&](const LinkRecord& heartbeat) { return heartbeat.cycle > w; });
      expect(first != bench.link_heartbeats.end() && first->cycle < cleared,
             "no heartbeat after the write in " + cycle_text(w));
      if (first->cycle > w + kLiveTerm)
        fail("first heartbeat at " + cycle_text(first->cycle) + " after the write in " +
             cycle_text(w) + ", against " + std::to_string(kLiveTerm) + " cycles");
      first_worst = std::max(first_worst, first->cycle - w);
      Spacing spacing = check_spacing(bench, first->cycle, cleared, {}, 0);
      largest = std::max(largest, spacing.largest);
      bench.run(300);
    } catch (const TestFailure& failure) {
      fail("round " + std::to_string(round) + ", write " + std::to_string(phase) +
           " cycles after an upstream heartbeat: " + failure.what());
    }
  }

  std::string summary = bench.finish();
  expect_no_late(bench);
  expect(bench.model.upstream.size() > 100, "too few upstream singles passed");
  char text[160];
  std::snprintf(text, sizeof text,
                "a: first heartbeat up to %llu cycles after the write, gap %llu; ",
                static_cast<unsigned long long>(first_worst),
                static_cast<unsigned long long>(largest));
  return text + summary;
}

// CASCADE_ENABLE cleared and set again by writes of its own while ENABLE stays set, at every phase
// of the link's heartbeats, and with a live upstream also at a spread of its own phases
std::string part_separate(uint64_t seed, bool live) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  dig::Settings settings;
  // a silent upstream holds the link for S, so a short S keeps the rounds short
  if (!live) settings.cascade_skew = 40 * dig::kCycleLsb;
  const int channels = local_channels();
  bench.start(settings, channels);
  if (live) {
    start_upstream(bench);
    bench.random_upstream(rng, static_cast<int64_t>(bench.now_time()), 300, 40 * dig::kCycleLsb);
  }
  const unsigned rounds = live ? 24 : 12;
  bench.random_pulses(rng, channels, static_cast<int>(rounds * 10), bench.h.cycle + 20, 40);
  bench.run(40);

  // the skew rule holds a silent upstream for S of module time from w + 1
  const uint64_t term =
      live ? kLiveTerm : 1 + settings.cascade_skew / dig::kCycleLsb + 3 + 2;
  const uint64_t across = kBefore + term;
  Spacing spacing;
  for (unsigned round = 0; round < rounds; round++) {
    const unsigned phase = round % 12;
    const unsigned upstream_phase = (round * 5 + round / 12) % 12;
    std::string name = "round " + std::to_string(round) + ", write " + std::to_string(phase) +
                       " cycles after a heartbeat";
    if (phase == 11) name += ", in the cycle the next one falls due";
    if (live) name += " and " + std::to_string(upstream_phase) + " after an upstream heartbeat";
    try {
      const uint64_t from = last_heartbeat(bench);
      bench.write(FC_DIG_CONTROL, kEnable);
      bench.run(60);
      uint64_t target = cycle_at_phase(bench.h.cycle + 40, last_heartbeat(bench), phase);
      if (live) {
        // restart the upstream so that its heartbeats fall upstream_phase cycles before w
        bench.h.cascade.stop();
        bench.run(target - 24 - upstream_phase - bench.h.cycle);
        bench.h.cascade.start(bench.h.cascade.last_sent());
      }
      uint64_t w = write_at(bench, target, FC_DIG_CONTROL, kBoth);
      bench.run(260);

      Spacing round_spacing = check_spacing(bench, from, bench.h.cycle, {w}, across);
      spacing.largest = std::max(spacing.largest, round_spacing.largest);
      spacing.largest_across = std::max(spacing.largest_across, round_spacing.largest_across);
      spacing.first_after = std::max(spacing.first_after, round_spacing.first_after);
    } catch (const TestFailure& failure) {
      fail(name + ": " + failure.what());
    }
  }

  std::string summary = bench.finish();
  if (live) {
    expect_no_late(bench);
    expect(bench.model.upstream.size() > 100, "too few upstream singles passed");
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "%s: gap across the write up to %llu cycles against %llu, first heartbeat up to "
                "%llu cycles after it, other gaps up to %llu; ",
                live ? "b" : "c", static_cast<unsigned long long>(spacing.largest_across),
                static_cast<unsigned long long>(across),
                static_cast<unsigned long long>(spacing.first_after),
                static_cast<unsigned long long>(spacing.largest));
  return text + summary;
}

std::string test_cascade_enable_running(const TestArgs& args) {
  std::string summary;
  for (int part = 0; part < 3; part++) {
    try {
      summary += part == 0 ? part_both(args.seed) : part_separate(args.seed, part == 1);
    } catch (const TestFailure& failure) {
      fail(std::string("part ") + "abc"[part] + ": " + failure.what());
    }
    if (part < 2) summary += "; ";
  }
  return summary;
}

// ENABLE is cleared just after the records of eight staggered pulses complete, and set again by a
// write that completes 2 to 33 cycles later, while their singles still drain
std::string test_enable_rise_latency(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  std::uniform_real_distribution<double> amplitude(300, 2000);
  dig::Settings settings;
  const int channels = local_channels();
  const unsigned inspect = settings.inspect;
  bench.start(settings, channels);
  bench.run(100);

  // cycle in which each record of the model completes
  std::vector<uint64_t> completed;
  auto inner = bench.h.on_samples;
  bench.h.on_samples = [&, inner](uint64_t cycle, const std::vector<uint16_t>& samples, bool sync) {
    inner(cycle, samples, sync);
    while (completed.size() < bench.model.records.size()) completed.push_back(cycle - 1);
  };

  constexpr unsigned kRounds = 32;
  std::vector<uint64_t> rises;
  std::vector<uint64_t> clears;
  for (unsigned round = 0; round < kRounds; round++) {
    const uint64_t origin = bench.h.cycle + 20;
    for (int channel = 0; channel < channels; channel++) {
      uint64_t at = origin + 4 * channel + rng() % 3;
      bench.pulses.add(channel, bench.pulse(at, amplitude(rng), phase(rng)));
    }
    uint64_t clear = origin + 4 * channels + inspect + 4 + rng() % 8;
    clears.push_back(write_at(bench, clear, FC_DIG_CONTROL, 0));
    rises.push_back(write_at(bench, clears.back() + 2 + round, FC_DIG_CONTROL, kEnable));
    bench.run(150);
  }
  std::string summary = bench.finish();
  expect(bench.h.sink.ready_cycles == bench.h.sink.cycles, "the link was not always ready");

  // the first new beat after each rise is a heartbeat, in w + 2 at the earliest
  const std::vector<LinkRecord>& log = bench.h.checker.log;
  unsigned rounds_draining = 0;
  for (unsigned round = 0; round < kRounds; round++) {
    const uint64_t w = rises[round];
    auto first =
        std::find_if(log.begin(), log.end(), [&](const LinkRecord& r) { return r.cycle > w; });
    expect(first != log.end(), "no beat after the rise in " + cycle_text(w));
    if (!first->heartbeat || first->cycle < w + 2)
      fail(std::string(first->heartbeat ? "heartbeat" : "single") + " at " +
           cycle_text(first->cycle) + " first after the ENABLE write in " + cycle_text(w));
    uint64_t next = round + 1 < kRounds ? clears[round + 1] : bench.h.cycle;
    if (std::any_of(first, log.end(), [&](const LinkRecord& r) {
          return !r.heartbeat && r.cycle < next && r.cycle > w;
        }) &&
        std::any_of(log.begin(), first, [&](const LinkRecord& r) {
          return !r.heartbeat && r.cycle > clears[round];
        }))
      rounds_draining++;
  }
  expect(rounds_draining >= kRounds / 4,
         "singles drained on both sides of the rise in only " + std::to_string(rounds_draining) +
             " rounds");

  // every single against m + I + 36 and its delays
  std::map<std::pair<uint64_t, uint64_t>, size_t> record_of;
  for (size_t i = 0; i < bench.model.local.size(); i++)
    record_of[{bench.model.local[i].time, bench.model.local[i].beat()}] = i;
  expect(completed.size() == bench.model.records.size(), "record completion cycles missing");
  uint64_t worst = 0;
  uint64_t worst_margin = ~uint64_t{0};
  unsigned across_rise = 0;
  for (const LinkRecord& single : bench.link_singles) {
    auto found = record_of.find({single.time, single.data});
    expect(found != record_of.end(),
           "link single at " + cycle_text(single.cycle) + " not in the model");
    const size_t index = found->second;
    const uint64_t crossing = cycle_of(bench, bench.model.records[index].sample_time) + 1;
    const uint64_t presented = single.cycle;
    expect(presented >= crossing, "single at " + cycle_text(presented) + " before its crossing");

    auto within = [&](uint64_t cycle) { return cycle >= crossing && cycle < presented; };
    uint64_t records = 0;
    for (size_t j = 0; j < completed.size(); j++) records += j != index && within(completed[j]);
    uint64_t beats = static_cast<uint64_t>(std::count_if(
        log.begin(), log.end(), [&](const LinkRecord& r) { return within(r.cycle); }));
    uint64_t write = static_cast<uint64_t>(std::count_if(rises.begin(), rises.end(), within));
    across_rise += write > 0;
    const uint64_t bound = crossing + inspect + 36 + records + beats + write;
    if (presented > bound)
      fail("single at " + cycle_text(presented) + " with its crossing in " + cycle_text(crossing) +
           ", past the bound of " + cycle_text(bound) + " with " + std::to_string(records) +
           " records, " + std::to_string(beats) + " beats and " + std::to_string(write) +
           " ENABLE writes ahead");
    worst = std::max(worst, presented - crossing);
    worst_margin = std::min(worst_margin, bound - presented);
  }
  expect(across_rise > 0, "no single was in flight across a rise of ENABLE");

  char text[200];
  std::snprintf(text, sizeof text,
                "latency up to %llu cycles, least margin to the bound %llu, %u singles in flight "
                "across a rise, %u of %u rounds draining across it; ",
                static_cast<unsigned long long>(worst),
                static_cast<unsigned long long>(worst_margin), across_rise, rounds_draining,
                kRounds);
  return text + summary;
}

TestRegistration cascade_enable_running("cascade_enable_running", test_cascade_enable_running);
TestRegistration enable_rise_latency("enable_rise_latency", test_enable_rise_latency);

}  // namespace
