#include "pulse_source.h"

#include <algorithm>
#include <cmath>

double PulseSource::shape(const Pulse& pulse, double t) {
  if (t <= 0 || t >= pulse.length) return 0;
  if (t < pulse.rise) return pulse.amplitude * t / pulse.rise;
  return pulse.amplitude * std::exp(-(t - pulse.rise) / pulse.decay);
}

void PulseSource::set_samples(int channel, uint64_t first_cycle,
                              const std::vector<uint16_t>& values) {
  for (size_t i = 0; i < values.size(); i++) fixed_[channel][first_cycle + i] = values[i];
}

void PulseSource::fill(uint64_t cycle, std::vector<uint16_t>& samples) {
  constexpr uint64_t kTail = 400;
  if (!sorted_) {
    for (auto& [channel, list] : pulses_)
      std::sort(list.begin(), list.end(),
                [](const Pulse& a, const Pulse& b) { return a.cycle < b.cycle; });
    sorted_ = true;
  }
  samples.resize(kChannels);
  for (int channel = 0; channel < kChannels; channel++) {
    auto fixed = fixed_.find(channel);
    if (fixed != fixed_.end()) {
      auto value = fixed->second.find(cycle);
      if (value != fixed->second.end()) {
        samples[channel] = value->second;
        continue;
      }
    }
    double level = baseline[channel];
    auto list = pulses_.find(channel);
    if (list != pulses_.end()) {
      const auto& pulses = list->second;
      auto first = std::lower_bound(
          pulses.begin(), pulses.end(), cycle > kTail ? cycle - kTail : 0,
          [](const Pulse& pulse, uint64_t from) { return pulse.cycle < from; });
      for (auto pulse = first; pulse != pulses.end() && pulse->cycle <= cycle; ++pulse) {
        double t = static_cast<double>(cycle) - static_cast<double>(pulse->cycle) - pulse->phase;
        level += shape(*pulse, t);
      }
    }
    if (noise) {
      // a hash of cycle and channel, so that the noise does not depend on call order
      uint64_t x = (cycle * 0x9E3779B97F4A7C15ull) ^ (uint64_t(channel) << 32) ^ noise_seed;
      x ^= x >> 31;
      x *= 0xBF58476D1CE4E5B9ull;
      x ^= x >> 29;
      level += static_cast<double>(x % (2 * noise + 1)) - noise;
    }
    long value = std::lround(level);
    samples[channel] = static_cast<uint16_t>(value < 0 ? 0 : value > 4095 ? 4095 : value);
  }
}
