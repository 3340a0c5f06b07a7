#pragma once

#include <cstdint>
#include <functional>
#include <limits>
#include <queue>
#include <random>
#include <vector>

namespace sipm {

constexpr double kSampleNs = 4.0;
constexpr double kLsbPerNs = 64.0;
constexpr int kAdcMax = 4095;
constexpr double kDecayNs = 40.0;

// 10 to 90% rise of the shaped pulse. The pile-up target's shortest separation is this plus 8 ns,
// and two samples on the edge leave the CFD a usable slope at every delay from 1 to 8.
constexpr double kReferenceRiseNs = 8.0;

// scintillation decay through a two-pole shaper, scaled to a peak of one
class PulseShape {
 public:
  explicit PulseShape(double rise_ns = kReferenceRiseNs, double decay_ns = kDecayNs);

  double operator()(double t_ns) const;
  double area_response(double t_ns) const;
  double photoelectron(double t_ns) const;
  double photoelectron_scale() const { return shaper_rate_ * shaper_rate_ / peak_area_; }

  double rise_ns() const { return rise_ns_; }
  double shaper_ns() const { return 1.0 / shaper_rate_; }
  double peak_ns() const { return peak_ns_; }
  double measure_rise() const;

  // time after onset at which 16 u(t - D T) = F u(t) on the rising edge
  double cfd_crossing_ns(int delay_samples, int fraction) const;

 private:
  double decay_rate_;
  double shaper_rate_;
  double rise_ns_;
  double peak_ns_ = 0;
  double peak_area_ = 1;
};

struct Settings {
  bool noise_free = false;
  double rise_ns = kReferenceRiseNs;
  double decay_ns = kDecayNs;
  double counts_at_511 = 2000;
  double photoelectrons_per_kev = 8.0;
  double cell_gain_spread = 0.10;
  double light_yield_spread = 0.04;
  double noise_rms = 1.5;
  double dark_rate_hz = 1.0e6;
  double baseline = 200;
  double baseline_spread = 40;
  double drift_counts = 3;
  double drift_period_ns = 1.0e6;
};

struct Source {
  std::vector<int> channels;
  double pulse_rate_hz = 0;
  double photopeak_fraction = 0.6;
  double scatter_min_kev = 60;
  double compton_edge_kev = 340.7;
  // hits that share their energy with one or two channels beside the first in the list
  double shared_fraction = 0.15;
  int max_partners = 2;
  double start_ns = 0;
  double stop_ns = std::numeric_limits<double>::infinity();
};

struct PulseTruth {
  int channel;
  double onset_ns;
  double energy_kev;
  double amplitude;
  uint64_t hit;
  bool scatter;
  bool shared;
};

class Model {
 public:
  Model(int channels, uint64_t seed, const Settings& settings = Settings());

  void add_source(const Source& source);
  void add_pulse(int channel, double onset_ns, double energy_kev);
  // samples of one cycle, taken at cycle * 4 ns of the model's own time
  void fill(uint64_t cycle, uint16_t* samples, int channels);

  const std::vector<PulseTruth>& truth() const { return truth_; }
  const PulseShape& shape() const { return shape_; }
  const Settings& settings() const { return settings_; }
  int baseline(int channel) const { return baselines_[channel]; }
  double counts_per_kev() const { return settings_.counts_at_511 / 511.0; }
  uint64_t dark_counts() const { return dark_counts_; }
  uint64_t clipped_samples() const { return clipped_samples_; }

 private:
  struct Active {
    int64_t first_sample;
    std::vector<float> values;
  };

  struct Waiting {
    int64_t first_sample;
    int channel;
    double onset_ns;
    double energy_kev;
    bool operator>(const Waiting& other) const { return first_sample > other.first_sample; }
  };

  struct Running {
    Source source;
    double hit_rate_hz;
    double next_ns;
  };

  void start_hits(double until_ns);
  void emit_hit(const Running& running, double onset_ns);
  void start_pulse(int channel, double onset_ns, double energy_kev, uint64_t hit, bool scatter,
                   bool shared);
  void shape_pulse(int channel, double onset_ns, double energy_kev);
  void start_dark(int channel, double onset_ns);
  double exponential(double rate_hz);

  int channels_;
  Settings settings_;
  PulseShape shape_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  std::vector<int> baselines_;
  std::vector<double> drift_phase_;
  std::vector<std::vector<Active>> active_;
  std::vector<double> next_dark_ns_;
  std::vector<Running> sources_;
  std::vector<PulseTruth> truth_;
  std::priority_queue<Waiting, std::vector<Waiting>, std::greater<Waiting>> waiting_;
  uint64_t hits_ = 0;
  uint64_t dark_counts_ = 0;
  uint64_t clipped_samples_ = 0;
};

}  // namespace sipm
