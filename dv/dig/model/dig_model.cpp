#include "dig_model.h"

#include <algorithm>
#include <cstdio>

namespace dig {

unsigned cfd_fraction(int32_t before, int32_t after) {
  int64_t numerator = -static_cast<int64_t>(before);
  int64_t denominator = static_cast<int64_t>(after) - before;
  return static_cast<unsigned>(numerator * 256 / denominator);
}

unsigned scale_energy(int32_t sum, unsigned shift) {
  if (sum < 0) return 0;
  int64_t value = static_cast<int64_t>(sum) >> shift;
  return value > 4095 ? 4095u : static_cast<unsigned>(value);
}

std::string describe(const Single& single) {
  char text[128];
  std::snprintf(text, sizeof text, "%s time 0x%012llx local %u energy %u%s",
                single.channel < 0 ? "upstream" : ("channel " + std::to_string(single.channel)).c_str(),
                static_cast<unsigned long long>(single.time), single.local, single.energy,
                single.pileup ? " pile-up" : "");
  return text;
}

void Channel::reset() {
  // samples before the first one read as zero, so indices start clear of the window reach
  first_ = 16;
  next_ = first_;
  accumulator_ = 0;
  baseline_ = 0;
  armed_ = true;
  below_ = 0;
  rising_ = false;
  level_ = 0;
  previous_p_ = 0;
  lowest_ = 0;
  busy_ = false;
  now_ = 0;
  counts.fill(0);
}

void Channel::start(uint64_t index, uint64_t window_start, bool flagged, const Settings& settings) {
  busy_ = true;
  pulse_.trigger = index;
  pulse_.gate_end = index - settings.pre + settings.gate - 1;
  pulse_.window_start = window_start;
  pulse_.flagged = flagged;
  pulse_.energy_shift = settings.energy_shift;
  pulse_.reject = settings.pileup_reject;
  counts[kTriggers]++;
}

uint64_t Channel::complete(std::vector<Record>& records) {
  busy_ = false;
  const Settings& settings = *settings_;
  uint64_t t = pulse_.trigger;
  uint64_t g = pulse_.gate_end;

  bool saturated = false;
  int64_t sum = 0;
  for (uint64_t j = t - settings.pre; j <= g; j++) {
    sum += signal(j);
    if (j >= first_ && raw_[j % kHistory] == 4095) saturated = true;
  }
  if (saturated) counts[kSaturated]++;

  // shape check, not on a clipped peak
  if (!pulse_.flagged && !saturated && settings.shape_ratio != 0) {
    int64_t peak = signal(t);
    for (uint64_t j = t + 1; j <= t + 4; j++) peak = std::max<int64_t>(peak, signal(j));
    if (16 * sum > settings.shape_ratio * peak + 16 * int64_t{settings.shape_margin}) pulse_.flagged = true;
  }

  // the search arms once c has reached the arming level inside the window
  const int32_t arm_level = -static_cast<int32_t>(settings.cfd_arm);
  bool search = false;
  for (uint64_t m = pulse_.window_start; m <= g; m++) {
    if (cfd(m - 1) <= arm_level) search = true;
    if (!(search && cfd(m - 1) <= 0 && cfd(m) > 0)) continue;
    Record record;
    record.channel = index_;
    record.sample_time = time_of(m - 1);
    record.cfd_before = cfd(m - 1);
    record.cfd_after = cfd(m);
    record.energy_sum = static_cast<int32_t>(sum);
    record.energy_shift = pulse_.energy_shift;
    record.pileup = pulse_.flagged;
    record.trigger_time = time_of(t);
    if (pulse_.flagged) counts[kFlagged]++;
    if (!(pulse_.flagged && pulse_.reject)) records.push_back(record);
    return m;
  }
  // a second pulse in the window can remove the crossing
  counts[pulse_.flagged ? kPileupLoss : kNoCrossing]++;
  return 0;
}

void Channel::step(unsigned sample, uint64_t time, bool active, const Settings& settings,
                   const ChannelSettings& channel, std::vector<Record>& records) {
  settings_ = &settings;
  const uint64_t n = next_++;
  now_ = time;
  const int32_t threshold = static_cast<int32_t>(channel.threshold);
  const int32_t rearm = threshold - static_cast<int32_t>(settings.hysteresis);

  // baseline
  bool tracked = settings.baseline_shift != 0 && channel.enable;
  int32_t baseline = tracked ? static_cast<int32_t>((accumulator_ + 128) >> 8)
                             : static_cast<int32_t>(channel.baseline);
  int32_t s = static_cast<int32_t>(sample) - baseline;
  baseline_ = static_cast<unsigned>(baseline);
  bool armed_before = armed_;
  bool idle_before = !busy_;
  if (!tracked) {
    accumulator_ = 256 * channel.baseline;
  } else if (idle_before && armed_before && s < threshold) {
    int32_t step = (256 * static_cast<int32_t>(sample) - static_cast<int32_t>(accumulator_)) >>
                   settings.baseline_shift;
    accumulator_ = static_cast<uint32_t>(static_cast<int32_t>(accumulator_) + step);
  }

  // delay lines
  signal_[n % kHistory] = s;
  raw_[n % kHistory] = static_cast<uint16_t>(sample);
  int32_t c = 16 * signal(n - settings.cfd_delay) - static_cast<int32_t>(settings.cfd_fraction) * s;
  cfd_[n % kHistory] = c;
  // pile-up edge: a rise of p by the threshold above its valley, which relaxes toward zero by an
  // eighth each sample so that the slow recovery of a pulse's own tail never reaches it
  int32_t p = s - signal(n - settings.pileup_delay);
  bool edge = false;
  if (!active) {
    rising_ = false;
    level_ = p;
  } else if (!rising_) {
    int32_t relaxed = level_ < 0 ? level_ - (level_ >> 3) : level_;
    edge = p - relaxed >= static_cast<int32_t>(settings.pileup_threshold);
    rising_ = edge;
    level_ = edge ? p : std::min(relaxed, p);
  } else {
    rising_ = p >= previous_p_;
    level_ = p;
  }
  previous_p_ = p;

  bool fires = active && armed_before && s >= threshold;
  // after the gate and the peak, a rise of s by the threshold above its lowest value since then
  bool tail_edge = busy_ && n > tail_start() && !armed_before && s - lowest_ >= threshold;

  if (!active) {
    busy_ = false;
  } else {
    bool in_progress = busy_;
    if (in_progress && n == pulse_.trigger + settings.inspect + kInspectExtra) {
      complete(records);
      in_progress = false;
    }
    if (!in_progress) {
      if (fires || (edge && !armed_before)) start(n, n - 3, signal(n - 4) >= rearm, settings);
    } else if (n <= pulse_.gate_end) {
      // a re-trigger inside the gate is a second pulse as much as an edge is
      if ((edge || fires) && n - pulse_.trigger > 2) {
        pulse_.flagged = true;
        counts[kPileupLoss]++;
      }
    } else if ((fires || edge || tail_edge) && n - pulse_.trigger > 2) {
      pulse_.flagged = true;
      uint64_t crossing = complete(records);
      start(n, crossing != 0 ? std::max(n - 3, crossing + 1) : n - 3, true, settings);
    }
  }
  if (busy_ && n >= tail_start()) lowest_ = n == tail_start() ? s : std::min(lowest_, s);

  // re-arm
  below_ = s < rearm ? std::min(below_ + 1, kBelowLimit) : 0;
  if (!active)
    armed_ = true;
  else if (fires)
    armed_ = false;
  else if (below_ > static_cast<int>(settings.rearm_hold))
    armed_ = true;
}

bool Cascade::beat(uint64_t data, Single& single, std::array<uint64_t, kGlobalCounts>& counts) {
  unsigned kind = static_cast<unsigned>(data >> 62);
  if (kind >= 2) {
    counts[kCascadeReserved]++;
    counts[kDropReserved]++;
    return false;
  }
  if (kind == 1) {
    counts[kCascadeHeartbeat]++;
    uint64_t time = data & kTimeMask;
    if (reference_ && time_before(time, last_)) {
      counts[kDropBackward]++;
      return false;
    }
    reference_ = true;
    last_ = time;
    return false;
  }
  counts[kCascadeSingle]++;
  if (!reference_) {
    counts[kDropNoReference]++;
    return false;
  }
  int64_t step = static_cast<int64_t>((((data & kLowMask) - last_) & kLowMask) << 27) >> 27;
  if (step < 0) {
    counts[kDropBackward]++;
    return false;
  }
  last_ = (last_ + static_cast<uint64_t>(step)) & kTimeMask;
  single.time = last_;
  single.local = static_cast<unsigned>(data >> 37) & 0x7FF;
  single.energy = static_cast<unsigned>(data >> 48) & 0xFFF;
  single.pileup = (data >> 61) & 1;
  single.channel = -1;
  return true;
}

Model::Model(int channel_count) : channels(channel_count) {
  channel_settings.resize(channels);
  for (int i = 0; i < channels; i++) {
    units.emplace_back(i);
    channel_settings[i].crystal = static_cast<unsigned>(i);
  }
  reset();
}

void Model::reset() {
  settings = Settings();
  for (int i = 0; i < channels; i++) {
    channel_settings[i] = ChannelSettings();
    channel_settings[i].crystal = static_cast<unsigned>(i);
    units[i].reset();
  }
  for (int i = 0; i < kFineEntries; i++) fine[i] = i;
  records.clear();
  local.clear();
  upstream.clear();
  global.fill(0);
  cascade.reset();
}

Single Model::interpolate(const Record& record) const {
  Single single;
  unsigned fraction = cfd_fraction(record.cfd_before, record.cfd_after);
  single.time = (record.sample_time + static_cast<uint64_t>(settings.time_offset) +
                 static_cast<uint64_t>(static_cast<int64_t>(fine[fraction]))) &
                kTimeMask;
  single.local = channel_settings[record.channel].crystal & 0x3FF;
  single.energy = scale_energy(record.energy_sum, record.energy_shift);
  single.pileup = record.pileup;
  single.channel = record.channel;
  return single;
}

void Model::cycle(uint64_t raw_time, const std::vector<uint16_t>& samples) {
  for (int i = 0; i < channels; i++) {
    bool active = settings.enable && channel_settings[i].enable;
    size_t before = records.size();
    units[i].step(samples[i], raw_time, active, settings, channel_settings[i], records);
    for (size_t r = before; r < records.size(); r++) {
      local.push_back(interpolate(records[r]));
      units[i].counts[kSent]++;
    }
  }
}

void Model::cascade_beat(uint64_t data, bool floor_valid, uint64_t low, uint64_t high) {
  if (!cascade_active()) return;
  Single single;
  if (!cascade.beat(data, single, global)) return;
  if (floor_valid && time_before(single.time, low)) {
    global[kDropLate]++;
    return;
  }
  single.optional = floor_valid && time_before(single.time, high);
  upstream.push_back(single);
}

void Model::update_cascade(bool was_active) {
  if (was_active && !cascade_active()) cascade.reset();
}

std::vector<Single> Model::expected() const {
  std::vector<Single> sorted = local;
  std::stable_sort(sorted.begin(), sorted.end(), [](const Single& a, const Single& b) {
    int64_t difference = time_diff(a.time, b.time);
    return difference != 0 ? difference < 0 : a.local < b.local;
  });

  // upstream singles are already in order, and go first on equal time and index
  std::vector<Single> merged;
  merged.reserve(sorted.size() + upstream.size());
  size_t i = 0;
  size_t j = 0;
  while (i < sorted.size() || j < upstream.size()) {
    bool take_local = j == upstream.size();
    if (i < sorted.size() && j < upstream.size()) {
      int64_t difference = time_diff(sorted[i].time, upstream[j].time);
      take_local = difference < 0 || (difference == 0 && sorted[i].local < upstream[j].local);
    }
    merged.push_back(take_local ? sorted[i++] : upstream[j++]);
  }
  return merged;
}

}  // namespace dig
