#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

int local_channels() { return std::min(kChannels, 8); }

// The ordering tests keep pile-up edges out of the way. At 1,000 no pulse of theirs makes one.
// At 300 a 1,200-count pulse on a tail still does, while no pulse of 1,000 counts or less
// recovers from its own peak by that much.
constexpr unsigned kQuietPileup = 1000;
constexpr unsigned kSecondPileup = 300;

void expect(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

uint64_t count_of(const Bench& bench, int channel, dig::ChannelCount count) {
  return bench.model.units[channel].counts[count];
}

std::string channel_text(int channel) { return "channel " + std::to_string(channel) + " "; }

// isolated pulses over the whole amplitude range, none of which may look piled up
std::string run_isolated(const TestArgs& args, bool reject) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> jitter(0, 0.25);
  dig::Settings settings;
  settings.pileup_reject = reject;
  settings.pileup_delay = args.seed % 2 ? 1 : 2;
  const int channels = local_channels();
  bench.start(settings, channels);

  // 32 amplitudes in equal ratios from 100 to 4,095 counts, each in four quarters of the sample
  const int amplitudes = 32;
  const int pulses = 4 * amplitudes;
  std::vector<int> per_channel(channels, 0);
  uint64_t origin = bench.h.cycle + 40;
  for (int i = 0; i < pulses; i++) {
    double amplitude = 100 * std::pow(40.95, (i % amplitudes) / double(amplitudes - 1));
    double phase = 0.25 * (i / amplitudes) + jitter(rng);
    int channel = i % channels;
    uint64_t at = origin + static_cast<uint64_t>(i / channels) * 250 + channel * 7;
    bench.pulses.add(channel, bench.pulse(at, amplitude, phase));
    per_channel[channel]++;
  }
  bench.h.sink.set_random(0.9);
  bench.run(static_cast<uint64_t>(pulses / channels) * 250 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    uint64_t want = static_cast<uint64_t>(per_channel[channel]);
    std::string name = channel_text(channel);
    expect(count_of(bench, channel, dig::kFlagged) == 0, name + "flagged an isolated pulse");
    expect(count_of(bench, channel, dig::kPileupLoss) == 0, name + "counted a pile-up loss");
    expect(count_of(bench, channel, dig::kNoCrossing) == 0, name + "lost a pulse without a crossing");
    expect(count_of(bench, channel, dig::kTriggers) == want, name + "did not trigger once a pulse");
  }
  expect(bench.link_singles.size() == static_cast<size_t>(pulses), "not every pulse is a single");
  return summary;
}

std::string test_pileup_isolated(const TestArgs& args) { return run_isolated(args, false); }
std::string test_pileup_isolated_reject(const TestArgs& args) { return run_isolated(args, true); }

// A 1,000-count pulse 30 samples after a 2,000-count one lands after the gate on a tail that
// keeps the trigger disarmed, so only its own pile-up edge can start its record.
std::string test_pileup_tail_pair(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> jitter(0, 0.25);
  dig::Settings settings;
  settings.pileup_delay = args.seed % 2 ? 1 : 2;
  const int channels = local_channels();
  bench.start(settings, channels);

  const int rounds = 4;
  uint64_t origin = bench.h.cycle + 40;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++) {
      double phase = 0.25 * round + jitter(rng);
      uint64_t at = origin + round * 300 + channel * 5;
      bench.pulses.add(channel, bench.pulse(at, 2000, phase));
      bench.pulses.add(channel, bench.pulse(at + 30, 1000, phase));
    }
  }
  bench.run(rounds * 300 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    std::string name = channel_text(channel);
    uint64_t records = count_of(bench, channel, dig::kSent);
    uint64_t losses = count_of(bench, channel, dig::kPileupLoss);
    expect(count_of(bench, channel, dig::kNoCrossing) == 0,
           name + "lost a second pulse as a trigger without a crossing");
    expect(records + losses == 2 * rounds, name + "lost a second pulse without a record or count");
    expect(count_of(bench, channel, dig::kFlagged) == records, name + "sent a pair unflagged");
  }
  return summary;
}

// Two 150-count pulses whose steps of 50 stay below a PILEUP of 128. The first tail falls below
// the re-arm level after about 14 samples, so the second pulse triggers inside the gate.
std::string test_pileup_retrigger(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings;
  settings.pileup_threshold = 128;
  const int channels = local_channels();
  bench.start(settings, channels);

  const int rounds = 6;
  uint64_t origin = bench.h.cycle + 40;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++) {
      uint64_t at = origin + round * 200 + channel * 3;
      uint64_t separation = 17 + (round * channels + channel) % 9;
      bench.pulses.add(channel, bench.pulse(at, 150, phase(rng)));
      bench.pulses.add(channel, bench.pulse(at + separation, 150, phase(rng)));
    }
  }
  bench.run(rounds * 200 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    std::string name = channel_text(channel);
    expect(count_of(bench, channel, dig::kTriggers) == rounds, name + "started a second record");
    expect(count_of(bench, channel, dig::kPileupLoss) == rounds,
           name + "did not count a re-trigger in the gate as a pile-up loss");
    expect(count_of(bench, channel, dig::kFlagged) == rounds, name + "left a pair unflagged");
  }
  return summary;
}

// Drives CONTROL = ENABLE on the pins so that the write completes delay cycles after a sync_i,
// in the sync cycle itself for a delay of 0.
void enable_after_sync(Bench& bench, unsigned delay) {
  Harness& h = bench.h;
  const uint64_t sync = h.cycle + 1;
  const uint64_t access = sync + delay;
  while (h.cycle <= access) {
    if (h.cycle == sync) h.pulse_sync();
    if (h.cycle == access - 1) {
      h.apb_sel = true;
      h.apb_enable = false;
      h.apb_write = true;
      h.apb_addr = FC_DIG_CONTROL;
      h.apb_wdata = FC_DIG_CONTROL_ENABLE_MASK;
      h.apb_strb = 0xF;
    }
    if (h.cycle == access) h.apb_enable = true;
    h.step();
  }
  h.apb_sel = false;
  h.apb_enable = false;
  if (!h.apb_done || h.apb_error) fail("CONTROL write beside sync_i did not complete cleanly");
  bench.note_write(access, FC_DIG_CONTROL, FC_DIG_CONTROL_ENABLE_MASK);
}

void pulses_after_enable(Bench& bench, std::mt19937_64& rng) {
  std::uniform_real_distribution<double> phase(0, 1);
  uint64_t at = bench.h.cycle + 2;
  for (int channel = 0; channel < local_channels(); channel++)
    bench.pulses.add(channel, bench.pulse(at + 4 * channel, 900, phase(rng)));
  bench.run(250);
}

// a run in a first time base, disabled and drained, so that the watermarks carry its times
void prepare(Bench& bench, dig::Settings settings, std::mt19937_64& rng) {
  settings.pileup_threshold = kQuietPileup;
  bench.start(settings, local_channels(), 0x40000000);
  pulses_after_enable(bench, rng);
  bench.finish();
  bench.new_segment();
}

// ENABLE set from the sync cycle of a load to 31 cycles after it, with time going forward and
// back in turn
std::string test_enable_after_load(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  bench.enable_wait = false;
  dig::Settings settings;
  std::string summary;
  for (unsigned delay = 0; delay < 32; delay++) {
    prepare(bench, settings, rng);
    uint64_t target = (delay + args.seed) % 2 ? 0x00100000 : 0x4000000000;
    bench.write(FC_DIG_TIME_LOAD_LO, static_cast<uint32_t>(target) & FC_DIG_TIME_LOAD_LO_MASK);
    bench.write(FC_DIG_TIME_LOAD_HI, static_cast<uint32_t>(target >> 32) & FC_DIG_TIME_LOAD_HI_MASK);
    bench.write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
    bench.run(2);
    enable_after_sync(bench, delay);
    pulses_after_enable(bench, rng);
    try {
      summary = bench.finish();
    } catch (const TestFailure& failure) {
      fail("ENABLE " + std::to_string(delay) + " cycles after the sync: " + failure.what());
    }
  }
  return summary;
}

// ENABLE set 2 to 32 cycles after a write that moves TIME_OFFSET by 60,000 LSB either way
std::string test_enable_after_offset(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  bench.enable_wait = false;
  dig::Settings settings;
  std::string summary;
  for (unsigned delay = 2; delay <= 32; delay++) {
    prepare(bench, settings, rng);
    int32_t offset = (delay + args.seed) % 2 ? -60000 : 60000;
    ApbResult written = bench.write(FC_DIG_TIME_OFFSET, static_cast<uint32_t>(offset));
    bench.run(written.cycle + delay - 1 - bench.h.cycle);
    ApbResult enabled = bench.write(FC_DIG_CONTROL, FC_DIG_CONTROL_ENABLE_MASK);
    expect(enabled.cycle == written.cycle + delay, "ENABLE write landed in the wrong cycle");
    pulses_after_enable(bench, rng);
    try {
      summary = bench.finish();
    } catch (const TestFailure& failure) {
      fail("ENABLE " + std::to_string(delay) + " cycles after the offset write: " + failure.what());
    }
  }
  return summary;
}

// The link is held off for 200 cycles from before a pulse's single reaches it, a second pulse
// 100 cycles later follows it into the output, and ENABLE is cleared 150 cycles into the stall.
std::string test_stall_across_disable(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings;
  settings.pileup_threshold = kQuietPileup;
  const int channels = local_channels();
  bench.start(settings, channels);

  std::vector<uint64_t> disables;
  for (int round = 0; round < 3; round++) {
    uint64_t first = bench.h.cycle + 40;
    uint64_t gap = 95 + rng() % 30;
    uint64_t stall = first + 50 + rng() % 20;
    int channel = (2 * round) % channels;
    bench.pulses.add(channel, bench.pulse(first, 1200, phase(rng)));
    bench.pulses.add((channel + 1) % channels, bench.pulse(first + gap, 800, phase(rng)));
    bench.h.sink.stall(stall, stall + 200);
    bench.run(stall + 150 - bench.h.cycle);
    disables.push_back(bench.write(FC_DIG_CONTROL, 0).cycle);
    bench.run(stall + 500 - bench.h.cycle);
    if (round < 2) bench.set_enable(true);
  }
  std::string summary = bench.finish();
  expect(bench.link_singles.size() == 6, "not every single of the stalled rounds was sent");

  // the second single of each round needs a bridging heartbeat sent after the disable
  for (int round = 0; round < 3; round++) {
    const LinkRecord& second = bench.link_singles[2 * round + 1];
    bool bridged = std::any_of(bench.link_heartbeats.begin(), bench.link_heartbeats.end(),
                               [&](const LinkRecord& r) {
                                 return r.cycle > disables[round] && r.cycle < second.cycle &&
                                        r.cycle > bench.link_singles[2 * round].cycle;
                               });
    if (!bridged) fail("stimulus did not reach a bridging heartbeat after the disable");
  }
  return summary;
}

// a record can complete long before an earlier one on another channel
dig::Settings short_gate() {
  dig::Settings settings;
  settings.inspect = 127;
  settings.gate = 8;
  settings.pre = 2;
  settings.pileup_threshold = kSecondPileup;
  return settings;
}

// Pulse a holds the watermark for INSPECT while pulse b on another channel, 80 samples later,
// completes early on a second pulse after its short gate. Both leave back to back, 20,480 LSB
// apart, so a bridging heartbeat must go between them at exactly a + 2^14 - 1.
std::string test_bridge_after_jump(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings = short_gate();
  const int channels = local_channels();
  bench.start(settings, channels);

  const int rounds = channels / 2;
  std::vector<uint64_t> starts;
  for (int round = 0; round < rounds; round++) {
    uint64_t at = bench.h.cycle + 40 + round * 500;
    bench.pulses.add(2 * round, bench.pulse(at, 1000, phase(rng)));
    bench.pulses.add(2 * round + 1, bench.pulse(at + 80, 1000, phase(rng)));
    bench.pulses.add(2 * round + 1, bench.pulse(at + 90, 1200, phase(rng)));
    starts.push_back(at);
  }
  bench.run(rounds * 500 + 100);
  std::string summary = bench.finish();

  const std::vector<LinkRecord>& log = bench.h.checker.log;
  for (int round = 0; round < rounds; round++) {
    unsigned first_crystal = Bench::crystal_of(2 * round);
    unsigned second_crystal = Bench::crystal_of(2 * round + 1);
    auto a = std::find_if(log.begin(), log.end(), [&](const LinkRecord& r) {
      return !r.heartbeat && beat::local_index(r.data) == first_crystal &&
             r.cycle > starts[round];
    });
    expect(a != log.end(), "round " + std::to_string(round) + ": pulse a never sent");
    auto next = a + 1;
    expect(next != log.end() && next->heartbeat,
           "round " + std::to_string(round) + ": no heartbeat right after a");
    expect(next->time == ((a->time + (1u << 14) - 1) & dig::kTimeMask),
           "round " + std::to_string(round) + ": bridging heartbeat not at a + 2^14 - 1");
    auto b = std::find_if(next, log.end(), [](const LinkRecord& r) { return !r.heartbeat; });
    expect(b != log.end() && beat::local_index(b->data) == second_crystal,
           "round " + std::to_string(round) + ": b does not follow a and its heartbeats");
    expect(dig::time_diff(b->time, a->time) >= (1 << 14),
           "round " + std::to_string(round) + ": a and b less than 2^14 LSB apart");
  }
  return summary;
}

// A live upstream whose singles trail module time by 52,000 LSB in single time, with TIME_OFFSET
// -32,000 and CASCADE_SKEW 40,000. A in module time would lie above every upstream single.
std::string test_cascade_offset_skew(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  settings.time_offset = -32000;
  settings.cascade_skew = 40000;
  settings.pileup_threshold = kQuietPileup;
  const int channels = local_channels();
  bench.start(settings, channels, Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.offset = settings.time_offset;
  cascade.latency = 20000;
  int64_t now = static_cast<int64_t>(bench.now_time());
  cascade.start(now + cascade.offset);
  bench.random_upstream(rng, now + cascade.offset, 400, 12 * dig::kCycleLsb);
  bench.random_pulses(rng, channels, 120, bench.h.cycle + 20, 40);
  bench.h.sink.set_random(0.9);
  bench.run(120 * 40 + 600);
  std::string summary = bench.finish();
  if (bench.counts.global[dig::kDropLate] != 0)
    fail(std::to_string(bench.counts.global[dig::kDropLate]) + " upstream singles dropped as late, " +
         summary);
  expect(bench.model.upstream.size() == 400, "not every upstream single passed the input");
  return summary;
}

// The sort holds a local single x that cannot be released, because a pulse on another channel
// that started 40 samples earlier is still in progress. An upstream single between the two
// arrives meanwhile and must wait for the earlier local single.
std::string test_merge_unreleased_head(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings = short_gate();
  const int channels = local_channels();
  bench.start(settings, channels, Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.offset = 0;
  cascade.latency = 80 * dig::kCycleLsb;
  cascade.start(static_cast<int64_t>(bench.now_time()));

  const int rounds = channels / 2;
  for (int round = 0; round < rounds; round++) {
    uint64_t at = bench.h.cycle + 200 + round * 500;
    int64_t at_time = static_cast<int64_t>(bench.now_time()) +
                      static_cast<int64_t>(at - bench.h.cycle) * dig::kCycleLsb;
    bench.pulses.add(2 * round + 1, bench.pulse(at, 900, phase(rng)));
    bench.pulses.add(2 * round, bench.pulse(at + 40, 900, phase(rng)));
    bench.pulses.add(2 * round, bench.pulse(at + 50, 1200, phase(rng)));
    cascade.add(CascadeSingle{at_time + 30 * dig::kCycleLsb + static_cast<int64_t>(rng() % 256),
                              600u + static_cast<unsigned>(round), 300, false});
  }
  bench.run(rounds * 500 + 400);
  std::string summary = bench.finish();
  expect(bench.model.upstream.size() == static_cast<size_t>(rounds),
         "an upstream single did not pass the input");
  return summary;
}

// Pulses begin from 6 samples before the sync_i of a forward load to 1 sample after it, and ENABLE
// is set in the cycle after the sync. A first trigger at that cycle looks back to crossings in the
// old time base, and no single or heartbeat of the new run may carry such a time.
std::string test_load_pulse_in_flight(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  bench.enable_wait = false;
  dig::Settings settings;
  settings.pileup_threshold = kQuietPileup;
  const int channels = local_channels();
  bench.reset();
  bench.write_settings(settings);
  for (int channel = 0; channel < channels; channel++) bench.setup_channel(channel);
  bench.run(40);

  const uint64_t target = args.seed % 2 ? uint64_t{1} << 40 : uint64_t{1} << 30;
  bench.write(FC_DIG_TIME_LOAD_LO, static_cast<uint32_t>(target) & FC_DIG_TIME_LOAD_LO_MASK);
  bench.write(FC_DIG_TIME_LOAD_HI, static_cast<uint32_t>(target >> 32) & FC_DIG_TIME_LOAD_HI_MASK);
  bench.write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);

  const uint64_t sync = bench.h.cycle + 12;
  for (int channel = 0; channel < channels; channel++)
    bench.pulses.add(channel, bench.pulse(sync - 6 + channel, 1000, phase(rng)));
  bench.run(sync - 1 - bench.h.cycle);
  enable_after_sync(bench, 1);
  bench.run(400);

  // the earliest crossing at sync - 2 gives T(sync - 3), counted back from the loaded time, less
  // the largest table correction
  for (const LinkRecord& single : bench.link_singles) {
    if (dig::time_diff(single.time, target) < -4 * dig::kCycleLsb - 512)
      fail("single of crystal " + std::to_string(beat::local_index(single.data)) + " at cycle " +
           std::to_string(single.cycle) + " carries a time " +
           std::to_string(-dig::time_diff(single.time, target)) + " LSB below the loaded time");
  }
  for (const LinkRecord& heartbeat : bench.link_heartbeats) {
    if (dig::time_diff(heartbeat.time, target) < -(int64_t{1} << 14))
      fail("heartbeat at cycle " + std::to_string(heartbeat.cycle) + " carries a time " +
           std::to_string(-dig::time_diff(heartbeat.time, target)) +
           " LSB below the loaded time");
  }
  return bench.finish();
}

// An upstream single x lies 1,500 cycles ahead of module time, so it waits in the cascade FIFO
// while ENABLE is cleared and set again. The upstream digitizer meanwhile restarts 1,000 cycles
// lower and sends y below x. The FIFO still holds x, so y must be dropped as late, or the link
// sends it after x.
std::string test_cascade_reenable_fifo(const TestArgs& args) {
  Bench bench(args.seed);
  dig::Settings settings;
  settings.pileup_threshold = kQuietPileup;
  const int channels = local_channels();
  bench.start(settings, channels, Bench::kStartTime, true);
  CascadeDriver& cascade = bench.h.cascade;
  const int64_t cycle = dig::kCycleLsb;
  const unsigned x_crystal = 700;
  const unsigned y_crystal = 701;

  int64_t now = static_cast<int64_t>(bench.now_time());
  const int64_t x = now + 1500 * cycle + static_cast<int64_t>(args.seed % 64) * 4;
  cascade.offset = 1600 * cycle;
  cascade.latency = 0;
  cascade.add(CascadeSingle{x, x_crystal, 400, false});
  cascade.start(now);
  bench.run(100);
  if (cascade.sent_singles != 1) fail("upstream single x was not sent before the disable");

  bench.set_enable(false, true);
  cascade.offset = 500 * cycle;
  cascade.start(static_cast<int64_t>(bench.now_time()) + cascade.offset);
  bench.run(20);
  bench.set_enable(true, true);
  const int64_t y = static_cast<int64_t>(bench.now_time()) + 520 * cycle;
  cascade.add(CascadeSingle{y, y_crystal, 500, false});
  bench.run(2500);
  if (cascade.sent_singles != 2) fail("upstream single y was not sent after the enable");

  auto sent = [&](unsigned crystal) {
    return std::any_of(bench.link_singles.begin(), bench.link_singles.end(),
                       [&](const LinkRecord& r) { return beat::local_index(r.data) == crystal; });
  };
  expect(sent(x_crystal), "upstream single x never left on the link");
  expect(!sent(y_crystal), "upstream single y below x was sent instead of dropped as late");
  std::string summary = bench.finish();
  if (bench.counts.global[dig::kDropLate] != 1)
    fail(std::to_string(bench.counts.global[dig::kDropLate]) +
         " upstream singles counted late instead of 1, " + summary);
  return summary;
}

dig::Settings recommended_pileup() {
  dig::Settings settings;
  settings.pileup_delay = 2;
  settings.rearm_hold = 3;
  settings.pileup_threshold = 256;
  settings.shape_ratio = 206;
  settings.shape_margin = 1000;
  return settings;
}

// Isolated pulses of 1.3 to 2 times full scale at the recommended pile-up settings. Clipping
// lowers the peak far more than the gate sum, but none of them is piled up.
std::string test_shape_saturated(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  const int channels = local_channels();
  bench.start(recommended_pileup(), channels);

  const int rounds = 4;
  uint64_t origin = bench.h.cycle + 40;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++) {
      double amplitude = 5000 + 1000 * ((round + channel) % 4);
      bench.pulses.add(channel, bench.pulse(origin + round * 250 + channel * 7, amplitude, phase(rng)));
    }
  }
  bench.run(rounds * 250 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    std::string name = channel_text(channel);
    const dig::ChannelCounts& counts = bench.counts.channel[channel];
    expect(counts[dig::kSaturated] == rounds, name + "did not count every clipped pulse saturated");
    expect(counts[dig::kFlagged] == 0,
           name + "flagged " + std::to_string(counts[dig::kFlagged]) + " of " +
               std::to_string(rounds) + " isolated clipped pulses as piled up");
  }
  for (const LinkRecord& single : bench.link_singles)
    expect(!beat::pileup(single.data), "single of crystal " +
                                           std::to_string(beat::local_index(single.data)) +
                                           " at cycle " + std::to_string(single.cycle) +
                                           " has the pile-up flag");
  return summary;
}

struct PairPlan {
  double first;
  double second;
  uint64_t separation;
};

// one pair on every channel in each round, rounds spacing cycles apart, then runs past the last
void run_pairs(Bench& bench, std::mt19937_64& rng, int rounds, uint64_t spacing, uint64_t stride,
               const std::function<PairPlan(int round, int channel)>& plan) {
  std::uniform_real_distribution<double> phase(0, 1);
  uint64_t origin = bench.h.cycle + 40;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < local_channels(); channel++) {
      PairPlan pair = plan(round, channel);
      uint64_t at = origin + round * spacing + channel * stride;
      bench.pulses.add(channel, bench.pulse(at, pair.first, phase(rng)));
      bench.pulses.add(channel, bench.pulse(at + pair.separation, pair.second, phase(rng)));
    }
  }
  bench.run(rounds * spacing + 100);
}

// A pulse of 2 or 3 times the threshold 30 to 41 samples after a 2,000-count pulse, at the
// recommended pile-up settings. It lands after the gate, on a tail that keeps the trigger disarmed,
// and its own differentiator stays below PILEUP. The first one's single must not leave unflagged,
// and the second must start a pulse of its own. On the tail its c often stays above zero, so that
// pulse may end without a crossing, and is then counted as a pile-up loss as well.
std::string test_pileup_tail_small(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  const int channels = local_channels();
  bench.start(recommended_pileup(), channels);

  const int rounds = 6;
  run_pairs(bench, rng, rounds, 300, 5, [&](int round, int channel) {
    uint64_t separation = 30 + (round * channels + channel + args.seed) % 12;
    return PairPlan{2000, 64.0 * (2 + (round + channel) % 2), separation};
  });
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    std::string name = channel_text(channel);
    const dig::ChannelCounts& counts = bench.counts.channel[channel];
    expect(counts[dig::kTriggers] == 2 * rounds,
           name + "started " + std::to_string(counts[dig::kTriggers]) + " of " +
               std::to_string(2 * rounds) + " pulses");
    uint64_t accounted = counts[dig::kSent] + counts[dig::kPileupLoss] + counts[dig::kNoCrossing];
    expect(accounted == counts[dig::kTriggers],
           name + "accounted for " + std::to_string(accounted) + " of " +
               std::to_string(counts[dig::kTriggers]) +
               " started pulses as singles, pile-up losses or triggers without a crossing");
  }
  for (const LinkRecord& single : bench.link_singles)
    expect(beat::pileup(single.data), "single of crystal " +
                                          std::to_string(beat::local_index(single.data)) +
                                          " at cycle " + std::to_string(single.cycle) +
                                          " left unflagged with a second pulse on its tail");
  return summary;
}

// A second pulse 5 to 7 samples after the first, with a gate of 8 samples from 2 before the
// trigger. Its edge falls just after the first pulse's gate, and its window, which starts 3 samples
// before its edge, still holds the first pulse's crossing. No two singles of a channel may carry
// the same crossing.
std::string test_pileup_shared_crossing(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  settings.gate = 8;
  settings.pre = 2;
  settings.inspect = 32;
  settings.pileup_threshold = kSecondPileup;
  settings.pileup_delay = args.seed % 2 ? 1 : 2;
  const int channels = local_channels();
  bench.start(settings, channels);

  const int rounds = 6;
  run_pairs(bench, rng, rounds, 200, 5, [&](int round, int channel) {
    return PairPlan{1000, 1200, 5 + static_cast<uint64_t>(round * channels + channel) % 3};
  });
  std::string summary = bench.finish();

  uint64_t triggers = 0;
  for (int channel = 0; channel < channels; channel++)
    triggers += bench.counts.channel[channel][dig::kTriggers];
  if (triggers <= static_cast<uint64_t>(rounds * channels))
    fail("stimulus did not reach a second record after the gate");
  std::map<std::pair<unsigned, uint64_t>, int> seen;
  for (const LinkRecord& single : bench.link_singles) {
    unsigned crystal = beat::local_index(single.data);
    if (++seen[{crystal, single.time}] > 1)
      fail("two singles of crystal " + std::to_string(crystal) + " carry time " +
           std::to_string(single.time) + ", the second at cycle " + std::to_string(single.cycle));
  }
  return summary;
}

// A gate of three samples ends at t + 2, on the pulse's own rise, and holds its crossing at D of 1.
// The tail edge looks for a rise only from t + 4 on, after the peak, so a rise of 2,000 counts over
// 3 samples makes no second pulse, while the tail stays above the re-arm level for about 40 samples
// after the gate.
std::string test_tail_edge_short_gate(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> phase(0, 1);
  dig::Settings settings;
  settings.cfd_delay = 1;
  settings.gate = 5;
  settings.pre = 2;
  settings.inspect = 48;
  settings.pileup_threshold = kQuietPileup;
  settings.rearm_hold = 3;
  const int channels = local_channels();
  bench.start(settings, channels);

  const int rounds = 4;
  uint64_t origin = bench.h.cycle + 40;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < channels; channel++)
      bench.pulses.add(channel, bench.pulse(origin + round * 200 + channel * 7, 2000, phase(rng)));
  }
  bench.run(rounds * 200 + 100);
  std::string summary = bench.finish();

  for (int channel = 0; channel < channels; channel++) {
    std::string name = channel_text(channel);
    const dig::ChannelCounts& counts = bench.counts.channel[channel];
    expect(counts[dig::kTriggers] == rounds,
           name + "started " + std::to_string(counts[dig::kTriggers]) + " pulses for " +
               std::to_string(rounds));
    expect(counts[dig::kFlagged] == 0, name + "flagged an isolated pulse");
  }
  expect(bench.link_singles.size() == static_cast<size_t>(rounds * channels), "not every pulse is a single");
  return summary;
}

TestRegistration pileup_isolated("pileup_isolated", test_pileup_isolated);
TestRegistration pileup_isolated_reject("pileup_isolated_reject", test_pileup_isolated_reject);
TestRegistration pileup_tail_pair("pileup_tail_pair", test_pileup_tail_pair);
TestRegistration pileup_retrigger("pileup_retrigger", test_pileup_retrigger);
TestRegistration enable_after_load("enable_after_load", test_enable_after_load);
TestRegistration enable_after_offset("enable_after_offset", test_enable_after_offset);
TestRegistration stall_across_disable("stall_across_disable", test_stall_across_disable);
TestRegistration bridge_after_jump("bridge_after_jump", test_bridge_after_jump);
TestRegistration cascade_offset_skew("cascade_offset_skew", test_cascade_offset_skew);
TestRegistration merge_unreleased_head("merge_unreleased_head", test_merge_unreleased_head);
TestRegistration load_pulse_in_flight("load_pulse_in_flight", test_load_pulse_in_flight);
TestRegistration cascade_reenable_fifo("cascade_reenable_fifo", test_cascade_reenable_fifo);
TestRegistration shape_saturated("shape_saturated", test_shape_saturated);
TestRegistration pileup_tail_small("pileup_tail_small", test_pileup_tail_small);
TestRegistration pileup_shared_crossing("pileup_shared_crossing", test_pileup_shared_crossing);
TestRegistration tail_edge_short_gate("tail_edge_short_gate", test_tail_edge_short_gate);

}  // namespace
