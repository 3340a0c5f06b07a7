#include "pileup_pairs.h"

#include <cmath>

namespace pileup {

double spectrum(std::mt19937_64& rng) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  sipm::Source source;
  if (uniform(rng) < source.photopeak_fraction) return 511.0;
  return source.scatter_min_kev + uniform(rng) * (source.compton_edge_kev - source.scatter_min_kev);
}

std::vector<Event> place(sipm::Model& physics, uint64_t seed, uint64_t start_cycle, int count, int channels,
                         int separation, int amplitude, unsigned threshold) {
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<Event> events;
  for (int i = 0; i < count; i++) {
    int channel = i % channels;
    double cycle = static_cast<double>(start_cycle) + (i / channels) * kSpacing +
                   channel * static_cast<double>(kSpacing) / channels + uniform(rng);
    double onset = cycle * sipm::kSampleNs;
    uint64_t first = static_cast<uint64_t>(std::ceil(cycle));
    if (separation == 0) {
      physics.add_pulse(channel, onset, spectrum(rng));
      events.push_back(Event{channel, first, 0, onset});
      continue;
    }
    double small = amplitude ? amplitude * threshold / physics.counts_per_kev() : spectrum(rng);
    double large = spectrum(rng);
    while (large < small) large = spectrum(rng);
    bool small_first = uniform(rng) < 0.5;
    physics.add_pulse(channel, onset, small_first ? small : large);
    physics.add_pulse(channel, onset + separation * sipm::kSampleNs, small_first ? large : small);
    events.push_back(Event{channel, first, first + static_cast<uint64_t>(separation), onset});
  }
  return events;
}

void Tally::add(Outcome outcome) {
  total++;
  if (outcome == kDetected) {
    detected++;
  } else if (outcome == kUnflagged) {
    unflagged++;
  } else {
    silent++;
  }
}

uint64_t first_limit(const Event& event, uint64_t window_start, uint64_t first_time, unsigned gate, unsigned pre) {
  uint64_t separation = event.second ? event.second - event.first : 0;
  if (separation + 2 < gate - pre) return window_start + static_cast<uint64_t>(kSpacing) * 256;
  return first_time + separation * 128;
}

Outcome classify(const std::vector<Seen>& singles, uint64_t window_start, uint64_t first_limit, bool lost) {
  uint64_t window_end = window_start + static_cast<uint64_t>(kSpacing) * 256;
  const Seen* first = nullptr;
  bool any = false;
  for (const Seen& seen : singles) {
    if (seen.time < window_start || seen.time >= window_end) continue;
    any = true;
    if (seen.time < first_limit && (!first || seen.time < first->time)) first = &seen;
  }
  if ((first && first->pileup) || lost) return kDetected;
  return any ? kUnflagged : kSilent;
}

}  // namespace pileup
