#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <map>

namespace {

uint32_t sign_extend(uint32_t value, unsigned bits) {
  uint32_t sign = 1u << (bits - 1);
  return ((value & ((sign << 1) - 1)) ^ sign) - sign;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

std::string describe_record(const LinkRecord& record) {
  dig::Single single;
  single.time = record.time;
  single.local = beat::local_index(record.data);
  single.energy = beat::energy(record.data);
  single.pileup = beat::pileup(record.data);
  return dig::describe(single) + " at cycle " + std::to_string(record.cycle);
}

}  // namespace

Bench::Bench(uint64_t seed) : h(seed), apb(h), model(kChannels) {
  h.source = &pulses;
  h.on_samples = [this](uint64_t cycle, const std::vector<uint16_t>& samples, bool sync) {
    while (!pending_.empty() && pending_.front().cycle < cycle) {
      process(pending_.front());
      pending_.erase(pending_.begin());
    }
    bool running = h.rst_n && h.cycles_since_release >= 2;
    if (running) pending_.push_back(PendingCycle{cycle, samples, sync, {}});
  };
  h.on_cascade = [this](const CascadeRecord& record) {
    if (!pending_.empty() && pending_.back().cycle == record.cycle)
      pending_.back().cascade.push_back(record.data);
  };
  h.on_beat = [this](const LinkRecord& record) {
    (record.heartbeat ? link_heartbeats : link_singles).push_back(record);
    link_time_valid_ = true;
    link_time_ = record.time;
    if (!record.heartbeat && carry_certain_ && !dig::time_before(record.time, carry_low_))
      carry_certain_ = false;
    if (carry_ && link_singles.size() >= carry_until_) {
      carry_ = false;
      carry_certain_ = false;
    }
  };
  h.module_time = [this](uint64_t cycle) { return module_time(cycle); };
}

int64_t Bench::module_time(uint64_t) const { return static_cast<int64_t>(time_.counter); }

void Bench::reset(unsigned cycles_low) {
  // what left before the reset must still be what the model expects, in order
  if (!link_singles.empty()) {
    CheckOptions options;
    options.cut = true;
    check_singles(options);
  }
  link_singles.clear();
  link_heartbeats.clear();
  earlier_heartbeats_ = 0;
  pending_.clear();
  events_.clear();
  next_event_ = 0;
  time_ = TimeBase();
  link_time_valid_ = false;
  carry_ = false;
  carry_certain_ = false;
  expected_irq_ = 0;
  model.reset();
  h.checker.check_spacing = false;
  h.reset(cycles_low);
  enable_earliest_ = h.release_cycle + 2 + 32;
  floor_hold_until_ = enable_earliest_;
}

void Bench::process(const PendingCycle& pending) {
  const uint64_t raw = time_.counter;

  // time load on sync, against the settings before this cycle's writes
  bool load = false;
  if (pending.sync && time_.armed) {
    time_.armed = false;
    if (time_.enable) {
      expected_irq_ |= FC_DIG_IRQ_LOAD_REFUSED;
    } else {
      load = true;
      enable_earliest_ = std::max(enable_earliest_, pending.cycle + 32);
      floor_hold_until_ = pending.cycle + 32;
      expected_irq_ |= FC_DIG_IRQ_LOAD_APPLIED;
    }
  }
  const uint64_t next = load ? time_.load : (raw + dig::kCycleLsb) & dig::kTimeMask;

  // Cascade beats of this cycle see the input as it was before this cycle's writes. The late
  // floor is at least the last beat on the link, and A (module time plus TIME_OFFSET less
  // CASCADE_SKEW, once the skew has passed since activation) within a few cycles of the one the
  // input uses. It may be higher by what the link has not sent yet.
  const uint64_t behind = (raw - model.settings.cascade_skew) & dig::kTimeMask;
  bool floor_valid = model.cascade_active() && dig::time_diff(behind, cascade_start_) >= 0;
  uint64_t skewed = (behind + static_cast<uint64_t>(model.settings.time_offset)) & dig::kTimeMask;
  const uint64_t band = static_cast<uint64_t>(late_band);
  uint64_t low = (skewed - band) & dig::kTimeMask;
  uint64_t high = skewed;
  if (link_time_valid_ && (!floor_valid || dig::time_before(low, link_time_))) low = link_time_;
  if (link_time_valid_ && (!floor_valid || dig::time_before(high, link_time_))) high = link_time_;
  high = (high + band) & dig::kTimeMask;
  bool late_known = floor_valid || link_time_valid_;
  if (carry_) {
    bool low_known = late_known;
    if (carry_certain_) {
      if (!low_known || dig::time_before(low, carry_low_)) low = carry_low_;
      low_known = true;
    }
    if (!late_known || dig::time_before(high, carry_high_)) high = carry_high_;
    // with nothing certain, every single below the carried terms may be late
    if (!low_known) low = (high - (uint64_t{1} << 40)) & dig::kTimeMask;
    late_known = true;
  }
  for (uint64_t data : pending.cascade) model.cascade_beat(data, late_known, low, high);

  bool was_active = model.cascade_active();
  while (next_event_ < events_.size() && events_[next_event_].cycle <= pending.cycle)
    apply(events_[next_event_++], raw);
  model.update_cascade(was_active);
  if (model.cascade_active() && !was_active) cascade_start_ = next;

  model.cycle(raw, pending.samples);

  // heartbeats are due while enabled and the merge floor is known
  bool term_unknown = model.cascade_active() && !model.cascade.reference() && !floor_valid;
  bool held = pending.cycle <= floor_hold_until_;
  h.checker.check_spacing = model.settings.enable && !term_unknown && !held;

  time_.counter = next;
}

// A rise of ENABLE clears the late floor's terms only once every single written to the cascade
// FIFO or released by the merge before it has been sent. While the last upstream single written
// is unsent, the floor is at least that single and the last beat sent. Until every single expected
// by then has been sent, the floor may be as high as the latest of them.
void Bench::carry_late_floor() {
  carry_ = false;
  carry_certain_ = false;
  std::vector<dig::Single> expected = model.expected();
  if (link_singles.size() >= expected.size()) return;
  carry_ = true;
  carry_until_ = expected.size();
  carry_high_ = link_time_valid_ ? link_time_ : expected.front().time;
  for (size_t i = link_singles.size(); i < expected.size(); i++)
    if (dig::time_before(carry_high_, expected[i].time)) carry_high_ = expected[i].time;
  carry_high_ = (carry_high_ + 1) & dig::kTimeMask;
  if (model.upstream.empty()) return;
  const dig::Single& last = model.upstream.back();
  bool sent = std::any_of(link_singles.begin(), link_singles.end(), [&](const LinkRecord& record) {
    return !dig::time_before(record.time, last.time);
  });
  if (sent) return;
  carry_certain_ = true;
  carry_low_ = last.time;
  if (link_time_valid_ && dig::time_before(carry_low_, link_time_)) carry_low_ = link_time_;
}

void Bench::apply(const Event& event, uint64_t raw) {
  (void)raw;
  dig::Settings& s = model.settings;
  uint32_t v = event.value;
  if (event.addr >= FC_DIG_CHANNEL_BASE(0) && event.addr < FC_DIG_CHANNEL_BASE(kChannels)) {
    int channel = (event.addr - FC_DIG_CHANNEL_BASE(0)) / 16;
    dig::ChannelSettings& c = model.channel_settings[channel];
    switch ((event.addr - FC_DIG_CHANNEL_BASE(0)) % 16) {
      case 0x0:
        c.threshold = v & FC_DIG_THRESHOLD_MASK;
        break;
      case 0x4:
        c.baseline = v & FC_DIG_BASELINE_MASK;
        break;
      case 0xC:
        c.enable = v & FC_DIG_CHANNEL_ENABLE_MASK;
        c.crystal = (v & FC_DIG_CHANNEL_CRYSTAL_MASK) >> FC_DIG_CHANNEL_CRYSTAL_SHIFT;
        break;
    }
    return;
  }
  if (event.addr >= FC_DIG_FINE(0) && event.addr < FC_DIG_FINE(FC_DIG_FINE_ENTRIES)) {
    model.fine[(event.addr - FC_DIG_FINE(0)) / 4] = static_cast<int32_t>(sign_extend(v, 10));
    return;
  }
  switch (event.addr) {
    case FC_DIG_CONTROL:
      // every rise of ENABLE starts a new reference on the link
      if ((v & FC_DIG_CONTROL_ENABLE_MASK) && !s.enable) {
        carry_late_floor();
        h.checker.new_reference();
        link_time_valid_ = false;
      }
      s.enable = v & FC_DIG_CONTROL_ENABLE_MASK;
      s.cascade_enable = v & FC_DIG_CONTROL_CASCADE_MASK;
      time_.enable = s.enable;
      break;
    case FC_DIG_TIME_LOAD_LO:
      time_.load = (time_.load & ~uint64_t{0xFFFFFFFF}) | (v & FC_DIG_TIME_LOAD_LO_MASK);
      break;
    case FC_DIG_TIME_LOAD_HI:
      time_.load = (time_.load & 0xFFFFFFFF) | (uint64_t{v & FC_DIG_TIME_LOAD_HI_MASK} << 32);
      break;
    case FC_DIG_TIME_ARM:
      time_.armed = v & FC_DIG_TIME_ARM_ARM;
      break;
    case FC_DIG_IRQ_STATUS:
      expected_irq_ &= ~v;
      break;
    case FC_DIG_TIME_OFFSET:
      if (static_cast<int32_t>(v) != s.time_offset) floor_hold_until_ = event.cycle + 32;
      s.time_offset = static_cast<int32_t>(v);
      break;
    case FC_DIG_CASCADE_SKEW:
      s.cascade_skew = v & FC_DIG_CASCADE_SKEW_MASK;
      break;
    case FC_DIG_HEARTBEAT:
      s.heartbeat_interval = v & FC_DIG_HEARTBEAT_INTERVAL_MASK;
      h.checker.heartbeat_interval = s.heartbeat_interval;
      break;
    case FC_DIG_CFD:
      s.cfd_delay = (v & FC_DIG_CFD_DELAY_MASK) >> FC_DIG_CFD_DELAY_SHIFT;
      s.cfd_fraction = (v & FC_DIG_CFD_FRACTION_MASK) >> FC_DIG_CFD_FRACTION_SHIFT;
      s.pileup_delay = (v & FC_DIG_CFD_PILEUP_DELAY_MASK) >> FC_DIG_CFD_PILEUP_DELAY_SHIFT;
      s.cfd_arm = (v & FC_DIG_CFD_ARM_MASK) >> FC_DIG_CFD_ARM_SHIFT;
      break;
    case FC_DIG_PULSE:
      s.gate = (v & FC_DIG_PULSE_GATE_MASK) >> FC_DIG_PULSE_GATE_SHIFT;
      s.pre = (v & FC_DIG_PULSE_PRE_MASK) >> FC_DIG_PULSE_PRE_SHIFT;
      s.inspect = (v & FC_DIG_PULSE_INSPECT_MASK) >> FC_DIG_PULSE_INSPECT_SHIFT;
      break;
    case FC_DIG_HYSTERESIS:
      s.hysteresis = v & FC_DIG_HYSTERESIS_MASK;
      s.rearm_hold = (v & FC_DIG_HYSTERESIS_REARM_HOLD_MASK) >> FC_DIG_HYSTERESIS_REARM_HOLD_SHIFT;
      break;
    case FC_DIG_PILEUP:
      s.pileup_threshold = v & FC_DIG_PILEUP_THRESHOLD_MASK;
      s.pileup_reject = v & FC_DIG_PILEUP_REJECT_MASK;
      break;
    case FC_DIG_SHAPE:
      s.shape_ratio = (v & FC_DIG_SHAPE_RATIO_MASK) >> FC_DIG_SHAPE_RATIO_SHIFT;
      s.shape_margin = (v & FC_DIG_SHAPE_MARGIN_MASK) >> FC_DIG_SHAPE_MARGIN_SHIFT;
      break;
    case FC_DIG_ENERGY:
      s.energy_shift = (v & FC_DIG_ENERGY_SHIFT_MASK) >> FC_DIG_ENERGY_SHIFT_SHIFT;
      s.baseline_shift = (v & FC_DIG_ENERGY_BASELINE_SHIFT_MASK) >> FC_DIG_ENERGY_BASELINE_SHIFT_SHIFT;
      break;
  }
}

ApbResult Bench::write(uint16_t addr, uint32_t value) {
  // software waits for the watermarks to follow a new time base before it enables
  if (enable_wait && addr == FC_DIG_CONTROL && (value & FC_DIG_CONTROL_ENABLE_MASK) &&
      !model.settings.enable) {
    while (h.cycle + 1 < enable_earliest_) h.step();
  }
  ApbResult result = apb.transfer(true, addr, value);
  if (result.error) {
    char text[80];
    std::snprintf(text, sizeof text, "pslverr on write of 0x%08x to 0x%04x", value, addr);
    fail(text);
  }
  if (addr == FC_DIG_CONTROL && (value & FC_DIG_CONTROL_ENABLE_MASK) && !model.settings.enable)
    enable_cycle = result.cycle;
  if (addr == FC_DIG_TIME_OFFSET) enable_earliest_ = std::max(enable_earliest_, result.cycle + 32);
  events_.push_back(Event{result.cycle, addr, value});
  return result;
}

void Bench::write_refused(uint16_t addr, uint32_t value) { apb.write_refused(addr, value); }

void Bench::write_settings(const dig::Settings& s) {
  write(FC_DIG_TIME_OFFSET, static_cast<uint32_t>(s.time_offset));
  write(FC_DIG_CASCADE_SKEW, s.cascade_skew);
  write(FC_DIG_HEARTBEAT, s.heartbeat_interval);
  write(FC_DIG_CFD, s.cfd_delay | s.cfd_fraction << 4 | s.pileup_delay << 8 | s.cfd_arm << FC_DIG_CFD_ARM_SHIFT);
  write(FC_DIG_PULSE, s.gate | s.pre << 8 | s.inspect << 16);
  write(FC_DIG_HYSTERESIS, s.hysteresis | s.rearm_hold << FC_DIG_HYSTERESIS_REARM_HOLD_SHIFT);
  write(FC_DIG_PILEUP, s.pileup_threshold | (s.pileup_reject ? FC_DIG_PILEUP_REJECT_MASK : 0));
  write(FC_DIG_ENERGY, s.energy_shift | s.baseline_shift << 8);
  if (s.shape_ratio != 0 || s.shape_margin != 0)
    write(FC_DIG_SHAPE, s.shape_ratio | s.shape_margin << FC_DIG_SHAPE_MARGIN_SHIFT);
}

void Bench::write_channel(int channel, const dig::ChannelSettings& c) {
  write(FC_DIG_THRESHOLD(channel), c.threshold);
  write(FC_DIG_BASELINE(channel), c.baseline);
  write(FC_DIG_CHANNEL(channel), (c.enable ? 1u : 0u) | c.crystal << 16);
}

void Bench::write_fine(const std::array<int32_t, dig::kFineEntries>& table) {
  for (int f = 0; f < dig::kFineEntries; f++) {
    if (table[f] != model.fine[f])
      write(FC_DIG_FINE(f), static_cast<uint32_t>(table[f]) & FC_DIG_FINE_MASK);
  }
}

void Bench::set_enable(bool enable, bool cascade) {
  write(FC_DIG_CONTROL, (enable ? 1u : 0u) | (cascade ? 2u : 0u));
}

void Bench::load_time(uint64_t time) {
  write(FC_DIG_TIME_LOAD_LO, static_cast<uint32_t>(time) & FC_DIG_TIME_LOAD_LO_MASK);
  write(FC_DIG_TIME_LOAD_HI, static_cast<uint32_t>(time >> 32) & FC_DIG_TIME_LOAD_HI_MASK);
  write(FC_DIG_TIME_ARM, FC_DIG_TIME_ARM_ARM);
  h.steps(2);
  h.pulse_sync();
  h.steps(3);
}

void Bench::setup_channel(int channel, unsigned baseline, unsigned threshold) {
  dig::ChannelSettings settings;
  settings.enable = true;
  settings.baseline = baseline;
  settings.threshold = threshold;
  settings.crystal = crystal_of(channel);
  write_channel(channel, settings);
  pulses.baseline[channel] = static_cast<uint16_t>(baseline);
}

void Bench::start(const dig::Settings& settings, int count, uint64_t time, bool cascade) {
  reset();
  write_settings(settings);
  for (int channel = 0; channel < count; channel++) setup_channel(channel);
  load_time(time);
  set_enable(true, cascade);
}

void Bench::run(uint64_t cycles) { h.steps(cycles); }

void Bench::settle() { h.steps(model.settings.inspect + 120 + 16 * 8); }

Pulse Bench::pulse(uint64_t cycle, double amplitude, double phase) const {
  Pulse pulse;
  pulse.cycle = cycle;
  pulse.amplitude = amplitude;
  pulse.phase = phase;
  return pulse;
}

void Bench::random_pulses(std::mt19937_64& rng, int channels, int count, uint64_t from,
                          uint64_t spacing) {
  std::uniform_real_distribution<double> phase(0, 1);
  std::uniform_real_distribution<double> amplitude(150, 2500);
  for (int i = 0; i < count; i++) {
    int channel = static_cast<int>(rng() % channels);
    pulses.add(channel, pulse(from + i * spacing + rng() % spacing, amplitude(rng), phase(rng)));
  }
}

void Bench::random_upstream(std::mt19937_64& rng, int64_t from, int count, int64_t mean_gap,
                            unsigned first_crystal) {
  std::exponential_distribution<double> gap(1.0 / static_cast<double>(mean_gap));
  int64_t time = from;
  for (int i = 0; i < count; i++) {
    time += 1 + static_cast<int64_t>(gap(rng));
    unsigned crystal = first_crystal + static_cast<unsigned>(rng() % (1024 - first_crystal));
    h.cascade.add(CascadeSingle{time, crystal, static_cast<unsigned>(rng() % 4096), rng() % 5 == 0});
  }
}

Snapshot Bench::snapshot() {
  Snapshot result;
  write(FC_DIG_SNAPSHOT, FC_DIG_SNAPSHOT_START);
  int polls = 0;
  while (apb.read(FC_DIG_SNAPSHOT) & FC_DIG_SNAPSHOT_BUSY) {
    if (++polls > kChannels + 8) fail("SNAPSHOT stays busy");
  }
  for (int i = 0; i < dig::kGlobalCounts; i++) result.global[i] = apb.read(FC_DIG_COUNT(i));
  result.channel.resize(kChannels);
  for (int n = 0; n < kChannels; n++) {
    for (int j = 0; j < dig::kChannelCounts; j++)
      result.channel[n][j] = apb.read(FC_DIG_CHAN_COUNT(n, j));
  }
  return result;
}

std::string Bench::finish(const CheckOptions& options) {
  settle();
  set_enable(false);

  // singles far behind a long stall can still need heartbeats to reach them after the disable
  uint64_t limit = h.cycle + 50000;
  do {
    h.step();
    if (h.cycle > limit) fail("link still busy 50,000 cycles after the disable");
  } while (h.cycle - h.last_beat_cycle < 200);
  counts = Snapshot();
  if (options.counters) counts = snapshot();

  // a mismatch of singles is easier to read beside the global counters
  try {
    check_singles(options);
  } catch (const TestFailure& failure) {
    std::string text = failure.what();
    if (options.counters) {
      text += "; global counters";
      for (uint32_t value : counts.global) text += " " + std::to_string(value);
    }
    fail(text);
  }
  if (options.counters) check_counters(options, counts);
  if (options.irq) check_irq();

  // the input is quiet by now, so the baseline in use no longer moves
  for (int n = 0; n < kChannels; n++) {
    uint32_t baseline = apb.read(FC_DIG_BASELINE_NOW(n));
    if (baseline != model.units[n].baseline())
      fail("channel " + std::to_string(n) + " BASELINE_NOW reads " + std::to_string(baseline) +
           ", model " + std::to_string(model.units[n].baseline()));
  }
  h.checker.finish(h.cycle);
  char text[200];
  std::snprintf(text, sizeof text,
                "%zu singles (%zu upstream), %zu heartbeats, heartbeat gap up to %llu cycles, "
                "%llu records lost, %u upstream late",
                link_singles.size(), model.upstream.size(), link_heartbeats.size(),
                static_cast<unsigned long long>(h.checker.max_spacing),
                static_cast<unsigned long long>(lost_records), counts.global[dig::kDropLate]);
  return text;
}

void Bench::new_segment() {
  earlier_heartbeats_ += link_heartbeats.size();
  carry_ = false;
  carry_certain_ = false;
  link_singles.clear();
  link_heartbeats.clear();
  model.records.clear();
  model.local.clear();
  model.upstream.clear();
}

// Singles with equal time and index may leave in either order, so the search passes over
// expected singles of the same key as the one seen. It also passes over singles that may be lost.
void Bench::check_singles(const CheckOptions& options) {
  std::vector<dig::Single> expected = model.expected();
  std::vector<bool> used(expected.size(), false);
  std::vector<uint64_t> missing(kChannels, 0);
  lost_records = 0;
  auto skippable = [&](const dig::Single& single) {
    return single.optional || options.cut || (options.queue_losses && single.channel >= 0);
  };
  auto lose = [&](size_t index) {
    used[index] = true;
    if (expected[index].channel >= 0) {
      missing[expected[index].channel]++;
      lost_records++;
    }
  };

  size_t first = 0;
  for (size_t a = 0; a < link_singles.size(); a++) {
    const LinkRecord& actual = link_singles[a];
    unsigned local = beat::local_index(actual.data);
    size_t k = first;
    bool found = false;
    for (; k < expected.size(); k++) {
      const dig::Single& candidate = expected[k];
      if (used[k]) continue;
      if (candidate.beat() == actual.data && candidate.time == actual.time) {
        found = true;
        break;
      }
      bool same_key = candidate.time == actual.time && candidate.local == local;
      if (!same_key && !skippable(candidate)) break;
    }
    if (!found) {
      size_t next = k < expected.size() ? k : first;
      std::string want = next < expected.size() ? dig::describe(expected[next]) : "nothing more";
      fail("link single " + std::to_string(a) + " " + describe_record(actual) + " (" +
           hex(actual.data) + "), model expects " + want);
    }
    used[k] = true;
    for (size_t j = first; j < k; j++) {
      if (used[j]) continue;
      bool same_key = expected[j].time == actual.time && expected[j].local == local;
      // only local singles of one key may swap, an upstream one goes first
      if (same_key && (expected[j].channel < 0 || expected[k].channel < 0))
        fail("link single " + std::to_string(a) + " " + describe_record(actual) +
             " overtook " + dig::describe(expected[j]) + " of the same time and index");
      if (same_key) continue;
      lose(j);
    }
    while (first < expected.size() && used[first]) first++;
  }

  for (size_t j = first; j < expected.size(); j++) {
    if (used[j]) continue;
    if (!skippable(expected[j])) {
      fail("model expects " + dig::describe(expected[j]) + " that never came (" +
           std::to_string(link_singles.size()) + " singles seen)");
    }
    lose(j);
  }

  missing_ = missing;
}

// Records missing from the link were lost to a full queue or dropped by a full sort buffer. The
// channel counters say which channel lost how many to its queue, and COUNT[8] covers the rest.
void Bench::check_counters(const CheckOptions& options, const Snapshot& snapshot) {
  static const char* kChannelNames[] = {"triggers", "sent", "flagged", "pile-up losses",
                                        "queue losses", "no-crossing", "saturated"};
  static const char* kGlobalNames[] = {"cascade singles", "cascade heartbeats",
                                       "cascade reserved", "dropped reserved",
                                       "dropped without reference", "dropped backward",
                                       "dropped late", "heartbeats sent", "sort drops"};
  uint64_t queue_losses = 0;
  uint64_t missing_total = 0;
  for (int n = 0; n < kChannels; n++) {
    dig::ChannelCounts want = model.units[n].counts;
    uint64_t missing = missing_.empty() ? 0 : missing_[n];
    uint64_t lost = snapshot.channel[n][dig::kQueueLoss];
    if (options.queue_losses && lost <= missing) {
      want[dig::kQueueLoss] = lost;
      want[dig::kSent] -= lost;
    }
    queue_losses += lost;
    missing_total += missing;
    for (int j = 0; j < dig::kChannelCounts; j++) {
      if (snapshot.channel[n][j] != static_cast<uint32_t>(want[j])) {
        fail("channel " + std::to_string(n) + " counter " + kChannelNames[j] + " reads " +
             std::to_string(snapshot.channel[n][j]) + ", model " + std::to_string(want[j]) +
             " with " + std::to_string(missing) + " singles missing");
      }
    }
  }

  // late drops of upstream singles near the floor depend on cycle timing
  std::array<uint64_t, dig::kGlobalCounts> want = model.global;
  want[dig::kHeartbeatSent] = earlier_heartbeats_ + link_heartbeats.size();
  want[dig::kSortDrop] = missing_total - queue_losses;
  uint64_t optional_dropped = 0;
  for (const dig::Single& single : model.upstream) {
    if (!single.optional) continue;
    bool seen = std::any_of(link_singles.begin(), link_singles.end(), [&](const LinkRecord& r) {
      return r.time == single.time && r.data == single.beat();
    });
    if (!seen) optional_dropped++;
  }
  want[dig::kDropLate] += optional_dropped;
  for (int i = 0; i < dig::kGlobalCounts; i++) {
    if (snapshot.global[i] != static_cast<uint32_t>(want[i])) {
      fail(std::string("global counter ") + kGlobalNames[i] + " reads " +
           std::to_string(snapshot.global[i]) + ", model " + std::to_string(want[i]));
    }
  }
  if (queue_losses || want[dig::kSortDrop]) expected_irq_ |= FC_DIG_IRQ_QUEUE_LOSS;
  for (int i = dig::kDropReserved; i <= dig::kDropLate; i++) {
    if (want[i]) expected_irq_ |= FC_DIG_IRQ_CASCADE_DROP;
  }
}

void Bench::check_irq() {
  uint32_t raw = apb.read(FC_DIG_IRQ_RAW);
  if (raw != expected_irq_) {
    char text[80];
    std::snprintf(text, sizeof text, "IRQ_RAW reads 0x%x, expected 0x%x", raw, expected_irq_);
    fail(text);
  }
  uint32_t enable = apb.read(FC_DIG_IRQ_ENABLE);
  uint32_t status = apb.read(FC_DIG_IRQ_STATUS);
  if (status != (raw & enable)) fail("IRQ_STATUS is not IRQ_RAW & IRQ_ENABLE");
  if (h.irq != (status != 0)) fail("irq_o does not follow IRQ_STATUS");
}
