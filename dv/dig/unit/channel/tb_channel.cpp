#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_channel.h"
#include "verilated.h"

namespace {

constexpr int kTimeBits = 48;
constexpr uint64_t kTimeMask = (uint64_t{1} << kTimeBits) - 1;
constexpr int kFullScale = 4095;
constexpr int kResetCycles = 4;
constexpr int kQuietCycles = 24;
constexpr int kWarmCycles = 8;

// counter bits of chan_count_t, most significant field first
enum Counter { kTrigger, kSent, kFlagged, kPileupLoss, kQueueLoss, kNoCrossing, kSaturated, kCounters };
const char* const kCounterNames[kCounters] = {"trigger",    "sent",        "flagged",  "pileup_loss",
                                              "queue_loss", "no_crossing", "saturated"};

bool before(uint64_t a, uint64_t b) { return ((a - b) & kTimeMask) >> (kTimeBits - 1); }

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

struct Settings {
  int delay = 2;
  int fraction = 8;
  int pileup_delay = 1;
  int hysteresis = 16;
  int pileup_threshold = 40;
  bool reject = false;
  int gate = 24;
  int pre = 2;
  int inspect = 40;
  int energy_shift = 4;
  int baseline_shift = 0;
  int rearm_hold = 0;
  int shape_ratio = 0;
  int shape_margin = 0;
  int cfd_arm = 0;
  bool enable = true;
  bool chan_enable = true;
  int threshold = 60;
  int baseline = 200;
};

struct Record {
  uint64_t time = 0;
  int64_t before = 0;
  int64_t after = 0;
  int64_t energy = 0;
  int shift = 0;
  bool pileup = false;
};

// the channel rules of the processing page, one sample at a time
class ChannelModel {
 public:
  struct Done {
    int64_t sample;
    Record record;
  };

  uint64_t time_base = 0;
  uint64_t counts[kCounters] = {};
  std::deque<Done> done;

  void step(int64_t n, int xn, const Settings& cfg) {
    const bool active = cfg.enable && cfg.chan_enable;
    const bool track = cfg.baseline_shift != 0 && cfg.chan_enable;
    const int base = track ? int((accum_ + 128) >> 8) : cfg.baseline;
    const int sn = xn - base;
    x_.push_back(xn);
    s_.push_back(sn);
    c_.push_back(16 * at(s_, n - cfg.delay) - cfg.fraction * sn);
    const int pileup = sn - at(s_, n - cfg.pileup_delay);
    const int relaxed = level_ < 0 ? level_ - (level_ >> 3) : level_;
    const bool edge = active && !rising_ && pileup - relaxed >= cfg.pileup_threshold;
    if (!active) {
      rising_ = false;
      level_ = pileup;
    } else if (rising_) {
      rising_ = pileup >= last_pileup_;
      level_ = pileup;
    } else if (edge) {
      rising_ = true;
      level_ = pileup;
    } else {
      level_ = std::min(relaxed, pileup);
    }
    last_pileup_ = pileup;
    const bool fire = active && armed_ && sn >= cfg.threshold;
    const int rearm = cfg.threshold - cfg.hysteresis;
    const bool idle = !in_pulse_;

    below_ = sn < cfg.threshold - cfg.hysteresis ? std::min(below_ + 1, 4) : 0;
    if (!active) {
      in_pulse_ = false;
    } else {
      if (in_pulse_ && n == start_ + pulse_.inspect + 3) {
        complete(n, cfg);
        in_pulse_ = false;
      }
      if (!in_pulse_) {
        if (fire || (edge && !armed_)) begin(n, cfg, at(s_, n - 4) >= rearm);
      } else {
        const int64_t gate_end = start_ + pulse_.gate - pulse_.pre - 1;
        const int64_t age = n - start_;
        if (n <= gate_end) {
          if ((edge || fire) && age > 2) {
            flag_ = true;
            counts[kPileupLoss]++;
          }
          if (n == std::max(gate_end, start_ + 4)) low_ = sn;
        } else {
          const int64_t tail_from = std::max(gate_end, start_ + 4);
          const bool tail = n > tail_from && !armed_ && sn - low_ >= cfg.threshold;
          if ((fire || tail || edge) && age > 2) {
            flag_ = true;
            complete(n, cfg);
            const int64_t after_crossing = last_crossing_ < 0 ? n - 3 : last_crossing_ + 1;
            begin(n, cfg, true);
            window_ = std::max(n - 3, after_crossing);
          } else if (n == tail_from || sn < low_) {
            low_ = sn;
          }
        }
      }
    }

    if (!track) {
      accum_ = int64_t(cfg.baseline) << 8;
    } else if (idle && armed_ && sn < cfg.threshold) {
      accum_ += ((int64_t(xn) << 8) - accum_) >> cfg.baseline_shift;
    }
    if (!active) {
      armed_ = true;
    } else if (fire) {
      armed_ = false;
    } else if (below_ > cfg.rearm_hold) {
      armed_ = true;
    }
    last_base_ = base;
  }

  int last_base() const { return last_base_; }

 private:
  std::vector<int> x_, s_;
  std::vector<int64_t> c_;
  bool rising_ = false;
  int level_ = 0;
  int last_pileup_ = 0;
  int64_t accum_ = 0;
  bool armed_ = true;
  int below_ = 0;
  bool in_pulse_ = false;
  int64_t start_ = 0;
  int64_t window_ = 0;
  int64_t last_crossing_ = -1;
  int low_ = 0;
  bool flag_ = false;
  bool reject_ = false;
  int shift_ = 0;
  Settings pulse_;
  int last_base_ = 0;

  template <typename T>
  static T at(const std::vector<T>& v, int64_t index) {
    return index < 0 ? T{} : v[size_t(index)];
  }

  void begin(int64_t n, const Settings& cfg, bool flag) {
    in_pulse_ = true;
    start_ = n;
    window_ = n - 3;
    flag_ = flag;
    reject_ = cfg.reject;
    shift_ = cfg.energy_shift;
    pulse_ = cfg;
    counts[kTrigger]++;
  }

  // cfg holds the settings of the sample at which the pulse completes
  void complete(int64_t n, const Settings& cfg) {
    const int64_t gate_first = start_ - pulse_.pre;
    const int64_t gate_end = start_ + pulse_.gate - pulse_.pre - 1;
    int64_t crossing = -1;
    bool armed = false;
    for (int64_t m = window_; m <= gate_end && crossing < 0; m++) {
      armed = armed || at(c_, m - 1) <= -int64_t(cfg.cfd_arm);
      if (armed && at(c_, m - 1) <= 0 && at(c_, m) > 0) crossing = m;
    }
    last_crossing_ = crossing;
    int64_t energy = 0;
    bool saturated = false;
    for (int64_t j = gate_first; j <= gate_end; j++) {
      energy += at(s_, j);
      saturated = saturated || at(x_, j) == kFullScale;
    }
    if (saturated) counts[kSaturated]++;
    if (!flag_ && !saturated && cfg.shape_ratio != 0) {
      int64_t peak = at(s_, start_);
      for (int64_t j = start_ + 1; j <= start_ + 4; j++) peak = std::max(peak, int64_t(at(s_, j)));
      flag_ = 16 * energy > int64_t(cfg.shape_ratio) * peak + 16 * int64_t(cfg.shape_margin);
    }
    if (crossing < 0) {
      counts[flag_ ? kPileupLoss : kNoCrossing]++;
      return;
    }
    if (flag_) counts[kFlagged]++;
    if (flag_ && reject_) return;
    Record record;
    record.time = (time_base + uint64_t(crossing - 1) * 256) & kTimeMask;
    record.before = at(c_, crossing - 1);
    record.after = at(c_, crossing);
    record.energy = energy;
    record.shift = shift_;
    record.pileup = flag_;
    done.push_back({n, record});
  }
};

double pulse_shape(double age, double rise, double decay) {
  if (age <= 0) return 0;
  return (1 - std::exp(-age / rise)) * std::exp(-age / decay);
}

// analog waveform of one channel, summed pulses on a baseline
class Waveform {
 public:
  explicit Waveform(size_t length) : level_(length, 0.0) {}

  void baseline(double value) { std::fill(level_.begin(), level_.end(), value); }

  void drift(double amplitude, double period) {
    for (size_t n = 0; n < level_.size(); n++) {
      level_[n] += amplitude * std::sin(2 * M_PI * double(n) / period);
    }
  }

  void pulse(double start, double amplitude, double rise = 1.2, double decay = 10.0) {
    double peak = 0;
    for (double age = 0; age < 40; age += 0.01) peak = std::max(peak, pulse_shape(age, rise, decay));
    const size_t first = size_t(std::max(0.0, std::floor(start)));
    for (size_t n = first; n < level_.size() && double(n) < start + 12 * decay; n++) {
      level_[n] += amplitude * pulse_shape(double(n) - start, rise, decay) / peak;
    }
  }

  std::vector<int> quantize(std::mt19937_64& rng, double noise) const {
    std::normal_distribution<double> gauss(0.0, noise);
    std::vector<int> samples(level_.size());
    for (size_t n = 0; n < level_.size(); n++) {
      const double value = level_[n] + (noise > 0 ? gauss(rng) : 0.0);
      samples[n] = int(std::clamp(std::lround(value), 0L, long(kFullScale)));
    }
    return samples;
  }

  size_t size() const { return level_.size(); }

 private:
  std::vector<double> level_;
};

struct Scenario {
  std::vector<int> samples;
  std::vector<Settings> settings;
  std::function<bool(int64_t, std::mt19937_64&)> ready;
  uint64_t time_base = 0x000012345600ull;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb_channel>()) {}

  // with abort set, the run stops after the last sample, in mid-traffic, for a reset
  int run(const Scenario& scenario, std::mt19937_64& rng, bool abort = false) {
    model_ = ChannelModel();
    model_.time_base = scenario.time_base;
    reset(scenario.settings.front());
    const int64_t length = int64_t(scenario.samples.size());
    std::deque<Record> queue;
    uint64_t dut_counts[kCounters] = {};
    uint64_t mark = 0;
    bool mark_valid = false;
    uint64_t records = 0;

    for (int64_t cycle = 0; cycle < length + (abort ? 0 : kQuietCycles); cycle++) {
      // after the last sample the channel is disabled, so pulses in progress are abandoned
      Settings cfg = scenario.settings[size_t(std::min(cycle, length - 1))];
      if (cycle > length) cfg.enable = false;
      // the register block holds its reset values for the first cycles after a reset
      if (cycle < kWarmCycles) {
        cfg.enable = false;
        cfg.chan_enable = false;
        cfg.baseline = 0;
      }
      const int sample = cycle < length ? scenario.samples[size_t(cycle)] : scenario.samples.back();
      drive(cfg, sample, (scenario.time_base + uint64_t(cycle) * 256) & kTimeMask);
      top_->record_ready_i = (cycle >= length || scenario.ready(cycle, rng)) ? 1 : 0;
      top_->eval();

      // the sample of the previous cycle meets the settings of this one
      if (cycle > 0 && cycle - 1 < length) {
        model_.step(cycle - 1, scenario.samples[size_t(cycle - 1)], cfg);
      }

      // the first watermarks still see the time of reset
      if (top_->wmark_valid_o && cycle >= kWarmCycles) {
        if (!mark_valid || before(mark, top_->wmark_value_o)) mark = top_->wmark_value_o;
        mark_valid = true;
      }

      const size_t held = queue.size();
      if (top_->record_valid_o && top_->record_ready_i) {
        if (queue.empty()) return fail(cycle, "record offered while the model queue is empty");
        if (!match(queue.front(), cycle)) return 1;
        if (mark_valid && before(queue.front().time, mark)) {
          return fail(cycle, "record below an earlier watermark");
        }
        queue.pop_front();
        records++;
      }
      while (!model_.done.empty() && model_.done.front().sample + 2 <= cycle) {
        if (model_.done.front().sample + 2 == cycle) {
          if (held == 2) {
            model_.counts[kQueueLoss]++;
          } else {
            queue.push_back(model_.done.front().record);
          }
        }
        model_.done.pop_front();
      }
      for (int bit = 0; bit < kCounters; bit++) {
        dut_counts[bit] += (top_->count_o >> (kCounters - 1 - bit)) & 1;
      }
      if (cycle > 1 && cycle - 1 < length && top_->baseline_o != uint32_t(last_base_)) {
        return fail(cycle, "baseline readback differs");
      }
      last_base_ = model_.last_base();
      clock();
    }

    if (abort) {
      std::printf("records %" PRIu64 " before the reset\n", records);
      return 0;
    }
    model_.counts[kSent] = records;
    if (!queue.empty()) return fail(length, "records left in the model queue");
    for (int bit = 0; bit < kCounters; bit++) {
      if (dut_counts[bit] != model_.counts[bit]) {
        std::printf("FAIL counter %s: rtl %" PRIu64 " model %" PRIu64 "\n", kCounterNames[bit],
                    dut_counts[bit], model_.counts[bit]);
        return 1;
      }
    }
    std::printf("records %" PRIu64 ", triggers %" PRIu64 ", flagged %" PRIu64 ", pile-up losses %" PRIu64
                ", queue losses %" PRIu64 ", no crossing %" PRIu64 ", saturated %" PRIu64 "\n",
                records, model_.counts[kTrigger], model_.counts[kFlagged], model_.counts[kPileupLoss],
                model_.counts[kQueueLoss], model_.counts[kNoCrossing], model_.counts[kSaturated]);
    return 0;
  }

 private:
  std::unique_ptr<Vtb_channel> top_;
  ChannelModel model_;
  int last_base_ = 0;

  void drive(const Settings& cfg, int sample, uint64_t time) {
    top_->sample_i = uint16_t(sample);
    top_->time_i = time;
    top_->enable_i = cfg.enable;
    top_->cfd_delay_i = uint8_t(cfg.delay);
    top_->cfd_fraction_i = uint8_t(cfg.fraction);
    top_->pileup_delay_i = uint8_t(cfg.pileup_delay);
    top_->hysteresis_i = uint16_t(cfg.hysteresis);
    top_->pileup_threshold_i = uint16_t(cfg.pileup_threshold);
    top_->pileup_reject_i = cfg.reject;
    top_->gate_i = uint8_t(cfg.gate);
    top_->pre_i = uint8_t(cfg.pre);
    top_->inspect_i = uint8_t(cfg.inspect);
    top_->energy_shift_i = uint8_t(cfg.energy_shift);
    top_->baseline_shift_i = uint8_t(cfg.baseline_shift);
    top_->rearm_hold_i = uint8_t(cfg.rearm_hold);
    top_->shape_ratio_i = uint16_t(cfg.shape_ratio);
    top_->shape_margin_i = uint16_t(cfg.shape_margin);
    top_->cfd_arm_i = uint16_t(cfg.cfd_arm);
    top_->chan_enable_i = cfg.chan_enable;
    top_->threshold_i = uint16_t(cfg.threshold);
    top_->baseline_i = uint16_t(cfg.baseline);
  }

  void clock() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }

  // reset with the channel disabled and a zero baseline, as the register block leaves it
  void reset(const Settings& first) {
    Settings idle = first;
    idle.enable = false;
    idle.chan_enable = false;
    idle.baseline = 0;
    top_->clk_i = 0;
    top_->rst_ni = 0;
    drive(idle, 0, 0);
    top_->record_ready_i = 1;
    top_->eval();
    for (int cycle = 0; cycle < kResetCycles; cycle++) clock();
    top_->rst_ni = 1;
    top_->eval();
  }

  bool match(const Record& expected, int64_t cycle) {
    Record seen;
    seen.time = top_->record_time_o;
    seen.before = sign_extend(top_->record_before_o, 18);
    seen.after = sign_extend(top_->record_after_o, 18);
    seen.energy = sign_extend(top_->record_energy_o, 19);
    seen.shift = top_->record_shift_o;
    seen.pileup = top_->record_pileup_o;
    const bool same = seen.time == expected.time && seen.before == expected.before &&
                      seen.after == expected.after && seen.energy == expected.energy &&
                      seen.shift == expected.shift && seen.pileup == expected.pileup;
    if (!same) {
      std::printf("FAIL cycle %" PRId64 ": record rtl time %012" PRIx64 " c %" PRId64 " %" PRId64
                  " energy %" PRId64 " shift %d pile-up %d, model time %012" PRIx64 " c %" PRId64
                  " %" PRId64 " energy %" PRId64 " shift %d pile-up %d\n",
                  cycle, seen.time, seen.before, seen.after, seen.energy, seen.shift, seen.pileup,
                  expected.time, expected.before, expected.after, expected.energy, expected.shift,
                  expected.pileup);
    }
    return same;
  }

  static int fail(int64_t cycle, const char* what) {
    std::printf("FAIL cycle %" PRId64 ": %s\n", cycle, what);
    return 1;
  }
};

bool always_ready(int64_t, std::mt19937_64&) { return true; }

Scenario make_scenario(const Waveform& wave, std::mt19937_64& rng, double noise, const Settings& cfg,
                       std::function<bool(int64_t, std::mt19937_64&)> ready = always_ready) {
  Scenario scenario;
  scenario.samples = wave.quantize(rng, noise);
  scenario.settings.assign(scenario.samples.size(), cfg);
  scenario.ready = std::move(ready);
  return scenario;
}

// the settings of the next count samples
void hold(std::vector<Settings>& settings, size_t& next, size_t count, const Settings& cfg) {
  for (size_t n = next; n < std::min(next + count, settings.size()); n++) settings[n] = cfg;
  next += count;
}

// the settings that may change only while the digitizer is disabled
void draw_latency(Settings& cfg, std::mt19937_64& rng) {
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  cfg.delay = 1 + pick(rng) % 8;
  cfg.fraction = 1 + pick(rng) % 15;
  cfg.pileup_delay = 1 + pick(rng) % 2;
  cfg.gate = 2 + pick(rng) % 62;
  cfg.pre = pick(rng) % std::min(8, cfg.gate);
  cfg.inspect = cfg.gate + pick(rng) % (128 - cfg.gate);
}

// isolated pulses over the amplitude range at random phase
Scenario singles(std::mt19937_64& rng) {
  constexpr int kPulses = 300;
  constexpr int kSpacing = 150;
  Waveform wave(size_t(kPulses * kSpacing + 200));
  wave.baseline(200);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  std::uniform_real_distribution<double> amplitude(70.0, 3200.0);
  for (int pulse = 0; pulse < kPulses; pulse++) {
    wave.pulse(100 + pulse * kSpacing + phase(rng), amplitude(rng));
  }
  return make_scenario(wave, rng, 0.0, Settings{});
}

// a second pulse swept from 0 to twice INSPECT in one-sample steps
Scenario pairs(std::mt19937_64& rng, bool reject, int pileup_delay) {
  Settings cfg;
  cfg.gate = 16;
  cfg.pre = 2;
  cfg.inspect = 32;
  cfg.reject = reject;
  cfg.pileup_delay = pileup_delay;
  cfg.hysteresis = 40;
  const int steps = 2 * cfg.inspect + 1;
  constexpr int kSpacing = 260;
  Waveform wave(size_t(steps * kSpacing + 300));
  wave.baseline(150);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  for (int step = 0; step < steps; step++) {
    const double first = 100 + step * kSpacing + phase(rng);
    wave.pulse(first, 900);
    wave.pulse(first + step, 500 + 10 * (step % 7));
  }
  return make_scenario(wave, rng, 0.0, cfg);
}

// sample sequences that put c exactly at zero, with D = 1 and F = 8
Scenario zero_crossing(std::mt19937_64&) {
  Scenario scenario;
  Settings cfg;
  cfg.delay = 1;
  cfg.fraction = 8;
  cfg.baseline = 100;
  cfg.threshold = 150;
  cfg.gate = 12;
  cfg.pre = 1;
  cfg.inspect = 20;
  cfg.pileup_threshold = 4000;
  std::vector<int> samples(80, 100);
  const std::vector<std::vector<int>> shapes = {
      {100, 150, 250, 450, 650, 700, 650, 500, 400, 300, 200, 150, 120},
      {100, 100, 300, 600, 900, 1000, 800, 600, 400, 250, 150, 120, 100},
      {100, 200, 300, 500, 900, 1000, 950, 700, 500, 300, 200, 150, 100},
      {100, 100, 100, 400, 400, 800, 900, 700, 500, 300, 200, 100, 100},
  };
  for (const auto& shape : shapes) {
    samples.insert(samples.end(), shape.begin(), shape.end());
    samples.insert(samples.end(), 80, 100);
  }
  scenario.samples = samples;
  scenario.settings.assign(samples.size(), cfg);
  scenario.ready = always_ready;
  return scenario;
}

// pulses arriving while the queue is held, so both entries fill
Scenario queue_full(std::mt19937_64& rng) {
  Settings cfg;
  cfg.gate = 8;
  cfg.pre = 1;
  cfg.inspect = 10;
  Waveform wave(30000);
  wave.baseline(200);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  for (int start = 50; start + 40 < 30000; start += 25) wave.pulse(start + phase(rng), 1500, 1.0, 3.0);
  return make_scenario(wave, rng, 0.0, cfg, [](int64_t cycle, std::mt19937_64& random) {
    if ((cycle / 2000) % 2 == 1) return false;
    return std::uniform_int_distribution<int>(0, 3)(random) != 0;
  });
}

// tracked baseline under slow drift and noise
Scenario tracked(std::mt19937_64& rng) {
  Settings cfg;
  cfg.baseline_shift = 3;
  cfg.baseline = 180;
  cfg.threshold = 70;
  Waveform wave(60000);
  wave.baseline(210);
  wave.drift(25, 20000);
  std::uniform_real_distribution<double> gap(80.0, 400.0);
  std::uniform_real_distribution<double> amplitude(90.0, 2500.0);
  for (double start = 300; start + 200 < 60000; start += gap(rng)) wave.pulse(start, amplitude(rng));
  Scenario scenario = make_scenario(wave, rng, 3.0, cfg);
  for (size_t n = 0; n < 2000; n++) scenario.settings[n].baseline_shift = 0;
  for (size_t n = 30000; n < 30500; n++) scenario.settings[n].baseline_shift = 7;
  return scenario;
}

// pulses that clip at full scale
Scenario saturate(std::mt19937_64& rng) {
  Settings cfg;
  cfg.energy_shift = 6;
  Waveform wave(20000);
  wave.baseline(200);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  std::uniform_real_distribution<double> amplitude(2000.0, 9000.0);
  for (int start = 100; start + 150 < 20000; start += 150) wave.pulse(start + phase(rng), amplitude(rng));
  return make_scenario(wave, rng, 0.0, cfg);
}

// a second pulse on the first one's tail, before and after INSPECT, with the trigger disarmed
Scenario tails(std::mt19937_64& rng) {
  Settings cfg;
  cfg.hysteresis = 10;
  cfg.threshold = 60;
  cfg.gate = 12;
  cfg.pre = 2;
  cfg.inspect = 16;
  constexpr int kSpacing = 400;
  Waveform wave(size_t(60 * kSpacing + 200));
  wave.baseline(200);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  for (int step = 0; step < 60; step++) {
    const double first = 100 + step * kSpacing + phase(rng);
    wave.pulse(first, 3000, 1.2, 40.0);
    wave.pulse(first + 5 + step, 400, 1.2, 10.0);
  }
  return make_scenario(wave, rng, 0.0, cfg);
}

// enables toggled in mid-pulse, and the latency settings changed while disabled
Scenario enables(std::mt19937_64& rng) {
  Scenario scenario;
  Waveform wave(40000);
  wave.baseline(200);
  std::uniform_real_distribution<double> gap(30.0, 200.0);
  std::uniform_real_distribution<double> amplitude(80.0, 3000.0);
  for (double start = 100; start + 200 < 40000; start += gap(rng)) wave.pulse(start, amplitude(rng));
  scenario.samples = wave.quantize(rng, 2.0);
  Settings cfg;
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  scenario.settings.resize(scenario.samples.size());
  size_t n = 0;
  while (n < scenario.samples.size()) {
    hold(scenario.settings, n, size_t(200 + pick(rng) % 3000), cfg);
    switch (pick(rng) % 3) {
      case 0:
        cfg.chan_enable = !cfg.chan_enable;
        break;
      case 1:
        cfg.enable = !cfg.enable;
        break;
      default:
        cfg.threshold = 40 + pick(rng) % 200;
        cfg.reject = (pick(rng) % 4) == 0;
        cfg.energy_shift = pick(rng) % 8;
        break;
    }
    if (!cfg.enable) {
      hold(scenario.settings, n, 20, cfg);
      draw_latency(cfg, rng);
      hold(scenario.settings, n, 20, cfg);
    }
  }
  scenario.ready = [](int64_t, std::mt19937_64& random) {
    return std::uniform_int_distribution<int>(0, 9)(random) != 0;
  };
  return scenario;
}

// Poisson pulses with noise, random settings and back-pressure, across the 2^48 wrap
Scenario mixed(std::mt19937_64& rng) {
  Scenario scenario;
  constexpr size_t kLength = 200000;
  Waveform wave(kLength);
  wave.baseline(300);
  wave.drift(10, 50000);
  std::exponential_distribution<double> gap(1.0 / 60.0);
  std::uniform_real_distribution<double> amplitude(50.0, 3800.0);
  for (double start = 50 + gap(rng); start + 100 < double(kLength); start += gap(rng)) {
    wave.pulse(start, amplitude(rng), 0.8 + 0.8 * std::uniform_real_distribution<double>(0, 1)(rng),
               6.0 + 10 * std::uniform_real_distribution<double>(0, 1)(rng));
  }
  scenario.samples = wave.quantize(rng, 4.0);
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  Settings cfg;
  cfg.baseline = 300;
  scenario.settings.resize(kLength);
  size_t n = 0;
  while (n < kLength) {
    cfg.enable = false;
    hold(scenario.settings, n, 24, cfg);
    draw_latency(cfg, rng);
    cfg.hysteresis = pick(rng) % 120;
    cfg.pileup_threshold = 10 + pick(rng) % 200;
    cfg.threshold = 20 + pick(rng) % 300;
    cfg.reject = (pick(rng) % 3) == 0;
    cfg.baseline_shift = pick(rng) % 8;
    cfg.energy_shift = pick(rng) % 16;
    hold(scenario.settings, n, 24, cfg);
    cfg.enable = true;
    const size_t run = size_t(5000 + pick(rng) % 20000);
    for (size_t k = n; k < std::min(n + run, kLength); k++) {
      scenario.settings[k] = cfg;
      if (pick(rng) % 2000 == 0) cfg.threshold = 20 + pick(rng) % 300;
      if (pick(rng) % 3000 == 0) cfg.pileup_threshold = 10 + pick(rng) % 200;
      if (pick(rng) % 3000 == 0) cfg.reject = !cfg.reject;
    }
    n += run;
  }
  scenario.time_base = kTimeMask + 1 - uint64_t(kLength / 2) * 256;
  scenario.ready = [](int64_t cycle, std::mt19937_64& random) {
    if ((cycle / 700) % 9 == 4) return false;
    return std::uniform_int_distribution<int>(0, 4)(random) != 0;
  };
  return scenario;
}

// close pairs with the shape check on, swept from 0 to INSPECT + 4 in one-sample steps
Scenario shape_pairs(std::mt19937_64& rng) {
  Settings cfg;
  cfg.gate = 24;
  cfg.pre = 2;
  cfg.inspect = 30;
  cfg.pileup_delay = 2;
  cfg.pileup_threshold = 200;
  cfg.shape_ratio = 220;
  cfg.shape_margin = 300;
  const int steps = cfg.inspect + 5;
  constexpr int kSpacing = 200;
  Waveform wave(size_t(2 * steps * kSpacing + 300));
  wave.baseline(200);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  std::uniform_real_distribution<double> amplitude(150.0, 2500.0);
  for (int step = 0; step < 2 * steps; step++) {
    const double first = 100 + step * kSpacing + phase(rng);
    wave.pulse(first, amplitude(rng), 1.5, 10.0);
    if (step < steps) wave.pulse(first + step, amplitude(rng), 1.5, 10.0);
  }
  return make_scenario(wave, rng, 3.0, cfg);
}

// noisy tails near the re-arm level, with every re-arm hold
Scenario rearm(std::mt19937_64& rng) {
  Settings cfg;
  cfg.threshold = 50;
  cfg.hysteresis = 12;
  cfg.gate = 16;
  cfg.pre = 2;
  cfg.inspect = 20;
  constexpr int kPulses = 400;
  constexpr int kSpacing = 220;
  Waveform wave(size_t(kPulses * kSpacing + 200));
  wave.baseline(200);
  std::uniform_real_distribution<double> phase(0.0, 1.0);
  std::uniform_real_distribution<double> amplitude(300.0, 3000.0);
  for (int pulse = 0; pulse < kPulses; pulse++) {
    wave.pulse(100 + pulse * kSpacing + phase(rng), amplitude(rng), 1.2, 25.0);
  }
  Scenario scenario = make_scenario(wave, rng, 8.0, cfg);
  for (size_t n = 0; n < scenario.settings.size(); n++) {
    scenario.settings[n].rearm_hold = int(n / (kSpacing * 25)) % 4;
  }
  return scenario;
}

// the mixed scenario with the re-arm hold and the shape check changed sample by sample
Scenario mixed_shape(std::mt19937_64& rng) {
  Scenario scenario = mixed(rng);
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  Settings shape;
  // the arming level stays put, as CFD is refused while enabled
  const int arm_levels[] = {0, 64, 128, 256};
  const int arm = arm_levels[pick(rng) % 4];
  for (auto& cfg : scenario.settings) {
    cfg.cfd_arm = arm;
    if (pick(rng) % 4000 == 0) {
      shape.rearm_hold = pick(rng) % 4;
      shape.shape_ratio = (pick(rng) % 3 == 0) ? 0 : pick(rng) % 512;
      shape.shape_margin = pick(rng) % 3000;
    }
    cfg.rearm_hold = shape.rearm_hold;
    cfg.shape_ratio = shape.shape_ratio;
    cfg.shape_margin = shape.shape_margin;
  }
  return scenario;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "singles";
  uint64_t seed = 1;
  size_t reset_at = 0;
  for (int arg = 1; arg < argc; arg++) {
    if (std::strncmp(argv[arg], "--test=", 7) == 0) test = argv[arg] + 7;
    if (std::strncmp(argv[arg], "--reset-at=", 11) == 0) reset_at = std::strtoull(argv[arg] + 11, nullptr, 0);
    if (std::strncmp(argv[arg], "--seed=", 7) == 0) seed = std::strtoull(argv[arg] + 7, nullptr, 0);
  }
  std::mt19937_64 rng(seed);
  Scenario scenario;
  if (test == "singles") {
    scenario = singles(rng);
  } else if (test == "pairs") {
    scenario = pairs(rng, false, 1);
  } else if (test == "pairs_e2") {
    scenario = pairs(rng, false, 2);
  } else if (test == "pairs_reject") {
    scenario = pairs(rng, true, 1);
  } else if (test == "zero") {
    scenario = zero_crossing(rng);
  } else if (test == "queue") {
    scenario = queue_full(rng);
  } else if (test == "tracked") {
    scenario = tracked(rng);
  } else if (test == "saturate") {
    scenario = saturate(rng);
  } else if (test == "tails") {
    scenario = tails(rng);
  } else if (test == "enables") {
    scenario = enables(rng);
  } else if (test == "mixed") {
    scenario = mixed(rng);
  } else if (test == "shape_pairs") {
    scenario = shape_pairs(rng);
  } else if (test == "rearm") {
    scenario = rearm(rng);
  } else if (test == "mixed_shape") {
    scenario = mixed_shape(rng);
  } else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  Bench bench;
  int status = 0;
  if (reset_at > 0 && reset_at < scenario.samples.size()) {
    Scenario first = scenario;
    first.samples.resize(reset_at);
    first.settings.resize(reset_at);
    scenario.samples.erase(scenario.samples.begin(), scenario.samples.begin() + long(reset_at));
    scenario.settings.erase(scenario.settings.begin(), scenario.settings.begin() + long(reset_at));
    scenario.time_base = (scenario.time_base + reset_at * 256) & kTimeMask;
    status = bench.run(first, rng, true);
  }
  if (status == 0) status = bench.run(scenario, rng);
#if VM_COVERAGE
  if (const char* folder = std::getenv("FC_COVERAGE_DIR")) {
    const std::string name = std::string(folder) + "/channel_" + test + "_" + std::to_string(seed) + ".dat";
    Verilated::threadContextp()->coveragep()->write(name.c_str());
  }
#endif
  std::printf("%s %s seed %" PRIu64 "\n", status == 0 ? "PASS" : "FAIL", test.c_str(), seed);
  return status;
}
