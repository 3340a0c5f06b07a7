#include "sipm.h"

#include <algorithm>
#include <cmath>

namespace sipm {

namespace {

constexpr double kPi = 3.14159265358979323846;

// a pulse is dropped from the sum once its expected value stays below this many counts
constexpr double kTailCounts = 0.02;
constexpr int kMaxPulseSamples = 512;

double solve_increasing(double low, double high, double target, double (*value)(double, const void*),
                        const void* context) {
  for (int i = 0; i < 80; i++) {
    double middle = 0.5 * (low + high);
    if (value(middle, context) < target) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

}  // namespace

PulseShape::PulseShape(double rise_ns, double decay_ns) : decay_rate_(1.0 / decay_ns), rise_ns_(rise_ns) {
  auto rise_of = [](double shaper_ns, const void* context) {
    const PulseShape* base = static_cast<const PulseShape*>(context);
    PulseShape trial = *base;
    trial.shaper_rate_ = 1.0 / shaper_ns;
    trial.peak_area_ = 1.0;
    trial.peak_ns_ = 0;
    double low = 0;
    double high = 400;
    for (int i = 0; i < 100; i++) {
      double left = low + (high - low) / 3;
      double right = high - (high - low) / 3;
      if (trial.area_response(left) < trial.area_response(right)) {
        low = left;
      } else {
        high = right;
      }
    }
    trial.peak_ns_ = 0.5 * (low + high);
    trial.peak_area_ = trial.area_response(trial.peak_ns_);
    return trial.measure_rise();
  };

  // the rise grows with the shaper time constant, which is kept away from the decay constant
  shaper_rate_ = 1.0;
  double shaper_ns = solve_increasing(0.05, 0.5 * decay_ns, rise_ns, rise_of, this);
  shaper_rate_ = 1.0 / shaper_ns;

  double low = 0;
  double high = 400;
  for (int i = 0; i < 100; i++) {
    double left = low + (high - low) / 3;
    double right = high - (high - low) / 3;
    if (area_response(left) < area_response(right)) {
      low = left;
    } else {
      high = right;
    }
  }
  peak_ns_ = 0.5 * (low + high);
  peak_area_ = area_response(peak_ns_);
}

double PulseShape::area_response(double t_ns) const {
  if (t_ns <= 0) return 0;
  double a = decay_rate_;
  double b = shaper_rate_;
  double c = b - a;
  return a * b * b / (c * c) * (std::exp(-a * t_ns) - std::exp(-b * t_ns) * (1.0 + c * t_ns));
}

double PulseShape::operator()(double t_ns) const { return area_response(t_ns) / peak_area_; }

double PulseShape::photoelectron(double t_ns) const {
  if (t_ns <= 0) return 0;
  double b = shaper_rate_;
  return b * b * t_ns * std::exp(-b * t_ns) / peak_area_;
}

double PulseShape::measure_rise() const {
  auto level_time = [this](double level) {
    double low = 0;
    double high = peak_ns_;
    for (int i = 0; i < 80; i++) {
      double middle = 0.5 * (low + high);
      if ((*this)(middle) < level) {
        low = middle;
      } else {
        high = middle;
      }
    }
    return 0.5 * (low + high);
  };
  return level_time(0.9) - level_time(0.1);
}

double PulseShape::cfd_crossing_ns(int delay_samples, int fraction) const {
  double delay_ns = delay_samples * kSampleNs;
  auto timing = [&](double t) { return 16.0 * (*this)(t - delay_ns) - fraction * (*this)(t); };

  double low = delay_ns;
  double high = delay_ns;
  while (timing(high) <= 0) {
    low = high;
    high += 0.01;
    if (high > delay_ns + 400) return std::nan("");
  }
  for (int i = 0; i < 80; i++) {
    double middle = 0.5 * (low + high);
    if (timing(middle) <= 0) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

Model::Model(int channels, uint64_t seed, const Settings& settings)
    : channels_(channels),
      settings_(settings),
      shape_(settings.rise_ns, settings.decay_ns),
      rng_(seed),
      baselines_(channels),
      drift_phase_(channels),
      active_(channels),
      next_dark_ns_(channels) {
  for (int channel = 0; channel < channels_; channel++) {
    double offset = (2 * uniform_(rng_) - 1) * settings_.baseline_spread;
    baselines_[channel] = static_cast<int>(std::lround(settings_.baseline + offset));
    drift_phase_[channel] = 2 * kPi * uniform_(rng_);
    next_dark_ns_[channel] = settings_.dark_rate_hz > 0 ? exponential(settings_.dark_rate_hz)
                                                         : std::numeric_limits<double>::infinity();
  }
}

double Model::exponential(double rate_hz) {
  return -std::log(1.0 - uniform_(rng_)) / rate_hz * 1e9;
}

void Model::add_source(const Source& source) {
  Running running;
  running.source = source;
  int group = static_cast<int>(source.channels.size());
  int partners = std::min(source.max_partners, group - 1);
  double per_hit = 1.0 + (partners > 0 ? source.shared_fraction * 0.5 * (1 + partners) : 0.0);
  running.hit_rate_hz = source.pulse_rate_hz * group / per_hit;
  running.next_ns = source.start_ns + exponential(running.hit_rate_hz);
  sources_.push_back(running);
}

void Model::add_pulse(int channel, double onset_ns, double energy_kev) {
  start_pulse(channel, onset_ns, energy_kev, hits_++, false, false);
}

void Model::emit_hit(const Running& running, double onset_ns) {
  const Source& source = running.source;
  uint64_t hit = hits_++;
  int group = static_cast<int>(source.channels.size());
  int first = static_cast<int>(uniform_(rng_) * group) % group;

  bool scatter = uniform_(rng_) >= source.photopeak_fraction;
  double energy = 511.0;
  if (scatter) {
    energy = source.scatter_min_kev + uniform_(rng_) * (source.compton_edge_kev - source.scatter_min_kev);
  }

  int partners = 0;
  int most = std::min(source.max_partners, group - 1);
  if (most > 0 && uniform_(rng_) < source.shared_fraction) {
    partners = 1 + static_cast<int>(uniform_(rng_) * most) % most;
  }
  if (partners == 0) {
    start_pulse(source.channels[first], onset_ns, energy, hit, scatter, false);
    return;
  }

  // energy split at random cut points, neighbours taken alternately on either side
  std::vector<double> cuts{0.0, 1.0};
  for (int i = 0; i < partners; i++) cuts.push_back(0.1 + 0.8 * uniform_(rng_));
  std::sort(cuts.begin(), cuts.end());
  for (int i = 0; i <= partners; i++) {
    int step = (i + 1) / 2 * (i % 2 ? 1 : -1);
    int member = ((first + step) % group + group) % group;
    double share = energy * (cuts[i + 1] - cuts[i]);
    start_pulse(source.channels[member], onset_ns, share, hit, scatter, true);
  }
}

// pulses placed ahead of time wait until their first sample, so the sum only sees live ones
void Model::start_pulse(int channel, double onset_ns, double energy_kev, uint64_t hit, bool scatter,
                        bool shared) {
  double amplitude = energy_kev * counts_per_kev();
  truth_.push_back(PulseTruth{channel, onset_ns, energy_kev, amplitude, hit, scatter, shared});
  waiting_.push(Waiting{static_cast<int64_t>(std::ceil(onset_ns / kSampleNs)), channel, onset_ns, energy_kev});
}

void Model::shape_pulse(int channel, double onset_ns, double energy_kev) {
  double amplitude = energy_kev * counts_per_kev();
  Active pulse;
  pulse.first_sample = static_cast<int64_t>(std::ceil(onset_ns / kSampleNs));
  double span_ns = shape_.peak_ns() + settings_.decay_ns * std::log(std::max(amplitude, 1.0) / kTailCounts);
  int length = std::min(kMaxPulseSamples, static_cast<int>(std::ceil(span_ns / kSampleNs)) + 2);
  pulse.values.resize(length);

  if (settings_.noise_free) {
    for (int i = 0; i < length; i++) {
      double t = (pulse.first_sample + i) * kSampleNs - onset_ns;
      pulse.values[i] = static_cast<float>(amplitude * shape_(t));
    }
    active_[channel].push_back(std::move(pulse));
    return;
  }

  // photoelectron count with the crystal's own light-yield spread
  double yield = std::max(0.0, 1.0 + settings_.light_yield_spread * normal_(rng_));
  double mean = energy_kev * settings_.photoelectrons_per_kev * yield;
  std::poisson_distribution<int64_t> count(std::max(mean, 1e-9));
  int64_t photoelectrons = count(rng_);

  std::vector<double> times(photoelectrons);
  for (auto& time : times) time = onset_ns + exponential(1e9 / settings_.decay_ns);
  std::sort(times.begin(), times.end());

  // two-pole shaper state carried exactly between photoelectrons and sample times
  double rate = 1.0 / shape_.shaper_ns();
  double per_photoelectron = settings_.counts_at_511 / (511.0 * settings_.photoelectrons_per_kev);
  double scale = per_photoelectron * shape_.photoelectron_scale();
  double weight = 0;
  double moment = 0;
  double now = onset_ns;
  size_t next = 0;
  auto advance = [&](double to) {
    double step = to - now;
    double decay = std::exp(-rate * step);
    moment = (moment + step * weight) * decay;
    weight *= decay;
    now = to;
  };
  for (int i = 0; i < length; i++) {
    double sample_ns = (pulse.first_sample + i) * kSampleNs;
    while (next < times.size() && times[next] <= sample_ns) {
      advance(times[next]);
      weight += std::max(0.0, 1.0 + settings_.cell_gain_spread * normal_(rng_));
      next++;
    }
    advance(sample_ns);
    pulse.values[i] = static_cast<float>(scale * moment);
  }
  active_[channel].push_back(std::move(pulse));
}

void Model::start_dark(int channel, double onset_ns) {
  dark_counts_++;
  Active pulse;
  pulse.first_sample = static_cast<int64_t>(std::ceil(onset_ns / kSampleNs));
  double per_photoelectron = settings_.counts_at_511 / (511.0 * settings_.photoelectrons_per_kev);
  double gain = std::max(0.0, 1.0 + settings_.cell_gain_spread * normal_(rng_));
  int length = static_cast<int>(std::ceil(12 * shape_.shaper_ns() / kSampleNs)) + 2;
  pulse.values.resize(length);
  for (int i = 0; i < length; i++) {
    double t = (pulse.first_sample + i) * kSampleNs - onset_ns;
    pulse.values[i] = static_cast<float>(per_photoelectron * gain * shape_.photoelectron(t));
  }
  active_[channel].push_back(std::move(pulse));
}

void Model::start_hits(double until_ns) {
  for (auto& running : sources_) {
    while (running.next_ns <= until_ns && running.next_ns < running.source.stop_ns) {
      emit_hit(running, running.next_ns);
      running.next_ns += exponential(running.hit_rate_hz);
    }
  }
  if (settings_.noise_free) return;
  for (int channel = 0; channel < channels_; channel++) {
    while (next_dark_ns_[channel] <= until_ns) {
      start_dark(channel, next_dark_ns_[channel]);
      next_dark_ns_[channel] += exponential(settings_.dark_rate_hz);
    }
  }
}

void Model::fill(uint64_t cycle, uint16_t* samples, int channels) {
  double sample_ns = static_cast<double>(cycle) * kSampleNs;
  start_hits(sample_ns);

  int64_t index = static_cast<int64_t>(cycle);
  while (!waiting_.empty() && waiting_.top().first_sample <= index) {
    Waiting next = waiting_.top();
    waiting_.pop();
    shape_pulse(next.channel, next.onset_ns, next.energy_kev);
  }
  for (int channel = 0; channel < channels && channel < channels_; channel++) {
    double value = baselines_[channel];
    if (!settings_.noise_free) {
      value += settings_.drift_counts *
               std::sin(2 * kPi * sample_ns / settings_.drift_period_ns + drift_phase_[channel]);
      value += settings_.noise_rms * normal_(rng_);
    }

    auto& pulses = active_[channel];
    for (const auto& pulse : pulses) {
      int64_t offset = index - pulse.first_sample;
      if (offset >= 0 && offset < static_cast<int64_t>(pulse.values.size())) value += pulse.values[offset];
    }
    pulses.erase(std::remove_if(pulses.begin(), pulses.end(),
                                [index](const Active& pulse) {
                                  return index - pulse.first_sample >=
                                         static_cast<int64_t>(pulse.values.size()) - 1;
                                }),
                 pulses.end());

    long rounded = std::lround(value);
    if (rounded > kAdcMax || rounded < 0) clipped_samples_++;
    samples[channel] = static_cast<uint16_t>(std::clamp<long>(rounded, 0, kAdcMax));
  }
}

}  // namespace sipm
