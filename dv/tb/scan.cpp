#include "scan.h"

#include <algorithm>
#include <cmath>

namespace {

constexpr double kRadiusCm = 40.0;
constexpr double kRingPitchCm = 0.4;
constexpr double kAxialHalfCm = 64 * kRingPitchCm / 2;
constexpr double kLightCmPerNs = 29.9792458;
constexpr double kPi = 3.14159265358979323846;

// 200 ps coincidence resolution, so each single carries 200 / sqrt(2) ps fwhm
constexpr double kSingleSigmaLsb = 200.0 / 2.3548 / 1.41421356 / 15.625;

}  // namespace

uint64_t CalibrationEntry::encode() const {
  uint64_t entry = 0;
  entry |= static_cast<uint64_t>(time_offset & 0x1FF);
  entry |= static_cast<uint64_t>(gain & 0x3FFF) << 9;
  entry |= static_cast<uint64_t>(energy_offset & 0x3FF) << 23;
  entry |= static_cast<uint64_t>(lower & 0xFFF) << 33;
  entry |= static_cast<uint64_t>(upper & 0xFFF) << 45;
  entry |= static_cast<uint64_t>(dead ? 1 : 0) << 57;
  return entry;
}

uint64_t encode_single(const ScanSingle& single) {
  uint64_t data = 0;
  data |= static_cast<uint64_t>(single.pileup ? 1 : 0) << 61;
  data |= static_cast<uint64_t>(single.energy & 0xFFF) << 48;
  data |= static_cast<uint64_t>(single.local & 0x7FF) << 37;
  data |= static_cast<uint64_t>(single.raw_time) & ((uint64_t{1} << 37) - 1);
  return data;
}

const CalibrationEntry& ScanGenerator::calibration(uint32_t crystal) {
  auto found = calibration_.find(crystal);
  if (found != calibration_.end()) return found->second;
  CalibrationEntry entry;
  if (realistic_calibration) {
    std::mt19937_64 local(seed_ * 0x9E3779B97F4A7C15ull + crystal);
    std::uniform_int_distribution<int> offset(-250, 250);
    std::uniform_int_distribution<int> gain(3400, 4800);
    std::uniform_int_distribution<int> energy_offset(-60, 60);
    entry.time_offset = offset(local);
    entry.gain = static_cast<uint32_t>(gain(local));
    entry.energy_offset = energy_offset(local);
    entry.dead = local() % 200 == 0;
  }
  return calibration_.emplace(crystal, entry).first->second;
}

void ScanGenerator::finish_single(ScanSingle& single, double energy_kev) {
  const CalibrationEntry& cal = calibration(single.crystal());
  single.raw_time = single.true_time - cal.time_offset;
  double units = energy_kev * kUnitsPerKev;
  double raw = (units - cal.energy_offset) * 4096.0 / cal.gain;
  single.energy = static_cast<uint32_t>(std::clamp(std::lround(raw), 0L, 4095L));
}

ScanSingle ScanGenerator::make_single(int link, uint32_t local, int64_t calibrated_time,
                                      double energy_kev, bool pileup) {
  ScanSingle single;
  single.link = link;
  single.local = local;
  single.true_time = calibrated_time;
  single.pileup = pileup;
  finish_single(single, energy_kev);
  return single;
}

double ScanGenerator::photopeak_kev() {
  std::normal_distribution<double> blur(511.0, 511.0 * 0.11 / 2.3548);
  return blur(rng_);
}

double ScanGenerator::scatter_kev() {
  std::uniform_real_distribution<double> compton(180.0, 500.0);
  return compton(rng_);
}

bool ScanGenerator::photon(double px, double py, double pz, double ux, double uy, double uz,
                           double t0, const ScanConfig& config, int pair,
                           std::vector<ScanSingle>& out) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  if (uniform(rng_) > config.efficiency) return false;

  double a = ux * ux + uy * uy;
  if (a < 1e-12) return false;
  double b = 2 * (px * ux + py * uy);
  double c = px * px + py * py - kRadiusCm * kRadiusCm;
  double s = (-b + std::sqrt(b * b - 4 * a * c)) / (2 * a);
  double x = px + s * ux, y = py + s * uy, z = pz + s * uz;
  if (std::fabs(z) >= kAxialHalfCm) return false;

  double phi = std::atan2(y, x);
  if (phi < 0) phi += 2 * kPi;
  int trans = std::min(511, static_cast<int>(phi / (2 * kPi) * 512));
  int ring = std::min(63, static_cast<int>((z + kAxialHalfCm) / kRingPitchCm));
  double energy = photopeak_kev();
  double delay_ns = s / kLightCmPerNs;

  // compton tail with a displaced crystal
  if (uniform(rng_) < config.scatter_fraction) {
    std::normal_distribution<double> shift_trans(0.0, 8.0);
    std::normal_distribution<double> shift_ring(0.0, 3.0);
    trans = ((trans + static_cast<int>(std::lround(shift_trans(rng_)))) % 512 + 512) % 512;
    ring = std::clamp(ring + static_cast<int>(std::lround(shift_ring(rng_))), 0, 63);
    energy = scatter_kev();
    delay_ns += uniform(rng_) * 0.6;
  }

  int link = trans / 16;
  if (!((config.link_mask >> link) & 1)) return false;
  std::normal_distribution<double> jitter(0.0, kSingleSigmaLsb);
  ScanSingle single;
  single.link = link;
  single.local = static_cast<uint32_t>(ring << 4 | (trans % 16));
  single.true_time = static_cast<int64_t>(std::llround(t0 + delay_ns * kLsbPerNs + jitter(rng_)));
  single.pileup = uniform(rng_) < config.pileup_fraction;
  single.pair = pair;
  finish_single(single, energy);
  out.push_back(single);
  return true;
}

std::vector<ScanSingle> ScanGenerator::generate(const ScanConfig& config, int64_t start_time) {
  std::vector<ScanSingle> singles;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::normal_distribution<double> normal(0.0, 1.0);
  const double span_lsb = config.duration_us * 1000.0 * kLsbPerNs;

  double total_weight = 0;
  for (const Source& source : config.sources) total_weight += source.weight;

  auto emit = [&](double t0, int pair, std::vector<ScanSingle>& out) {
    double pick = uniform(rng_) * total_weight;
    const Source* source = &config.sources.back();
    for (const Source& candidate : config.sources) {
      if (pick < candidate.weight) {
        source = &candidate;
        break;
      }
      pick -= candidate.weight;
    }
    double f = source->line ? uniform(rng_) : 0.0;
    double px = source->x0 + f * (source->x1 - source->x0);
    double py = source->y0 + f * (source->y1 - source->y0);
    double pz = source->z0 + f * (source->z1 - source->z0);
    double ux = normal(rng_), uy = normal(rng_), uz = normal(rng_);
    double norm = std::sqrt(ux * ux + uy * uy + uz * uz);
    ux /= norm;
    uy /= norm;
    uz /= norm;
    int count = 0;
    count += photon(px, py, pz, ux, uy, uz, t0, config, pair, out) ? 1 : 0;
    count += photon(px, py, pz, -ux, -uy, -uz, t0, config, pair, out) ? 1 : 0;
    return count;
  };

  // singles per annihilation, measured on a throwaway sample
  double pair_rate = 0;
  if (!config.sources.empty() && config.pair_fraction > 0) {
    std::vector<ScanSingle> trial;
    int detected = 0;
    for (int i = 0; i < 4000; i++) detected += emit(0, -1, trial);
    double yield = std::max(detected / 4000.0, 1e-3);
    pair_rate = config.pair_fraction * config.rate_mcps / yield;
  }

  // annihilations
  if (pair_rate > 0) {
    double mean_gap = 1000.0 * kLsbPerNs / pair_rate;
    std::exponential_distribution<double> gap(1.0 / mean_gap);
    int pair = 0;
    for (double t = gap(rng_); t < span_lsb; t += gap(rng_)) {
      emit(static_cast<double>(start_time) + t, pair++, singles);
    }
  }

  // uncorrelated singles, uneven over the links
  std::vector<double> weights(kMaxLinks, 0.0);
  double weight_sum = 0;
  for (int link = 0; link < kMaxLinks; link++) {
    if (!((config.link_mask >> link) & 1)) continue;
    weights[link] = 0.4 + 1.2 * uniform(rng_);
    weight_sum += weights[link];
  }
  double background =
      config.sources.empty() ? config.rate_mcps : (1.0 - config.pair_fraction) * config.rate_mcps;
  for (int link = 0; link < kMaxLinks; link++) {
    double rate = weight_sum > 0 ? background * weights[link] / weight_sum : 0;
    if (link == config.hot_link) rate += config.hot_rate_mcps;
    if (rate <= 0) continue;
    double mean_gap = 1000.0 * kLsbPerNs / rate;
    std::exponential_distribution<double> gap(1.0 / mean_gap);
    std::uniform_int_distribution<int> trans(0, 15), ring(0, 63);
    for (double t = gap(rng_); t < span_lsb; t += gap(rng_)) {
      ScanSingle single;
      single.link = link;
      single.local = static_cast<uint32_t>(ring(rng_) << 4 | trans(rng_));
      single.true_time = start_time + static_cast<int64_t>(t);
      single.pileup = uniform(rng_) < config.pileup_fraction;
      finish_single(single,
                    uniform(rng_) < config.background_photopeak ? photopeak_kev() : scatter_kev());
      singles.push_back(single);
    }
  }

  // module order is raw time within each link
  std::stable_sort(singles.begin(), singles.end(), [](const ScanSingle& a, const ScanSingle& b) {
    return a.raw_time < b.raw_time;
  });
  return singles;
}

std::vector<std::pair<uint32_t, uint64_t>> ScanGenerator::table_for(
    const std::vector<ScanSingle>& singles) {
  std::map<uint32_t, uint64_t> entries;
  for (const ScanSingle& single : singles) {
    if (single.local >= 1024) continue;
    entries[single.crystal()] = calibration(single.crystal()).encode();
  }
  return {entries.begin(), entries.end()};
}

void queue_singles(Harness& harness, const std::vector<ScanSingle>& singles, int first_index) {
  for (size_t i = 0; i < singles.size(); i++) {
    const ScanSingle& single = singles[i];
    LinkBeat beat;
    beat.kind = BeatKind::kSingle;
    beat.time = single.raw_time;
    beat.data = encode_single(single);
    beat.source = first_index + static_cast<int>(i);
    harness.links[single.link].queue.push_back(beat);
  }
}
