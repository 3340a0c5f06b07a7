#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "dig_model.h"
#include "pileup_pairs.h"
#include "sipm.h"

namespace {

constexpr int kChannels = 8;
constexpr unsigned kThreshold = 64;
constexpr uint64_t kStart = 100;
// a single further than this from the true time of its pulse counts as mistimed (1 ns)
constexpr int64_t kTimeTolerance = 64;

struct Options {
  int pairs = 1000;
  int isolated = 8000;
  unsigned pileup = 256;
  unsigned ratio = 206;
  unsigned margin = 1000;
  unsigned rearm_hold = 3;
  unsigned arm = 256;
  uint64_t seed = 1;
  std::vector<int> delays{1, 2, 3, 4, 5, 6, 7, 8};
  std::vector<int> fractions{8};
  std::vector<int> pileup_delays{1, 2};
  std::vector<int> separations{4, 5, 6, 8, 12, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 64};
  std::vector<int> amplitudes{2, 4, 8};
};

struct Setting {
  unsigned delay;
  unsigned fraction;
  unsigned pileup_delay;
};

// isolated singles against the true times of their pulses
struct Timing {
  uint64_t pulses = 0;
  uint64_t singles = 0;
  uint64_t mistimed = 0;
  uint64_t early = 0;
  uint64_t without_crossing = 0;
  int64_t worst = 0;
  double share(uint64_t count) const {
    return singles ? 100.0 * static_cast<double>(count) / static_cast<double>(singles) : 0.0;
  }
};

struct Result {
  pileup::Tally tally;
  Timing timing;
};

dig::Model make_model(const sipm::Model& physics, const Options& options, const Setting& setting) {
  dig::Model model(kChannels);
  model.settings.cfd_delay = setting.delay;
  model.settings.cfd_fraction = setting.fraction;
  model.settings.cfd_arm = options.arm;
  model.settings.pileup_delay = setting.pileup_delay;
  model.settings.pileup_threshold = options.pileup;
  model.settings.shape_ratio = options.ratio;
  model.settings.shape_margin = options.margin;
  model.settings.rearm_hold = options.rearm_hold;
  model.settings.baseline_shift = 4;
  for (int channel = 0; channel < kChannels; channel++) {
    model.channel_settings[channel].threshold = kThreshold;
    model.channel_settings[channel].baseline = static_cast<unsigned>(physics.baseline(channel));
  }
  return model;
}

// One SiPM stream feeds a model per setting, and every event is classified in each of them.
std::vector<Result> run(const Options& options, int count, uint64_t seed, int separation, int amplitude,
                               const std::vector<Setting>& settings) {
  sipm::Model physics(kChannels, seed, sipm::Settings());
  std::vector<pileup::Event> events =
      pileup::place(physics, seed ^ 0x5eedull, kStart, count, kChannels, separation, amplitude, kThreshold);

  std::vector<dig::Model> models;
  for (const Setting& setting : settings) models.push_back(make_model(physics, options, setting));

  // pile-up losses of each channel at the start of every window
  std::vector<std::vector<uint64_t>> losses(models.size(), std::vector<uint64_t>(events.size()));
  std::vector<uint16_t> samples(kChannels);
  const uint64_t end = events.back().first + 2 * pileup::kSpacing;
  size_t next = 0;
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    while (next < events.size() && events[next].first - 8 == cycle) {
      for (size_t m = 0; m < models.size(); m++)
        losses[m][next] = models[m].units[events[next].channel].counts[dig::kPileupLoss];
      next++;
    }
    bool active = cycle > 0;
    physics.fill(cycle, samples.data(), kChannels);
    for (dig::Model& model : models) {
      model.settings.enable = active;
      for (auto& channel : model.channel_settings) channel.enable = active;
      model.cycle(cycle * 256, samples);
    }
  }

  std::vector<Result> results(models.size());
  for (size_t m = 0; m < models.size(); m++) {
    Timing& timing = results[m].timing;
    std::vector<std::vector<pileup::Seen>> singles(kChannels);
    for (const dig::Single& single : models[m].local) singles[single.channel].push_back({single.time, single.pileup});
    double crossing = physics.shape().cfd_crossing_ns(static_cast<int>(settings[m].delay),
                                                      static_cast<int>(settings[m].fraction));
    for (size_t e = 0; e < events.size(); e++) {
      const pileup::Event& event = events[e];
      const dig::Channel& unit = models[m].units[event.channel];
      uint64_t after = e + kChannels < events.size() ? losses[m][e + kChannels] : unit.counts[dig::kPileupLoss];
      uint64_t window = 256 * (event.first - 8);
      uint64_t first = static_cast<uint64_t>(64.0 * (event.onset_ns + crossing));
      const dig::Settings& used = models[m].settings;
      uint64_t limit = pileup::first_limit(event, window, first, used.gate, used.pre);
      results[m].tally.add(pileup::classify(singles[event.channel], window, limit, after > losses[m][e]));
      if (separation != 0) continue;

      // the earliest single in the window is the pulse's own
      timing.pulses++;
      const pileup::Seen* own = nullptr;
      for (const pileup::Seen& seen : singles[event.channel]) {
        if (seen.time < window || seen.time >= window + 256 * pileup::kSpacing) continue;
        if (!own || seen.time < own->time) own = &seen;
      }
      if (!own) continue;
      timing.singles++;
      int64_t error = static_cast<int64_t>(own->time) - static_cast<int64_t>(first);
      timing.mistimed += error > kTimeTolerance || error < -kTimeTolerance;
      timing.early += error < -6 * 64;
      if (std::llabs(error) > std::llabs(timing.worst)) timing.worst = error;
    }
    for (const dig::Channel& unit : models[m].units) timing.without_crossing += unit.counts[dig::kNoCrossing];
  }
  return results;
}

std::vector<int> parse_list(const char* text) {
  std::vector<int> values;
  for (const char* p = text; *p;) {
    values.push_back(std::atoi(p));
    while (*p && *p != ',') p++;
    if (*p) p++;
  }
  return values;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string name = argv[i];
    const char* value = argv[i + 1];
    if (name == "--pairs") {
      options.pairs = std::atoi(value);
    } else if (name == "--isolated") {
      options.isolated = std::atoi(value);
    } else if (name == "--pileup") {
      options.pileup = static_cast<unsigned>(std::atoi(value));
    } else if (name == "--ratio") {
      options.ratio = static_cast<unsigned>(std::atoi(value));
    } else if (name == "--margin") {
      options.margin = static_cast<unsigned>(std::atoi(value));
    } else if (name == "--arm") {
      options.arm = static_cast<unsigned>(std::atoi(value));
    } else if (name == "--fractions") {
      options.fractions = parse_list(value);
    } else if (name == "--hold") {
      options.rearm_hold = static_cast<unsigned>(std::atoi(value));
    } else if (name == "--seed") {
      options.seed = std::strtoull(value, nullptr, 0);
    } else if (name == "--delays") {
      options.delays = parse_list(value);
    } else if (name == "--e") {
      options.pileup_delays = parse_list(value);
    } else if (name == "--separations") {
      options.separations = parse_list(value);
    } else if (name == "--amplitudes") {
      options.amplitudes = parse_list(value);
    } else {
      std::fprintf(stderr, "unknown option %s\n", name.c_str());
      return 2;
    }
  }
  if (argc % 2 == 0) {
    std::fprintf(stderr, "option %s has no value\n", argv[argc - 1]);
    return 2;
  }

  std::vector<Setting> settings;
  for (int e : options.pileup_delays)
    for (int f : options.fractions)
      for (int d : options.delays)
        settings.push_back(Setting{static_cast<unsigned>(d), static_cast<unsigned>(f), static_cast<unsigned>(e)});

  std::vector<Result> isolated = run(options, options.isolated, options.seed, 0, 0, settings);
  std::printf("PILEUP %u, SHAPE_RATIO %u, SHAPE_MARGIN %u, REARM_HOLD %u, CFD_ARM %u, %d pairs a point, %d isolated "
              "pulses of the source spectrum\n",
              options.pileup, options.ratio, options.margin, options.rearm_hold, options.arm, options.pairs,
              options.isolated);

  // timing of isolated pulses
  std::printf("%2s %2s %2s %8s %8s %9s %10s %8s %10s %9s\n", "D", "F", "E", "pulses", "singles", "off 1 ns",
              "early 6 ns", "worst ns", "no crossing", "flagged");
  int missing = 0;
  for (size_t m = 0; m < settings.size(); m++) {
    const Timing& timing = isolated[m].timing;
    missing += timing.singles != timing.pulses;
    std::printf("%2u %2u %2u %8llu %8llu %8.2f%% %10llu %8.2f %10llu %8.2f%%\n", settings[m].delay,
                settings[m].fraction, settings[m].pileup_delay, static_cast<unsigned long long>(timing.pulses),
                static_cast<unsigned long long>(timing.singles), timing.share(timing.mistimed),
                static_cast<unsigned long long>(timing.early), static_cast<double>(timing.worst) / 64.0,
                static_cast<unsigned long long>(timing.without_crossing),
                isolated[m].tally.share());
  }
  std::fflush(stdout);

  std::printf("%2s %2s %2s %7s %4s %9s %8s %7s %9s\n", "D", "F", "E", "sep ns", "amp", "detected", "unflag", "silent",
              "isolated");
  int below = 0;
  for (int separation : options.separations) {
    for (int amplitude : options.amplitudes) {
      uint64_t seed = options.seed * 1000003 + static_cast<uint64_t>(separation) * 131 + static_cast<uint64_t>(amplitude);
      std::vector<Result> results = run(options, options.pairs, seed, separation, amplitude, settings);
      for (size_t m = 0; m < settings.size(); m++) {
        const pileup::Tally& tally = results[m].tally;
        below += tally.share() < 99.0;
        std::printf("%2u %2u %2u %7d %4d %8.2f%% %8llu %7llu %8.2f%%\n", settings[m].delay, settings[m].fraction,
                    settings[m].pileup_delay, separation * 4, amplitude, tally.share(),
                    static_cast<unsigned long long>(tally.unflagged), static_cast<unsigned long long>(tally.silent),
                    isolated[m].tally.share());
      }
      std::fflush(stdout);
    }
  }
  std::printf("points below 99%%: %d\n", below);
  std::printf("settings with an isolated pulse without its single: %d\n", missing);
  return below || missing ? 1 : 0;
}
