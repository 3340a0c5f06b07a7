#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "sipm.h"

// Pulse pairs and isolated pulses for the pile-up flagging target, and the rule that decides
// whether a pair was detected: its first pulse's single is flagged, or its window counts a
// pile-up loss. A pair that leaves neither is a miss.
namespace pileup {

constexpr int kSpacing = 180;

struct Event {
  int channel;
  // first sample of each pulse, second at 0 for an isolated pulse
  uint64_t first;
  uint64_t second;
  double onset_ns;
};

// Places count events, one per channel in turn every kSpacing / channels cycles from start_cycle.
// With separation 0 the pulses are isolated and drawn from the source spectrum. Otherwise the
// smaller pulse is amplitude times threshold (or from the spectrum when amplitude is 0), the larger
// one from the spectrum, and either may come first.
std::vector<Event> place(sipm::Model& physics, uint64_t seed, uint64_t start_cycle, int count, int channels,
                         int separation, int amplitude, unsigned threshold);

double spectrum(std::mt19937_64& rng);

struct Seen {
  uint64_t time;
  bool pileup;
};

enum Outcome { kDetected, kUnflagged, kSilent };

struct Tally {
  uint64_t detected = 0;
  uint64_t unflagged = 0;
  uint64_t silent = 0;
  uint64_t total = 0;
  void add(Outcome outcome);
  double share() const { return total ? 100.0 * static_cast<double>(detected) / static_cast<double>(total) : 0.0; }
};

// The window of an event runs from 8 cycles before its first pulse for kSpacing cycles, in LSB of
// single time. The first pulse's single is the earliest single in the window before first_limit.
Outcome classify(const std::vector<Seen>& singles, uint64_t window_start, uint64_t first_limit, bool lost);

// A second pulse can make its own single only once its edge falls after the first pulse's gate.
// Before that, a late crossing of the first pulse is still its single, so the limit is the window's
// end. After it, the limit is the midpoint of the times that the two pulses would get.
uint64_t first_limit(const Event& event, uint64_t window_start, uint64_t first_time, unsigned gate, unsigned pre);

}  // namespace pileup
