#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <vector>

#include "harness.h"

struct Source {
  bool line = false;
  double x0 = 0, y0 = 0, z0 = 0;
  double x1 = 0, y1 = 0, z1 = 0;
  double weight = 1.0;
};

struct ScanSingle {
  int64_t raw_time = 0;
  int64_t true_time = 0;
  int link = 0;
  uint32_t local = 0;
  uint32_t energy = 0;
  bool pileup = false;
  int pair = -1;
  uint32_t crystal() const { return static_cast<uint32_t>(link) * 1024 + local; }
};

struct CalibrationEntry {
  int time_offset = 0;
  uint32_t gain = 4096;
  int energy_offset = 0;
  uint32_t lower = 1700;
  uint32_t upper = 2600;
  bool dead = false;
  uint64_t encode() const;
};

struct ScanConfig {
  double rate_mcps = 50;
  double duration_us = 10;
  double pair_fraction = 0.6;
  double scatter_fraction = 0.45;
  double background_photopeak = 0.45;
  double efficiency = 0.85;
  double pileup_fraction = 0.01;
  std::vector<Source> sources;
  uint32_t link_mask = 0xFFFFFFFFu;
  int hot_link = -1;
  double hot_rate_mcps = 0;
};

// calibrated energy unit, 0.25 keV
constexpr double kUnitsPerKev = 4.0;

class ScanGenerator {
 public:
  explicit ScanGenerator(uint64_t seed) : seed_(seed), rng_(seed ^ 0xC0FFEE) {}

  bool realistic_calibration = true;

  const CalibrationEntry& calibration(uint32_t crystal);
  std::vector<ScanSingle> generate(const ScanConfig& config, int64_t start_time);

  // one single whose calibrated time and energy are given
  ScanSingle make_single(int link, uint32_t local, int64_t calibrated_time, double energy_kev,
                         bool pileup = false);

  std::vector<std::pair<uint32_t, uint64_t>> table_for(const std::vector<ScanSingle>& singles);

  std::mt19937_64& rng() { return rng_; }

 private:
  bool photon(double px, double py, double pz, double ux, double uy, double uz, double t0,
              const ScanConfig& config, int pair, std::vector<ScanSingle>& out);
  void finish_single(ScanSingle& single, double energy_kev);
  double photopeak_kev();
  double scatter_kev();

  uint64_t seed_;
  std::mt19937_64 rng_;
  std::map<uint32_t, CalibrationEntry> calibration_;
};

uint64_t encode_single(const ScanSingle& single);
void queue_singles(Harness& harness, const std::vector<ScanSingle>& singles, int first_index = 0);
