#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "dig_model.h"
#include "sipm.h"

namespace {

constexpr int kChannels = 8;
constexpr int kSpacing = 180;
constexpr double kNsPerCycle = 4.0;
constexpr unsigned kThreshold = 64;

struct Options {
  int pairs = 1000;
  int isolated = 8000;
  unsigned pileup = 256;
  unsigned ratio = 206;
  unsigned margin = 1000;
  uint64_t seed = 1;
  std::vector<unsigned> delays{1, 2, 3, 4, 5, 6, 7, 8};
  std::vector<unsigned> pileup_delays{1, 2};
  std::vector<int> separations{4, 5, 6, 8, 12, 64};
  std::vector<int> amplitudes{2, 4, 8};
};

dig::Model make_model(const sipm::Model& physics, const Options& options, unsigned delay, unsigned pileup_delay) {
  dig::Model model(kChannels);
  model.settings.cfd_delay = delay;
  model.settings.pileup_delay = pileup_delay;
  model.settings.pileup_threshold = options.pileup;
  model.settings.shape_ratio = options.ratio;
  model.settings.shape_margin = options.margin;
  model.settings.baseline_shift = 4;
  for (int channel = 0; channel < kChannels; channel++) {
    model.channel_settings[channel].threshold = kThreshold;
    model.channel_settings[channel].baseline = static_cast<unsigned>(physics.baseline(channel));
  }
  return model;
}

double spectrum(std::mt19937_64& rng) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  sipm::Source source;
  if (uniform(rng) < source.photopeak_fraction) return 511.0;
  return source.scatter_min_kev + uniform(rng) * (source.compton_edge_kev - source.scatter_min_kev);
}

struct Event {
  int channel;
  uint64_t first;
  uint64_t second;
};

struct Tally {
  int detected = 0;
  int unflagged = 0;
  int silent = 0;
  int total = 0;
};

// Feeds the same samples to one model per delay pair and classifies every pair or pulse by the
// records and pile-up losses of its own window.
std::vector<Tally> run(const Options& options, int count, uint64_t seed, int separation, int amplitude,
                       const std::vector<std::pair<unsigned, unsigned>>& delays) {
  const int rounds = (count + kChannels - 1) / kChannels;
  sipm::Model physics(kChannels, seed, sipm::Settings());
  std::mt19937_64 rng(seed ^ 0x5eedull);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const double counts_per_kev = physics.counts_per_kev();

  std::vector<Event> events;
  for (int round = 0; round < rounds; round++) {
    for (int channel = 0; channel < kChannels; channel++) {
      double cycle = 100 + round * kSpacing + channel * static_cast<double>(kSpacing) / kChannels + uniform(rng);
      double onset = cycle * kNsPerCycle;
      if (separation == 0) {
        physics.add_pulse(channel, onset, spectrum(rng));
        events.push_back(Event{channel, static_cast<uint64_t>(std::ceil(cycle)), 0});
        continue;
      }
      // amplitude 0 draws both pulses from the source spectrum
      double small = amplitude ? amplitude * kThreshold / counts_per_kev : spectrum(rng);
      double large = spectrum(rng);
      while (large < small) large = spectrum(rng);
      bool small_first = uniform(rng) < 0.5;
      physics.add_pulse(channel, onset, small_first ? small : large);
      physics.add_pulse(channel, onset + separation * kNsPerCycle, small_first ? large : small);
      events.push_back(Event{channel, static_cast<uint64_t>(std::ceil(cycle)),
                             static_cast<uint64_t>(std::ceil(cycle)) + separation});
    }
  }

  std::vector<dig::Model> models;
  for (auto [delay, pileup_delay] : delays) models.push_back(make_model(physics, options, delay, pileup_delay));

  // pile-up losses at the start of every window, a window being kSpacing cycles from 8 before onset
  const uint64_t end = 100 + static_cast<uint64_t>(rounds + 2) * kSpacing;
  std::vector<std::vector<uint64_t>> losses(models.size(), std::vector<uint64_t>(events.size() + kChannels, 0));
  std::vector<uint16_t> samples(kChannels);
  size_t next_window = 0;
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    bool active = cycle > 0;
    physics.fill(cycle, samples.data(), kChannels);
    for (size_t m = 0; m < models.size(); m++) {
      models[m].settings.enable = active;
      for (auto& channel : models[m].channel_settings) channel.enable = active;
      models[m].cycle(cycle * 256, samples);
    }
    while (next_window < events.size() && events[next_window].first - 8 == cycle + 1) {
      for (size_t m = 0; m < models.size(); m++)
        losses[m][next_window] = models[m].units[events[next_window].channel].counts[dig::kPileupLoss];
      next_window++;
    }
  }

  std::vector<Tally> tallies(models.size());
  for (size_t m = 0; m < models.size(); m++) {
    std::vector<std::vector<const dig::Record*>> by_channel(kChannels);
    for (const dig::Record& record : models[m].records) by_channel[record.channel].push_back(&record);
    for (size_t e = 0; e < events.size(); e++) {
      const Event& event = events[e];
      uint64_t from = event.first - 8;
      uint64_t to = from + kSpacing;
      uint64_t loss_after = e + kChannels < events.size() ? losses[m][e + kChannels]
                                                          : models[m].units[event.channel].counts[dig::kPileupLoss];
      bool lost = loss_after > losses[m][e];
      const dig::Record* first = nullptr;
      for (const dig::Record* record : by_channel[event.channel]) {
        uint64_t trigger = record->trigger_time / 256;
        if (trigger < from || trigger >= to) continue;
        if (!first || record->trigger_time < first->trigger_time) first = record;
      }
      uint64_t first_limit = event.second ? event.second : event.first + 4;
      bool has_first = first && first->trigger_time / 256 < first_limit;
      Tally& tally = tallies[m];
      tally.total++;
      if ((has_first && first->pileup) || lost) {
        tally.detected++;
      } else if (first) {
        tally.unflagged++;
      } else {
        tally.silent++;
      }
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
    } else if (name == "--seed") {
      options.seed = std::strtoull(value, nullptr, 0);
    } else if (name == "--delays") {
      options.delays.clear();
      for (int d : parse_list(value)) options.delays.push_back(static_cast<unsigned>(d));
    } else if (name == "--e") {
      options.pileup_delays.clear();
      for (int d : parse_list(value)) options.pileup_delays.push_back(static_cast<unsigned>(d));
    } else if (name == "--separations") {
      options.separations = parse_list(value);
    } else if (name == "--amplitudes") {
      options.amplitudes = parse_list(value);
    } else {
      std::fprintf(stderr, "unknown option %s\n", name.c_str());
      return 2;
    }
  }

  std::vector<std::pair<unsigned, unsigned>> delays;
  for (unsigned e : options.pileup_delays)
    for (unsigned d : options.delays) delays.push_back({d, e});

  std::vector<Tally> isolated = run(options, options.isolated, options.seed, 0, 0, delays);
  std::printf("PILEUP %u, SHAPE_RATIO %u, SHAPE_MARGIN %u, %d pairs a point and %d isolated pulses of the source spectrum\n",
              options.pileup, options.ratio, options.margin, options.pairs, isolated.empty() ? 0 : isolated[0].total);
  std::printf("%2s %2s %8s %4s %9s %8s %7s %9s\n", "D", "E", "sep ns", "amp", "detected", "unflag", "silent",
              "isolated");
  int failed = 0;
  for (int separation : options.separations) {
    for (int amplitude : options.amplitudes) {
      uint64_t seed = options.seed * 1000003 + static_cast<uint64_t>(separation) * 131 + amplitude;
      std::vector<Tally> tallies = run(options, options.pairs, seed, separation, amplitude, delays);
      for (size_t m = 0; m < delays.size(); m++) {
        const Tally& tally = tallies[m];
        double share = 100.0 * tally.detected / tally.total;
        double alone = 100.0 * isolated[m].detected / isolated[m].total;
        failed += share < 99.0;
        std::printf("%2u %2u %8d %4d %8.2f%% %8d %7d %8.2f%%\n", delays[m].first, delays[m].second,
                    separation * 4, amplitude, share, tally.unflagged, tally.silent, alone);
      }
      std::fflush(stdout);
    }
  }
  std::printf("points below 99%%: %d\n", failed);
  return failed ? 1 : 0;
}
