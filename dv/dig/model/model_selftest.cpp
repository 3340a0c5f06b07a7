#include <cmath>
#include <cstdio>
#include <vector>

#include "dig_model.h"

using namespace dig;

namespace {

int failures = 0;

#define EXPECT_EQ(actual, expected)                                                     \
  do {                                                                                  \
    long long actual_value = static_cast<long long>(actual);                            \
    long long expected_value = static_cast<long long>(expected);                        \
    if (actual_value != expected_value) {                                               \
      ++failures;                                                                       \
      std::printf("FAIL %s:%d %s = %lld, expected %lld\n", __FILE__, __LINE__, #actual, \
                  actual_value, expected_value);                                        \
    }                                                                                   \
  } while (0)

uint64_t single_beat(uint64_t time, unsigned local, unsigned energy, bool pileup = false) {
  return Single{time, local, energy, pileup}.beat();
}

uint64_t heartbeat(uint64_t time) { return (uint64_t{1} << 62) | (time & kTimeMask); }

// fraction and energy

void test_fraction() {
  EXPECT_EQ(cfd_fraction(0, 5), 0);
  EXPECT_EQ(cfd_fraction(-1, 1), 128);
  EXPECT_EQ(cfd_fraction(-1, 2), 85);
  EXPECT_EQ(cfd_fraction(-255, 1), 255);
  EXPECT_EQ(cfd_fraction(-3, 1), 192);
  EXPECT_EQ(cfd_fraction(-100000, 1), 255);
}

void test_energy() {
  EXPECT_EQ(scale_energy(-5, 0), 0);
  EXPECT_EQ(scale_energy(4095, 0), 4095);
  EXPECT_EQ(scale_energy(4096, 0), 4095);
  EXPECT_EQ(scale_energy(8191, 1), 4095);
  EXPECT_EQ(scale_energy(1000, 2), 250);
  EXPECT_EQ(scale_energy(1003, 2), 250);
}

// cascade arrival rules

void test_cascade() {
  Cascade cascade;
  std::array<uint64_t, kGlobalCounts> counts{};
  Single single;
  uint64_t base = 0x7FF0'0000'0000ull;

  EXPECT_EQ(cascade.beat(single_beat(base, 3, 100), single, counts), false);
  EXPECT_EQ(counts[kDropNoReference], 1);
  EXPECT_EQ(cascade.beat(heartbeat(base), single, counts), false);
  EXPECT_EQ(cascade.beat(single_beat(base + 10, 3, 100), single, counts), true);
  EXPECT_EQ(single.time, base + 10);
  EXPECT_EQ(cascade.beat(single_beat(base + 9, 3, 100), single, counts), false);
  EXPECT_EQ(counts[kDropBackward], 1);
  EXPECT_EQ(cascade.beat(heartbeat(base + 5), single, counts), false);
  EXPECT_EQ(counts[kDropBackward], 2);
  EXPECT_EQ(cascade.beat((uint64_t{2} << 62) | base, single, counts), false);
  EXPECT_EQ(counts[kDropReserved], 1);

  // a single across the 37-bit wrap takes the upper bits from the previous beat
  uint64_t wrap = (base | kLowMask) - 4;
  EXPECT_EQ(cascade.beat(heartbeat(wrap), single, counts), false);
  EXPECT_EQ(cascade.beat(single_beat(wrap + 9, 1, 1), single, counts), true);
  EXPECT_EQ(single.time, wrap + 9);
  EXPECT_EQ(counts[kCascadeSingle], 4);
  EXPECT_EQ(counts[kCascadeHeartbeat], 3);
  EXPECT_EQ(counts[kCascadeReserved], 1);
}

// one enabled channel at a fixed baseline of 200, samples given as s = x - 200
constexpr uint64_t kBase = 0x0000'1234'0000ull;

Model channel_model() {
  Model model(1);
  model.settings.enable = true;
  model.channel_settings[0].enable = true;
  model.channel_settings[0].baseline = 200;
  model.channel_settings[0].crystal = 77;
  return model;
}

void feed(Model& model, const std::vector<int>& signal, size_t idle_after = 80) {
  uint64_t index = 0;
  for (int s : signal) {
    model.cycle(kBase + 256 * index++, {static_cast<uint16_t>(200 + s)});
  }
  for (size_t i = 0; i < idle_after; i++) model.cycle(kBase + 256 * index++, {200});
}

std::vector<int> with_pulse(const std::vector<int>& pulse, size_t before = 20) {
  std::vector<int> signal(before, 0);
  signal.insert(signal.end(), pulse.begin(), pulse.end());
  return signal;
}

// The decay falls 60 a sample, so p recovers by less than the pile-up threshold of 64 after its
// lowest value and the tail makes no edge.
std::vector<int> decay_from(int peak) {
  std::vector<int> values;
  for (int v = peak - 60; v > 0; v -= 60) values.push_back(v);
  return values;
}

std::vector<int> join(std::vector<int> a, const std::vector<int>& b) {
  a.insert(a.end(), b.begin(), b.end());
  return a;
}

// a rise followed by a 40 ns decay from its last value
std::vector<int> exponential(std::vector<int> rise) {
  double peak = rise.back();
  for (int k = 1; k < 80; k++) rise.push_back(static_cast<int>(std::lround(peak * std::exp(-k / 10.0))));
  return rise;
}

const std::vector<int> kPulse = join({100, 300, 500}, decay_from(500));

// c = 16 s[n-2] - 8 s[n] is -2400 at sample 22 and 1280 at 23, so m = 23 and
// f = floor(256 * 2400 / 3680) = 166; the gate sums 2740, which ESHIFT 4 takes to 171
void test_single_pulse() {
  Model model = channel_model();
  feed(model, with_pulse(kPulse));
  EXPECT_EQ(model.local.size(), 1);
  if (model.local.empty()) return;
  const Record& record = model.records[0];
  EXPECT_EQ(record.cfd_before, -2400);
  EXPECT_EQ(record.cfd_after, 1280);
  EXPECT_EQ(record.energy_sum, 2740);
  EXPECT_EQ(record.sample_time, kBase + 256 * 22);
  const Single& single = model.local[0];
  EXPECT_EQ(single.time, kBase + 256 * 22 + 166);
  EXPECT_EQ(single.energy, 171);
  EXPECT_EQ(single.local, 77);
  EXPECT_EQ(single.pileup, false);
  EXPECT_EQ(model.units[0].counts[kTriggers], 1);
  EXPECT_EQ(model.units[0].counts[kSent], 1);
  EXPECT_EQ(model.units[0].counts[kFlagged], 0);
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 0);
}

// offset and table: T(22) - 1000 + FINE[166]
void test_offset_and_table() {
  Model model = channel_model();
  model.settings.time_offset = -1000;
  model.fine[166] = -300;
  feed(model, with_pulse(kPulse));
  EXPECT_EQ(model.local.size(), 1);
  if (!model.local.empty()) EXPECT_EQ(model.local[0].time, kBase + 256 * 22 - 1000 - 300);
}

// s = 2 s[n-2] gives c = 0 at samples 22 to 24, so the crossing waits for c > 0 at 25
void test_cfd_zero() {
  Model model = channel_model();
  feed(model, with_pulse({100, 150, 200, 300, 400, 350, 300, 200, 100}));
  EXPECT_EQ(model.records.size(), 1);
  if (model.records.empty()) return;
  EXPECT_EQ(model.records[0].cfd_before, 0);
  EXPECT_EQ(model.records[0].cfd_after, 16 * 300 - 8 * 350);
  EXPECT_EQ(model.local[0].time, kBase + 256 * 24);
}

// a gate that ends at the trigger holds no rise of c
void test_no_crossing() {
  Model model = channel_model();
  model.settings.gate = 3;
  model.settings.pre = 2;
  feed(model, with_pulse(kPulse));
  EXPECT_EQ(model.local.size(), 0);
  EXPECT_EQ(model.units[0].counts[kTriggers], 1);
  EXPECT_EQ(model.units[0].counts[kNoCrossing], 1);
}

// a sample four before the trigger at 60 lies above the re-arm level of 48
void test_tail() {
  Model model = channel_model();
  std::vector<int> signal(20, 0);
  for (int i = 0; i < 6; i++) signal.push_back(60);
  signal.insert(signal.end(), kPulse.begin(), kPulse.end());
  feed(model, signal);
  EXPECT_EQ(model.local.size(), 1);
  if (!model.local.empty()) EXPECT_EQ(model.local[0].pileup, true);
  EXPECT_EQ(model.units[0].counts[kFlagged], 1);
}

// p falls to -100 and rises to 300 five samples after the trigger, inside the gate
void test_pileup_in_gate() {
  Model model = channel_model();
  feed(model, with_pulse(join({100, 300, 500, 400, 300, 600, 900}, decay_from(900))));
  EXPECT_EQ(model.local.size(), 1);
  if (!model.local.empty()) EXPECT_EQ(model.local[0].pileup, true);
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 1);
  EXPECT_EQ(model.units[0].counts[kTriggers], 1);
}

// The first pulse ends on a level of 55, which holds the trigger disarmed. The second rises from
// it at t + 35, after the gate end g = t + 29 and before t + 64, where p - v = 45 + 60 is an edge.
// Its crossing is at 58 as for the first one at 23.
std::vector<int> pair_after_gate() {
  std::vector<int> signal = with_pulse({100, 300, 500, 440, 380, 320, 260, 200, 140, 80});
  signal.resize(20 + 35, 55);
  signal.insert(signal.end(), kPulse.begin(), kPulse.end());
  return signal;
}

void test_pileup_after_gate() {
  Model model = channel_model();
  feed(model, pair_after_gate());
  EXPECT_EQ(model.local.size(), 2);
  EXPECT_EQ(model.units[0].counts[kTriggers], 2);
  EXPECT_EQ(model.units[0].counts[kFlagged], 2);
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 0);
  if (model.local.size() == 2) {
    EXPECT_EQ(model.local[0].pileup, true);
    EXPECT_EQ(model.local[1].pileup, true);
    EXPECT_EQ(model.records[0].sample_time, kBase + 256 * 22);
    EXPECT_EQ(model.records[1].sample_time, kBase + 256 * (20 + 35 + 2));
  }
}

// p = 100, 200, 200, 150, 120, 100, 180: the second rise starts from 100 while p is still far
// above the threshold of 64, and is an edge 6 samples after the trigger
void test_pileup_valley() {
  Model model = channel_model();
  feed(model, with_pulse(join({100, 300, 500, 650, 770, 870, 1050}, decay_from(1050))));
  EXPECT_EQ(model.local.size(), 1);
  if (!model.local.empty()) EXPECT_EQ(model.local[0].pileup, true);
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 1);

  // a rise of 40 from the same valley stays below the threshold
  Model quiet = channel_model();
  feed(quiet, with_pulse(join({100, 300, 500, 650, 770, 870, 1010}, decay_from(1010))));
  EXPECT_EQ(quiet.units[0].counts[kPileupLoss], 0);
  EXPECT_EQ(quiet.units[0].counts[kFlagged], 0);
}

// A fast return of p to zero is still a rise from the valley, but the 40 ns tail of a pulse at
// full scale recovers more slowly than the valley relaxes and makes no edge.
void test_pileup_recovery() {
  Model model = channel_model();
  feed(model, with_pulse({100, 300, 500, 400, 300, 200, 100, 50}));
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 1);
  EXPECT_EQ(model.units[0].counts[kFlagged], 1);

  for (unsigned delay = 1; delay <= 2; delay++) {
    Model tail = channel_model();
    tail.settings.pileup_delay = delay;
    feed(tail, with_pulse(exponential({1300, 2600, 3800})));
    EXPECT_EQ(tail.units[0].counts[kPileupLoss], 0);
    EXPECT_EQ(tail.units[0].counts[kFlagged], 0);
    EXPECT_EQ(tail.local.size(), 1);
  }
}

// The first tail falls below the re-arm level and the second pulse triggers 19 samples later,
// inside the gate, with steps of 50 that stay below a PILEUP of 128.
void test_trigger_in_gate() {
  Model model = channel_model();
  model.settings.pileup_threshold = 128;
  std::vector<int> first = exponential({50, 100, 150});
  std::vector<int> signal = first;
  for (size_t k = 0; k < first.size() && k + 19 < signal.size(); k++) signal[k + 19] += first[k];
  feed(model, with_pulse(signal));
  EXPECT_EQ(model.units[0].counts[kTriggers], 1);
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 1);
  EXPECT_EQ(model.units[0].counts[kFlagged], 1);
  EXPECT_EQ(model.local.size(), 1);
  if (!model.local.empty()) EXPECT_EQ(model.local[0].pileup, true);
}

// the same pair in reject mode leaves nothing but the counts
void test_reject() {
  Model model = channel_model();
  model.settings.pileup_reject = true;
  feed(model, pair_after_gate());
  EXPECT_EQ(model.local.size(), 0);
  EXPECT_EQ(model.units[0].counts[kFlagged], 2);
  EXPECT_EQ(model.units[0].counts[kSent], 0);
}

void test_saturation() {
  Model model = channel_model();
  feed(model, with_pulse({1000, 3000, 3895, 3000, 2000, 1000, 300}));
  EXPECT_EQ(model.units[0].counts[kSaturated], 1);
  EXPECT_EQ(model.local.size(), 1);
}

// A ratio of one flags the unclipped pulse by its shape but not the clipped one. The fast fall
// would make a pile-up edge at the default PILEUP.
void test_shape_saturated() {
  for (int top : {3894, 3895}) {
    Model model = channel_model();
    model.settings.shape_ratio = 16;
    model.settings.pileup_threshold = 4000;
    feed(model, with_pulse({1000, 3000, top, 3000, 2000, 1000, 300}));
    EXPECT_EQ(model.units[0].counts[kSaturated], top == 3895 ? 1 : 0);
    EXPECT_EQ(model.units[0].counts[kFlagged], top == 3895 ? 0 : 1);
  }
}

// s of 4 at sample 17 makes c = -32, 0 and 64 at samples 17 to 19, a rise through zero on the
// noise. Only A = 0 takes it. A = 128 waits for the pulse's own c of -800 at 20 and crosses at 23.
void test_arming() {
  for (unsigned arm : {0u, 128u}) {
    Model model = channel_model();
    model.settings.cfd_arm = arm;
    std::vector<int> signal = with_pulse(kPulse);
    signal[17] = 4;
    feed(model, signal);
    EXPECT_EQ(model.records.size(), 1);
    if (!model.records.empty()) EXPECT_EQ(model.records[0].sample_time, kBase + 256 * (arm ? 22 : 18));
  }
}

// The first pulse's tail holds a level of 55 above the re-arm level. A second pulse of 120 rises
// from it in steps of 40, below PILEUP, and reaches 64 above the level at 56, after the gate end
// at 49. The tail edge completes the first pulse and starts the second, whose c = -200, 120 at
// samples 56 and 57 gives its crossing.
void test_tail_edge() {
  Model model = channel_model();
  std::vector<int> signal = with_pulse({100, 300, 500, 440, 380, 320, 260, 200, 140, 80});
  signal.resize(20 + 35, 55);
  signal = join(signal, {95, 135, 175, 135, 95, 55, 30, 10});
  feed(model, signal, 120);
  EXPECT_EQ(model.units[0].counts[kTriggers], 2);
  EXPECT_EQ(model.units[0].counts[kFlagged], 2);
  EXPECT_EQ(model.units[0].counts[kPileupLoss], 0);
  EXPECT_EQ(model.records.size(), 2);
  if (model.records.size() == 2) {
    EXPECT_EQ(model.records[0].sample_time, kBase + 256 * 22);
    EXPECT_EQ(model.records[1].sample_time, kBase + 256 * 56);
  }

  // the level alone makes no edge
  Model alone = channel_model();
  signal.resize(20 + 35);
  signal = join(signal, {55, 55, 55, 55, 30, 10});
  feed(alone, signal, 120);
  EXPECT_EQ(alone.units[0].counts[kTriggers], 1);
  EXPECT_EQ(alone.units[0].counts[kFlagged], 0);
}

// With GATE 8 the first pulse's gate ends at 25 and its crossing is at 23. A second pulse makes an
// edge at 26, and its window starts at 24, so it crosses at 28 rather than sharing 23.
void test_window_after_crossing() {
  Model model = channel_model();
  model.settings.gate = 8;
  model.settings.inspect = 32;
  feed(model, with_pulse(join({100, 300, 500, 440, 380, 320, 720, 1100, 1400}, decay_from(1400))));
  EXPECT_EQ(model.units[0].counts[kTriggers], 2);
  EXPECT_EQ(model.records.size(), 2);
  if (model.records.size() == 2) {
    EXPECT_EQ(model.records[0].sample_time, kBase + 256 * 22);
    EXPECT_EQ(model.records[1].sample_time, kBase + 256 * 27);
  }
}

// With GATE 1 the first pulse is past its gate from t + 1 on. Its tail is cut after 61, so it
// re-arms on the third sample of zero, and the next sample of 56 rises 102 above the relaxed valley
// of -46. That edge lies below the threshold and starts a second pulse by rule 4. A trigger one or two samples later
// belongs to that pulse's rise, and only one three samples later starts a third. No window holds a
// crossing, so every pulse ends as a pile-up loss.
void test_trigger_after_edge() {
  for (unsigned late = 1; late <= 3; late++) {
    Model model = channel_model();
    Settings& settings = model.settings;
    settings.cfd_delay = 8;
    settings.cfd_fraction = 11;
    settings.pileup_delay = 2;
    settings.gate = 1;
    settings.pre = 0;
    settings.inspect = 127;
    settings.hysteresis = 55;
    settings.rearm_hold = 2;
    settings.pileup_threshold = 84;

    std::vector<int> signal = with_pulse({300, 700, 1000});
    for (int j = 1; std::lround(1000 * std::exp(-j / 10.0)) > 57; j++)
      signal.push_back(static_cast<int>(std::lround(1000 * std::exp(-j / 10.0))));
    signal.insert(signal.end(), 3, 0);
    std::vector<int> rise = {56, 60, 63};
    rise.resize(late);
    signal = join(join(signal, rise), exponential({400, 800, 1000}));
    feed(model, signal, 160);

    const uint64_t pulses = late < 3 ? 2 : 3;
    EXPECT_EQ(model.units[0].counts[kTriggers], pulses);
    EXPECT_EQ(model.units[0].counts[kPileupLoss], pulses);
    EXPECT_EQ(model.units[0].counts[kFlagged], 0);
    EXPECT_EQ(model.units[0].counts[kNoCrossing], 0);
    EXPECT_EQ(model.records.size(), 0);
  }
}

// A load between the crossing and the completion moves the record into the new base, counted back
// from the sample at which the pulse completes.
void test_count_back() {
  constexpr uint64_t kLoad = uint64_t{1} << 40;
  Model model = channel_model();
  std::vector<int> signal = with_pulse(kPulse);
  signal.resize(200, 0);
  for (size_t i = 0; i < signal.size(); i++) {
    uint64_t time = i < 31 ? kBase + 256 * i : kLoad + 256 * (i - 31);
    model.cycle(time, {static_cast<uint16_t>(200 + signal[i])});
  }
  EXPECT_EQ(model.records.size(), 1);
  if (!model.records.empty()) EXPECT_EQ(model.records[0].sample_time, kLoad - 256 * 9);
}

// k = 2 from a start of 200 toward a constant 204: B = 200, 201, 202, 202, 203
void test_tracked_baseline() {
  Model model = channel_model();
  model.cycle(kBase, {200});
  model.settings.baseline_shift = 2;
  const unsigned expected[] = {200, 201, 202, 202, 203};
  for (unsigned i = 0; i < 5; i++) {
    model.cycle(kBase + 256 * (i + 1), {204});
    EXPECT_EQ(model.units[0].baseline(), expected[i]);
  }
}

}  // namespace

int main() {
  test_fraction();
  test_energy();
  test_cascade();
  test_single_pulse();
  test_offset_and_table();
  test_cfd_zero();
  test_no_crossing();
  test_tail();
  test_pileup_in_gate();
  test_pileup_after_gate();
  test_pileup_valley();
  test_pileup_recovery();
  test_trigger_in_gate();
  test_reject();
  test_saturation();
  test_tracked_baseline();
  test_shape_saturated();
  test_arming();
  test_tail_edge();
  test_window_after_crossing();
  test_trigger_after_edge();
  test_count_back();
  if (failures) {
    std::printf("model self-test: %d failures\n", failures);
    return 1;
  }
  std::printf("model self-test: pass\n");
  return 0;
}
