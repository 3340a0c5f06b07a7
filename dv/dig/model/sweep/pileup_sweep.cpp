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
constexpr unsigned kFraction = 8;
constexpr uint64_t kStart = 100;

struct Options {
  int pairs = 1000;
  int isolated = 8000;
  unsigned pileup = 256;
  unsigned ratio = 206;
  unsigned margin = 1000;
  unsigned rearm_hold = 3;
  uint64_t seed = 1;
  std::vector<int> delays{1, 2, 3, 4, 5, 6, 7, 8};
  std::vector<int> pileup_delays{1, 2};
  std::vector<int> separations{4, 5, 6, 8, 12, 64};
  std::vector<int> amplitudes{2, 4, 8};
};

struct Setting {
  unsigned delay;
  unsigned pileup_delay;
};

dig::Model make_model(const sipm::Model& physics, const Options& options, const Setting& setting) {
  dig::Model model(kChannels);
  model.settings.cfd_delay = setting.delay;
  model.settings.cfd_fraction = kFraction;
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
std::vector<pileup::Tally> run(const Options& options, int count, uint64_t seed, int separation, int amplitude,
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

  std::vector<pileup::Tally> tallies(models.size());
  for (size_t m = 0; m < models.size(); m++) {
    std::vector<std::vector<pileup::Seen>> singles(kChannels);
    for (const dig::Single& single : models[m].local) singles[single.channel].push_back({single.time, single.pileup});
    double crossing = physics.shape().cfd_crossing_ns(static_cast<int>(settings[m].delay), kFraction);
    for (size_t e = 0; e < events.size(); e++) {
      const pileup::Event& event = events[e];
      const dig::Channel& unit = models[m].units[event.channel];
      uint64_t after = e + kChannels < events.size() ? losses[m][e + kChannels] : unit.counts[dig::kPileupLoss];
      uint64_t window = 256 * (event.first - 8);
      uint64_t first = static_cast<uint64_t>(64.0 * (event.onset_ns + crossing));
      const dig::Settings& used = models[m].settings;
      uint64_t limit = pileup::first_limit(event, window, first, used.gate, used.pre);
      tallies[m].add(pileup::classify(singles[event.channel], window, limit, after > losses[m][e]));
    }
  }
  return tallies;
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
    for (int d : options.delays) settings.push_back(Setting{static_cast<unsigned>(d), static_cast<unsigned>(e)});

  std::vector<pileup::Tally> isolated = run(options, options.isolated, options.seed, 0, 0, settings);
  std::printf("PILEUP %u, SHAPE_RATIO %u, SHAPE_MARGIN %u, REARM_HOLD %u, %d pairs a point, %d isolated pulses of the "
              "source spectrum\n",
              options.pileup, options.ratio, options.margin, options.rearm_hold, options.pairs, options.isolated);
  std::printf("%2s %2s %7s %4s %9s %8s %7s %9s\n", "D", "E", "sep ns", "amp", "detected", "unflag", "silent",
              "isolated");
  int below = 0;
  for (int separation : options.separations) {
    for (int amplitude : options.amplitudes) {
      uint64_t seed = options.seed * 1000003 + static_cast<uint64_t>(separation) * 131 + static_cast<uint64_t>(amplitude);
      std::vector<pileup::Tally> tallies = run(options, options.pairs, seed, separation, amplitude, settings);
      for (size_t m = 0; m < settings.size(); m++) {
        const pileup::Tally& tally = tallies[m];
        below += tally.share() < 99.0;
        std::printf("%2u %2u %7d %4d %8.2f%% %8llu %7llu %8.2f%%\n", settings[m].delay, settings[m].pileup_delay,
                    separation * 4, amplitude, tally.share(), static_cast<unsigned long long>(tally.unflagged),
                    static_cast<unsigned long long>(tally.silent), isolated[m].share());
      }
      std::fflush(stdout);
    }
  }
  std::printf("points below 99%%: %d\n", below);
  return below ? 1 : 0;
}
