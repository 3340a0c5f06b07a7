#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "harness.h"

// Synthetic pulses: a linear rise over rise samples to the peak, then an exponential decay
// with a 40 ns constant, sampled at a fractional phase. Values are computed in double and
// rounded once, and the model is fed the rounded samples actually driven.
struct Pulse {
  uint64_t cycle;
  double phase = 0;  // fraction of a sample, 0 to 1, by which the pulse starts late
  double amplitude = 1000;
  double rise = 3;
  double decay = 10;
  // samples after which the pulse has ended, at most 400
  double length = 400;
};

class PulseSource : public SampleSource {
 public:
  PulseSource() : baseline(kChannels, 200) {}

  void add(int channel, const Pulse& pulse) {
    pulses_[channel].push_back(pulse);
    sorted_ = false;
  }
  // exact sample values from a cycle on, replacing the shape there
  void set_samples(int channel, uint64_t first_cycle, const std::vector<uint16_t>& values);
  void clear() {
    pulses_.clear();
    fixed_.clear();
  }
  void fill(uint64_t cycle, std::vector<uint16_t>& samples) override;

  static double shape(const Pulse& pulse, double t);

  std::vector<uint16_t> baseline;
  // uniform noise of +-noise codes, 0 for noise-free pulses
  unsigned noise = 0;
  uint64_t noise_seed = 1;

 private:
  std::map<int, std::vector<Pulse>> pulses_;
  std::map<int, std::map<uint64_t, uint16_t>> fixed_;
  bool sorted_ = true;
};
