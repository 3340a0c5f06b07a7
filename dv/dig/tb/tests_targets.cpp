#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "apb_driver.h"
#include "beat.h"
#include "dig_model.h"
#include "fc_dig_regs.h"
#include "harness.h"
#include "pileup_pairs.h"
#include "sipm.h"
#include "tests.h"

namespace {

constexpr uint64_t kLoadTime = uint64_t{1} << 40;
constexpr double kLsbPs = 15.625;
constexpr double kNsPerCycle = 4.0;

// a 2 x 4 block of an 8 x 8 array
const std::vector<int> kHotChannels{18, 19, 20, 21, 26, 27, 28, 29};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[1024];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

void figure(const std::string& text) { std::printf("figure: %s\n", text.c_str()); }


class SipmSamples : public SampleSource {
 public:
  explicit SipmSamples(sipm::Model& model) : model_(model) {}
  void fill(uint64_t cycle, std::vector<uint16_t>& samples) override {
    model_.fill(cycle, samples.data(), static_cast<int>(samples.size()));
  }

 private:
  sipm::Model& model_;
};

struct Setup {
  unsigned cfd_delay = 2;
  unsigned cfd_fraction = 8;
  unsigned cfd_arm = 0;
  unsigned pileup_delay = 1;
  unsigned gate = 32;
  unsigned pre = 2;
  unsigned inspect = 64;
  unsigned threshold = 64;
  unsigned hysteresis = 16;
  unsigned rearm_hold = 0;
  unsigned pileup_threshold = 64;
  unsigned shape_ratio = 0;
  unsigned shape_margin = 0;
  unsigned energy_shift = 4;
  // 0 keeps the fixed baseline
  unsigned baseline_shift = 4;
  int32_t time_offset = 0;
  unsigned heartbeat = 12;
  bool cascade = false;
};

struct Counts {
  std::array<uint32_t, FC_DIG_NUM_COUNTERS> global{};
  std::vector<uint16_t> refused;
  std::vector<std::array<uint32_t, FC_DIG_NUM_CHAN_COUNTERS>> channel;

  uint64_t total(int counter) const {
    uint64_t sum = 0;
    for (const auto& counts : channel) sum += counts[counter];
    return sum;
  }
};

// counter reads that were refused fail the test once its figures are out
void require_counters(const Counts& counts) {
  if (counts.refused.empty()) return;
  fail(format("counter read of 0x%03x refused", counts.refused.front()));
}

using SingleKey = std::tuple<uint64_t, unsigned, unsigned, bool>;

SingleKey key_of(uint64_t time, uint64_t data) {
  return SingleKey{time & beat::kTimeMask, beat::local_index(data), beat::energy(data), beat::pileup(data)};
}

class TargetBench {
 public:
  TargetBench(uint64_t seed, const sipm::Settings& settings)
      : h(seed), apb(h), physics(kChannels, seed * 0x9E3779B97F4A7C15ull + 1, settings), samples_(physics) {
    h.source = &samples_;
    h.module_time = [this](uint64_t cycle) { return static_cast<int64_t>(time_of(cycle)); };
    h.on_beat = [this](const LinkRecord& record) {
      (record.heartbeat ? heartbeats : singles).push_back(record);
      accepted_cycles.push_back(record.cycle);
    };
    h.on_samples = [this](uint64_t cycle, const std::vector<uint16_t>& driven, bool) {
      if (!h.rst_n) return;
      while (next_change_ < changes_.size() && changes_[next_change_].first <= cycle) {
        changes_[next_change_].second(reference);
        next_change_++;
      }
      reference.cycle(time_of(cycle), driven);
      if (after_model) after_model(cycle);

      // heartbeats are owed once enabled and, with the cascade on, once the upstream term is known
      h.checker.check_spacing = reference.settings.enable && (!setup.cascade || upstream_known_);
    };
    h.on_cascade = [this](const CascadeRecord& record) {
      if (reference.settings.enable && beat::kind(record.data) == beat::kHeartbeat) upstream_known_ = true;
    };
  }

  // a write that the reference model follows from the sample of its access cycle on
  void write(uint16_t addr, uint32_t value, std::function<void(dig::Model&)> change = {}) {
    uint64_t planned = h.cycle + 1;
    if (change) changes_.push_back({planned, std::move(change)});
    ApbResult result = apb.transfer(true, addr, value);
    if (result.error) fail(format("pslverr on write of 0x%08x to 0x%04x", value, addr));
    if (result.cycle != planned) fail(format("write to 0x%04x took a wait state", addr));
  }

  void start(const Setup& chosen) {
    setup = chosen;
    h.reset();
    h.steps(4);
    reference.reset();

    write(FC_DIG_CFD,
          setup.cfd_delay << FC_DIG_CFD_DELAY_SHIFT | setup.cfd_fraction << FC_DIG_CFD_FRACTION_SHIFT |
              setup.pileup_delay << FC_DIG_CFD_PILEUP_DELAY_SHIFT | setup.cfd_arm << FC_DIG_CFD_ARM_SHIFT,
          [this](dig::Model& model) {
            model.settings.cfd_delay = setup.cfd_delay;
            model.settings.cfd_fraction = setup.cfd_fraction;
            model.settings.pileup_delay = setup.pileup_delay;
            model.settings.cfd_arm = setup.cfd_arm;
          });
    write(FC_DIG_PULSE,
          setup.gate << FC_DIG_PULSE_GATE_SHIFT | setup.pre << FC_DIG_PULSE_PRE_SHIFT |
              setup.inspect << FC_DIG_PULSE_INSPECT_SHIFT,
          [this](dig::Model& model) {
            model.settings.gate = setup.gate;
            model.settings.pre = setup.pre;
            model.settings.inspect = setup.inspect;
          });
    write(FC_DIG_HYSTERESIS, setup.hysteresis | setup.rearm_hold << FC_DIG_HYSTERESIS_REARM_HOLD_SHIFT,
          [this](dig::Model& model) {
            model.settings.hysteresis = setup.hysteresis;
            model.settings.rearm_hold = setup.rearm_hold;
          });
    write(FC_DIG_PILEUP, setup.pileup_threshold << FC_DIG_PILEUP_THRESHOLD_SHIFT,
          [this](dig::Model& model) { model.settings.pileup_threshold = setup.pileup_threshold; });
    if (setup.shape_ratio != 0 || setup.shape_margin != 0) {
      write(FC_DIG_SHAPE, setup.shape_ratio << FC_DIG_SHAPE_RATIO_SHIFT | setup.shape_margin << FC_DIG_SHAPE_MARGIN_SHIFT,
            [this](dig::Model& model) {
              model.settings.shape_ratio = setup.shape_ratio;
              model.settings.shape_margin = setup.shape_margin;
            });
    }
    write(FC_DIG_ENERGY,
          setup.energy_shift << FC_DIG_ENERGY_SHIFT_SHIFT | setup.baseline_shift << FC_DIG_ENERGY_BASELINE_SHIFT_SHIFT,
          [this](dig::Model& model) {
            model.settings.energy_shift = setup.energy_shift;
            model.settings.baseline_shift = setup.baseline_shift;
          });
    write(FC_DIG_TIME_OFFSET, static_cast<uint32_t>(setup.time_offset),
          [this](dig::Model& model) { model.settings.time_offset = setup.time_offset; });
    write(FC_DIG_HEARTBEAT, setup.heartbeat);
    for (int channel = 0; channel < kChannels; channel++) {
      unsigned baseline = static_cast<unsigned>(physics.baseline(channel));
      write(FC_DIG_THRESHOLD(channel), setup.threshold,
            [this, channel](dig::Model& model) { model.channel_settings[channel].threshold = setup.threshold; });
      write(FC_DIG_BASELINE(channel), baseline,
            [channel, baseline](dig::Model& model) { model.channel_settings[channel].baseline = baseline; });
      write(FC_DIG_CHANNEL(channel), FC_DIG_CHANNEL_ENABLE_MASK | static_cast<uint32_t>(channel) << 16,
            [channel](dig::Model& model) { model.channel_settings[channel].enable = true; });
    }

    // time load on a sync pulse, checked against the time register
    write(FC_DIG_TIME_LOAD_LO, static_cast<uint32_t>(kLoadTime));
    write(FC_DIG_TIME_LOAD_HI, static_cast<uint32_t>(kLoadTime >> 32));
    write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
    sync_cycle_ = h.cycle;
    h.pulse_sync();
    h.step();
    ApbResult now = apb.transfer(false, FC_DIG_TIME_NOW_LO, 0);
    if (now.error || now.data != static_cast<uint32_t>(time_of(now.cycle))) {
      fail(format("TIME_NOW_LO read 0x%08x in cycle %" PRIu64 ", loaded time gives 0x%08x", now.data, now.cycle,
                  static_cast<uint32_t>(time_of(now.cycle))));
    }

    // the watermarks need the pipeline's length to carry the loaded time before an enable
    h.steps(32);
    h.checker.restart();
    if (setup.cascade) {
      h.cascade.start(static_cast<int64_t>(time_of(h.cycle)) + h.cascade.offset - h.cascade.latency);
    }
    write(FC_DIG_CONTROL, FC_DIG_CONTROL_ENABLE_MASK | (setup.cascade ? FC_DIG_CONTROL_CASCADE_MASK : 0),
          [](dig::Model& model) { model.settings.enable = true; });
  }

  uint64_t time_of(uint64_t cycle) const {
    return (kLoadTime + 256 * (cycle - sync_cycle_ - 1)) & beat::kTimeMask;
  }

  // module time of an instant of the SiPM model, whose sample of cycle j lies at 4 j ns
  double time_at(double ns) const {
    return static_cast<double>(kLoadTime) + 64.0 * ns - 256.0 * static_cast<double>(sync_cycle_ + 1);
  }

  double now_ns() const { return static_cast<double>(h.cycle) * kNsPerCycle; }

  void run_until(double ns) {
    while (now_ns() < ns) h.step();
  }

  Counts snapshot() {
    apb.write(FC_DIG_SNAPSHOT, FC_DIG_SNAPSHOT_START);
    int polls = 0;
    while (apb.read(FC_DIG_SNAPSHOT) & FC_DIG_SNAPSHOT_BUSY) {
      if (++polls > kChannels + 8) fail("snapshot still busy after " + std::to_string(polls) + " polls");
    }
    Counts counts;
    for (int i = 0; i < FC_DIG_NUM_COUNTERS; i++) {
      ApbResult result = apb.transfer(false, FC_DIG_COUNT(i), 0);
      counts.global[i] = result.data;
      if (result.error) counts.refused.push_back(FC_DIG_COUNT(i));
    }
    counts.channel.resize(kChannels);
    for (int channel = 0; channel < kChannels; channel++) {
      for (int j = 0; j < FC_DIG_NUM_CHAN_COUNTERS; j++) counts.channel[channel][j] = apb.read(FC_DIG_CHAN_COUNT(channel, j));
    }
    return counts;
  }

  // beats accepted in cycles from first up to, not including, last
  size_t beats_between(uint64_t first, uint64_t last) const {
    return static_cast<size_t>(std::lower_bound(accepted_cycles.begin(), accepted_cycles.end(), last) -
                               std::lower_bound(accepted_cycles.begin(), accepted_cycles.end(), first));
  }

  // called after the reference model has taken the samples of a cycle
  std::function<void(uint64_t)> after_model;

  Harness h;
  ApbDriver apb;
  sipm::Model physics;
  dig::Model reference{kChannels};
  Setup setup;
  std::vector<LinkRecord> singles;
  std::vector<LinkRecord> heartbeats;
  std::vector<uint64_t> accepted_cycles;

 private:
  SipmSamples samples_;
  uint64_t sync_cycle_ = 0;
  std::vector<std::pair<uint64_t, std::function<void(dig::Model&)>>> changes_;
  size_t next_change_ = 0;
  bool upstream_known_ = false;
};

double photopeak_or_scatter(std::mt19937_64& rng) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  sipm::Source spectrum;
  if (uniform(rng) < spectrum.photopeak_fraction) return 511.0;
  return spectrum.scatter_min_kev + uniform(rng) * (spectrum.compton_edge_kev - spectrum.scatter_min_kev);
}

std::string heartbeat_figures(const TargetBench& bench, const char* label) {
  int64_t largest_step = 0;
  for (size_t i = 1; i < bench.heartbeats.size(); i++) {
    largest_step = std::max(largest_step, beat::diff48(bench.heartbeats[i].time, bench.heartbeats[i - 1].time));
  }
  return format("%s heartbeats %zu, largest spacing %.0f ns with the link ready in 90%% of the gap, %.0f ns in "
                "all, largest time step %.1f ns",
                label, bench.heartbeats.size(), bench.h.checker.max_spacing_ready * kNsPerCycle,
                bench.h.checker.max_spacing * kNsPerCycle, largest_step / 64.0);
}

// one pulse of the source spectrum on every channel in each round, at random phase, from lead_ns
// ahead; returns the time by which the last one has left the channels
double place_isolated(TargetBench& bench, std::mt19937_64& rng, int rounds, int spacing, double lead_ns) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  double base = bench.now_ns() + lead_ns;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < kChannels; channel++) {
      double cycle = round * spacing + channel * static_cast<double>(spacing) / kChannels + uniform(rng);
      bench.physics.add_pulse(channel, base + cycle * kNsPerCycle, photopeak_or_scatter(rng));
    }
  }
  return base + (rounds + 2) * spacing * kNsPerCycle;
}

// the recommended pile-up settings at a delay, with the offset that cancels the crossing delay
Setup recommended(const TargetBench& bench, unsigned delay) {
  Setup setup;
  setup.cfd_delay = delay;
  setup.pileup_delay = 2;
  setup.pileup_threshold = 256;
  setup.rearm_hold = 3;
  setup.shape_ratio = 206;
  setup.shape_margin = 1000;
  double crossing_ns = bench.physics.shape().cfd_crossing_ns(static_cast<int>(delay), static_cast<int>(setup.cfd_fraction));
  setup.time_offset = -static_cast<int32_t>(std::lround(64.0 * crossing_ns));
  return setup;
}

// flagged share of single pulses in the reference model alone, for the threshold rule below
double isolated_flag_share(uint64_t seed, const Setup& setup) {
  constexpr int kRounds = 60;
  constexpr int kSpacing = 150;
  constexpr int kChannelsUsed = 8;
  sipm::Model physics(kChannelsUsed, seed, sipm::Settings());
  dig::Model model(kChannelsUsed);
  model.settings.cfd_delay = setup.cfd_delay;
  model.settings.cfd_fraction = setup.cfd_fraction;
  model.settings.pileup_delay = setup.pileup_delay;
  model.settings.pileup_threshold = setup.pileup_threshold;
  model.settings.hysteresis = setup.hysteresis;
  model.settings.baseline_shift = setup.baseline_shift;
  for (int channel = 0; channel < kChannelsUsed; channel++) {
    model.channel_settings[channel].threshold = setup.threshold;
    model.channel_settings[channel].baseline = static_cast<unsigned>(physics.baseline(channel));
  }

  std::mt19937_64 rng(seed ^ 0x150ull);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (int round = 0; round < kRounds; round++) {
    for (int channel = 0; channel < kChannelsUsed; channel++) {
      double cycle = 100 + round * kSpacing + channel * static_cast<double>(kSpacing) / kChannelsUsed + uniform(rng);
      physics.add_pulse(channel, cycle * kNsPerCycle, photopeak_or_scatter(rng));
    }
  }

  // the tracked baseline starts from the fixed value only after a cycle with the channels off
  std::vector<uint16_t> samples(kChannelsUsed);
  for (uint64_t cycle = 0; cycle < static_cast<uint64_t>((kRounds + 2) * kSpacing); cycle++) {
    bool active = cycle > 0;
    model.settings.enable = active;
    for (auto& channel : model.channel_settings) channel.enable = active;
    physics.fill(cycle, samples.data(), kChannelsUsed);
    model.cycle(cycle * 256, samples);
  }
  uint64_t flagged = 0;
  for (const dig::Single& single : model.local) flagged += single.pileup;
  return static_cast<double>(flagged) / static_cast<double>(kRounds * kChannelsUsed);
}

// PILEUP is the lowest step of a fixed ladder at which the reference model flags at most 1% more
// single pulses from the source spectrum than at the top step, with E at 1. Photoelectron noise on
// a pulse's decay lifts the differentiator above its valley, so a lower level flags pulses that are
// alone, while the share left at the top step comes from rules that do not depend on PILEUP.
struct PileupLevel {
  unsigned level;
  double single_share;
  double floor_share;
};

PileupLevel pileup_level(uint64_t seed) {
  static std::map<uint64_t, PileupLevel> found;
  auto known = found.find(seed);
  if (known != found.end()) return known->second;
  const std::vector<unsigned> ladder{64, 96, 128, 160, 192, 256, 320, 384, 448, 512, 640, 768, 1024};
  Setup setup;
  setup.pileup_threshold = ladder.back();
  double floor = isolated_flag_share(seed + 1000, setup);
  double share = floor;
  for (unsigned level : ladder) {
    setup.pileup_threshold = level;
    share = isolated_flag_share(seed + 1000, setup);
    if (share <= floor + 0.01) break;
  }
  found[seed] = PileupLevel{setup.pileup_threshold, share, floor};
  return found[seed];
}

// no loss at the rated pulse rates with a busy cascade and a link ready in 90% of cycles
std::string rate_test(const TestArgs& args, bool hot) {
  if (kChannels != 64) fail("needs the 64-channel build");
  constexpr double kRunNs = 100000;
  constexpr double kUpstreamRate = 16.0e6;

  TargetBench bench(args.seed, sipm::Settings());
  Setup setup;
  setup.cascade = true;
  setup.pileup_threshold = pileup_level(args.seed).level;
  bench.start(setup);
  bench.h.sink.set_random(0.9);

  double start_ns = bench.now_ns() + 400;
  double stop_ns = start_ns + kRunNs;
  sipm::Source source;
  source.start_ns = start_ns;
  source.stop_ns = stop_ns;
  if (hot) {
    source.channels = kHotChannels;
    source.pulse_rate_hz = 2.0e6;
  } else {
    for (int channel = 0; channel < kChannels; channel++) source.channels.push_back(channel);
    source.pulse_rate_hz = 16.0e6 / kChannels;
  }
  bench.physics.add_source(source);

  // upstream singles carry the crystals of another digitizer, above this one's
  std::mt19937_64 rng(args.seed ^ 0xCA5CADEull);
  std::exponential_distribution<double> gap(kUpstreamRate / 1e9 / 64.0);
  std::multiset<SingleKey> upstream;
  double upstream_time = static_cast<double>(bench.time_of(bench.h.cycle)) + static_cast<double>(bench.h.cascade.offset);
  double upstream_end = upstream_time + 64.0 * kRunNs;
  // an upstream digitizer sends equal times in index order, so draws within one LSB move up by one
  int64_t last_upstream = 0;
  while ((upstream_time += gap(rng)) < upstream_end) {
    last_upstream = std::max(static_cast<int64_t>(upstream_time), last_upstream + 1);
    CascadeSingle single{last_upstream, 64 + static_cast<unsigned>(rng() % 960),
                         static_cast<unsigned>(rng() % 4096), rng() % 32 == 0};
    bench.h.cascade.add(single);
    upstream.insert(SingleKey{static_cast<uint64_t>(single.time) & beat::kTimeMask, single.local, single.energy,
                              single.pileup});
  }

  bench.run_until(stop_ns + 3000);
  while (bench.h.cascade.pending()) bench.h.step();
  bench.h.steps(1000);
  Counts counts = bench.snapshot();

  uint64_t local_singles = 0;
  std::multiset<SingleKey> missing = upstream;
  for (const LinkRecord& record : bench.singles) {
    if (beat::local_index(record.data) < 64) {
      local_singles++;
      continue;
    }
    auto found = missing.find(key_of(record.time, record.data));
    if (found != missing.end()) missing.erase(found);
  }

  uint64_t pulses = 0;
  std::map<int, uint64_t> per_channel;
  for (const auto& truth : bench.physics.truth()) {
    if (truth.onset_ns < start_ns || truth.onset_ns >= stop_ns) continue;
    pulses++;
    per_channel[truth.channel]++;
  }
  double lowest_rate = 1e12;
  double highest_rate = 0;
  for (int channel : source.channels) {
    double rate = per_channel[channel] / (kRunNs * 1e-3);
    lowest_rate = std::min(lowest_rate, rate);
    highest_rate = std::max(highest_rate, rate);
  }

  uint64_t queue_losses = counts.total(FC_DIG_CHAN_CNT_QUEUE_LOSS);
  uint64_t drops = counts.global[FC_DIG_CNT_DROP_RESERVED] + counts.global[FC_DIG_CNT_DROP_NO_REFERENCE] +
                   counts.global[FC_DIG_CNT_DROP_BACKWARD] + counts.global[FC_DIG_CNT_DROP_LATE];
  uint64_t sort_drops = counts.global[FC_DIG_CNT_SORT_DROP];
  uint64_t sent = counts.total(FC_DIG_CHAN_CNT_SENT);
  uint64_t unmatched = local_singles > sent ? local_singles - sent : sent - local_singles;
  uint64_t expected = bench.reference.local.size();
  uint64_t short_of_model = expected > local_singles ? expected - local_singles : 0;
  uint64_t lost = queue_losses + sort_drops + drops + missing.size() + unmatched + short_of_model;
  double ready = 100.0 * static_cast<double>(bench.h.sink.ready_cycles) / static_cast<double>(bench.h.sink.cycles);

  std::string text = format(
      "no-loss %s: %zu channels at %.2f to %.2f M pulses/s (%" PRIu64 " pulses), upstream %zu singles at %.1f M/s, "
      "link ready %.1f%%: lost %" PRIu64 " (queue %" PRIu64 ", sort %" PRIu64 ", cascade drops %" PRIu64 ", upstream missing %zu, "
      "local singles %" PRIu64 " against %" PRIu64 " counted sent and %" PRIu64 " in the model), triggers %" PRIu64 ", pile-up losses %" PRIu64
      ", flagged %" PRIu64 " (target: none lost): %s",
      hot ? "hot" : "spread", source.channels.size(), lowest_rate, highest_rate, pulses, upstream.size(),
      upstream.size() / (kRunNs * 1e-3), ready, lost, queue_losses, sort_drops, drops, missing.size(), local_singles, sent, expected,
      counts.total(FC_DIG_CHAN_CNT_TRIGGERS), counts.total(FC_DIG_CHAN_CNT_PILEUP_LOSS),
      counts.total(FC_DIG_CHAN_CNT_FLAGGED), lost ? "miss" : "pass");
  figure(text);
  figure(heartbeat_figures(bench, hot ? "no-loss hot" : "no-loss spread"));
  if (counts.global[FC_DIG_CNT_CASCADE_SINGLES] != upstream.size()) {
    fail(format("cascade counted %u singles of %zu sent", counts.global[FC_DIG_CNT_CASCADE_SINGLES], upstream.size()));
  }
  require_counters(counts);
  if (lost) fail("singles lost at the rated rates");
  return text;
}

// fine-time table by the distribution of fractions, then the time error of noise-free pulses
std::string timing_test(const TestArgs& args) {
  // four times the procedure's least count, because the phase mean of the calibration pulses moves
  // the whole table, by 3.6 ps rms at 100,000 singles
  constexpr int kCalibrationRounds = 6400;
  constexpr int kMeasureRounds = 160;
  constexpr int kSpacing = 100;
  constexpr double kLowKev = 100;
  constexpr double kHighKev = 700;

  sipm::Settings settings;
  settings.noise_free = true;
  TargetBench bench(args.seed, settings);
  Setup setup;
  setup.baseline_shift = 0;
  setup.threshold = 40;
  double crossing_ns = bench.physics.shape().cfd_crossing_ns(static_cast<int>(setup.cfd_delay),
                                                              static_cast<int>(setup.cfd_fraction));
  setup.time_offset = -static_cast<int32_t>(std::lround(64.0 * crossing_ns));
  bench.start(setup);

  std::mt19937_64 rng(args.seed ^ 0x7131ull);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  auto place = [&](int rounds) {
    double base = bench.now_ns() + 200;
    for (int round = 0; round < rounds; round++) {
      for (int channel = 0; channel < kChannels; channel++) {
        double cycle = round * kSpacing + channel * static_cast<double>(kSpacing) / kChannels + uniform(rng);
        double energy = kLowKev + (kHighKev - kLowKev) * uniform(rng);
        bench.physics.add_pulse(channel, base + cycle * kNsPerCycle, energy);
      }
    }
    return base + (rounds * kSpacing + 2 * kSpacing) * kNsPerCycle;
  };

  // calibration with the identity table
  size_t calibration_first = bench.physics.truth().size();
  bench.run_until(place(kCalibrationRounds));
  size_t calibration_pulses = bench.physics.truth().size() - calibration_first;
  double phase_sum = 0;
  for (size_t i = calibration_first; i < bench.physics.truth().size(); i++) {
    double sample = (bench.physics.truth()[i].onset_ns + crossing_ns) / kNsPerCycle;
    phase_sum += sample - std::floor(sample);
  }
  double phase_offset = (phase_sum / static_cast<double>(calibration_pulses) - 0.5) * kNsPerCycle * 1000;
  std::array<uint64_t, 256> histogram{};
  uint64_t collected = 0;
  for (const LinkRecord& record : bench.singles) {
    histogram[(record.time - static_cast<uint64_t>(static_cast<int64_t>(setup.time_offset))) & 0xFF]++;
    collected++;
  }
  if (collected != calibration_pulses) {
    fail(format("calibration gave %" PRIu64 " singles for %zu pulses", collected, calibration_pulses));
  }

  uint64_t below = 0;
  for (unsigned fraction = 0; fraction < 256; fraction++) {
    uint64_t entry = (256 * (2 * below + histogram[fraction]) + collected) / (2 * collected);
    bench.write(FC_DIG_FINE(fraction), static_cast<uint32_t>(entry) & FC_DIG_FINE_MASK,
                [fraction, entry](dig::Model& model) { model.fine[fraction] = static_cast<int32_t>(entry); });
    below += histogram[fraction];
  }

  // measurement at random phase
  size_t first_truth = bench.physics.truth().size();
  size_t first_single = bench.singles.size();
  bench.run_until(place(kMeasureRounds));

  std::vector<std::vector<std::pair<double, double>>> expected(kChannels);
  for (size_t i = first_truth; i < bench.physics.truth().size(); i++) {
    const auto& truth = bench.physics.truth()[i];
    double time = bench.time_at(truth.onset_ns + crossing_ns) + setup.time_offset;
    expected[truth.channel].push_back({time, truth.energy_kev});
  }
  for (auto& list : expected) std::sort(list.begin(), list.end());

  std::array<double, 10> sum{};
  std::array<double, 10> count{};
  double square = 0;
  double total = 0;
  size_t measured = 0;
  for (size_t i = first_single; i < bench.singles.size(); i++) {
    const LinkRecord& record = bench.singles[i];
    unsigned channel = beat::local_index(record.data);
    if (channel >= static_cast<unsigned>(kChannels)) fail("single of an unknown crystal");
    const auto& list = expected[channel];
    double time = static_cast<double>(record.time);
    auto next = std::lower_bound(list.begin(), list.end(), std::make_pair(time, 0.0));
    auto best = next;
    if (next == list.end() || (next != list.begin() && time - std::prev(next)->first < next->first - time)) best = std::prev(next);
    double error = (time - best->first) * kLsbPs;
    if (std::fabs(error) > 1000) fail(format("single on crystal %u lies %.0f ps from every pulse", channel, error));
    int tenth = std::clamp(static_cast<int>((best->second - kLowKev) / ((kHighKev - kLowKev) / 10)), 0, 9);
    sum[tenth] += error;
    count[tenth]++;
    square += error * error;
    total += error;
    measured++;
  }
  if (measured != bench.physics.truth().size() - first_truth) {
    fail(format("measurement gave %zu singles for %zu pulses", measured, bench.physics.truth().size() - first_truth));
  }

  double rms = std::sqrt(square / measured);
  double worst = 0;
  std::string tenths;
  for (int tenth = 0; tenth < 10; tenth++) {
    double mean = sum[tenth] / count[tenth];
    worst = std::max(worst, std::fabs(mean));
    tenths += format("%s%.1f", tenth ? " " : "", mean);
  }
  bool pass = rms <= 20.0 && worst <= 8.0;
  std::string text = format(
      "timing: %" PRIu64 " calibration singles (their phase mean %+.1f ps off centre), %zu measured from %.0f to %.0f keV, error %.1f ps rms, mean %.1f ps, "
      "mean per tenth [%s] ps, worst %.1f ps (target 20 ps rms, 8 ps mean): %s",
      collected, phase_offset, measured, kLowKev, kHighKev, rms, total / measured, tenths.c_str(), worst, pass ? "pass" : "miss");
  figure(text);
  if (!pass) fail("time error target missed");
  return text;
}

// Noisy pulses of the source spectrum at the recommended settings, with D taken from the seed. Every
// pulse must leave one single, equal to the model's, and the singles are timed against the true
// pulses. Before the arming level, a sign change of c on the baseline noise timed most of them one
// or two samples early. The identity table leaves an interpolation error of a few hundred ps, so a
// small share lies beyond 1 ns.
std::string timing_noisy_test(const TestArgs& args) {
  constexpr int kRounds = 250;
  constexpr int kSpacing = 100;
  constexpr double kMistimedPs = 1000;
  constexpr double kMistimedShare = 2.0;
  constexpr double kSamplePs = 4000;

  TargetBench bench(args.seed, sipm::Settings());
  Setup setup = recommended(bench, static_cast<unsigned>(1 + (args.seed - 1) % 8));
  setup.cfd_arm = 256;
  bench.start(setup);

  std::mt19937_64 rng(args.seed ^ 0x0153ull);
  bench.run_until(place_isolated(bench, rng, kRounds, kSpacing, 200));
  Counts counts = bench.snapshot();

  double crossing_ns = bench.physics.shape().cfd_crossing_ns(static_cast<int>(setup.cfd_delay),
                                                              static_cast<int>(setup.cfd_fraction));
  std::vector<std::vector<double>> truth(kChannels);
  for (const auto& pulse : bench.physics.truth())
    truth[pulse.channel].push_back(bench.time_at(pulse.onset_ns + crossing_ns) + setup.time_offset);
  for (auto& list : truth) std::sort(list.begin(), list.end());

  std::multiset<SingleKey> unmatched;
  for (const dig::Single& single : bench.reference.local)
    unmatched.insert(SingleKey{single.time, single.local, single.energy, single.pileup});
  uint64_t unexpected = 0;
  uint64_t mistimed = 0;
  uint64_t early = 0;
  double worst = 0;
  for (const LinkRecord& record : bench.singles) {
    auto found = unmatched.find(key_of(record.time, record.data));
    if (found == unmatched.end()) {
      unexpected++;
    } else {
      unmatched.erase(found);
    }
    unsigned channel = beat::local_index(record.data);
    if (channel >= static_cast<unsigned>(kChannels)) fail("single of an unknown crystal");
    const auto& list = truth[channel];
    double time = static_cast<double>(record.time);
    auto next = std::lower_bound(list.begin(), list.end(), time);
    auto best = next;
    if (next == list.end() || (next != list.begin() && time - *std::prev(next) < *next - time)) best = std::prev(next);
    double error = (time - *best) * kLsbPs;
    mistimed += std::fabs(error) > kMistimedPs;
    early += error < -kSamplePs;
    if (std::fabs(error) > std::fabs(worst)) worst = error;
  }

  size_t pulses = bench.physics.truth().size();
  double share = bench.singles.empty() ? 100.0 : 100.0 * static_cast<double>(mistimed) / static_cast<double>(bench.singles.size());
  bool pass = bench.singles.size() == pulses && share <= kMistimedShare && early == 0;
  std::string text = format("noisy timing D=%u F=%u CFD_ARM=%u: %zu singles for %zu pulses, %.2f%% more than 1 ns from "
                            "the true time (at most %.1f%%), %" PRIu64 " more than a sample early, worst %.0f ps; "
                            "%" PRIu64 " unexpected and %zu missing against the model: %s",
                            setup.cfd_delay, setup.cfd_fraction, setup.cfd_arm, bench.singles.size(), pulses, share,
                            kMistimedShare, early, worst, unexpected, unmatched.size(), pass ? "pass" : "miss");
  figure(text);
  require_counters(counts);
  if (unexpected || !unmatched.empty()) fail("link singles differ from the model");
  if (!pass) fail("noisy pulses mistimed or lost");
  return text;
}

// Isolated pulses flagged by the rule with a one-sample re-arm at E 1 and PILEUP 160, in 8,000
// pulses of the source spectrum. The target allows no more.
constexpr double kIsolatedFlaggedBefore = 1.25;

// Pairs over the flagging target's range at the recommended pile-up settings, with isolated pulses
// of the source spectrum beside them: every separation in samples up to INSPECT, and the smaller
// pulse at 2, 4 and 8 times the threshold.
std::string pileup_test(const TestArgs& args, unsigned delay) {
  constexpr int kPairs = 1000;
  constexpr int kIsolated = 2000;

  TargetBench bench(args.seed, sipm::Settings());
  Setup setup = recommended(bench, delay);
  double crossing_ns = bench.physics.shape().cfd_crossing_ns(static_cast<int>(delay), static_cast<int>(setup.cfd_fraction));
  bench.start(setup);

  struct Point {
    int separation;
    int amplitude;
    size_t begin;
    size_t end;
  };
  std::vector<Point> points;
  std::vector<pileup::Event> events;
  uint64_t next_cycle = bench.h.cycle + 100;
  auto add = [&](int separation, int amplitude, int count) {
    uint64_t seed = (args.seed << 20) ^ (delay << 16) ^ (static_cast<uint64_t>(separation) << 4) ^ static_cast<uint64_t>(amplitude);
    std::vector<pileup::Event> placed = pileup::place(bench.physics, seed, next_cycle, count, kChannels, separation,
                                                      amplitude, setup.threshold);
    points.push_back(Point{separation, amplitude, events.size(), events.size() + placed.size()});
    events.insert(events.end(), placed.begin(), placed.end());
    next_cycle = placed.back().first + pileup::kSpacing;
  };
  add(0, 0, kIsolated);
  for (int separation : {4, 5, 6, 8, 12, static_cast<int>(setup.inspect)}) {
    for (int amplitude : {2, 4, 8}) add(separation, amplitude, kPairs);
  }

  // pile-up losses of the event's channel in the model as its window opens
  std::vector<uint64_t> losses(events.size());
  size_t next_window = 0;
  bench.after_model = [&](uint64_t cycle) {
    while (next_window < events.size() && events[next_window].first - 8 == cycle + 1) {
      losses[next_window] = bench.reference.units[events[next_window].channel].counts[dig::kPileupLoss];
      next_window++;
    }
  };
  bench.run_until(static_cast<double>(next_cycle + pileup::kSpacing) * kNsPerCycle);
  bench.after_model = nullptr;
  Counts counts = bench.snapshot();

  // the link against the model, single by single and counter by counter
  std::vector<std::vector<pileup::Seen>> link(kChannels);
  std::vector<std::vector<pileup::Seen>> modelled(kChannels);
  std::multiset<SingleKey> unmatched;
  for (const dig::Single& single : bench.reference.local) {
    modelled[single.channel].push_back(pileup::Seen{single.time, single.pileup});
    unmatched.insert(SingleKey{single.time, single.local, single.energy, single.pileup});
  }
  uint64_t unexpected = 0;
  for (const LinkRecord& record : bench.singles) {
    unsigned channel = beat::local_index(record.data);
    if (channel >= static_cast<unsigned>(kChannels)) fail("single of an unknown crystal");
    link[channel].push_back(pileup::Seen{record.time, beat::pileup(record.data)});
    auto found = unmatched.find(key_of(record.time, record.data));
    if (found == unmatched.end()) {
      unexpected++;
    } else {
      unmatched.erase(found);
    }
  }
  std::string differences;
  for (int counter : {FC_DIG_CHAN_CNT_TRIGGERS, FC_DIG_CHAN_CNT_FLAGGED, FC_DIG_CHAN_CNT_PILEUP_LOSS,
                      FC_DIG_CHAN_CNT_NO_CROSSING}) {
    uint64_t modelled_total = 0;
    for (const auto& unit : bench.reference.units) modelled_total += unit.counts[counter];
    if (counts.total(counter) != modelled_total) {
      differences += format(" counter %d %" PRIu64 " against %" PRIu64 " in the model;", counter, counts.total(counter),
                            modelled_total);
    }
  }

  bool pass = unexpected == 0 && unmatched.empty() && differences.empty();
  std::string table;
  double lowest = 100.0;
  double isolated = 0;
  for (const Point& point : points) {
    pileup::Tally seen;
    pileup::Tally model;
    for (size_t e = point.begin; e < point.end; e++) {
      const pileup::Event& event = events[e];
      uint64_t after = e + kChannels < events.size() ? losses[e + kChannels]
                                                      : bench.reference.units[event.channel].counts[dig::kPileupLoss];
      bool lost = after > losses[e];
      uint64_t first = static_cast<uint64_t>(bench.time_at(event.onset_ns + crossing_ns) + setup.time_offset);
      uint64_t window = (bench.time_of(event.first - 8) + static_cast<uint64_t>(static_cast<int64_t>(setup.time_offset))) &
                        beat::kTimeMask;
      uint64_t limit = pileup::first_limit(event, window, first, setup.gate, setup.pre);
      seen.add(pileup::classify(link[event.channel], window, limit, lost));
      model.add(pileup::classify(modelled[event.channel], window, limit, lost));
    }
    if (point.separation == 0) {
      isolated = seen.share();
      pass &= isolated <= kIsolatedFlaggedBefore;
      figure(format("pile-up D=%u E=2: %" PRIu64 " isolated pulses of the source spectrum, flagged %.2f%% (model %.2f%%, "
                    "at most %.2f%%)",
                    delay, seen.total, isolated, model.share(), kIsolatedFlaggedBefore));
      continue;
    }
    lowest = std::min(lowest, seen.share());
    pass &= seen.share() >= 99.0;
    std::string line = format("%d ns %dx %.2f%%", 4 * point.separation, point.amplitude, seen.share());
    table += (table.empty() ? "" : ", ") + line;
    figure(format("pile-up D=%u E=2 PILEUP=%u SHAPE=%u/%u: %" PRIu64 " pairs %d ns apart, smaller pulse %d x threshold, "
                  "detected %.2f%% (model %.2f%%), %" PRIu64 " unflagged, %" PRIu64 " without a single (target 99%%)",
                  delay, setup.pileup_threshold, setup.shape_ratio, setup.shape_margin, seen.total, 4 * point.separation,
                  point.amplitude, seen.share(), model.share(), seen.unflagged, seen.silent));
  }
  std::string text = format("pile-up D=%u: lowest %.2f%%, isolated flagged %.2f%%; %s; %zu link singles against %zu "
                            "modelled, %" PRIu64 " unexpected, %zu missing;%s %s",
                            delay, lowest, isolated, table.c_str(), bench.singles.size(), bench.reference.local.size(),
                            unexpected, unmatched.size(), differences.c_str(), pass ? "pass" : "miss");
  figure(text);
  require_counters(counts);
  if (unexpected || !unmatched.empty() || !differences.empty()) fail("link singles or counters differ from the model");
  if (!pass) miss_target(format("pile-up flagging target missed, lowest %.2f%%, isolated flagged %.2f%%", lowest, isolated));
  return text;
}

// Isolated pulses of the source spectrum at random phase, with the recommended re-arm hold and
// edge settings and the shape check off, so that only a re-trigger on a tail or an edge from noise
// could flag one. Every pulse must trigger exactly once.
std::string tail_retrigger_test(const TestArgs& args) {
  constexpr int kPulses = 2000;
  constexpr double kFlaggedAtMost = 0.25;

  TargetBench bench(args.seed, sipm::Settings());
  Setup setup;
  setup.pileup_delay = 2;
  setup.pileup_threshold = 256;
  setup.rearm_hold = 3;
  bench.start(setup);

  std::vector<pileup::Event> events =
      pileup::place(bench.physics, args.seed ^ 0x7a11ull, bench.h.cycle + 100, kPulses, kChannels, 0, 0, setup.threshold);
  bench.run_until(static_cast<double>(events.back().first + 2 * pileup::kSpacing) * kNsPerCycle);
  Counts counts = bench.snapshot();

  uint64_t flagged = 0;
  for (const LinkRecord& record : bench.singles) flagged += beat::pileup(record.data);
  uint64_t modelled_triggers = 0;
  for (const auto& unit : bench.reference.units) modelled_triggers += unit.counts[dig::kTriggers];
  uint64_t triggers = counts.total(FC_DIG_CHAN_CNT_TRIGGERS);
  double share = 100.0 * static_cast<double>(flagged) / kPulses;
  bool pass = triggers == kPulses && bench.singles.size() == kPulses && share <= kFlaggedAtMost;
  std::string text = format("tail re-trigger: %d isolated pulses, %" PRIu64 " triggers (model %" PRIu64 "), %zu singles, "
                            "%.2f%% flagged (at most %.2f%%), pile-up losses %" PRIu64 ": %s",
                            kPulses, triggers, modelled_triggers, bench.singles.size(), share, kFlaggedAtMost,
                            counts.total(FC_DIG_CHAN_CNT_PILEUP_LOSS), pass ? "pass" : "miss");
  figure(text);
  require_counters(counts);
  if (!pass) fail("isolated pulses re-triggered or flagged");
  return text;
}

// isolated pulses on a ready link, each single against the bound from its crossing sample
std::string latency_test(const TestArgs& args) {
  constexpr int kRounds = 200;
  constexpr int kSpacing = 160;

  TargetBench bench(args.seed, sipm::Settings());
  Setup setup;
  setup.pileup_threshold = pileup_level(args.seed).level;
  bench.start(setup);

  std::mt19937_64 rng(args.seed ^ 0x1a7eull);
  bench.run_until(place_isolated(bench, rng, kRounds, kSpacing, 400));

  // the identity table leaves T(m - 1) in the upper bits of time less the offset
  const uint64_t bound = setup.inspect + 36;
  uint64_t worst = 0;
  uint64_t over_plain = 0;
  int64_t worst_margin = 0;
  for (const LinkRecord& record : bench.singles) {
    uint64_t raw = (record.time - static_cast<uint64_t>(static_cast<int64_t>(setup.time_offset))) & beat::kTimeMask;
    uint64_t before = ((raw & ~uint64_t{0xFF}) - bench.time_of(0)) & beat::kTimeMask;
    uint64_t crossing = before / 256 + 1;
    if (record.cycle < crossing) fail("single on the link before its crossing sample");
    uint64_t latency = record.cycle - crossing;
    uint64_t allowed = bound + bench.beats_between(crossing, record.cycle);
    worst = std::max(worst, latency);
    if (latency > bound) over_plain++;
    worst_margin = std::max(worst_margin, static_cast<int64_t>(latency) - static_cast<int64_t>(allowed));
  }
  bool pass = worst_margin <= 0 && !bench.singles.empty();
  std::string text = format(
      "latency: %zu singles of %zu pulses, largest %" PRIu64 " cycles (%.0f ns) from the crossing sample, bound I + 36 = %" PRIu64
      " cycles with I = %u, %" PRIu64 " over it before one cycle per beat sent ahead, worst margin %" PRId64
      " cycles: %s",
      bench.singles.size(), bench.physics.truth().size(), worst, worst * kNsPerCycle, bound, setup.inspect, over_plain, worst_margin,
      pass ? "pass" : "miss");
  figure(text);
  if (!pass) fail("latency bound missed");
  return text;
}

// heartbeat cadence behind a link ready in 90% of cycles, random and in every window of 10
std::string heartbeat_test(const TestArgs& args) {
  constexpr double kRunNs = 100000;
  std::string text;
  bool pass = true;
  for (int pattern = 0; pattern < 2; pattern++) {
    TargetBench bench(args.seed + pattern, sipm::Settings());
    Setup setup;
    setup.cascade = true;
    setup.pileup_threshold = pileup_level(args.seed).level;
    bench.start(setup);
    if (pattern == 0) {
      bench.h.sink.set_random(0.9);
    } else {
      bench.h.sink.set_bounded(10);
    }

    double start_ns = bench.now_ns() + 400;
    sipm::Source source;
    for (int channel = 0; channel < kChannels; channel++) source.channels.push_back(channel);
    source.pulse_rate_hz = 1.0e6;
    source.start_ns = start_ns;
    source.stop_ns = start_ns + kRunNs;
    bench.physics.add_source(source);

    std::mt19937_64 rng(args.seed ^ 0x4b3a7ull);
    std::exponential_distribution<double> gap(4.0e6 / 1e9 / 64.0);
    double upstream_time = static_cast<double>(bench.time_of(bench.h.cycle)) + static_cast<double>(bench.h.cascade.offset);
    double upstream_end = upstream_time + 64.0 * kRunNs;
    int64_t last_upstream = 0;
    while ((upstream_time += gap(rng)) < upstream_end) {
      last_upstream = std::max(static_cast<int64_t>(upstream_time), last_upstream + 1);
      bench.h.cascade.add(CascadeSingle{last_upstream, 64 + static_cast<unsigned>(rng() % 960),
                                        static_cast<unsigned>(rng() % 4096), false});
    }
    bench.run_until(source.stop_ns + 2000);

    double spacing = bench.h.checker.max_spacing_ready * kNsPerCycle;
    pass &= spacing <= 64.0 && bench.heartbeats.size() > 1000;
    std::string line = heartbeat_figures(bench, pattern == 0 ? "heartbeat random 90%:" : "heartbeat 9 of 10:");
    figure(line + format(" (target 64 ns): %s", spacing <= 64.0 ? "pass" : "miss"));
    text += (pattern ? "; " : "") + line;
  }
  if (!pass) fail("heartbeat spacing target missed");
  return text;
}

const TestRegistration kRateHot("targets_rate_hot", [](const TestArgs& args) { return rate_test(args, true); });
const TestRegistration kRateSpread("targets_rate_spread", [](const TestArgs& args) { return rate_test(args, false); });
const TestRegistration kTiming("targets_timing", timing_test);
const TestRegistration kTimingNoisy("targets_timing_noisy", timing_noisy_test);
const TestRegistration kLatency("targets_latency", latency_test);
const TestRegistration kHeartbeat("targets_heartbeat", heartbeat_test);
const TestRegistration kTailRetrigger("pileup_tail_retrigger", tail_retrigger_test);

struct PileupRegistrations {
  PileupRegistrations() {
    for (unsigned delay = 1; delay <= 8; delay++) {
      test_registry()["targets_pileup_d" + std::to_string(delay)] = [delay](const TestArgs& args) {
        return pileup_test(args, delay);
      };
    }
  }
} const kPileup;

}  // namespace
